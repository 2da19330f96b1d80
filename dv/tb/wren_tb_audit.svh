// Identifier widths, nested page sizes and the cluster port

  localparam logic [63:0] AuditFlags = PteR | PteW | PteX | PteA | PteD;
  localparam logic [63:0] AuditGFlags = PteR | PteW | PteX | PteU | PteA | PteD;
  localparam int unsigned AuditPages = 8;
  localparam int AuditRecordUnexpected = 13;

  // Look up one address from every tile and port
  function automatic void audit_touch(logic [63:0] va, bit virt, wren_ctx_t ctx);
    for (int t = 0; t < NumTiles; t++) begin
      wren_lookup_req_t req = make_req(va, AccLoad, PrivS, ctx);
      req.virt = virt;
      lookup(t, PortData0, req);
      req.access = AccStore;
      lookup(t, PortData1, req);
      req.access = AccExec;
      lookup(t, PortInst, req);
    end
  endfunction

  // Full-width ASIDs and VMIDs

  // Contexts that differ only in the top bit of their ASID or VMID
  localparam int unsigned AuditContexts = 9;
  wren_ctx_t audit_ctx[AuditContexts];
  bit audit_virt[AuditContexts];
  string audit_name[AuditContexts];

  // Frame each context must return for each page, and the one tile bound to it (-1 for every tile)
  longint unsigned audit_frame[AuditContexts][AuditPages];
  int audit_bound[AuditContexts][AuditPages];

  function automatic int audit_ctx_of(wren_lookup_req_t req);
    for (int c = 0; c < AuditContexts; c++) begin
      if (req.virt == audit_virt[c] && req.ctx == audit_ctx[c]) return c;
    end
    return -1;
  endfunction

  // Check every logged answer against the frame of its own context
  function automatic void audit_check_frames(string what);
    int checked = 0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        foreach (done_log[t][p][n]) begin
          lookup_done_t entry = done_log[t][p][n];
          int c = audit_ctx_of(entry.req);
          int page = int'((entry.req.vaddr[31:0] - 32'h5000_0000) >> 12);
          if (c < 0 || page < 0 || page >= AuditPages) begin
            fail($sformatf("%s: answer to an unknown lookup %s", what, req_text(entry.req)));
            continue;
          end
          if (audit_bound[c][page] >= 0 && audit_bound[c][page] != t) continue;
          checked++;
          if (entry.rsp.fault != FaultNone || 64'(entry.rsp.ppn) != audit_frame[c][page]) begin
            fail($sformatf("%s: tile %0d port %s, %s page %0d accepted %0d, expected {ok ppn %h} seen %s", what, t,
                           port_name(p), audit_name[c], page, entry.accepted, audit_frame[c][page],
                           rsp_text(entry.rsp)), "translation of a full-width identifier");
          end else begin
            pass_check();
          end
        end
      end
    end
    note($sformatf("%s: %0d answers checked against the frame of their own context", what, checked));
    clear_logs();
  endfunction

  // Look every page of every context up, one context at a time, so that each context's lookups meet the
  // entries that its partner left in the L1s, the slices and the walk caches
  task automatic audit_sweep(string what);
    log_done = 1'b1;
    clear_logs();
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < AuditContexts; k++) begin
        int c = (pass == 0) ? k : AuditContexts - 1 - k;
        for (int i = 0; i < AuditPages; i++) begin
          audit_touch(64'h5000_0000 + 64'(i) * 64'h1000 + 64'h30, audit_virt[c], audit_ctx[c]);
        end
        wait_idle($sformatf("%s, %s", what, audit_name[c]));
      end
    end
    log_done = 1'b0;
    audit_check_frames(what);
  endtask

  // Move every page of a context, or one page, to new frames through its leaf entries
  function automatic void audit_move(int c, int page, longint unsigned leaf[AuditPages], bit g_leaf, int bound);
    for (int i = 0; i < AuditPages; i++) begin
      if (page >= 0 && i != page) continue;
      audit_frame[c][i] = data_ppn(Size4K);
      mem.store(leaf[i], make_pte(audit_frame[c][i], (g_leaf ? AuditGFlags : AuditFlags) | PteV, 2'd0));
      audit_bound[c][i] = bound;
    end
  endfunction

  task automatic audit_fence(string what, int tile, bit command, wren_fence_req_t op);
    bit done;
    note($sformatf("%s from tile %0d (%s)", what, tile, command ? "global invalidate" : "local fence"));
    if (command) cmd_q[tile].push_back(op);
    else fence_q[tile].push_back(op);
    wait_complete(what, tile, command, FailLimit, done);
    if (done) expect_status(what, tile, command ? cmd_status[tile] : fence_status[tile], StatusOk);
  endtask

  task automatic test_audit_ids();
    wren_tb_space spaces[4];
    logic [AsidWidth-1:0] asids [4] = '{16'h0123, 16'h8123, 16'h7fff, 16'hffff};
    logic [VmidWidth-1:0] vmids [2] = '{14'h0015, 14'h2015};
    longint unsigned g_root [2];
    longint unsigned vs_root [2];
    longint unsigned s_leaf[4][AuditPages];
    longint unsigned g_leaf[2][4][AuditPages];
    longint unsigned vs_leaf[AuditPages];
    longint unsigned gpa_base [2] = '{64'h9000_0000, 64'h9800_0000};
    longint unsigned regions [4] = '{64'h9000_0000, 64'h9800_0000, 64'h9c00_0000, 64'h5000_0000};
    longint unsigned frame_of[2][4][AuditPages];
    longint unsigned gpage_frames[longint unsigned];
    wren_ctx_t ctx;
    int last = NumTiles - 1;

    // Build four single-stage spaces at the same addresses, with ASIDs that differ only in bit 15
    for (int s = 0; s < 4; s++) begin
      spaces[s] = new(TbSv39, asids[s]);
      spaces[s].next_va = 64'h5000_0000;
      for (int i = 0; i < AuditPages; i++) begin
        void'(spaces[s].add_next(data_ppn(Size4K), Size4K, AuditFlags, 2'd0));
        s_leaf[s][i] = spaces[s].leaf_of(i);
      end
      audit_ctx[s] = spaces[s].ctx();
      audit_virt[s] = 1'b0;
      audit_name[s] = $sformatf("ASID %h", asids[s]);
      for (int i = 0; i < AuditPages; i++) audit_frame[s][i] = spaces[s].page_ppn[i];
    end

    // Build two guests whose VMIDs differ only in bit 13, with VS tables for two ASIDs in the first one's
    // G stage, and map the same guest tables in the second one's. The G stage alone is looked up at the
    // addresses of the other contexts, and the VS stage maps them to three other guest regions.
    for (int g = 0; g < 2; g++) g_root[g] = ptb.new_root(TbSv39x4);
    ptb.set_guest(TbSv39x4, g_root[0]);
    vs_root[0] = ptb.new_guest_root();
    vs_root[1] = ptb.new_guest_root();
    for (int i = 0; i < AuditPages; i++) begin
      logic [63:0] va = 64'h5000_0000 + 64'(i) * 64'h1000;
      for (int v = 0; v < 2; v++) ptb.map(TbSv39, vs_root[v], 1'b1, va, (gpa_base[v] + va - 64'h5000_0000) >> 12,
                                          Size4K, AuditFlags, 2'd0);
      vs_leaf[i] = ptb.leaf_addr(TbSv39, vs_root[1], 1'b1, va, 0);
    end
    gpage_frames = ptb.guest_frame;
    foreach (gpage_frames[gpage]) begin
      ptb.map(TbSv39x4, g_root[1], 1'b0, gpage << 12, gpage_frames[gpage], Size4K, AuditGFlags, 2'd0);
    end
    for (int g = 0; g < 2; g++) begin
      for (int region = 0; region < 4; region++) begin
        for (int i = 0; i < AuditPages; i++) begin
          logic [63:0] gpa = regions[region] + 64'(i) * 64'h1000;
          frame_of[g][region][i] = data_ppn(Size4K);
          ptb.map(TbSv39x4, g_root[g], 1'b0, gpa, frame_of[g][region][i], Size4K, AuditGFlags, 2'd0);
          g_leaf[g][region][i] = ptb.leaf_addr(TbSv39x4, g_root[g], 1'b0, gpa, 0);
        end
      end
    end

    // List the guest contexts: the G stage alone under each VMID, then both stages
    for (int g = 0; g < 2; g++) begin
      ctx = nested_ctx(TbSv39, TbSv39x4, vs_root[0], g_root[g], vmids[g]);
      ctx.vsatp_mode = SatpModeBare;
      ctx.vsatp_asid = '0;
      ctx.vsatp_ppn = '0;
      audit_ctx[4 + g] = ctx;
      audit_virt[4 + g] = 1'b1;
      audit_name[4 + g] = $sformatf("G stage VMID %h", vmids[g]);
    end
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root[0], g_root[0], vmids[0]);
    ctx.vsatp_asid = 16'h0031;
    audit_ctx[6] = ctx;
    audit_name[6] = "VS ASID 0031 VMID 0015";
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root[1], g_root[0], vmids[0]);
    ctx.vsatp_asid = 16'h8031;
    audit_ctx[7] = ctx;
    audit_name[7] = "VS ASID 8031 VMID 0015";
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root[0], g_root[1], vmids[1]);
    ctx.vsatp_asid = 16'h0031;
    audit_ctx[8] = ctx;
    audit_name[8] = "VS ASID 0031 VMID 2015";
    for (int c = 6; c < 9; c++) audit_virt[c] = 1'b1;

    // Work out each guest context's frames through its G stage
    for (int i = 0; i < AuditPages; i++) begin
      for (int c = 0; c < AuditContexts; c++) audit_bound[c][i] = -1;
      audit_frame[4][i] = frame_of[0][3][i];
      audit_frame[5][i] = frame_of[1][3][i];
      audit_frame[6][i] = frame_of[0][0][i];
      audit_frame[7][i] = frame_of[0][1][i];
      audit_frame[8][i] = frame_of[1][0][i];
    end
    wait_drain();
    ptb.who = "store";

    note("every context at the same addresses, one context at a time, from every tile and port");
    audit_sweep("first sweep");

    // Move the pages of one of each pair and fence by its identifier
    note("pages of ASID 8123 moved, fenced by ASID on tile 0");
    audit_move(1, -1, s_leaf[1], 1'b0, 0);
    audit_fence("SFENCE.VMA of ASID 8123", 0, 1'b0, make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, 16'h8123, '0));
    audit_sweep("after the fence of ASID 8123");

    note($sformatf("page 3 of ASID 0123 moved, fenced by address and ASID from tile %0d", last));
    audit_move(0, 3, s_leaf[0], 1'b0, last);
    audit_fence("SFENCE.VMA of ASID 0123 at page 3", last, 1'b0,
                make_fence(FenceSfenceVma, 1'b1, 64'h5000_3000, 1'b1, 16'h0123, '0));
    audit_sweep("after the fence of page 3 of ASID 0123");

    note("pages of ASID ffff moved, global invalidate by ASID");
    audit_move(3, -1, s_leaf[3], 1'b0, -1);
    audit_fence("global SFENCE.VMA of ASID ffff", last, 1'b1, make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, 16'hffff,
                                                                         '0));
    audit_sweep("after the global invalidate of ASID ffff");

    note("G-stage frames of VMID 2015 moved, HFENCE.GVMA by VMID on tile 1");
    audit_move(5, -1, g_leaf[1][3], 1'b1, 1 % NumTiles);
    audit_move(8, -1, g_leaf[1][0], 1'b1, 1 % NumTiles);
    audit_fence("HFENCE.GVMA of VMID 2015", 1 % NumTiles, 1'b0,
                make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, 14'h2015));
    audit_sweep("after the fence of VMID 2015");

    note("VS leaves of ASID 8031 moved to other guest pages, global HFENCE.VVMA by VMID and ASID");
    for (int i = 0; i < AuditPages; i++) begin
      mem.store(vs_leaf[i], make_pte((64'h9c00_0000 >> 12) + 64'(i), AuditFlags | PteV, 2'd0));
      audit_frame[7][i] = frame_of[0][2][i];
      audit_bound[7][i] = -1;
    end
    audit_fence("global HFENCE.VVMA of ASID 8031 in VMID 0015", 0, 1'b1,
                make_fence(FenceHfenceVvma, 1'b0, '0, 1'b1, 16'h8031, 14'h0015));
    audit_sweep("after the global invalidate of ASID 8031 in VMID 0015");
  endtask

  // Page sizes and attributes of both stages combined

  // One guest page: its VS-stage and G-stage leaves and the result expected
  typedef struct {
    string name;
    logic [63:0] gva;
    wren_size_e vs_size;
    logic [63:0] vs_flags;
    logic [1:0] vs_pbmt;
    logic [63:0] gpa;
    wren_size_e g_size;
    logic [63:0] g_flags;
    logic [1:0] g_pbmt;
    bit adue;
    bit vs_adue;
    bit pbmte;
    bit vs_pbmte;
    logic [63:0] offset;
    wren_fault_e fault;
    wren_size_e size;
    logic [1:0] pbmt;
    longint unsigned ppn;
    logic [63:0] fault_gpa;
    bit implicit_access;
  } audit_case_t;

  audit_case_t audit_cases[$];

  function automatic void audit_case(string name, logic [63:0] gva, wren_size_e vs_size, logic [1:0] vs_pbmt,
                                     logic [63:0] gpa, wren_size_e g_size, logic [1:0] g_pbmt, logic [63:0] offset,
                                     wren_size_e size);
    audit_case_t c;
    c.name = name;
    c.gva = gva;
    c.vs_size = vs_size;
    c.vs_flags = AuditFlags;
    c.vs_pbmt = vs_pbmt;
    c.gpa = gpa;
    c.g_size = g_size;
    c.g_flags = AuditGFlags;
    c.g_pbmt = g_pbmt;
    c.adue = 1'b1;
    c.vs_adue = 1'b1;
    c.pbmte = 1'b1;
    c.vs_pbmte = 1'b1;
    c.offset = offset;
    c.fault = FaultNone;
    c.size = size;
    c.pbmt = (vs_pbmt != 2'd0) ? vs_pbmt : g_pbmt;
    c.ppn = 0;
    c.fault_gpa = '0;
    c.implicit_access = 1'b0;
    audit_cases.push_back(c);
  endfunction

  // Check every logged answer against the result worked out for its case
  function automatic void audit_check_cases(string what, int first);
    int checked = 0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        foreach (done_log[t][p][n]) begin
          lookup_done_t entry = done_log[t][p][n];
          int k = -1;
          audit_case_t c;
          bit ok;
          string want;
          for (int i = first; i < audit_cases.size(); i++) begin
            if (audit_cases[i].gva + audit_cases[i].offset == entry.req.vaddr) k = i;
          end
          if (k < 0) begin
            fail($sformatf("%s: answer to an unknown lookup %s", what, req_text(entry.req)));
            continue;
          end
          c = audit_cases[k];
          case (c.fault)
            FaultNone: begin
              ok = entry.rsp.fault == FaultNone && 64'(entry.rsp.ppn) == c.ppn && entry.rsp.size == c.size &&
                   entry.rsp.pbmt == c.pbmt;
              want = $sformatf("{ok ppn %h size %0d pbmt %0d}", c.ppn, c.size, c.pbmt);
            end
            FaultGuest: begin
              ok = entry.rsp.fault == FaultGuest && 64'(entry.rsp.gpa) == c.fault_gpa &&
                   entry.rsp.implicit_access == c.implicit_access;
              want = $sformatf("{guest-page-fault gpa %h implicit %0d}", c.fault_gpa, c.implicit_access);
            end
            default: begin
              ok = entry.rsp.fault == c.fault;
              want = $sformatf("{%s}", fault_name(c.fault));
            end
          endcase
          checked++;
          if (!ok) begin
            fail($sformatf("%s: %s, tile %0d port %s %s of %h accepted %0d, expected %s seen %s", what, c.name, t,
                           port_name(p), access_name(entry.req.access), entry.req.vaddr, entry.accepted, want,
                           rsp_text(entry.rsp)), $sformatf("nested case %s", c.name));
          end else begin
            pass_check();
          end
        end
      end
    end
    note($sformatf("%s: %0d answers checked against the worked results", what, checked));
    clear_logs();
  endfunction

  // Map every case from one index on, in the VS stage and the G stage
  function automatic void audit_map_cases(longint unsigned vs_root, longint unsigned g_root, int first);
    longint unsigned g_frames[longint unsigned];
    for (int k = first; k < audit_cases.size(); k++) begin
      audit_case_t c = audit_cases[k];
      longint unsigned g_bytes = bytes_of_size(c.g_size);
      logic [63:0] access_gpa = c.gpa + c.offset;
      logic [63:0] g_base = access_gpa & ~(g_bytes - 1);
      longint unsigned frame;
      ptb.map(TbSv48, vs_root, 1'b1, c.gva, c.gpa >> 12, c.vs_size, c.vs_flags, c.vs_pbmt);

      // Map a G-stage leaf once, for every case whose guest page it holds
      if (g_frames.exists(g_base)) begin
        frame = g_frames[g_base];
      end else begin
        frame = data_ppn(c.g_size);
        g_frames[g_base] = frame;
        ptb.map(TbSv48x4, g_root, 1'b0, g_base, frame, c.g_size, c.g_flags, c.g_pbmt);
      end
      audit_cases[k].ppn = frame + ((access_gpa - g_base) >> 12);
      if (audit_cases[k].fault == FaultGuest && !audit_cases[k].implicit_access) audit_cases[k].fault_gpa = access_gpa;
    end
  endfunction

  function automatic wren_ctx_t audit_case_ctx(audit_case_t c, wren_ctx_t base);
    wren_ctx_t ctx = base;
    ctx.adue = c.adue;
    ctx.vs_adue = c.vs_adue;
    ctx.pbmte = c.pbmte;
    ctx.vs_pbmte = c.vs_pbmte;
    return ctx;
  endfunction

  // Look every case up twice from every tile and port, the second time from the L1s
  task automatic audit_run_cases(string what, int first, wren_ctx_t base);
    log_done = 1'b1;
    clear_logs();
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = first; k < audit_cases.size(); k++) begin
        audit_touch(audit_cases[k].gva + audit_cases[k].offset, 1'b1, audit_case_ctx(audit_cases[k], base));
      end
      wait_idle(what);
    end
    log_done = 1'b0;
    audit_check_cases(what, first);
  endtask

  // Find the G-stage leaf that maps the guest page holding the level-0 VS table of an address
  function automatic longint unsigned audit_table_g_leaf(longint unsigned vs_root, longint unsigned g_root,
                                                         logic [63:0] gva, output logic [63:0] entry_gpa);
    logic [63:0] pointer = mem.read(ptb.leaf_addr(TbSv48, vs_root, 1'b1, gva, 1));
    longint unsigned table_gpage = pte_ppn(pointer);
    entry_gpa = (table_gpage << 12) + ((gva >> 12) & 64'h1ff) * 8;
    return ptb.leaf_addr(TbSv48x4, g_root, 1'b0, table_gpage << 12, 0);
  endfunction

  task automatic expect_pte_bits(string what, longint unsigned addr, logic [63:0] mask, logic [63:0] want);
    logic [63:0] pte = mem.read(addr);
    if ((pte & mask) != want) begin
      fail($sformatf("%s: entry at %h is %h, expected bits %h of mask %h", what, addr, pte, want, mask),
           "A and D bits of a nested case");
    end else begin
      pass_check();
      note($sformatf("%s: entry at %h is %h", what, addr, pte));
    end
  endtask

  task automatic test_audit_nested_sizes();
    longint unsigned g_root = ptb.new_root(TbSv48x4);
    longint unsigned vs_root;
    wren_ctx_t base;
    int first_fault;
    int first_implicit;
    logic [63:0] implicit_gpa [2];
    longint unsigned implicit_leaf [2];
    longint unsigned leaf;
    int n;
    ptb.set_guest(TbSv48x4, g_root);
    vs_root = ptb.new_guest_root();
    base = nested_ctx(TbSv48, TbSv48x4, vs_root, g_root, 14'h0c5);
    base.vsatp_asid = 16'h0c5;

    // Pair every page size of one stage with the sizes of the other, with both PBMT attributes
    audit_case("VS 4 KiB over G 64 KiB", 64'h1000_0000, Size4K, 2'd1, 64'h1c0_0000_3000, Size64K, 2'd2, 64'h18,
               Size4K);
    audit_case("VS 64 KiB over G 4 KiB", 64'h1001_0000, Size64K, 2'd0, 64'h1d0_0001_0000, Size4K, 2'd2, 64'h5010,
               Size4K);
    audit_case("VS 64 KiB over G 64 KiB", 64'h1002_0000, Size64K, 2'd2, 64'h1c0_0010_0000, Size64K, 2'd1, 64'h7008,
               Size64K);
    audit_case("VS 2 MiB over G 64 KiB", 64'h1020_0000, Size2M, 2'd0, 64'h1c0_0020_0000, Size64K, 2'd0, 64'h3_4010,
               Size64K);
    audit_case("VS 2 MiB over G 1 GiB", 64'h1040_0000, Size2M, 2'd0, 64'h100_4020_0000, Size1G, 2'd1, 64'h1_2340,
               Size2M);
    audit_case("VS 64 KiB over G 2 MiB", 64'h1003_0000, Size64K, 2'd0, 64'h180_0005_0000, Size2M, 2'd1, 64'h9ff8,
               Size64K);
    audit_case("VS 1 GiB over G 2 MiB", 64'h4000_0000, Size1G, 2'd0, 64'h180_0000_0000, Size2M, 2'd1, 64'h12_3450,
               Size2M);
    audit_case("VS 1 GiB over G 1 GiB", 64'h8000_0000, Size1G, 2'd2, 64'h100_4000_0000, Size1G, 2'd1,
               64'h1234_5678 & ~64'h7, Size1G);
    audit_case("VS 512 GiB over G 1 GiB", 64'h80_0000_0000, Size512G, 2'd0, 64'h100_0000_0000, Size1G, 2'd0,
               64'h0123_4560, Size1G);
    audit_case("VS 4 KiB over G 512 GiB", 64'h1000_1000, Size4K, 2'd0, 64'h800_0000_5000, Size512G, 2'd2, 64'h20,
               Size4K);
    audit_case("VS 512 GiB over G 512 GiB", 64'h100_0000_0000, Size512G, 2'd1, 64'h800_0000_0000, Size512G, 2'd2,
               64'h12_3456_7018, Size512G);

    // Add the A/D and PBMT rules of the G stage, each on a page of its own
    first_fault = audit_cases.size();
    audit_case("G leaf with A and D clear, ADUE set", 64'h1000_2000, Size4K, 2'd0, 64'h1d0_0002_0000, Size4K, 2'd0,
               64'h28, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].g_flags = AuditGFlags & ~(PteA | PteD);
    audit_case("G leaf with A clear, ADUE clear", 64'h1000_3000, Size4K, 2'd0, 64'h1d0_0003_0000, Size4K, 2'd0,
               64'h30, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].g_flags = AuditGFlags & ~(PteA | PteD);
    audit_cases[n].adue = 1'b0;
    audit_cases[n].fault = FaultGuest;
    audit_case("VS leaf with A clear, VS ADUE clear", 64'h1000_4000, Size4K, 2'd0, 64'h1d0_0004_0000, Size4K, 2'd0,
               64'h38, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].vs_flags = AuditFlags & ~(PteA | PteD);
    audit_cases[n].vs_adue = 1'b0;
    audit_cases[n].fault = FaultPage;
    audit_case("G leaf with PBMT 1, PBMTE clear", 64'h1000_5000, Size4K, 2'd0, 64'h1d0_0006_0000, Size4K, 2'd1,
               64'h40, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].pbmte = 1'b0;
    audit_cases[n].fault = FaultGuest;
    audit_case("VS leaf with PBMT 2, VS PBMTE clear", 64'h1000_6000, Size4K, 2'd2, 64'h1d0_0007_0000, Size4K, 2'd0,
               64'h48, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].vs_pbmte = 1'b0;
    audit_cases[n].fault = FaultPage;
    audit_case("G leaf with PBMT 3", 64'h1000_7000, Size4K, 2'd0, 64'h1d0_0008_0000, Size4K, 2'd3, 64'h50, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].fault = FaultGuest;

    // Add implicit accesses to a VS table whose G-stage leaf has A and D clear, each in a VS subtree of its own
    first_implicit = audit_cases.size();
    audit_case("VS table page with G-stage A and D clear, ADUE set", 64'h300_0000_0000, Size4K, 2'd0,
               64'h1d0_0009_0000, Size4K, 2'd0, 64'h58, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].vs_flags = AuditFlags & ~(PteA | PteD);
    audit_case("VS table page with G-stage A clear, ADUE clear", 64'h380_0000_0000, Size4K, 2'd0,
               64'h1d0_000a_0000, Size4K, 2'd0, 64'h60, Size4K);
    n = audit_cases.size() - 1;
    audit_cases[n].adue = 1'b0;
    audit_cases[n].fault = FaultGuest;
    audit_cases[n].implicit_access = 1'b1;
    audit_map_cases(vs_root, g_root, 0);
    for (int k = 0; k < 2; k++) begin
      implicit_leaf[k] = audit_table_g_leaf(vs_root, g_root, audit_cases[first_implicit + k].gva, implicit_gpa[k]);
      ptb.put(implicit_leaf[k], mem.read(implicit_leaf[k]) & ~(PteA | PteD));
    end
    audit_cases[first_implicit + 1].fault_gpa = implicit_gpa[1];
    foreach (audit_cases[k]) begin
      note($sformatf("case %0d: %s, gva %h, gpa %h, expected %s ppn %h size %0d pbmt %0d", k, audit_cases[k].name,
                     audit_cases[k].gva + audit_cases[k].offset, audit_cases[k].gpa + audit_cases[k].offset,
                     fault_name(audit_cases[k].fault), audit_cases[k].ppn, audit_cases[k].size,
                     audit_cases[k].pbmt));
    end
    wait_drain();

    note("combined sizes and attributes of both stages, from every tile and port");
    audit_run_cases("combined sizes", 0, base);

    // Check the A and D bits that the walkers had to set, and those they had to leave clear
    leaf = ptb.leaf_addr(TbSv48x4, g_root, 1'b0, audit_cases[first_fault].gpa, 0);
    expect_pte_bits("G leaf updated with ADUE set", leaf, PteA | PteD, PteA | PteD);
    leaf = ptb.leaf_addr(TbSv48x4, g_root, 1'b0, audit_cases[first_fault + 1].gpa, 0);
    expect_pte_bits("G leaf with ADUE clear", leaf, PteA | PteD, '0);
    leaf = ptb.leaf_addr(TbSv48, vs_root, 1'b1, audit_cases[first_fault + 2].gva, 0);
    expect_pte_bits("VS leaf with VS ADUE clear", leaf, PteA | PteD, '0);
    expect_pte_bits("G leaf of a VS table read and written", implicit_leaf[0], PteA | PteD, PteA | PteD);
    leaf = ptb.leaf_addr(TbSv48, vs_root, 1'b1, audit_cases[first_implicit].gva, 0);
    expect_pte_bits("VS leaf stored through a G leaf set by the walk", leaf, PteA | PteD, PteA | PteD);
    expect_pte_bits("G leaf of a VS table with ADUE clear", implicit_leaf[1], PteA | PteD, '0);
  endtask

  // Cluster port

  // Outbound invalidates as they leave each tile
  wren_fence_req_t audit_out_log[MaxTiles][$];

  for (genvar t = 0; t < NumTiles; t++) begin : g_audit_out
    always @(posedge clk_i) begin
      if (rst_no[t] && tb_top.g_tile[t].cluster_out_valid && tb_top.g_tile[t].cluster_out_ready) begin
        audit_out_log[t].push_back(tb_top.g_tile[t].cluster_out);
      end
    end
  end

  function automatic string audit_op_text(wren_fence_req_t op);
    return $sformatf("{kind %0d addr %0d %h id %0d asid %h vmid %h}", op.kind, op.use_addr, op.addr, op.use_id,
                     op.asid, op.vmid);
  endfunction

  // Whether an outbound invalidate names the same entries as the command
  function automatic bit audit_same_op(wren_fence_req_t seen, wren_fence_req_t want);
    if (seen.kind != want.kind || seen.use_addr != want.use_addr || seen.use_id != want.use_id) return 1'b0;
    if (want.use_addr && seen.addr != want.addr) return 1'b0;
    if (want.use_id && want.kind != FenceHfenceGvma && seen.asid != want.asid) return 1'b0;
    if ((want.kind == FenceHfenceVvma || (want.kind == FenceHfenceGvma && want.use_id)) && seen.vmid != want.vmid) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check the outbound invalidates of every tile since the logs were cleared
  function automatic void audit_expect_out(string what, int tile, wren_fence_req_t want);
    for (int t = 0; t < NumTiles; t++) begin
      int wanted = (t == tile) ? 1 : 0;
      if (audit_out_log[t].size() != wanted) begin
        fail($sformatf("%s: tile %0d sent %0d outbound invalidates, expected %0d", what, t, audit_out_log[t].size(),
                       wanted), "outbound invalidate count");
      end else if (wanted == 1 && !audit_same_op(audit_out_log[t][0], want)) begin
        fail($sformatf("%s: tile %0d sent %s out of its cluster port, expected %s", what, t,
                       audit_op_text(audit_out_log[t][0]), audit_op_text(want)), "outbound invalidate operands");
      end else begin
        pass_check();
      end
      audit_out_log[t].delete();
    end
  endfunction

  task automatic test_audit_cluster_port();
    wren_fence_req_t ops[$];
    logic [63:0] va = 64'hffff_ffc0_1234_5000;
    logic [63:0] gpa = 64'h3_ff12_3456_7000;
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    longint unsigned g_leaf[AuditPages];
    longint unsigned vs_leaf[AuditPages];
    longint unsigned frame[AuditPages];
    wren_ctx_t gctx;
    wren_ctx_t vctx;
    int stray_tile = 1 % NumTiles;
    int last = NumTiles - 1;
    logic [31:0] status;
    logic [31:0] info;

    // List every kind with every operand combination, with identifiers at their full widths
    ops.push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b0, '0, '0));
    ops.push_back(make_fence(FenceSfenceVma, 1'b1, va, 1'b0, '0, '0));
    ops.push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, 16'hfedc, '0));
    ops.push_back(make_fence(FenceSfenceVma, 1'b1, va, 1'b1, 16'h8001, '0));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b0, '0, 1'b0, '0, 14'h3abc));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b1, va, 1'b0, '0, 14'h2001));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b0, '0, 1'b1, 16'hfedc, 14'h3abc));
    ops.push_back(make_fence(FenceHfenceVvma, 1'b1, va, 1'b1, 16'h8001, 14'h2001));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b0, '0, '0));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, 14'h3abc));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b1, gpa, 1'b0, '0, '0));
    ops.push_back(make_fence(FenceHfenceGvma, 1'b1, gpa, 1'b1, '0, 14'h2001));

    // Map guest pages to move at the G stage and at the VS stage
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    for (int i = 0; i < AuditPages; i++) begin
      logic [63:0] page = 64'h5000_0000 + 64'(i) * 64'h1000;
      frame[i] = data_ppn(Size4K);
      ptb.map(TbSv39x4, g_root, 1'b0, page, frame[i], Size4K, AuditGFlags, 2'd0);
      g_leaf[i] = ptb.leaf_addr(TbSv39x4, g_root, 1'b0, page, 0);
      ptb.map(TbSv39x4, g_root, 1'b0, page + 64'h100_0000, data_ppn(Size4K), Size4K, AuditGFlags, 2'd0);
      ptb.map(TbSv39, vs_root, 1'b1, page, page >> 12, Size4K, AuditFlags, 2'd0);
      vs_leaf[i] = ptb.leaf_addr(TbSv39, vs_root, 1'b1, page, 0);
    end
    gctx = nested_ctx(TbSv39, TbSv39x4, vs_root, g_root, 14'h2011);
    gctx.vsatp_mode = SatpModeBare;
    gctx.vsatp_ppn = '0;
    gctx.vsatp_asid = '0;
    vctx = nested_ctx(TbSv39, TbSv39x4, vs_root, g_root, 14'h2011);
    vctx.vsatp_asid = 16'h8011;
    wait_drain();
    ptb.who = "store";
    for (int t = 0; t < NumTiles; t++) audit_out_log[t].delete();

    // Send every command, and check what each tile sent out of its cluster port
    foreach (ops[k]) begin
      int tile = k % NumTiles;
      audit_fence($sformatf("command %0d %s", k, audit_op_text(ops[k])), tile, 1'b1, ops[k]);
      step(20);
      audit_expect_out($sformatf("command %0d", k), tile, ops[k]);
    end

    // Local fences and inbound invalidates stay in the cluster
    note("local fences and inbound invalidates on every tile, with nothing sent out");
    for (int t = 0; t < NumTiles; t++) begin
      fence_q[t].push_back(ops[(2 * t) % ops.size()]);
      cluster_in_q[t].push_back(ops[(2 * t + 1) % ops.size()]);
    end
    wait_idle("local fences and inbound invalidates");
    step(20);
    audit_expect_out("local fences and inbound invalidates", -1, ops[0]);

    // Global guest invalidates reach the L1s of every tile
    for (int round = 0; round < 2; round++) begin
      bit gvma = round == 0;
      log_done = 1'b1;
      for (int i = 0; i < AuditPages; i++) begin
        audit_touch(64'h5000_0000 + 64'(i) * 64'h1000 + 64'h8, 1'b1, gvma ? gctx : vctx);
        audit_touch(64'h5000_0000 + 64'(i) * 64'h1000 + 64'h8, 1'b1, gvma ? vctx : gctx);
      end
      wait_idle("fill of the guest pages");
      clear_logs();
      for (int i = 0; i < AuditPages; i++) begin
        if (gvma) begin
          frame[i] = data_ppn(Size4K);
          mem.store(g_leaf[i], make_pte(frame[i], AuditGFlags | PteV, 2'd0));
        end else begin
          mem.store(vs_leaf[i], make_pte((64'h5100_0000 >> 12) + 64'(i), AuditFlags | PteV, 2'd0));
        end
      end
      if (gvma) begin
        audit_fence("global HFENCE.GVMA of VMID 2011", last, 1'b1,
                    make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, 14'h2011));
      end else begin
        audit_fence("global HFENCE.VVMA of ASID 8011 in VMID 2011", 0, 1'b1,
                    make_fence(FenceHfenceVvma, 1'b0, '0, 1'b1, 16'h8011, 14'h2011));
      end
      for (int t = 0; t < NumTiles; t++) audit_out_log[t].delete();
      for (int i = 0; i < AuditPages; i++) audit_touch(64'h5000_0000 + 64'(i) * 64'h1000 + 64'h8, 1'b1, vctx);
      if (gvma) begin
        for (int i = 0; i < AuditPages; i++) audit_touch(64'h5000_0000 + 64'(i) * 64'h1000 + 64'h8, 1'b1, gctx);
      end
      wait_idle("lookups after the global guest invalidate");
      log_done = 1'b0;
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          foreach (done_log[t][p][n]) begin
            lookup_done_t entry = done_log[t][p][n];
            int page = int'((entry.req.vaddr[31:0] - 32'h5000_0000) >> 12);
            longint unsigned want = frame[page];
            if (!gvma) begin
              want = pte_ppn(mem.read(ptb.leaf_addr(TbSv39x4, g_root, 1'b0, 64'h5100_0000 + 64'(page) * 64'h1000,
                                                    0)));
            end
            if (entry.rsp.fault != FaultNone || 64'(entry.rsp.ppn) != want) begin
              fail($sformatf("tile %0d port %s lookup %s after the global %s answered %s, expected {ok ppn %h}", t,
                             port_name(p), req_text(entry.req), gvma ? "HFENCE.GVMA" : "HFENCE.VVMA",
                             rsp_text(entry.rsp), want), "translation after a global guest invalidate");
            end else begin
              pass_check();
            end
          end
        end
      end
      clear_logs();
    end

    // An acknowledgement with no outbound invalidate outstanding is ignored and recorded
    note($sformatf("two acknowledgements with no outbound invalidate outstanding on tile %0d", stray_tile));
    clear_records();
    for (int n = 0; n < 2; n++) begin
      cl_stray_acks[stray_tile] = 1;
      while (cl_stray_acks[stray_tile] != 0) step(1);
      step(50);
    end
    for (int t = 0; t < NumTiles; t++) begin
      read_reg(t, 12'(12'h100 + 8 * AuditRecordUnexpected), status);
      read_reg(t, 12'(12'h104 + 8 * AuditRecordUnexpected), info);
      if (t != stray_tile) begin
        if (status[0]) fail($sformatf("tile %0d UNEXPECTED record %h, expected none", t, status), "stray ack record");
        else pass_check();
      end else if (!status[0] || status[31:16] != 16'd2 || !status[3]) begin
        fail($sformatf("tile %0d UNEXPECTED record %h after two stray acknowledgements, expected valid with count 2 and OVERFLOW",
                       t, status), "stray ack record");
      end else begin
        pass_check();
        note($sformatf("tile %0d UNEXPECTED record %h (severity %0d), information %h", t, status, status[2:1], info));
      end
      read_reg(t, 12'h080, status);
      note($sformatf("tile %0d RAS_STATUS %h after the stray acknowledgements", t, status));
    end

    // The next command still waits for its own acknowledgement
    cl_ack_delay[stray_tile] = 300;
    audit_fence("command after the stray acknowledgements", stray_tile, 1'b1, ops[1]);
    if (cmd_done_cycle[stray_tile] < cl_out_accept_cycle[stray_tile] + 300) begin
      fail($sformatf("command on tile %0d answered at cycle %0d, %0d cycles after its outbound invalidate, before its acknowledgement due after 300",
                     stray_tile, cmd_done_cycle[stray_tile], cmd_done_cycle[stray_tile] -
                     cl_out_accept_cycle[stray_tile]), "command answered on a stray acknowledgement");
    end else begin
      pass_check();
    end
    cl_ack_delay[stray_tile] = 0;
    step(20);
    audit_expect_out("command after the stray acknowledgements", stray_tile, ops[1]);
  endtask

  // Reset of every tile at once in mid-traffic

  // First cycle in which each tile's inbound port is ready after the reset, whether an inbound invalidate
  // was offered then, and the acknowledgements since
  bit audit_in_on = 1'b0;
  longint unsigned audit_in_ready[MaxTiles];
  bit audit_in_offered[MaxTiles];
  int unsigned audit_in_acks[MaxTiles];
  int unsigned audit_in_expected[MaxTiles];

  for (genvar t = 0; t < NumTiles; t++) begin : g_audit_in
    always @(posedge clk_i) begin
      if (audit_in_on && rst_no[t] && cycle >= tile_up_cycle[t]) begin
        if (audit_in_ready[t] == 0 && tb_top.g_tile[t].cluster_in_ready) begin
          audit_in_ready[t] = cycle;
          audit_in_offered[t] = tb_top.g_tile[t].cluster_in_valid;
        end
        if (tb_top.g_tile[t].cluster_in_ack) audit_in_acks[t]++;
      end
    end
  end

  // Sync requests leaving each tile after the reset, the first done of one of them to reach it, and the
  // first reply of each tile to tile 0's epoch query to reach tile 0
  typedef struct {
    wren_slot_e slot;
    logic [ReqNumWidth-1:0] reqnum;
  } audit_sync_t;

  audit_sync_t audit_syncs[MaxTiles][$];
  longint unsigned audit_sync_done[MaxTiles];
  longint unsigned audit_reply_in[MaxTiles];

  function automatic void audit_sync_clear(int tile);
    audit_syncs[tile].delete();
    audit_sync_done[tile] = 0;
    audit_reply_in[tile] = 0;
  endfunction

  for (genvar t = 0; t < NumTiles; t++) begin : g_audit_sync
    localparam int unsigned Up = (t + NumTiles - 1) % NumTiles;

    always @(posedge clk_i) begin
      wren_ring_flits_t in;
      wren_ring_flits_t out;
      in = tb_top.ring_flits[Up];
      out = tb_top.ring_flits[t];
      if (rst_first_on[t] && rst_no[t] && cycle >= tile_up_cycle[t]) begin
        if (out.inv_valid && out.inv.msg == InvRequest && int'(out.inv.src) == t && out.inv.sync) begin
          audit_sync_t sent;
          sent.slot = out.inv.slot;
          sent.reqnum = out.inv.reqnum;
          audit_syncs[t].push_back(sent);
        end
        if (audit_sync_done[t] == 0 && in.inv_valid && in.inv.msg == InvDone && int'(in.inv.dst) == t &&
            in.inv.sync) begin
          foreach (audit_syncs[t][k]) begin
            if (audit_syncs[t][k].slot == in.inv.slot && audit_syncs[t][k].reqnum == in.inv.reqnum) begin
              audit_sync_done[t] = cycle;
            end
          end
        end
      end
      if (t == NumTiles - 1 && rst_first_on[0] && rst_no[0] && cycle >= tile_up_cycle[0] && out.inv_valid &&
          out.inv.msg == InvQuery && !out.inv.bcast && int'(out.inv.src) != 0 &&
          audit_reply_in[int'(out.inv.src)] == 0) begin
        audit_reply_in[int'(out.inv.src)] = cycle;
      end
    end
  end

  // Check one tile's first register read, lookups, fence and command after the reset
  task automatic audit_first_checks(int tile, apb_result_t result, logic [31:0] walk_ctrl);
    int index;
    if (rst_apb_setup[tile] != tile_up_cycle[tile] || rst_apb_ready[tile] != rst_apb_setup[tile] + 1) begin
      fail($sformatf("tile %0d register read with its setup phase at cycle %0d (tile out of reset at %0d) answered at cycle %0d, expected the first access-phase cycle %0d",
                     tile, rst_apb_setup[tile], tile_up_cycle[tile], rst_apb_ready[tile], tile_up_cycle[tile] + 1),
           "register access in the first cycle after a cluster reset");
    end else if (result.rdata !== walk_ctrl || result.slverr) begin
      fail($sformatf("tile %0d WALK_CTRL read in the first cycle out of a cluster reset returns %h error %0d, expected the reset value %h",
                     tile, result.rdata, result.slverr, walk_ctrl), "register access in the first cycle after a cluster reset");
    end else begin
      pass_check();
    end
    for (int p = 0; p < NumPorts; p++) begin
      int found = 0;
      foreach (done_log[tile][p][i]) begin
        if (done_log[tile][p][i].accepted == rst_first_ready[tile][p] &&
            done_log[tile][p][i].req.vaddr == rst_first_vaddr[tile][p]) begin
          found++;
        end
      end
      if (rst_first_ready[tile][p] == 0 || !rst_first_offered[tile][p] || found != 1) begin
        fail($sformatf("tile %0d port %s: first ready cycle %0d, a lookup offered %0d, answered %0d times, expected one answer of the lookup offered then",
                       tile, port_name(p), rst_first_ready[tile][p], rst_first_offered[tile][p], found),
             "lookup in the first cycle after a cluster reset");
      end else begin
        pass_check();
        note($sformatf("tile %0d port %s: lookup taken in the first ready cycle, %0d cycles after the reset", tile,
                       port_name(p), rst_first_ready[tile][p] - tile_up_cycle[tile]));
      end
    end

    // The lookup ports open only once the tile's sync has completed at its done. Tile 0 sends no sync
    // and takes its own copy of the recovery flush inside the tile, possibly before the ring copy
    // leaves, so its ports are held only to the replies to the epoch query that the flush follows.
    if (tile != 0) begin
      note($sformatf("tile %0d sent %0d syncs after the reset, the done of one reached it at cycle %0d", tile,
                     audit_syncs[tile].size(), audit_sync_done[tile]));
      for (int p = 0; p < NumPorts; p++) begin
        if (audit_sync_done[tile] == 0 || rst_first_ready[tile][p] <= audit_sync_done[tile]) begin
          fail($sformatf("tile %0d port %s ready at cycle %0d, the done of one of its %0d syncs reached it at cycle %0d (0 for none), expected ready only after that done",
                         tile, port_name(p), rst_first_ready[tile][p], audit_syncs[tile].size(),
                         audit_sync_done[tile]), "lookup before the sync after a cluster reset");
        end else begin
          pass_check();
        end
      end
    end else begin
      longint unsigned replied = 0;
      int missing = 0;
      for (int t = 1; t < NumTiles; t++) begin
        if (audit_reply_in[t] == 0) missing++;
        else if (audit_reply_in[t] > replied) replied = audit_reply_in[t];
      end
      note($sformatf("tile 0: last reply to the epoch query reached it at cycle %0d, recovery flush left it at cycle %0d",
                     replied, (recovery_flush_cycle >= tile_up_cycle[0]) ? recovery_flush_cycle : 0));
      if (recovery_flush_cycle < tile_up_cycle[0]) begin
        fail($sformatf("no recovery flush left tile 0 after it left reset at cycle %0d", tile_up_cycle[0]),
             "lookup before the sync after a cluster reset");
      end else begin
        pass_check();
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (missing != 0 || rst_first_ready[tile][p] <= replied) begin
          fail($sformatf("tile 0 port %s ready at cycle %0d, %0d tiles sent no reply to the epoch query, the last reply reached tile 0 at cycle %0d, expected ready only after every reply",
                         port_name(p), rst_first_ready[tile][p], missing, replied),
               "lookup before the sync after a cluster reset");
        end else begin
          pass_check();
        end
      end
    end
    if (audit_in_ready[tile] == 0 || !audit_in_offered[tile] || audit_in_acks[tile] != audit_in_expected[tile]) begin
      fail($sformatf("tile %0d inbound port: first ready cycle %0d, an invalidate offered %0d, %0d acknowledgements, expected an invalidate offered then and %0d acknowledgements",
                     tile, audit_in_ready[tile], audit_in_offered[tile], audit_in_acks[tile], audit_in_expected[tile]),
           "inbound invalidate in the first cycle after a cluster reset");
    end else begin
      pass_check();
      note($sformatf("tile %0d inbound invalidate taken in the first ready cycle, %0d cycles after the reset", tile,
                     audit_in_ready[tile] - tile_up_cycle[tile]));
    end
    for (int k = PortFence; k <= PortCommand; k++) begin
      string port = (k == PortFence) ? "fence" : "command";
      if (rst_first_ready[tile][k] == 0 || !rst_first_offered[tile][k]) begin
        fail($sformatf("tile %0d %s port: first ready cycle %0d, a request offered %0d", tile, port,
                       rst_first_ready[tile][k], rst_first_offered[tile][k]),
             "shootdown in the first cycle after a cluster reset");
        continue;
      end
      index = rst_find_answer(tile, port, rst_first_fence[tile][k - PortFence]);
      if (index < 0) begin
        fail($sformatf("tile %0d %s %s taken in the first ready cycle %0d has no answer", tile, port,
                       rst_op_text(rst_first_fence[tile][k - PortFence]), rst_first_ready[tile][k]),
             "shootdown in the first cycle after a cluster reset");
      end else begin
        expect_status($sformatf("%s taken in the first ready cycle after a cluster reset", port), tile,
                      rst_answers[index].status, StatusOk);
      end
    end
  endtask

  task automatic test_audit_cluster_reset();
    wren_tb_space load = rst_load_space(16'h3a1);
    wren_tb_space sp = new(TbSv39, 16'h3a2);
    logic [31:0] walk_ctrl = 32'(Cfg.walk_restart_limit);
    apb_result_t results[MaxTiles];
    place(sp);
    for (int i = 0; i < 16 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, AuditFlags, 2'd0));
    watchdog_limit = 400000;
    log_done = 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 60;
      rd_lat_max[t] = 300;
    end
    wait_drain();
    rst_watch_on = 1'b1;
    rst_load_everywhere();
    for (int t = 0; t < NumTiles; t++) rst_inbound_to[t] = 1'b1;
    note("misses on every port, fences and inbound invalidates on every tile");
    rst_start_load(load, 400);

    for (int round = 0; round < 2; round++) begin
      int unsigned length = pick(2, 8);
      longint unsigned started = cycle;
      int busy_tile = -1;

      // Change a register on every tile that the reset must restore
      for (int t = 0; t < NumTiles; t++) write_reg(t, RegWalkCtrl, walk_ctrl + 1);

      // Wait for walk reads and a shootdown in progress
      step(pick(500, 1500));
      while (cycle < started + 20000 && busy_tile < 0) begin
        for (int t = 0; t < NumTiles; t++) begin
          if (axi_reads_open[t] != 0 && (fence_busy[t] || cl_in_busy[t])) busy_tile = t;
        end
        step(1);
      end
      expect_reached(busy_tile >= 0, "a tile with walk reads open and a shootdown in progress", 20000);

      // Reset every tile at once, and queue one request at every port while they are held. Each round
      // fences pages of its own, so that a late broadcast of an answered fence is told from a new one.
      note($sformatf("round %0d: every tile reset for %0d cycles in mid-traffic, tile %0d with %0d walk reads open",
                     round, length, busy_tile, (busy_tile >= 0) ? axi_reads_open[busy_tile] : 0));
      @(negedge clk_i);
      for (int t = 0; t < NumTiles; t++) begin
        rst_feed[t] = 1'b0;
        rst_fence_from[t] = 1'b0;
        rst_inbound_to[t] = 1'b0;
        rst_no[t] = 1'b0;
        tile_in_reset[t] = 1'b1;
        rst_first_clear(t);
        audit_sync_clear(t);
        rst_first_on[t] = 1'b1;
        audit_in_ready[t] = 0;
        audit_in_offered[t] = 1'b0;
        audit_in_acks[t] = 0;
        for (int p = 0; p < NumPorts; p++) lookup_q[t][p].delete();
        fence_q[t].delete();
        cmd_q[t].delete();
        cluster_in_q[t].delete();
      end
      step(length);
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          lookup(t, p, make_req(sp.addr_in(16 * t + 8 * round + p), (p == PortInst) ? AccExec :
                                ((p == PortData0) ? AccLoad : AccStore), PrivS, sp.ctx()));
        end
        fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[16 * t + 8 * round + 3], 1'b1, sp.asid, '0));
        cmd_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[16 * t + 8 * round + 4], 1'b0, '0, '0));
        cluster_in_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[16 * t + 8 * round + 5], 1'b0, '0, '0));
      end
      audit_in_on = 1'b1;
      @(negedge clk_i);
      for (int t = 0; t < NumTiles; t++) begin
        rst_no[t] = 1'b1;
        tile_in_reset[t] = 1'b0;
        tile_up_cycle[t] = cycle + 2;

        // Count the inbound invalidate that the fabric sends again after the reset as well
        audit_in_expected[t] = cluster_in_q[t].size() + int'(cl_in_busy[t]);
      end

      // Start a register read on every tile whose setup phase is the first cycle out of reset
      @(posedge clk_i);
      @(negedge clk_i);
      for (int t = 0; t < NumTiles; t++) apb_q[t].push_back('{write: 1'b0, addr: RegWalkCtrl, wdata: '0});
      for (int t = 0; t < NumTiles; t++) begin
        while (apb_results[t].size() == 0) step(1);
        results[t] = apb_results[t].pop_front();
      end

      // Wait for every first request and check each tile
      for (int t = 0; t < NumTiles; t++) rst_wait_tile(t, $sformatf("the first requests of tile %0d after the cluster reset", t));
      for (int t = 0; t < NumTiles; t++) begin
        for (int n = 0; n < 20000 && (cluster_in_q[t].size() > 0 || cl_in_busy[t]); n++) step(1);
      end
      audit_in_on = 1'b0;
      for (int t = 0; t < NumTiles; t++) begin
        rst_first_on[t] = 1'b0;
        audit_first_checks(t, results[t], walk_ctrl);
      end
      rst_expect_no_sdn_record("after the cluster reset");
      clear_logs();

      // Back to the load
      for (int t = 0; t < NumTiles; t++) begin
        rst_feed[t] = 1'b1;
        rst_fence_from[t] = 1'b1;
        rst_inbound_to[t] = 1'b1;
      end
    end
    rst_stop_load("the load after the cluster resets");
    log_done = 1'b0;
  endtask

  // Error records of AXI errors and unexpected responses

  localparam int AuditRecordAxi = 5;

  // Read one record of every tile and check which tiles hold it and at what severity
  task automatic audit_expect_records(string what, int source, bit want[MaxTiles], int severity);
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] status;
      logic [31:0] info;
      read_reg(t, 12'(12'h100 + 8 * source), status);
      read_reg(t, 12'(12'h104 + 8 * source), info);
      if (status[0] != want[t]) begin
        fail($sformatf("%s: tile %0d record %0d is %h, expected %s", what, t, source, status,
                       want[t] ? "a valid record" : "none"), $sformatf("%s record", what));
      end else if (want[t] && severity >= 0 && int'(status[2:1]) != severity) begin
        fail($sformatf("%s: tile %0d record %0d is %h with severity %0d, expected severity %0d", what, t, source, status,
                       status[2:1], severity), $sformatf("%s severity", what));
      end else begin
        pass_check();
        if (want[t]) note($sformatf("%s: tile %0d record %0d %h, count %0d, information %h", what, t, source, status,
                                    status[31:16], info));
      end
    end
  endtask

  task automatic test_audit_records();
    wren_tb_space sp = new(TbSv39, 16'h3b1);
    err_region_t region;
    bit homes[MaxTiles];
    bit none[MaxTiles];
    int first;
    int quiet = NumTiles - 1;
    for (int t = 0; t < MaxTiles; t++) begin
      homes[t] = 1'b0;
      none[t] = 1'b0;
    end

    // Map good pages, and pages whose leaf table answers SLVERR or whose level-1 table answers DECERR
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, AuditFlags, 2'd0));
    sp.next_va = 64'h4000_0000;
    first = sp.page_va.size();
    for (int i = 0; i < 2 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, AuditFlags, 2'd0));
    sp.next_va = 64'h20_0000_0000;
    for (int i = 0; i < 2 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, AuditFlags, 2'd0));
    region.base = sp.leaf_of(first) & ~64'hfff;
    region.limit = region.base + 64'h1000;
    region.resp = RespSlvErr;
    region.write_only = 1'b0;
    mem.err_regions.push_back(region);
    region.base = ptb.slot(TbSv39, sp.root, 1'b0, sp.page_va[first + 2 * NumTiles], 1) & ~64'hfff;
    region.limit = region.base + 64'h1000;
    region.resp = RespDecErr;
    mem.err_regions.push_back(region);
    for (int i = first; i < sp.page_va.size(); i++) homes[home_of(sp.page_va[i], '0)] = 1'b1;
    wait_drain();

    // Raise the interrupt on uncorrected records
    clear_records();
    for (int t = 0; t < NumTiles; t++) write_reg(t, 12'h084, 32'h4);
    note("walks that meet SLVERR on a leaf table and DECERR on a level-1 table, from every tile");
    log_done = 1'b1;
    for (int i = first; i < sp.page_va.size(); i++) touch_all_ports(sp, i, PrivS);
    for (int i = 0; i < first; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("lookups that meet bus errors");
    log_done = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        foreach (done_log[t][p][n]) begin
          lookup_done_t entry = done_log[t][p][n];
          bit bad = entry.req.vaddr >= sp.page_va[first];
          if ((entry.rsp.fault == FaultAccess) != bad) begin
            fail($sformatf("tile %0d port %s lookup of %h answered %s, expected %s", t, port_name(p), entry.req.vaddr,
                           rsp_text(entry.rsp), bad ? "an access fault" : "a translation"), "bus error answer");
          end else begin
            pass_check();
          end
        end
      end
    end
    clear_logs();
    audit_expect_records("AXI error", AuditRecordAxi, homes, 2);
    step(3);
    for (int t = 0; t < NumTiles; t++) begin
      if (irq_level[t] !== homes[t]) begin
        fail($sformatf("tile %0d interrupt %0d with uncorrected records enabled, expected %0d", t, irq_level[t],
                       homes[t]), "interrupt of an AXI error record");
      end else begin
        pass_check();
      end
    end
    clear_records();
    step(3);
    for (int t = 0; t < NumTiles; t++) begin
      if (irq_level[t] !== 1'b0) fail($sformatf("tile %0d interrupt high after its records were cleared", t));
      else pass_check();
    end
    mem.err_regions.delete();

    // A read response on an ID with no access outstanding is dropped and recorded
    note($sformatf("two read responses with no access outstanding on the quiet port of tile %0d", quiet));
    for (int n = 0; n < 2; n++) begin
      axi_stray_reads[quiet] = 1;
      while (axi_stray_reads[quiet] != 0) step(1);
      step(20);
    end
    none[quiet] = 1'b1;
    audit_expect_records("unexpected AXI response", AuditRecordAxi, none, -1);
    none[quiet] = 1'b0;

    // Walks on that tile afterwards use their own responses
    note("lookups homed on every tile after the unexpected responses");
    for (int i = 0; i < first; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("lookups after the unexpected responses");
    for (int t = 0; t < NumTiles; t++) write_reg(t, 12'h084, 32'h0);
    clear_records();
  endtask
