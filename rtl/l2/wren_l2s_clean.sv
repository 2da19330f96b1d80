// L2 slice cleaning engine

module wren_l2s_clean
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type clean_t = wren_l2_clean_t,
    parameter type inv_op_t = wren_inv_op_t,
    localparam int unsigned SetBits = $clog2(Cfg.l2_sets)
) (
    input logic clk_i,
    input logic rst_ni,

    // Cleaning commands
    input  logic   clean_valid_i,
    output logic   clean_ready_o,
    input  clean_t clean_i,
    output logic   clean_done_o,

    // Next step, taken at arbitration
    output logic                      issue_o,
    input  logic                      take_i,
    output wren_clean_e               mode_o,
    output inv_op_t                   op_o,
    output logic        [SetBits-1:0] set_o,
    output logic                      last_o,

    // Step retired in the select stage
    input logic retire_i
);

  localparam int unsigned TileBits = $clog2(Cfg.num_tiles);
  localparam int unsigned CountWidth = 4;
  localparam logic [SetBits-1:0] LastSet = SetBits'(Cfg.l2_sets - 1);

  logic busy_q;
  logic pending_q;
  wren_clean_e mode_q;
  inv_op_t op_q;
  logic [SetBits-1:0] scan_set_q;
  logic [CountWidth-1:0] count_q;

  // Accept a command when idle
  assign clean_ready_o = !busy_q;
  assign issue_o = busy_q && pending_q;
  assign clean_done_o = busy_q && !pending_q && (count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pending_q <= 1'b0;
      mode_q <= CleanProbe;
      op_q <= '0;
      scan_set_q <= '0;
      count_q <= '0;
    end else begin
      if (clean_valid_i && clean_ready_o) begin
        busy_q <= 1'b1;
        pending_q <= 1'b1;
        op_q <= clean_i.op;
        scan_set_q <= '0;
        if ((clean_i.cmd == CleanFlash) || clean_i.op.full) begin
          mode_q <= CleanFlash;
        end else if ((clean_i.cmd == CleanScan) || (clean_i.op.kind == FenceHfenceGvma)) begin
          // Guest entries cannot be found by guest physical address, so scan for them
          mode_q <= CleanScan;
        end else begin
          mode_q <= CleanProbe;
        end
      end else if (clean_done_o) begin
        busy_q <= 1'b0;
      end
      if (take_i) begin
        scan_set_q <= scan_set_q + 1'b1;
        if (last_o) begin
          pending_q <= 1'b0;
        end
      end
      if (take_i && !retire_i) begin
        count_q <= count_q + 1'b1;
      end else if (retire_i && !take_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Address the next step
  assign mode_o = mode_q;
  assign op_o   = op_q;

  always_comb begin
    set_o  = '0;
    last_o = 1'b1;
    unique case (mode_q)
      CleanScan: begin
        set_o  = scan_set_q;
        last_o = scan_set_q == LastSet;
      end
      CleanProbe: begin
        set_o = SetBits'(
            set_hash(op_q.vpn, (op_q.kind == FenceSfenceVma) ? '0 : op_q.vmid, TileBits, SetBits));
      end
      default: begin
      end
    endcase
  end

  // Assertions
  // verilog_format: off
  RetireCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !retire_i || (count_q != '0));

  TakeOnlyWhenIssued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_i || issue_o);
  // verilog_format: on

endmodule
