// Synthesized tile with the RTL ports

module wren_gate_tile
  import wren_pkg::*;
#(
  parameter wren_cfg_t Cfg = WrenCfgLayout,
  parameter type lookup_req_t = wren_lookup_req_t,
  parameter type lookup_rsp_t = wren_lookup_rsp_t,
  parameter type fence_req_t = wren_fence_req_t,
  parameter type fence_rsp_t = wren_fence_rsp_t,
  parameter type cluster_tag_t = wren_cluster_tag_t,
  parameter type ring_flits_t = wren_ring_flits_t,
  parameter type ring_credits_t = wren_ring_credits_t,
  parameter type axi_ax_t = wren_axi_ax_t,
  parameter type axi_w_t = wren_axi_w_t,
  parameter type axi_b_t = wren_axi_b_t,
  parameter type axi_r_t = wren_axi_r_t
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [TileWidth-1:0]  tile_id_i,

  // Instruction lookup
  input  logic                  ilookup_valid_i,
  output logic                  ilookup_ready_o,
  input  lookup_req_t           ilookup_req_i,
  output logic                  ilookup_rsp_valid_o,
  input  logic                  ilookup_rsp_ready_i,
  output lookup_rsp_t           ilookup_rsp_o,

  // Data lookups
  input  logic [1:0]            dlookup_valid_i,
  output logic [1:0]            dlookup_ready_o,
  input  lookup_req_t [1:0]     dlookup_req_i,
  output logic [1:0]            dlookup_rsp_valid_o,
  input  logic [1:0]            dlookup_rsp_ready_i,
  output lookup_rsp_t [1:0]     dlookup_rsp_o,

  // Fence port
  input  logic                  fence_valid_i,
  output logic                  fence_ready_o,
  input  fence_req_t            fence_req_i,
  output logic                  fence_rsp_valid_o,
  input  logic                  fence_rsp_ready_i,
  output fence_rsp_t            fence_rsp_o,

  // Command port
  input  logic                  cmd_valid_i,
  output logic                  cmd_ready_o,
  input  fence_req_t            cmd_req_i,
  output logic                  cmd_rsp_valid_o,
  input  logic                  cmd_rsp_ready_i,
  output fence_rsp_t            cmd_rsp_o,

  // Cluster port
  output logic                  cluster_out_valid_o,
  input  logic                  cluster_out_ready_i,
  output fence_req_t            cluster_out_o,
  output cluster_tag_t          cluster_out_tag_o,
  input  logic                  cluster_out_ack_i,
  input  cluster_tag_t          cluster_out_ack_tag_i,
  input  logic                  cluster_out_ack_failed_i,
  input  logic                  cluster_in_valid_i,
  output logic                  cluster_in_ready_o,
  input  fence_req_t            cluster_in_i,
  output logic                  cluster_in_ack_o,
  output logic                  cluster_in_ack_failed_o,

  // Ring
  output ring_flits_t           ring_out_o,
  input  ring_credits_t         ring_out_credit_i,
  input  ring_flits_t           ring_in_i,
  output ring_credits_t         ring_in_credit_o,
  output logic                  link_ready_o,
  input  logic                  up_link_ready_i,
  input  logic                  down_link_ready_i,

  // AXI4 master
  output logic                  axi_aw_valid_o,
  input  logic                  axi_aw_ready_i,
  output axi_ax_t               axi_aw_o,
  output logic                  axi_w_valid_o,
  input  logic                  axi_w_ready_i,
  output axi_w_t                axi_w_o,
  input  logic                  axi_b_valid_i,
  output logic                  axi_b_ready_o,
  input  axi_b_t                axi_b_i,
  output logic                  axi_ar_valid_o,
  input  logic                  axi_ar_ready_i,
  output axi_ax_t               axi_ar_o,
  input  logic                  axi_r_valid_i,
  output logic                  axi_r_ready_o,
  input  axi_r_t                axi_r_i,

  // APB4 slave
  input  logic                  apb_psel_i,
  input  logic                  apb_penable_i,
  input  logic                  apb_pwrite_i,
  input  logic [11:0]           apb_paddr_i,
  input  logic [31:0]           apb_pwdata_i,
  input  logic [3:0]            apb_pstrb_i,
  input  logic [2:0]            apb_pprot_i,
  output logic                  apb_pready_o,
  output logic [31:0]           apb_prdata_o,
  output logic                  apb_pslverr_o,

  // Interrupt
  output logic                  irq_o
);

  // The netlist's struct ports are flat vectors of the same widths, in the
  // same bit order, so each connects to its struct by name.
  wren_gate_netlist u_netlist (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .tile_id_i               (tile_id_i),
    .ilookup_valid_i         (ilookup_valid_i),
    .ilookup_ready_o         (ilookup_ready_o),
    .ilookup_req_i           (ilookup_req_i),
    .ilookup_rsp_valid_o     (ilookup_rsp_valid_o),
    .ilookup_rsp_ready_i     (ilookup_rsp_ready_i),
    .ilookup_rsp_o           (ilookup_rsp_o),
    .dlookup_valid_i         (dlookup_valid_i),
    .dlookup_ready_o         (dlookup_ready_o),
    .dlookup_req_i           (dlookup_req_i),
    .dlookup_rsp_valid_o     (dlookup_rsp_valid_o),
    .dlookup_rsp_ready_i     (dlookup_rsp_ready_i),
    .dlookup_rsp_o           (dlookup_rsp_o),
    .fence_valid_i           (fence_valid_i),
    .fence_ready_o           (fence_ready_o),
    .fence_req_i             (fence_req_i),
    .fence_rsp_valid_o       (fence_rsp_valid_o),
    .fence_rsp_ready_i       (fence_rsp_ready_i),
    .fence_rsp_o             (fence_rsp_o),
    .cmd_valid_i             (cmd_valid_i),
    .cmd_ready_o             (cmd_ready_o),
    .cmd_req_i               (cmd_req_i),
    .cmd_rsp_valid_o         (cmd_rsp_valid_o),
    .cmd_rsp_ready_i         (cmd_rsp_ready_i),
    .cmd_rsp_o               (cmd_rsp_o),
    .cluster_out_valid_o     (cluster_out_valid_o),
    .cluster_out_ready_i     (cluster_out_ready_i),
    .cluster_out_o           (cluster_out_o),
    .cluster_out_tag_o       (cluster_out_tag_o),
    .cluster_out_ack_i       (cluster_out_ack_i),
    .cluster_out_ack_tag_i   (cluster_out_ack_tag_i),
    .cluster_out_ack_failed_i(cluster_out_ack_failed_i),
    .cluster_in_valid_i      (cluster_in_valid_i),
    .cluster_in_ready_o      (cluster_in_ready_o),
    .cluster_in_i            (cluster_in_i),
    .cluster_in_ack_o        (cluster_in_ack_o),
    .cluster_in_ack_failed_o (cluster_in_ack_failed_o),
    .ring_out_o              (ring_out_o),
    .ring_out_credit_i       (ring_out_credit_i),
    .ring_in_i               (ring_in_i),
    .ring_in_credit_o        (ring_in_credit_o),
    .link_ready_o            (link_ready_o),
    .up_link_ready_i         (up_link_ready_i),
    .down_link_ready_i       (down_link_ready_i),
    .axi_aw_valid_o          (axi_aw_valid_o),
    .axi_aw_ready_i          (axi_aw_ready_i),
    .axi_aw_o                (axi_aw_o),
    .axi_w_valid_o           (axi_w_valid_o),
    .axi_w_ready_i           (axi_w_ready_i),
    .axi_w_o                 (axi_w_o),
    .axi_b_valid_i           (axi_b_valid_i),
    .axi_b_ready_o           (axi_b_ready_o),
    .axi_b_i                 (axi_b_i),
    .axi_ar_valid_o          (axi_ar_valid_o),
    .axi_ar_ready_i          (axi_ar_ready_i),
    .axi_ar_o                (axi_ar_o),
    .axi_r_valid_i           (axi_r_valid_i),
    .axi_r_ready_o           (axi_r_ready_o),
    .axi_r_i                 (axi_r_i),
    .apb_psel_i              (apb_psel_i),
    .apb_penable_i           (apb_penable_i),
    .apb_pwrite_i            (apb_pwrite_i),
    .apb_paddr_i             (apb_paddr_i),
    .apb_pwdata_i            (apb_pwdata_i),
    .apb_pstrb_i             (apb_pstrb_i),
    .apb_pprot_i             (apb_pprot_i),
    .apb_pready_o            (apb_pready_o),
    .apb_prdata_o            (apb_prdata_o),
    .apb_pslverr_o           (apb_pslverr_o),
    .irq_o                   (irq_o)
  );

  // Check that the bench asks for the build that was synthesized
  initial begin
    assert (Cfg == WrenCfgLayout)
    else $fatal(1, "wren_gate_tile: the netlist was synthesized with WrenCfgLayout only");
  end

endmodule
