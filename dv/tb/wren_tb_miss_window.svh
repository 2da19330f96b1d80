// Miss entries and tokens after their answer

  localparam int unsigned WindowProbeLatency = 60;
  localparam longint unsigned WindowMeasureTimeout = 20000;
  localparam logic [31:0] WindowEnableL2 = 32'h2;
  localparam int WindowExpiryLead = 6;
  localparam int unsigned WindowChainLookups = 8;
  localparam int unsigned WindowIdleCycles = 8000;
  localparam longint unsigned WindowLostTimeout = 100;
  localparam longint unsigned WindowLostRetries = 9;
  localparam int unsigned WindowLostSpacing = 10;
  localparam longint unsigned WindowBroadcastCycles = 1000;
  localparam longint unsigned WindowTakeGiveUp = 20000;

  // Request flits as they leave the watched requester
  int window_requester = -1;
  late_flit_t window_sent[$];

  always @(posedge clk_i) begin
    if (window_requester >= 0) begin
      wren_ring_flits_t out;
      late_flit_t flit;
      out = tb_top.ring_flits[window_requester];
      if (out.req_valid && int'(out.req.req.requester.tile) == window_requester) begin
        flit.at = cycle;
        flit.vpn = out.req.req.vpn;
        flit.requester = out.req.req.requester;
        flit.epoch = out.req.req.epoch;
        flit.fault = FaultNone;
        flit.ppn = '0;
        window_sent.push_back(flit);
      end
    end
  end

  // Count the watched requests of one page sent in a span of cycles
  function automatic int window_sent_count(logic [VpnWidth-1:0] vpn, longint unsigned from,
                                           longint unsigned till);
    int count = 0;
    foreach (window_sent[i]) begin
      if (window_sent[i].vpn == vpn && window_sent[i].at >= from && window_sent[i].at <= till) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic string window_sent_text(logic [VpnWidth-1:0] vpn);
    late_flit_t flits[$];
    foreach (window_sent[i]) if (window_sent[i].vpn == vpn) flits.push_back(window_sent[i]);
    return late_requests_text(flits);
  endfunction

  // Response bound of the specification at a given miss timeout and retry limit
  function automatic longint unsigned window_bound(longint unsigned timeout,
                                                   longint unsigned retries);
    longint unsigned remote = longint'(Cfg.mtq_entries) / longint'(NumTiles);
    longint unsigned own = longint'(Cfg.mtq_entries) - longint'(NumTiles - 1) * remote;
    longint unsigned cap = (own < remote) ? own : remote;
    longint unsigned entries = longint'(Cfg.l1i_miss_entries) + longint'(Cfg.l1d_miss_entries);
    longint unsigned service = (retries + 1) * timeout + 64;
    return (entries + cap - 1) / cap * (service + 2 * timeout + 32);
  endfunction

  function automatic int window_answers(int tile);
    return done_log[tile][PortInst].size() + done_log[tile][PortData0].size() +
           done_log[tile][PortData1].size();
  endfunction

  // Wait for a number of answers over every port of a tile, or give up after the limit
  task automatic window_wait_answers(int tile, int count, longint unsigned limit);
    longint unsigned start = cycle;
    while (window_answers(tile) < count && cycle - start < limit) step(1);
  endtask

  function automatic bit window_translated(wren_tb_space sp, int page, lookup_done_t done);
    return done.rsp.fault == FaultNone && longint'(done.rsp.ppn) == sp.page_ppn[page];
  endfunction

  // An answered entry that probes for ever

  // Check one lookup of the chain, and the requests of its page after its answer
  function automatic void window_chain_check(wren_tb_space sp, int page, lookup_done_t done,
                                             int port, longint unsigned bound, bit raced);
    logic [VpnWidth-1:0] vpn = sp.page_va[page][49:12];
    int sent_ahead = window_sent_count(vpn, done.accepted, done.answered);
    int sent_after = window_sent_count(vpn, done.answered + 1, cycle);
    defect_check(window_translated(sp, page, done) && done.answered - done.accepted <= bound,
                 "probe chain answer",
                 $sformatf("%s lookup of %h accepted in cycle %0d answered {ok ppn %h} in %0d",
                           port_name(port), sp.page_va[page], done.accepted, sp.page_ppn[page],
                           bound),
                 $sformatf("%s after %0d cycles (seed %0d)", rsp_text(done.rsp),
                           done.answered - done.accepted, seed));
    if (raced) begin
      defect_check(sent_ahead >= 2, "probe chain timeout race",
                   $sformatf("a reissue of %h, its timeout expiring before its answer in cycle %0d",
                             sp.page_va[page], done.answered),
                   $sformatf("%0d requests before the answer (seed %0d)", sent_ahead, seed));
    end
    defect_check(sent_after <= 2, "probe chain requests after the answer",
                 $sformatf("at most two requests (the probes) of %h after its answer in cycle %0d",
                           sp.page_va[page], done.answered),
                 $sformatf("%0d by cycle %0d (seed %0d):%s", sent_after, cycle, seed,
                           window_sent_text(vpn)));
  endfunction

  task automatic test_miss_probe_chain();
    wren_tb_space sp = new(TbSv39, 16'h4a5);
    int requester = 0;
    int home = 1 + int'(seed % (NumTiles - 1));
    int order[$] = '{PortInst, PortData0, PortInst, PortData1, PortData0, PortInst, PortData0,
                     PortData1};
    int pages[$];
    lookup_done_t measured;
    lookup_done_t answers[$];
    longint unsigned timeout;
    longint unsigned bound;
    longint unsigned last_answer = 0;
    longint unsigned quiet_from;
    int idle_sent = 0;
    int lead = WindowExpiryLead;
    bit ready;

    // Take another expiry lead for a replay when asked (+window_lead)
    void'($value$plusargs("window_lead=%d", lead));
    defect_pages(sp, home, 1 + WindowChainLookups, DefectFlags, pages);
    watchdog_limit = 2000000;
    wait_drain();

    // Slow every walk on the home, and read every level of each walk
    // The L2 slice stays on, so that a reissue that reaches the home after the walk's answer left
    // is answered from the fill at once.
    note($sformatf("tile %0d: memory answers %0d cycles after each address, walk caches off",
                   home, WindowProbeLatency));
    rd_lat_min[home] = WindowProbeLatency;
    rd_lat_max[home] = WindowProbeLatency;
    write_reg(home, DefectRegEnable, WindowEnableL2);
    clear_records();
    clear_logs();
    log_done = 1'b1;
    window_sent.delete();
    window_requester = requester;

    // Measure a walk's answer at a long timeout
    write_reg(requester, DefectRegMissCtrl, (32'd15 << 16) | 32'(WindowMeasureTimeout));
    lookup(requester, PortData0, make_req(sp.addr_in(pages[0]), AccLoad, PrivS, sp.ctx()));
    defect_wait_answers(requester, PortData0, 1, WindowMeasureTimeout);
    expect_reached(done_log[requester][PortData0].size() == 1,
                   $sformatf("the answer of the load of %h", sp.page_va[pages[0]]),
                   32'(WindowMeasureTimeout));
    if (done_log[requester][PortData0].size() != 1) return;
    measured = done_log[requester][PortData0][0];
    timeout = measured.answered - measured.accepted - longint'(lead);
    bound = window_bound(timeout, 15);
    note($sformatf("load of %h answered in %0d cycles, MISS_CTRL of tile %0d now TIMEOUT %0d",
                   sp.page_va[pages[0]], measured.answered - measured.accepted, requester,
                   timeout));
    clear_logs();

    // Time out each miss while its answer is on its way back
    write_reg(requester, DefectRegMissCtrl, (32'd15 << 16) | 32'(timeout));
    foreach (order[i]) begin
      int port = order[i];
      int had = done_log[requester][port].size();
      logic [63:0] va = sp.page_va[pages[i + 1]];
      wren_access_e access = (port == PortInst) ? AccExec : AccLoad;
      note($sformatf("%s lookup of %h homed on tile %0d", port_name(port), va, home));
      lookup(requester, port, make_req(sp.addr_in(pages[i + 1]), access, PrivS, sp.ctx()));
      defect_wait_answers(requester, port, had + 1, bound + 2000);
      if (done_log[requester][port].size() != had + 1) begin
        defect_check(1'b0, "probe chain answer",
                     $sformatf("an answer to the %s lookup of %h within %0d cycles",
                               port_name(port), va, bound),
                     $sformatf("none by cycle %0d (seed %0d)", cycle, seed));
        report_pending();
        finish();
      end
      answers.push_back(done_log[requester][port][had]);
      last_answer = answers[i].answered;
      note($sformatf("answered in cycle %0d after %0d cycles, %0d requests so far", last_answer,
                     answers[i].answered - answers[i].accepted,
                     window_sent_count(va[49:12], answers[i].accepted, cycle)));
    end

    // Watch tile 0 once every token must have been handed on
    quiet_from = last_answer + 16 + 2 * timeout + 32;
    while (cycle < quiet_from) step(1);
    note($sformatf("watching the requests of tile %0d for %0d cycles", requester,
                   WindowIdleCycles));
    step(WindowIdleCycles);
    foreach (window_sent[i]) if (window_sent[i].at >= quiet_from) idle_sent++;
    ready = tb_top.g_tile[0].ilookup_ready && tb_top.g_tile[0].dlookup_ready == 2'b11;

    // Check every answer and the requests after it
    foreach (answers[i]) begin
      window_chain_check(sp, pages[i + 1], answers[i], order[i], bound, i < 2);
    end
    defect_check(idle_sent == 0, "probe chain idle requests",
                 $sformatf("no request from tile 0 in cycles %0d to %0d", quiet_from, cycle),
                 $sformatf("%0d requests, the last in cycle %0d (seed %0d)", idle_sent,
                           (window_sent.size() > 0) ? window_sent[$].at : 0, seed));
    defect_check(ready, "probe chain ports ready",
                 $sformatf("every lookup port of tile 0 ready in cycle %0d", cycle),
                 $sformatf("ilookup_ready %0d dlookup_ready %b (seed %0d)",
                           tb_top.g_tile[0].ilookup_ready, tb_top.g_tile[0].dlookup_ready, seed));

    // Restore the home and the requester
    window_requester = -1;
    log_done = 1'b0;
    clear_logs();
    write_reg(requester, DefectRegMissCtrl,
              (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout));
    write_reg(home, DefectRegEnable, 32'h3);
    rd_lat_min[home] = 40;
    rd_lat_max[home] = 40;
  endtask

  // Entries held after lost requests

  // Lose every request flit of a tile for a home on the link out of the tile
  task automatic window_lose_requests(int tile, int home);
    miss_loss_tile = tile;
    miss_loss_home = home;
    miss_loss_end = MissLossForever;
    miss_loss_flits.delete();
    miss_loss_on = 1'b1;
  endtask

  // Misses that lose every request, one per entry, then one more miss on the same side
  task automatic window_lost_round(string name, int requester, int home, bit fetch,
                                   wren_tb_space sp, ref int pages[$]);
    int misses = fetch ? Cfg.l1i_miss_entries : Cfg.l1d_miss_entries;
    int record = fetch ? RecordMissRetryI : RecordMissRetryD;
    int last_port = fetch ? PortInst : PortData0;
    string kind = fetch ? "fetch" : "load";
    string state;
    logic [63:0] last_va = sp.page_va[pages[misses]];
    longint unsigned limit = longint'(WindowLostRetries + 1) * WindowLostTimeout;
    longint unsigned bound = window_bound(WindowLostTimeout, WindowLostRetries);
    longint unsigned window = 16 + 2 * WindowLostTimeout + 32 + WindowBroadcastCycles;
    longint unsigned last_fault = 0;
    longint unsigned start;
    lookup_done_t done[$];
    lookup_done_t next;
    logic [31:0] status;
    int last_had;
    clear_logs();
    window_sent.delete();
    window_requester = requester;

    // Lose every request of the requester
    note($sformatf("%s: MISS_CTRL TIMEOUT %0d RETRIES %0d, %0d misses homed on tile %0d",
                   name, WindowLostTimeout, WindowLostRetries, misses, home));
    write_reg(requester, DefectRegMissCtrl,
              (32'(WindowLostRetries) << 16) | 32'(WindowLostTimeout));
    model.retry_limit[requester] = limit;
    window_lose_requests(requester, home);
    step(WindowLostSpacing);

    // Present one miss per entry
    for (int i = 0; i < misses; i++) begin
      int port = fetch ? PortInst : ((i % 2 == 0) ? PortData0 : PortData1);
      lookup(requester, port, make_req(sp.addr_in(pages[i]), fetch ? AccExec : AccLoad, PrivS,
                                       sp.ctx()));
      step(WindowLostSpacing);
    end
    window_wait_answers(requester, misses, bound + 2000);
    defect_check(window_answers(requester) == misses,
                 $sformatf("%s answers within the response bound", name),
                 $sformatf("%0d answers within %0d cycles", misses, bound + 2000),
                 $sformatf("%0d by cycle %0d (seed %0d)", window_answers(requester), cycle, seed));
    if (window_answers(requester) < misses) begin
      miss_loss_on = 1'b0;
      note($sformatf("%s: tile %0d still presents on ports I %0d D0 %0d D1 %0d", name, requester,
                     presenting[requester][PortInst], presenting[requester][PortData0],
                     presenting[requester][PortData1]));
      report_pending();
      finish();
    end

    // Stop the losses and present one more miss
    miss_loss_on = 1'b0;
    model.retry_limit.delete(requester);
    last_had = done_log[requester][last_port].size();
    start = cycle;
    lookup(requester, last_port, make_req(sp.addr_in(pages[misses]), fetch ? AccExec : AccLoad,
                                          PrivS, sp.ctx()));

    // Check each miss against its own retry limit and requests
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < done_log[requester][p].size(); i++) begin
        if (p != last_port || i < last_had) done.push_back(done_log[requester][p][i]);
      end
    end
    foreach (done[i]) begin
      logic [VpnWidth-1:0] vpn = done[i].req.vaddr[49:12];
      int sent_ahead = window_sent_count(vpn, done[i].accepted, done[i].answered);
      longint unsigned took = done[i].answered - done[i].accepted;
      if (done[i].answered > last_fault) last_fault = done[i].answered;
      defect_check(done[i].rsp.fault == FaultAccess && took >= limit && took <= bound,
                   $sformatf("%s access fault at the retry limit", name),
                   $sformatf("%h accepted in cycle %0d answered with an access fault in %0d to %0d",
                             done[i].req.vaddr, done[i].accepted, limit, bound),
                   $sformatf("%s after %0d cycles (seed %0d)", rsp_text(done[i].rsp), took, seed));
      defect_check(sent_ahead == WindowLostRetries + 1, $sformatf("%s reissues", name),
                   $sformatf("%0d requests of %h before its answer in cycle %0d",
                             WindowLostRetries + 1, done[i].req.vaddr, done[i].answered),
                   $sformatf("%0d (seed %0d):%s", sent_ahead, seed, window_sent_text(vpn)));
    end
    read_reg(requester, defect_record_status(record), status);
    defect_check(status[0] == 1'b1 && status[2:1] == 2'd3 && int'(status[31:16]) == misses,
                 $sformatf("%s %s record", name, fetch ? "MISS_RETRY_I" : "MISS_RETRY_D"),
                 $sformatf("a fatal record of tile %0d with count %0d", requester, misses),
                 $sformatf("status %h in cycle %0d (seed %0d)", status, cycle, seed));
    write_reg(requester, defect_record_status(record), 32'h1);

    // Wait for the last miss
    defect_wait_answers(requester, last_port, last_had + 1, WindowTakeGiveUp);
    if (done_log[requester][last_port].size() == last_had) begin
      state = presenting[requester][last_port] ? "not taken" : "taken but not answered";
      defect_check(1'b0, $sformatf("%s entry free", name),
                   $sformatf("the %s of %h taken and translated by %0d cycles after cycle %0d",
                             kind, last_va, window, last_fault),
                   $sformatf("%s %0d cycles after it (seed %0d)", state, cycle - last_fault,
                             seed));
      window_requester = -1;
      return;
    end
    next = done_log[requester][last_port][last_had];
    note($sformatf("%s: %s of %h presented in cycle %0d, taken in cycle %0d, %0d after the fault",
                   name, kind, last_va, start, next.accepted, next.accepted - last_fault));
    defect_check(window_translated(sp, pages[misses], next) &&
                 next.accepted - last_fault <= window && next.answered - last_fault <= window,
                 $sformatf("%s entry free", name),
                 $sformatf("the %s of %h taken and translated {ok ppn %h} by %0d after cycle %0d",
                           kind, last_va, sp.page_ppn[pages[misses]], window, last_fault),
                 $sformatf("taken %0d and answered %0d cycles after it, %s (seed %0d)",
                           next.accepted - last_fault, next.answered - last_fault,
                           rsp_text(next.rsp), seed));

    // Restore the requester
    step(2 * WindowBroadcastCycles);
    window_requester = -1;
    write_reg(requester, DefectRegMissCtrl,
              (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout));
    clear_records();
  endtask

  task automatic test_miss_lost_free();
    wren_tb_space sp = new(TbSv39, 16'h4a6);
    int home = 1 + int'(seed % (NumTiles - 1));
    int fetch_pages[$];
    int swapped_pages[$];
    int load_pages[$];
    defect_pages(sp, home, Cfg.l1i_miss_entries + 1, DefectFlags, fetch_pages);
    defect_pages(sp, 0, Cfg.l1i_miss_entries + 1, DefectFlags, swapped_pages);
    defect_pages(sp, home, Cfg.l1d_miss_entries + 1, DefectFlags, load_pages);
    watchdog_limit = 6000000;
    wait_drain();
    clear_records();
    log_done = 1'b1;
    window_lost_round("fetches from tile 0", 0, home, 1'b1, sp, fetch_pages);
    window_lost_round($sformatf("fetches from tile %0d", home), home, 0, 1'b1, sp, swapped_pages);
    window_lost_round("loads from tile 0", 0, home, 1'b0, sp, load_pages);
    log_done = 1'b0;
    clear_logs();

    // End here rather than wait for misses that the held entries keep out
    if (!idle()) begin
      note("lookups still wait for a miss entry at the end of the test");
      report_pending();
      finish();
    end
  endtask
