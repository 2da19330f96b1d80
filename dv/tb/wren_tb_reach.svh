// Fence kinds and A/D write errors

  localparam int unsigned ReachPages = 4;
  localparam int unsigned ReachContexts = 3;
  localparam logic [63:0] ReachVsFlags = PteR | PteW | PteX | PteA | PteD;
  localparam logic [63:0] ReachGFlags = PteR | PteW | PteX | PteU | PteA | PteD;

  // Whether a guest fence orders this context's page on the fencing tile
  function automatic bit reach_covers(wren_fence_req_t op, wren_ctx_t ctx, logic [63:0] va);
    if (op.kind == FenceHfenceGvma) return !op.use_id || (op.vmid == ctx.hgatp_vmid);
    if (op.vmid != ctx.hgatp_vmid) return 1'b0;
    if (op.use_id && op.asid != ctx.vsatp_asid) return 1'b0;
    if (op.use_addr && (op.addr[63:12] != va[63:12])) return 1'b0;
    return 1'b1;
  endfunction

  // Load every page in every context from every tile
  function automatic void reach_touch(wren_ctx_t contexts[ReachContexts], logic [63:0] gva[ReachPages]);
    for (int t = 0; t < NumTiles; t++) begin
      foreach (contexts[c]) begin
        foreach (gva[i]) begin
          wren_lookup_req_t req = make_req(gva[i] + 64'h18, AccLoad, PrivS, contexts[c]);
          req.virt = 1'b1;
          lookup(t, PortData0, req);
        end
      end
    end
  endfunction

  // Guest pages under two VMIDs and two ASIDs, moved at either stage and fenced with every
  // operand combination of HFENCE.GVMA and HFENCE.VVMA
  task automatic test_reach_fences();
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    wren_ctx_t contexts[ReachContexts];
    logic [63:0] gva[ReachPages];
    longint unsigned gpage[2][ReachPages];
    longint unsigned vs_leaf[ReachPages];
    longint unsigned g_leaf[2][ReachPages];
    longint unsigned frame[2][ReachPages];
    int side[ReachPages];
    wren_fence_req_t ops[$];

    // Map each guest virtual page to one of two guest physical pages
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    for (int i = 0; i < ReachPages; i++) begin
      gva[i] = 64'h3000_0000 + 64'(i) * 64'h1000;
      for (int s = 0; s < 2; s++) begin
        gpage[s][i] = 64'h90000 + 64'(s) * 64'h100 + 64'(i);
        frame[s][i] = data_ppn(Size4K);
        ptb.map(TbSv39x4, g_root, 1'b0, gpage[s][i] << 12, frame[s][i], Size4K, ReachGFlags, 2'd0);
        g_leaf[s][i] = ptb.leaf_addr(TbSv39x4, g_root, 1'b0, gpage[s][i] << 12, 0);
      end
      ptb.map(TbSv39, vs_root, 1'b1, gva[i], gpage[0][i], Size4K, ReachVsFlags, 2'd0);
      vs_leaf[i] = ptb.leaf_addr(TbSv39, vs_root, 1'b1, gva[i], 0);
      side[i] = 0;
    end

    // Share the tables between two ASIDs of one VMID and one ASID of another
    contexts[0] = '0;
    contexts[0].vsatp_mode = mode_field(TbSv39);
    contexts[0].vsatp_asid = 16'h31;
    contexts[0].vsatp_ppn = PpnWidth'(vs_root);
    contexts[0].hgatp_mode = mode_field(TbSv39x4);
    contexts[0].hgatp_vmid = 14'h21;
    contexts[0].hgatp_ppn = PpnWidth'(g_root);
    contexts[0].adue = 1'b1;
    contexts[0].vs_adue = 1'b1;
    contexts[0].pbmte = 1'b1;
    contexts[0].vs_pbmte = 1'b1;
    contexts[1] = contexts[0];
    contexts[1].vsatp_asid = 16'h32;
    contexts[2] = contexts[0];
    contexts[2].hgatp_vmid = 14'h22;

    // List the fences, guest physical first
    ops.push_back(make_fence(FenceHfenceGvma, 1'b1, gpage[0][1] << 12, 1'b1, '0, 14'h21));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b1, gpage[0][2] << 12, 1'b0, '0, '0));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, 14'h22));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b0, '0, '0));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b1, gva[1] + 64'h40, 1'b0, '0, 14'h21));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b1, gva[2], 1'b1, 16'h32, 14'h21));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b0, '0, 1'b0, '0, 14'h22));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b0, '0, 1'b1, 16'h31, 14'h21));
    wait_drain();
    ptb.who = "store";

    foreach (ops[k]) begin
      int tile = k % NumTiles;
      bit gvma = ops[k].kind == FenceHfenceGvma;
      string stage = gvma ? "G" : "VS";
      note($sformatf("round %0d: fill, move pages at the %s stage, %s from tile %0d with address %0d, id %0d",
                     k, stage, gvma ? "HFENCE.GVMA" : "HFENCE.VVMA", tile, ops[k].use_addr, ops[k].use_id));
      reach_touch(contexts, gva);
      wait_idle("fill");

      // Move the G-stage frames, or point the VS-stage leaves at the other guest pages
      for (int i = 0; i < ReachPages; i++) begin
        if (gvma) begin
          frame[side[i]][i] = data_ppn(Size4K);
          mem.store(g_leaf[side[i]][i], make_pte(frame[side[i]][i], ReachGFlags | PteV, 2'd0));
        end else begin
          side[i] = 1 - side[i];
          mem.store(vs_leaf[i], make_pte(gpage[side[i]][i], ReachVsFlags | PteV, 2'd0));
        end
      end

      fence_q[tile].push_back(ops[k]);
      wait_idle("the fence");
      if (fence_status[tile] != StatusOk) begin
        fail($sformatf("round %0d: fence from tile %0d ended %s, expected ok", k, tile,
                       status_name(fence_status[tile])));
      end else begin
        pass_check();
      end

      // Check that a covered page translates to its new frame on the fencing tile
      for (int t = 0; t < NumTiles; t++) done_log[t][PortData0].delete();
      log_done = 1'b1;
      reach_touch(contexts, gva);
      wait_idle("lookups after the fence");
      log_done = 1'b0;
      begin
        int t = tile;
        foreach (done_log[t][PortData0][n]) begin
          lookup_done_t entry = done_log[t][PortData0][n];
          int page = int'((entry.req.vaddr - gva[0]) >> 12);
          longint unsigned want = frame[side[page]][page];
          if (!reach_covers(ops[k], entry.req.ctx, entry.req.vaddr)) continue;
          if (entry.rsp.fault != FaultNone || 64'(entry.rsp.ppn) != want) begin
            fail($sformatf("round %0d: tile %0d lookup %s after the fence answered %s, expected frame %h",
                           k, t, req_text(entry.req), rsp_text(entry.rsp), want), "fence kinds");
          end else begin
            pass_check();
          end
        end
      end
    end
  endtask

  // Stores and loads whose A/D write is answered with SLVERR or DECERR
  task automatic test_reach_ad_errors();
    wren_tb_space sp = new(TbSv39, 16'h41);
    wren_axi_resp_e resps[2] = '{RespSlvErr, RespDecErr};
    int store_page[2];
    int load_page[2];
    logic [63:0] original[longint unsigned];
    bit seen;
    logic [31:0] status;
    logic [31:0] data;
    bit err;

    // Give each answer a leaf table of its own, a store needing D and a load needing A
    foreach (resps[r]) begin
      err_region_t region;
      sp.next_va = 64'h4000_0000 + 64'(r) * 64'h4000_0000;
      store_page[r] = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA, 2'd0);
      load_page[r] = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW, 2'd0);
      region.base = sp.leaf_of(store_page[r]) & ~64'hfff;
      region.limit = region.base + 64'h1000;
      region.resp = resps[r];
      region.write_only = 1'b1;
      mem.err_regions.push_back(region);
      original[sp.leaf_of(store_page[r])] = mem.read(sp.leaf_of(store_page[r]));
      original[sp.leaf_of(load_page[r])] = mem.read(sp.leaf_of(load_page[r]));
    end
    wait_drain();

    // Clear any AXI error record left from reset
    for (int t = 0; t < NumTiles; t++) apb_access(t, 1'b1, 12'(12'h100 + 8 * int'(ErrAxi)), 32'h1, data, err);

    foreach (resps[r]) begin
      note($sformatf("A/D writes answered with %s, from every tile", resps[r] == RespSlvErr ? "SLVERR" : "DECERR"));
      for (int t = 0; t < NumTiles; t++) done_log[t][PortData0].delete();
      log_done = 1'b1;
      for (int t = 0; t < NumTiles; t++) begin
        lookup(t, PortData0, make_req(sp.addr_in(store_page[r]), AccStore, PrivS, sp.ctx()));
        lookup(t, PortData0, make_req(sp.addr_in(load_page[r]), AccLoad, PrivS, sp.ctx()));
      end
      wait_idle("lookups with failing A/D writes");
      log_done = 1'b0;

      // Check each answer is an access fault
      for (int t = 0; t < NumTiles; t++) begin
        if (done_log[t][PortData0].size() != 2) begin
          fail($sformatf("tile %0d answered %0d of its 2 lookups", t, done_log[t][PortData0].size()));
        end
        foreach (done_log[t][PortData0][n]) begin
          lookup_done_t entry = done_log[t][PortData0][n];
          if (entry.rsp.fault != FaultAccess) begin
            fail($sformatf("tile %0d lookup %s answered %s at cycle %0d, expected an access fault", t,
                           req_text(entry.req), rsp_text(entry.rsp), entry.answered), "A/D write error");
          end else begin
            pass_check();
          end
        end
      end

      // Check the entries are unchanged and the error was recorded
      foreach (original[leaf]) begin
        if (mem.read(leaf) != original[leaf]) begin
          fail($sformatf("entry %h changed from %h to %h although every write to it failed", leaf, original[leaf],
                         mem.read(leaf)));
        end else begin
          pass_check();
        end
      end
      record_seen(int'(ErrAxi), seen, status);
      if (!seen) begin
        fail($sformatf("no tile recorded an AXI error after %s A/D writes",
                       resps[r] == RespSlvErr ? "SLVERR" : "DECERR"), "A/D write error");
      end else begin
        note($sformatf("AXI error record status %h", status));
        pass_check();
      end
      for (int t = 0; t < NumTiles; t++) apb_access(t, 1'b1, 12'(12'h100 + 8 * int'(ErrAxi)), 32'h1, data, err);
    end
  endtask
