// Translation tests

  localparam addr_t Level0Region = 64'h0000_0040_0000_0000;

  // Count table reads accepted on RQ since a cycle
  function automatic int table_reads_since(longint unsigned from);
    int count = 0;
    for (int i = 0; i < bsp_tb_top.u_host.read_log.size(); i++)
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) &&
          bsp_tb_top.u_host.read_log[i].cycle >= from)
        count++;
    return count;
  endfunction

  bit status_reported[int];

  // Report each recorded copy whose status differs from the expected one, once
  function automatic void expect_statuses(string stage);
    foreach (copies[i])
      if (copies[i].recorded && copies[i].seen_status != copies[i].status &&
          !status_reported.exists(i)) begin
        status_reported[i] = 1;
        tb_error($sformatf("%s: f%0d q%0d cookie %h status %0d, expected %0d", stage,
                           copies[i].func, copies[i].queue, copies[i].cookie,
                           copies[i].seen_status, copies[i].status));
      end
  endfunction

  // Level 0 entries with bit 3 clear, for data, rings and messages
  task automatic test_xlat_level0_no_leaf_bit();
    addr_t pa = func_pa(0) + 64'h0200_0000;
    addr_t h2d_dev;
    addr_t d2h_dev;
    int walks;
    longint unsigned start;
    set_budget(150_000);
    init_dut();
    bring_up(0, 2, 0);

    // Map a fresh region of f0 without bit 3 on its leaves
    level0_leaf_bit = 0;
    map_range(0, Level0Region, pa, 64'h1_0000, 2, 1, 1);
    tb_note("f0 region mapped with bit 3 clear in every level 0 entry");

    // Copy from the first page of one group and to the first page of another
    h2d_dev = dev_alloc(0, 256);
    d2h_dev = dev_alloc(0, 256);
    fill_source(0, DIR_H2D, Level0Region, h2d_dev, 256);
    fill_source(0, DIR_D2H, Level0Region + 64'h8000, d2h_dev, 256);
    post_copy(0, 0, DIR_H2D, Level0Region, h2d_dev, 256, 1);
    post_copy(0, 1, DIR_D2H, Level0Region + 64'h8000, d2h_dev, 256, 1);
    ring_doorbell(0, 0);
    ring_doorbell(0, 1);
    wait_records(30_000);
    expect_statuses("first page of each group");

    // Wait for the messages of these records, whose own walks must not count below
    wait_messages(5000);

    // Expect the group fill to hold the next three pages of each group, so no table is read
    h2d_dev = dev_alloc(0, 12288, 4096);
    d2h_dev = dev_alloc(0, 12288, 4096);
    fill_source(0, DIR_H2D, Level0Region + 64'h1000, h2d_dev, 12288);
    fill_source(0, DIR_D2H, Level0Region + 64'h9000, d2h_dev, 12288);
    post_copy(0, 0, DIR_H2D, Level0Region + 64'h1000, h2d_dev, 12288, 1);
    post_copy(0, 1, DIR_D2H, Level0Region + 64'h9000, d2h_dev, 12288, 1);
    start = cycle;
    ring_doorbell(0, 0);
    ring_doorbell(0, 1);
    wait_records(30_000);
    expect_statuses("next three pages of each group");
    walks = table_reads_since(start);
    tb_note($sformatf("%0d table reads for the next three pages of both groups", walks));
    if (walks != 0)
      tb_error($sformatf("%0d table reads for pages that the group fill should have placed",
                         walks));

    // Bring f1 up with bit 3 clear on its rings, message page and data
    bring_up(1, 2, 0);
    tb_note("f1 mapped with bit 3 clear in every level 0 entry");
    add_copy(1, 0, DIR_H2D, 6000, 1, 1, 100, 7);
    add_copy(1, 1, DIR_D2H, 6000, 1, 1, 300, 11);
    ring_doorbell(1, 0);
    ring_doorbell(1, 1);
    wait_records(40_000);
    expect_statuses("f1 with bit 3 clear throughout");
    check_all();
  endtask

  // Small copy beside other functions' walks

  localparam addr_t WalkLoadIova = 64'h0000_0032_0000_0000;
  localparam int SmallCopyTarget = 3000;

  // A cached 256-byte copy on f63 while 63 functions walk to new 2 MiB leaves
  task automatic test_small_copy_walks_elsewhere();
    int target = 63;
    int measured[4];
    longint unsigned rung[4];
    longint unsigned worst = 0;
    longint unsigned load_at;
    string detail;
    set_budget(300_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    for (int f = 0; f < 64; f++) bring_up(f, 1, 1, 0, f == target ? 4 : 3);

    // Use the rings and pages of f63 once
    add_copy(target, 0, DIR_H2D, 256);
    ring_doorbell(target, 0);
    wait_records(20_000);
    tb_note("f63 translations cached");

    // Give every other function a 2 MiB leaf at (200 + f) GiB and one 1 MiB copy through it
    for (int f = 0; f < 63; f++) begin
      addr_t iova = WalkLoadIova + addr_t'(f) * 64'h4000_0000;
      map_range(f, iova, func_pa(f) + 64'h0800_0000, 64'h20_0000, 1, 1, 1);
      post_load(f, 0, f % 2 == 0 ? DIR_H2D : DIR_D2H, iova, 0, 1 << 20);
    end
    for (int f = 0; f < 63; f++) ring_doorbell(f, 0);
    load_at = cycle;
    tb_note("63 functions ring 1 MiB copies through leaves not yet walked");

    // Ring four small copies, 500 cycles apart, 8,000 cycles after the load
    wait_cycles(8000);
    for (int n = 0; n < 4; n++) begin
      add_copy(target, 0, DIR_H2D, 256);
      measured[n] = copies.size() - 1;
      rung[n] = cycle;
      ring_doorbell(target, 0);
      tb_note($sformatf("small copy %0d rung %0d cycles after the load", n, cycle - load_at));
      if (n < 3) wait_cycles(500);
    end
    while (cycle < rung[3] + 20_000 && !copies[measured[3]].recorded) wait_cycles(16);

    // Time each copy from its doorbell to its record
    for (int n = 0; n < 4; n++) begin
      longint unsigned latency = 0;
      foreach (record_log[i])
        if (record_log[i].func == target && record_log[i].cookie == copies[measured[n]].cookie)
          latency = record_log[i].cycle - rung[n];
      if (!copies[measured[n]].recorded) begin
        tb_error($sformatf("small copy %0d has no record %0d cycles after its doorbell", n,
                           cycle - rung[n]));
        continue;
      end
      if (latency > worst) worst = latency;
      tb_note($sformatf("small copy %0d took %0d cycles from its doorbell to its record", n,
                        latency));
      if (latency > SmallCopyTarget)
        tb_error($sformatf("small copy %0d took %0d cycles, over %0d", n, latency,
                           SmallCopyTarget));
      if (copies[measured[n]].seen_status != int'(ST_OK))
        tb_error($sformatf("small copy %0d status %0d", n, copies[measured[n]].seen_status));
      else if (copy_mismatch(copies[measured[n]], detail) != 0)
        tb_error($sformatf("small copy %0d differs: %s", n, detail));
    end
    tb_note($sformatf("measure: small_copy_walks_elsewhere_cycles %0d (target <= %0d)", worst,
                      SmallCopyTarget));
    tb_note($sformatf("%0d table reads since the load started", table_reads_since(load_at)));
  endtask

  // Throughput on 4 KiB leaves

  localparam int LeafWarmup = 4000;
  localparam int LeafQueued = 6;
  localparam int LeafPages = 6;

  // Source or destination page of each queue, by f * 16 + q
  addr_t block_page[int];
  int kept_posted[int];
  int kept_done[int];
  bit keep_running;

  // Rings of a queue on two pages of their own
  task automatic place_queue(input int func, input int queue, input int log2, input addr_t desc_iova,
                             input addr_t desc_pa, input addr_t cpl_iova, input addr_t cpl_pa);
    queue_state_t state;
    ring_t ring;
    state.log2 = log2;
    state.position = 0;
    state.vector = 0;
    state.desc_iova = desc_iova;
    state.cpl_iova = cpl_iova;
    map_range(func, desc_iova, desc_pa, 64'h1000, 2, 1, 0);
    map_range(func, cpl_iova, cpl_pa, 64'h1000, 2, 1, 1);
    for (int i = 0; i < 4096; i += 8) begin
      stim_host64(desc_pa + addr_t'(i), 0);
      stim_host64(cpl_pa + addr_t'(i), 0);
    end
    ring.func = func;
    ring.queue = queue;
    ring.base = cpl_pa;
    ring.entries = 1 << log2;
    rings.push_back(ring);
    queues[func * 16 + queue] = state;
    queue_vector[func * 16 + queue] = 0;
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QDescBase)), desc_iova);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCplBase)), cpl_iova);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCtrl)),
              longint'(bsp_dpi_queue_ctrl(1, log2, 0)), 4);
  endtask

  // Put a function's rings and block pages on the first pages of a window
  task automatic place_function(input int func, input int log2, input addr_t region);
    addr_t pa = func_pa(func) + 64'h0200_0000;
    addr_t page[LeafPages];
    for (int i = 0; i < LeafPages; i++) page[i] = region + addr_t'(i) * 64'h1000;
    enable_function(func);
    setup_function(func);
    for (int q = 0; q < 2; q++)
      place_queue(func, q, log2, page[2 * q], pa + addr_t'(2 * q) * 64'h1000, page[2 * q + 1],
                  pa + addr_t'(2 * q + 1) * 64'h1000);
    map_range(func, page[4], pa + 64'h4000, 64'h1000, 2, 1, 1);
    map_range(func, page[5], pa + 64'h5000, 64'h1000, 2, 1, 1);
    block_page[func * 16] = page[4];
    block_page[func * 16 + 1] = page[5];
  endtask

  // Post one 4 KiB block on a queue of the 4 KiB leaf test
  function automatic void post_block(int func, int queue);
    if (queue == 0) post_load(func, 0, DIR_H2D, block_page[func * 16], 0, 4096);
    else post_load(func, 1, DIR_D2H, block_page[func * 16 + 1], 64'h1_0000, 4096);
    kept_posted[func * 16 + queue]++;
  endfunction

  // Keep a number of blocks queued on every queue, topping up as records arrive
  task automatic keep_queued(input int funcs, input int depth);
    int seen = record_log.size();
    keep_running = 1;
    while (keep_running) begin
      while (seen < record_log.size()) begin
        kept_done[record_log[seen].func * 16 + record_log[seen].queue]++;
        seen++;
      end
      for (int f = 0; f < funcs; f++)
        for (int q = 0; q < 2; q++) begin
          int key = f * 16 + q;
          if (kept_posted[key] - kept_done[key] < depth) begin
            while (kept_posted[key] - kept_done[key] < depth) post_block(f, q);
            ring_doorbell(f, q);
          end
        end
      wait_cycles(32);
    end
  endtask

  // Both directions on 64 functions whose six pages each sit at the start of a window of 4 KiB
  // leaves, in a random 2 MiB region or at a fixed stride from one function to the next
  task automatic run_4k_leaves(input string label, input addr_t stride);
    int funcs = 64;
    int log2 = 5;
    int first_bin;
    longint unsigned doorbells_at;
    longint unsigned window_start;
    longint unsigned window_end;
    int walks = 0;
    set_budget(400_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    block_page.delete();
    kept_posted.delete();
    kept_done.delete();
    for (int f = 0; f < funcs; f++)
      place_function(f, log2, stride != 0 ? LeafStrideIova + addr_t'(f) * stride
                                          : addr_t'(rng.below(1 << 18)) << 21);
    tb_note($sformatf("%0d functions placed, %0d pages on 4 KiB leaves", funcs, funcs * LeafPages));

    // Use every page once
    for (int f = 0; f < funcs; f++)
      for (int q = 0; q < 2; q++) begin
        post_block(f, q);
        ring_doorbell(f, q);
      end
    wait_first_records(funcs, 2, 0, 200_000);
    foreach (kept_posted[key]) kept_done[key] = kept_posted[key];
    tb_note("translations warm");

    // Keep six blocks queued per queue and measure after the warm-up
    fork
      count_payload();
      keep_queued(funcs, LeafQueued);
    join_none
    wait_cycles(1);
    doorbells_at = cycle;
    measure_rates(doorbells_at + LeafWarmup, label, first_bin);
    keep_running = 0;
    note_spread(first_bin, funcs, "4 KiB leaves");
    window_start = longint'(first_bin) * PerfBin;
    window_end = window_start + PerfWindow;
    for (int i = 0; i < bsp_tb_top.u_host.read_log.size(); i++)
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) &&
          bsp_tb_top.u_host.read_log[i].cycle >= window_start &&
          bsp_tb_top.u_host.read_log[i].cycle < window_end)
        walks++;
    tb_note($sformatf("table reads in the window: %0d", walks));
    expect_clean_run();
  endtask

  localparam addr_t LeafStrideIova = 64'h0000_0020_0000_0000;

  task automatic test_throughput_4k_leaves();
    run_4k_leaves("leaf_4k", 0);
  endtask

  // Give each function a window 1 MiB above the previous one's
  task automatic test_throughput_4k_leaves_stride();
    run_4k_leaves("leaf_4k_stride", 64'h10_0000);
  endtask

  // Translation misses with each stream in a 1 GiB region of its own

  localparam addr_t SpreadIova = 64'h0000_0040_0000_0000;

  // Sequential 4 KiB blocks on new pages, H2D and D2H of each function in separate gigabytes
  task automatic test_throughput_translation_misses_spread();
    int funcs = 64;
    int log2 = 6;
    int posted = (1 << log2) - 2;
    addr_t stream[2];
    set_budget(1_500_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    for (int f = 0; f < funcs; f++) begin
      bring_up(f, 2, 1, 0, log2);
      for (int d = 0; d < 2; d++)
        map_range(f, SpreadIova + addr_t'(2 * f + d) * 64'h4000_0000,
                  func_pa(f) + 64'h0900_0000 + addr_t'(d) * 64'h80_0000,
                  addr_t'(posted) * 64'h1000, 2, 1, 1);
    end

    // Warm the ring pages on a data page that the streams never use
    warm_ring_pages(funcs);

    // Walk each stream up through consecutive new pages
    for (int f = 0; f < funcs; f++) begin
      stream[0] = SpreadIova + addr_t'(2 * f) * 64'h4000_0000;
      stream[1] = stream[0] + 64'h4000_0000;
      for (int n = 0; n < posted; n++) begin
        addr_t page = addr_t'(n) * 64'h1000;
        addr_t block = addr_t'(n % 4) * 64'h1000;
        post_load(f, 0, DIR_H2D, stream[0] + page, block, 4096);
        post_load(f, 1, DIR_D2H, stream[1] + page, 64'h1_0000 + block, 4096);
      end
    end
    tb_note($sformatf("%0d new pages queued in %0d gigabyte regions", funcs * 2 * posted,
                      funcs * 2));
    run_miss_window(funcs, posted, "xlat_miss_spread", "spread translation misses");
  endtask

  `BSP_TEST("test_xlat_level0_no_leaf_bit", test_xlat_level0_no_leaf_bit)
  `BSP_TEST("test_small_copy_walks_elsewhere", test_small_copy_walks_elsewhere)
  `BSP_TEST("test_throughput_4k_leaves", test_throughput_4k_leaves)
  `BSP_TEST("test_throughput_4k_leaves_stride", test_throughput_4k_leaves_stride)
  `BSP_TEST("test_throughput_translation_misses_spread", test_throughput_translation_misses_spread)
