// Quota, aperture and halt limit tests

  // Data reads in flight per function, counted from header acceptance to the first completion
  // that ends the read, so the counts never exceed what the block holds. The peaks are taken as
  // each read is admitted and include every read still open
  typedef struct {
    int func;
    int lines;
  } open_read_t;

  open_read_t open_data_reads[int];
  int reads_now[int];
  int lines_now[int];
  int read_peak[int];
  int line_peak[int];
  longint unsigned last_data_read;
  longint unsigned last_ur_taken;
  bit read_watch_on;

  function automatic int lines_touched(addr_t start, int bytes);
    return int'(((start + addr_t'(bytes) - 1) >> 6) - (start >> 6)) + 1;
  endfunction

  function automatic void reset_peaks(int func);
    read_peak[func] = 0;
    line_peak[func] = 0;
  endfunction

  function automatic int peak_of(int peaks[int], int func);
    return peaks.exists(func) ? peaks[func] : 0;
  endfunction

  task automatic watch_data_reads();
    if (read_watch_on) return;
    read_watch_on = 1;
    forever begin
      @(posedge bsp_tb_top.clk);
      if (!bsp_tb_top.rst_n) begin
        open_data_reads.delete();
        reads_now.delete();
        lines_now.delete();
        continue;
      end

      // Close reads first, so that a tag reused in the same cycle counts once
      if (bsp_tb_top.rc_valid && bsp_tb_top.rc_ready && bsp_tb_top.rc_sop) begin
        cpl_hdr_t header = cpl_hdr_t'(bsp_tb_top.rc_hdr);
        int tag = int'(header.tag);
        int carried = 4 * int'(header.dw0.length) - int'(header.lower_addr[1:0]);
        if (header.status != CPL_SC && int'(bsp_tb_top.rc_func) == 0) last_ur_taken = cycle;
        if (open_data_reads.exists(tag) && open_data_reads[tag].func == int'(bsp_tb_top.rc_func) &&
            (header.status != CPL_SC || int'(header.byte_count) <= carried)) begin
          reads_now[open_data_reads[tag].func]--;
          lines_now[open_data_reads[tag].func] -= open_data_reads[tag].lines;
          open_data_reads.delete(tag);
        end
      end

      // Open data reads as their headers are accepted
      if (bsp_tb_top.rq_hdr_valid && bsp_tb_top.rq_hdr_ready) begin
        mem_hdr_t header = mem_hdr_t'(bsp_tb_top.rq_hdr);
        addr_t start;
        int bytes;
        string why;
        if (!header.dw0.fmt[1] && int'(header.tag) >= int'(FirstDataTag) &&
            bsp_tb_top.u_host.request_range(header, start, bytes, why)) begin
          int func = int'(bsp_tb_top.rq_hdr_func);
          open_read_t entry = '{func, lines_touched(start, bytes)};
          open_data_reads[int'(header.tag)] = entry;
          if (!reads_now.exists(func)) begin
            reads_now[func] = 0;
            lines_now[func] = 0;
          end
          reads_now[func]++;
          lines_now[func] += entry.lines;
          if (reads_now[func] > peak_of(read_peak, func)) read_peak[func] = reads_now[func];
          if (lines_now[func] > peak_of(line_peak, func)) line_peak[func] = lines_now[func];
          last_data_read = cycle;
        end
      end
    end
  endtask

  function automatic int reads_open_total();
    int total = 0;
    foreach (reads_now[f]) total += reads_now[f];
    return total;
  endfunction

  function automatic int missing_of(int func);
    int missing = 0;
    foreach (copies[i]) if (copies[i].func == func && !copies[i].recorded) missing++;
    return missing;
  endfunction

  // Wait for the records of some functions, and stop early once data reads have died out
  task automatic wait_functions(input int funcs[$], input longint unsigned limit,
                                input longint unsigned idle_limit = 5000);
    longint unsigned stop = cycle + limit;
    int missing;
    do begin
      wait_cycles(64);
      missing = 0;
      foreach (funcs[i]) missing += missing_of(funcs[i]);
    end while (missing > 0 && cycle < stop &&
               !(reads_open_total() == 0 && cycle > last_data_read + idle_limit));
    if (missing == 0) begin
      tb_note($sformatf("records of %0d functions in", funcs.size()));
      return;
    end
    tb_error($sformatf("%0d records missing, last data read at cycle %0d, %0d reads open",
                       missing, last_data_read, reads_open_total()));
    foreach (funcs[i])
      tb_note($sformatf("f%0d: %0d records missing, %0d reads and %0d lines open", funcs[i],
                        missing_of(funcs[i]), reads_now.exists(funcs[i]) ? reads_now[funcs[i]] : 0,
                        lines_now.exists(funcs[i]) ? lines_now[funcs[i]] : 0));
  endtask

  task automatic set_quotas(input int func, input int tag_min, input int tag_max,
                            input int line_min, input int line_max);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfTagQuotaReg)),
              longint'(bsp_dpi_tag_quota(tag_min, tag_max)), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfLineQuotaReg)),
              longint'(bsp_dpi_line_quota(line_min, line_max)), 4);
  endtask

  task automatic expect_overcommit(input bit expected);
    longint unsigned data;
    int status;
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgStatusReg)), 4, data, status);
    tb_note($sformatf("global status %h", data));
    if (data[0] != expected)
      tb_error($sformatf("QUOTA_OVERCOMMIT reads %0b, expected %0b", data[0], expected));
  endtask

  // H2D copies of 512 to 4,512 bytes at unaligned host addresses
  function automatic void add_unaligned_copies(int func, int count);
    for (int n = 0; n < count; n++)
      add_copy(func, 0, DIR_H2D, 512 + rng.below(4001), 1, 64, 1 + rng.below(511), 0,
               n == count - 1);
  endfunction

  // Six functions in bypass with slow reads, each with its own minimums and the largest maximums
  task automatic quota_start(input int tag_min, input int line_min[6]);
    set_budget(120_000);
    init_dut();
    fork
      watch_data_reads();
    join_none
    bsp_tb_top.u_host.latency = 400;
    bsp_tb_top.u_host.latency_jitter = 500;
    for (int f = 0; f < 6; f++) begin
      bring_up(f, 1, 0, 1, 6);
      set_quotas(f, tag_min, 216, line_min[f], 1024);
    end
  endtask

  // Function 0 gets MIN 4 lines from an empty pool while five others copy
  task automatic test_quota_unreachable_read();
    int others[$] = '{1, 2, 3, 4, 5};
    int everyone[$] = '{0, 1, 2, 3, 4, 5};
    quota_start(2, '{4, 112, 111, 111, 111, 111});
    expect_overcommit(0);

    // Give f0 two copies of 4 lines, then copies whose reads need up to 9
    add_copy(0, 0, DIR_H2D, 256, 256, 64, 0, 0, 0);
    add_copy(0, 0, DIR_H2D, 256, 256, 64, 0, 0, 0);
    add_unaligned_copies(0, 18);
    for (int f = 1; f < 6; f++) add_unaligned_copies(f, 20);
    for (int f = 0; f < 6; f++) ring_doorbell(f, 0);

    // Check that the other functions finish and f0 stays within its minimum
    wait_functions(others, 60_000);
    tb_note($sformatf("f0 held at most %0d lines, %0d of its records in",
                      peak_of(line_peak, 0), 20 - missing_of(0)));
    if (peak_of(line_peak, 0) > 4)
      tb_error($sformatf("f0 held %0d lines with MIN 4 and an empty pool", peak_of(line_peak, 0)));
    if (copies[0].recorded + copies[1].recorded != 2)
      tb_error("the 4-line copies of f0 did not complete");

    // Open the pool by 72 lines so that f0 can finish
    set_quotas(1, 2, 216, 40, 1024);
    wait_functions(everyone, 40_000);
    check_all();
  endtask

  // Overcommitted minimums, then one function's quotas lowered under load
  task automatic test_quota_min_lowered_overcommit();
    int others[$] = '{1, 2, 3, 4, 5};
    int everyone[$] = '{0, 1, 2, 3, 4, 5};
    longint unsigned start;
    quota_start(108, '{512, 512, 512, 512, 512, 512});
    expect_overcommit(1);
    for (int f = 0; f < 6; f++) add_unaligned_copies(f, 20);
    for (int f = 0; f < 6; f++) ring_doorbell(f, 0);
    start = cycle;
    wait_cycles(2000);

    // Lower f0 and count its reads from here on, old ones included
    set_quotas(0, 1, 2, 4, 16);
    tb_note($sformatf("f0 lowered %0d cycles after the doorbells, %0d reads open",
                      cycle - start, reads_now.exists(0) ? reads_now[0] : 0));
    wait_cycles(16);
    reset_peaks(0);
    wait_functions(others, 60_000);

    // Drop the other minimums so that the pool is no longer overcommitted
    for (int f = 1; f < 6; f++) set_quotas(f, 2, 216, 8, 1024);
    expect_overcommit(0);
    wait_functions(everyone, 40_000);
    tb_note($sformatf("f0 after lowering: at most %0d reads and %0d lines as reads were admitted",
                      peak_of(read_peak, 0), peak_of(line_peak, 0)));
    if (peak_of(read_peak, 0) > 2 || peak_of(line_peak, 0) > 16)
      tb_error($sformatf("f0 admitted a read with %0d reads and %0d lines open, MAX 2 and 16",
                         peak_of(read_peak, 0), peak_of(line_peak, 0)));
    check_all();
  endtask

  // Device offsets at and above 2^48, each copy on its own queue
  task automatic test_aperture_high_offset();
    addr_t offsets[5] = '{64'hffff_ffff_ffff_ff00, 64'h0001_0000_0000_0000,
                          64'h0100_0000_0000_0064, 64'h8000_0000_0000_0000,
                          64'h0000_ffff_ffff_ff80};
    int queue_count = 9;
    addr_t data_low;
    int data_writes = 0;
    set_budget(60_000);
    init_dut();
    bring_up(0, queue_count, 0, 1);
    data_low = data_base(0);

    // H2D reads split 207 and 49 bytes, D2H writes 86 and 170
    for (int q = 0; q < queue_count; q++) begin
      bit d2h = q >= 5;
      addr_t dev_off = offsets[d2h ? q - 5 : q];
      addr_t iova = d2h ? host_alloc(0, 512, 256) + 64'haa : host_alloc(0, 512, 512) + 64'h131;
      if (!d2h) fill_source(0, DIR_H2D, iova, 0, 256);
      post_copy(0, q, d2h ? DIR_D2H : DIR_H2D, iova, dev_off, 256, 1, int'(ST_APERTURE));
      tb_note($sformatf("q%0d %s dev_off %h host %h", q, d2h ? "D2H" : "H2D", dev_off, iova));
      ring_doorbell(0, q);
    end
    wait_records(40_000);
    wait_cycles(500);

    // Check that nothing reached the device or the host data
    if (bsp_tb_top.u_axi.write_bursts != 0 || bsp_tb_top.u_axi.read_bursts != 0)
      tb_error($sformatf("%0d AXI write and %0d read bursts issued", bsp_tb_top.u_axi.write_bursts,
                         bsp_tb_top.u_axi.read_bursts));
    foreach (bsp_tb_top.u_host.write_log[i])
      if (bsp_tb_top.u_host.write_log[i].start >= data_low &&
          bsp_tb_top.u_host.write_log[i].start < data_low + DataSpan)
        data_writes++;
    if (data_writes != 0) tb_error($sformatf("%0d D2H write TLPs issued", data_writes));
    for (int q = 0; q < queue_count; q++) expect_halt(0, q, ST_APERTURE);
    check_all();

    // Every FK_APERTURE carries bits [47:0] of one request's true offset
    for (int q = 0; q < queue_count; q++) begin
      bit d2h = q >= 5;
      addr_t dev_off = offsets[d2h ? q - 5 : q];
      addr_t second = dev_off + addr_t'(d2h ? 86 : 207);
      int found = 0;
      foreach (faults_seen[i]) begin
        if (faults_seen[i].queue != q || faults_seen[i].kind != int'(FK_APERTURE)) continue;
        if (faults_seen[i].addr == (dev_off & 64'h0000_ffff_ffff_ffff) ||
            faults_seen[i].addr == (second & 64'h0000_ffff_ffff_ffff))
          found++;
        else
          tb_error($sformatf("q%0d FK_APERTURE address %h, dev_off %h", q, faults_seen[i].addr,
                             dev_off));
      end
      if (found == 0) tb_error($sformatf("q%0d has no FK_APERTURE at its offset", q));
    end
  endtask

  // Data reads of a function in a host range accepted after a cycle
  function automatic int reads_after(int func, longint unsigned from, addr_t low, addr_t high,
                                     bit report = 0);
    int count = 0;
    foreach (bsp_tb_top.u_host.read_log[i]) begin
      if (bsp_tb_top.u_host.read_log[i].func != func ||
          bsp_tb_top.u_host.read_log[i].tag < int'(FirstDataTag) ||
          bsp_tb_top.u_host.read_log[i].cycle <= from ||
          bsp_tb_top.u_host.read_log[i].start < low || bsp_tb_top.u_host.read_log[i].start >= high)
        continue;
      if (count == 0 && report)
        tb_note($sformatf("read of %h issued %0d cycles after the UR",
                          bsp_tb_top.u_host.read_log[i].start,
                          bsp_tb_top.u_host.read_log[i].cycle - last_ur_taken));
      count++;
    end
    return count;
  endfunction

  // Cycles allowed between a UR completion and the last request it can no longer stop
  localparam longint unsigned HaltPipeline = 16;

  // A UR on the first data read while later pages of the descriptor still walk
  task automatic test_failed_descriptor_stops();
    addr_t iova;
    addr_t first_pa;
    int late;
    set_budget(60_000);
    init_dut();
    fork
      watch_data_reads();
    join_none
    bsp_tb_top.u_host.latency = 30;
    bsp_tb_top.u_host.range_latency(64'h0010_0000, table_end - 64'h0010_0000, 1500);
    bring_up(0, 1, 0);
    iova = host_alloc(0, 32768, 4096);
    fill_source(0, DIR_H2D, iova, 0, 32768);
    first_pa = host_pa(0, iova, 0);
    host_inject(first_pa, 64, HE_UR);
    post_copy(0, 0, DIR_H2D, iova, dev_alloc(0, 32768), 32768, 1, int'(ST_CPL_UR));
    ring_doorbell(0, 0);
    wait_records(40_000);
    tb_note($sformatf("UR taken at cycle %0d, record at cycle %0d", last_ur_taken,
                      record_log.size() > 0 ? record_log[0].cycle : 0));
    late = reads_after(0, last_ur_taken + HaltPipeline, 0, '1, 1);
    if (last_ur_taken == 0) tb_error("no UR completion was taken");
    else if (late > 0)
      tb_error($sformatf("%0d data reads issued more than %0d cycles after the UR", late,
                         HaltPipeline));
    expect_halt(0, 0, ST_CPL_UR);

    // Allow for the walk of the message address at the slow table latency
    wait_messages(10_000);
    check_all();
  endtask

  // A UR on one descriptor while the next one of the queue is issuing
  task automatic test_failed_descriptor_stops_discarded();
    addr_t failing;
    addr_t next;
    int late;
    set_budget(40_000);
    init_dut();
    fork
      watch_data_reads();
    join_none
    bring_up(0, 1, 0, 1);
    set_quotas(0, 1, 2, 8, 1024);

    // Answer the failing read after 200 cycles and the next descriptor's reads after 600
    failing = host_alloc(0, 512, 512);
    next = host_alloc(0, 16384, 4096);
    bsp_tb_top.u_host.latency = 200;
    bsp_tb_top.u_host.range_latency(next, 16384, 600);
    fill_source(0, DIR_H2D, failing, 0, 512);
    host_inject(failing, 64, HE_UR);
    post_copy(0, 0, DIR_H2D, failing, dev_alloc(0, 512), 512, 1, int'(ST_CPL_UR));
    fill_source(0, DIR_H2D, next, 0, 16384);
    post_copy(0, 0, DIR_H2D, next, dev_alloc(0, 16384), 16384, 1, 32'hff);
    ring_doorbell(0, 0);
    while (last_ur_taken == 0 && cycle < 20_000) wait_cycles(4);
    wait_cycles(3000);
    tb_note($sformatf("UR taken at cycle %0d, %0d reads of the next descriptor before it",
                      last_ur_taken, reads_after(0, 0, next, next + 16384) -
                      reads_after(0, last_ur_taken, next, next + 16384)));
    late = reads_after(0, last_ur_taken + HaltPipeline, next, next + 16384, 1);
    if (last_ur_taken == 0) tb_error("no UR completion was taken");
    else if (late > 0)
      tb_error($sformatf("the discarded descriptor issued %0d data reads more than %0d cycles after the UR",
                         late, HaltPipeline));
    expect_halt(0, 0, ST_CPL_UR);

    // The discarded descriptor gets no record
    if (copies[1].recorded) tb_error("the descriptor after the failing one got a record");
    copies[1].recorded = 1;
    copies[1].seen_status = 32'hff;
    foreach (irq_owed[key]) irq_owed[key] = 0;
    wait_records(1000);
    check_all(0);
  endtask

  // m_axi_rready_o while RQ takes no headers or no data
  int rready_wait_worst;
  localparam int RreadyBound = 8;

  task automatic watch_rready();
    int waiting = 0;
    forever begin
      @(posedge bsp_tb_top.clk);
      if (bsp_tb_top.rst_n && bsp_tb_top.rvalid && !bsp_tb_top.rready) waiting++;
      else waiting = 0;
      if (waiting > rready_wait_worst) begin
        rready_wait_worst = waiting;
        if (waiting == RreadyBound + 1)
          tb_error($sformatf("m_axi_rready_o low for more than %0d cycles with read data waiting",
                             RreadyBound));
      end
    end
  endtask

  task automatic stall_rq(input bit header, input int cycles);
    int unsigned writes = bsp_tb_top.u_host.writes_seen;
    while (bsp_tb_top.u_host.writes_seen < writes + 8) wait_cycles(1);
    if (header) begin
      tb_note("holding RQ header ready low");
      bsp_tb_top.u_host.hdr_stall_pct = 100;
    end else begin
      tb_note("holding RQ data ready low");
      bsp_tb_top.u_host.data_stall_pct = 100;
    end
    wait_cycles(cycles);
    bsp_tb_top.u_host.hdr_stall_pct = 0;
    bsp_tb_top.u_host.data_stall_pct = 0;
    tb_note($sformatf("RQ released, m_axi_rready_o waited at most %0d cycles so far",
                      rready_wait_worst));
  endtask

  task automatic test_axi_rready_rq_stall();
    set_budget(80_000);
    init_dut();
    fork
      watch_rready();
    join_none
    bring_up(0, 1, 0, 1, 6);
    for (int phase = 0; phase < 2; phase++) begin
      for (int n = 0; n < 30; n++) add_copy(0, 0, DIR_D2H, 2048 + rng.below(3073), 1, 64,
                                              rng.below(64), 0, n == 29);
      ring_doorbell(0, 0);
      stall_rq(phase == 1, 4000);
      wait_records(20_000);
    end
    tb_note($sformatf("m_axi_rready_o waited at most %0d cycles with read data valid",
                      rready_wait_worst));
    check_all();
  endtask

  // A CRS completion on the first data read
  task automatic test_cpl_crs_status();
    addr_t iova;
    addr_t failing;
    bit found = 0;
    set_budget(40_000);
    init_dut();
    bring_up(0, 1, 0);
    iova = host_alloc(0, 2048, 4096);
    fill_source(0, DIR_H2D, iova, 0, 2048);
    failing = host_pa(0, iova, 0);
    host_inject(failing, 64, HE_CRS);
    post_copy(0, 0, DIR_H2D, iova, dev_alloc(0, 2048), 2048, 1, int'(ST_CPL_UR));
    ring_doorbell(0, 0);
    wait_records(30_000);
    expect_halt(0, 0, ST_CPL_UR);
    check_all();
    foreach (faults_seen[i])
      if (faults_seen[i].kind == int'(FK_CPL_UR) && faults_seen[i].addr == failing) found = 1;
    if (!found) tb_error($sformatf("no FK_CPL_UR at the read address %h", failing));
  endtask

  // Quotas with MIN above MAX
  task automatic quota_phase(input int tag_min, input int tag_max, input int line_min,
                             input int line_max, input int count, input bit aligned);
    int only[$] = '{0};
    set_quotas(0, tag_min, tag_max, line_min, line_max);
    reset_peaks(0);
    for (int n = 0; n < count; n++) begin
      if (aligned) add_copy(0, n % 2, DIR_H2D, 1024, 512, 64, 0, 0, 0);
      else add_copy(0, n % 2, DIR_H2D, 64 + rng.below(961), 1, 64, rng.below(512), 0, 0);
    end
    ring_doorbell(0, 0);
    ring_doorbell(0, 1);
    wait_functions(only, 80_000);
    tb_note($sformatf("tags MIN %0d MAX %0d, lines MIN %0d MAX %0d: at most %0d reads and %0d lines",
                      tag_min, tag_max, line_min, line_max, peak_of(read_peak, 0),
                      peak_of(line_peak, 0)));
    if (peak_of(read_peak, 0) > tag_max)
      tb_error($sformatf("%0d data reads in flight with tag MAX %0d", peak_of(read_peak, 0),
                         tag_max));
    if (peak_of(line_peak, 0) > line_max)
      tb_error($sformatf("%0d lines held with line MAX %0d", peak_of(line_peak, 0), line_max));
  endtask

  task automatic test_quota_min_above_max();
    set_budget(150_000);
    init_dut();
    fork
      watch_data_reads();
    join_none
    bsp_tb_top.u_host.latency = 800;
    bsp_tb_top.u_host.latency_jitter = 700;
    bring_up(0, 2, 0, 1, 6);
    quota_phase(5, 2, 25, 20, 40, 0);

    // Let the line limit bind before the tag limit, with reads of 8 lines
    quota_phase(5, 4, 25, 20, 12, 1);
    check_all();
  endtask

  `BSP_TEST("test_quota_unreachable_read", test_quota_unreachable_read)
  `BSP_TEST("test_quota_min_lowered_overcommit", test_quota_min_lowered_overcommit)
  `BSP_TEST("test_aperture_high_offset", test_aperture_high_offset)
  `BSP_TEST("test_failed_descriptor_stops", test_failed_descriptor_stops)
  `BSP_TEST("test_failed_descriptor_stops_discarded", test_failed_descriptor_stops_discarded)
  `BSP_TEST("test_axi_rready_rq_stall", test_axi_rready_rq_stall)
  `BSP_TEST("test_cpl_crs_status", test_cpl_crs_status)
  `BSP_TEST("test_quota_min_above_max", test_quota_min_above_max)
