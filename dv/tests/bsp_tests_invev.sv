// Invalidation event tests

  localparam int InvEventVector = 15;
  localparam int InvBusyFunc = 1;
  localparam int InvQuietFunc = 2;

  // Cycles each way around the measured offset at which both commands complete together
  localparam int InvEventSweep = 10;

  // Run a function command on a function whose fetch is held on RQ, one on a quiet function, or
  // both. With both, the quiet command is written offset cycles after RQ is released, or before
  // the release when offset is negative. Latency is the first new message's cycle, counted from
  // the release or the write.
  task automatic invev_round(input bit busy, input bit quiet, input int offset,
                             output int messages, output int done_step,
                             output longint unsigned latency);
    longint unsigned data;
    longint unsigned base;
    int earlier_done;
    int earlier_messages;
    int commands = int'(busy) + int'(quiet);
    int first_log;

    // Hold the busy function's descriptor fetch on RQ across its command
    if (busy) begin
      bsp_tb_top.u_host.hdr_stall_pct = 100;
      add_copy(InvBusyFunc, 0, DIR_H2D, 256, 64, 64, 0, 0, 0);
      ring_doorbell(InvBusyFunc, 0);
      wait_cycles(300);
    end
    read_inv_status(data);
    earlier_done = inv_done(data);
    earlier_messages = messages_for(0, InvEventVector);
    first_log = msi_log.size();
    irq_owed[owed_key(0, InvEventVector)] += commands;
    if (busy) begin
      reg_write(0, 1, int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                longint'(bsp_dpi_inv_cmd(InvScopeFunc, InvBusyFunc, 0)), 4);
      wait_cycles(600);
    end

    // Release RQ and write the quiet command in the chosen order
    base = cycle;
    if (busy && quiet) begin
      fork
        begin
          if (offset < 0) wait_cycles(-offset);
          bsp_tb_top.u_host.hdr_stall_pct = 0;
        end
        begin
          if (offset > 0) wait_cycles(offset);
          bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(1)), int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                                      longint'(bsp_dpi_inv_cmd(InvScopeFunc, InvQuietFunc, 0)), 4);
        end
      join
      if (offset < 0) base += longint'(-offset);
    end else if (busy) begin
      bsp_tb_top.u_host.hdr_stall_pct = 0;
    end else begin
      bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(1)), int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                                  longint'(bsp_dpi_inv_cmd(InvScopeFunc, InvQuietFunc, 0)), 4);
    end

    // Wait for DONE, then for the messages
    do begin
      read_inv_status(data);
    end while (inv_done(data) != (earlier_done + commands) % 256 && cycle < base + 20_000);
    done_step = (inv_done(data) - earlier_done + 256) % 256;
    for (int waited = 0; waited < 4000; waited += 16) begin
      if (messages_for(0, InvEventVector) - earlier_messages >= commands) break;
      wait_cycles(16);
    end
    wait_cycles(300);
    messages = messages_for(0, InvEventVector) - earlier_messages;
    latency = 0;
    for (int i = first_log; i < msi_log.size(); i++) begin
      if (msi_log[i].func == 0 && msi_log[i].vector == InvEventVector) begin
        latency = msi_log[i].cycle - base;
        break;
      end
    end

    // Settle the owed count, so that a short round does not leave the next one an extra message
    if (messages < commands) irq_owed[owed_key(0, InvEventVector)] -= commands - messages;
    if (busy) wait_records(20_000);
  endtask

  // Commands of two functions completing in one cycle or a few cycles apart, each with its message
  task automatic test_inv_events_together();
    int messages;
    int done_step;
    longint unsigned busy_latency;
    longint unsigned quiet_latency;
    int target;
    int short_rounds = 0;
    int rounds = 0;
    set_budget(400_000);
    init_dut();
    bring_up(0, 1, 0);
    bring_up(InvBusyFunc, 1, 0);
    bring_up(InvQuietFunc, 1, 0);
    setup_vector(0, InvEventVector);
    queue_vector[owed_key(0, InvEventVector)] = InvEventVector;
    irq_owed[owed_key(0, InvEventVector)] = 0;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgPfVectorReg)), 64'h10 | InvEventVector, 4);

    // Warm the PF's message translation and the busy function's rings
    invev_round(0, 1, 0, messages, done_step, quiet_latency);
    add_copy(InvBusyFunc, 0, DIR_H2D, 256, 64, 64, 0, 0, 0);
    ring_doorbell(InvBusyFunc, 0);
    wait_records(20_000);

    // Measure each command alone
    invev_round(1, 0, 0, messages, done_step, busy_latency);
    tb_note($sformatf("busy command alone: message %0d cycles after the release", busy_latency));
    if (messages != 1) tb_error($sformatf("busy command alone gave %0d messages", messages));
    invev_round(0, 1, 0, messages, done_step, quiet_latency);
    tb_note($sformatf("quiet command alone: message %0d cycles after the write", quiet_latency));
    if (messages != 1) tb_error($sformatf("quiet command alone gave %0d messages", messages));
    target = int'(busy_latency) - int'(quiet_latency);

    // Sweep the quiet command's write across the busy command's completion
    for (int offset = target - InvEventSweep; offset <= target + InvEventSweep; offset++) begin
      invev_round(1, 1, offset, messages, done_step, quiet_latency);
      rounds++;
      tb_note($sformatf("offset %0d: DONE advanced by %0d, %0d messages", offset, done_step,
                        messages));
      if (done_step != 2) tb_error($sformatf("offset %0d: DONE advanced by %0d", offset, done_step));
      if (messages != done_step) begin
        short_rounds++;
        tb_error($sformatf("offset %0d: %0d messages for %0d completed commands", offset,
                           messages, done_step));
      end
    end
    tb_note($sformatf("%0d of %0d rounds short of a message", short_rounds, rounds));
    check_all();
  endtask

  `BSP_TEST("test_inv_events_together", test_inv_events_together)
