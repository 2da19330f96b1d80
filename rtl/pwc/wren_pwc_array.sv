// Walk cache array of one stage

module wren_pwc_array
  import wren_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // sizes arrive through Entries
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Entries = 64,
    parameter wren_pwc_stage_e Stage = PwcStageS,
    parameter type entry_t = wren_pwc_entry_t,
    parameter type req_t = wren_pwc_req_t,
    parameter type fill_t = wren_pwc_fill_t,
    parameter type inv_t = wren_inv_op_t,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   lookup_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // walker and stage are used by wren_pwc
    input  req_t                   lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   hit_o,
    output logic                   global_o,
    output logic  [LevelWidth-1:0] level_o,
    output logic  [  PpnWidth-1:0] ppn_o,
    input  logic                   fill_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // stage is used by wren_pwc
    input  fill_t                  fill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   fill_write_o,
    output logic                   live_o,
    input  logic                   inject_i,
    input  logic                   inv_valid_i,
    input  inv_t                   inv_i,
    output logic                   bad_o,
    input  logic                   report_ready_i,
    output logic                   parity_error_o,
    output logic  [IndexWidth-1:0] parity_index_o
);

  localparam int unsigned NumLevels = 1 << LevelWidth;

  // Lowest set bit, by a log-depth prefix OR
  function automatic logic [Entries-1:0] lowest_one(logic [Entries-1:0] vector);
    logic [Entries-1:0] below;
    below = vector << 1;
    for (int unsigned span = 1; span < Entries; span = span * 2) begin
      below = below | (below << span);
    end
    return vector & ~below;
  endfunction

  function automatic logic [IndexWidth-1:0] index_of(logic [Entries-1:0] onehot);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (onehot[entry]) begin
        index = index | IndexWidth'(entry);
      end
    end
    return index;
  endfunction

  // Whether an invalidation clears a fill
  /* verilator lint_off UNUSEDSIGNAL */  // the table and root do not take part
  function automatic logic fill_cleared(entry_t fill, logic inv_valid, inv_t op);
    logic addr_ok;
    logic asid_ok;
    logic vmid_ok;
    logic cleared;
    addr_ok = !op.use_addr || ((fill.vpn ^ op.vpn) & pwc_tag_mask(fill.level)) == '0;
    asid_ok = !op.use_id || (!fill.global_map && fill.asid == op.asid);
    vmid_ok = fill.vmid == op.vmid;
    cleared = 1'b0;
    if (inv_valid && op.full) begin
      cleared = 1'b1;
    end else if (inv_valid) begin
      unique case (op.kind)
        FenceSfenceVma: begin
          cleared = Stage == PwcStageS && !fill.guest && addr_ok && asid_ok;
        end
        FenceHfenceVvma: begin
          cleared = Stage == PwcStageS && fill.guest && vmid_ok && addr_ok && asid_ok;
        end
        FenceHfenceGvma: begin
          cleared = (Stage == PwcStageG || fill.guest) && (!op.use_id || vmid_ok);
        end
        default: begin
          cleared = 1'b0;
        end
      endcase
    end
    return cleared;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic lookup_valid_q;
  req_t lookup_q;
  logic fill_valid_q;
  entry_t fill_entry_q;
  logic fill_parity_q;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] recent_q;
  entry_t [Entries-1:0] entry_q;

  logic [Entries-1:0] entry_bad;
  logic [Entries-1:0] lookup_match;
  logic [Entries-1:0] lookup_hit;
  logic [Entries-1:0] bad_valid;
  logic [Entries-1:0] report_slot;
  logic report;
  logic [Entries-1:0] live;
  logic [Entries-1:0] inject_slot;
  logic [NumLevels-1:0] level_hit;
  logic [Entries-1:0] deepest_hit;
  logic [Entries-1:0] chosen;
  entry_t chosen_entry;
  logic [Entries-1:0] inv_match;
  logic inv_all;

  entry_t fill_entry;
  entry_t stored_entry;
  logic fill_parity;
  logic [Entries-1:0] fill_same;
  logic [Entries-1:0] fill_slot;
  logic fill_write;
  logic fill_cancelled;

  logic [Entries-1:0] chosen_q;
  logic [Entries-1:0] recent_hit;
  logic [Entries-1:0] recent_used;
  logic [Entries-1:0] touched;
  logic [Entries-1:0] recent_next;

  // Build the fill entry
  always_comb begin
    fill_entry.mode = fill_i.mode;
    fill_entry.guest = fill_i.guest;
    fill_entry.global_map = fill_i.global_map;
    fill_entry.level = fill_i.level;
    fill_entry.vpn = fill_i.vpn & pwc_tag_mask(fill_i.level);
    fill_entry.asid = (Stage == PwcStageS && !fill_i.global_map) ? fill_i.asid : '0;
    fill_entry.vmid = (Stage == PwcStageG || fill_i.guest) ? fill_i.vmid : '0;
    fill_entry.root = fill_i.root;
    fill_entry.ppn = fill_i.ppn;
  end

  // Encode the fill's parity
  wren_parity #(
      .Width($bits(entry_t))
  ) u_fill_parity (
      .data_i  (fill_entry),
      .parity_o(fill_parity)
  );

  // Register the lookup and the fill
  // A fill that this cycle's invalidation clears is not registered, because the invalidation
  // has passed the entries by the time the fill is written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      fill_valid_q   <= 1'b0;
    end else begin
      lookup_valid_q <= lookup_valid_i;
      fill_valid_q   <= fill_valid_i && !fill_cleared(fill_entry, inv_valid_i, inv_i);
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_q <= lookup_i;
    fill_entry_q <= fill_entry;
    fill_parity_q <= fill_parity;
  end

  // Hold, check and match every entry
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    wren_pwc_entry #(
        .Stage  (Stage),
        .entry_t(entry_t),
        .req_t  (req_t),
        .inv_t  (inv_t)
    ) u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(valid_q[entry]),
        .write_i(fill_write && fill_slot[entry]),
        .write_entry_i(stored_entry),
        .write_parity_i(fill_parity_q),
        .flip_i(inject_slot[entry]),
        .lookup_i(lookup_q),
        .inv_valid_i(inv_valid_i),
        .inv_all_i(inv_all),
        .inv_i(inv_i),
        .fill_entry_i(fill_entry_q),
        .entry_o(entry_q[entry]),
        .bad_o(entry_bad[entry]),
        .lookup_match_o(lookup_match[entry]),
        .inv_match_o(inv_match[entry]),
        .fill_same_o(fill_same[entry])
    );
  end

  // Report and drop one bad entry a cycle, whether or not a lookup reads it
  assign bad_valid = valid_q & entry_bad;
  assign report_slot = lowest_one(bad_valid);
  assign bad_o = bad_valid != '0;
  assign report = bad_o && report_ready_i;

  // Skip bad and invalidated entries, then keep the deepest level
  assign lookup_hit = lookup_match & ~entry_bad & ~inv_match;

  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      level_hit[level] = 1'b0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        level_hit[level] |= lookup_hit[entry] && 32'(entry_q[entry].level) == level;
      end
    end
    deepest_hit = '0;
    for (int level = NumLevels - 1; level >= 0; level--) begin
      if (level_hit[level]) begin
        deepest_hit = '0;
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          deepest_hit[entry] = lookup_hit[entry] && 32'(entry_q[entry].level) == level;
        end
      end
    end
  end

  // Select the chosen entry with a one-hot AND-OR
  assign chosen = lowest_one(deepest_hit);

  always_comb begin
    chosen_entry = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      chosen_entry = chosen_entry | (chosen[entry] ? entry_q[entry] : '0);
    end
  end

  // Register the lookup result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o <= 1'b0;
      parity_error_o <= 1'b0;
    end else begin
      hit_o <= lookup_valid_q && (chosen != '0);
      parity_error_o <= report;
    end
  end

  always_ff @(posedge clk_i) begin
    global_o <= chosen_entry.global_map;
    level_o <= chosen_entry.level;
    ppn_o <= chosen_entry.ppn;
    parity_index_o <= index_of(report_slot);
  end

  // Clear every entry on a full invalidation
  assign inv_all = inv_valid_i && inv_i.full;

  // Mark the written fill in bit 0 of its table for an armed injection
  always_comb begin
    stored_entry = fill_entry_q;
    stored_entry.ppn[0] = fill_entry_q.ppn[0] ^ inject_i;
  end

  // A fill that the same cycle's invalidation would clear is dropped
  assign fill_cancelled = fill_cleared(fill_entry_q, inv_valid_i, inv_i);

  // Find a duplicate, else an invalid entry, else the least recent
  always_comb begin
    if (fill_same != '0) begin
      fill_slot = lowest_one(fill_same);
    end else if (valid_q != '1) begin
      fill_slot = lowest_one(~valid_q);
    end else if (recent_used != '1) begin
      fill_slot = lowest_one(~recent_used);
    end else if (recent_hit != '1) begin
      fill_slot = lowest_one(~recent_hit);
    end else begin
      fill_slot = Entries'(1);
    end
  end

  assign fill_write = fill_valid_q && !fill_cancelled;
  assign fill_write_o = fill_write;

  // Without a fill, inject into a good entry that stays valid this cycle
  assign live = valid_q & ~entry_bad & ~inv_match;
  assign live_o = live != '0;
  assign inject_slot = (inject_i && !fill_write) ? lowest_one(live) : '0;

  // Update valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~inv_match & ~(report ? report_slot : '0))
          | (fill_write ? fill_slot : '0);
    end
  end

  // Age entries, clearing the history once every entry is recent
  // The last lookup's hit counts as recent before it reaches recent_q.
  assign recent_hit = hit_o ? chosen_q : '0;
  assign recent_used = recent_q | recent_hit;
  assign touched = recent_hit | (fill_write ? fill_slot : '0);
  assign recent_next = recent_q | touched;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
      chosen_q <= '0;
    end else begin
      if (recent_next != '1) begin
        recent_q <= recent_next;
      end else if (touched != '1) begin
        recent_q <= touched;
      end else begin
        recent_q <= fill_slot;
      end
      chosen_q <= lookup_valid_q ? chosen : '0;
    end
  end

  // Assertions
  // verilog_format: off
  ChosenOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(chosen) <= 1);

  FillSlotOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_valid_q || ($countones(fill_slot) == 1));

  NoDuplicateEntries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(fill_same) <= 1);

  InjectLandsOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !inject_i || fill_write || ($countones(inject_slot) == 1));

  HitOnlyAfterLookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hit_o || $past(lookup_valid_q));
  // verilog_format: on

endmodule
