// Walker step sequence

module wren_ptw_walker_control
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    parameter int unsigned Index = 0,
    parameter bit Reserve = 1'b0,
    parameter type walk_req_t = wren_walk_req_t,
    parameter type pwc_rsp_t = wren_pwc_rsp_t,
    parameter type mem_rsp_t = wren_mem_rsp_t,
    parameter type check_rsp_t = wren_check_rsp_t,
    localparam int unsigned OffsetWidth = LevelIndexWidth + PteBytesLog
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic      start_i,
    input walk_req_t start_req_i,

    // Shared ports
    input logic       pwc_grant_i,
    input logic       pwc_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input pwc_rsp_t   pwc_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       glookup_grant_i,
    input logic       glookup_rsp_valid_i,
    input logic       check_grant_i,
    input logic       check_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker field routed outside
    input check_rsp_t check_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       mem_grant_i,
    input logic       mem_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // write flag implied by the state
    input mem_rsp_t   mem_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       finish_grant_i,
    /* verilator lint_off UNUSEDSIGNAL */  // other controls belong to other units
    input wren_ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Start and restart bookkeeping
    input  logic new_two_stage_i,
    input  logic new_bare_i,
    input  logic new_canonical_i,
    input  logic start_bypass_i,
    input  logic restart_bypass_i,
    input  logic epoch_wait_i,
    input  logic nofill_i,
    output logic restart_o,
    output logic requeue_o,
    output logic answering_o,

    // G-stage translation
    input  logic                                  lookup_ok_i,
    input  wren_guest_purpose_e                   purpose_i,
    input  logic                [   PpnWidth-1:0] guest_ppn_i,
    input  logic                [   PpnWidth-1:0] guest_host_ppn_i,
    input  wren_xlate_t                           guest_final_i,
    output logic                                  guest_begin_o,
    output wren_guest_purpose_e                   begin_purpose_o,
    output logic                [   PpnWidth-1:0] begin_ppn_o,
    output logic                [OffsetWidth-1:0] begin_offset_o,
    output logic                                  guest_launch_o,
    output wren_stage2_t                          stage2_o,
    output logic                                  vs_bare_o,
    output logic                                  write_done_o,
    output logic                                  read_done_o,

    // Answer offered with the check response
    output logic        answer_now_o,
    output wren_xlate_t answer_xlate_o,

    // Walk state
    output wren_walk_state_e                  state_o,
    output walk_req_t                         req_o,
    output wren_pwc_stage_e                   stage_o,
    output logic                              exclusive_o,
    output logic             [LevelWidth-1:0] level_o,
    output logic             [  PpnWidth-1:0] host_table_o,
    output logic                              global_o,
    output logic             [  PteWidth-1:0] pte_o,
    output logic                              implicit_o,
    output wren_xlate_t                       xlate_o,

    // Result for the answer, taken from the check response with an early answer
    output wren_fault_e fault_o,
    output logic        leaf_o,
    output logic        fault_shared_o,
    output logic        leaf_valid_o
);

  localparam logic [WalkerIndexWidth-1:0] WalkerId = WalkerIndexWidth'(Index);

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

  // Walk result, the VS-stage leaf until the final G-stage step
  wren_fault_e fault_q;
  wren_fault_e fault_d;
  logic implicit_q;
  logic implicit_d;
  wren_xlate_t xlate_q;
  wren_xlate_t xlate_d;
  logic leaf_q;
  logic leaf_d;
  logic fault_shared_q;
  logic fault_shared_d;
  logic leaf_valid_q;
  logic leaf_valid_d;
  logic requeue_q;
  logic requeue_d;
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
  logic [LevelWidth-1:0] top;
  wren_stage2_t stage2;
  logic mem_rsp_here;
  logic mem_error;
  logic write_done;
  logic read_done;
  logic answer_now;
  wren_xlate_t check_xlate;
  logic [PpnWidth-1:0] final_gppn;
  logic common_step;
  wren_guest_purpose_e launch_purpose;
  logic start_guest;
  logic [PpnWidth-1:0] start_gppn;
  logic [OffsetWidth-1:0] start_offset;

  // Decode the walk context
  assign vs_bare = req_q.req.stage1.mode == ModeBare;
  assign top = top_level(req_q.req.stage1.mode);
  assign stage2 = start_i ? start_req_i.req.stage2 : req_q.req.stage2;
  assign mem_rsp_here = mem_rsp_valid_i && (mem_rsp_i.walker == WalkerId);
  assign mem_error = mem_rsp_i.resp inside {RespSlvErr, RespDecErr};
  assign write_done = mem_rsp_here && (mem_rsp_i.resp == RespExOkay);

  // Offer the answer of a single-stage walk with the check response that ends it. The walker
  // waits in StateAnswer only when the answer is not taken at once.
  assign answer_now = (state_q == StateCheckWait) && check_rsp_valid_i && !nofill_i
                   && (stage_q == PwcStageS) && !two_stage_q && !exclusive_q
                   && (check_rsp_i.outcome inside {CheckLeaf, CheckFault});

  // Take the leaf translation from the check response
  always_comb begin
    check_xlate = xlate_q;
    check_xlate.ppn = check_rsp_i.ppn;
    check_xlate.size = check_rsp_i.size;
    check_xlate.vs_size = check_rsp_i.size;
    check_xlate.pbmt = check_rsp_i.pbmt;
    check_xlate.global_map = global_q || check_rsp_i.global_map;
    check_xlate.s1 = check_rsp_i.perm;
    check_xlate.s2_bare = !two_stage_q;
  end

  // Build the early answer outside the next-state logic, which reads the answer's grant, to
  // avoid a combinational loop through the result port's arbiter
  always_comb begin
    fault_o = fault_q;
    fault_shared_o = fault_shared_q;
    answer_xlate_o = xlate_q;
    leaf_o = leaf_q;
    leaf_valid_o = leaf_valid_q;
    if (answer_now && (check_rsp_i.outcome == CheckFault)) begin
      fault_o = FaultPage;
      fault_shared_o = check_rsp_i.fault_shared;
      if (check_rsp_i.leaf_valid) begin
        answer_xlate_o = check_xlate;
        leaf_valid_o   = 1'b1;
      end
    end else if (answer_now) begin
      leaf_o = 1'b1;
      answer_xlate_o = check_xlate;
    end
  end

  // Ask for the PTE check as the read data arrives, so that the check need not wait a cycle
  assign read_done = (state_q == StateReadWait) && mem_rsp_here && !nofill_i && !mem_error
                  && !(exclusive_q && (mem_rsp_i.resp != RespExOkay));
  assign final_gppn = page_ppn(xlate_q.ppn, PpnWidth'(req_q.req.vpn), xlate_q.vs_size);

  // Begin a nested walk at the G stage, with the address when the VS stage is Bare and with the
  // root table when the walk bypasses the caches
  assign start_guest = new_two_stage_i && (new_bare_i || (new_canonical_i && start_bypass_i));
  assign start_gppn = new_bare_i ? PpnWidth'(start_req_i.req.vpn) : start_req_i.req.stage1.root;
  assign start_offset = new_bare_i ? '0 : {level_index(
      start_req_i.req.vpn, top_level(start_req_i.req.stage1.mode)
  ), PteBytesLog'(0)};

  // Steps that every access to the page takes. The final G-stage translation is taken only by
  // accesses that pass the VS-stage leaf, and an A/D update only by those that need it.
  assign common_step = !exclusive_q && ((stage_q == PwcStageS) || (purpose_i == GuestTable)
                                     || ((purpose_i == GuestFinal) && vs_bare));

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
    fault_shared_d = fault_shared_q;
    leaf_valid_d = leaf_valid_q;
    requeue_d = requeue_q;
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
      end

      StateGuestLookup: begin
        if (glookup_grant_i) begin
          state_d = StateGuestWait;
        end
      end

      // Use a cached G-stage entry that allows the access
      StateGuestWait: begin
        if (glookup_rsp_valid_i) begin
          if (nofill_i) begin
            after_d = AfterRestart;
            state_d = StateRead;
          end else if (lookup_ok_i) begin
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
          if (nofill_i) begin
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
          if (nofill_i) begin
            after_d = AfterRestart;
            state_d = exclusive_q ? StateRelease : StateRead;
          end else if (mem_error) begin
            fault_d = FaultAccess;
            fault_shared_d = common_step;
            after_d = AfterAnswer;
            state_d = exclusive_q ? StateRelease : StateAnswer;
          end else if (exclusive_q && (mem_rsp_i.resp != RespExOkay)) begin
            fault_d = FaultAccess;
            after_d = AfterAnswer;
            state_d = StateRelease;
          end else begin
            state_d = check_grant_i ? StateCheckWait : StateCheck;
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
          if (nofill_i) begin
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
                implicit_d = purpose_i != GuestFinal;
                fault_shared_d = common_step && check_rsp_i.fault_shared;
                // Keep the combined leaf for accesses that the G-stage leaf allows
                if ((purpose_i == GuestFinal) && check_rsp_i.leaf_valid) begin
                  xlate_d = guest_final_i;
                  leaf_valid_d = 1'b1;
                end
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
                fault_shared_d = common_step && check_rsp_i.fault_shared;
                // Keep a single-stage leaf for accesses that it allows
                if (!two_stage_q && check_rsp_i.leaf_valid) begin
                  xlate_d = check_xlate;
                  leaf_valid_d = 1'b1;
                end
                after_d = AfterAnswer;
                state_d = exclusive_q ? StateRelease : StateAnswer;
              end
              default: begin
                leaf_d  = 1'b1;
                xlate_d = check_xlate;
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
      // A marked walk restarts whatever the write's outcome, so that a mark always restarts it.
      // A bit that was written is read back by the restarted walk.
      StateWriteWait: begin
        if (mem_rsp_here) begin
          if (nofill_i) begin
            exclusive_d = 1'b0;
            after_d = AfterRestart;
            state_d = StateRead;
          end else if (mem_error) begin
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
          end else begin
            state_d = StateRead;
          end
        end
      end

      // Release the exclusive read, restarting a marked walk in place of its next step
      StateRelease: begin
        if (mem_grant_i && nofill_i) begin
          exclusive_d = 1'b0;
          after_d = AfterRestart;
          state_d = StateRead;
        end else if (mem_grant_i) begin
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
        if (nofill_i) begin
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
        if (!epoch_wait_i) begin
          after_d = AfterRestart;
          state_d = StateRead;
        end
      end

      default: begin
        state_d = StateIdle;
      end
    endcase

    // Release the walker when the answer is taken with the check response
    if (answer_now && finish_grant_i) begin
      state_d = StateIdle;
    end

    // Finish a G-stage translation
    if (guest_done) begin
      unique case (purpose_i)
        GuestTable: begin
          host_table_d = guest_host_ppn_i;
          stage_d = PwcStageS;
          state_d = StateRead;
        end
        GuestUpdate: begin
          host_table_d = guest_host_ppn_i;
          stage_d = PwcStageS;
          exclusive_d = 1'b1;
          state_d = StateRead;
        end
        default: begin
          xlate_d = guest_final_i;
          leaf_d  = 1'b1;
          stage_d = PwcStageS;
          state_d = StateAnswer;
        end
      endcase
    end

    // Wait for the tile epoch to reach the marking epoch before a restart
    if ((state_d == StateRead) && (after_d == AfterRestart) && epoch_wait_i) begin
      state_d = StateRestartWait;
    end

    // Give the walk back to the MTQ on the reserve walker, so that the reserve is never held by
    // a walk that fences keep restarting
    if ((state_d == StateRead) && (after_d == AfterRestart) && Reserve) begin
      after_d = AfterAnswer;
      exclusive_d = 1'b0;
      requeue_d = 1'b1;
      state_d = StateAnswer;
    end

    // Restart from the root with a new start epoch
    if ((state_d == StateRead) && (after_d == AfterRestart)) begin
      after_d = AfterAnswer;
      restart = 1'b1;
      root_only_d = restart_bypass_i;
      stage_d = PwcStageS;
      level_d = top;
      table_d = req_q.req.stage1.root;
      host_table_d = req_q.req.stage1.root;
      global_d = 1'b0;
      exclusive_d = 1'b0;
      leaf_d = 1'b0;
      fault_shared_d = 1'b0;
      leaf_valid_d = 1'b0;
      xlate_d = '0;
      if (two_stage_d) begin
        guest_begin = 1'b1;
        guest_launch = 1'b1;
        begin_purpose = vs_bare ? GuestFinal : GuestTable;
        begin_ppn = vs_bare ? PpnWidth'(req_q.req.vpn) : table_d;
        begin_offset = vs_bare ? '0 : {level_index(req_q.req.vpn, level_d), PteBytesLog'(0)};
        if (vs_bare) begin
          xlate_d.s1_bare = 1'b1;
        end
      end
    end

    // Start a G-stage translation of a guest-physical address
    launch_purpose = guest_begin ? begin_purpose : purpose_i;
    if (guest_launch) begin
      stage_d = PwcStageG;
      if (!gppn_fits(guest_begin ? begin_ppn : guest_ppn_i, req_q.req.stage2.mode)) begin
        fault_d = FaultGuest;
        implicit_d = launch_purpose != GuestFinal;
        fault_shared_d = !exclusive_q && ((launch_purpose == GuestTable)
                                        || ((launch_purpose == GuestFinal) && vs_bare));
        state_d = StateAnswer;
      end else if (root_only_d || !ctrl_i.l2_enable) begin
        state_d = ctrl_i.pwc_enable && !root_only_d ? StatePwcLookup : StateRead;
      end else begin
        state_d = StateGuestLookup;
      end
    end

    // Load a new walk
    // A walker also starts in the cycle that its previous answer is taken. The start comes
    // through the answer arbiter of every walker, so the load comes last and reads only the
    // new request, and the start only selects between finished values.
    if (start_i) begin
      load_req = 1'b1;
      restart = 1'b0;
      requeue_d = 1'b0;
      root_only_d = start_bypass_i;
      two_stage_d = new_two_stage_i;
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
      fault_shared_d = 1'b0;
      leaf_valid_d = 1'b0;
      if (start_guest) begin
        after_d = AfterAnswer;
        stage_d = PwcStageG;
        guest_begin = 1'b1;
        guest_launch = 1'b1;
        begin_purpose = new_bare_i ? GuestFinal : GuestTable;
        begin_ppn = start_gppn;
        begin_offset = start_offset;
        xlate_d.s1_bare = new_bare_i;
        if (!gppn_fits(start_gppn, start_req_i.req.stage2.mode)) begin
          fault_d = FaultGuest;
          implicit_d = !new_bare_i;
          fault_shared_d = 1'b1;
          state_d = StateAnswer;
        end else if (start_bypass_i || !ctrl_i.l2_enable) begin
          state_d = ctrl_i.pwc_enable && !start_bypass_i ? StatePwcLookup : StateRead;
        end else begin
          state_d = StateGuestLookup;
        end
      end else if (new_bare_i) begin
        xlate_d.ppn = PpnWidth'(start_req_i.req.vpn);
        xlate_d.s1_bare = 1'b1;
        xlate_d.s2_bare = 1'b1;
        state_d = StateAnswer;
      end else if (!new_canonical_i) begin
        fault_d = FaultPage;
        fault_shared_d = 1'b1;
        state_d = StateAnswer;
      end else if (start_bypass_i) begin
        after_d = AfterAnswer;
        state_d = StateRead;
      end else begin
        state_d = StatePwcLookup;
      end
    end
  end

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
      fault_shared_q <= 1'b0;
      leaf_valid_q <= 1'b0;
      requeue_q <= 1'b0;
    end else begin
      state_q <= state_d;
      after_q <= after_d;
      root_only_q <= root_only_d;
      two_stage_q <= two_stage_d;
      stage_q <= stage_d;
      exclusive_q <= exclusive_d;
      leaf_q <= leaf_d;
      fault_q <= fault_d;
      fault_shared_q <= fault_shared_d;
      leaf_valid_q <= leaf_valid_d;
      requeue_q <= requeue_d;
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

  // Drive the walk state
  assign state_o = state_q;
  assign req_o = req_q;
  assign stage_o = stage_q;
  assign exclusive_o = exclusive_q;
  assign level_o = level_q;
  assign host_table_o = host_table_q;
  assign global_o = global_q;
  assign pte_o = pte_q;
  assign implicit_o = implicit_q;
  assign xlate_o = xlate_q;

  // Drive the step events
  assign restart_o = restart;
  assign requeue_o = requeue_q;

  // The walk answers next without looking at its mark again
  assign answering_o = (state_d == StateAnswer) || (state_d == StateIdle);
  assign guest_begin_o = guest_begin;
  assign begin_purpose_o = begin_purpose;
  assign begin_ppn_o = begin_ppn;
  assign begin_offset_o = begin_offset;
  assign guest_launch_o = guest_launch;
  assign stage2_o = stage2;
  assign vs_bare_o = vs_bare;
  assign write_done_o = write_done;
  assign read_done_o = read_done;
  assign answer_now_o = answer_now;

  // Assertions
  StartOnlyWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !start_i || (state_q == StateIdle)
    || (((state_q == StateAnswer) || answer_now) && finish_grant_i));

  StartWithoutExclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !exclusive_q);

  AnswerNowWaitsInAnswer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !answer_now || finish_grant_i || (state_d == StateAnswer));

  MemResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mem_rsp_here || (state_q inside {StateReadWait, StateWriteWait}));

  PwcResponseExpected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pwc_rsp_valid_i || (state_q == StatePwcWait));

  PwcAnswersSecondCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StatePwcWait) |-> (pwc_rsp_valid_i == $past(
      state_q == StatePwcWait
  )));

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

  SharedAndLeafOnlyWithFault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fault_shared_q || leaf_valid_q) || (fault_q != FaultNone));

  ReserveNeverRestarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(Reserve && restart));

  RequeueOnlyOnReserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !requeue_q || (Reserve && nofill_i));

  RequeueOnlyAnswers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !requeue_q || (state_q inside {StateAnswer, StateIdle}));

  GuestStageOnlyInNestedWalks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StateIdle) || (stage_q != PwcStageG) || two_stage_q);

endmodule
