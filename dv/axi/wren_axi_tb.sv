// AXI memory port testbench

module wren_axi_tb;
  import wren_pkg::*;

  // Short drain and latency bound keep the reset tests quick
  function automatic wren_cfg_t tb_cfg();
    wren_cfg_t cfg;
    cfg = WrenCfgDefault;
    cfg.axi_drain = 160;
    cfg.mem_latency_bound = 120;
    return cfg;
  endfunction

  localparam wren_cfg_t Cfg = tb_cfg();
  localparam int unsigned NumWalkers = Cfg.walkers;
  localparam int unsigned NumIds = Cfg.axi_ids;
  localparam int unsigned IdSpace = 1 << AxiIdWidth;
  localparam int unsigned MaxLatency = 60;
  localparam int unsigned PowerOnReset = 2;
  localparam int unsigned StuckLimit = 4000;
  localparam longint unsigned WatchdogCycles = 400000;

  // Address map: slot index above the walker number, errors at the top
  localparam int unsigned SlotCount = 64;
  localparam int unsigned SlvErrSlot = 56;
  localparam int unsigned DecErrSlot = 60;

  typedef enum logic [1:0] {
    WalkerIdle,
    WalkerRequest,
    WalkerWait
  } walker_state_e;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [PaWidth-1:0] addr;
    logic lock;
    int unsigned gen;
    longint unsigned accepted;
    longint unsigned due;
    wren_axi_resp_e resp;
    logic [AxiDataWidth-1:0] data;
    logic unexpected;
  } txn_t;

  typedef struct {
    int unsigned gen;
    logic write;
    wren_axi_resp_e resp;
    logic [AxiDataWidth-1:0] data;
  } expect_t;

  typedef struct {
    wren_mem_op_e op;
    logic [PaWidth-1:0] addr;
    logic [AxiDataWidth-1:0] wdata;
  } script_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  int unsigned gen;

  // Device under test
  logic mem_req_valid;
  logic mem_req_ready;
  wren_mem_req_t mem_req;
  logic mem_rsp_valid;
  wren_mem_rsp_t mem_rsp;
  logic aw_valid;
  logic aw_ready;
  wren_axi_ax_t aw;
  logic w_valid;
  logic w_ready;
  wren_axi_w_t w;
  logic b_valid;
  logic b_ready;
  wren_axi_b_t b;
  logic ar_valid;
  logic ar_ready;
  wren_axi_ax_t ar;
  logic r_valid;
  logic r_ready;
  wren_axi_r_t r;
  wren_err_t err;

  // Stray responses of the directed tests, merged with the slave's own
  logic stray_r_valid;
  wren_axi_r_t stray_r;
  logic stray_b_valid;
  wren_axi_b_t stray_b;
  logic port_r_valid;
  wren_axi_r_t port_r;
  logic port_b_valid;
  wren_axi_b_t port_b;

  assign port_r_valid = r_valid || stray_r_valid;
  assign port_r = stray_r_valid ? stray_r : r;
  assign port_b_valid = b_valid || stray_b_valid;
  assign port_b = stray_b_valid ? stray_b : b;

  wren_axi #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .mem_req_valid_i(mem_req_valid),
      .mem_req_ready_o(mem_req_ready),
      .mem_req_i(mem_req),
      .mem_rsp_valid_o(mem_rsp_valid),
      .mem_rsp_o(mem_rsp),
      .aw_valid_o(aw_valid),
      .aw_ready_i(aw_ready),
      .aw_o(aw),
      .w_valid_o(w_valid),
      .w_ready_i(w_ready),
      .w_o(w),
      .b_valid_i(port_b_valid),
      .b_ready_o(b_ready),
      .b_i(port_b),
      .ar_valid_o(ar_valid),
      .ar_ready_i(ar_ready),
      .ar_o(ar),
      .r_valid_i(port_r_valid),
      .r_ready_o(r_ready),
      .r_i(port_r),
      .err_o(err)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Test knobs
  int unsigned ready_percent;
  logic block_ar;
  logic block_aw;
  logic block_w;
  logic early_request;
  logic random_walkers;
  int unsigned touch_percent;
  int unsigned error_percent;
  int unsigned excl_percent;
  logic inject_unexpected;
  int unsigned unexpected_sent;
  int unsigned unexpected_seen;
  int unsigned error_responses;
  longint unsigned reset_release;
  longint unsigned quiet_until;
  int unsigned completed[NumWalkers];
  int unsigned exokay_writes;
  int unsigned failed_writes;

  // Cycle gates of the directed stray tests
  longint unsigned request_open_at;
  longint unsigned ar_open_at;
  longint unsigned aw_open_at;
  longint unsigned w_open_at;
  logic stray_r_armed;
  logic stray_b_armed;
  longint unsigned stray_at;
  logic [AxiIdWidth-1:0] stray_id;
  int unsigned strays_taken;
  longint unsigned accept_cycle;
  longint unsigned ar_cycle;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  logic [AxiIdWidth-1:0] ar_cycle_id;

  // Memory model with an exclusive monitor per ID
  logic [AxiDataWidth-1:0] memory[logic [PaWidth-1:0]];
  logic reserved[IdSpace];
  logic [PaWidth-1:0] reserved_addr[IdSpace];
  txn_t read_queue[IdSpace][$];
  txn_t write_queue[IdSpace][$];
  txn_t aw_pending[$];
  txn_t w_pending[$];
  expect_t expected[NumWalkers][$];
  txn_t r_current;
  txn_t b_current;

  function automatic logic [AxiDataWidth-1:0] initial_word(logic [PaWidth-1:0] addr);
    return {32'h5a00_0000 ^ 32'(addr >> 5), 32'(addr)};
  endfunction

  function automatic int unsigned walker_of(logic [PaWidth-1:0] addr);
    return int'(addr[4:3]);
  endfunction

  function automatic int unsigned slot_of(logic [PaWidth-1:0] addr);
    return int'(addr[10:5]);
  endfunction

  function automatic logic [PaWidth-1:0] walker_addr(int unsigned walker, int unsigned slot);
    return PaWidth'(32'h0100_0000) | (PaWidth'(slot) << 5) | (PaWidth'(walker) << 3);
  endfunction

  function automatic wren_axi_resp_e decode_resp(logic [PaWidth-1:0] addr);
    if (slot_of(addr) >= DecErrSlot) begin
      return RespDecErr;
    end else if (slot_of(addr) >= SlvErrSlot) begin
      return RespSlvErr;
    end
    return RespOkay;
  endfunction

  function automatic logic [AxiDataWidth-1:0] read_word(logic [PaWidth-1:0] addr);
    if (!memory.exists(addr)) begin
      memory[addr] = initial_word(addr);
    end
    return memory[addr];
  endfunction

  // Break every reservation on an address
  function automatic void touch(logic [PaWidth-1:0] addr);
    for (int unsigned id = 0; id < IdSpace; id++) begin
      if (reserved[id] && reserved_addr[id] == addr) begin
        reserved[id] = 1'b0;
      end
    end
  endfunction

  function automatic void fail(string message);
    $display("  cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Response for an ID that the pool never hands out
  function automatic txn_t unexpected_response();
    txn_t entry;
    entry.id = AxiIdWidth'(NumIds + $urandom_range(IdSpace - NumIds - 1));
    entry.addr = '0;
    entry.lock = 1'b0;
    entry.gen = gen;
    entry.accepted = cycle;
    entry.due = cycle;
    entry.resp = RespOkay;
    entry.data = '0;
    entry.unexpected = 1'b1;
    return entry;
  endfunction

  // Accept an address and data pair and answer it
  function automatic void pair_write();
    txn_t address;
    txn_t beat;
    expect_t entry;
    address = aw_pending.pop_front();
    beat = w_pending.pop_front();
    if (32'(beat.data) != 32'(address.addr)) begin
      fail($sformatf("write data %h paired with address %h", beat.data, address.addr));
    end
    address.resp = decode_resp(address.addr);
    if (address.resp == RespOkay && address.lock) begin
      if (reserved[address.id] && reserved_addr[address.id] == address.addr) begin
        address.resp = RespExOkay;
        memory[address.addr] = beat.data;
        touch(address.addr);
      end
    end else if (address.resp == RespOkay) begin
      memory[address.addr] = beat.data;
      touch(address.addr);
    end
    reserved[address.id] = 1'b0;
    address.due = cycle + 64'($urandom_range(MaxLatency, 1));
    write_queue[address.id].push_back(address);
    entry.gen   = (beat.gen < address.gen) ? beat.gen : address.gen;
    entry.write = 1'b1;
    entry.resp  = address.resp;
    entry.data  = '0;
    expected[walker_of(address.addr)].push_back(entry);
  endfunction

  // Slave channels, reset with the tile
  always @(posedge clk or negedge rst_n) begin
    txn_t entry;
    expect_t expect_entry;
    int unsigned start;
    int unsigned id;
    logic picked;

    // Forget every outstanding access
    if (!rst_n) begin
      for (int unsigned k = 0; k < IdSpace; k++) begin
        read_queue[k].delete();
        write_queue[k].delete();
      end
      aw_pending.delete();
      w_pending.delete();
      r_valid  <= 1'b0;
      b_valid  <= 1'b0;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
    end else begin

      // Capture read addresses
      if (ar_valid && ar_ready) begin
        entry.id = ar.id;
        entry.addr = ar.addr;
        entry.lock = ar.lock;
        entry.gen = gen;
        entry.accepted = cycle;
        entry.due = cycle + 64'($urandom_range(MaxLatency, 1));
        entry.resp = decode_resp(ar.addr);
        entry.data = '0;
        entry.unexpected = 1'b0;
        if (ar.len != 0 || ar.size != 3'd3 || ar.burst != 2'b01) begin
          fail("read is not a single 8-byte INCR beat");
        end
        if (entry.resp == RespOkay) begin
          entry.data = read_word(ar.addr);
          if (ar.lock) begin
            entry.resp = RespExOkay;
            reserved[ar.id] = 1'b1;
            reserved_addr[ar.id] = ar.addr;
          end
        end
        read_queue[ar.id].push_back(entry);
        expect_entry.gen   = gen;
        expect_entry.write = 1'b0;
        expect_entry.resp  = entry.resp;
        expect_entry.data  = entry.data;
        expected[walker_of(ar.addr)].push_back(expect_entry);
      end

      // Capture write addresses and beats
      if (aw_valid && aw_ready) begin
        entry.id = aw.id;
        entry.addr = aw.addr;
        entry.lock = aw.lock;
        entry.gen = gen;
        entry.accepted = cycle;
        entry.unexpected = 1'b0;
        if (aw.len != 0 || aw.size != 3'd3 || aw.burst != 2'b01) begin
          fail("write is not a single 8-byte INCR beat");
        end
        aw_pending.push_back(entry);
      end
      if (w_valid && w_ready) begin
        entry.data = w.data;
        entry.gen = gen;
        entry.accepted = cycle;
        if (!w.last || w.strb != '1) begin
          fail("write beat is not a full last beat");
        end
        w_pending.push_back(entry);
      end
      while (aw_pending.size() != 0 && w_pending.size() != 0) begin
        pair_write();
      end

      // Retire presented responses, checking the latency bound
      if (r_valid && r_ready) begin
        if (r_current.unexpected) begin
          unexpected_sent += (cycle > quiet_until) ? 1 : 0;
        end else if (cycle - r_current.accepted > 64'(Cfg.mem_latency_bound)) begin
          fail("read answered past the latency bound");
        end
        r_valid <= 1'b0;
      end
      if (b_valid && b_ready) begin
        if (b_current.unexpected) begin
          unexpected_sent += (cycle > quiet_until) ? 1 : 0;
        end else if (cycle - b_current.accepted > 64'(Cfg.mem_latency_bound)) begin
          fail("write answered past the latency bound");
        end
        b_valid <= 1'b0;
      end

      // Present a due response, or now and then one for an ID past the pool
      if (!r_valid || r_ready) begin
        picked = 1'b0;
        start  = $urandom_range(IdSpace - 1);
        for (int unsigned k = 0; k < IdSpace; k++) begin
          id = (start + k) % IdSpace;
          if (!picked && read_queue[id].size() != 0 && read_queue[id][0].due <= cycle
              && $urandom_range(
                  3
              ) != 0) begin
            r_current = read_queue[id].pop_front();
            picked = 1'b1;
          end
        end
        if (!picked && inject_unexpected && cycle > quiet_until && $urandom_range(199) == 0) begin
          r_current = unexpected_response();
          picked = 1'b1;
        end
        if (picked) begin
          r_valid <= 1'b1;
          r.id <= r_current.id;
          r.data <= r_current.data;
          r.resp <= r_current.resp;
          r.last <= 1'b1;
        end
      end
      if (!b_valid || b_ready) begin
        picked = 1'b0;
        start  = $urandom_range(IdSpace - 1);
        for (int unsigned k = 0; k < IdSpace; k++) begin
          id = (start + k) % IdSpace;
          if (!picked && write_queue[id].size() != 0 && write_queue[id][0].due <= cycle
              && $urandom_range(
                  3
              ) != 0) begin
            b_current = write_queue[id].pop_front();
            picked = 1'b1;
          end
        end
        if (!picked && inject_unexpected && cycle > quiet_until && $urandom_range(299) == 0) begin
          b_current = unexpected_response();
          picked = 1'b1;
        end
        if (picked) begin
          b_valid <= 1'b1;
          b.id <= b_current.id;
          b.resp <= b_current.resp;
        end
      end

      // Touch addresses from another master
      if ($urandom_range(99) < touch_percent) begin
        touch(walker_addr($urandom_range(NumWalkers - 1), $urandom_range(7)));
      end

      // Draw readies
      ar_ready <= !block_ar && (cycle >= ar_open_at) && ($urandom_range(99) < ready_percent);
      aw_ready <= !block_aw && (cycle >= aw_open_at) && ($urandom_range(99) < ready_percent);
      w_ready  <= !block_w && (cycle >= w_open_at) && ($urandom_range(99) < ready_percent);
    end
  end

  // Walkers
  walker_state_e walker_state[NumWalkers];
  script_t walker_op[NumWalkers];
  script_t script[NumWalkers][$];
  int unsigned walker_wait[NumWalkers];
  logic walker_pair[NumWalkers];
  int unsigned request_owner;
  logic request_busy;

  function automatic script_t random_op(int unsigned walker);
    script_t op;
    int unsigned slot;
    int unsigned pick;
    slot = $urandom_range(7);
    pick = $urandom_range(99);
    if (pick < error_percent) begin
      slot = SlvErrSlot + $urandom_range(7);
    end
    op.addr = walker_addr(walker, slot);
    op.op = (pick >= 100 - excl_percent) ? MemReadExcl : MemRead;
    op.wdata = {$urandom, 32'(op.addr)};
    return op;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    expect_t entry;
    logic matched;
    if (!rst_n) begin
      for (int unsigned walker = 0; walker < NumWalkers; walker++) begin
        walker_state[walker] <= WalkerIdle;
        walker_wait[walker]  <= 0;
        walker_pair[walker]  <= 1'b0;
      end
      mem_req_valid <= 1'b0;
      request_busy  <= 1'b0;
      // Present walker 2's read from reset on
      if (early_request) begin
        walker_state[2] <= WalkerRequest;
        walker_op[2] <= make_op(MemRead, 2, 2);
        request_busy <= 1'b1;
        request_owner <= 2;
        mem_req_valid <= 1'b1;
        mem_req.walker <= WalkerIndexWidth'(2);
        mem_req.op <= MemRead;
        mem_req.addr <= walker_addr(2, 2);
        mem_req.wdata <= '0;
      end
    end else begin
      // Check a routed response
      if (mem_rsp_valid) begin
        if (32'(mem_rsp.walker) >= NumWalkers || walker_state[mem_rsp.walker] != WalkerWait) begin
          fail($sformatf("response to walker %0d, which waits for none", mem_rsp.walker));
        end else begin
          while (expected[mem_rsp.walker].size() != 0 && expected[mem_rsp.walker][0].gen != gen) begin
            void'(expected[mem_rsp.walker].pop_front());
          end
          if (expected[mem_rsp.walker].size() == 0) begin
            fail($sformatf("walker %0d got a response the memory never sent", mem_rsp.walker));
          end else begin
            entry = expected[mem_rsp.walker].pop_front();
            matched = entry.write == mem_rsp.write && entry.resp == mem_rsp.resp
                && (entry.write || entry.data == mem_rsp.rdata);
            if (!matched) begin
              fail($sformatf(
                   "walker %0d: got write %b resp %0d data %h, expected %b %0d %h",
                   mem_rsp.walker,
                   mem_rsp.write,
                   mem_rsp.resp,
                   mem_rsp.rdata,
                   entry.write,
                   entry.resp,
                   entry.data
                   ));
            end
          end
          if (mem_rsp.resp == RespSlvErr || mem_rsp.resp == RespDecErr) begin
            error_responses++;
          end
          if (mem_rsp.write) begin
            if (mem_rsp.resp == RespExOkay) begin
              exokay_writes++;
            end else begin
              failed_writes++;
            end
          end
          completed[mem_rsp.walker]++;
          walker_state[mem_rsp.walker] <= WalkerIdle;
          walker_wait[mem_rsp.walker]  <= $urandom_range(6);
          // Continue an exclusive pair
          if (walker_op[mem_rsp.walker].op == MemReadExcl && script[mem_rsp.walker].size() == 0) begin
            walker_pair[mem_rsp.walker] <= 1'b1;
            walker_op[mem_rsp.walker].op <= (mem_rsp.resp == RespExOkay && $urandom_range(
                4
            ) != 0) ? MemWriteExcl : MemRelease;
          end
        end
      end

      // Issue the next operation
      for (int unsigned walker = 0; walker < NumWalkers; walker++) begin
        if (walker_state[walker] == WalkerIdle && !(mem_rsp_valid && 32'(mem_rsp.walker) == walker)) begin
          if (walker_wait[walker] != 0) begin
            walker_wait[walker] <= walker_wait[walker] - 1;
          end else if (walker_pair[walker]) begin
            walker_pair[walker]  <= 1'b0;
            walker_state[walker] <= WalkerRequest;
          end else if (script[walker].size() != 0) begin
            walker_op[walker] <= script[walker].pop_front();
            walker_state[walker] <= WalkerRequest;
          end else if (random_walkers) begin
            walker_op[walker] <= random_op(walker);
            walker_state[walker] <= WalkerRequest;
          end
        end else if (walker_state[walker] == WalkerWait) begin
          walker_wait[walker] <= walker_wait[walker] + 1;
          if (walker_wait[walker] == StuckLimit) begin
            fail($sformatf("walker %0d never answered", walker));
          end
        end
      end

      // Present one walker's request, held until accepted
      if (mem_req_valid && mem_req_ready) begin
        mem_req_valid <= 1'b0;
        request_busy <= 1'b0;
        walker_state[request_owner] <= (mem_req.op == MemRelease) ? WalkerIdle : WalkerWait;
        walker_wait[request_owner] <= 0;
      end else if (!request_busy && (cycle >= request_open_at)) begin
        for (int unsigned k = 0; k < NumWalkers; k++) begin
          int unsigned walker;
          walker = (request_owner + 1 + k) % NumWalkers;
          if (!request_busy && walker_state[walker] == WalkerRequest) begin
            request_busy <= 1'b1;
            request_owner <= walker;
            mem_req_valid <= 1'b1;
            mem_req.walker <= WalkerIndexWidth'(walker);
            mem_req.op <= walker_op[walker].op;
            mem_req.addr <= walker_op[walker].addr;
            mem_req.wdata <= {$urandom, 32'(walker_op[walker].addr)};
            break;
          end
        end
      end
    end
  end

  // Present a scheduled stray R or B for one handshake, and note the handshake cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_r_valid <= 1'b0;
      stray_b_valid <= 1'b0;
    end else begin
      if ((stray_r_valid && r_valid) || (stray_b_valid && b_valid)) begin
        fail("stray response presented beside a real one");
      end
      if (stray_r_valid && r_ready) begin
        stray_r_valid <= 1'b0;
        strays_taken++;
        unexpected_sent++;
      end
      if (stray_b_valid && b_ready) begin
        stray_b_valid <= 1'b0;
        strays_taken++;
        unexpected_sent++;
      end
      if (stray_r_armed && cycle == stray_at) begin
        stray_r_armed = 1'b0;
        stray_r_valid <= 1'b1;
        stray_r.id <= stray_id;
        stray_r.data <= {$urandom, $urandom};
        stray_r.resp <= RespOkay;
        stray_r.last <= 1'b1;
      end
      if (stray_b_armed && cycle == stray_at) begin
        stray_b_armed = 1'b0;
        stray_b_valid <= 1'b1;
        stray_b.id <= stray_id;
        stray_b.resp <= ($urandom_range(1) == 0) ? RespSlvErr : RespDecErr;
      end
      if (mem_req_valid && mem_req_ready) begin
        accept_cycle = cycle;
      end
      if (ar_valid && ar_ready) begin
        ar_cycle = cycle;
        ar_cycle_id = ar.id;
      end
      if (aw_valid && aw_ready) begin
        aw_cycle = cycle;
      end
      if (w_valid && w_ready) begin
        w_cycle = cycle;
      end
    end
  end

  // Error events line up with error responses, and unexpected ones are counted
  always @(posedge clk) begin
    logic error_rsp;
    error_rsp = mem_rsp_valid && (mem_rsp.resp == RespSlvErr || mem_rsp.resp == RespDecErr);
    if (rst_n && err.valid) begin
      if (err.severity != SevUncorrected) begin
        fail("error event is not uncorrected");
      end
      if (err.info[7]) begin
        unexpected_seen++;
      end else if (!error_rsp || err.info[9:8] != mem_rsp.walker) begin
        fail("error event without an error response");
      end
    end
    if (rst_n && error_rsp && !(err.valid && !err.info[7])) begin
      fail("error response without an error event");
    end
  end

  // Nothing is raised during reset, and nothing new leaves during the drain
  always @(posedge clk) begin
    if (!rst_n) begin
      if (ar_valid || aw_valid || w_valid || r_valid || b_valid) begin
        fail("AXI valid raised during reset");
      end
      if (mem_req_ready || ar_ready || aw_ready || w_ready || r_ready || b_ready) begin
        fail("ready raised during reset");
      end
      if (mem_rsp_valid || err.valid) begin
        fail("response or event during reset");
      end
    end else if (cycle < reset_release + 64'(Cfg.axi_drain)) begin
      if (ar_valid || aw_valid || w_valid || mem_req_ready) begin
        fail("port issued or accepted during the drain");
      end
      if (mem_rsp_valid || err.valid) begin
        fail("response or event passed during drain");
      end
    end
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // A valid stays up until its handshake, except at reset
  logic ar_waiting;
  logic aw_waiting;
  logic w_waiting;
  logic r_waiting;
  logic b_waiting;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
      r_waiting  <= 1'b0;
      b_waiting  <= 1'b0;
    end else begin
      if ((ar_waiting && !ar_valid) || (aw_waiting && !aw_valid) || (w_waiting && !w_valid)) begin
        fail("tile withdrew a valid without its handshake");
      end
      if ((r_waiting && !r_valid) || (b_waiting && !b_valid)) begin
        fail("memory withdrew a valid without its handshake");
      end
      ar_waiting <= ar_valid && !ar_ready;
      aw_waiting <= aw_valid && !aw_ready;
      w_waiting  <= w_valid && !w_ready;
      r_waiting  <= r_valid && !r_ready;
      b_waiting  <= b_valid && !b_ready;
    end
  end

  // Reset the tile together with its slave port, keeping the memory contents
  task automatic tile_reset(int unsigned cycles);
    logic inject;
    // Let injected responses settle so that the count stays exact
    inject = inject_unexpected;
    inject_unexpected = 1'b0;
    repeat (4) @(negedge clk);
    inject_unexpected = inject;
    rst_n = 1'b0;
    gen++;
    #1;
    if (ar_valid || aw_valid || w_valid || r_valid || b_valid) begin
      fail("AXI valid still high after reset assertion");
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle;
    quiet_until = cycle + 64'(Cfg.axi_drain);
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (waited < limit) begin
      @(negedge clk);
      waited++;
      if (!request_busy && walker_state[0] == WalkerIdle && walker_state[1] == WalkerIdle
          && walker_state[2] == WalkerIdle && walker_state[3] == WalkerIdle
          && script[0].size() == 0 && script[1].size() == 0 && script[2].size() == 0
          && script[3].size() == 0 && !walker_pair[0] && !walker_pair[1] && !walker_pair[2]
          && !walker_pair[3]) begin
        break;
      end
    end
    if (waited >= limit) begin
      fail("walkers did not go idle");
    end
  endtask

  task automatic finish_test(string name, int unsigned errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", name, errors - errors_at_start);
    end
  endtask

  function automatic script_t make_op(wren_mem_op_e op, int unsigned walker, int unsigned slot);
    script_t entry;
    entry.op = op;
    entry.addr = walker_addr(walker, slot);
    entry.wdata = '0;
    return entry;
  endfunction

  function automatic int unsigned total_completed();
    int unsigned total;
    total = 0;
    for (int unsigned walker = 0; walker < NumWalkers; walker++) begin
      total += completed[walker];
    end
    return total;
  endfunction

  // Directed: exclusive pair, then one of each error
  task automatic test_exclusive_pair();
    int unsigned errors_at_start;
    int unsigned writes_at_start;
    errors_at_start = errors;
    writes_at_start = exokay_writes;
    $display("RUN: exclusive pair and error responses");
    script[1].push_back(make_op(MemReadExcl, 1, 3));
    script[1].push_back(make_op(MemWriteExcl, 1, 3));
    script[2].push_back(make_op(MemRead, 2, SlvErrSlot));
    script[2].push_back(make_op(MemRead, 2, DecErrSlot));
    script[3].push_back(make_op(MemReadExcl, 3, 4));
    script[3].push_back(make_op(MemRelease, 3, 4));
    script[3].push_back(make_op(MemRead, 3, 4));
    wait_idle(2000);
    if (exokay_writes != writes_at_start + 1) begin
      fail("exclusive write did not succeed");
    end
    finish_test("exclusive_pair", errors_at_start);
  endtask

  // Directed: a stray R from 8 cycles before the read's acceptance to its AR handshake
  task automatic test_stray_read();
    localparam longint unsigned Lead = 16;
    localparam longint unsigned ArDelay = 4;
    int unsigned errors_at_start;
    int unsigned seen_at_start;
    int unsigned taken_at_start;
    int unsigned done_at_start;
    longint unsigned planned;
    errors_at_start = errors;
    $display("RUN: stray R on the ID of a read, before its AR handshake");
    ready_percent = 100;
    touch_percent = 0;
    for (int offset = -8; offset <= int'(ArDelay); offset++) begin
      wait_idle(2000);
      seen_at_start   = unexpected_seen;
      taken_at_start  = strays_taken;
      done_at_start   = completed[1];

      // Hold the read back until the walker presents it
      request_open_at = cycle + 1000;
      script[1].push_back(make_op(MemRead, 1, 2));
      while (walker_state[1] != WalkerRequest) @(negedge clk);

      // Gate the request and the AR handshake, and place the stray
      planned = cycle + Lead;
      request_open_at = planned;
      ar_open_at = planned + ArDelay;
      stray_id = '0;
      stray_at = longint'(planned) + longint'(offset);
      stray_r_armed = 1'b1;
      wait_idle(2000);
      repeat (4) @(negedge clk);

      // Check the timing that the test relies on, then the outcome
      if (accept_cycle != planned + 1 || ar_cycle != planned + 1 + ArDelay || ar_cycle_id != stray_id)
      begin
        fail($sformatf(
             "offset %0d: accepted in %0d, AR in %0d on ID %0d, planned %0d and %0d on 0",
             offset,
             accept_cycle,
             ar_cycle,
             ar_cycle_id,
             planned + 1,
             planned + 1 + ArDelay
             ));
      end
      if (strays_taken != taken_at_start + 1) begin
        fail($sformatf("offset %0d: stray R not taken by the port", offset));
      end
      if (unexpected_seen != seen_at_start + 1) begin
        fail($sformatf(
             "offset %0d: %0d unexpected responses recorded for one stray R",
             offset,
             unexpected_seen - seen_at_start
             ));
      end
      if (completed[1] != done_at_start + 1) begin
        fail($sformatf(
             "offset %0d: %0d responses for one read", offset, completed[1] - done_at_start));
      end
    end
    request_open_at = 0;
    ar_open_at = 0;
    touch_percent = 2;
    finish_test("stray_read", errors_at_start);
  endtask

  // Directed: a stray B from 8 cycles before the exclusive write's acceptance to the later of its
  // AW and W handshakes, with either handshake first
  task automatic test_stray_write();
    localparam longint unsigned Lead = 16;
    localparam longint unsigned FirstDelay = 2;
    localparam longint unsigned SecondDelay = 5;
    int unsigned errors_at_start;
    int unsigned seen_at_start;
    int unsigned taken_at_start;
    int unsigned writes_at_start;
    longint unsigned planned;
    errors_at_start = errors;
    $display("RUN: stray B on the ID of an exclusive write, before its AW and W handshakes");
    ready_percent = 100;
    touch_percent = 0;
    for (int order = 0; order < 2; order++) begin
      for (int offset = -8; offset <= int'(SecondDelay); offset++) begin
        wait_idle(2000);

        // Run the exclusive read, and hold the write back once the read is accepted
        script[2].push_back(make_op(MemReadExcl, 2, 5));
        script[2].push_back(make_op(MemWriteExcl, 2, 5));
        while (!(mem_req_valid && mem_req_ready)) @(negedge clk);
        request_open_at = cycle + 1000;
        @(negedge clk);
        while (walker_state[2] != WalkerRequest) @(negedge clk);
        seen_at_start = unexpected_seen;
        taken_at_start = strays_taken;
        writes_at_start = exokay_writes;

        // Gate the write request and its two handshakes, and place the stray
        planned = cycle + Lead;
        request_open_at = planned;
        aw_open_at = planned + ((order == 0) ? FirstDelay : SecondDelay);
        w_open_at = planned + ((order == 0) ? SecondDelay : FirstDelay);
        stray_id = ar_cycle_id;
        stray_at = longint'(planned) + longint'(offset);
        stray_b_armed = 1'b1;
        wait_idle(2000);
        repeat (4) @(negedge clk);

        // Check the timing that the test relies on, then the outcome
        if (accept_cycle != planned + 1 || aw_cycle != aw_open_at + 1 || w_cycle != w_open_at + 1)
        begin
          fail($sformatf(
               "offset %0d: write accepted in %0d, AW in %0d, W in %0d, planned %0d",
               offset,
               accept_cycle,
               aw_cycle,
               w_cycle,
               planned + 1
               ));
        end
        if (strays_taken != taken_at_start + 1) begin
          fail($sformatf("offset %0d: stray B not taken by the port", offset));
        end
        if (unexpected_seen != seen_at_start + 1) begin
          fail($sformatf(
               "offset %0d: %0d unexpected responses recorded for one stray B",
               offset,
               unexpected_seen - seen_at_start
               ));
        end
        if (exokay_writes != writes_at_start + 1) begin
          fail($sformatf("offset %0d: exclusive write not completed by its own B", offset));
        end
      end
    end
    request_open_at = 0;
    aw_open_at = 0;
    w_open_at = 0;
    touch_percent = 2;
    finish_test("stray_write", errors_at_start);
  endtask

  // Random traffic with backpressure, touches, errors and unexpected responses
  task automatic test_random(string name, int unsigned cycles, int unsigned resets);
    int unsigned errors_at_start;
    int unsigned done_at_start;
    errors_at_start = errors;
    done_at_start   = total_completed();
    $display("RUN: %s", name);
    random_walkers = 1'b1;
    inject_unexpected = 1'b1;
    for (int unsigned part = 0; part <= resets; part++) begin
      ready_percent = 20 + $urandom_range(80);
      repeat (cycles / (resets + 1)) @(negedge clk);
      $display("  part %0d: %0d responses, %0d exclusive writes ok, %0d failed", part,
               total_completed() - done_at_start, exokay_writes, failed_writes);
      if (part < resets) begin
        tile_reset(1 + $urandom_range(4));
      end
    end
    random_walkers = 1'b0;
    inject_unexpected = 1'b0;
    wait_idle(StuckLimit);
    ready_percent = 70;
    repeat (Cfg.mem_latency_bound + 20) @(negedge clk);
    if (unexpected_seen != unexpected_sent) begin
      fail($sformatf("%0d unexpected responses sent, %0d reported", unexpected_sent, unexpected_seen
           ));
    end
    if (total_completed() - done_at_start < cycles / 40) begin
      fail("too few responses");
    end
    finish_test(name, errors_at_start);
  endtask

  // Directed: one half of a write accepted, tile reset, both ends forget it
  task automatic test_reset_between_address_and_data(logic block_data);
    int unsigned errors_at_start;
    logic [PaWidth-1:0] addr;
    logic [AxiDataWidth-1:0] word;
    int unsigned waited;
    errors_at_start = errors;
    $display("RUN: reset with %s accepted and %s stalled", block_data ? "AW" : "W",
             block_data ? "W" : "AW");
    ready_percent = 100;
    addr = walker_addr(0, 5);
    script[0].push_back(make_op(MemReadExcl, 0, 5));
    wait_idle(2000);
    word = read_word(addr);
    block_w = block_data;
    block_aw = !block_data;
    script[0].push_back(make_op(MemWriteExcl, 0, 5));
    waited = 0;
    while (!(block_data ? (aw_pending.size() != 0) : (w_pending.size() != 0)) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 200) begin
      fail("first half of the write was never accepted");
    end
    tile_reset(3);
    if (aw_pending.size() != 0 || w_pending.size() != 0) begin
      fail("slave port kept a write half across the reset");
    end
    block_w  = 1'b0;
    block_aw = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (aw_valid || w_valid) begin
        fail("write half raised again after the reset");
      end
    end
    if (memory[addr] != word) begin
      fail("page table word written by a forgotten write");
    end
    // Follow with fresh writes, which must pair with their own data
    for (int unsigned walker = 0; walker < NumWalkers; walker++) begin
      script[walker].push_back(make_op(MemReadExcl, walker, 6));
      script[walker].push_back(make_op(MemWriteExcl, walker, 6));
    end
    wait_idle(4000);
    if (aw_pending.size() != 0 || w_pending.size() != 0) begin
      fail("write halves left unpaired");
    end
    finish_test(block_data ? "reset_between_aw_and_w" : "reset_between_w_and_aw", errors_at_start);
  endtask

  // Directed: read address raised and stalled, tile reset, the read is forgotten
  task automatic test_reset_with_read_address_raised();
    int unsigned errors_at_start;
    int unsigned waited;
    int unsigned done_at_start;
    errors_at_start = errors;
    $display("RUN: reset with AR raised and not accepted");
    ready_percent = 100;
    block_ar = 1'b1;
    script[1].push_back(make_op(MemRead, 1, 7));
    waited = 0;
    while (!ar_valid && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 200) begin
      fail("read address never raised");
    end
    repeat (5) @(negedge clk);
    tile_reset(2);
    block_ar = 1'b0;
    done_at_start = total_completed();
    script[1].push_back(make_op(MemRead, 1, 7));
    wait_idle(2000);
    if (total_completed() != done_at_start + 1) begin
      fail("read after the reset was not answered once");
    end
    finish_test("reset_with_ar_raised", errors_at_start);
  endtask

  // Directed: request in the first cycle after reset, accepted when the drain ends
  task automatic test_first_cycle_after_reset();
    int unsigned errors_at_start;
    longint unsigned accepted_at;
    longint unsigned issued_at;
    logic first_cycle_valid;
    errors_at_start = errors;
    $display("RUN: request in the first cycle after reset, old reads forgotten");
    ready_percent = 100;
    for (int unsigned walker = 0; walker < NumWalkers; walker++) begin
      script[walker].push_back(make_op(MemRead, walker, 1));
    end
    repeat (3) @(negedge clk);
    early_request = 1'b1;
    tile_reset(2);
    early_request = 1'b0;
    @(posedge clk);
    first_cycle_valid = mem_req_valid;
    if (!first_cycle_valid) begin
      fail("no request in the first cycle after reset");
    end
    accepted_at = 0;
    issued_at   = 0;
    while (issued_at == 0 && cycle < reset_release + 64'(4 * Cfg.axi_drain)) begin
      if (mem_req_valid && mem_req_ready && accepted_at == 0) begin
        accepted_at = cycle;
      end
      if (ar_valid && ar_ready) begin
        issued_at = cycle;
      end
      @(posedge clk);
    end
    if (accepted_at < reset_release + 64'(Cfg.axi_drain)) begin
      fail($sformatf("request accepted %0d cycles after reset", accepted_at - reset_release));
    end else if (accepted_at > reset_release + 64'(Cfg.axi_drain) + 2) begin
      fail($sformatf(
           "request waited %0d cycles past the drain",
           accepted_at - reset_release - 64'(Cfg.axi_drain)
           ));
    end
    if (issued_at == 0 || issued_at > accepted_at + 2) begin
      fail("read address not issued after the request was accepted");
    end
    wait_idle(2000);
    $display("  accepted %0d cycles after reset, AR handshake %0d cycles later",
             accepted_at - reset_release, issued_at - accepted_at);
    finish_test("first_cycle_after_reset", errors_at_start);
  endtask

  // Sequence
  initial begin
    errors = 0;
    passed = 0;
    failed = 0;
    gen = 0;
    cycle = 0;
    ready_percent = 70;
    block_ar = 1'b0;
    block_aw = 1'b0;
    block_w = 1'b0;
    early_request = 1'b0;
    random_walkers = 1'b0;
    touch_percent = 2;
    error_percent = 5;
    excl_percent = 40;
    inject_unexpected = 1'b0;
    unexpected_sent = 0;
    unexpected_seen = 0;
    error_responses = 0;
    exokay_writes = 0;
    failed_writes = 0;
    request_open_at = 0;
    ar_open_at = 0;
    aw_open_at = 0;
    w_open_at = 0;
    stray_r_armed = 1'b0;
    stray_b_armed = 1'b0;
    stray_at = 0;
    stray_id = '0;
    strays_taken = 0;
    for (int unsigned walker = 0; walker < NumWalkers; walker++) begin
      completed[walker] = 0;
    end
    for (int unsigned id = 0; id < IdSpace; id++) begin
      reserved[id] = 1'b0;
    end
    request_owner = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_release = 0;
    quiet_until   = 0;

    // Hold the memory and the tile in reset together at power-on
    repeat (PowerOnReset) @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle;
    quiet_until = cycle + 64'(Cfg.axi_drain);
    repeat (Cfg.axi_drain + 4) @(negedge clk);
    finish_test("power_on_reset", 0);

    test_exclusive_pair();
    test_reset_between_address_and_data(1'b1);
    test_reset_between_address_and_data(1'b0);
    test_reset_with_read_address_raised();
    test_first_cycle_after_reset();
    test_stray_read();
    test_stray_write();
    test_random("random_traffic", 20000, 0);
    test_random("random_traffic_with_resets", 40000, 6);
    touch_percent = 30;
    test_random("exclusive_contention", 10000, 1);

    $display("  %0d exclusive writes ok, %0d failed, %0d error responses, %0d unexpected",
             exokay_writes, failed_writes, error_responses, unexpected_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
