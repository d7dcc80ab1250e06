// Write rate under translation misses

  // Every 4 KiB block on a new page with 62 blocks queued on each stream, as in
  // test_throughput_translation_misses. Only the D2H rate is held to the target here, because
  // that test holds the H2D rate as well
  task automatic test_throughput_translation_misses_d2h();
    int funcs = 64;
    int log2 = 6;
    int posted = (1 << log2) - 2;
    set_budget(1_500_000);
    warm_miss_rings(funcs, log2);
    queue_miss_blocks(funcs, posted);
    run_miss_window(funcs, posted, "xlat_miss_d2h", "translation misses", 2'b10);
  endtask

  `BSP_TEST("test_throughput_translation_misses_d2h", test_throughput_translation_misses_d2h)
