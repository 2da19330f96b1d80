// Reset hold for a half-finished transfer

module wren_rst_hold
  import wren_pkg::*;
#(
    parameter  int unsigned HoldCycles = 1024,
    localparam int unsigned CountWidth = $clog2(HoldCycles + 1)
) (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also qualifies an assertion
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic hold_i,
    output logic rst_no
);

  localparam logic [CountWidth-1:0] LastCount = CountWidth'(HoldCycles - 1);

  logic keep_q;
  logic counting_q;
  logic [CountWidth-1:0] count_q;
  logic expired_q;

  // Track the held transfer and its age after a reset
  // hold_i is the held domain's next state, so keep_q agrees with the held
  // flops after every edge. These flops have no reset of their own, because they decide when the
  // held domain resets and a reset from rst_no would close a loop. Any
  // power-on value ends the hold within HoldCycles while rst_ni is low.
  // rst_ni is sampled as data here, and a late sample of its asynchronous
  // assertion only starts the count one cycle later.
  always_ff @(posedge clk_i) begin
    keep_q <= hold_i;
    counting_q <= hold_i && (counting_q || !rst_ni);
    if (!counting_q) begin
      count_q <= '0;
    end else if (count_q < LastCount) begin
      count_q <= count_q + 1'b1;
    end
    expired_q <= counting_q && (count_q >= LastCount);
  end

  // Release the held domain only while its transfer is half done
  assign rst_no = (rst_ni || keep_q) && !expired_q;

  // Assertions
  NoHoldWhileReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_no || !hold_i);

endmodule
