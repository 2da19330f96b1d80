// Staggered power-on

  localparam logic [11:0] PoRegRasStatus = 12'h080;
  localparam int PoRecordInvRetry = 9;
  localparam int PoCounterRetransmit = 16;
  localparam int unsigned PoQueryRepeat = Cfg.sdn_timeout + 4 * NumTiles + 8;
  localparam longint unsigned PoSlotWindow = 2 * longint'(Cfg.sdn_timeout);
  localparam longint unsigned PoSyncWindow = 2 * (longint'(Cfg.sdn_retries) + 2) * longint'(Cfg.sdn_timeout);

  bit po_on = 1'b0;
  longint unsigned po_reset_samples[MaxTiles];
  longint unsigned po_offered_in_reset[MaxTiles];
  bit po_reset_reported[MaxTiles];
  longint unsigned po_query_heard[MaxTiles];
  int unsigned po_query_copies;
  int unsigned po_bcast_repeats;
  bit po_epoch_sent[int];
  int po_cmd_tile;
  wren_fence_req_t po_cmd_op;
  bit po_cmd_epoch_known;
  logic [EpochWidth-1:0] po_cmd_epoch;
  bit po_acked[MaxTiles];

  // Ports of each tile while it is in reset, and the queries and acknowledgements it sees
  for (genvar t = 0; t < NumTiles; t++) begin : g_po_tile
    localparam int unsigned Up = (t + NumTiles - 1) % NumTiles;

    always @(posedge clk_i) begin
      string active;
      wren_ring_flits_t in;
      wren_ring_flits_t out;
      in = tb_top.ring_flits[Up];
      out = tb_top.ring_flits[t];

      // Every ready and valid output low from the second edge of the power-on reset until the tile is out of it
      if (po_on && cycle > 1 && (!rst_no[t] || cycle < tile_up_cycle[t])) begin
        active = "";
        if (tb_top.g_tile[t].ilookup_ready) active = {active, " ilookup_ready_o"};
        if (tb_top.g_tile[t].dlookup_ready != '0) active = {active, " dlookup_ready_o"};
        if (tb_top.g_tile[t].ilookup_rsp_valid) active = {active, " ilookup_rsp_valid_o"};
        if (tb_top.g_tile[t].dlookup_rsp_valid != '0) active = {active, " dlookup_rsp_valid_o"};
        if (tb_top.g_tile[t].fence_ready) active = {active, " fence_ready_o"};
        if (tb_top.g_tile[t].fence_rsp_valid) active = {active, " fence_rsp_valid_o"};
        if (tb_top.g_tile[t].cmd_ready) active = {active, " cmd_ready_o"};
        if (tb_top.g_tile[t].cmd_rsp_valid) active = {active, " cmd_rsp_valid_o"};
        if (tb_top.g_tile[t].cluster_out_valid) active = {active, " cluster_out_valid_o"};
        if (tb_top.g_tile[t].cluster_in_ready) active = {active, " cluster_in_ready_o"};
        if (tb_top.g_tile[t].cluster_in_ack) active = {active, " cluster_in_ack_o"};
        if (tb_top.g_tile[t].axi_aw_valid) active = {active, " axi_aw_valid_o"};
        if (tb_top.g_tile[t].axi_w_valid) active = {active, " axi_w_valid_o"};
        if (tb_top.g_tile[t].axi_ar_valid) active = {active, " axi_ar_valid_o"};
        if (tb_top.g_tile[t].axi_b_ready) active = {active, " axi_b_ready_o"};
        if (tb_top.g_tile[t].axi_r_ready) active = {active, " axi_r_ready_o"};
        if (tb_top.g_tile[t].apb_pready) active = {active, " apb_pready_o"};
        if (tb_top.g_tile[t].irq) active = {active, " irq_o"};
        if (tb_top.link_ready[t]) active = {active, " link_ready_o"};
        if (out.req_valid || out.rsp_valid || out.inv_valid) active = {active, " ring_out_o valid"};
        if (tb_top.ring_credits[t] != '0) active = {active, " ring_in_credit_o"};
        po_reset_samples[t]++;
        if (tb_top.g_tile[t].ilookup_valid || tb_top.g_tile[t].dlookup_valid != '0 || tb_top.g_tile[t].fence_valid ||
            tb_top.g_tile[t].cmd_valid) begin
          po_offered_in_reset[t]++;
        end
        if (active != "" && !po_reset_reported[t]) begin
          po_reset_reported[t] = 1'b1;
          fail($sformatf("tile %0d in reset at cycle %0d (out of reset from cycle %0d, 0 while not released) drives%s, expected every ready and valid output low",
                         t, cycle, tile_up_cycle[t], active), "port active in reset");
        end
      end

      // Epoch queries reaching the tile
      if (po_on && rst_no[t] && in.inv_valid && in.inv.msg == InvQuery && in.inv.bcast) po_query_heard[t] = cycle;

      // Acknowledgements of the early global invalidate leaving the tile
      if (po_on && po_cmd_epoch_known && out.inv_valid && out.inv.msg == InvAck && int'(out.inv.src) == t &&
          out.inv.epoch == po_cmd_epoch) begin
        po_acked[t] = 1'b1;
      end
    end
  end

  // Queries and broadcasts leaving tile 0, and the broadcast of the early global invalidate
  always @(posedge clk_i) begin
    wren_ring_flits_t out;
    out = tb_top.ring_flits[0];
    if (po_on && rst_no[0] && out.inv_valid) begin
      if (out.inv.msg == InvQuery && out.inv.bcast) begin
        po_query_copies++;
        note($sformatf("ring: epoch query copy %0d leaves tile 0", po_query_copies));
      end
      if (out.inv.msg == InvBroadcast) begin
        if (po_epoch_sent.exists(int'(out.inv.epoch))) po_bcast_repeats++;
        po_epoch_sent[int'(out.inv.epoch)] = 1'b1;
        if (!po_cmd_epoch_known && !out.inv.sync && int'(out.inv.origin) == po_cmd_tile &&
            rst_same_op(out.inv.op, po_cmd_op)) begin
          po_cmd_epoch_known = 1'b1;
          po_cmd_epoch = out.inv.epoch;
          note($sformatf("ring: broadcast of the global invalidate of tile %0d with epoch %h leaves tile 0",
                         po_cmd_tile, out.inv.epoch));
        end
      end
    end
  end

  // Number of answers to a lookup of an address accepted in a cycle, and the last of them
  function automatic int po_answers(int tile, int port, logic [63:0] va, longint unsigned accepted,
                                    output lookup_done_t entry);
    int found = 0;
    foreach (done_log[tile][port][i]) begin
      if (done_log[tile][port][i].req.vaddr == va && done_log[tile][port][i].accepted == accepted) begin
        found++;
        entry = done_log[tile][port][i];
      end
    end
    return found;
  endfunction

  function automatic wren_access_e po_access(int port);
    return (port == PortInst) ? AccExec : ((port == PortData0) ? AccLoad : AccStore);
  endfunction

  // Check that each lookup port was first ready with its first lookup offered, and answered it with its page
  function automatic void po_check_first(int tile, wren_tb_space sp, int page[NumPorts], logic [63:0] va[NumPorts]);
    for (int p = 0; p < NumPorts; p++) begin
      lookup_done_t entry;
      int found = po_answers(tile, p, va[p], rst_first_ready[tile][p], entry);
      if (rst_first_ready[tile][p] == 0 || !rst_first_offered[tile][p] || rst_first_vaddr[tile][p] != va[p] ||
          found != 1) begin
        fail($sformatf("tile %0d port %s: first ready cycle %0d, lookup offered %0d at va %h, answered %0d times, expected one answer of the lookup of va %h waiting since reset",
                       tile, port_name(p), rst_first_ready[tile][p], rst_first_offered[tile][p],
                       rst_first_vaddr[tile][p], found, va[p]), "lookup in the first cycle");
      end else if (entry.rsp.fault != FaultNone || longint'(entry.rsp.ppn) != sp.page_ppn[page[p]] ||
                   entry.rsp.size != Size4K) begin
        fail($sformatf("tile %0d port %s: lookup of va %h taken in the first ready cycle %0d answered %s, expected {ok ppn %h size %0d}",
                       tile, port_name(p), va[p], entry.accepted, rsp_text(entry.rsp), sp.page_ppn[page[p]], Size4K),
             "lookup in the first cycle");
      end else begin
        pass_check();
        note($sformatf("tile %0d port %s: lookup taken in its first ready cycle, %0d cycles after the tile left reset, answered %s",
                       tile, port_name(p), entry.accepted - tile_up_cycle[tile], rsp_text(entry.rsp)));
      end
    end
  endfunction

  // Check that the lookup ports of a tile other than 0 opened only after its sync could complete, which
  // needs every tile out of reset, because the request and the broadcast that answers it cross every link
  function automatic void po_check_order(int tile, longint unsigned last_up, int last_tile);
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_first_ready[tile][p] <= last_up) begin
        fail($sformatf("tile %0d port %s ready at cycle %0d, before tile %0d left reset at cycle %0d, expected ready only after its sync, which crosses every link",
                       tile, port_name(p), rst_first_ready[tile][p], last_tile, last_up), "lookup before the sync");
      end else if (rst_bcast_in[tile] == 0 || rst_first_ready[tile][p] <= rst_bcast_in[tile]) begin
        fail($sformatf("tile %0d port %s ready at cycle %0d, first broadcast reached it at cycle %0d (0 for none), expected ready only after a broadcast",
                       tile, port_name(p), rst_first_ready[tile][p], rst_bcast_in[tile]), "lookup before the sync");
      end else begin
        pass_check();
      end
    end
  endfunction

  // Check the early fence or command of a tile: offered in the port's first ready cycle and answered OK
  task automatic po_check_shootdown(int tile, int kind, wren_fence_req_t op);
    string port = (kind == PortFence) ? "fence" : "command";
    int index = rst_find_answer(tile, port, op);
    if (rst_first_ready[tile][kind] == 0 || !rst_first_offered[tile][kind] || rst_first_fence[tile][kind - PortFence] != op) begin
      fail($sformatf("tile %0d %s port: first ready cycle %0d, request offered %0d, expected the %s %s waiting since reset",
                     tile, port, rst_first_ready[tile][kind], rst_first_offered[tile][kind], port, rst_op_text(op)),
           "shootdown in the first cycle");
    end else if (index < 0) begin
      fail($sformatf("tile %0d %s %s taken at cycle %0d has no answer", tile, port, rst_op_text(op),
                     rst_first_ready[tile][kind]), "shootdown in the first cycle");
    end else begin
      expect_status($sformatf("%s offered from reset", port), tile, rst_answers[index].status, StatusOk);
      note($sformatf("tile %0d %s taken %0d cycles after the tile left reset, answered at cycle %0d", tile, port,
                     rst_first_ready[tile][kind] - tile_up_cycle[tile], rst_answers[index].answered));
    end
  endtask

  // Check the records and retransmission counts of every tile after the power-on
  task automatic po_check_records(longint unsigned fence_wait[MaxTiles], longint unsigned sync_wait[MaxTiles]);
    int unsigned query_repeats = (po_query_copies > 0) ? po_query_copies - 1 : 0;
    note($sformatf("tile 0 sent the epoch query %0d times and repeated %0d broadcasts", po_query_copies,
                   po_bcast_repeats));
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] ras;
      logic [31:0] record;
      longint unsigned retransmit;
      longint unsigned count;
      bit in_window = fence_wait[t] < PoSlotWindow && (t == 0 || sync_wait[t] < PoSyncWindow);
      read_reg(t, PoRegRasStatus, ras);
      read_reg(t, 12'(12'h100 + 8 * PoRecordInvRetry), record);
      read_counter(t, PoCounterRetransmit, retransmit);
      count = longint'(record[31:16]);
      note($sformatf("tile %0d: RAS_STATUS %h, INV_RETRY %h, RETRANSMIT %0d, slot wait %0d, sync wait %0d", t, ras,
                     record, retransmit, fence_wait[t], sync_wait[t]));

      // Nothing is lost, faulty or over a limit, so no source records
      if (ras[13:0] != '0) begin
        fail($sformatf("%0d tiles, tile %0d RAS_STATUS %h (INV_RETRY %h, RETRANSMIT %0d) after the staggered power-on with tile 0 sending its query %0d times, expected no record",
                       NumTiles, t, ras, record, retransmit, po_query_copies), "record after power-on");
      end else begin
        pass_check();
      end

      // Each retransmission is one corrected event and one count
      if (record[0] ? (record[2:1] != 2'd0 || count != ((retransmit > 65535) ? 65535 : retransmit)) : retransmit != 0) begin
        fail($sformatf("tile %0d INV_RETRY record %h (valid %0d, severity %0d, count %0d) against RETRANSMIT %0d, expected a corrected record whose count equals the counter",
                       t, record, record[0], record[2:1], count, retransmit), "retransmission record");
      end else begin
        pass_check();
      end

      // A tile whose requests each had their done within the repeat window sent only the repeat on the epoch
      // query, which is not a retransmission
      if (t != 0) begin
        if (!in_window) begin
          fail($sformatf("tile %0d: sync done %0d cycles after its last send (window %0d), fence done %0d cycles after it was taken (window %0d), expected both within their windows, or the record rule cannot be checked",
                         t, sync_wait[t], PoSyncWindow, fence_wait[t], PoSlotWindow), "power-on within the windows");
        end else if (record[0] || retransmit != 0) begin
          fail($sformatf("tile %0d INV_RETRY %h, RETRANSMIT %0d after the staggered power-on, expected none: its sync completed %0d cycles after its last send and its fence %0d cycles after it was taken, within their windows, so it repeated only on the epoch query",
                         t, record, retransmit, sync_wait[t], fence_wait[t]), "repeat on the epoch query recorded");
        end else begin
          pass_check();
        end
      end

      // Report tile 0's repeats of the query and of its broadcasts beside its count
      if (t == 0) begin
        note($sformatf("tile 0: RETRANSMIT %0d after %0d repeats of the epoch query and %0d repeated broadcasts, its slot done within %0d cycles (window %0d)",
                       retransmit, query_repeats, po_bcast_repeats, fence_wait[t], PoSlotWindow));
      end
    end
  endtask

  // Release the tiles one by one, tile 0 first or last, with lookups, a fence and on the first tile a global
  // invalidate waiting at their ports from reset
  task automatic test_power_on(bit tile0_first);
    wren_tb_space sp = new(TbSv39, 16'h331);
    int order[$];
    int unsigned gaps[$];
    int page[MaxTiles][NumPorts];
    logic [63:0] first_va[MaxTiles][NumPorts];
    wren_fence_req_t fence_op[MaxTiles];
    wren_fence_req_t cmd_op;
    longint unsigned fence_wait[MaxTiles];
    longint unsigned sync_wait[MaxTiles];
    longint unsigned last_up = 0;
    int last_tile = 0;
    int first_tile;
    int command_page = 4 * NumTiles;
    int index;
    longint unsigned open_limit;
    longint unsigned waited;
    bit all_open;
    lost_bound_t sync_bound;
    place(sp);
    for (int i = 0; i < 8 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));

    // Order of release, with a gap past the query's repeat time before the third tile and the last
    for (int i = 0; i < NumTiles; i++) begin
      order.push_back(tile0_first ? i : NumTiles - 1 - i);
      if (i == 0) gaps.push_back(0);
      else if (i == NumTiles - 1 || (NumTiles > 2 && i == 2)) gaps.push_back(pick(PoQueryRepeat + 200, PoQueryRepeat + 500));
      else gaps.push_back(pick(1, 40));
    end
    first_tile = order[0];
    begin
      string plan = "";
      foreach (order[i]) plan = {plan, $sformatf(" tile %0d after %0d,", order[i], gaps[i])};
      note($sformatf("power-on: tiles leave reset in turn, each a number of cycles after the one before:%s the query repeats after %0d",
                     plan, PoQueryRepeat));
    end

    // Queue a lookup at every port, a fence on every tile and a global invalidate on the first tile, all waiting from reset
    po_on = 1'b1;
    log_done = 1'b1;
    rst_watch_on = 1'b1;
    cmd_op = make_fence(FenceSfenceVma, 1'b1, sp.page_va[command_page], 1'b0, '0, '0);
    po_cmd_tile = first_tile;
    po_cmd_op = cmd_op;
    for (int t = 0; t < NumTiles; t++) begin
      rst_first_clear(t);
      rst_first_on[t] = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        page[t][p] = NumPorts * t + p;
        first_va[t][p] = sp.page_va[page[t][p]] + 64'h8 * (p + 1);
        lookup(t, p, make_req(first_va[t][p], po_access(p), PrivS, sp.ctx()));
        lookup(t, p, make_req(sp.addr_in(command_page), po_access(p), PrivS, sp.ctx()));
        for (int n = 0; n < 4; n++) begin
          lookup(t, p, make_req(sp.addr_in(pick(4 * NumTiles + 1, 8 * NumTiles - 1)), po_access(p), PrivS, sp.ctx()));
        end
      end
      fence_op[t] = make_fence(FenceSfenceVma, 1'b1, sp.page_va[NumPorts * NumTiles + t], 1'b1, sp.asid, '0);
      fence_q[t].push_back(fence_op[t]);
    end
    cmd_q[first_tile].push_back(cmd_op);
    reset_staggered(order, gaps);
    foreach (order[i]) begin
      if (tile_up_cycle[order[i]] > last_up) begin
        last_up = tile_up_cycle[order[i]];
        last_tile = order[i];
      end
    end

    // Wait for every lookup port: the query ends within its retries, then each sync within its bound for one loss
    sync_bound = lost_bound(longint'(Cfg.sdn_timeout), longint'(Cfg.sdn_retries), NumTiles, InvRequest, 1'b1);
    open_limit = (longint'(Cfg.sdn_retries) + 1) * longint'(Cfg.sdn_timeout) + sync_bound.complete_within;
    waited = 0;
    all_open = 1'b0;
    while (!all_open && waited < open_limit) begin
      step(16);
      waited += 16;
      all_open = 1'b1;
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) all_open &= rst_first_ready[t][p] != 0;
      end
    end
    expect_reached(all_open, "every lookup port ready after the last tile left reset", 32'(open_limit));
    for (int t = 0; t < NumTiles; t++) begin
      note($sformatf("tile %0d: out of reset at cycle %0d, lookup ports ready at cycles %0d %0d %0d, fence port at %0d, first broadcast in at %0d, last query heard at %0d",
                     t, tile_up_cycle[t], rst_first_ready[t][PortInst], rst_first_ready[t][PortData0],
                     rst_first_ready[t][PortData1], rst_first_ready[t][PortFence], rst_bcast_in[t], po_query_heard[t]));
    end
    if (recovery_flush_cycle >= tile_up_cycle[0]) begin
      note($sformatf("recovery flush with epoch %h left tile 0 at cycle %0d", recovery_flush_epoch, recovery_flush_cycle));
    end
    wait_idle("the lookups and shootdowns offered from reset");

    // Ports in reset, and lookups offered to them
    note("ports of every tile while it was in reset");
    for (int t = 0; t < NumTiles; t++) begin
      if (po_reset_samples[t] == 0 || po_offered_in_reset[t] == 0) begin
        fail($sformatf("tile %0d checked in reset for %0d cycles with a request offered in %0d, expected both above zero",
                       t, po_reset_samples[t], po_offered_in_reset[t]), "ports checked in reset");
      end else begin
        if (!po_reset_reported[t]) pass_check();
        note($sformatf("tile %0d: %0d cycles in reset checked, a request offered in %0d of them", t,
                       po_reset_samples[t], po_offered_in_reset[t]));
      end
    end

    // The query repeats while it waits at a tile in reset behind tile 0's downstream neighbour
    expect_reached(po_query_copies >= 1, "an epoch query leaving tile 0 after power-on", 32'(last_up));
    if (tile0_first && NumTiles > 2) begin
      expect_reached(po_query_copies >= 2, "a repeat of the epoch query while a tile was in reset", 32'(last_up));
    end

    // First lookups, the order of the ports' opening, and the early fences and global invalidate
    for (int t = 0; t < NumTiles; t++) begin
      int tile_page[NumPorts];
      logic [63:0] tile_va[NumPorts];
      for (int p = 0; p < NumPorts; p++) begin
        tile_page[p] = page[t][p];
        tile_va[p] = first_va[t][p];
      end
      po_check_first(t, sp, tile_page, tile_va);
      if (t != 0) po_check_order(t, last_up, last_tile);
      po_check_shootdown(t, PortFence, fence_op[t]);
    end
    po_check_shootdown(first_tile, PortCommand, cmd_op);

    // The global invalidate reached every tile: each one but tile 0, which takes it inside, acknowledged its broadcast
    if (!po_cmd_epoch_known) begin
      fail($sformatf("no broadcast of the global invalidate of tile %0d left tile 0", first_tile), "global invalidate");
    end else begin
      for (int t = 1; t < NumTiles; t++) begin
        if (!po_acked[t]) begin
          fail($sformatf("tile %0d sent no acknowledgement of the global invalidate's broadcast with epoch %h", t,
                         po_cmd_epoch), "global invalidate");
        end else begin
          pass_check();
        end
      end
    end
    if (cl_out_count[first_tile] == 0) begin
      fail($sformatf("tile %0d never sent its global invalidate out of its cluster port", first_tile), "global invalidate");
    end else begin
      pass_check();
    end

    // Waits of each tile's requests against the windows after which a slot repeats on a sign of loss
    for (int t = 0; t < NumTiles; t++) begin
      longint unsigned last_send = (po_query_heard[t] > tile_up_cycle[t]) ? po_query_heard[t] : tile_up_cycle[t];
      longint unsigned opened = rst_first_ready[t][PortInst];
      for (int p = 1; p < NumPorts; p++) if (rst_first_ready[t][p] < opened) opened = rst_first_ready[t][p];
      sync_wait[t] = (opened > last_send) ? opened - last_send : 0;
      index = rst_find_answer(t, "fence", fence_op[t]);
      fence_wait[t] = (index >= 0 && rst_first_ready[t][PortFence] != 0) ?
                      rst_answers[index].answered - rst_first_ready[t][PortFence] : 64'hffff_ffff;
      if (t == first_tile) begin
        index = rst_find_answer(t, "command", cmd_op);
        if (index < 0 || rst_first_ready[t][PortCommand] == 0) begin
          fence_wait[t] = 64'hffff_ffff;
        end else if (rst_answers[index].answered - rst_first_ready[t][PortCommand] > fence_wait[t]) begin
          fence_wait[t] = rst_answers[index].answered - rst_first_ready[t][PortCommand];
        end
      end
    end
    po_check_records(fence_wait, sync_wait);
    for (int t = 0; t < NumTiles; t++) rst_first_on[t] = 1'b0;

    // Traffic once every tile is up: the command's page and the first pages from every port, and a fence from every tile
    note("lookups and fences on every tile after the power-on");
    clear_logs();
    for (int t = 0; t < NumTiles; t++) begin
      fence_q[t].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[page[t][0]], 1'b1, sp.asid, '0));
    end
    touch_all_ports(sp, command_page, PrivS);
    for (int i = 0; i < NumPorts * NumTiles; i++) touch_all_ports(sp, i, PrivS);
    wait_idle("traffic after the power-on");
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = 0; p < NumPorts; p++) begin
        foreach (done_log[t][p][i]) begin
          if ((done_log[t][p][i].req.vaddr >> 12) != (sp.page_va[command_page] >> 12)) continue;
          if (done_log[t][p][i].rsp.fault != FaultNone || longint'(done_log[t][p][i].rsp.ppn) != sp.page_ppn[command_page]) begin
            fail($sformatf("tile %0d port %s: lookup of the global invalidate's page va %h answered %s, expected {ok ppn %h}",
                           t, port_name(p), done_log[t][p][i].req.vaddr, rsp_text(done_log[t][p][i].rsp),
                           sp.page_ppn[command_page]), "page of the global invalidate");
          end else begin
            pass_check();
          end
        end
      end
    end
    log_done = 1'b0;
    clear_logs();
    po_on = 1'b0;
  endtask
