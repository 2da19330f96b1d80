// L1 miss entries

module wren_l1_miss_entries
  import wren_pkg::*;
  import wren_l1_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type l2_rsp_t = wren_l2_rsp_t,
    parameter type l1_clean_t = wren_l1_clean_t,
    parameter int unsigned NumPorts = 1,
    parameter int unsigned Entries = 4,
    parameter wren_port_e Port = PortI,
    localparam int unsigned PortWidth = index_width(NumPorts),
    localparam int unsigned IndexWidth = index_width(Entries),
    localparam logic [TimeoutWidth-1:0] ProbeWaitMin = 4096
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation
    input logic          [NumPorts-1:0]                 alloc_valid_i,
    input wren_l1_miss_t [NumPorts-1:0]                 alloc_i,
    input logic          [NumPorts-1:0][   Entries-1:0] slot_i,
    input logic          [NumPorts-1:0]                 direct_i,
    input logic          [NumPorts-1:0]                 follows_i,
    input logic          [NumPorts-1:0][IndexWidth-1:0] follow_index_i,
    input logic          [NumPorts-1:0][ TileWidth-1:0] alloc_home_i,

    // Miss output register
    input logic                  miss_ready_i,
    input logic                  issue_load_i,
    input logic [   Entries-1:0] issue_grant_i,
    input logic                  issue_sent_i,
    input logic                  out_valid_i,
    input logic [IndexWidth-1:0] out_index_i,
    input logic                  out_valid_next_i,
    input logic [IndexWidth-1:0] out_index_next_i,

    // Requests leaving on the miss port
    input logic                      send_valid_i,
    input logic [MissIndexWidth-1:0] send_entry_i,
    input logic [      GenWidth-1:0] send_gen_i,

    // Admission tokens
    input logic [      Entries-1:0] token_i,
    input logic [Cfg.num_tiles-1:0] issue_ok_i,

    // Answers taken by the ports
    input logic [Entries-1:0] taken_i,

    // Fill port
    input logic    fill_valid_i,
    input l2_rsp_t fill_i,

    // Cleaning
    input logic      clean_valid_i,
    input l1_clean_t clean_i,

    // Tile-wide
    input logic       [EpochWidth-1:0] epoch_i,
    input logic       [ TileWidth-1:0] tile_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the miss timeout and retry limit apply here
    input wren_ctrl_t                  ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entry state
    output wren_l1_state_e  [Entries-1:0]                 state_o,
    output wren_l1_state_e  [Entries-1:0]                 state_next_o,
    output logic            [Entries-1:0][ PortWidth-1:0] port_o,
    output logic            [Entries-1:0][  GenWidth-1:0] gen_o,
    output logic            [Entries-1:0][EpochWidth-1:0] issue_epoch_o,
    output wren_l1_miss_t   [Entries-1:0]                 req_o,
    output wren_l1_answer_t [Entries-1:0]                 answer_o,
    output logic            [Entries-1:0][ TileWidth-1:0] home_o,
    output logic            [Entries-1:0][ TileWidth-1:0] home_next_o,

    // Fill outcome
    output logic          [ Entries-1:0] fill_for_o,
    output logic          [ Entries-1:0] fill_accept_o,
    output logic          [NumPorts-1:0] fill_join_o,
    output wren_l1_miss_t                leader_req_o,

    // Retry limit
    output logic [   Entries-1:0] at_limit_o,
    output logic [   Entries-1:0] limit_pick_o,
    output logic [IndexWidth-1:0] limit_index_o,
    output logic [   Entries-1:0] limit_group_o,

    // Answers held back for a recall
    output logic [Entries-1:0] recall_o,

    // Answered entries that a request may still answer, their probes and the broadcast that
    // a stuck one waits for. The next token hold is for assertions only.
    output logic [Entries-1:0] drain_o,
    output logic [Entries-1:0] keep_token_o,
    output logic [Entries-1:0] keep_token_next_o,
    output logic [Entries-1:0] probe_o,
    output logic [Entries-1:0] probe_next_o,
    output logic               resync_o,

    // Releases of the sequencer's hold
    output logic                         release_valid_o,
    output logic [       EpochWidth-1:0] release_epoch_o,
    output logic [ReleaseCountWidth-1:0] release_count_o
);

  // Entry state
  wren_l1_state_e [Entries-1:0] state_q;
  wren_l1_state_e [Entries-1:0] state_d;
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
  logic [Entries-1:0][EpochWidth-1:0] alloc_epoch_q;
  logic [Entries-1:0][EpochWidth-1:0] alloc_epoch_d;
  wren_l1_miss_t [Entries-1:0] req_q;
  wren_l1_miss_t [Entries-1:0] req_d;
  logic [Entries-1:0] req_write;
  wren_l1_answer_t [Entries-1:0] answer_q;
  wren_l1_answer_t [Entries-1:0] answer_d;
  logic [Entries-1:0][TileWidth-1:0] home_q;
  logic [Entries-1:0][TileWidth-1:0] home_d;

  // Cleaning marks
  logic [Entries-1:0] mark;
  logic [Entries-1:0][EpochWidth-1:0] marked_epoch;
  logic [Entries-1:0][EpochWidth-1:0] recorded_epoch;
  logic [Entries-1:0][EpochWidth-1:0] reissue_epoch;
  logic [NumPorts-1:0] alloc_mark;

  // Fill checks
  logic fill_ours;
  logic [MissIndexWidth-1:0] fill_index;
  logic [Entries-1:0] fill_current;
  logic [Entries-1:0] fill_late;
  logic [Entries-1:0] fill_for;
  logic fill_behind_clean;
  logic [Entries-1:0] fill_behind;
  logic [Entries-1:0] issue_ok;
  logic [Entries-1:0] epoch_ok;
  logic [Entries-1:0] fill_accept;
  logic [Entries-1:0] fill_drop;
  logic [Entries-1:0] late_drop;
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
  logic [Entries-1:0] recall_d;
  logic [Entries-1:0] recall_q;

  // Generations that may still be answered
  logic [Entries-1:0][GenWidth-1:0] open_q;
  logic [Entries-1:0][GenWidth-1:0] open_d;
  logic [Entries-1:0][GenWidth:0] unanswered_q;
  logic [Entries-1:0][GenWidth:0] unanswered_d;
  logic [Entries-1:0][GenWidth-1:0] open_settled;
  logic [Entries-1:0][GenWidth:0] unanswered_settled;
  logic [Entries-1:0] fill_in_window;
  logic [Entries-1:0] fill_settles;
  logic [Entries-1:0] fill_foreign;
  logic [Entries-1:0] room;
  logic [Entries-1:0] overflow_q;
  logic [Entries-1:0] overflow_d;
  logic [Entries-1:0] overflow_set;

  // Answered entries waiting for their requests, their probe and a newer epoch
  logic [Entries-1:0] draining;
  logic [Entries-1:0] draining_next;
  logic [Entries-1:0] probe_q;
  logic [Entries-1:0] probe_d;
  logic [Entries-1:0] probe_due;
  logic [Entries-1:0] probe_out;
  logic [Entries-1:0] probe_sent;
  logic [Entries-1:0] probed_q;
  logic [Entries-1:0] probed_d;
  logic [Entries-1:0] second_q;
  logic [Entries-1:0] second_d;
  logic [Entries-1:0] rearm_q;
  logic [Entries-1:0] rearm_d;
  logic [Entries-1:0] stuck;
  logic [Entries-1:0] epoch_passed_q;
  logic [Entries-1:0] rebase;
  logic resync_q;
  logic [TimeoutWidth-1:0] timeout_q;
  logic [TimeoutWidth-1:0] probe_wait;
  logic [Entries-1:0] keep_token;
  logic [Entries-1:0] keep_token_d;

  // Releases owed for tagged answers that a waiting entry could not take
  logic [Entries-1:0] owed_q;
  logic [Entries-1:0][EpochWidth-1:0] owed_epoch_q;
  logic [Entries-1:0] fill_here;
  logic [Entries-1:0] owe;
  logic [Entries-1:0] settle;
  logic release_fill;
  logic settle_fill;
  logic settle_limit;
  logic [EpochWidth-1:0] settle_fill_epoch;
  logic [EpochWidth-1:0] settle_limit_epoch;
  logic release_fill_q;
  logic settle_fill_q;
  logic settle_limit_q;
  logic [EpochWidth-1:0] release_fill_epoch_q;
  logic [EpochWidth-1:0] settle_fill_epoch_q;
  logic [EpochWidth-1:0] settle_limit_epoch_q;
  logic [EpochWidth-1:0] release_newest;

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

  // Mark entries matched by the cleaning window. A reissue carries the latest matching
  // invalidation as its epoch, so the slice holds it until its own cleaning is done. The
  // epochs are compared before the match selects one, because the match is late in the cycle.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      mark[i] = clean_valid_i && (state_q[i] != MissFree) && clean_miss_hit(req_q[i], clean_i.op);
      marked_epoch[i] = epoch_newer(clean_i.epoch, issue_q[i]) ? clean_i.epoch : issue_q[i];
      recorded_epoch[i] = (inv_valid_q[i] && epoch_newer(inv_q[i], issue_q[i])) ? inv_q[i] :
          issue_q[i];
      reissue_epoch[i] = mark[i] ? marked_epoch[i] : recorded_epoch[i];
    end
    for (int p = 0; p < NumPorts; p++) begin
      alloc_mark[p] = clean_valid_i && clean_miss_hit(alloc_i[p], clean_i.op);
    end
  end

  // Check the fill against its entry. Only a generation that may still be answered counts.
  // The answer to a request of the same allocation that a timeout abandoned is still taken
  // while the reissue is on its way, because a slice slower than the timeout would otherwise
  // never answer in time. It must have been issued no earlier than the allocation and read
  // after the latest matching invalidation. Any other fill answers nothing.
  assign fill_index = fill_i.requester.entry;
  assign fill_ours = fill_valid_i && (fill_i.requester.tile == tile_id_i)
      && (fill_i.requester.port == Port);

  // Compare the fill with the cleaning epoch and with each recorded invalidation side by side,
  // and let the match choose, so that the cleaning match is not in series with the compare
  assign fill_behind_clean = epoch_newer(clean_i.epoch, fill_i.epoch);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic [GenWidth-1:0] behind;
      behind = fill_i.requester.gen - open_q[i];
      fill_here[i] = fill_ours && (fill_index == MissIndexWidth'(i));
      fill_in_window[i] = fill_here[i] && (overflow_q[i] || ({1'b0, behind} < unanswered_q[i]));
      fill_settles[i] = fill_in_window[i] && !epoch_newer(alloc_epoch_q[i], fill_i.issue_epoch);
      fill_current[i] = fill_settles[i] && (state_q[i] == MissWait) &&
          (gen_q[i] == fill_i.requester.gen);
      fill_late[i] = fill_settles[i] && joinable(state_q[i]) && (gen_q[i] != fill_i.requester.gen);
      fill_foreign[i] = fill_here[i] && joinable(state_q[i]) && !fill_settles[i];
      fill_for[i] = fill_current[i] || fill_late[i];
      issue_ok[i] = fill_late[i] ? !epoch_newer(alloc_epoch_q[i], fill_i.issue_epoch) &&
          !epoch_newer(fill_i.issue_epoch, issue_q[i]) : (fill_i.issue_epoch == issue_q[i]);
      fill_behind[i] = mark[i] ?
          fill_behind_clean : (inv_valid_q[i] && epoch_newer(inv_q[i], fill_i.epoch));
      epoch_ok[i] = issue_ok[i] && !epoch_newer(fill_i.issue_epoch, fill_i.epoch) &&
          !fill_behind[i];
    end
  end

  assign fill_accept = fill_for & epoch_ok;
  assign fill_drop   = fill_current & ~epoch_ok;

  // Drop a late answer of this allocation that was read too early, and reissue a sent miss
  // at once. The home may have discarded the current generation while that answer was inside,
  // so nothing else of the miss may be on its way. A reissue still queued goes out anyway.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      late_drop[i] = fill_late[i] && issue_ok[i] && !epoch_ok[i] && (state_q[i] == MissWait);
    end
  end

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

  // Time out every waiting miss, a zero timeout disables it. The timeout stands still only
  // while a queued miss without a token waits for its home to offer one, because that wait is
  // bounded by the answers of the token holders ahead of it. A follower holds no token and
  // keeps timing, since its leader may hold the home's last one. The timeout is restarted
  // only when it expires, so queueing for the ring and reissues for other reasons spend the
  // same retries. Only a miss that was sent is reissued, the others count the retry and keep
  // waiting.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      timing[i] = waiting(state_q[i]) &&
          ((state_q[i] != MissIssue) || token_i[i] || issue_ok_i[home_q[i]]);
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

  // Send a waiting translation through the walk again when a fence matches it. The recall is
  // registered and acts a cycle later, so that the cleaning match, which comes late in the
  // cycle, does not run on through the restart. The answer is not offered in between.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      recall_d[i] = (state_q[i] == MissAnswer) && mark[i] && !taken_i[i] && !recall_q[i]
          && (answer_q[i].fault == FaultNone);
    end
  end

  // Owe the release of a tagged answer that a leader still waiting for its allocation could
  // not take, and issue a sent miss again at once. The answer has just left the home, so
  // the new generation is admitted, and the slice still holds the page, because the hold
  // keeps every broadcast back until the release. Releasing at once would end the hold
  // before the miss is answered, and the next broadcast would clean the page again.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      owe[i] = fill_here[i] && fill_i.hold && (fill_i.fault == FaultNone) && joinable(state_q[i]) &&
          !fill_accept[i] && !limit_group[i];
      settle[i] = owed_q[i] && (fill_here[i] || limit_group[i]);
    end
  end

  // Collect every reason to issue an entry again. A leader that reissues keeps leading, while
  // a follower or an answered entry starts leading its page. An answer that names a waiting
  // entry but none of its requests has just freed the entry at the home, which may have
  // discarded the current request, so a sent miss goes again.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      restart[i] = (waiting(state_q[i]) &&
                    (fill_own[i] || fill_drop[i] || late_drop[i] || reissue[i] || successor[i])) ||
          recall_q[i] || ((owe[i] || fill_foreign[i]) && (state_q[i] == MissWait));
    end
  end

  // Keep the window of generations that may still be answered, from the oldest to the newest
  // sent. The home holds at most one request of an entry and answers it before it admits the
  // next, and the requests of an entry reach the home and its answers come back in order, so
  // an answer settles its own generation and every older one. Only answers issued no earlier
  // than the allocation count. A send in the cycle of a settling answer is counted after it.
  //
  // A send whose generation is already open names two requests that may still be answered.
  // The entry is then overflowed: it counts every generation as open until a newer tile epoch
  // frees it. All its requests ask for the same page, so while the miss waits any of their
  // answers may answer it.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      room[i] = (unanswered_q[i] == '0) || ((gen_q[i] - open_q[i]) != '1);
      open_settled[i] = open_q[i];
      unanswered_settled[i] = unanswered_q[i];
      if (fill_settles[i]) begin
        open_settled[i] = fill_i.requester.gen + 1'b1;
        unanswered_settled[i] = unanswered_q[i] - {1'b0, fill_i.requester.gen - open_q[i]} - 1'b1;
      end
      if (rebase[i]) begin
        unanswered_settled[i] = '0;
      end
      overflow_set[i] = send_valid_i && (send_entry_i == MissIndexWidth'(i)) &&
          (unanswered_settled[i] != '0) &&
          ({1'b0, send_gen_i - open_settled[i]} < unanswered_settled[i]);
      overflow_d[i] = !rebase[i] && (overflow_q[i] || overflow_set[i]);
      open_d[i] = open_settled[i];
      unanswered_d[i] = unanswered_settled[i];
      if (send_valid_i && (send_entry_i == MissIndexWidth'(i))) begin
        if (unanswered_settled[i] == '0) begin
          open_d[i] = send_gen_i;
          unanswered_d[i] = 1;
        end else if (overflow_d[i]) begin
          open_d[i] = send_gen_i + 1'b1;
          unanswered_d[i] = (GenWidth + 1)'(1 << GenWidth);
        end else begin
          unanswered_d[i] = {1'b0, send_gen_i - open_settled[i]} + 1'b1;
        end
      end
    end
  end

  // Hold an answered entry while a request of it may still be answered. Once its answer is
  // taken, it sends its request again as a probe, whose answer settles every request sent
  // before it. An answer of an earlier request that comes after the probe left shows that the
  // probe may have been discarded behind it, so the entry sends a second probe if that answer
  // comes within half the probe wait, and never a third, because each probe sent while the
  // last is still walked would be discarded in turn. An entry whose probes stay unanswered
  // for the probe wait after the first left, the miss timeout and at least the round trip of
  // a probe that the slice answers, or whose window cannot tell a probe apart, is stuck and
  // waits for a tile epoch newer than all its requests. No answer issued before that epoch
  // counts for a later allocation, so the entry is then free.
  assign probe_wait = (timeout_q < ProbeWaitMin) ? ProbeWaitMin : timeout_q;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      probe_out[i] = out_valid_i && (out_index_i == IndexWidth'(i));
      draining[i] = !joinable(state_q[i]) &&
          ((unanswered_q[i] != '0) || overflow_q[i] || probe_q[i] || probe_out[i]);
      probe_sent[i] = draining[i] && !second_q[i] && send_valid_i &&
          (send_entry_i == MissIndexWidth'(i));
      stuck[i] = draining[i] && (state_q[i] == MissFree) && !probe_q[i] && !probe_out[i] &&
          !(rearm_q[i] && room[i]) &&
          (overflow_q[i] || (probed_q[i] ? (timer_q[i] >= probe_wait) : !room[i]));
      rebase[i] = stuck[i] && epoch_passed_q[i];
      probe_due[i] = draining[i] && (state_q[i] == MissFree) && !probe_q[i] && !probe_out[i] &&
          !overflow_q[i] && room[i] && (!probed_q[i] || (rearm_q[i] && !second_q[i]));
      rearm_d[i] = draining[i] && probed_q[i] && !second_q[i] && !probe_due[i] &&
          (rearm_q[i] || (!probe_q[i] && !probe_out[i] && fill_settles[i] &&
                          (unanswered_settled[i] != '0) && (timer_q[i] < (probe_wait >> 1))));
    end
  end

  // Decide the token hold from the registers. It equals the last cycle's next hold, which
  // follows the fill too late in the cycle to set the token register, so the timeout is
  // compared as it was a cycle earlier.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= '0;
    end else begin
      timeout_q <= ctrl_i.miss_timeout;
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      keep_token[i] = draining[i] && (timer_q[i] < timeout_q);
    end
  end

  // Ask for a broadcast while an entry is stuck and the tile epoch has not passed its requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_passed_q <= '0;
      resync_q <= 1'b0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        epoch_passed_q[i] <= epoch_newer(epoch_i, issue_q[i]);
      end
      resync_q <= (stuck & ~epoch_passed_q) != '0;
    end
  end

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
    alloc_epoch_d = alloc_epoch_q;
    req_d = req_q;
    req_write = '0;
    answer_d = answer_q;
    home_d = home_q;
    draining_next = '0;
    probed_d = '0;
    keep_token_d = '0;

    for (int i = 0; i < Entries; i++) begin
      // Record the latest matching invalidation
      if (mark[i]) begin
        inv_valid_d[i] = 1'b1;
        inv_d[i] = clean_i.epoch;
      end

      // Count cycles while waiting, except for a token, and restart at every expiry
      if ((timing[i] || draining[i]) && (timer_q[i] != '1)) begin
        timer_d[i] = timer_q[i] + 1'b1;
      end
      if (retry[i]) begin
        timer_d[i]   = '0;
        retries_d[i] = retries_q[i] + 1'b1;
      end

      unique case (state_q[i])
        MissFree: begin
          for (int p = 0; p < NumPorts; p++) begin
            if (alloc_valid_i[p] && slot_i[p][i]) begin
              if (direct_i[p]) begin
                state_d[i] = miss_ready_i ? MissWait : MissOut;
              end else if (fill_join[p] && join_answers[p]) begin
                state_d[i]  = MissAnswer;
                answer_d[i] = join_result[p];
              end else begin
                state_d[i] = follows_i[p] ? MissFollow : MissIssue;
              end
              port_d[i] = PortWidth'(p);
              leader_d[i] = follows_i[p] ? follow_index_i[p] : IndexWidth'(i);
              gen_d[i] = gen_q[i] + 1'b1;
              issue_d[i] = epoch_i;
              inv_valid_d[i] = alloc_mark[p];
              inv_d[i] = clean_i.epoch;
              timer_d[i] = '0;
              retries_d[i] = '0;
              alloc_epoch_d[i] = epoch_i;
              req_d[i] = alloc_i[p];
              req_write[i] = 1'b1;
              home_d[i] = alloc_home_i[p];
            end
          end
        end
        MissIssue, MissOut, MissWait, MissFollow: begin
          // Move the request through the output register
          if ((state_q[i] == MissIssue) && issue_load_i && issue_grant_i[i]) begin
            state_d[i] = MissOut;
          end
          if ((state_q[i] == MissOut) && issue_sent_i && (out_index_i == IndexWidth'(i))) begin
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
          if (taken_i[i]) begin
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
      end

      // Give the probe the next generation
      if (probe_due[i]) begin
        gen_d[i] = gen_q[i] + 1'b1;
      end

      // Keep a probe queued until it is loaded
      probe_d[i] = probe_due[i] || (probe_q[i] && !(issue_load_i && issue_grant_i[i]));

      // Time an answered entry from the start of its wait and from its first probe's send
      draining_next[i] = !joinable(state_d[i]) &&
          ((unanswered_d[i] != '0) || overflow_d[i] || probe_d[i] ||
           (out_valid_next_i && (out_index_next_i == IndexWidth'(i))));
      if ((draining_next[i] && !draining[i]) || probe_sent[i]) begin
        timer_d[i] = '0;
      end
      probed_d[i] = draining_next[i] && draining[i] && (probe_due[i] || probed_q[i]);
      second_d[i] = draining_next[i] && draining[i] &&
          (second_q[i] || (probe_due[i] && probed_q[i]));

      // Keep the token for one miss timeout after the answer and after the first probe, as
      // long as a request sent then may still be inside the home
      keep_token_d[i] = draining_next[i] && (timer_d[i] < ctrl_i.miss_timeout);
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
      recall_q <= '0;
      timer_q <= '0;
      retries_q <= '0;
      open_q <= '0;
      unanswered_q <= '0;
      probe_q <= '0;
      probed_q <= '0;
      second_q <= '0;
      rearm_q <= '0;
      overflow_q <= '0;
      home_q <= '0;
    end else begin
      state_q <= state_d;
      port_q <= port_d;
      leader_q <= leader_d;
      gen_q <= gen_d;
      inv_valid_q <= inv_valid_d;
      recall_q <= recall_d;
      timer_q <= timer_d;
      retries_q <= retries_d;
      open_q <= open_d;
      unanswered_q <= unanswered_d;
      probe_q <= probe_d;
      probed_q <= probed_d;
      second_q <= second_d;
      rearm_q <= rearm_d & draining_next;
      overflow_q <= overflow_d;
      home_q <= home_d;
    end
  end

  // Update entry data
  always_ff @(posedge clk_i) begin
    issue_q <= issue_d;
    alloc_epoch_q <= alloc_epoch_d;
    inv_q <= inv_d;
    answer_q <= answer_d;
    for (int i = 0; i < Entries; i++) begin
      if (req_write[i]) req_q[i] <= req_d[i];
    end
  end

  // Keep one owed release for each entry, replaced by a later one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= (owed_q & ~settle) | owe;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (owe[i]) owed_epoch_q[i] <= fill_i.epoch;
    end
  end

  // Release for the fill itself, for the fill's entry and for the entry at its retry limit
  assign release_fill = fill_ours && fill_i.hold && (owe == '0);
  assign settle_fill = (settle & fill_here) != '0;
  assign settle_fill_epoch = owed_epoch_q[fill_index[IndexWidth-1:0]];
  assign settle_limit = (settle & limit_pick & ~fill_here) != '0;
  assign settle_limit_epoch = owed_epoch_q[limit_index];

  // Register the release events before they are counted. The fill decision comes late in
  // the cycle, and the epoch compares and the count would otherwise follow it in series.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_fill_q <= 1'b0;
      settle_fill_q  <= 1'b0;
      settle_limit_q <= 1'b0;
    end else begin
      release_fill_q <= release_fill;
      settle_fill_q  <= settle_fill;
      settle_limit_q <= settle_limit;
    end
  end

  always_ff @(posedge clk_i) begin
    release_fill_epoch_q <= fill_i.epoch;
    settle_fill_epoch_q  <= settle_fill_epoch;
    settle_limit_epoch_q <= settle_limit_epoch;
  end

  // Give the newest of the three with the number that carry it, since the older ones belong
  // to a hold that has ended
  always_comb begin
    release_newest = release_fill_q ? release_fill_epoch_q :
        (settle_fill_q ? settle_fill_epoch_q : settle_limit_epoch_q);
    if (settle_fill_q && epoch_newer(settle_fill_epoch_q, release_newest)) begin
      release_newest = settle_fill_epoch_q;
    end
    if (settle_limit_q && epoch_newer(settle_limit_epoch_q, release_newest)) begin
      release_newest = settle_limit_epoch_q;
    end
    release_count_o =
        ReleaseCountWidth'(release_fill_q && (release_fill_epoch_q == release_newest)) +
        ReleaseCountWidth'(settle_fill_q && (settle_fill_epoch_q == release_newest)) +
        ReleaseCountWidth'(settle_limit_q && (settle_limit_epoch_q == release_newest));
  end

  assign release_valid_o = release_fill_q || settle_fill_q || settle_limit_q;
  assign release_epoch_o = release_newest;

  // Drive the outputs
  assign state_o = state_q;
  assign state_next_o = state_d;
  assign port_o = port_q;
  assign gen_o = gen_q;
  assign issue_epoch_o = issue_q;
  assign req_o = req_q;
  assign answer_o = answer_q;
  assign home_o = home_q;
  assign home_next_o = home_d;
  assign fill_for_o = fill_for;
  assign fill_accept_o = fill_accept;
  assign fill_join_o = fill_join;
  assign leader_req_o = leader_req;
  assign at_limit_o = at_limit;
  assign limit_pick_o = limit_pick;
  assign limit_index_o = limit_index;
  assign limit_group_o = limit_group;
  assign recall_o = recall_q;
  assign drain_o = draining;
  assign keep_token_o = keep_token;
  assign keep_token_next_o = keep_token_d;
  assign probe_o = probe_q;
  assign probe_next_o = probe_d;
  assign resync_o = resync_q;

  // Assertions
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

    DrainOnlyAnswered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !draining[i] || !joinable(state_q[i]));

    LeaderStopsAnswered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lead_stop[i] || (state_d[i] == MissAnswer));

    KeepTokenFollowsNext :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> keep_token[i] == $past(
        keep_token_d[i]
    ));
  end

  for (genvar i = 0; i < Entries; i++) begin : g_drop_check
    LateDropReissues :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !late_drop[i] || ((state_d[i] == MissIssue) && (gen_d[i] == gen_q[i] + 1'b1)));

    DropSpendsNoRetry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fill_drop[i] || late_drop[i]) || (retries_d[i] == retries_q[i]));

    OneFillKind :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_current[i] && fill_late[i]));
  end

  OneSuccessor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(successor));

  // Window of generations that may still be answered
  for (genvar i = 0; i < Entries; i++) begin : g_window_check
    SendPastWindowOrOverflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(send_valid_i && (send_entry_i == MissIndexWidth'(i)) && (unanswered_settled[i] != '0)) ||
      ({1'b0, send_gen_i - open_settled[i]} >= unanswered_settled[i]) || overflow_d[i]);

    ProbeWithRoom :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !probe_due[i] || (room[i] && !overflow_q[i] && !second_q[i]));

    WindowAtMostEight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      unanswered_q[i] <= (GenWidth + 1)'(1 << GenWidth));

    FreeOnlySettled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((state_q[i] == MissFree) && (state_d[i] != MissFree)) ||
      ((unanswered_q[i] == '0) && !overflow_q[i]));
  end

  for (genvar i = 0; i < Entries; i++) begin : g_owed_check
    OwedOnlyWhileLeading :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !owed_q[i] || joinable(state_q[i]));

    OwedSettledOnlyWithLimitPick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(settle[i] && limit_group[i] && !fill_here[i]) || limit_pick[i]);
  end

  // Cleaning in the cycle of its match and the recall a cycle later
  // verilog_format: off
  for (genvar i = 0; i < Entries; i++) begin : g_clean_check
    FillNotBehindCleaning :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fill_accept[i] || !(mark[i] && epoch_newer(clean_i.epoch, fill_i.epoch)));

    FillNotBehindRecord :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fill_accept[i] || !(inv_valid_q[i] && epoch_newer(inv_q[i], fill_i.epoch)));

    MarkRecorded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark[i] |=> inv_valid_q[i] && (inv_q[i] == $past(clean_i.epoch)));

    RecallHeldAnswer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !recall_q[i] || ((state_q[i] == MissAnswer) && !taken_i[i] && (state_d[i] == MissIssue)));

    for (genvar p = 0; p < NumPorts; p++) begin : g_alloc
      AllocMarked :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[p] && slot_i[p][i] && (state_q[i] == MissFree) && alloc_mark[p]
        |=> inv_valid_q[i] && (inv_q[i] == $past(clean_i.epoch)));
    end
  end
  // verilog_format: on

endmodule
