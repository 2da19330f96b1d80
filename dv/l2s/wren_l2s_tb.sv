// L2 slice and miss tracker testbench

`ifndef WREN_L2S_CFG
`define WREN_L2S_CFG WrenCfgDefault
`endif

module wren_l2s_tb;
  import wren_pkg::*;

  localparam wren_cfg_t Cfg = `WREN_L2S_CFG;
  localparam int unsigned MaxCycles = 600000;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned HitCycles = 5;
  localparam int unsigned NumContexts = 3;
  localparam int unsigned NumRegions = 48;
  localparam int unsigned MaxWalks = 4;
  localparam int unsigned MaxInFlight = 96;
  localparam int unsigned MergeLoads = (Cfg.mtq_entries >= 3) ? 4 : Cfg.mtq_entries + 1;
  localparam int unsigned MissBits = TileWidth + 1 + MissIndexWidth;
  localparam int unsigned Misses = 1 << MissBits;
  localparam int unsigned RemoteCap = Cfg.mtq_entries / Cfg.num_tiles;
  localparam int unsigned LocalCap = Cfg.mtq_entries - (Cfg.num_tiles - 1) * RemoteCap;
  localparam logic [AsidWidth-1:0] AsidA = 16'd1;
  localparam logic [AsidWidth-1:0] AsidB = 16'd2;
  localparam logic [VmidWidth-1:0] GuestVmid = 14'd5;
  localparam logic [PpnWidth-1:0] VsBarePpn = 44'h60000;
  localparam logic [PpnWidth-1:0] GBareFlip = 44'h8000000;

  // Page-table model
  typedef struct {
    logic [PpnWidth-1:0] ppn;
    wren_size_e size;
    logic r;
    logic w;
    logic x;
    logic u;
    logic gw;
    logic gx;
    int end_epoch;
  } version_t;

  typedef struct {
    int ctx;
    logic [VpnWidth-1:0] base;
    wren_size_e size;
    int span;
  } region_t;

  typedef struct {
    wren_l2_req_t req;
    int region;
    longint issue_cycle;
  } pending_t;

  typedef struct {
    wren_walk_req_t walk;
    int start_epoch;
    longint done_cycle;
    bit nofill;
    bit on_reserve;
  } walk_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int passed;
  int failed;

  // Slice ports
  logic local_req_valid;
  logic local_req_ready;
  wren_l2_req_t local_req;
  logic ring_req_valid;
  wren_l2_req_t ring_req;
  logic rsp_valid;
  logic rsp_ready;
  wren_l2_rsp_t rsp;
  logic fill_valid;
  logic fill_ready;
  wren_l2_fill_t fill;
  logic glookup_valid;
  logic glookup_ready;
  wren_glookup_req_t glookup;
  logic glookup_rsp_valid;
  wren_glookup_rsp_t glookup_rsp;
  logic clean_valid;
  logic clean_ready;
  wren_l2_clean_t clean;
  logic clean_done;
  logic [EpochWidth-1:0] epoch;
  logic epoch_valid;
  wren_ctrl_t ctrl;
  logic inject_single;
  logic inject_double;
  logic [1:0] inject_done;
  wren_err_t err_single;
  wren_err_t err_double;
  wren_err_t err_admit_ring;
  wren_err_t err_admit_local;

  // Private interface
  logic resv_take;
  logic resv_return;
  logic resv_avail;
  logic outcome_valid;
  wren_walk_req_t outcome;
  logic outcome_replay;
  logic outcome_hold;
  logic outcome_hit;
  logic replay_valid;
  logic replay_ready;
  logic [MtqIndexWidth-1:0] replay_entry;
  wren_l2_req_t replay_req;
  logic answer_valid;
  logic answer_ready;
  wren_l2_rsp_t answer;

  // Walker ports
  logic merge_event;
  logic walk_valid;
  logic walk_ready;
  wren_walk_req_t walk;
  logic walk_requeued;
  logic reserve_valid;
  logic reserve_ready;
  wren_walk_req_t reserve;
  logic walk_rsp_valid;

  // Held walk and its tagged answers
  logic hold_valid;
  wren_requester_t hold_requester;
  logic held_valid;
  logic [HoldCountWidth-1:0] held_count;
  logic [EpochWidth-1:0] held_epoch;
  bit expect_tags;
  int tagged_responses;
  int held_reports;
  int held_reported_count;
  int held_reported_epoch;
  wren_walk_rsp_t walk_rsp;

  // Model state
  region_t regions[NumRegions];
  version_t history[NumRegions][$];
  bit dirty[NumRegions];
  int walks_per_region[NumRegions];
  pending_t pending[int];
  longint answered_at[int];
  wren_l2_req_t local_queue[$];
  wren_l2_req_t ring_queue[$];
  wren_l2_fill_t fill_queue[$];
  walk_t walks[$];
  int tile_epoch;
  bit cleaning;
  int total_walks;
  int responses;
  int err_single_count;
  int err_double_count;
  int err_admit_count;
  wren_err_t last_admit_err;
  wren_err_t last_ring_admit_err;
  wren_err_t last_local_admit_err;
  int admit_pairs;
  int inject_done_count[2];
  int next_requester;
  longint last_local_handshake;
  longint last_rsp_cycle;
  int last_rsp_id;
  int last_sent_id;
  bit directed;
  bit arm_single;
  bit arm_double;

  // Traffic knobs, in percent
  int request_rate;
  int rsp_ready_rate;
  int walk_ready_rate;
  int fill_rate;
  int walk_latency_min;
  int walk_latency_max;
  int leaf_rate;
  int invalid_rate;
  bit walker_stalled;
  wren_fault_e answered_fault[int];

  // Walks of the reserve walker that a mark sends back to the tracker
  int requeue_rate;
  int requeues;
  bit requeued_entry[int];
  bit requeue_target_valid;
  logic [VpnWidth-1:0] requeue_target;
  bit walk_gate_valid;
  logic [VpnWidth-1:0] walk_gate;
  int reserve_ready_rate;

  wren_glookup_rsp_t glookup_seen[$];
  longint fill_cycles[$];

  // Slice and tracker
  wren_l2s #(
      .Cfg(Cfg)
  ) u_l2s (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .local_req_valid_i  (local_req_valid),
      .local_req_ready_o  (local_req_ready),
      .local_req_i        (local_req),
      .ring_req_valid_i   (ring_req_valid),
      .ring_req_i         (ring_req),
      .rsp_valid_o        (rsp_valid),
      .rsp_ready_i        (rsp_ready),
      .rsp_o              (rsp),
      .fill_valid_i       (fill_valid),
      .fill_ready_o       (fill_ready),
      .fill_i             (fill),
      .glookup_valid_i    (glookup_valid),
      .glookup_ready_o    (glookup_ready),
      .glookup_i          (glookup),
      .glookup_rsp_valid_o(glookup_rsp_valid),
      .glookup_rsp_o      (glookup_rsp),
      .clean_valid_i      (clean_valid),
      .clean_ready_o      (clean_ready),
      .clean_i            (clean),
      .clean_done_o       (clean_done),
      .epoch_i            (epoch),
      .epoch_valid_i      (epoch_valid),
      .tile_id_i          (3'd0),
      .ctrl_i             (ctrl),
      .inject_single_i    (inject_single),
      .inject_double_i    (inject_double),
      .inject_done_o      (inject_done),
      .err_single_o       (err_single),
      .err_double_o       (err_double),
      .err_admit_ring_o   (err_admit_ring),
      .err_admit_local_o  (err_admit_local),
      .resv_take_o        (resv_take),
      .resv_return_o      (resv_return),
      .resv_avail_i       (resv_avail),
      .outcome_valid_o    (outcome_valid),
      .outcome_o          (outcome),
      .outcome_replay_o   (outcome_replay),
      .outcome_hold_o     (outcome_hold),
      .outcome_hit_o      (outcome_hit),
      .replay_valid_i     (replay_valid),
      .replay_ready_o     (replay_ready),
      .replay_entry_i     (replay_entry),
      .replay_req_i       (replay_req),
      .answer_valid_i     (answer_valid),
      .answer_ready_o     (answer_ready),
      .answer_i           (answer)
  );

  wren_mtq #(
      .Cfg(Cfg)
  ) u_mtq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .epoch_i         (epoch),
      .epoch_valid_i   (epoch_valid),
      .resv_take_i     (resv_take),
      .resv_return_i   (resv_return),
      .resv_avail_o    (resv_avail),
      .outcome_valid_i (outcome_valid),
      .outcome_i       (outcome),
      .outcome_replay_i(outcome_replay),
      .outcome_hold_i  (outcome_hold),
      .outcome_hit_i   (outcome_hit),
      .replay_valid_o  (replay_valid),
      .replay_ready_i  (replay_ready),
      .replay_entry_o  (replay_entry),
      .replay_req_o    (replay_req),
      .answer_valid_o  (answer_valid),
      .answer_ready_i  (answer_ready),
      .answer_o        (answer),
      .walk_valid_o    (walk_valid),
      .walk_ready_i    (walk_ready),
      .walk_o          (walk),
      .walk_requeued_o (walk_requeued),
      .reserve_valid_o (reserve_valid),
      .reserve_ready_i (reserve_ready),
      .reserve_o       (reserve),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_i      (walk_rsp),
      .hold_valid_i    (hold_valid),
      .hold_requester_i(hold_requester),
      .held_valid_o    (held_valid),
      .held_count_o    (held_count),
      .held_epoch_o    (held_epoch),
      .merge_event_o   (merge_event)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((cycle % 5000) == 0) begin
      progress($sformatf(
               "%0d in flight, %0d answered, tile epoch %0d", pending.size(), responses, tile_epoch
               ));
    end
    if (cycle > MaxCycles) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  assign epoch = EpochWidth'(tile_epoch);

  // Count the walks dispatched between a miss taking its own entry and its dispatch. With
  // oldest-first dispatch only the other entries of the MTQ can go ahead of it.
  int unsigned dispatches = 0;
  int unsigned dispatch_wait_max = 0;
  int unsigned queued_at[wren_requester_t];

  bit reserve_held = 1'b0;
  bit requeued_waiting = 1'b0;

  // A requeued entry goes to a walker again and is not counted twice
  function automatic void count_dispatch(wren_walk_req_t started);
    if (queued_at.exists(started.req.requester)) begin
      int unsigned waited;
      waited = dispatches - queued_at[started.req.requester];
      if (waited > dispatch_wait_max) dispatch_wait_max = waited;
      check(waited <= Cfg.mtq_entries - 1, $sformatf(
            "miss dispatched after %0d other walks, more than the other %0d entries", waited,
            Cfg.mtq_entries - 1));
      queued_at.delete(started.req.requester);
    end
    dispatches++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_at.delete();
      reserve_held <= 1'b0;
      requeued_waiting <= 1'b0;
    end else begin
      if (walk_valid && walk_ready && !walk_requeued) begin
        count_dispatch(walk);
      end
      if (reserve_valid && reserve_ready) begin
        count_dispatch(reserve);
      end
      if (outcome_valid && !outcome_hold && !outcome_hit && !merge_event) begin
        queued_at[outcome.req.requester] = dispatches;
      end

      // Load the reserve port only while a requeued entry waits in the walk register
      if (reserve_valid && !reserve_held && !requeued_waiting) begin
        check(0, "reserve port loaded with no requeued entry waiting in the walk register");
      end
      reserve_held <= reserve_valid && !reserve_ready;
      requeued_waiting <= walk_valid && walk_requeued && !walk_ready;
    end
  end

  // Print progress at once
  function automatic void progress(string msg);
    $display("[%0d] %s", cycle, msg);
    $fflush();
  endfunction

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) begin
        $display("[%0d] FAIL %s", cycle, what);
      end
    end
  endfunction

  // Build the region pool
  function automatic void build_regions();
    for (int i = 0; i < NumRegions; i++) begin
      regions[i].ctx = i % NumContexts;
      if ((i % 8) == 7) begin
        regions[i].size = Size2M;
        regions[i].span = 512;
        regions[i].base = VpnWidth'((64 + i) << 9);
      end else begin
        regions[i].size = Size4K;
        regions[i].span = 1;
        regions[i].base = VpnWidth'(32'h1000 + i * 37);
      end
      history[i].delete();
      history[i].push_back(random_version(regions[i].size));
      dirty[i] = $urandom_range(1, 0);
      walks_per_region[i] = 0;
    end
  endfunction

  function automatic version_t random_version(wren_size_e size);
    version_t version;
    version.ppn = PpnWidth'({$urandom(), $urandom()}) & ~PpnWidth'(size == Size2M ? 9'h1ff : 0);
    version.size = size;
    version.w = $urandom_range(99) < 70;
    version.r = version.w || ($urandom_range(99) < 85);
    version.x = !version.r || ($urandom_range(99) < 50);
    if ((invalid_rate != 0) && ($urandom_range(99) < invalid_rate)) begin
      version.r = 1'b0;
      version.w = 1'b0;
      version.x = 1'b0;
    end
    version.u = $urandom_range(99) < 50;
    version.gw = $urandom_range(99) < 85;
    version.gx = $urandom_range(99) < 85;
    version.end_epoch = -1;
    return version;
  endfunction

  // Context of a region
  function automatic logic ctx_virt(int ctx);
    return ctx == 2;
  endfunction

  function automatic logic [AsidWidth-1:0] ctx_asid(int ctx);
    return (ctx == 1) ? AsidB : AsidA;
  endfunction

  // Find the region a request or fill names
  function automatic int find_region(logic [VpnWidth-1:0] vpn, logic virt,
                                     logic [AsidWidth-1:0] asid);
    for (int i = 0; i < NumRegions; i++) begin
      if ((ctx_virt(
              regions[i].ctx
          ) == virt) && (ctx_asid(
              regions[i].ctx
          ) == asid) && (vpn >= regions[i].base) &&
              (vpn < regions[i].base + VpnWidth'(regions[i].span))) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Permission rules of the privileged specification, for MXR clear
  function automatic void model_check(version_t version, logic virt, wren_needs_t needs,
                                      output bit s1_ok, output bit s2_ok);
    bit allowed;
    bit priv_ok;
    case (needs.access)
      AccLoad:  allowed = version.r;
      AccStore: allowed = version.w;
      default:  allowed = version.x;
    endcase
    if (needs.priv == PrivU) begin
      priv_ok = version.u;
    end else begin
      priv_ok = !version.u || ((virt ? needs.vs_sum : needs.sum) && (needs.access != AccExec));
    end
    s1_ok = allowed && priv_ok;
    case (needs.access)
      AccLoad:  s2_ok = 1'b1;
      AccStore: s2_ok = version.gw;
      default:  s2_ok = version.gx;
    endcase
    s2_ok |= !virt;
  endfunction

  // Translation a version gives for one 4 KiB page
  function automatic wren_xlate_t model_xlate(int region, version_t version,
                                              logic [VpnWidth-1:0] vpn, logic d);
    wren_xlate_t xlate;
    logic virt;
    virt = ctx_virt(regions[region].ctx);
    xlate = '0;
    xlate.vs_size = version.size;
    if (virt) begin
      // Guest memory is mapped with 4 KiB G-stage pages
      xlate.size = Size4K;
      xlate.ppn  = version.ppn + PpnWidth'(vpn - regions[region].base);
      xlate.s2   = '{r: 1'b1, w: version.gw, x: version.gx, u: 1'b1, d: 1'b1};
    end else begin
      xlate.size = version.size;
      xlate.ppn = version.ppn;
      xlate.s2_bare = 1'b1;
    end
    xlate.s1 = '{r: version.r, w: version.w, x: version.x, u: version.u, d: d};
    return xlate;
  endfunction

  // Translation under the request's stage modes. With vsatp Bare the G stage maps the guest page
  // to VsBarePpn onwards, and with hgatp Bare the host page differs from the G-stage one.
  function automatic wren_xlate_t mode_xlate(wren_l2_req_t req, wren_xlate_t xlate);
    wren_xlate_t moded;
    moded = xlate;
    if (req.stage1.mode == ModeBare) begin
      moded.ppn = VsBarePpn + PpnWidth'(req.vpn);
      moded.size = Size4K;
      moded.vs_size = Size4K;
      moded.global_map = 1'b0;
      moded.s1_bare = 1'b1;
      moded.s1 = '0;
    end
    if (req.needs.virt && (req.stage2.mode == ModeBare)) begin
      moded.ppn = moded.ppn ^ GBareFlip;
      moded.s2_bare = 1'b1;
      moded.s2 = '0;
    end
    return moded;
  endfunction

  // Stage checks that a bare stage skips
  function automatic void mode_check(wren_l2_req_t req, inout bit s1_ok, inout bit s2_ok);
    s1_ok |= req.stage1.mode == ModeBare;
    s2_ok |= req.needs.virt && (req.stage2.mode == ModeBare);
  endfunction

  // Judge a response against every version still legal at its epoch
  function automatic void judge(pending_t entry, wren_l2_rsp_t response);
    bit legal;
    bit s1_ok;
    bit s2_ok;
    wren_xlate_t expected;
    wren_l2_req_t req;
    req   = entry.req;
    legal = 0;
    check(response.issue_epoch == req.epoch, $sformatf(
          "issue epoch %0d for %0d", response.issue_epoch, req.epoch));
    check(!epoch_newer(req.epoch, response.epoch), $sformatf(
          "response epoch %0d older than request epoch %0d", response.epoch, req.epoch));
    check(int'(req.epoch) <= tile_epoch, $sformatf(
          "request of epoch %0d answered at tile epoch %0d", req.epoch, tile_epoch));
    for (int v = 0; v < history[entry.region].size(); v++) begin
      version_t version;
      version = history[entry.region][v];
      if ((version.end_epoch >= 0) && (int'(response.epoch) >= version.end_epoch)) begin
        continue;
      end
      model_check(version, req.needs.virt, req.needs, s1_ok, s2_ok);
      mode_check(req, s1_ok, s2_ok);
      expected = mode_xlate(req, model_xlate(entry.region, version, req.vpn, response.xlate.s1.d));
      unique case (response.fault)
        FaultNone: begin
          if (s1_ok && s2_ok && (response.xlate == expected) &&
              ((req.needs.access != AccStore) || response.xlate.s1_bare || response.xlate.s1.d))
          begin
            legal = 1;
          end
        end
        FaultPage: legal |= !s1_ok;
        FaultGuest: legal |= s1_ok && !s2_ok && (response.gpa == GpaWidth'({req.vpn, 12'h0}));
        default: legal |= 0;
      endcase
    end
    check(legal, $sformatf(
          "illegal response fault %0d ppn %h for vpn %h access %0d epoch %0d",
          response.fault,
          response.xlate.ppn,
          req.vpn,
          req.needs.access,
          response.epoch
          ));
  endfunction

  // Requester of an identifier. The low bits of the identifier name the miss and the high bits
  // its generation, so that identifiers in flight never name one miss twice.
  function automatic wren_requester_t to_requester(int id);
    logic [$bits(wren_requester_t)-1:0] bits;
    bits = {id[MissBits-1:0], id[MissBits+:GenWidth]};
    return wren_requester_t'(bits);
  endfunction

  function automatic int from_requester(wren_requester_t requester);
    logic [$bits(wren_requester_t)-1:0] bits;
    bits = requester;
    return int'({bits[GenWidth-1:0], bits[GenWidth+:MissBits]});
  endfunction

  // Whether any generation of an identifier's miss is outstanding
  function automatic bit miss_outstanding(int id);
    for (int gen = 0; gen < (1 << GenWidth); gen++) begin
      if (pending.exists((gen << MissBits) + (id % Misses))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Whether an identifier names an L1 miss entry that may send now, from another tile on the
  // ring or from this tile locally, with its tile under its admission cap
  function automatic bit requester_free(int id, int ring);
    wren_requester_t requester;
    int entries;
    int held;
    requester = to_requester(id);
    entries = (requester.port == PortI) ? Cfg.l1i_miss_entries : Cfg.l1d_miss_entries;
    if ((ring != 0) ? ((requester.tile == '0) || (32'(requester.tile) >= Cfg.num_tiles)) :
        (requester.tile != '0)) begin
      return 0;
    end
    if (32'(requester.entry) >= entries || miss_outstanding(id)) return 0;
    held = 0;
    foreach (pending[key]) begin
      if (pending[key].req.requester.tile == requester.tile) held++;
    end
    return held < ((ring != 0) ? RemoteCap : LocalCap);
  endfunction

  // Find the next identifier that may send, -1 when every one of the port is busy
  function automatic int peek_requester(int ring);
    for (int n = 0; n < 1024; n++) begin
      if (requester_free((next_requester + n) % 1024, ring)) return (next_requester + n) % 1024;
    end
    return -1;
  endfunction

  // Wait until a requester of the port may send
  task automatic wait_requester(int ring);
    for (int i = 0; (i < DrainLimit) && (peek_requester(ring) < 0); i++) begin
      @(posedge clk);
    end
    check(peek_requester(ring) >= 0, "a requester became free to send");
  endtask

  // Make a request for a page of a region
  function automatic wren_l2_req_t make_req(int region, int offset, wren_access_e access,
                                            int req_epoch, int ring);
    wren_l2_req_t req;
    int ctx;
    int id;
    ctx = regions[region].ctx;
    req = '0;
    if (pending.size() >= 1000) begin
      $display("FAIL requests stopped being answered");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "no requester identifier left");
    end
    id = peek_requester(ring);
    if (id < 0) begin
      $display("FAIL no requester free to send");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "no requester identifier left");
    end
    next_requester = (id + 1) % 1024;
    req.requester = to_requester(id);
    req.epoch = EpochWidth'(req_epoch);
    req.vpn = regions[region].base + VpnWidth'(offset % regions[region].span);
    req.needs.access = access;
    req.needs.priv = (directed || ($urandom_range(99) < 70)) ? PrivS : PrivU;
    req.needs.virt = ctx_virt(ctx);
    req.needs.sum = !directed && $urandom_range(1, 0);
    req.needs.vs_sum = !directed && $urandom_range(1, 0);
    // The walker model sets A and D, as walks do with ADUE set
    req.enables.adue = 1'b1;
    req.enables.vs_adue = 1'b1;
    req.stage1.mode = ModeSv39;
    req.stage1.asid = ctx_asid(ctx);
    req.stage1.root = PpnWidth'(ctx + 1);
    if (req.needs.virt) begin
      req.stage2.mode = ModeSv39;
      req.stage2.vmid = GuestVmid;
      req.stage2.root = PpnWidth'(9);
    end
    return req;
  endfunction

  // Send one request into a port
  task automatic send(int region, int offset, wren_access_e access, int ring, int req_epoch);
    wait_requester(ring);
    send_req(make_req(region, offset, access, req_epoch, ring), region, ring);
  endtask

  task automatic send_req(wren_l2_req_t req, int region, int ring);
    pending_t entry;
    entry.req = req;
    entry.region = region;
    entry.issue_cycle = cycle;
    pending[from_requester(req.requester)] = entry;
    last_sent_id = from_requester(req.requester);
    if (ring != 0) begin
      ring_queue.push_back(req);
    end else begin
      local_queue.push_back(req);
    end
  endtask

  function automatic wren_access_e random_access();
    int pick;
    pick = $urandom_range(99);
    return (pick < 60) ? AccLoad : ((pick < 85) ? AccStore : AccExec);
  endfunction

  // Drive local requests
  always @(posedge clk) begin
    if (!rst_n) begin
      local_req_valid <= 1'b0;
    end else if (!local_req_valid || local_req_ready) begin
      if (local_req_valid) begin
        last_local_handshake = cycle;
      end
      if ((local_queue.size() > 0) && ($urandom_range(99) < request_rate)) begin
        local_req_valid <= 1'b1;
        local_req <= local_queue.pop_front();
      end else begin
        local_req_valid <= 1'b0;
      end
    end
  end

  // Drive ring requests
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_req_valid <= 1'b0;
    end else begin
      if ((ring_queue.size() > 0) && ($urandom_range(99) < request_rate)) begin
        ring_req_valid <= 1'b1;
        ring_req <= ring_queue.pop_front();
      end else begin
        ring_req_valid <= 1'b0;
      end
    end
  end

  // Take and judge responses
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_ready <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        int id;
        id = from_requester(rsp.requester);
        responses++;
        last_rsp_cycle = cycle;
        if (rsp.hold) begin
          tagged_responses++;
          check(expect_tags, $sformatf("response to requester %0d tagged with no walk held", id));
        end
        last_rsp_id = id;
        if (pending.exists(id)) begin
          judge(pending[id], rsp);
          answered_at[id] = cycle - pending[id].issue_cycle;
          answered_fault[id] = rsp.fault;
          pending.delete(id);
        end else begin
          check(0, $sformatf("response for requester %0d that has none outstanding", id));
        end
      end
      rsp_ready <= $urandom_range(99) < rsp_ready_rate;
    end
  end

  // Start a walk from either port
  function automatic void start_walk(wren_walk_req_t request, bit on_reserve);
    walk_t started;
    started.walk = request;
    started.start_epoch = tile_epoch;
    started.done_cycle = cycle + longint'($urandom_range(walk_latency_max, walk_latency_min));
    started.nofill = 1'b0;
    started.on_reserve = on_reserve;
    walks.push_back(started);
    total_walks++;
  endfunction

  // Accept, run and answer walks. A walk from the walk register that is not requeued may run on
  // the reserve walker, and one that is requeued never does.
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_ready <= 1'b0;
      reserve_ready <= 1'b0;
      walk_rsp_valid <= 1'b0;
      walks.delete();
      requeued_entry.delete();
    end else begin
      walk_rsp_valid <= 1'b0;
      if (walk_valid && walk_ready) begin
        check(walk_requeued == requeued_entry.exists(int'(walk.entry)), $sformatf(
              "entry %0d dispatched with walk_requeued %0d", walk.entry, walk_requeued));
        start_walk(walk, !walk_requeued);
      end
      if (reserve_valid && reserve_ready) begin
        check(!requeued_entry.exists(int'(reserve.entry)), $sformatf(
              "requeued entry %0d offered to the reserve walker", reserve.entry));
        start_walk(reserve, 1'b1);
      end
      foreach (walks[i]) begin
        if ((walks[i].done_cycle <= cycle) && !walker_stalled) begin
          finish_walk(walks[i]);
          walks.delete(i);
          break;
        end
      end
      walk_ready <= !walker_stalled && (walks.size() < MaxWalks - 1) && ($urandom_range(
          99
      ) < walk_ready_rate);
      reserve_ready <= !walker_stalled && (walks.size() < MaxWalks - 1) && ($urandom_range(
          99
      ) < reserve_ready_rate);

      // Take exactly one named walk from the walk register
      if (walk_gate_valid) begin
        if (walk_valid && walk_ready) begin
          walk_gate_valid = 1'b0;
          walk_ready <= 1'b0;
        end else begin
          walk_ready <= walk_valid && (walk.req.vpn == walk_gate);
        end
      end
    end
  end

  // Read the page table as it is now, set D for a store, answer and fill
  task automatic finish_walk(walk_t done);
    wren_walk_rsp_t result;
    wren_l2_fill_t new_fill;
    wren_l2_req_t req;
    version_t version;
    int region;
    bit s1_ok;
    bit s2_ok;
    int leaf_pick;
    req = done.walk.req;

    // Send a reserve walk back as a mark would
    if (done.on_reserve && ((requeue_target_valid && (req.vpn == requeue_target)) ||
                            ($urandom_range(99) < requeue_rate))) begin
      result = '0;
      result.entry = done.walk.entry;
      result.epoch = EpochWidth'(done.start_epoch);
      result.nofill = 1'b1;
      result.requeue = 1'b1;
      walk_rsp <= result;
      walk_rsp_valid <= 1'b1;
      requeued_entry[int'(done.walk.entry)] = 1'b1;
      requeue_target_valid = 1'b0;
      requeues++;
      return;
    end
    requeued_entry.delete(int'(done.walk.entry));
    region = find_region(req.vpn, req.needs.virt, req.stage1.asid);
    check(region >= 0, $sformatf("walk for unknown page %h", req.vpn));
    if (region < 0) begin
      return;
    end
    walks_per_region[region]++;
    version = history[region][$];
    model_check(version, req.needs.virt, req.needs, s1_ok, s2_ok);
    mode_check(req, s1_ok, s2_ok);
    result = '0;
    result.entry = done.walk.entry;
    result.epoch = EpochWidth'(done.start_epoch);
    result.nofill = done.nofill;
    if (!s1_ok) begin
      result.fault = FaultPage;
      result.fault_shared = !version.r && !version.w && !version.x;
    end else if (!s2_ok) begin
      result.fault = FaultGuest;
      result.gpa   = GpaWidth'({req.vpn, 12'h0});
    end else begin
      if (req.needs.access == AccStore) begin
        dirty[region] = 1'b1;
      end
      result.xlate = mode_xlate(req, model_xlate(region, version, req.vpn, dirty[region]));
    end

    // Give the final guest-physical page with every combined leaf
    if (req.needs.virt && (result.fault == FaultNone)) begin
      result.gpa = GpaWidth'({req.vpn, 12'h0});
    end

    // Return the leaf with a permission fault, as a walker may
    leaf_pick = $urandom_range(99);
    if ((result.fault != FaultNone) && !result.fault_shared && (leaf_pick < leaf_rate)) begin
      result.leaf_valid = 1'b1;
      result.xlate = mode_xlate(req, model_xlate(region, version, req.vpn, dirty[region]));
      if (req.needs.virt) begin
        result.gpa = GpaWidth'({req.vpn, 12'h0});
      end
    end
    walk_rsp <= result;
    walk_rsp_valid <= 1'b1;
    if ((result.fault == FaultNone) && !done.nofill) begin
      new_fill = '0;
      new_fill.word.vpn = req.vpn;
      new_fill.word.asid = req.stage1.asid;
      new_fill.word.vmid = req.needs.virt ? req.stage2.vmid : '0;
      new_fill.word.guest = req.needs.virt;
      new_fill.word.kind = EntryCombined;
      new_fill.word.xlate = result.xlate;
      new_fill.victim_valid = done.walk.victim_valid;
      new_fill.victim_way = done.walk.victim_way;
      fill_queue.push_back(new_fill);
    end
  endtask

  // Present fills, held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill_queue.delete();
    end else if (!fill_valid || fill_ready) begin
      if (fill_valid) begin
        fill_cycles.push_back(cycle);
      end
      if ((fill_queue.size() > 0) && ($urandom_range(99) < fill_rate)) begin
        fill_valid <= 1'b1;
        fill <= fill_queue.pop_front();
      end else begin
        fill_valid <= 1'b0;
      end
    end
  end

  // Count events and G-stage answers
  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid) begin
        held_reports++;
        held_reported_count = int'(held_count);
        held_reported_epoch = int'(held_epoch);
      end
      err_single_count += int'(err_single.valid);
      err_double_count += int'(err_double.valid);
      err_admit_count += int'(err_admit_ring.valid) + int'(err_admit_local.valid);
      admit_pairs += int'(err_admit_ring.valid && err_admit_local.valid);
      if (err_admit_ring.valid) begin
        last_admit_err = err_admit_ring;
        last_ring_admit_err = err_admit_ring;
      end
      if (err_admit_local.valid) begin
        last_admit_err = err_admit_local;
        last_local_admit_err = err_admit_local;
      end
      inject_done_count[0] += int'(inject_done[0]);
      inject_done_count[1] += int'(inject_done[1]);
      if ((inject_done[0] && !inject_single) || (inject_done[1] && !inject_double)) begin
        check(0, $sformatf("injection done %b while armed %b", inject_done, {
              inject_double, inject_single}));
      end
      if (glookup_rsp_valid) begin
        glookup_seen.push_back(glookup_rsp);
      end
      if (inject_done[0]) begin
        inject_single <= 1'b0;
      end else if (arm_single) begin
        inject_single <= 1'b1;
        arm_single = 1'b0;
      end
      if (inject_done[1]) begin
        inject_double <= 1'b0;
      end else if (arm_double) begin
        inject_double <= 1'b1;
        arm_double = 1'b0;
      end
    end else begin
      inject_single <= 1'b0;
      inject_double <= 1'b0;
    end
  end

  // Wait for every outstanding request to be answered
  task automatic drain(string what);
    longint start;
    start = cycle;
    while (((pending.size() > 0) || (local_queue.size() > 0) || (ring_queue.size() > 0)) &&
           (cycle - start < DrainLimit)) begin
      @(posedge clk);
    end
    check(pending.size() == 0, $sformatf("%s: %0d requests never answered", what, pending.size()));
    if (pending.size() > 0) begin
      foreach (pending[id]) begin
        $display("  outstanding requester %0d vpn %h epoch %0d issued %0d", id,
                 pending[id].req.vpn, pending[id].req.epoch, pending[id].issue_cycle);
        break;
      end
      pending.delete();
    end
    repeat (8) @(posedge clk);
  endtask

  // Run one cleaning command to its done pulse
  task automatic run_clean(wren_clean_e cmd, wren_inv_op_t op);
    longint start;
    clean <= '{cmd: cmd, op: op};
    clean_valid <= 1'b1;
    @(posedge clk);
    while (!clean_ready) begin
      @(posedge clk);
    end
    clean_valid <= 1'b0;
    start = cycle;

    // Return at the edge that ends the done cycle, where the tile epoch advances
    do begin
      @(posedge clk);
    end while (!clean_done && (cycle - start < 2000));
    check(clean_done, "cleaning command completed with a done pulse");
  endtask

  // Mark walks no-fill and drop queued fills, as the walkers do before cleaning
  task automatic mark_walks();
    foreach (walks[i]) begin
      walks[i].nofill = 1'b1;
    end
    fill_queue.delete();
    while (fill_valid) begin
      @(posedge clk);
    end
  endtask

  // Empty the slice
  task automatic flash_all();
    wren_inv_op_t op;
    op = '0;
    op.full = 1'b1;
    run_clean(CleanFlash, op);
  endtask

  // Rewrite a page and run the fence that covers it
  task automatic fence_page(int region, wren_clean_e cmd);
    wren_inv_op_t op;
    int ctx;
    ctx = regions[region].ctx;
    cleaning = 1'b1;
    history[region][$].end_epoch = tile_epoch + 1;
    history[region].push_back(random_version(regions[region].size));
    dirty[region] = 1'b0;
    mark_walks();
    op = '0;
    op.kind = ctx_virt(ctx) ? FenceHfenceVvma : FenceSfenceVma;
    op.use_addr = cmd == CleanProbe;
    op.use_id = cmd != CleanFlash;
    op.full = cmd == CleanFlash;
    op.vpn = regions[region].base + VpnWidth'($urandom_range(regions[region].span - 1));
    op.asid = ctx_asid(ctx);
    op.vmid = ctx_virt(ctx) ? GuestVmid : '0;
    run_clean(cmd, op);
    tile_epoch++;
    cleaning = 1'b0;
  endtask

  // Reset the slice and the models
  task automatic reset_all(bit keep_epoch);
    rst_n <= 1'b0;
    clean_valid <= 1'b0;
    glookup_valid <= 1'b0;
    arm_single = 1'b0;
    arm_double = 1'b0;
    epoch_valid <= 1'b0;
    repeat (3) @(posedge clk);
    pending.delete();
    local_queue.delete();
    ring_queue.delete();
    fill_queue.delete();
    walks.delete();
    cleaning = 1'b0;
    if (!keep_epoch) begin
      tile_epoch = 100;
    end

    // Present a request in the first cycle after reset
    request_rate = 100;
    send($urandom_range(NumRegions - 1), 0, AccLoad, 0, tile_epoch);
    @(negedge clk);
    rst_n = 1'b1;
    epoch_valid = 1'b1;
    @(posedge clk);
    #1;
    check(local_req_valid && local_req_ready, "request taken in the first cycle after reset");
    drain("first cycle after reset");
  endtask

  function automatic void set_knobs(int request, int ready, int walker, int fills, int lat_min,
                                    int lat_max);
    request_rate = request;
    rsp_ready_rate = ready;
    walk_ready_rate = walker;
    reserve_ready_rate = walker;
    fill_rate = fills;
    walk_latency_min = lat_min;
    walk_latency_max = lat_max;
  endfunction

  // Pick a 4 KiB region of one context
  function automatic int small_region(int ctx, int index);
    int found;
    found = 0;
    for (int i = 0; i < NumRegions; i++) begin
      if ((regions[i].ctx == ctx) && (regions[i].size == Size4K)) begin
        if (found == index) begin
          return i;
        end
        found++;
      end
    end
    return 0;
  endfunction

  // Make a region writable, readable and not yet dirty
  function automatic void make_writable(int region, bit writable);
    history[region][$].r = 1'b1;
    history[region][$].w = writable;
    history[region][$].u = 1'b0;
    history[region][$].gw = 1'b1;
    history[region][$].gx = 1'b1;
    dirty[region] = 1'b0;
  endfunction

  // Hit answered in cycle 6 after the L1 miss
  task automatic test_hit_latency();
    int region;
    int walks_before;
    progress("test: hit latency");
    set_knobs(100, 100, 100, 100, 4, 8);
    region = small_region(0, 0);
    make_writable(region, 1);
    send(region, 0, AccLoad, 0, tile_epoch);
    drain("first miss");
    walks_before = total_walks;
    send(region, 0, AccLoad, 0, tile_epoch);
    while (pending.size() > 0) begin
      @(posedge clk);
    end
    check(total_walks == walks_before, "second load hits without a walk");
    check(last_rsp_cycle - last_local_handshake == longint'(HitCycles), $sformatf(
          "hit answered %0d cycles after the request handshake, expected %0d",
          last_rsp_cycle - last_local_handshake,
          HitCycles
          ));
    drain("hit latency");
  endtask

  // Several loads to one page share one walk
  task automatic test_merge();
    int region;
    int walks_before;
    progress("test: merge of loads");
    set_knobs(100, 100, 100, 100, 30, 30);
    region = small_region(1, 1);
    make_writable(region, 1);
    walks_before = total_walks;

    // One merge slot per entry, so small builds merge fewer. Every load after the first comes
    // over the ring, because the local admission cap may be one.
    for (int i = 0; i < MergeLoads; i++) begin
      send(region, 0, AccLoad, (i == 0) ? 0 : 1, tile_epoch);
    end
    drain("merge");
    check(total_walks == walks_before + 1, $sformatf(
          "%0d loads took %0d walks, expected 1", MergeLoads, total_walks - walks_before));
  endtask

  // Every load merged behind a walk that holds the sequencer gets a tagged answer, and the
  // tracker reports how many it tagged with the walk's start epoch
  task automatic test_merge_held();
    int region;
    progress("test: merge behind a held walk");
    set_knobs(100, 100, 100, 100, 30, 30);
    region = small_region(1, 2);
    make_writable(region, 1);
    tagged_responses = 0;
    held_reports = 0;
    expect_tags = 1'b1;
    hold_requester <= to_requester(peek_requester(0));
    hold_valid <= 1'b1;
    @(posedge clk);
    // Send the first load alone, so that it dispatches the walk
    send(region, 0, AccLoad, 0, tile_epoch);
    repeat (4) @(posedge clk);
    for (int i = 1; i < MergeLoads; i++) begin
      send(region, 0, AccLoad, 1, tile_epoch);
    end
    drain("merge behind a held walk");
    hold_valid <= 1'b0;
    expect_tags = 1'b0;
    check(tagged_responses == MergeLoads, $sformatf(
          "%0d of %0d answers of the held walk tagged", tagged_responses, MergeLoads));
    check(held_reports == 1, $sformatf("%0d tagged-answer reports, expected 1", held_reports));
    check(held_reported_count == MergeLoads, $sformatf(
          "reported %0d tagged answers, expected %0d", held_reported_count, MergeLoads));
    check(held_reported_epoch == int'(EpochWidth'(tile_epoch)), $sformatf(
          "reported epoch %0d, expected the walk's start epoch %0d", held_reported_epoch, tile_epoch));
  endtask

  // A store hitting a D-clear entry walks, and merges only behind a store walk
  task automatic test_store_dirty();
    int region;
    int cow;
    int walks_before;
    int store_id;
    progress("test: store on a D-clear entry");
    set_knobs(100, 100, 100, 100, 4, 8);
    region = small_region(0, 2);
    make_writable(region, 1);
    send(region, 0, AccLoad, 0, tile_epoch);
    drain("load fill");
    walks_before = total_walks;
    send(region, 0, AccStore, 0, tile_epoch);
    drain("store on D-clear");
    check(total_walks == walks_before + 1, "store on a D-clear entry walks");
    walks_before = total_walks;
    send(region, 0, AccStore, 0, tile_epoch);
    send(region, 0, AccLoad, 1, tile_epoch);
    drain("store and load after D set");
    check(total_walks == walks_before, "store and load hit once D is set");

    // Store does not merge behind a load walk, a load merges behind a store walk
    region = small_region(0, 3);
    make_writable(region, 1);
    set_knobs(100, 100, 100, 100, 40, 40);
    walks_before = total_walks;
    send(region, 0, AccLoad, 0, tile_epoch);
    repeat (12) @(posedge clk);
    send(region, 0, AccStore, 0, tile_epoch);
    store_id = last_sent_id;
    repeat (12) @(posedge clk);
    send(region, 0, AccStore, 1, tile_epoch);
    send(region, 0, AccLoad, 1, tile_epoch);
    drain("merges by access");
    check(total_walks == walks_before + 2, $sformatf(
          "load walk, then store walk with merges, took %0d walks, expected 2",
          total_walks - walks_before
          ));

    // A store behind the load walk would wait for that walk and then its own
    check(answered_at.exists(store_id) && (answered_at[store_id] < 40 + 30), $sformatf(
          "store walked at once, answered in %0d cycles", answered_at[store_id]));

    // Copy on write: a load behind a faulting store walk is dispatched again
    cow = small_region(0, 4);
    make_writable(cow, 0);
    walks_before = total_walks;
    send(cow, 0, AccStore, 0, tile_epoch);
    repeat (12) @(posedge clk);
    send(cow, 0, AccLoad, 1, tile_epoch);
    drain("copy on write");
    check(total_walks == walks_before + 2, "load behind a faulting store walk is walked again");

    // An execute behind a load walk is checked on its own G-stage permission, and the guest
    // page fault is answered from the load walk's leaf
    region = small_region(2, 6);
    make_writable(region, 1);
    history[region][$].x = 1'b1;
    history[region][$].gx = 1'b0;
    walks_before = total_walks;
    send(region, 0, AccLoad, 0, tile_epoch);
    repeat (12) @(posedge clk);
    send(region, 0, AccExec, 1, tile_epoch);
    drain("execute behind a load walk");
    check(total_walks == walks_before + 1,
          "execute denied at the G stage is answered from the load walk");
  endtask

  // Merged requesters are answered from one walk result: from the leaf that a walk for other
  // needs faulted on, or with a fault that holds for every access. A reissue of a merged miss
  // takes over its slot.
  task automatic test_shared_result();
    int region;
    int walks_before;
    int load_id;
    int store_id;
    int exec_id;
    int user_id;
    int old_id;
    int new_id;
    int admit_before;
    bit exec_ok;
    bit user_ok;
    wren_l2_req_t req;
    progress("test: merged requesters answered from one walk result");
    set_knobs(100, 100, 100, 100, 40, 40);
    leaf_rate = 100;

    // Copy on write: the load behind the faulting store takes the store's leaf
    region = small_region(0, 10);
    make_writable(region, 0);
    walks_before = total_walks;
    send(region, 0, AccStore, 0, tile_epoch);
    store_id = last_sent_id;
    repeat (12) @(posedge clk);
    send(region, 0, AccLoad, 1, tile_epoch);
    load_id = last_sent_id;
    drain("load behind a faulting store walk with its leaf");
    check(total_walks == walks_before + 1, $sformatf(
          "store and load took %0d walks, expected 1", total_walks - walks_before));
    check(answered_fault.exists(store_id) && (answered_fault[store_id] == FaultPage),
          "store on a read-only page answered with a page fault");
    check(answered_fault.exists(load_id) && (answered_fault[load_id] == FaultNone),
          "load behind it answered from the leaf");

    // Invalid entry: every merged requester gets the page fault at once
    region = small_region(0, 11);
    make_writable(region, 0);
    history[region][$].r = 1'b0;
    history[region][$].x = 1'b0;
    walks_before = total_walks;
    send(region, 0, AccLoad, 0, tile_epoch);
    repeat (12) @(posedge clk);
    send(region, 0, AccExec, 1, tile_epoch);
    exec_id = last_sent_id;
    wait_requester(1);
    req = make_req(region, 0, AccLoad, tile_epoch, 1);
    req.needs.priv = PrivU;
    send_req(req, region, 1);
    user_id = last_sent_id;
    drain("merged requesters on an invalid entry");
    check(total_walks == walks_before + 1, $sformatf(
          "three requesters on an invalid entry took %0d walks, expected 1",
          total_walks - walks_before
          ));
    exec_ok = answered_fault.exists(exec_id) && (answered_fault[exec_id] == FaultPage);
    user_ok = answered_fault.exists(user_id) && (answered_fault[user_id] == FaultPage);
    check(exec_ok && (answered_at[exec_id] < 40 + 30),
          "execute answered with the shared page fault");
    check(user_ok && (answered_at[user_id] < 40 + 30),
          "user load answered with the shared page fault");
    make_writable(region, 0);

    // Reissue: the next generation of a merged miss is not admitted while the earlier one is
    // inside, so the earlier one is answered once, with one walk and no error record
    region = small_region(0, 12);
    make_writable(region, 1);
    walks_before = total_walks;
    admit_before = err_admit_count;
    send(region, 0, AccLoad, 0, tile_epoch);
    repeat (12) @(posedge clk);
    send(region, 0, AccLoad, 1, tile_epoch);
    old_id = last_sent_id;
    repeat (12) @(posedge clk);
    req = pending[old_id].req;
    req.requester.gen = req.requester.gen + 1'b1;
    new_id = from_requester(req.requester);
    answered_at.delete(new_id);
    answered_at.delete(old_id);
    ring_queue.push_back(req);
    drain("reissue of a merged miss");
    check(total_walks == walks_before + 1, $sformatf(
          "a merged miss and its reissue took %0d walks, expected 1", total_walks - walks_before));
    check(answered_at.exists(old_id), "earlier generation answered");
    check(!answered_at.exists(new_id), "reissue not admitted while the earlier one is inside");
    check(err_admit_count == admit_before, "a reissue of an entry inside makes no error record");
    leaf_rate = 0;
  endtask

  // Every admitted miss finds an entry, with every token of the slice inside
  task automatic test_reservation();
    int walks_before;
    progress("test: reservations with every token inside");
    set_knobs(100, 100, 100, 100, 4, 8);
    flash_all();
    walker_stalled = 1'b1;
    walks_before   = total_walks;
    for (int i = 0; i < Cfg.mtq_entries - 1; i++) begin
      send(small_region(i % 2, 5 + i / 2), 0, AccLoad, (i < LocalCap) ? 0 : 1, tile_epoch);
    end
    repeat (60) @(posedge clk);
    check(pending.size() == Cfg.mtq_entries - 1, "all misses but one wait on the walker");
    check(resv_avail, "one reservation left");
    send(small_region(0, 13), 0, AccLoad, 1, tile_epoch);
    repeat (60) @(posedge clk);
    check(pending.size() == Cfg.mtq_entries, "every token inside, none answered early");
    check(!resv_avail, "no reservation left");
    check((peek_requester(0) < 0) && (peek_requester(1) < 0), "no requester has a token left");
    walker_stalled = 1'b0;
    drain("reservation");
    check(total_walks >= walks_before + Cfg.mtq_entries, $sformatf(
          "%0d misses took %0d walks, expected at least %0d", Cfg.mtq_entries,
          total_walks - walks_before, Cfg.mtq_entries));
  endtask

  // A requester that reset sends new misses while its old ones are still inside, and those over
  // its cap are dropped with a record and never answered
  task automatic test_over_cap();
    wren_l2_req_t req;
    wren_requester_t dropped;
    int region;
    int admit_before;
    int first_id;
    progress("test: over-cap drop after a requester reset");
    set_knobs(100, 100, 100, 100, 4, 8);
    flash_all();
    walker_stalled = 1'b1;
    admit_before = err_admit_count;

    // Fill tile 1's cap with its first data-side entries
    for (int e = 0; e < RemoteCap; e++) begin
      region = small_region(2, 7 + e);
      wait_requester(1);
      req = make_req(region, 0, AccLoad, tile_epoch, 1);
      req.requester = '{tile: 3'd1, port: PortD, entry: MissIndexWidth'(e), gen: '0};
      if (e == 0) first_id = from_requester(req.requester);
      send_req(req, region, 1);
    end
    repeat (20) @(posedge clk);

    // Send the next entries as a reset tile would, with nothing of its own outstanding
    for (int e = RemoteCap; e < 2 * RemoteCap; e++) begin
      region = small_region(2, 7 + e);
      wait_requester(1);
      req = make_req(region, 0, AccLoad, tile_epoch, 1);
      req.requester = '{tile: 3'd1, port: PortD, entry: MissIndexWidth'(e), gen: '0};
      dropped = req.requester;
      ring_queue.push_back(req);
    end
    repeat (20) @(posedge clk);
    check(err_admit_count == admit_before + RemoteCap, $sformatf(
          "%0d drop records for %0d misses over the cap", err_admit_count - admit_before, RemoteCap));
    check((last_admit_err.severity == SevUncorrected) &&
          (last_admit_err.info[MissIndexWidth+TileWidth:0] ==
           {dropped.tile, dropped.port, dropped.entry}), "drop record names the requester entry");

    // The old misses are answered, and the tile is admitted again afterwards
    walker_stalled = 1'b0;
    drain("misses inside before the reset");
    check(answered_at.exists(first_id), "miss from before the reset answered");
    region = small_region(2, 7 + 2 * RemoteCap);
    wait_requester(1);
    req = make_req(region, 0, AccLoad, tile_epoch, 1);
    req.requester = '{tile: 3'd1, port: PortD, entry: MissIndexWidth'(RemoteCap), gen: 3'd1};
    first_id = from_requester(req.requester);
    send_req(req, region, 1);
    drain("miss after the drops");
    check(answered_at.exists(first_id), "tile admitted again once its old misses left");
    check(err_admit_count == admit_before + RemoteCap, "no drop once under the cap");
  endtask

  // A ring request and a local request over their caps in one cycle give two drop records
  task automatic test_both_drops();
    wren_l2_req_t req;
    wren_l2_req_t late_ring;
    wren_l2_req_t late_local;
    logic [ErrInfoWidth-1:0] expect_ring;
    logic [ErrInfoWidth-1:0] expect_local;
    int region;
    int admit_before;
    int pairs_before;
    progress("test: ring and local drops in one cycle");
    set_knobs(100, 100, 100, 100, 4, 8);
    flash_all();
    walker_stalled = 1'b1;
    admit_before = err_admit_count;
    pairs_before = admit_pairs;

    // Make the late requests while the tiles still have tokens
    region = small_region(2, 7 + 2 * RemoteCap + 1);
    wait_requester(1);
    late_ring = make_req(region, 0, AccLoad, tile_epoch, 1);
    late_ring.requester = '{tile: 3'd1, port: PortD, entry: MissIndexWidth'(RemoteCap), gen: '0};
    wait_requester(0);
    late_local = make_req(region, 1, AccLoad, tile_epoch, 0);
    late_local.requester = '{tile: 3'd0, port: PortD, entry: MissIndexWidth'(LocalCap), gen: '0};

    // Fill tile 1's cap and the tile's own cap
    for (int e = 0; e < RemoteCap; e++) begin
      region = small_region(2, 7 + e);
      wait_requester(1);
      req = make_req(region, 0, AccLoad, tile_epoch, 1);
      req.requester = '{tile: 3'd1, port: PortD, entry: MissIndexWidth'(e), gen: '0};
      send_req(req, region, 1);
    end
    for (int e = 0; e < LocalCap; e++) begin
      region = small_region(2, 7 + RemoteCap + e);
      wait_requester(0);
      req = make_req(region, 0, AccLoad, tile_epoch, 0);
      req.requester = '{tile: 3'd0, port: PortD, entry: MissIndexWidth'(e), gen: '0};
      send_req(req, region, 0);
    end
    repeat (30) @(posedge clk);
    check(err_admit_count == admit_before, "no drop while filling the caps");

    // Send both late requests into the same cycle
    ring_queue.push_back(late_ring);
    local_queue.push_back(late_local);
    repeat (20) @(posedge clk);
    check(err_admit_count == admit_before + 2, $sformatf(
          "%0d drop records for a ring and a local request over their caps in one cycle, expected 2",
          err_admit_count - admit_before));
    check(admit_pairs == pairs_before + 1, "both drops recorded in the same cycle");
    expect_ring = ErrInfoWidth'(1) << (TileWidth + 2 + MissIndexWidth);
    expect_ring[MissIndexWidth+TileWidth:0] = {3'd1, PortD, MissIndexWidth'(RemoteCap)};
    expect_local = expect_ring;
    expect_local[TileWidth+1+MissIndexWidth] = 1'b1;
    expect_local[MissIndexWidth+TileWidth:0] = {3'd0, PortD, MissIndexWidth'(LocalCap)};
    check((last_ring_admit_err.severity == SevUncorrected) &&
          (last_ring_admit_err.info == expect_ring), $sformatf(
          "ring drop record %h, expected %h", last_ring_admit_err.info, expect_ring));
    check((last_local_admit_err.severity == SevUncorrected) &&
          (last_local_admit_err.info == expect_local), $sformatf(
          "local drop record %h, expected %h", last_local_admit_err.info, expect_local));

    // The misses inside are answered
    walker_stalled = 1'b0;
    drain("misses inside at the double drop");
  endtask

  // A local request right behind the one that fills the own cap is dropped, and one is admitted
  // again once an own miss has left
  task automatic test_local_cap_edge();
    wren_l2_req_t req;
    wren_l2_req_t late_local;
    logic [ErrInfoWidth-1:0] expect_local;
    longint taken_at[$];
    int region;
    int admit_before;
    int late_id;
    progress("test: local request one cycle after the own cap fills");
    set_knobs(100, 100, 100, 100, 4, 8);
    flash_all();
    walker_stalled = 1'b1;
    admit_before = err_admit_count;

    // Make the late request while the tile still has tokens
    region = small_region(2, 7 + LocalCap);
    wait_requester(0);
    late_local = make_req(region, 1, AccLoad, tile_epoch, 0);
    late_local.requester = '{tile: 3'd0, port: PortI, entry: '0, gen: '0};

    // Queue the cap and the late request so that they are offered back to back
    for (int e = 0; e < LocalCap; e++) begin
      region = small_region(2, 7 + e);
      wait_requester(0);
      req = make_req(region, 0, AccLoad, tile_epoch, 0);
      req.requester = '{tile: 3'd0, port: PortD, entry: MissIndexWidth'(e), gen: '0};
      send_req(req, region, 0);
    end
    local_queue.push_back(late_local);

    // Record the cycle of every local handshake
    for (int i = 0; (i < 40) && (taken_at.size() < LocalCap + 1); i++) begin
      @(posedge clk);
      if (local_req_valid && local_req_ready) taken_at.push_back(cycle);
    end
    repeat (20) @(posedge clk);
    check(taken_at.size() == LocalCap + 1, $sformatf(
          "%0d local handshakes, expected %0d", taken_at.size(), LocalCap + 1));
    check((taken_at.size() == LocalCap + 1) &&
          (taken_at[LocalCap] == taken_at[LocalCap-1] + 1),
          "late request offered in the cycle after the cap filled");
    check(err_admit_count == admit_before + 1, $sformatf(
          "%0d drop records for one local request over the cap", err_admit_count - admit_before));
    expect_local = ErrInfoWidth'(1) << (TileWidth + 2 + MissIndexWidth);
    expect_local[TileWidth+1+MissIndexWidth] = 1'b1;
    expect_local[MissIndexWidth+TileWidth:0] = {3'd0, PortI, MissIndexWidth'(0)};
    check((last_local_admit_err.severity == SevUncorrected) &&
          (last_local_admit_err.info == expect_local), $sformatf(
          "local drop record %h, expected %h", last_local_admit_err.info, expect_local));

    // Answer the misses inside, then admit the entry that was dropped
    walker_stalled = 1'b0;
    drain("misses inside at the local cap");
    region = small_region(2, 7 + LocalCap);
    wait_requester(0);
    req = make_req(region, 1, AccLoad, tile_epoch, 0);
    req.requester = '{tile: 3'd0, port: PortI, entry: '0, gen: 3'd1};
    late_id = from_requester(req.requester);
    send_req(req, region, 0);
    drain("local miss after the drop");
    check(answered_at.exists(late_id), "own tile admitted again once its misses left");
    check(err_admit_count == admit_before + 1, "no drop once under the own cap");
  endtask

  // Reads during cleaning carry the old epoch, newer requests wait for the epoch
  task automatic test_epoch_clean();
    int region;
    progress("test: lookups during cleaning");
    set_knobs(100, 100, 100, 100, 4, 8);
    region = small_region(0, 9);
    make_writable(region, 1);
    send(region, 0, AccLoad, 0, tile_epoch);
    drain("warm page");
    fork
      fence_page(region, CleanProbe);
      begin
        for (int i = 0; i < 24; i++) begin
          send(region, 0, AccLoad, i % 2, tile_epoch + ((cleaning && ((i % 3) == 0)) ? 1 : 0));
          @(posedge clk);
        end
      end
    join
    drain("epoch during cleaning");
  endtask

  // SECDED single and double errors, the double one during cleaning
  task automatic test_secded();
    int single_page;
    int double_page;
    int other;
    int walks_before;
    int singles;
    progress("test: SECDED errors");
    set_knobs(100, 100, 100, 100, 4, 8);
    single_page = small_region(1, 2);
    double_page = small_region(1, 3);
    other = small_region(1, 4);
    make_writable(single_page, 1);
    make_writable(double_page, 1);
    arm_single = 1'b1;
    send(single_page, 0, AccLoad, 0, tile_epoch);
    drain("single fill");
    check(inject_done_count[0] == 1, "single injection done");
    singles = err_single_count;
    walks_before = total_walks;
    send(single_page, 0, AccLoad, 0, tile_epoch);
    drain("single hit");
    check(err_single_count == singles + 1, "single-bit error reported once");
    check(total_walks == walks_before, "single-bit error corrected without a walk");
    send(single_page, 0, AccLoad, 0, tile_epoch);
    drain("after write-back");
    check(err_single_count == singles + 1, "write-back removed the error");

    arm_double = 1'b1;
    send(double_page, 0, AccLoad, 0, tile_epoch);
    drain("double fill");
    check(inject_done_count[1] == 1, "double injection done");
    walks_before = total_walks;
    fork
      fence_page(other, CleanProbe);
      begin
        send(double_page, 0, AccLoad, 0, tile_epoch);
        send(double_page, 0, AccLoad, 1, tile_epoch);
      end
    join
    drain("double hit during cleaning");
    check(err_double_count >= 1, "double-bit error reported");
    check(total_walks == walks_before + 1, "double-bit error walked again");
  endtask

  // G-stage entries, looked up by the walkers and cleaned by HFENCE.GVMA
  task automatic test_glookup();
    wren_l2_fill_t gfill;
    wren_inv_op_t op;
    logic [VpnWidth-1:0] gppn;
    progress("test: G-stage lookups");
    gppn = VpnWidth'(38'h12345);
    gfill = '0;
    gfill.word.vpn = gppn;
    gfill.word.vmid = GuestVmid;
    gfill.word.guest = 1'b1;
    gfill.word.kind = EntryGStage;
    gfill.word.xlate.ppn = PpnWidth'(44'hbeef);
    gfill.word.xlate.size = Size4K;
    gfill.word.xlate.vs_size = Size4K;
    gfill.word.xlate.s1_bare = 1'b1;
    gfill.word.xlate.s2 = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b1, d: 1'b1};
    fill_queue.push_back(gfill);
    repeat (10) @(posedge clk);
    glookup_probe(gppn, GuestVmid, 1'b1, PpnWidth'(44'hbeef));
    glookup_probe(gppn, GuestVmid + 1, 1'b0, '0);
    glookup_probe(gppn + 1, GuestVmid, 1'b0, '0);
    op = '0;
    op.kind = FenceHfenceGvma;
    op.use_id = 1'b1;
    op.vmid = GuestVmid;
    run_clean(CleanProbe, op);
    glookup_probe(gppn, GuestVmid, 1'b0, '0);
  endtask

  // A scan gives a waiting G-stage lookup a slot within 16 cycles and still clears every set
  task automatic test_scan_yield();
    localparam int unsigned Pages = 48;
    localparam int unsigned YieldBound = 16;
    wren_l2_fill_t gfill;
    wren_inv_op_t op;
    logic [VpnWidth-1:0] gppn;
    logic [VpnWidth-1:0] other;
    int served;
    int longest;
    bit scan_done;
    progress("test: G-stage lookups during a scan");
    set_knobs(100, 100, 100, 100, 4, 8);
    other = VpnWidth'(38'h2_3456);
    for (int i = 0; i <= Pages; i++) begin
      gfill = '0;
      gfill.word.vpn = (i == Pages) ? other : VpnWidth'(38'h1_0000 + 38'(i * 7));
      gfill.word.vmid = (i == Pages) ? GuestVmid + 2 : GuestVmid;
      gfill.word.guest = 1'b1;
      gfill.word.kind = EntryGStage;
      gfill.word.xlate.ppn = PpnWidth'(44'hc000 + 44'(i));
      gfill.word.xlate.size = Size4K;
      gfill.word.xlate.vs_size = Size4K;
      gfill.word.xlate.s1_bare = 1'b1;
      gfill.word.xlate.s2 = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b1, d: 1'b1};
      fill_queue.push_back(gfill);
    end
    while (fill_queue.size() != 0 || fill_valid) @(posedge clk);
    repeat (10) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      glookup_probe(VpnWidth'(38'h1_0000 + 38'(i * 7)), GuestVmid, 1'b1, PpnWidth'(44'hc000 + 44'(i)));
    end

    // Scan for the guest while lookups of another guest wait back to back
    op = '0;
    op.kind = FenceHfenceGvma;
    op.use_id = 1'b1;
    op.vmid = GuestVmid;
    scan_done = 1'b0;
    served = 0;
    longest = 0;
    fork
      begin
        run_clean(CleanScan, op);
        scan_done = 1'b1;
      end
      begin
        repeat (8) @(posedge clk);
        while (!scan_done) begin
          longint start;
          glookup_seen.delete();
          glookup <= '{walker: 2'd1, gppn: other, vmid: GuestVmid + 2};
          glookup_valid <= 1'b1;
          start = cycle;
          @(posedge clk);
          while (!glookup_ready) @(posedge clk);
          glookup_valid <= 1'b0;
          // Count the cycles in which the lookup was offered and not taken
          if (int'(cycle - start) - 1 > longest) longest = int'(cycle - start) - 1;
          served++;
          while (glookup_seen.size() == 0) @(posedge clk);
          check(glookup_seen[0].hit && (glookup_seen[0].xlate.ppn == PpnWidth'(44'hc000 + 44'(Pages))),
                "lookup of the other guest during the scan hits");
        end
      end
    join
    progress($sformatf("%0d G-stage lookups served during the scan, the longest wait %0d cycles",
                       served, longest));
    check(served > 1, "G-stage lookups served during the scan");
    check(longest <= YieldBound, $sformatf(
          "G-stage lookup waited %0d cycles behind the scan, more than %0d", longest, YieldBound));

    // The scan still cleared the guest in every set
    for (int i = 0; i < Pages; i++) begin
      glookup_probe(VpnWidth'(38'h1_0000 + 38'(i * 7)), GuestVmid, 1'b0, '0);
    end
    glookup_probe(other, GuestVmid + 2, 1'b1, PpnWidth'(44'hc000 + 44'(Pages)));
  endtask

  task automatic glookup_probe(logic [VpnWidth-1:0] gppn, logic [VmidWidth-1:0] vmid, logic hit,
                               logic [PpnWidth-1:0] ppn);
    longint start;
    glookup_seen.delete();
    glookup <= '{walker: 2'd1, gppn: gppn, vmid: vmid};
    glookup_valid <= 1'b1;
    @(posedge clk);
    while (!glookup_ready) begin
      @(posedge clk);
    end
    glookup_valid <= 1'b0;
    start = cycle;
    while ((glookup_seen.size() == 0) && (cycle - start < 100)) begin
      @(posedge clk);
    end
    check(glookup_seen.size() == 1, "G-stage lookup answered");
    if (glookup_seen.size() == 1) begin
      check(
          (glookup_seen[0].hit == hit) && (glookup_seen[0].walker == 2'd1) &&
            (!hit || (glookup_seen[0].xlate.ppn == ppn)),
          $sformatf(
          "G-stage lookup of %h vmid %0d hit %0d, expected %0d",
          gppn,
          vmid,
          glookup_seen[0].hit,
          hit
          ));
    end
  endtask

  // A combined entry answers only lookups under its own stage modes, as in the L1
  task automatic send_moded(int region, wren_mode_e vs_mode, wren_mode_e g_mode, bit walk);
    wren_l2_req_t req;
    int walks_before;
    wait_requester(0);
    req = make_req(region, 0, AccLoad, tile_epoch, 0);
    req.stage1.mode = vs_mode;
    req.stage2.mode = g_mode;
    walks_before = total_walks;
    send_req(req, region, 0);
    drain("lookup under stage modes");
    check(total_walks == walks_before + (walk ? 1 : 0), $sformatf(
          "vsatp mode %0d hgatp mode %0d on vpn %h took %0d walks, expected %0d", vs_mode, g_mode,
          req.vpn, total_walks - walks_before, walk));
  endtask

  task automatic test_stage_modes();
    int region;
    wren_mode_e first_vs;
    wren_mode_e second_vs;
    wren_mode_e first_g;
    wren_mode_e second_g;
    progress("test: stage modes in the tag compare");
    set_knobs(100, 100, 100, 100, 4, 8);
    for (int pair = 0; pair < 4; pair++) begin
      region = small_region(2, 2 + pair);
      make_writable(region, 1);

      // Change the VS-stage mode in the first two pairs and the G-stage mode in the others
      first_vs = ModeSv39;
      second_vs = ModeSv39;
      first_g = ModeSv39;
      second_g = ModeSv39;
      if (pair < 2) begin
        first_vs  = (pair == 0) ? ModeBare : ModeSv39;
        second_vs = (pair == 0) ? ModeSv39 : ModeBare;
      end else begin
        first_g  = (pair == 2) ? ModeBare : ModeSv39;
        second_g = (pair == 2) ? ModeSv39 : ModeBare;
      end
      send_moded(region, first_vs, first_g, 1'b1);
      send_moded(region, first_vs, first_g, 1'b0);
      send_moded(region, second_vs, second_g, 1'b1);
      send_moded(region, second_vs, second_g, 1'b0);
      send_moded(region, first_vs, first_g, 1'b0);
    end
  endtask

  // One arm flips exactly one of two fills taken in consecutive cycles
  task automatic test_inject_back_to_back();
    wren_l2_fill_t gfill;
    logic [VpnWidth-1:0] gppn[2];
    int dones;
    int errors_before;
    bit double_bit;
    progress("test: one injection per arm with fills in consecutive cycles");
    set_knobs(100, 100, 100, 100, 4, 8);
    gppn[0] = VpnWidth'(38'h3_1000);
    gppn[1] = VpnWidth'(38'h3_2003);
    for (int pass = 0; pass < 2; pass++) begin
      double_bit = pass != 0;
      dones = inject_done_count[pass];
      errors_before = double_bit ? err_double_count : err_single_count;
      if (double_bit) begin
        arm_double = 1'b1;
      end else begin
        arm_single = 1'b1;
      end
      repeat (2) @(posedge clk);

      // Fill two G-stage pages back to back
      fill_cycles.delete();
      for (int page = 0; page < 2; page++) begin
        gfill = '0;
        gfill.word.vpn = gppn[page] + VpnWidth'(pass * 16);
        gfill.word.vmid = GuestVmid;
        gfill.word.guest = 1'b1;
        gfill.word.kind = EntryGStage;
        gfill.word.xlate.ppn = PpnWidth'(44'hd000 + 44'(page));
        gfill.word.xlate.size = Size4K;
        gfill.word.xlate.vs_size = Size4K;
        gfill.word.xlate.s1_bare = 1'b1;
        gfill.word.xlate.s2 = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b1, d: 1'b1};
        fill_queue.push_back(gfill);
      end
      while (fill_queue.size() != 0 || fill_valid) @(posedge clk);
      repeat (10) @(posedge clk);
      check((fill_cycles.size() == 2) && (fill_cycles[1] == fill_cycles[0] + 1), $sformatf(
            "%0d fills taken, the last two %0d cycles apart", fill_cycles.size(),
            (fill_cycles.size() >= 2) ? fill_cycles[$] - fill_cycles[$-1] : 0));
      check(inject_done_count[pass] == dones + 1, $sformatf(
            "%0d injections done for one arm", inject_done_count[pass] - dones));
      check(!(double_bit ? (arm_double || inject_double) : (arm_single || inject_single)),
            "arm cleared after its injection");

      // Read both pages: a single error is corrected, a double one drops its entry
      glookup_probe(gppn[0] + VpnWidth'(pass * 16), GuestVmid, !double_bit, PpnWidth'(44'hd000));
      glookup_probe(gppn[1] + VpnWidth'(pass * 16), GuestVmid, 1'b1, PpnWidth'(44'hd001));
      check((double_bit ? err_double_count : err_single_count) == errors_before + 1, $sformatf(
            "%0d %s-bit errors read from two fills of one arm",
            (double_bit ? err_double_count : err_single_count) - errors_before,
            double_bit ? "double" : "single"));
    end
  endtask

  // Random traffic with fences, errors and backpressure
  task automatic test_random(int count, bit with_reset);
    int reset_at;
    progress(
        $sformatf(
        "test: random traffic, %0d requests%s", count, with_reset ? ", reset in mid-traffic" : ""));
    reset_at = with_reset ? $urandom_range(count - 1, count / 4) : -1;
    for (int i = 0; i < count; i++) begin
      int region;
      int req_epoch;
      set_knobs(40 + $urandom_range(60), 30 + $urandom_range(70), 30 + $urandom_range(70),
                30 + $urandom_range(70), 2, 3 + $urandom_range(40));
      region = ($urandom_range(99) < 60) ? $urandom_range(7) : $urandom_range(NumRegions - 1);
      req_epoch = (cleaning && ($urandom_range(99) < 30)) ? tile_epoch + 1 : tile_epoch;
      send(region, $urandom_range(3), random_access(), $urandom_range(1, 0), req_epoch);

      // Keep no more misses in flight than the cluster's miss buffers hold
      while (pending.size() >= MaxInFlight) begin
        @(posedge clk);
      end
      if ($urandom_range(99) < 2) begin
        arm_single = 1'b1;
      end
      if ($urandom_range(99) < 1) begin
        arm_double = 1'b1;
      end
      if (((i % 97) == 50) && !cleaning) begin
        fork
          fence_page($urandom_range(NumRegions - 1), ($urandom_range(99
                     ) < 80) ? CleanProbe : (($urandom_range(99) < 70) ? CleanScan : CleanFlash));
        join_none
      end
      if (i == reset_at) begin
        wait (!cleaning);
        reset_all(1'b1);
      end
      repeat ($urandom_range(3)) @(posedge clk);
    end
    wait (!cleaning);
    set_knobs(100, 100, 100, 100, 2, 10);
    drain("random traffic");
  endtask


  // Take one named walk from the walk register and wait until it has started
  task automatic take_walk(logic [VpnWidth-1:0] vpn);
    int started_before;
    started_before = total_walks;
    walk_gate = vpn;
    walk_gate_valid = 1'b1;
    for (int i = 0; (i < DrainLimit) && (total_walks == started_before); i++) begin
      @(posedge clk);
    end
    check(total_walks == started_before + 1, $sformatf("walk of page %h taken", vpn));
  endtask

  // A reserve walk that a mark sends back is queued again at its age and goes only to another
  // walker, while the reserve port offers the oldest entry that was not sent back
  task automatic test_requeue();
    int first;
    int second;
    int third;
    int requeues_before;
    logic [VpnWidth-1:0] first_vpn;
    logic [VpnWidth-1:0] second_vpn;
    logic [VpnWidth-1:0] third_vpn;
    progress("test: requeue from the reserve walker");
    flash_all();
    set_knobs(100, 100, 0, 100, 100, 100);
    first = small_region(1, 5);
    second = small_region(1, 6);
    third = small_region(1, 7);
    first_vpn = regions[first].base;
    second_vpn = regions[second].base;
    third_vpn = regions[third].base;
    requeues_before = requeues;

    // The first miss starts from the walk register, on the reserve walker in the model
    send(first, 0, AccLoad, 0, tile_epoch);
    take_walk(first_vpn);
    requeue_target = first_vpn;
    requeue_target_valid = 1'b1;

    // Two younger misses, one in the walk register and one queued behind it
    send(second, 0, AccLoad, 1, tile_epoch);
    send(third, 0, AccLoad, 1, tile_epoch);
    for (int i = 0; (i < DrainLimit) && (requeues == requeues_before); i++) begin
      @(posedge clk);
    end
    check(requeues == requeues_before + 1, "the reserve walk was sent back");
    repeat (4) @(posedge clk);
    check(walk_valid && (walk.req.vpn == second_vpn) && !walk_requeued,
          "walk register keeps the younger miss that it held");
    check(!reserve_valid, "reserve port idle while the walk register holds a miss not sent back");

    // Once the walk register moves on, the sent-back miss is the oldest and waits there
    take_walk(second_vpn);
    repeat (4) @(posedge clk);
    check(walk_valid && (walk.req.vpn == first_vpn) && walk_requeued,
          "sent-back miss offered again first, marked as requeued");
    check(reserve_valid && (reserve.req.vpn == third_vpn),
          "reserve port offers the oldest miss that was not sent back");
    set_knobs(100, 100, 100, 100, 2, 10);
    drain("requeue from the reserve walker");
    check(requeues == requeues_before + 1, "one requeue in the test");
  endtask

  // Requests wait while the epoch is not valid, the ring's in the admission queue
  task automatic test_epoch_invalid();
    int region;
    progress("test: no requests before the epoch is valid");
    set_knobs(100, 100, 100, 100, 4, 8);
    epoch_valid <= 1'b0;
    region = small_region(2, 1);
    send(region, 0, AccLoad, 0, tile_epoch);
    send(region, 0, AccLoad, 1, tile_epoch);
    repeat (20) @(posedge clk);
    check(pending.size() == 2, "no request taken while the epoch is not valid");
    check(!local_req_ready, "local ready low while the epoch is not valid");
    check((ring_queue.size() == 0) && (u_l2s.u_input.admit_count == 1),
          "ring request admitted into the queue while the epoch is not valid");
    epoch_valid <= 1'b1;
    drain("epoch valid");
  endtask

  // Run every test
  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 1;
    end
    $display("wren_l2s_tb: seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    next_requester = 0;
    total_walks = 0;
    walker_stalled = 1'b0;
    ctrl = '0;
    ctrl.l2_enable = 1'b1;
    clean_valid = 1'b0;
    glookup_valid = 1'b0;
    arm_single = 1'b0;
    arm_double = 1'b0;
    hold_valid = 1'b0;
    hold_requester = '0;
    requeue_rate = 0;
    requeues = 0;
    requeue_target_valid = 1'b0;
    walk_gate_valid = 1'b0;
    leaf_rate = 0;
    invalid_rate = 0;
    expect_tags = 1'b0;
    tagged_responses = 0;
    held_reports = 0;
    last_rsp_id = -1;
    set_knobs(100, 100, 100, 100, 4, 8);
    build_regions();
    rst_n = 1'b0;
    epoch_valid = 1'b0;
    tile_epoch = 100;
    reset_all(1'b0);

    directed = 1'b1;
    test_hit_latency();
    test_merge();
    test_merge_held();
    test_store_dirty();
    test_shared_result();
    test_reservation();
    test_over_cap();
    test_both_drops();
    test_local_cap_edge();
    test_epoch_clean();
    test_secded();
    test_glookup();
    test_stage_modes();
    test_inject_back_to_back();
    test_scan_yield();
    test_epoch_invalid();
    test_requeue();
    directed = 1'b0;
    requeue_rate = 5;
    leaf_rate = 50;
    invalid_rate = 5;
    test_random(3000, 1'b0);
    test_random(1500, 1'b1);

    check(err_admit_count == RemoteCap + 3, $sformatf(
          "%0d admission drops in the whole run, expected only the tests' %0d", err_admit_count,
          RemoteCap + 3));
    $display("wren_l2s_tb: %0d responses, %0d walks, %0d single and %0d double errors", responses,
             total_walks, err_single_count, err_double_count);
    $display("wren_l2s_tb: longest dispatch wait %0d other walks, %0d walks requeued",
             dispatch_wait_max, requeues);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wren_l2s_tb failed");
    end
    $finish;
  end

endmodule
