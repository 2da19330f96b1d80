// AXI4 memory port

module wren_axi
  import wren_pkg::*;
#(
    parameter wren_cfg_t Cfg = WrenCfgDefault,
    parameter type mem_req_t = wren_mem_req_t,
    parameter type mem_rsp_t = wren_mem_rsp_t,
    parameter type axi_ax_t = wren_axi_ax_t,
    parameter type axi_w_t = wren_axi_w_t,
    parameter type axi_b_t = wren_axi_b_t,
    parameter type axi_r_t = wren_axi_r_t
) (
    input  logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also disables assertions
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      mem_req_valid_i,
    output logic      mem_req_ready_o,
    input  mem_req_t  mem_req_i,
    output logic      mem_rsp_valid_o,
    output mem_rsp_t  mem_rsp_o,
    output logic      aw_valid_o,
    input  logic      aw_ready_i,
    output axi_ax_t   aw_o,
    output logic      w_valid_o,
    input  logic      w_ready_i,
    output axi_w_t    w_o,
    input  logic      b_valid_i,
    output logic      b_ready_o,
    input  axi_b_t    b_i,
    output logic      ar_valid_o,
    input  logic      ar_ready_i,
    output axi_ax_t   ar_o,
    input  logic      r_valid_i,
    output logic      r_ready_o,
    input  axi_r_t    r_i,
    output wren_err_t err_o
);

  localparam int unsigned NumIds = Cfg.axi_ids;
  localparam int unsigned NumWalkers = Cfg.walkers;
  localparam int unsigned DrainWidth = $clog2(Cfg.axi_drain + 1);
  localparam logic [DrainWidth-1:0] DrainCycles = DrainWidth'(Cfg.axi_drain);

  // Fixed AXI attributes of a single 8-byte beat
  localparam logic [7:0] AxiLen = 8'd0;
  localparam logic [2:0] AxiSize = 3'd3;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b011;
  localparam logic [AxiDataWidth/8-1:0] AxiStrb = '1;

  // Error information layout
  typedef struct packed {
    logic [ErrInfoWidth-11:0] reserved;
    logic [WalkerIndexWidth-1:0] walker;
    logic unexpected;
    logic write;
    wren_axi_resp_e resp;
    logic [AxiIdWidth-1:0] id;
  } err_info_t;

  // Captured response, R or B, judged in the cycle it arrived
  typedef struct packed {
    logic known;
    logic [AxiIdWidth-1:0] id;
    wren_axi_resp_e resp;
    logic [AxiDataWidth-1:0] data;
  } slot_t;

  // Port state
  logic active_q;
  logic [DrainWidth-1:0] drain_count_q;
  logic draining;

  // ID pool
  logic [NumIds-1:0] read_busy_q;
  logic [NumIds-1:0] write_busy_q;
  logic [NumIds-1:0] bound_q;
  logic [WalkerIndexWidth-1:0] owner_q[NumIds];
  logic [NumIds-1:0] id_free;
  logic [NumIds-1:0] free_pick;
  logic [AxiIdWidth-1:0] free_id;
  logic [NumIds-1:0] walker_bound;
  logic [AxiIdWidth-1:0] bound_id;
  logic walker_has_bound;

  // Accesses outstanding at the slave
  logic [NumIds-1:0] read_out_q;
  logic [NumIds-1:0] write_out_q;
  logic read_handed;
  logic write_handed;
  logic r_arrive;
  logic b_arrive;
  logic r_known;
  logic b_known;

  // Request side
  logic accept;
  logic accept_read;
  logic accept_write;
  logic accept_release;
  logic [AxiIdWidth-1:0] issue_id;
  logic issue_fresh;

  // Read address register
  logic ar_valid_q;
  axi_ax_t ar_q;

  // Write address and data registers
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_valid_q;
  axi_w_t w_q;
  logic write_idle;

  // Response slots
  logic r_slot_valid_q;
  slot_t r_slot_q;
  logic b_slot_valid_q;
  slot_t b_slot_q;
  logic prefer_b_q;
  logic take_r;
  logic take_b;
  logic [AxiIdWidth-1:0] take_id;
  logic take_write;
  slot_t take_slot;
  logic take_known;
  logic [WalkerIndexWidth-1:0] take_owner;
  logic take_error;
  logic retire_read;
  logic retire_write;

  // Leave reset, then drain old responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      drain_count_q <= DrainCycles;
    end else begin
      active_q <= 1'b1;
      if (draining) begin
        drain_count_q <= drain_count_q - 1'b1;
      end
    end
  end

  assign draining = drain_count_q != '0;

  // Pick the lowest free ID
  always_comb begin
    id_free   = ~(read_busy_q | write_busy_q | bound_q);
    free_pick = id_free & (~id_free + 1'b1);
    free_id   = '0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      if (free_pick[id]) begin
        free_id = AxiIdWidth'(id);
      end
    end
  end

  // Find the requesting walker's exclusive ID
  always_comb begin
    bound_id = '0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      walker_bound[id] = bound_q[id] && (owner_q[id] == mem_req_i.walker);
      if (walker_bound[id]) begin
        bound_id = AxiIdWidth'(id);
      end
    end
  end

  assign walker_has_bound = walker_bound != '0;

  // Accept a request when every resource it could need is free
  assign write_idle = !aw_valid_q && !w_valid_q;
  assign mem_req_ready_o = active_q && !draining && !ar_valid_q && write_idle && (id_free != '0);
  assign accept = mem_req_valid_i && mem_req_ready_o;
  assign accept_read = accept && (mem_req_i.op == MemRead || mem_req_i.op == MemReadExcl);
  assign accept_write = accept && (mem_req_i.op == MemWriteExcl);
  assign accept_release = accept && (mem_req_i.op == MemRelease);

  // Reuse the exclusive ID for the write of a pair
  assign issue_fresh = !(accept_write && walker_has_bound);
  assign issue_id = issue_fresh ? free_id : bound_id;

  // Load the read address register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (accept_read) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_read) begin
      ar_q.id <= issue_id;
      ar_q.addr <= AxiAddrWidth'(mem_req_i.addr);
      ar_q.len <= AxiLen;
      ar_q.size <= AxiSize;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock <= mem_req_i.op == MemReadExcl;
      ar_q.cache <= AxiCache;
      ar_q.prot <= AxiProt;
      ar_q.qos <= '0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // Load and retire the write beats
  // A reset drops a half-accepted write, because the slave port is reset
  // with the tile and forgets the accepted half too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      aw_valid_q <= accept_write || (aw_valid_q && !aw_ready_i);
      w_valid_q  <= accept_write || (w_valid_q && !w_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_write) begin
      aw_q.id <= issue_id;
      aw_q.addr <= AxiAddrWidth'(mem_req_i.addr);
      aw_q.len <= AxiLen;
      aw_q.size <= AxiSize;
      aw_q.burst <= AxiBurstIncr;
      aw_q.lock <= 1'b1;
      aw_q.cache <= AxiCache;
      aw_q.prot <= AxiProt;
      aw_q.qos <= '0;
      w_q.data <= mem_req_i.wdata;
      w_q.strb <= AxiStrb;
      w_q.last <= 1'b1;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;
  assign w_valid_o = w_valid_q;
  assign w_o = w_q;

  // Hand an access to the slave, a write once both its address and its data are taken
  assign read_handed = ar_valid_q && ar_ready_i;
  assign write_handed = (aw_valid_q || w_valid_q) && (!aw_valid_q || aw_ready_i) &&
      (!w_valid_q || w_ready_i);

  // Take one captured response a cycle, alternating when both wait
  assign take_b = b_slot_valid_q && (!r_slot_valid_q || prefer_b_q);
  assign take_r = r_slot_valid_q && !take_b;
  assign take_write = take_b;
  assign take_slot = take_b ? b_slot_q : r_slot_q;
  assign take_id = take_slot.id;
  assign r_ready_o = active_q && (!r_slot_valid_q || take_r);
  assign b_ready_o = active_q && (!b_slot_valid_q || take_b);

  // Judge R and B against the accesses outstanding as they arrive
  assign r_arrive = r_valid_i && r_ready_o;
  assign b_arrive = b_valid_i && b_ready_o;

  always_comb begin
    r_known = 1'b0;
    b_known = 1'b0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      if (r_i.id == AxiIdWidth'(id)) begin
        r_known = read_out_q[id];
      end
      if (b_i.id == AxiIdWidth'(id)) begin
        b_known = write_out_q[id];
      end
    end
  end

  // Mark accesses outstanding from their handshakes until their responses arrive. A response
  // in the cycle of the handshake finds nothing outstanding, because the slave cannot answer
  // an access before it has taken it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q  <= '0;
      write_out_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (read_handed && ar_q.id == AxiIdWidth'(id)) begin
          read_out_q[id] <= 1'b1;
        end else if (r_arrive && r_i.id == AxiIdWidth'(id)) begin
          read_out_q[id] <= 1'b0;
        end
        if (write_handed && aw_q.id == AxiIdWidth'(id)) begin
          write_out_q[id] <= 1'b1;
        end else if (b_arrive && b_i.id == AxiIdWidth'(id)) begin
          write_out_q[id] <= 1'b0;
        end
      end
    end
  end

  // Capture R and B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_slot_valid_q <= 1'b0;
      b_slot_valid_q <= 1'b0;
      prefer_b_q <= 1'b0;
    end else begin
      if (r_ready_o) begin
        r_slot_valid_q <= r_valid_i;
      end
      if (b_ready_o) begin
        b_slot_valid_q <= b_valid_i;
      end
      if (take_r || take_b) begin
        prefer_b_q <= take_r;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_arrive) begin
      r_slot_q.known <= r_known;
      r_slot_q.id <= r_i.id;
      r_slot_q.resp <= r_i.resp;
      r_slot_q.data <= r_i.data;
    end
    if (b_arrive) begin
      b_slot_q.known <= b_known;
      b_slot_q.id <= b_i.id;
      b_slot_q.resp <= b_i.resp;
      b_slot_q.data <= '0;
    end
  end

  // Find the owner of the taken response
  assign take_known = take_slot.known;

  always_comb begin
    take_owner = '0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      if (take_id == AxiIdWidth'(id)) begin
        take_owner = owner_q[id];
      end
    end
  end

  assign retire_read = take_r && !draining && take_known;
  assign retire_write = take_b && !draining && take_known;
  assign take_error = (take_r || take_b) && !draining
      && (!take_known || take_slot.resp == RespSlvErr || take_slot.resp == RespDecErr);

  // Update the ID pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
      write_busy_q <= '0;
      bound_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (accept_read && issue_id == AxiIdWidth'(id)) begin
          read_busy_q[id] <= 1'b1;
        end else if (retire_read && take_id == AxiIdWidth'(id)) begin
          read_busy_q[id] <= 1'b0;
        end
        if (accept_write && issue_id == AxiIdWidth'(id)) begin
          write_busy_q[id] <= 1'b1;
        end else if (retire_write && take_id == AxiIdWidth'(id)) begin
          write_busy_q[id] <= 1'b0;
        end
        if (accept && mem_req_i.op == MemReadExcl && issue_id == AxiIdWidth'(id)) begin
          bound_q[id] <= 1'b1;
        end else if (accept && (mem_req_i.op == MemReadExcl || accept_release) && walker_bound[id]) begin
          bound_q[id] <= 1'b0;
        end else if (retire_write && take_id == AxiIdWidth'(id)) begin
          bound_q[id] <= 1'b0;
        end
      end
    end
  end

  // Record the owner of a fresh ID
  always_ff @(posedge clk_i) begin
    for (int unsigned id = 0; id < NumIds; id++) begin
      if (accept && !accept_release && issue_fresh && free_pick[id]) begin
        owner_q[id] <= mem_req_i.walker;
      end
    end
  end

  // Route the response to its walker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_rsp_valid_o <= 1'b0;
      err_o <= '0;
    end else begin
      mem_rsp_valid_o <= retire_read || retire_write;
      err_o.valid <= take_error;
      err_o.severity <= SevUncorrected;
      err_o.info <= ErrInfoWidth'(err_info_t
'{
          reserved: '0,
          walker: take_known ? take_owner : '0,
          unexpected: !take_known,
          write: take_write,
          resp: take_slot.resp,
          id: take_id
      }
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_read || retire_write) begin
      mem_rsp_o.walker <= take_owner;
      mem_rsp_o.write  <= take_write;
      mem_rsp_o.resp   <= take_slot.resp;
      mem_rsp_o.rdata  <= take_slot.data;
    end
  end

  // Assertions
  // verilog_format: off
  initial begin
    assert (NumIds >= 1 && NumIds <= (1 << AxiIdWidth))
    else $error("wren_axi: axi_ids out of range");
    assert (NumWalkers < NumIds)
    else $error("wren_axi: every walker needs an ID to spare");
    assert (Cfg.axi_drain > Cfg.mem_latency_bound)
    else $error("wren_axi: the drain interval must exceed the memory latency bound");
  end

  RequestAligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mem_req_valid_i || (mem_req_i.op == MemRelease) || (mem_req_i.addr[2:0] == '0));

  RequestHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(mem_req_valid_i && !mem_req_ready_o) || (mem_req_valid_i && (mem_req_i == $past(mem_req_i))));

  ArHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(ar_valid_o && !ar_ready_i) || (ar_valid_o && (ar_o == $past(ar_o))));

  AwHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(aw_valid_o && !aw_ready_i) || (aw_valid_o && (aw_o == $past(aw_o))));

  WHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(w_valid_o && !w_ready_i) || (w_valid_o && (w_o == $past(w_o))));

  NothingNewWhileDraining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !draining || (!ar_valid_o && !(aw_valid_o && w_valid_o) && !mem_req_ready_o));

  IssuedIdWasFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(accept_read || (accept_write && issue_fresh)) || (id_free != '0));

  OneBoundIdPerWalker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(walker_bound) <= 1);

  OutstandingIdsAreAllocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((read_out_q & ~read_busy_q) == '0) && ((write_out_q & ~write_busy_q) == '0));

  KnownResponseRetires :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take_known && (take_r || take_b)) || draining
    || ((take_write ? write_busy_q : read_busy_q) & (NumIds'(1) << take_id)) != '0);

  SingleBeatResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_valid_i && r_ready_o) || r_i.last);
  // verilog_format: on

endmodule
