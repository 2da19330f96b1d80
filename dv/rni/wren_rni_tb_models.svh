// Ring interface stand-in models and monitors

  localparam int unsigned SourceI = 0;
  localparam int unsigned SourceD = 1;
  localparam int unsigned SourceRsp = 2;
  localparam int unsigned SourceInv = 3;
  localparam int unsigned NumSources = 4;
  localparam int unsigned InjectBit[NumClasses] = '{2, 1, 0};

  // Traffic knobs, written by the tests at the falling edge
  int unsigned gen_percent[NumSources];
  int hops[NumSources];
  int target_tile;
  int unsigned limit[NumSources];
  logic [Tiles-1:0] gen_tiles;
  int unsigned bcast_percent;
  int unsigned local_ready_percent;
  int unsigned answer_delay_max;
  logic slice_answers;
  int unsigned corrupt_percent;
  int unsigned inject_percent;
  logic [Tiles-1:0] prime;

  // Model state
  int unsigned issued[Tiles][NumSources];
  logic [14:0] miss_seq[Tiles][2];
  logic [11:0] synth_seq[Tiles];
  logic [15:0] inv_seq[Tiles];
  wren_l2_rsp_t answer_queue[Tiles][$];
  longint unsigned answer_due[Tiles][$];

  function automatic int unsigned target_of(int unsigned tile, int unsigned source);
    if (target_tile >= 0) begin
      return target_tile;
    end
    if (hops[source] < 0) begin
      return $urandom_range(Tiles - 1);
    end
    return (tile + int'(hops[source])) % Tiles;
  endfunction

  function automatic logic may_issue(int unsigned tile, int unsigned source, logic forced);
    if (limit[source] != 0 && issued[tile][source] >= limit[source]) begin
      return 1'b0;
    end
    return forced || (gen_tiles[tile] && ($urandom_range(99) < gen_percent[source]));
  endfunction

  function automatic wren_l2_req_t new_miss(int unsigned tile, int unsigned source);
    wren_l2_req_t req;
    req = random_req();
    req.requester.tile = TileWidth'(tile);
    req.requester.port = (source == SourceD) ? PortD : PortI;
    req.epoch = {1'b0, miss_seq[tile][source]};
    miss_seq[tile][source] = miss_seq[tile][source] + 1'b1;
    issued[tile][source]++;
    return aim_home(req, target_of(tile, source));
  endfunction

  function automatic wren_inv_msg_t new_inv(int unsigned tile);
    wren_inv_msg_t msg;
    msg = random_inv();
    msg.src = TileWidth'(tile);
    msg.epoch = inv_seq[tile];
    msg.bcast = $urandom_range(99) < bcast_percent;
    msg.dst = TileWidth'(target_of(tile, SourceInv));
    inv_seq[tile] = inv_seq[tile] + 1'b1;
    issued[tile][SourceInv]++;
    return msg;
  endfunction

  function automatic void queue_answer(int unsigned tile, wren_l2_req_t req);
    wren_l2_rsp_t rsp;
    if (!slice_answers) begin
      return;
    end
    rsp = random_rsp();
    rsp.requester = req.requester;
    rsp.issue_epoch = req.epoch;
    answer_queue[tile].push_back(rsp);
    answer_due[tile].push_back(cycle + longint'($urandom_range(answer_delay_max)));
  endfunction

  function automatic void queue_synthetic(int unsigned tile);
    wren_l2_rsp_t rsp;
    rsp = random_rsp();
    rsp.requester.tile = TileWidth'(target_of(tile, SourceRsp));
    rsp.issue_epoch = {1'b1, 3'(tile), synth_seq[tile]};
    synth_seq[tile] = synth_seq[tile] + 1'b1;
    issued[tile][SourceRsp]++;
    answer_queue[tile].push_back(rsp);
    answer_due[tile].push_back(cycle);
  endfunction

  function automatic logic models_idle();
    for (int t = 0; t < Tiles; t++) begin
      if (imiss_valid[t] || dmiss_valid[t] || slice_rsp_valid[t] || inv_tx_valid[t] ||
          answer_queue[t].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Observe every port and link, then drive the next cycle
  always @(posedge clk) begin
    logic [Tiles-1:0] local_taken_i;
    logic [Tiles-1:0] local_taken_d;
    int unsigned local_key_i[Tiles];
    int unsigned local_key_d[Tiles];
    local_taken_i = '0;
    local_taken_d = '0;

    // Record transfers into the tiles
    for (int t = 0; t < Tiles; t++) begin
      if (rst_n[t]) begin
        if (imiss_valid[t] && imiss_ready[t]) begin
          take_miss(t, imiss[t]);
          if (ref_home(imiss[t]) == t) begin
            local_taken_i[t] = 1'b1;
            local_key_i[t]   = req_key(imiss[t]);
          end
        end
        if (dmiss_valid[t] && dmiss_ready[t]) begin
          take_miss(t, dmiss[t]);
          if (ref_home(dmiss[t]) == t) begin
            local_taken_d[t] = 1'b1;
            local_key_d[t]   = req_key(dmiss[t]);
          end
        end
        if (slice_rsp_valid[t] && slice_rsp_ready[t]) begin
          take_response(t, slice_rsp[t]);
        end
        if (inv_tx_valid[t] && inv_tx_ready[t]) begin
          take_inv(t, inv_tx[t]);
        end
      end
    end

    // Check deliveries, events and credit conservation
    for (int t = 0; t < Tiles; t++) begin
      automatic int unsigned down = (t + 1) % Tiles;
      if (rst_n[t]) begin
        if (local_req_valid[t] && local_req_ready[t]) begin
          deliver_req(t, local_req[t], 1'b1);
          queue_answer(t, local_req[t]);
        end
        if (ring_req_valid[t]) begin
          deliver_req(t, ring_req[t], 1'b0);
          queue_answer(t, ring_req[t]);
        end
        if (ifill_valid[t]) begin
          deliver_fill(t, PortI, ifill[t]);
        end
        if (dfill_valid[t]) begin
          deliver_fill(t, PortD, dfill[t]);
        end
        if (inv_rx_valid[t]) begin
          deliver_inv(t, inv_rx[t]);
        end
        for (int c = 0; c < NumClasses; c++) begin
          if (err[t][c].valid) begin
            seen_err[t][c]++;
            if (err[t][c].severity != SevCorrected || err[t][c].info == '0) begin
              report($sformatf("tile %0d class %0d parity event malformed", t, c));
            end
          end
          if (inject_done[t][InjectBit[c]]) begin
            inject_seen[t][c]++;
            if (!inject[t][InjectBit[c]]) begin
              report($sformatf("tile %0d class %0d injection done while not armed", t, c));
            end
            if (!flit_valid(ring_out[t], c) || !flit_bad(ring_out[t], c)) begin
              report($sformatf("tile %0d class %0d injection left no bad flit", t, c));
            end
          end
          if (rst_n[down] && link_ready[t] && link_ready[down]) begin
            automatic
            int unsigned
            held = int'(mon_count[t][c]) + int'(mon_credit_in[t][c]) + int'(flit_valid(
                ring_out[t], c
            )) + int'(mon_credit_out[down][c]) + int'(mon_pending[down][c]) +
                int'(mon_occupancy[down][c]);
            if (held != Depth) begin
              report($sformatf("link %0d->%0d class %0d accounts for %0d slots", t, down, c, held));
            end
          end
        end
      end
    end

    // Follow flits across the links, after the copies ejected this cycle
    for (int t = 0; t < Tiles; t++) begin
      automatic int unsigned up = (t + Tiles - 1) % Tiles;
      for (int c = 0; c < NumClasses; c++) begin
        if (flit_valid(ring_out[up], c)) begin
          if (rst_n[t] && link_ready[up]) begin
            arrive(t, c, flit_key(ring_out[up], c), flit_bad(ring_in[t], c));
          end else begin
            allow_loss(c, flit_key(ring_out[up], c));
          end
        end
      end
    end

    // Local misses reach the slice in the cycle they are taken
    for (int t = 0; t < Tiles; t++) begin
      if (local_taken_i[t] && sb_req.exists(local_key_i[t])) begin
        report($sformatf(
               "local miss %h of tile %0d not sent straight to the slice", local_key_i[t], t));
      end
      if (local_taken_d[t] && sb_req.exists(local_key_d[t])) begin
        report($sformatf(
               "local miss %h of tile %0d not sent straight to the slice", local_key_d[t], t));
      end
    end
    // Local responses reach the L1 from the local fill register in the next cycle, unless the
    // tile is reset in that cycle
    begin
      automatic int unsigned checked[$];
      foreach (sb_rsp_taken[key]) begin
        if (sb_rsp_taken[key] != cycle) begin
          if (sb_rsp.exists(key) && !sb_rsp_lose[key] &&
              rsp_issue_tile[key] == 32'(sb_rsp[key].requester.tile) &&
              rst_n[rsp_issue_tile[key]]) begin
            report($sformatf("local response %h not sent to the L1 in the next cycle", key));
          end
          checked.push_back(key);
        end
      end
      foreach (checked[i]) sb_rsp_taken.delete(checked[i]);
    end

    // Drive the next cycle
    for (int t = 0; t < Tiles; t++) begin
      if (!rst_n[t]) begin
        answer_queue[t].delete();
        answer_due[t].delete();
        inject[t] <= '0;
        local_req_ready[t] <= 1'b1;
        imiss_valid[t] <= 1'b0;
        dmiss_valid[t] <= 1'b0;
        slice_rsp_valid[t] <= 1'b0;
        inv_tx_valid[t] <= 1'b0;
        if (prime[t] && may_issue(t, SourceI, 1'b1)) begin
          imiss_valid[t] <= 1'b1;
          imiss[t] <= new_miss(t, SourceI);
        end
        if (prime[t] && may_issue(t, SourceD, 1'b1)) begin
          dmiss_valid[t] <= 1'b1;
          dmiss[t] <= new_miss(t, SourceD);
        end
        if (prime[t] && may_issue(t, SourceInv, 1'b1)) begin
          inv_tx_valid[t] <= 1'b1;
          inv_tx[t] <= new_inv(t);
        end
      end else begin
        // L1 misses
        if (!imiss_valid[t] || imiss_ready[t]) begin
          imiss_valid[t] <= 1'b0;
          if (may_issue(t, SourceI, 1'b0)) begin
            imiss_valid[t] <= 1'b1;
            imiss[t] <= new_miss(t, SourceI);
          end
        end
        if (!dmiss_valid[t] || dmiss_ready[t]) begin
          dmiss_valid[t] <= 1'b0;
          if (may_issue(t, SourceD, 1'b0)) begin
            dmiss_valid[t] <= 1'b1;
            dmiss[t] <= new_miss(t, SourceD);
          end
        end

        // Slice admission and answers
        local_req_ready[t] <= $urandom_range(99) < local_ready_percent;
        if (may_issue(t, SourceRsp, 1'b0)) begin
          queue_synthetic(t);
        end
        if (!slice_rsp_valid[t] || slice_rsp_ready[t]) begin
          slice_rsp_valid[t] <= 1'b0;
          if (answer_queue[t].size() != 0 && answer_due[t][0] <= cycle) begin
            slice_rsp_valid[t] <= 1'b1;
            slice_rsp[t] <= answer_queue[t].pop_front();
            void'(answer_due[t].pop_front());
          end
        end

        // Shootdown engine messages
        if (!inv_tx_valid[t] || inv_tx_ready[t]) begin
          inv_tx_valid[t] <= 1'b0;
          if (may_issue(t, SourceInv, 1'b0)) begin
            inv_tx_valid[t] <= 1'b1;
            inv_tx[t] <= new_inv(t);
          end
        end

        // Arm and clear parity injection
        for (int c = 0; c < NumClasses; c++) begin
          if (inject_done[t][InjectBit[c]]) begin
            inject[t][InjectBit[c]] <= 1'b0;
          end else if (!inject[t][InjectBit[c]] && $urandom_range(999) < inject_percent) begin
            inject[t][InjectBit[c]] <= 1'b1;
            inject_armed[t][c]++;
          end
        end
      end
    end
  end

  // Corrupt link bits between stops, one bit a flit so that parity must catch it
  always @(negedge clk) begin
    for (int t = 0; t < Tiles; t++) begin
      automatic int unsigned up = (t + Tiles - 1) % Tiles;
      automatic wren_ring_flits_t flip = '0;
      automatic int unsigned bit_index;
      automatic int unsigned class_pick = $urandom_range(NumClasses - 1);
      automatic wide_t noise;
      if (corrupt_percent != 0 && $urandom_range(99) < corrupt_percent) begin
        unique case (class_pick)
          ClassReq: begin
            if (ring_out[up].req_valid && !flit_bad(ring_out[up], ClassReq)) begin
              bit_index = $urandom_range(ReqFieldHigh, ReqParityLow);
              flip[bit_index] = 1'b1;
            end
          end
          ClassRsp: begin
            if (ring_out[up].rsp_valid && !flit_bad(ring_out[up], ClassRsp)) begin
              bit_index = $urandom_range(RspFieldHigh, RspParityLow);
              flip[bit_index] = 1'b1;
            end
          end
          default: begin
            if (ring_out[up].inv_valid && !flit_bad(ring_out[up], ClassInv)) begin
              bit_index = $urandom_range(InvFieldHigh, InvParityLow);
              flip[bit_index] = 1'b1;
            end
          end
        endcase
      end

      // Drive garbage flits from a sender that is not link-ready
      if (!link_ready[up] && $urandom_range(1) == 1) begin
        noise = random_wide();
        flip = noise[FlitsWidth-1:0];
        flip.req_valid = 1'b1;
        flip.rsp_valid = 1'b1;
        flip.inv_valid = 1'b1;
      end

      link_flip[t] <= flip;
    end
  end
