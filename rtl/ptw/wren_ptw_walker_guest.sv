// Walker G-stage translation

module wren_ptw_walker_guest
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    parameter type glookup_rsp_t = wren_glookup_rsp_t,
    parameter type pwc_rsp_t = wren_pwc_rsp_t,
    parameter type check_rsp_t = wren_check_rsp_t,
    localparam int unsigned OffsetWidth = LevelIndexWidth + PteBytesLog
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk state
    input wren_walk_state_e                state_i,
    input wren_pwc_stage_e                 stage_i,
    input logic                            nofill_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the VMID is matched elsewhere
    input wren_stage2_t                    stage2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            vs_bare_i,
    input wren_xlate_t                     xlate_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the dirty bit
    input logic             [PteWidth-1:0] pte_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Start of a translation
    input logic                                  begin_i,
    input wren_guest_purpose_e                   begin_purpose_i,
    input logic                [   PpnWidth-1:0] begin_ppn_i,
    input logic                [OffsetWidth-1:0] begin_offset_i,
    input logic                                  launch_i,

    // Responses
    input logic         glookup_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input glookup_rsp_t glookup_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wren_needs_t  needs_i,
    input logic         pwc_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input pwc_rsp_t     pwc_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         check_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input check_rsp_t   check_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         write_done_i,

    // Translation state and result
    output logic                                  lookup_ok_o,
    output wren_guest_purpose_e                   purpose_o,
    output logic                [   PpnWidth-1:0] ppn_o,
    output logic                [OffsetWidth-1:0] offset_o,
    output logic                [ LevelWidth-1:0] level_o,
    output logic                [   PpnWidth-1:0] table_o,
    output logic                [   PpnWidth-1:0] base_o,
    output wren_size_e                            size_o,
    output wren_perm_t                            perm_o,
    output logic                [            1:0] pbmt_o,
    output logic                [   PpnWidth-1:0] host_ppn_o,
    output wren_xlate_t                           final_o
);

  wren_guest_purpose_e purpose_q;
  wren_guest_purpose_e purpose_d;
  logic [PpnWidth-1:0] ppn_q;
  logic [PpnWidth-1:0] ppn_d;
  logic [OffsetWidth-1:0] offset_q;
  logic [OffsetWidth-1:0] offset_d;
  logic [LevelWidth-1:0] level_q;
  logic [LevelWidth-1:0] level_d;
  logic [PpnWidth-1:0] table_q;
  logic [PpnWidth-1:0] table_d;
  logic [PpnWidth-1:0] base_q;
  logic [PpnWidth-1:0] base_d;
  wren_size_e size_q;
  wren_size_e size_d;
  wren_perm_t perm_q;
  wren_perm_t perm_d;
  logic [1:0] pbmt_q;
  logic [1:0] pbmt_d;

  logic take_lookup;
  logic take_pwc;
  logic take_check;
  logic take_dirty;
  wren_xlate_t lookup_probe;
  /* verilator lint_off UNUSEDSIGNAL */  // only the G-stage result applies
  wren_check_t lookup_check;
  /* verilator lint_on UNUSEDSIGNAL */
  wren_size_e combined_size;

  // Check a cached G-stage translation for the access
  always_comb begin
    lookup_probe = glookup_rsp_i.xlate;
    lookup_probe.s1_bare = 1'b1;
    lookup_probe.s2_bare = 1'b0;
  end

  assign lookup_check = perm_check(lookup_probe, needs_i);
  assign lookup_ok_o = glookup_rsp_i.hit && lookup_check.s2_ok && lookup_check.dirty_ok;

  // Decode the G-stage steps
  assign take_lookup = (state_i == StateGuestWait) && glookup_rsp_valid_i && !nofill_i
                    && lookup_ok_o;
  assign take_pwc = (state_i == StatePwcWait) && pwc_rsp_valid_i && (stage_i == PwcStageG)
                 && pwc_rsp_i.hit;
  assign take_check = (state_i == StateCheckWait) && check_rsp_valid_i && !nofill_i
                   && (stage_i == PwcStageG);
  assign take_dirty = (state_i == StateWriteWait) && write_done_i && (stage_i == PwcStageG);

  // Take the G-stage leaf
  always_comb begin
    base_d = base_q;
    size_d = size_q;
    perm_d = perm_q;
    pbmt_d = pbmt_q;
    if (take_lookup) begin
      base_d = glookup_rsp_i.xlate.ppn;
      size_d = glookup_rsp_i.xlate.size;
      perm_d = glookup_rsp_i.xlate.s2;
      pbmt_d = glookup_rsp_i.xlate.pbmt;
    end
    if (take_check && ((check_rsp_i.outcome inside {CheckLeaf, CheckUpdate})
                       || ((check_rsp_i.outcome == CheckFault) && check_rsp_i.leaf_valid))) begin
      base_d = check_rsp_i.ppn;
      size_d = check_rsp_i.size;
      perm_d = check_rsp_i.perm;
      pbmt_d = check_rsp_i.pbmt;
    end
    if (take_dirty) begin
      perm_d.d = pte_i[PteDirtyBit];
    end
  end

  // Step the G-stage position
  always_comb begin
    purpose_d = purpose_q;
    ppn_d = ppn_q;
    offset_d = offset_q;
    level_d = level_q;
    table_d = table_q;
    if (take_pwc) begin
      level_d = pwc_rsp_i.level;
      table_d = pwc_rsp_i.ppn;
    end
    if (take_check && (check_rsp_i.outcome == CheckNext)) begin
      level_d = level_q - 1'b1;
      table_d = check_rsp_i.ppn;
    end
    if (begin_i) begin
      purpose_d = begin_purpose_i;
      ppn_d = begin_ppn_i;
      offset_d = begin_offset_i;
    end
    if (launch_i) begin
      level_d = top_level(stage2_i.mode);
      table_d = stage2_i.root;
    end
  end

  // Combine the G-stage leaf with the VS-stage leaf
  assign host_ppn_o = page_ppn(base_d, ppn_q, size_d);
  assign combined_size = vs_bare_i ? size_d : (size_d < xlate_i.vs_size) ? size_d : xlate_i.vs_size;

  always_comb begin
    final_o = xlate_i;
    final_o.ppn = host_ppn_o & ~PpnWidth'(size_mask(combined_size));
    final_o.size = combined_size;
    final_o.vs_size = vs_bare_i ? size_d : xlate_i.vs_size;
    final_o.pbmt = (!vs_bare_i && (xlate_i.pbmt != '0)) ? xlate_i.pbmt : pbmt_d;
    final_o.s1_bare = vs_bare_i;
    final_o.s2_bare = 1'b0;
    final_o.s2 = perm_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purpose_q <= GuestTable;
    end else begin
      purpose_q <= purpose_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ppn_q <= ppn_d;
    offset_q <= offset_d;
    level_q <= level_d;
    table_q <= table_d;
    base_q <= base_d;
    size_q <= size_d;
    perm_q <= perm_d;
    pbmt_q <= pbmt_d;
  end

  assign purpose_o = purpose_q;
  assign ppn_o = ppn_q;
  assign offset_o = offset_q;
  assign level_o = level_q;
  assign table_o = table_q;
  assign base_o = base_q;
  assign size_o = size_q;
  assign perm_o = perm_q;
  assign pbmt_o = pbmt_q;

  // Assertions
  GuestLevelNeverUnderflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !check_rsp_valid_i || (stage_i != PwcStageG) || (check_rsp_i.outcome != CheckNext)
    || (level_q != '0));

  GuestLookupOnlyInGuestStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_i != StateGuestWait) || (stage_i == PwcStageG));

endmodule
