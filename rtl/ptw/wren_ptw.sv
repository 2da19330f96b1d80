// Page-table walkers

module wren_ptw
  import wren_pkg::*;
  import wren_ptw_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type walk_req_t = wren_walk_req_t,
    parameter type walk_rsp_t = wren_walk_rsp_t,
    parameter type fill_t = wren_l2_fill_t,
    parameter type glookup_req_t = wren_glookup_req_t,
    parameter type glookup_rsp_t = wren_glookup_rsp_t,
    parameter type pwc_req_t = wren_pwc_req_t,
    parameter type pwc_rsp_t = wren_pwc_rsp_t,
    parameter type pwc_fill_t = wren_pwc_fill_t,
    parameter type mem_req_t = wren_mem_req_t,
    parameter type mem_rsp_t = wren_mem_rsp_t,
    parameter type inv_op_t = wren_inv_op_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch and result
    input  logic      walk_valid_i,
    output logic      walk_ready_o,
    input  walk_req_t walk_i,
    input  logic      walk_requeued_i,
    input  logic      reserve_valid_i,
    output logic      reserve_ready_o,
    input  walk_req_t reserve_i,
    output logic      walk_rsp_valid_o,
    output walk_rsp_t walk_rsp_o,

    // L2 fills
    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o,

    // G-stage lookups
    output logic         glookup_valid_o,
    input  logic         glookup_ready_i,
    output glookup_req_t glookup_o,
    input  logic         glookup_rsp_valid_i,
    input  glookup_rsp_t glookup_rsp_i,

    // Walk cache
    output logic      pwc_req_valid_o,
    input  logic      pwc_req_ready_i,
    output pwc_req_t  pwc_req_o,
    input  logic      pwc_rsp_valid_i,
    input  pwc_rsp_t  pwc_rsp_i,
    output logic      pwc_fill_valid_o,
    input  logic      pwc_fill_ready_i,
    output pwc_fill_t pwc_fill_o,

    // Memory port
    output logic     mem_req_valid_o,
    input  logic     mem_req_ready_i,
    output mem_req_t mem_req_o,
    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,

    // Cleaning
    input  logic                     mark_valid_i,
    input  inv_op_t                  mark_i,
    input  logic    [EpochWidth-1:0] mark_epoch_i,
    output logic                     mark_done_o,
    output logic                     walk_hold_o,

    // Held walk to tag, and whether the mark just done restarts it
    output wren_requester_t hold_requester_o,
    output logic            hold_marked_o,

    input logic       [EpochWidth-1:0] epoch_i,
    input wren_ctrl_t                  ctrl_i,

    // Counter events
    output logic                      walk_event_o,
    output logic [WalkerIndexWidth:0] busy_count_o,
    output logic                      ad_update_event_o,
    output logic                      excl_fail_event_o
);

  localparam int unsigned Walkers = Cfg.walkers;
  localparam int unsigned FillDepth = Cfg.walkers;
  localparam int unsigned PwcFillDepth = Cfg.walkers;
  localparam int unsigned WalkerSlots = 1 << WalkerIndexWidth;
  localparam int unsigned ReserveWalker = Cfg.walkers - 1;
  localparam logic [Walkers-1:0] ReserveMask = Walkers'(1) << ReserveWalker;

  // Walker-side signals, one bit or struct per walker
  logic [Walkers-1:0] start;
  logic [Walkers-1:0] busy;
  logic [Walkers-1:0] releasing;
  logic [Walkers-1:0] free;
  logic [Walkers-1:0] free_other;
  logic reserve_free;
  logic reserve_take;
  logic walk_take;
  walk_req_t reserve_start_req;
  logic [WalkerSlots-1:0] busy_slots;
  logic [Walkers-1:0] hold;
  logic [Walkers-1:0] mark_restart;
  logic [Walkers-1:0] pwc_request;
  logic [Walkers-1:0] pwc_grant;
  logic [Walkers-1:0] pwc_fill_offer;
  logic [Walkers-1:0] glookup_request;
  logic [Walkers-1:0] glookup_grant;
  logic [Walkers-1:0] check_request;
  logic [Walkers-1:0] check_grant;
  logic [Walkers-1:0] mem_request;
  logic [Walkers-1:0] mem_grant;
  logic [Walkers-1:0] finish_offer;
  logic [Walkers-1:0] finish_fill;
  logic [Walkers-1:0] finish_answer;
  logic [Walkers-1:0] finish_request;
  logic [Walkers-1:0] finish_grant;
  pwc_req_t pwc_req[Walkers];
  pwc_fill_t pwc_fill[Walkers];
  glookup_req_t glookup_req[Walkers];
  wren_check_req_t check_req[Walkers];
  mem_req_t mem_req[Walkers];
  walk_rsp_t finish_rsp[Walkers];
  fill_t finish_fill_data[Walkers];

  // Port locks hold a grant steady while its transfer waits
  logic pwc_lock_q;
  logic [Walkers-1:0] pwc_locked_q;
  logic [Walkers-1:0] pwc_eligible;
  logic glookup_lock_q;
  logic [Walkers-1:0] glookup_locked_q;
  logic [Walkers-1:0] glookup_eligible;
  logic mem_lock_q;
  logic [Walkers-1:0] mem_locked_q;
  logic [Walkers-1:0] mem_eligible;

  // Shared check datapath
  logic check_valid;
  wren_check_req_t check_in;
  logic check_rsp_valid;
  wren_check_rsp_t check_rsp;

  // Fill queues
  logic fill_push;
  fill_t fill_push_data;
  logic fill_push_marked;
  logic fill_space;
  fill_t fill_slots[FillDepth];
  logic [FillDepth-1:0] fill_mark;
  logic pwc_fill_push;
  pwc_fill_t pwc_fill_push_data;
  logic pwc_fill_push_marked;
  logic pwc_fill_space;
  pwc_fill_t pwc_fill_slots[PwcFillDepth];
  logic [PwcFillDepth-1:0] pwc_fill_mark;

  // Results and cleaning
  logic walk_rsp_valid_q;
  logic walk_rsp_push;
  walk_rsp_t walk_rsp_q;
  walk_rsp_t walk_rsp_d;
  logic mark_done_q;
  logic window_q;
  inv_op_t window_op_q;
  logic [EpochWidth-1:0] epoch_seen_q;
  wren_requester_t walker_requester_q[Walkers];

  // Named held walker, passed round-robin when its walk ends
  logic named_valid_q;
  logic [WalkerIndexWidth-1:0] named_q;
  logic named_end;
  logic [Walkers-1:0] candidates;
  logic next_valid;
  logic [WalkerIndexWidth-1:0] next_named;
  logic named_marked;
  logic hold_marked_q;
  wren_requester_t tag_requester_q;

  // Busy walkers by memory-port index, for the response check
  assign busy_slots = WalkerSlots'(busy);

  // Find free walkers
  // A walker whose answer is taken this cycle counts as free, so that the next walk starts
  // without an idle cycle in between.
  assign releasing = finish_grant & finish_answer;
  assign free = ~busy | releasing;
  assign free_other = free & ~ReserveMask;
  assign reserve_free = (free & ReserveMask) != '0;

  // Start one walk a cycle. The reserve walker takes its own port first, then a walk that was
  // never requeued from the walk port when every other walker is busy. The walk port goes to
  // the lowest free walker otherwise.
  assign reserve_take = reserve_valid_i && reserve_free;
  assign reserve_ready_o = reserve_free;
  assign walk_ready_o = ((free_other != '0) || (!reserve_valid_i && !walk_requeued_i && reserve_free))
      && !reserve_take;
  assign walk_take = walk_valid_i && walk_ready_o;

  always_comb begin
    start = '0;
    if (reserve_take) begin
      start = ReserveMask;
    end else if (walk_take) begin
      start = (free_other != '0) ? (free_other & (~free_other + 1'b1)) : ReserveMask;
    end
  end

  assign reserve_start_req = reserve_valid_i ? reserve_i : walk_i;

  // Count walks, busy walkers and exclusive write outcomes
  assign walk_event_o = walk_take || reserve_take;
  assign busy_count_o = (WalkerIndexWidth + 1)'($countones(busy));
  assign ad_update_event_o = mem_rsp_valid_i && mem_rsp_i.write && (mem_rsp_i.resp == RespExOkay);
  assign excl_fail_event_o = mem_rsp_valid_i && mem_rsp_i.write && (mem_rsp_i.resp == RespOkay);

  // Build the walkers
  for (genvar w = 0; w < Walkers; w++) begin : g_walker
    wren_ptw_walker #(
        .Cfg          (Cfg),
        .Index        (w),
        .Reserve      (w == ReserveWalker),
        .walk_req_t   (walk_req_t),
        .walk_rsp_t   (walk_rsp_t),
        .fill_t       (fill_t),
        .glookup_req_t(glookup_req_t),
        .glookup_rsp_t(glookup_rsp_t),
        .pwc_req_t    (pwc_req_t),
        .pwc_rsp_t    (pwc_rsp_t),
        .pwc_fill_t   (pwc_fill_t),
        .mem_req_t    (mem_req_t),
        .mem_rsp_t    (mem_rsp_t)
    ) u_walker (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .start_i(start[w]),
        .start_req_i((w == ReserveWalker) ? reserve_start_req : walk_i),
        .busy_o(busy[w]),
        .pwc_req_valid_o(pwc_request[w]),
        .pwc_req_o(pwc_req[w]),
        .pwc_grant_i(pwc_grant[w] && pwc_req_ready_i),
        .pwc_rsp_valid_i(pwc_rsp_valid_i && (pwc_rsp_i.walker == WalkerIndexWidth'(w))),
        .pwc_rsp_i(pwc_rsp_i),
        .pwc_fill_valid_o(pwc_fill_offer[w]),
        .pwc_fill_o(pwc_fill[w]),
        .glookup_valid_o(glookup_request[w]),
        .glookup_o(glookup_req[w]),
        .glookup_grant_i(glookup_grant[w] && glookup_ready_i),
        .glookup_rsp_valid_i(glookup_rsp_valid_i && (glookup_rsp_i.walker == WalkerIndexWidth'(w))),
        .glookup_rsp_i(glookup_rsp_i),
        .check_valid_o(check_request[w]),
        .check_o(check_req[w]),
        .check_grant_i(check_grant[w]),
        .check_rsp_valid_i(check_rsp_valid && (check_rsp.walker == WalkerIndexWidth'(w))),
        .check_rsp_i(check_rsp),
        .mem_req_valid_o(mem_request[w]),
        .mem_req_o(mem_req[w]),
        .mem_grant_i(mem_grant[w] && mem_req_ready_i),
        .mem_rsp_valid_i(mem_rsp_valid_i),
        .mem_rsp_i(mem_rsp_i),
        .finish_valid_o(finish_offer[w]),
        .finish_fill_o(finish_fill[w]),
        .finish_answer_o(finish_answer[w]),
        .finish_rsp_o(finish_rsp[w]),
        .finish_fill_data_o(finish_fill_data[w]),
        .finish_grant_i(finish_grant[w]),
        .mark_valid_i(mark_valid_i),
        .mark_i(mark_i),
        .mark_epoch_i(mark_epoch_i),
        .window_i(window_q),
        .window_op_i(window_op_q),
        .hold_o(hold[w]),
        .mark_restart_o(mark_restart[w]),
        .epoch_i(epoch_i),
        .ctrl_i(ctrl_i)
    );
  end

  // Arbitrate the walk cache port
  assign pwc_eligible = pwc_lock_q ? pwc_locked_q : pwc_request;

  wren_rr_arb #(
      .NumReq(Walkers)
  ) u_pwc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pwc_eligible),
      .grant_o  (pwc_grant),
      .advance_i(pwc_req_valid_o && pwc_req_ready_i)
  );

  assign pwc_req_valid_o = pwc_grant != '0;
  always_comb begin
    pwc_req_o = '0;
    for (int w = 0; w < Walkers; w++) begin
      if (pwc_grant[w]) begin
        pwc_req_o = pwc_req[w];
      end
    end
  end

  // Arbitrate the G-stage lookup port
  assign glookup_eligible = glookup_lock_q ? glookup_locked_q : glookup_request;

  wren_rr_arb #(
      .NumReq(Walkers)
  ) u_glookup_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(glookup_eligible),
      .grant_o  (glookup_grant),
      .advance_i(glookup_valid_o && glookup_ready_i)
  );

  assign glookup_valid_o = glookup_grant != '0;
  always_comb begin
    glookup_o = '0;
    for (int w = 0; w < Walkers; w++) begin
      if (glookup_grant[w]) begin
        glookup_o = glookup_req[w];
      end
    end
  end

  // Arbitrate the memory port
  assign mem_eligible = mem_lock_q ? mem_locked_q : mem_request;

  wren_rr_arb #(
      .NumReq(Walkers)
  ) u_mem_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(mem_eligible),
      .grant_o  (mem_grant),
      .advance_i(mem_req_valid_o && mem_req_ready_i)
  );

  assign mem_req_valid_o = mem_grant != '0;
  always_comb begin
    mem_req_o = '0;
    for (int w = 0; w < Walkers; w++) begin
      if (mem_grant[w]) begin
        mem_req_o = mem_req[w];
      end
    end
  end

  // Lock waiting grants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwc_lock_q <= 1'b0;
      pwc_locked_q <= '0;
      glookup_lock_q <= 1'b0;
      glookup_locked_q <= '0;
      mem_lock_q <= 1'b0;
      mem_locked_q <= '0;
    end else begin
      pwc_lock_q <= pwc_req_valid_o && !pwc_req_ready_i;
      pwc_locked_q <= pwc_grant;
      glookup_lock_q <= glookup_valid_o && !glookup_ready_i;
      glookup_locked_q <= glookup_grant;
      mem_lock_q <= mem_req_valid_o && !mem_req_ready_i;
      mem_locked_q <= mem_grant;
    end
  end

  // Arbitrate the PTE check
  wren_rr_arb #(
      .NumReq(Walkers)
  ) u_check_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(check_request),
      .grant_o  (check_grant),
      .advance_i(check_valid)
  );

  assign check_valid = check_grant != '0;
  always_comb begin
    check_in = '0;
    for (int w = 0; w < Walkers; w++) begin
      if (check_grant[w]) begin
        check_in = check_req[w];
      end
    end
  end

  wren_ptw_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(check_valid),
      .req_i      (check_in),
      .rsp_valid_o(check_rsp_valid),
      .rsp_o      (check_rsp)
  );

  // Queue walk cache fills, dropping one when the queue is full
  assign pwc_fill_push = (pwc_fill_offer != '0) && pwc_fill_space;
  always_comb begin
    pwc_fill_push_data = '0;
    for (int w = 0; w < Walkers; w++) begin
      if (pwc_fill_offer[w]) begin
        pwc_fill_push_data = pwc_fill[w];
      end
    end
  end

  assign pwc_fill_push_marked = mark_valid_i && mark_hits(
      mark_i,
      pwc_fill_push_data.guest,
      pwc_fill_push_data.stage == PwcStageG,
      pwc_fill_push_data.asid,
      pwc_fill_push_data.vmid
  );

  always_comb begin
    for (int s = 0; s < PwcFillDepth; s++) begin
      pwc_fill_mark[s] = mark_valid_i && mark_hits(
        mark_i,
        pwc_fill_slots[s].guest,
        pwc_fill_slots[s].stage == PwcStageG,
        pwc_fill_slots[s].asid,
        pwc_fill_slots[s].vmid
      );
    end
  end

  wren_ptw_fill_queue #(
      .data_t(pwc_fill_t),
      .Depth (PwcFillDepth)
  ) u_pwc_fill_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (pwc_fill_push),
      .push_ready_o (pwc_fill_space),
      .push_data_i  (pwc_fill_push_data),
      .push_marked_i(pwc_fill_push_marked),
      .pop_valid_o  (pwc_fill_valid_o),
      .pop_ready_i  (pwc_fill_ready_i),
      .pop_data_o   (pwc_fill_o),
      .slot_data_o  (pwc_fill_slots),
      .mark_i       (pwc_fill_mark)
  );

  // Answer one walk or queue one L2 fill a cycle
  always_comb begin
    for (int w = 0; w < Walkers; w++) begin
      finish_request[w] = finish_offer[w] && (!finish_fill[w] || fill_space);
    end
  end

  wren_rr_arb #(
      .NumReq(Walkers)
  ) u_finish_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(finish_request),
      .grant_o  (finish_grant),
      .advance_i(1'b1)
  );

  always_comb begin
    walk_rsp_d = '0;
    walk_rsp_push = 1'b0;
    fill_push_data = '0;
    fill_push = 1'b0;
    for (int w = 0; w < Walkers; w++) begin
      if (finish_grant[w]) begin
        walk_rsp_d = finish_rsp[w];
        walk_rsp_push = finish_answer[w];
        fill_push_data = finish_fill_data[w];
        fill_push = finish_fill[w];
      end
    end
  end

  assign fill_push_marked = mark_valid_i && mark_hits(
      mark_i,
      fill_push_data.word.guest,
      fill_push_data.word.kind == EntryGStage,
      fill_push_data.word.asid,
      fill_push_data.word.vmid
  );

  always_comb begin
    for (int s = 0; s < FillDepth; s++) begin
      fill_mark[s] = mark_valid_i && mark_hits(
        mark_i,
        fill_slots[s].word.guest,
        fill_slots[s].word.kind == EntryGStage,
        fill_slots[s].word.asid,
        fill_slots[s].word.vmid
      );
    end
  end

  wren_ptw_fill_queue #(
      .data_t(fill_t),
      .Depth (FillDepth)
  ) u_fill_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (fill_push),
      .push_ready_o (fill_space),
      .push_data_i  (fill_push_data),
      .push_marked_i(fill_push_marked),
      .pop_valid_o  (fill_valid_o),
      .pop_ready_i  (fill_ready_i),
      .pop_data_o   (fill_o),
      .slot_data_o  (fill_slots),
      .mark_i       (fill_mark)
  );

  // Register the walk result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_rsp_valid_q <= 1'b0;
    end else begin
      walk_rsp_valid_q <= walk_rsp_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_rsp_push) begin
      walk_rsp_q <= walk_rsp_d;
    end
  end

  assign walk_rsp_valid_o = walk_rsp_valid_q;
  assign walk_rsp_o = walk_rsp_q;

  // Keep the cleaning window and its operands until the epoch moves
  // A second mark before the epoch moves widens the window to every context.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_done_q <= 1'b0;
      window_q <= 1'b0;
      window_op_q <= '0;
      epoch_seen_q <= '0;
    end else begin
      mark_done_q  <= mark_valid_i;
      epoch_seen_q <= epoch_i;
      if (mark_valid_i) begin
        window_q <= 1'b1;
        window_op_q <= mark_i;
        window_op_q.full <= mark_i.full || (window_q && (epoch_i == epoch_seen_q));
      end else if (epoch_i != epoch_seen_q) begin
        window_q <= 1'b0;
      end
    end
  end

  assign mark_done_o = mark_done_q;
  assign walk_hold_o = hold != '0;

  // Keep each walk's first requester, so that the answer of a held walk can be tagged
  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Walkers; w++) begin
      if (start[w]) begin
        walker_requester_q[w] <= reserve_take ? reserve_i.req.requester : walk_i.req.requester;
      end
    end
  end

  // Move the name when the named walk ends or is no longer held. A walker that takes a new
  // walk in its answer cycle keeps its hold at a restart limit of 0, so the end of the walk
  // moves the name too.
  assign named_end  = !named_valid_q || !hold[named_q] || releasing[named_q] || start[named_q];
  assign candidates = hold & ~releasing & ~start;

  // Pick the first candidate after the named walker, itself last
  always_comb begin
    int index;
    next_valid = 1'b0;
    next_named = named_q;
    for (int step = Walkers; step >= 1; step--) begin
      index = int'(named_q) + step;
      if (index >= int'(Walkers)) begin
        index = index - int'(Walkers);
      end
      if (candidates[index]) begin
        next_valid = 1'b1;
        next_named = WalkerIndexWidth'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      named_valid_q <= 1'b0;
      named_q <= '0;
    end else if (named_end) begin
      named_valid_q <= next_valid;
      named_q <= next_valid ? next_named : named_q;
    end
  end

  // Sample the named walk's requester when a mark will restart it, so that only the walk that
  // the asking broadcast restarted is tagged
  assign named_marked = mark_valid_i && named_valid_q && hold[named_q] && mark_restart[named_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_marked_q <= 1'b0;
    end else begin
      hold_marked_q <= named_marked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (named_marked) begin
      tag_requester_q <= walker_requester_q[named_q];
    end
  end

  assign hold_marked_o = hold_marked_q;
  assign hold_requester_o = tag_requester_q;

  // Assertions
  initial begin
    assert (Cfg.walkers >= 2 && Cfg.walkers <= (1 << WalkerIndexWidth))
    else $error("wren_ptw: walkers out of range, the reserve walker needs another beside it");
  end

  StartOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(start) <= 1);

  StartOnlyWhenFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start & ~free) == '0);

  StartOnlyOnTransfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (start != '0) == (walk_take || reserve_take));

  ReserveNeverHolds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold & ReserveMask) == '0);

  RequeuedNotOnReserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(walk_take && walk_requeued_i) || ((start & ReserveMask) == '0));

  ReserveHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      reserve_valid_i && !reserve_ready_o
  ) || (reserve_valid_i && (reserve_i == $past(
      reserve_i
  ))));

  WalkHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      walk_valid_i && !walk_ready_o
  ) || (walk_valid_i && (walk_i == $past(
      walk_i
  ))));

  MemHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      mem_req_valid_o && !mem_req_ready_i
  ) || (mem_req_valid_o && (mem_req_o == $past(
      mem_req_o
  ))));

  PwcHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      pwc_req_valid_o && !pwc_req_ready_i
  ) || (pwc_req_valid_o && (pwc_req_o == $past(
      pwc_req_o
  ))));

  GlookupHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      glookup_valid_o && !glookup_ready_i
  ) || (glookup_valid_o && (glookup_o == $past(
      glookup_o
  ))));

  PwcFillOfferOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(pwc_fill_offer) <= 1);

  FillPushHasSpace :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_push || fill_space);

  NamedIsHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) named_valid_q |-> ($past(
      hold
  ) & (Walkers'(1) << named_q)) != '0);

  NamedChangesAtWalkEnd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    named_valid_q && !named_end |=> named_valid_q && $stable(
      named_q
  ));

  MarkedOnlyWithDone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_marked_o |-> mark_done_o);

  MarkDoneFollowsMark :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(mark_valid_i) || mark_done_o);

  MemResponseToBusyWalker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mem_rsp_valid_i || busy_slots[mem_rsp_i.walker]);

endmodule
