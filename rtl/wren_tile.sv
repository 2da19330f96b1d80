// Wrentham-TLB tile

module wren_tile
  import wren_pkg::*;
  import wren_regs_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type lookup_req_t = wren_lookup_req_t,
    parameter type lookup_rsp_t = wren_lookup_rsp_t,
    parameter type fence_req_t = wren_fence_req_t,
    parameter type fence_rsp_t = wren_fence_rsp_t,
    parameter type cluster_tag_t = wren_cluster_tag_t,
    parameter type ring_flits_t = wren_ring_flits_t,
    parameter type ring_credits_t = wren_ring_credits_t,
    parameter type axi_ax_t = wren_axi_ax_t,
    parameter type axi_w_t = wren_axi_w_t,
    parameter type axi_b_t = wren_axi_b_t,
    parameter type axi_r_t = wren_axi_r_t
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TileWidth-1:0] tile_id_i,

    // Instruction lookup
    input  logic        ilookup_valid_i,
    output logic        ilookup_ready_o,
    input  lookup_req_t ilookup_req_i,
    output logic        ilookup_rsp_valid_o,
    input  logic        ilookup_rsp_ready_i,
    output lookup_rsp_t ilookup_rsp_o,

    // Data lookups
    input  logic        [1:0] dlookup_valid_i,
    output logic        [1:0] dlookup_ready_o,
    input  lookup_req_t [1:0] dlookup_req_i,
    output logic        [1:0] dlookup_rsp_valid_o,
    input  logic        [1:0] dlookup_rsp_ready_i,
    output lookup_rsp_t [1:0] dlookup_rsp_o,

    // Fence port
    input  logic       fence_valid_i,
    output logic       fence_ready_o,
    input  fence_req_t fence_req_i,
    output logic       fence_rsp_valid_o,
    input  logic       fence_rsp_ready_i,
    output fence_rsp_t fence_rsp_o,

    // Command port
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  fence_req_t cmd_req_i,
    output logic       cmd_rsp_valid_o,
    input  logic       cmd_rsp_ready_i,
    output fence_rsp_t cmd_rsp_o,

    // Cluster port
    output logic         cluster_out_valid_o,
    input  logic         cluster_out_ready_i,
    output fence_req_t   cluster_out_o,
    output cluster_tag_t cluster_out_tag_o,
    input  logic         cluster_out_ack_i,
    input  cluster_tag_t cluster_out_ack_tag_i,
    input  logic         cluster_out_ack_failed_i,
    input  logic         cluster_in_valid_i,
    output logic         cluster_in_ready_o,
    input  fence_req_t   cluster_in_i,
    output logic         cluster_in_ack_o,
    output logic         cluster_in_ack_failed_o,

    // Ring
    output ring_flits_t   ring_out_o,
    input  ring_credits_t ring_out_credit_i,
    input  ring_flits_t   ring_in_i,
    output ring_credits_t ring_in_credit_o,
    output logic          link_ready_o,
    input  logic          up_link_ready_i,
    input  logic          down_link_ready_i,

    // AXI4 master
    output logic    axi_aw_valid_o,
    input  logic    axi_aw_ready_i,
    output axi_ax_t axi_aw_o,
    output logic    axi_w_valid_o,
    input  logic    axi_w_ready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_b_valid_i,
    output logic    axi_b_ready_o,
    input  axi_b_t  axi_b_i,
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ax_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,

    // APB4 slave
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic        apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pslverr_o,

    // Interrupt
    output logic irq_o
);

  logic rst_n;
  logic rst_copy_n;
  logic [TileWidth-1:0] tile_id;

  // Synchronize reset deassertion
  wren_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_no     (rst_n),
      .rst_copy_no(rst_copy_n)
  );

  // Capture the tile strap in reset
  // The strap is held steady from reset on, so a register loaded in reset takes the port's
  // input delay off the home and fill compares, which reach the L1s' fill checks in the cycle.
  // The load enable is the reset copy, because the tile-wide reset net is not buffered before
  // placement.
  always_ff @(posedge clk_i) begin
    if (!rst_copy_n) begin
      tile_id <= tile_id_i;
    end
  end

  // Tile-wide state
  logic [EpochWidth-1:0] epoch;
  logic epoch_valid;
  logic accept;
  wren_ctrl_t ctrl;
  wren_inject_t inject;
  wren_inject_t inject_done;
  wren_err_t errors[NumErrSources];
  wren_err_t sdn_unexpected;
  wren_err_t admit_ring_unexpected;
  wren_err_t admit_local_unexpected;
  wren_err_t admit_unexpected;
  wren_events_t events;

  // L1 to ring interface
  logic imiss_valid;
  logic imiss_ready;
  wren_l2_req_t imiss;
  logic dmiss_valid;
  logic dmiss_ready;
  wren_l2_req_t dmiss;
  logic ifill_valid;
  wren_l2_rsp_t ifill;
  logic dfill_valid;
  wren_l2_rsp_t dfill;

  // Admission tokens per home tile
  logic [Cfg.num_tiles-1:0] iissue_ok;
  logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] itokens_used;
  logic [Cfg.num_tiles-1:0] itoken_wanted;
  logic [Cfg.num_tiles-1:0] itoken_taken;
  logic [Cfg.num_tiles-1:0] dissue_ok;
  logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] dtokens_used;
  logic [Cfg.num_tiles-1:0] dtoken_wanted;
  logic [Cfg.num_tiles-1:0] dtoken_taken;

  // Ring interface to slice
  logic local_req_valid;
  logic local_req_ready;
  wren_l2_req_t local_req;
  logic ring_req_valid;
  wren_l2_req_t ring_req;
  logic slice_rsp_valid;
  logic slice_rsp_ready;
  wren_l2_rsp_t slice_rsp;

  // Slice to miss tracker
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

  // Miss tracker to walkers
  logic walk_valid;
  logic walk_ready;
  wren_walk_req_t walk;
  logic walk_requeued;
  logic reserve_valid;
  logic reserve_ready;
  wren_walk_req_t reserve;
  logic walk_rsp_valid;
  wren_walk_rsp_t walk_rsp;

  // Walkers to slice
  logic l2_fill_valid;
  logic l2_fill_ready;
  wren_l2_fill_t l2_fill;
  logic glookup_valid;
  logic glookup_ready;
  wren_glookup_req_t glookup;
  logic glookup_rsp_valid;
  wren_glookup_rsp_t glookup_rsp;

  // Walkers to walk caches
  logic pwc_req_valid;
  logic pwc_req_ready;
  wren_pwc_req_t pwc_req;
  logic pwc_rsp_valid;
  wren_pwc_rsp_t pwc_rsp;
  logic pwc_fill_valid;
  logic pwc_fill_ready;
  wren_pwc_fill_t pwc_fill;

  // Walkers to memory port
  logic mem_req_valid;
  logic mem_req_ready;
  wren_mem_req_t mem_req;
  logic mem_rsp_valid;
  wren_mem_rsp_t mem_rsp;

  // Shootdown engine to the rest
  logic inv_tx_valid;
  logic inv_tx_ready;
  wren_inv_msg_t inv_tx;
  logic inv_rx_valid;
  wren_inv_msg_t inv_rx;
  logic l1i_clean_valid;
  logic l1d_clean_valid;
  logic l1_clean_start;
  wren_l1_clean_t l1_clean;
  logic l2_clean_valid;
  logic l2_clean_ready;
  wren_l2_clean_t l2_clean;
  logic l2_clean_done;
  logic pwc_inv_valid;
  wren_inv_op_t pwc_inv;
  logic pwc_inv_done;
  logic mark_valid;
  wren_inv_op_t mark;
  logic [EpochWidth-1:0] mark_epoch;
  logic mark_done;
  logic walk_hold;
  logic walk_held;
  wren_requester_t hold_requester;
  logic hold_marked;
  logic irelease_valid;
  logic [EpochWidth-1:0] irelease_epoch;
  logic [ReleaseCountWidth-1:0] irelease_count;
  logic drelease_valid;
  logic [EpochWidth-1:0] drelease_epoch;
  logic [ReleaseCountWidth-1:0] drelease_count;
  logic iresync;
  logic dresync;
  logic walk_hold_held;
  logic held_valid;
  logic [HoldCountWidth-1:0] held_count;
  logic [EpochWidth-1:0] held_epoch;

  // Registers and error records
  wren_err_rec_t records[NumErrSources];
  logic [NumErrSources-1:0] record_clear;
  logic irq_enable_write;
  logic [NumSeverities-1:0] irq_enable_set;
  logic [NumSeverities-1:0] irq_enable;
  wren_inject_t inject_arm;

  // Instruction TLB
  wren_l1i #(
      .Cfg(Cfg)
  ) u_l1i (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .lookup_valid_i    (ilookup_valid_i),
      .lookup_ready_o    (ilookup_ready_o),
      .lookup_req_i      (ilookup_req_i),
      .lookup_rsp_valid_o(ilookup_rsp_valid_o),
      .lookup_rsp_ready_i(ilookup_rsp_ready_i),
      .lookup_rsp_o      (ilookup_rsp_o),
      .miss_valid_o      (imiss_valid),
      .miss_ready_i      (imiss_ready),
      .miss_req_o        (imiss),
      .fill_valid_i      (ifill_valid),
      .fill_i            (ifill),
      .issue_ok_i        (iissue_ok),
      .tokens_used_o     (itokens_used),
      .token_wanted_o    (itoken_wanted),
      .token_taken_o     (itoken_taken),
      .clean_valid_i     (l1i_clean_valid),
      .clean_start_i     (l1_clean_start),
      .clean_i           (l1_clean),
      .epoch_i           (epoch),
      .accept_i          (accept),
      .tile_id_i         (tile_id),
      .ctrl_i            (ctrl),
      .inject_i          (inject.l1i),
      .inject_done_o     (inject_done.l1i),
      .err_parity_o      (errors[ErrL1iParity]),
      .err_retry_o       (errors[ErrMissRetryI]),
      .lookup_event_o    (events.lookup[0]),
      .miss_event_o      (events.miss[0]),
      .release_valid_o   (irelease_valid),
      .release_epoch_o   (irelease_epoch),
      .release_count_o   (irelease_count),
      .resync_o          (iresync)
  );

  // Data TLB
  wren_l1d #(
      .Cfg(Cfg)
  ) u_l1d (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .lookup_valid_i    (dlookup_valid_i),
      .lookup_ready_o    (dlookup_ready_o),
      .lookup_req_i      (dlookup_req_i),
      .lookup_rsp_valid_o(dlookup_rsp_valid_o),
      .lookup_rsp_ready_i(dlookup_rsp_ready_i),
      .lookup_rsp_o      (dlookup_rsp_o),
      .miss_valid_o      (dmiss_valid),
      .miss_ready_i      (dmiss_ready),
      .miss_req_o        (dmiss),
      .fill_valid_i      (dfill_valid),
      .fill_i            (dfill),
      .issue_ok_i        (dissue_ok),
      .tokens_used_o     (dtokens_used),
      .token_wanted_o    (dtoken_wanted),
      .token_taken_o     (dtoken_taken),
      .clean_valid_i     (l1d_clean_valid),
      .clean_start_i     (l1_clean_start),
      .clean_i           (l1_clean),
      .epoch_i           (epoch),
      .accept_i          (accept),
      .tile_id_i         (tile_id),
      .ctrl_i            (ctrl),
      .inject_i          (inject.l1d),
      .inject_done_o     (inject_done.l1d),
      .err_parity_o      (errors[ErrL1dParity]),
      .err_retry_o       (errors[ErrMissRetryD]),
      .lookup_event_o    (events.lookup[2:1]),
      .miss_event_o      (events.miss[2:1]),
      .release_valid_o   (drelease_valid),
      .release_epoch_o   (drelease_epoch),
      .release_count_o   (drelease_count),
      .resync_o          (dresync)
  );

  // Ring interface
  wren_rni #(
      .Cfg(Cfg)
  ) u_rni (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .link_rst_ni      (rst_copy_n),
      .tile_id_i        (tile_id),
      .imiss_valid_i    (imiss_valid),
      .imiss_ready_o    (imiss_ready),
      .imiss_i          (imiss),
      .dmiss_valid_i    (dmiss_valid),
      .dmiss_ready_o    (dmiss_ready),
      .dmiss_i          (dmiss),
      .itokens_used_i   (itokens_used),
      .itoken_wanted_i  (itoken_wanted),
      .itoken_taken_i   (itoken_taken),
      .iissue_ok_o      (iissue_ok),
      .dtokens_used_i   (dtokens_used),
      .dtoken_wanted_i  (dtoken_wanted),
      .dtoken_taken_i   (dtoken_taken),
      .dissue_ok_o      (dissue_ok),
      .ifill_valid_o    (ifill_valid),
      .ifill_o          (ifill),
      .dfill_valid_o    (dfill_valid),
      .dfill_o          (dfill),
      .local_req_valid_o(local_req_valid),
      .local_req_ready_i(local_req_ready),
      .local_req_o      (local_req),
      .ring_req_valid_o (ring_req_valid),
      .ring_req_o       (ring_req),
      .slice_rsp_valid_i(slice_rsp_valid),
      .slice_rsp_ready_o(slice_rsp_ready),
      .slice_rsp_i      (slice_rsp),
      .inv_tx_valid_i   (inv_tx_valid),
      .inv_tx_ready_o   (inv_tx_ready),
      .inv_tx_i         (inv_tx),
      .inv_rx_valid_o   (inv_rx_valid),
      .inv_rx_o         (inv_rx),
      .ring_out_o       (ring_out_o),
      .ring_out_credit_i(ring_out_credit_i),
      .ring_in_i        (ring_in_i),
      .ring_in_credit_o (ring_in_credit_o),
      .link_ready_o     (link_ready_o),
      .up_link_ready_i  (up_link_ready_i),
      .down_link_ready_i(down_link_ready_i),
      .inject_i         ({inject.ring_req, inject.ring_rsp, inject.ring_inv}),
      .inject_done_o    ({inject_done.ring_req, inject_done.ring_rsp, inject_done.ring_inv}),
      .err_req_o        (errors[ErrRingReq]),
      .err_rsp_o        (errors[ErrRingRsp]),
      .err_inv_o        (errors[ErrRingInv])
  );

  // Tag the answers of a walk while it holds the sequencer
  assign walk_hold_held = walk_hold && walk_held;

  // L2 slice
  wren_l2s #(
      .Cfg(Cfg)
  ) u_l2s (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .local_req_valid_i  (local_req_valid),
      .local_req_ready_o  (local_req_ready),
      .local_req_i        (local_req),
      .ring_req_valid_i   (ring_req_valid),
      .ring_req_i         (ring_req),
      .rsp_valid_o        (slice_rsp_valid),
      .rsp_ready_i        (slice_rsp_ready),
      .rsp_o              (slice_rsp),
      .fill_valid_i       (l2_fill_valid),
      .fill_ready_o       (l2_fill_ready),
      .fill_i             (l2_fill),
      .glookup_valid_i    (glookup_valid),
      .glookup_ready_o    (glookup_ready),
      .glookup_i          (glookup),
      .glookup_rsp_valid_o(glookup_rsp_valid),
      .glookup_rsp_o      (glookup_rsp),
      .clean_valid_i      (l2_clean_valid),
      .clean_ready_o      (l2_clean_ready),
      .clean_i            (l2_clean),
      .clean_done_o       (l2_clean_done),
      .epoch_i            (epoch),
      .epoch_valid_i      (epoch_valid),
      .tile_id_i          (tile_id),
      .ctrl_i             (ctrl),
      .inject_single_i    (inject.l2_single),
      .inject_double_i    (inject.l2_double),
      .inject_done_o      ({inject_done.l2_double, inject_done.l2_single}),
      .err_single_o       (errors[ErrL2Single]),
      .err_double_o       (errors[ErrL2Double]),
      .err_admit_ring_o   (admit_ring_unexpected),
      .err_admit_local_o  (admit_local_unexpected),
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
      .answer_i           (answer),
      .hit_event_o        (events.l2_hit),
      .miss_event_o       (events.l2_miss)
  );

  // Miss tracker
  wren_mtq #(
      .Cfg(Cfg)
  ) u_mtq (
      .clk_i           (clk_i),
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
      .hold_valid_i    (walk_hold_held),
      .hold_requester_i(hold_requester),
      .held_valid_o    (held_valid),
      .held_count_o    (held_count),
      .held_epoch_o    (held_epoch),
      .merge_event_o   (events.merge)
  );

  // Walkers
  wren_ptw #(
      .Cfg(Cfg)
  ) u_ptw (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .walk_valid_i       (walk_valid),
      .walk_ready_o       (walk_ready),
      .walk_i             (walk),
      .walk_requeued_i    (walk_requeued),
      .reserve_valid_i    (reserve_valid),
      .reserve_ready_o    (reserve_ready),
      .reserve_i          (reserve),
      .walk_rsp_valid_o   (walk_rsp_valid),
      .walk_rsp_o         (walk_rsp),
      .fill_valid_o       (l2_fill_valid),
      .fill_ready_i       (l2_fill_ready),
      .fill_o             (l2_fill),
      .glookup_valid_o    (glookup_valid),
      .glookup_ready_i    (glookup_ready),
      .glookup_o          (glookup),
      .glookup_rsp_valid_i(glookup_rsp_valid),
      .glookup_rsp_i      (glookup_rsp),
      .pwc_req_valid_o    (pwc_req_valid),
      .pwc_req_ready_i    (pwc_req_ready),
      .pwc_req_o          (pwc_req),
      .pwc_rsp_valid_i    (pwc_rsp_valid),
      .pwc_rsp_i          (pwc_rsp),
      .pwc_fill_valid_o   (pwc_fill_valid),
      .pwc_fill_ready_i   (pwc_fill_ready),
      .pwc_fill_o         (pwc_fill),
      .mem_req_valid_o    (mem_req_valid),
      .mem_req_ready_i    (mem_req_ready),
      .mem_req_o          (mem_req),
      .mem_rsp_valid_i    (mem_rsp_valid),
      .mem_rsp_i          (mem_rsp),
      .mark_valid_i       (mark_valid),
      .mark_i             (mark),
      .mark_epoch_i       (mark_epoch),
      .mark_done_o        (mark_done),
      .walk_hold_o        (walk_hold),
      .hold_requester_o   (hold_requester),
      .hold_marked_o      (hold_marked),
      .epoch_i            (epoch),
      .ctrl_i             (ctrl),
      .walk_event_o       (events.walk),
      .busy_count_o       (events.walkers_busy),
      .ad_update_event_o  (events.ad_update),
      .excl_fail_event_o  (events.excl_fail)
  );

  // Walk caches
  wren_pwc #(
      .Cfg(Cfg)
  ) u_pwc (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (pwc_req_valid),
      .req_ready_o  (pwc_req_ready),
      .req_i        (pwc_req),
      .rsp_valid_o  (pwc_rsp_valid),
      .rsp_o        (pwc_rsp),
      .fill_valid_i (pwc_fill_valid),
      .fill_ready_o (pwc_fill_ready),
      .fill_i       (pwc_fill),
      .inv_valid_i  (pwc_inv_valid),
      .inv_i        (pwc_inv),
      .inv_done_o   (pwc_inv_done),
      .inject_i     (inject.pwc),
      .inject_done_o(inject_done.pwc),
      .err_parity_o (errors[ErrPwcParity]),
      .hit_s_event_o(events.pwc_hit_s),
      .hit_g_event_o(events.pwc_hit_g)
  );

  // Memory port
  wren_axi #(
      .Cfg(Cfg)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .mem_req_valid_i(mem_req_valid),
      .mem_req_ready_o(mem_req_ready),
      .mem_req_i      (mem_req),
      .mem_rsp_valid_o(mem_rsp_valid),
      .mem_rsp_o      (mem_rsp),
      .aw_valid_o     (axi_aw_valid_o),
      .aw_ready_i     (axi_aw_ready_i),
      .aw_o           (axi_aw_o),
      .w_valid_o      (axi_w_valid_o),
      .w_ready_i      (axi_w_ready_i),
      .w_o            (axi_w_o),
      .b_valid_i      (axi_b_valid_i),
      .b_ready_o      (axi_b_ready_o),
      .b_i            (axi_b_i),
      .ar_valid_o     (axi_ar_valid_o),
      .ar_ready_i     (axi_ar_ready_i),
      .ar_o           (axi_ar_o),
      .r_valid_i      (axi_r_valid_i),
      .r_ready_o      (axi_r_ready_o),
      .r_i            (axi_r_i),
      .err_o          (errors[ErrAxi])
  );

  // Shootdown engine
  wren_sdn #(
      .Cfg          (Cfg),
      .fence_req_t  (fence_req_t),
      .fence_rsp_t  (fence_rsp_t),
      .cluster_tag_t(cluster_tag_t)
  ) u_sdn (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .tile_id_i               (tile_id),
      .fence_valid_i           (fence_valid_i),
      .fence_ready_o           (fence_ready_o),
      .fence_i                 (fence_req_i),
      .fence_rsp_valid_o       (fence_rsp_valid_o),
      .fence_rsp_ready_i       (fence_rsp_ready_i),
      .fence_rsp_o             (fence_rsp_o),
      .resync_i                (iresync || dresync),
      .cmd_valid_i             (cmd_valid_i),
      .cmd_ready_o             (cmd_ready_o),
      .cmd_i                   (cmd_req_i),
      .cmd_rsp_valid_o         (cmd_rsp_valid_o),
      .cmd_rsp_ready_i         (cmd_rsp_ready_i),
      .cmd_rsp_o               (cmd_rsp_o),
      .cluster_out_valid_o     (cluster_out_valid_o),
      .cluster_out_ready_i     (cluster_out_ready_i),
      .cluster_out_o           (cluster_out_o),
      .cluster_out_tag_o       (cluster_out_tag_o),
      .cluster_out_ack_i       (cluster_out_ack_i),
      .cluster_out_ack_tag_i   (cluster_out_ack_tag_i),
      .cluster_out_ack_failed_i(cluster_out_ack_failed_i),
      .cluster_in_valid_i      (cluster_in_valid_i),
      .cluster_in_ready_o      (cluster_in_ready_o),
      .cluster_in_i            (cluster_in_i),
      .cluster_in_ack_o        (cluster_in_ack_o),
      .cluster_in_ack_failed_o (cluster_in_ack_failed_o),
      .inv_tx_valid_o          (inv_tx_valid),
      .inv_tx_ready_i          (inv_tx_ready),
      .inv_tx_o                (inv_tx),
      .inv_rx_valid_i          (inv_rx_valid),
      .inv_rx_i                (inv_rx),
      .epoch_o                 (epoch),
      .epoch_valid_o           (epoch_valid),
      .accept_o                (accept),
      .l1i_clean_valid_o       (l1i_clean_valid),
      .l1d_clean_valid_o       (l1d_clean_valid),
      .l1_clean_start_o        (l1_clean_start),
      .l1_clean_o              (l1_clean),
      .l2_clean_valid_o        (l2_clean_valid),
      .l2_clean_ready_i        (l2_clean_ready),
      .l2_clean_o              (l2_clean),
      .l2_clean_done_i         (l2_clean_done),
      .pwc_inv_valid_o         (pwc_inv_valid),
      .pwc_inv_o               (pwc_inv),
      .pwc_inv_done_i          (pwc_inv_done),
      .mark_valid_o            (mark_valid),
      .mark_o                  (mark),
      .mark_epoch_o            (mark_epoch),
      .mark_done_i             (mark_done),
      .walk_hold_i             (walk_hold),
      .hold_marked_i           (hold_marked),
      .walk_held_o             (walk_held),
      .irelease_valid_i        (irelease_valid),
      .irelease_epoch_i        (irelease_epoch),
      .irelease_count_i        (irelease_count),
      .drelease_valid_i        (drelease_valid),
      .drelease_epoch_i        (drelease_epoch),
      .drelease_count_i        (drelease_count),
      .held_valid_i            (held_valid),
      .held_count_i            (held_count),
      .held_epoch_i            (held_epoch),
      .ctrl_i                  (ctrl),
      .err_retry_o             (errors[ErrInvRetry]),
      .err_fatal_o             (errors[ErrSdnFatal]),
      .err_unexpected_o        (sdn_unexpected),
      .shootdown_event_o       (events.shootdown),
      .retransmit_event_o      (events.retransmit)
  );

  // Hold a local admission drop behind a ring drop of the same cycle
  wren_err_merge u_admit_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .first_i (admit_ring_unexpected),
      .second_i(admit_local_unexpected),
      .err_o   (admit_unexpected)
  );

  // Share the unexpected-message record between the shootdown engine and slice admission
  wren_err_merge u_unexpected_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .first_i (sdn_unexpected),
      .second_i(admit_unexpected),
      .err_o   (errors[ErrUnexpected])
  );

  // Error records
  wren_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .err_i             (errors),
      .irq_o             (irq_o),
      .inject_o          (inject),
      .inject_done_i     (inject_done),
      .rec_o             (records),
      .clear_i           (record_clear),
      .irq_enable_write_i(irq_enable_write),
      .irq_enable_i      (irq_enable_set),
      .irq_enable_o      (irq_enable),
      .inject_arm_i      (inject_arm)
  );

  // Registers and counters
  wren_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .tile_id_i             (tile_id),
      .psel_i                (apb_psel_i),
      .penable_i             (apb_penable_i),
      .pwrite_i              (apb_pwrite_i),
      .paddr_i               (apb_paddr_i),
      .pwdata_i              (apb_pwdata_i),
      .pstrb_i               (apb_pstrb_i),
      .pprot_i               (apb_pprot_i),
      .pready_o              (apb_pready_o),
      .prdata_o              (apb_prdata_o),
      .pslverr_o             (apb_pslverr_o),
      .ctrl_o                (ctrl),
      .events_i              (events),
      .ras_rec_i             (records),
      .ras_irq_i             (irq_o),
      .ras_clear_o           (record_clear),
      .ras_irq_enable_write_o(irq_enable_write),
      .ras_irq_enable_o      (irq_enable_set),
      .ras_irq_enable_i      (irq_enable),
      .ras_inject_arm_o      (inject_arm),
      .ras_inject_i          (inject)
  );

  // Assertions
  TileIdSteady :
  assert property (@(posedge clk_i) disable iff (!rst_n) tile_id == tile_id_i);

  RingDropAhead :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    admit_ring_unexpected.valid |-> admit_unexpected == admit_ring_unexpected);

  LocalDropHeld :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    admit_ring_unexpected.valid && admit_local_unexpected.valid |=> admit_unexpected.valid);

endmodule
