// Shootdown sequencer

module wren_sdn_seq
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type inv_msg_t = wren_inv_msg_t
) (
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic       [ TileWidth-1:0] tile_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the shootdown timeout and retry limit apply here
    input  wren_ctrl_t                  ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Requests, acknowledgements and query replies, from the ring and from this tile
    input  logic                        ring_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // routing fields are not needed past the receiver
    input  inv_msg_t                    ring_i,
    input  logic                        local_valid_i,
    input  inv_msg_t                    local_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Broadcasts, retransmissions, dones and queries
    output logic                        tx_valid_o,
    input  logic                        tx_ready_i,
    output inv_msg_t                    tx_o,
    input  logic                        tx_pending_i,
    // Own query copies back round the ring
    input  logic                        query_back_valid_i,
    input  logic       [RetryWidth-1:0] query_back_copy_i,
    // Broadcast that an L1 of this tile waits for
    input  logic                        resync_i,
    // Cancelled broadcast, whose copies not yet on the ring leave as a catch-up
    output logic                        cancelled_o,
    output logic       [EpochWidth-1:0] cancelled_epoch_o,
    // Events
    output logic                        retransmit_o,
    output logic                        hold_timeout_o,
    output wren_err_t                   err_fatal_o
);

  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned NumEntries = 2 * NumTiles;
  localparam int unsigned EntryWidth = $clog2(NumEntries);
  localparam int unsigned TileIndexWidth = (NumTiles > 1) ? $clog2(NumTiles) : 1;
  localparam logic [EpochWidth-1:0] EpochOne = EpochWidth'(1);
  localparam logic [EpochWidth-1:0] RecoveryJump = EpochWidth'(256);
  localparam int unsigned OwedWidth = HoldCountWidth + TileWidth + 1;
  localparam int unsigned HoldLimit = Cfg.sdn_hold_limit;
  localparam int unsigned HoldTimerWidth = $clog2(HoldLimit + 1);

  typedef enum logic [2:0] {
    SeqBoot    = 3'd0,
    SeqQuery   = 3'd1,
    SeqIdle    = 3'd2,
    SeqCollect = 3'd3,
    SeqRetx    = 3'd4,
    SeqDone    = 3'd5,
    SeqHold    = 3'd6,
    SeqOff     = 3'd7
  } seq_state_e;

  typedef wren_sdn_entry_t entry_t;

  // Recovery flush after a reset of the sequencer
  localparam wren_inv_op_t FullOp = '{
      kind: FenceSfenceVma,
      use_addr: 1'b0,
      use_id: 1'b0,
      full: 1'b1,
      vpn: '0,
      asid: '0,
      vmid: '0
  };

  seq_state_e state_q;
  logic active;

  // Queue, one entry per slot per tile
  logic grant_valid;
  logic [EntryWidth-1:0] grant_index;
  entry_t grant_entry;
  logic start;
  logic busy;
  logic queue_cancel;
  logic busy_cancel;
  logic cancel_q;
  logic complete;
  logic again_valid;
  logic [EntryWidth-1:0] again_index;
  logic [ReqNumWidth-1:0] again_reqnum;
  logic again_failed;
  logic [EpochWidth-1:0] again_epoch;
  logic again_take;

  // Broadcast in progress
  logic [EpochWidth-1:0] epoch_q;
  logic [EpochWidth-1:0] act_epoch_q;
  logic act_recovery_q;
  logic act_catchup_q;
  logic catchup_q;
  logic start_catchup;
  entry_t catchup_entry;
  logic [TileWidth-1:0] act_origin_q;
  wren_slot_e act_slot_q;
  entry_t act_q;
  logic [NumTiles-1:0] acked_q;
  logic [NumTiles-1:0] retx_q;
  logic [RetryWidth-1:0] retries_q;
  logic [TimeoutWidth-1:0] timer_q;
  logic failed_q;
  logic cancelled_q;
  logic hold_req_q;

  // Timing of the broadcast in progress, carried in its flits. Its period is the smaller of its
  // own timeout and the previous broadcast's, so that after a raise of the timeout a tile that
  // still carries the old value hears a lost first copy's repeat within its own window.
  wren_sdn_timing_t act_timing_q;
  logic [TimeoutWidth-1:0] act_period_q;
  logic [TimeoutWidth-1:0] last_timeout_q;
  logic [TimeoutWidth-1:0] start_period;
  wren_sdn_timing_t start_timing;

  // Tagged answers of the held walks, announced by their home tiles and released by their L1s
  logic [NumTiles-1:0] holders_q;
  logic [NumTiles-1:0] announced_q;
  logic signed [OwedWidth-1:0] owed_q;

  // Hold limit, counted once the done has left and never restarted in the hold
  logic [HoldTimerWidth-1:0] hold_timer_q;
  logic hold_started_q;
  logic hold_running;
  logic hold_expired;

  // Query after reset
  logic [NumTiles-1:0] replied_q;
  logic query_valid_q;
  logic [EpochWidth-1:0] query_max_q;

  logic tx_valid_q;
  inv_msg_t tx_q;
  logic tx_free;
  logic unsent;

  logic [NumTiles-1:0] present;
  logic [NumTiles-1:0] ack_set;
  logic [NumTiles-1:0] reply_set;
  logic ring_ack;
  logic local_ack;
  logic ring_reply;
  logic local_reply;
  logic all_acked;
  logic all_replied;
  logic expired;
  logic again_slot;
  logic out_of_retries;
  logic hold_seen;
  logic ring_release;
  logic local_release;
  logic ring_count;
  logic local_count;
  logic [NumTiles-1:0] holder_set;
  logic [NumTiles-1:0] announce_set;
  logic [NumTiles-1:0] holders;
  logic [NumTiles-1:0] announced;
  logic signed [OwedWidth-1:0] owed;
  logic released;
  logic [TileWidth-1:0] retx_tile;
  logic query_found;
  logic [EpochWidth-1:0] query_best;
  logic query_send;
  logic query_repeat;
  logic broadcast_retransmit;
  logic query_retransmit;
  logic [EpochWidth-1:0] recovery_epoch;

  assign active = (tile_id_i == '0);
  assign tx_free = !tx_valid_q || tx_ready_i;

  // Hold the timer at zero until the last flit is on the ring, so that a stalled ring
  // delays the timeout instead of causing early repeats
  assign unsent = tx_valid_q || tx_pending_i;

  assign present = '1;

  // Queue with the kept dones, requests and cancels
  assign busy = (state_q inside {SeqCollect, SeqRetx, SeqDone}) && !act_recovery_q &&
      !act_catchup_q && !act_q.sync;
  assign complete = (state_q == SeqDone) && tx_free && busy && !cancelled_q;

  wren_sdn_queue #(
      .Cfg      (Cfg),
      .inv_msg_t(inv_msg_t)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_id_i        (tile_id_i),
      .active_i         (active),
      .ring_valid_i     (ring_valid_i && (ring_i.msg inside {InvRequest, InvCancel})),
      .ring_i           (ring_i),
      .local_valid_i    (local_valid_i && (local_i.msg inside {InvRequest, InvCancel})),
      .local_i          (local_i),
      .busy_i           (busy),
      .busy_index_i     (EntryWidth'({act_origin_q, act_slot_q})),
      .busy_reqnum_i    (act_q.reqnum),
      .busy_cancel_o    (queue_cancel),
      .grant_valid_o    (grant_valid),
      .grant_index_o    (grant_index),
      .grant_entry_o    (grant_entry),
      .start_i          (start),
      .complete_i       (complete),
      .complete_failed_i(failed_q),
      .complete_epoch_i (act_epoch_q),
      .owed_valid_o     (again_valid),
      .owed_index_o     (again_index),
      .owed_reqnum_o    (again_reqnum),
      .owed_failed_o    (again_failed),
      .owed_epoch_o     (again_epoch),
      .owed_take_i      (again_take)
  );

  // Send a catch-up for a stuck L1 miss entry of this tile, which sends no sync, only when no
  // request waits, because any broadcast moves the epoch on
  assign start_catchup = (state_q == SeqIdle) && tx_free &&
      (catchup_q || (active && resync_i && !grant_valid));
  assign start = (state_q == SeqIdle) && !catchup_q && grant_valid && tx_free;

  // Act on a cancel of the broadcast in progress in the cycle after it arrives, which also
  // covers a cancel in the cycle in which its entry is picked. The register keeps the queue's
  // compare off the paths to the fatal record and to the copies waiting in this tile.
  assign busy_cancel = cancel_q;

  // Send a kept done again when the output register is not needed for the broadcast
  assign again_slot = (state_q inside {SeqCollect, SeqHold}) ||
      ((state_q == SeqIdle) && !start && !start_catchup);
  assign again_take = again_valid && again_slot && tx_free;

  // Timing latched by the next broadcast
  assign start_timing = '{timeout: ctrl_i.sdn_timeout, retries: ctrl_i.sdn_retries};
  assign start_period = (ctrl_i.sdn_timeout < last_timeout_q) ? ctrl_i.sdn_timeout : last_timeout_q;

  // Catch-up broadcast, a sync with no originator that cleans nothing at a tile in step
  always_comb begin
    catchup_entry = '0;
    catchup_entry.sync = 1'b1;
  end

  // Acknowledgements and replies of this cycle
  assign ring_ack = ring_valid_i && (ring_i.msg == InvAck) && (ring_i.epoch == act_epoch_q) &&
      (int'(ring_i.src) < NumTiles);
  assign local_ack = local_valid_i && (local_i.msg == InvAck) && (local_i.epoch == act_epoch_q);
  assign ring_reply = ring_valid_i && (ring_i.msg == InvQuery) && (int'(ring_i.src) < NumTiles);
  assign local_reply = local_valid_i && (local_i.msg == InvQuery);

  always_comb begin
    ack_set   = '0;
    reply_set = '0;
    if (ring_ack) begin
      ack_set[TileIndexWidth'(ring_i.src)] = 1'b1;
    end
    if (local_ack) begin
      ack_set[TileIndexWidth'(tile_id_i)] = 1'b1;
    end
    if (ring_reply) begin
      reply_set[TileIndexWidth'(ring_i.src)] = 1'b1;
    end
    if (local_reply) begin
      reply_set[TileIndexWidth'(tile_id_i)] = 1'b1;
    end
  end

  // Hold requests ride on acknowledgements. Releases and counts carry the held walk's start
  // epoch, which is the epoch of the broadcast that asked for the hold, so one left over from an
  // earlier hold ends nothing. A count (hold set) comes from the home tile once its held walk
  // has answered, and a release from a tile whose L1s took tagged answers, each with its number
  // of answers in count.
  assign hold_seen = (ring_ack && ring_i.hold) || (local_ack && local_i.hold);
  assign ring_release = ring_valid_i && (ring_i.msg == InvRelease) &&
      (ring_i.epoch == act_epoch_q) && (int'(ring_i.src) < NumTiles);
  assign local_release = local_valid_i && (local_i.msg == InvRelease) &&
      (local_i.epoch == act_epoch_q);
  assign ring_count = ring_release && ring_i.hold;
  assign local_count = local_release && local_i.hold;

  always_comb begin
    holder_set   = '0;
    announce_set = '0;
    owed         = owed_q;
    if (ring_ack && ring_i.hold) begin
      holder_set[TileIndexWidth'(ring_i.src)] = 1'b1;
    end
    if (local_ack && local_i.hold) begin
      holder_set[TileIndexWidth'(tile_id_i)] = 1'b1;
    end
    if (ring_count) begin
      announce_set[TileIndexWidth'(ring_i.src)] = 1'b1;
      owed = owed + OwedWidth'(ring_i.count);
    end else if (ring_release) begin
      owed = owed - OwedWidth'(ring_i.count);
    end
    if (local_count) begin
      announce_set[TileIndexWidth'(tile_id_i)] = 1'b1;
      owed = owed + OwedWidth'(local_i.count);
    end else if (local_release) begin
      owed = owed - OwedWidth'(local_i.count);
    end
  end

  // Every tile that asked for the hold has given its count, and every tagged answer is taken
  assign holders = holders_q | holder_set;
  assign announced = announced_q | announce_set;
  assign released = ((holders & ~announced) == '0) && (owed <= 0);

  assign all_acked = ((acked_q | ack_set) & present) == present;
  assign all_replied = ((replied_q | reply_set) & present) == present;
  assign expired = (state_q == SeqQuery) ? (timer_q >= ctrl_i.sdn_timeout) :
      (timer_q >= act_period_q);

  // Start the hold limit when the done leaves the output register. A kept done sent later
  // only follows it, so it must not restart the count.
  assign hold_running = hold_started_q || !tx_valid_q || tx_ready_i;
  assign hold_expired = 32'(hold_timer_q) >= HoldLimit;
  assign out_of_retries = (state_q == SeqQuery) ? (retries_q >= ctrl_i.sdn_retries) :
      (retries_q >= act_timing_q.retries);

  // Lowest tile still owed a retransmission
  always_comb begin
    retx_tile = '0;
    for (int tile = NumTiles - 1; tile >= 0; tile--) begin
      if (retx_q[tile]) begin
        retx_tile = TileWidth'(tile);
      end
    end
  end

  // Highest valid epoch among the replies of this cycle and before
  always_comb begin
    query_found = query_valid_q;
    query_best  = query_max_q;
    if (ring_reply && ring_i.epoch_valid) begin
      if (!query_found || epoch_newer(ring_i.epoch, query_best)) begin
        query_best = ring_i.epoch;
      end
      query_found = 1'b1;
    end
    if (local_reply && local_i.epoch_valid) begin
      if (!query_found || epoch_newer(local_i.epoch, query_best)) begin
        query_best = local_i.epoch;
      end
      query_found = 1'b1;
    end
  end

  // Jump the recovery epoch 256 past the highest reply. This tile cleans its own copy of a
  // broadcast before the ring copy leaves, and a tile that does not answer may hold epochs
  // that no other tile received, so an epoch used before the reset can be newer than every
  // reply. The jump stays small because requests from before several resets in a row must
  // still compare as older than the tile epochs.
  assign recovery_epoch = (query_found ? query_best : '0) + EpochOne + RecoveryJump;

  // Message builders
  function automatic inv_msg_t broadcast_msg(
      logic [TileWidth-1:0] tile, logic bcast, logic [TileWidth-1:0] dst,
      logic [EpochWidth-1:0] epoch, logic recovery, logic [TileWidth-1:0] origin, wren_slot_e slot,
      entry_t entry, wren_sdn_timing_t timing);
    inv_msg_t msg;
    msg = '0;
    msg.msg = InvBroadcast;
    msg.dst = dst;
    msg.src = tile;
    msg.bcast = bcast;
    msg.slot = slot;
    msg.reqnum = entry.reqnum;
    msg.origin = origin;
    msg.global_inv = entry.global_inv || recovery;
    msg.sync = entry.sync || recovery;
    msg.epoch = epoch;
    msg.timing = timing;
    msg.op = recovery ? FullOp : entry.op;
    return msg;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqBoot;
      epoch_q <= '0;
      act_epoch_q <= '0;
      act_recovery_q <= 1'b0;
      act_catchup_q <= 1'b0;
      catchup_q <= 1'b0;
      act_origin_q <= '0;
      act_slot_q <= SlotOriginator;
      act_q <= '0;
      acked_q <= '0;
      retx_q <= '0;
      retries_q <= '0;
      timer_q <= '0;
      failed_q <= 1'b0;
      cancelled_q <= 1'b0;
      cancel_q <= 1'b0;
      act_timing_q <= '0;
      act_period_q <= '0;
      last_timeout_q <= TimeoutWidth'(Cfg.sdn_timeout);
      hold_req_q <= 1'b0;
      holders_q <= '0;
      announced_q <= '0;
      owed_q <= '0;
      replied_q <= '0;
      query_valid_q <= 1'b0;
      query_max_q <= '0;
      tx_valid_q <= 1'b0;
      tx_q <= '0;
      hold_timer_q <= '0;
      hold_started_q <= 1'b0;
    end else begin
      if (tx_valid_q && tx_ready_i) begin
        tx_valid_q <= 1'b0;
      end
      timer_q <= unsent ? '0 : timer_q + 1'b1;
      cancel_q <= queue_cancel;
      replied_q <= replied_q | reply_set;
      holders_q <= holders;
      announced_q <= announced;
      owed_q <= owed;

      // Count the hold from the done's departure
      if (state_q != SeqHold) begin
        hold_timer_q   <= '0;
        hold_started_q <= 1'b0;
      end else if (hold_running) begin
        hold_started_q <= 1'b1;
        if (!hold_expired) begin
          hold_timer_q <= hold_timer_q + 1'b1;
        end
      end

      // Send a kept done again, the broadcast's own messages below take precedence
      if (again_take) begin
        tx_valid_q <= 1'b1;
        tx_q <= '0;
        tx_q.msg <= InvDone;
        tx_q.dst <= TileWidth'(again_index >> 1);
        tx_q.src <= tile_id_i;
        tx_q.slot <= wren_slot_e'(again_index[0]);
        tx_q.reqnum <= again_reqnum;
        tx_q.status <= again_failed ? StatusFailed : StatusOk;
        tx_q.epoch <= again_epoch;
      end

      unique case (state_q)
        SeqBoot: begin
          state_q <= active ? SeqQuery : SeqOff;
          replied_q <= '0;
          query_valid_q <= 1'b0;
          retries_q <= '0;
          timer_q <= '0;
          tx_valid_q <= active;
          tx_q <= '0;
          tx_q.msg <= InvQuery;
          tx_q.src <= tile_id_i;
          tx_q.bcast <= 1'b1;
        end

        // Collect the highest valid epoch on the ring, then flush with the next one
        SeqQuery: begin
          query_valid_q <= query_found;
          query_max_q   <= query_best;
          if ((all_replied || (expired && out_of_retries)) && tx_free) begin
            epoch_q <= recovery_epoch;
            act_epoch_q <= recovery_epoch;
            act_recovery_q <= 1'b1;
            act_catchup_q <= 1'b0;
            act_origin_q <= tile_id_i;
            act_slot_q <= SlotOriginator;
            act_q <= '0;
            acked_q <= '0;
            retries_q <= '0;
            timer_q <= '0;
            failed_q <= 1'b0;
            cancelled_q <= 1'b0;
            act_timing_q <= start_timing;
            act_period_q <= start_period;
            last_timeout_q <= ctrl_i.sdn_timeout;
            hold_req_q <= 1'b0;
            holders_q <= '0;
            announced_q <= '0;
            owed_q <= '0;
            tx_valid_q <= 1'b1;
            tx_q <= broadcast_msg(
                tile_id_i,
                1'b1,
                '0,
                recovery_epoch,
                1'b1,
                tile_id_i,
                SlotOriginator,
                '0,
                start_timing
            );
            state_q <= SeqCollect;
          end else if (expired && tx_free) begin
            retries_q <= retries_q + 1'b1;
            timer_q <= '0;
            tx_valid_q <= 1'b1;
            tx_q.reqnum <= ReqNumWidth'(retries_q + 1'b1);
          end
        end

        // Follow a failed broadcast with a catch-up broadcast, so that a tile that missed
        // it adopts a newer epoch without waiting for the next shootdown, and send one for a
        // stuck L1 miss entry of this tile
        SeqIdle: begin
          if (start_catchup) begin
            catchup_q <= 1'b0;
            epoch_q <= epoch_q + EpochOne;
            act_epoch_q <= epoch_q + EpochOne;
            act_recovery_q <= 1'b0;
            act_catchup_q <= 1'b1;
            act_origin_q <= tile_id_i;
            act_slot_q <= SlotOriginator;
            act_q <= catchup_entry;
            acked_q <= '0;
            retries_q <= '0;
            timer_q <= '0;
            failed_q <= 1'b0;
            cancelled_q <= 1'b0;
            act_timing_q <= start_timing;
            act_period_q <= start_period;
            last_timeout_q <= ctrl_i.sdn_timeout;
            hold_req_q <= 1'b0;
            holders_q <= '0;
            announced_q <= '0;
            owed_q <= '0;
            tx_valid_q <= 1'b1;
            tx_q <= broadcast_msg(
                tile_id_i,
                1'b1,
                '0,
                epoch_q + EpochOne,
                1'b0,
                tile_id_i,
                SlotOriginator,
                catchup_entry,
                start_timing
            );
            state_q <= SeqCollect;
          end else if (start) begin
            epoch_q <= epoch_q + EpochOne;
            act_epoch_q <= epoch_q + EpochOne;
            act_recovery_q <= 1'b0;
            act_catchup_q <= 1'b0;
            act_origin_q <= TileWidth'(grant_index >> 1);
            act_slot_q <= wren_slot_e'(grant_index[0]);
            act_q <= grant_entry;
            acked_q <= '0;
            retries_q <= '0;
            timer_q <= '0;
            failed_q <= 1'b0;
            cancelled_q <= 1'b0;
            act_timing_q <= start_timing;
            act_period_q <= start_period;
            last_timeout_q <= ctrl_i.sdn_timeout;
            hold_req_q <= 1'b0;
            holders_q <= '0;
            announced_q <= '0;
            owed_q <= '0;
            tx_valid_q <= 1'b1;
            tx_q <= broadcast_msg(
                tile_id_i,
                1'b1,
                '0,
                epoch_q + EpochOne,
                1'b0,
                TileWidth'(grant_index >> 1),
                wren_slot_e'(grant_index[0]),
                grant_entry,
                start_timing
            );
            state_q <= SeqCollect;
          end
        end

        // Wait for every tile, repeating the broadcast to the missing ones. A cancel from the
        // originating slot, which has answered with a failed status, ends the broadcast as failed
        // with no done, and the catch-up brings every tile that missed it into step. Its copies
        // that have not reached the ring yet leave as catch-ups (see cancelled_o).
        SeqCollect, SeqRetx: begin
          acked_q <= acked_q | ack_set;
          if (hold_seen) begin
            hold_req_q <= 1'b1;
          end
          if (busy_cancel) begin
            failed_q <= !all_acked;
            cancelled_q <= 1'b1;
            state_q <= SeqDone;
          end else if (state_q == SeqRetx) begin
            timer_q <= '0;
            if (tx_free) begin
              if ((retx_q & ~ack_set) == '0) begin
                state_q <= SeqCollect;
              end else begin
                retx_q[TileIndexWidth'(retx_tile)] <= 1'b0;
                tx_valid_q <= !ack_set[TileIndexWidth'(retx_tile)];
                tx_q <= broadcast_msg(
                    tile_id_i,
                    1'b0,
                    retx_tile,
                    act_epoch_q,
                    act_recovery_q,
                    act_origin_q,
                    act_slot_q,
                    act_q,
                    act_timing_q
                );
              end
            end
          end else if (all_acked && tx_free) begin
            state_q <= SeqDone;
          end else if (expired && out_of_retries) begin
            failed_q <= 1'b1;
            state_q  <= SeqDone;
          end else if (expired) begin
            retries_q <= retries_q + 1'b1;
            retx_q <= present & ~(acked_q | ack_set);
            state_q <= SeqRetx;
          end
        end

        // Done to the originator, ahead of any later broadcast on the same path
        SeqDone: begin
          if (tx_free) begin
            timer_q <= '0;
            retx_q <= '0;
            tx_valid_q <= !act_recovery_q && !act_catchup_q && !cancelled_q;
            catchup_q <= failed_q && !act_catchup_q;
            tx_q <= '0;
            tx_q.msg <= InvDone;
            tx_q.dst <= act_origin_q;
            tx_q.src <= tile_id_i;
            tx_q.slot <= act_slot_q;
            tx_q.reqnum <= act_q.reqnum;
            tx_q.sync <= act_q.sync;
            tx_q.status <= failed_q ? StatusFailed : StatusOk;
            tx_q.epoch <= act_epoch_q;
            tx_q.op <= act_q.op;
            state_q <= (hold_req_q && !failed_q && !released) ? SeqHold : SeqIdle;
          end
        end

        // Hold the next broadcast until a starved walk has answered
        SeqHold: begin
          if (released || hold_expired) begin
            hold_req_q <= 1'b0;
            state_q <= SeqIdle;
          end
        end

        SeqOff: state_q <= SeqOff;

        default: state_q <= SeqBoot;
      endcase
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_o = tx_q;
  assign cancelled_o = cancelled_q || ((state_q inside {SeqCollect, SeqRetx}) && busy_cancel);
  assign cancelled_epoch_o = act_epoch_q;
  assign hold_timeout_o = (state_q == SeqHold) && !released && hold_expired;
  // Number each query copy, and record a query repeat only once its ledger shows a loss
  assign query_send = ((state_q == SeqBoot) && active) || query_repeat;
  assign query_repeat = (state_q == SeqQuery) && !all_replied && expired && !out_of_retries &&
      tx_free;

  wren_sdn_query #(
      .Cfg(Cfg)
  ) u_query (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .send_valid_i (query_send),
      .send_repeat_i(query_repeat),
      .send_copy_i  ((state_q == SeqBoot) ? '0 : retries_q + 1'b1),
      .back_valid_i (query_back_valid_i),
      .back_copy_i  (query_back_copy_i),
      .missing_i    (!all_replied),
      .busy_i       (broadcast_retransmit),
      .retransmit_o (query_retransmit)
  );

  assign broadcast_retransmit = (state_q == SeqRetx) && tx_free && ((retx_q & ~ack_set) != '0);
  assign retransmit_o = broadcast_retransmit || query_retransmit;

  // Fatal record names the missing tiles
  always_comb begin
    err_fatal_o = '0;
    if (((state_q == SeqCollect) && !all_acked && expired && out_of_retries && !busy_cancel) ||
        ((state_q inside {SeqCollect, SeqRetx}) && busy_cancel && !all_acked)) begin
      err_fatal_o.valid = 1'b1;
      err_fatal_o.severity = SevFatal;
      err_fatal_o.info = '0;
      err_fatal_o.info[NumTiles-1:0] = present & ~(acked_q | ack_set);
      err_fatal_o.info[ErrInfoWidth-1-:EpochWidth] = act_epoch_q;
    end
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (NumEntries <= Cfg.seq_queue_depth)
    else $error("wren_sdn_seq: two queue entries per tile exceed seq_queue_depth");
    assert (Cfg.sdn_hold_limit >= 1)
    else $error("wren_sdn_seq: sdn_hold_limit must be at least 1");
  end

  TxHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(tx_o));

  OffTilesStayOff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !active && (state_q != SeqBoot) |-> (state_q == SeqOff) && !tx_valid_o);

  OneBroadcastAtATime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |-> (state_q == SeqIdle));

  CatchUpOnlyAfterFailure :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(catchup_q) |-> $past(failed_q) && !$past(act_catchup_q));

  CatchUpBeforeQueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) catchup_q |-> !start);

  EpochsAdvanceByOne :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |=> epoch_q == $past(epoch_q) + EpochOne);

  DoneOnlyWhenCompleteOrFailed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqDone) |-> failed_q || ((acked_q & present) == present));

  AckedOnlyPresent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acked_q & ~present) == '0);

  HoldWithinLimit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqHold) |-> 32'(hold_timer_q) <= HoldLimit);

  HoldEndsAtLimit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqHold) && hold_expired |=> (state_q == SeqIdle));

  NoStartInHold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqHold) |-> !start && !start_catchup);

  HoldTimerMonotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqHold) && $past(state_q == SeqHold) && $past(hold_started_q) |->
        hold_timer_q >= $past(hold_timer_q));

  HoldOnlyAfterRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqHold) |-> holders_q != '0);

  DoneFollowsBroadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_valid_o && (tx_o.msg == InvDone) |-> !epoch_newer(tx_o.epoch, epoch_q));

  CancelEndsBroadcast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cancelled_o && (state_q inside {SeqCollect, SeqRetx}) |=> (state_q == SeqDone) && cancelled_q);

  CancelledSendsNoDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqDone) && cancelled_q && tx_free |=> !tx_valid_o);

  PeriodWithinTimeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q inside {SeqCollect, SeqRetx, SeqHold}) |-> act_period_q <= act_timing_q.timeout);
  // verilog_format: on

endmodule
