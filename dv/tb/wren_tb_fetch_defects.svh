// Late answers of instruction misses

  // A fetch of page A answered at its retry limit while its walk runs, then a fetch of page B on the same port
  task automatic fetch_late_round(int requester, int home, wren_tb_space sp, int page_a, int page_b, int retries);
    longint unsigned limit = longint'(retries + 1) * LateTimeout;
    int reissues = 8 - retries % 8;
    logic [VpnWidth-1:0] vpn_a = sp.page_va[page_a][49:12];
    logic [VpnWidth-1:0] vpn_b = sp.page_va[page_b][49:12];
    logic [11:0] record = defect_record_status(RecordMissRetryI);
    late_flit_t flits_a[$];
    late_flit_t flits_b[$];
    lookup_done_t answer_a;
    lookup_done_t answer_b;
    logic [31:0] status;
    string answered_by = "";
    bit translated;
    late_requests.delete();
    late_answers.delete();
    clear_logs();

    // Fetch page A at a short timeout
    note($sformatf("MISS_CTRL of tile %0d: TIMEOUT %0d RETRIES %0d, fetch of %h homed on tile %0d", requester,
                   LateTimeout, retries, sp.page_va[page_a], home));
    write_reg(requester, DefectRegMissCtrl, (32'(retries) << 16) | 32'(LateTimeout));
    model.retry_limit[requester] = limit;
    lookup(requester, PortInst, make_req(sp.addr_in(page_a), AccExec, PrivS, sp.ctx()));
    defect_wait_answers(requester, PortInst, 1, limit + 2000);
    model.retry_limit.delete(requester);
    expect_reached(done_log[requester][PortInst].size() == 1, $sformatf("the answer of the fetch of %h",
                                                                          sp.page_va[page_a]), 32'(limit + 2000));
    if (done_log[requester][PortInst].size() != 1) return;
    answer_a = done_log[requester][PortInst][0];
    late_requests_of(vpn_a, flits_a);
    defect_check(answer_a.rsp.fault == FaultAccess && answer_a.answered - answer_a.accepted >= limit &&
                 answer_a.answered - answer_a.accepted <= limit + 64, "fetch answered at its retry limit",
                 $sformatf("fetch of %h accepted in cycle %0d answered with an access fault %0d to %0d cycles later",
                           sp.page_va[page_a], answer_a.accepted, limit, limit + 64),
                 $sformatf("%s after %0d cycles", rsp_text(answer_a.rsp), answer_a.answered - answer_a.accepted));
    defect_check(late_answers.size() == 0 && flits_a.size() > 0, "fetch answered while its walk ran",
                 $sformatf("the first request of %h inside tile %0d when the fetch was answered", sp.page_va[page_a],
                           home),
                 $sformatf("%0d requests, %0d slice responses to tile %0d", flits_a.size(), late_answers.size(),
                           requester));
    read_reg(requester, record, status);
    defect_check(status[0] == 1'b1 && status[2:1] == 2'd3, "MISS_RETRY_I record", "a fatal MISS_RETRY_I record",
                 $sformatf("%h", status));
    write_reg(requester, record, 32'h1);

    // Fetch page B, at the longer timeout once its generation has come round to A's first request
    write_reg(requester, DefectRegMissCtrl, (32'd15 << 16) | 32'((reissues == 1) ? LateLongTimeout : LateTimeout));
    lookup(requester, PortInst, make_req(sp.addr_in(page_b), AccExec, PrivS, sp.ctx()));
    if (reissues > 1) begin
      longint unsigned start = cycle;
      do begin
        step(1);
        late_requests_of(vpn_b, flits_b);
      end while (flits_b.size() < reissues && done_log[requester][PortInst].size() == 1 &&
                 cycle - start < longint'(reissues + 2) * LateTimeout);
      write_reg(requester, DefectRegMissCtrl, (32'd15 << 16) | 32'(LateLongTimeout));
    end
    defect_wait_answers(requester, PortInst, 2, 17 * LateLongTimeout);

    // Print both fetches' requests and the slice responses
    late_requests_of(vpn_a, flits_a);
    late_requests_of(vpn_b, flits_b);
    note($sformatf("requests of %h:%s", sp.page_va[page_a], late_requests_text(flits_a)));
    note($sformatf("requests of %h:%s", sp.page_va[page_b], late_requests_text(flits_b)));
    foreach (late_answers[i]) begin
      note($sformatf("slice response to tile %0d: %s %s ppn %h", requester, late_flit_text(late_answers[i]),
                     fault_name(late_answers[i].fault), late_answers[i].ppn));
    end

    // Check B against its own frame
    if (done_log[requester][PortInst].size() < 2) begin
      defect_check(1'b0, "late answer of a fetch miss", $sformatf("an answer to the fetch of %h", sp.page_va[page_b]),
                   "none");
      return;
    end
    answer_b = done_log[requester][PortInst][1];
    foreach (late_answers[i]) begin
      if (late_answers[i].at <= answer_b.answered) answered_by = late_flit_text(late_answers[i]);
    end
    translated = answer_b.rsp.fault == FaultNone && longint'(answer_b.rsp.ppn) == sp.page_ppn[page_b];
    defect_check(translated, "late answer of a fetch miss",
                 $sformatf("RETRIES %0d: fetch of %h (first request %s) accepted in cycle %0d answered {ok ppn %h}, after the fetch of %h (ppn %h, first request %s) ended at its retry limit in cycle %0d (seed %0d)",
                           retries, sp.page_va[page_b], (flits_b.size() > 0) ? late_flit_text(flits_b[0]) : "none",
                           answer_b.accepted, sp.page_ppn[page_b], sp.page_va[page_a], sp.page_ppn[page_a],
                           (flits_a.size() > 0) ? late_flit_text(flits_a[0]) : "none", answer_a.answered, seed),
                 $sformatf("%s in cycle %0d, the last slice response before it %s", rsp_text(answer_b.rsp),
                           answer_b.answered, answered_by));
    late_wait_quiet(home, 8 * LateLatency);
  endtask

  task automatic test_miss_late_answer_fetch();
    wren_tb_space sp = new(TbSv39, 16'h4a4);
    int requester = int'(seed % NumTiles);
    int home = (requester + 1 + int'(seed % (NumTiles - 1))) % NumTiles;
    int pages[$];
    defect_pages(sp, home, 2 * LateRounds, DefectFlags, pages);
    wait_drain();

    // Slow every walk on the home, and let every request walk
    note($sformatf("tile %0d: memory answers %0d cycles after each address, walk caches and L2 slice disabled", home,
                   LateLatency));
    rd_lat_min[home] = LateLatency;
    rd_lat_max[home] = LateLatency;
    write_reg(home, DefectRegEnable, 32'h0);
    clear_records();
    log_done = 1'b1;
    late_home = home;
    late_requester = requester;

    // Run each retry limit on the instruction port
    for (int round = 0; round < LateRounds; round++) begin
      fetch_late_round(requester, home, sp, pages[2 * round], pages[2 * round + 1], LateRetries[round]);
    end

    // Restore the home and the requester
    late_home = -1;
    late_requester = -1;
    log_done = 1'b0;
    clear_logs();
    write_reg(requester, DefectRegMissCtrl, (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout));
    write_reg(home, DefectRegEnable, 32'h3);
    rd_lat_min[home] = 40;
    rd_lat_max[home] = 40;
  endtask
