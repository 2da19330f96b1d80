// Walk cache entry

// Each entry stays its own block in synthesis, because the mapper's choice
// computation does not finish on a flat array of 64 entries and their compares.
(* keep_hierarchy *)
module wren_pwc_entry
  import wren_pkg::*;
#(
    parameter wren_pwc_stage_e Stage = PwcStageS,
    parameter type entry_t = wren_pwc_entry_t,
    parameter type req_t = wren_pwc_req_t,
    parameter type inv_t = wren_inv_op_t
) (
    input  logic   clk_i,
    /* verilator lint_off SYNCASYNCNET */  // only disables assertions
    input  logic   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic   valid_i,
    input  logic   write_i,
    input  entry_t write_entry_i,
    input  logic   write_parity_i,
    input  logic   flip_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker and stage are used by wren_pwc
    input  req_t   lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   inv_valid_i,
    input  logic   inv_all_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the full flag arrives as inv_all_i
    input  inv_t   inv_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // a duplicate is found by tag, not table
    input  entry_t fill_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output entry_t entry_o,
    output logic   bad_o,
    output logic   lookup_match_o,
    output logic   inv_match_o,
    output logic   fill_same_o
);

  entry_t entry_q;
  logic   parity_q;
  logic   computed;

  // Hold the entry and its parity bit
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      entry_q  <= write_entry_i;
      parity_q <= write_parity_i;
    end else if (flip_i) begin
      entry_q.ppn[0] <= !entry_q.ppn[0];
    end
  end

  assign entry_o = entry_q;

  // Check parity beside the match line
  wren_parity #(
      .Width($bits(entry_t))
  ) u_parity (
      .data_i  (entry_q),
      .parity_o(computed)
  );

  assign bad_o = computed != parity_q;

  // Match the lookup
  always_comb begin
    lookup_match_o = valid_i
        && entry_q.mode == lookup_i.mode
        && entry_q.guest == lookup_i.guest
        && entry_q.root == lookup_i.root
        && ((entry_q.vpn ^ lookup_i.vpn) & pwc_tag_mask(entry_q.level)) == '0;
    if (Stage == PwcStageS) begin
      lookup_match_o = lookup_match_o
          && (entry_q.global_map || entry_q.asid == lookup_i.asid)
          && (!lookup_i.guest || entry_q.vmid == lookup_i.vmid);
    end else begin
      lookup_match_o = lookup_match_o && entry_q.vmid == lookup_i.vmid;
    end
  end

  // Match the invalidation
  always_comb begin
    logic addr_ok;
    logic asid_ok;
    logic vmid_ok;
    addr_ok = !inv_i.use_addr || ((entry_q.vpn ^ inv_i.vpn) & pwc_tag_mask(entry_q.level)) == '0;
    asid_ok = !inv_i.use_id || (!entry_q.global_map && entry_q.asid == inv_i.asid);
    vmid_ok = entry_q.vmid == inv_i.vmid;
    inv_match_o = 1'b0;
    if (inv_all_i) begin
      inv_match_o = 1'b1;
    end else if (inv_valid_i) begin
      unique case (inv_i.kind)
        FenceSfenceVma: begin
          inv_match_o = Stage == PwcStageS && !entry_q.guest && addr_ok && asid_ok;
        end
        FenceHfenceVvma: begin
          inv_match_o = Stage == PwcStageS && entry_q.guest && vmid_ok && addr_ok && asid_ok;
        end
        FenceHfenceGvma: begin
          // Guest VS-stage entries hold guest physical addresses, so they go too
          inv_match_o = (Stage == PwcStageG || entry_q.guest) && (!inv_i.use_id || vmid_ok);
        end
        default: begin
          inv_match_o = 1'b0;
        end
      endcase
    end
  end

  // Compare the whole tag with the fill
  assign fill_same_o = valid_i && entry_q.mode == fill_entry_i.mode
      && entry_q.guest == fill_entry_i.guest
      && entry_q.global_map == fill_entry_i.global_map
      && entry_q.level == fill_entry_i.level
      && entry_q.vpn == fill_entry_i.vpn
      && entry_q.asid == fill_entry_i.asid
      && entry_q.vmid == fill_entry_i.vmid
      && entry_q.root == fill_entry_i.root;

  // Assertions
  // verilog_format: off
  OneWriteKind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && flip_i));
  // verilog_format: on

endmodule
