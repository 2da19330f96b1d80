// Epoch query copies on the ring

module wren_sdn_query
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    localparam int unsigned Copies = 2 ** RetryWidth
) (
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Copies loaded for the ring, a repeat naming the copy before it
    input  logic                  send_valid_i,
    input  logic                  send_repeat_i,
    input  logic [RetryWidth-1:0] send_copy_i,
    // Own copies back at tile 0 round the ring
    input  logic                  back_valid_i,
    input  logic [RetryWidth-1:0] back_copy_i,
    // A tile has not replied to any copy
    input  logic                  missing_i,
    // The sequencer reports a repeated broadcast in this cycle
    input  logic                  busy_i,
    output logic                  retransmit_o
);

  localparam int unsigned Guard = 2 * Cfg.num_tiles + 32;
  localparam int unsigned GuardWidth = $clog2(Guard + 1);
  localparam int unsigned CountWidth = RetryWidth + 1;

  logic [Copies-1:0] out_q;
  logic [Copies-1:0] back_q;
  logic [Copies-1:0] pending_q;
  logic [GuardWidth-1:0] since_back_q;
  logic [CountWidth-1:0] owed_q;

  logic [Copies-1:0] back_set;
  logic [Copies-1:0] below_back;
  logic [Copies-1:0] lost;
  logic [Copies-1:0] previous;
  logic [Copies-1:0] judged;
  logic guard_done;
  logic immediate;
  logic deferred;
  logic [CountWidth-1:0] found;
  logic [CountWidth-1:0] owed_next;

  // Decode the copy that came back and every copy sent ahead of it
  assign back_set = back_valid_i ? (Copies'(1) << back_copy_i) : '0;
  assign below_back = back_valid_i ? (back_set - 1'b1) : '0;
  assign previous = send_repeat_i ? (Copies'(1) << (send_copy_i - 1'b1)) : '0;

  // A copy ahead of one that came back is still out only if the ring lost it
  assign lost = out_q & below_back;

  // Replies trail their copy by less than the guard
  assign guard_done = (32'(since_back_q) >= Guard) && !back_valid_i;

  // Record a repeat at once when the copy before it has been back for the guard, because a
  // reply is then missing. Judge any other repeat later.
  assign immediate = send_repeat_i && ((back_q & previous) != '0) && guard_done;
  assign judged = guard_done ? (pending_q & back_q) : '0;
  assign found = CountWidth'($countones(
      lost & pending_q
  )) + (missing_i ? CountWidth'($countones(
      judged
  )) : '0);

  // Give one event a cycle, the sequencer's own repeats first
  assign deferred = (owed_q != '0) && !immediate && !busy_i;
  assign owed_next = owed_q + found - (deferred ? CountWidth'(1) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      back_q <= '0;
      pending_q <= '0;
      since_back_q <= '0;
      owed_q <= '0;
    end else begin
      out_q <= (out_q & ~back_set & ~lost) | (send_valid_i ? (Copies'(1) << send_copy_i) : '0);
      back_q <= back_q | back_set;
      pending_q <= (pending_q & ~lost & ~judged) | (immediate ? '0 : previous);
      if (back_valid_i) begin
        since_back_q <= '0;
      end else if (!guard_done) begin
        since_back_q <= since_back_q + 1'b1;
      end
      owed_q <= owed_next;
    end
  end

  assign retransmit_o = immediate || deferred;

  // Assertions
  // verilog_format: off
  initial begin
    assert (RetryWidth <= ReqNumWidth)
    else $error("wren_sdn_query: a copy number must fit the request number field");
  end

  OwedNeverWraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(owed_q) + 32'(found) <= 2 ** CountWidth - 1);

  RepeatFollowsCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_repeat_i |-> send_valid_i && (send_copy_i != '0));
  // verilog_format: on

endmodule
