// Ring interface tests

  // Quiet traffic knobs
  task automatic quiet();
    for (int s = 0; s < NumSources; s++) begin
      gen_percent[s] = 0;
      hops[s] = -1;
      limit[s] = 0;
    end
    gen_tiles = '1;
    target_tile = -1;
    bcast_percent = 0;
    local_ready_percent = 100;
    answer_delay_max = 0;
    slice_answers = 1'b0;
    corrupt_percent = 0;
    inject_percent = 0;
  endtask

  // Reset every tile and clear the scoreboard
  task automatic reset_all(logic prime_first);
    @(negedge clk);
    rst_n = '0;
    repeat (4) @(negedge clk);
    clear_scoreboard();
    for (int t = 0; t < Tiles; t++) begin
      for (int s = 0; s < NumSources; s++) begin
        issued[t][s] = 0;
      end
    end
    prime = prime_first ? '1 : '0;
    @(negedge clk);
    rst_n = '1;
    prime = '0;
  endtask

  // Reset one tile alone, with an access in its first cycle out of reset
  task automatic reset_tile(int unsigned tile, int unsigned cycles);
    @(negedge clk);
    allow_loss_at(tile);
    rst_n[tile] = 1'b0;
    $display("  tile %0d in reset at cycle %0d", tile, cycle);
    repeat (cycles) @(negedge clk);
    prime[tile] = 1'b1;
    @(negedge clk);
    rst_n[tile] = 1'b1;
    prime[tile] = 1'b0;
    $display("  tile %0d out of reset at cycle %0d", tile, cycle);
  endtask

  // Stop the sources and wait for every flit to land
  task automatic drain(int unsigned bound);
    int unsigned waited;
    for (int s = 0; s < NumSources; s++) begin
      gen_percent[s] = 0;
    end
    corrupt_percent = 0;
    inject_percent = 0;
    local_ready_percent = 100;
    waited = 0;
    while ((outstanding() != 0 || !models_idle()) && waited < bound) begin
      @(negedge clk);
      waited++;
    end
    repeat (30) @(negedge clk);
    if (waited >= bound) begin
      report($sformatf("%0d flits still owed after %0d drain cycles", outstanding(), bound));
    end
  endtask

  // Wait for a limited run to finish issuing
  task automatic wait_issued(int unsigned bound);
    int unsigned waited;
    logic done;
    waited = 0;
    done   = 1'b0;
    while (!done && waited < bound) begin
      done = 1'b1;
      for (int t = 0; t < Tiles; t++) begin
        for (int s = 0; s < NumSources; s++) begin
          if (gen_tiles[t] && gen_percent[s] != 0 && issued[t][s] < limit[s]) begin
            done = 1'b0;
          end
        end
      end
      @(negedge clk);
      waited++;
    end
  endtask

  // Credits are back to a full buffer on every link
  function automatic void check_credits_home();
    for (int t = 0; t < Tiles; t++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (mon_count[t][c] != CountWidth'(Depth) || mon_occupancy[t][c] != '0 ||
            mon_pending[t][c] != '0) begin
          report($sformatf(
                 "tile %0d class %0d idle with %0d credits, %0d queued, %0d owed",
                 t,
                 c,
                 mon_count[t][c],
                 mon_occupancy[t][c],
                 mon_pending[t][c]
                 ));
        end
      end
    end
  endfunction

  function automatic void check_events();
    for (int t = 0; t < Tiles; t++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (seen_err[t][c] != expected_err[t][c]) begin
          report($sformatf(
                 "tile %0d class %0d raised %0d parity events, expected %0d",
                 t,
                 c,
                 seen_err[t][c],
                 expected_err[t][c]
                 ));
        end
        if (inject_seen[t][c] > inject_armed[t][c] || inject_armed[t][c] > inject_seen[t][c] + 1)
        begin
          report($sformatf(
                 "tile %0d class %0d armed %0d injections, %0d done",
                 t,
                 c,
                 inject_armed[t][c],
                 inject_seen[t][c]
                 ));
        end
      end
    end
  endfunction

  task automatic finish_test(string name);
    check_all_delivered();
    check_events();
    check_credits_home();
    $display("  delivered %0d/%0d/%0d, dropped %0d/%0d/%0d, lost in reset %0d/%0d/%0d",
             delivered[ClassReq], delivered[ClassRsp], delivered[ClassInv], dropped[ClassReq],
             dropped[ClassRsp], dropped[ClassInv], lost_in_reset[ClassReq],
             lost_in_reset[ClassRsp], lost_in_reset[ClassInv]);
    if (errors == 0) begin
      passed++;
      $display("PASS: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // Misses and messages in the first cycle after reset
  task automatic test_first_cycle();
    $display("test first_cycle: sources valid in the first cycle after reset");
    quiet();
    slice_answers = 1'b1;
    bcast_percent = 50;
    for (int round = 0; round < 4; round++) begin
      reset_all(1'b1);
      drain(DrainCycles);
    end
    if (delivered[ClassReq] == 0 || delivered[ClassInv] == 0) begin
      report("nothing delivered");
    end
    finish_test("first_cycle");
  endtask

  // Every class at full rate with random homes and slice backpressure
  task automatic test_full_rate(int unsigned cycles);
    $display("test full_rate: %0d cycles, every source every cycle, slice ready half the time",
             cycles);
    quiet();
    reset_all(1'b0);
    gen_percent = '{100, 100, 30, 100};
    bcast_percent = 25;
    slice_answers = 1'b1;
    answer_delay_max = 6;
    local_ready_percent = 50;
    repeat (cycles) @(negedge clk);
    drain(DrainCycles);
    finish_test("full_rate");
  endtask

  // One source per class streaming to one tile
  task automatic test_throughput();
    int unsigned distance;
    distance = Tiles / 2;
    $display("test throughput: tile 0 streams every class %0d hops", distance);
    quiet();
    reset_all(1'b0);
    gen_tiles = '0;
    gen_tiles[0] = 1'b1;
    watch_tile = distance;
    hops = '{distance, distance, distance, distance};
    limit = '{200, 200, 400, 400};
    gen_percent = '{100, 100, 100, 100};
    watch_split = 200;
    wait_issued(20000);
    drain(DrainCycles);
    $display("  first %0d requests: %0d from the L1I, %0d from the L1D", watch_split,
             watch_port_early[PortI], watch_port_early[PortD]);
    if (watch_port_early[PortI] < 90 || watch_port_early[PortD] < 90) begin
      report("L1I and L1D misses not sent round-robin");
    end
    for (int c = 0; c < NumClasses; c++) begin
      automatic int unsigned span = int'(watch_last[c] - watch_first[c]) + 1;
      $display("  class %0d: %0d flits in %0d cycles", c, watch_count[c], span);
      if (watch_count[c] != 400 || span > 400 + 400 / 50) begin
        report($sformatf(
               "class %0d below one flit a cycle: %0d flits in %0d cycles", c, watch_count[c], span
               ));
      end
    end
    watch_tile = Tiles;
    finish_test("throughput");
  endtask

  // Both L1s missing to the local slice under backpressure
  task automatic test_local_share();
    $display("test local_share: both L1s of tile 0 miss to their own slice, ready 70%%");
    quiet();
    reset_all(1'b0);
    gen_tiles = '0;
    gen_tiles[0] = 1'b1;
    target_tile = 0;
    watch_tile = 0;
    watch_split = 200;
    local_ready_percent = 70;
    limit = '{200, 200, 0, 0};
    gen_percent = '{100, 100, 0, 0};
    wait_issued(20000);
    drain(DrainCycles);
    $display("  first %0d requests: %0d from the L1I, %0d from the L1D", watch_split,
             watch_port_early[PortI], watch_port_early[PortD]);
    if (watch_port_early[PortI] < 90 || watch_port_early[PortD] < 90) begin
      report("L1I and L1D misses not sent round-robin to the slice");
    end
    watch_tile = Tiles;
    finish_test("local_share");
  endtask

  // Injected and link parity faults among random traffic
  task automatic test_parity(int unsigned cycles);
    $display("test parity: %0d cycles with injected and link parity faults", cycles);
    quiet();
    reset_all(1'b0);
    gen_percent = '{60, 60, 30, 60};
    bcast_percent = 25;
    slice_answers = 1'b1;
    answer_delay_max = 4;
    local_ready_percent = 70;
    corrupt_percent = 3;
    inject_percent = 20;
    repeat (cycles) @(negedge clk);
    drain(DrainCycles);
    if (dropped[ClassReq] == 0 || dropped[ClassRsp] == 0 || dropped[ClassInv] == 0) begin
      report("a class saw no parity drop");
    end
    finish_test("parity");
  endtask

  // One stop reset alone in the middle of full-rate traffic
  task automatic test_neighbor_reset(int unsigned cycles);
    int unsigned victim;
    victim = (Tiles > 2) ? 3 : 1;
    $display("test neighbor_reset: tiles %0d and 0 reset alone under full-rate traffic", victim);
    quiet();
    reset_all(1'b0);
    gen_percent = '{100, 100, 30, 100};
    bcast_percent = 25;
    slice_answers = 1'b1;
    answer_delay_max = 4;
    local_ready_percent = 60;
    repeat (cycles) @(negedge clk);
    reset_tile(victim, 3);
    repeat (cycles) @(negedge clk);
    reset_tile(0, 8);
    repeat (cycles) @(negedge clk);
    reset_tile(victim, 1);
    repeat (cycles) @(negedge clk);
    drain(DrainCycles);
    if (lost_in_reset[ClassReq] + lost_in_reset[ClassRsp] + lost_in_reset[ClassInv] == 0) begin
      report("no flit was held by a reset stop");
    end
    finish_test("neighbor_reset");
  endtask

  // One flit a class on an idle ring, two cycles a hop
  task automatic test_latency();
    $display("test latency: one flit a class from tile 0 to every other tile on an idle ring");
    quiet();
    for (int distance = 1; distance < Tiles; distance++) begin
      reset_all(1'b0);
      gen_tiles = '0;
      gen_tiles[0] = 1'b1;
      target_tile = distance;
      watch_tile = distance;
      limit = '{1, 1, 1, 1};
      gen_percent = '{100, 0, 100, 100};
      repeat (20) @(negedge clk);
      wait_issued(1000);
      drain(1000);
      $display("  %0d hops: request %0d, response %0d, invalidation %0d cycles", distance,
               watch_latency_max[ClassReq], watch_latency_max[ClassRsp],
               watch_latency_max[ClassInv]);
      if (watch_count[ClassReq] != 1 || watch_latency_max[ClassReq] != 2 * distance) begin
        report($sformatf(
               "request over %0d hops not ejected after %0d cycles", distance, 2 * distance));
      end
      if (watch_count[ClassRsp] != 1 || watch_latency_max[ClassRsp] != 2 * distance + 1) begin
        report($sformatf(
               "response over %0d hops not filled after %0d cycles", distance, 2 * distance + 1));
      end
      if (watch_count[ClassInv] != 1 || watch_latency_max[ClassInv] != 2 * distance + 1) begin
        report(
            $sformatf(
            "invalidation over %0d hops not received after %0d cycles", distance, 2 * distance + 1
            ));
      end
    end
    watch_tile = Tiles;
    finish_test("latency");
  endtask

  // Pass-through and injection share a busy output
  task automatic test_fairness(int unsigned cycles);
    $display("test fairness: tiles 0 and 1 both stream to tile 2 for %0d cycles", cycles);
    quiet();
    reset_all(1'b0);
    gen_tiles = '0;
    gen_tiles[0] = 1'b1;
    gen_tiles[1] = 1'b1;
    target_tile = 2;
    watch_tile = 2;
    gen_percent = '{100, 100, 100, 100};
    repeat (cycles) @(negedge clk);
    for (int c = 0; c < NumClasses; c++) begin
      $display("  class %0d: %0d from tile 0, %0d from tile 1", c, watch_from[c][0],
               watch_from[c][1]);
      if (watch_from[c][0] * 10 < cycles * 4 || watch_from[c][1] * 10 < cycles * 4) begin
        report($sformatf("class %0d output not shared round-robin", c));
      end
    end
    drain(DrainCycles);
    watch_tile = Tiles;
    finish_test("fairness");
  endtask

  // Every stop sends every class to the stop before it, filling each buffer with pass-through
  task automatic test_full_ring(int unsigned flits);
    longint unsigned start;
    $display("test full_ring: every stop sends %0d flits a class %0d hops away at full rate",
             flits, Tiles - 1);
    quiet();
    reset_all(1'b0);
    hops = '{Tiles - 1, Tiles - 1, Tiles - 1, Tiles - 1};
    limit = '{flits / 2, flits / 2, flits, flits};
    gen_percent = '{100, 100, 100, 100};
    start = cycle;
    wait_issued(WatchdogCycles / 4);
    drain(DrainCycles);
    $display("  %0d cycles from first issue to empty ring", cycle - start);
    if (delivered[ClassReq] != Tiles * flits || delivered[ClassRsp] != Tiles * flits ||
        delivered[ClassInv] != Tiles * flits) begin
      report("not every flit was delivered");
    end
    finish_test("full_ring");
  endtask

  // Pass-through keeps a stop one credit short while the stop injects
  task automatic test_starvation(int unsigned cycles);
    int unsigned victim;
    int unsigned waited;
    int unsigned longest;
    int unsigned sent;
    int unsigned short_cycles;
    victim = 1;
    $display("test starvation: tiles %0d to 0 stream requests through tile %0d to tile 3",
             Tiles - 2, victim);
    quiet();
    reset_all(1'b0);
    gen_tiles = '0;
    gen_tiles[Tiles-2] = 1'b1;
    gen_tiles[Tiles-1] = 1'b1;
    gen_tiles[0] = 1'b1;
    gen_tiles[2] = 1'b1;
    target_tile = 3;
    gen_percent = '{100, 0, 0, 0};

    // Fill the downstream buffer with pass-through, so the stop holds one credit at most. Every
    // home ejects on arrival, so tile 2 injects too and passes the stream on at half rate.
    repeat (100) @(negedge clk);
    short_cycles = 0;
    repeat (100) begin
      @(negedge clk);
      short_cycles += int'(mon_count[victim][ClassReq] <= 1);
    end
    $display("  tile %0d held at most one credit in %0d of 100 cycles", victim, short_cycles);
    if (short_cycles < 100) begin
      report("pass-through traffic does not keep the downstream buffer within one slot of full");
    end
    gen_tiles[victim] = 1'b1;

    // Time every local request of the stop in the middle
    waited = 0;
    longest = 0;
    sent = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (imiss_valid[victim]) begin
        waited++;
        if (imiss_ready[victim]) begin
          longest = (waited > longest) ? waited : longest;
          sent++;
          waited = 0;
        end
      end
    end
    longest = (waited > longest) ? waited : longest;
    $display("  tile %0d sent %0d requests, the longest waited %0d cycles", victim, sent, longest);
    if (sent == 0 || longest > StarveBound) begin
      report($sformatf("a local request of tile %0d waited %0d cycles, over %0d", victim, longest,
                       StarveBound));
    end
    drain(DrainCycles);
    finish_test("starvation");
  endtask

  // A home whose slice takes nothing still ejects every request on arrival
  task automatic test_busy_home(int unsigned cycles);
    int unsigned busy;
    int unsigned beyond;
    busy = 2;
    beyond = 3;
    $display("test busy_home: tile %0d takes no local miss while tile 0 streams to tiles %0d and %0d",
             busy, busy, beyond);
    quiet();
    reset_all(1'b0);
    gen_tiles = '0;
    gen_tiles[0] = 1'b1;
    local_ready_percent = 0;
    watch_tile = beyond;
    hops = '{busy, beyond, 0, 0};
    limit = '{200, 200, 0, 0};
    gen_percent = '{100, 100, 0, 0};
    repeat (cycles) @(negedge clk);
    $display("  tile %0d: %0d requests ejected, longest %0d cycles from tile 0", beyond,
             watch_count[ClassReq], watch_latency_max[ClassReq]);
    if (watch_count[ClassReq] == 0 ||
        watch_latency_max[ClassReq] > 2 * beyond + 2 * Depth) begin
      report($sformatf("requests for tile %0d waited behind the busy home", beyond));
    end
    drain(DrainCycles);
    watch_tile = Tiles;
    finish_test("busy_home");
  endtask

  // Set the token counts that both stand-in L1s of tile 0 report for one home
  task automatic drive_tokens(int unsigned home, int unsigned used_i, int unsigned used_d,
                              logic want_i, logic want_d, logic taken_i, logic taken_d);
    @(negedge clk);
    itokens_used[0][home] = TokenCountWidth'(used_i);
    dtokens_used[0][home] = TokenCountWidth'(used_d);
    itoken_wanted[0][home] = want_i;
    dtoken_wanted[0][home] = want_d;
    itoken_taken[0][home] = taken_i;
    dtoken_taken[0][home] = taken_d;
  endtask

  function automatic void expect_offer(string step, int unsigned home, logic want_i, logic want_d);
    if (iissue_ok[0][home] !== want_i || dissue_ok[0][home] !== want_d) begin
      report($sformatf("%s: home %0d offers L1I %0b and L1D %0b, expected %0b and %0b", step, home,
                       iissue_ok[0][home], dissue_ok[0][home], want_i, want_d));
    end
  endfunction

  // The last token of a home goes to one L1 at a time and alternates when both want it
  task automatic test_last_token();
    int unsigned remote_cap;
    int unsigned local_cap;
    remote_cap = Cfg.mtq_entries / Tiles;
    local_cap = Cfg.mtq_entries - (Tiles - 1) * remote_cap;
    $display("test last_token: %0d tokens a remote home, %0d for the own slice", remote_cap,
             local_cap);
    quiet();
    reset_all(1'b0);
    for (int home = 0; home < 2; home++) begin
      int unsigned cap;
      cap = (home == 0) ? local_cap : remote_cap;

      // Offer every free token to both while two or more are free
      drive_tokens(home, 0, 0, 1'b0, 1'b0, 1'b0, 1'b0);
      @(negedge clk);
      expect_offer("all free", home, 1'b1, cap >= 2);

      // Offer the last token to the turn holder alone, and hand the turn over at its take
      drive_tokens(home, cap - 1, 0, 1'b1, 1'b1, 1'b0, 1'b0);
      @(negedge clk);
      expect_offer("last free, turn with L1I", home, 1'b1, 1'b0);
      drive_tokens(home, cap, 0, 1'b1, 1'b1, 1'b1, 1'b0);
      drive_tokens(home, cap, 0, 1'b1, 1'b1, 1'b0, 1'b0);
      expect_offer("none free", home, 1'b0, 1'b0);
      drive_tokens(home, cap - 1, 0, 1'b1, 1'b1, 1'b0, 1'b0);
      @(negedge clk);
      expect_offer("returned, turn with L1D", home, 1'b0, 1'b1);
      drive_tokens(home, cap - 1, 1, 1'b1, 1'b1, 1'b0, 1'b1);
      drive_tokens(home, cap - 1, 1, 1'b1, 1'b1, 1'b0, 1'b0);
      drive_tokens(home, cap - 1, 0, 1'b1, 1'b1, 1'b0, 1'b0);
      @(negedge clk);
      expect_offer("returned, turn back with L1I", home, 1'b1, 1'b0);

      // Pass the turn to the only L1 that wants the home
      drive_tokens(home, cap - 1, 0, 1'b0, 1'b1, 1'b0, 1'b0);
      @(negedge clk);
      @(negedge clk);
      expect_offer("turn passed to the L1D that wants it", home, 1'b0, 1'b1);
      drive_tokens(home, 0, 0, 1'b0, 1'b0, 1'b0, 1'b0);
    end
    drive_tokens(0, 0, 0, 1'b0, 1'b0, 1'b0, 1'b0);
    finish_test("last_token");
  endtask

  // Ring outputs of a stop that is reset between clock edges
  function automatic void check_outputs_held(int unsigned tile, wren_ring_flits_t flits,
                                             wren_ring_credits_t credits, logic ready);
    if (ring_out[tile] != flits || ring_in_credit[tile] != credits || link_ready[tile] != ready)
    begin
      report($sformatf("tile %0d ring outputs changed before the edge at %0t", tile, $time));
    end
  endfunction

  task automatic reset_between_edges(int unsigned tile, int unsigned offset, int unsigned cycles);
    wren_ring_flits_t flits;
    wren_ring_credits_t credits;
    logic ready;

    // Assert the reset at the offset after a rising edge
    @(posedge clk);
    #(offset - 1);
    flits = ring_out[tile];
    credits = ring_in_credit[tile];
    ready = link_ready[tile];
    allow_loss_at(tile);
    #1 rst_n[tile] = 1'b0;
    $display("  tile %0d in reset %0d after the edge of cycle %0d, link-ready %0b", tile, offset,
             cycle, ready);

    // Check the outputs until just before the next edge
    #1 check_outputs_held(tile, flits, credits, ready);
    #(ClockPeriod - offset - 2) check_outputs_held(tile, flits, credits, ready);

    // Check that the next edge clears them
    @(posedge clk);
    #1;
    if (link_ready[tile] || ring_out[tile].req_valid || ring_out[tile].rsp_valid ||
        ring_out[tile].inv_valid || ring_in_credit[tile] != '0) begin
      report($sformatf("tile %0d ring outputs not low after the first edge in reset", tile));
    end

    repeat (cycles) @(negedge clk);
    rst_n[tile] = 1'b1;
    $display("  tile %0d out of reset at cycle %0d", tile, cycle);

    // Check that link-ready rises at the third edge
    for (int edge_count = 1; edge_count <= LinkUpEdges; edge_count++) begin
      @(posedge clk);
      #1;
      if (link_ready[tile] != (edge_count == LinkUpEdges)) begin
        report($sformatf("tile %0d link-ready is %0b at edge %0d out of reset", tile,
                         link_ready[tile], edge_count));
      end
    end
  endtask

  // Stops reset between edges under full-rate traffic
  task automatic test_reset_between_edges(int unsigned cycles);
    int unsigned victim;
    victim = (Tiles > 2) ? 5 : 1;
    $display("test reset_between_edges: tiles %0d and 0 reset between clock edges under traffic",
             victim);
    quiet();
    reset_all(1'b0);
    gen_percent = '{100, 100, 30, 100};
    bcast_percent = 25;
    slice_answers = 1'b1;
    answer_delay_max = 4;
    local_ready_percent = 60;
    repeat (cycles) @(negedge clk);
    reset_between_edges(victim, 3, 4);
    repeat (cycles) @(negedge clk);
    reset_between_edges(0, 7, 2);
    repeat (cycles) @(negedge clk);
    reset_between_edges(victim, 2, 1);
    repeat (cycles) @(negedge clk);
    drain(DrainCycles);
    finish_test("reset_between_edges");
  endtask

  initial begin
    logic [31:0] seed;
    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    watch_tile = Tiles;
    rst_n = '0;
    prime = '0;
    quiet();
    for (int t = 0; t < Tiles; t++) begin
      link_flip[t] = '0;
      itokens_used[t] = '0;
      itoken_wanted[t] = '0;
      itoken_taken[t] = '0;
      dtokens_used[t] = '0;
      dtoken_wanted[t] = '0;
      dtoken_taken[t] = '0;
      for (int s = 0; s < NumSources; s++) begin
        issued[t][s] = 0;
      end
      miss_seq[t][0] = '0;
      miss_seq[t][1] = '0;
      synth_seq[t] = '0;
      inv_seq[t] = '0;
    end
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("wren_rni_tb: %0d tiles, ring depth %0d, seed %0d", Tiles, Depth, seed);

    test_first_cycle();
    test_full_rate(3000);
    test_throughput();
    test_local_share();
    test_parity(3000);
    test_neighbor_reset(800);
    test_reset_between_edges(600);
    test_latency();
    test_last_token();
    if (Tiles > 2) begin
      test_busy_home(1500);
      test_fairness(1000);
      test_starvation(2000);
    end
    test_full_ring(400);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end
