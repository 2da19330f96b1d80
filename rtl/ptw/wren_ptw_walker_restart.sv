// Walker start and restart bookkeeping

module wren_ptw_walker_restart
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    parameter bit Reserve = 1'b0,
    parameter type walk_req_t = wren_walk_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk context
    input wren_walk_state_e state_i,
    input logic             start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the modes, the address and the IDs
    input walk_req_t        start_req_i,
    input walk_req_t        req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             restart_i,

    // New walk decode
    output logic new_two_stage_o,
    output logic new_bare_o,
    output logic new_canonical_o,
    output logic start_bypass_o,
    output logic restart_bypass_o,

    // Cleaning and starvation
    input  logic                          mark_valid_i,
    input  wren_inv_op_t                  mark_i,
    input  logic         [EpochWidth-1:0] mark_epoch_i,
    input  logic                          window_i,
    input  wren_inv_op_t                  window_op_i,
    input  logic         [EpochWidth-1:0] epoch_i,
    /* verilator lint_off UNUSEDSIGNAL */  // other controls belong to other units
    input  wren_ctrl_t                    ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [EpochWidth-1:0] walk_epoch_o,
    output logic                          nofill_o,
    output logic                          epoch_wait_o,
    output logic                          mark_hit_o,
    output logic                          hold_o
);

  localparam int unsigned UpperWidth = VpnWidth - Sv39SignBit;

  logic busy;
  logic load;
  logic guest;
  logic [VmidWidth-1:0] vmid;
  logic [UpperWidth-1:0] new_upper;
  logic new_canonical;
  logic mark_match;
  logic mark_hit;
  logic [EpochWidth-1:0] epoch_q;
  logic [EpochWidth-1:0] epoch_d;
  logic nofill_q;
  logic nofill_d;
  logic [EpochWidth-1:0] mark_epoch_q;
  logic [EpochWidth-1:0] mark_epoch_d;
  logic [RetryWidth-1:0] restarts_q;
  logic [RetryWidth-1:0] restarts_d;
  logic [RetryWidth-1:0] restarts_next;

  // Decode the walk context
  assign busy = state_i != StateIdle;
  assign load = start_i;
  assign guest = req_i.req.needs.virt;
  assign vmid = guest ? req_i.req.stage2.vmid : '0;

  // Decode a new walk
  assign new_two_stage_o = start_req_i.req.needs.virt && (start_req_i.req.stage2.mode != ModeBare);
  assign new_bare_o = start_req_i.req.stage1.mode == ModeBare;
  assign new_upper = start_req_i.req.vpn[VpnWidth-1:Sv39SignBit];
  always_comb begin
    unique case (start_req_i.req.stage1.mode)
      ModeSv48:
      new_canonical = (new_upper[UpperWidth-1:Sv48SignBit-Sv39SignBit] == '0)
                             || (new_upper[UpperWidth-1:Sv48SignBit-Sv39SignBit] == '1);
      ModeSv39: new_canonical = (new_upper == '0) || (new_upper == '1);
      default: new_canonical = 1'b1;
    endcase
  end

  assign new_canonical_o = new_canonical;

  // Match cleaning against the walk context
  // A walk that ends as the next one starts is no longer matched, as an idle walker is not.
  assign mark_match = mark_valid_i && busy && mark_hits(
      mark_i, guest, 1'b0, req_i.req.stage1.asid, vmid
  );
  assign mark_hit = mark_match && !start_i;

  // Bypass the caches in walks that an open cleaning could have invalidated entries for
  assign start_bypass_o = !ctrl_i.pwc_enable || (window_i && mark_hits(
      window_op_i,
      start_req_i.req.needs.virt,
      1'b0,
      start_req_i.req.stage1.asid,
      start_req_i.req.stage2.vmid
  )) || (mark_valid_i && mark_hits(
      mark_i,
      start_req_i.req.needs.virt,
      1'b0,
      start_req_i.req.stage1.asid,
      start_req_i.req.stage2.vmid
  ));

  assign restart_bypass_o = !ctrl_i.pwc_enable || (window_i && mark_hits(
      window_op_i, guest, 1'b0, req_i.req.stage1.asid, vmid
  )) || (mark_valid_i && mark_hits(
      mark_i, guest, 1'b0, req_i.req.stage1.asid, vmid
  ));

  // Mark the walk and keep the newest marking epoch
  assign mark_epoch_d = mark_hit ? mark_epoch_i : mark_epoch_q;
  assign nofill_d = !(load || restart_i) && (nofill_q || mark_hit);

  // Take the tile epoch at every start and restart
  assign epoch_d = (load || restart_i) ? epoch_i : epoch_q;
  assign restarts_next = (restarts_q == '1) ? restarts_q : restarts_q + 1'b1;
  assign restarts_d = load ? '0 : restart_i ? restarts_next : restarts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nofill_q <= 1'b0;
      mark_epoch_q <= '0;
      restarts_q <= '0;
    end else begin
      nofill_q <= nofill_d;
      mark_epoch_q <= mark_epoch_d;
      restarts_q <= restarts_d;
    end
  end

  always_ff @(posedge clk_i) begin
    epoch_q <= epoch_d;
  end

  // Hold restarts until the tile epoch reaches the marking epoch
  // Only a walk that goes on reads the wait, so it leaves the start out, which arrives late
  // through the answer arbiter. Both epochs are compared before the mark selects one.
  assign epoch_wait_o = mark_match ? epoch_newer(
      mark_epoch_i, epoch_i
  ) : epoch_newer(
      mark_epoch_q, epoch_i
  );
  assign walk_epoch_o = epoch_q;
  assign nofill_o = nofill_q;
  assign mark_hit_o = mark_hit;
  assign hold_o = !Reserve && busy && (restarts_q >= ctrl_i.walk_restart_limit);

  // Assertions
  RestartOnlyWhenBusy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restart_i || busy);

  RestartCountSaturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restart_i || (restarts_d >= restarts_q));

endmodule
