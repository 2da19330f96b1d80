// Register reference model

module wren_csr_model
  import wren_pkg::*;
  import wren_csr_tb_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [TileWidth-1:0] tile_id_i,

    // APB4 as seen at the port
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic        pready_i,
    input logic [31:0] prdata_i,
    input logic        pslverr_i,

    // Unit ports
    input wren_ctrl_t   ctrl_i,
    input wren_events_t events_i,
    input wren_err_t    err_i        [NumErrSources],
    input wren_inject_t inject_i,
    input wren_inject_t inject_done_i,
    input logic         irq_i
);

  localparam int unsigned NumCounters = 17;

  typedef enum {
    KindNone,
    KindFixed,
    KindRecStatus,
    KindRecInfo,
    KindCntLow,
    KindCntHigh
  } kind_e;

  // Register images, writable fields only
  int unsigned miss_ctrl;
  int unsigned sdn_ctrl;
  int unsigned walk_ctrl;
  int unsigned fabric_ctrl;
  int unsigned enable;
  int unsigned irq_enable;
  int unsigned armed;
  bit irq;

  // Records
  bit rec_valid[NumErrSources];
  int unsigned rec_severity[NumErrSources];
  bit rec_overflow[NumErrSources];
  int unsigned rec_count[NumErrSources];
  int unsigned rec_info[NumErrSources];

  // Counters and the events in flight toward them
  longint unsigned count[NumCounters];
  int unsigned in_flight[NumCounters];
  int unsigned snapshot;

  // Transfer in progress
  bit busy;
  bit expect_error;
  bit expect_write;
  int unsigned expect_rdata;
  bit write_pending;
  int unsigned write_addr;
  int unsigned write_data;
  int unsigned write_strb;
  longint unsigned transfers;

  // Writable bits of a control register
  function automatic int unsigned writable(int unsigned offset);
    if (offset == h("WREN_MISS_CTRL")) begin
      return h("WREN_MISS_CTRL_TIMEOUT_MASK") | h("WREN_MISS_CTRL_RETRIES_MASK");
    end
    if (offset == h("WREN_SDN_CTRL")) begin
      return h("WREN_SDN_CTRL_TIMEOUT_MASK") | h("WREN_SDN_CTRL_RETRIES_MASK");
    end
    if (offset == h("WREN_WALK_CTRL")) return h("WREN_WALK_CTRL_RESTART_LIMIT_MASK");
    if (offset == h("WREN_FABRIC_CTRL")) return h("WREN_FABRIC_CTRL_TIMEOUT_MASK");
    if (offset == h("WREN_ENABLE")) return h("WREN_ENABLE_PWC_MASK") | h("WREN_ENABLE_L2_MASK");
    if (offset == h("WREN_RAS_IRQ_ENABLE")) return h("WREN_RAS_IRQ_ENABLE_SEVERITY_MASK");
    return 0;
  endfunction

  function automatic int unsigned byte_mask(int unsigned strb);
    int unsigned mask;
    mask = 0;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) mask |= 32'hff << (8 * b);
    end
    return mask;
  endfunction

  // Decode an address against the header
  function automatic kind_e decode(int unsigned addr, output int unsigned index);
    int unsigned offset;
    int unsigned word;
    index = 0;
    if (addr >= h(
            "WREN_REC_BASE"
        ) && addr < h(
            "WREN_REC_BASE"
        ) + h(
            "WREN_NUM_ERR_SOURCES"
        ) * h(
            "WREN_REC_STRIDE"
        )) begin
      offset = addr - h("WREN_REC_BASE");
      index  = offset / h("WREN_REC_STRIDE");
      word   = offset % h("WREN_REC_STRIDE");
      if (word == h("WREN_REC_STATUS")) return KindRecStatus;
      if (word == h("WREN_REC_INFO")) return KindRecInfo;
      return KindNone;
    end
    if (addr >= h(
            "WREN_CNT_BASE"
        ) && addr < h(
            "WREN_CNT_BASE"
        ) + h(
            "WREN_NUM_COUNTERS"
        ) * h(
            "WREN_CNT_STRIDE"
        )) begin
      offset = addr - h("WREN_CNT_BASE");
      index  = offset / h("WREN_CNT_STRIDE");
      word   = offset % h("WREN_CNT_STRIDE");
      if (word == h("WREN_CNT_LO")) return KindCntLow;
      if (word == h("WREN_CNT_HI")) return KindCntHigh;
      return KindNone;
    end
    if (addr inside {h(
            "WREN_ID"
        ), h(
            "WREN_CONFIG0"
        ), h(
            "WREN_CONFIG1"
        ), h(
            "WREN_CONFIG2"
        ), h(
            "WREN_MISS_CTRL"
        ), h(
            "WREN_SDN_CTRL"
        ), h(
            "WREN_WALK_CTRL"
        ), h(
            "WREN_ENABLE"
        ), h(
            "WREN_FABRIC_CTRL"
        ), h(
            "WREN_RAS_STATUS"
        ), h(
            "WREN_RAS_IRQ_ENABLE"
        ), h(
            "WREN_RAS_INJECT"
        )}) begin
      return KindFixed;
    end
    return KindNone;
  endfunction

  function automatic bit is_mapped(int unsigned addr);
    int unsigned index;
    return decode(addr, index) != KindNone;
  endfunction

  // Expected value of a fixed register
  function automatic int unsigned read_fixed(int unsigned addr);
    int unsigned value;
    value = 0;
    if (addr == h("WREN_ID")) return h("WREN_ID_VALUE");
    if (addr == h("WREN_CONFIG0")) begin
      return field("WREN_CONFIG0_TILE_ID", tile_id_i) |
          field("WREN_CONFIG0_NUM_TILES", Cfg.num_tiles) |
          field("WREN_CONFIG0_L1I_ENTRIES", Cfg.l1i_entries) |
          field("WREN_CONFIG0_L1D_ENTRIES", Cfg.l1d_entries) |
          field("WREN_CONFIG0_MTQ_ENTRIES", Cfg.mtq_entries);
    end
    if (addr == h("WREN_CONFIG1")) begin
      return field("WREN_CONFIG1_L2_SETS", Cfg.l2_sets) |
          field("WREN_CONFIG1_L2_WAYS", Cfg.l2_ways) | field("WREN_CONFIG1_WALKERS", Cfg.walkers);
    end
    if (addr == h("WREN_CONFIG2")) begin
      return field("WREN_CONFIG2_PWC_S_ENTRIES", Cfg.pwc_s_entries) |
          field("WREN_CONFIG2_PWC_G_ENTRIES", Cfg.pwc_g_entries) |
          field("WREN_CONFIG2_L1I_MISS_ENTRIES", Cfg.l1i_miss_entries) |
          field("WREN_CONFIG2_L1D_MISS_ENTRIES", Cfg.l1d_miss_entries);
    end
    if (addr == h("WREN_MISS_CTRL")) return miss_ctrl;
    if (addr == h("WREN_SDN_CTRL")) return sdn_ctrl;
    if (addr == h("WREN_WALK_CTRL")) return walk_ctrl;
    if (addr == h("WREN_ENABLE")) return enable;
    if (addr == h("WREN_FABRIC_CTRL")) return fabric_ctrl;
    if (addr == h("WREN_RAS_STATUS")) begin
      for (int s = 0; s < NumErrSources; s++) begin
        if (rec_valid[s]) value |= 1 << s;
      end
      return field("WREN_RAS_STATUS_VALID", value) | field("WREN_RAS_STATUS_IRQ", irq);
    end
    if (addr == h("WREN_RAS_IRQ_ENABLE")) return irq_enable;
    if (addr == h("WREN_RAS_INJECT")) return armed;
    return 0;
  endfunction

  function automatic int unsigned read_register(int unsigned addr);
    int unsigned index;
    unique case (decode(
        addr, index
    ))
      KindFixed: return read_fixed(addr);
      KindRecStatus: begin
        return field("WREN_REC_STATUS_VALID", rec_valid[index]) |
            field("WREN_REC_STATUS_SEVERITY", rec_severity[index]) |
            field("WREN_REC_STATUS_OVERFLOW", rec_overflow[index]) |
            field("WREN_REC_STATUS_COUNT", rec_count[index]);
      end
      KindRecInfo: return rec_info[index];
      KindCntLow: return count[index][31:0];
      KindCntHigh: return snapshot;
      default: return 0;
    endcase
  endfunction

  // Counter increments of one cycle's events
  function automatic void increments(wren_events_t events, output int unsigned value[NumCounters]);
    for (int n = 0; n < NumCounters; n++) value[n] = 0;
    value[h("WREN_CNT_LOOKUP_I")] = events.lookup[0];
    value[h("WREN_CNT_LOOKUP_D0")] = events.lookup[1];
    value[h("WREN_CNT_LOOKUP_D1")] = events.lookup[2];
    value[h("WREN_CNT_MISS_I")] = events.miss[0];
    value[h("WREN_CNT_MISS_D0")] = events.miss[1];
    value[h("WREN_CNT_MISS_D1")] = events.miss[2];
    value[h("WREN_CNT_L2_HIT")] = events.l2_hit;
    value[h("WREN_CNT_L2_MISS")] = events.l2_miss;
    value[h("WREN_CNT_WALK")] = events.walk;
    value[h("WREN_CNT_WALK_CYCLES")] = events.walkers_busy;
    value[h("WREN_CNT_PWC_HIT_S")] = events.pwc_hit_s;
    value[h("WREN_CNT_PWC_HIT_G")] = events.pwc_hit_g;
    value[h("WREN_CNT_MERGE")] = events.merge;
    value[h("WREN_CNT_AD_UPDATE")] = events.ad_update;
    value[h("WREN_CNT_EXCL_FAIL")] = events.excl_fail;
    value[h("WREN_CNT_SHOOTDOWN")] = events.shootdown;
    value[h("WREN_CNT_RETRANSMIT")] = events.retransmit;
  endfunction

  // Injection targets as register bits
  function automatic int unsigned inject_bits(wren_inject_t inject);
    return field("WREN_RAS_INJECT_L1I", inject.l1i) | field("WREN_RAS_INJECT_L1D", inject.l1d) |
        field("WREN_RAS_INJECT_L2_SINGLE", inject.l2_single) | field(
        "WREN_RAS_INJECT_L2_DOUBLE", inject.l2_double) | field("WREN_RAS_INJECT_PWC", inject.pwc) |
        field("WREN_RAS_INJECT_RING_REQ", inject.ring_req) |
        field("WREN_RAS_INJECT_RING_RSP", inject.ring_rsp) |
        field("WREN_RAS_INJECT_RING_INV", inject.ring_inv);
  endfunction

  function automatic int unsigned inject_all();
    return h("WREN_RAS_INJECT_L1I_MASK") | h("WREN_RAS_INJECT_L1D_MASK") |
        h("WREN_RAS_INJECT_L2_SINGLE_MASK") | h("WREN_RAS_INJECT_L2_DOUBLE_MASK") |
        h("WREN_RAS_INJECT_PWC_MASK") | h("WREN_RAS_INJECT_RING_REQ_MASK") |
        h("WREN_RAS_INJECT_RING_RSP_MASK") | h("WREN_RAS_INJECT_RING_INV_MASK");
  endfunction

  function automatic void reset_state();
    miss_ctrl = field("WREN_MISS_CTRL_TIMEOUT", Cfg.miss_timeout) |
        field("WREN_MISS_CTRL_RETRIES", Cfg.miss_retries);
    sdn_ctrl = field("WREN_SDN_CTRL_TIMEOUT", Cfg.sdn_timeout) |
        field("WREN_SDN_CTRL_RETRIES", Cfg.sdn_retries);
    walk_ctrl = field("WREN_WALK_CTRL_RESTART_LIMIT", Cfg.walk_restart_limit);
    fabric_ctrl = field("WREN_FABRIC_CTRL_TIMEOUT", Cfg.fabric_timeout);
    enable = h("WREN_ENABLE_PWC_MASK") | h("WREN_ENABLE_L2_MASK");
    irq_enable = 0;
    armed = 0;
    irq = 1'b0;
    for (int s = 0; s < NumErrSources; s++) begin
      rec_valid[s] = 1'b0;
      rec_severity[s] = 0;
      rec_overflow[s] = 1'b0;
      rec_count[s] = 0;
      rec_info[s] = 0;
    end
    for (int n = 0; n < NumCounters; n++) begin
      count[n] = 0;
      in_flight[n] = 0;
    end
    snapshot = 0;
    busy = 1'b0;
    write_pending = 1'b0;
  endfunction

  // Set a counter, beside a forced value in the design
  function automatic void preload(int unsigned index, longint unsigned value);
    count[index] = value;
  endfunction

  // Compare the unit's outputs with the model
  function automatic void check_outputs();
    bit expect_ready;
    if (ctrl_i.miss_timeout != get_field(
            "WREN_MISS_CTRL_TIMEOUT", miss_ctrl
        ) || ctrl_i.miss_retries != get_field(
            "WREN_MISS_CTRL_RETRIES", miss_ctrl
        ) || ctrl_i.sdn_timeout != get_field(
            "WREN_SDN_CTRL_TIMEOUT", sdn_ctrl
        ) || ctrl_i.sdn_retries != get_field(
            "WREN_SDN_CTRL_RETRIES", sdn_ctrl
        ) || ctrl_i.walk_restart_limit != get_field(
            "WREN_WALK_CTRL_RESTART_LIMIT", walk_ctrl
        ) || ctrl_i.pwc_enable != get_field(
            "WREN_ENABLE_PWC", enable
        ) || ctrl_i.l2_enable != get_field(
            "WREN_ENABLE_L2", enable
        ) || ctrl_i.fabric_timeout != get_field(
            "WREN_FABRIC_CTRL_TIMEOUT", fabric_ctrl
        )) begin
      fail($sformatf("ctrl_o %p differs from the control registers", ctrl_i));
    end
    if (irq_i != irq) begin
      fail($sformatf("irq_o is %0b, expected %0b", irq_i, irq));
    end
    if (inject_bits(inject_i) != armed) begin
      fail($sformatf("inject_o is 0x%0h, expected 0x%0h", inject_bits(inject_i), armed));
    end
    if ((inject_bits(inject_done_i) & ~armed) != 0) begin
      fail("inject_done_i pulsed for a target that is not armed");
    end

    expect_ready = busy && psel_i && penable_i;
    if (pready_i != expect_ready) begin
      fail($sformatf("pready is %0b, expected %0b (addr 0x%0h)", pready_i, expect_ready, paddr_i));
    end
    if (!pready_i && pslverr_i) begin
      fail("pslverr high without pready");
    end
    if (pready_i && expect_ready) begin
      transfers++;
      if (pslverr_i != expect_error) begin
        fail($sformatf("pslverr is %0b at 0x%0h, expected %0b", pslverr_i, paddr_i, expect_error));
      end
      if (!expect_write && prdata_i != expect_rdata) begin
        fail($sformatf(
             "read 0x%0h returned 0x%08h, expected 0x%08h", paddr_i, prdata_i, expect_rdata));
      end
    end
  endfunction

  // Advance the model by one clock edge
  function automatic void step();
    bit irq_next;
    bit clear_record[NumErrSources];
    bit clear_counter[NumCounters];
    int unsigned arm;
    int unsigned index;
    int unsigned bits;
    int unsigned mask;
    int unsigned count_max;
    int unsigned now[NumCounters];
    kind_e kind;

    irq_next = 1'b0;
    for (int s = 0; s < NumErrSources; s++) begin
      if (rec_valid[s] && irq_enable[rec_severity[s]]) irq_next = 1'b1;
      clear_record[s] = 1'b0;
    end
    for (int n = 0; n < NumCounters; n++) clear_counter[n] = 1'b0;
    arm = 0;

    // Capture a transfer from the state before the edge
    if (psel_i && !busy) begin
      busy = 1'b1;
      kind = decode(paddr_i, index);
      expect_error = kind == KindNone;
      expect_write = pwrite_i;
      expect_rdata = 0;
      if (!pwrite_i && kind != KindNone) begin
        expect_rdata = read_register(paddr_i);
        if (kind == KindCntLow) snapshot = count[index][63:32];
      end
      if (pwrite_i && kind != KindNone) begin
        write_pending = 1'b1;
        write_addr = paddr_i;
        write_data = pwdata_i;
        write_strb = pstrb_i;
      end
    end else begin
      if (busy && (!psel_i || penable_i)) busy = 1'b0;

      // Apply the write captured at the previous edge
      if (write_pending) begin
        write_pending = 1'b0;
        mask = byte_mask(write_strb);
        bits = write_data & mask;
        kind = decode(write_addr, index);
        if (kind == KindFixed) begin
          if (write_addr == h("WREN_MISS_CTRL")) begin
            miss_ctrl = (miss_ctrl & ~mask) | (bits & writable(write_addr));
          end else if (write_addr == h("WREN_SDN_CTRL")) begin
            sdn_ctrl = (sdn_ctrl & ~mask) | (bits & writable(write_addr));
          end else if (write_addr == h("WREN_WALK_CTRL")) begin
            walk_ctrl = (walk_ctrl & ~mask) | (bits & writable(write_addr));
          end else if (write_addr == h("WREN_ENABLE")) begin
            enable = (enable & ~mask) | (bits & writable(write_addr));
          end else if (write_addr == h("WREN_FABRIC_CTRL")) begin
            fabric_ctrl = (fabric_ctrl & ~mask) | (bits & writable(write_addr));
          end else if (write_addr == h("WREN_RAS_IRQ_ENABLE")) begin
            irq_enable = (irq_enable & ~mask) | (bits & writable(write_addr));
          end else if (write_addr == h("WREN_RAS_INJECT")) begin
            arm = bits & inject_all();
          end
        end else if (kind == KindRecStatus) begin
          clear_record[index] = (bits & h("WREN_REC_STATUS_VALID_MASK")) != 0;
        end else if (kind inside {KindCntLow, KindCntHigh}) begin
          clear_counter[index] = write_strb != 0;
        end
      end
    end

    // Update records, a clear before a same-cycle event
    count_max = h("WREN_REC_STATUS_COUNT_MASK") >> h("WREN_REC_STATUS_COUNT_SHIFT");
    for (int s = 0; s < NumErrSources; s++) begin
      if (clear_record[s]) begin
        rec_valid[s] = 1'b0;
        rec_severity[s] = 0;
        rec_overflow[s] = 1'b0;
        rec_count[s] = 0;
        rec_info[s] = 0;
      end
      if (err_i[s].valid) begin
        if (!rec_valid[s]) begin
          rec_valid[s] = 1'b1;
          rec_severity[s] = err_i[s].severity;
          rec_count[s] = 1;
          rec_info[s] = err_i[s].info;
        end else begin
          rec_overflow[s] = 1'b1;
          if (rec_count[s] < count_max) rec_count[s]++;
          if (err_i[s].severity > rec_severity[s]) rec_severity[s] = err_i[s].severity;
        end
      end
    end

    // Count events two edges after they are pulsed
    increments(events_i, now);
    for (int n = 0; n < NumCounters; n++) begin
      if (clear_counter[n]) count[n] = 0;
      count[n] += in_flight[n];
      in_flight[n] = now[n];
    end

    // Arm and retire injections
    armed = arm | (armed & ~inject_bits(inject_done_i));

    irq   = irq_next;
  endfunction

  // Check that nothing answers while in reset
  always @(posedge clk_i) begin
    if (cycle > 1 && !rst_ni && (pready_i || pslverr_i || irq_i || inject_bits(
            inject_i
        ) != 0)) begin
      fail("an output is active while in reset");
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
    end else begin
      check_outputs();
      step();
    end
  end

endmodule
