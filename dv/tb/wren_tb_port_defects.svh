// Stray AXI responses, late miss answers and vsatp mode switches

  localparam logic [11:0] DefectRegMissCtrl = 12'h040;
  localparam logic [11:0] DefectRegEnable = 12'h04c;
  localparam logic [11:0] DefectRegRasStatus = 12'h080;
  localparam int DefectRecordAxi = 5;
  localparam logic [63:0] DefectFlags = PteR | PteW | PteX | PteA | PteD;

  // Named check with what the specification expects and what was seen
  function automatic void defect_check(bit ok, string name, string expected, string seen);
    if (ok) pass_check();
    else fail($sformatf("expected %s, seen %s", expected, seen), name);
  endfunction

  function automatic logic [11:0] defect_record_status(int record);
    return 12'(12'h100 + 8 * record);
  endfunction

  // Map 4 KiB pages in a space until it holds the given number homed on one tile, and return them
  function automatic void defect_pages(wren_tb_space sp, int home, int count, logic [63:0] flags, ref int pages[$]);
    pages.delete();
    while (pages.size() < count) begin
      int index = sp.add_next(data_ppn(Size4K), Size4K, flags, 2'd0);
      if (home_of(sp.page_va[index], '0) == home) pages.push_back(index);
    end
  endfunction

  // Wait for a number of answers on one port, or give up after the limit
  task automatic defect_wait_answers(int tile, int port, int count, longint unsigned limit);
    longint unsigned start = cycle;
    while (done_log[tile][port].size() < count && cycle - start < limit) step(1);
  endtask

  // Check that the AXI record of a tile counts the events given and that no other record is valid, then
  // clear it
  task automatic defect_expect_axi_record(string what, int tile, int unsigned events);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] summary;
    read_reg(tile, defect_record_status(DefectRecordAxi), status);
    read_reg(tile, defect_record_status(DefectRecordAxi) + 12'h4, info);
    read_reg(tile, DefectRegRasStatus, summary);
    defect_check(status[0] == (events > 0) && int'(status[31:16]) == int'(events), $sformatf("%s AXI record", what),
                 $sformatf("tile %0d AXI record with count %0d", tile, events),
                 $sformatf("status %h (valid %0d, count %0d, severity %0d), information %h", status, status[0],
                           status[31:16], status[2:1], info));
    defect_check(summary[13:0] == ((events > 0) ? 14'(1 << DefectRecordAxi) : 14'h0), $sformatf("%s records", what),
                 $sformatf("tile %0d RAS_STATUS valid bits %h", tile, (events > 0) ? (1 << DefectRecordAxi) : 0),
                 $sformatf("%h", summary[13:0]));
    if (status[0]) write_reg(tile, defect_record_status(DefectRecordAxi), 32'h1);
  endtask

  // AXI port taps

  // Address beats of each tile with the cycle their valid rose and their handshake, and the handshakes of
  // the reads answered EXOKAY
  typedef struct {
    int id;
    longint unsigned addr;
    bit lock;
    longint unsigned first;
    longint unsigned done;
  } defect_beat_t;

  typedef struct {
    int id;
    longint unsigned at;
  } defect_exclusive_t;

  bit defect_log_on = 1'b0;
  defect_beat_t defect_ar_log[MaxTiles][$];
  defect_beat_t defect_aw_log[MaxTiles][$];
  defect_exclusive_t defect_exclusive_log[MaxTiles][$];

  for (genvar t = 0; t < NumTiles; t++) begin : g_defect_axi
    bit ar_open = 1'b0;
    bit aw_open = 1'b0;

    always @(posedge clk_i) begin
      if (!rst_no[t] || !defect_log_on) begin
        ar_open = 1'b0;
        aw_open = 1'b0;
      end else begin

        // Read addresses
        if (tb_top.g_tile[t].axi_ar_valid && !ar_open) begin
          defect_beat_t beat;
          beat.id = int'(tb_top.g_tile[t].axi_ar.id);
          beat.addr = longint'(tb_top.g_tile[t].axi_ar.addr);
          beat.lock = tb_top.g_tile[t].axi_ar.lock;
          beat.first = cycle;
          beat.done = 0;
          defect_ar_log[t].push_back(beat);
          ar_open = 1'b1;
        end
        if (tb_top.g_tile[t].axi_ar_valid && tb_top.g_tile[t].axi_ar_ready) begin
          defect_ar_log[t][defect_ar_log[t].size() - 1].done = cycle;
          ar_open = 1'b0;
        end

        // Write addresses
        if (tb_top.g_tile[t].axi_aw_valid && !aw_open) begin
          defect_beat_t beat;
          beat.id = int'(tb_top.g_tile[t].axi_aw.id);
          beat.addr = longint'(tb_top.g_tile[t].axi_aw.addr);
          beat.lock = tb_top.g_tile[t].axi_aw.lock;
          beat.first = cycle;
          beat.done = 0;
          defect_aw_log[t].push_back(beat);
          aw_open = 1'b1;
        end
        if (tb_top.g_tile[t].axi_aw_valid && tb_top.g_tile[t].axi_aw_ready) begin
          defect_aw_log[t][defect_aw_log[t].size() - 1].done = cycle;
          aw_open = 1'b0;
        end

        // Exclusive reads answered EXOKAY
        if (tb_top.g_tile[t].axi_r_valid && tb_top.g_tile[t].axi_r_ready &&
            tb_top.g_tile[t].axi_r.resp == RespExOkay) begin
          defect_exclusive_t answer;
          answer.id = int'(tb_top.g_tile[t].axi_r.id);
          answer.at = cycle;
          defect_exclusive_log[t].push_back(answer);
        end
      end
    end
  end

  // First address beat of a tile to an address, logged from an index on
  function automatic int defect_find_beat(ref defect_beat_t log[$], input int from, input longint unsigned addr,
                                        input bit lock);
    for (int i = from; i < log.size(); i++) begin
      if (log[i].addr == addr && log[i].lock == lock) return i;
    end
    return -1;
  endfunction

  // Stray read responses

  localparam int StrayReadFirst = -8;
  localparam int StrayReadLast = 24;
  localparam int unsigned StrayLead = 16;
  localparam int unsigned StrayAttempts = 4;
  localparam longint unsigned StrayWait = 4000;

  // Frame of the 1 GiB leaf that some stray read beats form
  localparam longint unsigned StrayLeafPpn = 64'hbadc_0000;


  // One lookup with or without a stray response. The stray is aimed at a cycle counted from the
  // acceptance of the address request it meets, which is the cycle before that request's valid rose.
  typedef struct {
    longint unsigned push;
    bit answered;
    lookup_done_t entry;
    longint unsigned accepted;
    int walk_id;
    longint unsigned anchor;
    int stray_id;
    longint unsigned offered;
    longint unsigned taken;
    int offset;
  } stray_trial_t;

  function automatic void stray_trial_clear(output stray_trial_t trial);
    trial.push = 0;
    trial.answered = 1'b0;
    trial.entry = '{default: '0};
    trial.accepted = 0;
    trial.walk_id = -1;
    trial.anchor = 0;
    trial.stray_id = -1;
    trial.offered = 0;
    trial.taken = 0;
    trial.offset = 0;
  endfunction

  // Wait for the lookup's answer and the stray, then for the walk's last accesses, and collect the answer
  task automatic stray_finish(int home, int logged, bit with_stray, ref stray_trial_t trial);
    longint unsigned start = cycle;
    while ((done_log[home][PortData0].size() == logged || (with_stray && axi_stray[home].taken == 0)) &&
           cycle - start < StrayWait) begin
      step(1);
    end
    step(200);
    if (with_stray) begin
      trial.stray_id = axi_stray[home].id;
      trial.offered = axi_stray[home].offered;
      trial.taken = axi_stray[home].taken;
      axi_stray[home].armed = 1'b0;
      defect_check(trial.taken != 0, "stray response taken",
                   $sformatf("the stray on tile %0d taken within %0d cycles", home, StrayWait),
                   (trial.offered == 0) ? "it was never offered" : $sformatf("offered in cycle %0d, not taken",
                                                                             trial.offered));
    end
    defect_check(done_log[home][PortData0].size() == logged + 1, "lookup answered once",
                 $sformatf("one answer to the lookup pushed on tile %0d in cycle %0d", home, trial.push),
                 $sformatf("%0d answers by cycle %0d", done_log[home][PortData0].size() - logged, cycle));
    if (done_log[home][PortData0].size() > logged) begin
      trial.answered = 1'b1;
      trial.entry = done_log[home][PortData0][logged];
    end
  endtask

  // Look up a page homed on the tile itself, with a stray R on an ID aimed at the cycle delay + offset after
  // the push of the lookup, which comes StrayLead cycles after the call. The address channel is held
  // until the stray is taken, so that the ID has nothing outstanding when it arrives.
  task automatic stray_read_trial(int home, wren_tb_space sp, int index, bit with_stray, longint delay, int offset,
                                  int id, output stray_trial_t trial);
    longint unsigned root = ptb.slot(TbSv39, sp.root, 1'b0, sp.page_va[index], 2);
    int logged = done_log[home][PortData0].size();
    int beats = defect_ar_log[home].size();
    int found;
    stray_trial_clear(trial);
    trial.push = cycle + StrayLead;
    if (with_stray) begin
      axi_stray_clear(home);
      axi_stray[home].id = id;
      axi_stray[home].resp = RespOkay;
      axi_stray[home].data = chance(50) ? make_pte(StrayLeafPpn, DefectFlags | PteV, 2'd0) : {$urandom, $urandom};
      axi_stray[home].at = longint'(trial.push) + delay + longint'(offset);
      axi_stray[home].hold_address = 1'b1;
      axi_stray[home].armed = 1'b1;
    end
    step(trial.push - cycle);
    lookup(home, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    stray_finish(home, logged, with_stray, trial);

    // Find the root read of the walk
    found = defect_find_beat(defect_ar_log[home], beats, root, 1'b0);
    defect_check(found >= 0, "root read of the walk", $sformatf("a read of the root entry %h on tile %0d", root, home),
                 "none");
    if (found >= 0) begin
      trial.accepted = defect_ar_log[home][found].first - 1;
      trial.walk_id = defect_ar_log[home][found].id;
    end
    if (trial.taken != 0 && trial.accepted != 0) trial.offset = int'(longint'(trial.taken) - longint'(trial.accepted));
  endtask

  // Check the answer of a lookup that met a stray, and the record of the stray
  task automatic stray_expect(string what, int home, wren_tb_space sp, int index, stray_trial_t trial, ref int wrong[$]);
    bit translated = trial.answered && trial.entry.rsp.fault == FaultNone &&
                     longint'(trial.entry.rsp.ppn) == sp.page_ppn[index];
    defect_check(translated, $sformatf("%s answer", what),
                 $sformatf("tile %0d lookup of %h accepted in cycle %0d answered {ok ppn %h} from the real response, with the stray on ID %0d taken in cycle %0d, %0d cycles from the acceptance in cycle %0d of the request on ID %0d (seed %0d)",
                           home, sp.page_va[index], trial.entry.accepted, sp.page_ppn[index], trial.stray_id,
                           trial.taken, trial.offset, trial.accepted, trial.walk_id, seed),
                 trial.answered ? $sformatf("%s in cycle %0d", rsp_text(trial.entry.rsp), trial.entry.answered) :
                                  "no answer");
    if (!translated) wrong.push_back(trial.offset);
    defect_expect_axi_record(what, home, 1);
  endtask

  function automatic string defect_list(int values[$]);
    string text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return (text == "") ? " none" : text;
  endfunction

  task automatic test_axi_stray_read();
    wren_tb_space sp = new(TbSv39, 16'h4a1);
    int home = int'(seed % NumTiles);
    int pages[$];
    int next = 0;
    int last_id = -1;
    int id_step = 0;
    longint delay = 0;
    bit stuck = 1'b0;
    bit reached[int];
    int missed[$];
    int wrong[$];
    stray_trial_t trial;
    defect_pages(sp, home, 2 + (StrayReadLast - StrayReadFirst + 1) * StrayAttempts, DefectFlags, pages);
    wait_drain();

    // Walk every lookup from the root, so that each walk begins with the same read
    note($sformatf("tile %0d: walk caches and L2 slice disabled, so every lookup walks from the root", home));
    write_reg(home, DefectRegEnable, 32'h0);
    clear_records();
    clear_logs();
    log_done = 1'b1;
    defect_log_on = 1'b1;

    // Measure when the root read is accepted and on which ID, without a stray
    for (int n = 0; n < 2; n++) begin
      stray_read_trial(home, sp, pages[next++], 1'b0, 0, 0, 0, trial);
      if (trial.accepted == 0) return;
      if (last_id >= 0) id_step = (trial.walk_id - last_id + 8) % 8;
      last_id = trial.walk_id;
      delay = longint'(trial.accepted) - longint'(trial.push);
      defect_check(trial.answered && trial.entry.rsp.fault == FaultNone &&
                   longint'(trial.entry.rsp.ppn) == sp.page_ppn[pages[next - 1]], "lookup without a stray",
                   $sformatf("{ok ppn %h}", sp.page_ppn[pages[next - 1]]), rsp_text(trial.entry.rsp));
      note($sformatf("tile %0d: root read accepted %0d cycles after the push of the lookup, on ID %0d", home, delay,
                     trial.walk_id));
    end
    defect_expect_axi_record("lookups without a stray", home, 0);

    // Offer a stray R on the ID of the root read at every offset from its acceptance, and stop at a lookup
    // that is never answered
    for (int offset = StrayReadFirst; offset <= StrayReadLast && !stuck; offset++) begin
      for (int attempt = 0; attempt < StrayAttempts && !reached.exists(offset) && !stuck; attempt++) begin
        int index = pages[next++];
        int predicted = (last_id + id_step) % 8;
        int wrong_before = wrong.size();
        stray_read_trial(home, sp, index, 1'b1, delay, offset, predicted, trial);
        stuck = !trial.answered;
        if (trial.accepted != 0 && trial.walk_id == predicted && trial.taken != 0) begin
          reached[trial.offset] = 1'b1;
          note($sformatf("tile %0d: stray R on ID %0d taken in cycle %0d, %0d cycles from the acceptance of the root read, lookup answered %s",
                         home, predicted, trial.taken, trial.offset, rsp_text(trial.entry.rsp)));
        end else begin
          note($sformatf("tile %0d: stray R on ID %0d taken in cycle %0d, the root read used ID %0d, accepted in cycle %0d",
                         home, predicted, trial.taken, trial.walk_id, trial.accepted));
        end
        stray_expect("stray read", home, sp, index, trial, wrong);

        // Flush a wrong translation, which a stray leaf can give to every later lookup
        if (wrong.size() > wrong_before) begin
          fence_q[home].push_back(full_fence());
          wait_idle("the fence after a wrong translation");
        end
        if (trial.accepted == 0) continue;
        if (last_id >= 0) id_step = (trial.walk_id - last_id + 8) % 8;
        last_id = trial.walk_id;
        delay = longint'(trial.accepted) - longint'(trial.push);
      end
    end

    // Every offset must have been offered on the right ID
    for (int offset = StrayReadFirst; offset <= StrayReadLast; offset++) begin
      if (!reached.exists(offset)) missed.push_back(offset);
    end
    defect_check(missed.size() == 0, "stray read offsets reached",
                 $sformatf("a stray R on the root read's ID at every offset from %0d to %0d", StrayReadFirst,
                           StrayReadLast),
                 $sformatf("offsets never reached:%s", defect_list(missed)));
    note($sformatf("tile %0d: lookups answered wrongly with the stray at offsets:%s", home, defect_list(wrong)));
    write_reg(home, DefectRegEnable, 32'h3);
    defect_log_on = 1'b0;
    log_done = 1'b0;
    clear_logs();
  endtask

  // Stray write responses

  localparam int StrayWriteFirst = -3;
  localparam int StrayWriteLast = 6;

  // Look up a page whose leaf has A clear, with a stray B aimed after cycles counted from the handshake of
  // the exclusive read of the leaf, on its ID. The write address is held until the stray is taken.
  task automatic stray_write_trial(int home, wren_tb_space sp, int index, bit with_stray, int after,
                                   wren_axi_resp_e resp, output stray_trial_t trial);
    longint unsigned leaf = sp.leaf_of(index);
    int logged = done_log[home][PortData0].size();
    int beats = defect_aw_log[home].size();
    int exclusive = defect_exclusive_log[home].size();
    int found;
    stray_trial_clear(trial);
    trial.push = cycle;
    if (with_stray) begin
      axi_stray_clear(home);
      axi_stray[home].write = 1'b1;
      axi_stray[home].id = -1;
      axi_stray[home].resp = resp;
      axi_stray[home].after_exclusive = after;
      axi_stray[home].hold_address = 1'b1;
      axi_stray[home].armed = 1'b1;
    end
    lookup(home, PortData0, make_req(sp.addr_in(index), AccLoad, PrivS, sp.ctx()));
    stray_finish(home, logged, with_stray, trial);

    // Find the exclusive read's answer and the exclusive write of the leaf
    found = defect_find_beat(defect_aw_log[home], beats, leaf, 1'b1);
    defect_check(found >= 0 && defect_exclusive_log[home].size() > exclusive, "A/D update of the leaf",
                 $sformatf("an exclusive read answered EXOKAY and an exclusive write of the leaf %h on tile %0d", leaf,
                           home),
                 $sformatf("%0d EXOKAY answers, %0s exclusive write", defect_exclusive_log[home].size() - exclusive,
                           (found >= 0) ? "an" : "no"));
    if (found >= 0 && defect_exclusive_log[home].size() > exclusive) begin
      trial.anchor = defect_exclusive_log[home][exclusive].at;
      trial.accepted = defect_aw_log[home][found].first - 1;
      trial.walk_id = defect_aw_log[home][found].id;
    end
    if (trial.taken != 0 && trial.accepted != 0) trial.offset = int'(longint'(trial.taken) - longint'(trial.accepted));
    defect_check((mem.read(leaf) & PteA) != 0, "A/D update completed",
                 $sformatf("A set in the leaf %h of %h", leaf, sp.page_va[index]), $sformatf("%h", mem.read(leaf)));
  endtask

  task automatic test_axi_stray_write();
    wren_tb_space sp = new(TbSv39, 16'h4a2);
    int home = int'((seed + 1) % NumTiles);
    int pages[$];
    int next = 0;
    int lowest;
    longint delay;
    bit stuck = 1'b0;
    bit reached[string];
    string missed = "";
    int wrong[$];
    stray_trial_t trial;
    defect_pages(sp, home, 1 + 2 * (StrayWriteLast - StrayWriteFirst + 1) * StrayAttempts, PteR | PteW, pages);
    wait_drain();
    note($sformatf("tile %0d: walk caches and L2 slice disabled, loads of pages whose leaf has A clear", home));
    write_reg(home, DefectRegEnable, 32'h0);
    clear_records();
    clear_logs();
    log_done = 1'b1;
    defect_log_on = 1'b1;

    // Measure when the exclusive write is accepted, without a stray
    stray_write_trial(home, sp, pages[next++], 1'b0, 0, RespOkay, trial);
    if (trial.accepted == 0) return;
    delay = longint'(trial.accepted) - longint'(trial.anchor);
    defect_check(trial.answered && trial.entry.rsp.fault == FaultNone &&
                 longint'(trial.entry.rsp.ppn) == sp.page_ppn[pages[0]], "lookup without a stray",
                 $sformatf("{ok ppn %h}", sp.page_ppn[pages[0]]), rsp_text(trial.entry.rsp));
    note($sformatf("tile %0d: exclusive write accepted %0d cycles after the handshake of its exclusive read", home,
                   delay));
    defect_expect_axi_record("A/D update without a stray", home, 0);

    // Offer a stray B with SLVERR and DECERR on the exclusive read's ID at each offset from the acceptance of
    // the write, from the first cycle after the read's answer
    lowest = (StrayWriteFirst > 1 - int'(delay)) ? StrayWriteFirst : 1 - int'(delay);
    for (int offset = lowest; offset <= StrayWriteLast && !stuck; offset++) begin
      for (int code = 0; code < 2 && !stuck; code++) begin
        wren_axi_resp_e resp = (code == 0) ? RespSlvErr : RespDecErr;
        for (int attempt = 0; attempt < StrayAttempts && !reached.exists($sformatf("%0d %s", offset, resp.name())) &&
             !stuck; attempt++) begin
          int index = pages[next++];
          if (int'(delay) + offset < 1) break;
          stray_write_trial(home, sp, index, 1'b1, int'(delay) + offset, resp, trial);
          stuck = !trial.answered;
          if (trial.accepted == 0) continue;
          if (trial.walk_id == trial.stray_id && trial.taken != 0) begin
            reached[$sformatf("%0d %s", trial.offset, resp.name())] = 1'b1;
            note($sformatf("tile %0d: stray B %s on ID %0d taken in cycle %0d, %0d cycles from the acceptance of the exclusive write, lookup answered %s",
                           home, resp.name(), trial.stray_id, trial.taken, trial.offset, rsp_text(trial.entry.rsp)));
          end else begin
            note($sformatf("tile %0d: stray B on ID %0d taken in cycle %0d, the exclusive write used ID %0d, accepted in cycle %0d",
                           home, trial.stray_id, trial.taken, trial.walk_id, trial.accepted));
          end
          stray_expect($sformatf("stray B %s", resp.name()), home, sp, index, trial, wrong);
          delay = longint'(trial.accepted) - longint'(trial.anchor);
        end
      end
    end
    for (int offset = lowest; offset <= StrayWriteLast; offset++) begin
      if (!reached.exists($sformatf("%0d RespSlvErr", offset))) missed = {missed, $sformatf(" %0d SLVERR", offset)};
      if (!reached.exists($sformatf("%0d RespDecErr", offset))) missed = {missed, $sformatf(" %0d DECERR", offset)};
    end
    defect_check(missed == "", "stray write offsets reached",
                 $sformatf("a stray B with SLVERR and with DECERR on the exclusive write's ID at every offset from %0d to %0d",
                           lowest, StrayWriteLast),
                 $sformatf("never reached:%s", missed));
    note($sformatf("tile %0d: lookups answered wrongly with the stray at offsets:%s", home, defect_list(wrong)));
    write_reg(home, DefectRegEnable, 32'h3);
    defect_log_on = 1'b0;
    log_done = 1'b0;
    clear_logs();
  endtask

  // Late answers of misses that ended at their retry limit

  localparam int unsigned LateLatency = 900;
  localparam int unsigned LateTimeout = 100;
  localparam int unsigned LateLongTimeout = 4000;
  localparam int unsigned LateRounds = 5;
  localparam int unsigned LateRetries [LateRounds] = '{7, 2, 3, 6, 15};
  localparam logic [11:0] LateRegRetryRecord = 12'h160;

  // Slice requests into the home from the requester, and slice responses into the requester
  typedef struct {
    longint unsigned at;
    logic [VpnWidth-1:0] vpn;
    wren_requester_t requester;
    logic [EpochWidth-1:0] epoch;
    wren_fault_e fault;
    logic [PpnWidth-1:0] ppn;
  } late_flit_t;

  int late_home = -1;
  int late_requester = -1;
  late_flit_t late_requests[$];
  late_flit_t late_answers[$];

  always @(posedge clk_i) begin
    if (late_home >= 0 && late_requester >= 0) begin
      wren_ring_flits_t into_home;
      wren_ring_flits_t into_requester;
      late_flit_t flit;
      into_home = tb_top.ring_flits[(late_home + NumTiles - 1) % NumTiles];
      into_requester = tb_top.ring_flits[(late_requester + NumTiles - 1) % NumTiles];
      if (into_home.req_valid && int'(into_home.req.dst) == late_home &&
          int'(into_home.req.req.requester.tile) == late_requester) begin
        flit.at = cycle;
        flit.vpn = into_home.req.req.vpn;
        flit.requester = into_home.req.req.requester;
        flit.epoch = into_home.req.req.epoch;
        flit.fault = FaultNone;
        flit.ppn = '0;
        late_requests.push_back(flit);
      end
      if (into_requester.rsp_valid && int'(into_requester.rsp.dst) == late_requester) begin
        flit.at = cycle;
        flit.vpn = '0;
        flit.requester = into_requester.rsp.rsp.requester;
        flit.epoch = into_requester.rsp.rsp.issue_epoch;
        flit.fault = into_requester.rsp.rsp.fault;
        flit.ppn = into_requester.rsp.rsp.xlate.ppn;
        late_answers.push_back(flit);
      end
    end
  end

  function automatic string late_flit_text(late_flit_t flit);
    return $sformatf("cycle %0d entry %0d gen %0d epoch %0d", flit.at, flit.requester.entry, flit.requester.gen,
                     flit.epoch);
  endfunction

  // Requests for one page, in order
  function automatic void late_requests_of(logic [VpnWidth-1:0] vpn, ref late_flit_t found[$]);
    found.delete();
    foreach (late_requests[i]) if (late_requests[i].vpn == vpn) found.push_back(late_requests[i]);
  endfunction

  function automatic string late_requests_text(late_flit_t flits[$]);
    string text = "";
    foreach (flits[i]) text = {text, $sformatf(" (%0d: entry %0d gen %0d)", flits[i].at, flits[i].requester.entry,
                                              flits[i].requester.gen)};
    return text;
  endfunction

  // Wait until a tile's memory has had no read open for 100 cycles
  task automatic late_wait_quiet(int home, longint unsigned limit);
    longint unsigned start = cycle;
    int quiet = 0;
    while (quiet < 100 && cycle - start < limit) begin
      quiet = (axi_reads_open[home] == 0 && axi_writes_open[home] == 0) ? quiet + 1 : 0;
      step(1);
    end
    expect_reached(quiet >= 100, $sformatf("the end of the walks on tile %0d", home), 32'(limit));
  endtask

  // A miss of page A answered at its retry limit while its walk runs, then a miss of page B on the same port
  task automatic late_round(int requester, int home, wren_tb_space sp, int page_a, int page_b, int retries);
    longint unsigned limit = longint'(retries + 1) * LateTimeout;
    int reissues = 8 - retries % 8;
    logic [VpnWidth-1:0] vpn_a = sp.page_va[page_a][49:12];
    logic [VpnWidth-1:0] vpn_b = sp.page_va[page_b][49:12];
    late_flit_t flits_a[$];
    late_flit_t flits_b[$];
    lookup_done_t answer_a;
    lookup_done_t answer_b;
    logic [31:0] status;
    string answered_by = "";
    bit translated;
    late_requests.delete();
    late_answers.delete();
    clear_logs();

    // Page A at a short timeout
    note($sformatf("MISS_CTRL of tile %0d: TIMEOUT %0d RETRIES %0d, load of %h homed on tile %0d", requester,
                   LateTimeout, retries, sp.page_va[page_a], home));
    write_reg(requester, DefectRegMissCtrl, (32'(retries) << 16) | 32'(LateTimeout));
    model.retry_limit[requester] = limit;
    lookup(requester, PortData0, make_req(sp.addr_in(page_a), AccLoad, PrivS, sp.ctx()));
    defect_wait_answers(requester, PortData0, 1, limit + 2000);
    model.retry_limit.delete(requester);
    expect_reached(done_log[requester][PortData0].size() == 1, $sformatf("the answer of the load of %h",
                                                                           sp.page_va[page_a]), 32'(limit + 2000));
    if (done_log[requester][PortData0].size() != 1) return;
    answer_a = done_log[requester][PortData0][0];
    late_requests_of(vpn_a, flits_a);
    defect_check(answer_a.rsp.fault == FaultAccess && answer_a.answered - answer_a.accepted >= limit &&
                 answer_a.answered - answer_a.accepted <= limit + 64, "miss answered at its retry limit",
                 $sformatf("load of %h accepted in cycle %0d answered with an access fault %0d to %0d cycles later",
                           sp.page_va[page_a], answer_a.accepted, limit, limit + 64),
                 $sformatf("%s after %0d cycles", rsp_text(answer_a.rsp), answer_a.answered - answer_a.accepted));
    defect_check(late_answers.size() == 0 && flits_a.size() > 0, "miss answered while its walk ran",
                 $sformatf("the first request of %h inside tile %0d when the load was answered", sp.page_va[page_a],
                           home),
                 $sformatf("%0d requests, %0d slice responses to tile %0d", flits_a.size(), late_answers.size(),
                           requester));
    read_reg(requester, LateRegRetryRecord, status);
    defect_check(status[0] == 1'b1 && status[2:1] == 2'd3, "MISS_RETRY_D record", "a fatal MISS_RETRY_D record",
                 $sformatf("%h", status));
    write_reg(requester, LateRegRetryRecord, 32'h1);

    // Page B at a longer timeout, once it has passed A's generation
    write_reg(requester, DefectRegMissCtrl, (32'd15 << 16) | 32'((reissues == 1) ? LateLongTimeout : LateTimeout));
    lookup(requester, PortData0, make_req(sp.addr_in(page_b), AccLoad, PrivS, sp.ctx()));
    if (reissues > 1) begin
      longint unsigned start = cycle;
      do begin
        step(1);
        late_requests_of(vpn_b, flits_b);
      end while (flits_b.size() < reissues && done_log[requester][PortData0].size() == 1 &&
                 cycle - start < longint'(reissues + 2) * LateTimeout);
      write_reg(requester, DefectRegMissCtrl, (32'd15 << 16) | 32'(LateLongTimeout));
    end
    defect_wait_answers(requester, PortData0, 2, 17 * LateLongTimeout);
    late_requests_of(vpn_a, flits_a);
    late_requests_of(vpn_b, flits_b);
    note($sformatf("requests of %h:%s", sp.page_va[page_a], late_requests_text(flits_a)));
    note($sformatf("requests of %h:%s", sp.page_va[page_b], late_requests_text(flits_b)));
    foreach (late_answers[i]) begin
      note($sformatf("slice response to tile %0d: %s %s ppn %h", requester, late_flit_text(late_answers[i]),
                     fault_name(late_answers[i].fault), late_answers[i].ppn));
    end
    if (done_log[requester][PortData0].size() < 2) begin
      defect_check(1'b0, "late answer of a miss", $sformatf("an answer to the load of %h", sp.page_va[page_b]),
                   "none");
      return;
    end
    answer_b = done_log[requester][PortData0][1];
    foreach (late_answers[i]) begin
      if (late_answers[i].at <= answer_b.answered) answered_by = late_flit_text(late_answers[i]);
    end
    translated = answer_b.rsp.fault == FaultNone && longint'(answer_b.rsp.ppn) == sp.page_ppn[page_b];
    defect_check(translated, "late answer of a miss",
                 $sformatf("RETRIES %0d: load of %h (first request %s) accepted in cycle %0d answered {ok ppn %h}, after the load of %h (ppn %h, first request %s) ended at its retry limit in cycle %0d (seed %0d)",
                           retries, sp.page_va[page_b], (flits_b.size() > 0) ? late_flit_text(flits_b[0]) : "none",
                           answer_b.accepted, sp.page_ppn[page_b], sp.page_va[page_a], sp.page_ppn[page_a],
                           (flits_a.size() > 0) ? late_flit_text(flits_a[0]) : "none", answer_a.answered, seed),
                 $sformatf("%s in cycle %0d, the last slice response before it %s", rsp_text(answer_b.rsp),
                           answer_b.answered, answered_by));
    late_wait_quiet(home, 8 * LateLatency);
  endtask

  task automatic test_miss_late_answer();
    wren_tb_space sp = new(TbSv39, 16'h4a3);
    int requester = int'(seed % NumTiles);
    int home = (requester + 1 + int'(seed % (NumTiles - 1))) % NumTiles;
    int pages[$];
    defect_pages(sp, home, 2 * LateRounds, DefectFlags, pages);
    wait_drain();

    // Slow every walk on the home, and let every request walk
    note($sformatf("tile %0d: memory answers %0d cycles after each address, walk caches and L2 slice disabled", home,
                   LateLatency));
    rd_lat_min[home] = LateLatency;
    rd_lat_max[home] = LateLatency;
    write_reg(home, DefectRegEnable, 32'h0);
    clear_records();
    log_done = 1'b1;
    late_home = home;
    late_requester = requester;
    for (int round = 0; round < LateRounds; round++) begin
      late_round(requester, home, sp, pages[2 * round], pages[2 * round + 1], LateRetries[round]);
    end
    late_home = -1;
    late_requester = -1;
    log_done = 1'b0;
    clear_logs();
    write_reg(requester, DefectRegMissCtrl, (32'(Cfg.miss_retries) << 16) | 32'(Cfg.miss_timeout));
    write_reg(home, DefectRegEnable, 32'h3);
    rd_lat_min[home] = 40;
    rd_lat_max[home] = 40;
  endtask

  // Switches between vsatp Bare and Sv39 under one VMID and ASID 0

  localparam logic [63:0] SwitchVa = 64'h1000_0000;
  localparam longint unsigned SwitchGuestPage = 64'h2_0000;
  localparam longint unsigned SwitchBarePpn = 64'h6_0000;
  localparam longint unsigned SwitchPagedPpn = 64'h4_0000;
  localparam int unsigned SwitchPages = 16;

  // Look up every page of one group in one mode, and check each answer against that mode's frame
  task automatic switch_lookups(int tile, int port, int first, bit paged, wren_ctx_t ctx, ref int wrong);
    wren_access_e access = (port == PortInst) ? AccExec : AccLoad;
    clear_logs();
    for (int n = 0; n < SwitchPages; n++) begin
      wren_lookup_req_t req = make_req(SwitchVa + 64'(first + n) * 64'h1000 + 64'h18, access, PrivS, ctx);
      req.virt = 1'b1;
      lookup(tile, port, req);
    end
    wait_idle("the lookups of one vsatp mode");
    defect_check(done_log[tile][port].size() == SwitchPages, "vsatp switch answers",
                 $sformatf("%0d answers on tile %0d port %s", SwitchPages, tile, port_name(port)),
                 $sformatf("%0d", done_log[tile][port].size()));
    foreach (done_log[tile][port][i]) begin
      lookup_done_t entry = done_log[tile][port][i];
      longint unsigned page = (entry.req.vaddr - SwitchVa) >> 12;
      longint unsigned want = (paged ? SwitchPagedPpn : SwitchBarePpn) + page;
      longint unsigned other = (paged ? SwitchBarePpn : SwitchPagedPpn) + page;
      bit ok = entry.rsp.fault == FaultNone && longint'(entry.rsp.ppn) == want;
      if (!ok) wrong++;
      defect_check(ok, $sformatf("vsatp %s translation", paged ? "Sv39" : "Bare"),
                   $sformatf("tile %0d port %s %s of %h with vsatp %s ASID 0 under VMID %h, accepted in cycle %0d, answered {ok ppn %h} (seed %0d)",
                             tile, port_name(port), access_name(access), entry.req.vaddr, paged ? "Sv39" : "Bare",
                             entry.req.ctx.hgatp_vmid, entry.accepted, want, seed),
                   $sformatf("%s in cycle %0d%s", rsp_text(entry.rsp), entry.answered,
                             (longint'(entry.rsp.ppn) == other) ? ", the other mode's frame" : ""));
    end
  endtask

  task automatic test_vsatp_bare_switch();
    int tile = int'(seed % NumTiles);
    longint unsigned g_root = ptb.new_root(TbSv39x4);
    longint unsigned vs_root;
    wren_ctx_t bare = '0;
    wren_ctx_t paged;
    int wrong_bare = 0;
    int wrong_paged = 0;
    ptb.set_guest(TbSv39x4, g_root);
    vs_root = ptb.new_guest_root();

    // Map each address straight through the G stage and, through the VS stage, to a second frame
    for (int p = 0; p < 4 * SwitchPages; p++) begin
      logic [63:0] va = SwitchVa + 64'(p) * 64'h1000;
      longint unsigned gpage = SwitchGuestPage + longint'(p);
      ptb.map(TbSv39x4, g_root, 1'b0, va, SwitchBarePpn + longint'(p), Size4K, DefectFlags | PteU, 2'd0);
      ptb.map(TbSv39, vs_root, 1'b1, va, gpage, Size4K, DefectFlags, 2'd0);
      ptb.map(TbSv39x4, g_root, 1'b0, gpage << 12, SwitchPagedPpn + longint'(p), Size4K, DefectFlags | PteU, 2'd0);
    end
    bare.hgatp_mode = SatpModeSv39;
    bare.hgatp_vmid = 14'h2b;
    bare.hgatp_ppn = PpnWidth'(g_root);
    bare.adue = 1'b1;
    bare.vs_adue = 1'b1;
    bare.pbmte = 1'b1;
    bare.vs_pbmte = 1'b1;
    paged = bare;
    paged.vsatp_mode = SatpModeSv39;
    paged.vsatp_ppn = PpnWidth'(vs_root);
    wait_drain();

    // Loads on data port 0, then fetches, each page looked up in one mode and, once answered, in the other
    for (int round = 0; round < 2; round++) begin
      int port = (round == 0) ? PortData0 : PortInst;
      for (int order = 0; order < 2; order++) begin
        int first = (2 * round + order) * SwitchPages;
        bit paged_first = order == 1;
        note($sformatf("tile %0d port %s: %0d pages with vsatp %s, then with vsatp %s", tile, port_name(port),
                       SwitchPages, paged_first ? "Sv39" : "Bare", paged_first ? "Bare" : "Sv39"));
        log_done = 1'b1;
        if (paged_first) begin
          switch_lookups(tile, port, first, 1'b1, paged, wrong_paged);
          switch_lookups(tile, port, first, 1'b0, bare, wrong_bare);
        end else begin
          switch_lookups(tile, port, first, 1'b0, bare, wrong_bare);
          switch_lookups(tile, port, first, 1'b1, paged, wrong_paged);
        end
      end
    end
    log_done = 1'b0;
    clear_logs();
    note($sformatf("tile %0d: %0d of %0d Sv39 lookups and %0d of %0d Bare lookups answered wrongly", tile, wrong_paged,
                   4 * SwitchPages, wrong_bare, 4 * SwitchPages));
  endtask
