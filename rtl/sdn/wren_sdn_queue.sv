// Shootdown sequencer queue

module wren_sdn_queue
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type inv_msg_t = wren_inv_msg_t,
    localparam int unsigned NumEntries = 2 * Cfg.num_tiles,
    localparam int unsigned EntryWidth = $clog2(NumEntries)
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            [  TileWidth-1:0] tile_id_i,
    input  logic                              active_i,
    // Requests and cancels, from the ring and from this tile
    input  logic                              ring_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a queue entry keeps only what its broadcast needs
    input  inv_msg_t                          ring_i,
    input  logic                              local_valid_i,
    input  inv_msg_t                          local_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Broadcast of a queued request in progress, not a sync, catch-up or recovery flush
    input  logic                              busy_i,
    input  logic            [ EntryWidth-1:0] busy_index_i,
    input  logic            [ReqNumWidth-1:0] busy_reqnum_i,
    output logic                              busy_cancel_o,
    // Next entry, round-robin
    output logic                              grant_valid_o,
    output logic            [ EntryWidth-1:0] grant_index_o,
    output wren_sdn_entry_t                   grant_entry_o,
    input  logic                              start_i,
    // Done of the broadcast in progress, kept to answer its repeats
    input  logic                              complete_i,
    input  logic                              complete_failed_i,
    input  logic            [ EpochWidth-1:0] complete_epoch_i,
    // Kept dones owed again
    output logic                              owed_valid_o,
    output logic            [ EntryWidth-1:0] owed_index_o,
    output logic            [ReqNumWidth-1:0] owed_reqnum_o,
    output logic                              owed_failed_o,
    output logic            [ EpochWidth-1:0] owed_epoch_o,
    input  logic                              owed_take_i
);

  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned NumSources = 2;
  localparam int unsigned SrcRing = 0;
  localparam int unsigned SrcLocal = 1;

  logic [NumEntries-1:0] queue_valid_q;
  wren_sdn_entry_t [NumEntries-1:0] queue_q;
  logic [NumEntries-1:0] grant;

  // Last completed request of each entry
  logic [NumEntries-1:0] kept_valid_q;
  logic [NumEntries-1:0][ReqNumWidth-1:0] kept_reqnum_q;
  logic [NumEntries-1:0] kept_failed_q;
  logic [NumEntries-1:0][EpochWidth-1:0] kept_epoch_q;
  logic [NumEntries-1:0] owed_q;
  logic superseded_q;

  // Broadcast in progress, including the cycle in which it is picked
  logic progress;
  logic [EntryWidth-1:0] progress_index;
  logic [ReqNumWidth-1:0] progress_reqnum;

  logic [NumSources-1:0] source_valid;
  inv_msg_t [NumSources-1:0] source_msg;
  logic [NumSources-1:0][TileWidth-1:0] source_tile;
  logic [NumSources-1:0][EntryWidth-1:0] source_index;
  logic [NumSources-1:0] take_request;
  logic [NumSources-1:0] take_cancel;
  logic [NumSources-1:0] repeat_of_progress;
  logic [NumSources-1:0] kept_hit;
  logic [NumSources-1:0] supersede;
  logic [NumSources-1:0] cancel_progress;
  logic superseded;

  wren_rr_arb #(
      .NumReq(NumEntries)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(queue_valid_q),
      .grant_o  (grant),
      .advance_i(start_i)
  );

  always_comb begin
    grant_index_o = '0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (grant[entry]) begin
        grant_index_o = EntryWidth'(entry);
      end
    end
  end
  assign grant_valid_o = queue_valid_q != '0;
  assign grant_entry_o = queue_q[grant_index_o];

  assign progress = busy_i || (start_i && !grant_entry_o.sync);
  assign progress_index = start_i ? grant_index_o : busy_index_i;
  assign progress_reqnum = start_i ? grant_entry_o.reqnum : busy_reqnum_i;

  // Classify each arriving request and cancel
  assign source_valid[SrcRing] = active_i && ring_valid_i && (int'(ring_i.src) < NumTiles);
  assign source_valid[SrcLocal] = active_i && local_valid_i;
  assign source_msg[SrcRing] = ring_i;
  assign source_msg[SrcLocal] = local_i;
  assign source_tile[SrcRing] = ring_i.src;
  assign source_tile[SrcLocal] = tile_id_i;

  for (genvar source = 0; source < NumSources; source++) begin : gen_source
    assign source_index[source] = EntryWidth'(2 * int'(source_tile[source]) +
                                              int'(source_msg[source].slot));
    assign take_request[source] = source_valid[source] && (source_msg[source].msg == InvRequest);
    assign take_cancel[source] = source_valid[source] && (source_msg[source].msg == InvCancel);

    // Drop a repeat of the broadcast in progress, whose done follows
    assign repeat_of_progress[source] = take_request[source] && !source_msg[source].sync &&
        progress && (source_index[source] == progress_index) &&
        (source_msg[source].reqnum == progress_reqnum);

    // Answer a resent request from its kept done. A first send never matches, because a number
    // can come round again after its slot gave up requests that never arrived.
    assign kept_hit[source] = take_request[source] && !source_msg[source].sync &&
        source_msg[source].resend && kept_valid_q[source_index[source]] &&
        (kept_reqnum_q[source_index[source]] == source_msg[source].reqnum);

    // A sync of the same tile, another number of the same entry or a cancel of it keeps the done
    // of the broadcast in progress from being reused, which after a reset would answer a new
    // request of the same number without a broadcast
    assign cancel_progress[source] = take_cancel[source] && progress &&
        (source_index[source] == progress_index) && (source_msg[source].reqnum == progress_reqnum);
    assign supersede[source] = progress && (cancel_progress[source] ||
        (take_request[source] && source_msg[source].sync &&
         (source_index[source][EntryWidth-1:1] == progress_index[EntryWidth-1:1])) ||
        (take_request[source] && !source_msg[source].sync &&
         (source_index[source] == progress_index) &&
         (source_msg[source].reqnum != progress_reqnum)));
  end

  assign superseded = superseded_q || (supersede != '0);
  assign busy_cancel_o = cancel_progress != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_q <= '0;
      kept_valid_q <= '0;
      kept_reqnum_q <= '0;
      kept_failed_q <= '0;
      kept_epoch_q <= '0;
      owed_q <= '0;
      superseded_q <= 1'b0;
    end else begin
      // Take the winner out of the queue, a same-cycle request below refills it. A sync or
      // cancel in the pick cycle already supersedes the new broadcast.
      if (start_i) begin
        queue_valid_q[grant_index_o] <= 1'b0;
        superseded_q <= supersede != '0;
      end else if (supersede != '0) begin
        superseded_q <= 1'b1;
      end

      // Keep the done of a completed request
      if (complete_i && !superseded) begin
        kept_valid_q[progress_index] <= 1'b1;
        kept_reqnum_q[progress_index] <= progress_reqnum;
        kept_failed_q[progress_index] <= complete_failed_i;
        kept_epoch_q[progress_index] <= complete_epoch_i;
        owed_q[progress_index] <= 1'b0;
      end
      if (owed_take_i) begin
        owed_q[owed_index_o] <= 1'b0;
      end

      for (int source = 0; source < NumSources; source++) begin
        if (take_request[source] && source_msg[source].sync) begin
          // Clear every request and kept done of the syncing tile
          queue_valid_q[2*int'(source_tile[source])+:2] <= 2'b00;
          kept_valid_q[2*int'(source_tile[source])+:2] <= 2'b00;
          owed_q[2*int'(source_tile[source])+:2] <= 2'b00;
          queue_valid_q[source_index[source]] <= 1'b1;
          queue_q[source_index[source]] <= '{
              reqnum: source_msg[source].reqnum,
              global_inv: 1'b0,
              sync: 1'b1,
              op: '0
          };
        end else if (kept_hit[source]) begin
          owed_q[source_index[source]] <= 1'b1;
        end else if (take_request[source] && !repeat_of_progress[source]) begin
          // Replace the entry, whose kept done no longer answers anything
          queue_valid_q[source_index[source]] <= 1'b1;
          queue_q[source_index[source]] <= '{
              reqnum: source_msg[source].reqnum,
              global_inv: source_msg[source].global_inv,
              sync: 1'b0,
              op: source_msg[source].op
          };
          kept_valid_q[source_index[source]] <= 1'b0;
          owed_q[source_index[source]] <= 1'b0;
        end

        // Cancel a queued request and its kept done
        if (take_cancel[source]) begin
          if (queue_valid_q[source_index[source]] && !queue_q[source_index[source]].sync &&
              (queue_q[source_index[source]].reqnum == source_msg[source].reqnum)) begin
            queue_valid_q[source_index[source]] <= 1'b0;
          end
          if (kept_valid_q[source_index[source]] &&
              (kept_reqnum_q[source_index[source]] == source_msg[source].reqnum)) begin
            kept_valid_q[source_index[source]] <= 1'b0;
            owed_q[source_index[source]] <= 1'b0;
          end
        end
      end
    end
  end

  // Lowest owed entry first
  always_comb begin
    owed_index_o = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (owed_q[entry]) begin
        owed_index_o = EntryWidth'(entry);
      end
    end
  end
  assign owed_valid_o = owed_q != '0;
  assign owed_reqnum_o = kept_reqnum_q[owed_index_o];
  assign owed_failed_o = kept_failed_q[owed_index_o];
  assign owed_epoch_o = kept_epoch_q[owed_index_o];

  // Assertions
  // verilog_format: off
  OwedIsKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owed_q & ~kept_valid_q) == '0);

  OwedTakenOnlyWhenOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_take_i |-> owed_valid_o);

  StartOnlyWhenQueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> grant_valid_o);

  SourcesOnDifferentTiles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    source_valid[SrcRing] && source_valid[SrcLocal] |-> ring_i.src != tile_id_i);

  KeptOnlyWhenDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_i |-> progress);
  // verilog_format: on

endmodule
