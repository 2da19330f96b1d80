// Translation reference model

package wren_tb_ref_pkg;
  import wren_pkg::*;
  import wren_tb_pkg::*;

  localparam int StageS = 0;
  localparam int StageVs = 1;
  localparam int StageG = 2;
  localparam longint unsigned Never = 64'hffff_ffff_ffff_ffff;

  // Completed fence, with the tile it binds (-1 for every tile)
  typedef struct {
    wren_fence_req_t op;
    int tile;
    longint unsigned issued;
    longint unsigned done;
  } fence_rec_t;

  // A legal result, or a walk still in progress
  class wren_result;
    wren_fault_e fault;
    logic [GpaWidth-1:0] gpa;
    bit implicit_access;
    logic [PpnWidth-1:0] ppn;
    int level;
    bit napot;
    logic [1:0] pbmt;
    bit global_map;
    longint unsigned table_ppn;
    longint unsigned ad_addr[$];
    logic [63:0] ad_mask[$];
    longint unsigned ad_from[$];
    bit ad_napot[$];
    string path;

    function new();
      fault = FaultNone;
      gpa = '0;
      implicit_access = 1'b0;
      ppn = '0;
      level = -1;
      napot = 1'b0;
      pbmt = 2'd0;
      global_map = 1'b0;
      table_ppn = 0;
      path = "";
    endfunction

    function wren_result copy();
      wren_result other = new();
      other.fault = fault;
      other.gpa = gpa;
      other.implicit_access = implicit_access;
      other.ppn = ppn;
      other.level = level;
      other.napot = napot;
      other.pbmt = pbmt;
      other.global_map = global_map;
      other.table_ppn = table_ppn;
      other.ad_addr = ad_addr;
      other.ad_mask = ad_mask;
      other.ad_from = ad_from;
      other.ad_napot = ad_napot;
      other.path = path;
      return other;
    endfunction

    function void add_ad(longint unsigned addr, logic [63:0] mask, longint unsigned from, bit napot_group);
      ad_addr.push_back(addr);
      ad_mask.push_back(mask);
      ad_from.push_back(from);
      ad_napot.push_back(napot_group);
    endfunction

    function void take_ad(wren_result other);
      foreach (other.ad_addr[i]) add_ad(other.ad_addr[i], other.ad_mask[i], other.ad_from[i], other.ad_napot[i]);
    endfunction

    function wren_size_e size();
      case (level)
        0: return napot ? Size64K : Size4K;
        1: return Size2M;
        2: return Size1G;
        3: return Size512G;
        default: return Size4K;
      endcase
    endfunction

    function string text();
      string ad = "";
      foreach (ad_addr[i]) ad = {ad, $sformatf(" ad@%h/%h", ad_addr[i], ad_mask[i])};
      case (fault)
        FaultNone: return $sformatf("{ok ppn %h size %0d pbmt %0d%s}", ppn, size(), pbmt, ad);
        FaultGuest: return $sformatf("{guest-page-fault gpa %h implicit %0d}", gpa, implicit_access);
        default: return $sformatf("{%s}", fault_name(fault));
      endcase
    endfunction
  endclass

  // Run of accepted lookups that gave one PBMTE enable the same value
  typedef struct {
    bit value;
    longint unsigned from;
    longint unsigned till;
  } enable_run_t;

  localparam int EnablePbmte = 0;
  localparam int EnableVsPbmte = 1;

  // Global leaf of another space that a lookup of any ASID at its address may receive
  typedef struct {
    logic [63:0] va;
    wren_size_e size;
    longint unsigned ppn;
    logic [63:0] flags;
    logic [1:0] pbmt;
  } foreign_global_t;

  class wren_ref;
    fence_rec_t fences[$];
    foreign_global_t foreign_globals[$];
    longint unsigned checked;
    longint unsigned mismatches;
    enable_run_t enable_runs[2][$];

    // Stages walked with a PBMTE enable that an earlier lookup gave
    bit stale_enable[2];
    longint unsigned stale_last[2];

    // Cycles from acceptance to the miss retry limit of each tile whose test set one, and the access
    // faults answered at that limit
    longint unsigned retry_limit[int];
    longint unsigned retry_faults;

    function new();
      checked = 0;
      mismatches = 0;
      retry_faults = 0;
      stale_enable = '{1'b0, 1'b0};
      stale_last = '{0, 0};
    endfunction

    // Record the PBMTE enables of an accepted lookup
    function void note_enables(wren_lookup_req_t req, longint unsigned accepted);
      if (req.priv == PrivM) return;
      note_enable(EnablePbmte, req.ctx.pbmte, accepted);
      if (req.virt) note_enable(EnableVsPbmte, req.ctx.vs_pbmte, accepted);
    endfunction

    function void note_enable(int which, bit value, longint unsigned accepted);
      int last = enable_runs[which].size() - 1;
      if (last >= 0 && enable_runs[which][last].value == value) begin
        if (accepted > enable_runs[which][last].till) enable_runs[which][last].till = accepted;
      end else begin
        enable_run_t run;
        run.value = value;
        run.from = accepted;
        run.till = accepted;
        enable_runs[which].push_back(run);
      end
    endfunction

    // Latest cycle before a lookup at which an enable had a value, or 0 for none
    function longint unsigned enable_seen(int which, bit value, longint unsigned limit);
      for (int i = enable_runs[which].size() - 1; i >= 0; i--) begin
        if (enable_runs[which][i].value == value && enable_runs[which][i].from < limit) begin
          return (enable_runs[which][i].till < limit) ? enable_runs[which][i].till : limit - 1;
        end
      end
      return 0;
    endfunction

    // Record a completed fence
    function void fence_done(int tile, wren_fence_req_t op, longint unsigned issued,
                             longint unsigned done);
      fence_rec_t rec;
      rec.op = op;
      rec.tile = tile;
      rec.issued = issued;
      rec.done = done;
      fences.push_back(rec);
    endfunction

    // Whether a fence orders a VS or single-stage entry
    function bit covers_va(wren_fence_req_t op, bit leaf, int level, logic [63:0] va,
                           logic [AsidWidth-1:0] asid, bit global_map);
      if (op.use_id && (global_map || op.asid != asid)) return 1'b0;
      if (op.use_addr) begin
        if (!leaf) return 1'b0;
        return ((op.addr[47:0] ^ va[47:0]) >> (12 + 9 * level)) == 0;
      end
      return 1'b1;
    endfunction

    // Issue cycle of the latest fence that orders this entry for this lookup
    function longint unsigned floor_of(int tile, longint unsigned accepted, int stage, bit leaf,
                                       int level, logic [63:0] addr, logic [AsidWidth-1:0] asid,
                                       logic [VmidWidth-1:0] vmid, bit global_map);
      longint unsigned floor = 0;
      foreach (fences[i]) begin
        bit covered = 1'b0;
        if (fences[i].done >= accepted) continue;
        if (fences[i].tile >= 0 && fences[i].tile != tile) continue;
        case (fences[i].op.kind)
          FenceSfenceVma: begin
            if (stage == StageS) covered = covers_va(fences[i].op, leaf, level, addr, asid, global_map);
          end
          FenceHfenceVvma: begin
            if (stage == StageVs && fences[i].op.vmid == vmid) begin
              covered = covers_va(fences[i].op, leaf, level, addr, asid, global_map);
            end
          end
          default: begin
            if (stage == StageG && (!fences[i].op.use_id || fences[i].op.vmid == vmid)) begin
              if (fences[i].op.use_addr) begin
                covered = leaf && (((fences[i].op.addr[49:0] ^ addr[49:0]) >> (12 + 9 * level)) == 0);
              end else begin
                covered = 1'b1;
              end
            end
          end
        endcase
        if (covered && fences[i].issued > floor) floor = fences[i].issued;
      end
      return floor;
    endfunction

    // Candidate entries at one address that this lookup may have used
    function void candidates(int tile, longint unsigned accepted, longint unsigned till, int stage,
                             int level, longint unsigned addr, logic [63:0] va,
                             logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid,
                             bit parent_global, ref logic [63:0] picked[$],
                             ref longint unsigned picked_start[$]);
      logic [63:0] values[$];
      longint unsigned starts[$];
      longint unsigned ends[$];
      picked.delete();
      picked_start.delete();
      mem.history(addr, till, values, starts, ends);
      foreach (values[i]) begin
        bit pointer = values[i][0] && values[i][3:1] == 3'b000;
        bit global_map = parent_global || (stage != StageG && values[i][5]);
        longint unsigned floor = floor_of(tile, accepted, stage, !pointer, level, va, asid, vmid, global_map);
        int which = (stage == StageVs) ? EnableVsPbmte : EnablePbmte;

        // Keep a leaf read under an earlier enable only if no covering fence followed that lookup
        if (!pointer && stale_enable[which] && stale_last[which] <= floor) continue;
        if (ends[i] > floor) begin
          picked.push_back(values[i]);
          picked_start.push_back(starts[i]);
        end
      end
    endfunction

    // Candidates of an entry, with the 64 KiB leaves of the other entries of its group at level 0
    function void group_candidates(int tile, longint unsigned accepted, longint unsigned till,
                                   int stage, int level, longint unsigned addr, logic [63:0] va,
                                   logic [AsidWidth-1:0] asid, logic [VmidWidth-1:0] vmid,
                                   bit parent_global, ref logic [63:0] picked[$],
                                   ref longint unsigned picked_start[$], ref bit picked_sibling[$]);
      candidates(tile, accepted, till, stage, level, addr, va, asid, vmid, parent_global, picked,
                 picked_start);
      picked_sibling.delete();
      foreach (picked[i]) picked_sibling.push_back(1'b0);
      if (level != 0) return;

      // Add the N leaves that a walk of another page of the range may have cached
      for (int slot = 0; slot < 16; slot++) begin
        longint unsigned sibling = (addr & ~64'h78) + 8 * slot;
        logic [63:0] values[$];
        longint unsigned starts[$];
        if (sibling == addr || mem.err_of(sibling) != RespOkay) continue;
        candidates(tile, accepted, till, stage, level, sibling, va, asid, vmid, parent_global, values,
                   starts);
        foreach (values[i]) begin
          if (!values[i][0] || values[i][3:1] == 3'b000 || !values[i][63]) continue;
          picked.push_back(values[i]);
          picked_start.push_back(starts[i]);
          picked_sibling.push_back(1'b1);
        end
      end
    endfunction

    function bit reserved_bits(logic [63:0] pte, bit pbmte);
      if ((pte & PteReserved) != 0) return 1'b1;
      if (pte[62:61] == 2'd3) return 1'b1;
      if (pte[62:61] != 2'd0 && !pbmte) return 1'b1;
      return 1'b0;
    endfunction

    // G-stage translation of one guest physical address
    function void g_walk(wren_lookup_req_t req, int tile, longint unsigned accepted,
                         longint unsigned till, logic [63:0] gpa, wren_access_e access,
                         bit implicit_access, ref wren_result out[$]);
      wren_result work[$];
      wren_result start;
      int top;
      int gbits;
      out.delete();

      // Pass a bare G stage through
      if (req.ctx.hgatp_mode == SatpModeBare) begin
        wren_result bare = new();
        bare.ppn = PpnWidth'(gpa >> 12);
        bare.level = 9;
        out.push_back(bare);
        return;
      end

      top = (req.ctx.hgatp_mode == SatpModeSv39) ? 2 : 3;
      gbits = (top == 2) ? 41 : 50;

      // Reject guest addresses past the G-stage width
      if ((gpa >> gbits) != 0) begin
        wren_result wide = new();
        wide.fault = FaultGuest;
        wide.gpa = GpaWidth'(gpa);
        wide.implicit_access = implicit_access;
        out.push_back(wide);
        return;
      end

      start = new();
      start.level = top;
      start.table_ppn = req.ctx.hgatp_ppn & ~44'h3;
      work.push_back(start);
      while (work.size() > 0) begin
        wren_result step = work.pop_front();
        longint unsigned index = gpa >> (12 + 9 * step.level);
        longint unsigned addr;
        logic [63:0] values[$];
        longint unsigned starts[$];
        bit siblings[$];
        index = (step.level == top) ? (index & 64'h7ff) : (index & 64'h1ff);
        addr = (step.table_ppn << 12) + index * 8;

        // Fault a bus error on the entry read
        if (mem.err_of(addr) != RespOkay) begin
          wren_result bad = step.copy();
          bad.fault = FaultAccess;
          out.push_back(bad);
          continue;
        end

        group_candidates(tile, accepted, till, StageG, step.level, addr, gpa, '0, req.ctx.hgatp_vmid,
                         1'b0, values, starts, siblings);
        foreach (values[i]) begin
          logic [63:0] pte = values[i];
          wren_result next = step.copy();
          bit guest_fault = 1'b0;
          next.path = {step.path, $sformatf(" g%0d@%h=%h", step.level, addr, pte)};

          // Decode the entry
          if (!pte[0] || (!pte[1] && pte[2]) || reserved_bits(pte, req.ctx.pbmte)) begin
            guest_fault = 1'b1;
          end else if (pte[3:1] == 3'b000) begin
            // D, A and U are reserved in a pointer of either stage
            if (step.level == 0 || pte[63] || pte[62:61] != 2'd0 || pte[7] || pte[6] || pte[4]) begin
              guest_fault = 1'b1;
            end else begin
              next.level = step.level - 1;
              next.table_ppn = pte_ppn_of(pte);
              work.push_back(next);
              continue;
            end
          end else begin
            bit allowed;
            longint unsigned low_mask = (64'h1 << (9 * step.level)) - 1;
            // Check an implicit read of a guest table as a load that MXR does not widen, since MXR
            // covers explicit loads only
            case (access)
              AccStore: allowed = pte[2];
              AccLoad: allowed = pte[1] || (pte[3] && req.ctx.mxr && !implicit_access);
              default: allowed = pte[3];
            endcase
            if (!pte[4] || !allowed) guest_fault = 1'b1;
            if ((pte_ppn_of(pte) & low_mask) != 0) guest_fault = 1'b1;
            if (pte[63] && (step.level != 0 || pte[13:10] != 4'b1000)) guest_fault = 1'b1;
            if (!guest_fault) begin
              logic [63:0] need = PteA | ((access == AccStore) ? PteD : 64'h0);
              if ((pte & need) != need) begin
                if (siblings[i]) continue;
                if (!req.ctx.adue) begin
                  guest_fault = 1'b1;
                end else if (!mem.has_monitor(addr) || mem.err_of(addr, 1'b1) != RespOkay) begin
                  next.fault = FaultAccess;
                  out.push_back(next);
                  continue;
                end else begin
                  next.add_ad(addr, need, starts[i], pte[63]);
                end
              end
            end
            if (!guest_fault) begin
              next.level = step.level;
              next.napot = pte[63];
              next.pbmt = pte[62:61];
              if (pte[63]) begin
                next.ppn = PpnWidth'((pte_ppn_of(pte) & ~64'hf) | ((gpa >> 12) & 64'hf));
              end else begin
                next.ppn = PpnWidth'((pte_ppn_of(pte) & ~low_mask) | ((gpa >> 12) & low_mask));
              end
              out.push_back(next);
              continue;
            end
          end

          // Take another entry of the group only where its cached copy answers without a walk
          if (siblings[i]) continue;
          next.fault = FaultGuest;
          next.gpa = GpaWidth'(gpa);
          next.implicit_access = implicit_access;
          out.push_back(next);
        end
      end
    endfunction

    function longint unsigned pte_ppn_of(logic [63:0] pte);
      return longint'(pte[53:10]);
    endfunction

    // Single-stage or VS-stage walk of the lookup's address
    function void s_walk(wren_lookup_req_t req, int tile, longint unsigned accepted,
                         longint unsigned till, bit vs, ref wren_result out[$]);
      wren_result work[$];
      wren_result start;
      logic [3:0] mode = vs ? req.ctx.vsatp_mode : req.ctx.satp_mode;
      logic [AsidWidth-1:0] asid = vs ? req.ctx.vsatp_asid : req.ctx.satp_asid;
      logic [63:0] va = req.vaddr;
      bit sum = vs ? req.ctx.vs_sum : req.ctx.sum;
      bit mxr = vs ? (req.ctx.vs_mxr | req.ctx.mxr) : req.ctx.mxr;
      bit adue = vs ? req.ctx.vs_adue : req.ctx.adue;
      bit pbmte = vs ? req.ctx.vs_pbmte : req.ctx.pbmte;
      int stage = vs ? StageVs : StageS;
      int top = (mode == SatpModeSv39) ? 2 : 3;
      int vbits = (top == 2) ? 39 : 48;
      logic [63:0] upper;
      out.delete();

      // Check the address is canonical
      upper = va >> (vbits - 1);
      if (upper != 0 && upper != (64'hffff_ffff_ffff_ffff >> (vbits - 1))) begin
        wren_result noncanon = new();
        noncanon.fault = FaultPage;
        out.push_back(noncanon);
        return;
      end

      start = new();
      start.level = top;
      start.table_ppn = vs ? req.ctx.vsatp_ppn : req.ctx.satp_ppn;
      work.push_back(start);
      while (work.size() > 0) begin
        wren_result step = work.pop_front();
        longint unsigned entry_gpa = (step.table_ppn << 12) + ((va >> (12 + 9 * step.level)) & 64'h1ff) * 8;
        wren_result frames[$];

        // Locate the table entry, through the G stage for a guest
        if (vs) begin
          g_walk(req, tile, accepted, till, entry_gpa, AccLoad, 1'b1, frames);
        end else begin
          wren_result direct = new();
          direct.ppn = PpnWidth'(entry_gpa >> 12);
          frames.push_back(direct);
        end

        foreach (frames[f]) begin
          longint unsigned addr;
          logic [63:0] values[$];
          longint unsigned starts[$];
          bit siblings[$];
          if (frames[f].fault != FaultNone) begin
            wren_result failed = step.copy();
            failed.fault = frames[f].fault;
            failed.gpa = frames[f].gpa;
            failed.implicit_access = frames[f].implicit_access;
            out.push_back(failed);
            continue;
          end
          addr = (longint'(frames[f].ppn) << 12) | (entry_gpa & 64'hfff);

          // Fault a bus error on the entry read
          if (mem.err_of(addr) != RespOkay) begin
            wren_result bad = step.copy();
            bad.fault = FaultAccess;
            out.push_back(bad);
            continue;
          end

          group_candidates(tile, accepted, till, stage, step.level, addr, va, asid, req.ctx.hgatp_vmid,
                           step.global_map, values, starts, siblings);
          foreach (values[i]) begin
            logic [63:0] pte = values[i];
            wren_result next = step.copy();
            bit page_fault = 1'b0;
            bit leaf_update = 1'b0;
            next.take_ad(frames[f]);
            next.global_map = step.global_map | pte[5];
            next.path = {step.path, $sformatf(" s%0d@%h=%h", step.level, addr, pte)};

            // Decode the entry
            if (!pte[0] || (!pte[1] && pte[2]) || reserved_bits(pte, pbmte)) begin
              page_fault = 1'b1;
            end else if (pte[3:1] == 3'b000) begin
              if (step.level == 0 || pte[63] || pte[62:61] != 2'd0 || pte[7] || pte[6] || pte[4]) begin
                page_fault = 1'b1;
              end else begin
                next.level = step.level - 1;
                next.table_ppn = pte_ppn_of(pte);
                work.push_back(next);
                continue;
              end
            end else begin
              bit allowed;
              bit priv_ok;
              longint unsigned low_mask = (64'h1 << (9 * step.level)) - 1;

              // Check permission for the access and privilege
              case (req.access)
                AccStore: allowed = pte[2];
                AccLoad: allowed = pte[1] || (pte[3] && mxr);
                default: allowed = pte[3];
              endcase
              if (req.priv == PrivU) begin
                priv_ok = pte[4];
              end else begin
                priv_ok = !pte[4] || (sum && req.access != AccExec);
              end
              if (!allowed || !priv_ok) page_fault = 1'b1;
              if ((pte_ppn_of(pte) & low_mask) != 0) page_fault = 1'b1;
              if (pte[63] && (step.level != 0 || pte[13:10] != 4'b1000)) page_fault = 1'b1;

              // Check the A and D bits
              if (!page_fault) begin
                logic [63:0] need = PteA | ((req.access == AccStore) ? PteD : 64'h0);
                if ((pte & need) != need) begin
                  if (siblings[i]) continue;
                  if (!adue) begin
                    page_fault = 1'b1;
                  end else if (!mem.has_monitor(addr) || mem.err_of(addr, 1'b1) != RespOkay) begin
                    next.fault = FaultAccess;
                    out.push_back(next);
                    continue;
                  end else begin
                    next.add_ad(addr, need, starts[i], pte[63]);
                    leaf_update = 1'b1;
                  end
                end
              end

              if (!page_fault) begin
                next.level = step.level;
                next.napot = pte[63];
                next.pbmt = pte[62:61];
                if (pte[63]) begin
                  next.ppn = PpnWidth'((pte_ppn_of(pte) & ~64'hf) | ((va >> 12) & 64'hf));
                end else begin
                  next.ppn = PpnWidth'((pte_ppn_of(pte) & ~low_mask) | ((va >> 12) & low_mask));
                end

                // A guest's A/D write is a store through the G stage
                if (vs && leaf_update) begin
                  wren_result writes[$];
                  g_walk(req, tile, accepted, till, entry_gpa, AccStore, 1'b1, writes);
                  foreach (writes[w]) begin
                    wren_result joined = next.copy();
                    if (writes[w].fault != FaultNone) begin
                      joined.fault = writes[w].fault;
                      joined.gpa = writes[w].gpa;
                      joined.implicit_access = writes[w].implicit_access;
                    end else begin
                      joined.take_ad(writes[w]);
                    end
                    out.push_back(joined);
                  end
                end else begin
                  out.push_back(next);
                end
                continue;
              end
            end

            // Take another entry of the group only where its cached copy answers without a walk
            if (siblings[i]) continue;
            next.fault = FaultPage;
            out.push_back(next);
          end
        end
      end
    endfunction

    // Add the global leaves of other spaces that cover a single-stage lookup, checked against its access
    function void foreign_results(wren_lookup_req_t req, ref wren_result out[$]);
      if (req.virt || req.ctx.satp_mode == SatpModeBare) return;
      foreach (foreign_globals[i]) begin
        foreign_global_t leaf = foreign_globals[i];
        wren_result other = new();
        longint unsigned bytes;
        bit allowed;
        bit priv_ok;
        case (leaf.size)
          Size64K: bytes = 64'h1_0000;
          Size2M: bytes = 64'h20_0000;
          Size1G: bytes = 64'h4000_0000;
          Size512G: bytes = 64'h80_0000_0000;
          default: bytes = 64'h1000;
        endcase
        if ((req.vaddr[47:0] & ~(bytes - 1)) != (leaf.va[47:0] & ~(bytes - 1))) continue;
        case (req.access)
          AccStore: allowed = leaf.flags[2];
          AccLoad: allowed = leaf.flags[1] || (leaf.flags[3] && req.ctx.mxr);
          default: allowed = leaf.flags[3];
        endcase
        if (req.priv == PrivU) priv_ok = leaf.flags[4];
        else priv_ok = !leaf.flags[4] || (req.ctx.sum && req.access != AccExec);
        other.path = $sformatf(" global leaf of another space at %h", leaf.va);
        if (!allowed || !priv_ok) begin
          other.fault = FaultPage;
        end else begin
          other.level = (leaf.size == Size512G) ? 3 : (leaf.size == Size1G) ? 2 : (leaf.size == Size2M) ? 1 : 0;
          other.napot = leaf.size == Size64K;
          other.pbmt = leaf.pbmt;
          other.global_map = 1'b1;
          other.ppn = PpnWidth'((leaf.ppn & ~((bytes >> 12) - 1)) | ((req.vaddr >> 12) & ((bytes >> 12) - 1)));
        end
        out.push_back(other);
      end
    endfunction

    // Every legal response to a lookup, including those of translations cached under earlier
    // PBMTE enables that no fence has covered since
    function void expected(int tile, wren_lookup_req_t req, longint unsigned accepted,
                           longint unsigned till, ref wren_result out[$]);
      longint unsigned seen_s;
      longint unsigned seen_vs;
      expected_now(tile, req, accepted, till, out);
      foreign_results(req, out);
      if (req.priv == PrivM) return;
      seen_s = enable_seen(EnablePbmte, !req.ctx.pbmte, accepted);
      seen_vs = req.virt ? enable_seen(EnableVsPbmte, !req.ctx.vs_pbmte, accepted) : 0;
      for (int flips = 1; flips < 4; flips++) begin
        wren_lookup_req_t earlier = req;
        wren_result more[$];
        if (flips[0] && seen_s == 0) continue;
        if (flips[1] && seen_vs == 0) continue;
        earlier.ctx.pbmte = req.ctx.pbmte ^ flips[0];
        earlier.ctx.vs_pbmte = req.ctx.vs_pbmte ^ flips[1];
        stale_enable = '{flips[0], flips[1]};
        stale_last = '{seen_s, seen_vs};
        expected_now(tile, earlier, accepted, till, more);
        stale_enable = '{1'b0, 1'b0};
        foreach (more[i]) begin
          more[i].path = {more[i].path, " (under an earlier PBMTE)"};
          out.push_back(more[i]);
        end
      end
    endfunction

    // Every legal response to a lookup under its own enables
    function void expected_now(int tile, wren_lookup_req_t req, longint unsigned accepted,
                               longint unsigned till, ref wren_result out[$]);
      bit bare;
      out.delete();
      bare = (req.priv == PrivM) ||
             (!req.virt && req.ctx.satp_mode == SatpModeBare) ||
             (req.virt && req.ctx.vsatp_mode == SatpModeBare && req.ctx.hgatp_mode == SatpModeBare);

      // Pass bare addresses through
      if (bare) begin
        wren_result direct = new();
        if (req.vaddr[63:56] != 0) begin
          direct.fault = FaultAccess;
        end else begin
          direct.ppn = req.vaddr[55:12];
          direct.level = 0;
        end
        out.push_back(direct);
        return;
      end

      // Walk a single stage
      if (!req.virt) begin
        s_walk(req, tile, accepted, till, 1'b0, out);
        return;
      end

      // Walk the G stage only
      if (req.ctx.vsatp_mode == SatpModeBare) begin
        g_walk(req, tile, accepted, till, req.vaddr, req.access, 1'b0, out);
        return;
      end

      // Walk both stages
      begin
        wren_result first[$];
        s_walk(req, tile, accepted, till, 1'b1, first);
        foreach (first[i]) begin
          wren_result second[$];
          logic [63:0] gpa;
          if (first[i].fault != FaultNone) begin
            out.push_back(first[i]);
            continue;
          end
          gpa = (64'(first[i].ppn) << 12) | (req.vaddr & 64'hfff);
          g_walk(req, tile, accepted, till, gpa, req.access, 1'b0, second);
          foreach (second[j]) begin
            wren_result joined = first[i].copy();
            joined.take_ad(second[j]);
            joined.path = {first[i].path, second[j].path};
            if (second[j].fault != FaultNone) begin
              joined.fault = second[j].fault;
              joined.gpa = second[j].gpa;
              joined.implicit_access = second[j].implicit_access;
            end else begin
              joined.ppn = second[j].ppn;
              if (second[j].level != 9 && second[j].size() < first[i].size()) begin
                joined.level = second[j].level;
                joined.napot = second[j].napot;
              end
              if (first[i].pbmt == 2'd0) joined.pbmt = second[j].pbmt;
            end
            out.push_back(joined);
          end
        end
      end
    endfunction

    // Whether a response equals one legal result, and its A/D writes are in memory
    function bit agrees(wren_result exp, wren_lookup_rsp_t rsp, longint unsigned till,
                         ref bit ad_missing);
      ad_missing = 1'b0;
      if (exp.fault != rsp.fault) return 1'b0;
      if (exp.fault == FaultGuest) begin
        return exp.gpa == rsp.gpa && exp.implicit_access == rsp.implicit_access;
      end
      if (exp.fault != FaultNone) return 1'b1;
      if (exp.ppn != rsp.ppn || exp.size() != rsp.size || exp.pbmt != rsp.pbmt) return 1'b0;
      foreach (exp.ad_addr[i]) begin
        bit found = mem.set_between(exp.ad_addr[i], exp.ad_mask[i], exp.ad_from[i], till);

        // Accept the update in any entry of a 64 KiB group, as Svnapot allows
        if (exp.ad_napot[i]) begin
          for (int slot = 0; slot < 16; slot++) begin
            found |= mem.set_between((exp.ad_addr[i] & ~64'h78) + 8 * slot, exp.ad_mask[i], exp.ad_from[i], till);
          end
        end
        if (!found) ad_missing = 1'b1;
      end
      return !ad_missing;
    endfunction

    // Check one response, report a mismatch with everything needed to replay it
    function bit check(int tile, int port, wren_lookup_req_t req, longint unsigned accepted,
                       longint unsigned till, wren_lookup_rsp_t rsp);
      wren_result legal[$];
      string set_text = "";
      string seen_text;
      bit ad_note = 1'b0;
      checked++;
      expected(tile, req, accepted, till, legal);
      foreach (legal[i]) begin
        bit ad_missing;
        if (agrees(legal[i], rsp, till, ad_missing)) begin
          pass_check();
          return 1'b1;
        end
        if (ad_missing) ad_note = 1'b1;
      end

      // Accept the access fault of a miss that reached its tile's retry limit where the test expects it
      if (rsp.fault == FaultAccess && retry_limit.exists(tile) && till - accepted >= retry_limit[tile]) begin
        retry_faults++;
        pass_check();
        return 1'b1;
      end
      foreach (legal[i]) begin
        if (i < 8) set_text = {set_text, " ", legal[i].text()};
      end
      if (legal.size() > 8) set_text = {set_text, $sformatf(" and %0d more", legal.size() - 8)};

      // Check forward progress on an access fault at the retry limit, which is legal only after a loss
      if (rsp.fault == FaultAccess && till - accepted >= miss_limit(tile)) begin
        bit mapped = 1'b0;
        foreach (legal[i]) if (legal[i].fault == FaultNone) mapped = 1'b1;
        if (!progress_check || mem.err_regions.size() != 0 || mem.nomon_regions.size() != 0) begin
          retry_faults++;
          note($sformatf("tile %0d port %s va %h answered with an access fault at the miss retry limit after %0d cycles, after a loss, error or reset",
                         tile, port_name(port), req.vaddr, till - accepted));
          pass_check();
          return 1'b1;
        end
        if (mapped) begin
          mismatches++;
          fail($sformatf("forward progress: %0d tiles, tile %0d port %s accepted %0d va %h %s, a mapped page, answered at cycle %0d with an access fault at the miss retry limit of %0d cycles, expected {%s } seen %s, request %s",
                         num_tiles, tile, port_name(port), accepted, req.vaddr, access_name(req.access), till,
                         miss_limit(tile), set_text, rsp_text(rsp), req_text(req)),
               "forward progress");
          return 1'b0;
        end
      end
      mismatches++;
      seen_text = rsp_text(rsp);
      if (ad_note) seen_text = {seen_text, " (translation returned before its A/D update reached memory)"};
      fail($sformatf("tile %0d port %s accepted %0d request %s expected {%s } seen %s",
                     tile, port_name(port), accepted, req_text(req), set_text, seen_text),
           $sformatf("translation, seen %s", fault_name(rsp.fault)));
      if (kind_count[$sformatf("translation, seen %s", fault_name(rsp.fault))] <= 5) begin
        foreach (legal[i]) begin
          if (i < 4) note($sformatf("  walk of legal result %0d:%s", i, legal[i].path));
        end
      end
      return 1'b0;
    endfunction
  endclass

  wren_ref model;

endpackage
