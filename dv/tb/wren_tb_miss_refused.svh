// Misses that the ring refuses while the next tile is in reset

  localparam longint unsigned RefusedTimeout = 100;
  localparam longint unsigned RefusedRetries = 3;
  localparam longint unsigned RefusedResetCycles = 30000;
  localparam longint unsigned RefusedSpacing = 150;
  localparam int unsigned RefusedRotation = 12;
  localparam longint unsigned RefusedLastAt = 3301;
  localparam longint unsigned RefusedSettle = 6000;
  localparam int unsigned RefusedRecordWait = 32;
  localparam int RefusedRecordUnexpected = 13;

  typedef struct {
    int port;
    int page;
    longint unsigned due;
  } refused_lookup_t;

  // Handshakes on tile 0's lookup ports, by page number
  bit refused_watch = 1'b0;
  longint unsigned refused_presented[logic [VpnWidth-1:0]];
  longint unsigned refused_accepted[logic [VpnWidth-1:0]];
  int unsigned refused_accepts[logic [VpnWidth-1:0]];

  function automatic void refused_seen(bit valid, bit ready, logic [63:0] va, int port);
    logic [VpnWidth-1:0] vpn = va[49:12];
    if (!valid) return;
    if (!refused_presented.exists(vpn)) refused_presented[vpn] = cycle;
    if (ready) begin
      refused_accepted[vpn] = cycle;
      refused_accepts[vpn] = refused_accepts.exists(vpn) ? refused_accepts[vpn] + 1 : 1;
      note($sformatf("tile 0 port %s accepted %h in cycle %0d, presented in cycle %0d", port_name(port), va,
                     cycle, refused_presented[vpn]));
    end
  endfunction

  always @(posedge clk_i) begin
    if (refused_watch && rst_no[0]) begin
      refused_seen(tb_top.g_tile[0].ilookup_valid, tb_top.g_tile[0].ilookup_ready,
                   tb_top.g_tile[0].ilookup_req.vaddr, PortInst);
      for (int d = 0; d < 2; d++) begin
        refused_seen(tb_top.g_tile[0].dlookup_valid[d], tb_top.g_tile[0].dlookup_ready[d],
                     tb_top.g_tile[0].dlookup_req[d].vaddr, PortData0 + d);
      end
    end
  end

  // Response bound of the specification, from the configuration and the miss registers
  function automatic longint unsigned refused_bound(longint unsigned timeout, longint unsigned retries);
    longint unsigned remote = longint'(Cfg.mtq_entries) / longint'(NumTiles);
    longint unsigned own = longint'(Cfg.mtq_entries) - (longint'(NumTiles) - 1) * remote;
    longint unsigned cap = (own < remote) ? own : remote;
    longint unsigned entries = longint'(Cfg.l1i_miss_entries) + longint'(Cfg.l1d_miss_entries);
    longint unsigned service = (retries + 1) * timeout + 64;
    longint unsigned keep = (2 * timeout + 32 > timeout + 80) ? 2 * timeout + 32 : timeout + 80;
    return (entries + cap - 1) / cap * (service + keep);
  endfunction

  // Wait from a falling edge to the falling edge inside a given cycle
  task automatic refused_until(longint unsigned at);
    while (cycle < at) @(negedge clk_i);
  endtask

  function automatic int refused_answers();
    return done_log[0][PortInst].size() + done_log[0][PortData0].size() + done_log[0][PortData1].size();
  endfunction

  // Wait for answers on tile 0, printing each as it arrives
  task automatic refused_wait(int want, longint unsigned till, ref int shown[NumPorts]);
    while (refused_answers() < want && cycle < till) begin
      step(1);
      for (int p = 0; p < NumPorts; p++) begin
        while (shown[p] < done_log[0][p].size()) begin
          lookup_done_t done = done_log[0][p][shown[p]];
          note($sformatf("tile 0 port %s %h accepted in cycle %0d answered %s in cycle %0d, after %0d cycles",
                         port_name(p), done.req.vaddr, done.accepted, rsp_text(done.rsp), done.answered,
                         done.answered - done.accepted));
          shown[p]++;
        end
      end
    end
  endtask

  // Answers of one page on one port
  function automatic void refused_done_of(int port, logic [63:0] va, ref lookup_done_t found[$]);
    found.delete();
    for (int i = 0; i < done_log[0][port].size(); i++) begin
      if (done_log[0][port][i].req.vaddr[49:12] == va[49:12]) found.push_back(done_log[0][port][i]);
    end
  endfunction

  task automatic refused_print_unexpected(int tile, string when);
    logic [31:0] status;
    logic [31:0] info;
    read_reg(tile, defect_record_status(RefusedRecordUnexpected), status);
    read_reg(tile, 12'(12'h104 + 8 * RefusedRecordUnexpected), info);
    note($sformatf("%s: tile %0d UNEXPECTED record %h (count %0d, severity %0d), information %h%s", when, tile,
                   status, status[31:16], status[2:1], info,
                   (status[0] && info[9]) ? string'(" (a request discarded over its cap, allowed after a reset)") : string'("")));
  endtask

  task automatic test_miss_refused_ring();
    wren_tb_space sp = new(TbSv39, 16'h4b3);
    int victim = 1;
    int home = (NumTiles > 2) ? 2 : 1;
    longint unsigned limit = (RefusedRetries + 1) * RefusedTimeout;
    longint unsigned bound = refused_bound(RefusedTimeout, RefusedRetries);
    longint unsigned start;
    longint unsigned reset_end;
    longint unsigned last_answer = 0;
    refused_lookup_t plan[$];
    refused_lookup_t item;
    lookup_done_t found[$];
    lookup_done_t done;
    int pages[$];
    int shown[NumPorts] = '{0, 0, 0};
    int faults[NumPorts] = '{0, 0, 0};
    int records[2] = '{RecordMissRetryI, RecordMissRetryD};
    int answered = 0;
    logic [31:0] status;
    logic [63:0] va;
    defect_pages(sp, home, 1 + RefusedRotation + NumPorts, DefectFlags, pages);
    watchdog_limit = 120000;
    wait_drain();

    // Set tile 0's miss timeout and translate one page with the ring open
    note($sformatf("MISS_CTRL of tile 0: TIMEOUT %0d RETRIES %0d, pages homed on tile %0d, response bound %0d cycles",
                   RefusedTimeout, RefusedRetries, home, bound));
    clear_records();
    write_reg(0, DefectRegMissCtrl, (32'(RefusedRetries) << 16) | 32'(RefusedTimeout));
    clear_logs();
    log_done = 1'b1;
    refused_watch = 1'b1;
    lookup(0, PortData0, make_req(sp.addr_in(pages[0]), AccLoad, PrivS, sp.ctx()));
    refused_wait(1, cycle + bound, shown);
    if (refused_answers() != 1) begin
      defect_check(1'b0, "refused ring first load",
                   $sformatf("the load of %h translated {ok ppn %h} within %0d cycles", sp.page_va[pages[0]],
                             sp.page_ppn[pages[0]], bound),
                   $sformatf("no answer by cycle %0d (seed %0d)", cycle, seed));
      report_pending();
      finish();
    end
    done = done_log[0][PortData0][0];
    defect_check(done.rsp.fault == FaultNone && longint'(done.rsp.ppn) == sp.page_ppn[pages[0]],
                 "refused ring first load",
                 $sformatf("the load of %h translated {ok ppn %h} with the ring open", sp.page_va[pages[0]],
                           sp.page_ppn[pages[0]]),
                 $sformatf("%s in cycle %0d (seed %0d)", rsp_text(done.rsp), done.answered, seed));
    step(32'(RefusedSettle));
    clear_logs();
    shown = '{0, 0, 0};

    // Plan a fetch, a load, then I, D0 and D1 in turn, and one more on each port later
    for (int k = 0; k < RefusedRotation; k++) begin
      item.port = k % NumPorts;
      item.page = pages[1 + k];
      item.due = 1 + RefusedSpacing * k;
      plan.push_back(item);
    end
    for (int p = 0; p < NumPorts; p++) begin
      item.port = p;
      item.page = pages[1 + RefusedRotation + p];
      item.due = RefusedLastAt;
      plan.push_back(item);
    end

    // Hold tile 0's downstream neighbour in reset
    model.retry_limit[0] = limit;
    @(negedge clk_i);
    rst_no[victim] = 1'b0;
    tile_in_reset[victim] = 1'b1;
    start = cycle;
    reset_end = start + RefusedResetCycles;
    note($sformatf("cycle S = %0d: tile %0d reset for %0d cycles, so tile 0's down link is not ready", start,
                   victim, RefusedResetCycles));
    fork
      begin
        refused_until(reset_end);
        rst_no[victim] = 1'b1;
        tile_in_reset[victim] = 1'b0;
        tile_up_cycle[victim] = cycle + 2;
        note($sformatf("tile %0d reset released in cycle %0d (S+%0d)", victim, cycle, cycle - start));
      end
    join_none

    // Present each lookup so that its valid rises in its cycle
    foreach (plan[i]) begin
      wren_access_e access = (plan[i].port == PortInst) ? AccExec : AccLoad;
      refused_until(start + plan[i].due - 1);
      note($sformatf("S+%0d: %s %s of %h homed on tile %0d presented", plan[i].due, port_name(plan[i].port),
                     (plan[i].port == PortInst) ? "fetch" : "load", sp.page_va[plan[i].page], home));
      lookup(0, plan[i].port, make_req(sp.addr_in(plan[i].page), access, PrivS, sp.ctx()));
    end

    // Wait for every answer, or until past the bound of answers after the reset
    refused_wait(plan.size(), reset_end + bound + 2000, shown);
    note($sformatf("%0d of %0d lookups answered by cycle %0d", refused_answers(), plan.size(), cycle));

    // Check each lookup: one acceptance and one answer, within the bound, an access fault during the reset
    foreach (plan[i]) begin
      logic [VpnWidth-1:0] vpn;
      string name;
      va = sp.page_va[plan[i].page];
      vpn = va[49:12];
      name = $sformatf("%s %h presented at S+%0d", port_name(plan[i].port), va, plan[i].due);
      refused_done_of(plan[i].port, va, found);
      defect_check(refused_accepts.exists(vpn) && refused_accepts[vpn] == 1 && found.size() == 1,
                   "refused ring answered once",
                   $sformatf("%s accepted once and answered once", name),
                   $sformatf("%0d acceptances (the last in cycle %0d) and %0d answers by cycle %0d (seed %0d)",
                             refused_accepts.exists(vpn) ? refused_accepts[vpn] : 0,
                             refused_accepted.exists(vpn) ? refused_accepted[vpn] : 0, found.size(), cycle,
                             seed));
      if (found.size() == 0) begin
        if (refused_accepted.exists(vpn)) begin
          defect_check(cycle - refused_accepted[vpn] <= bound, "refused ring response bound",
                       $sformatf("%s accepted in cycle %0d answered within %0d cycles", name,
                                 refused_accepted[vpn], bound),
                       $sformatf("no answer after %0d cycles, in cycle %0d (seed %0d)",
                                 cycle - refused_accepted[vpn], cycle, seed));
        end
        continue;
      end
      done = found[0];
      answered++;
      if (done.answered > last_answer) last_answer = done.answered;
      if (done.rsp.fault == FaultAccess) faults[plan[i].port]++;
      defect_check(done.answered - done.accepted <= bound, "refused ring response bound",
                   $sformatf("%s accepted in cycle %0d (S+%0d) answered within %0d cycles", name, done.accepted,
                             done.accepted - start, bound),
                   $sformatf("%s in cycle %0d (S+%0d), after %0d cycles (seed %0d)", rsp_text(done.rsp),
                             done.answered, done.answered - start, done.answered - done.accepted, seed));
      if (done.answered < reset_end) begin
        defect_check(done.rsp.fault == FaultAccess, "refused ring access fault in reset",
                     $sformatf("%s answered in cycle %0d, with tile %0d in reset, with an access fault", name,
                               done.answered, victim),
                     $sformatf("%s (seed %0d)", rsp_text(done.rsp), seed));
      end
    end

    // Each access fault is one retry limit event of its L1
    step(RefusedRecordWait);
    for (int r = 0; r < 2; r++) begin
      int want = (r == 0) ? faults[PortInst] : faults[PortData0] + faults[PortData1];
      string record = (r == 0) ? "MISS_RETRY_I" : "MISS_RETRY_D";
      read_reg(0, defect_record_status(records[r]), status);
      note($sformatf("tile 0 %s %h after %0d access faults", record, status, want));
      defect_check(int'(status[31:16]) == want && status[0] == (want > 0) &&
                   (want == 0 || status[2:1] == 2'd3),
                   $sformatf("refused ring %s count", record),
                   $sformatf("tile 0 %s with COUNT %0d%s in cycle %0d, one event for each access fault", record,
                             want, (want > 0) ? string'(", fatal") : string'(", not valid"), cycle),
                   $sformatf("status %h (COUNT %0d) (seed %0d)", status, status[31:16], seed));
      write_reg(0, defect_record_status(records[r]), 32'h1);
    end
    if (answered < plan.size()) begin
      note("lookups still unanswered, the test ends here");
      report_pending();
      finish();
    end

    // Let the ring settle after the reset
    while (cycle < reset_end + RefusedSettle || cycle < last_answer + RefusedSettle) step(1);
    refused_print_unexpected(0, "after the reset");
    refused_print_unexpected(home, "after the reset");
    if (home != 0) write_reg(home, defect_record_status(RefusedRecordUnexpected), 32'h1);
    write_reg(0, defect_record_status(RefusedRecordUnexpected), 32'h1);

    // Look up every page once more on its own port, translated
    model.retry_limit.delete(0);
    clear_logs();
    shown = '{0, 0, 0};
    note($sformatf("every page looked up again, tile %0d out of reset since cycle %0d", victim, reset_end));
    lookup(0, PortData0, make_req(sp.addr_in(pages[0]), AccLoad, PrivS, sp.ctx()));
    foreach (plan[i]) begin
      wren_access_e access = (plan[i].port == PortInst) ? AccExec : AccLoad;
      lookup(0, plan[i].port, make_req(sp.addr_in(plan[i].page), access, PrivS, sp.ctx()));
    end
    refused_wait(plan.size() + 1, cycle + bound + 2000, shown);
    for (int i = -1; i < int'(plan.size()); i++) begin
      int port = (i < 0) ? PortData0 : plan[i].port;
      int page = (i < 0) ? pages[0] : plan[i].page;
      refused_done_of(port, sp.page_va[page], found);
      defect_check(found.size() == 1 && found[0].rsp.fault == FaultNone &&
                   longint'(found[0].rsp.ppn) == sp.page_ppn[page],
                   "refused ring translation after the reset",
                   $sformatf("%s lookup of %h after the reset translated {ok ppn %h} once", port_name(port),
                             sp.page_va[page], sp.page_ppn[page]),
                   (found.size() == 1) ?
                       $sformatf("%s in cycle %0d, accepted in cycle %0d (seed %0d)", rsp_text(found[0].rsp),
                                 found[0].answered, found[0].accepted, seed) :
                       $sformatf("%0d answers by cycle %0d (seed %0d)", found.size(), cycle, seed));
    end
    if (refused_answers() < plan.size() + 1) begin
      report_pending();
      finish();
    end
    refused_print_unexpected(0, "after the lookups that follow the reset");
    refused_print_unexpected(home, "after the lookups that follow the reset");

    // Restore tile 0
    refused_watch = 1'b0;
    log_done = 1'b0;
    clear_logs();
    write_reg(0, DefectRegMissCtrl, miss_ctrl_reset);
    clear_records();
  endtask
