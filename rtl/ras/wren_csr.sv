// APB4 registers and event counters

module wren_csr
  import wren_pkg::*;
  import wren_regs_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type ctrl_t = wren_ctrl_t,
    parameter type events_t = wren_events_t,
    parameter type rec_t = wren_err_rec_t,
    parameter type inject_t = wren_inject_t
) (
    input logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by assertions
    input logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [TileWidth-1:0] tile_id_i,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [RegAddrWidth-1:0] paddr_i,
    input  logic [RegDataWidth-1:0] pwdata_i,
    input  logic [RegStrbWidth-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready_o,
    output logic [RegDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // Control and events
    output ctrl_t   ctrl_o,
    input  events_t events_i,

    // RAS register interface
    input  rec_t                        ras_rec_i             [NumErrSources],
    input  logic                        ras_irq_i,
    output logic    [NumErrSources-1:0] ras_clear_o,
    output logic                        ras_irq_enable_write_o,
    output logic    [NumSeverities-1:0] ras_irq_enable_o,
    input  logic    [NumSeverities-1:0] ras_irq_enable_i,
    output inject_t                     ras_inject_arm_o,
    input  inject_t                     ras_inject_i
);

  localparam int unsigned IncrementWidth = $bits(events_i.walkers_busy);
  localparam int unsigned HalfWidth = CounterWidth / 2;
  localparam logic [RegAddrWidth-1:0] RecSpan = RegAddrWidth'(NumErrSources * EntryStride);
  localparam logic [RegAddrWidth-1:0] CntSpan = RegAddrWidth'(NumCounters * EntryStride);
  localparam logic [EntryStrideBits-1:0] RecStatusSlot = RecStatusWord[EntryStrideBits-1:0];
  localparam logic [EntryStrideBits-1:0] RecInfoSlot = RecInfoWord[EntryStrideBits-1:0];
  localparam logic [EntryStrideBits-1:0] CntLowSlot = CntLowWord[EntryStrideBits-1:0];
  localparam logic [EntryStrideBits-1:0] CntHighSlot = CntHighWord[EntryStrideBits-1:0];

  localparam wren_id_reg_t IdValue = '{ident: IdIdent, major: IdMajor, minor: IdMinor};

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelConfig0,
    SelConfig1,
    SelConfig2,
    SelMissCtrl,
    SelSdnCtrl,
    SelWalkCtrl,
    SelEnable,
    SelFabricCtrl,
    SelRasStatus,
    SelIrqEnable,
    SelInject,
    SelRecStatus,
    SelRecInfo,
    SelCntLow,
    SelCntHigh
  } wren_reg_sel_e;

  // Control reset values
  function automatic ctrl_t ctrl_reset();
    ctrl_t value;
    value = '0;
    value.miss_timeout = TimeoutWidth'(Cfg.miss_timeout);
    value.miss_retries = RetryWidth'(Cfg.miss_retries);
    value.sdn_timeout = TimeoutWidth'(Cfg.sdn_timeout);
    value.sdn_retries = RetryWidth'(Cfg.sdn_retries);
    value.walk_restart_limit = RetryWidth'(Cfg.walk_restart_limit);
    value.pwc_enable = 1'b1;
    value.l2_enable = 1'b1;
    value.fabric_timeout = FabricTimeoutWidth'(Cfg.fabric_timeout);
    return value;
  endfunction

  localparam ctrl_t CtrlReset = ctrl_reset();

  // Merge written byte lanes
  function automatic logic [RegDataWidth-1:0] merge_bytes(logic [RegDataWidth-1:0] old_value,
                                                          logic [RegDataWidth-1:0] new_value,
                                                          logic [RegDataWidth-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Transfer state
  logic start;
  logic busy_q;
  logic error_q;
  logic [RegDataWidth-1:0] rdata_q;
  logic [HalfWidth-1:0] snapshot_q;
  wren_reg_sel_e write_sel_q;
  logic [RegIndexWidth-1:0] write_index_q;
  logic [RegDataWidth-1:0] write_data_q;
  logic [RegDataWidth-1:0] write_mask_q;
  logic [RegDataWidth-1:0] write_bits;

  // Address decode
  logic [RegAddrWidth-1:0] rec_offset;
  logic [RegAddrWidth-1:0] cnt_offset;
  wren_reg_sel_e access_sel;
  logic [RegIndexWidth-1:0] access_index;
  logic [RegDataWidth-1:0] strobe_mask;

  // Register images
  ctrl_t ctrl_q;
  ctrl_t ctrl_next;
  wren_config0_reg_t config0;
  wren_config1_reg_t config1;
  wren_config2_reg_t config2;
  wren_timeout_reg_t miss_image;
  wren_timeout_reg_t sdn_image;
  wren_walk_ctrl_reg_t walk_image;
  wren_enable_reg_t enable_image;
  wren_fabric_ctrl_reg_t fabric_image;
  wren_ras_status_reg_t ras_status_image;
  wren_irq_enable_reg_t irq_enable_image;
  wren_inject_reg_t inject_image;
  wren_rec_status_reg_t rec_status_image;
  logic [ErrInfoWidth-1:0] rec_info_image;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits are not stored
  wren_timeout_reg_t timeout_written;
  wren_walk_ctrl_reg_t walk_written;
  wren_enable_reg_t enable_written;
  wren_fabric_ctrl_reg_t fabric_written;
  wren_irq_enable_reg_t irq_enable_written;
  wren_inject_reg_t inject_written;
  wren_rec_status_reg_t rec_status_written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RegDataWidth-1:0] read_value;

  // Counters
  events_t events_q;
  logic [IncrementWidth-1:0] increment[NumCounters];
  logic [NumCounters-1:0] counter_clear;
  logic [CounterWidth-1:0] count[NumCounters];
  logic [CounterWidth-1:0] selected_count;

  // Decode the address
  assign rec_offset = paddr_i - RegRecBase;
  assign cnt_offset = paddr_i - RegCntBase;

  always_comb begin
    access_sel   = SelNone;
    access_index = '0;
    if (rec_offset < RecSpan) begin
      access_index = rec_offset[EntryStrideBits+:RegIndexWidth];
      if (rec_offset[EntryStrideBits-1:0] == RecStatusSlot) begin
        access_sel = SelRecStatus;
      end else if (rec_offset[EntryStrideBits-1:0] == RecInfoSlot) begin
        access_sel = SelRecInfo;
      end
    end else if (cnt_offset < CntSpan) begin
      access_index = cnt_offset[EntryStrideBits+:RegIndexWidth];
      if (cnt_offset[EntryStrideBits-1:0] == CntLowSlot) begin
        access_sel = SelCntLow;
      end else if (cnt_offset[EntryStrideBits-1:0] == CntHighSlot) begin
        access_sel = SelCntHigh;
      end
    end else begin
      unique case (paddr_i)
        RegId: access_sel = SelId;
        RegConfig0: access_sel = SelConfig0;
        RegConfig1: access_sel = SelConfig1;
        RegConfig2: access_sel = SelConfig2;
        RegMissCtrl: access_sel = SelMissCtrl;
        RegSdnCtrl: access_sel = SelSdnCtrl;
        RegWalkCtrl: access_sel = SelWalkCtrl;
        RegEnable: access_sel = SelEnable;
        RegFabricCtrl: access_sel = SelFabricCtrl;
        RegRasStatus: access_sel = SelRasStatus;
        RegRasIrqEnable: access_sel = SelIrqEnable;
        RegRasInject: access_sel = SelInject;
        default: access_sel = SelNone;
      endcase
    end
  end

  // Build identification images
  always_comb begin
    config0 = '0;
    config0.tile_id = tile_id_i;
    config0.num_tiles = TilesFieldWidth'(Cfg.num_tiles);
    config0.l1i_entries = CountFieldWidth'(Cfg.l1i_entries);
    config0.l1d_entries = CountFieldWidth'(Cfg.l1d_entries);
    config0.mtq_entries = CountFieldWidth'(Cfg.mtq_entries);

    config1 = '0;
    config1.l2_sets = SetsFieldWidth'(Cfg.l2_sets);
    config1.l2_ways = CountFieldWidth'(Cfg.l2_ways);
    config1.walkers = CountFieldWidth'(Cfg.walkers);

    config2 = '0;
    config2.pwc_s_entries = CountFieldWidth'(Cfg.pwc_s_entries);
    config2.pwc_g_entries = CountFieldWidth'(Cfg.pwc_g_entries);
    config2.l1i_miss_entries = CountFieldWidth'(Cfg.l1i_miss_entries);
    config2.l1d_miss_entries = CountFieldWidth'(Cfg.l1d_miss_entries);
  end

  // Build control and RAS images
  always_comb begin
    miss_image = '0;
    miss_image.timeout = ctrl_q.miss_timeout;
    miss_image.retries = ctrl_q.miss_retries;

    sdn_image = '0;
    sdn_image.timeout = ctrl_q.sdn_timeout;
    sdn_image.retries = ctrl_q.sdn_retries;

    walk_image = '0;
    walk_image.restart_limit = ctrl_q.walk_restart_limit;

    enable_image = '0;
    enable_image.pwc_enable = ctrl_q.pwc_enable;
    enable_image.l2_enable = ctrl_q.l2_enable;

    fabric_image = '0;
    fabric_image.timeout = ctrl_q.fabric_timeout;

    ras_status_image = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      ras_status_image.valid[s] = ras_rec_i[s].valid;
    end
    ras_status_image.irq = ras_irq_i;

    irq_enable_image = '0;
    irq_enable_image.severity = ras_irq_enable_i;

    inject_image = '0;
    inject_image.inject = wren_inject_t'(ras_inject_i);
  end

  // Select the addressed record and counter
  always_comb begin
    rec_status_image = '0;
    rec_info_image   = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      if (access_index == RegIndexWidth'(s)) begin
        rec_status_image.valid = ras_rec_i[s].valid;
        rec_status_image.severity = ras_rec_i[s].severity;
        rec_status_image.overflow = ras_rec_i[s].overflow;
        rec_status_image.count = ras_rec_i[s].count;
        rec_info_image = ras_rec_i[s].info;
      end
    end

    selected_count = '0;
    for (int n = 0; n < NumCounters; n++) begin
      if (access_index == RegIndexWidth'(n)) begin
        selected_count = count[n];
      end
    end
  end

  // Select read data
  always_comb begin
    unique case (access_sel)
      SelId: read_value = IdValue;
      SelConfig0: read_value = config0;
      SelConfig1: read_value = config1;
      SelConfig2: read_value = config2;
      SelMissCtrl: read_value = miss_image;
      SelSdnCtrl: read_value = sdn_image;
      SelWalkCtrl: read_value = walk_image;
      SelEnable: read_value = enable_image;
      SelFabricCtrl: read_value = fabric_image;
      SelRasStatus: read_value = ras_status_image;
      SelIrqEnable: read_value = irq_enable_image;
      SelInject: read_value = inject_image;
      SelRecStatus: read_value = rec_status_image;
      SelRecInfo: read_value = rec_info_image;
      SelCntLow: read_value = selected_count[HalfWidth-1:0];
      SelCntHigh: read_value = snapshot_q;
      default: read_value = '0;
    endcase
  end

  // Expand byte strobes
  always_comb begin
    for (int b = 0; b < RegStrbWidth; b++) begin
      strobe_mask[b*8+:8] = {8{pstrb_i[b]}};
    end
  end

  // Capture a transfer in its first cycle
  // An access phase with no captured setup phase is captured on sight and
  // answered a cycle later, so a transfer held across a reset still completes.
  assign start = psel_i && !busy_q;
  assign pready_o = busy_q && psel_i && penable_i;
  assign pslverr_o = pready_o && error_q;
  assign prdata_o = rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      snapshot_q <= '0;
      write_sel_q <= SelNone;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (pready_o || !psel_i) begin
        busy_q <= 1'b0;
      end

      write_sel_q <= SelNone;
      if (start) begin
        error_q <= access_sel == SelNone;
        rdata_q <= pwrite_i ? '0 : read_value;
        if (pwrite_i) begin
          write_sel_q <= access_sel;
        end

        // Latch the high half beside the low half
        if (!pwrite_i && access_sel == SelCntLow) begin
          snapshot_q <= selected_count[CounterWidth-1:HalfWidth];
        end
      end
    end
  end

  // Hold write operands
  always_ff @(posedge clk_i) begin
    if (start) begin
      write_index_q <= access_index;
      write_data_q  <= pwdata_i;
      write_mask_q  <= strobe_mask;
    end
  end

  assign write_bits = write_data_q & write_mask_q;

  // Apply control writes
  always_comb begin
    ctrl_next = ctrl_q;
    timeout_written = '0;
    walk_written = wren_walk_ctrl_reg_t'(merge_bytes(walk_image, write_data_q, write_mask_q));
    enable_written = wren_enable_reg_t'(merge_bytes(enable_image, write_data_q, write_mask_q));
    fabric_written = wren_fabric_ctrl_reg_t'(merge_bytes(fabric_image, write_data_q, write_mask_q));
    unique case (write_sel_q)
      SelMissCtrl: begin
        timeout_written = wren_timeout_reg_t'(merge_bytes(miss_image, write_data_q, write_mask_q));
        ctrl_next.miss_timeout = timeout_written.timeout;
        ctrl_next.miss_retries = timeout_written.retries;
      end
      SelSdnCtrl: begin
        timeout_written = wren_timeout_reg_t'(merge_bytes(sdn_image, write_data_q, write_mask_q));
        ctrl_next.sdn_timeout = timeout_written.timeout;
        ctrl_next.sdn_retries = timeout_written.retries;
      end
      SelWalkCtrl: begin
        ctrl_next.walk_restart_limit = walk_written.restart_limit;
      end
      SelEnable: begin
        ctrl_next.pwc_enable = enable_written.pwc_enable;
        ctrl_next.l2_enable  = enable_written.l2_enable;
      end
      SelFabricCtrl: begin
        ctrl_next.fabric_timeout = fabric_written.timeout;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= CtrlReset;
    end else begin
      ctrl_q <= ctrl_next;
    end
  end

  assign ctrl_o = ctrl_q;

  // Drive RAS writes
  always_comb begin
    rec_status_written = wren_rec_status_reg_t'(write_bits);
    irq_enable_written =
        wren_irq_enable_reg_t'(merge_bytes(irq_enable_image, write_data_q, write_mask_q));
    inject_written = wren_inject_reg_t'(write_bits);

    for (int s = 0; s < NumErrSources; s++) begin
      ras_clear_o[s] = (write_sel_q == SelRecStatus) && (write_index_q == RegIndexWidth'(s))
          && rec_status_written.valid;
    end
    ras_irq_enable_write_o = write_sel_q == SelIrqEnable;
    ras_irq_enable_o = irq_enable_written.severity;
    ras_inject_arm_o = (write_sel_q == SelInject) ? inject_t'(inject_written.inject) : '0;
  end

  // Register events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // Route events to counters
  always_comb begin
    increment[CntLookupI] = IncrementWidth'(events_q.lookup[0]);
    increment[CntLookupD0] = IncrementWidth'(events_q.lookup[1]);
    increment[CntLookupD1] = IncrementWidth'(events_q.lookup[2]);
    increment[CntMissI] = IncrementWidth'(events_q.miss[0]);
    increment[CntMissD0] = IncrementWidth'(events_q.miss[1]);
    increment[CntMissD1] = IncrementWidth'(events_q.miss[2]);
    increment[CntL2Hit] = IncrementWidth'(events_q.l2_hit);
    increment[CntL2Miss] = IncrementWidth'(events_q.l2_miss);
    increment[CntWalk] = IncrementWidth'(events_q.walk);
    increment[CntWalkCycles] = events_q.walkers_busy;
    increment[CntPwcHitS] = IncrementWidth'(events_q.pwc_hit_s);
    increment[CntPwcHitG] = IncrementWidth'(events_q.pwc_hit_g);
    increment[CntMerge] = IncrementWidth'(events_q.merge);
    increment[CntAdUpdate] = IncrementWidth'(events_q.ad_update);
    increment[CntExclFail] = IncrementWidth'(events_q.excl_fail);
    increment[CntShootdown] = IncrementWidth'(events_q.shootdown);
    increment[CntRetransmit] = IncrementWidth'(events_q.retransmit);
  end

  // Clear counters on a write to either half
  always_comb begin
    for (int n = 0; n < NumCounters; n++) begin
      counter_clear[n] = (write_sel_q inside {SelCntLow, SelCntHigh})
          && (write_index_q == RegIndexWidth'(n)) && (write_mask_q != '0);
    end
  end

  for (genvar n = 0; n < NumCounters; n++) begin : gen_counters
    wren_event_counter #(
        .Width(CounterWidth),
        .IncrementWidth(IncrementWidth)
    ) u_counter (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .clear_i(counter_clear[n]),
        .increment_i(increment[n]),
        .count_o(count[n])
    );
  end

  // Assertions
  initial begin
    assert (Cfg.num_tiles < (1 << TilesFieldWidth) && Cfg.l2_sets < (1 << SetsFieldWidth))
    else $error("wren_csr: configuration does not fit the identification fields");
    assert (Cfg.miss_timeout < (1 << TimeoutWidth) && Cfg.sdn_timeout < (1 << TimeoutWidth) &&
            Cfg.fabric_timeout < (1 << FabricTimeoutWidth))
    else $error("wren_csr: timeout reset value does not fit its field");
    assert (EntryStride == (1 << EntryStrideBits) && NumCounters < (1 << RegIndexWidth))
    else $error("wren_csr: record and counter blocks do not match their index fields");
  end

  EnableNeedsSelect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !penable_i || psel_i);

  TransferHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      psel_i && !pready_o && rst_ni
  ) || (psel_i && paddr_i == $past(
      paddr_i
  ) && pwrite_i == $past(
      pwrite_i
  ) && pwdata_i == $past(
      pwdata_i
  )));

  ReadyOnlyInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pready_o || (psel_i && penable_i));

  ErrorOnlyWithReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pslverr_o || pready_o);

  NoWaitAfterSetup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(penable_i && $past(
      psel_i && !penable_i && rst_ni
  )) || pready_o);

  WriteInAccessPhase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_sel_q == SelNone) || pready_o);

  IndexInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(access_sel inside {SelRecStatus, SelRecInfo}) || (access_index < RegIndexWidth'(NumErrSources)));

  CounterIndexInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(access_sel inside {SelCntLow, SelCntHigh}) || (access_index < RegIndexWidth'(NumCounters)));

  ClearsOneRecord :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ras_clear_o & (ras_clear_o - 1'b1)) == '0);

endmodule
