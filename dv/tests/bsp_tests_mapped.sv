// Pages mapped as the copies use them

  localparam addr_t LateIova = 64'h0000_0040_0000_0000;
  localparam addr_t LateRegion = 64'h4000_0000;
  localparam addr_t LateSpan = 64'h80_0000;
  localparam int LateLog2 = 6;
  localparam int LateRefill = 3;
  localparam int LateDepth = 6;
  localparam int SteadyRefill = 2;
  localparam int SteadyCopies = 2;
  localparam int SteadyLimit = 400_000;
  localparam int OneAheadRefill = 1;
  localparam int OneAheadDepth = 2;
  localparam int LateStart = 4000;
  localparam int LateGapBins = 4;
  localparam int LateSpanBins = PerfWindowBins + LateGapBins;

  int late_page[int];
  int late_posted[int];
  int late_done[int];
  dir_e late_dir[int];
  bit late_running;
  bit late_active;

  // Each stream walks up a gigabyte of its own, backed by 8 MiB of the function's memory
  function automatic addr_t late_stream(int func, int queue);
    return LateIova + addr_t'(2 * func + queue) * LateRegion;
  endfunction

  function automatic addr_t late_pa(int func, int queue);
    return func_pa(func) + 64'h0900_0000 + addr_t'(queue) * LateSpan;
  endfunction

  // Map the next page of a stream, fill the source and post its 4 KiB copy
  function automatic void post_late_copy(int func, int queue);
    int key = func * 16 + queue;
    addr_t offset = addr_t'(late_page[key]) * 64'h1000;
    addr_t iova = late_stream(func, queue) + offset;
    addr_t dev_off = dev_alloc(func, 4096, 4096);
    if (offset >= LateSpan) tb_error($sformatf("f%0d q%0d ran past its pages", func, queue));
    map_leaf(func, iova, late_pa(func, queue) + offset, 2, 1, 1);
    fill_source(func, late_dir[key], iova, dev_off, 4096);
    post_copy(func, queue, late_dir[key], iova, dev_off, 4096, 0);
    late_page[key]++;
    late_posted[key]++;
  endfunction

  // Give each queue its direction and an empty stream
  function automatic void late_streams(int funcs, int queue_count, dir_e first_dir);
    late_page.delete();
    late_posted.delete();
    late_done.delete();
    late_dir.delete();
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < queue_count; q++) begin
        int key = f * 16 + q;
        late_page[key] = 0;
        late_posted[key] = 0;
        late_done[key] = 0;
        late_dir[key] = q == 0 ? first_dir : DIR_D2H;
        host_allow(f, late_pa(f, q), LateSpan, 1);
      end
  endfunction

  // Top each queue up to depth copies once it holds refill or fewer, mapping each page as it is
  // posted
  task automatic keep_late(input int funcs, input int queue_count, input int refill,
                           input int depth);
    int seen = record_log.size();
    late_active = 1;
    while (late_running) begin
      while (seen < record_log.size()) begin
        int key = record_log[seen].func * 16 + record_log[seen].queue;
        if (late_done.exists(key)) late_done[key]++;
        seen++;
      end
      for (int f = 0; f < funcs; f++)
        for (int q = 0; q < queue_count; q++) begin
          int key = f * 16 + q;
          if (late_posted[key] - late_done[key] <= refill) begin
            while (late_posted[key] - late_done[key] < depth) post_late_copy(f, q);
            ring_doorbell(f, q);
          end
        end
      wait_cycles(32);
    end
    late_active = 0;
  endtask

  // Wait until every stream has finished count copies
  task automatic wait_late_done(input int funcs, input int queue_count, input int count,
                                input longint unsigned limit);
    longint unsigned stop = cycle + limit;
    int behind;
    do begin
      wait_cycles(256);
      behind = 0;
      for (int f = 0; f < funcs; f++)
        for (int q = 0; q < queue_count; q++) if (late_done[f * 16 + q] < count) behind++;
    end while (behind > 0 && cycle < stop);
    if (behind > 0)
      tb_error($sformatf("%0d streams finished fewer than %0d copies in %0d cycles", behind, count,
                         limit));
  endtask

  // Finish one short copy on every queue so that the ring pages are cached
  task automatic warm_late_rings(input int funcs, input int queue_count);
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < queue_count; q++) begin
        add_copy(f, q, late_dir[f * 16 + q], 64, 64, 64, 0, 0, 0);
        ring_doorbell(f, q);
      end
    wait_first_records(funcs, queue_count, 0, 200_000);
    tb_note("ring translations warm");
  endtask

  // Start the streams and return the cycle of the first doorbells
  task automatic start_late(input int funcs, input int queue_count, input int refill,
                            input int depth, output longint unsigned rung);
    late_running = 1;
    fork
      count_payload();
      keep_late(funcs, queue_count, refill, depth);
    join_none
    wait_cycles(1);
    rung = cycle;
    tb_note($sformatf({"%0d streams running, each topped up to %0d copies when it holds %0d, ",
                       "with each page mapped just before its copy is posted"},
                      funcs * queue_count, depth, refill));
  endtask

  // Stop the streams, let every copy finish and check each byte against the model
  task automatic finish_late();
    late_running = 0;
    wait (!late_active);
    tb_note($sformatf("streams stopped, %0d copies posted", copies.size()));
    wait_records(200_000);
    check_all(0);
    if (faults_seen.size() > 0) tb_error($sformatf("%0d faults logged", faults_seen.size()));
  endtask

  // Count table reads accepted on RQ between two cycles, by table level, against the pages moved
  function automatic void note_table_reads(int funcs, longint unsigned from,
                                           longint unsigned stop_at, longint unsigned pages);
    int walks[4] = '{0, 0, 0, 0};
    int level[addr_t];
    table_levels(funcs, level);
    for (int i = 0; i < bsp_tb_top.u_host.read_log.size(); i++) begin
      longint unsigned seen_at = bsp_tb_top.u_host.read_log[i].cycle;
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) && seen_at >= from &&
          seen_at < stop_at) begin
        addr_t table_base = bsp_tb_top.u_host.read_log[i].start & ~addr_t'(4095);
        walks[level.exists(table_base) ? level[table_base] : 3]++;
      end
    end
    tb_note($sformatf("table reads from cycle %0d to %0d: %0d level 2, %0d level 1, %0d level 0",
                      from, stop_at, walks[2], walks[1], walks[0]));
    tb_note($sformatf("%0d table reads and %0d pages moved, %0.2f pages per level 0 read",
                      walks[0] + walks[1] + walks[2] + walks[3], pages,
                      walks[0] > 0 ? real'(pages) / real'(walks[0]) : 0.0));
  endfunction

  // Average bytes of each weight's functions against their weighted share over the span
  function automatic void note_weight_averages(bit write, int first_bin, int funcs, string label);
    longint unsigned bytes[int];
    longint unsigned total = 0;
    int weight_sum = 0;
    for (int f = 0; f < funcs; f++) begin
      bytes[f] = 0;
      for (int b = first_bin; b < first_bin + LateSpanBins; b++) bytes[f] += counted(write, b, f);
      total += bytes[f];
      weight_sum += 1 + f % 8;
    end
    if (total == 0) return;
    for (int weight = 1; weight <= 8; weight++) begin
      real sum = 0.0;
      int count = 0;
      for (int f = weight - 1; f < funcs; f += 8) begin
        sum += real'(bytes[f]) * real'(weight_sum) / (real'(total) * real'(weight));
        count++;
      end
      tb_note($sformatf("measure: %s_weight_%0d_average_share %0.3f (target 1.000 within 5%%)",
                        label, weight, sum / real'(count)));
    end
  endfunction

  // Weights 1 to 8, one stream per function, every copy on a page mapped just before it. With
  // settle at 0 the windows open LateStart cycles after the first doorbells, otherwise once every
  // stream has finished settle copies
  task automatic late_fairness(input dir_e dir, input string prefix, input int refill,
                               input int settle);
    int funcs = 64;
    bit write = dir == DIR_D2H;
    string label = {prefix, write ? "_write" : "_read"};
    int first_bin;
    longint unsigned rung;
    longint unsigned span_start;
    set_budget(1_500_000);
    init_dut();
    window_cycles = PerfBin;
    late_streams(funcs, 1, dir);

    // Bring up every function, with f16 given weight 0, which acts as 1
    for (int f = 0; f < funcs; f++) begin
      bring_up(f, 1, 1, 0, LateLog2);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfWeightReg)), f == 16 ? 0 : 1 + f % 8, 4);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfTagQuotaReg)), longint'(bsp_dpi_tag_quota(1, 216)),
                4);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfLineQuotaReg)),
                longint'(bsp_dpi_line_quota(4, 1024)), 4);
    end
    reg_expect(0, 1, int'(bsp_dpi_mg_func(16, MfWeightReg)), 4, 1, 64'hff, "weight of f16");
    warm_late_rings(funcs, 1);

    // Run the streams and measure two windows
    start_late(funcs, 1, refill, LateDepth, rung);
    if (settle > 0) begin
      wait_late_done(funcs, 1, settle, SteadyLimit);
      tb_note($sformatf("every stream has finished %0d copies, %0d cycles after the doorbells",
                        settle, cycle - rung));
      first_bin = int'((cycle + PerfBin - 1) / PerfBin);
    end else first_bin = int'((rung + LateStart + PerfBin - 1) / PerfBin);
    span_start = longint'(first_bin) * PerfBin;
    tb_note($sformatf("windows from cycle %0d and %0d, %0d cycles each", span_start,
                      span_start + LateGapBins * PerfBin, PerfWindow));
    while (cycle < span_start + longint'(LateSpanBins + 1) * PerfBin) wait_cycles(1024);

    // Compare both windows with the weighted shares
    check_weighted_shares(write, first_bin, funcs, label, LateSpanBins, LateGapBins);
    note_weight_averages(write, first_bin, funcs, label);
    note_table_reads(funcs, span_start, span_start + LateSpanBins * PerfBin,
                     payload_in(write, first_bin, LateSpanBins) / 4096);
    finish_late();
  endtask

  task automatic test_fairness_pages_mapped_late();
    late_fairness(DIR_H2D, "late", LateRefill, 0);
  endtask

  task automatic test_fairness_writes_pages_mapped_late();
    late_fairness(DIR_D2H, "late", LateRefill, 0);
  endtask

  // Windows opened once the start has passed, queues topped up at two copies or fewer
  task automatic test_fairness_steady_pages_mapped_late();
    late_fairness(DIR_H2D, "steady", SteadyRefill, SteadyCopies);
  endtask

  task automatic test_fairness_writes_steady_pages_mapped_late();
    late_fairness(DIR_D2H, "steady", SteadyRefill, SteadyCopies);
  endtask

  // Both directions on 64 functions, every copy on a page mapped just before it
  task automatic late_throughput(input string label, input int refill, input int depth);
    int funcs = 64;
    int first_bin;
    longint unsigned rung;
    longint unsigned window_start;
    set_budget(1_500_000);
    init_dut();
    late_streams(funcs, 2, DIR_H2D);
    for (int f = 0; f < funcs; f++) bring_up(f, 2, 1, 0, LateLog2);
    warm_late_rings(funcs, 2);

    // Measure one window after the start
    start_late(funcs, 2, refill, depth, rung);
    measure_rates(rung + LateStart, label, first_bin);
    window_start = longint'(first_bin) * PerfBin;
    note_spread(first_bin, funcs, "pages mapped late");
    note_table_reads(funcs, window_start, window_start + PerfWindow,
                     (payload_in(0, first_bin, PerfWindowBins) +
                      payload_in(1, first_bin, PerfWindowBins)) / 4096);
    finish_late();
  endtask

  // Three to six copies queued on each stream
  task automatic test_throughput_pages_mapped_late();
    late_throughput("mapped_late", LateRefill, LateDepth);
  endtask

  // One copy queued behind the running one, so a level 0 read finds no later page mapped
  task automatic test_throughput_pages_mapped_one_ahead();
    late_throughput("mapped_one_ahead", OneAheadRefill, OneAheadDepth);
  endtask

  `BSP_TEST("test_fairness_pages_mapped_late", test_fairness_pages_mapped_late)
  `BSP_TEST("test_fairness_writes_pages_mapped_late", test_fairness_writes_pages_mapped_late)
  `BSP_TEST("test_fairness_steady_pages_mapped_late", test_fairness_steady_pages_mapped_late)
  `BSP_TEST("test_fairness_writes_steady_pages_mapped_late",
            test_fairness_writes_steady_pages_mapped_late)
  `BSP_TEST("test_throughput_pages_mapped_late", test_throughput_pages_mapped_late)
  `BSP_TEST("test_throughput_pages_mapped_one_ahead", test_throughput_pages_mapped_one_ahead)
