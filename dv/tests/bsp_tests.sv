// Endpoint top-level tests

module bsp_tests;

  import bsp_pkg::*;
  import bsp_mem_pkg::*;
  import bsp_tb_pkg::*;

  // Register map through the software header
  import "DPI-C" function int unsigned bsp_dpi_bar(input int mgmt);
  import "DPI-C" function int unsigned bsp_dpi_block_id();
  import "DPI-C" function int unsigned bsp_dpi_queue_reg(input int queue_index, input int which);
  import "DPI-C" function int unsigned bsp_dpi_doorbell(input int queue_index);
  import "DPI-C" function int unsigned bsp_dpi_msix_reg(input int vector, input int field);
  import "DPI-C" function int unsigned bsp_dpi_msix_pba();
  import "DPI-C" function int unsigned bsp_dpi_fn_reg(input int info);
  import "DPI-C" function int unsigned bsp_dpi_mg_reg(input int which);
  import "DPI-C" function int unsigned bsp_dpi_mg_func(input int func, input int which);
  import "DPI-C" function int unsigned bsp_dpi_queue_ctrl(input int enable, input int log2_size,
                                                         input int vector);
  import "DPI-C" function int unsigned bsp_dpi_queue_restart();
  import "DPI-C" function int unsigned bsp_dpi_desc_ctrl(input int dir, input int irq,
                                                        input int fence);
  import "DPI-C" function int unsigned bsp_dpi_queue_halted(input int unsigned status);
  import "DPI-C" function int unsigned bsp_dpi_queue_busy(input int unsigned status);
  import "DPI-C" function int unsigned bsp_dpi_queue_error(input int unsigned status);
  import "DPI-C" function int unsigned bsp_dpi_xlat_ctrl(input int bypass);
  import "DPI-C" function int unsigned bsp_dpi_tag_quota(input int minimum, input int maximum);
  import "DPI-C" function int unsigned bsp_dpi_line_quota(input int minimum, input int maximum);
  import "DPI-C" function int unsigned bsp_dpi_inv_cmd(input int scope, input int func,
                                                      input int pages);
  import "DPI-C" function int unsigned bsp_dpi_fault_bit(input int kind);
  import "DPI-C" function int unsigned bsp_dpi_log_valid(input longint unsigned entry);
  import "DPI-C" function int unsigned bsp_dpi_log_func(input longint unsigned entry);
  import "DPI-C" function int unsigned bsp_dpi_log_queue(input longint unsigned entry);
  import "DPI-C" function int unsigned bsp_dpi_log_kind(input longint unsigned entry);
  import "DPI-C" function longint unsigned bsp_dpi_log_addr(input longint unsigned entry);

  // Selectors passed to the glue
  localparam int QDescBase = 0;
  localparam int QCplBase = 1;
  localparam int QCtrl = 2;
  localparam int QStatus = 3;
  localparam int QHead = 4;
  localparam int QTail = 5;
  localparam int FnFaultReg = 0;
  localparam int FnInfoReg = 1;
  localparam int MsixAddrLo = 0;
  localparam int MsixData = 2;
  localparam int MgIdReg = 0;
  localparam int MgStatusReg = 1;
  localparam int MgCplTimeoutReg = 2;
  localparam int MgFaultLogReg = 6;
  localparam int MgFaultOverflowReg = 7;
  localparam int MfWeightReg = 0;
  localparam int MfTagQuotaReg = 1;
  localparam int MfLineQuotaReg = 2;
  localparam int MfAperBaseReg = 3;
  localparam int MfAperSizeReg = 4;
  localparam int MfXlatRootReg = 5;
  localparam int MfXlatCtrlReg = 6;
  localparam int MfFaultReg = 7;

  localparam int StatusOk = 0;
  localparam int StatusUr = 1;

  // Memory layout
  localparam addr_t RingIova = 64'h0000_0010_0000_0000;
  localparam addr_t DataIova = 64'h0000_0020_0000_0000;
  localparam addr_t DataSpan = 64'h0000_0000_0080_0000;
  localparam addr_t DevWindowBase = 64'h0000_0000_1000_0000;
  localparam addr_t DevWindowStride = 64'h0000_0000_0020_0000;
  localparam addr_t DevWindowSize = 64'h0000_0000_0010_0000;

  function automatic addr_t func_pa(int func);
    if (func == 0) return 64'h0000_0000_4000_0000;
    return 64'h0000_0001_0000_0000 + addr_t'(func) * 64'h1000_0000;
  endfunction

  // Pages of different functions are spread over cache sets on purpose
  function automatic addr_t msi_addr(int func, int vector);
    return func_pa(func) + 64'h10_0000 + addr_t'(func) * 64'h1000 + addr_t'(4 * vector);
  endfunction

  bsp_rng rng = new(1);

  // Per-queue software state
  typedef struct {
    int log2;
    addr_t desc_iova;
    addr_t cpl_iova;
    int position;
    int vector;
  } queue_state_t;

  queue_state_t queues[int];
  addr_t host_next[int];
  addr_t dev_next[int];
  bit data_mapped[int];
  bit identity_data[int];

  // Register access
  task automatic reg_write(input int func, input bit mgmt, input int offset,
                           input longint unsigned data, input int bytes = 8);
    bsp_tb_top.u_mmio.mmio_write(func, int'(bsp_dpi_bar(int'(mgmt))), offset, data, bytes);
  endtask

  task automatic reg_read(input int func, input bit mgmt, input int offset, input int bytes,
                          output longint unsigned data, output int status);
    bsp_tb_top.u_mmio.mmio_read(func, int'(bsp_dpi_bar(int'(mgmt))), offset, bytes, data, status);
  endtask

  task automatic reg_expect(input int func, input bit mgmt, input int offset, input int bytes,
                            input longint unsigned expected, input longint unsigned mask,
                            input string what);
    longint unsigned data;
    int status;
    reg_read(func, mgmt, offset, bytes, data, status);
    if (status != StatusOk)
      tb_error($sformatf("%s: read status %0d", what, status));
    else if ((data & mask) != (expected & mask))
      tb_error($sformatf("%s: read %h, expected %h under mask %h", what, data, expected, mask));
    else
      tb_note($sformatf("%s: %h", what, data));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge bsp_tb_top.clk);
  endtask

  task automatic set_budget(input longint unsigned cycles);
    bsp_tb_top.budget = cycle + cycles;
  endtask

  // Reset and wait for the block to accept requests
  longint unsigned ready_cycle;

  // Forget the tables, queues and addresses so far, and give the fresh model the sideband
  function automatic void start_over();
    clear_state();
    bsp_tb_top.u_sb.mirror();
    queues.delete();
    host_next.delete();
    dev_next.delete();
  endfunction

  task automatic init_dut();
    start_over();
    data_mapped.delete();
    identity_data.delete();
    bsp_tb_top.reset_dut(16);
    wait_ready();

    // Table reads are PF requests, so the PF always has bus mastering
    enable_function(0);
  endtask

  task automatic wait_ready();
    do @(posedge bsp_tb_top.clk); while (!bsp_tb_top.cq_ready);
    ready_cycle = cycle;
    tb_note("block ready");
  endtask

  // Enable a function (MPS 256 and MRRS 512 bytes by default)
  task automatic enable_function(input int func, input int mps = 1, input int mrrs = 2);
    if (func > 0 && (!bsp_tb_top.sb_vf_enable || int'(bsp_tb_top.sb_num_vfs) < func))
      bsp_tb_top.u_sb.set_vfs(1, func > int'(bsp_tb_top.sb_num_vfs) ? func :
                                     int'(bsp_tb_top.sb_num_vfs));
    bsp_tb_top.u_sb.set_function(func, 1, 1, mps, mrrs);
    wait_cycles(4);
  endtask

  // Aperture and translation of a function
  task automatic setup_function(input int func, input bit use_bypass = 0);
    dev_window_t window;
    window.func = func;
    window.base = DevWindowBase + addr_t'(func) * DevWindowStride;
    window.size = DevWindowSize;
    window.read_bytes = 0;
    window.write_bytes = 0;
    dev_windows.push_back(window);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfAperBaseReg)), window.base);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfAperSizeReg)), window.size);
    if (use_bypass) begin
      bypass[func] = 1;
      reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfXlatCtrlReg)), longint'(bsp_dpi_xlat_ctrl(1)), 4);
    end else begin
      reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfXlatRootReg)), root_of(func));
      reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfXlatCtrlReg)), longint'(bsp_dpi_xlat_ctrl(0)), 4);
    end
    host_next[func] = 0;
    dev_next[func] = 0;
  endtask

  // Map the data region with 4 KiB leaves, 2 MiB leaves, 4 KiB then 2 MiB, or one 1 GiB leaf
  task automatic map_data(input int func, input int style);
    addr_t pa = func_pa(func) + 64'h0400_0000;
    if (bypass.exists(func)) begin
      host_allow(func, pa, DataSpan, 1);
      return;
    end

    // The 1 GiB leaf maps its gigabyte one to one, so the data keeps its physical address
    if (style == 3) begin
      map_leaf(func, pa & ~addr_t'(64'h3fff_ffff), pa & ~addr_t'(64'h3fff_ffff), 0, 1, 1);
      host_allow(func, pa, DataSpan, 1);
      identity_data[func] = 1;
      return;
    end
    case (style)
      0: map_range(func, DataIova, pa, DataSpan, 2, 1, 1);
      1: map_range(func, DataIova, pa, DataSpan, 1, 1, 1);
      default: begin
        map_range(func, DataIova, pa, DataSpan / 2, 2, 1, 1);
        map_range(func, DataIova + DataSpan / 2, pa + DataSpan / 2, DataSpan / 2, 1, 1, 1);
      end
    endcase
    data_mapped[func] = 1;
  endtask

  // Host data address as the function sees it
  function automatic addr_t data_base(int func);
    if (bypass.exists(func) || identity_data.exists(func)) return func_pa(func) + 64'h0400_0000;
    return DataIova;
  endfunction

  function automatic addr_t host_alloc(int func, int unsigned bytes, int unsigned align = 64);
    addr_t offset = (host_next[func] + addr_t'(align) - 1) / addr_t'(align) * addr_t'(align);
    host_next[func] = offset + addr_t'(bytes);
    if (host_next[func] > DataSpan) tb_error($sformatf("host data of f%0d exhausted", func));
    return data_base(func) + offset;
  endfunction

  function automatic addr_t dev_alloc(int func, int unsigned bytes, int unsigned align = 64);
    addr_t offset = (dev_next[func] + addr_t'(align) - 1) / addr_t'(align) * addr_t'(align);
    dev_next[func] = offset + addr_t'(bytes);
    if (dev_next[func] > DevWindowSize) tb_error($sformatf("device window of f%0d exhausted", func));
    return offset;
  endfunction

  // MSI-X vector with its message page mapped one to one
  task automatic setup_vector(input int func, input int vector);
    irq_addr_t entry;
    addr_t page = msi_addr(func, vector) & ~addr_t'(4095);
    int offset = int'(bsp_dpi_msix_reg(vector, MsixAddrLo));
    addr_t mapped;
    if (!bypass.exists(func) && !translate(func, page, 1, mapped))
      map_range(func, page, page, 4096, 2, 1, 1);
    else if (!host_allowed(func, page, 4096, 1))
      host_allow(func, page, 4096, 1);
    entry.func = func;
    entry.vector = vector;
    entry.addr = msi_addr(func, vector);
    irq_addrs.push_back(entry);
    reg_write(func, 0, offset, msi_addr(func, vector));
    reg_write(func, 0, int'(bsp_dpi_msix_reg(vector, MsixData)),
              {32'h0, 32'hb5b0_0000 | 32'(func << 8) | 32'(vector)});
  endtask

  // Rings of a queue, mapped read-only (descriptors) and writable (records)
  task automatic setup_queue(input int func, input int queue, input int log2 = 4,
                             input int vector = 0);
    queue_state_t state;
    addr_t ring_pa = func_pa(func) + addr_t'(queue) * 64'h4000;
    state.log2 = log2;
    state.position = 0;
    state.vector = vector;
    if (bypass.exists(func)) begin
      state.desc_iova = ring_pa;
      state.cpl_iova = ring_pa + 64'h2000;
      host_allow(func, ring_pa, 64'h2000, 0);
      host_allow(func, ring_pa + 64'h2000, 64'h1000, 1);
    end else begin
      state.desc_iova = RingIova + addr_t'(func) * 64'h4_1000 + addr_t'(queue) * 64'h4000;
      state.cpl_iova = state.desc_iova + 64'h2000;
      map_range(func, state.desc_iova, ring_pa, 64'h2000, 2, 1, 0);
      map_range(func, state.cpl_iova, ring_pa + 64'h2000, 64'h1000, 2, 1, 1);
    end
    for (int i = 0; i < (32 << log2); i += 8) stim_host64(ring_pa + addr_t'(i), 0);
    begin
      ring_t ring;
      ring.func = func;
      ring.queue = queue;
      ring.base = ring_pa + 64'h2000;
      ring.entries = 1 << log2;
      rings.push_back(ring);
    end
    queues[func * 16 + queue] = state;
    queue_vector[func * 16 + queue] = vector;
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QDescBase)), state.desc_iova);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCplBase)), state.cpl_iova);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCtrl)),
              longint'(bsp_dpi_queue_ctrl(1, log2, vector)), 4);
  endtask

  // Place a descriptor in the ring without ringing the doorbell
  function automatic void post_copy(int func, int queue, dir_e dir, addr_t iova, addr_t dev_off,
                                    int unsigned length, bit irq, int unsigned status = 0,
                                    bit fence = 0);
    queue_state_t state = queues[func * 16 + queue];
    int size = 1 << state.log2;
    addr_t slot = host_pa(func, state.desc_iova + addr_t'(32 * (state.position % size)), 0);
    copy_t entry;
    int unsigned cookie = {8'(func), 4'(queue), 4'hc, 16'(state.position)};
    stim_host64(slot, iova);
    stim_host64(slot + 8, dev_off);
    stim_host32(slot + 16, length);
    stim_host32(slot + 20, bsp_dpi_desc_ctrl(int'(dir), int'(irq), int'(fence)));
    stim_host32(slot + 24, cookie);
    stim_host32(slot + 28, 0);
    entry.func = func;
    entry.queue = queue;
    entry.dir = int'(dir);
    entry.iova = iova;
    entry.dev_off = dev_off;
    entry.length = length;
    entry.cookie = cookie;
    entry.irq = irq;
    entry.status = status;
    entry.recorded = 0;
    entry.seen_status = 0;
    copies.push_back(entry);
    queues[func * 16 + queue].position++;
  endfunction

  task automatic ring_doorbell(input int func, input int queue);
    queue_state_t state = queues[func * 16 + queue];
    reg_write(func, 0, int'(bsp_dpi_doorbell(queue)),
              longint'(state.position % (1 << state.log2)), 4);
  endtask

  // Source data for a copy
  function automatic void fill_source(int func, dir_e dir, addr_t iova, addr_t dev_off,
                                      int unsigned length);
    int unsigned pattern = rng.next();
    if (dir == DIR_H2D) begin
      addr_t page_pa = 0;
      for (int unsigned i = 0; i < length; i++) begin
        addr_t byte_iova = iova + addr_t'(i);
        if (i == 0 || byte_iova[11:0] == 0)
          page_pa = host_pa(func, byte_iova, 0) & ~addr_t'(4095);
        stim_host8(page_pa | (byte_iova & addr_t'(4095)), 8'(pattern + i * 37 + (i >> 8)));
      end
    end else begin
      stim_dev_random(dev_base(func) + dev_off, length, pattern);
    end
  endfunction

  // Allocate buffers, fill the source and post one copy
  function automatic void add_copy(int func, int queue, dir_e dir, int unsigned length,
                                   int unsigned host_align = 64, int unsigned dev_align = 64,
                                   int unsigned host_skew = 0, int unsigned dev_skew = 0,
                                   bit irq = 1);
    addr_t iova = host_alloc(func, length + host_skew, host_align) + addr_t'(host_skew);
    addr_t dev_off = dev_alloc(func, length + dev_skew, dev_align) + addr_t'(dev_skew);
    fill_source(func, dir, iova, dev_off, length);
    post_copy(func, queue, dir, iova, dev_off, length, irq);
  endfunction

  function automatic int records_missing();
    int missing = 0;
    foreach (copies[i]) if (!copies[i].recorded) missing++;
    return missing;
  endfunction

  task automatic wait_records(input longint unsigned limit);
    longint unsigned stop = cycle + limit;
    while (records_missing() > 0 && cycle < stop) wait_cycles(16);
    if (records_missing() > 0)
      tb_error($sformatf("%0d of %0d records missing after %0d cycles", records_missing(),
                         copies.size(), limit));
    else
      tb_note($sformatf("all %0d records in", copies.size()));
  endtask

  task automatic wait_messages(input longint unsigned limit);
    longint unsigned stop = cycle + limit;
    while (messages_owed() > 0 && cycle < stop) wait_cycles(16);
  endtask

  function automatic int messages_owed();
    int owed = 0;
    foreach (irq_owed[key]) owed += irq_owed[key];
    return owed;
  endfunction

  typedef struct {
    int func;
    int queue;
    int kind;
    longint unsigned addr;
  } fault_entry_t;

  fault_entry_t faults_seen[$];

  // Empty the PF fault log and compare it with the model
  task automatic check_faults();
    longint unsigned entry;
    longint unsigned overflow;
    int status;
`ifdef BSP_REF_MODEL
    bsp_ref_pkg::ref_fault_t observed[$];
`endif
    for (int i = 0; i <= int'(FaultLogDepth); i++) begin
      reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultLogReg)), 8, entry, status);
      if (status != StatusOk) begin
        tb_error($sformatf("fault log read status %0d", status));
        break;
      end
      if (bsp_dpi_log_valid(entry) == 0) break;
      faults_seen.push_back('{int'(bsp_dpi_log_func(entry)), int'(bsp_dpi_log_queue(entry)),
                              int'(bsp_dpi_log_kind(entry)), bsp_dpi_log_addr(entry)});
      tb_note($sformatf("fault f%0d q%0d kind %0d addr %h", bsp_dpi_log_func(entry),
                        bsp_dpi_log_queue(entry), bsp_dpi_log_kind(entry),
                        bsp_dpi_log_addr(entry)));
`ifdef BSP_REF_MODEL
      observed.push_back('{int'(bsp_dpi_log_func(entry)), int'(bsp_dpi_log_queue(entry)),
                           int'(bsp_dpi_log_kind(entry)), bsp_dpi_log_addr(entry)});
`endif
    end
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, overflow, status);
`ifdef BSP_REF_MODEL
    if (ref_model != null && ref_model.check_faults(observed, 32'(overflow)) != 0)
      tb_error("fault log differs from the model");
`endif
  endtask

  // End-of-test comparison of every copy, record and message
  task automatic check_all(input bit messages = 1);
    string detail;
    int checked = 0;
    foreach (copies[i]) begin
      if (!copies[i].recorded) continue;
      if (copies[i].seen_status != copies[i].status) begin
        tb_error($sformatf("f%0d q%0d cookie %h status %0d, expected %0d", copies[i].func,
                           copies[i].queue, copies[i].cookie, copies[i].seen_status,
                           copies[i].status));
      end else if (copies[i].status == int'(ST_OK)) begin
        int bad = copy_mismatch(copies[i], detail);
        if (bad != 0)
          tb_error($sformatf("f%0d q%0d cookie %h data differs: %s", copies[i].func,
                             copies[i].queue, copies[i].cookie, detail));
        checked++;
      end
    end
    foreach (record_log[i]) begin
      int key = record_log[i].func * 16 + record_log[i].queue;
      int size = queues.exists(key) ? 1 << queues[key].log2 : 1;
      if (record_log[i].entry != int'(record_log[i].index) % size)
        tb_error($sformatf("record at entry %0d carries index %0d", record_log[i].entry,
                           record_log[i].index));
      if (record_log[i].phase != ((int'(record_log[i].cookie[15:0]) / size) % 2 == 0))
        tb_error($sformatf("record cookie %h has phase %0b", record_log[i].cookie,
                           record_log[i].phase));
    end
    if (messages) begin
      wait_messages(2000);
      if (messages_owed() > 0) tb_error($sformatf("%0d MSI-X messages missing", messages_owed()));
    end
    check_faults();
    model_final();
    tb_note($sformatf("checked %0d copies, %0d records, %0d messages", checked,
                      record_log.size(), msi_log.size()));
  endtask

  // Bring a function up with its aperture, tables, vector and queues
  task automatic bring_up(input int func, input int queue_count, input int style = 0,
                          input bit use_bypass = 0, input int log2 = 5);
    enable_function(func);
    setup_function(func, use_bypass);
    map_data(func, style);
    setup_vector(func, 0);
    bsp_tb_top.u_sb.set_msix(func, 1, 0);
    for (int q = 0; q < queue_count; q++) setup_queue(func, q, log2, 0);
  endtask

  // Tests

  // Present a write from reset release and check it lands in the first ready cycle
  task automatic first_cycle_access(input longint unsigned value, input int reset_cycles = 16);
    int id;
    bsp_tb_top.reset_dut(reset_cycles);
    fork
      wait_ready();
      reg_write(0, 0, int'(bsp_dpi_queue_reg(1, QDescBase)), value);
    join
    id = bsp_tb_top.u_mmio.last_id();
    if (bsp_tb_top.u_mmio.accepted_at(id) != ready_cycle)
      tb_error($sformatf("write waiting since reset accepted at cycle %0d, block ready at %0d",
                         bsp_tb_top.u_mmio.accepted_at(id), ready_cycle));
    else
      tb_note($sformatf("write waiting since reset accepted in the first ready cycle %0d",
                        ready_cycle));
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(1, QDescBase)), 8, value, '1,
               "first-cycle write read back");
  endtask

  task automatic test_smoke_mmio();
    longint unsigned data;
    int status;
    set_budget(20_000);
    clear_state();
    bsp_tb_top.u_sb.set_function(0, 1, 1, 1, 2);

    // Access in the first cycle after initialization
    first_cycle_access(64'h0000_0042_0000_1100);
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, longint'(bsp_dpi_block_id()),
               64'hffff_ffff, "block ID");

    // Reset values
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(0, QCtrl)), 4, 64'h30, 64'hffff_ffff,
               "queue control reset value");
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 4, 64'h4000, 64'hffff_ffff,
               "completion timeout reset value");
    reg_expect(0, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, 64'h0, 64'hffff_ffff, "PF info");

    // Write and read back queue registers
    reg_write(0, 0, int'(bsp_dpi_queue_reg(3, QDescBase)), 64'h0000_0012_3456_7000);
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(3, QDescBase)), 8, 64'h0000_0012_3456_7000, '1,
               "queue 3 descriptor base");
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(3, QDescBase)) + 4, 4, 64'h12, 64'hffff_ffff,
               "queue 3 descriptor base, upper half");
    reg_write(0, 0, int'(bsp_dpi_queue_reg(5, QCplBase)), 64'h0000_0001_0000_20ff);
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(5, QCplBase)), 8, 64'h0000_0001_0000_2000, '1,
               "queue 5 completion base, low byte reads zero");
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(3, QDescBase)), 8, 64'h0000_0012_3456_7000, '1,
               "queue 3 unchanged");

    // Bad offsets answer UR
    reg_read(0, 0, 'h5000, 4, data, status);
    if (status != StatusUr) tb_error($sformatf("function BAR 0x5000 read status %0d", status));
    reg_read(0, 0, int'(bsp_dpi_queue_reg(2, QDescBase)) + 'h20, 4, data, status);
    if (status != StatusUr) tb_error($sformatf("queue block offset 0x20 read status %0d", status));
    reg_read(0, 1, 'h0f00, 4, data, status);
    if (status != StatusUr) tb_error($sformatf("management BAR 0x0f00 read status %0d", status));

    // A disabled VF answers UR
    bsp_tb_top.u_mmio.mmio_read(1, int'(bsp_dpi_bar(0)), int'(bsp_dpi_queue_reg(0, QCtrl)), 4,
                                data, status);
    if (status != StatusUr) tb_error($sformatf("disabled VF read status %0d", status));

    // A refused write is dropped, logged, and the block still answers
    reg_write(0, 0, 'h5000, 64'hdead, 4);
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, longint'(bsp_dpi_block_id()),
               64'hffff_ffff, "ID after a refused write");
    check_faults();
  endtask

  // One copy through a real walk with 4 KiB leaves
  task automatic one_copy(input dir_e dir);
    set_budget(40_000);
    init_dut();
    bring_up(0, 1, 0);
    add_copy(0, 0, dir, 4096);
    ring_doorbell(0, 0);
    wait_records(30_000);
    check_all();
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(0, QHead)), 4, 1, 64'hffff, "queue head after one copy");
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(0, QTail)), 4, 1, 64'hffff, "queue tail after one copy");
  endtask

  task automatic test_h2d_one();
    one_copy(DIR_H2D);
  endtask

  task automatic test_d2h_one();
    one_copy(DIR_D2H);
  endtask

  // Several functions and queues, byte-granular lengths and offsets
  task automatic multi_copy(input dir_e dir, input int funcs, input int per_queue,
                            input int max_length);
    set_budget(400_000);
    init_dut();
    for (int f = 0; f < funcs; f++) bring_up(f * 5, 4, f % 4);
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < 4; q++)
        for (int n = 0; n < per_queue; n++)
          add_copy(f * 5, q, dir, 1 + rng.below(max_length), 1, 1, rng.below(64),
                   rng.below(64), n == per_queue - 1);
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < 4; q++) ring_doorbell(f * 5, q);
    wait_records(350_000);
    check_all();
  endtask

  task automatic test_h2d_multi();
    multi_copy(DIR_H2D, 4, 3, 12_000);
  endtask

  task automatic test_d2h_multi();
    multi_copy(DIR_D2H, 4, 3, 12_000);
  endtask

  // Copies in both directions for a bypass function beside a translated one
  task automatic test_bypass();
    set_budget(100_000);
    init_dut();
    bring_up(0, 2, 0, 1);
    bring_up(2, 2, 0, 0);
    for (int q = 0; q < 2; q++) begin
      add_copy(0, q, q == 0 ? DIR_H2D : DIR_D2H, 3000 + rng.below(2000), 1, 1, 5, 9);
      add_copy(2, q, q == 0 ? DIR_H2D : DIR_D2H, 3000 + rng.below(2000), 1, 1, 5, 9);
      ring_doorbell(0, q);
      ring_doorbell(2, q);
    end
    wait_records(80_000);
    check_all();
  endtask

  // Data reads that end in UR, CA, poison and drop, each halting its queue
  task automatic test_cpl_errors();
    host_err_e kinds[4] = '{HE_UR, HE_CA, HE_POISON, HE_DROP};
    status_e expect_status[4] = '{ST_CPL_UR, ST_CPL_CA, ST_POISON, ST_TIMEOUT};
    fault_kind_e expect_kind[4] = '{FK_CPL_UR, FK_CPL_CA, FK_CPL_POISON, FK_CPL_TIMEOUT};
    addr_t failing_read[4];
    set_budget(200_000);
    init_dut();
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 8, 4);
    bring_up(0, 4, 0);
    for (int q = 0; q < 4; q++) begin
      addr_t iova = host_alloc(0, 2048, 4096);
      addr_t bad = host_pa(0, iova + 1024, 0);
      fill_source(0, DIR_H2D, iova, dev_alloc(0, 2048), 2048);
      host_inject(bad, 64, kinds[q], 0);
      failing_read[q] = bad;
      post_copy(0, q, DIR_H2D, iova, dev_next[0] - 2048, 2048, 1, int'(expect_status[q]));
      add_copy(0, q, DIR_H2D, 512, 64, 64, 0, 0, 1);
      copies[copies.size() - 1].status = 32'hff;
      ring_doorbell(0, q);
    end
    wait_cycles(60_000);
    foreach (copies[i]) begin
      if (copies[i].status == 32'hff) begin
        if (copies[i].recorded)
          tb_error($sformatf("descriptor after an error on q%0d was not discarded",
                             copies[i].queue));
        copies[i].recorded = 1;
        copies[i].seen_status = 32'hff;
        if (copies[i].irq) irq_owed[copies[i].func * 16 + copies[i].queue]++;
      end
    end
    foreach (irq_owed[key]) irq_owed[key] = 0;
    wait_records(1000);
    check_all(0);

    // The fault address is the host address of the failing read
    for (int q = 0; q < 4; q++) begin
      bit found = 0;
      foreach (faults_seen[i])
        if (faults_seen[i].queue == q && faults_seen[i].kind == int'(expect_kind[q])) begin
          found = 1;
          if (faults_seen[i].addr != (failing_read[q] & 64'h0000_ffff_ffff_ffff))
            tb_error($sformatf("%s fault address %h, expected the read address %h",
                               expect_kind[q].name(), faults_seen[i].addr, failing_read[q]));
        end
      if (!found) tb_error($sformatf("no %s fault for queue %0d", expect_kind[q].name(), q));
    end
    for (int q = 0; q < 4; q++) begin
      longint unsigned data;
      int status;
      reg_read(0, 0, int'(bsp_dpi_queue_reg(q, QStatus)), 4, data, status);
      tb_note($sformatf("queue %0d status %h", q, data));
      if (bsp_dpi_queue_halted(32'(data)) == 0 ||
          bsp_dpi_queue_error(32'(data)) != 32'(expect_status[q]))
        tb_error($sformatf("queue %0d status %h, expected halted with error %0d", q, data,
                           expect_status[q]));
    end
  endtask

  // Copy from an unmapped page and expect a translation fault
  task automatic test_xlat_fault();
    longint unsigned data;
    int status;
    set_budget(80_000);
    init_dut();
    bring_up(0, 1, 0);
    post_copy(0, 0, DIR_H2D, DataIova + DataSpan + 64'h1000, 0, 256, 1, int'(ST_XLAT_FAULT));
    ring_doorbell(0, 0);
    wait_records(40_000);
    reg_read(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, data, status);
    tb_note($sformatf("function fault status %h", data));
    reg_expect(0, 1, int'(bsp_dpi_mg_func(0, MfFaultReg)), 4, data, 64'h7fff,
               "management copy of the fault status");
    if (status != StatusOk ||
        (32'(data) & bsp_dpi_fault_bit(int'(FK_XLAT))) == 0 ||
        (32'(data) & bsp_dpi_fault_bit(int'(FK_QUEUE_HALT))) == 0)
      tb_error($sformatf("function fault status %h lacks FK_XLAT or FK_QUEUE_HALT", data));
    check_all();
  endtask

  // Copy past the end of the aperture
  task automatic test_aperture_fault();
    set_budget(80_000);
    init_dut();
    bring_up(0, 2, 0);
    begin
      addr_t iova = host_alloc(0, 4096);
      fill_source(0, DIR_H2D, iova, 0, 0);
      post_copy(0, 0, DIR_H2D, iova, DevWindowSize - 1024, 4096, 1, int'(ST_APERTURE));
      post_copy(0, 1, DIR_D2H, iova, DevWindowSize + 64'h1000, 512, 1, int'(ST_APERTURE));
    end
    ring_doorbell(0, 0);
    ring_doorbell(0, 1);
    wait_records(40_000);
    check_all();
  endtask

  // SLVERR on a write burst and on a read burst
  task automatic test_axi_error();
    axi_err_t entry;
    set_budget(80_000);
    init_dut();
    bring_up(0, 2, 0);
    add_copy(0, 0, DIR_H2D, 2048);
    copies[0].status = int'(ST_AXI_ERR);
    add_copy(0, 1, DIR_D2H, 2048);
    copies[1].status = int'(ST_AXI_ERR);
    entry.base = dev_base(0) + copies[0].dev_off + 512;
    entry.size = 64;
    axi_errors.push_back(entry);
    model_axi_error(entry.base, entry.size);
    entry.base = dev_base(0) + copies[1].dev_off + 1024;
    axi_errors.push_back(entry);
    model_axi_error(entry.base, entry.size);
    ring_doorbell(0, 0);
    ring_doorbell(0, 1);
    wait_records(40_000);
    check_all();
  endtask

  // Read the block ID after a reset
  task automatic expect_block_id();
    longint unsigned data;
    int status;
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, data, status);
    if (status != StatusOk || data[31:0] != bsp_dpi_block_id())
      tb_error($sformatf("ID read after reset %h status %0d", data, status));
  endtask

  // Copy both ways on each queue of the first functions, reset the block in the middle, write in
  // the first ready cycle and read the block ID
  task automatic reset_under_traffic(input int funcs, input int run_cycles,
                                     input longint unsigned value, input int reset_cycles,
                                     input string what);
    for (int f = 0; f < funcs; f++) bring_up(f, 2, 0);
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < 2; q++) begin
        add_copy(f, q, q == 0 ? DIR_H2D : DIR_D2H, 16384, 1, 1, 3, 7);
        ring_doorbell(f, q);
      end
    wait_cycles(run_cycles);
    tb_note(what);
    first_cycle_access(value, reset_cycles);
    expect_block_id();
  endtask

  // Reset under traffic, then an access in the first cycle after initialization
  task automatic test_reset_mid_traffic();
    set_budget(200_000);
    init_dut();
    reset_under_traffic(3, 3500, 64'h0000_0077_0000_2200, 16, "reset under traffic");

    // Start over and copy again
    start_over();
    bring_up(1, 1, 0);
    add_copy(1, 0, DIR_H2D, 4096);
    ring_doorbell(1, 0);
    wait_records(40_000);
    check_all();
  endtask

  // Random backpressure on every port
  task automatic test_backpressure_random();
    bsp_tb_top.u_host.hdr_stall_pct = 30;
    bsp_tb_top.u_host.data_stall_pct = 30;
    bsp_tb_top.u_host.rc_gap_pct = 20;
    bsp_tb_top.u_host.latency_jitter = 200;
    bsp_tb_top.u_mmio.cc_stall_pct = 40;
    bsp_tb_top.u_axi.aw_stall_pct = 30;
    bsp_tb_top.u_axi.w_stall_pct = 30;
    bsp_tb_top.u_axi.b_gap_pct = 30;
    bsp_tb_top.u_axi.ar_stall_pct = 30;
    bsp_tb_top.u_axi.r_gap_pct = 30;
    bsp_tb_top.u_axi.b_latency = 40;
    set_budget(500_000);
    init_dut();
    for (int f = 0; f < 3; f++) bring_up(f * 7, 2, f % 3);
    for (int f = 0; f < 3; f++)
      for (int q = 0; q < 2; q++)
        for (int n = 0; n < 4; n++)
          add_copy(f * 7, q, n % 2 == 0 ? DIR_H2D : DIR_D2H, 1 + rng.below(9000), 1, 1,
                   rng.below(64), rng.below(64), n == 3);
    for (int f = 0; f < 3; f++)
      for (int q = 0; q < 2; q++) ring_doorbell(f * 7, q);
    wait_records(450_000);
    check_all();
  endtask

  // Restart a halted queue
  task automatic restart_queue(input int func, input int queue, input bit wait_write = 1);
    queue_state_t state = queues[func * 16 + queue];
    longint unsigned value = {32'h0, bsp_dpi_queue_ctrl(1, state.log2, state.vector) |
                                     bsp_dpi_queue_restart()};
    if (wait_write) reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCtrl)), value, 4);
    else bsp_tb_top.u_mmio.mmio_post(func, int'(bsp_dpi_bar(0)),
                                     int'(bsp_dpi_queue_reg(queue, QCtrl)), value, 4);
  endtask

  task automatic expect_halt(input int func, input int queue, input status_e reason);
    longint unsigned data;
    int status;
    reg_read(func, 0, int'(bsp_dpi_queue_reg(queue, QStatus)), 4, data, status);
    if (bsp_dpi_queue_halted(32'(data)) == 0 || bsp_dpi_queue_error(32'(data)) != 32'(reason))
      tb_error($sformatf("f%0d q%0d status %h, expected halted with error %0d", func, queue, data,
                         reason));
  endtask

  // Drop injected host errors from here on
  function automatic void clear_host_errors();
    host_errors.delete();
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.host_error_clear();
`endif
  endfunction

  // Halt on UR, then send RESTART and a doorbell back to back so that both copies run
  task automatic test_restart_then_doorbell();
    addr_t iova;
    set_budget(150_000);
    init_dut();
    bring_up(0, 1, 0);
    bring_up(1, 1, 0);
    iova = host_alloc(0, 1024);
    fill_source(0, DIR_H2D, iova, 0, 1024);
    host_inject(host_pa(0, iova + 512, 0), 64, HE_UR);
    post_copy(0, 0, DIR_H2D, iova, dev_alloc(0, 1024), 1024, 1, int'(ST_CPL_UR));
    add_copy(0, 0, DIR_H2D, 2048);
    ring_doorbell(0, 0);
    while (!copies[0].recorded && cycle < bsp_tb_top.budget) wait_cycles(16);
    wait_cycles(3000);
    expect_halt(0, 0, ST_CPL_UR);
    if (copies[1].recorded) tb_error("descriptor behind the failing one got a record");
    clear_host_errors();

    // Keep the register bus busy from another function meanwhile
    add_copy(0, 0, DIR_D2H, 3000);
    fork
      for (int i = 0; i < 20; i++) begin
        longint unsigned data;
        int status;
        reg_read(1, 0, int'(bsp_dpi_queue_reg(0, QStatus)), 4, data, status);
      end
      begin
        restart_queue(0, 0, 0);
        ring_doorbell(0, 0);
      end
    join
    wait_records(60_000);
    check_all();
  endtask

  // UR on one descriptor while the next one's reads are in flight, then an immediate restart
  task automatic test_halt_restart_reads_in_flight();
    addr_t iova;
    set_budget(200_000);
    init_dut();
    bsp_tb_top.u_host.latency_jitter = 400;
    bring_up(0, 1, 0);
    iova = host_alloc(0, 4096);
    fill_source(0, DIR_H2D, iova, 0, 4096);
    host_inject(host_pa(0, iova + 3584, 0), 64, HE_UR);
    post_copy(0, 0, DIR_H2D, iova, dev_alloc(0, 4096), 4096, 1, int'(ST_CPL_UR));
    for (int n = 0; n < 3; n++) add_copy(0, 0, DIR_H2D, 8192, 1, 1, n * 3, n * 5);
    ring_doorbell(0, 0);
    while (!copies[0].recorded && cycle < bsp_tb_top.budget) wait_cycles(4);
    clear_host_errors();
    restart_queue(0, 0);
    wait_records(120_000);
    check_all();
  endtask

  // Heavy AXI write backpressure so that many drained tags wait while others read
  task automatic test_h2d_tag_held_through_drain();
    bsp_tb_top.u_axi.w_stall_pct = 85;
    bsp_tb_top.u_axi.aw_stall_pct = 50;
    bsp_tb_top.u_axi.b_latency = 60;
    set_budget(600_000);
    init_dut();
    for (int f = 0; f < 4; f++) bring_up(f, 2, 0);
    for (int f = 0; f < 4; f++)
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < 3; n++) add_copy(f, q, DIR_H2D, 2048 + rng.below(6000), 1, 1,
                                             rng.below(64), rng.below(64), n == 2);
        ring_doorbell(f, q);
      end
    wait_records(550_000);
    check_all();
  endtask

  // A message address that is an IOVA mapped elsewhere
  task automatic test_msix_address_translated();
    irq_addr_t entry;
    addr_t iova = 64'h0000_0030_0000_0000;
    addr_t page = func_pa(2) + 64'h11_0000;
    set_budget(60_000);
    init_dut();
    bring_up(2, 1, 0);
    map_range(2, iova, page, 4096, 2, 1, 1);
    entry.func = 2;
    entry.vector = 3;
    entry.addr = page + 64'h40;
    irq_addrs.push_back(entry);
    reg_write(2, 0, int'(bsp_dpi_msix_reg(3, MsixAddrLo)), iova + 64'h40);
    reg_write(2, 0, int'(bsp_dpi_msix_reg(3, MsixData)), 64'h0000_0000_0000_c0de);
    queue_vector[2 * 16 + 0] = 3;
    reg_write(2, 0, int'(bsp_dpi_queue_reg(0, QCtrl)), longint'(bsp_dpi_queue_ctrl(1, 5, 3)), 4);
    add_copy(2, 0, DIR_D2H, 700);
    ring_doorbell(2, 0);
    wait_records(40_000);
    check_all();
    if (msi_log.size() != 1 || msi_log[0].data != 32'hc0de)
      tb_error($sformatf("%0d messages at the translated address", msi_log.size()));
  endtask

  // Poison on a middle completion of a split read
  task automatic test_cpl_poison_split_read();
    addr_t iova;
    set_budget(80_000);
    init_dut();
    bring_up(0, 1, 0);
    iova = host_alloc(0, 512, 512);
    fill_source(0, DIR_H2D, iova, 0, 512);
    host_inject(host_pa(0, iova, 0), 512, HE_POISON, 3);
    post_copy(0, 0, DIR_H2D, iova, dev_alloc(0, 512), 512, 1, int'(ST_POISON));
    ring_doorbell(0, 0);
    wait_records(40_000);
    expect_halt(0, 0, ST_POISON);
    check_all();
  endtask

  // Reads pile up behind a stalled CC while posted writes keep flowing
  task automatic test_mmio_np_credits_cc_stall();
    longint unsigned data[12];
    int status[12];
    longint unsigned start;
    set_budget(60_000);
    init_dut();
    enable_function(0);
    bsp_tb_top.u_mmio.cc_stall_pct = 100;
    for (int i = 0; i < 12; i++) begin
      automatic int index = i;
      fork
        reg_read(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, data[index], status[index]);
      join_none
    end
    wait_cycles(200);
    if (bsp_tb_top.cq_np_ok) tb_error("cq_np_ok_o still high with every credit taken");
    start = cycle;
    for (int q = 0; q < 8; q++)
      reg_write(0, 0, int'(bsp_dpi_queue_reg(q, QDescBase)), 64'h1000 * longint'(q + 1));
    tb_note($sformatf("8 writes passed the held reads in %0d cycles", cycle - start));
    if (cycle - start > 200) tb_error("posted writes waited on the stalled CC");
    bsp_tb_top.u_mmio.cc_stall_pct = 0;
    wait fork;
    for (int i = 0; i < 12; i++)
      if (status[i] != StatusOk || data[i][31:0] != bsp_dpi_block_id())
        tb_error($sformatf("read %0d returned %h status %0d", i, data[i], status[i]));
    for (int q = 0; q < 8; q++)
      reg_expect(0, 0, int'(bsp_dpi_queue_reg(q, QDescBase)), 8, 64'h1000 * longint'(q + 1), '1,
                 $sformatf("queue %0d descriptor base", q));
  endtask

  // One VF rings doorbells without pause while others copy
  task automatic test_doorbell_storm();
    longint unsigned data;
    int status;
    longint unsigned start;
    longint unsigned worst = 0;
    bit storming = 1;
    set_budget(300_000);
    init_dut();
    for (int f = 0; f < 4; f++) bring_up(f, 2, 0);
    for (int f = 0; f < 3; f++)
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < 3; n++) add_copy(f, q, q == 0 ? DIR_H2D : DIR_D2H, 4096);
        ring_doorbell(f, q);
      end
    fork
      while (storming) ring_doorbell(3, 0);
      begin
        for (int i = 0; i < 20; i++) begin
          start = cycle;
          reg_read(1, 0, int'(bsp_dpi_queue_reg(0, QHead)), 4, data, status);
          if (cycle - start > worst) worst = cycle - start;
          wait_cycles(500);
        end
        wait_records(200_000);
        storming = 0;
      end
    join
    tb_note($sformatf("worst MMIO read latency under the storm: %0d cycles", worst));
    check_all();
  endtask

  // FLR of several VFs together while the PF copies
  task automatic test_flr_several_vfs();
    longint unsigned data;
    longint unsigned stop;
    int status;
    set_budget(300_000);
    init_dut();
    flr_watch_on();
    for (int f = 0; f < 5; f++) bring_up(f, 1, 0);
    for (int f = 0; f < 5; f++) begin
      add_copy(f, 0, f % 2 == 0 ? DIR_H2D : DIR_D2H, 16384);
      ring_doorbell(f, 0);
    end

    // Reset the VFs once the H2D ones have data reads open and the D2H ones have descriptors
    stop = cycle + 20_000;
    while (cycle < stop && !(bsp_tb_top.u_host.open_reads(2) > 0 &&
                             bsp_tb_top.u_host.open_reads(4) > 0 &&
                             bsp_tb_top.u_host.last_completion(1) > 0 &&
                             bsp_tb_top.u_host.last_completion(3) > 0))
      wait_cycles(1);
    tb_note($sformatf("FLR of f1 to f4, %0d and %0d reads open on f2 and f4",
                      bsp_tb_top.u_host.open_reads(2), bsp_tb_top.u_host.open_reads(4)));
    fork
      bsp_tb_top.u_sb.flr(1);
      bsp_tb_top.u_sb.flr(2);
      bsp_tb_top.u_sb.flr(3);
      bsp_tb_top.u_sb.flr(4);
    join
    for (int f = 1; f < 5; f++) flr_check(f);

    // The VFs are scrubbed and their copies are no longer expected
    for (int f = 1; f < 5; f++) begin
      reg_expect(f, 0, int'(bsp_dpi_queue_reg(0, QCtrl)), 4, 64'h30, 64'hffff_ffff,
                 $sformatf("f%0d queue control after FLR", f));
      forget_function(f);
    end
    wait_records(100_000);
    reg_read(0, 0, int'(bsp_dpi_queue_reg(0, QStatus)), 4, data, status);
    if (bsp_dpi_queue_halted(32'(data)) != 0) tb_error("PF queue halted by VF FLRs");
    check_all();
    flr_final();
  endtask

  // Function invalidations held behind a dropped read fill the command queue
  task automatic test_inv_queue_overflow();
    longint unsigned data;
    int status;
    int written = 0;
    int refused = 0;
    addr_t iova;
    set_budget(100_000);
    init_dut();
    bring_up(1, 1, 0);
    iova = host_alloc(1, 512, 512);
    host_inject(host_pa(1, iova, 0), 512, HE_DROP);
    post_copy(1, 0, DIR_H2D, iova, dev_alloc(1, 512), 512, 1, int'(ST_TIMEOUT));
    ring_doorbell(1, 0);
    while (bsp_tb_top.u_host.dropped_reads == 0 && cycle < 20_000) wait_cycles(16);
    wait_cycles(100);

    // Check credits before each command, as software does, and write past them
    for (int i = 0; i < 12; i++) begin
      reg_read(0, 1, int'(bsp_dpi_mg_reg(5)), 4, data, status);
      if (data[3:0] == 0) refused++;
      reg_write(0, 1, int'(bsp_dpi_mg_reg(4)), longint'(bsp_dpi_inv_cmd(1, 1, 0)), 4);
      written++;
    end
    reg_read(0, 1, int'(bsp_dpi_mg_reg(5)), 4, data, status);
    tb_note($sformatf("invalidation status %h, %0d commands refused", data, refused));
    if (refused == 0) tb_error("the command queue never ran out of credits");
    if (data[16] != 1'b1) tb_error("OVERFLOW not set");

    // Let the dropped read time out so that every command completes
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 8, 4);
    wait_records(40_000);
    wait_cycles(5000);
    reg_read(0, 1, int'(bsp_dpi_mg_reg(5)), 4, data, status);
    tb_note($sformatf("invalidation status %h after the drain", data));
    if (data[3:0] != 4'd8) tb_error($sformatf("%0d credits after the drain", data[3:0]));
    if (int'(data[15:8]) != written - refused)
      tb_error($sformatf("DONE is %0d, expected %0d", data[15:8], written - refused));
    check_all();
  endtask

  // Both directions on every function, 4 KiB copies, rate against 512 bits per cycle
  task automatic test_throughput_both_directions();
    longint unsigned start;
    longint unsigned stop;
    int funcs = 64;
    // Fill each 16-entry ring, so the measurement window holds whole windows after settling
    int per_queue = 15;
    bit any_done = 0;
    set_budget(3_000_000);
    init_dut();
    model_off();
    for (int f = 0; f < funcs; f++) bring_up(f, 2, 1, 0, 4);

    // Warm every translation with one copy per queue
    for (int f = 0; f < funcs; f++) begin
      add_copy(f, 0, DIR_H2D, 4096, 4096, 4096, 0, 0, 0);
      add_copy(f, 1, DIR_D2H, 4096, 4096, 4096, 0, 0, 0);
      ring_doorbell(f, 0);
      ring_doorbell(f, 1);
    end
    wait_records(400_000);
    tb_note("translations warm");

    // Measure while every function still has work queued
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < per_queue; n++) begin
        add_copy(f, 0, DIR_H2D, 4096, 4096, 4096, 0, 0, 0);
        add_copy(f, 1, DIR_D2H, 4096, 4096, 4096, 0, 0, 0);
      end
    window_cycles = 4096;
    fork
      count_payload();
    join_none
    start = cycle;
    for (int f = 0; f < funcs; f++) begin
      ring_doorbell(f, 0);
      ring_doorbell(f, 1);
    end
    while (!any_done && cycle < start + 1_000_000) begin
      wait_cycles(64);
      foreach (copies[i])
        if (copies[i].recorded && int'(copies[i].cookie[15:0]) == per_queue) any_done = 1;
    end
    stop = cycle;
    tb_note($sformatf("first function done %0d cycles after the doorbells", stop - start));
    report_rate(start + 3000, stop);
    wait_records(1_000_000);
    check_all(0);
  endtask

  // Copy payload rate per direction over the steady part of a run, without fetches, table reads,
  // records and messages
  function automatic void report_rate(longint unsigned first, longint unsigned last);
    string names[2] = '{"h2d", "d2h"};
    for (int write = 0; write < 2; write++) begin
      real rate = payload_rate(write == 1, first, last);
      if (rate < 0.0) begin
        tb_error("run too short to measure a rate");
        return;
      end
      tb_note($sformatf("measure: throughput_%s_rate %0.1f%% (target >= 90%%)", names[write],
                        rate));
      if (rate < 90.0) tb_error($sformatf("%s rate %0.1f%% below 90%%", names[write], rate));
    end
  endfunction

  // Turn the model off for load that it need not predict
  function automatic void model_off();
`ifdef BSP_REF_MODEL
    ref_model = null;
`endif
  endfunction

  // Give every other function a long copy that is never checked
  function automatic void add_load(int func, dir_e dir, int unsigned length);
    post_copy(func, 0, dir, data_base(func), 0, length, 0);
    copies[copies.size() - 1].recorded = 1;
    copies[copies.size() - 1].status = 32'hfd;
    copies[copies.size() - 1].seen_status = 32'hfd;
  endfunction

  // A 256-byte copy on the last function, translations cached, timed from doorbell to record
  task automatic small_copy_latency(input bit drop_fetches, input bit fault_ring);
    int target = 63;
    int measured;
    longint unsigned start;
    longint unsigned latency;
    string detail;
    set_budget(600_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    for (int f = 0; f < 64; f++) bring_up(f, 1, 1, 0, 4);

    // Warm the translations of the measured function
    add_copy(target, 0, DIR_H2D, 256);
    ring_doorbell(target, 0);
    wait_records(20_000);

    // Load the other 63 functions, one of them with dropped fetches or an unmapped completion ring
    if (drop_fetches) host_inject(func_pa(1), 64'h2000, HE_DROP);
    if (fault_ring) unmap_leaf(2, queues[2 * 16].cpl_iova, 2);
    for (int f = 0; f < 63; f++) begin
      add_load(f, f % 2 == 0 ? DIR_H2D : DIR_D2H, 1 << 20);
      ring_doorbell(f, 0);
    end

    // Wait for the load to settle, with every table read of its first lookups done
    start = cycle;
    while (cycle < bsp_tb_top.u_host.walk_cycle + 3000 && cycle < start + 200_000) wait_cycles(500);
    tb_note($sformatf("load settled after %0d cycles", cycle - start));

    // Warm the translations again in case the load evicted them
    add_copy(target, 0, DIR_H2D, 256);
    ring_doorbell(target, 0);
    wait_records(20_000);

    // Measure
    add_copy(target, 0, DIR_H2D, 256);
    measured = copies.size() - 1;
    start = cycle;
    ring_doorbell(target, 0);
    while (!copies[measured].recorded && cycle < start + 20_000) wait_cycles(1);
    latency = cycle - start;
    tb_note($sformatf("256-byte copy on f%0d took %0d cycles from its doorbell to its record",
                      target, latency));
    tb_note($sformatf("measure: small_copy_latency_cycles %0d (target <= 3000)", latency));
    if (!copies[measured].recorded) tb_error("the 256-byte copy never completed");
    else if (latency > 3000) tb_error($sformatf("the 256-byte copy took %0d cycles, over 3000",
                                                latency));
    if (copies[measured].recorded && copy_mismatch(copies[measured], detail) != 0)
      tb_error($sformatf("the 256-byte copy differs: %s", detail));
  endtask

  task automatic test_small_copy_latency_fetch_drop();
    small_copy_latency(1, 0);
  endtask

  task automatic test_small_copy_latency_faulting_ring();
    small_copy_latency(0, 1);
  endtask

  // Every function backlogged with weights 1 to 8 and nonzero minimums
  task automatic test_fairness_weights_with_minimums();
    longint unsigned total[int];
    longint unsigned sum;
    real worst = 0.0;
    int weight_sum = 0;
    int funcs = 64;
    int first_window;
    int last_window;
    set_budget(1_200_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    window_cycles = 65536;
    for (int f = 0; f < funcs; f++) begin
      bring_up(f, 1, 1, 0, 4);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfWeightReg)), 1 + f % 8, 4);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfTagQuotaReg)), longint'(bsp_dpi_tag_quota(2, 216)), 4);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfLineQuotaReg)), longint'(bsp_dpi_line_quota(8, 1024)), 4);
      weight_sum += 1 + f % 8;
    end
    for (int f = 0; f < funcs; f++) begin
      for (int n = 0; n < 7; n++) add_load(f, DIR_H2D, 1 << 20);
      ring_doorbell(f, 0);
    end
    first_window = int'(cycle / 65536) + 1;
    last_window = first_window + 1;
    while (cycle < longint'(last_window + 1) * 65536) wait_cycles(256);

    // Compare each function's bytes with its weighted share, window by window
    for (int w = first_window; w <= last_window; w++) begin
      sum = 0;
      for (int f = 0; f < funcs; f++)
        sum += read_bytes.exists(w) && read_bytes[w].exists(f) ? read_bytes[w][f] : 0;
      tb_note($sformatf("window %0d: %0d bytes read, %0.1f%% of the link", w, sum,
                        100.0 * real'(sum) / real'(64 * 65536)));
      if (sum == 0) begin
        tb_error($sformatf("window %0d moved no bytes", w));
        worst = 100.0;
        continue;
      end
      for (int f = 0; f < funcs; f++) begin
        real share = real'(sum) * real'(1 + f % 8) / real'(weight_sum);
        real got = read_bytes.exists(w) && read_bytes[w].exists(f) ? real'(read_bytes[w][f]) : 0.0;
        real deviation = 100.0 * (got > share ? got - share : share - got) / share;
        if (deviation > worst) worst = deviation;
        if (got < 0.95 * share || got > 1.05 * share)
          tb_error($sformatf("window %0d f%0d weight %0d: %0.0f bytes, share %0.0f", w, f,
                             1 + f % 8, got, share));
      end
    end
    tb_note($sformatf("measure: aligned_read_share_worst_error %0.2f%% (target <= 5%%)", worst));
  endtask

  // FLR of one VF while another VF's invalidation waits on a dropped completion
  task automatic test_flr_during_stalled_invalidation();
    longint unsigned data;
    int status;
    longint unsigned request_at;
    addr_t iova;
    set_budget(150_000);
    init_dut();
    flr_watch_on();
    bring_up(1, 1, 0);
    bring_up(2, 1, 0);
    iova = host_alloc(1, 512, 512);
    host_inject(host_pa(1, iova, 0), 512, HE_DROP);
    post_copy(1, 0, DIR_H2D, iova, dev_alloc(1, 512), 512, 1, int'(ST_TIMEOUT));
    ring_doorbell(1, 0);
    add_copy(2, 0, DIR_H2D, 16384);
    ring_doorbell(2, 0);
    while (bsp_tb_top.u_host.dropped_reads == 0 && cycle < 20_000) wait_cycles(16);
    wait_cycles(100);

    // Invalidate f1, which now drains on its dropped read, then reset f2
    reg_write(0, 1, int'(bsp_dpi_mg_reg(4)), longint'(bsp_dpi_inv_cmd(1, 1, 0)), 4);
    wait_cycles(200);
    request_at = cycle;
    bsp_tb_top.u_sb.flr(2);
    flr_check(2, 20_000);
    if (bsp_tb_top.u_sb.flr_done_count(2) == 0)
      tb_error("f2 FLR done waited on the stalled invalidation of f1");
    else
      tb_note($sformatf("f2 FLR done %0d cycles after the request",
                        bsp_tb_top.u_sb.flr_done_log[2][0] - request_at));
    reg_read(0, 1, int'(bsp_dpi_mg_reg(5)), 4, data, status);
    tb_note($sformatf("invalidation status %h while f1 drains", data));
    if (data[15:8] != 0)
      tb_error("the invalidation of f1 completed with its dropped read still in flight");

    // Forget f2's copy, then let f1's read time out
    foreach (copies[i])
      if (copies[i].func == 2) begin
        copies[i].recorded = 1;
        copies[i].status = 32'hfd;
        copies[i].seen_status = 32'hfd;
      end
    foreach (irq_owed[key]) if (key / 16 == 2) irq_owed[key] = 0;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 8, 4);
    wait_records(40_000);
    wait_cycles(3000);
    reg_read(0, 1, int'(bsp_dpi_mg_reg(5)), 4, data, status);
    tb_note($sformatf("invalidation status %h after the timeout", data));
    if (data[15:8] == 0) tb_error("the invalidation of f1 never completed");
    check_all();
    flr_final();
  endtask

  // Raise one function's minimums while the buffer is full
  task automatic test_quota_raise_minimum_full_buffer();
    longint unsigned data;
    int status;
    set_budget(400_000);
    init_dut();
    bsp_tb_top.u_axi.w_stall_pct = 60;
    for (int f = 0; f < 6; f++) bring_up(f, 1, 0);
    for (int f = 0; f < 6; f++) begin
      for (int n = 0; n < 3; n++) add_copy(f, 0, DIR_H2D, 12288, 64, 64, 0, 0, n == 2);
      ring_doorbell(f, 0);
    end
    wait_cycles(4000);
    reg_write(0, 1, int'(bsp_dpi_mg_func(3, MfTagQuotaReg)), longint'(bsp_dpi_tag_quota(200, 216)), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_func(3, MfLineQuotaReg)),
              longint'(bsp_dpi_line_quota(1000, 1024)), 4);
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgStatusReg)), 4, data, status);
    tb_note($sformatf("global status %h after raising the minimums of f3", data));
    if (data[0] != 1'b1) tb_error("QUOTA_OVERCOMMIT not set with minimums past the totals");
    wait_records(350_000);
    check_all();
  endtask

  // Each test runs from its own process, which keeps the generated code of one test apart
  string selected;
  bit go;
  bit started;
  bit done;

`define BSP_TEST(name, body) \
  initial begin \
    wait (go); \
    if (selected == name) begin \
      started = 1; \
      rng = new(seed); \
      body(); \
      done = 1; \
    end \
  end

  `BSP_TEST("test_smoke_mmio", test_smoke_mmio)
  `BSP_TEST("test_h2d_one", test_h2d_one)
  `BSP_TEST("test_d2h_one", test_d2h_one)
  `BSP_TEST("test_h2d_multi", test_h2d_multi)
  `BSP_TEST("test_d2h_multi", test_d2h_multi)
  `BSP_TEST("test_bypass", test_bypass)
  `BSP_TEST("test_cpl_errors", test_cpl_errors)
  `BSP_TEST("test_xlat_fault", test_xlat_fault)
  `BSP_TEST("test_aperture_fault", test_aperture_fault)
  `BSP_TEST("test_axi_error", test_axi_error)
  `BSP_TEST("test_reset_mid_traffic", test_reset_mid_traffic)
  `BSP_TEST("test_reset_in_traffic", test_reset_mid_traffic)
  `BSP_TEST("test_backpressure_random", test_backpressure_random)
  `BSP_TEST("test_restart_then_doorbell", test_restart_then_doorbell)
  `BSP_TEST("test_halt_restart_reads_in_flight", test_halt_restart_reads_in_flight)
  `BSP_TEST("test_h2d_tag_held_through_drain", test_h2d_tag_held_through_drain)
  `BSP_TEST("test_msix_address_translated", test_msix_address_translated)
  `BSP_TEST("test_cpl_poison_split_read", test_cpl_poison_split_read)
  `BSP_TEST("test_mmio_np_credits_cc_stall", test_mmio_np_credits_cc_stall)
  `BSP_TEST("test_doorbell_storm", test_doorbell_storm)
  `BSP_TEST("test_flr_several_vfs", test_flr_several_vfs)
  `BSP_TEST("test_inv_queue_overflow", test_inv_queue_overflow)
  `BSP_TEST("test_throughput_both_directions", test_throughput_both_directions)
  `BSP_TEST("test_small_copy_latency_fetch_drop", test_small_copy_latency_fetch_drop)
  `BSP_TEST("test_small_copy_latency_faulting_ring", test_small_copy_latency_faulting_ring)
  `BSP_TEST("test_fairness_weights_with_minimums", test_fairness_weights_with_minimums)
  `BSP_TEST("test_throughput_weight_one", test_throughput_weight_one)
  `BSP_TEST("test_flr_during_stalled_invalidation", test_flr_during_stalled_invalidation)
  `BSP_TEST("test_quota_raise_minimum_full_buffer", test_quota_raise_minimum_full_buffer)

`include "dv/tests/bsp_tests_more.sv"
`include "dv/tests/bsp_tests_flr.sv"
`include "dv/tests/bsp_tests_faults.sv"
`include "dv/tests/bsp_tests_perf.sv"
`include "dv/tests/bsp_tests_order.sv"
`include "dv/tests/bsp_tests_random.sv"
`include "dv/tests/bsp_tests_cover.sv"
`include "dv/tests/bsp_tests_mut.sv"
`include "dv/tests/bsp_tests_limits.sv"
`include "dv/tests/bsp_tests_teardown.sv"
`include "dv/tests/bsp_tests_xlat.sv"
`include "dv/tests/bsp_tests_holds.sv"
`include "dv/tests/bsp_tests_isolation.sv"
`include "dv/tests/bsp_tests_fetch.sv"
`include "dv/tests/bsp_tests_tenants.sv"
`include "dv/tests/bsp_tests_invev.sv"
`include "dv/tests/bsp_tests_vfrm.sv"
`include "dv/tests/bsp_tests_mapped.sv"
`include "dv/tests/bsp_tests_msixstale.sv"
`include "dv/tests/bsp_tests_poolwait.sv"
`include "dv/tests/bsp_tests_tdrace.sv"
`include "dv/tests/bsp_tests_missrate.sv"

endmodule
