// Walker, injection and shootdown checks

  // AXI reads seen on the ports

  typedef struct {
    longint unsigned cycle;
    int tile;
    longint unsigned addr;
  } axi_seen_t;

  bit axi_watch_on = 1'b0;
  axi_seen_t axi_watch_ar[$];
  axi_seen_t axi_watch_r[$];
  longint unsigned axi_watch_id_addr[MaxTiles][16];
  bit axi_ar_waiting[MaxTiles];

  // Record every read address handshake, and every read data beat with the address of its access
  for (genvar t = 0; t < NumTiles; t++) begin : g_axi_watch
    always @(posedge clk_i) begin
      axi_ar_waiting[t] = tb_top.g_tile[t].axi_ar_valid && !tb_top.g_tile[t].axi_ar_ready;
      if (axi_watch_on && rst_no[t]) begin
        if (tb_top.g_tile[t].axi_ar_valid && tb_top.g_tile[t].axi_ar_ready) begin
          axi_seen_t seen;
          seen.cycle = cycle;
          seen.tile = t;
          seen.addr = longint'(tb_top.g_tile[t].axi_ar.addr);
          axi_watch_ar.push_back(seen);
          axi_watch_id_addr[t][tb_top.g_tile[t].axi_ar.id] = seen.addr;
        end
        if (tb_top.g_tile[t].axi_r_valid && tb_top.g_tile[t].axi_r_ready) begin
          axi_seen_t seen;
          seen.cycle = cycle;
          seen.tile = t;
          seen.addr = axi_watch_id_addr[t][tb_top.g_tile[t].axi_r.id];
          axi_watch_r.push_back(seen);
        end
      end
    end
  end

  task automatic axi_watch_start();
    axi_watch_ar.delete();
    axi_watch_r.delete();
    axi_watch_on = 1'b1;
  endtask

  // Rewrite an entry while a test builds its tables, before any lookup can have read it. The earlier
  // value is dropped from the memory's history, so the model does not take it as a legal old copy.
  function automatic void setup_put(longint unsigned addr, logic [63:0] pte);
    mem.cells.delete(addr >> 3);
    mem.write(addr, pte, 8'hff, "init");
  endfunction

  // Non-leaf entries with D, A or U set

  localparam int unsigned DauBitCount = 3;
  localparam logic [63:0] DauBits [DauBitCount] = '{PteD, PteA, PteU};

  // One lookup of a case, with the answer it must get
  typedef struct {
    int index;
    int tile;
    int port;
    wren_lookup_req_t req;
    wren_fault_e fault;
    logic [GpaWidth-1:0] gpa;
    bit implicit_access;
  } dau_lookup_t;

  dau_lookup_t dau_lookups[$];
  string dau_case_names[$];
  longint unsigned dau_entry_addr[$];
  int dau_page_case[longint unsigned];
  int dau_next_tile = 0;

  function automatic string dau_bit_name(int which);
    case (which)
      0: return "D";
      1: return "A";
      default: return "U";
    endcase
  endfunction

  function automatic string scheme_name(tb_scheme_e scheme);
    case (scheme)
      TbSv39: return "Sv39";
      TbSv48: return "Sv48";
      TbSv39x4: return "Sv39x4";
      default: return "Sv48x4";
    endcase
  endfunction

  // Table pages in host memory below a pointer, on the path of one address down to the last level
  function automatic void pages_below(tb_scheme_e scheme, logic [63:0] pointer, logic [63:0] addr, int level,
                                      bit guest, ref longint unsigned pages[$]);
    longint unsigned table_ppn = pte_ppn(pointer);
    for (int lvl = level - 1; lvl >= 0; lvl--) begin
      longint unsigned base = ptb.table_base(table_ppn, guest);
      pages.push_back(base >> 12);
      if (lvl > 0) table_ppn = pte_ppn(mem.read(base + index_of(scheme, addr, lvl) * 8));
    end
  endfunction

  // Register a case: its name, the entry made bad, and the pages that no walk may read
  function automatic int dau_add_case(string name, longint unsigned entry, longint unsigned pages[$]);
    int index = dau_case_names.size();
    dau_case_names.push_back(name);
    dau_entry_addr.push_back(entry);
    foreach (pages[i]) dau_page_case[pages[i]] = index;
    return index;
  endfunction

  // Queue a load of a case from the next tile, and keep the answer it must get
  function automatic void dau_load(int index, logic [63:0] va, wren_priv_e priv, bit virt, wren_ctx_t ctx,
                                   wren_fault_e fault, logic [63:0] gpa, bit implicit_access);
    dau_lookup_t item;
    item.index = index;
    item.tile = dau_next_tile % NumTiles;
    item.port = (priv == PrivU) ? PortData0 : PortData1;
    item.req = make_req(va, AccLoad, priv, ctx);
    item.req.virt = virt;
    item.fault = fault;
    item.gpa = GpaWidth'(gpa);
    item.implicit_access = implicit_access;
    dau_lookups.push_back(item);
    lookup(item.tile, item.port, item.req);
    dau_next_tile++;
  endfunction

  // Set one reserved bit in the entry at a level, and name the pages below it
  function automatic longint unsigned dau_spoil(tb_scheme_e scheme, longint unsigned root, logic [63:0] addr,
                                                int level, int which, ref longint unsigned pages[$]);
    longint unsigned entry = ptb.slot(scheme, root, 1'b0, addr, level);
    logic [63:0] pointer = mem.read(entry);
    pages_below(scheme, pointer, addr, level, 1'b0, pages);
    setup_put(entry, pointer | DauBits[which]);
    return entry;
  endfunction

  // Single stage: a user page and a supervisor page below each bad entry
  function automatic void dau_single_stage(tb_scheme_e scheme, logic [AsidWidth-1:0] asid);
    wren_tb_space sp = new(scheme, asid);
    int top = levels_of(scheme) - 1;
    int region = 1;
    for (int level = top; level >= 1; level--) begin
      for (int which = 0; which < DauBitCount; which++) begin
        logic [63:0] va = 64'(region) << (12 + 9 * top);
        longint unsigned pages[$];
        longint unsigned entry;
        int index;
        string name = $sformatf("%s level %0d pointer with %s", scheme_name(scheme), level, dau_bit_name(which));
        ptb.map(scheme, sp.root, 1'b0, va, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
        ptb.map(scheme, sp.root, 1'b0, va + 64'h1000, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD,
                2'd0);
        entry = dau_spoil(scheme, sp.root, va, level, which, pages);
        index = dau_add_case(name, entry, pages);
        dau_load(index, va + 64'h18, PrivU, 1'b0, sp.ctx(), FaultPage, '0, 1'b0);
        dau_load(index, va + 64'h1018, PrivS, 1'b0, sp.ctx(), FaultPage, '0, 1'b0);
        region++;
      end
    end
  endfunction

  // Regions of a G stage's root entries, each 2^(12 + 9 * top) bytes of guest physical space
  function automatic logic [63:0] g_region(tb_scheme_e g_scheme, int region);
    return 64'(region) << (12 + 9 * (levels_of(g_scheme) - 1));
  endfunction

  // G stage only: guest physical pages below each bad entry
  function automatic void dau_g_stage(tb_scheme_e g_scheme, logic [VmidWidth-1:0] vmid);
    longint unsigned g_root = ptb.new_root(g_scheme);
    int top = levels_of(g_scheme) - 1;
    int region = 4;
    wren_ctx_t ctx = '0;
    ctx.hgatp_mode = mode_field(g_scheme);
    ctx.hgatp_vmid = vmid;
    ctx.hgatp_ppn = PpnWidth'(g_root);
    ctx.adue = 1'b1;
    ctx.vs_adue = 1'b1;
    ctx.pbmte = 1'b1;
    ctx.vs_pbmte = 1'b1;
    for (int level = top; level >= 1; level--) begin
      for (int which = 0; which < DauBitCount; which++) begin
        logic [63:0] gpa = g_region(g_scheme, region);
        longint unsigned pages[$];
        longint unsigned entry;
        int index;
        string name = $sformatf("%s G stage alone, level %0d pointer with %s", scheme_name(g_scheme), level,
                                dau_bit_name(which));
        ptb.map(g_scheme, g_root, 1'b0, gpa, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
        ptb.map(g_scheme, g_root, 1'b0, gpa + 64'h1000, data_ppn(Size4K), Size4K,
                PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
        entry = dau_spoil(g_scheme, g_root, gpa, level, which, pages);
        index = dau_add_case(name, entry, pages);
        dau_load(index, gpa + 64'h18, PrivU, 1'b1, ctx, FaultGuest, gpa + 64'h18, 1'b0);
        dau_load(index, gpa + 64'h1018, PrivS, 1'b1, ctx, FaultGuest, gpa + 64'h1018, 1'b0);
        region++;
      end
    end
  endfunction

  // Both stages: the bad G-stage entry on the path of the data page (implicit 0), or on the path of the
  // first VS-stage table below the root (implicit 1)
  function automatic void dau_nested(tb_scheme_e vs_scheme, tb_scheme_e g_scheme, logic [VmidWidth-1:0] vmid,
                                     bit implicit_access);
    longint unsigned g_root = ptb.new_root(g_scheme);
    longint unsigned vs_root;
    longint unsigned saved_guest_page;
    int vs_top = levels_of(vs_scheme) - 1;
    int top = levels_of(g_scheme) - 1;
    int region = implicit_access ? 16 : 4;
    int vs_region = 1;
    wren_ctx_t ctx;
    ptb.set_guest(g_scheme, g_root);
    vs_root = ptb.new_guest_root();
    saved_guest_page = ptb.next_guest_page;
    ctx = nested_ctx(vs_scheme, g_scheme, vs_root, g_root, vmid);
    for (int level = top; level >= 1; level--) begin
      for (int which = 0; which < DauBitCount; which++) begin
        logic [63:0] gpa = g_region(g_scheme, region);
        logic [63:0] va;
        longint unsigned pages[$];
        longint unsigned entry;
        int index;
        string name = $sformatf("%s over %s, G-stage level %0d pointer with %s on the path of %s",
                                scheme_name(vs_scheme), scheme_name(g_scheme), level, dau_bit_name(which),
                                implicit_access ? "a VS-stage table" : "the data page");
        if (implicit_access) begin
          logic [63:0] first_table;
          longint unsigned first_gpage = gpa >> 12;
          longint unsigned data_gpage = 64'h300000 + 64'(2 * dau_case_names.size());

          // Place this case's VS-stage tables below the root in a region of their own
          va = 64'(vs_region) << (12 + 9 * vs_top);
          ptb.next_guest_page = first_gpage;
          ptb.map(vs_scheme, vs_root, 1'b1, va, data_gpage, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
          ptb.map(vs_scheme, vs_root, 1'b1, va + 64'h1000, data_gpage + 1, Size4K, PteR | PteW | PteX | PteA | PteD,
                  2'd0);
          ptb.map(g_scheme, g_root, 1'b0, data_gpage << 12, data_ppn(Size4K), Size4K,
                  PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
          ptb.map(g_scheme, g_root, 1'b0, (data_gpage + 1) << 12, data_ppn(Size4K), Size4K,
                  PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
          for (longint unsigned page = first_gpage; page < ptb.next_guest_page; page++) begin
            pages.push_back(ptb.guest_frame[page]);
          end
          first_table = (64'(first_gpage) << 12) + index_of(vs_scheme, va, vs_top - 1) * 8;
          entry = dau_spoil(g_scheme, g_root, gpa, level, which, pages);
          index = dau_add_case(name, entry, pages);
          dau_load(index, va + 64'h18, PrivU, 1'b1, ctx, FaultGuest, first_table, 1'b1);
          dau_load(index, va + 64'h1018, PrivS, 1'b1, ctx, FaultGuest, first_table, 1'b1);
        end else begin
          va = 64'h1000_0000 + 64'(vs_region) * 64'h20_0000;
          ptb.map(g_scheme, g_root, 1'b0, gpa, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
          ptb.map(g_scheme, g_root, 1'b0, gpa + 64'h1000, data_ppn(Size4K), Size4K,
                  PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
          ptb.map(vs_scheme, vs_root, 1'b1, va, gpa >> 12, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
          ptb.map(vs_scheme, vs_root, 1'b1, va + 64'h1000, (gpa >> 12) + 1, Size4K, PteR | PteW | PteX | PteA | PteD,
                  2'd0);
          entry = dau_spoil(g_scheme, g_root, gpa, level, which, pages);
          index = dau_add_case(name, entry, pages);
          dau_load(index, va + 64'h18, PrivU, 1'b1, ctx, FaultGuest, gpa + 64'h18, 1'b0);
          dau_load(index, va + 64'h1018, PrivS, 1'b1, ctx, FaultGuest, gpa + 64'h1018, 1'b0);
        end
        region++;
        vs_region++;
      end
    end
    ptb.next_guest_page = saved_guest_page;
  endfunction

  function automatic string expected_text(wren_fault_e fault, logic [GpaWidth-1:0] gpa, bit implicit_access);
    if (fault == FaultGuest) return $sformatf("{guest-page-fault gpa %h implicit %0d}", gpa, implicit_access);
    return $sformatf("{%s}", fault_name(fault));
  endfunction

  // Compare each logged answer with the answer its case must get, and with the reference model
  function automatic void dau_check_answers();
    foreach (dau_lookups[i]) begin
      dau_lookup_t item = dau_lookups[i];
      string name = dau_case_names[item.index];
      string want = expected_text(item.fault, item.gpa, item.implicit_access);
      bit found = 1'b0;
      for (int k = 0; k < done_log[item.tile][item.port].size(); k++) begin
        lookup_done_t entry = done_log[item.tile][item.port][k];
        wren_result legal[$];
        wren_lookup_req_t asked = entry.req;
        asked.tag = item.req.tag;
        if (asked != item.req) continue;
        found = 1'b1;

        // Check that the model gives this answer and no other
        model.expected(item.tile, entry.req, entry.accepted, entry.answered, legal);
        if (legal.size() != 1 || legal[0].text() != want) begin
          string model_text = "";
          foreach (legal[j]) model_text = {model_text, " ", legal[j].text()};
          fail($sformatf("%s: the reference model gives {%s } for va %h, the case expects %s", name, model_text,
                         item.req.vaddr, want), "nonleaf_dau reference model");
        end else begin
          pass_check();
        end

        // Check the answer
        if (entry.rsp.fault != item.fault ||
            (item.fault == FaultGuest && (entry.rsp.gpa != item.gpa || entry.rsp.implicit_access != item.implicit_access))) begin
          fail($sformatf("%s: tile %0d port %s %s load va %h accepted in cycle %0d, answered in cycle %0d, expected %s seen %s",
                         name, item.tile, port_name(item.port), (item.req.priv == PrivU) ? "U-mode" : "S-mode",
                         item.req.vaddr, entry.accepted, entry.answered, want, rsp_text(entry.rsp)),
               "nonleaf_dau answer");
        end else begin
          pass_check();
        end
      end
      if (!found) fail($sformatf("%s: no answer logged for va %h on tile %0d", name, item.req.vaddr, item.tile));
    end
  endfunction

  // Fail every case whose walks read a table below its bad entry, once per case
  function automatic void dau_check_reads();
    bit reported[int];
    foreach (axi_watch_ar[i]) begin
      longint unsigned page = axi_watch_ar[i].addr >> 12;
      int index;
      if (!dau_page_case.exists(page)) continue;
      index = dau_page_case[page];
      if (reported.exists(index)) continue;
      reported[index] = 1'b1;
      fail($sformatf("%s: tile %0d read %h in cycle %0d, in a table below the bad entry at %h, expected no read below the faulting entry",
                     dau_case_names[index], axi_watch_ar[i].tile, axi_watch_ar[i].addr, axi_watch_ar[i].cycle,
                     dau_entry_addr[index]), "nonleaf_dau read below the entry");
    end
    for (int index = 0; index < dau_case_names.size(); index++) begin
      if (!reported.exists(index)) pass_check();
    end
    note($sformatf("%0d of %0d cases read no table below their bad entry", dau_case_names.size() - reported.size(),
                   dau_case_names.size()));
  endfunction

  task automatic test_nonleaf_dau();
    dau_lookups.delete();
    dau_case_names.delete();
    dau_entry_addr.delete();
    dau_page_case.delete();
    dau_single_stage(TbSv39, 16'h3a1);
    dau_single_stage(TbSv48, 16'h3a2);
    dau_g_stage(TbSv39x4, 14'h31);
    dau_g_stage(TbSv48x4, 14'h32);
    dau_nested(TbSv39, TbSv39x4, 14'h33, 1'b0);
    dau_nested(TbSv48, TbSv48x4, 14'h34, 1'b0);
    dau_nested(TbSv39, TbSv39x4, 14'h35, 1'b1);
    dau_nested(TbSv48, TbSv48x4, 14'h36, 1'b1);
    note($sformatf("%0d cases of a pointer with D, A or U set, %0d loads from U and S mode", dau_case_names.size(),
                   dau_lookups.size()));
    wait_drain();
    log_done = 1'b1;
    clear_logs();
    axi_watch_start();
    wait_idle("loads below pointers with reserved bits");
    axi_watch_on = 1'b0;
    note($sformatf("%0d AXI reads seen, checking the answers and the tables read", axi_watch_ar.size()));
    dau_check_answers();
    dau_check_reads();
    log_done = 1'b0;
    clear_logs();
  endtask

  // MXR and the implicit reads of VS-stage tables

  // Guests whose VS-stage tables below the root are execute-only at the G stage, and their pages with the
  // table entry that each lookup reads first below the root
  string mxr_names[$];
  wren_ctx_t mxr_ctx[$];
  int mxr_page_guest[$];
  logic [63:0] mxr_page_va[$];
  logic [63:0] mxr_page_gpa[$];
  bit mxr_page_late[$];

  function automatic void mxr_guest(tb_scheme_e vs_scheme, tb_scheme_e g_scheme, logic [VmidWidth-1:0] vmid,
                                    logic [AsidWidth-1:0] asid);
    longint unsigned g_root = ptb.new_root(g_scheme);
    longint unsigned vs_root;
    longint unsigned first_below;
    int top = levels_of(vs_scheme) - 1;
    int guest = mxr_names.size();
    int first_page = mxr_page_va.size();
    longint unsigned data_gpage = 64'h300000;
    wren_ctx_t ctx;
    ptb.set_guest(g_scheme, g_root);
    vs_root = ptb.new_guest_root();
    first_below = ptb.next_guest_page;
    ctx = nested_ctx(vs_scheme, g_scheme, vs_root, g_root, vmid);
    ctx.vsatp_asid = asid;
    mxr_names.push_back($sformatf("%s over %s", scheme_name(vs_scheme), scheme_name(g_scheme)));
    mxr_ctx.push_back(ctx);

    // Map three pages in each of four root regions, the last looked up only after MXR was set
    for (int region = 1; region <= 4; region++) begin
      for (int k = 0; k < 3; k++) begin
        logic [63:0] va = (64'(region) << (12 + 9 * top)) + 64'(k) * 64'h1000;
        ptb.map(vs_scheme, vs_root, 1'b1, va, data_gpage, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
        ptb.map(g_scheme, g_root, 1'b0, data_gpage << 12, data_ppn(Size4K), Size4K,
                PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
        mxr_page_guest.push_back(guest);
        mxr_page_va.push_back(va + 64'h20);
        mxr_page_late.push_back(k == 2);
        data_gpage++;
      end
    end

    // Make every VS-stage table below the root execute-only at the G stage
    for (longint unsigned page = first_below; page < ptb.next_guest_page; page++) begin
      setup_put(ptb.slot(g_scheme, g_root, 1'b0, page << 12, 0),
                make_pte(ptb.guest_frame[page], PteV | PteX | PteU | PteA | PteD, 2'd0));
    end

    // Name the entry of the first table below the root that each lookup reads
    for (int i = first_page; i < mxr_page_va.size(); i++) begin
      logic [63:0] root_entry = mem.read(ptb.table_base(vs_root, 1'b1) + index_of(vs_scheme, mxr_page_va[i], top) * 8);
      mxr_page_gpa.push_back((64'(pte_ppn(root_entry)) << 12) + index_of(vs_scheme, mxr_page_va[i], top - 1) * 8);
    end
  endfunction

  // Queue every access of every page from every tile, under one MXR value
  function automatic void mxr_phase(bit mxr, bit with_late);
    foreach (mxr_page_va[i]) begin
      wren_ctx_t ctx = mxr_ctx[mxr_page_guest[i]];
      if (mxr_page_late[i] && !with_late) continue;
      ctx.mxr = mxr;
      for (int t = 0; t < NumTiles; t++) begin
        wren_lookup_req_t req = make_req(mxr_page_va[i], AccLoad, PrivU, ctx);
        req.virt = 1'b1;
        lookup(t, PortData0, req);
        req.access = AccHlvx;
        lookup(t, PortData0, req);
        req.access = AccStore;
        lookup(t, PortData1, req);
        req.access = AccExec;
        lookup(t, PortInst, req);
      end
    end
  endfunction

  // Page of a logged answer, or -1
  function automatic int mxr_page_of(wren_lookup_req_t req);
    foreach (mxr_page_va[i]) begin
      if (mxr_page_va[i] == req.vaddr && mxr_ctx[mxr_page_guest[i]].hgatp_ppn == req.ctx.hgatp_ppn) return i;
    end
    return -1;
  endfunction

  // Check every logged answer of a phase, then clear the logs
  function automatic void mxr_check(string phase);
    int answers = 0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < done_log[t][p].size(); k++) begin
          lookup_done_t entry = done_log[t][p][k];
          int page = mxr_page_of(entry.req);
          logic [GpaWidth-1:0] gpa;
          answers++;
          if (page < 0) begin
            fail($sformatf("%s: tile %0d port %s answered va %h, which no case looked up", phase, t, port_name(p),
                           entry.req.vaddr));
            continue;
          end
          gpa = GpaWidth'(mxr_page_gpa[page]);
          if (entry.rsp.fault != FaultGuest || entry.rsp.gpa != gpa || !entry.rsp.implicit_access) begin
            fail($sformatf("%s, %s: tile %0d port %s VU-mode %s va %h with MXR %0d accepted in cycle %0d, answered in cycle %0d, expected %s seen %s",
                           mxr_names[mxr_page_guest[page]], phase, t, port_name(p), access_name(entry.req.access),
                           entry.req.vaddr, entry.req.ctx.mxr, entry.accepted, entry.answered,
                           expected_text(FaultGuest, gpa, 1'b1), rsp_text(entry.rsp)),
                 $sformatf("mxr_implicit answer, %s", phase));
          end else begin
            pass_check();
          end
        end
      end
    end
    note($sformatf("%s: %0d answers checked", phase, answers));
    clear_logs();
  endfunction

  task automatic test_mxr_implicit();
    mxr_guest(TbSv39, TbSv39x4, 14'h41, 16'h41);
    mxr_guest(TbSv48, TbSv48x4, 14'h42, 16'h42);
    wait_drain();
    log_done = 1'b1;
    clear_logs();
    note("loads, stores, fetches and HLVX from VU mode with MXR 0");
    mxr_phase(1'b0, 1'b0);
    wait_idle("lookups with MXR 0");
    mxr_check("first MXR 0 phase");
    note("the same with MXR 1");
    mxr_phase(1'b1, 1'b0);
    wait_idle("lookups with MXR 1");
    mxr_check("MXR 1 phase");
    note("the same with MXR 0 again, and pages under the same tables not looked up before");
    mxr_phase(1'b0, 1'b1);
    wait_idle("lookups with MXR 0 after MXR 1");
    mxr_check("second MXR 0 phase");
    log_done = 1'b0;
  endtask

  // One-shot L2 fault injection

  localparam logic [11:0] InjectRegArm = 12'h088;

  function automatic logic [11:0] record_status_reg(int record);
    return 12'(12'h100 + 8 * record);
  endfunction

  // Fill the armed tile's slice with walks whose leaf data returns in consecutive cycles, and check one flip and
  // one report
  task automatic inject_round(wren_tb_space sp, int armed, bit double_bit, bit after_drain, ref int next_page);
    int record = double_bit ? int'(ErrL2Double) : int'(ErrL2Single);
    int other = double_bit ? int'(ErrL2Single) : int'(ErrL2Double);
    int arm_bit = double_bit ? 4 : 5;
    string target = double_bit ? "L2_DOUBLE" : "L2_SINGLE";
    string how = after_drain ? "the first walks after the AXI drain interval" : "walks on a quiet cluster";
    int pages[$];
    int requester[$];
    longint unsigned leaves[longint unsigned];
    longint unsigned leaf_cycles[$];
    logic [31:0] data;
    bit adjacent = 1'b0;

    // Pick pages homed on the armed tile, two for each data port of every tile
    for (int t = 0; t < NumTiles; t++) begin
      for (int n = 0; n < 4; n++) begin
        while (next_page < sp.page_va.size() && home_of(sp.page_va[next_page], '0) != armed) next_page++;
        if (next_page >= sp.page_va.size()) $fatal(1, "l2_inject_once ran out of pages homed on tile %0d", armed);
        pages.push_back(next_page);
        requester.push_back(t);
        leaves[sp.leaf_of(next_page)] = 1;
        next_page++;
      end
    end

    note($sformatf("arming %s on tile %0d, then %0d misses to its slice filled by %s", target, armed, pages.size(),
                   how));
    write_reg(armed, InjectRegArm, 32'h1 << arm_bit);
    axi_watch_start();
    foreach (pages[i]) lookup(requester[i], PortData0 + i % 2, make_req(sp.addr_in(pages[i]), AccLoad, PrivS, sp.ctx()));

    // Hold the read data from the first leaf read until 60 cycles pass without another, longer than a read
    // takes, so that the leaf data of the walks returns in consecutive cycles
    begin
      int seen = 0;
      int leaf_reads = 0;
      longint unsigned last_leaf = 0;
      bit holding = 1'b0;
      bit released = 1'b0;
      while (!idle()) begin
        while (seen < axi_watch_ar.size()) begin
          if (axi_watch_ar[seen].tile == armed && leaves.exists(axi_watch_ar[seen].addr)) begin
            leaf_reads++;
            last_leaf = cycle;
          end
          seen++;
        end
        if (!holding && !released && leaf_reads > 0) begin
          r_stall_pct[armed] = 100;
          holding = 1'b1;
        end
        if (holding && cycle - last_leaf > 60) begin
          r_stall_pct[armed] = 0;
          holding = 1'b0;
          released = 1'b1;
          note($sformatf("tile %0d read data released after %0d leaf reads", armed, leaf_reads));
        end
        step(1);
      end
      r_stall_pct[armed] = 0;
    end
    wait_idle("misses to the armed slice");
    axi_watch_on = 1'b0;

    // Check that two walks read their leaves in consecutive cycles, so that their fills met
    foreach (axi_watch_r[i]) begin
      if (axi_watch_r[i].tile == armed && leaves.exists(axi_watch_r[i].addr)) leaf_cycles.push_back(axi_watch_r[i].cycle);
    end
    leaf_cycles.sort();
    for (int i = 1; i < leaf_cycles.size(); i++) if (leaf_cycles[i] == leaf_cycles[i - 1] + 1) adjacent = 1'b1;
    note($sformatf("tile %0d leaf reads answered in cycles %p", armed, leaf_cycles));
    if (!adjacent) begin
      fail($sformatf("%s: no two walks on tile %0d read their leaves in consecutive cycles (%p), so the fills did not meet",
                     target, armed, leaf_cycles), "l2_inject_once fills in consecutive cycles");
    end else begin
      pass_check();
    end

    // Check that the arm bit cleared
    read_reg(armed, InjectRegArm, data);
    if (data[arm_bit]) begin
      fail($sformatf("%s: tile %0d RAS_INJECT reads %h in cycle %0d after %0d fills, expected bit %0d clear", target,
                     armed, data, cycle, pages.size(), arm_bit), "l2_inject_once arm bit");
    end else begin
      pass_check();
    end

    // Read every filled page once from a tile whose L1 does not hold it
    foreach (pages[i]) begin
      lookup((requester[i] + 1) % NumTiles, PortData1 - i % 2, make_req(sp.addr_in(pages[i]), AccLoad, PrivS, sp.ctx()));
    end
    wait_idle("one read of every filled page");
    step(10);

    // Check one report in the target's record and none in the other's
    read_reg(armed, record_status_reg(record), data);
    note($sformatf("tile %0d %s record %h", armed, target, data));
    if (!data[0] || data[31:16] != 16'd1) begin
      fail($sformatf("%s: tile %0d record %0d reads %h in cycle %0d after one arm and one read of each of %0d filled pages, expected valid with count 1, seen valid %0d count %0d",
                     target, armed, record, data, cycle, pages.size(), data[0], data[31:16]),
           $sformatf("l2_inject_once %s record count", target));
    end else begin
      pass_check();
    end
    read_reg(armed, record_status_reg(other), data);
    if (data[0]) begin
      fail($sformatf("%s: tile %0d record %0d of the other L2 target reads %h, expected clear", target, armed, other,
                     data), "l2_inject_once other record");
    end else begin
      pass_check();
    end
    write_reg(armed, record_status_reg(record), 32'h1);
    write_reg(armed, record_status_reg(other), 32'h1);
  endtask

  task automatic test_l2_inject_once();
    wren_tb_space sp = new(TbSv39, 16'h4c1);
    int armed = NumTiles - 1;
    bit double_first = seed[0];
    int next_page = 0;
    for (int i = 0; i < 160 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));

    // The seed picks the target armed at power-on
    inject_round(sp, armed, double_first, 1'b1, next_page);
    inject_round(sp, armed, !double_first, 1'b0, next_page);
  endtask

  // Unused fields of invalidation messages

  localparam int InvKinds = 10;

  bit fields_on = 1'b0;
  longint unsigned fields_seen[InvKinds];

  function automatic string inv_kind_name(int kind);
    case (kind)
      0: return "request";
      1: return "cancel";
      2: return "broadcast";
      3: return "repeat of a broadcast";
      4: return "acknowledgement";
      5: return "release";
      6: return "count";
      7: return "done";
      8: return "epoch query";
      default: return "query reply";
    endcase
  endfunction

  // Kind of a message in the protocol's table, or -1 for an unknown type
  function automatic int inv_kind(wren_inv_msg_t inv);
    case (inv.msg)
      InvRequest: return 0;
      InvCancel: return 1;
      InvBroadcast: return inv.bcast ? 2 : 3;
      InvAck: return 4;
      InvRelease: return inv.hold ? 6 : 5;
      InvDone: return 7;
      InvQuery: return inv.bcast ? 8 : 9;
      default: return -1;
    endcase
  endfunction

  // Fields after msg, dst and bcast, and the ones each kind of message uses (Protocol rules, rule 1)
  localparam int InvFields = 14;
  localparam int FieldSrc = 0;
  localparam int FieldSlot = 1;
  localparam int FieldReqnum = 2;
  localparam int FieldResend = 3;
  localparam int FieldOrigin = 4;
  localparam int FieldGlobal = 5;
  localparam int FieldSync = 6;
  localparam int FieldHold = 7;
  localparam int FieldCount = 8;
  localparam int FieldEpochValid = 9;
  localparam int FieldStatus = 10;
  localparam int FieldEpoch = 11;
  localparam int FieldTiming = 12;
  localparam int FieldOp = 13;

  function automatic string inv_field_name(int field);
    case (field)
      FieldSrc: return "src";
      FieldSlot: return "slot";
      FieldReqnum: return "reqnum";
      FieldResend: return "resend";
      FieldOrigin: return "origin";
      FieldGlobal: return "global_inv";
      FieldSync: return "sync";
      FieldHold: return "hold";
      FieldCount: return "count";
      FieldEpochValid: return "epoch_valid";
      FieldStatus: return "status";
      FieldEpoch: return "epoch";
      FieldTiming: return "timing";
      default: return "op";
    endcase
  endfunction

  function automatic logic [InvFields-1:0] inv_fields_used(int kind);
    logic [InvFields-1:0] used = '0;
    case (kind)
      0: begin
        used[FieldSrc] = 1'b1;
        used[FieldSlot] = 1'b1;
        used[FieldReqnum] = 1'b1;
        used[FieldResend] = 1'b1;
        used[FieldOrigin] = 1'b1;
        used[FieldGlobal] = 1'b1;
        used[FieldSync] = 1'b1;
        used[FieldOp] = 1'b1;
      end
      1: begin
        used[FieldSrc] = 1'b1;
        used[FieldSlot] = 1'b1;
        used[FieldReqnum] = 1'b1;
      end
      2, 3: begin
        used[FieldEpoch] = 1'b1;
        used[FieldOrigin] = 1'b1;
        used[FieldSlot] = 1'b1;
        used[FieldReqnum] = 1'b1;
        used[FieldGlobal] = 1'b1;
        used[FieldSync] = 1'b1;
        used[FieldTiming] = 1'b1;
        used[FieldOp] = 1'b1;
      end
      4: begin
        used[FieldSrc] = 1'b1;
        used[FieldEpoch] = 1'b1;
        used[FieldHold] = 1'b1;
      end
      5: begin
        used[FieldSrc] = 1'b1;
        used[FieldEpoch] = 1'b1;
        used[FieldCount] = 1'b1;
      end
      6: begin
        used[FieldSrc] = 1'b1;
        used[FieldEpoch] = 1'b1;
        used[FieldHold] = 1'b1;
        used[FieldCount] = 1'b1;
      end
      7: begin
        used[FieldSlot] = 1'b1;
        used[FieldReqnum] = 1'b1;
        used[FieldSync] = 1'b1;
        used[FieldStatus] = 1'b1;
        used[FieldEpoch] = 1'b1;
        used[FieldOp] = 1'b1;
      end
      8: begin
        used[FieldSrc] = 1'b1;
        used[FieldReqnum] = 1'b1;
      end
      default: begin
        used[FieldSrc] = 1'b1;
        used[FieldEpochValid] = 1'b1;
        used[FieldEpoch] = 1'b1;
      end
    endcase
    return used;
  endfunction

  // Value of one field, as hexadecimal text, or an empty string when it is zero
  function automatic string inv_field_value(wren_inv_msg_t inv, int field);
    case (field)
      FieldSrc: return (inv.src != 0) ? $sformatf("%h", inv.src) : "";
      FieldSlot: return (inv.slot != 0) ? $sformatf("%h", inv.slot) : "";
      FieldReqnum: return (inv.reqnum != 0) ? $sformatf("%h", inv.reqnum) : "";
      FieldResend: return (inv.resend != 0) ? $sformatf("%h", inv.resend) : "";
      FieldOrigin: return (inv.origin != 0) ? $sformatf("%h", inv.origin) : "";
      FieldGlobal: return (inv.global_inv != 0) ? $sformatf("%h", inv.global_inv) : "";
      FieldSync: return (inv.sync != 0) ? $sformatf("%h", inv.sync) : "";
      FieldHold: return (inv.hold != 0) ? $sformatf("%h", inv.hold) : "";
      FieldCount: return (inv.count != 0) ? $sformatf("%h", inv.count) : "";
      FieldEpochValid: return (inv.epoch_valid != 0) ? $sformatf("%h", inv.epoch_valid) : "";
      FieldStatus: return (inv.status != 0) ? $sformatf("%h", inv.status) : "";
      FieldEpoch: return (inv.epoch != 0) ? $sformatf("%h", inv.epoch) : "";
      FieldTiming: return (inv.timing != 0) ? $sformatf("%h", inv.timing) : "";
      default: return (inv.op != 0) ? $sformatf("%h", inv.op) : "";
    endcase
  endfunction

  // Check one flit against the fields its message uses
  function automatic void check_inv_fields(int tile, wren_inv_msg_t inv);
    int kind = inv_kind(inv);
    logic [InvFields-1:0] used;
    bit clean = 1'b1;
    if (kind < 0) begin
      fail($sformatf("link into tile %0d, cycle %0d: invalidation flit of unknown type %0d", tile, cycle, inv.msg),
           "inv_unused_fields unknown type");
      return;
    end
    fields_seen[kind]++;
    used = inv_fields_used(kind);
    for (int field = 0; field < InvFields; field++) begin
      string value = inv_field_value(inv, field);
      if (used[field] || value == "") continue;
      clean = 1'b0;
      fail($sformatf("link into tile %0d, cycle %0d: %s from tile %0d to tile %0d carries %s %s, expected 0 (epoch %h slot %0d request %0d)",
                     tile, cycle, inv_kind_name(kind), inv.src, inv.dst, inv_field_name(field), value, inv.epoch,
                     inv.slot, inv.reqnum), $sformatf("inv_unused_fields %s %s", inv_kind_name(kind),
                                                      inv_field_name(field)));
    end

    // Check the broadcast flag of the message's row
    if (kind != 2 && kind != 8 && inv.bcast) begin
      clean = 1'b0;
      fail($sformatf("link into tile %0d, cycle %0d: %s from tile %0d has bcast set", tile, cycle, inv_kind_name(kind),
                     inv.src), "inv_unused_fields bcast");
    end
    if (clean) pass_check();
  endfunction

  // Check every invalidation flit that a tile takes from its link, from the power-on reset on
  for (genvar t = 0; t < NumTiles; t++) begin : g_inv_fields
    always @(posedge clk_i) begin
      if (fields_on || (cycle < 8 && test_name == "inv_unused_fields")) begin
        fields_on = 1'b1;
        if (tb_top.ring_flits[(t + NumTiles - 1) % NumTiles].inv_valid && tb_top.link_ready[t] &&
            tb_top.link_ready[(t + NumTiles - 1) % NumTiles]) begin
          check_inv_fields(t, tb_top.ring_flits[(t + NumTiles - 1) % NumTiles].inv);
        end
      end
    end
  end

  // Hold one nested walk with a stream of fences of its guest, so that releases and counts are sent
  task automatic fields_hold(int walker, int requester, int origin);
    logic [VmidWidth-1:0] vmid = 14'h51;
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    wren_ctx_t ctx;
    logic [63:0] homed[$];
    int rounds = 0;
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root, g_root, vmid);
    for (int i = 0; i < 64; i++) begin
      logic [63:0] va = 64'h7000_0000 + 64'(i) * 64'h20_0000;
      logic [63:0] page = 64'hb0000 + 64'(i) * 64'h200;
      ptb.map(TbSv39, vs_root, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, g_root, 1'b0, page << 12, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD,
              2'd0);
      if (home_of(va, vmid) == walker) homed.push_back(va);
    end
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 60;
      rd_lat_max[t] = 80;
      write_reg(t, 12'h048, 32'h1);
    end

    // Walk cold pages until a release and a count have crossed the ring
    log_done = 1'b1;
    foreach (homed[i]) begin
      longint unsigned start = cycle;
      if (rounds == 4 || (fields_seen[5] != 0 && fields_seen[6] != 0)) break;
      rounds++;
      note($sformatf("hold round %0d: guest page %h walked cold on tile %0d for tile %0d, fences of VMID %h from tile %0d",
                     rounds, homed[i], walker, requester, vmid, origin));
      clear_logs();
      lookup(requester, PortData0, guest_req(homed[i] + 64'h28, AccLoad, ctx));
      while (done_log[requester][PortData0].size() == 0 && cycle - start < 200000) begin
        if (fence_q[origin].size() == 0 && !fence_busy[origin]) begin
          fence_q[origin].push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, vmid));
        end
        step(1);
      end
      wait_idle("the fence stream");
      note($sformatf("hold round %0d: answered after %0d cycles, %0d releases and %0d counts seen so far", rounds,
                     cycle - start, fields_seen[5], fields_seen[6]));
    end
    clear_logs();
    log_done = 1'b0;
    for (int t = 0; t < NumTiles; t++) write_reg(t, 12'h048, 32'(Cfg.walk_restart_limit));
  endtask

  task automatic test_inv_unused_fields();
    int last = NumTiles - 1;
    int next = 1 % NumTiles;
    wait_drain();
    note($sformatf("power-on done, %0d queries, %0d replies, %0d broadcasts and %0d acknowledgements checked",
                   fields_seen[8], fields_seen[9], fields_seen[2], fields_seen[4]));

    note("local fences: full, by address, by ASID, by VMID");
    fence_q[next].push_back(full_fence());
    fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b1, 64'h1234_5000, 1'b0, '0, '0));
    fence_q[last].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, 16'h55, '0));
    fence_q[next].push_back(make_fence(FenceHfenceVvma, 1'b0, '0, 1'b1, 16'h56, 14'h57));
    fence_q[last].push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, 14'h57));
    wait_idle("local fences");

    note("global invalidates from the command port, and inbound cluster invalidates");
    cmd_q[next].push_back(full_fence());
    cmd_q[0].push_back(make_fence(FenceHfenceGvma, 1'b1, 64'h8_0000_0000, 1'b1, '0, 14'h58));
    cluster_in_q[last].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, 16'h59, '0));
    cluster_in_q[0].push_back(full_fence());
    wait_idle("global and inbound invalidates");
    cmd_q[last].push_back(make_fence(FenceSfenceVma, 1'b1, 64'h4321_0000, 1'b1, 16'h5a, '0));
    cluster_in_q[next].push_back(make_fence(FenceHfenceVvma, 1'b1, 64'h2000, 1'b1, 16'h5b, 14'h5c));
    fence_q[0].push_back(full_fence());
    wait_idle("concurrent invalidates");

    note("a walk held against a fence stream, for releases and counts");
    fields_hold(1 % NumTiles, last, next);

    // Report what was seen, and require every message that the run must produce
    for (int kind = 0; kind < InvKinds; kind++) begin
      note($sformatf("%0d %s flits checked", fields_seen[kind], inv_kind_name(kind)));
      if (kind == 1 || kind == 3) continue;
      if (fields_seen[kind] == 0) begin
        fail($sformatf("no %s crossed a link, so its fields were not checked", inv_kind_name(kind)),
             "inv_unused_fields message not seen");
      end
    end
  endtask

  // SHOOTDOWN counter

  localparam int CounterShootdown = 15;

  longint unsigned fence_take_cycle[MaxTiles];
  longint unsigned inbound_take_cycle[MaxTiles];

  // Note the cycle of each fence and inbound invalidate handshake
  for (genvar t = 0; t < NumTiles; t++) begin : g_sdn_takes
    always @(posedge clk_i) begin
      if (rst_no[t] && tb_top.g_tile[t].fence_valid && tb_top.g_tile[t].fence_ready) fence_take_cycle[t] = cycle;
      if (rst_no[t] && tb_top.g_tile[t].cluster_in_valid && tb_top.g_tile[t].cluster_in_ready) begin
        inbound_take_cycle[t] = cycle;
      end
    end
  end

  // A fence by ASID and an inbound invalidate taken a number of cycles apart, two shootdowns
  task automatic sdn_count_pair(int tile, int unsigned apart);
    longint unsigned count_before;
    longint unsigned count_after;
    longint unsigned distance;
    fence_take_cycle[tile] = 0;
    inbound_take_cycle[tile] = 0;
    read_counter(tile, CounterShootdown, count_before);
    note($sformatf("tile %0d: a fence by ASID and an inbound invalidate %0d cycles apart, SHOOTDOWN at %0d", tile,
                   apart, count_before));
    @(negedge clk_i);
    fence_q[tile].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, 16'h61, '0));
    if (apart > 0) begin
      step(apart);
      @(negedge clk_i);
    end
    cluster_in_q[tile].push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, 14'h62));
    wait_idle("the two shootdowns");
    step(10);
    read_counter(tile, CounterShootdown, count_after);
    distance = (inbound_take_cycle[tile] > fence_take_cycle[tile]) ? inbound_take_cycle[tile] - fence_take_cycle[tile] :
        fence_take_cycle[tile] - inbound_take_cycle[tile];
    note($sformatf("tile %0d: fence taken in cycle %0d, inbound invalidate in cycle %0d, SHOOTDOWN now %0d", tile,
                   fence_take_cycle[tile], inbound_take_cycle[tile], count_after));
    if (fence_take_cycle[tile] == 0 || inbound_take_cycle[tile] == 0 || distance != longint'(apart)) begin
      fail($sformatf("tile %0d: the fence was taken in cycle %0d and the inbound invalidate in cycle %0d, expected %0d cycles apart",
                     tile, fence_take_cycle[tile], inbound_take_cycle[tile], apart), "shootdown_count takes");
    end else begin
      pass_check();
    end
    if (count_after - count_before != 2) begin
      fail($sformatf("tile %0d: SHOOTDOWN rose by %0d for a fence and an inbound invalidate taken in cycles %0d and %0d, expected 2",
                     tile, count_after - count_before, fence_take_cycle[tile], inbound_take_cycle[tile]),
           $sformatf("shootdown_count %0d cycles apart", apart));
    end else begin
      pass_check();
    end
  endtask

  task automatic test_shootdown_count();
    int tiles [2] = '{NumTiles - 1, 0};
    wait_drain();
    foreach (tiles[i]) begin
      sdn_count_pair(tiles[i], 0);
      sdn_count_pair(tiles[i], 40);
    end
  endtask
