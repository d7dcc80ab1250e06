// Mixed random traffic

  localparam longint unsigned MixCycles = 200_000;
  localparam int MixTimeoutTicks = 20;
  localparam int MixVectors = 4;
  localparam int MixInvVector = 15;
  localparam int MixOwedForever = 1 << 24;
  localparam int MixMaxQueues = 4;
  localparam int MixPerQueue = 6;
  localparam addr_t MixHostReserve = 64'h1_0000;
  localparam addr_t MixDevReserve = 64'h1_0000;
  localparam longint unsigned MixStallLimit = 60_000;
  localparam longint unsigned MixMaskSpacing = 4500;

  // Teardown of a bus-master clear or a VF removal has no done signal. The test waits until every
  // read then in flight has timed out at the latest, plus the FLR bound, and then reads FN_INFO
  // until the function answers.
  localparam int MixDrainCycles = (MixTimeoutTicks + 2) * 256 + 600;
  localparam longint unsigned MixTeardownLimit = 50_000;

  typedef enum int {
    MIX_ACTIVE,
    MIX_TEARDOWN,
    MIX_GONE
  } mix_state_e;

  int mix_funcs;
  int mix_vfs;
  mix_state_e mix_state[int];
  int mix_queue_count[int];
  int mix_style[int];
  addr_t mix_host_cursor[int];
  addr_t mix_dev_cursor[int];
  longint unsigned mix_mask_at[int];
  bit mix_vector_masked[int][int];
  bit mix_func_masked[int];
  int mix_busy;
  bit mix_disrupting;
  int mix_round_posts[int];
  bit mix_trace;

  // Totals for the summary
  int mix_copies;
  longint unsigned mix_bytes;
  int mix_records;
  int mix_messages;
  int mix_faults;
  int mix_flrs;
  int mix_bme_clears;
  int mix_numvfs_changes;
  int mix_invs;
  int mix_inv_refused;
  int mix_mask_changes;
  int mix_quota_changes;
  int mix_host_errors;
  int mix_axi_errors;
  int mix_desc_errors;
  int mix_xlat_faults;
  int mix_aperture_faults;
  int mix_restarts;
  int mix_remaps;

  // Keep the model's clock for its race windows
  always @(posedge bsp_tb_top.clk) begin
`ifdef BSP_REF_MODEL
    if (ref_model != null) ref_model.now = cycle;
`endif
  end

  function automatic bit mix_model_present();
`ifdef BSP_REF_MODEL
    return ref_model != null;
`else
    return 0;
`endif
  endfunction

  function automatic int mix_messages_owed();
`ifdef BSP_REF_MODEL
    return ref_model.mixed_messages_owed();
`else
    return 0;
`endif
  endfunction

  function automatic int mix_owed(int func, int queue);
`ifdef BSP_REF_MODEL
    return ref_model.mixed_records_owed(func, queue);
`else
    return 0;
`endif
  endfunction

  function automatic bit mix_model_halted(int func, int queue);
`ifdef BSP_REF_MODEL
    return ref_model.queue_halted(func, queue);
`else
    return 0;
`endif
  endfunction

  function automatic void mix_known(bit is_host, addr_t addr, longint unsigned len);
