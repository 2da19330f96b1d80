// L2 slice admission

module wren_l2s_admit
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type requester_t = wren_requester_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [TileWidth-1:0] tile_id_i,

    // Requests ejected from the ring
    input  logic       ring_valid_i,
    input  requester_t ring_requester_i,
    output logic       ring_admit_o,

    // Local misses taken by the local queue
    input  logic       local_valid_i,
    input  requester_t local_requester_i,
    output logic       local_admit_o,

    // Answers leaving the slice
    input logic       answer_valid_i,
    input requester_t answer_requester_i,

    // Over-cap drops
    output wren_err_t err_ring_o,
    output wren_err_t err_local_o
);

  localparam int unsigned Tiles = Cfg.num_tiles;
  localparam int unsigned IMisses = Cfg.l1i_miss_entries;
  localparam int unsigned Misses = Cfg.l1i_miss_entries + Cfg.l1d_miss_entries;
  localparam int unsigned Bits = Tiles * Misses;
  localparam int unsigned BitIndexWidth = $clog2(Bits);
  localparam int unsigned OffsetWidth = $clog2(Misses);
  localparam int unsigned MissCountWidth = $clog2(Misses + 1);
  localparam int unsigned RemoteCap = Cfg.mtq_entries / Cfg.num_tiles;
  localparam int unsigned LocalCap = Cfg.mtq_entries - (Cfg.num_tiles - 1) * RemoteCap;
  localparam int unsigned InfoLocal = TileWidth + 1 + MissIndexWidth;
  localparam int unsigned InfoMarker = InfoLocal + 1;

  logic [Bits-1:0] inside_q;
  logic [Bits-1:0] inside_d;
  logic [Bits-1:0] inside_base;
  logic [Tiles-1:0] full_q;
  logic [Tiles-1:0] full_d;

  logic [BitIndexWidth-1:0] ring_bit;
  logic [OffsetWidth-1:0] local_offset;
  logic [BitIndexWidth-1:0] local_bit;
  logic [BitIndexWidth-1:0] answer_bit;
  logic [Misses-1:0] own_inside;
  logic ring_inside;
  logic local_inside;
  logic ring_full;
  logic local_full;
  logic ring_drop;
  logic local_drop;

  // Bit of one L1 miss entry within its tile, instruction entries first
  /* verilator lint_off UNUSEDSIGNAL */  // every generation of an entry shares its bit
  function automatic logic [OffsetWidth-1:0] offset_of(requester_t requester);
    return (requester.port == PortI) ? OffsetWidth'(requester.entry) :
        OffsetWidth'(IMisses + 32'(requester.entry));
  endfunction

  function automatic logic [BitIndexWidth-1:0] bit_of(requester_t requester);
    return BitIndexWidth'(32'(requester.tile) * Misses + 32'(offset_of(requester)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Look up the arriving requesters
  assign ring_bit = bit_of(ring_requester_i);
  assign answer_bit = bit_of(answer_requester_i);
  assign ring_inside = inside_q[ring_bit];
  assign ring_full = full_q[ring_requester_i.tile];

  // Look up a local request among the own tile's bits, selected by the tile register. A local
  // request always names the own tile, and this keeps the requester's tile field, which comes
  // late through the ring interface's choice, off the lookup.
  assign own_inside = inside_q[32'(tile_id_i)*Misses+:Misses];
  assign local_offset = offset_of(local_requester_i);
  assign local_bit = BitIndexWidth'(32'(tile_id_i) * Misses + 32'(local_offset));
  assign local_inside = own_inside[local_offset];
  assign local_full = full_q[tile_id_i];

  // Admit a request whose entry is not inside and whose tile is under its cap. A request whose
  // entry is still inside is an earlier generation's reissue, and the L1 takes that answer.
  assign ring_admit_o = ring_valid_i && !ring_inside && !ring_full;
  assign local_admit_o = local_valid_i && !local_inside && !local_full;
  assign ring_drop = ring_valid_i && !ring_inside && ring_full;
  assign local_drop = local_valid_i && !local_inside && local_full;

  // Clear at an answer, set at a ring admission
  always_comb begin
    inside_base = inside_q;
    if (answer_valid_i) inside_base[answer_bit] = 1'b0;
    if (ring_admit_o) inside_base[ring_bit] = 1'b1;
  end

  // Set at a local admission
  always_comb begin
    inside_d = inside_base;
    if (local_admit_o) inside_d[local_bit] = 1'b1;
  end

  // Mark each tile at its cap for the next cycle. The count leaves out the local admission,
  // which sets a bit that is clear in inside_base, so both outcomes are compared ahead and the
  // late admission only selects one.
  always_comb begin
    for (int t = 0; t < Tiles; t++) begin
      logic [MissCountWidth-1:0] count;
      logic own;
      int unsigned cap;
      count = '0;
      for (int m = 0; m < Misses; m++) begin
        count += MissCountWidth'(inside_base[t*Misses+m]);
      end
      own = TileWidth'(t) == tile_id_i;
      cap = own ? LocalCap : RemoteCap;
      full_d[t] = (32'(count) >= cap) || (own && local_admit_o && (32'(count) + 1 >= cap));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
      full_q   <= '0;
    end else begin
      inside_q <= inside_d;
      full_q   <= full_d;
    end
  end

  // Record each drop on its own output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ring_o  <= '0;
      err_local_o <= '0;
    end else begin
      err_ring_o.valid <= ring_drop;
      err_ring_o.severity <= SevUncorrected;
      err_ring_o.info <= '0;
      err_ring_o.info[InfoMarker] <= 1'b1;
      err_ring_o.info[MissIndexWidth+TileWidth:0] <= {
        ring_requester_i.tile, ring_requester_i.port, ring_requester_i.entry
      };
      err_local_o.valid <= local_drop;
      err_local_o.severity <= SevUncorrected;
      err_local_o.info <= '0;
      err_local_o.info[InfoMarker] <= 1'b1;
      err_local_o.info[InfoLocal] <= 1'b1;
      err_local_o.info[MissIndexWidth+TileWidth:0] <= {
        local_requester_i.tile, local_requester_i.port, local_requester_i.entry
      };
    end
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (Cfg.mtq_entries >= Cfg.num_tiles)
    else $error("wren_l2s_admit: mtq_entries must be at least num_tiles");
    assert (Cfg.l1i_miss_entries <= (1 << MissIndexWidth) && Cfg.l1d_miss_entries <= (1 << MissIndexWidth))
    else $error("wren_l2s_admit: miss buffer deeper than the requester entry field");
  end

  RingRequesterInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ring_valid_i || (32'(ring_requester_i.tile) < Tiles && 32'(ring_bit) < Bits));

  RingRequesterRemote :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ring_valid_i || ring_requester_i.tile != tile_id_i);

  LocalRequesterOwn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !local_valid_i || local_requester_i.tile == tile_id_i);

  AnswerRequesterInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !answer_valid_i || (32'(answer_requester_i.tile) < Tiles && 32'(answer_bit) < Bits));

  InsideWithinCaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(inside_q) <= Cfg.mtq_entries);

  LocalBitClear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !local_admit_o || !inside_base[local_bit]);

  for (genvar t = 0; t < Tiles; t++) begin : g_cap_check
    CapsMatchBits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      full_q[t] == ($countones(inside_q[t*Misses+:Misses]) >=
                    ((TileWidth'(t) == tile_id_i) ? LocalCap : RemoteCap)));
  end

  RingDropRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_drop |=> err_ring_o.valid && !err_ring_o.info[InfoLocal]);

  LocalDropRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    local_drop |=> err_local_o.valid && err_local_o.info[InfoLocal]);

  BothDropsRecorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_drop && local_drop |=> err_ring_o.valid && err_local_o.valid);

  // verilog_format: on

endmodule
