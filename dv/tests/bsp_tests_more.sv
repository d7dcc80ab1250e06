// MSI-X, fault log and race tests

  localparam int MsixVectorCtrl = 3;
  localparam int MgInvAddrReg = 3;
  localparam int MgInvCmdReg = 4;
  localparam int MgInvStatusReg = 5;
  localparam int MgPfVectorReg = 8;
  localparam int InvScopeRange = 0;
  localparam int InvScopeFunc = 1;

  // MSI-X helpers

  task automatic set_vector_mask(input int func, input int vector, input bit mask);
    reg_write(func, 0, int'(bsp_dpi_msix_reg(vector, MsixVectorCtrl)), longint'(mask), 4);
  endtask

  task automatic expect_pba(input int func, input int unsigned expected, input string what);
    reg_expect(func, 0, int'(bsp_dpi_msix_pba()), 4, longint'(expected), 64'hffff, what);
  endtask

  function automatic int messages_for(int func, int vector);
    int count = 0;
    foreach (msi_log[i]) if (msi_log[i].func == func && msi_log[i].vector == vector) count++;
    return count;
  endfunction

  function automatic int owed_key(int func, int queue);
    return func * 16 + queue;
  endfunction

  // Run one small D2H copy with an interrupt to its record
  task automatic irq_copy(input int func, input int queue);
    add_copy(func, queue, DIR_D2H, 256);
    ring_doorbell(func, queue);
    wait_records(20_000);
  endtask

  task automatic expect_messages(input int func, input int vector, input int count,
                                 input string what);
    if (messages_for(func, vector) != count)
      tb_error($sformatf("%s: %0d messages on f%0d vector %0d, expected %0d", what,
                         messages_for(func, vector), func, vector, count));
    else
      tb_note($sformatf("%s: %0d messages on f%0d vector %0d", what, count, func, vector));
  endtask

  // Invalidation commands and the DONE count
  function automatic int inv_done(longint unsigned status);
    return int'(status[15:8]);
  endfunction

  task automatic read_inv_status(output longint unsigned data);
    int status;
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgInvStatusReg)), 4, data, status);
  endtask

  task automatic wait_inv_done(input int previous, input longint unsigned limit,
                               output longint unsigned seen_at);
    longint unsigned data;
    longint unsigned stop = cycle + limit;
    do begin
      read_inv_status(data);
    end while (inv_done(data) == previous && cycle < stop);
    seen_at = cycle;
    if (inv_done(data) == previous) tb_error("invalidation never completed");
  endtask

  // Same-cycle unmask

  // Post an invalidation, then the unmask a given number of cycles later
  task automatic race_unmask(input int gap, input int vector, output int count,
                             output longint unsigned unmask_gap);
    longint unsigned data;
    longint unsigned seen_at;
    int earlier;
    int inv_id;
    int unmask_id;

    // Pend one event on the masked vector
    set_vector_mask(0, vector, 1);
    read_inv_status(data);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)), longint'(bsp_dpi_inv_cmd(InvScopeFunc, 1, 0)),
              4);
    wait_inv_done(inv_done(data), 5000, seen_at);
    wait_cycles(50);
    expect_pba(0, 32'(1) << vector, "pending bit before the race");

    // Race the next event against the unmask
    earlier = messages_for(0, vector);
    irq_owed[owed_key(0, 15)] = 2;
    bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(1)), int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                                longint'(bsp_dpi_inv_cmd(InvScopeFunc, 1, 0)), 4);
    inv_id = bsp_tb_top.u_mmio.last_id();
    wait_cycles(gap);
    bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(0)),
                                int'(bsp_dpi_msix_reg(vector, MsixVectorCtrl)), 0, 4);
    unmask_id = bsp_tb_top.u_mmio.last_id();

    // Wait long enough for a message whose address needs a table walk
    for (int waited = 0; waited < 4000 && messages_for(0, vector) - earlier < 2; waited += 16)
      wait_cycles(16);
    wait_cycles(200);
    count = messages_for(0, vector) - earlier;
    unmask_gap = bsp_tb_top.u_mmio.accepted_at(unmask_id) - bsp_tb_top.u_mmio.accepted_at(inv_id);
    expect_pba(0, 0, "pending bits after the race");
    irq_owed[owed_key(0, 15)] = 0;
  endtask

  // Masked vector unmasked with its pending bit set, then the same against a racing event
  task automatic test_msix_unmask_pending();
    int counts[int];
    longint unsigned gaps[int];
    int last_two = -1;
    int first_one = -1;
    set_budget(900_000);
    init_dut();
    bring_up(1, 1, 0);

    // Pend two events on a masked vector
    set_vector_mask(1, 0, 1);
    irq_copy(1, 0);
    irq_copy(1, 0);
    wait_cycles(1000);
    expect_messages(1, 0, 0, "masked vector");
    expect_pba(1, 1, "pending bit while masked");

    // Unmask and expect one message for both events
    irq_owed[owed_key(1, 0)] = 1;
    set_vector_mask(1, 0, 0);
    wait_messages(3000);
    wait_cycles(1000);
    expect_messages(1, 0, 1, "after the unmask");
    expect_pba(1, 0, "pending bit after the unmask");

    // Send later events on their own
    irq_copy(1, 0);
    wait_messages(3000);
    expect_messages(1, 0, 2, "event after the unmask");
    check_all();

    // The model orders MMIO writes and events by arrival, which it cannot know for a race
    tb_note("racing an invalidation event against the unmask of PF vector 2");
    model_off();
    enable_function(0);
    setup_function(0);
    setup_vector(0, 2);
    bsp_tb_top.u_sb.set_msix(0, 1, 0);
    queue_vector[owed_key(0, 15)] = 2;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgPfVectorReg)), 64'h12, 4);

    // Coarse scan for the gap at which the event moves ahead of the unmask
    for (int gap = 0; gap <= 512; gap += 16) begin
      race_unmask(gap, 2, counts[gap], gaps[gap]);
      tb_note($sformatf("gap %0d cycles (accepted %0d apart): %0d messages", gap, gaps[gap],
                        counts[gap]));
      if (counts[gap] == 2) last_two = gap;
      if (counts[gap] == 1) begin
        first_one = gap;
        break;
      end
    end

    // Fine scan across the change
    if (first_one == 0) begin
      tb_note("the event passes the unmask even with the writes back to back");
    end else if (first_one < 0) begin
      tb_error($sformatf("no change between two messages and one (last two at %0d, first one at %0d)",
                         last_two, first_one));
    end else begin
      for (int gap = last_two + 1; gap < first_one; gap++) begin
        race_unmask(gap, 2, counts[gap], gaps[gap]);
        tb_note($sformatf("gap %0d cycles (accepted %0d apart): %0d messages", gap, gaps[gap],
                          counts[gap]));
      end
    end

    // Check one or two messages, and never two after one
    first_one = -1;
    foreach (counts[gap]) begin
      if (counts[gap] < 1 || counts[gap] > 2)
        tb_error($sformatf("gap %0d: %0d messages for a pending bit and one event", gap,
                           counts[gap]));
      if (counts[gap] == 1 && first_one < 0) first_one = gap;
      if (counts[gap] == 2 && first_one >= 0)
        tb_error($sformatf("gap %0d: two messages after one message at gap %0d", gap, first_one));
    end
    tb_note($sformatf("one message from gap %0d on", first_one));
  endtask

  // Function mask set through the sideband, then cleared with three vectors pending
  task automatic test_msix_function_mask();
    set_budget(150_000);
    init_dut();
    bring_up(1, 0, 0);
    for (int v = 1; v < 3; v++) setup_vector(1, v);
    for (int q = 0; q < 3; q++) setup_queue(1, q, 5, q);

    // Pend events on three vectors, two of them on vector 0
    bsp_tb_top.u_sb.set_msix(1, 1, 1);
    add_copy(1, 0, DIR_D2H, 256);
    for (int q = 0; q < 3; q++) add_copy(1, q, DIR_H2D, 512);
    for (int q = 0; q < 3; q++) ring_doorbell(1, q);
    wait_records(30_000);
    wait_cycles(1000);
    for (int v = 0; v < 3; v++) expect_messages(1, v, 0, "function mask set");
    expect_pba(1, 32'h7, "pending bits under the function mask");

    // Clear the mask and expect one message per vector
    irq_owed[owed_key(1, 0)] = 1;
    bsp_tb_top.u_sb.set_msix(1, 1, 0);
    wait_messages(3000);
    wait_cycles(1000);
    for (int v = 0; v < 3; v++) expect_messages(1, v, 1, "function mask cleared");
    expect_pba(1, 0, "pending bits after the function mask");

    // Deliver new events at once
    for (int q = 0; q < 3; q++) begin
      add_copy(1, q, DIR_D2H, 128);
      ring_doorbell(1, q);
    end
    wait_records(30_000);
    wait_messages(3000);
    for (int v = 0; v < 3; v++) expect_messages(1, v, 2, "events after the function mask");
    check_all();
  endtask

  // Events while MSI-X is disabled are dropped, not pended
  task automatic test_msix_disabled();
    set_budget(100_000);
    init_dut();
    bring_up(1, 1, 0);

    // Drop two events
    bsp_tb_top.u_sb.set_msix(1, 0, 0);
    irq_copy(1, 0);
    irq_copy(1, 0);
    wait_cycles(1500);
    expect_messages(1, 0, 0, "MSI-X disabled");
    expect_pba(1, 0, "pending bits with MSI-X disabled");
    irq_owed[owed_key(1, 0)] = 0;

    // Enable again and expect nothing for the dropped events
    bsp_tb_top.u_sb.set_msix(1, 1, 0);
    wait_cycles(1500);
    expect_messages(1, 0, 0, "MSI-X enabled again");

    // Deliver a new event
    irq_copy(1, 0);
    wait_messages(3000);
    expect_messages(1, 0, 1, "event after enable");
    check_all();
  endtask

  // Rewrite a masked entry with its pending bit set, then unmask
  task automatic test_msix_rewrite_pending();
    irq_addr_t entry;
    addr_t old_addr;
    addr_t new_addr;
    set_budget(100_000);
    init_dut();
    bring_up(1, 1, 0);
    old_addr = msi_addr(1, 0);
    new_addr = old_addr + 64'h200;

    // Pend one event
    set_vector_mask(1, 0, 1);
    irq_copy(1, 0);
    wait_cycles(1000);
    expect_pba(1, 1, "pending bit while masked");

    // Rewrite address and data, keeping the vector masked
    entry.func = 1;
    entry.vector = 0;
    entry.addr = new_addr;
    irq_addrs.push_back(entry);
    reg_write(1, 0, int'(bsp_dpi_msix_reg(0, MsixAddrLo)), new_addr);
    reg_write(1, 0, int'(bsp_dpi_msix_reg(0, MsixData)), 64'h0000_0001_5eed_0001);
    set_vector_mask(1, 0, 0);
    wait_messages(3000);
    wait_cycles(500);

    // Expect one message with the new entry
    expect_messages(1, 0, 1, "after the rewrite");
    foreach (msi_log[i]) begin
      if (msi_log[i].addr != new_addr || msi_log[i].data != 32'h5eed_0001)
        tb_error($sformatf("message at %h data %h, expected %h data 5eed0001", msi_log[i].addr,
                           msi_log[i].data, new_addr));
    end
    check_all();
  endtask

  // Races and corner cases

  // Point the 2 MiB region at another leaf table without telling the block
  function automatic void swap_leaf_table(int func, addr_t region, addr_t table_base);
    addr_t upper = table_at(func, region, 1);
    stim_host64(upper + addr_t'(8 * ((region >> 21) & 511)), pte(table_base, 1, 1, 0));
  endfunction

  // Walk of a new page, with a stale upper level cached, meeting an invalidation of its range
  task automatic test_inv_races_walk();
    addr_t region = 64'h0000_0050_0000_0000;
    addr_t pa_first = func_pa(1) + 64'h0200_0000;
    addr_t pa_second = func_pa(1) + 64'h0280_0000;
    addr_t tables[2];
    longint unsigned data;
    longint unsigned seen_at;
    longint unsigned start;
    longint unsigned walk_delay;
    addr_t dev_off;
    int current = 0;
    int iterations = 56;
    set_budget(1_500_000);
    init_dut();
    model_off();
    bring_up(1, 1, 0);

    // Two leaf tables over the region, each mapping it to its own memory
    map_range(1, region, pa_first, 64'h20_0000, 2, 1, 1);
    tables[0] = table_at(1, region, 2);
    tables[1] = table_page();
    host_allow(0, tables[1], 4096, 0);
    for (int i = 0; i < 512; i++)
      stim_host64(tables[1] + addr_t'(8 * i), pte(pa_second + addr_t'(4096 * i), 1, 1, 1));
    host_allow(1, pa_second, 64'h20_0000, 1);

    // Measure the doorbell to table read delay of a copy whose leaf misses
    fill_source(1, DIR_H2D, region, 0, 1024);
    post_copy(1, 0, DIR_H2D, region, dev_alloc(1, 1024), 1024, 1);
    ring_doorbell(1, 0);
    wait_records(20_000);
    fill_source(1, DIR_H2D, region + 64'h8000, 0, 1024);
    post_copy(1, 0, DIR_H2D, region + 64'h8000, dev_alloc(1, 1024), 1024, 1);
    start = cycle;
    ring_doorbell(1, 0);
    wait_records(20_000);
    walk_delay = bsp_tb_top.u_host.walk_cycle - start;
    tb_note($sformatf("leaf walk read %0d cycles after the doorbell", walk_delay));
    check_all();

    for (int n = 0; n < iterations; n++) begin
      addr_t page = region + 64'h8000 * (addr_t'(n) + 2);
      longint unsigned inv_at;
      int earlier;
      int gap = int'(walk_delay) - 48 + n;

      // Change the upper level while the old one is cached, then race a new page's walk
      current = 1 - current;
      swap_leaf_table(1, region, tables[current]);
      post_copy(1, 0, DIR_H2D, page, dev_alloc(1, 1024), 1024, 0);
      copies[copies.size() - 1].status = 32'hfd;
      copies[copies.size() - 1].recorded = 1;
      copies[copies.size() - 1].seen_status = 32'hfd;
      read_inv_status(data);
      earlier = inv_done(data);
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), region);
      start = cycle;
      ring_doorbell(1, 0);
      wait_cycles(gap > 0 ? gap : 0);
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                longint'(bsp_dpi_inv_cmd(InvScopeRange, 1, 511)), 4);
      inv_at = cycle - start;
      wait_inv_done(earlier, 20_000, seen_at);

      // Copy from the same page and expect the new memory
      dev_off = dev_alloc(1, 1024);
      fill_source(1, DIR_H2D, page + 64'h800, dev_off, 1024);
      post_copy(1, 0, DIR_H2D, page + 64'h800, dev_off, 1024, 1);
      ring_doorbell(1, 0);
      wait_records(20_000);

      // Retire the checked copy, because the next iteration flips the mapping again
      copies[copies.size() - 1].status = 32'hfd;
      copies[copies.size() - 1].seen_status = 32'hfd;
      tb_note($sformatf("iteration %0d: command written %0d cycles after the doorbell, walk read at %0d",
                        n, inv_at, longint'(bsp_tb_top.u_host.walk_cycle) - longint'(start)));
    end
    check_all();
  endtask

  // Records and fetches translated before an invalidation and held on RQ
  task automatic test_inv_barrier_held_record_and_fetch();
    longint unsigned data;
    longint unsigned seen_at;
    longint unsigned stalled_at;
    int earlier;
    addr_t desc_old;
    addr_t cpl_old;
    addr_t desc_new = func_pa(1) + 64'h0300_0000;
    addr_t cpl_new = func_pa(1) + 64'h0300_2000;
    queue_state_t state;
    ring_t ring;
    set_budget(200_000);
    init_dut();
    model_off();
    bring_up(1, 1, 0);
    state = queues[owed_key(1, 0)];
    desc_old = host_pa(1, state.desc_iova, 0);
    cpl_old = host_pa(1, state.cpl_iova, 1);

    // Warm the ring translations
    add_copy(1, 0, DIR_H2D, 1024);
    ring_doorbell(1, 0);
    wait_records(20_000);

    // Stall RQ headers once the data read is out, so that the record waits translated
    add_copy(1, 0, DIR_H2D, 1024);
    add_copy(1, 0, DIR_H2D, 1024);
    bsp_tb_top.u_host.read_log.delete();
    reg_write(1, 0, int'(bsp_dpi_doorbell(0)), 2, 4);
    while (bsp_tb_top.u_host.read_log.size() < 3 && cycle < 40_000) wait_cycles(1);
    bsp_tb_top.u_host.hdr_stall_pct = 100;
    stalled_at = cycle;
    wait_cycles(2500);

    // Hand the next descriptor over so that its fetch waits too
    reg_write(1, 0, int'(bsp_dpi_doorbell(0)), 3, 4);
    wait_cycles(500);

    // Move both rings to new pages and invalidate the function
    for (int i = 0; i < 512; i++) stim_host64(desc_new + addr_t'(8 * i), host_mem.read64(desc_old + addr_t'(8 * i)));
    for (int i = 0; i < 512; i++) stim_host64(cpl_new + addr_t'(8 * i), 0);
    map_range(1, state.desc_iova, desc_new, 64'h1000, 2, 1, 0);
    map_range(1, state.cpl_iova, cpl_new, 64'h1000, 2, 1, 1);
    ring.func = 1;
    ring.queue = 0;
    ring.base = cpl_new;
    ring.entries = 32;
    rings.push_back(ring);
    read_inv_status(data);
    earlier = inv_done(data);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)), longint'(bsp_dpi_inv_cmd(InvScopeFunc, 1, 0)),
              4);

    // Expect the barrier to hold while RQ is stalled
    wait_cycles(3000);
    read_inv_status(data);
    if (inv_done(data) != earlier)
      tb_error("invalidation completed with a translated record or fetch held on RQ");
    else
      tb_note("invalidation held while RQ is stalled");
    bsp_tb_top.u_host.hdr_stall_pct = 0;
    wait_inv_done(earlier, 20_000, seen_at);
    tb_note($sformatf("invalidation done by cycle %0d, %0d after the stall", seen_at,
                      seen_at - stalled_at));

    // Copy again and expect the new rings only
    wait_records(20_000);
    add_copy(1, 0, DIR_D2H, 512);
    ring_doorbell(1, 0);
    wait_records(20_000);
    foreach (bsp_tb_top.u_host.read_log[i]) begin
      if (bsp_tb_top.u_host.read_log[i].func == 1 &&
          bsp_tb_top.u_host.read_log[i].start >= desc_old &&
          bsp_tb_top.u_host.read_log[i].start < desc_old + 64'h1000 &&
          bsp_tb_top.u_host.read_log[i].cycle >= seen_at)
        tb_error($sformatf("fetch from the old ring at %h, cycle %0d",
                           bsp_tb_top.u_host.read_log[i].start, bsp_tb_top.u_host.read_log[i].cycle));
    end
    foreach (bsp_tb_top.u_host.write_log[i]) begin
      if (bsp_tb_top.u_host.write_log[i].func == 1 &&
          bsp_tb_top.u_host.write_log[i].start >= cpl_old &&
          bsp_tb_top.u_host.write_log[i].start < cpl_old + 64'h1000 &&
          bsp_tb_top.u_host.write_log[i].cycle >= seen_at)
        tb_error($sformatf("record to the old ring at %h, cycle %0d",
                           bsp_tb_top.u_host.write_log[i].start,
                           bsp_tb_top.u_host.write_log[i].cycle));
    end
    check_all();
  endtask

  // Give messages after an FLR new data, because a message of the old queue may still arrive
  task automatic rewrite_data(input int func, input int unsigned data);
    reg_write(func, 0, int'(bsp_dpi_msix_reg(0, MsixData)), longint'(data));
  endtask

  // A VF read times out, the VF is reset, and its completions come back late
  task automatic test_cpl_late_after_reuse();
    addr_t iova;
    addr_t pa;
    addr_t dev_off;
    int timeout = 16;
    int late_tag = -1;
    int first_tag;
    int unexpected[2] = '{0, 0};
    longint unsigned issued = 0;
    longint unsigned stop;
    bit reused = 0;
    set_budget(400_000);
    init_dut();
    faults_seen.delete();
    flr_watch_on();
    flr_timeout_ticks = timeout;
    bring_up(1, 1, 0);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), longint'(timeout), 8);

    // Hold back every completion of one read, to arrive just inside twice the timeout
    iova = host_alloc(1, 512, 512);
    pa = host_pa(1, iova, 0);
    dev_off = dev_alloc(1, 512, 512);
    fill_source(1, DIR_H2D, iova, dev_off, 512);
    host_inject(pa, 512, HE_DROP);
    bsp_tb_top.u_host.late_base = pa;
    bsp_tb_top.u_host.late_size = 512;
    bsp_tb_top.u_host.late_delay = longint'(2 * timeout * 256 - 64);
    bsp_tb_top.u_host.read_log.delete();
    post_copy(1, 0, DIR_H2D, iova, dev_off, 512, 1, int'(ST_TIMEOUT));
    ring_doorbell(1, 0);
    wait_records(30_000);
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].start == pa) begin
        late_tag = bsp_tb_top.u_host.read_log[i].tag;
        issued = bsp_tb_top.u_host.read_log[i].cycle;
      end
    tb_note($sformatf("read of %h on tag %0d timed out, completions due at cycle %0d", pa,
                      late_tag, issued + 2 * timeout * 256 - 64));

    // Reset the VF and read the same address again with slow host answers
    bsp_tb_top.u_sb.flr(1);
    flr_check(1, 20_000);
    irq_owed[owed_key(1, 0)] = 0;
    clear_host_errors();
    bsp_tb_top.u_host.latency = 1500;
    queues.delete();
    setup_vector(1, 0);
    rewrite_data(1, 32'h1a7e_0001);
    setup_queue(1, 0, 5, 0);
    fill_source(1, DIR_H2D, iova, dev_off, 512);
    post_copy(1, 0, DIR_H2D, iova, dev_off, 512, 1);
    ring_doorbell(1, 0);
    model_expect_faults(1, 0, FK_CPL_UNEXPECTED, 8);
    stop = cycle + 30_000;
    while (bsp_tb_top.u_host.late_cpls.size() > 0 && cycle < stop) wait_cycles(16);
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].start == pa && bsp_tb_top.u_host.read_log[i].cycle > issued)
        tb_note($sformatf("new read of %h on tag %0d at cycle %0d", pa,
                          bsp_tb_top.u_host.read_log[i].tag, bsp_tb_top.u_host.read_log[i].cycle));
    wait_records(30_000);
    bsp_tb_top.u_host.latency = 600;

    // Send completions of a timed-out read while its tag belongs to a new read of the VF
    tb_note("late completions onto a reused tag");
    iova = host_alloc(1, 512, 512) + 4;
    pa = host_pa(1, iova, 0);
    dev_off = dev_alloc(1, 512, 512);
    fill_source(1, DIR_H2D, iova, dev_off, 500);
    host_inject(pa, 500, HE_DROP);
    bsp_tb_top.u_host.late_base = pa;
    bsp_tb_top.u_host.late_size = 500;
    bsp_tb_top.u_host.late_delay = 64'd1 << 40;
    bsp_tb_top.u_host.read_log.delete();
    post_copy(1, 0, DIR_H2D, iova, dev_off, 500, 1, int'(ST_TIMEOUT));
    ring_doorbell(1, 0);
    wait_records(30_000);
    first_tag = late_tag;
    late_tag = -1;
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].start == pa) begin
        late_tag = bsp_tb_top.u_host.read_log[i].tag;
        issued = bsp_tb_top.u_host.read_log[i].cycle;
      end
    bsp_tb_top.u_sb.flr(1);
    flr_check(1, 20_000);
    irq_owed[owed_key(1, 0)] = 0;
    clear_host_errors();
    queues.delete();
    setup_vector(1, 0);
    rewrite_data(1, 32'h1a7e_0002);
    setup_queue(1, 0, 5, 0);
    model_expect_faults(1, 0, FK_CPL_UNEXPECTED, 8);

    // Copy with a skewed start, so the old byte counts (56 modulo 64) continue no new read
    stop = cycle + 150_000;
    while (!reused && cycle < stop) begin
      for (int n = 0; n < 4; n++) add_copy(1, 0, DIR_H2D, 8192, 64, 64, 32, 0, n == 3);
      ring_doorbell(1, 0);
      while (!reused && records_missing() > 0 && cycle < stop) begin
        wait_cycles(1);
        foreach (bsp_tb_top.u_host.read_log[i])
          if (bsp_tb_top.u_host.read_log[i].tag == late_tag &&
              bsp_tb_top.u_host.read_log[i].cycle > issued) reused = 1;
      end
    end
    if (!reused) begin
      tb_error($sformatf("tag %0d never reused", late_tag));
    end else begin
      tb_note($sformatf("tag %0d reused at cycle %0d, sending its old completions", late_tag,
                        cycle));
      foreach (bsp_tb_top.u_host.late_cpls[i]) bsp_tb_top.u_host.late_cpls[i].send_cycle = cycle;
    end
    wait_records(60_000);
    check_all();

    // Expect every late completion dropped and logged with its tag
    foreach (faults_seen[i])
      if (faults_seen[i].func == 1 && faults_seen[i].kind == int'(FK_CPL_UNEXPECTED)) begin
        if (faults_seen[i].addr == longint'(first_tag)) unexpected[0]++;
        else if (faults_seen[i].addr == longint'(late_tag)) unexpected[1]++;
        else tb_error($sformatf("FK_CPL_UNEXPECTED of f1 with address %h", faults_seen[i].addr));
      end
    tb_note($sformatf("%0d and %0d completions logged as unexpected", unexpected[0],
                      unexpected[1]));
    if (unexpected[0] != 8 || unexpected[1] != 8)
      tb_error("expected 8 unexpected completions for each held read");
    flr_final();
  endtask

  // NumVFs shrinks and grows while the PF and one VF copy
  task automatic test_numvfs_change_under_pf();
    set_budget(400_000);
    init_dut();
    for (int f = 0; f < 4; f++) bring_up(f, 2, 0);
    for (int f = 0; f < 4; f++)
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < 4; n++)
          add_copy(f, q, q == 0 ? DIR_H2D : DIR_D2H, 3000 + rng.below(9000), 1, 1, rng.below(64),
                   rng.below(64), n == 3);
        ring_doorbell(f, q);
      end
    wait_cycles(2000);

    // Remove VFs 2 and 3, then add VFs up to 6
    tb_note("NumVFs 3 to 1");
    bsp_tb_top.u_sb.set_vfs(1, 1);
    for (int f = 2; f < 4; f++) forget_function(f);
    wait_cycles(3000);
    tb_note("NumVFs 1 to 6");
    bsp_tb_top.u_sb.set_vfs(1, 6);
    wait_cycles(1000);
    tb_note("NumVFs 6 to 1");
    bsp_tb_top.u_sb.set_vfs(1, 1);
    wait_records(300_000);
    check_all();
  endtask

  // H2D copies whose host and device offsets differ modulo 64
  task automatic test_throughput_misaligned();
    longint unsigned start;
    int funcs = 64;
    int per_queue = 8;
    bit any_done = 0;
    real rate;
    set_budget(3_000_000);
    init_dut();
    model_off();
    for (int f = 0; f < funcs; f++) bring_up(f, 1, 1, 0, 4);

    // Warm every translation
    for (int f = 0; f < funcs; f++) begin
      add_copy(f, 0, DIR_H2D, 4096, 4096, 4096, 0, 32, 0);
      ring_doorbell(f, 0);
    end
    wait_records(400_000);
    tb_note("translations warm");

    // Measure while every function has work queued
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < per_queue; n++) add_copy(f, 0, DIR_H2D, 4096, 4096, 4096, 0, 32, 0);
    window_cycles = 4096;
    fork
      count_payload();
    join_none
    start = cycle;
    for (int f = 0; f < funcs; f++) ring_doorbell(f, 0);
    while (!any_done && cycle < start + 1_000_000) begin
      wait_cycles(64);
      foreach (copies[i])
        if (copies[i].recorded && int'(copies[i].cookie[15:0]) == per_queue) any_done = 1;
    end
    tb_note($sformatf("first function done %0d cycles after the doorbells", cycle - start));
    rate = payload_rate(0, start + 3000, cycle);
    if (rate < 0.0) begin
      tb_error("run too short to measure a rate");
    end else begin
      tb_note($sformatf("measure: misaligned_h2d_rate %0.1f%% (target >= %0.1f%%, %s)", rate,
                        0.9 * 88.9, "90% of the 88.9% ceiling"));
      if (rate < 0.9 * 88.9) tb_error($sformatf("H2D rate %0.1f%% below 90%% of the ceiling", rate));
    end
    wait_records(1_000_000);
    check_all(0);
  endtask

  `BSP_TEST("test_msix_unmask_pending", test_msix_unmask_pending)
  `BSP_TEST("test_msix_function_mask", test_msix_function_mask)
  `BSP_TEST("test_msix_disabled", test_msix_disabled)
  `BSP_TEST("test_msix_rewrite_pending", test_msix_rewrite_pending)
  `BSP_TEST("test_fault_log_fields", test_fault_log_fields)
  `BSP_TEST("test_fault_log_overflow", test_fault_log_overflow)
  `BSP_TEST("test_inv_races_walk", test_inv_races_walk)
  `BSP_TEST("test_inv_barrier_held_record_and_fetch", test_inv_barrier_held_record_and_fetch)
  `BSP_TEST("test_cpl_late_after_reuse", test_cpl_late_after_reuse)
  `BSP_TEST("test_copy_crosses_4k_and_2m", test_copy_crosses_4k_and_2m)
  `BSP_TEST("test_numvfs_change_under_pf", test_numvfs_change_under_pf)
  `BSP_TEST("test_throughput_misaligned", test_throughput_misaligned)