`ifdef BSP_REF_MODEL
    ref_model.mixed_known(is_host, addr, len);
`endif
  endfunction

  // The testbench's own message bookkeeping is replaced by the model's exact check
  function automatic void mix_owe_forever(int func);
    for (int q = 0; q < 16; q++) irq_owed[func * 16 + q] = MixOwedForever;
  endfunction

  function automatic bit mix_translated(int func);
    return mix_style[func] >= 0 && mix_style[func] < 3;
  endfunction

  // Random backpressure on every port
  function automatic void mix_backpressure();
    bsp_tb_top.u_host.hdr_stall_pct = rng.below(31);
    bsp_tb_top.u_host.data_stall_pct = rng.below(31);
    bsp_tb_top.u_host.rc_gap_pct = rng.below(16);
    bsp_tb_top.u_host.latency_jitter = rng.below(401);
    bsp_tb_top.u_mmio.cc_stall_pct = rng.below(41);
    bsp_tb_top.u_axi.aw_stall_pct = rng.below(41);
    bsp_tb_top.u_axi.w_stall_pct = rng.below(41);
    bsp_tb_top.u_axi.b_gap_pct = rng.below(31);
    bsp_tb_top.u_axi.ar_stall_pct = rng.below(41);
    bsp_tb_top.u_axi.r_gap_pct = rng.below(31);
    bsp_tb_top.u_axi.b_latency = 4 + rng.below(57);
  endfunction

  // Weight and quotas. A MAX of zero would starve the function for good and a line MAX below
  // nine could never admit a 512-byte read, so both stay above those values. Minimums stay
  // within the totals, counting the reset minimums (2 tags, 8 lines) of the functions not in
  // use, because the block stalls under QUOTA_OVERCOMMIT.
  task automatic mix_quota(input int func);
    int tag_max = 1 + rng.below(216);
    int line_max = 16 + rng.below(1009);
    int idle = int'(NumFunc) - mix_funcs;
    int tag_min = int'(rng.below((200 - 2 * idle) / mix_funcs + 1));
    int line_min = int'(rng.below((1000 - 8 * idle) / mix_funcs + 1));
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfWeightReg)), longint'(rng.below(256)), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfTagQuotaReg)),
              longint'(bsp_dpi_tag_quota(tag_min, tag_max)), 4);
    reg_write(0, 1, int'(bsp_dpi_mg_func(func, MfLineQuotaReg)),
              longint'(bsp_dpi_line_quota(line_min, line_max)), 4);
    mix_quota_changes++;
  endtask

  // Wait until a function answers MMIO again, which tells that its teardown is over
  task automatic mix_wait_teardown(input int func, input longint unsigned since, input string what);
    longint unsigned data;
    int status;
    longint unsigned stop = cycle + MixTeardownLimit;
    do begin
      reg_read(func, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, data, status);
      if (status == StatusOk) break;
      wait_cycles(256);
    end while (cycle < stop);
    if (status != StatusOk)
      tb_error($sformatf("f%0d still refuses MMIO %0d cycles after its %s", func, cycle - since,
                         what));
    else
      tb_note($sformatf("f%0d answers MMIO %0d cycles after its %s", func, cycle - since, what));
  endtask

  // Queue registers of a function that already has its rings mapped
  task automatic mix_queue_registers(input int func, input int queue);
    int key = func * 16 + queue;
    queues[key].position = 0;
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QDescBase)), queues[key].desc_iova);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCplBase)), queues[key].cpl_iova);
    reg_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCtrl)),
              longint'(bsp_dpi_queue_ctrl(1, queues[key].log2, queues[key].vector)), 4);
  endtask

  task automatic mix_bring_up(input int func);
    int mps = rng.below(6);
    int mrrs = rng.below(6);
    bit use_bypass = rng.chance(10);
    addr_t first_table = next_page;
    enable_function(func, mps, mrrs);
    setup_function(func, use_bypass);
    mix_style[func] = use_bypass ? -1 : int'(rng.below(4));
    map_data(func, use_bypass ? 0 : mix_style[func]);
    for (int v = 0; v < MixVectors; v++) begin
      setup_vector(func, v);
      mix_vector_masked[func][v] = 0;
    end
    bsp_tb_top.u_sb.set_msix(func, 1, 0);
    mix_func_masked[func] = 0;
    mix_queue_count[func] = 1 + rng.below(MixMaxQueues);
    for (int q = 0; q < mix_queue_count[func]; q++)
      setup_queue(func, q, 4 + rng.below(4), q % MixVectors);
    mix_quota(func);
    mix_owe_forever(func);
    mix_host_cursor[func] = 0;
    mix_dev_cursor[func] = 0;
    mix_mask_at[func] = 0;
    mix_state[func] = MIX_ACTIVE;
    tb_note($sformatf("f%0d up: %0d queues, leaves %s, MPS code %0d, MRRS code %0d, tables %h to %h",
                      func, mix_queue_count[func], mix_style[func] < 0 ? "bypass" :
                      mix_style[func] == 0 ? "4 KiB" : mix_style[func] == 1 ? "2 MiB" :
                      mix_style[func] == 2 ? "4 KiB and 2 MiB" : "1 GiB", mps, mrrs, first_table,
                      next_page - 1));
  endtask

  // Registers that an FLR or a VF removal returned to reset values
  task automatic mix_restore(input int func);
    for (int v = 0; v < MixVectors; v++) begin
      reg_write(func, 0, int'(bsp_dpi_msix_reg(v, MsixAddrLo)), msi_addr(func, v));
      reg_write(func, 0, int'(bsp_dpi_msix_reg(v, MsixData)),
                {32'h0, 32'hb5b0_0000 | 32'(func << 8) | 32'(v)});
      mix_vector_masked[func][v] = 0;
    end
    for (int q = 0; q < mix_queue_count[func]; q++) mix_queue_registers(func, q);
    mix_owe_forever(func);
    mix_mask_at[func] = cycle;
  endtask

  // Host bytes of a copy source, page by page through the test's own walk
  function automatic void mix_known_host(int func, addr_t iova, int unsigned length);
    int unsigned done = 0;
    while (done < length) begin
      addr_t at = iova + addr_t'(done);
      int unsigned room = 4096 - int'(at[11:0]);
      if (room > length - done) room = length - done;
      mix_known(1, host_pa(func, at, 0), room);
      done += room;
    end
  endfunction

  function automatic int unsigned mix_length();
    int unsigned pick = rng.below(100);
    if (pick < 4) return 0;
    if (pick < 35) return 1 + rng.below(256);
    if (pick < 75) return 257 + rng.below(3840);
    if (pick < 95) return 4097 + rng.below(12288);
    return 16385 + rng.below(16384);
  endfunction

  // Start of a range of length bytes at or after cursor, sometimes placed across a boundary
  function automatic addr_t mix_place(addr_t cursor, int unsigned length, int cross_4k_pct,
                                      int cross_2m_pct);
    int unsigned pick = rng.below(100);
    addr_t boundary;
    addr_t start;
    if (length < 2 || pick >= cross_4k_pct + cross_2m_pct) return cursor + addr_t'(rng.below(64));
    if (pick < cross_4k_pct) boundary = (cursor / 4096 + 1) * 4096;
    else boundary = (cursor / 64'h20_0000 + 1) * 64'h20_0000;
    start = boundary - 1 - addr_t'(rng.below(length - 1 < 4095 ? length - 1 : 4095));
    return (start < cursor) ? cursor : start;
  endfunction

  // Post one random copy on a function; returns 0 when its buffers ran out this round
  function automatic bit mix_post(int func, ref bit rung[int]);
    int queue = int'(rng.below(mix_queue_count[func]));
    int key = func * 16 + queue;
    dir_e dir = rng.chance(50) ? DIR_H2D : DIR_D2H;
    int unsigned length = mix_length();
    addr_t host_off;
    addr_t dev_off;
    int unsigned host_fill = length;
    int unsigned dev_fill = length;
    bit xlat_fault = 0;
    bit aperture_fault = 0;
    addr_t iova;
    int size = 1 << queues[key].log2;
    addr_t slot;

    if (!mix_round_posts.exists(key)) mix_round_posts[key] = 0;
    if (mix_round_posts[key] >= size - 1 || mix_round_posts[key] >= MixPerQueue) return 0;

    // Host side, now and then reaching past the mapped data to fault
    if (length > 1 && mix_translated(func) && rng.chance(2)) begin
      host_fill = 1 + rng.below(length - 1 < 4096 ? length - 1 : 4096);
      host_off = DataSpan - addr_t'(host_fill);
      xlat_fault = 1;
    end else begin
      host_off = mix_place(mix_host_cursor[func], length, 20, 10);
      if (host_off + addr_t'(length) > DataSpan - MixHostReserve) return 0;
      mix_host_cursor[func] = host_off + addr_t'(length);
    end
    iova = data_base(func) + host_off;

    // Device side, now and then past the end of the aperture
    if (length > 1 && !xlat_fault && rng.chance(2)) begin
      dev_fill = 1 + rng.below(length - 1 < 4096 ? length - 1 : 4096);
      dev_off = DevWindowSize - addr_t'(dev_fill);
      aperture_fault = 1;
    end else begin
      dev_off = mix_place(mix_dev_cursor[func], length, 25, 0);
      if (dev_off + addr_t'(length) > DevWindowSize - MixDevReserve) return 0;
      mix_dev_cursor[func] = dev_off + addr_t'(length);
    end
    if (xlat_fault) mix_xlat_faults++;
    if (aperture_fault) mix_aperture_faults++;

    // Source bytes, known again to the model
    if (dir == DIR_H2D) begin
      fill_source(func, dir, iova, dev_off, host_fill);
      mix_known_host(func, iova, host_fill);
    end else begin
      fill_source(func, dir, iova, dev_off, dev_fill);
      mix_known(0, dev_base(func) + dev_off, dev_fill);
    end

    // Injected completion and AXI errors inside the copy
    if (length > 0 && !xlat_fault && !aperture_fault) begin
      if (dir == DIR_H2D && rng.chance(5)) begin
        addr_t at = host_pa(func, iova + addr_t'(rng.below(length)), 0) & ~addr_t'(63);
        host_err_e kind = host_err_e'(rng.below(4));
        host_inject(at, 64, kind);
        tb_note($sformatf("f%0d q%0d position %0d: %s on host reads of %h", func, queue,
                          queues[key].position, kind.name(), at));
        mix_host_errors++;
      end else if (rng.chance(3)) begin
        axi_err_t entry;
        entry.base = (dev_base(func) + dev_off + addr_t'(rng.below(length))) & ~addr_t'(63);
        entry.size = 64;
        axi_errors.push_back(entry);
        model_axi_error(entry.base, entry.size);
        tb_note($sformatf("f%0d q%0d position %0d: AXI error on device %h", func, queue,
                          queues[key].position, entry.base));
        mix_axi_errors++;
      end
    end

    slot = host_pa(func, queues[key].desc_iova + addr_t'(32 * (queues[key].position % size)), 0);
    if (mix_trace)
      tb_note($sformatf("f%0d q%0d position %0d: %s of %0d bytes, host %h, device offset %h", func,
                        queue, queues[key].position, dir.name(), length, iova, dev_off));
    post_copy(func, queue, dir, iova, dev_off, length, rng.chance(50), 0, rng.chance(10));

    // A reserved control bit makes a descriptor error
    if (rng.chance(1)) begin
      stim_host32(slot + 20, host_mem.read32(slot + 20) | 32'h10);
      tb_note($sformatf("f%0d q%0d position %0d: reserved control bit set", func, queue,
                        queues[key].position - 1));
      mix_desc_errors++;
    end
    rung[key] = 1;
    mix_round_posts[key]++;
    mix_copies++;
    mix_bytes += longint'(length);
    return 1;
  endfunction

  // Vector and function masks, each function at most once per spacing
  task automatic mix_mask_change();
    int func = int'(rng.below(mix_funcs));
    if (mix_state[func] != MIX_ACTIVE || cycle < mix_mask_at[func] + MixMaskSpacing) return;
    mix_mask_at[func] = cycle;
    if (func != 0 && rng.chance(30)) begin
      mix_func_masked[func] = !mix_func_masked[func];
      tb_note($sformatf("f%0d function mask %0b", func, mix_func_masked[func]));
      bsp_tb_top.u_sb.set_msix(func, 1, mix_func_masked[func]);
    end else begin
      int vector = int'(rng.below(MixVectors));
      mix_vector_masked[func][vector] = !mix_vector_masked[func][vector];
      tb_note($sformatf("f%0d vector %0d mask %0b", func, vector, mix_vector_masked[func][vector]));
      set_vector_mask(func, vector, mix_vector_masked[func][vector]);
    end
    mix_mask_changes++;
  endtask

  // Range, function and all invalidations, written only with a credit
  task automatic mix_invalidate();
    longint unsigned data;
    int func = int'(rng.below(mix_funcs));
    int scope = int'(rng.below(3));
    read_inv_status(data);
    if (data[3:0] == 0) begin
      mix_inv_refused++;
      return;
    end
    if (scope == InvScopeRange)
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)),
                data_base(func) + addr_t'(rng.below(2048)) * 4096);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
              longint'(bsp_dpi_inv_cmd(scope, func, int'(rng.below(64)))), 4);
    mix_invs++;
  endtask

  // Wait until every invalidation command written so far has completed
  task automatic mix_wait_invalidations(input longint unsigned limit);
    longint unsigned data;
    longint unsigned stop = cycle + limit;
    do begin
      read_inv_status(data);
      if (inv_done(data) == mix_invs % 256) return;
      wait_cycles(128);
    end while (cycle < stop);
    tb_error($sformatf("DONE is %0d, %0d cycles after the last of %0d invalidation commands",
                       inv_done(data), limit, mix_invs));
  endtask

  // Move one 4 KiB page of a quiet function to new memory, then invalidate it by range,
  // function or all before any copy uses it
  task automatic mix_remap();
    int func = int'(rng.below(mix_funcs));
    int scope = int'(rng.below(3));
    addr_t iova;
    addr_t pa;
    longint unsigned data;
    if (mix_state[func] != MIX_ACTIVE || !(mix_style[func] == 0 || mix_style[func] == 2)) return;
    iova = DataIova + addr_t'(rng.below(1000)) * 4096;
    pa = func_pa(func) + 64'h0c00_0000 + addr_t'(mix_remaps % 4096) * 4096;
    map_leaf(func, iova, pa, 2, 1, 1);
    host_allow(func, pa, 4096, 1);
    mix_remaps++;
    do begin
      read_inv_status(data);
      if (data[3:0] == 0) wait_cycles(256);
    end while (data[3:0] == 0);
    if (scope == InvScopeRange)
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), iova - addr_t'(rng.below(2)) * 4096);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
              longint'(bsp_dpi_inv_cmd(scope, func, 1 + int'(rng.below(4)))), 4);
    mix_invs++;
    tb_note($sformatf("f%0d page %h moved to %h, invalidation scope %0d", func, iova, pa, scope));
    mix_wait_invalidations(40_000);
  endtask

  // A VF that is active and not in the middle of another change
  function automatic int mix_pick_vf();
    for (int tries = 0; tries < 8; tries++) begin
      int func = 1 + int'(rng.below(mix_funcs - 1));
      if (mix_state[func] == MIX_ACTIVE) return func;
    end
    return -1;
  endfunction

  task automatic mix_flr(input int func);
    mix_state[func] = MIX_TEARDOWN;
    mix_busy++;
    mix_flrs++;
    tb_note($sformatf("FLR of f%0d", func));
    bsp_tb_top.u_sb.flr(func);
    flr_check(func);
    forget_function(func);
    mix_restore(func);
    mix_state[func] = MIX_ACTIVE;
    mix_busy--;
  endtask

  task automatic mix_bus_master_clear(input int func);
    longint unsigned cleared_at;
    mix_state[func] = MIX_TEARDOWN;
    mix_busy++;
    mix_bme_clears++;
    tb_note($sformatf("bus-master clear of f%0d", func));
    bsp_tb_top.u_sb.set_bme(func, 0);
    cleared_at = cycle;
    wait_cycles(600);
    mix_wait_teardown(func, cleared_at, "bus-master clear");
    bsp_tb_top.u_sb.set_bme(func, 1);
    wait_cycles(16);
    tb_note($sformatf("bus mastering back on f%0d, restarting its queues", func));
    for (int q = 0; q < mix_queue_count[func]; q++) begin
      restart_queue(func, q);
      mix_restarts++;
    end
    mix_owe_forever(func);
    mix_state[func] = MIX_ACTIVE;
    mix_busy--;
  endtask

  // Remove the top VFs for a while, then bring them back from reset values
  task automatic mix_numvfs();
    int keep;
    longint unsigned removed_at;
    if (mix_funcs < 4) return;
    keep = (mix_funcs - 1) / 2 + int'(rng.below((mix_funcs - 1) / 2));
    if (keep >= mix_funcs - 1) keep = mix_funcs - 2;
    for (int f = keep + 1; f < mix_funcs; f++) if (mix_state[f] != MIX_ACTIVE) return;
    for (int f = keep + 1; f < mix_funcs; f++) mix_state[f] = MIX_GONE;
    mix_busy++;
    mix_numvfs_changes++;
    tb_note($sformatf("NumVFs %0d to %0d", mix_funcs - 1, keep));
    bsp_tb_top.u_sb.set_vfs(1, keep);
    mix_vfs = keep;
    removed_at = cycle;
    wait_cycles(MixDrainCycles);
    for (int f = keep + 1; f < mix_funcs; f++) forget_function(f);
    tb_note($sformatf("NumVFs %0d to %0d", keep, mix_funcs - 1));
    bsp_tb_top.u_sb.set_vfs(1, mix_funcs - 1);
    mix_vfs = mix_funcs - 1;
    wait_cycles(16);
    for (int f = keep + 1; f < mix_funcs; f++) begin
      mix_wait_teardown(f, removed_at, "removal");
      mix_restore(f);
      mix_state[f] = MIX_ACTIVE;
    end
    mix_busy--;
  endtask

  // Changes made while the round's copies run
  task automatic mix_disrupt(input longint unsigned stop_at);
    bit flr_done = 0;
    bit bme_done = 0;
    bit numvfs_done = 0;
    while (cycle < stop_at) begin
      int pick;
      wait_cycles(100 + int'(rng.below(1200)));
      pick = int'(rng.below(100));
      if (pick < 25) begin
        mix_quota(int'(rng.below(mix_funcs)));
      end else if (pick < 50) begin
        mix_mask_change();
      end else if (pick < 72) begin
        mix_invalidate();
      end else if (pick < 80 && !flr_done) begin
        automatic int func = mix_pick_vf();
        flr_done = 1;
        if (func > 0) fork
          mix_flr(func);
        join_none
      end else if (pick < 86 && !bme_done) begin
        automatic int func = mix_pick_vf();
        bme_done = 1;
        if (func > 0) fork
          mix_bus_master_clear(func);
        join_none
      end else if (pick < 89 && !numvfs_done) begin
        numvfs_done = 1;
        fork
          mix_numvfs();
        join_none
      end
    end
    mix_disrupting = 0;
  endtask

  // Names the queues still owing records, for a stalled round
  function automatic string mix_owing();
    string text = "";
    int listed = 0;
    for (int f = 0; f < mix_funcs; f++)
      for (int q = 0; q < mix_queue_count[f]; q++)
        if (mix_owed(f, q) > 0 && listed < 8) begin
          text = {text, $sformatf(" f%0d q%0d owes %0d%s", f, q, mix_owed(f, q),
                                  mix_model_halted(f, q) ? " (halted)" : "")};
          listed++;
        end
    return text;
  endfunction

  // Count the host payload bytes of the functions that still owe records
  function automatic longint unsigned mix_owing_bytes();
    longint unsigned total = 0;
    for (int f = 0; f < mix_funcs; f++) begin
      int owed = 0;
      if (mix_state[f] == MIX_GONE) continue;
      for (int q = 0; q < mix_queue_count[f]; q++) owed += mix_owed(f, q);
      if (owed == 0) continue;
      if (bsp_tb_top.u_host.read_total.exists(f)) total += bsp_tb_top.u_host.read_total[f];
      if (bsp_tb_top.u_host.write_total.exists(f)) total += bsp_tb_top.u_host.write_total[f];
    end
    return total;
  endfunction

  // Wait for every required record, restarting queues halted by an error once their failing
  // record is in, and end the test when nothing moves for too long. Payload bytes of a function
  // that owes records count as progress, because a tag or line MAX near its floor lets one long
  // copy read for longer than the stall limit without a record.
  task automatic mix_settle(input int round);
    longint unsigned progress_at = cycle;
    int seen = record_log.size();
    longint unsigned moved = mix_owing_bytes();
    forever begin
      int owed = 0;
      int halted = 0;
      wait_cycles(64);
      if (record_log.size() != seen || mix_owing_bytes() != moved) begin
        seen = record_log.size();
        moved = mix_owing_bytes();
        progress_at = cycle;
      end
      for (int f = 0; f < mix_funcs; f++) begin
        if (mix_state[f] == MIX_GONE) continue;
        for (int q = 0; q < mix_queue_count[f]; q++) begin
          int queue_owed = mix_owed(f, q);
          owed += queue_owed;
          if (!mix_model_halted(f, q) || mix_state[f] != MIX_ACTIVE) continue;
          halted++;
          if (queue_owed == 0) begin
            longint unsigned data;
            int status;
            reg_read(f, 0, int'(bsp_dpi_queue_reg(q, QStatus)), 4, data, status);
            if (status == StatusOk && bsp_dpi_queue_halted(32'(data)) != 0 &&
                mix_state[f] == MIX_ACTIVE) begin
              tb_note($sformatf("f%0d q%0d halted with error %0d, restarting", f, q,
                                bsp_dpi_queue_error(32'(data))));
              restart_queue(f, q);
              mix_restarts++;
              progress_at = cycle;
            end
          end
        end
      end
      if (owed == 0 && halted == 0 && mix_busy == 0 && !mix_disrupting) return;
      if (cycle > progress_at + MixStallLimit) begin
        longint unsigned data;
        int status;
        reg_read(0, 1, int'(bsp_dpi_mg_reg(MgStatusReg)), 4, data, status);
        tb_note($sformatf("global status %h, %0d host reads open", data,
                          bsp_tb_top.u_host.reads.size() + bsp_tb_top.u_host.held_reads.size()));
        tb_error($sformatf("round %0d stalled for %0d cycles: %0d records owed, %0d queues halted, %0d changes open:%s",
                           round, MixStallLimit, owed, halted, mix_busy, mix_owing()));
        bsp_tb_top.finish_test("");
      end
    end
  endtask

  // Compare the fault log with the model, then clear the overflow count for the next round
  task automatic mix_check_faults();
    longint unsigned overflow;
    int status;
    int earlier = faults_seen.size();
    check_faults();
    mix_faults += faults_seen.size() - earlier;
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, overflow, status);
    if (overflow != 0) begin
      tb_note($sformatf("%0d faults overflowed the log", overflow));
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 0, 4);
    end
    faults_seen.delete();
  endtask

  // Pending bits that the model is sure of
  task automatic mix_check_pba(input string when);
`ifdef BSP_REF_MODEL
    longint unsigned data;
    int status;
    for (int f = 0; f < mix_funcs; f++) begin
      bit [MsixVectors-1:0] known = ref_model.mixed_pba_known(f);
      if (mix_state[f] != MIX_ACTIVE) continue;
      reg_read(f, 0, int'(bsp_dpi_msix_pba()), 4, data, status);
      if (status != StatusOk || (16'(data) & known) != (ref_model.pba(f) & known))
        tb_error($sformatf("f%0d PBA %h %s, model %h over known bits %h", f, data[15:0], when,
                           ref_model.pba(f), known));
    end
`endif
  endtask

  // Unmask everything, then compare pending bits, fault status and invalidation count
  task automatic mix_final_checks();
    longint unsigned data;
    int status;
    longint unsigned unmasked_at;
    wait_cycles(3000);
    mix_check_pba("before the last unmask");
    for (int f = 0; f < mix_funcs; f++) begin
      if (mix_state[f] != MIX_ACTIVE) continue;
      for (int v = 0; v < MixVectors; v++)
        if (mix_vector_masked[f][v]) begin
          mix_vector_masked[f][v] = 0;
          set_vector_mask(f, v, 0);
        end
      if (mix_func_masked[f]) begin
        mix_func_masked[f] = 0;
        bsp_tb_top.u_sb.set_msix(f, 1, 0);
      end
    end
    unmasked_at = cycle;

    // Wait for the messages of the pending bits. Each address may need a three-level table walk
    // that waits for a walker, so the last message can come more than 3,000 cycles later
    wait_cycles(3000);
    while (mix_messages_owed() > 0 && cycle < unmasked_at + MixStallLimit) wait_cycles(256);
    tb_note($sformatf("%0d messages owed %0d cycles after the last unmask", mix_messages_owed(),
                      cycle - unmasked_at));

    // Every written invalidation command completes
    mix_wait_invalidations(40_000);
    read_inv_status(data);
    tb_note($sformatf("invalidations: %0d written, DONE %0d, %0d skipped for want of a credit",
                      mix_invs, inv_done(data), mix_inv_refused));

    mix_check_pba("after the last unmask");
`ifdef BSP_REF_MODEL
    for (int f = 0; f < mix_funcs; f++) begin
      if (mix_state[f] != MIX_ACTIVE) continue;
      reg_read(0, 1, int'(bsp_dpi_mg_func(f, MfFaultReg)), 4, data, status);
      if (ref_model.check_fault_status(f, 32'(data)) != 0)
        tb_error($sformatf("f%0d fault status %h differs from the model", f, data[14:0]));
    end
`endif
  endtask

  task automatic test_random_mixed();
    longint unsigned start;
    int round = 0;
    set_budget(MixCycles + 600_000);
    mix_trace = $test$plusargs("MIX_TRACE") != 0;
    init_dut();
    if (!mix_model_present()) begin
      tb_error("the mixed test needs the reference model");
      return;
    end
`ifdef BSP_REF_MODEL
    ref_model.mixed_mode = 1;
`endif
    flr_watch_on();
    flr_timeout_ticks = MixTimeoutTicks;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), MixTimeoutTicks, 4);
    mix_backpressure();

    // Functions, PF first, with the PF's invalidation vector
    mix_funcs = 8 + int'(rng.below(57));
    mix_vfs = mix_funcs - 1;
    tb_note($sformatf("seed %0d: %0d functions", seed, mix_funcs));
    for (int f = 0; f < mix_funcs; f++) mix_bring_up(f);
    setup_vector(0, MixInvVector);
    queue_vector[MixInvVector] = MixInvVector;
    irq_owed[MixInvVector] = MixOwedForever;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgPfVectorReg)), 64'h10 | MixInvVector, 4);

    start = cycle;
    set_budget(MixCycles + 400_000);
    while (cycle < start + MixCycles) begin
      bit rung[int];
      int posted = 0;
      longint unsigned round_start = cycle;
      int target = 16 + int'(rng.below(64));
      rung.delete();
      mix_round_posts.delete();

      // Fresh buffers and no injected errors once the previous round is quiet
      clear_host_errors();
      axi_errors.delete();
`ifdef BSP_REF_MODEL
      ref_model.axi_error_clear();
`endif
      for (int f = 0; f < mix_funcs; f++) begin
        if (mix_host_cursor[f] > DataSpan / 2) mix_host_cursor[f] = 0;
        if (mix_dev_cursor[f] > DevWindowSize / 2) mix_dev_cursor[f] = 0;
      end
      if (rng.chance(30)) mix_backpressure();
      if (rng.chance(40)) mix_remap();

      // Copies spread over random functions and queues
      for (int n = 0; n < target; n++) begin
        int func = int'(rng.below(mix_funcs));
        if (mix_state[func] != MIX_ACTIVE) continue;
        if (mix_post(func, rung)) posted++;
      end
      foreach (rung[key]) ring_doorbell(key / 16, key % 16);
      tb_note($sformatf("round %0d: %0d copies posted on %0d queues", round, posted, rung.size()));

      // Changes in mid-traffic, then wait for the round to finish
      mix_disrupting = 1;
      fork
        mix_disrupt(cycle + 2000 + longint'(rng.below(8000)));
      join_none
      mix_settle(round);
      wait_cycles(200);
      mix_records += record_log.size();
      mix_messages += msi_log.size();
      record_log.delete();
      msi_log.delete();
      copies.delete();
      mix_check_faults();
      tb_note($sformatf("round %0d done in %0d cycles, %0d cycles of traffic so far", round,
                        cycle - round_start, cycle - start));
      round++;
    end

    mix_final_checks();
    mix_records += record_log.size();
    mix_messages += msi_log.size();
    mix_check_faults();
    model_final();
    flr_final();
    tb_note($sformatf("measure: mixed_cycles %0d (target >= %0d)", cycle - start, MixCycles));
    tb_note($sformatf("summary: %0d functions, %0d rounds, %0d copies, %0d bytes, %0d records, %0d messages, %0d faults",
                      mix_funcs, round, mix_copies, mix_bytes, mix_records, mix_messages,
                      mix_faults));
    tb_note($sformatf("summary: %0d FLRs, %0d bus-master clears, %0d NumVFs changes, %0d invalidations, %0d pages moved, %0d mask changes, %0d quota changes",
                      mix_flrs, mix_bme_clears, mix_numvfs_changes, mix_invs, mix_remaps,
                      mix_mask_changes, mix_quota_changes));
    tb_note($sformatf("summary: injected %0d host errors, %0d AXI errors, %0d descriptor errors, %0d translation faults, %0d aperture faults, %0d restarts",
                      mix_host_errors, mix_axi_errors, mix_desc_errors, mix_xlat_faults,
                      mix_aperture_faults, mix_restarts));
  endtask

  `BSP_TEST("test_random_mixed", test_random_mixed)
