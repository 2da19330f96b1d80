// PTE check datapath

module wren_ptw_check
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // no sizes in the check
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type check_req_t = wren_check_req_t,
    parameter type check_rsp_t = wren_check_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       req_valid_i,
    input  check_req_t req_i,
    output logic       rsp_valid_o,
    output check_rsp_t rsp_o
);

  logic req_valid_q;
  check_req_t req_q;
  logic rsp_valid_q;
  check_rsp_t rsp_q;
  check_rsp_t rsp_d;

  logic [PteWidth-1:0] pte;
  logic [PpnWidth-1:0] ppn;
  logic [1:0] pbmt;
  logic napot;
  logic leaf;
  logic store;
  logic encoding_bad;
  logic nonleaf_bad;
  logic napot_bad;
  logic misaligned;
  logic perm_bad;
  logic needs_update;
  logic leaf_bad;
  wren_size_e level_size;
  wren_perm_t perm;
  wren_xlate_t probe;
  /* verilator lint_off UNUSEDSIGNAL */  // D is handled as an update
  wren_check_t allowed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the granted request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      req_q <= req_i;
    end
  end

  // Split the PTE
  assign pte = req_q.pte;
  assign ppn = pte[PtePpnLsb+:PpnWidth];
  assign pbmt = pte[PtePbmtLsb+:2];
  assign napot = pte[PteNapotBit];
  assign leaf = pte[PteReadBit] || pte[PteExecBit];
  assign store = req_q.needs.access == AccStore;

  assign perm.r = pte[PteReadBit];
  assign perm.w = pte[PteWriteBit];
  assign perm.x = pte[PteExecBit];
  assign perm.u = pte[PteUserBit];
  assign perm.d = pte[PteDirtyBit];

  // Find encodings that fault at any level
  assign encoding_bad = !pte[PteValidBit]
                     || (!pte[PteReadBit] && pte[PteWriteBit])
                     || (pte[PteReservedLsb+:PteReservedWidth] != '0)
                     || (pbmt == PbmtReserved)
                     || ((pbmt != '0) && !req_q.pbmte);

  // Find non-leaf faults
  assign nonleaf_bad = napot || (pbmt != '0) || pte[PteDirtyBit] || pte[PteAccessedBit]
                    || pte[PteUserBit] || (req_q.level == '0);

  // Find NAPOT and superpage alignment faults
  assign napot_bad = napot && ((req_q.level != '0) || (ppn[NapotBits-1:0] != NapotLowPpn));
  always_comb begin
    unique case (req_q.level)
      2'd0: level_size = Size4K;
      2'd1: level_size = Size2M;
      2'd2: level_size = Size1G;
      default: level_size = Size512G;
    endcase
  end

  assign misaligned = (ppn & PpnWidth'(size_mask(level_size))) != '0;

  // Check the access against the leaf
  always_comb begin
    probe = '0;
    if (req_q.stage == PwcStageG) begin
      probe.s1_bare = 1'b1;
      probe.s2 = perm;
    end else begin
      probe.s2_bare = 1'b1;
      probe.s1 = perm;
    end
  end

  assign allowed = perm_check(probe, req_q.needs);
  assign perm_bad = !(allowed.s1_ok && allowed.s2_ok);
  assign needs_update = !pte[PteAccessedBit] || (store && !pte[PteDirtyBit]);
  assign leaf_bad = napot_bad || misaligned || (!pte[PteAccessedBit] && !req_q.adue);

  // Build the result
  always_comb begin
    rsp_d = '0;
    rsp_d.walker = req_q.walker;
    rsp_d.ppn = ppn;
    rsp_d.global_map = pte[PteGlobalBit];
    rsp_d.pbmt = pbmt;
    rsp_d.perm = perm;
    rsp_d.update_pte = pte;
    rsp_d.update_pte[PteAccessedBit] = 1'b1;
    rsp_d.update_pte[PteDirtyBit] = pte[PteDirtyBit] || store;

    rsp_d.size = napot ? Size64K : level_size;

    // Mark faults that every access meets, and leaves that hold for some access. A leaf with
    // A clear is never given out, because the access that would use it must set A first.
    rsp_d.fault_shared = encoding_bad || (leaf ? leaf_bad : nonleaf_bad);
    rsp_d.leaf_valid = leaf && !encoding_bad && !napot_bad && !misaligned && pte[PteAccessedBit];

    if (encoding_bad) begin
      rsp_d.outcome = CheckFault;
    end else if (!leaf) begin
      rsp_d.outcome = nonleaf_bad ? CheckFault : CheckNext;
    end else if (napot_bad || misaligned || perm_bad) begin
      rsp_d.outcome = CheckFault;
    end else if (needs_update) begin
      rsp_d.outcome = req_q.adue ? CheckUpdate : CheckFault;
    end else begin
      rsp_d.outcome = CheckLeaf;
    end

    // Clear the NAPOT bits to give the page base
    if (napot) begin
      rsp_d.ppn[NapotBits-1:0] = '0;
    end
  end

  // Register the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Assertions
  ResultFollowsRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(req_valid_i, 2) || rsp_valid_o);

  ResultWalkerKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      req_valid_i, 2
  ) || (rsp_o.walker == $past(
      req_i.walker, 2
  )));

  SharedOnlyForFault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rsp_valid_o && rsp_o.fault_shared) || (rsp_o.outcome == CheckFault));

  LeafNeverShared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rsp_valid_o && rsp_o.leaf_valid && rsp_o.fault_shared));

  SizeFromLevel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rsp_valid_o || (rsp_o.outcome inside {CheckFault, CheckNext})
    || ((rsp_o.ppn & PpnWidth'(size_mask(
      rsp_o.size
  ))) == '0));

endmodule
