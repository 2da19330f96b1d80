// Shootdown engine unit testbench

module wren_sdn_tb
  import wren_pkg::*;
#(
    parameter int unsigned NumTiles = 4
);

  localparam int unsigned HopCycles = 2;
  localparam int unsigned Timeout = 32 * NumTiles;
  localparam int unsigned Retries = 2;
  localparam int unsigned HoldLimit = 32 * Timeout;
  localparam int unsigned FabricTimeout = (1 << FabricTimeoutWidth) - 1;
  localparam int unsigned EventCountWidth = 2;

  function automatic wren_cfg_t tb_cfg();
    wren_cfg_t cfg;
    cfg = WrenCfgDefault;
    cfg.num_tiles = NumTiles;
    cfg.sdn_hold_limit = HoldLimit;
    return cfg;
  endfunction

  localparam wren_cfg_t Cfg = tb_cfg();

  // Clock, resets and strap
  logic clk;
  logic [NumTiles-1:0] rst_n;
  wren_ctrl_t ctrl;

  // Shootdown timeout of each tile's register, the shared value unless a case sets its own
  int unsigned tile_timeout[NumTiles];
  wren_ctrl_t tile_ctrl[NumTiles];
  always_comb begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      tile_ctrl[tile] = ctrl;
      if (tile_timeout[tile] != 0) tile_ctrl[tile].sdn_timeout = TimeoutWidth'(tile_timeout[tile]);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Per-tile signals
  logic fence_valid[NumTiles];
  logic fence_ready[NumTiles];
  wren_fence_req_t fence_req[NumTiles];
  logic fence_rsp_valid[NumTiles];
  logic fence_rsp_ready[NumTiles];
  wren_fence_rsp_t fence_rsp[NumTiles];
  logic cmd_valid[NumTiles];
  logic cmd_ready[NumTiles];
  wren_fence_req_t cmd_req[NumTiles];
  logic cmd_rsp_valid[NumTiles];
  logic cmd_rsp_ready[NumTiles];
  wren_fence_rsp_t cmd_rsp[NumTiles];
  logic cluster_out_valid[NumTiles];
  logic cluster_out_ready[NumTiles];
  wren_fence_req_t cluster_out[NumTiles];
  wren_cluster_tag_t cluster_out_tag[NumTiles];
  logic cluster_out_ack[NumTiles];
  wren_cluster_tag_t cluster_out_ack_tag[NumTiles];
  logic cluster_out_ack_failed[NumTiles];
  logic cluster_in_valid[NumTiles];
  logic cluster_in_ready[NumTiles];
  wren_fence_req_t cluster_in[NumTiles];
  logic cluster_in_ack[NumTiles];
  logic cluster_in_ack_failed[NumTiles];
  logic inv_tx_valid[NumTiles];
  logic inv_tx_ready[NumTiles];
  wren_inv_msg_t inv_tx[NumTiles];
  logic inv_rx_valid[NumTiles];
  wren_inv_msg_t inv_rx[NumTiles];
  logic [EpochWidth-1:0] epoch[NumTiles];
  logic epoch_valid[NumTiles];
  logic accept[NumTiles];
  logic l1i_clean_valid[NumTiles];
  logic l1d_clean_valid[NumTiles];
  logic l1_clean_start[NumTiles];
  wren_l1_clean_t l1_clean[NumTiles];
  logic l2_clean_valid[NumTiles];
  logic l2_clean_ready[NumTiles];
  wren_l2_clean_t l2_clean[NumTiles];
  logic l2_clean_done[NumTiles];
  logic pwc_inv_valid[NumTiles];
  wren_inv_op_t pwc_inv[NumTiles];
  logic pwc_inv_done[NumTiles];
  logic mark_valid[NumTiles];
  wren_inv_op_t mark[NumTiles];
  logic [EpochWidth-1:0] mark_epoch[NumTiles];
  logic mark_done[NumTiles];
  logic walk_hold[NumTiles];
  logic hold_marked[NumTiles];
  logic [1:0] release_valid[NumTiles];
  logic [1:0][EpochWidth-1:0] release_epoch[NumTiles];
  logic held_valid[NumTiles];
  logic [HoldCountWidth-1:0] held_count[NumTiles];
  logic [EpochWidth-1:0] held_epoch[NumTiles];
  wren_err_t err_retry[NumTiles];
  wren_err_t err_fatal[NumTiles];
  wren_err_t err_unexpected[NumTiles];
  logic [EventCountWidth-1:0] shootdown_event[NumTiles];
  logic retransmit_event[NumTiles];

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_tile
    wren_sdn #(
        .Cfg(Cfg)
    ) u_sdn (
        .clk_i                   (clk),
        .rst_ni                  (rst_n[tile]),
        .tile_id_i               (TileWidth'(tile)),
        .fence_valid_i           (fence_valid[tile]),
        .fence_ready_o           (fence_ready[tile]),
        .fence_i                 (fence_req[tile]),
        .fence_rsp_valid_o       (fence_rsp_valid[tile]),
        .fence_rsp_ready_i       (fence_rsp_ready[tile]),
        .fence_rsp_o             (fence_rsp[tile]),
        .resync_i                (1'b0),
        .cmd_valid_i             (cmd_valid[tile]),
        .cmd_ready_o             (cmd_ready[tile]),
        .cmd_i                   (cmd_req[tile]),
        .cmd_rsp_valid_o         (cmd_rsp_valid[tile]),
        .cmd_rsp_ready_i         (cmd_rsp_ready[tile]),
        .cmd_rsp_o               (cmd_rsp[tile]),
        .cluster_out_valid_o     (cluster_out_valid[tile]),
        .cluster_out_ready_i     (cluster_out_ready[tile]),
        .cluster_out_o           (cluster_out[tile]),
        .cluster_out_tag_o       (cluster_out_tag[tile]),
        .cluster_out_ack_i       (cluster_out_ack[tile]),
        .cluster_out_ack_tag_i   (cluster_out_ack_tag[tile]),
        .cluster_out_ack_failed_i(cluster_out_ack_failed[tile]),
        .cluster_in_valid_i      (cluster_in_valid[tile]),
        .cluster_in_ready_o      (cluster_in_ready[tile]),
        .cluster_in_i            (cluster_in[tile]),
        .cluster_in_ack_o        (cluster_in_ack[tile]),
        .cluster_in_ack_failed_o (cluster_in_ack_failed[tile]),
        .inv_tx_valid_o          (inv_tx_valid[tile]),
        .inv_tx_ready_i          (inv_tx_ready[tile]),
        .inv_tx_o                (inv_tx[tile]),
        .inv_rx_valid_i          (inv_rx_valid[tile]),
        .inv_rx_i                (inv_rx[tile]),
        .epoch_o                 (epoch[tile]),
        .epoch_valid_o           (epoch_valid[tile]),
        .accept_o                (accept[tile]),
        .l1i_clean_valid_o       (l1i_clean_valid[tile]),
        .l1d_clean_valid_o       (l1d_clean_valid[tile]),
        .l1_clean_start_o        (l1_clean_start[tile]),
        .l1_clean_o              (l1_clean[tile]),
        .l2_clean_valid_o        (l2_clean_valid[tile]),
        .l2_clean_ready_i        (l2_clean_ready[tile]),
        .l2_clean_o              (l2_clean[tile]),
        .l2_clean_done_i         (l2_clean_done[tile]),
        .pwc_inv_valid_o         (pwc_inv_valid[tile]),
        .pwc_inv_o               (pwc_inv[tile]),
        .pwc_inv_done_i          (pwc_inv_done[tile]),
        .mark_valid_o            (mark_valid[tile]),
        .mark_o                  (mark[tile]),
        .mark_epoch_o            (mark_epoch[tile]),
        .mark_done_i             (mark_done[tile]),
        .walk_hold_i             (walk_hold[tile]),
        .hold_marked_i           (hold_marked[tile] && mark_done[tile]),
        .walk_held_o             (),
        .irelease_valid_i        (release_valid[tile][0]),
        .irelease_epoch_i        (release_epoch[tile][0]),
        .irelease_count_i        (ReleaseCountWidth'(1)),
        .drelease_valid_i        (release_valid[tile][1]),
        .drelease_epoch_i        (release_epoch[tile][1]),
        .drelease_count_i        (ReleaseCountWidth'(1)),
        .held_valid_i            (held_valid[tile]),
        .held_count_i            (held_count[tile]),
        .held_epoch_i            (held_epoch[tile]),
        .ctrl_i                  (tile_ctrl[tile]),
        .err_retry_o             (err_retry[tile]),
        .err_fatal_o             (err_fatal[tile]),
        .err_unexpected_o        (err_unexpected[tile]),
        .shootdown_event_o       (shootdown_event[tile]),
        .retransmit_event_o      (retransmit_event[tile])
    );
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ring model: per-destination delivery in order, with delays, stalls and loss

  typedef struct {
    wren_inv_msg_t   msg;
    longint unsigned due;
  } flight_t;

  typedef struct {
    wren_inv_msg_e msg;
    int src;
    int dst;
    int count;
  } drop_rule_t;

  flight_t flights[NumTiles][$];

  // Copies of a query waiting behind a tile in reset, and query copies on their way back to
  // tile 0 round the ring
  flight_t stalled[NumTiles][$];
  flight_t query_back[$];
  int unsigned query_copies;
  longint unsigned last_due[NumTiles];
  drop_rule_t drop_rules[$];
  int unsigned loss_percent;
  int unsigned stall_percent;
  int unsigned delay_max;
  bit tile_stuck[NumTiles];
  bit fabric_silent[NumTiles];
  bit fabric_fails[NumTiles];

  // Fabric controls of the cases: acks kept through a reset of the tile, the ready level (0 low,
  // 1 random) and one ack to send with a chosen tag
  typedef enum int {
    AckLast,
    AckPrevious,
    AckOther,
    AckOffered
  } ack_pick_e;
  bit fabric_keep[NumTiles];
  bit fabric_ready_random[NumTiles];
  bit inject_pending[NumTiles];
  ack_pick_e inject_pick[NumTiles];
  bit inject_failed[NumTiles];
  bit ready_next[NumTiles];
  wren_cluster_tag_t fabric_last_tag[NumTiles];
  wren_cluster_tag_t fabric_previous_tag[NumTiles];
  bit tx_blocked[NumTiles];
  int unsigned dropped_flits;

  // Cycle of the last loss by a drop rule, and the first flit of the same kind on the same path
  // after it
  longint unsigned lost_at;
  longint unsigned repeat_delay;
  bit repeat_seen;
  wren_inv_msg_t lost_msg;
  int lost_dst;

  function automatic bit take_drop(wren_inv_msg_t msg, int dst);
    foreach (drop_rules[index]) begin
      if ((drop_rules[index].msg == msg.msg) && (drop_rules[index].src == int'(msg.src)) &&
          ((drop_rules[index].dst < 0) || (drop_rules[index].dst == dst)) &&
          (drop_rules[index].count > 0)) begin
        drop_rules[index].count--;
        lost_at = cycle;
        lost_msg = msg;
        lost_dst = dst;
        repeat_seen = 1'b0;
        return 1'b1;
      end
    end
    if ((lost_at != 0) && !repeat_seen && (msg.msg == lost_msg.msg) && (msg.src == lost_msg.src) &&
        (dst == lost_dst)) begin
      repeat_seen  = 1'b1;
      repeat_delay = cycle - lost_at;
      $display("case: lost %s from tile %0d to tile %0d at cycle %0d, sent again %0d cycles later",
               msg.msg.name(), msg.src, dst, lost_at, repeat_delay);
    end
    return ($urandom_range(99) < loss_percent);
  endfunction

  // Broadcasts that start for a request whose slot no longer waits for it
  int unsigned late_starts;
  logic [1:0] slot_busy[NumTiles];
  logic [1:0][ReqNumWidth-1:0] slot_reqnum[NumTiles];
  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_slot_view
    assign slot_busy[tile][0] = gen_tile[tile].u_sdn.u_slots.state_q[0] != 2'd0;
    assign slot_busy[tile][1] = gen_tile[tile].u_sdn.u_slots.state_q[1] != 2'd0;
    assign slot_reqnum[tile]  = gen_tile[tile].u_sdn.u_slots.reqnum_q;
  end
  always @(posedge clk) begin
    if (rst_n[0] && gen_tile[0].u_sdn.u_seq.start && !gen_tile[0].u_sdn.u_seq.grant_entry.sync)
    begin
      automatic int origin = int'(gen_tile[0].u_sdn.u_seq.grant_index) / 2;
      automatic int slot = int'(gen_tile[0].u_sdn.u_seq.grant_index) % 2;
      if (!(rst_n[origin] && slot_busy[origin][slot] &&
            (slot_reqnum[origin][slot] == gen_tile[0].u_sdn.u_seq.grant_entry.reqnum))) begin
        late_starts++;
        $display(
            "case: cycle %0d, broadcast of request %0d from tile %0d slot %0d after its answer",
            cycle, gen_tile[0].u_sdn.u_seq.grant_entry.reqnum, origin, slot);
      end
    end
  end

  task automatic send_flit(wren_inv_msg_t msg, int dst, output bit lost);
    int hops;
    longint unsigned due;
    lost = 1'b0;

    // Keep a query for a tile in reset, as the ring stalls ahead of that tile
    if (msg.bcast && (msg.msg == InvQuery) && !rst_n[dst]) begin
      stalled[dst].push_back('{msg: msg, due: cycle});
      return;
    end
    if (take_drop(msg, dst) || !rst_n[dst]) begin
      dropped_flits++;
      lost = 1'b1;
      return;
    end
    hops = (dst - int'(msg.src) + NumTiles) % NumTiles;
    due  = cycle + longint'(hops * HopCycles) + longint'($urandom_range(delay_max));
    if (due <= last_due[dst]) begin
      due = last_due[dst] + 1;
    end
    last_due[dst] = due;
    flights[dst].push_back('{msg: msg, due: due});
  endtask

  // Print every flit, cleaning step and completion when asked
  bit trace;
  logic [EpochWidth-1:0] trace_epoch[NumTiles];
  initial trace = $test$plusargs("trace");

  function automatic string flit_text(wren_inv_msg_t msg);
    return $sformatf(
        "%s src %0d dst %0d bcast %0d slot %0d num %0d sync %0d hold %0d st %0d e %0d",
        msg.msg.name(),
        msg.src,
        msg.dst,
        msg.bcast,
        msg.slot,
        msg.reqnum,
        msg.sync,
        msg.hold,
        msg.status,
        msg.epoch
    );
  endfunction

  always @(posedge clk) begin
    if (trace) begin
      for (int tile = 0; tile < NumTiles; tile++) begin
        if (inv_tx_valid[tile] && inv_tx_ready[tile]) begin
          $display("%0d tx %0d: %s", cycle, tile, flit_text(inv_tx[tile]));
        end
        if (inv_rx_valid[tile]) $display("%0d rx %0d: %s", cycle, tile, flit_text(inv_rx[tile]));
        if (l2_clean_valid[tile] && l2_clean_ready[tile]) begin
          $display("%0d clean %0d: slice %s full %0d epoch now %0d", cycle, tile,
                   l2_clean[tile].cmd.name(), l2_clean[tile].op.full, epoch[tile]);
        end
        if (epoch[tile] != trace_epoch[tile]) begin
          $display("%0d epoch %0d: %0d", cycle, tile, epoch[tile]);
        end
        trace_epoch[tile] <= epoch[tile];
      end
    end
  end

  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      // Take flits from each tile's output
      if (inv_tx_valid[tile] && inv_tx_ready[tile]) begin
        if (inv_tx[tile].bcast) begin
          automatic bit any_lost = 1'b0;
          for (int dst = 0; dst < NumTiles; dst++) begin
            if (dst != tile) begin
              automatic bit lost;
              send_flit(inv_tx[tile], dst, lost);
              any_lost |= lost;
            end
          end

          if (inv_tx[tile].msg == InvQuery) query_copies++;

          // Return a query to its source after every tile, unless a copy was lost on the way
          if ((inv_tx[tile].msg == InvQuery) && !any_lost) begin
            query_back.push_back('{msg: inv_tx[tile], due: cycle + longint'(NumTiles * HopCycles)
                                 });
          end
        end else begin
          automatic bit lost;
          send_flit(inv_tx[tile], int'(inv_tx[tile].dst), lost);
        end
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      // Release stalled queries once their tile is out of reset
      if (rst_n[tile]) begin
        while (stalled[tile].size() != 0) begin
          automatic bit lost;
          automatic flight_t held = stalled[tile].pop_front();
          send_flit(held.msg, tile, lost);
        end
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      inv_tx_ready[tile] <= rst_n[tile] && !tx_blocked[tile] && ($urandom_range(
          99
      ) >= stall_percent);
      inv_rx_valid[tile] <= 1'b0;
      if (!rst_n[tile]) begin
        flights[tile].delete();
        if (tile == 0) query_back.delete();
      end else if ((flights[tile].size() != 0) && (flights[tile][0].due <= cycle)) begin
        inv_rx_valid[tile] <= 1'b1;
        inv_rx[tile] <= flights[tile][0].msg;
        void'(flights[tile].pop_front());
      end else if ((tile == 0) && (query_back.size() != 0) && (query_back[0].due <= cycle) &&
                   (rst_n == '1)) begin
        inv_rx_valid[tile] <= 1'b1;
        inv_rx[tile] <= query_back[0].msg;
        void'(query_back.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile environment: slice, walk caches, walkers, fabric

  int l2_delay[NumTiles][$];
  int pwc_delay[NumTiles][$];
  int mark_delay[NumTiles][$];
  int unsigned mark_delay_max;

  typedef struct {
    longint unsigned time_stamp;
    wren_inv_op_t op;
    logic [EpochWidth-1:0] epoch;
  } clean_log_t;

  typedef struct {
    longint unsigned time_stamp;
    wren_clean_e cmd;
    wren_inv_op_t op;
  } slice_log_t;

  clean_log_t l1_log[NumTiles][$];
  clean_log_t l2_log[NumTiles][$];
  clean_log_t pwc_log[NumTiles][$];
  slice_log_t slice_log[NumTiles][$];
  int fatal_seen[NumTiles];
  longint unsigned last_fatal_cycle;
  logic [NumTiles-1:0] fatal_missing;
  logic [NumTiles-1:0] fatal_missing_at[NumTiles];
  int retry_seen;
  int seq_retry_seen;
  int hold_timeouts_seen;
  int unexpected_seen;
  int fabric_delay[NumTiles][$];
  wren_cluster_tag_t fabric_tag[NumTiles][$];
  int strays_seen[NumTiles];
  int fabric_fatals_seen[NumTiles];
  logic [ErrInfoWidth-1:0] fabric_fatal_info[NumTiles];

  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      bit raise_ready;
      raise_ready = 1'b0;
      l2_clean_done[tile] <= 1'b0;
      pwc_inv_done[tile] <= 1'b0;
      mark_done[tile] <= 1'b0;
      cluster_out_ack[tile] <= 1'b0;
      cluster_out_ack_failed[tile] <= 1'b0;
      if (!rst_n[tile]) begin
        l2_delay[tile].delete();
        pwc_delay[tile].delete();
        mark_delay[tile].delete();
        if (!fabric_keep[tile]) begin
          fabric_delay[tile].delete();
          fabric_tag[tile].delete();
        end
        l2_clean_ready[tile] <= 1'b0;
      end else begin
        l2_clean_ready[tile] <= !tile_stuck[tile] && ($urandom_range(3) != 0);

        // Slice command handshake and done
        if (l2_clean_valid[tile] && l2_clean_ready[tile]) begin
          l2_log[tile].push_back('{time_stamp: cycle, op: l2_clean[tile].op, epoch: '0});
          slice_log[tile].push_back('{time_stamp: cycle, cmd: l2_clean[tile].cmd,
                                    op: l2_clean[tile].op});
          l2_delay[tile].push_back(1 + $urandom_range(4));
        end
        foreach (l2_delay[tile][index]) l2_delay[tile][index]--;
        if ((l2_delay[tile].size() != 0) && (l2_delay[tile][0] <= 0)) begin
          void'(l2_delay[tile].pop_front());
          l2_clean_done[tile] <= 1'b1;
        end

        // Walk cache invalidation
        if (pwc_inv_valid[tile]) begin
          pwc_log[tile].push_back('{time_stamp: cycle, op: pwc_inv[tile], epoch: '0});
          pwc_delay[tile].push_back(1 + $urandom_range(2));
        end
        foreach (pwc_delay[tile][index]) pwc_delay[tile][index]--;
        if ((pwc_delay[tile].size() != 0) && (pwc_delay[tile][0] <= 0)) begin
          void'(pwc_delay[tile].pop_front());
          pwc_inv_done[tile] <= 1'b1;
        end

        // Walk marking
        if (mark_valid[tile]) begin
          mark_delay[tile].push_back(1 + $urandom_range(mark_delay_max));
        end
        foreach (mark_delay[tile][index]) mark_delay[tile][index]--;
        if ((mark_delay[tile].size() != 0) && (mark_delay[tile][0] <= 0) && !tile_stuck[tile]) begin
          void'(mark_delay[tile].pop_front());
          mark_done[tile] <= 1'b1;
        end

        // L1 cleaning window
        if (l1_clean_start[tile]) begin
          l1_log[tile].push_back('{time_stamp: cycle, op: l1_clean[tile].op,
                                 epoch: l1_clean[tile].epoch});
        end

        // Fabric acknowledges a global invalidate after a delay, returning its tag
        if (cluster_out_valid[tile] && cluster_out_ready[tile]) begin
          fabric_delay[tile].push_back(1 + $urandom_range(6));
          fabric_tag[tile].push_back(cluster_out_tag[tile]);
          fabric_previous_tag[tile] = fabric_last_tag[tile];
          fabric_last_tag[tile] = cluster_out_tag[tile];
        end
        foreach (fabric_delay[tile][index]) fabric_delay[tile][index]--;
        if ((fabric_delay[tile].size() != 0) && (fabric_delay[tile][0] <= 0) &&
            !fabric_silent[tile]) begin
          void'(fabric_delay[tile].pop_front());
          cluster_out_ack[tile] <= 1'b1;
          cluster_out_ack_tag[tile] <= fabric_tag[tile].pop_front();
          cluster_out_ack_failed[tile] <= fabric_fails[tile];
        end

        raise_ready = ready_next[tile];
        ready_next[tile] = 1'b0;

        // Send the ack a case asks for. An ack with the offered tag goes out while valid is
        // high and ready low, and ready rises in the next cycle, so it comes one cycle before
        // the handshake.
        if (inject_pending[tile]) begin
          if (inject_pick[tile] != AckOffered) begin
            cluster_out_ack[tile] <= 1'b1;
            cluster_out_ack_failed[tile] <= inject_failed[tile];
            cluster_out_ack_tag[tile] <= fabric_last_tag[tile];
            if (inject_pick[tile] == AckPrevious) begin
              cluster_out_ack_tag[tile] <= fabric_previous_tag[tile];
            end else if (inject_pick[tile] == AckOther) begin
              cluster_out_ack_tag[tile] <= fabric_last_tag[tile] ^ wren_cluster_tag_t'(1);
            end
            inject_pending[tile] = 1'b0;
          end else if (cluster_out_valid[tile] && !cluster_out_ready[tile]) begin
            cluster_out_ack[tile] <= 1'b1;
            cluster_out_ack_failed[tile] <= inject_failed[tile];
            cluster_out_ack_tag[tile] <= cluster_out_tag[tile];
            inject_pending[tile] = 1'b0;
            ready_next[tile] = 1'b1;
          end
        end
      end
      if (raise_ready) begin
        fabric_ready_random[tile] = 1'b1;
        cluster_out_ready[tile] <= 1'b1;
      end else begin
        cluster_out_ready[tile] <= fabric_ready_random[tile] && ($urandom_range(1) != 0);
      end
      fence_rsp_ready[tile] <= $urandom_range(3) != 0;
      cmd_rsp_ready[tile] <= $urandom_range(3) != 0;

      // Error events
      if (rst_n[tile] && err_fatal[tile].valid) begin
        fatal_seen[tile]++;
        last_fatal_cycle = cycle;
        fatal_missing = err_fatal[tile].info[NumTiles-1:0];
        fatal_missing_at[tile] = err_fatal[tile].info[NumTiles-1:0];
      end
      if (rst_n[tile] && err_retry[tile].valid) retry_seen++;
      if (rst_n[tile] && err_retry[tile].valid && err_retry[tile].info[2]) seq_retry_seen++;
      if (rst_n[tile] && err_retry[tile].valid && err_retry[tile].info[3]) hold_timeouts_seen++;
      if (rst_n[tile] && err_unexpected[tile].valid) unexpected_seen++;
      if (rst_n[tile] && err_unexpected[tile].valid && err_unexpected[tile].info[10]) begin
        strays_seen[tile]++;
      end
      if (rst_n[tile] && err_fatal[tile].valid && err_fatal[tile].info[8]) begin
        fabric_fatals_seen[tile]++;
        fabric_fatal_info[tile] = err_fatal[tile].info;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference checks of every completion

  typedef enum int {
    KindFence,
    KindCmd,
    KindInbound
  } kind_e;

  typedef struct {
    kind_e kind;
    int tile;
    wren_inv_op_t op;
    longint unsigned accepted;
    longint unsigned finished;
    bit done;
    bit ok;
  } work_t;

  work_t works[$];
  bit failures_allowed;
  bit check_all_tiles;
  int completions;

  // Operands as the specification converts them, written apart from the design
  function automatic wren_inv_op_t expected_op(wren_fence_req_t request);
    wren_inv_op_t op;
    op = '0;
    op.kind = request.kind;
    op.use_addr = request.use_addr;
    op.use_id = request.use_id;
    op.vpn = VpnWidth'(request.addr >> 12);
    op.asid = request.asid;
    op.vmid = request.vmid;
    return op;
  endfunction

  function automatic bit covered(clean_log_t log[$], wren_inv_op_t op, longint unsigned from,
                                 longint unsigned finish);
    foreach (log[index]) begin
      if ((log[index].time_stamp >= from) && (log[index].time_stamp <= finish) &&
          ((log[index].op == op) || log[index].op.full)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int open_work(kind_e kind, int tile);
    foreach (works[index]) begin
      if ((works[index].kind == kind) && (works[index].tile == tile) && !works[index].done) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Latest completed work of a kind from a tile
  function automatic int last_work(kind_e kind, int tile);
    int found;
    found = -1;
    foreach (works[index]) begin
      if ((works[index].kind == kind) && (works[index].tile == tile) && works[index].done) begin
        found = index;
      end
    end
    return found;
  endfunction

  task automatic complete(kind_e kind, int tile, bit ok);
    int index;
    bit l1_needed;
    index = open_work(kind, tile);
    if (trace) $display("%0d complete %0d: kind %0d ok %0d work %0d", cycle, tile, kind, ok, index);
    check(index >= 0, $sformatf("completion on tile %0d with nothing outstanding", tile));
    if (index < 0) return;
    works[index].done = 1'b1;
    works[index].ok = ok;
    works[index].finished = cycle;
    completions++;
    check(ok || failures_allowed, $sformatf("shootdown from tile %0d failed", tile));
    if (!ok || !check_all_tiles) return;
    for (int other = 0; other < NumTiles; other++) begin
      l1_needed = (kind != KindFence) || (other == tile);
      check(covered(l2_log[other], works[index].op, works[index].accepted, cycle), $sformatf(
            "tile %0d slice not cleaned for the shootdown from tile %0d", other, tile));
      if (l1_needed) begin
        check(covered(l1_log[other], works[index].op, works[index].accepted, cycle), $sformatf(
              "tile %0d L1 not cleaned for the shootdown from tile %0d", other, tile));
      end
    end
  endtask

  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (rst_n[tile]) begin
        if (fence_valid[tile] && fence_ready[tile]) begin
          works.push_back('{kind: KindFence, tile: tile, op: expected_op(fence_req[tile]),
                          accepted: cycle, finished: 0, done: 1'b0, ok: 1'b0});
        end
        if (cmd_valid[tile] && cmd_ready[tile]) begin
          works.push_back('{kind: KindCmd, tile: tile, op: expected_op(cmd_req[tile]),
                          accepted: cycle, finished: 0, done: 1'b0, ok: 1'b0});
        end
        if (cluster_in_valid[tile] && cluster_in_ready[tile]) begin
          works.push_back('{kind: KindInbound, tile: tile, op: expected_op(cluster_in[tile]),
                          accepted: cycle, finished: 0, done: 1'b0, ok: 1'b0});
        end
        if (fence_rsp_valid[tile] && fence_rsp_ready[tile]) begin
          complete(KindFence, tile, fence_rsp[tile].status == StatusOk);
        end
        if (cmd_rsp_valid[tile] && cmd_rsp_ready[tile]) begin
          complete(KindCmd, tile, cmd_rsp[tile].status == StatusOk);
        end
        if (cluster_in_ack[tile]) begin
          complete(KindInbound, tile, !cluster_in_ack_failed[tile]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Message fields and the shootdown event

  // Name a message by its type and routing
  function automatic string form_name(wren_inv_msg_t msg);
    case (msg.msg)
      InvRequest: return "request";
      InvCancel: return "cancel";
      InvBroadcast: return msg.bcast ? "broadcast" : "repeat";
      InvAck: return "acknowledgement";
      InvRelease: return msg.hold ? "count" : "release";
      InvDone: return "done";
      InvQuery: return msg.bcast ? "query" : "query reply";
      default: return "unknown";
    endcase
  endfunction

  // Copy of a message with only the fields that its type uses, as the protocol rules list them
  function automatic wren_inv_msg_t used_fields(wren_inv_msg_t msg);
    wren_inv_msg_t kept;
    kept = '0;
    kept.msg = msg.msg;
    kept.bcast = msg.bcast;
    kept.dst = msg.dst;
    case (msg.msg)
      InvRequest: begin
        kept.src = msg.src;
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
        kept.resend = msg.resend;
        kept.origin = msg.origin;
        kept.global_inv = msg.global_inv;
        kept.sync = msg.sync;
        kept.op = msg.op;
      end
      InvCancel: begin
        kept.src = msg.src;
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
      end
      InvBroadcast: begin
        kept.epoch = msg.epoch;
        kept.origin = msg.origin;
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
        kept.global_inv = msg.global_inv;
        kept.sync = msg.sync;
        kept.timing = msg.timing;
        kept.op = msg.op;
      end
      InvAck: begin
        kept.src = msg.src;
        kept.epoch = msg.epoch;
        kept.hold = msg.hold;
      end
      InvRelease: begin
        kept.src = msg.src;
        kept.epoch = msg.epoch;
        kept.hold = msg.hold;
        kept.count = msg.count;
      end
      InvDone: begin
        kept.slot = msg.slot;
        kept.reqnum = msg.reqnum;
        kept.sync = msg.sync;
        kept.status = msg.status;
        kept.epoch = msg.epoch;
        kept.op = msg.op;
      end
      InvQuery: begin
        kept.src = msg.src;
        if (msg.bcast) begin
          kept.reqnum = msg.reqnum;
        end else begin
          kept.epoch_valid = msg.epoch_valid;
          kept.epoch = msg.epoch;
        end
      end
      default: ;
    endcase
    return kept;
  endfunction

  // Routing that the protocol rules fix for each type
  function automatic bit routing_ok(wren_inv_msg_t msg);
    case (msg.msg)
      InvRequest, InvCancel, InvAck, InvRelease: return !msg.bcast && (msg.dst == '0);
      InvBroadcast: return 1'b1;
      InvDone: return !msg.bcast;
      InvQuery: return msg.bcast || (msg.dst == '0);
      default: return 1'b0;
    endcase
  endfunction

  // Names of the fields that differ from the used copy
  function automatic string unused_text(wren_inv_msg_t msg);
    wren_inv_msg_t kept;
    string text;
    kept = used_fields(msg);
    text = "";
    if (msg.src != kept.src) text = {text, " src"};
    if (msg.slot != kept.slot) text = {text, " slot"};
    if (msg.reqnum != kept.reqnum) text = {text, " reqnum"};
    if (msg.resend != kept.resend) text = {text, " resend"};
    if (msg.origin != kept.origin) text = {text, " origin"};
    if (msg.global_inv != kept.global_inv) text = {text, " global_inv"};
    if (msg.sync != kept.sync) text = {text, " sync"};
    if (msg.hold != kept.hold) text = {text, " hold"};
    if (msg.count != kept.count) text = {text, " count"};
    if (msg.epoch_valid != kept.epoch_valid) text = {text, " epoch_valid"};
    if (msg.status != kept.status) text = {text, " status"};
    if (msg.epoch != kept.epoch) text = {text, " epoch"};
    if (msg.timing != kept.timing) text = {text, " timing"};
    if (msg.op != kept.op) text = {text, " op"};
    if (!routing_ok(msg)) text = {text, " routing"};
    return text;
  endfunction

  // Messages that tile 0 hands to its own sequencer, or its sequencer to the tile, without the ring
  logic local_valid[NumTiles];
  wren_inv_msg_t local_msg[NumTiles];
  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_local_view
    assign local_valid[tile] = gen_tile[tile].u_sdn.take_grant &&
        gen_tile[tile].u_sdn.granted_local;
    assign local_msg[tile] = gen_tile[tile].u_sdn.granted;
  end

  // Check every message sent, on the ring or inside the tile
  int field_errors;
  int unsigned forms_seen[string];
  bit faults_shown[string];

  task automatic check_fields(int tile, wren_inv_msg_t msg, string path);
    string form;
    string text;
    form = form_name(msg);
    if (!forms_seen.exists(form)) forms_seen[form] = 0;
    forms_seen[form]++;
    text = unused_text(msg);
    if (text.len() != 0) begin
      // Show each kind of fault once
      field_errors++;
      if (!faults_shown.exists({path, form, text})) begin
        faults_shown[{path, form, text}] = 1'b1;
        $display("FAIL [%s] cycle %0d: tile %0d %s %s with unused fields set:%s", test_name, cycle,
                 tile, path, form, text);
      end
    end
  endtask

  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (rst_n[tile]) begin
        if (inv_tx_valid[tile] && inv_tx_ready[tile]) check_fields(tile, inv_tx[tile], "ring");
        if (local_valid[tile]) check_fields(tile, local_msg[tile], "local");
      end
    end
  end

  // Compare the shootdown event of each cycle with the fences, commands and inbound invalidates
  // that the tile takes in it
  int event_errors;
  int unsigned events_counted[NumTiles];
  int unsigned event_peak[NumTiles];
  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (rst_n[tile]) begin
        automatic int unsigned taken = int'(fence_valid[tile] && fence_ready[tile]) +
            int'(cmd_valid[tile] && cmd_ready[tile]) +
            int'(cluster_in_valid[tile] && cluster_in_ready[tile]);
        events_counted[tile] += int'(shootdown_event[tile]);
        if (int'(shootdown_event[tile]) > event_peak[tile]) begin
          event_peak[tile] = int'(shootdown_event[tile]);
        end
        if (int'(shootdown_event[tile]) != taken) begin
          event_errors++;
          if (event_errors <= 20) begin
            $display("FAIL [%s] cycle %0d: tile %0d shootdown event %0d with %0d taken",
                     test_name, cycle, tile, shootdown_event[tile], taken);
          end
        end
      end
    end
  end

  // Copies of a broadcast that leave a tile's ring output after their request was answered failed,
  // before the next request of the same slot. A copy in catch-up form only moves epochs on.
  int unsigned late_copies;
  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (rst_n[tile] && inv_tx_valid[tile] && inv_tx_ready[tile] &&
          (inv_tx[tile].msg == InvBroadcast) &&
          !(inv_tx[tile].sync && (inv_tx[tile].origin == '0))) begin
        foreach (works[index]) begin
          automatic int origin = int'(inv_tx[tile].origin);
          automatic int slot = (works[index].kind == KindInbound) ? 1 : 0;
          automatic bit superseded = 1'b0;
          if (!works[index].done || works[index].ok || (works[index].tile != origin) ||
              (int'(inv_tx[tile].slot) != slot) || (works[index].op != inv_tx[tile].op) ||
              (cycle <= works[index].finished)) begin
            continue;
          end
          for (int later = index + 1; later < works.size(); later++) begin
            if ((works[later].tile == origin) &&
                (((works[later].kind == KindInbound) ? 1 : 0) == slot)) begin
              superseded = 1'b1;
            end
          end
          if (!superseded) begin
            late_copies++;
            $display(
                "case: cycle %0d, copy of tile %0d slot %0d's broadcast with epoch %0d leaves tile %0d after its failed answer at cycle %0d",
                cycle, origin, slot, inv_tx[tile].epoch, tile, works[index].finished);
          end
        end
      end
    end
  end

  // Epoch advances only after the marking and the slice's done, and the slice waits for the marking
  bit mark_since[NumTiles];
  logic [EpochWidth-1:0] marked_epoch[NumTiles];
  bit l2_since[NumTiles];
  bit l2_done_since[NumTiles];
  logic [EpochWidth-1:0] epoch_before[NumTiles];
  int order_errors;
  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (!rst_n[tile]) begin
        mark_since[tile] = 1'b0;
        l2_since[tile] = 1'b0;
        l2_done_since[tile] = 1'b0;
      end else begin
        if (mark_valid[tile]) begin
          mark_since[tile]   = 1'b1;
          marked_epoch[tile] = mark_epoch[tile];
        end
        if (l2_clean_valid[tile] && l2_clean_ready[tile]) begin
          if (!mark_since[tile]) begin
            order_errors++;
            $display("FAIL [%s] cycle %0d: tile %0d slice command before marking", test_name,
                     cycle, tile);
          end
          l2_since[tile] = 1'b1;
        end
        if (l2_clean_done[tile] && l2_since[tile]) l2_done_since[tile] = 1'b1;
        if (epoch[tile] != epoch_before[tile]) begin
          if (mark_since[tile] && !l2_done_since[tile]) begin
            order_errors++;
            $display("FAIL [%s] cycle %0d: tile %0d epoch advanced before the slice's done",
                     test_name, cycle, tile);
          end
          if (mark_since[tile] && (epoch[tile] != marked_epoch[tile])) begin
            order_errors++;
            $display("FAIL [%s] cycle %0d: tile %0d marked walks with epoch %0d and adopted %0d",
                     test_name, cycle, tile, marked_epoch[tile], epoch[tile]);
          end
          mark_since[tile] = 1'b0;
          l2_since[tile] = 1'b0;
          l2_done_since[tile] = 1'b0;
        end
      end
      epoch_before[tile] <= epoch[tile];
    end
  end

  // Count epochs that move back outside a reset
  int backward_moves;
  logic [EpochWidth-1:0] epoch_seen[NumTiles];
  bit epoch_seen_valid[NumTiles];
  always @(posedge clk) begin
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (!rst_n[tile]) begin
        epoch_seen_valid[tile] = 1'b0;
      end else if (epoch_valid[tile]) begin
        if (epoch_seen_valid[tile] && (epoch[tile] != epoch_seen[tile]) && !epoch_newer(
                epoch[tile], epoch_seen[tile]
            )) begin
          backward_moves++;
          $display("FAIL [%s] cycle %0d: tile %0d epoch moved back from %0d to %0d", test_name,
                   cycle, tile, epoch_seen[tile], epoch[tile]);
        end
        epoch_seen[tile] = epoch[tile];
        epoch_seen_valid[tile] = 1'b1;
      end
    end
  end

  // Check command responses against the cluster port's rules: the one ack that names the
  // command's tag, in or after its handshake cycle and within the timeout, answers it, and every
  // other ack is stray
  bit cmd_open[NumTiles];
  bit cmd_sent[NumTiles];
  bit cmd_fabric_acked[NumTiles];
  bit cmd_fabric_failed[NumTiles];
  bit cmd_timed_out[NumTiles];
  int unsigned cmd_age[NumTiles];
  wren_cluster_tag_t cmd_tag[NumTiles];
  int strays_expected[NumTiles];
  int fabric_fatals_expected[NumTiles];
  wren_cluster_tag_t timed_out_tag[NumTiles];
  bit cmd_slice_seen[NumTiles][NumTiles];
  int cmd_rsp_errors;
  always @(posedge clk) begin
    // Note slice commands seen by each open command
    for (int other = 0; other < NumTiles; other++) begin
      if (l2_clean_valid[other] && l2_clean_ready[other]) begin
        for (int tile = 0; tile < NumTiles; tile++) cmd_slice_seen[tile][other] = 1'b1;
      end
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (!rst_n[tile]) begin
        cmd_open[tile] = 1'b0;
        cmd_sent[tile] = 1'b0;
        cmd_fabric_acked[tile] = 1'b0;
        cmd_fabric_failed[tile] = 1'b0;
        cmd_timed_out[tile] = 1'b0;
      end else begin
        bit waiting;
        bit taken;
        int unsigned limit;

        // Check an offered response
        if (cmd_rsp_valid[tile] && cmd_open[tile] && !cmd_fabric_acked[tile] &&
            !cmd_timed_out[tile]) begin
          cmd_rsp_errors++;
          $display("FAIL [%s] cycle %0d: tile %0d command response before its fabric ack",
                   test_name, cycle, tile);
        end
        if (cmd_rsp_valid[tile] && cmd_open[tile] && (cmd_rsp[tile].status == StatusOk) &&
            (cmd_timed_out[tile] || cmd_fabric_failed[tile])) begin
          cmd_rsp_errors++;
          $display("FAIL [%s] cycle %0d: tile %0d command answered OK after its fabric %s",
                   test_name, cycle, tile, cmd_timed_out[tile] ? "timed out" : "failed");
        end
        for (int other = 0; other < NumTiles; other++) begin
          if (cmd_rsp_valid[tile] && cmd_open[tile] && (cmd_rsp[tile].status == StatusOk) &&
              rst_n[other] && check_all_tiles && !cmd_slice_seen[tile][other]) begin
            cmd_rsp_errors++;
            $display("FAIL [%s] cycle %0d: tile %0d command response before tile %0d cleaned",
                     test_name, cycle, tile, other);
          end
        end
        if (cmd_rsp_valid[tile] && cmd_rsp_ready[tile]) cmd_open[tile] = 1'b0;

        // Age the wait, and start it at the handshake
        waiting = cmd_sent[tile] && !cmd_fabric_acked[tile] && !cmd_timed_out[tile];
        if (waiting) cmd_age[tile]++;
        if (cluster_out_valid[tile] && cluster_out_ready[tile]) begin
          cmd_sent[tile] = 1'b1;
          cmd_tag[tile]  = cluster_out_tag[tile];
          cmd_age[tile]  = 0;
          waiting = 1'b1;
        end

        // Take the ack that names the waiting command, call every other one stray
        taken = waiting && cluster_out_ack[tile] && (cluster_out_ack_tag[tile] == cmd_tag[tile]);
        if (taken) begin
          cmd_fabric_acked[tile]  = 1'b1;
          cmd_fabric_failed[tile] = cluster_out_ack_failed[tile];
        end else if (cluster_out_ack[tile]) begin
          strays_expected[tile]++;
        end

        // Time the wait out, a timeout below one cycle acting as one
        limit = (tile_ctrl[tile].fabric_timeout == '0) ? 1 : int'(tile_ctrl[tile].fabric_timeout);
        if (waiting && !taken && (cmd_age[tile] >= limit)) begin
          cmd_timed_out[tile] = 1'b1;
          fabric_fatals_expected[tile]++;
          timed_out_tag[tile] = cmd_tag[tile];
        end

        if (cmd_valid[tile] && cmd_ready[tile]) begin
          cmd_open[tile] = 1'b1;
          cmd_sent[tile] = 1'b0;
          cmd_fabric_acked[tile] = 1'b0;
          cmd_fabric_failed[tile] = 1'b0;
          cmd_timed_out[tile] = 1'b0;
          for (int other = 0; other < NumTiles; other++) cmd_slice_seen[tile][other] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers

  function automatic wren_fence_req_t make_op(int kind_code, logic [63:0] addr, int asid, int vmid,
                                              bit use_addr, bit use_id);
    wren_fence_req_t request;
    request.kind = wren_fence_e'(kind_code);
    request.use_addr = use_addr;
    request.use_id = use_id;
    request.addr = addr;
    request.asid = AsidWidth'(asid);
    request.vmid = VmidWidth'(vmid);
    return request;
  endfunction

  function automatic wren_fence_req_t random_op();
    return make_op(
        $urandom_range(
            2
        ),
        {$urandom(), $urandom()} & 64'h0000_ffff_ffff_f000,
        $urandom_range(
            15
        ),
        $urandom_range(
            3
        ),
        $urandom_range(
            1
        ) != 0,
        $urandom_range(
            1) != 0
    );
  endfunction

  task automatic issue_fence(int tile, wren_fence_req_t request);
    fence_req[tile]   <= request;
    fence_valid[tile] <= 1'b1;
    do @(posedge clk); while (!(fence_valid[tile] && fence_ready[tile] && rst_n[tile]));
    fence_valid[tile] <= 1'b0;
  endtask

  task automatic issue_cmd(int tile, wren_fence_req_t request);
    cmd_req[tile]   <= request;
    cmd_valid[tile] <= 1'b1;
    do @(posedge clk); while (!(cmd_valid[tile] && cmd_ready[tile] && rst_n[tile]));
    cmd_valid[tile] <= 1'b0;
  endtask

  task automatic issue_inbound(int tile, wren_fence_req_t request);
    cluster_in[tile] <= request;
    cluster_in_valid[tile] <= 1'b1;
    do @(posedge clk); while (!(cluster_in_valid[tile] && cluster_in_ready[tile] && rst_n[tile]));
    cluster_in_valid[tile] <= 1'b0;
  endtask

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (works[index]) if (!works[index].done) count++;
    return count;
  endfunction

  task automatic wait_quiet(int unsigned bound);
    longint unsigned start;
    start = cycle;
    while ((outstanding() != 0) && (cycle - start < longint'(bound))) @(posedge clk);
    check(outstanding() == 0, $sformatf(
          "%0d shootdowns still outstanding after %0d cycles", outstanding(), bound));
    repeat (4 * Timeout) @(posedge clk);
  endtask

  task automatic check_epochs_agree();
    for (int tile = 0; tile < NumTiles; tile++) begin
      check(epoch_valid[tile] && accept[tile], $sformatf("tile %0d not accepting", tile));
      check(epoch[tile] == epoch[0], $sformatf(
            "tile %0d epoch %0d differs from tile 0 epoch %0d", tile, epoch[tile], epoch[0]));
    end
  endtask

  // Work held by a tile is lost in its reset
  task automatic reset_tile(int tile, int cycles);
    foreach (works[index]) begin
      if ((works[index].tile == tile) && !works[index].done) begin
        works[index].done = 1'b1;
      end
    end
    rst_n[tile] <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n[tile] <= 1'b1;
  endtask

  task automatic wait_accept(int unsigned bound);
    longint unsigned start;
    start = cycle;
    while (cycle - start < longint'(bound)) begin
      bit all_in;
      all_in = 1'b1;
      for (int tile = 0; tile < NumTiles; tile++) all_in &= accept[tile];
      if (all_in) break;
      @(posedge clk);
    end
    for (int tile = 0; tile < NumTiles; tile++) begin
      check(accept[tile], $sformatf("tile %0d never accepted after reset", tile));
    end
  endtask

  // Check the stray acks and fabric timeouts of the last test against those the rules call for,
  // and take the stray acks off the unexpected count
  task automatic settle_fabric(int tile);
    check((strays_seen[tile] == strays_expected[tile]) &&
          (fabric_fatals_seen[tile] == fabric_fatals_expected[tile]), $sformatf(
          "[%s] tile %0d recorded %0d stray acks and %0d fabric timeouts, expected %0d and %0d",
          test_name, tile, strays_seen[tile], fabric_fatals_seen[tile], strays_expected[tile],
          fabric_fatals_expected[tile]));
    unexpected_seen -= strays_seen[tile];
    strays_seen[tile] = 0;
    strays_expected[tile] = 0;
    fabric_fatals_seen[tile] = 0;
    fabric_fatals_expected[tile] = 0;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    $display("test %s: started at cycle %0d", name, cycle);
    failures_allowed = 1'b0;
    check_all_tiles = 1'b1;
    loss_percent = 0;
    stall_percent = 10;
    delay_max = 3;
    mark_delay_max = 3;
    drop_rules.delete();
    for (int tile = 0; tile < NumTiles; tile++) begin
      tile_stuck[tile] = 1'b0;
      fabric_silent[tile] = 1'b0;
      fabric_fails[tile] = 1'b0;
      fabric_keep[tile] = 1'b0;
      fabric_ready_random[tile] = 1'b1;
      inject_pending[tile] = 1'b0;
      ready_next[tile] = 1'b0;
      settle_fabric(tile);
      tx_blocked[tile] = 1'b0;
      fatal_missing_at[tile] = '0;
      walk_hold[tile] <= 1'b0;
      hold_marked[tile] <= 1'b1;
      release_valid[tile] <= '0;
      release_epoch[tile] <= '0;
      held_valid[tile] <= 1'b0;
      held_count[tile] <= '0;
      held_epoch[tile] <= '0;
      l1_log[tile].delete();
      l2_log[tile].delete();
      pwc_log[tile].delete();
      slice_log[tile].delete();
      fatal_seen[tile] = 0;
    end
    works.delete();
    late_starts = 0;
    late_copies = 0;
    lost_at = 0;
    repeat_seen = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) tile_timeout[tile] = 0;
    retry_seen = 0;
    seq_retry_seen = 0;
    query_copies = 0;
    hold_timeouts_seen = 0;
    backward_moves = 0;
  endtask

  task automatic add_drop(wren_inv_msg_e msg, int src, int dst, int count);
    drop_rules.push_back('{msg: msg, src: src, dst: dst, count: count});
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests

  task automatic test_single();
    begin_test("single fence from each tile");
    for (int tile = 0; tile < NumTiles; tile++) begin
      issue_fence(tile, make_op(0, 64'h4000 + 64'(tile) * 64'h1000, 5, 0, 1'b1, 1'b1));
      wait_quiet(4000);
    end
    check_epochs_agree();
  endtask

  // Measure an idle global invalidate from tile 1, for information only
  task automatic test_latency();
    longint unsigned start;
    begin_test("idle global invalidate latency");
    stall_percent = 0;
    delay_max = 0;
    mark_delay_max = 0;
    start = cycle;
    issue_cmd(1, make_op(0, 64'h1a000, 5, 0, 1'b1, 1'b1));
    while (!works[0].done) @(posedge clk);
    $display("test-sdn: idle global invalidate from tile 1 over %0d tiles took %0d cycles",
             NumTiles, cycle - start);
    wait_quiet(4000);
  endtask

  task automatic test_collide();
    begin_test("fences from every tile at once");
    fork
      issue_fence(0, make_op(0, 64'h1000, 1, 0, 1'b1, 1'b0));
      issue_fence(1, make_op(1, 64'h2000, 2, 1, 1'b1, 1'b1));
      issue_fence(2, make_op(2, 64'h3000, 0, 2, 1'b1, 1'b1));
      issue_fence(3, make_op(0, 64'h0, 3, 0, 1'b0, 1'b1));
      issue_inbound(2, make_op(0, 64'h5000, 4, 0, 1'b1, 1'b0));
      issue_cmd(1, make_op(0, 64'h6000, 4, 0, 1'b1, 1'b1));
    join
    wait_quiet(8000);
    check_epochs_agree();
  endtask

  task automatic test_global();
    begin_test("global invalidate waits for the fabric");
    issue_cmd(3, make_op(0, 64'h7000, 9, 0, 1'b1, 1'b1));
    issue_fence(3, make_op(0, 64'h8000, 9, 0, 1'b1, 1'b1));
    wait_quiet(8000);
    check(cluster_out[3].addr == 64'h7000, "fabric got the global operands");
    check_epochs_agree();
  endtask

  task automatic test_crossing();
    begin_test("inbound invalidate while the fabric withholds an acknowledgement");
    fabric_silent[1] = 1'b1;
    issue_cmd(1, make_op(0, 64'h16000, 4, 0, 1'b1, 1'b1));
    repeat (300) @(posedge clk);
    check(!works[0].done, "global invalidate waits for the fabric");
    issue_inbound(1, make_op(0, 64'h17000, 4, 0, 1'b1, 1'b1));
    issue_fence(1, make_op(0, 64'h18000, 4, 0, 1'b1, 1'b1));
    while (!(works[1].done && works[2].done) && (cycle < 64'd100_000_000)) @(posedge clk);
    check(works[1].done && works[2].done && !works[0].done,
          "inbound and local work completed while the command waits for the fabric");
    fabric_silent[1] = 1'b0;
    wait_quiet(8000);
    check_epochs_agree();
  endtask

  task automatic test_lost_messages();
    begin_test("every message kind lost once and recovered");
    add_drop(InvRequest, 2, -1, 1);
    add_drop(InvBroadcast, 0, 1, 1);
    add_drop(InvAck, 3, -1, 1);
    add_drop(InvDone, 0, 2, 1);
    issue_fence(2, make_op(0, 64'h9000, 2, 0, 1'b1, 1'b1));
    wait_quiet(8000);
    issue_cmd(2, make_op(0, 64'ha000, 2, 0, 1'b1, 1'b1));
    wait_quiet(8000);
    check(retry_seen > 0, "retransmissions were recorded");
    check_epochs_agree();
  endtask

  task automatic test_silent_tile();
    begin_test("a tile that never acknowledges");
    failures_allowed = 1'b1;
    check_all_tiles = 1'b0;
    tile_stuck[3] = 1'b1;
    issue_fence(1, make_op(0, 64'hb000, 7, 0, 1'b1, 1'b1));
    wait_quiet(3 * (Retries + 2) * Timeout + 4000);
    check(works[0].done && !works[0].ok, "shootdown ended with failed status");
    check(fatal_seen[0] >= 1, "fatal event at the sequencer");
    check(fatal_missing == NumTiles'(8), $sformatf("fatal event names tile 3, got %b", fatal_missing
          ));

    tile_stuck[3] = 1'b0;
    repeat (200) @(posedge clk);
    check_epochs_agree();

    // Every copy of one broadcast to tile 3 is lost, so the next one is a gap there
    begin_test("a tile recovers from a gap");
    failures_allowed = 1'b1;
    check_all_tiles  = 1'b0;
    add_drop(InvBroadcast, 0, 3, Retries + 1);
    issue_fence(2, make_op(0, 64'hc000, 7, 0, 1'b1, 1'b1));
    wait_quiet(3 * (Retries + 2) * Timeout + 4000);
    check(works[0].done && !works[0].ok, "shootdown without tile 3 failed");

    // The catch-up broadcast is a gap at tile 3 and brings it into step on its own
    check(l2_log[3].size() >= 1 && l2_log[3][l2_log[3].size()-1].op.full,
          "tile 3 flushed everything after the gap");
    check_epochs_agree();
    failures_allowed = 1'b0;
    check_all_tiles  = 1'b1;
    issue_fence(0, make_op(0, 64'hd000, 7, 0, 1'b1, 1'b1));
    wait_quiet(8000);
    check_epochs_agree();
  endtask

  task automatic test_tile_reset();
    begin_test("tile 2 resets in mid-traffic");
    failures_allowed = 1'b1;
    check_all_tiles  = 1'b0;
    fork
      issue_fence(1, make_op(0, 64'hd000, 3, 0, 1'b1, 1'b1));
      issue_fence(3, make_op(0, 64'he000, 3, 0, 1'b1, 1'b1));
      begin
        repeat (6) @(posedge clk);
        reset_tile(2, 5);
      end
    join
    wait_quiet(12000);
    wait_accept(4000);
    begin_test("fence in the first cycle after a tile reset");
    fence_req[2] <= make_op(0, 64'hf000, 3, 0, 1'b1, 1'b1);
    fence_valid[2] <= 1'b1;
    rst_n[2] <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n[2] <= 1'b1;
    @(posedge clk);
    check(!fence_ready[2], "fence port closed until the sync's done");
    do @(posedge clk); while (!fence_ready[2]);
    @(posedge clk);
    fence_valid[2] <= 1'b0;
    wait_quiet(8000);
    check_epochs_agree();
  endtask

  task automatic test_sequencer_reset();
    begin_test("sequencer resets in mid-traffic");
    failures_allowed = 1'b1;
    check_all_tiles  = 1'b0;
    add_drop(InvQuery, 2, 0, 1);
    fork
      issue_fence(1, make_op(0, 64'h11000, 3, 0, 1'b1, 1'b1));
      issue_inbound(2, make_op(0, 64'h12000, 3, 0, 1'b1, 1'b1));
      begin
        repeat (10) @(posedge clk);
        reset_tile(0, 4);
      end
    join
    wait_quiet(20000);
    wait_accept(4000);
    begin_test("fence in the first cycle after a sequencer reset");
    fence_req[0] <= make_op(1, 64'h19000, 3, 2, 1'b1, 1'b1);
    fence_valid[0] <= 1'b1;
    rst_n[0] <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n[0] <= 1'b1;
    @(posedge clk);
    check(!accept[0], "lookups closed until the recovery flush");
    do @(posedge clk); while (!fence_ready[0]);
    @(posedge clk);
    fence_valid[0] <= 1'b0;
    wait_quiet(12000);
    check_epochs_agree();

    begin_test("traffic after the sequencer's recovery");
    issue_fence(3, make_op(0, 64'h13000, 3, 0, 1'b1, 1'b1));
    wait_quiet(8000);
    check_epochs_agree();

    // Lose tile 2's acknowledgement of the recovery flush, so that the flush is repeated to it
    begin_test("a repeated recovery flush is cleaned once");
    add_drop(InvAck, 2, -1, 1);
    reset_tile(0, 4);
    wait_accept(4000);
    repeat (4 * Timeout) @(posedge clk);
    check(retry_seen > 0, "the recovery flush was repeated");
    check(l2_log[2].size() == 1 && l2_log[2][0].op.full, $sformatf(
          "tile 2 flushed its slice once, got %0d slice commands", l2_log[2].size()));
    issue_fence(2, make_op(0, 64'h14000, 3, 0, 1'b1, 1'b1));
    wait_quiet(8000);
    check_epochs_agree();
  endtask

  // Release a hold as the L1 of a tile does when it takes the held walk's answer
  task automatic send_release(int tile, int port, logic [EpochWidth-1:0] release_at);
    release_valid[tile][port] <= 1'b1;
    release_epoch[tile][port] <= release_at;
    @(posedge clk);
    release_valid[tile][port] <= 1'b0;
  endtask

  // Count the tagged answers of a held walk as the home tile's miss tracker does
  task automatic send_count(int tile, int answers, logic [EpochWidth-1:0] count_at);
    held_valid[tile] <= 1'b1;
    held_count[tile] <= HoldCountWidth'(answers);
    held_epoch[tile] <= count_at;
    @(posedge clk);
    held_valid[tile] <= 1'b0;
  endtask

  task automatic test_hold();
    longint unsigned release_cycle;
    begin_test("starved walk holds the next broadcast");

    // Lengthen the hold's timeout past the five waits below
    ctrl.sdn_timeout = TimeoutWidth'(4 * Timeout);
    walk_hold[2] <= 1'b1;
    issue_fence(1, make_op(0, 64'h14000, 3, 0, 1'b1, 1'b1));
    while (!works[0].done) @(posedge clk);
    issue_fence(3, make_op(0, 64'h15000, 3, 0, 1'b1, 1'b1));
    repeat (Timeout / 4) @(posedge clk);
    check(works[1].done == 1'b0, "next shootdown held while the walk is starved");
    walk_hold[2] <= 1'b0;
    repeat (Timeout / 4) @(posedge clk);
    check(works[1].done == 1'b0,
          "next shootdown held after the walk answered, until a requester takes it");
    send_release(1, 0, epoch[2] - EpochWidth'(1));
    repeat (Timeout / 4) @(posedge clk);
    check(works[1].done == 1'b0, "a release of an older epoch leaves the hold in place");
    send_release(1, 1, epoch[2]);
    repeat (Timeout / 4) @(posedge clk);
    check(works[1].done == 1'b0,
          "a release leaves the hold in place until the home tile gives its count");
    send_count(2, 3, epoch[2]);
    repeat (Timeout / 4) @(posedge clk);
    check(works[1].done == 1'b0, "one release of three tagged answers leaves the hold in place");
    fork
      send_release(0, 0, epoch[2]);
      send_release(0, 1, epoch[2]);
    join
    release_cycle = cycle;
    wait_quiet(8000);
    check(l2_log[2][l2_log[2].size()-1].time_stamp > release_cycle,
          "held broadcast went out after the release of every tagged answer");
    check(hold_timeouts_seen == 0, $sformatf(
          "%0d hold timeout records, expected none", hold_timeouts_seen));
    check_epochs_agree();
    ctrl.sdn_timeout = TimeoutWidth'(Timeout);
  endtask

  // Derive the expected slice command
  function automatic wren_clean_e expected_clean(wren_fence_req_t request);
    if (!request.use_addr && !request.use_id && (request.kind == FenceSfenceVma)) begin
      return CleanFlash;
    end
    if (request.use_addr && (request.kind != FenceHfenceGvma)) return CleanProbe;
    return CleanScan;
  endfunction

  // Compare logged cleaning steps
  task automatic check_cleaning(wren_fence_req_t request, string port, int origin, bit l1_all);
    wren_inv_op_t op;
    wren_clean_e cmd;
    string form;
    op = expected_op(request);
    cmd = expected_clean(request);
    form = $sformatf(
        "%s from tile %0d, kind %0d addr %0d id %0d",
        port,
        origin,
        request.kind,
        request.use_addr,
        request.use_id
    );
    for (int tile = 0; tile < NumTiles; tile++) begin
      check(slice_log[tile].size() != 0, $sformatf(
            "%s: tile %0d issued no slice command", form, tile));
      foreach (slice_log[tile][index]) begin
        check(slice_log[tile][index].cmd == cmd, $sformatf(
              "%s: tile %0d slice command expected %s, seen %s",
              form,
              tile,
              cmd.name(),
              slice_log[tile][index].cmd.name()
              ));
        check(slice_log[tile][index].op == op, $sformatf(
              "%s: tile %0d slice operands expected %h (full 0), seen %h (full %0d)",
              form,
              tile,
              op,
              slice_log[tile][index].op,
              slice_log[tile][index].op.full
              ));
      end
      check(pwc_log[tile].size() != 0, $sformatf(
            "%s: tile %0d walk caches not invalidated", form, tile));
      foreach (pwc_log[tile][index]) begin
        check(pwc_log[tile][index].op == op, $sformatf(
              "%s: tile %0d walk cache operands expected %h, seen %h (full %0d)",
              form,
              tile,
              op,
              pwc_log[tile][index].op,
              pwc_log[tile][index].op.full
              ));
      end
      if (l1_all || (tile == origin)) begin
        check(l1_log[tile].size() != 0, $sformatf("%s: tile %0d L1 window never opened", form, tile
              ));
      end
      foreach (l1_log[tile][index]) begin
        check(l1_log[tile][index].op == op, $sformatf(
              "%s: tile %0d L1 operands expected %h, seen %h (full %0d)",
              form,
              tile,
              op,
              l1_log[tile][index].op,
              l1_log[tile][index].op.full
              ));
      end
    end
  endtask

  // Clear cleaning logs
  task automatic clear_cleaning();
    for (int tile = 0; tile < NumTiles; tile++) begin
      l1_log[tile].delete();
      l2_log[tile].delete();
      pwc_log[tile].delete();
      slice_log[tile].delete();
    end
  endtask

  // Sweep operand forms and ports
  task automatic test_clean_commands();
    wren_fence_req_t request;
    int count;
    int origin;
    string port_name;
    begin_test("cleaning command follows the fence operands");
    count = 0;
    for (int port = 0; port < 3; port++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int form = 0; form < 4; form++) begin
          origin = count % NumTiles;
          port_name = port == 0 ? "fence" : port == 1 ? "command" : "inbound";
          request = make_op(kind, 64'h4_0000 + 64'(count) * 64'h1000, 1 + count % 15, count % 4,
                            form[1], form[0]);
          $display("test-sdn: %s, kind %0d addr %0d id %0d from tile %0d", port_name, kind,
                   form[1], form[0], origin);
          clear_cleaning();
          case (port)
            0: issue_fence(origin, request);
            1: issue_cmd(origin, request);
            default: issue_inbound(origin, request);
          endcase
          wait_quiet(8000);
          check_cleaning(request, port_name, origin, port != 0);
          count++;
        end
      end
    end
    check_epochs_agree();
  endtask

  // Delay a later fabric acknowledgement
  task automatic test_command_pair();
    longint unsigned release_cycle;
    int origin;
    int first;
    begin_test("commands in a row with a late fabric acknowledgement");
    for (int round = 0; round < 2 * NumTiles; round++) begin
      origin = (round + 1) % NumTiles;
      first  = works.size();
      fork
        begin
          issue_cmd(origin, make_op(round % 3, 64'h5_0000 + 64'(round) * 64'h2000, 3, 1, 1'b1, 1'b1
                    ));
          issue_cmd(origin, make_op(0, 64'h5_1000 + 64'(round) * 64'h2000, 3, 0, round[0], 1'b1));
        end
        begin
          while (!((works.size() > first) && works[first].done)) @(posedge clk);
          fabric_silent[origin] = 1'b1;
        end
      join
      clear_cleaning();
      repeat (200 + 20 * round) @(posedge clk);
      for (int tile = 0; tile < NumTiles; tile++) begin
        check(
            slice_log[tile].size() != 0, $sformatf(
            "round %0d: tile %0d cleaned for the second command before the fabric ack", round, tile
            ));
      end
      check(!works[first+1].done && !cmd_rsp_valid[origin], $sformatf(
            "round %0d: second command from tile %0d held for its fabric acknowledgement",
            round,
            origin
            ));
      release_cycle = cycle;
      fabric_silent[origin] = 1'b0;
      while (!works[first+1].done && (cycle - release_cycle < 4000)) @(posedge clk);
      check(works[first+1].done && (cycle > release_cycle), $sformatf(
            "round %0d: second command from tile %0d answered after the release", round, origin));
      wait_quiet(8000);
    end
    check(cmd_rsp_errors == 0, $sformatf("%0d early command responses", cmd_rsp_errors));
    check_epochs_agree();
  endtask

  // Take a fence and an inbound invalidate on one tile in one cycle, which count two shootdowns
  task automatic test_event_count();
    int first;
    int tile;
    begin_test("fence and inbound invalidate taken in one cycle");
    for (int round = 0; round < 2; round++) begin
      tile  = (round == 0) ? 1 : 0;
      first = works.size();
      events_counted[tile] = 0;
      event_peak[tile] = 0;
      fork
        issue_fence(tile, make_op(0, 64'h0, 6, 0, 1'b0, 1'b1));
        issue_inbound(tile, make_op(0, 64'h2_2000, 6, 0, 1'b1, 1'b1));
      join
      repeat (2) @(posedge clk);
      check((works.size() == first + 2) && (works[first].accepted == works[first+1].accepted),
            $sformatf("tile %0d took the fence and the inbound invalidate in one cycle", tile));
      check((events_counted[tile] == 2) && (event_peak[tile] == 2), $sformatf(
            "tile %0d shootdown events add %0d, at most %0d a cycle, expected 2 in one cycle",
            tile, events_counted[tile], event_peak[tile]));
      $display("test-sdn: tile %0d counted %0d shootdowns for a fence and an inbound invalidate",
               tile, events_counted[tile]);
      wait_quiet(8000);
    end
    check_epochs_agree();
  endtask

  // ---------------------------------------------------------------------------
  // Counterexample cases from the protocol models

  task automatic run_case(string path);
    int file;
    string line;
    string word;
    int tile;
    int src;
    int dst;
    int count;
    int value;
    string msg_name;
    string status_name;
    logic [EpochWidth-1:0] noted_epoch;
    kind_e kind;
    int index;
    file = $fopen(path, "r");
    check(file != 0, $sformatf("case file %s opens", path));
    if (file == 0) return;
    begin_test(path);
    while (!$feof(
        file
    )) begin
      void'($fgets(line, file));
      if ((line.len() == 0) || (line[0] == "#") || (line[0] == "\n")) continue;
      word = "";
      void'($sscanf(line, "%s", word));
      if (word == "fence") begin
        void'($sscanf(line, "%s %d", word, tile));
        fork
          automatic int fence_tile = tile;
          issue_fence(fence_tile, make_op(
                      0, 64'h20000 + 64'(fence_tile) * 64'h1000, 1, 0, 1'b1, 1'b1));
        join_none
      end else if (word == "inbound") begin
        void'($sscanf(line, "%s %d", word, tile));
        fork
          automatic int inbound_tile = tile;
          issue_inbound(inbound_tile, make_op(0, 64'h30000, 1, 0, 1'b1, 1'b1));
        join_none
      end else if (word == "drop") begin
        void'($sscanf(line, "%s %s %d %d %d", word, msg_name, src, dst, count));
        add_drop(
            msg_name == "request" ? InvRequest : msg_name == "broadcast" ? InvBroadcast :
                 msg_name == "ack" ? InvAck : msg_name == "done" ? InvDone :
                 msg_name == "cancel" ? InvCancel : InvQuery,
            src, dst, count);
      end else if (word == "stall") begin
        void'($sscanf(line, "%s %d", word, value));
        stall_percent = value;
      end else if (word == "markdelay") begin
        void'($sscanf(line, "%s %d", word, value));
        mark_delay_max = value;
      end else if (word == "hold") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        walk_hold[tile] <= value[0];
      end else if (word == "marked") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        hold_marked[tile] <= value[0];
      end else if (word == "release") begin
        void'($sscanf(line, "%s %d %d %d", word, tile, src, value));
        send_release(tile, 1, epoch[src] - EpochWidth'(value));
      end else if (word == "count") begin
        void'($sscanf(line, "%s %d %d %d %d", word, tile, src, value, count));
        send_count(tile, count, epoch[src] - EpochWidth'(value));
      end else if (word == "timing") begin
        // A timeout of 0 returns to the testbench's own timing
        void'($sscanf(line, "%s %d %d", word, value, count));
        ctrl.sdn_timeout = TimeoutWidth'((value == 0) ? Timeout : value);
        ctrl.sdn_retries = RetryWidth'((value == 0) ? Retries : count);
      end else if (word == "completed") begin
        void'($sscanf(line, "%s %s %d", word, msg_name, tile));
        kind = msg_name == "fence" ? KindFence : msg_name == "command" ? KindCmd : KindInbound;
        check((open_work(kind, tile) < 0) && (last_work(kind, tile) >= 0), $sformatf(
              "%s from tile %0d completed by cycle %0d", msg_name, tile, cycle));
      end else if ((word == "pending") || (word == "settle")) begin
        void'($sscanf(line, "%s %s %d", word, msg_name, tile));
        kind = msg_name == "fence" ? KindFence : msg_name == "command" ? KindCmd : KindInbound;
        if (word == "settle") begin
          value = 0;
          while ((open_work(
              kind, tile
          ) >= 0) && (value < 8000)) begin
            @(posedge clk);
            value++;
          end
        end
        check((open_work(kind, tile) >= 0) == (word == "pending"), $sformatf(
              "%s from tile %0d %s",
              msg_name,
              tile,
              (word == "pending") ? "still pending" : "completed"
              ));
      end else if (word == "noholdtimeouts") begin
        check(hold_timeouts_seen == 0, $sformatf(
              "%0d hold timeout records, expected none", hold_timeouts_seen));
      end else if (word == "reset") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        reset_tile(tile, value);
      end else if (word == "resetbehind") begin
        // Reset a tile for a number of cycles while the case goes on
        void'($sscanf(line, "%s %d %d", word, tile, value));
        fork
          automatic int reset_tile_index = tile;
          automatic int reset_cycles = value;
          reset_tile(reset_tile_index, reset_cycles);
        join_none
      end else if (word == "command") begin
        void'($sscanf(line, "%s %d", word, tile));
        fork
          automatic int command_tile = tile;
          issue_cmd(command_tile, make_op(0, 64'h40000, 1, 0, 1'b1, 1'b1));
        join_none
      end else if (word == "block") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        tx_blocked[tile] = value[0];
      end else if (word == "fabricsilent") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        fabric_silent[tile] = value[0];
      end else if (word == "fabrickeep") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        fabric_keep[tile] = value[0];
      end else if (word == "fabricready") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        fabric_ready_random[tile] = value[0];
      end else if (word == "fabrictimeout") begin
        // A timeout of 0 returns to the testbench's own value
        void'($sscanf(line, "%s %d", word, value));
        ctrl.fabric_timeout = FabricTimeoutWidth'((value == 0) ? FabricTimeout : value);
      end else if (word == "fabricack") begin
        // Send one ack with the tag of the last or the previous handshake, another tag, or the
        // tag on offer before its handshake
        count = 0;
        void'($sscanf(line, "%s %d %s %d", word, tile, msg_name, count));
        inject_pick[tile] = msg_name == "last" ? AckLast : msg_name == "previous" ? AckPrevious :
            msg_name == "other" ? AckOther : AckOffered;
        inject_failed[tile] = count[0];
        if (inject_pick[tile] == AckOffered) fabric_ready_random[tile] = 1'b0;
        inject_pending[tile] = 1'b1;
        value = 0;
        while (inject_pending[tile] && (value < 8000)) begin
          @(posedge clk);
          value++;
        end
        check(!inject_pending[tile], $sformatf("tile %0d fabric sent the %s ack", tile, msg_name));
        inject_pending[tile] = 1'b0;
        @(posedge clk);
      end else if (word == "handed") begin
        void'($sscanf(line, "%s %d", word, tile));
        value = 0;
        while (!(cmd_open[tile] && cmd_sent[tile]) && (value < 8000)) begin
          @(posedge clk);
          value++;
        end
        check(cmd_open[tile] && cmd_sent[tile], $sformatf(
              "tile %0d handed its command to the fabric", tile));
      end else if (word == "strays") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        repeat (4) @(posedge clk);
        check((strays_seen[tile] == value) && (strays_expected[tile] == value), $sformatf(
              "tile %0d recorded %0d stray acks and sent %0d, expected %0d", tile,
              strays_seen[tile], strays_expected[tile], value));
        unexpected_seen -= strays_seen[tile];
        strays_seen[tile] = 0;
        strays_expected[tile] = 0;
      end else if (word == "fabricfatals") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        repeat (4) @(posedge clk);
        check((fabric_fatals_seen[tile] == value) && (fabric_fatals_expected[tile] == value),
              $sformatf("tile %0d raised %0d fabric timeouts with %0d due, expected %0d", tile,
                        fabric_fatals_seen[tile], fabric_fatals_expected[tile], value));
        if (value != 0) begin
          check(fabric_fatal_info[tile] == ({timed_out_tag[tile].epoch, 16'h0100}), $sformatf(
                "tile %0d fabric timeout information %h, expected epoch %h and bit 8", tile,
                fabric_fatal_info[tile], timed_out_tag[tile].epoch));
        end
        fabric_fatals_seen[tile] = 0;
        fabric_fatals_expected[tile] = 0;
      end else if (word == "fabricfail") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        fabric_fails[tile] = value[0];
      end else if (word == "seqretries") begin
        void'($sscanf(line, "%s %d", word, value));
        check(seq_retry_seen == value, $sformatf(
              "%0d repeats by the sequencer, expected %0d", seq_retry_seen, value));
      end else if (word == "queries") begin
        void'($sscanf(line, "%s %d", word, value));
        check(query_copies == value, $sformatf(
              "%0d copies of the epoch query sent, expected %0d", query_copies, value));
      end else if (word == "retries") begin
        void'($sscanf(line, "%s %d", word, value));
        check(retry_seen == value, $sformatf("%0d retransmissions, expected %0d", retry_seen, value
              ));
      end else if (word == "fatal") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        check((fatal_seen[tile] != 0) && (fatal_missing_at[tile] == NumTiles'(value)), $sformatf(
              "tile %0d fatal record names tiles %b, expected %b",
              tile,
              fatal_missing_at[tile],
              NumTiles'(value)
              ));
      end else if (word == "fatals") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        check(fatal_seen[tile] == value, $sformatf(
              "tile %0d raised %0d fatal records, expected %0d", tile, fatal_seen[tile], value));
      end else if (word == "ready") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        count = 0;
        while (!(accept[tile] && fence_ready[tile] && cmd_ready[tile] && cluster_in_ready[tile]) &&
               (count < value)) begin
          @(posedge clk);
          count++;
        end
        check(accept[tile] && fence_ready[tile] && cmd_ready[tile] && cluster_in_ready[tile],
              $sformatf(
              "tile %0d ports ready within %0d cycles (seen after %0d)", tile, value, count));
        $display("case: tile %0d ports ready after %0d cycles", tile, count);
      end else if (word == "timeout") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        tile_timeout[tile] = value * Timeout;
      end else if (word == "timeouts") begin
        void'($sscanf(line, "%s %d", word, value));
        for (int t = 0; t < NumTiles; t++) tile_timeout[t] = value * Timeout;
      end else if (word == "waitperiods") begin
        void'($sscanf(line, "%s %d", word, value));
        repeat (value * Timeout) @(posedge clk);
      end else if (word == "nolate") begin
        check(late_starts == 0, $sformatf("%0d broadcasts started after their answer", late_starts
              ));
      end else if (word == "nolatecopy") begin
        check(late_copies == 0, $sformatf(
              "%0d copies of broadcasts left after their failed answer", late_copies));
      end else if (word == "repeated") begin
        // Periods of the timeout, and the ring to tile 0 and back
        void'($sscanf(line, "%s %d", word, value));
        value = value * Timeout + 4 * NumTiles + 8;
        check(repeat_seen && (repeat_delay <= longint'(value)), $sformatf(
              "lost flit sent again within %0d cycles (seen %0d, after %0d)",
              value,
              repeat_seen,
              repeat_delay
              ));
      end else if (word == "nofatal") begin
        void'($sscanf(line, "%s %d", word, tile));
        check(fatal_seen[tile] == 0, $sformatf(
              "tile %0d raised %0d fatal records, expected none", tile, fatal_seen[tile]));
      end else if (word == "expect") begin
        void'($sscanf(line, "%s %s %d %s", word, msg_name, tile, status_name));
        kind  = msg_name == "fence" ? KindFence : msg_name == "command" ? KindCmd : KindInbound;
        index = last_work(kind, tile);
        check((index >= 0) && (works[index].ok == (status_name == "ok")), $sformatf(
              "%s from tile %0d completed %s", msg_name, tile, status_name));
      end else if (word == "note") begin
        void'($sscanf(line, "%s %d", word, tile));
        check(l1_log[tile].size() != 0, $sformatf("tile %0d opened an L1 window", tile));
        if (l1_log[tile].size() != 0) noted_epoch = l1_log[tile][l1_log[tile].size()-1].epoch;
      end else if (word == "noteepoch") begin
        void'($sscanf(line, "%s %d", word, tile));
        noted_epoch = epoch[tile];
      end else if (word == "newer") begin
        void'($sscanf(line, "%s %d", word, tile));
        check(epoch_newer(epoch[tile], noted_epoch), $sformatf(
              "tile %0d epoch %0d newer than the noted %0d", tile, epoch[tile], noted_epoch));
      end else if (word == "holdtimeouts") begin
        void'($sscanf(line, "%s %d", word, value));
        check(hold_timeouts_seen >= value, $sformatf(
              "%0d hold timeout records, expected at least %0d", hold_timeouts_seen, value));
      end else if (word == "forward") begin
        check(backward_moves == 0, $sformatf("%0d tile epochs moved back", backward_moves));
      end else if (word == "stuck") begin
        void'($sscanf(line, "%s %d %d", word, tile, value));
        tile_stuck[tile] = value[0];
      end else if (word == "failures") begin
        failures_allowed = 1'b1;
        check_all_tiles  = 1'b0;
      end else if (word == "wait") begin
        void'($sscanf(line, "%s %d", word, value));
        repeat (value) @(posedge clk);
      end else if (word == "quiet") begin
        void'($sscanf(line, "%s %d", word, value));
        wait_quiet(value);
      end else if (word == "agree") begin
        wait_accept(4000);
        check_epochs_agree();
      end else if (word == "order") begin
        check(order_errors == 0, "epoch advanced only after marking and the slice's done");
      end else begin
        check(1'b0, $sformatf("unparsed case line: %s", line));
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic

  task automatic test_random(int rounds, int loss);
    begin_test($sformatf("random traffic, %0d%% loss", loss));
    failures_allowed = loss > 0;
    check_all_tiles = 1'b1;
    loss_percent = loss;
    stall_percent = 30;
    delay_max = 8;
    for (int round = 0; round < rounds; round++) begin
      fork
        for (int tile = 0; tile < NumTiles; tile++) begin
          automatic int driver_tile = tile;
          fork
            begin
              case ($urandom_range(
                  3
              ))
                0: issue_fence(driver_tile, random_op());
                1: issue_cmd(driver_tile, random_op());
                2: issue_inbound(driver_tile, random_op());
                default: ;
              endcase
            end
          join_none
        end
      join
      wait fork;
      if ($urandom_range(7) == 0) begin
        walk_hold[$urandom_range(NumTiles-1)] <= 1'b1;
      end
      if ($urandom_range(5) == 0) begin
        for (int tile = 0; tile < NumTiles; tile++) begin
          if (walk_hold[tile]) begin
            walk_hold[tile] <= 1'b0;
            send_count(tile, 1, epoch[0]);
          end
        end
        send_release($urandom_range(NumTiles - 1), $urandom_range(1), epoch[0]);
      end
      repeat ($urandom_range(40)) @(posedge clk);
    end
    for (int tile = 0; tile < NumTiles; tile++) walk_hold[tile] <= 1'b0;
    loss_percent = 0;
    wait_quiet(40000);

    // A last lossless shootdown brings a tile that missed a failed one back in step
    issue_fence(0, random_op());
    wait_quiet(8000);
    check_epochs_agree();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  string case_list;
  string case_paths[$];
  bit cases_only;
  localparam string AllForms[10] = '{
      "request",
      "cancel",
      "broadcast",
      "repeat",
      "acknowledgement",
      "release",
      "count",
      "done",
      "query",
      "query reply"
  };

  initial begin
    int seed;
    int file;
    string path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    order_errors = 0;
    cmd_rsp_errors = 0;
    unexpected_seen = 0;
    field_errors = 0;
    event_errors = 0;
    dropped_flits = 0;
    last_fatal_cycle = 0;
    ctrl = '0;
    ctrl.sdn_timeout = TimeoutWidth'(Timeout);
    ctrl.sdn_retries = RetryWidth'(Retries);
    ctrl.walk_restart_limit = 4'd2;
    ctrl.fabric_timeout = FabricTimeoutWidth'(FabricTimeout);
    for (int tile = 0; tile < NumTiles; tile++) begin
      fence_valid[tile] = 1'b0;
      cmd_valid[tile] = 1'b0;
      cluster_in_valid[tile] = 1'b0;
      fence_req[tile] = '0;
      cmd_req[tile] = '0;
      cluster_in[tile] = '0;
      walk_hold[tile] = 1'b0;
      hold_marked[tile] = 1'b1;
      release_valid[tile] = '0;
      release_epoch[tile] = '0;
      held_valid[tile] = 1'b0;
      held_count[tile] = '0;
      held_epoch[tile] = '0;
      inv_rx_valid[tile] = 1'b0;
      inv_rx[tile] = '0;
      last_due[tile] = 0;
    end
    rst_n = '0;
    repeat (5) @(posedge clk);
    rst_n = '1;
    test_name = "reset";
    $display("wren_sdn_tb: seed %0d, %0d tiles", seed, NumTiles);
    wait_accept(4000);

    // Skip the directed and random tests with +cases_only, to replay cases alone
    cases_only = $test$plusargs("cases_only");
    if (!cases_only) begin
      test_single();
      test_latency();
      test_collide();
      test_global();
      test_crossing();
      test_lost_messages();
      test_silent_tile();
      test_tile_reset();
      test_sequencer_reset();
      test_hold();
      test_clean_commands();
      test_command_pair();
      test_event_count();
    end

    // Replay every case named in the list file
    if ($value$plusargs("cases=%s", case_list)) begin
      file = $fopen(case_list, "r");
      check(file != 0, $sformatf("case list %s opens", case_list));
      while ((file != 0) && !$feof(
          file
      )) begin
        path = "";
        void'($fscanf(file, "%s\n", path));
        if (path.len() != 0) case_paths.push_back(path);
      end
      if (file != 0) $fclose(file);
      check(case_paths.size() != 0, "case list names at least one case");
      foreach (case_paths[index]) run_case(case_paths[index]);
    end

    if (!cases_only) begin
      test_random(150, 0);
      test_random(150, 5);
    end

    for (int tile = 0; tile < NumTiles; tile++) settle_fabric(tile);
    check(order_errors == 0, $sformatf("%0d epoch or marking order errors", order_errors));
    check(unexpected_seen == 0, $sformatf("%0d unexpected messages", unexpected_seen));
    check(cmd_rsp_errors == 0, $sformatf("%0d early command responses", cmd_rsp_errors));
    test_name = "message fields";
    foreach (forms_seen[form]) begin
      $display("wren_sdn_tb: %0d %s messages sent", forms_seen[form], form);
    end
    if (!cases_only) begin
      foreach (AllForms[index]) begin
        check(forms_seen.exists(AllForms[index]), $sformatf("no %s message sent", AllForms[index]));
      end
    end
    check(field_errors == 0, $sformatf("%0d messages with unused fields set", field_errors));
    check(event_errors == 0, $sformatf("%0d cycles with a wrong shootdown event", event_errors));
    $display("wren_sdn_tb: %0d flits dropped by the ring model", dropped_flits);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "wren_sdn_tb: failures");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd200_000_000);
    $display("FAIL watchdog expired in test %s", test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "wren_sdn_tb: watchdog");
  end

endmodule
