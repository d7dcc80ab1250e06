// Isolation with the walkers saturated

  // Blocks 16 KiB apart never share a group fill, so every block needs a level 0 read of its own
  localparam addr_t MissStride = 64'h4000;
  localparam int MissLog2 = 7;
  localparam int MissPosted = 125;

  localparam addr_t NoiseIova = 64'h0000_0060_0000_0000;
  localparam int NoisePages = 128;
  localparam int NoiseDepth = 6;
  localparam int NoiseRestartDelay = 256;
  localparam int NoiseSweepCycles = 4096;
  localparam int QuietFunc = 63;
  localparam int QuietDepth = 8;
  localparam addr_t QuietDevBase = 64'h8_0000;
  localparam int QuietGapCycles = 8192;

  typedef enum int {
    NOISE_MISS,
    NOISE_PERMISSION,
    NOISE_INVALID
  } noise_e;

  // A queue's first record waits for at most three lookups that miss (its descriptor fetch, its
  // data page and its record page), the fetch and data round trips, and its 4 KiB of data at an
  // equal share of 64 functions, which is one byte a cycle. A lookup that waits for a walker must
  // get one before a second walk of any other function starts, so at most 63 walks go ahead of
  // it on the 7 walkers open to copies. That is 9 walks on each, and its own makes 10, of at most
  // 3 table reads of 640 cycles (the host model's 600 plus RQ and RC). Three lookups take
  // 3 x 10 x 3 x 640 = 57,600 cycles, and 2 x 640 + 4,096 more gives 62,976, rounded up.
  localparam int FirstRecordBound = 64_000;

  // The quiet function is owed a 64th of the 90% link target, less the 5% share tolerance
  localparam real QuietLinkShare = 0.90 / 64.0;
  localparam real QuietShareFloor = 0.95;
  localparam real QuietBytesPerCycle = QuietShareFloor * QuietLinkShare * DataBytes;

  bit noise_running;
  bit quiet_backlog;
  addr_t quiet_tables_low;
  addr_t quiet_tables_high;
  int noise_fed[int];
  int noise_done[int];

  function automatic noise_e noise_kind(int func);
    return noise_e'(func % 3);
  endfunction

  function automatic int noise_outstanding(int func, int queue);
    int key = func * 16 + queue;
    return (noise_fed.exists(key) ? noise_fed[key] : 0) -
           (noise_done.exists(key) ? noise_done[key] : 0);
  endfunction

  // Host address of the n-th miss block of a stream, H2D in the lower half of the data span
  function automatic addr_t miss_block(int func, int queue, int n);
    addr_t half = queue == 0 ? 0 : DataSpan / 2;
    return data_base(func) + half + (addr_t'(n) * MissStride) % (DataSpan / 2);
  endfunction

  function automatic void post_miss_block(int func, int queue, int n);
    addr_t dev_off = addr_t'(queue) * 64'h1_0000 + addr_t'(n % 4) * 64'h1000;
    post_load(func, queue, queue == 0 ? DIR_H2D : DIR_D2H, miss_block(func, queue, n), dev_off,
              4096);
  endfunction

  function automatic addr_t fault_stream(int func, int queue);
    return NoiseIova + addr_t'(queue) * 64'h20_0000;
  endfunction

  // Give each page of a stream a leaf without the needed permission, or an entry with valid clear
  function automatic void map_fault_stream(int func, int queue, noise_e kind);
    for (int n = 0; n < NoisePages; n++) begin
      addr_t iova = fault_stream(func, queue) + addr_t'(n) * MissStride;
      addr_t pa = func_pa(func) + 64'h0800_0000 + addr_t'(n) * 64'h1000;
      if (kind == NOISE_PERMISSION) begin
        map_leaf(func, iova, pa, 2, queue == 1, queue == 0);
      end else begin
        addr_t table_base = table_at(func, iova, 2);
        stim_host64(table_base + addr_t'(8 * ((iova >> 12) & 511)), pte(pa, 1, 1, 1) & ~64'h1);
      end
    end
  endfunction

  // Warm the ring and record pages with a 64-byte copy per queue on the last data page
  task automatic warm_rings(input int funcs);
    for (int f = 0; f < funcs; f++) begin
      addr_t page = data_base(f) + DataSpan - 64'h1000;
      for (int q = 0; q < 2; q++) begin
        post_load(f, q, q == 0 ? DIR_H2D : DIR_D2H, page, addr_t'(q) * 64'h1_0000, 64);
        ring_doorbell(f, q);
      end
    end
    wait_first_records(funcs, 2, 0, 200_000);
    tb_note("ring and record pages cached");
  endtask

  // Worst wait from the doorbells to a queue's first record, over the functions of one kind
  function automatic longint unsigned first_record_worst(longint unsigned rung, int kind,
                                                         output string where, output int missing);
    longint unsigned first[int];
    longint unsigned worst = 0;
    where = "none";
    missing = 0;
    foreach (record_log[i])
      if (record_log[i].cycle >= rung) begin
        int key = record_log[i].func * 16 + record_log[i].queue;
        if (!first.exists(key)) first[key] = record_log[i].cycle - rung;
      end
    for (int f = 0; f < 64; f++) begin
      if ((f == QuietFunc) != (kind < 0) || (kind >= 0 && int'(noise_kind(f)) != kind)) continue;
      for (int q = 0; q < 2; q++)
        if (!first.exists(f * 16 + q)) begin
          missing++;
        end else if (first[f * 16 + q] >= worst) begin
          worst = first[f * 16 + q];
          where = $sformatf("f%0d q%0d", f, q);
        end
    end
    return worst;
  endfunction

  // Weights 1 to 8, every 4 KiB block of every function on a page not yet cached

  task automatic test_fairness_translation_misses();
    int funcs = 64;
    int first_bin;
    longint unsigned span_start;
    longint unsigned moved;
    set_budget(1_500_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    window_cycles = PerfBin;
    for (int f = 0; f < funcs; f++) begin
      bring_up(f, 2, 0, 0, MissLog2);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfWeightReg)), 1 + f % 8, 4);
    end
    warm_rings(funcs);

    // Queue blocks 16 KiB apart on both directions of every function
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < MissPosted; n++)
        for (int q = 0; q < 2; q++) post_miss_block(f, q, n);
    tb_note($sformatf("%0d blocks queued, each needing a table read", funcs * 2 * MissPosted));

    // Run the load and measure two windows after the warm-up
    fork
      count_payload();
    join_none
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < 2; q++) post_doorbell(f, q);
    first_bin = int'((cycle + FairWarmup + PerfBin - 1) / PerfBin);
    span_start = longint'(first_bin) * PerfBin;
    tb_note($sformatf("doorbells posted, windows from cycle %0d to %0d", span_start,
                      span_start + FairSpanBins * PerfBin));
    while (cycle < span_start + longint'(FairSpanBins + 1) * PerfBin) wait_cycles(1024);

    // Compare every window with the weighted shares
    check_weighted_shares(0, first_bin, funcs, "miss_read");
    check_weighted_shares(1, first_bin, funcs, "miss_write");
    moved = payload_in(0, first_bin, FairSpanBins) + payload_in(1, first_bin, FairSpanBins);
    tb_note($sformatf("%0d table reads and %0d pages moved over the windows",
                      table_reads_since(span_start) - table_reads_since(span_start +
                      longint'(FairSpanBins) * PerfBin), moved / 4096));
    expect_backlog(funcs, 2, MissPosted + 1);
    expect_clean_run();
  endtask

  // Noisy neighbours around one quiet function

  function automatic void post_noise(int func, int queue);
    int key = func * 16 + queue;
    int n = noise_fed.exists(key) ? noise_fed[key] : 0;
    if (func == QuietFunc) begin
      addr_t offset = addr_t'(n % 4) * 64'h1000;
      if (queue == 0)
        post_load(func, 0, DIR_H2D, data_base(func) + DataSpan - 64'h20_0000 + offset,
                  QuietDevBase + offset, 4096);
      else
        post_load(func, 1, DIR_D2H, data_base(func) + DataSpan - 64'h10_0000 + offset,
                  QuietDevBase + 64'h1_0000 + offset, 4096);
    end else if (noise_kind(func) == NOISE_MISS) begin
      post_miss_block(func, queue, n);
    end else begin
      addr_t iova = fault_stream(func, queue) + addr_t'(n % NoisePages) * MissStride;
      post_load(func, queue, queue == 0 ? DIR_H2D : DIR_D2H, iova, 0, 4096);
    end
    noise_fed[key] = n + 1;
  endfunction

  // Keep every noisy queue and the quiet backlog topped up, and restart each queue that faulted
  task automatic keep_noise();
    longint unsigned restart_at[int];
    longint unsigned last_sweep = cycle;
    int seen = record_log.size();
    while (noise_running) begin
      int due[$];

      // Count new records and schedule a restart behind each failed one
      while (seen < record_log.size()) begin
        int key = record_log[seen].func * 16 + record_log[seen].queue;
        noise_done[key] = (noise_done.exists(key) ? noise_done[key] : 0) + 1;
        if (record_log[seen].status != int'(ST_OK)) restart_at[key] = cycle + NoiseRestartDelay;
        seen++;
      end

      // Restart queues whose halt has had time to register
      foreach (restart_at[key]) if (cycle >= restart_at[key]) due.push_back(key);
      foreach (due[i]) begin
        restart_queue(due[i] / 16, due[i] % 16, 0);
        restart_at.delete(due[i]);
      end

      // Restart every faulting queue now and then, in case a restart came before its halt
      if (cycle - last_sweep >= NoiseSweepCycles) begin
        last_sweep = cycle;
        for (int f = 0; f < QuietFunc; f++)
          if (noise_kind(f) != NOISE_MISS)
            for (int q = 0; q < 2; q++) restart_queue(f, q, 0);
      end

      // Top up each queue and post its doorbell
      for (int f = 0; f < 64; f++) begin
        if (f == QuietFunc && !quiet_backlog) continue;
        for (int q = 0; q < 2; q++) begin
          int depth = f == QuietFunc ? QuietDepth : NoiseDepth;
          if (noise_outstanding(f, q) < depth) begin
            repeat (depth - noise_outstanding(f, q)) post_noise(f, q);
            post_doorbell(f, q);
          end
        end
      end
      wait_cycles(64);
    end
  endtask

  // Check the quiet function's bytes in every window of the span against its equal share
  function automatic void check_quiet_share(int first_bin);
    string names[2] = '{"h2d", "d2h"};
    real link_share = QuietBytesPerCycle * real'(PerfWindow);
    for (int write = 0; write < 2; write++) begin
      real worst_link = 1.0e9;
      real worst_moved = 1.0e9;
      int worst_start = first_bin;
      int short_windows = 0;
      for (int start = first_bin; start + PerfWindowBins <= first_bin + FairSpanBins; start++) begin
        real quiet = real'(payload_in(write == 1, start, PerfWindowBins, QuietFunc));
        real total = real'(payload_in(write == 1, start, PerfWindowBins));
        real moved_share = QuietShareFloor * total / 64.0;
        if (quiet / link_share < worst_link) begin
          worst_link = quiet / link_share;
          worst_start = start;
        end
        if (total > 0.0 && quiet / moved_share < worst_moved) worst_moved = quiet / moved_share;
        if (quiet < link_share || quiet < moved_share) begin
          if (short_windows < 4)
            tb_error($sformatf("quiet %s window from cycle %0d: %0.0f of %0.0f bytes, floor %0.0f",
                               names[write], start * PerfBin, quiet, total,
                               link_share > moved_share ? link_share : moved_share));
          short_windows++;
        end
      end
      tb_note($sformatf("measure: quiet_%s_link_share %0.1f%% (target >= 100%% of %0.0f bytes)",
                        names[write], 100.0 * worst_link, link_share));
      tb_note($sformatf("measure: quiet_%s_moved_share %0.1f%% (target >= 100%% of 95%% of a 64th)",
                        names[write], 100.0 * worst_moved));
      tb_note($sformatf("quiet %s: %0d windows short, worst from cycle %0d", names[write],
                        short_windows, worst_start * PerfBin));
    end
  endfunction

  // Count what the quiet function sent on RQ between two cycles
  function automatic void note_quiet_requests(int queue, longint unsigned from,
                                              longint unsigned stop_at);
    addr_t ring = host_pa(QuietFunc, queues[QuietFunc * 16 + queue].desc_iova, 0);
    int fetches = 0;
    int reads = 0;
    int writes = 0;
    int walks = 0;
    longint unsigned first_fetch = 0;
    longint unsigned first_walk = 0;
    for (int i = 0; i < bsp_tb_top.u_host.read_log.size(); i++) begin
      int tag = bsp_tb_top.u_host.read_log[i].tag;
      addr_t start = bsp_tb_top.u_host.read_log[i].start;
      longint unsigned seen_at = bsp_tb_top.u_host.read_log[i].cycle;
      if (seen_at < from || seen_at >= stop_at) continue;
      if (tag < int'(NumWalkTag)) begin
        if (start >= quiet_tables_low && start < quiet_tables_high) begin
          if (walks == 0) first_walk = seen_at;
          walks++;
        end
      end else if (bsp_tb_top.u_host.read_log[i].func == QuietFunc) begin
        if (tag >= int'(FirstDataTag)) reads++;
        else if (start >= ring && start < ring + 64'h2000) begin
          if (fetches == 0) first_fetch = seen_at;
          fetches++;
        end
      end
    end
    for (int i = 0; i < bsp_tb_top.u_host.write_log.size(); i++)
      if (bsp_tb_top.u_host.write_log[i].func == QuietFunc &&
          bsp_tb_top.u_host.write_log[i].cycle >= from &&
          bsp_tb_top.u_host.write_log[i].cycle < stop_at)
        writes++;
    tb_note($sformatf({"quiet q%0d has no record from cycle %0d to %0d: %0d fetches of its ring ",
                       "(first at %0d), %0d data reads, %0d writes, %0d reads of its tables ",
                       "(first at %0d)"}, queue, from, stop_at, fetches, first_fetch, reads,
                      writes, walks, first_walk));
  endfunction

  // Report each long gap between the quiet function's records on one queue
  function automatic void note_quiet_gaps(int queue, longint unsigned from,
                                          longint unsigned stop_at);
    longint unsigned last = from;
    longint unsigned ends[$];
    foreach (record_log[i])
      if (record_log[i].func == QuietFunc && record_log[i].queue == queue &&
          record_log[i].cycle >= from && record_log[i].cycle < stop_at)
        ends.push_back(record_log[i].cycle);
    ends.push_back(stop_at);
    foreach (ends[i]) begin
      if (ends[i] - last > QuietGapCycles) note_quiet_requests(queue, last, ends[i]);
      last = ends[i];
    end
  endfunction

  // Time single copies on the quiet function's third queue against its share
  task automatic time_quiet_copies();
    int lengths[4] = '{256, 256, 4096, 4096};
    longint unsigned worst_small = 0;
    real worst_ratio = 0.0;
    string detail;
    for (int n = 0; n < 8; n++) begin
      dir_e dir = n % 2 == 0 ? DIR_H2D : DIR_D2H;
      int length = lengths[n % 4];
      int measured;
      longint unsigned rung;
      longint unsigned latency;
      real bound = real'(SmallCopyTarget) + real'(length - 256) / QuietBytesPerCycle;
      add_copy(QuietFunc, 2, dir, length);
      measured = copies.size() - 1;
      rung = cycle;
      ring_doorbell(QuietFunc, 2);
      while (!copies[measured].recorded && cycle < rung + 40_000) wait_cycles(1);
      latency = cycle - rung;
      tb_note($sformatf("quiet %s copy of %0d bytes took %0d cycles (bound %0.0f)",
                        dir == DIR_H2D ? "H2D" : "D2H", length, latency, bound));
      if (!copies[measured].recorded) begin
        tb_error($sformatf("quiet copy %0d has no record %0d cycles after its doorbell", n,
                           latency));
        break;
      end
      if (real'(latency) > bound) begin
        tb_error($sformatf("quiet copy %0d of %0d bytes took %0d cycles, over %0.0f", n, length,
                           latency, bound));
        note_quiet_requests(2, rung, cycle);
      end
      if (copies[measured].seen_status != int'(ST_OK))
        tb_error($sformatf("quiet copy %0d status %0d", n, copies[measured].seen_status));
      else if (copy_mismatch(copies[measured], detail) != 0)
        tb_error($sformatf("quiet copy %0d differs: %s", n, detail));
      if (length == 256 && latency > worst_small) worst_small = latency;
      if (real'(latency) / bound > worst_ratio) worst_ratio = real'(latency) / bound;
      wait_cycles(500);
    end
    tb_note($sformatf("measure: quiet_small_copy_cycles %0d (target <= %0d)", worst_small,
                      SmallCopyTarget));
    tb_note($sformatf("measure: quiet_copy_bound_use %0.1f%% (target <= 100%%)",
                      100.0 * worst_ratio));
  endtask

  // 63 functions miss on every page, fault on permissions or walk into invalid entries, while
  // a function with cached translations copies beside them at equal weights
  task automatic test_quiet_function_noisy_walks();
    string kinds[3] = '{"miss", "permission", "invalid"};
    string where;
    longint unsigned rung;
    longint unsigned worst;
    longint unsigned data;
    int status;
    int first_bin;
    longint unsigned stop;
    int faulted = 0;
    int bad = 0;
    set_budget(1_200_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    window_cycles = PerfBin;
    noise_fed.delete();
    noise_done.delete();

    // Bring up the noisy functions, the miss kind on 4 KiB leaves, and the quiet one on 2 MiB
    for (int f = 0; f < QuietFunc; f++) begin
      bring_up(f, 2, noise_kind(f) == NOISE_MISS ? 0 : 1, 0, 5);
      if (noise_kind(f) != NOISE_MISS)
        for (int q = 0; q < 2; q++) map_fault_stream(f, q, noise_kind(f));
    end
    quiet_tables_low = next_page;
    bring_up(QuietFunc, 3, 1, 0, 6);
    quiet_tables_high = next_page;
    tb_note("63 noisy functions and the quiet one mapped");

    // Warm every ring, then the quiet function's third queue and its data leaf
    warm_rings(64);
    add_copy(QuietFunc, 2, DIR_H2D, 256);
    ring_doorbell(QuietFunc, 2);
    wait_records(20_000);

    // Start the noise and the quiet backlog together
    fork
      count_payload();
    join_none
    for (int f = 0; f < 64; f++)
      for (int q = 0; q < 2; q++) begin
        repeat (f == QuietFunc ? QuietDepth : NoiseDepth) post_noise(f, q);
        post_doorbell(f, q);
      end
    rung = cycle;
    noise_running = 1;
    quiet_backlog = 1;
    fork
      keep_noise();
    join_none
    first_bin = int'((rung + FairWarmup + PerfBin - 1) / PerfBin);
    tb_note($sformatf("noise running, windows from cycle %0d", first_bin * PerfBin));

    // Expect a first record on every queue within the bound
    wait_first_records(64, 2, 1, FirstRecordBound);
    for (int kind = -1; kind < 3; kind++) begin
      string label = kind < 0 ? "quiet" : kinds[kind];
      int missing;
      worst = first_record_worst(rung, kind, where, missing);
      tb_note($sformatf("measure: first_record_%s_cycles %0d at %s (target <= %0d), %0d missing",
                        label, worst, where, FirstRecordBound, missing));
      if (worst > FirstRecordBound)
        tb_error($sformatf("%s first record of %s came %0d cycles after the doorbells", label,
                           where, worst));
    end

    // Measure the quiet function's share over two windows
    while (cycle < longint'(first_bin + FairSpanBins + 1) * PerfBin) wait_cycles(1024);
    check_quiet_share(first_bin);
    note_spread(first_bin, QuietFunc, "noisy");
    tb_note($sformatf("%0d table reads in the first window",
                      table_reads_since(longint'(first_bin) * PerfBin) -
                      table_reads_since(longint'(first_bin + PerfWindowBins) * PerfBin)));

    // Drain the quiet backlog, then time single copies beside the noise
    quiet_backlog = 0;
    stop = cycle + 60_000;
    while (cycle < stop &&
           (noise_outstanding(QuietFunc, 0) > 0 || noise_outstanding(QuietFunc, 1) > 0))
      wait_cycles(64);
    if (noise_outstanding(QuietFunc, 0) > 0 || noise_outstanding(QuietFunc, 1) > 0)
      tb_error("quiet backlog still queued 60,000 cycles after the last top-up");
    else
      tb_note("quiet backlog drained");
    for (int q = 0; q < 2; q++) note_quiet_gaps(q, rung, cycle);
    time_quiet_copies();
    noise_running = 0;

    // Expect the quiet function untouched by the faults around it
    wait_messages(5000);
    if (messages_owed() > 0) tb_error($sformatf("%0d MSI-X messages missing", messages_owed()));
    reg_read(QuietFunc, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, data, status);
    tb_note($sformatf("f%0d FN_FAULT %h", QuietFunc, data[14:0]));
    if (status != StatusOk || data[14:0] != 0)
      tb_error($sformatf("quiet f%0d FN_FAULT %h, status %0d", QuietFunc, data[14:0], status));
    foreach (record_log[i]) begin
      int f = record_log[i].func;
      bit faulting = f != QuietFunc && noise_kind(f) != NOISE_MISS && record_log[i].cycle >= rung;
      if (faulting && record_log[i].status == int'(ST_XLAT_FAULT)) faulted++;
      else if (record_log[i].status != int'(faulting ? ST_XLAT_FAULT : ST_OK)) begin
        if (bad < 4)
          tb_error($sformatf("record f%0d q%0d entry %0d status %0d", f, record_log[i].queue,
                             record_log[i].entry, record_log[i].status));
        bad++;
      end
    end
    tb_note($sformatf("%0d records, %0d translation faults, %0d with an unexpected status",
                      record_log.size(), faulted, bad));
  endtask

  `BSP_TEST("test_fairness_translation_misses", test_fairness_translation_misses)
  `BSP_TEST("test_quiet_function_noisy_walks", test_quiet_function_noisy_walks)
