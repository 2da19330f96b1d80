// Cluster testbench top

module tb_top
  import wren_pkg::*;
  import wren_tb_pkg::*;
#(
  parameter int unsigned NumTiles = 2
);

  // Shipped build on a ring of NumTiles
  function automatic wren_cfg_t ring_cfg();
    wren_cfg_t cfg = WrenCfgDefault;
    cfg.num_tiles = NumTiles;
    return cfg;
  endfunction

  localparam wren_cfg_t Cfg = ring_cfg();

  // Cycles within which each core port takes a response, from the cycle its valid rises
  localparam int unsigned ResponseTakeCycles = 16;

  logic clk;
  logic [NumTiles-1:0] rst_n;

  // Ring links, indexed by the sending tile
  wren_ring_flits_t ring_flits [NumTiles];
  wren_ring_credits_t ring_credits [NumTiles];
  wren_ring_credits_t ring_credits_up [NumTiles];
  logic [NumTiles-1:0] link_ready;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    localparam int unsigned Up = (t + NumTiles - 1) % NumTiles;
    localparam int unsigned Down = (t + 1) % NumTiles;

    logic ilookup_valid;
    logic ilookup_ready;
    wren_lookup_req_t ilookup_req;
    logic ilookup_rsp_valid;
    logic ilookup_rsp_ready;
    wren_lookup_rsp_t ilookup_rsp;
    logic [1:0] dlookup_valid;
    logic [1:0] dlookup_ready;
    wren_lookup_req_t [1:0] dlookup_req;
    logic [1:0] dlookup_rsp_valid;
    logic [1:0] dlookup_rsp_ready;
    wren_lookup_rsp_t [1:0] dlookup_rsp;
    logic fence_valid;
    logic fence_ready;
    wren_fence_req_t fence_req;
    logic fence_rsp_valid;
    logic fence_rsp_ready;
    wren_fence_rsp_t fence_rsp;
    logic cmd_valid;
    logic cmd_ready;
    wren_fence_req_t cmd_req;
    logic cmd_rsp_valid;
    logic cmd_rsp_ready;
    wren_fence_rsp_t cmd_rsp;
    logic cluster_out_valid;
    logic cluster_out_ready;
    wren_fence_req_t cluster_out;
    wren_cluster_tag_t cluster_out_tag;
    logic cluster_out_ack;
    wren_cluster_tag_t cluster_out_ack_tag;
    logic cluster_out_ack_failed;
    logic cluster_in_valid;
    logic cluster_in_ready;
    wren_fence_req_t cluster_in;
    logic cluster_in_ack;
    logic cluster_in_ack_failed;
    logic axi_aw_valid;
    logic axi_aw_ready;
    wren_axi_ax_t axi_aw;
    logic axi_w_valid;
    logic axi_w_ready;
    wren_axi_w_t axi_w;
    logic axi_b_valid;
    logic axi_b_ready;
    wren_axi_b_t axi_b;
    logic axi_ar_valid;
    logic axi_ar_ready;
    wren_axi_ax_t axi_ar;
    logic axi_r_valid;
    logic axi_r_ready;
    wren_axi_r_t axi_r;
    logic apb_psel;
    logic apb_penable;
    logic apb_pwrite;
    logic [11:0] apb_paddr;
    logic [31:0] apb_pwdata;
    logic [3:0] apb_pstrb;
    logic [2:0] apb_pprot;
    logic apb_pready;
    logic [31:0] apb_prdata;
    logic apb_pslverr;
    logic irq;
    wren_ring_flits_t ring_in;
    logic inv_dropped_now;
    logic [2:0] credit_from_tile;
    logic [2:0] credit_to_sender;
    int unsigned credits_owed [3];
    logic drop_inv;
    logic drop_req;

    // Flip the parity of the invalidation flit that the test selects
    initial drop_inv = 1'b0;
    always @(negedge clk) begin
      drop_inv <= 1'b0;
      if (ring_flits[Up].inv_valid && inv_drop_match(ring_flits[Up].inv) &&
          (inv_drop_link < 0 || inv_drop_link == t)) begin
        drop_inv <= 1'b1;
        inv_drop_armed = 1'b0;
        inv_drop_cycle = cycle;
        inv_drop_tile = t;
        inv_drop_epoch = ring_flits[Up].inv.epoch;
      end
    end

    // Lose one invalidation flit, and the request flits that a test sets drop_req for, on the
    // upstream link by flipping their parity, or drop the flits that the test selects at their
    // destination's input
    initial drop_req = 1'b0;
    always_comb begin
      ring_in = ring_flits[Up];
      ring_in.inv_parity[0] = ring_flits[Up].inv_parity[0] ^ drop_inv;
      ring_in.req_parity[0] = ring_flits[Up].req_parity[0] ^ drop_req;
      inv_dropped_now = 1'b0;
      if (ring_in.inv_valid && !ring_in.inv.bcast && int'(ring_in.inv.dst) == t &&
          inv_drop[ring_in.inv.src][ring_in.inv.msg]) begin
        ring_in.inv_valid = 1'b0;
        inv_dropped_now = link_ready[t] && link_ready[Up];
      end
    end

    // Count the flits arriving on each class
    always @(posedge clk) begin
      if (ring_flits[Up].req_valid) link_busy[t][0]++;
      if (ring_flits[Up].rsp_valid) link_busy[t][1]++;
      if (ring_flits[Up].inv_valid) begin
        link_busy[t][2]++;
        inv_seen_count[t][int'(ring_flits[Up].inv.msg)]++;
        inv_seen_cycle[t][int'(ring_flits[Up].inv.msg)] = cycle;
        inv_seen_epoch[t][int'(ring_flits[Up].inv.msg)] = ring_flits[Up].inv.epoch;
        if (inv_drop_armed && ring_flits[Up].inv.msg == InvBroadcast &&
            int'(ring_flits[Up].inv.origin) == inv_drop_origin && ring_flits[Up].inv.op.vpn == inv_drop_vpn) begin
          inv_drop_ack_known = 1'b1;
          inv_drop_ack_epoch = ring_flits[Up].inv.epoch;
        end
        if (inv_drop_armed && ring_flits[Up].inv.msg == InvRequest &&
            int'(ring_flits[Up].inv.src) == inv_drop_origin && ring_flits[Up].inv.slot == SlotOriginator &&
            ring_flits[Up].inv.op.vpn == inv_drop_vpn) begin
          inv_drop_reqnum_known = 1'b1;
          inv_drop_reqnum = ring_flits[Up].inv.reqnum;
        end
      end
    end

    // Follow the sender's credits of each class at its ports, which are zero while either end is not ready
    always @(posedge clk) begin
      bit sent [3];
      bit returned [3];
      sent = '{ring_flits[Up].req_valid, ring_flits[Up].rsp_valid, ring_flits[Up].inv_valid};
      returned = '{ring_credits_up[t].req, ring_credits_up[t].rsp, ring_credits_up[t].inv};
      for (int c = 0; c < 3; c++) begin
        if (!link_ready[t] || !link_ready[Up]) begin
          link_credits[t][c] = 0;
        end else begin
          if (link_credits[t][c] == 0) link_dry[t][c]++;
          if (sent[c] || link_credits[t][c] == 0) link_full[t][c]++;
          if (sent[c] && link_credits[t][c] == 0) link_overdrawn[t][c]++;
          link_credits[t][c] = link_credits[t][c] + int'(returned[c]) - ((link_credits[t][c] > 0) ? int'(sent[c]) : 0);
        end
      end
    end

    // Count the slice requests for the watched page that reach this tile over the ring
    always @(posedge clk) begin
      if (watch_on && ring_flits[Up].req_valid && int'(ring_flits[Up].req.dst) == t &&
          ring_flits[Up].req.req.vpn == watch_vpn) begin
        watch_reqs[ring_flits[Up].req.req.requester.tile][int'(ring_flits[Up].req.req.requester.port)]++;
      end
    end

    // Return the credit of each dropped flit to the sender, in a cycle the tile leaves free
    always_comb begin
      credit_from_tile = {ring_credits[t].inv, ring_credits[t].rsp, ring_credits[t].req};
      for (int c = 0; c < 3; c++) begin
        credit_to_sender[c] = credits_owed[c] > 0 || credit_from_tile[c];
      end
      ring_credits_up[t].req = credit_to_sender[0];
      ring_credits_up[t].rsp = credit_to_sender[1];
      ring_credits_up[t].inv = credit_to_sender[2];
    end

    initial begin
      for (int c = 0; c < 3; c++) credits_owed[c] = 0;
    end

    always @(posedge clk) begin
      for (int c = 0; c < 3; c++) begin
        if (!link_ready[t] || !link_ready[Up]) begin
          credits_owed[c] <= 0;
        end else begin
          credits_owed[c] <= credits_owed[c] + int'(credit_from_tile[c]) + ((c == 2) ? int'(inv_dropped_now) : 0) -
                             int'(credit_to_sender[c]);
        end
      end
      if (drop_inv) progress_check_off($sformatf("an invalidation flit was lost on the link into tile %0d", t));
      if (inv_dropped_now) begin
        progress_check_off($sformatf("invalidation flits are dropped at tile %0d", t));
        inv_dropped[t]++;
        note($sformatf("ring: dropped %s from tile %0d to tile %0d", ring_flits[Up].inv.msg.name(),
                       ring_flits[Up].inv.src, t));
      end
    end

    // Note the sequencer's recovery flush as it leaves tile 0
    if (t == 0) begin : g_recovery
      always @(posedge clk) begin
        if (ring_flits[t].inv_valid && ring_flits[t].inv.msg == InvBroadcast && ring_flits[t].inv.sync &&
            ring_flits[t].inv.op.full && recovery_flush_cycle < tile_up_cycle[t]) begin
          recovery_flush_cycle = cycle;
          recovery_flush_epoch = ring_flits[t].inv.epoch;
          note($sformatf("ring: recovery flush with epoch %0d leaves tile 0", ring_flits[t].inv.epoch));
        end
      end
    end

    wren_tile #(
      .Cfg(Cfg)
    ) u_tile (
      .clk_i(clk),
      .rst_ni(rst_n[t]),
      .tile_id_i(TileWidth'(t)),
      .ilookup_valid_i(ilookup_valid),
      .ilookup_ready_o(ilookup_ready),
      .ilookup_req_i(ilookup_req),
      .ilookup_rsp_valid_o(ilookup_rsp_valid),
      .ilookup_rsp_ready_i(ilookup_rsp_ready),
      .ilookup_rsp_o(ilookup_rsp),
      .dlookup_valid_i(dlookup_valid),
      .dlookup_ready_o(dlookup_ready),
      .dlookup_req_i(dlookup_req),
      .dlookup_rsp_valid_o(dlookup_rsp_valid),
      .dlookup_rsp_ready_i(dlookup_rsp_ready),
      .dlookup_rsp_o(dlookup_rsp),
      .fence_valid_i(fence_valid),
      .fence_ready_o(fence_ready),
      .fence_req_i(fence_req),
      .fence_rsp_valid_o(fence_rsp_valid),
      .fence_rsp_ready_i(fence_rsp_ready),
      .fence_rsp_o(fence_rsp),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_req_i(cmd_req),
      .cmd_rsp_valid_o(cmd_rsp_valid),
      .cmd_rsp_ready_i(cmd_rsp_ready),
      .cmd_rsp_o(cmd_rsp),
      .cluster_out_valid_o(cluster_out_valid),
      .cluster_out_ready_i(cluster_out_ready),
      .cluster_out_o(cluster_out),
      .cluster_out_tag_o(cluster_out_tag),
      .cluster_out_ack_i(cluster_out_ack),
      .cluster_out_ack_tag_i(cluster_out_ack_tag),
      .cluster_out_ack_failed_i(cluster_out_ack_failed),
      .cluster_in_valid_i(cluster_in_valid),
      .cluster_in_ready_o(cluster_in_ready),
      .cluster_in_i(cluster_in),
      .cluster_in_ack_o(cluster_in_ack),
      .cluster_in_ack_failed_o(cluster_in_ack_failed),
      .ring_out_o(ring_flits[t]),
      .ring_out_credit_i(ring_credits_up[Down]),
      .ring_in_i(ring_in),
      .ring_in_credit_o(ring_credits[t]),
      .link_ready_o(link_ready[t]),
      .up_link_ready_i(link_ready[Up]),
      .down_link_ready_i(link_ready[Down]),
      .axi_aw_valid_o(axi_aw_valid),
      .axi_aw_ready_i(axi_aw_ready),
      .axi_aw_o(axi_aw),
      .axi_w_valid_o(axi_w_valid),
      .axi_w_ready_i(axi_w_ready),
      .axi_w_o(axi_w),
      .axi_b_valid_i(axi_b_valid),
      .axi_b_ready_o(axi_b_ready),
      .axi_b_i(axi_b),
      .axi_ar_valid_o(axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready),
      .axi_ar_o(axi_ar),
      .axi_r_valid_i(axi_r_valid),
      .axi_r_ready_o(axi_r_ready),
      .axi_r_i(axi_r),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_pstrb_i(apb_pstrb),
      .apb_pprot_i(apb_pprot),
      .apb_pready_o(apb_pready),
      .apb_prdata_o(apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .irq_o(irq)
    );

    wren_tb_core #(
      .Tile(t),
      .Cfg(Cfg),
      .ResponseTakeCycles(ResponseTakeCycles)
    ) u_core (
      .clk_i(clk),
      .rst_ni(rst_n[t]),
      .ilookup_valid_o(ilookup_valid),
      .ilookup_ready_i(ilookup_ready),
      .ilookup_req_o(ilookup_req),
      .ilookup_rsp_valid_i(ilookup_rsp_valid),
      .ilookup_rsp_ready_o(ilookup_rsp_ready),
      .ilookup_rsp_i(ilookup_rsp),
      .dlookup_valid_o(dlookup_valid),
      .dlookup_ready_i(dlookup_ready),
      .dlookup_req_o(dlookup_req),
      .dlookup_rsp_valid_i(dlookup_rsp_valid),
      .dlookup_rsp_ready_o(dlookup_rsp_ready),
      .dlookup_rsp_i(dlookup_rsp),
      .fence_valid_o(fence_valid),
      .fence_ready_i(fence_ready),
      .fence_req_o(fence_req),
      .fence_rsp_valid_i(fence_rsp_valid),
      .fence_rsp_ready_o(fence_rsp_ready),
      .fence_rsp_i(fence_rsp),
      .cmd_valid_o(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_req_o(cmd_req),
      .cmd_rsp_valid_i(cmd_rsp_valid),
      .cmd_rsp_ready_o(cmd_rsp_ready),
      .cmd_rsp_i(cmd_rsp)
    );

    wren_tb_axi_mem #(
      .Tile(t)
    ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n[t]),
      .axi_aw_valid_i(axi_aw_valid),
      .axi_aw_ready_o(axi_aw_ready),
      .axi_aw_i(axi_aw),
      .axi_w_valid_i(axi_w_valid),
      .axi_w_ready_o(axi_w_ready),
      .axi_w_i(axi_w),
      .axi_b_valid_o(axi_b_valid),
      .axi_b_ready_i(axi_b_ready),
      .axi_b_o(axi_b),
      .axi_ar_valid_i(axi_ar_valid),
      .axi_ar_ready_o(axi_ar_ready),
      .axi_ar_i(axi_ar),
      .axi_r_valid_o(axi_r_valid),
      .axi_r_ready_i(axi_r_ready),
      .axi_r_o(axi_r)
    );

    wren_tb_cluster #(
      .Tile(t)
    ) u_cluster (
      .clk_i(clk),
      .rst_ni(rst_n[t]),
      .cluster_out_valid_i(cluster_out_valid),
      .cluster_out_ready_o(cluster_out_ready),
      .cluster_out_i(cluster_out),
      .cluster_out_tag_i(cluster_out_tag),
      .cluster_out_ack_o(cluster_out_ack),
      .cluster_out_ack_tag_o(cluster_out_ack_tag),
      .cluster_out_ack_failed_o(cluster_out_ack_failed),
      .cluster_in_valid_o(cluster_in_valid),
      .cluster_in_ready_i(cluster_in_ready),
      .cluster_in_o(cluster_in),
      .cluster_in_ack_i(cluster_in_ack),
      .cluster_in_ack_failed_i(cluster_in_ack_failed)
    );

    wren_tb_apb #(
      .Tile(t)
    ) u_apb (
      .clk_i(clk),
      .rst_ni(rst_n[t]),
      .psel_o(apb_psel),
      .penable_o(apb_penable),
      .pwrite_o(apb_pwrite),
      .paddr_o(apb_paddr),
      .pwdata_o(apb_pwdata),
      .pstrb_o(apb_pstrb),
      .pprot_o(apb_pprot),
      .pready_i(apb_pready),
      .prdata_i(apb_prdata),
      .pslverr_i(apb_pslverr)
    );

    // Check outputs that a tile in reset must hold low, once per reset
    // The first edge of a reset is where the flops are cleared, so the check starts at the second.
    // At power-on it starts at the third: a reset net whose random initial value
    // is already low gives its flops no falling edge, so the simulator clears
    // them only at the first edge, and the ring output registers load from them
    // at the second. The memory model checks the AXI write channels.
    bit reported_in_reset;
    bit reset_seen = 1'b0;
    always @(posedge clk) begin
      string active;
      irq_level[t] = irq;
      active = "";
      reset_seen <= !rst_n[t];
      if (rst_n[t]) begin
        reported_in_reset = 1'b0;
      end else if (reset_seen && (cycle > 1)) begin
        if (link_ready[t]) active = {active, " link_ready_o"};
        if (irq) active = {active, " irq_o"};
        if (axi_ar_valid) active = {active, " axi_ar_valid_o"};
        if (apb_pready) active = {active, " apb_pready_o"};
        if (ring_flits[t].req_valid) active = {active, " ring_out_o.req_valid"};
        if (ring_flits[t].rsp_valid) active = {active, " ring_out_o.rsp_valid"};
        if (ring_flits[t].inv_valid) active = {active, " ring_out_o.inv_valid"};
        if (ring_credits[t] != '0) active = {active, " ring_in_credit_o"};
        if (active != "" && !reported_in_reset) begin
          reported_in_reset = 1'b1;
          fail($sformatf("tile %0d drives%s while in reset", t, active), "outputs in reset");
        end
      end
    end

    // Add the cover points in a coverage build
`ifdef WREN_COVER
    `include "wren_tb_cover.svh"
`endif
  end

  wren_tb_tests #(
    .NumTiles(NumTiles),
    .Cfg(Cfg)
  ) u_tests (
    .clk_i(clk),
    .rst_no(rst_n)
  );

endmodule
