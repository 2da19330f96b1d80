// Ring interface reference model and scoreboard

  // Home tile, folded bit by bit
  function automatic int unsigned ref_home(wren_l2_req_t req);
    logic [ VpnWidth-1:0] upper;
    logic [VmidWidth-1:0] vmid;
    logic [TileWidth-1:0] fold;
    upper = req.vpn >> TileBits;
    vmid  = req.needs.virt ? req.stage2.vmid : '0;
    fold  = '0;
    for (int b = 0; b < VpnWidth; b++) begin
      fold[b%TileWidth] ^= upper[b];
    end
    for (int b = 0; b < VmidWidth; b++) begin
      fold[b%TileWidth] ^= vmid[b];
    end
    return int'((req.vpn[TileWidth-1:0] ^ fold) & TileWidth'(Tiles - 1));
  endfunction

  // Steer a page number so that its home is the given tile
  function automatic wren_l2_req_t aim_home(wren_l2_req_t req, int unsigned home);
    wren_l2_req_t aimed;
    int unsigned  current;
    aimed = req;
    current = ref_home(aimed);
    aimed.vpn[TileWidth-1:0] = aimed.vpn[TileWidth-1:0] ^ TileWidth'(current ^ home);
    return aimed;
  endfunction

  // Parity of 32-bit groups, bit by bit
  function automatic logic [15:0] ref_parity(wide_t bits, int unsigned width);
    logic [15:0] parity;
    parity = '0;
    for (int unsigned b = 0; b < width; b++) begin
      parity[b/ParityGroup] ^= bits[b];
    end
    return parity;
  endfunction

  function automatic logic flit_bad(wren_ring_flits_t flits, int unsigned class_index);
    unique case (class_index)
      ClassReq: return ref_parity(wide_t'(flits.req), RingReqWidth) != 16'(flits.req_parity);
      ClassRsp: return ref_parity(wide_t'(flits.rsp), RingRspWidth) != 16'(flits.rsp_parity);
      default:  return ref_parity(wide_t'(flits.inv), RingInvWidth) != 16'(flits.inv_parity);
    endcase
  endfunction

  function automatic logic flit_valid(wren_ring_flits_t flits, int unsigned class_index);
    unique case (class_index)
      ClassReq: return flits.req_valid;
      ClassRsp: return flits.rsp_valid;
      default:  return flits.inv_valid;
    endcase
  endfunction

  // Keys naming every flit
  function automatic int unsigned req_key(wren_l2_req_t req);
    return {11'd0, req.requester.tile, req.requester.port, req.epoch};
  endfunction

  function automatic int unsigned rsp_key(wren_l2_rsp_t rsp);
    return {11'd0, rsp.requester.tile, rsp.requester.port, rsp.issue_epoch};
  endfunction

  function automatic int unsigned inv_key(wren_inv_msg_t msg);
    return {13'd0, msg.src, msg.epoch};
  endfunction

  function automatic int unsigned flit_key(wren_ring_flits_t flits, int unsigned class_index);
    unique case (class_index)
      ClassReq: return req_key(flits.req.req);
      ClassRsp: return rsp_key(flits.rsp.rsp);
      default:  return inv_key(flits.inv);
    endcase
  endfunction

  // Random payloads
  function automatic wide_t random_wide();
    wide_t bits;
    for (int w = 0; w < WideWidth / 32; w++) begin
      bits[w*32+:32] = $urandom();
    end
    return bits;
  endfunction

  function automatic wren_l2_req_t random_req();
    wide_t bits;
    bits = random_wide();
    return bits[$bits(wren_l2_req_t)-1:0];
  endfunction

  function automatic wren_l2_rsp_t random_rsp();
    wide_t bits;
    bits = random_wide();
    return bits[$bits(wren_l2_rsp_t)-1:0];
  endfunction

  function automatic wren_inv_msg_t random_inv();
    wide_t bits;
    bits = random_wide();
    return bits[$bits(wren_inv_msg_t)-1:0];
  endfunction

  // Scoreboard: payload, expected place, last tile holding the flit, loss allowed
  wren_l2_req_t sb_req[int unsigned];
  int unsigned sb_req_home[int unsigned];
  int unsigned sb_req_loc[int unsigned];
  bit sb_req_lose[int unsigned];
  wren_l2_rsp_t sb_rsp[int unsigned];
  int unsigned sb_rsp_loc[int unsigned];
  bit sb_rsp_lose[int unsigned];
  longint unsigned sb_rsp_taken[int unsigned];
  wren_inv_msg_t sb_inv[int unsigned];
  logic [MaxTiles-1:0] sb_inv_mask[int unsigned];
  int unsigned sb_inv_loc[int unsigned];
  bit sb_inv_lose[int unsigned];

  int unsigned expected_err[Tiles][NumClasses];
  int unsigned seen_err[Tiles][NumClasses];
  int unsigned delivered[NumClasses];
  int unsigned dropped[NumClasses];
  int unsigned lost_in_reset[NumClasses];
  int unsigned inject_armed[Tiles][NumClasses];
  int unsigned inject_seen[Tiles][NumClasses];

  // Issue cycle and tile of every flit
  longint unsigned req_issue_cycle[int unsigned];
  longint unsigned rsp_issue_cycle[int unsigned];
  longint unsigned inv_issue_cycle[int unsigned];
  int unsigned rsp_issue_tile[int unsigned];

  // Delivery counts, times, sources and latencies at one watched tile
  int unsigned watch_tile;
  int unsigned watch_count[NumClasses];
  longint unsigned watch_first[NumClasses];
  longint unsigned watch_last[NumClasses];
  int unsigned watch_from[NumClasses][Tiles];
  longint unsigned watch_latency_min[NumClasses];
  longint unsigned watch_latency_max[NumClasses];
  int unsigned watch_split;
  int unsigned watch_port_early[2];

  function automatic void report(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void clear_scoreboard();
    sb_req.delete();
    sb_req_home.delete();
    sb_req_loc.delete();
    sb_req_lose.delete();
    sb_rsp.delete();
    sb_rsp_loc.delete();
    sb_rsp_lose.delete();
    sb_rsp_taken.delete();
    req_issue_cycle.delete();
    rsp_issue_cycle.delete();
    inv_issue_cycle.delete();
    rsp_issue_tile.delete();
    sb_inv.delete();
    sb_inv_mask.delete();
    sb_inv_loc.delete();
    sb_inv_lose.delete();
    for (int t = 0; t < Tiles; t++) begin
      for (int c = 0; c < NumClasses; c++) begin
        expected_err[t][c] = 0;
        seen_err[t][c] = 0;
        inject_armed[t][c] = 0;
        inject_seen[t][c] = 0;
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      delivered[c] = 0;
      dropped[c] = 0;
      lost_in_reset[c] = 0;
      watch_count[c] = 0;
      watch_first[c] = 0;
      watch_last[c] = 0;
      watch_latency_min[c] = '1;
      watch_latency_max[c] = 0;
      watch_split = 0;
      watch_port_early = '{0, 0};
      for (int t = 0; t < Tiles; t++) begin
        watch_from[c][t] = 0;
      end
    end
  endfunction

  function automatic void note_watch(int unsigned tile, int unsigned class_index,
                                     int unsigned source, longint unsigned issue);
    longint unsigned latency;
    delivered[class_index]++;
    if (tile == watch_tile) begin
      if (watch_count[class_index] == 0) begin
        watch_first[class_index] = cycle;
      end
      watch_count[class_index]++;
      watch_last[class_index] = cycle;
      watch_from[class_index][source]++;
      latency = cycle - issue;
      if (latency < watch_latency_min[class_index]) begin
        watch_latency_min[class_index] = latency;
      end
      if (latency > watch_latency_max[class_index]) begin
        watch_latency_max[class_index] = latency;
      end
    end
  endfunction

  // Record new flits
  function automatic void take_miss(int unsigned tile, wren_l2_req_t req);
    int unsigned key;
    key = req_key(req);
    if (sb_req.exists(key)) begin
      report($sformatf("request key %h issued twice", key));
    end
    sb_req[key] = req;
    sb_req_home[key] = ref_home(req);
    sb_req_loc[key] = tile;
    sb_req_lose[key] = 1'b0;
    req_issue_cycle[key] = cycle;
  endfunction

  function automatic void take_response(int unsigned tile, wren_l2_rsp_t rsp);
    int unsigned key;
    key = rsp_key(rsp);
    if (sb_rsp.exists(key)) begin
      report($sformatf("response key %h issued twice", key));
    end
    sb_rsp[key] = rsp;
    sb_rsp_loc[key] = tile;
    sb_rsp_lose[key] = 1'b0;
    sb_rsp_taken[key] = cycle;
    rsp_issue_cycle[key] = cycle;
    rsp_issue_tile[key] = tile;
  endfunction

  function automatic void take_inv(int unsigned tile, wren_inv_msg_t msg);
    int unsigned key;
    logic [MaxTiles-1:0] mask;
    key = inv_key(msg);
    if (sb_inv.exists(key)) begin
      report($sformatf("invalidation key %h issued twice", key));
    end
    if (msg.bcast) begin
      mask = MaxTiles'((1 << Tiles) - 1);
      mask[tile] = 1'b0;
    end else begin
      mask = '0;
      mask[msg.dst] = 1'b1;
    end
    sb_inv[key] = msg;
    sb_inv_mask[key] = mask;
    sb_inv_loc[key] = tile;
    sb_inv_lose[key] = 1'b0;
    inv_issue_cycle[key] = cycle;
  endfunction

  // Check deliveries
  function automatic void deliver_req(int unsigned tile, wren_l2_req_t req, logic local_path);
    int unsigned key;
    key = req_key(req);
    if (!sb_req.exists(key)) begin
      report($sformatf("tile %0d got unknown, dropped or duplicated request %h", tile, key));
      return;
    end
    if (sb_req[key] != req) begin
      report($sformatf("tile %0d got request %h with a corrupted payload", tile, key));
    end
    if (sb_req_home[key] != tile) begin
      report($sformatf("request %h homed on %0d reached tile %0d", key, sb_req_home[key], tile));
    end
    if (local_path != (32'(req.requester.tile) == tile)) begin
      report($sformatf("request %h took the wrong path at tile %0d", key, tile));
    end
    sb_req.delete(key);
    note_watch(tile, ClassReq, req.requester.tile, req_issue_cycle[key]);
    if (tile == watch_tile && watch_count[ClassReq] <= watch_split) begin
      watch_port_early[req.requester.port]++;
    end
  endfunction

  function automatic void deliver_fill(int unsigned tile, wren_port_e port, wren_l2_rsp_t rsp);
    int unsigned key;
    key = rsp_key(rsp);
    if (!sb_rsp.exists(key)) begin
      report($sformatf("tile %0d got unknown, dropped or duplicated response %h", tile, key));
      return;
    end
    if (sb_rsp[key] != rsp) begin
      report($sformatf("tile %0d got response %h with a corrupted payload", tile, key));
    end
    if (32'(rsp.requester.tile) != tile || rsp.requester.port != port) begin
      report($sformatf("response %h reached tile %0d port %0d", key, tile, port));
    end
    sb_rsp.delete(key);
    note_watch(tile, ClassRsp, rsp_issue_tile[key], rsp_issue_cycle[key]);
  endfunction

  function automatic void deliver_inv(int unsigned tile, wren_inv_msg_t msg);
    int unsigned key;
    key = inv_key(msg);
    if (!sb_inv.exists(key) || !sb_inv_mask[key][tile]) begin
      report($sformatf("tile %0d got unknown, dropped or duplicated invalidation %h", tile, key));
      return;
    end
    if (sb_inv[key] != msg) begin
      report($sformatf("tile %0d got invalidation %h with a corrupted payload", tile, key));
    end
    sb_inv_mask[key][tile] = 1'b0;
    if (sb_inv_mask[key] == '0 && (!msg.bcast || 32'(msg.src) == tile)) begin
      sb_inv.delete(key);
    end
    note_watch(tile, ClassInv, msg.src, inv_issue_cycle[key]);
  endfunction

  // Follow a flit into the next stop, or drop it there on bad parity
  function automatic void arrive(int unsigned tile, int unsigned class_index, int unsigned key,
                                 logic bad);
    unique case (class_index)
      ClassReq: begin
        if (!sb_req.exists(key)) begin
          report($sformatf("unknown request %h on the link into tile %0d", key, tile));
        end else if (bad) begin
          sb_req.delete(key);
        end else begin
          sb_req_loc[key] = tile;
        end
      end
      ClassRsp: begin
        if (!sb_rsp.exists(key)) begin
          report($sformatf("unknown response %h on the link into tile %0d", key, tile));
        end else if (bad) begin
          sb_rsp.delete(key);
        end else begin
          sb_rsp_loc[key] = tile;
        end
      end
      default: begin
        if (!sb_inv.exists(key)) begin
          report($sformatf("unknown invalidation %h on the link into tile %0d", key, tile));
        end else if (bad) begin
          sb_inv.delete(key);
        end else if (sb_inv[key].bcast && 32'(sb_inv[key].src) == tile) begin
          if (sb_inv_mask[key] != '0 && !sb_inv_lose[key]) begin
            report($sformatf(
                   "broadcast %h back at its source before reaching %b", key, sb_inv_mask[key]));
          end

          // An epoch query is delivered once more at its source, other broadcasts end there
          if (sb_inv[key].msg == InvQuery) begin
            sb_inv_mask[key] = '0;
            sb_inv_mask[key][tile] = 1'b1;
            sb_inv_loc[key] = tile;
          end else begin
            sb_inv.delete(key);
          end
        end else begin
          sb_inv_loc[key] = tile;
        end
      end
    endcase
    if (bad) begin
      dropped[class_index]++;
      expected_err[tile][class_index]++;
    end
  endfunction

  // Allow the loss of a flit held by a tile in reset, or sent into one, and of its later copies
  function automatic void allow_loss(int unsigned class_index, int unsigned key);
    unique case (class_index)
      ClassReq: begin
        if (sb_req.exists(key) && !sb_req_lose[key]) begin
          sb_req_lose[key] = 1'b1;
          lost_in_reset[ClassReq]++;
        end
      end
      ClassRsp: begin
        if (sb_rsp.exists(key) && !sb_rsp_lose[key]) begin
          sb_rsp_lose[key] = 1'b1;
          lost_in_reset[ClassRsp]++;
        end
      end
      default: begin
        if (sb_inv.exists(key) && !sb_inv_lose[key]) begin
          sb_inv_lose[key] = 1'b1;
          lost_in_reset[ClassInv]++;
        end
      end
    endcase
  endfunction

  function automatic void allow_loss_at(int unsigned tile);
    foreach (sb_req[key]) begin
      if (sb_req_loc[key] == tile) begin
        allow_loss(ClassReq, key);
      end
    end
    foreach (sb_rsp[key]) begin
      if (sb_rsp_loc[key] == tile) begin
        allow_loss(ClassRsp, key);
      end
    end
    foreach (sb_inv[key]) begin
      if (sb_inv_loc[key] == tile) begin
        allow_loss(ClassInv, key);
      end
    end
  endfunction

  // Count flits still owed
  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (sb_req[key]) begin
      if (!sb_req_lose[key]) count++;
    end
    foreach (sb_rsp[key]) begin
      if (!sb_rsp_lose[key]) count++;
    end
    foreach (sb_inv[key]) begin
      if (!sb_inv_lose[key]) count++;
    end
    return count;
  endfunction

  function automatic void check_all_delivered();
    int unsigned shown;
    shown = 0;
    foreach (sb_req[key]) begin
      if (!sb_req_lose[key] && shown < 5) begin
        report($sformatf(
               "request %h for tile %0d never delivered, last at tile %0d",
               key,
               sb_req_home[key],
               sb_req_loc[key]
               ));
        shown++;
      end
    end
    foreach (sb_rsp[key]) begin
      if (!sb_rsp_lose[key] && shown < 10) begin
        report($sformatf("response %h never delivered, last at tile %0d", key, sb_rsp_loc[key]));
        shown++;
      end
    end
    foreach (sb_inv[key]) begin
      if (!sb_inv_lose[key] && shown < 15) begin
        report($sformatf(
               "invalidation %h never delivered to %b, last at tile %0d",
               key,
               sb_inv_mask[key],
               sb_inv_loc[key]
               ));
        shown++;
      end
    end
  endfunction
