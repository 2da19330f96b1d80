// Walker unit testbench

module tb_ptw;
  import wren_pkg::*;

  localparam wren_cfg_t Cfg = WrenCfgDefault;
  localparam int unsigned Walkers = Cfg.walkers;
  localparam int unsigned Contexts = 8;
  localparam int unsigned Watchdog = 400000;
  localparam logic [63:0] PteA = 64'h40;
  localparam logic [63:0] PteD = 64'h80;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic walk_valid;
  logic walk_ready;
  wren_walk_req_t walk_req;
  logic walk_requeued;
  logic reserve_valid;
  logic reserve_ready;
  wren_walk_req_t reserve_req;
  logic walk_rsp_valid;
  wren_walk_rsp_t walk_rsp;
  logic fill_valid;
  logic fill_ready;
  wren_l2_fill_t fill;
  logic glookup_valid;
  logic glookup_ready;
  wren_glookup_req_t glookup_req;
  logic glookup_rsp_valid;
  wren_glookup_rsp_t glookup_rsp;
  logic pwc_req_valid;
  logic pwc_req_ready;
  wren_pwc_req_t pwc_req;
  logic pwc_rsp_valid;
  wren_pwc_rsp_t pwc_rsp;
  logic pwc_fill_valid;
  logic pwc_fill_ready;
  wren_pwc_fill_t pwc_fill;
  logic mem_req_valid;
  logic mem_req_ready;
  wren_mem_req_t mem_req;
  logic mem_rsp_valid;
  wren_mem_rsp_t mem_rsp;
  logic mark_valid;
  wren_inv_op_t mark_op;
  logic [EpochWidth-1:0] mark_epoch;
  logic mark_done;
  logic walk_hold;
  wren_requester_t hold_requester;
  logic hold_marked;
  logic [EpochWidth-1:0] epoch;
  wren_ctrl_t ctrl;
  logic walk_event;
  logic [WalkerIndexWidth:0] busy_count;
  logic ad_update_event;
  logic excl_fail_event;

  wren_ptw #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .walk_valid_i       (walk_valid),
      .walk_ready_o       (walk_ready),
      .walk_i             (walk_req),
      .walk_requeued_i    (walk_requeued),
      .reserve_valid_i    (reserve_valid),
      .reserve_ready_o    (reserve_ready),
      .reserve_i          (reserve_req),
      .walk_rsp_valid_o   (walk_rsp_valid),
      .walk_rsp_o         (walk_rsp),
      .fill_valid_o       (fill_valid),
      .fill_ready_i       (fill_ready),
      .fill_o             (fill),
      .glookup_valid_o    (glookup_valid),
      .glookup_ready_i    (glookup_ready),
      .glookup_o          (glookup_req),
      .glookup_rsp_valid_i(glookup_rsp_valid),
      .glookup_rsp_i      (glookup_rsp),
      .pwc_req_valid_o    (pwc_req_valid),
      .pwc_req_ready_i    (pwc_req_ready),
      .pwc_req_o          (pwc_req),
      .pwc_rsp_valid_i    (pwc_rsp_valid),
      .pwc_rsp_i          (pwc_rsp),
      .pwc_fill_valid_o   (pwc_fill_valid),
      .pwc_fill_ready_i   (pwc_fill_ready),
      .pwc_fill_o         (pwc_fill),
      .mem_req_valid_o    (mem_req_valid),
      .mem_req_ready_i    (mem_req_ready),
      .mem_req_o          (mem_req),
      .mem_rsp_valid_i    (mem_rsp_valid),
      .mem_rsp_i          (mem_rsp),
      .mark_valid_i       (mark_valid),
      .mark_i             (mark_op),
      .mark_epoch_i       (mark_epoch),
      .mark_done_o        (mark_done),
      .walk_hold_o        (walk_hold),
      .hold_requester_o   (hold_requester),
      .hold_marked_o      (hold_marked),
      .epoch_i            (epoch),
      .ctrl_i             (ctrl),
      .walk_event_o       (walk_event),
      .busy_count_o       (busy_count),
      .ad_update_event_o  (ad_update_event),
      .excl_fail_event_o  (excl_fail_event)
  );

  // ------------------------------------------------------------------
  // Scoreboard state
  // ------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned event_errors = 0;

  // Check the counter events against the handshakes the testbench drives
  always @(posedge clk) begin
    if (rst_n) begin
      if (walk_event != ((walk_valid && walk_ready) || (reserve_valid && reserve_ready))) begin
        event_errors++;
      end
      if (ad_update_event != (mem_rsp_valid && mem_rsp.write && mem_rsp.resp == RespExOkay)) begin
        event_errors++;
      end
      if (excl_fail_event != (mem_rsp_valid && mem_rsp.write && mem_rsp.resp == RespOkay)) begin
        event_errors++;
      end
      if (busy_count > (WalkerIndexWidth + 1)'(Cfg.walkers)) event_errors++;
    end
  end
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // Physical memory, one 64-bit word per 8-byte address
  logic [63:0] mem[logic [55:0]];
  // Snapshots taken before each page-table change
  typedef logic [63:0] mem_t[logic [55:0]];
  mem_t snapshots[$];

  // Memory behaviour per 4 KiB page or PTE address
  wren_axi_resp_e error_page[logic [43:0]];
  bit nomonitor[logic [55:0]];
  bit contend[logic [55:0]];

  // Translation contexts
  typedef struct {
    logic virt;
    logic two_stage;
    wren_mode_e mode;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic [PpnWidth-1:0] root;
    logic adue;
    logic pbmte;
    wren_mode_e g_mode;
    logic [PpnWidth-1:0] g_root;
    logic g_adue;
    logic g_pbmte;
  } context_t;
  context_t contexts[Contexts];

  // Guest-physical table pages and where the builder placed them
  logic [PpnWidth-1:0] guest_tables[Contexts][logic [PpnWidth-1:0]];
  logic [PpnWidth-1:0] next_guest_table[Contexts];

  // Memory model knobs
  int unsigned lat_min = 2;
  int unsigned lat_max = 60;
  int unsigned ready_pct = 70;
  int unsigned sink_pct = 70;
  int unsigned pwc_ready_pct = 80;
  int unsigned pwc_forget_pct = 10;
  int unsigned glookup_miss_pct = 30;
  bit measure = 0;

  // Reference G-stage translation
  typedef struct {
    wren_fault_e fault;
    logic [PpnWidth-1:0] host_ppn;
    logic [PpnWidth-1:0] base;
    wren_size_e size;
    logic [1:0] pbmt;
    wren_perm_t perm;
    logic [55:0] leaf_addr;
    int path_len;
    logic [PpnWidth-1:0] path_ppn[4];
    logic update;
  } gref_t;

  // Reference walk result
  typedef struct {
    wren_fault_e fault;
    logic [GpaWidth-1:0] gpa;
    logic implicit_access;
    wren_xlate_t xlate;
    logic update;
    int path_len;
    logic [PpnWidth-1:0] path_ppn[4];
    logic path_global[4];
  } ref_t;

  // Read current memory (view -1) or an older snapshot
  function automatic logic [63:0] mem_read(int view, logic [55:0] addr);
    if (view < 0) return mem.exists(addr) ? mem[addr] : '0;
    return snapshots[view].exists(addr) ? snapshots[view][addr] : '0;
  endfunction

  function automatic wren_size_e size_of_level(int level, bit napot);
    case (level)
      0: return napot ? Size64K : Size4K;
      1: return Size2M;
      2: return Size1G;
      default: return Size512G;
    endcase
  endfunction

  function automatic logic [PpnWidth-1:0] ppn_mask(wren_size_e size);
    case (size)
      Size64K:  return 44'hf;
      Size2M:   return 44'h1ff;
      Size1G:   return 44'h3ffff;
      Size512G: return 44'h7ffffff;
      default:  return 44'h0;
    endcase
  endfunction

  // Leaf permission of one stage as the RISC-V privileged specification gives it
  function automatic bit leaf_allows(logic [63:0] pte, wren_access_e access, wren_priv_e priv,
                                     bit sum, bit mxr, bit gstage);
    bit ok;
    case (access)
      AccLoad:  ok = pte[1] || (pte[3] && mxr);
      AccStore: ok = pte[2];
      default:  ok = pte[3];
    endcase
    if (gstage || priv == PrivU) return ok && pte[4];
    if (pte[4]) return ok && sum && (access != AccExec);
    return ok;
  endfunction

  // Reserved encodings that fault at any level
  function automatic bit pte_reserved(logic [63:0] pte, bit pbmte);
    return !pte[0] || (!pte[1] && pte[2]) || pte[60:54] != 0 || pte[62:61] == 2'd3
        || (pte[62:61] != 0 && !pbmte);
  endfunction

  // Bits that a non-leaf entry of either stage must leave clear: N, PBMT, D, A and U
  function automatic bit nonleaf_reserved(logic [63:0] pte);
    return pte[63] || pte[62:61] != 0 || pte[7] || pte[6] || pte[4];
  endfunction

  // Independent G-stage walk, Sv39x4 and Sv48x4
  function automatic gref_t ref_gwalk(int view, int ci, logic [PpnWidth-1:0] gppn,
                                      wren_access_e access, bit mxr);
    gref_t r;
    context_t c;
    int levels;
    int i;
    logic [PpnWidth-1:0] a;
    logic [55:0] addr;
    logic [63:0] pte;
    logic [PpnWidth-1:0] ppn;
    int idx;
    c = contexts[ci];
    r.fault = FaultNone;
    r.host_ppn = '0;
    r.base = '0;
    r.size = Size4K;
    r.pbmt = '0;
    r.perm = '0;
    r.leaf_addr = '0;
    r.update = 1'b0;
    r.path_len = 0;
    for (int k = 0; k < 4; k++) r.path_ppn[k] = '0;
    levels = (c.g_mode == ModeSv48) ? 4 : 3;
    if ((gppn >> (9 * levels + 2)) != 0) begin
      r.fault = FaultGuest;
      return r;
    end
    a = c.g_root;
    i = levels - 1;
    while (1) begin
      idx  = int'((gppn >> (9 * i)) & ((i == levels - 1) ? 44'h7ff : 44'h1ff));
      addr = {a, 12'h000} + 56'(idx * 8);
      if (error_page.exists(addr[55:12])) begin
        r.fault = FaultAccess;
        return r;
      end
      pte = mem_read(view, addr);
      if (pte_reserved(pte, c.g_pbmte)) begin
        r.fault = FaultGuest;
        return r;
      end
      if (pte[1] || pte[3]) break;
      if (i == 0 || nonleaf_reserved(pte)) begin
        r.fault = FaultGuest;
        return r;
      end
      r.path_ppn[r.path_len] = pte[53:10];
      r.path_len++;
      a = pte[53:10];
      i--;
    end
    r.leaf_addr = addr;
    ppn = pte[53:10];
    if ((pte[63] && (i != 0 || ppn[3:0] != 4'b1000)) || (ppn & ppn_mask(
            size_of_level(i, 0)
        )) != 0 || !leaf_allows(
            pte, access, PrivU, 0, mxr, 1
        )) begin
      r.fault = FaultGuest;
      return r;
    end
    if (!pte[6] || (access == AccStore && !pte[7])) begin
      if (!c.g_adue) begin
        r.fault = FaultGuest;
        return r;
      end
      if (nomonitor.exists(addr)) begin
        r.fault = FaultAccess;
        return r;
      end
      pte[7] |= access == AccStore;
      r.update = 1'b1;
    end
    // A NAPOT page may keep its A and D bits in any PTE of the group
    if (pte[63]) begin
      logic [1:0] group_ad;
      group_ad = '0;
      for (int k = 0; k < 16; k++) begin
        group_ad |= mem_read(view, (addr & ~56'h7f) + 56'(k * 8)) >> 6;
      end
      pte[7] |= group_ad[1];
      if (group_ad[0] && (access != AccStore || group_ad[1])) r.update = 1'b0;
    end
    r.size = size_of_level(i, pte[63]);
    r.base = ppn & ~ppn_mask(r.size);
    r.host_ppn = r.base | (gppn & ppn_mask(r.size));
    r.pbmt = pte[62:61];
    r.perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
    return r;
  endfunction

  // Independent walk of the RISC-V privileged specification, sections Sv39, Sv48 and
  // two-stage address translation
  function automatic ref_t ref_walk(int view, int ci, logic [VpnWidth-1:0] vpn, wren_needs_t needs);
    ref_t r;
    gref_t g;
    context_t c;
    int levels;
    int va_bits;
    int i;
    logic [PpnWidth-1:0] a;
    logic [PpnWidth-1:0] host;
    logic [63:0] pte;
    logic [55:0] addr;
    logic [GpaWidth-1:0] pte_gpa;
    logic [PpnWidth-1:0] ppn;
    logic [PpnWidth-1:0] gppn;
    bit glob;
    bit mxr_eff;
    bit sum_eff;
    wren_size_e vs_size;
    c = contexts[ci];
    r.fault = FaultNone;
    r.gpa = '0;
    r.implicit_access = 1'b0;
    r.xlate = '0;
    r.update = 1'b0;
    r.path_len = 0;
    for (int k = 0; k < 4; k++) begin
      r.path_ppn[k] = '0;
      r.path_global[k] = 1'b0;
    end

    // Guest with a bare VS stage
    if (c.two_stage && c.mode == ModeBare) begin
      g = ref_gwalk(view, ci, 44'(vpn), needs.access, needs.mxr);
      r.update = g.update;
      r.fault = g.fault;
      if (g.fault == FaultGuest) r.gpa = {vpn, 12'h000};
      if (g.fault != FaultNone) return r;
      r.xlate.ppn = g.host_ppn & ~ppn_mask(g.size);
      r.xlate.size = g.size;
      r.xlate.vs_size = g.size;
      r.xlate.pbmt = g.pbmt;
      r.xlate.s1_bare = 1'b1;
      r.xlate.s2 = g.perm;
      return r;
    end

    levels  = (c.mode == ModeSv48) ? 4 : 3;
    va_bits = 12 + 9 * levels;
    for (int b = va_bits - 12; b < VpnWidth; b++) begin
      if (vpn[b] != vpn[va_bits-13]) begin
        r.fault = FaultPage;
        return r;
      end
    end
    a = c.root;
    glob = 0;
    i = levels - 1;
    while (1) begin
      pte_gpa = GpaWidth'({a, 12'h000} + 56'((vpn >> (9 * i)) & 9'h1ff) * 8);
      host = a;
      // Reading a VS-stage PTE is an implicit load at the G stage, where MXR has no effect
      if (c.two_stage) begin
        g = ref_gwalk(view, ci, a, AccLoad, 1'b0);
        r.update |= g.update;
        if (g.fault != FaultNone) begin
          r.fault = g.fault;
          r.gpa = (g.fault == FaultGuest) ? pte_gpa : '0;
          r.implicit_access = g.fault == FaultGuest;
          return r;
        end
        host = g.host_ppn;
      end
      addr = {host, 12'h000} + 56'((vpn >> (9 * i)) & 9'h1ff) * 8;
      if (error_page.exists(addr[55:12])) begin
        r.fault = FaultAccess;
        return r;
      end
      pte = mem_read(view, addr);
      if (pte_reserved(pte, c.pbmte)) begin
        r.fault = FaultPage;
        return r;
      end
      if (pte[1] || pte[3]) break;
      if (i == 0 || nonleaf_reserved(pte)) begin
        r.fault = FaultPage;
        return r;
      end
      glob |= pte[5];
      r.path_ppn[r.path_len] = pte[53:10];
      r.path_global[r.path_len] = glob;
      r.path_len++;
      a = pte[53:10];
      i--;
    end

    // Leaf checks
    ppn = pte[53:10];
    if ((pte[63] && (i != 0 || ppn[3:0] != 4'b1000)) || (ppn & ppn_mask(
            size_of_level(i, 0)
        )) != 0) begin
      r.fault = FaultPage;
      return r;
    end
    mxr_eff = needs.virt ? (needs.vs_mxr | needs.mxr) : needs.mxr;
    sum_eff = needs.virt ? needs.vs_sum : needs.sum;
    if (!leaf_allows(pte, needs.access, needs.priv, sum_eff, mxr_eff, 0)) begin
      r.fault = FaultPage;
      return r;
    end
    if (!pte[6] || (needs.access == AccStore && !pte[7])) begin
      if (!c.adue) begin
        r.fault = FaultPage;
        return r;
      end
      // Writing a VS-stage PTE is an implicit store at the G stage
      if (c.two_stage) begin
        g = ref_gwalk(view, ci, a, AccStore, 1'b0);
        r.update |= g.update;
        if (g.fault != FaultNone) begin
          r.fault = g.fault;
          r.gpa = (g.fault == FaultGuest) ? pte_gpa : '0;
          r.implicit_access = g.fault == FaultGuest;
          return r;
        end
      end
      if (nomonitor.exists(addr)) begin
        r.fault = FaultAccess;
        return r;
      end
      pte[7] |= needs.access == AccStore;
      r.update = 1'b1;
    end
    vs_size = size_of_level(i, pte[63]);
    r.xlate.ppn = ppn & ~ppn_mask(vs_size);
    r.xlate.size = vs_size;
    r.xlate.vs_size = vs_size;
    r.xlate.pbmt = pte[62:61];
    r.xlate.global_map = glob | pte[5];
    r.xlate.s1 = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], d: pte[7]};
    r.xlate.s2_bare = !c.two_stage;
    if (!c.two_stage) return r;

    // Translate the final guest-physical address
    gppn = r.xlate.ppn | (44'(vpn) & ppn_mask(vs_size));
    g = ref_gwalk(view, ci, gppn, needs.access, needs.mxr);
    r.update |= g.update;
    if (g.fault != FaultNone) begin
      r.fault = g.fault;
      r.gpa   = (g.fault == FaultGuest) ? GpaWidth'({gppn, 12'h000}) : '0;
      return r;
    end
    r.xlate.size = (g.size < vs_size) ? g.size : vs_size;
    r.xlate.ppn  = g.host_ppn & ~ppn_mask(r.xlate.size);
    if (r.xlate.pbmt == 0) r.xlate.pbmt = g.pbmt;
    r.xlate.s2 = g.perm;
    return r;
  endfunction

  // Compare a result with a reference, D may have been set since by another walk
  function automatic bit xlate_matches(wren_xlate_t got, ref_t r, bit store, bit loose_d);
    wren_xlate_t want;
    want = r.xlate;
    if (store && !loose_d) return got == want;
    if (!loose_d && ((got.s1.d && !want.s1.d) || (got.s2.d && !want.s2.d))) return 0;
    got.s1.d  = 1'b0;
    got.s2.d  = 1'b0;
    want.s1.d = 1'b0;
    want.s2.d = 1'b0;
    return got == want;
  endfunction

  // ------------------------------------------------------------------
  // Page-table builder
  // ------------------------------------------------------------------
  logic [PpnWidth-1:0] next_table;

  function automatic logic [PpnWidth-1:0] alloc_table();
    logic [PpnWidth-1:0] p;
    p = next_table;
    next_table++;
    for (int k = 0; k < 512; k++) mem[{p, 12'h000}+56'(k*8)] = '0;
    return p;
  endfunction

  // The G-stage root is four pages on a 16 KiB boundary
  function automatic logic [PpnWidth-1:0] alloc_root4();
    logic [PpnWidth-1:0] p;
    next_table = (next_table + 3) & ~44'h3;
    p = alloc_table();
    for (int k = 0; k < 3; k++) void'(alloc_table());
    return p;
  endfunction

  // Walk the G stage down to a level, making tables, and return the slot address
  function automatic logic [55:0] gtable_slot(int ci, logic [PpnWidth-1:0] gppn, int level);
    logic [PpnWidth-1:0] tbl;
    logic [55:0] addr;
    logic [63:0] pte;
    int top;
    top = (contexts[ci].g_mode == ModeSv48) ? 3 : 2;
    tbl = contexts[ci].g_root;
    for (int i = top; i >= level; i--) begin
      addr = {tbl, 12'h000} + 56'((gppn >> (9 * i)) & ((i == top) ? 44'h7ff : 44'h1ff)) * 8;
      if (i == level) return addr;
      pte = mem_read(-1, addr);
      if (pte == 0) begin
        logic [PpnWidth-1:0] t;
        t = alloc_table();
        pte = {10'h0, t, 10'h001};
        mem[addr] = pte;
      end else if (pte[3:1] != 0 || !pte[0]) begin
        return '0;
      end
      tbl = pte[53:10];
    end
    return '0;
  endfunction

  // Map one G-stage page, returns 0 when the slot is taken
  function automatic bit gmap_page(int ci, logic [PpnWidth-1:0] gppn, int level, bit napot,
                                   logic [PpnWidth-1:0] ppn, logic [9:0] flags);
    logic [55:0] addr;
    addr = gtable_slot(ci, gppn, level);
    if (addr == 0) return 0;
    if (napot) begin
      addr &= ~56'h7f;
      for (int k = 0; k < 16; k++) if (mem_read(-1, addr + 56'(k * 8)) != 0) return 0;
      for (int k = 0; k < 16; k++) mem[addr+56'(k*8)] = {1'b1, 9'h0, ppn[43:4], 4'b1000, flags};
      return 1;
    end
    if (mem_read(-1, addr) != 0) return 0;
    mem[addr] = {10'h0, ppn, flags};
    return 1;
  endfunction

  // A VS-stage table page, placed by a 4 KiB G-stage mapping
  function automatic logic [PpnWidth-1:0] alloc_guest_table(int ci);
    logic [PpnWidth-1:0] gpa;
    logic [PpnWidth-1:0] host;
    gpa = next_guest_table[ci];
    next_guest_table[ci]++;
    host = alloc_table();
    void'(gmap_page(ci, gpa, 0, 0, host, 10'h0d7));
    guest_tables[ci][gpa] = host;
    return gpa;
  endfunction

  // Host page of a table, as placed by the builder
  function automatic logic [PpnWidth-1:0] table_host(int ci, logic [PpnWidth-1:0] tbl);
    if (contexts[ci].two_stage && guest_tables[ci].exists(tbl)) return guest_tables[ci][tbl];
    return tbl;
  endfunction

  function automatic logic [55:0] slot_addr(logic [PpnWidth-1:0] tbl, logic [VpnWidth-1:0] vpn,
                                            int level);
    return {tbl, 12'h000} + 56'((vpn >> (9 * level)) & 9'h1ff) * 8;
  endfunction

  // Walk down to a level, making tables, and return the slot address or zero on a clash
  function automatic logic [55:0] table_slot(int ci, logic [VpnWidth-1:0] vpn, int level,
                                             bit global_nonleaf);
    logic [PpnWidth-1:0] tbl;
    logic [55:0] addr;
    logic [63:0] pte;
    int top;
    top = (contexts[ci].mode == ModeSv48) ? 3 : 2;
    tbl = contexts[ci].root;
    for (int i = top; i > level; i--) begin
      addr = slot_addr(table_host(ci, tbl), vpn, i);
      pte  = mem_read(-1, addr);
      if (pte == 0) begin
        logic [PpnWidth-1:0] t;
        t = contexts[ci].two_stage ? alloc_guest_table(ci) : alloc_table();
        pte = {10'h0, t, 10'h001};
        pte[5] = global_nonleaf;
        mem[addr] = pte;
      end else if (pte[3:1] != 0 || !pte[0]) begin
        return '0;
      end
      tbl = pte[53:10];
    end
    return slot_addr(table_host(ci, tbl), vpn, level);
  endfunction

  // Map a guest-physical region of a VS-stage leaf at the G stage, in one or more pages
  task automatic gmap_region(int ci, logic [PpnWidth-1:0] gppn, wren_size_e vs_size);
    int level;
    bit napot;
    int pages;
    logic [PpnWidth-1:0] host;
    logic [PpnWidth-1:0] region;
    logic [PpnWidth-1:0] step;
    wren_size_e gsize;
    logic [9:0] flags;
    int gmax;
    gmax = (contexts[ci].g_mode == ModeSv48) ? 3 : 2;
    // Choose a G-stage page size, sometimes smaller than the VS-stage page
    case ($urandom_range(
        0, 5
    ))
      0: begin
        level = 0;
        napot = 0;
      end
      1: begin
        level = 0;
        napot = 1;
      end
      2: begin
        level = 1;
        napot = 0;
      end
      3: begin
        level = 2;
        napot = 0;
      end
      4: begin
        level = gmax;
        napot = 0;
      end
      default: begin
        level = (vs_size == Size4K) ? 0 : (vs_size == Size64K) ? 0 : 1;
        napot = vs_size == Size64K;
      end
    endcase
    if (vs_size >= Size1G && level < 2) level = 2;
    if (vs_size == Size2M && level == 0 && $urandom_range(0, 3) != 0) level = 1;
    gsize = size_of_level(level, napot);
    step  = ppn_mask(gsize) + 1;
    if (gsize >= vs_size) begin
      region = gppn & ~ppn_mask(gsize);
      pages  = 1;
    end else begin
      region = gppn & ~ppn_mask(vs_size);
      pages  = int'((ppn_mask(vs_size) + 1) / step);
    end
    host = {$urandom, $urandom};
    host &= 44'h0ff_ffff_ffff & ~ppn_mask(gsize);
    flags = 10'h0d1;
    flags[1] = $urandom_range(0, 5) != 0;
    flags[2] = flags[1] && $urandom_range(0, 3) != 0;
    flags[3] = $urandom_range(0, 2) == 0;
    if (!flags[1] && !flags[3]) flags[1] = 1'b1;
    flags[4] = $urandom_range(0, 19) != 0;
    flags[6] = $urandom_range(0, 3) != 0;
    flags[7] = $urandom_range(0, 2) != 0;
    for (int p = 0; p < pages; p++) begin
      logic [PpnWidth-1:0] h;
      h = host + 44'(p) * step;
      void'(gmap_page(ci, region + 44'(p) * step, level, napot, napot ? (h | 44'h8) : h, flags));
    end
  endtask

  // Map one page of a size at a level, returns 0 when the slot is taken
  function automatic bit map_page(int ci, logic [VpnWidth-1:0] vpn, int level, bit napot,
                                  logic [PpnWidth-1:0] ppn, logic [9:0] flags, logic [1:0] pbmt,
                                  bit global_nonleaf);
    logic [55:0] addr;
    logic [63:0] pte;
    addr = table_slot(ci, vpn, level, global_nonleaf);
    if (addr == 0) return 0;
    if (napot) begin
      logic [55:0] base;
      base = addr & ~56'h7f;
      for (int k = 0; k < 16; k++) begin
        if (mem_read(-1, base + 56'(k * 8)) != 0) return 0;
      end
      for (int k = 0; k < 16; k++) begin
        pte = {1'b1, pbmt, 7'h0, ppn[43:4], 4'b1000, flags};
        mem[base+56'(k*8)] = pte;
      end
      return 1;
    end
    if (mem_read(-1, addr) != 0) return 0;
    mem[addr] = {1'b0, pbmt, 7'h0, ppn, flags};
    return 1;
  endfunction

  // Mapped pages per context, for choosing addresses
  typedef struct {
    logic [VpnWidth-1:0] vpn;
    int level;
    bit napot;
  } mapping_t;
  mapping_t mappings[Contexts][$];

  function automatic logic [VpnWidth-1:0] random_vpn(int ci);
    logic [VpnWidth-1:0] v;
    int levels;
    v = {$urandom, $urandom};
    if (contexts[ci].mode == ModeBare) begin
      // Guest-physical addresses, a few past the G-stage limit
      levels = (contexts[ci].g_mode == ModeSv48) ? 4 : 3;
      if ($urandom_range(0, 19) != 0) v &= (38'd1 << (9 * levels + 2)) - 1;
      return v;
    end
    levels = (contexts[ci].mode == ModeSv48) ? 4 : 3;
    v &= (38'd1 << (9 * levels)) - 1;
    if (v[9*levels-1]) v |= ~((38'd1 << (9 * levels)) - 1);
    return v;
  endfunction

  // Build random tables for one context
  task automatic build_context(int ci, int pages);
    context_t c;
    c = contexts[ci];
    for (int n = 0; n < pages; n++) begin
      logic [VpnWidth-1:0] vpn;
      int level;
      bit napot;
      logic [PpnWidth-1:0] ppn;
      logic [9:0] flags;
      logic [1:0] pbmt;
      int pick;
      int top;
      vpn   = random_vpn(ci);
      pick  = $urandom_range(0, 99);
      napot = 0;
      top   = ((c.mode == ModeBare) ? c.g_mode : c.mode) == ModeSv48 ? 3 : 2;
      if (pick < 50) level = 0;
      else if (pick < 65) begin
        level = 0;
        napot = 1;
      end else if (pick < 82) level = 1;
      else if (pick < 94) level = 2;
      else level = top;
      ppn = {$urandom, $urandom};
      if (c.two_stage) ppn &= (44'd1 << ((c.g_mode == ModeSv48) ? 38 : 29)) - 1;
      if (c.two_stage && $urandom_range(0, 29) == 0) ppn[40] = 1'b1;
      ppn &= ~((44'd1 << (9 * level)) - 1);
      if (napot) ppn[3:0] = 4'b1000;
      // Bare VS stage: only G-stage regions
      if (c.two_stage && c.mode == ModeBare) begin
        if ($urandom_range(0, 9) != 0) gmap_region(ci, 44'(vpn), size_of_level(level, napot));
        mappings[ci].push_back('{vpn: vpn, level: level, napot: napot});
        continue;
      end
      // Mostly sane permissions, some reserved encodings
      flags = '0;
      flags[0] = ($urandom_range(0, 99) < 97);
      flags[1] = $urandom_range(0, 3) != 0;
      flags[2] = $urandom_range(0, 1);
      flags[3] = $urandom_range(0, 2) == 0;
      if (!flags[1] && !flags[3] && !flags[2]) flags[1] = 1'b1;
      flags[4] = $urandom_range(0, 1);
      flags[5] = $urandom_range(0, 9) == 0;
      flags[6] = $urandom_range(0, 3) != 0;
      flags[7] = $urandom_range(0, 2) != 0;
      flags[9:8] = $urandom;
      pbmt = ($urandom_range(0, 9) == 0) ? 2'($urandom) : 2'd0;
      if (map_page(ci, vpn, level, napot, ppn, flags, pbmt, $urandom_range(0, 19) == 0)) begin
        mappings[ci].push_back('{vpn: vpn, level: level, napot: napot});
        if (c.two_stage && $urandom_range(0, 14) != 0) begin
          gmap_region(ci, ppn, size_of_level(level, napot));
        end
      end
    end
  endtask

  // Write a PTE, or every PTE of its NAPOT group, so that a group stays uniform
  function automatic void write_group(logic [55:0] addr, logic [63:0] pte);
    logic [63:0] old;
    old = mem_read(-1, addr);
    if (pte[63] && !old[63] && pte[13:10] == 4'b1000) pte[10] = 1'b1;
    if (!old[63]) begin
      mem[addr] = pte;
      return;
    end
    for (int k = 0; k < 16; k++) mem[(addr&~56'h7f)+56'(k*8)] = pte;
  endfunction

  // Break some PTEs with every fault encoding
  task automatic corrupt_context(int ci, int count);
    for (int n = 0; n < count && mappings[ci].size() > 0; n++) begin
      mapping_t mp;
      context_t c;
      logic [55:0] addr;
      logic [63:0] pte;
      int lvl;
      c  = contexts[ci];
      mp = mappings[ci][$urandom_range(0, mappings[ci].size()-1)];
      if (c.mode == ModeBare || (c.two_stage && $urandom_range(0, 3) == 0)) begin
        // Break a G-stage PTE of a last-level table page or of the page itself
        logic [PpnWidth-1:0] gppn;
        int tables;
        tables = int'(next_guest_table[ci] - 44'h10_0000);
        if (c.mode != ModeBare && tables < 8) continue;
        gppn = (c.mode == ModeBare) ? 44'(mp.vpn) :
            44'h10_0000 + 44'($urandom_range(tables / 2, tables - 1));
        lvl = (c.mode == ModeBare) ? $urandom_range(0, 1) : 0;
        addr = gtable_slot(ci, gppn, lvl);
      end else begin
        lvl  = $urandom_range(mp.level, (c.mode == ModeSv48) ? 3 : 2);
        addr = table_slot(ci, mp.vpn, lvl, 0);
      end
      if (addr == 0) continue;
      pte = mem_read(-1, addr);
      if (pte == 0) continue;
      case ($urandom_range(
          0, 10
      ))
        0: pte[0] = 1'b0;
        1: pte[2:1] = 2'b10;
        2: pte[54+$urandom_range(0, 6)] = 1'b1;
        3: pte[62:61] = 2'd3;
        4: pte[63] = 1'b1;  // with a reserved NAPOT encoding, see below
        5: pte[62:61] = 2'd1;
        6: pte[10+$urandom_range(0, 3)] ^= 1'b1;
        7: pte[3:1] = 3'b000;
        8: pte[4] ^= 1'b1;
        9: pte[$urandom_range(0, 1) ? 6 : 7] = 1'b1;
        default: pte[6] = 1'b0;
      endcase
      write_group(addr, pte);
    end
  endtask

  // ------------------------------------------------------------------
  // Walk dispatch (the MTQ side)
  // ------------------------------------------------------------------
  typedef struct {
    int ci;
    wren_walk_req_t req;
    longint unsigned start;
    logic [EpochWidth-1:0] epoch_at_start;
    bit requeued;
    bit on_reserve;
  } walk_t;
  walk_t pending[$];
  walk_t outstanding[16];
  bit busy_tag[16];
  int unsigned walks_done = 0;
  int unsigned walks_issued = 0;
  int unsigned dispatch_gap = 3;
  int unsigned faults_seen[4];
  wren_walk_rsp_t last_result[int][logic [VpnWidth-1:0]];
  int unsigned mem_reads = 0;
  int unsigned context_ok[Contexts];
  int unsigned context_fault[Contexts];
  int unsigned split_sizes = 0;
  int unsigned implicit_faults = 0;
  int unsigned sizes_seen[5];
  longint unsigned walk_cycles = 0;
  longint unsigned walk_count_timed = 0;
  longint unsigned walk_cycles_max = 0;

  function automatic int free_tag();
    for (int t = 0; t < 16; t++) if (!busy_tag[t]) return t;
    return -1;
  endfunction

  function automatic wren_walk_req_t make_req(int ci, logic [VpnWidth-1:0] vpn, wren_needs_t needs);
    wren_walk_req_t w;
    context_t c;
    c = contexts[ci];
    w = '0;
    w.req.vpn = vpn;
    w.req.needs = needs;
    w.req.needs.virt = c.virt;
    w.req.enables.adue = c.virt ? c.g_adue : c.adue;
    w.req.enables.vs_adue = c.virt ? c.adue : 1'b0;
    w.req.enables.pbmte = c.virt ? c.g_pbmte : c.pbmte;
    w.req.enables.vs_pbmte = c.virt ? c.pbmte : 1'b0;
    w.req.stage1.mode = c.mode;
    w.req.stage1.asid = c.asid;
    w.req.stage1.root = c.root;
    w.req.stage2.mode = c.g_mode;
    w.req.stage2.vmid = c.vmid;
    w.req.stage2.root = c.g_root;
    w.victim_valid = $urandom_range(0, 1);
    w.victim_way = $urandom;
    return w;
  endfunction

  function automatic wren_needs_t random_needs();
    wren_needs_t n;
    n = '0;
    n.access = wren_access_e'($urandom_range(0, 3));
    n.priv = $urandom_range(0, 1) ? PrivS : PrivU;
    n.sum = $urandom_range(0, 1);
    n.mxr = $urandom_range(0, 3) == 0;
    n.vs_sum = $urandom_range(0, 1);
    n.vs_mxr = $urandom_range(0, 3) == 0;
    return n;
  endfunction

  // Queue a walk of a mapped or random page
  task automatic queue_random_walk();
    int ci;
    logic [VpnWidth-1:0] vpn;
    walk_t w;
    ci = $urandom_range(0, Contexts - 1);
    if (mappings[ci].size() > 0 && $urandom_range(0, 9) != 0) begin
      mapping_t mp;
      logic [VpnWidth-1:0] mask;
      mp   = mappings[ci][$urandom_range(0, mappings[ci].size()-1)];
      mask = mp.napot ? 38'hf : (38'd1 << (9 * mp.level)) - 1;
      vpn  = (mp.vpn & ~mask) | ({$urandom, $urandom} & mask);
    end else if ($urandom_range(0, 4) == 0) begin
      vpn = {$urandom, $urandom};
    end else begin
      vpn = random_vpn(ci);
    end
    w.ci  = ci;
    w.req = make_req(ci, vpn, random_needs());
    pending.push_back(w);
  endtask

  int unsigned gap = 0;
  bit dispatch_hold = 0;

  // Offer the next queued walk, also in the last reset cycle
  task automatic offer_walk();
    int t;
    t = free_tag();
    if (t >= 0) begin
      pending[0].req.entry = MtqIndexWidth'(t);
      busy_tag[t] = 1;
      walk_req <= pending[0].req;
      walk_requeued <= pending[0].requeued;
      walk_valid <= 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      gap = 0;
      if (dispatch_hold || pending.size() == 0) walk_valid <= 1'b0;
      else if (walk_valid !== 1'b1) offer_walk();
    end else if (walk_valid && walk_ready) begin
      walk_t w;
      w = pending.pop_front();
      w.start = cycle;
      w.epoch_at_start = epoch;
      w.on_reserve = u_dut.start[Walkers-1];
      if (w.requeued && w.on_reserve) fail("a requeued walk started on the reserve walker");
      outstanding[w.req.entry] = w;
      walks_issued++;
      walk_valid <= 1'b0;
      gap = $urandom_range(0, dispatch_gap);
    end else if (!walk_valid) begin
      if (gap > 0) gap--;
      else if (pending.size() > 0) offer_walk();
    end
  end

  // Reserve port, used by the directed requeue test only
  walk_t reserve_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid <= 1'b0;
    end else if (reserve_valid && reserve_ready) begin
      walk_t w;
      w = reserve_pending.pop_front();
      w.start = cycle;
      w.epoch_at_start = epoch;
      w.on_reserve = 1'b1;
      if (!u_dut.start[Walkers-1]) fail("a walk of the reserve port started on another walker");
      outstanding[w.req.entry] = w;
      walks_issued++;
      reserve_valid <= 1'b0;
    end else if (!reserve_valid && reserve_pending.size() > 0) begin
      int t;
      t = free_tag();
      if (t >= 0) begin
        reserve_pending[0].req.entry = MtqIndexWidth'(t);
        busy_tag[t] = 1;
        reserve_req <= reserve_pending[0].req;
        reserve_valid <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Memory model with an exclusive monitor
  // ------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    wren_mem_rsp_t   rsp;
  } mem_pending_t;
  mem_pending_t mem_queue[$];
  bit reserved[Walkers];
  bit excl_open[Walkers];
  logic [55:0] reserved_addr[Walkers];
  bit walker_waiting[Walkers];
  int unsigned reads_at[logic [55:0]];
  int unsigned excl_fails = 0;
  int unsigned ad_writes = 0;
  int unsigned releases = 0;
  int unsigned contends_done = 0;
  int unsigned errors_injected = 0;

  // Another agent stores to a PTE, breaking reservations
  function automatic void agent_store(logic [55:0] addr, logic [63:0] data);
    mem[addr] = data;
    for (int w = 0; w < Walkers; w++) begin
      if (reserved[w] && reserved_addr[w] == addr) reserved[w] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_req_ready <= 1'b0;
      mem_rsp_valid <= 1'b0;
      mem_queue.delete();
      for (int w = 0; w < Walkers; w++) begin
        reserved[w] = 0;
        excl_open[w] = 0;
        walker_waiting[w] = 0;
      end
    end else begin
      // Accept a request
      if (mem_req_valid && mem_req_ready && $test$plusargs("trace")) begin
        $display("[%0d] mem walker %0d op %0d addr %h data %h", cycle, mem_req.walker, mem_req.op,
                 mem_req.addr, mem_read(-1, mem_req.addr));
      end
      if (mem_req_valid && mem_req_ready) begin
        mem_pending_t p;
        int w;
        logic [55:0] addr;
        w = mem_req.walker;
        addr = mem_req.addr;
        p.rsp = '0;
        p.rsp.walker = mem_req.walker;
        p.due = cycle + (measure ? 40 : $urandom_range(lat_min, lat_max));
        if (addr[2:0] != 0) fail("misaligned PTE address");
        if (w >= Walkers) fail("memory request from a walker that does not exist");
        else if (walker_waiting[w]) fail($sformatf("walker %0d has two requests outstanding", w));
        unique case (mem_req.op)
          MemRead, MemReadExcl: begin
            p.rsp.write = 1'b0;
            p.rsp.rdata = mem_read(-1, addr);
            reads_at[addr]++;
            mem_reads++;
            p.rsp.resp = RespOkay;
            if (mem_req.op == MemReadExcl) begin
              if (excl_open[w]) fail("second exclusive read without a write or release");
              excl_open[w] = 1;
              reserved_addr[w] = addr;
            end
            if (error_page.exists(addr[55:12])) begin
              // Error responses carry junk data
              p.rsp.resp  = error_page[addr[55:12]];
              p.rsp.rdata = {$urandom, $urandom};
              errors_injected++;
            end else if (mem_req.op == MemReadExcl && !nomonitor.exists(addr)) begin
              p.rsp.resp  = RespExOkay;
              reserved[w] = 1;
              if (contend.exists(addr)) begin
                logic [63:0] other;
                other = mem_read(-1, addr);
                other[9:8] = other[9:8] + 2'd1;
                if ($urandom_range(0, 1)) other[7:6] = 2'b11;
                contend.delete(addr);
                contends_done++;
                agent_store(addr, other);
              end
            end
            mem_queue.push_back(p);
            walker_waiting[w] = 1;
          end
          MemWriteExcl: begin
            logic [63:0] now;
            p.rsp.write = 1'b1;
            now = mem_read(-1, addr);
            if (!excl_open[w] || reserved_addr[w] != addr) begin
              fail("exclusive write without an exclusive read of its address");
            end
            if (reserved[w] && (((mem_req.wdata & ~(PteA | PteD)) != (now & ~(PteA | PteD)))
                                || !mem_req.wdata[6] || ((mem_req.wdata & now) != now))) begin
              fail($sformatf(
                   "exclusive write changes more than A and D: %h over %h", mem_req.wdata, now));
            end
            excl_open[w] = 0;
            if (reserved[w] && reserved_addr[w] == addr) begin
              // A successful store breaks every other walker's reservation of the address
              agent_store(addr, mem_req.wdata);
              p.rsp.resp = RespExOkay;
              ad_writes++;
            end else begin
              p.rsp.resp = RespOkay;
              excl_fails++;
            end
            reserved[w] = 0;
            mem_queue.push_back(p);
            walker_waiting[w] = 1;
          end
          default: begin
            if (!excl_open[w]) fail("release without an exclusive read");
            releases++;
            reserved[w]  = 0;
            excl_open[w] = 0;
          end
        endcase
      end

      // Return the oldest due response, one a cycle
      mem_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int k = 0; k < mem_queue.size(); k++) begin
          if (mem_queue[k].due <= cycle && (pick < 0 || mem_queue[k].due < mem_queue[pick].due)) begin
            pick = k;
          end
        end
        if (pick >= 0) begin
          mem_rsp <= mem_queue[pick].rsp;
          mem_rsp_valid <= 1'b1;
          walker_waiting[mem_queue[pick].rsp.walker] = 0;
          mem_queue.delete(pick);
        end
      end
      mem_req_ready <= measure || ($urandom_range(0, 99) < ready_pct);
    end
  end

  // ------------------------------------------------------------------
  // Walk cache model
  // ------------------------------------------------------------------
  wren_pwc_fill_t pwc_table[$];
  logic pwc_answer_valid;
  wren_pwc_rsp_t pwc_answer;
  int unsigned pwc_hits = 0;
  int unsigned pwc_fills = 0;

  function automatic bit pwc_key_match(wren_pwc_fill_t e, wren_pwc_req_t q);
    int shift;
    shift = 9 * (e.level + 1);
    return e.stage == q.stage && e.mode == q.mode && e.guest == q.guest && e.root == q.root
        && (e.global_map || e.asid == q.asid) && (!e.guest || e.vmid == q.vmid)
        && ((e.vpn >> shift) == (q.vpn >> shift));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pwc_req_ready  <= 1'b0;
      pwc_fill_ready <= 1'b0;
      pwc_rsp_valid  <= 1'b0;
      pwc_answer_valid <= 1'b0;
    end else begin
      // Answer in the second cycle, as the registered walk cache does
      pwc_rsp_valid <= pwc_answer_valid;
      pwc_rsp <= pwc_answer;
      pwc_answer_valid <= 1'b0;
      if (pwc_req_valid && pwc_req_ready) begin
        wren_pwc_rsp_t r;
        int best;
        r = '0;
        r.walker = pwc_req.walker;
        best = -1;
        for (int k = 0; k < pwc_table.size(); k++) begin
          if (pwc_key_match(
                  pwc_table[k], pwc_req
              ) && (best < 0 || pwc_table[k].level < pwc_table[best].level)) begin
            best = k;
          end
        end
        if (best >= 0 && $urandom_range(0, 99) >= pwc_forget_pct) begin
          r.hit = 1'b1;
          r.global_map = pwc_table[best].global_map;
          r.level = pwc_table[best].level;
          r.ppn = pwc_table[best].ppn;
          pwc_hits++;
        end
        pwc_answer <= r;
        pwc_answer_valid <= 1'b1;
      end
      if (pwc_fill_valid && pwc_fill_ready) begin
        check_pwc_fill(pwc_fill);
        pwc_table.push_back(pwc_fill);
        if (pwc_table.size() > 64) void'(pwc_table.pop_front());
        pwc_fills++;
      end
      pwc_req_ready  <= measure || ($urandom_range(0, 99) < pwc_ready_pct);
      pwc_fill_ready <= measure || ($urandom_range(0, 99) < pwc_ready_pct);
    end
  end

  // Invalidate walk cache entries as the slice cleaning would
  function automatic void pwc_invalidate(wren_inv_op_t op);
    for (int k = pwc_table.size() - 1; k >= 0; k--) begin
      wren_pwc_fill_t e;
      bit hit;
      e   = pwc_table[k];
      hit = op.full;
      if (op.kind == FenceSfenceVma && !e.guest && (!op.use_id || e.asid == op.asid)) hit = 1;
      if (op.kind != FenceSfenceVma && e.guest) hit = 1;
      if (hit) pwc_table.delete(k);
    end
  endfunction

  // ------------------------------------------------------------------
  // Fill checks against the reference
  // ------------------------------------------------------------------
  longint unsigned last_mark_cycle = 0;
  bit change_pending = 0;
  wren_inv_op_t last_mark_op;
  bit mark_seen = 0;

  function automatic int context_of(logic guest, logic [AsidWidth-1:0] asid,
                                    logic [PpnWidth-1:0] root);
    for (int c = 0; c < Contexts; c++) begin
      if (contexts[c].virt == guest && contexts[c].asid == asid
          && (root == '0 || contexts[c].root == root))
        return c;
    end
    return -1;
  endfunction

  function automatic int context_of_vmid(logic [VmidWidth-1:0] vmid);
    for (int c = 0; c < Contexts; c++) begin
      if (contexts[c].two_stage && contexts[c].vmid == vmid) return c;
    end
    return -1;
  endfunction

  task automatic check_pwc_fill(wren_pwc_fill_t f);
    int ci;
    bit ok;
    ci = (f.stage == PwcStageG) ? context_of_vmid(f.vmid) : context_of(f.guest, f.asid, f.root);
    if (ci < 0) begin
      fail("walk cache fill for an unknown context");
      return;
    end
    ok = pwc_fill_fresh(-1, ci, f);
    if (!ok && snapshots.size() > 0 && (change_pending || cycle <= last_mark_cycle)) begin
      for (int s = 0; s < snapshots.size(); s++) ok |= pwc_fill_fresh(s, ci, f);
    end
    if (!ok)
      fail($sformatf(
           "walk cache fill disagrees with memory: level %0d vpn %h ppn %h", f.level, f.vpn, f.ppn
           ));
  endtask

  function automatic bit pwc_fill_fresh(int view, int ci, wren_pwc_fill_t f);
    ref_t r;
    wren_needs_t n;
    int top;
    int idx;
    n = '0;
    n.virt = contexts[ci].virt;
    if (f.stage == PwcStageG) begin
      gref_t g;
      g   = ref_gwalk(view, ci, 44'(f.vpn), AccLoad, 1'b1);
      top = (contexts[ci].g_mode == ModeSv48) ? 3 : 2;
      idx = top - 1 - f.level;
      if (idx < 0 || idx >= g.path_len || f.root != contexts[ci].g_root) return 0;
      return f.mode == contexts[ci].g_mode && g.path_ppn[idx] == f.ppn && !f.global_map;
    end
    r   = ref_walk(view, ci, f.vpn, n);
    top = (contexts[ci].mode == ModeSv48) ? 3 : 2;
    idx = top - 1 - f.level;
    if (idx < 0 || idx >= r.path_len) return 0;
    if (f.mode != contexts[ci].mode || f.stage != PwcStageS) return 0;
    // A walk cache hit does not carry the G bits of the levels it skips
    return r.path_ppn[idx] == f.ppn && (!f.global_map || r.path_global[idx]);
  endfunction

  typedef struct {
    wren_l2_fill_t fill;
    bit store;
    bit marked;
    longint unsigned marked_at;
  } expect_fill_t;
  expect_fill_t fills_expected[$];
  int unsigned fills_seen = 0;
  int unsigned gfills_seen = 0;
  int unsigned fills_dropped = 0;

  // A G-stage fill holds the G-stage leaf of its guest page
  task automatic check_gstage_fill();
    int ci;
    bit ok;
    ci = context_of_vmid(fill.word.vmid);
    if (ci < 0 || !fill.word.guest) begin
      fail("G-stage fill for an unknown guest");
      return;
    end
    ok = gstage_fill_fresh(-1, ci, fill.word, 0);
    if ($test$plusargs("trace")) begin
      $display("[%0d] G fill gppn %h vmid %0d %p", cycle, fill.word.vpn, fill.word.vmid,
               fill.word.xlate);
    end
    if (!ok && (change_pending || cycle <= last_mark_cycle)) begin
      for (int s = 0; s < snapshots.size(); s++) ok |= gstage_fill_fresh(s, ci, fill.word, 1);
    end
    if (!ok) begin
      gref_t g;
      g = ref_gwalk(-1, ci, 44'(fill.word.vpn), AccLoad, 1'b1);
      fail($sformatf(
           "G-stage fill is not in the page tables: gppn %h, last mark %0d",
           fill.word.vpn,
           last_mark_cycle
           ));
      $display("  got  %p", fill.word.xlate);
      $display("  want fault %0d base %h size %0d perm %p", g.fault, g.base, g.size, g.perm);
    end
    gstage_table.push_back(fill.word);
    if (gstage_table.size() > 32) void'(gstage_table.pop_front());
  endtask

  function automatic bit gstage_fill_fresh(int view, int ci, wren_l2_word_t word, bit loose_d);
    gref_t g;
    wren_xlate_t want;
    wren_xlate_t got;
    g = ref_gwalk(view, ci, 44'(word.vpn), AccLoad, 1'b1);
    if (g.fault != FaultNone) return 0;
    want = '0;
    want.ppn = g.base;
    want.size = g.size;
    want.vs_size = g.size;
    want.pbmt = g.pbmt;
    want.s1_bare = 1'b1;
    want.s2 = g.perm;
    got = word.xlate;
    if (!loose_d && got.s2.d && !want.s2.d) return 0;
    got.s2.d  = 1'b0;
    want.s2.d = 1'b0;
    return got == want && word.asid == '0;
  endfunction

  function automatic bit mark_hits_tb(wren_inv_op_t op, logic guest, logic [AsidWidth-1:0] asid,
                                      logic [VmidWidth-1:0] vmid);
    if (op.full) return 1;
    case (op.kind)
      FenceSfenceVma: return !guest && (!op.use_id || asid == op.asid);
      FenceHfenceVvma: return guest && (!op.use_id || asid == op.asid);
      default: return guest && (!op.use_id || vmid == op.vmid);
    endcase
  endfunction

  task automatic check_fill_transfer();
    begin
      if (fill_valid && fill_ready) begin
        int ci;
        ref_t r;
        bit ok;
        expect_fill_t e;
        fills_seen++;
        // Skip marked fills, which must never be written
        while (fill.word.kind == EntryCombined && fills_expected.size() > 0
               && fills_expected[0].fill != fill
               && fills_expected[0].marked) begin
          void'(fills_expected.pop_front());
          fills_dropped++;
        end
        if (fill.word.kind == EntryGStage) begin
          gfills_seen++;
        end else if (fills_expected.size() == 0) begin
          fail("L2 fill with no walk result behind it");
        end else begin
          e = fills_expected.pop_front();
          if (e.fill != fill) fail($sformatf("L2 fill differs from its walk result: %p", fill));
          if (e.marked && cycle > e.marked_at) fail("L2 fill written after its mark");
        end
        ci = context_of(fill.word.guest, fill.word.asid, '0);
        if (fill.word.kind == EntryGStage) begin
          check_gstage_fill();
        end else if (ci < 0) begin
          fail("L2 fill for an unknown context");
        end else begin
          wren_needs_t n;
          n = '0;
          n.virt = fill.word.guest;
          n.access = e.store ? AccStore : AccLoad;
          n.priv = fill.word.xlate.s1.u ? PrivU : PrivS;
          n.mxr = 1'b1;
          n.vs_mxr = 1'b1;
          r = ref_walk(-1, ci, fill.word.vpn, n);
          ok = (r.fault == FaultNone) && xlate_matches(fill.word.xlate, r, 0, 0);
          if (!ok && snapshots.size() > 0 && (change_pending || cycle <= last_mark_cycle)) begin
            for (int s = 0; s < snapshots.size(); s++) begin
              r = ref_walk(s, ci, fill.word.vpn, n);
              ok |= (r.fault == FaultNone) && xlate_matches(fill.word.xlate, r, 0, 1);
            end
          end
          if (!ok) fail($sformatf("L2 fill is not in the page tables: vpn %h", fill.word.vpn));
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Walk result checks
  // ------------------------------------------------------------------
  int unsigned nofill_results = 0;
  int unsigned stale_results = 0;
  int unsigned shared_results = 0;
  int unsigned leaf_results = 0;
  int unsigned other_needs_checked = 0;

  // Judge another access to the page from this result, as the MTQ judges a requester merged
  // behind the walk, and compare with the reference walk of that access
  task automatic check_other_needs(walk_t w, wren_needs_t other);
    ref_t ro;
    wren_check_t chk;
    context_t c;
    bit store;
    bit s1_adue;
    string why;
    c = contexts[w.ci];
    ro = ref_walk(-1, w.ci, w.req.req.vpn, other);
    store = other.access == AccStore;
    s1_adue = c.adue;
    chk = perm_check(walk_rsp.xlate, other);
    why = "";
    if (walk_rsp.fault != FaultNone && walk_rsp.fault_shared) begin
      if (ro.fault != walk_rsp.fault || (ro.fault == FaultGuest && (ro.gpa != walk_rsp.gpa
          || ro.implicit_access != walk_rsp.implicit_access))) begin
        why = "shared fault";
      end
    end else if (!chk.s1_ok) begin
      if (ro.fault != FaultPage) why = "VS-stage check fails";
    end else if (store && !walk_rsp.xlate.s1_bare && !walk_rsp.xlate.s1.d) begin
      if (!s1_adue && ro.fault != FaultPage) why = "VS-stage D clear without ADUE";
    end else if (!chk.s2_ok) begin
      if (ro.fault != FaultGuest || ro.gpa != walk_rsp.gpa || ro.implicit_access)
        why = "G-stage check fails";
    end else if (!chk.dirty_ok) begin
      if (!c.g_adue && (ro.fault != FaultGuest || ro.gpa != walk_rsp.gpa || ro.implicit_access))
        why = "G-stage D clear without ADUE";
    end else begin
      if (ro.fault != FaultNone || ro.update || !xlate_matches(walk_rsp.xlate, ro, store, !store))
        why = "every check passes";
    end
    other_needs_checked++;
    if (why != "") begin
      fail($sformatf("walk %0d ctx %0d vpn %h, %s: access %0d priv %0d wants fault %0d update %0d",
                     walk_rsp.entry, w.ci, w.req.req.vpn, why, other.access, other.priv, ro.fault,
                     ro.update));
      $display("  dispatched access %0d priv %0d, fault %0d shared %0d leaf %0d gpa %h want %h",
               w.req.req.needs.access, w.req.req.needs.priv, walk_rsp.fault,
               walk_rsp.fault_shared, walk_rsp.leaf_valid, walk_rsp.gpa, ro.gpa);
      $display("  got  %p", walk_rsp.xlate);
      $display("  want %p", ro.xlate);
    end
  endtask
  bit expect_restart_epoch = 0;

  int unsigned requeues = 0;

  task automatic check_walk_result();
    if (walk_rsp_valid) begin
      walk_t w;
      ref_t r;
      bit ok;
      bit store;
      int t;
      t = walk_rsp.entry;
      if (!busy_tag[t]) begin
        fail($sformatf("walk result for idle entry %0d", t));
      end else if (walk_rsp.requeue) begin
        // Queue a walk that the reserve walker sent back ahead of the others, as the MTQ does
        w = outstanding[t];
        busy_tag[t] = 0;
        requeues++;
        if (!w.on_reserve) fail($sformatf("walk %0d requeued by a walker other than the reserve", t));
        if (!walk_rsp.nofill) fail($sformatf("requeued walk %0d without no-fill", t));
        w.requeued = 1'b1;
        if (walk_valid) pending.insert(1, w);
        else pending.push_front(w);
      end else begin
        w = outstanding[t];
        busy_tag[t] = 0;
        walks_done++;
        store = w.req.req.needs.access == AccStore;
        if (measure) begin
          walk_cycles += cycle - w.start;
          walk_count_timed++;
          if (cycle - w.start > walk_cycles_max) walk_cycles_max = cycle - w.start;
        end

        // Epoch lies between the dispatch epoch and now
        if (epoch_newer(
                w.epoch_at_start, walk_rsp.epoch
            ) || epoch_newer(
                walk_rsp.epoch, epoch
            )) begin
          fail($sformatf(
               "walk epoch %0d outside [%0d, %0d]", walk_rsp.epoch, w.epoch_at_start, epoch));
        end

        r = ref_walk(-1, w.ci, w.req.req.vpn, w.req.req.needs);
        ok = (walk_rsp.fault == r.fault) && (walk_rsp.implicit_access == r.implicit_access) &&
            (r.fault != FaultNone || xlate_matches(walk_rsp.xlate, r, store, 0)) &&
            (r.fault != FaultGuest || walk_rsp.gpa == r.gpa);
        // Check the shared-fault and leaf marks against other accesses to the page, while the
        // tables are as the walk read them
        if (ok && !walk_rsp.nofill && walk_rsp.epoch == epoch
            && !change_pending) begin
          if (walk_rsp.fault_shared) shared_results++;
          if (walk_rsp.leaf_valid) leaf_results++;
          if (walk_rsp.fault_shared || walk_rsp.leaf_valid || walk_rsp.fault == FaultNone) begin
            for (int k = 0; k < 6; k++) begin
              wren_needs_t other;
              other = random_needs();
              other.virt = w.req.req.needs.virt;
              check_other_needs(w, other);
            end
          end
        end
        if (walk_rsp.fault_shared && walk_rsp.leaf_valid) fail("walk result both shared and leaf");
        // A result registered between a page-table change and the edge that takes its mark was
        // read before the change
        if (!ok && (walk_rsp.nofill || walk_rsp.epoch != epoch || change_pending
                    || cycle <= last_mark_cycle + 1)) begin
          for (int s = 0; s < snapshots.size(); s++) begin
            ref_t rs;
            rs = ref_walk(s, w.ci, w.req.req.vpn, w.req.req.needs);
            if (walk_rsp.fault == rs.fault && walk_rsp.implicit_access == rs.implicit_access
                && (rs.fault != FaultNone || xlate_matches(walk_rsp.xlate, rs, store, 1))
                && (rs.fault != FaultGuest || walk_rsp.gpa == rs.gpa)) begin
              ok = 1;
              stale_results++;
            end
          end
        end
        if (!ok) begin
          fail($sformatf(
               "walk %0d ctx %0d vpn %h access %0d priv %0d: fault %0d want %0d",
               t,
               w.ci,
               w.req.req.vpn,
               w.req.req.needs.access,
               w.req.req.needs.priv,
               walk_rsp.fault,
               r.fault
               ));
          $display("  gpa %h implicit %0d want %h %0d", walk_rsp.gpa, walk_rsp.implicit_access,
                   r.gpa, r.implicit_access);
          $display("  started %0d epoch %0d, answered epoch %0d nofill %0d, epoch now %0d",
                   w.start, w.epoch_at_start, walk_rsp.epoch, walk_rsp.nofill, epoch);
          $display("  got  %p", walk_rsp.xlate);
          $display("  want %p", r.xlate);
        end
        // A translation is answered only once its A and D bits are in memory
        if (walk_rsp.fault == FaultNone && !walk_rsp.nofill && walk_rsp.epoch == epoch
            && r.fault == FaultNone && r.update) begin
          fail($sformatf(
               "walk %0d ctx %0d vpn %h answered before its A/D update", t, w.ci, w.req.req.vpn));
        end
        faults_seen[walk_rsp.fault]++;
        last_result[w.ci][w.req.req.vpn] = walk_rsp;
        if (walk_rsp.fault == FaultNone) context_ok[w.ci]++;
        else context_fault[w.ci]++;
        if (walk_rsp.fault == FaultNone && walk_rsp.xlate.size != walk_rsp.xlate.vs_size)
          split_sizes++;
        if (walk_rsp.fault == FaultGuest && walk_rsp.implicit_access) implicit_faults++;
        if (walk_rsp.fault == FaultNone) sizes_seen[walk_rsp.xlate.size]++;
        if (walk_rsp.nofill) nofill_results++;

        // Expect a fill for every unmarked translation
        if (walk_rsp.fault == FaultNone && !walk_rsp.nofill) begin
          expect_fill_t e;
          e.fill = '0;
          e.fill.word.vpn = w.req.req.vpn;
          e.fill.word.asid = w.req.req.stage1.asid;
          e.fill.word.vmid = w.req.req.needs.virt ? w.req.req.stage2.vmid : '0;
          e.fill.word.guest = w.req.req.needs.virt;
          e.fill.word.kind = EntryCombined;
          e.fill.word.xlate = walk_rsp.xlate;
          e.fill.victim_valid = w.req.victim_valid;
          e.fill.victim_way = w.req.victim_way;
          e.store = store;
          // The fill was queued in the cycle before the result
          e.marked = mark_seen && (last_mark_cycle >= cycle - 1) &&
              mark_hits_tb(last_mark_op, e.fill.word.guest, e.fill.word.asid, e.fill.word.vmid);
          e.marked_at = last_mark_cycle;
          fills_expected.push_back(e);
        end
      end
    end
  endtask

  // Check results before the fills they queued
  always @(posedge clk) begin
    if (rst_n) begin
      check_walk_result();
      check_fill_transfer();
      fill_ready <= measure || ($urandom_range(0, 99) < sink_pct);
    end else begin
      fill_ready <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // G-stage entries of the slice, answering walker lookups
  // ------------------------------------------------------------------
  wren_l2_word_t gstage_table[$];
  typedef struct {
    longint unsigned   due;
    wren_glookup_rsp_t rsp;
  } glookup_pending_t;
  glookup_pending_t glookup_queue[$];
  int unsigned glookups = 0;
  int unsigned glookup_hits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      glookup_ready <= 1'b0;
      glookup_rsp_valid <= 1'b0;
      glookup_queue.delete();
    end else begin
      if (glookup_valid && glookup_ready) begin
        glookup_pending_t p;
        p.due = cycle + $urandom_range(1, 5);
        p.rsp = '0;
        p.rsp.walker = glookup_req.walker;
        glookups++;
        foreach (gstage_table[k]) begin
          logic [VpnWidth-1:0] mask;
          mask = size_mask(gstage_table[k].xlate.size);
          if (gstage_table[k].vmid == glookup_req.vmid
              && (gstage_table[k].vpn & ~mask) == (glookup_req.gppn & ~mask)) begin
            p.rsp.hit   = 1'b1;
            p.rsp.xlate = gstage_table[k].xlate;
          end
        end
        if ($urandom_range(0, 99) < glookup_miss_pct) p.rsp.hit = 1'b0;
        if (p.rsp.hit) glookup_hits++;
        if ($test$plusargs("trace")) begin
          $display("[%0d] glookup walker %0d gppn %h vmid %0d hit %0d %p", cycle,
                   glookup_req.walker, glookup_req.gppn, glookup_req.vmid, p.rsp.hit, p.rsp.xlate);
        end
        glookup_queue.push_back(p);
      end
      glookup_rsp_valid <= 1'b0;
      if (glookup_queue.size() > 0 && glookup_queue[0].due <= cycle) begin
        glookup_rsp <= glookup_queue[0].rsp;
        glookup_rsp_valid <= 1'b1;
        void'(glookup_queue.pop_front());
      end
      glookup_ready <= $urandom_range(0, 99) < pwc_ready_pct;
    end
  end

  // ------------------------------------------------------------------
  // Marking and epochs
  // ------------------------------------------------------------------
  int unsigned marks_sent = 0;
  bit mark_pending = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (mark_pending && !mark_done) fail("mark_done missing after a mark");
      mark_pending <= mark_valid;
      if (mark_done && !mark_pending) fail("mark_done without a mark");
      if (cycle > Watchdog) begin
        $display("[%0d] ERROR: watchdog expired", cycle);
        $display("0 passed, 1 failed");
        $fatal(1, "watchdog");
      end
    end else begin
      mark_pending <= 1'b0;
    end
  end

  task automatic send_mark(wren_inv_op_t op);
    mark_op <= op;
    mark_epoch <= epoch + 1'b1;
    mark_valid <= 1'b1;
    @(posedge clk);
    last_mark_cycle = cycle;
    change_pending = 0;
    last_mark_op = op;
    mark_seen = 1;
    marks_sent++;
    foreach (fills_expected[k]) begin
      if (!fills_expected[k].marked && mark_hits_tb(
              op,
              fills_expected[k].fill.word.guest,
              fills_expected[k].fill.word.asid,
              fills_expected[k].fill.word.vmid
          )) begin
        fills_expected[k].marked = 1;
        fills_expected[k].marked_at = cycle;
      end
    end
    mark_valid <= 1'b0;
  endtask

  // Clean the way the shootdown engine does and advance the epoch
  task automatic shootdown(wren_inv_op_t op, int pwc_delay);
    send_mark(op);
    while (!mark_done) @(posedge clk);
    repeat (pwc_delay) @(posedge clk);
    pwc_invalidate(op);
    if (op.full || op.kind == FenceHfenceGvma) gstage_table.delete();
    repeat ($urandom_range(0, 4)) @(posedge clk);
    epoch <= epoch + 1'b1;
    @(posedge clk);
  endtask

  function automatic wren_inv_op_t context_op(int ci);
    wren_inv_op_t op;
    op = '0;
    op.kind = contexts[ci].virt ? FenceHfenceVvma : FenceSfenceVma;
    op.use_id = 1'b1;
    op.asid = contexts[ci].asid;
    op.vmid = contexts[ci].vmid;
    op.vpn = '0;
    return op;
  endfunction

  // Change one PTE of a context, then shoot it down
  task automatic change_and_fence(int ci);
    mapping_t mp;
    logic [55:0] addr;
    logic [63:0] pte;
    int lvl;
    wren_inv_op_t op;
    if (mappings[ci].size() == 0) return;
    mp = mappings[ci][$urandom_range(0, mappings[ci].size()-1)];
    op = context_op(ci);
    if (contexts[ci].two_stage && (contexts[ci].mode == ModeBare || $urandom_range(0, 1))) begin
      // Change a G-stage PTE of a table page or of a guest page
      logic [PpnWidth-1:0] gppn;
      gppn = (contexts[ci].mode == ModeBare) ? 44'(mp.vpn) :
          44'h10_0000 + 44'($urandom_range(0, int'(next_guest_table[ci] - 44'h10_0000) - 1));
      lvl = $urandom_range(0, 1);
      addr = gtable_slot(ci, gppn, lvl);
      op.kind = FenceHfenceGvma;
    end else begin
      lvl  = $urandom_range(mp.level, (contexts[ci].mode == ModeSv48) ? 3 : 2);
      addr = table_slot(ci, mp.vpn, lvl, 0);
    end
    if (addr == 0) return;
    // Write at the falling edge, so that a result registered at this rising edge is checked
    // against the tables that it was read from
    @(negedge clk);
    snapshots.push_back(mem);
    if (snapshots.size() > 3) void'(snapshots.pop_front());
    pte = mem_read(-1, addr);
    if ($urandom_range(0, 1)) pte[0] = 1'b0;
    else pte[53:10] = pte[53:10] ^ (44'd1 << (9 * lvl + $urandom_range(0, 3)));
    change_pending = 1;
    write_group(addr, pte);
    if ($test$plusargs("trace")) begin
      $display("[%0d] change ctx %0d kind %0d addr %h pte %h", cycle, ci, op.kind, addr, pte);
    end
    shootdown(op, $urandom_range(0, 12));
    if ($test$plusargs("trace")) $display("[%0d] shootdown done, epoch %0d", cycle, epoch);
  endtask

  // ------------------------------------------------------------------
  // Test sequences
  // ------------------------------------------------------------------
  task automatic setup_contexts(bit adue_on);
    next_table = 44'h100;
    mem.delete();
    error_page.delete();
    nomonitor.delete();
    contend.delete();
    snapshots.delete();
    pwc_table.delete();
    gstage_table.delete();
    // Bare guests, plain guests, nested guests and a guest with a bare VS stage
    for (int c = 0; c < Contexts; c++) begin
      mappings[c].delete();
      guest_tables[c].delete();
      next_guest_table[c] = 44'h10_0000;
      contexts[c].virt = c >= 2;
      contexts[c].two_stage = c >= 4;
      contexts[c].mode = (c == 6) ? ModeBare : (c % 2) ? ModeSv48 : ModeSv39;
      contexts[c].g_mode = (c < 4) ? ModeBare : (c == 5 || c == 7) ? ModeSv48 : ModeSv39;
      contexts[c].asid = AsidWidth'(c + 1);
      contexts[c].vmid = contexts[c].virt ? VmidWidth'(c + 5) : '0;
      contexts[c].g_root = contexts[c].two_stage ? alloc_root4() : '0;
      contexts[c].root = '0;
      if (contexts[c].mode != ModeBare) begin
        contexts[c].root = contexts[c].two_stage ? alloc_guest_table(c) : alloc_table();
      end
      contexts[c].adue = adue_on ? (c != 1) : 1'b0;
      contexts[c].pbmte = c != 2;
      contexts[c].g_adue = adue_on ? (c != 5) : 1'b0;
      contexts[c].g_pbmte = c != 7;
    end
  endtask

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while ((pending.size() > 0 || walk_valid || busy_any()) && n < limit) begin
      @(posedge clk);
      n++;
    end
    repeat (20) @(posedge clk);
    if (n >= limit) fail("walks did not drain");
  endtask

  function automatic bit busy_any();
    for (int t = 0; t < 16; t++) if (busy_tag[t]) return 1;
    return 0;
  endfunction

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, name, errors - errors_before);
    end
  endtask

  // Random walks over every page size and fault
  task automatic test_random(string name, int walks, bit with_errors, bit with_marks);
    int unsigned start_errors;
    start_errors = errors;
    setup_contexts(1);
    for (int c = 0; c < Contexts; c++) build_context(c, 60);
    for (int c = 0; c < Contexts; c++) corrupt_context(c, 10);
    if (with_errors) begin
      // Some table pages answer with errors, some PTEs have no monitor or a rival store
      for (int k = 0; k < 4; k++) begin
        error_page[44'h100+44'($urandom_range(4, 200))] = $urandom_range(0, 1) ? RespSlvErr :
            RespDecErr;
      end
      for (int c = 0; c < Contexts; c++) begin
        for (int k = 0; k < 8 && mappings[c].size() > 0; k++) begin
          mapping_t mp;
          logic [55:0] addr;
          mp   = mappings[c][$urandom_range(0, mappings[c].size()-1)];
          addr = table_slot(c, mp.vpn, mp.level, 0);
          if (addr == 0) continue;
          if (k < 2) nomonitor[addr] = 1;
          else contend[addr] = 1;
        end
      end
    end
    for (int n = 0; n < walks; n++) begin
      queue_random_walk();
      if (with_marks && $urandom_range(0, 24) == 0) begin
        while (pending.size() > 4) @(posedge clk);
        if ($urandom_range(0, 2) == 0) change_and_fence($urandom_range(0, Contexts - 1));
        else begin
          wren_inv_op_t op;
          op = context_op($urandom_range(0, Contexts - 1));
          if ($urandom_range(0, 5) == 0) op.full = 1'b1;
          shootdown(op, $urandom_range(0, 12));
        end
      end
      while (pending.size() > 8) @(posedge clk);
    end
    wait_idle(200000);
    finish_test(name, start_errors);
  endtask

  // Queue one walk and wait for its answer
  task automatic walk_one(int ci, logic [VpnWidth-1:0] vpn, wren_access_e access);
    walk_t w;
    wren_needs_t n;
    n = '0;
    n.access = access;
    n.priv = PrivS;
    w.ci = ci;
    w.req = make_req(ci, vpn, n);
    pending.push_back(w);
    wait_idle(20000);
  endtask

  // Expect a fault and guest-physical address worked out by hand
  task automatic expect_result(int ci, logic [VpnWidth-1:0] vpn, wren_fault_e fault,
                               logic [GpaWidth-1:0] gpa, logic implicit_access, string what);
    wren_walk_rsp_t r;
    if (!last_result.exists(ci) || !last_result[ci].exists(vpn)) begin
      fail($sformatf("%s: no result", what));
      return;
    end
    r = last_result[ci][vpn];
    if (r.fault != fault || (fault == FaultGuest && (r.gpa != gpa || r.implicit_access != implicit_access))) begin
      fail($sformatf(
           "%s: fault %0d gpa %h implicit %0d, want %0d %h %0d",
           what,
           r.fault,
           r.gpa,
           r.implicit_access,
           fault,
           gpa,
           implicit_access
           ));
    end
  endtask

  // Nested walks over every G-stage case
  task automatic test_directed_nested();
    int unsigned start_errors;
    logic [55:0] addr;
    logic [PpnWidth-1:0] table_x;
    logic [PpnWidth-1:0] table_y;
    int unsigned reads_before;
    start_errors = errors;
    setup_contexts(1);
    last_result.delete();
    // Plain 4 KiB over 4 KiB, and a guest page with no G-stage mapping
    void'(map_page(4, 38'h10, 0, 0, 44'h2000, 10'h0c3, 2'd0, 0));
    void'(gmap_page(4, 44'h2000, 0, 0, 44'h7000, 10'h0d7));
    void'(map_page(4, 38'h11, 0, 0, 44'h2001, 10'h0c3, 2'd0, 0));
    // VS 2 MiB over G 4 KiB, VS 4 KiB over G 2 MiB, VS 1 GiB over G 2 MiB
    void'(map_page(4, 38'h400, 1, 0, 44'h4000, 10'h0c3, 2'd0, 0));
    void'(gmap_page(4, 44'h4005, 0, 0, 44'h8005, 10'h0d7));
    void'(map_page(4, 38'h12, 0, 0, 44'h20_0033, 10'h0c3, 2'd1, 0));
    void'(gmap_page(4, 44'h20_0000, 1, 0, 44'h60_0000, 10'h0d7));
    void'(map_page(4, 38'h8_0000, 2, 0, 44'h4_0000, 10'h0c3, 2'd0, 0));
    void'(gmap_page(4, 44'h4_0000, 1, 0, 44'ha0_0000, 10'h0d7));
    // Guest-physical address past the Sv39x4 limit
    void'(map_page(4, 38'h13, 0, 0, 44'h2000_0000, 10'h0c3, 2'd0, 0));
    // VS table page without G-stage U, and one without G-stage W under an A update
    void'(map_page(4, 38'h800, 0, 0, 44'h2100, 10'h0c3, 2'd0, 0));
    table_x = mem_read(-1, table_slot(4, 38'h800, 1, 0)) >> 10;
    addr = gtable_slot(4, table_x, 0);
    mem[addr] = mem_read(-1, addr) & ~64'h10;
    void'(map_page(4, 38'ha00, 0, 0, 44'h2200, 10'h003, 2'd0, 0));
    void'(gmap_page(4, 44'h2200, 0, 0, 44'h7200, 10'h0d7));
    table_y = mem_read(-1, table_slot(4, 38'ha00, 1, 0)) >> 10;
    addr = gtable_slot(4, table_y, 0);
    mem[addr] = mem_read(-1, addr) & ~64'h4;
    // G-stage leaf with A and D clear, VS leaf with A and D clear
    void'(map_page(4, 38'h14, 0, 0, 44'h3000, 10'h0c7, 2'd0, 0));
    void'(gmap_page(4, 44'h3000, 0, 0, 44'h9000, 10'h017));
    void'(map_page(4, 38'h15, 0, 0, 44'h3001, 10'h007, 2'd0, 0));
    void'(gmap_page(4, 44'h3001, 0, 0, 44'h9001, 10'h0d7));
    // Bare VS stage
    void'(gmap_page(6, 44'h77, 0, 0, 44'hbeef, 10'h0d7));

    walk_one(4, 38'h10, AccLoad);
    walk_one(4, 38'h11, AccLoad);
    walk_one(4, 38'h405, AccLoad);
    walk_one(4, 38'h406, AccLoad);
    walk_one(4, 38'h12, AccLoad);
    walk_one(4, 38'h8_0123, AccLoad);
    walk_one(4, 38'h13, AccLoad);
    walk_one(4, 38'h800, AccLoad);
    walk_one(4, 38'ha00, AccLoad);
    walk_one(4, 38'h14, AccLoad);
    walk_one(4, 38'h14, AccStore);
    walk_one(4, 38'h15, AccStore);
    walk_one(6, 38'h77, AccLoad);
    walk_one(6, 38'h78, AccLoad);
    walk_one(6, 38'h2000_0078, AccLoad);

    expect_result(4, 38'h10, FaultNone, '0, 0, "4 KiB over 4 KiB");
    expect_result(4, 38'h11, FaultGuest, 50'h2001000, 0, "final page unmapped");
    expect_result(4, 38'h405, FaultNone, '0, 0, "2 MiB over 4 KiB");
    if (last_result[4][38'h405].xlate.size != Size4K || last_result[4][38'h405].xlate.vs_size != Size2M
        || last_result[4][38'h405].xlate.ppn != 44'h8005) begin
      fail("combined entry of a 2 MiB VS page over a 4 KiB G page");
    end
    expect_result(4, 38'h406, FaultGuest, 50'h4006000, 0, "second page of a 2 MiB VS page");
    expect_result(4, 38'h12, FaultNone, '0, 0, "4 KiB over 2 MiB");
    if (last_result[4][38'h12].xlate.ppn != 44'h60_0033 || last_result[4][38'h12].xlate.pbmt != 2'd1) begin
      fail("combined entry of a 4 KiB VS page over a 2 MiB G page");
    end
    expect_result(4, 38'h8_0123, FaultNone, '0, 0, "1 GiB over 2 MiB");
    if (last_result[4][38'h8_0123].xlate.size != Size2M
        || last_result[4][38'h8_0123].xlate.vs_size != Size1G) begin
      fail("combined entry of a 1 GiB VS page over a 2 MiB G page");
    end
    expect_result(4, 38'h13, FaultGuest, 50'h200_0000_0000, 0, "address past Sv39x4");
    expect_result(4, 38'h800, FaultGuest, GpaWidth'({table_x, 12'h000}), 1, "table without U");
    expect_result(4, 38'ha00, FaultGuest, GpaWidth'({table_y, 12'h000}), 1, "A update without W");
    expect_result(4, 38'h14, FaultNone, '0, 0, "G-stage A and D update");
    if ((mem_read(-1, gtable_slot(4, 44'h3000, 0)) & 64'hc0) != 64'hc0) begin
      fail("G-stage A and D not set in memory");
    end
    expect_result(4, 38'h15, FaultNone, '0, 0, "VS-stage A and D update");
    if ((mem_read(-1, table_slot(4, 38'h15, 0, 0)) & 64'hc0) != 64'hc0) begin
      fail("VS-stage A and D not set in memory");
    end
    expect_result(6, 38'h77, FaultNone, '0, 0, "bare VS stage");
    expect_result(6, 38'h78, FaultGuest, 50'h78000, 0, "bare VS stage, unmapped");
    expect_result(6, 38'h2000_0078, FaultGuest, 50'h200_0007_8000, 0, "bare VS stage, too wide");

    // Sv48 over Sv48x4 with no walk cache and no G-stage entries takes 24 reads
    void'(map_page(5, 38'h55, 0, 0, 44'h5000, 10'h0c3, 2'd0, 0));
    void'(gmap_page(5, 44'h5000, 0, 0, 44'h7777, 10'h0d7));
    ctrl.pwc_enable = 1'b0;
    ctrl.l2_enable = 1'b0;
    reads_before = mem_reads;
    walk_one(5, 38'h55, AccLoad);
    expect_result(5, 38'h55, FaultNone, '0, 0, "Sv48 over Sv48x4");
    $display("[%0d] Sv48 over Sv48x4 walk made %0d memory reads", cycle, mem_reads - reads_before);
    if (mem_reads - reads_before != 24) fail("Sv48 over Sv48x4 walk is not 24 reads");
    ctrl.pwc_enable = 1'b1;
    ctrl.l2_enable  = 1'b1;
    finish_test("directed nested walks", start_errors);
  endtask

  // Marks drop queued fills of their context only
  task automatic test_fill_marking();
    int unsigned start_errors;
    int unsigned seen_before;
    start_errors = errors;
    setup_contexts(1);
    for (int k = 0; k < 8; k++) begin
      void'(map_page(0, 38'h2000 + 38'(k), 0, 0, 44'h6000 + 44'(k), 10'h0c3, 2'd0, 0));
      void'(map_page(1, 38'h2000 + 38'(k), 0, 0, 44'h6100 + 44'(k), 10'h0c3, 2'd0, 0));
    end
    // Hold the fill port, fill the queue, then mark the other context
    sink_pct = 0;
    for (int k = 0; k < Walkers; k++) walk_one(0, 38'h2000 + 38'(k), AccLoad);
    seen_before = fills_seen;
    shootdown(context_op(1), 0);
    sink_pct = 100;
    repeat (30) @(posedge clk);
    if (fills_seen - seen_before != Walkers) fail("a mark dropped fills of another context");
    // Hold again and mark the same context
    sink_pct = 0;
    repeat (3) @(posedge clk);
    for (int k = 0; k < Walkers; k++) walk_one(1, 38'h2000 + 38'(k), AccLoad);
    seen_before = fills_seen;
    shootdown(context_op(1), 0);
    sink_pct = 100;
    repeat (30) @(posedge clk);
    if (fills_seen != seen_before) fail("marked fills were written");
    foreach (fills_expected[k]) if (!fills_expected[k].marked) fail("unmarked fill lost");
    fills_dropped += fills_expected.size();
    fills_expected.delete();
    sink_pct = 70;
    finish_test("marks drop queued fills", start_errors);
  endtask

  // A walk started between the mark and the walk cache cleaning must not use the cache
  task automatic test_window();
    int unsigned start_errors;
    logic [55:0] addr;
    logic [PpnWidth-1:0] fresh;
    start_errors = errors;
    setup_contexts(1);
    void'(map_page(0, 38'h3_0000, 0, 0, 44'h1111, 10'h0c3, 2'd0, 0));
    walk_one(0, 38'h3_0000, AccLoad);
    // Point the level-1 PTE at a new last-level table with another frame
    snapshots.push_back(mem);
    fresh = alloc_table();
    mem[slot_addr(fresh, 38'h3_0000, 0)] = {10'h0, 44'h2222, 10'h0c3};
    addr = table_slot(0, 38'h3_0000, 1, 0);
    mem[addr] = {10'h0, fresh, 10'h001};
    send_mark(context_op(0));
    while (!mark_done) @(posedge clk);
    // Walk while the stale walk cache entries are still there
    walk_one(0, 38'h3_0000, AccLoad);
    if (last_result[0][38'h3_0000].xlate.ppn != 44'h2222) begin
      fail("a walk in the cleaning window used the walk cache");
    end
    pwc_invalidate(context_op(0));
    epoch <= epoch + 1'b1;
    repeat (2) @(posedge clk);
    walk_one(0, 38'h3_0000, AccLoad);

    // The same for the G-stage entries of the slice
    glookup_miss_pct = 0;
    void'(map_page(4, 38'h3_0000, 0, 0, 44'h3333, 10'h0c3, 2'd0, 0));
    void'(gmap_page(4, 44'h3333, 0, 0, 44'h4444, 10'h0d7));
    walk_one(4, 38'h3_0000, AccLoad);
    walk_one(4, 38'h3_0000, AccLoad);
    snapshots.push_back(mem);
    addr = gtable_slot(4, 44'h3333, 0);
    mem[addr] = {10'h0, 44'h5555, 10'h0d7};
    begin
      wren_inv_op_t op;
      op = context_op(4);
      op.kind = FenceHfenceGvma;
      send_mark(op);
      while (!mark_done) @(posedge clk);
      walk_one(4, 38'h3_0000, AccLoad);
      if (last_result[4][38'h3_0000].xlate.ppn != 44'h5555) begin
        fail("a walk in the cleaning window used a G-stage entry of the slice");
      end
      pwc_invalidate(op);
      gstage_table.delete();
      epoch <= epoch + 1'b1;
      repeat (2) @(posedge clk);
    end
    glookup_miss_pct = 30;
    finish_test("cleaning window bypasses the walk cache", start_errors);
  endtask

  // A walk that starts from a cached table keeps the G bit of the levels above it
  task automatic test_global_from_pwc();
    int unsigned start_errors;
    int unsigned hits_before;
    int ci;
    logic [VpnWidth-1:0] vpn;
    start_errors = errors;
    setup_contexts(1);
    pwc_forget_pct = 0;
    // Map two pages under global non-leaf PTEs, in Sv39, Sv48 and a guest
    for (int k = 0; k < 3; k++) begin
      ci = k;
      vpn = 38'h5_0000 + 38'(k * 'h400);
      void'(map_page(ci, vpn, 0, 0, 44'h7000 + 44'(k * 2), 10'h0c3, 2'd0, 1));
      void'(map_page(ci, vpn + 1'b1, 0, 0, 44'h7001 + 44'(k * 2), 10'h0c3, 2'd0, 1));
      walk_one(ci, vpn, AccLoad);
      // Walk the second page from the cached last-level table
      hits_before = pwc_hits;
      walk_one(ci, vpn + 1'b1, AccLoad);
      if (pwc_hits == hits_before) begin
        fail($sformatf("context %0d: the second walk missed the walk cache", ci));
      end
      if (!last_result[ci][vpn+1'b1].xlate.global_map) begin
        fail($sformatf("context %0d: a walk from a cached table lost the G bit", ci));
      end
    end
    pwc_forget_pct = 10;
    finish_test("global bit through the walk cache", start_errors);
  endtask

  // Every leaf size and every fault kind, one walk at a time
  task automatic test_directed_faults();
    int unsigned start_errors;
    context_t c;
    logic [VpnWidth-1:0] vpn;
    logic [55:0] addr;
    wren_needs_t n;
    start_errors = errors;
    setup_contexts(1);
    c = contexts[1];
    n = '0;
    n.access = AccLoad;
    n.priv = PrivS;
    // Good pages of every size
    void'(map_page(1, 38'h0_0000_0010, 0, 0, 44'h12345, 10'h0c3, 2'd0, 0));
    void'(map_page(1, 38'h0_0000_0120, 0, 1, 44'h22228, 10'h0c3, 2'd1, 0));
    void'(map_page(1, 38'h0_0000_0400, 1, 0, 44'h33200, 10'h0c3, 2'd2, 0));
    void'(map_page(1, 38'h0_0008_0000, 2, 0, 44'h40000, 10'h0c3, 2'd0, 1));
    void'(map_page(1, 38'h0_0800_0000, 3, 0, 44'h8000000, 10'h0c3, 2'd0, 0));
    // One fault of each kind
    void'(map_page(1, 38'h0_0000_0011, 0, 0, 44'h12346, 10'h0c2, 2'd0, 0));
    void'(map_page(1, 38'h0_0000_0012, 0, 0, 44'h12347, 10'h0c5, 2'd0, 0));
    void'(map_page(1, 38'h0_0000_0013, 0, 0, 44'h12348, 10'h0c3, 2'd3, 0));
    addr = table_slot(1, 38'h0_0000_0014, 0, 0);
    mem[addr] = {1'b0, 2'd0, 7'h10, 44'h1234, 10'h0c3};
    void'(map_page(1, 38'h0_0000_0600, 1, 0, 44'h33201, 10'h0c3, 2'd0, 0));
    void'(map_page(1, 38'h0_0000_0015, 0, 0, 44'h12349, 10'h001, 2'd0, 0));
    addr = table_slot(1, 38'h0_0000_0016, 0, 0);
    mem[addr] = {1'b1, 2'd0, 7'h0, 44'h1234c, 10'h0c3};
    addr = table_slot(1, 38'h0_0000_0801, 1, 0);
    mem[addr] = {1'b1, 2'd0, 7'h0, 44'h300, 10'h001};
    addr = table_slot(1, 38'h0_0000_0a01, 1, 0);
    mem[addr] = {1'b0, 2'd1, 7'h0, 44'h300, 10'h001};
    void'(map_page(1, 38'h0_0000_0017, 0, 0, 44'h1234d, 10'h083, 2'd0, 0));
    begin
      logic [VpnWidth-1:0] list[$];
      list = '{
          38'h10,
          38'h125,
          38'h4ff,
          38'h8_0123,
          38'h0_0800_1234,
          38'h11,
          38'h12,
          38'h13,
          38'h14,
          38'h600,
          38'h15,
          38'h16,
          38'h801,
          38'ha01,
          38'h17,
          38'h999,
          38'h10_0000_0000
      };
      foreach (list[k]) begin
        walk_t w;
        w.ci  = 1;
        w.req = make_req(1, list[k], n);
        pending.push_back(w);
      end
    end
    wait_idle(20000);
    finish_test("directed sizes and faults", start_errors);
  endtask

  // Queue one walk with the given needs and wait for its answer
  task automatic walk_with(int ci, logic [VpnWidth-1:0] vpn, wren_needs_t needs);
    walk_t w;
    w.ci  = ci;
    w.req = make_req(ci, vpn, needs);
    pending.push_back(w);
    wait_idle(20000);
  endtask

  function automatic int unsigned reads_of(logic [55:0] addr);
    return reads_at.exists(addr) ? reads_at[addr] : 0;
  endfunction

  // Slot of a G-stage table below the given non-leaf entry
  function automatic logic [55:0] gslot_below(logic [63:0] pte, logic [PpnWidth-1:0] gppn,
                                              int level);
    return {pte[53:10], 12'h000} + 56'((gppn >> (9 * (level - 1))) & 44'h1ff) * 8;
  endfunction

  // D, A or U in a non-leaf entry of either stage is a fault, with no read below the entry
  task automatic test_nonleaf_dau();
    int unsigned start_errors;
    int unsigned dau_bit[3];
    string dau_name[3];
    int single_ci[4];
    int guest_ci[2];
    wren_needs_t n;
    int k;
    int unsigned reads_before;
    start_errors = errors;
    setup_contexts(1);
    last_result.delete();
    dau_bit = '{7, 6, 4};
    dau_name = '{"D", "A", "U"};
    single_ci = '{0, 1, 4, 5};
    guest_ci = '{4, 5};
    n = '0;
    n.access = AccLoad;
    n.priv = PrivU;
    k = 0;

    // Sv39 and Sv48 single stage, then the VS stage over Sv39x4 and Sv48x4
    foreach (single_ci[s]) begin
      int ci;
      int top;
      ci  = single_ci[s];
      top = (contexts[ci].mode == ModeSv48) ? 3 : 2;
      for (int level = top; level >= 1; level--) begin
        foreach (dau_bit[b]) begin
          logic [VpnWidth-1:0] vpn;
          logic [PpnWidth-1:0] ppn;
          logic [55:0] addr;
          logic [55:0] below;
          logic [63:0] pte;
          string what;
          vpn = VpnWidth'(k + 1) << (9 * top);
          ppn = 44'h5_0000 + 44'(k);
          void'(map_page(ci, vpn, 0, 0, ppn, 10'h0d3, 2'd0, 0));
          if (contexts[ci].two_stage) begin
            void'(gmap_page(ci, ppn, 0, 0, 44'h6_0000 + 44'(k), 10'h0d7));
          end
          addr = table_slot(ci, vpn, level, 0);
          pte = mem_read(-1, addr);
          below = slot_addr(table_host(ci, pte[53:10]), vpn, level - 1);
          mem[addr] = pte | (64'd1 << dau_bit[b]);
          what = $sformatf("context %0d, %s in the level %0d entry", ci, dau_name[b], level);
          reads_before = reads_of(below);
          walk_with(ci, vpn, n);
          expect_result(ci, vpn, FaultPage, '0, 0, what);
          if (reads_of(below) != reads_before) begin
            fail($sformatf("%s: the level %0d entry was read", what, level - 1));
          end
          k++;
        end
      end
    end

    // G stage of the final guest-physical page, Sv39x4 with a Bare VS stage and Sv48x4
    guest_ci = '{6, 5};
    foreach (guest_ci[s]) begin
      int ci;
      int top;
      int gtop;
      ci   = guest_ci[s];
      top  = (contexts[ci].mode == ModeSv48) ? 3 : 2;
      gtop = (contexts[ci].g_mode == ModeSv48) ? 3 : 2;
      for (int level = gtop; level >= 1; level--) begin
        foreach (dau_bit[b]) begin
          logic [VpnWidth-1:0] vpn;
          logic [PpnWidth-1:0] gppn;
          logic [55:0] addr;
          logic [55:0] below;
          logic [63:0] pte;
          string what;
          gppn = 44'(k + 8) << (9 * gtop);
          void'(gmap_page(ci, gppn, 0, 0, 44'h6_0000 + 44'(k), 10'h0d7));
          if (contexts[ci].mode == ModeBare) begin
            vpn = VpnWidth'(gppn);
          end else begin
            vpn = VpnWidth'(k + 1) << (9 * top);
            void'(map_page(ci, vpn, 0, 0, gppn, 10'h0d3, 2'd0, 0));
          end
          addr = gtable_slot(ci, gppn, level);
          pte = mem_read(-1, addr);
          below = gslot_below(pte, gppn, level);
          mem[addr] = pte | (64'd1 << dau_bit[b]);
          what = $sformatf("context %0d, %s in the G-stage level %0d entry of the final page", ci,
                           dau_name[b], level);
          reads_before = reads_of(below);
          walk_with(ci, vpn, n);
          expect_result(ci, vpn, FaultGuest, GpaWidth'({gppn, 12'h000}), 0, what);
          if (reads_of(below) != reads_before) begin
            fail($sformatf("%s: the level %0d entry was read", what, level - 1));
          end
          k++;
        end
      end
    end

    // G stage of the first VS-stage table below the root, Sv39x4 and Sv48x4
    guest_ci = '{4, 5};
    foreach (guest_ci[s]) begin
      int ci;
      int top;
      int gtop;
      ci   = guest_ci[s];
      top  = (contexts[ci].mode == ModeSv48) ? 3 : 2;
      gtop = (contexts[ci].g_mode == ModeSv48) ? 3 : 2;
      for (int level = gtop; level >= 1; level--) begin
        foreach (dau_bit[b]) begin
          logic [VpnWidth-1:0] vpn;
          logic [PpnWidth-1:0] region;
          logic [PpnWidth-1:0] gppn;
          logic [55:0] addr;
          logic [55:0] below;
          logic [63:0] pte;
          logic [GpaWidth-1:0] gpa;
          string what;
          // Place the new VS tables in a G-stage region of their own
          region = 44'(k + 8) << (9 * gtop);
          next_guest_table[ci] = region;
          vpn = VpnWidth'(k + 1) << (9 * top);
          gppn = 44'h5_0000 + 44'(k);
          void'(map_page(ci, vpn, 0, 0, gppn, 10'h0d3, 2'd0, 0));
          void'(gmap_page(ci, gppn, 0, 0, 44'h6_0000 + 44'(k), 10'h0d7));
          gpa = GpaWidth'({region, 12'h000}) + GpaWidth'(((vpn >> (9 * (top - 1))) & 38'h1ff) * 8);
          addr = gtable_slot(ci, region, level);
          pte = mem_read(-1, addr);
          below = gslot_below(pte, region, level);
          mem[addr] = pte | (64'd1 << dau_bit[b]);
          what = $sformatf("context %0d, %s in the G-stage level %0d entry of a VS table", ci,
                           dau_name[b], level);
          reads_before = reads_of(below);
          walk_with(ci, vpn, n);
          expect_result(ci, vpn, FaultGuest, gpa, 1, what);
          if (reads_of(below) != reads_before) begin
            fail($sformatf("%s: the level %0d entry was read", what, level - 1));
          end
          k++;
        end
      end
    end
    finish_test("D, A and U in non-leaf entries", start_errors);
  endtask

  // The implicit reads of VS-stage tables are checked at the G stage without MXR, so that no
  // cached table or translation depends on it, while explicit loads keep it
  task automatic test_mxr_implicit();
    int unsigned start_errors;
    int guest_ci[2];
    wren_access_e accesses[4];
    start_errors = errors;
    setup_contexts(1);
    last_result.delete();
    pwc_forget_pct = 0;
    glookup_miss_pct = 0;
    guest_ci = '{4, 5};
    accesses = '{AccLoad, AccStore, AccExec, AccHlvx};
    foreach (guest_ci[s]) begin
      int ci;
      int top;
      int gtop;
      logic [VpnWidth-1:0] vpn;
      logic [PpnWidth-1:0] region;
      logic [PpnWidth-1:0] gppn;
      logic [GpaWidth-1:0] gpa;
      ci   = guest_ci[s];
      top  = (contexts[ci].mode == ModeSv48) ? 3 : 2;
      gtop = (contexts[ci].g_mode == ModeSv48) ? 3 : 2;

      // Map the VS tables below the root execute-only at the G stage, the data page RWX
      region = 44'h8 << (9 * gtop);
      next_guest_table[ci] = region;
      vpn = (VpnWidth'(1) << (9 * top)) | VpnWidth'('h205);
      gppn = 44'h5_0000;
      void'(map_page(ci, vpn, 0, 0, gppn, 10'h0df, 2'd0, 0));
      void'(gmap_page(ci, gppn, 0, 0, 44'h6_0000, 10'h0df));
      for (int t = 0; t < top; t++) begin
        logic [PpnWidth-1:0] host;
        host = guest_tables[ci][region+44'(t)];
        mem[gtable_slot(ci, region + 44'(t), 0)] = {10'h0, host, 10'h0d9};
      end
      gpa = GpaWidth'({region, 12'h000}) + GpaWidth'(((vpn >> (9 * (top - 1))) & 38'h1ff) * 8);

      // Every access faults on the first table below the root, with MXR 0, then 1, then 0
      for (int phase = 0; phase < 3; phase++) begin
        foreach (accesses[a]) begin
          for (int vs_mxr = 0; vs_mxr < 2; vs_mxr++) begin
            wren_needs_t n;
            n = '0;
            n.access = accesses[a];
            n.priv = PrivU;
            n.mxr = phase == 1;
            n.vs_mxr = vs_mxr[0];
            walk_with(ci, vpn, n);
            expect_result(ci, vpn, FaultGuest, gpa, 1,
                          $sformatf("context %0d, execute-only VS table, access %0d, MXR %0d/%0d",
                                    ci, accesses[a], n.mxr, n.vs_mxr));
          end
        end
      end

      // An explicit load of an execute-only G-stage page needs mstatus.MXR
      region = 44'h9 << (9 * gtop);
      next_guest_table[ci] = region;
      vpn = (VpnWidth'(2) << (9 * top)) | VpnWidth'('h37);
      gppn = 44'h5_0001;
      void'(map_page(ci, vpn, 0, 0, gppn, 10'h0df, 2'd0, 0));
      void'(gmap_page(ci, gppn, 0, 0, 44'h6_0001, 10'h0d9));
      for (int phase = 0; phase < 3; phase++) begin
        for (int vs_mxr = 0; vs_mxr < 2; vs_mxr++) begin
          wren_needs_t n;
          string what;
          n = '0;
          n.access = AccLoad;
          n.priv = PrivU;
          n.mxr = phase == 1;
          n.vs_mxr = vs_mxr[0];
          what = $sformatf("context %0d, execute-only data page, MXR %0d, vsstatus.MXR %0d", ci,
                           n.mxr, n.vs_mxr);
          walk_with(ci, vpn, n);
          if (n.mxr) expect_result(ci, vpn, FaultNone, '0, 0, what);
          else expect_result(ci, vpn, FaultGuest, GpaWidth'({gppn, 12'h000}), 0, what);
        end
      end
    end
    pwc_forget_pct = 10;
    glookup_miss_pct = 30;
    finish_test("MXR and the implicit reads of VS tables", start_errors);
  endtask


  // Latest walk result, for the hold tests that follow one walk to its answer
  logic [EpochWidth-1:0] last_rsp_epoch;
  logic last_rsp_nofill;
  always @(posedge clk) begin
    if (walk_rsp_valid) begin
      last_rsp_epoch  <= walk_rsp.epoch;
      last_rsp_nofill <= walk_rsp.nofill;
    end
  end

  task automatic wait_walks(int limit);
    int n;
    n = 0;
    while ((pending.size() > 0 || walk_valid || busy_any()) && n < limit) begin
      @(posedge clk);
      n++;
    end
    @(posedge clk);
    if (n >= limit) fail("the walk did not answer");
  endtask

  task automatic set_restart_limit(logic [3:0] limit);
    // Change the control between edges, as a register write does
    @(negedge clk);
    ctrl.walk_restart_limit = limit;
  endtask

  // Clean like the shootdown engine and sample what the walkers report with mark_done
  task automatic marked_shootdown(wren_inv_op_t op, output bit marked,
                                  output wren_requester_t named);
    send_mark(op);
    while (!mark_done) @(posedge clk);
    marked = hold_marked;
    named  = hold_requester;
    pwc_invalidate(op);
    if (op.full || op.kind == FenceHfenceGvma) gstage_table.delete();
    repeat ($urandom_range(0, 4)) @(posedge clk);
    epoch <= epoch + 1'b1;
    @(posedge clk);
  endtask

  function automatic wren_inv_op_t full_op();
    wren_inv_op_t op;
    op = '0;
    op.kind = FenceSfenceVma;
    op.full = 1'b1;
    return op;
  endfunction

  function automatic walk_t tagged_walk(int ci, logic [VpnWidth-1:0] vpn, wren_access_e access,
                                        int tile, int entry);
    walk_t w;
    wren_needs_t n;
    n = '0;
    n.access = access;
    n.priv = PrivS;
    w.ci = ci;
    w.req = make_req(ci, vpn, n);
    w.req.req.requester.tile = TileWidth'(tile);
    w.req.req.requester.port = PortD;
    w.req.req.requester.entry = MissIndexWidth'(entry);
    w.req.req.requester.gen = '0;
    return w;
  endfunction

  // At a restart limit of 0 a walker that takes a new walk in its answer cycle stays held, and
  // the name must still reach the other held walkers in turn
  task automatic test_held_walker_round_robin();
    int unsigned start_errors;
    int marks;
    int others;
    int next_entry;
    bit marked;
    bit found;
    wren_requester_t named;
    wren_requester_t last_named;
    walk_t long_walk;
    start_errors = errors;
    setup_contexts(1);
    for (int k = 0; k < 8; k++) void'(map_page(0, 38'h50 + 38'(k), 0, 0, 44'h900 + 44'(k), 10'h0c3,
                                             2'd0, 0));
    void'(map_page(5, 38'h51, 0, 0, 44'h950, 10'h0c3, 2'd0, 0));
    set_restart_limit(4'd0);
    lat_min = 20;
    lat_max = 30;
    next_entry = 0;
    for (int k = 0; k < 3; k++) begin
      pending.push_back(tagged_walk(0, 38'h50 + 38'(k), AccLoad, 1, next_entry));
      next_entry++;
    end
    long_walk = tagged_walk(5, 38'h51, AccLoad, 7, 0);
    pending.push_back(long_walk);
    marks = 0;
    others = 0;
    found = 0;
    last_named = '1;
    while (marks < 40 && !found) begin
      // Keep fresh walks waiting, so that each answer cycle starts the next walk
      repeat (300) begin
        while (pending.size() < 2) begin
          pending.push_back(tagged_walk(0, 38'h50 + 38'(next_entry % 8), AccLoad, 1,
                                        1 + (next_entry % 6)));
          next_entry++;
        end
        @(posedge clk);
      end
      marked_shootdown(full_op(), marked, named);
      marks++;
      if (marked && (named == long_walk.req.req.requester)) begin
        found = 1;
      end else if (marked && (named != last_named)) begin
        others++;
        last_named = named;
      end
    end
    $display("[%0d] round robin: the long walk named after %0d marks and %0d other names", cycle,
             marks, others);
    if (!found) fail("the long walk on the last walker was never named");
    if (others > int'(Walkers) - 1) begin
      fail($sformatf("%0d other walks named before the long one, at most %0d", others,
                     Walkers - 1));
    end
    set_restart_limit(4'd4);
    lat_min = 2;
    lat_max = 60;
    wait_idle(40000);
    finish_test("held walkers named round-robin at restart limit 0", start_errors);
  endtask

  // A mark while the named walk's exclusive write is outstanding restarts the walk, and one
  // while its answer waits for the result port leaves it alone and is not reported
  task automatic test_hold_marked_write();
    int unsigned start_errors;
    bit marked;
    wren_requester_t named;
    logic [EpochWidth-1:0] marked_epoch;
    walk_t w;
    start_errors = errors;
    setup_contexts(1);
    // Writable leaf with A set and D clear, so that a store sets D
    void'(map_page(0, 38'h61, 0, 0, 44'h961, 10'h047, 2'd0, 0));
    set_restart_limit(4'd0);
    lat_min = 20;
    lat_max = 30;
    w = tagged_walk(0, 38'h61, AccStore, 2, 5);
    pending.push_back(w);
    do @(posedge clk);
    while (!(mem_req_valid && mem_req_ready && (mem_req.op == MemWriteExcl)));
    @(posedge clk);
    marked_shootdown(context_op(0), marked, named);
    marked_epoch = epoch;
    if (!marked) fail("a mark during the exclusive write was not reported");
    if (named != w.req.req.requester) fail("hold_requester is not the marked walk's requester");
    wait_walks(20000);
    if (last_rsp_nofill || (last_rsp_epoch != marked_epoch)) begin
      fail($sformatf("the walk answered with epoch %0d and no-fill %0d, not restarted at %0d",
                     last_rsp_epoch, last_rsp_nofill, marked_epoch));
    end
    wait_idle(4000);
    finish_test("mark during the exclusive write restarts the named walk", start_errors);
  endtask

  task automatic test_hold_marked_answer();
    int unsigned start_errors;
    int unsigned sink_before;
    bit marked;
    wren_requester_t named;
    logic [EpochWidth-1:0] start_epoch;
    walk_t w;
    start_errors = errors;
    setup_contexts(1);
    for (int k = 0; k < 5; k++) void'(map_page(0, 38'h70 + 38'(k), 0, 0, 44'h970 + 44'(k), 10'h0c3,
                                             2'd0, 0));
    set_restart_limit(4'd0);
    lat_min = 20;
    lat_max = 30;
    // Fill the L2 fill queue, so that the last walk waits in its answer
    sink_before = sink_pct;
    sink_pct = 0;
    for (int k = 0; k < 4; k++) pending.push_back(tagged_walk(0, 38'h70 + 38'(k), AccLoad, 3, k));
    repeat (1500) @(posedge clk);
    start_epoch = epoch;
    w = tagged_walk(0, 38'h74, AccLoad, 3, 4);
    pending.push_back(w);
    repeat (1500) @(posedge clk);
    if (!busy_any()) fail("the last walk did not wait for the fill queue");
    marked_shootdown(context_op(0), marked, named);
    if (marked) fail("a mark of a walk waiting in its answer was reported as a restart");
    sink_pct = sink_before;
    wait_walks(20000);
    if (last_rsp_epoch != start_epoch) begin
      fail($sformatf("the answering walk restarted, epoch %0d, started at %0d", last_rsp_epoch,
                     start_epoch));
    end
    set_restart_limit(4'd4);
    lat_min = 2;
    lat_max = 60;
    wait_idle(4000);
    finish_test("mark of an answering walk is not reported", start_errors);
  endtask

  // The tagged requester is the one sampled at the last counting mark, also after the name
  // has moved to another walker
  task automatic test_hold_requester_sampled();
    int unsigned start_errors;
    bit marked;
    wren_requester_t named;
    walk_t short_walk;
    walk_t long_walk;
    start_errors = errors;
    setup_contexts(1);
    void'(map_page(0, 38'h80, 0, 0, 44'h980, 10'h0c3, 2'd0, 0));
    void'(map_page(5, 38'h81, 0, 0, 44'h981, 10'h0c3, 2'd0, 0));
    set_restart_limit(4'd0);
    lat_min = 20;
    lat_max = 30;
    short_walk = tagged_walk(0, 38'h80, AccLoad, 4, 1);
    long_walk = tagged_walk(5, 38'h81, AccLoad, 5, 2);
    pending.push_back(short_walk);
    pending.push_back(long_walk);
    repeat (40) @(posedge clk);
    marked_shootdown(full_op(), marked, named);
    if (!marked || (named != short_walk.req.req.requester)) begin
      fail("the first mark did not name the walk on the lowest walker");
    end
    // Let the short walk answer, which moves the name, with no mark in between
    while (busy_count != 1) @(posedge clk);
    repeat (4) @(posedge clk);
    if (hold_requester != short_walk.req.req.requester) begin
      fail("hold_requester moved without a mark");
    end
    marked_shootdown(full_op(), marked, named);
    if (!marked || (named != long_walk.req.req.requester)) begin
      fail("the next mark did not name the remaining held walk");
    end
    set_restart_limit(4'd4);
    lat_min = 2;
    lat_max = 60;
    wait_idle(20000);
    finish_test("tagged requester sampled at the counting mark", start_errors);
  endtask


  // The reserve walker sends a marked walk back instead of restarting it and never holds. The
  // requeued walk then waits for another walker, while a new walk still starts on the reserve.
  task automatic test_reserve_requeue();
    int unsigned start_errors;
    int unsigned requeues_before;
    bit blocked;
    bit reserve_held;
    walk_t fresh;
    start_errors = errors;
    setup_contexts(1);
    for (int k = 0; k < 5; k++) void'(map_page(0, 38'h60 + 38'(k), 0, 0, 44'h960 + 44'(k), 10'h0c3,
                                             2'd0, 0));
    set_restart_limit(4'd0);
    lat_min = 200;
    lat_max = 240;
    requeues_before = requeues;
    for (int k = 0; k < 4; k++) pending.push_back(tagged_walk(0, 38'h60 + 38'(k), AccLoad, 2, k));
    while (u_dut.busy != '1) @(posedge clk);
    repeat (20) @(posedge clk);

    // Hold on every walker but the reserve at a restart limit of 0
    reserve_held = 0;
    for (int k = 0; k < 50; k++) begin
      if (u_dut.hold[Walkers-1]) reserve_held = 1;
      @(posedge clk);
    end
    if (reserve_held) fail("the reserve walker raised its hold at a restart limit of 0");
    if (u_dut.hold[Walkers-2:0] != '1) fail("a walker other than the reserve is not held");

    // Mark every walk of the context
    shootdown(context_op(0), 0);
    for (int k = 0; k < 4000 && requeues == requeues_before; k++) @(posedge clk);
    $display("[%0d] reserve: %0d walk sent back after the mark", cycle, requeues - requeues_before);
    if (requeues != requeues_before + 1) fail("the mark did not send exactly one walk back");

    // The requeued walk waits while only the reserve is free
    blocked = 1;
    for (int k = 0; k < 100; k++) begin
      @(posedge clk);
      if (walk_valid && walk_ready) blocked = 0;
    end
    if (!blocked) fail("the requeued walk started while only the reserve walker was free");
    if (!walk_valid || !walk_requeued) fail("the requeued walk is not offered as requeued");

    // A walk that was not requeued starts on the reserve meanwhile
    fresh = tagged_walk(0, 38'h64, AccLoad, 2, 4);
    reserve_pending.push_back(fresh);
    for (int k = 0; k < 100 && (reserve_pending.size() != 0 || reserve_valid); k++) @(posedge clk);
    if (reserve_pending.size() != 0) fail("the reserve port walk did not start");

    set_restart_limit(4'd4);
    lat_min = 2;
    lat_max = 60;
    wait_idle(40000);
    finish_test("reserve walker sends a marked walk back and never holds", start_errors);
  endtask

  // A stream of marks restarts one walk until the hold
  task automatic test_restart_hold();
    int unsigned start_errors;
    int marks;
    walk_t w;
    wren_needs_t n;
    start_errors = errors;
    setup_contexts(1);
    void'(map_page(0, 38'h42, 0, 0, 44'h777, 10'h0c3, 2'd0, 0));
    n = '0;
    n.access = AccLoad;
    n.priv = PrivS;
    w.ci = 0;
    w.req = make_req(0, 38'h42, n);
    w.req.req.requester.tile = TileWidth'(1);
    w.req.req.requester.port = PortD;
    w.req.req.requester.entry = MissIndexWidth'(3);
    w.req.req.requester.gen = '1;
    lat_min = 20;
    lat_max = 30;
    pending.push_back(w);
    marks = 0;
    // Mark whenever the walk has a read outstanding, until the hold rises
    while (marks < 40 && !walk_hold) begin
      do @(posedge clk); while (!(mem_req_valid && mem_req_ready) && !walk_hold);
      if (walk_hold) break;
      repeat (2) @(posedge clk);
      if (walk_hold) break;
      shootdown(context_op(0), 0);
      marks++;
      repeat (2) @(posedge clk);
    end
    $display("[%0d] walk_hold after %0d marks, limit %0d", cycle, marks, ctrl.walk_restart_limit);
    if (!walk_hold) fail("walk_hold never rose");
    if (marks != ctrl.walk_restart_limit) fail("walk_hold did not rise at the restart limit");
    // The next mark restarts the named walk and names its requester for tagging
    if (walk_hold) begin
      bit marked;
      wren_requester_t named;
      do @(posedge clk); while (!(mem_req_valid && mem_req_ready));
      repeat (2) @(posedge clk);
      marked_shootdown(context_op(0), marked, named);
      if (!marked) fail("the mark of the held walk did not report hold_marked");
      if (named != w.req.req.requester) begin
        fail($sformatf("hold_requester %h is not the held walk's requester %h", named,
                       w.req.req.requester));
      end
    end
    // The engine holds the next broadcast, so the walk finishes
    while (busy_any()) begin
      if (!walk_hold && !walk_rsp_valid) fail("walk_hold fell before the walk answered");
      @(posedge clk);
    end
    @(posedge clk);
    if (walk_hold) fail("walk_hold stays high after the walk answered");
    lat_min = 2;
    lat_max = 60;
    wait_idle(2000);
    finish_test("restart limit raises walk_hold", start_errors);
  endtask

  // Fences of other pages of the walk's context restart it only up to the hold, and once the
  // sequencer holds the next broadcast the walk answers within one walk time
  task automatic test_unrelated_fences();
    int unsigned start_errors;
    int marks;
    longint unsigned hold_cycle;
    longint unsigned walk_bound;
    wren_inv_op_t op;
    walk_t w;
    wren_needs_t n;
    start_errors = errors;
    setup_contexts(1);
    void'(map_page(0, 38'h44, 0, 0, 44'h779, 10'h0c3, 2'd0, 0));
    void'(map_page(0, 38'h9_0044, 0, 0, 44'h77a, 10'h0c3, 2'd0, 0));
    n = '0;
    n.access = AccLoad;
    n.priv = PrivS;
    w.ci = 0;
    w.req = make_req(0, 38'h44, n);
    op = context_op(0);
    op.use_addr = 1'b1;
    op.vpn = 38'h9_0044;
    lat_min = 20;
    lat_max = 30;
    // Bound one Sv39 walk from the root: three reads at the longest latency and the steps
    // around them
    walk_bound = 3 * (lat_max + 32);
    pending.push_back(w);
    marks = 0;
    while (marks < 40 && !walk_hold) begin
      do @(posedge clk); while (!(mem_req_valid && mem_req_ready) && !walk_hold);
      if (walk_hold) break;
      repeat (2) @(posedge clk);
      if (walk_hold) break;
      shootdown(op, 0);
      marks++;
      repeat (2) @(posedge clk);
    end
    $display("[%0d] unrelated fences: walk_hold after %0d fences, limit %0d", cycle, marks,
             ctrl.walk_restart_limit);
    if (!walk_hold) fail("walk_hold never rose under unrelated fences");
    if (marks != ctrl.walk_restart_limit) fail("unrelated fences restarted the walk past the limit");
    hold_cycle = cycle;
    while (busy_any()) begin
      if (cycle - hold_cycle > walk_bound) begin
        fail($sformatf("held walk still busy %0d cycles after the hold", cycle - hold_cycle));
        break;
      end
      @(posedge clk);
    end
    $display("[%0d] unrelated fences: walk answered %0d cycles after the hold, bound %0d", cycle,
             cycle - hold_cycle, walk_bound);
    lat_min = 2;
    lat_max = 60;
    wait_idle(2000);
    finish_test("unrelated fences restart a walk only up to the hold", start_errors);
  endtask

  // A marked walk restarts only once the tile epoch has reached the marking epoch
  task automatic test_restart_after_epoch();
    int unsigned start_errors;
    int unsigned reads_before;
    walk_t w;
    wren_needs_t n;
    start_errors = errors;
    setup_contexts(1);
    void'(map_page(0, 38'h43, 0, 0, 44'h778, 10'h0c3, 2'd0, 0));
    n = '0;
    n.access = AccLoad;
    n.priv = PrivS;
    w.ci = 0;
    w.req = make_req(0, 38'h43, n);
    lat_min = 20;
    lat_max = 30;
    pending.push_back(w);

    // Mark the walk while its first read is outstanding
    do @(posedge clk); while (!(mem_req_valid && mem_req_ready));
    repeat (2) @(posedge clk);
    send_mark(context_op(0));
    while (!mark_done) @(posedge clk);

    // Hold the tile epoch well past the return of the read
    reads_before = mem_reads;
    repeat (200) @(posedge clk);
    if (mem_reads != reads_before) fail("a marked walk restarted before the epoch of its mark");
    if (!busy_any()) fail("a marked walk answered before the epoch of its mark");

    // Advance the epoch, the walk restarts and answers with the new epoch
    pwc_invalidate(context_op(0));
    epoch <= epoch + 1'b1;
    wait_idle(2000);
    if (last_result[0][38'h43].nofill || last_result[0][38'h43].epoch != epoch) begin
      fail($sformatf("restarted walk answered epoch %0d nofill %0d, want epoch %0d",
                     last_result[0][38'h43].epoch, last_result[0][38'h43].nofill, epoch));
    end
    lat_min = 2;
    lat_max = 60;
    finish_test("restart waits for the marking epoch", start_errors);
  endtask

  // Single walker busy time with warm walk caches and 40-cycle memory
  bit fence_stream = 0;
  bit fence_stream_done = 0;

  task automatic test_walk_rate();
    int unsigned start_errors;
    wren_needs_t n;
    start_errors = errors;
    setup_contexts(1);
    for (int k = 0; k < 64; k++) begin
      void'(map_page(0, 38'h1000 + 38'(k), 0, 0, 44'h5000 + 44'(k), 10'h0c7, 2'd0, 0));
    end
    n = '0;
    n.access = AccLoad;
    n.priv = PrivS;
    measure = 1;
    dispatch_gap = 0;
    // Warm the walk cache
    begin
      walk_t w;
      w.ci  = 0;
      w.req = make_req(0, 38'h1000, n);
      pending.push_back(w);
      wait_idle(2000);
    end
    pwc_forget_pct = 0;
    walk_cycles = 0;
    walk_count_timed = 0;
    walk_cycles_max = 0;
    for (int k = 1; k < 64; k++) begin
      walk_t w;
      w.ci  = 0;
      w.req = make_req(0, 38'h1000 + 38'(k), n);
      pending.push_back(w);
      while (pending.size() > 0 || busy_any()) @(posedge clk);
    end
    $display("[%0d] walk busy time: %0d cycles mean, %0d max, over %0d walks", cycle,
             walk_cycles / walk_count_timed, walk_cycles_max, walk_count_timed);
    if (walk_cycles_max > 48) fail("walk answered more than 48 cycles after its start");
    // Four walkers in parallel
    walk_cycles = 0;
    walk_count_timed = 0;
    begin
      longint unsigned t0;
      t0 = cycle;
      for (int k = 0; k < 64; k++) begin
        walk_t w;
        w.ci  = 0;
        w.req = make_req(0, 38'h1000 + 38'(k), n);
        pending.push_back(w);
      end
      wait_idle(20000);
      $display("[%0d] 64 warm walks on %0d walkers took %0d cycles", cycle, Walkers,
               cycle - t0 - 20);
    end

    // Repeat them under a stream of fences for another context
    begin
      longint unsigned t0;
      longint unsigned took;
      int unsigned fences;
      int unsigned hits_before;
      fences = 0;
      fence_stream = 1;
      hits_before = pwc_hits;
      t0 = cycle;
      fork
        begin
          while (fence_stream) begin
            shootdown(context_op(1), 4);
            fences++;
            repeat (8) @(posedge clk);
          end
          fence_stream_done = 1;
        end
      join_none
      for (int k = 0; k < 64; k++) begin
        walk_t w;
        w.ci  = 0;
        w.req = make_req(0, 38'h1000 + 38'(k), n);
        pending.push_back(w);
      end
      while (pending.size() > 0 || busy_any()) @(posedge clk);
      took = cycle - t0;
      fence_stream = 0;
      wait (fence_stream_done);
      fence_stream_done = 0;
      $display("[%0d] 64 warm walks under %0d fences took %0d cycles, %0d walk cache hits", cycle,
               fences, took, pwc_hits - hits_before);
      if (took > 64 * 16) fail("fences of another context slow the walks below one per 16 cycles");
      wait_idle(2000);
    end
    measure = 0;
    dispatch_gap = 3;
    pwc_forget_pct = 10;
    finish_test("walk rate", start_errors);
  endtask

  // Reset in mid-traffic, then a walk in the first cycle after reset
  task automatic test_reset();
    int unsigned start_errors;
    walk_t w;
    wren_needs_t n;
    start_errors = errors;
    setup_contexts(1);
    for (int c = 0; c < Contexts; c++) build_context(c, 30);
    for (int k = 0; k < 3; k++) begin
      for (int m = 0; m < 20; m++) queue_random_walk();
      repeat ($urandom_range(20, 200)) @(posedge clk);
      dispatch_hold = 1;
      rst_n <= 1'b0;
      @(posedge clk);
      pending.delete();
      for (int t = 0; t < 16; t++) busy_tag[t] = 0;
      fills_expected.delete();
      pwc_table.delete();
      gstage_table.delete();
      repeat (2) @(posedge clk);
      dispatch_hold = 0;
      // Offer a walk in the first cycle after reset
      n = '0;
      n.access = AccStore;
      n.priv = PrivS;
      w.ci = 0;
      w.req = make_req(0, mappings[0][k].vpn, n);
      pending.push_back(w);
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (!walk_valid) fail("no walk offered in the first cycle after reset");
      for (int m = 0; m < 20; m++) queue_random_walk();
      wait_idle(50000);
    end
    finish_test("reset in mid-traffic", start_errors);
  endtask

  initial begin
    int unsigned seed;
    mark_valid = 1'b0;
    mark_op = '0;
    mark_epoch = '0;
    walk_requeued = 1'b0;
    reserve_req = '0;
    epoch = 16'd7;
    ctrl = '0;
    ctrl.walk_restart_limit = 4'd4;
    ctrl.pwc_enable = 1'b1;
    ctrl.l2_enable = 1'b1;
    // Reseed only when asked, otherwise +verilator+seed decides
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_ptw: %0d walkers, first draw %0d", Walkers, $urandom_range(0, 999));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_directed_faults();
    test_directed_nested();
    test_nonleaf_dau();
    test_mxr_implicit();
    test_fill_marking();
    test_window();
    test_global_from_pwc();
    test_walk_rate();
    test_random("random walks", 1500, 0, 0);
    test_random("random walks with errors and rival stores", 1500, 1, 0);
    test_random("random walks with marks and page-table changes", 1500, 1, 1);
    ctrl.pwc_enable = 1'b0;
    test_random("random walks, walk cache disabled", 400, 1, 0);
    ctrl.pwc_enable = 1'b1;
    test_restart_hold();
    test_unrelated_fences();
    test_restart_after_epoch();
    test_held_walker_round_robin();
    test_hold_marked_write();
    test_hold_marked_answer();
    test_hold_requester_sampled();
    test_reserve_requeue();
    test_reset();

    $display("tb_ptw: %0d walks, faults none/page/guest/access %0d/%0d/%0d/%0d", walks_done,
             faults_seen[0], faults_seen[1], faults_seen[2], faults_seen[3]);
    $display("tb_ptw: sizes 4K/64K/2M/1G/512G %0d/%0d/%0d/%0d/%0d", sizes_seen[0], sizes_seen[1],
             sizes_seen[2], sizes_seen[3], sizes_seen[4]);
    $display("tb_ptw: %0d A/D writes, %0d failed exclusive writes, %0d rival stores, %0d releases",
             ad_writes, excl_fails, contends_done, releases);
    $display("tb_ptw: %0d error responses, %0d marks, %0d no-fill results, %0d dropped fills",
             errors_injected, marks_sent, nofill_results, fills_dropped);
    $display("tb_ptw: %0d walks sent back by the reserve walker", requeues);
    $display("tb_ptw: %0d walk cache hits, %0d walk cache fills, %0d L2 fills", pwc_hits,
             pwc_fills, fills_seen);
    for (int c = 0; c < Contexts; c++) begin
      $display("tb_ptw: context %0d: %0d translations, %0d faults", c, context_ok[c],
               context_fault[c]);
    end
    $display("tb_ptw: %0d combined smaller than the VS page, %0d implicit guest faults",
             split_sizes, implicit_faults);
    $display("tb_ptw: %0d G-stage lookups, %0d hits, %0d G-stage fills", glookups, glookup_hits,
             gfills_seen);
    $display("tb_ptw: %0d faults marked shared, %0d with their leaf, %0d other accesses judged",
             shared_results, leaf_results, other_needs_checked);
    if (shared_results == 0 || leaf_results == 0) begin
      $display("FAIL: no shared fault or no fault with its leaf was seen");
      failed++;
    end
    if (event_errors != 0) begin
      $display("FAIL: %0d counter event mismatches", event_errors);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ptw failed");
    $finish;
  end

endmodule
