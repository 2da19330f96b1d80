// Page-table walker context

module wren_ptw_walker
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // sizes come from the types
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Index = 0,
    parameter bit Reserve = 1'b0,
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
    output logic                          mark_restart_o,

    input logic       [EpochWidth-1:0] epoch_i,
    /* verilator lint_off UNUSEDSIGNAL */  // other controls belong to other units
    input wren_ctrl_t                  ctrl_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned OffsetWidth = LevelIndexWidth + PteBytesLog;

  // Walk state
  wren_walk_state_e state_q;
  walk_req_t req_q;
  wren_pwc_stage_e stage_q;
  logic exclusive_q;
  logic [LevelWidth-1:0] level_q;
  logic [PpnWidth-1:0] host_table_q;
  logic global_q;
  logic [PteWidth-1:0] pte_q;
  logic implicit_q;
  wren_xlate_t xlate_q;

  // Start and restart bookkeeping
  logic [EpochWidth-1:0] epoch_q;
  logic nofill_q;
  logic new_two_stage;
  logic new_bare;
  logic new_canonical;
  logic start_bypass;
  logic restart_bypass;
  logic epoch_wait;
  logic restart;
  logic requeue;
  logic answering;
  logic mark_hit;
  logic counted_q;

  // G-stage translation
  logic guest_begin;
  wren_guest_purpose_e begin_purpose;
  logic [PpnWidth-1:0] begin_ppn;
  logic [OffsetWidth-1:0] begin_offset;
  logic guest_launch;
  wren_stage2_t stage2;
  logic vs_bare;
  logic write_done;
  logic read_done;
  logic answer_now;
  wren_fault_e answer_fault;
  logic answer_fault_shared;
  wren_xlate_t answer_xlate;
  logic answer_leaf;
  logic answer_leaf_valid;
  logic [PteWidth-1:0] check_pte;
  logic lookup_ok;
  wren_needs_t guest_needs;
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

  // Step sequence
  wren_ptw_walker_control #(
      .Index      (Index),
      .Reserve    (Reserve),
      .walk_req_t (walk_req_t),
      .pwc_rsp_t  (pwc_rsp_t),
      .mem_rsp_t  (mem_rsp_t),
      .check_rsp_t(check_rsp_t)
  ) u_control (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .start_req_i        (start_req_i),
      .pwc_grant_i        (pwc_grant_i),
      .pwc_rsp_valid_i    (pwc_rsp_valid_i),
      .pwc_rsp_i          (pwc_rsp_i),
      .glookup_grant_i    (glookup_grant_i),
      .glookup_rsp_valid_i(glookup_rsp_valid_i),
      .check_grant_i      (check_grant_i),
      .check_rsp_valid_i  (check_rsp_valid_i),
      .check_rsp_i        (check_rsp_i),
      .mem_grant_i        (mem_grant_i),
      .mem_rsp_valid_i    (mem_rsp_valid_i),
      .mem_rsp_i          (mem_rsp_i),
      .finish_grant_i     (finish_grant_i),
      .ctrl_i             (ctrl_i),
      .new_two_stage_i    (new_two_stage),
      .new_bare_i         (new_bare),
      .new_canonical_i    (new_canonical),
      .start_bypass_i     (start_bypass),
      .restart_bypass_i   (restart_bypass),
      .epoch_wait_i       (epoch_wait),
      .nofill_i           (nofill_q),
      .restart_o          (restart),
      .requeue_o          (requeue),
      .answering_o        (answering),
      .lookup_ok_i        (lookup_ok),
      .purpose_i          (purpose_q),
      .guest_ppn_i        (guest_ppn_q),
      .guest_host_ppn_i   (guest_host_ppn),
      .guest_final_i      (guest_final),
      .guest_begin_o      (guest_begin),
      .begin_purpose_o    (begin_purpose),
      .begin_ppn_o        (begin_ppn),
      .begin_offset_o     (begin_offset),
      .guest_launch_o     (guest_launch),
      .stage2_o           (stage2),
      .vs_bare_o          (vs_bare),
      .write_done_o       (write_done),
      .read_done_o        (read_done),
      .answer_now_o       (answer_now),
      .answer_xlate_o     (answer_xlate),
      .state_o            (state_q),
      .req_o              (req_q),
      .stage_o            (stage_q),
      .exclusive_o        (exclusive_q),
      .level_o            (level_q),
      .host_table_o       (host_table_q),
      .global_o           (global_q),
      .pte_o              (pte_q),
      .implicit_o         (implicit_q),
      .xlate_o            (xlate_q),
      .fault_o            (answer_fault),
      .leaf_o             (answer_leaf),
      .fault_shared_o     (answer_fault_shared),
      .leaf_valid_o       (answer_leaf_valid)
  );

  assign busy_o = state_q != StateIdle;

  // Offer requests, fills and the answer
  assign pwc_req_valid_o = state_q == StatePwcLookup;
  assign glookup_valid_o = state_q == StateGuestLookup;
  assign check_valid_o = (state_q == StateCheck) || read_done;
  assign check_pte = read_done ? mem_rsp_i.rdata : pte_q;
  assign mem_req_valid_o = state_q inside {StateRead, StateWrite, StateRelease};
  // A marked G-stage leaf restarts the walk instead of filling
  assign finish_valid_o = (state_q == StateAnswer) || answer_now
                       || ((state_q == StateGuestFill) && !nofill_q);
  assign finish_answer_o = (state_q == StateAnswer) || answer_now;
  assign pwc_fill_valid_o = check_rsp_valid_i && (state_q == StateCheckWait) && !nofill_q
                         && (check_rsp_i.outcome == CheckNext) && ctrl_i.pwc_enable;
  assign finish_fill_o = ((state_q == StateGuestFill)
                        || (answer_leaf && (answer_fault == FaultNone))) && !nofill_q;

  // Start, restart and cleaning bookkeeping
  wren_ptw_walker_restart #(
      .Reserve   (Reserve),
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
      .mark_hit_o      (mark_hit),
      .hold_o          (hold_o)
  );

  // Count a mark for the hold only when it will restart the walk
  assign mark_restart_o = mark_hit && !answering && !Reserve;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
    end else if (start_i || restart) begin
      counted_q <= 1'b0;
    end else if (mark_restart_o) begin
      counted_q <= 1'b1;
    end
  end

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
      .requeue_i         (requeue),
      .stage_i           (stage_q),
      .exclusive_i       (exclusive_q),
      .write_i           (state_q == StateWrite),
      .release_i         (state_q == StateRelease),
      .guest_fill_i      (state_q == StateGuestFill),
      .level_i           (level_q),
      .host_table_i      (host_table_q),
      .global_i          (global_q),
      .pte_i             (pte_q),
      .check_pte_i       (check_pte),
      .purpose_i         (purpose_q),
      .guest_ppn_i       (guest_ppn_q),
      .guest_offset_i    (guest_offset_q),
      .guest_level_i     (guest_level_q),
      .guest_table_i     (guest_table_q),
      .guest_base_i      (guest_base_q),
      .guest_size_i      (guest_size_q),
      .guest_perm_i      (guest_perm_q),
      .guest_pbmt_i      (guest_pbmt_q),
      .fault_i           (answer_fault),
      .fault_shared_i    (answer_fault_shared),
      .leaf_valid_i      (answer_leaf_valid),
      .implicit_i        (implicit_q),
      .xlate_i           (answer_xlate),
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
  GrantOnlyWhenAsked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!mem_grant_i || mem_req_valid_o) && (!pwc_grant_i || pwc_req_valid_o)
    && (!check_grant_i || check_valid_o) && (!finish_grant_i || finish_valid_o)
    && (!glookup_grant_i || glookup_valid_o));

  MarkedWalkRestarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counted_q |-> !finish_answer_o);

  CountedMarkNotAnswering :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_restart_o |-> !finish_answer_o);

endmodule
