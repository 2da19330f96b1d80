// Cluster tests

module wren_tb_tests
  import wren_pkg::*;
  import wren_tb_pkg::*;
  import wren_tb_ptb_pkg::*;
  import wren_tb_ref_pkg::*;
#(
  parameter int unsigned NumTiles = 2,
  parameter wren_cfg_t Cfg = WrenCfgDefault
) (
  input  logic                 clk_i,
  output logic [NumTiles-1:0]  rst_no
);

  localparam int unsigned TileBits = $clog2(NumTiles);
  localparam int unsigned ResponseBound = response_bound(Cfg);
  localparam int unsigned StallLimit = ResponseBound + 2000;
  localparam longint unsigned TablesBase = 64'h8000_0000;
  localparam longint unsigned TablesSize = 64'h1000_0000;
  localparam int unsigned PowerOnCycles = 2;
  localparam logic [63:0] UnmappedBase = 64'h38_0000_0000;

  longint unsigned watchdog_limit;
  int unsigned targets_failed;
  bit churn_on;

  // Wait for cycles
  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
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
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) begin
        fail($sformatf("no progress for %0d cycles while waiting for %s", StallLimit, what));
        report_pending();
        finish();
      end
    end
  endtask

  function automatic void report_pending();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (lookup_q[t][p].size() > 0 || outstanding[t][p] > 0) begin
          note($sformatf("  tile %0d port %s: %0d queued, %0d outstanding", t, port_name(p),
                         lookup_q[t][p].size(), outstanding[t][p]));
        end
      end
      if (fence_busy[t] || cmd_busy[t] || cl_in_busy[t]) begin
        note($sformatf("  tile %0d: fence busy %0d, command busy %0d, inbound busy %0d", t, fence_busy[t],
                       cmd_busy[t], cl_in_busy[t]));
      end
    end
  endfunction

  // Reset every tile for the synchronizer's cycles, since the memory system is reset with it
  task automatic reset_all();
    rst_no = '0;
    power_on = 1'b1;
    for (int t = 0; t < NumTiles; t++) tile_in_reset[t] = 1'b1;
    step(PowerOnCycles);
    power_on = 1'b0;
    @(negedge clk_i);
    rst_no = '1;
    for (int t = 0; t < NumTiles; t++) begin
      tile_in_reset[t] = 1'b0;
      tile_up_cycle[t] = cycle + 2;
    end
    note("reset released on every tile");
  endtask

  // Release the power-on reset tile by tile, in the order given, each after its gap in cycles
  task automatic reset_staggered(int order[$], int unsigned gaps[$]);
    rst_no = '0;
    power_on = 1'b1;
    for (int t = 0; t < NumTiles; t++) tile_in_reset[t] = 1'b1;
    step(PowerOnCycles);
    power_on = 1'b0;
    foreach (order[i]) begin
      step(gaps[i]);
      @(negedge clk_i);
      rst_no[order[i]] = 1'b1;
      tile_in_reset[order[i]] = 1'b0;
      tile_up_cycle[order[i]] = cycle + 2;
      note($sformatf("reset released on tile %0d after %0d cycles, out of reset at cycle %0d", order[i], gaps[i],
                     tile_up_cycle[order[i]]));
    end
  endtask

  // Whether a test releases the power-on reset itself
  function automatic bit staggered_power_on(string name);
    return name == "power_on_tile0_first" || name == "power_on_last_first";
  endfunction

  // Reset one tile alone
  task automatic reset_tile(int tile, int unsigned cycles);
    @(negedge clk_i);
    rst_no[tile] = 1'b0;
    tile_in_reset[tile] = 1'b1;
    note($sformatf("tile %0d reset for %0d cycles", tile, cycles));
    step(cycles);
    @(negedge clk_i);
    rst_no[tile] = 1'b1;
    tile_in_reset[tile] = 1'b0;
    tile_up_cycle[tile] = cycle + 2;
  endtask

  task automatic wait_drain();
    step(axi_drain + 20);
  endtask

  // Build a request
  function automatic wren_lookup_req_t make_req(logic [63:0] va, wren_access_e access, wren_priv_e priv,
                                                wren_ctx_t ctx);
    wren_lookup_req_t req = '0;
    req.vaddr = va;
    req.access = access;
    req.priv = priv;
    req.virt = 1'b0;
    req.ctx = ctx;
    return req;
  endfunction

  function automatic void lookup(int tile, int port, wren_lookup_req_t req, int unsigned gap = 0);
    lookup_item_t item;
    item.req = req;
    item.gap = gap;
    lookup_q[tile][port].push_back(item);
  endfunction

  function automatic wren_fence_req_t make_fence(wren_fence_e kind, bit use_addr, logic [63:0] addr, bit use_id,
                                                 logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid);
    wren_fence_req_t op;
    op.kind = kind;
    op.use_addr = use_addr;
    op.use_id = use_id;
    op.addr = addr;
    op.asid = asid;
    op.vmid = vmid;
    return op;
  endfunction

  function automatic wren_fence_req_t full_fence();
    return make_fence(FenceSfenceVma, 1'b0, '0, 1'b0, '0, '0);
  endfunction

  function automatic int home_of(logic [63:0] va, logic [VmidWidth-1:0] vmid);
    return int'(home_hash(va[49:12], vmid, TileBits));
  endfunction

  function automatic wren_access_e data_access(int unsigned store_pct);
    return chance(store_pct) ? AccStore : AccLoad;
  endfunction

  // Issue one lookup of every kind to a page from every tile and port
  function automatic void touch_all_ports(wren_tb_space space, int index, wren_priv_e priv);
    for (int t = 0; t < NumTiles; t++) begin
      lookup(t, PortInst, make_req(space.addr_in(index), AccExec, priv, space.ctx()));
      lookup(t, PortData0, make_req(space.addr_in(index), AccLoad, priv, space.ctx()));
      lookup(t, PortData1, make_req(space.addr_in(index), AccStore, priv, space.ctx()));
    end
  endfunction

  // Random lookups over a set of spaces
  function automatic void random_lookups(wren_tb_space spaces[$], int unsigned per_port, int unsigned store_pct,
                                         int unsigned user_pct, int unsigned wild_pct, int unsigned max_gap);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int n = 0; n < per_port; n++) begin
          wren_tb_space space = spaces[$urandom % spaces.size()];
          int index = $urandom % space.page_va.size();
          wren_ctx_t ctx = space.ctx();
          logic [63:0] va = space.addr_in(index);
          wren_access_e access = (p == PortInst) ? AccExec : data_access(store_pct);
          wren_priv_e priv = chance(user_pct) ? PrivU : PrivS;
          ctx.sum = chance(50);
          ctx.mxr = chance(30);
          ctx.adue = chance(90);

          // Mix in unmapped and non-canonical addresses
          // The unmapped ones lie between the Sv39 and the Sv48 ranges that place() gives out, because a
          // global page of another space at the same address may legally answer them, which the model does
          // not predict.
          if (chance(wild_pct)) begin
            va = chance(80) ? (UnmappedBase + (64'($urandom) << 3)) : (64'h0080_0000_0000_0000 | va);
          end
          lookup(t, p, make_req(va, access, priv, ctx), $urandom % (max_gap + 1));
        end
      end
    end
  endfunction

  int unsigned spaces_placed = 0;

  // Give each space its own range of addresses
  // Random spaces hold global pages, and a global page that another space maps differently at the same
  // address may legally be returned to that space, which the reference model does not predict.
  function automatic void place(wren_tb_space space);
    if (space.scheme == TbSv39) space.next_va = 64'h1000_0000 + 64'(spaces_placed) * 64'h8_0000_0000;
    else space.next_va = 64'h1000_0000 + 64'(spaces_placed + 1) * 64'h1000_0000_0000;
    spaces_placed = (spaces_placed + 1) % 7;
  endfunction

  // Build a space with pages of every allowed size
  function automatic wren_tb_space random_space(tb_scheme_e scheme, logic [AsidWidth-1:0] asid, int unsigned pages,
                                                bit allow_clear_ad);
    wren_tb_space space = new(scheme, asid);
    place(space);
    for (int i = 0; i < pages; i++) begin
      wren_size_e size;
      int unsigned draw = $urandom % 100;
      if (draw < 70) size = Size4K;
      else if (draw < 80) size = Size64K;
      else if (draw < 90) size = Size2M;
      else if (draw < 96 || scheme == TbSv39) size = Size1G;
      else size = Size512G;
      void'(space.add_next(data_ppn(size), size, random_flags(allow_clear_ad), chance(80) ? 2'd0 : 2'($urandom % 3)));
    end

    // Print the pages for a replay when asked (+show_spaces)
    if ($test$plusargs("show_spaces")) begin
      foreach (space.page_va[i]) begin
        note($sformatf("space %h page %0d: va %h size %0d ppn %h flags %h pbmt %0d", asid, i, space.page_va[i],
                       space.page_size[i], space.page_ppn[i], space.page_flags[i], space.page_pbmt[i]));
      end
    end
    return space;
  endfunction

  // Rewrite leaf entries as other cores would, with fences now and then
  task automatic churn(wren_tb_space spaces[$], int unsigned interval, int unsigned fence_pct);
    while (churn_on) begin
      wren_tb_space space = spaces[$urandom % spaces.size()];
      int index = $urandom % space.page_va.size();
      step(pick(interval / 2, interval * 3 / 2));
      if (!churn_on) break;
      if (space.page_size[index] != Size64K) begin
        longint unsigned leaf = space.leaf_of(index);
        logic [63:0] pte = mem.read(leaf);
        wren_size_e size = space.page_size[index];
        case ($urandom % 4)
          0: pte = make_pte(data_ppn(size), random_flags(1'b1) | PteV, pte[62:61]);
          1: pte = pte ^ PteA;
          2: pte = pte ^ PteD;
          default: pte = pte & ~PteV;
        endcase
        if (!pte[1] && pte[2]) pte |= PteR;
        mem.store(leaf, pte);
        if (chance(fence_pct)) begin
          int tile = $urandom % NumTiles;
          case ($urandom % 4)
            0: fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b1, space.page_va[index], 1'b0, '0, '0));
            1: fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b1, space.page_va[index], 1'b1, space.asid, '0));
            2: begin
              if (cmd_q[tile].size() == 0) cmd_q[tile].push_back(make_fence(FenceSfenceVma, 1'b1, space.page_va[index],
                                                                            1'b0, '0, '0));
            end
            default: begin
              if (cluster_in_q[tile].size() == 0) cluster_in_q[tile].push_back(full_fence());
            end
          endcase
        end
      end
    end
  endtask

  // Print a measured target beside its requirement
  string targets_missed[$];

  function automatic void target(string name, string requirement, string measured, bit met);
    $display("[%0d] TARGET %s: requirement %s, measured %s: %s", cycle, name, requirement, measured,
             met ? "PASS" : "FAIL");
    if (!met) begin
      targets_failed++;
      targets_missed.push_back($sformatf("TARGET %s: requirement %s, measured %s", name, requirement, measured));
    end
  endfunction

  // Close the run with its counts
  function automatic void finish();
    bit passed;
    note($sformatf("lookups: %0d accepted, %0d answered, %0d dropped by reset; %0d responses checked",
                   lookups_accepted, lookups_answered, lookups_dropped, model.checked));
    note($sformatf("checks: %0d passed, %0d failed; targets missed: %0d", checks_passed, checks_failed,
                   targets_failed));
    fail_summary();
    foreach (targets_missed[i]) $display("[%0d] CHECK FAIL %s", cycle, targets_missed[i]);
    passed = checks_failed == 0 && targets_failed == 0 && checks_passed > 0;
    if (checks_passed == 0) $display("[%0d] CHECK FAIL no check passed, so the test cannot pass", cycle);
    $display("TEST %s tiles %0d seed %0d: %s", test_name, NumTiles, seed, passed ? "PASS" : "FAIL");
    $display("%0d passed, %0d failed", passed ? 1 : 0, passed ? 0 : 1);
    if (passed) $finish;
    else $fatal(1, "test failed");
  endfunction

  // Print progress, and stop a test that runs too long
  always @(posedge clk_i) begin
    if (cycle % 5000 == 0 && cycle != 0) begin
      note($sformatf("progress: %0d lookups accepted, %0d answered, %0d fences done", lookups_accepted,
                     lookups_answered, fences_done));
    end
    if (watchdog_limit == 0) begin
      fail("the test runs without a watchdog");
      watchdog_limit = 400000;
    end
    if (cycle > watchdog_limit) begin
      fail($sformatf("the cycle watchdog expired with the test still running at cycle %0d", cycle), "watchdog");
      report_pending();
      finish();
    end
  end

  // Directed translation tests

  task automatic test_basic(tb_scheme_e scheme);
    wren_tb_space space = new(scheme, 16'h11);
    wren_tb_space user = new(scheme, 16'h22);
    for (int i = 0; i < 24; i++) begin
      void'(space.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
      void'(user.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0));
    end
    wait_drain();
    note("touching every page from every port, then again for hits");
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 24; i++) begin
        touch_all_ports(space, i, PrivS);
        touch_all_ports(user, i, PrivU);
      end
      wait_idle("basic lookups");
    end
  endtask

  task automatic test_page_sizes();
    wren_tb_space spaces[$];
    wren_tb_space sp39 = new(TbSv39, 16'h5);
    wren_tb_space sp48 = new(TbSv48, 16'h6);
    spaces.push_back(sp39);
    spaces.push_back(sp48);
    foreach (spaces[s]) begin
      for (int size = 0; size <= 4; size++) begin
        if (size == Size512G && spaces[s].scheme == TbSv39) continue;
        for (int n = 0; n < 3; n++) begin
          void'(spaces[s].add_next(data_ppn(wren_size_e'(size)), wren_size_e'(size), PteR | PteW | PteX | PteA | PteD,
                                   2'(n)));
        end
      end
    end
    wait_drain();
    note("several addresses in each page size, on every port");
    for (int round = 0; round < 3; round++) begin
      foreach (spaces[s]) begin
        for (int i = 0; i < spaces[s].page_va.size(); i++) touch_all_ports(spaces[s], i, PrivS);
      end
      wait_idle("page size lookups");
    end
  endtask

  task automatic test_faults();
    wren_tb_space sp = new(TbSv39, 16'h7);
    wren_tb_space sp48 = new(TbSv48, 16'h8);
    wren_ctx_t ctx;
    wren_ctx_t bare;
    longint unsigned base;
    int idx;

    // Map entries whose encodings fault
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA | PteD, 2'd0);
    ptb.put(sp.leaf_of(idx), mem.read(sp.leaf_of(idx)) & ~PteV);
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA | PteD, 2'd0);
    ptb.put(sp.leaf_of(idx), (mem.read(sp.leaf_of(idx)) & ~PteR) | PteW);
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0);
    ptb.put(sp.leaf_of(idx), mem.read(sp.leaf_of(idx)) | 64'h0040_0000_0000_0000);
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd3));
    void'(sp.add_next(data_ppn(Size2M) | 64'h1, Size2M, PteR | PteW | PteA | PteD, 2'd0));
    void'(sp.add_next(data_ppn(Size1G) | 64'h200, Size1G, PteR | PteA, 2'd0));
    void'(sp48.add_next(data_ppn(Size512G) | 64'h40000, Size512G, PteR | PteA, 2'd0));
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0);
    ptb.put(sp.leaf_of(idx), mem.read(sp.leaf_of(idx)) | PteN);
    idx = sp.add_next(data_ppn(Size2M), Size2M, PteR | PteA, 2'd0);
    ptb.put(sp.leaf_of(idx), mem.read(sp.leaf_of(idx)) | PteN);

    // A pointer at the last level, and pointers with leaf-only bits
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0);
    ptb.put(sp.leaf_of(idx), make_pte(ptb.alloc(1, 1), PteV, 2'd0));
    base = ptb.alloc(1, 1);
    ptb.set_raw(TbSv39, sp.root, 1'b0, 64'h40_0000_0000 >> 1, 2, make_pte(base, PteV | PteA, 2'd0));
    ptb.put((base << 12) + 8 * 0, make_pte(ptb.alloc(1, 1), PteV, 2'd0));
    ptb.set_raw(TbSv39, sp.root, 1'b0, 64'h30_0000_0000, 2, make_pte(ptb.alloc(1, 1), PteV | PteU, 2'd0));

    // Permissions: user and supervisor pages, execute-only, read-only
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0));
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteX | PteA, 2'd0));
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0));
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd1));
    wait_drain();

    note("every page in every mode, access and privilege");
    foreach (sp.page_va[i]) begin
      for (int variant = 0; variant < 8; variant++) begin
        ctx = sp.ctx();
        ctx.sum = variant[0];
        ctx.mxr = variant[1];
        ctx.pbmte = !variant[2];
        for (int t = 0; t < NumTiles; t++) begin
          lookup(t, PortInst, make_req(sp.page_va[i], AccExec, variant[0] ? PrivU : PrivS, ctx));
          lookup(t, PortData0, make_req(sp.page_va[i], AccLoad, variant[2] ? PrivU : PrivS, ctx));
          lookup(t, PortData1, make_req(sp.page_va[i], AccStore, variant[1] ? PrivU : PrivS, ctx));
        end
      end
    end
    foreach (sp48.page_va[i]) begin
      for (int t = 0; t < NumTiles; t++) lookup(t, PortData0, make_req(sp48.addr_in(i), AccLoad, PrivS, sp48.ctx()));
    end

    // Pointers with reserved bits and unmapped ranges
    for (int t = 0; t < NumTiles; t++) begin
      lookup(t, PortData0, make_req((64'h40_0000_0000 >> 1) + 64'h1000, AccLoad, PrivS, sp.ctx()));
      lookup(t, PortData1, make_req(64'h30_0000_3000, AccLoad, PrivS, sp.ctx()));
      lookup(t, PortData0, make_req(64'h7f_0000_0000 >> 2, AccLoad, PrivS, sp.ctx()));
    end

    // Add non-canonical addresses
    for (int t = 0; t < NumTiles; t++) begin
      lookup(t, PortData0, make_req(64'h0000_0040_0000_1000, AccLoad, PrivS, sp.ctx()));
      lookup(t, PortData1, make_req(64'hffff_ff00_0000_1000, AccStore, PrivS, sp.ctx()));
      lookup(t, PortInst, make_req(64'h0001_0000_0000_0000, AccExec, PrivS, sp48.ctx()));
      lookup(t, PortData0, make_req(64'hffff_8000_0000_0000, AccLoad, PrivS, sp48.ctx()));
    end

    // Add bare and machine-mode lookups
    bare = '0;
    for (int t = 0; t < NumTiles; t++) begin
      lookup(t, PortData0, make_req(64'h0000_1234_5678_9000, AccLoad, PrivS, bare));
      lookup(t, PortData1, make_req(64'h0100_0000_0000_0000, AccStore, PrivS, bare));
      lookup(t, PortInst, make_req(64'h0000_0000_8000_0000, AccExec, PrivM, sp.ctx()));
      lookup(t, PortData0, make_req(64'hff00_0000_8000_0000, AccLoad, PrivM, sp.ctx()));
    end
    wait_idle("fault lookups");
  endtask

  task automatic test_ad_update();
    wren_tb_space sp = new(TbSv39, 16'h9);
    wren_ctx_t no_adue;
    for (int i = 0; i < 16; i++) begin
      void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | (i[0] ? PteA : 64'h0), 2'd0));
    end
    void'(sp.add_next(data_ppn(Size2M), Size2M, PteR | PteW, 2'd0));
    wait_drain();
    no_adue = sp.ctx();
    no_adue.adue = 1'b0;

    note("A and D clear with updates disabled");
    for (int i = 0; i < 4; i++) begin
      lookup(0, PortData0, make_req(sp.addr_in(i), AccLoad, PrivS, no_adue));
      lookup(NumTiles - 1, PortData1, make_req(sp.addr_in(i), AccStore, PrivS, no_adue));
    end
    wait_idle("lookups without A/D updates");

    note("loads set A, stores set A and D");
    for (int i = 4; i < sp.page_va.size(); i++) begin
      int tile = $urandom % NumTiles;
      lookup(tile, PortData0, make_req(sp.addr_in(i), AccLoad, PrivS, sp.ctx()));
      lookup(tile, PortData1, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
      lookup((tile + 1) % NumTiles, PortData0, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
    end
    wait_idle("A/D updates");
    for (int i = 4; i < sp.page_va.size(); i++) begin
      logic [63:0] pte = mem.read(sp.leaf_of(i));
      if ((pte & (PteA | PteD)) != (PteA | PteD)) begin
        fail($sformatf("page %h stored to, but its entry %h lacks A or D", sp.page_va[i], pte));
      end else begin
        pass_check();
      end
    end
  endtask

  task automatic test_ad_exclusive();
    wren_tb_space sp = new(TbSv39, 16'ha);
    longint unsigned leaf;
    longint unsigned fails_before;
    int idx;
    for (int i = 0; i < 6; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA, 2'd0));
    wait_drain();

    note("a store needing D whose exclusive write loses to another core's store");
    for (int i = 0; i < 4; i++) begin
      leaf = sp.leaf_of(i);
      mem.interfere[leaf] = mem.read(leaf) | 64'h300;
      fails_before = 0;
      for (int t = 0; t < NumTiles; t++) fails_before += excl_fail_count[t];
      lookup(i % NumTiles, PortData0, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
      wait_idle("store with a failed exclusive write");
      begin
        longint unsigned fails_after = 0;
        logic [63:0] pte = mem.read(leaf);
        for (int t = 0; t < NumTiles; t++) fails_after += excl_fail_count[t];
        if (mem.interfere.exists(leaf)) fail($sformatf("entry %h was never read exclusively", leaf));
        else if (fails_after == fails_before) fail($sformatf("no exclusive write failed for entry %h", leaf));
        else if (pte[9:8] != 2'b11 || !pte[6] || !pte[7]) fail($sformatf("entry %h ends as %h, the other store or D is lost", leaf, pte));
        else pass_check();
      end
    end

    note("an entry in memory without an exclusive monitor");
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW, 2'd0);
    leaf = sp.leaf_of(idx);
    begin
      region_t region;
      region.base = leaf & ~64'hfff;
      region.limit = region.base + 64'h1000;
      mem.nomon_regions.push_back(region);
    end
    idx = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0);
    for (int t = 0; t < NumTiles; t++) begin
      lookup(t, PortData0, make_req(sp.addr_in(idx - 1), AccLoad, PrivS, sp.ctx()));
      lookup(t, PortData1, make_req(sp.addr_in(idx), AccStore, PrivS, sp.ctx()));
    end
    wait_idle("lookups to an entry without a monitor");
  endtask

  task automatic test_bus_errors();
    wren_tb_space sp = new(TbSv48, 16'hb);
    err_region_t region;
    int first;
    for (int i = 0; i < 4; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    sp.next_va = 64'h4000_0000;
    first = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0);
    sp.next_va = 64'h80_0000_0000;
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0));
    sp.next_va = 64'h1_0000_0000_00;
    void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0));

    // SLVERR on one leaf table, DECERR on a pointer table
    region.base = sp.leaf_of(first) & ~64'hfff;
    region.limit = region.base + 64'h1000;
    region.resp = RespSlvErr;
    mem.err_regions.push_back(region);
    region.base = ptb.slot(TbSv48, sp.root, 1'b0, sp.page_va[first + 1], 1) & ~64'hfff;
    region.limit = region.base + 64'h1000;
    region.resp = RespDecErr;
    mem.err_regions.push_back(region);
    region.base = ptb.slot(TbSv48, sp.root, 1'b0, sp.page_va[first + 2], 2) & ~64'hfff;
    region.limit = region.base + 64'h1000;
    region.resp = RespSlvErr;
    mem.err_regions.push_back(region);
    wait_drain();

    note("walks that meet SLVERR and DECERR at several levels");
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < sp.page_va.size(); i++) touch_all_ports(sp, i, PrivS);
      wait_idle("bus error lookups");
    end
  endtask

  // Random traffic

  task automatic test_random(tb_scheme_e scheme, int unsigned per_port, bit stress);
    wren_tb_space spaces[$];
    for (int s = 0; s < 3; s++) spaces.push_back(random_space(scheme, 16'h100 + 16'(s), 48, 1'b1));
    spaces.push_back(random_space(scheme == TbSv39 ? TbSv48 : TbSv39, 16'h200, 32, 1'b1));
    wait_drain();
    if (stress) begin
      note("backpressure on every port");
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          rsp_ready_pct[t][p] = 35;
          issue_pct[t][p] = 60;
        end
        fence_rsp_ready_pct[t] = 30;
        ar_ready_pct[t] = 30;
        aw_ready_pct[t] = 30;
        w_ready_pct[t] = 40;
        r_stall_pct[t] = 50;
        rd_lat_min[t] = 5;
        rd_lat_max[t] = 300;
        wr_lat_min[t] = 1;
        wr_lat_max[t] = 200;
        cl_out_ready_pct[t] = 30;
        cl_ack_delay[t] = pick(0, 50);
      end
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        rd_lat_min[t] = 20;
        rd_lat_max[t] = 120;
      end
    end
    note($sformatf("random lookups, %0d per port, with entries rewritten and fenced", per_port));
    ptb.who = "store";
    random_lookups(spaces, per_port, 30, 20, 5, 6);
    churn_on = 1'b1;
    fork
      churn(spaces, 150, 60);
    join_none
    wait_idle("random lookups");
    churn_on = 1'b0;
    step(300);
    wait_idle("fences after churn");
  endtask

  // Fences, commands and the cluster port

  // Move a page to a new frame, fence it and check every tile sees the move
  task automatic test_fences();
    wren_tb_space sp = new(TbSv39, 16'hc);
    wren_tb_space other = new(TbSv39, 16'hd);
    for (int i = 0; i < 8; i++) begin
      void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD | (i == 7 ? PteG : 64'h0), 2'd0));
      void'(other.add_next(data_ppn(Size2M), Size2M, PteR | PteW | PteA | PteD, 2'd0));
    end
    wait_drain();
    ptb.who = "store";
    for (int round = 0; round < 4; round++) begin
      int tile = round % NumTiles;
      note($sformatf("round %0d: fill, move pages, fence from tile %0d", round, tile));
      for (int i = 0; i < 8; i++) begin
        touch_all_ports(sp, i, PrivS);
        touch_all_ports(other, i, PrivS);
      end
      wait_idle("fill");
      for (int i = 0; i < 8; i++) begin
        mem.store(sp.leaf_of(i), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD | (i == 7 ? PteG : 64'h0), 2'd0));
        mem.store(other.leaf_of(i), make_pte(data_ppn(Size2M), PteV | PteR | PteW | PteA | PteD, 2'd0));
      end
      case (round)
        0: begin
          for (int i = 0; i < 8; i++) fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b1, sp.addr_in(i), 1'b0, '0, '0));
          fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, other.asid, '0));
        end
        1: begin
          fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, sp.asid, '0));
          fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b1, other.addr_in(3), 1'b1, other.asid, '0));
        end
        2: cmd_q[tile].push_back(full_fence());
        default: cluster_in_q[tile].push_back(full_fence());
      endcase
      wait_idle("fences");
      for (int i = 0; i < 8; i++) begin
        touch_all_ports(sp, i, PrivS);
        touch_all_ports(other, i, PrivS);
      end
      wait_idle("lookups after the fences");
    end

    // Both ports of the originator at once, and every tile fencing together
    note("every tile fences and commands at once");
    for (int t = 0; t < NumTiles; t++) begin
      fence_q[t].push_back(full_fence());
      cmd_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[0], 1'b0, '0, '0));
      cluster_in_q[t].push_back(full_fence());
    end
    wait_idle("concurrent fences");
    for (int t = 0; t < NumTiles; t++) begin
      if (cl_out_count[t] == 0) fail($sformatf("tile %0d never sent a global invalidate out of its cluster port", t));
      else pass_check();
    end
  endtask

  // Resets

  // Reset one tile while every tile is busy
  task automatic test_tile_reset(int tile);
    wren_tb_space spaces[$];
    spaces.push_back(random_space(TbSv39, 16'h31, 64, 1'b1));
    spaces.push_back(random_space(TbSv48, 16'h32, 32, 1'b1));
    wait_drain();
    ptb.who = "store";
    random_lookups(spaces, 200, 30, 10, 2, 3);
    churn_on = 1'b1;
    fork
      churn(spaces, 200, 60);
    join_none
    step(400);
    reset_tile(tile, 7);
    step(900);
    reset_tile(tile, 1);
    wait_idle("traffic across a tile reset");
    churn_on = 1'b0;
    note("traffic again after the reset");
    random_lookups(spaces, 40, 30, 10, 2, 3);
    wait_idle("traffic after reset");
  endtask

  // Requests presented in the first cycle after a reset ends
  task automatic test_reset_first_cycle();
    wren_tb_space sp = new(TbSv39, 16'h41);
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    wait_drain();
    for (int tile = NumTiles - 1; tile >= 0; tile--) begin
      note($sformatf("tile %0d: requests waiting at every port as its reset ends", tile));
      @(negedge clk_i);
      rst_no[tile] = 1'b0;
      step(3);
      for (int i = 0; i < 3; i++) touch_all_ports(sp, i, PrivS);
      fence_q[tile].push_back(full_fence());
      cluster_in_q[tile].push_back(full_fence());
      apb_q[tile].push_back('{write: 1'b0, addr: 12'h0, wdata: '0});
      step(3);
      @(negedge clk_i);
      rst_no[tile] = 1'b1;
      tile_up_cycle[tile] = cycle + 2;
      wait_idle("requests after reset");
    end
  endtask

  // A reset of one tile in mid-traffic, then lookups on the first cycle the ports may take them

  localparam int ResetWalks = 0;
  localparam int ResetShootdown = 1;
  localparam int ResetAd = 2;

  logic [63:0] first_va [NumPorts];

  // Fail a test whose traffic never reached the state it needs
  function automatic void expect_reached(bit reached, string what, int unsigned limit);
    if (!reached) fail($sformatf("%s did not happen within %0d cycles", what, limit));
    else pass_check();
  endfunction

  // Reset a tile, then present one lookup per port at the edge where the tile leaves reset
  task automatic reset_then_lookup(int tile, int unsigned cycles, wren_tb_space sp, int page);
    @(negedge clk_i);
    rst_no[tile] = 1'b0;
    tile_in_reset[tile] = 1'b1;
    note($sformatf("tile %0d reset for %0d cycles, with %0d AXI reads, %0d exclusive accesses open", tile, cycles,
                   axi_reads_open[tile], axi_locked_open[tile]));
    for (int p = 0; p < NumPorts; p++) lookup_q[tile][p].delete();
    step(cycles);
    @(negedge clk_i);
    rst_no[tile] = 1'b1;
    tile_in_reset[tile] = 1'b0;
    tile_up_cycle[tile] = cycle + 2;

    // Queue after the first edge, so that valid rises at the second and the tile sees it at the third
    @(posedge clk_i);
    @(negedge clk_i);
    for (int p = 0; p < NumPorts; p++) begin
      lookup_item_t item;
      first_va[p] = sp.page_va[page] + 64'h8 * (p + 1);
      item.req = make_req(first_va[p], (p == PortInst) ? AccExec : ((p == PortData0) ? AccLoad : AccStore), PrivS,
                          sp.ctx());
      item.gap = 0;
      lookup_q[tile][p].push_front(item);
    end
    note($sformatf("tile %0d leaves reset at cycle %0d, a lookup waits at every port", tile, tile_up_cycle[tile]));
  endtask

  // Check that each first lookup was taken once and answered
  function automatic void check_first_lookups(int tile);
    for (int p = 0; p < NumPorts; p++) begin
      int found = 0;
      longint unsigned taken = 0;
      foreach (done_log[tile][p][i]) begin
        if (done_log[tile][p][i].req.vaddr == first_va[p] && done_log[tile][p][i].accepted >= tile_up_cycle[tile]) begin
          found++;
          taken = done_log[tile][p][i].accepted;
        end
      end
      if (found != 1) begin
        fail($sformatf("tile %0d port %s lookup presented as the tile left reset was answered %0d times", tile,
                       port_name(p), found));
      end else begin
        pass_check();
        note($sformatf("tile %0d port %s: first lookup after reset accepted %0d cycles after the tile left reset",
                       tile, port_name(p), taken - tile_up_cycle[tile]));
      end
    end
  endfunction

  task automatic test_reset_mid(int victim, int kind);
    wren_tb_space spaces[$];
    wren_tb_space sp = new(TbSv39, 16'hb1);
    int origin = (victim + 1) % NumTiles;
    int unsigned length = pick(2, 8);
    string kinds [3] = '{"walks in flight", "a shootdown", "A/D updates"};
    place(sp);
    for (int i = 0; i < 16; i++) begin
      void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    end
    if (kind == ResetAd) begin
      wren_tb_space clear = new(TbSv39, 16'hb2);
      place(clear);
      for (int i = 0; i < 64 * NumTiles; i++) void'(clear.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX, 2'd0));
      spaces.push_back(clear);
    end else begin
      spaces.push_back(random_space(TbSv39, 16'hb3, 96, 1'b1));
      spaces.push_back(random_space(TbSv48, 16'hb4, 48, 1'b1));
    end
    drive_in_reset = 1'b0;
    log_done = 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 60;
      rd_lat_max[t] = 300;
    end
    wait_drain();
    ptb.who = "store";

    note($sformatf("tile %0d reset during %s, lookups on every tile", victim, kinds[kind]));
    random_lookups(spaces, (kind == ResetAd) ? 60 : 120, (kind == ResetAd) ? 60 : 30, 0, 2, 0);
    case (kind)
      ResetWalks: begin
        step(200);
        for (int n = 0; n < 5000 && axi_reads_open[victim] == 0; n++) step(1);
        expect_reached(axi_reads_open[victim] != 0, $sformatf("a walk read on tile %0d", victim), 5000);
      end
      ResetShootdown: begin
        longint unsigned start = cycle;
        step(300);

        // Move pages, then invalidate them from another tile and from the fabric
        for (int i = 0; i < 8; i++) begin
          mem.store(sp.leaf_of(i), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
        end
        cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, sp.asid, '0));
        if (NumTiles > 2) cluster_in_q[(victim + 2) % NumTiles].push_back(full_fence());
        for (int n = 0; n < 20000 && cmd_issue_cycle[origin] <= start; n++) step(1);
        expect_reached(cmd_issue_cycle[origin] > start, $sformatf("a global invalidate from tile %0d", origin), 20000);
        step(pick(2, 12));
      end
      default: begin
        step(100);
        for (int n = 0; n < 5000 && axi_locked_open[victim] == 0; n++) step(1);
        expect_reached(axi_locked_open[victim] != 0, $sformatf("an A/D update on tile %0d", victim), 5000);
      end
    endcase
    reset_then_lookup(victim, length, sp, 12);
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 20;
      rd_lat_max[t] = 80;
    end
    wait_idle("traffic across the reset");
    check_first_lookups(victim);

    note("lookups on every tile after the reset");
    for (int i = 0; i < 16; i++) touch_all_ports(sp, i, PrivS);
    random_lookups(spaces, 20, 30, 0, 2, 2);
    wait_idle("traffic after the reset");
  endtask

  // Shootdown failures at the cluster level

  localparam logic [11:0] RegSdnCtrl = 12'h044;
  localparam logic [11:0] RegSdnFatalStatus = 12'h150;
  localparam logic [11:0] RegSdnFatalInfo = 12'h154;
  localparam int unsigned ShortTimeout = 64;
  localparam int unsigned ShortRetries = 2;
  // A slot that hears nothing gives up only after its silence periods and the hold allowance
  localparam int unsigned FailLimit = 40000 + Cfg.sdn_hold_limit + 34 * NumTiles + 72;

  // Shorten the shootdown timeout on every tile
  task automatic short_sdn_timeout();
    logic [31:0] data;
    bit err;
    for (int t = 0; t < NumTiles; t++) begin
      apb_access(t, 1'b1, RegSdnCtrl, (32'(ShortRetries) << 16) | 32'(ShortTimeout), data, err);
    end
  endtask

  // Return the shootdown timeout to its reset value, which a slice scan needs
  task automatic reset_sdn_timeout();
    logic [31:0] data;
    bit err;
    for (int t = 0; t < NumTiles; t++) begin
      apb_access(t, 1'b1, RegSdnCtrl, (32'(Cfg.sdn_retries) << 16) | 32'(Cfg.sdn_timeout), data, err);
      expect_reg(t, RegSdnCtrl, (32'(Cfg.sdn_retries) << 16) | 32'(Cfg.sdn_timeout), 1'b0, "SDN_CTRL");
    end
  endtask

  // Wait for a fence or command to complete, failing the test if it never does
  task automatic wait_complete(string what, int tile, bit command, int unsigned limit, output bit done);
    longint unsigned start = cycle;
    done = 1'b0;
    while (cycle - start < limit) begin
      if (command ? (cmd_q[tile].size() == 0 && !cmd_busy[tile]) : (fence_q[tile].size() == 0 && !fence_busy[tile])) begin
        done = 1'b1;
        break;
      end
      step(1);
    end
    if (!done) begin
      fail($sformatf("%s on tile %0d has not completed after %0d cycles", what, tile, limit), "shootdown hang");
      report_pending();
    end else begin
      note($sformatf("%s on tile %0d completed with %s status after %0d cycles", what, tile,
                     status_name(command ? cmd_status[tile] : fence_status[tile]), cycle - start));
    end
  endtask

  function automatic string status_name(wren_status_e status);
    return (status == StatusFailed) ? "failed" : "OK";
  endfunction

  task automatic expect_status(string what, int tile, wren_status_e seen, wren_status_e want);
    if (seen != want) begin
      fail($sformatf("%s on tile %0d completed with %s status, expected %s", what, tile, status_name(seen),
                     status_name(want)));
    end else begin
      pass_check();
    end
  endtask

  // Check a tile's fatal shootdown record, and the missing tiles it names when given
  task automatic expect_sdn_record(int tile, int missing);
    logic [31:0] status;
    logic [31:0] info;
    bit err;
    apb_access(tile, 1'b0, RegSdnFatalStatus, '0, status, err);
    apb_access(tile, 1'b0, RegSdnFatalInfo, '0, info, err);
    if (!status[0] || status[2:1] != 2'd3) begin
      fail($sformatf("tile %0d SDN_FATAL record is %h, expected a valid fatal record", tile, status));
    end else if (missing >= 0 && info[NumTiles-1:0] != (NumTiles)'(1 << missing)) begin
      fail($sformatf("tile %0d SDN_FATAL record names tiles %b (information %h), expected tile %0d", tile,
                     info[NumTiles-1:0], info, missing));
    end else begin
      pass_check();
      note($sformatf("tile %0d SDN_FATAL record %h, information %h", tile, status, info));
    end
    apb_access(tile, 1'b1, RegSdnFatalStatus, 32'h1, status, err);
  endtask

  // Move every page of a space, fence it from every tile and check every tile's lookups
  task automatic move_and_check(wren_tb_space sp, string what);
    ptb.who = "store";
    foreach (sp.page_va[i]) begin
      mem.store(sp.leaf_of(i), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
    end
    for (int t = 0; t < NumTiles; t++) fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, sp.asid, '0));
    cmd_q[0].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, sp.asid, '0));
    wait_idle($sformatf("fences %s", what));
    foreach (sp.page_va[i]) touch_all_ports(sp, i, PrivS);
    wait_idle($sformatf("lookups %s", what));
  endtask

  // A tile whose acknowledgements never reach the sequencer
  task automatic test_sdn_silent_tile();
    wren_tb_space sp = new(TbSv39, 16'hc1);
    int silent = NumTiles - 1;
    bit done;
    for (int i = 0; i < 16; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    wait_drain();
    short_sdn_timeout();
    for (int i = 0; i < 16; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("fill");

    note($sformatf("acknowledgements of tile %0d dropped, fence from tile 0 and inbound invalidate", silent));
    inv_drop[silent][InvAck] = 1'b1;
    allow_failed_status = 1'b1;
    cl_in_expect[0] = InStatusFailed;
    fence_q[0].push_back(full_fence());
    wait_complete("fence", 0, 1'b0, FailLimit, done);
    if (done) expect_status("fence", 0, fence_status[0], StatusFailed);
    cluster_in_q[0].push_back(full_fence());
    wait_idle("inbound invalidate with a silent tile");
    if (cl_in_failed_count[0] == 0) fail("inbound invalidate with a silent tile was not acknowledged as failed");
    step((ShortRetries + 2) * ShortTimeout * 2);
    expect_sdn_record(0, silent);

    note($sformatf("tile %0d acknowledges again", silent));
    inv_drop[silent][InvAck] = 1'b0;
    reset_sdn_timeout();
    allow_failed_status = 1'b0;
    cl_in_expect[0] = InStatusOk;
    move_and_check(sp, "after the silent tile recovered");
    begin
      logic [31:0] status;
      logic [31:0] info;
      bit err;
      apb_access(0, 1'b0, RegSdnFatalStatus, '0, status, err);
      apb_access(0, 1'b0, RegSdnFatalInfo, '0, info, err);
      if (status[0]) begin
        fail($sformatf("tile 0 raised SDN_FATAL again after tile %0d acknowledged again: record %h, information %h",
                       silent, status, info));
      end else begin
        pass_check();
      end
    end
  endtask

  // Requests that never reach the sequencer
  task automatic test_sdn_no_sequencer();
    wren_tb_space sp = new(TbSv39, 16'hc2);
    int origin = 1 % NumTiles;
    bit done;
    for (int i = 0; i < 16; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    wait_drain();
    short_sdn_timeout();

    // Fence once, so that a broadcast carries the shorter timing to every tile's slots
    note($sformatf("SDN_CTRL set to timeout %0d and %0d retries, a fence from tile 0 carries them to every tile",
                   ShortTimeout, ShortRetries));
    fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[0], 1'b1, sp.asid, '0));
    wait_complete("fence after the SDN_CTRL write", 0, 1'b0, FailLimit, done);
    if (done) expect_status("fence after the SDN_CTRL write", 0, fence_status[0], StatusOk);
    for (int i = 0; i < 16; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("fill");

    note($sformatf("requests to tile 0 dropped, fence and command from tile %0d", origin));
    for (int t = 1; t < NumTiles; t++) inv_drop[t][InvRequest] = 1'b1;
    allow_failed_status = 1'b1;
    fence_q[origin].push_back(full_fence());
    wait_complete("fence", origin, 1'b0, FailLimit, done);
    if (done) begin
      expect_status("fence", origin, fence_status[origin], StatusFailed);
      expect_sdn_record(origin, -1);
    end
    cmd_q[origin].push_back(full_fence());
    wait_complete("command", origin, 1'b1, FailLimit, done);
    if (done) begin
      expect_status("command", origin, cmd_status[origin], StatusFailed);
      expect_sdn_record(origin, -1);
    end
    note($sformatf("%0d requests dropped", inv_dropped[0]));

    note("tile 0 reachable again");
    for (int t = 1; t < NumTiles; t++) inv_drop[t][InvRequest] = 1'b0;
    reset_sdn_timeout();
    wait_idle("traffic once tile 0 is reachable");
    allow_failed_status = 1'b0;
    move_and_check(sp, "after the sequencer became reachable");
  endtask

  // A tile that does not answer the epoch query after a sequencer reset, then recovers
  task automatic test_sdn_query_silent();
    wren_tb_space sp = new(TbSv39, 16'hc3);
    wren_tb_space spaces[$];
    int silent = NumTiles - 1;
    for (int i = 0; i < 32; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    spaces.push_back(sp);
    wait_drain();

    note("advancing the epoch with many fences");
    for (int n = 0; n < 40; n++) fence_q[n % NumTiles].push_back(full_fence());
    random_lookups(spaces, 20, 30, 0, 0, 4);
    wait_idle("epoch advance");
    foreach (sp.page_va[i]) touch_all_ports(sp, i, PrivS);
    wait_idle("fill");

    note($sformatf("tile 0 reset with the query replies of tile %0d dropped", silent));
    inv_drop[silent][InvQuery] = 1'b1;
    random_lookups(spaces, 30, 30, 0, 0, 4);
    reset_tile(0, 5);
    for (int n = 0; n < 60000 && recovery_flush_cycle < tile_up_cycle[0]; n++) step(1);
    expect_reached(recovery_flush_cycle >= tile_up_cycle[0], "the recovery flush", 60000);
    inv_drop[silent][InvQuery] = 1'b0;
    if (inv_dropped[0] == 0) fail($sformatf("no query reply of tile %0d was dropped", silent));
    else note($sformatf("recovery flush with epoch %0d after %0d dropped replies", recovery_flush_epoch, inv_dropped[0]));
    wait_idle("traffic across the sequencer reset");

    note($sformatf("tile %0d refills, then pages move and are fenced", silent));
    foreach (sp.page_va[i]) touch_all_ports(sp, i, PrivS);
    wait_idle("refill");
    move_and_check(sp, "after the recovery");
    move_and_check(sp, "a second time");
  endtask

  // The fabric acknowledges a global invalidate as failed
  task automatic test_sdn_fabric_fail();
    wren_tb_space sp = new(TbSv39, 16'hc4);
    int origin = 1 % NumTiles;
    bit done;
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    wait_drain();
    for (int i = 0; i < 8; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("fill");

    note($sformatf("command from tile %0d whose fabric acknowledgement fails", origin));
    allow_failed_status = 1'b1;
    cl_ack_fail_count[origin] = 1;
    cl_ack_delay[origin] = 40;
    cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[2], 1'b0, '0, '0));
    wait_complete("command", origin, 1'b1, FailLimit, done);
    if (done) expect_status("command", origin, cmd_status[origin], StatusFailed);

    note("the next command is acknowledged normally");
    allow_failed_status = 1'b0;
    cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[3], 1'b0, '0, '0));
    wait_complete("command", origin, 1'b1, FailLimit, done);
    if (done) expect_status("command", origin, cmd_status[origin], StatusOk);
    move_and_check(sp, "after the failed acknowledgement");
  endtask

  // Measured targets

  // Find a mapped 4 KiB page of a space whose home is a given tile
  function automatic int page_homed(wren_tb_space sp, int home, int from);
    for (int i = from; i < sp.page_va.size(); i++) begin
      if (home_of(sp.page_va[i], '0) == home) return i;
    end
    return -1;
  endfunction

  task automatic measure(int tile, wren_lookup_req_t req, output longint unsigned latency);
    log_done = 1'b1;
    done_log[tile][PortData0].delete();
    lookup(tile, PortData0, req);
    wait_idle("measured lookup");
    step(20);
    if (done_log[tile][PortData0].size() != 1) begin
      latency = 64'hffff;
      fail("measured lookup was not logged");
    end else begin
      latency = done_log[tile][PortData0][0].answered - done_log[tile][PortData0][0].accepted;
    end
    log_done = 1'b0;
  endtask

  task automatic test_latency();
    wren_tb_space sp = new(TbSv39, 16'h51);
    longint unsigned worst_local = 0;
    longint unsigned worst_remote = 0;
    longint unsigned worst_hit = 0;
    int next_page = 0;
    for (int i = 0; i < 64 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    wait_drain();
    for (int s = 0; s < NumTiles; s++) begin
      longint unsigned latency;
      int local_page = page_homed(sp, s, next_page);
      int remote_page = page_homed(sp, (s + 1) % NumTiles, local_page + 1);
      next_page = (local_page > remote_page ? local_page : remote_page) + 1;

      // Fill the home slice from another tile, then miss in this tile's L1
      lookup((s + 1) % NumTiles, PortData0, make_req(sp.page_va[local_page], AccLoad, PrivS, sp.ctx()));
      lookup((s + 1) % NumTiles, PortData1, make_req(sp.page_va[remote_page], AccLoad, PrivS, sp.ctx()));
      wait_idle("home slice fills");
      step(50);
      measure(s, make_req(sp.page_va[local_page], AccLoad, PrivS, sp.ctx()), latency);
      note($sformatf("tile %0d: L1 miss, local home slice hit, %0d cycles", s, latency));
      if (latency > worst_local) worst_local = latency;
      measure(s, make_req(sp.page_va[local_page] + 8, AccLoad, PrivS, sp.ctx()), latency);
      note($sformatf("tile %0d: L1 hit, %0d cycles", s, latency));
      if (latency > worst_hit) worst_hit = latency;
      if (NumTiles > 1) begin
        step(50);
        measure(s, make_req(sp.page_va[remote_page], AccLoad, PrivS, sp.ctx()), latency);
        note($sformatf("tile %0d: L1 miss, remote home slice hit on tile %0d, %0d cycles", s, (s + 1) % NumTiles,
                       latency));
        if (latency > worst_remote) worst_remote = latency;
      end
    end
    target("L1 hit latency", "answer in the cycle after acceptance (1)", $sformatf("%0d", worst_hit), worst_hit == 1);
    target("L1 miss to fill, local home slice", "at most 8 cycles", $sformatf("%0d", worst_local), worst_local <= 8);
    target("L1 miss to fill, remote home slice", $sformatf("at most 8 + 2 x %0d links = %0d cycles", NumTiles,
                                                              8 + 2 * NumTiles),
           $sformatf("%0d", worst_remote), worst_remote <= 8 + 2 * NumTiles);
  endtask

  task automatic test_walk_rate();
    wren_tb_space sp = new(TbSv39, 16'h61);
    int unsigned pages = 16384;
    longint unsigned table_lo;
    longint unsigned start_reads [MaxTiles];
    longint unsigned window = 4000;
    bit met = 1'b1;
    real worst = 0.0;

    note("mapping 64 MiB of 4 KiB pages with A and D set");
    for (int i = 0; i < pages; i++) void'(sp.add(64'h4000_0000 + 64'(i) * 64'h1000, 64'h200000 + 64'(i), Size4K,
                                                  PteR | PteW | PteA | PteD, 2'd0));
    table_lo = sp.leaf_of(0) & ~64'hfff;
    count_lo = table_lo;
    count_hi = (sp.leaf_of(pages - 1) & ~64'hfff) + 64'h1000;
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 40;
      rd_lat_max[t] = 40;
    end
    wait_drain();

    note("warming every slice's walk cache");
    for (int region = 0; region < pages / 512; region++) begin
      for (int h = 0; h < NumTiles; h++) begin
        for (int i = region * 512; i < region * 512 + 512; i++) begin
          if (home_of(sp.page_va[i], '0) == h) begin
            lookup(h, PortData0, make_req(sp.page_va[i], AccLoad, PrivS, sp.ctx()));
            break;
          end
        end
      end
    end
    wait_idle("walk cache warm-up");

    note("random 4 KiB loads from every data port");
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = PortData0; p <= PortData1; p++) begin
        for (int n = 0; n < 1200; n++) begin
          lookup(t, p, make_req(sp.page_va[$urandom % pages], AccLoad, PrivS, sp.ctx()));
        end
      end
    end
    step(500);
    for (int t = 0; t < NumTiles; t++) start_reads[t] = range_reads[t];
    step(int'(window));
    for (int t = 0; t < NumTiles; t++) begin
      longint unsigned walks = range_reads[t] - start_reads[t];
      real per_walk = (walks == 0) ? 1.0e9 : real'(window) / real'(walks);
      note($sformatf("slice %0d: %0d leaf reads in %0d cycles, %.1f cycles a walk", t, walks, window, per_walk));
      if (per_walk > worst) worst = per_walk;
      if (per_walk > 16.0) met = 1'b0;
    end
    target("walk rate", "at least one single-stage walk per 16 cycles per slice",
           $sformatf("worst slice %.1f cycles a walk", worst), met);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) lookup_q[t][p].delete();
    end
    wait_idle("walk rate drain");
  endtask

  task automatic test_shootdown_time();
    wren_tb_space sp = new(TbSv39, 16'h71);
    wren_tb_space busy = new(TbSv39, 16'h72);
    wren_tb_space spaces[$];
    int origin = 1 % NumTiles;
    longint unsigned idle_time;
    longint unsigned busy_time;
    for (int i = 0; i < 64; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    for (int i = 0; i < 4096; i++) void'(busy.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    spaces.push_back(busy);
    wait_drain();

    note("idle global single-page invalidate");
    cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[3], 1'b1, sp.asid, '0));
    wait_idle("idle invalidate");
    idle_time = cmd_done_cycle[origin] - cmd_issue_cycle[origin];

    note("global single-page invalidate under full lookup and walk traffic");
    random_lookups(spaces, 400, 30, 0, 0, 0);
    step(600);
    cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[5], 1'b1, sp.asid, '0));
    while (cmd_q[origin].size() > 0 || cmd_busy[origin]) step(1);
    busy_time = cmd_done_cycle[origin] - cmd_issue_cycle[origin];
    wait_idle("busy invalidate");
    target("shootdown time, idle", "global single-page invalidate within 80 cycles", $sformatf("%0d", idle_time),
           idle_time <= 80);
    target("shootdown time, busy", "within 400 cycles under full traffic", $sformatf("%0d", busy_time),
           busy_time <= 400);
  endtask

  // Design review findings

  // Lookups of one page race a global invalidate of it
  task automatic test_dr_clean_race(bit slow_walks);
    wren_tb_space sp = new(TbSv39, 16'h81);
    for (int i = 0; i < 16; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    if (slow_walks) begin
      for (int t = 0; t < NumTiles; t++) begin
        rd_lat_min[t] = 150;
        rd_lat_max[t] = 300;
      end
    end
    wait_drain();
    ptb.who = "store";
    for (int round = 0; round < (slow_walks ? 8 : 16); round++) begin
      int origin = $urandom % NumTiles;
      note($sformatf("round %0d: page %h moved and invalidated from tile %0d under lookups", round,
                     sp.page_va[round], origin));
      for (int n = 0; n < (slow_walks ? 12 : 30); n++) begin
        for (int t = 0; t < NumTiles; t++) begin
          lookup(t, PortData0, make_req(sp.addr_in(round), AccLoad, PrivS, sp.ctx()), 1);
          lookup(t, PortData1, make_req(sp.addr_in(round), AccLoad, PrivS, sp.ctx()), 2);
        end
      end
      step(slow_walks ? 60 : 30 + $urandom % 20);
      mem.store(sp.leaf_of(round), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteA | PteD, 2'd0));
      cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[round], 1'b0, '0, '0));
      wait_idle("invalidate race");
      for (int t = 0; t < NumTiles; t++) lookup(t, PortData0, make_req(sp.addr_in(round), AccLoad, PrivS, sp.ctx()));
      wait_idle("lookups after the invalidate");
    end
  endtask

  // Stores after loads must set D, and a load merged behind a faulting store still translates
  task automatic test_dr_store_dirty();
    wren_tb_space sp = new(TbSv39, 16'h82);
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA, 2'd0));
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0));
    wait_drain();
    note("load then store on each writable page with D clear");
    for (int i = 0; i < 8; i++) lookup(i % NumTiles, PortData0, make_req(sp.addr_in(i), AccLoad, PrivS, sp.ctx()));
    wait_idle("loads");
    for (int i = 0; i < 8; i++) begin
      lookup(i % NumTiles, PortData1, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
      lookup((i + 1) % NumTiles, PortData0, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
    end
    wait_idle("stores");
    for (int i = 0; i < 8; i++) begin
      if (!mem.read(sp.leaf_of(i))[7]) fail($sformatf("page %h stored to but D is clear", sp.page_va[i]));
      else pass_check();
    end
    note("a store and a load to a read-only page at once");
    for (int i = 8; i < 16; i++) begin
      for (int t = 0; t < NumTiles; t++) begin
        lookup(t, PortData0, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
        lookup(t, PortData1, make_req(sp.addr_in(i), AccLoad, PrivS, sp.ctx()));
      end
    end
    wait_idle("copy-on-write lookups");
  endtask

  // An inbound invalidate completes while the outbound one waits for the fabric
  task automatic test_dr_crossing();
    wren_tb_space sp = new(TbSv39, 16'h83);
    for (int i = 0; i < 4; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteA, 2'd0));
    wait_drain();
    for (int t = 0; t < NumTiles; t++) cl_ack_delay[t] = 3000;
    note("global invalidates held by a slow fabric, inbound ones crossing them");
    for (int t = 0; t < NumTiles; t++) cmd_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[0], 1'b0, '0, '0));
    step(300);
    for (int t = 0; t < NumTiles; t++) cluster_in_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[1], 1'b0, '0, '0));
    step(1500);
    for (int t = 0; t < NumTiles; t++) begin
      if (cl_in_busy[t] || cluster_in_q[t].size() > 0) begin
        fail($sformatf("tile %0d inbound invalidate not completed while its outbound one waits", t));
      end else begin
        pass_check();
      end
    end
    wait_idle("crossing invalidates");
  endtask

  // Misses from every port to one home slice with slow memory
  task automatic test_dr_mtq_full();
    wren_tb_space sp = new(TbSv39, 16'h84);
    int homed[$];
    for (int i = 0; i < 64 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    foreach (sp.page_va[i]) if (home_of(sp.page_va[i], '0) == 0) homed.push_back(i);
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 200;
      rd_lat_max[t] = 400;
    end
    wait_drain();
    note($sformatf("%0d pages homed on tile 0, missed from every port at once", homed.size()));
    for (int n = 0; n < 3; n++) begin
      foreach (homed[i]) begin
        lookup(i % NumTiles, 1 + (i / NumTiles) % 2, make_req(sp.addr_in(homed[i]), AccLoad, PrivS, sp.ctx()));
        lookup((i + 1) % NumTiles, PortInst, make_req(sp.addr_in(homed[i]), AccExec, PrivS, sp.ctx()));
      end
    end
    wait_idle("misses to one slice");
  endtask

  // A fence right after a tile reset must still invalidate
  task automatic test_dr_fence_after_reset();
    wren_tb_space sp = new(TbSv39, 16'h85);
    int page;
    for (int i = 0; i < 32; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    wait_drain();
    for (int t = 0; t < NumTiles; t++) begin
      int victim = (t + 1) % NumTiles;
      page = page_homed(sp, t, t);
      if (page < 0) continue;
      note($sformatf("page homed on tile %0d cached, tile %0d reset, page moved and fenced from tile %0d", t, victim,
                     victim));
      lookup(t, PortData0, make_req(sp.page_va[page], AccLoad, PrivS, sp.ctx()));
      wait_idle("fill");
      reset_tile(victim, 5);
      ptb.who = "store";
      mem.store(sp.leaf_of(page), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteA | PteD, 2'd0));
      fence_q[victim].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[page], 1'b0, '0, '0));
      wait_idle("first fence after reset");
      lookup(victim, PortData0, make_req(sp.page_va[page], AccLoad, PrivS, sp.ctx()));
      wait_idle("lookup after the fence");
    end
  endtask

  // Epochs advanced by many fences, then a tile reset and a sequencer reset
  task automatic test_dr_epoch_reset();
    wren_tb_space spaces[$];
    spaces.push_back(random_space(TbSv39, 16'h86, 32, 1'b0));
    wait_drain();
    note("advancing the epoch with many fences");
    for (int n = 0; n < 40; n++) fence_q[n % NumTiles].push_back(full_fence());
    random_lookups(spaces, 20, 30, 0, 0, 4);
    wait_idle("epoch advance");
    reset_tile(NumTiles - 1, 4);
    random_lookups(spaces, 20, 30, 0, 0, 4);
    fence_q[NumTiles - 1].push_back(full_fence());
    wait_idle("traffic after a tile reset");
    note("sequencer reset");
    reset_tile(0, 4);
    random_lookups(spaces, 20, 30, 0, 0, 4);
    for (int t = 0; t < NumTiles; t++) fence_q[t].push_back(full_fence());
    wait_idle("traffic after a sequencer reset");
  endtask

  // Ring traffic across a reset of a sending tile
  task automatic test_dr_credit_reset();
    wren_tb_space spaces[$];
    spaces.push_back(random_space(TbSv39, 16'h87, 128, 1'b0));
    wait_drain();
    random_lookups(spaces, 150, 20, 0, 0, 0);
    step(300);
    reset_tile(1 % NumTiles, 3);
    step(200);
    reset_tile(1 % NumTiles, 1);
    step(200);
    reset_tile(0, 2);
    wait_idle("ring traffic across resets");
    random_lookups(spaces, 30, 20, 0, 0, 0);
    wait_idle("ring traffic after resets");
  endtask

  // Old walk reads still in memory when a tile resets must not fill
  task automatic test_dr_stale_read();
    wren_tb_space sp = new(TbSv39, 16'h88);
    int victim = 1 % NumTiles;
    for (int i = 0; i < 64; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    wait_drain();
    for (int t = 0; t < NumTiles; t++) begin
      rd_sample_early[t] = 1'b1;
      rd_lat_min[t] = 900;
      rd_lat_max[t] = 1000;
    end
    note("walks in flight on a tile that is then reset");
    for (int i = 0; i < 64; i++) begin
      if (home_of(sp.page_va[i], '0) == victim) lookup(victim, PortData0, make_req(sp.page_va[i], AccLoad, PrivS, sp.ctx()));
    end
    step(200);
    reset_tile(victim, 3);
    ptb.who = "store";
    for (int i = 0; i < 64; i++) begin
      mem.store(sp.leaf_of(i), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteA | PteD, 2'd0));
    end
    cmd_q[0].push_back(full_fence());
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 20;
      rd_lat_max[t] = 40;
    end
    wait_idle("fence after the reset");
    for (int i = 0; i < 64; i++) lookup(victim, PortData1, make_req(sp.page_va[i], AccLoad, PrivS, sp.ctx()));
    wait_idle("lookups after the drain");
  endtask

  // Nested translation

  task automatic test_nested(tb_scheme_e vs_scheme, tb_scheme_e g_scheme);
    longint unsigned g_root = ptb.new_root(g_scheme);
    longint unsigned vs_root;
    wren_ctx_t ctx = '0;
    logic [63:0] gva [$];
    logic [63:0] gpage;
    ptb.set_guest(g_scheme, g_root);
    vs_root = ptb.new_guest_root();

    // Guest pages mapped by both stages, some with faults at either stage
    for (int i = 0; i < 12; i++) begin
      logic [63:0] va = 64'h2000_0000 + 64'(i) * 64'h1000;
      gpage = 64'h80000 + 64'(i);
      ptb.map(vs_scheme, vs_root, 1'b1, va, gpage, Size4K,
              (i == 3) ? (PteR | PteA) : ((i == 9) ? (PteR | PteW) : (PteR | PteW | PteX | PteA | PteD)), 2'd0);
      if (i != 5) begin
        ptb.map(g_scheme, g_root, 1'b0, gpage << 12, data_ppn(Size4K), Size4K,
                (i == 7) ? (PteR | PteA | PteD) : (PteR | PteW | PteX | PteU | PteA | PteD), 2'd0);
      end
      gva.push_back(va);
    end
    ptb.map(vs_scheme, vs_root, 1'b1, 64'h4000_0000, 64'h200, Size2M, PteR | PteW | PteA | PteD, 2'd1);
    ptb.map(g_scheme, g_root, 1'b0, 64'h200 << 12, data_ppn(Size4K), Size4K, PteR | PteW | PteU | PteA | PteD, 2'd0);
    gva.push_back(64'h4000_0000);
    gva.push_back(64'h4000_0000 + 64'h1000);
    ptb.map(vs_scheme, vs_root, 1'b1, 64'h8000_0000, 64'h400, Size2M, PteR | PteW | PteA | PteD, 2'd0);
    ptb.map(g_scheme, g_root, 1'b0, 64'h400 << 12, data_ppn(Size2M), Size2M, PteR | PteW | PteU | PteA | PteD, 2'd2);
    gva.push_back(64'h8000_0000 + 64'h3000);
    ptb.map(vs_scheme, vs_root, 1'b1, 64'hc000_0000, 64'h4000_0000, Size4K, PteR | PteA, 2'd0);
    gva.push_back(64'hc000_0000);

    ctx.vsatp_mode = mode_field(vs_scheme);
    ctx.vsatp_asid = 16'h9;
    ctx.vsatp_ppn = PpnWidth'(vs_root);
    ctx.hgatp_mode = mode_field(g_scheme);
    ctx.hgatp_vmid = 14'h5;
    ctx.hgatp_ppn = PpnWidth'(g_root);
    ctx.adue = 1'b1;
    ctx.vs_adue = 1'b1;
    ctx.pbmte = 1'b1;
    ctx.vs_pbmte = 1'b1;
    wait_drain();

    note("two-stage lookups, guest page faults with their addresses");
    for (int round = 0; round < 2; round++) begin
      foreach (gva[i]) begin
        for (int t = 0; t < NumTiles; t++) begin
          wren_lookup_req_t req = make_req(gva[i] + 64'h10, AccLoad, PrivS, ctx);
          req.virt = 1'b1;
          lookup(t, PortData0, req);
          req.access = AccStore;
          lookup(t, PortData1, req);
          req.access = AccHlvx;
          lookup(t, PortData0, req);
          req.access = AccExec;
          req.priv = PrivU;
          lookup(t, PortInst, req);
        end
      end
      wait_idle("nested lookups");
    end

    note("G stage only, and an address past the guest width");
    ctx.vsatp_mode = SatpModeBare;
    for (int t = 0; t < NumTiles; t++) begin
      wren_lookup_req_t req = make_req(64'h80000 << 12, AccLoad, PrivS, ctx);
      req.virt = 1'b1;
      lookup(t, PortData0, req);
      req.vaddr = 64'h1 << 45;
      lookup(t, PortData1, req);
    end
    wait_idle("G-stage lookups");
  endtask

  // Register access through the APB model
  task automatic apb_access(int tile, bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                            output bit slverr);
    apb_op_t op;
    op.write = write;
    op.addr = addr;
    op.wdata = wdata;
    apb_q[tile].push_back(op);
    while (apb_results[tile].size() == 0) step(1);
    begin
      apb_result_t result = apb_results[tile].pop_front();
      rdata = result.rdata;
      slverr = result.slverr;
    end
  endtask

  task automatic expect_reg(int tile, logic [11:0] addr, logic [31:0] want, bit want_err, string name);
    logic [31:0] data;
    bit err;
    apb_access(tile, 1'b0, addr, '0, data, err);
    if (data !== want || err !== want_err) begin
      fail($sformatf("tile %0d register %s (%h): read %h error %0d, expected %h error %0d", tile, name, addr, data,
                     err, want, want_err));
    end else begin
      pass_check();
    end
  endtask

  task automatic read_counter(int tile, int index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    bit err;
    apb_access(tile, 1'b0, 12'(12'h200 + 8 * index), '0, low, err);
    apb_access(tile, 1'b0, 12'(12'h204 + 8 * index), '0, high, err);
    value = {high, low};
  endtask

  // Any tile's record of one error source
  task automatic record_seen(int source, output bit seen, output logic [31:0] status);
    seen = 1'b0;
    status = '0;
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] data;
      bit err;
      apb_access(t, 1'b0, 12'(12'h100 + 8 * source), '0, data, err);
      if (data[0]) begin
        seen = 1'b1;
        status = data;
      end
    end
  endtask

  // Identification, configuration, control and counters
  task automatic test_registers();
    wren_tb_space sp = new(TbSv39, 16'h91);
    longint unsigned count;
    logic [31:0] data;
    bit err;
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    note("identification and reset values on every tile");
    for (int t = 0; t < NumTiles; t++) begin
      expect_reg(t, 12'h000, 32'h5752_0100, 1'b0, "ID");
      expect_reg(t, 12'h004, (32'(Cfg.mtq_entries) << 24) | (32'(Cfg.l1d_entries) << 16) | (32'(Cfg.l1i_entries) << 8) |
                 (32'(Cfg.num_tiles) << 4) | 32'(t), 1'b0, "CONFIG0");
      expect_reg(t, 12'h008, (32'(Cfg.walkers) << 24) | (32'(Cfg.l2_ways) << 16) | 32'(Cfg.l2_sets), 1'b0, "CONFIG1");
      expect_reg(t, 12'h00c, (32'(Cfg.l1d_miss_entries) << 24) | (32'(Cfg.l1i_miss_entries) << 16) |
                 (32'(Cfg.pwc_g_entries) << 8) | 32'(Cfg.pwc_s_entries), 1'b0, "CONFIG2");
      expect_reg(t, 12'h040, (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout), 1'b0, "MISS_CTRL");
      expect_reg(t, 12'h044, (32'(Cfg.sdn_retries) << 16) | 32'(Cfg.sdn_timeout), 1'b0, "SDN_CTRL");
      expect_reg(t, 12'h048, 32'(Cfg.walk_restart_limit), 1'b0, "WALK_CTRL");
      expect_reg(t, 12'h04c, 32'h3, 1'b0, "ENABLE");
      expect_reg(t, 12'h050, 32'(Cfg.fabric_timeout), 1'b0, "FABRIC_CTRL");
      expect_reg(t, 12'h080, 32'h0, 1'b0, "RAS_STATUS");
      expect_reg(t, 12'h010, 32'h0, 1'b1, "unmapped offset");
      expect_reg(t, 12'h002, 32'h0, 1'b1, "unaligned offset");
    end

    note("control write and read back, read-only write ignored");
    apb_access(0, 1'b1, 12'h040, 32'h0002_0800, data, err);
    expect_reg(0, 12'h040, 32'h0002_0800, 1'b0, "MISS_CTRL after write");
    apb_access(0, 1'b1, 12'h000, 32'h0, data, err);
    expect_reg(0, 12'h000, 32'h5752_0100, 1'b0, "ID after write");
    apb_access(0, 1'b1, 12'h040, (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout), data, err);

    note("lookup counters against the lookups the core model issued");
    wait_drain();
    for (int t = 0; t < NumTiles; t++) begin
      for (int i = 0; i < 8; i++) begin
        lookup(t, PortData0, make_req(sp.addr_in(i), AccLoad, PrivS, sp.ctx()));
        lookup(t, PortData1, make_req(sp.addr_in(i), AccLoad, PrivS, sp.ctx()));
        lookup(t, PortData1, make_req(sp.addr_in(i), AccStore, PrivS, sp.ctx()));
      end
    end
    wait_idle("counted lookups");
    step(10);
    for (int t = 0; t < NumTiles; t++) begin
      read_counter(t, 1, count);
      if (count != 8) fail($sformatf("tile %0d LOOKUP_D0 counts %0d, expected 8", t, count));
      else pass_check();
      read_counter(t, 2, count);
      if (count != 16) fail($sformatf("tile %0d LOOKUP_D1 counts %0d, expected 16", t, count));
      else pass_check();
    end
  endtask

  // One-shot faults in the arrays and on the ring, under traffic and shootdowns
  task automatic test_inject();
    wren_tb_space sp = new(TbSv39, 16'ha1);
    wren_tb_space spaces[$];
    logic [31:0] data;
    bit err;
    bit seen;
    logic [31:0] status;
    string names [8] = '{"RING_INV", "RING_RSP", "RING_REQ", "PWC", "L2_DOUBLE", "L2_SINGLE", "L1D", "L1I"};
    int sources [8] = '{8, 7, 6, 2, 4, 3, 1, 0};
    for (int i = 0; i < 32; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    spaces.push_back(sp);
    wait_drain();

    // Shorten the miss timeout so that lost flits recover quickly
    for (int t = 0; t < NumTiles; t++) begin
      apb_access(t, 1'b1, 12'h040, (32'(Cfg.miss_retries) << 16) | 32'h200, data, err);
      apb_access(t, 1'b1, 12'h084, 32'hf, data, err);
    end
    random_lookups(spaces, 20, 20, 0, 0, 2);
    wait_idle("warm-up lookups");

    for (int round = 0; round < 8; round++) begin
      int tile = $urandom % NumTiles;
      int first = sp.page_va.size();
      bit any_irq = 1'b0;
      for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
      note($sformatf("arming %s on tile %0d under lookups and a global invalidate", names[round], tile));
      apb_access(tile, 1'b1, 12'h088, 32'h1 << round, data, err);

      // Walk new pages, hit old ones, and invalidate an unrelated page
      for (int i = first; i < sp.page_va.size(); i++) touch_all_ports(sp, i, PrivS);
      random_lookups(spaces, 20, 20, 0, 0, 2);
      cmd_q[(tile + 1) % NumTiles].push_back(make_fence(FenceSfenceVma, 1'b1, 64'h7_0000_0000, 1'b0, '0, '0));
      wait_idle("lookups with an injected fault");
      for (int sweep = 0; sweep < 2; sweep++) begin
        for (int i = 0; i < sp.page_va.size(); i++) touch_all_ports(sp, i, PrivS);
        wait_idle("sweep after the fault");
      end

      record_seen(sources[round], seen, status);
      if (!seen) begin
        fail($sformatf("no tile recorded the injected %s fault", names[round]));
      end else begin
        pass_check();
        note($sformatf("%s recorded with status %h", names[round], status));
      end
      for (int t = 0; t < NumTiles; t++) any_irq |= irq_level[t];
      if (seen && !any_irq) fail($sformatf("no interrupt while the %s record is valid and enabled", names[round]));

      // Clear every record
      for (int t = 0; t < NumTiles; t++) begin
        for (int n = 0; n < 14; n++) apb_access(t, 1'b1, 12'(12'h100 + 8 * n), 32'h1, data, err);
      end
    end
  endtask

  // Check the reference model against hand-worked walks
  function automatic void expect_set(string what, wren_lookup_req_t req, longint unsigned accepted,
                                     string want[$]);
    wren_result got[$];
    string seen [string];
    bit ok = 1'b1;
    model.expected(0, req, accepted, accepted + 10, got);
    foreach (got[i]) seen[got[i].text()] = 1'b1;
    foreach (want[i]) if (!seen.exists(want[i])) ok = 1'b0;
    if (seen.size() != want.size()) ok = 1'b0;
    if (ok) begin
      pass_check();
    end else begin
      string got_text = "";
      foreach (got[i]) got_text = {got_text, " ", got[i].text()};
      fail($sformatf("model self-check %s: expected %p, model gives%s", what, want, got_text));
    end
  endfunction

  task automatic test_model_selftest();
    wren_tb_space sp = new(TbSv39, 16'h3);
    wren_tb_space sp48 = new(TbSv48, 16'h4);
    wren_ctx_t ctx;
    wren_lookup_req_t req;
    longint unsigned g_root;
    longint unsigned vs_root;
    string want[$];

    void'(sp.add(64'h1000_0000, 64'h12345, Size4K, PteR | PteW | PteA | PteD, 2'd0));
    void'(sp.add(64'h1001_0000, 64'h22228, Size64K, PteR | PteA, 2'd1));
    void'(sp.add(64'h1020_0000, 64'h40000, Size2M, PteR | PteX | PteA, 2'd0));
    void'(sp.add(64'h4000_0000, 64'h80000, Size1G, PteR | PteU | PteA, 2'd2));
    void'(sp.add(64'h1040_0000, 64'h40001, Size2M, PteR | PteA, 2'd0));
    void'(sp.add(64'h1060_0000, 64'h5555, Size4K, PteX | PteA, 2'd0));
    void'(sp.add(64'h1060_1000, 64'h5556, Size4K, PteR | PteW, 2'd0));
    void'(sp48.add(64'h80_0000_0000, 64'h800_0000, Size512G, PteR | PteA, 2'd0));
    step(5);

    want = '{"{ok ppn 00000012345 size 0 pbmt 0}"};
    expect_set("4 KiB load", make_req(64'h1000_0008, AccLoad, PrivS, sp.ctx()), 20, want);
    want = '{"{ok ppn 00000022225 size 1 pbmt 1}"};
    expect_set("64 KiB page", make_req(64'h1001_5010, AccLoad, PrivS, sp.ctx()), 20, want);
    want = '{"{page-fault}"};
    expect_set("store to a read-only page", make_req(64'h1001_5010, AccStore, PrivS, sp.ctx()), 20, want);
    want = '{"{ok ppn 00000040123 size 2 pbmt 0}"};
    expect_set("2 MiB exec", make_req(64'h1032_3000, AccExec, PrivS, sp.ctx()), 20, want);
    want = '{"{page-fault}"};
    expect_set("misaligned 2 MiB", make_req(64'h1040_0000, AccLoad, PrivS, sp.ctx()), 20, want);
    ctx = sp.ctx();
    want = '{"{page-fault}"};
    expect_set("user page from S without SUM", make_req(64'h4000_1000, AccLoad, PrivS, ctx), 20, want);
    ctx.sum = 1'b1;
    want = '{"{ok ppn 000000800a5 size 3 pbmt 2}"};
    expect_set("user page from S with SUM", make_req(64'h400a_5000, AccLoad, PrivS, ctx), 20, want);
    want = '{"{page-fault}"};
    expect_set("exec of a user page from S", make_req(64'h4000_1000, AccExec, PrivS, ctx), 20, want);
    want = '{"{page-fault}"};
    expect_set("execute-only load without MXR", make_req(64'h1060_0000, AccLoad, PrivS, sp.ctx()), 20, want);
    ctx = sp.ctx();
    ctx.mxr = 1'b1;
    want = '{"{ok ppn 00000005555 size 0 pbmt 0}"};
    expect_set("execute-only load with MXR", make_req(64'h1060_0000, AccLoad, PrivS, ctx), 20, want);
    ctx = sp.ctx();
    ctx.adue = 1'b0;
    want = '{"{page-fault}"};
    expect_set("A clear without ADUE", make_req(64'h1060_1000, AccLoad, PrivS, ctx), 20, want);
    want = '{$sformatf("{ok ppn 00000005556 size 0 pbmt 0 ad@%h/00000000000000c0}", sp.leaf_of(6))};
    expect_set("store with A and D clear", make_req(64'h1060_1000, AccStore, PrivS, sp.ctx()), 20, want);
    want = '{"{page-fault}"};
    expect_set("non-canonical Sv39", make_req(64'h0000_0040_0000_0000, AccLoad, PrivS, sp.ctx()), 20, want);
    want = '{"{page-fault}"};
    expect_set("unmapped", make_req(64'h2000_0000, AccLoad, PrivS, sp.ctx()), 20, want);
    want = '{"{ok ppn 00008123456 size 4 pbmt 0}"};
    expect_set("512 GiB page", make_req(64'h81_2345_6000, AccLoad, PrivS, sp48.ctx()), 20, want);
    want = '{"{ok ppn 00000012345 size 0 pbmt 0}"};
    expect_set("bare", make_req(64'h1234_5678, AccLoad, PrivS, '0), 20, want);
    want = '{"{access-fault}"};
    expect_set("bare past the physical width", make_req(64'h0100_0000_0000_0000, AccLoad, PrivM, sp.ctx()), 20, want);

    // Check history windows and fences
    step(20);
    mem.store(sp.leaf_of(0), make_pte(64'h777, PteV | PteR | PteW | PteA | PteD, 2'd0));
    step(20);
    want = '{"{ok ppn 00000012345 size 0 pbmt 0}", "{ok ppn 00000000777 size 0 pbmt 0}"};
    expect_set("rewritten entry before a fence", make_req(64'h1000_0000, AccLoad, PrivS, sp.ctx()), cycle, want);
    model.fence_done(1, make_fence(FenceSfenceVma, 1'b1, 64'h1000_0000, 1'b0, '0, '0), cycle - 5, cycle - 2);
    expect_set("rewritten entry on another tile after a local fence", make_req(64'h1000_0000, AccLoad, PrivS,
                                                                              sp.ctx()), cycle, want);
    model.fence_done(0, make_fence(FenceSfenceVma, 1'b1, 64'h1000_0000, 1'b1, 16'h9, '0), cycle - 5, cycle - 2);
    expect_set("rewritten entry after a fence of another ASID", make_req(64'h1000_0000, AccLoad, PrivS, sp.ctx()),
               cycle, want);
    model.fence_done(0, make_fence(FenceSfenceVma, 1'b1, 64'h1000_0000, 1'b0, '0, '0), cycle - 5, cycle - 2);
    want = '{"{ok ppn 00000000777 size 0 pbmt 0}"};
    expect_set("rewritten entry after a fence", make_req(64'h1000_0000, AccLoad, PrivS, sp.ctx()), cycle, want);

    // Check that a 64 KiB page takes the entries of its own group only
    step(20);
    mem.store(sp.leaf_of(1) + 64'h80, make_pte(64'h22238, PteV | PteN | PteR | PteW | PteA | PteD, 2'd1));
    step(20);
    want = '{"{page-fault}"};
    expect_set("64 KiB store beside a writable group", make_req(64'h1001_5010, AccStore, PrivS, sp.ctx()), cycle,
               want);
    mem.store(sp.leaf_of(1) + 3 * 8, make_pte(64'h22228, PteV | PteN | PteR | PteW | PteA | PteD, 2'd1));
    step(20);
    want = '{"{page-fault}", "{ok ppn 00000022225 size 1 pbmt 1}"};
    expect_set("64 KiB store after a sibling entry became writable", make_req(64'h1001_5010, AccStore, PrivS,
                                                                            sp.ctx()), cycle, want);

    // Check two stages
    g_root = ptb.new_root(TbSv39x4);
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    ptb.map(TbSv39, vs_root, 1'b1, 64'h5000_0000, 64'h90000, Size4K, PteR | PteW | PteA | PteD, 2'd1);
    ptb.map(TbSv39x4, g_root, 1'b0, 64'h9000_0000, 64'h33333, Size4K, PteR | PteW | PteU | PteA | PteD, 2'd2);
    ptb.map(TbSv39, vs_root, 1'b1, 64'h5000_1000, 64'h90001, Size4K, PteR | PteW | PteA | PteD, 2'd0);
    ptb.map(TbSv39x4, g_root, 1'b0, 64'h9000_1000, 64'h33334, Size4K, PteR | PteU | PteA | PteD, 2'd0);
    ptb.put(ptb.table_base(vs_root, 1'b1) + 5 * 8, make_pte(64'h12345, PteV, 2'd0));
    ctx = '0;
    ctx.vsatp_mode = SatpModeSv39;
    ctx.vsatp_ppn = PpnWidth'(vs_root);
    ctx.hgatp_mode = SatpModeSv39;
    ctx.hgatp_ppn = PpnWidth'(g_root);
    ctx.adue = 1'b1;
    ctx.vs_adue = 1'b1;
    ctx.pbmte = 1'b1;
    ctx.vs_pbmte = 1'b1;
    req = make_req(64'h5000_0010, AccLoad, PrivS, ctx);
    req.virt = 1'b1;
    want = '{"{ok ppn 00000033333 size 0 pbmt 1}"};
    expect_set("two-stage load", req, cycle, want);
    req.vaddr = 64'h5000_1010;
    req.access = AccStore;
    want = '{"{guest-page-fault gpa 0000090001010 implicit 0}"};
    expect_set("store through a read-only G-stage page", req, cycle, want);
    req.vaddr = 64'h5000_5010;
    req.access = AccLoad;
    want = '{"{page-fault}"};
    expect_set("unmapped guest page", req, cycle, want);
    req.vaddr = 64'h1_5000_5010;
    want = '{"{guest-page-fault gpa 0000012345400 implicit 1}"};
    expect_set("guest table outside the G stage", req, cycle, want);

    // Check a G-stage pointer with A set, which is reserved in a pointer of either stage
    ptb.put(ptb.slot(TbSv39x4, g_root, 1'b0, 64'h2_0000_0000, 2), make_pte(ptb.alloc(1, 1), PteV | PteA, 2'd0));
    ptb.map(TbSv39x4, g_root, 1'b0, 64'h2_0000_0000, 64'h33335, Size4K, PteR | PteW | PteU | PteA | PteD, 2'd0);
    ctx.vsatp_mode = SatpModeBare;
    req = make_req(64'h2_0000_0010, AccLoad, PrivU, ctx);
    req.virt = 1'b1;
    want = '{"{guest-page-fault gpa 0000200000010 implicit 0}"};
    expect_set("G-stage pointer with A set", req, cycle, want);

    // Check that MXR widens an explicit load at the G stage, and never the implicit read of a guest table
    begin
      longint unsigned frame = ptb.alloc(1, 1);
      ptb.put(ptb.table_base(vs_root, 1'b1) + 7 * 8, make_pte(64'ha0000, PteV, 2'd0));
      ptb.map(TbSv39x4, g_root, 1'b0, 64'ha000_0000, frame, Size4K, PteX | PteU | PteA | PteD, 2'd0);
      ctx.mxr = 1'b1;
      req = make_req(64'ha000_0010, AccLoad, PrivS, ctx);
      req.virt = 1'b1;
      want = '{$sformatf("{ok ppn %h size 0 pbmt 0}", PpnWidth'(frame))};
      expect_set("G-stage execute-only page loaded with MXR", req, cycle, want);
      ctx.vsatp_mode = SatpModeSv39;
      req = make_req(64'h1_c000_0010, AccLoad, PrivS, ctx);
      req.virt = 1'b1;
      want = '{"{guest-page-fault gpa 00000a0000000 implicit 1}"};
      expect_set("guest table in a G-stage execute-only page with MXR", req, cycle, want);
    end
  endtask

  // Miss retry limit of each L1

  localparam longint unsigned RetryTimeout = 150;
  localparam longint unsigned RetryCount = 2;
  localparam int RecordMissRetryI = 11;
  localparam int RecordMissRetryD = 12;

  // Check one register of one tile against its expected value
  task automatic expect_field(int tile, logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    read_reg(tile, addr, data);
    if (data !== want) begin
      fail($sformatf("tile %0d %s (%h) reads %h, expected %h", tile, what, addr, data, want), what);
    end else begin
      pass_check();
    end
  endtask

  // Check the interrupt level of every tile, high only on one
  task automatic expect_irq(int tile, bit want, string when);
    step(3);
    for (int t = 0; t < NumTiles; t++) begin
      bit expected = (t == tile) && want;
      if (irq_level[t] !== expected) begin
        fail($sformatf("tile %0d interrupt %0d %s, expected %0d", t, irq_level[t], when, expected), "interrupt level");
      end else begin
        pass_check();
      end
    end
  endtask

  // Issue one lookup with the memory model holding its leaf entry read, release the read after some
  // cycles or once the lookup is answered, and return the one logged answer
  task automatic retry_lookup(int tile, int port, wren_tb_space sp, int index, longint unsigned release_after,
                              output lookup_done_t entry, output bit ok);
    longint unsigned accepted_before = lookups_accepted;
    longint unsigned accepted_cycle;
    longint unsigned released_cycle;
    wren_access_e access = (port == PortInst) ? AccExec : AccLoad;
    ok = 1'b0;
    rd_hold_addr = sp.leaf_of(index);
    rd_hold_seen = 0;
    rd_hold_on = 1'b1;
    log_done = 1'b1;
    clear_logs();
    lookup(tile, port, make_req(sp.addr_in(index), access, PrivS, sp.ctx()));
    while (lookups_accepted == accepted_before) step(1);
    accepted_cycle = cycle;

    // Hold the leaf read until the release time or the answer
    while (done_log[tile][port].size() == 0 && cycle < accepted_cycle + release_after &&
           cycle < accepted_cycle + longint'(ResponseBound)) begin
      step(1);
    end
    expect_reached(rd_hold_seen > 0, $sformatf("the leaf read of %h", sp.page_va[index]), 32'(release_after));
    rd_hold_on = 1'b0;
    released_cycle = cycle;
    note($sformatf("tile %0d port %s: lookup of %h accepted at cycle %0d, leaf read held from cycle %0d to %0d",
                   tile, port_name(port), sp.page_va[index], accepted_cycle, rd_hold_cycle, released_cycle));
    wait_idle("the lookup behind the held read");

    // Let the released walk finish, so that a second answer would be seen
    step(Cfg.mem_latency_bound);
    log_done = 1'b0;
    if (done_log[tile][port].size() != 1) begin
      fail($sformatf("lookup of %h on tile %0d port %s logged %0d answers, expected one", sp.page_va[index], tile,
                     port_name(port), done_log[tile][port].size()), "answers of a retried miss");
    end else begin
      entry = done_log[tile][port][0];
      ok = 1'b1;
      note($sformatf("tile %0d port %s: answered %s after %0d cycles", tile, port_name(port), rsp_text(entry.rsp),
                     entry.answered - entry.accepted));
    end
    clear_logs();
  endtask

  // A lookup whose leaf read the memory model withholds, answered once after a reissue and once at the
  // retry limit, with the error record and interrupt of that limit
  task automatic test_reach_miss_retry(int port);
    wren_tb_space sp = new(TbSv39, (port == PortInst) ? 16'h2a1 : 16'h2a2);
    int tile = NumTiles - 1;
    int record = (port == PortInst) ? RecordMissRetryI : RecordMissRetryD;
    int other_record = (port == PortInst) ? RecordMissRetryD : RecordMissRetryI;
    string name = (port == PortInst) ? "MISS_RETRY_I" : "MISS_RETRY_D";
    longint unsigned limit = (RetryCount + 1) * RetryTimeout;
    logic [31:0] info;
    lookup_done_t entry;
    bit ok;
    for (int i = 0; i < 4; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    wait_drain();

    // Shorten the miss timeout and raise the interrupt on fatal records
    note($sformatf("tile %0d: miss timeout %0d cycles, %0d retries, interrupt on fatal records", tile,
                   RetryTimeout, RetryCount));
    write_reg(tile, 12'h040, (32'(RetryCount) << 16) | 32'(RetryTimeout));
    write_reg(tile, 12'h084, 32'h8);
    expect_irq(tile, 1'b0, "before any miss");

    // Release the read after one expiry, so that the reissued miss is answered with the translation
    note($sformatf("port %s: leaf read released after one miss timeout", port_name(port)));
    retry_lookup(tile, port, sp, 0, RetryTimeout + RetryTimeout / 2, entry, ok);
    if (ok && (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != sp.page_ppn[0])) begin
      fail($sformatf("lookup answered after a reissue expected {ok ppn %h} seen %s", sp.page_ppn[0],
                     rsp_text(entry.rsp)), "translation after a reissue");
    end else if (ok) begin
      pass_check();
    end
    expect_field(tile, 12'(12'h100 + 8 * record), 32'h0, {name, " after a late answer"});
    expect_irq(tile, 1'b0, "after a late answer");

    // Withhold the read past the limit, so that the miss ends with an access fault
    note($sformatf("port %s: leaf read withheld past the retry limit of %0d cycles", port_name(port), limit));
    model.retry_limit[tile] = limit;
    retry_lookup(tile, port, sp, 1, limit + 100, entry, ok);
    model.retry_limit.delete(tile);
    if (ok) begin
      longint unsigned taken = entry.answered - entry.accepted;
      if (entry.rsp.fault != FaultAccess || taken < limit || taken > limit + 64) begin
        fail($sformatf("lookup at the retry limit expected {access fault between %0d and %0d cycles} seen %s after %0d cycles",
                       limit, limit + 64, rsp_text(entry.rsp), taken), "answer at the retry limit");
      end else begin
        pass_check();
      end
    end

    // Check the record, the status summary and the interrupt
    expect_field(tile, 12'(12'h100 + 8 * record), (32'h1 << 16) | (32'h3 << 1) | 32'h1, name);
    read_reg(tile, 12'(12'h104 + 8 * record), info);
    note($sformatf("tile %0d %s information %h", tile, name, info));
    expect_field(tile, 12'(12'h100 + 8 * other_record), 32'h0, "the other L1's retry record");
    expect_field(tile, 12'h080, (32'h1 << 16) | (32'h1 << record), "RAS_STATUS");
    for (int t = 0; t < NumTiles; t++) begin
      if (t != tile) expect_field(t, 12'h080, 32'h0, "RAS_STATUS of a tile without misses");
    end
    expect_irq(tile, 1'b1, {"while ", name, " is valid"});

    // Mask the fatal severity, unmask it, then clear the record
    write_reg(tile, 12'h084, 32'h0);
    expect_irq(tile, 1'b0, "with the fatal severity masked");
    write_reg(tile, 12'h084, 32'h8);
    expect_irq(tile, 1'b1, "with the fatal severity enabled again");
    write_reg(tile, 12'(12'h100 + 8 * record), 32'h1);
    expect_field(tile, 12'(12'h100 + 8 * record), 32'h0, {name, " after its clear"});
    expect_field(tile, 12'h080, 32'h0, "RAS_STATUS after the clear");
    expect_irq(tile, 1'b0, "after the clear");

    // Look the page up again, now without a held read
    log_done = 1'b1;
    clear_logs();
    lookup(tile, port, make_req(sp.addr_in(1), (port == PortInst) ? AccExec : AccLoad, PrivS, sp.ctx()));
    wait_idle("the lookup after the retry limit");
    log_done = 1'b0;
    if (done_log[tile][port].size() != 1 || done_log[tile][port][0].rsp.fault != FaultNone ||
        longint'(done_log[tile][port][0].rsp.ppn) != sp.page_ppn[1]) begin
      fail($sformatf("lookup of %h after the retry limit expected one answer {ok ppn %h}, logged %0d", sp.page_va[1],
                     sp.page_ppn[1], done_log[tile][port].size()), "translation after the retry limit");
    end else begin
      pass_check();
    end
    clear_logs();
    write_reg(tile, 12'h040, (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout));
    write_reg(tile, 12'h084, 32'h0);
  endtask

  // Double-bit L2 error while a tile cleans for a shootdown

  localparam int RecordL2Double = 4;
  localparam int unsigned SetPages = 4;

  // Map four pages homed on a slice in one L2 set that no earlier round used, and find a fifth
  // address of the set that stays unmapped
  task automatic map_one_set(wren_tb_space sp, int slice, logic [63:0] region, ref bit used[int], output int pages[$],
                             output int set, output logic [63:0] spare);
    pages.delete();
    set = -1;
    spare = '0;
    for (int i = 0; i < 'h4000 && spare == '0; i++) begin
      logic [63:0] va = region + 64'(i) * 64'h1000;
      int index_set;
      if (home_of(va, '0) != slice) continue;
      index_set = int'(set_hash(va[49:12], '0, TileBits, L2SetWidth));
      if (set < 0 && !used.exists(index_set)) set = index_set;
      if (index_set != set) continue;
      if (pages.size() < SetPages) begin
        pages.push_back(sp.add(va, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
      end else begin
        spare = va;
      end
    end
    if (set >= 0) used[set] = 1'b1;
  endtask

  // Fill one set of a slice with an armed double-bit injection taken by the last fill, then start a
  // shootdown and miss on the set's pages from another tile as its broadcast arrives, and find when
  // the error is recorded
  task automatic test_reach_l2_double_sdn();
    wren_tb_space sp = new(TbSv39, 16'h2e1);
    int slice = NumTiles - 1;
    int reader = 0;
    bit used[int];
    int rounds_inside = 0;
    string kinds [5] = '{"an address fence of the last page filled", "an ASID fence of another address space",
                         "an address fence of an unmapped page of the set",
                         "a global invalidate of an unmapped page of the set", "a full fence"};
    wait_drain();

    foreach (kinds[round]) begin
      int pages[$];
      int set;
      int last;
      logic [63:0] region = 64'h6800_0000 + 64'(round) * 64'h400_0000;
      logic [63:0] spare;
      logic [31:0] armed;
      logic [31:0] status;
      longint unsigned last_count;
      longint unsigned last_clear = 0;
      longint unsigned first_seen = 0;
      longint unsigned broadcast_cycle = 0;
      longint unsigned ack_cycle;
      longint unsigned started;
      bit arrived;
      bit may_clean = (round == 0) || (round == 4);

      map_one_set(sp, slice, region, used, pages, set, spare);
      if (pages.size() < SetPages || spare == '0) begin
        fail($sformatf("found only %0d pages homed on slice %0d in one set", pages.size(), slice));
        continue;
      end
      last = pages[SetPages-1];
      note($sformatf("round %0d: set %0d of slice %0d, shootdown by %s", round, set, slice, kinds[round]));

      // Fill the set through the slice tile's data L1, arming the injection before the last fill
      for (int k = 0; k < SetPages - 1; k++) begin
        lookup(slice, PortData0, make_req(sp.addr_in(pages[k]), AccLoad, PrivS, sp.ctx()));
      end
      wait_idle("fill of the set");
      clear_records();
      write_reg(slice, 12'h088, 32'h10);
      lookup(slice, PortData0, make_req(sp.addr_in(last), AccLoad, PrivS, sp.ctx()));
      wait_idle("last fill of the set");
      read_reg(slice, 12'h088, armed);
      read_reg(slice, 12'(12'h100 + 8 * RecordL2Double), status);
      note($sformatf("slice %0d: RAS_INJECT %h, L2_DOUBLE record %h after the fill of %h", slice, armed, status,
                     sp.page_va[last]));
      if (armed[4]) begin
        fail($sformatf("slice %0d: the L2 double-bit injection is still armed after the fill of %h", slice,
                       sp.page_va[last]), "L2 double-bit injection not taken");
      end

      // Start the shootdown from the slice tile
      start_ring_tap();
      last_count = inv_seen_count[slice][int'(InvBroadcast)];
      case (round)
        0: fence_q[slice].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[last], 1'b0, '0, '0));
        1: fence_q[slice].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, sp.asid + 16'h100, '0));
        2: fence_q[slice].push_back(make_fence(FenceSfenceVma, 1'b1, spare, 1'b0, '0, '0));
        3: cmd_q[slice].push_back(make_fence(FenceSfenceVma, 1'b1, spare, 1'b0, '0, '0));
        default: fence_q[slice].push_back(full_fence());
      endcase

      // Miss on the last page from the slice tile's instruction L1 and on the set from the other tile as
      // the broadcast arrives, then poll the record
      started = cycle;
      while (inv_seen_count[slice][int'(InvBroadcast)] == last_count && cycle < started + 4000) step(1);
      arrived = inv_seen_count[slice][int'(InvBroadcast)] > last_count;
      expect_reached(arrived, $sformatf("the broadcast at tile %0d", slice), 4000);
      broadcast_cycle = inv_seen_cycle[slice][int'(InvBroadcast)];
      lookup(slice, PortInst, make_req(sp.addr_in(last), AccExec, PrivS, sp.ctx()));
      for (int k = SetPages - 1; k >= 0; k--) begin
        lookup(reader, PortData0 + k % 2, make_req(sp.addr_in(pages[k]), AccLoad, PrivS, sp.ctx()));
      end
      while (cycle < broadcast_cycle + 500) begin
        longint unsigned setup = cycle;
        read_reg(slice, 12'(12'h100 + 8 * RecordL2Double), status);
        if (status[0]) begin
          first_seen = setup;
          break;
        end
        last_clear = setup;
      end
      wait_idle("the shootdown and the misses around it");
      ack_cycle = ack_sent(slice, inv_seen_epoch[slice][int'(InvBroadcast)]);
      stop_ring_tap();
      note($sformatf("slice %0d: broadcast arrived at cycle %0d, acknowledgement sent at cycle %0d", slice,
                     broadcast_cycle, ack_cycle));

      // Read the set from an L1 that has not cached it, if the error has not been found yet
      if (!status[0]) begin
        foreach (pages[k]) lookup(reader, PortInst, make_req(sp.addr_in(pages[k]), AccExec, PrivS, sp.ctx()));
        wait_idle("read of the set after the shootdown");
        read_reg(slice, 12'(12'h100 + 8 * RecordL2Double), status);
        note($sformatf("slice %0d: L2_DOUBLE record %h after the set was read again", slice, status));
      end
      if (!status[0] && may_clean) begin
        pass_check();
        note($sformatf("slice %0d: no double-bit error read back, allowed because the shootdown cleaned the flipped entry",
                       slice));
      end else if (!status[0]) begin
        fail($sformatf("slice %0d: no L2_DOUBLE record after the flipped set %0d was read", slice, set),
             "L2 double-bit error not read back");
      end else begin
        check_double_record(slice, status);
      end

      // Count the round when the record appeared between the broadcast and the acknowledgement
      if (first_seen != 0) begin
        bit during = broadcast_cycle != 0 && ack_cycle != 0 && last_clear >= broadcast_cycle &&
                     first_seen <= ack_cycle + 1;
        if (during) begin
          rounds_inside++;
          note($sformatf("slice %0d: record clear at cycle %0d and valid at cycle %0d, inside the cleaning", slice,
                         last_clear, first_seen));
        end else begin
          note($sformatf("slice %0d: record clear at cycle %0d and valid at cycle %0d, not shown inside the cleaning",
                         slice, last_clear, first_seen));
        end
      end

      // Every page of the set translates after the error
      foreach (pages[k]) lookup(slice, PortData1, make_req(sp.addr_in(pages[k]), AccLoad, PrivS, sp.ctx()));
      foreach (pages[k]) lookup(reader, PortData1, make_req(sp.addr_in(pages[k]), AccLoad, PrivS, sp.ctx()));
      wait_idle("reads of the set after the error");
      clear_records();
    end
    expect_reached(rounds_inside > 0, "an L2 double-bit error recorded while a tile cleaned for a shootdown",
                   4000 * $size(kinds));
  endtask

  // Parity faults in an L1 that holds every page of an aligned block

  // Cache a block of 32 pages in one L1 and arm its parity injection before the fill of the last page, or
  // of a page fenced out of the full block, then look every page up twice. A flipped page number bit
  // below bit 5 would make the entry claim a page that another entry of the block holds.
  task automatic test_reach_l1_parity_block();
    wren_tb_space sp = new(TbSv39, 16'h2f1);
    int tile = 0;
    int ports [2] = '{PortData0, PortInst};
    int records [2] = '{1, 0};
    string names [2] = '{"L1D_PARITY", "L1I_PARITY"};
    logic [31:0] arm_bits [2] = '{32'h40, 32'h80};
    wait_drain();
    for (int round = 0; round < 4; round++) begin
      int which = round % 2;
      int port = ports[which];
      wren_access_e access = (port == PortInst) ? AccExec : AccLoad;
      int refill = (round < 2) ? 31 : 5;
      logic [63:0] block = 64'h7000_0000 + 64'(round) * 64'h10_0000;
      int first = sp.page_va.size();
      logic [31:0] armed;
      logic [31:0] status;
      for (int i = 0; i < 32; i++) begin
        void'(sp.add(block + 64'(i) * 64'h1000, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
      end
      note($sformatf("round %0d: %s armed before the fill of page %0d of the block", round, names[which], refill));

      // Clean the L1 of the earlier block, then cache this one but the refilled page
      fence_q[tile].push_back(full_fence());
      wait_idle("fence before the block");
      clear_records();
      for (int i = 0; i < 32; i++) begin
        if (i != refill || round >= 2) lookup(tile, port, make_req(sp.addr_in(first + i), access, PrivS, sp.ctx()));
      end
      wait_idle("caching the block");
      if (round >= 2) begin
        fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[first + refill], 1'b0, '0, '0));
        wait_idle("fence of one page of the block");
      end

      // Arm the injection and fill the page
      write_reg(tile, 12'h088, arm_bits[which]);
      lookup(tile, port, make_req(sp.addr_in(first + refill), access, PrivS, sp.ctx()));
      wait_idle("fill with the injection armed");

      // Look every page up twice, checked by the reference model
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < 32; i++) lookup(tile, port, make_req(sp.addr_in(first + i), access, PrivS, sp.ctx()));
        wait_idle("lookups of the block");
      end
      read_reg(tile, 12'h088, armed);
      read_reg(tile, 12'(12'h100 + 8 * records[which]), status);
      note($sformatf("tile %0d: RAS_INJECT %h, %s record %h", tile, armed, names[which], status));
      if ((armed & arm_bits[which]) != '0) begin
        fail($sformatf("tile %0d: the %s injection is still armed after the fill of page %0d", tile, names[which],
                       refill));
      end else if (!status[0]) begin
        fail($sformatf("tile %0d: no %s record after the injected fault", tile, names[which]),
             "L1 parity fault not recorded");
      end else begin
        pass_check();
      end
      clear_records();
    end
  endtask

  // Turn the progress check off at the first reset after power-on
  bit powered_up = 1'b0;

  always @(posedge clk_i) begin
    if (rst_no == '1) powered_up <= 1'b1;
    else if (powered_up) progress_check_off("a tile was reset");
  end

  // Fail a test without losses, errors or resets in which a miss reached its retry limit
  task automatic check_retry_records();
    if (!progress_check || mem.err_regions.size() != 0 || mem.nomon_regions.size() != 0) return;
    note("reading the miss retry records of every tile");
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] status;
      logic [31:0] info;
      read_reg(t, 12'h080, status);
      for (int record = RecordMissRetryI; record <= RecordMissRetryD; record++) begin
        if (status[record]) begin
          logic [31:0] record_status;
          read_reg(t, 12'(12'h100 + 8 * record), record_status);
          read_reg(t, 12'(12'h104 + 8 * record), info);
          fail($sformatf("forward progress: tile %0d record %0d (%s) holds %0d misses that reached the retry limit, first information %h",
                         t, record, (record == RecordMissRetryI) ? "MISS_RETRY_I" : "MISS_RETRY_D",
                         record_status[31:16], info), "miss retry record");
        end else begin
          pass_check();
        end
      end
    end
  endtask

  `include "wren_tb_xcheck.svh"
  `include "wren_tb_corner.svh"
  `include "wren_tb_hold.svh"
  `include "wren_tb_reach.svh"
  `include "wren_tb_probe.svh"
  `include "wren_tb_reset.svh"
  `include "wren_tb_hold_queue.svh"
  `include "wren_tb_hold_reset.svh"
  `include "wren_tb_hold_dead.svh"
  `include "wren_tb_power_on.svh"
  `include "wren_tb_audit.svh"
  `include "wren_tb_ctrl.svh"
  `include "wren_tb_cluster_ack.svh"
  `include "wren_tb_port_defects.svh"
  `include "wren_tb_occupancy.svh"
  `include "wren_tb_walk_defects.svh"
  `include "wren_tb_fetch_defects.svh"
  `include "wren_tb_miss_retry.svh"
  `include "wren_tb_miss_window.svh"
  `include "wren_tb_miss_refused.svh"

  // Select and run the test

  initial begin
    // Give every asynchronous reset a falling edge
    rst_no = '1;
    #2 rst_no = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sv39_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace_page=%h", trace_page));
    void'($urandom(seed));
    num_tiles = NumTiles;
    cycle = 0;
    checks_passed = 0;
    checks_failed = 0;
    targets_failed = 0;
    lookups_accepted = 0;
    lookups_answered = 0;
    lookups_dropped = 0;
    fences_done = 0;
    churn_on = 1'b0;
    mem_latency_bound = Cfg.mem_latency_bound;
    axi_drain = Cfg.axi_drain;
    miss_ctrl_reset = (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout);
    watchdog_limit = 400000;
    set_defaults();
    mem = new();
    ptb = new(TablesBase, TablesSize);
    model = new();
    $display("TEST %s tiles %0d seed %0d: starting", test_name, NumTiles, seed);

    if (!staggered_power_on(test_name)) reset_all();
    // Run each test in a process of its own, so the simulator compiles
    // each one as a separate function rather than one very large one
    case (test_name)
      "sv39_basic": fork test_basic(TbSv39); join
      "sv48_basic": fork test_basic(TbSv48); join
      "page_sizes": fork test_page_sizes(); join
      "faults": fork test_faults(); join
      "ad_update": fork test_ad_update(); join
      "ad_exclusive": fork test_ad_exclusive(); join
      "bus_errors": fork test_bus_errors(); join
      "random_sv39": fork test_random(TbSv39, 150, 1'b0); join
      "random_sv48": fork test_random(TbSv48, 150, 1'b0); join
      "backpressure": fork test_random(TbSv39, 100, 1'b1); join
      "fences": fork test_fences(); join
      "tile_reset": fork test_tile_reset(1 % NumTiles); join
      "sequencer_reset": fork test_tile_reset(0); join
      "reset_first_cycle": fork test_reset_first_cycle(); join
      "reset_walks_seq": fork test_reset_mid(0, ResetWalks); join
      "reset_walks_tile": fork test_reset_mid(NumTiles - 1, ResetWalks); join
      "reset_sdn_seq": fork test_reset_mid(0, ResetShootdown); join
      "reset_sdn_tile": fork test_reset_mid(NumTiles - 1, ResetShootdown); join
      "reset_ad_seq": fork test_reset_mid(0, ResetAd); join
      "reset_ad_tile": fork test_reset_mid(NumTiles - 1, ResetAd); join
      "sdn_silent_tile": fork test_sdn_silent_tile(); join
      "sdn_no_sequencer": fork test_sdn_no_sequencer(); join
      "sdn_query_silent": fork test_sdn_query_silent(); join
      "sdn_fabric_fail": fork test_sdn_fabric_fail(); join
      "latency": fork test_latency(); join
      "walk_rate": fork test_walk_rate(); join
      "shootdown_time": fork test_shootdown_time(); join
      "nested_sv39x4": fork test_nested(TbSv39, TbSv39x4); join
      "nested_sv48x4": fork test_nested(TbSv48, TbSv48x4); join
      "nested_sv39_sv48x4": fork test_nested(TbSv39, TbSv48x4); join
      "nested_sv48_sv39x4": fork test_nested(TbSv48, TbSv39x4); join
      "registers": fork test_registers(); join
      "inject": fork test_inject(); join
      "dr_clean_race": fork test_dr_clean_race(1'b0); join
      "dr_walk_race": fork test_dr_clean_race(1'b1); join
      "dr_store_dirty": fork test_dr_store_dirty(); join
      "dr_crossing": fork test_dr_crossing(); join
      "dr_mtq_full": fork test_dr_mtq_full(); join
      "dr_fence_after_reset": fork test_dr_fence_after_reset(); join
      "dr_epoch_reset": fork test_dr_epoch_reset(); join
      "dr_credit_reset": fork test_dr_credit_reset(); join
      "dr_stale_read": fork test_dr_stale_read(); join
      "model_selftest": fork test_model_selftest(); join
      "xcheck": fork test_xcheck(); join
      "latency_hops": fork test_latency_hops(); join
      "walk_rate_slices": fork test_walk_rate_slices(); join
      "shootdown_load": fork test_shootdown_load(); join
      "corner_nested_hold": fork test_corner_nested_hold(); join
      "corner_ad_ppn": fork test_corner_ad_ppn(); join
      "corner_l2_double": fork test_corner_l2_double(); join
      "corner_misaligned": fork test_corner_misaligned(); join
      "corner_inv_drop": fork test_corner_inv_drop(); join
      "corner_l1_overlap": fork test_corner_l1_overlap(); join
      "corner_global_scheme": fork test_corner_global_scheme(); join
      "hold_race": fork test_hold_race(); join
      "hold_merged": fork test_hold_merged(); join
      "hold_slow_memory": fork test_hold_slow_memory(); join
      "hold_release_lost": fork test_hold_release_lost(); join
      "hold_slow_queue": fork test_hold_slow_queue(); join
      "hold_two_contexts": fork test_hold_two_contexts(); join
      "reach_fences": fork test_reach_fences(); join
      "reach_ad_errors": fork test_reach_ad_errors(); join
      "reach_retry_l1i": fork test_reach_miss_retry(PortInst); join
      "reach_retry_l1d": fork test_reach_miss_retry(PortData0); join
      "reach_l2_double_sdn": fork test_reach_l2_double_sdn(); join
      "reach_l1_parity_block": fork test_reach_l1_parity_block(); join
      "row45_reset_giveup": fork test_row45_reset_giveup(); join
      "row46_carried_timing": fork test_row46_carried_timing(); join
      "reset_stale_responses": fork test_reset_stale_responses(); join
      "reset_first_accesses": fork test_reset_first_accesses(); join
      "hold_tile_reset": fork test_hold_tile_reset(); join
      "hold_path_reset": fork test_hold_path_reset(); join
      "hold_dead_tile_slice": fork test_hold_dead_tile_slice(); join
      "hold_slow_nested": fork test_hold_slow_nested(); join
      "power_on_tile0_first": fork test_power_on(1'b1); join
      "power_on_last_first": fork test_power_on(1'b0); join
      "audit_ids": fork test_audit_ids(); join
      "audit_nested_sizes": fork test_audit_nested_sizes(); join
      "audit_cluster_port": fork test_audit_cluster_port(); join
      "audit_cluster_reset": fork test_audit_cluster_reset(); join
      "audit_records": fork test_audit_records(); join
      "ctrl_enable_traffic": fork test_ctrl_enable_traffic(); join
      "ctrl_miss_walk_traffic": fork test_ctrl_miss_walk_traffic(); join
      "cluster_ack_duplicate": fork test_cluster_ack_duplicate(); join
      "cluster_ack_early": fork test_cluster_ack_early(); join
      "cluster_ack_missing": fork test_cluster_ack_missing(); join
      "cluster_ack_reset": fork test_cluster_ack_reset(); join
      "axi_stray_read": fork test_axi_stray_read(); join
      "axi_stray_write": fork test_axi_stray_write(); join
      "miss_late_answer": fork test_miss_late_answer(); join
      "miss_late_answer_fetch": fork test_miss_late_answer_fetch(); join
      "miss_reissue_limit": fork test_miss_reissue_limit(); join
      "miss_retry_count": fork test_miss_retry_count(); join
      "miss_probe_chain": fork test_miss_probe_chain(); join
      "miss_lost_free": fork test_miss_lost_free(); join
      "miss_refused_ring": fork test_miss_refused_ring(); join
      "vsatp_bare_switch": fork test_vsatp_bare_switch(); join
      "walker_occupancy": fork test_walker_occupancy(); join
      "nonleaf_dau": fork test_nonleaf_dau(); join
      "mxr_implicit": fork test_mxr_implicit(); join
      "l2_inject_once": fork test_l2_inject_once(); join
      "inv_unused_fields": fork test_inv_unused_fields(); join
      "shootdown_count": fork test_shootdown_count(); join
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
    wait_idle("the end of the test");
    step(100);
    check_retry_records();
    finish();
  end

endmodule
