// L1 TLB request decode

module wren_l1_decode
  import wren_pkg::*;
  import wren_l1_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // sizes are not needed to decode a request
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type lookup_req_t = wren_lookup_req_t
) (
    input  lookup_req_t                  req_i,
    output wren_l1_miss_t                miss_o,
    output wren_l1_key_t                 key_o,
    output logic                         bare_o,
    output logic          [PpnWidth-1:0] bare_ppn_o,
    output wren_fault_e                  fault_o,
    output logic          [GpaWidth-1:0] gpa_o
);

  // Address widths of the RISC-V privileged specification
  localparam int unsigned Sv39Bits = 39;
  localparam int unsigned Sv48Bits = 48;
  localparam int unsigned Sv39x4Bits = 41;
  localparam int unsigned Sv48x4Bits = 50;

  logic [VaWidth-1:0] vaddr;
  logic machine;
  logic virt;
  wren_stage1_t stage1;
  wren_stage2_t stage2;
  logic sv39_ok;
  logic sv48_ok;
  logic sv39x4_ok;
  logic sv48x4_ok;

  assign vaddr = req_i.vaddr;
  assign machine = req_i.priv == PrivM;
  assign virt = req_i.virt && !machine;

  // Pick the stages in use
  always_comb begin
    stage1 = '0;
    stage2 = '0;
    stage1.mode = ModeBare;
    stage2.mode = ModeBare;
    if (virt) begin
      stage1.mode = mode_of(req_i.ctx.vsatp_mode);
      stage1.asid = req_i.ctx.vsatp_asid;
      stage1.root = req_i.ctx.vsatp_ppn;
      stage2.mode = mode_of(req_i.ctx.hgatp_mode);
      stage2.vmid = req_i.ctx.hgatp_vmid;
      stage2.root = req_i.ctx.hgatp_ppn;
    end else if (!machine) begin
      stage1.mode = mode_of(req_i.ctx.satp_mode);
      stage1.asid = req_i.ctx.satp_asid;
      stage1.root = req_i.ctx.satp_ppn;
    end
  end

  // Check address widths
  assign sv39_ok   = (&vaddr[VaWidth-1:Sv39Bits-1]) || !(|vaddr[VaWidth-1:Sv39Bits-1]);
  assign sv48_ok   = (&vaddr[VaWidth-1:Sv48Bits-1]) || !(|vaddr[VaWidth-1:Sv48Bits-1]);
  assign sv39x4_ok = !(|vaddr[VaWidth-1:Sv39x4Bits]);
  assign sv48x4_ok = !(|vaddr[VaWidth-1:Sv48x4Bits]);

  // Fault an address outside the first stage in use
  always_comb begin
    fault_o = FaultNone;
    unique case (stage1.mode)
      ModeSv39: begin
        if (!sv39_ok) fault_o = FaultPage;
      end
      ModeSv48: begin
        if (!sv48_ok) fault_o = FaultPage;
      end
      default: begin
        if (virt && (stage2.mode == ModeSv39) && !sv39x4_ok) fault_o = FaultGuest;
        if (virt && (stage2.mode == ModeSv48) && !sv48x4_ok) fault_o = FaultGuest;
        if ((stage2.mode == ModeBare) && (|vaddr[VaWidth-1:PaWidth])) fault_o = FaultAccess;
      end
    endcase
  end

  assign gpa_o = (fault_o == FaultGuest) ? vaddr[GpaWidth-1:0] : '0;

  // Answer bare stages at once
  assign bare_o = (stage1.mode == ModeBare) && (stage2.mode == ModeBare);
  assign bare_ppn_o = vaddr[PageOffsetWidth+:PpnWidth];

  // Collect what the miss path needs
  always_comb begin
    miss_o.tag = req_i.tag;
    miss_o.vpn = vaddr[PageOffsetWidth+:VpnWidth];
    miss_o.offset = vaddr[PageOffsetWidth-1:0];
    miss_o.needs.access = req_i.access;
    miss_o.needs.priv = req_i.priv;
    miss_o.needs.virt = virt;
    miss_o.needs.sum = req_i.ctx.sum;
    miss_o.needs.mxr = req_i.ctx.mxr;
    miss_o.needs.vs_sum = req_i.ctx.vs_sum;
    miss_o.needs.vs_mxr = req_i.ctx.vs_mxr;
    miss_o.enables.adue = req_i.ctx.adue;
    miss_o.enables.vs_adue = req_i.ctx.vs_adue;
    miss_o.enables.pbmte = req_i.ctx.pbmte;
    miss_o.enables.vs_pbmte = req_i.ctx.vs_pbmte;
    miss_o.stage1 = stage1;
    miss_o.stage2 = stage2;
  end

  assign key_o = key_of(miss_o);

  // Assertions
  always_comb begin
    BareFaultsOnlyOutsidePa :
    assert (!bare_o || (fault_o == FaultNone) || (fault_o == FaultAccess));
  end

endmodule
