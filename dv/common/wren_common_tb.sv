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
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_fifo();
    test_arbiter();
    test_ram();
    test_parity();
    test_secded();
    test_rst_sync();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
