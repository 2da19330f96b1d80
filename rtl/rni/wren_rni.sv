// Ring interface

module wren_rni
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type l2_req_t = wren_l2_req_t,
    parameter type l2_rsp_t = wren_l2_rsp_t,
    parameter type inv_msg_t = wren_inv_msg_t,
    parameter type ring_req_t = wren_ring_req_t,
    parameter type ring_rsp_t = wren_ring_rsp_t,
    parameter type ring_flits_t = wren_ring_flits_t,
    parameter type ring_credits_t = wren_ring_credits_t
) (
    input logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                 link_rst_ni,
    input logic [TileWidth-1:0] tile_id_i,

    // L1 misses
    input  logic    imiss_valid_i,
    output logic    imiss_ready_o,
    input  l2_req_t imiss_i,
    input  logic    dmiss_valid_i,
    output logic    dmiss_ready_o,
    input  l2_req_t dmiss_i,

    // Admission tokens of each L1, per home tile
    input  logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] itokens_used_i,
    input  logic [Cfg.num_tiles-1:0]                      itoken_wanted_i,
    input  logic [Cfg.num_tiles-1:0]                      itoken_taken_i,
    output logic [Cfg.num_tiles-1:0]                      iissue_ok_o,
    input  logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] dtokens_used_i,
    input  logic [Cfg.num_tiles-1:0]                      dtoken_wanted_i,
    input  logic [Cfg.num_tiles-1:0]                      dtoken_taken_i,
    output logic [Cfg.num_tiles-1:0]                      dissue_ok_o,

    // L1 fills
    output logic    ifill_valid_o,
    output l2_rsp_t ifill_o,
    output logic    dfill_valid_o,
    output l2_rsp_t dfill_o,

    // Slice side
    output logic    local_req_valid_o,
    input  logic    local_req_ready_i,
    output l2_req_t local_req_o,
    output logic    ring_req_valid_o,
    output l2_req_t ring_req_o,
    input  logic    slice_rsp_valid_i,
    output logic    slice_rsp_ready_o,
    input  l2_rsp_t slice_rsp_i,

    // Shootdown engine side
    input  logic     inv_tx_valid_i,
    output logic     inv_tx_ready_o,
    input  inv_msg_t inv_tx_i,
    output logic     inv_rx_valid_o,
    output inv_msg_t inv_rx_o,

    // Ring
    output ring_flits_t   ring_out_o,
    input  ring_credits_t ring_out_credit_i,
    input  ring_flits_t   ring_in_i,
    output ring_credits_t ring_in_credit_o,
    output logic          link_ready_o,
    input  logic          up_link_ready_i,
    input  logic          down_link_ready_i,

    // Fault injection and parity events
    input  logic      [2:0] inject_i,
    output logic      [2:0] inject_done_o,
    output wren_err_t       err_req_o,
    output wren_err_t       err_rsp_o,
    output wren_err_t       err_inv_o
);

  localparam int unsigned TileBits = $clog2(Cfg.num_tiles);
  localparam int unsigned RemoteCap = Cfg.mtq_entries / Cfg.num_tiles;
  localparam int unsigned LocalCap = Cfg.mtq_entries - (Cfg.num_tiles - 1) * RemoteCap;
  localparam int unsigned UsedWidth = TokenCountWidth + 1;

  // Class bits of inject_i and inject_done_o, in wren_inject_t order
  localparam int unsigned ClassReq = 2;
  localparam int unsigned ClassRsp = 1;
  localparam int unsigned ClassInv = 0;

  logic                                            link_rst_n;
  logic                                            link_ready_q;
  logic                                            link_ready_out_q;
  logic                                            link_up;

  logic       [      TileWidth-1:0]                imiss_home;
  logic       [      TileWidth-1:0]                dmiss_home;
  logic                                            imiss_local;
  logic                                            dmiss_local;
  logic                                            imiss_for_local;
  logic                                            dmiss_for_local;
  logic                                            imiss_for_ring;
  logic                                            dmiss_for_ring;
  wren_port_e                                      local_turn_q;
  logic                                            local_lock_q;
  wren_port_e                                      local_lock_port_q;
  wren_port_e                                      local_pick;
  logic                                            imiss_local_ok;
  logic                                            dmiss_local_ok;
  wren_port_e                                      ring_turn_q;
  wren_port_e                                      ring_pick;
  logic                                            imiss_ring_ok;
  logic                                            dmiss_ring_ok;
  logic                                            imiss_take;
  logic                                            dmiss_take;

  wren_port_e [  Cfg.num_tiles-1:0]                token_turn_q;
  logic       [  Cfg.num_tiles-1:0][UsedWidth-1:0] tokens_used;
  logic       [  Cfg.num_tiles-1:0][UsedWidth-1:0] tokens_free;

  logic                                            req_in_eject;
  logic       [RingReqParWidth-1:0]                req_in_mismatch;
  logic                                            req_inject_valid;
  logic                                            req_inject_ready;
  ring_req_t                                       req_inject_flit;
  logic       [RingReqParWidth-1:0]                req_inject_parity;
  /* verilator lint_off UNUSEDSIGNAL */  // dst was decoded at the buffer write
  ring_req_t                                       req_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                            rsp_in_eject;
  logic       [RingRspParWidth-1:0]                rsp_in_mismatch;
  logic                                            slice_rsp_local;
  logic                                            slice_rsp_local_ok;
  logic                                            rsp_inject_valid;
  logic                                            rsp_inject_ready;
  ring_rsp_t                                       rsp_inject_flit;
  logic       [RingRspParWidth-1:0]                rsp_inject_parity;
  /* verilator lint_off UNUSEDSIGNAL */  // dst was decoded at the buffer write
  ring_rsp_t                                       rsp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            rsp_eject;
  logic                                            rsp_eject_valid_q;
  l2_rsp_t                                         rsp_eject_q;
  logic                                            ring_ifill;
  logic                                            ring_dfill;
  logic                                            local_fill;
  logic                                            local_fill_valid_q;
  l2_rsp_t                                         local_fill_q;
  logic                                            local_ifill;
  logic                                            local_dfill;

  logic                                            inv_in_own;
  logic                                            inv_in_eject;
  logic                                            inv_in_forward;
  logic       [RingInvParWidth-1:0]                inv_in_mismatch;
  logic       [RingInvParWidth-1:0]                inv_inject_parity;
  inv_msg_t                                        inv_head;
  logic                                            inv_eject;
  logic                                            inv_rx_valid_q;
  inv_msg_t                                        inv_rx_q;

  /* verilator lint_off UNUSED */  // the always-accepted request class uses eject_o alone
  logic                                            unused_req_eject_valid;
  /* verilator lint_on UNUSED */
  /* verilator lint_off UNUSED */  // always-accepted classes use eject_o alone
  logic                                            unused_rsp_eject_valid;
  logic                                            unused_inv_eject_valid;
  /* verilator lint_on UNUSED */

  // Reset the ring outputs only at an edge
  // The neighbours sample flit valids, credits and link-ready without a synchronizer, so these
  // flops take a reset that asserts at an edge. Their next state is low from the moment rst_ni
  // falls, which clears them at the first edge even before that reset arrives. The synchronizer
  // samples link_rst_ni, a copy of rst_ni with its own flop, because the timed path from rst_ni
  // would start on a net with thousands of loads.
  wren_rst_edge_sync u_link_rst (
      .clk_i (clk_i),
      .rst_ni(link_rst_ni),
      .rst_no(link_rst_n)
  );

  // Raise link-ready out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_ready_q <= 1'b0;
    end else begin
      link_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge link_rst_n) begin
    if (!link_rst_n) begin
      link_ready_out_q <= 1'b0;
    end else begin
      link_ready_out_q <= link_ready_q;
    end
  end

  assign link_ready_o = link_ready_out_q;
  assign link_up = link_ready_q && link_ready_out_q;

  // Hash misses to their home tiles
  assign imiss_home = home_hash(
      imiss_i.vpn, imiss_i.needs.virt ? imiss_i.stage2.vmid : '0, TileBits
  );
  assign dmiss_home = home_hash(
      dmiss_i.vpn, dmiss_i.needs.virt ? dmiss_i.stage2.vmid : '0, TileBits
  );
  assign imiss_local = imiss_home == tile_id_i;
  assign dmiss_local = dmiss_home == tile_id_i;
  assign imiss_for_local = imiss_valid_i && imiss_local;
  assign dmiss_for_local = dmiss_valid_i && dmiss_local;
  assign imiss_for_ring = imiss_valid_i && !imiss_local;
  assign dmiss_for_ring = dmiss_valid_i && !dmiss_local;

  // Share each home's tokens between the L1s. The last free token goes only to the L1 that
  // holds the turn, so the two never take it in one cycle.
  always_comb begin
    for (int h = 0; h < Cfg.num_tiles; h++) begin
      int unsigned cap;
      cap = (TileWidth'(h) == tile_id_i) ? LocalCap : RemoteCap;
      tokens_used[h] = UsedWidth'(itokens_used_i[h]) + UsedWidth'(dtokens_used_i[h]);
      tokens_free[h] = (32'(tokens_used[h]) >= cap) ? '0 : UsedWidth'(cap) - tokens_used[h];
      iissue_ok_o[h] = (tokens_free[h] >= UsedWidth'(2)) ||
          ((tokens_free[h] == UsedWidth'(1)) && (token_turn_q[h] == PortI));
      dissue_ok_o[h] = (tokens_free[h] >= UsedWidth'(2)) ||
          ((tokens_free[h] == UsedWidth'(1)) && (token_turn_q[h] == PortD));
    end
  end

  // Pass the turn when its holder takes a token, or when only the other L1 wants one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < Cfg.num_tiles; h++) token_turn_q[h] <= PortI;
    end else begin
      for (int h = 0; h < Cfg.num_tiles; h++) begin
        if (token_turn_q[h] == PortI) begin
          if (itoken_taken_i[h] || (!itoken_wanted_i[h] && dtoken_wanted_i[h])) begin
            token_turn_q[h] <= PortD;
          end
        end else if (dtoken_taken_i[h] || (!dtoken_wanted_i[h] && itoken_wanted_i[h])) begin
          token_turn_q[h] <= PortI;
        end
      end
    end
  end

  // Pick the local miss, locked until the slice takes it
  always_comb begin
    if (local_lock_q) begin
      local_pick = local_lock_port_q;
    end else if (dmiss_for_local && (!imiss_for_local || local_turn_q == PortD)) begin
      local_pick = PortD;
    end else begin
      local_pick = PortI;
    end
  end

  assign imiss_local_ok = local_req_ready_i && (local_lock_q ? local_lock_port_q == PortI :
      (!dmiss_for_local || local_turn_q == PortI));
  assign dmiss_local_ok = local_req_ready_i && (local_lock_q ? local_lock_port_q == PortD :
      (!imiss_for_local || local_turn_q == PortD));

  assign local_req_valid_o = imiss_for_local || dmiss_for_local;
  assign local_req_o = (local_pick == PortD) ? dmiss_i : imiss_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_turn_q <= PortI;
      local_lock_q <= 1'b0;
      local_lock_port_q <= PortI;
    end else if (local_req_valid_o) begin
      local_lock_q <= !local_req_ready_i;
      local_lock_port_q <= local_pick;
      if (local_req_ready_i) begin
        local_turn_q <= (local_pick == PortD) ? PortI : PortD;
      end
    end
  end

  // Pick the remote miss for the request output register
  assign imiss_ring_ok = req_inject_ready && (!dmiss_for_ring || ring_turn_q == PortI);
  assign dmiss_ring_ok = req_inject_ready && (!imiss_for_ring || ring_turn_q == PortD);

  assign ring_pick = (dmiss_for_ring && (!imiss_for_ring || ring_turn_q == PortD)) ? PortD : PortI;
  assign req_inject_valid = imiss_for_ring || dmiss_for_ring;
  assign req_inject_flit = (ring_pick == PortD) ?
      '{dst: dmiss_home, req: dmiss_i} :
      '{dst: imiss_home, req: imiss_i};
  assign req_inject_parity = req_parity(req_inject_flit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_turn_q <= PortI;
    end else if (req_inject_valid && req_inject_ready) begin
      ring_turn_q <= (ring_pick == PortD) ? PortI : PortD;
    end
  end

  assign imiss_ready_o = imiss_local ? imiss_local_ok : imiss_ring_ok;
  assign dmiss_ready_o = dmiss_local ? dmiss_local_ok : dmiss_ring_ok;
  assign imiss_take = imiss_valid_i && imiss_ready_o;
  assign dmiss_take = dmiss_valid_i && dmiss_ready_o;

  // Check arriving requests
  assign req_in_eject = ring_in_i.req.dst == tile_id_i;
  assign req_in_mismatch = req_parity(ring_in_i.req) ^ ring_in_i.req_parity;

  wren_ring_stop #(
      .Cfg        (Cfg),
      .flit_t     (ring_req_t),
      .ParityWidth(RingReqParWidth),
      .Broadcast  (1'b0)
  ) u_req_stop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_rst_ni    (link_rst_n),
      .link_ready_i   (link_up),
      .in_valid_i     (ring_in_i.req_valid),
      .in_flit_i      (ring_in_i.req),
      .in_parity_i    (ring_in_i.req_parity),
      .in_mismatch_i  (req_in_mismatch),
      .in_eject_i     (req_in_eject),
      .in_forward_i   (!req_in_eject),
      .in_credit_o    (ring_in_credit_o.req),
      .up_ready_i     (up_link_ready_i),
      .out_valid_o    (ring_out_o.req_valid),
      .out_flit_o     (ring_out_o.req),
      .out_parity_o   (ring_out_o.req_parity),
      .out_credit_i   (ring_out_credit_i.req),
      .down_ready_i   (down_link_ready_i),
      .eject_valid_o  (unused_req_eject_valid),
      .eject_ready_i  (1'b1),
      .eject_o        (ring_req_valid_o),
      .head_o         (req_head),
      .inject_valid_i (req_inject_valid),
      .inject_ready_o (req_inject_ready),
      .inject_flit_i  (req_inject_flit),
      .inject_parity_i(req_inject_parity),
      .fault_i        (inject_i[ClassReq]),
      .fault_done_o   (inject_done_o[ClassReq]),
      .err_o          (err_req_o)
  );

  // Eject every request at its home on arrival, from the buffer head
  assign ring_req_o = req_head.req;

  // Steer slice responses by requester
  // A local response waits while a ring response for the same L1 is ejected, because both
  // reach that L1 from their registers in the next cycle.
  assign slice_rsp_local = slice_rsp_i.requester.tile == tile_id_i;
  assign slice_rsp_local_ok = !(rsp_eject &&
      rsp_head.rsp.requester.port == slice_rsp_i.requester.port);
  assign slice_rsp_ready_o = slice_rsp_local ? slice_rsp_local_ok : rsp_inject_ready;
  assign rsp_inject_valid = slice_rsp_valid_i && !slice_rsp_local;
  assign rsp_inject_flit = '{dst: slice_rsp_i.requester.tile, rsp: slice_rsp_i};
  assign rsp_inject_parity = rsp_parity(rsp_inject_flit);

  // Check arriving responses
  assign rsp_in_eject = ring_in_i.rsp.dst == tile_id_i;
  assign rsp_in_mismatch = rsp_parity(ring_in_i.rsp) ^ ring_in_i.rsp_parity;

  wren_ring_stop #(
      .Cfg        (Cfg),
      .flit_t     (ring_rsp_t),
      .ParityWidth(RingRspParWidth),
      .Broadcast  (1'b0)
  ) u_rsp_stop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_rst_ni    (link_rst_n),
      .link_ready_i   (link_up),
      .in_valid_i     (ring_in_i.rsp_valid),
      .in_flit_i      (ring_in_i.rsp),
      .in_parity_i    (ring_in_i.rsp_parity),
      .in_mismatch_i  (rsp_in_mismatch),
      .in_eject_i     (rsp_in_eject),
      .in_forward_i   (!rsp_in_eject),
      .in_credit_o    (ring_in_credit_o.rsp),
      .up_ready_i     (up_link_ready_i),
      .out_valid_o    (ring_out_o.rsp_valid),
      .out_flit_o     (ring_out_o.rsp),
      .out_parity_o   (ring_out_o.rsp_parity),
      .out_credit_i   (ring_out_credit_i.rsp),
      .down_ready_i   (down_link_ready_i),
      .eject_valid_o  (unused_rsp_eject_valid),
      .eject_ready_i  (1'b1),
      .eject_o        (rsp_eject),
      .head_o         (rsp_head),
      .inject_valid_i (rsp_inject_valid),
      .inject_ready_o (rsp_inject_ready),
      .inject_flit_i  (rsp_inject_flit),
      .inject_parity_i(rsp_inject_parity),
      .fault_i        (inject_i[ClassRsp]),
      .fault_done_o   (inject_done_o[ClassRsp]),
      .err_o          (err_rsp_o)
  );

  // Register ejected responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_eject_valid_q <= 1'b0;
    end else begin
      rsp_eject_valid_q <= rsp_eject;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_eject) begin
      rsp_eject_q <= rsp_head.rsp;
    end
  end

  // Register local responses
  // The slice's response leaves its merge late in the cycle, and the L1's fill checks need
  // most of a cycle, so a local fill reaches the L1 from a register, as a ring fill does.
  assign local_fill = slice_rsp_valid_i && slice_rsp_local && slice_rsp_local_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_fill_valid_q <= 1'b0;
    end else begin
      local_fill_valid_q <= local_fill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (local_fill) begin
      local_fill_q <= slice_rsp_i;
    end
  end

  // Fill the L1s, ring responses first
  assign ring_ifill = rsp_eject_valid_q && rsp_eject_q.requester.port == PortI;
  assign ring_dfill = rsp_eject_valid_q && rsp_eject_q.requester.port == PortD;
  assign local_ifill = local_fill_valid_q && local_fill_q.requester.port == PortI;
  assign local_dfill = local_fill_valid_q && local_fill_q.requester.port == PortD;

  assign ifill_valid_o = ring_ifill || local_ifill;
  assign dfill_valid_o = ring_dfill || local_dfill;
  assign ifill_o = ring_ifill ? rsp_eject_q : local_fill_q;
  assign dfill_o = ring_dfill ? rsp_eject_q : local_fill_q;

  // Check arriving invalidations, removing own broadcasts. An own epoch query is ejected once
  // more, so that tile 0 sees that every tile was offered it.
  assign inv_in_own = ring_in_i.inv.src == tile_id_i;
  assign inv_in_eject = ring_in_i.inv.bcast ?
      (!inv_in_own || (ring_in_i.inv.msg == InvQuery)) : ring_in_i.inv.dst == tile_id_i;
  assign inv_in_forward = ring_in_i.inv.bcast ? !inv_in_own : ring_in_i.inv.dst != tile_id_i;
  assign inv_in_mismatch = inv_parity(ring_in_i.inv) ^ ring_in_i.inv_parity;
  assign inv_inject_parity = inv_parity(inv_tx_i);

  wren_ring_stop #(
      .Cfg        (Cfg),
      .flit_t     (inv_msg_t),
      .ParityWidth(RingInvParWidth),
      .Broadcast  (1'b1)
  ) u_inv_stop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_rst_ni    (link_rst_n),
      .link_ready_i   (link_up),
      .in_valid_i     (ring_in_i.inv_valid),
      .in_flit_i      (ring_in_i.inv),
      .in_parity_i    (ring_in_i.inv_parity),
      .in_mismatch_i  (inv_in_mismatch),
      .in_eject_i     (inv_in_eject),
      .in_forward_i   (inv_in_forward),
      .in_credit_o    (ring_in_credit_o.inv),
      .up_ready_i     (up_link_ready_i),
      .out_valid_o    (ring_out_o.inv_valid),
      .out_flit_o     (ring_out_o.inv),
      .out_parity_o   (ring_out_o.inv_parity),
      .out_credit_i   (ring_out_credit_i.inv),
      .down_ready_i   (down_link_ready_i),
      .eject_valid_o  (unused_inv_eject_valid),
      .eject_ready_i  (1'b1),
      .eject_o        (inv_eject),
      .head_o         (inv_head),
      .inject_valid_i (inv_tx_valid_i),
      .inject_ready_o (inv_tx_ready_o),
      .inject_flit_i  (inv_tx_i),
      .inject_parity_i(inv_inject_parity),
      .fault_i        (inject_i[ClassInv]),
      .fault_done_o   (inject_done_o[ClassInv]),
      .err_o          (err_inv_o)
  );

  // Register ejected invalidations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_rx_valid_q <= 1'b0;
    end else begin
      inv_rx_valid_q <= inv_eject;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_eject) begin
      inv_rx_q <= inv_head;
    end
  end

  assign inv_rx_valid_o = inv_rx_valid_q;
  assign inv_rx_o = inv_rx_q;

  // Assertions
  // The shootdown engine may rewrite a waiting copy of a cancelled broadcast into this form,
  // which only moves a tile's epoch on
  function automatic inv_msg_t catch_up(inv_msg_t msg);
    inv_msg_t copy;
    copy = msg;
    copy.slot = SlotOriginator;
    copy.reqnum = '0;
    copy.origin = '0;
    copy.global_inv = 1'b0;
    copy.sync = 1'b1;
    copy.op = '0;
    return copy;
  endfunction

  initial begin
    assert (Cfg.num_tiles >= 1 && Cfg.num_tiles <= MaxTiles)
    else $error("wren_rni: num_tiles out of range");
    assert ((1 << TileBits) == Cfg.num_tiles)
    else $error("wren_rni: num_tiles must be a power of two");
    assert (Cfg.mtq_entries >= Cfg.num_tiles)
    else $error("wren_rni: mtq_entries must be at least num_tiles, so that every home has a token");
  end

  TileInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tile_id_i) < Cfg.num_tiles);

  // Hold a miss for the local slice until it is taken. A miss for the ring may be withdrawn
  // by its L1, and nothing here keeps state for it until it is taken.
  ImissHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && imiss_valid_i && !imiss_ready_o && imiss_local
  ) || (imiss_valid_i && imiss_i == $past(
      imiss_i
  )));

  DmissHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && dmiss_valid_i && !dmiss_ready_o && dmiss_local
  ) || (dmiss_valid_i && dmiss_i == $past(
      dmiss_i
  )));

  LocalReqHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && local_req_valid_o && !local_req_ready_i
  ) || (local_req_valid_o && local_req_o == $past(
      local_req_o
  )));

  LocalReqIsLocal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !local_req_valid_o || home_hash(
      local_req_o.vpn, local_req_o.needs.virt ? local_req_o.stage2.vmid : '0, TileBits
  ) == tile_id_i);

  for (genvar h = 0; h < Cfg.num_tiles; h++) begin : g_token_check
    TokensWithinCap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(tokens_used[h]) <= ((TileWidth'(h) == tile_id_i) ? LocalCap : RemoteCap));

    LastTokenToOne :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(iissue_ok_o[h] && dissue_ok_o[h]) || (tokens_free[h] >= UsedWidth'(2)));
  end

  SliceRspHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && slice_rsp_valid_i && !slice_rsp_ready_o
  ) || (slice_rsp_valid_i && slice_rsp_i == $past(
      slice_rsp_i
  )));

  SliceRspTileInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !slice_rsp_valid_i || 32'(slice_rsp_i.requester.tile) < Cfg.num_tiles);

  InvTxHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && inv_tx_valid_i && !inv_tx_ready_o
  ) || (inv_tx_valid_i && ((inv_tx_i == $past(
      inv_tx_i
  )) || (($past(
      inv_tx_i.msg
  ) == InvBroadcast) && (inv_tx_i == catch_up(
      $past(inv_tx_i)
  ))))));

  InvTxAddressed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !inv_tx_valid_i || (inv_tx_i.bcast ? inv_tx_i.src == tile_id_i :
        32'(inv_tx_i.dst) < Cfg.num_tiles));

  OneMissPerTarget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(imiss_take && dmiss_take) || imiss_local != dmiss_local);

  FillsNeverCollide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ring_ifill && local_ifill) && !(ring_dfill && local_dfill));

  LocalFillNextCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && local_fill
  ) || (local_fill_valid_q && local_fill_q == $past(
      slice_rsp_i
  )));

  LinkReadyOutOfReset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(rst_ni) || link_ready_q);

  LinkReadyFollows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      rst_ni && link_rst_n
  ) || link_ready_o == $past(
      link_ready_q
  ));

endmodule
