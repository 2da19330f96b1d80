// APB4 master model of one tile

module wren_tb_apb
  import wren_tb_pkg::*;
#(
  parameter int unsigned Tile = 0,
  parameter int unsigned WaitLimit = 64
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         psel_o,
  output logic         penable_o,
  output logic         pwrite_o,
  output logic [11:0]  paddr_o,
  output logic [31:0]  pwdata_o,
  output logic [3:0]   pstrb_o,
  output logic [2:0]   pprot_o,
  input  logic         pready_i,
  input  logic [31:0]  prdata_i,
  input  logic         pslverr_i
);

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // One transfer, setup then access phase
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    pstrb_o <= write ? 4'hf : 4'h0;
    pprot_o <= 3'b000;
    @(posedge clk_i);
    penable_o <= 1'b1;
    @(posedge clk_i);
    while (!pready_i) begin
      waited++;
      if (waited == WaitLimit) fail($sformatf("tile %0d APB access to %h not answered in %0d cycles", Tile, addr, WaitLimit));
      @(posedge clk_i);
    end
    rdata = prdata_i;
    slverr = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    progress();
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  // Return MISS_CTRL to its reset value with the tile
  always @(posedge clk_i) begin
    if (!rst_ni) miss_ctrl[Tile] = miss_ctrl_reset;
  end

  // Serve queued operations
  initial begin
    forever begin
      @(posedge clk_i);
      if (apb_q[Tile].size() > 0) begin
        automatic apb_op_t op = apb_q[Tile].pop_front();
        apb_result_t result;
        if (op.write) apb_write(op.addr, op.wdata, result.slverr);
        else apb_read(op.addr, result.rdata, result.slverr);

        // Follow the miss retry limit, and note an armed fault
        if (op.write && !result.slverr && op.addr == 12'h040) miss_ctrl[Tile] = op.wdata & 32'h000f_ffff;
        if (op.write && op.addr == 12'h088 && op.wdata[7:0] != 0) begin
          progress_check_off($sformatf("fault injection armed on tile %0d", Tile));
        end
        apb_results[Tile].push_back(result);
      end
    end
  end

endmodule
