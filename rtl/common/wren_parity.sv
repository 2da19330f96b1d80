// Even parity

module wren_parity
  import wren_pkg::*;
#(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] data_i,
    output logic             parity_o
);

  assign parity_o = ^data_i;

endmodule
