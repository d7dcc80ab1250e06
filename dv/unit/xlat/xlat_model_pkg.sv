// Translation table model

package xlat_model_pkg;

  import bsp_pkg::*;

  typedef longint unsigned addr_t;

  typedef struct {
    xlat_fault_e fault;
    leaf_size_e size;
    logic [51:0] va_page;
    logic [51:0] pa_page;
    bit read;
    bit write;
  } expect_t;

  // Host memory holding the tables, one word per 8 bytes; unwritten words read as zero
  logic [63:0] words[addr_t];

  // 64-byte groups whose walk reads end in error
  bit error_groups[addr_t];

  // Per-function settings as programmed
  logic [39:0] roots[NumFunc];
  bit bypass[NumFunc];

  // Next free table page (physical page number)
  addr_t next_table = 64'h100;

  function automatic logic [63:0] read_word(addr_t addr);
    if (words.exists(addr >> 3)) return words[addr>>3];
    return 64'b0;
  endfunction

  function automatic void write_word(addr_t addr, logic [63:0] value);
    words[addr>>3] = value;
  endfunction

  function automatic logic [63:0] make_pte(logic [39:0] ppn, bit valid, bit read, bit write,
                                           bit leaf);
    return {12'b0, ppn, 8'b0, leaf, write, read, valid};
  endfunction

  function automatic logic [39:0] new_table();
    addr_t page;
    page = next_table;
    next_table++;
    return page[39:0];
  endfunction

  function automatic addr_t entry_addr(logic [39:0] table_ppn, logic [63:0] iova, int level);
    addr_t index;
    index = (iova >> (12 + 9 * level)) & 64'h1ff;
    return (addr_t'(table_ppn) << 12) + index * 8;
  endfunction

  // Write one entry at a level, building pointer tables above it as needed
  function automatic void set_entry(int func, logic [63:0] iova, int level, logic [63:0] pte);
    logic [39:0] table_ppn;
    logic [63:0] upper;
    addr_t addr;
    table_ppn = roots[func];
    for (int l = 2; l > level; l--) begin
      addr  = entry_addr(table_ppn, iova, l);
      upper = read_word(addr);
      if (!(upper[0] && !upper[3] && upper[11:4] == 0 && upper[63:52] == 0)) begin
        upper = make_pte(new_table(), 1, 0, 0, 0);
        write_word(addr, upper);
      end
      table_ppn = upper[51:12];
    end
    write_word(entry_addr(table_ppn, iova, level), pte);
  endfunction

  function automatic void map(int func, logic [63:0] iova, int level, logic [39:0] ppn, bit read,
                              bit write);
    set_entry(func, iova, level, make_pte(ppn, 1, read, write, 1));
  endfunction

  // Address of the group holding the entry at a level, or 0 if the walk ends above it
  function automatic addr_t group_of(int func, logic [63:0] iova, int level);
    logic [39:0] table_ppn;
    logic [63:0] pte;
    table_ppn = roots[func];
    for (int l = 2; l > level; l--) begin
      pte = read_word(entry_addr(table_ppn, iova, l));
      if (!pte[0] || pte[3]) return 0;
      table_ppn = pte[51:12];
    end
    return entry_addr(table_ppn, iova, level) >> 6;
  endfunction

  // Point the middle entry above iova at a copy of its bottom table whose leaves are moved by delta
  function automatic void swap_bottom(int func, logic [63:0] iova, logic [39:0] delta);
    logic [39:0] middle_ppn, old_ppn, new_ppn;
    logic [63:0] pte;
    addr_t middle_addr;
    middle_ppn = read_word(entry_addr(roots[func], iova, 2)) >> 12;
    middle_addr = entry_addr(middle_ppn, iova, 1);
    old_ppn = read_word(middle_addr) >> 12;
    new_ppn = new_table();
    for (int i = 0; i < 512; i++) begin
      pte = read_word((addr_t'(old_ppn) << 12) + addr_t'(8 * i));
      if (pte[0]) pte[51:12] = pte[51:12] + delta;
      if (pte != 0) write_word((addr_t'(new_ppn) << 12) + addr_t'(8 * i), pte);
    end
    write_word(middle_addr, make_pte(new_ppn, 1, 0, 0, 0));
  endfunction

  // Walk the tables as the format defines them
  function automatic expect_t translate(int func, logic [63:0] iova, bit write);
    expect_t result;
    logic [39:0] table_ppn;
    logic [63:0] pte;
    addr_t addr;
    result = '{fault: XF_NONE, size: LEAF_4K, va_page: 0, pa_page: 0, read: 0, write: 0};
    if (bypass[func]) begin
      result.size = LEAF_BYPASS;
      result.va_page = iova[63:12];
      result.pa_page = iova[63:12];
      result.read = 1;
      result.write = 1;
      return result;
    end
    if (iova[63:39] != 0) begin
      result.fault = XF_RANGE;
      return result;
    end
    table_ppn = roots[func];
    for (int level = 2; level >= 0; level--) begin
      addr = entry_addr(table_ppn, iova, level);
      if (error_groups.exists(addr >> 6)) begin
        result.fault = XF_WALK_ERROR;
        return result;
      end
      pte = read_word(addr);
      if (!pte[0]) begin
        result.fault = XF_INVALID;
        return result;
      end
      if (pte[11:4] != 0 || pte[63:52] != 0) begin
        result.fault = XF_RESERVED;
        return result;
      end
      if (pte[3] || level == 0) begin
        if ((level == 2 && pte[29:12] != 0) || (level == 1 && pte[20:12] != 0)) begin
          result.fault = XF_MISALIGNED;
          return result;
        end
        result.size = level == 2 ? LEAF_1G : (level == 1 ? LEAF_2M : LEAF_4K);
        result.va_page = iova[63:12] & ~((52'd1 << (9 * level)) - 1);
        result.pa_page = {12'b0, pte[51:12]};
        result.read = pte[1];
        result.write = pte[2];
        if (!(write ? pte[2] : pte[1])) result.fault = XF_PERMISSION;
        return result;
      end
      table_ppn = pte[51:12];
    end
    return result;
  endfunction

endpackage
