// Ring proof of two tiles

module wren_formal_rni
  import wren_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic [1:0][1:0] miss_new_i,
    input logic [1:0][1:0] miss_home_i,
    input logic [1:0]      rsp_new_i,
    input logic [1:0]      rsp_port_i,
    input logic [1:0]      rsp_remote_i,
    input logic [1:0]      inv_new_i,
    input logic [1:0]      inv_bcast_i,
    input logic [2:0]      track_i,
    input logic [1:0][1:0][1:0] token_used_i,
    input logic [1:0][1:0][1:0] token_wanted_i,
    input logic [1:0][1:0][1:0] token_taken_i
);

  logic [2:0] once_at_destination;
  logic [2:0] delivered;
  logic [1:0][2:0] credit_not_negative;
  logic [1:0][2:0] credit_within_depth;
  logic [1:0][2:0] buffer_not_over;
  logic [1:0] last_token_once;
  logic [2:0] tracked_delivered;
  logic last_token_turned;

  wren_formal_rni_bench u_bench (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .miss_new_i            (miss_new_i),
      .miss_home_i           (miss_home_i),
      .rsp_new_i             (rsp_new_i),
      .rsp_port_i            (rsp_port_i),
      .rsp_remote_i          (rsp_remote_i),
      .inv_new_i             (inv_new_i),
      .inv_bcast_i           (inv_bcast_i),
      .track_i               (track_i),
      .token_used_i          (token_used_i),
      .token_wanted_i        (token_wanted_i),
      .token_taken_i         (token_taken_i),
      .once_at_destination_o (once_at_destination),
      .delivered_o           (delivered),
      .credit_not_negative_o (credit_not_negative),
      .credit_within_depth_o (credit_within_depth),
      .buffer_not_over_o     (buffer_not_over),
      .last_token_once_o     (last_token_once),
      .tracked_delivered_o   (tracked_delivered),
      .last_token_turned_o   (last_token_turned)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      RequestOnceAtDestination : assert (once_at_destination[0]);
      ResponseOnceAtDestination : assert (once_at_destination[1]);
      InvalidationOnceAtDestination : assert (once_at_destination[2]);
      RequestDelivered : assert (delivered[0]);
      ResponseDelivered : assert (delivered[1]);
      InvalidationDelivered : assert (delivered[2]);
      CreditNeverNegative : assert (credit_not_negative == '1);
      CreditWithinDepth : assert (credit_within_depth == '1);
      BufferNeverOverflows : assert (buffer_not_over == '1);
      LastTokenToOneL1 : assert (last_token_once == '1);
    end
  end

  // Reachability of the interesting cases
  always_comb begin
    if (rst_ni) begin
      RequestArrives : cover (tracked_delivered[0]);
      ResponseArrives : cover (tracked_delivered[1]);
      InvalidationArrives : cover (tracked_delivered[2]);
      LastTokenTurnsToData : cover (last_token_turned);
    end
  end

endmodule
