// Miss reissues and retry limits under lost request flits

  localparam int MissLossRecordRingReq = 6;
  localparam longint unsigned MissLossForever = 64'hffff_ffff_ffff_ffff;
  localparam longint unsigned MissLimitSlack = 64;
  localparam longint unsigned MissSendSlack = 32;
  localparam int unsigned MissRecordWait = 32;

  // Request flits of one tile for one home, lost on the link out of the tile by a flipped parity bit. The
  // loss window ends a span after the tile's first acceptance on data port 0, or never when the span is 0.
  typedef struct {
    late_flit_t flit;
    int dst;
    bit lost;
  } miss_loss_flit_t;

  bit miss_loss_on = 1'b0;
  int miss_loss_tile = -1;
  int miss_loss_home = -1;
  longint unsigned miss_loss_span = 0;
  longint unsigned miss_loss_end = MissLossForever;
  miss_loss_flit_t miss_loss_flits[$];

  function automatic bit miss_loss_match(int tile, wren_ring_flits_t flits);
    return miss_loss_on && cycle < miss_loss_end && tile == miss_loss_tile && flits.req_valid &&
        int'(flits.req.req.requester.tile) == miss_loss_tile && int'(flits.req.dst) == miss_loss_home;
  endfunction

  for (genvar t = 0; t < NumTiles; t++) begin : g_miss_loss
    localparam int unsigned Down = (t + 1) % NumTiles;
    bit lost;

    // Select each lost flit on the link into the next tile, and log the tile's own request flits
    always @(negedge clk_i) begin
      lost = miss_loss_match(t, tb_top.ring_flits[t]);
      tb_top.g_tile[Down].drop_req = lost;
      if (miss_loss_on && t == miss_loss_tile && tb_top.ring_flits[t].req_valid &&
          int'(tb_top.ring_flits[t].req.req.requester.tile) == t) begin
        miss_loss_flit_t sent;
        sent.flit.at = cycle;
        sent.flit.vpn = tb_top.ring_flits[t].req.req.vpn;
        sent.flit.requester = tb_top.ring_flits[t].req.req.requester;
        sent.flit.epoch = tb_top.ring_flits[t].req.req.epoch;
        sent.flit.fault = FaultNone;
        sent.flit.ppn = '0;
        sent.dst = int'(tb_top.ring_flits[t].req.dst);
        sent.lost = lost;
        miss_loss_flits.push_back(sent);
      end
    end

    // Start the timed window at the tile's first acceptance on data port 0
    always @(posedge clk_i) begin
      if (miss_loss_on && t == miss_loss_tile && miss_loss_span != 0 && miss_loss_end == MissLossForever &&
          tb_top.g_tile[t].dlookup_valid[0] && tb_top.g_tile[t].dlookup_ready[0]) begin
        miss_loss_end = cycle + miss_loss_span;
        note($sformatf("ring: request flits of tile %0d to tile %0d lost until cycle %0d", t, miss_loss_home,
                       miss_loss_end));
      end
    end
  end

  task automatic miss_loss_start(int tile, int home, longint unsigned span);
    progress_check_off($sformatf("request flits of tile %0d to tile %0d are lost", tile, home));
    miss_loss_flits.delete();
    miss_loss_tile = tile;
    miss_loss_home = home;
    miss_loss_span = span;
    miss_loss_end = MissLossForever;
    miss_loss_on = 1'b1;
  endtask

  // Stop the loss, and check that the next tile recorded one parity error for each lost flit
  task automatic miss_loss_stop(string what);
    int receiver = (miss_loss_tile + 1) % NumTiles;
    int lost = 0;
    logic [31:0] status;
    miss_loss_on = 1'b0;
    step(16);
    foreach (miss_loss_flits[i]) if (miss_loss_flits[i].lost) lost++;
    read_reg(receiver, defect_record_status(MissLossRecordRingReq), status);
    defect_check(lost > 0 && status[0] && int'(status[31:16]) == lost, $sformatf("%s request flits lost", what),
                 $sformatf("tile %0d RING_REQ record with count %0d, one for each lost flit of tile %0d (seed %0d)",
                           receiver, lost, miss_loss_tile, seed),
                 $sformatf("status %h in cycle %0d", status, cycle));
    write_reg(receiver, defect_record_status(MissLossRecordRingReq), 32'h1);
  endtask

  // Request flits for one page, in order
  function automatic void miss_loss_flits_of(logic [VpnWidth-1:0] vpn, longint unsigned answered,
                                             ref late_flit_t found[$], output int lost);
    found.delete();
    lost = 0;
    foreach (miss_loss_flits[i]) begin
      if (miss_loss_flits[i].flit.vpn == vpn && miss_loss_flits[i].flit.at < answered) begin
        found.push_back(miss_loss_flits[i].flit);
        if (miss_loss_flits[i].lost) lost++;
      end
    end
  endfunction

  // Wait for a number of answers on each data port
  task automatic miss_wait_data(int tile, int want0, int want1, longint unsigned limit);
    longint unsigned start = cycle;
    while ((done_log[tile][PortData0].size() < want0 || done_log[tile][PortData1].size() < want1) &&
           cycle - start < limit) begin
      step(1);
    end
  endtask

  // Index of the earliest accepted load of a port, or -1
  function automatic int miss_first_accepted(lookup_done_t loads[$], int ports[$], int port);
    int found = -1;
    foreach (loads[i]) begin
      if (ports[i] == port && (found < 0 || loads[i].accepted < loads[found].accepted)) found = i;
    end
    return found;
  endfunction

  // Reissues until an answer, under lost requests

  localparam longint unsigned ReissueTimeout = 150;
  localparam longint unsigned ReissueRetries = 12;
  localparam longint unsigned ReissueLossCycles = 1500;
  localparam int unsigned ReissueGap = 100;
  localparam int unsigned ReissueLoads = 4;

  task automatic test_miss_reissue_limit();
    wren_tb_space sp = new(TbSv39, 16'h4b1);
    int requester = 0;
    int home = 1 + int'(seed % (NumTiles - 1));
    int ports[ReissueLoads] = '{PortData0, PortData1, PortData0, PortData1};
    longint unsigned limit = (ReissueRetries + 1) * ReissueTimeout;
    logic [31:0] status;
    logic [VpnWidth-1:0] vpn;
    late_flit_t flits[$];
    lookup_done_t first;
    lookup_done_t loads[$];
    int load_ports[$];
    int pages[$];
    int lost;
    int fewest;
    int most;
    longint unsigned latest = 0;
    defect_pages(sp, home, 1, DefectFlags, pages);
    vpn = sp.page_va[pages[0]][49:12];
    wait_drain();

    // Lose every request of tile 0 for the first expiries
    note($sformatf("MISS_CTRL of tile %0d: TIMEOUT %0d RETRIES %0d, loads of %h homed on tile %0d", requester,
                   ReissueTimeout, ReissueRetries, sp.page_va[pages[0]], home));
    clear_records();
    write_reg(requester, DefectRegMissCtrl, (32'(ReissueRetries) << 16) | 32'(ReissueTimeout));
    clear_logs();
    log_done = 1'b1;
    miss_loss_start(requester, home, ReissueLossCycles);

    // Load the page on data port 0, then follow it on both ports
    for (int n = 0; n < ReissueLoads; n++) begin
      if (n > 0) step(ReissueGap);
      lookup(requester, ports[n], make_req(sp.addr_in(pages[0]), AccLoad, PrivS, sp.ctx()));
    end
    miss_wait_data(requester, ReissueLoads / 2, ReissueLoads / 2, limit + ReissueLoads * ReissueGap + 2000);
    expect_reached(done_log[requester][PortData0].size() == ReissueLoads / 2 &&
                   done_log[requester][PortData1].size() == ReissueLoads / 2,
                   $sformatf("the answers of the %0d loads of %h", ReissueLoads, sp.page_va[pages[0]]),
                   32'(limit + ReissueLoads * ReissueGap + 2000));
    if (done_log[requester][PortData0].size() == 0) begin
      miss_loss_stop("reissue");
      return;
    end

    // Count the requests sent up to the answer of the first load
    for (int n = 0; n < ReissueLoads; n++) begin
      int port = ports[n];
      if (done_log[requester][port].size() > n / 2) begin
        loads.push_back(done_log[requester][port][n / 2]);
        load_ports.push_back(port);
      end
    end
    first = loads[miss_first_accepted(loads, load_ports, PortData0)];
    miss_loss_flits_of(vpn, first.answered, flits, lost);
    fewest = 1;
    most = 1;
    for (longint unsigned k = 1; k <= ReissueRetries; k++) begin
      longint unsigned expiry = first.accepted + k * ReissueTimeout;
      if (expiry + MissSendSlack < first.answered) fewest++;
      if (expiry < first.answered) most++;
    end
    note($sformatf("requests of %h up to the first answer, %0d lost:%s", sp.page_va[pages[0]], lost,
                   late_requests_text(flits)));
    defect_check(flits.size() >= fewest && flits.size() <= most, "reissue at every expiry",
                 $sformatf("TIMEOUT %0d RETRIES %0d: load of %h accepted in cycle %0d and answered in cycle %0d, with a request from tile %0d at its acceptance and at every expiry before the answer, %0d to %0d request flits (seed %0d)",
                           ReissueTimeout, ReissueRetries, sp.page_va[pages[0]], first.accepted, first.answered,
                           requester, fewest, most, seed),
                 $sformatf("%0d request flits, %0d of them lost, the last in cycle %0d", flits.size(), lost,
                           (flits.size() > 0) ? flits[flits.size() - 1].at : 0));

    // Check every load against the page's frame
    foreach (loads[i]) begin
      note($sformatf("tile %0d port %s load of %h accepted in cycle %0d answered %s in cycle %0d", requester,
                     port_name(load_ports[i]), loads[i].req.vaddr, loads[i].accepted, rsp_text(loads[i].rsp),
                     loads[i].answered));
      defect_check(loads[i].rsp.fault == FaultNone && longint'(loads[i].rsp.ppn) == sp.page_ppn[pages[0]],
                   "load after lost requests",
                   $sformatf("tile %0d load of %h accepted in cycle %0d answered {ok ppn %h} before its retry limit of %0d cycles (seed %0d)",
                             requester, loads[i].req.vaddr, loads[i].accepted, sp.page_ppn[pages[0]], limit, seed),
                   $sformatf("%s in cycle %0d", rsp_text(loads[i].rsp), loads[i].answered));
    end

    // The retry limit was never reached
    foreach (loads[i]) if (loads[i].answered > latest) latest = loads[i].answered;
    read_reg(requester, defect_record_status(RecordMissRetryD), status);
    defect_check(status == 32'h0, "MISS_RETRY_D record after lost requests",
                 $sformatf("tile %0d MISS_RETRY_D empty in cycle %0d after loads answered by cycle %0d (seed %0d)",
                           requester, cycle, latest, seed),
                 $sformatf("status %h (count %0d)", status, status[31:16]));

    // Let the entry settle before the defaults return
    miss_loss_stop("reissue");
    step(32'(2 * ReissueTimeout + 1000));
    write_reg(requester, DefectRegMissCtrl, miss_ctrl_reset);
    log_done = 1'b0;
    clear_logs();
  endtask

  // Retry limit records of answers in one cycle

  localparam longint unsigned CountTimeout = 100;
  localparam longint unsigned CountRetries = 3;
  localparam int unsigned CountSettle = 2000;

  // Loads of one page, those on different ports pushed together, each checked against its retry limit.
  // Return the access faults and the record's count after them.
  task automatic count_round(int requester, wren_tb_space sp, int page, int ports[$],
                             output int faults, output int unsigned count);
    longint unsigned limit = (CountRetries + 1) * CountTimeout;
    int logged[NumPorts];
    int want[NumPorts];
    lookup_done_t loads[$];
    int load_ports[$];
    int first0;
    int first1;
    logic [31:0] status;
    for (int p = 0; p < NumPorts; p++) begin
      logged[p] = done_log[requester][p].size();
      want[p] = logged[p];
    end
    foreach (ports[i]) begin
      lookup(requester, ports[i], make_req(sp.addr_in(page), AccLoad, PrivS, sp.ctx()));
      want[ports[i]]++;
    end
    miss_wait_data(requester, want[PortData0], want[PortData1], limit + 2000);
    for (int p = PortData0; p <= PortData1; p++) begin
      for (int i = logged[p]; i < done_log[requester][p].size(); i++) begin
        loads.push_back(done_log[requester][p][i]);
        load_ports.push_back(p);
      end
    end
    defect_check(loads.size() == ports.size(), "answers at the retry limit",
                 $sformatf("%0d answers to the loads of %h on tile %0d within %0d cycles (seed %0d)", ports.size(),
                           sp.page_va[page], requester, limit + 2000, seed),
                 $sformatf("%0d by cycle %0d", loads.size(), cycle));

    // Each load ends with an access fault at its own last expiry
    faults = 0;
    foreach (loads[i]) begin
      longint unsigned taken = loads[i].answered - loads[i].accepted;
      note($sformatf("tile %0d port %s load of %h accepted in cycle %0d answered %s in cycle %0d", requester,
                     port_name(load_ports[i]), loads[i].req.vaddr, loads[i].accepted, rsp_text(loads[i].rsp),
                     loads[i].answered));
      if (loads[i].rsp.fault == FaultAccess) faults++;
      defect_check(loads[i].rsp.fault == FaultAccess && taken >= limit && taken <= limit + MissLimitSlack,
                   "access fault at the retry limit",
                   $sformatf("TIMEOUT %0d RETRIES %0d: tile %0d load of %h accepted in cycle %0d answered with an access fault in cycle %0d to %0d (seed %0d)",
                             CountTimeout, CountRetries, requester, loads[i].req.vaddr, loads[i].accepted,
                             loads[i].accepted + limit, loads[i].accepted + limit + MissLimitSlack, seed),
                   $sformatf("%s in cycle %0d", rsp_text(loads[i].rsp), loads[i].answered));
    end

    // The first loads of both ports, accepted in one cycle, end in one cycle
    first0 = miss_first_accepted(loads, load_ports, PortData0);
    first1 = miss_first_accepted(loads, load_ports, PortData1);
    if (first0 >= 0 && first1 >= 0) begin
      defect_check(loads[first0].accepted == loads[first1].accepted &&
                   loads[first0].answered == loads[first1].answered, "retry limit answers in one cycle",
                   $sformatf("loads of %h on D0 and D1 accepted in one cycle and answered in one cycle (seed %0d)",
                             sp.page_va[page], seed),
                   $sformatf("accepted in cycles %0d and %0d, answered in cycles %0d and %0d", loads[first0].accepted,
                             loads[first1].accepted, loads[first0].answered, loads[first1].answered));
    end

    // Read the record once its events have had a cycle each
    step(MissRecordWait);
    read_reg(requester, defect_record_status(RecordMissRetryD), status);
    count = int'(status[31:16]);
    note($sformatf("tile %0d MISS_RETRY_D %h after %0d access faults", requester, status, faults));
  endtask

  task automatic test_miss_retry_count();
    wren_tb_space sp = new(TbSv39, 16'h4b2);
    int home = 0;
    int requester = 1 + int'(seed % (NumTiles - 1));
    int first_ports[$];
    int second_ports[$];
    int pages[$];
    int faults;
    int unsigned count;
    int unsigned count_before;
    first_ports.push_back(PortData0);
    first_ports.push_back(PortData1);
    second_ports.push_back(PortData0);
    second_ports.push_back(PortData1);
    second_ports.push_back(PortData0);
    defect_pages(sp, home, 2, DefectFlags, pages);
    wait_drain();

    // Lose every request of the requester to tile 0
    note($sformatf("MISS_CTRL of tile %0d: TIMEOUT %0d RETRIES %0d, loads of pages homed on tile %0d", requester,
                   CountTimeout, CountRetries, home));
    clear_records();
    write_reg(requester, DefectRegMissCtrl, (32'(CountRetries) << 16) | 32'(CountTimeout));
    model.retry_limit[requester] = (CountRetries + 1) * CountTimeout;
    clear_logs();
    log_done = 1'b1;
    miss_loss_start(requester, home, 0);

    // Two loads accepted in one cycle
    note($sformatf("loads of %h on D0 and D1 in one cycle", sp.page_va[pages[0]]));
    count_round(requester, sp, pages[0], first_ports, faults, count);
    defect_check(count == 2, "MISS_RETRY_D count of two answers in one cycle",
                 $sformatf("tile %0d REC_STATUS of MISS_RETRY_D with COUNT 2 after %0d access faults (seed %0d)",
                           requester, faults, seed),
                 $sformatf("COUNT %0d in cycle %0d", count, cycle));
    step(CountSettle);

    // Two loads in one cycle and a third a cycle later
    note($sformatf("loads of %h on D0 and D1 in one cycle, then on D0", sp.page_va[pages[1]]));
    count_before = count;
    count_round(requester, sp, pages[1], second_ports, faults, count);
    defect_check(count == count_before + faults, "MISS_RETRY_D count of three answers",
                 $sformatf("tile %0d REC_STATUS of MISS_RETRY_D with COUNT %0d, %0d more for %0d access faults (seed %0d)",
                           requester, count_before + faults, faults, faults, seed),
                 $sformatf("COUNT %0d in cycle %0d", count, cycle));
    step(CountSettle);

    // Restore the requester
    miss_loss_stop("retry count");
    model.retry_limit.delete(requester);
    write_reg(requester, DefectRegMissCtrl, miss_ctrl_reset);
    write_reg(requester, defect_record_status(RecordMissRetryD), 32'h1);
    log_done = 1'b0;
    clear_logs();
  endtask
