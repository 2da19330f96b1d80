// Translation cross-check against the virt machine

  typedef struct {
    string scheme;
    logic [63:0] va;
    logic [63:0] frame;
  } xcheck_load_t;

  // Read the table image into memory and return the two roots
  task automatic xcheck_read_image(string path, output longint unsigned sv39_root,
                                   output longint unsigned sv48_root, output bit ok);
    int fd;
    string line;
    string scheme;
    longint unsigned addr;
    longint unsigned value;
    int unsigned words = 0;
    bit have_sv39 = 1'b0;
    bit have_sv48 = 1'b0;
    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("xcheck: cannot open the table image %s", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "pte %h %h", addr, value) == 2) begin
        mem.write(addr, value, 8'hff, "init");
        words++;
      end else if ($sscanf(line, "root %s %h", scheme, value) == 2) begin
        if (scheme == "sv39") begin
          sv39_root = value;
          have_sv39 = 1'b1;
        end else if (scheme == "sv48") begin
          sv48_root = value;
          have_sv48 = 1'b1;
        end
      end
    end
    $fclose(fd);
    note($sformatf("xcheck: %0d table words loaded, roots sv39 %h sv48 %h", words, sv39_root, sv48_root));
    if (!have_sv39 || !have_sv48 || words == 0) begin
      fail("xcheck: the table image lacks a root or its entries");
      return;
    end
    ok = 1'b1;
  endtask

  // Read the loads that the virt machine made
  task automatic xcheck_read_loads(string path, ref xcheck_load_t loads[$], output bit ok);
    int fd;
    string line;
    xcheck_load_t load;
    ok = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("xcheck: cannot open the load list %s", path));
      return;
    end
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "load %s %h %h", load.scheme, load.va, load.frame) == 3) begin
        loads.push_back(load);
      end
    end
    $fclose(fd);
    note($sformatf("xcheck: %0d loads read", loads.size()));
    if (loads.size() == 0) begin
      fail("xcheck: the load list is empty");
      return;
    end
    ok = 1'b1;
  endtask

  function automatic wren_ctx_t xcheck_ctx(string scheme, longint unsigned root);
    wren_ctx_t c = '0;
    c.satp_mode = (scheme == "sv39") ? SatpModeSv39 : SatpModeSv48;
    c.satp_asid = (scheme == "sv39") ? AsidWidth'(16'h39) : AsidWidth'(16'h48);
    c.satp_ppn = PpnWidth'(root);
    c.adue = 1'b1;
    c.vs_adue = 1'b1;
    return c;
  endfunction

  // Look every loaded address up on every tile and compare the tile, the model and the machine
  task automatic test_xcheck();
    string image_path;
    string loads_path;
    longint unsigned sv39_root;
    longint unsigned sv48_root;
    xcheck_load_t loads[$];
    logic [63:0] frame_of[string];
    int unsigned compared = 0;
    bit ok;

    if (!$value$plusargs("xcheck_image=%s", image_path) || !$value$plusargs("xcheck_loads=%s", loads_path)) begin
      fail("xcheck: +xcheck_image and +xcheck_loads are required");
      return;
    end
    xcheck_read_image(image_path, sv39_root, sv48_root, ok);
    if (!ok) return;
    xcheck_read_loads(loads_path, loads, ok);
    if (!ok) return;

    // Issue each load on both data ports of every tile
    wait_drain();
    log_done = 1'b1;
    foreach (loads[i]) begin
      wren_ctx_t ctx = xcheck_ctx(loads[i].scheme, loads[i].scheme == "sv39" ? sv39_root : sv48_root);
      frame_of[$sformatf("%s %h", loads[i].scheme, loads[i].va)] = loads[i].frame;
      for (int t = 0; t < NumTiles; t++) begin
        lookup(t, PortData0, make_req(loads[i].va, AccLoad, PrivS, ctx));
        lookup(t, PortData1, make_req(loads[i].va, AccLoad, PrivS, ctx));
      end
    end
    note($sformatf("xcheck: %0d lookups queued", loads.size() * NumTiles * 2));
    wait_idle("cross-check lookups");

    // Compare each answer with the model's walk and the machine's load
    for (int t = 0; t < NumTiles; t++) begin
      for (int p = PortData0; p <= PortData1; p++) begin
        foreach (done_log[t][p][i]) begin
          lookup_done_t entry = done_log[t][p][i];
          string scheme = (entry.req.ctx.satp_mode == SatpModeSv39) ? "sv39" : "sv48";
          string key = $sformatf("%s %h", scheme, entry.req.vaddr);
          wren_result legal[$];
          bit single;
          model.expected(t, entry.req, entry.accepted, entry.answered, legal);

          // Accept several legal results only when they agree, as the entries of a 64 KiB range do
          single = legal.size() != 0;
          foreach (legal[j]) begin
            if (legal[j].fault != FaultNone || legal[j].ppn != legal[0].ppn) single = 1'b0;
          end
          if (!frame_of.exists(key)) begin
            fail($sformatf("xcheck: tile %0d answered %s, which the machine never loaded", t, key));
          end else if (!single) begin
            fail($sformatf("xcheck: model has no single translation for %s", key));
          end else if (entry.rsp.fault != FaultNone || entry.rsp.ppn != legal[0].ppn
                       || 64'(legal[0].ppn) != frame_of[key]) begin
            fail($sformatf("xcheck: %s tile %0d port %s %s, model ppn %h, machine frame %h", key, t, port_name(p),
                           rsp_text(entry.rsp), legal[0].ppn, frame_of[key]));
          end else begin
            pass_check();
          end
          compared++;
        end
      end
    end
    log_done = 1'b0;
    note($sformatf("xcheck: %0d answers compared with the model and the machine", compared));
    if (compared != loads.size() * NumTiles * 2) begin
      fail($sformatf("xcheck: %0d answers for %0d lookups", compared, loads.size() * NumTiles * 2));
    end
  endtask
