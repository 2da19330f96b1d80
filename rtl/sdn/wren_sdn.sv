// Shootdown engine

module wren_sdn
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type fence_req_t = wren_fence_req_t,
    parameter type fence_rsp_t = wren_fence_rsp_t,
    parameter type inv_msg_t = wren_inv_msg_t,
    parameter type cluster_tag_t = wren_cluster_tag_t
) (
    input  logic                                   clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [        TileWidth-1:0] tile_id_i,
    // Core fence port
    input  logic                                   fence_valid_i,
    output logic                                   fence_ready_o,
    input  fence_req_t                             fence_i,
    output logic                                   fence_rsp_valid_o,
    input  logic                                   fence_rsp_ready_i,
    output fence_rsp_t                             fence_rsp_o,
    // Sync asked for by the L1s
    input  logic                                   resync_i,
    // Core command port
    input  logic                                   cmd_valid_i,
    output logic                                   cmd_ready_o,
    input  fence_req_t                             cmd_i,
    output logic                                   cmd_rsp_valid_o,
    input  logic                                   cmd_rsp_ready_i,
    output fence_rsp_t                             cmd_rsp_o,
    // Cluster port
    output logic                                   cluster_out_valid_o,
    input  logic                                   cluster_out_ready_i,
    output fence_req_t                             cluster_out_o,
    output cluster_tag_t                           cluster_out_tag_o,
    input  logic                                   cluster_out_ack_i,
    input  cluster_tag_t                           cluster_out_ack_tag_i,
    input  logic                                   cluster_out_ack_failed_i,
    input  logic                                   cluster_in_valid_i,
    output logic                                   cluster_in_ready_o,
    input  fence_req_t                             cluster_in_i,
    output logic                                   cluster_in_ack_o,
    output logic                                   cluster_in_ack_failed_o,
    // Invalidation class of the ring
    output logic                                   inv_tx_valid_o,
    input  logic                                   inv_tx_ready_i,
    output inv_msg_t                               inv_tx_o,
    input  logic                                   inv_rx_valid_i,
    input  inv_msg_t                               inv_rx_i,
    // Tile-wide
    output logic           [       EpochWidth-1:0] epoch_o,
    output logic                                   epoch_valid_o,
    output logic                                   accept_o,
    // L1 cleaning window
    output logic                                   l1i_clean_valid_o,
    output logic                                   l1d_clean_valid_o,
    output logic                                   l1_clean_start_o,
    output wren_l1_clean_t                         l1_clean_o,
    // Slice cleaning
    output logic                                   l2_clean_valid_o,
    input  logic                                   l2_clean_ready_i,
    output wren_l2_clean_t                         l2_clean_o,
    input  logic                                   l2_clean_done_i,
    // Walk caches
    output logic                                   pwc_inv_valid_o,
    output wren_inv_op_t                           pwc_inv_o,
    input  logic                                   pwc_inv_done_i,
    // Walks and queued fills
    output logic                                   mark_valid_o,
    output wren_inv_op_t                           mark_o,
    output logic           [       EpochWidth-1:0] mark_epoch_o,
    input  logic                                   mark_done_i,
    input  logic                                   walk_hold_i,
    input  logic                                   hold_marked_i,
    output logic                                   walk_held_o,
    // Taken answers of held walks, from the instruction and data L1s
    input  logic                                   irelease_valid_i,
    input  logic           [       EpochWidth-1:0] irelease_epoch_i,
    input  logic           [ReleaseCountWidth-1:0] irelease_count_i,
    input  logic                                   drelease_valid_i,
    input  logic           [       EpochWidth-1:0] drelease_epoch_i,
    input  logic           [ReleaseCountWidth-1:0] drelease_count_i,
    // Tagged answers of a held walk of this tile's slice
    input  logic                                   held_valid_i,
    input  logic           [   HoldCountWidth-1:0] held_count_i,
    input  logic           [       EpochWidth-1:0] held_epoch_i,
    // Control and events
    input  wren_ctrl_t                             ctrl_i,
    output wren_err_t                              err_retry_o,
    output wren_err_t                              err_fatal_o,
    output wren_err_t                              err_unexpected_o,
    output logic           [   ShootdownWidth-1:0] shootdown_event_o,
    output logic                                   retransmit_event_o
);

  // Transmit sources, in arbiter order
  localparam int unsigned SrcSeq = 0;
  localparam int unsigned SrcAck = 1;
  localparam int unsigned SrcReply = 2;
  localparam int unsigned SrcReqOrig = 3;
  localparam int unsigned SrcReqInbound = 4;
  localparam int unsigned SrcRelease = 5;
  localparam int unsigned SrcCount = 6;
  localparam int unsigned NumSources = 7;
  localparam logic [HoldCountWidth-1:0] CountLimit = '1;
  localparam int unsigned EntryWidth = $clog2(2 * Cfg.num_tiles);
  localparam int unsigned StrayCountWidth = 16;
  localparam logic [StrayCountWidth-1:0] StrayCountLimit = '1;
  localparam logic [ErrInfoWidth-1:0] StrayAckInfo = ErrInfoWidth'(1) << 10;
  localparam int unsigned StrayFailedBit = 0;
  localparam int unsigned FabricTimeoutBit = 8;

  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_ready;
  inv_msg_t [NumSources-1:0] source_msg;
  logic [NumSources-1:0] source_request;
  logic [NumSources-1:0] grant;
  inv_msg_t picked;
  inv_msg_t granted;
  logic granted_valid;
  logic granted_local;
  logic granted_ring;
  logic take_grant;

  logic tx_valid_q;
  inv_msg_t tx_q;
  logic tx_seq_q;
  logic tx_free;
  logic tx_cancelled;
  logic seq_cancelled;
  logic [EpochWidth-1:0] seq_cancelled_epoch;

  logic rx_for_seq;
  logic rx_for_tile;
  logic rx_own;
  logic rx_query_back;
  logic rx_unexpected;
  logic stray_ack;
  logic stray_ack_failed;
  logic stray_report;
  logic stray_failed;
  logic [StrayCountWidth-1:0] stray_held_q;
  logic stray_held_failed_q;
  logic fabric_timeout;
  logic [EpochWidth-1:0] fabric_timeout_epoch;
  logic fabric_held_q;
  logic [EpochWidth-1:0] fabric_held_epoch_q;
  logic other_fatal;
  logic fabric_report;

  logic local_valid;
  inv_msg_t local_msg;
  logic local_for_seq;

  logic bcast_valid;
  inv_msg_t bcast_msg;
  logic query_valid;
  logic done_valid;
  inv_msg_t done_msg;

  logic seq_tx_valid;
  logic seq_tx_ready;
  inv_msg_t seq_tx;
  logic ack_valid;
  logic ack_ready;
  inv_msg_t ack_msg;
  logic reply_valid;
  logic reply_ready;
  inv_msg_t reply_msg;
  logic [1:0] req_valid;
  logic [1:0] req_ready;
  inv_msg_t [1:0] req_msg;
  logic release_valid_q;
  inv_msg_t release_q;
  logic release_ready;
  logic [EpochWidth-1:0] release_epoch;
  logic [HoldCountWidth-1:0] release_taken;
  logic [HoldCountWidth:0] release_sum;
  logic release_join;
  logic release_older;
  logic drelease_newer;
  logic count_valid_q;
  inv_msg_t count_q;
  logic count_ready;
  logic count_join;
  logic count_older;
  logic [HoldCountWidth:0] count_sum;

  logic epoch_valid;
  logic synced;
  logic adopting;

  // Timing carried by the last broadcast taken, and the new epochs heard
  wren_sdn_timing_t carried_q;
  logic carried_valid_q;
  wren_sdn_timing_t timing;
  logic [EpochWidth-1:0] heard_epoch_q;
  logic heard_epoch_valid_q;
  logic heard_valid;
  logic heard_entry;
  logic heard_recovery;
  logic heard_valid_q;
  logic heard_entry_q;
  logic heard_recovery_q;
  logic [EntryWidth-1:0] heard_index_q;
  logic [ReqNumWidth-1:0] heard_reqnum_q;
  logic heard_sync_q;
  logic taken_q;
  logic query_taken_q;
  logic l1_clean_valid;
  logic seq_retransmit;
  logic hold_timeout;
  logic [1:0] slot_retransmit;
  logic [1:0] slot_give_up;
  wren_err_t seq_fatal;
  logic [ShootdownWidth-1:0] start_event;
  /* verilator lint_off UNUSEDSIGNAL */  // cleanings are counted by the originator's start event
  logic cleaned;
  /* verilator lint_on UNUSEDSIGNAL */

  // Catch-up form of a broadcast copy, which only moves a tile's epoch on
  function automatic inv_msg_t catch_up(inv_msg_t msg);
    inv_msg_t copy;
    copy = msg;
    copy.slot = SlotOriginator;
    copy.reqnum = '0;
    copy.origin = '0;
    copy.global_inv = 1'b0;
    copy.sync = 1'b1;
    copy.op = '0;
    return copy;
  endfunction

  // Tell a copy of the cancelled broadcast that is not yet in catch-up form
  /* verilator lint_off UNUSEDSIGNAL */  // a copy is told by its kind, epoch and origin
  function automatic logic cancelled_copy(inv_msg_t msg);
    return seq_cancelled && (msg.msg == InvBroadcast) && (msg.epoch == seq_cancelled_epoch) &&
        !(msg.sync && (msg.origin == '0));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sort received flits. Of the sequencer's own messages only its query copies come back,
  // round the ring.
  assign rx_own = inv_rx_i.src == tile_id_i;
  assign rx_query_back = inv_rx_valid_i && (tile_id_i == '0) && rx_own &&
      (inv_rx_i.msg == InvQuery) && inv_rx_i.bcast;
  assign rx_for_seq = inv_rx_valid_i && (tile_id_i == '0) && !rx_own &&
      ((inv_rx_i.msg == InvRequest) || (inv_rx_i.msg == InvCancel) ||
       (inv_rx_i.msg == InvAck) || (inv_rx_i.msg == InvRelease) ||
       ((inv_rx_i.msg == InvQuery) && !inv_rx_i.bcast));
  assign rx_for_tile = inv_rx_valid_i && !rx_own &&
      ((inv_rx_i.msg == InvBroadcast) || (inv_rx_i.msg == InvDone) ||
       ((inv_rx_i.msg == InvQuery) && inv_rx_i.bcast));
  assign rx_unexpected = inv_rx_valid_i && !rx_for_seq && !rx_for_tile && !rx_query_back;

  // Messages between the sequencer and this tile stay inside the tile
  assign local_valid = granted_valid && granted_local;
  assign local_msg = picked;
  assign local_for_seq = (tile_id_i == '0) && ((picked.msg == InvRequest) ||
      (picked.msg == InvCancel) || (picked.msg == InvAck) || (picked.msg == InvRelease) ||
      ((picked.msg == InvQuery) && !picked.bcast));

  // Tile-side inputs, from this tile's sequencer or from the ring
  always_comb begin
    bcast_valid = 1'b0;
    bcast_msg = inv_rx_i;
    query_valid = 1'b0;
    done_valid = 1'b0;
    done_msg = inv_rx_i;
    if (take_grant && (granted_local || granted.bcast) && !local_for_seq) begin
      bcast_valid = granted.msg == InvBroadcast;
      bcast_msg = granted;
      query_valid = (granted.msg == InvQuery) && granted.bcast;
      done_valid = granted.msg == InvDone;
      done_msg = granted;
    end else if (rx_for_tile) begin
      bcast_valid = inv_rx_i.msg == InvBroadcast;
      query_valid = inv_rx_i.msg == InvQuery;
      done_valid  = (inv_rx_i.msg == InvDone) && (inv_rx_i.dst == tile_id_i);
    end
  end

  // Keep the sequencer's timing from every broadcast taken. Until the first one after reset the
  // tile's own register applies, which only times its sync.
  assign timing = carried_valid_q ? carried_q : '{
          timeout: ctrl_i.sdn_timeout,
          retries: ctrl_i.sdn_retries
      };

  // A broadcast of an epoch not heard before. A catch-up or recovery flush has the sync flag
  // and tile 0 as its origin, which no queued request has, because tile 0 sends no sync.
  assign heard_valid = bcast_valid && (!heard_epoch_valid_q || (bcast_msg.epoch != heard_epoch_q));
  assign heard_entry = !(bcast_msg.sync && (bcast_msg.origin == '0));
  assign heard_recovery = bcast_msg.sync && bcast_msg.op.full && (bcast_msg.origin == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carried_q <= '0;
      carried_valid_q <= 1'b0;
      heard_epoch_q <= '0;
      heard_epoch_valid_q <= 1'b0;
    end else if (bcast_valid) begin
      carried_q <= bcast_msg.timing;
      carried_valid_q <= 1'b1;
      heard_epoch_q <= bcast_msg.epoch;
      heard_epoch_valid_q <= 1'b1;
    end
  end

  // Let the slots hear a broadcast or query in the cycle after the tile takes it. The register
  // keeps the output arbiter and the epoch compare off the slots' paths to the fatal record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heard_valid_q <= 1'b0;
      heard_entry_q <= 1'b0;
      heard_recovery_q <= 1'b0;
      heard_index_q <= '0;
      heard_reqnum_q <= '0;
      heard_sync_q <= 1'b0;
      taken_q <= 1'b0;
      query_taken_q <= 1'b0;
    end else begin
      heard_valid_q <= heard_valid;
      heard_entry_q <= heard_entry;
      heard_recovery_q <= heard_valid && heard_recovery;
      heard_index_q <= EntryWidth'({bcast_msg.origin, bcast_msg.slot});
      heard_reqnum_q <= bcast_msg.reqnum;
      heard_sync_q <= bcast_msg.sync;
      taken_q <= bcast_valid || query_valid;
      query_taken_q <= query_valid;
    end
  end

  wren_sdn_slots #(
      .Cfg          (Cfg),
      .fence_req_t  (fence_req_t),
      .fence_rsp_t  (fence_rsp_t),
      .inv_msg_t    (inv_msg_t),
      .cluster_tag_t(cluster_tag_t)
  ) u_slots (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .tile_id_i               (tile_id_i),
      .timing_i                (timing),
      .fence_valid_i           (fence_valid_i),
      .fence_ready_o           (fence_ready_o),
      .fence_i                 (fence_i),
      .fence_rsp_valid_o       (fence_rsp_valid_o),
      .fence_rsp_ready_i       (fence_rsp_ready_i),
      .fence_rsp_o             (fence_rsp_o),
      .resync_i                (resync_i),
      .cmd_valid_i             (cmd_valid_i),
      .cmd_ready_o             (cmd_ready_o),
      .cmd_i                   (cmd_i),
      .cmd_rsp_valid_o         (cmd_rsp_valid_o),
      .cmd_rsp_ready_i         (cmd_rsp_ready_i),
      .cmd_rsp_o               (cmd_rsp_o),
      .cluster_out_valid_o     (cluster_out_valid_o),
      .cluster_out_ready_i     (cluster_out_ready_i),
      .cluster_out_o           (cluster_out_o),
      .cluster_out_tag_o       (cluster_out_tag_o),
      .cluster_out_ack_i       (cluster_out_ack_i),
      .cluster_out_ack_tag_i   (cluster_out_ack_tag_i),
      .cluster_out_ack_failed_i(cluster_out_ack_failed_i),
      .fabric_timeout_i        (ctrl_i.fabric_timeout),
      .cluster_in_valid_i      (cluster_in_valid_i),
      .cluster_in_ready_o      (cluster_in_ready_o),
      .cluster_in_i            (cluster_in_i),
      .cluster_in_ack_o        (cluster_in_ack_o),
      .cluster_in_ack_failed_o (cluster_in_ack_failed_o),
      .done_valid_i            (done_valid),
      .done_i                  (done_msg),
      .heard_valid_i           (heard_valid_q),
      .heard_entry_i           (heard_entry_q),
      .heard_recovery_i        (heard_recovery_q),
      .heard_index_i           (heard_index_q),
      .heard_reqnum_i          (heard_reqnum_q),
      .heard_sync_i            (heard_sync_q),
      .taken_i                 (taken_q),
      .query_i                 (query_taken_q),
      .epoch_i                 (epoch_o),
      .epoch_valid_i           (epoch_valid),
      .adopting_i              (adopting),
      .req_valid_o             (req_valid),
      .req_ready_i             (req_ready),
      .req_o                   (req_msg),
      .synced_o                (synced),
      .start_event_o           (start_event),
      .retransmit_o            (slot_retransmit),
      .give_up_o               (slot_give_up),
      .stray_ack_o             (stray_ack),
      .stray_ack_failed_o      (stray_ack_failed),
      .fabric_timeout_o        (fabric_timeout),
      .fabric_timeout_epoch_o  (fabric_timeout_epoch)
  );

  wren_sdn_clean #(
      .Cfg      (Cfg),
      .inv_msg_t(inv_msg_t)
  ) u_clean (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tile_id_i       (tile_id_i),
      .bcast_valid_i   (bcast_valid),
      .bcast_i         (bcast_msg),
      .query_valid_i   (query_valid),
      .ack_valid_o     (ack_valid),
      .ack_ready_i     (ack_ready),
      .ack_o           (ack_msg),
      .reply_valid_o   (reply_valid),
      .reply_ready_i   (reply_ready),
      .reply_o         (reply_msg),
      .epoch_o         (epoch_o),
      .epoch_valid_o   (epoch_valid),
      .l1_clean_valid_o(l1_clean_valid),
      .l1_clean_start_o(l1_clean_start_o),
      .l1_clean_o      (l1_clean_o),
      .l2_clean_valid_o(l2_clean_valid_o),
      .l2_clean_ready_i(l2_clean_ready_i),
      .l2_clean_o      (l2_clean_o),
      .l2_clean_done_i (l2_clean_done_i),
      .pwc_inv_valid_o (pwc_inv_valid_o),
      .pwc_inv_o       (pwc_inv_o),
      .pwc_inv_done_i  (pwc_inv_done_i),
      .mark_valid_o    (mark_valid_o),
      .mark_o          (mark_o),
      .mark_epoch_o    (mark_epoch_o),
      .mark_done_i     (mark_done_i),
      .walk_hold_i     (walk_hold_i),
      .hold_marked_i   (hold_marked_i),
      .hold_o          (walk_held_o),
      .held_valid_i    (held_valid_i),
      .held_epoch_i    (held_epoch_i),
      .adopting_o      (adopting),
      .cleaned_o       (cleaned)
  );

  wren_sdn_seq #(
      .Cfg      (Cfg),
      .inv_msg_t(inv_msg_t)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .ctrl_i            (ctrl_i),
      .ring_valid_i      (rx_for_seq),
      .ring_i            (inv_rx_i),
      .local_valid_i     (local_valid && local_for_seq),
      .local_i           (local_msg),
      .tx_valid_o        (seq_tx_valid),
      .tx_ready_i        (seq_tx_ready),
      .tx_o              (seq_tx),
      .tx_pending_i      (tx_valid_q && tx_seq_q),
      .query_back_valid_i(rx_query_back),
      .query_back_copy_i (inv_rx_i.reqnum[RetryWidth-1:0]),
      .resync_i          (resync_i),
      .cancelled_o       (seq_cancelled),
      .cancelled_epoch_o (seq_cancelled_epoch),
      .retransmit_o      (seq_retransmit),
      .hold_timeout_o    (hold_timeout),
      .err_fatal_o       (seq_fatal)
  );

  // Release the sequencer's hold for tagged fills that reached the L1s, counting them in
  // count. A release of the same epoch joins an unsent one, a newer release replaces it and an
  // older one is dropped, because no broadcast is newer than the one held after.
  assign drelease_newer = drelease_valid_i && (!irelease_valid_i || epoch_newer(
      drelease_epoch_i, irelease_epoch_i
  ));
  assign release_epoch = drelease_newer ? drelease_epoch_i : irelease_epoch_i;
  assign release_taken =
      (irelease_valid_i && drelease_valid_i && (irelease_epoch_i == drelease_epoch_i)) ?
      HoldCountWidth'(irelease_count_i) + HoldCountWidth'(drelease_count_i) :
      HoldCountWidth'(drelease_newer ? drelease_count_i : irelease_count_i);
  assign release_join = release_valid_q && !release_ready && (release_q.epoch == release_epoch);
  assign release_older = release_valid_q && !release_ready && epoch_newer(
      release_q.epoch, release_epoch
  );
  assign release_sum = {1'b0, release_q.count} + {1'b0, release_taken};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_q <= '0;
    end else begin
      if (release_valid_q && release_ready) begin
        release_valid_q <= 1'b0;
      end
      if ((irelease_valid_i || drelease_valid_i) && !release_older) begin
        release_valid_q <= 1'b1;
        release_q <= '0;
        release_q.msg <= InvRelease;
        release_q.dst <= '0;
        release_q.src <= tile_id_i;
        release_q.epoch <= release_epoch;
        release_q.count <= !release_join ? release_taken :
            (release_sum[HoldCountWidth] ? CountLimit : release_sum[HoldCountWidth-1:0]);
      end
    end
  end

  // Give the sequencer the number of tagged answers of a held walk of this tile's slice, under
  // the release register's rule
  assign count_join  = count_valid_q && !count_ready && (count_q.epoch == held_epoch_i);
  assign count_older = count_valid_q && !count_ready && epoch_newer(count_q.epoch, held_epoch_i);
  assign count_sum   = {1'b0, count_q.count} + {1'b0, held_count_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (count_valid_q && count_ready) begin
        count_valid_q <= 1'b0;
      end
      if (held_valid_i && !count_older) begin
        count_valid_q <= 1'b1;
        count_q <= '0;
        count_q.msg <= InvRelease;
        count_q.dst <= '0;
        count_q.src <= tile_id_i;
        count_q.hold <= 1'b1;
        count_q.count <= !count_join ? held_count_i :
            (count_sum[HoldCountWidth] ? CountLimit : count_sum[HoldCountWidth-1:0]);
        count_q.epoch <= held_epoch_i;
      end
    end
  end

  // Share the ring output among the seven message registers
  assign source_valid = {
    count_valid_q, release_valid_q, req_valid[1], req_valid[0], reply_valid, ack_valid, seq_tx_valid
  };
  assign source_msg = {count_q, release_q, req_msg[1], req_msg[0], reply_msg, ack_msg, seq_tx};
  assign seq_tx_ready = source_ready[SrcSeq];
  assign ack_ready = source_ready[SrcAck];
  assign reply_ready = source_ready[SrcReply];
  assign req_ready = {source_ready[SrcReqInbound], source_ready[SrcReqOrig]};
  assign release_ready = source_ready[SrcRelease];
  assign count_ready = source_ready[SrcCount];

  // Let the other sources go ahead of the sequencer while the output register is taken. On tile
  // 0 they all stay in the tile, so a stalled ring does not hold up this tile's acknowledgements
  // and cancels to its own sequencer, and on other tiles the sequencer sends nothing.
  assign source_request[SrcSeq] = source_valid[SrcSeq] &&
      !(tx_valid_q && (source_valid[NumSources-1:SrcSeq+1] != '0));
  assign source_request[NumSources-1:SrcSeq+1] = source_valid[NumSources-1:SrcSeq+1];

  wren_rr_arb #(
      .NumReq(NumSources)
  ) u_tx_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(source_request),
      .grant_o  (grant),
      .advance_i(take_grant)
  );

  always_comb begin
    picked = '0;
    for (int source = 0; source < NumSources; source++) begin
      if (grant[source]) begin
        picked = source_msg[source];
      end
    end
  end

  // Turn a copy of a cancelled broadcast into a catch-up as it leaves the sequencer
  assign granted = cancelled_copy(picked) ? catch_up(picked) : picked;

  // A unicast to this tile is delivered at once, everything else goes through the output register
  assign tx_free = !tx_valid_q || inv_tx_ready_i;
  assign granted_valid = source_request != '0;
  assign granted_local = !granted.bcast && (granted.dst == tile_id_i);
  assign granted_ring = !granted_local;
  assign take_grant = granted_valid && (granted_local || tx_free);
  assign source_ready = take_grant ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      tx_q <= '0;
      tx_seq_q <= 1'b0;
    end else begin
      if (tx_valid_q && inv_tx_ready_i) begin
        tx_valid_q <= 1'b0;
      end
      if (take_grant && granted_ring) begin
        tx_valid_q <= 1'b1;
        tx_q <= granted;
        tx_seq_q <= grant[SrcSeq];
      end else if (tx_cancelled) begin
        tx_q <= catch_up(tx_q);
      end
    end
  end

  // Rewrite a waiting copy of a cancelled broadcast in place. The ring interface samples the
  // payload only in the cycle it takes the flit, and the handshake allows this one change.
  assign tx_cancelled = tx_valid_q && !inv_tx_ready_i && cancelled_copy(tx_q);

  assign inv_tx_valid_o = tx_valid_q;
  assign inv_tx_o = tx_q;

  // Tile-wide outputs
  assign epoch_valid_o = epoch_valid;
  assign accept_o = epoch_valid && synced;
  assign l1i_clean_valid_o = l1_clean_valid;
  assign l1d_clean_valid_o = l1_clean_valid;

  // Hold stray acknowledgements behind unexpected ring messages. The record takes one event a
  // cycle, so a stray acknowledgement that meets one waits for a free cycle and is counted then.
  assign stray_report = (stray_ack || (stray_held_q != '0)) && !rx_unexpected;

  // Report the failed flag of a held acknowledgement as the OR of all those held
  assign stray_failed = (stray_held_q != '0) ? stray_held_failed_q : stray_ack_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_held_q <= '0;
      stray_held_failed_q <= 1'b0;
    end else if (stray_ack && rx_unexpected) begin
      if (stray_held_q != StrayCountLimit) begin
        stray_held_q <= stray_held_q + 1'b1;
        stray_held_failed_q <= stray_held_failed_q || stray_ack_failed;
      end
    end else if (!stray_ack && stray_report) begin
      stray_held_q <= stray_held_q - 1'b1;
      if (stray_held_q == StrayCountWidth'(1)) begin
        stray_held_failed_q <= 1'b0;
      end
    end else if (stray_ack && (stray_held_q != '0)) begin
      stray_held_failed_q <= stray_held_failed_q || stray_ack_failed;
    end
  end

  // Hold a fabric timeout behind the fatal events of the sequencer and the slots, so that the
  // record counts it apart. A timeout that finds an earlier one held joins it.
  assign other_fatal   = seq_fatal.valid || (slot_give_up != '0);
  assign fabric_report = (fabric_timeout || fabric_held_q) && !other_fatal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fabric_held_q <= 1'b0;
      fabric_held_epoch_q <= '0;
    end else if (fabric_timeout && other_fatal && !fabric_held_q) begin
      fabric_held_q <= 1'b1;
      fabric_held_epoch_q <= fabric_timeout_epoch;
    end else if (fabric_report) begin
      fabric_held_q <= 1'b0;
    end
  end

  // Events
  always_comb begin
    err_retry_o = '0;
    if (seq_retransmit || (slot_retransmit != '0) || hold_timeout) begin
      err_retry_o.valid = 1'b1;
      err_retry_o.severity = SevCorrected;
      err_retry_o.info = ErrInfoWidth'({hold_timeout, seq_retransmit, slot_retransmit});
    end

    // A slot that gives up names the sequencer, tile 0, as the missing tile
    err_fatal_o = seq_fatal;
    if (slot_give_up != '0) begin
      err_fatal_o.valid = 1'b1;
      err_fatal_o.severity = SevFatal;
      err_fatal_o.info[0] = 1'b1;
      if (!seq_fatal.valid) begin
        err_fatal_o.info[ErrInfoWidth-1-:EpochWidth] = epoch_o;
      end
    end else if (fabric_report) begin
      err_fatal_o = '0;
      err_fatal_o.valid = 1'b1;
      err_fatal_o.severity = SevFatal;
      err_fatal_o.info[FabricTimeoutBit] = 1'b1;
      err_fatal_o.info[ErrInfoWidth-1-:EpochWidth] =
          fabric_held_q ? fabric_held_epoch_q : fabric_timeout_epoch;
    end

    err_unexpected_o = '0;
    if (rx_unexpected) begin
      err_unexpected_o.valid = 1'b1;
      err_unexpected_o.severity = SevUncorrected;
      err_unexpected_o.info = ErrInfoWidth'({inv_rx_i.msg, inv_rx_i.src});
    end else if (stray_report) begin
      err_unexpected_o.valid = 1'b1;
      err_unexpected_o.severity = SevUncorrected;
      err_unexpected_o.info = StrayAckInfo;
      err_unexpected_o.info[StrayFailedBit] = stray_failed;
    end
  end
  assign shootdown_event_o  = start_event;
  assign retransmit_event_o = seq_retransmit || (slot_retransmit != '0);

  // Assertions
  // Copy of a message with only the fields that its type uses
  function automatic inv_msg_t used_fields(inv_msg_t msg);
    inv_msg_t kept;
    kept = '0;
    kept.msg = msg.msg;
    kept.dst = msg.dst;
    kept.bcast = msg.bcast;
    case (msg.msg)
      InvRequest: begin
        kept.src = msg.src;
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
        kept.resend = msg.resend;
        kept.origin = msg.origin;
        kept.global_inv = msg.global_inv;
        kept.sync = msg.sync;
        kept.op = msg.op;
      end
      InvCancel: begin
        kept.src = msg.src;
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
      end
      InvBroadcast: begin
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
        kept.origin = msg.origin;
        kept.global_inv = msg.global_inv;
        kept.sync = msg.sync;
        kept.epoch = msg.epoch;
        kept.timing = msg.timing;
        kept.op = msg.op;
      end
      InvAck: begin
        kept.src   = msg.src;
        kept.hold  = msg.hold;
        kept.epoch = msg.epoch;
      end
      InvRelease: begin
        kept.src   = msg.src;
        kept.hold  = msg.hold;
        kept.count = msg.count;
        kept.epoch = msg.epoch;
      end
      InvDone: begin
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
        kept.sync = msg.sync;
        kept.status = msg.status;
        kept.epoch = msg.epoch;
        kept.op = msg.op;
      end
      InvQuery: begin
        kept.src = msg.src;
        if (msg.bcast) begin
          kept.reqnum = msg.reqnum;
        end else begin
          kept.epoch_valid = msg.epoch_valid;
          kept.epoch = msg.epoch;
        end
      end
      default: ;
    endcase
    return kept;
  endfunction

  // The reset timeout must outlast a global invalidate in another cluster whose hold ends at
  // its limit, and the fabric's own latency, as the interface specification derives it.
  localparam longint unsigned BroadcastCycles =
      longint'(Cfg.sdn_timeout) + longint'(2 * Cfg.num_tiles) + 64'd40;
  localparam longint unsigned RemoteCycles =
      longint'(2 * Cfg.num_tiles) * (BroadcastCycles + longint'(Cfg.sdn_hold_limit)) +
      BroadcastCycles + longint'(Cfg.fabric_latency_bound);

  initial begin
    assert ((Cfg.fabric_timeout == 0) || (longint'(Cfg.fabric_timeout) >= RemoteCycles))
    else $error("wren_sdn: fabric timeout below the completion bound of a global invalidate");
  end

  // verilog_format: off
  InvTxHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_tx_valid_o && !inv_tx_ready_i |=> inv_tx_valid_o &&
        ($stable(inv_tx_o) || ($past(tx_cancelled) && (inv_tx_o == catch_up($past(inv_tx_o))))));

  CancelledCopyLeavesAsCatchUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_tx_valid_o && inv_tx_ready_i && $past(seq_cancelled) |-> !cancelled_copy(inv_tx_o));

  SequencerLastWhileOutputTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant[SrcSeq] && tx_valid_q |-> source_valid[NumSources-1:SrcSeq+1] == '0);

  OneTileInputPerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(local_valid && !local_for_seq && rx_for_tile));

  NoLocalRingFlit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_tx_valid_o |-> inv_tx_o.bcast || (inv_tx_o.dst != tile_id_i));

  AcceptNeedsEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_o |-> epoch_valid_o);

  ReleaseKeepsNewest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_q && !release_ready |=> release_valid_q &&
        !epoch_newer($past(release_q.epoch), release_q.epoch));

  CountKeepsNewest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_valid_q && !count_ready |=> count_valid_q &&
        !epoch_newer($past(count_q.epoch), count_q.epoch));

  StrayAckRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stray_report |-> err_unexpected_o.valid &&
        ((err_unexpected_o.info & ~(ErrInfoWidth'(1) << StrayFailedBit)) == StrayAckInfo));

  StrayAckFailedRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stray_report && (stray_held_q == '0) |->
        err_unexpected_o.info[StrayFailedBit] == stray_ack_failed);

  StrayHeldFailedKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stray_ack && stray_ack_failed && !stray_report && (stray_held_q != StrayCountLimit) |=>
        stray_held_failed_q);

  StrayHeldFailedClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stray_held_q == '0) |-> !stray_held_failed_q);

  StrayAckHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stray_ack && !stray_report && (stray_held_q != StrayCountLimit) |=>
    stray_held_q == $past(stray_held_q) + 1'b1);

  FabricTimeoutRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fabric_report |-> err_fatal_o.valid && err_fatal_o.info[FabricTimeoutBit] &&
        (err_fatal_o.info[FabricTimeoutBit-1:0] == '0));

  FabricTimeoutHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fabric_timeout && other_fatal |=> fabric_held_q);

  UnusedFieldsZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!take_grant || (granted == used_fields(granted))) &&
        (!inv_tx_valid_o || (inv_tx_o == used_fields(inv_tx_o))));

  SequencerOnlyOnTileZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_tx_valid |-> tile_id_i == '0);
  // verilog_format: on

endmodule
