// Shootdown local cleaning and tile epoch

module wren_sdn_clean
  import wren_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // cleaning needs no sizes
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type inv_msg_t = wren_inv_msg_t
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [ TileWidth-1:0] tile_id_i,
    // Broadcasts and queries from the sequencer, always accepted
    input  logic                            bcast_valid_i,
    input  inv_msg_t                        bcast_i,
    input  logic                            query_valid_i,
    // Acknowledgements and query replies to the sequencer
    output logic                            ack_valid_o,
    input  logic                            ack_ready_i,
    output inv_msg_t                        ack_o,
    output logic                            reply_valid_o,
    input  logic                            reply_ready_i,
    output inv_msg_t                        reply_o,
    // Tile epoch
    output logic           [EpochWidth-1:0] epoch_o,
    output logic                            epoch_valid_o,
    output logic                            adopting_o,
    // L1 cleaning window
    output logic                            l1_clean_valid_o,
    output logic                            l1_clean_start_o,
    output wren_l1_clean_t                  l1_clean_o,
    // Slice cleaning
    output logic                            l2_clean_valid_o,
    input  logic                            l2_clean_ready_i,
    output wren_l2_clean_t                  l2_clean_o,
    input  logic                            l2_clean_done_i,
    // Walk caches
    output logic                            pwc_inv_valid_o,
    output wren_inv_op_t                    pwc_inv_o,
    input  logic                            pwc_inv_done_i,
    // Walks and queued fills
    output logic                            mark_valid_o,
    output wren_inv_op_t                    mark_o,
    output logic           [EpochWidth-1:0] mark_epoch_o,
    input  logic                            mark_done_i,
    input  logic                            walk_hold_i,
    input  logic                            hold_marked_i,
    output logic                            hold_o,
    // Count of the tagged walk
    input  logic                            held_valid_i,
    input  logic           [EpochWidth-1:0] held_epoch_i,
    // Events
    output logic                            cleaned_o
);

  typedef enum logic [2:0] {
    CleanIdle     = 3'd0,
    CleanMark     = 3'd1,
    CleanMarkWait = 3'd2,
    CleanSlice    = 3'd3,
    CleanDoneWait = 3'd4,
    CleanAck      = 3'd5
  } clean_state_e;

  localparam logic [EpochWidth-1:0] EpochOne = EpochWidth'(1);

  // Full flush used after a gap or by the sequencer's recovery broadcast
  localparam wren_inv_op_t FullOp = '{
      kind: FenceSfenceVma,
      use_addr: 1'b0,
      use_id: 1'b0,
      full: 1'b1,
      vpn: '0,
      asid: '0,
      vmid: '0
  };

  clean_state_e state_q;
  clean_state_e state_d;
  logic [EpochWidth-1:0] epoch_q;
  logic epoch_valid_q;
  logic [EpochWidth-1:0] clean_epoch_q;
  wren_inv_op_t clean_op_q;
  logic clean_l1_q;
  logic clean_gap_q;
  logic l2_done_q;
  logic pwc_done_q;
  logic hold_q;
  logic ask_q;
  logic [EpochWidth-1:0] ask_epoch_q;
  logic ask;

  logic pending_valid_q;
  inv_msg_t pending_q;

  logic ack_valid_q;
  inv_msg_t ack_q;
  logic reply_valid_q;
  inv_msg_t reply_q;

  logic take_pending;
  logic take_input;
  logic start_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // routing fields do not change the cleaning
  inv_msg_t start_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_recovery;
  logic start_gap;
  logic start_duplicate;
  logic start_noop;
  logic input_recovery;
  logic input_duplicate_of_current;
  logic finish;
  logic hold_end;
  logic [EpochWidth-1:0] newest_epoch;

  // Choose the broadcast to start
  assign take_pending = (state_q == CleanIdle) && pending_valid_q;
  assign take_input = (state_q == CleanIdle) && !pending_valid_q && bcast_valid_i;
  assign start_valid = take_pending || take_input;
  assign start_msg = take_pending ? pending_q : bcast_i;

  // Classify it against the tile epoch. A recovery flush is a gap unless the tile already holds
  // its epoch, which the epoch jump leaves only to a tile that has cleaned this flush.
  assign start_recovery = start_msg.sync && start_msg.op.full && (start_msg.epoch != epoch_q);
  assign start_gap = !epoch_valid_q || start_recovery || (epoch_newer(
      start_msg.epoch, epoch_q
  ) && (start_msg.epoch != epoch_q + EpochOne));
  assign start_duplicate = !start_gap && !epoch_newer(start_msg.epoch, epoch_q);
  assign start_noop = !start_gap && start_msg.sync;

  // Hold a broadcast that arrives during cleaning, dropping a copy of the current one
  assign input_recovery = bcast_i.sync && bcast_i.op.full;
  assign input_duplicate_of_current = (state_q != CleanIdle) && !input_recovery &&
      (bcast_i.epoch == clean_epoch_q);

  assign finish = (state_q == CleanAck);
  // Ask for a hold only when this cleaning restarts the named held walk
  assign ask = walk_hold_i && hold_marked_i;
  assign hold_end = hold_q && (!walk_hold_i || (held_valid_i && (held_epoch_i == ask_epoch_q)));

  // Newest epoch received, for the sequencer's query
  always_comb begin
    newest_epoch = epoch_q;
    if (state_q != CleanIdle) begin
      newest_epoch = clean_epoch_q;
    end
    if (pending_valid_q) begin
      newest_epoch = pending_q.epoch;
    end
  end

  // Cleaning sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CleanIdle: begin
        if (start_valid && !start_duplicate) begin
          state_d = start_noop ? CleanAck : CleanMark;
        end
      end
      CleanMark: state_d = CleanMarkWait;
      CleanMarkWait: begin
        if (mark_done_i) begin
          state_d = CleanSlice;
        end
      end
      CleanSlice: begin
        if (l2_clean_ready_i) begin
          state_d = CleanDoneWait;
        end
      end
      CleanDoneWait: begin
        if ((l2_done_q || l2_clean_done_i) && (pwc_done_q || pwc_inv_done_i)) begin
          state_d = CleanAck;
        end
      end
      CleanAck:  state_d = CleanIdle;
      default:   state_d = CleanIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CleanIdle;
      epoch_q <= '0;
      epoch_valid_q <= 1'b0;
      clean_epoch_q <= '0;
      clean_op_q <= '0;
      clean_l1_q <= 1'b0;
      clean_gap_q <= 1'b0;
      l2_done_q <= 1'b0;
      pwc_done_q <= 1'b0;
      hold_q <= 1'b0;
      ask_q <= 1'b0;
      ask_epoch_q <= '0;
      pending_valid_q <= 1'b0;
      pending_q <= '0;
    end else begin
      state_q <= state_d;

      // Latch a new cleaning
      if (start_valid && !start_duplicate) begin
        clean_epoch_q <= start_msg.epoch;
        clean_op_q <= start_gap ? FullOp : start_msg.op;
        clean_gap_q <= start_gap;
        clean_l1_q <= !start_noop &&
            (start_gap || start_msg.global_inv || (start_msg.origin == tile_id_i));
      end

      // Keep the newest waiting broadcast
      if (take_pending) begin
        pending_valid_q <= 1'b0;
      end
      if (bcast_valid_i && !take_input && !input_duplicate_of_current) begin
        pending_valid_q <= 1'b1;
        pending_q <= bcast_i;
      end

      // Track the slice and walk cache done pulses
      if (state_q == CleanSlice) begin
        l2_done_q  <= l2_clean_done_i;
        pwc_done_q <= pwc_done_q || pwc_inv_done_i;
      end else if (state_q == CleanDoneWait) begin
        l2_done_q  <= l2_done_q || l2_clean_done_i;
        pwc_done_q <= pwc_done_q || pwc_inv_done_i;
      end else begin
        l2_done_q  <= 1'b0;
        pwc_done_q <= 1'b0;
      end

      // Decide the hold when the walks are marked. The tag enable falls at a cleaning that does
      // not ask, at the tagged walk's count and when no walker is held, and the requesters
      // release the sequencer, so nothing is sent here when it falls.
      if (start_valid && !start_duplicate) begin
        ask_q <= 1'b0;
      end
      if ((state_q == CleanMarkWait) && mark_done_i) begin
        ask_q  <= ask;
        hold_q <= ask;
        if (ask) begin
          ask_epoch_q <= clean_epoch_q;
        end
      end else if (start_valid && !start_duplicate && start_noop) begin
        hold_q <= 1'b0;
      end else if (hold_end) begin
        hold_q <= 1'b0;
      end

      // Advance the epoch once the probe has retired
      if (finish) begin
        epoch_q <= clean_epoch_q;
        epoch_valid_q <= 1'b1;
      end
    end
  end

  // Acknowledgement register, a newer acknowledgement replaces an unsent one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_q <= '0;
    end else begin
      if (ack_valid_q && ack_ready_i) begin
        ack_valid_q <= 1'b0;
      end
      if (finish || (start_valid && start_duplicate)) begin
        ack_valid_q <= 1'b1;
        ack_q <= '0;
        ack_q.msg <= InvAck;
        ack_q.dst <= '0;
        ack_q.src <= tile_id_i;
        ack_q.hold <= ask_q && (finish || (start_msg.epoch == epoch_q));
        ack_q.epoch <= finish ? clean_epoch_q : start_msg.epoch;
      end
    end
  end

  // Query reply register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_valid_q <= 1'b0;
      reply_q <= '0;
    end else begin
      if (reply_valid_q && reply_ready_i) begin
        reply_valid_q <= 1'b0;
      end
      if (query_valid_i) begin
        reply_valid_q <= 1'b1;
        reply_q <= '0;
        reply_q.msg <= InvQuery;
        reply_q.dst <= '0;
        reply_q.src <= tile_id_i;
        reply_q.epoch_valid <= epoch_valid_q || (state_q != CleanIdle) || pending_valid_q;
        reply_q.epoch <= newest_epoch;
      end
    end
  end

  // Outputs
  assign ack_valid_o = ack_valid_q;
  assign ack_o = ack_q;
  assign reply_valid_o = reply_valid_q;
  assign reply_o = reply_q;
  assign epoch_o = epoch_q;
  assign hold_o = hold_q;
  assign epoch_valid_o = epoch_valid_q;

  // Keep the window open through the acknowledgement cycle, because the epoch advances only at
  // its end and a miss allocated in between would otherwise miss both the window and the epoch
  assign l1_clean_valid_o = clean_l1_q && (state_q != CleanIdle);
  assign l1_clean_start_o = clean_l1_q && (state_q == CleanMark);
  assign l1_clean_o.op = clean_op_q;
  assign l1_clean_o.epoch = clean_epoch_q;

  assign mark_valid_o = (state_q == CleanMark);
  assign mark_o = clean_op_q;
  assign mark_epoch_o = clean_epoch_q;

  // Pick the slice command from the operands
  always_comb begin
    l2_clean_o.op = clean_op_q;
    if (clean_op_q.full || (!clean_op_q.use_addr && !clean_op_q.use_id &&
                            (clean_op_q.kind == FenceSfenceVma))) begin
      l2_clean_o.cmd = CleanFlash;
    end else if (clean_op_q.use_addr && (clean_op_q.kind != FenceHfenceGvma)) begin
      l2_clean_o.cmd = CleanProbe;
    end else begin
      l2_clean_o.cmd = CleanScan;
    end
  end
  assign l2_clean_valid_o = (state_q == CleanSlice);

  assign pwc_inv_valid_o = (state_q == CleanSlice) && l2_clean_ready_i;
  assign pwc_inv_o = clean_op_q;

  assign cleaned_o = finish;
  assign adopting_o = (state_q != CleanIdle) || pending_valid_q || bcast_valid_i;

  // Assertions
  // verilog_format: off
  StateKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q inside {CleanIdle, CleanMark,
    CleanMarkWait, CleanSlice, CleanDoneWait, CleanAck});

  SliceValidHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_clean_valid_o && !l2_clean_ready_i |=> l2_clean_valid_o && $stable(l2_clean_o));

  AckHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o);

  ReplyHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reply_valid_o && !reply_ready_i |=> reply_valid_o);

  HoldSetOnlyByAskingMark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(hold_q) || $rose(ask_q) |->
        $past((state_q == CleanMarkWait) && mark_done_i && walk_hold_i && hold_marked_i));

  AckAsksOnlyForItsCleaning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(ack_valid_q) && ack_q.hold |-> $past(ask_q));

  EpochMovesOnlyAtAck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !finish |=> $stable(epoch_q) && $stable(epoch_valid_q));

  EpochNeverGoesBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish && !clean_gap_q |-> epoch_valid_q && (clean_epoch_q == epoch_q + EpochOne));

  WindowCoversCleaning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clean_l1_q && (state_q inside {CleanMarkWait, CleanSlice, CleanDoneWait}) |-> l1_clean_valid_o);

  MarkBeforeSlice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_clean_valid_o |-> $past(state_q) inside {CleanMarkWait, CleanSlice});

  NoDoneWithoutCommand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_clean_done_i |-> state_q inside {CleanSlice, CleanDoneWait});
  // verilog_format: on

endmodule
