// FIFO checker against a queue model

module wren_fifo_check
  import wren_pkg::*;
#(
    parameter int unsigned Depth = 3
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,
    input  int unsigned push_percent_i,
    input  int unsigned pop_percent_i,
    output int unsigned errors_o,
    output int unsigned transfers_o
);

  typedef logic [15:0] word_t;

  logic push_valid;
  logic push_ready;
  word_t push_data;
  logic pop_valid;
  logic pop_ready;
  word_t pop_data;
  logic [$clog2(Depth + 1)-1:0] count;
  word_t model[$];

  wren_fifo #(
      .data_t(word_t),
      .Depth (Depth)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i(push_data),
      .pop_valid_o(pop_valid),
      .pop_ready_i(pop_ready),
      .pop_data_o(pop_data),
      .count_o(count)
  );

  // Drive on the falling edge, holding a valid until it transfers
  initial begin
    errors_o = 0;
    transfers_o = 0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        push_valid = 1'b0;
        pop_ready  = 1'b0;
      end else begin
        if (!push_valid && enable_i && ($urandom_range(99) < push_percent_i)) begin
          push_valid = 1'b1;
          push_data  = word_t'($urandom);
        end
        pop_ready = enable_i && ($urandom_range(99) < pop_percent_i);
      end
    end
  end

  // Compare against the queue at each edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (32'(count) != model.size()) begin
        $display("  fifo%0d: count %0d, model %0d", Depth, count, model.size());
        errors_o++;
      end
      if (push_ready != (model.size() < Depth) || pop_valid != (model.size() != 0)) begin
        $display("  fifo%0d: ready %b valid %b with %0d held", Depth, push_ready, pop_valid,
                 model.size());
        errors_o++;
      end
      if (pop_valid && pop_ready) begin
        if (pop_data != model[0]) begin
          $display("  fifo%0d: popped %h, expected %h", Depth, pop_data, model[0]);
          errors_o++;
        end
        void'(model.pop_front());
        transfers_o++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        push_valid <= 1'b0;
      end
    end
  end

endmodule
