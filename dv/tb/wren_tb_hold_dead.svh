// Dead tile and slow nested walks under a fence stream

  // One lookup of these tests and the frame it translates to
  typedef struct {
    int tile;
    int port;
    logic [63:0] va;
    int home;
    string group;
    longint unsigned ppn;
    bit must_translate;
    string check;
  } dead_lookup_t;

  localparam int unsigned DeadMissTimeout = 16384;
  localparam int unsigned DeadMissRetries = 3;
  localparam int unsigned DeadExtraMisses = 2;
  localparam int unsigned DeadSliceMisses = 4;
  localparam int unsigned DeadReadMin = 700;
  localparam int unsigned DeadReadMax = 1000;
  localparam longint unsigned RootRegionPage = 64'h800_0000;

  longint unsigned stream_done_seen[MaxTiles];
  int unsigned stream_failed;
  int unsigned stream_ok;
  int unsigned dead_faults[MaxTiles][2];
  bit access_watch_on = 1'b0;
  longint unsigned access_last_open[MaxTiles];
  bit release_watch_on = 1'b0;
  longint unsigned release_watch_count;
  logic [EpochWidth-1:0] release_epochs[$];

  // Note the last cycle in which each tile's memory port had an access open
  always @(posedge clk_i) begin
    if (access_watch_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (axi_reads_open[t] != 0 || axi_writes_open[t] != 0) access_last_open[t] = cycle;
      end
    end
  end

  // Note the epoch of every release that reaches tile 0
  always @(negedge clk_i) begin
    if (release_watch_on && inv_seen_count[0][int'(InvRelease)] != release_watch_count) begin
      release_watch_count = inv_seen_count[0][int'(InvRelease)];
      release_epochs.push_back(inv_seen_epoch[0][int'(InvRelease)]);
    end
  end

  // Start counting the answers of every fence port
  function automatic void stream_start();
    for (int t = 0; t < NumTiles; t++) stream_done_seen[t] = fence_done_cycle[t];
    stream_failed = 0;
    stream_ok = 0;
  endfunction

  // Count the fence answers since the last call by status
  function automatic void stream_count();
    for (int t = 0; t < NumTiles; t++) begin
      if (fence_done_cycle[t] != stream_done_seen[t]) begin
        stream_done_seen[t] = fence_done_cycle[t];
        if (fence_status[t] == StatusFailed) stream_failed++;
        else stream_ok++;
      end
    end
  endfunction

  // Keep an HFENCE.GVMA of one guest queued at every fence port. A fence by VMID also cleans the guest's
  // G-stage entries in the walk caches, so every walk it marks starts again from its first access.
  function automatic void stream_feed(logic [VmidWidth-1:0] vmid);
    stream_count();
    for (int t = 0; t < NumTiles; t++) begin
      if (fence_q[t].size() == 0 && !fence_busy[t]) begin
        fence_q[t].push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, vmid));
      end
    end
  endfunction

  // Let the fences in progress complete and count their answers
  task automatic stream_drain(string what);
    bit busy = 1'b1;
    longint unsigned start = cycle;
    while (busy && cycle - start < longint'(FailLimit)) begin
      busy = 1'b0;
      for (int t = 0; t < NumTiles; t++) if (fence_q[t].size() != 0 || fence_busy[t]) busy = 1'b1;
      stream_count();
      if (busy) step(1);
    end
    if (busy) fail($sformatf("fences of %s still in progress after %0d cycles", what, FailLimit), "shootdown hang");
    else pass_check();
  endtask

  function automatic bit lookups_idle();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (lookup_q[t][p].size() > 0 || outstanding[t][p] > 0 || presenting[t][p]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Response bound of the interface specification at a programmed miss timeout and retry limit
  function automatic longint unsigned programmed_bound(int unsigned timeout, int unsigned retries);
    wren_cfg_t cfg = Cfg;
    cfg.miss_timeout = timeout;
    cfg.miss_retries = retries;
    return longint'(response_bound(cfg));
  endfunction

  // Queue one guest lookup and list it with the frame it translates to
  function automatic void dead_issue(ref dead_lookup_t items[$], input int tile, int port, logic [63:0] va, int home,
                                     string group, longint unsigned ppn, bit must_translate, string check,
                                     wren_ctx_t ctx);
    dead_lookup_t item;
    wren_access_e access = (port == PortInst) ? AccExec : ((port == PortData1) ? AccStore : AccLoad);
    item.tile = tile;
    item.port = port;
    item.va = va;
    item.home = home;
    item.group = group;
    item.ppn = ppn;
    item.must_translate = must_translate;
    item.check = check;
    lookup(tile, port, guest_req(va, access, ctx));
    items.push_back(item);
  endfunction

  function automatic int dead_open(dead_lookup_t items[$], string group);
    int open = 0;
    foreach (items[i]) begin
      bit found = 1'b0;
      if (items[i].group != group) continue;
      for (int k = 0; k < done_log[items[i].tile][items[i].port].size(); k++) begin
        if (done_log[items[i].tile][items[i].port][k].req.vaddr == items[i].va) found = 1'b1;
      end
      if (!found) open++;
    end
    return open;
  endfunction

  // Count the listed lookups of one group and home answered with an access fault at the retry limit
  function automatic int dead_faulted(dead_lookup_t items[$], string group, int home);
    int faulted = 0;
    foreach (items[i]) begin
      if (items[i].group != group || items[i].home != home) continue;
      for (int k = 0; k < done_log[items[i].tile][items[i].port].size(); k++) begin
        lookup_done_t entry = done_log[items[i].tile][items[i].port][k];
        if (entry.req.vaddr == items[i].va && entry.rsp.fault == FaultAccess &&
            entry.answered - entry.accepted >= miss_limit(items[i].tile)) begin
          faulted++;
        end
      end
    end
    return faulted;
  endfunction

  // Check that each listed lookup was answered once within the bound, with its frame or with an access
  // fault at its retry limit, and count the faults by tile and L1. A lookup that must translate fails its
  // own check when it gets the fault.
  task automatic dead_check(dead_lookup_t items[$], longint unsigned bound, string phase);
    int translated = 0;
    int faulted = 0;
    longint unsigned slowest = 0;
    foreach (items[i]) begin
      dead_lookup_t item = items[i];
      lookup_done_t entry;
      int answers = 0;
      longint unsigned taken;
      for (int k = 0; k < done_log[item.tile][item.port].size(); k++) begin
        if (done_log[item.tile][item.port][k].req.vaddr == item.va) begin
          answers++;
          entry = done_log[item.tile][item.port][k];
        end
      end
      if (answers != 1) begin
        fail($sformatf("%s: tile %0d port %s %s va %h homed on slice %0d logged %0d answers, expected one", phase,
                       item.tile, port_name(item.port), item.group, item.va, item.home, answers), "answers of a miss");
        continue;
      end
      pass_check();
      taken = entry.answered - entry.accepted;
      if (taken > slowest) slowest = taken;
      if (taken > bound) begin
        fail($sformatf("%s: tile %0d port %s %s va %h answered %0d cycles after acceptance, expected within the response bound of %0d",
                       phase, item.tile, port_name(item.port), item.group, item.va, taken, bound), "response bound");
      end else begin
        pass_check();
      end
      if (entry.rsp.fault == FaultNone) begin
        translated++;
        if (longint'(entry.rsp.ppn) != item.ppn) begin
          fail($sformatf("%s: tile %0d port %s %s va %h expected {ok ppn %h} seen %s", phase, item.tile,
                         port_name(item.port), item.group, item.va, item.ppn, rsp_text(entry.rsp)),
               "translation of a miss");
        end else begin
          pass_check();
        end
      end else if (entry.rsp.fault == FaultAccess && taken >= miss_limit(item.tile)) begin
        faulted++;
        dead_faults[item.tile][(item.port == PortInst) ? 0 : 1]++;
        if (item.must_translate) begin
          fail($sformatf("%s: tile %0d port %s %s va %h homed on slice %0d expected {ok ppn %h} seen %s at the retry limit, %0d cycles after acceptance",
                         phase, item.tile, port_name(item.port), item.group, item.va, item.home, item.ppn,
                         rsp_text(entry.rsp), taken), item.check);
        end else begin
          pass_check();
        end
      end else begin
        fail($sformatf("%s: tile %0d port %s %s va %h expected {ok ppn %h} or an access fault at the retry limit of %0d cycles, seen %s after %0d cycles",
                       phase, item.tile, port_name(item.port), item.group, item.va, item.ppn,
                       miss_limit(item.tile), rsp_text(entry.rsp), taken), "answer of a miss");
      end
    end
    note($sformatf("%s: %0d lookups, %0d translated, %0d access faults at the retry limit, slowest answer %0d cycles (bound %0d)",
                   phase, items.size(), translated, faulted, slowest, bound));
  endtask

  // Check that every access fault came with its fatal retry record, and that no other tile recorded one
  task automatic dead_check_retry_records();
    for (int t = 0; t < NumTiles; t++) begin
      for (int l1 = 0; l1 < 2; l1++) begin
        int record = (l1 == 0) ? RecordMissRetryI : RecordMissRetryD;
        string name = (l1 == 0) ? "MISS_RETRY_I" : "MISS_RETRY_D";
        logic [31:0] status;
        read_reg(t, 12'(12'h100 + 8 * record), status);
        if (dead_faults[t][l1] == 0 && status[0]) begin
          fail($sformatf("tile %0d %s record %h, expected none without an access fault", t, name, status),
               "miss retry record");
        end else if (dead_faults[t][l1] != 0 &&
                     (!status[0] || status[2:1] != 2'd3 || int'(status[31:16]) != dead_faults[t][l1])) begin
          fail($sformatf("tile %0d %s record %h, expected a fatal record with a count of %0d, one for each access fault",
                         t, name, status, dead_faults[t][l1]), "miss retry record");
        end else begin
          pass_check();
        end
      end
    end
  endtask

  // Tile 0's fatal shootdown record must name the silent tile and count every failed fence, and no slot of
  // another tile may have given up
  task automatic dead_check_sdn_records(int silent);
    logic [31:0] status;
    logic [31:0] info;
    int unsigned want = (stream_failed > 65535) ? 65535 : stream_failed;
    read_reg(0, RegSdnFatalStatus, status);
    read_reg(0, RegSdnFatalInfo, info);
    note($sformatf("tile 0 SDN_FATAL record %h, information %h, after %0d failed fences", status, info, stream_failed));
    if (!status[0] || status[2:1] != 2'd3 || info[NumTiles-1:0] != (NumTiles)'(1 << silent) ||
        int'(status[31:16]) < want) begin
      fail($sformatf("tile 0 SDN_FATAL record %h information %h, expected a fatal record naming tile %0d alone with a count of at least %0d",
                     status, info, silent, want), "failed broadcast record");
    end else begin
      pass_check();
    end
    for (int t = 1; t < NumTiles; t++) begin
      read_reg(t, RegSdnFatalStatus, status);
      read_reg(t, RegSdnFatalInfo, info);
      if (status[0]) begin
        fail($sformatf("tile %0d SDN_FATAL record %h information %h, expected none because no slot gives up", t, status,
                       info), "slot give-up");
      end else begin
        pass_check();
      end
    end
  endtask

  // Nested walks of one guest fill the walkers of slice 0 while every tile fences that guest and the last tile
  // never acknowledges. Misses of another guest to that slice, and to the other slices, then run under the
  // stream until every lookup is answered. The slice must recover once the stream ends.
  task automatic test_hold_dead_tile_slice();
    logic [VmidWidth-1:0] vmid = 14'h3;
    logic [AsidWidth-1:0] asid = 16'h9;
    logic [VmidWidth-1:0] other_vmid = 14'h5;
    int silent = NumTiles - 1;
    int slice = 0;
    int fenced_misses = Cfg.walkers + DeadExtraMisses;
    longint unsigned bound = programmed_bound(DeadMissTimeout, DeadMissRetries);
    longint unsigned limit = longint'(DeadMissRetries + 1) * DeadMissTimeout;
    longint unsigned fenced_root = ptb.new_root(TbSv48x4);
    longint unsigned other_root;
    longint unsigned fenced_vs;
    longint unsigned other_vs;
    wren_ctx_t fenced_ctx;
    wren_ctx_t other_ctx;
    logic [63:0] fenced_va[$];
    longint unsigned fenced_ppn[$];
    logic [63:0] other_va[MaxTiles][$];
    longint unsigned other_ppn[MaxTiles][$];
    dead_lookup_t items[$];
    dead_lookup_t after[$];
    longint unsigned start;
    longint unsigned reads;
    int open;
    int next;
    int starved;
    bit answered;
    bit done;

    // Map the fenced guest's pages homed on the slice, Sv48 over Sv48x4
    ptb.set_guest(TbSv48x4, fenced_root);
    fenced_vs = ptb.new_guest_root();
    for (int i = 0; i < 32 * NumTiles && fenced_va.size() < fenced_misses + 2; i++) begin
      logic [63:0] va = 64'h10_0000_0000 + 64'(i) * 64'h4000_0000;
      logic [63:0] page = 64'h100000 + 64'(i) * 64'h200;
      longint unsigned frame;
      if (home_of(va, vmid) != slice) continue;
      frame = data_ppn(Size4K);
      ptb.map(TbSv48, fenced_vs, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv48x4, fenced_root, 1'b0, page << 12, frame, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
      fenced_va.push_back(va);
      fenced_ppn.push_back(frame);
    end

    // Map the other guest's pages on every slice, Sv39 over Sv39x4
    other_root = ptb.new_root(TbSv39x4);
    ptb.set_guest(TbSv39x4, other_root);
    other_vs = ptb.new_guest_root();
    for (int i = 0; i < 64 * NumTiles; i++) begin
      logic [63:0] va = 64'h4000_0000 + 64'(i) * 64'h20_0000;
      logic [63:0] page = 64'h300000 + 64'(i) * 64'h200;
      int home = home_of(va, other_vmid);
      longint unsigned frame;
      if (other_va[home].size() >= NumTiles + DeadSliceMisses + 2) continue;
      frame = data_ppn(Size4K);
      ptb.map(TbSv39, other_vs, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, other_root, 1'b0, page << 12, frame, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
      other_va[home].push_back(va);
      other_ppn[home].push_back(frame);
    end
    if (fenced_va.size() < fenced_misses + 2) begin
      fail($sformatf("only %0d pages of VMID %h homed on slice %0d", fenced_va.size(), vmid, slice));
      return;
    end
    for (int s = 0; s < NumTiles; s++) begin
      if (other_va[s].size() < NumTiles + DeadSliceMisses + 2) begin
        fail($sformatf("only %0d pages of VMID %h homed on slice %0d", other_va[s].size(), other_vmid, s));
        return;
      end
    end
    count_lo = ptb.slot(TbSv48, fenced_vs, 1'b1, fenced_va[0], 3);
    count_hi = count_lo + 8;
    fenced_ctx = nested_ctx(TbSv48, TbSv48x4, fenced_vs, fenced_root, vmid);
    other_ctx = nested_ctx(TbSv39, TbSv39x4, other_vs, other_root, other_vmid);
    fenced_ctx.vsatp_asid = asid;

    // Slow the reads, and scale the miss timing down
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = DeadReadMin;
      rd_lat_max[t] = DeadReadMax;
    end
    watchdog_limit = 400000 + bound;
    wait_drain();
    note($sformatf("SDN_CTRL at its reset value, so that a failed broadcast and its catch-up take about %0d cycles against a nested walk of 24 reads in %0d to %0d cycles",
                   2 * (Cfg.sdn_retries + 1) * Cfg.sdn_timeout, DeadReadMin, DeadReadMax));
    note($sformatf("MISS_CTRL timeout %0d and %0d retries on every tile, a retry limit of %0d cycles and a response bound of %0d",
                   DeadMissTimeout, DeadMissRetries, limit, bound));
    for (int t = 0; t < NumTiles; t++) write_reg(t, 12'h040, (32'(DeadMissRetries) << 16) | 32'(DeadMissTimeout));
    clear_records();
    for (int t = 0; t < NumTiles; t++) dead_faults[t] = '{0, 0};
    log_done = 1'b1;
    clear_logs();

    // Silence the last tile and start the stream
    note($sformatf("acknowledgements of tile %0d dropped, fences of VMID %h looping from every tile", silent, vmid));
    inv_drop[silent][InvAck] = 1'b1;
    allow_failed_status = 1'b1;
    stream_start();
    start = cycle;
    while (stream_failed == 0 && cycle - start < longint'(FailLimit)) begin
      stream_feed(vmid);
      step(1);
    end
    expect_reached(stream_failed > 0, "a failed fence", FailLimit);
    note($sformatf("first fence failed after %0d cycles", cycle - start));

    // Fill the slice's walkers with nested walks of the fenced guest
    start = cycle;
    reads = range_reads[slice];
    for (int k = 0; k < fenced_misses; k++) begin
      dead_issue(items, NumTiles - 1 - k % NumTiles, k % NumPorts, fenced_va[k] + 64'h40, slice, "fenced", fenced_ppn[k],
                 1'b0, "", fenced_ctx);
    end
    while (cycle - start < 4 * DeadReadMax) begin
      stream_feed(vmid);
      step(1);
    end
    open = dead_open(items, "fenced");
    note($sformatf("%0d of %0d fenced misses homed on slice %0d open after %0d cycles", open, fenced_misses, slice,
                   cycle - start));
    expect_reached(open >= int'(Cfg.walkers), $sformatf("%0d open fenced misses to fill the walkers", Cfg.walkers),
                   4 * DeadReadMax);

    // Miss the other guest on the filled slice from healthy tiles, and on every other slice from every tile
    for (int k = 0; k < DeadSliceMisses; k++) begin
      dead_issue(items, k % (NumTiles - 1), (k + 1) % NumPorts, other_va[slice][k] + 64'h48, slice, "unfenced",
                 other_ppn[slice][k], 1'b0, "", other_ctx);
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int s = 0; s < NumTiles; s++) begin
        if (s == slice) continue;
        dead_issue(items, t, (t + s) % NumPorts, other_va[s][DeadSliceMisses + t] + 64'h50, s, "unfenced",
                   other_ppn[s][DeadSliceMisses + t], t != silent, "healthy lookup of another slice", other_ctx);
      end
    end
    note($sformatf("%0d misses of VMID %h on slice %0d and %0d on the other slices", DeadSliceMisses, other_vmid, slice,
                   NumTiles * (NumTiles - 1)));

    // Keep the stream going until every lookup is answered
    while (!lookups_idle() && cycle - start < bound + 4096) begin
      stream_feed(vmid);
      step(1);
    end
    answered = lookups_idle();
    note($sformatf("lookups %s after %0d cycles of the stream, %0d fences failed and %0d completed with StatusOk, %0d reads of the fenced guest's VS root entry on tile %0d",
                   answered ? string'("answered") : string'("unanswered"), cycle - start, stream_failed, stream_ok,
                   range_reads[slice] - reads, slice));
    if (!answered) begin
      fail($sformatf("lookups unanswered %0d cycles after the first miss, past the response bound of %0d", cycle - start,
                     bound), "dead tile hang");
      report_pending();
    end else begin
      pass_check();
    end

    // End the stream, then check the fence answers and records
    stream_drain("the stream");
    wait_idle("the lookups after the stream");
    note($sformatf("stream ended, %0d fences failed and %0d completed with StatusOk", stream_failed, stream_ok));
    if (stream_ok != 0 || stream_failed == 0) begin
      fail($sformatf("%0d fences completed with StatusOk and %0d with StatusFailed while tile %0d never acknowledged, expected every one failed",
                     stream_ok, stream_failed, silent), "failed broadcasts");
    end else begin
      pass_check();
    end
    dead_check_sdn_records(silent);
    dead_check(items, bound, "under the stream");
    dead_check_retry_records();

    // Count the misses of the slice that ended at the retry limit. The reserve walker bounds the wait of an
    // unfenced miss only at the shipped miss timing, so at this test's timing either answer is legal for it.
    starved = dead_faulted(items, "unfenced", slice);
    note($sformatf("%0d of %0d unfenced misses in slice %0d and %0d of %0d fenced misses ended at the retry limit of %0d cycles",
                   starved, DeadSliceMisses, slice, dead_faulted(items, "fenced", slice), fenced_misses, limit));

    // The slice recovers once the walks left in it have ended
    start = cycle;
    next = 0;
    while (next < 2 * int'(DeadReadMax) && cycle - start < 4 * limit) begin
      if (axi_reads_open[slice] == 0 && axi_writes_open[slice] == 0) next++;
      else next = 0;
      step(1);
    end
    note($sformatf("memory of slice %0d quiet %0d cycles after the stream ended", slice, cycle - start));
    for (int k = 0; k < 2; k++) begin
      int tile = k % (NumTiles - 1);
      dead_issue(after, tile, PortData0 + k, fenced_va[fenced_misses + k] + 64'h58, slice, "fenced",
                 fenced_ppn[fenced_misses + k], 1'b1, "miss in the slice after the stream", fenced_ctx);
      dead_issue(after, tile, (k == 0) ? PortInst : PortData1, other_va[slice][NumTiles + DeadSliceMisses + k] + 64'h60,
                 slice, "unfenced", other_ppn[slice][NumTiles + DeadSliceMisses + k], 1'b1,
                 "miss in the slice after the stream", other_ctx);
    end
    wait_idle("the lookups after the stream");
    dead_check(after, bound, "after the stream");

    // Acknowledge again, then fence once more with StatusOk and no new record
    note($sformatf("tile %0d acknowledges again", silent));
    inv_drop[silent][InvAck] = 1'b0;
    clear_records();
    allow_failed_status = 1'b0;
    fence_q[0].push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, vmid));
    wait_complete("fence after the silent tile acknowledges again", 0, 1'b0, FailLimit, done);
    if (done) expect_status("fence after the silent tile acknowledges again", 0, fence_status[0], StatusOk);
    begin
      logic [31:0] status;
      read_reg(0, RegSdnFatalStatus, status);
      if (status[0]) fail($sformatf("tile 0 SDN_FATAL record %h after tile %0d acknowledged again", status, silent));
      else pass_check();
    end
    for (int t = 0; t < NumTiles; t++) write_reg(t, 12'h040, (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout));
    clear_logs();
    log_done = 1'b0;
  endtask

  // Walk bound under a sustained fence stream for a nested walk with every A/D update and no other held walk
  // in its slice (Interface specification, Longest answer under legal load, and Lost messages)
  function automatic longint unsigned slow_nested_bound();
    longint unsigned access = longint'(Cfg.mem_latency_bound) + 32;
    longint unsigned walk = 53 * access;
    longint unsigned restart = 2080;
    longint unsigned broadcast = longint'(Cfg.sdn_timeout) + 2 * NumTiles + 40;
    longint unsigned hold = access + walk + 2658;
    longint unsigned last = walk + 2 * restart + broadcast + hold;
    return longint'(Cfg.walk_restart_limit) * (walk + restart) + last;
  endfunction

  // A cold store to a guest page whose VS-stage leaf and five G-stage leaves have A and D clear, walked Sv48
  // over Sv48x4 on tile 0 for the last tile, alone in its slice, with reads and writes in 700 to 1,000 cycles
  // and fences of its guest looping from every tile until the lookup is answered
  task automatic test_hold_slow_nested();
    logic [VmidWidth-1:0] vmid = 14'hb;
    logic [AsidWidth-1:0] asid = 16'h9;
    int walker = 0;
    int requester = NumTiles - 1;
    longint unsigned bound = slow_nested_bound();
    longint unsigned g_root = ptb.new_root(TbSv48x4);
    longint unsigned first_page;
    longint unsigned vs_root;
    longint unsigned gpage = 64'h500000;
    longint unsigned frame = data_ppn(Size4K);
    longint unsigned vs_leaf;
    logic [63:0] va = '0;
    longint unsigned tables[$];
    longint unsigned leaves[$];
    logic [63:0] needs[$];
    string names[$];
    wren_ctx_t ctx;
    longint unsigned start;
    longint unsigned walk_end;
    longint unsigned broadcasts;
    longint unsigned releases;
    longint unsigned root_reads;
    longint unsigned starts;
    logic [EpochWidth-1:0] held_epoch;
    bit held_known = 1'b0;
    bit released = 1'b0;
    longint unsigned reads;
    longint unsigned writes;
    bit timed_out = 1'b0;
    int unsigned others = 0;

    // Find an address homed on the walker's slice, then map it with A and D clear at both stages. The VS root
    // alone lies in the second G-stage root entry, so that the walk reads that entry once at each start.
    ptb.set_guest(TbSv48x4, g_root);
    first_page = ptb.next_guest_page;
    ptb.next_guest_page = RootRegionPage;
    vs_root = ptb.new_guest_root();
    ptb.next_guest_page = first_page;
    for (int i = 0; i < 64 * NumTiles && va == '0; i++) begin
      logic [63:0] candidate = 64'h30_0000_0000 + 64'(i) * 64'h4000_0000;
      if (home_of(candidate, vmid) == walker) va = candidate;
    end
    if (va == '0) begin
      fail($sformatf("no guest page homed on tile %0d", walker));
      return;
    end
    ptb.map(TbSv48, vs_root, 1'b1, va, gpage, Size4K, PteR | PteW | PteX, 2'd0);
    ptb.map(TbSv48x4, g_root, 1'b0, gpage << 12, frame, Size4K, PteR | PteW | PteX | PteU, 2'd0);
    vs_leaf = ptb.slot(TbSv48, vs_root, 1'b1, va, 0);

    // Clear A and D in the G-stage leaves of the VS-stage tables
    tables.push_back(vs_root);
    for (longint unsigned page = first_page; page < ptb.next_guest_page; page++) tables.push_back(page);
    foreach (tables[i]) begin
      longint unsigned page = tables[i];
      longint unsigned leaf = ptb.slot(TbSv48x4, g_root, 1'b0, page << 12, 0);
      bit leaf_table = ptb.guest_frame[page] == (vs_leaf >> 12);
      ptb.put(leaf, mem.read(leaf) & ~(PteA | PteD));
      leaves.push_back(leaf);
      needs.push_back(leaf_table ? (PteA | PteD) : PteA);
      names.push_back($sformatf("G-stage leaf of VS table page %h", page));
    end
    leaves.push_back(ptb.slot(TbSv48x4, g_root, 1'b0, gpage << 12, 0));
    needs.push_back(PteA | PteD);
    names.push_back("G-stage leaf of the data page");
    leaves.push_back(vs_leaf);
    needs.push_back(PteA | PteD);
    names.push_back("VS-stage leaf");
    ctx = nested_ctx(TbSv48, TbSv48x4, vs_root, g_root, vmid);
    ctx.vsatp_asid = asid;
    count_lo = ptb.slot(TbSv48x4, g_root, 1'b0, vs_root << 12, 3);
    count_hi = count_lo + 8;

    // Slow every read and write to near the memory's latency bound
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 700;
      rd_lat_max[t] = 1000;
      wr_lat_min[t] = 700;
      wr_lat_max[t] = 1000;
    end
    watchdog_limit = 400000 + bound + miss_limit(requester);
    wait_drain();
    clear_records();
    log_done = 1'b1;
    clear_logs();

    // Loop fences until the lookup is answered or the walk bound has passed
    note($sformatf("guest page %h store walked cold on tile %0d for tile %0d, %0d entries with A or D clear, reads and writes in 700 to 1000 cycles, fences of VMID %h looping from every tile",
                   va, walker, requester, leaves.size(), vmid));
    note($sformatf("walk bound %0d cycles (%0d at the shipped values on eight tiles)", bound, 353082));
    stream_start();
    start = cycle;
    broadcasts = inv_seen_count[walker][int'(InvBroadcast)];
    releases = inv_seen_count[0][int'(InvRelease)];
    reads = ar_count[walker];
    writes = aw_count[walker];
    root_reads = range_reads[walker];
    access_last_open[walker] = 0;
    access_watch_on = 1'b1;
    release_epochs.delete();
    release_watch_count = inv_seen_count[0][int'(InvRelease)];
    release_watch_on = 1'b1;
    lookup(requester, PortData0, guest_req(va + 64'h38, AccStore, ctx));
    while (done_log[requester][PortData0].size() == 0 && cycle - start < bound + 4096) begin
      stream_feed(vmid);
      step(1);
      if ((cycle - start) % 16 == 0 && !timed_out) poll_hold_record(timed_out, others);
    end
    broadcasts = inv_seen_count[walker][int'(InvBroadcast)] - broadcasts;

    // The last broadcast to reach the walker's tile before the answer is the held one, since the next waits for
    // the answer's release
    if (done_log[requester][PortData0].size() != 0 && inv_seen_count[walker][int'(InvBroadcast)] != 0) begin
      held_epoch = inv_seen_epoch[walker][int'(InvBroadcast)];
      held_known = 1'b1;
    end
    note($sformatf("lookup %s after %0d cycles with the fences looping, %0d broadcasts reached tile %0d, %0d fences done, %s",
                   (done_log[requester][PortData0].size() != 0) ? string'("answered") : string'("unanswered"),
                   cycle - start, broadcasts, walker, stream_ok + stream_failed,
                   timed_out ? string'("a hold ended at its limit") : string'("no hold ended at its limit")));

    // Stop the fences and let the walk finish
    stream_drain("the stream");
    wait_idle("the slow nested lookup");
    step(2 * Cfg.mem_latency_bound);
    access_watch_on = 1'b0;
    release_watch_on = 1'b0;
    walk_end = access_last_open[walker];

    // Count the walk's starts by its first access, the G-stage root entry of the VS root
    releases = inv_seen_count[0][int'(InvRelease)] - releases;
    starts = range_reads[walker] - root_reads;
    foreach (release_epochs[i]) if (held_known && release_epochs[i] == held_epoch) released = 1'b1;
    note($sformatf("%0d releases reached tile 0 by the end of the stream with epochs %p, %s", releases,
                   release_epochs, held_known ? $sformatf("the last broadcast before the answer had epoch %h", held_epoch) :
                                               string'("no broadcast before the answer")));
    note($sformatf("walk on tile %0d: %0d reads, %0d of them of its first entry, and %0d writes, its last access answered %0d cycles after the lookup was accepted",
                   walker, ar_count[walker] - reads, starts, aw_count[walker] - writes, walk_end - start));
    expect_reached(starts > longint'(Cfg.walk_restart_limit),
                   $sformatf("%0d restarts of the walk, seen as more than %0d reads of its first entry,",
                             Cfg.walk_restart_limit, Cfg.walk_restart_limit), 32'(bound));

    // A walk restarted that often is held, and its answer's release carries the held broadcast's epoch
    if (starts > longint'(Cfg.walk_restart_limit) && !released) begin
      fail($sformatf("tile %0d va %h: the walk started %0d times, expected it to be held after %0d restarts and a release from tile %0d with the held broadcast's epoch %h to reach tile 0, seen %0d releases with epochs %p",
                     requester, va, starts, Cfg.walk_restart_limit, requester, held_epoch, releases, release_epochs),
           "held walk release");
    end else begin
      pass_check();
    end

    // The walk, measured from acceptance, which comes before its dispatch
    if (walk_end < start || walk_end - start > bound) begin
      fail($sformatf("tile %0d va %h: the walk's last access was answered %0d cycles after the lookup was accepted, expected within the walk bound of %0d",
                     requester, va, walk_end - start, bound), "slow nested walk bound");
    end else begin
      pass_check();
    end

    // One answer with the translation, since the walk bound ends before the L1 stops taking an earlier
    // generation's answer
    if (done_log[requester][PortData0].size() != 1) begin
      fail($sformatf("the lookup of %h logged %0d responses, expected one", va, done_log[requester][PortData0].size()),
           "answers of the slow nested miss");
    end else begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      longint unsigned taken = entry.answered - entry.accepted;
      logic [31:0] status;
      read_reg(requester, 12'(12'h100 + 8 * RecordMissRetryD), status);
      note($sformatf("answered %s after %0d cycles, MISS_RETRY_D record %h", rsp_text(entry.rsp), taken, status));
      if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != frame || status[0]) begin
        fail($sformatf("tile %0d va %h expected {ok ppn %h} with no retry record, seen %s after %0d cycles and record %h",
                       requester, va, frame, rsp_text(entry.rsp), taken, status), "slow nested miss translated");
      end else begin
        pass_check();
      end
    end

    // Every A and D bit that the walk needed is set, and no hold ended at its limit
    foreach (leaves[i]) begin
      logic [63:0] pte = mem.read(leaves[i]);
      if ((pte & needs[i]) != needs[i]) begin
        fail($sformatf("%s at %h reads %h, expected %s set", names[i], leaves[i], pte,
                       (needs[i] == PteA) ? "A" : "A and D"), "A/D update of the slow nested walk");
      end else begin
        pass_check();
      end
    end
    if (timed_out) begin
      fail("a hold ended at its limit during the slow nested walk, expected every hold to end at its releases",
           "hold of the slow nested walk");
    end else begin
      pass_check();
    end
    clear_logs();
    log_done = 1'b0;
  endtask
