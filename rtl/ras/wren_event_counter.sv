// Split event counter

module wren_event_counter #(
    parameter int unsigned Width = 64,
    parameter int unsigned IncrementWidth = 3
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by assertions
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      clear_i,
    input  logic [IncrementWidth-1:0] increment_i,
    output logic [         Width-1:0] count_o
);

  localparam int unsigned HalfWidth = Width / 2;

  logic [HalfWidth-1:0] low_q;
  logic [HalfWidth-1:0] high_q;
  logic [HalfWidth-1:0] low_base;
  logic [HalfWidth-1:0] high_base;
  logic [HalfWidth-1:0] high_next;
  logic [IncrementWidth:0] tail_sum;
  logic carry;

  // Clear ahead of the increment so an event in the clearing cycle is kept
  assign low_base = clear_i ? '0 : low_q;
  assign high_base = clear_i ? '0 : high_q;

  // Look ahead the carry out of the low half
  // The carry is taken from the low bits that the increment reaches, gated by
  // the upper low bits being all ones, so the two half adds run side by side.
  assign tail_sum = {1'b0, low_base[IncrementWidth-1:0]} + {1'b0, increment_i};
  assign carry = (&low_base[HalfWidth-1:IncrementWidth]) && tail_sum[IncrementWidth];

  // Increment the high half beside the low half
  assign high_next = carry ? high_base + 1'b1 : high_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
    end else begin
      low_q  <= low_base + HalfWidth'(increment_i);
      high_q <= high_next;
    end
  end

  assign count_o = {high_q, low_q};

  // Assertions
  initial begin
    assert (Width % 2 == 0 && IncrementWidth < HalfWidth)
    else $error("wren_event_counter: Width must be even and wider than twice IncrementWidth");
  end

  CountsEveryIncrement :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni
  ) || (count_o == ($past(
      clear_i
  ) ? '0 : $past(
      count_o
  )) + Width'($past(
      increment_i
  ))));

endmodule
