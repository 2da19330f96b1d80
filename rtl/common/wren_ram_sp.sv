// Single-port RAM wrapper

module wren_ram_sp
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

`ifdef WREN_ASAP7
  localparam int unsigned MacroWidth = 256;

  logic [MacroWidth-1:0] macro_wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // padding bits above Width
  logic [MacroWidth-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad the word to the macro width
  assign macro_wdata = MacroWidth'(wdata_i);
  assign rdata_o = macro_rdata[Width-1:0];

  if (Width > MacroWidth) begin : gen_too_wide
    $error("wren_ram_sp: Width %0d exceeds the macro width", Width);
  end

  if (Words == 256) begin : gen_256
    fakeram7_256x256 u_macro (
        .clk(clk_i),
        .ce_in(enable_i),
        .we_in(write_i),
        .addr_in(addr_i),
        .wd_in(macro_wdata),
        .rd_out(macro_rdata)
    );
  end else if (Words == 64) begin : gen_64
    fakeram7_64x256 u_macro (
        .clk(clk_i),
        .ce_in(enable_i),
        .we_in(write_i),
        .addr_in(addr_i),
        .wd_in(macro_wdata),
        .rd_out(macro_rdata)
    );
  end else begin : gen_no_macro
    $error("wren_ram_sp: no macro of %0d words", Words);
  end
`else
  wren_ram_model #(
      .Words(Words),
      .Width(Width)
  ) u_model (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .write_i(write_i),
      .addr_i(addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );
`endif

  // Assertions
  initial begin
    assert (Words >= 2)
    else $error("wren_ram_sp: Words must be at least 2");
  end

endmodule
