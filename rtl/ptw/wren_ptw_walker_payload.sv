// Walker request and result payloads

module wren_ptw_walker_payload
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // sizes come from the types
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Index = 0,
    parameter type walk_req_t = wren_walk_req_t,
    parameter type walk_rsp_t = wren_walk_rsp_t,
    parameter type fill_t = wren_l2_fill_t,
    parameter type glookup_req_t = wren_glookup_req_t,
    parameter type pwc_req_t = wren_pwc_req_t,
    parameter type pwc_fill_t = wren_pwc_fill_t,
    parameter type mem_req_t = wren_mem_req_t,
    parameter type check_req_t = wren_check_req_t,
    parameter type check_rsp_t = wren_check_rsp_t,
    localparam int unsigned OffsetWidth = LevelIndexWidth + PteBytesLog
) (
    // Walk state
    input walk_req_t req_i,
    input logic [EpochWidth-1:0] walk_epoch_i,
    input logic nofill_i,
    input logic requeue_i,
    input wren_pwc_stage_e stage_i,
    input logic exclusive_i,
    input logic write_i,
    input logic release_i,
    input logic guest_fill_i,
    input logic [LevelWidth-1:0] level_i,
    input logic [PpnWidth-1:0] host_table_i,
    input logic global_i,
    input logic [PteWidth-1:0] pte_i,
    input logic [PteWidth-1:0] check_pte_i,
    input wren_guest_purpose_e purpose_i,
    input logic [PpnWidth-1:0] guest_ppn_i,
    input logic [OffsetWidth-1:0] guest_offset_i,
    input logic [LevelWidth-1:0] guest_level_i,
    input logic [PpnWidth-1:0] guest_table_i,
    input logic [PpnWidth-1:0] guest_base_i,
    input wren_size_e guest_size_i,
    input wren_perm_t guest_perm_i,
    input logic [1:0] guest_pbmt_i,
    input wren_fault_e fault_i,
    input logic fault_shared_i,
    input logic leaf_valid_i,
    input logic implicit_i,
    input wren_xlate_t xlate_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the next table and its G bit
    input check_rsp_t check_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Payloads
    output wren_needs_t guest_needs_o,
    output pwc_req_t pwc_req_o,
    output pwc_fill_t pwc_fill_o,
    output glookup_req_t glookup_o,
    output check_req_t check_o,
    output mem_req_t mem_req_o,
    output walk_rsp_t finish_rsp_o,
    output fill_t finish_fill_data_o
);

  localparam logic [WalkerIndexWidth-1:0] WalkerId = WalkerIndexWidth'(Index);

  logic guest;
  logic [VmidWidth-1:0] vmid;

  assign guest = req_i.req.needs.virt;
  assign vmid  = guest ? req_i.req.stage2.vmid : '0;

  // Implicit VS-stage accesses are user loads or stores at the G stage, on which MXR has no
  // effect. Only the final translation, an explicit access, takes the request's MXR.
  always_comb begin
    guest_needs_o = '0;
    guest_needs_o.priv = PrivU;
    guest_needs_o.virt = 1'b1;
    guest_needs_o.mxr = (purpose_i == GuestFinal) && req_i.req.needs.mxr;
    unique case (purpose_i)
      GuestTable: guest_needs_o.access = AccLoad;
      GuestUpdate: guest_needs_o.access = AccStore;
      default: guest_needs_o.access = req_i.req.needs.access;
    endcase
  end

  // Request the walk cache of the current stage
  always_comb begin
    pwc_req_o = '0;
    pwc_req_o.walker = WalkerId;
    pwc_req_o.stage = stage_i;
    pwc_req_o.guest = guest;
    pwc_req_o.vmid = vmid;
    if (stage_i == PwcStageG) begin
      pwc_req_o.mode = req_i.req.stage2.mode;
      pwc_req_o.vpn  = VpnWidth'(guest_ppn_i);
      pwc_req_o.root = req_i.req.stage2.root;
    end else begin
      pwc_req_o.mode = req_i.req.stage1.mode;
      pwc_req_o.vpn  = req_i.req.vpn;
      pwc_req_o.asid = req_i.req.stage1.asid;
      pwc_req_o.root = req_i.req.stage1.root;
    end
  end

  // Offer each non-leaf PTE to the walk cache
  always_comb begin
    pwc_fill_o = '0;
    pwc_fill_o.stage = stage_i;
    pwc_fill_o.guest = guest;
    pwc_fill_o.vmid = vmid;
    pwc_fill_o.ppn = check_rsp_i.ppn;
    if (stage_i == PwcStageG) begin
      pwc_fill_o.mode  = req_i.req.stage2.mode;
      pwc_fill_o.level = guest_level_i - 1'b1;
      pwc_fill_o.vpn   = VpnWidth'(guest_ppn_i);
      pwc_fill_o.root  = req_i.req.stage2.root;
    end else begin
      pwc_fill_o.mode = req_i.req.stage1.mode;
      pwc_fill_o.global_map = global_i || check_rsp_i.global_map;
      pwc_fill_o.level = level_i - 1'b1;
      pwc_fill_o.vpn = req_i.req.vpn;
      pwc_fill_o.asid = req_i.req.stage1.asid;
      pwc_fill_o.root = req_i.req.stage1.root;
    end
  end

  // Look up the slice for a G-stage entry
  always_comb begin
    glookup_o = '0;
    glookup_o.walker = WalkerId;
    glookup_o.gppn = VpnWidth'(guest_ppn_i);
    glookup_o.vmid = vmid;
  end

  // Request a PTE check
  always_comb begin
    check_o = '0;
    check_o.walker = WalkerId;
    check_o.stage = stage_i;
    check_o.pte = check_pte_i;
    if (stage_i == PwcStageG) begin
      check_o.level = guest_level_i;
      check_o.needs = guest_needs_o;
      check_o.adue  = req_i.req.enables.adue;
      check_o.pbmte = req_i.req.enables.pbmte;
    end else begin
      check_o.level = level_i;
      check_o.needs = req_i.req.needs;
      check_o.adue  = guest ? req_i.req.enables.vs_adue : req_i.req.enables.adue;
      check_o.pbmte = guest ? req_i.req.enables.vs_pbmte : req_i.req.enables.pbmte;
    end
  end

  // Request memory
  always_comb begin
    mem_req_o = '0;
    mem_req_o.walker = WalkerId;
    mem_req_o.wdata = pte_i;
    if (stage_i == PwcStageG) begin
      mem_req_o.addr =
          gpte_address(guest_table_i, guest_ppn_i, guest_level_i, req_i.req.stage2.mode);
    end else begin
      mem_req_o.addr = pte_address(host_table_i, req_i.req.vpn, level_i);
    end
    if (write_i) begin
      mem_req_o.op = MemWriteExcl;
    end else if (release_i) begin
      mem_req_o.op = MemRelease;
    end else begin
      mem_req_o.op = exclusive_i ? MemReadExcl : MemRead;
    end
  end

  // Answer the walk, fill the slice
  always_comb begin
    finish_rsp_o = '0;
    finish_rsp_o.entry = req_i.entry;
    finish_rsp_o.epoch = walk_epoch_i;
    finish_rsp_o.nofill = nofill_i;
    finish_rsp_o.requeue = requeue_i;
    finish_rsp_o.fault = fault_i;
    finish_rsp_o.implicit_access = implicit_i;
    // Give the final guest-physical page with a combined leaf too, for a merged requester that
    // the G-stage leaf does not allow
    if ((fault_i == FaultGuest) || (!xlate_i.s2_bare && ((fault_i == FaultNone) || leaf_valid_i)))
    begin
      finish_rsp_o.gpa = GpaWidth'({guest_ppn_i, PageOffsetWidth'(guest_offset_i)});
    end
    if (fault_i != FaultNone) begin
      finish_rsp_o.fault_shared = fault_shared_i;
      finish_rsp_o.leaf_valid   = leaf_valid_i;
    end
    if ((fault_i == FaultNone) || leaf_valid_i) begin
      finish_rsp_o.xlate = xlate_i;
    end

    finish_fill_data_o = '0;
    finish_fill_data_o.word.vmid = vmid;
    finish_fill_data_o.word.guest = guest;
    if (guest_fill_i) begin
      finish_fill_data_o.word.vpn = VpnWidth'(guest_ppn_i);
      finish_fill_data_o.word.kind = EntryGStage;
      finish_fill_data_o.word.xlate.ppn = guest_base_i;
      finish_fill_data_o.word.xlate.size = guest_size_i;
      finish_fill_data_o.word.xlate.vs_size = guest_size_i;
      finish_fill_data_o.word.xlate.pbmt = guest_pbmt_i;
      finish_fill_data_o.word.xlate.s1_bare = 1'b1;
      finish_fill_data_o.word.xlate.s2 = guest_perm_i;
    end else begin
      finish_fill_data_o.word.vpn = req_i.req.vpn;
      finish_fill_data_o.word.asid = req_i.req.stage1.asid;
      finish_fill_data_o.word.kind = EntryCombined;
      finish_fill_data_o.word.xlate = xlate_i;
      finish_fill_data_o.victim_valid = req_i.victim_valid;
      finish_fill_data_o.victim_way = req_i.victim_way;
    end
  end

endmodule
