// Testbench shared state

package bsp_tb_pkg;

  import bsp_pkg::*;
  import bsp_mem_pkg::*;

  // Seeded random stream
  class bsp_rng;
    protected int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9e37_79b9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Uniform in [0, count)
    function int unsigned below(int unsigned count);
      if (count == 0) return 0;
      return next() % count;
    endfunction

    // True with the given percentage
    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Clock and result bookkeeping
  longint unsigned cycle;
  int unsigned seed = 1;
  int unsigned error_count;
  string first_error;

  function automatic void tb_error(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    $display("[%0d] ERROR %s", cycle, message);
    $fflush();
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
    $fflush();
  endfunction

  // Memories
  bsp_mem host_mem;
  bsp_mem axi_mem;

  // Fixed BAR bases below 4 GiB, 64 KiB each
  localparam addr_t FuncBarBase = 64'h0000_0000_c000_0000;
  localparam addr_t MgmtBarBase = 64'h0000_0000_d000_0000;
  localparam addr_t BarSize = 64'h1_0000;

  function automatic addr_t bar_base(int func, int bar);
    if (bar == int'(BarMgmt)) return MgmtBarBase + addr_t'(func) * BarSize;
    return FuncBarBase + addr_t'(func) * BarSize;
  endfunction

  // Host memory each function may touch
  typedef struct {
    int func;
    addr_t base;
    addr_t size;
    bit writable;
  } host_region_t;

  host_region_t host_regions[$];

  function automatic void host_allow(int func, addr_t base, addr_t size, bit writable);
    host_region_t region;
    region.func = func;
    region.base = base;
    region.size = size;
    region.writable = writable;
    host_regions.push_back(region);
  endfunction

  function automatic bit host_allowed(int func, addr_t base, addr_t size, bit write);
    foreach (host_regions[i]) begin
      if (host_regions[i].func != func) continue;
      if (write && !host_regions[i].writable) continue;
      if (base >= host_regions[i].base &&
          base + size <= host_regions[i].base + host_regions[i].size)
        return 1;
    end
    return 0;
  endfunction

  // Interrupt message addresses
  typedef struct {
    int func;
    int vector;
    addr_t addr;
  } irq_addr_t;

  typedef struct {
    int func;
    int vector;
    addr_t addr;
    int unsigned data;
    longint unsigned cycle;
  } msi_msg_t;

  irq_addr_t irq_addrs[$];
  msi_msg_t msi_log[$];

  // Completion rings by physical address
  typedef struct {
    int func;
    int queue;
    addr_t base;
    int entries;
  } ring_t;

  typedef struct {
    int func;
    int queue;
    int entry;
    int unsigned cookie;
    int unsigned index;
    int unsigned status;
    bit phase;
    longint unsigned cycle;
  } record_log_t;

  ring_t rings[$];
  record_log_t record_log[$];

  // Records with the interrupt bit that still wait for their message
  int irq_owed[int];

  // Host completion errors by address range
  typedef enum int {
    HE_UR,
    HE_CA,
    HE_POISON,
    HE_DROP,
    HE_CRS,
    HE_RESERVED,
    HE_RESERVED_DROP
  } host_err_e;

  // A reserved status goes out as a completion without data, followed by the read's own
  // completions (HE_RESERVED) or by nothing (HE_RESERVED_DROP)
  typedef struct {
    addr_t base;
    addr_t size;
    host_err_e kind;
    int position;
    logic [2:0] status;
  } host_err_t;

  host_err_t host_errors[$];

  function automatic void host_inject(addr_t base, addr_t size, host_err_e kind, int position = 0,
                                      logic [2:0] status = 3'b011);
    host_err_t entry;
    entry.base = base;
    entry.size = size;
    entry.kind = kind;
    entry.position = position;
    entry.status = status;
    host_errors.push_back(entry);
    model_host_error(base, size, kind);
  endfunction

  // Device apertures as programmed
  typedef struct {
    int func;
    addr_t base;
    addr_t size;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
  } dev_window_t;

  dev_window_t dev_windows[$];

  typedef struct {
    addr_t base;
    addr_t size;
  } axi_err_t;

  axi_err_t axi_errors[$];

  // Bytes moved per function and window
  int unsigned window_cycles = 65536;
  longint unsigned read_bytes[int][int];
  longint unsigned write_bytes[int][int];

  function automatic void count_bytes(int func, int bytes, bit write);
    int window = int'(cycle / longint'(window_cycles));
    if (write) write_bytes[window][func] += longint'(bytes);
    else read_bytes[window][func] += longint'(bytes);
  endfunction

  // Expected copies
  typedef struct {
    int func;
    int queue;
    int dir;
    addr_t iova;
    addr_t dev_off;
    int unsigned length;
    int unsigned cookie;
    bit irq;
    int unsigned status;
    bit recorded;
    int unsigned seen_status;
  } copy_t;

  copy_t copies[$];

  // Three-level tables, 512 entries of 8 bytes per level
  addr_t next_page = 64'h0000_0000_0010_0000;
  addr_t table_end = 64'h0000_0000_0100_0000;
  addr_t xlat_root[int];

  // Set bit 3 of new level 0 entries, which the block ignores at that level
  bit level0_leaf_bit = 1;

  function automatic addr_t table_page();
    addr_t page = next_page;
    if (next_page >= table_end) tb_error("table pages exhausted");
    next_page += 4096;
    for (int i = 0; i < 512; i++) stim_host64(page + addr_t'(8 * i), 0);
    return page;
  endfunction

  import "DPI-C" function longint unsigned bsp_dpi_pte(input longint unsigned phys_addr,
                                                       input int read, input int write,
                                                       input int leaf);

  // Table entry from the software header, checked against the package layout
  function automatic longint unsigned pte(addr_t pa, bit read, bit write, bit leaf);
    pte_t entry;
    longint unsigned packed_entry = bsp_dpi_pte(pa, int'(read), int'(write), int'(leaf));
    entry = '0;
    entry.valid = 1'b1;
    entry.read = read;
    entry.write = write;
    entry.leaf = leaf;
    entry.ppn = pa[51:12];
    if (longint'(entry) != packed_entry)
      tb_error($sformatf("table entry %h from the header, %h from the package", packed_entry,
                         longint'(entry)));
    return packed_entry;
  endfunction

  function automatic addr_t root_of(int func);
    if (!xlat_root.exists(func)) begin
      xlat_root[func] = table_page();
      host_allow(0, xlat_root[func], 4096, 0);
    end
    return xlat_root[func];
  endfunction

  // Walk to the table at a level, making pointer entries on the way
  function automatic addr_t table_at(int func, addr_t iova, int level);
    addr_t table_base = root_of(func);
    for (int depth = 0; depth < level; depth++) begin
      addr_t slot = table_base + addr_t'(8 * ((iova >> (30 - 9 * depth)) & 511));
      pte_t entry = pte_t'(host_mem.read64(slot));
      if (!entry.valid) begin
        addr_t page = table_page();
        host_allow(0, page, 4096, 0);
        stim_host64(slot, pte(page, 1, 1, 0));
        table_base = page;
      end else begin
        if (entry.leaf) tb_error($sformatf("map over a large leaf at %h", iova));
        table_base = addr_t'({entry.ppn, 12'h000});
      end
    end
    return table_base;
  endfunction

  // Map one leaf of 1 GiB, 2 MiB or 4 KiB (depth 0, 1 or 2)
  function automatic void map_leaf(int func, addr_t iova, addr_t pa, int level, bit read,
                                   bit write);
    addr_t table_base = table_at(func, iova, level);
    addr_t slot = table_base + addr_t'(8 * ((iova >> (30 - 9 * level)) & 511));
    stim_host64(slot, pte(pa, read, write, level < 2 || level0_leaf_bit));
  endfunction

  function automatic void unmap_leaf(int func, addr_t iova, int level);
    addr_t table_base = table_at(func, iova, level);
    stim_host64(table_base + addr_t'(8 * ((iova >> (30 - 9 * level)) & 511)), 0);
  endfunction

  // Map a range with leaves of one size and grant the host model access
  function automatic void map_range(int func, addr_t iova, addr_t pa, addr_t size, int level,
                                    bit read, bit write);
    addr_t leaf_bytes = addr_t'(1) << (30 - 9 * level);
    for (addr_t offset = 0; offset < size; offset += leaf_bytes)
      map_leaf(func, iova + offset, pa + offset, level, read, write);
    host_allow(func, pa, size, write);
  endfunction

  // Software walk of the tables in host memory
  function automatic bit translate(int func, addr_t iova, bit write, output addr_t pa);
    addr_t table_base;
    pa = 0;
    if (!xlat_root.exists(func) || (iova >> IovaW) != 0) return 0;
    table_base = xlat_root[func];
    for (int level = 0; level < 3; level++) begin
      pte_t entry = pte_t'(host_mem.read64(table_base + addr_t'(8 * ((iova >> (30 - 9 * level)) & 511))));
      if (!entry.valid) return 0;
      if (entry.leaf || level == 2) begin
        addr_t mask = (addr_t'(1) << (30 - 9 * level)) - 1;
        if (!entry.read || (write && !entry.write)) return 0;
        pa = (addr_t'({entry.ppn, 12'h000}) & ~mask) | (iova & mask);
        return 1;
      end
      table_base = addr_t'({entry.ppn, 12'h000});
    end
    return 0;
  endfunction

  // Bypass functions see host addresses directly
  bit bypass[int];

  function automatic addr_t host_pa(int func, addr_t iova, bit write);
    addr_t pa;
    if (bypass.exists(func) && bypass[func]) return iova;
    if (!translate(func, iova, write, pa)) tb_error($sformatf("no test mapping for f%0d iova %h", func, iova));
    return pa;
  endfunction

  function automatic addr_t dev_base(int func);
    foreach (dev_windows[i]) if (dev_windows[i].func == func) return dev_windows[i].base;
    return 0;
  endfunction

  // Compare a copy's destination with its source
  function automatic int copy_mismatch(copy_t entry, output string detail);
    addr_t dev = dev_base(entry.func) + entry.dev_off;
    addr_t page_pa = 0;
    detail = "";
    for (int unsigned i = 0; i < entry.length; i++) begin
      addr_t iova = entry.iova + addr_t'(i);
      addr_t host;
      byte unsigned host_byte;
      byte unsigned dev_byte;
      if (i == 0 || iova[11:0] == 0)
        page_pa = host_pa(entry.func, iova, entry.dir == int'(DIR_D2H)) & ~addr_t'(4095);
      host = page_pa | (iova & addr_t'(4095));
      host_byte = host_mem.read8(host);
      dev_byte = axi_mem.read8(dev + addr_t'(i));
      if (host_byte != dev_byte) begin
        detail = $sformatf("byte %0d host %h=%h dev %h=%h", i, host, host_byte, dev + addr_t'(i),
                           dev_byte);
        return int'(i) + 1;
      end
    end
    return 0;
  endfunction

  // Check that a recorded descriptor's data is already in place
  function automatic void record_arrived(record_log_t entry);
    string detail;
    int found = -1;
    foreach (copies[i]) begin
      if (copies[i].func == entry.func && copies[i].queue == entry.queue &&
          copies[i].cookie == entry.cookie) begin

        // Skip load copies, which are never checked
        if (copies[i].status == 32'hfd) return;
        if (!copies[i].recorded) begin
          found = i;
          break;
        end
      end
    end
    if (found < 0) begin
      tb_error($sformatf("record for unknown descriptor f%0d q%0d cookie %h", entry.func,
                         entry.queue, entry.cookie));
      return;
    end
    copies[found].recorded = 1;
    copies[found].seen_status = entry.status;
    if (entry.status == int'(ST_OK) && copy_mismatch(copies[found], detail) != 0)
      tb_error($sformatf("record f%0d q%0d cookie %h before its data: %s", entry.func,
                         entry.queue, entry.cookie, detail));
    if (copies[found].irq) irq_owed[entry.func * 16 + entry.queue]++;
  endfunction

  // Queue vectors as programmed, for the message order check
  int queue_vector[int];

  function automatic void message_arrived(msi_msg_t message);
    bit matched = 0;
    foreach (irq_owed[key]) begin
      if (key / 16 == message.func && irq_owed[key] > 0 &&
          queue_vector.exists(key) && queue_vector[key] == message.vector) begin
        irq_owed[key]--;
        matched = 1;
        break;
      end
    end
    if (!matched)
      tb_error($sformatf("MSI-X f%0d vector %0d without a record before it", message.func,
                         message.vector));
  endfunction

  // Reference model mirror
`ifdef BSP_REF_MODEL
  bsp_ref_pkg::bsp_ref_model ref_model;
`endif

  function automatic void model_mmio_write(int func, int bar, int offset, longint unsigned data,
                                           int bytes);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.mmio_write(func, bar, longint'(offset), data, bytes);
`endif
  endfunction

  function automatic void model_vfs(bit enable, int count);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.vf_enable(enable, count);
`endif
  endfunction

  function automatic void model_sideband(int func, bit bme, bit mse, bit msix_en, bit msix_mask,
                                         int mps, int mrrs);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.sideband(func, bme, mse, msix_en, msix_mask, mps, mrrs);
`endif
  endfunction

  function automatic void model_flr(int func);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.flr(func);
`endif
  endfunction

  function automatic void model_host_error(addr_t base, addr_t size, host_err_e kind);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.host_error(base, size, int'(kind) + 1);
`endif
  endfunction

  function automatic void model_axi_error(addr_t base, addr_t size);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.axi_error(base, size);
`endif
  endfunction

  function automatic void model_expect_faults(int func, int queue, fault_kind_e kind, int count);
`ifdef BSP_REF_MODEL
    for (int i = 0; i < count; i++)
      if (ref_model != null) ref_model.expect_fault(func, queue, int'(kind), 1);
`endif
  endfunction

  // Record and message arrival as the model sees them
  function automatic void model_record(int func, addr_t addr, byte unsigned payload[]);
`ifdef BSP_REF_MODEL
    if (ref_model != null &&
        ref_model.check_record_arrival(func, addr, host_mem, axi_mem, payload) != 0)
      tb_error($sformatf("model disagrees with the record of f%0d at %h", func, addr));
`endif
  endfunction

  function automatic void model_message(int func, addr_t addr, int unsigned data);
`ifdef BSP_REF_MODEL
    if (ref_model != null && ref_model.check_msi(func, addr, data) != 0)
      tb_error($sformatf("model disagrees with the MSI-X of f%0d at %h", func, addr));
`endif
  endfunction

  // Memory images, end-of-test events and refusals against the model
  function automatic void model_final();
`ifdef BSP_REF_MODEL
    if (ref_model == null) return;
    if (ref_model.check_host(host_mem) != 0) tb_error("host memory differs from the model");
    if (ref_model.check_dev(axi_mem) != 0) tb_error("device memory differs from the model");
    if (ref_model.final_check() != 0) tb_error("model final check failed");
`else
    tb_note("no reference model compiled in");
`endif
  endfunction

  // Stimulus goes to the memories and to the model's copies of them
  function automatic void stim_host8(addr_t addr, byte unsigned value);
    host_mem.write8(addr, value);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.host.write8(addr, value);
`endif
  endfunction

  function automatic void stim_host32(addr_t addr, int unsigned value);
    for (int i = 0; i < 4; i++) stim_host8(addr + addr_t'(i), 8'(value >> (8 * i)));
  endfunction

  function automatic void stim_host64(addr_t addr, longint unsigned value);
    for (int i = 0; i < 8; i++) stim_host8(addr + addr_t'(i), 8'(value >> (8 * i)));
  endfunction

  function automatic void stim_dev_random(addr_t addr, int unsigned count, int unsigned pattern);
    axi_mem.fill_random(addr, count, pattern);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.dev.fill_random(addr, count, pattern);
`endif
  endfunction

  // Clear every table between resets
  function automatic void clear_state();
    host_mem = new("host");
    axi_mem = new("axi");
`ifdef BSP_REF_MODEL
    ref_model = new();
`endif
    host_regions.delete();
    irq_addrs.delete();
    msi_log.delete();
    rings.delete();
    record_log.delete();
    irq_owed.delete();
    host_errors.delete();
    dev_windows.delete();
    axi_errors.delete();
    read_bytes.delete();
    write_bytes.delete();
    copies.delete();
    xlat_root.delete();
    bypass.delete();
    queue_vector.delete();
    next_page = 64'h0000_0000_0010_0000;
    level0_leaf_bit = 1;
  endfunction

endpackage
