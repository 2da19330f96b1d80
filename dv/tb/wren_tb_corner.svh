// Corner cases and ring-size targets

  // Wait for a broadcast to reach a tile's ring input, or give up
  task automatic wait_broadcast(int tile, longint unsigned last_count, int unsigned limit, output bit seen);
    int unsigned waited = 0;
    while (inv_seen_count[tile][int'(InvBroadcast)] <= last_count && waited < limit) begin
      step(1);
      waited++;
    end
    seen = inv_seen_count[tile][int'(InvBroadcast)] > last_count;
  endtask

  // Ring taps

  // One invalidation flit seen on a link
  typedef struct {
    longint unsigned cycle;
    int tile;
    wren_inv_msg_t inv;
  } inv_flit_t;

  // Taps indexed by the receiving tile and the class (request, response, invalidation)
  bit ring_tap_on = 1'b0;
  inv_flit_t inv_trace[$];

  // Link counts at the loss and when the lost flit crosses its link again
  longint unsigned busy_at_drop[MaxTiles][3];
  longint unsigned full_at_loss[MaxTiles][3];
  longint unsigned dry_at_loss[MaxTiles][3];
  longint unsigned full_at_repeat[MaxTiles][3];
  longint unsigned dry_at_repeat[MaxTiles][3];
  longint unsigned busy_at_repeat[MaxTiles][3];
  longint unsigned repeat_cycle;

  // Link counts of the last cycles before the loss, and the cycles that the tap had run at the loss
  localparam int unsigned LossWindow = 500;
  localparam int unsigned HistoryDepth = 512;
  longint unsigned full_history[HistoryDepth][MaxTiles][3];
  longint unsigned busy_history[HistoryDepth][MaxTiles][3];
  longint unsigned dry_history[HistoryDepth][MaxTiles][3];
  longint unsigned full_before_loss[MaxTiles][3];
  longint unsigned busy_before_loss[MaxTiles][3];
  longint unsigned dry_before_loss[MaxTiles][3];
  longint unsigned tap_cycles_at_loss;

  // Longest run from the loss to the repeat in which a lookup port had no request queued or presented
  longint unsigned port_gap[MaxTiles][NumPorts];

  // Cycles from the loss to the repeat in which each tile's originator and inbound slots hold an
  // invalidate, and the longest run in which one had none presented or in progress at its ports
  longint unsigned origin_held[MaxTiles];
  longint unsigned inbound_held[MaxTiles];
  longint unsigned origin_gap[MaxTiles];
  longint unsigned inbound_gap[MaxTiles];

  // Shootdown slots of each tile, sampled between edges: taken means accepted at the port and not yet
  // answered, offered means presented or taken
  bit origin_taken[MaxTiles];
  bit origin_offered[MaxTiles];
  bit inbound_taken[MaxTiles];
  bit inbound_offered[MaxTiles];

  for (genvar t = 0; t < NumTiles; t++) begin : g_slot
    always @(negedge clk_i) begin
      origin_taken[t] = (fence_busy[t] && !tb_top.g_tile[t].fence_valid) || (cmd_busy[t] && !tb_top.g_tile[t].cmd_valid);
      origin_offered[t] = fence_busy[t] || cmd_busy[t];
      inbound_taken[t] = cl_in_busy[t] && !tb_top.g_tile[t].cluster_in_valid;
      inbound_offered[t] = cl_in_busy[t];
    end
  end

  // Trace the invalidation flits on every link, and take the link counts at the loss and at its repeat
  task automatic ring_tap();
    bit drop_taken = 1'b0;
    bit repeat_taken = 1'b0;
    wren_inv_msg_t lost_inv;
    longint unsigned origin_idle[MaxTiles];
    longint unsigned inbound_idle[MaxTiles];
    longint unsigned port_idle[MaxTiles][NumPorts];
    longint unsigned tap_cycles = 0;
    repeat_cycle = 0;
    tap_cycles_at_loss = 0;
    inv_trace.delete();
    for (int t = 0; t < NumTiles; t++) begin
      origin_held[t] = 0;
      inbound_held[t] = 0;
      origin_gap[t] = 0;
      inbound_gap[t] = 0;
      origin_idle[t] = 0;
      inbound_idle[t] = 0;
      for (int p = 0; p < NumPorts; p++) begin
        port_gap[t][p] = 0;
        port_idle[t][p] = 0;
      end
    end
    while (ring_tap_on) begin
      @(posedge clk_i);

      // Keep the link counts of the last cycles
      full_history[tap_cycles % HistoryDepth] = link_full;
      busy_history[tap_cycles % HistoryDepth] = link_busy;
      dry_history[tap_cycles % HistoryDepth] = link_dry;
      tap_cycles++;

      // Sample the shootdown slots at the fence, command and cluster ports, and the lookup ports
      if (drop_taken && !repeat_taken) begin
        for (int t = 0; t < NumTiles; t++) begin
          if (origin_taken[t]) origin_held[t]++;
          if (inbound_taken[t]) inbound_held[t]++;
          origin_idle[t] = origin_offered[t] ? 0 : origin_idle[t] + 1;
          inbound_idle[t] = inbound_offered[t] ? 0 : inbound_idle[t] + 1;
          if (origin_idle[t] > origin_gap[t]) origin_gap[t] = origin_idle[t];
          if (inbound_idle[t] > inbound_gap[t]) inbound_gap[t] = inbound_idle[t];
          for (int p = 0; p < NumPorts; p++) begin
            port_idle[t][p] = (lookup_q[t][p].size() > 0 || presenting[t][p]) ? 0 : port_idle[t][p] + 1;
            if (port_idle[t][p] > port_gap[t][p]) port_gap[t][p] = port_idle[t][p];
          end
        end
      end
      for (int t = 0; t < NumTiles; t++) begin
        int up = (t + NumTiles - 1) % NumTiles;
        wren_ring_flits_t flits = tb_top.ring_flits[up];
        if (flits.inv_valid) begin
          inv_flit_t seen;
          seen.cycle = cycle;
          seen.tile = t;
          seen.inv = flits.inv;
          inv_trace.push_back(seen);

          // Take the link counts as the lost flit is sent again on its link
          if (drop_taken && !repeat_taken && t == inv_drop_tile && inv_repeats(lost_inv, flits.inv)) begin
            repeat_taken = 1'b1;
            repeat_cycle = cycle;
            full_at_repeat = link_full;
            dry_at_repeat = link_dry;
            busy_at_repeat = link_busy;
          end
        end
      end
      if (inv_drop_cycle != 0 && !drop_taken) begin
        int earlier = int'((tap_cycles - 1 - LossWindow) % HistoryDepth);
        drop_taken = 1'b1;
        busy_at_drop = link_busy;
        full_at_loss = link_full;
        dry_at_loss = link_dry;
        tap_cycles_at_loss = tap_cycles;
        full_before_loss = full_history[earlier];
        busy_before_loss = busy_history[earlier];
        dry_before_loss = dry_history[earlier];
        foreach (inv_trace[i]) begin
          if (inv_trace[i].cycle == inv_drop_cycle && inv_trace[i].tile == inv_drop_tile &&
              inv_trace[i].inv.msg == inv_drop_msg) begin
            lost_inv = inv_trace[i].inv;
          end
        end
      end
    end
  endtask

  task automatic start_ring_tap();
    ring_tap_on = 1'b1;
    fork
      ring_tap();
    join_none
    step(2);
  endtask

  task automatic stop_ring_tap();
    ring_tap_on = 1'b0;
    step(2);
  endtask

  // Whether a later flit repeats a lost one on the same link
  function automatic bit inv_repeats(wren_inv_msg_t lost, wren_inv_msg_t later);
    if (later.msg != lost.msg) return 1'b0;
    case (lost.msg)
      InvRequest: return later.src == lost.src && later.slot == lost.slot && later.reqnum == lost.reqnum;
      InvDone: return later.dst == lost.dst && later.slot == lost.slot && later.reqnum == lost.reqnum;
      InvAck: return later.src == lost.src && later.epoch == lost.epoch;
      default: return later.epoch == lost.epoch && later.origin == lost.origin;
    endcase
  endfunction

  // Index in the trace of the lost flit, and of its first repeat on the same link
  function automatic void find_repeat(output int lost, output int repeat_at);
    lost = -1;
    repeat_at = -1;
    foreach (inv_trace[i]) begin
      if (lost < 0) begin
        if (inv_trace[i].cycle == inv_drop_cycle && inv_trace[i].tile == inv_drop_tile &&
            inv_trace[i].inv.msg == inv_drop_msg) begin
          lost = i;
        end
      end else if (inv_trace[i].tile == inv_drop_tile && inv_repeats(inv_trace[lost].inv, inv_trace[i].inv)) begin
        repeat_at = i;
        return;
      end
    end
  endfunction

  // Cycles from the first request of the watched invalidate leaving its origin to the first done for it
  // that reaches the origin, leaving out a lost one, or 0 when either is missing from the trace
  function automatic longint unsigned request_to_done(int origin, int lost_done);
    int request = -1;
    foreach (inv_trace[i]) begin
      wren_inv_msg_t inv = inv_trace[i].inv;
      if (request < 0) begin
        if (inv.msg == InvRequest && int'(inv.src) == origin && inv.slot == SlotOriginator &&
            inv.op.vpn == inv_drop_vpn) begin
          request = i;
        end
      end else if (i != lost_done && inv_trace[i].tile == origin && inv.msg == InvDone && int'(inv.dst) == origin &&
                   inv.slot == SlotOriginator && inv.reqnum == inv_trace[request].inv.reqnum) begin
        return inv_trace[i].cycle - inv_trace[request].cycle;
      end
    end
    return 0;
  endfunction

  function automatic string inv_text(wren_inv_msg_t inv);
    return $sformatf("%s src %0d dst %0d slot %0d request %0d epoch %h", inv.msg.name(), inv.src, inv.dst,
                     inv.slot, inv.reqnum, inv.epoch);
  endfunction

  // Print every invalidation flit on every link, and every 1,000 cycles the state of each tile's ports, when
  // +trace_inv is given
  bit trace_inv = 1'b0;
  initial trace_inv = $test$plusargs("trace_inv");

  for (genvar t = 0; t < NumTiles; t++) begin : g_trace
    always @(posedge clk_i) begin
      if (trace_inv) begin
        wren_ring_flits_t flits;
        flits = tb_top.ring_flits[(t + NumTiles - 1) % NumTiles];
        if (flits.inv_valid) begin
          $display("[%0d] inv into tile %0d: %s resend %0d sync %0d origin %0d hold %0d count %0d status %0d full %0d",
                   cycle, t, inv_text(flits.inv), flits.inv.resend, flits.inv.sync, flits.inv.origin,
                   flits.inv.hold, flits.inv.count, flits.inv.status, flits.inv.op.full);
        end
        if (cycle % 1000 == 0) begin
          $display("[%0d] tile %0d: reset %0d, link ready %0d, lookup ready %0d %0d %0d, outstanding %0d %0d %0d, fence busy %0d, command busy %0d, inbound busy %0d",
                   cycle, t, !rst_no[t], tb_top.link_ready[t], tb_top.g_tile[t].ilookup_ready,
                   tb_top.g_tile[t].dlookup_ready[0], tb_top.g_tile[t].dlookup_ready[1], outstanding[t][0],
                   outstanding[t][1], outstanding[t][2], fence_busy[t], cmd_busy[t], cl_in_busy[t]);
        end
      end
    end
  end

  function automatic void clear_logs();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) done_log[t][p].delete();
    end
  endfunction

  function automatic void drop_queued();
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) lookup_q[t][p].delete();
      fence_q[t].delete();
    end
  endfunction

  // Check that every logged response has the fault a rule demands
  function automatic void expect_logged(string what, wren_fault_e want, string rule);
    int count = 0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < done_log[t][p].size(); i++) begin
          lookup_done_t entry = done_log[t][p][i];
          count++;
          if (entry.rsp.fault != want) begin
            fail($sformatf("%s: tile %0d port %s accepted %0d va %h %s expected %s seen %s (%s)", what, t,
                           port_name(p), entry.accepted, entry.req.vaddr, access_name(entry.req.access),
                           fault_name(want), rsp_text(entry.rsp), rule), what);
          end else begin
            pass_check();
          end
        end
      end
    end
    if (count == 0) fail($sformatf("%s: no response was logged", what));
    note($sformatf("%s: %0d responses checked for %s", what, count, fault_name(want)));
    clear_logs();
  endfunction

  // L1 miss to fill at every distance of the home slice

  task automatic test_latency_hops();
    wren_tb_space sp = new(TbSv39, 16'h151);
    longint unsigned worst [MaxTiles];
    int next_page = 0;
    for (int i = 0; i < 16 * NumTiles * NumTiles + 64; i++) begin
      void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    end
    for (int d = 0; d < MaxTiles; d++) worst[d] = 0;
    wait_drain();
    for (int s = 0; s < NumTiles; s++) begin
      for (int d = 0; d < NumTiles; d++) begin
        int home = (s + d) % NumTiles;
        int filler = (s + 1) % NumTiles;
        int page = page_homed(sp, home, next_page);
        longint unsigned latency;
        longint unsigned hits_before;
        longint unsigned hits_after;
        if (page < 0) begin
          fail($sformatf("no page homed on tile %0d left", home));
          continue;
        end
        next_page = page + 1;

        // Fill the home slice from another tile, so the measured tile misses only in its L1
        lookup(filler, PortData0, make_req(sp.page_va[page], AccLoad, PrivS, sp.ctx()));
        wait_idle("home slice fill");
        read_counter(home, 6, hits_before);
        step(50);
        measure(s, make_req(sp.page_va[page] + 8, AccLoad, PrivS, sp.ctx()), latency);
        read_counter(home, 6, hits_after);

        // An answer faster than one memory read came from the slice, so L2_HIT counts it
        if (latency < rd_lat_min[home] && hits_after == hits_before) begin
          fail($sformatf("tile %0d: L1 miss answered by the slice of tile %0d in %0d cycles, but its L2_HIT counter stayed at %0d (L2_HIT counts one per L2 slice hit)",
                         s, home, latency, hits_after), "L2_HIT count");
        end else begin
          pass_check();
        end
        note($sformatf("tile %0d: L1 miss, home slice on tile %0d, %0d hops out and %0d back, %0d cycles", s, home,
                       d, (d == 0) ? 0 : NumTiles - d, latency));
        if (latency > worst[d]) worst[d] = latency;
      end
    end
    for (int d = 0; d < NumTiles; d++) begin
      int unsigned bound = (d == 0) ? 8 : 8 + 2 * NumTiles;
      target($sformatf("L1 miss to fill, home slice %0d hops away", d),
             $sformatf("at most 8 + 2 x (%0d out + %0d back) = %0d cycles", d, (d == 0) ? 0 : NumTiles - d, bound),
             $sformatf("worst %0d over %0d tiles", worst[d], NumTiles), worst[d] <= bound);
    end
  endtask

  // Walk rate of every slice

  task automatic test_walk_rate_slices();
    wren_tb_space sp = new(TbSv39, 16'h161);
    int unsigned pages = 16384;
    longint unsigned start_reads [MaxTiles];
    longint unsigned window = 4000;

    note("mapping 64 MiB of 4 KiB pages with A and D set, one address space");
    for (int i = 0; i < pages; i++) begin
      void'(sp.add(64'h4000_0000 + 64'(i) * 64'h1000, 64'h200000 + 64'(i), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    end
    count_lo = sp.leaf_of(0) & ~64'hfff;
    count_hi = (sp.leaf_of(pages - 1) & ~64'hfff) + 64'h1000;
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 40;
      rd_lat_max[t] = 40;
    end
    wait_drain();

    note("warming every slice's walk cache with one walk per leaf table");
    for (int region = 0; region < pages / 512; region++) begin
      for (int h = 0; h < NumTiles; h++) begin
        for (int i = region * 512; i < region * 512 + 512; i++) begin
          if (home_of(sp.page_va[i], '0) == h) begin
            lookup(h, PortData0, make_req(sp.page_va[i], AccLoad, PrivS, sp.ctx()));
            break;
          end
        end
      end
    end
    wait_idle("walk cache warm-up");

    note("random 4 KiB loads from every data port of every tile");
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = PortData0; p <= PortData1; p++) begin
        for (int n = 0; n < 3000; n++) lookup(t, p, make_req(sp.page_va[$urandom % pages], AccLoad, PrivS, sp.ctx()));
      end
    end
    step(500);
    for (int t = 0; t < NumTiles; t++) start_reads[t] = range_reads[t];
    probe_start();
    miss_probe_start();
    step(int'(window));
    probe_report();
    miss_probe_report(window);
    for (int t = 0; t < NumTiles; t++) begin
      longint unsigned walks = range_reads[t] - start_reads[t];
      real per_walk = (walks == 0) ? 1.0e9 : real'(window) / real'(walks);
      target($sformatf("walk rate, slice %0d", t), "at least one single-stage walk per 16 cycles",
             $sformatf("%0d leaf reads in %0d cycles, %.1f cycles a walk", walks, window, per_walk), per_walk <= 16.0);
    end
    drop_queued();
    wait_idle("walk rate drain");
  endtask

  // Shootdown time with the load shown

  task automatic test_shootdown_load();
    wren_tb_space sp = new(TbSv39, 16'h171);
    wren_tb_space busy = new(TbSv39, 16'h172);
    int unsigned pages = 16384;
    int origin = 1 % NumTiles;
    longint unsigned idle_time;
    longint unsigned busy_time;
    longint unsigned walk_before [MaxTiles];
    longint unsigned walk_after [MaxTiles];
    longint unsigned read_before [MaxTiles];
    longint unsigned read_after [MaxTiles];
    longint unsigned offered = 0;
    longint unsigned accepted_start;
    longint unsigned start_cycle;
    longint unsigned window;
    for (int i = 0; i < 64; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    for (int i = 0; i < pages; i++) begin
      void'(busy.add(64'h4000_0000 + 64'(i) * 64'h1000, 64'h200000 + 64'(i), Size4K, PteR | PteW | PteX | PteA | PteD,
                     2'd0));
    end
    wait_drain();

    note("idle global single-page invalidate");
    cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[3], 1'b1, sp.asid, '0));
    wait_idle("idle invalidate");
    idle_time = cmd_done_cycle[origin] - cmd_issue_cycle[origin];

    note("every lookup port of every tile offering a lookup each cycle over 64 MiB");
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int n = 0; n < 4000; n++) begin
          lookup(t, p, make_req(busy.page_va[$urandom % pages], (p == PortInst) ? AccExec : AccLoad, PrivS,
                                busy.ctx()));
        end
      end
    end
    step(600);
    for (int t = 0; t < NumTiles; t++) begin
      read_counter(t, 9, walk_before[t]);
      read_before[t] = cycle;
    end

    // Sample the offered lookups while the invalidate runs
    start_cycle = cycle;
    accepted_start = lookups_accepted;
    cmd_q[origin].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[5], 1'b1, sp.asid, '0));
    while (cmd_q[origin].size() > 0 || cmd_busy[origin]) begin
      step(1);
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) offered += presenting[t][p] ? 1 : 0;
      end
    end
    busy_time = cmd_done_cycle[origin] - cmd_issue_cycle[origin];
    window = cycle - start_cycle;
    for (int t = 0; t < NumTiles; t++) begin
      read_counter(t, 9, walk_after[t]);
      read_after[t] = cycle;
    end
    note($sformatf("load during the invalidate: %.2f lookups offered and %.2f accepted a cycle over %0d ports, %0d cycles",
                   real'(offered) / real'(window), real'(lookups_accepted - accepted_start) / real'(window),
                   NumTiles * NumPorts, window));
    for (int t = 0; t < NumTiles; t++) begin
      real occupancy = real'(walk_after[t] - walk_before[t]) / real'((read_after[t] - read_before[t]) * Cfg.walkers);
      note($sformatf("tile %0d: walkers busy %.0f%% of %0d cycles (WALK_CYCLES %0d)", t, 100.0 * occupancy,
                     read_after[t] - read_before[t], walk_after[t] - walk_before[t]));
    end
    drop_queued();
    wait_idle("busy invalidate drain");
    target("shootdown time, idle", "global single-page invalidate within 80 cycles", $sformatf("%0d", idle_time),
           idle_time <= 80);
    target("shootdown time, busy", "within 400 cycles under full lookup and walk traffic",
           $sformatf("%0d", busy_time), busy_time <= 400);
  endtask

  // Nested walk held on a G-stage fetch across a global invalidate

  // Two-stage context over a G stage and a VS root
  function automatic wren_ctx_t nested_ctx(tb_scheme_e vs_scheme, tb_scheme_e g_scheme, longint unsigned vs_root,
                                           longint unsigned g_root, logic [VmidWidth-1:0] vmid);
    wren_ctx_t ctx = '0;
    ctx.vsatp_mode = mode_field(vs_scheme);
    ctx.vsatp_asid = 16'h9;
    ctx.vsatp_ppn = PpnWidth'(vs_root);
    ctx.hgatp_mode = mode_field(g_scheme);
    ctx.hgatp_vmid = vmid;
    ctx.hgatp_ppn = PpnWidth'(g_root);
    ctx.adue = 1'b1;
    ctx.vs_adue = 1'b1;
    ctx.pbmte = 1'b1;
    ctx.vs_pbmte = 1'b1;
    return ctx;
  endfunction

  function automatic wren_lookup_req_t guest_req(logic [63:0] va, wren_access_e access, wren_ctx_t ctx);
    wren_lookup_req_t req = make_req(va, access, PrivS, ctx);
    req.virt = 1'b1;
    return req;
  endfunction

  task automatic test_corner_nested_hold();
    logic [VmidWidth-1:0] vmid = 14'h5;
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    wren_ctx_t ctx;
    logic [63:0] gva [$];
    logic [63:0] gpa [$];
    int walker = NumTiles - 1;
    int requester = 0;
    int origin = 0;
    int rounds = 0;
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();
    for (int i = 0; i < 64; i++) begin
      logic [63:0] va = 64'h3000_0000 + 64'(i) * 64'h1000;
      logic [63:0] page = 64'h90000 + 64'(i);
      ptb.map(TbSv39, vs_root, 1'b1, va, page, Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0);
      ptb.map(TbSv39x4, g_root, 1'b0, page << 12, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteU | PteA | PteD,
              2'd0);
      gva.push_back(va);
      gpa.push_back(page << 12);
    end
    ctx = nested_ctx(TbSv39, TbSv39x4, vs_root, g_root, vmid);
    wait_drain();

    note("warming the VS-stage tables' G-stage translations with one page");
    lookup(requester, PortData1, guest_req(gva[0], AccLoad, ctx));
    wait_idle("warm-up");

    for (int i = 1; i < gva.size() && rounds < 4; i++) begin
      longint unsigned leaf = ptb.slot(TbSv39x4, g_root, 1'b0, gpa[i], 0);
      longint unsigned new_ppn = data_ppn(Size4K);
      longint unsigned last_count;
      bit seen;
      if (home_of(gva[i], vmid) != walker) continue;
      rounds++;
      note($sformatf("round %0d: guest page %h walked on tile %0d, its G-stage leaf %h held in memory", rounds,
                     gva[i], walker, leaf));
      rd_hold_addr = leaf;
      rd_hold_seen = 0;
      rd_hold_on = 1'b1;
      rd_sample_early[walker] = 1'b1;
      log_done = 1'b1;
      clear_logs();
      lookup(requester, PortData0, guest_req(gva[i] + 64'h18, AccLoad, ctx));
      while (rd_hold_seen == 0 && !idle()) step(1);
      if (rd_hold_seen == 0) begin
        fail($sformatf("the walk of %h was answered without reading the G-stage leaf %h", gva[i], leaf));
        rd_hold_on = 1'b0;
        rd_sample_early[walker] = 1'b0;
        continue;
      end
      note($sformatf("G-stage leaf read by tile %0d at cycle %0d and held", rd_hold_tile, rd_hold_cycle));

      // Move the guest page, then invalidate it from the cluster
      ptb.who = "store";
      mem.store(leaf, make_pte(new_ppn, PteV | PteR | PteW | PteX | PteU | PteA | PteD, 2'd0));
      last_count = inv_seen_count[walker][int'(InvBroadcast)];
      cmd_q[origin].push_back(make_fence(FenceHfenceGvma, 1'b1, gpa[i], 1'b1, '0, vmid));
      wait_broadcast(walker, last_count, 2000, seen);
      rd_hold_on = 1'b0;
      if (!seen) begin
        fail($sformatf("no broadcast reached tile %0d within 2000 cycles of the invalidate", walker));
      end else begin
        note($sformatf("broadcast of epoch %h reached tile %0d at cycle %0d, held read released",
                       inv_seen_epoch[walker][int'(InvBroadcast)], walker, inv_seen_cycle[walker][int'(InvBroadcast)]));
      end
      wait_idle("held walk and invalidate");
      rd_sample_early[walker] = 1'b0;

      // The walk restarts from the root after the invalidate, so it sees the moved page
      if (done_log[requester][PortData0].size() != 1) begin
        fail($sformatf("the held lookup of %h logged %0d responses", gva[i], done_log[requester][PortData0].size()));
      end else begin
        lookup_done_t entry = done_log[requester][PortData0][0];
        if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != new_ppn) begin
          fail($sformatf("held nested walk: tile %0d accepted %0d va %h expected {ok ppn %h} seen %s (a walk in flight across a fence restarts from the root and fills nothing from before it)",
                         requester, entry.accepted, gva[i], new_ppn, rsp_text(entry.rsp)), "held nested walk");
        end else begin
          pass_check();
        end
      end
      clear_logs();
      log_done = 1'b0;

      // Look for a stale fill in every L1 and L2
      for (int t = 0; t < NumTiles; t++) begin
        lookup(t, PortData0, guest_req(gva[i], AccLoad, ctx));
        lookup(t, PortData1, guest_req(gva[i] + 64'h40, AccStore, ctx));
        lookup(t, PortInst, guest_req(gva[i] + 64'h80, AccExec, ctx));
      end
      wait_idle("lookups after the invalidate");
      for (int t = 0; t < NumTiles; t++) begin
        lookup(t, PortData1, guest_req(gva[i] + 64'h100, AccLoad, ctx));
      end
      wait_idle("second lookups after the invalidate");
    end
    if (rounds == 0) fail($sformatf("no guest page homed on tile %0d", walker));
  endtask

  // Exclusive A/D update lost to a rewrite that moves the page

  task automatic test_corner_ad_ppn();
    wren_tb_space sp = new(TbSv39, 16'h1a1);
    int pages = 12;
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA, 2'd0));
    for (int i = 8; i < pages; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW, 2'd0));
    wait_drain();
    log_done = 1'b1;
    for (int i = 0; i < pages; i++) begin
      longint unsigned leaf = sp.leaf_of(i);
      longint unsigned new_ppn = data_ppn(Size4K);
      logic [63:0] flags = (i < 8) ? (PteV | PteR | PteW | PteA) : (PteV | PteR | PteW);
      wren_access_e access = (i < 8 || i % 2 == 0) ? AccStore : AccLoad;
      int tile = i % NumTiles;
      longint unsigned fails_before = 0;
      longint unsigned fails_after = 0;
      logic [63:0] want_bits = (access == AccStore) ? (PteA | PteD) : PteA;
      logic [63:0] pte;
      if (new_ppn == sp.page_ppn[i]) new_ppn = new_ppn + 1;
      note($sformatf("page %h: %s needing %s, entry rewritten to frame %h after the exclusive read", sp.page_va[i],
                     access_name(access), (access == AccStore) ? "A and D" : "A", new_ppn));
      mem.interfere[leaf] = make_pte(new_ppn, flags, 2'd0);
      for (int t = 0; t < NumTiles; t++) fails_before += excl_fail_count[t];
      clear_logs();
      lookup(tile, PortData0, make_req(sp.addr_in(i), access, PrivS, sp.ctx()));
      wait_idle("A/D update against a rewrite");
      for (int t = 0; t < NumTiles; t++) fails_after += excl_fail_count[t];
      pte = mem.read(leaf);
      if (mem.interfere.exists(leaf)) begin
        fail($sformatf("entry %h was never read exclusively", leaf));
        mem.interfere.delete(leaf);
      end else if (fails_after == fails_before) begin
        fail($sformatf("no exclusive write to entry %h failed", leaf));
      end else if (pte_ppn(pte) != new_ppn || (pte & want_bits) != want_bits) begin
        fail($sformatf("entry %h ends as %h, expected frame %h with %s set (the walker reads the new entry and walks with it)",
                       leaf, pte, new_ppn, (access == AccStore) ? "A and D" : "A"));
      end else begin
        pass_check();
      end
      if (done_log[tile][PortData0].size() != 1) begin
        fail($sformatf("lookup of %h logged %0d responses", sp.page_va[i], done_log[tile][PortData0].size()));
      end else begin
        lookup_done_t entry = done_log[tile][PortData0][0];
        if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != new_ppn) begin
          fail($sformatf("A/D retry: tile %0d accepted %0d va %h %s expected {ok ppn %h} seen %s (after a failed exclusive write the walker reads the new entry and walks with it)",
                         tile, entry.accepted, entry.req.vaddr, access_name(access), new_ppn, rsp_text(entry.rsp)),
               "A/D retry translation");
        end else begin
          pass_check();
        end
      end
    end
    clear_logs();
    log_done = 1'b0;

    note("the moved pages from every tile");
    for (int i = 0; i < pages; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("lookups of the moved pages");
  endtask

  // Double-bit L2 error during a shootdown

  task automatic read_reg(int tile, logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(tile, 1'b0, addr, '0, data, err);
  endtask

  task automatic write_reg(int tile, logic [11:0] addr, logic [31:0] value);
    logic [31:0] data;
    bit err;
    apb_access(tile, 1'b1, addr, value, data, err);
  endtask

  task automatic clear_records();
    for (int t = 0; t < NumTiles; t++) begin
      for (int n = 0; n < 14; n++) write_reg(t, 12'(12'h100 + 8 * n), 32'h1);
    end
  endtask

  // Cycle at which a tile sent its acknowledgement of an epoch, or 0
  function automatic longint unsigned ack_sent(int tile, logic [EpochWidth-1:0] epoch);
    foreach (inv_trace[i]) begin
      if (inv_trace[i].inv.msg == InvAck && int'(inv_trace[i].inv.src) == tile && inv_trace[i].inv.epoch == epoch) begin
        return inv_trace[i].cycle;
      end
    end
    return 0;
  endfunction

  // A double-bit error is recovered by a walk, so it is neither corrected nor fatal
  task automatic check_double_record(int slice, logic [31:0] status);
    logic [31:0] info;
    read_reg(slice, 12'h124, info);
    note($sformatf("slice %0d: L2_DOUBLE record %h (severity %0d, count %0d), information %h", slice, status,
                   status[2:1], status[31:16], info));
    if (status[2:1] != 2'd1 && status[2:1] != 2'd2) begin
      fail($sformatf("slice %0d: L2_DOUBLE record %h has severity %0d, expected recovered (1) or uncorrected (2)",
                     slice, status, status[2:1]), "L2_DOUBLE severity");
    end else begin
      pass_check();
    end
  endtask

  // Read a page through the next L1 that has not cached it, so that the lookup reaches the home slice.
  // Reads go to the data and instruction L1 of each tile in turn.
  task automatic fresh_read(wren_tb_space sp, int index, ref int reads[int], output bit ok);
    int n = reads.exists(index) ? reads[index] : 0;
    int tile = n / 2;
    int port = (n % 2 == 0) ? PortData0 : PortInst;
    lookup_done_t entry;
    ok = 1'b0;
    reads[index] = n + 1;
    if (tile >= NumTiles) begin
      fail($sformatf("page %h has been read through every L1 of the cluster", sp.page_va[index]));
      return;
    end
    log_done = 1'b1;
    clear_logs();
    lookup(tile, port, make_req(sp.addr_in(index), (port == PortInst) ? AccExec : AccLoad, PrivS, sp.ctx()));
    wait_idle("one slice read");
    log_done = 1'b0;
    if (done_log[tile][port].size() != 1) begin
      fail($sformatf("read of %h on tile %0d port %s logged %0d responses", sp.page_va[index], tile, port_name(port),
                     done_log[tile][port].size()));
    end else begin
      entry = done_log[tile][port][0];
      if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != sp.page_ppn[index]) begin
        fail($sformatf("read of %h on tile %0d port %s expected {ok ppn %h} seen %s", sp.page_va[index], tile,
                       port_name(port), sp.page_ppn[index], rsp_text(entry.rsp)), "translation after an L2 error");
      end else begin
        pass_check();
        ok = 1'b1;
      end
    end
    clear_logs();
  endtask

  // Double-bit error injected into a quiet slice whose one set holds four valid pages of the test. The
  // injection flips bits at its next opportunity, a read or a write of the set, and the flipped word then
  // holds a valid entry, so one of the next reads of the set must find it.
  task automatic l2_double_quiet(wren_tb_space sp, int slice, int homed[$]);
    bit used[int];
    int pages[$];
    int set = -1;
    int reads[int];
    int took = -1;
    longint unsigned walks_start;
    longint unsigned walks_end;
    logic [31:0] left;
    logic [31:0] status;
    bit ok;
    foreach (homed[i]) used[int'(set_hash(sp.page_va[homed[i]][49:12], '0, TileBits, L2SetWidth))] = 1'b1;

    // Pick four new pages homed on the slice in one set that no earlier page of the test uses
    for (int i = 0; i < 'h4000 && pages.size() < 4; i++) begin
      logic [63:0] va = 64'h6000_0000 + 64'(i) * 64'h1000;
      int index_set;
      if (home_of(va, '0) != slice) continue;
      index_set = int'(set_hash(va[49:12], '0, TileBits, L2SetWidth));
      if (set < 0 && !used.exists(index_set)) set = index_set;
      if (index_set == set) begin
        pages.push_back(sp.add(va, data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
      end
    end
    if (pages.size() < 4) begin
      fail($sformatf("found only %0d pages homed on slice %0d in one set", pages.size(), slice));
      return;
    end
    note($sformatf("round 2: double-bit error armed on quiet slice %0d, set %0d filled with four pages", slice, set));
    foreach (pages[k]) fresh_read(sp, pages[k], reads, ok);
    clear_records();
    write_reg(slice, 12'h088, 32'h10);

    // Read one page of the set, and if the injection is still armed, clean the last page from the slice
    // with a fence and fill it again
    read_counter(slice, 8, walks_start);
    fresh_read(sp, pages[0], reads, ok);
    read_reg(slice, 12'h088, left);
    if (!left[4]) begin
      took = 0;
    end else begin
      fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[pages[3]], 1'b0, '0, '0));
      wait_idle("fence of the last page");
      read_counter(slice, 8, walks_start);
      fresh_read(sp, pages[3], reads, ok);
      read_reg(slice, 12'h088, left);
      if (!left[4]) took = 3;
    end
    if (took < 0) begin
      fail($sformatf("slice %0d: the L2 double-bit injection is still armed after a read and a fill of set %0d", slice,
                     set));
      return;
    end
    note($sformatf("slice %0d: injection taken by the %s of page %h", slice, (took == 0) ? "read" : "fill",
                   sp.page_va[pages[took]]));

    // Read the set's pages one at a time until the error is recorded
    read_reg(slice, 12'h120, status);
    foreach (pages[k]) begin
      if (status[0]) break;
      if (k == took) continue;
      read_counter(slice, 8, walks_start);
      fresh_read(sp, pages[k], reads, ok);
      read_reg(slice, 12'h120, status);
      if (status[0]) note($sformatf("slice %0d: error found by the read of %h", slice, sp.page_va[pages[k]]));
    end
    if (!status[0]) begin
      fail($sformatf("slice %0d: no L2_DOUBLE record after every page of set %0d was read again", slice, set),
           "L2 double-bit error not read back");
      return;
    end
    check_double_record(slice, status);

    // Read the set once more: from the read that found the error, exactly one entry was walked again,
    // and every translation is right
    foreach (pages[k]) fresh_read(sp, pages[k], reads, ok);
    read_counter(slice, 8, walks_end);
    note($sformatf("slice %0d: %0d walks from the read that found the error to the last read of the set", slice,
                   walks_end - walks_start));
    if (walks_end - walks_start != 1) begin
      fail($sformatf("slice %0d: %0d walks of set %0d's pages from the read that found the double-bit error, expected one rewalk of the entry that held it",
                     slice, walks_end - walks_start, set), "entry rewalked after a double-bit error");
    end else begin
      pass_check();
    end
    clear_records();
  endtask

  task automatic test_corner_l2_double();
    wren_tb_space sp = new(TbSv39, 16'h1c1);
    int slice = NumTiles - 1;
    int filler = 0;
    int prober = (filler + 1) % NumTiles;
    int homed[$];
    string cases [2] = '{"the invalidated page", "another page of the slice"};
    int thrash[$];
    for (int i = 0; i < 64 * NumTiles + 256; i++) begin
      void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    end
    for (int i = 0; i < 64 * NumTiles; i++) if (home_of(sp.page_va[i], '0) == slice) homed.push_back(i);
    for (int i = 64 * NumTiles; i < sp.page_va.size(); i++) begin
      if (home_of(sp.page_va[i], '0) != slice && thrash.size() < 96) thrash.push_back(i);
    end
    wait_drain();

    for (int round = 0; round < 2; round++) begin
      int victim = homed[round * 12];
      int others[$];
      longint unsigned hits_before;
      longint unsigned hits_after;
      longint unsigned last_count;
      longint unsigned armed_cycle = 0;
      logic [31:0] armed_left;
      logic [31:0] status;
      longint unsigned taken_after;
      longint unsigned taken_by = 0;
      longint unsigned ack_cycle;
      bit seen;
      for (int k = 1; k <= 8; k++) others.push_back(homed[round * 12 + k]);
      note($sformatf("round %0d: double-bit error armed on slice %0d during its cleaning, lookups hitting %s", round,
                     slice, cases[round]));

      // Fill the slice from one tile, so another tile misses in its L1 and hits the slice
      lookup(filler, PortData0, make_req(sp.page_va[victim], AccLoad, PrivS, sp.ctx()));
      foreach (others[k]) lookup(filler, PortData1, make_req(sp.page_va[others[k]], AccLoad, PrivS, sp.ctx()));
      wait_idle("slice fill");
      read_counter(slice, 6, hits_before);

      // Move the victim and invalidate it from tile 0
      ptb.who = "store";
      mem.store(sp.leaf_of(victim), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteA | PteD, 2'd0));
      last_count = inv_seen_count[slice][int'(InvBroadcast)];
      start_ring_tap();
      cmd_q[0].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[victim], 1'b0, '0, '0));
      wait_broadcast(slice, last_count, 2000, seen);
      if (!seen) begin
        fail($sformatf("no broadcast reached tile %0d within 2000 cycles", slice));
        wait_idle("invalidate");
        stop_ring_tap();
        continue;
      end

      // Arm the error as the cleaning starts, with L2 hits right behind it
      if (round == 0) begin
        for (int t = 0; t < NumTiles; t++) begin
          lookup(t, PortData0, make_req(sp.addr_in(victim), AccLoad, PrivS, sp.ctx()));
          lookup(t, PortData1, make_req(sp.addr_in(victim), AccLoad, PrivS, sp.ctx()), 1);
        end
      end else begin
        log_done = 1'b1;
        clear_logs();
        foreach (others[k]) lookup(prober, 1 + k % 2, make_req(sp.addr_in(others[k]), AccLoad, PrivS, sp.ctx()));
      end
      write_reg(slice, 12'h088, 32'h10);
      armed_cycle = cycle;
      note($sformatf("broadcast of epoch %h reached tile %0d at cycle %0d, L2 double-bit error armed at cycle %0d",
                     inv_seen_epoch[slice][int'(InvBroadcast)], slice, inv_seen_cycle[slice][int'(InvBroadcast)],
                     armed_cycle));

      // Poll the arm bit, so that the flip can be placed before or after the slice's acknowledgement
      taken_after = armed_cycle;
      taken_by = 0;
      while (taken_by == 0 && !idle()) begin
        longint unsigned setup = cycle;
        read_reg(slice, 12'h088, armed_left);
        if (armed_left[4]) taken_after = setup;
        else taken_by = setup;
      end
      wait_idle("lookups across the cleaning");
      if (log_done) begin
        for (int p = PortData0; p <= PortData1; p++) begin
          for (int i = 0; i < done_log[prober][p].size(); i++) begin
            note($sformatf("tile %0d port %s: va %h answered %s after %0d cycles", prober, port_name(p),
                           done_log[prober][p][i].req.vaddr, rsp_text(done_log[prober][p][i].rsp),
                           done_log[prober][p][i].answered - done_log[prober][p][i].accepted));
          end
        end
        clear_logs();
        log_done = 1'b0;
      end

      // Evict the slice's pages from every L1D, then read every page this test cached in the slice
      // from every tile, so that the flipped word is read from the slice
      for (int t = 0; t < NumTiles; t++) begin
        foreach (thrash[k]) lookup(t, 1 + k % 2, make_req(sp.page_va[thrash[k]], AccLoad, PrivS, sp.ctx()));
      end
      wait_idle("L1 eviction");
      for (int t = 0; t < NumTiles; t++) begin
        for (int k = 0; k <= round * 12 + 8; k++) begin
          lookup(t, 1 + k % 2, make_req(sp.addr_in(homed[k]), AccLoad, PrivS, sp.ctx()));
        end
      end
      wait_idle("sweep of the slice");
      read_counter(slice, 6, hits_after);
      begin
        longint unsigned misses;
        longint unsigned walks;
        read_counter(slice, 7, misses);
        read_counter(slice, 8, walks);
        note($sformatf("slice %0d counters since reset: L2_MISS %0d, WALK %0d", slice, misses, walks));
      end
      read_reg(slice, 12'h088, armed_left);
      read_reg(slice, 12'h100 + 8 * 4, status);
      note($sformatf("slice %0d: L2_HIT %0d before the invalidate, %0d after the sweep", slice, hits_before,
                     hits_after));
      note($sformatf("slice %0d: %0d L2 hits, RAS_INJECT %h, L2_DOUBLE record %h", slice, hits_after - hits_before,
                     armed_left, status));
      if (armed_left[4]) begin
        fail($sformatf("slice %0d: the L2 double-bit injection is still armed after %0d slice hits", slice,
                       hits_after - hits_before));
      end else begin
        pass_check();
      end

      // Sweep again, because the flip may have gone to a fill made by the first sweep
      if (!status[0]) begin
        for (int t = 0; t < NumTiles; t++) begin
          foreach (thrash[k]) lookup(t, 1 + k % 2, make_req(sp.page_va[thrash[k]], AccLoad, PrivS, sp.ctx()));
        end
        wait_idle("second L1 eviction");
        for (int t = 0; t < NumTiles; t++) begin
          for (int k = 0; k <= round * 12 + 8; k++) begin
            lookup(t, 1 + k % 2, make_req(sp.addr_in(homed[k]), AccLoad, PrivS, sp.ctx()));
          end
        end
        wait_idle("second sweep of the slice");
        read_counter(slice, 6, hits_after);
        read_reg(slice, 12'h100 + 8 * 4, status);
        note($sformatf("slice %0d: %0d L2 hits after the second sweep, L2_DOUBLE record %h", slice,
                       hits_after - hits_before, status));
      end

      // A flip is read back, unless it was made before the slice acknowledged, where the cleaning may have
      // cleared its word
      ack_cycle = ack_sent(slice, inv_seen_epoch[slice][int'(InvBroadcast)]);
      stop_ring_tap();
      if (taken_by != 0) begin
        note($sformatf("slice %0d: injection taken between cycles %0d and %0d, acknowledgement sent at cycle %0d",
                       slice, taken_after, taken_by, ack_cycle));
      end else begin
        note($sformatf("slice %0d: injection still armed at cycle %0d, after the acknowledgement at cycle %0d", slice,
                       taken_after, ack_cycle));
      end
      if (status[0]) begin
        check_double_record(slice, status);
      end else if (taken_by != 0 && ack_cycle != 0 && taken_after < ack_cycle) begin
        pass_check();
        note($sformatf("slice %0d: no double-bit error read back, allowed because the flip may have been made during the cleaning of the invalidated page",
                       slice));
      end else begin
        fail($sformatf("slice %0d: the double-bit flip made after the cleaning (armed until cycle %0d, acknowledgement at cycle %0d) was not read back by %0d slice hits on every page the test cached there",
                       slice, taken_after, ack_cycle, hits_after - hits_before), "L2 double-bit error not read back");
      end
      clear_records();
    end

    l2_double_quiet(sp, slice, homed);
  endtask

  // Misaligned superpages and bad NAPOT encodings

  // Region of one test mapping, aligned for its level or not
  function automatic logic [63:0] corner_region(int level, bit aligned);
    case (level)
      3: return aligned ? 64'h180_0000_0000 : 64'h100_0000_0000;
      2: return aligned ? 64'h1_c000_0000 : 64'h1_0000_0000;
      default: return aligned ? 64'h1_4040_0000 : 64'h1_4020_0000;
    endcase
  endfunction

  function automatic wren_size_e size_of_level(int level);
    case (level)
      3: return Size512G;
      2: return Size1G;
      1: return Size2M;
      default: return Size4K;
    endcase
  endfunction

  // A frame number with one bit set that the level requires clear
  function automatic longint unsigned misaligned_ppn(int level);
    longint unsigned ppn = data_ppn(size_of_level(level));
    return (level == 1) ? (ppn | 64'h1) : (ppn | (64'h1 << (9 * level - 1)));
  endfunction

  // A guest frame number inside the guest width with one bit set that the level requires clear
  function automatic longint unsigned misaligned_guest_ppn(int level);
    longint unsigned ppn = 64'h2 << (9 * level);
    return (level == 1) ? (ppn | 64'h1) : (ppn | (64'h1 << (9 * level - 1)));
  endfunction

  task automatic lookups_at(logic [63:0] va, bit virt, wren_ctx_t ctx);
    for (int t = 0; t < NumTiles; t++) begin
      wren_lookup_req_t req = make_req(va + 64'h28, AccLoad, PrivS, ctx);
      req.virt = virt;
      lookup(t, PortData0, req);
      req.access = AccStore;
      lookup(t, PortData1, req);
      req.access = AccExec;
      lookup(t, PortInst, req);
    end
  endtask

  task automatic test_corner_misaligned();
    tb_scheme_e schemes [2] = '{TbSv39, TbSv48};
    tb_scheme_e g_schemes [2] = '{TbSv39x4, TbSv48x4};
    logic [63:0] flags = PteR | PteW | PteX | PteA | PteD;
    logic [63:0] g_flags = PteR | PteW | PteX | PteU | PteA | PteD;
    log_done = 1'b1;
    wait_drain();
    foreach (schemes[s]) begin
      tb_scheme_e scheme = schemes[s];
      tb_scheme_e g_scheme = g_schemes[s];
      int levels = levels_of(scheme);
      string name = (s == 0) ? "Sv39" : "Sv48";
      wren_tb_space sp = new(scheme, 16'(16'h1d1 + s));
      longint unsigned g_root = ptb.new_root(g_scheme);
      longint unsigned vs_root;
      wren_ctx_t ctx;
      logic [63:0] gva = 64'h2000_0000;
      ptb.set_guest(g_scheme, g_root);
      vs_root = ptb.new_guest_root();
      ctx = nested_ctx(scheme, g_scheme, vs_root, g_root, 14'(14'h7 + s));
      ctx.vsatp_asid = 16'(16'h1e1 + s);

      // Single stage
      for (int level = 1; level < levels; level++) begin
        void'(sp.add(corner_region(level, 1'b0), misaligned_ppn(level), size_of_level(level), flags, 2'd0));
      end
      void'(sp.add(64'h1_8000_0000, 64'h123450, Size4K, flags | PteN, 2'd0));
      void'(sp.add(64'h1_8000_1000, 64'h123454, Size4K, flags | PteN, 2'd0));
      void'(sp.add(64'h1_8000_2000, 64'h12345f, Size4K, flags | PteN, 2'd0));
      void'(sp.add(64'h1_8020_0000, data_ppn(Size2M) | 64'h8, Size2M, flags | PteN, 2'd0));
      note($sformatf("%s single stage: misaligned superpages at levels 1 to %0d and bad NAPOT entries", name,
                     levels - 1));
      for (int level = 1; level < levels; level++) lookups_at(corner_region(level, 1'b0), 1'b0, sp.ctx());
      for (int i = 0; i < 4; i++) lookups_at(sp.page_va[levels - 1 + i], 1'b0, sp.ctx());
      wait_idle("misaligned single-stage lookups");
      expect_logged($sformatf("%s misaligned or bad NAPOT", name), FaultPage, "page fault by the translation rules");

      for (int level = 1; level < levels; level++) begin
        void'(sp.add(corner_region(level, 1'b1), data_ppn(size_of_level(level)), size_of_level(level), flags, 2'd0));
        lookups_at(corner_region(level, 1'b1), 1'b0, sp.ctx());
      end
      wait_idle("aligned single-stage lookups");
      expect_logged($sformatf("%s aligned superpages", name), FaultNone, "aligned superpages translate");

      // VS stage, guest tables and guest pages mapped 4 KiB by the G stage
      for (int level = 1; level < levels; level++) begin
        ptb.map(scheme, vs_root, 1'b1, corner_region(level, 1'b0), misaligned_guest_ppn(level), size_of_level(level),
                flags, 2'd0);
      end
      ptb.map(scheme, vs_root, 1'b1, 64'h1_8000_0000, 64'h50, Size4K, flags | PteN, 2'd0);
      note($sformatf("%s VS stage: misaligned superpages and a bad NAPOT entry", name));
      for (int level = 1; level < levels; level++) lookups_at(corner_region(level, 1'b0), 1'b1, ctx);
      lookups_at(64'h1_8000_0000, 1'b1, ctx);
      wait_idle("misaligned VS-stage lookups");
      expect_logged($sformatf("%s VS stage misaligned or bad NAPOT", name), FaultPage,
                    "page fault at the VS stage by the translation rules");

      // G stage under VS-stage 4 KiB pages
      for (int level = 1; level < levels; level++) begin
        logic [63:0] gpa = corner_region(level, 1'b0);
        ptb.map(scheme, vs_root, 1'b1, gva, gpa >> 12, Size4K, flags, 2'd0);
        ptb.map(g_scheme, g_root, 1'b0, gpa, misaligned_ppn(level), size_of_level(level), g_flags, 2'd0);
        lookups_at(gva, 1'b1, ctx);
        gva += 64'h1000;
      end
      ptb.map(scheme, vs_root, 1'b1, gva, 64'h1_8000_0000 >> 12, Size4K, flags, 2'd0);
      ptb.map(g_scheme, g_root, 1'b0, 64'h1_8000_0000, 64'h123454, Size4K, g_flags | PteN, 2'd0);
      note($sformatf("%s G stage: misaligned superpages and a bad NAPOT entry", name));
      lookups_at(gva, 1'b1, ctx);
      gva += 64'h1000;
      wait_idle("misaligned G-stage lookups");
      expect_logged($sformatf("%s G stage misaligned or bad NAPOT", name), FaultGuest,
                    "guest page fault in a G-stage table");

      for (int level = 1; level < levels; level++) begin
        logic [63:0] gpa = corner_region(level, 1'b1);
        ptb.map(scheme, vs_root, 1'b1, gva, gpa >> 12, Size4K, flags, 2'd0);
        ptb.map(g_scheme, g_root, 1'b0, gpa, data_ppn(size_of_level(level)), size_of_level(level), g_flags, 2'd0);
        lookups_at(gva, 1'b1, ctx);
        gva += 64'h1000;
      end
      wait_idle("aligned G-stage lookups");
      expect_logged($sformatf("%s G stage aligned superpages", name), FaultNone, "aligned superpages translate");
    end
    log_done = 1'b0;
  endtask

  // Lost invalidation flit on a full ring

  function automatic void drop_invalidates();
    for (int t = 0; t < NumTiles; t++) begin
      cmd_q[t].delete();
      cluster_in_q[t].delete();
    end
    drop_queued();
  endfunction

  // Pages of the load homed away from each tile, and the switch of the load
  int remote_pages[MaxTiles][$];
  bit ring_load_on;
  localparam logic [AsidWidth-1:0] LoadFenceAsid = AsidWidth'('h1e3);

  // Keep every lookup port missing in its L1 on remote homes, and every originator and inbound slot busy.
  // The fences name one page of an address space outside the load. The slices then stay warm, and the
  // L1 miss entries of the load, which take the epoch of every fence that matches their context, do not
  // drop their fills.
  task automatic feed_ring_load(wren_tb_space load);
    while (ring_load_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          while (lookup_q[t][p].size() < 32) begin
            int index = remote_pages[t][$urandom % remote_pages[t].size()];
            lookup(t, p, make_req(load.addr_in(index), (p == PortInst) ? AccExec : AccLoad, PrivS, load.ctx()));
          end
        end
        if (fence_q[t].size() < 2) fence_q[t].push_back(load_fence());
        if (cmd_q[t].size() < 2) cmd_q[t].push_back(load_fence());
        if (cluster_in_q[t].size() < 2) cluster_in_q[t].push_back(load_fence());
      end
      step(8);
    end
  endtask

  function automatic wren_fence_req_t load_fence();
    logic [63:0] va = 64'h7000_0000 + (64'($urandom % 4096) << 12);
    return make_fence(FenceSfenceVma, 1'b1, va, 1'b1, LoadFenceAsid, '0);
  endfunction

  // Ring round trip of each tile's requests to each home on an idle ring, from the request's departure
  // to its response's arrival at the ring ports, which no admission token can be turned round faster
  bit trip_probe_on = 1'b0;
  longint unsigned round_trip[MaxTiles][MaxTiles];
  longint unsigned miss_time[MaxTiles][MaxTiles];
  longint unsigned trip_sent[wren_requester_t];
  int trip_home[wren_requester_t];

  always @(posedge clk_i) begin
    if (trip_probe_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        automatic wren_ring_flits_t out = tb_top.ring_flits[t];
        automatic wren_ring_flits_t in = tb_top.ring_flits[(t + NumTiles - 1) % NumTiles];
        if (out.req_valid && int'(out.req.req.requester.tile) == t) begin
          trip_sent[out.req.req.requester] = cycle;
          trip_home[out.req.req.requester] = int'(out.req.dst);
        end
        if (in.rsp_valid && int'(in.rsp.dst) == t && trip_sent.exists(in.rsp.rsp.requester)) begin
          automatic int home = trip_home[in.rsp.rsp.requester];
          automatic longint unsigned trip = cycle - trip_sent[in.rsp.rsp.requester];
          if (round_trip[t][home] == 0 || trip < round_trip[t][home]) round_trip[t][home] = trip;
          trip_sent.delete(in.rsp.rsp.requester);
        end
      end
    end
  end

  // Miss once from every tile on a page of every other home that its L1 has not cached
  task automatic measure_round_trips(wren_tb_space load);
    for (int s = 0; s < NumTiles; s++) begin
      for (int h = 0; h < NumTiles; h++) begin
        round_trip[s][h] = 0;
        miss_time[s][h] = 0;
      end
    end
    trip_sent.delete();
    clear_logs();
    log_done = 1'b1;
    trip_probe_on = 1'b1;
    for (int s = 0; s < NumTiles; s++) begin
      for (int h = 0; h < NumTiles; h++) begin
        if (h == s) continue;
        for (int i = load.page_va.size() - 1 - s; i >= 0; i -= NumTiles) begin
          if (i % NumTiles != s && home_of(load.page_va[i], '0) == h) begin
            lookup(s, PortData1, make_req(load.addr_in(i), AccLoad, PrivS, load.ctx()));
            break;
          end
        end
        wait_idle("a remote miss on the idle ring");
        if (done_log[s][PortData1].size() > 0) begin
          miss_time[s][h] = done_log[s][PortData1][$].answered - done_log[s][PortData1][$].accepted;
        end
      end
    end
    step(10);
    trip_probe_on = 1'b0;
    log_done = 1'b0;
    clear_logs();
    for (int s = 0; s < NumTiles; s++) begin
      string trips = "";
      string misses = "";
      for (int h = 0; h < NumTiles; h++) begin
        if (h != s) trips = {trips, $sformatf(" %0d", round_trip[s][h])};
        if (h != s) misses = {misses, $sformatf(" %0d", miss_time[s][h])};
      end
      note($sformatf("tile %0d: to each other home on the idle ring, round trip at the ring ports%s, whole miss%s cycles",
                     s, trips, misses));
    end
  endtask

  // Whether the path from tile a to tile b crosses the link into tile link
  function automatic bit on_path(int a, int b, int link);
    int to_link = (link - a + NumTiles) % NumTiles;
    return a != b && to_link >= 1 && to_link <= (b - a + NumTiles) % NumTiles;
  endfunction

  // Largest share of cycles in which the link into a tile can carry a request (class 0) or response
  // (class 1) flit. A tile has T tokens for each other home, each held for the idle ring round trip or
  // for the whole idle miss. The blocked home holds newer-epoch requests for the whole recovery, so each
  // tile gets at most its T requests inside at the loss and T more answered there. -1 when a time is unknown.
  function automatic real token_ceiling(int link, int c, longint unsigned span, int blocked, bit whole_miss);
    real tokens = real'(Cfg.mtq_entries / Cfg.num_tiles);
    real flits = 0.0;
    for (int s = 0; s < NumTiles; s++) begin
      for (int h = 0; h < NumTiles; h++) begin
        longint unsigned held = whole_miss ? miss_time[s][h] : round_trip[s][h];
        if (!((c == 0) ? on_path(s, h, link) : on_path(h, s, link))) continue;
        if (h == blocked) flits += 2.0 * tokens / real'(span);
        else if (held == 0) return -1.0;
        else flits += tokens / real'(held);
      end
    end
    return (flits > 1.0) ? 1.0 : flits;
  endfunction

  function automatic string ceiling_text(int link, int c, longint unsigned span, int blocked);
    real trip = token_ceiling(link, c, span, blocked, 1'b0);
    real miss = token_ceiling(link, c, span, blocked, 1'b1);
    if (trip < 0.0 || miss < 0.0) return "token ceiling unknown, a round trip was not seen";
    return $sformatf("tokens allow flits in at most %.0f%% (held for the ring round trip) or %.0f%% (held for the whole miss)",
                     100.0 * trip, 100.0 * miss);
  endfunction

  // Acceptance and answer of the global invalidate of the moved page
  localparam int unsigned LossOrigin = NumTiles - 1;
  logic [63:0] moved_addr = '1;
  longint unsigned moved_accepted;
  longint unsigned moved_answered;
  wren_status_e moved_status;

  always @(posedge clk_i) begin
    if (moved_accepted == 0 && tb_top.g_tile[LossOrigin].cmd_valid && tb_top.g_tile[LossOrigin].cmd_ready &&
        tb_top.g_tile[LossOrigin].cmd_req.addr == moved_addr) begin
      moved_accepted = cycle;
    end else if (moved_accepted != 0 && moved_answered == 0 && tb_top.g_tile[LossOrigin].cmd_rsp_valid &&
                 tb_top.g_tile[LossOrigin].cmd_rsp_ready) begin
      moved_answered = cycle;
      moved_status = tb_top.g_tile[LossOrigin].cmd_rsp.status;
    end
  end

  task automatic test_corner_inv_drop();
    wren_tb_space load = new(TbSv39, 16'h1e1);
    wren_tb_space sp = new(TbSv39, 16'h1e2);
    int unsigned pages = 512 * NumTiles;
    int origin = LossOrigin;
    wren_inv_msg_e kinds [4] = '{InvRequest, InvBroadcast, InvAck, InvDone};
    string kind_names [4] = '{"request", "broadcast", "acknowledgement", "done"};
    string class_names [3] = '{"request", "response", "invalidation"};
    logic [31:0] sdn_ctrl;

    // Lose a request or an acknowledgement on the link into the sequencer, which carries every one of them,
    // and a broadcast or done on the link into the originator, the last that the done crosses
    int loss_link [4] = '{0, origin, 0, origin};

    for (int i = 0; i < pages; i++) begin
      void'(load.add(64'h4000_0000 + 64'(i) * 64'h1000, 64'h200000 + 64'(i), Size4K, PteR | PteW | PteX | PteA | PteD,
                     2'd0));
    end
    for (int t = 0; t < NumTiles; t++) begin
      remote_pages[t].delete();
      for (int i = 0; i < pages; i++) begin
        if (home_of(load.page_va[i], '0) != t) remote_pages[t].push_back(i);
      end
    end
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteA | PteD, 2'd0));
    wait_drain();
    note($sformatf("filling every L2 slice with %0d pages", pages));
    for (int i = 0; i < pages; i++) begin
      lookup(i % NumTiles, PortData0 + i / NumTiles % 2, make_req(load.page_va[i], AccLoad, PrivS, load.ctx()));
    end
    wait_idle("slice fill");
    measure_round_trips(load);

    // Take the bounds of each lost message from the timing that tile 0's SDN_CTRL gives every broadcast
    read_reg(0, RegSdnCtrl, sdn_ctrl);
    note($sformatf("tile 0 SDN_CTRL %h: every broadcast carries timeout %0d and %0d retries", sdn_ctrl,
                   sdn_ctrl[15:0], sdn_ctrl[19:16]));

    foreach (kinds[k]) begin
      longint unsigned retransmits_before = 0;
      longint unsigned retransmits_after = 0;
      lost_bound_t limits = lost_bound(longint'(sdn_ctrl[15:0]), longint'(sdn_ctrl[19:16]), longint'(NumTiles),
                                       kinds[k], 1'b0);
      longint unsigned bound = limits.repeat_within;
      longint unsigned wait_limit = 8 * bound + 4000;
      longint unsigned completion;
      longint unsigned waited;
      int unsigned done_before = fences_done;
      int blocked = -1;
      int lost;
      int repeat_at;
      for (int t = 0; t < NumTiles; t++) begin
        longint unsigned value;
        read_counter(t, 16, value);
        retransmits_before += value;
      end
      step(50);
      inv_drop_cycle = 0;
      start_ring_tap();
      note($sformatf("round %0d: losing an invalidation %s from tile %0d on the link into tile %0d, repeat within %0d cycles, done within %0d",
                     k, kind_names[k], origin, loss_link[k], bound, limits.complete_within));

      // Load every port and shootdown slot until the lost flit is sent again, for long enough that the
      // window before the loss lies inside the load. The seed sets how much longer, so that each seed
      // queues the invalidate at another point of the sequencer's round-robin turn.
      note("every core misses on remote homes, every tile fences, commands and takes inbound invalidates");
      ring_load_on = 1'b1;
      fork
        feed_ring_load(load);
      join_none
      step(LossWindow + 300 + pick(0, 2 * int'(sdn_ctrl[15:0])));

      // Move a page and invalidate it globally with one flit of the chosen type lost
      ptb.who = "store";
      mem.store(sp.leaf_of(k), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteA | PteD, 2'd0));
      moved_addr = sp.page_va[k];
      moved_accepted = 0;
      moved_answered = 0;
      inv_drop_msg = kinds[k];
      inv_drop_origin = origin;
      inv_drop_link = loss_link[k];
      inv_drop_cycle = 0;
      inv_drop_ack_known = 1'b0;
      inv_drop_vpn = VpnWidth'(sp.page_va[k] >> 12);
      inv_drop_reqnum_known = 1'b0;
      inv_drop_armed = 1'b1;
      cmd_q[origin].push_front(make_fence(FenceSfenceVma, 1'b1, sp.page_va[k], 1'b0, '0, '0));

      // Wait for the lost flit to be sent again on its link
      waited = 0;
      lost = -1;
      repeat_at = -1;
      while (repeat_at < 0 && waited < wait_limit) begin
        step(16);
        waited += 16;
        if (inv_drop_cycle != 0) find_repeat(lost, repeat_at);
      end
      inv_drop_armed = 1'b0;
      inv_drop_link = -1;
      if (inv_drop_cycle == 0) begin
        fail($sformatf("no invalidation %s from tile %0d crossed the link into tile %0d while the loss was armed",
                       kind_names[k], origin, loss_link[k]), $sformatf("loss of the %s", kind_names[k]));
      end else if (lost < 0) begin
        fail($sformatf("the lost invalidation %s at cycle %0d is missing from the ring trace", kind_names[k],
                       inv_drop_cycle), $sformatf("loss of the %s", kind_names[k]));
      end else if (repeat_at < 0) begin
        note($sformatf("lost on the link into tile %0d at cycle %0d: %s", inv_drop_tile, inv_drop_cycle,
                       inv_text(inv_trace[lost].inv)));
        fail($sformatf("not sent again within %0d cycles of the loss at cycle %0d, bound %0d (%s)", wait_limit,
                       inv_drop_cycle, bound, inv_text(inv_trace[lost].inv)),
             $sformatf("repeat of the lost %s", kind_names[k]));
      end else begin
        longint unsigned delay = inv_trace[repeat_at].cycle - inv_drop_cycle;
        longint unsigned span = repeat_cycle - inv_drop_cycle;
        if (kinds[k] == InvBroadcast) blocked = inv_drop_tile;
        note($sformatf("lost on the link into tile %0d at cycle %0d: %s", inv_drop_tile, inv_drop_cycle,
                       inv_text(inv_trace[lost].inv)));
        note($sformatf("sent again at cycle %0d, %0d cycles after the loss: %s", inv_trace[repeat_at].cycle, delay,
                       inv_text(inv_trace[repeat_at].inv)));

        // Repeat within the stated bound of its message type
        if (delay > bound) begin
          fail($sformatf("sent again %0d cycles after the loss at cycle %0d, later than its bound of %0d (%s)", delay,
                         inv_drop_cycle, bound, inv_text(inv_trace[lost].inv)),
               $sformatf("repeat of the lost %s", kind_names[k]));
        end else begin
          pass_check();
        end

        // Load of every link before the loss. A class counts as full in a cycle in which its sender sends a
        // flit on the link or holds no credit. The 75% figure is the test's own measure of a full ring, and it
        // is checked on eight tiles only, because two tiles cannot carry more than their tokens allow.
        if (tap_cycles_at_loss <= LossWindow) begin
          fail($sformatf("the ring was watched for only %0d cycles before the loss, %0d needed", tap_cycles_at_loss,
                         LossWindow + 1), "ring load before the loss");
        end else begin
          for (int t = 0; t < NumTiles; t++) begin
            for (int c = 0; c < 2; c++) begin
              real full = real'(full_at_loss[t][c] - full_before_loss[t][c]) / real'(LossWindow);
              real busy = real'(busy_at_drop[t][c] - busy_before_loss[t][c]) / real'(LossWindow);
              real dry = real'(dry_at_loss[t][c] - dry_before_loss[t][c]) / real'(LossWindow);
              string name = $sformatf("link into tile %0d, %s class, %0d cycles before the loss of the %s", t,
                                      class_names[c], LossWindow, kind_names[k]);
              string measured = $sformatf("%.0f%% full (%.0f%% a flit sent, %.0f%% no credit), %s", 100.0 * full,
                                          100.0 * busy, 100.0 * dry,
                                          ceiling_text(t, c, LossWindow, -1));
              if (NumTiles == 8) begin
                target(name, "a flit sent or no credit in at least 75% of the cycles", measured, full >= 0.75);
              end else begin
                note($sformatf("%s: %s", name, measured));
              end
            end
          end
        end

        // Load of every link and class from the loss to the repeat, printed beside what the tokens and the
        // ordering rule allow
        for (int t = 0; t < NumTiles; t++) begin
          for (int c = 0; c < 3; c++) begin
            real full = real'(full_at_repeat[t][c] - full_at_loss[t][c]) / real'(span);
            real dry = real'(dry_at_repeat[t][c] - dry_at_loss[t][c]) / real'(span);
            real busy = real'(busy_at_repeat[t][c] - busy_at_drop[t][c]) / real'(span);
            string measured = $sformatf("%.0f%% of %0d cycles full (%.0f%% a flit sent, %.0f%% no credit)",
                                        100.0 * full, span, 100.0 * busy, 100.0 * dry);
            if (c < 2) measured = {measured, ", ", ceiling_text(t, c, span, blocked)};
            note($sformatf("link into tile %0d, %s class during the recovery of the lost %s: %s", t, class_names[c],
                           kind_names[k], measured));
            if (link_overdrawn[t][c] != 0) begin
              note($sformatf("link into tile %0d, %s class: %0d flits sent while the sender's ports showed no credit",
                             t, class_names[c], link_overdrawn[t][c]));
            end
          end
        end

        // Shootdown slots and lookup ports over the same cycles. The load must keep an invalidate at every
        // slot's port and a request at every lookup port, with at most the two cycles the core and the fabric
        // take to present the next one.
        for (int t = 0; t < NumTiles; t++) begin
          longint unsigned worst_port = 0;
          note($sformatf({"tile %0d: originator slot taken in %.0f%% and inbound slot in %.0f%% of %0d cycles, ",
                          "longest wait for the next invalidate %0d and %0d cycles"}, t,
                         100.0 * real'(origin_held[t]) / real'(span), 100.0 * real'(inbound_held[t]) / real'(span),
                         span, origin_gap[t], inbound_gap[t]));
          if (origin_gap[t] > 2 || inbound_gap[t] > 2) begin
            fail($sformatf("tile %0d: the load left a shootdown slot without an invalidate for %0d cycles, expected at most 2",
                           t, (origin_gap[t] > inbound_gap[t]) ? origin_gap[t] : inbound_gap[t]),
                 "shootdown slots kept busy");
          end else begin
            pass_check();
          end
          for (int p = 0; p < NumPorts; p++) if (port_gap[t][p] > worst_port) worst_port = port_gap[t][p];
          if (worst_port > 2) begin
            fail($sformatf("tile %0d: the load left a lookup port without a request for %0d cycles, expected at most 2",
                           t, worst_port), "lookup ports kept busy");
          end else begin
            pass_check();
          end
        end
      end

      // Stop the load and let every issued invalidate complete
      ring_load_on = 1'b0;
      step(16);
      drop_invalidates();
      wait_idle("traffic after the lost flit");
      stop_ring_tap();
      note($sformatf("%0d fences, global invalidates and inbound invalidates completed in the round",
                     fences_done - done_before));

      // The global invalidate of the moved page completes
      if (moved_answered == 0) begin
        fail($sformatf("the global invalidate of %h from tile %0d was not answered", moved_addr, origin),
             "completion of the global invalidate");
      end else if (moved_status != StatusOk) begin
        fail($sformatf("the global invalidate of %h from tile %0d completed with the failed status", moved_addr,
                       origin), "completion of the global invalidate");
      end else begin
        pass_check();
        note($sformatf("the global invalidate of %h was accepted at cycle %0d and answered %0d cycles later",
                       moved_addr, moved_accepted, moved_answered - moved_accepted));
      end

      // The invalidate's done reaches it within the completion bound of the lost message
      completion = request_to_done(origin, kinds[k] == InvDone ? lost : -1);
      if (completion == 0) begin
        fail($sformatf("the request or the done of the global invalidate of %h is missing from the ring trace",
                       moved_addr), "done of the global invalidate within its bound");
      end else if (completion > limits.complete_within) begin
        fail($sformatf("the done of the global invalidate of %h reached tile %0d %0d cycles after its first request left it, later than the bound of %0d for a lost %s",
                       moved_addr, origin, completion, limits.complete_within, kind_names[k]),
             "done of the global invalidate within its bound");
      end else begin
        pass_check();
        note($sformatf("the done of the global invalidate reached tile %0d %0d cycles after its first request left it, bound %0d",
                       origin, completion, limits.complete_within));
      end

      // The receiver records the parity error and some tile retransmits
      if (inv_drop_cycle != 0) begin
        logic [31:0] status;
        read_reg(inv_drop_tile, 12'h100 + 8 * 8, status);
        if (!status[0]) fail($sformatf("tile %0d dropped an invalidation flit without a RING_INV record", inv_drop_tile));
        else pass_check();
      end
      for (int t = 0; t < NumTiles; t++) begin
        longint unsigned value;
        read_counter(t, 16, value);
        retransmits_after += value;
      end
      if (retransmits_after == retransmits_before) begin
        fail($sformatf("the lost invalidation %s was recovered without any retransmission counted", kind_names[k]));
      end else begin
        pass_check();
        note($sformatf("%0d retransmissions counted", retransmits_after - retransmits_before));
      end

      // Every tile sees the moved page
      for (int t = 0; t < NumTiles; t++) begin
        lookup(t, PortData0, make_req(sp.addr_in(k), AccLoad, PrivS, sp.ctx()));
        lookup(t, PortData1, make_req(sp.addr_in(k), AccStore, PrivS, sp.ctx()));
      end
      wait_idle("lookups of the moved page");
      clear_records();
    end
  endtask

  // Two L1 entries over one address

  // One lookup on tile 0's data port 0, with whether it missed in the L1
  task automatic tile0_lookup(wren_lookup_req_t req, string what, output lookup_done_t entry, output bit missed,
                              output bit ok);
    longint unsigned misses_before;
    longint unsigned misses_after;
    ok = 1'b0;
    read_counter(0, 4, misses_before);
    log_done = 1'b1;
    clear_logs();
    lookup(0, PortData0, req);
    wait_idle(what);
    log_done = 1'b0;
    read_counter(0, 4, misses_after);
    missed = misses_after != misses_before;
    if (done_log[0][PortData0].size() != 1) begin
      fail($sformatf("%s: %0d responses logged", what, done_log[0][PortData0].size()));
    end else begin
      entry = done_log[0][PortData0][0];
      ok = 1'b1;
    end
    clear_logs();
  endtask

  function automatic string hit_text(bit missed);
    string text = missed ? "L1 miss" : "L1 hit";
    return text;
  endfunction

  // Which of two translations an answer gave
  function automatic string answer_name(lookup_done_t entry, longint unsigned old_ppn, longint unsigned new_ppn);
    if (entry.rsp.fault != FaultNone) return fault_name(entry.rsp.fault);
    if (longint'(entry.rsp.ppn) == old_ppn) return "the old translation";
    if (longint'(entry.rsp.ppn) == new_ppn) return "the new translation";
    return $sformatf("frame %h", entry.rsp.ppn);
  endfunction

  // The L1 of tile 0 caches a translation of an address, the tables change without a fence on tile 0, a
  // local fence on another tile cleans every slice and walk cache, and a walk of the same or a neighbouring
  // address caches a second translation that also covers the first address
  task automatic test_corner_l1_overlap();
    wren_tb_space sp = new(TbSv39, 16'h1f1);
    string cases [4] = '{"a 2 MiB page over a cached 4 KiB page", "a 64 KiB page over a cached 4 KiB page",
                         "a global page over a cached page of another ASID",
                         "a 4 KiB page under a cached 2 MiB page whose D bit is clear"};
    logic [63:0] flags = PteR | PteW | PteA | PteD;
    int other = 1 % NumTiles;
    wait_drain();
    foreach (cases[c]) begin
      logic [63:0] region = 64'h5000_0000 + 64'(c) * 64'h20_0000;
      logic [63:0] first_va = region + 64'h3000;
      logic [63:0] second_va = region + 64'h7000;
      wren_ctx_t first_ctx = sp.ctx();
      wren_ctx_t second_ctx = sp.ctx();
      wren_access_e second_access = AccLoad;
      longint unsigned old_ppn;
      longint unsigned new_ppn;
      lookup_done_t entry;
      logic [31:0] status;
      bit missed;
      bit ok;
      note($sformatf("case %0d: %s", c, cases[c]));

      // Map the region and cache the first address on tile 0
      if (c == 3) begin
        old_ppn = data_ppn(Size2M);
        void'(sp.add(region, old_ppn, Size2M, PteR | PteW | PteA, 2'd0));
        old_ppn += 64'h3;
        second_va = first_va;
        second_access = AccStore;
      end else begin
        for (int i = 0; i < 16; i++) void'(sp.add(region + 64'(i) * 64'h1000, data_ppn(Size4K), Size4K, flags, 2'd0));
        old_ppn = sp.page_ppn[sp.page_ppn.size() - 16 + 3];
      end
      if (c == 2) first_ctx.satp_asid = sp.asid + 16'h10;
      tile0_lookup(make_req(first_va, AccLoad, PrivS, first_ctx), "first lookup", entry, missed, ok);

      // Rewrite the tables, clean the slices and walk caches from the other tile, and cache the second page
      ptb.who = "store";
      case (c)
        0: begin
          new_ppn = data_ppn(Size2M);
          ptb.map(TbSv39, sp.root, 1'b0, region, new_ppn, Size2M, flags, 2'd0);
          new_ppn += 64'h3;
        end
        1: begin
          new_ppn = data_ppn(Size64K);
          ptb.map(TbSv39, sp.root, 1'b0, region, new_ppn, Size64K, flags, 2'd0);
          new_ppn = (new_ppn & ~64'hf) + 64'h3;
        end
        2: begin
          new_ppn = data_ppn(Size4K);
          ptb.map(TbSv39, sp.root, 1'b0, first_va, new_ppn, Size4K, flags | PteG, 2'd0);
          second_va = first_va;
        end
        default: begin
          new_ppn = data_ppn(Size4K);
          ptb.map(TbSv39, sp.root, 1'b0, first_va, new_ppn, Size4K, flags, 2'd0);
        end
      endcase
      fence_q[other].push_back(full_fence());
      wait_idle("fence on the other tile");
      tile0_lookup(make_req(second_va, second_access, PrivS, second_ctx), "second lookup", entry, missed, ok);
      if (ok) begin
        note($sformatf("second lookup of %h: %s, answered with %s", second_va, hit_text(missed),
                       rsp_text(entry.rsp)));
      end

      // Both entries now match the first address, and either translation may be returned
      for (int n = 0; n < 2; n++) begin
        tile0_lookup(make_req(first_va + 64'h8 * n, AccLoad, PrivS, first_ctx), "lookup under both entries", entry,
                     missed, ok);
        if (ok) begin
          note($sformatf("lookup %0d of %h under both entries: %s, answered with %s", n, first_va,
                         hit_text(missed), answer_name(entry, old_ppn, new_ppn)));
        end
      end
      read_reg(0, 12'h100 + 8 * 1, status);
      note($sformatf("tile 0 L1D_PARITY record %h", status));

      // A fence on tile 0 leaves only the new translation
      fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b1, first_va, 1'b0, '0, '0));
      wait_idle("fence on tile 0");
      tile0_lookup(make_req(first_va + 64'h10, AccLoad, PrivS, first_ctx), "lookup after the fence", entry, missed,
                   ok);
      if (ok && (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != new_ppn)) begin
        fail($sformatf("lookup of %h after a fence on tile 0 expected {ok ppn %h} seen %s", first_va, new_ppn,
                       rsp_text(entry.rsp)), "translation after a fence");
      end else if (ok) begin
        pass_check();
      end
      clear_records();
    end
  endtask

  // Global pages under other ASIDs and the other scheme

  // Global 4 KiB, 2 MiB and 1 GiB pages of an Sv39 and of an Sv48 space are cached on tile 0, then looked up at
  // the same addresses from every tile by the other owner and by an Sv39 and an Sv48 space of other ASIDs, none of
  // which maps those addresses. Each answer must be the lookup's own page fault or the global translation, at the
  // global page's size.
  task automatic test_corner_global_scheme();
    wren_tb_space spaces [4];
    wren_size_e sizes [3] = '{Size4K, Size2M, Size1G};
    string size_names [3] = '{"4 KiB", "2 MiB", "1 GiB"};
    logic [63:0] flags = PteR | PteW | PteX | PteA | PteD | PteG;
    logic [63:0] pages [$];
    int owner_of [$];
    spaces[0] = new(TbSv39, 16'h1e1);
    spaces[1] = new(TbSv48, 16'h1e2);
    spaces[2] = new(TbSv39, 16'h1e3);
    spaces[3] = new(TbSv48, 16'h1e4);

    // Map the global pages of both owners, and tell the model that any space may receive them
    for (int owner = 0; owner < 2; owner++) begin
      foreach (sizes[k]) begin
        logic [63:0] va = 64'h3_0000_0000 + 64'(owner) * 64'h3_0000_0000 + 64'(k) * 64'h4000_0000;
        longint unsigned ppn = data_ppn(sizes[k]);
        foreign_global_t leaf;
        void'(spaces[owner].add(va, ppn, sizes[k], flags, 2'd1));
        leaf.va = va;
        leaf.size = sizes[k];
        leaf.ppn = ppn;
        leaf.flags = flags;
        leaf.pbmt = 2'd1;
        model.foreign_globals.push_back(leaf);
        pages.push_back(va);
        owner_of.push_back(owner);
      end
    end
    wait_drain();

    note("caching every global page on tile 0 from its owner");
    foreach (pages[i]) begin
      wren_ctx_t ctx = spaces[owner_of[i]].ctx();
      lookup(0, PortInst, make_req(pages[i] + 64'h100, AccExec, PrivS, ctx));
      lookup(0, PortData0, make_req(pages[i] + 64'h108, AccLoad, PrivS, ctx));
      lookup(0, PortData1, make_req(pages[i] + 64'h110, AccStore, PrivS, ctx));
    end
    wait_idle("owner lookups");

    // Look each page up twice from every tile, so that the second round also hits what the first cached
    log_done = 1'b1;
    for (int round = 0; round < 2; round++) begin
      note($sformatf("round %0d: every other space looks the global pages up from every tile", round));
      clear_logs();
      foreach (pages[i]) begin
        for (int s = 0; s < 4; s++) begin
          wren_ctx_t ctx = spaces[s].ctx();
          logic [63:0] va = pages[i] + 64'h200 + 64'(s) * 64'h40 + 64'(round) * 64'h8;
          if (s == owner_of[i]) continue;
          for (int t = 0; t < NumTiles; t++) begin
            lookup(t, PortInst, make_req(va, AccExec, PrivS, ctx));
            lookup(t, PortData0, make_req(va, AccLoad, PrivS, ctx));
            lookup(t, PortData1, make_req(va, AccStore, PrivS, ctx));
          end
        end
      end
      wait_idle("lookups of other spaces");

      // Show which spaces received the global translations
      foreach (pages[i]) begin
        for (int s = 0; s < 4; s++) begin
          int global_answers = 0;
          int faults = 0;
          string seen_sizes = "";
          if (s == owner_of[i]) continue;
          for (int t = 0; t < NumTiles; t++) begin
            for (int p = 0; p < NumPorts; p++) begin
              foreach (done_log[t][p][n]) begin
                lookup_done_t entry = done_log[t][p][n];
                if ((entry.req.vaddr >> 30) != (pages[i] >> 30) || entry.req.ctx.satp_asid != spaces[s].asid) continue;
                if (entry.rsp.fault != FaultNone) begin
                  faults++;
                end else begin
                  global_answers++;
                  seen_sizes = {seen_sizes, $sformatf(" %0d", entry.rsp.size)};
                end
              end
            end
          end
          note($sformatf("round %0d: global %s page %h of ASID %h seen by ASID %h (%s): %0d translations%s, %0d faults",
                         round, size_names[i % 3], pages[i], spaces[owner_of[i]].asid, spaces[s].asid,
                         (spaces[s].scheme == TbSv39) ? "Sv39" : "Sv48", global_answers,
                         (seen_sizes == "") ? "" : {" of size", seen_sizes}, faults));
        end
      end
    end
    log_done = 1'b0;
    clear_logs();
    model.foreign_globals.delete();
  endtask
