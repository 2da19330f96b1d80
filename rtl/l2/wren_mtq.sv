// Miss tracker

module wren_mtq
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type req_t = wren_l2_req_t,
    parameter type rsp_t = wren_l2_rsp_t,
    parameter type walk_req_t = wren_walk_req_t,
    parameter type walk_rsp_t = wren_walk_rsp_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Tile-wide
    input logic [EpochWidth-1:0] epoch_i,
    input logic                  epoch_valid_i,

    // Reservations
    input  logic resv_take_i,
    input  logic resv_return_i,
    output logic resv_avail_o,

    // Lookup outcomes from the slice
    input logic      outcome_valid_i,
    input walk_req_t outcome_i,
    input logic      outcome_replay_i,
    input logic      outcome_hold_i,
    input logic      outcome_hit_i,

    // Replays into the slice
    output logic                     replay_valid_o,
    input  logic                     replay_ready_i,
    output logic [MtqIndexWidth-1:0] replay_entry_o,
    output req_t                     replay_req_o,

    // Answers to the slice
    output logic answer_valid_o,
    input  logic answer_ready_i,
    output rsp_t answer_o,

    // Walk dispatch and results
    output logic      walk_valid_o,
    input  logic      walk_ready_i,
    output walk_req_t walk_o,
    output logic      walk_requeued_o,
    output logic      reserve_valid_o,
    input  logic      reserve_ready_i,
    output walk_req_t reserve_o,
    input  logic      walk_rsp_valid_i,
    input  walk_rsp_t walk_rsp_i,

    // Walk that holds the sequencer, and the answers that it tagged
    input  logic                                 hold_valid_i,
    input  wren_requester_t                      hold_requester_i,
    output logic                                 held_valid_o,
    output logic            [HoldCountWidth-1:0] held_count_o,
    output logic            [    EpochWidth-1:0] held_epoch_o,

    // Counter events
    output logic merge_event_o
);

  localparam int unsigned Entries = Cfg.mtq_entries;
  localparam int unsigned Slots = Cfg.mtq_entries;
  localparam int unsigned SlotIndexWidth = $clog2(Slots);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam logic [CountWidth-1:0] AllFree = CountWidth'(Entries);

  typedef enum logic [2:0] {
    StateFree   = 3'd0,
    StateWait   = 3'd1,
    StateReplay = 3'd2,
    StateQueued = 3'd3,
    StateWalk   = 3'd4,
    StateAnswer = 3'd5
  } state_e;

  // Requester merged behind another entry's walk
  typedef struct packed {
    logic [MtqIndexWidth-1:0] owner;
    wren_requester_t requester;
    logic [EpochWidth-1:0] epoch;
    wren_needs_t needs;
  } slot_t;

  // Entries
  state_e [Entries-1:0] state_q;
  state_e [Entries-1:0] state_d;
  req_t [Entries-1:0] req_q;
  req_t [Entries-1:0] req_d;
  logic [Entries-1:0] victim_valid_q;
  logic [Entries-1:0] victim_valid_d;
  logic [Entries-1:0][L2WayWidth-1:0] victim_way_q;
  logic [Entries-1:0][L2WayWidth-1:0] victim_way_d;
  logic [Entries-1:0][EpochWidth-1:0] dispatch_epoch_q;
  logic [Entries-1:0][EpochWidth-1:0] dispatch_epoch_d;
  walk_rsp_t [Entries-1:0] result_q;
  walk_rsp_t [Entries-1:0] result_d;
  logic [Entries-1:0] head_pending_q;
  logic [Entries-1:0] head_pending_d;
  logic [Entries-1:0] held_q;
  logic [Entries-1:0] held_d;
  logic [Entries-1:0] closed_q;
  logic [Entries-1:0] closed_d;
  logic [Entries-1:0] requeued_q;
  logic [Entries-1:0] requeued_d;

  // Merge slots
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0] slot_valid_d;
  logic [Slots-1:0] slot_pending_q;
  logic [Slots-1:0] slot_pending_d;
  logic [Slots-1:0] slot_redo_q;
  logic [Slots-1:0] slot_redo_d;
  slot_t [Slots-1:0] slot_q;
  slot_t [Slots-1:0] slot_d;

  // Reservations
  logic [CountWidth-1:0] free_q;
  logic [CountWidth-1:0] free_d;
  logic resv_avail_q;

  // Outcome handling
  logic [MtqIndexWidth-1:0] alloc_entry;
  logic alloc_found;
  logic [MtqIndexWidth-1:0] outcome_entry;
  logic [Entries-1:0] joinable;
  logic [Entries-1:0] merge_match;
  logic merge_found;
  logic [MtqIndexWidth-1:0] merge_entry;
  logic [SlotIndexWidth-1:0] free_slot;
  logic free_slot_found;
  logic outcome_is_store;

  // Replay register
  logic [Entries-1:0] releasable;
  logic [Entries-1:0] release_grant;
  logic release_found;
  logic [MtqIndexWidth-1:0] release_entry;
  logic replay_load;
  logic replay_valid_q;

  // Dispatch register and queue order
  logic [Entries-1:0] queued;
  logic [Entries-1:0] oldest;
  logic queued_found;
  logic [MtqIndexWidth-1:0] queued_entry;
  logic walk_load;
  logic walk_bypass;
  logic walk_valid_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] older_d;
  logic enter_new;
  logic walk_requeued_q;

  // Reserve register
  logic [Entries-1:0] spared;
  logic [Entries-1:0] oldest_spared;
  logic spared_found;
  logic [MtqIndexWidth-1:0] spared_entry;
  logic reserve_load;
  logic reserve_valid_q;
  logic requeue;

  // Answer engine
  logic active_q;
  logic [MtqIndexWidth-1:0] active_entry_q;
  logic [Entries-1:0] answering;
  logic [Entries-1:0] answering_grant;
  logic answering_found;
  logic [MtqIndexWidth-1:0] answering_entry;
  logic [Slots-1:0] active_pending;
  logic [SlotIndexWidth-1:0] pending_slot;
  logic pending_slot_found;
  logic answer_load;
  logic answer_step;
  logic answer_valid_q;
  rsp_t answer_d;
  /* verilator lint_off UNUSEDSIGNAL */  // only the answer fields and the dispatcher's needs are read
  walk_rsp_t active_result;
  req_t active_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EpochWidth-1:0] step_epoch;
  wren_requester_t step_requester;
  wren_needs_t step_needs;
  logic step_head;
  logic step_redo;
  logic step_shared;
  logic step_leaf;
  wren_check_t step_check;
  logic step_store;
  logic step_s1_adue;
  logic [Slots-1:0] remaining_slots;
  logic finish;
  logic [Slots-1:0] redo_slots;
  logic [Slots-1:0] redo_store_slots;
  logic [SlotIndexWidth-1:0] promote_slot;
  logic promote;

  // Tagged answers of a held walk
  logic step_tag;
  logic [HoldCountWidth-1:0] tagged_q;
  logic [HoldCountWidth-1:0] tagged_count;
  logic held_valid_q;
  logic [HoldCountWidth-1:0] held_count_q;
  logic [EpochWidth-1:0] held_epoch_q;

  // Lowest set bit of a vector, as an index
  function automatic logic [MtqIndexWidth-1:0] first_index(logic [Entries-1:0] vector);
    logic [MtqIndexWidth-1:0] index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = MtqIndexWidth'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [SlotIndexWidth-1:0] first_slot(logic [Slots-1:0] vector);
    logic [SlotIndexWidth-1:0] index;
    index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = SlotIndexWidth'(i);
      end
    end
    return index;
  endfunction

  // Same page and context, so that one walk serves both
  /* verilator lint_off UNUSEDSIGNAL */  // requester, epoch and needs do not change the walk
  function automatic logic same_walk(req_t a, req_t b);
    return (a.vpn == b.vpn) && (a.stage1 == b.stage1) && (a.stage2 == b.stage2) &&
        (a.enables == b.enables) && (a.needs.virt == b.needs.virt);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find a free entry for a new miss
  always_comb begin
    logic [Entries-1:0] free_entries;
    for (int i = 0; i < Entries; i++) begin
      free_entries[i] = state_q[i] == StateFree;
    end
    alloc_found = free_entries != '0;
    alloc_entry = first_index(free_entries);
  end

  assign outcome_entry = outcome_replay_i ? outcome_i.entry : alloc_entry;
  assign outcome_is_store = outcome_i.req.needs.access == AccStore;

  // Find a walk to merge behind, a store only behind a store walk
  for (genvar i = 0; i < Entries; i++) begin : gen_merge
    logic walk_open;
    logic access_ok;
    logic epoch_ok;
    assign walk_open = ((state_q[i] == StateQueued) || (state_q[i] == StateWalk)) &&
        !(walk_rsp_valid_i && (walk_rsp_i.entry == MtqIndexWidth'(i))) &&
        !(outcome_replay_i && (outcome_i.entry == MtqIndexWidth'(i)));
    assign access_ok = !outcome_is_store || (req_q[i].needs.access == AccStore);
    assign epoch_ok = (state_q[i] == StateQueued) || !epoch_newer(
        outcome_i.req.epoch, dispatch_epoch_q[i]
    );
    assign joinable[i] = walk_open && access_ok && epoch_ok && same_walk(outcome_i.req, req_q[i]);
    assign merge_match[i] = joinable[i] && !closed_q[i];
  end

  assign merge_entry = first_index(merge_match);
  assign free_slot = first_slot(~slot_valid_q);
  assign free_slot_found = slot_valid_q != '1;
  assign merge_found = (merge_match != '0) && free_slot_found;


  // Pick a held request whose epoch the tile has reached
  for (genvar i = 0; i < Entries; i++) begin : gen_release
    assign releasable[i] = (state_q[i] == StateWait) && epoch_valid_i && !epoch_newer(
        req_q[i].epoch, epoch_i
    );
  end

  // Release round-robin, so that a low entry held again and again cannot starve the others
  wren_rr_arb #(
      .NumReq(Entries)
  ) u_release_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(releasable),
      .grant_o  (release_grant),
      .advance_i(replay_load)
  );

  assign release_found = releasable != '0;
  assign release_entry = first_index(release_grant);
  assign replay_load = (!replay_valid_q || replay_ready_i) && release_found;
  assign replay_valid_o = replay_valid_q;

  // Pick a queued miss for dispatch
  for (genvar i = 0; i < Entries; i++) begin : gen_queued
    assign queued[i] = state_q[i] == StateQueued;
    assign answering[i] = state_q[i] == StateAnswer;
  end

  // Dispatch in queue order, a redo behind the entries queued before it. Every queued entry
  // then waits only for the other entries, four walks at a time, however many misses and redos
  // arrive after it.
  for (genvar i = 0; i < Entries; i++) begin : gen_oldest
    logic [Entries-1:0] ahead;
    for (genvar j = 0; j < Entries; j++) begin : gen_ahead
      assign ahead[j] = (i != j) && queued[j] && older_q[j][i];
    end
    assign oldest[i] = queued[i] && (ahead == '0);
  end

  assign queued_found = queued != '0;
  assign queued_entry = first_index(oldest);
  assign walk_load = (!walk_valid_q || walk_ready_i) && queued_found;

  // Send a new miss straight to the dispatch register when nothing is queued ahead of it
  assign walk_bypass = (!walk_valid_q || walk_ready_i) && !queued_found && enter_new && !promote;
  assign walk_valid_o = walk_valid_q;

  // Pick the oldest queued miss that the reserve walker has not given back
  for (genvar i = 0; i < Entries; i++) begin : gen_spared
    logic [Entries-1:0] ahead;
    assign spared[i] = queued[i] && !requeued_q[i];
    for (genvar j = 0; j < Entries; j++) begin : gen_ahead
      assign ahead[j] = (i != j) && spared[j] && older_q[j][i];
    end
    assign oldest_spared[i] = spared[i] && (ahead == '0);
  end

  assign spared_found = spared != '0;
  assign spared_entry = first_index(oldest_spared);

  // Load the reserve register only while the dispatch register holds a requeued miss that
  // waits for another walker. Any other miss in the dispatch register is older than every
  // entry that the reserve register could take, and the reserve walker takes it from there.
  assign reserve_load = (!reserve_valid_q || reserve_ready_i) && spared_found && walk_valid_q &&
      walk_requeued_q && !walk_ready_i;
  assign reserve_valid_o = reserve_valid_q;
  assign walk_requeued_o = walk_requeued_q;
  assign requeue = walk_rsp_valid_i && walk_rsp_i.requeue;

  // Take finished walks round-robin, so that a busy low entry cannot hold back the answers of
  // a high one
  wren_rr_arb #(
      .NumReq(Entries)
  ) u_answer_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(answering),
      .grant_o  (answering_grant),
      .advance_i(!active_q)
  );

  // Answer one requester of the active entry a cycle
  assign answering_found = answering != '0;
  assign answering_entry = first_index(answering_grant);
  assign active_result = result_q[active_entry_q];
  assign active_req = req_q[active_entry_q];

  for (genvar s = 0; s < Slots; s++) begin : gen_pending
    assign active_pending[s] = slot_valid_q[s] && slot_pending_q[s] &&
        (slot_q[s].owner == active_entry_q);
    assign redo_slots[s] = slot_valid_q[s] && (slot_q[s].owner == active_entry_q) &&
        (slot_redo_q[s] || (answer_step && !step_head && step_redo &&
                            (pending_slot == SlotIndexWidth'(s))));
    assign redo_store_slots[s] = redo_slots[s] && (slot_q[s].needs.access == AccStore);
  end

  assign pending_slot = first_slot(active_pending);
  assign pending_slot_found = active_pending != '0;
  assign step_head = head_pending_q[active_entry_q];
  assign answer_load = !answer_valid_q || answer_ready_i;
  assign answer_step = active_q && answer_load && (step_head || pending_slot_found);

  always_comb begin
    if (step_head) begin
      step_requester = active_req.requester;
      step_epoch = active_req.epoch;
      step_needs = active_req.needs;
    end else begin
      step_requester = slot_q[pending_slot].requester;
      step_epoch = slot_q[pending_slot].epoch;
      step_needs = slot_q[pending_slot].needs;
    end
  end

  // A lookup outcome that queues its own walk
  assign enter_new = outcome_valid_i && !outcome_hold_i && !outcome_hit_i && !merge_found;

  // Count merges
  assign merge_event_o = outcome_valid_i && !outcome_hold_i && !outcome_hit_i && merge_found;

  // Check a merged requester on its own access against the walk's leaf
  assign step_check = perm_check(active_result.xlate, step_needs);
  assign step_shared = (step_needs == active_req.needs) ||
      ((active_result.fault != FaultNone) && active_result.fault_shared);
  assign step_leaf = (active_result.fault == FaultNone) || active_result.leaf_valid;
  assign step_store = step_needs.access == AccStore;
  assign step_s1_adue = step_needs.virt ? active_req.enables.vs_adue : active_req.enables.adue;

  // Judge in the order of the privileged specification: the VS-stage leaf with its D bit,
  // then the final G-stage leaf with its D bit. Only a D bit that the walker may set needs a walk.
  always_comb begin
    step_redo = 1'b0;
    answer_d = '0;
    answer_d.requester = step_requester;
    answer_d.issue_epoch = step_epoch;
    answer_d.epoch = active_result.epoch;
    answer_d.fault = active_result.fault;
    answer_d.gpa = active_result.gpa;
    answer_d.implicit_access = active_result.implicit_access;
    answer_d.xlate = active_result.xlate;
    if (!step_head && !step_shared) begin
      answer_d.gpa = '0;
      answer_d.implicit_access = 1'b0;
      if (!step_leaf) begin
        step_redo = 1'b1;
      end else if (!step_check.s1_ok) begin
        answer_d.fault = FaultPage;
      end else if (step_store && !active_result.xlate.s1_bare && !active_result.xlate.s1.d) begin
        answer_d.fault = FaultPage;
        step_redo = step_s1_adue;
      end else if (!step_check.s2_ok) begin
        answer_d.fault = FaultGuest;
        answer_d.gpa   = active_result.gpa;
      end else if (!step_check.dirty_ok) begin
        answer_d.fault = FaultGuest;
        answer_d.gpa = active_result.gpa;
        step_redo = active_req.enables.adue;
      end else begin
        answer_d.fault = FaultNone;
      end
    end
    answer_d.hold = step_tag;
  end

  // Tag every answer of a held walk. Each tagged answer is released by the L1 that takes it,
  // and the sequencer waits for them all.
  assign step_tag = held_q[active_entry_q] && !step_redo;
  assign tagged_count = tagged_q + HoldCountWidth'(answer_step && step_tag);

  // Finish the entry with its last requester, dispatching a redo again
  always_comb begin
    remaining_slots = active_pending;
    if (answer_step && !step_head) begin
      remaining_slots[pending_slot] = 1'b0;
    end
  end

  assign finish = answer_step && (step_head ? !pending_slot_found : (remaining_slots == '0));
  assign promote = finish && (redo_slots != '0);
  assign promote_slot = (redo_store_slots != '0) ? first_slot(
      redo_store_slots
  ) : first_slot(
      redo_slots
  );

  // Next state
  always_comb begin
    state_d = state_q;
    req_d = req_q;
    victim_valid_d = victim_valid_q;
    victim_way_d = victim_way_q;
    dispatch_epoch_d = dispatch_epoch_q;
    result_d = result_q;
    head_pending_d = head_pending_q;
    held_d = held_q;
    closed_d = closed_q;
    requeued_d = requeued_q;
    slot_valid_d = slot_valid_q;
    slot_pending_d = slot_pending_q;
    slot_redo_d = slot_redo_q;
    slot_d = slot_q;
    free_d = free_q;

    // Queue a promoted redo, then a new miss, behind every entry queued so far
    older_d = older_q;
    if (promote) begin
      for (int j = 0; j < Entries; j++) begin
        older_d[j][active_entry_q] = 1'b1;
        older_d[active_entry_q][j] = 1'b0;
      end
    end
    if (enter_new) begin
      for (int j = 0; j < Entries; j++) begin
        older_d[j][outcome_entry] = 1'b1;
        older_d[outcome_entry][j] = 1'b0;
      end
    end

    // Mark the entry whose walk holds the sequencer
    for (int i = 0; i < Entries; i++) begin
      if ((state_q[i] == StateWalk) && hold_valid_i &&
          (req_q[i].requester == hold_requester_i)) begin
        held_d[i] = 1'b1;
      end
    end

    // Count reservations taken and returned
    if (resv_take_i) begin
      free_d = free_d - 1'b1;
    end
    if (resv_return_i) begin
      free_d = free_d + 1'b1;
    end

    // Queue a miss that the reserve walker gave back again at its age, for the other walkers
    if (requeue) begin
      state_d[walk_rsp_i.entry] = StateQueued;
      requeued_d[walk_rsp_i.entry] = 1'b1;
      held_d[walk_rsp_i.entry] = 1'b0;
    end

    // Take the walk result
    if (walk_rsp_valid_i && !requeue) begin
      state_d[walk_rsp_i.entry] = StateAnswer;
      result_d[walk_rsp_i.entry] = walk_rsp_i;
      head_pending_d[walk_rsp_i.entry] = 1'b1;
      for (int s = 0; s < Slots; s++) begin
        if (slot_valid_q[s] && (slot_q[s].owner == walk_rsp_i.entry)) begin
          slot_pending_d[s] = 1'b1;
          slot_redo_d[s] = 1'b0;
        end
      end
    end

    // Step the answer engine
    if (answer_step) begin
      if (step_head) begin
        head_pending_d[active_entry_q] = 1'b0;
      end else begin
        slot_pending_d[pending_slot] = 1'b0;
        slot_redo_d[pending_slot] = step_redo;
        if (!step_redo) begin
          slot_valid_d[pending_slot] = 1'b0;
        end
      end
    end
    if (finish) begin
      held_d[active_entry_q] = 1'b0;
      if (promote) begin
        req_d[active_entry_q].requester = slot_q[promote_slot].requester;
        req_d[active_entry_q].epoch = slot_q[promote_slot].epoch;
        req_d[active_entry_q].needs = slot_q[promote_slot].needs;
        victim_valid_d[active_entry_q] = 1'b0;
        state_d[active_entry_q] = StateQueued;
        closed_d[active_entry_q] = 1'b1;
        requeued_d[active_entry_q] = 1'b0;
        slot_valid_d[promote_slot] = 1'b0;
        for (int s = 0; s < Slots; s++) begin
          if (redo_slots[s]) begin
            slot_redo_d[s] = 1'b0;
          end
        end
      end else begin
        state_d[active_entry_q] = StateFree;
        free_d = free_d + 1'b1;
      end
    end

    // Send a held request back into the slice
    if (replay_load) begin
      state_d[release_entry] = StateReplay;
    end

    // Hand a queued miss to the dispatch register or the reserve register
    if (walk_load) begin
      state_d[queued_entry] = StateWalk;
      dispatch_epoch_d[queued_entry] = epoch_i;
    end
    if (reserve_load) begin
      state_d[spared_entry] = StateWalk;
      dispatch_epoch_d[spared_entry] = epoch_i;
    end

    // Resolve a lookup outcome
    if (outcome_valid_i) begin
      if (outcome_hold_i) begin
        state_d[outcome_entry] = StateWait;
        req_d[outcome_entry]   = outcome_i.req;
      end else if (outcome_hit_i) begin
        // The entry's reservation stays taken until the response leaves the slice
        state_d[outcome_entry] = StateFree;
      end else if (merge_found) begin
        slot_valid_d[free_slot] = 1'b1;
        slot_pending_d[free_slot] = 1'b0;
        slot_redo_d[free_slot] = 1'b0;
        slot_d[free_slot].owner = merge_entry;
        slot_d[free_slot].requester = outcome_i.req.requester;
        slot_d[free_slot].epoch = outcome_i.req.epoch;
        slot_d[free_slot].needs = outcome_i.req.needs;
        free_d = free_d + 1'b1;
        if (outcome_replay_i) begin
          state_d[outcome_entry] = StateFree;
        end
      end else begin
        state_d[outcome_entry] = walk_bypass ? StateWalk : StateQueued;
        closed_d[outcome_entry] = 1'b0;
        requeued_d[outcome_entry] = 1'b0;
        req_d[outcome_entry] = outcome_i.req;
        victim_valid_d[outcome_entry] = outcome_i.victim_valid;
        victim_way_d[outcome_entry] = outcome_i.victim_way;
        if (walk_bypass) begin
          dispatch_epoch_d[outcome_entry] = epoch_i;
        end
      end
    end
  end

  // Update entries and slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        state_q[i] <= StateFree;
      end
      head_pending_q <= '0;
      held_q <= '0;
      closed_q <= '0;
      requeued_q <= '0;
      older_q <= '0;
      victim_valid_q <= '0;
      slot_valid_q <= '0;
      slot_pending_q <= '0;
      slot_redo_q <= '0;
      free_q <= AllFree;
      resv_avail_q <= 1'b0;
    end else begin
      state_q <= state_d;
      head_pending_q <= head_pending_d;
      held_q <= held_d;
      closed_q <= closed_d;
      requeued_q <= requeued_d;
      older_q <= older_d;
      victim_valid_q <= victim_valid_d;
      slot_valid_q <= slot_valid_d;
      slot_pending_q <= slot_pending_d;
      slot_redo_q <= slot_redo_d;
      free_q <= free_d;
      resv_avail_q <= free_d != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
    victim_way_q <= victim_way_d;
    dispatch_epoch_q <= dispatch_epoch_d;
    result_q <= result_d;
    slot_q <= slot_d;
  end

  assign resv_avail_o = resv_avail_q;

  // Choose the entry to answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      active_entry_q <= '0;
    end else if (!active_q) begin
      active_q <= answering_found;
      active_entry_q <= answering_entry;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  // Count the tagged answers of the active entry and report them as it finishes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tagged_q <= '0;
      held_valid_q <= 1'b0;
      held_count_q <= '0;
      held_epoch_q <= '0;
    end else begin
      tagged_q <= finish ? '0 : tagged_count;
      held_valid_q <= finish && held_q[active_entry_q];
      if (finish) begin
        held_count_q <= tagged_count;
        held_epoch_q <= active_result.epoch;
      end
    end
  end

  assign held_valid_o = held_valid_q;
  assign held_count_o = held_count_q;
  assign held_epoch_o = held_epoch_q;

  // Hold the answer, replay and dispatch registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      replay_valid_q <= 1'b0;
      walk_valid_q <= 1'b0;
      walk_requeued_q <= 1'b0;
      reserve_valid_q <= 1'b0;
    end else begin
      if (walk_load) begin
        walk_requeued_q <= requeued_q[queued_entry];
      end else if (walk_bypass) begin
        walk_requeued_q <= 1'b0;
      end
      if (reserve_ready_i || !reserve_valid_q) begin
        reserve_valid_q <= reserve_load;
      end
      if (answer_load) begin
        answer_valid_q <= answer_step && !step_redo;
      end
      if (replay_ready_i || !replay_valid_q) begin
        replay_valid_q <= release_found;
      end
      if (walk_ready_i || !walk_valid_q) begin
        walk_valid_q <= queued_found || walk_bypass;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_load) begin
      answer_o <= answer_d;
    end
    if (replay_load) begin
      replay_entry_o <= release_entry;
      replay_req_o   <= req_q[release_entry];
    end
    if (walk_load) begin
      walk_o.entry <= queued_entry;
      walk_o.req <= req_q[queued_entry];
      walk_o.victim_valid <= victim_valid_q[queued_entry];
      walk_o.victim_way <= victim_way_q[queued_entry];
    end else if (walk_bypass) begin
      walk_o.entry <= outcome_entry;
      walk_o.req <= outcome_i.req;
      walk_o.victim_valid <= outcome_i.victim_valid;
      walk_o.victim_way <= outcome_i.victim_way;
    end
    if (reserve_load) begin
      reserve_o.entry <= spared_entry;
      reserve_o.req <= req_q[spared_entry];
      reserve_o.victim_valid <= victim_valid_q[spared_entry];
      reserve_o.victim_way <= victim_way_q[spared_entry];
    end
  end

  assign answer_valid_o = answer_valid_q;

  // Assertions
  // verilog_format: off
  initial begin
    assert (Entries <= (1 << MtqIndexWidth))
    else $error("wren_mtq: mtq_entries exceeds the entry index width");
    assert (Slots + 1 < (1 << HoldCountWidth))
    else $error("wren_mtq: the answers of one entry exceed the hold count width");
  end

  NewMissFindsEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(outcome_valid_i && !outcome_replay_i) || alloc_found);

  HitOnlyForReplay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(outcome_valid_i && outcome_hit_i) || outcome_replay_i);

  ReplayOutcomeOwnsEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(outcome_valid_i && outcome_replay_i) || (state_q[outcome_i.entry] == StateReplay));

  WalkResultForWalkingEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walk_rsp_valid_i || (state_q[walk_rsp_i.entry] == StateWalk));

  NoTakeWithoutReservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resv_take_i || (free_q != '0));

  FreeCountBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q <= AllFree);

  WalkHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(walk_valid_o && !walk_ready_i) || (walk_valid_o && (walk_o == $past(walk_o))));

  AnswerHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(answer_valid_o && !answer_ready_i) ||
    (answer_valid_o && (answer_o == $past(answer_o))));

  SharedOnlyForFault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(walk_rsp_valid_i && walk_rsp_i.fault_shared) || (walk_rsp_i.fault != FaultNone));

  ReplayHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(replay_valid_o && !replay_ready_i) ||
    (replay_valid_o && (replay_req_o == $past(replay_req_o))));

  BypassOnlyIntoEmptyQueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !walk_bypass || (!queued_found && !walk_load));

  OneOldestQueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (queued == '0) || $onehot(oldest));

  OneOldestSpared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spared == '0) || $onehot(oldest_spared));

  OneRegisterLoads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(reserve_load && (walk_load || walk_bypass)));

  ReserveNeverRequeued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !reserve_load || !requeued_q[spared_entry]);

  ReserveHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(reserve_valid_o && !reserve_ready_i) ||
    (reserve_valid_o && (reserve_o == $past(reserve_o))));

  RequeueNeverHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !requeue || !held_q[walk_rsp_i.entry]);

  NoNewMergeIntoClosedEntry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(outcome_valid_i && !outcome_hold_i && !outcome_hit_i && merge_found)
    || !closed_q[merge_entry]);

  for (genvar i = 0; i < Entries; i++) begin : gen_held_check
    HeldOnlyWhileWalking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q[i] |-> (state_q[i] == StateWalk) || (state_q[i] == StateAnswer));
  end
  // verilog_format: on

endmodule
