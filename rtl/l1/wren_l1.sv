// L1 TLB core

module wren_l1
  import wren_pkg::*;
  import wren_l1_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type lookup_req_t = wren_lookup_req_t,
    parameter type lookup_rsp_t = wren_lookup_rsp_t,
    parameter type l2_req_t = wren_l2_req_t,
    parameter type l2_rsp_t = wren_l2_rsp_t,
    parameter type l1_clean_t = wren_l1_clean_t,
    parameter int unsigned NumPorts = 1,
    parameter int unsigned Entries = Cfg.l1i_entries,
    parameter int unsigned MissEntries = Cfg.l1i_miss_entries,
    parameter wren_port_e Port = PortI
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Core lookups
    input  logic        [NumPorts-1:0] lookup_valid_i,
    output logic        [NumPorts-1:0] lookup_ready_o,
    input  lookup_req_t [NumPorts-1:0] lookup_req_i,
    output logic        [NumPorts-1:0] lookup_rsp_valid_o,
    input  logic        [NumPorts-1:0] lookup_rsp_ready_i,
    output lookup_rsp_t [NumPorts-1:0] lookup_rsp_o,

    // Misses and fills
    output logic    miss_valid_o,
    input  logic    miss_ready_i,
    output l2_req_t miss_req_o,
    input  logic    fill_valid_i,
    input  l2_rsp_t fill_i,

    // Admission tokens per home tile
    input  logic [Cfg.num_tiles-1:0]                      issue_ok_i,
    output logic [Cfg.num_tiles-1:0][TokenCountWidth-1:0] tokens_used_o,
    output logic [Cfg.num_tiles-1:0]                      token_wanted_o,
    output logic [Cfg.num_tiles-1:0]                      token_taken_o,

    // Cleaning window
    input logic      clean_valid_i,
    input logic      clean_start_i,
    input l1_clean_t clean_i,

    // Tile-wide
    input logic       [EpochWidth-1:0] epoch_i,
    input logic                        accept_i,
    input logic       [ TileWidth-1:0] tile_id_i,
    input wren_ctrl_t                  ctrl_i,

    // Injection, errors and events
    input  logic                     inject_i,
    output logic                     inject_done_o,
    output wren_err_t                err_parity_o,
    output wren_err_t                err_retry_o,
    output logic      [NumPorts-1:0] lookup_event_o,
    output logic      [NumPorts-1:0] miss_event_o,

    // Starvation hold release
    output logic                         release_valid_o,
    output logic [       EpochWidth-1:0] release_epoch_o,
    output logic [ReleaseCountWidth-1:0] release_count_o,

    // Broadcast wanted by an answered miss whose answer may be lost
    output logic resync_o
);

  // Decoded lookups
  wren_l1_miss_t [NumPorts-1:0] decoded;
  wren_l1_key_t [NumPorts-1:0] key;
  logic [NumPorts-1:0] bare;
  logic [NumPorts-1:0][PpnWidth-1:0] bare_ppn;
  wren_fault_e [NumPorts-1:0] address_fault;
  logic [NumPorts-1:0][GpaWidth-1:0] address_gpa;
  wren_needs_t [NumPorts-1:0] needs;

  // Array results
  logic [NumPorts-1:0] hit;
  wren_xlate_t [NumPorts-1:0] xlate;
  wren_check_t [NumPorts-1:0] check;

  // Lookup outcome
  logic [NumPorts-1:0] accepted;
  logic [NumPorts-1:0] answered;
  logic [NumPorts-1:0] missed;
  lookup_rsp_t [NumPorts-1:0] hit_rsp;

  // Response registers
  logic active_q;
  logic [NumPorts-1:0] rsp_valid_q;
  lookup_rsp_t [NumPorts-1:0] rsp_q;
  logic [NumPorts-1:0] rsp_free;
  logic [NumPorts-1:0] rsp_load;
  logic [NumPorts-1:0] answer_direct;
  logic [NumPorts-1:0] answer_load;

  // Miss stage
  logic [NumPorts-1:0] miss_stage_valid_q;
  wren_l1_miss_t [NumPorts-1:0] miss_stage_q;
  logic miss_space;
  logic [NumPorts-1:0] answer_valid;
  lookup_rsp_t [NumPorts-1:0] answer;
  logic [NumPorts-1:0] answer_take;

  // Install
  logic install_valid;
  wren_l1_entry_t install;

  // Decode every port
  for (genvar p = 0; p < NumPorts; p++) begin : g_decode
    wren_l1_decode #(
        .Cfg         (Cfg),
        .lookup_req_t(lookup_req_t)
    ) u_decode (
        .req_i     (lookup_req_i[p]),
        .miss_o    (decoded[p]),
        .key_o     (key[p]),
        .bare_o    (bare[p]),
        .bare_ppn_o(bare_ppn[p]),
        .fault_o   (address_fault[p]),
        .gpa_o     (address_gpa[p])
    );
    assign needs[p] = decoded[p].needs;
  end

  // Hold lookups off until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Accept a lookup only when its answer has room
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rsp_free[p] = !rsp_valid_q[p] || lookup_rsp_ready_i[p];
      lookup_ready_o[p] = active_q && accept_i && !clean_start_i && !answer_valid[p] && rsp_free[p]
          && miss_space;
    end
  end

  assign accepted = lookup_valid_i & lookup_ready_o;

  wren_l1_array #(
      .Cfg     (Cfg),
      .NumPorts(NumPorts),
      .Entries (Entries)
  ) u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .key_i          (key),
      .needs_i        (needs),
      .lookup_i       (accepted),
      .hit_o          (hit),
      .xlate_o        (xlate),
      .check_o        (check),
      .install_valid_i(install_valid),
      .install_i      (install),
      .inject_i       (inject_i),
      .inject_done_o  (inject_done_o),
      .clean_start_i  (clean_start_i),
      .clean_valid_i  (clean_valid_i),
      .clean_op_i     (clean_i.op),
      .err_parity_o   (err_parity_o)
  );

  // Decide hit, fault or miss
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      hit_rsp[p] = '0;
      hit_rsp[p].tag = lookup_req_i[p].tag;
      hit_rsp[p].size = Size4K;
      answered[p] = 1'b1;
      if (address_fault[p] != FaultNone) begin
        hit_rsp[p].fault = address_fault[p];
        hit_rsp[p].gpa   = address_gpa[p];
      end else if (bare[p]) begin
        hit_rsp[p].ppn = bare_ppn[p];
      end else if (hit[p] && !check[p].s1_ok) begin
        hit_rsp[p].fault = FaultPage;
      end else if (hit[p] && check[p].s2_ok && check[p].dirty_ok) begin
        hit_rsp[p].ppn  = page_ppn(xlate[p].ppn, xlate[p].size, key[p].vpn);
        hit_rsp[p].size = xlate[p].size;
        hit_rsp[p].pbmt = xlate[p].pbmt;
      end else begin
        answered[p] = 1'b0;
      end
    end
  end

  assign missed = accepted & ~answered;

  // Hand an answer to the core past an empty response register, and hold it there only when
  // the core stalls. Lookups are held while an answer waits, so the two never collide.
  assign answer_take = answer_valid & rsp_free;
  assign answer_direct = answer_valid & ~rsp_valid_q & lookup_rsp_ready_i;
  assign answer_load = answer_take & ~answer_direct;
  assign rsp_load = (accepted & answered) | answer_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (rsp_load[p]) begin
          rsp_valid_q[p] <= 1'b1;
        end else if (lookup_rsp_ready_i[p]) begin
          rsp_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rsp_load[p]) rsp_q[p] <= answer_valid[p] ? answer[p] : hit_rsp[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      lookup_rsp_valid_o[p] = rsp_valid_q[p] || answer_valid[p];
      lookup_rsp_o[p] = rsp_valid_q[p] ? rsp_q[p] : answer[p];
    end
  end

  // Pass misses to the miss buffer a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_stage_valid_q <= '0;
      lookup_event_o <= '0;
      miss_event_o <= '0;
    end else begin
      miss_stage_valid_q <= missed;
      lookup_event_o <= accepted;
      miss_event_o <= missed;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (missed[p]) miss_stage_q[p] <= decoded[p];
    end
  end

  wren_l1_miss #(
      .Cfg         (Cfg),
      .lookup_rsp_t(lookup_rsp_t),
      .l2_req_t    (l2_req_t),
      .l2_rsp_t    (l2_rsp_t),
      .l1_clean_t  (l1_clean_t),
      .NumPorts    (NumPorts),
      .Entries     (MissEntries),
      .Port        (Port)
  ) u_miss (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .probe_i        (decoded),
      .alloc_valid_i  (miss_stage_valid_q),
      .alloc_i        (miss_stage_q),
      .space_o        (miss_space),
      .answer_valid_o (answer_valid),
      .answer_o       (answer),
      .answer_take_i  (answer_take),
      .install_valid_o(install_valid),
      .install_o      (install),
      .miss_valid_o   (miss_valid_o),
      .miss_ready_i   (miss_ready_i),
      .miss_req_o     (miss_req_o),
      .fill_valid_i   (fill_valid_i),
      .fill_i         (fill_i),
      .issue_ok_i     (issue_ok_i),
      .tokens_used_o  (tokens_used_o),
      .token_wanted_o (token_wanted_o),
      .token_taken_o  (token_taken_o),
      .clean_valid_i  (clean_valid_i),
      .clean_i        (clean_i),
      .epoch_i        (epoch_i),
      .tile_id_i      (tile_id_i),
      .ctrl_i         (ctrl_i),
      .release_valid_o(release_valid_o),
      .release_epoch_o(release_epoch_o),
      .release_count_o(release_count_o),
      .resync_o       (resync_o),
      .err_retry_o    (err_retry_o)
  );

  // Assertions
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    ResponseHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
        lookup_rsp_valid_o[p] && !lookup_rsp_ready_i[p]
    ) || (lookup_rsp_valid_o[p] && (lookup_rsp_o[p] == $past(
        lookup_rsp_o[p]
    ))));

    NoLookupWithoutAccept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i || !lookup_ready_o[p]);

    NoLookupWhileAnswering :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(accepted[p] && answer_take[p]));

    NoLookupAtCleanStart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(clean_start_i && accepted[p]));
  end

  CleanStartInWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clean_start_i || clean_valid_i);

endmodule
