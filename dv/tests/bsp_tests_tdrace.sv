// Overlapping teardowns

  localparam int TdraceVfs = 20;
  localparam int TdraceQueues = 16;
  localparam int TdraceTargets = 8;
  localparam int TdraceFirst = 2;
  localparam int TdraceKept = 12;
  localparam int TdraceSlowLatency = 1500;
  localparam int TdraceSpread = 600;
  localparam int TdraceToggleQueues = 4;

  int tdrace_pending;
  int tdrace_open[int];
  longint unsigned tdrace_event_at[int];
  longint unsigned tdrace_wait_before[int];
  longint unsigned tdrace_open_at[int];
  bit tdrace_popping;

  // Cycles from the first teardown event of a target to the second
  function automatic int tdrace_delay(int index);
    case (index)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 3;
      4: return 8;
      5: return 40;
      6: return 200;
      default: return 600;
    endcase
  endfunction

  // Clear bus mastering, and request the FLR delay cycles after the clear. Both changes are made
  // right after rising edges by this one process, because a task that waits for its own edge
  // cannot place them in the same cycle.
  task automatic clear_then_flr(input int func, input int stagger, input int delay);
    wait_cycles(stagger);
    @(posedge bsp_tb_top.clk);
    bsp_tb_top.u_sb.set_bme_now(func, 0);
    tb_note($sformatf("f%0d bus mastering cleared", func));
    repeat (delay) @(posedge bsp_tb_top.clk);
    tdrace_open[func] = bsp_tb_top.u_host.open_reads(func);
    tb_note($sformatf("f%0d FLR requested", func));
    bsp_tb_top.u_sb.flr_now(func);
    tdrace_pending--;
  endtask

  // Request the FLR, and clear bus mastering delay cycles after the request
  task automatic flr_then_clear(input int func, input int delay);
    @(posedge bsp_tb_top.clk);
    if (delay == 0) begin
      bsp_tb_top.u_sb.set_bme_now(func, 0);
      tb_note($sformatf("f%0d FLR requested and bus mastering cleared", func));
      tdrace_open[func] = bsp_tb_top.u_host.open_reads(func);
      bsp_tb_top.u_sb.flr_now(func);
    end else begin
      tb_note($sformatf("f%0d FLR requested", func));
      bsp_tb_top.u_sb.flr_now(func);
      repeat (delay - 1) @(posedge bsp_tb_top.clk);
      tdrace_open[func] = bsp_tb_top.u_host.open_reads(func);
      bsp_tb_top.u_sb.set_bme_now(func, 0);
      tb_note($sformatf("f%0d bus mastering cleared", func));
    end
    tdrace_pending--;
  endtask

  // Clear bus mastering or request the FLR after a wait
  task automatic later_teardown(input int func, input int cycles, input bit use_flr);
    wait_cycles(cycles);
    if (use_flr) begin
      tb_note($sformatf("f%0d FLR requested", func));
      bsp_tb_top.u_sb.flr(func);
    end else begin
      tb_note($sformatf("f%0d bus mastering cleared", func));
      bsp_tb_top.u_sb.set_bme(func, 0);
    end
    tdrace_pending--;
  endtask

  // Lower NumVFs after a wait
  task automatic later_removal(input int first_removed, input int cycles);
    wait_cycles(cycles);
    for (int f = first_removed; f <= TdraceVfs; f++)
      tdrace_open[f] = bsp_tb_top.u_host.open_reads(f);
    tb_note($sformatf("NumVFs %0d to %0d", TdraceVfs, first_removed - 1));
    bsp_tb_top.u_sb.set_vfs(1, first_removed - 1);
    tdrace_pending--;
  endtask

  // Start a later teardown of each of the eight VFs from first_target on, tdrace_delay cycles
  // from now, or that many cycles before TdraceSpread when ahead is set
  task automatic fork_later_teardowns(input int first_target, input bit ahead, input bit use_flr);
    for (int i = 0; i < TdraceTargets; i++) begin
      automatic int func = first_target + i;
      automatic int cycles = ahead ? TdraceSpread - tdrace_delay(i) : tdrace_delay(i);
      fork
        later_teardown(func, cycles, use_flr);
      join_none
    end
  endtask

  // Request the FLR twice, the second time while the first drains
  task automatic flr_twice(input int func, input int gap);
    bsp_tb_top.u_sb.flr(func);
    tdrace_event_at[func] = bsp_tb_top.u_sb.flr_request_log[func][0];
    wait_cycles(gap);
    tdrace_open[func] = bsp_tb_top.u_host.open_reads(func);
    if (bsp_tb_top.u_sb.flr_done_count(func) != 0)
      tb_error($sformatf("f%0d FLR done before the second request, so it cannot join", func));

    // The watch counts AXI waits from the latest request, so keep those before it
    tdrace_wait_before[func] = flr_wait.exists(func) ? flr_wait[func] : 0;
    bsp_tb_top.u_sb.flr(func);
    tdrace_pending--;
  endtask

  // Post one copy each way on a queue of a VF
  function automatic void tdrace_post(int func, int queue);
    add_copy(func, queue, DIR_H2D, 2048 + rng.below(4096), 1, 1, rng.below(64), rng.below(64), 0);
    add_copy(func, queue, DIR_D2H, 2048 + rng.below(4096), 1, 1, rng.below(64), rng.below(64), 1);
  endfunction

  // After reset the PF and VFs 1 to 20 copy both ways on every queue. The targets' data reads are
  // answered late, so that their teardowns drain for a while.
  task automatic tdrace_start(input longint unsigned budget, input int first_target,
                              input int last_target, input int queue_count = TdraceQueues);
    longint unsigned stop;
    longint unsigned rung_at;
    int started;
    int count = last_target - first_target + 1;
    set_budget(budget);
    init_dut();
    flr_watch_on();
    for (int f = first_target; f <= last_target; f++)
      bsp_tb_top.u_host.range_latency(func_pa(f) + 64'h0400_0000, DataSpan,
                                      TdraceSlowLatency);
    bring_up(0, 2, 1);
    for (int f = 1; f <= TdraceVfs; f++) bring_up(f, queue_count, 1, f % 3 == 0, 5);

    // Four data tags at most keep each target reading through the whole window
    for (int f = first_target; f <= last_target; f++)
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfTagQuotaReg)), longint'(bsp_dpi_tag_quota(2, 4)),
                4);
    tb_note($sformatf("PF and %0d VFs up with %0d queues each", TdraceVfs, queue_count));

    // Post and ring every queue
    for (int n = 0; n < 3; n++) begin
      add_copy(0, 0, DIR_H2D, 16384, 64, 64, 0, 0, n == 2);
      add_copy(0, 1, DIR_D2H, 16384, 64, 64, 0, 0, n == 2);
    end
    for (int f = 1; f <= TdraceVfs; f++)
      for (int q = 0; q < queue_count; q++) tdrace_post(f, q);
    rung_at = cycle;
    for (int q = 0; q < 2; q++) ring_doorbell(0, q);
    for (int f = 1; f <= TdraceVfs; f++)
      for (int q = 0; q < queue_count; q++) ring_doorbell(f, q);

    // Wait until every target has data reads open
    stop = cycle + 80_000;
    do begin
      wait_cycles(32);
      started = 0;
      for (int f = first_target; f <= last_target; f++)
        if (bsp_tb_top.u_host.open_reads(f) > 0 && bsp_tb_top.u_host.read_total.exists(f))
          started++;
    end while (started < count && cycle < stop);
    tb_note($sformatf("%0d of %0d targets reading, %0d cycles after the doorbells", started, count,
                      cycle - rung_at));
    if (started < count) tb_error("not every target had reads open, so the stimulus missed");
  endtask

  // Forget a scrubbed VF's copies and change their cookies, because its queues start again at
  // ring position 0 and the new copies reuse the cookies
  function automatic void tdrace_forget(int func);
    forget_function(func);
    foreach (copies[i]) if (copies[i].func == func) copies[i].cookie[19:16] = 4'h0;
  endfunction

  // Set a scrubbed VF up again on every queue and copy both ways once more
  task automatic tdrace_rerun(input int func, input int queue_count = TdraceQueues);
    setup_vector(func, 0);
    for (int q = 0; q < queue_count; q++) begin
      setup_queue(func, q, 5, 0);
      tdrace_post(func, q);
      ring_doorbell(func, q);
    end
  endtask

  // Poll FN_INFO until the function answers MMIO again
  task automatic wait_mmio_open(input int func, input longint unsigned limit, input string what);
    longint unsigned data;
    longint unsigned start = cycle;
    longint unsigned stop = cycle + limit;
    int status;
    do begin
      reg_read(func, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, data, status);
      if (status != StatusOk) wait_cycles(8);
    end while (status != StatusOk && cycle < stop);
    if (status != StatusOk)
      tb_error($sformatf("f%0d %s: MMIO still refused %0d cycles later", func, what, limit));
    else
      tb_note($sformatf("f%0d %s: MMIO answered after %0d cycles", func, what, cycle - start));
  endtask

  // Queue registers, MSI-X entry 0, the PBA and the fault status read their reset values
  task automatic expect_reset_state(input int func, input int queue_count, input string what);
    longint unsigned data;
    longint unsigned reset_word[4] = '{64'h0, 64'h0, 64'h30, 64'h0};
    string names[4] = '{"QR_DESC_BASE", "QR_CPL_BASE", "QR_CTRL and QR_STATUS",
                        "QR_HEAD and QR_TAIL"};
    int status;
    int wrong = 0;

    // Queue registers in four 8-byte words each
    for (int q = 0; q < queue_count; q++)
      for (int w = 0; w < 4; w++) begin
        reg_read(func, 0, int'(bsp_dpi_queue_reg(q, QDescBase)) + 8 * w, 8, data, status);
        if (status != StatusOk || data != reset_word[w]) begin
          wrong++;
          tb_error($sformatf("f%0d q%0d %s: %s %h (status %0d), expected %h", func, q, what,
                             names[w], data, status, reset_word[w]));
        end
      end

    // MSI-X entry 0 and the pending bits
    reg_read(func, 0, int'(bsp_dpi_msix_reg(0, MsixAddrLo)), 8, data, status);
    if (status != StatusOk || data != 0) begin
      wrong++;
      tb_error($sformatf("f%0d %s: MSI-X entry 0 address %h", func, what, data));
    end
    reg_read(func, 0, int'(bsp_dpi_msix_reg(0, MsixData)), 8, data, status);
    if (status != StatusOk || data != 64'h1_0000_0000) begin
      wrong++;
      tb_error($sformatf("f%0d %s: MSI-X entry 0 data and control %h, expected masked", func,
                         what, data));
    end
    reg_read(func, 0, int'(bsp_dpi_msix_pba()), 8, data, status);
    if (status != StatusOk || data != 0) begin
      wrong++;
      tb_error($sformatf("f%0d %s: PBA %h", func, what, data));
    end

    // Fault status in both places
    reg_read(func, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, data, status);
    if (status != StatusOk || (data & FaultBits) != 0) begin
      wrong++;
      tb_error($sformatf("f%0d %s: FN_FAULT %h, FK_QUEUE_HALT %0s", func, what, data,
                         (32'(data) & bsp_dpi_fault_bit(int'(FK_QUEUE_HALT))) != 0 ?
                         "set" : "clear"));
    end
    reg_read(0, 1, int'(bsp_dpi_mg_func(func, MfFaultReg)), 4, data, status);
    if (status != StatusOk || (data & FaultBits) != 0) begin
      wrong++;
      tb_error($sformatf("f%0d %s: MF_FAULT %h", func, what, data));
    end
    tb_note($sformatf("f%0d %s: %0d registers away from their reset values", func, what, wrong));
  endtask

  // Wait for MMIO, expect reset values, and forget the VF's copies
  task automatic expect_torn_down(input int func, input int queue_count,
                                  input longint unsigned open_limit, input string what);
    wait_mmio_open(func, open_limit, what);
    expect_reset_state(func, queue_count, what);
    tdrace_forget(func);
  endtask

  // Answer every read at the usual latency and lift the targets' tag cap
  task automatic tdrace_release(input int first_target, input int last_target);
    bsp_tb_top.u_host.latency_ranges.delete();
    for (int f = first_target; f <= last_target; f++)
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfTagQuotaReg)),
                longint'(bsp_dpi_tag_quota(2, 216)), 4);
  endtask

  // Check each target once its teardown is over, then run it again from reset values
  task automatic tdrace_recover(input int first_target, input int last_target,
                                input longint unsigned open_limit, input string what);
    for (int f = first_target; f <= last_target; f++)
      expect_torn_down(f, TdraceQueues, open_limit, what);
    tdrace_release(first_target, last_target);
    for (int f = first_target; f <= last_target; f++) bsp_tb_top.u_sb.set_bme(f, 1);
    wait_cycles(16);
    for (int f = first_target; f <= last_target; f++) tdrace_rerun(f);
    wait_records(400_000);
    for (int f = first_target; f <= last_target; f++)
      expect_fault_bits(f, 0, "after copying again");
  endtask

  // Wait until no target has a read without completions, then for the end of the drain
  task automatic wait_targets_quiet(input int first_target, input int last_target);
    longint unsigned stop = cycle + 200_000;
    int busy;
    do begin
      wait_cycles(16);
      busy = 0;
      for (int f = first_target; f <= last_target; f++)
        if (bsp_tb_top.u_host.open_reads(f) > 0) busy++;
    end while (busy > 0 && cycle < stop);
    if (busy > 0) tb_error($sformatf("%0d targets still have reads open", busy));
    wait_cycles(int'(FlrDoneLimit) + 2000);
  endtask

  // A bus-master clear and an FLR of eight VFs 0 to 600 cycles apart, the clear first unless
  // flr_first is set
  task automatic paired_teardowns(input bit flr_first);
    int last = TdraceFirst + TdraceTargets - 1;
    tdrace_start(2_000_000, TdraceFirst, last);

    // Clear each target on its own edge, because bits of sb_bme_i written from concurrent calls
    // at one edge can overwrite each other. FLRs that come first all land in one cycle.
    tdrace_pending = TdraceTargets;
    for (int i = 0; i < TdraceTargets; i++) begin
      automatic int func = TdraceFirst + i;
      automatic int delay = tdrace_delay(i);
      automatic int stagger = i;
      fork
        if (flr_first) flr_then_clear(func, delay);
        else clear_then_flr(func, stagger, delay);
      join_none
    end
    while (tdrace_pending > 0) wait_cycles(1);
    for (int i = 0; i < TdraceTargets; i++)
      tb_note($sformatf("f%0d: %s %0d cycles after its %s, %0d reads open then", TdraceFirst + i,
                        teardown_name(!flr_first), tdrace_delay(i), teardown_name(flr_first),
                        tdrace_open[TdraceFirst + i]));

    // Each FLR done in its bound, then scrubbed state and copies once bus mastering is back. A
    // clear that comes after FLR done starts a teardown of its own, so MMIO may wait for it.
    for (int f = TdraceFirst; f <= last; f++) flr_check(f);
    tdrace_recover(TdraceFirst, last, flr_first ? 2 * int'(FlrDoneLimit) : int'(FlrDoneLimit),
                   "after FLR done");
    check_all();
    flr_final();
  endtask

  task automatic test_flr_during_bme_clear();
    paired_teardowns(0);
  endtask

  task automatic test_bme_clear_during_flr();
    paired_teardowns(1);
  endtask

  // Let every drain end, then bring the removed VFs back and copy again
  task automatic rejoin_removed();
    wait_targets_quiet(TdraceKept + 1, TdraceVfs);
    tb_note($sformatf("NumVFs %0d to %0d", TdraceKept, TdraceVfs));
    bsp_tb_top.u_sb.set_vfs(1, TdraceVfs);
    wait_cycles(16);
    tdrace_recover(TdraceKept + 1, TdraceVfs, 200, "after joining again");
    check_all();
    flr_final();
  endtask

  // Tear down the top eight VFs 0 to 600 cycles before NumVFs drops below them, then bring them back
  task automatic removal_after_teardowns(bit flr, string what);
    tdrace_start(2_000_000, TdraceKept + 1, TdraceVfs);

    // The teardowns on edges of their own, the removal on the last of them
    tdrace_pending = TdraceTargets + 1;
    fork_later_teardowns(TdraceKept + 1, 1, flr);
    fork
      later_removal(TdraceKept + 1, TdraceSpread);
    join_none
    while (tdrace_pending > 0) wait_cycles(1);
    for (int i = 0; i < TdraceTargets; i++)
      tb_note($sformatf("f%0d: removed %0d cycles after its %s, %0d reads open then",
                        TdraceKept + 1 + i, tdrace_delay(i), what, tdrace_open[TdraceKept + 1 + i]));

    // Every FLR still gets its done
    if (flr) for (int f = TdraceKept + 1; f <= TdraceVfs; f++) flr_check(f);

    // Bring the VFs back once their drains end
    rejoin_removed();
  endtask

  task automatic test_vf_removal_during_bme_clear();
    removal_after_teardowns(0, "bus-master clear");
  endtask

  task automatic test_vf_removal_during_flr();
    removal_after_teardowns(1, "FLR");
  endtask

  // NumVFs drops below the top eight VFs, and each gets an FLR 0 to 600 cycles later while its
  // removal drains
  task automatic test_flr_during_vf_removal();
    tdrace_start(2_000_000, TdraceKept + 1, TdraceVfs);
    tdrace_pending = TdraceTargets + 1;
    fork
      later_removal(TdraceKept + 1, 0);
    join_none
    fork_later_teardowns(TdraceKept + 1, 0, 1);
    while (tdrace_pending > 0) wait_cycles(1);

    // A VF that is not enabled still gets its FLR done
    for (int f = TdraceKept + 1; f <= TdraceVfs; f++) flr_check(f);
    rejoin_removed();
  endtask

  // Teardowns of other VFs while function invalidations of f1 fill the command queue and wait on
  // f1's dropped read
  task automatic test_teardowns_with_inv_queue_full();
    int timeout = 64;
    int commands = 0;
    addr_t iova;
    longint unsigned data;
    longint unsigned stop;
    int status;
    set_budget(600_000);
    init_dut();
    flr_watch_on();
    flr_timeout_ticks = timeout;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), longint'(timeout), 4);
    bring_up(0, 1, 1);
    bring_up(1, 1, 1);
    for (int f = 2; f <= 5; f++) begin
      bsp_tb_top.u_host.range_latency(func_pa(f) + 64'h0400_0000, DataSpan, TdraceSlowLatency);
      bring_up(f, 2, 1, f == 3, 5);
    end

    // One f1 read that is never answered
    iova = host_alloc(1, 512, 512);
    fill_source(1, DIR_H2D, iova, 0, 512);
    host_inject(host_pa(1, iova, 0), 512, HE_DROP);
    post_copy(1, 0, DIR_H2D, iova, dev_alloc(1, 512, 512), 512, 0, int'(ST_TIMEOUT));
    ring_doorbell(1, 0);
    stop = cycle + 20_000;
    while (!bsp_tb_top.u_host.timeout_log.exists(1) && cycle < stop) wait_cycles(8);

    // Copies on the others, then the queue of commands filled
    for (int f = 2; f <= 5; f++) begin
      for (int q = 0; q < 2; q++) begin
        tdrace_post(f, q);
        ring_doorbell(f, q);
      end
    end
    // A command being run may have left its place, so write until no credit is left
    do begin
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                longint'(bsp_dpi_inv_cmd(InvScopeFunc, 1, 0)), 4);
      commands++;
      read_inv_status(data);
    end while (data[3:0] != 0 && commands < 12);
    tb_note($sformatf("invalidation status %h with %0d commands for f1 written", data, commands));
    if (data[3:0] != 0) tb_error($sformatf("%0d credits left, so the queue is not full", data[3:0]));
    stop = cycle + 40_000;
    while (cycle < stop && !(bsp_tb_top.u_host.open_reads(2) > 0 &&
                             bsp_tb_top.u_host.open_reads(3) > 0 &&
                             bsp_tb_top.u_host.open_reads(5) > 0))
      wait_cycles(8);

    // FLR of f2 and removal of f5 together, then a bus-master clear of f3
    tb_note($sformatf("f2, f3 and f5 with %0d, %0d and %0d reads open",
                      bsp_tb_top.u_host.open_reads(2), bsp_tb_top.u_host.open_reads(3),
                      bsp_tb_top.u_host.open_reads(5)));
    fork
      bsp_tb_top.u_sb.flr(2);
      bsp_tb_top.u_sb.set_vfs(1, 4);
    join
    bme_clear_check(3);
    flr_check(2, 20_000);
    read_inv_status(data);
    tb_note($sformatf("invalidation status %h after the teardowns", data));
    if (data[15:8] != 0) tb_error("f1's commands completed while its read was still out");

    // f1's read times out, and its commands complete
    stop = cycle + (timeout + 4) * 256 + 20_000;
    do begin
      wait_cycles(256);
      read_inv_status(data);
    end while (int'(data[15:8]) != commands && cycle < stop);
    tb_note($sformatf("invalidation status %h after f1's timeout", data));
    if (int'(data[15:8]) != commands || data[3:0] != 8)
      tb_error($sformatf("invalidation status %h, expected DONE %0d and 8 credits", data,
                         commands));

    // Bring the three back and copy again
    wait_targets_quiet(2, 5);
    bsp_tb_top.u_sb.set_vfs(1, 5);
    wait_cycles(16);
    clear_host_errors();
    tdrace_release(2, 5);
    for (int f = 2; f <= 5; f += 3) begin
      expect_torn_down(f, 2, 200, "after its teardown");
      tdrace_rerun(f, 2);
    end
    expect_halt(3, 0, ST_GATE_DROP);
    bsp_tb_top.u_sb.set_bme(3, 1);
    wait_cycles(16);
    for (int q = 0; q < 2; q++) restart_queue(3, q);
    wait_records(200_000);
    check_all();
    flr_final();
  endtask

  // Poll FN_INFO from the rejoin on, and note the first cycle that MMIO is answered
  task automatic poll_until_open(input int func, input longint unsigned limit);
    longint unsigned data;
    longint unsigned stop = cycle + limit;
    int status;
    do begin
      reg_read(func, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, data, status);
      if (status != StatusOk) wait_cycles(4);
    end while (status != StatusOk && cycle < stop);
    tdrace_open_at[func] = (status == StatusOk) ? cycle : 0;
    tdrace_pending--;
  endtask

  // NumVFs drops below the top eight VFs and comes back 40 cycles later, while their reads still
  // drain. MMIO stays refused and no request of them reaches RQ until each drain is over.
  task automatic test_vf_rejoin_during_removal_drain();
    longint unsigned removed_at;
    longint unsigned rejoined_at;
    tdrace_start(2_000_000, TdraceKept + 1, TdraceVfs);
    for (int f = TdraceKept + 1; f <= TdraceVfs; f++)
      tdrace_open[f] = bsp_tb_top.u_host.open_reads(f);
    tb_note($sformatf("NumVFs %0d to %0d", TdraceVfs, TdraceKept));
    bsp_tb_top.u_sb.set_vfs(1, TdraceKept);
    removed_at = cycle;
    wait_cycles(40);
    tb_note($sformatf("NumVFs %0d to %0d", TdraceKept, TdraceVfs));
    bsp_tb_top.u_sb.set_vfs(1, TdraceVfs);
    rejoined_at = cycle;

    // Poll every rejoined VF at once
    tdrace_pending = TdraceTargets;
    for (int f = TdraceKept + 1; f <= TdraceVfs; f++) begin
      automatic int func = f;
      fork
        poll_until_open(func, 20_000);
      join_none
    end
    while (tdrace_pending > 0) wait_cycles(1);

    // Each opens only after its last completion, and within the teardown bound of it and the
    // polling interval
    for (int f = TdraceKept + 1; f <= TdraceVfs; f++) begin
      longint unsigned last = bsp_tb_top.u_host.last_completion(f);
      longint unsigned from = (last > removed_at) ? last : removed_at;
      longint unsigned requested = bsp_tb_top.u_host.request_cycle.exists(f) ?
          bsp_tb_top.u_host.request_cycle[f] : 0;
      tb_note($sformatf("f%0d: %0d reads open at the removal, last completion %0d, MMIO open at %0d, last request %0d",
                        f, tdrace_open[f], last, tdrace_open_at[f], requested));
      if (tdrace_open_at[f] == 0) begin
        tb_error($sformatf("f%0d never answered MMIO after rejoining", f));
        continue;
      end
      tb_note($sformatf("measure: rejoin_mmio_open_cycles_f%0d %0d (target <= %0d)", f,
                        longint'(tdrace_open_at[f]) - longint'(from), FlrDoneLimit));
      if (tdrace_open_at[f] < last)
        tb_error($sformatf("f%0d answered MMIO at %0d, before its drain ended at %0d", f,
                           tdrace_open_at[f], last));
      if (tdrace_open_at[f] > from + FlrDoneLimit + 128)
        tb_error($sformatf("f%0d answered MMIO only %0d cycles after its drain ended", f,
                           tdrace_open_at[f] - from));
      if (requested > removed_at + FlrIssueSlack)
        tb_error($sformatf("f%0d request header accepted on RQ at %0d, during its drain", f,
                           requested));
    end

    // Reset values, then copies again
    wait_cycles(int'(FlrDoneLimit));
    tdrace_recover(TdraceKept + 1, TdraceVfs, 200, "after joining again");
    check_all();
    flr_final();
  endtask

  // Pop the fault log until told to stop
  task automatic tdrace_pop_log();
    bit valid;
    fault_entry_t entry;
    while (tdrace_popping) begin
      pop_fault(valid, entry);
      if (!valid) wait_cycles(16);
    end
  endtask

  task automatic set_bme_noted(input int func, input bit value);
    bsp_tb_top.u_sb.set_bme(func, value);
    if (value) tb_note($sformatf("f%0d bus mastering set, sampled at the next edge", func));
    else tb_note($sformatf("f%0d bus mastering cleared, sampled at the next edge", func));
  endtask

  function automatic int halts_logged(int func, int queue);
    int count = 0;
    foreach (log_entries[i])
      if (log_entries[i].func == func && log_entries[i].queue == queue &&
          log_entries[i].kind == int'(FK_QUEUE_HALT))
        count++;
    return count;
  endfunction

  // Bus mastering set again and cleared again while the first clear's teardown drains
  task automatic test_bme_toggle_during_drain();
    int first = 2;
    int last = 4;
    longint unsigned overflow;
    int status;
    tdrace_start(1_500_000, first, last, TdraceToggleQueues);
    log_entries.delete();
    tdrace_popping = 1;
    fork
      tdrace_pop_log();
    join_none

    // f2 low, high 100 cycles later, low again 100 after that. f3 low, high 60 later. f4 low
    // for a single cycle, then low again 300 cycles later.
    fork
      begin
        set_bme_noted(2, 0);
        wait_cycles(99);
        set_bme_noted(2, 1);
        wait_cycles(99);
        set_bme_noted(2, 0);
      end
      begin
        wait_cycles(1);
        set_bme_noted(3, 0);
        wait_cycles(59);
        set_bme_noted(3, 1);
      end
      begin
        wait_cycles(2);
        set_bme_noted(4, 0);
        set_bme_noted(4, 1);
        wait_cycles(299);
        set_bme_noted(4, 0);
      end
    join
    for (int f = first; f <= last; f++)
      tb_note($sformatf("f%0d: %0d reads open after its last change", f,
                        bsp_tb_top.u_host.open_reads(f)));

    // Let the drains end, then stop popping and empty the log
    wait_targets_quiet(first, last);
    tdrace_popping = 0;
    wait_cycles(200);
    drain_fault_log();
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, overflow, status);
    if (overflow != 0)
      tb_error($sformatf("%0d faults lost to a full log, so the halts cannot be counted",
                         overflow));

    // One halt per queue, each queue halted with ST_GATE_DROP
    for (int f = first; f <= last; f++) begin
      if (f != 3) bsp_tb_top.u_sb.set_bme(f, 1);
      wait_mmio_open(f, 2 * int'(FlrDoneLimit), "after its drain");
      for (int q = 0; q < TdraceToggleQueues; q++) begin
        int halts = halts_logged(f, q);
        tb_note($sformatf("f%0d q%0d: %0d FK_QUEUE_HALT in the log", f, q, halts));
        if (halts != 1)
          tb_error($sformatf("f%0d q%0d: %0d FK_QUEUE_HALT entries, expected one", f, q, halts));
        expect_halt(f, q, ST_GATE_DROP);
      end
    end
    model_fault_check();

    // Restart and finish every copy
    tdrace_release(first, last);
    for (int f = first; f <= last; f++)
      for (int q = 0; q < TdraceToggleQueues; q++) restart_queue(f, q);
    wait_records(400_000);
    check_all();
  endtask

  // Cycles from the first FLR request of a VF to its second
  function automatic int join_delay(int func);
    case (func)
      2: return 2;
      3: return 40;
      default: return 300;
    endcase
  endfunction

  // A second FLR request of a VF while its first FLR drains joins it
  task automatic test_flr_joined_during_drain();
    int first = 2;
    int last = 4;
    tdrace_start(1_500_000, first, last, TdraceToggleQueues);

    // FLR of each, then the second rising edge
    tdrace_pending = last - first + 1;
    for (int f = first; f <= last; f++) begin
      automatic int func = f;
      automatic int gap = join_delay(f);
      fork
        flr_twice(func, gap);
      join_none
    end
    while (tdrace_pending > 0) wait_cycles(1);

    // One done for both requests
    for (int f = first; f <= last; f++) begin
      flr_check(f);
      wait_cycles(2000);
      tb_note($sformatf("f%0d: second request %0d cycles after the first, %0d reads open then",
                        f, join_delay(f), tdrace_open[f]));
      if (flr_results.exists(f)) begin
        longint unsigned from = tdrace_event_at[f];
        longint late;
        if (flr_results[f].last_completion > from) from = flr_results[f].last_completion;
        late = longint'(flr_results[f].done_at) - longint'(from) -
               longint'(flr_results[f].axi_wait + tdrace_wait_before[f]);
        tb_note($sformatf("measure: joined_flr_done_from_first_request_f%0d %0d (target <= %0d)",
                          f, late, FlrDoneLimit));
        if (late > longint'(FlrDoneLimit))
          tb_error($sformatf("f%0d joined FLR done %0d cycles after the later of its first request and its last completion",
                             f, late));
      end
      if (bsp_tb_top.u_sb.flr_done_count(f) != 1)
        tb_error($sformatf("f%0d: %0d FLR done pulses for two joined requests", f,
                           bsp_tb_top.u_sb.flr_done_count(f)));
    end

    // Scrubbed, and copies run again
    tdrace_release(first, last);
    for (int f = first; f <= last; f++) begin
      expect_torn_down(f, TdraceToggleQueues, 200, "after FLR done");
      tdrace_rerun(f, TdraceToggleQueues);
    end
    wait_records(400_000);
    check_all();
  endtask

  // Requests written around the start of a teardown
  localparam int EdgeInvalidate = 0;
  localparam int EdgeUnmask = 1;
  localparam int EdgeRestart = 2;
  localparam int EdgeInvVector = 15;
  localparam int EdgeQuietLimit = 40_000;

  int edge_flr_funcs[$];
  int edge_bme_funcs[$];
  int edge_unmask_funcs[$];
  bit edge_refused[int];

  function automatic string edge_kind_name(int kind);
    case (kind)
      EdgeInvalidate: return "function invalidation";
      EdgeUnmask: return "unmask of a pending vector";
      default: return "RESTART of a halted queue";
    endcase
  endfunction

  function automatic string teardown_name(bit use_flr);
    if (use_flr) return "FLR";
    return "bus-master clear";
  endfunction

  function automatic string order_name(bit earlier);
    if (earlier) return "before the teardown";
    return "after its start";
  endfunction

  function automatic int edge_log_count(int func, int queue, fault_kind_e kind);
    int count = 0;
    foreach (log_entries[i])
      if (log_entries[i].func == func && (queue < 0 || log_entries[i].queue == queue) &&
          log_entries[i].kind == int'(kind))
        count++;
    return count;
  endfunction

  task automatic wait_copy(input int index, input longint unsigned limit);
    longint unsigned stop = cycle + limit;
    while (!copies[index].recorded && cycle < stop) wait_cycles(8);
    if (!copies[index].recorded)
      tb_error($sformatf("f%0d q%0d cookie %h: no record after %0d cycles", copies[index].func,
                         copies[index].queue, copies[index].cookie, limit));
  endtask

  // Bring a VF up, make the state that the request acts on, and start a slow copy on queue 1 so
  // that the teardown drains
  task automatic edge_prepare(input int func, input int kind);
    longint unsigned stop;
    longint unsigned data;
    int status;
    addr_t iova;
    bsp_tb_top.u_host.range_latency(func_pa(func) + 64'h0400_0000 + 64'h10_0000, 64'h10_0000,
                                    TdraceSlowLatency);
    bring_up(func, 2, 1);

    // A pending bit on vector 0
    if (kind == EdgeUnmask) begin
      set_vector_mask(func, 0, 1);
      add_copy(func, 0, DIR_D2H, 256);
      ring_doorbell(func, 0);
      wait_copy(copies.size() - 1, 20_000);
      wait_cycles(100);
      expect_pba(func, 1, $sformatf("f%0d PBA before the unmask", func));
    end

    // Queue 0 halted on a UR, with a second descriptor discarded and BUSY clear
    if (kind == EdgeRestart) begin
      iova = host_alloc(func, 1024);
      fill_source(func, DIR_H2D, iova, 0, 1024);
      host_inject(host_pa(func, iova + 512, 0), 64, HE_UR);
      post_copy(func, 0, DIR_H2D, iova, dev_alloc(func, 1024), 1024, 1, int'(ST_CPL_UR));
      add_copy(func, 0, DIR_H2D, 2048);
      ring_doorbell(func, 0);
      wait_copy(copies.size() - 2, 20_000);
      stop = cycle + 20_000;
      do begin
        wait_cycles(32);
        reg_read(func, 0, int'(bsp_dpi_queue_reg(0, QStatus)), 4, data, status);
      end while (bsp_dpi_queue_busy(32'(data)) != 0 && cycle < stop);
      expect_halt(func, 0, ST_CPL_UR);
      clear_host_errors();
    end

    // Slow reads on queue 1, from the part of the data region answered late
    host_next[func] = 64'h10_0000;
    add_copy(func, 1, DIR_H2D, 16384, 512, 64, 0, 0, 0);
    ring_doorbell(func, 1);
    stop = cycle + 20_000;
    while (bsp_tb_top.u_host.open_reads(func) == 0 && cycle < stop) wait_cycles(4);
    if (bsp_tb_top.u_host.open_reads(func) == 0)
      tb_error($sformatf("f%0d has no reads open, so its teardown would not drain", func));
    drain_fault_log();
    model_fault_check();
  endtask

  // Post the request at a falling edge and change the sideband so that the block registers the
  // change offset edges after the edge that accepts the request. The request is accepted at the
  // second rising edge when CQ is idle and ready, and the real acceptance cycle decides whether
  // it counts as before the teardown.
  task automatic edge_request(input int func, input int kind, input bit use_flr, input int offset,
                              output bit earlier);
    queue_state_t state = queues[func * 16];
    longint unsigned accepted;
    longint unsigned registered;
    int id;
    @(negedge bsp_tb_top.clk);
    case (kind)
      EdgeInvalidate:
        id = post_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                        longint'(bsp_dpi_inv_cmd(InvScopeFunc, func, 0)), 4);
      EdgeUnmask:
        id = post_write(func, 0, int'(bsp_dpi_msix_reg(0, MsixVectorCtrl)), 0, 4);
      default:
        id = post_write(func, 0, int'(bsp_dpi_queue_reg(0, QCtrl)),
                        longint'(bsp_dpi_queue_ctrl(1, state.log2, state.vector) |
                                 bsp_dpi_queue_restart()), 4);
    endcase
    repeat (offset + 1) @(negedge bsp_tb_top.clk);
    registered = cycle;
    if (use_flr) begin
      fork
        bsp_tb_top.u_sb.flr_at_falling_edge(func);
      join_none
    end else begin
      bsp_tb_top.u_sb.set_bme_now(func, 0);
    end
    wait_accepted(id, accepted);
    earlier = accepted <= registered;
    tb_note($sformatf("f%0d %s accepted at edge %0d, %s registered at edge %0d, so %s", func,
                      edge_kind_name(kind), accepted, teardown_name(use_flr), registered,
                      order_name(earlier)));
  endtask

  // One request kind against one teardown, with the sideband change at one offset
  task automatic edge_round(input int func, input int kind, input bit use_flr, input int offset);
    longint unsigned data;
    longint unsigned seen_at;
    int status;
    int done_before;
    int inv_messages;
    int vf_messages;
    bit earlier;
    string label = $sformatf("f%0d %s, %s at offset %0d", func, edge_kind_name(kind),
                             teardown_name(use_flr), offset);

    edge_prepare(func, kind);
    read_inv_status(data);
    done_before = inv_done(data);
    inv_messages = messages_for(0, EdgeInvVector);
    vf_messages = messages_for(func, 0);
    if (kind == EdgeInvalidate) irq_owed[owed_key(0, EdgeInvVector)]++;

    // Request and teardown, then the end of the drain
    edge_request(func, kind, use_flr, offset, earlier);
    edge_refused[func] = !earlier && kind != EdgeInvalidate;
    if (use_flr) begin
      flr_check(func, 20_000);
    end else begin
      wait_targets_quiet(func, func);
      wait_mmio_open(func, int'(FlrDoneLimit), "after its drain");
    end
    drain_fault_log();

    // A refused write raises FK_MMIO, and one taken before raises none
    if (kind != EdgeInvalidate) begin
      int mmio = edge_log_count(func, -1, FK_MMIO);
      if (mmio != int'(edge_refused[func]))
        tb_error($sformatf("%s: %0d FK_MMIO entries, expected %0d", label, mmio,
                           int'(edge_refused[func])));
    end

    // The command completes once and raises one message
    if (kind == EdgeInvalidate) begin
      if (inv_done(data) == done_before) wait_inv_done(done_before, EdgeQuietLimit, seen_at);
      wait_cycles(2000);
      read_inv_status(data);
      tb_note($sformatf("%s: DONE %0d to %0d, %0d invalidation messages", label, done_before,
                        inv_done(data), messages_for(0, EdgeInvVector) - inv_messages));
      if (inv_done(data) != (done_before + 1) % 256)
        tb_error($sformatf("%s: DONE advanced by %0d for one command", label,
                           (inv_done(data) - done_before + 256) % 256));
      if (data[3:0] != 4'h8 || data[16])
        tb_error($sformatf("%s: invalidation status %h, expected 8 credits and no overflow",
                           label, data));
      if (messages_for(0, EdgeInvVector) - inv_messages != 1)
        tb_error($sformatf("%s: %0d invalidation messages for one command", label,
                           messages_for(0, EdgeInvVector) - inv_messages));
    end

    // After an FLR the pending bit is gone and at most the message formed before it was sent
    if (kind == EdgeUnmask && use_flr) begin
      reg_read(func, 0, int'(bsp_dpi_msix_pba()), 4, data, status);
      tb_note($sformatf("%s: %0d messages, PBA %h after FLR done", label,
                        messages_for(func, 0) - vf_messages, data));
      if (messages_for(func, 0) - vf_messages > int'(earlier))
        tb_error($sformatf("%s: %0d messages on vector 0", label,
                           messages_for(func, 0) - vf_messages));
    end

    // A restart taken one or more edges before the clear runs and is halted again with its own
    // halt fault. One taken at the registering edge may count as written in the same cycle and
    // be cancelled, which leaves the earlier ERROR and no halt fault.
    if (kind == EdgeRestart) begin
      int halts = edge_log_count(func, 0, FK_QUEUE_HALT);
      bit cancelled;
      reg_read(func, 0, int'(bsp_dpi_queue_reg(0, QStatus)), 4, data, status);
      cancelled = bsp_dpi_queue_error(32'(data)) == 32'(ST_CPL_UR);
      if (cancelled)
        tb_note($sformatf("%s: q0 status %h, %0d new FK_QUEUE_HALT, restart cancelled", label,
                          data, halts));
      else
        tb_note($sformatf("%s: q0 status %h, %0d new FK_QUEUE_HALT, restart applied", label, data,
                          halts));
      if (bsp_dpi_queue_halted(32'(data)) == 0)
        tb_error($sformatf("%s: q0 not halted after the bus-master clear", label));
      else if (cancelled && halts != 0)
        tb_error($sformatf("%s: q0 kept ERROR ST_CPL_UR but logged %0d FK_QUEUE_HALT", label,
                           halts));
      else if (cancelled && earlier && offset >= 1)
        tb_error($sformatf("%s: RESTART accepted %0d edges before the clear was registered, with BUSY clear, was cancelled",
                           label, offset));
      else if (!cancelled && bsp_dpi_queue_error(32'(data)) != 32'(ST_GATE_DROP))
        tb_error($sformatf("%s: q0 ERROR %0d", label, bsp_dpi_queue_error(32'(data))));
      else if (!cancelled && (halts != 1 || !earlier))
        tb_error($sformatf("%s: q0 halted with ST_GATE_DROP and %0d new FK_QUEUE_HALT, %s", label,
                           halts, order_name(earlier)));
    end
    if (!use_flr && edge_log_count(func, 1, FK_QUEUE_HALT) != 1)
      tb_error($sformatf("%s: %0d FK_QUEUE_HALT for q1, expected one", label,
                         edge_log_count(func, 1, FK_QUEUE_HALT)));
    model_fault_check();

    // Messages of records written before a clear may be dropped with it
    if (!use_flr) for (int q = 0; q < 2; q++) irq_owed[owed_key(func, q)] = 0;
    if (use_flr) edge_flr_funcs.push_back(func);
    else edge_bme_funcs.push_back(func);
    if (kind == EdgeUnmask && !use_flr) edge_unmask_funcs.push_back(func);
  endtask

  // Write RESTART to a halted queue whose BUSY is clear and poll until HALTED clears
  task automatic restart_latency(input int func);
    queue_state_t state;
    longint unsigned data;
    longint unsigned accepted;
    longint unsigned stop;
    int status;
    int id;
    edge_prepare(func, EdgeRestart);
    state = queues[func * 16];
    id = post_write(func, 0, int'(bsp_dpi_queue_reg(0, QCtrl)),
                    longint'(bsp_dpi_queue_ctrl(1, state.log2, state.vector) |
                             bsp_dpi_queue_restart()), 4);
    wait_accepted(id, accepted);
    stop = cycle + 5000;
    do reg_read(func, 0, int'(bsp_dpi_queue_reg(0, QStatus)), 4, data, status);
    while (bsp_dpi_queue_halted(32'(data)) != 0 && cycle < stop);
    tb_note($sformatf("measure: f%0d restart_clears_halted_cycles %0d (no target, RESTART accepted at %0d)",
                      func, cycle - accepted, accepted));
    if (bsp_dpi_queue_halted(32'(data)) != 0)
      tb_error($sformatf("f%0d q0 still halted 5,000 cycles after a RESTART with BUSY clear", func));
    edge_bme_funcs.push_back(func);
    bsp_tb_top.u_sb.set_bme(func, 0);
    wait_targets_quiet(func, func);
    drain_fault_log();
    model_fault_check();
    for (int q = 0; q < 2; q++) irq_owed[owed_key(func, q)] = 0;
  endtask

  // Invalidations, unmasks and restarts accepted one edge after, at, or one or two edges before
  // the edge that registers a teardown
  task automatic test_requests_at_teardown_edge();
    int func = 1;
    edge_start();

    // Sweep the offset for each request kind and teardown
    for (int offset = -1; offset <= 2; offset++) begin
      edge_round(func++, EdgeInvalidate, 1, offset);
      edge_round(func++, EdgeInvalidate, 0, offset);
      edge_round(func++, EdgeUnmask, 1, offset);
      edge_round(func++, EdgeUnmask, 0, offset);
    end
    edge_finish();
  endtask

  // RESTART of a halted queue with BUSY clear, accepted from one edge after to 128 edges before
  // the edge that registers a bus-master clear
  task automatic test_restart_before_bme_clear();
    int func = 1;
    edge_start();
    for (int offset = -1; offset <= 128; offset = (offset < 2) ? offset + 1 : 4 * offset)
      edge_round(func++, EdgeRestart, 0, offset);

    // The same restart with no teardown, for the cycles it takes to clear HALTED
    restart_latency(func++);
    edge_finish();
  endtask

  // PF with its invalidation event on, and empty lists of torn-down VFs
  task automatic edge_start();
    set_budget(1_500_000);
    init_dut();
    flr_watch_on();
    bring_up(0, 1, 1);
    setup_vector(0, EdgeInvVector);
    queue_vector[owed_key(0, EdgeInvVector)] = EdgeInvVector;
    irq_owed[owed_key(0, EdgeInvVector)] = 0;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgPfVectorReg)), 64'h10 | EdgeInvVector, 4);
    log_entries.delete();
    edge_flr_funcs.delete();
    edge_bme_funcs.delete();
    edge_unmask_funcs.delete();
  endtask

  // Bring every torn-down VF back and check all copies
  task automatic edge_finish();

    // An unmask applied before the clear either formed its message, which went out or was
    // discarded by the clear, or found every vector acting as masked and left the pending bit.
    // A refused unmask leaves the bit. A pending bit sends exactly one message once bus mastering
    // is back and the vector is unmasked.
    foreach (edge_unmask_funcs[i]) begin
      int f = edge_unmask_funcs[i];
      int sent_before = messages_for(f, 0);
      longint unsigned pba;
      int status;
      reg_read(f, 0, int'(bsp_dpi_msix_pba()), 4, pba, status);
      irq_owed[owed_key(f, 0)] = int'(pba[0]);
      bsp_tb_top.u_sb.set_bme(f, 1);
      wait_cycles(16);
      set_vector_mask(f, 0, 0);
      wait_cycles(3000);
      tb_note($sformatf("f%0d: %0d messages before bus mastering returned, PBA %h then, %0d after",
                        f, sent_before, pba, messages_for(f, 0) - sent_before));
      if (edge_refused[f] && (pba[0] != 1'b1 || sent_before != 0))
        tb_error($sformatf("f%0d: unmask refused, yet PBA %h and %0d messages", f, pba,
                           sent_before));
      if (int'(pba[0]) + sent_before > 1)
        tb_error($sformatf("f%0d: pending bit set after a message was sent", f));
      if (messages_for(f, 0) - sent_before != int'(pba[0]))
        tb_error($sformatf("f%0d: %0d messages after the unmask for PBA %h", f,
                           messages_for(f, 0) - sent_before, pba));
      irq_owed[owed_key(f, 0)] = 0;
    end

    // Restart the cleared VFs and run the reset ones again
    foreach (edge_bme_funcs[i]) begin
      int f = edge_bme_funcs[i];
      bsp_tb_top.u_sb.set_bme(f, 1);
      wait_cycles(16);
      for (int q = 0; q < 2; q++) restart_queue(f, q);
    end
    foreach (edge_flr_funcs[i]) begin
      int f = edge_flr_funcs[i];
      expect_reset_state(f, 2, "after FLR done");
      tdrace_forget(f);
      tdrace_rerun(f, 2);
    end
    wait_records(200_000);
    check_all();
    flr_final();
  endtask

  // PF FLR while the bus-master clears of eight VFs drain
  task automatic test_pf_flr_during_bme_clear();
    int last = TdraceFirst + TdraceTargets - 1;
    tdrace_start(2_000_000, TdraceFirst, last);

    // Clear the targets on edges of their own, then the PF FLR as the controller applies it
    for (int f = TdraceFirst; f <= last; f++) begin
      bsp_tb_top.u_sb.set_bme(f, 0);
      tb_note($sformatf("f%0d bus mastering cleared, %0d reads open", f,
                        bsp_tb_top.u_host.open_reads(f)));
    end
    wait_cycles(20);
    tb_note("PF FLR with every enable cleared");
    bsp_tb_top.u_sb.flr_pf_clear_all();
    pf_flr_check("pf_during_bme_clear");
    pf_flr_recover(TdraceFirst, last);
  endtask

  // FLRs of eight VFs 0 to 600 cycles before a PF FLR, each answered by an FLR done of its own
  task automatic test_pf_flr_during_vf_flr();
    int last = TdraceFirst + TdraceTargets - 1;
    tdrace_start(2_000_000, TdraceFirst, last);
    tdrace_pending = TdraceTargets;
    fork_later_teardowns(TdraceFirst, 1, 1);
    wait_cycles(TdraceSpread);
    tb_note("PF FLR with every enable cleared");
    bsp_tb_top.u_sb.flr_pf_clear_all();
    while (tdrace_pending > 0) wait_cycles(1);
    for (int f = TdraceFirst; f <= last; f++) flr_check(f, 20_000);
    pf_flr_check("pf_during_vf_flr");
    pf_flr_recover(TdraceFirst, last);
  endtask

  // One PF FLR done within the bound from the last completion of any function
  task automatic pf_flr_check(input string label);
    longint unsigned request_at = bsp_tb_top.u_sb.flr_request_log[0][0];
    longint unsigned latest = 0;
    longint unsigned from;
    longint unsigned stop = cycle + 20_000;
    longint late;
    while (bsp_tb_top.u_sb.flr_done_count(0) == 0 && cycle < stop) begin
      latest = last_completion_any();
      wait_cycles(1);
    end
    if (bsp_tb_top.u_sb.flr_done_count(0) == 0) begin
      tb_error("no PF FLR done 20,000 cycles after the request");
      return;
    end
    if (last_completion_any() > latest) latest = last_completion_any();
    from = (latest > request_at) ? latest : request_at;
    late = longint'(bsp_tb_top.u_sb.flr_done_log[0][0]) - longint'(from) - longint'(flr_wait[0]);
    tb_note($sformatf("PF FLR request %0d, last completion of any function %0d, done %0d",
                      request_at, latest, bsp_tb_top.u_sb.flr_done_log[0][0]));
    tb_note($sformatf("measure: flr_done_cycles_%s %0d (target <= %0d)", label, late,
                      FlrDoneLimit));
    if (late > longint'(FlrDoneLimit))
      tb_error($sformatf("PF FLR done %0d cycles after the later of its request and the last completion",
                         late));
  endtask

  // Enable every function again, expect reset values and copy again on the PF and the targets
  task automatic pf_flr_recover(input int first_target, input int last_target);
    bsp_tb_top.u_host.latency_ranges.delete();
    bsp_tb_top.u_sb.set_vfs(1, TdraceVfs);
    for (int f = 0; f <= TdraceVfs; f++) begin
      bsp_tb_top.u_sb.set_function(f, 1, 1, 1, 2);
      bsp_tb_top.u_sb.set_msix(f, 1, 0);
    end
    wait_cycles(16);
    for (int f = 0; f <= TdraceVfs; f++)
      expect_torn_down(f, f == 0 ? 2 : TdraceQueues, 200, "after the PF FLR");
    for (int f = first_target; f <= last_target; f++)
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfTagQuotaReg)),
                longint'(bsp_dpi_tag_quota(2, 216)), 4);
    tdrace_rerun(0, 2);
    for (int f = first_target; f <= last_target; f++) tdrace_rerun(f);
    wait_records(400_000);
    check_all();
    flr_final();
  endtask

  // PF bus-master clear while table reads for the VFs' lookups are on their way
  task automatic test_pf_bme_clear_during_walks();
    longint unsigned stop;
    longint unsigned data;
    int status;
    int vfs = 8;
    set_budget(600_000);
    init_dut();
    faults_seen.delete();

    // Table reads answered late, VFs with 4 KiB leaves and nothing cached
    bsp_tb_top.u_host.range_latency(64'h0010_0000, 64'h00f0_0000, TdraceSlowLatency);
    bring_up(0, 1, 1);
    for (int f = 1; f <= vfs; f++) bring_up(f, 2, 0, 0, 5);
    for (int f = 1; f <= vfs; f++) begin
      for (int n = 0; n < 3; n++) begin
        add_copy(f, 0, DIR_H2D, 6000 + rng.below(3000), 1, 1, rng.below(64), rng.below(64), n == 2);
        add_copy(f, 1, DIR_D2H, 6000 + rng.below(3000), 1, 1, rng.below(64), rng.below(64), n == 2);
      end
      for (int q = 0; q < 2; q++) ring_doorbell(f, q);
    end

    // Clear the PF once it has several table reads out
    stop = cycle + 20_000;
    while (bsp_tb_top.u_host.open_reads(0) < 3 && cycle < stop) wait_cycles(1);
    tb_note($sformatf("PF bus mastering cleared with %0d table reads open",
                      bsp_tb_top.u_host.open_reads(0)));
    if (bsp_tb_top.u_host.open_reads(0) == 0)
      tb_error("no table read open, so the stimulus missed");
    bsp_tb_top.u_sb.set_bme(0, 0);
    wait_cycles(4);
    wait_targets_quiet(0, 0);
    wait_mmio_open(0, 2 * TdraceSlowLatency, "after its drain");
    wait_cycles(3000);

    // The VFs' lookups waited, so nothing of theirs faulted
    check_faults();
    foreach (faults_seen[i])
      if (faults_seen[i].func != 0)
        tb_error($sformatf("f%0d fault kind %0d q%0d while the PF had no bus mastering",
                           faults_seen[i].func, faults_seen[i].kind, faults_seen[i].queue));

    // Bus mastering back, then every VF copy completes. Messages need walks of their own, and
    // they take turns on one walker, so give them time.
    bsp_tb_top.u_sb.set_bme(0, 1);
    wait_cycles(16);
    restart_queue(0, 0);
    bsp_tb_top.u_host.latency_ranges.delete();
    wait_records(300_000);
    wait_messages(100_000);
    check_all();
    foreach (faults_seen[i])
      if (faults_seen[i].func != 0)
        tb_error($sformatf("f%0d fault kind %0d q%0d", faults_seen[i].func,
                           faults_seen[i].kind, faults_seen[i].queue));
  endtask

  // Teardowns whose drain ends on a failed read
  localparam int FailVfs = 12;
  localparam int FailKept = 8;
  localparam int FailTimeoutTicks = 8;

  function automatic host_err_e fail_kind(int func);
    case ((func - 1) % 4)
      0: return HE_UR;
      1: return HE_CA;
      2: return HE_POISON;
      default: return HE_DROP;
    endcase
  endfunction

  function automatic status_e fail_status(int func);
    case ((func - 1) % 4)
      0: return ST_CPL_UR;
      1: return ST_CPL_CA;
      2: return ST_POISON;
      default: return ST_TIMEOUT;
    endcase
  endfunction

  // True once the VF's one data read is on its way, answered late or never
  function automatic bit fail_read_out(int func);
    if (fail_kind(func) == HE_DROP) return bsp_tb_top.u_host.timeout_log.exists(func);
    return bsp_tb_top.u_host.open_reads(func) > 0;
  endfunction

  // Each VF has one data read in flight that ends in UR, CA, poison or a timeout, and the last
  // event of its drain is that failure. VFs 1 to 4 get an FLR, 5 to 8 a bus-master clear and an
  // FLR 3 cycles later, and 9 to 12 leave the enabled set.
  task automatic test_teardown_ends_on_failed_read();
    longint unsigned stop;
    int out;
    set_budget(600_000);
    init_dut();
    flr_watch_on();
    flr_timeout_ticks = FailTimeoutTicks;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), longint'(FailTimeoutTicks), 4);
    bring_up(0, 1, 1);
    for (int f = 1; f <= FailVfs; f++) bring_up(f, 1, 1, f % 3 == 0, 5);

    // Warm the translations, so that every VF reads within a few hundred cycles of its doorbell
    for (int f = 1; f <= FailVfs; f++) begin
      add_copy(f, 0, DIR_H2D, 512, 512);
      ring_doorbell(f, 0);
    end
    wait_records(40_000);
    wait_messages(10_000);

    // One 512-byte read per VF into a failing range answered late
    for (int f = 1; f <= FailVfs; f++) begin
      addr_t iova = host_alloc(f, 512, 512);
      addr_t pa = host_pa(f, iova, 0);
      addr_t dev_off = dev_alloc(f, 512, 512);
      fill_source(f, DIR_H2D, iova, dev_off, 512);
      host_inject(pa, 512, fail_kind(f), 3);
      bsp_tb_top.u_host.range_latency(pa, 512, TdraceSlowLatency);
      post_copy(f, 0, DIR_H2D, iova, dev_off, 512, 1, int'(fail_status(f)));
      ring_doorbell(f, 0);
    end
    stop = cycle + 40_000;
    do begin
      wait_cycles(8);
      out = 0;
      for (int f = 1; f <= FailVfs; f++) if (fail_read_out(f)) out++;
    end while (out < FailVfs && cycle < stop);
    tb_note($sformatf("%0d of %0d VFs have their failing read out", out, FailVfs));
    if (out < FailVfs) tb_error("not every VF read before its teardown, so the stimulus missed");

    // Tear them down together, the clears on edges of their own
    tdrace_pending = 8;
    for (int f = 1; f <= 8; f++) begin
      automatic int func = f;
      if (f <= 4) begin
        fork
          later_teardown(func, 0, 1);
        join_none
      end else begin
        fork
          clear_then_flr(func, func - 5, 3);
        join_none
      end
    end
    bsp_tb_top.u_sb.set_vfs(1, FailKept);
    tb_note($sformatf("NumVFs %0d to %0d", FailVfs, FailKept));
    while (tdrace_pending > 0) wait_cycles(1);
    for (int f = 1; f <= 8; f++) flr_check(f, 20_000);

    // Wait out the timeouts of the removed VFs, then bring them back
    wait_cycles((FailTimeoutTicks + 2) * 256 + TdraceSlowLatency + int'(FlrDoneLimit));
    bsp_tb_top.u_sb.set_vfs(1, FailVfs);
    wait_cycles(16);

    // Every fault status back at zero, and copies run again
    clear_host_errors();
    bsp_tb_top.u_host.latency_ranges.delete();
    for (int f = 1; f <= FailVfs; f++) expect_torn_down(f, 1, 200, "after its teardown");
    for (int f = 5; f <= 8; f++) bsp_tb_top.u_sb.set_bme(f, 1);
    wait_cycles(16);
    for (int f = 1; f <= FailVfs; f++) tdrace_rerun(f, 1);
    wait_records(100_000);
    check_all();
    flr_final();
  endtask

  `BSP_TEST("test_flr_during_bme_clear", test_flr_during_bme_clear)
  `BSP_TEST("test_bme_clear_during_flr", test_bme_clear_during_flr)
  `BSP_TEST("test_vf_removal_during_bme_clear", test_vf_removal_during_bme_clear)
  `BSP_TEST("test_vf_removal_during_flr", test_vf_removal_during_flr)
  `BSP_TEST("test_bme_toggle_during_drain", test_bme_toggle_during_drain)
  `BSP_TEST("test_flr_joined_during_drain", test_flr_joined_during_drain)
  `BSP_TEST("test_requests_at_teardown_edge", test_requests_at_teardown_edge)
  `BSP_TEST("test_restart_before_bme_clear", test_restart_before_bme_clear)
  `BSP_TEST("test_pf_flr_during_bme_clear", test_pf_flr_during_bme_clear)
  `BSP_TEST("test_teardown_ends_on_failed_read", test_teardown_ends_on_failed_read)
  `BSP_TEST("test_pf_flr_during_vf_flr", test_pf_flr_during_vf_flr)
  `BSP_TEST("test_pf_bme_clear_during_walks", test_pf_bme_clear_during_walks)
  `BSP_TEST("test_flr_during_vf_removal", test_flr_during_vf_removal)
  `BSP_TEST("test_teardowns_with_inv_queue_full", test_teardowns_with_inv_queue_full)
  `BSP_TEST("test_vf_rejoin_during_removal_drain", test_vf_rejoin_during_removal_drain)
