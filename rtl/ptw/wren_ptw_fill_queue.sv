// Fill queue with no-fill marking

module wren_ptw_fill_queue
  import wren_pkg::*;
#(
    parameter type data_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  data_t             push_data_i,
    input  logic              push_marked_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output data_t             pop_data_o,
    output data_t             slot_data_o  [Depth],
    input  logic  [Depth-1:0] mark_i
);

  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);

  data_t storage_q[Depth];
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] marked_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic push;
  logic pop;
  logic drop;

  // Drop a marked head without offering it
  assign push_ready_o = !valid_q[write_pointer_q];
  assign pop_valid_o = valid_q[read_pointer_q] && !marked_q[read_pointer_q];
  assign pop_data_o = storage_q[read_pointer_q];
  assign slot_data_o = storage_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign drop = valid_q[read_pointer_q] && marked_q[read_pointer_q];

  // Track slots and marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      marked_q <= '0;
      write_pointer_q <= '0;
      read_pointer_q <= '0;
    end else begin
      marked_q <= marked_q | (mark_i & valid_q);
      if (pop || drop) begin
        valid_q[read_pointer_q] <= 1'b0;
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      if (push) begin
        valid_q[write_pointer_q] <= 1'b1;
        marked_q[write_pointer_q] <= push_marked_i;
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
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
  PushOnlyWhenReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_valid_i || push_ready_o);

  PopHeldUnlessMarked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      pop_valid_o && !pop_ready_i
  ) || (pop_valid_o && (pop_data_o == $past(
      pop_data_o
  ))) || drop);

  EmptyHeadNotOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[read_pointer_q] || (!pop_valid_o && (valid_q == '0)));

endmodule
