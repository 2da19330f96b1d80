// Error event merge

module wren_err_merge
  import wren_pkg::*;
#(
    parameter type err_t = wren_err_t,
    parameter int unsigned CountWidth = 16
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Error events
    input  err_t first_i,
    input  err_t second_i,
    output err_t err_o
);

  localparam logic [CountWidth-1:0] CountLimit = '1;

  logic [CountWidth-1:0] held_count_q;
  logic [CountWidth-1:0] held_count_next;
  err_t held_q;
  err_t held_next;
  logic held;
  logic held_full;
  logic hold_second;
  logic report_held;

  // Hold the second source behind the first
  assign held = held_count_q != '0;
  assign held_full = held_count_q == CountLimit;
  assign hold_second = second_i.valid && (first_i.valid || held);
  assign report_held = held && !first_i.valid;

  always_comb begin
    held_count_next = held_count_q;
    if (hold_second && !report_held && !held_full) begin
      held_count_next = held_count_q + 1'b1;
    end else if (!hold_second && report_held) begin
      held_count_next = held_count_q - 1'b1;
    end
  end

  // Keep the first held event and raise its severity to the worst one held after it
  always_comb begin
    held_next = held_q;
    if (hold_second && !held) begin
      held_next = second_i;
    end else if (hold_second && (second_i.severity > held_q.severity)) begin
      held_next.severity = second_i.severity;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
      held_q <= '0;
    end else begin
      held_count_q <= held_count_next;
      held_q <= held_next;
    end
  end

  // Report the first source, then a held event, then the second source
  always_comb begin
    if (first_i.valid) begin
      err_o = first_i;
    end else if (held) begin
      err_o = held_q;
    end else begin
      err_o = second_i;
    end
  end

  // Assertions
  localparam int unsigned TallyWidth = CountWidth + 2;

  logic [TallyWidth-1:0] tally_in;
  logic [TallyWidth-1:0] tally_out;

  assign tally_in = TallyWidth'(held_count_q) + TallyWidth'(first_i.valid) +
      TallyWidth'(second_i.valid);
  assign tally_out = TallyWidth'(held_count_next) + TallyWidth'(err_o.valid);

  FirstPassed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_i.valid |-> err_o == first_i);

  EventReported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o.valid == (first_i.valid || second_i.valid || held));

  NoEventLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(held_full && first_i.valid && second_i.valid) |-> tally_out == tally_in);

  FullHoldStays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_full && first_i.valid && second_i.valid |-> held_count_next == CountLimit);

  HeldDrains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_held |-> err_o.valid && (err_o == held_q));

  FirstHeldKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_second && !held |-> held_next == second_i);

  HeldInfoKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_second && held |-> held_next.info == held_q.info);

  HeldSeverityKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_second |-> held_next.severity >= second_i.severity);

endmodule
