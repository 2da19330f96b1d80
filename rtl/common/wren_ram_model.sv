// Single-port RAM model

module wren_ram_model
  import wren_pkg::*;
#(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Contents are never reset, like the macro they stand for
  logic [Width-1:0] memory_q[Words];

  // Write or read one word
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= memory_q[addr_i];
      end
    end
  end

  // Assertions
  AddressInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i || (32'(addr_i) < Words));

endmodule
