// L1 admission token ledger

module wren_l1_ledger
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter int unsigned Entries = 4
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Registered token bits and waits of the miss entries, and the tokens taken in the cycle
    input logic [Entries-1:0]                token_i,
    input logic [Entries-1:0]                want_i,
    input logic [Entries-1:0][TileWidth-1:0] token_home_i,
    input logic [Entries-1:0]                take_i,
    input logic [Entries-1:0][TileWidth-1:0] home_i,

    // Per home tile
    output logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] tokens_used_o,
    output logic [Cfg.num_tiles-1:0]                      token_wanted_o,
    output logic [Cfg.num_tiles-1:0]                      token_taken_o
);

  logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] used_d;
  logic [Cfg.num_tiles-1:0] wanted_d;
  logic [Cfg.num_tiles-1:0] taken_d;

  // Count the tokens held and the one taken, and the wants of every home. The held tokens
  // are counted from the registered bits, so a token given back is counted one cycle longer,
  // because the next state of every entry is too deep to count in the same cycle. The wants
  // are decoded from the registered entry state, which gives the value that registering the
  // next state would give, without the fill and cleaning checks in front of it.
  always_comb begin
    for (int h = 0; h < Cfg.num_tiles; h++) begin
      used_d[h]   = '0;
      wanted_d[h] = 1'b0;
      taken_d[h]  = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if (token_home_i[i] == TileWidth'(h)) begin
          used_d[h] += TokenCountWidth'(token_i[i]);
          wanted_d[h] |= want_i[i];
        end
        if (home_i[i] == TileWidth'(h)) begin
          taken_d[h] |= take_i[i];
        end
      end
      used_d[h] += TokenCountWidth'(taken_d[h]);
    end
  end

  assign token_wanted_o = wanted_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_used_o <= '0;
      token_taken_o <= '0;
    end else begin
      tokens_used_o <= used_d;
      token_taken_o <= taken_d;
    end
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (Entries < (1 << TokenCountWidth))
    else $error("wren_l1_ledger: miss buffer deeper than the token count");
  end

  OneTakeACycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_i));

  TakeOnlyWithoutToken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_i & token_i) == '0);

  WantWithoutToken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (want_i & token_i) == '0);

  for (genvar i = 0; i < Entries; i++) begin : g_home_check
    HomeInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(token_i[i] || want_i[i]) || (32'(token_home_i[i]) < Cfg.num_tiles)) &&
      (!take_i[i] || (32'(home_i[i]) < Cfg.num_tiles)));
  end
  // verilog_format: on

endmodule
