// Teardown tests

  localparam longint unsigned FlrDoneLimit = 600;
  localparam longint unsigned ShareWindow = 65536;
  localparam real ShareFloor = 0.95;

  // Cycles from the sideband FLR input to the block acting on it, so that AXI writes and RQ
  // headers up to then count as issued before the FLR
  localparam longint unsigned FlrIssueSlack = 2;

  // FLR outcome of one function, captured in the cycle of its FLR done
  typedef struct {
    longint unsigned request_at;
    longint unsigned done_at;
    longint unsigned last_completion;
    longint unsigned last_timeout;
    longint unsigned timeout_floor;
    longint unsigned axi_wait;
    longint unsigned last_request;
    int open_reads;
    int late_axi;
    string late_first;
  } flr_result_t;

  // AXI write burst as seen on the port
  typedef struct {
    int func;
    longint unsigned issued;
    int beats;
    int beats_taken;
    bit address_taken;
  } axi_write_t;

  bit flr_watching;
  int flr_timeout_ticks = 'h4000;
  flr_result_t flr_results[int];
  longint unsigned flr_pending[int];
  longint unsigned flr_wait[int];
  longint unsigned flr_own_wait[int];
  int flr_late_axi[int];
  string flr_late_first[int];
  int flr_requests_seen[int];
  int flr_done_seen[$];
  longint unsigned flr_done_cycle[int];
  axi_write_t axi_writes[$];
  int axi_early_beats;
  bit axi_address_open;
  bit axi_read_open;

  // Add to the FLR bound only the cycles in which the subordinate holds the address, a data beat or
  // the response of the function's own older write, and not those in which its beats wait
  // behind other functions' beats
  bit flr_own_holds_only;

  // Start watching FLRs and AXI writes, after the reset of a test
  function automatic void flr_watch_on();
    flr_results.delete();
    flr_pending.delete();
    flr_wait.delete();
    flr_own_wait.delete();
    flr_late_axi.delete();
    flr_late_first.delete();
    flr_requests_seen.delete();
    flr_done_seen.delete();
    flr_done_cycle.delete();
    axi_writes.delete();
    axi_early_beats = 0;
    axi_address_open = 0;
    axi_read_open = 0;
    foreach (bsp_tb_top.u_sb.flr_request_log[f])
      flr_requests_seen[f] = bsp_tb_top.u_sb.flr_request_log[f].size();
    flr_watching = 1;
  endfunction

  function automatic int dev_func(addr_t addr);
    foreach (dev_windows[i])
      if (addr >= dev_windows[i].base && addr < dev_windows[i].base + dev_windows[i].size)
        return dev_windows[i].func;
    return -1;
  endfunction

  // Pick up FLR requests made by the sideband model
  function automatic void note_flr_requests();
    foreach (bsp_tb_top.u_sb.flr_request_log[f]) begin
      int count = bsp_tb_top.u_sb.flr_request_log[f].size();
      if (!flr_requests_seen.exists(f)) flr_requests_seen[f] = 0;
      if (count > flr_requests_seen[f]) begin
        flr_pending[f] = bsp_tb_top.u_sb.flr_request_log[f][count - 1];
        flr_wait[f] = 0;
        flr_own_wait[f] = 0;
        flr_late_axi[f] = 0;
        flr_requests_seen[f] = count;
      end
    end
  endfunction

  // Count AXI accesses that a function in FLR starts after the block has seen the request
  function automatic void note_axi_start(int func, string kind, addr_t addr);
    if (!flr_pending.exists(func) || cycle <= flr_pending[func] + FlrIssueSlack) return;
    if (flr_late_axi[func] == 0)
      flr_late_first[func] = $sformatf("%s %h at %0d", kind, addr, cycle);
    flr_late_axi[func]++;
  endfunction

  // Follow AXI bursts, and count the cycles in which an older write of a function in FLR waits
  // on the subordinate
  function automatic void watch_axi_writes();
    bit aw_stall = bsp_tb_top.awvalid && !bsp_tb_top.awready;
    bit w_stall = bsp_tb_top.wvalid && !bsp_tb_top.wready;
    bit b_taken = bsp_tb_top.bvalid && bsp_tb_top.bready;
    bit held_old[int];
    bit own_old[int];
    int data_head = -1;

    // Note a newly presented address
    if (bsp_tb_top.awvalid && !axi_address_open) begin
      axi_write_t entry;
      entry.func = dev_func(addr_t'(bsp_tb_top.awaddr));
      entry.issued = cycle;
      entry.beats = int'(bsp_tb_top.awlen) + 1;
      entry.beats_taken = (axi_early_beats < entry.beats) ? axi_early_beats : entry.beats;
      entry.address_taken = 0;
      axi_early_beats -= entry.beats_taken;
      axi_writes.push_back(entry);
      axi_address_open = 1;
      note_axi_start(entry.func, "AW", addr_t'(bsp_tb_top.awaddr));
    end
    if (bsp_tb_top.arvalid && !axi_read_open)
      note_axi_start(dev_func(addr_t'(bsp_tb_top.araddr)), "AR", addr_t'(bsp_tb_top.araddr));
    axi_read_open = bsp_tb_top.arvalid && !bsp_tb_top.arready;

    // Find the older writes held by the subordinate in this cycle
    foreach (axi_writes[i]) begin
      bit held;
      int func = axi_writes[i].func;
      if (!axi_writes[i].address_taken) held = aw_stall;
      else if (axi_writes[i].beats_taken < axi_writes[i].beats) held = w_stall;
      else held = bsp_tb_top.bready && !(b_taken && i == 0);
      if (held && flr_pending.exists(func) &&
          axi_writes[i].issued <= flr_pending[func] + FlrIssueSlack)
        held_old[func] = 1;
    end
    foreach (held_old[f]) flr_wait[f]++;

    // Find the older writes whose own handshake the subordinate holds
    foreach (axi_writes[i])
      if (axi_writes[i].beats_taken < axi_writes[i].beats) begin
        data_head = i;
        break;
      end
    foreach (axi_writes[i]) begin
      bit held;
      int func = axi_writes[i].func;
      if (!axi_writes[i].address_taken) held = aw_stall || (i == data_head && w_stall);
      else if (axi_writes[i].beats_taken < axi_writes[i].beats) held = i == data_head && w_stall;
      else held = bsp_tb_top.bready && !(b_taken && i == 0);
      if (held && flr_pending.exists(func) &&
          axi_writes[i].issued <= flr_pending[func] + FlrIssueSlack)
        own_old[func] = 1;
    end
    foreach (own_old[f]) flr_own_wait[f]++;

    // Apply the handshakes of this cycle
    if (bsp_tb_top.awvalid && bsp_tb_top.awready) begin
      foreach (axi_writes[i])
        if (!axi_writes[i].address_taken) begin
          axi_writes[i].address_taken = 1;
          break;
        end
      axi_address_open = 0;
    end
    if (bsp_tb_top.wvalid && bsp_tb_top.wready) begin
      bit placed = 0;
      foreach (axi_writes[i])
        if (axi_writes[i].beats_taken < axi_writes[i].beats) begin
          axi_writes[i].beats_taken++;
          placed = 1;
          break;
        end
      if (!placed) axi_early_beats++;
    end
    if (b_taken && axi_writes.size() > 0) void'(axi_writes.pop_front());
  endfunction

  // Take the figures of one FLR in the cycle of its done
  function automatic void capture_flr_done(int func);
    flr_result_t result;
    longint unsigned dropped[$];
    longint unsigned tick_cycles = 256 * longint'((flr_timeout_ticks == 0) ? 1 : flr_timeout_ticks);
    if (!flr_pending.exists(func)) return;
    result.request_at = flr_pending[func];
    result.done_at = flr_done_cycle[func];
    result.last_completion = bsp_tb_top.u_host.last_completion(func);
    result.last_timeout = 0;
    result.timeout_floor = 0;

    // Dropped reads end no earlier than T and no later than T + 2 ticks after their header
    if (bsp_tb_top.u_host.timeout_log.exists(func)) dropped = bsp_tb_top.u_host.timeout_log[func];
    foreach (dropped[i]) begin
      if (dropped[i] > result.request_at + FlrIssueSlack) continue;
      if (dropped[i] + tick_cycles + 512 > result.last_timeout)
        result.last_timeout = dropped[i] + tick_cycles + 512;
      if (dropped[i] + tick_cycles > result.timeout_floor)
        result.timeout_floor = dropped[i] + tick_cycles;
    end
    result.open_reads = bsp_tb_top.u_host.open_reads(func);
    result.axi_wait = flr_own_holds_only ? flr_own_wait[func] : flr_wait[func];
    result.late_axi = flr_late_axi[func];
    result.late_first = flr_late_first.exists(func) ? flr_late_first[func] : "";
    result.last_request = bsp_tb_top.u_host.request_cycle.exists(func) ?
        bsp_tb_top.u_host.request_cycle[func] : 0;
    flr_results[func] = result;
    flr_pending.delete(func);
  endfunction

  always @(posedge bsp_tb_top.clk) begin
    if (!bsp_tb_top.rst_n) begin
      axi_writes.delete();
      axi_early_beats = 0;
      axi_address_open = 0;
      axi_read_open = 0;
    end else if (flr_watching) begin
      watch_axi_writes();
      for (int f = 0; f < int'(NumFunc); f++)
        if (bsp_tb_top.sb_flr_done[f]) begin
          flr_done_seen.push_back(f);
          flr_done_cycle[f] = cycle;
        end
    end
  end

  // Read the models after every update of the edge
  always @(negedge bsp_tb_top.clk) begin
    if (flr_watching) begin
      note_flr_requests();
      while (flr_done_seen.size() > 0) capture_flr_done(flr_done_seen.pop_front());
    end
  end

  // Check that a torn-down function started no AXI access and left no read without completions
  function automatic void check_teardown_quiet(int func, int late_axi, string late_first,
                                               int open_reads, string what);
    if (late_axi > 0)
      tb_error($sformatf("f%0d started %0d AXI accesses during its teardown, first %s", func,
                         late_axi, late_first));
    if (open_reads > 0)
      tb_error($sformatf("f%0d %s with %0d reads whose completions had not started", func, what,
                         open_reads));
  endfunction

  // Check one FLR done against the later of the request, the last completion and the last timeout
  task automatic flr_check(input int func, input longint unsigned limit = 100_000);
    longint unsigned stop = cycle + limit;
    longint unsigned request_at;
    longint unsigned from;
    longint late;
    flr_result_t result;
    int count;
    if (!bsp_tb_top.u_sb.flr_request_log.exists(func)) begin
      tb_error($sformatf("f%0d has no FLR request to check", func));
      return;
    end
    count = bsp_tb_top.u_sb.flr_request_log[func].size();
    request_at = bsp_tb_top.u_sb.flr_request_log[func][count - 1];
    while (!(flr_results.exists(func) && flr_results[func].request_at == request_at) &&
           cycle < stop)
      wait_cycles(1);
    if (!(flr_results.exists(func) && flr_results[func].request_at == request_at)) begin
      tb_error($sformatf("f%0d: no FLR done %0d cycles after its request", func,
                         cycle - request_at));
      return;
    end
    result = flr_results[func];
    from = result.request_at;
    if (result.last_completion > from) from = result.last_completion;
    if (result.last_timeout > from) from = result.last_timeout;
    late = longint'(result.done_at) - longint'(from) - longint'(result.axi_wait);
    tb_note($sformatf("f%0d FLR request %0d, last completion %0d, last timeout %0d, done %0d",
                      func, result.request_at, result.last_completion, result.last_timeout,
                      result.done_at));
    tb_note($sformatf("f%0d older AXI writes waited on the subordinate for %0d cycles", func,
                      result.axi_wait));
    tb_note($sformatf("measure: flr_done_cycles_f%0d %0d (target <= %0d)", func, late,
                      FlrDoneLimit));
    if (late > longint'(FlrDoneLimit))
      tb_error($sformatf("f%0d FLR done %0d cycles after its last completion, timeout or request",
                         func, late));
    check_teardown_quiet(func, result.late_axi, result.late_first, result.open_reads, "FLR done");
    if (result.last_request > result.request_at + FlrIssueSlack)
      tb_error($sformatf("f%0d request header accepted on RQ at %0d, during its teardown", func,
                         result.last_request));
    if (result.done_at < result.timeout_floor)
      tb_error($sformatf("f%0d FLR done at %0d, before a dropped read could time out at %0d", func,
                         result.done_at, result.timeout_floor));
  endtask

  // Every FLR request of the test got exactly one done
  function automatic void flr_final();
    foreach (bsp_tb_top.u_sb.flr_request_log[f]) begin
      int requests = bsp_tb_top.u_sb.flr_request_log[f].size();
      int dones = bsp_tb_top.u_sb.flr_done_count(f);
      if (requests != dones)
        tb_error($sformatf("f%0d: %0d FLR requests, %0d FLR done pulses", f, requests, dones));
    end
  endfunction

  // Stop expecting the records and messages still owed by a torn-down function
  function automatic void forget_function(int func);
    foreach (copies[i])
      if (copies[i].func == func && !copies[i].recorded) begin
        copies[i].recorded = 1;
        copies[i].seen_status = 32'hfd;
        copies[i].status = 32'hfd;
      end
    foreach (irq_owed[key]) if (key / 16 == func) irq_owed[key] = 0;
  endfunction

  // Request the FLR of every VF in the same cycle
  task automatic flr_every_vf();
    for (int f = 1; f < int'(NumFunc); f++) begin
      automatic int vf = f;
      fork
        bsp_tb_top.u_sb.flr(vf);
      join_none
    end
    wait fork;
  endtask

  // Post copies over one buffer pair that keep a queue busy and are never checked
  function automatic void add_repeat_load(int func, int queue, dir_e dir, addr_t iova,
                                          addr_t dev_off, int unsigned length, int count,
                                          bit fence);
    for (int n = 0; n < count; n++) begin
      post_copy(func, queue, dir, iova, dev_off, length, 0, 32'hfd, fence);
      copies[copies.size() - 1].recorded = 1;
      copies[copies.size() - 1].seen_status = 32'hfd;
    end
  endfunction

  function automatic int records_of(int func, int queue);
    int count = 0;
    foreach (record_log[i]) if (record_log[i].func == func && record_log[i].queue == queue) count++;
    return count;
  endfunction

  // Bytes moved per function at given moments, for share windows
  longint unsigned snap_read[int][int];
  longint unsigned snap_write[int][int];
  longint unsigned snap_cycle[int];

  function automatic void take_snapshot(int index);
    snap_read[index] = bsp_tb_top.u_host.read_total;
    snap_write[index] = bsp_tb_top.u_host.write_total;
    snap_cycle[index] = cycle;
  endfunction

  function automatic longint unsigned moved(int index, int func, bit write);
    if (write) return snap_write[index].exists(func) ? snap_write[index][func] : 0;
    return snap_read[index].exists(func) ? snap_read[index][func] : 0;
  endfunction

  // Compare each backlogged function's bytes in a window with its weighted share of the link.
  // The link is every byte moved in the window, torn-down functions included, and a share is
  // that total times the function's weight over the weights of the backlogged functions.
  function automatic void check_shares(int first, int last, int weights[int], string label,
                                       bit enforce);
    longint unsigned span = snap_cycle[last] - snap_cycle[first];
    for (int write = 0; write < 2; write++) begin
      string direction = (write != 0) ? "write" : "read";
      longint unsigned total = 0;
      int weight_sum = 0;
      real worst = 1.0e9;
      int worst_func = -1;
      for (int f = 0; f < int'(NumFunc); f++)
        total += moved(last, f, write != 0) - moved(first, f, write != 0);
      foreach (weights[f]) weight_sum += weights[f];
      foreach (weights[f]) begin
        real share = real'(total) * real'(weights[f]) / real'(weight_sum);
        real got = real'(moved(last, f, write != 0) - moved(first, f, write != 0));
        real ratio = (share > 0.0) ? got / share : 0.0;
        if (ratio < worst) begin
          worst = ratio;
          worst_func = f;
        end
        if (enforce && ratio < ShareFloor)
          tb_error($sformatf("%s %s share of f%0d weight %0d: %0.0f bytes, %0.1f%% of %0.0f",
                             label, direction, f, weights[f], got, 100.0 * ratio, share));
      end
      tb_note($sformatf("%s %s window of %0d cycles: %0d bytes, %0.1f%% of 64 bytes per cycle",
                        label, direction, span, total, 100.0 * real'(total) / real'(64 * span)));
      if (enforce)
        tb_note($sformatf("measure: %s_%s_share_worst %0.1f%% f%0d (target >= %0.0f%%)",
                          label, direction, 100.0 * worst, worst_func, 100.0 * ShareFloor));
      else
        tb_note($sformatf("measure: %s_%s_share_worst %0.1f%% f%0d (no target, reference window)",
                          label, direction, 100.0 * worst, worst_func));
    end
  endfunction

  // Bytes that came back from the host and have not reached the device yet
  function automatic longint device_backlog();
    longint backlog = 0;
    foreach (bsp_tb_top.u_host.read_total[f]) backlog += longint'(bsp_tb_top.u_host.read_total[f]);
    foreach (dev_windows[i]) backlog -= longint'(dev_windows[i].write_bytes);
    return backlog;
  endfunction

  // FLR of a VF whose data waits behind eight functions that fill the completion buffer
  task automatic test_flr_behind_other_drain();
    localparam longint BacklogFloor = 20480;
    int target = 8;
    longint backlog_peak = 0;
    longint unsigned stop;
    set_budget(500_000);
    bsp_tb_top.u_axi.w_stall_pct = 60;
    bsp_tb_top.u_axi.b_gap_pct = 30;
    bsp_tb_top.u_axi.b_latency = 40;
    init_dut();
    flr_watch_on();
    for (int f = 0; f <= target; f++) bring_up(f, 1, 1, 0, 4);

    // Queue H2D copies on the eight fillers and on the VF
    for (int f = 0; f <= target; f++) begin
      for (int n = 0; n < 6; n++) add_copy(f, 0, DIR_H2D, 16384, 4096, 4096, 0, 0, n == 5);
      ring_doorbell(f, 0);
    end
    tb_note("9 functions copying to the device, AXI W and B under random backpressure");

    // Reset the VF with a third of the buffer waiting for the device, which takes about 800 cycles
    // to drain, and with its own reads in flight and data just in
    stop = cycle + 60_000;
    while (cycle < stop && !(device_backlog() >= BacklogFloor &&
                             bsp_tb_top.u_host.open_reads(target) > 0 &&
                             cycle < bsp_tb_top.u_host.last_completion(target) + 16)) begin
      if (device_backlog() > backlog_peak) backlog_peak = device_backlog();
      wait_cycles(1);
    end
    if (cycle >= stop) begin
      tb_error($sformatf("no moment with f%0d reads in flight and %0d bytes waiting, peak %0d",
                         target, BacklogFloor, backlog_peak));
      return;
    end
    tb_note($sformatf("FLR f%0d with %0d reads open and %0d AXI write bursts outstanding", target,
                      bsp_tb_top.u_host.open_reads(target), axi_writes.size()));
    tb_note($sformatf("%0d bytes read from the host and not yet written to the device",
                      device_backlog()));
    bsp_tb_top.u_sb.flr(target);
    flr_check(target);

    // Every other function's copies land intact
    forget_function(target);
    wait_records(400_000);
    check_all();
    flr_final();
  endtask

  // FLR right after a leaf-level table read for the VF, which the host answers 600 cycles later
  task automatic test_flr_stale_walk();
    int vf = 1;
    addr_t page = DataIova + 64'h10_0000;
    addr_t entry;
    addr_t new_pa = func_pa(vf) + 64'h0500_0000;
    addr_t dev_off;
    longint unsigned stop;
    set_budget(150_000);
    init_dut();
    flr_watch_on();
    bring_up(vf, 1, 0);

    // Warm the upper levels and the ring and message translations
    add_copy(vf, 0, DIR_H2D, 4096);
    ring_doorbell(vf, 0);
    wait_records(30_000);
    wait_messages(10_000);

    // Watch the leaf-level read of a page in a leaf group not yet cached
    entry = table_at(vf, page, 2) + addr_t'(8 * ((page >> 12) & 511));
    bsp_tb_top.u_host.watch_base = entry & ~addr_t'(63);
    bsp_tb_top.u_host.watch_size = 64;
    dev_off = dev_alloc(vf, 4096);
    fill_source(vf, DIR_H2D, page, dev_off, 4096);
    post_copy(vf, 0, DIR_H2D, page, dev_off, 4096, 1);
    fork
      begin
        @(bsp_tb_top.u_host.watch_seen);
        bsp_tb_top.u_sb.flr_now(vf);
      end
    join_none
    ring_doorbell(vf, 0);
    stop = cycle + 20_000;
    while (!bsp_tb_top.u_sb.flr_request_log.exists(vf) && cycle < stop) wait_cycles(1);
    if (!bsp_tb_top.u_sb.flr_request_log.exists(vf)) begin
      tb_error($sformatf("no leaf-level table read at %h for f%0d", entry & ~addr_t'(63), vf));
      return;
    end
    tb_note($sformatf("table read tag %0d at %h accepted at %0d, FLR raised for the next cycle",
                      bsp_tb_top.u_host.watch_tag, entry & ~addr_t'(63),
                      bsp_tb_top.u_host.watch_accept));
    flr_check(vf);

    // FLR done must come before the stale walk's completion
    stop = cycle + 5000;
    while (bsp_tb_top.u_host.watch_done == 0 && cycle < stop) wait_cycles(1);
    if (bsp_tb_top.u_host.watch_done == 0) begin
      tb_error("the watched table read was never answered");
    end else if (flr_results.exists(vf)) begin
      longint unsigned done_at = flr_results[vf].done_at;
      tb_note($sformatf("measure: stale_walk_margin_f%0d %0d (target > 0, done before its reply)",
                        vf, longint'(bsp_tb_top.u_host.watch_done) - longint'(done_at)));
      if (done_at >= bsp_tb_top.u_host.watch_done)
        tb_error($sformatf("f%0d FLR done at %0d, not before the stale walk's completion at %0d",
                           vf, done_at, bsp_tb_top.u_host.watch_done));
    end

    // Move the page and copy from it again, so that a leaf kept from the stale walk would show
    forget_function(vf);
    map_leaf(vf, page, new_pa, 2, 1, 1);
    host_allow(vf, new_pa, 4096, 1);
    setup_vector(vf, 0);
    rewrite_data(vf, 32'hb5b1_0100);
    setup_queue(vf, 0, 5, 0);
    dev_off = dev_alloc(vf, 4096);
    fill_source(vf, DIR_H2D, page, dev_off, 4096);
    post_copy(vf, 0, DIR_H2D, page, dev_off, 4096, 1);
    ring_doorbell(vf, 0);
    wait_records(30_000);
    check_all();
    flr_final();
  endtask

  // FLR of every VF at once while the PF copies both ways
  task automatic test_flr_all_vfs_pf_traffic();
    int weights[int];
    int busy_vfs = 0;
    int started;
    longint unsigned stop;
    int load_count = 11;
    int unsigned load_bytes = 131072;
    addr_t shared_host;
    addr_t shared_dev;
    set_budget(600_000);
    init_dut();
    flr_watch_on();
    for (int f = 0; f < int'(NumFunc); f++) bring_up(f, f == 0 ? 10 : 1, 1, 0, 5);
    tb_note("64 functions up");

    // Checked PF copies on queues 0 and 1
    for (int n = 0; n < 6; n++) begin
      add_copy(0, 0, DIR_H2D, 16384, 4096, 4096, 0, 0, n == 5);
      add_copy(0, 1, DIR_D2H, 16384, 4096, 4096, 0, 0, n == 5);
    end

    // Fenced PF load keeps the PF backlogged, H2D on queues 2 to 5 and D2H on 6 to 9
    shared_host = host_alloc(0, load_bytes, 4096);
    shared_dev = dev_alloc(0, load_bytes, 4096);
    for (int q = 2; q < 6; q++)
      add_repeat_load(0, q, DIR_H2D, shared_host, dev_alloc(0, load_bytes, 4096), load_bytes,
                      load_count, 1);
    for (int q = 6; q < 10; q++)
      add_repeat_load(0, q, DIR_D2H, host_alloc(0, load_bytes, 4096), shared_dev, load_bytes,
                      load_count, 1);

    // Each VF copies one way, H2D on odd functions
    for (int f = 1; f < int'(NumFunc); f++)
      add_repeat_load(f, 0, (f % 2 == 1) ? DIR_H2D : DIR_D2H, host_alloc(f, 8192, 4096),
                      dev_alloc(f, 8192, 4096), 8192, 4, 1);
    for (int q = 0; q < 10; q++) ring_doorbell(0, q);
    for (int f = 1; f < int'(NumFunc); f++) ring_doorbell(f, 0);

    // Wait until every VF has its descriptors and has moved data
    stop = cycle + 60_000;
    do begin
      wait_cycles(64);
      started = 0;
      for (int f = 1; f < int'(NumFunc); f++)
        if (bsp_tb_top.u_host.read_total.exists(f) && bsp_tb_top.u_host.write_total.exists(f))
          started++;
    end while (started < int'(NumFunc) - 1 && cycle < stop);
    for (int f = 1; f < int'(NumFunc); f++) if (bsp_tb_top.u_host.open_reads(f) > 0) busy_vfs++;
    tb_note($sformatf("%0d of 63 VFs under way, %0d with reads open", started, busy_vfs));

    // Reset every VF in the same cycle, and start the share window there
    flr_every_vf();
    take_snapshot(0);
    for (int f = 1; f < int'(NumFunc); f++) flr_check(f);

    // The PF is the only backlogged function in the window, so its share is every byte moved
    while (cycle < snap_cycle[0] + ShareWindow) wait_cycles(64);
    take_snapshot(1);
    for (int q = 2; q < 10; q++)
      if (records_of(0, q) >= load_count)
        tb_error($sformatf("PF load on queue %0d ran out before the share window ended", q));
    weights[0] = 1;
    check_shares(0, 1, weights, "pf_teardown", 1);
    tb_note($sformatf("measure: pf_read_rate_teardown %0.1f%% (no target, of 64 bytes per cycle)",
                      100.0 * real'(moved(1, 0, 0) - moved(0, 0, 0)) / real'(64 * ShareWindow)));
    tb_note($sformatf("measure: pf_write_rate_teardown %0.1f%% (no target, of 64 bytes per cycle)",
                      100.0 * real'(moved(1, 0, 1) - moved(0, 0, 1)) / real'(64 * ShareWindow)));

    // The PF's copies, its load included, complete and match the model
    wait_records(300_000);
    stop = cycle + 300_000;
    for (int q = 2; q < 10; q++)
      while (records_of(0, q) < load_count && cycle < stop) wait_cycles(64);
    for (int q = 2; q < 10; q++)
      if (records_of(0, q) < load_count)
        tb_error($sformatf("PF load on queue %0d has %0d of %0d records", q, records_of(0, q),
                           load_count));
    check_all();
    flr_final();
  endtask

  // FLR of one VF while every function is backlogged with weights 1 to 8
  task automatic test_flr_share();
    int target = 7;
    int load_count = 30;
    int unsigned load_bytes = 32768;
    int weights[int];
    addr_t host_buffer[int];
    addr_t dev_buffer[int];
    set_budget(400_000);
    init_dut();
    model_off();
    flr_watch_on();
    bsp_tb_top.u_axi.check_targets = 0;
    for (int f = 0; f < int'(NumFunc); f++) begin
      bring_up(f, 2, 1, 0, 5);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfWeightReg)), longint'(1 + f % 8), 4);
      weights[f] = 1 + f % 8;
    end
    tb_note("64 functions up, weights 1 to 8");

    // Warm every translation with one copy per queue over the buffers of the load
    for (int f = 0; f < int'(NumFunc); f++)
      for (int q = 0; q < 2; q++) begin
        host_buffer[f * 2 + q] = host_alloc(f, load_bytes, 4096);
        dev_buffer[f * 2 + q] = dev_alloc(f, load_bytes, 4096);
        add_repeat_load(f, q, q == 0 ? DIR_H2D : DIR_D2H, host_buffer[f * 2 + q],
                        dev_buffer[f * 2 + q], 4096, 1, 0);
        ring_doorbell(f, q);
      end
    while (record_log.size() < 2 * int'(NumFunc) && cycle < bsp_tb_top.budget) wait_cycles(256);
    tb_note($sformatf("translations warm, %0d warming records in", record_log.size()));

    // Keep every function backlogged both ways with copies that are never checked
    for (int f = 0; f < int'(NumFunc); f++)
      for (int q = 0; q < 2; q++) begin
        add_repeat_load(f, q, q == 0 ? DIR_H2D : DIR_D2H, host_buffer[f * 2 + q],
                        dev_buffer[f * 2 + q], load_bytes, load_count, 0);
        ring_doorbell(f, q);
      end
    wait_cycles(8000);

    // Reference window with every function backlogged
    take_snapshot(0);
    wait_cycles(int'(ShareWindow));
    take_snapshot(1);
    check_shares(0, 1, weights, "before_flr", 0);

    // FLR at the start of the next window, which covers the whole teardown
    bsp_tb_top.u_sb.flr(target);
    take_snapshot(2);
    flr_check(target);
    while (cycle < snap_cycle[2] + ShareWindow) wait_cycles(64);
    take_snapshot(3);
    for (int f = 0; f < int'(NumFunc); f++)
      for (int q = 0; q < 2; q++)
        if (f != target && records_of(f, q) >= load_count + 1)
          tb_error($sformatf("f%0d queue %0d ran out of work before the share window ended", f, q));
    weights.delete(target);
    check_shares(2, 3, weights, "flr_share", 1);
    flr_final();
  endtask

  `BSP_TEST("test_flr_behind_other_drain", test_flr_behind_other_drain)
  `BSP_TEST("test_flr_stale_walk", test_flr_stale_walk)
  `BSP_TEST("test_flr_all_vfs_pf_traffic", test_flr_all_vfs_pf_traffic)
  `BSP_TEST("test_flr_share", test_flr_share)
