// Shared primitives testbench

module wren_common_tb;
  import wren_pkg::*;

  localparam int unsigned NumReq = 5;
  localparam int unsigned RamWords = 64;
  localparam int unsigned RamWidth = L2WordWidth;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  localparam int unsigned CodeWidth = L2WordWidth + secded_checks(L2WordWidth);
  localparam int unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst_n;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;
  longint unsigned cycle;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WatchdogCycles)) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Record one test result
  task automatic finish_test(string name, int unsigned test_errors);
    if (test_errors == 0) begin
      passed++;
      $display("PASS: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", name, test_errors);
    end
  endtask

  task automatic pulse_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // FIFOs under the queue model
  logic fifo_enable;
  int unsigned fifo_push_percent;
  int unsigned fifo_pop_percent;
  int unsigned fifo3_errors;
  int unsigned fifo3_transfers;
  int unsigned fifo1_errors;
  int unsigned fifo1_transfers;

  wren_fifo_check #(
      .Depth(3)
  ) u_fifo3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(fifo_enable),
      .push_percent_i(fifo_push_percent),
      .pop_percent_i(fifo_pop_percent),
      .errors_o(fifo3_errors),
      .transfers_o(fifo3_transfers)
  );

  wren_fifo_check #(
      .Depth(1)
  ) u_fifo1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(fifo_enable),
      .push_percent_i(fifo_push_percent),
      .pop_percent_i(fifo_pop_percent),
      .errors_o(fifo1_errors),
      .transfers_o(fifo1_transfers)
  );

  // Arbiter
  logic [NumReq-1:0] arb_request;
  logic [NumReq-1:0] arb_grant;
  logic arb_advance;

  wren_rr_arb #(
      .NumReq(NumReq)
  ) u_arb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .request_i(arb_request),
      .grant_o(arb_grant),
      .advance_i(arb_advance)
  );

  // RAM
  logic ram_enable;
  logic ram_write;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [RamWidth-1:0] ram_wdata;
  logic [RamWidth-1:0] ram_rdata;

  wren_ram_sp #(
      .Words(RamWords),
      .Width(RamWidth)
  ) u_ram (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(ram_enable),
      .write_i(ram_write),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // SECDED pair with an error mask between them
  wren_l2_word_t secded_data;
  logic [CodeWidth-1:0] secded_code;
  logic [CodeWidth-1:0] secded_flip;
  wren_l2_word_t secded_corrected;
  logic secded_single;
  logic secded_double;

  wren_secded_enc #(
      .DataWidth(L2WordWidth)
  ) u_enc (
      .data_i(secded_data),
      .code_o(secded_code)
  );

  wren_secded_dec #(
      .DataWidth(L2WordWidth)
  ) u_dec (
      .code_i  (secded_code ^ secded_flip),
      .data_o  (secded_corrected),
      .single_o(secded_single),
      .double_o(secded_double)
  );

  // Parity
  logic [40:0] parity_data;
  logic parity_bit;

  wren_parity #(
      .Width(41)
  ) u_parity (
      .data_i  (parity_data),
      .parity_o(parity_bit)
  );

  // Reset synchronizer
  logic sync_rst_n;
  logic sync_rst_copy_n;

  wren_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_no     (sync_rst_n),
      .rst_copy_no(sync_rst_copy_n)
  );

  // Error event merge with a short hold so that it saturates
  localparam int unsigned MergeCountWidth = 3;
  localparam int unsigned MergeLimit = (1 << MergeCountWidth) - 1;

  wren_err_t merge_first;
  wren_err_t merge_second;
  wren_err_t merge_out;

  wren_err_merge #(
      .CountWidth(MergeCountWidth)
  ) u_merge (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .first_i (merge_first),
      .second_i(merge_second),
      .err_o   (merge_out)
  );

  // Run FIFOs with random backpressure and a reset in mid-traffic
  task automatic test_fifo();
    int unsigned errors_at_start;
    $display("RUN: fifo against queue model");
    errors_at_start = fifo3_errors + fifo1_errors;
    fifo_enable = 1'b1;
    for (int unsigned phase = 0; phase < 4; phase++) begin
      fifo_push_percent = (phase % 2 == 0) ? 80 : 30;
      fifo_pop_percent  = (phase % 2 == 0) ? 30 : 80;
      repeat (2000) @(negedge clk);
      $display("  phase %0d: %0d and %0d transfers", phase, fifo3_transfers, fifo1_transfers);
      pulse_reset(2);
    end
    fifo_enable = 1'b0;
    repeat (10) @(negedge clk);
    if (fifo3_transfers < 2000 || fifo1_transfers < 1000) begin
      $display("  too few transfers");
      errors++;
    end
    finish_test("fifo", fifo3_errors + fifo1_errors - errors_at_start + errors);
  endtask

  // Compare grants with a rotating-pointer model
  task automatic test_arbiter();
    int unsigned pointer;
    int unsigned expected;
    errors = 0;
    $display("RUN: round-robin arbiter against pointer model");
    pointer = 0;
    for (int unsigned step = 0; step < 20000; step++) begin
      @(negedge clk);
      if (step == 10000) begin
        rst_n   = 1'b0;
        pointer = 0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      arb_request = NumReq'($urandom);
      if (step % 7 == 0) begin
        arb_request = '1;
      end
      arb_advance = $urandom_range(3) != 0;
      #1;
      expected = NumReq;
      for (int unsigned k = 0; k < NumReq; k++) begin
        if (expected == NumReq && arb_request[(pointer+k)%NumReq]) begin
          expected = (pointer + k) % NumReq;
        end
      end
      if (expected == NumReq ? (arb_grant != '0) : (arb_grant != (NumReq'(1) << expected))) begin
        $display("  step %0d: request %b grant %b, expected index %0d", step, arb_request,
                 arb_grant, expected);
        errors++;
      end
      if (arb_advance && expected != NumReq) begin
        pointer = (expected + 1) % NumReq;
      end
    end
    arb_request = '0;
    arb_advance = 1'b0;
    finish_test("arbiter", errors);
  endtask

  // Write and read the RAM against an array
  task automatic test_ram();
    logic [RamWidth-1:0] model[RamWords];
    logic known[RamWords];
    logic [RamAddrWidth-1:0] addr;
    errors = 0;
    $display("RUN: ram model, %0d x %0d", RamWords, RamWidth);
    for (int unsigned a = 0; a < RamWords; a++) begin
      known[a] = 1'b0;
    end
    for (int unsigned step = 0; step < 6000; step++) begin
      @(negedge clk);
      addr = RamAddrWidth'($urandom);
      ram_enable = $urandom_range(3) != 0;
      ram_write = ram_enable && (step < 200 || $urandom_range(1) == 0);
      ram_addr = addr;
      for (int unsigned w = 0; w < RamWidth; w += 32) begin
        ram_wdata[w+:32] = $urandom;
      end
      if (ram_enable && ram_write) begin
        model[addr] = ram_wdata;
        known[addr] = 1'b1;
      end
      if (ram_enable && !ram_write) begin
        @(negedge clk);
        ram_enable = 1'b0;
        if (known[addr] && ram_rdata != model[addr]) begin
          $display("  read %0d: %h, expected %h", addr, ram_rdata, model[addr]);
          errors++;
        end
      end
    end
    ram_enable = 1'b0;
    finish_test("ram", errors);
  endtask

  // Every single error corrected, every double error flagged
  task automatic test_secded();
    int unsigned words;
    errors = 0;
    words  = 8;
    $display("RUN: secded over %0d data bits, %0d code bits", L2WordWidth, CodeWidth);
    for (int unsigned word = 0; word < words; word++) begin
      for (int unsigned w = 0; w < L2WordWidth; w += 32) begin
        secded_data[w+:32] = $urandom;
      end
      if (word == 0) begin
        secded_data = '0;
      end else if (word == 1) begin
        secded_data = '1;
      end
      secded_flip = '0;
      #1;
      if (secded_single || secded_double || secded_corrected != secded_data) begin
        $display("  word %0d: clean word flagged", word);
        errors++;
      end
      for (int unsigned i = 0; i < CodeWidth; i++) begin
        secded_flip = '0;
        secded_flip[i] = 1'b1;
        #1;
        if (!secded_single || secded_double || secded_corrected != secded_data) begin
          $display("  word %0d: bit %0d not corrected", word, i);
          errors++;
        end
        for (int unsigned j = i + 1; j < CodeWidth; j++) begin
          secded_flip[j] = 1'b1;
          #1;
          if (secded_single || !secded_double) begin
            $display("  word %0d: bits %0d and %0d not flagged", word, i, j);
            errors++;
          end
          secded_flip[j] = 1'b0;
        end
      end
      $display("  word %0d done", word);
    end
    secded_flip = '0;
    finish_test("secded", errors);
  endtask

  // Parity against a bit count
  task automatic test_parity();
    errors = 0;
    $display("RUN: parity");
    for (int unsigned step = 0; step < 2000; step++) begin
      parity_data = {9'($urandom), $urandom};
      #1;
      if (parity_bit != ($countones(parity_data) % 2 == 1)) begin
        errors++;
      end
    end
    finish_test("parity", errors);
  endtask

  // Assert at once, release after two edges
  task automatic test_rst_sync();
    errors = 0;
    $display("RUN: reset synchronizer");
    for (int unsigned trial = 0; trial < 4; trial++) begin
      @(negedge clk);
      #2;
      rst_n = 1'b0;
      #1;
      if (sync_rst_n || sync_rst_copy_n) begin
        $display("  reset not asserted at once");
        errors++;
      end
      repeat (3) @(negedge clk);
      #2;
      rst_n = 1'b1;
      for (int unsigned edges = 1; edges <= 3; edges++) begin
        @(posedge clk);
        #1;
        if (sync_rst_n != (edges >= 2) || sync_rst_copy_n != sync_rst_n) begin
          $display("  after %0d edges reset is %b, copy %b", edges, sync_rst_n, sync_rst_copy_n);
          errors++;
        end
      end
    end
    finish_test("rst_sync", errors);
  endtask

  // Build one event
  function automatic wren_err_t make_event(logic valid, wren_severity_e severity,
                                           int unsigned info);
    wren_err_t event_word;
    event_word.valid = valid;
    event_word.severity = severity;
    event_word.info = ErrInfoWidth'(info);
    return event_word;
  endfunction

  // Drive both sources for one cycle and compare the merged event
  task automatic merge_step(wren_err_t first, wren_err_t second, wren_err_t expected, string step,
                            ref int unsigned step_errors);
    @(negedge clk);
    merge_first  = first;
    merge_second = second;
    #1;
    if (merge_out.valid != expected.valid || (expected.valid && merge_out != expected)) begin
      $display("  %s: out %b/%0d/%h, expected %b/%0d/%h", step, merge_out.valid, merge_out.severity,
               merge_out.info, expected.valid, expected.severity, expected.info);
      step_errors++;
    end
  endtask

  // Collide the sources in one cycle, in a run and past the hold limit
  task automatic test_merge_directed();
    wren_err_t idle_event;
    wren_err_t expected;
    string step;
    errors = 0;
    idle_event = make_event(1'b0, SevCorrected, 0);
    $display("RUN: error merge, directed collisions with a hold limit of %0d", MergeLimit);
    pulse_reset(2);

    // Pass either source alone
    merge_step(make_event(1'b1, SevUncorrected, 'h11), idle_event, make_event(
               1'b1, SevUncorrected, 'h11), "first alone", errors);
    merge_step(idle_event, make_event(1'b1, SevRecovered, 'h22), make_event(1'b1, SevRecovered, 'h22
               ), "second alone", errors);
    merge_step(idle_event, idle_event, idle_event, "idle", errors);

    // Report the second source one cycle after a single collision
    merge_step(make_event(1'b1, SevUncorrected, 'h100), make_event(1'b1, SevUncorrected, 'h200),
               make_event(1'b1, SevUncorrected, 'h100), "collision", errors);
    merge_step(idle_event, idle_event, make_event(1'b1, SevUncorrected, 'h200), "held after one",
               errors);
    merge_step(idle_event, idle_event, idle_event, "empty after one", errors);

    // Hold four colliding events, report the first one's information four times
    for (int unsigned k = 0; k < 4; k++) begin
      step = $sformatf("run collision %0d", k);
      merge_step(make_event(1'b1, SevFatal, 'h300 + k), make_event(
                 1'b1, (k == 2) ? SevFatal : SevCorrected, 'h400 + k), make_event(
                 1'b1, SevFatal, 'h300 + k), step, errors);
    end
    merge_step(idle_event, idle_event, make_event(1'b1, SevFatal, 'h400), "run drain 0", errors);

    // A new second event while the hold drains joins it
    merge_step(idle_event, make_event(1'b1, SevCorrected, 'h500), make_event(1'b1, SevFatal, 'h400),
               "run drain 1", errors);
    for (int unsigned k = 2; k < 5; k++) begin
      step = $sformatf("run drain %0d", k);
      merge_step(idle_event, idle_event, make_event(1'b1, SevFatal, 'h400), step, errors);
    end
    merge_step(idle_event, idle_event, idle_event, "empty after run", errors);

    // Stop counting at the limit
    for (int unsigned k = 0; k < MergeLimit + 3; k++) begin
      step = $sformatf("saturation collision %0d", k);
      merge_step(make_event(1'b1, SevUncorrected, 'h600 + k), make_event(
                 1'b1, SevUncorrected, 'h700 + k), make_event(1'b1, SevUncorrected, 'h600 + k),
                 step, errors);
    end
    for (int unsigned k = 0; k < MergeLimit; k++) begin
      step = $sformatf("saturation drain %0d", k);
      merge_step(idle_event, idle_event, make_event(1'b1, SevUncorrected, 'h700), step, errors);
    end
    merge_step(idle_event, idle_event, idle_event, "empty after saturation", errors);

    // Drop the hold at reset
    merge_step(make_event(1'b1, SevUncorrected, 'h800), make_event(1'b1, SevUncorrected, 'h900),
               make_event(1'b1, SevUncorrected, 'h800), "collision before reset", errors);
    @(posedge clk);
    #1;
    merge_first  = idle_event;
    merge_second = idle_event;
    pulse_reset(1);
    merge_step(idle_event, idle_event, idle_event, "empty after reset", errors);
    finish_test("merge_directed", errors);
  endtask

  // Random traffic against a count of held events
  task automatic test_merge_random();
    wren_err_t first;
    wren_err_t second;
    wren_err_t expected;
    int unsigned held;
    wren_severity_e held_severity;
    int unsigned held_info;
    longint unsigned events_in;
    longint unsigned events_out;
    longint unsigned dropped;
    int unsigned first_percent;
    int unsigned second_percent;
    logic hold;
    logic report_held;
    errors = 0;
    $display("RUN: error merge, random traffic against a hold model");
    merge_first  = make_event(1'b0, SevCorrected, 0);
    merge_second = make_event(1'b0, SevCorrected, 0);
    pulse_reset(2);
    held = 0;
    held_severity = SevCorrected;
    held_info = 0;
    events_in = 0;
    events_out = 0;
    dropped = 0;
    for (int unsigned phase = 0; phase < 4; phase++) begin
      first_percent  = (phase % 2 == 0) ? 90 : 40;
      second_percent = (phase < 2) ? 50 : 20;
      for (int unsigned cycle_in_phase = 0; cycle_in_phase < 5000; cycle_in_phase++) begin
        first = make_event($urandom_range(99) < first_percent, wren_severity_e'($urandom_range(3)),
                           $urandom);
        second = make_event($urandom_range(99) < second_percent,
                            wren_severity_e'($urandom_range(3)), $urandom);

        // Expect the first source, then the held event, then the second source
        if (first.valid) begin
          expected = first;
        end else if (held != 0) begin
          expected = make_event(1'b1, held_severity, held_info);
        end else begin
          expected = second;
        end
        merge_step(first, second, expected, $sformatf("phase %0d cycle %0d", phase, cycle_in_phase),
                   errors);
        events_in += longint'(first.valid) + longint'(second.valid);
        events_out += longint'(merge_out.valid);

        // Update the hold
        hold = second.valid && (first.valid || held != 0);
        report_held = held != 0 && !first.valid;
        if (hold && held == 0) begin
          held_severity = second.severity;
          held_info = second.info;
        end else if (hold && second.severity > held_severity) begin
          held_severity = second.severity;
        end
        if (hold && !report_held) begin
          if (held == MergeLimit) begin
            dropped++;
          end else begin
            held++;
          end
        end else if (!hold && report_held) begin
          held--;
        end
      end
      $display("  phase %0d: %0d events in, %0d out, %0d held, %0d dropped", phase, events_in,
               events_out, held, dropped);
    end

    // Drain and balance the counts
    for (int unsigned k = 0; k < MergeLimit + 1; k++) begin
      @(negedge clk);
      merge_first  = make_event(1'b0, SevCorrected, 0);
      merge_second = make_event(1'b0, SevCorrected, 0);
      #1;
      events_out += longint'(merge_out.valid);
    end
    if (events_in != events_out + dropped) begin
      $display("  %0d events in, %0d out and %0d dropped", events_in, events_out, dropped);
      errors++;
    end
    if (dropped == 0) begin
      $display("  the hold never saturated");
      errors++;
    end
    finish_test("merge_random", errors);
  endtask

  // Sequence
  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    fifo_enable = 1'b0;
    fifo_push_percent = 0;
    fifo_pop_percent = 0;
    arb_request = '0;
    arb_advance = 1'b0;
    ram_enable = 1'b0;
    ram_write = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    secded_data = '0;
    secded_flip = '0;
    parity_data = '0;
    merge_first = '0;
    merge_second = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_fifo();
    test_arbiter();
    test_ram();
    test_parity();
    test_secded();
    test_rst_sync();
    test_merge_directed();
    test_merge_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
