// Walk cache testbench

module wren_pwc_tb;
  import wren_pkg::*;

`ifdef WREN_PWC_SMALL
  // Small arrays to exercise replacement
  function automatic wren_cfg_t tb_cfg();
    wren_cfg_t cfg;
    cfg = WrenCfgDefault;
    cfg.pwc_s_entries = 8;
    cfg.pwc_g_entries = 4;
    return cfg;
  endfunction
`else
  function automatic wren_cfg_t tb_cfg();
    return WrenCfgDefault;
  endfunction
`endif

  localparam wren_cfg_t Cfg = tb_cfg();
  localparam longint unsigned WatchdogCycles = 400000;

  // Reference entry
  typedef struct {
    wren_mode_e mode;
    logic guest;
    logic global_map;
    int unsigned level;
    logic [VpnWidth-1:0] vpn;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic [PpnWidth-1:0] root;
    logic [PpnWidth-1:0] ppn;
    logic bad;
  } model_entry_t;

  typedef struct {
    logic valid;
    logic checked;
    logic hit;
    int unsigned level;
    logic [PpnWidth-1:0] ppn;
    logic [WalkerIndexWidth-1:0] walker;
    logic parity_event;
    wren_pwc_stage_e stage;
    int unsigned may_level[$];
    logic [PpnWidth-1:0] may_ppn[$];
    logic may_global[$];
  } expect_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;

  logic req_valid;
  logic req_ready;
  wren_pwc_req_t req;
  logic rsp_valid;
  wren_pwc_rsp_t rsp;
  logic fill_valid;
  logic fill_ready;
  wren_pwc_fill_t fill;
  logic inv_valid;
  wren_inv_op_t inv;
  logic inv_done;
  logic inject;
  logic inject_done;
  wren_err_t err_parity;
  logic hit_s_event;
  logic hit_g_event;

  wren_pwc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i(req),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .fill_valid_i(fill_valid),
      .fill_ready_o(fill_ready),
      .fill_i(fill),
      .inv_valid_i(inv_valid),
      .inv_i(inv),
      .inv_done_o(inv_done),
      .inject_i(inject),
      .inject_done_o(inject_done),
      .err_parity_o(err_parity),
      .hit_s_event_o(hit_s_event),
      .hit_g_event_o(hit_g_event)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Reference state
  model_entry_t model[2][$];
  logic exact[2];
  int unsigned capacity[2];
  int unsigned lookups;
  int unsigned hits;
  int unsigned parity_events;
  int unsigned evictions;
  logic inject_armed;
  logic unread_events_allowed;
  int unsigned unread_events;

  function automatic void fail(string message);
    $display("  cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic logic [VpnWidth-1:0] above(int unsigned level);
    return ~((VpnWidth'(1) << (9 * (level + 1))) - 1);
  endfunction

  // Lookup match, from the walk cache rules
  function automatic logic lookup_matches(model_entry_t entry, wren_pwc_req_t request);
    logic match;
    match = entry.mode == request.mode && entry.guest == request.guest
        && entry.root == request.root && ((entry.vpn ^ request.vpn) & above(entry.level)) == 0;
    if (request.stage == PwcStageS) begin
      match &= entry.global_map || entry.asid == request.asid;
      match &= !request.guest || entry.vmid == request.vmid;
    end else begin
      match &= entry.vmid == request.vmid;
    end
    return match;
  endfunction

  // Invalidation match, from the fence rules
  function automatic logic inv_matches(model_entry_t entry, wren_pwc_stage_e stage,
                                       wren_inv_op_t op);
    logic addr_ok;
    logic asid_ok;
    addr_ok = !op.use_addr || ((entry.vpn ^ op.vpn) & above(entry.level)) == 0;
    asid_ok = !op.use_id || (!entry.global_map && entry.asid == op.asid);
    if (op.full) begin
      return 1'b1;
    end
    case (op.kind)
      FenceSfenceVma: return stage == PwcStageS && !entry.guest && addr_ok && asid_ok;
      FenceHfenceVvma:
      return stage == PwcStageS && entry.guest && entry.vmid == op.vmid && addr_ok && asid_ok;
      FenceHfenceGvma:
      return (stage == PwcStageG || entry.guest) && (!op.use_id || entry.vmid == op.vmid);
      default: return 1'b0;
    endcase
  endfunction

  function automatic model_entry_t entry_of(wren_pwc_fill_t request);
    model_entry_t entry;
    entry.mode = request.mode;
    entry.guest = request.guest;
    entry.global_map = request.global_map;
    entry.level = 32'(request.level);
    entry.vpn = request.vpn & above(32'(request.level));
    entry.asid = (request.stage == PwcStageS && !request.global_map) ? request.asid : '0;
    entry.vmid = (request.stage == PwcStageG || request.guest) ? request.vmid : '0;
    entry.root = request.root;
    entry.ppn = request.ppn;
    entry.bad = 1'b0;
    return entry;
  endfunction

  function automatic logic same_tag(model_entry_t a, model_entry_t b);
    return a.mode == b.mode && a.guest == b.guest && a.global_map == b.global_map
        && a.level == b.level && a.vpn == b.vpn && a.asid == b.asid && a.vmid == b.vmid
        && a.root == b.root;
  endfunction

  // Step the reference at each edge
  // The walk cache registers its lookup and fill ports, so the reference applies each
  // request one edge after it is offered. A fill is also dropped by an invalidation in the
  // cycle it is offered.
  expect_t pending;
  logic lookup_valid_d;
  wren_pwc_req_t lookup_d;
  logic fill_valid_d;
  wren_pwc_fill_t fill_d;
  logic fill_cleared_d;

  always @(posedge clk or negedge rst_n) begin
    expect_t next;
    int unsigned stage;
    int unsigned best;
    int unsigned found;
    model_entry_t entry;
    logic cancelled;
    if (!rst_n) begin
      model[0].delete();
      model[1].delete();
      exact[0] = 1'b1;
      exact[1] = 1'b1;
      pending.valid = 1'b0;
      inject_armed = 1'b0;
      lookup_valid_d = 1'b0;
      fill_valid_d = 1'b0;
      fill_cleared_d = 1'b0;
    end else begin
      // Check last cycle's lookup
      if (rsp_valid != pending.valid) begin
        fail($sformatf("response valid %b, expected %b", rsp_valid, pending.valid));
      end
      if (inv_done != $past(inv_valid)) begin
        fail("invalidation done did not follow one cycle later");
      end
      if (!req_ready || !fill_ready) begin
        fail("ready dropped");
      end
      if (pending.valid) begin
        if (rsp.walker != pending.walker) begin
          fail("response walker differs");
        end
        if (pending.checked) begin
          // Entries that tie at the deepest level are all acceptable
          found = 0;
          foreach (pending.may_level[i]) begin
            if (pending.may_level[i] == pending.level && pending.may_ppn[i] == rsp.ppn
                && pending.may_global[i] == rsp.global_map) begin
              found = 1;
            end
          end
          if (rsp.hit != pending.hit || (pending.hit && (32'(rsp.level) != pending.level
              || found == 0))) begin
            fail($sformatf(
                 "lookup: hit %b level %0d ppn %h global %b, expected %b %0d %h",
                 rsp.hit,
                 rsp.level,
                 rsp.ppn,
                 rsp.global_map,
                 pending.hit,
                 pending.level,
                 pending.ppn
                 ));
          end
          if (err_parity.valid != pending.parity_event) begin
            fail($sformatf("parity event %b, expected %b", err_parity.valid, pending.parity_event));
          end
        end else if (rsp.hit) begin
          // Without exactness the answer must still be a live matching entry
          found = 0;
          foreach (pending.may_level[i]) begin
            if (pending.may_level[i] == 32'(rsp.level) && pending.may_ppn[i] == rsp.ppn
                && pending.may_global[i] == rsp.global_map) begin
              found = 1;
            end
          end
          if (found == 0) begin
            fail($sformatf("hit level %0d ppn %h is not a live matching entry", rsp.level, rsp.ppn
                 ));
          end
        end
        if (err_parity.valid && err_parity.severity != SevCorrected) begin
          fail("parity event is not corrected");
        end
        if ((hit_s_event || hit_g_event) != rsp.hit
            || (rsp.hit && hit_g_event != (pending.stage == PwcStageG))) begin
          fail("hit event does not match the response");
        end
        hits += rsp.hit ? 1 : 0;
      end else if (err_parity.valid && unread_events_allowed) begin
        unread_events++;
      end else if (err_parity.valid || hit_s_event || hit_g_event) begin
        fail("event without a lookup");
      end

      // Predict the lookup registered at the last edge
      next.valid = lookup_valid_d;
      next.walker = lookup_d.walker;
      next.stage = lookup_d.stage;
      next.parity_event = 1'b0;
      next.hit = 1'b0;
      next.level = 0;
      next.ppn = '0;
      next.may_level.delete();
      next.may_ppn.delete();
      next.may_global.delete();
      stage = int'(lookup_d.stage);
      next.checked = exact[stage];
      if (lookup_valid_d) begin
        lookups++;
        best = 99;
        foreach (model[stage][i]) begin
          logic live;
          live = lookup_matches(model[stage][i], lookup_d) &&
              !(inv_valid && inv_matches(model[stage][i], lookup_d.stage, inv));
          if (live && !model[stage][i].bad) begin
            next.may_level.push_back(model[stage][i].level);
            next.may_ppn.push_back(model[stage][i].ppn);
            next.may_global.push_back(model[stage][i].global_map);
          end
          if (lookup_matches(model[stage][i], lookup_d) && model[stage][i].bad) begin
            next.parity_event = 1'b1;
          end else if (live && model[stage][i].level < best) begin
            best = model[stage][i].level;
            next.hit = 1'b1;
            next.level = best;
            next.ppn = model[stage][i].ppn;
          end
        end
        // Bad entries that matched are dropped
        for (int i = model[stage].size() - 1; i >= 0; i--) begin
          if (lookup_matches(model[stage][i], lookup_d) && model[stage][i].bad) begin
            model[stage].delete(i);
          end
        end
      end
      pending = next;

      // Apply the invalidation
      if (inv_valid) begin
        for (int unsigned s = 0; s < 2; s++) begin
          for (int i = model[s].size() - 1; i >= 0; i--) begin
            if (inv_matches(model[s][i], wren_pwc_stage_e'(s), inv)) begin
              model[s].delete(i);
            end
          end
          if (inv.full) begin
            exact[s] = 1'b1;
          end
        end
      end

      // Apply the fill registered at the last edge
      if (fill_valid_d) begin
        stage = int'(fill_d.stage);
        entry = entry_of(fill_d);
        entry.bad = inject && !inject_armed;
        if (inject && !inject_armed) begin
          inject_armed = 1'b1;
        end
        cancelled = fill_cleared_d || (inv_valid && inv_matches(entry, fill_d.stage, inv));
        found = 0;
        foreach (model[stage][i]) begin
          if (!cancelled && same_tag(model[stage][i], entry)) begin
            model[stage][i] = entry;
            found = 1;
          end
        end
        if (!cancelled && found == 0) begin
          if (model[stage].size() >= capacity[stage]) begin
            exact[stage] = 1'b0;
            evictions++;
          end
          model[stage].push_back(entry);
        end
      end
      if (!inject) begin
        inject_armed = 1'b0;
      end

      // Register this cycle's lookup and fill
      lookup_valid_d = req_valid;
      lookup_d = req;
      fill_valid_d = fill_valid;
      fill_d = fill;
      fill_cleared_d = inv_valid && inv_matches(entry_of(fill), fill.stage, inv);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Stimulus pools, small so that contexts and prefixes collide
  function automatic logic [AsidWidth-1:0] pick_asid();
    return AsidWidth'($urandom_range(2) + 1);
  endfunction

  function automatic logic [VmidWidth-1:0] pick_vmid();
    return VmidWidth'($urandom_range(1) + 5);
  endfunction

  function automatic logic [PpnWidth-1:0] pick_root();
    return PpnWidth'(32'($urandom_range(1) + 1) << 8);
  endfunction

  function automatic logic [VpnWidth-1:0] pick_vpn();
    logic [VpnWidth-1:0] vpn;
    vpn = '0;
    vpn[8:0] = 9'($urandom);
    vpn[17:9] = 9'($urandom_range(2));
    vpn[26:18] = 9'($urandom_range(2));
    vpn[35:27] = 9'($urandom_range(1));
    return vpn;
  endfunction

  function automatic wren_pwc_fill_t random_fill();
    wren_pwc_fill_t request;
    request.stage = ($urandom_range(2) == 0) ? PwcStageG : PwcStageS;
    request.mode = ($urandom_range(1) == 0) ? ModeSv39 : ModeSv48;
    request.guest = (request.stage == PwcStageG) || ($urandom_range(1) == 0);
    request.global_map = request.stage == PwcStageS && $urandom_range(4) == 0;
    request.level = LevelWidth'($urandom_range(request.mode == ModeSv48 ? 2 : 1));
    request.vpn = pick_vpn();
    request.asid = pick_asid();
    request.vmid = pick_vmid();
    request.root = pick_root();
    request.ppn = PpnWidth'({$urandom, $urandom});
    return request;
  endfunction

  // Lookup near a live entry, or anywhere
  function automatic wren_pwc_req_t random_lookup();
    wren_pwc_req_t request;
    int unsigned   stage;
    request.walker = WalkerIndexWidth'($urandom);
    request.stage = ($urandom_range(2) == 0) ? PwcStageG : PwcStageS;
    stage = int'(request.stage);
    request.mode = ($urandom_range(1) == 0) ? ModeSv39 : ModeSv48;
    request.guest = (request.stage == PwcStageG) || ($urandom_range(1) == 0);
    request.vpn = pick_vpn();
    request.asid = pick_asid();
    request.vmid = pick_vmid();
    request.root = pick_root();
    if (model[stage].size() != 0 && $urandom_range(3) != 0) begin
      model_entry_t entry;
      entry = model[stage][$urandom_range(model[stage].size()-1)];
      request.mode = entry.mode;
      request.guest = entry.guest;
      request.root = entry.root;
      request.vmid = entry.vmid;
      if (!entry.global_map || $urandom_range(1) == 0) begin
        request.asid = entry.asid;
      end
      request.vpn = (entry.vpn & above(entry.level)) | (pick_vpn() & ~above(entry.level));
    end
    return request;
  endfunction

  function automatic wren_inv_op_t random_inv();
    wren_inv_op_t op;
    int unsigned  pick;
    pick = $urandom_range(99);
    op.kind = wren_fence_e'($urandom_range(2));
    op.use_addr = $urandom_range(1) == 0;
    op.use_id = $urandom_range(1) == 0;
    op.full = pick < 5;
    op.vpn = pick_vpn();
    op.asid = pick_asid();
    op.vmid = pick_vmid();
    return op;
  endfunction

  task automatic idle_inputs();
    req_valid  = 1'b0;
    fill_valid = 1'b0;
    inv_valid  = 1'b0;
  endtask

  task automatic finish_test(string name, int unsigned errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  task automatic full_clear();
    @(negedge clk);
    idle_inputs();
    inv_valid = 1'b1;
    inv.full  = 1'b1;
    inv.kind  = FenceSfenceVma;
    @(negedge clk);
    inv_valid = 1'b0;
  endtask

  // Random lookups, fills and invalidations in one run
  task automatic test_random(string name, int unsigned cycles, int unsigned fill_percent,
                             int unsigned inv_percent, logic with_resets);
    int unsigned errors_at_start;
    errors_at_start = errors;
    $display("RUN: %s", name);
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      req_valid = $urandom_range(99) < 60;
      req = random_lookup();
      fill_valid = $urandom_range(99) < fill_percent;
      fill = random_fill();
      inv_valid = $urandom_range(999) < inv_percent;
      inv = random_inv();
      if (with_resets && step % 3000 == 2999) begin
        rst_n = 1'b0;
        idle_inputs();
        @(negedge clk);
        rst_n = 1'b1;
        // Look up in the first cycle after reset
        req_valid = 1'b1;
        req = random_lookup();
      end
      if (step % 5000 == 4999) begin
        $display("  step %0d: %0d lookups, %0d hits, exact %b%b, %0d evictions", step + 1, lookups,
                 hits, exact[0], exact[1], evictions);
      end
    end
    idle_inputs();
    full_clear();
    finish_test(name, errors_at_start);
  endtask

  // Deepest entry wins, and a shallower one answers once it is gone
  task automatic test_deepest();
    int unsigned errors_at_start;
    int unsigned hits_at_start;
    wren_pwc_fill_t base;
    errors_at_start = errors;
    hits_at_start   = hits;
    $display("RUN: deepest entry, then shallower after an address fence");
    base = random_fill();
    base.stage = PwcStageS;
    base.mode = ModeSv48;
    base.guest = 1'b0;
    base.global_map = 1'b0;
    for (int level = 2; level >= 0; level--) begin
      @(negedge clk);
      fill_valid = 1'b1;
      fill = base;
      fill.level = LevelWidth'(level);
      fill.ppn = PpnWidth'(32'h1000 + level);
    end
    @(negedge clk);
    fill_valid = 1'b0;
    req_valid = 1'b1;
    req.walker = 2'd1;
    req.stage = PwcStageS;
    req.mode = ModeSv48;
    req.guest = 1'b0;
    req.vpn = base.vpn;
    req.asid = base.asid;
    req.vmid = base.vmid;
    req.root = base.root;
    @(negedge clk);
    req_valid = 1'b0;
    @(negedge clk);
    // Fence the address, which drops every entry on its path
    inv_valid = 1'b1;
    inv.kind = FenceSfenceVma;
    inv.full = 1'b0;
    inv.use_addr = 1'b1;
    inv.use_id = 1'b0;
    inv.vpn = base.vpn;
    @(negedge clk);
    inv_valid = 1'b0;
    req_valid = 1'b1;
    @(negedge clk);
    req_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (hits != hits_at_start + 1) begin
      fail("expected exactly one hit");
    end
    finish_test("deepest_entry", errors_at_start);
  endtask

  // Inject a parity error and see the lookup fall back a level
  task automatic test_parity();
    int unsigned errors_at_start;
    wren_pwc_fill_t base;
    int unsigned events;
    errors_at_start = errors;
    events = 0;
    $display("RUN: parity injection");
    full_clear();
    for (int unsigned trial = 0; trial < 20; trial++) begin
      base = random_fill();
      base.mode = ModeSv48;
      base.level = 2'd2;
      @(negedge clk);
      fill_valid = 1'b1;
      fill = base;
      @(negedge clk);
      fill.level = 2'd0;
      fill.ppn   = fill.ppn + 1;
      // Corrupt the deeper fill as it is written, and look up as the fault appears
      @(negedge clk);
      fill_valid = 1'b0;
      inject = 1'b1;
      req_valid = 1'b1;
      req.walker = 2'd2;
      req.stage = base.stage;
      req.mode = base.mode;
      req.guest = base.guest;
      req.vpn = base.vpn;
      req.asid = base.asid;
      req.vmid = base.vmid;
      req.root = base.root;
      @(negedge clk);
      if (!inject_done) begin
        fail("injection not acknowledged");
      end
      inject = 1'b0;
      req_valid = 1'b0;
      @(negedge clk);
      events += err_parity.valid ? 1 : 0;
      @(negedge clk);
    end
    if (events != 20) begin
      fail($sformatf("%0d parity events for 20 injections", events));
    end
    finish_test("parity_injection", errors_at_start);
  endtask

  // Inject past a cancelled fill into an entry that no lookup reads
  task automatic test_inject_unread();
    int unsigned errors_at_start;
    wren_pwc_fill_t base;
    int unsigned done_pulses;
    errors_at_start = errors;
    done_pulses = 0;
    $display("RUN: injection into an unread entry, past a cancelled fill");
    full_clear();
    base = random_fill();
    base.stage = PwcStageG;
    base.mode = ModeSv39;
    base.guest = 1'b1;
    base.global_map = 1'b0;
    base.level = 2'd1;
    @(negedge clk);
    fill_valid = 1'b1;
    fill = base;
    @(negedge clk);
    fill.stage = PwcStageS;
    fill.guest = 1'b0;

    // Arm as an SFENCE.VMA of every address space cancels that fill in its write cycle
    @(negedge clk);
    unread_events_allowed = 1'b1;
    unread_events = 0;
    inject = 1'b1;
    fill_valid = 1'b0;
    inv_valid = 1'b1;
    inv.kind = FenceSfenceVma;
    inv.full = 1'b0;
    inv.use_addr = 1'b0;
    inv.use_id = 1'b0;
    @(negedge clk);
    inv_valid = 1'b0;
    done_pulses += inject_done ? 1 : 0;

    // The G-stage entry takes the fault, found without a lookup
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      done_pulses += inject_done ? 1 : 0;
      if (inject_done) inject = 1'b0;
    end
    inject = 1'b0;
    repeat (4) @(negedge clk);
    if (done_pulses != 1) fail($sformatf("%0d injection done pulses, expected 1", done_pulses));
    if (unread_events != 1) fail($sformatf("%0d parity events, expected 1", unread_events));
    unread_events_allowed = 1'b0;
    full_clear();
    @(negedge clk);
    finish_test("injection into an unread entry", errors_at_start);
  endtask

  // A recently used entry survives the next eviction
  task automatic test_replacement();
    int unsigned errors_at_start;
    wren_pwc_fill_t base;
    int unsigned hits_at_start;
    errors_at_start = errors;
    $display("RUN: replacement keeps a recently used entry");
    full_clear();
    base = random_fill();
    base.stage = PwcStageG;
    base.mode = ModeSv39;
    base.level = 2'd1;
    for (int unsigned entry = 0; entry < capacity[1]; entry++) begin
      @(negedge clk);
      fill_valid = 1'b1;
      fill = base;
      fill.vpn[26:18] = 9'(entry);
      fill.ppn = PpnWidth'(entry + 100);
    end
    @(negedge clk);
    fill_valid = 1'b0;
    hits_at_start = hits;
    req_valid = 1'b1;
    req.walker = 2'd3;
    req.stage = PwcStageG;
    req.mode = base.mode;
    req.guest = base.guest;
    req.vpn = base.vpn;
    req.vpn[26:18] = 9'd0;
    req.asid = base.asid;
    req.vmid = base.vmid;
    req.root = base.root;
    @(negedge clk);
    req_valid = 1'b0;
    fill_valid = 1'b1;
    fill.vpn[26:18] = 9'(capacity[1]);
    @(negedge clk);
    fill_valid = 1'b0;
    req_valid  = 1'b1;
    @(negedge clk);
    req_valid = 1'b0;
    repeat (2) @(negedge clk);
    if (hits != hits_at_start + 2) begin
      fail("recently used entry was evicted");
    end
    finish_test("replacement", errors_at_start);
  endtask

  // Sequence
  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    lookups = 0;
    hits = 0;
    parity_events = 0;
    evictions = 0;
    capacity[0] = Cfg.pwc_s_entries;
    capacity[1] = Cfg.pwc_g_entries;
    inject = 1'b0;
    unread_events_allowed = 1'b0;
    unread_events = 0;
    idle_inputs();
    req   = '0;
    fill  = '0;
    inv   = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Look up in the first cycle after reset
    req_valid = 1'b1;
    req = random_lookup();
    @(negedge clk);
    req_valid = 1'b0;

    test_deepest();
    test_parity();
    test_inject_unread();
    test_replacement();
    test_random("random_within_capacity", 20000, 3, 8, 1'b0);
    test_random("random_with_eviction", 20000, 30, 4, 1'b0);
    test_random("random_with_resets", 15000, 10, 6, 1'b1);

    $display("  %0d lookups, %0d hits, %0d evictions", lookups, hits, evictions);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
