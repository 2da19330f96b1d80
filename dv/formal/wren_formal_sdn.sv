// Shootdown proof of two tiles

module wren_formal_sdn
  import wren_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic            [           1:0] fence_new_i,
    input wren_fence_req_t [           1:0] fence_op_i,
    input logic            [           1:0] fence_rsp_ready_i,
    input logic            [           1:0] cmd_new_i,
    input wren_fence_req_t [           1:0] cmd_op_i,
    input logic            [           1:0] cmd_rsp_ready_i,
    input logic            [           1:0] inbound_new_i,
    input wren_fence_req_t [           1:0] inbound_op_i,
    input logic            [           1:0] fabric_go_i,
    input logic            [           1:0] fabric_failed_i,
    input logic            [           1:0] fabric_stray_i,
    input logic            [1:0][      3:0] clean_go_i,
    input logic            [           1:0] walk_hold_i,
    input logic            [           1:0] release_i,
    input logic            [           1:0] count_i,
    input logic            [           1:0] link_go_i,
    input logic            [           1:0] link_drop_i,
    input logic            [           1:0] silent_i
);

  logic [1:0] fence_once;
  logic [1:0] cmd_once;
  logic [1:0] cmd_after_ack;
  logic [1:0] inbound_once;
  logic [1:0] done_after_all;
  logic ack_for_broadcast;
  logic seq_done_after_all;
  logic [1:0] clean_once;
  logic [1:0] recovery_clean_once;
  logic broadcast_progress;
  logic [1:0] cleaned_before_answer;
  logic [1:0] failed_after_fatal;
  logic fatal_names_missing;
  logic [1:0] answer_within_bound;
  logic [1:0] no_unexpected;
  logic failed_done_delivered;
  logic no_late_broadcast;
  logic [1:0] fence_failed;
  logic [1:0] inbound_ok;
  logic [1:0] silenced;
  logic seq_failed;
  logic [1:0] fence_ok;
  logic [1:0] dropped;
  logic retransmit;
  logic [1:0] request_lost;
  logic [1:0] resent;
  logic kept_done;

  // Start the tasks after the boot from the state that a run with prompt handshakes and no
  // request, loss or hold reaches after the sequencer's boot and tile 1's sync. The proof script
  // simulates these cycles and takes their final state as the initial state.
`ifdef BOOTED
  localparam int unsigned BootCycles = `BOOTED;
