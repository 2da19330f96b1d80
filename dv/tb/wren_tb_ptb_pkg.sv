// Page-table builder

package wren_tb_ptb_pkg;
  import wren_pkg::*;
  import wren_tb_pkg::*;

  typedef enum int {
    TbSv39,
    TbSv48,
    TbSv39x4,
    TbSv48x4
  } tb_scheme_e;

  function automatic int levels_of(tb_scheme_e scheme);
    return (scheme == TbSv39 || scheme == TbSv39x4) ? 3 : 4;
  endfunction

  function automatic bit is_x4(tb_scheme_e scheme);
    return scheme == TbSv39x4 || scheme == TbSv48x4;
  endfunction

  function automatic logic [3:0] mode_field(tb_scheme_e scheme);
    return (levels_of(scheme) == 3) ? SatpModeSv39 : SatpModeSv48;
  endfunction

  function automatic int level_of_size(wren_size_e size);
    case (size)
      Size2M: return 1;
      Size1G: return 2;
      Size512G: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned bytes_of_size(wren_size_e size);
    case (size)
      Size64K: return 64'h1_0000;
      Size2M: return 64'h20_0000;
      Size1G: return 64'h4000_0000;
      Size512G: return 64'h80_0000_0000;
      default: return 64'h1000;
    endcase
  endfunction

  // Table index of an address at one level
  function automatic longint unsigned index_of(tb_scheme_e scheme, logic [63:0] addr, int level);
    longint unsigned index = addr >> (12 + 9 * level);
    if (level == levels_of(scheme) - 1 && is_x4(scheme)) return index & 64'h7ff;
    return index & 64'h1ff;
  endfunction

  function automatic logic [63:0] make_pte(longint unsigned ppn, logic [63:0] flags, logic [1:0] pbmt);
    return ((64'(ppn) & 64'hfff_ffff_ffff) << 10) | flags | (64'(pbmt) << 61);
  endfunction

  function automatic longint unsigned pte_ppn(logic [63:0] pte);
    return longint'(pte[53:10]);
  endfunction

  class wren_ptb;
    longint unsigned next_page;
    longint unsigned last_page;
    string who;

    // Guest tables: guest page number to host frame, and the G stage that maps them
    longint unsigned guest_frame[longint unsigned];
    longint unsigned next_guest_page;
    tb_scheme_e g_scheme;
    longint unsigned g_root;

    function new(longint unsigned base, longint unsigned size);
      next_page = base >> 12;
      last_page = (base + size) >> 12;
      next_guest_page = 64'h40000;
      who = "init";
    endfunction

    // Allocate aligned frames for tables or data
    function longint unsigned alloc(int unsigned pages, int unsigned align);
      longint unsigned ppn = next_page;
      if (align > 1 && (ppn % align) != 0) ppn = ppn + align - (ppn % align);
      next_page = ppn + pages;
      if (next_page > last_page) $fatal(1, "page-table builder ran out of frames");
      return ppn;
    endfunction

    // Write one page-table entry
    function void put(longint unsigned addr, logic [63:0] pte);
      mem.write(addr, pte, 8'hff, who);
    endfunction

    function longint unsigned new_root(tb_scheme_e scheme);
      return is_x4(scheme) ? alloc(4, 4) : alloc(1, 1);
    endfunction

    // Give guest tables a G stage to live in
    function void set_guest(tb_scheme_e scheme, longint unsigned root);
      g_scheme = scheme;
      g_root = root;
    endfunction

    // Allocate a guest page for a VS-stage table and map it in the G stage
    function longint unsigned alloc_guest_page();
      longint unsigned gpage = next_guest_page;
      longint unsigned frame = alloc(1, 1);
      next_guest_page++;
      guest_frame[gpage] = frame;
      map(g_scheme, g_root, 1'b0, gpage << 12, frame, Size4K, PteR | PteW | PteU | PteA | PteD, 2'd0);
      return gpage;
    endfunction

    function longint unsigned new_guest_root();
      return alloc_guest_page();
    endfunction

    function longint unsigned table_base(longint unsigned table_ppn, bit guest);
      if (!guest) return table_ppn << 12;
      if (!guest_frame.exists(table_ppn)) $fatal(1, "guest table page %h has no frame", table_ppn);
      return guest_frame[table_ppn] << 12;
    endfunction

    // Address of the slot for addr at level, creating tables on the way
    function longint unsigned slot(tb_scheme_e scheme, longint unsigned root, bit guest,
                                   logic [63:0] addr, int level);
      longint unsigned table_ppn = root;
      for (int lvl = levels_of(scheme) - 1; lvl > level; lvl--) begin
        longint unsigned entry = table_base(table_ppn, guest) + index_of(scheme, addr, lvl) * 8;
        logic [63:0] pte = mem.read(entry);
        if (pte[0] && pte[3:1] == 3'b000) begin
          table_ppn = pte_ppn(pte);
        end else begin
          longint unsigned next_table = guest ? alloc_guest_page() : alloc(1, 1);
          put(entry, make_pte(next_table, PteV, 2'd0));
          table_ppn = next_table;
        end
      end
      return table_base(table_ppn, guest) + index_of(scheme, addr, level) * 8;
    endfunction

    // Map one page of any size
    function void map(tb_scheme_e scheme, longint unsigned root, bit guest, logic [63:0] addr,
                      longint unsigned ppn, wren_size_e size, logic [63:0] flags, logic [1:0] pbmt);
      int level = level_of_size(size);
      if (size == Size64K) begin
        logic [63:0] base = addr & ~64'hffff;
        for (int i = 0; i < 16; i++) begin
          put(slot(scheme, root, guest, base + i * 64'h1000, 0),
              make_pte((ppn & ~64'hf) | 64'h8, flags | PteV | PteN, pbmt));
        end
      end else begin
        put(slot(scheme, root, guest, addr, level), make_pte(ppn, flags | PteV, pbmt));
      end
    endfunction

    // Write a raw entry at one level, for invalid and odd encodings
    function void set_raw(tb_scheme_e scheme, longint unsigned root, bit guest, logic [63:0] addr,
                          int level, logic [63:0] pte);
      put(slot(scheme, root, guest, addr, level), pte);
    endfunction

    // Slot address of an existing leaf or of a new one at level
    function longint unsigned leaf_addr(tb_scheme_e scheme, longint unsigned root, bit guest,
                                        logic [63:0] addr, int level);
      return slot(scheme, root, guest, addr, level);
    endfunction
  endclass

  wren_ptb ptb;

  // One address space and the pages mapped in it
  class wren_tb_space;
    tb_scheme_e scheme;
    longint unsigned root;
    logic [AsidWidth-1:0] asid;
    logic [63:0] page_va[$];
    longint unsigned page_ppn[$];
    wren_size_e page_size[$];
    logic [63:0] page_flags[$];
    logic [1:0] page_pbmt[$];
    logic [63:0] next_va;

    function new(tb_scheme_e scheme_in, logic [AsidWidth-1:0] asid_in);
      scheme = scheme_in;
      asid = asid_in;
      root = ptb.new_root(scheme_in);
      next_va = 64'h1000_0000;
    endfunction

    // Context of a single-stage lookup in this space
    function wren_ctx_t ctx();
      wren_ctx_t c = '0;
      c.satp_mode = mode_field(scheme);
      c.satp_asid = asid;
      c.satp_ppn = PpnWidth'(root);
      c.adue = 1'b1;
      c.vs_adue = 1'b1;
      c.pbmte = 1'b1;
      c.vs_pbmte = 1'b1;
      return c;
    endfunction

    // Map a page at a chosen address
    function int add(logic [63:0] va, longint unsigned ppn, wren_size_e size, logic [63:0] flags,
                     logic [1:0] pbmt);
      ptb.map(scheme, root, 1'b0, va, ppn, size, flags, pbmt);
      page_va.push_back(va);
      page_ppn.push_back(ppn);
      page_size.push_back(size);
      page_flags.push_back(flags);
      page_pbmt.push_back(pbmt);
      return page_va.size() - 1;
    endfunction

    // Map a page at the next free address of its alignment
    function int add_next(longint unsigned ppn, wren_size_e size, logic [63:0] flags, logic [1:0] pbmt);
      longint unsigned bytes = bytes_of_size(size);
      logic [63:0] va = (next_va + bytes - 1) & ~(bytes - 1);
      next_va = va + bytes;
      return add(va, ppn, size, flags, pbmt);
    endfunction

    // Address of the leaf entry of a mapped page
    function longint unsigned leaf_of(int index);
      return ptb.slot(scheme, root, 1'b0, page_va[index], level_of_size(page_size[index]));
    endfunction

    // A random 8-byte aligned address inside a page
    function logic [63:0] addr_in(int index);
      longint unsigned bytes = bytes_of_size(page_size[index]);
      longint unsigned offset = {$urandom, $urandom};
      return page_va[index] + ((offset % bytes) & ~64'h7);
    endfunction
  endclass

  // A frame number aligned for a page size, away from the tables
  function automatic longint unsigned data_ppn(wren_size_e size);
    longint unsigned pages = bytes_of_size(size) >> 12;
    longint unsigned ppn = 64'h100000 + ({$urandom, $urandom} % 64'h40000000);
    return ppn & ~(pages - 1);
  endfunction

  // Random leaf permissions that the encoding allows
  function automatic logic [63:0] random_flags(bit allow_clear_ad);
    logic [63:0] flags;
    case ($urandom % 6)
      0: flags = PteR;
      1: flags = PteR | PteW;
      2: flags = PteR | PteX;
      3: flags = PteR | PteW | PteX;
      4: flags = PteX;
      default: flags = PteR | PteW;
    endcase
    if (chance(20)) flags |= PteU;
    if (chance(10)) flags |= PteG;
    if (!allow_clear_ad || chance(85)) flags |= PteA;
    if ((flags & PteW) != 0 && (!allow_clear_ad || chance(70))) flags |= PteD;
    return flags;
  endfunction

endpackage
