// Reads that wait for the shared pool

  // Shared pool of 40 lines, and host answers of 400 to 700 cycles, or 20,000 for slow reads
  localparam int PoolLines = 40;
  localparam int PoolFastLatency = 400;
  localparam int PoolFastJitter = 300;
  localparam int PoolSlowLatency = 20_000;
  localparam int PoolReadBytes = 512;
  localparam int PoolCopyBytes = 4096;
  localparam int PoolCopyCount = 2;

  // Each 8 KiB copy pair is 16 reads of 512 bytes, and a MIN of 8 lines admits one of them at a
  // time. Each read is answered within 700 cycles and is given 200 more for its turn, its
  // completions and its drain to AXI. The descriptor fetch and the two records get 1,600
  localparam longint MinCopyBound = 16 * (700 + 200) + 1600;

  // Once f1's first read has ended, its 512 bytes drain to AXI and its 8 lines return to the
  // pool, which covers the 4 lines that f4's read needs, so only the turn of the round remains
  localparam longint PoolWaiterBound = 1000;

  // A pool waiter keeps its turn while the pool keeps returning room, so f1's first read waits for
  // its descriptor fetch and for f5's and f6's reads in flight to return 8 lines, each within one
  // host latency of 700 cycles, plus their drain
  localparam longint WaiterBound = 2000;

  longint unsigned pool_freed_at;
  int pool_use_peak;

  function automatic int lines_of(int func);
    return lines_now.exists(func) ? lines_now[func] : 0;
  endfunction

  // Cycle of a function's first data read in the host log from an index on, or 0
  function automatic longint unsigned first_data_read(int func, int from);
    for (int i = from; i < bsp_tb_top.u_host.read_log.size(); i++)
      if (bsp_tb_top.u_host.read_log[i].func == func &&
          bsp_tb_top.u_host.read_log[i].tag >= int'(FirstDataTag))
        return bsp_tb_top.u_host.read_log[i].cycle;
    return 0;
  endfunction

  // Longest time between two data reads of a function from an index on
  function automatic longint unsigned widest_read_gap(int func, int from);
    longint unsigned previous = 0;
    longint unsigned widest = 0;
    for (int i = from; i < bsp_tb_top.u_host.read_log.size(); i++) begin
      if (bsp_tb_top.u_host.read_log[i].func != func ||
          bsp_tb_top.u_host.read_log[i].tag < int'(FirstDataTag))
        continue;
      if (previous != 0 && bsp_tb_top.u_host.read_log[i].cycle - previous > widest)
        widest = bsp_tb_top.u_host.read_log[i].cycle - previous;
      previous = bsp_tb_top.u_host.read_log[i].cycle;
    end
    return widest;
  endfunction

  function automatic longint unsigned last_record_of(int func);
    longint unsigned last = 0;
    foreach (record_log[r])
      if (record_log[r].func == func && record_log[r].cycle > last) last = record_log[r].cycle;
    return last;
  endfunction

  // Reset with f0 in bypass and holding reserve_lines of line MIN, and start the read watch
  task automatic pool_start(input int reserve_lines);
    init_dut();
    faults_seen.delete();
    fault_cases.delete();
    pool_freed_at = 0;
    pool_use_peak = 0;
    bsp_tb_top.u_host.latency = PoolFastLatency;
    bsp_tb_top.u_host.latency_jitter = PoolFastJitter;
    fork
      watch_data_reads();
    join_none
    setup_function(0, 1);
    set_quotas(0, 2, 216, reserve_lines, 1024);
  endtask

  // Post one H2D copy at a 512-byte aligned host address whose reads the host answers late
  task automatic post_slow_copy(input int func, input int unsigned bytes);
    addr_t iova = host_alloc(func, bytes, PoolReadBytes);
    bsp_tb_top.u_host.range_latency(host_pa(func, iova, 0), addr_t'(bytes), PoolSlowLatency);
    fill_source(func, DIR_H2D, iova, 0, bytes);
    post_copy(func, 0, DIR_H2D, iova, dev_alloc(func, bytes, PoolReadBytes), bytes, 1);
  endtask

  // Ring f1 and wait until its reads hold its MIN of 8 lines and the whole pool
  task automatic fill_pool_from_f1(output bit filled);
    longint unsigned stop;
    ring_doorbell(1, 0);
    stop = cycle + 3000;
    while (lines_of(1) < 8 + PoolLines && cycle < stop) wait_cycles(4);
    filled = lines_of(1) >= 8 + PoolLines;
    tb_note($sformatf("f1 holds %0d lines in %0d reads", lines_of(1),
                      reads_now.exists(1) ? reads_now[1] : 0));
    if (!filled)
      tb_error($sformatf("f1 took only %0d lines, so the pool of %0d was not used up",
                         lines_of(1), PoolLines));
  endtask

  // Note the first cycle that f1 holds fewer lines than its MIN and the pool
  task automatic watch_pool_freed();
    while (lines_of(1) >= 8 + PoolLines) @(posedge bsp_tb_top.clk);
    pool_freed_at = cycle;
    tb_note($sformatf("f1's first read ended, f1 holds %0d lines", lines_of(1)));
  endtask

  // Keep the peak of the lines that some functions with no line MIN hold together
  task automatic watch_pool_use(input int funcs[$]);
    forever begin
      int used = 0;
      @(posedge bsp_tb_top.clk);
      foreach (funcs[i]) used += lines_of(funcs[i]);
      if (used > pool_use_peak) pool_use_peak = used;
    end
  endtask

  // Post two 4 KiB copies on f2 and on f3 at 512-byte aligned host addresses
  function automatic void post_min_copies();
    for (int n = 0; n < PoolCopyCount; n++) begin
      add_copy(2, 0, DIR_H2D, PoolCopyBytes, PoolReadBytes, 64, 0, 0, n == PoolCopyCount - 1);
      add_copy(3, 0, DIR_H2D, PoolCopyBytes, PoolReadBytes, 64, 0, 0, n == PoolCopyCount - 1);
    end
  endfunction

  // Ring f2 and f3, wait for their records and hold each against MinCopyBound
  task automatic run_min_copies();
    int others[$] = '{2, 3};
    longint unsigned doorbell;
    longint unsigned stop;
    int from = bsp_tb_top.u_host.read_log.size();
    doorbell = cycle;
    ring_doorbell(2, 0);
    ring_doorbell(3, 0);
    tb_note("f2 and f3 rung");
    stop = cycle + 100_000;
    while (missing_of(2) + missing_of(3) > 0 && cycle < stop) wait_cycles(16);
    foreach (others[i]) begin
      int func = others[i];
      longint taken = longint'(last_record_of(func)) - longint'(doorbell);
      tb_note($sformatf("measure: f%0d_min_copies_cycles %0d (target <= %0d), widest gap between its reads %0d",
                        func, missing_of(func) > 0 ? -1 : taken, MinCopyBound,
                        widest_read_gap(func, from)));
      if (missing_of(func) > 0)
        tb_error($sformatf("f%0d: %0d records missing %0d cycles after its doorbell", func,
                           missing_of(func), cycle - doorbell));
      else if (taken > MinCopyBound)
        tb_error($sformatf("f%0d took %0d cycles for 8 KiB within its MIN, bound %0d", func,
                           taken, MinCopyBound));
    end
  endtask

  task automatic finish_pool_test(input int funcs[$], input longint unsigned limit);
    wait_records(limit);
    check_all();
    check_log_fields();
    foreach (funcs[i]) expect_fault_bits(funcs[i], 0, "after the pool waits");
  endtask

  // f1's 64 KiB copy holds the pool with reads answered after 20,000 cycles and waits for more
  task automatic test_quota_min_beside_slow_reads();
    int copiers[$] = '{1, 2, 3};
    bit filled;
    set_budget(700_000);
    pool_start(1024 - 63 * 8 - PoolLines);
    for (int f = 1; f <= 3; f++) bring_up(f, 1, 0, 1);
    expect_overcommit(0);

    // Fill the pool from f1
    post_slow_copy(1, 65536);
    fill_pool_from_f1(filled);
    if (!filled) return;

    // Copy within the MIN of f2 and f3
    post_min_copies();
    run_min_copies();
    if (peak_of(line_peak, 1) > 8 + PoolLines)
      tb_error($sformatf("f1 held %0d lines, above its MIN and the pool", peak_of(line_peak, 1)));

    // Let f1 finish
    tb_note("waiting for f1's copy");
    finish_pool_test(copiers, 600_000);
  endtask

  // f4's read needs pool room that f1 holds, beside f2 and f3 within their MIN
  task automatic test_quota_min_beside_pool_waiter();
    int copiers[$] = '{1, 2, 3, 4};
    bit filled;
    int from;
    longint unsigned waiter_read;
    longint unsigned stop;
    set_budget(200_000);

    // Keep the pool at 40 lines with f4's line MIN at 4
    pool_start(1024 - 62 * 8 - 4 - PoolLines);
    for (int f = 1; f <= 4; f++) bring_up(f, 1, 0, 1);
    set_quotas(4, 2, 216, 4, 1024);
    expect_overcommit(0);

    // Fill the pool with all six of f1's reads
    post_slow_copy(1, 6 * PoolReadBytes);
    fill_pool_from_f1(filled);
    if (!filled) return;
    fork
      watch_pool_freed();
    join_none

    // Ring f4, whose 512-byte reads need 4 lines of the pool
    add_copy(4, 0, DIR_H2D, PoolCopyBytes, PoolReadBytes, 64, 0, 0, 1);
    from = bsp_tb_top.u_host.read_log.size();
    ring_doorbell(4, 0);
    wait_cycles(1500);
    if (first_data_read(4, from) != 0)
      tb_error($sformatf("f4 read at cycle %0d while f1 held the pool", first_data_read(4, from)));
    else
      tb_note("f4 waits for the pool");

    // Copy within the MIN of f2 and f3
    post_min_copies();
    run_min_copies();

    // Expect f4's read soon after f1's first read ends
    stop = cycle + 2 * PoolSlowLatency;
    while ((pool_freed_at == 0 || first_data_read(4, from) == 0) && cycle < stop) wait_cycles(16);
    waiter_read = first_data_read(4, from);
    if (pool_freed_at == 0) begin
      tb_error("f1's reads never ended");
    end else if (waiter_read == 0) begin
      tb_error($sformatf("f4 issued no read %0d cycles after f1's first read ended",
                         cycle - pool_freed_at));
    end else begin
      longint wait_after = longint'(waiter_read) - longint'(pool_freed_at);
      tb_note($sformatf("measure: f4_read_after_pool_freed_cycles %0d (target <= %0d)",
                        wait_after, PoolWaiterBound));
      if (wait_after > PoolWaiterBound)
        tb_error($sformatf("f4's read went %0d cycles after f1's first read ended, bound %0d",
                           wait_after, PoolWaiterBound));
    end
    finish_pool_test(copiers, 100_000);
  endtask

  // f1's reads need 8 lines of the pool while f5 and f6 hold it with 128-byte reads
  task automatic test_quota_waiter_not_passed();
    int pool_funcs[$] = '{1, 5, 6};
    int from;
    longint unsigned doorbell;
    longint unsigned waiter_read;
    longint unsigned stop;
    set_budget(500_000);

    // Give f1, f5 and f6 no line MIN, so all their lines come from the 40-line pool
    pool_start(1024 - 60 * 8 - PoolLines);
    foreach (pool_funcs[i]) begin
      bring_up(pool_funcs[i], 1, 0, 1);
      set_quotas(pool_funcs[i], 2, 216, 0, 1024);
    end
    expect_overcommit(0);
    fork
      watch_pool_use(pool_funcs);
    join_none

    // Fill the pool with 2-line reads of f5 and f6 at MRRS 128
    for (int f = 5; f <= 6; f++) begin
      enable_function(f, 1, 0);
      add_copy(f, 0, DIR_H2D, 384 * 1024, PoolReadBytes, 64, 0, 0, 1);
      ring_doorbell(f, 0);
    end
    stop = cycle + 5000;
    while ((lines_of(5) == 0 || lines_of(6) == 0 || lines_of(5) + lines_of(6) < PoolLines - 2) &&
           cycle < stop)
      wait_cycles(4);
    tb_note($sformatf("f5 and f6 hold %0d and %0d lines", lines_of(5), lines_of(6)));
    if (lines_of(5) == 0 || lines_of(6) == 0 || lines_of(5) + lines_of(6) < PoolLines - 2) begin
      tb_error($sformatf("f5 and f6 did not fill the pool together (%0d and %0d lines)",
                         lines_of(5), lines_of(6)));
      return;
    end

    // Ring f1, whose 512-byte reads need 8 lines each
    add_copy(1, 0, DIR_H2D, 2 * PoolCopyBytes, PoolReadBytes, 64, 0, 0, 1);
    from = bsp_tb_top.u_host.read_log.size();
    doorbell = cycle;
    ring_doorbell(1, 0);
    tb_note("f1 rung");
    stop = doorbell + 4 * WaiterBound;
    while (first_data_read(1, from) == 0 && cycle < stop) wait_cycles(16);
    waiter_read = first_data_read(1, from);

    // The wait counts only while f5 and f6 still have reads to make
    if (missing_of(5) == 0 || missing_of(6) == 0)
      tb_error("f5 or f6 ran out of work before f1's read, so the wait was not measured");
    if (waiter_read == 0) begin
      tb_error($sformatf("f1 issued no read in the %0d cycles after its doorbell", 4 * WaiterBound));
    end else begin
      longint waited = longint'(waiter_read) - longint'(doorbell);
      tb_note($sformatf("measure: f1_pool_read_after_doorbell_cycles %0d (target <= %0d)",
                        waited, WaiterBound));
      if (waited > WaiterBound)
        tb_error($sformatf("f1 waited %0d cycles for its first read while the pool returned room",
                           waited));
    end
    finish_pool_test(pool_funcs, 400_000);
    tb_note($sformatf("f1, f5 and f6 held at most %0d lines together", pool_use_peak));
    if (pool_use_peak > PoolLines)
      tb_error($sformatf("f1, f5 and f6 held %0d lines with no MIN and a pool of %0d",
                         pool_use_peak, PoolLines));
  endtask

  `BSP_TEST("test_quota_min_beside_slow_reads", test_quota_min_beside_slow_reads)
  `BSP_TEST("test_quota_min_beside_pool_waiter", test_quota_min_beside_pool_waiter)
  `BSP_TEST("test_quota_waiter_not_passed", test_quota_waiter_not_passed)
