// Cluster port acks

  localparam logic [11:0] RegFabricCtrl = 12'h050;
  localparam logic [11:0] AckRegRasStatus = 12'h080;
  localparam int unsigned AckTimeout = 3000;
  localparam logic [31:0] StrayAckInfo = 32'h0000_0400;
  localparam logic [31:0] FabricTimeoutInfo = 32'h0000_0100;

  // Cycles from the fabric side's answer to the response handshake, with the core's own wait
  localparam int unsigned AckResponseSlack = 4 + 16;

  // SDN_FATAL information of a fabric timeout, with the epoch field of the command's tag
  function automatic logic [31:0] ack_timeout_info(int tile, int handshake);
    return FabricTimeoutInfo | (32'(cl_out_tags[tile][handshake].epoch) << 16);
  endfunction

  // Commands of the tests, each on a page of its own
  function automatic wren_fence_req_t ack_command(int index);
    return make_fence(FenceSfenceVma, 1'b1, 64'h6100_0000 + 64'(index) * 64'h1000, 1'b0, '0, '0);
  endfunction

  // Set FABRIC_CTRL on a tile and read it back
  task automatic ack_set_timeout(int tile, int unsigned timeout);
    logic [31:0] data;
    bit err;
    apb_access(tile, 1'b1, RegFabricCtrl, 32'(timeout), data, err);
    apb_access(tile, 1'b0, RegFabricCtrl, '0, data, err);
    if (err || data != 32'(timeout)) begin
      fail($sformatf("tile %0d FABRIC_CTRL reads %h with error %0d after a write of %h", tile, data, err, 32'(timeout)),
           "FABRIC_CTRL write");
    end else begin
      pass_check();
    end
  endtask

  // Wait for the next handshake of a tile's outbound invalidate, and return its index
  task automatic ack_wait_handshake(string what, int tile, int unsigned limit, output int index);
    int earlier = cl_out_handshakes[tile].size();
    longint unsigned start = cycle;
    while (cl_out_handshakes[tile].size() == earlier && cycle - start < limit) step(1);
    if (cl_out_handshakes[tile].size() == earlier) begin
      fail($sformatf("%s: tile %0d handed no outbound invalidate to the fabric within %0d cycles", what, tile, limit),
           "outbound handshake");
      index = -1;
    end else begin
      index = earlier;
      note($sformatf("%s: tile %0d handed its outbound invalidate over in cycle %0d", what, tile,
                     cl_out_handshakes[tile][index]));
    end
  endtask

  // Queue an ack of the handshake given by its index, in a cycle counted from that handshake
  function automatic void ack_send(int tile, int handshake, longint unsigned at, bit failed = 1'b0);
    cl_ack_t ack;
    ack.at = at;
    ack.handshake = handshake;
    ack.failed = failed;
    cl_ack_script[tile].push_back(ack);
  endfunction

  // Wait for the command in progress to complete, or give up after the limit
  task automatic ack_wait_command(int tile, int unsigned limit, output bit done);
    longint unsigned start = cycle;
    while ((cmd_busy[tile] || cmd_q[tile].size() > 0) && cycle - start < limit) step(1);
    done = !cmd_busy[tile] && cmd_q[tile].size() == 0;
  endtask

  // Check that a command completed after its own ack and with the status it names. The response also
  // waits for the command's shootdown in the cluster, so only its earliest cycle is checked.
  function automatic void ack_expect_done(string what, int tile, longint unsigned own_ack, wren_status_e want);
    if (cmd_done_cycle[tile] <= own_ack) begin
      fail($sformatf("%s: tile %0d completed the command in cycle %0d, before or in the cycle of its own ack in cycle %0d",
                     what, tile, cmd_done_cycle[tile], own_ack), "command completed by an ack that does not name it");
    end else begin
      pass_check();
    end
    if (cmd_status[tile] != want) begin
      fail($sformatf("%s: tile %0d command completed with %s status, expected %s", what, tile,
                     status_name(cmd_status[tile]), status_name(want)), "command status");
    end else begin
      pass_check();
    end
  endfunction

  // Wait for a command whose ack never comes to time out, and reset the tile when it hangs
  task automatic ack_expect_timeout(string what, int tile, longint unsigned handshake);
    longint unsigned expire = handshake + AckTimeout + 1;
    bit done;
    ack_wait_command(tile, AckTimeout + 1000, done);
    if (!done) begin
      fail($sformatf("%s: tile %0d command handed over in cycle %0d is still in progress in cycle %0d, expected the timeout from cycle %0d",
                     what, tile, handshake, cycle, expire), "command timed out without an ack");
      note($sformatf("tile %0d is reset to free its command port", tile));
      reset_tile(tile, 4);
      step(2000);
      return;
    end
    if (cmd_done_cycle[tile] < expire || cmd_done_cycle[tile] > expire + AckResponseSlack) begin
      fail($sformatf("%s: tile %0d command handed over in cycle %0d completed in cycle %0d, expected from cycle %0d to %0d",
                     what, tile, handshake, cmd_done_cycle[tile], expire, expire + AckResponseSlack),
           "command timed out without an ack");
    end else begin
      pass_check();
    end
    if (cmd_status[tile] != StatusFailed) begin
      fail($sformatf("%s: tile %0d command timed out with %s status, expected failed", what, tile,
                     status_name(cmd_status[tile])), "command timed out without an ack");
    end else begin
      pass_check();
    end
  endtask

  // Check the records of every tile. The tile named has an UNEXPECTED record of the stray acks and an
  // SDN_FATAL record of a fabric timeout when they are expected, and every other record is clear.
  task automatic ack_expect_records(string what, int tile, int unsigned stray, logic [31:0] stray_info, bit timed_out,
                                    logic [31:0] timeout_info);
    longint unsigned start = cycle;

    // Let every scripted ack arrive and be recorded
    while (cl_ack_script[tile].size() > 0 && cycle - start < 20000) step(1);
    step(20);
    for (int t = 0; t < NumTiles; t++) begin
      logic [31:0] ras;
      logic [13:0] want = '0;
      if (t == tile && stray > 0) want[AuditRecordUnexpected] = 1'b1;
      if (t == tile && timed_out) want[RecordSdnFatal] = 1'b1;
      read_reg(t, AckRegRasStatus, ras);
      if (ras[13:0] != want) begin
        fail($sformatf("%s: tile %0d RAS_STATUS %h, expected valid records %b", what, t, ras, want),
             "records after the acks");
      end else begin
        pass_check();
      end
    end
    if (stray > 0) ack_expect_record(what, tile, AuditRecordUnexpected, 2'd2, stray, stray_info);
    if (timed_out) ack_expect_record(what, tile, RecordSdnFatal, 2'd3, 1, timeout_info);
  endtask

  task automatic ack_expect_record(string what, int tile, int record, logic [1:0] severity, int unsigned count,
                                   logic [31:0] info_want);
    logic [31:0] status;
    logic [31:0] info;
    string name = (record == RecordSdnFatal) ? "SDN_FATAL" : "UNEXPECTED";
    read_reg(tile, 12'(12'h100 + 8 * record), status);
    read_reg(tile, 12'(12'h104 + 8 * record), info);
    note($sformatf("%s: tile %0d %s record %h, information %h", what, tile, name, status, info));
    if (!status[0] || status[2:1] != severity || status[31:16] != 16'(count) || status[3] != (count > 1)) begin
      fail($sformatf("%s: tile %0d %s record %h, expected valid with severity %0d and count %0d", what, tile, name,
                     status, severity, count), $sformatf("%s record", name));
    end else begin
      pass_check();
    end
    if (info != info_want) begin
      fail($sformatf("%s: tile %0d %s information %h, expected %h", what, tile, name, info, info_want),
           $sformatf("%s information", name));
    end else begin
      pass_check();
    end
  endtask

  // Start a test with the fabric's acks scripted on one tile
  task automatic ack_start(int tile);
    wait_drain();
    cl_ack_scripted[tile] = 1'b1;
    clear_records();
  endtask

  // Second ack of a command after the next command's handshake
  task automatic test_cluster_ack_duplicate();
    int tile = NumTiles - 1;
    int first;
    int second;
    bit done;
    ack_start(tile);

    // Complete the first command at its own ack
    note($sformatf("tile %0d: a command acked once", tile));
    cmd_q[tile].push_back(ack_command(0));
    ack_wait_handshake("first command", tile, 20000, first);
    if (first < 0) return;
    ack_send(tile, first, cl_out_handshakes[tile][first] + 20);
    ack_wait_command(tile, 20000, done);
    if (!done) fail($sformatf("tile %0d: the first command did not complete", tile), "command completion at its ack");
    else ack_expect_done("first command", tile, cl_out_handshakes[tile][first] + 20, StatusOk);

    // Ack the first command again, as failed, after the second command's handshake, then the second
    note($sformatf("tile %0d: a second ack of the first command, as failed, after the next command's handshake", tile));
    allow_failed_status = 1'b1;
    cmd_q[tile].push_back(ack_command(1));
    ack_wait_handshake("second command", tile, 20000, second);
    if (second < 0) return;
    ack_send(tile, first, cl_out_handshakes[tile][second] + 5, 1'b1);
    ack_send(tile, second, cl_out_handshakes[tile][second] + 300);
    ack_wait_command(tile, 20000, done);
    if (!done) fail($sformatf("tile %0d: the second command did not complete", tile), "command completion at its ack");
    else ack_expect_done("second command", tile, cl_out_handshakes[tile][second] + 300, StatusOk);
    allow_failed_status = 1'b0;
    ack_expect_records("duplicate ack", tile, 1, StrayAckInfo | 32'h1, 1'b0, '0);
  endtask

  // Ack one cycle before the handshake of an offered command
  task automatic test_cluster_ack_early();
    int tile = 1 % NumTiles;
    int taken;
    bit done;
    ack_start(tile);
    ack_set_timeout(tile, AckTimeout);

    // Stray early ack, then the command's own ack
    note($sformatf("tile %0d: an ack one cycle before the handshake, then the command's own ack", tile));
    cl_ack_early[tile] = 1'b1;
    step(4);
    cmd_q[tile].push_back(ack_command(2));
    ack_wait_handshake("command acked early", tile, 20000, taken);
    if (taken < 0) return;
    if (cl_out_handshakes[tile][taken] != cl_early_ack_cycle[tile] + 1) begin
      fail($sformatf("tile %0d: early ack in cycle %0d and handshake in cycle %0d, expected one cycle apart", tile,
                     cl_early_ack_cycle[tile], cl_out_handshakes[tile][taken]), "early ack placement");
    end
    ack_send(tile, taken, cl_out_handshakes[tile][taken] + 40);
    ack_wait_command(tile, AckTimeout + 1000, done);
    if (!done) begin
      fail($sformatf("tile %0d: the command acked early did not complete after its own ack", tile),
           "command completion at its ack");
      reset_tile(tile, 4);
      step(2000);
    end else begin
      ack_expect_done("command acked early", tile, cl_out_handshakes[tile][taken] + 40, StatusOk);
    end
    ack_expect_records("early ack, then the own ack", tile, 1, StrayAckInfo, 1'b0, '0);

    // Stray early ack and no other, so the command times out
    note($sformatf("tile %0d: an ack one cycle before the handshake and none after it", tile));
    clear_records();
    ack_set_timeout(tile, AckTimeout);
    allow_failed_status = 1'b1;
    cl_ack_early[tile] = 1'b1;
    step(4);
    cmd_q[tile].push_back(ack_command(3));
    ack_wait_handshake("command acked only early", tile, 20000, taken);
    if (taken < 0) return;
    ack_expect_timeout("command acked only early", tile, cl_out_handshakes[tile][taken]);
    allow_failed_status = 1'b0;
    ack_expect_records("early ack only", tile, 1, StrayAckInfo, 1'b1, ack_timeout_info(tile, taken));

    // The next command completes at its own ack
    ack_expect_next("command after the early acks", tile, 4);
  endtask

  // Send the next command and ack it normally
  task automatic ack_expect_next(string what, int tile, int index);
    int taken;
    bit done;
    clear_records();
    cmd_q[tile].push_back(ack_command(index));
    ack_wait_handshake(what, tile, 20000, taken);
    if (taken < 0) return;
    ack_send(tile, taken, cl_out_handshakes[tile][taken] + 10);
    ack_wait_command(tile, 20000, done);
    if (!done) fail($sformatf("%s: tile %0d did not complete the command", what, tile), "command completion at its ack");
    else ack_expect_done(what, tile, cl_out_handshakes[tile][taken] + 10, StatusOk);
    ack_expect_records(what, tile, 0, '0, 1'b0, '0);
  endtask

  // No ack at all
  task automatic test_cluster_ack_missing();
    int tile = 0;
    int taken;
    bit done;
    ack_start(tile);
    ack_set_timeout(tile, AckTimeout);

    // Fences and inbound invalidates go on while the command waits
    note($sformatf("tile %0d: a command that the fabric never acks, with fences and inbound invalidates meanwhile", tile));
    allow_failed_status = 1'b1;
    cmd_q[tile].push_back(ack_command(5));
    ack_wait_handshake("command never acked", tile, 20000, taken);
    if (taken < 0) return;
    for (int t = 0; t < NumTiles; t++) begin
      if (t != tile) fence_q[t].push_back(ack_command(6 + t));
      cluster_in_q[t].push_back(ack_command(6 + NumTiles + t));
    end
    ack_wait_others(tile, cl_out_handshakes[tile][taken] + AckTimeout);
    ack_expect_timeout("command never acked", tile, cl_out_handshakes[tile][taken]);
    allow_failed_status = 1'b0;
    ack_expect_records("no ack", tile, 0, '0, 1'b1, ack_timeout_info(tile, taken));

    // The next command completes at its own ack
    ack_expect_next("command after the timeout", tile, 6 + 2 * NumTiles);
  endtask

  // Wait for the fences of the other tiles and the inbound invalidates of every tile, which must complete
  // while a command waits for its ack
  task automatic ack_wait_others(int tile, longint unsigned deadline);
    bit busy = 1'b1;
    while (busy && cycle < deadline) begin
      busy = 1'b0;
      for (int t = 0; t < NumTiles; t++) begin
        if (t != tile && (fence_q[t].size() > 0 || fence_busy[t])) busy = 1'b1;
        if (cluster_in_q[t].size() > 0 || cl_in_busy[t]) busy = 1'b1;
      end
      step(1);
    end
    if (busy) begin
      fail($sformatf("fences and inbound invalidates still in progress in cycle %0d, while tile %0d waited for its ack",
                     cycle, tile), "shootdowns while a command waits");
      report_pending();
    end else begin
      pass_check();
      note($sformatf("every fence and inbound invalidate completed by cycle %0d while tile %0d waited for its ack", cycle,
                     tile));
    end
  endtask

  // Reset of tile 0 with an ack pending. The next command waits at the command port through the reset, so
  // it is offered in the first cycle after it, and the ack of the earlier command arrives after its handshake.
  task automatic test_cluster_ack_reset();
    int tile = 0;
    int old_command;
    int new_command;
    bit done;
    ack_start(tile);

    // Hand a command over and let its shootdown end
    note($sformatf("tile %0d: a command handed over, then the tile is reset before its ack", tile));
    cmd_q[tile].push_back(ack_command(7 + 2 * NumTiles));
    ack_wait_handshake("command before the reset", tile, 20000, old_command);
    if (old_command < 0) return;
    step(500);
    clear_records();

    // Reset the tile with the next command queued
    @(negedge clk_i);
    rst_no[tile] = 1'b0;
    tile_in_reset[tile] = 1'b1;
    note($sformatf("tile %0d reset for 4 cycles, with a command queued at its command port", tile));
    step(4);
    cmd_q[tile].push_back(ack_command(8 + 2 * NumTiles));
    @(negedge clk_i);
    rst_no[tile] = 1'b1;
    tile_in_reset[tile] = 1'b0;
    tile_up_cycle[tile] = cycle + 2;

    // Ack the command from before the reset after the next command's handshake, then the next command
    ack_wait_handshake("command after the reset", tile, 20000, new_command);
    if (new_command < 0) return;
    note($sformatf("tile %0d: tag %h before the reset, %h after it", tile, cl_out_tags[tile][old_command],
                   cl_out_tags[tile][new_command]));
    if (cl_out_tags[tile][new_command] == cl_out_tags[tile][old_command]) begin
      fail($sformatf("tile %0d: the command after the reset carries tag %h, the tag of the command before it", tile,
                     cl_out_tags[tile][new_command]), "tag after a reset");
    end else begin
      pass_check();
    end
    ack_send(tile, old_command, cl_out_handshakes[tile][new_command] + 5);
    ack_send(tile, new_command, cl_out_handshakes[tile][new_command] + 300);
    ack_wait_command(tile, 20000, done);
    if (!done) fail($sformatf("tile %0d: the command after the reset did not complete", tile), "command completion at its ack");
    else ack_expect_done("command after the reset", tile, cl_out_handshakes[tile][new_command] + 300, StatusOk);
    ack_expect_records("ack of a command from before the reset", tile, 1, StrayAckInfo, 1'b0, '0);
  endtask
