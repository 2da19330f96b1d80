// Ring interface testbench

module wren_rni_tb
  import wren_pkg::*;
#(
    parameter int unsigned Tiles = 8
);

  localparam wren_cfg_t Cfg = (Tiles == 2) ? WrenCfgFormal : WrenCfgDefault;
  localparam int unsigned TileBits = $clog2(Tiles);
  localparam int unsigned Depth = Cfg.ring_depth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned NumClasses = 3;
  localparam int unsigned ClassReq = 0;
  localparam int unsigned ClassRsp = 1;
  localparam int unsigned ClassInv = 2;
  localparam int unsigned FlitsWidth = $bits(wren_ring_flits_t);
  localparam int unsigned WideWidth = 512;
  localparam int unsigned SynthEpochFlag = 16'h8000;
  localparam longint unsigned WatchdogCycles = 400000;
  localparam int unsigned DrainCycles = 40000;
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned LinkUpEdges = 3;
  localparam int unsigned StarveBound = 26;

  // Bit offsets of each class inside wren_ring_flits_t, from the least significant end
  localparam int unsigned InvParityLow = 0;
  localparam int unsigned InvFieldHigh = RingInvParWidth + RingInvWidth - 1;
  localparam int unsigned RspParityLow = InvFieldHigh + 2;
  localparam int unsigned RspFieldHigh = RspParityLow + RingRspParWidth + RingRspWidth - 1;
  localparam int unsigned ReqParityLow = RspFieldHigh + 2;
  localparam int unsigned ReqFieldHigh = ReqParityLow + RingReqParWidth + RingReqWidth - 1;

  typedef logic [WideWidth-1:0] wide_t;

  logic clk;
  logic [Tiles-1:0] rst_n;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;

  // Tile ports
  logic imiss_valid[Tiles];
  logic imiss_ready[Tiles];
  wren_l2_req_t imiss[Tiles];
  logic dmiss_valid[Tiles];
  logic dmiss_ready[Tiles];
  wren_l2_req_t dmiss[Tiles];
  logic ifill_valid[Tiles];
  wren_l2_rsp_t ifill[Tiles];
  logic dfill_valid[Tiles];
  wren_l2_rsp_t dfill[Tiles];
  logic local_req_valid[Tiles];
  logic local_req_ready[Tiles];
  wren_l2_req_t local_req[Tiles];
  logic ring_req_valid[Tiles];
  wren_l2_req_t ring_req[Tiles];
  logic slice_rsp_valid[Tiles];
  logic slice_rsp_ready[Tiles];
  wren_l2_rsp_t slice_rsp[Tiles];
  logic inv_tx_valid[Tiles];
  logic inv_tx_ready[Tiles];
  wren_inv_msg_t inv_tx[Tiles];
  logic inv_rx_valid[Tiles];
  wren_inv_msg_t inv_rx[Tiles];
  wren_ring_flits_t ring_out[Tiles];
  wren_ring_flits_t ring_in[Tiles];
  wren_ring_flits_t link_flip[Tiles];
  wren_ring_credits_t ring_out_credit[Tiles];
  wren_ring_credits_t ring_in_credit[Tiles];
  logic link_ready[Tiles];
  logic [2:0] inject[Tiles];
  logic [2:0] inject_done[Tiles];
  wren_err_t err[Tiles][NumClasses];

  // Admission tokens of the stand-in L1s
  logic [Tiles-1:0][TokenCountWidth-1:0] itokens_used[Tiles];
  logic [Tiles-1:0] itoken_wanted[Tiles];
  logic [Tiles-1:0] itoken_taken[Tiles];
  logic [Tiles-1:0] iissue_ok[Tiles];
  logic [Tiles-1:0][TokenCountWidth-1:0] dtokens_used[Tiles];
  logic [Tiles-1:0] dtoken_wanted[Tiles];
  logic [Tiles-1:0] dtoken_taken[Tiles];
  logic [Tiles-1:0] dissue_ok[Tiles];

  // Credit state of every stop
  logic [CountWidth-1:0] mon_count[Tiles][NumClasses];
  logic mon_credit_in[Tiles][NumClasses];
  logic [CountWidth-1:0] mon_pending[Tiles][NumClasses];
  logic mon_credit_out[Tiles][NumClasses];
  logic [CountWidth-1:0] mon_occupancy[Tiles][NumClasses];

  // Ring of tiles
  for (genvar t = 0; t < Tiles; t++) begin : g_tile
    localparam int unsigned Up = (t + Tiles - 1) % Tiles;
    localparam int unsigned Down = (t + 1) % Tiles;

    assign ring_in[t] = ring_out[Up] ^ link_flip[t];
    assign ring_out_credit[t] = ring_in_credit[Down];

    wren_rni #(
        .Cfg(Cfg)
    ) u_rni (
        .clk_i            (clk),
        .rst_ni           (rst_n[t]),
        .link_rst_ni      (rst_n[t]),
        .tile_id_i        (TileWidth'(t)),
        .imiss_valid_i    (imiss_valid[t]),
        .imiss_ready_o    (imiss_ready[t]),
        .imiss_i          (imiss[t]),
        .dmiss_valid_i    (dmiss_valid[t]),
        .dmiss_ready_o    (dmiss_ready[t]),
        .dmiss_i          (dmiss[t]),
        .itokens_used_i   (itokens_used[t]),
        .itoken_wanted_i  (itoken_wanted[t]),
        .itoken_taken_i   (itoken_taken[t]),
        .iissue_ok_o      (iissue_ok[t]),
        .dtokens_used_i   (dtokens_used[t]),
        .dtoken_wanted_i  (dtoken_wanted[t]),
        .dtoken_taken_i   (dtoken_taken[t]),
        .dissue_ok_o      (dissue_ok[t]),
        .ifill_valid_o    (ifill_valid[t]),
        .ifill_o          (ifill[t]),
        .dfill_valid_o    (dfill_valid[t]),
        .dfill_o          (dfill[t]),
        .local_req_valid_o(local_req_valid[t]),
        .local_req_ready_i(local_req_ready[t]),
        .local_req_o      (local_req[t]),
        .ring_req_valid_o (ring_req_valid[t]),
        .ring_req_o       (ring_req[t]),
        .slice_rsp_valid_i(slice_rsp_valid[t]),
        .slice_rsp_ready_o(slice_rsp_ready[t]),
        .slice_rsp_i      (slice_rsp[t]),
        .inv_tx_valid_i   (inv_tx_valid[t]),
        .inv_tx_ready_o   (inv_tx_ready[t]),
        .inv_tx_i         (inv_tx[t]),
        .inv_rx_valid_o   (inv_rx_valid[t]),
        .inv_rx_o         (inv_rx[t]),
        .ring_out_o       (ring_out[t]),
        .ring_out_credit_i(ring_out_credit[t]),
        .ring_in_i        (ring_in[t]),
        .ring_in_credit_o (ring_in_credit[t]),
        .link_ready_o     (link_ready[t]),
        .up_link_ready_i  (link_ready[Up]),
        .down_link_ready_i(link_ready[Down]),
        .inject_i         (inject[t]),
        .inject_done_o    (inject_done[t]),
        .err_req_o        (err[t][ClassReq]),
        .err_rsp_o        (err[t][ClassRsp]),
        .err_inv_o        (err[t][ClassInv])
    );

    // Probe credit state
    assign mon_count[t][ClassReq] = u_rni.u_req_stop.u_credit.count_q;
    assign mon_count[t][ClassRsp] = u_rni.u_rsp_stop.u_credit.count_q;
    assign mon_count[t][ClassInv] = u_rni.u_inv_stop.u_credit.count_q;
    assign mon_credit_in[t][ClassReq] = u_rni.u_req_stop.u_credit.credit_q;
    assign mon_credit_in[t][ClassRsp] = u_rni.u_rsp_stop.u_credit.credit_q;
    assign mon_credit_in[t][ClassInv] = u_rni.u_inv_stop.u_credit.credit_q;
    assign mon_pending[t][ClassReq] = u_rni.u_req_stop.u_credit.pending_q;
    assign mon_pending[t][ClassRsp] = u_rni.u_rsp_stop.u_credit.pending_q;
    assign mon_pending[t][ClassInv] = u_rni.u_inv_stop.u_credit.pending_q;
    assign mon_credit_out[t][ClassReq] = u_rni.u_req_stop.u_credit.credit_out_q;
    assign mon_credit_out[t][ClassRsp] = u_rni.u_rsp_stop.u_credit.credit_out_q;
    assign mon_credit_out[t][ClassInv] = u_rni.u_inv_stop.u_credit.credit_out_q;
    assign mon_occupancy[t][ClassReq] = u_rni.u_req_stop.occupancy;
    assign mon_occupancy[t][ClassRsp] = u_rni.u_rsp_stop.occupancy;
    assign mon_occupancy[t][ClassInv] = u_rni.u_inv_stop.occupancy;
  end

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  `include "wren_rni_tb_ref.svh"
  `include "wren_rni_tb_models.svh"
  `include "wren_rni_tb_tests.svh"

endmodule
