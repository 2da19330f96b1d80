// Gate-level tile test

`timescale 1ns / 10ps

module wren_gate_tb;

  // Port widths of the tile's structs
  localparam integer LookupReqWidth = 275;
  localparam integer LookupRspWidth = 110;
  localparam integer FenceReqWidth = 98;
  localparam integer FenceRspWidth = 1;
  localparam integer ClusterTagWidth = 40;
  localparam integer FlitsWidth = 527;
  localparam integer CreditsWidth = 3;
  localparam integer AxiAxWidth = 85;
  localparam integer AxiWWidth = 73;
  localparam integer AxiBWidth = 6;
  localparam integer AxiRWidth = 71;

  // Flit valid bits of the ring link
  localparam integer FlitReqValid = 526;
  localparam integer FlitRspValid = 315;
  localparam integer FlitInvValid = 143;

  // Layout build and register map
  localparam [31:0] IdValue = 32'h5752_0100;
  localparam [31:0] Config0Value = 32'h0808_0880;
  localparam [31:0] Config1Value = 32'h0204_0040;
  localparam [31:0] Config2Value = 32'h0404_0808;
  localparam [31:0] MissCtrlValue = 32'h0003_1000;
  localparam [31:0] SdnCtrlValue = 32'h0004_0400;
  localparam [31:0] WalkCtrlValue = 32'h0000_0004;
  localparam [31:0] EnableValue = 32'h0000_0003;

  localparam real ClockPeriod = 2.5;
  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 1200;
  localparam integer ApbTimeout = 64;

  reg clk;
  reg rst_n;
  reg checking;
  integer errors;
  integer cycles;
  integer checks;

  // Tile inputs
  reg [2:0] tile_id;
  reg ilookup_valid;
  reg [LookupReqWidth-1:0] ilookup_req;
  reg ilookup_rsp_ready;
  reg [1:0] dlookup_valid;
  reg [2*LookupReqWidth-1:0] dlookup_req;
  reg [1:0] dlookup_rsp_ready;
  reg fence_valid;
  reg [FenceReqWidth-1:0] fence_req;
  reg fence_rsp_ready;
  reg cmd_valid;
  reg [FenceReqWidth-1:0] cmd_req;
  reg cmd_rsp_ready;
  reg cluster_out_ready;
  reg cluster_out_ack;
  reg [ClusterTagWidth-1:0] cluster_out_ack_tag;
  reg cluster_out_ack_failed;
  reg cluster_in_valid;
  reg [FenceReqWidth-1:0] cluster_in;
  reg [CreditsWidth-1:0] ring_out_credit;
  reg [FlitsWidth-1:0] ring_in;
  reg up_link_ready;
  reg down_link_ready;
  reg axi_aw_ready;
  reg axi_w_ready;
  reg axi_b_valid;
  reg [AxiBWidth-1:0] axi_b;
  reg axi_ar_ready;
  reg axi_r_valid;
  reg [AxiRWidth-1:0] axi_r;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [11:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [3:0] apb_pstrb;
  reg [2:0] apb_pprot;

  // Tile outputs
  wire ilookup_ready;
  wire ilookup_rsp_valid;
  wire [LookupRspWidth-1:0] ilookup_rsp;
  wire [1:0] dlookup_ready;
  wire [1:0] dlookup_rsp_valid;
  wire [2*LookupRspWidth-1:0] dlookup_rsp;
  wire fence_ready;
  wire fence_rsp_valid;
  wire [FenceRspWidth-1:0] fence_rsp;
  wire cmd_ready;
  wire cmd_rsp_valid;
  wire [FenceRspWidth-1:0] cmd_rsp;
  wire cluster_out_valid;
  wire [FenceReqWidth-1:0] cluster_out;
  wire [ClusterTagWidth-1:0] cluster_out_tag;
  wire cluster_in_ready;
  wire cluster_in_ack;
  wire cluster_in_ack_failed;
  wire [FlitsWidth-1:0] ring_out;
  wire [CreditsWidth-1:0] ring_in_credit;
  wire link_ready;
  wire axi_aw_valid;
  wire [AxiAxWidth-1:0] axi_aw;
  wire axi_w_valid;
  wire [AxiWWidth-1:0] axi_w;
  wire axi_b_ready;
  wire axi_ar_valid;
  wire [AxiAxWidth-1:0] axi_ar;
  wire axi_r_ready;
  wire apb_pready;
  wire [31:0] apb_prdata;
  wire apb_pslverr;
  wire irq;

  // Synthesized tile
  wren_tile u_tile (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .tile_id_i               (tile_id),
      .ilookup_valid_i         (ilookup_valid),
      .ilookup_ready_o         (ilookup_ready),
      .ilookup_req_i           (ilookup_req),
      .ilookup_rsp_valid_o     (ilookup_rsp_valid),
      .ilookup_rsp_ready_i     (ilookup_rsp_ready),
      .ilookup_rsp_o           (ilookup_rsp),
      .dlookup_valid_i         (dlookup_valid),
      .dlookup_ready_o         (dlookup_ready),
      .dlookup_req_i           (dlookup_req),
      .dlookup_rsp_valid_o     (dlookup_rsp_valid),
      .dlookup_rsp_ready_i     (dlookup_rsp_ready),
      .dlookup_rsp_o           (dlookup_rsp),
      .fence_valid_i           (fence_valid),
      .fence_ready_o           (fence_ready),
      .fence_req_i             (fence_req),
      .fence_rsp_valid_o       (fence_rsp_valid),
      .fence_rsp_ready_i       (fence_rsp_ready),
      .fence_rsp_o             (fence_rsp),
      .cmd_valid_i             (cmd_valid),
      .cmd_ready_o             (cmd_ready),
      .cmd_req_i               (cmd_req),
      .cmd_rsp_valid_o         (cmd_rsp_valid),
      .cmd_rsp_ready_i         (cmd_rsp_ready),
      .cmd_rsp_o               (cmd_rsp),
      .cluster_out_valid_o     (cluster_out_valid),
      .cluster_out_ready_i     (cluster_out_ready),
      .cluster_out_o           (cluster_out),
      .cluster_out_tag_o       (cluster_out_tag),
      .cluster_out_ack_i       (cluster_out_ack),
      .cluster_out_ack_tag_i   (cluster_out_ack_tag),
      .cluster_out_ack_failed_i(cluster_out_ack_failed),
      .cluster_in_valid_i      (cluster_in_valid),
      .cluster_in_ready_o      (cluster_in_ready),
      .cluster_in_i            (cluster_in),
      .cluster_in_ack_o        (cluster_in_ack),
      .cluster_in_ack_failed_o (cluster_in_ack_failed),
      .ring_out_o              (ring_out),
      .ring_out_credit_i       (ring_out_credit),
      .ring_in_i               (ring_in),
      .ring_in_credit_o        (ring_in_credit),
      .link_ready_o            (link_ready),
      .up_link_ready_i         (up_link_ready),
      .down_link_ready_i       (down_link_ready),
      .axi_aw_valid_o          (axi_aw_valid),
      .axi_aw_ready_i          (axi_aw_ready),
      .axi_aw_o                (axi_aw),
      .axi_w_valid_o           (axi_w_valid),
      .axi_w_ready_i           (axi_w_ready),
      .axi_w_o                 (axi_w),
      .axi_b_valid_i           (axi_b_valid),
      .axi_b_ready_o           (axi_b_ready),
      .axi_b_i                 (axi_b),
      .axi_ar_valid_o          (axi_ar_valid),
      .axi_ar_ready_i          (axi_ar_ready),
      .axi_ar_o                (axi_ar),
      .axi_r_valid_i           (axi_r_valid),
      .axi_r_ready_o           (axi_r_ready),
      .axi_r_i                 (axi_r),
      .apb_psel_i              (apb_psel),
      .apb_penable_i           (apb_penable),
      .apb_pwrite_i            (apb_pwrite),
      .apb_paddr_i             (apb_paddr),
      .apb_pwdata_i            (apb_pwdata),
      .apb_pstrb_i             (apb_pstrb),
      .apb_pprot_i             (apb_pprot),
      .apb_pready_o            (apb_pready),
      .apb_prdata_o            (apb_prdata),
      .apb_pslverr_o           (apb_pslverr),
      .irq_o                   (irq)
  );

  // Gather the control outputs
  wire [28:0] control = {
    ilookup_ready,
    ilookup_rsp_valid,
    dlookup_ready,
    dlookup_rsp_valid,
    fence_ready,
    fence_rsp_valid,
    cmd_ready,
    cmd_rsp_valid,
    cluster_out_valid,
    cluster_in_ready,
    cluster_in_ack,
    cluster_in_ack_failed,
    ring_out[FlitReqValid],
    ring_out[FlitRspValid],
    ring_out[FlitInvValid],
    ring_in_credit,
    link_ready,
    axi_aw_valid,
    axi_w_valid,
    axi_b_ready,
    axi_ar_valid,
    axi_r_ready,
    apb_pready,
    apb_pslverr,
    irq
  };

  // Name the control outputs in the order above
  task print_control;
    begin
      $display(
          "gate:   ilookup_ready %b ilookup_rsp_valid %b dlookup_ready %b dlookup_rsp_valid %b",
          ilookup_ready, ilookup_rsp_valid, dlookup_ready, dlookup_rsp_valid);
      $display("gate:   fence_ready %b fence_rsp_valid %b cmd_ready %b cmd_rsp_valid %b",
               fence_ready, fence_rsp_valid, cmd_ready, cmd_rsp_valid);
      $display(
          "gate:   cluster_out_valid %b cluster_in_ready %b cluster_in_ack %b cluster_in_ack_failed %b",
          cluster_out_valid, cluster_in_ready, cluster_in_ack, cluster_in_ack_failed);
      $display("gate:   ring flit valids %b%b%b ring_in_credit %b link_ready %b",
               ring_out[FlitReqValid], ring_out[FlitRspValid], ring_out[FlitInvValid],
               ring_in_credit, link_ready);
      $display("gate:   axi aw %b w %b b_ready %b ar %b r_ready %b apb pready %b pslverr %b irq %b",
               axi_aw_valid, axi_w_valid, axi_b_ready, axi_ar_valid, axi_r_ready, apb_pready,
               apb_pslverr, irq);
    end
  endtask

  // Count a failure
  task fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      $display("gate: FAIL at cycle %0d: %0s", cycles, what);
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2.0) clk = ~clk;
  end

  // Check the control outputs before every rising edge
  always @(negedge clk) begin
    cycles = cycles + 1;
    if (checking) begin
      checks = checks + 1;
      if (^control === 1'bx) begin
        fail("control output unknown");
        print_control();
      end
    end
  end

  // Read or write one register over APB
  task apb_access(input write, input [11:0] addr, input [31:0] wdata, output [31:0] rdata,
                  output slverr);
    integer wait_cycles;
    begin
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = write;
      apb_paddr = addr;
      apb_pwdata = wdata;
      @(negedge clk);
      apb_penable = 1'b1;
      wait_cycles = 0;
      @(posedge clk);
      while (apb_pready !== 1'b1 && wait_cycles < ApbTimeout) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      rdata  = apb_prdata;
      slverr = apb_pslverr;
      if (wait_cycles == ApbTimeout) fail("APB access not answered");
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
    end
  endtask

  // Read a register and compare it
  task expect_reg(input [11:0] addr, input [31:0] value, input error, input [8*24-1:0] name);
    reg [31:0] data;
    reg slverr;
    begin
      apb_access(1'b0, addr, 32'h0, data, slverr);
      if (slverr !== error || (!error && data !== value)) begin
        fail("register read mismatch");
        $display("gate:   %0s at %h read %h error %b, expected %h error %b", name, addr, data,
                 slverr, value, error);
      end else begin
        $display("gate: %0s reads %h, error %b", name, data, slverr);
      end
    end
  endtask

  // Drive every input idle
  task idle_inputs;
    begin
      tile_id = 3'd0;
      ilookup_valid = 1'b0;
      ilookup_req = {LookupReqWidth{1'b0}};
      ilookup_rsp_ready = 1'b1;
      dlookup_valid = 2'b00;
      dlookup_req = {2 * LookupReqWidth{1'b0}};
      dlookup_rsp_ready = 2'b11;
      fence_valid = 1'b0;
      fence_req = {FenceReqWidth{1'b0}};
      fence_rsp_ready = 1'b1;
      cmd_valid = 1'b0;
      cmd_req = {FenceReqWidth{1'b0}};
      cmd_rsp_ready = 1'b1;
      cluster_out_ready = 1'b1;
      cluster_out_ack = 1'b0;
      cluster_out_ack_tag = {ClusterTagWidth{1'b0}};
      cluster_out_ack_failed = 1'b0;
      cluster_in_valid = 1'b0;
      cluster_in = {FenceReqWidth{1'b0}};
      ring_out_credit = {CreditsWidth{1'b0}};
      ring_in = {FlitsWidth{1'b0}};
      up_link_ready = 1'b1;
      down_link_ready = 1'b1;
      axi_aw_ready = 1'b1;
      axi_w_ready = 1'b1;
      axi_b_valid = 1'b0;
      axi_b = {AxiBWidth{1'b0}};
      axi_ar_ready = 1'b1;
      axi_r_valid = 1'b0;
      axi_r = {AxiRWidth{1'b0}};
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = 12'h0;
      apb_pwdata = 32'h0;
      apb_pstrb = 4'hf;
      apb_pprot = 3'h0;
    end
  endtask

  reg [31:0] data;
  reg slverr;

  initial begin
    errors   = 0;
    cycles   = 0;
    checks   = 0;
    checking = 1'b0;
    idle_inputs();

    // Hold reset from unknown state
    $display("gate: holding rst_ni low for %0d cycles from unknown state", ResetCycles);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    checking = 1'b1;
    if (control !== 29'h0) begin
      fail("control outputs not low in reset");
      print_control();
    end else begin
      $display("gate: every control output is known and low in reset");
    end

    // Leave reset and check every cycle from here on
    rst_n = 1'b1;
    $display("gate: rst_ni released, checking %0d control outputs every cycle", $bits(control));
    repeat (8) @(negedge clk);
    $display("gate: link_ready_o %b after 8 cycles", link_ready);
    if (link_ready !== 1'b1) fail("link_ready_o not raised after reset");

    // Identification and reset values
    $display("gate: registers test");
    expect_reg(12'h000, IdValue, 1'b0, "ID");
    expect_reg(12'h004, Config0Value, 1'b0, "CONFIG0");
    expect_reg(12'h008, Config1Value, 1'b0, "CONFIG1");
    expect_reg(12'h00c, Config2Value, 1'b0, "CONFIG2");
    expect_reg(12'h040, MissCtrlValue, 1'b0, "MISS_CTRL");
    expect_reg(12'h044, SdnCtrlValue, 1'b0, "SDN_CTRL");
    expect_reg(12'h048, WalkCtrlValue, 1'b0, "WALK_CTRL");
    expect_reg(12'h04c, EnableValue, 1'b0, "ENABLE");
    expect_reg(12'h080, 32'h0, 1'b0, "RAS_STATUS");
    expect_reg(12'h010, 32'h0, 1'b1, "unmapped offset");
    expect_reg(12'h002, 32'h0, 1'b1, "unaligned offset");

    // Control write and read back, read-only write ignored
    apb_access(1'b1, 12'h040, 32'h0002_0800, data, slverr);
    expect_reg(12'h040, 32'h0002_0800, 1'b0, "MISS_CTRL after write");
    apb_access(1'b1, 12'h000, 32'h0, data, slverr);
    expect_reg(12'h000, IdValue, 1'b0, "ID after write");
    apb_access(1'b1, 12'h040, MissCtrlValue, data, slverr);
    expect_reg(12'h040, MissCtrlValue, 1'b0, "MISS_CTRL restored");

    // Run on past the memory port's drain interval
    $display("gate: running %0d more cycles", RunCycles);
    repeat (RunCycles) @(negedge clk);

    $display("gate: %0d cycles, control outputs checked in %0d of them, %0d errors", cycles,
             checks, errors);
    if (errors == 0) $display("gate: PASS");
    else $display("gate: FAIL");
    $finish;
  end

endmodule
