// Response path from reset

module wren_mutant_l2s_rsp_env
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgFormal
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         hit_push_i,
    input wren_l2_rsp_t hit_rsp_i,

    // Next value of the MTQ's answer register
    input  logic         answer_valid_i,
    output logic         answer_taken_o,
    input  wren_l2_rsp_t answer_i,

    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output wren_l2_rsp_t rsp_o,
    output logic         hit_return_o
);

  logic started_q = 1'b0;
  logic rst_n;
  logic answer_valid_q;
  logic answer_ready;
  logic rsp_valid;
  wren_l2_rsp_t rsp;

  // Hold reset in the first cycle
  // The proof starts every register from this initial value, so both sides begin in reset.
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && rst_ni;

  // Register the answer valid, as the MTQ does
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer_valid_i;
    end
  end

  wren_l2s_rsp #(
      .Cfg  (Cfg),
      .rsp_t(wren_l2_rsp_t)
  ) u_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .hit_push_i    (hit_push_i),
      .hit_rsp_i     (hit_rsp_i),
      .answer_valid_i(answer_valid_q),
      .answer_ready_o(answer_ready),
      .answer_i      (answer_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp),
      .hit_return_o  (hit_return_o)
  );

  // Show what the MTQ and the ring interface read
  // The MTQ reads the ready only while its answer is valid, and a response only counts while valid.
  assign answer_taken_o = answer_valid_q && answer_ready;
  assign rsp_valid_o = rsp_valid;
  assign rsp_o = rsp_valid ? rsp : '0;

endmodule
