// Shootdown proof properties in simulation

module wren_formal_sdn_tb
  import wren_pkg::*;
#(
    parameter int unsigned Cycles = 20000,
    parameter int unsigned BroadcastBound = 24
);

  // Bench timing, and the latest answer that it allows: every send of a request restarts its
  // window of 2 x (Retries + 2) periods at most 4 x 2 + 2 times, and the slot's silence limit
  // adds the hold allowance once
  localparam int unsigned Timeout = 6;
  localparam int unsigned Retries = 1;
  localparam int unsigned AnswerBound = (Retries + 1) * (4 * 2 + 3) * 2 * (Retries + 2) *
      (Timeout + 1) + 4 + WrenCfgFormal.sdn_hold_limit + 34 * 2 + 72;

  localparam logic [2:0] SeqCollect = 3'd3;
  localparam logic [2:0] SeqRetx = 3'd4;
  localparam logic [2:0] SeqDone = 3'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned recovery_twice = 0;
  int unsigned reachable_give_ups = 0;
  int unsigned fences_ok = 0;
  int unsigned fences_failed = 0;
  int unsigned drops = 0;
  int unsigned silences = 0;
  int unsigned sequencer_failures = 0;
  int unsigned inbound_ok_count = 0;
  int unsigned remote_ok = 0;
  int unsigned requests_lost = 0;
  int unsigned resends = 0;
  int unsigned kept_dones = 0;
  int unsigned silent_at = 0;
  int unsigned longest_answer = 0;
  int unsigned longest_failed_done = 0;

  logic [1:0] fence_new;
  wren_fence_req_t [1:0] fence_op;
  logic [1:0] fence_rsp_ready;
  logic [1:0] cmd_new;
  wren_fence_req_t [1:0] cmd_op;
  logic [1:0] cmd_rsp_ready;
  logic [1:0] inbound_new;
  wren_fence_req_t [1:0] inbound_op;
  logic [1:0] fabric_go;
  logic [1:0] fabric_failed;
  logic [1:0] fabric_stray;
  logic [1:0][3:0] clean_go;
  logic [1:0] walk_hold;
  logic [1:0] release_valid;
  logic [1:0] count;
  logic [1:0] silent;
  logic [1:0] silenced;
  logic [1:0] inbound_ok;
  logic seq_failed;
  logic [1:0] link_go;
  logic [1:0] link_drop;
  logic [1:0] fence_ok;
  logic [1:0] fence_failed;
  logic [1:0] dropped;
  logic [1:0] request_lost;
  logic [1:0] resent;
  logic kept_done;

  wren_formal_sdn_bench #(
      .Timeout       (Timeout),
      .Retries       (Retries),
      .BroadcastBound(BroadcastBound),
      .AnswerBound   (AnswerBound),
      .SilentTiles   (2'b10)
  ) u_bench (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .fence_new_i          (fence_new),
      .fence_op_i           (fence_op),
      .fence_rsp_ready_i    (fence_rsp_ready),
      .cmd_new_i            (cmd_new),
      .cmd_op_i             (cmd_op),
      .cmd_rsp_ready_i      (cmd_rsp_ready),
      .inbound_new_i        (inbound_new),
      .inbound_op_i         (inbound_op),
      .fabric_go_i          (fabric_go),
      .fabric_failed_i      (fabric_failed),
      .fabric_stray_i       (fabric_stray),
      .clean_go_i           (clean_go),
      .walk_hold_i          (walk_hold),
      .release_i            (release_valid),
      .count_i              (count),
      .link_go_i            (link_go),
      .link_drop_i          (link_drop),
      .silent_i             (silent),
      .fence_once_o         (),
      .cmd_once_o           (),
      .cmd_after_ack_o      (),
      .inbound_once_o       (),
      .done_after_all_o     (),
      .ack_for_broadcast_o  (),
      .seq_done_after_all_o (),
      .clean_once_o         (),
      .recovery_clean_once_o(),
      .broadcast_progress_o (),
      .cleaned_before_answer_o(),
      .failed_after_fatal_o (),
      .fatal_names_missing_o(),
      .answer_within_bound_o(),
      .no_unexpected_o      (),
      .failed_done_delivered_o(),
      .no_late_broadcast_o  (),
      .fence_ok_o           (fence_ok),
      .fence_failed_o       (fence_failed),
      .dropped_o            (dropped),
      .retransmit_o         (),
      .request_lost_o       (request_lost),
      .resent_o             (resent),
      .kept_done_o          (kept_done),
      .inbound_ok_o         (inbound_ok),
      .silenced_o           (silenced),
      .seq_failed_o         (seq_failed)
  );

  always #5 clk = !clk;

  // Draw every choice afresh each cycle, a drop rarely, and let tile 1 fall silent in one reset
  // period of four at a time drawn at the period's start
  always @(negedge clk) begin
    if ((cycle % 2000) == 1) begin
      silent_at = ($urandom_range(3) == 0) ? cycle + $urandom_range(1999) : 0;
    end
    silent = {(silent_at != 0) && (cycle == silent_at), 1'b0};
    for (int tile = 0; tile < 2; tile++) begin
      fence_new[tile] = ($urandom_range(7) == 0);
      fence_op[tile] = wren_fence_req_t'({$urandom, $urandom, $urandom, $urandom});
      fence_rsp_ready[tile] = $urandom_range(1);
      cmd_new[tile] = ($urandom_range(15) == 0);
      cmd_op[tile] = wren_fence_req_t'({$urandom, $urandom, $urandom, $urandom});
      cmd_rsp_ready[tile] = $urandom_range(1);
      inbound_new[tile] = ($urandom_range(15) == 0);
      inbound_op[tile] = wren_fence_req_t'({$urandom, $urandom, $urandom, $urandom});
      fabric_go[tile] = $urandom_range(1);
      fabric_failed[tile] = ($urandom_range(7) == 0);
      fabric_stray[tile] = ($urandom_range(31) == 0);
      clean_go[tile] = 4'($urandom);
      walk_hold[tile] = ($urandom_range(15) == 0);
      release_valid[tile] = ($urandom_range(15) == 0);
      count[tile] = ($urandom_range(31) == 0);
      link_go[tile] = $urandom_range(1);
      link_drop[tile] = ($urandom_range(63) == 0);
    end
  end

  // Count outcomes and run the reset, the drop budget resets with the bench
  always @(posedge clk) begin
    cycle <= cycle + 1;
    fences_ok <= fences_ok + int'(fence_ok[0]) + int'(fence_ok[1]);
    fences_failed <= fences_failed + int'(fence_failed[0]) + int'(fence_failed[1]);
    drops <= drops + int'(dropped != '0);
    silences <= silences + int'(silent[1]);
    sequencer_failures <= sequencer_failures + int'(seq_failed);
    inbound_ok_count <= inbound_ok_count + int'(inbound_ok[0]) + int'(inbound_ok[1]);
    remote_ok <= remote_ok + int'(fence_ok[1]);
    requests_lost <= requests_lost + int'(request_lost[0]) + int'(request_lost[1]);
    resends <= resends + int'(resent[0]) + int'(resent[1]);
    kept_dones <= kept_dones + int'(kept_done);
    if (rst_n && u_bench.failed_wait_q && (int'(u_bench.failed_age_q) > longest_failed_done)) begin
      longest_failed_done <= int'(u_bench.failed_age_q);
    end
    for (int tile = 0; tile < 2; tile++) begin
      for (int kind = 0; kind < 3; kind++) begin
        if (rst_n && (int'(u_bench.answer_age_q[tile][kind]) > longest_answer)) begin
          longest_answer <= int'(u_bench.answer_age_q[tile][kind]);
        end
      end
    end
    rst_n <= (cycle % 2000) != 0;
    if ((cycle % 5000) == 0) begin
      $display("wren_formal_sdn_tb: cycle %0d, %0d fences ok, %0d failed, %0d drops", cycle,
               fences_ok, fences_failed, drops);
    end
    if (cycle == Cycles) begin
      $display("wren_formal_sdn_tb: %0d fences ok (%0d on tile 1), %0d failed, %0d drops",
               fences_ok, remote_ok, fences_failed, drops);
      $display("wren_formal_sdn_tb: %0d silent tiles, %0d broadcasts failed, %0d inbound ok",
               silences, sequencer_failures, inbound_ok_count);
      $display("wren_formal_sdn_tb: %0d requests lost, %0d originating requests sent again",
               requests_lost, resends);
      $display("wren_formal_sdn_tb: %0d kept dones sent again", kept_dones);
      $display("wren_formal_sdn_tb: longest wait for an answer %0d cycles", longest_answer);
      $display("wren_formal_sdn_tb: longest wait for the done of a failed broadcast %0d cycles",
               longest_failed_done);
      $display("wren_formal_sdn_tb: RecoveryCleanedOnce failed %0d times", recovery_twice);
      $display("wren_formal_sdn_tb: GiveUpOnlyWhenUnreachable failed %0d times",
               reachable_give_ups);
      $display("wren_formal_sdn_tb: every other property held for %0d cycles", Cycles);
      $finish;
    end
  end

  // Concurrent twins of the harness properties
  for (genvar tile = 0; tile < 2; tile++) begin : gen_twin
    FenceAnsweredOnce :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.fence_rsp_valid[tile] |-> u_bench.fence_open_q[tile]) and
      (u_bench.fence_take[tile] |-> !u_bench.fence_open_q[tile]));

    CommandAnsweredOnce :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.cmd_rsp_valid[tile] |-> u_bench.cmd_open_q[tile]) and
      (u_bench.cmd_take[tile] |-> !u_bench.cmd_open_q[tile]));

    CommandAfterItsAck :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.cmd_rsp_valid[tile] |-> u_bench.cmd_acked_q[tile]);

    InboundAckedOnce :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.in_ack[tile] |-> u_bench.inbound_open_q[tile]) and
      (u_bench.inbound_take[tile] |-> !u_bench.inbound_open_q[tile]));

    DoneAfterEveryTile :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.done_match_orig[tile] && u_bench.orig_waiting[tile] &&
      (u_bench.done_msg[tile].status == StatusOk) |->
      epoch_newer(u_bench.done_msg[tile].epoch, u_bench.orig_floor_q[tile]) &&
      u_bench.all_reached(u_bench.epoch_valid, u_bench.epoch, u_bench.done_msg[tile].epoch));

    InboundDoneAfterEveryTile :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.done_match_inbound[tile] && u_bench.inbound_waiting[tile] &&
      (u_bench.done_msg[tile].status == StatusOk) |->
      epoch_newer(u_bench.done_msg[tile].epoch, u_bench.inbound_floor_q[tile]) &&
      u_bench.all_reached(u_bench.epoch_valid, u_bench.epoch, u_bench.done_msg[tile].epoch));

    AckCountedForItsBroadcast :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.seq_state inside {SeqCollect, SeqRetx} && u_bench.ack_set[tile] |->
      u_bench.epoch_valid[tile] && (u_bench.epoch[tile] == u_bench.act_epoch));

    RetransmissionCleanedOnce :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.clean_finish[tile] && !u_bench.recovery_q[tile] |->
      !(u_bench.epoch_valid[tile] && (u_bench.clean_epoch[tile] == u_bench.epoch[tile])));

    // Count repeated recovery cleans, which fail the run at its end
    RecoveryCleanedOnce :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.clean_finish[tile] && u_bench.recovery_q[tile] |->
      !(u_bench.epoch_valid[tile] && (u_bench.clean_epoch[tile] == u_bench.epoch[tile])))
    else recovery_twice++;
  end

  for (genvar tile = 0; tile < 2; tile++) begin : gen_answer_twin
    CleanedBeforeAnswer :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.gen_answer[tile].fence_good |-> u_bench.covered_all[tile][0]) and
      (u_bench.gen_answer[tile].cmd_good |-> u_bench.cmd_covered_q[tile]) and
      (u_bench.gen_answer[tile].inbound_good |-> u_bench.covered_all[tile][1]));

    FailedAfterFatal :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.gen_answer[tile].done_failed |->
       u_bench.seq_fatal_valid_q && (u_bench.seq_fatal_epoch_q == u_bench.done_msg[tile].epoch)) and
      (u_bench.give_up_orig[tile] || u_bench.give_up_inbound[tile] |->
       u_bench.err_fatal[tile].valid && (u_bench.err_fatal[tile].severity == SevFatal) &&
       u_bench.err_fatal[tile].info[0]) and
      (u_bench.gen_answer[tile].fence_bad |-> u_bench.fatal_seen_q[tile][0]) and
      (u_bench.gen_answer[tile].cmd_bad |->
       u_bench.cmd_fatal_q[tile] || u_bench.fabric_failed_seen_q[tile]) and
      (u_bench.gen_answer[tile].inbound_bad |-> u_bench.fatal_seen_q[tile][1]));

    AnswerWithinBound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.fence_open_q[tile] |-> 32'(u_bench.answer_age_q[tile][0]) <= AnswerBound) and
      (u_bench.cmd_open_q[tile] |-> 32'(u_bench.answer_age_q[tile][1]) <= AnswerBound) and
      (u_bench.inbound_open_q[tile] |-> 32'(u_bench.answer_age_q[tile][2]) <= AnswerBound));
  end

  for (genvar tile = 0; tile < 2; tile++) begin : gen_message_twin
    NoUnexpectedMessage :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.err_unexpected[tile].valid |-> u_bench.stray_sent_q[tile] &&
      (u_bench.err_unexpected[tile].info[ErrInfoWidth-1:1] == u_bench.StrayAckBits));
  end

  // Counted on the bench's age of the failed broadcast's done
  FailedDoneDelivered :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.failed_wait_q && (u_bench.drops_q == '0) |->
    32'(u_bench.failed_age_q) <= u_bench.FailedDoneBound);

  // Count slots that give up while their tile reaches the sequencer, which fail the run at its
  // end. Tile 0 holds the sequencer, and tile 1 loses it only when silent.
  GiveUpOnlyWhenUnreachable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(u_bench.give_up_orig[0] || u_bench.give_up_inbound[0]) and
    (u_bench.give_up_orig[1] || u_bench.give_up_inbound[1] |-> u_bench.silent_q[1]))
  else reachable_give_ups++;

  NoBroadcastAfterAnswer :
  assert property (@(posedge clk) disable iff (!rst_n) u_bench.no_late_broadcast_o);

  FatalNamesMissing :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.seq_fatal.valid |->
    (u_bench.seq_fatal.severity == SevFatal) && u_bench.err_fatal[0].valid &&
    (u_bench.seq_fatal.info[1:0] != '0) &&
    (u_bench.seq_fatal.info[ErrInfoWidth-1-:EpochWidth] == u_bench.act_epoch) &&
    (u_bench.seq_fatal.info[0] || (u_bench.epoch_valid[0] &&
                                   !epoch_newer(u_bench.act_epoch, u_bench.epoch[0]))) &&
    (u_bench.seq_fatal.info[1] || (u_bench.epoch_valid[1] &&
                                   !epoch_newer(u_bench.act_epoch, u_bench.epoch[1]))));

  SequencerDoneAfterEveryTile :
  assert property (@(posedge clk) disable iff (!rst_n)
    (u_bench.seq_state == SeqDone) && !u_bench.seq_failed |->
    u_bench.all_reached(u_bench.epoch_valid, u_bench.epoch, u_bench.act_epoch));

  // Counted on the bench's age, since the cycles in which a flit waits do not count
  BroadcastProgress :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_bench.seq_state inside {SeqCollect, SeqRetx} |->
    32'(u_bench.broadcast_age_q) <= BroadcastBound);

endmodule
