// L1 instruction TLB testbench top

module wren_l1i_tb;

  wren_l1_bench #(
      .DataSide(1'b0),
      .RandomCycles(10000)
  ) u_bench ();

endmodule