`else
  localparam int unsigned BootCycles = 0;
`endif
  logic [6:0] boot_q = '0;
  logic booting;

  assign booting = 32'(boot_q) < BootCycles;

  always_ff @(posedge clk_i) begin
    if (booting) begin
      boot_q <= boot_q + 1'b1;
    end
  end

  wren_formal_sdn_bench u_bench (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .fence_new_i         (booting ? '0 : fence_new_i),
      .fence_op_i          (booting ? '0 : fence_op_i),
      .fence_rsp_ready_i   (booting ? '1 : fence_rsp_ready_i),
      .cmd_new_i           (booting ? '0 : cmd_new_i),
      .cmd_op_i            (booting ? '0 : cmd_op_i),
      .cmd_rsp_ready_i     (booting ? '1 : cmd_rsp_ready_i),
      .inbound_new_i       (booting ? '0 : inbound_new_i),
      .inbound_op_i        (booting ? '0 : inbound_op_i),
      .fabric_go_i         (booting ? '1 : fabric_go_i),
      .fabric_failed_i     (booting ? '0 : fabric_failed_i),
      .fabric_stray_i      (booting ? '0 : fabric_stray_i),
      .clean_go_i          (booting ? '1 : clean_go_i),
      .walk_hold_i         (booting ? '0 : walk_hold_i),
      .release_i           (booting ? '0 : release_i),
      .count_i             (booting ? '0 : count_i),
      .link_go_i           (booting ? '1 : link_go_i),
      .link_drop_i         (booting ? '0 : link_drop_i),
      .silent_i            (booting ? '0 : silent_i),
      .fence_once_o        (fence_once),
      .cmd_once_o          (cmd_once),
      .cmd_after_ack_o     (cmd_after_ack),
      .inbound_once_o      (inbound_once),
      .done_after_all_o    (done_after_all),
      .ack_for_broadcast_o (ack_for_broadcast),
      .seq_done_after_all_o(seq_done_after_all),
      .clean_once_o         (clean_once),
      .recovery_clean_once_o(recovery_clean_once),
      .broadcast_progress_o (broadcast_progress),
      .cleaned_before_answer_o(cleaned_before_answer),
      .failed_after_fatal_o (failed_after_fatal),
      .fatal_names_missing_o(fatal_names_missing),
      .answer_within_bound_o(answer_within_bound),
      .no_unexpected_o     (no_unexpected),
      .failed_done_delivered_o(failed_done_delivered),
      .no_late_broadcast_o (no_late_broadcast),
      .fence_ok_o          (fence_ok),
      .fence_failed_o      (fence_failed),
      .dropped_o           (dropped),
      .retransmit_o        (retransmit),
      .request_lost_o      (request_lost),
      .resent_o            (resent),
      .kept_done_o         (kept_done),
      .inbound_ok_o        (inbound_ok),
      .silenced_o          (silenced),
      .seq_failed_o        (seq_failed)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Note a retransmission, a flit lost from tile 0, a request of tile 1 sent again after one was
  // lost, and a kept done sent again, for the cover statements. Only cycles after the boot count,
  // so that the boot state meets none of the covers.
  logic retransmit_seen_q = 1'b0;
  logic lost_from_sequencer_q = 1'b0;
  logic request_lost_q = 1'b0;
  logic resent_after_loss_q = 1'b0;
  logic kept_done_seen_q = 1'b0;
  always_ff @(posedge clk_i) begin
    if (!booting) begin
      if (retransmit) begin
        retransmit_seen_q <= 1'b1;
      end
      if (dropped[0]) begin
        lost_from_sequencer_q <= 1'b1;
      end
      if (request_lost[1]) begin
        request_lost_q <= 1'b1;
      end
      if (request_lost_q && resent[1]) begin
        resent_after_loss_q <= 1'b1;
      end
      if (kept_done) begin
        kept_done_seen_q <= 1'b1;
      end
    end
  end

  // Only fences on tile 0, with no hold, so that the cover task reaches a fence's answer soon
`ifdef ANSWER
  always_comb begin
    assume (fence_new_i[1] == 1'b0);
    assume (cmd_new_i == '0);
    assume (inbound_new_i == '0);
    assume (walk_hold_i == '0);
    assume (release_i == '0);
    assume (count_i == '0);
  end
`endif

  // Only fences on tile 1 in the remote tasks, since the answer task covers tile 0
`ifdef REMOTE
  always_comb begin
    assume (fence_new_i[0] == 1'b0);
  end
`endif

  // Only fences on tile 0 in the answer task, and while tile 1 may fall silent
`ifdef LOCAL
  always_comb begin
    assume (fence_new_i[1] == 1'b0);
  end
`endif
`ifdef SILENT
  always_comb begin
    assume (fence_new_i[1] == 1'b0);
  end
`endif

  // Check the properties, the recovery flush in a task of its own
`ifdef RECOVERY
  always_comb begin
    if (rst_ni) begin
      RecoveryCleanedOnce : assert (recovery_clean_once == '1);
    end
  end
`else
  always_comb begin
    if (rst_ni) begin
      FenceAnsweredOnce : assert (fence_once == '1);
      CommandAnsweredOnce : assert (cmd_once == '1);
      CommandAfterItsAck : assert (cmd_after_ack == '1);
      InboundAckedOnce : assert (inbound_once == '1);
      DoneAfterEveryTile : assert (done_after_all == '1);
      AckCountedForItsBroadcast : assert (ack_for_broadcast);
      SequencerDoneAfterEveryTile : assert (seq_done_after_all);
      RetransmissionCleanedOnce : assert (clean_once == '1);
      BroadcastProgress : assert (broadcast_progress);
      CleanedBeforeAnswer : assert (cleaned_before_answer == '1);
      FailedAfterFatal : assert (failed_after_fatal == '1);
      FatalNamesMissing : assert (fatal_names_missing);
      AnswerWithinBound : assert (answer_within_bound == '1);
      NoUnexpectedMessage : assert (no_unexpected == '1);
      FailedDoneDelivered : assert (failed_done_delivered);
      NoBroadcastAfterAnswer : assert (no_late_broadcast);
    end
  end
`endif

  // Reachability of the interesting cases
  always_comb begin
    if (rst_ni) begin
`ifdef REMOTE_COVER
      RemoteFenceOk : cover (fence_ok[1]);
      RemoteFenceRetransmitted : cover (fence_ok[1] && retransmit_seen_q);
      RemoteFenceBroadcastLost : cover (fence_ok[1] && lost_from_sequencer_q);
      RemoteFenceRequestLost : cover (fence_ok[1] && resent_after_loss_q);
      RemoteFenceKeptDone : cover (fence_ok[1] && kept_done_seen_q);
`elsif SILENT_COVER
      SequencerFailed : cover (seq_failed);
      FenceFailed : cover (fence_failed[0]);
`else
      FenceOk : cover (fence_ok != '0);
      FlitDropped : cover (dropped != '0);
      Retransmitted : cover (retransmit);
`endif
    end
  end

endmodule
