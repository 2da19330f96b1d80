// Gate-level tile on an RTL ring

module wren_gate_ring_tb
  import wren_pkg::*;
  import wren_tb_pkg::*;
  import wren_tb_ptb_pkg::*;
  import wren_tb_ref_pkg::*;
;

  localparam wren_cfg_t Cfg = WrenCfgLayout;
  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned TileBits = $clog2(NumTiles);
  localparam int unsigned ResponseBound = response_bound(Cfg);
  localparam int unsigned ResponseTakeCycles = 16;
  localparam int unsigned StallLimit = ResponseBound + 2000;
  localparam longint unsigned WatchdogCycles = 60000;

  // The netlist sits at tile 0, so it is also the invalidation sequencer
  localparam int unsigned GateTile = 0;
  localparam int unsigned RemoteTile = NumTiles / 2;

  localparam realtime HalfPeriod = 1.25ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned LinkUpCycles = 16;
  localparam longint unsigned TablesBase = 64'h8000_0000;
  localparam longint unsigned TablesSize = 64'h1000_0000;
  localparam logic [AsidWidth-1:0] Asid = 16'h11;
  localparam logic [63:0] PageFlags = PteR | PteW | PteX | PteA | PteD;

  // Pages of each size homed on the netlist and elsewhere
  localparam int unsigned PagesNear = 3;
  localparam int unsigned PagesFar = 3;
  localparam int unsigned HugeNear = 1;
  localparam int unsigned HugeFar = 1;

  logic clk;
  logic [NumTiles-1:0] rst_n;
  wren_ring_flits_t ring_flits [NumTiles];
  wren_ring_credits_t ring_credits [NumTiles];
  logic [NumTiles-1:0] link_ready;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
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

    if (t == GateTile) begin : g_gate
      wren_gate_tile #(
        .Cfg(Cfg)
      ) u_tile (
        .clk_i                   (clk),
        .rst_ni                  (rst_n[t]),
        .tile_id_i               (TileWidth'(t)),
        .ilookup_valid_i         (ilookup_valid),
        .ilookup_ready_o         (ilookup_ready),
        .ilookup_req_i           (ilookup_req),
        .ilookup_rsp_valid_o     (ilookup_rsp_valid),
        .ilookup_rsp_ready_i     (ilookup_rsp_ready),
        .ilookup_rsp_o           (ilookup_rsp),
        .dlookup_valid_i         (dlookup_valid),
        .dlookup_ready_o         (dlookup_ready),
        .dlookup_req_i           (dlookup_req),
        .dlookup_rsp_valid_o     (dlookup_rsp_valid),
        .dlookup_rsp_ready_i     (dlookup_rsp_ready),
        .dlookup_rsp_o           (dlookup_rsp),
        .fence_valid_i           (fence_valid),
        .fence_ready_o           (fence_ready),
        .fence_req_i             (fence_req),
        .fence_rsp_valid_o       (fence_rsp_valid),
        .fence_rsp_ready_i       (fence_rsp_ready),
        .fence_rsp_o             (fence_rsp),
        .cmd_valid_i             (cmd_valid),
        .cmd_ready_o             (cmd_ready),
        .cmd_req_i               (cmd_req),
        .cmd_rsp_valid_o         (cmd_rsp_valid),
        .cmd_rsp_ready_i         (cmd_rsp_ready),
        .cmd_rsp_o               (cmd_rsp),
        .cluster_out_valid_o     (cluster_out_valid),
        .cluster_out_ready_i     (cluster_out_ready),
        .cluster_out_o           (cluster_out),
        .cluster_out_tag_o       (cluster_out_tag),
        .cluster_out_ack_i       (cluster_out_ack),
        .cluster_out_ack_tag_i   (cluster_out_ack_tag),
        .cluster_out_ack_failed_i(cluster_out_ack_failed),
        .cluster_in_valid_i      (cluster_in_valid),
        .cluster_in_ready_o      (cluster_in_ready),
        .cluster_in_i            (cluster_in),
        .cluster_in_ack_o        (cluster_in_ack),
        .cluster_in_ack_failed_o (cluster_in_ack_failed),
        .ring_out_o              (ring_flits[t]),
        .ring_out_credit_i       (ring_credits[Down]),
        .ring_in_i               (ring_flits[Up]),
        .ring_in_credit_o        (ring_credits[t]),
        .link_ready_o            (link_ready[t]),
        .up_link_ready_i         (link_ready[Up]),
        .down_link_ready_i       (link_ready[Down]),
        .axi_aw_valid_o          (axi_aw_valid),
        .axi_aw_ready_i          (axi_aw_ready),
        .axi_aw_o                (axi_aw),
        .axi_w_valid_o           (axi_w_valid),
        .axi_w_ready_i           (axi_w_ready),
        .axi_w_o                 (axi_w),
        .axi_b_valid_i           (axi_b_valid),
        .axi_b_ready_o           (axi_b_ready),
        .axi_b_i                 (axi_b),
        .axi_ar_valid_o          (axi_ar_valid),
        .axi_ar_ready_i          (axi_ar_ready),
        .axi_ar_o                (axi_ar),
        .axi_r_valid_i           (axi_r_valid),
        .axi_r_ready_o           (axi_r_ready),
        .axi_r_i                 (axi_r),
        .apb_psel_i              (apb_psel),
        .apb_penable_i           (apb_penable),
        .apb_pwrite_i            (apb_pwrite),
        .apb_paddr_i             (apb_paddr),
        .apb_pwdata_i            (apb_pwdata),
        .apb_pstrb_i             (apb_pstrb),
        .apb_pprot_i             (apb_pprot),
        .apb_pready_o            (apb_pready),
        .apb_prdata_o            (apb_prdata),
        .apb_pslverr_o           (apb_pslverr),
        .irq_o                   (irq)
      );
    end else begin : g_rtl
      wren_tile #(
        .Cfg(Cfg)
      ) u_tile (
        .clk_i                   (clk),
        .rst_ni                  (rst_n[t]),
        .tile_id_i               (TileWidth'(t)),
        .ilookup_valid_i         (ilookup_valid),
        .ilookup_ready_o         (ilookup_ready),
        .ilookup_req_i           (ilookup_req),
        .ilookup_rsp_valid_o     (ilookup_rsp_valid),
        .ilookup_rsp_ready_i     (ilookup_rsp_ready),
        .ilookup_rsp_o           (ilookup_rsp),
        .dlookup_valid_i         (dlookup_valid),
        .dlookup_ready_o         (dlookup_ready),
        .dlookup_req_i           (dlookup_req),
        .dlookup_rsp_valid_o     (dlookup_rsp_valid),
        .dlookup_rsp_ready_i     (dlookup_rsp_ready),
        .dlookup_rsp_o           (dlookup_rsp),
        .fence_valid_i           (fence_valid),
        .fence_ready_o           (fence_ready),
        .fence_req_i             (fence_req),
        .fence_rsp_valid_o       (fence_rsp_valid),
        .fence_rsp_ready_i       (fence_rsp_ready),
        .fence_rsp_o             (fence_rsp),
        .cmd_valid_i             (cmd_valid),
        .cmd_ready_o             (cmd_ready),
        .cmd_req_i               (cmd_req),
        .cmd_rsp_valid_o         (cmd_rsp_valid),
        .cmd_rsp_ready_i         (cmd_rsp_ready),
        .cmd_rsp_o               (cmd_rsp),
        .cluster_out_valid_o     (cluster_out_valid),
        .cluster_out_ready_i     (cluster_out_ready),
        .cluster_out_o           (cluster_out),
        .cluster_out_tag_o       (cluster_out_tag),
        .cluster_out_ack_i       (cluster_out_ack),
        .cluster_out_ack_tag_i   (cluster_out_ack_tag),
        .cluster_out_ack_failed_i(cluster_out_ack_failed),
        .cluster_in_valid_i      (cluster_in_valid),
        .cluster_in_ready_o      (cluster_in_ready),
        .cluster_in_i            (cluster_in),
        .cluster_in_ack_o        (cluster_in_ack),
        .cluster_in_ack_failed_o (cluster_in_ack_failed),
        .ring_out_o              (ring_flits[t]),
        .ring_out_credit_i       (ring_credits[Down]),
        .ring_in_i               (ring_flits[Up]),
        .ring_in_credit_o        (ring_credits[t]),
        .link_ready_o            (link_ready[t]),
        .up_link_ready_i         (link_ready[Up]),
        .down_link_ready_i       (link_ready[Down]),
        .axi_aw_valid_o          (axi_aw_valid),
        .axi_aw_ready_i          (axi_aw_ready),
        .axi_aw_o                (axi_aw),
        .axi_w_valid_o           (axi_w_valid),
        .axi_w_ready_i           (axi_w_ready),
        .axi_w_o                 (axi_w),
        .axi_b_valid_i           (axi_b_valid),
        .axi_b_ready_o           (axi_b_ready),
        .axi_b_i                 (axi_b),
        .axi_ar_valid_o          (axi_ar_valid),
        .axi_ar_ready_i          (axi_ar_ready),
        .axi_ar_o                (axi_ar),
        .axi_r_valid_i           (axi_r_valid),
        .axi_r_ready_o           (axi_r_ready),
        .axi_r_i                 (axi_r),
        .apb_psel_i              (apb_psel),
        .apb_penable_i           (apb_penable),
        .apb_pwrite_i            (apb_pwrite),
        .apb_paddr_i             (apb_paddr),
        .apb_pwdata_i            (apb_pwdata),
        .apb_pstrb_i             (apb_pstrb),
        .apb_pprot_i             (apb_pprot),
        .apb_pready_o            (apb_pready),
        .apb_prdata_o            (apb_prdata),
        .apb_pslverr_o           (apb_pslverr),
        .irq_o                   (irq)
      );
    end

    wren_tb_core #(
      .Tile(t),
      .Cfg(Cfg),
      .ResponseTakeCycles(ResponseTakeCycles)
    ) u_core (
      .clk_i              (clk),
      .rst_ni             (rst_n[t]),
      .ilookup_valid_o    (ilookup_valid),
      .ilookup_ready_i    (ilookup_ready),
      .ilookup_req_o      (ilookup_req),
      .ilookup_rsp_valid_i(ilookup_rsp_valid),
      .ilookup_rsp_ready_o(ilookup_rsp_ready),
      .ilookup_rsp_i      (ilookup_rsp),
      .dlookup_valid_o    (dlookup_valid),
      .dlookup_ready_i    (dlookup_ready),
      .dlookup_req_o      (dlookup_req),
      .dlookup_rsp_valid_i(dlookup_rsp_valid),
      .dlookup_rsp_ready_o(dlookup_rsp_ready),
      .dlookup_rsp_i      (dlookup_rsp),
      .fence_valid_o      (fence_valid),
      .fence_ready_i      (fence_ready),
      .fence_req_o        (fence_req),
      .fence_rsp_valid_i  (fence_rsp_valid),
      .fence_rsp_ready_o  (fence_rsp_ready),
      .fence_rsp_i        (fence_rsp),
      .cmd_valid_o        (cmd_valid),
      .cmd_ready_i        (cmd_ready),
      .cmd_req_o          (cmd_req),
      .cmd_rsp_valid_i    (cmd_rsp_valid),
      .cmd_rsp_ready_o    (cmd_rsp_ready),
      .cmd_rsp_i          (cmd_rsp)
    );

    wren_tb_axi_mem #(
      .Tile(t)
    ) u_mem (
      .clk_i         (clk),
      .rst_ni        (rst_n[t]),
      .axi_aw_valid_i(axi_aw_valid),
      .axi_aw_ready_o(axi_aw_ready),
      .axi_aw_i      (axi_aw),
      .axi_w_valid_i (axi_w_valid),
      .axi_w_ready_o (axi_w_ready),
      .axi_w_i       (axi_w),
      .axi_b_valid_o (axi_b_valid),
      .axi_b_ready_i (axi_b_ready),
      .axi_b_o       (axi_b),
      .axi_ar_valid_i(axi_ar_valid),
      .axi_ar_ready_o(axi_ar_ready),
      .axi_ar_i      (axi_ar),
      .axi_r_valid_o (axi_r_valid),
      .axi_r_ready_i (axi_r_ready),
      .axi_r_o       (axi_r)
    );

    wren_tb_cluster #(
      .Tile(t)
    ) u_cluster (
      .clk_i                   (clk),
      .rst_ni                  (rst_n[t]),
      .cluster_out_valid_i     (cluster_out_valid),
      .cluster_out_ready_o     (cluster_out_ready),
      .cluster_out_i           (cluster_out),
      .cluster_out_tag_i       (cluster_out_tag),
      .cluster_out_ack_o       (cluster_out_ack),
      .cluster_out_ack_tag_o   (cluster_out_ack_tag),
      .cluster_out_ack_failed_o(cluster_out_ack_failed),
      .cluster_in_valid_o      (cluster_in_valid),
      .cluster_in_ready_i      (cluster_in_ready),
      .cluster_in_o            (cluster_in),
      .cluster_in_ack_i        (cluster_in_ack),
      .cluster_in_ack_failed_i (cluster_in_ack_failed)
    );

    wren_tb_apb #(
      .Tile(t)
    ) u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n[t]),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .pready_i (apb_pready),
      .prdata_i (apb_prdata),
      .pslverr_i(apb_pslverr)
    );
  end

  // Watch the global invalidate on the ring
  bit watch_command;
  bit command_epoch_known;
  logic [EpochWidth-1:0] command_epoch;
  bit ack_seen [NumTiles];

  always @(posedge clk) begin
    for (int t = 0; t < NumTiles; t++) begin
      if (watch_command && ring_flits[t].inv_valid) begin
        wren_inv_msg_t inv;
        inv = ring_flits[t].inv;
        if (inv.msg == InvBroadcast && inv.global_inv && int'(inv.origin) == GateTile && !command_epoch_known) begin
          command_epoch_known = 1'b1;
          command_epoch = inv.epoch;
          note($sformatf("gate: global invalidate broadcast with epoch %0d leaves tile %0d", inv.epoch, t));
        end
        if (inv.msg == InvAck && int'(inv.src) == t && command_epoch_known && inv.epoch == command_epoch &&
            !ack_seen[t]) begin
          ack_seen[t] = 1'b1;
          note($sformatf("gate: tile %0d acknowledges epoch %0d", t, inv.epoch));
        end
      end
    end
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle % 1000 == 0 && cycle != 0) begin
      note($sformatf("gate: progress, %0d lookups accepted, %0d answered, %0d fences done", lookups_accepted,
                     lookups_answered, fences_done));
    end
    if (cycle > WatchdogCycles) begin
      fail($sformatf("watchdog: test still running at cycle %0d", cycle));
      finish();
    end
  end

  // Test steps

  wren_tb_space space;
  logic [63:0] lookup_va [$];
  bit homed_here [$];
  int unsigned issued [NumTiles];

  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit idle();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (lookup_q[t][p].size() > 0 || outstanding[t][p] > 0 || presenting[t][p]) return 1'b0;
      end
      if (fence_q[t].size() > 0 || cmd_q[t].size() > 0 || fence_busy[t] || cmd_busy[t]) return 1'b0;
      if (cluster_in_q[t].size() > 0 || cl_in_busy[t]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until every queued request has been answered, or progress stops
  task automatic wait_idle(string what);
    progress();
    while (!idle()) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(StallLimit)) begin
        fail($sformatf("no progress for %0d cycles while waiting for %s", StallLimit, what));
        for (int t = 0; t < NumTiles; t++) begin
          for (int p = 0; p < NumPorts; p++) begin
            if (lookup_q[t][p].size() > 0 || outstanding[t][p] > 0) begin
              note($sformatf("  tile %0d port %s: %0d queued, %0d outstanding", t, port_name(p),
                             lookup_q[t][p].size(), outstanding[t][p]));
            end
          end
        end
        finish();
      end
    end
  endtask

  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      pass_check();
    end else begin
      fail(what);
    end
  endfunction

  function automatic wren_lookup_req_t make_req(logic [63:0] va, wren_access_e access);
    wren_lookup_req_t req = '0;
    req.vaddr = va;
    req.access = access;
    req.priv = PrivS;
    req.virt = 1'b0;
    req.ctx = space.ctx();
    return req;
  endfunction

  function automatic void lookup(int tile, int port, logic [63:0] va, wren_access_e access);
    lookup_item_t item;
    item.req = make_req(va, access);
    item.gap = 0;
    lookup_q[tile][port].push_back(item);
    issued[tile]++;
  endfunction

  function automatic int home_of(logic [63:0] va);
    return int'(home_hash(va[49:12], '0, TileBits));
  endfunction

  // Map one page whose chosen 4 KiB piece is homed where asked
  function automatic void add_page(wren_size_e size, logic [63:0] base, bit near, ref bit far_used [NumTiles]);
    longint unsigned bytes = bytes_of_size(size);
    for (longint unsigned offset = 0; offset < bytes; offset += 64'h1000) begin
      int home = home_of(base + offset);
      if ((near && home == GateTile) || (!near && home != GateTile && !far_used[home])) begin
        void'(space.add(base, data_ppn(size), size, PageFlags, 2'd0));
        lookup_va.push_back(base + offset);
        homed_here.push_back(near);
        if (!near) far_used[home] = 1'b1;
        note($sformatf("gate: page %0d at %h, %s, lookups at %h homed on tile %0d", lookup_va.size() - 1, base,
                       size.name(), base + offset, home));
        return;
      end
    end
    $fatal(1, "gate: no piece of the page at %h is homed as asked", base);
  endfunction

  // Build the page tables
  function automatic void build_tables();
    bit far_used [NumTiles];
    logic [63:0] base = 64'h1000_0000;
    int unsigned near = 0;
    int unsigned far = 0;
    foreach (far_used[t]) far_used[t] = 1'b0;
    while (near < PagesNear || far < PagesFar) begin
      int home = home_of(base);
      if (home == GateTile && near < PagesNear) begin
        add_page(Size4K, base, 1'b1, far_used);
        near++;
      end else if (home != GateTile && !far_used[home] && far < PagesFar) begin
        add_page(Size4K, base, 1'b0, far_used);
        far++;
      end
      base += 64'h1000;
    end
    base = 64'h4000_0000;
    for (int n = 0; n < HugeNear; n++) begin
      add_page(Size2M, base, 1'b1, far_used);
      base += 64'h20_0000;
    end
    for (int n = 0; n < HugeFar; n++) begin
      add_page(Size2M, base, 1'b0, far_used);
      base += 64'h20_0000;
    end
  endfunction

  // Queue one pass of lookups: every port of the netlist tile on every page, and
  // the remote tile on the pages homed on the netlist
  function automatic void queue_pass();
    foreach (lookup_va[i]) begin
      logic [63:0] offset = 64'($urandom % 512) << 3;
      lookup(GateTile, PortInst, lookup_va[i] + offset, AccExec);
      lookup(GateTile, PortData0, lookup_va[i] + offset, AccLoad);
      lookup(GateTile, PortData1, lookup_va[i] + offset, AccStore);
      if (homed_here[i]) begin
        lookup(RemoteTile, PortInst, lookup_va[i] + offset, AccExec);
        lookup(RemoteTile, PortData0, lookup_va[i] + offset, AccLoad);
      end
    end
  endfunction

  // Find the page that holds an address
  function automatic int page_of(logic [63:0] va);
    foreach (space.page_va[i]) begin
      if (va >= space.page_va[i] && va < space.page_va[i] + bytes_of_size(space.page_size[i])) return i;
    end
    return -1;
  endfunction

  // Compare every logged answer of a tile with the page tables, and count its L1 hits
  function automatic void check_answers(int tile, string what, ref int unsigned hits [NumPorts]);
    int unsigned answered = 0;
    foreach (hits[p]) hits[p] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      while (done_log[tile][p].size() > 0) begin
        lookup_done_t entry = done_log[tile][p].pop_front();
        int index = page_of(entry.req.vaddr);
        longint unsigned want_ppn;
        answered++;
        if (entry.answered - entry.accepted == 1) hits[p]++;
        if (index < 0) begin
          fail($sformatf("gate: %s tile %0d port %s answered va %h, which no page holds", what, tile, port_name(p),
                         entry.req.vaddr));
          continue;
        end
        want_ppn = space.page_ppn[index] + ((entry.req.vaddr - space.page_va[index]) >> 12);
        if (entry.rsp.fault != FaultNone || entry.rsp.ppn != PpnWidth'(want_ppn) ||
            entry.rsp.size != space.page_size[index] || entry.rsp.pbmt != 2'd0) begin
          fail($sformatf("gate: %s tile %0d port %s va %h %s accepted %0d: expected {ok ppn %h size %0d pbmt 0} seen %s",
                         what, tile, port_name(p), entry.req.vaddr, access_name(entry.req.access), entry.accepted,
                         want_ppn, space.page_size[index], rsp_text(entry.rsp)), "gate translation");
        end else begin
          pass_check();
        end
      end
    end
    expect_true(answered == issued[tile], $sformatf("gate: %s tile %0d answered %0d lookups of %0d issued", what, tile,
                                                     answered, issued[tile]));
    note($sformatf("gate: %s tile %0d, %0d answers checked against the page tables, L1 hits I %0d D0 %0d D1 %0d",
                   what, tile, answered, hits[PortInst], hits[PortData0], hits[PortData1]));
    issued[tile] = 0;
  endfunction

  // Run one pass and check it
  task automatic lookup_pass(string what, bit want_hits);
    int unsigned hits [NumPorts];
    note($sformatf("gate: %s, %0d pages from every port of tile %0d and two ports of tile %0d", what,
                   lookup_va.size(), GateTile, RemoteTile));
    queue_pass();
    wait_idle(what);
    check_answers(GateTile, what, hits);
    if (want_hits) begin
      for (int p = 0; p < NumPorts; p++) begin
        expect_true(hits[p] > 0, $sformatf("gate: %s tile %0d port %s never hit in its L1", what, GateTile,
                                           port_name(p)));
      end
    end
    check_answers(RemoteTile, what, hits);
  endtask

  task automatic apb_read(int tile, logic [11:0] addr, output logic [31:0] data, output bit slverr);
    apb_op_t op;
    op.write = 1'b0;
    op.addr = addr;
    op.wdata = '0;
    apb_q[tile].push_back(op);
    while (apb_results[tile].size() == 0) step(1);
    begin
      apb_result_t result = apb_results[tile].pop_front();
      data = result.rdata;
      slverr = result.slverr;
    end
  endtask

  task automatic expect_reg(int tile, logic [11:0] addr, logic [31:0] want, string name);
    logic [31:0] data;
    bit slverr;
    apb_read(tile, addr, data, slverr);
    if (data !== want || slverr !== 1'b0) begin
      fail($sformatf("gate: tile %0d register %s (%h): expected %h error 0, seen %h error %0d", tile, name, addr, want,
                     data, slverr));
    end else begin
      pass_check();
      note($sformatf("gate: tile %0d register %s reads %h", tile, name, data));
    end
  endtask

  // Move every page to a new frame
  function automatic void move_pages();
    foreach (space.page_va[i]) begin
      longint unsigned ppn = data_ppn(space.page_size[i]);
      mem.store(space.leaf_of(i), make_pte(ppn, PageFlags | PteV, 2'd0));
      space.page_ppn[i] = ppn;
    end
  endfunction

  function automatic void finish();
    bit passed;
    note($sformatf("gate: lookups %0d accepted, %0d answered; %0d responses checked by the reference model",
                   lookups_accepted, lookups_answered, model.checked));
    note($sformatf("gate: checks %0d passed, %0d failed", checks_passed, checks_failed));
    fail_summary();
    passed = checks_failed == 0 && checks_passed > 0;
    $display("TEST gate_ring tiles %0d seed %0d: %s", NumTiles, seed, passed ? "PASS" : "FAIL");
    $display("%0d passed, %0d failed", passed ? 1 : 0, passed ? 0 : 1);
    if (passed) $finish;
    else $fatal(1, "gate: test failed");
  endfunction

  initial begin
    int unsigned up_wait;

    // Give every asynchronous reset a falling edge before the first clock edge
    rst_n = '1;
    #(HalfPeriod / 2) rst_n = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_name = "gate_ring";
    num_tiles = NumTiles;
    cycle = 0;
    checks_passed = 0;
    checks_failed = 0;
    lookups_accepted = 0;
    lookups_answered = 0;
    lookups_dropped = 0;
    fences_done = 0;
    mem_latency_bound = Cfg.mem_latency_bound;
    axi_drain = Cfg.axi_drain;
    miss_ctrl_reset = (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout);
    set_defaults();
    log_done = 1'b1;
    mem = new();
    ptb = new(TablesBase, TablesSize);
    model = new();
    watch_command = 1'b0;
    command_epoch_known = 1'b0;
    foreach (ack_seen[t]) ack_seen[t] = 1'b0;
    foreach (issued[t]) issued[t] = 0;
    $display("TEST gate_ring tiles %0d seed %0d: starting, netlist at tile %0d", NumTiles, seed, GateTile);

    // Hold every tile in reset, then bring the ring up
    step(ResetCycles);
    @(negedge clk);
    rst_n = '1;
    for (int t = 0; t < NumTiles; t++) begin
      tile_in_reset[t] = 1'b0;
      tile_up_cycle[t] = cycle + 2;
    end
    note("gate: reset released on every tile");
    up_wait = 0;
    while (link_ready != '1 && up_wait < LinkUpCycles) begin
      step(1);
      up_wait++;
    end
    expect_true(link_ready == '1, $sformatf("gate: link_ready_o is %b %0d cycles after reset", link_ready, up_wait));
    note($sformatf("gate: every link ready %0d cycles after reset", up_wait));

    // Page tables, then the memory port's drain interval
    space = new(TbSv39, Asid);
    build_tables();
    note($sformatf("gate: waiting %0d cycles for the memory port's drain interval", axi_drain + 20));
    step(axi_drain + 20);

    // Misses that walk, then hits
    lookup_pass("first pass, misses", 1'b0);
    expect_true(ar_count[GateTile] > 0, "gate: the netlist tile made no AXI read");
    note($sformatf("gate: the netlist tile's walkers made %0d AXI reads", ar_count[GateTile]));
    lookup_pass("second pass, hits", 1'b1);

    // Registers
    note("gate: registers of the netlist tile");
    expect_reg(GateTile, 12'h000, 32'h5752_0100, "ID");
    expect_reg(GateTile, 12'h004, (32'(Cfg.mtq_entries) << 24) | (32'(Cfg.l1d_entries) << 16) |
               (32'(Cfg.l1i_entries) << 8) | (32'(Cfg.num_tiles) << 4) | 32'(GateTile), "CONFIG0");
    expect_reg(GateTile, 12'h008, (32'(Cfg.walkers) << 24) | (32'(Cfg.l2_ways) << 16) | 32'(Cfg.l2_sets), "CONFIG1");
    expect_reg(GateTile, 12'h208, 32'(2 * lookup_va.size()), "LOOKUP_D0 low");

    // Global invalidate from the netlist tile's command port
    note("gate: moving every page, then a global invalidate from the command port of tile 0");
    move_pages();
    watch_command = 1'b1;
    cmd_q[GateTile].push_back(make_fence_full());
    wait_idle("the global invalidate");
    expect_true(cmd_status[GateTile] == StatusOk, "gate: the global invalidate completed with failed status");
    expect_true(cl_out_count[GateTile] == 1, $sformatf("gate: tile %0d sent %0d invalidates out of its cluster port",
                                                       GateTile, cl_out_count[GateTile]));
    expect_true(command_epoch_known, "gate: no broadcast of the global invalidate was seen on the ring");
    for (int t = 0; t < NumTiles; t++) begin
      if (t != GateTile) expect_true(ack_seen[t], $sformatf("gate: tile %0d sent no acknowledgement of the broadcast", t));
    end
    note($sformatf("gate: global invalidate issued at %0d completed at %0d with status OK", cmd_issue_cycle[GateTile],
                   cmd_done_cycle[GateTile]));

    // New translations only
    lookup_pass("third pass, after the invalidate", 1'b0);

    step(100);
    finish();
  end

  function automatic wren_fence_req_t make_fence_full();
    wren_fence_req_t op = '0;
    op.kind = FenceSfenceVma;
    return op;
  endfunction

endmodule
