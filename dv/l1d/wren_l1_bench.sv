// L1 TLB testbench

module wren_l1_bench
  import wren_pkg::*;
#(
    parameter bit DataSide = 1'b1,
    parameter int unsigned RandomCycles = 20000
);

  localparam wren_cfg_t Cfg = WrenCfgDefault;
  localparam int unsigned Ports = DataSide ? 2 : 1;
  localparam int unsigned Entries = DataSide ? Cfg.l1d_entries : Cfg.l1i_entries;
  localparam wren_port_e PortCode = DataSide ? PortD : PortI;
  localparam int unsigned Timeout = 80;
  localparam int unsigned Retries = 2;
  localparam int unsigned RandomTimeout = 4 * Timeout;
  // The probe waits at least 4,096 cycles, then its entry asks for a broadcast
  localparam int unsigned ProbeWaitBound = 16 + 32 + 4096 + 64;
  localparam int unsigned DropReissueBound = 4;
  localparam int unsigned DropAnswerBound = 40;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;
  localparam longint MaxAge = 3000;
  localparam longint WatchdogCycles = 1500000;
  localparam int unsigned MaxErrorsShown = 40;
  localparam int unsigned TileId = 5;
  localparam int unsigned Homes = Cfg.num_tiles;
  localparam int unsigned TileBits = $clog2(Cfg.num_tiles);

  // Contexts of the model
  localparam int NumCtx = 6;
  localparam int HostSv39 = 0;
  localparam int HostSv48 = 1;
  localparam int GuestTwoStage = 2;
  localparam int GuestGOnly = 3;
  localparam int HostBare = 4;
  localparam int GuestSv48 = 5;
  localparam int HostGlobal = -1;

  typedef struct {
    bit virt;
    bit s1;
    bit s2;
    logic [3:0] s1_mode;
    logic [3:0] s2_mode;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
  } ctx_t;

  typedef struct {
    int ctx;
    logic [VpnWidth-1:0] base;
    wren_size_e size;
    wren_size_e vs_size;
    logic [VpnWidth-1:0] hot[3];
  } region_t;

  typedef struct {
    bit valid;
    logic [PpnWidth-1:0] ppn;
    logic [VpnWidth-1:0] gppn;
    logic [1:0] pbmt;
    bit global_map;
    bit implicit_access;
    logic [GpaWidth-1:0] pte_gpa;
    wren_perm_t s1;
    wren_perm_t s2;
    longint start;
    longint stop;
  } version_t;

  typedef struct {
    wren_lookup_req_t req;
    int ctx;
    longint accepted;
  } pending_t;

  typedef struct {
    wren_l2_req_t req;
    wren_l2_rsp_t rsp;
    bit read_done;
    bit lose;
    longint read_at;
    longint deliver_at;
  } walk_t;

  typedef struct {
    longint cycle;
    wren_l2_req_t req;
  } miss_seen_t;

  typedef struct {
    wren_lookup_req_t req;
    int ctx;
  } todo_t;

  typedef struct {
    int port;
    wren_lookup_req_t req;
    wren_fault_e fault;
    longint accepted;
    longint answered;
  } answer_seen_t;

  // DUT signals
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Ports-1:0] lookup_valid;
  logic [Ports-1:0] lookup_ready;
  wren_lookup_req_t [Ports-1:0] lookup_req;
  logic [Ports-1:0] rsp_valid;
  logic [Ports-1:0] rsp_ready;
  wren_lookup_rsp_t [Ports-1:0] rsp;
  logic miss_valid;
  logic miss_ready;
  wren_l2_req_t miss_req;
  logic fill_valid;
  wren_l2_rsp_t fill;
  logic clean_valid;
  logic clean_start;
  wren_l1_clean_t clean;
  logic [EpochWidth-1:0] epoch;
  logic accept;
  wren_ctrl_t ctrl;
  logic inject;
  logic inject_done;
  wren_err_t err_parity;
  wren_err_t err_retry;
  logic [Ports-1:0] lookup_event;
  logic [Ports-1:0] miss_event;
  logic [Homes-1:0] issue_ok;
  logic [Homes-1:0][TokenCountWidth-1:0] tokens_used;
  logic [Homes-1:0] token_wanted;
  logic [Homes-1:0] token_taken;
  logic release_valid;
  logic [EpochWidth-1:0] release_epoch;
  logic [ReleaseCountWidth-1:0] release_count;
  logic resync;

  // Model state
  ctx_t ctxs[NumCtx];
  region_t regions[$];
  version_t history[64][$];
  pending_t outstanding[int];
  bit strict[int];
  todo_t todo[Ports][$];
  walk_t walks[$];
  miss_seen_t miss_log[$];
  bit lossy[logic [VpnWidth-1:0]];
  bit lost_last[logic [VpnWidth-1:0]];
  int lossy_sender[logic [VpnWidth-1:0]];
  bit lossy_stores[logic [VpnWidth-1:0]];
  bit limit_allowed[logic [VpnWidth-1:0]];
  answer_seen_t answer_log[$];
  longint cycle = 0;
  longint last_latency = 0;
  longint last_fill = 0;
  longint last_accepted = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int tag_next = 0;
  int parity_events = 0;
  int retry_events = 0;
  int injections = 0;
  int releases = 0;
  logic [EpochWidth-1:0] last_release_epoch;
  int lookups_counted = 0;
  int lookups_seen = 0;
  int access_faults_allowed = 0;
  bit ring_refuses = 1'b0;
  int access_faults = 0;
  longint max_latency = 0;
  bit window_open = 1'b0;
  longint window_started = 0;

  // Knobs
  int issue_percent = 100;
  int rsp_ready_percent = 100;
  bit hold_ready[Ports];
  int miss_ready_percent = 100;
  int read_latency_min = 0;
  int read_latency_max = 4;
  int deliver_latency_max = 4;
  int lose_permille = 0;
  int duplicate_permille = 0;
  bit hold_fills = 1'b0;
  bit stale_in_window = 1'b0;
  bit home_lag = 1'b0;
  bit home_discards = 1'b1;
  longint lag_until = Never;
  logic [EpochWidth-1:0] lag_epoch;
  bit traffic_on = 1'b0;
  int unsigned token_cap = Cfg.l1d_miss_entries;
  int token_home = -1;
  int token_inflight = 0;
  int token_inflight_max = 0;
  logic [VpnWidth-1:0] fill_vpn;

  // Driver state
  logic [Ports-1:0] drive_valid;
  wren_lookup_req_t [Ports-1:0] drive_req;
  int drive_ctx[Ports];
  logic [Ports-1:0] sample_accept;
  logic [Ports-1:0] sample_rsp;
  wren_lookup_rsp_t [Ports-1:0] sample_rsp_data;
  logic sample_miss;
  wren_l2_req_t sample_miss_data;
  logic sample_parity;
  logic sample_retry;
  wren_severity_e sample_retry_severity;
  logic sample_inject_done;
  logic sample_fill;
  logic sample_release;
  logic [EpochWidth-1:0] sample_release_epoch;
  logic [ReleaseCountWidth-1:0] sample_release_count;
  logic [Ports-1:0] sample_lookup_event;

  always #5 clk = ~clk;

  // Answer a request for a broadcast as the shootdown engine would, with a broadcast that
  // moves the epoch on and cleans nothing, unless a case watches the request itself
  localparam int unsigned ResyncDelay = 64;
  bit answer_resync = 1'b1;
  int resync_held = 0;
  always @(posedge clk) begin
    #2;
    resync_held = (resync && answer_resync && !window_open) ? resync_held + 1 : 0;
    if (resync_held >= ResyncDelay) begin
      epoch = epoch + 1'b1;
      resync_held = 0;
    end
  end

  // Device under test
  if (DataSide) begin : g_dut
    wren_l1d #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .lookup_valid_i    (lookup_valid),
        .lookup_ready_o    (lookup_ready),
        .lookup_req_i      (lookup_req),
        .lookup_rsp_valid_o(rsp_valid),
        .lookup_rsp_ready_i(rsp_ready),
        .lookup_rsp_o      (rsp),
        .miss_valid_o      (miss_valid),
        .miss_ready_i      (miss_ready),
        .miss_req_o        (miss_req),
        .fill_valid_i      (fill_valid),
        .fill_i            (fill),
        .issue_ok_i        (issue_ok),
        .tokens_used_o     (tokens_used),
        .token_wanted_o    (token_wanted),
        .token_taken_o     (token_taken),
        .clean_valid_i     (clean_valid),
        .clean_start_i     (clean_start),
        .clean_i           (clean),
        .epoch_i           (epoch),
        .accept_i          (accept),
        .tile_id_i         (TileWidth'(TileId)),
        .ctrl_i            (ctrl),
        .inject_i          (inject),
        .inject_done_o     (inject_done),
        .err_parity_o      (err_parity),
        .err_retry_o       (err_retry),
        .lookup_event_o    (lookup_event),
        .miss_event_o      (miss_event),
        .release_valid_o   (release_valid),
        .release_epoch_o   (release_epoch),
        .release_count_o   (release_count),
        .resync_o          (resync)
    );
  end else begin : g_dut
    wren_l1i #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .lookup_valid_i    (lookup_valid[0]),
        .lookup_ready_o    (lookup_ready[0]),
        .lookup_req_i      (lookup_req[0]),
        .lookup_rsp_valid_o(rsp_valid[0]),
        .lookup_rsp_ready_i(rsp_ready[0]),
        .lookup_rsp_o      (rsp[0]),
        .miss_valid_o      (miss_valid),
        .miss_ready_i      (miss_ready),
        .miss_req_o        (miss_req),
        .fill_valid_i      (fill_valid),
        .fill_i            (fill),
        .issue_ok_i        (issue_ok),
        .tokens_used_o     (tokens_used),
        .token_wanted_o    (token_wanted),
        .token_taken_o     (token_taken),
        .clean_valid_i     (clean_valid),
        .clean_start_i     (clean_start),
        .clean_i           (clean),
        .epoch_i           (epoch),
        .accept_i          (accept),
        .tile_id_i         (TileWidth'(TileId)),
        .ctrl_i            (ctrl),
        .inject_i          (inject),
        .inject_done_o     (inject_done),
        .err_parity_o      (err_parity),
        .err_retry_o       (err_retry),
        .lookup_event_o    (lookup_event[0]),
        .miss_event_o      (miss_event[0]),
        .release_valid_o   (release_valid),
        .release_epoch_o   (release_epoch),
        .release_count_o   (release_count),
        .resync_o          (resync)
    );
  end

  // Stand in for the ring interface, which offers a home's tokens up to its cap
  always_comb begin
    for (int h = 0; h < Homes; h++) issue_ok[h] = 32'(tokens_used[h]) < token_cap;
  end

  // Count the requests of the watched home that its model holds
  always @(posedge clk) begin
    if (rst_n && (token_home >= 0)) begin
      token_inflight = 0;
      foreach (walks[w]) begin
        if (!walks[w].lose && (home_hash(walks[w].req.vpn, '0, TileBits) == TileWidth'(token_home)))
        begin
          token_inflight++;
        end
      end
      if (token_inflight > token_inflight_max) token_inflight_max = token_inflight;
      if (32'(tokens_used[token_home]) > token_cap) begin
        fail($sformatf(
             "home %0d holds %0d tokens over its cap of %0d",
             token_home,
             tokens_used[token_home],
             token_cap
             ));
      end
    end
  end

  // Reference model

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrorsShown) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Pages covered by a page size
  function automatic longint unsigned span(wren_size_e size);
    unique case (size)
      Size64K:  return 64'd16;
      Size2M:   return 64'd512;
      Size1G:   return 64'd512 * 512;
      Size512G: return 64'd512 * 512 * 512;
      default:  return 64'd1;
    endcase
  endfunction

  // Needs of a lookup as the privileged specification reads them
  function automatic wren_needs_t needs_of(wren_lookup_req_t req);
    wren_needs_t needs;
    needs.access = req.access;
    needs.priv = req.priv;
    needs.virt = req.virt && (req.priv != PrivM);
    needs.sum = req.ctx.sum;
    needs.mxr = req.ctx.mxr;
    needs.vs_sum = req.ctx.vs_sum;
    needs.vs_mxr = req.ctx.vs_mxr;
    return needs;
  endfunction

  // First-stage leaf permission
  function automatic bit stage1_allows(wren_needs_t needs, wren_perm_t pte);
    bit sum_on;
    bit mxr_on;
    bit rights;
    sum_on = needs.virt ? needs.vs_sum : needs.sum;
    mxr_on = needs.mxr || (needs.virt && needs.vs_mxr);
    if (needs.access == AccLoad) rights = pte.r || (mxr_on && pte.x);
    else if (needs.access == AccStore) rights = pte.w;
    else rights = pte.x;
    if (!rights) return 1'b0;
    if (needs.priv == PrivU) return pte.u;
    if (pte.u) return sum_on && (needs.access != AccExec);
    return 1'b1;
  endfunction

  // G-stage leaf permission, always checked as user
  function automatic bit stage2_allows(wren_needs_t needs, wren_perm_t pte);
    if (!pte.u) return 1'b0;
    if (needs.access == AccLoad) return pte.r || (needs.mxr && pte.x);
    if (needs.access == AccStore) return pte.w;
    return pte.x;
  endfunction

  // Context of a miss request
  function automatic int ctx_of_miss(wren_l2_req_t req);
    for (int c = 0; c < NumCtx; c++) begin
      if (ctxs[c].virt != req.needs.virt) continue;
      if (ctxs[c].s1 != (req.stage1.mode != ModeBare)) continue;
      if (ctxs[c].s2 != (req.stage2.mode != ModeBare)) continue;
      if (ctxs[c].s1 && (ctxs[c].asid != req.stage1.asid)) continue;
      if (ctxs[c].virt && (ctxs[c].vmid != req.stage2.vmid)) continue;
      if (ctxs[c].s1 && (mode_of(ctxs[c].s1_mode) != req.stage1.mode)) continue;
      return c;
    end
    return -1;
  endfunction

  // Region holding a page of a context
  function automatic int find_region(int c, logic [VpnWidth-1:0] vpn);
    for (int r = 0; r < regions.size(); r++) begin
      bit owner;
      owner = (regions[r].ctx == c)
          || ((regions[r].ctx == HostGlobal) && !ctxs[c].virt && ctxs[c].s1);
      if (owner && (vpn >= regions[r].base) && (longint'(64'(vpn) - 64'(regions[r].base)) < longint'(span(
              regions[r].vs_size
          )))) begin
        return r;
      end
    end
    return -1;
  endfunction

  // Fault of an address outside the translation range, or none
  function automatic wren_fault_e address_fault(wren_lookup_req_t req, int c);
    logic [VaWidth-1:0] va;
    va = req.vaddr;
    if (req.priv == PrivM) return FaultNone;
    if (ctxs[c].s1) begin
      if (mode_of(ctxs[c].s1_mode) == ModeSv39) begin
        if (va[63:38] != '0 && va[63:38] != '1) return FaultPage;
      end else if (va[63:47] != '0 && va[63:47] != '1) begin
        return FaultPage;
      end
    end else if (ctxs[c].s2) begin
      if (mode_of(ctxs[c].s2_mode) == ModeSv39) begin
        if (va[63:41] != '0) return FaultGuest;
      end else if (va[63:50] != '0) begin
        return FaultGuest;
      end
    end
    return FaultNone;
  endfunction

  // Expected answer of a lookup under one version of its page
  function automatic wren_lookup_rsp_t expect_under(wren_lookup_req_t req, int c, int r,
                                                    version_t version);
    wren_lookup_rsp_t answer;
    wren_needs_t needs;
    logic [VpnWidth-1:0] vpn;
    longint unsigned delta;
    answer = '0;
    answer.tag = req.tag;
    answer.size = Size4K;
    needs = needs_of(req);
    vpn = req.vaddr[PageOffsetWidth+:VpnWidth];
    if ((req.priv == PrivM) || (!ctxs[c].s1 && !ctxs[c].s2)) begin
      if (req.vaddr[VaWidth-1:PaWidth] != '0) answer.fault = FaultAccess;
      else answer.ppn = req.vaddr[PageOffsetWidth+:PpnWidth];
      return answer;
    end
    answer.fault = address_fault(req, c);
    if (answer.fault == FaultGuest) answer.gpa = req.vaddr[GpaWidth-1:0];
    if (answer.fault != FaultNone) return answer;
    if ((r < 0) || !version.valid) begin
      answer.fault = ctxs[c].s1 ? FaultPage : FaultGuest;
      if (!ctxs[c].s1) answer.gpa = req.vaddr[GpaWidth-1:0];
      return answer;
    end
    delta = longint'(64'(vpn) - 64'(regions[r].base));
    if (ctxs[c].s1 && !stage1_allows(needs, version.s1)) begin
      answer.fault = FaultPage;
      return answer;
    end
    if (ctxs[c].s2 && !stage2_allows(needs, version.s2)) begin
      answer.fault = FaultGuest;
      if (ctxs[c].s1) begin
        answer.gpa = version.implicit_access ? version.pte_gpa :
            {version.gppn + VpnWidth'(delta), req.vaddr[PageOffsetWidth-1:0]};
        answer.implicit_access = version.implicit_access;
      end else begin
        answer.gpa = req.vaddr[GpaWidth-1:0];
      end
      return answer;
    end
    answer.ppn  = version.ppn + PpnWidth'(delta);
    answer.size = regions[r].size;
    answer.pbmt = version.pbmt;
    return answer;
  endfunction

  // Compare an answer with one expectation
  function automatic bit same_answer(wren_lookup_rsp_t got, wren_lookup_rsp_t want);
    if (got.fault != want.fault) return 1'b0;
    if (got.fault == FaultNone) begin
      return (got.ppn == want.ppn) && (got.size == want.size) && (got.pbmt == want.pbmt);
    end
    if (got.fault == FaultGuest) begin
      return (got.gpa == want.gpa) && (got.implicit_access == want.implicit_access);
    end
    return 1'b1;
  endfunction

  // Check a response against every version live during the request
  function automatic void check_response(int port, wren_lookup_rsp_t got);
    int key;
    pending_t pend;
    int r;
    bit legal;
    bit lost;
    logic [VpnWidth-1:0] vpn;
    wren_lookup_rsp_t want;
    version_t none;
    key = port * 256 + int'(got.tag);
    if (!outstanding.exists(key)) begin
      fail($sformatf("port %0d response with unknown tag %0d", port, got.tag));
      return;
    end
    pend = outstanding[key];
    last_latency = cycle - pend.accepted;
    last_accepted = pend.accepted;
    if (last_latency > max_latency) max_latency = last_latency;
    if (got.fault == FaultAccess) access_faults++;
    answer_log.push_back('{port: port, req: pend.req, fault: got.fault, accepted: pend.accepted,
                         answered: cycle});
    outstanding.delete(key);
    if (strict.exists(key)) strict.delete(key);
    r = find_region(pend.ctx, pend.req.vaddr[PageOffsetWidth+:VpnWidth]);
    legal = 1'b0;
    none = '{default: 0};
    if (r < 0) begin
      want  = expect_under(pend.req, pend.ctx, r, none);
      legal = same_answer(got, want);
    end else begin
      foreach (history[r][v]) begin
        longint live_from;
        live_from = strict.exists(key) ? cycle : pend.accepted;
        if ((history[r][v].start <= cycle) && (history[r][v].stop >= live_from)) begin
          want = expect_under(pend.req, pend.ctx, r, history[r][v]);
          if (same_answer(got, want)) legal = 1'b1;
        end
      end
    end
    vpn  = pend.req.vaddr[PageOffsetWidth+:VpnWidth];
    lost = lossy.exists(vpn) || lossy_sender.exists(vpn) || lossy_stores.exists(vpn) ||
        limit_allowed.exists(vpn);
    if (!legal && (got.fault == FaultAccess) && (ring_refuses || lost)) legal = 1'b1;
    if (!legal) begin
      fail({
           $sformatf(
               "port %0d tag %0d ctx %0d va %h access %0d priv %0d: ",
               port,
               got.tag,
               pend.ctx,
               pend.req.vaddr,
               pend.req.access,
               pend.req.priv
           ),
           $sformatf(
               "got fault %0d ppn %h size %0d pbmt %0d gpa %h, ",
               got.fault,
               got.ppn,
               got.size,
               got.pbmt,
               got.gpa
           ),
           $sformatf(
               "want fault %0d ppn %h size %0d gpa %h", want.fault, want.ppn, want.size, want.gpa
           )
           });
    end
  endfunction

  // Epoch of the home slice, which may lag this tile
  function automatic logic [EpochWidth-1:0] home_epoch();
    return home_lag ? lag_epoch : epoch;
  endfunction

  // Walk a miss the way a slice answers it
  function automatic wren_l2_rsp_t walk(wren_l2_req_t req);
    wren_l2_rsp_t answer;
    int c;
    int r;
    int v;
    longint unsigned delta;
    answer = '0;
    answer.requester = req.requester;
    answer.issue_epoch = req.epoch;
    answer.epoch = home_epoch();
    c = ctx_of_miss(req);
    if (c < 0) begin
      fail($sformatf("miss with unknown context, vpn %h", req.vpn));
      answer.fault = FaultAccess;
      return answer;
    end
    r = find_region(c, req.vpn);
    v = (r < 0) ? -1 : history[r].size() - 1;
    if ((r >= 0) && ((window_open && stale_in_window) || home_lag) && (v > 0)
        && (history[r][v].start >= window_started)) begin
      v--;
    end
    if ((r < 0) || !history[r][v].valid) begin
      answer.fault = ctxs[c].s1 ? FaultPage : FaultGuest;
      answer.gpa   = {req.vpn, 12'h0};
      return answer;
    end
    delta = longint'(64'(req.vpn) - 64'(regions[r].base));
    if (ctxs[c].s1 && !stage1_allows(req.needs, history[r][v].s1)) begin
      answer.fault = FaultPage;
      return answer;
    end
    if (ctxs[c].s2 && !stage2_allows(req.needs, history[r][v].s2)) begin
      answer.fault = FaultGuest;
      answer.gpa = ctxs[c].s1 ? {history[r][v].gppn + VpnWidth'(delta), 12'h0} : {req.vpn, 12'h0};
      answer.implicit_access = ctxs[c].s1 && history[r][v].implicit_access;

      // Return the faulting PTE's address for an implicit access
      if (answer.implicit_access) answer.gpa = history[r][v].pte_gpa;
      return answer;
    end

    // Set D for a store, as the walker does
    if (req.needs.access == AccStore) begin
      history[r][v].s1.d = 1'b1;
      history[r][v].s2.d = 1'b1;
    end
    answer.xlate.ppn = (history[r][v].ppn +
                        PpnWidth'(delta)) & ~PpnWidth'(span(regions[r].size) - 1);
    answer.xlate.size = regions[r].size;
    answer.xlate.vs_size = regions[r].vs_size;
    answer.xlate.pbmt = history[r][v].pbmt;
    answer.xlate.global_map = history[r][v].global_map;
    answer.xlate.s1_bare = !ctxs[c].s1;
    answer.xlate.s1 = ctxs[c].s1 ? history[r][v].s1 : '0;
    answer.xlate.s2_bare = !ctxs[c].s2;
    answer.xlate.s2 = ctxs[c].s2 ? history[r][v].s2 : '0;
    return answer;
  endfunction

  // Random leaf permissions
  function automatic wren_perm_t random_perm(bit stage2);
    wren_perm_t perm;
    perm.r = $urandom_range(99) < 75;
    perm.w = perm.r && ($urandom_range(99) < 60);
    perm.x = $urandom_range(99) < 45;
    if (!perm.r && !perm.x) perm.x = 1'b1;
    perm.u = stage2 ? ($urandom_range(99) < 90) : ($urandom_range(99) < 50);
    perm.d = $urandom_range(99) < 50;
    return perm;
  endfunction

  // Random version of a region
  function automatic version_t random_version(int r);
    version_t version;
    longint unsigned align;
    align = span(regions[r].vs_size);
    version.valid = $urandom_range(99) < 92;
    version.ppn = PpnWidth'(({$urandom, $urandom} % 64'h0000_0400_0000) * align);
    version.gppn = VpnWidth'(({$urandom, $urandom} % 64'h0000_0010_0000) * align);
    version.pbmt = 2'($urandom_range(2));
    version.global_map = regions[r].ctx == HostGlobal;
    version.implicit_access = 1'($urandom_range(1));
    version.pte_gpa = GpaWidth'({$urandom, $urandom, 3'b000});
    version.s1 = random_perm(1'b0);
    version.s2 = random_perm(1'b1);
    version.start = cycle;
    version.stop = Never;
    return version;
  endfunction

  // Add a region with three hot pages
  function automatic int add_region(int c, int slot, wren_size_e size, wren_size_e vs_size);
    region_t region;
    int r;
    region.ctx = c;
    region.size = size;
    region.vs_size = vs_size;
    region.base = (vs_size == Size512G) ? VpnWidth'(slot) << 27 : VpnWidth'(slot) << 18;
    region.hot[0] = region.base;
    region.hot[1] = region.base + VpnWidth'(span(size));
    region.hot[2] = region.base +
        VpnWidth'($urandom_range(int'(span(vs_size) > 64'd4096 ? 64'd4095 : span(vs_size) - 1)));
    if (region.hot[1] >= region.base + VpnWidth'(span(vs_size))) region.hot[1] = region.base;
    regions.push_back(region);
    r = regions.size() - 1;
    history[r].push_back(random_version(r));
    return r;
  endfunction

  // Lookup request for a page of a context
  function automatic wren_lookup_req_t make_request(int c, logic [VpnWidth-1:0] vpn,
                                                    wren_access_e access, wren_priv_e priv);
    wren_lookup_req_t req;
    req = '0;
    req.vaddr = {{(VaWidth - VpnWidth - PageOffsetWidth) {1'b0}}, vpn, PageOffsetWidth'($urandom)};
    req.access = access;
    req.priv = priv;
    req.virt = ctxs[c].virt;
    req.ctx.satp_mode = ctxs[c].virt ? SatpModeSv48 : ctxs[c].s1_mode;
    req.ctx.satp_asid = ctxs[c].virt ? AsidWidth'($urandom) : ctxs[c].asid;
    req.ctx.satp_ppn = PpnWidth'($urandom);
    req.ctx.vsatp_mode = ctxs[c].virt ? ctxs[c].s1_mode : SatpModeSv39;
    req.ctx.vsatp_asid = ctxs[c].virt ? ctxs[c].asid : AsidWidth'($urandom);
    req.ctx.vsatp_ppn = PpnWidth'($urandom);
    req.ctx.hgatp_mode = ctxs[c].virt ? ctxs[c].s2_mode : SatpModeSv39;
    req.ctx.hgatp_vmid = ctxs[c].virt ? ctxs[c].vmid : VmidWidth'($urandom);
    req.ctx.hgatp_ppn = PpnWidth'($urandom);
    req.ctx.sum = 1'($urandom_range(1));
    req.ctx.mxr = $urandom_range(99) < 20;
    req.ctx.vs_sum = 1'($urandom_range(1));
    req.ctx.vs_mxr = $urandom_range(99) < 20;
    req.ctx.adue = 1'b1;
    req.ctx.vs_adue = 1'b1;
    req.ctx.pbmte = 1'b1;
    req.ctx.vs_pbmte = 1'b1;
    return req;
  endfunction

  // Set up contexts and regions
  task automatic build_model();
    ctxs[HostSv39] = '{
        virt: 0,
        s1: 1,
        s2: 0,
        s1_mode: SatpModeSv39,
        s2_mode: SatpModeBare,
        asid: 16'h0005,
        vmid: '0
    };
    ctxs[HostSv48] = '{
        virt: 0,
        s1: 1,
        s2: 0,
        s1_mode: SatpModeSv48,
        s2_mode: SatpModeBare,
        asid: 16'h0007,
        vmid: '0
    };
    ctxs[GuestTwoStage] = '{
        virt: 1,
        s1: 1,
        s2: 1,
        s1_mode: SatpModeSv39,
        s2_mode: SatpModeSv39,
        asid: 16'h0003,
        vmid: 14'h009
    };
    ctxs[GuestGOnly] = '{
        virt: 1,
        s1: 0,
        s2: 1,
        s1_mode: SatpModeBare,
        s2_mode: SatpModeSv48,
        asid: 16'h0000,
        vmid: 14'h009
    };
    ctxs[HostBare] = '{
        virt: 0,
        s1: 0,
        s2: 0,
        s1_mode: SatpModeBare,
        s2_mode: SatpModeBare,
        asid: 16'h0005,
        vmid: '0
    };
    ctxs[GuestSv48] = '{
        virt: 1,
        s1: 1,
        s2: 1,
        s1_mode: SatpModeSv48,
        s2_mode: SatpModeSv48,
        asid: 16'h0003,
        vmid: 14'h011
    };
    void'(add_region(HostSv39, 1, Size4K, Size4K));
    void'(add_region(HostSv39, 2, Size64K, Size64K));
    void'(add_region(HostSv39, 3, Size2M, Size2M));
    void'(add_region(HostSv39, 4, Size1G, Size1G));
    void'(add_region(HostSv39, 5, Size4K, Size4K));
    void'(add_region(HostSv39, 6, Size2M, Size2M));
    void'(add_region(HostSv48, 1, Size4K, Size4K));
    void'(add_region(HostSv48, 2, Size2M, Size2M));
    void'(add_region(HostSv48, 1, Size512G, Size512G));
    void'(add_region(HostSv48, 3, Size64K, Size64K));
    void'(add_region(HostGlobal, 20, Size4K, Size4K));
    void'(add_region(HostGlobal, 21, Size2M, Size2M));
    void'(add_region(GuestTwoStage, 1, Size4K, Size4K));
    void'(add_region(GuestTwoStage, 2, Size4K, Size2M));
    void'(add_region(GuestTwoStage, 3, Size2M, Size2M));
    void'(add_region(GuestTwoStage, 4, Size64K, Size64K));
    void'(add_region(GuestTwoStage, 5, Size2M, Size1G));
    void'(add_region(GuestGOnly, 1, Size4K, Size4K));
    void'(add_region(GuestGOnly, 2, Size2M, Size2M));
    void'(add_region(GuestGOnly, 900, Size1G, Size1G));
    void'(add_region(GuestSv48, 1, Size4K, Size4K));
    void'(add_region(GuestSv48, 2, Size64K, Size64K));
    void'(add_region(GuestSv48, 3, Size4K, Size2M));
  endtask

  // Version with fixed permissions, live from now and fenced by the caller
  task automatic push_version(int r, bit valid, bit s1_d, bit s2_w);
    version_t version;
    version = random_version(r);
    version.valid = valid;
    version.s1 = '{r: 1, w: 1, x: 1, u: 0, d: s1_d};
    version.s2 = '{r: 1, w: s2_w, x: 1, u: 1, d: 1};
    history[r][history[r].size()-1].stop = Never;
    history[r].push_back(version);
  endtask

  // Version with fixed permissions, fenced with a full flush
  task automatic set_version(int r, bit valid, bit s1_d, bit s2_w);
    push_version(r, valid, s1_d, s2_w);
    fence(
        '{
            kind: FenceSfenceVma,
            use_addr: 1'b0,
            use_id: 1'b0,
            full: 1'b1,
            vpn: '0,
            asid: '0,
            vmid: '0
        },
        1);
    history[r][history[r].size()-2].stop = cycle;
  endtask

  // Bus-functional models

  // Drive the core ports, the miss port and fills
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (!drive_valid[p] && (todo[p].size() != 0) && ($urandom_range(
                99
            ) < issue_percent) && (outstanding.size() < 200)) begin
          todo_t item;
          item = todo[p].pop_front();
          drive_valid[p] = 1'b1;
          drive_req[p] = item.req;

          // Skip tags still outstanding on this port, since the ports share one counter
          while (outstanding.exists(p * 256 + (tag_next % 256))) tag_next++;
          drive_req[p].tag = CoreTagWidth'(tag_next);
          drive_ctx[p] = item.ctx;
          tag_next++;
        end
        rsp_ready[p] = ($urandom_range(99) < rsp_ready_percent) && !hold_ready[p];
      end
      miss_ready = $urandom_range(99) < miss_ready_percent;
      fill_valid = 1'b0;
      fill = '0;
      if (!hold_fills) begin
        for (int w = 0; w < walks.size(); w++) begin
          if (walks[w].read_done && (walks[w].deliver_at <= cycle)) begin
            if (!walks[w].lose) begin
              fill_valid = 1'b1;
              fill = walks[w].rsp;
              fill_vpn = walks[w].req.vpn;
            end
            if ($urandom_range(999) < duplicate_permille) begin
              walks[w].deliver_at = cycle + longint'($urandom_range(60, 10));
            end else begin
              walks.delete(w);
            end
            break;
          end
        end
      end
    end else begin
      drive_valid = '0;
      rsp_ready   = '0;
      miss_ready  = 1'b0;
      fill_valid  = 1'b0;
    end
    lookup_valid = drive_valid;
    lookup_req   = drive_req;

    // Sample handshakes once the inputs have settled
    #1;
    sample_accept = lookup_valid & lookup_ready;
    sample_rsp = rsp_valid & rsp_ready;
    sample_rsp_data = rsp;
    sample_miss = miss_valid && miss_ready;
    sample_miss_data = miss_req;
    sample_parity = err_parity.valid;
    sample_retry = err_retry.valid;
    sample_retry_severity = err_retry.severity;
    sample_inject_done = inject_done;
    sample_fill = fill_valid;
    sample_release = release_valid;
    sample_release_epoch = release_epoch;
    sample_release_count = release_count;
    sample_lookup_event = lookup_event;
  end

  // Account for the transfers of the edge
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (sample_lookup_event[p]) lookups_counted++;
        if (sample_accept[p]) begin
          if (!accept) fail("lookup accepted while accept is low");
          outstanding[p*256+int'(drive_req[p].tag)] = '{
              req: drive_req[p],
              ctx: drive_ctx[p],
              accepted: cycle
          };
          drive_valid[p] = 1'b0;
          lookups_seen++;
        end
        if (sample_rsp[p]) check_response(p, sample_rsp_data[p]);
      end
      if (sample_miss) begin
        walk_t item;
        logic [VpnWidth-1:0] vpn;
        int sender;
        vpn = sample_miss_data.vpn;
        if (sample_miss_data.requester.tile != TileWidth'(TileId)) fail("miss with wrong tile");
        if (sample_miss_data.requester.port != PortCode) fail("miss with wrong port");
        miss_log.push_back('{cycle: cycle, req: sample_miss_data});
        item.req = sample_miss_data;
        item.rsp = '0;
        item.read_done = 1'b0;
        // Lose at random, but never a page's two misses in a row, so that random traffic stays
        // clear of the retry limit
        item.lose = (($urandom_range(999) < lose_permille) &&
                     !lost_last.exists(sample_miss_data.vpn)) || lossy.exists(sample_miss_data.vpn);

        // Lose every miss from the entry that sent the page's first miss, or every store miss
        if (lossy_sender.exists(vpn) && (lossy_sender[vpn] < 0)) begin
          lossy_sender[vpn] = int'(sample_miss_data.requester.entry);
        end
        sender = int'(sample_miss_data.requester.entry);
        if (lossy_sender.exists(vpn) && (lossy_sender[vpn] == sender)) item.lose = 1'b1;
        if (lossy_stores.exists(vpn) && (sample_miss_data.needs.access == AccStore)) begin
          item.lose = 1'b1;
        end

        // Discard a request whose entry still has an earlier one inside the same home
        if (home_discards) begin
          foreach (walks[w]) begin
            if (!walks[w].lose && (walks[w].req.requester.tile == sample_miss_data.requester.tile)
                && (walks[w].req.requester.port == sample_miss_data.requester.port)
                && (walks[w].req.requester.entry == sample_miss_data.requester.entry)
                && (home_hash(walks[w].req.vpn, '0, TileBits) == home_hash(vpn, '0, TileBits)))
            begin
              item.lose = 1'b1;
            end
          end
        end
        if (item.lose) begin
          lost_last[sample_miss_data.vpn] = 1'b1;
        end else if (lost_last.exists(sample_miss_data.vpn)) begin
          lost_last.delete(sample_miss_data.vpn);
        end
        item.read_at = cycle + longint'(read_latency_min) +
            longint'($urandom_range(read_latency_max));
        item.deliver_at = Never;
        walks.push_back(item);
      end
      if (sample_parity) parity_events++;
      if (sample_retry) retry_events++;
      if (sample_retry && (sample_retry_severity != SevFatal)) fail("retry event not fatal");
      if (sample_inject_done) injections++;
      if (sample_fill) last_fill = cycle;
      if (sample_release) begin
        releases += int'(sample_release_count);
        last_release_epoch = sample_release_epoch;
      end
    end

    // Read the tables for walks whose epoch the slice has reached
    foreach (walks[w]) begin
      if (!walks[w].read_done && (walks[w].read_at <= cycle) && !epoch_newer(
              walks[w].req.epoch, home_epoch()
          )) begin
        walks[w].rsp = walk(walks[w].req);
        walks[w].read_done = 1'b1;
        walks[w].deliver_at = cycle + longint'($urandom_range(deliver_latency_max));
      end
    end

    // Bound the age of every request
    foreach (outstanding[key]) begin
      if (cycle - outstanding[key].accepted > MaxAge) begin
        fail($sformatf("request %0d unanswered after %0d cycles", key, MaxAge));
        outstanding.delete(key);
      end
    end

    if (home_lag && (cycle >= lag_until)) begin
      home_lag  = 1'b0;
      lag_until = Never;
    end

    if (cycle > WatchdogCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // Test steps, run between the clock edges

  // Wait whole cycles
  task automatic step(int cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  // Queue a lookup
  task automatic send(int port, int c, logic [VpnWidth-1:0] vpn, wren_access_e access,
                      wren_priv_e priv);
    todo[port].push_back('{req: make_request(c, vpn, access, priv), ctx: c});
  endtask

  // Wait until every lookup and miss has finished
  task automatic settle(int limit);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit; i++) begin
      bit busy;
      busy = (outstanding.size() != 0) || (walks.size() != 0) || miss_valid || (drive_valid != '0);
      for (int p = 0; p < Ports; p++) busy |= todo[p].size() != 0;
      quiet = busy ? 0 : quiet + 1;
      if (quiet >= 8) return;
      step(1);
    end
    fail($sformatf("traffic did not settle: %0d lookups, %0d walks, miss %0d", outstanding.size(),
                   walks.size(), miss_valid));
  endtask

  // Count misses to a page since a cycle
  function automatic int misses_since(longint since, logic [VpnWidth-1:0] vpn);
    int count;
    count = 0;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > since) && (miss_log[m].req.vpn == vpn)) count++;
    end
    return count;
  endfunction

  // Count misses to a page sent up to the last answer of that page since a point in the log.
  // An answered entry may send its request again afterwards while it waits for its answers.
  function automatic int misses_answered(longint since, int from, logic [VpnWidth-1:0] vpn);
    longint last_answer;
    int count;
    last_answer = since;
    for (int a = from; a < answer_log.size(); a++) begin
      if ((answer_log[a].req.vaddr[PageOffsetWidth+:VpnWidth] == vpn) &&
          (answer_log[a].answered > last_answer)) begin
        last_answer = answer_log[a].answered;
      end
    end
    count = 0;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > since) && (miss_log[m].cycle <= last_answer) &&
          (miss_log[m].req.vpn == vpn)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Run one cleaning window and advance the epoch
  task automatic fence(wren_inv_op_t op, int length);
    logic [EpochWidth-1:0] next_epoch;
    next_epoch = epoch + 1'b1;
    clean.op = op;
    clean.epoch = next_epoch;
    clean_valid = 1'b1;
    clean_start = 1'b1;
    window_open = 1'b1;
    step(1);
    clean_start = 1'b0;
    step(length);
    clean_valid = 1'b0;
    epoch = next_epoch;
    window_open = 1'b0;
  endtask

  // Change a region and fence it with a matching operation
  task automatic change_and_fence(int r, int kind, int length);
    wren_inv_op_t op;
    int c;
    logic [VpnWidth-1:0] address;
    c = regions[r].ctx;
    address = regions[r].base + VpnWidth'($urandom % span(regions[r].vs_size));
    op = '0;
    op.vpn = address;
    if (kind == 0) begin
      op.full = 1'b1;
    end else if ((c == HostGlobal) || !ctxs[c].virt) begin
      op.kind = FenceSfenceVma;
      op.use_addr = (c == HostGlobal) || (kind == 1) || (kind == 3);
      op.use_id = (c != HostGlobal) && (kind != 1);
      op.asid = (c == HostGlobal) ? 16'h0 : ctxs[c].asid;
    end else if (kind == 4) begin
      op.kind   = FenceHfenceGvma;
      op.use_id = 1'($urandom_range(1));
      op.vmid   = ctxs[c].vmid;
    end else begin
      op.kind = FenceHfenceVvma;
      op.use_addr = (kind == 1) || (kind == 3) || !ctxs[c].s1;
      op.use_id = ctxs[c].s1 && (kind != 1);
      op.asid = ctxs[c].asid;
      op.vmid = ctxs[c].vmid;
    end
    window_started = cycle;
    history[r][history[r].size()-1].stop = Never;
    history[r].push_back(random_version(r));
    history[r][history[r].size()-1].start = cycle;
    if (!home_lag && ($urandom_range(1) != 0)) begin
      home_lag  = 1'b1;
      lag_epoch = epoch;
    end
    fence(op, length);
    history[r][history[r].size()-2].stop = cycle;
    if (home_lag) lag_until = cycle + longint'($urandom_range(30));
  endtask

  // Reset the unit in mid-traffic, keeping fills in flight
  task automatic reset_unit(int accept_delay);
    rst_n  = 1'b0;
    accept = 1'b0;
    outstanding.delete();
    drive_valid = '0;
    step(3);
    epoch = epoch + 1'b1;
    rst_n = 1'b1;
    step(accept_delay);
    accept = 1'b1;
  endtask

  // Record the outcome of one test
  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Directed tests

  // Hits answered in the next cycle, merges across ports
  task automatic test_basic();
    int start_errors;
    longint mark;
    int r;
    start_errors = errors;
    $display("test basic: hits, misses and merges");
    r = find_region(HostSv39, regions[0].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    for (int p = 0; p < Ports; p++)
      send(p, HostSv39, regions[r].base, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(0, regions[r].base) != 1) fail("two ports to one page did not merge");
    mark = cycle;
    send(0, HostSv39, regions[r].base, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(mark, regions[r].base) != 0) fail("repeated lookup missed");
    if (last_latency != 1) fail($sformatf("hit answered after %0d cycles", last_latency));
    foreach (regions[i]) begin
      for (int h = 0; h < 3; h++) begin
        int c;
        c = (regions[i].ctx == HostGlobal) ? HostSv48 : regions[i].ctx;
        send(h % Ports, c, regions[i].hot[h], DataSide ? AccLoad : AccExec, PrivS);
      end
    end
    settle(4000);
    foreach (regions[i]) begin
      int c;
      c = (regions[i].ctx == HostGlobal) ? HostSv39 : regions[i].ctx;
      send(0, c, regions[i].hot[0], DataSide ? AccLoad : AccExec, PrivU);
      send(Ports - 1, HostBare, regions[i].hot[1], DataSide ? AccStore : AccExec, PrivS);
    end
    settle(4000);
    finish_test("basic", start_errors);
  endtask

  // Lookups of one page under different walk enables each send their own miss
  task automatic test_enables();
    int start_errors;
    int r;
    int misses;
    longint mark;
    logic [VpnWidth-1:0] page;
    wren_inv_op_t op;
    wren_lookup_req_t without_adue;
    wren_lookup_req_t with_adue;
    start_errors = errors;
    $display("test enables: lookups under different walk enables do not share a miss");
    r = find_region(HostSv39, regions[0].base);
    page = regions[r].hot[1];
    set_version(r, 1'b1, 1'b1, 1'b1);
    op = '0;
    op.full = 1'b1;
    fence(op, 4);
    settle(400);

    // Hold the fills until both lookups have missed, so the second cannot hit
    hold_fills = 1'b1;
    mark = cycle;
    without_adue = make_request(HostSv39, page, DataSide ? AccStore : AccExec, PrivS);
    without_adue.ctx.adue = 1'b0;
    with_adue = without_adue;
    with_adue.ctx.adue = 1'b1;
    todo[0].push_back('{req: without_adue, ctx: HostSv39});
    todo[Ports-1].push_back('{req: with_adue, ctx: HostSv39});
    while ((todo[0].size() != 0) || (todo[Ports-1].size() != 0) || (drive_valid != '0)) step(1);
    step(4);
    hold_fills = 1'b0;
    settle(400);
    misses = misses_since(mark, page);
    if (misses != 2)
      fail($sformatf("lookups under different enables sent %0d misses, want 2", misses));
    finish_test("enables", start_errors);
  endtask

  // Misses issued in the cycle after the lookup, answered in the cycle after the fill
  task automatic test_timeline();
    int start_errors;
    int r;
    longint issued;
    longint filled;
    longint mark;
    wren_inv_op_t op;
    start_errors = errors;
    $display("test timeline: miss issue and fill answer cycles");
    r = find_region(HostSv39, regions[0].base);
    read_latency_max = 0;
    deliver_latency_max = 0;
    op = '0;
    op.full = 1'b1;
    fence(op, 4);
    settle(400);
    send(0, HostSv39, regions[r].base, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    issued = (miss_log.size() == 0) ? -1 : miss_log[miss_log.size()-1].cycle - last_accepted;
    filled = last_fill - last_accepted;
    $display("timeline: miss issued in cycle %0d, fill in cycle %0d, answer in cycle %0d", issued,
             filled, last_latency);
    if (issued != 1) fail($sformatf("miss issued in cycle %0d, want 1", issued));
    if (last_latency != filled + 1) begin
      fail($sformatf("answer %0d cycles after the fill, want 1", last_latency - filled));
    end

    // A second lookup of the page allocates in the cycle of the first one's fill
    fence(op, 4);
    settle(400);
    mark = cycle;
    send(0, HostSv39, regions[r].base, DataSide ? AccLoad : AccExec, PrivS);
    send(0, HostSv39, regions[r].base, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(mark, regions[r].base) != 1) begin
      fail($sformatf(
           "%0d misses for two lookups beside a fill, want 1", misses_since(mark, regions[r].base)
           ));
    end
    read_latency_max = 4;
    deliver_latency_max = 4;
    finish_test("timeline", start_errors);
  endtask

  // Several translations installed without a fence all stay resident
  task automatic test_retention();
    int start_errors;
    int chosen[$];
    longint mark;
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    $display("test retention: installed pages all hit again");
    stale_in_window = 1'b0;

    // Pick one page in each region of a context
    foreach (regions[i]) begin
      if ((regions[i].ctx == HostSv39) && (chosen.size() < Entries - 1)) chosen.push_back(i);
    end
    if (chosen.size() < 2) fail($sformatf("only %0d pages to retain", chosen.size()));

    // Set valid versions, then clear the array
    foreach (chosen[k]) set_version(chosen[k], 1'b1, 1'b1, 1'b1);
    settle(400);

    // Install every page once
    foreach (chosen[k]) begin
      send(0, HostSv39, regions[chosen[k]].hot[0], access, PrivS);
      settle(400);
    end
    $display("retention: installed %0d pages", chosen.size());

    // Look every page up again
    foreach (chosen[k]) begin
      logic [VpnWidth-1:0] page;
      page = regions[chosen[k]].hot[0];
      mark = cycle;
      last_latency = -1;
      send(k % Ports, HostSv39, page, access, PrivS);
      settle(400);
      if (misses_since(mark, page) != 0) begin
        fail($sformatf("page %h missed after %0d installs", page, chosen.size()));
      end
      if (last_latency != 1) begin
        fail($sformatf("page %h answered after %0d cycles, want 1", page, last_latency));
      end
    end
    finish_test("retention", start_errors);
  endtask

  // A fence by address clears a 4 KiB entry whose VS leaf is 2 MiB
  task automatic test_fence_vs_size();
    int start_errors;
    int r;
    longint mark;
    logic [VpnWidth-1:0] page;
    wren_inv_op_t op;
    start_errors = errors;
    $display("test fence at the VS leaf size");
    r = find_region(GuestTwoStage, regions[13].base);
    if ((regions[r].size != Size4K) || (regions[r].vs_size != Size2M)) fail("region layout");
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base + VpnWidth'(5);
    send(0, GuestTwoStage, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    mark = cycle;
    send(0, GuestTwoStage, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(mark, page) != 0) fail("combined entry did not hit");
    op = '0;
    op.kind = FenceHfenceVvma;
    op.use_addr = 1'b1;
    op.vpn = regions[r].base + VpnWidth'(9'h100);
    op.vmid = ctxs[GuestTwoStage].vmid;
    push_version(r, 1'b1, 1'b1, 1'b1);
    fence(op, 3);
    history[r][history[r].size()-2].stop = cycle;
    mark = cycle;
    send(0, GuestTwoStage, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(mark, page) != 1) fail("fence by another page of the VS leaf left the entry");

    // Global entries stay through an ASID fence
    r = find_region(HostSv39, regions[10].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base;
    send(0, HostSv39, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    fence(
        '{
            kind: FenceSfenceVma,
            use_addr: 1'b0,
            use_id: 1'b1,
            full: 1'b0,
            vpn: '0,
            asid: ctxs[HostSv39].asid,
            vmid: '0
        },
        2);
    mark = cycle;
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(mark, page) != 0) fail("ASID fence cleared a global entry");
    finish_test("fence_vs_size", start_errors);
  endtask

  // A miss allocated during a window must not install the translation it read then
  task automatic test_miss_in_window();
    int start_errors;
    int seen;
    int r;
    longint mark;
    logic [VpnWidth-1:0] page;
    wren_inv_op_t op;
    start_errors = errors;
    $display("test miss issued during cleaning");
    home_lag = 1'b0;
    r = find_region(HostSv39, regions[4].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base;
    stale_in_window = 1'b1;
    hold_fills = 1'b1;
    op = '0;
    op.kind = FenceSfenceVma;
    op.use_addr = 1'b1;
    op.vpn = page;
    window_started = cycle;
    push_version(r, 1'b1, 1'b1, 1'b1);
    clean.op = op;
    clean.epoch = epoch + 1'b1;
    clean_valid = 1'b1;
    clean_start = 1'b1;
    window_open = 1'b1;
    step(1);
    clean_start = 1'b0;
    mark = cycle;
    send(0, HostSv39, page, DataSide ? AccLoad : AccExec, PrivS);
    step(12);
    if (misses_since(mark, page) != 1) fail("miss in the window was not issued");
    clean_valid = 1'b0;
    epoch = clean.epoch;
    window_open = 1'b0;
    history[r][history[r].size()-2].stop = cycle;
    step(2);
    hold_fills = 1'b0;
    stale_in_window = 1'b0;
    settle(400);
    if (misses_since(mark, page) != 2) fail("stale fill from the window was not reissued");
    send(0, HostSv39, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);

    // Allocate in the last cycle of the window while the home slice still lags
    r = find_region(HostSv39, regions[5].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].hot[2];
    op.vpn = page;
    hold_fills = 1'b1;
    home_lag = 1'b1;
    lag_epoch = epoch;
    window_started = cycle;
    push_version(r, 1'b1, 1'b1, 1'b1);
    clean.op = op;
    clean.epoch = epoch + 1'b1;
    clean_valid = 1'b1;
    clean_start = 1'b1;
    window_open = 1'b1;
    step(1);
    clean_start = 1'b0;
    mark = cycle;
    seen = lookups_seen;
    send(0, HostSv39, page, DataSide ? AccLoad : AccExec, PrivS);
    for (int i = 0; (i < 50) && (lookups_seen == seen); i++) step(1);
    step(1);
    clean_valid = 1'b0;
    epoch = clean.epoch;
    window_open = 1'b0;
    history[r][history[r].size()-2].stop = cycle;
    for (int i = 0; (i < 50) && !((walks.size() == 1) && walks[0].read_done); i++) step(1);
    if (walks.size() != 1) fail("miss at the end of the window was not issued");
    home_lag   = 1'b0;
    hold_fills = 1'b0;
    settle(400);
    if (misses_since(mark, page) != 2) fail("lagging fill after the window was not reissued");
    send(0, HostSv39, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    finish_test("miss_in_window", start_errors);
  endtask

  // A fill issued ahead of a reset must be dropped by the entry that reuses its slot
  task automatic test_fill_across_reset();
    int start_errors;
    int r;
    int s;
    longint mark;
    walk_t old;
    start_errors = errors;
    $display("test fill issued ahead of a reset");
    r = find_region(HostSv39, regions[0].base);
    s = find_region(HostSv39, regions[5].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    set_version(s, 1'b1, 1'b1, 1'b1);
    reset_unit(1);
    hold_fills = 1'b1;
    send(0, HostSv39, regions[r].base + VpnWidth'(1), DataSide ? AccLoad : AccExec, PrivS);
    step(10);
    if (walks.size() != 1) fail("first miss not seen");
    reset_unit(2);
    walks.delete();
    mark = cycle;
    send(0, HostSv39, regions[s].hot[2], DataSide ? AccLoad : AccExec, PrivS);
    step(10);
    if (walks.size() != 1) fail("second miss not seen");
    old = walks[0];
    old.req = miss_log[miss_log.size()-2].req;
    old.rsp = walk(old.req);
    old.rsp.epoch = epoch;
    old.rsp.issue_epoch = old.req.epoch;
    if (old.rsp.requester != walks[0].req.requester) fail("entry and generation did not repeat");
    old.deliver_at = cycle;
    walks.push_front(old);
    hold_fills = 1'b0;
    step(1);
    hold_fills = 1'b1;
    step(10);
    if (misses_since(mark, regions[s].hot[2]) != 2) fail("old fill was not dropped and reissued");
    hold_fills = 1'b0;
    settle(400);
    finish_test("fill_across_reset", start_errors);
  endtask

  // Deliver one fill of the first open walk, changed by the caller, in the next cycle
  task automatic deliver_tagged(walk_t item);
    item.deliver_at = cycle;
    item.read_done  = 1'b1;
    walks.push_front(item);
    hold_fills = 1'b0;
    step(1);
    hold_fills = 1'b1;
    step(4);
  endtask

  // Open one miss and return its walk with the answer read, as the slice would give it
  task automatic open_miss(int c, logic [VpnWidth-1:0] page, output walk_t item);
    send(0, c, page, DataSide ? AccLoad : AccExec, PrivS);
    step(10);
    if (walks.size() != 1)
      fail($sformatf("release: miss of %h not seen, %0d walks open", page, walks.size()));
    item = walks[0];
    item.rsp = walk(item.req);
  endtask

  // Expect a number of releases since a count, with the epoch of the last
  function automatic void expect_releases(string what, int earlier, int want,
                                          logic [EpochWidth-1:0] epoch);
    $display("release: %s gave %0d releases, want %0d", what, releases - earlier, want);
    if (releases != earlier + want) begin
      fail($sformatf("%s gave %0d releases, want %0d", what, releases - earlier, want));
    end else if ((want != 0) && (last_release_epoch != epoch)) begin
      fail($sformatf("%s released epoch %h, want %h", what, last_release_epoch, epoch));
    end
  endfunction

  // A tagged fill that reaches the L1 releases the sequencer once. A waiting leader that
  // cannot take it issues the miss again at once and owes the release until its next fill or
  // its retry limit, so that the hold lasts until the miss is answered.
  task automatic test_release();
    int start_errors;
    int r;
    int earlier;
    longint mark;
    walk_t item;
    walk_t stale;
    logic [VpnWidth-1:0] page;
    start_errors = errors;
    $display("test releases of tagged fills");
    r = find_region(HostSv39, regions[4].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    hold_fills = 1'b1;

    // The answers are made by hand, so the home discards nothing
    home_discards = 1'b0;

    // Fill of another generation to a waiting miss: owed, and the miss is issued again
    page = regions[r].base;
    mark = cycle;
    open_miss(HostSv39, page, item);
    item.rsp.hold = 1'b1;
    item.rsp.requester.gen = item.req.requester.gen + GenWidth'(3);
    earlier = releases;
    deliver_tagged(item);
    step(10);
    expect_releases("another generation while waiting", earlier, 0, '0);
    if (misses_since(mark, page) != 2) begin
      fail($sformatf("ignored tagged fill: %0d misses, want 2", misses_since(mark, page)));
    end

    // The reissue's untagged answer settles the owed release
    earlier = releases;
    stale = walks[walks.size()-1];
    stale.rsp = walk(stale.req);
    deliver_tagged(stale);
    expect_releases("answer after an ignored tagged fill", earlier, 1, item.rsp.epoch);
    walks.delete();

    // Fill read before the miss was issued: dropped, owed and issued again
    r = find_region(HostSv39, regions[0].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base;
    mark = cycle;
    open_miss(HostSv39, page, item);
    item.rsp.hold = 1'b1;
    item.rsp.issue_epoch = item.req.epoch - EpochWidth'(1);
    earlier = releases;
    deliver_tagged(item);
    step(10);
    expect_releases("dropped while waiting", earlier, 0, '0);
    if (misses_since(mark, page) != 2) begin
      fail($sformatf("dropped tagged fill: %0d misses, want 2", misses_since(mark, page)));
    end
    earlier = releases;
    stale = walks[walks.size()-1];
    stale.rsp = walk(stale.req);
    stale.rsp.hold = 1'b1;
    deliver_tagged(stale);
    expect_releases("tagged answer after a dropped one", earlier, 2, item.rsp.epoch);
    walks.delete();

    // A tagged fill for an entry that no longer waits releases at once
    earlier = releases;
    item.rsp.issue_epoch = item.req.epoch;
    deliver_tagged(item);
    expect_releases("entry no longer waiting", earlier, 1, item.rsp.epoch);
    walks.delete();

    // Owed release of a miss whose reissues are lost, at its retry limit
    r = find_region(HostSv48, regions[6].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base;
    open_miss(HostSv48, page, item);
    lossy[page] = 1'b1;
    item.rsp.hold = 1'b1;
    item.rsp.requester.gen = item.req.requester.gen + GenWidth'(3);
    earlier = releases;
    deliver_tagged(item);
    expect_releases("ignored before the retry limit", earlier, 0, '0);
    hold_fills = 1'b0;
    settle(Timeout * (Retries + 3));
    expect_releases("retry limit after an ignored tagged fill", earlier, 1, item.rsp.epoch);
    lossy.delete();
    retry_events = 0;
    walks.delete();
    hold_fills = 1'b1;

    // A fill without the bit releases nothing
    r = find_region(HostSv39, regions[5].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    open_miss(HostSv39, regions[r].base, item);
    earlier = releases;
    deliver_tagged(item);
    expect_releases("untagged fill", earlier, 0, '0);
    walks.delete();
    hold_fills = 1'b0;
    settle(400);
    home_discards = 1'b1;
    reset_unit(1);
    finish_test("release", start_errors);
  endtask

  // Stores to a D-clear page miss, G-stage failures miss, VS-stage failures fault on a hit
  task automatic test_dirty_and_stages();
    int start_errors;
    int r;
    int g;
    longint mark;
    logic [VpnWidth-1:0] page;
    start_errors = errors;
    $display("test D-clear stores and stage faults on hits");
    r = find_region(HostSv39, regions[1].base);
    set_version(r, 1'b1, 1'b0, 1'b1);
    page = regions[r].base;
    send(0, HostSv39, page, AccLoad, PrivS);
    if (Ports > 1) send(1, HostSv39, page, AccStore, PrivS);
    settle(400);
    if (misses_since(0, page) < ((Ports > 1) ? 2 : 1))
      fail("store merged behind a load not reissued");
    set_version(r, 1'b1, 1'b0, 1'b1);
    fence(
        '{
            kind: FenceSfenceVma,
            use_addr: 1'b1,
            use_id: 1'b0,
            full: 1'b0,
            vpn: page,
            asid: '0,
            vmid: '0
        },
        2);
    send(0, HostSv39, page, AccLoad, PrivS);
    settle(400);
    mark = cycle;
    send(0, HostSv39, page, AccStore, PrivS);
    settle(400);
    if (misses_since(mark, page) != 1) fail("store to a D-clear entry did not miss");
    mark = cycle;
    send(0, HostSv39, page, AccStore, PrivS);
    settle(400);
    if (misses_since(mark, page) != 0) fail("store after the D update missed");

    // G-stage write denied: the hit becomes a miss
    g = find_region(GuestTwoStage, regions[12].base);
    set_version(g, 1'b1, 1'b1, 1'b0);
    fence(
        '{
            kind: FenceHfenceGvma,
            use_addr: 1'b0,
            use_id: 1'b1,
            full: 1'b0,
            vpn: '0,
            asid: '0,
            vmid: ctxs[GuestTwoStage].vmid
        },
        2);
    page = regions[g].base;
    send(0, GuestTwoStage, page, AccLoad, PrivS);
    settle(400);
    mark = cycle;
    send(0, GuestTwoStage, page, AccStore, PrivS);
    settle(400);
    if (misses_since(mark, page) != 1) fail("G-stage failure on a hit did not miss");

    // VS-stage user page from U mode without U: page fault on the hit
    mark = cycle;
    send(0, GuestTwoStage, page, AccLoad, PrivU);
    settle(400);
    if (misses_since(mark, page) != 0) fail("VS-stage failure on a hit missed");
    finish_test("dirty_and_stages", start_errors);
  endtask

  // Lost responses time out, reissue and end in an access fault
  task automatic test_timeout();
    int start_errors;
    int from;
    int r;
    longint mark;
    logic [VpnWidth-1:0] page;
    start_errors = errors;
    $display("test timeouts and the retry limit");
    r = find_region(HostSv48, regions[6].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base;
    lossy[page] = 1'b1;
    mark = cycle;
    from = answer_log.size();
    for (int p = 0; p < Ports; p++) send(p, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(Timeout * (Retries + 3));
    if (misses_answered(mark, from, page) != Retries + 1) begin
      fail($sformatf(
           "%0d misses for a lost page, want %0d", misses_answered(mark, from, page), Retries + 1));
    end
    // Every lookup answered at its limit is an event of its own, also in one cycle
    if (retry_events != Ports) begin
      fail($sformatf("%0d retry events, want %0d", retry_events, Ports));
    end
    lossy.delete();

    // Clear the entries that wait for the lost answers
    reset_unit(1);

    // A late first answer of a slow page answers the miss after one reissue
    deliver_latency_max = 0;
    read_latency_min = Timeout + 20;
    mark = cycle;
    from = answer_log.size();
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    for (int i = 0; (i < 100) && (misses_since(mark, page) == 0); i++) step(1);
    read_latency_min = 0;
    settle(Timeout * 4);
    if (misses_answered(mark, from, page) != 2) fail("slow answer did not cause one reissue");
    deliver_latency_max = 4;
    finish_test("timeout", start_errors);
  endtask

  // Wait until every queued lookup has been accepted
  task automatic wait_accepted(int limit);
    for (int i = 0; i < limit; i++) begin
      if ((todo[0].size() == 0) && (todo[Ports-1].size() == 0) && (drive_valid == '0)) return;
      step(1);
    end
  endtask

  // Answers of a page logged from an index on, oldest acceptance first
  function automatic void answers_of(int from, logic [VpnWidth-1:0] vpn,
                                     output answer_seen_t found[$]);
    found.delete();
    for (int a = from; a < answer_log.size(); a++) begin
      if (answer_log[a].req.vaddr[PageOffsetWidth+:VpnWidth] == vpn) found.push_back(answer_log[a]);
    end
    found.sort(item) with (item.accepted);
  endfunction

  // Check that an access fault came at the request's own last expiry, within the bound
  function automatic void check_limit_answer(string name, answer_seen_t seen,
                                             longint wait_token = 0);
    longint latency;
    latency = seen.answered - seen.accepted;
    if (seen.fault != FaultAccess) begin
      fail($sformatf("%s answered with fault %0d, want an access fault", name, seen.fault));
    end
    if (latency < longint'((Retries + 1) * Timeout)) begin
      fail($sformatf(
           "%s failed after %0d cycles, before its own %0d expiries", name, latency, Retries + 1));
    end
    if (latency > longint'((Retries + 1) * Timeout + 64) + wait_token) begin
      fail($sformatf("%s failed after %0d cycles, past the bound", name, latency));
    end
  endfunction

  // Followers keep their own retries when the miss they follow reaches the retry limit
  task automatic test_follower_takeover();
    int start_errors;
    int from;
    int events_before;
    int r;
    int misses;
    longint mark;
    logic [VpnWidth-1:0] page;
    answer_seen_t found[$];
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    $display("test follower_takeover: followers outlive a leader at the retry limit");
    r = find_region(HostSv39, regions[0].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);

    // Lose every miss of the leader, then add two followers after its first expiry
    page = regions[r].hot[0];
    lossy_sender[page] = -1;
    from = answer_log.size();
    events_before = retry_events;
    mark = cycle;
    send(0, HostSv39, page, access, PrivS);
    wait_accepted(50);
    step(Timeout + 20);
    send(Ports - 1, HostSv39, page, access, PrivS);
    wait_accepted(50);
    step(10);
    send(0, HostSv39, page, access, PrivS);
    settle((Retries + 2) * Timeout + 200);
    answers_of(from, page, found);
    $display("follower_takeover: %0d answers, %0d misses, %0d retry events", found.size(),
             misses_since(mark, page), retry_events - events_before);
    if (found.size() != 3) begin
      fail($sformatf("%0d answers for three lookups", found.size()));
    end else begin
      check_limit_answer("leader", found[0]);
      if ((found[1].fault != FaultNone) || (found[2].fault != FaultNone)) begin
        fail($sformatf(
             "followers answered with faults %0d and %0d, want translations",
             found[1].fault,
             found[2].fault
             ));
      end
    end
    if (retry_events - events_before != 1) begin
      fail($sformatf("%0d retry events, want 1", retry_events - events_before));
    end
    // Count the leader's misses up to its answer, after which its entry may probe
    misses = 0;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > mark) && (miss_log[m].req.vpn == page) &&
          ((int'(miss_log[m].req.requester.entry) != lossy_sender[page]) ||
           ((found.size() != 0) && (miss_log[m].cycle <= found[0].answered)))) begin
        misses++;
      end
    end
    if (misses != Retries + 2) begin
      fail($sformatf(
           "%0d misses, want %0d from the leader and one for both followers", misses, Retries + 2));
    end
    lossy_sender.delete();

    // Lose every miss of another page, so that leader and followers each end at their own limit
    r = find_region(HostSv39, regions[4].base);
    page = regions[r].base;
    lossy[page] = 1'b1;
    from = answer_log.size();
    events_before = retry_events;
    send(0, HostSv39, page, access, PrivS);
    send(Ports - 1, HostSv39, page, access, PrivS);
    wait_accepted(50);
    step(Timeout + 20);
    send(0, HostSv39, page, access, PrivS);
    settle((Retries + 3) * Timeout + 200);
    answers_of(from, page, found);
    $display("follower_takeover: all lost, %0d answers, %0d retry events", found.size(),
             retry_events - events_before);
    if (found.size() != 3) fail($sformatf("%0d answers for three lookups", found.size()));
    foreach (found[k]) check_limit_answer($sformatf("lookup %0d of a lost page", k), found[k]);
    if (retry_events - events_before != found.size()) begin
      fail($sformatf("%0d retry events for %0d access faults", retry_events - events_before,
                     found.size()));
    end
    lossy.delete();
    reset_unit(1);
    finish_test("follower_takeover", start_errors);
  endtask

  // A follower sent as its own miss after its leader's answer keeps its retries
  task automatic test_follower_own_miss();
    int start_errors;
    int from;
    int events_before;
    int r;
    logic [VpnWidth-1:0] page;
    answer_seen_t found[$];
    start_errors = errors;
    $display("test follower_own_miss: a store behind a load keeps its retries");
    r = find_region(HostSv39, regions[4].base);
    set_version(r, 1'b1, 1'b0, 1'b1);
    settle(400);

    // Answer the load late, after one expiry of both, and lose every store miss
    page = regions[r].base;
    lossy_stores[page] = 1'b1;
    read_latency_min = Timeout + 20;
    deliver_latency_max = 0;
    from = answer_log.size();
    events_before = retry_events;
    send(0, HostSv39, page, AccLoad, PrivS);
    send(1, HostSv39, page, AccStore, PrivS);
    wait_accepted(50);
    settle((Retries + 3) * Timeout + 200);
    read_latency_min = 0;
    deliver_latency_max = 4;
    answers_of(from, page, found);
    $display("follower_own_miss: %0d answers, %0d retry events", found.size(),
             retry_events - events_before);
    if (found.size() != 2) begin
      fail($sformatf("%0d answers for two lookups", found.size()));
    end else begin
      foreach (found[k]) begin
        if ((found[k].req.access == AccLoad) && (found[k].fault != FaultNone)) begin
          fail($sformatf("load answered with fault %0d, want a translation", found[k].fault));
        end
        if (found[k].req.access == AccStore) check_limit_answer("store", found[k]);
      end
    end
    if (retry_events - events_before != 1) begin
      fail($sformatf("%0d retry events, want 1", retry_events - events_before));
    end
    lossy_stores.delete();
    finish_test("follower_own_miss", start_errors);
  endtask

  // Fills slower than the timeout still answer, here while a hit waits in the response register
  task automatic test_late_fill();
    int start_errors;
    int from;
    int hit_region;
    int miss_region;
    int retries_before;
    longint mark;
    logic [VpnWidth-1:0] cached;
    logic [VpnWidth-1:0] page;
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    $display("test fills later than the timeout, response held");
    hit_region = find_region(HostSv39, regions[0].base);
    miss_region = find_region(HostSv39, regions[4].base);
    cached = regions[hit_region].base;
    page = regions[miss_region].base;
    for (int late = 1; late <= Retries; late++) begin
      for (int p = 0; p < Ports; p++) begin
        // Clear the array and cache one page
        set_version(hit_region, 1'b1, 1'b1, 1'b1);
        set_version(miss_region, 1'b1, 1'b1, 1'b1);
        send(p, HostSv39, cached, access, PrivS);
        settle(400);

        // Miss with every walk slower than the given number of timeouts, then fill the
        // response register
        hold_ready[p] = 1'b1;
        read_latency_min = late * Timeout + 20;
        retries_before = retry_events;
        mark = cycle;
        from = answer_log.size();
        send(p, HostSv39, page, access, PrivS);
        send(p, HostSv39, cached, access, PrivS);
        step(late * Timeout + 40);
        $display("late_fill: %0d timeouts, port %0d, %0d misses, %0d fills so far", late, p,
                 misses_since(mark, page), (last_fill > mark) ? 1 : 0);
        if (!rsp_valid[p] || (outstanding.size() != 2)) fail("responses not held back");
        if (last_fill <= mark) fail("no fill arrived while the response was held");

        // Release the port and check the first answer was kept
        hold_ready[p] = 1'b0;
        settle(Timeout * (Retries + 3));
        read_latency_min = 0;
        if (misses_answered(mark, from, page) != late + 1) begin
          fail($sformatf(
               "%0d misses for a slow page on port %0d, want %0d",
               misses_answered(
                   mark, from, page
               ),
               p,
               late + 1
               ));
        end
        if (retry_events != retries_before) fail("slow page reached the retry limit");
      end
    end
    finish_test("late_fill", start_errors);
  endtask

  // Misses to one home wait for its single token without spending their retries
  task automatic test_tokens();
    int start_errors;
    int r;
    int found;
    int retries_before;
    int faults_before;
    logic [VpnWidth-1:0] pages[6];
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    r = find_region(HostSv39, regions[5].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    token_home = int'(home_hash(regions[r].base, '0, TileBits));
    found = 0;
    for (int k = 0; (k < 512) && (found < 6); k++) begin
      if (home_hash(regions[r].base + VpnWidth'(k), '0, TileBits) == TileWidth'(token_home)) begin
        pages[found] = regions[r].base + VpnWidth'(k);
        found++;
      end
    end
    $display("test tokens: 6 misses to home %0d with one token, each answered in %0d cycles",
             token_home, Timeout * 3 / 4);

    // Answer each miss well inside the timeout, but all six together take longer than the
    // retry limit allows one miss
    token_cap = 1;
    read_latency_min = Timeout * 3 / 4;
    read_latency_max = 0;
    deliver_latency_max = 0;
    token_inflight = 0;
    token_inflight_max = 0;
    retries_before = retry_events;
    faults_before = access_faults;
    for (int i = 0; i < 6; i++) send(i % Ports, HostSv39, pages[i], access, PrivS);
    settle(Timeout * 12);
    $display(
        "tokens: at most %0d misses of the home in flight, %0d retry events, %0d access faults",
        token_inflight_max, retry_events - retries_before, access_faults - faults_before);
    if (token_inflight_max != 1)
      fail($sformatf("%0d misses in flight with one token", token_inflight_max));
    if (retry_events != retries_before) fail("the wait for a token counted toward the retry limit");
    if (access_faults != faults_before)
      fail("a miss waiting for its token ended in an access fault");
    if (tokens_used[token_home] != '0) fail("tokens still held after every miss was answered");
    token_cap = Cfg.l1d_miss_entries;
    token_home = -1;
    read_latency_min = 0;
    read_latency_max = 4;
    deliver_latency_max = 4;
    finish_test("tokens", start_errors);
  endtask

  // A follower runs its own timeout while its leader holds the home's only token
  task automatic test_follower_token();
    int start_errors;
    int from;
    int r;
    logic [VpnWidth-1:0] page;
    answer_seen_t found[$];
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    $display("test follower_token: a follower behind the holder of its home's only token");
    r = find_region(HostSv39, regions[4].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);

    // Lose every miss of the page, and add a follower after the leader's first expiry
    page = regions[r].base;
    lossy[page] = 1'b1;
    token_cap = 1;
    from = answer_log.size();
    send(0, HostSv39, page, access, PrivS);
    wait_accepted(50);
    step(Timeout + 20);
    send(Ports - 1, HostSv39, page, access, PrivS);
    settle((2 * Retries + 4) * Timeout + 200);
    answers_of(from, page, found);
    $display("follower_token: %0d answers", found.size());
    foreach (found[k]) begin
      $display("follower_token: lookup %0d answered after %0d cycles", k,
               found[k].answered - found[k].accepted);
    end
    if (found.size() != 2) fail($sformatf("%0d answers for two lookups", found.size()));
    // The follower may wait for the token that the answered leader keeps for its probe
    foreach (found[k]) begin
      check_limit_answer($sformatf("lookup %0d of a lost page", k), found[k], 2 * Timeout + 32);
    end
    lossy.delete();
    token_cap = Cfg.l1d_miss_entries;
    finish_test("follower_token", start_errors);
  endtask

  // A reissue sent after a late fill answered its miss keeps the home's token until its own fill
  task automatic test_orphan_token();
    int start_errors;
    int r;
    int found;
    longint mark;
    logic [VpnWidth-1:0] pages[2];
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    r = find_region(HostSv39, regions[5].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);
    token_home = int'(home_hash(regions[r].base, '0, TileBits));
    found = 0;
    for (int k = 0; (k < 512) && (found < 2); k++) begin
      if (home_hash(regions[r].base + VpnWidth'(k), '0, TileBits) == TileWidth'(token_home)) begin
        pages[found] = regions[r].base + VpnWidth'(k);
        found++;
      end
    end
    $display("test orphan_token: a reissue sent after its answer, home %0d with one token",
             token_home);

    // Answer the first miss after its timeout while the ring holds its reissue
    token_cap = 1;
    token_inflight = 0;
    token_inflight_max = 0;
    read_latency_min = Timeout + 20;
    read_latency_max = 0;
    deliver_latency_max = 0;
    mark = cycle;
    send(0, HostSv39, pages[0], access, PrivS);
    for (int i = 0; (i < 100) && (misses_since(mark, pages[0]) == 0); i++) step(1);
    miss_ready_percent = 0;
    for (int i = 0; (i < 4 * Timeout) && (outstanding.size() != 0); i++) step(1);
    if (outstanding.size() != 0) fail("late fill did not answer the first miss");

    // Flush the array, since both pages may lie in one cached translation
    fence(
        '{
            kind: FenceSfenceVma,
            use_addr: 1'b0,
            use_id: 1'b0,
            full: 1'b1,
            vpn: '0,
            asid: '0,
            vmid: '0
        },
        1);

    // Let the reissue go and miss on a second page of the same home
    read_latency_min   = 40;
    miss_ready_percent = 100;
    send(0, HostSv39, pages[1], access, PrivS);
    settle(Timeout * 6);
    foreach (miss_log[m]) begin
      if (miss_log[m].cycle > mark) begin
        $display("orphan_token: cycle %0d miss of page 0x%0h, entry %0d, generation %0d",
                 miss_log[m].cycle - mark, miss_log[m].req.vpn, miss_log[m].req.requester.entry,
                 miss_log[m].req.requester.gen);
      end
    end
    $display("orphan_token: at most %0d requests of the home in flight", token_inflight_max);
    if (token_inflight_max != 1) begin
      fail($sformatf("%0d requests of the home in flight with one token", token_inflight_max));
    end
    if (tokens_used[token_home] != '0) fail("tokens still held after every miss was answered");
    token_cap = Cfg.l1d_miss_entries;
    token_home = -1;
    read_latency_min = 0;
    read_latency_max = 4;
    deliver_latency_max = 4;
    finish_test("orphan_token", start_errors);
  endtask

  // A reissue discarded at its home is answered by way of its earlier generation's fill. When
  // a matching cleaning window opens before that fill arrives, the fill is dropped and the
  // miss reissued at once, as for a dropped fill of the current generation.
  task automatic test_discarded_reissue();
    int start_errors;
    int from;
    int events_before;
    int r;
    longint mark;
    longint fill_at;
    logic [VpnWidth-1:0] page;
    logic [GenWidth-1:0] first_gen;
    wren_inv_op_t op;
    wren_access_e access;
    miss_seen_t sent[$];
    answer_seen_t found[$];
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    $display(
        "test discarded_reissue: reissue within %0d cycles of the dropped fill, answer within %0d",
        DropReissueBound, DropAnswerBound);
    r = find_region(HostSv39, regions[4].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);
    page = regions[r].base;

    // Walk the first generation past one timeout, so that its reissue is discarded
    hold_fills = 1'b1;
    read_latency_min = Timeout + 20;
    read_latency_max = 0;
    deliver_latency_max = 0;
    from = answer_log.size();
    events_before = retry_events;
    mark = cycle;
    send(0, HostSv39, page, access, PrivS);
    for (int i = 0; (i < 2 * Timeout) && (misses_since(mark, page) < 2); i++) step(1);
    read_latency_min = 0;
    $display("discarded_reissue: %0d misses after %0d cycles", misses_since(mark, page),
             cycle - mark);
    if (misses_since(mark, page) != 2) fail("the timeout did not reissue the miss");

    // Wait for the first generation's walk to read the tables at the old epoch
    for (int i = 0; (i < Timeout) && !((walks.size() != 0) && walks[0].read_done); i++) step(1);
    if ((walks.size() == 0) || !walks[0].read_done || walks[0].lose) begin
      fail("the first generation's walk did not finish");
    end

    // Open a matching window, then let the old fill through
    op = '0;
    op.kind = FenceSfenceVma;
    op.use_addr = 1'b1;
    op.vpn = page;
    clean.op = op;
    clean.epoch = epoch + 1'b1;
    clean_valid = 1'b1;
    clean_start = 1'b1;
    window_open = 1'b1;
    step(1);
    clean_start = 1'b0;
    hold_fills  = 1'b0;
    step(1);
    fill_at = last_fill;
    $display("discarded_reissue: fill of the first generation at cycle %0d, epoch %0d, window %0d",
             fill_at - mark, epoch, clean.epoch);
    step(6);
    clean_valid = 1'b0;
    epoch = clean.epoch;
    window_open = 1'b0;
    settle(400);
    read_latency_max = 4;
    deliver_latency_max = 4;

    // Expect three generations, the last sent on the dropped fill and answered without an expiry
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > mark) && (miss_log[m].req.vpn == page)) sent.push_back(miss_log[m]);
    end
    foreach (sent[k]) begin
      $display("discarded_reissue: cycle %0d generation %0d, issue epoch %0d",
               sent[k].cycle - mark, sent[k].req.requester.gen, sent[k].req.epoch);
    end
    answers_of(from, page, found);
    if (sent.size() != 3) begin
      fail($sformatf("%0d misses, want 3", sent.size()));
    end else begin
      first_gen = sent[0].req.requester.gen;
      if ((sent[1].req.requester.gen != first_gen + 1'b1)
          || (sent[2].req.requester.gen != first_gen + 2'd2)) begin
        fail($sformatf(
             "generations %0d, %0d, %0d are not consecutive",
             first_gen,
             sent[1].req.requester.gen,
             sent[2].req.requester.gen
             ));
      end
      if (sent[2].cycle - fill_at > longint'(DropReissueBound)) begin
        fail($sformatf(
             "reissue %0d cycles after the dropped fill, want at most %0d",
             sent[2].cycle - fill_at,
             DropReissueBound
             ));
      end
      if (sent[2].req.epoch != clean.epoch) begin
        fail($sformatf("reissue with issue epoch %0d, want %0d", sent[2].req.epoch, clean.epoch));
      end
    end
    if (found.size() != 1) begin
      fail($sformatf("%0d answers for one lookup", found.size()));
    end else begin
      $display("discarded_reissue: answered %0d cycles after the dropped fill, fault %0d",
               found[0].answered - fill_at, found[0].fault);
      if (found[0].fault != FaultNone) begin
        fail($sformatf("answered with fault %0d, want a translation", found[0].fault));
      end
      if (found[0].answered - fill_at > longint'(DropAnswerBound)) begin
        fail($sformatf(
             "answered %0d cycles after the dropped fill, want at most %0d",
             found[0].answered - fill_at,
             DropAnswerBound
             ));
      end
      if (found[0].answered - found[0].accepted >= longint'(2 * Timeout)) begin
        fail("answered only after a second expiry, which spends a retry");
      end
    end
    if (retry_events != events_before) fail("retry event for a miss with retries left");
    finish_test("discarded_reissue", start_errors);
  endtask

  // Find a page of a single-stage 4 KiB region other than a given one, on or off a home
  function automatic int reuse_region(int other, bit same_home, output int c);
    logic [TileWidth-1:0] home;
    home = home_hash(regions[other].base, '0, TileBits);
    foreach (regions[r]) begin
      c = regions[r].ctx;
      if ((r != other) && ((c == HostSv39) || (c == HostSv48)) && (regions[r].size == Size4K) &&
          (regions[r].vs_size == Size4K) &&
          ((home_hash(regions[r].base, '0, TileBits) == home) == same_home)) begin
        return r;
      end
    end
    return -1;
  endfunction

  // Run one miss A to its retry limit while its first request is still walked, then a miss B
  // of another page on the same port. A's late answer must reach no later miss, and A's entry
  // may take B only once the epoch has passed A's requests.
  task automatic reuse_case(string name, bit same_home, int b_latency);
    int ra;
    int rb;
    int ca;
    int cb;
    int from;
    int entry_a;
    int entry_b;
    longint mark;
    longint limit_at;
    logic [EpochWidth-1:0] epoch_a;
    logic [VpnWidth-1:0] page_a;
    logic [VpnWidth-1:0] page_b;
    answer_seen_t found[$];
    wren_access_e access;
    access = DataSide ? AccLoad : AccExec;
    ra = find_region(HostSv39, regions[0].base);
    ca = HostSv39;
    rb = reuse_region(ra, same_home, cb);
    if (rb < 0) begin
      fail($sformatf("%s: no 4 KiB page for B", name));
      return;
    end
    set_version(ra, 1'b1, 1'b1, 1'b1);
    set_version(rb, 1'b1, 1'b1, 1'b1);
    settle(400);
    page_a = regions[ra].base;
    page_b = regions[rb].base;
    $display("%s: A %h on home %0d, B %h on home %0d", name, page_a, home_hash(page_a, '0, TileBits
             ), page_b, home_hash(page_b, '0, TileBits));

    // Walk A's first request slowly, and discard its reissues at the home
    deliver_latency_max = 0;
    read_latency_max = 0;
    read_latency_min = 1500;
    ctrl.miss_timeout = TimeoutWidth'(100);
    ctrl.miss_retries = RetryWidth'(7);
    from = answer_log.size();
    mark = cycle;
    limit_allowed[page_a] = 1'b1;
    epoch_a = epoch;
    send(0, ca, page_a, access, PrivS);
    for (int i = 0; (i < 1200) && (answer_log.size() == from); i++) step(1);
    read_latency_min = b_latency;
    limit_at = cycle;
    answers_of(from, page_a, found);
    if ((found.size() != 1) || (found[0].fault != FaultAccess)) begin
      fail($sformatf("%s: A not answered with an access fault at its retry limit", name));
    end
    entry_a = -1;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > mark) && (miss_log[m].req.vpn == page_a) && (entry_a < 0)) begin
        entry_a = int'(miss_log[m].req.requester.entry);
      end
    end
    $display("%s: A answered at cycle %0d after %0d misses from entry %0d", name, limit_at - mark,
             misses_since(mark, page_a), entry_a);

    // Miss B on the same port with a long timeout while A's first request is still inside
    ctrl.miss_timeout = TimeoutWidth'(4000);
    ctrl.miss_retries = RetryWidth'(15);
    from = answer_log.size();
    send(0, cb, page_b, access, PrivS);
    for (int i = 0; (i < 4000) && (answer_log.size() == from); i++) step(1);
    answers_of(from, page_b, found);
    entry_b = -1;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > limit_at) && (miss_log[m].req.vpn == page_b) && (entry_b < 0)) begin
        entry_b = int'(miss_log[m].req.requester.entry);
      end
    end
    if (found.size() != 1) begin
      fail($sformatf("%s: %0d answers for B", name, found.size()));
    end else begin
      $display("%s: B answered at cycle %0d from entry %0d, fault %0d", name,
               found[0].answered - mark, entry_b, found[0].fault);
    end
    if ((entry_b == entry_a) && (epoch == epoch_a)) begin
      fail($sformatf("%s: B took entry %0d at A's epoch while A's first request was still walked",
                     name, entry_a));
    end

    // Let A's entry settle, then restore the knobs
    read_latency_min = 0;
    settle(12000);
    limit_allowed.delete();
    read_latency_max = 4;
    deliver_latency_max = 4;
    ctrl.miss_timeout = TimeoutWidth'(Timeout);
    ctrl.miss_retries = RetryWidth'(Retries);
  endtask

  // A miss whose first answer is lost after its window filled keeps its entry, asks for a
  // broadcast at once because no probe can be told apart from its requests, and is free as
  // soon as the tile epoch passes its requests, with no probe
  task automatic reuse_lost_case(string name);
    int ra;
    int rb;
    int cb;
    int from;
    int entry_a;
    int entry_b;
    int home;
    longint mark;
    longint waited;
    logic [VpnWidth-1:0] page_a;
    logic [VpnWidth-1:0] page_b;
    wren_access_e access;
    answer_resync = 1'b0;
    access = DataSide ? AccLoad : AccExec;
    ra = find_region(HostSv39, regions[0].base);
    rb = reuse_region(ra, 1'b1, cb);
    set_version(ra, 1'b1, 1'b1, 1'b1);
    set_version(rb, 1'b1, 1'b1, 1'b1);
    settle(400);
    page_a = regions[ra].base;
    page_b = regions[rb].base;
    home = int'(home_hash(page_a, '0, TileBits));

    // Lose the answer of A's first request after the retry limit
    deliver_latency_max = 0;
    read_latency_max = 0;
    read_latency_min = 1500;
    ctrl.miss_timeout = TimeoutWidth'(100);
    ctrl.miss_retries = RetryWidth'(7);
    mark = cycle;
    limit_allowed[page_a] = 1'b1;
    send(0, HostSv39, page_a, access, PrivS);
    step(1000);
    read_latency_min = 0;
    entry_a = -1;
    foreach (walks[w]) begin
      if ((walks[w].req.vpn == page_a) && !walks[w].lose) begin
        walks[w].lose = 1'b1;
        entry_a = int'(walks[w].req.requester.entry);
      end
    end
    waited = cycle;
    for (int i = 0; (i < 10000) && !resync; i++) step(1);
    waited = cycle - waited;
    $display("%s: A from entry %0d, %0d misses, first answer lost, broadcast asked for %0d cycles later",
             name, entry_a, misses_since(mark, page_a), waited);
    if (!resync) fail($sformatf("%s: no broadcast asked for", name));

    // B gets another entry while A's entry waits for the broadcast
    from = miss_log.size();
    send(0, cb, page_b, access, PrivS);
    settle(2000);
    entry_b = -1;
    for (int m = from; m < miss_log.size(); m++) begin
      if ((miss_log[m].req.vpn == page_b) && (entry_b < 0)) begin
        entry_b = int'(miss_log[m].req.requester.entry);
      end
    end
    if (entry_b == entry_a) fail($sformatf("%s: B took entry %0d of A", name, entry_a));
    if (!resync) fail($sformatf("%s: stopped asking for a broadcast before one came", name));

    // The broadcast frees A's entry without a probe
    mark = cycle;
    fence('{kind: FenceSfenceVma, use_addr: 1'b1, use_id: 1'b0, full: 1'b0, vpn: '1, asid: '0,
            vmid: '0}, 2);
    settle(400);
    $display("%s: after the broadcast, tokens of home %0d: %0d, request %0d", name, home,
             tokens_used[home], resync);
    if (resync) fail($sformatf("%s: still asking for a broadcast", name));
    step(2000);
    if (misses_since(mark, page_a) != 0) fail($sformatf("%s: A's entry sent a request", name));
    read_latency_max = 4;
    deliver_latency_max = 4;
    ctrl.miss_timeout = TimeoutWidth'(Timeout);
    ctrl.miss_retries = RetryWidth'(Retries);
    limit_allowed.delete();
    settle(400);
    answer_resync = 1'b1;
  endtask

  // An answered miss whose probes stay unanswered sends no third, asks for a broadcast after
  // the probe wait and is then free
  task automatic probe_once_case(string name);
    int r;
    int from;
    int probes;
    longint mark;
    longint answered_at;
    longint asked_at;
    logic [VpnWidth-1:0] page;
    answer_seen_t found[$];
    wren_access_e access;
    answer_resync = 1'b0;
    access = DataSide ? AccLoad : AccExec;
    r = find_region(HostSv39, regions[6].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);
    page = regions[r].base;

    // Answer the first request after one expiry, so its reissue is still open at the answer
    deliver_latency_max = 0;
    read_latency_max = 0;
    read_latency_min = 130;
    ctrl.miss_timeout = TimeoutWidth'(100);
    ctrl.miss_retries = RetryWidth'(15);
    from = answer_log.size();
    mark = cycle;
    send(0, HostSv39, page, access, PrivS);
    for (int i = 0; (i < 1000) && (answer_log.size() == from); i++) step(1);
    answered_at = cycle;
    answers_of(from, page, found);
    if ((found.size() != 1) || (found[0].fault != FaultNone)) begin
      fail($sformatf("%s: the slow miss was not translated", name));
    end

    // Lose every later walk of the page, so the reissue and the probe stay unanswered
    lossy[page] = 1'b1;
    read_latency_min = 0;
    asked_at = 0;
    for (int i = 0; (i < ProbeWaitBound + 2000) && (asked_at == 0); i++) begin
      if (resync) asked_at = cycle;
      step(1);
    end
    probes = 0;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > answered_at) && (miss_log[m].req.vpn == page)) probes++;
    end
    $display("%s: answered at %0d, %0d requests after the answer, broadcast asked for at %0d",
             name, answered_at - mark, probes, (asked_at == 0) ? -1 : asked_at - answered_at);
    if ((probes < 1) || (probes > 2)) begin
      fail($sformatf("%s: %0d requests after the answer, want one or two probes", name, probes));
    end
    if (asked_at == 0) begin
      fail($sformatf("%s: no broadcast asked for within %0d cycles of the answer", name,
                     ProbeWaitBound + 2000));
    end else if (asked_at - answered_at > longint'(ProbeWaitBound)) begin
      fail($sformatf("%s: broadcast asked for %0d cycles after the answer, want at most %0d",
                     name, asked_at - answered_at, ProbeWaitBound));
    end

    // A broadcast ends the wait, and the entry sends nothing more
    fence('{kind: FenceSfenceVma, use_addr: 1'b1, use_id: 1'b0, full: 1'b0, vpn: '1, asid: '0,
            vmid: '0}, 2);
    settle(400);
    if (resync) fail($sformatf("%s: still asking for a broadcast", name));
    mark = cycle;
    step(6000);
    if (misses_since(mark, page) != 0) fail($sformatf("%s: the entry probes again", name));
    lossy.delete();
    read_latency_max = 4;
    deliver_latency_max = 4;
    ctrl.miss_timeout = TimeoutWidth'(Timeout);
    ctrl.miss_retries = RetryWidth'(Retries);
    settle(400);
    answer_resync = 1'b1;
  endtask

  task automatic test_answered_reuse();
    int start_errors;
    start_errors = errors;
    $display("test answered_reuse: late answers of a miss answered at its retry limit");
    reuse_case("answered_reuse same home", 1'b1, 0);
    reuse_case("answered_reuse other home", 1'b0, 1200);
    reuse_lost_case("answered_reuse lost answer");
    probe_once_case("answered_reuse one probe");
    finish_test("answered_reuse", start_errors);
  endtask

  // A ring that never takes a miss still gets every lookup answered within the bound
  task automatic test_ring_refuses();
    int start_errors;
    int sent;
    int bound;
    wren_access_e access;
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    bound = (Retries + 1) * Timeout + 64;
    $display("test misses refused by the ring, bound %0d cycles", bound);
    fence(
        '{
            kind: FenceSfenceVma,
            use_addr: 1'b0,
            use_id: 1'b0,
            full: 1'b1,
            vpn: '0,
            asid: '0,
            vmid: '0
        },
        1);
    settle(400);

    // Refuse every miss and send more lookups than the miss buffer holds
    miss_ready_percent = 0;
    ring_refuses = 1'b1;
    retry_events = 0;
    access_faults = 0;
    max_latency = 0;
    sent = 0;
    foreach (regions[i]) begin
      if ((regions[i].ctx != HostSv39) && (regions[i].ctx != HostSv48)) continue;
      for (int h = 0; h < 2; h++) begin
        send(sent % Ports, regions[i].ctx, regions[i].hot[h], access, PrivS);
        sent++;
      end
    end
    send(0, HostSv39, regions[0].hot[0], access, PrivS);
    send(Ports - 1, HostSv39, regions[0].hot[0], access, PrivS);
    sent += 2;
    for (
        int i = 0;
        (i < sent * bound) && ((outstanding.size() != 0) || (todo[0].size() != 0)
         || (todo[Ports-1].size() != 0) || (drive_valid != '0));
        i++
    ) begin
      step(1);
    end
    // Let the events of requests that failed together be reported one a cycle
    step(2 * Entries + 4);
    $display("ring_refuses: %0d lookups, %0d access faults, %0d retry events, longest %0d cycles",
             sent, access_faults, retry_events, max_latency);
    if (outstanding.size() != 0) fail($sformatf("%0d lookups unanswered", outstanding.size()));
    if (access_faults != sent)
      fail($sformatf("%0d access faults for %0d lookups", access_faults, sent));
    if (max_latency > bound)
      fail($sformatf("answer after %0d cycles, bound %0d", max_latency, bound));
    if (retry_events != access_faults) begin
      fail($sformatf("%0d retry events for %0d access faults", retry_events, access_faults));
    end

    // Let the held miss go, its late fill must be ignored
    miss_ready_percent = 100;
    settle(400);
    ring_refuses = 1'b0;
    retry_events = 0;
    finish_test("ring_refuses", start_errors);
  endtask

  // Injected parity errors are found, reported and missed
  task automatic test_parity();
    int start_errors;
    int r;
    longint mark;
    logic [VpnWidth-1:0] page;
    start_errors = errors;
    $display("test parity injection");
    r = find_region(HostSv48, regions[7].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page   = regions[r].base;
    inject = 1'b1;
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    for (int i = 0; (i < 200) && !inject_done; i++) step(1);
    inject = 1'b0;

    // Look up the corrupted entry in the cycle its parity is checked
    mark   = cycle;
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    step(4);
    if (injections != 1) fail("inject_done did not pulse");
    if (parity_events != 1) fail($sformatf("%0d parity events, want 1", parity_events));
    settle(400);
    if (misses_since(mark, page) != 1) fail("lookup beside the parity check hit");
    mark = cycle;
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    settle(400);
    if (misses_since(mark, page) != 0) fail("refilled entry missed");
    finish_test("parity", start_errors);
  endtask

  // An answer still waiting for its port when a fence starts is walked again
  task automatic test_recall();
    int start_errors;
    int r;
    int held;
    longint mark;
    logic [VpnWidth-1:0] page;
    start_errors = errors;
    $display("test answers recalled by a fence");
    r = find_region(HostSv48, regions[9].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    page = regions[r].base;
    fence(
        '{
            kind: FenceSfenceVma,
            use_addr: 1'b0,
            use_id: 1'b0,
            full: 1'b1,
            vpn: '0,
            asid: '0,
            vmid: '0
        },
        1);
    rsp_ready_percent = 0;
    mark = cycle;
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    send(0, HostSv48, page, DataSide ? AccLoad : AccExec, PrivS);
    for (int i = 0; (i < 100) && (misses_since(mark, page) == 0); i++) step(1);
    for (int i = 0; (i < 100) && (walks.size() != 0); i++) step(1);
    step(4);
    if (!rsp_valid[0] || (outstanding.size() != 2)) fail("answers not held back");
    held = int'(rsp[0].tag);
    foreach (outstanding[key]) begin
      if (key != held) strict[key] = 1'b1;
    end
    change_and_fence(r, 1, 2);
    rsp_ready_percent = 100;
    settle(400);
    if (misses_since(mark, page) != 2) fail("waiting answer was not walked again");
    finish_test("recall", start_errors);
  endtask

  // Open a matching window and hold fills back until the walk of the page has read the tables
  task automatic open_window(logic [VpnWidth-1:0] page);
    wren_inv_op_t op;
    op = '0;
    op.kind = FenceSfenceVma;
    op.use_addr = 1'b1;
    op.vpn = page;
    clean.op = op;
    clean.epoch = epoch + 1'b1;
    clean_valid = 1'b1;
    clean_start = 1'b1;
    window_open = 1'b1;
  endtask

  // Close the window opened above and end the old version of a region
  task automatic close_window(int r);
    clean_valid = 1'b0;
    epoch = clean.epoch;
    window_open = 1'b0;
    history[r][history[r].size()-2].stop = cycle;
  endtask

  // Check that a page was walked again at the window's epoch, soon after its fill was dropped
  function automatic void check_rewalk(string name, longint since, logic [VpnWidth-1:0] page,
                                       longint dropped);
    miss_seen_t sent[$];
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle > since) && (miss_log[m].req.vpn == page)) sent.push_back(miss_log[m]);
    end
    if (sent.size() != 2) begin
      fail($sformatf("%s: %0d misses, want 2", name, sent.size()));
      return;
    end
    $display("clean_start: %s reissued %0d cycles after the dropped fill, issue epoch %0d", name,
             sent[1].cycle - dropped, sent[1].req.epoch);
    if (sent[1].req.epoch != clean.epoch) begin
      fail($sformatf(
           "%s: reissue with issue epoch %0d, want %0d", name, sent[1].req.epoch, clean.epoch));
    end
    if ((sent[1].cycle <= dropped) || (sent[1].cycle - dropped > longint'(DropReissueBound))) begin
      fail($sformatf(
           "%s: reissue %0d cycles after the dropped fill, want 1 to %0d",
           name,
           sent[1].cycle - dropped,
           DropReissueBound
           ));
    end
  endfunction

  // The first cycle of a window: a fill read before it and arriving in it is dropped, a miss
  // allocated in it is marked, and an answer waiting in it is not handed out a cycle later,
  // when the recall that the window's match registered takes effect
  task automatic test_clean_start();
    int start_errors;
    int r;
    int seen;
    int from;
    int held;
    longint mark;
    longint opened;
    longint fill_at;
    longint reissued;
    logic [VpnWidth-1:0] page;
    wren_access_e access;
    answer_seen_t found[$];
    start_errors = errors;
    access = DataSide ? AccLoad : AccExec;
    $display("test clean_start: fill, allocation and waiting answer in a window's first cycle");
    home_lag = 1'b0;

    // Deliver a fill read at the old epoch in the cycle that opens the window
    r = find_region(HostSv39, regions[4].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);
    page = regions[r].base;
    hold_fills = 1'b1;
    from = answer_log.size();
    mark = cycle;
    send(0, HostSv39, page, access, PrivS);
    for (int i = 0; (i < 100) && !((walks.size() == 1) && walks[0].read_done); i++) step(1);
    if ((walks.size() != 1) || !walks[0].read_done) fail("fill: the walk did not read the tables");
    window_started = cycle;
    push_version(r, 1'b1, 1'b1, 1'b1);
    open_window(page);
    if (walks.size() != 0) walks[0].deliver_at = cycle;
    hold_fills = 1'b0;
    step(1);
    opened = cycle;
    clean_start = 1'b0;
    if (last_fill != opened) fail("fill: the fill did not arrive in the window's first cycle");
    step(4);
    close_window(r);
    settle(400);
    check_rewalk("fill", mark, page, opened);
    answers_of(from, page, found);
    if (found.size() != 1) begin
      fail($sformatf("fill: %0d answers for one lookup", found.size()));
    end else if (found[0].answered <= opened + 1) begin
      fail("fill: answered from the fill that arrived in the window's first cycle");
    end

    // Allocate a miss in a window of one cycle, and let a slice that has not cleaned yet read
    // the old version for it, so that only the mark taken at allocation can drop its fill
    r = find_region(HostSv39, regions[5].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);
    page = regions[r].hot[2];
    hold_fills = 1'b1;
    mark = cycle;
    seen = lookups_seen;
    send(0, HostSv39, page, access, PrivS);
    step(1);
    if (lookups_seen != seen + 1) fail("allocation: lookup not accepted in the cycle before");
    window_started = cycle;
    push_version(r, 1'b1, 1'b1, 1'b1);
    home_lag  = 1'b1;
    lag_epoch = epoch;
    lag_until = Never;
    open_window(page);
    step(1);
    opened = cycle;
    clean_start = 1'b0;
    close_window(r);
    if (misses_since(mark, page) != 1) fail("allocation: miss not issued in the window's cycle");
    step(6);
    hold_fills = 1'b0;
    step(4);
    fill_at = last_fill;
    if (fill_at <= opened) fail("allocation: no fill after the window");
    home_lag = 1'b0;
    settle(400);
    check_rewalk("allocation", mark, page, fill_at);

    // Hold two answers of one page, then let the core take them from the window's second cycle
    r = find_region(HostSv48, regions[9].base);
    set_version(r, 1'b1, 1'b1, 1'b1);
    settle(400);
    page = regions[r].base;
    rsp_ready_percent = 0;
    from = answer_log.size();
    mark = cycle;
    send(0, HostSv48, page, access, PrivS);
    send(0, HostSv48, page, access, PrivS);
    for (int i = 0; (i < 100) && (misses_since(mark, page) == 0); i++) step(1);
    for (int i = 0; (i < 100) && (walks.size() != 0); i++) step(1);
    step(4);
    if (!rsp_valid[0] || (outstanding.size() != 2)) fail("answer: answers not held back");
    held = int'(rsp[0].tag);
    foreach (outstanding[key]) begin
      if (key != held) strict[key] = 1'b1;
    end
    window_started = cycle;
    push_version(r, 1'b1, 1'b1, 1'b1);
    open_window(page);
    step(1);
    opened = cycle;
    clean_start = 1'b0;
    rsp_ready_percent = 100;
    step(4);
    close_window(r);
    settle(400);
    if (misses_since(mark, page) != 2) fail("answer: waiting answer was not walked again");

    // Check that the waiting answer was handed out only after its walk again
    reissued = Never;
    foreach (miss_log[m]) begin
      if ((miss_log[m].cycle >= opened) && (miss_log[m].req.vpn == page)) begin
        if (reissued == Never) reissued = miss_log[m].cycle;
      end
    end
    answers_of(from, page, found);
    if (found.size() != 2) fail($sformatf("answer: %0d answers for two lookups", found.size()));
    foreach (found[a]) begin
      if (int'(found[a].req.tag) == held) continue;
      $display("clean_start: waiting answer walked again %0d and answered %0d cycles in",
               reissued - opened, found[a].answered - opened);
      if ((reissued == Never) || (found[a].answered <= reissued)) begin
        fail("answer: waiting answer handed out before its walk again");
      end
    end
    finish_test("clean_start", start_errors);
  endtask

  // Nothing is accepted while accept is low, even right after reset
  task automatic test_accept();
    int start_errors;
    int seen;
    start_errors = errors;
    $display("test accept gating after reset");
    rst_n  = 1'b0;
    accept = 1'b0;
    outstanding.delete();
    drive_valid = '0;
    step(2);
    for (int p = 0; p < Ports; p++)
      send(p, HostSv39, regions[0].base, DataSide ? AccLoad : AccExec, PrivS);
    rst_n = 1'b1;
    seen  = lookups_seen;
    step(6);
    if (lookups_seen != seen) fail("lookup accepted with accept low");
    accept = 1'b1;
    settle(400);
    finish_test("accept", start_errors);
  endtask

  // Random traffic

  // Random lookup of a context
  task automatic random_lookup(int port);
    int c;
    int r;
    logic [VpnWidth-1:0] vpn;
    wren_access_e access;
    wren_priv_e priv;
    wren_lookup_req_t req;
    r = $urandom_range(regions.size() - 1);
    c = regions[r].ctx;
    if (c == HostGlobal) c = ($urandom_range(1) != 0) ? HostSv39 : HostSv48;
    if ($urandom_range(99) < 5) c = HostBare;
    vpn = regions[r].hot[$urandom_range(2)];
    if ($urandom_range(99) < 5) vpn = vpn + VpnWidth'(span(regions[r].vs_size));
    if (DataSide) begin
      unique case ($urandom_range(
          9
      ))
        0, 1, 2, 3, 4: access = AccLoad;
        5, 6, 7: access = AccStore;
        8: access = ctxs[c].virt ? AccHlvx : AccLoad;
        default: access = AccExec;
      endcase
    end else begin
      access = AccExec;
    end
    priv = ($urandom_range(1) != 0) ? PrivS : PrivU;
    if ((c == HostBare) && ($urandom_range(1) != 0)) priv = PrivM;
    req = make_request(c, vpn, access, priv);
    if ($urandom_range(99) < 3) req.vaddr[VaWidth-2] = 1'b1;
    todo[port].push_back('{req: req, ctx: c});
  endtask

  // Mixed traffic with fences, errors and resets
  task automatic test_random(int cycles);
    int start_errors;
    int resets;
    start_errors = errors;
    $display("test random: %0d cycles", cycles);
    issue_percent = 70;
    rsp_ready_percent = 60;
    miss_ready_percent = 60;
    read_latency_max = 12;
    deliver_latency_max = 12;
    lose_permille = 10;
    duplicate_permille = 20;
    resets = 0;

    // Lengthen the timeout, because it also runs while a miss queues for a port that may
    // refuse nine cycles in ten
    ctrl.miss_timeout = TimeoutWidth'(RandomTimeout);
    for (int i = 0; i < cycles; i++) begin
      for (int p = 0; p < Ports; p++) begin
        if (todo[p].size() < 3) random_lookup(p);
      end
      if ($urandom_range(999) < 4) begin
        stale_in_window = 1'($urandom_range(1));
        change_and_fence($urandom_range(regions.size() - 1), $urandom_range(4), $urandom_range(12, 1
                         ));
      end
      if ($urandom_range(9999) < 3) begin
        inject = 1'b1;
      end
      if (inject_done) inject = 1'b0;
      if ((i == cycles / 3) || (i == (2 * cycles) / 3)) begin
        $display("random: reset at cycle %0d", cycle);
        reset_unit($urandom_range(4));
        resets++;
      end
      if ((i % 5000) == 0) begin
        $display("random: cycle %0d, %0d lookups, %0d misses, %0d errors", cycle, lookups_seen,
                 miss_log.size(), errors);
      end
      if ((i % 2000) == 1000) begin
        rsp_ready_percent = $urandom_range(100, 10);
        miss_ready_percent = $urandom_range(100, 10);
        issue_percent = $urandom_range(100, 20);
      end
      step(1);
    end
    inject = 1'b0;
    issue_percent = 100;
    rsp_ready_percent = 100;
    miss_ready_percent = 100;
    lose_permille = 0;
    duplicate_permille = 0;
    settle(int'(MaxAge));
    ctrl.miss_timeout = TimeoutWidth'(Timeout);
    if (parity_events != injections) begin
      fail($sformatf("%0d parity events for %0d injections", parity_events, injections));
    end
    finish_test("random", start_errors);
  endtask

  // Sequence

  initial begin
    $display("wren_l1 bench: %s side, %0d ports, %0d entries", DataSide ? "data" : "instruction",
             Ports, Entries);
    drive_valid = '0;
    drive_req = '0;
    lookup_valid = '0;
    lookup_req = '0;
    rsp_ready = '0;
    hold_ready = '{default: 1'b0};
    miss_ready = 1'b0;
    fill_valid = 1'b0;
    fill = '0;
    clean_valid = 1'b0;
    clean_start = 1'b0;
    clean = '0;
    epoch = 16'hfff0;
    accept = 1'b0;
    inject = 1'b0;
    ctrl = '0;
    ctrl.miss_timeout = TimeoutWidth'(Timeout);
    ctrl.miss_retries = RetryWidth'(Retries);
    build_model();
    step(3);
    rst_n = 1'b1;
    step(1);
    accept = 1'b1;

    test_basic();
    test_enables();
    test_timeline();
    test_fence_vs_size();
    test_miss_in_window();
    test_fill_across_reset();
    test_release();
    if (DataSide) test_dirty_and_stages();
    test_timeout();
    test_follower_takeover();
    if (DataSide) test_follower_own_miss();
    test_late_fill();
    test_ring_refuses();
    test_tokens();
    test_follower_token();
    test_orphan_token();
    test_discarded_reissue();
    test_answered_reuse();
    retry_events = 0;
    parity_events = 0;
    injections = 0;
    test_parity();
    test_recall();
    test_clean_start();
    test_accept();
    parity_events = 0;
    injections = 0;
    retry_events = 0;
    test_random(RandomCycles);

    if (retry_events != 0) begin
      fail($sformatf("%0d retry events in random traffic", retry_events));
      failed++;
    end
    test_retention();
    $display("%0d lookups, %0d lookup events, %0d misses", lookups_seen, lookups_counted,
             miss_log.size());
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "wren_l1 bench failed");
    $finish;
  end

endmodule
