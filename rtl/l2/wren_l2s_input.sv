// L2 slice request inputs

module wren_l2s_input
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type req_t = wren_l2_req_t,
    parameter type requester_t = wren_requester_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [TileWidth-1:0] tile_id_i,

    // Local misses
    input  logic local_req_valid_i,
    output logic local_req_ready_o,
    input  req_t local_req_i,

    // Ring requests, always accepted
    input logic ring_req_valid_i,
    input req_t ring_req_i,

    // Answers leaving the slice
    input logic       answer_valid_i,
    input requester_t answer_requester_i,

    // Admission
    input  logic      epoch_valid_i,
    output wren_err_t err_admit_ring_o,
    output wren_err_t err_admit_local_o,

    // Lookup slot of the arbitration cycle
    input  logic free_i,
    output logic local_take_o,
    output logic ring_take_o,
    output req_t head_o
);

  localparam int unsigned LocalDepth = 2;
  localparam int unsigned RemoteCap = Cfg.mtq_entries / Cfg.num_tiles;
  localparam int unsigned AdmitDepth = (Cfg.num_tiles > 1) ? (Cfg.num_tiles - 1) * RemoteCap : 1;

  logic local_push_ready;
  logic local_admit;
  logic local_valid;
  req_t local_head;
  logic ring_admit;
  logic ring_push;
  logic ring_push_ready;
  logic queue_valid;
  req_t queue_head;
  logic ring_valid;
  req_t ring_head;
  logic prefer_ring_q;
  logic take_allowed;

  /* verilator lint_off UNUSEDSIGNAL */  // queue occupancy is not needed, the handshakes suffice
  logic [$clog2(LocalDepth+1)-1:0] local_count;
  logic [$clog2(AdmitDepth+1)-1:0] admit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Check each request against its requester's entries inside the slice
  wren_l2s_admit #(
      .Cfg        (Cfg),
      .requester_t(requester_t)
  ) u_admit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .ring_valid_i      (ring_req_valid_i),
      .ring_requester_i  (ring_req_i.requester),
      .ring_admit_o      (ring_admit),
      .local_valid_i     (local_req_valid_i && local_req_ready_o),
      .local_requester_i (local_req_i.requester),
      .local_admit_o     (local_admit),
      .answer_valid_i    (answer_valid_i),
      .answer_requester_i(answer_requester_i),
      .err_ring_o        (err_admit_ring_o),
      .err_local_o       (err_admit_local_o)
  );

  // Queue local misses, discarding those not admitted
  assign local_req_ready_o = local_push_ready && epoch_valid_i;

  wren_fifo #(
      .data_t(req_t),
      .Depth (LocalDepth)
  ) u_local_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(local_admit),
      .push_ready_o(local_push_ready),
      .push_data_i (local_req_i),
      .pop_valid_o (local_valid),
      .pop_ready_i (local_take_o),
      .pop_data_o  (local_head),
      .count_o     (local_count)
  );

  // Queue admitted ring requests. An arrival that finds the queue empty and the lookup slot
  // free goes straight to arbitration, so a remote hit pays no queue cycle.
  assign ring_push = ring_admit && !(ring_take_o && !queue_valid);

  wren_fifo #(
      .data_t(req_t),
      .Depth (AdmitDepth)
  ) u_admit_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ring_push),
      .push_ready_o(ring_push_ready),
      .push_data_i (ring_req_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (ring_take_o && queue_valid),
      .pop_data_o  (queue_head),
      .count_o     (admit_count)
  );

  assign ring_valid = queue_valid || ring_admit;
  assign ring_head = queue_valid ? queue_head : ring_req_i;

  // Take nothing until the tile epoch is valid
  assign take_allowed = free_i && epoch_valid_i;

  // Alternate local and ring requests when both wait, so that neither starves
  assign local_take_o = take_allowed && local_valid && !(ring_valid && prefer_ring_q);
  assign ring_take_o = take_allowed && ring_valid && !(local_valid && !prefer_ring_q);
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

  AdmittedRingFits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ring_push || ring_push_ready);

  NoTakeWithoutEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    epoch_valid_i || (!local_take_o && !ring_take_o && !local_req_ready_o));
  // verilog_format: on

endmodule
