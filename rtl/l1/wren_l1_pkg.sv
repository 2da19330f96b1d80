// L1 TLB types

package wren_l1_pkg;
  import wren_pkg::*;

  // Lookup ports of the data TLB
  /* verilator lint_off UNUSEDPARAM */  // read by the data TLB only
  localparam int unsigned DataPorts = 2;
  /* verilator lint_on UNUSEDPARAM */

  // Lookup context and page, as compared against a cached entry
  typedef struct packed {
    logic [VpnWidth-1:0] vpn;
    logic virt;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic s1_bare;
    logic s2_bare;
  } wren_l1_key_t;

  // Cached entry, tag and translation
  typedef struct packed {
    logic [VpnWidth-1:0] vpn;
    logic guest;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    wren_xlate_t xlate;
  } wren_l1_entry_t;

  // Missed lookup as held by a miss-buffer entry
  typedef struct packed {
    logic [CoreTagWidth-1:0] tag;
    logic [VpnWidth-1:0] vpn;
    logic [PageOffsetWidth-1:0] offset;
    wren_needs_t needs;
    wren_enables_t enables;
    wren_stage1_t stage1;
    wren_stage2_t stage2;
  } wren_l1_miss_t;

  // Answer waiting for its response register, addr is the PPN or the GPA of a fault
  typedef struct packed {
    wren_fault_e fault;
    logic [GpaWidth-1:0] addr;
    wren_size_e size;
    logic [1:0] pbmt;
    logic implicit_access;
  } wren_l1_answer_t;

  // Miss-buffer entry state
  typedef enum logic [2:0] {
    MissFree   = 3'd0,
    MissIssue  = 3'd1,
    MissOut    = 3'd2,
    MissWait   = 3'd3,
    MissFollow = 3'd4,
    MissAnswer = 3'd5
  } wren_l1_state_e;

  /* verilator lint_off UNUSEDSIGNAL */  // helpers read only the fields they compare

  // Index width of a table, at least one bit
  function automatic int unsigned index_width(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // Compare key of a missed lookup
  function automatic wren_l1_key_t key_of(wren_l1_miss_t miss);
    wren_l1_key_t key;
    key.vpn = miss.vpn;
    key.virt = miss.needs.virt;
    key.asid = miss.stage1.asid;
    key.vmid = miss.stage2.vmid;
    key.s1_bare = miss.stage1.mode == ModeBare;
    key.s2_bare = miss.stage2.mode == ModeBare;
    return key;
  endfunction

  // Entry for a filled translation
  function automatic wren_l1_entry_t entry_of(wren_l1_miss_t miss, wren_xlate_t xlate);
    wren_l1_entry_t entry;
    entry.vpn   = miss.vpn;
    entry.guest = miss.needs.virt;
    entry.asid  = miss.stage1.asid;
    entry.vmid  = miss.stage2.vmid;
    entry.xlate = xlate;
    return entry;
  endfunction

  // Context of a key against an entry, address aside
  function automatic logic context_hit(wren_l1_entry_t entry, wren_l1_key_t key);
    return (entry.guest == key.virt)
        && (entry.vmid == key.vmid)
        && (entry.xlate.global_map || (entry.asid == key.asid))
        && (entry.xlate.s1_bare == key.s1_bare)
        && (entry.xlate.s2_bare == key.s2_bare);
  endfunction

  // Lookup match at the entry's page size
  function automatic logic entry_hit(wren_l1_entry_t entry, wren_l1_key_t key);
    logic [VpnWidth-1:0] care;
    care = ~size_mask(entry.xlate.size);
    return (((entry.vpn ^ key.vpn) & care) == '0) && context_hit(entry, key);
  endfunction

  // Overlap of a new entry with a cached one, either could answer one lookup
  function automatic logic entry_overlap(wren_l1_entry_t entry, wren_l1_entry_t fresh);
    logic [VpnWidth-1:0] care;
    logic asid_overlap;
    care = ~(size_mask(entry.xlate.size) | size_mask(fresh.xlate.size));
    asid_overlap = entry.xlate.global_map || fresh.xlate.global_map || (entry.asid == fresh.asid);
    return (((entry.vpn ^ fresh.vpn) & care) == '0)
        && (entry.guest == fresh.guest)
        && (entry.vmid == fresh.vmid)
        && asid_overlap
        && (entry.xlate.s1_bare == fresh.xlate.s1_bare)
        && (entry.xlate.s2_bare == fresh.xlate.s2_bare);
  endfunction

  // Invalidation match of a cached entry
  function automatic logic clean_entry_hit(wren_l1_entry_t entry, wren_inv_op_t op);
    logic [VpnWidth-1:0] care;
    logic addr_hit;
    logic asid_hit;

    // Match the address at the VS-stage leaf size, never below the entry's own size
    care = ~(size_mask(entry.xlate.vs_size) | size_mask(entry.xlate.size));
    addr_hit = !op.use_addr || (((entry.vpn ^ op.vpn) & care) == '0);
    asid_hit = !op.use_id || (!entry.xlate.global_map && (entry.asid == op.asid));

    if (op.full) begin
      return 1'b1;
    end
    unique case (op.kind)
      FenceSfenceVma: return !entry.guest && addr_hit && asid_hit;
      FenceHfenceVvma: return entry.guest && (entry.vmid == op.vmid) && addr_hit && asid_hit;
      default: return entry.guest && (!op.use_id || (entry.vmid == op.vmid));
    endcase
  endfunction

  // Invalidation match of a miss, whatever its address
  function automatic logic clean_miss_hit(wren_l1_miss_t miss, wren_inv_op_t op);
    logic asid_hit;
    asid_hit = !op.use_id || (miss.stage1.asid == op.asid);
    if (op.full) begin
      return 1'b1;
    end
    unique case (op.kind)
      FenceSfenceVma: return !miss.needs.virt && asid_hit;
      FenceHfenceVvma: return miss.needs.virt && (miss.stage2.vmid == op.vmid) && asid_hit;
      default: return miss.needs.virt && (!op.use_id || (miss.stage2.vmid == op.vmid));
    endcase
  endfunction

  // Same page and context, so one walk serves both
  function automatic logic same_page(wren_l1_miss_t a, wren_l1_miss_t b);
    return (a.vpn == b.vpn)
        && (a.needs.virt == b.needs.virt)
        && (a.enables == b.enables)
        && (a.stage1.mode == b.stage1.mode)
        && (a.stage1.asid == b.stage1.asid)
        && (a.stage2.mode == b.stage2.mode)
        && (a.stage2.vmid == b.stage2.vmid);
  endfunction

  // 4 KiB page number of an access within_page a page of the given size
  function automatic logic [PpnWidth-1:0] page_ppn(logic [PpnWidth-1:0] base, wren_size_e size,
                                                   logic [VpnWidth-1:0] vpn);
    logic [PpnWidth-1:0] within_page;
    within_page = PpnWidth'(size_mask(size));
    return (base & ~within_page) | (PpnWidth'(vpn) & within_page);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Leader states that a new miss may join
  function automatic logic joinable(wren_l1_state_e state);
    return (state == MissIssue) || (state == MissOut) || (state == MissWait);
  endfunction

  // States that wait for an answer and run the timeout
  function automatic logic waiting(wren_l1_state_e state);
    return joinable(state) || (state == MissFollow);
  endfunction

endpackage
