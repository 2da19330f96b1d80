// Walker with decoded translation modes

module wren_mutant_walker_env
  import wren_pkg::*;
  import wren_ptw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch, with the CSR mode fields of both stages
    input  logic                  start_i,
    input  wren_walk_req_t        start_req_i,
    input  logic           [ 3:0] stage1_mode_field_i,
    input  logic           [ 3:0] stage2_mode_field_i,
    output logic                  busy_o,

    // Shared walk cache port
    output logic            pwc_req_valid_o,
    output wren_pwc_req_t   pwc_req_o,
    input  logic            pwc_grant_i,
    input  logic            pwc_rsp_valid_i,
    input  wren_pwc_rsp_t   pwc_rsp_i,
    output logic            pwc_fill_valid_o,
    output wren_pwc_fill_t  pwc_fill_o,

    // Shared G-stage lookup port
    output logic              glookup_valid_o,
    output wren_glookup_req_t glookup_o,
    input  logic              glookup_grant_i,
    input  logic              glookup_rsp_valid_i,
    input  wren_glookup_rsp_t glookup_rsp_i,

    // Shared PTE check
    output logic            check_valid_o,
    output wren_check_req_t check_o,
    input  logic            check_grant_i,
    input  logic            check_rsp_valid_i,
    input  wren_check_rsp_t check_rsp_i,

    // Shared memory port
    output logic          mem_req_valid_o,
    output wren_mem_req_t mem_req_o,
    input  logic          mem_grant_i,
    input  logic          mem_rsp_valid_i,
    input  wren_mem_rsp_t mem_rsp_i,

    // L2 fill and walk answer
    output logic           finish_valid_o,
    output logic           finish_fill_o,
    output logic           finish_answer_o,
    output wren_walk_rsp_t finish_rsp_o,
    output wren_l2_fill_t  finish_fill_data_o,
    input  logic           finish_grant_i,

    // Cleaning and starvation
    input  logic                          mark_valid_i,
    input  wren_inv_op_t                  mark_i,
    input  logic         [EpochWidth-1:0] mark_epoch_i,
    input  logic                          window_i,
    input  wren_inv_op_t                  window_op_i,
    output logic                          hold_o,

    input logic       [EpochWidth-1:0] epoch_i,
    input wren_ctrl_t                  ctrl_i
);

  wren_walk_req_t decoded_req;

  // Decode the modes as the L1 does
  always_comb begin
    decoded_req = start_req_i;
    decoded_req.req.stage1.mode = mode_of(stage1_mode_field_i);
    decoded_req.req.stage2.mode = mode_of(stage2_mode_field_i);
  end

  wren_ptw_walker u_walker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .start_req_i        (decoded_req),
      .busy_o             (busy_o),
      .pwc_req_valid_o    (pwc_req_valid_o),
      .pwc_req_o          (pwc_req_o),
      .pwc_grant_i        (pwc_grant_i),
      .pwc_rsp_valid_i    (pwc_rsp_valid_i),
      .pwc_rsp_i          (pwc_rsp_i),
      .pwc_fill_valid_o   (pwc_fill_valid_o),
      .pwc_fill_o         (pwc_fill_o),
      .glookup_valid_o    (glookup_valid_o),
      .glookup_o          (glookup_o),
      .glookup_grant_i    (glookup_grant_i),
      .glookup_rsp_valid_i(glookup_rsp_valid_i),
      .glookup_rsp_i      (glookup_rsp_i),
      .check_valid_o      (check_valid_o),
      .check_o            (check_o),
      .check_grant_i      (check_grant_i),
      .check_rsp_valid_i  (check_rsp_valid_i),
      .check_rsp_i        (check_rsp_i),
      .mem_req_valid_o    (mem_req_valid_o),
      .mem_req_o          (mem_req_o),
      .mem_grant_i        (mem_grant_i),
      .mem_rsp_valid_i    (mem_rsp_valid_i),
      .mem_rsp_i          (mem_rsp_i),
      .finish_valid_o     (finish_valid_o),
      .finish_fill_o      (finish_fill_o),
      .finish_answer_o    (finish_answer_o),
      .finish_rsp_o       (finish_rsp_o),
      .finish_fill_data_o (finish_fill_data_o),
      .finish_grant_i     (finish_grant_i),
      .mark_valid_i       (mark_valid_i),
      .mark_i             (mark_i),
      .mark_epoch_i       (mark_epoch_i),
      .window_i           (window_i),
      .window_op_i        (window_op_i),
      .hold_o             (hold_o),
      .epoch_i            (epoch_i),
      .ctrl_i             (ctrl_i)
  );

endmodule
