// Miss tracker proof properties in simulation

module wren_formal_mtq_tb
  import wren_pkg::*;
#(
    parameter int unsigned Cycles = 20000,
    parameter int unsigned AnswerBound = 48
);

  localparam int unsigned Entries = WrenCfgFormal.mtq_entries;
  localparam int unsigned OutstandingMax = 2 * Entries + 1;
  localparam wren_requester_t Tracked = '{tile: TileWidth'(1), port: PortD, entry: '0, gen: '0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned tracked = 0;
  int unsigned answered = 0;
  int unsigned merged = 0;
  int unsigned merges = 0;
  int unsigned reissues = 0;
  int unsigned longest = 0;

  always #5 clk = !clk;

  // Reset every 200 cycles, so that each run tracks a new miss
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= (cycle % 200) != 0;
    if ((cycle % 5000) == 0) begin
      $display("wren_formal_mtq_tb: cycle %0d, %0d tracked misses answered", cycle, answered);
    end
    if (cycle == Cycles) begin
      $display("wren_formal_mtq_tb: %0d tracked misses, %0d answered, %0d as merged, %0d merges",
               tracked, answered, merged, merges);
      $display("wren_formal_mtq_tb: %0d tracked misses reissued", reissues);
      $display("wren_formal_mtq_tb: longest wait for an answer %0d cycles", longest);
      $display("wren_formal_mtq_tb: every property held for %0d cycles", Cycles);
      $finish;
    end
  end

  // Fair environment with stalls of up to one cycle, so that the outputs are held and the
  // progress is checked with stalls, against a looser bound than that of the proof
  logic [63:0] choice;
  logic tracked_answered;
  logic tracked_merged_answered;

  wren_formal_mtq_bench #(
      .Fair       (1'b1),
      .MaxWait    (1),
      .AnswerBound(AnswerBound)
  ) u_bench (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .choice_i                  (choice),
      .answer_once_o             (),
      .outstanding_bounded_o     (),
      .answer_within_bound_o     (),
      .merge_same_walk_o         (),
      .answer_epochs_o           (),
      .answer_not_older_o        (),
      .replay_at_epoch_o         (),
      .entry_once_o              (),
      .outputs_held_o            (),
      .tracked_answered_o        (tracked_answered),
      .tracked_merged_answered_o (tracked_merged_answered),
      .tracked_dispatched_again_o(),
      .tracked_waited_answered_o (),
      .tracked_tagged_answered_o (),
      .tracked_nofill_answered_o (),
      .tracked_array_answered_o   (),
      .tracked_shared_answered_o  (),
      .outstanding_full_o         ()
  );

  // Draw every choice afresh each cycle. The tracked miss comes late, lookups are frequent,
  // most misses share a page and few are held or hit, so that the tracked one meets busy
  // entries and merges.
  always @(negedge clk) begin
    choice = {$urandom, $urandom};
    choice[0] = $urandom_range(31) == 0;
    for (int i = 1; i < 7; i++) begin
      choice[i] = $urandom_range(3) == 0;
    end
    choice[7] = $urandom_range(3) != 0;
    choice[8] = $urandom_range(3) != 0;
  end

  // Count the tracked misses and their answers
  always @(posedge clk) begin
    tracked<= tracked + 32'(u_bench.new_track);
    answered<= answered + 32'(tracked_answered);
    merged<= merged + 32'(tracked_merged_answered);
    merges<= merges + 32'(u_bench.merge_event);
    reissues<= reissues + 32'(u_bench.new_reissue);
    if (tracked_answered && (32'(u_bench.tracked_age_q) + 1 > longest)) begin
      longest<= 32'(u_bench.tracked_age_q) + 1;
    end
  end

  // Local copies of the signals that temporal operators sample
  logic new_track;
  logic new_reissue;
  logic tracked_latest_answer;
  logic tracked_answer;
  logic epoch_valid;
  logic [EpochWidth-1:0] epoch;
  logic replay_valid;
  logic replay_ready;
  logic [MtqIndexWidth-1:0] replay_entry;
  wren_l2_req_t replay_req;
  logic answer_valid;
  logic answer_ready;
  wren_l2_rsp_t answer;
  logic walk_valid;
  logic walk_ready;
  wren_walk_req_t walk;

  assign new_track = u_bench.new_track;
  assign new_reissue = u_bench.new_reissue;
  assign tracked_latest_answer = u_bench.tracked_latest_answer;
  assign tracked_answer = u_bench.tracked_answer;
  assign epoch_valid = u_bench.epoch_valid_q;
  assign epoch = u_bench.tile_epoch;
  assign replay_valid = u_bench.replay_valid;
  assign replay_ready = u_bench.replay_ready;
  assign replay_entry = u_bench.replay_entry;
  assign replay_req = u_bench.replay_req;
  assign answer_valid = u_bench.answer_valid;
  assign answer_ready = u_bench.answer_ready;
  assign answer = u_bench.answer;
  assign walk_valid = u_bench.walk_valid;
  assign walk_ready = u_bench.walk_ready;
  assign walk = u_bench.walk;

  // Answer of any generation of the tracked miss
  logic tracked_answer_shown;

  assign tracked_answer_shown = (answer.requester.tile == Tracked.tile) &&
      (answer.requester.port == Tracked.port) && (answer.requester.entry == Tracked.entry);

  // Concurrent twins of the harness properties
  AnswerOnce :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.tracked_answer |->
    (!u_bench.tracked_mtq_answer || u_bench.tracked_mtq_owed) &&
    (!u_bench.tracked_array_answer || u_bench.tracked_array_owed) &&
    !(u_bench.tracked_mtq_answer && u_bench.tracked_array_answer &&
      (u_bench.answer.requester.gen == u_bench.outcome.req.requester.gen)));

  OutstandingBounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_bench.mtq_answer || u_bench.array_answer) |->
    (32'(u_bench.outstanding_q) + 32'(u_bench.admit) >=
     32'(u_bench.mtq_answer) + 32'(u_bench.array_answer)));

  OutstandingWithinEntries :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.admit |-> 32'(u_bench.outstanding_q) < OutstandingMax);

  AnswerWithinBound :
  assert property (@(posedge clk) disable iff (!rst_n)
    new_track |-> ##[1:AnswerBound+1] tracked_answer);

  ReissueAnswerWithinBound :
  assert property (@(posedge clk) disable iff (!rst_n)
    new_reissue |-> ##[1:AnswerBound+1] tracked_latest_answer);

  MergeSameWalk :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.answer_valid && tracked_answer_shown |->
    (u_bench.answer_print.vpn == u_bench.tracked_req_q.vpn[0]) &&
    (u_bench.answer_print.context_id == u_bench.tracked_req_q.stage1.asid[0]) &&
    (u_bench.answer_print.virt == u_bench.tracked_req_q.needs.virt) &&
    ((u_bench.tracked_req_q.needs.access != AccStore) ||
     (u_bench.answer_print.access == AccStore)) &&
    ((u_bench.answer_print.fault == FaultNone) || u_bench.answer_print.fault_shared ||
     u_bench.answer_print.leaf_valid ||
     ((u_bench.answer_print.access == u_bench.tracked_req_q.needs.access) &&
      (u_bench.answer_print.supervisor == (u_bench.tracked_req_q.needs.priv != PrivU)))));

  AnswerEpochs :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.answer_valid && tracked_answer_shown |->
    (u_bench.answer.issue_epoch == ((u_bench.answer.requester.gen == GenWidth'(1)) ?
                                    u_bench.reissue_epoch_q : u_bench.tracked_req_q.epoch)) &&
    (u_bench.answer.epoch == u_bench.answer_print.epoch));

  AnswerNotOlderThanIssue :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.answer_valid |-> !epoch_newer(u_bench.answer.issue_epoch, u_bench.answer.epoch));

  ReplayAtEpoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_valid && !$past(replay_valid && !replay_ready) |->
    $past(epoch_valid) && !epoch_newer(replay_req.epoch, $past(epoch)));

  WalkEntryOnce :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.walk_go |->
    (32'(u_bench.walk.entry) < Entries) && !u_bench.walking_q[u_bench.walk.entry] &&
    !u_bench.replaying_q[u_bench.walk.entry]);

  ReplayEntryOnce :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.replay_go |->
    (32'(u_bench.replay_entry) < Entries) && !u_bench.walking_q[u_bench.replay_entry] &&
    !u_bench.replaying_q[u_bench.replay_entry] &&
    !(u_bench.walk_go && (u_bench.walk.entry == u_bench.replay_entry)));

  AnswerHeld :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid && !answer_ready |=> answer_valid && $stable(answer));

  WalkHeld :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_ready |=> walk_valid && $stable(walk));

  ReplayHeld :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_valid && !replay_ready |=>
    replay_valid && $stable(replay_req) && $stable(replay_entry));

endmodule
