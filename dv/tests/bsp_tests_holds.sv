// Device port holds and reserved completion status

  // D2H requests split at a device 4 KiB boundary

  localparam int SplitRreadyBound = 8;
  localparam longint unsigned SplitRecordLimit = 60_000;

  bit split_watching;
  addr_t split_last_end;
  int split_requests;
  int split_strict_run;
  int split_unexcused_run;
  int split_strict_worst;
  int split_unexcused_worst;
  longint unsigned split_excused;
  bit split_offer_open;

  // Count rready low with read data offered, once over every cycle and once without the cycles
  // in which a second burst at a 4 KiB boundary waits for arready. A burst that starts at the
  // boundary right after the previous one ended there is taken as such a second burst.
  function automatic void watch_split_reads();
    addr_t address = addr_t'(bsp_tb_top.araddr);
    bit second = bsp_tb_top.arvalid && address[11:0] == 0 && address == split_last_end;

    // Follow the read data channel
    if (bsp_tb_top.rvalid && !bsp_tb_top.rready) begin
      split_strict_run++;
      if (second && !bsp_tb_top.arready) split_excused++;
      else split_unexcused_run++;
    end else begin
      split_strict_run = 0;
      split_unexcused_run = 0;
    end
    if (split_unexcused_run > split_unexcused_worst) split_unexcused_worst = split_unexcused_run;
    if (split_strict_run > split_strict_worst) begin
      split_strict_worst = split_strict_run;
      if (split_strict_run == SplitRreadyBound + 1)
        tb_error($sformatf("m_axi_rready_o low for more than %0d cycles with read data offered",
                           SplitRreadyBound));
    end

    // Follow the read address channel
    if (second && !split_offer_open) split_requests++;
    split_offer_open = bsp_tb_top.arvalid && !bsp_tb_top.arready;
    if (bsp_tb_top.arvalid && bsp_tb_top.arready)
      split_last_end = address + 64 * (addr_t'(bsp_tb_top.arlen) + 1);
  endfunction

  always @(posedge bsp_tb_top.clk)
    if (split_watching && bsp_tb_top.rst_n) watch_split_reads();

  // Start the device range before a 4 KiB boundary, with host and device offsets apart modulo 256
  // so that the write request across the boundary is split there on the device side
  function automatic void add_split_copy(int func, int queue, bit irq);
    int unsigned back = 64 + rng.below(2000);
    int unsigned length = back + 1 + rng.below(9000);
    addr_t dev_off = dev_alloc(func, length + 8192, 4096) + addr_t'(4096) - addr_t'(back);
    int unsigned host_skew = (int'(dev_off[7:0]) + 64 + rng.below(128)) % 256;
    addr_t iova = host_alloc(func, length + 256, 256) + addr_t'(host_skew);
    fill_source(func, DIR_D2H, iova, dev_off, length);
    post_copy(func, queue, DIR_D2H, iova, dev_off, length, irq);
  endfunction

  task automatic test_d2h_split_ar_held();
    int funcs[2] = '{1, 2};
    set_budget(200_000);
    bsp_tb_top.u_axi.ar_hold_while_reading = 1;
    bsp_tb_top.u_axi.r_latency_max = 40;
    init_dut();
    split_requests = 0;
    split_strict_worst = 0;
    split_unexcused_worst = 0;
    split_excused = 0;
    split_offer_open = 0;
    split_watching = 1;
    foreach (funcs[i]) bring_up(funcs[i], 2, 0);

    // Queue copies across device 4 KiB boundaries
    foreach (funcs[i])
      for (int q = 0; q < 2; q++)
        for (int n = 0; n < 4; n++) add_split_copy(funcs[i], q, n == 3);
    tb_note($sformatf("%0d D2H copies across device 4 KiB boundaries, AR held while R is owed",
                      copies.size()));
    foreach (funcs[i])
      for (int q = 0; q < 2; q++) ring_doorbell(funcs[i], q);
    wait_records(SplitRecordLimit);

    // Report the read channel figures
    split_watching = 0;
    tb_note($sformatf("measure: d2h_split_records %0d of %0d", copies.size() - records_missing(),
                      copies.size()));
    tb_note($sformatf("measure: d2h_split_requests %0d", split_requests));
    tb_note($sformatf("measure: d2h_split_rready_low_worst %0d cycles (target <= %0d)",
                      split_strict_worst, SplitRreadyBound));
    tb_note($sformatf("measure: d2h_split_rready_low_worst_less_ar_waits %0d cycles (%0d excused)",
                      split_unexcused_worst, split_excused));
    if (split_requests == 0) tb_error("no request was split at a device 4 KiB boundary");
    check_all();
  endtask

  // Teardown of one function while the subordinate holds the other functions' writes

  localparam int PortHoldCycles = 4000;
  localparam longint unsigned WaitingBytesFloor = 512;
  localparam longint unsigned TeardownPollLimit = 50_000;

  bit port_held;

  function automatic longint unsigned host_bytes_read(int func);
    return bsp_tb_top.u_host.read_total.exists(func) ? bsp_tb_top.u_host.read_total[func] : 0;
  endfunction

  function automatic longint unsigned device_bytes_written(int func);
    foreach (dev_windows[i]) if (dev_windows[i].func == func) return dev_windows[i].write_bytes;
    return 0;
  endfunction

  function automatic void hold_port(bit hold_data);
    string channel = "AW";
    port_held = 1;
    if (hold_data) begin
      channel = "W";
      bsp_tb_top.u_axi.w_stall_pct = 100;
    end else begin
      bsp_tb_top.u_axi.aw_stall_pct = 100;
    end
    tb_note($sformatf("AXI %s held after %0d write bursts", channel,
                      bsp_tb_top.u_axi.write_bursts));
  endfunction

  task automatic release_port_after(input int cycles);
    wait_cycles(cycles);
    bsp_tb_top.u_axi.w_stall_pct = 0;
    bsp_tb_top.u_axi.aw_stall_pct = 0;
    port_held = 0;
    tb_note("AXI write channels released");
  endtask

  // Clear bus mastering and poll FN_INFO, which is refused until the teardown ends. The FLR watch
  // counts the function's own stalled writes and any AXI access it starts meanwhile.
  task automatic bme_clear_check(input int func);
    longint unsigned cleared;
    longint unsigned from;
    longint unsigned stop;
    longint unsigned data;
    longint unsigned own_wait;
    longint late;
    int status;
    bsp_tb_top.u_sb.set_bme(func, 0);
    cleared = cycle;
    flr_pending[func] = cleared;
    flr_wait[func] = 0;
    flr_own_wait[func] = 0;
    flr_late_axi[func] = 0;
    tb_note($sformatf("f%0d bus mastering cleared", func));

    // Wait for the sideband change to be registered before the first poll
    wait_cycles(4);
    stop = cycle + TeardownPollLimit;
    do begin
      reg_read(func, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, data, status);
      if (status != StatusOk) wait_cycles(8);
    end while (status != StatusOk && cycle < stop);
    if (status != StatusOk) begin
      tb_error($sformatf("f%0d still refuses MMIO %0d cycles after its bus-master clear", func,
                         cycle - cleared));
      flr_pending.delete(func);
      return;
    end

    // Compare with the FLR bound, from the later of the clear and the last completion
    from = cleared;
    if (bsp_tb_top.u_host.last_completion(func) > from)
      from = bsp_tb_top.u_host.last_completion(func);
    own_wait = flr_own_holds_only ? flr_own_wait[func] : flr_wait[func];
    late = longint'(cycle) - longint'(from) - longint'(own_wait);
    tb_note($sformatf("f%0d cleared %0d, last completion %0d, answers MMIO %0d", func, cleared,
                      bsp_tb_top.u_host.last_completion(func), cycle));
    tb_note($sformatf("f%0d older AXI writes waited on the subordinate for %0d cycles", func,
                      own_wait));
    tb_note($sformatf("measure: bme_clear_teardown_cycles_f%0d %0d (target <= %0d)", func, late,
                      FlrDoneLimit));
    if (late > longint'(FlrDoneLimit))
      tb_error($sformatf("f%0d teardown ended %0d cycles after its clear or last completion",
                         func, late));
    check_teardown_quiet(func, flr_late_axi[func],
                         flr_late_first.exists(func) ? flr_late_first[func] : "",
                         bsp_tb_top.u_host.open_reads(func), "teardown ended");
    flr_pending.delete(func);
  endtask

  function automatic int writes_of(int func);
    int count = 0;
    foreach (axi_writes[i]) if (axi_writes[i].func == func) count++;
    return count;
  endfunction

  function automatic int beats_owed(int func);
    int count = 0;
    foreach (axi_writes[i])
      if (axi_writes[i].func == func) count += axi_writes[i].beats - axi_writes[i].beats_taken;
    return count;
  endfunction

  // True while a write burst of the function has been issued behind another function's burst
  // that still owes data beats
  function automatic bit write_behind_other(int func);
    bit other_ahead = 0;
    foreach (axi_writes[i]) begin
      if (axi_writes[i].beats_taken >= axi_writes[i].beats) continue;
      if (axi_writes[i].func != func) other_ahead = 1;
      else return other_ahead;
    end
    return 0;
  endfunction

  // Hold AW with the target's data still waiting for its first address, or hold W once a target
  // burst is issued behind another function's beats. The target's device ranges start 1,800 bytes
  // into a page, so one request in eight is split at a device 4 KiB boundary.
  task automatic teardown_behind_held_port(input bit use_flr, input bit hold_data);
    int target = 4;
    int owing_peak = 0;
    longint unsigned stop;
    set_budget(300_000);
    init_dut();
    flr_watch_on();
    flr_own_holds_only = 1;
    for (int f = 0; f <= target; f++) bring_up(f, 1, 1, 0, 5);

    // Start the other functions' copies to the device
    for (int f = 0; f < target; f++) begin
      for (int n = 0; n < 4; n++) add_copy(f, 0, DIR_H2D, 16384, 4096, 4096, 0, 0, n == 3);
      ring_doorbell(f, 0);
    end

    // Queue the target's copies among them and hold W behind another function's beats
    if (hold_data) begin
      bsp_tb_top.u_axi.aw_stall_pct = 30;
      bsp_tb_top.u_axi.w_stall_pct = 30;
      for (int n = 0; n < 4; n++) add_copy(target, 0, DIR_H2D, 16384, 4096, 4096, 0, 1800, 0);
      ring_doorbell(target, 0);
      stop = cycle + 60_000;
      while (!write_behind_other(target) && cycle < stop) begin
        int owing = 0;
        foreach (axi_writes[i]) if (axi_writes[i].beats_taken < axi_writes[i].beats) owing++;
        if (owing > owing_peak) owing_peak = owing;
        wait_cycles(1);
      end
      hold_port(hold_data);
      if (!write_behind_other(target))
        tb_error($sformatf("no write of f%0d issued behind another function's beats, %0d %s",
                           target, owing_peak, "bursts at most owed beats at once"));

    // Hold AW, then queue the target's copies behind the held writes
    end else begin
      stop = cycle + 20_000;
      while (bsp_tb_top.u_axi.write_bursts < 8 && cycle < stop) wait_cycles(1);
      hold_port(hold_data);
      wait_cycles(2);
      for (int n = 0; n < 2; n++) add_copy(target, 0, DIR_H2D, 8192, 4096, 4096, 0, 1800, 0);
      ring_doorbell(target, 0);
      stop = cycle + 20_000;
      while (host_bytes_read(target) < WaitingBytesFloor && cycle < stop) wait_cycles(1);
      if (host_bytes_read(target) < WaitingBytesFloor)
        tb_error($sformatf("f%0d got fewer than %0d bytes from the host behind the held port",
                           target, WaitingBytesFloor));
    end
    tb_note($sformatf("f%0d has %0d bytes from the host and %0d on the device, %0d reads open",
                      target, host_bytes_read(target), device_bytes_written(target),
                      bsp_tb_top.u_host.open_reads(target)));
    tb_note($sformatf("%0d AXI write bursts outstanding, %0d of them from f%0d owing %0d beats",
                      axi_writes.size(), writes_of(target), target, beats_owed(target)));

    // Tear the target down and release the port some cycles later
    fork
      release_port_after(PortHoldCycles);
    join_none
    if (use_flr) begin
      bsp_tb_top.u_sb.flr(target);
      flr_check(target);
      forget_function(target);
    end else begin
      bme_clear_check(target);
    end
    while (port_held) wait_cycles(16);

    // Run the target again after a bus-master clear, from its queue head
    if (!use_flr) begin
      expect_halt(target, 0, ST_GATE_DROP);
      bsp_tb_top.u_sb.set_bme(target, 1);
      wait_cycles(16);
      restart_queue(target, 0);
    end
    wait_records(200_000);
    check_all();
    flr_final();
  endtask

  task automatic test_flr_data_behind_held_aw();
    teardown_behind_held_port(1, 0);
  endtask

  task automatic test_flr_write_behind_held_w();
    teardown_behind_held_port(1, 1);
  endtask

  task automatic test_bme_clear_data_behind_held_aw();
    teardown_behind_held_port(0, 0);
  endtask

  task automatic test_bme_clear_write_behind_held_w();
    teardown_behind_held_port(0, 1);
  endtask

  // Completions with a reserved status

  localparam int ReservedTimeoutTicks = 8;
  localparam logic [2:0] ReservedStatus[4] = '{3'b011, 3'b101, 3'b110, 3'b111};

  typedef struct {
    int func;
    int queue;
    addr_t addr;
    bit fetch;
    bit ends;
    logic [2:0] status;
  } reserved_case_t;

  reserved_case_t reserved_cases[$];

  function automatic void inject_reserved(int func, int queue, addr_t addr, int unsigned size,
                                          bit fetch, bit ends, int position, logic [2:0] status);
    string read = "data read";
    string rest = "its own completions";
    if (fetch) read = "descriptor fetch";
    if (ends) rest = "no completion";
    host_inject(addr, addr_t'(size), ends ? HE_RESERVED_DROP : HE_RESERVED, position, status);
    reserved_cases.push_back('{func, queue, addr, fetch, ends, status});
    tb_note($sformatf("f%0d q%0d: status %03b on the %s covering %h, then %s", func, queue,
                      status, read, addr, rest));
  endfunction

  // First read of a function in the fetch or data tag range that covers an address
  function automatic bit read_covering(reserved_case_t entry, output int tag,
                                       output longint unsigned issued);
    tag = -1;
    issued = 0;
    foreach (bsp_tb_top.u_host.read_log[i]) begin
      addr_t start = bsp_tb_top.u_host.read_log[i].start;
      if (bsp_tb_top.u_host.read_log[i].func != entry.func || start > entry.addr ||
          start + addr_t'(bsp_tb_top.u_host.read_log[i].bytes) <= entry.addr ||
          (bsp_tb_top.u_host.read_log[i].tag >= int'(FirstDataTag)) == entry.fetch)
        continue;
      tag = bsp_tb_top.u_host.read_log[i].tag;
      issued = bsp_tb_top.u_host.read_log[i].cycle;
      return 1;
    end
    return 0;
  endfunction

  // Expect one FK_CPL_UNEXPECTED per case with the read's function and tag, no FK_CPL_CA, and a
  // timed-out read to end no earlier than its timeout
  task automatic check_reserved_cases();
    int expected[string];
    int seen[string];
    int logged = 0;
    foreach (reserved_cases[c]) begin
      reserved_case_t entry = reserved_cases[c];
      int tag;
      longint unsigned issued;
      string key;
      if (!read_covering(entry, tag, issued)) begin
        tb_error($sformatf("no read of f%0d covers %h", entry.func, entry.addr));
        continue;
      end
      key = $sformatf("f%0d tag %0d", entry.func, tag);
      expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
      if (!entry.ends) continue;

      // Find the record written when the read timed out
      foreach (record_log[i]) begin
        if (record_log[i].func != entry.func || record_log[i].queue != entry.queue) continue;
        tb_note($sformatf("measure: reserved_%03b_timeout_record_f%0d_q%0d %0d cycles (floor %0d)",
                          entry.status, entry.func, entry.queue, record_log[i].cycle - issued,
                          ReservedTimeoutTicks * 256));
        if (record_log[i].cycle < issued + longint'(ReservedTimeoutTicks * 256))
          tb_error($sformatf("f%0d q%0d record %0d cycles after its read, before the timeout",
                             entry.func, entry.queue, record_log[i].cycle - issued));
        break;
      end
    end

    // Compare the logged unexpected completions with the cases
    foreach (faults_seen[i]) begin
      string key = $sformatf("f%0d tag %0d", faults_seen[i].func, faults_seen[i].addr);
      if (faults_seen[i].kind == int'(FK_CPL_CA))
        tb_error($sformatf("f%0d q%0d logged FK_CPL_CA for a reserved status", faults_seen[i].func,
                           faults_seen[i].queue));
      if (faults_seen[i].kind != int'(FK_CPL_UNEXPECTED)) continue;
      if (faults_seen[i].queue != 0)
        tb_error($sformatf("FK_CPL_UNEXPECTED of %s names queue %0d", key, faults_seen[i].queue));
      seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
      logged++;
    end
    foreach (expected[key])
      if (!seen.exists(key) || seen[key] != expected[key])
        tb_error($sformatf("%0d FK_CPL_UNEXPECTED for %s, expected %0d",
                           seen.exists(key) ? seen[key] : 0, key, expected[key]));
    foreach (seen[key])
      if (!expected.exists(key)) tb_error($sformatf("FK_CPL_UNEXPECTED for %s, no case", key));
    tb_note($sformatf("measure: reserved_status_cases %0d, unexpected completions logged %0d",
                      reserved_cases.size(), logged));
  endtask

  task automatic start_reserved_test();
    set_budget(200_000);
    init_dut();
    faults_seen.delete();
    reserved_cases.delete();
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), longint'(ReservedTimeoutTicks), 4);
  endtask

  // Queue 1 of every VF halts on its timeout, and every case is accounted for
  task automatic finish_reserved_test();
    wait_records(60_000);
    foreach (ReservedStatus[i]) expect_halt(i + 1, 1, ST_TIMEOUT);
    check_all();
    check_reserved_cases();
  endtask

  // Each VF's data reads get one reserved status, then their data or nothing
  task automatic test_cpl_reserved_status_data();
    start_reserved_test();
    foreach (ReservedStatus[i]) begin
      int func = i + 1;
      bring_up(func, 2, 0);
      for (int q = 0; q < 2; q++) begin
        bit ends = (q == 1);
        addr_t iova = host_alloc(func, 2048, 4096);
        addr_t dev_off = dev_alloc(func, 2048);
        fill_source(func, DIR_H2D, iova, dev_off, 2048);
        inject_reserved(func, q, host_pa(func, iova + 512, 0), 64, 0, ends, ends ? 3 - i : i,
                        ReservedStatus[i]);
        post_copy(func, q, DIR_H2D, iova, dev_off, 2048, 1,
                  ends ? int'(ST_TIMEOUT) : int'(ST_OK));
        ring_doorbell(func, q);
      end
    end
    finish_reserved_test();
  endtask

  // Each VF's first descriptor fetch on each queue gets one reserved status
  task automatic test_cpl_reserved_status_fetch();
    start_reserved_test();
    foreach (ReservedStatus[i]) begin
      int func = i + 1;
      bring_up(func, 2, 0);

      // A fetch that goes on to its descriptors
      inject_reserved(func, 0, host_pa(func, queues[owed_key(func, 0)].desc_iova, 0), 32, 1, 0, 0,
                      ReservedStatus[i]);
      for (int n = 0; n < 3; n++) add_copy(func, 0, DIR_H2D, 1024, 64, 64, 0, 0, n == 2);

      // A fetch that times out
      inject_reserved(func, 1, host_pa(func, queues[owed_key(func, 1)].desc_iova, 0), 32, 1, 1, 0,
                      ReservedStatus[i]);
      add_copy(func, 1, DIR_H2D, 1024);
      expect_fetch_record(copies.size() - 1, ST_TIMEOUT);
      ring_doorbell(func, 0);
      ring_doorbell(func, 1);
    end
    finish_reserved_test();
  endtask

  `BSP_TEST("test_d2h_split_ar_held", test_d2h_split_ar_held)
  `BSP_TEST("test_flr_data_behind_held_aw", test_flr_data_behind_held_aw)
  `BSP_TEST("test_flr_write_behind_held_w", test_flr_write_behind_held_w)
  `BSP_TEST("test_bme_clear_data_behind_held_aw", test_bme_clear_data_behind_held_aw)
  `BSP_TEST("test_bme_clear_write_behind_held_w", test_bme_clear_write_behind_held_w)
  `BSP_TEST("test_cpl_reserved_status_data", test_cpl_reserved_status_data)
  `BSP_TEST("test_cpl_reserved_status_fetch", test_cpl_reserved_status_fetch)
