// Tenant isolation tests

  // Stray completions

  localparam int StrayWaitCycles = 20_000;

  bit strays_running;

  // Index of the first read in the host log from an index on, of one function, in a tag range
  // and a host range, or -1 when none
  function automatic int find_read(int from, int func, int first_tag, int end_tag, addr_t low,
                                   addr_t high);
    for (int i = from; i < bsp_tb_top.u_host.read_log.size(); i++)
      if (bsp_tb_top.u_host.read_log[i].func == func &&
          bsp_tb_top.u_host.read_log[i].tag >= first_tag &&
          bsp_tb_top.u_host.read_log[i].tag < end_tag &&
          bsp_tb_top.u_host.read_log[i].start >= low && bsp_tb_top.u_host.read_log[i].start < high)
        return i;
    return -1;
  endfunction

  // Wait for a read and answer it first with a copy of its own first completion that names
  // another function on rc_func_i, as a UR or as data with every bit flipped. The copy goes to the
  // front of the read's planned completions, so its tag is in use when it arrives.
  task automatic stray_for_read(input int func, input int first_tag, input int end_tag,
                                input addr_t low, input addr_t high, input int stray_func,
                                input bit as_ur, input string what);
    longint unsigned stop = cycle + StrayWaitCycles;
    int index = -1;
    int tag;
    cpl_hdr_t header;
    while (index < 0 && cycle < stop) begin
      index = find_read(0, func, first_tag, end_tag, low, high);
      if (index < 0) wait_cycles(1);
    end
    if (index < 0) begin
      tb_error($sformatf("no %s of f%0d to answer from f%0d", what, func, stray_func));
      return;
    end
    tag = bsp_tb_top.u_host.read_log[index].tag;

    // Wait until the host has planned the read
    while (!(bsp_tb_top.u_host.read_cpls.exists(tag) && bsp_tb_top.u_host.read_cpls[tag].size() > 0)
           && cycle < stop)
      wait_cycles(1);
    if (!bsp_tb_top.u_host.read_cpls.exists(tag)) begin
      tb_error($sformatf("%s of f%0d tag %0d was never planned", what, func, tag));
      return;
    end
    if (cycle + 16 > bsp_tb_top.u_host.read_log[index].cycle + bsp_tb_top.u_host.latency) begin
      tb_error($sformatf("%s of f%0d tag %0d may already be answered", what, func, tag));
      return;
    end

    // Copy its first completion to the front under the other function
    bsp_tb_top.u_host.read_cpls[tag].push_front(bsp_tb_top.u_host.read_cpls[tag][0]);
    bsp_tb_top.u_host.read_cpls[tag][0].func = stray_func;
    header = cpl_hdr_t'(bsp_tb_top.u_host.read_cpls[tag][0].hdr);
    if (as_ur) begin
      if (bsp_tb_top.u_host.read_cpls[tag][0].data.size() != 1)
        tb_error($sformatf("first completion of %s tag %0d has %0d beats", what, tag,
                           bsp_tb_top.u_host.read_cpls[tag][0].data.size()));
      header.dw0.fmt = FmtNoData3;
      header.dw0.length = 0;
      header.dw0.ep = 0;
      header.status = CPL_UR;
      bsp_tb_top.u_host.read_cpls[tag][0].hdr = hdr_t'(header);
      bsp_tb_top.u_host.read_cpls[tag][0].dw_en[0] = '0;
      bsp_tb_top.u_host.read_cpls[tag][0].bytes = 0;
    end else begin
      for (int b = 0; b < bsp_tb_top.u_host.read_cpls[tag][0].data.size(); b++)
        bsp_tb_top.u_host.read_cpls[tag][0].data[b] = ~bsp_tb_top.u_host.read_cpls[tag][0].data[b];
    end
    expect_log(stray_func, 0, FK_CPL_UNEXPECTED, longint'(tag));
    model_expect_faults(stray_func, 0, FK_CPL_UNEXPECTED, 1);
    tb_note($sformatf("%s of f%0d tag %0d at %h: a %s completion from f%0d goes first", what, func,
                      tag, bsp_tb_top.u_host.read_log[index].start, as_ur ? "UR" : "flipped data",
                      stray_func));
  endtask

  // Completions with the tags of f1's table read, fetch and data read, each sent first under
  // another function, while f2 and f3 copy
  task automatic test_cpl_other_function_tag();
    addr_t f1_tables_low;
    addr_t f1_tables_high;
    addr_t ring;
    addr_t iova;
    set_budget(200_000);
    init_dut();
    faults_seen.delete();
    fault_cases.delete();

    // Bring up four VFs and warm the translations of f2 and f3
    f1_tables_low = next_page;
    bring_up(1, 1, 0);
    f1_tables_high = next_page;
    for (int f = 2; f <= 4; f++) bring_up(f, 1, 0);
    add_copy(2, 0, DIR_H2D, 1024);
    add_copy(3, 0, DIR_D2H, 1024);
    ring_doorbell(2, 0);
    ring_doorbell(3, 0);
    wait_records(30_000);
    wait_messages(5000);

    // Post f1's copy of one read and more copies on f2 and f3
    iova = host_alloc(1, 512, 512);
    fill_source(1, DIR_H2D, iova, 0, 512);
    post_copy(1, 0, DIR_H2D, iova, dev_alloc(1, 512, 512), 512, 1);
    for (int n = 0; n < 4; n++) begin
      add_copy(2, 0, DIR_H2D, 1024);
      add_copy(3, 0, DIR_D2H, 1024);
    end
    ring = host_pa(1, queues[16].desc_iova, 0);

    // Answer each of f1's reads first from another function
    strays_running = 1;
    fork
      begin
        stray_for_read(0, 0, int'(NumWalkTag), f1_tables_low, f1_tables_high, 4, 0,
                       "table read");
        stray_for_read(1, int'(FirstFetchTag), int'(FirstDataTag), ring, ring + 64'h1000, 2, 1,
                       "descriptor fetch");
        stray_for_read(1, int'(FirstDataTag), int'(NumTag), host_pa(1, iova, 0),
                       host_pa(1, iova, 0) + 512, 3, 0, "data read");
        strays_running = 0;
      end
    join_none
    tb_note("f1, f2 and f3 rung");
    ring_doorbell(2, 0);
    ring_doorbell(3, 0);
    ring_doorbell(1, 0);
    while (strays_running) wait_cycles(16);
    wait_records(40_000);

    // Expect every copy intact and only the strays logged
    check_all();
    check_log_fields();
    expect_fault_bits(1, 0, "owner of the reads");
    for (int f = 2; f <= 4; f++)
      expect_fault_bits(f, bsp_dpi_fault_bit(int'(FK_CPL_UNEXPECTED)), "function named by a stray");
  endtask

  // Scrub of two VFs beside two that keep their state

  localparam addr_t ScrubSpareBase = 64'h0000_0012_3456_0000;
  localparam int ScrubSpareQueue = 7;
  localparam int ScrubFaultQueue = 5;
  localparam int ScrubFaultTail = 3;
  localparam int ScrubLoadCopies = 3;
  localparam int ScrubSettleCycles = 1500;

  function automatic int unsigned scrub_weight(int func);
    return 2 + func;
  endfunction

  function automatic int unsigned scrub_tag_quota(int func);
    return bsp_dpi_tag_quota(3, 100 + func);
  endfunction

  function automatic int unsigned scrub_line_quota(int func);
    return bsp_dpi_line_quota(16, 900 + func);
  endfunction

  // Give a VF a pending bit on vector 1, a doorbell fault, a spare queue base and its own
  // management values
  task automatic scrub_prepare(input int func);
    bring_up(func, 1, 0);
    setup_vector(func, 1);
    set_vector_mask(func, 1, 1);
    setup_queue(func, 1, 5, 1);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(ScrubSpareQueue, QDescBase)),
              ScrubSpareBase + addr_t'(func) * 64'h100);
    reg_write(func, 0, int'(bsp_dpi_doorbell(ScrubFaultQueue)), ScrubFaultTail, 4);
    expect_log(func, ScrubFaultQueue, FK_DOORBELL, ScrubFaultTail);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfWeightReg)), scrub_weight(func), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfTagQuotaReg)), scrub_tag_quota(func), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfLineQuotaReg)), scrub_line_quota(func), 4);
    add_copy(func, 1, DIR_D2H, 256);
    ring_doorbell(func, 1);
  endtask

  // Management block values, the same before and after a scrub
  task automatic expect_management_kept(input int func);
    int mgmt_reg[7] = '{MfWeightReg, MfTagQuotaReg, MfLineQuotaReg, MfAperBaseReg, MfAperSizeReg,
                        MfXlatRootReg, MfXlatCtrlReg};
    longint unsigned expected[7];
    expected[0] = scrub_weight(func);
    expected[1] = scrub_tag_quota(func);
    expected[2] = scrub_line_quota(func);
    expected[3] = dev_base(func);
    expected[4] = DevWindowSize;
    expected[5] = xlat_root[func];
    expected[6] = bsp_dpi_xlat_ctrl(0);
    for (int i = 0; i < 7; i++)
      reg_expect(0, 1, int'(bsp_dpi_mg_func(func, mgmt_reg[i])), i < 3 || i == 6 ? 4 : 8,
                 expected[i], '1, $sformatf("f%0d management word %0d", func, mgmt_reg[i]));
  endtask

  // Every function register back at its reset value
  task automatic expect_scrubbed(input int func);
    int probe_queues[3] = '{0, 1, ScrubSpareQueue};
    reg_expect(func, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, 64'h100 | longint'(func), 64'h1ff,
               $sformatf("f%0d FN_INFO", func));
    foreach (probe_queues[i]) begin
      int q = probe_queues[i];
      reg_expect(func, 0, int'(bsp_dpi_queue_reg(q, QDescBase)), 8, 0, '1,
                 $sformatf("f%0d q%0d QR_DESC_BASE after the scrub", func, q));
      reg_expect(func, 0, int'(bsp_dpi_queue_reg(q, QCplBase)), 8, 0, '1,
                 $sformatf("f%0d q%0d QR_CPL_BASE after the scrub", func, q));
      reg_expect(func, 0, int'(bsp_dpi_queue_reg(q, QCtrl)), 8, 64'h30, '1,
                 $sformatf("f%0d q%0d QR_CTRL and QR_STATUS after the scrub", func, q));
      reg_expect(func, 0, int'(bsp_dpi_queue_reg(q, QHead)), 8, 0, '1,
                 $sformatf("f%0d q%0d QR_HEAD and QR_TAIL after the scrub", func, q));
    end
    for (int v = 0; v < 2; v++) begin
      reg_expect(func, 0, int'(bsp_dpi_msix_reg(v, MsixAddrLo)), 8, 0, '1,
                 $sformatf("f%0d MSI-X entry %0d address after the scrub", func, v));
      reg_expect(func, 0, int'(bsp_dpi_msix_reg(v, MsixData)), 8, 64'h1_0000_0000, '1,
                 $sformatf("f%0d MSI-X entry %0d data and control after the scrub", func, v));
    end
    expect_pba(func, 0, $sformatf("f%0d PBA after the scrub", func));
    expect_fault_bits(func, 0, "after the scrub");
  endtask

  // Registers of a VF that was not scrubbed, as the test programmed them
  task automatic expect_untouched(input int func);
    queue_state_t q0 = queues[func * 16];
    queue_state_t q1 = queues[func * 16 + 1];
    reg_expect(func, 0, int'(bsp_dpi_queue_reg(0, QDescBase)), 8, q0.desc_iova, '1,
               $sformatf("f%0d q0 QR_DESC_BASE", func));
    reg_expect(func, 0, int'(bsp_dpi_queue_reg(1, QCplBase)), 8, q1.cpl_iova, '1,
               $sformatf("f%0d q1 QR_CPL_BASE", func));
    reg_expect(func, 0, int'(bsp_dpi_queue_reg(1, QCtrl)), 4,
               longint'(bsp_dpi_queue_ctrl(1, q1.log2, 1)), '1, $sformatf("f%0d q1 QR_CTRL", func));
    reg_expect(func, 0, int'(bsp_dpi_queue_reg(1, QHead)), 8,
               {16'h0, 16'(q1.position), 16'h0, 16'(q1.position)}, '1,
               $sformatf("f%0d q1 QR_HEAD and QR_TAIL", func));
    reg_expect(func, 0, int'(bsp_dpi_queue_reg(ScrubSpareQueue, QDescBase)), 8,
               ScrubSpareBase + addr_t'(func) * 64'h100, '1,
               $sformatf("f%0d q%0d QR_DESC_BASE", func, ScrubSpareQueue));
    reg_expect(func, 0, int'(bsp_dpi_msix_reg(1, MsixAddrLo)), 8, msi_addr(func, 1), '1,
               $sformatf("f%0d MSI-X entry 1 address", func));
    reg_expect(func, 0, int'(bsp_dpi_msix_reg(1, MsixData)), 8,
               {32'h1, 32'hb5b0_0000 | 32'(func << 8) | 32'h1}, '1,
               $sformatf("f%0d MSI-X entry 1 data and control", func));
    expect_pba(func, 2, $sformatf("f%0d PBA", func));
    expect_fault_bits(func, bsp_dpi_fault_bit(int'(FK_DOORBELL)), "kept");
  endtask

  // VFs 3 and 4 scrubbed by FLR or by leaving the enabled set, in the middle of their copies,
  // while the PF and VFs 1 and 2 copy and hold a pending bit each
  task automatic scrub_isolated(input bit by_flr);
    int kept[2] = '{1, 2};
    int gone[2] = '{3, 4};
    longint unsigned data;
    int status;
    set_budget(400_000);
    init_dut();
    if (by_flr) flr_watch_on();
    faults_seen.delete();
    fault_cases.delete();

    // Program every VF and pend a message on each
    bring_up(0, 1, 0);
    for (int f = 1; f <= 4; f++) scrub_prepare(f);
    wait_records(30_000);
    wait_cycles(500);
    for (int f = 1; f <= 4; f++) expect_pba(f, 2, $sformatf("f%0d PBA before the scrub", f));

    // Start copies both ways on every function
    for (int f = 0; f <= 4; f++) begin
      for (int n = 0; n < ScrubLoadCopies; n++)
        add_copy(f, 0, (f + n) % 2 == 0 ? DIR_H2D : DIR_D2H, 8192, 64, 64, 0, 0,
                 n == ScrubLoadCopies - 1);
      ring_doorbell(f, 0);
    end
    wait_cycles(ScrubSettleCycles);

    // Scrub VFs 3 and 4
    if (by_flr) begin
      tb_note("FLR of f3 and f4");
      fork
        bsp_tb_top.u_sb.flr(gone[0]);
        bsp_tb_top.u_sb.flr(gone[1]);
      join
    end else begin
      tb_note("NumVFs 4 to 2");
      bsp_tb_top.u_sb.set_vfs(1, 2);
    end
    foreach (gone[i]) forget_function(gone[i]);
    if (by_flr) begin
      foreach (gone[i]) flr_check(gone[i], 20_000);
    end else begin
      wait_cycles(8);
      foreach (gone[i]) begin
        reg_read(gone[i], 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, data, status);
        if (status != StatusUr)
          tb_error($sformatf("f%0d read status %0d while it is not enabled, expected UR", gone[i],
                             status));
        else
          tb_note($sformatf("f%0d refuses MMIO while it is not enabled", gone[i]));
      end
    end

    // Let the others finish and check that their state is untouched
    wait_records(200_000);
    wait_messages(5000);
    foreach (kept[i]) expect_untouched(kept[i]);
    foreach (kept[i]) set_vector_mask(kept[i], 1, 0);
    wait_messages(5000);
    foreach (kept[i]) begin
      expect_messages(kept[i], 1, 1, "pending bit delivered after the other VFs' scrub");
      expect_pba(kept[i], 0, $sformatf("f%0d PBA after the unmask", kept[i]));
    end

    // Bring the scrubbed VFs back and check their reset values and management blocks
    if (!by_flr) begin
      tb_note("NumVFs 2 to 4");
      bsp_tb_top.u_sb.set_vfs(1, 4);
      wait_cycles(16);
    end
    foreach (gone[i]) begin
      read_after_teardown(gone[i], int'(bsp_dpi_fn_reg(FnInfoReg)), data);
      expect_scrubbed(gone[i]);
      expect_management_kept(gone[i]);
    end
    foreach (kept[i]) expect_management_kept(kept[i]);

    // Run them again on a new queue
    foreach (gone[i]) begin
      setup_vector(gone[i], 0);
      setup_queue(gone[i], 2, 5, 0);
      add_copy(gone[i], 2, DIR_H2D, 1024);
      add_copy(gone[i], 2, DIR_D2H, 1024);
      ring_doorbell(gone[i], 2);
    end
    wait_records(40_000);
    check_all();
    check_log_fields();
    foreach (gone[i]) begin
      if (messages_for(gone[i], 1) != 0)
        tb_error($sformatf("f%0d sent %0d messages on vector 1 after its scrub", gone[i],
                           messages_for(gone[i], 1)));
      if (!by_flr && bsp_tb_top.u_sb.flr_done_count(gone[i]) != 0)
        tb_error($sformatf("f%0d pulsed FLR done %0d times on leaving the enabled set", gone[i],
                           bsp_tb_top.u_sb.flr_done_count(gone[i])));
    end
    if (by_flr) flr_final();
  endtask

  task automatic test_vf_removal_scrub_isolated();
    scrub_isolated(0);
  endtask

  task automatic test_flr_scrub_isolated();
    scrub_isolated(1);
  endtask

  // Invalidations and an FLR beside a function that keeps its translations

  localparam int SlowDrainCycles = 12_000;
  localparam addr_t SlowPageOffset = 64'h4000;
  localparam addr_t SlowCopyOffset = 64'h800;
  localparam int KeptCopies = 3;

  // DONE counts past a starting value, polled until it reaches a target
  task automatic poll_inv_done(input int earlier, input int target, input longint unsigned limit,
                               output longint unsigned seen_at[$]);
    longint unsigned data;
    longint unsigned stop = cycle + limit;
    seen_at.delete();
    do begin
      read_inv_status(data);
      while (seen_at.size() < target && inv_done(data) - earlier > seen_at.size())
        seen_at.push_back(cycle);
    end while (seen_at.size() < target && cycle < stop);
  endtask

  // f4's function invalidation waits on its slow read while f1's range and function commands and
  // f3's FLR go past it, and f2, which shares f1's IOVAs, keeps every cached translation
  task automatic test_inv_other_function_untouched();
    longint unsigned seen_at[$];
    longint unsigned slow_accept;
    longint unsigned slow_ready;
    longint unsigned kept_from;
    longint unsigned data;
    longint unsigned stop;
    addr_t slow_iova;
    int earlier;
    int first;
    int index;
    int kept_reads;
    int own_reads;
    set_budget(200_000);
    init_dut();
    flr_watch_on();

    // Bring up four VFs on 4 KiB leaves and warm their rings, records, messages and data pages
    for (int f = 1; f <= 4; f++) begin
      tables_low[f] = next_page;
      bring_up(f, 1, 0);
      tables_high[f] = next_page;
    end
    for (int f = 1; f <= 4; f++) begin
      add_copy(f, 0, DIR_H2D, 256);
      add_copy(f, 0, DIR_D2H, 256);
    end
    slow_iova = data_base(4) + SlowPageOffset;
    fill_source(4, DIR_H2D, slow_iova, 0, 512);
    post_copy(4, 0, DIR_H2D, slow_iova, dev_alloc(4, 512, 512), 512, 1);
    for (int f = 1; f <= 4; f++) ring_doorbell(f, 0);
    wait_records(30_000);
    wait_messages(5000);
    tb_note("f1 to f4 warm");

    // Start f4's read that the host answers late
    bsp_tb_top.u_host.range_latency(host_pa(4, slow_iova, 0), 4096, SlowDrainCycles);
    first = bsp_tb_top.u_host.read_log.size();
    slow_iova += SlowCopyOffset;
    fill_source(4, DIR_H2D, slow_iova, 0, 512);
    post_copy(4, 0, DIR_H2D, slow_iova, dev_alloc(4, 512, 512), 512, 1);
    ring_doorbell(4, 0);
    index = -1;
    stop = cycle + 20_000;
    while (index < 0 && cycle < stop) begin
      wait_cycles(1);
      index = find_read(first, 4, int'(FirstDataTag), int'(NumTag), host_pa(4, slow_iova, 0),
                        host_pa(4, slow_iova, 0) + 4096);
    end
    if (index < 0) begin
      tb_error("f4's slow read never reached RQ");
      return;
    end
    slow_accept = bsp_tb_top.u_host.read_log[index].cycle;
    slow_ready = slow_accept + SlowDrainCycles;
    tb_note($sformatf("f4 slow read accepted at %0d, answered from %0d", slow_accept, slow_ready));

    // Invalidate f4, then f1 by range over the shared data pages and by function, and reset f3
    read_inv_status(data);
    earlier = inv_done(data);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
              longint'(bsp_dpi_inv_cmd(InvScopeFunc, 4, 0)), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), data_base(1));
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
              longint'(bsp_dpi_inv_cmd(InvScopeRange, 1, 4)), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
              longint'(bsp_dpi_inv_cmd(InvScopeFunc, 1, 0)), 4);
    tb_note("f4 function, f1 range and f1 function invalidations written, FLR of f3");
    bsp_tb_top.u_sb.flr(3);
    poll_inv_done(earlier, 2, slow_ready - cycle, seen_at);

    // Expect f1's two commands before f4's read is answered, and f4's only after it
    if (seen_at.size() < 2)
      tb_error($sformatf("DONE advanced by %0d of 2 before f4's slow read was answered at %0d",
                         seen_at.size(), slow_ready));
    else
      tb_note($sformatf("measure: inv_done_beside_drain_cycles %0d (no bound, before %0d)",
                        seen_at[1] - slow_accept, SlowDrainCycles));
    flr_check(3, 20_000);
    if (flr_results.exists(3) && flr_results[3].done_at >= slow_ready)
      tb_error($sformatf("f3 FLR done at %0d, after f4's slow read was answered at %0d",
                         flr_results[3].done_at, slow_ready));
    poll_inv_done(earlier, 3, slow_ready + 20_000 - cycle, seen_at);
    if (seen_at.size() < 3) begin
      tb_error("f4's invalidation never completed");
    end else begin
      tb_note($sformatf("third command done at %0d, f4's last completion at %0d", seen_at[2],
                        bsp_tb_top.u_host.last_completion(4)));
      if (seen_at[2] < slow_ready || bsp_tb_top.u_host.last_completion(4) < slow_ready)
        tb_error($sformatf("f4's invalidation done at %0d while its read, answered from %0d, was in flight",
                           seen_at[2], slow_ready));
    end
    wait_records(20_000);

    // Run f2 on the pages it warmed and f1 on pages it must walk again
    kept_from = cycle;
    for (int n = 0; n < KeptCopies; n++) add_copy(2, 0, n == 1 ? DIR_D2H : DIR_H2D, 256);
    add_copy(1, 0, DIR_H2D, 256);
    ring_doorbell(2, 0);
    ring_doorbell(1, 0);
    wait_records(30_000);
    wait_messages(5000);
    kept_reads = table_reads_of(2, kept_from, cycle);
    own_reads = table_reads_of(1, kept_from, cycle);
    tb_note($sformatf("measure: kept_function_table_reads %0d (target 0), f1 walked %0d", kept_reads,
                      own_reads));
    if (kept_reads != 0)
      tb_error($sformatf("f2 read its tables %0d times after the invalidations of f1 and f4 and the FLR of f3",
                         kept_reads));
    if (own_reads == 0)
      tb_error("f1 read none of its tables after its own invalidations, so they did nothing");
    check_all();
    flr_final();
  endtask

  // Bus-master clear with a pending bit

  // f1 keeps its pending bit through a bus-master clear and an unmask while bus mastering is off,
  // and sends it once bus mastering returns, while f2 copies and takes its own unmask at once
  task automatic test_bme_clear_pending_kept();
    longint unsigned stop;
    set_budget(200_000);
    init_dut();
    flr_watch_on();
    faults_seen.delete();
    fault_cases.delete();

    // Pend vector 1 on both functions
    for (int f = 1; f <= 2; f++) begin
      bring_up(f, 1, 0);
      setup_vector(f, 1);
      set_vector_mask(f, 1, 1);
      setup_queue(f, 1, 5, 1);
      add_copy(f, 1, DIR_D2H, 256);
      ring_doorbell(f, 1);
    end
    wait_records(20_000);
    wait_cycles(500);
    for (int f = 1; f <= 2; f++) expect_pba(f, 2, $sformatf("f%0d PBA before the clear", f));

    // Clear f1's bus mastering while f2 copies
    for (int n = 0; n < 6; n++) add_copy(2, 0, n % 2 == 0 ? DIR_H2D : DIR_D2H, 4096, 64, 64, 0, 0,
                                         n == 5);
    ring_doorbell(2, 0);
    bme_clear_check(1);
    for (int q = 0; q < 2; q++) begin
      expect_halt(1, q, ST_GATE_DROP);
      expect_log(1, q, FK_QUEUE_HALT, AnyAddr);
    end
    expect_pba(1, 2, "f1 PBA after the clear");

    // Unmask vector 1 of both while f1 has no bus mastering
    set_vector_mask(1, 1, 0);
    set_vector_mask(2, 1, 0);
    wait_cycles(3000);
    expect_messages(1, 1, 0, "f1 unmasked without bus mastering");
    expect_pba(1, 2, "f1 PBA unmasked without bus mastering");
    expect_messages(2, 1, 1, "f2 unmasked beside f1's clear");
    expect_pba(2, 0, "f2 PBA after its unmask");

    // Give f1 bus mastering back and expect the one message
    bsp_tb_top.u_sb.set_bme(1, 1);
    stop = cycle + 5000;
    while (messages_for(1, 1) == 0 && cycle < stop) wait_cycles(16);
    wait_cycles(500);
    expect_messages(1, 1, 1, "f1 with bus mastering back");
    expect_pba(1, 0, "f1 PBA with bus mastering back");

    // Restart f1's queues and run them again
    for (int q = 0; q < 2; q++) restart_queue(1, q);
    add_copy(1, 0, DIR_H2D, 1024);
    add_copy(1, 1, DIR_D2H, 256);
    ring_doorbell(1, 0);
    ring_doorbell(1, 1);
    wait_records(40_000);
    wait_messages(5000);
    expect_messages(1, 1, 2, "f1 after its restart");
    check_all();
    check_log_fields();
    expect_fault_bits(2, 0, "beside f1's clear");
  endtask

  // Read quota minimums beside a function whose reads never return

  // f10 takes most of both minimums, so the shared pool holds 20 tags and 40 lines, which f1's
  // reads hold until they time out
  localparam int StuckTimeoutTicks = 128;
  localparam int StuckBytes = 65536;
  localparam int ReserveFunc = 10;
  localparam int ReserveTags = 70;
  localparam int ReserveLines = 480;
  localparam int StuckPoolLines = 1024 - 63 * 8 - ReserveLines;
  localparam int KeptCopyBytes = 4096;
  localparam int KeptCopyCount = 2;

  task automatic test_quota_min_beside_stuck_reads();
    int others[$] = '{2, 3, 4};
    addr_t iova;
    addr_t pa;
    longint unsigned first_read;
    longint unsigned timeout_floor;
    longint unsigned last_other = 0;
    int index;
    set_budget(300_000);
    init_dut();
    faults_seen.delete();
    fault_cases.delete();
    fork
      watch_data_reads();
    join_none
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), StuckTimeoutTicks, 4);
    set_quotas(ReserveFunc, ReserveTags, 216, ReserveLines, 1024);
    expect_overcommit(0);
    for (int f = 1; f <= 4; f++) bring_up(f, 1, 0, 1);

    // Post f1's copy with every read dropped, and let it fill the pool
    iova = host_alloc(1, StuckBytes, 512);
    pa = host_pa(1, iova, 0);
    fill_source(1, DIR_H2D, iova, 0, StuckBytes);
    host_inject(pa, StuckBytes, HE_DROP);
    post_copy(1, 0, DIR_H2D, iova, dev_alloc(1, StuckBytes, 512), StuckBytes, 1,
              int'(ST_TIMEOUT));
    expect_log(1, 0, FK_CPL_TIMEOUT, AnyAddr);
    expect_log(1, 0, FK_QUEUE_HALT, 0);
    index = bsp_tb_top.u_host.read_log.size();
    ring_doorbell(1, 0);
    wait_cycles(3000);
    index = find_read(index, 1, int'(FirstDataTag), int'(NumTag), pa, pa + StuckBytes);
    if (index < 0) begin
      tb_error("f1's copy issued no read");
      return;
    end
    first_read = bsp_tb_top.u_host.read_log[index].cycle;
    timeout_floor = first_read + 256 * longint'(StuckTimeoutTicks);
    tb_note($sformatf("f1 holds %0d lines and %0d reads, first accepted at %0d",
                      peak_of(line_peak, 1), peak_of(read_peak, 1), first_read));
    if (peak_of(line_peak, 1) < StuckPoolLines)
      tb_error($sformatf("f1 took only %0d lines, so the pool of %0d was not used up",
                         peak_of(line_peak, 1), StuckPoolLines));

    // Copy on f2 and f3 from their minimums, and on f4 toward the host
    for (int n = 0; n < KeptCopyCount; n++) begin
      add_copy(2, 0, DIR_H2D, KeptCopyBytes, 64, 64, 0, 0, n == KeptCopyCount - 1);
      add_copy(3, 0, DIR_H2D, KeptCopyBytes, 64, 64, 32, 0, n == KeptCopyCount - 1);
      add_copy(4, 0, DIR_D2H, KeptCopyBytes, 64, 64, 0, 0, n == KeptCopyCount - 1);
    end
    for (int f = 2; f <= 4; f++) ring_doorbell(f, 0);
    wait_functions(others, timeout_floor - cycle);
    foreach (others[i]) begin
      int window = -1;
      foreach (dev_windows[w]) if (dev_windows[w].func == others[i]) window = w;
      tb_note($sformatf("f%0d: %0d records missing, last completion %0d, %0d bytes written to its aperture",
                        others[i], missing_of(others[i]),
                        bsp_tb_top.u_host.last_completion(others[i]),
                        window < 0 ? 0 : dev_windows[window].write_bytes));
      foreach (record_log[r])
        if (record_log[r].func == others[i] && record_log[r].cycle > last_other)
          last_other = record_log[r].cycle;
      if (missing_of(others[i]) > 0) last_other = cycle;
    end
    tb_note($sformatf("measure: others_done_before_stuck_timeout_cycles %0d (target > 0)",
                      longint'(timeout_floor) - longint'(last_other)));
    if (peak_of(line_peak, 1) > 8 + StuckPoolLines)
      tb_error($sformatf("f1 held %0d lines, above its MIN and the pool", peak_of(line_peak, 1)));
    foreach (others[i])
      if (others[i] != 4 && peak_of(line_peak, others[i]) == 0)
        tb_error($sformatf("f%0d issued no data read", others[i]));

    // Let f1 time out and halt
    wait_records(4 * 256 * StuckTimeoutTicks);
    wait_cycles(256 * StuckTimeoutTicks + 1000);
    expect_halt(1, 0, ST_TIMEOUT);
    clear_host_errors();
    check_all();
    check_log_fields();
    for (int f = 2; f <= 4; f++) expect_fault_bits(f, 0, "beside f1's stuck reads");
  endtask

  `BSP_TEST("test_cpl_other_function_tag", test_cpl_other_function_tag)
  `BSP_TEST("test_vf_removal_scrub_isolated", test_vf_removal_scrub_isolated)
  `BSP_TEST("test_flr_scrub_isolated", test_flr_scrub_isolated)
  `BSP_TEST("test_inv_other_function_untouched", test_inv_other_function_untouched)
  `BSP_TEST("test_bme_clear_pending_kept", test_bme_clear_pending_kept)
  `BSP_TEST("test_quota_min_beside_stuck_reads", test_quota_min_beside_stuck_reads)
