// Descriptor fetch tests

  // Functions 1 to 48 ring queues whose fetches wait, and the rest keep the walkers busy with
  // blocks that miss on every page. The last eight ring functions have their rings cached, so
  // their fetches wait for fetch entries rather than for walks.
  localparam int RingFirst = 1;
  localparam int RingFuncs = 48;
  localparam int WarmRingFuncs = 8;
  localparam int WalkLoadDepth = 6;
  localparam int WalkSettleCycles = 10000;
  localparam int FetchWaitCycles = 1500;

  // The host answers the walk-load rings late, so that their fetches hold every fetch entry
  localparam int SlowRingCycles = 8000;

  // Each walk-load block has a device page of its own among 128 in its direction's half of the
  // window, so that no two blocks in flight overlap and the model predicts every byte
  localparam int WalkLoadDevPages = 128;

  // No bound on a fetch's wait for a fetch entry is given, so the copies of the ring functions
  // are only held to this limit after their doorbells
  localparam longint unsigned FetchProgressLimit = 200_000;

  // An FLR runs the same function invalidation within the FLR bound, and a slow drain of another
  // function may not delay a command, so each command is held to that bound from the later of
  // its write and the last completion of its function
  localparam longint unsigned InvDoneLimit = FlrDoneLimit;

  // Cookie bits [19:16] of a descriptor left on a ring page that was moved away
  localparam logic [3:0] StaleMark = 4'h5;

  localparam addr_t MovedRingOffset = 64'h0300_0000;

  // A walk that took its walker just before a teardown may put its first read on RQ a few
  // cycles later
  localparam longint unsigned WalkStartSlack = 32;

  bit walk_load_running;
  int walk_load_funcs[$];
  longint unsigned fetch_rung_at;
  addr_t tables_low[int];
  addr_t tables_high[int];

  function automatic bit ring_func(int func);
    return func >= RingFirst && func < RingFirst + RingFuncs;
  endfunction

  function automatic bit warm_ring(int func);
    return func >= RingFirst + RingFuncs - WarmRingFuncs && ring_func(func);
  endfunction

  function automatic bit is_fetch_tag(int tag);
    return tag >= int'(FirstFetchTag) && tag < int'(FirstDataTag);
  endfunction

  // Table read that holds the leaf of a ring's first page
  function automatic addr_t ring_leaf_line(int func);
    addr_t iova = queues[func * 16].desc_iova;
    return (table_at(func, iova, 2) + addr_t'(8 * ((iova >> 12) & 511))) & ~addr_t'(63);
  endfunction

  // Fetches of a function accepted on RQ from a cycle on, inside a page or anywhere
  function automatic int fetches_of(int func, longint unsigned from, addr_t page = '1);
    int count = 0;
    foreach (bsp_tb_top.u_host.read_log[i]) begin
      if (bsp_tb_top.u_host.read_log[i].func != func ||
          !is_fetch_tag(bsp_tb_top.u_host.read_log[i].tag) ||
          bsp_tb_top.u_host.read_log[i].cycle < from)
        continue;
      if (page == '1 || (bsp_tb_top.u_host.read_log[i].start & ~addr_t'(4095)) == page) count++;
    end
    return count;
  endfunction

  function automatic int writes_to_page(int func, longint unsigned from, addr_t page);
    int count = 0;
    foreach (bsp_tb_top.u_host.write_log[i])
      if (bsp_tb_top.u_host.write_log[i].func == func &&
          bsp_tb_top.u_host.write_log[i].cycle >= from &&
          (bsp_tb_top.u_host.write_log[i].start & ~addr_t'(4095)) == page)
        count++;
    return count;
  endfunction

  // Table reads of a function's tables accepted in a span of cycles
  function automatic int table_reads_of(int func, longint unsigned from,
                                        longint unsigned stop_at = '1);
    int count = 0;
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) &&
          bsp_tb_top.u_host.read_log[i].cycle >= from &&
          bsp_tb_top.u_host.read_log[i].cycle < stop_at &&
          bsp_tb_top.u_host.read_log[i].start >= tables_low[func] &&
          bsp_tb_top.u_host.read_log[i].start < tables_high[func])
        count++;
    return count;
  endfunction

  // Reads of a function's root table, each the first read of a walk, accepted in a span
  function automatic int walks_started(int func, longint unsigned from, longint unsigned stop_at);
    int count = 0;
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) &&
          bsp_tb_top.u_host.read_log[i].cycle >= from &&
          bsp_tb_top.u_host.read_log[i].cycle < stop_at &&
          (bsp_tb_top.u_host.read_log[i].start & ~addr_t'(4095)) == xlat_root[func])
        count++;
    return count;
  endfunction

  function automatic int fetch_tags_open();
    int count = 0;
    foreach (bsp_tb_top.u_host.tag_busy[tag]) if (is_fetch_tag(tag)) count++;
    return count;
  endfunction

  function automatic bit line_read(addr_t line);
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].tag < int'(NumWalkTag) &&
          bsp_tb_top.u_host.read_log[i].start == line)
        return 1;
    return 0;
  endfunction

  // Reads of a function into a page whose completions have not all gone out
  function automatic int reads_open_in(int func, addr_t page);
    int count = 0;
    foreach (bsp_tb_top.u_host.held_reads[i])
      if (bsp_tb_top.u_host.held_reads[i].func == func &&
          (bsp_tb_top.u_host.held_reads[i].start & ~addr_t'(4095)) == page)
        count++;
    foreach (bsp_tb_top.u_host.reads[i])
      if (bsp_tb_top.u_host.reads[i].func == func &&
          (bsp_tb_top.u_host.reads[i].start & ~addr_t'(4095)) == page)
        count++;
    return count;
  endfunction

  // Name the copies still without a record
  function automatic void note_missing();
    int shown = 0;
    foreach (copies[i])
      if (!copies[i].recorded && shown < 8) begin
        tb_note($sformatf("no record yet for f%0d q%0d cookie %h", copies[i].func, copies[i].queue,
                          copies[i].cookie));
        shown++;
      end
  endfunction

  // Tell the model that a queue's record ring moved after its doorbell
  function automatic void model_ring_moved(int func, int queue, bit old_allowed);
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.record_ring_moved(func, queue, old_allowed);
`endif
  endfunction

  // Walk load

  // Post the next block of a walk-load queue on a host page not yet cached
  function automatic void feed_walk_load(int func, int queue);
    int key = func * 16 + queue;
    int n = noise_fed.exists(key) ? noise_fed[key] : 0;
    addr_t dev_off = addr_t'(queue) * (DevWindowSize / 2) +
                     addr_t'(n % WalkLoadDevPages) * 64'h1000;
    post_load(func, queue, queue == 0 ? DIR_H2D : DIR_D2H, miss_block(func, queue, n), dev_off,
              4096);
    noise_fed[key] = n + 1;
  endfunction

  // Keep every walk-load queue topped up while the test runs
  task automatic keep_walkers_busy();
    int seen = record_log.size();
    while (walk_load_running) begin
      while (seen < record_log.size()) begin
        int key = record_log[seen].func * 16 + record_log[seen].queue;
        noise_done[key] = (noise_done.exists(key) ? noise_done[key] : 0) + 1;
        seen++;
      end
      foreach (walk_load_funcs[i])
        for (int q = 0; q < 2; q++)
          if (noise_outstanding(walk_load_funcs[i], q) < WalkLoadDepth) begin
            while (noise_outstanding(walk_load_funcs[i], q) < WalkLoadDepth)
              feed_walk_load(walk_load_funcs[i], q);
            post_doorbell(walk_load_funcs[i], q);
          end
      wait_cycles(64);
    end
  endtask

  // Stop feeding and wait for the record of every walk-load block, which the model expects
  task automatic drain_walk_load(input longint unsigned limit);
    longint unsigned stop;
    int owed;
    walk_load_running = 0;
    wait_cycles(64);
    stop = cycle + limit;
    do begin
      owed = 0;
      foreach (walk_load_funcs[i])
        for (int q = 0; q < 2; q++) begin
          int key = walk_load_funcs[i] * 16 + q;
          int fed = noise_fed.exists(key) ? noise_fed[key] : 0;
          int done_count = queue_records(walk_load_funcs[i], q);
          if (done_count < fed) owed += fed - done_count;
        end
      if (owed > 0) wait_cycles(256);
    end while (owed > 0 && cycle < stop);
    if (owed > 0) tb_error($sformatf("%0d walk-load blocks without a record after %0d cycles",
                                     owed, limit));
    else tb_note("walk load drained");
  endtask

  // Bring every function up, warm the rings of the last ring functions, start the walk load and
  // ring two checked copies on each ring function, warm ones last
  task automatic start_fetch_waits();
    walk_load_funcs.delete();
    noise_fed.delete();
    noise_done.delete();
    for (int f = 0; f < int'(NumFunc); f++) begin
      tables_low[f] = next_page;
      if (ring_func(f)) bring_up(f, 1, 1, 0, 5);
      else bring_up(f, 2, 0, 0, MissLog2);
      tables_high[f] = next_page;
      if (!ring_func(f)) walk_load_funcs.push_back(f);
    end
    foreach (walk_load_funcs[i])
      for (int q = 0; q < 2; q++)
        bsp_tb_top.u_host.range_latency(host_pa(walk_load_funcs[i],
                                                queues[walk_load_funcs[i] * 16 + q].desc_iova, 0),
                                        64'h1000, SlowRingCycles);
    tb_note($sformatf("%0d ring functions and %0d walk-load functions up", RingFuncs,
                      walk_load_funcs.size()));

    // Warm rings
    for (int f = RingFirst; f < RingFirst + RingFuncs; f++)
      if (warm_ring(f)) begin
        add_copy(f, 0, DIR_H2D, 256);
        ring_doorbell(f, 0);
      end
    wait_records(40_000);
    wait_messages(5000);
    tb_note($sformatf("rings of f%0d to f%0d cached", RingFirst + RingFuncs - WarmRingFuncs,
                      RingFirst + RingFuncs - 1));

    // Start the walk load
    walk_load_running = 1;
    fork
      keep_walkers_busy();
    join_none
    wait_cycles(WalkSettleCycles);
    tb_note($sformatf("walk load running, %0d table reads and %0d fetch entries in use",
                      table_reads_since(0), fetch_tags_open()));

    // Ring every ring function
    for (int f = RingFirst; f < RingFirst + RingFuncs; f++)
      for (int n = 0; n < 2; n++)
        add_copy(f, 0, (f + n) % 2 == 0 ? DIR_H2D : DIR_D2H, 512 + 64 * n, 64, 64, f % 7, n * 3);
    fetch_rung_at = cycle;
    for (int f = RingFirst; f < RingFirst + RingFuncs; f++) if (!warm_ring(f)) post_doorbell(f, 0);
    for (int f = RingFirst; f < RingFirst + RingFuncs; f++) if (warm_ring(f)) post_doorbell(f, 0);
    wait_cycles(FetchWaitCycles);
  endtask

  // Ring functions whose fetch has not reached RQ, cold ones only if their leaf was never read
  function automatic void waiting_fetches(output int cold[$], output int warm[$]);
    cold.delete();
    warm.delete();
    for (int f = RingFirst; f < RingFirst + RingFuncs; f++) begin
      if (fetches_of(f, fetch_rung_at) > 0) continue;
      if (warm_ring(f)) warm.push_back(f);
      else if (!line_read(ring_leaf_line(f))) cold.push_back(f);
    end
  endfunction

  // Reset, ring the ring functions and find those whose fetches still wait. With fewer than two
  // cold and two warm ones the stimulus missed, so the walk load is stopped for the test to end.
  task automatic start_waiting_fetches(input bit watch_flr, output int cold[$],
                                       output int warm[$], output bit found);
    set_budget(600_000);
    init_dut();
    if (watch_flr) flr_watch_on();
    bsp_tb_top.u_axi.check_targets = 0;
    start_fetch_waits();
    waiting_fetches(cold, warm);
    tb_note($sformatf("%0d cold and %0d warm fetches still waiting %0d cycles after the doorbells, %0d fetch entries in use",
                      cold.size(), warm.size(), cycle - fetch_rung_at, fetch_tags_open()));
    found = cold.size() >= 2 && warm.size() >= 2;
    if (!found) begin
      tb_error("fewer than two cold and two warm fetches waiting, so the stimulus missed");
      walk_load_running = 0;
    end
  endtask

  // Wait for every checked copy of the ring functions within the progress limit
  task automatic wait_ring_progress(input string stage);
    longint unsigned stop = fetch_rung_at + FetchProgressLimit;
    while (records_missing() > 0 && cycle < stop) wait_cycles(64);
    if (records_missing() > 0) begin
      note_missing();
      tb_error($sformatf("%s: %0d of %0d records missing %0d cycles after the doorbells", stage,
                         records_missing(), copies.size(), cycle - fetch_rung_at));
    end else begin
      tb_note($sformatf("%s: all records in %0d cycles after the doorbells", stage,
                        cycle - fetch_rung_at));
    end
  endtask

  // Point both rings of a function's queue 0 at new pages and keep its descriptors there. A cold
  // ring's old page gets marked cookies, because its leaf was never read and no fetch may use it.
  function automatic void move_rings(int func, output addr_t desc_old, output addr_t cpl_old);
    queue_state_t state = queues[func * 16];
    addr_t desc_new = func_pa(func) + MovedRingOffset;
    addr_t cpl_new = desc_new + 64'h1000;
    ring_t ring;
    desc_old = host_pa(func, state.desc_iova, 0);
    cpl_old = host_pa(func, state.cpl_iova, 1);

    // Copy the ring and clear the new record page
    for (int i = 0; i < 4096; i += 8) begin
      stim_host64(desc_new + addr_t'(i), host_mem.read64(desc_old + addr_t'(i)));
      stim_host64(cpl_new + addr_t'(i), 0);
    end
    if (!warm_ring(func))
      for (int p = 0; p < state.position; p++) begin
        int unsigned cookie = host_mem.read32(desc_old + addr_t'(32 * p + 24));
        cookie[19:16] = StaleMark;
        stim_host32(desc_old + addr_t'(32 * p + 24), cookie);
      end

    // Change the leaves
    map_range(func, state.desc_iova, desc_new, 64'h1000, 2, 1, 0);
    map_range(func, state.cpl_iova, cpl_new, 64'h1000, 2, 1, 1);
    ring.func = func;
    ring.queue = 0;
    ring.base = cpl_new;
    ring.entries = 1 << state.log2;
    rings.push_back(ring);
    model_ring_moved(func, 0, warm_ring(func));
  endfunction

  // Invalidation of ring translations while fetches wait

  task automatic test_inv_ring_fetches_waiting();
    int cold[$];
    int warm[$];
    int targets[$];
    int still_waiting = 0;
    addr_t desc_old[4];
    addr_t cpl_old[4];
    longint unsigned written[4];
    longint unsigned done_at[4];
    longint unsigned last_read[4];
    longint unsigned counted_from[$];
    longint unsigned data;
    longint unsigned stop;
    longint unsigned worst = 0;
    longint unsigned last_done;
    int earlier;
    int stale = 0;
    bit found;
    start_waiting_fetches(0, cold, warm, found);
    if (!found) return;

    // Pick two cold and two warm functions whose fetches still wait
    targets.push_back(cold[0]);
    targets.push_back(warm[0]);
    targets.push_back(cold[cold.size() - 1]);
    targets.push_back(warm[warm.size() - 1]);

    // Move the rings, then invalidate by range for the first two and by function for the others
    foreach (targets[i]) move_rings(targets[i], desc_old[i], cpl_old[i]);
    read_inv_status(data);
    earlier = inv_done(data);
    foreach (targets[i]) begin
      if (i < 2) begin
        reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), queues[targets[i] * 16].desc_iova);
        reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                  longint'(bsp_dpi_inv_cmd(InvScopeRange, targets[i], 3)), 4);
      end else begin
        reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                  longint'(bsp_dpi_inv_cmd(InvScopeFunc, targets[i], 0)), 4);
      end
      written[i] = bsp_tb_top.u_mmio.accepted_at(bsp_tb_top.u_mmio.last_id());
      tb_note($sformatf("f%0d rings moved, %s invalidation accepted at %0d", targets[i],
                        i < 2 ? "range" : "function", written[i]));
    end
    for (int f = RingFirst; f < RingFirst + RingFuncs; f++)
      if (fetches_of(f, fetch_rung_at) == 0) still_waiting++;
    tb_note($sformatf("measure: fetches_waiting_at_invalidation %0d of %0d (no target)",
                      still_waiting, RingFuncs));

    // Note when DONE passes each count and the last completion of each target meanwhile
    foreach (done_at[i]) begin
      done_at[i] = 0;
      last_read[i] = 0;
    end
    stop = cycle + 40_000;
    do begin
      read_inv_status(data);
      for (int i = 0; i < 4; i++) begin
        if (done_at[3] == 0) last_read[i] = bsp_tb_top.u_host.last_completion(targets[i]);
        if (done_at[i] == 0 && inv_done(data) - earlier >= i + 1) done_at[i] = cycle;
      end
    end while (done_at[3] == 0 && cycle < stop);
    last_done = done_at[3];
    if (last_done == 0) begin
      tb_error($sformatf("only %0d of 4 invalidations done %0d cycles after the last one",
                         inv_done(data) - earlier, cycle - written[3]));
      last_done = cycle;
    end

    // Expect no read through an old ring leaf still in flight once every command is done
    foreach (targets[i])
      if (reads_open_in(targets[i], desc_old[i]) > 0)
        tb_error($sformatf("f%0d has %0d fetches of its old ring page %h in flight at DONE",
                           targets[i], reads_open_in(targets[i], desc_old[i]), desc_old[i]));

    // Commands may complete out of order, so compare the k-th done with the k-th earliest start,
    // each start being the later of the write and the target's last completion before the done
    foreach (targets[i]) begin
      counted_from.push_back(written[i] > last_read[i] ? written[i] : last_read[i]);
      tb_note($sformatf("f%0d: command at %0d, last completion %0d, %0d fetches of the old ring before the done",
                        targets[i], written[i], last_read[i],
                        fetches_of(targets[i], written[i], desc_old[i]) -
                        fetches_of(targets[i], last_done, desc_old[i])));
    end
    counted_from.sort();
    for (int i = 0; i < 4 && done_at[i] != 0; i++) begin
      longint unsigned took = done_at[i] > counted_from[i] ? done_at[i] - counted_from[i] : 0;
      tb_note($sformatf("invalidation count %0d reached at %0d, %0d cycles after its start", i + 1,
                        done_at[i], took));
      if (took > worst) worst = took;
      if (took > InvDoneLimit)
        tb_error($sformatf("invalidation count %0d reached %0d cycles after the start at %0d", i + 1,
                           took, counted_from[i]));
    end
    tb_note($sformatf("measure: inv_done_cycles_fetches_waiting %0d (target <= %0d)", worst,
                      InvDoneLimit));

    // Hand over one more copy on each moved ring, after the commands completed
    foreach (targets[i]) begin
      add_copy(targets[i], 0, DIR_H2D, 256);
      ring_doorbell(targets[i], 0);
    end
    wait_ring_progress("after the invalidations");
    wait_messages(5000);

    // Expect the new pages only, and no record of a descriptor left on a cold ring's old page
    foreach (targets[i]) begin
      int old_fetches = fetches_of(targets[i], warm_ring(targets[i]) ? last_done : 0, desc_old[i]);
      int new_fetches = fetches_of(targets[i], last_done, func_pa(targets[i]) + MovedRingOffset);
      int old_records = writes_to_page(targets[i], warm_ring(targets[i]) ? last_done : 0,
                                       cpl_old[i]);
      tb_note($sformatf("f%0d (%s): %0d fetches of the old ring page, %0d of the new one after DONE",
                        targets[i], warm_ring(targets[i]) ? "warm" : "cold", old_fetches,
                        new_fetches));
      if (old_fetches > 0)
        tb_error($sformatf("f%0d fetched %0d times from its old ring page %h", targets[i],
                           old_fetches, desc_old[i]));
      if (new_fetches == 0)
        tb_error($sformatf("f%0d has no fetch of its new ring page after the invalidation",
                           targets[i]));
      if (old_records > 0)
        tb_error($sformatf("f%0d wrote %0d records to its old record page %h", targets[i],
                           old_records, cpl_old[i]));
    end
    foreach (record_log[i])
      if (record_log[i].cookie[19:16] == StaleMark) stale++;
    if (stale > 0) tb_error($sformatf("%0d records of descriptors from old ring pages", stale));
    drain_walk_load(100_000);
    check_all();
    if (faults_seen.size() > 0) tb_error($sformatf("%0d faults logged", faults_seen.size()));
  endtask

  // Teardown of functions whose fetches wait

  // Written from forked processes, so kept outside the task
  longint unsigned torn_at[int];
  int teardowns_pending;

  // Tear down two cold and two warm waiting functions at once, by FLR or bus-master clear
  task automatic teardown_fetches_waiting(input bit use_flr);
    int cold[$];
    int warm[$];
    int targets[$];
    longint unsigned rerun_at;
    bit torn[int];
    bit found;
    start_waiting_fetches(1, cold, warm, found);
    if (!found) return;
    targets.push_back(cold[0]);
    targets.push_back(cold[cold.size() - 1]);
    targets.push_back(warm[0]);
    targets.push_back(warm[warm.size() - 1]);
    foreach (targets[i]) torn[targets[i]] = 1;

    // Tear the four down, FLRs in one cycle and bus-master clears in four cycles in a row, because
    // bits of sb_bme_i written from concurrent calls at one edge can overwrite each other. A
    // counter stands in for wait fork, which would also wait for the walk load.
    torn_at.delete();
    teardowns_pending = targets.size();
    foreach (targets[i]) begin
      automatic int func = targets[i];
      automatic int delay = use_flr ? 0 : i;
      fork
        begin
          wait_cycles(delay);
          torn_at[func] = cycle + 1;
          if (use_flr) bsp_tb_top.u_sb.flr(func);
          else bme_clear_check(func);
          teardowns_pending--;
        end
      join_none
    end
    while (teardowns_pending > 0) wait_cycles(1);
    if (use_flr) foreach (targets[i]) flr_check(targets[i], 20_000);
    rerun_at = cycle;

    // Expect no fetch on RQ and no walk started for them after the teardown began
    foreach (targets[i]) begin
      longint unsigned from = torn_at[targets[i]] + FlrIssueSlack;
      int late = fetches_of(targets[i], from);
      int walks = walks_started(targets[i], torn_at[targets[i]] + WalkStartSlack, rerun_at);
      tb_note($sformatf("f%0d: %0d table reads of its tables and %0d walks started after the teardown began",
                        targets[i], table_reads_of(targets[i], from, rerun_at), walks));
      if (late > 0)
        tb_error($sformatf("f%0d: %0d fetches reached RQ after its teardown began", targets[i],
                           late));
      if (walks > 0)
        tb_error($sformatf("f%0d: %0d walks started more than %0d cycles into its teardown",
                           targets[i], walks, WalkStartSlack));
    end

    // Run the torn-down functions again. After an FLR use queue 1, so that no cookie of a forgotten
    // copy comes back.
    foreach (targets[i]) begin
      if (use_flr) begin
        forget_function(targets[i]);
        setup_vector(targets[i], 0);
        setup_queue(targets[i], 1, 5, 0);
        add_copy(targets[i], 1, DIR_H2D, 512);
        ring_doorbell(targets[i], 1);
      end else begin
        expect_halt(targets[i], 0, ST_GATE_DROP);
        bsp_tb_top.u_sb.set_bme(targets[i], 1);
        wait_cycles(16);
        restart_queue(targets[i], 0);
      end
    end
    wait_ring_progress("after the teardowns");
    wait_messages(5000);
    drain_walk_load(100_000);
    check_all();
    foreach (faults_seen[i])
      if (!torn.exists(faults_seen[i].func))
        tb_error($sformatf("fault kind %0d of f%0d, which was not torn down", faults_seen[i].kind,
                           faults_seen[i].func));
    if (use_flr) flr_final();
  endtask

  task automatic test_flr_fetches_waiting();
    teardown_fetches_waiting(1);
  endtask

  task automatic test_bme_clear_fetches_waiting();
    teardown_fetches_waiting(0);
  endtask

  // Ring lookups of many queues beside cached rings

  // f9 rings 16 queues whose ring pages were never walked. Sixteen crowd functions ring 4 such
  // queues each, with every table read answered late, so their lookups hold their places long.
  // f62 rings one such queue beside three cached ones, and f63 four cached queues.
  localparam int ManyFunc = 9;
  localparam int ManyQueues = 16;
  localparam int CrowdFirst = 16;
  localparam int CrowdFuncs = 16;
  localparam int CrowdQueues = 4;
  localparam int MixedFunc = 62;
  localparam int CachedFunc = 63;
  localparam int CachedQueues = 4;
  localparam int SlowTableCycles = 2000;
  localparam int CrowdSettleCycles = 1500;
  localparam int PlaceCopyBytes = 256;

  // Functions whose ring lookups miss during the measurement
  localparam int PlaceWalkingFuncs = CrowdFuncs + 2;

  // Host latency plus the RQ and RC transfer of one read
  localparam longint unsigned ReadOverhead = 40;

  bit fetch_watching;
  int fetch_open_peak[int];

  // A lookup of a queue's ring, record or data page that misses waits for at most one walk of
  // every other walking function per turn of its own function, whose waiting lookups take its
  // turns in rotation. A function with q such queues makes at most 2q + 1 such lookups, so at
  // most (2q + 1) walks of each of the walking functions start first on the 7 walkers open to
  // copies, each walk being at most three table reads. The fetch, the data read and the record
  // add three read trips, and the 32 fetch tags one more trip for every 32 fetches of the test.
  function automatic longint unsigned first_record_bound(int queue_count, int fetch_count);
    longint unsigned walks = longint'(2 * queue_count + 1) * PlaceWalkingFuncs;
    longint unsigned walk_cycles = 3 * (longint'(SlowTableCycles) + ReadOverhead);
    longint unsigned trip = longint'(bsp_tb_top.u_host.latency) + ReadOverhead;
    return ((walks + 6) / 7 + 1) * walk_cycles + 3 * trip +
           longint'(fetch_count / int'(NumFetchTag) + 1) * trip;
  endfunction

  // Count each function's fetches from their header on RQ to their last completion
  task automatic watch_fetches_open();
    int owner[int];
    longint unsigned since[int];
    int open[int];
    fetch_open_peak.delete();
    while (fetch_watching) begin
      int ended[$];
      ended.delete();
      @(posedge bsp_tb_top.clk);
      foreach (owner[tag])
        if (since[tag] < cycle && !bsp_tb_top.u_host.tag_busy.exists(tag)) ended.push_back(tag);
      foreach (ended[i]) begin
        open[owner[ended[i]]]--;
        owner.delete(ended[i]);
        since.delete(ended[i]);
      end
      if (bsp_tb_top.rq_hdr_valid && bsp_tb_top.rq_hdr_ready) begin
        mem_hdr_t header = mem_hdr_t'(bsp_tb_top.rq_hdr);
        int func = int'(bsp_tb_top.rq_hdr_func);
        if (!header.dw0.fmt[1] && is_fetch_tag(int'(header.tag))) begin
          owner[int'(header.tag)] = func;
          since[int'(header.tag)] = cycle;
          open[func] = (open.exists(func) ? open[func] : 0) + 1;
          if (!fetch_open_peak.exists(func) || open[func] > fetch_open_peak[func])
            fetch_open_peak[func] = open[func];
        end
      end
    end
  endtask

  // First record of a queue at or after a cycle, 0 when none
  function automatic longint unsigned first_record_at(int func, int queue, longint unsigned from);
    foreach (record_log[i])
      if (record_log[i].func == func && record_log[i].queue == queue && record_log[i].cycle >= from)
        return record_log[i].cycle;
    return 0;
  endfunction

  // Check one group of queues against a bound from their doorbells
  function automatic longint unsigned check_first_records(int func, int first_queue,
                                                          int queue_count,
                                                          longint unsigned rung,
                                                          longint unsigned bound,
                                                          string what);
    longint unsigned worst = 0;
    for (int q = first_queue; q < first_queue + queue_count; q++) begin
      longint unsigned at = first_record_at(func, q, rung);
      if (at == 0) begin
        tb_error($sformatf("%s f%0d q%0d has no record %0d cycles after its doorbell", what, func,
                           q, cycle - rung));
        continue;
      end
      if (at - rung > bound)
        tb_error($sformatf("%s f%0d q%0d got its first record %0d cycles after its doorbell, over %0d",
                           what, func, q, at - rung, bound));
      if (at - rung > worst) worst = at - rung;
    end
    return worst;
  endfunction

  task automatic test_queue_places_shared();
    int fetch_count;
    longint unsigned crowd_rung;
    longint unsigned rung;
    longint unsigned stop;
    longint unsigned many_bound;
    longint unsigned crowd_bound;
    longint unsigned mixed_bound;
    longint unsigned worst;
    longint unsigned many_worst;
    longint unsigned crowd_worst = 0;
    longint unsigned mixed_worst = 0;
    int measured[$];
    set_budget(900_000);
    init_dut();
    bsp_tb_top.u_axi.check_targets = 0;

    // Bring the functions up and slow every table read of the crowd
    for (int f = 0; f < int'(NumFunc); f++) begin
      tables_low[f] = next_page;
      if (f == ManyFunc) bring_up(f, ManyQueues, 1, 0, 4);
      else if (f >= CrowdFirst && f < CrowdFirst + CrowdFuncs) bring_up(f, CrowdQueues, 1, 0, 4);
      else if (f == MixedFunc || f == CachedFunc) bring_up(f, CachedQueues, 1, 0, 4);
      tables_high[f] = next_page;
    end
    for (int f = CrowdFirst; f < CrowdFirst + CrowdFuncs; f++)
      bsp_tb_top.u_host.range_latency(tables_low[f], tables_high[f] - tables_low[f],
                                      SlowTableCycles);

    // Cache the rings, record pages, data and message pages of the cached queues
    for (int q = 0; q < CachedQueues; q++) begin
      add_copy(CachedFunc, q, DIR_H2D, PlaceCopyBytes);
      ring_doorbell(CachedFunc, q);
      if (q > 0) begin
        add_copy(MixedFunc, q, DIR_H2D, PlaceCopyBytes);
        ring_doorbell(MixedFunc, q);
      end
    end
    wait_records(40_000);
    wait_messages(5000);
    bsp_tb_top.u_host.range_latency(tables_low[MixedFunc],
                                    tables_high[MixedFunc] - tables_low[MixedFunc],
                                    SlowTableCycles);
    tb_note($sformatf("f%0d q0 to q%0d and f%0d q1 to q%0d cached", CachedFunc, CachedQueues - 1,
                      MixedFunc, CachedQueues - 1));
    fetch_watching = 1;
    fork
      watch_fetches_open();
    join_none

    // Ring every queue of f9 and of the crowd on rings never walked
    for (int q = 0; q < ManyQueues; q++) begin
      add_copy(ManyFunc, q, DIR_H2D, PlaceCopyBytes);
      add_copy(ManyFunc, q, DIR_D2H, PlaceCopyBytes);
    end
    for (int f = CrowdFirst; f < CrowdFirst + CrowdFuncs; f++)
      for (int q = 0; q < CrowdQueues; q++) add_copy(f, q, q % 2 == 0 ? DIR_H2D : DIR_D2H,
                                                     PlaceCopyBytes);
    crowd_rung = cycle;
    for (int q = 0; q < ManyQueues; q++) post_doorbell(ManyFunc, q);
    for (int f = CrowdFirst; f < CrowdFirst + CrowdFuncs; f++)
      for (int q = 0; q < CrowdQueues; q++) post_doorbell(f, q);
    wait_cycles(CrowdSettleCycles);
    tb_note($sformatf("%0d table reads and %0d fetches of f%0d and the crowd %0d cycles after their doorbells",
                      table_reads_since(crowd_rung), fetch_tags_open(), ManyFunc,
                      cycle - crowd_rung));

    // Ring a small copy on every queue of f62 and f63, with f62 q0 on a ring never walked
    for (int q = 0; q < CachedQueues; q++) begin
      add_copy(MixedFunc, q, DIR_H2D, PlaceCopyBytes);
      if (q > 0) measured.push_back(copies.size() - 1);
      add_copy(CachedFunc, q, DIR_H2D, PlaceCopyBytes);
      measured.push_back(copies.size() - 1);
    end
    rung = cycle;
    for (int q = 0; q < CachedQueues; q++) begin
      post_doorbell(CachedFunc, q);
      post_doorbell(MixedFunc, q);
    end

    // Time the cached copies from their doorbells to their records
    stop = rung + 20_000;
    do begin
      int open_copies = 0;
      foreach (measured[i]) if (!copies[measured[i]].recorded) open_copies++;
      if (open_copies == 0) break;
      wait_cycles(16);
    end while (cycle < stop);
    worst = 0;
    foreach (measured[i]) begin
      copy_t entry = copies[measured[i]];
      longint unsigned at = first_record_at(entry.func, entry.queue, rung);
      if (!entry.recorded || at == 0) begin
        tb_error($sformatf("cached copy of f%0d q%0d has no record %0d cycles after its doorbell",
                           entry.func, entry.queue, cycle - rung));
        continue;
      end
      tb_note($sformatf("cached copy of f%0d q%0d took %0d cycles from its doorbell to its record",
                        entry.func, entry.queue, at - rung));

      // No bound covers a cached queue whose own function has a ring walking, so f62's copies
      // are only reported
      if (entry.func == MixedFunc) begin
        if (at - rung > mixed_worst) mixed_worst = at - rung;
        continue;
      end
      if (at - rung > worst) worst = at - rung;
      if (at - rung > SmallCopyTarget)
        tb_error($sformatf("cached copy of f%0d q%0d took %0d cycles, over %0d", entry.func,
                           entry.queue, at - rung, SmallCopyTarget));
    end
    tb_note($sformatf("f%0d and f%0d read %0d and %0d of their tables while their cached copies ran",
                      CachedFunc, MixedFunc, table_reads_of(CachedFunc, rung, cycle),
                      table_reads_of(MixedFunc, rung, cycle)));
    tb_note($sformatf("measure: queue_places_cached_copy_cycles %0d (target <= %0d)", worst,
                      SmallCopyTarget));
    tb_note($sformatf("measure: queue_places_walking_neighbour_cycles %0d (no target)",
                      mixed_worst));

    // Wait for every record within the largest bound, then check each group of queues
    fetch_count = 2 * ManyQueues + CrowdFuncs * CrowdQueues + 2 * CachedQueues;
    many_bound = first_record_bound(ManyQueues, fetch_count);
    crowd_bound = first_record_bound(CrowdQueues, fetch_count);
    mixed_bound = first_record_bound(1, fetch_count);
    stop = crowd_rung + many_bound;
    while (records_missing() > 0 && cycle < stop) wait_cycles(256);
    note_missing();
    many_worst = check_first_records(ManyFunc, 0, ManyQueues, crowd_rung, many_bound, "many");
    for (int f = CrowdFirst; f < CrowdFirst + CrowdFuncs; f++) begin
      longint unsigned group = check_first_records(f, 0, CrowdQueues, crowd_rung, crowd_bound,
                                                   "crowd");
      if (group > crowd_worst) crowd_worst = group;
    end
    void'(check_first_records(MixedFunc, 0, 1, rung, mixed_bound, "mixed"));
    tb_note($sformatf("measure: queue_places_many_first_record_cycles %0d (target <= %0d)",
                      many_worst, many_bound));
    tb_note($sformatf("measure: queue_places_crowd_first_record_cycles %0d (target <= %0d)",
                      crowd_worst, crowd_bound));
    wait_records(1000);

    // Expect at most 4 fetches of any function at once
    fetch_watching = 0;
    foreach (fetch_open_peak[f]) begin
      if (fetch_open_peak[f] > 4)
        tb_error($sformatf("f%0d had %0d fetches outstanding at once", f, fetch_open_peak[f]));
    end
    if (fetch_open_peak.exists(ManyFunc))
      tb_note($sformatf("f%0d had at most %0d fetches outstanding", ManyFunc,
                        fetch_open_peak[ManyFunc]));
    check_all();
  endtask

  `BSP_TEST("test_inv_ring_fetches_waiting", test_inv_ring_fetches_waiting)
  `BSP_TEST("test_flr_fetches_waiting", test_flr_fetches_waiting)
  `BSP_TEST("test_bme_clear_fetches_waiting", test_bme_clear_fetches_waiting)
  `BSP_TEST("test_queue_places_shared", test_queue_places_shared)
