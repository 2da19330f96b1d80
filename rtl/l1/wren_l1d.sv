// L1 data TLB

module wren_l1d
  import wren_pkg::*;
  import wren_l1_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type lookup_req_t = wren_lookup_req_t,
    parameter type lookup_rsp_t = wren_lookup_rsp_t,
    parameter type l2_req_t = wren_l2_req_t,
    parameter type l2_rsp_t = wren_l2_rsp_t,
    parameter type l1_clean_t = wren_l1_clean_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Core lookups
    input  logic        [DataPorts-1:0] lookup_valid_i,
    output logic        [DataPorts-1:0] lookup_ready_o,
    input  lookup_req_t [DataPorts-1:0] lookup_req_i,
    output logic        [DataPorts-1:0] lookup_rsp_valid_o,
    input  logic        [DataPorts-1:0] lookup_rsp_ready_i,
    output lookup_rsp_t [DataPorts-1:0] lookup_rsp_o,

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
    input  logic                      inject_i,
    output logic                      inject_done_o,
    output wren_err_t                 err_parity_o,
    output wren_err_t                 err_retry_o,
    output logic      [DataPorts-1:0] lookup_event_o,
    output logic      [DataPorts-1:0] miss_event_o,

    // Starvation hold release
    output logic                         release_valid_o,
    output logic [       EpochWidth-1:0] release_epoch_o,
    output logic [ReleaseCountWidth-1:0] release_count_o,

    // Broadcast wanted by an answered miss whose answer may be lost
    output logic resync_o
);

  wren_l1 #(
      .Cfg         (Cfg),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t),
      .l2_req_t    (l2_req_t),
      .l2_rsp_t    (l2_rsp_t),
      .l1_clean_t  (l1_clean_t),
      .NumPorts    (DataPorts),
      .Entries     (Cfg.l1d_entries),
      .MissEntries (Cfg.l1d_miss_entries),
      .Port        (PortD)
  ) u_l1 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_ready_o    (lookup_ready_o),
      .lookup_req_i      (lookup_req_i),
      .lookup_rsp_valid_o(lookup_rsp_valid_o),
      .lookup_rsp_ready_i(lookup_rsp_ready_i),
      .lookup_rsp_o      (lookup_rsp_o),
      .miss_valid_o      (miss_valid_o),
      .miss_ready_i      (miss_ready_i),
      .miss_req_o        (miss_req_o),
      .fill_valid_i      (fill_valid_i),
      .fill_i            (fill_i),
      .issue_ok_i        (issue_ok_i),
      .tokens_used_o     (tokens_used_o),
      .token_wanted_o    (token_wanted_o),
      .token_taken_o     (token_taken_o),
      .clean_valid_i     (clean_valid_i),
      .clean_start_i     (clean_start_i),
      .clean_i           (clean_i),
      .epoch_i           (epoch_i),
      .accept_i          (accept_i),
      .tile_id_i         (tile_id_i),
      .ctrl_i            (ctrl_i),
      .inject_i          (inject_i),
      .inject_done_o     (inject_done_o),
      .err_parity_o      (err_parity_o),
      .err_retry_o       (err_retry_o),
      .lookup_event_o    (lookup_event_o),
      .miss_event_o      (miss_event_o),
      .release_valid_o   (release_valid_o),
      .release_epoch_o   (release_epoch_o),
      .release_count_o   (release_count_o),
      .resync_o          (resync_o)
  );

  // Assertions
  ReadyNeedsAccept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i || (lookup_ready_o == '0));

endmodule
