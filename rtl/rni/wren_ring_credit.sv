// Ring link credits

module wren_ring_credit
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    localparam int unsigned Depth = Cfg.ring_depth,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    input logic link_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic link_ready_i,

    // Downstream link, credits held for its buffer
    input  logic                  credit_i,
    input  logic                  down_ready_i,
    input  logic                  take_i,
    output logic [CountWidth-1:0] count_o,

    // Upstream link, slots returned from our buffer
    input  logic                  up_ready_i,
    input  logic                  free_i,
    input  logic [CountWidth-1:0] free_slots_i,
    output logic                  credit_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic                  linked;
  logic                  credit_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] owed;
  logic                  return_credit;
  logic [CountWidth-1:0] pending_q;
  logic                  credit_out_q;

  // Register the incoming credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= credit_i;
    end
  end

  // Count downstream slots, zero while either end of the link is down
  // A credit sent just before this stop's reset can arrive after the reset ends, while the
  // receiver already owes that slot again, so credits count only once this link-ready is up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (!down_ready_i || !link_ready_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(credit_q) - CountWidth'(take_i);
    end
  end

  assign count_o = count_q;

  // Return one credit a cycle
  assign owed = pending_q + CountWidth'(free_i);
  assign return_credit = owed != '0;

  // Return credits only while both ends of the upstream link are up
  assign linked = up_ready_i && link_ready_i;

  // While the sender is down, owe it exactly the free slots, because its count restarts at zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= FullCount;
    end else if (!linked) begin
      pending_q <= free_slots_i;
    end else begin
      pending_q <= owed - CountWidth'(return_credit);
    end
  end

  // Drive the credit from the link reset domain, so it changes only at an edge
  always_ff @(posedge clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      credit_out_q <= 1'b0;
    end else begin
      credit_out_q <= linked && return_credit;
    end
  end

  assign credit_o = credit_out_q;

  // Assertions
  TakeNeedsCredit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take_i || (down_ready_i && link_ready_i && count_q != '0));

  CountBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(count_q) + 32'(credit_q)) <= 32'(Depth));

  PendingBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= FullCount);

  OwedWithinFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !linked || owed <= free_slots_i);

  NoReturnWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(!linked) || !credit_out_q);

endmodule
