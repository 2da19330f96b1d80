// Shootdown slot wait for a done

module wren_sdn_wait
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    localparam int unsigned NumEntries = 2 * Cfg.num_tiles,
    localparam int unsigned EntryWidth = $clog2(NumEntries)
) (
    input  logic                               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             [ EntryWidth-1:0] index_i,
    // Outstanding request or sync
    input  logic                               waiting_i,
    input  logic                               sync_i,
    input  logic             [ReqNumWidth-1:0] reqnum_i,
    input  logic                               start_i,
    input  logic                               sent_i,
    input  logic                               answered_i,
    // Broadcasts and queries taken by this tile
    input  logic                               heard_valid_i,
    input  logic                               heard_entry_i,
    input  logic                               heard_recovery_i,
    input  logic             [ EntryWidth-1:0] heard_index_i,
    input  logic             [ReqNumWidth-1:0] heard_reqnum_i,
    input  logic                               heard_sync_i,
    input  logic                               taken_i,
    input  logic                               query_i,
    input  wren_sdn_timing_t                   timing_i,
    // Send again, or end the wait
    output logic                               again_o,
    output logic                               retransmit_o,
    output logic                               give_up_o
);

  // A probe goes out two periods after a send without a done. It is free at the sequencer,
  // which drops a copy of the broadcast in progress and answers a completed one from its kept
  // done, so it need not wait for the queue.
  localparam int unsigned ProbePeriods = 2;
  localparam int unsigned ProbeWidth = RetryWidth + 2;

  // Entry broadcasts that may start before a queued request's own one: every other entry and
  // its catch-up, and the one in progress
  localparam int unsigned HeardLimit = 2 * NumEntries + 2;
  localparam int unsigned HeardWidth = $clog2(HeardLimit + 2);
  localparam int unsigned SilenceWidth = 10;

  // Silence past the periods that covers one hold at its limit, the done's wait at tile 0's
  // output and the ring and broadcast times around it at every timeout
  localparam int unsigned Allowance = Cfg.sdn_hold_limit + 34 * Cfg.num_tiles + 72;
  localparam int unsigned AllowanceWidth = $clog2(Allowance + 1);

  logic [TimeoutWidth-1:0] probe_timer_q;
  logic [ProbeWidth-1:0] probe_periods_q;
  logic [TimeoutWidth-1:0] silence_timer_q;
  logic [SilenceWidth-1:0] silence_periods_q;
  logic [SilenceWidth-1:0] silence_limit_q;
  logic [AllowanceWidth-1:0] allowance_q;
  logic sent_q;
  logic own_q;
  logic ref_valid_q;
  logic [EntryWidth-1:0] ref_index_q;
  logic [RetryWidth:0] failures_q;
  logic [HeardWidth-1:0] entries_q;

  logic probe_end;
  logic probe_expired;
  logic [ProbeWidth-1:0] probe_limit;
  logic silence_end;
  logic silence_periods_done;
  logic silence_expired;
  logic own_heard;
  logic passed;
  logic missed_done;
  logic too_many;
  logic counted;
  logic again;
  logic retransmit;
  logic give_up;

  // Tell whether index i lies after j up to k in round-robin order, a whole turn when k is j
  function automatic logic in_turn(logic [EntryWidth-1:0] j, logic [EntryWidth-1:0] k,
                                   logic [EntryWidth-1:0] i);
    if (j < k) begin
      return (i > j) && (i <= k);
    end
    return (i > j) || (i <= k);
  endfunction

  // Own broadcast, and signs that the request or its done was lost
  assign own_heard = heard_valid_i && heard_entry_i && (heard_index_i == index_i) &&
      (heard_reqnum_i == reqnum_i) && (heard_sync_i == sync_i);

  // The reference broadcast ended only with this tile's acknowledgement, which left the tile
  // after the request, so a request that arrived was queued before the next pick. Passing over
  // its entry then shows that the request was lost.
  assign passed = heard_valid_i && heard_entry_i && !own_heard && !own_q && ref_valid_q && in_turn(
      ref_index_q, heard_index_i, index_i
  );

  // The done leaves the sequencer ahead of the next broadcast on the same path
  assign missed_done = heard_valid_i && own_q && !sync_i;
  assign too_many = heard_valid_i && heard_entry_i && !own_heard && !own_q &&
      (32'(entries_q) >= HeardLimit);
  assign counted = passed || missed_done || too_many;

  assign probe_end = probe_timer_q >= timing_i.timeout;
  // A sync waits 2 * (retries + 2) periods instead, because a new sync while its own broadcast
  // fails at a silent tile would fail again and cost two more fatal records
  assign probe_limit = sync_i ? ProbeWidth'({timing_i.retries, 1'b0} + 3) :
      ProbeWidth'(ProbePeriods - 1);
  assign probe_expired = probe_end && (probe_periods_q >= probe_limit);
  assign silence_end = silence_timer_q >= timing_i.timeout;
  assign silence_periods_done = silence_periods_q >= silence_limit_q;
  assign silence_expired = silence_periods_done && (32'(allowance_q) >= Allowance);

  // Let a matching done win over every trigger in the same cycle
  assign give_up = waiting_i && !sync_i && !answered_i && !start_i &&
      ((counted && (failures_q >= {1'b0, timing_i.retries})) || (silence_expired && !taken_i));
  assign again = waiting_i && !answered_i && !start_i && !give_up &&
      (counted || query_i || (probe_expired && !own_heard));

  // Record a repeat only on a sign of loss. The repeat on an epoch query is part of every
  // sequencer reset, power-on included, because the slot cannot tell whether its request
  // reached the sequencer before that reset.
  assign retransmit = again && (counted || (probe_expired && !own_heard));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_timer_q <= '0;
      probe_periods_q <= '0;
      silence_timer_q <= '0;
      silence_periods_q <= '0;
      silence_limit_q <= '0;
      allowance_q <= '0;
      sent_q <= 1'b0;
      own_q <= 1'b0;
      ref_valid_q <= 1'b0;
      ref_index_q <= '0;
      failures_q <= '0;
      entries_q <= '0;
    end else begin
      // Give up after (retries + 1) windows of 2 * (retries + 2) periods without a broadcast
      silence_limit_q <= SilenceWidth'((32'(timing_i.retries) + 1) *
                                       (2 * 32'(timing_i.retries) + 4));

      // Start again for a new request, and for the next sync, which has a new number
      if (start_i || !waiting_i || (again && sync_i)) begin
        probe_timer_q <= '0;
        probe_periods_q <= '0;
        silence_timer_q <= '0;
        silence_periods_q <= '0;
        allowance_q <= '0;
        sent_q <= 1'b0;
        own_q <= 1'b0;
        ref_valid_q <= 1'b0;
        failures_q <= '0;
        entries_q <= '0;
      end else begin
        // Count probe periods from the latest send, or from the own broadcast
        if (again || own_heard) begin
          probe_timer_q   <= '0;
          probe_periods_q <= '0;
        end else if (probe_end) begin
          probe_timer_q   <= '0;
          probe_periods_q <= probe_periods_q + 1'b1;
        end else begin
          probe_timer_q <= probe_timer_q + 1'b1;
        end

        // Count the periods in which this tile has taken no broadcast, then the allowance. The
        // period count stops at its limit, because at a short timeout the allowance alone
        // spans more periods than the count holds.
        if (taken_i) begin
          silence_timer_q   <= '0;
          silence_periods_q <= '0;
          allowance_q       <= '0;
        end else if (silence_periods_done) begin
          if (32'(allowance_q) < Allowance) begin
            allowance_q <= allowance_q + 1'b1;
          end
        end else if (silence_end) begin
          silence_timer_q   <= '0;
          silence_periods_q <= silence_periods_q + 1'b1;
        end else begin
          silence_timer_q <= silence_timer_q + 1'b1;
        end

        if (sent_i) begin
          sent_q <= 1'b1;
        end
        if (own_heard) begin
          own_q <= 1'b1;
        end else if (heard_valid_i && heard_entry_i && !own_q) begin
          entries_q <= entries_q + 1'b1;
        end

        // Follow the round-robin turn from a broadcast heard after the send. A probe keeps the
        // reference, which stays valid for the first send, and only a counted repeat or a
        // reset of the sequencer clears it.
        if (heard_recovery_i) begin
          ref_valid_q <= 1'b0;
        end else if (heard_valid_i && heard_entry_i && sent_q && !own_q) begin
          ref_valid_q <= 1'b1;
          ref_index_q <= heard_index_i;
        end

        if ((again && counted) || (again && query_i)) begin
          sent_q <= 1'b0;
          own_q <= 1'b0;
          ref_valid_q <= 1'b0;
          entries_q <= '0;
        end
        if (again && counted) begin
          failures_q <= failures_q + 1'b1;
        end
      end
    end
  end

  assign again_o = again;
  assign retransmit_o = retransmit;
  assign give_up_o = give_up;

  // Assertions
  // verilog_format: off
  NoGiveUpWhileSync :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_i |-> !give_up_o);

  AgainOnlyWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    again_o || give_up_o |-> waiting_i && !answered_i);

  RetransmitIsRepeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retransmit_o |-> again_o);

  NotBothAgainAndGiveUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(again_o && give_up_o));

  NoSilenceGiveUpBeforeAllowance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    give_up_o && !counted |-> silence_periods_done && (32'(allowance_q) >= Allowance));

  OwnClearedWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiting_i |=> !own_q);
  // verilog_format: on

endmodule
