// Staging, MSI-X entry and fault status tests

  localparam int StageStallLimit = 20000;
  localparam int StageQuietCycles = 1000;
  localparam int StageCopyBytes = 12288;
  localparam longint unsigned FaultBits = 64'h7fff;

  // D2H staging

  // Post D2H copies on every queue of the given functions and ring them
  task automatic stage_copies(input int funcs[$], input int queue_count, input int bytes);
    foreach (funcs[i])
      for (int q = 0; q < queue_count; q++)
        add_copy(funcs[i], q, DIR_D2H, bytes + rng.below(4096), 1, 1, rng.below(64),
                 rng.below(64), 1);
    foreach (funcs[i])
      for (int q = 0; q < queue_count; q++) ring_doorbell(funcs[i], q);
  endtask

  // Hold the RQ data channel off until the AXI reads stop, then let it go
  task automatic stall_rq_data(input string what);
    int unsigned bursts = bsp_tb_top.u_axi.read_bursts;
    int unsigned headers = bsp_tb_top.u_host.write_headers;
    int unsigned seen = bursts;
    longint unsigned start = cycle;
    longint unsigned last_read = cycle;
    bsp_tb_top.u_host.data_stall_pct = 100;
    while (cycle < start + StageStallLimit &&
           (seen == bursts || cycle < last_read + StageQuietCycles)) begin
      wait_cycles(16);
      if (bsp_tb_top.u_axi.read_bursts != seen) begin
        seen = bsp_tb_top.u_axi.read_bursts;
        last_read = cycle;
      end
    end
    tb_note($sformatf("%s: %0d AXI read bursts and %0d write headers in a %0d-cycle data stall",
                      what, seen - bursts, bsp_tb_top.u_host.write_headers - headers,
                      cycle - start));
    if (seen == bursts) tb_error($sformatf("%s: no AXI read during the data stall", what));
    bsp_tb_top.u_host.data_stall_pct = 0;
  endtask

  // Fill the staging of the functions' two queues behind a stalled data channel
  task automatic stage_behind_stall(input int funcs[$], input string what);
    bsp_tb_top.u_host.data_stall_pct = 100;
    stage_copies(funcs, 2, StageCopyBytes);
    stall_rq_data(what);
  endtask

  // Staging filled behind a stalled data channel, before and after a reset taken with it full
  task automatic test_d2h_staging_stall();
    int funcs[$] = '{0, 3};
    set_budget(600_000);
    init_dut();
    foreach (funcs[i]) bring_up(funcs[i], 2, 0);

    // Fill the staging and expect every byte once the data channel opens
    stage_behind_stall(funcs, "first stall");
    wait_records(250_000);
    check_all();

    // Skip the reset half once the bytes differ, to keep a failing run short
    if (error_count > 0) return;

    // Reset with the staging full
    tb_note("reset with the data channel stalled");
    stage_behind_stall(funcs, "stall before the reset");
    bsp_tb_top.u_host.data_stall_pct = 100;
    first_cycle_access(64'h0000_0066_0000_3300);
    bsp_tb_top.u_host.data_stall_pct = 0;
    expect_block_id();

    // Start over and fill the staging again from its reset state
    start_over();
    data_mapped.delete();
    identity_data.delete();
    enable_function(0);
    foreach (funcs[i]) bring_up(funcs[i], 2, 0);
    stage_behind_stall(funcs, "stall after the reset");
    wait_records(250_000);
    check_all();
  endtask

  // Staging filled with 512-byte writes, more lines than the request FIFOs alone keep in bounds
  task automatic test_d2h_staging_stall_512();
    int funcs[$] = '{0, 3};
    set_budget(400_000);
    init_dut();
    foreach (funcs[i]) begin
      bring_up(funcs[i], 2, 0);
      enable_function(funcs[i], 2);
    end
    stage_behind_stall(funcs, "stall with 512-byte writes");
    wait_records(250_000);
    check_all();
  endtask

  // MSI-X entry written first through its vector control

  task automatic expect_entry(input int func, input int vector, input int unsigned addr_lo,
                              input int unsigned data, input bit mask, input string what);
    reg_expect(func, 0, int'(bsp_dpi_msix_reg(vector, MsixAddrLo)), 4, longint'(addr_lo),
               64'hffff_ffff, $sformatf("%s, vector %0d address low", what, vector));
    reg_expect(func, 0, int'(bsp_dpi_msix_reg(vector, MsixAddrLo)) + 4, 4, 0, 64'hffff_ffff,
               $sformatf("%s, vector %0d address high", what, vector));
    reg_expect(func, 0, int'(bsp_dpi_msix_reg(vector, MsixData)), 4, longint'(data),
               64'hffff_ffff, $sformatf("%s, vector %0d data", what, vector));
    reg_expect(func, 0, int'(bsp_dpi_msix_reg(vector, MsixVectorCtrl)), 4, longint'(mask),
               64'hffff_ffff, $sformatf("%s, vector %0d control", what, vector));
  endtask

  // Mask an untouched entry, program its low address and data, unmask and send a message
  task automatic test_msix_mask_first_write();
    int vectors[3] = '{1, 6, 15};
    set_budget(150_000);
    init_dut();
    bring_up(0, 0, 0);
    foreach (vectors[i]) begin
      int vector = vectors[i];
      addr_t target = msi_addr(0, vector);
      int unsigned data = 32'h3a5c_0000 | 32'(vector);
      irq_addr_t entry;

      // Keep the upper address at its reset value of zero
      if (target[63:32] != 0) tb_error($sformatf("vector %0d address %h above 4 GiB", vector, target));

      // Mask first, by the control dword alone or with the data dword
      if (i < 2) begin
        set_vector_mask(0, vector, 1);
      end else begin
        reg_write(0, 0, int'(bsp_dpi_msix_reg(vector, MsixData)), 64'h0000_0001_0000_0000, 8);
      end
      expect_entry(0, vector, 0, 0, 1, "after the masking write");

      // Program the low dwords only
      reg_write(0, 0, int'(bsp_dpi_msix_reg(vector, MsixAddrLo)), longint'(target[31:0]), 4);
      reg_write(0, 0, int'(bsp_dpi_msix_reg(vector, MsixData)), longint'(data), 4);
      expect_entry(0, vector, target[31:0], data, 1, "programmed");
      entry.func = 0;
      entry.vector = vector;
      entry.addr = target;
      irq_addrs.push_back(entry);

      // Unmask and expect one message with the programmed address and data
      setup_queue(0, i, 5, vector);
      set_vector_mask(0, vector, 0);
      irq_copy(0, i);
      wait_messages(3000);
      expect_messages(0, vector, 1, "after the unmask");
      foreach (msi_log[m]) begin
        if (msi_log[m].func != 0 || msi_log[m].vector != vector) continue;
        if (msi_log[m].addr != target || msi_log[m].data != data)
          tb_error($sformatf("vector %0d message at %h data %h, expected %h data %h", vector,
                             msi_log[m].addr, msi_log[m].data, target, data));
        else
          tb_note($sformatf("vector %0d message at %h data %h", vector, target, data));
      end
      expect_entry(0, vector, target[31:0], data, 0, "after the message");
    end
    check_all();
  endtask

  // Fault status against writes to other registers

  task automatic expect_fault_bits(input int func, input int unsigned bits, input string what);
    reg_expect(func, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, longint'(bits), FaultBits,
               $sformatf("%s, f%0d FN_FAULT", what, func));
    reg_expect(0, 1, int'(bsp_dpi_mg_func(func, MfFaultReg)), 4, longint'(bits), FaultBits,
               $sformatf("%s, f%0d MF_FAULT", what, func));
  endtask

  task automatic expect_all_fault_bits(input int unsigned bits[int], input string what);
    foreach (bits[f]) expect_fault_bits(f, bits[f], what);
  endtask

  // Raise faults on the PF and a VF, then write other registers with every fault bit set
  task automatic test_fault_status_other_writes();
    int unsigned bits[int];
    int unsigned raised = bsp_dpi_fault_bit(int'(FK_MMIO)) | bsp_dpi_fault_bit(int'(FK_DOORBELL));
    longint unsigned data;
    int status;
    set_budget(80_000);
    init_dut();
    faults_seen.delete();
    enable_function(1);
    enable_function(2);
    bits[0] = 0;
    bits[1] = 0;
    bits[2] = 0;
    expect_all_fault_bits(bits, "after reset");

    // Raise a dropped doorbell and a refused write on f0 and f1
    for (int f = 0; f < 2; f++) begin
      reg_write(f, 0, int'(bsp_dpi_doorbell(4)), 64'h100 + longint'(f), 4);
      reg_write(f, 0, 'h5000, 64'hdead, 4);
      bits[f] = raised;
    end
    wait_cycles(50);
    expect_all_fault_bits(bits, "after the faults");

    // Function BAR writes outside FN_FAULT
    reg_write(1, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), FaultBits, 4);
    expect_all_fault_bits(bits, "after a write to f1 FN_INFO");
    reg_write(0, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), FaultBits, 4);
    expect_all_fault_bits(bits, "after a write to f0 FN_INFO");
    reg_write(1, 0, int'(bsp_dpi_fn_reg(FnFaultReg)) + 4, FaultBits, 4);
    expect_all_fault_bits(bits, "after a write to the empty dword beside f1 FN_FAULT");
    reg_write(1, 0, int'(bsp_dpi_fn_reg(FnInfoReg)) + 4, FaultBits, 4);
    expect_all_fault_bits(bits, "after a write to the empty dword beside f1 FN_INFO");
    reg_write(1, 0, int'(bsp_dpi_queue_reg(2, QDescBase)), 64'h0000_0000_0001_7f00);
    expect_all_fault_bits(bits, "after a write to a queue register of f1");
    reg_write(1, 0, int'(bsp_dpi_msix_reg(3, MsixData)), FaultBits, 4);
    expect_all_fault_bits(bits, "after a write to an MSI-X entry of f1");

    // Management BAR writes outside the fault registers, low bits ignored
    for (int f = 0; f < 3; f++) begin
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfAperBaseReg)), 64'h0000_0000_0123_4fff);
      reg_expect(0, 1, int'(bsp_dpi_mg_func(f, MfAperBaseReg)), 8, 64'h0000_0000_0123_4000, '1,
                 $sformatf("f%0d MF_APER_BASE, low bits read as zero", f));
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfAperSizeReg)), 64'h0000_0000_0001_0fff);
      reg_expect(0, 1, int'(bsp_dpi_mg_func(f, MfAperSizeReg)), 8, 64'h0000_0000_0001_0000, '1,
                 $sformatf("f%0d MF_APER_SIZE, low bits read as zero", f));
      expect_all_fault_bits(bits, $sformatf("after aperture writes of f%0d", f));
    end
    reg_write(0, 1, int'(bsp_dpi_mg_func(1, MfWeightReg)), 64'h0000_0000_0000_7f01, 4);
    expect_all_fault_bits(bits, "after a write to f1 MF_WEIGHT");

    // A write to FN_FAULT with no bit set clears nothing
    reg_write(1, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 0, 4);
    expect_all_fault_bits(bits, "after writing zero to f1 FN_FAULT");

    // Reads change nothing
    reg_read(1, 0, int'(bsp_dpi_fn_reg(FnInfoReg)), 4, data, status);
    if (status != StatusOk || data[8:0] != 9'h101)
      tb_error($sformatf("f1 FN_INFO read %h status %0d", data, status));
    reg_read(0, 1, int'(bsp_dpi_mg_func(1, MfFaultReg)), 8, data, status);
    expect_all_fault_bits(bits, "after reads");

    // Clear one kind at a time, through FN_FAULT and MF_FAULT
    reg_write(1, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), longint'(bsp_dpi_fault_bit(int'(FK_MMIO))),
              4);
    bits[1] = bsp_dpi_fault_bit(int'(FK_DOORBELL));
    expect_all_fault_bits(bits, "after clearing FK_MMIO of f1");
    reg_write(0, 1, int'(bsp_dpi_mg_func(1, MfFaultReg)),
              longint'(bsp_dpi_fault_bit(int'(FK_DOORBELL))), 4);
    bits[1] = 0;
    expect_all_fault_bits(bits, "after clearing FK_DOORBELL of f1 through MF_FAULT");
    reg_write(0, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), FaultBits, 4);
    bits[0] = 0;
    expect_all_fault_bits(bits, "after clearing f0");

    // Compare the log with the model
    check_all(0);
  endtask

  // Fault log overflow count

  task automatic expect_overflow(input int count, input string what);
    reg_expect(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, longint'(count), 64'hffff_ffff,
               $sformatf("overflow count %s", what));
  endtask

  // Post dropped doorbells from f1, each a fault
  task automatic post_doorbell_faults(input int count, input int first);
    for (int i = 0; i < count; i++)
      bsp_tb_top.u_mmio.mmio_post(1, int'(bsp_dpi_bar(0)), int'(bsp_dpi_doorbell(4)),
                                  64'h100 + longint'(first + i), 4);
    wait_cycles(200);
  endtask

  // Fill the fault log from f1 and lose three faults
  task automatic overflow_by_three();
    set_budget(60_000);
    init_dut();
    faults_seen.delete();
    enable_function(1);
    post_doorbell_faults(int'(FaultLogDepth) + 3, 0);
    expect_overflow(3, "after the storm");
  endtask

  // Overflow the log, clear the count with a write and let it count again
  task automatic test_fault_overflow_clear();
    overflow_by_three();

    // Any write with its bytes enabled clears the count
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 64'h5a5a_0007, 4);
    expect_overflow(0, "after a write");

    // Leave a count, so the model knows entries were lost
    post_doorbell_faults(2, int'(FaultLogDepth) + 3);
    expect_overflow(2, "after two more faults");
    check_all(0);
  endtask

  // A write to the empty dword beside the overflow count leaves the count alone
  task automatic test_fault_overflow_empty_dword();
    overflow_by_three();
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)) + 4, 64'hffff_ffff, 4);
    expect_overflow(3, "after a write to the empty dword beside it");
    check_all(0);
  endtask

  // Retirement order across a reused slot

  localparam int unsigned ReuseShortBytes = 256;
  localparam int unsigned ReuseLongBytes = 524288;

  // Cycle of the record that carries a cookie, or 0 when none arrived
  function automatic longint unsigned record_cycle(int func, int queue, int unsigned cookie);
    foreach (record_log[i])
      if (record_log[i].func == func && record_log[i].queue == queue &&
          record_log[i].cookie == cookie)
        return record_log[i].cycle;
    return 0;
  endfunction

  // A short D2H copy takes the lowest slot back while a long H2D copy of its queue still runs
  task automatic test_retire_order_slot_reuse();
    string detail;
    longint unsigned short_landed = 0;
    longint unsigned long_record;
    longint unsigned short_record;
    longint unsigned start;
    set_budget(120_000);
    init_dut();
    bring_up(0, 1, 0);
    start = cycle;

    // Hold the lowest slot with a short copy and the next with a long one
    add_copy(0, 0, DIR_D2H, ReuseShortBytes);
    add_copy(0, 0, DIR_H2D, ReuseLongBytes);
    ring_doorbell(0, 0);
    while (!copies[0].recorded && !copies[1].recorded && cycle < start + 20_000) wait_cycles(16);
    if (!copies[0].recorded || copies[1].recorded) begin
      tb_error("the short copy did not retire alone ahead of the long copy");
      return;
    end
    tb_note($sformatf("first short copy retired at %0d, long copy running", cycle));

    // Post a short copy behind the long one and wait for its bytes in host memory
    add_copy(0, 0, DIR_D2H, ReuseShortBytes);
    ring_doorbell(0, 0);
    while (short_landed == 0 && !copies[1].recorded && cycle < start + 60_000) begin
      wait_cycles(16);
      if (copy_mismatch(copies[2], detail) == 0) short_landed = cycle;
    end
    if (short_landed == 0 || copies[1].recorded)
      tb_error("the long copy retired before the second short copy's bytes landed");
    else
      tb_note($sformatf("second short copy's bytes landed at %0d, long copy running",
                        short_landed));

    // Expect the records in ring order
    wait_records(100_000);
    long_record = record_cycle(0, 0, copies[1].cookie);
    short_record = record_cycle(0, 0, copies[2].cookie);
    tb_note($sformatf("long copy recorded at %0d, second short copy at %0d", long_record,
                      short_record));
    if (short_record != 0 && short_record < long_record)
      tb_error("the second short copy retired ahead of the long copy before it");
    check_all();
  endtask

  `BSP_TEST("test_d2h_staging_stall", test_d2h_staging_stall)
  `BSP_TEST("test_msix_mask_first_write", test_msix_mask_first_write)
  `BSP_TEST("test_fault_status_other_writes", test_fault_status_other_writes)
  `BSP_TEST("test_fault_overflow_clear", test_fault_overflow_clear)
  `BSP_TEST("test_fault_overflow_empty_dword", test_fault_overflow_empty_dword)
  `BSP_TEST("test_retire_order_slot_reuse", test_retire_order_slot_reuse)
  `BSP_TEST("test_d2h_staging_stall_512", test_d2h_staging_stall_512)
