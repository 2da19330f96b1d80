// L1 data TLB testbench top

module wren_l1d_tb;

  wren_l1_bench #(.DataSide(1'b1)) u_bench ();

endmodule
