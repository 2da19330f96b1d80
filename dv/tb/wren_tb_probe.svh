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
