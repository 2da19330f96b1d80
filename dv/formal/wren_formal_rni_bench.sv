// Ring interfaces of two tiles

module wren_formal_rni_bench
  import wren_pkg::*;
#(
    parameter wren_cfg_t FormalCfg = WrenCfgFormal,
    parameter int unsigned RingDepth = 3,
    parameter int unsigned DeliveryBound = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Choices of the environment, any value is legal
    input  logic [1:0][      1:0] miss_new_i,
    input  logic [1:0][      1:0] miss_home_i,
    input  logic [1:0]            rsp_new_i,
    input  logic [1:0]            rsp_port_i,
    input  logic [1:0]            rsp_remote_i,
    input  logic [1:0]            inv_new_i,
    input  logic [1:0]            inv_bcast_i,
    input  logic [2:0]            track_i,
    input  logic [1:0][1:0][1:0]  token_used_i,
    input  logic [1:0][1:0][1:0]  token_wanted_i,
    input  logic [1:0][1:0][1:0]  token_taken_i,
    // Properties per class (request, response, invalidation), each high when it holds
    output logic [2:0]            once_at_destination_o,
    output logic [2:0]            delivered_o,
    output logic [1:0][2:0]       credit_not_negative_o,
    output logic [1:0][2:0]       credit_within_depth_o,
    output logic [1:0][2:0]       buffer_not_over_o,
    output logic [1:0]            last_token_once_o,
    // Events for cover statements
    output logic [2:0]            tracked_delivered_o,
    output logic                  last_token_turned_o
);

  // Formal build with a shallower ring buffer, which keeps the proof small
  function automatic wren_cfg_t with_ring_depth(wren_cfg_t cfg, int unsigned depth);
    wren_cfg_t result;
    result = cfg;
    result.ring_depth = depth;
    return result;
  endfunction

  localparam wren_cfg_t Cfg = with_ring_depth(FormalCfg, RingDepth);
  localparam int unsigned NumTiles = 2;
  localparam int unsigned NumClasses = 3;
  localparam int unsigned ClassReq = 0;
  localparam int unsigned ClassRsp = 1;
  localparam int unsigned ClassInv = 2;
  localparam int unsigned Depth = Cfg.ring_depth;
  localparam int unsigned AgeWidth = $clog2(DeliveryBound + 2);

  wren_ring_flits_t [NumTiles-1:0] ring_out;
  wren_ring_credits_t [NumTiles-1:0] ring_in_credit;
  logic [NumTiles-1:0] link_ready;

  logic [NumTiles-1:0][1:0] miss_valid_q;
  wren_l2_req_t [NumTiles-1:0][1:0] miss_q;
  logic [NumTiles-1:0][1:0] miss_ready;
  logic [NumTiles-1:0] rsp_valid_q;
  wren_l2_rsp_t [NumTiles-1:0] rsp_q;
  logic [NumTiles-1:0] rsp_ready;
  logic [NumTiles-1:0] inv_valid_q;
  wren_inv_msg_t [NumTiles-1:0] inv_q;
  logic [NumTiles-1:0] inv_ready;

  logic [NumTiles-1:0] ring_req_valid;
  wren_l2_req_t [NumTiles-1:0] ring_req;

  // Tokens of both L1s per home, one token a home in the formal build, so the L1D reports none
  // while the L1I holds it
  logic [NumTiles-1:0][NumTiles-1:0][TokenCountWidth-1:0] itokens_used;
  logic [NumTiles-1:0][NumTiles-1:0][TokenCountWidth-1:0] dtokens_used;
  logic [NumTiles-1:0][NumTiles-1:0] itoken_wanted;
  logic [NumTiles-1:0][NumTiles-1:0] dtoken_wanted;
  logic [NumTiles-1:0][NumTiles-1:0] itoken_taken;
  logic [NumTiles-1:0][NumTiles-1:0] dtoken_taken;
  logic [NumTiles-1:0][NumTiles-1:0] iissue_ok;
  logic [NumTiles-1:0][NumTiles-1:0] dissue_ok;
  logic [NumTiles-1:0] ifill_valid;
  logic [NumTiles-1:0] dfill_valid;
  wren_l2_rsp_t [NumTiles-1:0] ifill;
  wren_l2_rsp_t [NumTiles-1:0] dfill;
  logic [NumTiles-1:0] inv_rx_valid;
  wren_inv_msg_t [NumTiles-1:0] inv_rx;

  // Marking of the one tracked flit of each class, in a fixed order of sources
  logic [NumClasses-1:0] issued_q;
  logic [NumTiles-1:0][1:0] miss_load;
  logic [NumTiles-1:0][1:0] miss_mark;
  logic [NumTiles-1:0] rsp_load;
  logic [NumTiles-1:0] rsp_mark;
  logic [NumTiles-1:0] inv_load;
  logic [NumTiles-1:0] inv_mark;

  always_comb begin
    logic req_free;
    logic rsp_free;
    logic inv_free;
    req_free = track_i[ClassReq] && !issued_q[ClassReq];
    rsp_free = track_i[ClassRsp] && !issued_q[ClassRsp];
    inv_free = track_i[ClassInv] && !issued_q[ClassInv];
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int port = 0; port < 2; port++) begin
        miss_load[tile][port] = !miss_valid_q[tile][port] && miss_new_i[tile][port];
        // Only a miss for the other tile's slice crosses the ring
        miss_mark[tile][port] = miss_load[tile][port] && req_free &&
            (miss_home_i[tile][port] != 1'(tile));
        req_free &= !miss_mark[tile][port];
      end
      rsp_load[tile] = !rsp_valid_q[tile] && rsp_new_i[tile];
      rsp_mark[tile] = rsp_load[tile] && rsp_free && rsp_remote_i[tile];
      rsp_free &= !rsp_mark[tile];
      inv_load[tile] = !inv_valid_q[tile] && inv_new_i[tile];
      inv_mark[tile] = inv_load[tile] && inv_free;
      inv_free &= !inv_mark[tile];
    end
  end

  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_tile
    localparam int unsigned Other = 1 - tile;

    // Hold each offered flit until it is taken
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        miss_valid_q[tile] <= '0;
        miss_q[tile] <= '0;
        rsp_valid_q[tile] <= 1'b0;
        rsp_q[tile] <= '0;
        inv_valid_q[tile] <= 1'b0;
        inv_q[tile] <= '0;
      end else begin
        for (int port = 0; port < 2; port++) begin
          if (miss_valid_q[tile][port] && miss_ready[tile][port]) begin
            miss_valid_q[tile][port] <= 1'b0;
          end else if (miss_load[tile][port]) begin
            miss_valid_q[tile][port] <= 1'b1;
            miss_q[tile][port] <= '0;
            miss_q[tile][port].requester.tile <= TileWidth'(tile);
            miss_q[tile][port].requester.port <= wren_port_e'(port);
            miss_q[tile][port].vpn <= VpnWidth'(miss_home_i[tile][port]);
            miss_q[tile][port].epoch <= EpochWidth'(miss_mark[tile][port]);
          end
        end
        if (rsp_valid_q[tile] && rsp_ready[tile]) begin
          rsp_valid_q[tile] <= 1'b0;
        end else if (rsp_load[tile]) begin
          rsp_valid_q[tile] <= 1'b1;
          rsp_q[tile] <= '0;
          rsp_q[tile].requester.tile <= TileWidth'(rsp_remote_i[tile] ? Other : tile);
          rsp_q[tile].requester.port <= wren_port_e'(rsp_port_i[tile]);
          rsp_q[tile].epoch <= EpochWidth'(rsp_mark[tile]);
        end
        if (inv_valid_q[tile] && inv_ready[tile]) begin
          inv_valid_q[tile] <= 1'b0;
        end else if (inv_load[tile]) begin
          inv_valid_q[tile] <= 1'b1;
          inv_q[tile] <= '0;
          inv_q[tile].src <= TileWidth'(tile);
          inv_q[tile].dst <= TileWidth'(Other);
          inv_q[tile].bcast <= inv_bcast_i[tile];
          inv_q[tile].epoch <= EpochWidth'(inv_mark[tile]);
        end
      end
    end

    // Report the L1s' tokens as the environment chooses, within the one-token cap
    for (genvar home = 0; home < NumTiles; home++) begin : gen_home
      assign itokens_used[tile][home] = TokenCountWidth'(token_used_i[tile][home][PortI]);
      assign dtokens_used[tile][home] = TokenCountWidth'(token_used_i[tile][home][PortD] &&
                                                         !token_used_i[tile][home][PortI]);
      assign itoken_wanted[tile][home] = token_wanted_i[tile][home][PortI];
      assign dtoken_wanted[tile][home] = token_wanted_i[tile][home][PortD];
      assign itoken_taken[tile][home] = token_taken_i[tile][home][PortI];
      assign dtoken_taken[tile][home] = token_taken_i[tile][home][PortD];
    end

    wren_rni #(
        .Cfg(Cfg)
    ) u_rni (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .link_rst_ni      (rst_ni),
        .tile_id_i        (TileWidth'(tile)),
        .imiss_valid_i    (miss_valid_q[tile][PortI]),
        .imiss_ready_o    (miss_ready[tile][PortI]),
        .imiss_i          (miss_q[tile][PortI]),
        .dmiss_valid_i    (miss_valid_q[tile][PortD]),
        .dmiss_ready_o    (miss_ready[tile][PortD]),
        .dmiss_i          (miss_q[tile][PortD]),
        .itokens_used_i   (itokens_used[tile]),
        .itoken_wanted_i  (itoken_wanted[tile]),
        .itoken_taken_i   (itoken_taken[tile]),
        .iissue_ok_o      (iissue_ok[tile]),
        .dtokens_used_i   (dtokens_used[tile]),
        .dtoken_wanted_i  (dtoken_wanted[tile]),
        .dtoken_taken_i   (dtoken_taken[tile]),
        .dissue_ok_o      (dissue_ok[tile]),
        .ifill_valid_o    (ifill_valid[tile]),
        .ifill_o          (ifill[tile]),
        .dfill_valid_o    (dfill_valid[tile]),
        .dfill_o          (dfill[tile]),
        .local_req_valid_o(),
        .local_req_ready_i(1'b1),
        .local_req_o      (),
        .ring_req_valid_o (ring_req_valid[tile]),
        .ring_req_o       (ring_req[tile]),
        .slice_rsp_valid_i(rsp_valid_q[tile]),
        .slice_rsp_ready_o(rsp_ready[tile]),
        .slice_rsp_i      (rsp_q[tile]),
        .inv_tx_valid_i   (inv_valid_q[tile]),
        .inv_tx_ready_o   (inv_ready[tile]),
        .inv_tx_i         (inv_q[tile]),
        .inv_rx_valid_o   (inv_rx_valid[tile]),
        .inv_rx_o         (inv_rx[tile]),
        .ring_out_o       (ring_out[tile]),
        .ring_out_credit_i(ring_in_credit[Other]),
        .ring_in_i        (ring_out[Other]),
        .ring_in_credit_o (ring_in_credit[tile]),
        .link_ready_o     (link_ready[tile]),
        .up_link_ready_i  (link_ready[Other]),
        .down_link_ready_i(link_ready[Other]),
        .inject_i         (3'b000),
        .inject_done_o    (),
        .err_req_o        (),
        .err_rsp_o        (),
        .err_inv_o        ()
    );
  end

  // Injections and ejections of the tracked flits
  logic [NumClasses-1:0] inject;
  logic [NumClasses-1:0][NumTiles-1:0] eject_at;
  logic [NumClasses-1:0] dst_next;

  always_comb begin
    inject = '0;
    dst_next = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      for (int port = 0; port < 2; port++) begin
        if (miss_valid_q[tile][port] && miss_ready[tile][port] && miss_q[tile][port].epoch[0]) begin
          inject[ClassReq] = 1'b1;
          dst_next[ClassReq] = miss_q[tile][port].vpn[0];
        end
      end
      if (rsp_valid_q[tile] && rsp_ready[tile] && rsp_q[tile].epoch[0]) begin
        inject[ClassRsp] = 1'b1;
        dst_next[ClassRsp] = rsp_q[tile].requester.tile[0];
      end
      if (inv_valid_q[tile] && inv_ready[tile] && inv_q[tile].epoch[0]) begin
        inject[ClassInv] = 1'b1;
        dst_next[ClassInv] = inv_q[tile].dst[0];
      end
      eject_at[ClassReq][tile] = ring_req_valid[tile] && ring_req[tile].epoch[0];
      eject_at[ClassRsp][tile] = (ifill_valid[tile] && ifill[tile].epoch[0]) ||
          (dfill_valid[tile] && dfill[tile].epoch[0]);
      eject_at[ClassInv][tile] = inv_rx_valid[tile] && inv_rx[tile].epoch[0];
    end
  end

  logic [NumClasses-1:0] injected_q;
  logic [NumClasses-1:0] dst_q;
  logic [NumClasses-1:0][1:0] ejected_q;
  logic [NumClasses-1:0][AgeWidth-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      injected_q <= '0;
      dst_q <= '0;
      ejected_q <= '0;
      age_q <= '0;
    end else begin
      issued_q[ClassReq] <= issued_q[ClassReq] || (miss_mark != '0);
      issued_q[ClassRsp] <= issued_q[ClassRsp] || (rsp_mark != '0);
      issued_q[ClassInv] <= issued_q[ClassInv] || (inv_mark != '0);
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        if (inject[class_index]) begin
          injected_q[class_index] <= 1'b1;
          dst_q[class_index] <= dst_next[class_index];
        end
        if ((eject_at[class_index] != '0) && (ejected_q[class_index] != 2'd3)) begin
          ejected_q[class_index] <= ejected_q[class_index] + 1'b1;
        end
        if (injected_q[class_index] && (ejected_q[class_index] == '0) &&
            (32'(age_q[class_index]) <= DeliveryBound)) begin
          age_q[class_index] <= age_q[class_index] + 1'b1;
        end
      end
    end
  end

  // Properties of the tracked flits
  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : gen_class
    // Ejected once, at its destination, after its injection
    assign once_at_destination_o[class_index] = (eject_at[class_index] == '0) ||
        (injected_q[class_index] && (ejected_q[class_index] == '0) &&
         (eject_at[class_index] == (2'b01 << dst_q[class_index])));

    // Delivered within the bound, requests included, since a home ejects every request
    assign delivered_o[class_index] = 32'(age_q[class_index]) <= DeliveryBound;

    assign tracked_delivered_o[class_index] = eject_at[class_index] != '0;
  end

  // Credits and buffers of every stop
  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_credit
    assign credit_not_negative_o[tile][ClassReq] =
        !(gen_tile[tile].u_rni.u_req_stop.send && (gen_tile[tile].u_rni.u_req_stop.credits == '0));
    assign credit_not_negative_o[tile][ClassRsp] =
        !(gen_tile[tile].u_rni.u_rsp_stop.send && (gen_tile[tile].u_rni.u_rsp_stop.credits == '0));
    assign credit_not_negative_o[tile][ClassInv] =
        !(gen_tile[tile].u_rni.u_inv_stop.send && (gen_tile[tile].u_rni.u_inv_stop.credits == '0));
    assign credit_within_depth_o[tile][ClassReq] =
        (32'(gen_tile[tile].u_rni.u_req_stop.u_credit.count_q) +
         32'(gen_tile[tile].u_rni.u_req_stop.u_credit.credit_q)) <= Depth;
    assign credit_within_depth_o[tile][ClassRsp] =
        (32'(gen_tile[tile].u_rni.u_rsp_stop.u_credit.count_q) +
         32'(gen_tile[tile].u_rni.u_rsp_stop.u_credit.credit_q)) <= Depth;
    assign credit_within_depth_o[tile][ClassInv] =
        (32'(gen_tile[tile].u_rni.u_inv_stop.u_credit.count_q) +
         32'(gen_tile[tile].u_rni.u_inv_stop.u_credit.credit_q)) <= Depth;
    assign buffer_not_over_o[tile][ClassReq] =
        !gen_tile[tile].u_rni.u_req_stop.push || gen_tile[tile].u_rni.u_req_stop.push_ready;
    assign buffer_not_over_o[tile][ClassRsp] =
        !gen_tile[tile].u_rni.u_rsp_stop.push || gen_tile[tile].u_rni.u_rsp_stop.push_ready;
    assign buffer_not_over_o[tile][ClassInv] =
        !gen_tile[tile].u_rni.u_inv_stop.push || gen_tile[tile].u_rni.u_inv_stop.push_ready;
  end

  // Offer a home's last token to one L1 only
  for (genvar tile = 0; tile < NumTiles; tile++) begin : gen_token
    assign last_token_once_o[tile] = (iissue_ok[tile] & dissue_ok[tile]) == '0;
  end

  assign last_token_turned_o = itoken_wanted[0][1] && dtoken_wanted[0][1] && dissue_ok[0][1] &&
      (itokens_used[0][1] == '0) && (dtokens_used[0][1] == '0);

endmodule
