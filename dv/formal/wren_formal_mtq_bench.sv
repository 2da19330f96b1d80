// Miss tracker with its slice and walkers

module wren_formal_mtq_bench
  import wren_pkg::*;
#(
    parameter wren_cfg_t FormalCfg = WrenCfgFormal,
    parameter bit Fair = 1'b0,
    parameter int unsigned MaxWait = 2,
    parameter int unsigned EpochMax = 3,
    parameter int unsigned AnswerBound = 40,
    parameter int unsigned LaterMisses = 2,
    parameter int unsigned ChoiceWidth = 64
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Choices of the environment, any value is legal
    input  logic [ChoiceWidth-1:0] choice_i,
    // Properties, each high when it holds
    output logic                   answer_once_o,
    output logic                   outstanding_bounded_o,
    output logic                   answer_within_bound_o,
    output logic                   merge_same_walk_o,
    output logic                   answer_epochs_o,
    output logic                   answer_not_older_o,
    output logic                   replay_at_epoch_o,
    output logic                   entry_once_o,
    output logic                   outputs_held_o,
    // Events for cover statements
    output logic                   tracked_answered_o,
    output logic                   tracked_merged_answered_o,
    output logic                   tracked_dispatched_again_o,
    output logic                   tracked_waited_answered_o,
    output logic                   tracked_tagged_answered_o,
    output logic                   tracked_nofill_answered_o,
    output logic                   tracked_array_answered_o,
    output logic                   tracked_shared_answered_o,
    output logic                   outstanding_full_o
);

  localparam int unsigned Entries = FormalCfg.mtq_entries;
  localparam int unsigned PickWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned WaitWidth = (MaxWait > 0) ? $clog2(MaxWait + 1) : 1;
  localparam logic [WaitWidth-1:0] WaitLimit = WaitWidth'(MaxWait);
  localparam int unsigned OutstandingMax = 2 * Entries + 1;
  localparam int unsigned OutstandingWidth = $clog2(OutstandingMax + 2);
  localparam int unsigned LookupWidth = $clog2(Entries + 1);
  localparam int unsigned AgeWidth = $clog2(AnswerBound + 2);
  localparam int unsigned StepWidth = $clog2(EpochMax + 1);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(EpochMax);

  // Choices of one cycle
  typedef struct packed {
    logic fault_shared;
    logic leaf_valid;
    wren_access_e access;
    logic supervisor;
    logic requester;
    logic [1:0] epoch_select;
    logic response_leaves;
    logic replay_ready;
    logic replay_done;
    logic [PickWidth-1:0] replay_pick;
    logic walk_ready;
    logic result;
    logic [PickWidth-1:0] result_pick;
    logic result_old;
    logic nofill;
    wren_fault_e fault;
    wren_perm_t s1;
    wren_perm_t s2;
    logic s1_bare;
    logic s2_bare;
    logic answer_ready;
    logic epoch_start;
    logic epoch_step;
    logic hold_valid;
    logic hold_tracked;
    logic take;
    logic lookup_done;
    logic replay_hit;
    logic lookup_hit;
    logic hold;
    logic vpn;
    logic context_id;
    logic virt;
    logic track;
  } choice_t;

  // Walk identity, carried through the walk result in the translation's PPN
  typedef struct packed {
    logic [PpnWidth-EpochWidth-13:0] unused;
    logic [EpochWidth-1:0] epoch;
    wren_fault_e fault;
    logic fault_shared;
    logic leaf_valid;
    logic nofill;
    logic for_tracked;
    logic supervisor;
    wren_access_e access;
    logic virt;
    logic context_id;
    logic vpn;
  } print_t;

  choice_t choice;
  assign choice = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // Requester of the tracked miss, which no other miss uses. It may be reissued once.
  localparam wren_requester_t Tracked = '{tile: TileWidth'(1), port: PortD, entry: '0, gen: '0};
  localparam int unsigned Identities = 3;
  localparam int unsigned TrackedIdentity = 2;
  localparam int unsigned GenUsed = 4;

  // L1 miss entry of a requester, Identities when it is none of the bench's
  function automatic int unsigned identity(wren_requester_t requester);
    if ((requester.tile == Tracked.tile) && (requester.port == Tracked.port) &&
        (requester.entry == Tracked.entry)) begin
      return TrackedIdentity;
    end else if ((requester.tile == '0) && (requester.port == wren_port_e'(1'b0)) &&
                 (32'(requester.entry) < TrackedIdentity)) begin
      return 32'(requester.entry);
    end
    return Identities;
  endfunction

  function automatic logic is_tracked(wren_requester_t requester);
    return identity(requester) == TrackedIdentity;
  endfunction

  // Tile epoch, moving forward only. It is counted in a narrow register and widened, so that
  // the upper epoch bits of every register are constant and drop out of the proofs.
  logic epoch_valid_q;
  logic [StepWidth-1:0] step_q;
  logic [EpochWidth-1:0] tile_epoch;
  logic [WaitWidth-1:0] epoch_wait_q;
  logic epoch_start;
  logic epoch_step;

  assign epoch_start = !epoch_valid_q &&
      (choice.epoch_start || (Fair && (epoch_wait_q == WaitLimit)));
  assign tile_epoch = EpochWidth'(step_q);
  assign epoch_step = epoch_valid_q && (step_q != LastStep) &&
      (choice.epoch_step || (Fair && (epoch_wait_q == WaitLimit)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_valid_q <= 1'b0;
      step_q <= '0;
      epoch_wait_q <= '0;
    end else begin
      epoch_valid_q <= epoch_valid_q || epoch_start;
      step_q <= step_q + StepWidth'(epoch_step);
      epoch_wait_q <= (epoch_start || epoch_step || (epoch_wait_q == WaitLimit)) ? '0 :
          epoch_wait_q + 1'b1;
    end
  end

  // Ports of the miss tracker
  logic resv_take;
  logic resv_return;
  logic resv_avail;
  logic outcome_valid;
  wren_walk_req_t outcome;
  logic outcome_replay;
  logic outcome_hold;
  logic outcome_hit;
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
  logic walk_rsp_valid;
  wren_walk_rsp_t walk_rsp;
  wren_requester_t hold_requester;
  logic merge_event;

  // Lookups holding a reservation, and array responses holding one until they leave
  logic [LookupWidth-1:0] lookups_q;
  logic [LookupWidth-1:0] responses_q;
  logic [WaitWidth-1:0] response_wait_q;
  logic lookup_done;
  logic lookup_hit;

  assign resv_take = choice.take && resv_avail && (32'(lookups_q) < Entries);
  assign resv_return = (responses_q != '0) &&
      (choice.response_leaves || (Fair && (response_wait_q == WaitLimit)));

  // Replays in the pipeline
  logic [Entries-1:0] replaying_q;
  wren_l2_req_t [Entries-1:0] replay_saved_q;
  logic [Entries-1:0][WaitWidth-1:0] replay_age_q;
  logic [Entries-1:0] replay_due;
  logic replay_due_found;
  logic [MtqIndexWidth-1:0] replay_out_entry;
  logic replay_out;
  logic [WaitWidth-1:0] replay_wait_q;
  wren_l2_req_t replay_out_req;

  for (genvar e = 0; e < Entries; e++) begin : gen_replay_due
    assign replay_due[e] = Fair && replaying_q[e] && (replay_age_q[e] == WaitLimit);
  end

  always_comb begin
    replay_due_found = replay_due != '0;
    replay_out_entry = MtqIndexWidth'(choice.replay_pick);
    for (int e = Entries - 1; e >= 0; e--) begin
      if (replay_due[e]) begin
        replay_out_entry = MtqIndexWidth'(e);
      end
    end
  end

  assign replay_out = (choice.replay_done || replay_due_found) &&
      (32'(replay_out_entry) < Entries) && replaying_q[replay_out_entry];
  assign replay_out_req = replay_saved_q[replay_out_entry];
  assign replay_ready = choice.replay_ready || (Fair && (replay_wait_q == WaitLimit));

  // New request of this cycle
  wren_l2_req_t new_req;
  logic [EpochWidth-1:0] older_epoch;
  logic [EpochWidth-1:0] newer_epoch;

  assign older_epoch = EpochWidth'((step_q == '0) ? step_q : step_q - 1'b1);
  assign newer_epoch = EpochWidth'((step_q == LastStep) ? step_q : step_q + 1'b1);

  // Request of an untracked L1 miss entry, kept for its reissues
  typedef struct packed {
    logic vpn;
    logic context_id;
    wren_access_e access;
    logic supervisor;
    logic virt;
  } miss_t;

  // Generations owed an answer, per L1 miss entry. An entry issues a new miss only once its
  // last one is answered, and otherwise reissues that miss with the next generation. A
  // generation still owed an answer is not issued again.
  logic [Identities-1:0][GenUsed-1:0] owed_q;
  logic [TrackedIdentity-1:0][1:0] latest_gen_q;
  miss_t [TrackedIdentity-1:0] miss_q;
  logic tracked_issued_q;
  logic tracked_reissued_q;
  logic [EpochWidth-1:0] reissue_epoch_q;
  logic track_first;
  logic track_again;
  logic track_now;
  logic new_track;
  logic new_reissue;
  logic untracked_live;
  logic [1:0] untracked_gen;
  logic issue_ok;
  miss_t chosen_miss;
  miss_t untracked_miss;
  wren_l2_req_t tracked_req_q;

  assign track_first = choice.track && !tracked_issued_q;
  assign track_again = choice.track && tracked_issued_q && !tracked_reissued_q &&
      owed_q[TrackedIdentity][0] && !(answer_valid && is_tracked(answer.requester));
  assign track_now = track_first || track_again;
  assign untracked_live = owed_q[choice.requester][latest_gen_q[choice.requester]];
  assign untracked_gen = latest_gen_q[choice.requester] + 1'b1;
  assign issue_ok = track_now || !owed_q[choice.requester][untracked_gen];

  assign chosen_miss = '{
          vpn: choice.vpn,
          context_id: choice.context_id,
          access: choice.access,
          supervisor: choice.supervisor,
          virt: choice.virt
      };
  assign untracked_miss = (untracked_live && !track_first) ? miss_q[choice.requester] :
      chosen_miss;

  always_comb begin
    new_req = '0;
    new_req.requester.entry = MissIndexWidth'(choice.requester);
    new_req.requester.gen = GenWidth'(untracked_gen);
    new_req.vpn = VpnWidth'(untracked_miss.vpn);
    new_req.stage1.asid = AsidWidth'(untracked_miss.context_id);
    new_req.needs.access = untracked_miss.access;
    new_req.needs.priv = untracked_miss.supervisor ? PrivS : PrivU;
    new_req.needs.virt = untracked_miss.virt;
    if (track_first) begin
      new_req.requester = Tracked;
    end
    if (track_again) begin
      new_req = tracked_req_q;
      new_req.requester.gen = GenWidth'(1);
    end
    unique case (choice.epoch_select)
      2'd1: new_req.epoch = older_epoch;
      2'd2: new_req.epoch = newer_epoch;
      default: new_req.epoch = tile_epoch;
    endcase
  end

  // One lookup outcome a cycle, a replay first. When fair, only LaterMisses misses are admitted
  // after the tracked one, because a stream of stores that merge behind its walk and fail the
  // check with it would be dispatched again ahead of it without end.
  logic [1:0] later_q;
  logic admit_closed;

  assign admit_closed = Fair && (32'(later_q) >= LaterMisses);
  assign lookup_done = !replay_out && choice.lookup_done && (lookups_q != '0) && issue_ok &&
      (!admit_closed || choice.lookup_hit);
  assign lookup_hit = lookup_done && choice.lookup_hit && !track_now;
  assign new_track = lookup_done && !lookup_hit && track_first;
  assign new_reissue = lookup_done && !lookup_hit && track_again;

  always_comb begin
    outcome_valid = replay_out || (lookup_done && !lookup_hit);
    outcome = '0;
    outcome_replay = replay_out;
    outcome_hit = 1'b0;
    if (replay_out) begin
      outcome.entry = replay_out_entry;
      outcome.req = replay_out_req;
      outcome_hold = !epoch_valid_q || epoch_newer(replay_out_req.epoch, tile_epoch) ||
          (choice.hold && !Fair);
      outcome_hit = !outcome_hold && choice.replay_hit;
    end else begin
      outcome.req = new_req;
      outcome_hold = !epoch_valid_q || epoch_newer(new_req.epoch, tile_epoch) || choice.hold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_q <= '0;
      responses_q <= '0;
      response_wait_q <= '0;
      replay_wait_q <= '0;
      replaying_q <= '0;
      replay_age_q <= '0;
      tracked_issued_q <= 1'b0;
      later_q <= '0;
    end else begin
      if (Fair && tracked_issued_q && lookup_done && !lookup_hit && !admit_closed) begin
        later_q <= later_q + 1'b1;
      end
      lookups_q <= lookups_q + LookupWidth'(resv_take) - LookupWidth'(lookup_done);
      responses_q <= responses_q + LookupWidth'(lookup_hit) +
          LookupWidth'(outcome_valid && outcome_hit) - LookupWidth'(resv_return);
      response_wait_q <= (resv_return || (responses_q == '0) ||
                          (response_wait_q == WaitLimit)) ? '0 : response_wait_q + 1'b1;
      replay_wait_q <= (!replay_valid || replay_ready) ? '0 : replay_wait_q + 1'b1;
      tracked_issued_q <= tracked_issued_q || new_track;
      for (int e = 0; e < Entries; e++) begin
        if (replaying_q[e] && (replay_age_q[e] != WaitLimit)) begin
          replay_age_q[e] <= replay_age_q[e] + 1'b1;
        end
      end
      if (replay_out) begin
        replaying_q[replay_out_entry] <= 1'b0;
      end
      if (replay_valid && replay_ready && (32'(replay_entry) < Entries)) begin
        replaying_q[replay_entry] <= 1'b1;
        replay_age_q[replay_entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_valid && replay_ready && (32'(replay_entry) < Entries)) begin
      replay_saved_q[replay_entry] <= replay_req;
    end
  end

  // Walkers, answering each dispatched walk once
  logic [Entries-1:0] walking_q;
  print_t [Entries-1:0] walk_print_q;
  logic [Entries-1:0][WaitWidth-1:0] walk_age_q;
  logic [Entries-1:0] walk_due;
  logic walk_due_found;
  logic [MtqIndexWidth-1:0] result_entry;
  logic [WaitWidth-1:0] walk_wait_q;
  print_t walk_print;
  print_t result_print;

  for (genvar e = 0; e < Entries; e++) begin : gen_walk_due
    assign walk_due[e] = Fair && walking_q[e] && (walk_age_q[e] == WaitLimit);
  end

  always_comb begin
    walk_due_found = walk_due != '0;
    result_entry = MtqIndexWidth'(choice.result_pick);
    for (int e = Entries - 1; e >= 0; e--) begin
      if (walk_due[e]) begin
        result_entry = MtqIndexWidth'(e);
      end
    end
  end

  assign walk_ready = choice.walk_ready || (Fair && (walk_wait_q == WaitLimit));
  assign walk_rsp_valid = (choice.result || walk_due_found) && (32'(result_entry) < Entries) &&
      walking_q[result_entry];

  // Print the identity of a dispatched walk, stamped with the tile epoch at dispatch
  always_comb begin
    walk_print = '0;
    walk_print.vpn = walk.req.vpn[0];
    walk_print.context_id = walk.req.stage1.asid[0];
    walk_print.virt = walk.req.needs.virt;
    walk_print.access = walk.req.needs.access;
    walk_print.supervisor = walk.req.needs.priv != PrivU;
    walk_print.for_tracked = is_tracked(walk.req.requester);
    walk_print.epoch = tile_epoch;
  end

  // Answer with the dispatch epoch, or the current one after a restart
  always_comb begin
    result_print = walk_print_q[result_entry];
    result_print.nofill = choice.nofill;
    result_print.fault = choice.fault;
    result_print.fault_shared = choice.fault_shared && (choice.fault != FaultNone);
    result_print.leaf_valid = choice.leaf_valid;
    if (!choice.result_old) begin
      result_print.epoch = tile_epoch;
    end
    walk_rsp = '0;
    walk_rsp.entry = result_entry;
    walk_rsp.epoch = result_print.epoch;
    walk_rsp.nofill = choice.nofill;
    walk_rsp.fault = choice.fault;
    walk_rsp.fault_shared = result_print.fault_shared;
    walk_rsp.leaf_valid = result_print.leaf_valid;
    walk_rsp.xlate.ppn = result_print;
    walk_rsp.xlate.s1 = choice.s1;
    walk_rsp.xlate.s2 = choice.s2;
    walk_rsp.xlate.s1_bare = choice.s1_bare;
    walk_rsp.xlate.s2_bare = choice.s2_bare;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= '0;
      walk_age_q <= '0;
      walk_wait_q <= '0;
    end else begin
      walk_wait_q <= (!walk_valid || walk_ready) ? '0 : walk_wait_q + 1'b1;
      for (int e = 0; e < Entries; e++) begin
        if (walking_q[e] && (walk_age_q[e] != WaitLimit)) begin
          walk_age_q[e] <= walk_age_q[e] + 1'b1;
        end
      end
      if (walk_rsp_valid) begin
        walking_q[result_entry] <= 1'b0;
      end
      if (walk_valid && walk_ready && (32'(walk.entry) < Entries)) begin
        walking_q[walk.entry] <= 1'b1;
        walk_age_q[walk.entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid && walk_ready && (32'(walk.entry) < Entries)) begin
      walk_print_q[walk.entry] <= walk_print;
    end
  end

  // Answers taken within MaxWait cycles when fair
  logic [WaitWidth-1:0] answer_wait_q;

  assign answer_ready = choice.answer_ready || (Fair && (answer_wait_q == WaitLimit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_wait_q <= '0;
    end else begin
      answer_wait_q <= (!answer_valid || answer_ready) ? '0 : answer_wait_q + 1'b1;
    end
  end

  assign hold_requester = choice.hold_tracked ? Tracked : '0;

  wren_mtq #(
      .Cfg(FormalCfg)
  ) u_mtq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .epoch_i         (tile_epoch),
      .epoch_valid_i   (epoch_valid_q),
      .resv_take_i     (resv_take),
      .resv_return_i   (resv_return),
      .resv_avail_o    (resv_avail),
      .outcome_valid_i (outcome_valid),
      .outcome_i       (outcome),
      .outcome_replay_i(outcome_replay),
      .outcome_hold_i  (outcome_hold),
      .outcome_hit_i   (outcome_hit),
      .replay_valid_o  (replay_valid),
      .replay_ready_i  (replay_ready),
      .replay_entry_o  (replay_entry),
      .replay_req_o    (replay_req),
      .answer_valid_o  (answer_valid),
      .answer_ready_i  (answer_ready),
      .answer_o        (answer),
      .walk_valid_o    (walk_valid),
      .walk_ready_i    (walk_ready),
      .walk_o          (walk),
      .walk_requeued_o (),
      .reserve_valid_o (),
      .reserve_ready_i (1'b0),
      .reserve_o       (),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_i      (walk_rsp),
      .hold_valid_i    (choice.hold_valid),
      .hold_requester_i(hold_requester),
      .held_valid_o    (),
      .held_count_o    (),
      .held_epoch_o    (),
      .merge_event_o   (merge_event)
  );

  // Admissions and answers of every requester
  logic admit;
  logic mtq_answer;
  logic array_answer;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth:0] outstanding_next;

  assign admit = outcome_valid && !outcome_replay;
  assign mtq_answer = answer_valid && answer_ready;
  assign array_answer = outcome_valid && outcome_hit;
  assign outstanding_next = (OutstandingWidth + 1)'(outstanding_q) +
      (OutstandingWidth + 1)'(admit) - (OutstandingWidth + 1)'(mtq_answer) -
      (OutstandingWidth + 1)'(array_answer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (!outstanding_next[OutstandingWidth]) begin
      outstanding_q <= outstanding_next[OutstandingWidth-1:0];
    end
  end

  // Never more answers than admitted misses, and no more waiting than entries and slots hold
  assign outstanding_bounded_o = !outstanding_next[OutstandingWidth] &&
      (32'(outstanding_next) <= OutstandingMax);
  assign outstanding_full_o = 32'(outstanding_q) == OutstandingMax;

  // Track the generations owed an answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      latest_gen_q <= '0;
      tracked_reissued_q <= 1'b0;
    end else begin
      if (mtq_answer && (identity(answer.requester) < Identities) &&
          (32'(answer.requester.gen) < GenUsed)) begin
        owed_q[identity(answer.requester)][answer.requester.gen] <= 1'b0;
      end
      if (array_answer && (identity(outcome.req.requester) < Identities) &&
          (32'(outcome.req.requester.gen) < GenUsed)) begin
        owed_q[identity(outcome.req.requester)][outcome.req.requester.gen] <= 1'b0;
      end
      if (new_track) begin
        owed_q[TrackedIdentity][0] <= 1'b1;
      end
      if (new_reissue) begin
        owed_q[TrackedIdentity][1] <= 1'b1;
        tracked_reissued_q <= 1'b1;
      end
      if (lookup_done && !lookup_hit && !track_now) begin
        owed_q[choice.requester][untracked_gen] <= 1'b1;
        latest_gen_q[choice.requester] <= untracked_gen;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_done && !lookup_hit && !track_now) begin
      miss_q[choice.requester] <= untracked_miss;
    end
    if (new_reissue) begin
      reissue_epoch_q <= new_req.epoch;
    end
  end

  // The tracked miss as admitted, answered once its latest generation is
  logic tracked_in_q;
  logic tracked_answered_q;
  logic tracked_merged_q;
  logic tracked_held_q;
  logic [AgeWidth-1:0] tracked_age_q;
  logic tracked_mtq_answer;
  logic tracked_array_answer;
  logic tracked_answer;
  logic tracked_latest_answer;
  logic tracked_walk;
  logic tracked_mtq_owed;
  logic tracked_array_owed;
  print_t answer_print;

  assign tracked_mtq_answer = mtq_answer && is_tracked(answer.requester);
  assign tracked_array_answer = array_answer && is_tracked(outcome.req.requester);
  assign tracked_answer = tracked_mtq_answer || tracked_array_answer;
  assign tracked_latest_answer =
      (tracked_mtq_answer && (answer.requester.gen == GenWidth'(tracked_reissued_q))) ||
      (tracked_array_answer && (outcome.req.requester.gen == GenWidth'(tracked_reissued_q)));
  assign tracked_walk = walk_valid && walk_ready && is_tracked(walk.req.requester);
  assign answer_print = print_t'(answer.xlate.ppn);
  assign tracked_mtq_owed = (32'(answer.requester.gen) < GenUsed) &&
      owed_q[TrackedIdentity][answer.requester.gen];
  assign tracked_array_owed = (32'(outcome.req.requester.gen) < GenUsed) &&
      owed_q[TrackedIdentity][outcome.req.requester.gen];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_in_q <= 1'b0;
      tracked_answered_q <= 1'b0;
      tracked_merged_q <= 1'b0;
      tracked_held_q <= 1'b0;
      tracked_age_q <= '0;
    end else begin
      if (new_track) begin
        tracked_in_q <= 1'b1;
        tracked_merged_q <= merge_event;
        tracked_held_q <= outcome_hold;
      end
      if (outcome_valid && outcome_replay && is_tracked(outcome.req.requester)) begin
        tracked_merged_q <= merge_event;
      end
      if (tracked_latest_answer) begin
        tracked_answered_q <= 1'b1;
      end
      if (new_reissue) begin
        tracked_age_q <= '0;
      end else if (tracked_in_q && !tracked_answered_q && !tracked_latest_answer &&
                   (32'(tracked_age_q) <= AnswerBound)) begin
        tracked_age_q <= tracked_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_track) begin
      tracked_req_q <= new_req;
    end
  end

  // Exactly one answer for the latest generation of the tracked miss, at most one for an
  // earlier one, and none before admission
  assign answer_once_o = (!tracked_mtq_answer || tracked_mtq_owed) &&
      (!tracked_array_answer || tracked_array_owed) &&
      !(tracked_mtq_answer && tracked_array_answer &&
        (answer.requester.gen == outcome.req.requester.gen));

  // Answered within the bound when every wait of the environment is bounded
  assign answer_within_bound_o = !Fair || (32'(tracked_age_q) <= AnswerBound);

  // Answered from a walk of the same page, context and stage, a store only from a store walk,
  // and a fault of the walk for other needs only when it is shared or the leaf came with it
  assign merge_same_walk_o = !(answer_valid && is_tracked(answer.requester)) || (
      (answer_print.vpn == tracked_req_q.vpn[0]) &&
      (answer_print.context_id == tracked_req_q.stage1.asid[0]) &&
      (answer_print.virt == tracked_req_q.needs.virt) &&
      ((tracked_req_q.needs.access != AccStore) || (answer_print.access == AccStore)) &&
      ((answer_print.fault == FaultNone) || answer_print.fault_shared ||
       answer_print.leaf_valid || (
       (answer_print.access == tracked_req_q.needs.access) &&
       (answer_print.supervisor == (tracked_req_q.needs.priv != PrivU)))));

  // The tracked answer carries the issue epoch of its generation and the epoch of its walk,
  // no-fill or not
  assign answer_epochs_o = !(answer_valid && is_tracked(answer.requester)) || (
      (answer.issue_epoch == ((answer.requester.gen == GenWidth'(1)) ? reissue_epoch_q :
                              tracked_req_q.epoch)) &&
      (answer.epoch == answer_print.epoch));

  // No answer is older than its issue epoch, so an L1 that has not cleaned takes it
  assign answer_not_older_o = !answer_valid || !epoch_newer(answer.issue_epoch, answer.epoch);

  // A held request leaves only once the tile epoch has reached it
  logic replay_shown_q;
  logic past_epoch_valid_q;
  logic [EpochWidth-1:0] past_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_shown_q <= 1'b0;
      past_epoch_valid_q <= 1'b0;
      past_epoch_q <= '0;
    end else begin
      replay_shown_q <= replay_valid && !replay_ready;
      past_epoch_valid_q <= epoch_valid_q;
      past_epoch_q <= tile_epoch;
    end
  end

  assign replay_at_epoch_o = !replay_valid || replay_shown_q ||
      (past_epoch_valid_q && !epoch_newer(replay_req.epoch, past_epoch_q));

  // An entry is dispatched or replayed only while it has no walk or replay outstanding
  logic walk_go;
  logic replay_go;

  assign walk_go = walk_valid && walk_ready;
  assign replay_go = replay_valid && replay_ready;
  assign entry_once_o = (!walk_go || ((32'(walk.entry) < Entries) && !walking_q[walk.entry] &&
                                      !replaying_q[walk.entry])) &&
      (!replay_go || ((32'(replay_entry) < Entries) && !walking_q[replay_entry] &&
                      !replaying_q[replay_entry])) &&
      !(walk_go && replay_go && (walk.entry == replay_entry));

  // Every output is held with its payload until taken
  logic answer_waiting_q;
  logic walk_waiting_q;
  wren_l2_rsp_t answer_past_q;
  wren_walk_req_t walk_past_q;
  wren_l2_req_t replay_past_q;
  logic [MtqIndexWidth-1:0] replay_entry_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_waiting_q <= 1'b0;
      walk_waiting_q <= 1'b0;
    end else begin
      answer_waiting_q <= answer_valid && !answer_ready;
      walk_waiting_q <= walk_valid && !walk_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    answer_past_q <= answer;
    walk_past_q <= walk;
    replay_past_q <= replay_req;
    replay_entry_past_q <= replay_entry;
  end

  assign outputs_held_o =
      (!answer_waiting_q || (answer_valid && (answer == answer_past_q))) &&
      (!walk_waiting_q || (walk_valid && (walk == walk_past_q))) &&
      (!replay_shown_q || (replay_valid && (replay_req == replay_past_q) &&
                           (replay_entry == replay_entry_past_q)));

  // Events for cover statements
  assign tracked_answered_o = tracked_answer;
  assign tracked_merged_answered_o = tracked_mtq_answer && !answer_print.for_tracked;
  assign tracked_dispatched_again_o = tracked_walk && tracked_merged_q;
  assign tracked_waited_answered_o = tracked_answer && tracked_held_q;
  assign tracked_tagged_answered_o = tracked_mtq_answer && answer.hold;
  assign tracked_nofill_answered_o = tracked_mtq_answer && answer_print.nofill;
  assign tracked_array_answered_o = tracked_array_answer;
  assign tracked_shared_answered_o = tracked_mtq_answer && !answer_print.for_tracked &&
      answer_print.fault_shared && (answer.fault == answer_print.fault) &&
      ((answer_print.access != tracked_req_q.needs.access) ||
       (answer_print.supervisor != (tracked_req_q.needs.priv != PrivU)));

  // Assertions
  initial begin
    assert ($bits(choice_t) <= ChoiceWidth)
    else $error("wren_formal_mtq_bench: the choices exceed ChoiceWidth");
  end

endmodule
