// Walker occupancy at the AXI port

  // Cycles from the AR handshake to R valid. The memory model presents a read in the cycle after
  // its due cycle, so its latency is set one lower.
  localparam int unsigned OccupancyMemCycles = 40;

  // Cycles of one walk access beyond the memory's own (Longest answer under legal load)
  localparam int unsigned OccupancyStepCycles = 16;

  localparam int unsigned OccupancySerialWalks = 32;
  localparam int unsigned OccupancyBurstWalks = 256;
  localparam int unsigned OccupancyRamp = 16;
  localparam int unsigned OccupancyRegions = 8;
  localparam logic [63:0] OccupancyBase = 64'h5000_0000;
  localparam int OccupancyCountMissD0 = 4;
  localparam int OccupancyCountL2Miss = 7;
  localparam int OccupancyCountWalk = 8;
  localparam int OccupancyCountWalkCycles = 9;
  localparam int OccupancyCountPwcHitS = 10;

  // AXI read channels of every tile
  logic [NumTiles-1:0] occupancy_ar_valid;
  logic [NumTiles-1:0] occupancy_ar_ready;
  logic [NumTiles-1:0] occupancy_r_valid;
  logic [NumTiles-1:0] occupancy_r_ready;
  wren_axi_ax_t occupancy_ar [NumTiles];
  wren_axi_r_t occupancy_r [NumTiles];

  for (genvar t = 0; t < NumTiles; t++) begin : g_occupancy_port
    assign occupancy_ar_valid[t] = tb_top.g_tile[t].axi_ar_valid;
    assign occupancy_ar_ready[t] = tb_top.g_tile[t].axi_ar_ready;
    assign occupancy_ar[t] = tb_top.g_tile[t].axi_ar;
    assign occupancy_r_valid[t] = tb_top.g_tile[t].axi_r_valid;
    assign occupancy_r_ready[t] = tb_top.g_tile[t].axi_r_ready;
    assign occupancy_r[t] = tb_top.g_tile[t].axi_r;
  end

  // Reads seen at each port: the first cycle of AR valid, the handshake and the first cycle of R valid
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    longint unsigned asked;
    longint unsigned taken;
    longint unsigned answered;
    bit done;
  } occupancy_read_t;

  bit occupancy_on = 1'b0;
  occupancy_read_t occupancy_reads[MaxTiles][$];
  int occupancy_open[MaxTiles][8];
  bit occupancy_ar_waiting[MaxTiles];
  longint unsigned occupancy_ar_asked[MaxTiles];
  bit occupancy_r_held[MaxTiles];
  longint unsigned occupancy_last_hold[MaxTiles];
  int unsigned occupancy_holds[MaxTiles];
  int unsigned occupancy_on_time[MaxTiles];
  int unsigned occupancy_behind_hold[MaxTiles];

  function automatic void occupancy_clear();
    for (int t = 0; t < MaxTiles; t++) begin
      occupancy_reads[t].delete();
      for (int i = 0; i < 8; i++) occupancy_open[t][i] = -1;
      occupancy_ar_waiting[t] = 1'b0;
      occupancy_ar_asked[t] = 0;
      occupancy_r_held[t] = 1'b0;
      occupancy_last_hold[t] = 0;
      occupancy_holds[t] = 0;
      occupancy_on_time[t] = 0;
      occupancy_behind_hold[t] = 0;
    end
  endfunction

  // Time each read, and check that its data is valid exactly OccupancyMemCycles after its handshake
  // A read whose data waits behind a beat that the tile held off is let through late, since the
  // single R channel cannot present it earlier.
  always @(posedge clk_i) begin
    if (occupancy_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (!rst_no[t]) continue;

        // Take a read address
        if (occupancy_ar_valid[t] && !occupancy_ar_waiting[t]) occupancy_ar_asked[t] = cycle;
        occupancy_ar_waiting[t] = occupancy_ar_valid[t] && !occupancy_ar_ready[t];
        if (occupancy_ar_valid[t] && occupancy_ar_ready[t]) begin
          occupancy_read_t rd;
          rd.id = int'(occupancy_ar[t].id);
          rd.addr = longint'(occupancy_ar[t].addr);
          rd.asked = occupancy_ar_asked[t];
          rd.taken = cycle;
          rd.answered = 0;
          rd.done = 1'b0;
          occupancy_open[t][rd.id] = occupancy_reads[t].size();
          occupancy_reads[t].push_back(rd);
        end

        // Time the first cycle of each read data beat
        if (occupancy_r_valid[t] && !occupancy_r_held[t]) begin
          int id;
          int index;
          id = int'(occupancy_r[t].id);
          index = occupancy_open[t][id];
          if (index < 0) begin
            fail($sformatf("tile %0d R valid on ID %0d with no read open since the measurement started", t, id),
                 "occupancy read data");
          end else begin
            longint unsigned taken;
            longint unsigned seen;
            taken = occupancy_reads[t][index].taken;
            seen = cycle - taken;
            occupancy_reads[t][index].answered = cycle;
            occupancy_reads[t][index].done = 1'b1;
            occupancy_open[t][id] = -1;
            if (seen == OccupancyMemCycles) begin
              occupancy_on_time[t]++;
              pass_check();
            end else if (seen > OccupancyMemCycles && occupancy_last_hold[t] + 1 >= taken + OccupancyMemCycles) begin
              occupancy_behind_hold[t]++;
            end else begin
              fail($sformatf("tile %0d read %h on ID %0d taken in cycle %0d: expected R valid %0d cycles after the AR handshake, seen %0d",
                             t, occupancy_reads[t][index].addr, id, taken, OccupancyMemCycles, seen),
                   "occupancy memory latency");
            end
          end
        end
        occupancy_r_held[t] = occupancy_r_valid[t] && !occupancy_r_ready[t];
        if (occupancy_r_held[t]) begin
          occupancy_last_hold[t] = cycle;
          occupancy_holds[t]++;
        end
      end
    end
  end

  // Read a set of event counters of one tile
  task automatic occupancy_counters(int tile, int indexes[$], output longint unsigned values[$]);
    values.delete();
    foreach (indexes[i]) begin
      longint unsigned value;
      read_counter(tile, indexes[i], value);
      values.push_back(value);
    end
  endtask

  // Named check with what was expected and what was seen
  function automatic void occupancy_check(bit ok, string name, string expected, string seen);
    if (ok) pass_check();
    else fail($sformatf("expected %s, seen %s", expected, seen), name);
  endfunction

  // Longest time a walk may hold its walker, from the memory time of its reads
  function automatic longint unsigned occupancy_bound(int tile, int first, int last);
    longint unsigned bound = 0;
    for (int i = first; i < last; i++) begin
      if (occupancy_reads[tile][i].done) begin
        bound += occupancy_reads[tile][i].answered - occupancy_reads[tile][i].asked + OccupancyStepCycles;
      end
    end
    return bound;
  endfunction

  task automatic test_walker_occupancy();
    wren_tb_space sp = new(TbSv39, 16'h571);
    int home = 1 % NumTiles;
    int warm_pages[$];
    int serial_pages[$];
    int burst_pages[$];
    int indexes[$];
    longint unsigned begin_counts[$];
    longint unsigned end_counts[$];
    longint unsigned walk_cycles[$];
    longint unsigned answer_cycles[$];
    longint unsigned worst_bound = 0;
    longint unsigned worst_cycles = 0;
    longint unsigned least_cycles = 64'hffff_ffff;
    longint unsigned worst_answer = 0;
    longint unsigned least_answer = 64'hffff_ffff;
    bit bound_met = 1'b1;

    indexes = {OccupancyCountMissD0, OccupancyCountL2Miss, OccupancyCountWalk, OccupancyCountWalkCycles,
               OccupancyCountPwcHitS};
    note($sformatf("mapping %0d regions of 2 MiB with 4 KiB pages, A and D set, one address space; walks homed on tile %0d",
                   OccupancyRegions, home));
    for (int region = 0; region < OccupancyRegions; region++) begin
      bit warmed = 1'b0;
      for (int i = 0; i < 512; i++) begin
        logic [63:0] va = OccupancyBase + 64'(region) * 64'h20_0000 + 64'(i) * 64'h1000;
        int index = sp.add(va, 64'h300000 + 64'(region) * 512 + 64'(i), Size4K, PteR | PteW | PteA | PteD, 2'd0);
        if (home_of(va, '0) != home) continue;
        if (!warmed) begin
          warm_pages.push_back(index);
          warmed = 1'b1;
        end else if (region == 0) begin
          if (serial_pages.size() < OccupancySerialWalks) serial_pages.push_back(index);
        end else if (burst_pages.size() < OccupancyBurstWalks) begin
          burst_pages.push_back(index);
        end
      end
    end
    occupancy_check(serial_pages.size() == OccupancySerialWalks && burst_pages.size() == OccupancyBurstWalks,
                    "occupancy pages", $sformatf("%0d and %0d pages homed on tile %0d", OccupancySerialWalks,
                                                 OccupancyBurstWalks, home),
                    $sformatf("%0d and %0d", serial_pages.size(), burst_pages.size()));

    // Set the memory to answer every read exactly OccupancyMemCycles after its handshake
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = OccupancyMemCycles - 1;
      rd_lat_max[t] = OccupancyMemCycles - 1;
      r_stall_pct[t] = 0;
      ar_ready_pct[t] = 100;
    end
    wait_drain();
    occupancy_clear();
    occupancy_on = 1'b1;

    note($sformatf("warming tile %0d's walk cache with one walk in each region", home));
    foreach (warm_pages[i]) lookup(home, PortData0, make_req(sp.page_va[warm_pages[i]], AccLoad, PrivS, sp.ctx()));
    wait_idle("walk cache warm-up");
    step(50);

    note($sformatf("%0d warm walks one at a time from tile %0d", OccupancySerialWalks, home));
    log_done = 1'b1;
    foreach (serial_pages[n]) begin
      int page = serial_pages[n];
      int first_read;
      int reads;
      longint unsigned bound;
      longint unsigned answered;
      lookup_done_t done;
      occupancy_counters(home, indexes, begin_counts);
      step(4);
      first_read = occupancy_reads[home].size();
      done_log[home][PortData0].delete();
      lookup(home, PortData0, make_req(sp.page_va[page], AccLoad, PrivS, sp.ctx()));
      wait_idle("serial walk");
      step(20);
      occupancy_counters(home, indexes, end_counts);
      reads = occupancy_reads[home].size() - first_read;
      if (done_log[home][PortData0].size() != 1) begin
        fail($sformatf("serial walk %0d: expected one logged answer, seen %0d", n, done_log[home][PortData0].size()),
             "occupancy answer log");
        continue;
      end
      done = done_log[home][PortData0][0];

      // Check that the walk was warm, started once and missed in the L1 and the L2
      occupancy_check(reads == 1 && occupancy_reads[home][first_read].addr == sp.leaf_of(page),
                      "occupancy warm walk", $sformatf("one read of the leaf entry %h for va %h", sp.leaf_of(page),
                                                       sp.page_va[page]),
                      $sformatf("%0d reads, the first of %h", reads,
                                (reads > 0) ? occupancy_reads[home][first_read].addr : 0));
      occupancy_check(end_counts[0] - begin_counts[0] == 1 && end_counts[1] - begin_counts[1] == 1 && end_counts[2] - begin_counts[2] == 1,
                      "occupancy counted walk", "MISS_D0, L2_MISS and WALK each up by 1",
                      $sformatf("up by %0d, %0d and %0d", end_counts[0] - begin_counts[0], end_counts[1] - begin_counts[1],
                                end_counts[2] - begin_counts[2]));
      if (reads < 1 || !occupancy_reads[home][first_read + reads - 1].done) continue;

      // Print the walk's times at the ports and its count of busy walker cycles
      answered = done.answered;
      walk_cycles.push_back(end_counts[3] - begin_counts[3]);
      answer_cycles.push_back(answered - done.accepted);
      bound = occupancy_bound(home, first_read, first_read + reads);
      note($sformatf("walk %0d va %h: lookup %0d, AR +%0d, R valid +%0d, answer +%0d, lookup to answer %0d; WALK +%0d, WALK_CYCLES +%0d, PWC_HIT_S +%0d",
                     n, sp.page_va[page], done.accepted, occupancy_reads[home][first_read].taken - done.accepted,
                     occupancy_reads[home][first_read].answered - occupancy_reads[home][first_read].taken,
                     answered - occupancy_reads[home][first_read].answered, answered - done.accepted,
                     end_counts[2] - begin_counts[2], end_counts[3] - begin_counts[3], end_counts[4] - begin_counts[4]));
      if (end_counts[3] - begin_counts[3] > bound) bound_met = 1'b0;
      if (bound > worst_bound) worst_bound = bound;
      if (end_counts[3] - begin_counts[3] > worst_cycles) worst_cycles = end_counts[3] - begin_counts[3];
      if (end_counts[3] - begin_counts[3] < least_cycles) least_cycles = end_counts[3] - begin_counts[3];
      if (answered - done.accepted > worst_answer) worst_answer = answered - done.accepted;
      if (answered - done.accepted < least_answer) least_answer = answered - done.accepted;
    end
    log_done = 1'b0;
    target("walker occupancy, warm single-stage walk, R valid 40 cycles after the AR handshake",
           $sformatf("WALK_CYCLES at most %0d a walk (one access of 40 cycles and %0d for the walker's step and memory port)",
                     worst_bound, OccupancyStepCycles),
           $sformatf("WALK_CYCLES %0d to %0d a walk over %0d walks, lookup handshake to answer %0d to %0d cycles",
                     least_cycles, worst_cycles, walk_cycles.size(), least_answer, worst_answer),
           bound_met && walk_cycles.size() == OccupancySerialWalks);

    occupancy_burst(sp, burst_pages, home);
  endtask

  // Walks back to back on every walker of one slice, fed by every tile
  task automatic occupancy_burst(wren_tb_space sp, int pages[$], int home);
    int indexes[$];
    longint unsigned begin_counts[$];
    longint unsigned end_counts[$];
    longint unsigned window_before[$];
    longint unsigned window_after[$];
    longint unsigned window_start;
    longint unsigned window_end;
    int first_read;
    int reads;
    int ramp_end;
    longint unsigned bound;
    longint unsigned answer_sum = 0;
    longint unsigned answer_worst = 0;
    longint unsigned answer_least = 64'hffff_ffff;
    int answers = 0;
    real gap;
    real id_gap_sum = 0.0;
    int ids_used = 0;
    real id_gap;
    real occupancy;
    real busy;

    indexes = {OccupancyCountWalk, OccupancyCountWalkCycles};
    note($sformatf("%0d warm walks back to back on tile %0d's walkers, from both data ports of every tile",
                   pages.size(), home));
    occupancy_counters(home, indexes, begin_counts);
    step(4);
    first_read = occupancy_reads[home].size();
    log_done = 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) done_log[t][p].delete();
    end
    foreach (pages[k]) begin
      int tile = k % NumTiles;
      int port = ((k / NumTiles) % 2 == 0) ? PortData0 : PortData1;
      lookup(tile, port, make_req(sp.page_va[pages[k]], AccLoad, PrivS, sp.ctx()));
    end

    // Read the counters once the walkers are full, and again before the last walks start
    while (occupancy_reads[home].size() - first_read < OccupancyRamp) step(1);
    window_start = cycle;
    occupancy_counters(home, indexes, window_before);
    while (occupancy_reads[home].size() - first_read < pages.size() - OccupancyRamp &&
           cycle - window_start < 100000) begin
      step(1);
    end
    window_end = cycle;
    occupancy_counters(home, indexes, window_after);
    wait_idle("walks back to back");
    step(20);
    occupancy_counters(home, indexes, end_counts);
    log_done = 1'b0;
    reads = occupancy_reads[home].size() - first_read;

    // Time from each lookup handshake to its answer
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < done_log[t][p].size(); i++) begin
          longint unsigned taken = done_log[t][p][i].answered - done_log[t][p][i].accepted;
          answer_sum += taken;
          answers++;
          if (taken > answer_worst) answer_worst = taken;
          if (taken < answer_least) answer_least = taken;
        end
      end
    end
    occupancy_check(answers == pages.size(), "occupancy burst answers", $sformatf("%0d answers", pages.size()),
                    $sformatf("%0d", answers));
    occupancy_check(end_counts[0] - begin_counts[0] == pages.size(), "occupancy burst walks",
                    $sformatf("WALK up by %0d, one walk for each page", pages.size()),
                    $sformatf("up by %0d", end_counts[0] - begin_counts[0]));

    // Walker starts as the port shows them, each warm walk one read
    if (reads < 3 * int'(OccupancyRamp)) begin
      fail($sformatf("tile %0d made %0d reads for %0d walks", home, reads, pages.size()), "occupancy burst reads");
      occupancy_on = 1'b0;
      return;
    end
    ramp_end = first_read + reads - int'(OccupancyRamp) - 1;
    gap = real'(occupancy_reads[home][ramp_end].taken - occupancy_reads[home][first_read + OccupancyRamp].taken) /
          real'(ramp_end - first_read - int'(OccupancyRamp));
    note($sformatf("tile %0d: %0d reads for %0d walks; between AR handshakes %.2f cycles, so %.2f cycles between the walk starts of each of the %0d walkers",
                   home, reads, end_counts[0] - begin_counts[0], gap, gap * real'(Cfg.walkers), Cfg.walkers));
    for (int id = 0; id < 8; id++) begin
      longint unsigned last = 0;
      longint unsigned gaps = 0;
      int count = 0;
      for (int i = first_read + int'(OccupancyRamp); i <= ramp_end; i++) begin
        if (occupancy_reads[home][i].id != id) continue;
        if (count > 0) gaps += occupancy_reads[home][i].taken - last;
        last = occupancy_reads[home][i].taken;
        count++;
      end
      if (count > 1) begin
        note($sformatf("tile %0d ID %0d: %0d reads, %.2f cycles between its AR handshakes", home, id, count,
                       real'(gaps) / real'(count - 1)));
        id_gap_sum += real'(gaps) / real'(count - 1);
        ids_used++;
      end else begin
        note($sformatf("tile %0d ID %0d: %0d reads", home, id, count));
      end
    end
    id_gap = (ids_used == 0) ? 0.0 : id_gap_sum / real'(ids_used);
    note($sformatf("tile %0d: %0d IDs in use, %.2f cycles between the AR handshakes of one ID on average", home, ids_used,
                   id_gap));
    note($sformatf("tile %0d: %0d reads on time, %0d behind an R beat that the tile held off, %0d beats held off",
                   home, occupancy_on_time[home], occupancy_behind_hold[home], occupancy_holds[home]));

    // Walker occupancy from the counters, over the whole burst and over the window
    occupancy = real'(end_counts[1] - begin_counts[1]) / real'(end_counts[0] - begin_counts[0]);
    busy = real'(window_after[1] - window_before[1]) / real'(window_end - window_start);
    bound = occupancy_bound(home, first_read, first_read + reads);
    note($sformatf("tile %0d: WALK +%0d, WALK_CYCLES +%0d, %.2f cycles a walk; %.2f walkers busy over cycles %0d to %0d",
                   home, end_counts[0] - begin_counts[0], end_counts[1] - begin_counts[1], occupancy, busy, window_start, window_end));
    note($sformatf("lookup handshake to answer over %0d lookups: mean %.1f, %0d to %0d cycles", answers,
                   real'(answer_sum) / real'(answers), answer_least, answer_worst));
    occupancy_check(window_after[1] - window_before[1] <= Cfg.walkers * (window_end - window_start + 8),
                    "occupancy busy walkers", $sformatf("WALK_CYCLES up by at most %0d busy walkers a cycle", Cfg.walkers),
                    $sformatf("%.2f a cycle", busy));
    target("walker occupancy, warm single-stage walks back to back on four walkers, R valid 40 cycles after the AR handshake",
           $sformatf("WALK_CYCLES at most %0d over %0d walks (40 cycles and %0d a read)", bound,
                     end_counts[0] - begin_counts[0], OccupancyStepCycles),
           $sformatf("%0d, %.2f cycles a walk; at the port %.2f cycles between the AR handshakes of one ID (%0d IDs), %.2f between any two; lookup to answer mean %.1f",
                     end_counts[1] - begin_counts[1], occupancy, id_gap, ids_used, gap,
                     real'(answer_sum) / real'(answers)),
           end_counts[1] - begin_counts[1] <= bound);
    occupancy_on = 1'b0;
  endtask
