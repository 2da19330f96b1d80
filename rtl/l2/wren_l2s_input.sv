// L2 slice request inputs

module wren_l2s_input
  import wren_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // the queue depths do not depend on the build
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type req_t = wren_l2_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Local misses
    input  logic local_req_valid_i,
    output logic local_req_ready_o,
    input  req_t local_req_i,

    // Ring requests
    input  logic ring_req_valid_i,
    output logic ring_req_ready_o,
    input  req_t ring_req_i,

    // Admission
    input logic epoch_valid_i,
    input logic resv_avail_i,

    // Lookup slot of the arbitration cycle
    input  logic free_i,
    output logic local_take_o,
    output logic ring_take_o,
    output req_t head_o
);

  localparam int unsigned LocalDepth = 2;

  logic local_push_ready;
  logic local_valid;
  req_t local_head;
  logic ring_accept;
  logic ring_valid;
  logic ring_skid_valid_q;
  req_t ring_skid_q;
  req_t ring_head;
  logic prefer_ring_q;

  /* verilator lint_off UNUSEDSIGNAL */  // queue occupancy is not needed, the handshakes suffice
  logic [$clog2(LocalDepth+1)-1:0] local_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue local misses
  assign local_req_ready_o = local_push_ready && epoch_valid_i;

  wren_fifo #(
      .data_t(req_t),
      .Depth (LocalDepth)
  ) u_local_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(local_req_valid_i && epoch_valid_i),
      .push_ready_o(local_push_ready),
      .push_data_i (local_req_i),
      .pop_valid_o (local_valid),
      .pop_ready_i (local_take_o),
      .pop_data_o  (local_head),
      .count_o     (local_count)
  );

  // Take ring requests, with a skid register behind the registered ready
  assign ring_req_ready_o = epoch_valid_i && !ring_skid_valid_q && resv_avail_i;
  assign ring_accept = ring_req_valid_i && ring_req_ready_o;
  assign ring_valid = ring_skid_valid_q || ring_accept;
  assign ring_head = ring_skid_valid_q ? ring_skid_q : ring_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_skid_valid_q <= 1'b0;
    end else if (ring_skid_valid_q) begin
      ring_skid_valid_q <= !ring_take_o;
    end else begin
      ring_skid_valid_q <= ring_accept && !ring_take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_accept && !ring_take_o) begin
      ring_skid_q <= ring_req_i;
    end
  end

  // Alternate local and ring requests when both wait, so that neither starves
  assign local_take_o = free_i && local_valid && !(ring_valid && prefer_ring_q);
  assign ring_take_o = free_i && ring_valid && !(local_valid && !prefer_ring_q);
  assign head_o = local_take_o ? local_head : ring_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_ring_q <= 1'b0;
    end else if (local_take_o || ring_take_o) begin
      prefer_ring_q <= local_take_o;
    end
  end

  // Assertions
  // verilog_format: off
  OneLookupTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(local_take_o && ring_take_o));

  RingReqHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(ring_req_valid_i && !ring_req_ready_o) ||
    (ring_req_valid_i && (ring_req_i == $past(ring_req_i))));

  NoRequestWithoutEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_valid_i || (!local_req_ready_o && !ring_req_ready_o));
  // verilog_format: on

endmodule
