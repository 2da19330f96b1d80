// Flop FIFO

module wren_fifo
  import wren_pkg::*;
#(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                   clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   push_valid_i,
    output logic                   push_ready_o,
    input  data_t                  push_data_i,
    output logic                   pop_valid_o,
    input  logic                   pop_ready_i,
    output data_t                  pop_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  data_t storage_q[Depth];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;
  logic push_waiting;

  assign push_ready_o = count_q != FullCount;
  assign pop_valid_o = count_q != '0;
  assign pop_data_o = storage_q[read_pointer_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign push_waiting = push_valid_i && !push_ready_o;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Write storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= push_data_i;
    end
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (Depth >= 1)
    else $error("wren_fifo: Depth must be at least 1");
  end

  PointersMeetWhenEmptyOrFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((count_q == '0) || (count_q == FullCount)) || (write_pointer_q == read_pointer_q));

  PushHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(push_waiting) || (push_valid_i && (push_data_i == $past(push_data_i))));

  PopValidOnlyWhenFilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_valid_o || (count_q != '0));
  // verilog_format: on

endmodule
