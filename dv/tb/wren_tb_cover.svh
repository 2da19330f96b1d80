// Test plan cover points of one tile

    // Pick one handshaked lookup and one response a cycle
    logic cover_req_valid;
    wren_lookup_req_t cover_req;
    logic cover_rsp_valid;
    wren_lookup_rsp_t cover_rsp;
    logic cover_traffic;

    always_comb begin
      cover_req_valid = 1'b1;
      cover_req = ilookup_req;
      if (dlookup_valid[0] && dlookup_ready[0]) begin
        cover_req = dlookup_req[0];
      end else if (dlookup_valid[1] && dlookup_ready[1]) begin
        cover_req = dlookup_req[1];
      end else if (!(ilookup_valid && ilookup_ready)) begin
        cover_req_valid = 1'b0;
      end

      cover_rsp_valid = 1'b1;
      cover_rsp = ilookup_rsp;
      if (dlookup_rsp_valid[0] && dlookup_rsp_ready[0]) begin
        cover_rsp = dlookup_rsp[0];
      end else if (dlookup_rsp_valid[1] && dlookup_rsp_ready[1]) begin
        cover_rsp = dlookup_rsp[1];
      end else if (!(ilookup_rsp_valid && ilookup_rsp_ready)) begin
        cover_rsp_valid = 1'b0;
      end

      cover_traffic = ilookup_valid || (dlookup_valid != '0) || fence_valid;
    end

    // Sort translations by scheme and stage
    covergroup cg_scheme @(posedge clk);
      cp_single: coverpoint cover_req.ctx.satp_mode iff (cover_req_valid && !cover_req.virt) {
        bins sv39 = {SatpModeSv39};
        bins sv48 = {SatpModeSv48};
      }
      cp_guest: coverpoint cover_req.ctx.vsatp_mode iff (cover_req_valid && cover_req.virt) {
        bins bare = {SatpModeBare};
        bins sv39 = {SatpModeSv39};
        bins sv48 = {SatpModeSv48};
      }
      cp_host: coverpoint cover_req.ctx.hgatp_mode iff (cover_req_valid && cover_req.virt) {
        bins sv39x4 = {SatpModeSv39};
        bins sv48x4 = {SatpModeSv48};
      }
      cp_access: coverpoint cover_req.access iff (cover_req_valid) {
        bins load = {AccLoad};
        bins store = {AccStore};
        bins exec = {AccExec};
        bins hlvx = {AccHlvx};
      }
      x_nested: cross cp_guest, cp_host;
    endgroup

    // Sort responses by page size and fault
    covergroup cg_response @(posedge clk);
      cp_size: coverpoint cover_rsp.size iff (cover_rsp_valid && (cover_rsp.fault == FaultNone)) {
        bins page_4k = {Size4K};
        bins napot_64k = {Size64K};
        bins mega_2m = {Size2M};
        bins giga_1g = {Size1G};
        bins tera_512g = {Size512G};
      }
      cp_fault: coverpoint cover_rsp.fault iff (cover_rsp_valid) {
        bins none = {FaultNone};
        bins page = {FaultPage};
        bins guest = {FaultGuest};
        bins access = {FaultAccess};
      }
    endgroup

    // Sort fences by kind and operands
    covergroup cg_fence @(posedge clk);
      cp_kind: coverpoint fence_req.kind iff (fence_valid && fence_ready) {
        bins sfence_vma = {FenceSfenceVma};
        bins hfence_vvma = {FenceHfenceVvma};
        bins hfence_gvma = {FenceHfenceGvma};
      }
      cp_addr: coverpoint fence_req.use_addr iff (fence_valid && fence_ready);
      cp_id: coverpoint fence_req.use_id iff (fence_valid && fence_ready);
      x_operands: cross cp_kind, cp_addr, cp_id;
      cp_status: coverpoint fence_rsp.status iff (fence_rsp_valid && fence_rsp_ready) {
        bins ok = {StatusOk};
        bins failed = {StatusFailed};
      }
    endgroup

    // Sort memory responses by result
    covergroup cg_memory @(posedge clk);
      cp_read: coverpoint axi_r.resp iff (axi_r_valid && axi_r_ready) {
        bins okay = {RespOkay};
        bins exokay = {RespExOkay};
        bins slverr = {RespSlvErr};
        bins decerr = {RespDecErr};
      }
      cp_write: coverpoint axi_b.resp iff (axi_b_valid && axi_b_ready) {
        bins okay = {RespOkay};
        bins exokay = {RespExOkay};
        bins slverr = {RespSlvErr};
        bins decerr = {RespDecErr};
      }
    endgroup

    cg_scheme cover_scheme = new;
    cg_response cover_response = new;
    cg_fence cover_fence = new;
    cg_memory cover_memory = new;

    // Record every error source
    c_err_l1i_parity: cover property (@(posedge clk) u_tile.errors[ErrL1iParity].valid);
    c_err_l1d_parity: cover property (@(posedge clk) u_tile.errors[ErrL1dParity].valid);
    c_err_pwc_parity: cover property (@(posedge clk) u_tile.errors[ErrPwcParity].valid);
    c_err_l2_single: cover property (@(posedge clk) u_tile.errors[ErrL2Single].valid);
    c_err_l2_double: cover property (@(posedge clk) u_tile.errors[ErrL2Double].valid);
    c_err_axi: cover property (@(posedge clk) u_tile.errors[ErrAxi].valid);
    c_err_ring_req: cover property (@(posedge clk) u_tile.errors[ErrRingReq].valid);
    c_err_ring_rsp: cover property (@(posedge clk) u_tile.errors[ErrRingRsp].valid);
    c_err_ring_inv: cover property (@(posedge clk) u_tile.errors[ErrRingInv].valid);
    c_err_inv_retry: cover property (@(posedge clk) u_tile.errors[ErrInvRetry].valid);
    c_err_sdn_fatal: cover property (@(posedge clk) u_tile.errors[ErrSdnFatal].valid);
    c_err_miss_retry_i: cover property (@(posedge clk) u_tile.errors[ErrMissRetryI].valid);
    c_err_miss_retry_d: cover property (@(posedge clk) u_tile.errors[ErrMissRetryD].valid);

    // Count merges, walk cache hits and A/D updates
    c_merge: cover property (@(posedge clk) u_tile.events.merge);
    c_pwc_hit_s: cover property (@(posedge clk) u_tile.events.pwc_hit_s);
    c_pwc_hit_g: cover property (@(posedge clk) u_tile.events.pwc_hit_g);
    c_ad_update: cover property (@(posedge clk) u_tile.events.ad_update);

    // Stall every port
    c_stall_ilookup: cover property (@(posedge clk) ilookup_valid && !ilookup_ready);
    c_stall_dlookup: cover property (@(posedge clk) dlookup_valid[0] && !dlookup_ready[0]);
    c_stall_ilookup_rsp: cover property (@(posedge clk) ilookup_rsp_valid && !ilookup_rsp_ready);
    c_stall_dlookup_rsp: cover property (@(posedge clk) dlookup_rsp_valid[0] && !dlookup_rsp_ready[0]);
    c_stall_fence: cover property (@(posedge clk) fence_valid && !fence_ready);
    c_stall_axi_ar: cover property (@(posedge clk) axi_ar_valid && !axi_ar_ready);
    c_stall_axi_aw: cover property (@(posedge clk) axi_aw_valid && !axi_aw_ready);

    // Reset the tile in mid-traffic and access it in its first cycle out of reset
    logic cover_rst_n;

    assign cover_rst_n = u_tile.rst_n;

    if (t == 0) begin : g_sequencer_reset
      c_reset_traffic: cover property (@(posedge clk) $fell(rst_n[t]) && $past(cover_traffic));
      c_reset_first_access: cover property (@(posedge clk)
          $rose(cover_rst_n) && (ilookup_valid || (dlookup_valid != '0)));
    end else begin : g_tile_reset
      c_reset_traffic: cover property (@(posedge clk) $fell(rst_n[t]) && $past(cover_traffic));
      c_reset_first_access: cover property (@(posedge clk)
          $rose(cover_rst_n) && (ilookup_valid || (dlookup_valid != '0)));
    end

    // Track the tile's cleaning of a shootdown
    localparam int unsigned CoverCleanIdle = 0;
    logic cover_cleaning;
    logic cover_ring_full;
    logic [Cfg.walkers-1:0] cover_guest_read;

    // Compare the cleaning state by value, because its enum is local to the cleaning unit
    assign cover_cleaning = int'(u_tile.u_sdn.u_clean.state_q) != CoverCleanIdle;
    assign cover_ring_full = (u_tile.u_rni.u_req_stop.credits == '0) ||
        (u_tile.u_rni.u_rsp_stop.credits == '0) || (u_tile.u_rni.u_inv_stop.credits == '0);

    for (genvar w = 0; w < Cfg.walkers; w++) begin : g_cover_walker
      assign cover_guest_read[w] =
          (tb_top.g_tile[t].u_tile.u_ptw.g_walker[w].u_walker.state_q == wren_ptw_pkg::StateReadWait) &&
          (tb_top.g_tile[t].u_tile.u_ptw.g_walker[w].u_walker.stage_q == PwcStageG);
    end

    // Corner cases of the test plan
    logic cover_excl_fail;
    logic cover_ad_update;

    assign cover_excl_fail = u_tile.events.excl_fail;
    assign cover_ad_update = u_tile.events.ad_update;

    c_inv_during_guest_read: cover property (@(posedge clk)
        u_tile.mark_valid && (cover_guest_read != '0));
    c_excl_fail_retry: cover property (@(posedge clk)
        cover_excl_fail ##[1:64] cover_ad_update);
    c_l2_double_in_shootdown: cover property (@(posedge clk)
        u_tile.errors[ErrL2Double].valid && cover_cleaning);
    c_misaligned_superpage: cover property (@(posedge clk)
        u_tile.u_ptw.u_check.req_valid_q && u_tile.u_ptw.u_check.misaligned &&
        u_tile.u_ptw.u_check.leaf && (u_tile.u_ptw.u_check.rsp_d.outcome == wren_ptw_pkg::CheckFault));
    c_retransmit_ring_full: cover property (@(posedge clk)
        u_tile.events.retransmit && cover_ring_full);
