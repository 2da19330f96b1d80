// Reset synchronizer for edge-aligned outputs

module wren_rst_edge_sync
  import wren_pkg::*;
(
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // sampled as data on both edges
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  /* verilator lint_off SYNCASYNCNET */  // the last stage drives asynchronous resets
  logic [1:0] stages_q;
  /* verilator lint_on SYNCASYNCNET */

  // Sample the reset as data, so it asserts and releases only at an edge
  // These flops have no reset of their own, because an asynchronous one would let the
  // assertion through between edges. Two edges with rst_ni low set them from any power-on value.
  always_ff @(posedge clk_i) begin
    stages_q <= {stages_q[0], rst_ni};
  end

  assign rst_no = stages_q[1];

  // Assertions
  ReleaseAfterTwoEdges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_no |-> $past(rst_ni, 2));

endmodule
