// Wrentham-TLB package

package wren_pkg;

  /* verilator lint_off UNUSEDPARAM */  // not every unit uses every width

  // Architectural widths
  localparam int unsigned VaWidth = 64;
  localparam int unsigned PaWidth = 56;
  localparam int unsigned PpnWidth = 44;
  localparam int unsigned VpnWidth = 38;
  localparam int unsigned GpaWidth = 50;
  localparam int unsigned AsidWidth = 16;
  localparam int unsigned VmidWidth = 14;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned LevelIndexWidth = 9;

  // Implementation widths, sized for the largest build
  localparam int unsigned MaxTiles = 8;
  localparam int unsigned TileWidth = 3;
  localparam int unsigned EpochWidth = 16;
  localparam int unsigned GenWidth = 3;
  localparam int unsigned ReqNumWidth = 4;
  localparam int unsigned HoldCountWidth = 5;
  localparam int unsigned ReleaseCountWidth = 2;
  localparam int unsigned CoreTagWidth = 8;
  localparam int unsigned MissIndexWidth = 4;
  localparam int unsigned TokenCountWidth = MissIndexWidth + 1;
  localparam int unsigned MtqIndexWidth = 4;
  localparam int unsigned WalkerIndexWidth = 2;
  localparam int unsigned L2WayWidth = 2;
  localparam int unsigned L2SetWidth = 8;
  localparam int unsigned LevelWidth = 2;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiAddrWidth = PaWidth;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned ErrInfoWidth = 32;
  localparam int unsigned TimeoutWidth = 16;
  localparam int unsigned FabricTimeoutWidth = 24;
  localparam int unsigned RetryWidth = 4;
  localparam int unsigned ParityGroup = 32;
  /* verilator lint_on UNUSEDPARAM */

  // Configuration
  typedef struct packed {
    int unsigned num_tiles;
    int unsigned l1i_entries;
    int unsigned l1d_entries;
    int unsigned l1i_miss_entries;
    int unsigned l1d_miss_entries;
    int unsigned l2_ways;
    int unsigned l2_sets;
    int unsigned mtq_entries;
    int unsigned walkers;
    int unsigned pwc_s_entries;
    int unsigned pwc_g_entries;
    int unsigned ring_depth;
    int unsigned seq_queue_depth;
    int unsigned axi_ids;
    int unsigned miss_timeout;
    int unsigned miss_retries;
    int unsigned sdn_timeout;
    int unsigned sdn_retries;
    int unsigned walk_restart_limit;
    int unsigned axi_drain;
    int unsigned mem_latency_bound;
    int unsigned sdn_hold_limit;
    int unsigned fabric_timeout;
    int unsigned fabric_latency_bound;
  } wren_cfg_t;

  // Shipped build
  /* verilator lint_off UNUSEDPARAM */  // the default of every unit's Cfg parameter
  localparam wren_cfg_t WrenCfgDefault = '{
      num_tiles: 8,
      l1i_entries: 32,
      l1d_entries: 48,
      l1i_miss_entries: 4,
      l1d_miss_entries: 16,
      l2_ways: 4,
      l2_sets: 256,
      mtq_entries: 16,
      walkers: 4,
      pwc_s_entries: 64,
      pwc_g_entries: 64,
      ring_depth: 6,
      seq_queue_depth: 16,
      axi_ids: 8,
      miss_timeout: 65535,
      miss_retries: 15,
      sdn_timeout: 1024,
      sdn_retries: 4,
      walk_restart_limit: 4,
      axi_drain: 1100,
      mem_latency_bound: 1024,
      sdn_hold_limit: 67584,
      fabric_timeout: 1179648,
      fabric_latency_bound: 65536
  };

  // Layout build, under the router's cell budget
  localparam wren_cfg_t WrenCfgLayout = '{
      num_tiles: 8,
      l1i_entries: 8,
      l1d_entries: 8,
      l1i_miss_entries: 4,
      l1d_miss_entries: 4,
      l2_ways: 4,
      l2_sets: 64,
      mtq_entries: 8,
      walkers: 2,
      pwc_s_entries: 8,
      pwc_g_entries: 8,
      ring_depth: 6,
      seq_queue_depth: 16,
      axi_ids: 8,
      miss_timeout: 4096,
      miss_retries: 3,
      sdn_timeout: 1024,
      sdn_retries: 4,
      walk_restart_limit: 4,
      axi_drain: 1100,
      mem_latency_bound: 1024,
      sdn_hold_limit: 67584,
      fabric_timeout: 1179648,
      fabric_latency_bound: 65536
  };

  // Formal build, two tiles and small tables
  localparam wren_cfg_t WrenCfgFormal = '{
      num_tiles: 2,
      l1i_entries: 2,
      l1d_entries: 2,
      l1i_miss_entries: 2,
      l1d_miss_entries: 2,
      l2_ways: 4,
      l2_sets: 4,
      mtq_entries: 2,
      walkers: 2,
      pwc_s_entries: 2,
      pwc_g_entries: 2,
      ring_depth: 6,
      seq_queue_depth: 4,
      axi_ids: 8,
      miss_timeout: 64,
      miss_retries: 2,
      sdn_timeout: 64,
      sdn_retries: 2,
      walk_restart_limit: 2,
      axi_drain: 40,
      mem_latency_bound: 32,
      sdn_hold_limit: 6,
      fabric_timeout: 1024,
      fabric_latency_bound: 32
  };
  /* verilator lint_on UNUSEDPARAM */

  // Basic codes
  typedef enum logic [1:0] {
    AccLoad  = 2'd0,
    AccStore = 2'd1,
    AccExec  = 2'd2,
    AccHlvx  = 2'd3
  } wren_access_e;

  typedef enum logic [1:0] {
    PrivU = 2'd0,
    PrivS = 2'd1,
    PrivM = 2'd3
  } wren_priv_e;

  typedef enum logic [1:0] {
    FaultNone   = 2'd0,
    FaultPage   = 2'd1,
    FaultGuest  = 2'd2,
    FaultAccess = 2'd3
  } wren_fault_e;

  typedef enum logic [2:0] {
    Size4K   = 3'd0,
    Size64K  = 3'd1,
    Size2M   = 3'd2,
    Size1G   = 3'd3,
    Size512G = 3'd4
  } wren_size_e;

  // satp, vsatp and hgatp MODE field values
  localparam logic [3:0] SatpModeBare = 4'd0;
  localparam logic [3:0] SatpModeSv39 = 4'd8;
  localparam logic [3:0] SatpModeSv48 = 4'd9;

  typedef enum logic [1:0] {
    ModeBare = 2'd0,
    ModeSv39 = 2'd1,
    ModeSv48 = 2'd2
  } wren_mode_e;

  typedef enum logic {
    PortI = 1'b0,
    PortD = 1'b1
  } wren_port_e;

  typedef enum logic [1:0] {
    FenceSfenceVma  = 2'd0,
    FenceHfenceVvma = 2'd1,
    FenceHfenceGvma = 2'd2
  } wren_fence_e;

  typedef enum logic {
    StatusOk     = 1'b0,
    StatusFailed = 1'b1
  } wren_status_e;

  // Core-side translation context
  typedef struct packed {
    logic [3:0] satp_mode;
    logic [AsidWidth-1:0] satp_asid;
    logic [PpnWidth-1:0] satp_ppn;
    logic [3:0] vsatp_mode;
    logic [AsidWidth-1:0] vsatp_asid;
    logic [PpnWidth-1:0] vsatp_ppn;
    logic [3:0] hgatp_mode;
    logic [VmidWidth-1:0] hgatp_vmid;
    logic [PpnWidth-1:0] hgatp_ppn;
    logic sum;
    logic mxr;
    logic vs_sum;
    logic vs_mxr;
    logic adue;
    logic vs_adue;
    logic pbmte;
    logic vs_pbmte;
  } wren_ctx_t;

  // Core lookup port
  typedef struct packed {
    logic [CoreTagWidth-1:0] tag;
    logic [VaWidth-1:0] vaddr;
    wren_access_e access;
    wren_priv_e priv;
    logic virt;
    wren_ctx_t ctx;
  } wren_lookup_req_t;

  typedef struct packed {
    logic [CoreTagWidth-1:0] tag;
    wren_fault_e fault;
    logic [PpnWidth-1:0] ppn;
    wren_size_e size;
    logic [1:0] pbmt;
    logic [GpaWidth-1:0] gpa;
    logic implicit_access;
  } wren_lookup_rsp_t;

  // Fence, command and cluster ports
  typedef struct packed {
    wren_fence_e kind;
    logic use_addr;
    logic use_id;
    logic [VaWidth-1:0] addr;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
  } wren_fence_req_t;

  typedef struct packed {wren_status_e status;} wren_fence_rsp_t;

  // Tag of an outbound invalidate on the cluster port, returned with the fabric's ack
  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    logic [FabricTimeoutWidth-1:0] serial;
  } wren_cluster_tag_t;

  // Invalidation operands as they travel and reach the arrays
  typedef struct packed {
    wren_fence_e kind;
    logic use_addr;
    logic use_id;
    logic full;
    logic [VpnWidth-1:0] vpn;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
  } wren_inv_op_t;

  // Per-stage translation modes and roots
  typedef struct packed {
    wren_mode_e mode;
    logic [AsidWidth-1:0] asid;
    logic [PpnWidth-1:0] root;
  } wren_stage1_t;

  typedef struct packed {
    wren_mode_e mode;
    logic [VmidWidth-1:0] vmid;
    logic [PpnWidth-1:0] root;
  } wren_stage2_t;

  // Access needs checked against a translation
  typedef struct packed {
    wren_access_e access;
    wren_priv_e priv;
    logic virt;
    logic sum;
    logic mxr;
    logic vs_sum;
    logic vs_mxr;
  } wren_needs_t;

  // Walk enables
  typedef struct packed {
    logic adue;
    logic vs_adue;
    logic pbmte;
    logic vs_pbmte;
  } wren_enables_t;

  // Requester of a miss
  typedef struct packed {
    logic [TileWidth-1:0] tile;
    wren_port_e port;
    logic [MissIndexWidth-1:0] entry;
    logic [GenWidth-1:0] gen;
  } wren_requester_t;

  // Slice request, one per L1 miss
  typedef struct packed {
    wren_requester_t requester;
    logic [EpochWidth-1:0] epoch;
    logic [VpnWidth-1:0] vpn;
    wren_needs_t needs;
    wren_enables_t enables;
    wren_stage1_t stage1;
    wren_stage2_t stage2;
  } wren_l2_req_t;

  // Leaf permissions of one stage, A is always set once cached
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } wren_perm_t;

  // Cached translation
  typedef struct packed {
    logic [PpnWidth-1:0] ppn;
    wren_size_e size;
    wren_size_e vs_size;
    logic [1:0] pbmt;
    logic global_map;
    logic s1_bare;
    wren_perm_t s1;
    logic s2_bare;
    wren_perm_t s2;
  } wren_xlate_t;

  // Slice response
  typedef struct packed {
    wren_requester_t requester;
    logic [EpochWidth-1:0] issue_epoch;
    logic [EpochWidth-1:0] epoch;
    logic hold;
    wren_fault_e fault;
    logic [GpaWidth-1:0] gpa;
    logic implicit_access;
    wren_xlate_t xlate;
  } wren_l2_rsp_t;

  // Invalidation-class messages
  typedef enum logic [2:0] {
    InvRequest   = 3'd0,
    InvBroadcast = 3'd1,
    InvAck       = 3'd2,
    InvDone      = 3'd3,
    InvQuery     = 3'd4,
    InvRelease   = 3'd5,
    InvCancel    = 3'd6
  } wren_inv_msg_e;

  typedef enum logic {
    SlotOriginator = 1'b0,
    SlotInbound    = 1'b1
  } wren_slot_e;

  // Sequencer timing that every broadcast carries
  typedef struct packed {
    logic [TimeoutWidth-1:0] timeout;
    logic [RetryWidth-1:0]   retries;
  } wren_sdn_timing_t;

  typedef struct packed {
    wren_inv_msg_e msg;
    logic [TileWidth-1:0] dst;
    logic [TileWidth-1:0] src;
    logic bcast;
    wren_slot_e slot;
    logic [ReqNumWidth-1:0] reqnum;
    logic resend;
    logic [TileWidth-1:0] origin;
    logic global_inv;
    logic sync;
    logic hold;
    logic [HoldCountWidth-1:0] count;
    logic epoch_valid;
    wren_status_e status;
    logic [EpochWidth-1:0] epoch;
    wren_sdn_timing_t timing;
    wren_inv_op_t op;
  } wren_inv_msg_t;

  // Sequencer queue entry, one per slot per tile
  typedef struct packed {
    logic [ReqNumWidth-1:0] reqnum;
    logic global_inv;
    logic sync;
    wren_inv_op_t op;
  } wren_sdn_entry_t;

  // Ring flits
  typedef struct packed {
    logic [TileWidth-1:0] dst;
    wren_l2_req_t req;
  } wren_ring_req_t;

  typedef struct packed {
    logic [TileWidth-1:0] dst;
    wren_l2_rsp_t rsp;
  } wren_ring_rsp_t;

  typedef wren_inv_msg_t wren_ring_inv_t;

  localparam int unsigned RingReqWidth = $bits(wren_ring_req_t);
  localparam int unsigned RingRspWidth = $bits(wren_ring_rsp_t);
  localparam int unsigned RingInvWidth = $bits(wren_ring_inv_t);
  localparam int unsigned RingReqParWidth = (RingReqWidth + ParityGroup - 1) / ParityGroup;
  localparam int unsigned RingRspParWidth = (RingRspWidth + ParityGroup - 1) / ParityGroup;
  localparam int unsigned RingInvParWidth = (RingInvWidth + ParityGroup - 1) / ParityGroup;

  // Ring link, flits moving downstream
  typedef struct packed {
    logic req_valid;
    wren_ring_req_t req;
    logic [RingReqParWidth-1:0] req_parity;
    logic rsp_valid;
    wren_ring_rsp_t rsp;
    logic [RingRspParWidth-1:0] rsp_parity;
    logic inv_valid;
    wren_ring_inv_t inv;
    logic [RingInvParWidth-1:0] inv_parity;
  } wren_ring_flits_t;

  // Ring link, credits moving upstream
  typedef struct packed {
    logic req;
    logic rsp;
    logic inv;
  } wren_ring_credits_t;

  // Memory port between the walkers and wren_axi
  typedef enum logic [1:0] {
    MemRead      = 2'd0,
    MemReadExcl  = 2'd1,
    MemWriteExcl = 2'd2,
    MemRelease   = 2'd3
  } wren_mem_op_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } wren_axi_resp_e;

  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    wren_mem_op_e op;
    logic [PaWidth-1:0] addr;
    logic [AxiDataWidth-1:0] wdata;
  } wren_mem_req_t;

  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    logic write;
    wren_axi_resp_e resp;
    logic [AxiDataWidth-1:0] rdata;
  } wren_mem_rsp_t;

  // AXI4 channels
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } wren_axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiDataWidth/8-1:0] strb;
    logic last;
  } wren_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    wren_axi_resp_e resp;
  } wren_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiDataWidth-1:0] data;
    wren_axi_resp_e resp;
    logic last;
  } wren_axi_r_t;

  // Walk dispatch from the MTQ
  typedef struct packed {
    logic [MtqIndexWidth-1:0] entry;
    wren_l2_req_t req;
    logic victim_valid;
    logic [L2WayWidth-1:0] victim_way;
  } wren_walk_req_t;

  // Walk result to the MTQ. A fault with fault_shared set holds for every access to the page,
  // and leaf_valid says that xlate holds the page's whole translation even with a fault.
  // requeue sends a walk that the reserve walker gave up back to the MTQ, with no result.
  typedef struct packed {
    logic [MtqIndexWidth-1:0] entry;
    logic [EpochWidth-1:0] epoch;
    logic nofill;
    logic requeue;
    wren_fault_e fault;
    logic fault_shared;
    logic leaf_valid;
    logic [GpaWidth-1:0] gpa;
    logic implicit_access;
    wren_xlate_t xlate;
  } wren_walk_rsp_t;

  // L2 entry types
  typedef enum logic {
    EntryCombined = 1'b0,
    EntryGStage   = 1'b1
  } wren_entry_e;

  // L2 word, protected as one SECDED codeword
  typedef struct packed {
    logic [VpnWidth-1:0] vpn;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic guest;
    wren_entry_e kind;
    wren_xlate_t xlate;
  } wren_l2_word_t;

  /* verilator lint_off UNUSEDPARAM */  // for units that size arrays by word
  localparam int unsigned L2WordWidth = $bits(wren_l2_word_t);
  /* verilator lint_on UNUSEDPARAM */

  // L2 fill from a walker
  typedef struct packed {
    wren_l2_word_t word;
    logic victim_valid;
    logic [L2WayWidth-1:0] victim_way;
  } wren_l2_fill_t;

  // G-stage lookup from a walker into its own slice
  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    logic [VpnWidth-1:0] gppn;
    logic [VmidWidth-1:0] vmid;
  } wren_glookup_req_t;

  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    logic hit;
    wren_xlate_t xlate;
  } wren_glookup_rsp_t;

  // Walk cache
  typedef enum logic {
    PwcStageS = 1'b0,
    PwcStageG = 1'b1
  } wren_pwc_stage_e;

  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    wren_pwc_stage_e stage;
    wren_mode_e mode;
    logic guest;
    logic [VpnWidth-1:0] vpn;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic [PpnWidth-1:0] root;
  } wren_pwc_req_t;

  typedef struct packed {
    logic [WalkerIndexWidth-1:0] walker;
    logic hit;
    logic global_map;
    logic [LevelWidth-1:0] level;
    logic [PpnWidth-1:0] ppn;
  } wren_pwc_rsp_t;

  typedef struct packed {
    wren_pwc_stage_e stage;
    wren_mode_e mode;
    logic guest;
    logic global_map;
    logic [LevelWidth-1:0] level;
    logic [VpnWidth-1:0] vpn;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic [PpnWidth-1:0] root;
    logic [PpnWidth-1:0] ppn;
  } wren_pwc_fill_t;

  // Walk cache entry, tag and data under one parity bit
  typedef struct packed {
    wren_mode_e mode;
    logic guest;
    logic global_map;
    logic [LevelWidth-1:0] level;
    logic [VpnWidth-1:0] vpn;
    logic [AsidWidth-1:0] asid;
    logic [VmidWidth-1:0] vmid;
    logic [PpnWidth-1:0] root;
    logic [PpnWidth-1:0] ppn;
  } wren_pwc_entry_t;

  // Slice cleaning commands
  typedef enum logic [1:0] {
    CleanProbe = 2'd0,
    CleanScan  = 2'd1,
    CleanFlash = 2'd2
  } wren_clean_e;

  typedef struct packed {
    wren_clean_e  cmd;
    wren_inv_op_t op;
  } wren_l2_clean_t;

  // L1 cleaning window
  typedef struct packed {
    wren_inv_op_t op;
    logic [EpochWidth-1:0] epoch;
  } wren_l1_clean_t;

  // Error events
  typedef enum logic [1:0] {
    SevCorrected   = 2'd0,
    SevRecovered   = 2'd1,
    SevUncorrected = 2'd2,
    SevFatal       = 2'd3
  } wren_severity_e;

  typedef struct packed {
    logic valid;
    wren_severity_e severity;
    logic [ErrInfoWidth-1:0] info;
  } wren_err_t;

  // Error sources, one record each
  typedef enum logic [3:0] {
    ErrL1iParity  = 4'd0,
    ErrL1dParity  = 4'd1,
    ErrPwcParity  = 4'd2,
    ErrL2Single   = 4'd3,
    ErrL2Double   = 4'd4,
    ErrAxi        = 4'd5,
    ErrRingReq    = 4'd6,
    ErrRingRsp    = 4'd7,
    ErrRingInv    = 4'd8,
    ErrInvRetry   = 4'd9,
    ErrSdnFatal   = 4'd10,
    ErrMissRetryI = 4'd11,
    ErrMissRetryD = 4'd12,
    ErrUnexpected = 4'd13
  } wren_err_src_e;

  /* verilator lint_off UNUSEDPARAM */  // for the error record arrays
  localparam int unsigned NumErrSources = 14;
  /* verilator lint_on UNUSEDPARAM */

  // One-shot fault injection targets
  typedef struct packed {
    logic l1i;
    logic l1d;
    logic l2_single;
    logic l2_double;
    logic pwc;
    logic ring_req;
    logic ring_rsp;
    logic ring_inv;
  } wren_inject_t;

  // Run-time control from wren_csr
  typedef struct packed {
    logic [TimeoutWidth-1:0] miss_timeout;
    logic [RetryWidth-1:0] miss_retries;
    logic [TimeoutWidth-1:0] sdn_timeout;
    logic [RetryWidth-1:0] sdn_retries;
    logic [RetryWidth-1:0] walk_restart_limit;
    logic pwc_enable;
    logic l2_enable;
    logic [FabricTimeoutWidth-1:0] fabric_timeout;
  } wren_ctrl_t;

  // Fences, commands and inbound invalidates that a tile takes in one cycle
  localparam int unsigned ShootdownWidth = 2;

  // Event counter pulses and counts
  typedef struct packed {
    logic [2:0] lookup;
    logic [2:0] miss;
    logic l2_hit;
    logic l2_miss;
    logic walk;
    logic [2:0] walkers_busy;
    logic pwc_hit_s;
    logic pwc_hit_g;
    logic merge;
    logic ad_update;
    logic excl_fail;
    logic [ShootdownWidth-1:0] shootdown;
    logic retransmit;
  } wren_events_t;

  // Check bits of an extended Hamming code over data_bits
  function automatic int unsigned secded_checks(int unsigned data_bits);
    int unsigned hamming;
    hamming = 1;
    while ((1 << hamming) < data_bits + hamming + 1) begin
      hamming++;
    end
    return hamming + 1;
  endfunction

  // Serial-number comparison of epochs: a is newer than b
  function automatic logic epoch_newer(logic [EpochWidth-1:0] a, logic [EpochWidth-1:0] b);
    logic [EpochWidth-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[EpochWidth-1];
  endfunction

  // Mode code of a satp-style MODE field
  function automatic wren_mode_e mode_of(logic [3:0] mode_field);
    unique case (mode_field)
      SatpModeBare: return ModeBare;
      SatpModeSv39: return ModeSv39;
      SatpModeSv48: return ModeSv48;
      default: return ModeBare;
    endcase
  endfunction

  // Page-number mask of a page size, ones where the VPN selects within the page
  function automatic logic [VpnWidth-1:0] size_mask(wren_size_e size);
    unique case (size)
      Size64K:  return VpnWidth'(4'hf);
      Size2M:   return VpnWidth'(9'h1ff);
      Size1G:   return VpnWidth'(18'h3ffff);
      Size512G: return VpnWidth'(27'h7ffffff);
      default:  return '0;
    endcase
  endfunction

  // Page-number bits above the table that a walk cache entry points to
  function automatic logic [VpnWidth-1:0] pwc_tag_mask(logic [LevelWidth-1:0] level);
    return ~((VpnWidth'(1) << (LevelIndexWidth * (32'(level) + 1))) - 1'b1);
  endfunction

  // Fold a page number and VMID into a home tile
  function automatic logic [TileWidth-1:0] home_hash(
      logic [VpnWidth-1:0] vpn, logic [VmidWidth-1:0] vmid, int unsigned tile_bits);
    logic [ VpnWidth-1:0] upper;
    logic [TileWidth-1:0] fold;
    logic [TileWidth-1:0] mask;
    upper = vpn >> tile_bits;
    fold  = '0;
    for (int i = 0; i < VpnWidth; i += TileWidth) begin
      fold ^= TileWidth'(upper >> i);
    end
    for (int i = 0; i < VmidWidth; i += TileWidth) begin
      fold ^= TileWidth'(vmid >> i);
    end
    mask = TileWidth'((1 << tile_bits) - 1);
    return (TileWidth'(vpn) ^ fold) & mask;
  endfunction

  // Fold a page number and VMID into a set index, independent of the home
  function automatic logic [L2SetWidth-1:0] set_hash(logic [VpnWidth-1:0] vpn,
                                                     logic [VmidWidth-1:0] vmid,
                                                     int unsigned tile_bits, int unsigned set_bits);
    logic [  VpnWidth-1:0] block;
    logic [  VpnWidth-1:0] upper;
    logic [L2SetWidth-1:0] fold;
    logic [L2SetWidth-1:0] mask;
    block = vpn >> tile_bits;
    upper = block >> set_bits;
    fold  = '0;
    for (int i = 0; i < VpnWidth; i += L2SetWidth) begin
      fold ^= L2SetWidth'(upper >> i);
    end
    fold ^= L2SetWidth'({vmid[6:0], 1'b0}) ^ L2SetWidth'(vmid >> 7);
    mask = L2SetWidth'((1 << set_bits) - 1);
    return (L2SetWidth'(block) ^ fold) & mask;
  endfunction

  // Parity of each 32-bit group of a flit
  function automatic logic [RingReqParWidth-1:0] req_parity(wren_ring_req_t flit);
    logic [RingReqParWidth*ParityGroup-1:0] padded;
    padded = (RingReqParWidth * ParityGroup)'(flit);
    for (int g = 0; g < RingReqParWidth; g++) begin
      req_parity[g] = ^padded[g*ParityGroup+:ParityGroup];
    end
  endfunction

  function automatic logic [RingRspParWidth-1:0] rsp_parity(wren_ring_rsp_t flit);
    logic [RingRspParWidth*ParityGroup-1:0] padded;
    padded = (RingRspParWidth * ParityGroup)'(flit);
    for (int g = 0; g < RingRspParWidth; g++) begin
      rsp_parity[g] = ^padded[g*ParityGroup+:ParityGroup];
    end
  endfunction

  function automatic logic [RingInvParWidth-1:0] inv_parity(wren_ring_inv_t flit);
    logic [RingInvParWidth*ParityGroup-1:0] padded;
    padded = (RingInvParWidth * ParityGroup)'(flit);
    for (int g = 0; g < RingInvParWidth; g++) begin
      inv_parity[g] = ^padded[g*ParityGroup+:ParityGroup];
    end
  endfunction

  // Result of checking one access against a cached translation
  typedef struct packed {
    logic s1_ok;
    logic s2_ok;
    logic dirty_ok;
  } wren_check_t;

  // Check an access against a translation, stage by stage
  /* verilator lint_off UNUSEDSIGNAL */  // the address fields of the translation are not checked
  function automatic wren_check_t perm_check(wren_xlate_t xlate, wren_needs_t needs);
    wren_check_t result;
    logic s1_read;
    logic s2_read;
    logic s1_sum;
    logic s1_mxr;
    logic s1_priv_ok;
    logic is_store;

    is_store = needs.access == AccStore;
    s1_sum   = needs.virt ? needs.vs_sum : needs.sum;
    s1_mxr   = needs.virt ? (needs.vs_mxr | needs.mxr) : needs.mxr;

    // Read permission, execute-only pages are readable under MXR
    s1_read  = xlate.s1.r | (xlate.s1.x & s1_mxr);
    s2_read  = xlate.s2.r | (xlate.s2.x & needs.mxr);

    // Privilege against the U bit
    if (needs.priv == PrivU) begin
      s1_priv_ok = xlate.s1.u;
    end else begin
      s1_priv_ok = !xlate.s1.u || (s1_sum && needs.access != AccExec);
    end

    unique case (needs.access)
      AccLoad: begin
        result.s1_ok = s1_read;
        result.s2_ok = s2_read;
      end
      AccStore: begin
        result.s1_ok = xlate.s1.w;
        result.s2_ok = xlate.s2.w;
      end
      default: begin
        result.s1_ok = xlate.s1.x;
        result.s2_ok = xlate.s2.x;
      end
    endcase

    result.s1_ok = xlate.s1_bare || (result.s1_ok && s1_priv_ok);
    result.s2_ok = xlate.s2_bare || (result.s2_ok && xlate.s2.u);
    result.dirty_ok = !is_store || ((xlate.s1_bare || xlate.s1.d) && (xlate.s2_bare || xlate.s2.d));
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
