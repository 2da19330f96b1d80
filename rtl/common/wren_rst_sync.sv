// Reset synchronizer

module wren_rst_sync
  import wren_pkg::*;
(
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no,
    output logic rst_copy_no
);

  /* verilator lint_off SYNCASYNCNET */  // the last stage drives the tile's asynchronous resets
  logic [1:0] stages_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release after two edges
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_q <= '0;
    end else begin
      stages_q <= {stages_q[0], 1'b1};
    end
  end

  assign rst_no = stages_q[1];

  // Repeat the last stage for the loads that sample it as data
  // The copy keeps a data input off the tile-wide reset net, which has no buffer tree before
  // placement. Both it and the stages are kept in synthesis, which would otherwise merge the
  // copy with the last stage.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_copy_no <= 1'b0;
    end else begin
      rst_copy_no <= stages_q[0];
    end
  end

  // Assertions
  CopyFollowsLastStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_copy_no == rst_no);

  ReleaseAfterTwoEdges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rst_no || ($past(
      rst_ni
  ) && $past(
      rst_ni, 2
  )));

endmodule
