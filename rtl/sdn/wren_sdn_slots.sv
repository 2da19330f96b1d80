// Shootdown originator and inbound slots

module wren_sdn_slots
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type fence_req_t = wren_fence_req_t,
    parameter type fence_rsp_t = wren_fence_rsp_t,
    parameter type inv_msg_t = wren_inv_msg_t,
    parameter type cluster_tag_t = wren_cluster_tag_t,
    localparam int unsigned EntryWidth = $clog2(2 * Cfg.num_tiles)
) (
    input  logic                                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             [         TileWidth-1:0] tile_id_i,
    // Timing of the last broadcast taken, or this tile's own until the first one
    input  wren_sdn_timing_t                          timing_i,
    // Core fence port
    input  logic                                      fence_valid_i,
    output logic                                      fence_ready_o,
    input  fence_req_t                                fence_i,
    output logic                                      fence_rsp_valid_o,
    input  logic                                      fence_rsp_ready_i,
    output fence_rsp_t                                fence_rsp_o,
    // Sync asked for by the L1s
    input  logic                                      resync_i,
    // Core command port
    input  logic                                      cmd_valid_i,
    output logic                                      cmd_ready_o,
    input  fence_req_t                                cmd_i,
    output logic                                      cmd_rsp_valid_o,
    input  logic                                      cmd_rsp_ready_i,
    output fence_rsp_t                                cmd_rsp_o,
    // Cluster port
    output logic                                      cluster_out_valid_o,
    input  logic                                      cluster_out_ready_i,
    output fence_req_t                                cluster_out_o,
    output cluster_tag_t                              cluster_out_tag_o,
    input  logic                                      cluster_out_ack_i,
    input  cluster_tag_t                              cluster_out_ack_tag_i,
    input  logic                                      cluster_out_ack_failed_i,
    input  logic             [FabricTimeoutWidth-1:0] fabric_timeout_i,
    input  logic                                      cluster_in_valid_i,
    output logic                                      cluster_in_ready_o,
    input  fence_req_t                                cluster_in_i,
    output logic                                      cluster_in_ack_o,
    output logic                                      cluster_in_ack_failed_o,
    // Dones from the sequencer, always accepted
    input  logic                                      done_valid_i,
    // Broadcast of a new epoch or a query taken by this tile
    input  logic                                      heard_valid_i,
    input  logic                                      heard_entry_i,
    input  logic                                      heard_recovery_i,
    input  logic             [        EntryWidth-1:0] heard_index_i,
    input  logic             [       ReqNumWidth-1:0] heard_reqnum_i,
    input  logic                                      heard_sync_i,
    input  logic                                      taken_i,
    input  logic                                      query_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a done is matched on its slot, number and sync
    input  inv_msg_t                                  done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Requests to the sequencer, one register per slot
    output logic             [                   1:0] req_valid_o,
    input  logic             [                   1:0] req_ready_i,
    output inv_msg_t         [                   1:0] req_o,
    // Tile state
    input  logic             [        EpochWidth-1:0] epoch_i,
    input  logic                                      epoch_valid_i,
    input  logic                                      adopting_i,
    output logic                                      synced_o,
    // Events
    output logic             [    ShootdownWidth-1:0] start_event_o,
    output logic             [                   1:0] retransmit_o,
    output logic             [                   1:0] give_up_o,
    output logic                                      stray_ack_o,
    output logic                                      stray_ack_failed_o,
    output logic                                      fabric_timeout_o,
    output logic             [        EpochWidth-1:0] fabric_timeout_epoch_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned Originator = 0;
  localparam int unsigned Inbound = 1;


  typedef enum logic [1:0] {
    SlotIdle = 2'd0,
    SlotWait = 2'd1,
    SlotSync = 2'd2
  } slot_state_e;

  slot_state_e [NumSlots-1:0] state_q;
  logic [NumSlots-1:0][ReqNumWidth-1:0] reqnum_q;
  logic [NumSlots-1:0] req_valid_q;
  inv_msg_t [NumSlots-1:0] req_q;
  logic synced_q;

  logic orig_is_cmd_q;
  logic fence_rsp_valid_q;
  fence_rsp_t fence_rsp_q;
  logic cmd_busy_q;
  logic cmd_local_done_q;
  wren_status_e cmd_status_q;
  logic cmd_rsp_valid_q;
  logic cluster_in_ack_q;
  logic cluster_in_ack_failed_q;
  logic fabric_answered;
  logic fabric_failed;

  logic take_fence;
  logic take_cmd;
  logic take_inbound;
  logic orig_free;
  logic [NumSlots-1:0] done_match;
  logic [NumSlots-1:0] timeout;
  logic [NumSlots-1:0] retransmit;
  logic [NumSlots-1:0] give_up;
  logic [NumSlots-1:0] waiting;
  logic [NumSlots-1:0] sent;
  logic [NumSlots-1:0] start_wait;
  logic take_sync;
  logic take_resync;
  logic sync_complete;
  logic sync_again;

  // Convert fence operands to invalidation operands
  function automatic wren_inv_op_t to_op(fence_req_t request);
    wren_inv_op_t op;
    op.kind = request.kind;
    op.use_addr = request.use_addr;
    op.use_id = request.use_id;
    op.full = 1'b0;
    op.vpn = request.addr[PageOffsetWidth+:VpnWidth];
    op.asid = request.asid;
    op.vmid = request.vmid;
    return op;
  endfunction

  // Build a request message
  function automatic inv_msg_t request_msg(logic [TileWidth-1:0] tile, wren_slot_e slot,
                                           logic [ReqNumWidth-1:0] reqnum, logic global_inv,
                                           logic sync, wren_inv_op_t op);
    inv_msg_t msg;
    msg = '0;
    msg.msg = InvRequest;
    msg.dst = '0;
    msg.src = tile;
    msg.slot = slot;
    msg.reqnum = reqnum;
    msg.origin = tile;
    msg.global_inv = global_inv;
    msg.sync = sync;
    msg.status = StatusOk;
    msg.op = op;
    return msg;
  endfunction

  // Build a cancel message
  function automatic inv_msg_t cancel_msg(logic [TileWidth-1:0] tile, wren_slot_e slot,
                                          logic [ReqNumWidth-1:0] reqnum);
    inv_msg_t msg;
    msg = '0;
    msg.msg = InvCancel;
    msg.dst = '0;
    msg.src = tile;
    msg.slot = slot;
    msg.reqnum = reqnum;
    return msg;
  endfunction

  // Accept new work. A command waits for a valid tile epoch, which its tag carries, and a fence
  // waits behind an offered command.
  assign orig_free = synced_q && (state_q[Originator] == SlotIdle) && !fence_rsp_valid_q;
  assign cmd_ready_o = orig_free && !cmd_busy_q && epoch_valid_i;
  assign fence_ready_o = orig_free && !(cmd_valid_i && !cmd_busy_q);
  assign take_cmd = cmd_valid_i && cmd_ready_o;
  assign take_fence = fence_valid_i && fence_ready_o;
  assign take_inbound = synced_q && (state_q[Inbound] == SlotIdle) && cluster_in_valid_i &&
      !cluster_in_ack_q;

  assign cluster_in_ready_o = synced_q && (state_q[Inbound] == SlotIdle) && !cluster_in_ack_q;

  // Match dones against each slot's outstanding number
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_match
    assign done_match[slot] = done_valid_i && (done_i.msg == InvDone) &&
        (done_i.slot == wren_slot_e'(slot)) && (done_i.reqnum == reqnum_q[slot]) &&
        (((state_q[slot] == SlotWait) && !done_i.sync && synced_q) ||
         ((state_q[slot] == SlotSync) && done_i.sync));
    assign waiting[slot] = state_q[slot] != SlotIdle;
    assign sent[slot] = req_valid_q[slot] && req_ready_i[slot] && (req_q[slot].msg == InvRequest);

    // Repeat on the signs of a lost request or done, and give up when the sequencer cannot
    // be reached. A matching done wins over both in the same cycle.
    wren_sdn_wait #(
        .Cfg(Cfg)
    ) u_wait (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .index_i         (EntryWidth'({tile_id_i, 1'(slot)})),
        .waiting_i       (waiting[slot]),
        .sync_i          (state_q[slot] == SlotSync),
        .reqnum_i        (reqnum_q[slot]),
        .start_i         (start_wait[slot]),
        .sent_i          (sent[slot]),
        .answered_i      (done_match[slot] || ((slot == Originator) && sync_complete)),
        .heard_valid_i   (heard_valid_i),
        .heard_entry_i   (heard_entry_i),
        .heard_recovery_i(heard_recovery_i),
        .heard_index_i   (heard_index_i),
        .heard_reqnum_i  (heard_reqnum_i),
        .heard_sync_i    (heard_sync_i),
        .taken_i         (taken_i),
        .query_i         (query_i),
        .timing_i        (timing_i),
        .again_o         (timeout[slot]),
        .retransmit_o    (retransmit[slot]),
        .give_up_o       (give_up[slot])
    );
  end

  // Complete a sync on its done once the tile has adopted an epoch, failed or not, otherwise
  // send the next sync. A failed status names other tiles, which the sequencer's fatal record
  // already reports, and a new sync would fail at the same silent tile for as long as it is
  // silent. A sync never has two dones, so a done from an earlier life of the tile never
  // completes it.
  assign sync_complete = done_match[Originator] && done_i.sync && (epoch_valid_i || adopting_i);
  assign sync_again = !sync_complete && (state_q[Originator] == SlotSync) &&
      ((done_match[Originator] && done_i.sync) || timeout[Originator]);
  assign take_sync = !synced_q && (state_q[Originator] == SlotIdle) && (tile_id_i != '0);

  // Send a sync that an L1 asks for once both slots are idle and no fence or command waits,
  // so that the sequencer, which clears the tile's queued requests at a sync, clears nothing.
  // Tile 0 sends no sync, because its sequencer takes a sync of tile 0 for a catch-up.
  assign take_resync = resync_i && orig_free && (state_q[Inbound] == SlotIdle) &&
      !cluster_in_ack_q && !fence_valid_i && !(cmd_valid_i && !cmd_busy_q) && (tile_id_i != '0);
  assign start_wait[Originator] = take_sync || take_resync || take_fence || take_cmd ||
      ((state_q[Originator] == SlotSync) && done_match[Originator] && !sync_complete);
  assign start_wait[Inbound] = take_inbound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSlots{SlotIdle}};
      reqnum_q <= '0;
      req_valid_q <= '0;
      req_q <= '0;
      synced_q <= 1'b0;
      orig_is_cmd_q <= 1'b0;
    end else begin
      // Leave reset, sending the sync from a tile other than 0, because tile 0 takes its
      // epoch from its own sequencer's recovery flush
      if (!synced_q && (state_q[Originator] == SlotIdle)) begin
        if (tile_id_i == '0) begin
          synced_q <= 1'b1;
        end else begin
          state_q[Originator] <= SlotSync;
          reqnum_q[Originator] <= reqnum_q[Originator] + 1'b1;
          req_valid_q[Originator] <= 1'b1;
          req_q[Originator] <= request_msg(
              tile_id_i, SlotOriginator, reqnum_q[Originator] + 1'b1, 1'b0, 1'b1, '0
          );
        end
      end

      for (int slot = 0; slot < NumSlots; slot++) begin
        if (req_valid_q[slot] && req_ready_i[slot]) begin
          req_valid_q[slot] <= 1'b0;
        end

        // Resend a request with the same number, or give up and cancel it at the sequencer,
        // which only happens when the sequencer cannot be reached or cannot hear this tile
        if (give_up[slot]) begin
          state_q[slot] <= SlotIdle;
          req_valid_q[slot] <= 1'b1;
          req_q[slot] <= cancel_msg(req_q[slot].src, req_q[slot].slot, req_q[slot].reqnum);
        end else if (timeout[slot] && (state_q[slot] == SlotWait)) begin
          req_valid_q[slot] <= 1'b1;
          if (!req_valid_q[slot] || req_ready_i[slot]) begin
            req_q[slot].resend <= 1'b1;
          end
        end
        // Withdraw a repeat still waiting when the done arrives, which saves a broadcast
        if (done_match[slot] && (state_q[slot] == SlotWait)) begin
          state_q[slot] <= SlotIdle;
          req_valid_q[slot] <= 1'b0;
        end
      end

      // Sync completion, or a fresh sync with the next number
      if (sync_complete) begin
        synced_q <= 1'b1;
        state_q[Originator] <= SlotIdle;
        req_valid_q[Originator] <= 1'b0;
      end else if (sync_again) begin
        reqnum_q[Originator] <= reqnum_q[Originator] + 1'b1;
        req_valid_q[Originator] <= 1'b1;
        req_q[Originator] <= request_msg(
            tile_id_i, SlotOriginator, reqnum_q[Originator] + 1'b1, 1'b0, 1'b1, '0
        );
      end

      // Sync for an L1
      if (take_resync) begin
        state_q[Originator] <= SlotSync;
        reqnum_q[Originator] <= reqnum_q[Originator] + 1'b1;
        req_valid_q[Originator] <= 1'b1;
        req_q[Originator] <= request_msg(
            tile_id_i, SlotOriginator, reqnum_q[Originator] + 1'b1, 1'b0, 1'b1, '0
        );
      end

      // New fence or command
      if (take_fence || take_cmd) begin
        state_q[Originator] <= SlotWait;
        reqnum_q[Originator] <= reqnum_q[Originator] + 1'b1;
        req_valid_q[Originator] <= 1'b1;
        orig_is_cmd_q <= take_cmd;
        req_q[Originator] <= request_msg(
            tile_id_i,
            SlotOriginator,
            reqnum_q[Originator] + 1'b1,
            take_cmd,
            1'b0,
            take_cmd ? to_op(
                cmd_i
            ) : to_op(
                fence_i)
        );
      end

      // New inbound invalidate
      if (take_inbound) begin
        state_q[Inbound] <= SlotWait;
        reqnum_q[Inbound] <= reqnum_q[Inbound] + 1'b1;
        req_valid_q[Inbound] <= 1'b1;
        req_q[Inbound] <= request_msg(
            tile_id_i, SlotInbound, reqnum_q[Inbound] + 1'b1, 1'b1, 1'b0, to_op(cluster_in_i)
        );
      end
    end
  end

  // Hand the command to the fabric and wait for its ack
  wren_sdn_fabric #(
      .fence_req_t  (fence_req_t),
      .cluster_tag_t(cluster_tag_t)
  ) u_fabric (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .take_i                  (take_cmd),
      .cmd_i                   (cmd_i),
      .epoch_i                 (epoch_i),
      .done_i                  (cmd_rsp_valid_q && cmd_rsp_ready_i),
      .timeout_i               (fabric_timeout_i),
      .cluster_out_valid_o     (cluster_out_valid_o),
      .cluster_out_ready_i     (cluster_out_ready_i),
      .cluster_out_o           (cluster_out_o),
      .cluster_out_tag_o       (cluster_out_tag_o),
      .cluster_out_ack_i       (cluster_out_ack_i),
      .cluster_out_ack_tag_i   (cluster_out_ack_tag_i),
      .cluster_out_ack_failed_i(cluster_out_ack_failed_i),
      .answered_o              (fabric_answered),
      .failed_o                (fabric_failed),
      .timeout_o               (fabric_timeout_o),
      .timeout_epoch_o         (fabric_timeout_epoch_o),
      .stray_ack_o             (stray_ack_o),
      .stray_ack_failed_o      (stray_ack_failed_o)
  );

  // Fence responses and the command tracker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_rsp_valid_q <= 1'b0;
      fence_rsp_q <= '0;
      cmd_busy_q <= 1'b0;
      cmd_local_done_q <= 1'b0;
      cmd_status_q <= StatusOk;
      cmd_rsp_valid_q <= 1'b0;
      cluster_in_ack_q <= 1'b0;
      cluster_in_ack_failed_q <= 1'b0;
    end else begin
      if (fence_rsp_valid_q && fence_rsp_ready_i) begin
        fence_rsp_valid_q <= 1'b0;
      end
      if (done_match[Originator] && (state_q[Originator] == SlotWait) && !orig_is_cmd_q) begin
        fence_rsp_valid_q  <= 1'b1;
        fence_rsp_q.status <= done_i.status;
      end else if (give_up[Originator] && !orig_is_cmd_q) begin
        fence_rsp_valid_q  <= 1'b1;
        fence_rsp_q.status <= StatusFailed;
      end

      // Track the command until both its local done and the fabric's side have ended
      if (take_cmd) begin
        cmd_busy_q <= 1'b1;
        cmd_local_done_q <= 1'b0;
      end
      if (done_match[Originator] && (state_q[Originator] == SlotWait) && orig_is_cmd_q) begin
        cmd_local_done_q <= 1'b1;
        cmd_status_q <= done_i.status;
      end else if (give_up[Originator] && orig_is_cmd_q) begin
        cmd_local_done_q <= 1'b1;
        cmd_status_q <= StatusFailed;
      end
      if (cmd_busy_q && cmd_local_done_q && fabric_answered && !cmd_rsp_valid_q) begin
        cmd_rsp_valid_q <= 1'b1;
      end
      if (cmd_rsp_valid_q && cmd_rsp_ready_i) begin
        cmd_rsp_valid_q <= 1'b0;
        cmd_busy_q <= 1'b0;
        cmd_local_done_q <= 1'b0;
      end

      // Acknowledge an inbound invalidate at its local done, or when its slot gives up
      cluster_in_ack_q <= (done_match[Inbound] && (state_q[Inbound] == SlotWait)) ||
          give_up[Inbound];
      cluster_in_ack_failed_q <= give_up[Inbound] ||
          (done_match[Inbound] && (done_i.status == StatusFailed));
    end
  end

  // Outputs
  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign synced_o = synced_q;
  assign fence_rsp_valid_o = fence_rsp_valid_q;
  assign fence_rsp_o = fence_rsp_q;
  assign cmd_rsp_valid_o = cmd_rsp_valid_q;
  assign cmd_rsp_o.status = fabric_failed ? StatusFailed : cmd_status_q;
  assign cluster_in_ack_o = cluster_in_ack_q;
  assign cluster_in_ack_failed_o = cluster_in_ack_q && cluster_in_ack_failed_q;
  assign start_event_o = ShootdownWidth'(take_fence) + ShootdownWidth'(take_cmd) +
      ShootdownWidth'(take_inbound);
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_retransmit
    assign retransmit_o[slot] = retransmit[slot];
    assign give_up_o[slot] = give_up[slot];
  end

  // Assertions
  // verilog_format: off
  FenceRspHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_rsp_valid_o && !fence_rsp_ready_i |=> fence_rsp_valid_o && $stable(fence_rsp_o));

  CmdRspHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_rsp_valid_o && !cmd_rsp_ready_i |=> cmd_rsp_valid_o && $stable(cmd_rsp_o));

  ReqHeld0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o[0] && !req_ready_i[0] && !done_match[Originator] && !sync_complete &&
    !give_up[Originator] |=>
    req_valid_o[0]);

  // A new request may replace a cancel that has not left
  ReqHeld1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o[1] && !req_ready_i[1] && !done_match[Inbound] && !give_up[Inbound] &&
    !take_inbound |=>
    req_valid_o[1] && $stable(req_o[1]));

  NoWorkBeforeSync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !synced_q |-> !take_fence && !take_cmd && !take_inbound);

  InboundNeverWaitsOnFabric :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    synced_q && (state_q[Inbound] == SlotIdle) && !cluster_in_ack_q |-> cluster_in_ready_o);

  NewNumberPerRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_fence || take_cmd |=> reqnum_q[Originator] == $past(reqnum_q[Originator]) + 1'b1);

  DoneOnlyWhenOutstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_match[Inbound] |-> state_q[Inbound] == SlotWait);

  OneCommandAtATime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cmd |-> !cmd_busy_q);

  CommandWithEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cmd |-> epoch_valid_i);

  FenceOnlyWhenReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take_fence && take_cmd) && (!take_fence || fence_ready_o));

  CommandAnsweredAfterFabric :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_rsp_valid_o |-> fabric_answered && cmd_local_done_q);

  GiveUpOnlyWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    give_up_o[Originator] |-> !fence_rsp_valid_q && (orig_is_cmd_q -> !cmd_local_done_q));

  InboundFailedOnlyWithAck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cluster_in_ack_failed_o |-> cluster_in_ack_o);

  SyncEndsAtAdoptedDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_complete |=> synced_q && (state_q[Originator] == SlotIdle) && !req_valid_o[Originator]);

  CancelAfterGiveUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    give_up[Inbound] |=> req_valid_o[Inbound] && (req_o[Inbound].msg == InvCancel));

  AnsweredSlotNeverRepeats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_match[Originator] |-> !retransmit_o[Originator] && !give_up_o[Originator]);

  AnsweredInboundNeverRepeats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_match[Inbound] |-> !retransmit_o[Inbound] && !give_up_o[Inbound]);

  InboundAckFollowsDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_match[Inbound] |=>
    cluster_in_ack_o && (cluster_in_ack_failed_o == ($past(done_i.status) == StatusFailed)));

  SlotStateKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q[Originator] != 2'd3) && (state_q[Inbound] inside {SlotIdle, SlotWait}));
  // verilog_format: on

endmodule
