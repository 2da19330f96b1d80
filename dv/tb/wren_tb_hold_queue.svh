// Queue of a held slice

  // The miss that waits at the back of the slice's queue, and the pages that keep the queue full
  localparam int unsigned QueueFillCycles = 400;
  localparam int unsigned QueueSettleCycles = 100000;
  localparam longint unsigned QueueRestartTime = 2080;
  localparam longint unsigned QueueAnswerTail = 3177;
  localparam longint unsigned QueueAnswersAhead = 2048;
  localparam longint unsigned QueueRingLink = 64;
  localparam int QueueStreamNone = 0;
  localparam int QueueStreamAsid = 1;
  localparam int QueueStreamVmid = 2;
  localparam int unsigned SlowQueueTimeout = 1000;
  localparam int unsigned TwoContextTimeout = 3000;
  localparam int unsigned HoldPollCycles = 256;

  wren_lookup_req_t queue_pool[$];
  int queue_next;
  longint unsigned queue_ppn[longint unsigned];
  int unsigned queue_issued[MaxTiles][NumPorts];

  // Walk bound under a fence stream (Longest answer under legal load), from the walk's dispatch
  function automatic longint unsigned queue_walk_bound();
    longint unsigned access = longint'(Cfg.mem_latency_bound) + 32;
    longint unsigned walk_ad = 53 * access;
    longint unsigned broadcast = longint'(Cfg.sdn_timeout) + 2 * NumTiles + 40;
    longint unsigned hold = access + walk_ad + QueueAnswerTail;
    longint unsigned per_walker = walk_ad + 2 * QueueRestartTime + broadcast + hold;
    return longint'(Cfg.walk_restart_limit) * (walk_ad + QueueRestartTime) + longint'(Cfg.walkers) * per_walker;
  endfunction

  // Walks at the home dispatched oldest first, each within the walk bound, so a request admitted behind the
  // other entries is answered within this many cycles of its admission
  function automatic longint unsigned queue_admit_bound();
    longint unsigned rounds = (longint'(Cfg.mtq_entries) + longint'(Cfg.walkers) - 1) / longint'(Cfg.walkers);
    return rounds * queue_walk_bound() + QueueAnswersAhead;
  endfunction

  // Service time of a miss without fences (Longest answer under legal load): the ring both ways, the wait for
  // dispatch behind the other entries, its own walk and the answers ahead. No term for restarts or redos,
  // since no fence runs and no two misses share a page.
  function automatic longint unsigned queue_service_bound(int accesses);
    longint unsigned walk = longint'(accesses) * (longint'(Cfg.mem_latency_bound) + 32);
    longint unsigned rounds = (longint'(Cfg.mtq_entries) - 1 + longint'(Cfg.walkers) - 1) / longint'(Cfg.walkers);
    return QueueRingLink * NumTiles + rounds * walk + walk + QueueAnswersAhead;
  endfunction

  // Shootdown terms of the interface specification (Lost messages): the longest broadcast B, the longest hold
  // that ends at its releases H, the longest time between two broadcast starts D and the ring to tile 0 and
  // back R
  function automatic longint unsigned queue_broadcast_bound();
    return longint'(Cfg.sdn_timeout) + 2 * NumTiles + 40;
  endfunction

  function automatic longint unsigned queue_hold_bound();
    longint unsigned access = longint'(Cfg.mem_latency_bound) + 32;
    return access + 53 * access + QueueAnswerTail;
  endfunction

  function automatic longint unsigned queue_ring_bound();
    return 4 * NumTiles + 8;
  endfunction

  // Wait of a fence past the later of its acceptance and the last completion in the cluster. Its request
  // reaches tile 0 within R, the broadcast in progress or the hold after it ends and the next broadcast starts
  // within D, and that broadcast's done reaches its tile within B and R, where the core takes it within 16.
  function automatic longint unsigned queue_fence_step_bound();
    return queue_broadcast_bound() + queue_hold_bound() + queue_broadcast_bound() + 2 * queue_ring_bound() + 16;
  endfunction

  // Completion of a fence with no loss behind every queue entry, each with a hold that ends at its releases
  function automatic longint unsigned queue_fence_bound();
    return 2 * NumTiles * (queue_broadcast_bound() + queue_hold_bound()) + queue_broadcast_bound();
  endfunction

  function automatic longint unsigned queue_key(wren_lookup_req_t req);
    longint unsigned vmid = req.virt ? longint'(req.ctx.hgatp_vmid) : 0;
    return (vmid << 40) | longint'(req.vaddr[49:12]);
  endfunction

  // Admission tokens of a tile for the home slice
  function automatic int unsigned queue_cap(int tile, int home);
    int unsigned remote = Cfg.mtq_entries / NumTiles;
    return (tile == home) ? Cfg.mtq_entries - (NumTiles - 1) * remote : remote;
  endfunction

  // Keep every tile's data port 1 at its token cap with misses of fresh pages, one token short on the requester
  function automatic void queue_feed(int home, int requester);
    for (int t = 0; t < NumTiles; t++) begin
      int unsigned cap = queue_cap(t, home) - ((t == requester) ? 1 : 0);
      while (outstanding[t][PortData1] + lookup_q[t][PortData1].size() + int'(presenting[t][PortData1]) < cap &&
             queue_next < queue_pool.size()) begin
        lookup(t, PortData1, queue_pool[queue_next]);
        queue_issued[t][PortData1]++;
        queue_next++;
      end
    end
  endfunction

  // Keep one fence of the fenced context in every tile's queue
  function automatic void queue_fences(int stream, int requester, logic [AsidWidth-1:0] asid,
                                       logic [VmidWidth-1:0] vmid);
    if (stream == QueueStreamVmid) begin
      feed_fences(requester, asid, vmid);
    end else if (stream == QueueStreamAsid) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (fence_q[t].size() == 0 && !fence_busy[t]) begin
          fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
        end
      end
    end
  endfunction

  // Ring taps: admissions at the home and their answers leaving it, and the target's requests and answers

  bit queue_tap_on = 1'b0;
  int queue_home = 0;
  int queue_requester = 0;
  longint unsigned queue_admitted[int];
  longint unsigned queue_last_admission;
  longint unsigned queue_longest;
  int unsigned queue_over;
  int unsigned queue_unmatched;
  int unsigned queue_discarded;
  logic [VpnWidth-1:0] queue_target_vpn;
  bit queue_target_sent;
  int queue_target_port;
  int queue_target_entry;
  int queue_target_gen;
  int unsigned queue_target_requests;
  int unsigned queue_target_answers;
  int unsigned queue_target_stale;
  string queue_target_trace;

  function automatic int queue_entry_key(wren_requester_t requester);
    return (int'(requester.tile) << 12) | (int'(requester.port) << 8) | int'(requester.entry);
  endfunction

  always @(posedge clk_i) begin
    if (queue_tap_on) begin
      wren_ring_flits_t into_home;
      wren_ring_flits_t from_home;
      wren_ring_flits_t from_requester;
      wren_ring_flits_t into_requester;
      into_home = tb_top.ring_flits[(queue_home + NumTiles - 1) % NumTiles];
      from_home = tb_top.ring_flits[queue_home];
      from_requester = tb_top.ring_flits[queue_requester];
      into_requester = tb_top.ring_flits[(queue_requester + NumTiles - 1) % NumTiles];

      // A request is admitted unless an earlier generation of its entry is inside or its tile is at its cap.
      // The tap sees requests before the home admits them and responses after they leave, so it may count
      // an admitted request as discarded, never the reverse.
      if (into_home.req_valid && int'(into_home.req.dst) == queue_home) begin
        automatic int key = queue_entry_key(into_home.req.req.requester);
        automatic int tile = int'(into_home.req.req.requester.tile);
        if (!queue_admitted.exists(key)) begin
          if (queue_inside(tile) >= queue_cap(tile, queue_home)) begin
            queue_discarded++;
          end else begin
            queue_admitted[key] = cycle;
            queue_last_admission = cycle;
          end
        end
      end
      if (from_home.rsp_valid && int'(from_home.rsp.dst) != queue_home) begin
        automatic int key = queue_entry_key(from_home.rsp.rsp.requester);
        if (queue_admitted.exists(key)) begin
          automatic longint unsigned taken = cycle - queue_admitted[key];
          if (taken > queue_longest) queue_longest = taken;
          if (taken > queue_admit_bound()) queue_over++;
          queue_admitted.delete(key);
        end else begin
          queue_unmatched++;
        end
      end

      // The target's requests as they leave its tile, and the answers that reach it
      if (from_requester.req_valid && int'(from_requester.req.req.requester.tile) == queue_requester &&
          from_requester.req.req.vpn == queue_target_vpn) begin
        queue_target_sent = 1'b1;
        queue_target_port = int'(from_requester.req.req.requester.port);
        queue_target_entry = int'(from_requester.req.req.requester.entry);
        queue_target_gen = int'(from_requester.req.req.requester.gen);
        queue_target_requests++;
        queue_target_trace = {queue_target_trace, $sformatf(" request %0d at %0d", queue_target_gen, cycle)};
        if (queue_target_requests == 1) begin
          queue_target_trace = {queue_target_trace, $sformatf(" (%0d of the tile's requests admitted)",
                                                              queue_inside(queue_requester))};
        end
      end
      if (queue_target_sent && into_requester.rsp_valid && int'(into_requester.rsp.dst) == queue_requester &&
          int'(into_requester.rsp.rsp.requester.port) == queue_target_port &&
          int'(into_requester.rsp.rsp.requester.entry) == queue_target_entry) begin
        queue_target_answers++;
        queue_target_trace = {queue_target_trace, $sformatf(" answer %0d at %0d", into_requester.rsp.rsp.requester.gen,
                                                            cycle)};
        if (int'(into_requester.rsp.rsp.requester.gen) != queue_target_gen) queue_target_stale++;
      end
    end
  end

  // Fence and command ports of every tile

  logic [NumTiles-1:0] queue_fence_take;
  logic [NumTiles-1:0] queue_fence_end;
  logic [NumTiles-1:0] queue_cmd_take;
  logic [NumTiles-1:0] queue_cmd_end;

  for (genvar t = 0; t < NumTiles; t++) begin : g_queue_port
    assign queue_fence_take[t] = tb_top.g_tile[t].fence_valid && tb_top.g_tile[t].fence_ready;
    assign queue_fence_end[t] = tb_top.g_tile[t].fence_rsp_valid && tb_top.g_tile[t].fence_rsp_ready;
    assign queue_cmd_take[t] = tb_top.g_tile[t].cmd_valid && tb_top.g_tile[t].cmd_ready;
    assign queue_cmd_end[t] = tb_top.g_tile[t].cmd_rsp_valid && tb_top.g_tile[t].cmd_rsp_ready;
  end

  bit queue_fence_on = 1'b0;
  longint unsigned queue_fence_taken[MaxTiles][2];
  longint unsigned queue_last_end;
  int unsigned queue_fence_ends;
  int unsigned queue_cmd_ends;
  longint unsigned queue_fence_longest;
  longint unsigned queue_fence_step_longest;
  int unsigned queue_fence_over;
  int unsigned queue_fence_step_over;
  string queue_fence_first_over;
  string queue_fence_first_step_over;

  // Time one fence or command from its acceptance and from the later of that and the last completion
  function automatic void queue_fence_time(int tile, int command, longint unsigned last_end);
    string what = command ? "command" : "fence";
    longint unsigned taken = cycle - queue_fence_taken[tile][command];
    longint unsigned from = (last_end > queue_fence_taken[tile][command]) ? last_end : queue_fence_taken[tile][command];
    longint unsigned waited = cycle - from;
    if (command) queue_cmd_ends++;
    else queue_fence_ends++;
    if (taken > queue_fence_longest) queue_fence_longest = taken;
    if (waited > queue_fence_step_longest) queue_fence_step_longest = waited;
    if (taken > queue_fence_bound()) begin
      if (queue_fence_over == 0) begin
        queue_fence_first_over = $sformatf("tile %0d %s accepted at %0d completed at %0d, after %0d cycles", tile, what,
                                           queue_fence_taken[tile][command], cycle, taken);
      end
      queue_fence_over++;
    end
    if (waited > queue_fence_step_bound()) begin
      if (queue_fence_step_over == 0) begin
        queue_fence_first_step_over = $sformatf("tile %0d %s accepted at %0d completed at %0d, %0d cycles after the last completion in the cluster at %0d",
                                                tile, what, queue_fence_taken[tile][command], cycle, waited, last_end);
      end
      queue_fence_step_over++;
      note($sformatf("fence stall: tile %0d %s accepted at %0d completed %0d cycles after the last completion in the cluster",
                     tile, what, queue_fence_taken[tile][command], waited));
    end
    queue_fence_taken[tile][command] = 0;
  endfunction

  always @(posedge clk_i) begin
    if (queue_fence_on) begin
      automatic bit ended = 1'b0;
      for (int t = 0; t < NumTiles; t++) begin
        if (queue_fence_take[t]) queue_fence_taken[t][0] = cycle;
        if (queue_cmd_take[t]) queue_fence_taken[t][1] = cycle;
        if (queue_fence_end[t] && queue_fence_taken[t][0] != 0) begin
          queue_fence_time(t, 0, queue_last_end);
          ended = 1'b1;
        end
        if (queue_cmd_end[t] && queue_fence_taken[t][1] != 0) begin
          queue_fence_time(t, 1, queue_last_end);
          ended = 1'b1;
        end
      end
      if (ended) queue_last_end = cycle;
    end
  end

  function automatic void queue_fence_start();
    for (int t = 0; t < NumTiles; t++) queue_fence_taken[t] = '{0, 0};
    queue_last_end = 0;
    queue_fence_ends = 0;
    queue_cmd_ends = 0;
    queue_fence_longest = 0;
    queue_fence_step_longest = 0;
    queue_fence_over = 0;
    queue_fence_step_over = 0;
    queue_fence_first_over = "";
    queue_fence_first_step_over = "";
    queue_fence_on = 1'b1;
  endfunction

  // Requests of one tile admitted at the home and not yet answered, as the ring shows them
  function automatic int unsigned queue_inside(int tile);
    int unsigned count = 0;
    foreach (queue_admitted[key]) if ((key >> 12) == tile) count++;
    return count;
  endfunction

  function automatic void queue_tap_start(int home, int requester, logic [VpnWidth-1:0] vpn);
    queue_home = home;
    queue_requester = requester;
    queue_admitted.delete();
    queue_last_admission = cycle;
    queue_longest = 0;
    queue_over = 0;
    queue_unmatched = 0;
    queue_discarded = 0;
    queue_target_vpn = vpn;
    queue_target_sent = 1'b0;
    queue_target_requests = 0;
    queue_target_answers = 0;
    queue_target_stale = 0;
    queue_target_trace = "";
    queue_tap_on = 1'b1;
  endfunction

  // Read tile 0's retry record for a hold that ended at its limit, clearing the retransmissions recorded
  // ahead of it
  int unsigned queue_hold_limit;
  int unsigned queue_retry_others;

  task automatic queue_poll_hold(string phase);
    bit timed_out;
    poll_hold_record(timed_out, queue_retry_others);
    if (timed_out) begin
      queue_hold_limit++;
      note($sformatf("%s: INV_RETRY record of a hold at its limit read on tile 0", phase));
      write_reg(0, 12'(12'h100 + 8 * int'(ErrInvRetry)), 32'h1);
    end
  endtask

  // Check that every fence and command of the stream completed within the bounds of holds that end at their
  // releases, and that no hold ended at its limit
  function automatic void queue_fence_check(string phase);
    note($sformatf("%s: fence bounds for holds that end at their releases (interface specification, Lost messages): H = A + W_ad + E = %0d + %0d + %0d = %0d, B = T + 2N + 40 = %0d, D = B + H = %0d, R = 4N + 8 = %0d",
                   phase, longint'(Cfg.mem_latency_bound) + 32, 53 * (longint'(Cfg.mem_latency_bound) + 32),
                   QueueAnswerTail, queue_hold_bound(), queue_broadcast_bound(),
                   queue_broadcast_bound() + queue_hold_bound(), queue_ring_bound()));
    note($sformatf("%s: each fence or command completes within Q x D + B = %0d cycles of its acceptance, and within D + B + 2R + 16 = %0d cycles of the later of its acceptance and the last completion in the cluster",
                   phase, queue_fence_bound(), queue_fence_step_bound()));
    note($sformatf("%s: %0d fences and %0d commands completed, the longest after %0d cycles, the longest wait past the last completion %0d cycles, %0d retransmissions recorded on tile 0",
                   phase, queue_fence_ends, queue_cmd_ends, queue_fence_longest, queue_fence_step_longest,
                   queue_retry_others));
    if (queue_fence_ends == 0) begin
      fail($sformatf("%s: no fence completed under the fence stream", phase), "held queue fence bound");
    end else if (queue_fence_over != 0) begin
      fail($sformatf("%s: %0d tiles, %0d fences or commands completed past Q x D + B = %0d cycles of their acceptance, the first: %s",
                     phase, NumTiles, queue_fence_over, queue_fence_bound(), queue_fence_first_over),
           "held queue fence bound");
    end else begin
      pass_check();
    end
    if (queue_fence_step_over != 0) begin
      fail($sformatf("%s: %0d tiles, %0d fences or commands completed past D + B + 2R + 16 = %0d cycles of the later of their acceptance and the last completion in the cluster, the first: %s",
                     phase, NumTiles, queue_fence_step_over, queue_fence_step_bound(), queue_fence_first_step_over),
           "held queue fence stall");
    end else begin
      pass_check();
    end
    if (queue_hold_limit != 0) begin
      fail($sformatf("%s: %0d tiles, %0d INV_RETRY records of a hold that ended at its limit on tile 0, expected every hold to end at its releases",
                     phase, NumTiles, queue_hold_limit), "held queue hold record");
    end else begin
      pass_check();
    end
  endfunction

  // Program the miss timeout of every tile
  task automatic queue_miss_timeout(string phase, longint unsigned timeout);
    longint unsigned retries = longint'(Cfg.miss_retries);
    note($sformatf("%s: miss timeout %0d cycles and %0d retries on every tile (shipped %0d), the seventh reissue at %0d cycles, the retry limit at %0d, and the miss bound B is %0d cycles",
                   phase, timeout, retries, Cfg.miss_timeout, 7 * timeout, (retries + 1) * timeout,
                   (retries + 1) * timeout + 64));
    for (int t = 0; t < NumTiles; t++) write_reg(t, 12'h040, (32'(retries) << 16) | 32'(timeout));
  endtask

  // One run of the queue: fill the home slice, queue the target behind 15 entries and keep the slice full
  // until the target is answered, with or without the fence stream. Returns whether the target was still
  // open after its seventh reissue.
  task automatic queue_run(string phase, int stream, int home, int requester, wren_lookup_req_t target,
                           longint unsigned timeout, logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid,
                           output bit open_late);
    longint unsigned start;
    longint unsigned accepted = 0;
    longint unsigned seventh;
    longint unsigned settle;
    longint unsigned bound = (longint'(Cfg.miss_retries) + 1) * timeout + 64;
    bit probed = 1'b0;
    open_late = 1'b0;
    queue_hold_limit = 0;
    queue_retry_others = 0;
    clear_logs();
    for (int t = 0; t < NumTiles; t++) for (int p = 0; p < NumPorts; p++) queue_issued[t][p] = 0;
    log_done = 1'b1;
    watch_vpn = target.vaddr[49:12];
    for (int t = 0; t < NumTiles; t++) watch_reqs[t] = '{0, 0};
    watch_on = 1'b1;
    queue_tap_start(home, requester, target.vaddr[49:12]);
    if (stream != QueueStreamNone) queue_fence_start();

    // Fill the slice, then queue the target behind the 15 entries
    note($sformatf("%s: filling the slice of tile %0d from every tile's token cap%s", phase, home,
                   (stream == QueueStreamNone) ? string'(", no fences") : string'(", fences looping from every tile")));
    start = cycle;
    while (cycle - start < QueueFillCycles) begin
      queue_fences(stream, requester, asid, vmid);
      queue_feed(home, requester);
      step(1);
    end
    note($sformatf("%s: target %h queued on tile %0d port D0 behind %0d misses", phase, target.vaddr, requester,
                   Cfg.mtq_entries - 1));
    lookup(requester, PortData0, target);
    queue_issued[requester][PortData0]++;

    // Keep the slice full until the target is answered or has passed its bound
    while (done_log[requester][PortData0].size() == 0 && (accepted == 0 || cycle - accepted < bound + 2048)) begin
      queue_fences(stream, requester, asid, vmid);
      queue_feed(home, requester);
      step(1);
      if (stream != QueueStreamNone && cycle % HoldPollCycles == 0) queue_poll_hold(phase);
      if (accepted == 0 && (outstanding[requester][PortData0] > 0 || done_log[requester][PortData0].size() > 0)) begin
        accepted = cycle;
        seventh = accepted + 7 * timeout + 256;
        note($sformatf("%s: target accepted with %0d requests of tile %0d admitted at tile %0d and %0d of its misses outstanding at its ports",
                       phase, queue_inside(requester), requester, home,
                       outstanding[requester][PortData0] + outstanding[requester][PortData1]));
      end
      if (accepted != 0 && !probed && cycle >= seventh) begin
        probed = 1'b1;
        open_late = done_log[requester][PortData0].size() == 0;
        note($sformatf("%s: %0d cycles after acceptance the target is %s, %0d of its requests reached tile %0d, %0d answers reached tile %0d",
                       phase, cycle - accepted, open_late ? string'("open") : string'("answered"),
                       watch_reqs[requester][1], home, queue_target_answers, requester));
      end
    end
    if (done_log[requester][PortData0].size() != 0) begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      note($sformatf("%s: target answered %s after %0d cycles, %0d requests sent, %0d answers reached tile %0d, %0d of them of an earlier generation than the latest request",
                     phase, rsp_text(entry.rsp), entry.answered - entry.accepted, queue_target_requests,
                     queue_target_answers, requester, queue_target_stale));
    end else begin
      note($sformatf("%s: target unanswered %0d cycles after acceptance", phase, cycle - accepted));
    end
    note($sformatf("%s: target accepted at %0d, generations on the ring:%s", phase, accepted - 1, queue_target_trace));

    // Stop the load and the fences, and let every walk admitted at the home answer
    note($sformatf("%s: stopping the load after %0d misses, %0d broadcasts reached tile %0d", phase, queue_next,
                   inv_seen_count[home][int'(InvBroadcast)], home));
    progress();
    while (stream != QueueStreamNone && !idle() && cycle - last_progress <= StallLimit) begin
      step(1);
      if (cycle % HoldPollCycles == 0) queue_poll_hold(phase);
    end
    wait_idle($sformatf("%s queue", phase));
    if (stream != QueueStreamNone) queue_poll_hold(phase);
    queue_fence_on = 1'b0;
    settle = queue_last_admission + queue_admit_bound();
    if (watchdog_limit < settle + QueueSettleCycles) watchdog_limit = settle + QueueSettleCycles;
    if (queue_admitted.size() > 0) note($sformatf("%s: waiting for %0d requests open at tile %0d", phase,
                                                  queue_admitted.size(), home));
    while (queue_admitted.size() > 0 && cycle <= settle) step(1);
    watch_on = 1'b0;
    queue_tap_on = 1'b0;
    log_done = 1'b0;
  endtask

  // Check every miss of a run: one answer each, within its bound, a legal translation or an access fault at
  // its retry limit with the fatal record, and the translation of its mapped page
  task automatic queue_check(string phase, int home, int requester, longint unsigned timeout, bit stream);
    longint unsigned bound = (longint'(Cfg.miss_retries) + 1) * timeout + 64;
    longint unsigned limit = (longint'(Cfg.miss_retries) + 1) * timeout;
    int unsigned faults[MaxTiles];
    int unsigned answered = 0;
    int unsigned translated = 0;
    int unsigned faulted = 0;
    int ports [2] = '{PortData0, PortData1};

    // Every miss is answered once, within its bound
    for (int t = 0; t < NumTiles; t++) begin
      faults[t] = 0;
      foreach (ports[n]) begin
        int p = ports[n];
        if (done_log[t][p].size() != queue_issued[t][p]) begin
          fail($sformatf("%s: tile %0d port %s logged %0d answers for %0d misses", phase, t, port_name(p),
                         done_log[t][p].size(), queue_issued[t][p]), "held queue answers");
        end else begin
          pass_check();
        end
        foreach (done_log[t][p][i]) begin
          lookup_done_t entry = done_log[t][p][i];
          longint unsigned taken = entry.answered - entry.accepted;
          longint unsigned key = queue_key(entry.req);
          answered++;
          if (taken > bound) begin
            fail($sformatf("%s: tile %0d port %s va %h answered after %0d cycles, expected within B = %0d", phase, t,
                           port_name(p), entry.req.vaddr, taken, bound), "held queue response bound");
          end else begin
            pass_check();
          end

          // An access fault comes only at the retry limit
          if (entry.rsp.fault == FaultAccess) begin
            faults[t]++;
            faulted++;
            if (taken < limit || taken > limit + 64) begin
              fail($sformatf("%s: tile %0d port %s va %h access fault after %0d cycles, expected between %0d and %0d",
                             phase, t, port_name(p), entry.req.vaddr, taken, limit, limit + 64),
                   "held queue access fault time");
            end else begin
              pass_check();
            end
          end

          // A legal lookup gets its translation, or under the fence stream an access fault at its retry limit
          if (!queue_ppn.exists(key)) begin
            fail($sformatf("%s: tile %0d port %s va %h is not a page of the queue", phase, t, port_name(p),
                           entry.req.vaddr), "held queue page");
          end else if (stream && entry.rsp.fault == FaultAccess) begin
            pass_check();
          end else if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != queue_ppn[key]) begin
            fail($sformatf("%s: %0d tiles, tile %0d port %s va %h accepted %0d, a mapped page, expected {ok ppn %h} seen %s after %0d cycles",
                           phase, NumTiles, t, port_name(p), entry.req.vaddr, entry.accepted, queue_ppn[key],
                           rsp_text(entry.rsp), taken),
                 stream ? "mapped miss under the fence stream" : "mapped miss under legal load");
          end else begin
            translated++;
            pass_check();
          end
        end
      end
    end
    note($sformatf("%s: %0d misses answered, %0d with their translation, %0d with an access fault", phase, answered,
                   translated, faulted));

    // Each access fault at the limit raises its tile's MISS_RETRY_D record as fatal
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] status;
      logic [31:0] info;
      read_reg(t, 12'(12'h100 + 8 * RecordMissRetryD), status);
      read_reg(t, 12'(12'h104 + 8 * RecordMissRetryD), info);
      if (faults[t] == 0 && status[0]) begin
        fail($sformatf("%s: tile %0d MISS_RETRY_D record %h without an access fault", phase, t, status),
             "held queue retry record");
      end else if (faults[t] != 0 && (!status[0] || status[2:1] != 2'd3 || int'(status[31:16]) != faults[t])) begin
        fail($sformatf("%s: tile %0d MISS_RETRY_D record %h after %0d access faults, expected valid, fatal, count %0d",
                       phase, t, status, faults[t], faults[t]), "held queue retry record");
      end else begin
        if (faults[t] != 0) note($sformatf("%s: tile %0d MISS_RETRY_D record %h, information %h", phase, t, status,
                                           info));
        pass_check();
      end

      // Clear the record, so that the next run starts without it
      if (status[0]) write_reg(t, 12'(12'h100 + 8 * RecordMissRetryD), 32'h1);
    end

    // Every request admitted at the home answered within the walk bound of each entry ahead and its own
    note($sformatf("%s: longest admission to answer at tile %0d %0d cycles, walk bound %0d, bound from admission %0d",
                   phase, home, queue_longest, queue_walk_bound(), queue_admit_bound()));
    if (queue_admitted.size() != 0) begin
      fail($sformatf("%s: %0d requests admitted at tile %0d left no answer within %0d cycles of their admission",
                     phase, queue_admitted.size(), home, queue_admit_bound()), "held queue walk bound");
    end else if (queue_over != 0) begin
      fail($sformatf("%s: %0d requests at tile %0d answered past %0d cycles of their admission, the longest after %0d",
                     phase, queue_over, home, queue_admit_bound(), queue_longest), "held queue walk bound");
    end else begin
      pass_check();
    end
    if (queue_discarded != 0) note($sformatf("%s: %0d requests reached tile %0d with their tile at its cap", phase,
                                             queue_discarded, home));
    if (queue_unmatched != 0) note($sformatf("%s: %0d answers left tile %0d with no admission open", phase,
                                             queue_unmatched, home));
  endtask

  // Check that no record of any kind was raised on any tile
  task automatic queue_no_records(string phase);
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] status;
      read_reg(t, 12'h080, status);
      if (status != 32'h0) begin
        fail($sformatf("%s: tile %0d RAS_STATUS %h, expected no record", phase, t, status), "held queue records");
      end else begin
        pass_check();
      end
    end
  endtask

  // Check that the target of an address space that no fence names got its translation under the fence stream
  function automatic void queue_unfenced_check(string phase, int requester, wren_lookup_req_t target,
                                               longint unsigned timeout);
    longint unsigned key = queue_key(target);
    if (done_log[requester][PortData0].size() == 0) begin
      fail($sformatf("%s: %0d tiles, target %h of VMID %h unanswered, expected its translation {ok ppn %h}", phase,
                     NumTiles, target.vaddr, target.ctx.hgatp_vmid, queue_ppn[key]), "unfenced miss under the fence stream");
    end else begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      longint unsigned taken = entry.answered - entry.accepted;
      if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != queue_ppn[key]) begin
        fail($sformatf("%s: %0d tiles, tile %0d va %h of VMID %h, which no fence names, accepted %0d, expected {ok ppn %h} seen %s after %0d cycles at a miss timeout of %0d",
                       phase, NumTiles, requester, target.vaddr, target.ctx.hgatp_vmid, entry.accepted, queue_ppn[key],
                       rsp_text(entry.rsp), taken, timeout), "unfenced miss under the fence stream");
      end else begin
        note($sformatf("%s: target of VMID %h answered with its translation after %0d cycles, the seventh reissue at %0d",
                       phase, target.ctx.hgatp_vmid, taken, 7 * timeout));
        pass_check();
      end
    end
  endfunction

  // The runs of one queue: without fences at the shipped miss timeout, where the target must be answered
  // with its translation within its service time, and under the fence stream at the given timeout, which must
  // leave the target open after its seventh reissue. A third run for a target that no fence names keeps the
  // fence stream at the shipped miss timeout and requires its translation.
  task automatic queue_both(int stream, int home, int requester, wren_lookup_req_t targets[$], int accesses,
                            longint unsigned timeout, logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid,
                            int first_pool, bit unfenced_target);
    bit open_late;
    longint unsigned service = queue_service_bound(accesses);
    queue_next = first_pool;
    queue_miss_timeout("legal load", Cfg.miss_timeout);
    queue_run("legal load", QueueStreamNone, home, requester, targets[0], Cfg.miss_timeout, asid, vmid, open_late);
    if (done_log[requester][PortData0].size() == 0) begin
      fail($sformatf("legal load: target %h unanswered, expected its translation within %0d cycles", targets[0].vaddr,
                     service), "held queue legal load");
    end else begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      longint unsigned taken = entry.answered - entry.accepted;
      if (entry.rsp.fault != FaultNone || taken > service) begin
        fail($sformatf("legal load: %0d tiles, target %h answered %s after %0d cycles, expected its translation within the service time of %0d cycles (%0d accesses a walk)",
                       NumTiles, targets[0].vaddr, rsp_text(entry.rsp), taken, service, accesses),
             "held queue legal load");
      end else begin
        note($sformatf("legal load: target answered after %0d cycles, service time %0d cycles", taken, service));
        pass_check();
      end
    end
    queue_check("legal load", home, requester, Cfg.miss_timeout, 1'b0);
    queue_no_records("legal load");
    clear_logs();

    queue_miss_timeout("fence stream", timeout);
    queue_run("fence stream", stream, home, requester, targets[1], timeout, asid, vmid, open_late);
    expect_reached(open_late, $sformatf("the target %h open after its seventh reissue under the fence stream",
                                        targets[1].vaddr), 32'(7 * timeout + 256));
    queue_check("fence stream", home, requester, timeout, 1'b1);
    queue_fence_check("fence stream");
    clear_logs();

    // Run the fence stream again at the shipped miss timeout for the target that no fence names
    if (unfenced_target) begin
      queue_miss_timeout("shipped timeout", Cfg.miss_timeout);
      queue_run("shipped timeout", stream, home, requester, targets[2], Cfg.miss_timeout, asid, vmid, open_late);
      note($sformatf("shipped timeout: the target was %s its seventh reissue", open_late ? string'("open at") :
                                                                                          string'("answered before")));
      queue_unfenced_check("shipped timeout", requester, targets[2], Cfg.miss_timeout);
      queue_check("shipped timeout", home, requester, Cfg.miss_timeout, 1'b1);
      queue_fence_check("shipped timeout");
      clear_logs();
    end
  endtask

  // Sixteen single-stage misses of one ASID in one slice, their leaves with A and D set, under ASID fences
  // from every tile and reads in 700 to 1000 cycles
  task automatic test_hold_slow_queue();
    logic [AsidWidth-1:0] asid = 16'h3c;
    wren_tb_space sp = new(TbSv39, asid);
    int home = 0;
    int requester = NumTiles - 1;
    wren_lookup_req_t targets[$];
    int unsigned timeout = SlowQueueTimeout;
    watchdog_limit = 1500000;
    place(sp);
    queue_pool.delete();
    queue_ppn.delete();

    // Two targets first, then the pool of the load, every page homed on tile 0
    for (int i = 0; i < 1024 * NumTiles && queue_pool.size() < 1024; i++) begin
      longint unsigned ppn = data_ppn(Size4K);
      int added = sp.add_next(ppn, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      wren_lookup_req_t req;
      if (home_of(sp.page_va[added], '0) != home) continue;
      req = make_req(sp.addr_in(added), AccLoad, PrivS, sp.ctx());
      queue_ppn[queue_key(req)] = ppn;
      if (targets.size() < 2) targets.push_back(req);
      else queue_pool.push_back(req);
    end
    note($sformatf("%0d pages of ASID %h homed on tile %0d, targets %h and %h", queue_pool.size(), asid, home,
                   targets[0].vaddr, targets[1].vaddr));

    // Slow every read to near the memory's latency bound
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 700;
      rd_lat_max[t] = 1000;
    end
    wait_drain();
    void'($value$plusargs("queue_timeout=%d", timeout));
    queue_both(QueueStreamAsid, home, requester, targets, 3, timeout, asid, '0, 0, 1'b0);
  endtask

  // Fifteen nested misses of VMID 3 and one of VMID 5 in one slice, under fences of VMID 3 only from every
  // tile and reads in 700 to 1000 cycles. VMID 5's tables are warmed first, so that its own walk is short.
  task automatic test_hold_two_contexts();
    logic [VmidWidth-1:0] fenced = 14'h3;
    logic [VmidWidth-1:0] quiet = 14'h5;
    logic [AsidWidth-1:0] asid = 16'hd;
    longint unsigned g_fenced = ptb.new_root(TbSv39x4);
    longint unsigned g_quiet = ptb.new_root(TbSv39x4);
    longint unsigned vs_fenced;
    longint unsigned vs_quiet;
    wren_ctx_t ctx_fenced;
    wren_ctx_t ctx_quiet;
    int home = 0;
    int requester = NumTiles - 1;
    wren_lookup_req_t targets[$];
    wren_lookup_req_t warm;
    int found = 0;
    int unsigned timeout = TwoContextTimeout;
    watchdog_limit = 3000000;
    queue_pool.delete();
    queue_ppn.delete();

    // Guest pages of VMID 3, contiguous so that their tables are shared, those homed on tile 0 in the pool
    ptb.set_guest(TbSv39x4, g_fenced);
    vs_fenced = ptb.new_guest_root();
    ctx_fenced = nested_ctx(TbSv39, TbSv39x4, vs_fenced, g_fenced, fenced);
    ctx_fenced.vsatp_asid = asid;
    for (int i = 0; i < 512 * NumTiles && queue_pool.size() < 512; i++) begin
      logic [63:0] va = 64'h7000_0000 + 64'(i) * 64'h1000;
      logic [63:0] page = 64'h1_0000 + 64'(i);
      longint unsigned frame = data_ppn(Size4K);
      wren_lookup_req_t req;
      ptb.map(TbSv39, vs_fenced, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, g_fenced, 1'b0, page << 12, frame, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
      if (home_of(va, fenced) != home) continue;
      req = guest_req(va + 64'h40, AccLoad, ctx_fenced);
      queue_ppn[queue_key(req)] = frame;
      queue_pool.push_back(req);
    end

    // Four guest pages of VMID 5 homed on tile 0: one to warm its tables, then the three targets
    ptb.set_guest(TbSv39x4, g_quiet);
    vs_quiet = ptb.new_guest_root();
    ctx_quiet = nested_ctx(TbSv39, TbSv39x4, vs_quiet, g_quiet, quiet);
    ctx_quiet.vsatp_asid = asid;
    for (int i = 0; i < 64 * NumTiles && found < 4; i++) begin
      logic [63:0] va = 64'h7000_0000 + 64'(i) * 64'h1000;
      logic [63:0] page = 64'h2_0000 + 64'(i);
      longint unsigned frame = data_ppn(Size4K);
      wren_lookup_req_t req;
      ptb.map(TbSv39, vs_quiet, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, g_quiet, 1'b0, page << 12, frame, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
      if (home_of(va, quiet) != home) continue;
      req = guest_req(va + 64'h40, AccLoad, ctx_quiet);
      queue_ppn[queue_key(req)] = frame;
      if (found == 0) warm = req;
      else targets.push_back(req);
      found++;
    end
    note($sformatf("%0d guest pages of VMID %h homed on tile %0d, VMID %h targets %h, %h and %h", queue_pool.size(),
                   fenced, home, quiet, targets[0].vaddr, targets[1].vaddr, targets[2].vaddr));

    // Slow every read to near the memory's latency bound
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 700;
      rd_lat_max[t] = 1000;
    end
    wait_drain();
    note($sformatf("warming the tables of VMID %h from tile %0d", quiet, requester));
    lookup(requester, PortData0, warm);
    wait_idle("warm-up");
    void'($value$plusargs("queue_timeout=%d", timeout));
    queue_both(QueueStreamVmid, home, requester, targets, 15, timeout, asid, fenced, 0, 1'b1);
  endtask
