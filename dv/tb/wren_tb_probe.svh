// Slice probes of the walk rate measurement

  bit probe_on;
  longint unsigned probe_cycles[MaxTiles];
  longint unsigned probe_walker_busy[MaxTiles];
  longint unsigned probe_idle_with_work[MaxTiles];
  longint unsigned probe_mtq_full[MaxTiles];
  longint unsigned probe_head_blocked[MaxTiles];

  // Sample every tile's walkers, MTQ and request stop
  for (genvar t = 0; t < NumTiles; t++) begin : g_probe
    localparam int unsigned Depth = Cfg.ring_depth;
    int unsigned busy_walkers;
    int unsigned queued_walks;
    bit other_behind;

    always @(posedge clk_i) begin
      busy_walkers = int'(tb_top.g_tile[t].u_tile.u_ptw.busy_count_o);
      queued_walks = $countones(tb_top.g_tile[t].u_tile.u_mtq.queued) +
          int'(tb_top.g_tile[t].u_tile.u_mtq.walk_valid_q);

      // Look behind the head of the request buffer for a flit that only passes through
      other_behind = 1'b0;
      for (int k = 1; k < int'(tb_top.g_tile[t].u_tile.u_rni.u_req_stop.u_buffer.count_q); k++) begin
        int slot = (int'(tb_top.g_tile[t].u_tile.u_rni.u_req_stop.u_buffer.read_pointer_q) + k) % Depth;
        if (tb_top.g_tile[t].u_tile.u_rni.u_req_stop.u_buffer.storage_q[slot].forward) other_behind = 1'b1;
      end

      if (probe_on) begin
        probe_cycles[t]++;
        probe_walker_busy[t] += longint'(busy_walkers);
        if (queued_walks > 0 && busy_walkers < Cfg.walkers) probe_idle_with_work[t]++;
        if (tb_top.g_tile[t].u_tile.u_mtq.free_q == '0) probe_mtq_full[t]++;
        if (tb_top.g_tile[t].u_tile.u_rni.u_req_stop.eject_valid_o &&
            !tb_top.g_tile[t].u_tile.u_rni.u_req_stop.eject_ready_i && other_behind) begin
          probe_head_blocked[t]++;
        end
      end
    end
  end

  // Start the slice probes
  function automatic void probe_start();
    for (int t = 0; t < NumTiles; t++) begin
      probe_cycles[t] = 0;
      probe_walker_busy[t] = 0;
      probe_idle_with_work[t] = 0;
      probe_mtq_full[t] = 0;
      probe_head_blocked[t] = 0;
    end
    probe_on = 1'b1;
  endfunction

  // Stop the slice probes and print one line per slice
  function automatic void probe_report();
    probe_on = 1'b0;
    note($sformatf("slice probes over %0d cycles, %0d walkers a slice", probe_cycles[0], Cfg.walkers));
    for (int t = 0; t < NumTiles; t++) begin
      real cycles = (probe_cycles[t] == 0) ? 1.0 : real'(probe_cycles[t]);
      note($sformatf(
           "slice %0d: walkers busy %.1f%%, walker free with a walk waiting %0d, MTQ full %0d, request head blocking other tiles %0d",
           t, 100.0 * real'(probe_walker_busy[t]) / (cycles * real'(Cfg.walkers)), probe_idle_with_work[t],
           probe_mtq_full[t], probe_head_blocked[t]));
    end
  endfunction

  // Miss path probes of the walk rate measurement
  localparam int unsigned ProbeMisses = Cfg.l1d_miss_entries;
  localparam int unsigned ProbeKinds = 2;
  localparam int unsigned ProbeHit = 0;
  localparam int unsigned ProbeWalk = 1;

  longint unsigned probe_in_use[MaxTiles];
  longint unsigned probe_waiting[MaxTiles];
  longint unsigned probe_waiting_home[MaxTiles][MaxTiles];
  longint unsigned probe_tokens_home[MaxTiles][MaxTiles];
  longint unsigned probe_offered[MaxTiles][MaxTiles];
  longint unsigned probe_sent[MaxTiles][MaxTiles];
  longint unsigned probe_trip_sum[MaxTiles][ProbeKinds];
  longint unsigned probe_trip_count[MaxTiles][ProbeKinds];
  bit probe_walked[MaxTiles][2][1 << MissIndexWidth];

  // Sample every tile's data miss entries and the source of every slice response
  for (genvar t = 0; t < NumTiles; t++) begin : g_miss_probe
    int unsigned state_prev[ProbeMisses];
    bit token_prev[ProbeMisses];
    longint unsigned token_start[ProbeMisses];

    always @(posedge clk_i) begin
      if (tb_top.g_tile[t].u_tile.u_l2s.u_rsp.rsp_valid_o && tb_top.g_tile[t].u_tile.u_l2s.u_rsp.rsp_ready_i) begin
        probe_walked[tb_top.g_tile[t].u_tile.u_l2s.u_rsp.rsp_o.requester.tile]
            [tb_top.g_tile[t].u_tile.u_l2s.u_rsp.rsp_o.requester.port]
            [tb_top.g_tile[t].u_tile.u_l2s.u_rsp.rsp_o.requester.entry] =
            tb_top.g_tile[t].u_tile.u_l2s.u_rsp.sel_answer;
      end
    end

    always @(posedge clk_i) begin
      for (int i = 0; i < ProbeMisses; i++) begin
        automatic int unsigned state = int'(tb_top.g_tile[t].u_tile.u_l1d.u_l1.u_miss.state_q[i]);
        automatic bit token = tb_top.g_tile[t].u_tile.u_l1d.u_l1.u_miss.token_q[i];
        automatic int unsigned home = int'(tb_top.g_tile[t].u_tile.u_l1d.u_l1.u_miss.home_q[i]);
        automatic bit leads = (state >= 1) && (state <= 3);
        automatic bit led = (state_prev[i] >= 1) && (state_prev[i] <= 3);
        if (probe_on) begin
          if (state != 0) probe_in_use[t]++;
          if (state == 1 && !token) begin
            probe_waiting[t]++;
            probe_waiting_home[t][home]++;
          end
          if (token) probe_tokens_home[t][home]++;
          if (leads && !led) probe_offered[t][home]++;
          if (token && !token_prev[i]) probe_sent[t][home]++;
          if (!token && token_prev[i] && token_start[i] != 0) begin
            automatic int unsigned kind = probe_walked[t][PortD][i] ? ProbeWalk : ProbeHit;
            probe_trip_sum[t][kind] += cycle - token_start[i];
            probe_trip_count[t][kind]++;
          end
        end
        if (token && !token_prev[i]) token_start[i] = probe_on ? cycle : 0;
        state_prev[i] = state;
        token_prev[i] = token;
      end
    end
  end

  // Start the miss path probes
  function automatic void miss_probe_start();
    for (int t = 0; t < NumTiles; t++) begin
      probe_in_use[t] = 0;
      probe_waiting[t] = 0;
      for (int k = 0; k < ProbeKinds; k++) begin
        probe_trip_sum[t][k] = 0;
        probe_trip_count[t][k] = 0;
      end
      for (int h = 0; h < NumTiles; h++) begin
        probe_waiting_home[t][h] = 0;
        probe_tokens_home[t][h] = 0;
        probe_offered[t][h] = 0;
        probe_sent[t][h] = 0;
      end
    end
  endfunction

  function automatic string probe_mean(longint unsigned sum, longint unsigned count);
    return (count == 0) ? "-" : $sformatf("%.1f", real'(sum) / real'(count));
  endfunction

  // Print the miss path probes, one line a tile and one a home slice
  function automatic void miss_probe_report(longint unsigned window);
    real cycles = (window == 0) ? 1.0 : real'(window);
    note($sformatf("data miss probes over %0d cycles, %0d data miss entries a tile, token caps %0d remote and %0d local",
                   window, ProbeMisses, Cfg.mtq_entries / NumTiles,
                   Cfg.mtq_entries - (NumTiles - 1) * (Cfg.mtq_entries / NumTiles)));
    for (int t = 0; t < NumTiles; t++) begin
      string homes = "";
      string tokens = "";
      for (int h = 0; h < NumTiles; h++) begin
        homes = {homes, $sformatf(" %.2f", real'(probe_waiting_home[t][h]) / cycles)};
        tokens = {tokens, $sformatf(" %.2f", real'(probe_tokens_home[t][h]) / cycles)};
      end
      note($sformatf("tile %0d: entries in use %.2f, waiting for a token %.2f, by home%s", t,
                     real'(probe_in_use[t]) / cycles, real'(probe_waiting[t]) / cycles, homes));
      note($sformatf("tile %0d: tokens held by home%s", t, tokens));
      note($sformatf("tile %0d: token round trip %s cycles for an L2 hit (%0d), %s for a walk (%0d)", t,
                     probe_mean(probe_trip_sum[t][ProbeHit], probe_trip_count[t][ProbeHit]),
                     probe_trip_count[t][ProbeHit],
                     probe_mean(probe_trip_sum[t][ProbeWalk], probe_trip_count[t][ProbeWalk]),
                     probe_trip_count[t][ProbeWalk]));
    end
    for (int h = 0; h < NumTiles; h++) begin
      longint unsigned offered = 0;
      longint unsigned sent = 0;
      for (int t = 0; t < NumTiles; t++) begin
        offered += probe_offered[t][h];
        sent += probe_sent[t][h];
      end
      note($sformatf("home %0d: %.3f misses offered and %.3f sent a cycle", h, real'(offered) / cycles,
                     real'(sent) / cycles));
    end
  endfunction
