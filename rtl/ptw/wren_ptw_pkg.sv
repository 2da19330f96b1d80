// Walker types

package wren_ptw_pkg;

  import wren_pkg::*;

  // Page-table entry fields
  localparam int unsigned PteWidth = 64;
  localparam int unsigned PteBytesLog = 3;
  localparam int unsigned PtePpnLsb = 10;
  localparam int unsigned PteReservedLsb = 54;
  localparam int unsigned PteReservedWidth = 7;
  localparam int unsigned PtePbmtLsb = 61;
  localparam int unsigned PteNapotBit = 63;
  localparam int unsigned PteValidBit = 0;
  localparam int unsigned PteReadBit = 1;
  localparam int unsigned PteWriteBit = 2;
  localparam int unsigned PteExecBit = 3;
  localparam int unsigned PteUserBit = 4;
  localparam int unsigned PteGlobalBit = 5;
  localparam int unsigned PteAccessedBit = 6;
  localparam int unsigned PteDirtyBit = 7;
  localparam logic [1:0] PbmtReserved = 2'd3;
  localparam logic [3:0] NapotLowPpn = 4'b1000;
  localparam int unsigned NapotBits = 4;

  // Table levels
  localparam logic [LevelWidth-1:0] LevelSv39Top = LevelWidth'(2);
  localparam logic [LevelWidth-1:0] LevelSv48Top = LevelWidth'(3);

  // Page-number bit that the upper address bits must copy
  localparam int unsigned Sv39SignBit = 3 * LevelIndexWidth - 1;
  localparam int unsigned Sv48SignBit = 4 * LevelIndexWidth - 1;

  // Guest-physical page-number widths of the x4 modes
  localparam int unsigned GppnSv39x4Bits = 3 * LevelIndexWidth + 2;
  localparam int unsigned GppnSv48x4Bits = 4 * LevelIndexWidth + 2;
  localparam int unsigned RootIndexWidth = LevelIndexWidth + 2;

  // Purpose of a G-stage translation inside a walk
  typedef enum logic [1:0] {
    GuestTable  = 2'd0,
    GuestUpdate = 2'd1,
    GuestFinal  = 2'd2
  } wren_guest_purpose_e;

  // Outcome of one PTE check
  typedef enum logic [1:0] {
    CheckNext   = 2'd0,
    CheckLeaf   = 2'd1,
    CheckUpdate = 2'd2,
    CheckFault  = 2'd3
  } wren_check_outcome_e;

  // PTE check request from a walker
  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    wren_pwc_stage_e stage;
    logic [LevelWidth-1:0] level;
    logic [PteWidth-1:0] pte;
    wren_needs_t needs;
    logic adue;
    logic pbmte;
  } wren_check_req_t;

  // PTE check result to a walker
  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    wren_check_outcome_e outcome;
    logic [PpnWidth-1:0] ppn;
    logic global_map;
    wren_size_e size;
    logic [1:0] pbmt;
    wren_perm_t perm;
    logic [PteWidth-1:0] update_pte;
    logic fault_shared;
    logic leaf_valid;
  } wren_check_rsp_t;

  // Top level of a walk in the given mode
  function automatic logic [LevelWidth-1:0] top_level(wren_mode_e mode);
    return (mode == ModeSv48) ? LevelSv48Top : LevelSv39Top;
  endfunction

  // Table index of a page number at a level
  function automatic logic [LevelIndexWidth-1:0] level_index(logic [VpnWidth-1:0] vpn,
                                                             logic [LevelWidth-1:0] level);
    return LevelIndexWidth'(vpn >> (LevelIndexWidth * level));
  endfunction

  // Physical address of a PTE
  function automatic logic [PaWidth-1:0] pte_address(
      logic [PpnWidth-1:0] table_ppn, logic [VpnWidth-1:0] vpn, logic [LevelWidth-1:0] level);
    return {table_ppn, level_index(vpn, level), PteBytesLog'(0)};
  endfunction

  // Physical address of a G-stage PTE, the root table is four pages wide
  function automatic logic [PaWidth-1:0] gpte_address(
      logic [PpnWidth-1:0] table_ppn, logic [PpnWidth-1:0] gppn, logic [LevelWidth-1:0] level,
      wren_mode_e mode);
    logic [ RootIndexWidth-1:0] root_index;
    logic [LevelIndexWidth-1:0] index;
    root_index = RootIndexWidth'(gppn >> (LevelIndexWidth * level));
    index = LevelIndexWidth'(gppn >> (LevelIndexWidth * level));
    if (level == top_level(mode)) begin
      return {table_ppn[PpnWidth-1:2], root_index, PteBytesLog'(0)};
    end
    return {table_ppn, index, PteBytesLog'(0)};
  endfunction

  // A guest-physical page inside the G-stage address space
  function automatic logic gppn_fits(logic [PpnWidth-1:0] gppn, wren_mode_e mode);
    if (mode == ModeSv48) begin
      return (gppn >> GppnSv48x4Bits) == '0;
    end
    return (gppn >> GppnSv39x4Bits) == '0;
  endfunction

  // Page number inside a page of the given size
  function automatic logic [PpnWidth-1:0] page_ppn(logic [PpnWidth-1:0] base,
                                                   logic [PpnWidth-1:0] number, wren_size_e size);
    logic [PpnWidth-1:0] mask;
    mask = PpnWidth'(size_mask(size));
    return (base & ~mask) | (number & mask);
  endfunction

  // Context match of a no-fill mark, whatever the address
  /* verilator lint_off UNUSEDSIGNAL */  // marks ignore the address
  function automatic logic mark_hits(wren_inv_op_t op, logic guest, logic gstage,
                                     logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid);
    logic asid_ok;
    logic hit;
    asid_ok = !op.use_id || (asid == op.asid);
    unique case (op.kind)
      FenceSfenceVma: hit = !guest && asid_ok;
      FenceHfenceVvma: hit = guest && !gstage && asid_ok;
      default: hit = guest && (!op.use_id || (vmid == op.vmid));
    endcase
    return op.full || hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Walker steps
  typedef enum logic [3:0] {
    StateIdle        = 4'd0,
    StateGuestLookup = 4'd1,
    StateGuestWait   = 4'd2,
    StatePwcLookup   = 4'd3,
    StatePwcWait     = 4'd4,
    StateRead        = 4'd5,
    StateReadWait    = 4'd6,
    StateCheck       = 4'd7,
    StateCheckWait   = 4'd8,
    StateWrite       = 4'd9,
    StateWriteWait   = 4'd10,
    StateRelease     = 4'd11,
    StateGuestFill   = 4'd12,
    StateAnswer      = 4'd13,
    StateRestartWait = 4'd14
  } wren_walk_state_e;

endpackage
