// Starvation hold against a fence stream

  // Keep one fence in every tile's queue, and a global invalidate in every other tile's
  function automatic void feed_fences(int requester, logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid);
    for (int t = 0; t < NumTiles; t++) begin
      if (fence_q[t].size() == 0 && !fence_busy[t]) begin
        fence_q[t].push_back(make_fence(FenceHfenceVvma, 1'b0, '0, 1'b1, asid, vmid));
      end
      if (t != requester && cmd_q[t].size() == 0 && !cmd_busy[t]) begin
        cmd_q[t].push_back(make_fence(FenceHfenceGvma, 1'b0, '0, 1'b1, '0, vmid));
      end
    end
  endfunction

  // Keep the requester's other ports missing its L1 on pages that hit in the walker's slice, so
  // that responses crowd the ring's response class behind the held walk's answer
  function automatic void feed_load(int requester, wren_tb_space load, int pages[$], ref int next);
    int ports [2] = '{PortData1, PortInst};
    foreach (ports[k]) begin
      if (lookup_q[requester][ports[k]].size() < 2) begin
        lookup(requester, ports[k], make_req(load.addr_in(pages[next % pages.size()]),
                                             (ports[k] == PortInst) ? AccExec : AccLoad, PrivS, load.ctx()));
        next++;
      end
    end
  endfunction

  // Fail when the sequencer's hold ended at the timeout instead of at a release, then clear
  task automatic check_hold_released(int round);
    logic [31:0] status;
    logic [31:0] info;
    bit err;
    apb_access(0, 1'b0, 12'(12'h100 + 8 * int'(ErrInvRetry)), '0, status, err);
    apb_access(0, 1'b0, 12'(12'h104 + 8 * int'(ErrInvRetry)), '0, info, err);
    if (status[0] && info[3]) begin
      fail($sformatf("round %0d: the sequencer's hold ended at the timeout %0d times, no release reached it",
                     round, status[31:16]), "hold race");
    end else begin
      note($sformatf("round %0d: no hold ended at the timeout", round));
      pass_check();
    end
    if (status[0]) apb_access(0, 1'b1, 12'(12'h100 + 8 * int'(ErrInvRetry)), 32'h1, status, err);
  endtask

  // A cold nested walk homed on tile 0 for a lookup of the last tile, with fences of its guest
  // looping from every tile until it answers
  task automatic test_hold_race();
    logic [VmidWidth-1:0] vmid = 14'h7;
    logic [AsidWidth-1:0] asid = 16'h9;
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    wren_ctx_t ctx;
    logic [63:0] gva [$];
    longint unsigned ppn [$];
    int walker = 0;
    int requester = NumTiles - 1;
    int rounds = 0;
    wren_tb_space load = new(TbSv39, 16'h33);
    int load_pages [$];
    int next = 0;
    string crowding;
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    for (int i = 0; i < 64; i++) begin
      logic [63:0] va = 64'h5000_0000 + 64'(i) * 64'h20_0000;
      logic [63:0] page = 64'ha0000 + 64'(i) * 64'h200;
      longint unsigned frame = data_ppn(Size4K);
      ptb.map(TbSv39, vs_root, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, g_root, 1'b0, page << 12, frame, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
      gva.push_back(va);
      ppn.push_back(frame);
    end
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root, g_root, vmid);
    ctx.vsatp_asid = asid;
    for (int i = 0; i < 512; i++) begin
      int index = load.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(load.page_va[index], '0) == walker) load_pages.push_back(index);
    end

    // Slow every read past the time of one fence
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 30;
      rd_lat_max[t] = 50;
    end
    wait_drain();

    note($sformatf("warming %0d pages of the load space in the slice of tile %0d", load_pages.size(), walker));
    foreach (load_pages[k]) lookup(walker, PortData0, make_req(load.addr_in(load_pages[k]), AccLoad, PrivS, load.ctx()));
    wait_idle("load space warm-up");
    check_hold_released(0);
    log_done = 1'b1;

    // The first round runs alone, the later ones under response traffic to the requester
    for (int i = 0; i < gva.size() && rounds < 4; i++) begin
      longint unsigned start = cycle;
      longint unsigned broadcasts = inv_seen_count[requester][int'(InvBroadcast)];
      longint unsigned fences = fences_done;
      if (home_of(gva[i], vmid) != walker) continue;
      rounds++;
      crowding = (rounds > 1) ? ", responses crowding" : "";
      note($sformatf("round %0d: guest page %h walked cold on tile %0d for tile %0d, fences of VMID %h looping%s",
                     rounds, gva[i], walker, requester, vmid, crowding));
      clear_logs();
      lookup(requester, PortData0, guest_req(gva[i] + 64'h28, AccLoad, ctx));

      // Feed fences until the lookup is answered or has certainly passed its bound
      while (done_log[requester][PortData0].size() == 0 && cycle - start < ResponseBound + 2048) begin
        feed_fences(requester, asid, vmid);
        if (rounds > 1) feed_load(requester, load, load_pages, next);
        step(1);
      end
      note($sformatf("round %0d: lookup %s after %0d cycles, %0d broadcasts reached tile %0d, %0d fences done",
                     rounds, (done_log[requester][PortData0].size() == 0) ? "unanswered" : "answered",
                     cycle - start, inv_seen_count[requester][int'(InvBroadcast)] - broadcasts, requester,
                     fences_done - fences));
      wait_idle("fence stream");

      // The reference model has checked the answer, here it must also be the translation
      if (done_log[requester][PortData0].size() != 1) begin
        fail($sformatf("round %0d: the lookup of %h logged %0d responses (the held walk starved)", rounds, gva[i],
                       done_log[requester][PortData0].size()), "hold race");
      end else begin
        lookup_done_t entry = done_log[requester][PortData0][0];
        if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != ppn[i]) begin
          fail($sformatf("round %0d: tile %0d va %h expected {ok ppn %h} seen %s after %0d cycles", rounds,
                         requester, gva[i], ppn[i], rsp_text(entry.rsp), entry.answered - entry.accepted),
               "hold race");
        end else begin
          note($sformatf("round %0d: answered with frame %h in %0d cycles", rounds, ppn[i],
                         entry.answered - entry.accepted));
          pass_check();
        end
      end
      clear_logs();
      check_hold_released(rounds);
    end
    log_done = 1'b0;
    if (rounds == 0) fail($sformatf("no guest page homed on tile %0d", walker));
  endtask

  // A cold nested walk homed on tile 0, missed by both L1s of every tile, so that every other
  // requester merges behind tile 0's, with fences of its guest looping from every tile until
  // every lookup is answered. Each L1 of the other tiles must send its request once, because
  // a held walk's answer that the next broadcast overtakes is dropped and asked again.
  task automatic test_hold_merged();
    logic [VmidWidth-1:0] vmid = 14'h6;
    logic [AsidWidth-1:0] asid = 16'hb;
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    wren_ctx_t ctx;
    logic [63:0] gva [$];
    longint unsigned ppn [$];
    int walker = 0;
    int requester = NumTiles - 1;
    int ports [2] = '{PortData0, PortInst};
    int rounds = 0;
    wren_tb_space load = new(TbSv39, 16'h35);
    int load_pages [$];
    int next = 0;
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    for (int i = 0; i < 64; i++) begin
      logic [63:0] va = 64'h6000_0000 + 64'(i) * 64'h20_0000;
      logic [63:0] page = 64'hc0000 + 64'(i) * 64'h200;
      longint unsigned frame = data_ppn(Size4K);
      ptb.map(TbSv39, vs_root, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, g_root, 1'b0, page << 12, frame, Size4K, PteR | PteW | PteX | PteU | PteA | PteD, 2'd0);
      gva.push_back(va);
      ppn.push_back(frame);
    end
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root, g_root, vmid);
    ctx.vsatp_asid = asid;
    for (int i = 0; i < 512; i++) begin
      int index = load.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(load.page_va[index], '0) == walker) load_pages.push_back(index);
    end

    // Slow every read past the time of one fence
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 30;
      rd_lat_max[t] = 50;
    end
    wait_drain();

    note($sformatf("warming %0d pages of the load space in the slice of tile %0d", load_pages.size(), walker));
    foreach (load_pages[k]) lookup(walker, PortData0, make_req(load.addr_in(load_pages[k]), AccLoad, PrivS, load.ctx()));
    wait_idle("load space warm-up");
    check_hold_released(0);
    log_done = 1'b1;

    for (int i = 0; i < gva.size() && rounds < 4; i++) begin
      longint unsigned start = cycle;
      longint unsigned releases = inv_seen_count[walker][int'(InvRelease)];
      bit answered;
      string verdict;
      int asked_once;
      if (home_of(gva[i], vmid) != walker) continue;
      rounds++;
      note($sformatf("round %0d: guest page %h walked cold on tile %0d for both L1s of every tile",
                     rounds, gva[i], walker));
      clear_logs();
      watch_vpn = gva[i][49:12];
      for (int t = 0; t < NumTiles; t++) watch_reqs[t] = '{0, 0};
      watch_on = 1'b1;

      // Let every request reach the slice before the first fence, so that all of them merge
      for (int t = 0; t < NumTiles; t++) begin
        foreach (ports[n]) begin
          lookup(t, ports[n], guest_req(gva[i] + 64'h30, (ports[n] == PortInst) ? AccExec : AccLoad, ctx));
        end
      end
      step(40);

      // Feed fences, and from the second round misses that crowd the response class, until
      // every lookup is answered or has certainly passed its bound
      answered = 1'b0;
      while (!answered && cycle - start < ResponseBound + 2048) begin
        feed_fences(requester, asid, vmid);
        if (rounds > 1 && lookup_q[requester][PortData1].size() < 2) begin
          lookup(requester, PortData1, make_req(load.addr_in(load_pages[next % load_pages.size()]), AccLoad, PrivS,
                                                load.ctx()));
          next++;
        end
        step(1);
        answered = 1'b1;
        for (int t = 0; t < NumTiles; t++) foreach (ports[n]) if (done_log[t][ports[n]].size() == 0) answered = 1'b0;
      end
      verdict = answered ? "answered" : "unanswered";
      note($sformatf("round %0d: lookups %s after %0d cycles, %0d releases reached tile %0d over the ring",
                     rounds, verdict, cycle - start, inv_seen_count[walker][int'(InvRelease)] - releases, walker));
      wait_idle("fence stream");
      watch_on = 1'b0;

      // Each lookup is answered with the translation, and each L1 of the other tiles asked once
      for (int t = 0; t < NumTiles; t++) begin
        foreach (ports[n]) begin
          if (done_log[t][ports[n]].size() != 1) begin
            fail($sformatf("round %0d: tile %0d port %s logged %0d responses for %h", rounds, t,
                           port_name(ports[n]), done_log[t][ports[n]].size(), gva[i]), "hold merged");
          end else begin
            lookup_done_t entry = done_log[t][ports[n]][0];
            if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != ppn[i]) begin
              fail($sformatf("round %0d: tile %0d port %s va %h expected {ok ppn %h} seen %s", rounds, t,
                             port_name(ports[n]), gva[i], ppn[i], rsp_text(entry.rsp)), "hold merged");
            end else begin
              pass_check();
            end
          end
        end
      end
      asked_once = 0;
      for (int t = 0; t < NumTiles; t++) begin
        if (t == walker) continue;
        for (int port = 0; port < 2; port++) begin
          string l1 = (wren_port_e'(port) == PortI) ? "instruction" : "data";
          if (watch_reqs[t][port] != 1) begin
            fail($sformatf("round %0d: the %s L1 of tile %0d sent %0d requests for %h, a merged answer was dropped",
                           rounds, l1, t, watch_reqs[t][port], gva[i]), "hold merged");
          end else begin
            asked_once++;
            pass_check();
          end
        end
      end
      note($sformatf("round %0d: %0d of %0d remote L1s asked once", rounds, asked_once, 2 * (NumTiles - 1)));
      clear_logs();
      check_hold_released(rounds);
    end
    log_done = 1'b0;
    if (rounds == 0) fail($sformatf("no guest page homed on tile %0d", walker));
  endtask

  // Read tile 0's retry record, and clear it when its first event was another retransmission. A hold that
  // ends at its timeout raises a corrected event with bit 3 of the information set, but the record keeps only
  // the first event's information, so a slot's repeat recorded first would hide a later hold timeout.
  task automatic poll_hold_record(output bit timed_out, inout int unsigned others);
    logic [31:0] status;
    logic [31:0] info;
    bit err;
    timed_out = 1'b0;
    apb_access(0, 1'b0, 12'(12'h100 + 8 * int'(ErrInvRetry)), '0, status, err);
    if (!status[0]) return;
    apb_access(0, 1'b0, 12'(12'h104 + 8 * int'(ErrInvRetry)), '0, info, err);
    if (info[3]) begin
      timed_out = 1'b1;
    end else begin
      others += status[31:16];
      apb_access(0, 1'b1, 12'(12'h100 + 8 * int'(ErrInvRetry)), 32'h1, status, err);
    end
  endtask

  // A cold single-stage walk homed on tile 0 for a lookup of the last tile, with every read answered
  // in 700 to 1,000 cycles, inside the memory's latency bound, and ASID fences looping from every tile.
  // The walk restarts from the root at every broadcast until it holds the sequencer, and must then
  // complete in the hold, so no hold may end at its timeout.
  task automatic test_hold_slow_memory();
    logic [AsidWidth-1:0] asid = 16'h3a;
    wren_tb_space sp = new(TbSv39, asid);
    int walker = 0;
    int requester = NumTiles - 1;
    int index = -1;
    longint unsigned frame;
    longint unsigned start;
    longint unsigned broadcasts;
    string verdict;
    bit timed_out = 1'b0;
    int unsigned others = 0;
    place(sp);
    for (int i = 0; i < 64 && index < 0; i++) begin
      longint unsigned ppn = data_ppn(Size4K);
      int added = sp.add_next(ppn, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(sp.page_va[added], '0) == walker) begin
        index = added;
        frame = ppn;
      end
    end
    if (index < 0) begin
      fail($sformatf("no page homed on tile %0d", walker));
      return;
    end

    // Slow every read to near the memory's latency bound
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 700;
      rd_lat_max[t] = 1000;
    end
    wait_drain();
    check_hold_released(0);
    log_done = 1'b1;
    clear_logs();

    // Loop fences until the lookup is answered or a hold has ended at its timeout
    note($sformatf("page %h walked cold on tile %0d for tile %0d, reads in 700 to 1000 cycles, ASID %h fences looping from every tile",
                   sp.page_va[index], walker, requester, asid));
    start = cycle;
    broadcasts = inv_seen_count[requester][int'(InvBroadcast)];
    lookup(requester, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    while (done_log[requester][PortData0].size() == 0 && !timed_out && cycle - start < ResponseBound + 2048) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (fence_q[t].size() == 0 && !fence_busy[t]) fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
      end
      step(1);
      if ((cycle - start) % 16 == 0) poll_hold_record(timed_out, others);
    end
    verdict = (done_log[requester][PortData0].size() != 0) ? "answered" : "unanswered";
    note($sformatf("lookup %s after %0d cycles with the fences looping, %0d broadcasts reached tile %0d, %s, %0d other retransmissions recorded on tile 0 first",
                   verdict, cycle - start, inv_seen_count[requester][int'(InvBroadcast)] - broadcasts, requester,
                   timed_out ? string'("a hold ended at the timeout") : string'("no hold ended at the timeout"),
                   others));

    // Stop the fences and let the walk finish, then check the translation and the hold record
    wait_idle("fence stream");
    if (done_log[requester][PortData0].size() != 1) begin
      fail($sformatf("the lookup of %h logged %0d responses", sp.page_va[index], done_log[requester][PortData0].size()),
           "hold slow memory");
    end else begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != frame) begin
        fail($sformatf("tile %0d va %h expected {ok ppn %h} seen %s after %0d cycles", requester, sp.page_va[index],
                       frame, rsp_text(entry.rsp), entry.answered - entry.accepted), "hold slow memory");
      end else begin
        note($sformatf("answered with frame %h in %0d cycles", frame, entry.answered - entry.accepted));
        pass_check();
      end
    end
    clear_logs();
    check_hold_released(1);
    log_done = 1'b0;
  endtask

  // The fence stream and slow memory of hold_slow_memory, with the held walk's release lost on the link
  // into tile 0. The release is not repeated, so the hold must end at sdn_hold_limit with its corrected
  // record, the next broadcast must start within the hold limit and one broadcast of the done that started
  // the hold, and no fence may fail.
  task automatic test_hold_release_lost();
    logic [AsidWidth-1:0] asid = 16'h3b;
    wren_tb_space sp = new(TbSv39, asid);
    int walker = 0;
    int requester = NumTiles - 1;
    int next_tile = 1 % NumTiles;
    int index = -1;
    int lost = -1;
    int held = -1;
    int done = -1;
    int after = -1;
    longint unsigned frame;
    longint unsigned start;
    longint unsigned limit_cycle = 0;
    longint unsigned answer_cycle = 0;
    longint unsigned hold_limit = longint'(Cfg.sdn_hold_limit);
    longint unsigned longest_broadcast = longint'(Cfg.sdn_timeout) + 2 * NumTiles + 40;
    logic [EpochWidth-1:0] epoch;
    logic [31:0] status;
    bit timed_out = 1'b0;
    int unsigned others = 0;
    place(sp);
    for (int i = 0; i < 64 && index < 0; i++) begin
      longint unsigned ppn = data_ppn(Size4K);
      int added = sp.add_next(ppn, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      if (home_of(sp.page_va[added], '0) == walker) begin
        index = added;
        frame = ppn;
      end
    end
    if (index < 0) begin
      fail($sformatf("no page homed on tile %0d", walker));
      return;
    end

    // Slow every read to near the memory's latency bound
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 700;
      rd_lat_max[t] = 1000;
    end
    wait_drain();
    check_hold_released(0);
    clear_records();
    log_done = 1'b1;
    clear_logs();

    // Arm the loss of the first release on the link into tile 0, and trace the invalidation flits
    inv_drop_cycle = 0;
    inv_drop_msg = InvRelease;
    inv_drop_link = 0;
    inv_drop_armed = 1'b1;
    start_ring_tap();

    // Loop fences until the lookup is answered and a hold has ended at its limit
    note($sformatf("page %h walked cold on tile %0d for tile %0d, reads in 700 to 1000 cycles, ASID %h fences looping, first release lost",
                   sp.page_va[index], walker, requester, asid));
    start = cycle;
    lookup(requester, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    while ((done_log[requester][PortData0].size() == 0 || !timed_out) && cycle - start < ResponseBound + hold_limit &&
           (answer_cycle == 0 || cycle - answer_cycle < hold_limit + longest_broadcast + 1024)) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (fence_q[t].size() == 0 && !fence_busy[t]) fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b0, '0, 1'b1, asid, '0));
      end
      step(1);
      if (answer_cycle == 0 && done_log[requester][PortData0].size() != 0) answer_cycle = cycle;
      if ((cycle - start) % 16 == 0 && !timed_out) begin
        poll_hold_record(timed_out, others);
        if (timed_out) limit_cycle = cycle;
      end
    end
    inv_drop_armed = 1'b0;
    note($sformatf("lookup %s, %s after %0d cycles, %0d other retransmissions recorded on tile 0 first",
                   (done_log[requester][PortData0].size() != 0) ? string'("answered") : string'("unanswered"),
                   timed_out ? string'("a hold ended at its limit") : string'("no hold ended at its limit"),
                   cycle - start, others));

    // Stop the fences, let the broadcast after the hold reach tile 1, and stop the trace
    wait_idle("fence stream");
    step(4 * NumTiles + 8);
    stop_ring_tap();

    // The lookup, answered once with its translation
    if (done_log[requester][PortData0].size() != 1) begin
      fail($sformatf("the lookup of %h logged %0d responses", sp.page_va[index], done_log[requester][PortData0].size()),
           "release lost lookup");
    end else begin
      lookup_done_t entry = done_log[requester][PortData0][0];
      if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != frame) begin
        fail($sformatf("tile %0d va %h expected {ok ppn %h} seen %s after %0d cycles", requester, sp.page_va[index],
                       frame, rsp_text(entry.rsp), entry.answered - entry.accepted), "release lost lookup");
      end else begin
        note($sformatf("answered with frame %h in %0d cycles", frame, entry.answered - entry.accepted));
        pass_check();
      end
    end

    // The lost release, and the first copy of the broadcast whose hold it belonged to
    foreach (inv_trace[i]) begin
      if (lost < 0 && inv_drop_cycle != 0 && inv_trace[i].cycle == inv_drop_cycle && inv_trace[i].tile == inv_drop_tile &&
          inv_trace[i].inv.msg == InvRelease) begin
        lost = i;
      end
    end
    if (lost < 0) begin
      fail("no release crossed the link into tile 0, so no walk was held", "release lost");
      return;
    end
    epoch = inv_trace[lost].inv.epoch;
    note($sformatf("[%0d] release lost on the link into tile %0d: %s count %0d", inv_trace[lost].cycle, inv_drop_tile,
                   inv_text(inv_trace[lost].inv), inv_trace[lost].inv.count));
    if (int'(inv_trace[lost].inv.src) != requester || inv_trace[lost].inv.hold) begin
      fail($sformatf("the lost release came from tile %0d with hold %0d, expected the release of tile %0d",
                     inv_trace[lost].inv.src, inv_trace[lost].inv.hold, requester), "release lost");
    end else begin
      pass_check();
    end
    foreach (inv_trace[i]) begin
      if (held < 0 && inv_trace[i].tile == next_tile && inv_trace[i].inv.msg == InvBroadcast && inv_trace[i].inv.epoch == epoch) held = i;
    end
    if (held < 0) begin
      fail($sformatf("no broadcast of epoch %h left tile 0", epoch), "release lost");
      return;
    end

    // The done of that broadcast when tile 0 sends it on the ring, and the first broadcast of another epoch
    if (int'(inv_trace[held].inv.origin) != 0) begin
      for (int i = held + 1; i < inv_trace.size() && done < 0; i++) begin
        wren_inv_msg_t inv = inv_trace[i].inv;
        if (inv_trace[i].tile == next_tile && inv.msg == InvDone && inv.dst == inv_trace[held].inv.origin &&
            inv.slot == inv_trace[held].inv.slot && inv.reqnum == inv_trace[held].inv.reqnum) begin
          done = i;
        end
      end
    end
    for (int i = held + 1; i < inv_trace.size() && after < 0; i++) begin
      if (inv_trace[i].tile == next_tile && inv_trace[i].inv.msg == InvBroadcast && inv_trace[i].inv.epoch != epoch) after = i;
    end
    note($sformatf("[%0d] broadcast of epoch %h from tile %0d left tile 0, its done %s", inv_trace[held].cycle, epoch,
                   inv_trace[held].inv.origin,
                   (done >= 0) ? $sformatf("at %0d", inv_trace[done].cycle) : string'("stayed in tile 0 or was not seen")));

    // The hold, from the held broadcast to the next one and to its corrected record
    if (!timed_out) begin
      fail($sformatf("no INV_RETRY record of a hold at its limit on tile 0 within %0d cycles", cycle - start),
           "release lost hold record");
    end else begin
      note($sformatf("[%0d] INV_RETRY record of a hold at its limit read on tile 0, %0d cycles after the held broadcast",
                     limit_cycle, limit_cycle - inv_trace[held].cycle));
      read_reg(0, 12'(12'h100 + 8 * int'(ErrInvRetry)), status);
      if (limit_cycle < inv_trace[held].cycle + hold_limit) begin
        fail($sformatf("the hold record came %0d cycles after the held broadcast, before the hold limit of %0d",
                       limit_cycle - inv_trace[held].cycle, hold_limit), "release lost hold record");
      end else if (status[2:1] != 2'd0) begin
        fail($sformatf("tile 0 INV_RETRY record %h after the hold, expected corrected", status), "release lost hold record");
      end else begin
        pass_check();
      end
    end
    if (after < 0) begin
      fail($sformatf("no broadcast left tile 0 after the one of epoch %h", epoch), "release lost next broadcast");
    end else begin
      longint unsigned gap = inv_trace[after].cycle - inv_trace[held].cycle;
      note($sformatf("[%0d] next broadcast, epoch %h, %0d cycles after the held one%s", inv_trace[after].cycle,
                     inv_trace[after].inv.epoch, gap,
                     (done >= 0) ? $sformatf(", %0d after its done", inv_trace[after].cycle - inv_trace[done].cycle) : string'("")));
      if (gap < hold_limit || gap > hold_limit + longest_broadcast) begin
        fail($sformatf("next broadcast %0d cycles after the held one, expected %0d to %0d", gap, hold_limit,
                       hold_limit + longest_broadcast), "release lost next broadcast");
      end else if (!epoch_newer(inv_trace[after].inv.epoch, epoch)) begin
        fail($sformatf("next broadcast has epoch %h, not newer than %h", inv_trace[after].inv.epoch, epoch),
             "release lost next broadcast");
      end else begin
        pass_check();
      end
    end

    // The parity loss recorded at tile 0, and no shootdown failure on any tile
    read_reg(0, 12'(12'h100 + 8 * int'(ErrRingInv)), status);
    if (!status[0] || status[2:1] != 2'd0) begin
      fail($sformatf("tile 0 RING_INV record %h, expected a corrected event", status), "release lost parity record");
    end else begin
      pass_check();
    end
    for (int t = 0; t < NumTiles; t++) begin
      read_reg(t, 12'(12'h100 + 8 * int'(ErrSdnFatal)), status);
      if (status[0]) fail($sformatf("tile %0d SDN_FATAL record %h", t, status), "release lost shootdown");
      else pass_check();
    end

    // Look the page up from every tile after the hold
    clear_logs();
    for (int t = 0; t < NumTiles; t++) lookup(t, PortData1, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    wait_idle("lookups after the hold");
    for (int t = 0; t < NumTiles; t++) begin
      if (done_log[t][PortData1].size() != 1 || done_log[t][PortData1][0].rsp.fault != FaultNone ||
          longint'(done_log[t][PortData1][0].rsp.ppn) != frame) begin
        fail($sformatf("tile %0d va %h after the hold: expected {ok ppn %h}, %0d responses", t, sp.page_va[index], frame,
                       done_log[t][PortData1].size()), "release lost lookup");
      end else begin
        pass_check();
      end
    end
    clear_logs();
    log_done = 1'b0;
  endtask
