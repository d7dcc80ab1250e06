// Performance tests

  localparam int PerfBin = 1024;
  localparam int PerfWindow = 65536;
  localparam int PerfWindowBins = PerfWindow / PerfBin;
  localparam real PerfRateTarget = 90.0;
  localparam real PerfShareTolerance = 5.0;

  // Settling time after the last doorbell
  localparam int FairWarmup = 8192;
  localparam int FairSpanBins = 2 * PerfWindowBins;
  localparam int unsigned FairCopyBytes = 16384;

  // Copy payload per bin and function
  longint unsigned h2d_payload[int][int];
  longint unsigned d2h_payload[int][int];

  typedef struct {
    int func;
    bit data;
  } rq_write_t;

  function automatic bit control_write(int func, addr_t addr);
    foreach (rings[i])
      if (rings[i].func == func && addr >= rings[i].base &&
          addr < rings[i].base + addr_t'(16 * rings[i].entries))
        return 1;
    foreach (irq_addrs[i]) if (irq_addrs[i].addr == addr) return 1;
    return 0;
  endfunction

  // Count copy data on RC and RQ, leaving out fetches, table reads and records
  task automatic count_payload();
    rq_write_t pending[$];
    int tag = 0;
    int func = 0;
    forever begin
      @(posedge bsp_tb_top.clk);
      if (bsp_tb_top.rc_valid && bsp_tb_top.rc_ready) begin
        int bin = int'(cycle / PerfBin);
        if (bsp_tb_top.rc_sop) begin
          cpl_hdr_t header = cpl_hdr_t'(bsp_tb_top.rc_hdr);
          tag = int'(header.tag);
          func = int'(bsp_tb_top.rc_func);
        end
        if (tag >= int'(FirstDataTag))
          h2d_payload[bin][func] += 4 * longint'($countones(bsp_tb_top.rc_dw_en));
      end
      if (bsp_tb_top.rq_hdr_valid && bsp_tb_top.rq_hdr_ready) begin
        mem_hdr_t header = mem_hdr_t'(bsp_tb_top.rq_hdr);
        int requester = int'(bsp_tb_top.rq_hdr_func);
        if (header.dw0.fmt[1])
          pending.push_back('{requester,
                              !control_write(requester, mem_hdr_addr(bsp_tb_top.rq_hdr))});
      end
      if (bsp_tb_top.rq_data_valid && bsp_tb_top.rq_data_ready && pending.size() > 0) begin
        int bin = int'(cycle / PerfBin);
        if (pending[0].data)
          d2h_payload[bin][pending[0].func] += 4 * longint'($countones(bsp_tb_top.rq_data_dw_en));
        if (bsp_tb_top.rq_data_last) void'(pending.pop_front());
      end
    end
  endtask

  function automatic longint unsigned payload_in(bit write, int first_bin, int bin_count,
                                                 int func = -1);
    longint unsigned sum = 0;
    for (int b = first_bin; b < first_bin + bin_count; b++) begin
      if (write && d2h_payload.exists(b)) begin
        foreach (d2h_payload[b][f]) if (func < 0 || f == func) sum += d2h_payload[b][f];
      end else if (!write && h2d_payload.exists(b)) begin
        foreach (h2d_payload[b][f]) if (func < 0 || f == func) sum += h2d_payload[b][f];
      end
    end
    return sum;
  endfunction

  // Post an unchecked copy
  function automatic void post_load(int func, int queue, dir_e dir, addr_t iova, addr_t dev_off,
                                    int unsigned length);
    post_copy(func, queue, dir, iova, dev_off, length, 0);
    copies[copies.size() - 1].recorded = 1;
    copies[copies.size() - 1].status = 32'hfd;
    copies[copies.size() - 1].seen_status = 32'hfd;
  endfunction

  function automatic int queue_records(int func, int queue);
    int count = 0;
    foreach (record_log[i])
      if (record_log[i].func == func && record_log[i].queue == queue) count++;
    return count;
  endfunction

  // Wait for a record on every queue
  task automatic wait_first_records(input int funcs, input int queue_count,
                                    input int first_position, input longint unsigned limit);
    longint unsigned stop = cycle + limit;
    int missing;
    do begin
      bit seen[int];
      wait_cycles(256);
      foreach (record_log[i])
        if (int'(record_log[i].index) >= first_position)
          seen[record_log[i].func * 16 + record_log[i].queue] = 1;
      missing = funcs * queue_count - seen.num();
      if (missing > 0 && cycle >= stop) begin
        string names = "";
        for (int f = 0; f < funcs; f++)
          for (int q = 0; q < queue_count; q++)
            if (!seen.exists(f * 16 + q)) names = {names, $sformatf(" f%0d q%0d", f, q)};
        tb_error($sformatf("%0d queues without a record after %0d cycles:%s", missing, limit,
                           names));
      end
    end while (missing > 0 && cycle < stop);
  endtask

  // Check that no queue ran dry
  task automatic expect_backlog(input int funcs, input int queue_count, input int posted);
    int dry = 0;
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < queue_count; q++)
        if (queue_records(f, q) > posted - 2) begin
          if (dry < 4)
            tb_error($sformatf("f%0d q%0d ran out of work during the measurement", f, q));
          dry++;
        end
    if (dry == 0) tb_note("every queue still had work queued at the end of the measurement");
  endtask

  // Check records and the fault log
  task automatic expect_clean_run();
    int bad = 0;
    foreach (record_log[i])
      if (record_log[i].status != int'(ST_OK)) begin
        if (bad < 4)
          tb_error($sformatf("record f%0d q%0d entry %0d status %0d", record_log[i].func,
                             record_log[i].queue, record_log[i].entry, record_log[i].status));
        bad++;
      end
    check_faults();
    if (faults_seen.size() > 0) tb_error($sformatf("%0d faults logged", faults_seen.size()));
    tb_note($sformatf("%0d records, %0d with an error status", record_log.size(), bad));
  endtask

  // Rate per direction over one window, with held naming the directions that must reach the
  // target (bit 0 H2D, bit 1 D2H)
  task automatic measure_rates(input longint unsigned from, input string label,
                               output int first_bin, input bit [1:0] held = 2'b11);
    longint unsigned capacity = longint'(DataBytes) * PerfWindow;
    string names[2] = '{"h2d", "d2h"};
    first_bin = int'((from + PerfBin - 1) / PerfBin);
    while (cycle < longint'(first_bin + PerfWindowBins + 1) * PerfBin) wait_cycles(256);
    for (int write = 0; write < 2; write++) begin
      real rate = 100.0 * real'(payload_in(write == 1, first_bin, PerfWindowBins)) /
                  real'(capacity);
      tb_note($sformatf("measure: %s_%s_rate %0.1f%% (target >= %0.0f%%)", label, names[write],
                        rate, PerfRateTarget));
      if (held[write] && rate < PerfRateTarget)
        tb_error($sformatf("%s rate %0.1f%% below %0.0f%% over cycles %0d to %0d", names[write],
                           rate, PerfRateTarget, first_bin * PerfBin,
                           (first_bin + PerfWindowBins) * PerfBin));
    end
  endtask

  // Per-function spread, for the log
  function automatic void note_spread(int first_bin, int funcs, string label);
    for (int write = 0; write < 2; write++) begin
      longint unsigned low = '1;
      longint unsigned high = 0;
      for (int f = 0; f < funcs; f++) begin
        longint unsigned bytes = payload_in(write == 1, first_bin, PerfWindowBins, f);
        if (bytes < low) low = bytes;
        if (bytes > high) high = bytes;
      end
      tb_note($sformatf("%s %s bytes per function in the window: %0d to %0d", label,
                        write == 1 ? "D2H" : "H2D", low, high));
    end
  endfunction

  // Bring up every function at weight 1 or 1 + f % 8, then warm the 2 MiB data leaves and the
  // ring pages with one 4 KiB copy per queue. Minimums set 2 tags and 8 lines for each function
  task automatic warm_up(input int funcs, input bit reads, input bit writes, input int log2,
                         input bit weighted, input bit minimums = 0);
    int queue_count = int'(reads) + int'(writes);
    int last = funcs - 1;
    for (int f = 0; f < funcs; f++) begin
      bring_up(f, queue_count, 1, 0, log2);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfWeightReg)), weighted ? 1 + f % 8 : 1, 4);
      if (minimums) begin
        reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfTagQuotaReg)),
                  longint'(bsp_dpi_tag_quota(2, 216)), 4);
        reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfLineQuotaReg)),
                  longint'(bsp_dpi_line_quota(8, 1024)), 4);
      end
    end
    reg_expect(0, 1, int'(bsp_dpi_mg_func(last, MfWeightReg)), 4, weighted ? 1 + last % 8 : 1,
               64'hff, $sformatf("weight of f%0d", last));

    // Finish one copy on every queue
    for (int f = 0; f < funcs; f++) begin
      if (reads) post_load(f, 0, DIR_H2D, data_base(f), 0, 4096);
      if (writes)
        post_load(f, queue_count - 1, DIR_D2H, data_base(f) + 64'h10_0000, 64'h1_0000, 4096);
      for (int q = 0; q < queue_count; q++) ring_doorbell(f, q);
    end
    wait_first_records(funcs, queue_count, 0, 200_000);
    tb_note("translations warm");
  endtask

  // Count the payload and ring both queues of every function
  task automatic ring_counted(input int funcs);
    fork
      count_payload();
    join_none
    for (int f = 0; f < funcs; f++) begin
      ring_doorbell(f, 0);
      ring_doorbell(f, 1);
    end
  endtask

  // Ring both queues of every function and wait until each has finished its first block
  task automatic ring_to_first_blocks(input int funcs);
    longint unsigned doorbells_at;
    ring_counted(funcs);
    doorbells_at = cycle;
    wait_first_records(funcs, 2, 1, 100_000);
    tb_note($sformatf("every queue has finished a block %0d cycles after the doorbells",
                      cycle - doorbells_at));
  endtask

  // Both directions at weight 1 on every function, translations warm, 4 KiB blocks
  task automatic test_throughput_weight_one();
    int funcs = 64;
    int log2 = 6;
    int posted = (1 << log2) - 2;
    int first_bin;
    set_budget(1_500_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    warm_up(funcs, 1, 1, log2, 0);

    // Queue 4 KiB blocks over four host and device buffers per direction
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < posted; n++) begin
        addr_t block = addr_t'(n % 4) * 64'h1000;
        post_load(f, 0, DIR_H2D, data_base(f) + block, block, 4096);
        post_load(f, 1, DIR_D2H, data_base(f) + 64'h10_0000 + block, 64'h1_0000 + block, 4096);
      end

    // Measure from the point where every queue has finished its first block
    ring_to_first_blocks(funcs);
    measure_rates(cycle, "weight_one", first_bin);
    note_spread(first_bin, funcs, "weight one");
    expect_backlog(funcs, 2, posted + 1);
    expect_clean_run();
  endtask

  // Level of every table page
  function automatic void table_levels(int funcs, ref int level[addr_t]);
    level.delete();
    for (int f = 0; f < funcs; f++) begin
      addr_t upper[$];
      level[root_of(f)] = 2;
      upper.push_back(root_of(f));
      while (upper.size() > 0) begin
        addr_t table_base = upper.pop_front();
        for (int i = 0; i < 512; i++) begin
          pte_t entry = pte_t'(host_mem.read64(table_base + addr_t'(8 * i)));
          if (entry.valid && !entry.leaf && level[table_base] > 0) begin
            addr_t next = addr_t'({entry.ppn, 12'h000});
            level[next] = level[table_base] - 1;
            if (level[next] > 0) upper.push_back(next);
          end
        end
      end
    end
  endfunction

  // Ring every queue, wait for the first blocks, then measure one window of translation misses
  task automatic run_miss_window(input int funcs, input int posted, input string name,
                                 input string label, input bit [1:0] held = 2'b11);
    int first_bin;
    int walks[4] = '{0, 0, 0, 0};
    int level[addr_t];
    longint unsigned moved;
    ring_to_first_blocks(funcs);
    measure_rates(cycle, name, first_bin, held);
    note_spread(first_bin, funcs, label);

    // Count table reads in the window by level, against the pages it moved
    table_levels(funcs, level);
    for (int i = 0; i < bsp_tb_top.u_host.read_log.size(); i++) begin
      longint unsigned seen_at = bsp_tb_top.u_host.read_log[i].cycle;
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) &&
          seen_at >= longint'(first_bin) * PerfBin &&
          seen_at < longint'(first_bin + PerfWindowBins) * PerfBin) begin
        addr_t table_base = bsp_tb_top.u_host.read_log[i].start & ~addr_t'(4095);
        walks[level.exists(table_base) ? level[table_base] : 3]++;
      end
    end
    moved = payload_in(0, first_bin, PerfWindowBins) + payload_in(1, first_bin, PerfWindowBins);
    tb_note($sformatf("table reads in the window: %0d level 2, %0d level 1, %0d level 0, %0d other",
                      walks[2], walks[1], walks[0], walks[3]));
    tb_note($sformatf("pages moved in the window: %0d", moved / 4096));
    expect_backlog(funcs, 2, posted + 1);
    expect_clean_run();
  endtask

  // Run a short copy each way on the last data page of every function, so that its ring pages
  // are translated before the load starts
  task automatic warm_ring_pages(input int funcs);
    for (int f = 0; f < funcs; f++) begin
      post_load(f, 0, DIR_H2D, data_base(f) + DataSpan - 64'h1000, 0, 64);
      post_load(f, 1, DIR_D2H, data_base(f) + DataSpan - 64'h1000, 64'h1_0000, 64);
      ring_doorbell(f, 0);
      ring_doorbell(f, 1);
    end
    wait_first_records(funcs, 2, 0, 200_000);
    tb_note("ring translations warm");
  endtask

  // Bring up every function with its data on 4 KiB leaves, then warm the ring pages on the last
  // data page, which the blocks never use
  task automatic warm_miss_rings(input int funcs, input int log2);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    for (int f = 0; f < funcs; f++) bring_up(f, 2, 0, 0, log2);
    warm_ring_pages(funcs);
  endtask

  // Queue H2D blocks from the bottom of the span, D2H blocks from its middle
  function automatic void queue_miss_blocks(int funcs, int posted);
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < posted; n++) begin
        addr_t page = addr_t'(n) * 64'h1000;
        addr_t block = addr_t'(n % 4) * 64'h1000;
        post_load(f, 0, DIR_H2D, data_base(f) + page, block, 4096);
        post_load(f, 1, DIR_D2H, data_base(f) + DataSpan / 2 + page, 64'h1_0000 + block, 4096);
      end
    tb_note($sformatf("%0d new pages queued against a 1024-entry leaf cache", funcs * 2 * posted));
  endfunction

  // Sequential 4 KiB blocks on 4 KiB leaves, each block on a page no copy touched before
  task automatic test_throughput_translation_misses();
    int funcs = 64;
    int log2 = 6;
    int posted = (1 << log2) - 2;
    set_budget(1_500_000);
    warm_miss_rings(funcs, log2);
    queue_miss_blocks(funcs, posted);
    run_miss_window(funcs, posted, "xlat_miss", "translation misses");
  endtask

  // Bytes charged to a function's share in one bin. Reads count data only, because fetches and
  // table reads are not scheduled by the DRR, while records and messages count as writes.
  function automatic longint unsigned counted(bit write, int bin, int func);
    if (write) return write_bytes.exists(bin) && write_bytes[bin].exists(func) ?
                      write_bytes[bin][func] : 0;
    return h2d_payload.exists(bin) && h2d_payload[bin].exists(func) ? h2d_payload[bin][func] : 0;
  endfunction

  // Weighted shares over sliding windows

  // Worst share error of the latest check, in percent
  real share_worst;

  function automatic void check_weighted_shares(bit write, int first_bin, int funcs, string label,
                                                input int span_bins = FairSpanBins,
                                                input int step_bins = 1);
    longint unsigned running[int];
    int weight_sum = 0;
    int violations = 0;
    int windows = 0;
    int empty = 0;
    real worst = 0.0;
    int worst_func = 0;
    int worst_start = 0;
    real low_link = 100.0;
    longint unsigned span[int];
    longint unsigned span_total = 0;
    for (int f = 0; f < funcs; f++) weight_sum += 1 + f % 8;

    // Slide the window by step_bins at a time
    for (int start = first_bin; start + PerfWindowBins <= first_bin + span_bins;
         start += step_bins) begin
      longint unsigned total = 0;
      for (int f = 0; f < funcs; f++) begin
        running[f] = 0;
        for (int b = start; b < start + PerfWindowBins; b++) running[f] += counted(write, b, f);
        total += running[f];
      end
      if (100.0 * real'(total) / real'(DataBytes * PerfWindow) < low_link)
        low_link = 100.0 * real'(total) / real'(DataBytes * PerfWindow);
      windows++;

      // An empty window has no share to compare with, so it fails
      if (total == 0) begin
        if (empty == 0)
          tb_error($sformatf("%s window from cycle %0d moved no bytes", label, start * PerfBin));
        empty++;
        worst = 100.0;
        continue;
      end
      for (int f = 0; f < funcs; f++) begin
        real share = real'(total) * real'(1 + f % 8) / real'(weight_sum);
        real deviation = 100.0 * (real'(running[f]) - share) / share;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) begin
          worst = deviation;
          worst_func = f;
          worst_start = start;
        end
        if (deviation > PerfShareTolerance) begin
          if (violations < 8)
            tb_error($sformatf("%s window from cycle %0d f%0d weight %0d: %0d bytes, share %0.0f",
                               label, start * PerfBin, f, 1 + f % 8, running[f], share));
          violations++;
        end
      end
    end
    if (windows == 0) begin
      tb_error($sformatf("%s: span of %0d cycles holds no window", label, span_bins * PerfBin));
      worst = 100.0;
    end

    // Summarize each weight over the whole span
    for (int f = 0; f < funcs; f++) begin
      span[f] = 0;
      for (int b = first_bin; b < first_bin + span_bins; b++) span[f] += counted(write, b, f);
      span_total += span[f];
    end
    for (int weight = 1; weight <= 8 && span_total > 0; weight++) begin
      real low = 1.0e9;
      real high = 0.0;
      for (int f = weight - 1; f < funcs; f += 8) begin
        real ratio = real'(span[f]) * real'(weight_sum) / (real'(span_total) * real'(weight));
        if (ratio < low) low = ratio;
        if (ratio > high) high = ratio;
      end
      tb_note($sformatf("%s weight %0d: %0.3f to %0.3f of the weighted share over the span",
                        label, weight, low, high));
    end
    tb_note($sformatf("%s: %0d windows of %0d cycles, %0d empty, %0d shares off by over %0.0f%%",
                      label, windows, PerfWindow, empty, violations, PerfShareTolerance));
    tb_note($sformatf("%s: link at least %0.1f%% in every window", label, low_link));
    tb_note($sformatf("measure: %s_share_worst_error %0.2f%% (target <= %0.0f%%)", label, worst,
                      PerfShareTolerance));
    tb_note($sformatf("%s: worst share f%0d weight %0d in the window from cycle %0d", label,
                      worst_func, 1 + worst_func % 8, worst_start * PerfBin));
    share_worst = worst;
  endfunction

  // Weights 1 to 8 with nonzero minimums, 16 KiB copies backlogged on every function
  task automatic fairness_run(input bit reads, input bit writes);
    int funcs = 64;
    int log2 = 5;
    int posted = (1 << log2) - 2;
    int queue_count = int'(reads) + int'(writes);
    int first_bin;
    set_budget(1_500_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    window_cycles = PerfBin;
    warm_up(funcs, reads, writes, log2, 1, 1);

    // Repeat the copies over one buffer per direction, since their data is never checked
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < posted; n++) begin
        if (reads) post_load(f, 0, DIR_H2D, data_base(f), 0, FairCopyBytes);
        if (writes)
          post_load(f, queue_count - 1, DIR_D2H, data_base(f) + 64'h10_0000, 64'h1_0000,
                    FairCopyBytes);
      end
    fork
      count_payload();
    join_none
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < queue_count; q++) ring_doorbell(f, q);
    first_bin = int'((cycle + FairWarmup + PerfBin - 1) / PerfBin);
    tb_note($sformatf("load running, measuring from cycle %0d for %0d cycles", first_bin * PerfBin,
                      FairSpanBins * PerfBin));
    while (cycle < longint'(first_bin + FairSpanBins + 1) * PerfBin) wait_cycles(1024);

    if (reads) check_weighted_shares(0, first_bin, funcs, "read");
    if (writes) check_weighted_shares(1, first_bin, funcs, "write");
    expect_backlog(funcs, queue_count, posted + 1);
    expect_clean_run();
  endtask

  task automatic test_fairness_writes();
    fairness_run(0, 1);
  endtask

  task automatic test_fairness_mixed();
    fairness_run(1, 1);
  endtask

  `BSP_TEST("test_fairness_writes", test_fairness_writes)
  `BSP_TEST("test_fairness_mixed", test_fairness_mixed)
  `BSP_TEST("test_throughput_translation_misses", test_throughput_translation_misses)
