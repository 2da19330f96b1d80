// Core model of one tile

module wren_tb_core
  import wren_pkg::*;
  import wren_tb_pkg::*;
  import wren_tb_ref_pkg::*;
#(
  parameter int unsigned Tile = 0,
  parameter wren_cfg_t Cfg = WrenCfgDefault,
  parameter int unsigned ResponseTakeCycles = 16
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  output logic                    ilookup_valid_o,
  input  logic                    ilookup_ready_i,
  output wren_lookup_req_t        ilookup_req_o,
  input  logic                    ilookup_rsp_valid_i,
  output logic                    ilookup_rsp_ready_o,
  input  wren_lookup_rsp_t        ilookup_rsp_i,

  output logic [1:0]              dlookup_valid_o,
  input  logic [1:0]              dlookup_ready_i,
  output wren_lookup_req_t [1:0]  dlookup_req_o,
  input  logic [1:0]              dlookup_rsp_valid_i,
  output logic [1:0]              dlookup_rsp_ready_o,
  input  wren_lookup_rsp_t [1:0]  dlookup_rsp_i,

  output logic                    fence_valid_o,
  input  logic                    fence_ready_i,
  output wren_fence_req_t         fence_req_o,
  input  logic                    fence_rsp_valid_i,
  output logic                    fence_rsp_ready_o,
  input  wren_fence_rsp_t         fence_rsp_i,

  output logic                    cmd_valid_o,
  input  logic                    cmd_ready_i,
  output wren_fence_req_t         cmd_req_o,
  input  logic                    cmd_rsp_valid_i,
  output logic                    cmd_rsp_ready_o,
  input  wren_fence_rsp_t         cmd_rsp_i
);

  localparam int unsigned ResponseBound = response_bound(Cfg);

  // View the ports as arrays
  logic [NumPorts-1:0] req_valid;
  logic [NumPorts-1:0] req_ready;
  wren_lookup_req_t req_data [NumPorts];
  logic [NumPorts-1:0] rsp_valid;
  logic [NumPorts-1:0] rsp_ready;
  wren_lookup_rsp_t rsp_data [NumPorts];

  assign ilookup_valid_o = req_valid[PortInst];
  assign ilookup_req_o = req_data[PortInst];
  assign ilookup_rsp_ready_o = rsp_ready[PortInst];
  assign dlookup_valid_o = req_valid[PortData1:PortData0];
  assign dlookup_req_o[0] = req_data[PortData0];
  assign dlookup_req_o[1] = req_data[PortData1];
  assign dlookup_rsp_ready_o = rsp_ready[PortData1:PortData0];
  assign req_ready = {dlookup_ready_i, ilookup_ready_i};
  assign rsp_valid = {dlookup_rsp_valid_i, ilookup_rsp_valid_i};
  assign rsp_data[PortInst] = ilookup_rsp_i;
  assign rsp_data[PortData0] = dlookup_rsp_i[0];
  assign rsp_data[PortData1] = dlookup_rsp_i[1];

  // Track requests by port and tag
  bit busy [NumPorts][NumTags];
  wren_lookup_req_t sent [NumPorts][NumTags];
  longint unsigned sent_cycle [NumPorts][NumTags];
  longint unsigned first_valid [NumPorts][NumTags];
  bit late_reported [NumPorts][NumTags];
  int unsigned gap_left [NumPorts];
  int unsigned next_tag [NumPorts];
  bit held_valid [NumPorts];
  wren_lookup_rsp_t held_rsp [NumPorts];
  int unsigned rsp_wait [NumPorts];
  int unsigned fence_rsp_wait;
  int unsigned cmd_rsp_wait;
  int unsigned up_count;

  // Reset, and the two cycles the tile takes to leave it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_count <= 0;
    end else if (up_count < 3) begin
      up_count <= up_count + 1;
    end
  end

  wire tile_down = !rst_ni || up_count < 2;
  logic reset_seen = 1'b0;

  // Skip the edge at which a reset clears the flops
  always @(posedge clk_i) reset_seen <= !rst_ni;

  initial begin
    req_valid = '0;
    rsp_ready = '0;
    fence_valid_o = 1'b0;
    fence_rsp_ready_o = 1'b0;
    cmd_valid_o = 1'b0;
    cmd_rsp_ready_o = 1'b0;
    fence_req_o = '0;
    cmd_req_o = '0;
    fence_rsp_wait = 0;
    cmd_rsp_wait = 0;
    for (int p = 0; p < NumPorts; p++) begin
      req_data[p] = '0;
      gap_left[p] = 0;
      next_tag[p] = 0;
      held_valid[p] = 1'b0;
      rsp_wait[p] = 0;
      for (int t = 0; t < NumTags; t++) begin
        busy[p][t] = 1'b0;
        late_reported[p][t] = 1'b0;
      end
    end
  end

  // Find a free tag, round robin
  function automatic int free_tag(int port);
    for (int i = 0; i < NumTags; i++) begin
      int tag = (next_tag[port] + i) % NumTags;
      if (!busy[port][tag]) return tag;
    end
    return -1;
  endfunction

  // Drive and check the lookup ports
  always @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin

      // Check that a tile in reset presents and accepts nothing
      if (tile_down && (rst_ni || reset_seen) && (req_ready[p] || rsp_valid[p])) begin
        fail($sformatf("tile %0d port %s ready or response valid while in reset", Tile, port_name(p)), "lookup port in reset");
      end

      // Drop requests that a reset threw away
      if (!rst_ni) begin
        for (int t = 0; t < NumTags; t++) begin
          if (busy[p][t]) begin
            busy[p][t] = 1'b0;
            outstanding[Tile][p]--;
            lookups_dropped++;
          end
        end
        held_valid[p] = 1'b0;
      end

      // Record an accepted request
      if (req_valid[p] && req_ready[p] && rst_ni) begin
        automatic int tag = req_data[p].tag;
        if (busy[p][tag]) fail($sformatf("tile %0d port %s tag %0d reused while outstanding", Tile, port_name(p), tag));
        busy[p][tag] = 1'b1;
        sent[p][tag] = req_data[p];
        sent_cycle[p][tag] = cycle;
        first_valid[p][tag] = 0;
        late_reported[p][tag] = 1'b0;
        outstanding[Tile][p]++;
        lookups_accepted++;
        model.note_enables(req_data[p], cycle);
        if (traced(req_data[p].vaddr)) begin
          note($sformatf("tile %0d port %s accepted %s", Tile, port_name(p), req_text(req_data[p])));
        end
        progress();
        presenting[Tile][p] = 1'b0;
        req_valid[p] <= 1'b0;
      end

      // Check that a response holds until taken
      if (held_valid[p] && rst_ni) begin
        if (!rsp_valid[p]) begin
          fail($sformatf("tile %0d port %s response valid dropped before it was taken", Tile, port_name(p)));
        end else if (rsp_data[p] != held_rsp[p]) begin
          fail($sformatf("tile %0d port %s response changed before it was taken", Tile, port_name(p)));
        end
      end
      held_valid[p] = rsp_valid[p] && !rsp_ready[p] && rst_ni;
      held_rsp[p] = rsp_data[p];

      // Check a taken response
      if (rsp_valid[p] && rst_ni) begin
        automatic int tag = rsp_data[p].tag;
        if (!busy[p][tag]) begin
          if (rsp_ready[p]) fail($sformatf("tile %0d port %s response %s with no request outstanding for its tag",
                                          Tile, port_name(p), rsp_text(rsp_data[p])));
        end else begin
          if (first_valid[p][tag] == 0) first_valid[p][tag] = cycle;
          if (rsp_ready[p]) begin
            void'(model.check(Tile, p, sent[p][tag], sent_cycle[p][tag], first_valid[p][tag], rsp_data[p]));
            if (traced(sent[p][tag].vaddr)) begin
              note($sformatf("tile %0d port %s answered tag %0d va %h %s accepted %0d: %s", Tile, port_name(p), tag,
                             sent[p][tag].vaddr, access_name(sent[p][tag].access), sent_cycle[p][tag],
                             rsp_text(rsp_data[p])));
            end
            if (first_valid[p][tag] - sent_cycle[p][tag] > ResponseBound) begin
              fail($sformatf("tile %0d port %s tag %0d answered after %0d cycles, bound %0d", Tile, port_name(p),
                             tag, first_valid[p][tag] - sent_cycle[p][tag], ResponseBound));
            end
            if (log_done) begin
              lookup_done_t entry;
              entry.req = sent[p][tag];
              entry.rsp = rsp_data[p];
              entry.accepted = sent_cycle[p][tag];
              entry.answered = first_valid[p][tag];
              done_log[Tile][p].push_back(entry);
            end
            busy[p][tag] = 1'b0;
            outstanding[Tile][p]--;
            lookups_answered++;
            progress();
          end
        end
      end

      // Report requests past the response bound
      if (cycle % 64 == 0) begin
        for (int t = 0; t < NumTags; t++) begin
          if (busy[p][t] && !late_reported[p][t] && cycle - sent_cycle[p][t] > ResponseBound &&
              first_valid[p][t] == 0) begin
            late_reported[p][t] = 1'b1;
            fail($sformatf("tile %0d port %s request %s accepted %0d has no response after %0d cycles",
                           Tile, port_name(p), req_text(sent[p][t]), sent_cycle[p][t], ResponseBound));
          end
        end
      end

      // Present the next request
      if (!rst_ni && !drive_in_reset) begin
        req_valid[p] <= 1'b0;
        presenting[Tile][p] = 1'b0;
      end else if (!(req_valid[p] && !(req_ready[p] && rst_ni)) && (rst_ni || drive_in_reset)) begin
        if (gap_left[p] > 0) begin
          gap_left[p]--;
        end else if (lookup_q[Tile][p].size() > 0 && chance(issue_pct[Tile][p])) begin
          automatic int tag = free_tag(p);
          if (tag >= 0) begin
            automatic lookup_item_t item = lookup_q[Tile][p].pop_front();
            item.req.tag = CoreTagWidth'(tag);
            next_tag[p] = (tag + 1) % NumTags;
            gap_left[p] = item.gap;
            req_data[p] <= item.req;
            req_valid[p] <= 1'b1;
            presenting[Tile][p] = 1'b1;
          end
        end
      end

      // Take every response within ResponseTakeCycles cycles of its valid
      if (rsp_valid[p] && !rsp_ready[p] && rst_ni) rsp_wait[p]++;
      else rsp_wait[p] = 0;
      if (rsp_wait[p] >= ResponseTakeCycles) begin
        fail($sformatf("tile %0d port %s response waited %0d cycles, but the core takes it within %0d", Tile,
                       port_name(p), rsp_wait[p] + 1, ResponseTakeCycles), "core response ready");
      end
      rsp_ready[p] <= chance(rsp_ready_pct[Tile][p]) || rsp_wait[p] + 1 >= ResponseTakeCycles;
    end
  end

  // Fence and command ports
  wren_fence_req_t fence_sent;
  wren_fence_req_t cmd_sent;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reset_seen && (fence_ready_i || cmd_ready_i || fence_rsp_valid_i || cmd_rsp_valid_i)) begin
        fail($sformatf("tile %0d fence or command port active while in reset", Tile), "fence port in reset");
      end
      fence_busy[Tile] = 1'b0;
      cmd_busy[Tile] = 1'b0;
      fence_valid_o <= 1'b0;
      cmd_valid_o <= 1'b0;
      fence_rsp_wait = 0;
      cmd_rsp_wait = 0;
    end else begin

      // Send the next fence
      if (fence_valid_o && fence_ready_i) begin
        fence_valid_o <= 1'b0;
        fence_sent = fence_req_o;
        fence_issue_cycle[Tile] = cycle;
        progress();
      end else if (!fence_valid_o && !fence_busy[Tile] && fence_q[Tile].size() > 0) begin
        fence_req_o <= fence_q[Tile].pop_front();
        fence_valid_o <= 1'b1;
        fence_busy[Tile] = 1'b1;
      end

      // Complete the fence
      if (fence_rsp_valid_i && fence_rsp_ready_o) begin
        if (!fence_busy[Tile] || fence_valid_o) begin
          fail($sformatf("tile %0d fence response with no fence in progress", Tile));
        end else begin
          fence_done_cycle[Tile] = cycle;
          fence_status[Tile] = fence_rsp_i.status;
          fences_done++;
          if (fence_rsp_i.status == StatusFailed) begin
            if (!allow_failed_status) fail($sformatf("tile %0d fence completed with failed status", Tile));
          end else begin
            model.fence_done(Tile, fence_sent, fence_issue_cycle[Tile], cycle);
          end
          fence_busy[Tile] = 1'b0;
          progress();
        end
      end
      if (fence_rsp_valid_i && !fence_rsp_ready_o) fence_rsp_wait++;
      else fence_rsp_wait = 0;
      fence_rsp_ready_o <= chance(fence_rsp_ready_pct[Tile]) || fence_rsp_wait + 1 >= ResponseTakeCycles;

      // Send the next command
      if (cmd_valid_o && cmd_ready_i) begin
        cmd_valid_o <= 1'b0;
        cmd_sent = cmd_req_o;
        cmd_issue_cycle[Tile] = cycle;
        progress();
      end else if (!cmd_valid_o && !cmd_busy[Tile] && cmd_q[Tile].size() > 0) begin
        cmd_req_o <= cmd_q[Tile].pop_front();
        cmd_valid_o <= 1'b1;
        cmd_busy[Tile] = 1'b1;
      end

      // Command completion, only after the fabric acknowledged
      if (cmd_rsp_valid_i && cmd_rsp_ready_o) begin
        if (!cmd_busy[Tile] || cmd_valid_o) begin
          fail($sformatf("tile %0d command response with no command in progress", Tile));
        end else begin
          cmd_done_cycle[Tile] = cycle;
          cmd_status[Tile] = cmd_rsp_i.status;
          fences_done++;
          // A test that scripts the fabric's acks checks each completion against its own ack or timeout
          if (!cl_ack_scripted[Tile] &&
              (cl_out_ack_cycle[Tile] < cmd_issue_cycle[Tile] || cl_out_accept_cycle[Tile] < cmd_issue_cycle[Tile])) begin
            fail($sformatf("tile %0d command issued %0d completed before its cluster-port invalidate was acknowledged",
                           Tile, cmd_issue_cycle[Tile]));
          end
          if (cl_out_ack_failed[Tile] && cmd_rsp_i.status != StatusFailed) begin
            fail($sformatf("tile %0d command issued %0d completed with OK status after the fabric acknowledged it as failed",
                           Tile, cmd_issue_cycle[Tile]), "command status after a failed fabric acknowledgement");
          end
          if (cmd_rsp_i.status == StatusFailed) begin
            if (!allow_failed_status) fail($sformatf("tile %0d command completed with failed status", Tile));
          end else begin
            model.fence_done(-1, cmd_sent, cmd_issue_cycle[Tile], cycle);
          end
          cmd_busy[Tile] = 1'b0;
          progress();
        end
      end
      if (cmd_rsp_valid_i && !cmd_rsp_ready_o) cmd_rsp_wait++;
      else cmd_rsp_wait = 0;
      cmd_rsp_ready_o <= chance(fence_rsp_ready_pct[Tile]) || cmd_rsp_wait + 1 >= ResponseTakeCycles;
    end
  end

endmodule
