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
    /* verilator lint_off UNUSEDSIGNAL */  // only the miss timeout and retry limit apply here
    input wren_ctrl_t                  ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Starvation hold release
    output logic                  release_valid_o,
    output logic [EpochWidth-1:0] release_epoch_o,

    // Errors
    output wren_err_t err_retry_o
);

  localparam int unsigned IndexWidth = index_width(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned InfoVpnLsb = 8;
  localparam int unsigned InfoVpnWidth = ErrInfoWidth - InfoVpnLsb;
  localparam int unsigned TileBits = $clog2(Cfg.num_tiles);

  typedef enum logic [2:0] {
    MissFree   = 3'd0,
    MissIssue  = 3'd1,
    MissOut    = 3'd2,
    MissWait   = 3'd3,
    MissFollow = 3'd4,
    MissAnswer = 3'd5
  } miss_state_e;

  // Entry state
  miss_state_e [Entries-1:0] state_q;
  miss_state_e [Entries-1:0] state_d;
  logic [Entries-1:0][PortWidth-1:0] port_q;
  logic [Entries-1:0][PortWidth-1:0] port_d;
  logic [Entries-1:0][IndexWidth-1:0] leader_q;
  logic [Entries-1:0][IndexWidth-1:0] leader_d;
  logic [Entries-1:0][GenWidth-1:0] gen_q;
  logic [Entries-1:0][GenWidth-1:0] gen_d;
  logic [Entries-1:0][EpochWidth-1:0] issue_q;
  logic [Entries-1:0][EpochWidth-1:0] issue_d;
  logic [Entries-1:0] inv_valid_q;
  logic [Entries-1:0] inv_valid_d;
  logic [Entries-1:0][EpochWidth-1:0] inv_q;
  logic [Entries-1:0][EpochWidth-1:0] inv_d;
  logic [Entries-1:0][TimeoutWidth-1:0] timer_q;
  logic [Entries-1:0][TimeoutWidth-1:0] timer_d;
  logic [Entries-1:0][RetryWidth-1:0] retries_q;
  logic [Entries-1:0][RetryWidth-1:0] retries_d;
  logic [Entries-1:0][GenWidth-1:0] first_gen_q;
  logic [Entries-1:0][GenWidth-1:0] first_gen_d;
  logic [Entries-1:0][GenWidth-1:0] span_q;
  logic [Entries-1:0][GenWidth-1:0] span_d;
  logic [Entries-1:0][EpochWidth-1:0] alloc_epoch_q;
  logic [Entries-1:0][EpochWidth-1:0] alloc_epoch_d;
  wren_l1_miss_t [Entries-1:0] req_q;
  wren_l1_miss_t [Entries-1:0] req_d;
  logic [Entries-1:0] req_write;
  wren_l1_answer_t [Entries-1:0] answer_q;
  wren_l1_answer_t [Entries-1:0] answer_d;

  // Admission tokens
  logic [Entries-1:0][TileWidth-1:0] home_q;
  logic [Entries-1:0][TileWidth-1:0] home_d;
  logic [Entries-1:0] token_q;
  logic [Entries-1:0] token_d;
  logic [Entries-1:0] token_take;
  logic [Entries-1:0] token_want;
  logic [NumPorts-1:0][TileWidth-1:0] alloc_home;
  logic [NumPorts-1:0] alloc_ok;

  // Cleaning marks
  logic [Entries-1:0] mark;
  logic [Entries-1:0] inv_now_valid;
  logic [Entries-1:0][EpochWidth-1:0] inv_now;
  logic [Entries-1:0][EpochWidth-1:0] reissue_epoch;
  logic [NumPorts-1:0] alloc_mark;

  // Fill checks
  logic fill_ours;
  logic [MissIndexWidth-1:0] fill_index;
  logic [Entries-1:0] fill_current;
  logic [Entries-1:0] fill_late;
  logic [Entries-1:0] fill_for;
  logic [Entries-1:0] epoch_ok;
  logic [Entries-1:0] fill_accept;
  logic [Entries-1:0] fill_drop;
  logic [Entries-1:0] fill_group;
  logic [Entries-1:0] fill_answers;
  logic [Entries-1:0] fill_own;
  wren_l1_answer_t [Entries-1:0] fill_result;
  wren_needs_t leader_needs;
  wren_l1_miss_t leader_req;
  logic [NumPorts-1:0] fill_join;
  logic [NumPorts-1:0] join_answers;
  wren_l1_answer_t [NumPorts-1:0] join_result;

  // Timeouts
  logic [Entries-1:0] timing;
  logic [Entries-1:0] expire;
  logic [Entries-1:0] at_limit;
  logic [Entries-1:0] limit_pick;
  logic [Entries-1:0] limit_group;
  logic [Entries-1:0] retry;
  logic [Entries-1:0] reissue;
  logic [IndexWidth-1:0] limit_index;
  logic [Entries-1:0] orphan;
  logic [Entries-1:0] successor;
  logic [IndexWidth-1:0] successor_index;

  // Leadership
  logic [Entries-1:0] restart;
  logic [Entries-1:0] lead_start;
  logic [Entries-1:0] lead_stop;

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
  l2_req_t out_req_q;
  l2_req_t grant_req;

  // Direct issue
  logic [NumPorts-1:0] probe_match;
  logic [NumPorts-1:0] probe_match_q;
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
  logic [Entries-1:0] recall;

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

  // Leader states that a new miss may join
  function automatic logic joinable(miss_state_e state);
    return (state == MissIssue) || (state == MissOut) || (state == MissWait);
  endfunction

  // States that wait for an answer and run the timeout
  function automatic logic waiting(miss_state_e state);
    return joinable(state) || (state == MissFollow);
  endfunction

  // Mark entries matched by the cleaning window. A reissue carries the latest matching
  // invalidation as its epoch, so the slice holds it until its own cleaning is done.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      mark[i] = clean_valid_i && (state_q[i] != MissFree) && clean_miss_hit(req_q[i], clean_i.op);
      inv_now_valid[i] = mark[i] || inv_valid_q[i];
      inv_now[i] = mark[i] ? clean_i.epoch : inv_q[i];
      reissue_epoch[i] = (inv_now_valid[i] && epoch_newer(inv_now[i], issue_q[i])) ? inv_now[i] :
          issue_q[i];
    end
    for (int p = 0; p < NumPorts; p++) begin
      alloc_mark[p] = clean_valid_i && clean_miss_hit(alloc_i[p], clean_i.op);
    end
  end

  // Check the fill against its entry. The answer to a request of the same allocation that a
  // timeout abandoned is still taken while the reissue is on its way, because a slice slower
  // than the timeout would otherwise never answer in time. It must have been issued no earlier
  // than the allocation and read after the latest matching invalidation. Other generations
  // are ignored without a reissue, and so is a late answer that fails its epoch checks. Late
  // answers are given up once the generations of one allocation could wrap.
  assign fill_index = fill_i.requester.entry;
  assign fill_ours = fill_valid_i && (fill_i.requester.tile == tile_id_i)
      && (fill_i.requester.port == Port);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic [GenWidth-1:0] age;
      logic issue_ok;
      age = fill_i.requester.gen - first_gen_q[i];
      fill_current[i] = fill_ours && (fill_index == MissIndexWidth'(i))
          && (state_q[i] == MissWait) && (gen_q[i] == fill_i.requester.gen);
      fill_late[i] = fill_ours && (fill_index == MissIndexWidth'(i)) && joinable(state_q[i]) &&
          (span_q[i] != '1) && (age < span_q[i]);
      fill_for[i] = fill_current[i] || fill_late[i];
      issue_ok = fill_late[i] ? !epoch_newer(alloc_epoch_q[i], fill_i.issue_epoch) &&
          !epoch_newer(fill_i.issue_epoch, issue_q[i]) : (fill_i.issue_epoch == issue_q[i]);
      epoch_ok[i] = issue_ok && !epoch_newer(fill_i.issue_epoch, fill_i.epoch) &&
          !(inv_now_valid[i] && epoch_newer(inv_now[i], fill_i.epoch));
    end
  end

  assign fill_accept = fill_for & epoch_ok;
  assign fill_drop   = fill_current & ~epoch_ok;

  // Select the accepted leader's request
  always_comb begin
    leader_req = '0;
    for (int i = 0; i < Entries; i++) begin
      leader_req |= {$bits(wren_l1_miss_t) {fill_accept[i]}} & req_q[i];
    end
    leader_needs = leader_req.needs;
  end

  // Answer of a fill for one merged request, and whether it answers that request
  /* verilator lint_off UNUSEDSIGNAL */  // reads only the fields it checks
  function automatic wren_l1_answer_t fill_answer(l2_rsp_t fill, wren_l1_miss_t miss, logic leader,
                                                  wren_needs_t needs_of_leader,
                                                  output logic answers);
    wren_check_t check;
    wren_l1_answer_t result;
    check = perm_check(fill.xlate, miss.needs);
    result = '0;
    result.size = Size4K;
    if (fill.fault != FaultNone) begin
      answers = leader || (miss.needs == needs_of_leader);
      result.fault = fill.fault;
      // Keep the faulting PTE's address of an implicit access whole
      if (fill.fault == FaultGuest) begin
        result.addr = fill.implicit_access ? fill.gpa :
            {fill.gpa[GpaWidth-1:PageOffsetWidth], miss.offset};
        result.implicit_access = fill.implicit_access;
      end
    end else if (!check.s1_ok) begin
      answers = 1'b1;
      result.fault = FaultPage;
    end else begin
      answers = check.s2_ok && check.dirty_ok;
      result.addr = GpaWidth'(page_ppn(fill.xlate.ppn, fill.xlate.size, miss.vpn));
      result.size = fill.xlate.size;
      result.pbmt = fill.xlate.pbmt;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Check every merged request on its own access
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      fill_group[i] = fill_accept[i] || ((fill_accept != '0) && (state_q[i] == MissFollow)
          && (leader_q[i] == IndexWidth'(fill_index)));
      fill_result[i] = fill_answer(fill_i, req_q[i], fill_accept[i], leader_needs, fill_answers[i]);
      fill_own[i] = fill_group[i] && !fill_answers[i];
    end
  end

  // Let a miss that allocates in the cycle its leader is filled take the same fill, because
  // it can no longer follow and would walk the page again
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      fill_join[p] = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if (fill_accept[i] && same_page(req_q[i], alloc_i[p])) fill_join[p] = 1'b1;
      end
      join_result[p] = fill_answer(fill_i, alloc_i[p], 1'b0, leader_needs, join_answers[p]);
    end
  end

  // Time out every waiting miss, a zero timeout disables it. The timeout stands still while a
  // miss waits for a token that its home does not offer, because that wait is bounded by the
  // answers of the token holders ahead of it. It is restarted only when it expires, so
  // queueing for the ring and reissues for other reasons spend the same retries. Only a miss
  // that was sent is reissued, the others count the retry and keep waiting.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      timing[i] = waiting(state_q[i]) && (token_q[i] || issue_ok_i[home_q[i]]);
      expire[i] = timing[i] && !fill_for[i] && !fill_group[i] &&
          (ctrl_i.miss_timeout != '0) && (timer_q[i] >= ctrl_i.miss_timeout);
      at_limit[i] = expire[i] && (retries_q[i] >= ctrl_i.miss_retries);
      retry[i] = expire[i] && !at_limit[i];
      reissue[i] = retry[i] && (state_q[i] == MissWait);
    end
  end

  // Give up on one miss a cycle, so each gets its own error event
  assign limit_pick  = lowest(at_limit);
  assign limit_index = encode(limit_pick);

  // Fail the followers whose own limit expires with their leader's. The others keep their
  // own retries, so the lowest of them takes over the page and the rest follow it.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      orphan[i] = (limit_pick != '0) && (state_q[i] == MissFollow) && (leader_q[i] == limit_index);
      limit_group[i] = limit_pick[i] || (orphan[i] && at_limit[i]);
    end
  end

  assign successor = lowest(orphan & ~at_limit);
  assign successor_index = encode(successor);

  // Arbitrate misses for the output register. A miss without a token competes only when its
  // home has one to give and the direct issue takes none in the same cycle.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      issue_request[i] = (state_q[i] == MissIssue) &&
          (token_q[i] || (issue_ok_i[home_q[i]] && !direct_valid));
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
      alloc_home[p] = home_hash(
          alloc_i[p].vpn, alloc_i[p].needs.virt ? alloc_i[p].stage2.vmid : '0, TileBits
      );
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
      direct_port[p] = alloc_valid_i[p] && !earlier && !probe_match_q[p] && !out_valid_q &&
          alloc_ok[p];
      earlier |= alloc_valid_i[p];
    end
  end

  always_comb begin
    direct_slot = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (direct_port[p]) direct_slot = slot[p];
    end
  end

  assign direct_valid = direct_port != '0;
  assign direct_hold  = direct_valid && !miss_ready_i;
  assign direct_index = encode(direct_slot);

  // Build the direct and the arbitrated requests
  always_comb begin
    direct_req = '0;
    direct_req.requester.tile = tile_id_i;
    direct_req.requester.port = Port;
    direct_req.requester.entry = MissIndexWidth'(direct_index);
    direct_req.requester.gen = gen_q[direct_index] + 1'b1;
    direct_req.epoch = epoch_i;
    for (int p = 0; p < NumPorts; p++) begin
      if (direct_port[p]) begin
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

  // Pick one answer per port
  always_comb begin
    taken = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < Entries; i++) begin
        pending[p][i] = (state_q[i] == MissAnswer) && (port_q[i] == PortWidth'(p));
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

  // Send a waiting translation through the walk again when a fence matches it
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      recall[i] = (state_q[i] == MissAnswer) && mark[i] && !taken[i]
          && (answer_q[i].fault == FaultNone);
    end
  end

  // Collect every reason to issue an entry again. A leader that reissues keeps leading, while
  // a follower or an answered entry starts leading its page.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      restart[i] = (waiting(state_q[i]) &&
                    (fill_own[i] || fill_drop[i] || reissue[i] || successor[i])) || recall[i];
    end
  end

  // Find free entries and leaders to join
  always_comb begin
    logic [Entries-1:0] remaining;
    for (int i = 0; i < Entries; i++) begin
      free[i] = state_q[i] == MissFree;
    end

    // Keep an entry whose request still waits in the output register, because it keeps its
    // token until the request leaves
    if (out_valid_q) free[out_index_q] = 1'b0;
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

  // Next state of every entry
  always_comb begin
    state_d = state_q;
    port_d = port_q;
    leader_d = leader_q;
    gen_d = gen_q;
    issue_d = issue_q;
    inv_valid_d = inv_valid_q;
    inv_d = inv_q;
    timer_d = timer_q;
    retries_d = retries_q;
    first_gen_d = first_gen_q;
    span_d = span_q;
    alloc_epoch_d = alloc_epoch_q;
    req_d = req_q;
    req_write = '0;
    answer_d = answer_q;
    home_d = home_q;

    for (int i = 0; i < Entries; i++) begin
      // Record the latest matching invalidation
      if (mark[i]) begin
        inv_valid_d[i] = 1'b1;
        inv_d[i] = clean_i.epoch;
      end

      // Count cycles while waiting, except for a token, and restart at every expiry
      if (timing[i] && (timer_q[i] != '1)) begin
        timer_d[i] = timer_q[i] + 1'b1;
      end
      if (retry[i]) begin
        timer_d[i]   = '0;
        retries_d[i] = retries_q[i] + 1'b1;
      end

      unique case (state_q[i])
        MissFree: begin
          for (int p = 0; p < NumPorts; p++) begin
            if (alloc_valid_i[p] && slot[p][i]) begin
              if (direct_port[p]) begin
                state_d[i] = miss_ready_i ? MissWait : MissOut;
              end else if (fill_join[p] && join_answers[p]) begin
                state_d[i]  = MissAnswer;
                answer_d[i] = join_result[p];
              end else begin
                state_d[i] = follows[p] ? MissFollow : MissIssue;
              end
              port_d[i] = PortWidth'(p);
              leader_d[i] = follows[p] ? follow_index[p] : IndexWidth'(i);
              gen_d[i] = gen_q[i] + 1'b1;
              issue_d[i] = epoch_i;
              inv_valid_d[i] = alloc_mark[p];
              inv_d[i] = clean_i.epoch;
              timer_d[i] = '0;
              retries_d[i] = '0;
              first_gen_d[i] = gen_q[i] + 1'b1;
              span_d[i] = '0;
              alloc_epoch_d[i] = epoch_i;
              req_d[i] = alloc_i[p];
              req_write[i] = 1'b1;
              home_d[i] = alloc_home[p];
            end
          end
        end
        MissIssue, MissOut, MissWait, MissFollow: begin
          // Move the request through the output register
          if ((state_q[i] == MissIssue) && issue_load && issue_grant[i]) begin
            state_d[i] = MissOut;
          end
          if ((state_q[i] == MissOut) && issue_sent && (out_index_q == IndexWidth'(i))) begin
            state_d[i] = MissWait;
          end

          // Settle the miss. A late answer can arrive while its reissue still waits for the
          // output register, which then sends a request nobody waits for.
          if (fill_group[i] && !fill_own[i]) begin
            state_d[i]  = MissAnswer;
            answer_d[i] = fill_result[i];
          end else if (limit_group[i]) begin
            state_d[i] = MissAnswer;
            answer_d[i] = '0;
            answer_d[i].fault = FaultAccess;
            answer_d[i].size = Size4K;
          end else if (orphan[i] && !restart[i]) begin
            leader_d[i] = successor_index;
          end
        end
        MissAnswer: begin
          if (taken[i]) begin
            state_d[i] = MissFree;
          end
        end
        default: begin
          state_d[i] = MissFree;
        end
      endcase

      // Queue the entry for issue with the next generation. This is the only way into
      // MissIssue apart from allocation.
      if (restart[i]) begin
        state_d[i] = MissIssue;
        leader_d[i] = IndexWidth'(i);
        gen_d[i] = gen_q[i] + 1'b1;
        issue_d[i] = reissue_epoch[i];
        span_d[i] = (span_q[i] == '1) ? span_q[i] : span_q[i] + 1'b1;
      end
    end
  end

  // Track where entries start and stop leading a page
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      lead_start[i] = !joinable(state_q[i]) && joinable(state_d[i]);
      lead_stop[i]  = joinable(state_q[i]) && !joinable(state_d[i]);
    end
  end

  // Update control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Entries{MissFree}};
      port_q <= '0;
      leader_q <= '0;
      gen_q <= '0;
      inv_valid_q <= '0;
      timer_q <= '0;
      retries_q <= '0;
      span_q <= '0;
    end else begin
      state_q <= state_d;
      port_q <= port_d;
      leader_q <= leader_d;
      gen_q <= gen_d;
      inv_valid_q <= inv_valid_d;
      timer_q <= timer_d;
      retries_q <= retries_d;
      span_q <= span_d;
    end
  end

  // Update entry data
  always_ff @(posedge clk_i) begin
    issue_q <= issue_d;
    first_gen_q <= first_gen_d;
    alloc_epoch_q <= alloc_epoch_d;
    inv_q <= inv_d;
    answer_q <= answer_d;
    for (int i = 0; i < Entries; i++) begin
      if (req_write[i]) req_q[i] <= req_d[i];
    end
  end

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
    end else if (issue_sent) begin
      out_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_index_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      out_index_q <= out_index_d;
    end
  end

  // Take a token when a miss without one is selected to issue, and keep it through reissues
  // until the miss is answered. A request that is still in the output register keeps the
  // token of its entry until it leaves, because the home counts it as inside.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      token_take[i] = !token_q[i] && ((direct_valid && direct_slot[i]) ||
          (issue_load && issue_grant[i]));
      token_d[i] = token_take[i] || (token_q[i] && (joinable(state_d[i]) ||
          (out_valid_d && (out_index_d == IndexWidth'(i)))));
      token_want[i] = (state_d[i] == MissIssue) && !token_d[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      home_q  <= '0;
    end else begin
      token_q <= token_d;
      home_q  <= home_d;
    end
  end

  wren_l1_ledger #(
      .Cfg    (Cfg),
      .Entries(Entries)
  ) u_ledger (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .token_i       (token_d),
      .want_i        (token_want),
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

  // Release the sequencer's hold once a tagged fill is taken, so that the next broadcast
  // cannot overtake the starved walk's answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_epoch_o <= '0;
    end else begin
      release_valid_o <= (fill_accept != '0) && fill_i.hold;
      release_epoch_o <= fill_i.epoch;
    end
  end

  // Report a miss that ran out of retries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_retry_o <= '0;
    end else begin
      err_retry_o.valid <= limit_pick != '0;
      err_retry_o.severity <= SevFatal;
      err_retry_o.info <= '0;
      err_retry_o.info[IndexWidth-1:0] <= limit_index;
      err_retry_o.info[InfoVpnLsb+:InfoVpnWidth] <= req_q[limit_index].vpn[InfoVpnWidth-1:0];
    end
  end

  // Assertions
  if (Entries > (1 << MissIndexWidth)) begin : g_size_check
    $error("miss buffer deeper than the requester entry field");
  end

  MissHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      miss_valid_o && !miss_ready_i
  ) || (miss_valid_o && (miss_req_o == $past(
      miss_req_o
  ))));

  DirectIssueFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !direct_valid || (direct_slot != '0));

  for (genvar p = 0; p < NumPorts; p++) begin : g_direct_check
    DirectHasNoLeader :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !direct_port[p] || !follows[p]);

    DirectJoinsNoFill :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !direct_port[p] || !fill_join[p]);
  end

  AllocFits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_count <= free_count);

  SentWithToken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(miss_valid_o && miss_ready_i) || (out_valid_q ? token_q[out_index_q] : direct_valid));

  for (genvar i = 0; i < Entries; i++) begin : g_token_check
    TokenOnlyWhenOffered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !token_take[i] || issue_ok_i[home_d[i]]);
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

  for (genvar i = 0; i < Entries; i++) begin : g_entry_check
    FollowerHasLeader :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q[i] != MissFollow) || joinable(
        state_q[leader_q[i]]
    ));

    OneFillGroupOrLimit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_group[i] && limit_group[i]));

    FollowerFailsOnOwnLimit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(limit_group[i] && (state_q[i] == MissFollow)) || at_limit[i]);

    LeaderStartsAtIssue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lead_start[i] || (state_d[i] == MissIssue) || (state_q[i] == MissFree));

    LeaderStopsAnswered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lead_stop[i] || (state_d[i] == MissAnswer));
  end

  OneSuccessor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(successor));

endmodule
