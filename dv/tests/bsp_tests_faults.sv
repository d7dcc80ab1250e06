// Fault tests

  localparam addr_t UnmappedIova = DataIova + DataSpan + 64'h1000;
  localparam addr_t ReadOnlyIova = 64'h0000_0030_0000_0000;
  localparam addr_t BadMsiIova = 64'h0000_0040_0000_0080;
  localparam addr_t FailingTableIova = 64'h0000_0050_0000_0000;
  localparam addr_t MixedIova = 64'h0000_0060_0000_0000;
  localparam addr_t MixedIovaStride = 64'h0000_0000_0100_0000;
  localparam addr_t PageBytes = 64'h1000;
  localparam addr_t LargeLeafBytes = 64'h20_0000;
  localparam longint AnyAddr = -1;
  localparam int GateDropAttempts = 12;

  // Fault log entries a test expects

  typedef struct {
    int func;
    int queue;
    int kind;
    longint addr;
  } fault_case_t;

  fault_case_t fault_cases[$];

  function automatic void expect_log(int func, int queue, fault_kind_e kind, longint addr);
    longint field = (addr < 0) ? AnyAddr : longint'(addr & 64'h0000_ffff_ffff_ffff);
    fault_cases.push_back('{func, queue, int'(kind), field});
  endfunction

  // Find each expected entry in the log as read back, matching every field
  function automatic void check_log_fields();
    foreach (fault_cases[c]) begin
      fault_kind_e kind = fault_kind_e'(fault_cases[c].kind);
      string seen = "";
      bit exact = 0;
      foreach (faults_seen[i]) begin
        if (faults_seen[i].func != fault_cases[c].func ||
            faults_seen[i].kind != fault_cases[c].kind)
          continue;
        seen = {seen, $sformatf(" q%0d/%h", faults_seen[i].queue, faults_seen[i].addr)};
        if (faults_seen[i].queue == fault_cases[c].queue &&
            (fault_cases[c].addr < 0 || longint'(faults_seen[i].addr) == fault_cases[c].addr))
          exact = 1;
      end
      if (seen == "")
        tb_error($sformatf("no %s entry for f%0d in the fault log", kind.name(),
                           fault_cases[c].func));
      else if (!exact)
        tb_error($sformatf("%s of f%0d: expected q%0d addr %s, the log has (queue/addr)%s",
                           kind.name(), fault_cases[c].func, fault_cases[c].queue,
                           fault_cases[c].addr < 0 ? "any" : $sformatf("%h", fault_cases[c].addr),
                           seen));
      else
        tb_note($sformatf("%s of f%0d q%0d addr %s logged", kind.name(), fault_cases[c].func,
                          fault_cases[c].queue,
                          fault_cases[c].addr < 0 ? "any" : $sformatf("%h", fault_cases[c].addr)));
    end
  endfunction

  // Compare FN_FAULT, MF_FAULT and the kinds expected of a function
  task automatic check_fault_status(input int func, input int unsigned required);
    longint unsigned own;
    longint unsigned mgmt;
    int status;
    reg_read(func, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, own, status);
    reg_read(0, 1, int'(bsp_dpi_mg_func(func, MfFaultReg)), 4, mgmt, status);
    tb_note($sformatf("f%0d FN_FAULT %h MF_FAULT %h", func, own[14:0], mgmt[14:0]));
    if (own[14:0] != mgmt[14:0]) tb_error($sformatf("f%0d FN_FAULT differs from MF_FAULT", func));
    if ((32'(own[14:0]) & required) != required)
      tb_error($sformatf("f%0d FN_FAULT %h lacks bits %h", func, own[14:0],
                         required & ~32'(own[14:0])));
`ifdef BSP_REF_MODEL
    if (ref_model != null && ref_model.check_fault_status(func, 32'(own)) != 0)
      tb_error($sformatf("f%0d fault status differs from the model", func));
`endif
  endtask

  function automatic int unsigned kind_bits(int func);
    int unsigned bits = 0;
    foreach (fault_cases[c])
      if (fault_cases[c].func == func) bits |= bsp_dpi_fault_bit(fault_cases[c].kind);
    return bits;
  endfunction

  // Copies whose outcome replaces their record

  // A failed fetch writes its record with cookie 0 and raises no message
  function automatic void expect_fetch_record(int index, status_e status);
    copies[index].cookie = 0;
    copies[index].irq = 0;
    copies[index].status = int'(status);
  endfunction

  // A copy whose record is never written
  function automatic void expect_no_record(int index);
    copies[index].recorded = 1;
    copies[index].status = 32'hfd;
    copies[index].seen_status = 32'hfd;
  endfunction

  function automatic void forget_copies(int func);
    foreach (copies[i])
      if (copies[i].func == func && !copies[i].recorded) expect_no_record(i);
    foreach (irq_owed[key]) if (key / 16 == func) irq_owed[key] = 0;
  endfunction

  function automatic addr_t ring_iova(int func, int queue);
    return queues[owed_key(func, queue)].desc_iova;
  endfunction

  function automatic addr_t record_iova(int func, int queue);
    return queues[owed_key(func, queue)].cpl_iova;
  endfunction

  task automatic expect_head(input int func, input int queue, input int head);
    reg_expect(func, 0, int'(bsp_dpi_queue_reg(queue, QHead)), 4, longint'(head), 64'hffff,
               $sformatf("f%0d q%0d head", func, queue));
  endtask

  // Register, descriptor, translation, aperture and message faults of f1
  task automatic fields_function_one();
    addr_t iova;
    addr_t dev_off;
    addr_t slot;
    tb_note("f1: register, descriptor, translation, aperture and message faults");
    bring_up(1, 0, 0);
    for (int q = 1; q <= 6; q++) setup_queue(1, q, 5, 0);
    setup_queue(1, 7, 5, 1);

    // Refuse a write outside the queue registers and one across a queue register word
    reg_write(1, 0, 'h5000, 64'h1234, 4);
    expect_log(1, 0, FK_MMIO, 'h5000);
    reg_write(1, 0, int'(bsp_dpi_queue_reg(9, QDescBase)), 64'h0000_0012_3456_7800, 12);
    expect_log(1, 9, FK_MMIO, longint'(bsp_dpi_queue_reg(9, QDescBase)));

    // Drop a doorbell to a disabled queue
    reg_write(1, 0, int'(bsp_dpi_doorbell(10)), 7, 4);
    expect_log(1, 10, FK_DOORBELL, 7);

    // Enable a queue with a ring size out of range
    reg_write(1, 0, int'(bsp_dpi_queue_reg(11, QCtrl)), longint'(bsp_dpi_queue_ctrl(1, 2, 0)), 4);
    expect_log(1, 11, FK_DESC, AnyAddr);
    expect_log(1, 11, FK_QUEUE_HALT, AnyAddr);

    // Set a reserved control bit on q1
    iova = host_alloc(1, 256);
    post_copy(1, 1, DIR_H2D, iova, dev_alloc(1, 256), 256, 1, int'(ST_DESC_ERR));
    slot = host_pa(1, ring_iova(1, 1), 0);
    stim_host32(slot + 20, bsp_dpi_desc_ctrl(int'(DIR_H2D), 1, 0) | 32'h10);
    expect_log(1, 1, FK_DESC, longint'(ring_iova(1, 1)));
    expect_log(1, 1, FK_QUEUE_HALT, 0);

    // Read an unmapped source on q2
    post_copy(1, 2, DIR_H2D, UnmappedIova + 64'h40, dev_alloc(1, 256), 256, 1,
              int'(ST_XLAT_FAULT));
    expect_log(1, 2, FK_XLAT, longint'(UnmappedIova + 64'h40));
    expect_log(1, 2, FK_QUEUE_HALT, 0);

    // Write a read-only page on q3
    map_range(1, ReadOnlyIova, func_pa(1) + 64'h0600_0000, PageBytes, 2, 1, 0);
    dev_off = dev_alloc(1, 256);
    fill_source(1, DIR_D2H, ReadOnlyIova + 64'h80, dev_off, 256);
    post_copy(1, 3, DIR_D2H, ReadOnlyIova + 64'h80, dev_off, 256, 1, int'(ST_XLAT_FAULT));
    expect_log(1, 3, FK_XLAT, longint'(ReadOnlyIova + 64'h80));
    expect_log(1, 3, FK_QUEUE_HALT, 0);

    // Unmap the descriptor ring of q4 after posting
    iova = host_alloc(1, 256);
    fill_source(1, DIR_H2D, iova, 0, 256);
    post_copy(1, 4, DIR_H2D, iova, dev_alloc(1, 256), 256, 1);
    expect_fetch_record(copies.size() - 1, ST_XLAT_FAULT);
    unmap_leaf(1, ring_iova(1, 4), 2);
    expect_log(1, 4, FK_XLAT, longint'(ring_iova(1, 4)));
    expect_log(1, 4, FK_QUEUE_HALT, 0);

    // Unmap the completion ring of q5
    add_copy(1, 5, DIR_H2D, 256);
    expect_no_record(copies.size() - 1);
    unmap_leaf(1, record_iova(1, 5), 2);
    expect_log(1, 5, FK_XLAT, longint'(record_iova(1, 5)));
    expect_log(1, 5, FK_QUEUE_HALT, 0);

    // Cross the aperture end on q6, with the third read starting at the end
    iova = host_alloc(1, 2048, 512);
    fill_source(1, DIR_H2D, iova, 0, 2048);
    post_copy(1, 6, DIR_H2D, iova, DevWindowSize - 1024, 2048, 1, int'(ST_APERTURE));
    expect_log(1, 6, FK_APERTURE, longint'(DevWindowSize));
    expect_log(1, 6, FK_QUEUE_HALT, 0);

    // Point vector 1 of q7 at an unmapped address, unmasking it with the data write
    reg_write(1, 0, int'(bsp_dpi_msix_reg(1, MsixAddrLo)), BadMsiIova);
    reg_write(1, 0, int'(bsp_dpi_msix_reg(1, MsixData)), 64'h0000_0000_0000_0bad);
    add_copy(1, 7, DIR_D2H, 256);
    expect_log(1, 0, FK_MSIX_XLAT, longint'(BadMsiIova));

    // Run every queue
    for (int q = 1; q <= 7; q++) ring_doorbell(1, q);
    wait_records(60_000);
    wait_cycles(2000);
    irq_owed[owed_key(1, 7)] = 0;

    // Expect each halt with its status, and q5 still at its failing descriptor
    expect_halt(1, 1, ST_DESC_ERR);
    expect_halt(1, 2, ST_XLAT_FAULT);
    expect_halt(1, 3, ST_XLAT_FAULT);
    expect_halt(1, 4, ST_XLAT_FAULT);
    expect_halt(1, 5, ST_XLAT_FAULT);
    expect_halt(1, 6, ST_APERTURE);
    expect_halt(1, 11, ST_DESC_ERR);
    expect_head(1, 5, 0);
    expect_head(1, 4, 1);
    check_faults();
  endtask

  // Device, completion and table read faults of f2
  task automatic fields_function_two();
    addr_t iova;
    addr_t pa;
    addr_t table_read;
    axi_err_t axi_entry;
    tb_note("f2: device, completion, fetch and table read faults");
    bring_up(2, 0, 0);
    for (int q = 1; q <= 7; q++) setup_queue(2, q, 5, 0);

    // Fail the AXI write of q1 and the AXI read of q2
    add_copy(2, 1, DIR_H2D, 512, 512, 512);
    copies[copies.size() - 1].status = int'(ST_AXI_ERR);
    axi_entry.base = dev_base(2) + copies[copies.size() - 1].dev_off;
    axi_entry.size = 512;
    axi_errors.push_back(axi_entry);
    model_axi_error(axi_entry.base, axi_entry.size);
    expect_log(2, 1, FK_AXI_WR, longint'(copies[copies.size() - 1].dev_off));
    expect_log(2, 1, FK_QUEUE_HALT, 0);
    add_copy(2, 2, DIR_D2H, 512, 512, 512);
    copies[copies.size() - 1].status = int'(ST_AXI_ERR);
    axi_entry.base = dev_base(2) + copies[copies.size() - 1].dev_off;
    axi_errors.push_back(axi_entry);
    model_axi_error(axi_entry.base, axi_entry.size);
    expect_log(2, 2, FK_AXI_RD, longint'(copies[copies.size() - 1].dev_off));
    expect_log(2, 2, FK_QUEUE_HALT, 0);

    // Answer the second read of q3 with UR
    iova = host_alloc(2, 1024, 512);
    fill_source(2, DIR_H2D, iova, 0, 1024);
    host_inject(host_pa(2, iova + 576, 0), 64, HE_UR);
    post_copy(2, 3, DIR_H2D, iova, dev_alloc(2, 1024, 512), 1024, 1, int'(ST_CPL_UR));
    expect_log(2, 3, FK_CPL_UR, longint'(host_pa(2, iova + 512, 0)));
    expect_log(2, 3, FK_QUEUE_HALT, 0);

    // Answer q4 with CA and poison a middle completion of q5
    iova = host_alloc(2, 512, 512);
    pa = host_pa(2, iova, 0);
    fill_source(2, DIR_H2D, iova, 0, 512);
    host_inject(pa, 512, HE_CA);
    post_copy(2, 4, DIR_H2D, iova, dev_alloc(2, 512, 512), 512, 1, int'(ST_CPL_CA));
    expect_log(2, 4, FK_CPL_CA, longint'(pa));
    expect_log(2, 4, FK_QUEUE_HALT, 0);
    iova = host_alloc(2, 512, 512);
    pa = host_pa(2, iova, 0);
    fill_source(2, DIR_H2D, iova, 0, 512);
    host_inject(pa, 512, HE_POISON, 3);
    post_copy(2, 5, DIR_H2D, iova, dev_alloc(2, 512, 512), 512, 1, int'(ST_POISON));
    expect_log(2, 5, FK_CPL_POISON, longint'(pa));
    expect_log(2, 5, FK_QUEUE_HALT, 0);

    // Answer the descriptor fetch of q6 with CA
    pa = host_pa(2, ring_iova(2, 6), 0);
    add_copy(2, 6, DIR_H2D, 256);
    expect_fetch_record(copies.size() - 1, ST_CPL_CA);
    host_inject(pa, 32, HE_CA);
    expect_log(2, 6, FK_CPL_CA, longint'(pa));
    expect_log(2, 6, FK_QUEUE_HALT, 0);

    // Fail the table read behind the source of q7
    map_range(2, FailingTableIova, func_pa(2) + 64'h0600_0000, PageBytes, 2, 1, 1);
    table_read = (table_at(2, FailingTableIova, 2) + 8 * ((FailingTableIova >> 12) & 511)) &
                 ~addr_t'(63);
    fill_source(2, DIR_H2D, FailingTableIova, 0, 256);
    host_inject(table_read, 64, HE_UR);
    post_copy(2, 7, DIR_H2D, FailingTableIova, dev_alloc(2, 256), 256, 1, int'(ST_XLAT_FAULT));
    expect_log(0, 0, FK_CPL_UR, longint'(table_read));
    expect_log(2, 7, FK_XLAT, longint'(FailingTableIova));
    expect_log(2, 7, FK_QUEUE_HALT, 0);

    // Run every queue
    for (int q = 1; q <= 7; q++) ring_doorbell(2, q);
    wait_records(60_000);
    wait_cycles(2000);
    expect_halt(2, 1, ST_AXI_ERR);
    expect_halt(2, 2, ST_AXI_ERR);
    expect_halt(2, 3, ST_CPL_UR);
    expect_halt(2, 4, ST_CPL_CA);
    expect_halt(2, 5, ST_POISON);
    expect_halt(2, 6, ST_CPL_CA);
    expect_halt(2, 7, ST_XLAT_FAULT);
    clear_host_errors();
    check_faults();
  endtask

  // A timed-out read of f3 whose completions come back after the quarantine
  task automatic fields_function_three();
    addr_t iova;
    addr_t pa;
    int late_tag = -1;
    longint unsigned stop;
    tb_note("f3: timeout and unexpected completions");
    bring_up(3, 0, 0);
    setup_queue(3, 2, 5, 0);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), 4, 8);
    iova = host_alloc(3, 512, 512);
    pa = host_pa(3, iova, 0);
    fill_source(3, DIR_H2D, iova, 0, 512);
    host_inject(pa, 512, HE_DROP);
    bsp_tb_top.u_host.late_base = pa;
    bsp_tb_top.u_host.late_size = 512;
    bsp_tb_top.u_host.late_delay = 12_000;
    bsp_tb_top.u_host.read_log.delete();
    post_copy(3, 2, DIR_H2D, iova, dev_alloc(3, 512, 512), 512, 1, int'(ST_TIMEOUT));
    ring_doorbell(3, 2);
    wait_records(20_000);
    foreach (bsp_tb_top.u_host.read_log[i])
      if (bsp_tb_top.u_host.read_log[i].start == pa) late_tag = bsp_tb_top.u_host.read_log[i].tag;
    expect_log(3, 2, FK_CPL_TIMEOUT, longint'(pa));
    expect_log(3, 2, FK_QUEUE_HALT, 0);
    expect_log(3, 0, FK_CPL_UNEXPECTED, longint'(late_tag));
    model_expect_faults(3, 0, FK_CPL_UNEXPECTED, 8);

    // Let the held completions arrive
    stop = cycle + 20_000;
    while (bsp_tb_top.u_host.late_cpls.size() > 0 && cycle < stop) wait_cycles(64);
    wait_cycles(500);
    tb_note($sformatf("%0d late completions sent for tag %0d", bsp_tb_top.u_host.late_sent,
                      late_tag));
    clear_host_errors();
    check_faults();
  endtask

  // Bus-master clear of a fresh VF per attempt, at a later point of its copies each time, until
  // a request of the VF is dropped at the RQ gate
  task automatic fields_gate_drop();
    int queue = 3;
    int drops = 0;
    int attempts = 0;
    int first_seen;
    tb_note("gate drops: bus-master clear of one VF per attempt while f5 and f6 copy");
    for (int f = 5; f <= 6; f++) begin
      bring_up(f, 2, 0);
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < 6; n++)
          add_copy(f, q, q == 0 ? DIR_H2D : DIR_D2H, 32768, 64, 64, 0, 0, 0);
        ring_doorbell(f, q);
      end
    end

    for (int f = 8; f < 8 + GateDropAttempts && drops == 0; f++) begin
      addr_t ring_pa = func_pa(f) + addr_t'(queue) * 64'h4000;
      addr_t data_pa = func_pa(f) + 64'h0400_0000;
      int delay = 700 + 131 * attempts;
      attempts++;
      first_seen = faults_seen.size();

      // Start copies both ways on a bypass VF, then clear its bus mastering
      bring_up(f, 0, 0, 1);
      setup_queue(f, queue, 5, 0);
      for (int n = 0; n < 4; n++)
        add_copy(f, queue, n % 2 == 0 ? DIR_H2D : DIR_D2H, 16384, 64, 64, 0, 0, 0);
      ring_doorbell(f, queue);
      wait_cycles(delay);
      bsp_tb_top.u_sb.set_bme(f, 0);
      expect_log(f, queue, FK_QUEUE_HALT, AnyAddr);
      wait_cycles(3000);
      forget_copies(f);
      expect_halt(f, queue, ST_GATE_DROP);
      check_faults();

      // Every entry dropped at the gate names the queue and a host address of its own requests
      for (int i = first_seen; i < faults_seen.size(); i++) begin
        if (faults_seen[i].func != f || faults_seen[i].kind != int'(FK_GATE_DROP)) continue;
        drops++;
        if (faults_seen[i].queue != queue ||
            !((faults_seen[i].addr >= ring_pa && faults_seen[i].addr < ring_pa + 64'h4000) ||
              (faults_seen[i].addr >= data_pa && faults_seen[i].addr < data_pa + DataSpan)))
          tb_error($sformatf("FK_GATE_DROP of f%0d q%0d addr %h, expected q%0d and its own memory",
                             f, faults_seen[i].queue, faults_seen[i].addr, queue));
      end
      tb_note($sformatf("f%0d lost bus mastering %0d cycles after its doorbell: %0d gate drops",
                        f, delay, drops));
    end
    if (drops == 0)
      tb_error($sformatf("no FK_GATE_DROP in %0d attempts, so its queue field went unchecked",
                         attempts));
    wait_records(100_000);
  endtask

  // Provoke every fault kind and check each log entry field by field
  task automatic test_fault_log_fields();
    set_budget(400_000);
    init_dut();
    faults_seen.delete();
    fault_cases.delete();
    fields_function_one();
    fields_function_two();
    fields_function_three();
    fields_gate_drop();

    // Compare the log, the status registers and the model
    check_all();
    check_log_fields();
    for (int f = 0; f <= 3; f++) check_fault_status(f, kind_bits(f));
  endtask

  // One VF floods the log with dropped doorbells while two functions copy
  task automatic test_fault_log_overflow();
    longint unsigned data;
    int status;
    int storm = 48;
    set_budget(300_000);
    init_dut();
    faults_seen.delete();
    bring_up(0, 2, 0);
    bring_up(2, 2, 0);
    enable_function(5);
    for (int f = 0; f <= 2; f += 2)
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < 3; n++)
          add_copy(f, q, q == 0 ? DIR_H2D : DIR_D2H, 2048 + rng.below(6000), 1, 1, rng.below(64),
                   rng.below(64), n == 2);
        ring_doorbell(f, q);
      end

    // Storm from f5 to its disabled queue 4
    tb_note($sformatf("%0d dropped doorbells from f5", storm));
    for (int i = 0; i < storm; i++)
      bsp_tb_top.u_mmio.mmio_post(5, int'(bsp_dpi_bar(0)), int'(bsp_dpi_doorbell(4)),
                                  64'h100 + longint'(i), 4);
    wait_records(150_000);
    wait_cycles(500);
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, data, status);
    tb_note($sformatf("overflow count %0d", data[31:0]));
    if (data[31:0] != 32'(storm - int'(FaultLogDepth)))
      tb_error($sformatf("overflow count %0d, expected %0d", data[31:0],
                         storm - int'(FaultLogDepth)));

    // Clear the status bit, then fault once more into the full log
    reg_write(5, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 64'h7fff, 4);
    reg_expect(5, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4, 0, 64'h7fff, "f5 FN_FAULT cleared");
    reg_write(5, 0, int'(bsp_dpi_doorbell(4)), 64'h200, 4);
    wait_cycles(50);
    reg_expect(5, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 4,
               longint'(bsp_dpi_fault_bit(int'(FK_DOORBELL))), 64'h7fff,
               "f5 FN_FAULT set by a fault into the full log");
    reg_expect(0, 1, int'(bsp_dpi_mg_func(5, MfFaultReg)), 4,
               longint'(bsp_dpi_fault_bit(int'(FK_DOORBELL))), 64'h7fff, "f5 MF_FAULT");
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, data, status);
    if (data[31:0] != 32'(storm + 1 - int'(FaultLogDepth)))
      tb_error($sformatf("overflow count %0d after one more fault, expected %0d", data[31:0],
                         storm + 1 - int'(FaultLogDepth)));

    // Expect the oldest entries in order, each naming queue 4
    check_all();
    if (faults_seen.size() != int'(FaultLogDepth))
      tb_error($sformatf("%0d log entries, expected %0d", faults_seen.size(), FaultLogDepth));
    foreach (faults_seen[i]) begin
      if (faults_seen[i].func != 5 || faults_seen[i].queue != 4 ||
          faults_seen[i].kind != int'(FK_DOORBELL) ||
          faults_seen[i].addr != 64'h100 + longint'(i)) begin
        tb_error($sformatf("log entry %0d: f%0d q%0d kind %0d addr %h, expected f5 q4 kind %0d %h",
                           i, faults_seen[i].func, faults_seen[i].queue, faults_seen[i].kind,
                           faults_seen[i].addr, FK_DOORBELL, 32'h100 + i));
        break;
      end
    end
  endtask

  // Fault storm

  localparam int StormFunc = 7;
  localparam int StormQueues = 8;
  localparam int StormDoorbellQueue = 9;
  localparam int StormMmioOffset = 'h5000;
  localparam int StormLoads = 10;
  localparam int StormLoadBytes = 1 << 20;

  // The specification lets cq_ready_o drop for a few cycles while an earlier request is applied,
  // so a refused write that waits longer than this counts as held back
  localparam int StormAcceptCycles = 32;

  // Faults raised by the storm, counted as they are provoked
  int storm_mmio;
  int storm_doorbells;
  int storm_halts[StormQueues];
  bit storming;
  int storm_active;
  longint unsigned storm_accept_worst;
  longint unsigned probe_worst;
  int probe_count;

  function automatic int storm_records(int queue);
    int count = 0;
    foreach (record_log[i])
      if (record_log[i].func == StormFunc && record_log[i].queue == queue) count++;
    return count;
  endfunction

  // Run one queue of the storm VF into a halt again and again
  task automatic storm_queue(input int queue);
    longint unsigned data;
    int status;
    int round = 0;
    storm_active++;
    while (storming) begin
      int earlier = storm_records(queue);
      longint unsigned stop;
      post_copy(StormFunc, queue, DIR_H2D, UnmappedIova + addr_t'(queue) * PageBytes, 0, 256, 0,
                int'(ST_XLAT_FAULT));
      ring_doorbell(StormFunc, queue);
      if (round > 0) restart_queue(StormFunc, queue);
      round++;

      // Wait for the record, then for the halt
      stop = cycle + 20_000;
      while (storm_records(queue) == earlier && cycle < stop) wait_cycles(8);
      do reg_read(StormFunc, 0, int'(bsp_dpi_queue_reg(queue, QStatus)), 4, data, status);
      while (bsp_dpi_queue_halted(32'(data)) == 0 && cycle < stop);
      if (storm_records(queue) == earlier || bsp_dpi_queue_halted(32'(data)) == 0) begin
        tb_error($sformatf("storm queue %0d did not halt again in round %0d", queue, round));
        break;
      end
      storm_halts[queue]++;
    end
    storm_active--;
  endtask

  // Refused writes and dropped doorbells at a steady pace, timing their acceptance
  task automatic storm_registers();
    int id;
    longint unsigned posted;
    while (storming) begin
      posted = cycle;
      bsp_tb_top.u_mmio.mmio_post(StormFunc, int'(bsp_dpi_bar(0)), StormMmioOffset,
                                  longint'(storm_mmio), 4);
      id = bsp_tb_top.u_mmio.last_id();
      storm_mmio++;
      if (storm_mmio % 2 == 0) begin
        bsp_tb_top.u_mmio.mmio_post(StormFunc, int'(bsp_dpi_bar(0)),
                                    int'(bsp_dpi_doorbell(StormDoorbellQueue)),
                                    64'h4000 + longint'(storm_doorbells), 4);
        storm_doorbells++;
      end
      wait_cycles(StormAcceptCycles);
      if (bsp_tb_top.u_mmio.accepted_at(id) == 0)
        tb_error($sformatf("refused write still waiting after %0d cycles", StormAcceptCycles));
      else if (bsp_tb_top.u_mmio.accepted_at(id) - posted > storm_accept_worst)
        storm_accept_worst = bsp_tb_top.u_mmio.accepted_at(id) - posted;
    end
  endtask

  // Read a register of another function now and then, timing the answer
  task automatic storm_probe(input int func);
    longint unsigned data;
    int status;
    longint unsigned start;
    while (storming) begin
      start = cycle;
      reg_read(func, 0, int'(bsp_dpi_queue_reg(0, QTail)), 4, data, status);
      if (status != StatusOk)
        tb_error($sformatf("probe read of f%0d answered with status %0d", func, status));
      if (cycle - start > probe_worst) probe_worst = cycle - start;
      probe_count++;
      wait_cycles(997);
    end
  endtask

  function automatic longint unsigned window_bytes(int window, int func, bit write);
    if (write) return write_bytes.exists(window) && write_bytes[window].exists(func) ?
                      write_bytes[window][func] : 0;
    return read_bytes.exists(window) && read_bytes[window].exists(func) ?
           read_bytes[window][func] : 0;
  endfunction

  // Hand over one more descriptor and check that the doorbell is taken
  task automatic ring_and_confirm(input int func, input int queue);
    longint unsigned data;
    int status;
    int expected;
    ring_doorbell(func, queue);
    expected = queues[owed_key(func, queue)].position % (1 << queues[owed_key(func, queue)].log2);
    reg_read(func, 0, int'(bsp_dpi_queue_reg(queue, QTail)), 4, data, status);
    if (status != StatusOk || int'(data[15:0]) != expected)
      tb_error($sformatf("f%0d q%0d tail %0d after its doorbell, expected %0d", func, queue,
                         data[15:0], expected));
  endtask

  // One VF faults without pause while four functions copy with weights 1 to 4
  task automatic test_fault_storm_share();
    int copiers[4] = '{1, 2, 3, 4};
    int weight_sum = 0;
    longint unsigned baseline[2];
    int base_window;
    int first_storm;
    int last_storm;
    longint unsigned data;
    int status;
    int raised;
    int entries = 0;
    longint unsigned next_doorbell = 64'h4000;
    set_budget(700_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    window_cycles = 65536;
    storm_mmio = 0;
    storm_doorbells = 0;
    storm_accept_worst = 0;
    probe_worst = 0;
    probe_count = 0;
    foreach (storm_halts[q]) storm_halts[q] = 0;

    // Copiers with weights 1 to 4, reads on q0 and writes on q1
    foreach (copiers[c]) begin
      int f = copiers[c];
      bring_up(f, 2, 1, 0, 5);
      reg_write(0, 1, int'(bsp_dpi_mg_func(f, MfWeightReg)), longint'(c + 1), 4);
      weight_sum += c + 1;
      for (int n = 0; n < StormLoads; n++) begin
        post_copy(f, 0, DIR_H2D, data_base(f), 0, StormLoadBytes, 0);
        expect_no_record(copies.size() - 1);
        post_copy(f, 1, DIR_D2H, data_base(f) + DataSpan / 2, 0, StormLoadBytes, 0);
        expect_no_record(copies.size() - 1);
      end
    end
    bring_up(StormFunc, StormQueues, 0, 0, 4);

    // Hand over all but the last load of each queue, keeping one doorbell for the storm
    foreach (copiers[c])
      for (int q = 0; q < 2; q++)
        reg_write(copiers[c], 0, int'(bsp_dpi_doorbell(q)), longint'(StormLoads - 1), 4);

    // Measure one window without the storm
    base_window = int'((cycle + 8000) / 65536) + 1;
    while (cycle < longint'(base_window + 1) * 65536) wait_cycles(256);
    for (int w = 0; w < 2; w++) begin
      baseline[w] = 0;
      foreach (copiers[c]) baseline[w] += window_bytes(base_window, copiers[c], w);
      tb_note($sformatf("window %0d without the storm: %s %0d bytes, %0.1f%% of the link",
                        base_window, w ? "D2H" : "H2D", baseline[w],
                        100.0 * real'(baseline[w]) / real'(64 * 65536)));
    end

    // Start the storm with the next window and measure three windows
    tb_note($sformatf("f%0d starts faulting", StormFunc));
    storming = 1;
    storm_active = 0;
    first_storm = base_window + 1;
    last_storm = first_storm + 2;
    for (int q = 0; q < StormQueues; q++) begin
      automatic int queue = q;
      fork
        storm_queue(queue);
      join_none
    end
    fork
      storm_registers();
      storm_probe(1);
      begin
        wait_cycles(4000);

        // Clear the storm VF's status while its faults overflow the log
        reg_write(StormFunc, 0, int'(bsp_dpi_fn_reg(FnFaultReg)), 64'h7fff, 4);
        foreach (copiers[c]) ring_and_confirm(copiers[c], 0);
        wait_cycles(20_000);
        foreach (copiers[c]) ring_and_confirm(copiers[c], 1);
        while (cycle < longint'(last_storm + 1) * 65536) wait_cycles(256);
        storming = 0;
      end
    join
    while (storm_active > 0) wait_cycles(64);
    wait_cycles(3000);
    tb_note($sformatf("storm over: %0d refused writes, %0d dropped doorbells, %0d queue halts",
                      storm_mmio, storm_doorbells, storm_halts.sum()));

    // Compare each copier's bytes with its weighted share of the storm-free rate
    for (int w = first_storm; w <= last_storm; w++) begin
      for (int dir = 0; dir < 2; dir++) begin
        longint unsigned total = 0;
        foreach (copiers[c]) total += window_bytes(w, copiers[c], dir);
        tb_note($sformatf("window %0d with the storm: %s %0d bytes, %0.1f%% of the link", w,
                          dir ? "D2H" : "H2D", total, 100.0 * real'(total) / real'(64 * 65536)));
        foreach (copiers[c]) begin
          real share = real'(baseline[dir]) * real'(c + 1) / real'(weight_sum);
          real got = real'(window_bytes(w, copiers[c], dir));
          tb_note($sformatf(
              "measure: share_window%0d_%s_f%0d %0.1f%% (target >= 95%%), %0.0f of %0.0f", w,
              dir ? "d2h" : "h2d", copiers[c], 100.0 * got / share, got, share));
          if (got < 0.95 * share)
            tb_error($sformatf("window %0d f%0d %s got %0.1f%% of its weighted share", w,
                               copiers[c], dir ? "D2H" : "H2D", 100.0 * got / share));
        end
      end
    end

    // Expect every fault counted, the status bits set and the oldest entries kept in order
    raised = storm_mmio + storm_doorbells;
    foreach (storm_halts[q]) raised += 2 * storm_halts[q];
    reg_read(0, 1, int'(bsp_dpi_mg_reg(MgFaultOverflowReg)), 4, data, status);
    tb_note($sformatf("measure: fault_overflow %0d (target = %0d raised - %0d logged)", data[31:0],
                      raised, FaultLogDepth));
    if (data[31:0] != 32'(raised - int'(FaultLogDepth)))
      tb_error($sformatf("MG_FAULT_OVERFLOW %0d, expected %0d", data[31:0],
                         raised - int'(FaultLogDepth)));
    fault_cases.delete();
    expect_log(StormFunc, 0, FK_MMIO, StormMmioOffset);
    expect_log(StormFunc, StormDoorbellQueue, FK_DOORBELL, AnyAddr);
    expect_log(StormFunc, 0, FK_XLAT, AnyAddr);
    expect_log(StormFunc, 0, FK_QUEUE_HALT, AnyAddr);
    check_fault_status(StormFunc, kind_bits(StormFunc));
    foreach (copiers[c]) check_fault_status(copiers[c], 0);
    faults_seen.delete();
    check_faults();
    foreach (faults_seen[i]) begin
      fault_entry_t entry = faults_seen[i];
      bit fits = entry.func == StormFunc;
      case (entry.kind)
        int'(FK_MMIO): fits &= entry.queue == 0 && entry.addr == longint'(StormMmioOffset);
        int'(FK_DOORBELL): begin
          fits &= entry.queue == StormDoorbellQueue && entry.addr == next_doorbell;
          next_doorbell++;
        end
        int'(FK_XLAT): fits &= entry.queue < StormQueues &&
                              entry.addr == UnmappedIova + addr_t'(entry.queue) * PageBytes;
        int'(FK_QUEUE_HALT): fits &= entry.queue < StormQueues;
        default: fits = 0;
      endcase
      if (!fits)
        tb_error($sformatf("log entry %0d: f%0d q%0d kind %0d addr %h is no fault of the storm", i,
                           entry.func, entry.queue, entry.kind, entry.addr));
      entries++;
    end
    if (entries != int'(FaultLogDepth))
      tb_error($sformatf("%0d log entries after the storm, expected %0d", entries, FaultLogDepth));
    foreach (record_log[i])
      if (record_log[i].func == StormFunc && record_log[i].status != int'(ST_XLAT_FAULT))
        tb_error($sformatf("storm record q%0d entry %0d has status %0d", record_log[i].queue,
                           record_log[i].entry, record_log[i].status));

    // Expect every source answered during the storm
    tb_note($sformatf("measure: storm_write_accept_worst_cycles %0d (target <= %0d)",
                      storm_accept_worst, StormAcceptCycles));
    tb_note($sformatf("measure: probe_read_worst_cycles %0d in %0d reads (target: all answered)",
                      probe_worst, probe_count));
  endtask

  // Copies across leaf boundaries

  // A 2 MiB leaf between runs of 4 KiB leaves, each run mapped in reverse page order
  function automatic void map_mixed_region(int func, addr_t iova, addr_t pa);
    for (int p = 0; p < 8; p++) begin
      map_leaf(func, iova + LargeLeafBytes - PageBytes * addr_t'(p + 1),
               pa + PageBytes * addr_t'(p), 2, 1, 1);
      map_leaf(func, iova + 2 * LargeLeafBytes + PageBytes * addr_t'(p),
               pa + 64'h10_0000 + PageBytes * addr_t'(7 - p), 2, 1, 1);
    end
    map_leaf(func, iova + LargeLeafBytes, pa + LargeLeafBytes, 1, 1, 1);
    host_allow(func, pa, 8 * PageBytes, 1);
    host_allow(func, pa + 64'h10_0000, 8 * PageBytes, 1);
    host_allow(func, pa + LargeLeafBytes, LargeLeafBytes, 1);
  endfunction

  // Each copy crosses a 4 KiB leaf boundary and a boundary between a 4 KiB and a 2 MiB leaf
  task automatic test_copy_crosses_4k_and_2m();
    int unsigned ahead[4] = '{5003, 4100, 8000, 6001};
    int unsigned beyond[4] = '{3997, 2901, 187, 1999};
    int count = 0;
    set_budget(150_000);
    init_dut();

    // f1 splits at 256 and 512 bytes, f2 at 128 bytes both ways
    bring_up(1, 2, 0);
    bring_up(2, 2, 0);
    bsp_tb_top.u_sb.set_function(2, 1, 1, 0, 0);
    wait_cycles(4);
    for (int f = 1; f <= 2; f++)
      for (int region = 0; region < 4; region++)
        map_mixed_region(f, MixedIova + MixedIovaStride * addr_t'(region),
                         func_pa(f) + 64'h0800_0000 + 64'h80_0000 * addr_t'(region));

    // Cross into the 2 MiB leaf in one direction and out of it in the other
    for (int f = 1; f <= 2; f++)
      for (int region = 0; region < 4; region++)
        for (int side = 0; side < 2; side++) begin
          addr_t region_iova = MixedIova + MixedIovaStride * addr_t'(region);
          addr_t boundary = region_iova + LargeLeafBytes * addr_t'(side + 1);
          int unsigned back = side == 0 ? ahead[region] : ahead[3 - region] + 97;
          int unsigned length = back + (side == 0 ? beyond[region] : beyond[3 - region] + 4096);
          dir_e dir = ((region + side) % 2 == 0) ? DIR_H2D : DIR_D2H;
          addr_t iova = boundary - addr_t'(back);
          addr_t dev_off = dev_alloc(f, length + 64) + addr_t'(count % 61);
          fill_source(f, dir, iova, dev_off, length);
          post_copy(f, count % 2, dir, iova, dev_off, length, 1);
          tb_note($sformatf("f%0d q%0d %s copy of %0d bytes from %h across %h", f, count % 2,
                            dir.name(), length, iova, boundary));
          count++;
        end
    for (int f = 1; f <= 2; f++)
      for (int q = 0; q < 2; q++) ring_doorbell(f, q);
    wait_records(100_000);
    check_all();
  endtask

  // Hold a VF's table walks while the PF has no bus mastering, then release them
  task automatic test_walk_waits_for_pf_master();
    int unsigned reads_before;
    int unsigned writes_before;
    set_budget(80_000);
    init_dut();
    bring_up(1, 1, 0);
    add_copy(1, 0, DIR_H2D, 4096);
    add_copy(1, 0, DIR_D2H, 4096);

    // Clear the PF's bus mastering, then ring the VF with nothing cached
    bsp_tb_top.u_sb.set_bme(0, 0);
    wait_cycles(1000);
    reads_before = bsp_tb_top.u_host.reads_seen;
    writes_before = bsp_tb_top.u_host.writes_seen;
    ring_doorbell(1, 0);
    wait_cycles(6000);

    // Check that nothing went out and nothing faulted
    if (bsp_tb_top.u_host.reads_seen != reads_before || bsp_tb_top.u_host.writes_seen != writes_before)
      tb_error($sformatf("%0d reads and %0d writes reached the host while the PF had no bus mastering",
                         bsp_tb_top.u_host.reads_seen - reads_before,
                         bsp_tb_top.u_host.writes_seen - writes_before));
    if (records_missing() != copies.size())
      tb_error($sformatf("%0d records written while the walks had to wait",
                         copies.size() - records_missing()));
    check_faults();
    tb_note("no request and no fault while the PF had no bus mastering");

    // Set it again and let the walks and copies finish
    bsp_tb_top.u_sb.set_bme(0, 1);
    wait_records(30_000);
    check_all();
  endtask

  // Read QR_STATUS of a queue
  task automatic read_queue_status(input int func, input int queue, output longint unsigned data);
    int status;
    reg_read(func, 0, int'(bsp_dpi_queue_reg(queue, QStatus)), 4, data, status);
    if (status != StatusOk) tb_error($sformatf("f%0d q%0d status read answered %0d", func, queue,
                                               status));
  endtask

  // Clear bus mastering while a restart waits for BUSY, then restart with bus mastering set
  task automatic test_bme_clear_cancels_waiting_restart();
    int func = 1;
    int halts = 0;
    addr_t iova;
    longint unsigned data;
    longint unsigned stop;
    int status;
    set_budget(200_000);
    init_dut();
    bsp_tb_top.u_host.latency = 2000;
    bring_up(func, 1, 0);

    // Fail descriptor 0 across the aperture end while descriptor 1 reads
    iova = host_alloc(func, 2048, 512);
    fill_source(func, DIR_H2D, iova, 0, 2048);
    post_copy(func, 0, DIR_H2D, iova, DevWindowSize - 1024, 2048, 0, int'(ST_APERTURE));
    add_copy(func, 0, DIR_H2D, 65536, 512, 512, 0, 0, 0);
    ring_doorbell(func, 0);
    while (!copies[0].recorded && cycle < bsp_tb_top.budget) wait_cycles(4);

    // Write RESTART while BUSY is set
    read_queue_status(func, 0, data);
    tb_note($sformatf("f%0d q0 status %h after the failing record", func, data));
    if (bsp_dpi_queue_halted(32'(data)) == 0 || bsp_dpi_queue_busy(32'(data)) == 0)
      tb_error("queue not halted and busy after its failing record, so no restart can wait");
    restart_queue(func, 0);
    read_queue_status(func, 0, data);
    tb_note($sformatf("f%0d q0 status %h after RESTART", func, data));
    if (bsp_dpi_queue_halted(32'(data)) == 0 || bsp_dpi_queue_busy(32'(data)) == 0)
      tb_error("restart did not wait for BUSY");

    // Clear bus mastering before BUSY clears and wait out the teardown
    bsp_tb_top.u_sb.set_bme(func, 0);
    tb_note($sformatf("f%0d lost bus mastering with the restart waiting", func));
    stop = cycle + 40_000;
    do begin
      wait_cycles(64);
      reg_read(func, 0, int'(bsp_dpi_queue_reg(0, QStatus)), 4, data, status);
    end while ((status != StatusOk || bsp_dpi_queue_busy(32'(data)) != 0) && cycle < stop);
    wait_cycles(2000);

    // Expect the queue still halted with its first ERROR and a single halt fault
    read_queue_status(func, 0, data);
    tb_note($sformatf("f%0d q0 status %h after BUSY cleared", func, data));
    if (bsp_dpi_queue_busy(32'(data)) != 0) tb_error("BUSY never cleared");
    expect_halt(func, 0, ST_APERTURE);
`ifdef BSP_REF_MODEL
    if (ref_model != null && !ref_model.queue_error_allowed(func, 0, int'(ST_APERTURE)))
      tb_error("model rules out the earlier ERROR after the bus-master clear");
`endif
    check_faults();
    foreach (faults_seen[i])
      if (faults_seen[i].func == func && faults_seen[i].queue == 0 &&
          faults_seen[i].kind == int'(FK_QUEUE_HALT))
        halts++;
    if (halts != 1)
      tb_error($sformatf("%0d FK_QUEUE_HALT entries for f%0d q0, expected only the failing one's",
                         halts, func));
    if (copies[1].recorded) tb_error("the discarded descriptor got a record");
    expect_head(func, 0, 1);

    // Set bus mastering again, restart and run from QR_HEAD
    bsp_tb_top.u_sb.set_bme(func, 1);
    wait_cycles(16);
    restart_queue(func, 0);
    wait_records(60_000);
    expect_head(func, 0, 2);
    check_all();
  endtask

  `BSP_TEST("test_fault_storm_share", test_fault_storm_share)
  `BSP_TEST("test_walk_waits_for_pf_master", test_walk_waits_for_pf_master)
  `BSP_TEST("test_bme_clear_cancels_waiting_restart", test_bme_clear_cancels_waiting_restart)
