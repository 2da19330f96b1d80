// Ring proof properties in simulation

module wren_formal_rni_tb
  import wren_pkg::*;
#(
    parameter int unsigned Cycles = 20000,
    parameter int unsigned DeliveryBound = 16
);

  localparam int unsigned Depth = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned delivered = 0;

  logic [1:0][1:0] miss_new;
  logic [1:0][1:0] miss_home;
  logic [1:0] rsp_new;
  logic [1:0] rsp_port;
  logic [1:0] rsp_remote;
  logic [1:0] inv_new;
  logic [1:0] inv_bcast;
  logic [2:0] track;
  logic [1:0][1:0][1:0] token_used;
  logic [1:0][1:0][1:0] token_wanted;
  logic [1:0][1:0][1:0] token_taken;
  logic [2:0] tracked_delivered;

  wren_formal_rni_bench #(
      .DeliveryBound(DeliveryBound)
  ) u_bench (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .miss_new_i           (miss_new),
      .miss_home_i          (miss_home),
      .rsp_new_i            (rsp_new),
      .rsp_port_i           (rsp_port),
      .rsp_remote_i         (rsp_remote),
      .inv_new_i            (inv_new),
      .inv_bcast_i          (inv_bcast),
      .track_i              (track),
      .token_used_i         (token_used),
      .token_wanted_i       (token_wanted),
      .token_taken_i        (token_taken),
      .once_at_destination_o(),
      .delivered_o          (),
      .credit_not_negative_o(),
      .credit_within_depth_o(),
      .buffer_not_over_o    (),
      .last_token_once_o    (),
      .tracked_delivered_o  (tracked_delivered),
      .last_token_turned_o  ()
  );

  always #5 clk = !clk;

  // Draw every choice afresh each cycle, with a heavy load so that credits run out
  always @(negedge clk) begin
    for (int tile = 0; tile < 2; tile++) begin
      miss_new[tile] = 2'($urandom);
      miss_home[tile] = 2'($urandom);
      rsp_new[tile] = $urandom_range(1);
      rsp_port[tile] = $urandom_range(1);
      rsp_remote[tile] = $urandom_range(1);
      inv_new[tile] = $urandom_range(1);
      inv_bcast[tile] = $urandom_range(1);
    end
    token_used = 8'($urandom);
    token_wanted = 8'($urandom);
    token_taken = 8'($urandom);
    track = 3'($urandom);
  end

  // Reset every 500 cycles, so that each run tracks a new flit of each class
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= (cycle % 500) != 0;
    delivered <= delivered + $countones(tracked_delivered);
    if ((cycle % 5000) == 0) begin
      $display("wren_formal_rni_tb: cycle %0d, %0d tracked flits delivered", cycle, delivered);
    end
    if (cycle == Cycles) begin
      $display("wren_formal_rni_tb: %0d tracked flits delivered", delivered);
      $display("wren_formal_rni_tb: every property held for %0d cycles", Cycles);
      $finish;
    end
  end

  // Concurrent twins of the harness properties
  for (genvar class_index = 0; class_index < 3; class_index++) begin : gen_class
    OnceAtDestination :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.eject_at[class_index] != '0 |->
      u_bench.injected_q[class_index] && (u_bench.ejected_q[class_index] == '0) &&
      (u_bench.eject_at[class_index] == (2'b01 << u_bench.dst_q[class_index])));

    Delivered :
    assert property (@(posedge clk) disable iff (!rst_n)
      u_bench.inject[class_index] |->
      ##[1:DeliveryBound] (u_bench.eject_at[class_index] != '0));
  end

  for (genvar tile = 0; tile < 2; tile++) begin : gen_tile
    LastTokenToOneL1 :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.iissue_ok[tile] & u_bench.dissue_ok[tile]) == '0);

    CreditNeverNegative :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.gen_tile[tile].u_rni.u_req_stop.send |->
       u_bench.gen_tile[tile].u_rni.u_req_stop.credits != '0) and
      (u_bench.gen_tile[tile].u_rni.u_rsp_stop.send |->
       u_bench.gen_tile[tile].u_rni.u_rsp_stop.credits != '0) and
      (u_bench.gen_tile[tile].u_rni.u_inv_stop.send |->
       u_bench.gen_tile[tile].u_rni.u_inv_stop.credits != '0));

    CreditWithinDepth :
    assert property (@(posedge clk) disable iff (!rst_n)
      (32'(u_bench.gen_tile[tile].u_rni.u_req_stop.u_credit.count_q) +
       32'(u_bench.gen_tile[tile].u_rni.u_req_stop.u_credit.credit_q) <= Depth) &&
      (32'(u_bench.gen_tile[tile].u_rni.u_rsp_stop.u_credit.count_q) +
       32'(u_bench.gen_tile[tile].u_rni.u_rsp_stop.u_credit.credit_q) <= Depth) &&
      (32'(u_bench.gen_tile[tile].u_rni.u_inv_stop.u_credit.count_q) +
       32'(u_bench.gen_tile[tile].u_rni.u_inv_stop.u_credit.credit_q) <= Depth));

    BufferNeverOverflows :
    assert property (@(posedge clk) disable iff (!rst_n)
      (u_bench.gen_tile[tile].u_rni.u_req_stop.push |->
       u_bench.gen_tile[tile].u_rni.u_req_stop.push_ready) and
      (u_bench.gen_tile[tile].u_rni.u_rsp_stop.push |->
       u_bench.gen_tile[tile].u_rni.u_rsp_stop.push_ready) and
      (u_bench.gen_tile[tile].u_rni.u_inv_stop.push |->
       u_bench.gen_tile[tile].u_rni.u_inv_stop.push_ready));
  end

endmodule
