// Register map

package wren_regs_pkg;
  import wren_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // each module uses its own part of the map

  // APB4 port widths
  localparam int unsigned RegAddrWidth = 12;
  localparam int unsigned RegDataWidth = 32;
  localparam int unsigned RegStrbWidth = RegDataWidth / 8;
  localparam int unsigned RegIndexWidth = 5;

  // Configuration field widths
  localparam int unsigned CountFieldWidth = 8;
  localparam int unsigned TilesFieldWidth = 4;
  localparam int unsigned SetsFieldWidth = 16;

  // Identification values
  localparam logic [15:0] IdIdent = 16'h5752;
  localparam logic [7:0] IdMajor = 8'd1;
  localparam logic [7:0] IdMinor = 8'd0;

  // Register offsets
  localparam logic [RegAddrWidth-1:0] RegId = 12'h000;
  localparam logic [RegAddrWidth-1:0] RegConfig0 = 12'h004;
  localparam logic [RegAddrWidth-1:0] RegConfig1 = 12'h008;
  localparam logic [RegAddrWidth-1:0] RegConfig2 = 12'h00c;
  localparam logic [RegAddrWidth-1:0] RegMissCtrl = 12'h040;
  localparam logic [RegAddrWidth-1:0] RegSdnCtrl = 12'h044;
  localparam logic [RegAddrWidth-1:0] RegWalkCtrl = 12'h048;
  localparam logic [RegAddrWidth-1:0] RegEnable = 12'h04c;
  localparam logic [RegAddrWidth-1:0] RegFabricCtrl = 12'h050;
  localparam logic [RegAddrWidth-1:0] RegRasStatus = 12'h080;
  localparam logic [RegAddrWidth-1:0] RegRasIrqEnable = 12'h084;
  localparam logic [RegAddrWidth-1:0] RegRasInject = 12'h088;

  // Record and counter blocks, two words per entry
  localparam logic [RegAddrWidth-1:0] RegRecBase = 12'h100;
  localparam logic [RegAddrWidth-1:0] RegCntBase = 12'h200;
  localparam int unsigned EntryStride = 8;
  localparam int unsigned EntryStrideBits = 3;
  localparam logic [RegAddrWidth-1:0] RecStatusWord = 12'h0;
  localparam logic [RegAddrWidth-1:0] RecInfoWord = 12'h4;
  localparam logic [RegAddrWidth-1:0] CntLowWord = 12'h0;
  localparam logic [RegAddrWidth-1:0] CntHighWord = 12'h4;

  // Error records
  localparam int unsigned NumSeverities = 1 << $bits(wren_severity_e);
  localparam int unsigned ErrCountWidth = 16;

  typedef struct packed {
    logic valid;
    wren_severity_e severity;
    logic overflow;
    logic [ErrCountWidth-1:0] count;
    logic [ErrInfoWidth-1:0] info;
  } wren_err_rec_t;

  // Event counters
  localparam int unsigned CounterWidth = 64;
  localparam int unsigned NumCounters = 17;

  typedef enum logic [RegIndexWidth-1:0] {
    CntLookupI    = 5'd0,
    CntLookupD0   = 5'd1,
    CntLookupD1   = 5'd2,
    CntMissI      = 5'd3,
    CntMissD0     = 5'd4,
    CntMissD1     = 5'd5,
    CntL2Hit      = 5'd6,
    CntL2Miss     = 5'd7,
    CntWalk       = 5'd8,
    CntWalkCycles = 5'd9,
    CntPwcHitS    = 5'd10,
    CntPwcHitG    = 5'd11,
    CntMerge      = 5'd12,
    CntAdUpdate   = 5'd13,
    CntExclFail   = 5'd14,
    CntShootdown  = 5'd15,
    CntRetransmit = 5'd16
  } wren_counter_e;

  // Register layouts
  typedef struct packed {
    logic [15:0] ident;
    logic [7:0]  major;
    logic [7:0]  minor;
  } wren_id_reg_t;

  typedef struct packed {
    logic [CountFieldWidth-1:0] mtq_entries;
    logic [CountFieldWidth-1:0] l1d_entries;
    logic [CountFieldWidth-1:0] l1i_entries;
    logic [TilesFieldWidth-1:0] num_tiles;
    logic [RegDataWidth-3*CountFieldWidth-TilesFieldWidth-TileWidth-1:0] reserved;
    logic [TileWidth-1:0] tile_id;
  } wren_config0_reg_t;

  typedef struct packed {
    logic [CountFieldWidth-1:0] walkers;
    logic [CountFieldWidth-1:0] l2_ways;
    logic [SetsFieldWidth-1:0]  l2_sets;
  } wren_config1_reg_t;

  typedef struct packed {
    logic [CountFieldWidth-1:0] l1d_miss_entries;
    logic [CountFieldWidth-1:0] l1i_miss_entries;
    logic [CountFieldWidth-1:0] pwc_g_entries;
    logic [CountFieldWidth-1:0] pwc_s_entries;
  } wren_config2_reg_t;

  typedef struct packed {
    logic [RegDataWidth-RetryWidth-TimeoutWidth-1:0] reserved;
    logic [RetryWidth-1:0] retries;
    logic [TimeoutWidth-1:0] timeout;
  } wren_timeout_reg_t;

  typedef struct packed {
    logic [RegDataWidth-RetryWidth-1:0] reserved;
    logic [RetryWidth-1:0] restart_limit;
  } wren_walk_ctrl_reg_t;

  typedef struct packed {
    logic [RegDataWidth-3:0] reserved;
    logic l2_enable;
    logic pwc_enable;
  } wren_enable_reg_t;

  typedef struct packed {
    logic [RegDataWidth-FabricTimeoutWidth-1:0] reserved;
    logic [FabricTimeoutWidth-1:0] timeout;
  } wren_fabric_ctrl_reg_t;

  typedef struct packed {
    logic [RegDataWidth-18:0] reserved1;
    logic irq;
    logic [15-NumErrSources:0] reserved0;
    logic [NumErrSources-1:0] valid;
  } wren_ras_status_reg_t;

  typedef struct packed {
    logic [RegDataWidth-NumSeverities-1:0] reserved;
    logic [NumSeverities-1:0] severity;
  } wren_irq_enable_reg_t;

  typedef struct packed {
    logic [RegDataWidth-$bits(wren_inject_t)-1:0] reserved;
    wren_inject_t inject;
  } wren_inject_reg_t;

  typedef struct packed {
    logic [ErrCountWidth-1:0] count;
    logic [RegDataWidth-ErrCountWidth-5:0] reserved;
    logic overflow;
    wren_severity_e severity;
    logic valid;
  } wren_rec_status_reg_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
