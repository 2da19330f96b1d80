// Cluster-port model of one tile

module wren_tb_cluster
  import wren_pkg::*;
  import wren_tb_pkg::*;
  import wren_tb_ref_pkg::*;
#(
  parameter int unsigned Tile = 0
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic             cluster_out_valid_i,
  output logic             cluster_out_ready_o,
  input  wren_fence_req_t  cluster_out_i,
  input  wren_cluster_tag_t cluster_out_tag_i,
  output logic             cluster_out_ack_o,
  output wren_cluster_tag_t cluster_out_ack_tag_o,
  output logic             cluster_out_ack_failed_o,
  output logic             cluster_in_valid_o,
  input  logic             cluster_in_ready_i,
  output wren_fence_req_t  cluster_in_o,
  input  logic             cluster_in_ack_i,
  input  logic             cluster_in_ack_failed_i
);

  longint unsigned ack_due;
  bit ack_pending;
  wren_cluster_tag_t ack_tag;
  bit in_handed;
  wren_fence_req_t in_sent;
  longint unsigned in_issue;
  bit early_taking;

  initial begin
    cluster_out_ready_o = 1'b0;
    cluster_out_ack_o = 1'b0;
    cluster_out_ack_tag_o = '0;
    cluster_out_ack_failed_o = 1'b0;
    cluster_in_valid_o = 1'b0;
    cluster_in_o = '0;
    ack_pending = 1'b0;
    ack_tag = '0;
    in_handed = 1'b0;
    ack_due = 0;
    in_issue = 0;
    early_taking = 1'b0;
  end

  logic reset_seen = 1'b0;

  always @(posedge clk_i) begin
    cluster_out_ack_o <= 1'b0;
    cluster_out_ack_failed_o <= 1'b0;
    reset_seen <= !rst_ni;

    // A reset drops the inbound invalidate the tile held, and the fabric sends it again. The
    // fabric's end of the port is reset with the tile, so an outbound invalidate handed over before
    // the reset is never acknowledged.
    if (!rst_ni) begin
      if (reset_seen && (cluster_out_valid_i || cluster_in_ready_i || cluster_in_ack_i || cluster_in_ack_failed_i)) begin
        fail($sformatf("tile %0d cluster port active while in reset", Tile), "cluster port in reset");
      end
      if (in_handed) begin
        cluster_in_q[Tile].push_front(in_sent);
        in_handed = 1'b0;
        cl_in_busy[Tile] = 1'b0;
      end
      cl_out_busy[Tile] = 1'b0;
      ack_pending = 1'b0;
      early_taking = 1'b0;
    end

    // Outbound invalidate, acknowledged after a delay with its tag
    if (cluster_out_valid_i && cluster_out_ready_o && rst_ni) begin
      if (!cl_ack_scripted[Tile] && (ack_pending || cl_out_busy[Tile])) begin
        fail($sformatf("tile %0d sent a second outbound invalidate before the first was acknowledged", Tile));
      end
      cl_out_busy[Tile] = 1'b1;
      cl_out_accept_cycle[Tile] = cycle;
      cl_out_handshakes[Tile].push_back(cycle);
      cl_out_count[Tile]++;
      ack_pending = !cl_ack_scripted[Tile];
      ack_tag = cluster_out_tag_i;
      cl_out_tags[Tile].push_back(cluster_out_tag_i);
      ack_due = cycle + cl_ack_delay[Tile];
      progress();
    end
    if (ack_pending && cycle >= ack_due) begin
      cluster_out_ack_o <= 1'b1;
      cluster_out_ack_tag_o <= ack_tag;

      // Fail the acknowledgement when the test asks for it
      cl_out_ack_failed[Tile] = cl_ack_fail_count[Tile] > 0;
      if (cl_ack_fail_count[Tile] > 0) begin
        cluster_out_ack_failed_o <= 1'b1;
        cl_ack_fail_count[Tile]--;
        note($sformatf("tile %0d: fabric acknowledges the outbound invalidate as failed", Tile));
      end
      cl_out_ack_cycle[Tile] = cycle + 1;
      cl_out_busy[Tile] = 1'b0;
      ack_pending = 1'b0;
    end

    // Send an acknowledgement with no outbound invalidate outstanding when the test asks for it,
    // repeating the tag of the last one
    if (cl_stray_acks[Tile] > 0 && !ack_pending && !cl_out_busy[Tile] && !cluster_out_valid_i && rst_ni) begin
      cluster_out_ack_o <= 1'b1;
      cluster_out_ack_tag_o <= ack_tag;
      cl_stray_acks[Tile]--;
      note($sformatf("tile %0d: fabric acknowledges with no outbound invalidate outstanding", Tile));
    end

    // Send the scripted acks, each in its own cycle
    if (cl_ack_scripted[Tile] && cl_ack_script[Tile].size() > 0 && cl_ack_script[Tile][0].at <= cycle + 1) begin
      cl_ack_t ack;
      ack = cl_ack_script[Tile].pop_front();
      if (ack.at < cycle + 1) begin
        fail($sformatf("tile %0d: scripted ack due in cycle %0d sent in cycle %0d", Tile, ack.at, cycle + 1),
             "scripted fabric ack");
      end
      cluster_out_ack_o <= 1'b1;
      cluster_out_ack_failed_o <= ack.failed;
      cluster_out_ack_tag_o <= cl_out_tags[Tile][ack.handshake];
      if (ack.handshake == cl_out_handshakes[Tile].size() - 1) begin
        cl_out_ack_cycle[Tile] = cycle + 1;
        cl_out_ack_failed[Tile] = ack.failed;
        cl_out_busy[Tile] = 1'b0;
      end
      note($sformatf("tile %0d: fabric acks the outbound invalidate of handshake %0d in cycle %0d%s", Tile,
                     ack.handshake, cycle + 1, ack.failed ? " as failed" : ""));
    end

    // Ack an offered invalidate one cycle before its handshake
    if (cl_ack_early[Tile] && !early_taking && cluster_out_valid_i && !cluster_out_ready_o && rst_ni) begin
      cluster_out_ack_o <= 1'b1;
      cluster_out_ack_failed_o <= 1'b0;
      cluster_out_ack_tag_o <= cluster_out_tag_i;
      cl_early_ack_cycle[Tile] = cycle + 1;
      early_taking = 1'b1;
      note($sformatf("tile %0d: fabric acks the offered outbound invalidate in cycle %0d, before taking it", Tile,
                     cycle + 1));
    end
    if (early_taking && cycle == cl_early_ack_cycle[Tile]) begin
      cluster_out_ready_o <= 1'b1;
      early_taking = 1'b0;
      cl_ack_early[Tile] = 1'b0;
    end else if (cl_ack_early[Tile]) begin
      cluster_out_ready_o <= 1'b0;
    end else begin
      cluster_out_ready_o <= chance(cl_out_ready_pct[Tile]);
    end

    // Inbound invalidate in flight must hold ready low until its acknowledgement
    if (cluster_in_ready_i && !cluster_in_ack_i && rst_ni && in_handed) begin
      fail($sformatf("tile %0d cluster_in_ready high before the inbound invalidate was acknowledged", Tile));
    end
    if (cluster_in_ack_i && rst_ni) begin
      if (!in_handed) begin
        fail($sformatf("tile %0d inbound acknowledgement with no inbound invalidate outstanding", Tile));
      end else begin

        // Check the inbound status, and count only a completed invalidate in the model
        if (cl_in_expect[Tile] != InStatusAny && int'(cluster_in_ack_failed_i) != cl_in_expect[Tile]) begin
          string seen_status;
          string want_status;
          seen_status = cluster_in_ack_failed_i ? "failed" : "OK";
          want_status = (cl_in_expect[Tile] == InStatusFailed) ? "failed" : "OK";
          fail($sformatf("tile %0d inbound invalidate issued %0d acknowledged with %s status, expected %s", Tile,
                         in_issue, seen_status, want_status), "inbound acknowledgement status");
        end else begin
          pass_check();
        end
        if (cluster_in_ack_failed_i) begin
          cl_in_failed_count[Tile]++;
        end else begin
          model.fence_done(-1, in_sent, in_issue, cycle);
        end
        cl_in_ack_cycle[Tile] = cycle;
        cl_in_busy[Tile] = 1'b0;
        in_handed = 1'b0;
        fences_done++;
        progress();
      end
    end

    // Send the next inbound invalidate
    if (cluster_in_valid_o && cluster_in_ready_i && rst_ni) begin
      cluster_in_valid_o <= 1'b0;
      in_sent = cluster_in_o;
      in_issue = cycle;
      in_handed = 1'b1;
      progress();
    end else if (!cluster_in_valid_o && !cl_in_busy[Tile] && cluster_in_q[Tile].size() > 0) begin
      cluster_in_o <= cluster_in_q[Tile].pop_front();
      cluster_in_valid_o <= 1'b1;
      cl_in_busy[Tile] = 1'b1;
    end
  end

endmodule
