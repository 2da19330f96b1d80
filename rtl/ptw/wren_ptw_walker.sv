// Page-table walker context

module wren_ptw_walker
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
    parameter type glookup_rsp_t = wren_glookup_rsp_t,
    parameter type pwc_req_t = wren_pwc_req_t,
    parameter type pwc_rsp_t = wren_pwc_rsp_t,
    parameter type pwc_fill_t = wren_pwc_fill_t,
    parameter type mem_req_t = wren_mem_req_t,
    parameter type mem_rsp_t = wren_mem_rsp_t,
    parameter type check_req_t = wren_check_req_t,
    parameter type check_rsp_t = wren_check_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic      start_i,
    input  walk_req_t start_req_i,
    output logic      busy_o,

    // Shared walk cache port
    output logic      pwc_req_valid_o,
    output pwc_req_t  pwc_req_o,
    input  logic      pwc_grant_i,
    input  logic      pwc_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input  pwc_rsp_t  pwc_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      pwc_fill_valid_o,
    output pwc_fill_t pwc_fill_o,

    // Shared G-stage lookup port
    output logic         glookup_valid_o,
    output glookup_req_t glookup_o,
    input  logic         glookup_grant_i,
    input  logic         glookup_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input  glookup_rsp_t glookup_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Shared PTE check
    output logic       check_valid_o,
    output check_req_t check_o,
    input  logic       check_grant_i,
    input  logic       check_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input  check_rsp_t check_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Shared memory port
    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_grant_i,
    input  logic     mem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // write flag implied by the state
    input  mem_rsp_t mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // L2 fill and walk answer
    output logic      finish_valid_o,
    output logic      finish_fill_o,
    output logic      finish_answer_o,
    output walk_rsp_t finish_rsp_o,
    output fill_t     finish_fill_data_o,
    input  logic      finish_grant_i,

    // Cleaning and starvation
    input  logic                          mark_valid_i,
    input  wren_inv_op_t                  mark_i,
    input  logic         [EpochWidth-1:0] mark_epoch_i,
    input  logic                          window_i,
    input  wren_inv_op_t                  window_op_i,
    output logic                          hold_o,

    input logic       [EpochWidth-1:0] epoch_i,
    /* verilator lint_off UNUSEDSIGNAL */  // other controls belong to other units
    input wren_ctrl_t                  ctrl_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [WalkerIndexWidth-1:0] WalkerId = WalkerIndexWidth'(Index);
  localparam int unsigned OffsetWidth = LevelIndexWidth + PteBytesLog;

  typedef enum logic [2:0] {
    AfterAnswer    = 3'd0,
    AfterRestart   = 3'd1,
    AfterRead      = 3'd2,
    AfterGuest     = 3'd3,
    AfterGuestFill = 3'd4
  } after_e;

  wren_walk_state_e state_q;
  wren_walk_state_e state_d;
  after_e after_q;
  after_e after_d;

  // Walk context
  walk_req_t req_q;
  logic [EpochWidth-1:0] epoch_q;
  logic nofill_q;
  logic root_only_q;
  logic root_only_d;
  logic two_stage_q;
  logic two_stage_d;
  wren_pwc_stage_e stage_q;
  wren_pwc_stage_e stage_d;

  // VS-stage or single-stage position
  logic [LevelWidth-1:0] level_q;
  logic [LevelWidth-1:0] level_d;
  logic [PpnWidth-1:0] table_q;
  logic [PpnWidth-1:0] table_d;
  logic [PpnWidth-1:0] host_table_q;
  logic [PpnWidth-1:0] host_table_d;
  logic global_q;
  logic global_d;
  logic exclusive_q;
  logic exclusive_d;
  logic [PteWidth-1:0] pte_q;
  logic [PteWidth-1:0] pte_d;

  // G-stage translation in progress
  wren_guest_purpose_e purpose_q;
  logic [PpnWidth-1:0] guest_ppn_q;
  logic [OffsetWidth-1:0] guest_offset_q;
  logic [LevelWidth-1:0] guest_level_q;
  logic [PpnWidth-1:0] guest_table_q;
  logic [PpnWidth-1:0] guest_base_q;
  wren_size_e guest_size_q;
  wren_perm_t guest_perm_q;
  logic [1:0] guest_pbmt_q;
  logic [PpnWidth-1:0] guest_host_ppn;
  wren_xlate_t guest_final;

  // Walk result, the VS-stage leaf until the final G-stage step
  wren_fault_e fault_q;
  wren_fault_e fault_d;
  logic implicit_q;
  logic implicit_d;
  wren_xlate_t xlate_q;
  wren_xlate_t xlate_d;
  logic leaf_q;
  logic leaf_d;
  logic load_req;

  // Step events
  logic guest_begin;
  logic guest_launch;
  wren_guest_purpose_e begin_purpose;
  logic [PpnWidth-1:0] begin_ppn;
  logic [OffsetWidth-1:0] begin_offset;
  logic guest_done;
  logic restart;

  // Decoded context
  logic vs_bare;
  logic new_two_stage;
  logic new_bare;
  logic new_canonical;
  logic [LevelWidth-1:0] top;
  wren_stage2_t stage2;
  logic start_bypass;
  logic restart_bypass;
  logic epoch_wait;
  logic mem_rsp_here;
  logic mem_error;
  logic write_done;
  logic [PpnWidth-1:0] final_gppn;
  logic lookup_ok;
  wren_needs_t guest_needs;

  // Decode the walk context
  assign vs_bare = req_q.req.stage1.mode == ModeBare;
  assign top = top_level(req_q.req.stage1.mode);
  assign stage2 = (state_q == StateIdle) ? start_req_i.req.stage2 : req_q.req.stage2;
  assign mem_rsp_here = mem_rsp_valid_i && (mem_rsp_i.walker == WalkerId);
  assign mem_error = mem_rsp_i.resp inside {RespSlvErr, RespDecErr};
  assign write_done = mem_rsp_here && (mem_rsp_i.resp == RespExOkay);
  assign final_gppn = page_ppn(xlate_q.ppn, PpnWidth'(req_q.req.vpn), xlate_q.vs_size);

  // Step the walk
  always_comb begin
    state_d = state_q;
    after_d = after_q;
    root_only_d = root_only_q;
    two_stage_d = two_stage_q;
    stage_d = stage_q;
    level_d = level_q;
    table_d = table_q;
    host_table_d = host_table_q;
    global_d = global_q;
    exclusive_d = exclusive_q;
    pte_d = pte_q;
    fault_d = fault_q;
    implicit_d = implicit_q;
    xlate_d = xlate_q;
    leaf_d = leaf_q;
    load_req = 1'b0;
    guest_begin = 1'b0;
    guest_launch = 1'b0;
    begin_purpose = GuestTable;
    begin_ppn = table_q;
    begin_offset = {level_index(req_q.req.vpn, level_q), PteBytesLog'(0)};
    guest_done = 1'b0;
    restart = 1'b0;

    unique case (state_q)
      StateIdle: begin
        if (start_i) begin
          load_req = 1'b1;
          root_only_d = start_bypass;
          two_stage_d = new_two_stage;
          stage_d = PwcStageS;
          level_d = top_level(start_req_i.req.stage1.mode);
          table_d = start_req_i.req.stage1.root;
          host_table_d = start_req_i.req.stage1.root;
          global_d = 1'b0;
          exclusive_d = 1'b0;
          fault_d = FaultNone;
          implicit_d = 1'b0;
          xlate_d = '0;
          leaf_d = 1'b0;
          if (new_two_stage && new_bare) begin
            after_d = AfterRestart;
            state_d = StateRead;
          end else if (new_bare) begin
            xlate_d.ppn = PpnWidth'(start_req_i.req.vpn);
            xlate_d.s1_bare = 1'b1;
            xlate_d.s2_bare = 1'b1;
            state_d = StateAnswer;
          end else if (!new_canonical) begin
            fault_d = FaultPage;
            state_d = StateAnswer;
          end else if (start_bypass) begin
            after_d = new_two_stage ? AfterRestart : AfterAnswer;
            state_d = StateRead;
          end else begin
            state_d = StatePwcLookup;
          end
        end
      end

      StateGuestLookup: begin
        if (glookup_grant_i) begin
          state_d = StateGuestWait;
        end
      end

      // Use a cached G-stage entry that allows the access
      StateGuestWait: begin
        if (glookup_rsp_valid_i) begin
          if (nofill_q) begin
            after_d = AfterRestart;
            state_d = StateRead;
          end else if (lookup_ok) begin
            guest_done = 1'b1;
          end else if (ctrl_i.pwc_enable) begin
            state_d = StatePwcLookup;
          end else begin
            state_d = StateRead;
          end
        end
      end

      StatePwcLookup: begin
        if (pwc_grant_i) begin
          state_d = StatePwcWait;
        end
      end

      // Take the deepest cached table
      StatePwcWait: begin
        if (pwc_rsp_valid_i) begin
          if (stage_q == PwcStageG) begin
            state_d = StateRead;
          end else begin
            if (pwc_rsp_i.hit) begin
              level_d = pwc_rsp_i.level;
              table_d = pwc_rsp_i.ppn;
              host_table_d = pwc_rsp_i.ppn;
              global_d = pwc_rsp_i.global_map;
            end
            if (two_stage_q) begin
              guest_begin = 1'b1;
              guest_launch = 1'b1;
              begin_ppn = pwc_rsp_i.hit ? pwc_rsp_i.ppn : table_q;
              begin_offset = {level_index(req_q.req.vpn, level_d), PteBytesLog'(0)};
            end else begin
              state_d = StateRead;
            end
          end
          if (nofill_q) begin
            guest_begin = 1'b0;
            guest_launch = 1'b0;
            after_d = AfterRestart;
            state_d = StateRead;
          end
        end
      end

      StateRead: begin
        if (mem_grant_i) begin
          state_d = StateReadWait;
        end
      end

      StateReadWait: begin
        if (mem_rsp_here) begin
          pte_d = mem_rsp_i.rdata;
          if (nofill_q) begin
            after_d = AfterRestart;
            state_d = exclusive_q ? StateRelease : StateRead;
          end else if (mem_error) begin
            fault_d = FaultAccess;
            after_d = AfterAnswer;
            state_d = exclusive_q ? StateRelease : StateAnswer;
          end else if (exclusive_q && (mem_rsp_i.resp != RespExOkay)) begin
            fault_d = FaultAccess;
            after_d = AfterAnswer;
            state_d = StateRelease;
          end else begin
            state_d = StateCheck;
          end
        end
      end

      StateCheck: begin
        if (check_grant_i) begin
          state_d = StateCheckWait;
        end
      end

      StateCheckWait: begin
        if (check_rsp_valid_i) begin
          if (nofill_q) begin
            after_d = AfterRestart;
            state_d = exclusive_q ? StateRelease : StateRead;
          end else if (stage_q == PwcStageG) begin
            unique case (check_rsp_i.outcome)
              CheckNext: begin
                after_d = AfterRead;
                state_d = exclusive_q ? StateRelease : StateRead;
              end
              CheckFault: begin
                fault_d = FaultGuest;
                implicit_d = purpose_q != GuestFinal;
                after_d = AfterAnswer;
                state_d = exclusive_q ? StateRelease : StateAnswer;
              end
              default: begin
                if (check_rsp_i.outcome == CheckLeaf) begin
                  after_d = AfterGuestFill;
                  state_d = exclusive_q ? StateRelease : StateGuestFill;
                end else if (exclusive_q) begin
                  pte_d   = check_rsp_i.update_pte;
                  state_d = StateWrite;
                end else begin
                  exclusive_d = 1'b1;
                  state_d = StateRead;
                end
              end
            endcase
          end else begin
            unique case (check_rsp_i.outcome)
              CheckNext: begin
                level_d = level_q - 1'b1;
                table_d = check_rsp_i.ppn;
                host_table_d = check_rsp_i.ppn;
                global_d = global_q || check_rsp_i.global_map;
                if (two_stage_q) begin
                  guest_begin = 1'b1;
                  guest_launch = !exclusive_q;
                  begin_ppn = check_rsp_i.ppn;
                  begin_offset = {level_index(req_q.req.vpn, level_d), PteBytesLog'(0)};
                  after_d = AfterGuest;
                end else begin
                  after_d = AfterRead;
                end
                if (exclusive_q) begin
                  state_d = StateRelease;
                end else if (!two_stage_q) begin
                  state_d = StateRead;
                end
              end
              CheckFault: begin
                fault_d = FaultPage;
                after_d = AfterAnswer;
                state_d = exclusive_q ? StateRelease : StateAnswer;
              end
              default: begin
                leaf_d = 1'b1;
                xlate_d.ppn = check_rsp_i.ppn;
                xlate_d.size = check_rsp_i.size;
                xlate_d.vs_size = check_rsp_i.size;
                xlate_d.pbmt = check_rsp_i.pbmt;
                xlate_d.global_map = global_q || check_rsp_i.global_map;
                xlate_d.s1 = check_rsp_i.perm;
                xlate_d.s2_bare = !two_stage_q;
                if (check_rsp_i.outcome == CheckLeaf) begin
                  if (two_stage_q) begin
                    guest_begin = 1'b1;
                    guest_launch = !exclusive_q;
                    begin_purpose = GuestFinal;
                    begin_ppn =
                        page_ppn(check_rsp_i.ppn, PpnWidth'(req_q.req.vpn), check_rsp_i.size);
                    begin_offset = '0;
                    after_d = AfterGuest;
                    if (exclusive_q) begin
                      state_d = StateRelease;
                    end
                  end else begin
                    after_d = AfterAnswer;
                    state_d = exclusive_q ? StateRelease : StateAnswer;
                  end
                end else if (exclusive_q) begin
                  pte_d   = check_rsp_i.update_pte;
                  state_d = StateWrite;
                end else if (two_stage_q) begin
                  guest_begin   = 1'b1;
                  guest_launch  = 1'b1;
                  begin_purpose = GuestUpdate;
                end else begin
                  exclusive_d = 1'b1;
                  state_d = StateRead;
                end
              end
            endcase
          end
        end
      end

      StateWrite: begin
        if (mem_grant_i) begin
          state_d = StateWriteWait;
        end
      end

      // Settle the exclusive write
      StateWriteWait: begin
        if (mem_rsp_here) begin
          if (mem_error) begin
            fault_d = FaultAccess;
            exclusive_d = 1'b0;
            state_d = StateAnswer;
          end else if (mem_rsp_i.resp == RespExOkay) begin
            exclusive_d = 1'b0;
            if (stage_q == PwcStageG) begin
              state_d = StateGuestFill;
            end else if (two_stage_q) begin
              xlate_d.s1.d = pte_q[PteDirtyBit];
              guest_begin = 1'b1;
              guest_launch = 1'b1;
              begin_purpose = GuestFinal;
              begin_ppn = final_gppn;
              begin_offset = '0;
            end else begin
              xlate_d.s1.d = pte_q[PteDirtyBit];
              state_d = StateAnswer;
            end
          end else if (nofill_q) begin
            exclusive_d = 1'b0;
            after_d = AfterRestart;
            state_d = StateRead;
          end else begin
            state_d = StateRead;
          end
        end
      end

      StateRelease: begin
        if (mem_grant_i) begin
          exclusive_d = 1'b0;
          unique case (after_q)
            AfterAnswer: state_d = StateAnswer;
            AfterGuestFill: state_d = StateGuestFill;
            AfterGuest: guest_launch = 1'b1;
            default: state_d = StateRead;
          endcase
        end
      end

      // Queue the G-stage leaf for the slice
      StateGuestFill: begin
        if (nofill_q) begin
          after_d = AfterRestart;
          state_d = StateRead;
        end else if (finish_grant_i) begin
          guest_done = 1'b1;
        end
      end

      StateAnswer: begin
        if (finish_grant_i) begin
          state_d = StateIdle;
        end
      end

      StateRestartWait: begin
        if (!epoch_wait) begin
          after_d = AfterRestart;
          state_d = StateRead;
        end
      end

      default: begin
        state_d = StateIdle;
      end
    endcase

    // Finish a G-stage translation
    if (guest_done) begin
      unique case (purpose_q)
        GuestTable: begin
          host_table_d = guest_host_ppn;
          stage_d = PwcStageS;
          state_d = StateRead;
        end
        GuestUpdate: begin
          host_table_d = guest_host_ppn;
          stage_d = PwcStageS;
          exclusive_d = 1'b1;
          state_d = StateRead;
        end
        default: begin
          xlate_d = guest_final;
          leaf_d = 1'b1;
          stage_d = PwcStageS;
          state_d = StateAnswer;
        end
      endcase
    end

    // Wait for the tile epoch to reach the marking epoch before a restart
    if ((state_d == StateRead) && (after_d == AfterRestart) && (state_q != StateIdle)
        && epoch_wait) begin
      state_d = StateRestartWait;
    end

    // Restart from the root with a new start epoch
    if ((state_d == StateRead) && (after_d == AfterRestart)) begin
      after_d = AfterAnswer;
      if (state_q != StateIdle) begin
        restart = 1'b1;
        root_only_d = restart_bypass;
      end
      stage_d = PwcStageS;
      level_d = top;
      table_d = req_q.req.stage1.root;
      host_table_d = req_q.req.stage1.root;
      global_d = 1'b0;
      exclusive_d = 1'b0;
      leaf_d = 1'b0;
      xlate_d = '0;
      if (state_q == StateIdle) begin
        level_d = top_level(start_req_i.req.stage1.mode);
        table_d = start_req_i.req.stage1.root;
        host_table_d = start_req_i.req.stage1.root;
      end
      if (two_stage_d) begin
        guest_begin = 1'b1;
        guest_launch = 1'b1;
        begin_purpose = vs_bare_start() ? GuestFinal : GuestTable;
        begin_ppn = vs_bare_start() ? PpnWidth'(start_vpn()) : table_d;
        begin_offset = vs_bare_start() ? '0 : {level_index(start_vpn(), level_d), PteBytesLog'(0)};
        if (vs_bare_start()) begin
          xlate_d.s1_bare = 1'b1;
        end
      end
    end

    // Start a G-stage translation of a guest-physical address
    if (guest_launch) begin
      stage_d = PwcStageG;
      if (!gppn_fits(guest_begin ? begin_ppn : guest_ppn_q, stage2.mode)) begin
        fault_d = FaultGuest;
        implicit_d = (guest_begin ? begin_purpose : purpose_q) != GuestFinal;
        state_d = StateAnswer;
      end else if (root_only_d || !ctrl_i.l2_enable) begin
        state_d = ctrl_i.pwc_enable && !root_only_d ? StatePwcLookup : StateRead;
      end else begin
        state_d = StateGuestLookup;
      end
    end
  end

  // Start fields read while the request register loads
  function automatic logic vs_bare_start();
    return (state_q == StateIdle) ? (start_req_i.req.stage1.mode == ModeBare) : vs_bare;
  endfunction

  function automatic logic [VpnWidth-1:0] start_vpn();
    return (state_q == StateIdle) ? start_req_i.req.vpn : req_q.req.vpn;
  endfunction

  // Hold control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      after_q <= AfterAnswer;
      root_only_q <= 1'b0;
      two_stage_q <= 1'b0;
      stage_q <= PwcStageS;
      exclusive_q <= 1'b0;
      leaf_q <= 1'b0;
      fault_q <= FaultNone;
    end else begin
      state_q <= state_d;
      after_q <= after_d;
      root_only_q <= root_only_d;
      two_stage_q <= two_stage_d;
      stage_q <= stage_d;
      exclusive_q <= exclusive_d;
      leaf_q <= leaf_d;
      fault_q <= fault_d;
    end
  end

  // Hold the walk data
  always_ff @(posedge clk_i) begin
    if (load_req) begin
      req_q <= start_req_i;
    end
    level_q <= level_d;
    table_q <= table_d;
    host_table_q <= host_table_d;
    global_q <= global_d;
    pte_q <= pte_d;
    implicit_q <= implicit_d;
    xlate_q <= xlate_d;
  end

  assign busy_o = state_q != StateIdle;

  // Offer requests, fills and the answer
  assign pwc_req_valid_o = state_q == StatePwcLookup;
  assign glookup_valid_o = state_q == StateGuestLookup;
  assign check_valid_o = state_q == StateCheck;
  assign mem_req_valid_o = state_q inside {StateRead, StateWrite, StateRelease};
  // A marked G-stage leaf restarts the walk instead of filling
  assign finish_valid_o = (state_q == StateAnswer) || ((state_q == StateGuestFill) && !nofill_q);
  assign finish_answer_o = state_q == StateAnswer;
  assign pwc_fill_valid_o = check_rsp_valid_i && (state_q == StateCheckWait) && !nofill_q
                         && (check_rsp_i.outcome == CheckNext) && ctrl_i.pwc_enable;
  assign finish_fill_o = ((state_q == StateGuestFill) || (leaf_q && (fault_q == FaultNone)))
                      && !nofill_q;

  // Start, restart and cleaning bookkeeping
  wren_ptw_walker_restart #(
      .walk_req_t(walk_req_t)
  ) u_restart (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .state_i         (state_q),
      .start_i         (start_i),
      .start_req_i     (start_req_i),
      .req_i           (req_q),
      .restart_i       (restart),
      .new_two_stage_o (new_two_stage),
      .new_bare_o      (new_bare),
      .new_canonical_o (new_canonical),
      .start_bypass_o  (start_bypass),
      .restart_bypass_o(restart_bypass),
      .mark_valid_i    (mark_valid_i),
      .mark_i          (mark_i),
      .mark_epoch_i    (mark_epoch_i),
      .window_i        (window_i),
      .window_op_i     (window_op_i),
      .epoch_i         (epoch_i),
      .ctrl_i          (ctrl_i),
      .walk_epoch_o    (epoch_q),
      .nofill_o        (nofill_q),
      .epoch_wait_o    (epoch_wait),
      .hold_o          (hold_o)
  );

  // G-stage translation
  wren_ptw_walker_guest #(
      .glookup_rsp_t(glookup_rsp_t),
      .pwc_rsp_t    (pwc_rsp_t),
      .check_rsp_t  (check_rsp_t)
  ) u_guest (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .state_i            (state_q),
      .stage_i            (stage_q),
      .nofill_i           (nofill_q),
      .stage2_i           (stage2),
      .vs_bare_i          (vs_bare),
      .xlate_i            (xlate_q),
      .pte_i              (pte_q),
      .begin_i            (guest_begin),
      .begin_purpose_i    (begin_purpose),
      .begin_ppn_i        (begin_ppn),
      .begin_offset_i     (begin_offset),
      .launch_i           (guest_launch),
      .glookup_rsp_valid_i(glookup_rsp_valid_i),
      .glookup_rsp_i      (glookup_rsp_i),
      .needs_i            (guest_needs),
      .pwc_rsp_valid_i    (pwc_rsp_valid_i),
      .pwc_rsp_i          (pwc_rsp_i),
      .check_rsp_valid_i  (check_rsp_valid_i),
      .check_rsp_i        (check_rsp_i),
      .write_done_i       (write_done),
      .lookup_ok_o        (lookup_ok),
      .purpose_o          (purpose_q),
      .ppn_o              (guest_ppn_q),
      .offset_o           (guest_offset_q),
      .level_o            (guest_level_q),
      .table_o            (guest_table_q),
      .base_o             (guest_base_q),
      .size_o             (guest_size_q),
      .perm_o             (guest_perm_q),
      .pbmt_o             (guest_pbmt_q),
      .host_ppn_o         (guest_host_ppn),
      .final_o            (guest_final)
  );

  wren_ptw_walker_payload #(
      .Cfg          (Cfg),
      .Index        (Index),
      .walk_req_t   (walk_req_t),
      .walk_rsp_t   (walk_rsp_t),
      .fill_t       (fill_t),
      .glookup_req_t(glookup_req_t),
      .pwc_req_t    (pwc_req_t),
      .pwc_fill_t   (pwc_fill_t),
      .mem_req_t    (mem_req_t),
      .check_req_t  (check_req_t),
      .check_rsp_t  (check_rsp_t)
  ) u_payload (
      .req_i             (req_q),
      .walk_epoch_i      (epoch_q),
      .nofill_i          (nofill_q),
      .stage_i           (stage_q),
      .exclusive_i       (exclusive_q),
      .write_i           (state_q == StateWrite),
      .release_i         (state_q == StateRelease),
      .guest_fill_i      (state_q == StateGuestFill),
      .level_i           (level_q),
      .host_table_i      (host_table_q),
      .global_i          (global_q),
      .pte_i             (pte_q),
      .purpose_i         (purpose_q),
      .guest_ppn_i       (guest_ppn_q),
      .guest_offset_i    (guest_offset_q),
      .guest_level_i     (guest_level_q),
      .guest_table_i     (guest_table_q),
      .guest_base_i      (guest_base_q),
      .guest_size_i      (guest_size_q),
      .guest_perm_i      (guest_perm_q),
      .guest_pbmt_i      (guest_pbmt_q),
      .fault_i           (fault_q),
      .implicit_i        (implicit_q),
      .xlate_i           (xlate_q),
      .check_rsp_i       (check_rsp_i),
      .guest_needs_o     (guest_needs),
      .pwc_req_o         (pwc_req_o),
      .pwc_fill_o        (pwc_fill_o),
      .glookup_o         (glookup_o),
      .check_o           (check_o),
      .mem_req_o         (mem_req_o),
      .finish_rsp_o      (finish_rsp_o),
      .finish_fill_data_o(finish_fill_data_o)
  );

  // Assertions
  StartOnlyWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || (state_q == StateIdle));

  GrantOnlyWhenAsked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!mem_grant_i || mem_req_valid_o) && (!pwc_grant_i || pwc_req_valid_o)
    && (!check_grant_i || check_valid_o) && (!finish_grant_i || finish_valid_o)
    && (!glookup_grant_i || glookup_valid_o));

  MemResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mem_rsp_here || (state_q inside {StateReadWait, StateWriteWait}));

  PwcAnswersNextCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StatePwcWait) == pwc_rsp_valid_i);

  GuestLookupResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !glookup_rsp_valid_i || (state_q == StateGuestWait));

  CheckResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !check_rsp_valid_i || (state_q == StateCheckWait));

  LevelNeverUnderflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !check_rsp_valid_i || (stage_q == PwcStageG) || (check_rsp_i.outcome != CheckNext)
    || (level_q != '0));

  ExclusiveOnlyAroundUpdate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(state_q inside {StateWrite, StateWriteWait, StateRelease}) || exclusive_q);

  GuestStageOnlyInNestedWalks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StateIdle) || (stage_q != PwcStageG) || two_stage_q);

endmodule
