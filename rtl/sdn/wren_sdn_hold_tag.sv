// Starvation hold tag

module wren_sdn_hold_tag
  import wren_pkg::*;
#(
    parameter type l2_rsp_t = wren_l2_rsp_t
) (
    input  logic            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Held walk from the walkers, and the hold it asked of the sequencer
    input  logic            walk_hold_i,
    input  logic            walk_held_i,
    input  wren_requester_t hold_requester_i,
    // Slice responses on their way to the ring interface
    input  logic            rsp_valid_i,
    input  logic            rsp_ready_i,
    input  l2_rsp_t         rsp_i,
    output l2_rsp_t         rsp_o
);

  logic armed_q;
  wren_requester_t requester_q;
  logic match;
  logic stalled;

  // Tag the first response to the held walk's requester
  assign match   = armed_q && (rsp_i.requester == requester_q);
  assign stalled = rsp_valid_i && !rsp_ready_i;

  always_comb begin
    rsp_o = rsp_i;
    rsp_o.hold = match;
  end

  // Arm while a walk holds the sequencer and until its answer leaves. A stalled response keeps its tag,
  // so the requester is not replaced under it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      requester_q <= '0;
    end else if (walk_hold_i && walk_held_i && !stalled) begin
      armed_q <= 1'b1;
      requester_q <= hold_requester_i;
    end else if (rsp_valid_i && rsp_ready_i && match) begin
      armed_q <= 1'b0;
    end
  end

  // Assertions
  // verilog_format: off
  TagHeldWhileStalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(stalled) && rsp_valid_i && (rsp_i == $past(rsp_i)) |-> rsp_o.hold == $past(rsp_o.hold));
  // verilog_format: on

endmodule
