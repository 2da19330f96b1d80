// L1 TLB miss buffer

module wren_l1_miss
  import wren_pkg::*;
  import wren_l1_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type lookup_rsp_t = wren_lookup_rsp_t,
    parameter type l2_req_t = wren_l2_req_t,
    parameter type l2_rsp_t = wren_l2_rsp_t,
    parameter type l1_clean_t = wren_l1_clean_t,
    parameter int unsigned NumPorts = 1,
    parameter int unsigned Entries = 4,
    parameter wren_port_e Port = PortI,
    localparam int unsigned PortWidth = index_width(NumPorts)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lookups in progress, compared a cycle ahead
    input wren_l1_miss_t [NumPorts-1:0] probe_i,

    // Misses from the lookup stage
    input  logic          [NumPorts-1:0] alloc_valid_i,
    input  wren_l1_miss_t [NumPorts-1:0] alloc_i,
    output logic                         space_o,

    // Answers toward the response registers
    output logic        [NumPorts-1:0] answer_valid_o,
    output lookup_rsp_t [NumPorts-1:0] answer_o,
    input  logic        [NumPorts-1:0] answer_take_i,

    // Fill toward the array
    output logic           install_valid_o,
    output wren_l1_entry_t install_o,

    // Miss port
    output logic    miss_valid_o,
    input  logic    miss_ready_i,
    output l2_req_t miss_req_o,

    // Fill port
    input logic    fill_valid_i,
    input l2_rsp_t fill_i,

    // Admission tokens per home tile
    input  logic [Cfg.num_tiles-1:0]                      issue_ok_i,
    output logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] tokens_used_o,
    output logic [Cfg.num_tiles-1:0]                      token_wanted_o,
    output logic [Cfg.num_tiles-1:0]                      token_taken_o,

    // Cleaning
    input logic      clean_valid_i,
    input l1_clean_t clean_i,

    // Tile-wide
    input logic       [EpochWidth-1:0] epoch_i,
    input logic       [ TileWidth-1:0] tile_id_i,
    input wren_ctrl_t                  ctrl_i,

    // Starvation hold release
    output logic                         release_valid_o,
    output logic [       EpochWidth-1:0] release_epoch_o,
    output logic [ReleaseCountWidth-1:0] release_count_o,

    // Broadcast wanted by an answered miss whose answer may be lost
    output logic resync_o,

    // Errors
    output wren_err_t err_retry_o
);

  localparam int unsigned IndexWidth = index_width(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned InfoVpnLsb = 8;
  localparam int unsigned InfoVpnWidth = ErrInfoWidth - InfoVpnLsb;
  localparam int unsigned TileBits = $clog2(Cfg.num_tiles);
  localparam int unsigned OwedWidth = 16;

  // Entry state
  wren_l1_state_e [Entries-1:0] state_q;
  wren_l1_state_e [Entries-1:0] state_d;
  logic [Entries-1:0][PortWidth-1:0] port_q;
  logic [Entries-1:0][GenWidth-1:0] gen_q;
  logic [Entries-1:0][EpochWidth-1:0] issue_q;
  wren_l1_miss_t [Entries-1:0] req_q;
  wren_l1_answer_t [Entries-1:0] answer_q;

  // Fill and retry outcome
  logic [Entries-1:0] fill_for;
  logic [Entries-1:0] fill_accept;
  logic release_valid;
  logic [EpochWidth-1:0] release_epoch;
  logic [ReleaseCountWidth-1:0] release_count;
  logic [NumPorts-1:0] fill_join;
  wren_l1_miss_t leader_req;
  logic [Entries-1:0] at_limit;
  logic [Entries-1:0] limit_pick;
  logic [IndexWidth-1:0] limit_index;
  logic [Entries-1:0] limit_group;
  logic [Entries-1:0] recall;

  // Retry events waiting to be reported
  logic [CountWidth-1:0] limit_count;
  logic [CountWidth-1:0] limit_count_q;
  logic [ErrInfoWidth-1:0] limit_info;
  logic [ErrInfoWidth-1:0] limit_info_q;
  logic [OwedWidth:0] retry_pending;
  logic [OwedWidth-1:0] retry_owed_q;
  logic [OwedWidth-1:0] retry_owed_d;

  // Admission tokens
  logic [Entries-1:0][TileWidth-1:0] home_q;
  logic [Entries-1:0][TileWidth-1:0] home_d;
  logic [Entries-1:0] token_q;
  logic [Entries-1:0] token_d;
  logic [Entries-1:0] token_held;
  logic [Entries-1:0] token_held_next;
  logic [Entries-1:0] token_take;
  logic [Entries-1:0] token_want;
  logic [NumPorts-1:0][TileWidth-1:0] alloc_home;
  logic [NumPorts-1:0] alloc_ok;
  logic [Entries-1:0] draining;
  logic [Entries-1:0] keep_token;
  logic [Entries-1:0] keep_token_d;
  logic [Entries-1:0] probe;
  logic [Entries-1:0] probe_d;

  // Issue
  logic [Entries-1:0] issue_request;
  logic [Entries-1:0] issue_grant;
  logic [IndexWidth-1:0] grant_index;
  logic issue_load;
  logic issue_sent;
  logic out_valid_q;
  logic out_valid_d;
  logic [IndexWidth-1:0] out_index_q;
  logic [IndexWidth-1:0] out_index_d;
  logic [TimeoutWidth-1:0] out_wait_q;
  logic out_probe_q;
  logic out_answered;
  logic out_remote;
  logic out_stale;
  logic withdraw;
  l2_req_t out_req_q;
  l2_req_t grant_req;

  // Direct issue
  logic [NumPorts-1:0] probe_match;
  logic [NumPorts-1:0] probe_match_q;
  logic [NumPorts-1:0] direct_first;
  logic [NumPorts-1:0] direct_port;
  logic [Entries-1:0] direct_slot;
  logic [IndexWidth-1:0] direct_index;
  logic direct_valid;
  logic direct_hold;
  l2_req_t direct_req;

  // Answers
  logic [NumPorts-1:0][Entries-1:0] pending;
  logic [NumPorts-1:0][Entries-1:0] answer_pick;
  logic [Entries-1:0] taken;

  // Allocation
  logic [Entries-1:0] free;
  logic [NumPorts-1:0][Entries-1:0] slot;
  logic [NumPorts-1:0][Entries-1:0] candidate;
  logic [NumPorts-1:0] follows;
  logic [NumPorts-1:0][IndexWidth-1:0] follow_index;
  logic [CountWidth-1:0] free_count;
  logic [CountWidth-1:0] alloc_count;

  logic install_valid_q;
  wren_l1_entry_t install_q;

  // Lowest set bit of a vector, one-hot
  function automatic logic [Entries-1:0] lowest(logic [Entries-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  // Index of a one-hot vector
  function automatic logic [IndexWidth-1:0] encode(logic [Entries-1:0] onehot);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int e = 0; e < Entries; e++) begin
      if (onehot[e]) index |= IndexWidth'(e);
    end
    return index;
  endfunction

  // Arbitrate misses and probes for the output register. One without a token competes only
  // when its home has one to give and the direct issue takes none in the same cycle.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      issue_request[i] = ((state_q[i] == MissIssue) || probe[i]) &&
          (token_held[i] || (issue_ok_i[home_q[i]] && !direct_valid));
    end
  end

  assign issue_load  = (!out_valid_q || miss_ready_i) && !direct_hold && (issue_request != '0);
  assign issue_sent  = out_valid_q && miss_ready_i;
  assign grant_index = encode(issue_grant);

  wren_rr_arb #(
      .NumReq(Entries)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
      .grant_o  (issue_grant),
      .advance_i(issue_load)
  );

  // Compare lookups with entries in use and misses about to allocate
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      probe_match[p] = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if ((state_q[i] != MissFree) && same_page(req_q[i], probe_i[p])) probe_match[p] = 1'b1;
      end
      for (int q = 0; q < NumPorts; q++) begin
        if (alloc_valid_i[q] && same_page(alloc_i[q], probe_i[p])) probe_match[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_match_q <= '0;
    end else begin
      probe_match_q <= probe_match;
    end
  end

  // Find the home of each new miss
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      alloc_home[p] =
          home_hash(alloc_i[p].vpn, alloc_i[p].needs.virt ? alloc_i[p].stage2.vmid : '0, TileBits);
      alloc_ok[p] = issue_ok_i[alloc_home[p]];
    end
  end

  // Issue the first new miss straight from the lookup stage when its home has a token. Only a
  // miss whose page matched nothing a cycle earlier goes direct, so its valid comes from
  // flops alone and it can never have a leader to follow.
  always_comb begin
    logic earlier;
    earlier = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      direct_first[p] = alloc_valid_i[p] && !earlier;
      direct_port[p]  = direct_first[p] && !probe_match_q[p] && !out_valid_q && alloc_ok[p];
      earlier |= alloc_valid_i[p];
    end
  end

  always_comb begin
    direct_slot = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (direct_first[p]) direct_slot = slot[p];
    end
  end

  assign direct_valid = direct_port != '0;
  assign direct_hold  = direct_valid && !miss_ready_i;
  assign direct_index = encode(direct_slot);

  // Build the direct and the arbitrated requests. The direct request is built from the first
  // new miss whether or not it may go direct, so that the token offer reaches only the valid.
  always_comb begin
    direct_req = '0;
    direct_req.requester.tile = tile_id_i;
    direct_req.requester.port = Port;
    direct_req.requester.entry = MissIndexWidth'(direct_index);
    direct_req.requester.gen = gen_q[direct_index] + 1'b1;
    direct_req.epoch = epoch_i;
    for (int p = 0; p < NumPorts; p++) begin
      if (direct_first[p]) begin
        direct_req.vpn = alloc_i[p].vpn;
        direct_req.needs = alloc_i[p].needs;
        direct_req.enables = alloc_i[p].enables;
        direct_req.stage1 = alloc_i[p].stage1;
        direct_req.stage2 = alloc_i[p].stage2;
      end
    end
  end

  always_comb begin
    grant_req = '0;
    grant_req.requester.tile = tile_id_i;
    grant_req.requester.port = Port;
    grant_req.requester.entry = MissIndexWidth'(grant_index);
    grant_req.requester.gen = gen_q[grant_index];
    grant_req.epoch = issue_q[grant_index];
    grant_req.vpn = req_q[grant_index].vpn;
    grant_req.needs = req_q[grant_index].needs;
    grant_req.enables = req_q[grant_index].enables;
    grant_req.stage1 = req_q[grant_index].stage1;
    grant_req.stage2 = req_q[grant_index].stage2;
  end

  // Pick one answer per port, passing over answers held for a recall
  always_comb begin
    taken = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < Entries; i++) begin
        pending[p][i] = (state_q[i] == MissAnswer) && (port_q[i] == PortWidth'(p)) && !recall[i];
      end
      answer_pick[p] = lowest(pending[p]);
      answer_valid_o[p] = pending[p] != '0;
      if (answer_take_i[p]) taken |= answer_pick[p];
    end
  end

  // Build the answers
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      wren_l1_answer_t answer;
      logic [CoreTagWidth-1:0] tag;
      answer = '0;
      tag = '0;
      for (int i = 0; i < Entries; i++) begin
        answer |= {$bits(wren_l1_answer_t) {answer_pick[p][i]}} & answer_q[i];
        tag |= {CoreTagWidth{answer_pick[p][i]}} & req_q[i].tag;
      end
      answer_o[p] = '0;
      answer_o[p].tag = tag;
      answer_o[p].fault = answer.fault;
      answer_o[p].ppn = (answer.fault == FaultNone) ? answer.addr[PpnWidth-1:0] : '0;
      answer_o[p].gpa = (answer.fault == FaultNone) ? '0 : answer.addr;
      answer_o[p].size = answer.size;
      answer_o[p].pbmt = answer.pbmt;
      answer_o[p].implicit_access = answer.implicit_access;
    end
  end

  // Find free entries and leaders to join
  always_comb begin
    logic [Entries-1:0] remaining;
    for (int i = 0; i < Entries; i++) begin
      free[i] = state_q[i] == MissFree;
    end

    // Keep an entry whose request still waits in the output register or may still be
    // answered, so that no answer of its last miss reaches the next one
    if (out_valid_q) free[out_index_q] = 1'b0;
    free &= ~draining;
    remaining = free;
    for (int p = 0; p < NumPorts; p++) begin
      slot[p] = lowest(remaining);
      remaining &= ~slot[p];
      for (int i = 0; i < Entries; i++) begin
        candidate[p][i] = joinable(state_q[i]) && !fill_for[i] && !at_limit[i] &&
            same_page(req_q[i], alloc_i[p]);
      end
      follows[p] = candidate[p] != '0;
      follow_index[p] = encode(lowest(candidate[p]));
      for (int q = 0; q < p; q++) begin
        if (!follows[p] && !fill_join[p] && alloc_valid_i[q] && !follows[q] && same_page(
                alloc_i[q], alloc_i[p]
            )) begin
          follows[p] = 1'b1;
          follow_index[p] = encode(slot[q]);
        end
      end
    end
  end

  // Count room for the lookups that may miss next
  always_comb begin
    free_count  = '0;
    alloc_count = '0;
    for (int i = 0; i < Entries; i++) begin
      free_count += CountWidth'(free[i]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      alloc_count += CountWidth'(alloc_valid_i[p]);
    end
  end

  assign space_o = free_count >= alloc_count + CountWidth'(NumPorts);

  // Entry state, fill checks and timeouts
  wren_l1_miss_entries #(
      .Cfg       (Cfg),
      .l2_rsp_t  (l2_rsp_t),
      .l1_clean_t(l1_clean_t),
      .NumPorts  (NumPorts),
      .Entries   (Entries),
      .Port      (Port)
  ) u_entries (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_i          (alloc_i),
      .slot_i           (slot),
      .direct_i         (direct_port),
      .follows_i        (follows),
      .follow_index_i   (follow_index),
      .alloc_home_i     (alloc_home),
      .miss_ready_i     (miss_ready_i),
      .issue_load_i     (issue_load),
      .issue_grant_i    (issue_grant),
      .issue_sent_i     (issue_sent),
      .out_valid_i      (out_valid_q),
      .out_index_i      (out_index_q),
      .out_valid_next_i (out_valid_d),
      .out_index_next_i (out_index_d),
      .send_valid_i     (miss_valid_o && miss_ready_i),
      .send_entry_i     (miss_req_o.requester.entry),
      .send_gen_i       (miss_req_o.requester.gen),
      .token_i          (token_held),
      .issue_ok_i       (issue_ok_i),
      .taken_i          (taken),
      .fill_valid_i     (fill_valid_i),
      .fill_i           (fill_i),
      .clean_valid_i    (clean_valid_i),
      .clean_i          (clean_i),
      .epoch_i          (epoch_i),
      .tile_id_i        (tile_id_i),
      .ctrl_i           (ctrl_i),
      .state_o          (state_q),
      .state_next_o     (state_d),
      .port_o           (port_q),
      .gen_o            (gen_q),
      .issue_epoch_o    (issue_q),
      .req_o            (req_q),
      .answer_o         (answer_q),
      .home_o           (home_q),
      .home_next_o      (home_d),
      .fill_for_o       (fill_for),
      .fill_accept_o    (fill_accept),
      .fill_join_o      (fill_join),
      .leader_req_o     (leader_req),
      .at_limit_o       (at_limit),
      .limit_pick_o     (limit_pick),
      .limit_index_o    (limit_index),
      .limit_group_o    (limit_group),
      .recall_o         (recall),
      .drain_o          (draining),
      .keep_token_o     (keep_token),
      .keep_token_next_o(keep_token_d),
      .probe_o          (probe),
      .probe_next_o     (probe_d),
      .resync_o         (resync_o),
      .release_valid_o  (release_valid),
      .release_epoch_o  (release_epoch),
      .release_count_o  (release_count)
  );

  // Withdraw a request of an answered miss at once, and a probe that the ring has refused
  // for a miss timeout, so that the token goes back to the misses still waiting. Neither was
  // sent, so nothing at the home counts it. A request for the tile's own slice stays, because
  // the slice's queue takes it within its arbitration and the local pick is locked until then.
  assign out_answered = !joinable(state_q[out_index_q]);
  assign out_remote = home_q[out_index_q] != tile_id_i;
  assign out_stale = out_answered && out_remote && (!out_probe_q ||
      ((ctrl_i.miss_timeout != '0) && (out_wait_q >= ctrl_i.miss_timeout)));
  assign withdraw = out_valid_q && !miss_ready_i && out_stale;

  // Load the miss output register
  always_comb begin
    out_valid_d = out_valid_q;
    out_index_d = out_index_q;
    if (direct_hold) begin
      out_valid_d = 1'b1;
      out_index_d = direct_index;
    end else if (issue_load) begin
      out_valid_d = 1'b1;
      out_index_d = grant_index;
    end else if (issue_sent || withdraw) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_index_q <= '0;
      out_wait_q  <= '0;
      out_probe_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
      out_index_q <= out_index_d;
      if (direct_hold) begin
        out_probe_q <= 1'b0;
      end else if (issue_load) begin
        out_probe_q <= probe[grant_index];
      end
      if (direct_hold || issue_load) begin
        out_wait_q <= '0;
      end else if (out_valid_q && (out_wait_q != '1)) begin
        out_wait_q <= out_wait_q + 1'b1;
      end
    end
  end

  // Take a token when a miss or probe without one is selected to issue, and keep it through
  // reissues until the miss is answered. A request that is still in the output register keeps
  // the token of its entry until it leaves or is withdrawn, and an answered entry keeps it for
  // one miss timeout after its answer and after its first probe, because the home counts a
  // request inside it against the tile's cap.
  //
  // The token register keeps every token for one more cycle, and the registered entry state
  // then decides whether it is still held. The next state of an answered entry follows the
  // fill too late in the cycle to decide before the register.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      token_held[i] = token_q[i] && (joinable(state_q[i]) || keep_token[i] ||
                                     (out_valid_q && (out_index_q == IndexWidth'(i))));
      token_take[i] = !token_held[i] && ((direct_valid && direct_slot[i]) ||
          (issue_load && issue_grant[i]));
      token_d[i] = token_held[i] || token_take[i];
    end
  end

  // Wait for a token while queued without one
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      token_want[i] = ((state_q[i] == MissIssue) || probe[i]) && !token_held[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else begin
      token_q <= token_d;
    end
  end

  wren_l1_ledger #(
      .Cfg    (Cfg),
      .Entries(Entries)
  ) u_ledger (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .token_i       (token_held),
      .want_i        (token_want),
      .token_home_i  (home_q),
      .take_i        (token_take),
      .home_i        (home_d),
      .tokens_used_o (tokens_used_o),
      .token_wanted_o(token_wanted_o),
      .token_taken_o (token_taken_o)
  );

  always_ff @(posedge clk_i) begin
    if (direct_hold) begin
      out_req_q <= direct_req;
    end else if (issue_load) begin
      out_req_q <= grant_req;
    end
  end

  // Present the held request ahead of a direct one
  assign miss_valid_o = out_valid_q || direct_valid;
  assign miss_req_o   = out_valid_q ? out_req_q : direct_req;

  // Register the install for the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q <= 1'b0;
    end else begin
      install_valid_q <= (fill_accept != '0) && (fill_i.fault == FaultNone);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_accept != '0) install_q <= entry_of(leader_req, fill_i.xlate);
  end

  assign install_valid_o = install_valid_q;
  assign install_o = install_q;

  // Register the releases of the sequencer's hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_epoch_o <= '0;
      release_count_o <= '0;
    end else begin
      release_valid_o <= release_valid;
      release_epoch_o <= release_epoch;
      release_count_o <= release_count;
    end
  end

  // Count the requests answered at their retry limit in this cycle, and keep the entry and
  // page of the miss that reached it
  always_comb begin
    limit_count = '0;
    for (int i = 0; i < Entries; i++) begin
      limit_count += CountWidth'(limit_group[i]);
    end
    limit_info = '0;
    limit_info[IndexWidth-1:0] = limit_index;
    limit_info[InfoVpnLsb+:InfoVpnWidth] = req_q[limit_index].vpn[InfoVpnWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_count_q <= '0;
      limit_info_q  <= '0;
    end else begin
      limit_count_q <= limit_count;
      if (limit_pick != '0) limit_info_q <= limit_info;
    end
  end

  // Report one retry event a cycle. Several requests that reach their limit together wait,
  // and the wait saturates rather than wraps.
  assign retry_pending = (OwedWidth + 1)'(retry_owed_q) + (OwedWidth + 1)'(limit_count_q);

  always_comb begin
    if (retry_pending == '0) begin
      retry_owed_d = '0;
    end else if (retry_pending > (OwedWidth + 1)'({OwedWidth{1'b1}})) begin
      retry_owed_d = '1;
    end else begin
      retry_owed_d = OwedWidth'(retry_pending - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_owed_q <= '0;
      err_retry_o  <= '0;
    end else begin
      retry_owed_q <= retry_owed_d;
      err_retry_o.valid <= retry_pending != '0;
      err_retry_o.severity <= SevFatal;
      err_retry_o.info <= limit_info_q;
    end
  end

  // Assertions
  if (Entries > (1 << MissIndexWidth)) begin : g_size_check
    $error("miss buffer deeper than the requester entry field");
  end

  MissHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      miss_valid_o && !miss_ready_i && !withdraw
  ) || (miss_valid_o && (miss_req_o == $past(
      miss_req_o
  ))));

  WithdrawOnlyAnsweredRemote :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !withdraw || (out_answered && out_remote));

  DirectIssueFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !direct_valid || (direct_slot != '0));

  DirectIsFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((direct_port & ~direct_first) == '0) && $onehot0(
      direct_first
  ));

  for (genvar p = 0; p < NumPorts; p++) begin : g_direct_check
    DirectHasNoLeader :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !direct_port[p] || !follows[p]);

    DirectJoinsNoFill :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !direct_port[p] || !fill_join[p]);
  end

  RetryEventsCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (limit_pick != '0) == (limit_group != '0));

  AllocFits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_count <= free_count);

  SentWithToken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(miss_valid_o && miss_ready_i) || (out_valid_q ? token_held[out_index_q] : direct_valid));

  // Find the token held next from the next entry state
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      token_held_next[i] = token_take[i] ||
          (token_held[i] && (joinable(state_d[i]) || keep_token_d[i] ||
                             (out_valid_d && (out_index_d == IndexWidth'(i)))));
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_token_check
    HeldTokenFollowsNextState :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> token_held[i] == $past(
        token_held_next[i]
    ));

    RegisterKeepsHeldToken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !token_held_next[i] || token_d[i]);

    TokenOnlyWhenOffered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !token_take[i] || issue_ok_i[home_d[i]]);

    ProbeOnlyWhileWaiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !probe[i] || (draining[i] && (state_q[i] == MissFree)));

    WantFollowsNextState :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> token_want[i] == $past(
        ((state_d[i] == MissIssue) || probe_d[i]) && !token_held_next[i]
    ));
  end

  for (genvar i = 0; i < Entries; i++) begin : g_out_check
    OutHoldsEntry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q[i] != MissOut) || (out_valid_q && (out_index_q == IndexWidth'(i))));
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    TakeOnlyOffered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !answer_take_i[p] || answer_valid_o[p]);
  end

endmodule
