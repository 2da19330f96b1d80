// Testbench shared state

package wren_tb_pkg;
  import wren_pkg::*;

  // Cycles from acceptance within which every lookup is answered with the reset values of the miss
  // timeout and retry limit (Interface specification, Response bound). A miss that waits for an admission
  // token waits for at most the misses ahead of it on that home's tokens, each of which gives its token
  // back up to two miss timeouts and 32 cycles after its answer.
  function automatic int unsigned response_bound(wren_cfg_t cfg);
    int unsigned remote_tokens = cfg.mtq_entries / cfg.num_tiles;
    int unsigned own_tokens = cfg.mtq_entries - (cfg.num_tiles - 1) * remote_tokens;
    int unsigned token_cap = (own_tokens < remote_tokens) ? own_tokens : remote_tokens;
    int unsigned miss_entries = cfg.l1i_miss_entries + cfg.l1d_miss_entries;
    int unsigned miss_bound = (cfg.miss_retries + 3) * cfg.miss_timeout + 96;
    return (miss_entries + token_cap - 1) / token_cap * miss_bound;
  endfunction

  // Bounds of one lost invalidation message under the heaviest legal shootdown load (Interface
  // specification, Shootdown, Lost messages), from the timeout and retry limit that the broadcasts
  // carry and the tile count. The repeat bound runs from the loss to the same message for the same
  // request or broadcast crossing the same link again. The completion bound runs from the request's
  // first send to its done, and for a query to the recovery flush. A message that is not repeated
  // has no repeat bound.
  typedef struct {
    bit repeated;
    longint unsigned repeat_within;
    longint unsigned complete_within;
  } lost_bound_t;

  function automatic lost_bound_t lost_bound(longint unsigned timeout, longint unsigned retries,
                                             longint unsigned tiles, wren_inv_msg_e msg, bit sync);
    longint unsigned queue = 2 * tiles;
    longint unsigned ring_trip = 4 * tiles + 8;
    longint unsigned broadcast = timeout + 2 * tiles + 40;
    longint unsigned between = broadcast + timeout;
    longint unsigned sync_wait = 2 * (retries + 2) * timeout + ring_trip;
    lost_bound_t bound;
    bound.repeated = 1'b1;
    case (msg)
      InvRequest: begin
        bound.repeat_within = sync ? sync_wait : 2 * timeout + ring_trip;
        bound.complete_within = bound.repeat_within + queue * between + broadcast;
      end
      InvBroadcast, InvAck: begin
        bound.repeat_within = timeout + 2 * tiles + ring_trip;
        bound.complete_within = queue * between + timeout + broadcast;
      end
      InvDone: begin
        bound.repeat_within = sync ? sync_wait : 2 * timeout + ring_trip;
        bound.complete_within = queue * between + broadcast + bound.repeat_within;
      end
      InvQuery: begin
        bound.repeat_within = timeout + ring_trip;
        bound.complete_within = (retries + 1) * timeout;
      end
      InvRelease: begin
        bound.repeated = 1'b0;
        bound.repeat_within = 0;
        bound.complete_within = queue * between + broadcast;
      end
      default: begin
        bound.repeated = 1'b0;
        bound.repeat_within = 0;
        bound.complete_within = 0;
      end
    endcase
    return bound;
  endfunction

  // Number the ports of a core
  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortInst = 0;
  localparam int unsigned PortData0 = 1;
  localparam int unsigned PortData1 = 2;
  localparam int unsigned NumTags = 256;

  // PTE fields
  localparam logic [63:0] PteV = 64'h1;
  localparam logic [63:0] PteR = 64'h2;
  localparam logic [63:0] PteW = 64'h4;
  localparam logic [63:0] PteX = 64'h8;
  localparam logic [63:0] PteU = 64'h10;
  localparam logic [63:0] PteG = 64'h20;
  localparam logic [63:0] PteA = 64'h40;
  localparam logic [63:0] PteD = 64'h80;
  localparam logic [63:0] PteN = 64'h8000_0000_0000_0000;
  localparam logic [63:0] PteReserved = 64'h1fc0_0000_0000_0000;

  // Run state
  longint unsigned cycle;
  int unsigned seed;
  string test_name;
  int unsigned num_tiles;
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned fail_print_limit = 200;
  longint unsigned last_progress;

  // Tile reset state, written by the test sequencer
  bit power_on;
  bit irq_level[MaxTiles];
  bit tile_in_reset[MaxTiles];
  longint unsigned tile_up_cycle[MaxTiles];

  // Page number whose lookups are printed (+trace_page=<hex>), none when all ones
  longint unsigned trace_page = 64'hffff_ffff_ffff_ffff;

  function automatic bit traced(logic [63:0] va);
    return (va >> 12) == trace_page;
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void pass_check();
    checks_passed++;
  endfunction

  // Count a failure, printing at most a few of each kind
  int unsigned kind_count[string];
  string kind_first[string];
  string kind_order[$];

  function automatic void fail(string msg, string kind = "");
    string key = (kind == "") ? msg : kind;
    checks_failed++;
    if (!kind_count.exists(key)) begin
      kind_count[key] = 0;
      kind_first[key] = (kind == "") ? msg : $sformatf("%s: %s", kind, msg);
      kind_order.push_back(key);
    end
    kind_count[key]++;
    if (kind_count[key] <= 5 && kind_count.size() <= fail_print_limit) begin
      $display("[%0d] MISMATCH seed=%0d cycle=%0d %s", cycle, seed, cycle, msg);
    end else if (kind_count[key] == 6) begin
      $display("[%0d] further failures of kind '%s' are counted but not printed", cycle, key);
    end
  endfunction

  // Print one CHECK FAIL line for every failed check, which the test scripts match against the
  // known failures. A kind stands for all its failures, and is shown with its first message.
  function automatic void fail_summary();
    foreach (kind_order[i]) begin
      string key = kind_order[i];
      if (i >= fail_print_limit) begin
        $display("[%0d] CHECK FAIL %0d further failed checks, not printed", cycle, kind_order.size() - i);
        break;
      end
      if (kind_count[key] > 1) begin
        $display("[%0d] CHECK FAIL %s (%0d failures)", cycle, kind_first[key], kind_count[key]);
      end else begin
        $display("[%0d] CHECK FAIL %s", cycle, kind_first[key]);
      end
    end
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // Lookup request queued for a core port
  typedef struct {
    wren_lookup_req_t req;
    int unsigned gap;
  } lookup_item_t;

  // Completed lookup, kept when logging is on
  typedef struct {
    wren_lookup_req_t req;
    wren_lookup_rsp_t rsp;
    longint unsigned accepted;
    longint unsigned answered;
  } lookup_done_t;

  // Core BFM controls
  lookup_item_t lookup_q[MaxTiles][NumPorts][$];
  lookup_done_t done_log[MaxTiles][NumPorts][$];
  bit log_done = 1'b0;
  int unsigned issue_pct[MaxTiles][NumPorts];
  int unsigned rsp_ready_pct[MaxTiles][NumPorts];
  int unsigned outstanding[MaxTiles][NumPorts];
  bit presenting[MaxTiles][NumPorts];
  longint unsigned lookups_accepted;
  longint unsigned lookups_answered;
  longint unsigned lookups_dropped;
  bit drive_in_reset = 1'b1;

  // Fence and command ports
  wren_fence_req_t fence_q[MaxTiles][$];
  wren_fence_req_t cmd_q[MaxTiles][$];
  bit fence_busy[MaxTiles];
  bit cmd_busy[MaxTiles];
  int unsigned fence_rsp_ready_pct[MaxTiles];
  longint unsigned fence_issue_cycle[MaxTiles];
  longint unsigned fence_done_cycle[MaxTiles];
  longint unsigned cmd_issue_cycle[MaxTiles];
  longint unsigned cmd_done_cycle[MaxTiles];
  int unsigned fences_done;
  bit allow_failed_status = 1'b0;
  wren_status_e fence_status[MaxTiles];
  wren_status_e cmd_status[MaxTiles];

  // AXI memory controls, one set per tile
  int unsigned rd_lat_min[MaxTiles];
  int unsigned rd_lat_max[MaxTiles];
  int unsigned wr_lat_min[MaxTiles];
  int unsigned wr_lat_max[MaxTiles];
  int unsigned ar_ready_pct[MaxTiles];
  int unsigned aw_ready_pct[MaxTiles];
  int unsigned w_ready_pct[MaxTiles];
  int unsigned r_stall_pct[MaxTiles];
  longint unsigned ar_count[MaxTiles];
  longint unsigned aw_count[MaxTiles];
  longint unsigned excl_fail_count[MaxTiles];
  longint unsigned range_reads[MaxTiles];
  longint unsigned count_lo;
  longint unsigned count_hi;
  bit rd_sample_early[MaxTiles];
  int unsigned mem_latency_bound;
  int unsigned axi_stray_reads[MaxTiles];
  int unsigned axi_drain;

  // One response that a tile's memory model sends on an ID with nothing outstanding, with its handshake in
  // a chosen cycle. The cycle is given outright, or counted from the handshake of the next exclusive read
  // answered EXOKAY, whose ID the stray then takes when its ID is negative. While the stray is armed and
  // not yet taken, the address channel of its kind can be held not ready.
  typedef struct {
    bit armed;
    bit write;
    int id;
    wren_axi_resp_e resp;
    logic [63:0] data;
    longint unsigned at;
    int unsigned after_exclusive;
    bit hold_address;
    longint unsigned offered;
    longint unsigned taken;
  } axi_stray_t;

  axi_stray_t axi_stray[MaxTiles];

  function automatic void axi_stray_clear(int tile);
    axi_stray[tile].armed = 1'b0;
    axi_stray[tile].write = 1'b0;
    axi_stray[tile].id = 0;
    axi_stray[tile].resp = RespOkay;
    axi_stray[tile].data = '0;
    axi_stray[tile].at = 0;
    axi_stray[tile].after_exclusive = 0;
    axi_stray[tile].hold_address = 1'b0;
    axi_stray[tile].offered = 0;
    axi_stray[tile].taken = 0;
  endfunction

  // MISS_CTRL of each tile as last written, and its reset value
  logic [31:0] miss_ctrl[MaxTiles];
  logic [31:0] miss_ctrl_reset;

  // Forward progress check, on unless the test loses a message, injects an error or resets a tile
  bit progress_check;

  function automatic void progress_check_off(string why);
    if (progress_check) note($sformatf("forward progress check off: %s", why));
    progress_check = 1'b0;
  endfunction

  // Cycles from acceptance to the access fault at a tile's miss retry limit, all ones when the timeout is off
  function automatic longint unsigned miss_limit(int tile);
    longint unsigned timeout = longint'(miss_ctrl[tile][15:0]);
    longint unsigned retries = longint'(miss_ctrl[tile][19:16]);
    if (timeout == 0) return 64'hffff_ffff_ffff_ffff;
    return (retries + 1) * timeout;
  endfunction

  // Cluster port controls
  int unsigned cl_ack_delay[MaxTiles];
  int unsigned cl_out_ready_pct[MaxTiles];
  wren_fence_req_t cluster_in_q[MaxTiles][$];
  bit cl_in_busy[MaxTiles];
  bit cl_out_busy[MaxTiles];
  longint unsigned cl_out_accept_cycle[MaxTiles];
  longint unsigned cl_out_ack_cycle[MaxTiles];
  longint unsigned cl_in_ack_cycle[MaxTiles];
  int unsigned cl_out_count[MaxTiles];

  // Cluster port status: outbound acknowledgements to fail or to send with nothing outstanding, and the
  // inbound status expected
  int unsigned cl_ack_fail_count[MaxTiles];
  int unsigned cl_stray_acks[MaxTiles];
  bit cl_out_ack_failed[MaxTiles];
  int cl_in_expect[MaxTiles];
  int unsigned cl_in_failed_count[MaxTiles];
  localparam int InStatusAny = -1;
  localparam int InStatusOk = 0;
  localparam int InStatusFailed = 1;

  // Scripted fabric acks. While cl_ack_scripted is set the fabric sends no ack of its own. It sends each
  // queued ack in its cycle, answering the outbound invalidate of the handshake it names by index, and
  // with cl_ack_early it holds ready low until an invalidate is offered, acks once and takes it a cycle later.
  typedef struct {
    longint unsigned at;
    int handshake;
    bit failed;
  } cl_ack_t;

  bit cl_ack_scripted[MaxTiles];
  bit cl_ack_early[MaxTiles];
  cl_ack_t cl_ack_script[MaxTiles][$];
  longint unsigned cl_out_handshakes[MaxTiles][$];
  wren_cluster_tag_t cl_out_tags[MaxTiles][$];
  longint unsigned cl_early_ack_cycle[MaxTiles];

  // Invalidation flits dropped at their destination tile's ring input, by source tile and message
  bit inv_drop[MaxTiles][8];
  longint unsigned inv_dropped[MaxTiles];
  longint unsigned recovery_flush_cycle;
  logic [EpochWidth-1:0] recovery_flush_epoch;

  // AXI accesses the memory model holds for each tile
  int unsigned axi_reads_open[MaxTiles];
  int unsigned axi_locked_open[MaxTiles];
  int unsigned axi_writes_open[MaxTiles];

  // APB operations
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } apb_op_t;

  typedef struct {
    logic [31:0] rdata;
    bit slverr;
  } apb_result_t;

  apb_op_t apb_q[MaxTiles][$];
  apb_result_t apb_results[MaxTiles][$];

  // Ring taps, indexed by the receiving tile
  bit inv_drop_armed;
  wren_inv_msg_e inv_drop_msg;
  int inv_drop_origin;
  bit inv_drop_ack_known;
  logic [EpochWidth-1:0] inv_drop_ack_epoch;
  longint unsigned inv_drop_cycle;
  int inv_drop_tile;
  logic [EpochWidth-1:0] inv_drop_epoch;
  int inv_drop_link;
  logic [VpnWidth-1:0] inv_drop_vpn;
  bit inv_drop_reqnum_known;
  logic [ReqNumWidth-1:0] inv_drop_reqnum;
  longint unsigned inv_seen_count[MaxTiles][8];
  longint unsigned inv_seen_cycle[MaxTiles][8];
  logic [EpochWidth-1:0] inv_seen_epoch[MaxTiles][8];
  longint unsigned link_busy[MaxTiles][3];

  // Credits of the sender of each link as its ports show them, by receiving tile and class, with the cycles
  // in which it held none, the cycles in which it sent a flit or held none, and flits sent without a credit
  int unsigned link_credits[MaxTiles][3];
  longint unsigned link_dry[MaxTiles][3];
  longint unsigned link_full[MaxTiles][3];
  longint unsigned link_overdrawn[MaxTiles][3];

  // Slice requests for one watched page, counted at their home by requesting tile and L1
  bit watch_on;
  logic [VpnWidth-1:0] watch_vpn;
  int unsigned watch_reqs[MaxTiles][2];

  // Pick the one invalidation flit a test asks to lose
  function automatic bit inv_drop_match(wren_inv_msg_t inv);
    if (!inv_drop_armed || inv.msg != inv_drop_msg) return 1'b0;
    case (inv.msg)
      InvRequest: return int'(inv.src) == inv_drop_origin && inv.op.vpn == inv_drop_vpn;
      InvBroadcast: return int'(inv.origin) == inv_drop_origin && inv.op.vpn == inv_drop_vpn;
      InvDone: begin
        return int'(inv.dst) == inv_drop_origin && inv.slot == SlotOriginator && inv_drop_reqnum_known &&
            inv.reqnum == inv_drop_reqnum;
      end
      InvAck: return inv_drop_ack_known && inv.epoch == inv_drop_ack_epoch;
      default: return 1'b1;
    endcase
  endfunction

  // Read held back by the memory model until a test releases it
  bit rd_hold_on;
  longint unsigned rd_hold_addr;
  int unsigned rd_hold_seen;
  longint unsigned rd_hold_cycle;
  int rd_hold_tile;

  function automatic bit read_held(longint unsigned addr);
    return rd_hold_on && addr == rd_hold_addr;
  endfunction

  function automatic void read_taken(int tile, longint unsigned addr);
    if (read_held(addr)) begin
      rd_hold_seen++;
      rd_hold_cycle = cycle;
      rd_hold_tile = tile;
    end
  endfunction

  // Reset every control to its quiet default
  function automatic void set_defaults();
    inv_drop_armed = 1'b0;
    inv_drop_cycle = 0;
    inv_drop_tile = -1;
    inv_drop_link = -1;
    rd_hold_on = 1'b0;
    rd_hold_seen = 0;
    watch_on = 1'b0;
    progress_check = 1'b1;
    for (int t = 0; t < MaxTiles; t++) begin
      miss_ctrl[t] = miss_ctrl_reset;
      for (int p = 0; p < NumPorts; p++) begin
        lookup_q[t][p].delete();
        done_log[t][p].delete();
        issue_pct[t][p] = 100;
        rsp_ready_pct[t][p] = 100;
        outstanding[t][p] = 0;
        presenting[t][p] = 1'b0;
      end
      fence_q[t].delete();
      cmd_q[t].delete();
      fence_busy[t] = 1'b0;
      cmd_busy[t] = 1'b0;
      fence_rsp_ready_pct[t] = 100;
      rd_lat_min[t] = 40;
      rd_lat_max[t] = 40;
      wr_lat_min[t] = 10;
      wr_lat_max[t] = 10;
      ar_ready_pct[t] = 100;
      aw_ready_pct[t] = 100;
      w_ready_pct[t] = 100;
      r_stall_pct[t] = 0;
      ar_count[t] = 0;
      aw_count[t] = 0;
      excl_fail_count[t] = 0;
      range_reads[t] = 0;
      rd_sample_early[t] = 1'b0;
      axi_stray_reads[t] = 0;
      axi_stray_clear(t);
      cl_ack_delay[t] = 0;
      cl_out_ready_pct[t] = 100;
      cluster_in_q[t].delete();
      cl_in_busy[t] = 1'b0;
      cl_out_busy[t] = 1'b0;
      cl_out_count[t] = 0;
      cl_ack_fail_count[t] = 0;
      cl_stray_acks[t] = 0;
      cl_ack_scripted[t] = 1'b0;
      cl_ack_early[t] = 1'b0;
      cl_ack_script[t].delete();
      cl_out_handshakes[t].delete();
      cl_out_tags[t].delete();
      cl_early_ack_cycle[t] = 0;
      cl_out_ack_failed[t] = 1'b0;
      cl_in_expect[t] = InStatusOk;
      cl_in_failed_count[t] = 0;
      for (int m = 0; m < 8; m++) inv_drop[t][m] = 1'b0;
      inv_dropped[t] = 0;
      axi_reads_open[t] = 0;
      axi_locked_open[t] = 0;
      axi_writes_open[t] = 0;
      fence_status[t] = StatusOk;
      cmd_status[t] = StatusOk;
      apb_q[t].delete();
      apb_results[t].delete();
      tile_in_reset[t] = 1'b1;
      tile_up_cycle[t] = 0;
      for (int m = 0; m < 8; m++) begin
        inv_seen_count[t][m] = 0;
        inv_seen_cycle[t][m] = 0;
        inv_seen_epoch[t][m] = '0;
      end
      for (int c = 0; c < 3; c++) begin
        link_busy[t][c] = 0;
        link_credits[t][c] = 0;
        link_dry[t][c] = 0;
        link_full[t][c] = 0;
        link_overdrawn[t][c] = 0;
      end
    end
    recovery_flush_cycle = 0;
    recovery_flush_epoch = '0;
  endfunction

  // True when a percentage draw succeeds
  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic string access_name(wren_access_e access);
    case (access)
      AccLoad: return "load";
      AccStore: return "store";
      AccExec: return "exec";
      default: return "hlvx";
    endcase
  endfunction

  function automatic string port_name(int unsigned port);
    case (port)
      PortInst: return "I";
      PortData0: return "D0";
      default: return "D1";
    endcase
  endfunction

  function automatic string req_text(wren_lookup_req_t req);
    return $sformatf("{tag %0d va %h %s priv %0d virt %0d satp %h/%0d/%h vsatp %h/%0d/%h hgatp %h/%0d/%h sum %0d mxr %0d vsum %0d vmxr %0d adue %0d/%0d pbmte %0d/%0d}",
                     req.tag, req.vaddr, access_name(req.access), req.priv, req.virt,
                     req.ctx.satp_mode, req.ctx.satp_asid, req.ctx.satp_ppn,
                     req.ctx.vsatp_mode, req.ctx.vsatp_asid, req.ctx.vsatp_ppn,
                     req.ctx.hgatp_mode, req.ctx.hgatp_vmid, req.ctx.hgatp_ppn,
                     req.ctx.sum, req.ctx.mxr, req.ctx.vs_sum, req.ctx.vs_mxr,
                     req.ctx.adue, req.ctx.vs_adue, req.ctx.pbmte, req.ctx.vs_pbmte);
  endfunction

  function automatic string fault_name(wren_fault_e fault);
    case (fault)
      FaultNone: return "ok";
      FaultPage: return "page-fault";
      FaultGuest: return "guest-page-fault";
      default: return "access-fault";
    endcase
  endfunction

  function automatic string rsp_text(wren_lookup_rsp_t rsp);
    if (rsp.fault == FaultNone) begin
      return $sformatf("{ok ppn %h size %0d pbmt %0d}", rsp.ppn, rsp.size, rsp.pbmt);
    end
    if (rsp.fault == FaultGuest) begin
      return $sformatf("{guest-page-fault gpa %h implicit %0d}", rsp.gpa, rsp.implicit_access);
    end
    return $sformatf("{%s}", fault_name(rsp.fault));
  endfunction

  // One 8-byte word of memory and every value it has held
  class wren_tb_cell;
    longint unsigned when[$];
    logic [63:0] value[$];
    string who[$];
  endclass

  typedef struct {
    longint unsigned base;
    longint unsigned limit;
    wren_axi_resp_e resp;
    bit write_only;
  } err_region_t;

  typedef struct {
    longint unsigned base;
    longint unsigned limit;
  } region_t;

  // Shared memory image with write history and exclusive monitors
  class wren_tb_mem;
    wren_tb_cell cells[longint unsigned];
    err_region_t err_regions[$];
    region_t nomon_regions[$];
    bit resv_valid[MaxTiles][16];
    longint unsigned resv_addr[MaxTiles][16];
    logic [63:0] interfere[longint unsigned];
    longint unsigned writes;

    function new();
      writes = 0;
      for (int t = 0; t < MaxTiles; t++) begin
        for (int i = 0; i < 16; i++) begin
          resv_valid[t][i] = 1'b0;
          resv_addr[t][i] = 0;
        end
      end
    endfunction

    function logic [63:0] read(longint unsigned addr);
      longint unsigned key = addr >> 3;
      if (!cells.exists(key)) return '0;
      return cells[key].value[cells[key].value.size() - 1];
    endfunction

    // Write a word, record it and break reservations on it
    function void write(longint unsigned addr, logic [63:0] data, logic [7:0] strb, string who);
      longint unsigned key = addr >> 3;
      logic [63:0] old_value = read(addr);
      logic [63:0] new_value = old_value;
      longint unsigned stamp = cycle;
      for (int b = 0; b < 8; b++) begin
        if (strb[b]) new_value[b*8+:8] = data[b*8+:8];
      end

      // Date a table built before any traffic at cycle 0
      if (!cells.exists(key)) begin
        cells[key] = new();
        if (who == "init") begin
          stamp = 0;
        end else if (cycle != 0) begin
          cells[key].when.push_back(0);
          cells[key].value.push_back('0);
          cells[key].who.push_back("zero");
        end
      end
      cells[key].when.push_back(stamp);
      cells[key].value.push_back(new_value);
      cells[key].who.push_back(who);
      writes++;
      for (int t = 0; t < MaxTiles; t++) begin
        for (int i = 0; i < 16; i++) begin
          if (resv_valid[t][i] && (resv_addr[t][i] >> 3) == key) resv_valid[t][i] = 1'b0;
        end
      end
    endfunction

    // Store a whole word as another agent would
    function void store(longint unsigned addr, logic [63:0] data);
      write(addr, data, 8'hff, "store");
    endfunction

    // Answer reads from a write-only region without error
    function wren_axi_resp_e err_of(longint unsigned addr, bit write = 1'b0);
      foreach (err_regions[i]) begin
        if (err_regions[i].write_only && !write) continue;
        if (addr >= err_regions[i].base && addr < err_regions[i].limit) return err_regions[i].resp;
      end
      return RespOkay;
    endfunction

    function bit has_monitor(longint unsigned addr);
      foreach (nomon_regions[i]) begin
        if (addr >= nomon_regions[i].base && addr < nomon_regions[i].limit) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Every value written by cycle till, with the cycle it was written and the cycle it was replaced
    function void history(longint unsigned addr, longint unsigned till, ref logic [63:0] values[$],
                          ref longint unsigned starts[$], ref longint unsigned ends[$]);
      longint unsigned key = addr >> 3;
      values.delete();
      starts.delete();
      ends.delete();
      if (!cells.exists(key)) begin
        values.push_back('0);
        starts.push_back(0);
        ends.push_back(64'hffff_ffff_ffff_ffff);
        return;
      end
      for (int i = 0; i < cells[key].value.size(); i++) begin
        if (cells[key].when[i] <= till) begin
          values.push_back(cells[key].value[i]);
          starts.push_back(cells[key].when[i]);
          if (i == cells[key].value.size() - 1) ends.push_back(64'hffff_ffff_ffff_ffff);
          else ends.push_back(cells[key].when[i+1]);
        end
      end
    endfunction

    // True when a value with every bit of mask set was written in [from, till]
    function bit set_between(longint unsigned addr, logic [63:0] mask,
                             longint unsigned from, longint unsigned till);
      longint unsigned key = addr >> 3;
      if (!cells.exists(key)) return 1'b0;
      for (int i = 0; i < cells[key].value.size(); i++) begin
        if (cells[key].when[i] >= from && cells[key].when[i] <= till &&
            (cells[key].value[i] & mask) == mask) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  wren_tb_mem mem;

endpackage
