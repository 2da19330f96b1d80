// L2 slice way

module wren_l2s_way
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type needs_t = wren_needs_t,
    parameter type inv_op_t = wren_inv_op_t,
    localparam int unsigned SetBits = $clog2(Cfg.l2_sets),
    localparam int unsigned CodeWidth = L2WordWidth + secded_checks(L2WordWidth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Array port, driven in the arbitration cycle
    input logic                 ram_enable_i,
    input logic                 ram_write_i,
    input logic [  SetBits-1:0] ram_addr_i,
    input logic [CodeWidth-1:0] ram_wdata_i,

    // Read capture, in the read cycle
    input logic capture_i,

    // Compare operands, in the check cycle
    input logic        [ VpnWidth-1:0] key_vpn_i,
    input logic        [AsidWidth-1:0] key_asid_i,
    input logic        [VmidWidth-1:0] key_vmid_i,
    input logic                        key_guest_i,
    input wren_entry_e                 key_kind_i,
    input logic                        key_s1_bare_i,
    input logic                        key_s2_bare_i,
    input logic                        global_i,
    input needs_t                      needs_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a full fence never reaches the compare
    input inv_op_t                     clean_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Check results, registered at the end of the check cycle
    output logic                          match_o,
    output logic                          clean_match_o,
    output logic                          single_o,
    output logic                          double_o,
    output wren_check_t                   check_o,
    output wren_l2_word_t                 word_o,
    output logic          [CodeWidth-1:0] wb_code_o
);

  logic [CodeWidth-1:0] rdata;
  logic [CodeWidth-1:0] code_q;
  wren_l2_word_t raw;
  wren_l2_word_t corrected;
  logic single;
  logic double;
  logic vpn_match;
  logic asid_match;
  logic mode_match;
  logic match;
  logic fence_addr_match;
  logic fence_asid_match;
  logic clean_match;
  wren_check_t check;
  logic [L2WordWidth-1:0] corrected_bits;

  // Store the way
  wren_ram_sp #(
      .Words(Cfg.l2_sets),
      .Width(CodeWidth)
  ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(ram_enable_i),
      .write_i (ram_write_i),
      .addr_i  (ram_addr_i),
      .wdata_i (ram_wdata_i),
      .rdata_o (rdata)
  );

  // Capture the read word
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      code_q <= rdata;
    end
  end

  // Decode the codeword
  wren_secded_dec #(
      .DataWidth(L2WordWidth)
  ) u_dec (
      .code_i  (code_q),
      .data_o  (corrected_bits),
      .single_o(single),
      .double_o(double)
  );

  assign raw = wren_l2_word_t'(code_q[L2WordWidth-1:0]);
  assign corrected = wren_l2_word_t'(corrected_bits);

  // Compare the tag on raw data
  assign vpn_match = ((raw.vpn ^ key_vpn_i) & ~size_mask(raw.xlate.size)) == '0;
  assign asid_match = (raw.kind == EntryGStage) || global_i || (raw.asid == key_asid_i);
  assign mode_match = (raw.xlate.s1_bare == key_s1_bare_i) && (raw.xlate.s2_bare == key_s2_bare_i);
  assign match = vpn_match && asid_match && mode_match && (raw.vmid == key_vmid_i) &&
      (raw.guest == key_guest_i) && (raw.kind == key_kind_i);

  // Check the access beside the compare
  assign check = perm_check(raw.xlate, needs_i);

  // Match the fence operands at the VS-stage leaf size
  assign fence_addr_match = !clean_i.use_addr || (((raw.vpn ^ clean_i.vpn) & ~size_mask(
      raw.xlate.vs_size
  )) == '0);
  assign fence_asid_match = !clean_i.use_id || (!global_i && (raw.asid == clean_i.asid));

  always_comb begin
    unique case (clean_i.kind)
      FenceSfenceVma: begin
        clean_match = !raw.guest && fence_addr_match && fence_asid_match;
      end
      FenceHfenceVvma: begin
        clean_match = raw.guest && (raw.kind == EntryCombined) && (raw.vmid == clean_i.vmid) &&
            fence_addr_match && fence_asid_match;
      end
      default: begin
        clean_match = raw.guest && (!clean_i.use_id || (raw.vmid == clean_i.vmid));
      end
    endcase
  end

  // Register the results
  always_ff @(posedge clk_i) begin
    match_o <= match;
    clean_match_o <= clean_match;
    single_o <= single;
    double_o <= double;
    check_o <= check;
    word_o <= corrected;
  end

  // Encode the corrected word for write-back
  wren_secded_enc #(
      .DataWidth(L2WordWidth)
  ) u_enc (
      .data_i(word_o),
      .code_o(wb_code_o)
  );

  // Assertions
  // verilog_format: off
  WriteHasEnable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ram_write_i || ram_enable_i);

  NoCaptureAfterWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(ram_enable_i && ram_write_i) || !capture_i);
  // verilog_format: on

endmodule
