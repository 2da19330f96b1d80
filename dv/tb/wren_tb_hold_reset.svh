// Resets during a starvation hold

  // Invalidation flits around tile 0 and the reset tile

  typedef struct {
    longint unsigned cycle;
    wren_inv_msg_t inv;
  } hr_flit_t;

  // One response flit reaching the requester
  typedef struct {
    longint unsigned cycle;
    wren_l2_rsp_t rsp;
  } hr_rsp_t;

  bit hr_tap_on = 1'b0;
  int hr_victim = -1;
  int hr_home = -1;
  int hr_requester = -1;
  hr_flit_t hr_from_seq[$];
  hr_flit_t hr_to_seq[$];
  hr_flit_t hr_from_victim[$];
  hr_flit_t hr_to_victim[$];
  hr_flit_t hr_to_requester[$];
  hr_flit_t hr_from_requester[$];
  hr_rsp_t hr_rsp_in[$];
  longint unsigned hr_ask_cycle;
  logic [EpochWidth-1:0] hr_ask_epoch;
  longint unsigned hr_held_left;

  function automatic void hr_clear_tap();
    hr_from_seq.delete();
    hr_to_seq.delete();
    hr_from_victim.delete();
    hr_to_victim.delete();
    hr_to_requester.delete();
    hr_from_requester.delete();
    hr_rsp_in.delete();
    hr_ask_cycle = 0;
    hr_ask_epoch = '0;
    hr_held_left = 0;
  endfunction

  // Log the broadcasts and dones leaving tile 0, the acknowledgements and releases reaching it, the
  // requests leaving the reset tile and the dones and broadcasts reaching it, the answers that the
  // held walk's home sends to the requester, and the requester's acknowledgements
  always @(posedge clk_i) begin
    if (hr_tap_on) begin
      wren_ring_flits_t flits;
      hr_flit_t seen;
      seen.cycle = cycle;

      flits = tb_top.ring_flits[0];
      if (flits.inv_valid && (flits.inv.msg == InvBroadcast || flits.inv.msg == InvDone)) begin
        seen.inv = flits.inv;
        hr_from_seq.push_back(seen);
      end

      flits = tb_top.ring_flits[NumTiles - 1];
      if (flits.inv_valid && (flits.inv.msg == InvAck || flits.inv.msg == InvRelease)) begin
        seen.inv = flits.inv;
        hr_to_seq.push_back(seen);
        if (flits.inv.msg == InvAck && flits.inv.hold && int'(flits.inv.src) == hr_home && hr_ask_cycle == 0) begin
          hr_ask_cycle = cycle;
          hr_ask_epoch = flits.inv.epoch;
        end
      end

      if (hr_victim >= 0) begin
        flits = tb_top.ring_flits[hr_victim];
        if (flits.inv_valid && flits.inv.msg == InvRequest && int'(flits.inv.src) == hr_victim) begin
          seen.inv = flits.inv;
          hr_from_victim.push_back(seen);
        end
        flits = tb_top.ring_flits[(hr_victim + NumTiles - 1) % NumTiles];
        if (flits.inv_valid && ((flits.inv.msg == InvDone && int'(flits.inv.dst) == hr_victim) ||
                                flits.inv.msg == InvBroadcast)) begin
          seen.inv = flits.inv;
          hr_to_victim.push_back(seen);
        end
      end

      if (hr_requester >= 0) begin
        flits = tb_top.ring_flits[(hr_requester + NumTiles - 1) % NumTiles];
        if (flits.inv_valid && flits.inv.msg == InvBroadcast) begin
          seen.inv = flits.inv;
          hr_to_requester.push_back(seen);
        end
        if (flits.rsp_valid && int'(flits.rsp.dst) == hr_requester) begin
          hr_rsp_t answer;
          answer.cycle = cycle;
          answer.rsp = flits.rsp.rsp;
          hr_rsp_in.push_back(answer);
        end
        flits = tb_top.ring_flits[hr_requester];
        if (flits.inv_valid && flits.inv.msg == InvAck && int'(flits.inv.src) == hr_requester) begin
          seen.inv = flits.inv;
          hr_from_requester.push_back(seen);
        end
      end

      if (hr_home >= 0 && hr_requester >= 0 && hr_held_left == 0) begin
        flits = tb_top.ring_flits[hr_home];
        if (flits.rsp_valid && int'(flits.rsp.dst) == hr_requester && flits.rsp.rsp.hold) hr_held_left = cycle;
      end
    end
  end

  // Background traffic

  bit hr_feed_on = 1'b0;
  bit hr_stop_at_ask = 1'b0;
  bit hr_load[MaxTiles];
  bit hr_fence_from[MaxTiles];
  bit hr_inbound_to[MaxTiles];
  int hr_load_pages[$];

  // Keep the chosen tiles missing on load pages away from the held walk's slice, and keep ASID fences
  // of the held walk's space queued at the chosen fence and cluster ports
  task automatic hr_feed(wren_tb_space load, logic [AsidWidth-1:0] asid);
    int ports [2] = '{PortInst, PortData1};
    while (hr_feed_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (tile_in_reset[t]) continue;
        if (hr_load[t]) begin
          foreach (ports[k]) begin
            if (lookup_q[t][ports[k]].size() == 0) begin
              int index = hr_load_pages[$urandom % hr_load_pages.size()];
              wren_access_e access = (ports[k] == PortInst) ? AccExec : data_access(30);
              lookup(t, ports[k], make_req(load.addr_in(index), access, PrivS, load.ctx()), pick(0, 40));
            end
          end
        end
        if (hr_stop_at_ask && hr_ask_cycle != 0) continue;
        if (hr_fence_from[t] && fence_q[t].size() == 0 && !fence_busy[t]) begin
          fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
        end
        if (hr_inbound_to[t] && cluster_in_q[t].size() == 0 && !cl_in_busy[t]) begin
          cluster_in_q[t].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
        end
      end
      step(1);
    end
  endtask

  function automatic void hr_quiet();
    for (int t = 0; t < NumTiles; t++) begin
      hr_load[t] = 1'b0;
      hr_fence_from[t] = 1'b0;
      hr_inbound_to[t] = 1'b0;
    end
  endfunction

  // Bounds of the interface specification (Longest reset, Lost messages)

  localparam longint unsigned HrTimeout = longint'(Cfg.sdn_timeout);
  localparam longint unsigned HrQueue = 2 * longint'(NumTiles);
  localparam longint unsigned HrBroadcast = HrTimeout + 2 * longint'(NumTiles) + 40;
  localparam longint unsigned HrAccess = longint'(Cfg.mem_latency_bound) + 32;
  localparam longint unsigned HrTail = 2048 + 64 * longint'(NumTiles) + 2 + 96;
  localparam longint unsigned HrHold = HrAccess + 53 * HrAccess + HrTail;
  localparam longint unsigned HrBetween = HrBroadcast + HrHold;
  localparam longint unsigned HrHoldLimit = longint'(Cfg.sdn_hold_limit);
  localparam longint unsigned HrSyncAlone = HrHoldLimit + HrBroadcast;
  localparam longint unsigned HrSyncStream = HrHoldLimit + (HrQueue - 1) * HrBetween + HrBroadcast;

  // Index of the first broadcast copy of an epoch leaving tile 0, or -1
  function automatic int hr_broadcast_of(logic [EpochWidth-1:0] epoch);
    foreach (hr_from_seq[i]) begin
      if (hr_from_seq[i].inv.msg == InvBroadcast && hr_from_seq[i].inv.epoch == epoch) return i;
    end
    return -1;
  endfunction

  // Cycle at which the done of a broadcast left tile 0. A done to tile 0 itself stays in the tile, so
  // the last acknowledgement of the epoch to reach tile 0 over the ring stands in for it, which is no
  // later than the done.
  function automatic longint unsigned hr_done_of(int held, output string how);
    wren_inv_msg_t first = hr_from_seq[held].inv;
    longint unsigned last_ack = 0;
    how = "no done or acknowledgement seen";
    if (int'(first.origin) != 0) begin
      for (int i = held + 1; i < hr_from_seq.size(); i++) begin
        wren_inv_msg_t inv = hr_from_seq[i].inv;
        if (inv.msg == InvDone && inv.dst == first.origin && inv.slot == first.slot && inv.reqnum == first.reqnum) begin
          how = $sformatf("its done to tile %0d left tile 0", first.origin);
          return hr_from_seq[i].cycle;
        end
      end
    end
    foreach (hr_to_seq[i]) begin
      if (hr_to_seq[i].inv.msg == InvAck && hr_to_seq[i].inv.epoch == first.epoch) last_ack = hr_to_seq[i].cycle;
    end
    if (last_ack != 0) how = "its last acknowledgement over the ring reached tile 0, standing in for its done";
    return last_ack;
  endfunction

  // Index of the first broadcast copy after a given one with another epoch, or -1
  function automatic int hr_next_broadcast(int held);
    for (int i = held + 1; i < hr_from_seq.size(); i++) begin
      if (hr_from_seq[i].inv.msg == InvBroadcast && hr_from_seq[i].inv.epoch != hr_from_seq[held].inv.epoch) return i;
    end
    return -1;
  endfunction

  // Cycle at which the done of the reset tile's sync reached it, and the number of syncs it sent
  function automatic longint unsigned hr_sync_done(int victim, longint unsigned up, output int syncs);
    wren_inv_msg_t sent[$];
    int next = 0;
    syncs = 0;
    foreach (hr_to_victim[i]) begin
      while (next < hr_from_victim.size() && hr_from_victim[next].cycle < hr_to_victim[i].cycle) begin
        if (hr_from_victim[next].cycle >= up && hr_from_victim[next].inv.sync) begin
          sent.push_back(hr_from_victim[next].inv);
          syncs++;
        end
        next++;
      end
      if (hr_to_victim[i].cycle < up || hr_to_victim[i].inv.msg != InvDone) continue;
      foreach (sent[k]) begin
        if (sent[k].slot == hr_to_victim[i].inv.slot && sent[k].reqnum == hr_to_victim[i].inv.reqnum) begin
          return hr_to_victim[i].cycle;
        end
      end
    end
    return 0;
  endfunction

  // Fail a lookup that was not answered once with a page's frame
  function automatic void hr_expect_answer(int tile, int port, logic [63:0] va, longint unsigned frame, string what,
                                           string kind);
    int found = 0;
    lookup_done_t entry;
    foreach (done_log[tile][port][i]) begin
      if ((done_log[tile][port][i].req.vaddr >> 12) == (va >> 12)) begin
        found++;
        entry = done_log[tile][port][i];
      end
    end
    if (found != 1) begin
      fail($sformatf("%s: tile %0d port %s va %h answered %0d times, expected once", what, tile, port_name(port), va,
                     found), kind);
    end else if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != frame) begin
      fail($sformatf("%s: tile %0d port %s va %h expected {ok ppn %h} seen %s", what, tile, port_name(port), va,
                     frame, rsp_text(entry.rsp)), kind);
    end else begin
      pass_check();
    end
  endfunction

  // A tile that leaves reset during a hold

  // One hold that runs to its limit, because the first release or count on the link into tile 0 is
  // lost, with the victim reset in it. Alone, one tile fences at a time and stops once the held walk's
  // home asks for the hold, so the victim's sync is the only request queued behind the hold. In a
  // stream, every fence and cluster port of every tile keeps an ASID fence queued throughout.
  task automatic hr_reset_in_hold(bit stream, wren_tb_space sp, int held, wren_tb_space load, int requester,
                                  int victim, int fencer);
    string name = stream ? "stream" : "alone";
    longint unsigned bound = stream ? HrSyncStream : HrSyncAlone;
    longint unsigned limit = 400000;
    longint unsigned start;
    longint unsigned reset_start;
    longint unsigned up;
    longint unsigned hold_start;
    longint unsigned hold_end;
    longint unsigned sync_done;
    longint unsigned fences_before;
    string how;
    int held_bcast;
    int next_bcast;
    int syncs;
    int first_page [NumPorts];
    int unsigned length = pick(2, 8);
    bit opened;
    logic [EpochWidth-1:0] epoch;

    // Arm the loss, trace the invalidation flits, and miss the held page
    hr_clear_tap();
    hr_victim = victim;
    hr_tap_on = 1'b1;
    inv_drop_cycle = 0;
    inv_drop_msg = InvRelease;
    inv_drop_link = 0;
    inv_drop_armed = 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      hr_load[t] = 1'b1;
      hr_fence_from[t] = stream || t == fencer;
      hr_inbound_to[t] = stream;
    end
    hr_stop_at_ask = !stream;
    fences_before = fences_done;
    start = cycle;
    note($sformatf("%s: page %h walked cold on tile %0d for tile %0d, %s, first release or count into tile 0 lost",
                   name, sp.page_va[held], hr_home, requester,
                   stream ? string'("ASID fences queued at every fence and cluster port")
                          : $sformatf("ASID fences from tile %0d one at a time until the hold is asked", fencer)));
    lookup(requester, PortData0, make_req(sp.addr_in(held), AccLoad, PrivS, sp.ctx()));

    // Wait for the loss, which comes once the held walk has answered in the hold
    while (inv_drop_cycle == 0 && cycle - start < limit) step(1);
    expect_reached(inv_drop_cycle != 0, $sformatf("%s: the loss of a release or count on the link into tile 0", name),
                   32'(limit));
    if (inv_drop_cycle == 0) begin
      inv_drop_armed = 1'b0;
      inv_drop_link = -1;
      hr_quiet();
      hr_tap_on = 1'b0;
      return;
    end
    epoch = inv_drop_epoch;
    note($sformatf("%s: release or count of epoch %h lost at cycle %0d, hold asked at cycle %0d with epoch %h", name,
                   epoch, inv_drop_cycle, hr_ask_cycle, hr_ask_epoch));
    inv_drop_link = -1;

    // Reset the victim inside the hold, with a lookup waiting at every port as it leaves reset
    step(pick(16, 2000));
    hr_load[victim] = 1'b0;
    hr_fence_from[victim] = 1'b0;
    hr_inbound_to[victim] = 1'b0;
    @(negedge clk_i);
    rst_no[victim] = 1'b0;
    tile_in_reset[victim] = 1'b1;
    rst_first_clear(victim);
    rst_first_on[victim] = 1'b1;
    for (int p = 0; p < NumPorts; p++) lookup_q[victim][p].delete();
    fence_q[victim].delete();
    reset_start = cycle;
    note($sformatf("%s: tile %0d reset for %0d cycles in the hold", name, victim, length));
    step(length);
    for (int p = 0; p < NumPorts; p++) begin
      first_page[p] = hr_load_pages[$urandom % hr_load_pages.size()];
      lookup(victim, p, make_req(load.addr_in(first_page[p]), (p == PortInst) ? AccExec : AccLoad, PrivS, load.ctx()));
    end
    @(negedge clk_i);
    rst_no[victim] = 1'b1;
    tile_in_reset[victim] = 1'b0;
    tile_up_cycle[victim] = cycle + 2;
    up = tile_up_cycle[victim];

    // Wait until every lookup port of the victim has opened
    opened = 1'b0;
    while (!opened && cycle < up + bound + 20000) begin
      step(1);
      opened = 1'b1;
      for (int p = 0; p < NumPorts; p++) if (rst_first_ready[victim][p] == 0) opened = 1'b0;
    end
    rst_first_on[victim] = 1'b0;
    note($sformatf("%s: tile %0d left reset at cycle %0d, lookup ports %s at cycles %0d, %0d and %0d", name, victim,
                   up, opened ? string'("opened") : string'("not all opened"), rst_first_ready[victim][PortInst],
                   rst_first_ready[victim][PortData0], rst_first_ready[victim][PortData1]));

    // Find the hold, from the done of the broadcast that asked for it to the next broadcast
    held_bcast = hr_broadcast_of(epoch);
    if (held_bcast < 0) begin
      fail($sformatf("%s: no broadcast of epoch %h left tile 0", name, epoch), "hold tile reset scenario");
      hr_quiet();
      hr_tap_on = 1'b0;
      return;
    end
    hold_start = hr_done_of(held_bcast, how);
    next_bcast = hr_next_broadcast(held_bcast);
    hold_end = (next_bcast >= 0) ? hr_from_seq[next_bcast].cycle : 0;
    note($sformatf("%s: broadcast of epoch %h from tile %0d left tile 0 at cycle %0d, %s at cycle %0d, next broadcast at cycle %0d (%0d cycles later)",
                   name, epoch, hr_from_seq[held_bcast].inv.origin, hr_from_seq[held_bcast].cycle, how, hold_start,
                   hold_end, (hold_end > hold_start) ? hold_end - hold_start : 0));
    if (hold_start == 0 || hold_end == 0 || up <= hold_start || up >= hold_end) begin
      fail($sformatf("%s: tile %0d left reset at cycle %0d, outside the hold from cycle %0d to %0d", name, victim, up,
                     hold_start, hold_end), "hold tile reset scenario");
    end else begin
      pass_check();
    end

    // Alone, the sync must be the first broadcast after the hold
    if (!stream && next_bcast >= 0) begin
      wren_inv_msg_t inv = hr_from_seq[next_bcast].inv;
      if (!inv.sync || int'(inv.origin) != victim) begin
        fail($sformatf("alone: the first broadcast after the hold has epoch %h, sync %0d, origin %0d, expected the sync of tile %0d",
                       inv.epoch, inv.sync, inv.origin, victim), "hold tile reset scenario");
      end else begin
        pass_check();
      end
    end

    // The sync completes, and the ports open after it, within the bound of the done that started the hold
    sync_done = hr_sync_done(victim, up, syncs);
    note($sformatf("%s: tile %0d sent %0d syncs after its reset, the done of one reached it at cycle %0d, %0d cycles after the done that started the hold, bound %0d",
                   name, victim, syncs, sync_done, (sync_done > hold_start) ? sync_done - hold_start : 0, bound));
    if (sync_done == 0) begin
      fail($sformatf("%s: no done of a sync of tile %0d reached it within %0d cycles of its reset", name, victim,
                     bound + 20000), "hold tile reset sync");
    end else if (sync_done - hold_start > bound) begin
      fail($sformatf("%s: the sync of tile %0d completed %0d cycles after the done that started the hold, expected at most %0d",
                     name, victim, sync_done - hold_start, bound), "hold tile reset sync");
    end else begin
      pass_check();
    end
    for (int p = 0; p < NumPorts; p++) begin
      longint unsigned ready = rst_first_ready[victim][p];
      if (ready == 0 || ready - hold_start > bound) begin
        fail($sformatf("%s: tile %0d port %s opened at cycle %0d, %0d cycles after the done that started the hold at cycle %0d, expected at most %0d",
                       name, victim, port_name(p), ready, (ready > hold_start) ? ready - hold_start : 0, hold_start,
                       bound), "hold tile reset ports");
      end else if (sync_done == 0 || ready <= sync_done) begin
        fail($sformatf("%s: tile %0d port %s ready at cycle %0d, before the done of its sync reached it (cycle %0d)",
                       name, victim, port_name(p), ready, sync_done), "hold tile reset ports");
      end else if (!rst_first_offered[victim][p]) begin
        fail($sformatf("%s: tile %0d port %s had no lookup offered in its first ready cycle %0d", name, victim,
                       port_name(p), ready), "hold tile reset ports");
      end else begin
        pass_check();
      end
    end

    // Let the victim load and, in a stream, fence again, then stop and let every request finish
    hr_load[victim] = 1'b1;
    hr_fence_from[victim] = stream;
    hr_inbound_to[victim] = stream;
    if (stream) step(5000);
    hr_quiet();
    step(8);
    wait_idle($sformatf("%s: the traffic after the reset in the hold", name));
    hr_tap_on = 1'b0;

    // The first lookup of each port, the held lookup, and the fences of the round
    for (int p = 0; p < NumPorts; p++) begin
      int found = 0;
      lookup_done_t entry;
      foreach (done_log[victim][p][i]) begin
        if (done_log[victim][p][i].accepted == rst_first_ready[victim][p] &&
            done_log[victim][p][i].req.vaddr == rst_first_vaddr[victim][p]) begin
          found++;
          entry = done_log[victim][p][i];
        end
      end
      if (found != 1) begin
        fail($sformatf("%s: tile %0d port %s lookup taken in the first ready cycle %0d answered %0d times, expected once",
                       name, victim, port_name(p), rst_first_ready[victim][p], found), "hold tile reset first lookup");
      end else if ((entry.req.vaddr >> 12) != (load.page_va[first_page[p]] >> 12) || entry.rsp.fault != FaultNone ||
                   longint'(entry.rsp.ppn) != load.page_ppn[first_page[p]]) begin
        fail($sformatf("%s: tile %0d port %s lookup of %h taken in the first ready cycle, expected va %h {ok ppn %h} seen %s",
                       name, victim, port_name(p), entry.req.vaddr, load.page_va[first_page[p]],
                       load.page_ppn[first_page[p]], rsp_text(entry.rsp)), "hold tile reset first lookup");
      end else begin
        pass_check();
      end
    end
    hr_expect_answer(requester, PortData0, sp.page_va[held], sp.page_ppn[held], $sformatf("%s: held lookup", name),
                     "hold tile reset held lookup");
    note($sformatf("%s: %0d fences, commands and inbound invalidates done in the round", name,
                   fences_done - fences_before));
    rst_expect_no_sdn_record($sformatf("after the %s round", name));
    clear_logs();
  endtask

  task automatic test_hold_tile_reset();
    logic [AsidWidth-1:0] asid = 16'h3c;
    wren_tb_space sp = new(TbSv39, asid);
    wren_tb_space load = new(TbSv39, 16'h3d);
    int home = NumTiles - 1;
    int requester = 0;
    int victim = NumTiles / 2;
    int fencer = 1;
    int held[$];
    place(sp);
    place(load);
    for (int i = 0; i < 256 && held.size() < 2; i++) begin
      int added = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(sp.page_va[added], '0) == home) held.push_back(added);
    end
    hr_load_pages.delete();
    for (int i = 0; i < 48 * NumTiles; i++) begin
      int added = load.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(load.page_va[added], '0) != home) hr_load_pages.push_back(added);
    end
    if (held.size() < 2) begin
      fail($sformatf("fewer than two pages homed on tile %0d", home));
      return;
    end

    // Slow the reads of the held walk's home past the time of one fence
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = (t == home) ? 700 : 20;
      rd_lat_max[t] = (t == home) ? 1000 : 120;
    end
    watchdog_limit = 1500000;
    hr_home = home;
    hr_requester = -1;
    hr_quiet();
    wait_drain();
    log_done = 1'b1;
    clear_logs();
    note($sformatf("bounds from the done that starts a hold: L_h + B = %0d alone, L_h + (Q - 1) x D + B = %0d in a stream (B %0d, H %0d, D %0d, Q %0d)",
                   HrSyncAlone, HrSyncStream, HrBroadcast, HrHold, HrBetween, HrQueue));
    note($sformatf("tile %0d misses pages homed on tile %0d, tile %0d is reset, every tile misses on its I and D1 ports",
                   requester, home, victim));
    hr_feed_on = 1'b1;
    fork
      hr_feed(load, asid);
    join_none

    hr_reset_in_hold(1'b0, sp, held[0], load, requester, victim, fencer);
    hr_reset_in_hold(1'b1, sp, held[1], load, requester, victim, fencer);

    hr_feed_on = 1'b0;
    step(8);
    wait_idle("the end of the rounds");
    hr_home = -1;
    hr_victim = -1;
    log_done = 1'b0;
  endtask

  // A tile on the route of a held answer held in reset past the hold limit

  task automatic test_hold_path_reset();
    logic [AsidWidth-1:0] asid = 16'h3e;
    wren_tb_space sp = new(TbSv39, asid);
    wren_tb_space load = new(TbSv39, 16'h3f);
    int home = NumTiles - 1;
    int requester = (NumTiles > 2) ? NumTiles / 2 - 1 : 0;
    int path = (NumTiles > 2) ? 1 : home;
    int index = -1;
    longint unsigned old_frame;
    longint unsigned new_frame = 0;
    longint unsigned start;
    longint unsigned waited;
    longint unsigned length;
    longint unsigned reset_start;
    longint unsigned reset_end;
    longint unsigned moved = 0;
    longint unsigned limit_cycle = 0;
    longint unsigned next_poll = 0;
    longint unsigned held_in = 0;
    longint unsigned cmd_done;
    longint unsigned cleaned = 0;
    longint unsigned old_fill = 0;
    longint unsigned retry_limit = miss_limit(requester);
    wren_fence_req_t cmd_op;
    logic [EpochWidth-1:0] cmd_epoch = '0;
    bit cmd_seen = 1'b0;
    string clean_how = "no broadcast of the command was seen";
    bit timed_out = 1'b0;
    int unsigned others = 0;
    int held_bcast;
    int next_bcast;
    string how;
    place(sp);
    place(load);
    for (int i = 0; i < 256 && index < 0; i++) begin
      int added = sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(sp.page_va[added], '0) == home) index = added;
    end
    if (index < 0) begin
      fail($sformatf("no page homed on tile %0d", home));
      return;
    end
    old_frame = sp.page_ppn[index];
    hr_load_pages.delete();
    for (int i = 0; i < 16 * NumTiles; i++) begin
      int added = load.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      int load_home = home_of(load.page_va[added], '0);
      if (load_home > requester && load_home < home) hr_load_pages.push_back(added);
    end

    // Slow the reads of the held walk's home past the time of one fence
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = (t == home) ? 700 : 20;
      rd_lat_max[t] = (t == home) ? 1000 : 120;
    end
    watchdog_limit = 1000000;
    wait_drain();
    log_done = 1'b1;
    clear_logs();
    if (NumTiles > 2) begin
      note($sformatf("the answers of tile %0d to tile %0d cross tiles 0 to %0d, and tile %0d is reset", home, requester,
                     requester - 1, path));
      note($sformatf("tile %0d misses %0d pages homed on tiles %0d to %0d on its I and D1 ports, whose answers queue on the same route",
                     requester, hr_load_pages.size(), requester + 1, home - 1));
    end else begin
      note($sformatf("on two tiles no third tile lies on the route from tile %0d to tile %0d, so the held walk's home is reset",
                     home, requester));
    end

    // Loop ASID fences from every tile until the held walk's home asks for a hold
    hr_clear_tap();
    hr_home = home;
    hr_requester = requester;
    hr_victim = -1;
    hr_tap_on = 1'b1;
    watch_vpn = sp.page_va[index][49:12];
    for (int t = 0; t < NumTiles; t++) watch_reqs[t] = '{0, 0};
    watch_on = 1'b1;
    hr_quiet();
    for (int t = 0; t < NumTiles; t++) hr_fence_from[t] = 1'b1;
    hr_load[requester] = NumTiles > 2 && hr_load_pages.size() > 0;
    hr_stop_at_ask = 1'b1;
    hr_feed_on = 1'b1;
    fork
      hr_feed(load, asid);
    join_none
    start = cycle;
    note($sformatf("page %h walked cold on tile %0d for tile %0d, ASID %h fences looping from every tile",
                   sp.page_va[index], home, requester, asid));
    lookup(requester, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    while (hr_ask_cycle == 0 && cycle - start < 400000) step(1);
    expect_reached(hr_ask_cycle != 0, $sformatf("a hold asked by tile %0d", home), 400000);
    if (hr_ask_cycle == 0) begin
      hr_feed_on = 1'b0;
      hr_tap_on = 1'b0;
      watch_on = 1'b0;
      return;
    end
    note($sformatf("tile %0d asked for a hold with epoch %h at cycle %0d, fences stop", home, hr_ask_epoch,
                   hr_ask_cycle));

    // Reset the route tile once its acknowledgement of that epoch has left it, for longer than the hold limit
    waited = 0;
    while (!(rst_ack_any[path] && rst_ack_epoch[path] == hr_ask_epoch) && waited < 4096) begin
      step(1);
      waited++;
    end
    expect_reached(rst_ack_any[path] && rst_ack_epoch[path] == hr_ask_epoch,
                   $sformatf("the acknowledgement of epoch %h leaving tile %0d", hr_ask_epoch, path), 4096);
    length = HrHoldLimit + pick(2000, 4000);
    fork
      reset_tile(path, 32'(length));
    join_none
    step(2);
    reset_start = cycle;

    // Move the page once the held answer has left its home, fence it with a command from tile 0, and
    // watch tile 0's record of a hold that ended at its limit
    while (tile_in_reset[path]) begin
      if (moved == 0 && (hr_held_left != 0 || cycle - reset_start > 8000)) begin
        new_frame = data_ppn(Size4K);
        ptb.who = "store";
        mem.store(sp.leaf_of(index), make_pte(new_frame, PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
        cmd_op = make_fence(FenceSfenceVma, 1'b1, sp.page_va[index], 1'b0, '0, '0);
        cmd_q[0].push_back(cmd_op);
        moved = cycle;
        note($sformatf("page %h moved from frame %h to %h and a command from tile 0 fences it, the held answer %s",
                       sp.page_va[index], old_frame, new_frame,
                       (hr_held_left != 0) ? $sformatf("left tile %0d at cycle %0d", home, hr_held_left)
                                           : string'("has not left its home")));
      end
      if (!timed_out && cycle >= next_poll) begin
        poll_hold_record(timed_out, others);
        if (timed_out) limit_cycle = cycle;
        next_poll = cycle + 16;
      end
      step(1);
    end
    reset_end = cycle;
    hr_load[requester] = 1'b0;
    note($sformatf("tile %0d left reset after %0d cycles", path, reset_end - reset_start));
    expect_reached(moved != 0, "the move of the held page during the reset", 32'(length));

    // The hold ends at its limit while the route tile is in reset
    if (!timed_out) begin
      fail($sformatf("no INV_RETRY record of a hold at its limit on tile 0 while tile %0d was in reset for %0d cycles",
                     path, reset_end - reset_start), "path reset hold limit");
    end else begin
      note($sformatf("[%0d] INV_RETRY record of a hold at its limit read on tile 0, %0d cycles into the reset",
                     limit_cycle, limit_cycle - reset_start));
      pass_check();
    end
    if (NumTiles > 2) begin
      expect_reached(hr_held_left > reset_start, $sformatf("the held answer leaving tile %0d during the reset", home),
                     32'(length));
    end

    // Wait for the lookup and the command
    start = cycle;
    while (done_log[requester][PortData0].size() == 0 && cycle - start < retry_limit) step(16);
    while ((cmd_q[0].size() > 0 || cmd_busy[0]) && cycle - start < StallLimit) step(16);
    cmd_done = cmd_done_cycle[0];
    if (cmd_q[0].size() > 0 || cmd_busy[0]) begin
      fail($sformatf("the command from tile 0 was not answered within %0d cycles", cycle - start), "path reset command");
      cmd_done = cycle;
    end else begin
      expect_status("command moving the held page", 0, cmd_status[0], StatusOk);
    end
    wait_idle("the lookup and the command after the reset");
    watch_on = 1'b0;
    hr_tap_on = 1'b0;

    // Show the hold, the answers that reached the requester, and the broadcasts that reached it
    held_bcast = hr_broadcast_of(hr_ask_epoch);
    if (held_bcast >= 0) begin
      longint unsigned hold_start = hr_done_of(held_bcast, how);
      next_bcast = hr_next_broadcast(held_bcast);
      note($sformatf("broadcast of epoch %h left tile 0 at cycle %0d, %s at cycle %0d, next broadcast left tile 0 at cycle %0d",
                     hr_ask_epoch, hr_from_seq[held_bcast].cycle, how, hold_start,
                     (next_bcast >= 0) ? hr_from_seq[next_bcast].cycle : 0));
    end
    begin
      int shown = 0;
      longint unsigned bcast_in = 0;
      foreach (hr_rsp_in[i]) begin
        longint unsigned ppn = longint'(hr_rsp_in[i].rsp.xlate.ppn);
        if (hr_rsp_in[i].rsp.hold && held_in == 0) held_in = hr_rsp_in[i].cycle;
        if (shown < 8 && (hr_rsp_in[i].rsp.hold || ppn == old_frame || ppn == new_frame)) begin
          shown++;
          note($sformatf("[%0d] answer into tile %0d: port %0d entry %0d generation %0d hold %0d epoch %h %s ppn %h",
                         hr_rsp_in[i].cycle, requester, hr_rsp_in[i].rsp.requester.port,
                         hr_rsp_in[i].rsp.requester.entry, hr_rsp_in[i].rsp.requester.gen, hr_rsp_in[i].rsp.hold,
                         hr_rsp_in[i].rsp.epoch, fault_name(hr_rsp_in[i].rsp.fault), hr_rsp_in[i].rsp.xlate.ppn));
        end
      end
      foreach (hr_to_requester[i]) begin
        if (hr_to_requester[i].cycle >= reset_start) begin
          bcast_in = hr_to_requester[i].cycle;
          note($sformatf("[%0d] first broadcast into tile %0d after the reset began: epoch %h origin %0d sync %0d",
                         bcast_in, requester, hr_to_requester[i].inv.epoch, hr_to_requester[i].inv.origin,
                         hr_to_requester[i].inv.sync));
          break;
        end
      end
      if (held_in == 0) begin
        note($sformatf("no held answer reached tile %0d", requester));
      end else if (bcast_in != 0 && bcast_in < held_in) begin
        note($sformatf("the next broadcast reached tile %0d %0d cycles before the held answer", requester,
                       held_in - bcast_in));
      end else begin
        note($sformatf("the held answer reached tile %0d ahead of the next broadcast", requester));
      end
    end
    note($sformatf("the data L1 of tile %0d sent %0d requests for the page to tile %0d", requester,
                   watch_reqs[requester][int'(PortD)], home));

    // Find when the requester had cleaned the command's broadcast, and the fill of the old frame that
    // could have answered the lookup. Tile 0's acknowledgement stays inside the tile, so on tile 0 the command's
    // response, which follows it, stands in for it.
    foreach (hr_from_seq[i]) begin
      wren_inv_msg_t inv = hr_from_seq[i].inv;
      if (!cmd_seen && hr_from_seq[i].cycle >= moved && inv.msg == InvBroadcast && !inv.sync && inv.origin == 0 &&
          rst_same_op(inv.op, cmd_op)) begin
        cmd_seen = 1'b1;
        cmd_epoch = inv.epoch;
        note($sformatf("[%0d] broadcast of the command with epoch %h left tile 0", hr_from_seq[i].cycle, cmd_epoch));
      end
    end
    if (cmd_seen && requester != 0) begin
      foreach (hr_from_requester[i]) begin
        if (cleaned == 0 && hr_from_requester[i].inv.epoch == cmd_epoch) cleaned = hr_from_requester[i].cycle;
      end
      clean_how = $sformatf("tile %0d's acknowledgement of epoch %h left it", requester, cmd_epoch);
    end else if (cmd_seen) begin
      cleaned = cmd_done;
      clean_how = "tile 0 took the command's response";
    end
    foreach (hr_rsp_in[i]) begin
      if (hr_rsp_in[i].rsp.fault == FaultNone && longint'(hr_rsp_in[i].rsp.xlate.ppn) == old_frame &&
          (done_log[requester][PortData0].size() == 0 ||
           hr_rsp_in[i].cycle <= done_log[requester][PortData0][0].answered)) begin
        old_fill = hr_rsp_in[i].cycle;
      end
    end
    note($sformatf("%s at cycle %0d, the last fill of the old frame to reach tile %0d before the lookup's answer came at cycle %0d (0 for none)",
                   clean_how, cleaned, requester, old_fill));

    // One answer with a translation, before the retry limit, and the new frame once the command is done
    if (done_log[requester][PortData0].size() != 1) begin
      fail($sformatf("the lookup of %h logged %0d responses, expected one", sp.page_va[index],
                     done_log[requester][PortData0].size()), "path reset lookup");
    end else begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      note($sformatf("lookup answered with %s %0d cycles after it was accepted, %s the command completed", rsp_text(entry.rsp),
                     entry.answered - entry.accepted, (entry.answered > cmd_done) ? string'("after") : string'("before")));
      if (entry.rsp.fault != FaultNone ||
          (longint'(entry.rsp.ppn) != old_frame && longint'(entry.rsp.ppn) != new_frame)) begin
        fail($sformatf("tile %0d va %h expected {ok ppn %h} or {ok ppn %h} seen %s after %0d cycles", requester,
                       sp.page_va[index], old_frame, new_frame, rsp_text(entry.rsp), entry.answered - entry.accepted),
             "path reset lookup");
      end else if (entry.answered - entry.accepted >= retry_limit) begin
        fail($sformatf("tile %0d va %h answered %0d cycles after acceptance, at or past its retry limit of %0d",
                       requester, sp.page_va[index], entry.answered - entry.accepted, retry_limit),
             "path reset lookup");
      end else if (cleaned == 0) begin
        fail($sformatf("no cycle found by which tile %0d had cleaned the broadcast of the command that moved %h (broadcast seen %0d)",
                       requester, sp.page_va[index], cmd_seen), "path reset stale answer");
      end else if (longint'(entry.rsp.ppn) != new_frame && (old_fill == 0 || old_fill >= cleaned)) begin
        fail($sformatf("tile %0d va %h answered at cycle %0d with the invalidated frame %h, whose last fill before the answer reached the tile at cycle %0d, after %s at cycle %0d",
                       requester, sp.page_va[index], entry.answered, old_frame, old_fill, clean_how, cleaned),
             "path reset stale answer");
      end else begin
        pass_check();
      end
    end
    rst_expect_no_sdn_record("after the route tile's reset");

    // Every tile and port translates the page to its new frame after the command
    clear_logs();
    note("the moved page from every tile and port");
    for (int t = 0; t < NumTiles; t++) begin
      lookup(t, PortInst, make_req(sp.addr_in(index), AccExec, PrivS, sp.ctx()));
      lookup(t, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
      lookup(t, PortData1, make_req(sp.addr_in(index), AccStore, PrivS, sp.ctx()));
    end
    wait_idle("lookups of the moved page");
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        hr_expect_answer(t, p, sp.page_va[index], new_frame, "after the command", "path reset stale answer");
      end
    end
    hr_feed_on = 1'b0;
    step(8);
    hr_home = -1;
    hr_requester = -1;
    log_done = 1'b0;
    clear_logs();
  endtask
