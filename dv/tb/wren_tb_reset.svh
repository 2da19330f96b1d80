// Resets of one tile in mid-traffic

  // Shootdown answers

  // One fence, command or inbound invalidate as its tile answered it, with the epoch of the one broadcast of
  // it that may still leave tile 0 after the answer (one that had already started)
  typedef struct {
    int tile;
    string port;
    wren_fence_req_t op;
    bit checked;
    longint unsigned answered;
    wren_status_e status;
    bit late;
    bit again;
    bit started;
    logic [EpochWidth-1:0] epoch;
  } rst_answer_t;

  // One broadcast leaving tile 0
  typedef struct {
    longint unsigned cycle;
    int origin;
    wren_inv_op_t op;
    logic [EpochWidth-1:0] epoch;
  } rst_bcast_t;

  // One broadcast copy leaving tile 0, operands or not
  typedef struct {
    longint unsigned cycle;
    logic [EpochWidth-1:0] epoch;
    bit sync;
    bit full;
    int origin;
  } rst_copy_t;

  bit rst_watch_on = 1'b0;
  bit rst_late_check_all = 1'b1;
  bit rst_copy_log_on = 1'b0;
  rst_copy_t rst_copy_log[$];
  rst_answer_t rst_answers[$];
  rst_bcast_t rst_bcasts[$];
  int unsigned rst_late_broadcasts;
  int unsigned rst_second_broadcasts;

  // Broadcasts leaving tile 0, and the acknowledgements leaving each tile
  bit rst_bcast_any;
  logic [EpochWidth-1:0] rst_bcast_epoch;
  wren_sdn_timing_t rst_bcast_timing;
  bit rst_ack_any[MaxTiles];
  logic [EpochWidth-1:0] rst_ack_epoch[MaxTiles];

  function automatic string rst_op_text(wren_fence_req_t op);
    return $sformatf("{kind %0d addr %h asid %h}", op.kind, op.addr, op.asid);
  endfunction

  // Whether a broadcast carries the operands of a request
  function automatic bit rst_same_op(wren_inv_op_t op, wren_fence_req_t req);
    if (op.full || op.kind != req.kind || op.use_addr != req.use_addr || op.use_id != req.use_id) return 1'b0;
    if (req.use_addr && op.vpn != req.addr[49:12]) return 1'b0;
    if (req.use_id && req.kind != FenceHfenceGvma && op.asid != req.asid) return 1'b0;
    if (req.kind != FenceSfenceVma && op.vmid != req.vmid) return 1'b0;
    return 1'b1;
  endfunction

  // Requests whose broadcasts after their answer fail the test when not every answer is checked
  int rst_late_tiles[$];
  wren_fence_req_t rst_late_ops[$];

  function automatic bit rst_late_checked(int tile, string port, wren_fence_req_t op);
    if (port != "fence") return 1'b0;
    foreach (rst_late_ops[i]) if (rst_late_tiles[i] == tile && rst_late_ops[i] == op) return 1'b1;
    return 1'b0;
  endfunction

  // Log an answer with the epoch of the latest broadcast of its request so far
  function automatic void rst_answer(int tile, string port, wren_fence_req_t op, wren_status_e status);
    rst_answer_t entry;
    entry.tile = tile;
    entry.port = port;
    entry.op = op;
    entry.checked = rst_late_check_all || rst_late_checked(tile, port, op);
    entry.answered = cycle;
    entry.status = status;
    entry.late = 1'b0;
    entry.again = 1'b0;
    entry.started = 1'b0;
    entry.epoch = '0;
    foreach (rst_bcasts[i]) begin
      if (rst_bcasts[i].origin == tile && rst_same_op(rst_bcasts[i].op, op)) begin
        entry.started = 1'b1;
        entry.epoch = rst_bcasts[i].epoch;
      end
    end
    rst_answers.push_back(entry);
  endfunction

  // Log the answers at the fence, command and cluster ports of each tile
  for (genvar t = 0; t < NumTiles; t++) begin : g_rst_answer
    wren_fence_req_t fence_taken;
    wren_fence_req_t cmd_taken;
    wren_fence_req_t inbound_taken;

    always @(posedge clk_i) begin
      if (rst_watch_on && rst_no[t]) begin
        if (tb_top.g_tile[t].fence_valid && tb_top.g_tile[t].fence_ready) fence_taken = tb_top.g_tile[t].fence_req;
        if (tb_top.g_tile[t].cmd_valid && tb_top.g_tile[t].cmd_ready) cmd_taken = tb_top.g_tile[t].cmd_req;
        if (tb_top.g_tile[t].cluster_in_valid && tb_top.g_tile[t].cluster_in_ready) begin
          inbound_taken = tb_top.g_tile[t].cluster_in;
        end
        if (tb_top.g_tile[t].fence_rsp_valid && tb_top.g_tile[t].fence_rsp_ready) begin
          rst_answer(t, "fence", fence_taken, tb_top.g_tile[t].fence_rsp.status);
        end
        if (tb_top.g_tile[t].cmd_rsp_valid && tb_top.g_tile[t].cmd_rsp_ready) begin
          rst_answer(t, "command", cmd_taken, tb_top.g_tile[t].cmd_rsp.status);
        end
        if (tb_top.g_tile[t].cluster_in_ack) begin
          rst_answer(t, "inbound", inbound_taken, tb_top.g_tile[t].cluster_in_ack_failed ? StatusFailed : StatusOk);
        end
      end
    end
  end

  // Fail every broadcast of a checked request that leaves tile 0 after the request was answered. A copy
  // of a broadcast that had started before the answer, or of the first one after it, fails once as a
  // broadcast after its answer, and a broadcast with another epoch fails as a second broadcast.
  // Broadcasts of other answered requests are only counted.
  always @(posedge clk_i) begin
    wren_ring_flits_t out;
    rst_bcast_t seen;
    out = tb_top.ring_flits[0];
    for (int t = 0; t < NumTiles; t++) begin
      wren_ring_flits_t flits;
      flits = tb_top.ring_flits[t];
      if (flits.inv_valid && flits.inv.msg == InvAck && int'(flits.inv.src) == t) begin
        rst_ack_any[t] = 1'b1;
        rst_ack_epoch[t] = flits.inv.epoch;
      end
    end
    if (out.inv_valid && out.inv.msg == InvBroadcast) begin
      rst_bcast_any = 1'b1;
      rst_bcast_epoch = out.inv.epoch;
      rst_bcast_timing = out.inv.timing;
      if (rst_copy_log_on) begin
        rst_copy_t copy;
        copy.cycle = cycle;
        copy.epoch = out.inv.epoch;
        copy.sync = out.inv.sync;
        copy.full = out.inv.op.full;
        copy.origin = int'(out.inv.origin);
        rst_copy_log.push_back(copy);
      end
      if (rst_watch_on && !out.inv.sync) begin
        seen.cycle = cycle;
        seen.origin = int'(out.inv.origin);
        seen.op = out.inv.op;
        seen.epoch = out.inv.epoch;
        rst_bcasts.push_back(seen);
        foreach (rst_answers[i]) begin
          if (int'(out.inv.origin) != rst_answers[i].tile || !rst_same_op(out.inv.op, rst_answers[i].op) ||
              cycle <= rst_answers[i].answered) begin
            continue;
          end
          if (!rst_answers[i].started) begin
            rst_answers[i].started = 1'b1;
            rst_answers[i].epoch = out.inv.epoch;
          end
          if (out.inv.epoch == rst_answers[i].epoch && !rst_answers[i].late) begin
            rst_answers[i].late = 1'b1;
            rst_late_broadcasts++;
            if (rst_answers[i].checked) begin
              fail($sformatf("broadcast after its answer: tile %0d %s %s answered %s at cycle %0d, its broadcast with epoch %h leaves tile 0 at cycle %0d, expected none",
                             rst_answers[i].tile, rst_answers[i].port, rst_op_text(rst_answers[i].op),
                             status_name(rst_answers[i].status), rst_answers[i].answered, out.inv.epoch, cycle),
                   "broadcast after its answer");
            end
          end else if (out.inv.epoch != rst_answers[i].epoch && !rst_answers[i].again) begin
            rst_answers[i].again = 1'b1;
            rst_second_broadcasts++;
            if (rst_answers[i].checked) begin
              fail($sformatf("second broadcast after its answer: tile %0d %s %s answered %s at cycle %0d, broadcast again with epoch %h (after epoch %h) leaving tile 0 at cycle %0d, expected none",
                             rst_answers[i].tile, rst_answers[i].port, rst_op_text(rst_answers[i].op),
                             status_name(rst_answers[i].status), rst_answers[i].answered, out.inv.epoch,
                             rst_answers[i].epoch, cycle), "second broadcast after its answer");
            end
          end
        end
      end
    end
  end

  // The lost acknowledgement and its repeat on the link into tile 0
  int rst_lost_src = -1;
  longint unsigned rst_ack_repeat;

  always @(posedge clk_i) begin
    wren_ring_flits_t in;
    in = tb_top.ring_flits[NumTiles - 1];
    if (inv_drop_cycle != 0 && inv_drop_msg == InvAck && in.inv_valid && in.inv.msg == InvAck &&
        in.inv.epoch == inv_drop_epoch) begin
      if (cycle == inv_drop_cycle) begin
        rst_lost_src = int'(in.inv.src);
        rst_ack_repeat = 0;
      end else if (rst_lost_src == int'(in.inv.src) && rst_ack_repeat == 0 && cycle > inv_drop_cycle) begin
        rst_ack_repeat = cycle;
      end
    end
  end

  // Answer of one request, or -1 while it has none
  function automatic int rst_find_answer(int tile, string port, wren_fence_req_t op);
    foreach (rst_answers[i]) begin
      if (rst_answers[i].tile == tile && rst_answers[i].port == port && rst_answers[i].op == op) return i;
    end
    return -1;
  endfunction

  task automatic rst_wait_answer(int tile, string port, wren_fence_req_t op, longint unsigned limit, output int index);
    longint unsigned start = cycle;
    index = rst_find_answer(tile, port, op);
    while (index < 0 && cycle - start < limit) begin
      step(16);
      index = rst_find_answer(tile, port, op);
    end
    if (index < 0) begin
      fail($sformatf("tile %0d %s %s not answered within %0d cycles", tile, port, rst_op_text(op), limit),
           "shootdown hang");
    end else begin
      note($sformatf("tile %0d %s %s answered with %s status at cycle %0d", tile, port, rst_op_text(op),
                     status_name(rst_answers[index].status), rst_answers[index].answered));
    end
  endtask

  // Whether a tile owes no acknowledgement for a broadcast that has left tile 0
  function automatic bit rst_acked(int tile);
    wren_ring_flits_t out = tb_top.ring_flits[0];
    if (out.inv_valid && out.inv.msg == InvBroadcast) return 1'b0;
    return !rst_bcast_any || (rst_ack_any[tile] && rst_ack_epoch[tile] == rst_bcast_epoch);
  endfunction

  // Ports of each tile since its last reset

  // Port indices beside the lookup ports
  localparam int PortFence = 3;
  localparam int PortCommand = 4;

  bit rst_first_on[MaxTiles];
  bit rst_ports_up[MaxTiles];
  longint unsigned rst_first_ready[MaxTiles][5];
  bit rst_first_offered[MaxTiles][5];
  logic [63:0] rst_first_vaddr[MaxTiles][3];
  wren_fence_req_t rst_first_fence[MaxTiles][2];
  longint unsigned rst_apb_setup[MaxTiles];
  longint unsigned rst_apb_ready[MaxTiles];
  longint unsigned rst_bcast_in[MaxTiles];

  function automatic void rst_first_clear(int tile);
    for (int k = 0; k < 5; k++) begin
      rst_first_ready[tile][k] = 0;
      rst_first_offered[tile][k] = 1'b0;
    end
    rst_apb_setup[tile] = 0;
    rst_apb_ready[tile] = 0;
    rst_bcast_in[tile] = 0;
  endfunction

  // Note the first cycle each port is ready after a reset, what it was offered then, and the first
  // broadcast to reach it
  for (genvar t = 0; t < NumTiles; t++) begin : g_rst_first
    localparam int unsigned Up = (t + NumTiles - 1) % NumTiles;

    always @(posedge clk_i) begin
      logic [4:0] ready;
      logic [4:0] valid;
      wren_ring_flits_t in;
      ready = {tb_top.g_tile[t].cmd_ready, tb_top.g_tile[t].fence_ready, tb_top.g_tile[t].dlookup_ready,
               tb_top.g_tile[t].ilookup_ready};
      valid = {tb_top.g_tile[t].cmd_valid, tb_top.g_tile[t].fence_valid, tb_top.g_tile[t].dlookup_valid,
               tb_top.g_tile[t].ilookup_valid};
      in = tb_top.ring_flits[Up];
      if (!rst_no[t]) rst_ports_up[t] = 1'b0;
      else if (ready[PortData0]) rst_ports_up[t] = 1'b1;
      if (rst_first_on[t] && rst_no[t] && cycle >= tile_up_cycle[t]) begin
        for (int k = 0; k < 5; k++) begin
          if (rst_first_ready[t][k] == 0 && ready[k]) begin
            rst_first_ready[t][k] = cycle;
            rst_first_offered[t][k] = valid[k];
          end
        end
        if (rst_first_ready[t][PortInst] == cycle) rst_first_vaddr[t][PortInst] = tb_top.g_tile[t].ilookup_req.vaddr;
        if (rst_first_ready[t][PortData0] == cycle) begin
          rst_first_vaddr[t][PortData0] = tb_top.g_tile[t].dlookup_req[0].vaddr;
        end
        if (rst_first_ready[t][PortData1] == cycle) begin
          rst_first_vaddr[t][PortData1] = tb_top.g_tile[t].dlookup_req[1].vaddr;
        end
        if (rst_first_ready[t][PortFence] == cycle) rst_first_fence[t][0] = tb_top.g_tile[t].fence_req;
        if (rst_first_ready[t][PortCommand] == cycle) rst_first_fence[t][1] = tb_top.g_tile[t].cmd_req;
        if (rst_apb_setup[t] == 0 && tb_top.g_tile[t].apb_psel && !tb_top.g_tile[t].apb_penable) rst_apb_setup[t] = cycle;
        if (rst_apb_setup[t] != 0 && rst_apb_ready[t] == 0 && tb_top.g_tile[t].apb_psel &&
            tb_top.g_tile[t].apb_penable && tb_top.g_tile[t].apb_pready) begin
          rst_apb_ready[t] = cycle;
        end
        if (rst_bcast_in[t] == 0 && in.inv_valid && in.inv.msg == InvBroadcast) rst_bcast_in[t] = cycle;
      end
    end
  end

  // Stale responses to miss entries reused at once after a reset

  int rst_stale_tile = -1;
  bit rst_stale_after;
  bit rst_pre_any;
  logic [EpochWidth-1:0] rst_pre_newest;
  bit rst_post_epoch[int];
  bit rst_post_open[int];
  int unsigned rst_pre_requests;
  int unsigned rst_post_requests;
  int unsigned rst_stale_seen;
  int unsigned rst_stale_hits;
  int unsigned rst_epoch_errors;

  function automatic int rst_entry_key(wren_requester_t requester);
    return (int'(requester.port) << 8) | (int'(requester.entry) << 4) | int'(requester.gen);
  endfunction

  // Follow the victim's requests leaving it and the responses reaching it
  always @(posedge clk_i) begin
    if (rst_stale_tile >= 0) begin
      wren_ring_flits_t out;
      wren_ring_flits_t in;
      int up;
      int key;
      up = (rst_stale_tile + NumTiles - 1) % NumTiles;
      out = tb_top.ring_flits[rst_stale_tile];
      in = tb_top.ring_flits[up];
      if (out.req_valid && int'(out.req.req.requester.tile) == rst_stale_tile && rst_no[rst_stale_tile]) begin
        key = rst_entry_key(out.req.req.requester);
        if (!rst_stale_after) begin
          rst_pre_requests++;
          if (!rst_pre_any || epoch_newer(out.req.req.epoch, rst_pre_newest)) rst_pre_newest = out.req.req.epoch;
          rst_pre_any = 1'b1;
        end else begin
          rst_post_requests++;
          rst_post_epoch[int'(out.req.req.epoch)] = 1'b1;
          rst_post_open[key] = 1'b1;
          if (rst_pre_any && !epoch_newer(out.req.req.epoch, rst_pre_newest)) begin
            rst_epoch_errors++;
            fail($sformatf("tile %0d request for entry %h after its reset carries epoch %h, not newer than epoch %h of its requests before the reset",
                           rst_stale_tile, key, out.req.req.epoch, rst_pre_newest), "epoch after a reset");
          end
        end
      end
      if (rst_stale_after && in.rsp_valid && int'(in.rsp.dst) == rst_stale_tile &&
          int'(in.rsp.rsp.requester.tile) == rst_stale_tile && rst_no[rst_stale_tile]) begin
        key = rst_entry_key(in.rsp.rsp.requester);
        if (rst_post_epoch.exists(int'(in.rsp.rsp.issue_epoch))) begin
          rst_post_open[key] = 1'b0;
        end else begin
          rst_stale_seen++;
          if (rst_post_open.exists(key) && rst_post_open[key]) begin
            rst_stale_hits++;
            if (rst_stale_hits <= 8) begin
              note($sformatf("stale response for entry %h (port %0d entry %0d generation %0d) issue epoch %h ppn %h reaches tile %0d while that entry's miss after the reset is open",
                             key, in.rsp.rsp.requester.port, in.rsp.rsp.requester.entry, in.rsp.rsp.requester.gen,
                             in.rsp.rsp.issue_epoch, in.rsp.rsp.xlate.ppn, rst_stale_tile));
            end
          end
        end
      end
    end
  end

  // Background load

  bit rst_load_on;
  bit rst_feed[MaxTiles];
  bit rst_fence_from[MaxTiles];
  bit rst_inbound_to[MaxTiles];
  int unsigned rst_fence_period;
  int unsigned rst_fence_next;

  // Fence one page of the load, a different page every time, so that each broadcast names one request
  function automatic wren_fence_req_t rst_load_fence(wren_tb_space load);
    wren_fence_req_t op = make_fence(FenceSfenceVma, 1'b1, load.page_va[rst_fence_next % load.page_va.size()], 1'b1,
                                     load.asid, '0);
    rst_fence_next++;
    return op;
  endfunction

  function automatic wren_tb_space rst_load_space(logic [AsidWidth-1:0] asid);
    wren_tb_space load = new(TbSv39, asid);
    place(load);
    for (int i = 0; i < 1024 * NumTiles; i++) begin
      void'(load.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    end
    return load;
  endfunction

  // Keep the chosen ports missing on pages of the load, and fence from the chosen tiles now and then
  task automatic rst_feed_load(wren_tb_space load);
    longint unsigned next = cycle + pick(rst_fence_period / 2, rst_fence_period * 3 / 2);
    while (rst_load_on) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (!rst_feed[t]) continue;
        for (int p = 0; p < NumPorts; p++) begin
          while (lookup_q[t][p].size() < 2) begin
            wren_access_e access = (p == PortInst) ? AccExec : data_access(30);
            lookup(t, p, make_req(load.addr_in($urandom % load.page_va.size()), access, PrivS, load.ctx()), pick(0, 24));
          end
        end
      end
      if (cycle >= next) begin
        int tile = $urandom % NumTiles;
        if (rst_fence_from[tile] && fence_q[tile].size() == 0 && !fence_busy[tile]) begin
          fence_q[tile].push_back(rst_load_fence(load));
        end else if (rst_inbound_to[tile] && cluster_in_q[tile].size() == 0 && !cl_in_busy[tile]) begin
          cluster_in_q[tile].push_back(rst_load_fence(load));
        end
        next = cycle + pick(rst_fence_period / 2, rst_fence_period * 3 / 2);
      end
      step(4);
    end
  endtask

  task automatic rst_start_load(wren_tb_space load, int unsigned fence_period);
    rst_fence_period = fence_period;
    rst_load_on = 1'b1;
    fork
      rst_feed_load(load);
    join_none
  endtask

  // Stop the load and let every queued lookup and shootdown finish
  task automatic rst_stop_load(string what);
    rst_load_on = 1'b0;
    step(8);
    wait_idle(what);
  endtask

  function automatic void rst_load_everywhere();
    for (int t = 0; t < NumTiles; t++) begin
      rst_feed[t] = 1'b1;
      rst_fence_from[t] = 1'b1;
      rst_inbound_to[t] = 1'b0;
    end
  endfunction

  // Records and registers

  localparam logic [11:0] RegWalkCtrl = 12'h048;
  localparam int RecordSdnFatal = 10;

  // Fail every tile that holds a shootdown fatal record
  task automatic rst_expect_no_sdn_record(string when);
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] status;
      logic [31:0] info;
      read_reg(t, RegSdnFatalStatus, status);
      read_reg(t, RegSdnFatalInfo, info);
      if (status[0]) begin
        fail($sformatf("tile %0d SDN_FATAL record %h, information %h %s, expected none", t, status, info, when),
             "shootdown fatal record");
      end else begin
        pass_check();
      end
    end
  endtask

  task automatic rst_set_sdn_ctrl(int tile, int unsigned retries, int unsigned timeout);
    write_reg(tile, RegSdnCtrl, (32'(retries) << 16) | 32'(timeout));
    expect_reg(tile, RegSdnCtrl, (32'(retries) << 16) | 32'(timeout), 1'b0, "SDN_CTRL");
  endtask

  // Wait until a broadcast leaving tile 0 carries a timing, and fail when none does within a limit
  task automatic rst_wait_timing(int unsigned retries, int unsigned timeout, int unsigned limit);
    int unsigned waited = 0;
    while (!(rst_bcast_any && int'(rst_bcast_timing.timeout) == timeout && int'(rst_bcast_timing.retries) == retries) &&
           waited < limit) begin
      step(1);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf("no broadcast left tile 0 carrying timeout %0d and %0d retries within %0d cycles of the SDN_CTRL write, the last carried timeout %0d and %0d retries",
                     timeout, retries, limit, rst_bcast_timing.timeout, rst_bcast_timing.retries),
           "timing carried by the broadcasts");
    end else begin
      pass_check();
      note($sformatf("a broadcast carries timeout %0d and %0d retries %0d cycles after the SDN_CTRL write", timeout,
                     retries, waited));
    end
  endtask

  // Shootdowns across a reset held past the give-up time

  localparam int unsigned GiveUpTimeout = 256;
  localparam int unsigned GiveUpRetries = 3;

  // Move the pages of a space and fence each one from a tile of its own, then from the command port
  task automatic rst_fences_after(wren_tb_space sp, int command_tile, string what);
    ptb.who = "store";
    foreach (sp.page_va[i]) begin
      mem.store(sp.leaf_of(i), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
    end
    foreach (sp.page_va[i]) begin
      fence_q[i % NumTiles].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[i], 1'b1, sp.asid, '0));
    end
    cmd_q[command_tile].push_back(make_fence(FenceSfenceVma, 1'b1, sp.page_va[0], 1'b0, '0, '0));
    rst_wait_shootdowns($sformatf("fences %s", what));
    foreach (sp.page_va[i]) touch_all_ports(sp, i, PrivS);
  endtask

  function automatic bit rst_shootdowns_idle();
    for (int t = 0; t < NumTiles; t++) begin
      if (fence_q[t].size() > 0 || cmd_q[t].size() > 0 || fence_busy[t] || cmd_busy[t]) return 1'b0;
      if (cluster_in_q[t].size() > 0 || cl_in_busy[t]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until no shootdown is queued or in progress on any tile, while the load runs
  task automatic rst_wait_shootdowns(string what);
    longint unsigned start = cycle;
    while (!rst_shootdowns_idle() && cycle - start < StallLimit) step(4);
    if (!rst_shootdowns_idle()) begin
      fail($sformatf("%s still in progress after %0d cycles", what, StallLimit), "shootdown hang");
      report_pending();
    end
  endtask

  // Wait until one tile's ports hold nothing queued or outstanding, while the load runs elsewhere
  task automatic rst_wait_tile(int tile, string what);
    longint unsigned start = cycle;
    bit busy = 1'b1;
    while (busy && cycle - start < StallLimit) begin
      busy = fence_q[tile].size() > 0 || cmd_q[tile].size() > 0 || fence_busy[tile] || cmd_busy[tile];
      for (int p = 0; p < NumPorts; p++) busy |= lookup_q[tile][p].size() > 0 || outstanding[tile][p] > 0;
      if (busy) step(4);
    end
    if (busy) begin
      fail($sformatf("%s still in progress after %0d cycles", what, StallLimit), "tile hang");
      report_pending();
    end
  endtask

  // Reset a tile from the current falling edge
  task automatic rst_reset_now(int tile, int unsigned cycles);
    rst_no[tile] = 1'b0;
    tile_in_reset[tile] = 1'b1;
    note($sformatf("tile %0d reset for %0d cycles", tile, cycles));
    step(cycles);
    @(negedge clk_i);
    rst_no[tile] = 1'b1;
    tile_in_reset[tile] = 1'b0;
    tile_up_cycle[tile] = cycle + 2;
  endtask

  task automatic test_row45_reset_giveup();
    wren_tb_space load = rst_load_space(16'h2e1);
    wren_tb_space sp = new(TbSv39, 16'h2e2);
    wren_tb_space held = new(TbSv39, 16'h2e3);
    int victim = 1;
    int origins[$];
    wren_fence_req_t fences[$];
    int answers[$];
    longint unsigned window = 2 * (longint'(GiveUpRetries) + 2) * GiveUpTimeout;
    longint unsigned give_up = (longint'(GiveUpRetries) + 1) * window + longint'(Cfg.sdn_hold_limit) +
                               34 * longint'(NumTiles) + 72;
    longint unsigned hold = give_up + give_up / 2 + 4 * GiveUpTimeout;
    longint unsigned reset_start;
    longint unsigned reset_end;
    place(sp);
    place(held);
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    for (int i = 0; i < 2; i++) void'(held.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    origins.push_back(0);
    if (NumTiles > 2) origins.push_back(NumTiles - 1);
    wait_drain();

    // Shorten the shootdown timing, and fence once so that a broadcast carries it to every tile
    note($sformatf("SDN_CTRL set to timeout %0d and %0d retries on every tile: a slot gives up after %0d cycles",
                   GiveUpTimeout, GiveUpRetries, give_up));
    for (int t = 0; t < NumTiles; t++) rst_set_sdn_ctrl(t, GiveUpRetries, GiveUpTimeout);
    fence_q[0].push_back(make_fence(FenceSfenceVma, 1'b1, load.page_va[0], 1'b1, load.asid, '0));
    rst_wait_timing(GiveUpRetries, GiveUpTimeout, 20000);
    rst_late_check_all = 1'b0;
    rst_late_tiles.delete();
    rst_late_ops.delete();
    rst_watch_on = 1'b1;

    // Load every port, fence from the tiles that originate nothing here, and send inbound invalidates to the rest
    rst_load_everywhere();
    foreach (origins[i]) begin
      rst_fence_from[origins[i]] = 1'b0;
      rst_inbound_to[origins[i]] = 1'b1;
    end
    note("misses on every port, fences from other tiles and inbound invalidates");
    rst_start_load(load, 600);
    step(1500);

    // Hold the victim in reset past the give-up time, and fence from every origin while it is held. The
    // fences name pages of their own, so that no later fence repeats their operands.
    note($sformatf("tile %0d held in reset for %0d cycles, fences from tiles %p wait for it", victim, hold, origins));
    allow_failed_status = 1'b1;
    for (int t = 0; t < NumTiles; t++) cl_in_expect[t] = InStatusAny;
    reset_start = cycle;
    rst_copy_log.delete();
    rst_copy_log_on = 1'b1;
    fork
      reset_tile(victim, 32'(hold));
    join_none
    step(pick(4, 40));
    foreach (origins[i]) begin
      wren_fence_req_t op = make_fence(FenceSfenceVma, 1'b1, held.page_va[i], 1'b1, held.asid, '0);
      fences.push_back(op);
      rst_late_tiles.push_back(origins[i]);
      rst_late_ops.push_back(op);
      fence_q[origins[i]].push_front(op);
    end

    // Each fence ends at its give-up with the failed status and a fatal record at its origin, which names
    // tile 0 at an origin other than tile 0. Tile 0's record can first have taken a failed broadcast.
    foreach (origins[i]) begin
      int index;
      rst_wait_answer(origins[i], "fence", fences[i], hold, index);
      answers.push_back(index);
      if (index >= 0) begin
        if (rst_answers[index].status != StatusFailed || !tile_in_reset[victim]) begin
          fail($sformatf("tile %0d fence %s answered %s at cycle %0d, tile %0d in reset from cycle %0d to %0d, expected the failed status within the give-up time of %0d cycles",
                         origins[i], rst_op_text(fences[i]), status_name(rst_answers[index].status),
                         rst_answers[index].answered, victim, reset_start, reset_start + hold, give_up),
               "fence failed at its give-up");
        end else begin
          pass_check();
        end
        expect_sdn_record(origins[i], (origins[i] == 0) ? -1 : 0);
      end
    end
    while (tile_in_reset[victim]) step(1);
    reset_end = cycle;
    note($sformatf("tile %0d left reset after %0d cycles", victim, reset_end - reset_start));

    // Let the shootdowns that waited for the victim end, and show the first copies that left tile 0 once the
    // link to the victim was back
    step(32'(4 * window));
    rst_copy_log_on = 1'b0;
    foreach (rst_copy_log[i]) begin
      if (i >= 4) break;
      note($sformatf("broadcast copy leaving tile 0 %0d cycles after tile %0d left reset: epoch %h, sync %0d, full %0d, origin %0d",
                     rst_copy_log[i].cycle - reset_end, victim, rst_copy_log[i].epoch, rst_copy_log[i].sync,
                     rst_copy_log[i].full, rst_copy_log[i].origin));
    end

    // Stop fencing and watch for late broadcasts
    for (int t = 0; t < NumTiles; t++) begin
      rst_fence_from[t] = 1'b0;
      rst_inbound_to[t] = 1'b0;
    end
    rst_wait_shootdowns("the fences queued across the reset");
    step(32'(2 * window));
    foreach (answers[i]) begin
      if (answers[i] >= 0 && !rst_answers[answers[i]].late && !rst_answers[answers[i]].again) begin
        pass_check();
        note($sformatf("no broadcast of tile %0d fence %s after its answer, watched for %0d cycles", origins[i],
                       rst_op_text(fences[i]), cycle - rst_answers[answers[i]].answered));
      end
    end
    note($sformatf("%0d broadcasts of other answered requests left tile 0 after their answers, %0d second broadcasts",
                   rst_late_broadcasts, rst_second_broadcasts));

    // Fences and misses again, with no failed status and no new record anywhere
    note($sformatf("tile %0d back: records cleared, fences from every tile under load, none may fail", victim));
    clear_records();
    allow_failed_status = 1'b0;
    for (int t = 0; t < NumTiles; t++) cl_in_expect[t] = InStatusOk;
    rst_load_everywhere();
    rst_fences_after(sp, victim, "after the tile returned");
    rst_stop_load("the load after the tile returned");
    rst_expect_no_sdn_record("after the tile returned");
    for (int t = 0; t < NumTiles; t++) rst_set_sdn_ctrl(t, Cfg.sdn_retries, Cfg.sdn_timeout);
    rst_late_check_all = 1'b1;
  endtask

  // A fence from a tile reset alone after SDN_CTRL was raised everywhere, with a lost acknowledgement

  localparam int unsigned RaisedTimeout = 65535;

  task automatic test_row46_carried_timing();
    wren_tb_space load = rst_load_space(16'h2f1);
    wren_tb_space sp = new(TbSv39, 16'h2f2);
    int victim = (NumTiles > 2) ? 3 : 1;
    wren_fence_req_t op;
    int index;
    longint unsigned sent;
    longint unsigned waited;
    longint unsigned limit = 2 * longint'(RaisedTimeout) + 20000;
    place(sp);
    for (int i = 0; i < 8; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    watchdog_limit = 600000;
    wait_drain();

    // Raise the timeout everywhere, and let a broadcast carry it
    note($sformatf("SDN_CTRL.TIMEOUT raised to %0d on every tile", RaisedTimeout));
    for (int t = 0; t < NumTiles; t++) rst_set_sdn_ctrl(t, Cfg.sdn_retries, RaisedTimeout);
    rst_late_check_all = 1'b0;
    rst_late_tiles.delete();
    rst_late_ops.delete();
    rst_watch_on = 1'b1;
    rst_load_everywhere();
    rst_fence_from[victim] = 1'b0;
    note("misses on every port and fences from the other tiles");
    rst_start_load(load, 800);
    rst_wait_timing(Cfg.sdn_retries, RaisedTimeout, 20000);
    step(1500);

    // Reset the victim once it owes no acknowledgement, so that no broadcast waits a raised timeout for it
    waited = 0;
    @(negedge clk_i);
    while (!rst_acked(victim) && waited < 4 * RaisedTimeout) begin
      @(negedge clk_i);
      waited++;
    end
    expect_reached(rst_acked(victim), $sformatf("a cycle in which tile %0d owes no acknowledgement", victim),
                   4 * RaisedTimeout);
    rst_reset_now(victim, pick(2, 8));

    // Wait for the sync, which opens the lookup ports
    waited = 0;
    while (!rst_ports_up[victim] && waited < 4 * RaisedTimeout) begin
      step(1);
      waited++;
    end
    expect_reached(rst_ports_up[victim], $sformatf("tile %0d lookup ports ready after its reset", victim),
                   4 * RaisedTimeout);
    begin
      logic [31:0] value;
      read_reg(victim, RegSdnCtrl, value);
      note($sformatf("tile %0d ready %0d cycles after it left reset, its SDN_CTRL %h", victim,
                     cycle - tile_up_cycle[victim], value));
    end

    // Fence from the victim with the first acknowledgement of its broadcast lost on the link into tile 0
    ptb.who = "store";
    mem.store(sp.leaf_of(0), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
    op = make_fence(FenceSfenceVma, 1'b1, sp.page_va[0], 1'b1, sp.asid, '0);
    inv_drop_msg = InvAck;
    inv_drop_origin = victim;
    inv_drop_vpn = VpnWidth'(sp.page_va[0] >> 12);
    inv_drop_link = 0;
    inv_drop_cycle = 0;
    inv_drop_ack_known = 1'b0;
    inv_drop_armed = 1'b1;
    allow_failed_status = 1'b1;
    sent = cycle;
    note($sformatf("fence %s from tile %0d with one acknowledgement lost", rst_op_text(op), victim));
    fence_q[victim].push_front(op);
    rst_wait_answer(victim, "fence", op, limit, index);
    inv_drop_armed = 1'b0;
    inv_drop_link = -1;
    expect_reached(inv_drop_cycle != 0, "the loss of an acknowledgement", 32'(limit));
    if (inv_drop_cycle != 0) begin
      note($sformatf("acknowledgement with epoch %h lost on the link into tile %0d at cycle %0d", inv_drop_epoch,
                     inv_drop_tile, inv_drop_cycle));
    end

    // The fence completes with no failed status
    if (index >= 0) begin
      expect_status("fence with a lost acknowledgement after a lone reset", victim, rst_answers[index].status,
                    StatusOk);
      note($sformatf("fence answered %0d cycles after it was queued", rst_answers[index].answered - sent));
    end
    allow_failed_status = 1'b0;

    // Show the repeat of the lost acknowledgement and the victim's record
    if (inv_drop_cycle != 0) begin
      while (rst_ack_repeat == 0 && cycle < inv_drop_cycle + limit) step(16);
      if (rst_ack_repeat != 0) begin
        note($sformatf("the lost acknowledgement of tile %0d crossed the link into tile 0 again %0d cycles after the loss",
                       rst_lost_src, rst_ack_repeat - inv_drop_cycle));
      end
    end
    begin
      logic [31:0] status;
      logic [31:0] info;
      read_reg(victim, RegSdnFatalStatus, status);
      read_reg(victim, RegSdnFatalInfo, info);
      note($sformatf("tile %0d SDN_FATAL record %h, information %h after its fence", victim, status, info));
    end

    rst_stop_load("the load after the lost acknowledgement");
    for (int t = 0; t < NumTiles; t++) rst_set_sdn_ctrl(t, Cfg.sdn_retries, Cfg.sdn_timeout);
    rst_late_check_all = 1'b1;
  endtask

  // Pages of a space homed away from a tile, one home after another
  function automatic void rst_remote_pages(wren_tb_space sp, int tile, ref int pages[$]);
    int by_home[MaxTiles][$];
    int left = 1;
    pages.delete();
    foreach (sp.page_va[i]) begin
      int home = home_of(sp.page_va[i], '0);
      if (home != tile) by_home[home].push_back(i);
    end
    while (left > 0) begin
      left = 0;
      for (int h = 0; h < NumTiles; h++) begin
        if (by_home[h].size() > 0) begin
          pages.push_back(by_home[h].pop_front());
          left++;
        end
      end
    end
  endfunction

  task automatic test_reset_stale_responses();
    wren_tb_space load = rst_load_space(16'h301);
    wren_tb_space sp = new(TbSv39, 16'h302);
    int victim = NumTiles - 1;
    int pages[$];
    int next = 0;
    int unsigned per_port = 6;
    longint unsigned waited;

    int unsigned cap = Cfg.mtq_entries / NumTiles;
    int unsigned inst_misses = 0;
    int unsigned data_misses = 0;
    int unsigned on_home[MaxTiles];
    int unsigned room = 0;
    place(sp);
    for (int i = 0; i < 32 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));
    rst_remote_pages(sp, victim, pages);

    // Count the requests the victim can hold inside other slices at once. On each home these are its misses
    // there that get a miss entry, up to its tokens for that home, so the order of the pages decides the count.
    for (int h = 0; h < NumTiles; h++) on_home[h] = 0;
    for (int n = 0; n < per_port; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        int home = home_of(sp.page_va[pages[n * NumPorts + p]], '0);
        if (p == PortInst) begin
          if (inst_misses < Cfg.l1i_miss_entries) on_home[home]++;
          inst_misses++;
        end else begin
          if (data_misses < Cfg.l1d_miss_entries) on_home[home]++;
          data_misses++;
        end
      end
    end
    for (int h = 0; h < NumTiles; h++) room += (on_home[h] < cap) ? on_home[h] : cap;
    watchdog_limit = 600000;
    log_done = 1'b1;
    wait_drain();

    // Slow memory, so that the victim's walks are still running when it is reset
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 700;
      rd_lat_max[t] = 1000;
    end
    rst_load_everywhere();
    rst_feed[victim] = 1'b0;
    rst_fence_from[victim] = 1'b0;
    note("misses on the other tiles' ports and fences from them, memory answering in 700 to 1000 cycles");
    rst_start_load(load, 1000);
    step(500);

    // Fill every miss entry of the victim with misses to remote homes
    note($sformatf("tile %0d misses %0d pages homed on other tiles from every port", victim, per_port * NumPorts));
    rst_stale_after = 1'b0;
    rst_pre_any = 1'b0;
    rst_pre_requests = 0;
    rst_post_requests = 0;
    rst_stale_seen = 0;
    rst_stale_hits = 0;
    rst_epoch_errors = 0;
    rst_stale_tile = victim;
    for (int n = 0; n < per_port; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        wren_access_e access = (p == PortInst) ? AccExec : AccLoad;
        lookup(victim, p, make_req(sp.addr_in(pages[next]), access, PrivS, sp.ctx()));
        next++;
      end
    end
    waited = 0;
    while (rst_pre_requests < room && waited < 5000) begin
      step(1);
      waited++;
    end
    expect_reached(rst_pre_requests >= room, $sformatf("%0d requests from tile %0d on the ring", room, victim), 5000);
    step(pick(100, 400));

    // Reset the victim while its walks run, and reuse its miss entries at once on other pages. Memory stays
    // slow, so that the new walks, which start behind the old ones, are still open when the old answers come.
    note($sformatf("tile %0d reset with %0d requests sent, newest epoch %h", victim, rst_pre_requests, rst_pre_newest));
    for (int p = 0; p < NumPorts; p++) lookup_q[victim][p].delete();
    reset_tile(victim, pick(2, 6));
    rst_stale_after = 1'b1;
    for (int n = 0; n < per_port; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        wren_access_e access = (p == PortInst) ? AccExec : AccLoad;
        lookup(victim, p, make_req(sp.addr_in(pages[next]), access, PrivS, sp.ctx()));
        next++;
      end
    end
    note($sformatf("tile %0d misses %0d other pages on the same homes as soon as its ports are ready", victim,
                   per_port * NumPorts));
    for (int p = 0; p < NumPorts; p++) begin
      while (lookup_q[victim][p].size() > 0 || outstanding[victim][p] > 0) step(16);
    end
    note($sformatf("tile %0d: %0d requests after the reset, %0d stale responses arrived, %0d while their entry's new miss was open",
                   victim, rst_post_requests, rst_stale_seen, rst_stale_hits));
    expect_reached(rst_stale_hits > 0, "a stale response reaching a reused miss entry", 32'(ResponseBound));

    // Every later lookup of the victim translates too, with fast memory again
    note("every page again from the victim and the other tiles");
    for (int t = 0; t < NumTiles; t++) begin
      rd_lat_min[t] = 20;
      rd_lat_max[t] = 120;
    end
    rst_stop_load("the load after the reset");
    rst_stale_tile = -1;
    for (int i = 0; i < next; i++) begin
      lookup(victim, PortData0, make_req(sp.addr_in(pages[i]), AccLoad, PrivS, sp.ctx()));
      lookup((victim + 1) % NumTiles, PortData1, make_req(sp.addr_in(pages[i]), AccLoad, PrivS, sp.ctx()));
    end
    wait_idle("lookups after the stale responses");
    log_done = 1'b0;
    clear_logs();
  endtask

  // A lookup, a fence, a command and a register access in the first cycle each port takes after a reset

  // Wait until lookups of a page have been answered a number of times since the logs were cleared.
  // A miss that its home drops over the cap after the reset is answered only after the miss timeout.
  task automatic rst_wait_page(logic [63:0] va, int unsigned count);
    longint unsigned start = cycle;
    int unsigned limit = 32'(Cfg.miss_timeout) + 20000;
    int unsigned seen = 0;
    while (cycle - start < limit) begin
      seen = 0;
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          foreach (done_log[t][p][i]) if ((done_log[t][p][i].req.vaddr >> 12) == (va >> 12)) seen++;
        end
      end
      if (seen >= count) break;
      step(16);
    end
    expect_reached(seen >= count, $sformatf("%0d answers to lookups of page %h", count, va), limit);
  endtask

  task automatic test_reset_first_accesses();
    wren_tb_space load = rst_load_space(16'h311);
    wren_tb_space sp = new(TbSv39, 16'h312);
    place(sp);
    for (int i = 0; i < 16 * NumTiles; i++) void'(sp.add_next(data_ppn(Size4K), Size4K, PteR | PteW | PteX | PteA | PteD, 2'd0));

    // Each reset can leave misses that recover only at their miss timeout of 65,535 cycles
    watchdog_limit = 150000 * NumTiles;
    log_done = 1'b1;
    wait_drain();
    rst_watch_on = 1'b1;
    rst_load_everywhere();
    note("misses on every port and fences from every tile");
    rst_start_load(load, 700);
    step(1000);

    for (int tile = NumTiles - 1; tile >= 0; tile--) begin
      wren_fence_req_t fence_op;
      wren_fence_req_t cmd_op;
      logic [31:0] walk_ctrl = 32'(Cfg.walk_restart_limit);
      apb_result_t result;
      int index;
      int unsigned length = pick(2, 8);
      int fence_page = 8 * tile;
      int cmd_page = 8 * tile + 1;
      longint unsigned taken = fence_issue_cycle[tile];
      longint unsigned waited = 0;

      // Change a register that the reset must restore
      write_reg(tile, RegWalkCtrl, walk_ctrl + 1);
      expect_reg(tile, RegWalkCtrl, walk_ctrl + 1, 1'b0, "WALK_CTRL before the reset");

      // Cache the pages that the first fence and command will move, the command's on every tile
      lookup(tile, PortData0, make_req(sp.addr_in(fence_page), AccLoad, PrivS, sp.ctx()));
      for (int t = 0; t < NumTiles; t++) lookup(t, PortData1, make_req(sp.addr_in(cmd_page), AccLoad, PrivS, sp.ctx()));
      rst_wait_page(sp.page_va[fence_page], 1);
      rst_wait_page(sp.page_va[cmd_page], NumTiles);

      // Reset with a fence of the tile taken and not yet answered
      rst_fence_from[tile] = 1'b0;
      fence_q[tile].push_back(rst_load_fence(load));
      while (fence_issue_cycle[tile] == taken && waited < 20000) begin
        step(1);
        waited++;
      end
      expect_reached(fence_issue_cycle[tile] != taken, $sformatf("a fence taken on tile %0d", tile), 20000);
      step(pick(1, 24));

      // Reset the tile in mid-traffic, move both pages, and queue one request at every port while it is held
      note($sformatf("tile %0d reset for %0d cycles in mid-traffic with a fence in progress, a request waits at every port",
                     tile, length));
      @(negedge clk_i);
      rst_feed[tile] = 1'b0;
      rst_no[tile] = 1'b0;
      tile_in_reset[tile] = 1'b1;
      rst_first_clear(tile);
      rst_first_on[tile] = 1'b1;
      for (int p = 0; p < NumPorts; p++) lookup_q[tile][p].delete();
      fence_q[tile].delete();
      cmd_q[tile].delete();
      step(length);
      ptb.who = "store";
      mem.store(sp.leaf_of(fence_page), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
      mem.store(sp.leaf_of(cmd_page), make_pte(data_ppn(Size4K), PteV | PteR | PteW | PteX | PteA | PteD, 2'd0));
      for (int p = 0; p < NumPorts; p++) begin
        int page = 8 * tile + 2 + p;
        lookup(tile, p, make_req(sp.addr_in(page), (p == PortInst) ? AccExec : ((p == PortData0) ? AccLoad : AccStore),
                                 PrivS, sp.ctx()));
      end
      fence_op = make_fence(FenceSfenceVma, 1'b1, sp.page_va[fence_page], 1'b1, sp.asid, '0);
      cmd_op = make_fence(FenceSfenceVma, 1'b1, sp.page_va[cmd_page], 1'b0, '0, '0);
      fence_q[tile].push_back(fence_op);
      cmd_q[tile].push_back(cmd_op);
      @(negedge clk_i);
      rst_no[tile] = 1'b1;
      tile_in_reset[tile] = 1'b0;
      tile_up_cycle[tile] = cycle + 2;

      // Start a register read whose setup phase is the first cycle out of reset
      @(posedge clk_i);
      @(negedge clk_i);
      apb_q[tile].push_back('{write: 1'b0, addr: RegWalkCtrl, wdata: '0});
      while (apb_results[tile].size() == 0) step(1);
      result = apb_results[tile].pop_front();
      step(2);
      if (rst_apb_setup[tile] != tile_up_cycle[tile] || rst_apb_ready[tile] != rst_apb_setup[tile] + 1) begin
        fail($sformatf("tile %0d register read with its setup phase at cycle %0d (tile out of reset at %0d) answered at cycle %0d, expected the first access-phase cycle %0d",
                       tile, rst_apb_setup[tile], tile_up_cycle[tile], rst_apb_ready[tile], tile_up_cycle[tile] + 1),
             "register access in the first cycle");
      end else if (result.rdata !== walk_ctrl || result.slverr) begin
        fail($sformatf("tile %0d WALK_CTRL read in the first cycle out of reset returns %h error %0d, expected the reset value %h",
                       tile, result.rdata, result.slverr, walk_ctrl), "register access in the first cycle");
      end else begin
        pass_check();
        note($sformatf("tile %0d: register read with its setup phase in cycle %0d answered without a wait state",
                       tile, rst_apb_setup[tile]));
      end

      // Wait for every port's first request to be answered
      rst_wait_tile(tile, $sformatf("the first requests after tile %0d reset", tile));
      rst_first_on[tile] = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        int found = 0;
        foreach (done_log[tile][p][i]) begin
          if (done_log[tile][p][i].accepted == rst_first_ready[tile][p] &&
              done_log[tile][p][i].req.vaddr == rst_first_vaddr[tile][p]) begin
            found++;
          end
        end
        if (rst_first_ready[tile][p] == 0 || !rst_first_offered[tile][p] || found != 1) begin
          fail($sformatf("tile %0d port %s: first ready cycle %0d, a lookup offered %0d, answered %0d times, expected one answer of the lookup offered then",
                         tile, port_name(p), rst_first_ready[tile][p], rst_first_offered[tile][p], found),
               "lookup in the first cycle");
        end else begin
          pass_check();
          note($sformatf("tile %0d port %s: lookup taken in the first ready cycle, %0d cycles after the tile left reset",
                         tile, port_name(p), rst_first_ready[tile][p] - tile_up_cycle[tile]));
        end

        // Lookups open only once the tile has taken a broadcast, or after tile 0's recovery flush
        if (tile != 0 && rst_first_ready[tile][p] <= rst_bcast_in[tile]) begin
          fail($sformatf("tile %0d port %s ready at cycle %0d, before any broadcast reached it after its reset (first at cycle %0d)",
                         tile, port_name(p), rst_first_ready[tile][p], rst_bcast_in[tile]), "lookup before the sync");
        end else if (tile == 0 && rst_first_ready[tile][p] <= recovery_flush_cycle) begin
          fail($sformatf("tile 0 port %s ready at cycle %0d, before the recovery flush left it (cycle %0d)",
                         port_name(p), rst_first_ready[tile][p], recovery_flush_cycle), "lookup before the sync");
        end else begin
          pass_check();
        end
      end
      for (int k = PortFence; k <= PortCommand; k++) begin
        string port = (k == PortFence) ? "fence" : "command";
        if (rst_first_ready[tile][k] == 0 || !rst_first_offered[tile][k]) begin
          fail($sformatf("tile %0d %s port: first ready cycle %0d, a request offered %0d", tile, port,
                         rst_first_ready[tile][k], rst_first_offered[tile][k]), "shootdown in the first cycle");
        end else begin
          index = rst_find_answer(tile, port, rst_first_fence[tile][k - PortFence]);
          if (index < 0) begin
            fail($sformatf("tile %0d %s %s taken in the first ready cycle %0d has no answer", tile, port,
                           rst_op_text(rst_first_fence[tile][k - PortFence]), rst_first_ready[tile][k]),
                 "shootdown in the first cycle");
          end else begin
            expect_status($sformatf("%s taken in the first ready cycle", port), tile, rst_answers[index].status,
                          StatusOk);
            note($sformatf("tile %0d %s taken %0d cycles after the tile left reset, answered at cycle %0d", tile, port,
                           rst_first_ready[tile][k] - tile_up_cycle[tile], rst_answers[index].answered));
          end
        end
      end

      // The moved pages translate to their new frames where the fence and the command reach
      note($sformatf("tile %0d: the page of its first fence and, on every tile, the page of its first command", tile));
      for (int p = 0; p < NumPorts; p++) begin
        lookup(tile, p, make_req(sp.addr_in(fence_page), (p == PortInst) ? AccExec : AccLoad, PrivS, sp.ctx()));
      end
      for (int t = 0; t < NumTiles; t++) begin
        for (int p = 0; p < NumPorts; p++) begin
          lookup(t, p, make_req(sp.addr_in(cmd_page), (p == PortInst) ? AccExec : AccLoad, PrivS, sp.ctx()));
        end
      end
      rst_wait_page(sp.page_va[fence_page], 1 + NumPorts);
      rst_wait_page(sp.page_va[cmd_page], NumTiles * (1 + NumPorts));

      // Back to the load
      rst_feed[tile] = 1'b1;
      rst_fence_from[tile] = 1'b1;
      clear_logs();
      step(pick(300, 800));
    end
    rst_stop_load("the load after the resets");
    log_done = 1'b0;
  endtask
