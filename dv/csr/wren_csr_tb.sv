// Register unit testbench

module wren_csr_tb;
  import wren_pkg::*;
  import wren_regs_pkg::*;
  import wren_csr_tb_pkg::*;

  localparam wren_cfg_t Cfg = WrenCfgDefault;
  localparam longint unsigned WatchdogCycles = 1_500_000;
  localparam int unsigned MaxWaitStates = 16;
  localparam int unsigned InjectTargets = $bits(wren_inject_t);

  logic clk;
  logic rst_n;
  logic [TileWidth-1:0] tile_id;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Unit ports
  wren_ctrl_t ctrl;
  wren_events_t events;
  wren_err_t err[NumErrSources];
  wren_inject_t inject;
  wren_inject_t inject_done;
  logic irq;

  // Register interface between the two units
  wren_err_rec_t rec[NumErrSources];
  logic [NumErrSources-1:0] rec_clear;
  logic irq_enable_write;
  logic [NumSeverities-1:0] irq_enable_wdata;
  logic [NumSeverities-1:0] irq_enable;
  wren_inject_t inject_arm;

  // Traffic controls
  bit event_traffic;
  int unsigned event_percent;
  bit error_traffic;
  int unsigned error_percent;
  bit done_stall;
  int unsigned done_delay_max;
  bit hold_through_reset;

  // Results
  int unsigned passed;
  int unsigned failed;
  int unsigned test_start;
  string test_name;
  string header_path;

  // Units under test
  wren_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tile_id_i(tile_id),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .ctrl_o(ctrl),
      .events_i(events),
      .ras_rec_i(rec),
      .ras_irq_i(irq),
      .ras_clear_o(rec_clear),
      .ras_irq_enable_write_o(irq_enable_write),
      .ras_irq_enable_o(irq_enable_wdata),
      .ras_irq_enable_i(irq_enable),
      .ras_inject_arm_o(inject_arm),
      .ras_inject_i(inject)
  );

  wren_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i(clk),
      .rst_ni(rst_n),
      .err_i(err),
      .irq_o(irq),
      .inject_o(inject),
      .inject_done_i(inject_done),
      .rec_o(rec),
      .clear_i(rec_clear),
      .irq_enable_write_i(irq_enable_write),
      .irq_enable_i(irq_enable_wdata),
      .irq_enable_o(irq_enable),
      .inject_arm_i(inject_arm)
  );

  wren_csr_model #(
      .Cfg(Cfg)
  ) u_model (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tile_id_i(tile_id),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pready_i(pready),
      .prdata_i(prdata),
      .pslverr_i(pslverr),
      .ctrl_i(ctrl),
      .events_i(events),
      .err_i(err),
      .inject_i(inject),
      .inject_done_i(inject_done),
      .irq_i(irq)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired in %s at cycle %0d", test_name, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Drive random events
  always @(posedge clk) begin
    logic [$bits(wren_events_t)-1:0] bits;
    if (event_traffic) begin
      for (int b = 0; b < $bits(wren_events_t); b++) begin
        bits[b] = $urandom_range(99) < event_percent;
      end
      events <= wren_events_t'(bits);
    end
  end

  // Drive random errors
  always @(posedge clk) begin
    if (error_traffic) begin
      for (int s = 0; s < NumErrSources; s++) begin
        err[s].valid <= $urandom_range(99) < error_percent;
        err[s].severity <= wren_severity_e'($urandom_range(3));
        err[s].info <= $urandom;
      end
    end
  end

  // Answer injections after a random delay
  always @(posedge clk or negedge rst_n) begin
    static bit waiting[InjectTargets];
    static bit cooling[InjectTargets];
    static int unsigned delay[InjectTargets];
    logic [InjectTargets-1:0] done_bits;
    done_bits = '0;
    if (!rst_n) begin
      for (int b = 0; b < InjectTargets; b++) begin
        waiting[b] = 1'b0;
        cooling[b] = 1'b0;
      end
      inject_done <= '0;
    end else begin
      for (int b = 0; b < InjectTargets; b++) begin
        if (cooling[b]) begin
          cooling[b] = 1'b0;
        end else if (inject[b]) begin
          if (!waiting[b]) begin
            waiting[b] = 1'b1;
            delay[b]   = $urandom_range(done_delay_max);
          end
          if (!done_stall) begin
            if (delay[b] == 0) begin
              done_bits[b] = 1'b1;
              waiting[b]   = 1'b0;
              cooling[b]   = 1'b1;
            end else begin
              delay[b]--;
            end
          end
        end
      end
      inject_done <= wren_inject_t'(done_bits);
    end
  end

  // Test bookkeeping
  task automatic begin_test(string name);
    test_name  = name;
    test_start = mismatches;
    note({"TEST ", name});
  endtask

  task automatic end_test();
    if (mismatches == test_start) begin
      passed++;
      note({"PASS ", test_name});
    end else begin
      failed++;
      note($sformatf("FAIL %s (%0d mismatches)", test_name, mismatches - test_start));
    end
  endtask

  function automatic void check(bit condition, string msg);
    if (!condition) fail({test_name, ": ", msg});
  endfunction

  // APB4 master
  // Every drive happens one time unit after a rising edge and every sample at
  // the edge, so the design and the model see stable values. Tasks start and
  // end one time unit after an edge, which allows back-to-back transfers.
  task automatic apb_access(input bit write, input int unsigned addr, input int unsigned data,
                            input logic [3:0] strb, output int unsigned rdata, output bit error,
                            output bit aborted);
    int unsigned waits;
    aborted = 1'b0;
    rdata = 0;
    error = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(posedge clk);
    waits = 0;
    if (!rst_n && !hold_through_reset) begin
      aborted = 1'b1;
    end else begin
      #1;
      penable = 1'b1;
      @(posedge clk);
    end
    while (!pready && !aborted) begin
      if (!rst_n && !hold_through_reset) begin
        aborted = 1'b1;
        break;
      end
      waits++;
      if (waits > MaxWaitStates) begin
        fail($sformatf("no pready after %0d wait states at 0x%0h", waits, addr));
        aborted = 1'b1;
        break;
      end
      @(posedge clk);
    end
    if (!aborted) begin
      rdata = prdata;
      error = pslverr;
      if (waits != 0 && !hold_through_reset) begin
        fail($sformatf("transfer at 0x%0h took %0d wait states", addr, waits));
      end
    end
    #1;
    psel = 1'b0;
    penable = 1'b0;
    paddr = 12'($urandom);
    pwdata = $urandom;
    pwrite = 1'($urandom);
  endtask

  task automatic apb_read(input int unsigned addr, output int unsigned data);
    bit error;
    bit aborted;
    apb_access(1'b0, addr, 0, 4'h0, data, error, aborted);
  endtask

  task automatic apb_write(input int unsigned addr, input int unsigned data,
                           input logic [3:0] strb = 4'hf);
    int unsigned unused;
    bit error;
    bit aborted;
    apb_access(1'b1, addr, data, strb, unused, error, aborted);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Reset asserted between edges, released just after an edge
  task automatic apply_reset(int unsigned cycles);
    #($urandom_range(1, 8));
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic quiet();
    event_traffic = 1'b0;
    error_traffic = 1'b0;
    events = '0;
    for (int s = 0; s < NumErrSources; s++) err[s] = '0;
    idle(3);
  endtask

  // Offsets from the header
  function automatic int unsigned rec_status(int unsigned s);
    return h("WREN_REC_BASE") + s * h("WREN_REC_STRIDE") + h("WREN_REC_STATUS");
  endfunction

  function automatic int unsigned rec_info(int unsigned s);
    return h("WREN_REC_BASE") + s * h("WREN_REC_STRIDE") + h("WREN_REC_INFO");
  endfunction

  function automatic int unsigned cnt_low(int unsigned n);
    return h("WREN_CNT_BASE") + n * h("WREN_CNT_STRIDE") + h("WREN_CNT_LO");
  endfunction

  function automatic int unsigned cnt_high(int unsigned n);
    return h("WREN_CNT_BASE") + n * h("WREN_CNT_STRIDE") + h("WREN_CNT_HI");
  endfunction

  function automatic void mapped_addresses(ref int unsigned list[$]);
    list = {
      h("WREN_ID"),
      h("WREN_CONFIG0"),
      h("WREN_CONFIG1"),
      h("WREN_CONFIG2"),
      h("WREN_MISS_CTRL"),
      h("WREN_SDN_CTRL"),
      h("WREN_WALK_CTRL"),
      h("WREN_ENABLE"),
      h("WREN_FABRIC_CTRL"),
      h("WREN_RAS_STATUS"),
      h("WREN_RAS_IRQ_ENABLE"),
      h("WREN_RAS_INJECT")
    };
    for (int s = 0; s < h("WREN_NUM_ERR_SOURCES"); s++) begin
      list.push_back(rec_status(s));
      list.push_back(rec_info(s));
    end
    for (int n = 0; n < h("WREN_NUM_COUNTERS"); n++) begin
      list.push_back(cnt_low(n));
      list.push_back(cnt_high(n));
    end
  endfunction

  task automatic read_all();
    int unsigned list  [$];
    int unsigned value;
    mapped_addresses(list);
    foreach (list[i]) apb_read(list[i], value);
  endtask

  // Pulse one error event in the next cycle
  task automatic pulse_error(int unsigned s, wren_severity_e severity, int unsigned info);
    err[s] = '{valid: 1'b1, severity: severity, info: info};
    idle(1);
    err[s] = '0;
  endtask

  // Clear every record
  task automatic clear_records();
    for (int s = 0; s < NumErrSources; s++) begin
      apb_write(rec_status(s), h("WREN_REC_STATUS_VALID_MASK"));
    end
  endtask

  // Read a counter as the low half, then the high half
  task automatic read_counter(int unsigned n, output longint unsigned value);
    int unsigned low;
    int unsigned high;
    apb_read(cnt_low(n), low);
    apb_read(cnt_high(n), high);
    value = {high, low};
  endtask

  // Header against the RTL's constants
  task automatic test_header();
    wren_id_reg_t id;
    wren_config0_reg_t config0;
    wren_config1_reg_t config1;
    wren_config2_reg_t config2;
    wren_timeout_reg_t timeout;
    wren_walk_ctrl_reg_t walk;
    wren_enable_reg_t enable;
    wren_fabric_ctrl_reg_t fabric;
    wren_ras_status_reg_t status;
    wren_irq_enable_reg_t irq_en;
    wren_inject_reg_t inj;
    wren_rec_status_reg_t rec_reg;
    string names[$];
    begin_test("header matches the RTL");

    compare_define("WREN_ID", RegId);
    compare_define("WREN_CONFIG0", RegConfig0);
    compare_define("WREN_CONFIG1", RegConfig1);
    compare_define("WREN_CONFIG2", RegConfig2);
    compare_define("WREN_MISS_CTRL", RegMissCtrl);
    compare_define("WREN_SDN_CTRL", RegSdnCtrl);
    compare_define("WREN_WALK_CTRL", RegWalkCtrl);
    compare_define("WREN_ENABLE", RegEnable);
    compare_define("WREN_FABRIC_CTRL", RegFabricCtrl);
    compare_define("WREN_RAS_STATUS", RegRasStatus);
    compare_define("WREN_RAS_IRQ_ENABLE", RegRasIrqEnable);
    compare_define("WREN_RAS_INJECT", RegRasInject);
    compare_define("WREN_REC_BASE", RegRecBase);
    compare_define("WREN_REC_STRIDE", EntryStride);
    compare_define("WREN_REC_STATUS", RecStatusWord);
    compare_define("WREN_REC_INFO", RecInfoWord);
    compare_define("WREN_CNT_BASE", RegCntBase);
    compare_define("WREN_CNT_STRIDE", EntryStride);
    compare_define("WREN_CNT_LO", CntLowWord);
    compare_define("WREN_CNT_HI", CntHighWord);
    compare_define("WREN_NUM_ERR_SOURCES", NumErrSources);
    compare_define("WREN_NUM_COUNTERS", NumCounters);

    id = '0;
    id.ident = IdIdent;
    id.major = IdMajor;
    id.minor = IdMinor;
    compare_define("WREN_ID_VALUE", 32'(id));
    id = '0;
    id.minor = '1;
    compare_field("WREN_ID_MINOR", 32'(id));
    id = '0;
    id.major = '1;
    compare_field("WREN_ID_MAJOR", 32'(id));
    id = '0;
    id.ident = '1;
    compare_field("WREN_ID_IDENT", 32'(id));

    config0 = '0;
    config0.tile_id = '1;
    compare_field("WREN_CONFIG0_TILE_ID", 32'(config0));
    config0 = '0;
    config0.num_tiles = '1;
    compare_field("WREN_CONFIG0_NUM_TILES", 32'(config0));
    config0 = '0;
    config0.l1i_entries = '1;
    compare_field("WREN_CONFIG0_L1I_ENTRIES", 32'(config0));
    config0 = '0;
    config0.l1d_entries = '1;
    compare_field("WREN_CONFIG0_L1D_ENTRIES", 32'(config0));
    config0 = '0;
    config0.mtq_entries = '1;
    compare_field("WREN_CONFIG0_MTQ_ENTRIES", 32'(config0));

    config1 = '0;
    config1.l2_sets = '1;
    compare_field("WREN_CONFIG1_L2_SETS", 32'(config1));
    config1 = '0;
    config1.l2_ways = '1;
    compare_field("WREN_CONFIG1_L2_WAYS", 32'(config1));
    config1 = '0;
    config1.walkers = '1;
    compare_field("WREN_CONFIG1_WALKERS", 32'(config1));

    config2 = '0;
    config2.pwc_s_entries = '1;
    compare_field("WREN_CONFIG2_PWC_S_ENTRIES", 32'(config2));
    config2 = '0;
    config2.pwc_g_entries = '1;
    compare_field("WREN_CONFIG2_PWC_G_ENTRIES", 32'(config2));
    config2 = '0;
    config2.l1i_miss_entries = '1;
    compare_field("WREN_CONFIG2_L1I_MISS_ENTRIES", 32'(config2));
    config2 = '0;
    config2.l1d_miss_entries = '1;
    compare_field("WREN_CONFIG2_L1D_MISS_ENTRIES", 32'(config2));

    timeout = '0;
    timeout.timeout = '1;
    compare_field("WREN_MISS_CTRL_TIMEOUT", 32'(timeout));
    compare_field("WREN_SDN_CTRL_TIMEOUT", 32'(timeout));
    timeout = '0;
    timeout.retries = '1;
    compare_field("WREN_MISS_CTRL_RETRIES", 32'(timeout));
    compare_field("WREN_SDN_CTRL_RETRIES", 32'(timeout));
    walk = '0;
    walk.restart_limit = '1;
    compare_field("WREN_WALK_CTRL_RESTART_LIMIT", 32'(walk));
    enable = '0;
    enable.pwc_enable = 1'b1;
    compare_field("WREN_ENABLE_PWC", 32'(enable));
    enable = '0;
    enable.l2_enable = 1'b1;
    compare_field("WREN_ENABLE_L2", 32'(enable));
    fabric = '0;
    fabric.timeout = '1;
    compare_field("WREN_FABRIC_CTRL_TIMEOUT", 32'(fabric));

    status = '0;
    status.valid = '1;
    compare_field("WREN_RAS_STATUS_VALID", 32'(status));
    status = '0;
    status.irq = 1'b1;
    compare_field("WREN_RAS_STATUS_IRQ", 32'(status));
    irq_en = '0;
    irq_en.severity = '1;
    compare_field("WREN_RAS_IRQ_ENABLE_SEVERITY", 32'(irq_en));

    inj = '0;
    inj.inject.l1i = 1'b1;
    compare_field("WREN_RAS_INJECT_L1I", 32'(inj));
    inj = '0;
    inj.inject.l1d = 1'b1;
    compare_field("WREN_RAS_INJECT_L1D", 32'(inj));
    inj = '0;
    inj.inject.l2_single = 1'b1;
    compare_field("WREN_RAS_INJECT_L2_SINGLE", 32'(inj));
    inj = '0;
    inj.inject.l2_double = 1'b1;
    compare_field("WREN_RAS_INJECT_L2_DOUBLE", 32'(inj));
    inj = '0;
    inj.inject.pwc = 1'b1;
    compare_field("WREN_RAS_INJECT_PWC", 32'(inj));
    inj = '0;
    inj.inject.ring_req = 1'b1;
    compare_field("WREN_RAS_INJECT_RING_REQ", 32'(inj));
    inj = '0;
    inj.inject.ring_rsp = 1'b1;
    compare_field("WREN_RAS_INJECT_RING_RSP", 32'(inj));
    inj = '0;
    inj.inject.ring_inv = 1'b1;
    compare_field("WREN_RAS_INJECT_RING_INV", 32'(inj));

    rec_reg = '0;
    rec_reg.valid = 1'b1;
    compare_field("WREN_REC_STATUS_VALID", 32'(rec_reg));
    rec_reg = '0;
    rec_reg.severity = wren_severity_e'('1);
    compare_field("WREN_REC_STATUS_SEVERITY", 32'(rec_reg));
    rec_reg = '0;
    rec_reg.overflow = 1'b1;
    compare_field("WREN_REC_STATUS_OVERFLOW", 32'(rec_reg));
    rec_reg = '0;
    rec_reg.count = '1;
    compare_field("WREN_REC_STATUS_COUNT", 32'(rec_reg));

    compare_define("WREN_SEV_CORRECTED", SevCorrected);
    compare_define("WREN_SEV_RECOVERED", SevRecovered);
    compare_define("WREN_SEV_UNCORRECTED", SevUncorrected);
    compare_define("WREN_SEV_FATAL", SevFatal);

    compare_define("WREN_ERR_L1I_PARITY", ErrL1iParity);
    compare_define("WREN_ERR_L1D_PARITY", ErrL1dParity);
    compare_define("WREN_ERR_PWC_PARITY", ErrPwcParity);
    compare_define("WREN_ERR_L2_SINGLE", ErrL2Single);
    compare_define("WREN_ERR_L2_DOUBLE", ErrL2Double);
    compare_define("WREN_ERR_AXI", ErrAxi);
    compare_define("WREN_ERR_RING_REQ", ErrRingReq);
    compare_define("WREN_ERR_RING_RSP", ErrRingRsp);
    compare_define("WREN_ERR_RING_INV", ErrRingInv);
    compare_define("WREN_ERR_INV_RETRY", ErrInvRetry);
    compare_define("WREN_ERR_SDN_FATAL", ErrSdnFatal);
    compare_define("WREN_ERR_MISS_RETRY_I", ErrMissRetryI);
    compare_define("WREN_ERR_MISS_RETRY_D", ErrMissRetryD);
    compare_define("WREN_ERR_UNEXPECTED", ErrUnexpected);

    compare_define("WREN_CNT_LOOKUP_I", CntLookupI);
    compare_define("WREN_CNT_LOOKUP_D0", CntLookupD0);
    compare_define("WREN_CNT_LOOKUP_D1", CntLookupD1);
    compare_define("WREN_CNT_MISS_I", CntMissI);
    compare_define("WREN_CNT_MISS_D0", CntMissD0);
    compare_define("WREN_CNT_MISS_D1", CntMissD1);
    compare_define("WREN_CNT_L2_HIT", CntL2Hit);
    compare_define("WREN_CNT_L2_MISS", CntL2Miss);
    compare_define("WREN_CNT_WALK", CntWalk);
    compare_define("WREN_CNT_WALK_CYCLES", CntWalkCycles);
    compare_define("WREN_CNT_PWC_HIT_S", CntPwcHitS);
    compare_define("WREN_CNT_PWC_HIT_G", CntPwcHitG);
    compare_define("WREN_CNT_MERGE", CntMerge);
    compare_define("WREN_CNT_AD_UPDATE", CntAdUpdate);
    compare_define("WREN_CNT_EXCL_FAIL", CntExclFail);
    compare_define("WREN_CNT_SHOOTDOWN", CntShootdown);
    compare_define("WREN_CNT_RETRANSMIT", CntRetransmit);

    // Every define must have been compared
    foreach (header[name]) begin
      if (!header_compared.exists(name)) begin
        fail($sformatf("header define %s is not compared with the RTL", name));
      end
    end
    note($sformatf("compared %0d header defines", header.num()));
    end_test();
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    int unsigned value;
    begin_test("reset values");
    apply_reset(4);
    idle(1);
    read_all();
    apb_read(h("WREN_ID"), value);
    check(value == h("WREN_ID_VALUE"), $sformatf("ID reads 0x%08h", value));
    apb_read(h("WREN_CONFIG0"), value);
    check(get_field("WREN_CONFIG0_TILE_ID", value) == tile_id, "CONFIG0 tile ID");
    check(ctrl.miss_timeout == TimeoutWidth'(Cfg.miss_timeout), "ctrl_o miss timeout");
    check(ctrl.pwc_enable && ctrl.l2_enable, "ctrl_o enables");
    check(ctrl.fabric_timeout == FabricTimeoutWidth'(Cfg.fabric_timeout), "ctrl_o fabric timeout");
    end_test();
  endtask

  // Access in the first cycle after reset
  task automatic test_first_cycle();
    int unsigned value;
    begin_test("access in the first cycle after reset");
    for (int i = 0; i < 4; i++) begin
      apply_reset(2 + i);
      if (i % 2 == 0) begin
        apb_read(h("WREN_ID"), value);
        check(value == h("WREN_ID_VALUE"), "ID in the first cycle");
      end else begin
        apb_write(h("WREN_WALK_CTRL"), $urandom);
        apb_read(h("WREN_WALK_CTRL"), value);
      end
    end
    end_test();
  endtask

  // Control registers with byte strobes
  task automatic test_control();
    int unsigned list  [$];
    int unsigned value;
    begin_test("control registers");
    list = {
      h("WREN_MISS_CTRL"),
      h("WREN_SDN_CTRL"),
      h("WREN_WALK_CTRL"),
      h("WREN_ENABLE"),
      h("WREN_FABRIC_CTRL"),
      h("WREN_RAS_IRQ_ENABLE")
    };
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(1)) begin
        apb_write(list[$urandom_range(list.size()-1)], $urandom, 4'($urandom));
      end else begin
        apb_read(list[$urandom_range(list.size()-1)], value);
      end
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end

    // Full write and read back
    apb_write(h("WREN_MISS_CTRL"), 32'hffff_ffff);
    apb_read(h("WREN_MISS_CTRL"), value);
    check(value == (h("WREN_MISS_CTRL_TIMEOUT_MASK") | h("WREN_MISS_CTRL_RETRIES_MASK")),
          "MISS_CTRL keeps only its fields");
    check(ctrl.miss_timeout == '1 && ctrl.miss_retries == '1, "ctrl_o follows MISS_CTRL");
    apb_write(h("WREN_ENABLE"), 0);
    check(!ctrl.pwc_enable && !ctrl.l2_enable, "ctrl_o enables cleared");
    apb_write(h("WREN_FABRIC_CTRL"), 32'hffff_ffff);
    apb_read(h("WREN_FABRIC_CTRL"), value);
    check(value == h("WREN_FABRIC_CTRL_TIMEOUT_MASK"), "FABRIC_CTRL keeps only its field");
    check(ctrl.fabric_timeout == '1, "ctrl_o follows FABRIC_CTRL");
    end_test();
  endtask

  // Every word address and some unaligned ones
  task automatic test_decode();
    int unsigned value;
    int unsigned rdata;
    bit error;
    bit aborted;
    int unsigned unmapped;
    begin_test("decode, read-only registers and PSLVERR");
    unmapped = 0;
    for (int addr = 0; addr < 4096; addr += 4) begin
      apb_access(1'b0, addr, 0, 4'h0, rdata, error, aborted);
      if (error) unmapped++;
      if (!u_model.is_mapped(addr)) begin
        apb_access(1'b1, addr, $urandom, 4'hf, rdata, error, aborted);
        check(error, $sformatf("write to unmapped 0x%0h accepted", addr));
      end
    end
    note($sformatf("%0d of 1024 word addresses answered PSLVERR", unmapped));
    check(unmapped == 1024 - 12 - 2 * NumErrSources - 2 * NumCounters, "unmapped word count");
    for (int i = 0; i < 200; i++) begin
      value = $urandom_range(4095);
      apb_access(1'($urandom), value, $urandom, 4'($urandom), rdata, error, aborted);
      if (value % 4 != 0) check(error, $sformatf("unaligned 0x%0h accepted", value));
    end

    // Writes to read-only registers are ignored
    apb_write(h("WREN_ID"), $urandom);
    apb_write(h("WREN_CONFIG0"), $urandom);
    apb_write(h("WREN_CONFIG1"), $urandom);
    apb_write(h("WREN_CONFIG2"), $urandom);
    apb_write(h("WREN_RAS_STATUS"), $urandom);
    apb_write(rec_info(3), $urandom);
    read_all();
    end_test();
  endtask

  // Counters under random events, with clears
  task automatic test_counters();
    longint unsigned value;
    int unsigned dummy;
    begin_test("event counters and clears");
    event_traffic = 1'b1;
    event_percent = 50;
    idle(500);
    for (int n = 0; n < NumCounters; n++) begin
      read_counter(n, value);
      check(value > 0, $sformatf("counter %0d did not count", n));
    end
    for (int i = 0; i < 200; i++) begin
      int unsigned n;
      n = $urandom_range(NumCounters - 1);
      unique case ($urandom_range(
          4
      ))
        0: apb_write(cnt_low(n), $urandom);
        1: apb_write(cnt_high(n), $urandom);
        2: apb_write(cnt_low(n), $urandom, 4'h0);
        default: read_counter(n, value);
      endcase
      if ($urandom_range(3) == 0) idle($urandom_range(20));
    end
    event_percent = 10;
    for (int n = 0; n < NumCounters; n++) begin
      apb_write(cnt_high(n), 0);
      apb_read(cnt_low(n), dummy);
    end
    quiet();
    for (int n = 0; n < NumCounters; n++) read_counter(n, value);
    end_test();
  endtask

  // Several shootdowns taken in one cycle add their number
  task automatic test_shootdown_count();
    longint unsigned first_count;
    longint unsigned last_count;
    begin_test("shootdown counter adds its count");
    quiet();
    read_counter(h("WREN_CNT_SHOOTDOWN"), first_count);
    events.shootdown = 2;
    idle(1);
    events.shootdown = 1;
    idle(1);
    events.shootdown = 2;
    idle(1);
    events = '0;
    idle(3);
    read_counter(h("WREN_CNT_SHOOTDOWN"), last_count);
    check(last_count - first_count == 5, $sformatf(
          "SHOOTDOWN rose by %0d for 2, 1 and 2 shootdowns in three cycles, expected 5",
          last_count - first_count));
    note($sformatf("SHOOTDOWN rose by %0d for 2, 1 and 2 shootdowns", last_count - first_count));
    end_test();
  endtask

  // Carry across the halves, forced close to the top
  task automatic test_carry();
    longint unsigned value;
    longint unsigned first;
    bit crossed;
    begin_test("counter carry and snapshot across the halves");
    quiet();

    // Forcing breaks the counters' own increment checks for one edge
    $assertoff;
    @(negedge clk);
    force u_csr.gen_counters[CntWalkCycles].u_counter.low_q = 32'hffff_fe00;
    force u_csr.gen_counters[CntWalkCycles].u_counter.high_q = 32'h0000_0007;
    force u_csr.gen_counters[CntLookupI].u_counter.low_q = 32'hffff_ff80;
    force u_csr.gen_counters[CntLookupI].u_counter.high_q = 32'hffff_ffff;
    u_model.preload(h("WREN_CNT_WALK_CYCLES"), 64'h0000_0007_ffff_fe00);
    u_model.preload(h("WREN_CNT_LOOKUP_I"), 64'hffff_ffff_ffff_ff80);
    @(negedge clk);
    release u_csr.gen_counters[CntWalkCycles].u_counter.low_q;
    release u_csr.gen_counters[CntWalkCycles].u_counter.high_q;
    release u_csr.gen_counters[CntLookupI].u_counter.low_q;
    release u_csr.gen_counters[CntLookupI].u_counter.high_q;
    idle(1);
    $asserton;
    read_counter(h("WREN_CNT_WALK_CYCLES"), first);
    check(first == 64'h0000_0007_ffff_fe00, $sformatf("preload reads 0x%016h", first));

    event_traffic = 1'b1;
    event_percent = 90;
    crossed = 1'b0;
    for (int i = 0; i < 120; i++) begin
      read_counter(h("WREN_CNT_WALK_CYCLES"), value);
      if (value[63:32] == 32'h8) crossed = 1'b1;
      read_counter(h("WREN_CNT_LOOKUP_I"), value);
    end
    check(crossed, "walk cycle counter never carried into the high half");
    check(value < 64'h1000, $sformatf("lookup counter did not wrap, reads 0x%016h", value));
    quiet();
    end_test();
  endtask

  // Snapshot belongs to the last low-half read
  task automatic test_snapshot();
    int unsigned low;
    int unsigned high;
    begin_test("snapshot register");
    quiet();
    $assertoff;
    @(negedge clk);
    force u_csr.gen_counters[CntMerge].u_counter.low_q = 32'h0000_0011;
    force u_csr.gen_counters[CntMerge].u_counter.high_q = 32'h1234_5678;
    force u_csr.gen_counters[CntShootdown].u_counter.low_q = 32'h0000_0022;
    force u_csr.gen_counters[CntShootdown].u_counter.high_q = 32'h0abc_def0;
    u_model.preload(h("WREN_CNT_MERGE"), 64'h1234_5678_0000_0011);
    u_model.preload(h("WREN_CNT_SHOOTDOWN"), 64'h0abc_def0_0000_0022);
    @(negedge clk);
    release u_csr.gen_counters[CntMerge].u_counter.low_q;
    release u_csr.gen_counters[CntShootdown].u_counter.low_q;
    release u_csr.gen_counters[CntMerge].u_counter.high_q;
    release u_csr.gen_counters[CntShootdown].u_counter.high_q;
    idle(1);
    $asserton;
    apb_read(cnt_low(h("WREN_CNT_MERGE")), low);
    apb_read(cnt_low(h("WREN_CNT_SHOOTDOWN")), low);
    apb_read(cnt_high(h("WREN_CNT_MERGE")), high);
    check(high == 32'h0abc_def0, "high half belongs to the last low-half read");
    apb_read(cnt_low(h("WREN_CNT_MERGE")), low);
    apb_write(cnt_low(h("WREN_CNT_MERGE")), 0);
    apb_read(cnt_high(h("WREN_CNT_MERGE")), high);
    check(high == 32'h1234_5678, "snapshot survives a clear");
    apb_read(cnt_high(h("WREN_CNT_SHOOTDOWN")), high);
    check(high == 32'h1234_5678, "high half without a new low read repeats the snapshot");
    end_test();
  endtask

  // Records, overflow, severity and write-one-to-clear
  task automatic test_records();
    int unsigned status;
    int unsigned info;
    wren_severity_e first;
    wren_severity_e second;
    begin_test("error records");
    quiet();
    clear_records();
    for (int s = 0; s < NumErrSources; s++) begin
      first  = wren_severity_e'($urandom_range(3));
      second = wren_severity_e'($urandom_range(3));
      info   = $urandom;
      pulse_error(s, first, info);
      apb_read(rec_status(s), status);
      check(get_field("WREN_REC_STATUS_VALID", status) == 1, "record valid");
      check(get_field("WREN_REC_STATUS_COUNT", status) == 1, "record count one");
      pulse_error(s, second, ~info);
      idle($urandom_range(2));
      apb_read(rec_status(s), status);
      check(get_field("WREN_REC_STATUS_OVERFLOW", status) == 1, "record overflow");
      check(get_field("WREN_REC_STATUS_SEVERITY", status) == ((second > first) ? second : first),
            "record keeps the highest severity");
      apb_read(rec_info(s), status);
      check(status == info, "record keeps the first event's info");

      // Clears that must not clear
      apb_write(rec_status(s), h("WREN_REC_STATUS_VALID_MASK"), 4'b1110);
      apb_write(rec_status(s), ~h("WREN_REC_STATUS_VALID_MASK"));
      apb_read(h("WREN_RAS_STATUS"), status);
      check(status[s], "record cleared without its valid bit written");

      apb_write(rec_status(s), h("WREN_REC_STATUS_VALID_MASK"));
      apb_read(rec_status(s), status);
      check(status == 0, "record cleared");
    end

    // Clear and event in the same cycle
    for (int s = 0; s < NumErrSources; s++) begin
      pulse_error(s, SevFatal, 32'h1111);
      fork
        apb_write(rec_status(s), h("WREN_REC_STATUS_VALID_MASK"));
        begin
          idle(1);
          pulse_error(s, SevCorrected, 32'h2222);
        end
      join
      apb_read(rec_status(s), status);
      check(get_field("WREN_REC_STATUS_COUNT", status) == 1 && get_field(
            "WREN_REC_STATUS_SEVERITY", status) == SevCorrected,
            "event in the clearing cycle starts a new record");
      apb_read(rec_info(s), info);
      check(info == 32'h2222, "new record holds the new info");
    end

    // Random events and clears
    error_traffic = 1'b1;
    error_percent = 5;
    for (int i = 0; i < 300; i++) begin
      int unsigned s;
      s = $urandom_range(NumErrSources - 1);
      unique case ($urandom_range(
          3
      ))
        0: apb_write(rec_status(s), $urandom, 4'($urandom));
        1: apb_read(rec_info(s), info);
        2: apb_read(h("WREN_RAS_STATUS"), status);
        default: apb_read(rec_status(s), status);
      endcase
    end
    quiet();
    read_all();
    end_test();
  endtask

  // Saturating count
  task automatic test_saturation();
    int unsigned status;
    int unsigned count_max;
    int unsigned s;
    begin_test("record count saturation");
    quiet();
    clear_records();
    s = $urandom_range(NumErrSources - 1);
    count_max = h("WREN_REC_STATUS_COUNT_MASK") >> h("WREN_REC_STATUS_COUNT_SHIFT");
    err[s] = '{valid: 1'b1, severity: SevCorrected, info: 32'h5a5a};
    idle(count_max - 2);
    err[s] = '0;
    idle(1);
    apb_read(rec_status(s), status);
    check(get_field("WREN_REC_STATUS_COUNT", status) == count_max - 2, "count below the top");
    pulse_error(s, SevCorrected, 0);
    pulse_error(s, SevCorrected, 0);
    pulse_error(s, SevCorrected, 0);
    pulse_error(s, SevRecovered, 0);
    apb_read(rec_status(s), status);
    check(get_field("WREN_REC_STATUS_COUNT", status) == count_max, "count saturates");
    check(get_field("WREN_REC_STATUS_SEVERITY", status) == SevRecovered, "severity raised");
    apb_write(rec_status(s), h("WREN_REC_STATUS_VALID_MASK"));
    apb_read(rec_status(s), status);
    check(status == 0, "saturated record cleared");
    end_test();
  endtask

  // Interrupt from enabled severities
  task automatic test_interrupt();
    int unsigned status;
    bit expect_irq;
    wren_severity_e severity[NumErrSources];
    bit present[NumErrSources];
    begin_test("interrupt enables");
    quiet();
    clear_records();
    for (int mask = 0; mask < 16; mask++) begin
      apb_write(h("WREN_RAS_IRQ_ENABLE"), mask);
      expect_irq = 1'b0;
      for (int s = 0; s < NumErrSources; s++) begin
        present[s]  = $urandom_range(3) == 0;
        severity[s] = wren_severity_e'($urandom_range(3));
        if (present[s]) begin
          err[s] = '{valid: 1'b1, severity: severity[s], info: $urandom};
          if (mask[severity[s]]) expect_irq = 1'b1;
        end
      end
      idle(1);
      for (int s = 0; s < NumErrSources; s++) err[s] = '0;
      idle(2);
      check(irq == expect_irq, $sformatf("irq_o %0b with mask 0x%0h", irq, mask));
      apb_read(h("WREN_RAS_STATUS"), status);
      check(get_field("WREN_RAS_STATUS_IRQ", status) == expect_irq, "RAS_STATUS irq bit");

      // Clear every record, interrupt falls
      for (int s = 0; s < NumErrSources; s++) begin
        if (present[s]) apb_write(rec_status(s), h("WREN_REC_STATUS_VALID_MASK"));
      end
      idle(2);
      check(!irq, "irq_o falls once the records are cleared");
    end

    // Enable changes while records stay valid
    error_traffic = 1'b1;
    error_percent = 2;
    for (int i = 0; i < 200; i++) begin
      apb_write(h("WREN_RAS_IRQ_ENABLE"), $urandom, 4'($urandom));
      if ($urandom_range(3) == 0) begin
        apb_write(rec_status($urandom_range(NumErrSources - 1)), 1);
      end
      idle($urandom_range(5));
    end
    quiet();
    end_test();
  endtask

  // One-shot injection
  task automatic test_inject();
    int unsigned value;
    int unsigned all;
    begin_test("fault injection arm and done");
    quiet();
    all = (1 << InjectTargets) - 1;
    for (int b = 0; b < InjectTargets; b++) begin
      done_stall = 1'b1;
      apb_write(h("WREN_RAS_INJECT"), 1 << b);
      idle(5);
      apb_read(h("WREN_RAS_INJECT"), value);
      check(value == (1 << b), $sformatf("arm bit %0d reads 0x%0h", b, value));
      check(32'(inject) == (1 << b), "inject_o holds while waiting");
      apb_write(h("WREN_RAS_INJECT"), 0);
      apb_read(h("WREN_RAS_INJECT"), value);
      check(value == (1 << b), "a zero write leaves the arm");
      done_stall = 1'b0;
      idle(done_delay_max + 3);
      apb_read(h("WREN_RAS_INJECT"), value);
      check(value == 0, "arm clears after done");
    end

    // Random arming against random done delays
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(1)) begin
        apb_write(h("WREN_RAS_INJECT"), $urandom_range(all), 4'($urandom));
      end else begin
        apb_read(h("WREN_RAS_INJECT"), value);
      end
      done_stall = $urandom_range(7) == 0;
      done_delay_max = $urandom_range(6);
    end
    done_stall = 1'b0;
    idle(20);
    apb_read(h("WREN_RAS_INJECT"), value);
    check(value == 0, "every arm retired");
    end_test();
  endtask

  // Random traffic with resets in the middle
  task automatic test_reset_traffic();
    int unsigned list[$];
    int unsigned value;
    bit error;
    bit aborted;
    int unsigned rdata;
    int unsigned resets;
    begin_test("reset in mid-traffic");
    mapped_addresses(list);
    resets = 0;
    for (int round = 0; round < 6; round++) begin
      event_traffic  = 1'b1;
      event_percent  = 30;
      error_traffic  = 1'b1;
      error_percent  = 3;
      done_delay_max = 4;
      fork
        begin
          for (int i = 0; i < 60; i++) begin
            apb_access(1'($urandom), list[$urandom_range(list.size()-1)], $urandom, 4'($urandom),
                       rdata, error, aborted);
            if (aborted) begin
              wait (rst_n);
              idle(1);
            end
          end
        end
        begin
          idle($urandom_range(20, 200));
          apply_reset($urandom_range(1, 5));
          resets++;
        end
      join
      quiet();
      read_all();
    end

    // A transfer held across reset completes after it
    hold_through_reset = 1'b1;
    fork
      apb_access(1'b0, h("WREN_MISS_CTRL"), 0, 4'h0, rdata, error, aborted);
      begin
        idle(1);
        apply_reset(3);
      end
    join
    hold_through_reset = 1'b0;
    check(!aborted && rdata == (field("WREN_MISS_CTRL_TIMEOUT", Cfg.miss_timeout) | field(
          "WREN_MISS_CTRL_RETRIES", Cfg.miss_retries)),
          "held transfer answers the reset value after reset");
    note($sformatf("%0d resets in traffic", resets));
    end_test();
  endtask

  // Transfers that the master drops after the setup phase
  task automatic test_abandon();
    int unsigned value;
    begin_test("transfer dropped by the master");
    quiet();

    // The protocol check on the master fires by design here
    $assertoff;
    for (int i = 0; i < 20; i++) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'($urandom);
      paddr = (i % 2 == 0) ? 12'(h("WREN_WALK_CTRL")) : 12'(cnt_low($urandom_range(3)));
      pwdata = $urandom;
      pstrb = 4'($urandom);
      idle(1);
      psel = 1'b0;
      idle(1 + $urandom_range(2));
      $asserton;
      apb_read(h("WREN_WALK_CTRL"), value);
      apb_read(h("WREN_ID"), value);
      check(value == h("WREN_ID_VALUE"), "transfer after a dropped one");
      $assertoff;
    end
    $asserton;
    end_test();
  endtask

  // Random mix of everything
  task automatic test_random();
    int unsigned list[$];
    int unsigned addr;
    int unsigned rdata;
    bit error;
    bit aborted;
    begin_test("random traffic");
    mapped_addresses(list);
    event_traffic = 1'b1;
    event_percent = 40;
    error_traffic = 1'b1;
    error_percent = 2;
    for (int i = 0; i < 3000; i++) begin
      addr = ($urandom_range(9) == 0) ? $urandom_range(4095) : list[$urandom_range(list.size()-1)];
      apb_access(1'($urandom_range(3) == 0), addr, $urandom, 4'($urandom), rdata, error, aborted);
      if ($urandom_range(7) == 0) idle($urandom_range(4));
      if (i % 1000 == 999) note($sformatf("%0d transfers", i + 1));
    end
    quiet();
    read_all();
    end_test();
  endtask

  // Run every test
  initial begin
    int unsigned bad;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    events = '0;
    for (int s = 0; s < NumErrSources; s++) err[s] = '0;
    rst_n = 1'b0;
    event_traffic = 1'b0;
    error_traffic = 1'b0;
    done_stall = 1'b0;
    done_delay_max = 3;
    hold_through_reset = 1'b0;
    tile_id = TileWidth'($urandom);

    if (!$value$plusargs("regs_header=%s", header_path)) begin
      header_path = "sw/include/wren_regs.h";
    end
    bad = load_header(header_path);
    note($sformatf("read %0d defines from %s, %0d lines not parsed", header.num(), header_path, bad
         ));
    if (bad != 0 || header.num() == 0) begin
      $display("FAIL: register header not usable");
      $display("0 passed, 1 failed");
      $fatal(1);
    end

    idle(3);
    rst_n = 1'b1;
    idle(1);

    test_header();
    test_reset_values();
    test_first_cycle();
    test_control();
    test_decode();
    test_counters();
    test_shootdown_count();
    test_carry();
    test_snapshot();
    test_records();
    test_saturation();
    test_interrupt();
    test_inject();
    test_reset_traffic();
    test_abandon();
    test_random();

    note($sformatf("%0d transfers checked by the model", u_model.transfers));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || mismatches != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
