// Request order at teardown, fault order and register tests

  localparam longint unsigned FnFaultAll = 64'h7fff;

  fault_entry_t log_entries[$];

  typedef struct {
    int func;
    int offset;
    int bytes;
    int queue;
  } refusal_t;

  // Return at the falling edge after the cycle in which a request was accepted on CQ
  task automatic wait_accepted(input int id, output longint unsigned accepted);
    do @(negedge bsp_tb_top.clk); while (!bsp_tb_top.u_mmio.accept_cycle.exists(id));
    accepted = bsp_tb_top.u_mmio.accept_cycle[id];
  endtask

  // Post a write on CQ without waiting, and give its request number
  function automatic int post_write(int func, bit mgmt, int offset, longint unsigned data,
                                    int bytes);
    bsp_tb_top.u_mmio.mmio_post(func, int'(bsp_dpi_bar(int'(mgmt))), offset, data, bytes);
    return bsp_tb_top.u_mmio.last_id();
  endfunction

  // Pop one fault log entry with an 8-byte read and keep it for the model
  task automatic pop_fault(output bit valid, output fault_entry_t entry);
    longint unsigned data;
    int status;
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultLogReg)), 8, data, status);
    if (status != StatusOk) tb_error($sformatf("fault log read status %0d", status));
    valid = status == StatusOk && bsp_dpi_log_valid(data) != 0;
    entry = '{int'(bsp_dpi_log_func(data)), int'(bsp_dpi_log_queue(data)),
              int'(bsp_dpi_log_kind(data)), bsp_dpi_log_addr(data)};
    if (valid) begin
      log_entries.push_back(entry);
      tb_note($sformatf("fault f%0d q%0d kind %0d addr %h", entry.func, entry.queue, entry.kind,
                        entry.addr));
    end
  endtask

  task automatic drain_fault_log();
    bit valid;
    fault_entry_t entry;
    for (int i = 0; i <= int'(FaultLogDepth); i++) begin
      pop_fault(valid, entry);
      if (!valid) break;
    end
  endtask

  // Compare every entry popped so far with the model
  task automatic model_fault_check();
    longint unsigned overflow;
    int status;
`ifdef BSP_REF_MODEL
    bsp_ref_pkg::ref_fault_t observed[$];
`endif
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, overflow, status);
`ifdef BSP_REF_MODEL
    foreach (log_entries[i])
      observed.push_back('{log_entries[i].func, log_entries[i].queue, log_entries[i].kind,
                           log_entries[i].addr});
    if (ref_model != null && ref_model.check_faults(observed, 32'(overflow)) != 0)
      tb_error("fault log differs from the model");
`endif
    log_entries.delete();
  endtask

  function automatic int count_faults(int func, int kind);
    int count = 0;
    foreach (log_entries[i])
      if (log_entries[i].func == func && log_entries[i].kind == kind) count++;
    return count;
  endfunction

  // Read a function register once the function serves MMIO again after a teardown
  task automatic read_after_teardown(input int func, input int offset,
                                     output longint unsigned data);
    int status;
    for (int tries = 0; tries < 40; tries++) begin
      reg_read(func, 0, offset, 4, data, status);
      if (status == StatusOk) return;
      wait_cycles(50);
    end
    tb_error($sformatf("f%0d still refuses MMIO 2,000 cycles after bus mastering returned", func));
  endtask

  // Disable a queue, set its rings and enable it again, all posted back to back
  task automatic post_queue_writes(input int func, input int queue);
    queue_state_t state = queues[func * 16 + queue];
    void'(post_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCtrl)),
                     longint'(bsp_dpi_queue_ctrl(0, state.log2, state.vector)), 4));
    void'(post_write(func, 0, int'(bsp_dpi_queue_reg(queue, QDescBase)), state.desc_iova, 8));
    void'(post_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCplBase)), state.cpl_iova, 8));
    void'(post_write(func, 0, int'(bsp_dpi_queue_reg(queue, QCtrl)),
                     longint'(bsp_dpi_queue_ctrl(1, state.log2, state.vector)), 4));
  endtask

  // Doorbell of two descriptors, then a bus-master clear first sampled at the given edge after
  // the doorbell was accepted, then a restart once bus mastering is back
  task automatic doorbell_then_bme_clear(input int func, input int edge_count,
                                         input bit rewrite_queue);
    queue_state_t state = queues[func * 16];
    int first = copies.size();
    int id;
    longint unsigned accepted;
    longint unsigned tail;
    longint unsigned stop;
    string label = $sformatf("f%0d, clear sampled at edge %0d", func, edge_count);

    if (rewrite_queue) label = {label, ", four queue writes ahead"};

    // Post two descriptors and keep CQ quiet
    add_copy(func, 0, DIR_H2D, 1024);
    add_copy(func, 0, DIR_H2D, 1536);
    wait_cycles(200);

    // Send the queue writes and the doorbell back to back
    if (rewrite_queue) post_queue_writes(func, 0);
    id = post_write(func, 0, int'(bsp_dpi_doorbell(0)), 2, 4);

    // Clear bus mastering so that the edge given first samples it low
    wait_accepted(id, accepted);
    repeat (edge_count - 1) @(negedge bsp_tb_top.clk);
    bsp_tb_top.u_sb.set_bme_now(func, 0);
    tb_note($sformatf("%s: doorbell accepted at %0d", label, accepted));

    // Let the teardown drain, then restore bus mastering
    wait_cycles(800);
    bsp_tb_top.u_sb.set_bme(func, 1);
    read_after_teardown(func, int'(bsp_dpi_queue_reg(0, QTail)), tail);
    if (tail[15:0] != 16'd2)
      tb_error($sformatf("%s: QR_TAIL %0d, expected 2", label, tail[15:0]));

    // Restart and expect both records
    restart_queue(func, 0);
    stop = cycle + 3000;
    while (!(copies[first].recorded && copies[first + 1].recorded) && cycle < stop)
      wait_cycles(16);
    tb_note($sformatf("measure: %s: tail %0d, %0d of 2 records after the restart", label,
                      tail[15:0], int'(copies[first].recorded) + int'(copies[first + 1].recorded)));
    if (!(copies[first].recorded && copies[first + 1].recorded))
      tb_error($sformatf("%s: records missing 3,000 cycles after the restart", label));
  endtask

  // Four queue writes and a doorbell to a disabled queue, then an FLR first sampled at the given
  // edge after the doorbell was accepted
  task automatic writes_then_flr(input int func, input int edge_count);
    int id;
    longint unsigned accepted;
    longint unsigned stop;
    string label = $sformatf("f%0d, FLR sampled at edge %0d", func, edge_count);

    // Send the writes back to back
    post_queue_writes(func, 0);
    id = post_write(func, 0, int'(bsp_dpi_doorbell(3)), 5, 4);

    // Request the FLR so that the edge given first samples it
    wait_accepted(id, accepted);
    repeat (edge_count - 1) @(negedge bsp_tb_top.clk);
    bsp_tb_top.u_sb.flr_at_falling_edge(func);
    tb_note($sformatf("%s: doorbell accepted at %0d", label, accepted));
    stop = cycle + 3000;
    while (bsp_tb_top.u_sb.flr_done_count(func) == 0 && cycle < stop) wait_cycles(8);
    if (bsp_tb_top.u_sb.flr_done_count(func) == 0) tb_error($sformatf("%s: no FLR done", label));

    // The doorbell was applied before the FLR, so it faults as a doorbell
    drain_fault_log();
    tb_note($sformatf("measure: %s: %0d FK_DOORBELL, %0d FK_MMIO", label,
                      count_faults(func, int'(FK_DOORBELL)), count_faults(func, int'(FK_MMIO))));
    if (count_faults(func, int'(FK_DOORBELL)) != 1)
      tb_error($sformatf("%s: %0d FK_DOORBELL entries, expected 1", label,
                         count_faults(func, int'(FK_DOORBELL))));
    if (count_faults(func, int'(FK_MMIO)) != 0)
      tb_error($sformatf("%s: writes accepted before the FLR were refused with FK_MMIO", label));
  endtask

  task automatic test_doorbell_before_bme_clear();
    set_budget(150_000);
    init_dut();
    bsp_tb_top.u_host.latency = 150;
    for (int f = 1; f <= 14; f++) bring_up(f, 1, 0, 1, 5);
    tb_note("14 VFs up");

    // Sweep the first edge that samples the clear
    for (int k = 1; k <= 9; k++) doorbell_then_bme_clear(k, k, 0);

    // Four queue writes just ahead of the doorbell
    doorbell_then_bme_clear(10, 1, 1);
    doorbell_then_bme_clear(11, 2, 1);
    doorbell_then_bme_clear(12, 9, 1);

    // Writes a cycle or two before an FLR
    writes_then_flr(13, 1);
    writes_then_flr(14, 2);

    // Forget the VFs reset by FLR, then check everything else
    forget_function(13);
    forget_function(14);
    drain_fault_log();
    model_fault_check();
    check_all();
    flr_final();
  endtask

  // A refused write and the next request on CQ
  task automatic test_fault_order_next_request();
    longint unsigned data;
    int status;
    int write_id;
    bit valid;
    fault_entry_t entry;
    set_budget(20_000);
    init_dut();

    // Refused write, then at once an 8-byte read of the fault log
    write_id = post_write(0, 0, 'h5000, 64'hdead, 4);
    pop_fault(valid, entry);
    tb_note($sformatf("refused write accepted at %0d, log read at %0d",
                      bsp_tb_top.u_mmio.accepted_at(write_id),
                      bsp_tb_top.u_mmio.accepted_at(write_id + 1)));
    if (!valid || entry.kind != int'(FK_MMIO) || entry.func != 0 || entry.addr != 64'h5000)
      tb_error($sformatf("log read right after a refused write: valid %0b f%0d kind %0d addr %h",
                         valid, entry.func, entry.kind, entry.addr));

    // Refused write, then at once a read of FN_FAULT
    reg_write(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), FnFaultAll, 4);
    reg_expect(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, 0, FnFaultAll, "fault status cleared");
    write_id = post_write(0, 0, 'h5008, 64'hbeef, 4);
    reg_read(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, data, status);
    tb_note($sformatf("refused write accepted at %0d, FN_FAULT read at %0d: %h",
                      bsp_tb_top.u_mmio.accepted_at(write_id),
                      bsp_tb_top.u_mmio.accepted_at(write_id + 1), data));
    if (status != StatusOk || (32'(data) & bsp_dpi_fault_bit(int'(FK_MMIO))) == 0)
      tb_error($sformatf("FN_FAULT read right after a refused write: %h, FK_MMIO clear", data));

    // Doorbell to a disabled queue, then at once a clear of every fault bit
    reg_write(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), FnFaultAll, 4);
    reg_expect(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, 0, FnFaultAll, "fault status cleared");
    write_id = post_write(0, 0, int'(bsp_dpi_doorbell(5)), 3, 4);
    void'(post_write(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), FnFaultAll, 4));
    wait_cycles(50);
    reg_read(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, data, status);
    tb_note($sformatf("doorbell accepted at %0d, clear at %0d, FN_FAULT then %h",
                      bsp_tb_top.u_mmio.accepted_at(write_id),
                      bsp_tb_top.u_mmio.accepted_at(write_id + 1), data));
    if (status != StatusOk || (32'(data) & bsp_dpi_fault_bit(int'(FK_DOORBELL))) != 0)
      tb_error($sformatf("FN_FAULT %h after a doorbell fault and a later clear, FK_DOORBELL set",
                         data));

    // The log holds the rest in order
    drain_fault_log();
    if (log_entries.size() != 3 || log_entries[1].kind != int'(FK_MMIO) ||
        log_entries[2].kind != int'(FK_DOORBELL) || log_entries[2].addr != 3)
      tb_error($sformatf("%0d log entries, expected FK_MMIO, FK_MMIO and FK_DOORBELL",
                         log_entries.size()));
    model_fault_check();
  endtask

  // All ones to MG_INV_ADDR, which queues no command by itself
  task automatic test_inv_addr_low_bits();
    set_budget(20_000);
    init_dut();
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), 64'hffff_ffff_ffff_ffff, 8);
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), 8, 64'hffff_ffff_ffff_f000, '1,
               "MG_INV_ADDR after all ones");
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), 4, 64'hffff_f000, 64'hffff_ffff,
               "MG_INV_ADDR low dword");
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), 64'h0fff, 4);
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgInvAddrReg)), 8, 64'hffff_ffff_0000_0000, '1,
               "MG_INV_ADDR after 0xfff to the low dword");

    // No command was queued or run
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgInvStatusReg)), 4, 64'h8, 64'h1_ff0f,
               "invalidation status");
    check_faults();
  endtask

  // Refusals of VF 63, reads complete as VF 63 and writes fault for it
  task automatic test_vf_bar2_refused_func();
    longint unsigned data;
    int status;
    set_budget(20_000);
    init_dut();
    enable_function(63);

    // Reads of BAR 2 and of an unmapped BAR 0 offset
    bsp_tb_top.u_mmio.mmio_read(63, int'(bsp_dpi_bar(1)), 0, 4, data, status);
    tb_note($sformatf("VF 63 read of BAR 2 offset 0: status %0d", status));
    if (status != StatusUr) tb_error($sformatf("VF 63 read of BAR 2 status %0d, expected UR", status));
    bsp_tb_top.u_mmio.mmio_read(63, int'(bsp_dpi_bar(1)), int'(bsp_dpi_mg_reg(MgIdReg)) + 4, 4,
                                data, status);
    if (status != StatusUr) tb_error($sformatf("VF 63 read of BAR 2 status %0d, expected UR", status));
    reg_read(63, 0, 'h5000, 4, data, status);
    if (status != StatusUr) tb_error($sformatf("VF 63 read of 0x5000 status %0d, expected UR", status));

    // A write to BAR 2 faults for VF 63
    reg_write(63, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 64'h10, 4);
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 4, 64'h4000, 64'hffff,
               "PF completion timeout after the VF write");
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, longint'(bsp_dpi_block_id()), 64'hffff_ffff,
               "PF read of BAR 2");
    check_faults();
  endtask

  // Queue numbers of FK_MMIO inside and outside the queue registers
  task automatic test_mmio_fault_queue_field();
    refusal_t refusals[$];
    int second;
    set_budget(20_000);
    init_dut();
    enable_function(3);

    // Unmapped halves of queue blocks
    refusals.push_back('{0, int'(bsp_dpi_queue_reg(5, QDescBase)) + 'h20, 4, 0});
    refusals.push_back('{0, int'(bsp_dpi_queue_reg(15, QDescBase)) + 'h38, 8, 0});
    refusals.push_back('{3, int'(bsp_dpi_queue_reg(9, QDescBase)) + 'h2c, 4, 0});

    // Queue registers written across an 8-byte boundary
    refusals.push_back('{0, int'(bsp_dpi_queue_reg(7, QDescBase)) + 4, 8, 7});
    refusals.push_back('{0, int'(bsp_dpi_queue_reg(12, QTail)), 8, 12});
    refusals.push_back('{3, int'(bsp_dpi_queue_reg(2, QCplBase)) + 4, 8, 2});
    foreach (refusals[i])
      reg_write(refusals[i].func, 0, refusals[i].offset, 64'h0123_4567_89ab_cdef,
                refusals[i].bytes);

    // Queue registers of a function with memory space off
    bsp_tb_top.u_sb.set_function(3, 1, 0, 1, 2);
    wait_cycles(4);
    second = refusals.size();
    refusals.push_back('{3, int'(bsp_dpi_queue_reg(4, QDescBase)), 8, 4});
    refusals.push_back('{3, int'(bsp_dpi_queue_reg(4, QCtrl)), 4, 4});
    refusals.push_back('{3, int'(bsp_dpi_queue_reg(4, QDescBase)) + 'h30, 4, 0});
    for (int i = second; i < refusals.size(); i++)
      reg_write(refusals[i].func, 0, refusals[i].offset, 64'h0123_4567_89ab_cdef,
                refusals[i].bytes);

    // One entry per write, in order
    drain_fault_log();
    if (log_entries.size() != refusals.size())
      tb_error($sformatf("%0d fault entries for %0d refused writes", log_entries.size(),
                         refusals.size()));
    foreach (refusals[i]) begin
      if (i >= log_entries.size()) break;
      if (log_entries[i].func != refusals[i].func || log_entries[i].kind != int'(FK_MMIO) ||
          log_entries[i].queue != refusals[i].queue ||
          log_entries[i].addr != longint'(refusals[i].offset))
        tb_error($sformatf("write f%0d %h: entry f%0d q%0d kind %0d addr %h, expected q%0d",
                           refusals[i].func, refusals[i].offset, log_entries[i].func,
                           log_entries[i].queue, log_entries[i].kind, log_entries[i].addr,
                           refusals[i].queue));
    end
    model_fault_check();
  endtask

  // Reset held over one rising edge under traffic on two functions
  task automatic test_reset_one_edge();
    set_budget(60_000);
    init_dut();
    reset_under_traffic(2, 2500, 64'h0000_0066_0000_3300, 1, "reset low over one rising edge");

    // Start over and copy again on both functions
    start_over();
    for (int f = 0; f < 2; f++) bring_up(f, 1, 0);
    add_copy(0, 0, DIR_D2H, 4096);
    add_copy(1, 0, DIR_H2D, 4096);
    ring_doorbell(0, 0);
    ring_doorbell(1, 0);
    wait_records(30_000);
    check_all();
  endtask

  // Largest last completion over every function, for the bound of a PF FLR
  function automatic longint unsigned last_completion_any();
    longint unsigned latest = 0;
    for (int f = 0; f < int'(NumFunc); f++)
      if (bsp_tb_top.u_host.last_completion(f) > latest)
        latest = bsp_tb_top.u_host.last_completion(f);
    return latest;
  endfunction

  // Every function up in bypass with fast AXI reads, checked without the model
  task automatic bypass_all_up(input int queue_count);
    model_off();
    flr_watch_on();
    bsp_tb_top.u_axi.r_latency_min = 4;
    bsp_tb_top.u_axi.r_latency_max = 10;
    for (int f = 0; f < int'(NumFunc); f++) bring_up(f, queue_count, 0, 1, 6);
    tb_note("64 functions up in bypass");
  endtask

  // PF FLR while every function in bypass holds D2H descriptors
  task automatic test_flr_pf_many_held();
    longint unsigned request_at;
    longint unsigned latest = 0;
    longint unsigned from;
    longint unsigned stop;
    longint late;
    set_budget(60_000);
    init_dut();
    bypass_all_up(1);

    // Twelve 4 KiB D2H copies on every function
    for (int f = 0; f < int'(NumFunc); f++) begin
      add_repeat_load(f, 0, DIR_D2H, host_alloc(f, 4096, 4096), dev_alloc(f, 4096, 4096), 4096,
                      12, 0);
      ring_doorbell(f, 0);
    end
    stop = cycle + 3000;
    if (stop < 9000) stop = 9000;
    wait_cycles(int'(stop - cycle));
    tb_note($sformatf("%0d AXI write bursts open, %0d PF reads open at the FLR", axi_writes.size(),
                      bsp_tb_top.u_host.open_reads(0)));

    // FLR of the PF with every enable cleared in the same cycle
    bsp_tb_top.u_sb.flr_pf_clear_all();
    request_at = bsp_tb_top.u_sb.flr_request_log[0][0];
    stop = cycle + 5000;
    while (bsp_tb_top.u_sb.flr_done_count(0) == 0 && cycle < stop) begin
      latest = last_completion_any();
      wait_cycles(1);
    end
    if (bsp_tb_top.u_sb.flr_done_count(0) == 0) begin
      tb_error("no PF FLR done 5,000 cycles after the request");
      return;
    end
    from = (latest > request_at) ? latest : request_at;
    late = longint'(bsp_tb_top.u_sb.flr_done_log[0][0]) - longint'(from) - longint'(flr_wait[0]);
    tb_note($sformatf("PF FLR request %0d, last completion of any function %0d, done %0d",
                      request_at, latest, bsp_tb_top.u_sb.flr_done_log[0][0]));
    tb_note($sformatf("measure: flr_done_cycles_pf_many_held %0d (target <= %0d)", late,
                      FlrDoneLimit));
    if (late > longint'(FlrDoneLimit))
      tb_error($sformatf("PF FLR done %0d cycles after the later of its request and the last completion",
                         late));
    flr_final();
  endtask

  // FLR of every VF in one cycle while all 64 functions hold descriptors and the PF copies on
  task automatic test_flr_all_vfs_held();
    int started;
    longint unsigned stop;
    longint unsigned doorbells_at;
    set_budget(120_000);
    init_dut();
    bypass_all_up(2);

    // The PF copies both ways throughout, VFs read, write or both
    add_repeat_load(0, 0, DIR_H2D, host_alloc(0, 4096, 4096), dev_alloc(0, 4096, 4096), 4096, 60, 0);
    add_repeat_load(0, 1, DIR_D2H, host_alloc(0, 4096, 4096), dev_alloc(0, 4096, 4096), 4096, 60, 0);
    for (int f = 1; f < int'(NumFunc); f++) begin
      if (f % 3 != 2)
        add_repeat_load(f, 0, DIR_H2D, host_alloc(f, 4096, 4096), dev_alloc(f, 4096, 4096), 4096,
                        12, 0);
      if (f % 3 != 1)
        add_repeat_load(f, 1, DIR_D2H, host_alloc(f, 4096, 4096), dev_alloc(f, 4096, 4096), 4096,
                        12, 0);
    end
    doorbells_at = cycle;
    for (int f = 0; f < int'(NumFunc); f++)
      for (int q = 0; q < 2; q++)
        if (queues[f * 16 + q].position > 0) ring_doorbell(f, q);

    // Wait until every VF has moved data
    stop = cycle + 40_000;
    do begin
      wait_cycles(64);
      started = 0;
      for (int f = 1; f < int'(NumFunc); f++)
        if (bsp_tb_top.u_host.read_total.exists(f) || bsp_tb_top.u_host.write_total.exists(f))
          started++;
    end while ((started < int'(NumFunc) - 1 || cycle < doorbells_at + 4000) && cycle < stop);
    tb_note($sformatf("%0d of 63 VFs under way", started));

    // FLR of every VF in one cycle
    flr_every_vf();
    for (int f = 1; f < int'(NumFunc); f++) flr_check(f, 20_000);
    if (records_of(0, 0) >= 60 || records_of(0, 1) >= 60)
      tb_error("the PF ran out of copies before every VF FLR was done");
    flr_final();
  endtask

  `BSP_TEST("test_doorbell_before_bme_clear", test_doorbell_before_bme_clear)
  `BSP_TEST("test_flr_pf_many_held", test_flr_pf_many_held)
  `BSP_TEST("test_flr_all_vfs_held", test_flr_all_vfs_held)
  `BSP_TEST("test_fault_order_next_request", test_fault_order_next_request)
  `BSP_TEST("test_inv_addr_low_bits", test_inv_addr_low_bits)
  `BSP_TEST("test_vf_bar2_refused_func", test_vf_bar2_refused_func)
  `BSP_TEST("test_mmio_fault_queue_field", test_mmio_fault_queue_field)
  `BSP_TEST("test_reset_one_edge", test_reset_one_edge)
