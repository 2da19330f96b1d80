// L2 TLB slice

module wren_l2s
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type req_t = wren_l2_req_t,
    parameter type rsp_t = wren_l2_rsp_t,
    parameter type fill_t = wren_l2_fill_t,
    parameter type glookup_req_t = wren_glookup_req_t,
    parameter type glookup_rsp_t = wren_glookup_rsp_t,
    parameter type clean_t = wren_l2_clean_t,
    parameter type walk_req_t = wren_walk_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Local misses
    input  logic local_req_valid_i,
    output logic local_req_ready_o,
    input  req_t local_req_i,

    // Ring requests, always accepted
    input logic ring_req_valid_i,
    input req_t ring_req_i,

    // Responses
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o,

    // Fills
    input  logic  fill_valid_i,
    output logic  fill_ready_o,
    input  fill_t fill_i,

    // G-stage lookups
    input  logic         glookup_valid_i,
    output logic         glookup_ready_o,
    input  glookup_req_t glookup_i,
    output logic         glookup_rsp_valid_o,
    output glookup_rsp_t glookup_rsp_o,

    // Cleaning
    input  logic   clean_valid_i,
    output logic   clean_ready_o,
    input  clean_t clean_i,
    output logic   clean_done_o,

    // Tile-wide
    input logic       [EpochWidth-1:0] epoch_i,
    input logic                        epoch_valid_i,
    input logic       [ TileWidth-1:0] tile_id_i,
    input wren_ctrl_t                  ctrl_i,

    // SECDED injection and events
    input  logic            inject_single_i,
    input  logic            inject_double_i,
    output logic      [1:0] inject_done_o,
    output wren_err_t       err_single_o,
    output wren_err_t       err_double_o,
    output wren_err_t       err_admit_ring_o,
    output wren_err_t       err_admit_local_o,

    // Reservations
    output logic resv_take_o,
    output logic resv_return_o,
    input  logic resv_avail_i,

    // Lookup outcomes to the MTQ
    output logic      outcome_valid_o,
    output walk_req_t outcome_o,
    output logic      outcome_replay_o,
    output logic      outcome_hold_o,
    output logic      outcome_hit_o,

    // Replays from the MTQ
    input  logic                     replay_valid_i,
    output logic                     replay_ready_o,
    input  logic [MtqIndexWidth-1:0] replay_entry_i,
    input  req_t                     replay_req_i,

    // Answers from the MTQ
    input  logic answer_valid_i,
    output logic answer_ready_o,
    input  rsp_t answer_i,

    // Counter events
    output logic hit_event_o,
    output logic miss_event_o
);

  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned Sets = Cfg.l2_sets;
  localparam int unsigned SetBits = $clog2(Cfg.l2_sets);
  localparam int unsigned TileBits = $clog2(Cfg.num_tiles);
  localparam int unsigned CodeWidth = L2WordWidth + secded_checks(L2WordWidth);
  localparam int unsigned RetryDepth = 4;
  localparam int unsigned YieldWidth = 4;
  localparam logic [YieldWidth-1:0] YieldLast = '1;
  localparam int unsigned InjectBitLow = 0;
  localparam int unsigned InjectBitHigh = 1;

  typedef enum logic [2:0] {
    OpLookup  = 3'd0,
    OpGLookup = 3'd1,
    OpFill    = 3'd2,
    OpProbe   = 3'd3,
    OpScan    = 3'd4,
    OpFlash   = 3'd5
  } op_e;

  // Operation as it moves down the pipeline
  typedef struct packed {
    op_e kind;
    logic read;
    logic hold;
    logic replay;
    logic retried;
    logic last;
    logic [MtqIndexWidth-1:0] entry;
    logic [SetBits-1:0] set;
    logic [L2WayWidth-1:0] way;
    logic [EpochWidth-1:0] epoch;
    logic [WalkerIndexWidth-1:0] walker;
    req_t req;
    wren_inv_op_t clean;
  } op_t;

  // Set of a lookup, by the 4 KiB page and the VMID of a guest request
  function automatic logic [SetBits-1:0] lookup_set(logic [VpnWidth-1:0] vpn, logic virt,
                                                    logic [VmidWidth-1:0] vmid);
    return SetBits'(set_hash(vpn, virt ? vmid : '0, TileBits, SetBits));
  endfunction

  // Input queues
  logic local_take;
  logic ring_take;
  req_t lookup_head;

  // Arbitration
  logic wb_slot;
  logic retry_valid;
  logic retry_take;
  op_t retry_head;
  logic retry_push_ready;
  logic clean_issue;
  logic clean_take;
  logic clean_yield;
  logic [YieldWidth-1:0] yield_count_q;
  logic fill_take;
  logic glookup_take;
  logic replay_take;
  logic lookup_free;
  op_t grant_op;
  logic grant_valid;
  logic [SetBits-1:0] fill_set;
  logic [L2WayWidth-1:0] fill_victim;
  logic [L2WayWidth-1:0] fill_way;
  logic fill_write;
  wren_l2_word_t fill_word;
  logic [CodeWidth-1:0] fill_code;
  logic [CodeWidth-1:0] fill_code_injected;
  logic fill_large;
  logic inject_single_now;
  logic inject_double_now;

  // Cleaning engine
  wren_clean_e clean_mode;
  wren_inv_op_t clean_operands;
  logic [SetBits-1:0] clean_set;
  logic clean_last;
  op_t clean_op;
  logic clean_retire;

  // Pipeline stages
  logic s3_valid_q;
  op_t s3_q;
  logic s4_valid_q;
  op_t s4_q;
  logic [Ways-1:0] s4_flag_valid_q;
  logic [Ways-1:0] s4_flag_global_q;
  logic s5_valid_q;
  op_t s5_q;
  logic [Ways-1:0] s5_flag_valid_q;
  logic [Ways-1:0] flag_valid;
  logic [Ways-1:0] flag_large;
  logic [Ways-1:0] flag_guest;
  logic [Ways-1:0] flag_global;

  // Way results
  logic [Ways-1:0] ram_enable;
  logic [Ways-1:0] ram_write;
  logic [Ways-1:0][SetBits-1:0] ram_addr;
  logic [Ways-1:0][CodeWidth-1:0] ram_wdata;
  logic [Ways-1:0] way_match;
  logic [Ways-1:0] way_clean_match;
  logic [Ways-1:0] way_single;
  logic [Ways-1:0] way_double;
  wren_check_t [Ways-1:0] way_check;
  wren_l2_word_t [Ways-1:0] way_word;
  logic [Ways-1:0][CodeWidth-1:0] way_wb_code;
  logic [VpnWidth-1:0] key_vpn;
  logic [AsidWidth-1:0] key_asid;
  logic [VmidWidth-1:0] key_vmid;
  logic key_guest;
  wren_entry_e key_kind;
  logic key_s1_bare;
  logic key_s2_bare;

  // Select stage
  logic s5_reads;
  logic [Ways-1:0] single_ways;
  logic [Ways-1:0] double_ways;
  logic [Ways-1:0] bad_ways;
  logic [Ways-1:0] usable_ways;
  logic [Ways-1:0] hit_ways;
  logic [Ways-1:0] wb_hazard;
  logic [Ways-1:0] wb_ways;
  logic retry_now;
  logic hit;
  logic [L2WayWidth-1:0] hit_way;
  wren_check_t hit_check;
  logic [Ways-1:0] clear_ways;
  logic clear_large;
  logic flash;
  logic touch;
  logic rsp_push;
  rsp_t rsp_build;
  logic outcome_valid_d;
  logic outcome_hit_d;
  logic hit_event_q;
  logic outcome_miss_victim;

  /* verilator lint_off UNUSEDSIGNAL */  // the slice needs few of the controls
  wren_ctrl_t unused_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ctrl = ctrl_i;

  /* verilator lint_off UNUSEDSIGNAL */  // queue occupancy is not needed, the handshakes suffice
  logic [$clog2(RetryDepth+1)-1:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue local misses and take ring requests
  wren_l2s_input #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_input (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .local_req_valid_i (local_req_valid_i),
      .local_req_ready_o (local_req_ready_o),
      .local_req_i       (local_req_i),
      .ring_req_valid_i  (ring_req_valid_i),
      .ring_req_i        (ring_req_i),
      .answer_valid_i    (rsp_valid_o && rsp_ready_i),
      .answer_requester_i(rsp_o.requester),
      .epoch_valid_i     (epoch_valid_i),
      .err_admit_ring_o  (err_admit_ring_o),
      .err_admit_local_o (err_admit_local_o),
      .free_i            (lookup_free),
      .local_take_o      (local_take),
      .ring_take_o       (ring_take),
      .head_o            (lookup_head)
  );

  // Run probes, scans and flash clears
  wren_l2s_clean #(
      .Cfg    (Cfg),
      .clean_t(clean_t)
  ) u_clean (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clean_valid_i(clean_valid_i),
      .clean_ready_o(clean_ready_o),
      .clean_i      (clean_i),
      .clean_done_o (clean_done_o),
      .issue_o      (clean_issue),
      .take_i       (clean_take),
      .mode_o       (clean_mode),
      .op_o         (clean_operands),
      .set_o        (clean_set),
      .last_o       (clean_last),
      .retire_i     (clean_retire)
  );

  // Build the next cleaning operation
  always_comb begin
    clean_op = '0;
    unique case (clean_mode)
      CleanScan: clean_op.kind = OpScan;
      CleanFlash: clean_op.kind = OpFlash;
      default: clean_op.kind = OpProbe;
    endcase
    clean_op.read  = clean_mode != CleanFlash;
    clean_op.clean = clean_operands;
    clean_op.epoch = epoch_i;
    clean_op.set   = clean_set;
    clean_op.last  = clean_last;
  end

  // Replay operations that met a single-bit error
  wren_fifo #(
      .data_t(op_t),
      .Depth (RetryDepth)
  ) u_retry_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retry_now),
      .push_ready_o(retry_push_ready),
      .push_data_i (s5_q),
      .pop_valid_o (retry_valid),
      .pop_ready_i (retry_take),
      .pop_data_o  (retry_head),
      .count_o     (retry_count)
  );

  // Give a waiting G-stage lookup every 16th slot of a scan, so that a walk of a context that
  // the fence does not name waits at most 16 cycles behind a whole-slice scan. The lookup may
  // meet entries that the scan has not yet cleared, but a walk of the fenced context is marked
  // before the scan starts and never uses what it reads, and one that starts later bypasses
  // the slice's G-stage entries.
  assign clean_yield = clean_issue && (clean_mode == CleanScan) && glookup_valid_i &&
      (yield_count_q == YieldLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_count_q <= '0;
    end else if (glookup_take || !glookup_valid_i) begin
      yield_count_q <= '0;
    end else if (clean_take && (clean_mode == CleanScan)) begin
      yield_count_q <= yield_count_q + 1'b1;
    end
  end

  // Arbitrate in priority order
  assign wb_slot = retry_now;
  assign retry_take = !wb_slot && retry_valid;
  assign clean_take = !wb_slot && !retry_valid && clean_issue && !clean_yield;
  assign fill_ready_o = !wb_slot && !retry_valid && !clean_issue;
  assign fill_take = fill_ready_o && fill_valid_i;
  assign glookup_ready_o = !wb_slot && !retry_valid && ((!clean_issue && !fill_valid_i) ||
                                                         clean_yield);
  assign glookup_take = glookup_ready_o && glookup_valid_i;
  assign replay_ready_o = glookup_ready_o && !glookup_valid_i;
  assign replay_take = replay_ready_o && replay_valid_i;
  assign lookup_free = replay_ready_o && !replay_valid_i && resv_avail_i;
  assign resv_take_o = local_take || ring_take;
  assign grant_valid = retry_take || clean_take || fill_take || glookup_take || replay_take ||
      local_take || ring_take;

  // Build the granted operation
  always_comb begin
    grant_op = '0;
    if (retry_take) begin
      grant_op = retry_head;
      grant_op.retried = 1'b1;
    end else if (clean_take) begin
      grant_op = clean_op;
    end else if (fill_take) begin
      grant_op.kind = OpFill;
      grant_op.set  = fill_set;
      grant_op.way  = fill_way;
    end else if (glookup_take) begin
      grant_op.kind = OpGLookup;
      grant_op.walker = glookup_i.walker;
      grant_op.req.vpn = glookup_i.gppn;
      grant_op.req.needs.virt = 1'b1;
      grant_op.req.stage2.vmid = glookup_i.vmid;
      grant_op.set = SetBits'(set_hash(glookup_i.gppn, glookup_i.vmid, TileBits, SetBits));
    end else if (replay_take) begin
      grant_op.kind = OpLookup;
      grant_op.replay = 1'b1;
      grant_op.entry = replay_entry_i;
      grant_op.req = replay_req_i;
    end else begin
      grant_op.kind = OpLookup;
      grant_op.req  = lookup_head;
    end

    // Stamp the epoch and hold requests newer than the tile
    grant_op.epoch = epoch_i;
    if (grant_op.kind == OpLookup) begin
      grant_op.set =
          lookup_set(grant_op.req.vpn, grant_op.req.needs.virt, grant_op.req.stage2.vmid);
      grant_op.hold = !epoch_valid_i || epoch_newer(grant_op.req.epoch, epoch_i);
    end
    grant_op.read = (grant_op.kind != OpFill) && (grant_op.kind != OpFlash) && !grant_op.hold;
  end

  // Place a fill at the set of the page that missed
  assign fill_word = fill_i.word;
  assign fill_set = SetBits'(set_hash(
      fill_word.vpn, fill_word.guest ? fill_word.vmid : '0, TileBits, SetBits
  ));
  assign fill_way = fill_i.victim_valid ? fill_i.victim_way : fill_victim;
  assign fill_write = fill_take && ctrl_i.l2_enable;
  assign fill_large = (fill_word.xlate.size != Size4K) || (fill_word.xlate.vs_size != Size4K);

  wren_secded_enc #(
      .DataWidth(L2WordWidth)
  ) u_fill_enc (
      .data_i(fill_word),
      .code_o(fill_code)
  );

  // Flip stored bits for an armed injection, the double one first. The arm clears a cycle after
  // the done, so the cycle after an injection is blocked.
  assign inject_double_now = fill_write && inject_double_i && !inject_done_o[1];
  assign inject_single_now = fill_write && inject_single_i && !inject_double_i && !inject_done_o[0];

  always_comb begin
    fill_code_injected = fill_code;
    if (inject_double_now) begin
      fill_code_injected[InjectBitLow]  = !fill_code[InjectBitLow];
      fill_code_injected[InjectBitHigh] = !fill_code[InjectBitHigh];
    end else if (inject_single_now) begin
      fill_code_injected[InjectBitLow] = !fill_code[InjectBitLow];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_o <= '0;
    end else begin
      inject_done_o <= {inject_double_now, inject_single_now};
    end
  end

  // Drive the array ports
  for (genvar way = 0; way < Ways; way++) begin : gen_port
    always_comb begin
      ram_enable[way] = 1'b0;
      ram_write[way]  = 1'b0;
      ram_addr[way]   = grant_op.set;
      ram_wdata[way]  = fill_code_injected;
      if (wb_slot) begin
        ram_enable[way] = wb_ways[way];
        ram_write[way]  = wb_ways[way];
        ram_addr[way]   = s5_q.set;
        ram_wdata[way]  = way_wb_code[way];
      end else if (fill_take) begin
        ram_enable[way] = fill_write && (fill_way == L2WayWidth'(way));
        ram_write[way]  = ram_enable[way];
      end else begin
        ram_enable[way] = grant_valid && grant_op.read;
      end
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= grant_valid;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q <= grant_op;
    s4_q <= s3_q;
    s4_flag_valid_q <= flag_valid;
    s4_flag_global_q <= flag_global;
    s5_q <= s4_q;
    s5_flag_valid_q <= s4_flag_valid_q;
  end

  // Keep the entry flags and the PLRU
  wren_l2s_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_set_i         (s3_q.set),
      .read_valid_o       (flag_valid),
      .read_large_o       (flag_large),
      .read_guest_o       (flag_guest),
      .read_global_o      (flag_global),
      .fill_set_i         (fill_set),
      .fill_victim_o      (fill_victim),
      .fill_write_i       (fill_write),
      .fill_way_i         (fill_way),
      .fill_large_i       (fill_large),
      .fill_guest_i       (fill_word.guest),
      .fill_global_i      (fill_word.xlate.global_map),
      .touch_i            (touch),
      .touch_set_i        (s5_q.set),
      .touch_way_i        (hit_way),
      .clear_set_i        (s5_q.set),
      .clear_ways_i       (clear_ways),
      .clear_large_i      (clear_large),
      .clear_large_guest_i(s5_q.clean.kind != FenceSfenceVma),
      .flash_i            (flash)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // large and guest flags serve only the flop clears
  logic [Ways-1:0] unused_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_flags = flag_large ^ flag_guest;

  // Form the compare operands
  assign key_vpn = s4_q.req.vpn;
  assign key_asid = s4_q.req.stage1.asid;
  assign key_vmid = s4_q.req.needs.virt ? s4_q.req.stage2.vmid : '0;
  assign key_guest = s4_q.req.needs.virt;
  assign key_kind = (s4_q.kind == OpGLookup) ? EntryGStage : EntryCombined;

  // Compare the stage modes as the L1 does. A G-stage entry is stored as a bare VS stage under
  // a G stage that translates.
  assign key_s1_bare = (s4_q.kind == OpGLookup) || (s4_q.req.stage1.mode == ModeBare);
  assign key_s2_bare = (s4_q.kind != OpGLookup) && (s4_q.req.stage2.mode == ModeBare);

  // Read, check and compare each way
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    wren_l2s_way #(
        .Cfg(Cfg)
    ) u_way (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ram_enable_i (ram_enable[way]),
        .ram_write_i  (ram_write[way]),
        .ram_addr_i   (ram_addr[way]),
        .ram_wdata_i  (ram_wdata[way]),
        .capture_i    (s3_valid_q && s3_q.read),
        .key_vpn_i    (key_vpn),
        .key_asid_i   (key_asid),
        .key_vmid_i   (key_vmid),
        .key_guest_i  (key_guest),
        .key_kind_i   (key_kind),
        .key_s1_bare_i(key_s1_bare),
        .key_s2_bare_i(key_s2_bare),
        .global_i     (s4_flag_global_q[way]),
        .needs_i      (s4_q.req.needs),
        .clean_i      (s4_q.clean),
        .match_o      (way_match[way]),
        .clean_match_o(way_clean_match[way]),
        .single_o     (way_single[way]),
        .double_o     (way_double[way]),
        .check_o      (way_check[way]),
        .word_o       (way_word[way]),
        .wb_code_o    (way_wb_code[way])
    );
  end

  // Classify errors on valid ways
  assign s5_reads = s5_valid_q && s5_q.read;
  assign single_ways = s5_reads ? (way_single & s5_flag_valid_q) : '0;
  assign double_ways = s5_reads ? (way_double & s5_flag_valid_q) : '0;
  assign retry_now = (single_ways != '0) && !s5_q.retried;

  // Drop a way that failed again after its write-back, as if uncorrectable
  assign bad_ways = double_ways | (s5_q.retried ? single_ways : '0);
  assign usable_ways = s5_flag_valid_q & ~bad_ways;
  assign hit_ways = usable_ways & way_match & {Ways{ctrl_i.l2_enable}};
  assign hit = hit_ways != '0;

  always_comb begin
    hit_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (hit_ways[way]) begin
        hit_way = L2WayWidth'(way);
      end
    end
  end

  assign hit_check = way_check[hit_way];

  // Skip the write-back of a way that a younger fill has rewritten
  for (genvar way = 0; way < Ways; way++) begin : gen_hazard
    assign wb_hazard[way] =
        (s4_valid_q && (s4_q.kind == OpFill) && (s4_q.set == s5_q.set) &&
         (s4_q.way == L2WayWidth'(way))) ||
        (s3_valid_q && (s3_q.kind == OpFill) && (s3_q.set == s5_q.set) &&
         (s3_q.way == L2WayWidth'(way)));
  end

  assign wb_ways = single_ways & ~wb_hazard;

  // Resolve the operation in the select stage
  always_comb begin
    clear_ways = '0;
    clear_large = 1'b0;
    flash = 1'b0;
    touch = 1'b0;
    rsp_push = 1'b0;
    outcome_valid_d = 1'b0;
    outcome_hit_d = 1'b0;
    outcome_miss_victim = 1'b0;
    clean_retire = 1'b0;
    rsp_build = '0;
    rsp_build.requester = s5_q.req.requester;
    rsp_build.issue_epoch = s5_q.req.epoch;
    rsp_build.epoch = s5_q.epoch;
    rsp_build.fault = FaultNone;
    rsp_build.xlate = way_word[hit_way].xlate;

    if (s5_valid_q && !retry_now) begin
      clear_ways = bad_ways;
      unique case (s5_q.kind)
        OpLookup: begin
          if (s5_q.hold) begin
            outcome_valid_d = 1'b1;
          end else if (hit && !hit_check.s1_ok) begin
            rsp_build.fault = FaultPage;
            rsp_push = 1'b1;
            outcome_valid_d = s5_q.replay;
            outcome_hit_d = 1'b1;
          end else if (hit && hit_check.s2_ok && hit_check.dirty_ok) begin
            touch = 1'b1;
            rsp_push = 1'b1;
            outcome_valid_d = s5_q.replay;
            outcome_hit_d = 1'b1;
          end else begin
            outcome_valid_d = 1'b1;
            outcome_miss_victim = hit;
          end
        end
        OpProbe: begin
          clear_ways   = bad_ways | (usable_ways & way_clean_match);
          clear_large  = 1'b1;
          clean_retire = 1'b1;
        end
        OpScan: begin
          clear_ways   = bad_ways | (usable_ways & way_clean_match);
          clean_retire = 1'b1;
        end
        OpFlash: begin
          flash = 1'b1;
          clean_retire = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // Register the outcome for the MTQ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_valid_o <= 1'b0;
      hit_event_q <= 1'b0;
    end else begin
      outcome_valid_o <= outcome_valid_d;
      hit_event_q <= outcome_hit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    outcome_o.entry <= s5_q.entry;
    outcome_o.req <= s5_q.req;
    outcome_o.victim_valid <= outcome_miss_victim;
    outcome_o.victim_way <= hit_way;
    outcome_replay_o <= s5_q.replay;
    outcome_hold_o <= s5_q.hold;
    outcome_hit_o <= outcome_hit_d;
  end

  // Count lookup outcomes
  // A hit goes to the MTQ only when it answers a replayed request, so hits are
  // counted from their own register.
  assign hit_event_o  = hit_event_q;
  assign miss_event_o = outcome_valid_o && !outcome_hit_o && !outcome_hold_o;

  // Answer G-stage lookups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glookup_rsp_valid_o <= 1'b0;
    end else begin
      glookup_rsp_valid_o <= s5_valid_q && !retry_now && (s5_q.kind == OpGLookup);
    end
  end

  always_ff @(posedge clk_i) begin
    glookup_rsp_o.walker <= s5_q.walker;
    glookup_rsp_o.hit <= hit;
    glookup_rsp_o.xlate <= way_word[hit_way].xlate;
  end

  // Report SECDED events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_single_o <= '0;
      err_double_o <= '0;
    end else begin
      err_single_o.valid <= single_ways != '0;
      err_single_o.severity <= SevCorrected;
      err_single_o.info <= ErrInfoWidth'({s5_q.set, single_ways});
      err_double_o.valid <= double_ways != '0;
      err_double_o.severity <= SevRecovered;
      err_double_o.info <= ErrInfoWidth'({s5_q.set, double_ways});
    end
  end

  // Queue array responses and merge them with MTQ answers
  wren_l2s_rsp #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .hit_push_i    (rsp_push),
      .hit_rsp_i     (rsp_build),
      .answer_valid_i(answer_valid_i),
      .answer_ready_o(answer_ready_o),
      .answer_i      (answer_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp_o),
      .hit_return_o  (resv_return_o)
  );

  // Assertions
  // verilog_format: off
  initial begin
    assert (Sets <= (1 << L2SetWidth))
    else $error("wren_l2s: l2_sets exceeds the set index width");
    assert (Cfg.mtq_entries <= (1 << MtqIndexWidth))
    else $error("wren_l2s: mtq_entries exceeds the entry index width");
  end

  OneOperationPerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones({retry_take, clean_take, fill_take, glookup_take, replay_take, local_take,
                ring_take}) <= 1);

  RetryQueueNeverFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !retry_now || retry_push_ready);

  NoArbitrationInWriteBack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_slot || !grant_valid);

  LookupHasReservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(local_take || ring_take) || resv_avail_i);

  FillHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(fill_valid_i && !fill_ready_o) || (fill_valid_i && (fill_i == $past(fill_i))));

  ScanYieldsToLookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clean_yield && !wb_slot && !retry_valid |-> glookup_take);
  // verilog_format: on

endmodule
