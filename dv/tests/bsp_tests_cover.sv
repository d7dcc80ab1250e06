// Corner-case reach tests

  localparam int CoverFaultQueues = 6;
  localparam int CoverMsixQueues = 12;
  localparam int CoverPendedMin = 2;
  localparam int CoverNpHoldCycles = 300;
  localparam int CoverStormQueues = 16;
  localparam int CoverRewriteRounds = 4;
  localparam int CoverLateRounds = 40;
  localparam int CoverLateFirstLead = -12;
  localparam int CoverLateTimeout = 8;
  localparam int CoverRaceVector = 3;
  localparam int CoverRaceFirstLead = -14;
  localparam int CoverRaceLastLead = 10;

  // Queue a doorbell without waiting, so that several go out back to back
  function automatic void post_doorbell(int func, int queue);
    queue_state_t state = queues[func * 16 + queue];
    bsp_tb_top.u_mmio.mmio_post(func, int'(bsp_dpi_bar(0)), int'(bsp_dpi_doorbell(queue)),
                                longint'(state.position % (1 << state.log2)), 4);
  endfunction

  // Post a copy on every queue from one page whose leaf table read fails
  function automatic void fail_shared_table_read(int func, int queue_count);
    addr_t table_read;
    map_range(func, FailingTableIova, func_pa(func) + 64'h0600_0000, PageBytes, 2, 1, 1);
    table_read = (table_at(func, FailingTableIova, 2) + 8 * ((FailingTableIova >> 12) & 511)) &
                 ~addr_t'(63);
    host_inject(table_read, 64, HE_UR);
    expect_log(0, 0, FK_CPL_UR, longint'(table_read));
    for (int q = 0; q < queue_count; q++) begin
      addr_t iova = FailingTableIova + addr_t'(256 * q);
      fill_source(func, DIR_H2D, iova, 0, 256);
      post_copy(func, q, DIR_H2D, iova, dev_alloc(func, 256), 256, 1, int'(ST_XLAT_FAULT));
      expect_log(func, q, FK_XLAT, longint'(iova));
      expect_log(func, q, FK_QUEUE_HALT, 0);
    end
  endfunction

  // Lookups of two functions wait on failing table reads and fault together
  task automatic test_fault_log_many_at_once();
    set_budget(200_000);
    init_dut();
    faults_seen.delete();
    fault_cases.delete();
    for (int f = 2; f <= 3; f++) begin
      bring_up(f, 0, 0);
      for (int q = 0; q < CoverFaultQueues; q++) setup_queue(f, q, 5, 0);
    end
    fail_shared_table_read(2, CoverFaultQueues);
    fail_shared_table_read(3, CoverFaultQueues - 2);

    // Ring every queue in one burst
    tb_note("f2 and f3 copy from pages behind failing leaf table reads");
    for (int q = 0; q < CoverFaultQueues; q++) post_doorbell(2, q);
    for (int q = 0; q < CoverFaultQueues - 2; q++) post_doorbell(3, q);
    wait_records(60_000);
    wait_cycles(2000);
    for (int q = 0; q < CoverFaultQueues; q++) expect_halt(2, q, ST_XLAT_FAULT);
    for (int q = 0; q < CoverFaultQueues - 2; q++) expect_halt(3, q, ST_XLAT_FAULT);
    clear_host_errors();

    // Compare the log with the model and field by field
    check_all();
    check_log_fields();
    for (int f = 2; f <= 3; f++) check_fault_status(f, kind_bits(f));
    fault_storm_three_sources();
  endtask

  // Completion errors of f1 and AXI write errors of f4 under a doorbell storm from f5
  task automatic fault_storm_three_sources();
    bit storming = 1;
    int dropped = 0;
    axi_err_t axi_entry;
    fault_cases.delete();
    for (int f = 1; f <= 4; f += 3) begin
      bring_up(f, 0, 0);
      for (int q = 0; q < CoverStormQueues; q++) setup_queue(f, q, 5, 0);
    end
    enable_function(5);

    // Fail the only read of each f1 copy and the AXI write of each f4 copy
    for (int q = 0; q < CoverStormQueues; q++) begin
      addr_t iova = host_alloc(1, 512, 512);
      addr_t pa = host_pa(1, iova, 0);
      fill_source(1, DIR_H2D, iova, 0, 512);
      host_inject(pa, 512, HE_UR);
      post_copy(1, q, DIR_H2D, iova, dev_alloc(1, 512, 512), 512, 1, int'(ST_CPL_UR));
      expect_log(1, q, FK_CPL_UR, longint'(pa));
      add_copy(4, q, DIR_H2D, 512, 512, 512);
      copies[copies.size() - 1].status = int'(ST_AXI_ERR);
      axi_entry.base = dev_base(4) + copies[copies.size() - 1].dev_off;
      axi_entry.size = 512;
      axi_errors.push_back(axi_entry);
      model_axi_error(axi_entry.base, axi_entry.size);
      expect_log(4, q, FK_AXI_WR, longint'(copies[copies.size() - 1].dev_off));
    end

    // Drop doorbells of f5 every cycle CQ takes one until the records are in
    tb_note($sformatf("%0d failing copies each on f1 and f4 under a doorbell storm from f5",
                      CoverStormQueues));
    fork
      while (storming) begin
        if (bsp_tb_top.u_mmio.pending.size() < 2) begin
          bsp_tb_top.u_mmio.mmio_post(5, int'(bsp_dpi_bar(0)), int'(bsp_dpi_doorbell(4)),
                                      64'h100 + longint'(dropped % 256), 4);
          dropped++;
        end
        wait_cycles(1);
      end
      begin
        wait_cycles(20);
        for (int q = 0; q < CoverStormQueues; q++) begin
          post_doorbell(1, q);
          post_doorbell(4, q);
        end
        wait_records(60_000);
        storming = 0;
      end
    join
    tb_note($sformatf("%0d doorbells dropped by f5", dropped));
    wait_cycles(2000);
    for (int q = 0; q < CoverStormQueues; q++) begin
      expect_halt(1, q, ST_CPL_UR);
      expect_halt(4, q, ST_AXI_ERR);
    end
    clear_host_errors();

    // The log overflows, so compare it with the model and the status bits only
    check_all();
    check_fault_status(1, kind_bits(1));
    check_fault_status(4, kind_bits(4));
    check_fault_status(5, bsp_dpi_fault_bit(int'(FK_DOORBELL)));
  endtask

  // Function mask set while a function's events wait behind its first message
  task automatic test_msix_mask_queued_events();
    int unsigned pba;
    int pended = 0;
    longint unsigned data;
    longint unsigned stop;
    int status;
    set_budget(150_000);
    init_dut();
    bring_up(1, 0, 0);
    for (int v = 1; v < CoverMsixQueues; v++) setup_vector(1, v);
    for (int q = 0; q < CoverMsixQueues; q++) setup_queue(1, q, 5, q);
    for (int q = 0; q < CoverMsixQueues; q++) add_copy(1, q, DIR_D2H, 256);

    // Ring every queue, then mask the function as soon as the last record is in. Masking any
    // earlier would let a record land after the mask while its message went out before it
    for (int q = 0; q < CoverMsixQueues; q++) post_doorbell(1, q);
    stop = cycle + 40_000;
    while (cycle < stop && records_missing() > 0) wait_cycles(1);
    bsp_tb_top.u_sb.set_msix(1, 1, 1);
    tb_note($sformatf("function mask set at cycle %0d with %0d records missing, %0d messages in",
                      cycle, records_missing(), msi_log.size()));
    wait_records(40_000);
    wait_cycles(3000);

    // Each vector has either its message or its pending bit
    reg_read(1, 0, int'(bsp_dpi_msix_pba()), 4, data, status);
    pba = 32'(data) & 32'hffff;
    if (status != StatusOk) tb_error($sformatf("PBA read status %0d", status));
    for (int v = 0; v < CoverMsixQueues; v++) begin
      int sent = messages_for(1, v);
      if (sent + int'(pba[v]) != 1)
        tb_error($sformatf("vector %0d under the mask: %0d messages and pending bit %0b", v, sent,
                           pba[v]));
      pended += int'(pba[v]);
    end
    if (pba[15:CoverMsixQueues] != 0) tb_error($sformatf("PBA %h has bits of unused vectors", pba));
    tb_note($sformatf("PBA %h under the function mask, %0d events pended", pba, pended));
    if (pended < CoverPendedMin)
      tb_error($sformatf("only %0d events were still queued when the mask was set (need %0d)",
                         pended, CoverPendedMin));

    // Clear the mask and expect exactly one message per vector
    bsp_tb_top.u_sb.set_msix(1, 1, 0);
    wait_messages(5000);
    wait_cycles(500);
    for (int v = 0; v < CoverMsixQueues; v++) expect_messages(1, v, 1, "after the function mask");
    expect_pba(1, 0, "pending bits after the function mask");
    check_all();
  endtask

  // Each MSI-X entry field read back in the cycle after its write
  task automatic test_msix_table_read_after_write();
    int funcs[2] = '{0, 1};
    int vectors[3] = '{0, 7, 15};
    int fields[3] = '{MsixAddrLo, MsixData, MsixVectorCtrl};
    int pairs = 0;
    int adjacent = 0;
    set_budget(60_000);
    init_dut();
    enable_function(1);
    foreach (funcs[i])
      foreach (vectors[j])
        foreach (fields[k])
          for (int round = 0; round < 2; round++) begin
            int func = funcs[i];
            int offset = int'(bsp_dpi_msix_reg(vectors[j], fields[k]));
            int bytes = (fields[k] == MsixAddrLo) ? 8 : 4;
            longint unsigned value;
            longint unsigned data;
            int status;
            int write_id;
            int read_id;

            // Pick a value every implemented bit can hold
            case (fields[k])
              MsixAddrLo: value = {32'(rng.next()), 32'(rng.next()) & 32'hffff_fffc};
              MsixData: value = longint'(rng.next());
              default: value = longint'(round == 0);
            endcase

            // Queue the write and the read in the same step
            bsp_tb_top.u_mmio.mmio_post(func, int'(bsp_dpi_bar(0)), offset, value, bytes);
            write_id = bsp_tb_top.u_mmio.last_id();
            reg_read(func, 0, offset, bytes, data, status);
            read_id = write_id + 1;
            pairs++;
            if (bsp_tb_top.u_mmio.accepted_at(read_id) ==
                bsp_tb_top.u_mmio.accepted_at(write_id) + 1)
              adjacent++;
            if (status != StatusOk || data != value)
              tb_error($sformatf("f%0d vector %0d offset %h: read %h status %0d after writing %h",
                                 func, vectors[j], offset, data, status, value));
          end
    tb_note($sformatf("%0d of %0d reads accepted in the cycle after their write", adjacent, pairs));
    if (adjacent == 0) tb_error("no read followed its write on CQ without a gap");

    // Unmask a pending vector with new data, so that its message reads the entry just written
    bring_up(1, 1, 0);
    for (int round = 0; round < CoverRewriteRounds; round++) begin
      longint unsigned data;
      int status;
      int unsigned fresh = 32'hd00d_0000 | 32'(round);
      int earlier = messages_for(1, 0);
      set_vector_mask(1, 0, 1);
      irq_copy(1, 0);
      wait_cycles(500);
      expect_pba(1, 1, "pending bit before the rewrite");
      bsp_tb_top.u_mmio.mmio_post(1, int'(bsp_dpi_bar(0)), int'(bsp_dpi_msix_reg(0, MsixData)),
                                  longint'(fresh), 8);
      reg_read(1, 0, int'(bsp_dpi_msix_reg(0, MsixData)), 8, data, status);
      if (status != StatusOk || data != longint'(fresh))
        tb_error($sformatf("entry 0 read %h status %0d right after writing %h", data, status,
                           fresh));
      wait_messages(5000);
      if (messages_for(1, 0) != earlier + 1)
        tb_error($sformatf("%0d messages after the unmasking rewrite, expected 1",
                           messages_for(1, 0) - earlier));
      else if (msi_log[msi_log.size() - 1].data != fresh)
        tb_error($sformatf("message data %h after rewriting the entry to %h",
                           msi_log[msi_log.size() - 1].data, fresh));
      else
        tb_note($sformatf("round %0d: message carries the rewritten data %h", round, fresh));
    end
    check_all();
  endtask

  // A read presented with every non-posted credit taken waits on CQ until a credit frees
  task automatic test_mmio_np_read_without_credit();
    longint unsigned data[NpCredits + 1];
    int status[NpCredits + 1];
    longint unsigned stop;
    longint unsigned released;
    int held_id;
    int write_id;
    int ready_cycles = 0;
    set_budget(40_000);
    init_dut();

    // Take every credit with reads behind a stalled CC
    bsp_tb_top.u_mmio.cc_stall_pct = 100;
    for (int i = 0; i < int'(NpCredits); i++) begin
      automatic int index = i;
      fork
        reg_read(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, data[index], status[index]);
      join_none
    end
    stop = cycle + 500;
    do wait_cycles(1); while (cycle < stop && bsp_tb_top.cq_np_ok);
    if (bsp_tb_top.cq_np_ok) tb_error($sformatf("cq_np_ok_o still high with %0d reads out",
                                                NpCredits));
    tb_note($sformatf("credits used up at cycle %0d", cycle));

    // Present one more read against the low cq_np_ok_o, and a posted write behind it
    bsp_tb_top.u_mmio.ignore_np_ok = 1;
    fork
      reg_read(0, 1, int'(bsp_dpi_mg_reg(MgIdReg)), 4, data[NpCredits], status[NpCredits]);
    join_none
    wait_cycles(1);
    held_id = bsp_tb_top.u_mmio.last_id();
    bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(0)), int'(bsp_dpi_queue_reg(1, QDescBase)),
                                64'h0000_0000_00ab_c000, 8);
    write_id = bsp_tb_top.u_mmio.last_id();
    for (int c = 0; c < CoverNpHoldCycles; c++) begin
      wait_cycles(1);
      if (bsp_tb_top.cq_valid && bsp_tb_top.cq_ready) ready_cycles++;
    end
    if (bsp_tb_top.u_mmio.accepted_at(held_id) != 0)
      tb_error($sformatf("read without a credit accepted at cycle %0d",
                         bsp_tb_top.u_mmio.accepted_at(held_id)));
    if (ready_cycles != 0)
      tb_error($sformatf("cq_ready_o high in %0d of %0d cycles with the read presented",
                         ready_cycles, CoverNpHoldCycles));
    tb_note($sformatf("read held %0d cycles with cq_ready_o low", CoverNpHoldCycles));

    // Free the credits and expect the held read, then the write, to go through
    released = cycle;
    bsp_tb_top.u_mmio.cc_stall_pct = 0;
    wait fork;
    bsp_tb_top.u_mmio.ignore_np_ok = 0;
    while (bsp_tb_top.u_mmio.accepted_at(write_id) == 0 && cycle < released + 2000) wait_cycles(1);
    if (bsp_tb_top.u_mmio.accepted_at(held_id) <= released)
      tb_error("held read accepted before CC freed a credit");
    if (bsp_tb_top.u_mmio.accepted_at(write_id) <= bsp_tb_top.u_mmio.accepted_at(held_id))
      tb_error("posted write behind the held read passed it");
    tb_note($sformatf("held read accepted %0d cycles after the CC release",
                      bsp_tb_top.u_mmio.accepted_at(held_id) - released));
    for (int i = 0; i <= int'(NpCredits); i++)
      if (status[i] != StatusOk || data[i][31:0] != bsp_dpi_block_id())
        tb_error($sformatf("read %0d returned %h status %0d", i, data[i], status[i]));
    reg_expect(0, 0, int'(bsp_dpi_queue_reg(1, QDescBase)), 8, 64'h0000_0000_00ab_c000, '1,
               "queue 1 descriptor base written behind the held read");
    check_all(0);
  endtask

  // Hold back the completions of a timed-out read of each queue until enough are kept
  task automatic keep_late_completions(input int func, input int wanted);
    int queue = 0;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgCplTimeoutReg)), longint'(CoverLateTimeout), 4);
    while (bsp_tb_top.u_host.late_cpls.size() < wanted && queue < 16) begin
      addr_t iova = host_alloc(func, 512, 512);
      addr_t pa = host_pa(func, iova, 0);
      addr_t dev_off = dev_alloc(func, 512, 512);
      int kept = bsp_tb_top.u_host.late_cpls.size();
      longint unsigned stop = cycle + 20_000;
      setup_queue(func, queue, 5, 0);
      fill_source(func, DIR_H2D, iova, dev_off, 512);
      host_inject(pa, 512, HE_DROP);
      bsp_tb_top.u_host.late_base = pa;
      bsp_tb_top.u_host.late_size = 512;
      bsp_tb_top.u_host.late_delay = 64'd1 << 40;
      post_copy(func, queue, DIR_H2D, iova, dev_off, 512, 0, int'(ST_TIMEOUT));
      ring_doorbell(func, queue);
      while (bsp_tb_top.u_host.late_cpls.size() == kept && cycle < stop) wait_cycles(16);
      if (bsp_tb_top.u_host.late_cpls.size() == kept)
        tb_error($sformatf("read of f%0d q%0d at %h never reached the host", func, queue, pa));
      expect_log(func, queue, FK_CPL_TIMEOUT, longint'(pa));
      expect_log(func, queue, FK_QUEUE_HALT, AnyAddr);
      queue++;
    end
    wait_records(40_000);
    wait_cycles(500);
    for (int q = 0; q < queue; q++) expect_halt(func, q, ST_TIMEOUT);
    clear_host_errors();
    tb_note($sformatf("%0d completions of %0d timed-out reads held back",
                      bsp_tb_top.u_host.late_cpls.size(), queue));
  endtask

  // A ring size fault gives a descriptor fault and a halt in one cycle. A late completion sent
  // at a swept offset from that write adds a third fault, so one offset lines the three up.
  task automatic test_fault_log_three_in_one_cycle();
    int lead_first = CoverLateFirstLead;
    int unexpected = 0;
    int first_place = -1;
    int last_place = -1;
    set_budget(200_000);
    init_dut();
    faults_seen.delete();
    fault_cases.delete();
    bring_up(1, 0, 0);
    enable_function(2);
    keep_late_completions(1, CoverLateRounds);
    check_faults();
    if (bsp_tb_top.u_host.late_cpls.size() < CoverLateRounds)
      tb_error($sformatf("only %0d late completions kept, need %0d",
                         bsp_tb_top.u_host.late_cpls.size(), CoverLateRounds));

    // Enable f2 queue 0 with an illegal ring size against each completion offset
    for (int round = 0; round < CoverLateRounds && bsp_tb_top.u_host.late_cpls.size() > 0;
         round++) begin
      int lead = lead_first + round;
      int logged = faults_seen.size();
      longint unsigned start;
      cpl_hdr_t late_hdr = cpl_hdr_t'(bsp_tb_top.u_host.late_cpls[0].tlp.hdr);
      reg_write(2, 0, int'(bsp_dpi_queue_reg(0, QCtrl)), longint'(bsp_dpi_queue_ctrl(0, 5, 0)),
                4);
      wait_cycles(16);
      start = cycle + 32;
      bsp_tb_top.u_host.late_cpls[0].send_cycle = longint'(start) + longint'(lead);
      model_expect_faults(1, 0, FK_CPL_UNEXPECTED, 1);
      expect_log(1, 0, FK_CPL_UNEXPECTED, longint'(late_hdr.tag));
      wait_cycles(int'(start - cycle));
      bsp_tb_top.u_mmio.mmio_post(2, int'(bsp_dpi_bar(0)), int'(bsp_dpi_queue_reg(0, QCtrl)),
                                  longint'(bsp_dpi_queue_ctrl(1, 0, 0)), 4);
      wait_cycles(120);

      // Expect the descriptor fault, the halt and the late completion, and nothing else
      check_faults();
      if (faults_seen.size() - logged != 3)
        tb_error($sformatf("completion lead %0d: %0d log entries, expected 3", lead,
                           faults_seen.size() - logged));
      begin
        int place = -1;
        for (int i = logged; i < faults_seen.size(); i++)
          if (faults_seen[i].kind == int'(FK_CPL_UNEXPECTED)) begin
            unexpected++;
            place = i - logged;
          end

        // Check that a later completion never goes into the log ahead of an earlier one
        if (place < last_place)
          tb_error($sformatf("completion lead %0d: late completion at place %0d, was %0d", lead,
                             place, last_place));
        if (place != last_place)
          tb_note($sformatf("completion lead %0d: late completion at place %0d of 0 to 2", lead,
                            place));
        if (round == 0) first_place = place;
        last_place = place;
      end
    end
    tb_note($sformatf("%0d late completions logged over leads %0d to %0d", unexpected, lead_first,
                      lead_first + CoverLateRounds - 1));
    if (unexpected != CoverLateRounds)
      tb_error($sformatf("%0d late completions logged, expected %0d", unexpected,
                         CoverLateRounds));

    // Expect the sweep to start with the completion ahead of both queue faults and end behind them
    if (first_place != 0 || last_place != 2)
      tb_error($sformatf("late completion at place %0d first and %0d last, expected 0 and 2",
                         first_place, last_place));
    expect_halt(2, 0, ST_DESC_ERR);
    expect_log(2, 0, FK_DESC, 0);
    expect_log(2, 0, FK_QUEUE_HALT, 0);

    // Compare the log with the cases and the status with the model
    check_log_fields();
    check_fault_status(1, kind_bits(1));
    check_fault_status(2, kind_bits(2));
    check_all();
  endtask

  // Rewrite an entry of the PF with the value it holds. The outcome of changing an unmasked entry
  // while its message forms is not specified, so only a rewrite has one right message.
  function automatic void post_entry_rewrite(int vector, bit address);
    int field = address ? MsixAddrLo : MsixData;
    int offset = int'(bsp_dpi_msix_reg(vector, field));
    if (address)
      bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(0)), offset, longint'(msi_addr(0, vector)),
                                  8);
    else
      bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(0)), offset,
                                  longint'(32'(32'hb5b0_0000 | 32'(vector))), 4);
  endfunction

  // Pend an invalidation event on a PF vector under the function mask, then clear the mask
  // against a rewrite of the entry. A negative lead clears the mask first.
  task automatic race_fill_rewrite(input int vector, input bit address, input int lead);
    longint unsigned data;
    longint unsigned seen_at;
    longint unsigned stop;
    int earlier;
    read_inv_status(data);
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
              longint'(bsp_dpi_inv_cmd(InvScopeFunc, 1, 0)), 4);
    wait_inv_done(inv_done(data), 5000, seen_at);
    wait_cycles(50);
    expect_pba(0, 32'(1) << vector, "pending bit under the function mask");

    // Race the message's entry read against the rewrite
    earlier = messages_for(0, vector);
    irq_owed[owed_key(0, 15)] = 1;
    if (lead >= 0) begin
      post_entry_rewrite(vector, address);
      wait_cycles(lead);
      bsp_tb_top.u_sb.set_msix(0, 1, 0);
    end else begin
      bsp_tb_top.u_sb.set_msix(0, 1, 0);
      wait_cycles(-lead - 1);
      post_entry_rewrite(vector, address);
    end
    stop = cycle + 4000;
    while (messages_for(0, vector) == earlier && cycle < stop) wait_cycles(8);
    wait_cycles(100);

    // Expect one message with the entry as written
    if (messages_for(0, vector) - earlier != 1) begin
      tb_error($sformatf("%s rewrite, lead %0d: %0d messages, expected 1",
                         address ? "address" : "data", lead, messages_for(0, vector) - earlier));
    end else begin
      msi_msg_t message = msi_log[msi_log.size() - 1];
      if (message.addr != msi_addr(0, vector) || message.data != (32'hb5b0_0000 | 32'(vector)))
        tb_error($sformatf("%s rewrite, lead %0d: message to %h data %h, entry holds %h data %h",
                           address ? "address" : "data", lead, message.addr, message.data,
                           msi_addr(0, vector), 32'hb5b0_0000 | 32'(vector)));
    end
    expect_pba(0, 0, "pending bits after the race");
    bsp_tb_top.u_sb.set_msix(0, 1, 1);
    wait_cycles(20);
  endtask

  // A PF message reads its entry while a write of the same entry lands, once for the address
  // and once for the data, swept over the lead of the unmask so that one lead meets the write
  task automatic test_msix_fill_races_entry_write();
    int rounds = 0;
    set_budget(200_000);
    init_dut();
    enable_function(1);
    setup_function(0);
    setup_vector(0, CoverRaceVector);
    bsp_tb_top.u_sb.set_msix(0, 1, 1);
    queue_vector[owed_key(0, 15)] = CoverRaceVector;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgPfVectorReg)), longint'(32'(32'h10 | CoverRaceVector)),
              4);
    for (int address = 0; address < 2; address++) begin
      tb_note($sformatf("rewriting the %s of PF vector %0d, leads %0d to %0d",
                        (address != 0) ? "address" : "data", CoverRaceVector, CoverRaceFirstLead,
                        CoverRaceLastLead));
      for (int lead = CoverRaceFirstLead; lead <= CoverRaceLastLead; lead++) begin
        race_fill_rewrite(CoverRaceVector, address[0], lead);
        rounds++;
      end
    end
    tb_note($sformatf("%0d messages over %0d rounds", messages_for(0, CoverRaceVector), rounds));
    irq_owed[owed_key(0, 15)] = 0;
    check_all();
  endtask

  `BSP_TEST("test_fault_log_many_at_once", test_fault_log_many_at_once)
  `BSP_TEST("test_msix_mask_queued_events", test_msix_mask_queued_events)
  `BSP_TEST("test_msix_table_read_after_write", test_msix_table_read_after_write)
  `BSP_TEST("test_mmio_np_read_without_credit", test_mmio_np_read_without_credit)
  `BSP_TEST("test_fault_log_three_in_one_cycle", test_fault_log_three_in_one_cycle)
  `BSP_TEST("test_msix_fill_races_entry_write", test_msix_fill_races_entry_write)
