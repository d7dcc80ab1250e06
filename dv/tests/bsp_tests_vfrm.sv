// VF removal with many queues enabled

  localparam int RemovalKept = 12;
  localparam int RemovalLast = 40;
  localparam int RemovalQueues = 4;
  localparam int RemovalCleared = 4;

  // Count the halt faults of VFs above the kept ones in the drained fault log
  function automatic int removed_halt_faults();
    int count = 0;
    foreach (faults_seen[i])
      if (faults_seen[i].func > RemovalKept && faults_seen[i].kind == int'(FK_QUEUE_HALT)) count++;
    return count;
  endfunction

  // VFs 13 to 40 leave the enabled set while every one of their four queues copies, and the
  // first few of them have lost bus mastering just before. They join again and copy once more.
  task automatic vf_removal_many(input bit clear_first);
    int halts;
    set_budget(800_000);
    init_dut();
    faults_seen.delete();

    // Copies both ways on every queue of 41 functions
    bring_up(0, 1, 0);
    for (int f = 1; f <= RemovalLast; f++) bring_up(f, RemovalQueues, 0);
    for (int f = 0; f <= RemovalLast; f++) begin
      for (int q = 0; q < (f == 0 ? 1 : RemovalQueues); q++) begin
        add_copy(f, q, (f + q) % 2 == 0 ? DIR_H2D : DIR_D2H, 4096);
        add_copy(f, q, (f + q) % 2 == 0 ? DIR_D2H : DIR_H2D, 4096);
        ring_doorbell(f, q);
      end
    end
    wait_cycles(1500);

    // Clear bus mastering of a few of the VFs to be removed, then remove them all
    if (clear_first) begin
      for (int f = RemovalKept + 1; f <= RemovalKept + RemovalCleared; f++)
        bsp_tb_top.u_sb.set_bme(f, 0);
      wait_cycles(200);
    end
    tb_note($sformatf("NumVFs %0d to %0d", RemovalLast, RemovalKept));
    bsp_tb_top.u_sb.set_vfs(1, RemovalKept);
    for (int f = RemovalKept + 1; f <= RemovalLast; f++) forget_function(f);

    // The kept functions finish, and the log holds halts only of the cleared VFs
    wait_records(300_000);
    wait_cycles(2000);
    check_faults();
    halts = removed_halt_faults();
    tb_note($sformatf("%0d halt faults of removed VFs in the log", halts));
    if (halts > (clear_first ? RemovalCleared * RemovalQueues : 0))
      tb_error($sformatf("%0d halt faults of removed VFs, expected at most %0d", halts,
                         clear_first ? RemovalCleared * RemovalQueues : 0));

    // Bring them back from reset values and copy again
    tb_note($sformatf("NumVFs %0d to %0d", RemovalKept, RemovalLast));
    bsp_tb_top.u_sb.set_vfs(1, RemovalLast);
    wait_cycles(16);
    for (int f = RemovalKept + 1; f <= RemovalLast; f++) begin
      if (clear_first && f <= RemovalKept + RemovalCleared) bsp_tb_top.u_sb.set_bme(f, 1);
      expect_fault_bits(f, 0, "after joining again");
    end
    // A queue not used before the removal, so that no record is taken for an old copy
    for (int f = RemovalKept + 1; f <= RemovalLast; f++) begin
      setup_vector(f, 0);
      setup_queue(f, RemovalQueues, 5, 0);
      add_copy(f, RemovalQueues, DIR_H2D, 1024);
      add_copy(f, RemovalQueues, DIR_D2H, 1024);
      ring_doorbell(f, RemovalQueues);
    end
    wait_records(100_000);

    // Every message needs a walk for its address, and messages share one walker, so give them
    // time and report how long the last one took
    begin
      longint unsigned recorded_at = cycle;
      wait_messages(100_000);
      tb_note($sformatf("measure: rejoined_messages_cycles %0d (no target)", cycle - recorded_at));
    end
    check_all();
  endtask

  task automatic test_vf_removal_many_queues();
    vf_removal_many(0);
  endtask

  task automatic test_vf_removal_after_bme_clear();
    vf_removal_many(1);
  endtask

  `BSP_TEST("test_vf_removal_many_queues", test_vf_removal_many_queues)
  `BSP_TEST("test_vf_removal_after_bme_clear", test_vf_removal_after_bme_clear)
