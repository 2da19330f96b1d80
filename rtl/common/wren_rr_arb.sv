// Round-robin arbiter

module wren_rr_arb
  import wren_pkg::*;
#(
    parameter int unsigned NumReq = 2
) (
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [NumReq-1:0] request_i,
    output logic [NumReq-1:0] grant_o,
    input  logic              advance_i
);

  logic [NumReq-1:0] eligible_q;
  logic [NumReq-1:0] masked_request;
  logic [NumReq-1:0] masked_grant;
  logic [NumReq-1:0] plain_grant;

  // Pick lowest requester at or above the pointer
  assign masked_request = request_i & eligible_q;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request_i & (~request_i + 1'b1);
  assign grant_o = (masked_request != '0) ? masked_grant : plain_grant;

  // Move the pointer past the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '1;
    end else if (advance_i && (grant_o != '0)) begin
      eligible_q <= ~((grant_o << 1) - 1'b1);
    end
  end

  // Assertions
  GrantOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(grant_o) <= 1);

  GrantRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);

  GrantWhenRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (request_i == '0) || (grant_o != '0));

endmodule
