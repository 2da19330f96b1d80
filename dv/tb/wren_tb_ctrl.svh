// Control writes during traffic

  localparam logic [11:0] CtrlRegMiss = 12'h040;
  localparam logic [11:0] CtrlRegWalk = 12'h048;
  localparam logic [11:0] CtrlRegEnable = 12'h04c;
  localparam logic [63:0] CtrlFlags = PteR | PteW | PteX | PteA | PteD;
  localparam int CtrlCountL2Hit = 6;
  localparam int CtrlCountWalk = 8;
  localparam int CtrlCountPwcHitS = 10;
  localparam int CtrlCountPwcHitG = 11;
  localparam logic [31:0] CtrlEnablePwc = 32'h1;
  localparam logic [31:0] CtrlEnableL2 = 32'h2;
  localparam longint unsigned CtrlTimeout = 200;
  localparam longint unsigned CtrlRetries = 3;
  localparam int unsigned CtrlRestartLimit = 2;

  // Background lookups, kept two deep on every port that the test has not reserved
  bit ctrl_feed_on = 1'b0;
  int ctrl_avoid_home = -1;
  bit ctrl_reserved[MaxTiles][NumPorts];

  // Named check with what the specification expects and what was seen
  function automatic void ctrl_check(bit ok, string name, string expected, string seen);
    if (ok) pass_check();
    else fail($sformatf("expected %s, seen %s", expected, seen), name);
  endfunction

  task automatic ctrl_feed(wren_tb_space spaces[$]);
    while (ctrl_feed_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          wren_tb_space space;
          logic [63:0] va;
          if (ctrl_reserved[t][p] || lookup_q[t][p].size() >= 2) continue;
          space = spaces[$urandom % spaces.size()];
          va = space.addr_in($urandom % space.page_va.size());
          if (ctrl_avoid_home >= 0 && home_of(va, '0) == ctrl_avoid_home) continue;
          lookup(t, p, make_req(va, (p == PortInst) ? AccExec : data_access(30), PrivS, space.ctx()), pick(0, 6));
        end
      end
      step(1);
    end
  endtask

  task automatic ctrl_feed_start(wren_tb_space spaces[$]);
    ctrl_feed_on = 1'b1;
    fork
      ctrl_feed(spaces);
    join_none
  endtask

  // Stop the background lookups and the churn, whose longest wait is 450 cycles
  task automatic ctrl_feed_stop(string what);
    bit churning = churn_on;
    ctrl_feed_on = 1'b0;
    churn_on = 1'b0;
    step(churning ? 460 : 2);
    wait_idle(what);
  endtask

  // Map pages homed on one tile in a 2 MiB region
  function automatic void ctrl_map_homed(wren_tb_space sp, logic [63:0] region, int home, int count,
                                         ref int pages[$]);
    pages.delete();
    for (int i = 0; i < 512 && pages.size() < count; i++) begin
      logic [63:0] va = region + 64'(i) * 64'h1000;
      if (home_of(va, '0) == home) pages.push_back(sp.add(va, data_ppn(Size4K), Size4K, CtrlFlags, 2'd0));
    end
  endfunction

  function automatic bit ctrl_in_set(wren_tb_space sp, int pages[$], logic [63:0] va, output int index);
    foreach (pages[k]) begin
      if ((va >> 12) == (sp.page_va[pages[k]] >> 12)) begin
        index = pages[k];
        return 1'b1;
      end
    end
    index = -1;
    return 1'b0;
  endfunction

  // Look a set of pages up from every tile and port and check each answer against its frame
  task automatic ctrl_expect_frames(wren_tb_space sp, int pages[$], string what);
    int checked = 0;
    log_done = 1'b1;
    clear_logs();
    foreach (pages[k]) touch_all_ports(sp, pages[k], PrivS);
    wait_idle(what);
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        foreach (done_log[t][p][n]) begin
          lookup_done_t entry = done_log[t][p][n];
          int index;
          if (!ctrl_in_set(sp, pages, entry.req.vaddr, index)) continue;
          checked++;
          ctrl_check(entry.rsp.fault == FaultNone && longint'(entry.rsp.ppn) == sp.page_ppn[index],
                     $sformatf("translation %s", what),
                     $sformatf("{ok ppn %h} for va %h on tile %0d port %s", sp.page_ppn[index], entry.req.vaddr, t,
                               port_name(p)), rsp_text(entry.rsp));
        end
      end
    end
    ctrl_check(checked == 3 * NumTiles * pages.size(), $sformatf("answers %s", what),
               $sformatf("%0d answers", 3 * NumTiles * pages.size()), $sformatf("%0d", checked));
    note($sformatf("%s: %0d answers checked against their frames", what, checked));
    clear_logs();
  endtask

  // Wait until every tile has lookups outstanding and a walk read open, or the limit passes
  task automatic ctrl_wait_in_flight(string what, int unsigned limit, bit check);
    bit busy = 1'b0;
    string seen = "";
    for (int n = 0; n < limit && !busy; n++) begin
      busy = 1'b1;
      for (int t = 0; t < NumTiles; t++) begin
        if (outstanding[t][PortInst] + outstanding[t][PortData0] + outstanding[t][PortData1] == 0 ||
            axi_reads_open[t] == 0) begin
          busy = 1'b0;
        end
      end
      if (!busy) step(1);
    end
    for (int t = 0; t < NumTiles; t++) begin
      seen = {seen, $sformatf(" tile %0d: %0d lookups, %0d reads;", t,
                              outstanding[t][PortInst] + outstanding[t][PortData0] + outstanding[t][PortData1],
                              axi_reads_open[t])};
    end
    if (check) begin
      ctrl_check(busy, $sformatf("traffic at the %s", what),
                 $sformatf("lookups outstanding and a walk read open on every tile within %0d cycles", limit), seen);
    end
  endtask

  // Enables cleared and set again on one tile during traffic

  task automatic ctrl_enable_round(int round, logic [31:0] cleared, wren_tb_space traffic[$]);
    wren_tb_space sp = new(TbSv39, 16'h3d0 + 16'(round));
    int victim = NumTiles - 1;
    int other = 0;
    bit no_l2 = (cleared & CtrlEnableL2) != 0;
    bit no_pwc = (cleared & CtrlEnablePwc) != 0;
    string name = no_l2 ? (no_pwc ? "L2 and PWC" : "L2") : "PWC";
    logic [63:0] base;
    int stale[$];
    int moved[$];
    int probe[$];
    int walk_probe[$];
    int region_pages[$];
    int inflight[$];
    longint unsigned slot;
    longint unsigned old_table;
    longint unsigned new_table;
    longint unsigned cleared_at;
    longint unsigned hits_before;
    longint unsigned hits_after;
    longint unsigned s_before;
    longint unsigned s_after;
    longint unsigned g_before;
    longint unsigned g_after;
    longint unsigned walks_before;
    longint unsigned walks_after;
    bit done;

    // Map pages homed on the victim: a set for its slice, a 2 MiB region for its walk caches, a probe
    // set, and a probe region in a gigabyte that nothing walks before the enables are cleared
    place(sp);
    base = sp.next_va;
    ctrl_map_homed(sp, base, victim, 4, stale);
    ctrl_map_homed(sp, base + 64'h20_0000, victim, 4, region_pages);
    ctrl_map_homed(sp, base + 64'h40_0000, victim, 4, probe);
    ctrl_map_homed(sp, base + 64'h4000_0000, victim, 3, walk_probe);
    ctrl_map_homed(sp, base + 64'h60_0000, victim, 1, inflight);
    if (stale.size() < 4 || region_pages.size() < 4 || probe.size() < 4 || walk_probe.size() < 3 ||
        inflight.size() < 1) begin
      fail($sformatf("round %0d: too few pages homed on tile %0d", round, victim));
      return;
    end
    moved = stale;
    foreach (region_pages[k]) moved.push_back(region_pages[k]);

    // Fill the victim's slice and walk caches from another tile
    note($sformatf("round %0d: pages homed on tile %0d cached in its slice and walk caches", round, victim));
    foreach (moved[k]) lookup(other, PortData0, make_req(sp.addr_in(moved[k]), AccLoad, PrivS, sp.ctx()));
    wait_idle("the fill of the victim's slice");

    // Clear the enables under traffic
    churn_on = 1'b1;
    fork
      churn(traffic, 300, 50);
    join_none
    ctrl_feed_start(traffic);
    step(200);
    ctrl_wait_in_flight("write clearing ENABLE", 5000, !no_l2);

    // Hold the leaf read of a walk for the slice across the write, so that the walk ends with the slice
    // disabled and must not fill it
    // The lookup takes a port of its own, since the misses queued at a busy port can take thousands of cycles
    if (no_l2) begin
      longint unsigned start = cycle;
      ctrl_reserved[other][PortData1] = 1'b1;
      while (lookup_q[other][PortData1].size() > 0 && cycle < start + 1000) step(1);
      rd_hold_addr = sp.leaf_of(inflight[0]);
      rd_hold_seen = 0;
      rd_hold_on = 1'b1;
      lookup(other, PortData1, make_req(sp.addr_in(inflight[0]), AccLoad, PrivS, sp.ctx()));
      while (rd_hold_seen == 0 && cycle < start + 20000) step(1);
      expect_reached(rd_hold_seen > 0, $sformatf("the leaf read of %h", sp.page_va[inflight[0]]), 20000);
      ctrl_wait_in_flight("write clearing ENABLE", 400, 1'b1);
    end
    write_reg(victim, CtrlRegEnable, 32'h3 & ~cleared);
    cleared_at = cycle;
    if (no_l2) begin
      note($sformatf("round %0d: leaf read of %h held from cycle %0d, released at cycle %0d", round,
                     sp.page_va[inflight[0]], rd_hold_cycle, cycle));
      rd_hold_on = 1'b0;
      ctrl_reserved[other][PortData1] = 1'b0;
      probe.push_back(inflight[0]);
    end
    note($sformatf("round %0d: ENABLE of tile %0d written to %h at cycle %0d, %s disabled", round, victim,
                   32'h3 & ~cleared, cleared_at, name));
    read_counter(victim, CtrlCountL2Hit, hits_before);
    read_counter(victim, CtrlCountPwcHitS, s_before);
    read_counter(victim, CtrlCountPwcHitG, g_before);
    read_counter(victim, CtrlCountWalk, walks_before);

    // Move the cached pages, point the region at a new leaf table, and invalidate them by ASID
    ptb.who = "store";
    foreach (stale[k]) begin
      sp.page_ppn[stale[k]] = data_ppn(Size4K);
      mem.store(sp.leaf_of(stale[k]), make_pte(sp.page_ppn[stale[k]], CtrlFlags | PteV, 2'd0));
    end
    slot = ptb.slot(TbSv39, sp.root, 1'b0, base + 64'h20_0000, 1);
    old_table = pte_ppn(mem.read(slot));
    new_table = ptb.alloc(1, 1);
    for (int i = 0; i < 512; i++) mem.store((new_table << 12) + 8 * i, mem.read((old_table << 12) + 8 * i));
    foreach (region_pages[k]) begin
      longint unsigned entry = (new_table << 12) + 8 * index_of(TbSv39, sp.page_va[region_pages[k]], 0);
      sp.page_ppn[region_pages[k]] = data_ppn(Size4K);
      mem.store(entry, make_pte(sp.page_ppn[region_pages[k]], CtrlFlags | PteV, 2'd0));
    end
    mem.store(slot, make_pte(new_table, PteV, 2'd0));
    note($sformatf("round %0d: %0d pages moved and the region's leaf table replaced, global invalidate of ASID %h",
                   round, moved.size(), sp.asid));
    cmd_q[other].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, sp.asid, '0));

    // Walk the probes while disabled
    if (no_l2) begin
      foreach (probe[k]) begin
        if (probe[k] != inflight[0]) lookup(other, PortData0, make_req(sp.addr_in(probe[k]), AccLoad, PrivS, sp.ctx()));
      end
    end
    if (no_pwc) lookup(other, PortData0, make_req(sp.addr_in(walk_probe[0]), AccLoad, PrivS, sp.ctx()));
    wait_complete("global invalidate with the enables cleared", other, 1'b1, FailLimit, done);
    if (done) expect_status("global invalidate with the enables cleared", other, cmd_status[other], StatusOk);
    step(3000);

    // Stop the traffic and read the counters before the enables are set again
    ctrl_feed_stop("traffic with the enables cleared");
    read_counter(victim, CtrlCountL2Hit, hits_after);
    read_counter(victim, CtrlCountPwcHitS, s_after);
    read_counter(victim, CtrlCountPwcHitG, g_after);
    read_counter(victim, CtrlCountWalk, walks_after);
    note($sformatf("round %0d: tile %0d from cycle %0d to %0d: %0d walks, %0d L2 hits, %0d and %0d walk cache hits",
                   round, victim, cleared_at, cycle, walks_after - walks_before, hits_after - hits_before,
                   s_after - s_before, g_after - g_before));
    ctrl_check(walks_after > walks_before, "walks with the enables cleared",
               $sformatf("walks on tile %0d", victim), $sformatf("%0d walks", walks_after - walks_before));
    if (no_l2) begin
      ctrl_check(hits_after == hits_before, "L2 hit with ENABLE.L2 clear",
                 $sformatf("L2_HIT of tile %0d unchanged from %0d", victim, hits_before),
                 $sformatf("%0d", hits_after));
    end
    if (no_pwc) begin
      ctrl_check(s_after == s_before && g_after == g_before, "walk cache hit with ENABLE.PWC clear",
                 $sformatf("PWC_HIT_S and PWC_HIT_G of tile %0d unchanged from %0d and %0d", victim, s_before,
                           g_before), $sformatf("%0d and %0d", s_after, g_after));
    end

    // Set the enables again on a quiet cluster
    write_reg(victim, CtrlRegEnable, 32'h3);
    expect_reg(victim, CtrlRegEnable, 32'h3, 1'b0, "ENABLE");
    note($sformatf("round %0d: ENABLE of tile %0d set again at cycle %0d", round, victim, cycle));

    // A probe walked while the slice was disabled misses, and hits once walked again
    if (no_l2) begin
      longint unsigned hits_refill;
      longint unsigned hits_again;
      read_counter(victim, CtrlCountL2Hit, hits_before);
      foreach (probe[k]) lookup(other, PortInst, make_req(sp.addr_in(probe[k]), AccExec, PrivS, sp.ctx()));
      wait_idle("probes of the slice after the enable");
      read_counter(victim, CtrlCountL2Hit, hits_refill);
      foreach (probe[k]) lookup(victim, PortInst, make_req(sp.addr_in(probe[k]), AccExec, PrivS, sp.ctx()));
      wait_idle("probes of the slice from its own tile");
      read_counter(victim, CtrlCountL2Hit, hits_again);
      ctrl_check(hits_refill == hits_before, "L2 fill with ENABLE.L2 clear",
                 $sformatf("no L2 hit on tile %0d for %0d pages walked only while the slice was disabled, one of them in flight at the write",
                           victim, probe.size()), $sformatf("%0d hits", hits_refill - hits_before));
      ctrl_check(hits_again >= hits_refill + probe.size(), "L2 hit after ENABLE.L2 is set",
                 $sformatf("at least %0d L2 hits on tile %0d for pages walked after the enable", probe.size(), victim),
                 $sformatf("%0d hits", hits_again - hits_refill));
    end

    // A walk next to one made while the walk caches were disabled finds nothing cached, the walk after it does
    if (no_pwc) begin
      longint unsigned s_refill;
      longint unsigned s_again;
      read_counter(victim, CtrlCountPwcHitS, s_before);
      lookup(other, PortInst, make_req(sp.addr_in(walk_probe[1]), AccExec, PrivS, sp.ctx()));
      wait_idle("walk cache probe after the enable");
      read_counter(victim, CtrlCountPwcHitS, s_refill);
      lookup(other, PortInst, make_req(sp.addr_in(walk_probe[2]), AccExec, PrivS, sp.ctx()));
      wait_idle("second walk cache probe after the enable");
      read_counter(victim, CtrlCountPwcHitS, s_again);
      ctrl_check(s_refill == s_before, "walk cache fill with ENABLE.PWC clear",
                 $sformatf("no PWC_HIT_S on tile %0d for a walk in a gigabyte walked only while the walk caches were disabled",
                           victim), $sformatf("%0d hits", s_refill - s_before));
      ctrl_check(s_again > s_refill, "walk cache hit after ENABLE.PWC is set",
                 $sformatf("a PWC_HIT_S on tile %0d for a walk in the same 2 MiB region after the enable", victim),
                 $sformatf("%0d hits", s_again - s_refill));
    end

    // No invalidated translation returns from the slice or the walk caches
    ctrl_expect_frames(sp, moved, $sformatf("of moved pages after the %s enable is set", name));
  endtask

  task automatic test_ctrl_enable_traffic();
    wren_tb_space traffic[$];
    logic [31:0] cleared [3] = '{CtrlEnableL2, CtrlEnablePwc, CtrlEnableL2 | CtrlEnablePwc};
    traffic.push_back(random_space(TbSv39, 16'h3c1, 256, 1'b1));
    traffic.push_back(random_space(TbSv48, 16'h3c2, 128, 1'b1));
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 20;
      rd_lat_max[t] = 120;
    end
    wait_drain();
    foreach (cleared[round]) ctrl_enable_round(round, cleared[round], traffic);
    ctrl_check(lookups_accepted == lookups_answered, "every lookup answered once",
               $sformatf("%0d answers", lookups_accepted), $sformatf("%0d", lookups_answered));
  endtask

  // Miss timeout, retry limit and restart limit written during traffic

  // Ring flits that show the hold: acknowledgements and releases reaching tile 0, and held answers
  typedef struct {
    longint unsigned cycle;
    logic [EpochWidth-1:0] epoch;
    bit hold;
  } ctrl_ack_t;

  bit ctrl_tap_on = 1'b0;
  int ctrl_home = -1;
  int ctrl_requester = -1;
  ctrl_ack_t ctrl_acks[$];
  int unsigned ctrl_counts_seen;
  int unsigned ctrl_releases_seen;
  int unsigned ctrl_held_answers;

  always @(posedge clk_i) begin
    if (ctrl_tap_on && ctrl_home > 0) begin
      wren_ring_flits_t flits;
      flits = tb_top.ring_flits[NumTiles - 1];
      if (flits.inv_valid && flits.inv.msg == InvAck && int'(flits.inv.src) == ctrl_home) begin
        ctrl_ack_t ack;
        ack.cycle = cycle;
        ack.epoch = flits.inv.epoch;
        ack.hold = flits.inv.hold;
        ctrl_acks.push_back(ack);
      end
      if (flits.inv_valid && flits.inv.msg == InvRelease) begin
        if (flits.inv.hold && int'(flits.inv.src) == ctrl_home) ctrl_counts_seen++;
        if (!flits.inv.hold && int'(flits.inv.src) == ctrl_requester) ctrl_releases_seen++;
      end
      flits = tb_top.ring_flits[ctrl_home];
      if (flits.rsp_valid && int'(flits.rsp.dst) == ctrl_requester && flits.rsp.rsp.hold) ctrl_held_answers++;
    end
  end

  // First request of the held miss to reach its home over the ring
  int ctrl_request_home = -1;
  int ctrl_request_tile = -1;
  longint unsigned ctrl_request_cycle;

  always @(posedge clk_i) begin
    if (watch_on && ctrl_request_home >= 0 && ctrl_request_cycle == 0) begin
      wren_ring_flits_t flits;
      flits = tb_top.ring_flits[(ctrl_request_home + NumTiles - 1) % NumTiles];
      if (flits.req_valid && int'(flits.req.dst) == ctrl_request_home && flits.req.req.vpn == watch_vpn &&
          int'(flits.req.req.requester.tile) == ctrl_request_tile) begin
        ctrl_request_cycle = cycle;
      end
    end
  end

  // Bound of the response of a lookup accepted under one miss timeout and retry limit
  function automatic longint unsigned ctrl_bound(longint unsigned retries, longint unsigned timeout);
    longint unsigned remote_tokens = Cfg.mtq_entries / Cfg.num_tiles;
    longint unsigned own_tokens = Cfg.mtq_entries - (Cfg.num_tiles - 1) * remote_tokens;
    longint unsigned cap = (own_tokens < remote_tokens) ? own_tokens : remote_tokens;
    longint unsigned entries = Cfg.l1i_miss_entries + Cfg.l1d_miss_entries;
    return (entries + cap - 1) / cap * ((retries + 1) * timeout + 64);
  endfunction

  // Look a page up with its leaf read held, and return once the read is held
  task automatic ctrl_held_lookup(int tile, wren_tb_space sp, int index, output longint unsigned accepted,
                                  output int logged);
    longint unsigned start = cycle;
    logged = done_log[tile][PortData0].size();
    rd_hold_addr = sp.leaf_of(index);
    rd_hold_seen = 0;
    rd_hold_on = 1'b1;
    watch_vpn = sp.page_va[index][49:12];
    ctrl_request_home = home_of(sp.page_va[index], '0);
    ctrl_request_tile = tile;
    ctrl_request_cycle = 0;
    for (int t = 0; t < NumTiles; t++) watch_reqs[t] = '{0, 0};
    watch_on = 1'b1;
    lookup(tile, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    accepted = 0;
    while (cycle < start + 2000 && (rd_hold_seen == 0 || accepted == 0)) begin
      if (accepted == 0 && outstanding[tile][PortData0] > 0) accepted = cycle;
      step(1);
    end
    expect_reached(rd_hold_seen > 0, $sformatf("the leaf read of %h", sp.page_va[index]), 2000);
    note($sformatf("tile %0d: lookup of %h accepted near cycle %0d, leaf read held from cycle %0d", tile,
                   sp.page_va[index], accepted, rd_hold_cycle));
  endtask

  // The one logged answer of a held lookup, after its walk has been released and has finished
  task automatic ctrl_held_answer(int tile, wren_tb_space sp, int index, int logged, longint unsigned limit,
                                  output lookup_done_t entry, output bit ok);
    longint unsigned start = cycle;
    while (done_log[tile][PortData0].size() == logged && cycle < start + limit) step(1);
    rd_hold_on = 1'b0;
    step(Cfg.mem_latency_bound);
    watch_on = 1'b0;
    ok = done_log[tile][PortData0].size() == logged + 1;
    ctrl_check(ok, "held miss answered once", $sformatf("one answer for %h on tile %0d port D0", sp.page_va[index],
                                                           tile), $sformatf("%0d answers", done_log[tile][PortData0].size() - logged));
    if (ok) entry = done_log[tile][PortData0][logged];
  endtask

  // Check the miss retry records of the requester against the access faults it answered, then clear them
  task automatic ctrl_check_retry_records(int requester, string what);
    int unsigned faults [2] = '{0, 0};
    int records [2] = '{RecordMissRetryI, RecordMissRetryD};
    string names [2] = '{"MISS_RETRY_I", "MISS_RETRY_D"};
    for (int p = 0; p < NumPorts; p++) begin
      foreach (done_log[requester][p][n]) begin
        if (done_log[requester][p][n].rsp.fault == FaultAccess) faults[(p == PortInst) ? 0 : 1]++;
      end
    end
    for (int k = 0; k < 2; k++) begin
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] want = (faults[k] == 0) ? 32'h0 :
                          ((32'(faults[k] > 65535 ? 65535 : faults[k]) << 16) | ((faults[k] > 1) ? 32'h8 : 32'h0) |
                           (32'h3 << 1) | 32'h1);
      read_reg(requester, 12'(12'h100 + 8 * records[k]), status);
      read_reg(requester, 12'(12'h104 + 8 * records[k]), info);
      note($sformatf("%s: tile %0d %s %h, information %h, %0d access faults answered", what, requester, names[k],
                     status, info, faults[k]));
      ctrl_check(status == want, "miss retry record",
                 $sformatf("%s of tile %0d at %h for %0d access faults %s", names[k], requester, want, faults[k], what),
                 $sformatf("%h", status));
      if (status[0]) write_reg(requester, 12'(12'h100 + 8 * records[k]), 32'h1);
    end
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] status;
      if (t == requester) continue;
      read_reg(t, 12'h080, status);
      ctrl_check(status[RecordMissRetryD:RecordMissRetryI] == 2'b00, "miss retry record of another tile",
                 $sformatf("no miss retry record on tile %0d %s", t, what), $sformatf("RAS_STATUS %h", status));
    end
  endtask

  // A lower miss timeout and retry limit written while misses wait
  task automatic ctrl_miss_part(wren_tb_space traffic[$]);
    wren_tb_space sp = new(TbSv39, 16'h3e3);
    int requester = NumTiles - 1;
    int home = 0;
    int held[$];
    longint unsigned reissue_within = 64 + 4 * NumTiles;
    longint unsigned short_limit = (CtrlRetries + 1) * CtrlTimeout;
    logic [31:0] short_ctrl = (32'(CtrlRetries) << 16) | 32'(CtrlTimeout);
    logic [31:0] one_retry_ctrl = (32'h1 << 16) | 32'(CtrlTimeout);
    logic [31:0] at_once_ctrl = 32'(CtrlTimeout);
    longint unsigned accepted;
    longint unsigned written;
    int logged;
    longint unsigned bound = ctrl_bound(CtrlRetries, CtrlTimeout);
    int unsigned requests;
    int unsigned checked = 0;
    lookup_done_t entry;
    bit ok;
    place(sp);
    for (int i = 0; i < 256 && held.size() < 4; i++) begin
      int index = sp.add_next(data_ppn(Size4K), Size4K, CtrlFlags, 2'd0);
      if (home_of(sp.page_va[index], '0) == home) held.push_back(index);
    end
    if (held.size() < 4 || requester == home) begin
      fail($sformatf("no four pages homed on tile %0d for tile %0d", home, requester));
      return;
    end
    log_done = 1'b1;
    clear_logs();
    ctrl_reserved[requester][PortData0] = 1'b1;
    ctrl_feed_start(traffic);
    step(300);

    // Lower the timeout and the retry limit while a miss waits for a held read
    note($sformatf("tile %0d: miss on %h with its leaf read held, then MISS_CTRL written to %h", requester,
                   sp.page_va[held[0]], short_ctrl));
    ctrl_held_lookup(requester, sp, held[0], accepted, logged);
    while (cycle < rd_hold_cycle + 450) step(1);
    requests = watch_reqs[requester][1];
    write_reg(requester, CtrlRegMiss, short_ctrl);
    written = cycle;
    model.retry_limit[requester] = short_limit;
    while (watch_reqs[requester][1] == requests && cycle < written + reissue_within) step(1);
    ctrl_check(watch_reqs[requester][1] > requests, "reissue at the new miss timeout",
               $sformatf("a new request from tile %0d for %h at tile %0d within %0d cycles of the write at cycle %0d, the miss having waited %0d cycles",
                         requester, sp.page_va[held[0]], home, reissue_within, written, written - accepted),
               (watch_reqs[requester][1] > requests) ? $sformatf("one at cycle %0d", cycle) : "none");
    while (cycle < written + CtrlTimeout + CtrlTimeout / 2) step(1);
    note($sformatf("tile %0d: %0d requests for %h reached tile %0d, read released at cycle %0d", requester,
                   watch_reqs[requester][1], sp.page_va[held[0]], home, cycle));
    rd_hold_on = 1'b0;
    ctrl_held_answer(requester, sp, held[0], logged, 4000, entry, ok);
    if (ok) begin
      ctrl_check(entry.rsp.fault == FaultNone && longint'(entry.rsp.ppn) == sp.page_ppn[held[0]],
                 "reissued miss answered with its translation", $sformatf("{ok ppn %h}", sp.page_ppn[held[0]]),
                 rsp_text(entry.rsp));
    end

    // A miss that waits for a held read past the new limit ends with an access fault
    note($sformatf("tile %0d: miss on %h with its leaf read held past the retry limit of %0d cycles", requester,
                   sp.page_va[held[1]], short_limit));
    ctrl_held_lookup(requester, sp, held[1], accepted, logged);
    ctrl_held_answer(requester, sp, held[1], logged, short_limit + 400, entry, ok);

    // The timeout stands still only while the miss waits for an admission token, which it holds once its
    // request reaches the home
    if (ok) begin
      longint unsigned taken = entry.answered - entry.accepted;
      ctrl_check(entry.rsp.fault == FaultAccess && taken >= short_limit && ctrl_request_cycle != 0 &&
                 entry.answered <= ctrl_request_cycle + short_limit + 64, "access fault at the new retry limit",
                 $sformatf("{access-fault} from %0d cycles after acceptance at cycle %0d to %0d cycles after the request reached tile %0d at cycle %0d",
                           short_limit, entry.accepted, short_limit + 64, home, ctrl_request_cycle),
                 $sformatf("%s at cycle %0d, %0d cycles after acceptance", rsp_text(entry.rsp), entry.answered, taken));
    end

    // Check every answer of the requester accepted under the new values against their bound
    for (int p = 0; p < NumPorts; p++) begin
      foreach (done_log[requester][p][n]) begin
        lookup_done_t answer = done_log[requester][p][n];
        if (answer.accepted < written) continue;
        checked++;
        ctrl_check(answer.answered - answer.accepted <= bound, "response bound at the new MISS_CTRL",
                   $sformatf("tile %0d port %s va %h answered within %0d cycles", requester, port_name(p),
                             answer.req.vaddr, bound), $sformatf("%0d cycles", answer.answered - answer.accepted));
      end
    end
    note($sformatf("tile %0d: %0d answers under MISS_CTRL %h checked against the bound of %0d cycles", requester,
                   checked, short_ctrl, bound));
    ctrl_feed_stop("traffic under the lower miss timeout");
    ctrl_check_retry_records(requester, "under the lower miss timeout");
    write_reg(requester, CtrlRegMiss, miss_ctrl_reset);
    model.retry_limit.delete(requester);
    clear_logs();

    // The expiry at once counts a retry, so with a limit of one the next expiry answers the miss
    ctrl_feed_start(traffic);
    step(300);
    note($sformatf("tile %0d: miss on %h with its leaf read held, then MISS_CTRL written to %h", requester,
                   sp.page_va[held[2]], one_retry_ctrl));
    ctrl_held_lookup(requester, sp, held[2], accepted, logged);
    while (cycle < rd_hold_cycle + 450) step(1);
    write_reg(requester, CtrlRegMiss, one_retry_ctrl);
    written = cycle;
    model.retry_limit[requester] = 2 * CtrlTimeout;
    ctrl_held_answer(requester, sp, held[2], logged, 600, entry, ok);
    if (ok) begin
      ctrl_check(entry.rsp.fault == FaultAccess && entry.answered + 4 >= written + CtrlTimeout &&
                 entry.answered <= written + CtrlTimeout + 64, "expiry at once counted as a retry",
                 $sformatf("{access-fault} from cycle %0d to %0d, one timeout after the write ended at cycle %0d",
                           written + CtrlTimeout - 4, written + CtrlTimeout + 64, written),
                 $sformatf("%s at cycle %0d", rsp_text(entry.rsp), entry.answered));
    end
    write_reg(requester, CtrlRegMiss, miss_ctrl_reset);
    step(300);

    // A retry limit of zero answers a miss that has waited past the new timeout at once
    note($sformatf("tile %0d: miss on %h with its leaf read held, then MISS_CTRL written to %h", requester,
                   sp.page_va[held[3]], at_once_ctrl));
    ctrl_held_lookup(requester, sp, held[3], accepted, logged);
    while (cycle < rd_hold_cycle + 450) step(1);
    write_reg(requester, CtrlRegMiss, at_once_ctrl);
    written = cycle;
    model.retry_limit[requester] = CtrlTimeout;
    ctrl_held_answer(requester, sp, held[3], logged, 400, entry, ok);
    if (ok) begin
      ctrl_check(entry.rsp.fault == FaultAccess && entry.answered <= written + 64 &&
                 entry.answered - entry.accepted >= CtrlTimeout, "access fault at once at retry limit zero",
                 $sformatf("{access-fault} by cycle %0d, the write having ended at cycle %0d", written + 64, written),
                 $sformatf("%s at cycle %0d", rsp_text(entry.rsp), entry.answered));
    end
    ctrl_feed_stop("traffic under retry limits of one and zero");
    ctrl_check_retry_records(requester, "under retry limits of one and zero");
    write_reg(requester, CtrlRegMiss, miss_ctrl_reset);
    expect_reg(requester, CtrlRegMiss, miss_ctrl_reset, 1'b0, "MISS_CTRL");
    model.retry_limit.delete(requester);
    ctrl_reserved[requester][PortData0] = 1'b0;
    clear_logs();

    // Translation with the reset values
    ctrl_expect_frames(sp, held, "of the held pages after MISS_CTRL is restored");
  endtask

  // A lower restart limit written while a walk keeps being restarted
  task automatic ctrl_walk_part(wren_tb_space traffic[$]);
    logic [AsidWidth-1:0] asid = 16'h3e4;
    wren_tb_space sp = new(TbSv39, asid);
    int home = NumTiles - 1;
    int requester = (NumTiles > 2) ? 2 : 0;
    int walked = -1;
    int others[$];
    int asks_before = 0;
    int first_after;
    longint unsigned written;
    longint unsigned start;
    logic [31:0] status;
    logic [31:0] info;
    bit done;
    string seen;
    place(sp);
    for (int i = 0; i < 256 && (walked < 0 || others.size() < 8); i++) begin
      int index = sp.add_next(data_ppn(Size4K), Size4K, CtrlFlags, 2'd0);
      if (walked < 0 && home_of(sp.page_va[index], '0) == home) walked = index;
      else if (others.size() < 8) others.push_back(index);
    end
    if (walked < 0) begin
      fail($sformatf("no page homed on tile %0d", home));
      return;
    end

    // Slow the home's reads past the time between fences, and keep other traffic away from its slice
    rd_lat_min[home] = 700;
    rd_lat_max[home] = 1000;
    ctrl_avoid_home = home;
    ctrl_reserved[requester][PortData0] = 1'b1;
    ctrl_feed_start(traffic);
    step(Cfg.mem_latency_bound + 200);
    log_done = 1'b1;
    clear_logs();
    ctrl_home = home;
    ctrl_requester = requester;
    ctrl_acks.delete();
    ctrl_counts_seen = 0;
    ctrl_releases_seen = 0;
    ctrl_held_answers = 0;
    ctrl_tap_on = 1'b1;

    // Restart the walk three times under the reset restart limit
    note($sformatf("tile %0d: cold walk of %h for tile %0d, three ASID fences from tile 0 under restart limit %0d",
                   home, sp.page_va[walked], requester, Cfg.walk_restart_limit));
    lookup(requester, PortData0, make_req(sp.addr_in(walked), AccLoad, PrivS, sp.ctx()));
    step(300);
    for (int n = 0; n < 3; n++) begin
      fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
      wait_complete("ASID fence under the reset restart limit", 0, 1'b0, FailLimit, done);
      if (done) expect_status("ASID fence under the reset restart limit", 0, fence_status[0], StatusOk);
      step(1100);
    end
    foreach (ctrl_acks[k]) if (ctrl_acks[k].hold) asks_before++;
    ctrl_check(done_log[requester][PortData0].size() == 0, "walk in flight at the WALK_CTRL write",
               $sformatf("no answer yet for %h", sp.page_va[walked]),
               $sformatf("%0d answers", done_log[requester][PortData0].size()));
    ctrl_check(ctrl_acks.size() >= 3 && asks_before == 0, "no hold below the restart limit",
               $sformatf("at least 3 acknowledgements of tile %0d, none asking for a hold", home),
               $sformatf("%0d acknowledgements, %0d asking", ctrl_acks.size(), asks_before));

    // Lower the limit below the restarts made, then fence once more
    write_reg(home, CtrlRegWalk, 32'(CtrlRestartLimit));
    written = cycle;
    first_after = ctrl_acks.size();
    note($sformatf("tile %0d: WALK_CTRL written to %0d at cycle %0d, one more ASID fence", home, CtrlRestartLimit,
                   written));
    fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
    wait_complete("ASID fence at the new restart limit", 0, 1'b0, FailLimit, done);
    if (done) expect_status("ASID fence at the new restart limit", 0, fence_status[0], StatusOk);
    seen = (ctrl_acks.size() > first_after) ?
           $sformatf("epoch %h hold %0d at cycle %0d", ctrl_acks[first_after].epoch, ctrl_acks[first_after].hold,
                     ctrl_acks[first_after].cycle) : "none";
    ctrl_check(ctrl_acks.size() > first_after && ctrl_acks[first_after].hold, "hold at the new restart limit",
               $sformatf("tile %0d's acknowledgement of the next broadcast asking for a hold", home), seen);

    // The next fence waits for the held walk's releases
    fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
    start = cycle;
    while (done_log[requester][PortData0].size() == 0 && cycle < start + 20000) step(1);
    wait_complete("ASID fence after the hold", 0, 1'b0, FailLimit, done);
    if (done) expect_status("ASID fence after the hold", 0, fence_status[0], StatusOk);
    step(200);
    ctrl_check(done_log[requester][PortData0].size() == 1 && done_log[requester][PortData0][0].rsp.fault == FaultNone &&
               longint'(done_log[requester][PortData0][0].rsp.ppn) == sp.page_ppn[walked],
               "held walk answered once", $sformatf("one answer {ok ppn %h} within 20000 cycles", sp.page_ppn[walked]),
               (done_log[requester][PortData0].size() == 0) ? "none" :
               $sformatf("%0d answers, the first %s", done_log[requester][PortData0].size(),
                         rsp_text(done_log[requester][PortData0][0].rsp)));
    ctrl_check(ctrl_held_answers > 0, "held answer",
               $sformatf("an answer with the hold bit from tile %0d to tile %0d", home, requester),
               $sformatf("%0d", ctrl_held_answers));
    ctrl_check(ctrl_counts_seen > 0 && (requester == 0 || ctrl_releases_seen > 0), "releases of the hold",
               $sformatf("a count from tile %0d%s", home,
                         (requester == 0) ? "" : $sformatf(" and a release from tile %0d", requester)),
               $sformatf("%0d counts, %0d releases", ctrl_counts_seen, ctrl_releases_seen));
    read_reg(0, 12'(12'h100 + 8 * int'(ErrInvRetry)), status);
    read_reg(0, 12'(12'h104 + 8 * int'(ErrInvRetry)), info);
    ctrl_check(!(status[0] && info[3]), "hold ended at its releases", "no hold ended at its limit on tile 0",
               $sformatf("INV_RETRY %h, information %h", status, info));
    if (status[0]) write_reg(0, 12'(12'h100 + 8 * int'(ErrInvRetry)), 32'h1);
    ctrl_tap_on = 1'b0;

    // Restore the limit and the memory, and translate as usual
    ctrl_feed_stop("traffic after the hold");
    rd_lat_min[home] = 20;
    rd_lat_max[home] = 60;
    ctrl_avoid_home = -1;
    ctrl_reserved[requester][PortData0] = 1'b0;
    write_reg(home, CtrlRegWalk, 32'(Cfg.walk_restart_limit));
    expect_reg(home, CtrlRegWalk, 32'(Cfg.walk_restart_limit), 1'b0, "WALK_CTRL");
    others.push_back(walked);
    ctrl_expect_frames(sp, others, "after WALK_CTRL is restored");
  endtask

  task automatic test_ctrl_miss_walk_traffic();
    wren_tb_space traffic[$];
    traffic.push_back(random_space(TbSv39, 16'h3e1, 128, 1'b1));
    traffic.push_back(random_space(TbSv48, 16'h3e2, 64, 1'b1));
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 20;
      rd_lat_max[t] = 60;
    end
    wait_drain();
    ctrl_miss_part(traffic);
    ctrl_walk_part(traffic);
    ctrl_check(lookups_accepted == lookups_answered, "every lookup answered once",
               $sformatf("%0d answers", lookups_accepted), $sformatf("%0d", lookups_answered));
  endtask
