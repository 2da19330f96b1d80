// Shootdown engines of two tiles

module wren_formal_sdn_bench
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgFormal,
    parameter int unsigned Timeout = 6,
    parameter int unsigned Retries = 1,
    parameter int unsigned DropBudget = 1,
    parameter int unsigned MaxWait = 2,
    parameter int unsigned BroadcastBound = 24,
    parameter int unsigned AnswerBound =
        (Retries + 1) * (4 * Cfg.num_tiles + 3) * 2 * (Retries + 2) * (Timeout + 1) + 4 +
        Cfg.sdn_hold_limit + 34 * Cfg.num_tiles + 72,
    parameter int unsigned FailedDoneBound = 24,
    parameter bit Prompt = 1'b0,
    parameter logic [1:0] SilentTiles = 2'b00
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Choices of the environment, any value is legal
    input  logic            [           1:0] fence_new_i,
    input  wren_fence_req_t [           1:0] fence_op_i,
    input  logic            [           1:0] fence_rsp_ready_i,
    input  logic            [           1:0] cmd_new_i,
    input  wren_fence_req_t [           1:0] cmd_op_i,
    input  logic            [           1:0] cmd_rsp_ready_i,
    input  logic            [           1:0] inbound_new_i,
    input  wren_fence_req_t [           1:0] inbound_op_i,
    input  logic            [           1:0] fabric_go_i,
    input  logic            [           1:0] fabric_failed_i,
    input  logic            [           1:0] fabric_stray_i,
    input  logic            [1:0][      3:0] clean_go_i,
    input  logic            [           1:0] walk_hold_i,
    input  logic            [           1:0] release_i,
    input  logic            [           1:0] count_i,
    input  logic            [           1:0] link_go_i,
    input  logic            [           1:0] link_drop_i,
    input  logic            [           1:0] silent_i,
    // Properties, each high when it holds
    output logic            [           1:0] fence_once_o,
    output logic            [           1:0] cmd_once_o,
    output logic            [           1:0] cmd_after_ack_o,
    output logic            [           1:0] inbound_once_o,
    output logic            [           1:0] done_after_all_o,
    output logic                             ack_for_broadcast_o,
    output logic                             seq_done_after_all_o,
    output logic            [           1:0] clean_once_o,
    output logic            [           1:0] recovery_clean_once_o,
    output logic                             broadcast_progress_o,
    output logic            [           1:0] cleaned_before_answer_o,
    output logic            [           1:0] failed_after_fatal_o,
    output logic                             fatal_names_missing_o,
    output logic            [           1:0] answer_within_bound_o,
    output logic            [           1:0] no_unexpected_o,
    output logic                             failed_done_delivered_o,
    output logic                             no_late_broadcast_o,
    // Events for cover statements
    output logic            [           1:0] fence_ok_o,
    output logic            [           1:0] fence_failed_o,
    output logic            [           1:0] dropped_o,
    output logic                             retransmit_o,
    output logic            [           1:0] request_lost_o,
    output logic            [           1:0] resent_o,
    output logic                             kept_done_o,
    output logic            [           1:0] inbound_ok_o,
    output logic            [           1:0] silenced_o,
    output logic                             seq_failed_o
);

  localparam int unsigned NumTiles = 2;

  // Choices as the bench uses them. A prompt bench answers every handshake in the cycle it is
  // offered and runs fences only, which keeps the deeper sequences within the time limit.
  logic [1:0] fence_rsp_go;
  logic [1:0] cmd_new;
  logic [1:0] cmd_rsp_go;
  logic [1:0] inbound_new;
  logic [1:0] fabric_go;
  logic [1:0] fabric_stray;
  logic [1:0][3:0] clean_go;
  logic [1:0] walk_hold;
  logic [1:0] release_valid;
  logic [1:0] count_valid;
  logic [1:0] link_go;
  logic [1:0] silent_now;

  assign fence_rsp_go = Prompt ? '1 : fence_rsp_ready_i;
  assign cmd_new = Prompt ? '0 : cmd_new_i;
  assign cmd_rsp_go = Prompt ? '1 : cmd_rsp_ready_i;
  assign inbound_new = Prompt ? '0 : inbound_new_i;
  assign fabric_go = Prompt ? '1 : fabric_go_i;
  assign fabric_stray = Prompt ? '0 : fabric_stray_i;
  assign clean_go = Prompt ? '1 : clean_go_i;
  assign walk_hold = Prompt ? '0 : walk_hold_i;
  assign release_valid = Prompt ? '0 : release_i;
  assign count_valid = Prompt ? '0 : count_i;
  assign link_go = Prompt ? '1 : link_go_i;
  assign silent_now = silent_i & SilentTiles;
  localparam int unsigned WaitWidth = $clog2(MaxWait + 1);
  localparam int unsigned AgeWidth = $clog2(BroadcastBound + 2);
  localparam logic [WaitWidth-1:0] WaitLimit = WaitWidth'(MaxWait);

  // Sequencer and slot state codes, as in wren_sdn_seq and wren_sdn_slots
  localparam logic [2:0] SeqCollect = 3'd3;
  localparam logic [2:0] SeqRetx = 3'd4;
  localparam logic [2:0] SeqDone = 3'd5;
  localparam logic [1:0] SlotWait = 2'd1;
  localparam int unsigned Originator = 0;
  localparam int unsigned Inbound = 1;
  localparam logic [ErrInfoWidth-2:0] StrayAckBits = (ErrInfoWidth - 1)'(1) << 9;

  wren_ctrl_t ctrl;

  logic [NumTiles-1:0] fence_valid;
  logic [NumTiles-1:0] fence_ready;
  wren_fence_req_t [NumTiles-1:0] fence_req;
  logic [NumTiles-1:0] fence_rsp_valid;
  logic [NumTiles-1:0] fence_rsp_ready;
  wren_fence_rsp_t [NumTiles-1:0] fence_rsp;
  logic [NumTiles-1:0] cmd_valid;
  logic [NumTiles-1:0] cmd_ready;
  wren_fence_req_t [NumTiles-1:0] cmd_req;
  logic [NumTiles-1:0] cmd_rsp_valid;
  logic [NumTiles-1:0] cmd_rsp_ready;
  wren_fence_rsp_t [NumTiles-1:0] cmd_rsp;
  logic [NumTiles-1:0] out_valid;
  logic [NumTiles-1:0] out_ready;
  wren_cluster_tag_t [NumTiles-1:0] out_tag;
  logic [NumTiles-1:0] out_ack;
  wren_cluster_tag_t [NumTiles-1:0] out_ack_tag;
  logic [NumTiles-1:0] out_ack_failed;
  logic [NumTiles-1:0] out_ack_own;
  logic [NumTiles-1:0] out_ack_own_failed;
  logic [NumTiles-1:0] stray_sent_q;
  logic [NumTiles-1:0] in_valid;
  logic [NumTiles-1:0] in_ready;
  wren_fence_req_t [NumTiles-1:0] in_req;
  logic [NumTiles-1:0] in_ack;
  logic [NumTiles-1:0] in_ack_failed;
  logic [NumTiles-1:0] tx_valid;
  logic [NumTiles-1:0] tx_ready;
  wren_inv_msg_t [NumTiles-1:0] tx_msg;
  logic [NumTiles-1:0] rx_valid;
  wren_inv_msg_t [NumTiles-1:0] rx_msg;
  logic [NumTiles-1:0][EpochWidth-1:0] epoch;
  logic [NumTiles-1:0] epoch_valid;
  logic [NumTiles-1:0] l2_clean_valid;
  logic [NumTiles-1:0] l2_clean_ready;
  logic [NumTiles-1:0] l2_clean_done;
  logic [NumTiles-1:0] pwc_inv_valid;
  logic [NumTiles-1:0] pwc_inv_done;
  logic [NumTiles-1:0] mark_valid;
  logic [NumTiles-1:0] mark_done;
  logic [NumTiles-1:0] retransmit;
  logic [NumTiles-1:0] l1_clean_valid;
  logic [NumTiles-1:0] l1_clean_start;
  wren_l1_clean_t [NumTiles-1:0] l1_clean;
  wren_l2_clean_t [NumTiles-1:0] l2_clean;
  wren_inv_op_t [NumTiles-1:0] pwc_inv;
  wren_inv_op_t [NumTiles-1:0] mark_op;
  logic [NumTiles-1:0][EpochWidth-1:0] mark_epoch;
  wren_err_t [NumTiles-1:0] err_fatal;
  wren_err_t [NumTiles-1:0] err_unexpected;

  // Shootdown timeout and retry limit as the registers set them
  always_comb begin
    ctrl = '0;
    ctrl.sdn_timeout = TimeoutWidth'(Timeout);
    ctrl.sdn_retries = RetryWidth'(Retries);
    ctrl.miss_timeout = TimeoutWidth'(Cfg.miss_timeout);
    ctrl.miss_retries = RetryWidth'(Cfg.miss_retries);
    ctrl.walk_restart_limit = RetryWidth'(Cfg.walk_restart_limit);
    ctrl.fabric_timeout = FabricTimeoutWidth'(Cfg.fabric_timeout);
  end

  // Keep the operand fields that steer the cleaning, and one address and ASID bit
  function automatic wren_fence_req_t narrow(wren_fence_req_t request);
    wren_fence_req_t result;
    result = '0;
    result.kind = request.kind;
    result.use_addr = request.use_addr;
    result.use_id = request.use_id;
    result.addr[PageOffsetWidth] = request.addr[PageOffsetWidth];
    result.asid[0] = request.asid[0];
    return result;
  endfunction

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_tile
    logic fence_wait_rsp;
    logic [WaitWidth-1:0] fence_rsp_wait_q;
    logic [WaitWidth-1:0] cmd_rsp_wait_q;
    logic [WaitWidth-1:0] out_wait_q;
    logic out_pending_q;
    wren_cluster_tag_t own_tag_q;
    wren_cluster_tag_t earlier_tag_q;
    logic [WaitWidth-1:0] ack_wait_q;
    logic mark_pending_q;
    logic [WaitWidth-1:0] mark_wait_q;
    logic [WaitWidth-1:0] slice_wait_q;
    logic slice_pending_q;
    logic [WaitWidth-1:0] slice_done_wait_q;
    logic pwc_pending_q;
    logic [WaitWidth-1:0] pwc_wait_q;

    wren_sdn #(
        .Cfg(Cfg)
    ) u_sdn (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .tile_id_i               (TileWidth'(tile)),
        .fence_valid_i           (fence_valid[tile]),
        .fence_ready_o           (fence_ready[tile]),
        .fence_i                 (fence_req[tile]),
        .fence_rsp_valid_o       (fence_rsp_valid[tile]),
        .fence_rsp_ready_i       (fence_rsp_ready[tile]),
        .fence_rsp_o             (fence_rsp[tile]),
        .resync_i                (1'b0),
        .cmd_valid_i             (cmd_valid[tile]),
        .cmd_ready_o             (cmd_ready[tile]),
        .cmd_i                   (cmd_req[tile]),
        .cmd_rsp_valid_o         (cmd_rsp_valid[tile]),
        .cmd_rsp_ready_i         (cmd_rsp_ready[tile]),
        .cmd_rsp_o               (cmd_rsp[tile]),
        .cluster_out_valid_o     (out_valid[tile]),
        .cluster_out_ready_i     (out_ready[tile]),
        .cluster_out_o           (),
        .cluster_out_tag_o       (out_tag[tile]),
        .cluster_out_ack_i       (out_ack[tile]),
        .cluster_out_ack_tag_i   (out_ack_tag[tile]),
        .cluster_out_ack_failed_i(out_ack_failed[tile]),
        .cluster_in_valid_i      (in_valid[tile]),
        .cluster_in_ready_o      (in_ready[tile]),
        .cluster_in_i            (in_req[tile]),
        .cluster_in_ack_o        (in_ack[tile]),
        .cluster_in_ack_failed_o (in_ack_failed[tile]),
        .inv_tx_valid_o          (tx_valid[tile]),
        .inv_tx_ready_i          (tx_ready[tile]),
        .inv_tx_o                (tx_msg[tile]),
        .inv_rx_valid_i          (rx_valid[tile]),
        .inv_rx_i                (rx_msg[tile]),
        .epoch_o                 (epoch[tile]),
        .epoch_valid_o           (epoch_valid[tile]),
        .accept_o                (),
        .l1i_clean_valid_o       (l1_clean_valid[tile]),
        .l1d_clean_valid_o       (),
        .l1_clean_start_o        (l1_clean_start[tile]),
        .l1_clean_o              (l1_clean[tile]),
        .l2_clean_valid_o        (l2_clean_valid[tile]),
        .l2_clean_ready_i        (l2_clean_ready[tile]),
        .l2_clean_o              (l2_clean[tile]),
        .l2_clean_done_i         (l2_clean_done[tile]),
        .pwc_inv_valid_o         (pwc_inv_valid[tile]),
        .pwc_inv_o               (pwc_inv[tile]),
        .pwc_inv_done_i          (pwc_inv_done[tile]),
        .mark_valid_o            (mark_valid[tile]),
        .mark_o                  (mark_op[tile]),
        .mark_epoch_o            (mark_epoch[tile]),
        .mark_done_i             (mark_done[tile]),
        .walk_hold_i             (walk_hold[tile]),
        .hold_marked_i           (walk_hold[tile]),
        .walk_held_o             (),
        .irelease_valid_i        (release_valid[tile]),
        .irelease_epoch_i        (epoch[tile]),
        .irelease_count_i        (ReleaseCountWidth'(1)),
        .drelease_valid_i        (1'b0),
        .drelease_epoch_i        ('0),
        .drelease_count_i        ('0),
        .held_valid_i            (count_valid[tile]),
        .held_count_i            (HoldCountWidth'(1)),
        .held_epoch_i            (epoch[tile]),
        .ctrl_i                  (ctrl),
        .err_retry_o             (),
        .err_fatal_o             (err_fatal[tile]),
        .err_unexpected_o        (err_unexpected[tile]),
        .shootdown_event_o       (),
        .retransmit_event_o      (retransmit[tile])
    );

    // Hold each core request until it is taken
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fence_valid[tile] <= 1'b0;
        fence_req[tile] <= '0;
        cmd_valid[tile] <= 1'b0;
        cmd_req[tile] <= '0;
        in_valid[tile] <= 1'b0;
        in_req[tile] <= '0;
      end else begin
        if (fence_valid[tile] ? fence_ready[tile] : fence_new_i[tile]) begin
          fence_valid[tile] <= !fence_valid[tile];
          fence_req[tile] <= narrow(fence_op_i[tile]);
        end
        if (cmd_valid[tile] ? cmd_ready[tile] : cmd_new[tile]) begin
          cmd_valid[tile] <= !cmd_valid[tile];
          cmd_req[tile] <= narrow(cmd_op_i[tile]);
        end
        if (in_valid[tile] ? in_ready[tile] : inbound_new[tile]) begin
          in_valid[tile] <= !in_valid[tile];
          in_req[tile] <= narrow(inbound_op_i[tile]);
        end
      end
    end

    // Take responses after at most MaxWait cycles
    assign fence_wait_rsp = fence_rsp_valid[tile] && !fence_rsp_ready[tile];
    assign fence_rsp_ready[tile] = fence_rsp_go[tile] || (fence_rsp_wait_q == WaitLimit);
    assign cmd_rsp_ready[tile] = cmd_rsp_go[tile] || (cmd_rsp_wait_q == WaitLimit);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fence_rsp_wait_q <= '0;
        cmd_rsp_wait_q <= '0;
      end else begin
        fence_rsp_wait_q <= fence_wait_rsp ? fence_rsp_wait_q + 1'b1 : '0;
        cmd_rsp_wait_q <= (cmd_rsp_valid[tile] && !cmd_rsp_ready[tile]) ?
            cmd_rsp_wait_q + 1'b1 : '0;
      end
    end

    // Fabric side of the cluster port, acknowledging each outbound invalidate once with its
    // tag. A stray ack, when chosen, names the tag on offer before its handshake, the previous
    // invalidate's while one waits, or else the last one's, so it never names a waiting
    // invalidate after its handshake.
    assign out_ready[tile] = fabric_go[tile] || (out_wait_q == WaitLimit);
    assign out_ack_own[tile] = out_pending_q && (fabric_go[tile] || (ack_wait_q == WaitLimit));
    assign out_ack_own_failed[tile] = out_ack_own[tile] && fabric_failed_i[tile];
    assign out_ack[tile] = out_ack_own[tile] || fabric_stray[tile];
    assign out_ack_failed[tile] = out_ack[tile] && fabric_failed_i[tile];
    assign out_ack_tag[tile] = out_ack_own[tile] ? own_tag_q :
        (out_valid[tile] && !out_ready[tile]) ? out_tag[tile] :
        out_pending_q ? earlier_tag_q : own_tag_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_wait_q <= '0;
        out_pending_q <= 1'b0;
        own_tag_q <= '0;
        earlier_tag_q <= '0;
        ack_wait_q <= '0;
        stray_sent_q[tile] <= 1'b0;
      end else begin
        out_wait_q <= (out_valid[tile] && !out_ready[tile]) ? out_wait_q + 1'b1 : '0;
        if (out_valid[tile] && out_ready[tile]) begin
          out_pending_q <= 1'b1;
          own_tag_q <= out_tag[tile];
          earlier_tag_q <= own_tag_q;
        end else if (out_ack_own[tile]) begin
          out_pending_q <= 1'b0;
        end
        ack_wait_q <= (out_pending_q && !out_ack_own[tile]) ? ack_wait_q + 1'b1 : '0;
        if (fabric_stray[tile] && !out_ack_own[tile]) begin
          stray_sent_q[tile] <= 1'b1;
        end
      end
    end

    // Walk marking, slice and walk cache cleaning, each done within MaxWait cycles
    assign mark_done[tile] = mark_pending_q && (clean_go[tile][0] || (mark_wait_q == WaitLimit));
    assign l2_clean_ready[tile] = clean_go[tile][1] || (slice_wait_q == WaitLimit);
    assign l2_clean_done[tile] = slice_pending_q &&
        (clean_go[tile][2] || (slice_done_wait_q == WaitLimit));
    assign pwc_inv_done[tile] = pwc_pending_q && (clean_go[tile][3] || (pwc_wait_q == WaitLimit));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mark_pending_q <= 1'b0;
        mark_wait_q <= '0;
        slice_wait_q <= '0;
        slice_pending_q <= 1'b0;
        slice_done_wait_q <= '0;
        pwc_pending_q <= 1'b0;
        pwc_wait_q <= '0;
      end else begin
        if (mark_valid[tile]) begin
          mark_pending_q <= 1'b1;
        end else if (mark_done[tile]) begin
          mark_pending_q <= 1'b0;
        end
        mark_wait_q <= (mark_pending_q && !mark_done[tile]) ? mark_wait_q + 1'b1 : '0;

        slice_wait_q <= (l2_clean_valid[tile] && !l2_clean_ready[tile]) ?
            slice_wait_q + 1'b1 : '0;
        if (l2_clean_valid[tile] && l2_clean_ready[tile]) begin
          slice_pending_q <= 1'b1;
        end else if (l2_clean_done[tile]) begin
          slice_pending_q <= 1'b0;
        end
        slice_done_wait_q <= (slice_pending_q && !l2_clean_done[tile]) ?
            slice_done_wait_q + 1'b1 : '0;

        if (pwc_inv_valid[tile]) begin
          pwc_pending_q <= 1'b1;
        end else if (pwc_inv_done[tile]) begin
          pwc_pending_q <= 1'b0;
        end
        pwc_wait_q <= (pwc_pending_q && !pwc_inv_done[tile]) ? pwc_wait_q + 1'b1 : '0;
      end
    end
  end

  // Ring of two, one register per direction, each flit delivered or dropped within MaxWait
  // cycles. A flit from one tile always goes to the other, since a tile keeps its own unicasts
  // and the other tile removes a broadcast that has gone round.
  logic [NumTiles-1:0] link_valid_q;
  wren_inv_msg_t [NumTiles-1:0] link_q;
  logic [NumTiles-1:0][WaitWidth-1:0] link_wait_q;
  logic [NumTiles-1:0] link_leave;
  logic [NumTiles-1:0] link_drop;
  logic [$clog2(DropBudget+2)-1:0] drops_q;

  logic [NumTiles-1:0] silent_q;
  logic [NumTiles-1:0] silent;

  // Lose every flit of a tile from the cycle in which it falls silent, outside the drop budget
  assign silent = silent_q | silent_now;

  for (genvar from = 0; from < NumTiles; from++) begin : gen_link
    localparam int unsigned To = 1 - from;

    assign link_leave[from] = link_valid_q[from] &&
        (link_go[from] || (link_wait_q[from] == WaitLimit));
    assign link_drop[from] = link_leave[from] && link_drop_i[from] &&
        (32'(drops_q) < DropBudget) && !((from == 1) && link_drop[0]);
    assign tx_ready[from] = !link_valid_q[from] || link_leave[from];
    assign rx_valid[To] = link_leave[from] && !link_drop[from] && !silent[from];
    assign rx_msg[To] = link_q[from];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_valid_q[from] <= 1'b0;
        link_q[from] <= '0;
        link_wait_q[from] <= '0;
      end else begin
        if (tx_ready[from]) begin
          link_valid_q[from] <= tx_valid[from];
          link_q[from] <= tx_msg[from];
        end
        link_wait_q[from] <= (link_valid_q[from] && !link_leave[from]) ?
            link_wait_q[from] + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q  <= '0;
      silent_q <= '0;
    end else begin
      if (link_drop != '0) begin
        drops_q <= drops_q + 1'b1;
      end
      silent_q <= silent;
    end
  end

  // Sequencer state seen by the checks
  logic [2:0] seq_state;
  logic seq_failed;
  logic [EpochWidth-1:0] seq_epoch;
  logic [EpochWidth-1:0] act_epoch;
  logic [NumTiles-1:0] ack_set;

  assign seq_state = gen_tile[0].u_sdn.u_seq.state_q;
  assign seq_failed = gen_tile[0].u_sdn.u_seq.failed_q;
  assign seq_epoch = gen_tile[0].u_sdn.u_seq.epoch_q;
  assign act_epoch = gen_tile[0].u_sdn.u_seq.act_epoch_q;
  assign ack_set = gen_tile[0].u_sdn.u_seq.ack_set;

  // Slot and cleaning state of each tile
  logic [NumTiles-1:0] done_match_orig;
  logic [NumTiles-1:0] done_match_inbound;
  logic [NumTiles-1:0] orig_waiting;
  logic [NumTiles-1:0] inbound_waiting;
  wren_inv_msg_t [NumTiles-1:0] done_msg;
  logic [NumTiles-1:0] clean_finish;
  logic [NumTiles-1:0][EpochWidth-1:0] clean_epoch;
  logic [NumTiles-1:0] clean_start;
  logic [NumTiles-1:0] start_recovery;
  logic [NumTiles-1:0] recovery_q;

  assign done_match_orig[0] = gen_tile[0].u_sdn.u_slots.done_match[Originator];
  assign done_match_orig[1] = gen_tile[1].u_sdn.u_slots.done_match[Originator];
  assign done_match_inbound[0] = gen_tile[0].u_sdn.u_slots.done_match[Inbound];
  assign done_match_inbound[1] = gen_tile[1].u_sdn.u_slots.done_match[Inbound];
  assign orig_waiting[0] = gen_tile[0].u_sdn.u_slots.state_q[Originator] == SlotWait;
  assign orig_waiting[1] = gen_tile[1].u_sdn.u_slots.state_q[Originator] == SlotWait;
  assign inbound_waiting[0] = gen_tile[0].u_sdn.u_slots.state_q[Inbound] == SlotWait;
  assign inbound_waiting[1] = gen_tile[1].u_sdn.u_slots.state_q[Inbound] == SlotWait;
  assign done_msg[0] = gen_tile[0].u_sdn.u_slots.done_i;
  assign done_msg[1] = gen_tile[1].u_sdn.u_slots.done_i;
  assign clean_finish[0] = gen_tile[0].u_sdn.u_clean.finish;
  assign clean_finish[1] = gen_tile[1].u_sdn.u_clean.finish;
  assign clean_epoch[0] = gen_tile[0].u_sdn.u_clean.clean_epoch_q;
  assign clean_epoch[1] = gen_tile[1].u_sdn.u_clean.clean_epoch_q;
  assign clean_start[0] = gen_tile[0].u_sdn.u_clean.start_valid &&
      !gen_tile[0].u_sdn.u_clean.start_duplicate;
  assign clean_start[1] = gen_tile[1].u_sdn.u_clean.start_valid &&
      !gen_tile[1].u_sdn.u_clean.start_duplicate;
  assign start_recovery[0] = gen_tile[0].u_sdn.u_clean.start_recovery;
  assign start_recovery[1] = gen_tile[1].u_sdn.u_clean.start_recovery;

  // Note whether the cleaning in progress is the sequencer's recovery flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (clean_start[tile]) begin
          recovery_q[tile] <= start_recovery[tile];
        end
      end
    end
  end

  // Every tile holds an epoch at least as new as the given one
  function automatic logic all_reached(logic [NumTiles-1:0] valid,
                                       logic [NumTiles-1:0][EpochWidth-1:0] tile_epoch,
                                       logic [EpochWidth-1:0] target);
    logic reached;
    reached = 1'b1;
    for (int tile = 0; tile < NumTiles; tile++) begin
      reached &= valid[tile] && !epoch_newer(target, tile_epoch[tile]);
    end
    return reached;
  endfunction

  // Outstanding requests and the sequencer epoch when each was taken
  logic [NumTiles-1:0] fence_open_q;
  logic [NumTiles-1:0] cmd_open_q;
  logic [NumTiles-1:0] inbound_open_q;
  logic [NumTiles-1:0][EpochWidth-1:0] orig_floor_q;
  logic [NumTiles-1:0][EpochWidth-1:0] inbound_floor_q;
  logic [NumTiles-1:0] cmd_acked_q;
  logic [NumTiles-1:0] fence_take;
  logic [NumTiles-1:0] cmd_take;
  logic [NumTiles-1:0] inbound_take;
  logic [NumTiles-1:0] fence_end;
  logic [NumTiles-1:0] cmd_end;

  assign fence_take = fence_valid & fence_ready;
  assign cmd_take = cmd_valid & cmd_ready;
  assign inbound_take = in_valid & in_ready;
  assign fence_end = fence_rsp_valid & fence_rsp_ready;
  assign cmd_end = cmd_rsp_valid & cmd_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_open_q <= '0;
      cmd_open_q <= '0;
      cmd_acked_q <= '0;
      inbound_open_q <= '0;
      orig_floor_q <= '0;
      inbound_floor_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (fence_take[tile] || cmd_take[tile]) begin
          orig_floor_q[tile] <= seq_epoch;
        end
        if (inbound_take[tile]) begin
          inbound_floor_q[tile] <= seq_epoch;
        end

        if (fence_take[tile]) begin
          fence_open_q[tile] <= 1'b1;
        end else if (fence_end[tile]) begin
          fence_open_q[tile] <= 1'b0;
        end
        if (cmd_take[tile]) begin
          cmd_open_q[tile] <= 1'b1;
        end else if (cmd_end[tile]) begin
          cmd_open_q[tile] <= 1'b0;
        end
        if (cmd_take[tile]) begin
          cmd_acked_q[tile] <= 1'b0;
        end else if (out_ack_own[tile]) begin
          cmd_acked_q[tile] <= 1'b1;
        end
        if (inbound_take[tile]) begin
          inbound_open_q[tile] <= 1'b1;
        end else if (in_ack[tile]) begin
          inbound_open_q[tile] <= 1'b0;
        end
      end
    end
  end

  // Properties
  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_check
    // One response per request, and no second request before it
    assign fence_once_o[tile] = (!fence_rsp_valid[tile] || fence_open_q[tile]) &&
        !(fence_take[tile] && fence_open_q[tile]);
    assign cmd_once_o[tile] = (!cmd_rsp_valid[tile] || cmd_open_q[tile]) &&
        !(cmd_take[tile] && cmd_open_q[tile]);

    // A command is answered only after the fabric's own ack of its invalidate, since that ack
    // comes well within the fabric timeout
    assign cmd_after_ack_o[tile] = !cmd_rsp_valid[tile] || cmd_acked_q[tile];
    assign inbound_once_o[tile] = (!in_ack[tile] || inbound_open_q[tile]) &&
        !(inbound_take[tile] && inbound_open_q[tile]);

    // A done with StatusOk completes a request only once every tile has applied a broadcast
    // started after the request was taken
    assign done_after_all_o[tile] =
        (!(done_match_orig[tile] && orig_waiting[tile] && (done_msg[tile].status == StatusOk)) ||
         (epoch_newer(done_msg[tile].epoch, orig_floor_q[tile]) &&
          all_reached(epoch_valid, epoch, done_msg[tile].epoch))) &&
        (!(done_match_inbound[tile] && inbound_waiting[tile] &&
           (done_msg[tile].status == StatusOk)) ||
         (epoch_newer(done_msg[tile].epoch, inbound_floor_q[tile]) &&
          all_reached(epoch_valid, epoch, done_msg[tile].epoch)));

    // A retransmitted broadcast is acknowledged again but never cleaned twice, checked apart
    // for the recovery flush
    assign clean_once_o[tile] = !clean_finish[tile] || recovery_q[tile] ||
        !(epoch_valid[tile] && (clean_epoch[tile] == epoch[tile]));
    assign recovery_clean_once_o[tile] = !clean_finish[tile] || !recovery_q[tile] ||
        !(epoch_valid[tile] && (clean_epoch[tile] == epoch[tile]));

    assign fence_ok_o[tile] = fence_end[tile] && (fence_rsp[tile].status == StatusOk);
    assign fence_failed_o[tile] = fence_end[tile] && (fence_rsp[tile].status == StatusFailed);
  end

  // The sequencer counts an acknowledgement only from a tile that holds the broadcast's epoch
  always_comb begin
    ack_for_broadcast_o = 1'b1;
    if ((seq_state == SeqCollect) || (seq_state == SeqRetx)) begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (ack_set[tile] && !(epoch_valid[tile] && (epoch[tile] == act_epoch))) begin
          ack_for_broadcast_o = 1'b0;
        end
      end
    end
  end

  // A broadcast that did not fail ends only after every tile applied it
  assign seq_done_after_all_o = !((seq_state == SeqDone) && !seq_failed) ||
      all_reached(epoch_valid, epoch, act_epoch);

  // Every broadcast ends with a done or a failure within BroadcastBound cycles, not counting
  // the cycles in which a flit of the sequencer waits for the ring, since those hold its timer
  logic [AgeWidth-1:0] broadcast_age_q;
  logic seq_unsent;

  assign seq_unsent = gen_tile[0].u_sdn.u_seq.unsent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broadcast_age_q <= '0;
    end else if ((seq_state != SeqCollect) && (seq_state != SeqRetx)) begin
      broadcast_age_q <= '0;
    end else if (!seq_unsent && (32'(broadcast_age_q) <= BroadcastBound)) begin
      broadcast_age_q <= broadcast_age_q + 1'b1;
    end
  end

  assign broadcast_progress_o = 32'(broadcast_age_q) <= BroadcastBound;

  // Operands of the request open on each slot of each tile
  localparam int unsigned NumSlots = 2;
  localparam int unsigned AnswerAgeWidth = $clog2(AnswerBound + 2);

  function automatic wren_inv_op_t to_op(wren_fence_req_t request);
    wren_inv_op_t op;
    op = '0;
    op.kind = request.kind;
    op.use_addr = request.use_addr;
    op.use_id = request.use_id;
    op.vpn = request.addr[PageOffsetWidth+:VpnWidth];
    op.asid = request.asid;
    op.vmid = request.vmid;
    return op;
  endfunction

  function automatic logic covers(wren_inv_op_t clean, wren_inv_op_t request);
    return clean.full || (clean == request);
  endfunction

  logic [NumTiles-1:0][NumSlots-1:0] slot_take;
  logic [NumTiles-1:0][NumSlots-1:0] slot_open;
  wren_inv_op_t [NumTiles-1:0][NumSlots-1:0] slot_op_q;
  logic [NumTiles-1:0][NumSlots-1:0] slot_global_q;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_slot
    assign slot_take[tile][Originator] = fence_take[tile] || cmd_take[tile];
    assign slot_take[tile][Inbound] = inbound_take[tile];
    assign slot_open[tile][Originator] = fence_open_q[tile] || cmd_open_q[tile];
    assign slot_open[tile][Inbound] = inbound_open_q[tile];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_op_q <= '0;
      slot_global_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (cmd_take[tile]) begin
          slot_op_q[tile][Originator] <= to_op(cmd_req[tile]);
          slot_global_q[tile][Originator] <= 1'b1;
        end else if (fence_take[tile]) begin
          slot_op_q[tile][Originator] <= to_op(fence_req[tile]);
          slot_global_q[tile][Originator] <= 1'b0;
        end
        if (inbound_take[tile]) begin
          slot_op_q[tile][Inbound] <= to_op(in_req[tile]);
          slot_global_q[tile][Inbound] <= 1'b1;
        end
      end
    end
  end

  // Follow, at every tile, the latest cleaning that started after a request was taken and
  // covers its operands: walk marking, slice command and its done, walk cache invalidation and
  // its done, the L1 window from the marking to the epoch advance, and the epoch advance itself
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] armed_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0][EpochWidth-1:0] armed_epoch_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] window_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] slice_issued_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] slice_done_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] pwc_issued_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] pwc_done_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] covered_q;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] covered_now;
  logic [NumTiles-1:0][NumSlots-1:0][NumTiles-1:0] reached_now;
  logic [NumTiles-1:0][NumSlots-1:0] covered_all;

  always_comb begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        covered_all[tile][slot] = 1'b1;
        for (int other = 0; other < NumTiles; other++) begin
          reached_now[tile][slot][other] = armed_q[tile][slot][other] && epoch_valid[other] &&
              (epoch[other] == armed_epoch_q[tile][slot][other]);
          covered_now[tile][slot][other] = reached_now[tile][slot][other] &&
              slice_done_q[tile][slot][other] && pwc_done_q[tile][slot][other] &&
              (window_q[tile][slot][other] || !((other == tile) || slot_global_q[tile][slot]));
          covered_all[tile][slot] &= covered_q[tile][slot][other] || covered_now[tile][slot][other];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      armed_epoch_q <= '0;
      window_q <= '0;
      slice_issued_q <= '0;
      slice_done_q <= '0;
      pwc_issued_q <= '0;
      pwc_done_q <= '0;
      covered_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          for (int other = 0; other < NumTiles; other++) begin
            if (slot_take[tile][slot]) begin
              armed_q[tile][slot][other] <= 1'b0;
              covered_q[tile][slot][other] <= 1'b0;
            end else if (slot_open[tile][slot] && !covered_q[tile][slot][other]) begin
              covered_q[tile][slot][other] <= covered_now[tile][slot][other];
              if (mark_valid[other]) begin
                armed_q[tile][slot][other] <= covers(mark_op[other], slot_op_q[tile][slot]);
                armed_epoch_q[tile][slot][other] <= mark_epoch[other];
                window_q[tile][slot][other] <= l1_clean_start[other] &&
                    covers(l1_clean[other].op, slot_op_q[tile][slot]) &&
                    (l1_clean[other].epoch == mark_epoch[other]);
                slice_issued_q[tile][slot][other] <= 1'b0;
                slice_done_q[tile][slot][other] <= 1'b0;
                pwc_issued_q[tile][slot][other] <= 1'b0;
                pwc_done_q[tile][slot][other] <= 1'b0;
              end else if (armed_q[tile][slot][other] && !reached_now[tile][slot][other]) begin
                if (!l1_clean_valid[other]) begin
                  window_q[tile][slot][other] <= 1'b0;
                end
                if (l2_clean_valid[other] && l2_clean_ready[other]) begin
                  slice_issued_q[tile][slot][other] <=
                      covers(l2_clean[other].op, slot_op_q[tile][slot]);
                end
                if (slice_issued_q[tile][slot][other] && l2_clean_done[other]) begin
                  slice_done_q[tile][slot][other] <= 1'b1;
                end
                if (pwc_inv_valid[other]) begin
                  pwc_issued_q[tile][slot][other] <= covers(pwc_inv[other], slot_op_q[tile][slot]);
                end
                if (pwc_issued_q[tile][slot][other] && pwc_inv_done[other]) begin
                  pwc_done_q[tile][slot][other] <= 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  // Fatal records since each request was taken, and the sequencer's latest one
  wren_err_t seq_fatal;
  logic [NumTiles-1:0] give_up_orig;
  logic [NumTiles-1:0] give_up_inbound;
  logic seq_fatal_valid_q;
  logic [EpochWidth-1:0] seq_fatal_epoch_q;
  logic [NumTiles-1:0][NumSlots-1:0] fatal_seen_q;
  logic [NumTiles-1:0] fabric_failed_seen_q;

  assign seq_fatal = gen_tile[0].u_sdn.u_seq.err_fatal_o;
  assign give_up_orig[0] = gen_tile[0].u_sdn.u_slots.give_up[Originator];
  assign give_up_orig[1] = gen_tile[1].u_sdn.u_slots.give_up[Originator];
  assign give_up_inbound[0] = gen_tile[0].u_sdn.u_slots.give_up[Inbound];
  assign give_up_inbound[1] = gen_tile[1].u_sdn.u_slots.give_up[Inbound];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_fatal_valid_q <= 1'b0;
      seq_fatal_epoch_q <= '0;
      fatal_seen_q <= '0;
      fabric_failed_seen_q <= '0;
    end else begin
      if (seq_fatal.valid) begin
        seq_fatal_valid_q <= 1'b1;
        seq_fatal_epoch_q <= seq_fatal.info[ErrInfoWidth-1-:EpochWidth];
      end
      for (int tile = 0; tile < NumTiles; tile++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (slot_take[tile][slot]) begin
            fatal_seen_q[tile][slot] <= 1'b0;
          end else if (slot_open[tile][slot] && (err_fatal[0].valid || err_fatal[tile].valid)) begin
            fatal_seen_q[tile][slot] <= 1'b1;
          end
        end
        if (cmd_take[tile]) begin
          fabric_failed_seen_q[tile] <= 1'b0;
        end else if (out_ack_own_failed[tile]) begin
          fabric_failed_seen_q[tile] <= 1'b1;
        end
      end
    end
  end

  // Keep a command's outcome at its local done, because a fence can take the slot while the
  // command still waits for the fabric
  logic [NumTiles-1:0] cmd_local_done;
  logic [NumTiles-1:0] cmd_covered_q;
  logic [NumTiles-1:0] cmd_fatal_q;

  assign cmd_local_done[0] = done_match_orig[0] && orig_waiting[0] &&
      gen_tile[0].u_sdn.u_slots.orig_is_cmd_q;
  assign cmd_local_done[1] = done_match_orig[1] && orig_waiting[1] &&
      gen_tile[1].u_sdn.u_slots.orig_is_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_covered_q <= '0;
      cmd_fatal_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (cmd_take[tile]) begin
          cmd_covered_q[tile] <= 1'b0;
          cmd_fatal_q[tile] <= 1'b0;
        end else if (cmd_local_done[tile] || (give_up_orig[tile] && cmd_open_q[tile])) begin
          cmd_covered_q[tile] <= covered_all[tile][Originator];
          cmd_fatal_q[tile] <= fatal_seen_q[tile][Originator] || err_fatal[0].valid ||
              err_fatal[tile].valid;
        end
      end
    end
  end

  // Age of each open request
  logic [NumTiles-1:0][2:0][AnswerAgeWidth-1:0] answer_age_q;
  logic [NumTiles-1:0][2:0] age_open;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_age
    assign age_open[tile] = {inbound_open_q[tile], cmd_open_q[tile], fence_open_q[tile]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_age_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        for (int kind = 0; kind < 3; kind++) begin
          if (!age_open[tile][kind]) begin
            answer_age_q[tile][kind] <= '0;
          end else if (32'(answer_age_q[tile][kind]) <= AnswerBound) begin
            answer_age_q[tile][kind] <= answer_age_q[tile][kind] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_answer
    logic fence_good;
    logic cmd_good;
    logic inbound_good;
    logic fence_bad;
    logic cmd_bad;
    logic inbound_bad;
    logic done_failed;

    assign fence_good = fence_end[tile] && (fence_rsp[tile].status == StatusOk);
    assign cmd_good = cmd_end[tile] && (cmd_rsp[tile].status == StatusOk);
    assign inbound_good = in_ack[tile] && !in_ack_failed[tile];
    assign fence_bad = fence_end[tile] && (fence_rsp[tile].status == StatusFailed);
    assign cmd_bad = cmd_end[tile] && (cmd_rsp[tile].status == StatusFailed);
    assign inbound_bad = in_ack[tile] && in_ack_failed[tile];
    assign done_failed = ((done_match_orig[tile] && orig_waiting[tile]) ||
                          (done_match_inbound[tile] && inbound_waiting[tile])) &&
        (done_msg[tile].status == StatusFailed);

    // A request answered with StatusOk was cleaned at every tile after it was taken
    assign cleaned_before_answer_o[tile] =
        (!fence_good || covered_all[tile][Originator]) && (!cmd_good || cmd_covered_q[tile]) &&
        (!inbound_good || covered_all[tile][Inbound]);

    // A request answered with StatusFailed follows a fatal record: the sequencer's for the
    // failed broadcast, or the tile's own when its slot gives up
    assign failed_after_fatal_o[tile] =
        (!done_failed || (seq_fatal_valid_q && (seq_fatal_epoch_q == done_msg[tile].epoch))) &&
        (!(give_up_orig[tile] || give_up_inbound[tile]) ||
         (err_fatal[tile].valid && (err_fatal[tile].severity == SevFatal) &&
          err_fatal[tile].info[0])) &&
        (!fence_bad || fatal_seen_q[tile][Originator]) &&
        (!cmd_bad || cmd_fatal_q[tile] || fabric_failed_seen_q[tile]) &&
        (!inbound_bad || fatal_seen_q[tile][Inbound]);

    assign answer_within_bound_o[tile] = (32'(answer_age_q[tile][0]) <= AnswerBound) &&
        (32'(answer_age_q[tile][1]) <= AnswerBound) && (32'(answer_age_q[tile][2]) <= AnswerBound);

    assign inbound_ok_o[tile] = inbound_good;

    // Every message reaches a receiver that takes it, and only a stray ack that the fabric sent
    // is recorded as one
    assign no_unexpected_o[tile] = !err_unexpected[tile].valid ||
        (stray_sent_q[tile] && (err_unexpected[tile].info[ErrInfoWidth-1:1] == StrayAckBits));
  end

  // The sequencer's fatal record names at least one tile, and a tile that it does not name holds
  // the failed broadcast's epoch
  always_comb begin
    fatal_names_missing_o = 1'b1;
    if (seq_fatal.valid) begin
      if ((seq_fatal.severity != SevFatal) || (seq_fatal.info[NumTiles-1:0] == '0) ||
          (seq_fatal.info[ErrInfoWidth-1-:EpochWidth] != act_epoch) || !err_fatal[0].valid) begin
        fatal_names_missing_o = 1'b0;
      end
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (!seq_fatal.info[tile] &&
            !(epoch_valid[tile] && !epoch_newer(act_epoch, epoch[tile]))) begin
          fatal_names_missing_o = 1'b0;
        end
      end
    end
  end

  // The done of a failed broadcast reaches its originating tile within FailedDoneBound cycles,
  // unless a flit was lost. The recovery flush, the catch-up broadcast and a broadcast ended by
  // its slot's cancel send no done.
  localparam int unsigned FailedAgeWidth = $clog2(FailedDoneBound + 2);

  logic failed_wait_q;
  logic failed_origin_q;
  logic [EpochWidth-1:0] failed_epoch_q;
  logic [FailedAgeWidth-1:0] failed_age_q;
  logic [NumTiles-1:0] done_arrives;
  logic [NumTiles-1:0] done_valid;
  logic failed_start;

  assign done_valid[0] = gen_tile[0].u_sdn.u_slots.done_valid_i;
  assign done_valid[1] = gen_tile[1].u_sdn.u_slots.done_valid_i;
  assign failed_start = seq_fatal.valid && !gen_tile[0].u_sdn.u_seq.act_recovery_q &&
      !gen_tile[0].u_sdn.u_seq.act_catchup_q && !gen_tile[0].u_sdn.u_seq.busy_cancel;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_failed_done
    assign done_arrives[tile] = done_valid[tile] && (done_msg[tile].msg == InvDone) &&
        (done_msg[tile].status == StatusFailed) && (done_msg[tile].epoch == failed_epoch_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_wait_q <= 1'b0;
      failed_origin_q <= 1'b0;
      failed_epoch_q <= '0;
      failed_age_q <= '0;
    end else if (failed_start) begin
      failed_wait_q <= 1'b1;
      failed_origin_q <= gen_tile[0].u_sdn.u_seq.act_origin_q[0];
      failed_epoch_q <= act_epoch;
      failed_age_q <= '0;
    end else if (failed_wait_q) begin
      if (done_arrives[failed_origin_q]) begin
        failed_wait_q <= 1'b0;
      end else if (32'(failed_age_q) <= FailedDoneBound) begin
        failed_age_q <= failed_age_q + 1'b1;
      end
    end
  end

  assign failed_done_delivered_o = !failed_wait_q || (32'(failed_age_q) <= FailedDoneBound) ||
      (drops_q != '0);

  // A request that its slot has answered, or given up, is never broadcast afterwards, unless a
  // flit was lost or its tile fell silent. A number that the slot waits on again is new.
  typedef struct packed {
    logic [ReqNumWidth-1:0] reqnum;
    logic global_inv;
    logic sync;
    wren_inv_op_t op;
  } seq_entry_t;

  logic seq_start;
  logic [$clog2(2*NumTiles)-1:0] seq_grant;
  seq_entry_t seq_entry;
  logic [NumTiles-1:0][NumSlots-1:0] slot_ends;
  logic [NumTiles-1:0][NumSlots-1:0] slot_waiting;
  logic [NumTiles-1:0][NumSlots-1:0][ReqNumWidth-1:0] slot_reqnum;
  logic [NumTiles-1:0][NumSlots-1:0] answered_q;
  logic [NumTiles-1:0][NumSlots-1:0][ReqNumWidth-1:0] answered_num_q;

  assign seq_start = gen_tile[0].u_sdn.u_seq.start;
  assign seq_grant = gen_tile[0].u_sdn.u_seq.grant_index;
  assign seq_entry = gen_tile[0].u_sdn.u_seq.grant_entry;
  assign slot_ends[0] = {done_match_inbound[0] && inbound_waiting[0],
                         done_match_orig[0] && orig_waiting[0]} |
      {give_up_inbound[0], give_up_orig[0]};
  assign slot_ends[1] = {done_match_inbound[1] && inbound_waiting[1],
                         done_match_orig[1] && orig_waiting[1]} |
      {give_up_inbound[1], give_up_orig[1]};
  assign slot_waiting[0] = {inbound_waiting[0], orig_waiting[0]};
  assign slot_waiting[1] = {inbound_waiting[1], orig_waiting[1]};
  assign slot_reqnum[0] = gen_tile[0].u_sdn.u_slots.reqnum_q;
  assign slot_reqnum[1] = gen_tile[1].u_sdn.u_slots.reqnum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
      answered_num_q <= '0;
    end else begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (slot_ends[tile][slot]) begin
            answered_q[tile][slot] <= 1'b1;
            answered_num_q[tile][slot] <= slot_reqnum[tile][slot];
          end
        end
      end
    end
  end

  always_comb begin
    no_late_broadcast_o = 1'b1;
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (seq_start && !seq_entry.sync && (32'(seq_grant) == 2 * tile + slot) &&
            answered_q[tile][slot] && (seq_entry.reqnum == answered_num_q[tile][slot]) &&
            !(slot_waiting[tile][slot] && (slot_reqnum[tile][slot] == seq_entry.reqnum)) &&
            (drops_q == '0) && !silent_q[tile]) begin
          no_late_broadcast_o = 1'b0;
        end
      end
    end
  end

  assign dropped_o = link_drop;
  assign retransmit_o = retransmit != '0;
  assign request_lost_o[0] = link_drop[0] && (link_q[0].msg == InvRequest);
  assign request_lost_o[1] = link_drop[1] && (link_q[1].msg == InvRequest);
  assign resent_o[0] = gen_tile[0].u_sdn.u_slots.retransmit_o[Originator];
  assign resent_o[1] = gen_tile[1].u_sdn.u_slots.retransmit_o[Originator];
  assign kept_done_o = gen_tile[0].u_sdn.u_seq.again_take;
  assign silenced_o = silent_q;
  assign seq_failed_o = seq_fatal.valid;

endmodule
