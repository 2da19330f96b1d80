// L1 TLB entry array

module wren_l1_array
  import wren_pkg::*;
  import wren_l1_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // sizes arrive through NumPorts and Entries
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NumPorts = 1,
    parameter int unsigned Entries = 32,
    localparam int unsigned IndexWidth = index_width(Entries)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lookup
    input  wren_l1_key_t [NumPorts-1:0] key_i,
    input  wren_needs_t  [NumPorts-1:0] needs_i,
    input  logic         [NumPorts-1:0] lookup_i,
    output logic         [NumPorts-1:0] hit_o,
    output wren_xlate_t  [NumPorts-1:0] xlate_o,
    output wren_check_t  [NumPorts-1:0] check_o,

    // Install
    input  logic           install_valid_i,
    input  wren_l1_entry_t install_i,
    input  logic           inject_i,
    output logic           inject_done_o,

    // Cleaning
    input logic         clean_start_i,
    input logic         clean_valid_i,
    input wren_inv_op_t clean_op_i,

    // Errors
    output wren_err_t err_parity_o
);

  localparam int unsigned EntryWidth = $bits(wren_l1_entry_t);
  localparam int unsigned XlateWidth = $bits(wren_xlate_t);
  localparam int unsigned CheckWidth = $bits(wren_check_t);
  localparam int unsigned ParityWidth = (EntryWidth + ParityGroup - 1) / ParityGroup;
  localparam int unsigned PaddedWidth = ParityWidth * ParityGroup;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (Entries + GroupSize - 1) / GroupSize;

  // Error information fields
  localparam int unsigned InfoParityBit = 8;
  localparam int unsigned InfoMultipleBit = 9;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] recent_q;
  wren_l1_entry_t [Entries-1:0] entry_q;
  logic [Entries-1:0][ParityWidth-1:0] parity_q;

  logic [Entries-1:0] parity_error;
  logic [Entries-1:0] clean_hit;
  logic [Entries-1:0] overlap;
  logic [NumPorts-1:0][Entries-1:0] match;
  logic [NumPorts-1:0][Entries-1:0][CheckWidth-1:0] check;
  logic [NumPorts-1:0] multiple;
  logic [NumPorts-1:0] selected_error;

  logic install_write;
  logic inject_now;
  logic inject_done_q;
  logic [Entries-1:0] target;
  logic [Entries-1:0] first_free;
  logic [Entries-1:0] first_stale;
  logic [Entries-1:0] first_overlap;
  logic [Entries-1:0] kill;
  logic [Entries-1:0] touched;
  logic [Entries-1:0] touched_q;
  logic [Entries-1:0] recent_next;
  logic [PaddedWidth-1:0] install_padded;
  logic [ParityWidth-1:0] install_parity;
  wren_l1_entry_t install_stored;

  logic [Entries-1:0] error_entries_q;
  logic parity_seen_q;
  logic multiple_seen_q;
  logic [Entries-1:0] error_entries;
  logic [Entries-1:0] error_first;
  logic multiple_kill;
  logic [Entries-1:0] multiple_entries;

  // Lowest set bit of a vector, one-hot
  function automatic logic [Entries-1:0] lowest(logic [Entries-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  // Index of a one-hot vector
  function automatic logic [IndexWidth-1:0] encode(logic [Entries-1:0] onehot);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int e = 0; e < Entries; e++) begin
      if (onehot[e]) index |= IndexWidth'(e);
    end
    return index;
  endfunction

  // More than one bit set, in groups of eight to keep the tree shallow
  function automatic logic several(logic [Entries-1:0] bits);
    logic [Groups*GroupSize-1:0] padded;
    logic [Groups-1:0] any;
    logic result;
    padded = (Groups * GroupSize)'(bits);
    result = 1'b0;
    for (int g = 0; g < Groups; g++) begin
      any[g] = |padded[g*GroupSize+:GroupSize];
      for (int i = 0; i < GroupSize; i++) begin
        for (int j = i + 1; j < GroupSize; j++) begin
          result |= padded[g*GroupSize+i] & padded[g*GroupSize+j];
        end
      end
    end
    for (int g = 0; g < Groups; g++) begin
      for (int h = g + 1; h < Groups; h++) begin
        result |= any[g] & any[h];
      end
    end
    return result;
  endfunction

  // Check every entry beside its match lines
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic [PaddedWidth-1:0] padded;
    logic [ParityWidth-1:0] computed;

    // Recompute stored parity
    assign padded = PaddedWidth'(entry_q[e]);
    for (genvar g = 0; g < ParityWidth; g++) begin : g_group
      wren_parity #(
          .Width(ParityGroup)
      ) u_parity (
          .data_i  (padded[g*ParityGroup+:ParityGroup]),
          .parity_o(computed[g])
      );
    end
    assign parity_error[e] = valid_q[e] && (computed != parity_q[e]);

    // Match and check per port
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign match[p][e] = valid_q[e] && entry_hit(entry_q[e], key_i[p]);
      assign check[p][e] = perm_check(entry_q[e].xlate, needs_i[p]);
    end

    // Match cleaning and install operands
    assign clean_hit[e] = valid_q[e] && clean_entry_hit(entry_q[e], clean_op_i);
    assign overlap[e]   = valid_q[e] && entry_overlap(entry_q[e], install_i);
  end

  // Select translation, parity and permission with one match vector
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [XlateWidth-1:0] xlate_bits;
      logic [CheckWidth-1:0] check_bits;
      xlate_bits = '0;
      check_bits = '0;
      selected_error[p] = 1'b0;
      for (int e = 0; e < Entries; e++) begin
        xlate_bits |= {XlateWidth{match[p][e]}} & entry_q[e].xlate;
        check_bits |= {CheckWidth{match[p][e]}} & check[p][e];
        selected_error[p] |= match[p][e] & parity_error[e];
      end
      multiple[p] = several(match[p]);
      xlate_o[p] = wren_xlate_t'(xlate_bits);
      check_o[p] = wren_check_t'(check_bits);
      hit_o[p] = (match[p] != '0) && !multiple[p] && !selected_error[p];
    end
  end

  // Choose the install target
  assign first_overlap = lowest(overlap);
  assign first_free = lowest(~valid_q);
  assign first_stale = lowest(~recent_q);

  always_comb begin
    if (overlap != '0) begin
      target = first_overlap;
    end else if (valid_q != '1) begin
      target = first_free;
    end else if (recent_q != '1) begin
      target = first_stale;
    end else begin
      target = Entries'(1);
    end
  end

  // Cleaning has priority over an install
  assign install_write = install_valid_i && !clean_valid_i;
  assign inject_now = install_write && inject_i && !inject_done_q;

  // Encode parity, then flip one stored bit when injecting
  assign install_padded = PaddedWidth'(install_i);
  for (genvar g = 0; g < ParityWidth; g++) begin : g_install_parity
    wren_parity #(
        .Width(ParityGroup)
    ) u_parity (
        .data_i  (install_padded[g*ParityGroup+:ParityGroup]),
        .parity_o(install_parity[g])
    );
  end
  always_comb begin
    install_stored = install_i;
    if (inject_now) install_stored.xlate.ppn[0] = !install_i.xlate.ppn[0];
  end

  // Clear corrupted, fenced, duplicated and overlapped entries
  always_comb begin
    multiple_kill = 1'b0;
    multiple_entries = '0;
    kill = parity_error;
    if (clean_start_i) kill |= clean_hit;
    for (int p = 0; p < NumPorts; p++) begin
      if (lookup_i[p] && multiple[p]) begin
        kill |= match[p];
        multiple_entries |= match[p];
        multiple_kill = 1'b1;
      end
    end
    if (install_write) kill |= overlap;
  end

  // Collect the entries used this cycle
  always_comb begin
    touched = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (lookup_i[p] && hit_o[p]) touched |= match[p];
    end
    if (install_write) touched |= target;
  end

  // Mark them a cycle later, off the hit path, and restart when every bit is set
  always_comb begin
    recent_next = recent_q | touched_q;
    if (recent_next == '1) recent_next = touched_q;
  end

  // Update valid and recent bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      recent_q <= '0;
      touched_q <= '0;
      inject_done_q <= 1'b0;
    end else begin
      valid_q <= (valid_q & ~kill) | (install_write ? target : '0);
      recent_q <= recent_next;
      touched_q <= touched;
      inject_done_q <= inject_now;
    end
  end

  // Write the entry
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (install_write && target[e]) begin
        entry_q[e]  <= install_stored;
        parity_q[e] <= install_parity;
      end
    end
  end

  assign inject_done_o = inject_done_q;

  // Report parity and multiple-match events, encoded a cycle after detection
  assign error_entries = parity_error | multiple_entries;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_entries_q <= '0;
      parity_seen_q   <= 1'b0;
      multiple_seen_q <= 1'b0;
    end else begin
      error_entries_q <= error_entries;
      parity_seen_q   <= parity_error != '0;
      multiple_seen_q <= multiple_kill;
    end
  end

  assign error_first = lowest(error_entries_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_parity_o <= '0;
    end else begin
      err_parity_o.valid <= parity_seen_q || multiple_seen_q;
      err_parity_o.severity <= SevCorrected;
      err_parity_o.info <= '0;
      err_parity_o.info[IndexWidth-1:0] <= encode(error_first);
      err_parity_o.info[InfoParityBit] <= parity_seen_q;
      err_parity_o.info[InfoMultipleBit] <= multiple_seen_q;
    end
  end

  // Assertions
  TargetOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !install_write || ($countones(
      target
  ) == 1));

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    HitIsSingle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !hit_o[p] || ($countones(
        match[p]
    ) == 1));
  end

  InjectOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inject_done_q && inject_now));

  CorruptEntryCleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & $past(
      parity_error & ~(install_write ? target : '0)
  )) == '0);

endmodule
