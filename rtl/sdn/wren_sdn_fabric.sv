// Outbound side of the cluster port

module wren_sdn_fabric
  import wren_pkg::*;
#(
    parameter type fence_req_t   = wren_fence_req_t,
    parameter type cluster_tag_t = wren_cluster_tag_t
) (
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Command taken with the tile epoch, and its response taken
    input  logic                                  take_i,
    input  fence_req_t                            cmd_i,
    input  logic         [        EpochWidth-1:0] epoch_i,
    input  logic                                  done_i,
    input  logic         [FabricTimeoutWidth-1:0] timeout_i,
    // Cluster port, outbound side
    output logic                                  cluster_out_valid_o,
    input  logic                                  cluster_out_ready_i,
    output fence_req_t                            cluster_out_o,
    output cluster_tag_t                          cluster_out_tag_o,
    input  logic                                  cluster_out_ack_i,
    input  cluster_tag_t                          cluster_out_ack_tag_i,
    input  logic                                  cluster_out_ack_failed_i,
    // End of the wait
    output logic                                  answered_o,
    output logic                                  failed_o,
    // Events
    output logic                                  timeout_o,
    output logic         [        EpochWidth-1:0] timeout_epoch_o,
    output logic                                  stray_ack_o,
    output logic                                  stray_ack_failed_o
);

  typedef enum logic [1:0] {
    FabricIdle     = 2'd0,
    FabricOffered  = 2'd1,
    FabricWaiting  = 2'd2,
    FabricAnswered = 2'd3
  } fabric_state_e;

  localparam logic [FabricTimeoutWidth-1:0] AgeLimit = '1;

  fabric_state_e state_q;
  fence_req_t cmd_q;
  cluster_tag_t tag_q;
  logic [FabricTimeoutWidth-1:0] serial_q;
  logic [FabricTimeoutWidth-1:0] age_q;
  logic failed_q;
  logic timeout_q;
  logic stray_ack_q;
  logic stray_ack_failed_q;

  logic handshake;
  logic take_ack;
  logic stray_ack;
  logic expire;

  // Take the ack that names the invalidate, in its handshake cycle or later, and call every
  // other one stray
  assign handshake = (state_q == FabricOffered) && cluster_out_ready_i;
  assign take_ack = cluster_out_ack_i && (cluster_out_ack_tag_i == tag_q) &&
      (handshake || (state_q == FabricWaiting));
  assign stray_ack = cluster_out_ack_i && !take_ack;

  // Time the wait out, a zero timeout keeps it waiting
  assign expire = (state_q == FabricWaiting) && !take_ack && (timeout_i != '0) &&
      (age_q >= timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FabricIdle;
      tag_q <= '0;
      serial_q <= '0;
      age_q <= '0;
      failed_q <= 1'b0;
    end else begin
      unique case (state_q)
        FabricIdle: begin
          if (take_i) begin
            state_q <= FabricOffered;
            serial_q <= serial_q + 1'b1;
            tag_q.epoch <= epoch_i;
            tag_q.serial <= serial_q + 1'b1;
            failed_q <= 1'b0;
          end
        end

        FabricOffered: begin
          if (take_ack) begin
            state_q  <= FabricAnswered;
            failed_q <= cluster_out_ack_failed_i;
          end else if (cluster_out_ready_i) begin
            state_q <= FabricWaiting;
            age_q   <= FabricTimeoutWidth'(1);
          end
        end

        FabricWaiting: begin
          if (take_ack) begin
            state_q  <= FabricAnswered;
            failed_q <= cluster_out_ack_failed_i;
          end else if (expire) begin
            state_q  <= FabricAnswered;
            failed_q <= 1'b1;
          end else if (age_q != AgeLimit) begin
            age_q <= age_q + 1'b1;
          end
        end

        FabricAnswered: begin
          if (done_i) begin
            state_q <= FabricIdle;
          end
        end

        default: ;
      endcase
    end
  end

  // Command operands held for the fabric
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (take_i) begin
      cmd_q <= cmd_i;
    end
  end

  // Register the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= 1'b0;
      stray_ack_q <= 1'b0;
      stray_ack_failed_q <= 1'b0;
    end else begin
      timeout_q <= expire;
      stray_ack_q <= stray_ack;
      stray_ack_failed_q <= stray_ack && cluster_out_ack_failed_i;
    end
  end

  // Outputs
  assign cluster_out_valid_o = state_q == FabricOffered;
  assign cluster_out_o = cmd_q;
  assign cluster_out_tag_o = tag_q;
  assign answered_o = state_q == FabricAnswered;
  assign failed_o = failed_q;
  assign timeout_o = timeout_q;
  assign timeout_epoch_o = tag_q.epoch;
  assign stray_ack_o = stray_ack_q;
  assign stray_ack_failed_o = stray_ack_failed_q;

  // Assertions
  // verilog_format: off
  ClusterOutHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cluster_out_valid_o && !cluster_out_ready_i |=>
    cluster_out_valid_o && $stable(cluster_out_o) && $stable(cluster_out_tag_o));

  TakeOnlyIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> state_q == FabricIdle);

  DoneOnlyAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> answered_o);

  SerialPerCommand :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |=> (cluster_out_tag_o.serial == $past(serial_q) + 1'b1) &&
        (cluster_out_tag_o.epoch == $past(epoch_i)));

  AckOnlyFromHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_ack |-> handshake || (state_q == FabricWaiting));

  AckNamesInvalidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_ack |-> cluster_out_ack_tag_i == cluster_out_tag_o);

  OneAckPerInvalidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_ack |=> answered_o && (failed_o == $past(cluster_out_ack_failed_i)));

  ExpireOnlyWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expire |-> (state_q == FabricWaiting) && (timeout_i != '0) && (age_q >= timeout_i));

  TimeoutFails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expire |=> answered_o && failed_o && timeout_o);

  WaitAged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == FabricWaiting) |-> age_q != '0);

  StrayAckIgnored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stray_ack && !handshake && !expire && !done_i && !take_i |=>
    $stable(state_q) && $stable(failed_q));

  StrayAckReported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stray_ack |=> stray_ack_o && (stray_ack_failed_o == $past(cluster_out_ack_failed_i)));

  StrayAckFailedOnlyWithAck :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stray_ack_failed_o |-> stray_ack_o);
  // verilog_format: on

endmodule
