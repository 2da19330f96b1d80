// Walk caches

module wren_pwc
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type req_t = wren_pwc_req_t,
    parameter type rsp_t = wren_pwc_rsp_t,
    parameter type fill_t = wren_pwc_fill_t,
    parameter type inv_t = wren_inv_op_t
) (
    input  logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  req_t      req_i,
    output logic      rsp_valid_o,
    output rsp_t      rsp_o,
    input  logic      fill_valid_i,
    output logic      fill_ready_o,
    input  fill_t     fill_i,
    input  logic      inv_valid_i,
    input  inv_t      inv_i,
    output logic      inv_done_o,
    input  logic      inject_i,
    output logic      inject_done_o,
    output wren_err_t err_parity_o,
    output logic      hit_s_event_o,
    output logic      hit_g_event_o
);

  localparam int unsigned SEntries = Cfg.pwc_s_entries;
  localparam int unsigned GEntries = Cfg.pwc_g_entries;
  localparam int unsigned SIndexWidth = (SEntries > 1) ? $clog2(SEntries) : 1;
  localparam int unsigned GIndexWidth = (GEntries > 1) ? $clog2(GEntries) : 1;

  // Parity event information
  typedef struct packed {
    logic [ErrInfoWidth-9:0] reserved;
    wren_pwc_stage_e stage;
    logic [6:0] index;
  } err_info_t;

  logic lookup_s;
  logic lookup_g;
  logic fill_s;
  logic fill_g;
  logic corrupt;
  logic inject_armed;
  logic inject_s;
  logic inject_g;
  logic inject_used_q;

  logic s_hit;
  logic s_global;
  logic [LevelWidth-1:0] s_level;
  logic [PpnWidth-1:0] s_ppn;
  logic s_fill_write;
  logic s_live;
  logic s_bad;
  logic s_parity_error;
  logic [SIndexWidth-1:0] s_parity_index;
  logic g_hit;
  logic g_global;
  logic [LevelWidth-1:0] g_level;
  logic [PpnWidth-1:0] g_ppn;
  logic g_fill_write;
  logic g_live;
  logic g_bad;
  logic g_parity_error;
  logic [GIndexWidth-1:0] g_parity_index;

  logic req_valid_q;
  logic [WalkerIndexWidth-1:0] req_walker_q;
  wren_pwc_stage_e req_stage_q;
  logic rsp_valid_q;
  logic [WalkerIndexWidth-1:0] walker_q;
  wren_pwc_stage_e stage_q;

  // Steer by stage
  assign req_ready_o = 1'b1;
  assign fill_ready_o = 1'b1;
  assign lookup_s = req_valid_i && req_i.stage == PwcStageS;
  assign lookup_g = req_valid_i && req_i.stage == PwcStageG;
  assign fill_s = fill_valid_i && fill_i.stage == PwcStageS;
  assign fill_g = fill_valid_i && fill_i.stage == PwcStageG;

  // Corrupt the next written fill, else a good entry, once per armed injection
  // A fill cancelled by the same cycle's invalidation is skipped, since its fault would be lost.
  assign inject_armed = inject_i && !inject_used_q;
  assign inject_s = inject_armed && (s_fill_write || (!g_fill_write && s_live));
  assign inject_g = inject_armed && !inject_s && (g_fill_write || g_live);
  assign corrupt = inject_s || inject_g;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_used_q <= 1'b0;
      inject_done_o <= 1'b0;
    end else begin
      inject_used_q <= inject_i && (inject_used_q || corrupt);
      inject_done_o <= corrupt;
    end
  end

  wren_pwc_array #(
      .Cfg(Cfg),
      .Entries(SEntries),
      .Stage(PwcStageS),
      .req_t(req_t),
      .fill_t(fill_t),
      .inv_t(inv_t)
  ) u_stage_s (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_valid_i(lookup_s),
      .lookup_i(req_i),
      .hit_o(s_hit),
      .global_o(s_global),
      .level_o(s_level),
      .ppn_o(s_ppn),
      .fill_valid_i(fill_s),
      .fill_i(fill_i),
      .fill_write_o(s_fill_write),
      .live_o(s_live),
      .inject_i(inject_s),
      .inv_valid_i(inv_valid_i),
      .inv_i(inv_i),
      .bad_o(s_bad),
      .report_ready_i(1'b1),
      .parity_error_o(s_parity_error),
      .parity_index_o(s_parity_index)
  );

  wren_pwc_array #(
      .Cfg(Cfg),
      .Entries(GEntries),
      .Stage(PwcStageG),
      .req_t(req_t),
      .fill_t(fill_t),
      .inv_t(inv_t)
  ) u_stage_g (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_valid_i(lookup_g),
      .lookup_i(req_i),
      .hit_o(g_hit),
      .global_o(g_global),
      .level_o(g_level),
      .ppn_o(g_ppn),
      .fill_valid_i(fill_g),
      .fill_i(fill_i),
      .fill_write_o(g_fill_write),
      .live_o(g_live),
      .inject_i(inject_g),
      .inv_valid_i(inv_valid_i),
      .inv_i(inv_i),
      .bad_o(g_bad),
      .report_ready_i(!s_bad),
      .parity_error_o(g_parity_error),
      .parity_index_o(g_parity_index)
  );

  // Carry the request tag beside the registered request and the array results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      inv_done_o  <= 1'b0;
    end else begin
      req_valid_q <= req_valid_i;
      rsp_valid_q <= req_valid_q;
      inv_done_o  <= inv_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_walker_q <= req_i.walker;
    req_stage_q <= req_i.stage;
    walker_q <= req_walker_q;
    stage_q <= req_stage_q;
  end

  // Answer from the array of the request's stage
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o.walker = walker_q;
  assign rsp_o.hit = (stage_q == PwcStageS) ? s_hit : g_hit;
  assign rsp_o.global_map = (stage_q == PwcStageS) ? s_global : g_global;
  assign rsp_o.level = (stage_q == PwcStageS) ? s_level : g_level;
  assign rsp_o.ppn = (stage_q == PwcStageS) ? s_ppn : g_ppn;
  assign hit_s_event_o = s_hit;
  assign hit_g_event_o = g_hit;

  // Report a parity error from either array, the G-stage array when the other has none
  always_comb begin
    err_parity_o.valid = s_parity_error || g_parity_error;
    err_parity_o.severity = SevCorrected;
    err_parity_o.info = ErrInfoWidth'(err_info_t
'{
        reserved: '0,
        stage: s_parity_error ? PwcStageS : PwcStageG,
        index: s_parity_error ? 7'(s_parity_index) : 7'(g_parity_index)
    }
    );
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (SEntries >= 1 && SEntries <= 128 && GEntries >= 1 && GEntries <= 128)
    else $error("wren_pwc: entry counts out of range");
  end

  OneArrayAnswers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s_hit && g_hit));

  OneParityEvent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s_parity_error && g_parity_error));

  ResponseOnlyAfterRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s_hit || g_hit) || rsp_valid_o);

  BadEntryReported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (s_bad || g_bad) |=> err_parity_o.valid);

  InjectDoneOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inject_done_o && !inject_i && $past(inject_done_o)));

  FillLevelInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_valid_i || (fill_i.mode != ModeBare));
  // verilog_format: on

endmodule
