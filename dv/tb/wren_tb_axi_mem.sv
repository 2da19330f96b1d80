// AXI memory model of one tile

module wren_tb_axi_mem
  import wren_pkg::*;
  import wren_tb_pkg::*;
#(
  parameter int unsigned Tile = 0
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic          axi_aw_valid_i,
  output logic          axi_aw_ready_o,
  input  wren_axi_ax_t  axi_aw_i,
  input  logic          axi_w_valid_i,
  output logic          axi_w_ready_o,
  input  wren_axi_w_t   axi_w_i,
  output logic          axi_b_valid_o,
  input  logic          axi_b_ready_i,
  output wren_axi_b_t   axi_b_o,
  input  logic          axi_ar_valid_i,
  output logic          axi_ar_ready_o,
  input  wren_axi_ax_t  axi_ar_i,
  output logic          axi_r_valid_o,
  input  logic          axi_r_ready_i,
  output wren_axi_r_t   axi_r_o
);

  // Allow the tile's own count of the drain interval to differ by two cycles
  localparam int unsigned DrainSlack = 2;

  // Answer an access ahead of the random draws this many cycles before mem_latency_bound. Eight IDs are
  // answered one a cycle on each channel, and the tile may hold each answer off for one cycle.
  localparam int unsigned LatencyMargin = 20;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned addr;
    bit lock;
    longint unsigned accepted;
    longint unsigned due;
    logic [63:0] early_data;
    bit late;
  } access_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    wren_axi_resp_e resp;
    longint unsigned accepted;
    longint unsigned due;
    bit late;
  } bresp_t;

  access_t reads[$];
  access_t aw_queue[$];
  wren_axi_w_t w_queue[$];
  bresp_t b_queue[$];
  bit id_busy [16];
  access_t r_current;
  bresp_t b_current;
  longint unsigned up_cycle;
  int unsigned r_wait;
  int unsigned b_wait;
  bit was_in_reset;
  bit reported_in_reset;
  bit r_stray;
  bit b_stray;

  // The slave port is reset with the tile, so every ready and valid falls with rst_ni
  logic aw_ready;
  logic w_ready;
  logic ar_ready;
  logic b_valid;
  logic r_valid;

  assign axi_aw_ready_o = aw_ready && rst_ni;
  assign axi_w_ready_o = w_ready && rst_ni;
  assign axi_ar_ready_o = ar_ready && rst_ni;
  assign axi_b_valid_o = b_valid && rst_ni;
  assign axi_r_valid_o = r_valid && rst_ni;

  initial begin
    aw_ready = 1'b0;
    w_ready = 1'b0;
    ar_ready = 1'b0;
    b_valid = 1'b0;
    r_valid = 1'b0;
    reported_in_reset = 1'b0;
    axi_b_o = '0;
    axi_r_o = '0;
    up_cycle = 0;
    r_wait = 0;
    b_wait = 0;
    was_in_reset = 1'b1;
    r_stray = 1'b0;
    b_stray = 1'b0;
    foreach (id_busy[i]) id_busy[i] = 1'b0;
  end

  // Check the attributes of one address beat
  function automatic void check_ax(wren_axi_ax_t ax, string channel);
    if (ax.len != 0 || ax.size != 3'd3 || ax.burst != 2'b01 || ax.cache != 4'b0011 || ax.prot != 3'b011 ||
        ax.qos != 0 || ax.addr[2:0] != 0) begin
      fail($sformatf("tile %0d AXI %s beat with wrong attributes: id %0d addr %h len %0d size %0d burst %0d cache %0d prot %0d qos %0d",
                     Tile, channel, ax.id, ax.addr, ax.len, ax.size, ax.burst, ax.cache, ax.prot, ax.qos),
           "AXI attributes");
    end
    if (ax.id > 7) fail($sformatf("tile %0d AXI %s uses ID %0d", Tile, channel, ax.id));
    if (id_busy[ax.id]) fail($sformatf("tile %0d AXI %s reuses ID %0d while an access on it is outstanding", Tile, channel, ax.id));
    if (cycle + DrainSlack < up_cycle + axi_drain) begin
      fail($sformatf("tile %0d AXI %s issued %0d cycles after reset, inside the drain interval of %0d",
                     Tile, channel, cycle - up_cycle, axi_drain));
    end
  endfunction

  // Latest cycle at which an access accepted in a cycle is answered
  function automatic longint unsigned deadline(longint unsigned accepted);
    return accepted + longint'(mem_latency_bound) - longint'(LatencyMargin);
  endfunction

  function automatic longint unsigned due_by(longint unsigned due, longint unsigned accepted);
    return (due < deadline(accepted)) ? due : deadline(accepted);
  endfunction

  // Fail an access still unanswered past mem_latency_bound, once. A read that the test withholds is exempt.
  function automatic void check_age();
    foreach (reads[i]) begin
      if (!reads[i].late && !read_held(reads[i].addr) && cycle - reads[i].accepted > mem_latency_bound) begin
        reads[i].late = 1'b1;
        fail($sformatf("tile %0d AXI read %h accepted %0d still unanswered after %0d cycles, past the bound of %0d",
                       Tile, reads[i].addr, reads[i].accepted, cycle - reads[i].accepted, mem_latency_bound),
             "AXI latency bound");
      end
    end
    foreach (aw_queue[i]) begin
      if (!aw_queue[i].late && cycle - aw_queue[i].accepted > mem_latency_bound) begin
        aw_queue[i].late = 1'b1;
        fail($sformatf("tile %0d AXI write %h accepted %0d still without its data after %0d cycles, past the bound of %0d",
                       Tile, aw_queue[i].addr, aw_queue[i].accepted, cycle - aw_queue[i].accepted, mem_latency_bound),
             "AXI latency bound");
      end
    end
    foreach (b_queue[i]) begin
      if (!b_queue[i].late && cycle - b_queue[i].accepted > mem_latency_bound) begin
        b_queue[i].late = 1'b1;
        fail($sformatf("tile %0d AXI write accepted %0d still unanswered after %0d cycles, past the bound of %0d",
                       Tile, b_queue[i].accepted, cycle - b_queue[i].accepted, mem_latency_bound),
             "AXI latency bound");
      end
    end
  endfunction

  // Perform one write when its address and data have both arrived
  function automatic void do_write(access_t aw, wren_axi_w_t w);
    bresp_t b;
    wren_axi_resp_e err = mem.err_of(aw.addr, 1'b1);
    b.id = aw.id;
    b.accepted = aw.accepted;
    b.due = due_by(cycle + pick(wr_lat_min[Tile], wr_lat_max[Tile]), aw.accepted);
    b.late = 1'b0;
    if (w.strb != 8'hff || !w.last) fail($sformatf("tile %0d AXI write to %h with strobe %h last %0d", Tile, aw.addr, w.strb, w.last));
    if (err != RespOkay) begin
      b.resp = err;
    end else if (!aw.lock) begin
      fail($sformatf("tile %0d AXI write to %h is not exclusive", Tile, aw.addr));
      mem.write(aw.addr, w.data, w.strb, $sformatf("tile%0d", Tile));
      b.resp = RespOkay;
    end else if (mem.resv_valid[Tile][aw.id] && mem.resv_addr[Tile][aw.id] == aw.addr) begin
      logic [63:0] old_value = mem.read(aw.addr);
      logic [63:0] changed = old_value ^ w.data;
      if ((changed & ~(PteA | PteD)) != 0 || (old_value & ~w.data & (PteA | PteD)) != 0) begin
        fail($sformatf("tile %0d A/D write to %h changed %h to %h, more than setting A and D", Tile, aw.addr, old_value, w.data));
      end
      mem.write(aw.addr, w.data, w.strb, $sformatf("tile%0d", Tile));
      b.resp = RespExOkay;
    end else begin
      mem.resv_valid[Tile][aw.id] = 1'b0;
      excl_fail_count[Tile]++;
      b.resp = RespOkay;
    end
    b_queue.push_back(b);
  endfunction

  // Forget every access of the tile and its reservations
  function automatic void forget_all();
    if (reads.size() > 0 || aw_queue.size() > 0 || w_queue.size() > 0 || b_queue.size() > 0 || r_valid || b_valid) begin
      note($sformatf("tile %0d: reset drops %0d reads, %0d write addresses, %0d write data beats and %0d write responses",
                     Tile, reads.size() + int'(r_valid), aw_queue.size(), w_queue.size(), b_queue.size() + int'(b_valid)));
    end
    reads.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    for (int i = 0; i < 16; i++) mem.resv_valid[Tile][i] = 1'b0;
    r_valid <= 1'b0;
    b_valid <= 1'b0;
    aw_ready <= 1'b0;
    w_ready <= 1'b0;
    ar_ready <= 1'b0;
    r_wait = 0;
    b_wait = 0;
    r_stray = 1'b0;
    b_stray = 1'b0;
    axi_stray[Tile].armed = 1'b0;
    axi_reads_open[Tile] = 0;
    axi_locked_open[Tile] = 0;
    axi_writes_open[Tile] = 0;
  endfunction

  // Count the accesses still open, for tests that reset a tile in mid-access
  function automatic void count_open();
    int unsigned locked = 0;
    foreach (reads[i]) if (reads[i].lock) locked++;
    if (r_valid && r_current.lock) locked++;
    axi_reads_open[Tile] = reads.size() + int'(r_valid);
    axi_locked_open[Tile] = locked + aw_queue.size() + b_queue.size() + int'(b_valid);
    axi_writes_open[Tile] = aw_queue.size() + b_queue.size() + int'(b_valid);
  endfunction

  // Whether the armed stray of one kind is presented in this cycle, for its handshake in the next
  function automatic bit stray_due(bit write);
    return axi_stray[Tile].armed && axi_stray[Tile].write == write && axi_stray[Tile].offered == 0 &&
           axi_stray[Tile].at != 0 && cycle + 1 >= axi_stray[Tile].at;
  endfunction

  // Whether the armed stray holds the address channel of its kind
  function automatic bit stray_holds(bit write);
    return axi_stray[Tile].armed && axi_stray[Tile].write == write && axi_stray[Tile].hold_address &&
           axi_stray[Tile].taken == 0;
  endfunction

  always @(posedge clk_i) begin

    // Check that the tile's AXI valids fall with rst_ni, at the first edge of a reset as at every later one
    // The first edge of the simulation is skipped: a reset net whose random
    // initial value is already low gives its flops no falling edge, so the
    // simulator resets them only at that clock edge.
    if (rst_ni) begin
      reported_in_reset = 1'b0;
    end else if ((cycle > 0) && (axi_ar_valid_i || axi_aw_valid_i || axi_w_valid_i) && !reported_in_reset) begin
      reported_in_reset = 1'b1;
      fail($sformatf("tile %0d raises an AXI valid while in reset (AR %0d AW %0d W %0d)", Tile, axi_ar_valid_i,
                     axi_aw_valid_i, axi_w_valid_i), "AXI valid in reset");
    end

    // Track the end of reset, which the tile sees two cycles later
    if (!rst_ni) begin
      was_in_reset = 1'b1;
      forget_all();
    end else if (was_in_reset) begin
      was_in_reset = 1'b0;
      up_cycle = cycle + 2;
    end

    if (rst_ni) serve();
  end

  // Serve the channels for one cycle
  task automatic serve();

    // Take a read address
    if (axi_ar_valid_i && axi_ar_ready_o) begin
      access_t rd;
      check_ax(axi_ar_i, "AR");
      rd.id = axi_ar_i.id;
      rd.addr = longint'(axi_ar_i.addr);
      rd.lock = axi_ar_i.lock;
      rd.accepted = cycle;
      rd.due = due_by(cycle + pick(rd_lat_min[Tile], rd_lat_max[Tile]), cycle);
      rd.early_data = mem.read(rd.addr);
      rd.late = 1'b0;
      id_busy[rd.id] = 1'b1;
      reads.push_back(rd);
      read_taken(Tile, rd.addr);
      ar_count[Tile]++;
      if (rd.addr >= count_lo && rd.addr < count_hi) range_reads[Tile]++;
      progress();
    end else if (axi_ar_valid_i && rst_ni && cycle + DrainSlack < up_cycle + axi_drain) begin
      fail($sformatf("tile %0d AXI AR valid inside the drain interval", Tile));
    end

    // Retire the read data beat
    if (axi_r_valid_o && axi_r_ready_i) begin
      if (r_stray) begin
        axi_stray[Tile].taken = cycle;
        note($sformatf("tile %0d: stray R on ID %0d taken", Tile, r_current.id));
      end else begin
        id_busy[r_current.id] = 1'b0;

        // Start the count of a stray that follows an exclusive read
        if (r_current.lock && axi_r_o.resp == RespExOkay && axi_stray[Tile].armed && axi_stray[Tile].at == 0) begin
          axi_stray[Tile].at = cycle + longint'(axi_stray[Tile].after_exclusive);
          if (axi_stray[Tile].id < 0) axi_stray[Tile].id = int'(r_current.id);
        end
      end
      r_stray = 1'b0;
      r_valid <= 1'b0;
      r_wait = 0;
    end else if (axi_r_valid_o && rst_ni && cycle >= up_cycle) begin
      r_wait++;
      if (r_wait == 2) fail($sformatf("tile %0d AXI R held off for more than one cycle", Tile));
    end

    // Present the armed stray ahead of any due read
    if (!(axi_r_valid_o && !axi_r_ready_i) && stray_due(1'b0)) begin
      wren_axi_r_t beat;
      r_current.id = AxiIdWidth'(axi_stray[Tile].id);
      r_current.addr = 0;
      r_current.lock = 1'b0;
      r_current.accepted = cycle;
      r_current.due = cycle;
      r_current.early_data = '0;
      r_current.late = 1'b0;
      beat.id = r_current.id;
      beat.last = 1'b1;
      beat.resp = axi_stray[Tile].resp;
      beat.data = axi_stray[Tile].data;
      axi_r_o <= beat;
      r_valid <= 1'b1;
      r_stray = 1'b1;
      axi_stray[Tile].offered = cycle;
      note($sformatf("tile %0d: memory offers R on ID %0d with no access outstanding, data %h, aimed at cycle %0d", Tile,
                     beat.id, beat.data, axi_stray[Tile].at));

    // Present the next due read, the oldest first and without a stall once one nears its deadline
    end else if (!(axi_r_valid_o && !axi_r_ready_i)) begin
      automatic int found = -1;
      automatic int urgent = -1;
      foreach (reads[i]) begin
        if (!read_held(reads[i].addr)) begin
          if (found < 0 && reads[i].due <= cycle) found = i;
          if (deadline(reads[i].accepted) <= cycle &&
              (urgent < 0 || reads[i].accepted < reads[urgent].accepted)) urgent = i;
        end
      end
      if (urgent >= 0) found = urgent;
      else if (chance(r_stall_pct[Tile])) found = -1;
      if (found >= 0) begin
        wren_axi_r_t beat;
        wren_axi_resp_e err;
        r_current = reads[found];
        reads.delete(found);
        err = mem.err_of(r_current.addr);
        beat.id = r_current.id;
        beat.last = 1'b1;
        beat.data = rd_sample_early[Tile] ? r_current.early_data : mem.read(r_current.addr);
        if (err != RespOkay) begin
          beat.resp = err;
          beat.data = {$urandom, $urandom};
        end else if (r_current.lock) begin
          if (mem.has_monitor(r_current.addr)) begin
            beat.resp = RespExOkay;
            mem.resv_valid[Tile][r_current.id] = 1'b1;
            mem.resv_addr[Tile][r_current.id] = r_current.addr;
          end else begin
            beat.resp = RespOkay;
          end

          // Another core rewrites the entry after the exclusive read
          if (mem.interfere.exists(r_current.addr)) begin
            mem.store(r_current.addr, mem.interfere[r_current.addr]);
            mem.interfere.delete(r_current.addr);
            note($sformatf("tile %0d: entry %h rewritten after its exclusive read", Tile, r_current.addr));
          end
        end else begin
          beat.resp = RespOkay;
        end
        axi_r_o <= beat;
        r_valid <= 1'b1;

        // Check the latency as the answer is presented, in the next cycle
        if (cycle + 1 - r_current.accepted > mem_latency_bound) begin
          fail($sformatf("tile %0d AXI read %h accepted %0d answered after %0d cycles, past the bound of %0d",
                         Tile, r_current.addr, r_current.accepted, cycle + 1 - r_current.accepted, mem_latency_bound),
               "AXI latency bound");
        end
      end

      // Answer an ID with no access outstanding when the test asks for it, on a quiet port only
      if (found < 0 && axi_stray_reads[Tile] > 0 && reads.size() == 0 && !axi_ar_valid_i) begin
        wren_axi_r_t beat;
        r_current.id = AxiIdWidth'(axi_stray_reads[Tile] % 8);
        r_current.addr = 0;
        r_current.lock = 1'b0;
        r_current.accepted = cycle;
        r_current.due = cycle;
        r_current.early_data = '0;
        r_current.late = 1'b0;
        beat.id = r_current.id;
        beat.last = 1'b1;
        beat.resp = RespOkay;
        beat.data = {$urandom, $urandom};
        axi_r_o <= beat;
        r_valid <= 1'b1;
        axi_stray_reads[Tile]--;
        note($sformatf("tile %0d: memory answers ID %0d with no access outstanding", Tile, beat.id));
      end
    end

    // Take write addresses and data
    if (axi_aw_valid_i && axi_aw_ready_o) begin
      access_t wr;
      check_ax(axi_aw_i, "AW");
      wr.id = axi_aw_i.id;
      wr.addr = longint'(axi_aw_i.addr);
      wr.lock = axi_aw_i.lock;
      wr.accepted = cycle;
      wr.due = 0;
      wr.early_data = '0;
      wr.late = 1'b0;
      id_busy[wr.id] = 1'b1;
      aw_queue.push_back(wr);
      aw_count[Tile]++;
      progress();
    end else if (axi_aw_valid_i && rst_ni && cycle + DrainSlack < up_cycle + axi_drain) begin
      fail($sformatf("tile %0d AXI AW valid inside the drain interval", Tile));
    end
    if (axi_w_valid_i && axi_w_ready_o) begin
      w_queue.push_back(axi_w_i);
    end
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      do_write(aw_queue.pop_front(), w_queue.pop_front());
    end
    if (w_queue.size() > 8) begin
      fail($sformatf("tile %0d AXI sent %0d write data beats ahead of their addresses", Tile, w_queue.size()));
      w_queue.delete();
    end

    // Retire the write response
    if (axi_b_valid_o && axi_b_ready_i) begin
      if (b_stray) begin
        axi_stray[Tile].taken = cycle;
        note($sformatf("tile %0d: stray B on ID %0d taken", Tile, b_current.id));
      end else begin
        id_busy[b_current.id] = 1'b0;
      end
      b_stray = 1'b0;
      b_valid <= 1'b0;
      b_wait = 0;
    end else if (axi_b_valid_o && rst_ni && cycle >= up_cycle) begin
      b_wait++;
      if (b_wait == 2) fail($sformatf("tile %0d AXI B held off for more than one cycle", Tile));
    end

    // Present the armed stray ahead of any due write response
    if (!(axi_b_valid_o && !axi_b_ready_i) && stray_due(1'b1)) begin
      wren_axi_b_t beat;
      b_current.id = AxiIdWidth'(axi_stray[Tile].id);
      b_current.resp = axi_stray[Tile].resp;
      b_current.accepted = cycle;
      b_current.due = cycle;
      b_current.late = 1'b0;
      beat.id = b_current.id;
      beat.resp = b_current.resp;
      axi_b_o <= beat;
      b_valid <= 1'b1;
      b_stray = 1'b1;
      axi_stray[Tile].offered = cycle;
      note($sformatf("tile %0d: memory offers B on ID %0d with no access outstanding, %s, aimed at cycle %0d", Tile,
                     beat.id, beat.resp.name(), axi_stray[Tile].at));

    // Present the next write response
    end else if (!(axi_b_valid_o && !axi_b_ready_i) && b_queue.size() > 0 && b_queue[0].due <= cycle) begin
      wren_axi_b_t beat;
      b_current = b_queue.pop_front();
      beat.id = b_current.id;
      beat.resp = b_current.resp;
      axi_b_o <= beat;
      b_valid <= 1'b1;
      if (cycle + 1 - b_current.accepted > mem_latency_bound) begin
        fail($sformatf("tile %0d AXI write accepted %0d answered after %0d cycles, past the bound of %0d",
                       Tile, b_current.accepted, cycle + 1 - b_current.accepted, mem_latency_bound),
             "AXI latency bound");
      end
    end

    // Draw channel backpressure, and take the data of a write address that nears its deadline
    ar_ready <= chance(ar_ready_pct[Tile]) && !stray_holds(1'b0);
    aw_ready <= chance(aw_ready_pct[Tile]) && !stray_holds(1'b1);
    w_ready <= chance(w_ready_pct[Tile]) || (aw_queue.size() > 0 && deadline(aw_queue[0].accepted) <= cycle + LatencyMargin);
    check_age();
    count_open();
  endtask

endmodule
