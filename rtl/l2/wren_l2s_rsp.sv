// L2 slice response path

module wren_l2s_rsp
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type rsp_t = wren_l2_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Responses answered from the array
    input logic hit_push_i,
    input rsp_t hit_rsp_i,

    // Answers from the MTQ
    input  logic answer_valid_i,
    output logic answer_ready_o,
    input  rsp_t answer_i,

    // Responses to the ring interface
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o,

    // An array response has left
    output logic hit_return_o
);

  localparam int unsigned Depth = Cfg.mtq_entries;

  logic hitq_push_ready;
  logic hitq_valid;
  logic hitq_pop;
  rsp_t hitq_head;
  logic sel_answer;
  logic lock_valid_q;
  logic lock_answer_q;
  logic prefer_answer_q;
  logic rsp_transfer;

  /* verilator lint_off UNUSEDSIGNAL */  // queue occupancy is not needed, the handshakes suffice
  logic [$clog2(Depth+1)-1:0] hitq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue responses answered from the array
  wren_fifo #(
      .data_t(rsp_t),
      .Depth (Depth)
  ) u_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hit_push_i),
      .push_ready_o(hitq_push_ready),
      .push_data_i (hit_rsp_i),
      .pop_valid_o (hitq_valid),
      .pop_ready_i (hitq_pop),
      .pop_data_o  (hitq_head),
      .count_o     (hitq_count)
  );

  // Merge array and MTQ responses, alternating under contention
  assign sel_answer = lock_valid_q ? lock_answer_q :
      (prefer_answer_q ? answer_valid_i : !hitq_valid);
  assign rsp_valid_o = sel_answer ? answer_valid_i : hitq_valid;
  assign rsp_o = sel_answer ? answer_i : hitq_head;
  assign answer_ready_o = rsp_ready_i &&
      (lock_valid_q ? lock_answer_q : (prefer_answer_q || !hitq_valid));
  assign hitq_pop = rsp_ready_i && !sel_answer && hitq_valid;
  assign rsp_transfer = rsp_valid_o && rsp_ready_i;
  assign hit_return_o = hitq_pop;

  // Hold the choice while the response waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= 1'b0;
      lock_answer_q <= 1'b0;
      prefer_answer_q <= 1'b0;
    end else begin
      lock_valid_q  <= rsp_valid_o && !rsp_ready_i;
      lock_answer_q <= sel_answer;
      if (rsp_transfer) begin
        prefer_answer_q <= !sel_answer;
      end
    end
  end

  // Assertions
  // verilog_format: off
  ResponseQueueNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hit_push_i || hitq_push_ready);

  RspHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(rsp_valid_o && !rsp_ready_i) || (rsp_valid_o && (rsp_o == $past(rsp_o))));

  AnswerHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(answer_valid_i && !answer_ready_o) ||
    (answer_valid_i && (answer_i == $past(answer_i))));
  // verilog_format: on

endmodule
