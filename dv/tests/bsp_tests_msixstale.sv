// Stale MSI-X translation tests

  localparam int InvScopeAll = 2;
  localparam int StaleVector = 9;
  localparam addr_t StaleEntryIova = 64'h0000_0070_0000_0040;
  localparam addr_t StaleMessagePa = 64'h0000_0000_4800_0040;
  localparam addr_t StaleRemapPa = 64'h0000_0000_4900_0040;
  localparam int StaleFuncs = 4;
  localparam int StalePasses = 4;
  localparam int StaleRounds = 12;
  localparam int StaleBurst = 8;
  localparam int StaleWarmCommands = 6;

  // Outcome of one test, summed over its passes
  typedef struct {
    int rounds;
    int short_rounds;
    int commands;
    int messages;
    int lost;
    int remapped;
    int xlat_faults;
  } stale_tally_t;

  function automatic int stale_key();
    return owed_key(0, StaleVector);
  endfunction

  function automatic int stale_remapped_writes(int first);
    int count = 0;
    for (int i = first; i < bsp_tb_top.u_host.write_log.size(); i++)
      if (bsp_tb_top.u_host.write_log[i].func == 0 &&
          bsp_tb_top.u_host.write_log[i].start == StaleRemapPa)
        count++;
    return count;
  endfunction

  function automatic int stale_xlat_faults(int first);
    int count = 0;
    for (int i = first; i < faults_seen.size(); i++)
      if (faults_seen[i].func == 0 && faults_seen[i].kind == int'(FK_MSIX_XLAT)) count++;
    return count;
  endfunction

  // Bring up the PF and three VFs, and point the PF's event vector at IOVA A, mapped to P
  task automatic stale_bring_up(input bit remap);
    irq_addr_t entry;
    addr_t mapped;
    init_dut();
    bsp_tb_top.u_host.hdr_stall_pct = 0;
    for (int f = 0; f < StaleFuncs; f++) bring_up(f, 1, 0);

    // Map A to P, and P to Q when asked
    map_range(0, StaleEntryIova & ~addr_t'(4095), StaleMessagePa & ~addr_t'(4095), 4096, 2, 1, 1);
    if (remap)
      map_range(0, StaleMessagePa & ~addr_t'(4095), StaleRemapPa & ~addr_t'(4095), 4096, 2, 1, 1);
    if (!translate(0, StaleEntryIova, 1, mapped) || mapped != StaleMessagePa)
      tb_error($sformatf("A %h maps to %h, not to P", StaleEntryIova, mapped));
    if (translate(0, StaleMessagePa, 1, mapped) != remap)
      tb_error($sformatf("P %h is %0smapped in the PF tables", StaleMessagePa, remap ? "not " : ""));
    if (remap && mapped != StaleRemapPa)
      tb_error($sformatf("P maps to %h, not to Q", mapped));

    // Program and unmask the entry, then route invalidation events to it
    entry.func = 0;
    entry.vector = StaleVector;
    entry.addr = StaleMessagePa;
    irq_addrs.push_back(entry);
    reg_write(0, 0, int'(bsp_dpi_msix_reg(StaleVector, MsixAddrLo)), StaleEntryIova);
    reg_write(0, 0, int'(bsp_dpi_msix_reg(StaleVector, MsixData)), 64'h0000_0000_5a1e_0009);
    queue_vector[stale_key()] = StaleVector;
    irq_owed[stale_key()] = 0;
    reg_write(0, 1, int'(bsp_dpi_mg_reg(MgPfVectorReg)), 64'h10 | 64'(StaleVector), 4);
    tb_note($sformatf("PF vector %0d at IOVA %h, P %h%s", StaleVector, StaleEntryIova,
                      StaleMessagePa, remap ? $sformatf(", P mapped to Q %h", StaleRemapPa) : ""));
  endtask

  // Queue one command without waiting for the register write
  function automatic void stale_post_command(int scope, int func, int pages, addr_t first);
    if (scope == InvScopeRange)
      bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(1)), int'(bsp_dpi_mg_reg(MgInvAddrReg)),
                                  first, 8);
    bsp_tb_top.u_mmio.mmio_post(0, int'(bsp_dpi_bar(1)), int'(bsp_dpi_mg_reg(MgInvCmdReg)),
                                longint'(bsp_dpi_inv_cmd(scope, func, pages)), 4);
  endfunction

  // Wait for DONE to reach a count, then for the owed messages of the vector
  task automatic stale_settle(input int earlier_done, input int commands, input int earlier_messages,
                              output int done_step, output int messages);
    longint unsigned data;
    longint unsigned stop = cycle + 40_000;
    do begin
      wait_cycles(32);
      read_inv_status(data);
    end while (inv_done(data) != (earlier_done + commands) % 256 && cycle < stop);
    done_step = (inv_done(data) - earlier_done + 256) % 256;
    stop = cycle + 8000;
    while (messages_for(0, StaleVector) - earlier_messages < done_step && cycle < stop)
      wait_cycles(16);
    wait_cycles(400);
    messages = messages_for(0, StaleVector) - earlier_messages;
  endtask

  // Check one group of commands and add it to the tally
  task automatic stale_account(input string what, input int commands, input int done_step,
                               input int messages, input int first_fault, input int first_write,
                               inout stale_tally_t tally);
    int faults;
    int remapped;
    check_faults();
    faults = stale_xlat_faults(first_fault);
    remapped = stale_remapped_writes(first_write);
    tally.rounds++;
    tally.commands += done_step;
    tally.messages += messages;
    tally.xlat_faults += faults;
    tally.remapped += remapped;
    if (done_step != commands)
      tb_error($sformatf("%s: DONE advanced by %0d for %0d commands", what, done_step, commands));
    if (messages != done_step) begin
      tally.short_rounds++;
      tally.lost += done_step - messages;
      tb_error($sformatf("%s: %0d messages to P for %0d completed commands", what, messages,
                         done_step));
    end
    if (faults != 0)
      tb_error($sformatf("%s: %0d FK_MSIX_XLAT entries for the PF", what, faults));
    if (remapped != 0)
      tb_error($sformatf("%s: %0d messages went to Q %h", what, remapped, StaleRemapPa));
    tb_note($sformatf("%s: DONE +%0d, %0d messages to P, %0d FK_MSIX_XLAT, %0d to Q", what,
                      done_step, messages, faults, remapped));

    // Forget owed messages that never came, so the next round counts afresh
    if (messages < done_step) irq_owed[stale_key()] -= done_step - messages;
  endtask

  // Six commands one at a time, each followed by a copy on a VF
  task automatic stale_warm(inout stale_tally_t tally);
    longint unsigned data;
    int done_step;
    int messages;
    for (int n = 0; n < StaleWarmCommands; n++) begin
      int func = 1 + int'(rng.below(StaleFuncs - 1));
      int earlier_messages = messages_for(0, StaleVector);
      int first_fault = faults_seen.size();
      int first_write = bsp_tb_top.u_host.write_log.size();
      read_inv_status(data);
      irq_owed[stale_key()] += 1;
      stale_post_command(InvScopeFunc, int'(rng.below(StaleFuncs)), 0, 0);
      stale_settle(inv_done(data), 1, earlier_messages, done_step, messages);
      stale_account($sformatf("single command %0d", n), 1, done_step, messages, first_fault,
                    first_write, tally);
      add_copy(func, 0, DIR_D2H, 512);
      ring_doorbell(func, 0);
      wait_records(20_000);
    end
  endtask

  // Eight commands back to back with random scopes, one of them over every function. The first
  // is on a VF and the RQ headers may be held for a while, so that a message translated for an
  // early command can still be waiting when a later command that covers the PF completes.
  task automatic stale_burst(input int round, inout stale_tally_t tally);
    longint unsigned data;
    int done_step;
    int messages;
    int earlier_messages = messages_for(0, StaleVector);
    int first_fault = faults_seen.size();
    int first_write = bsp_tb_top.u_host.write_log.size();
    int all_slot = 1 + int'(rng.below(StaleBurst - 1));
    int stall = rng.chance(60) ? 200 + int'(rng.below(2800)) : 0;
    int lead = int'(rng.below(40));
    string scopes = "";

    // Give the VFs copies that are still running when the commands arrive
    for (int f = 1; f < StaleFuncs; f++) begin
      if (!rng.chance(50)) continue;
      add_copy(f, 0, DIR_D2H, 256 + 64 * rng.below(28));
      ring_doorbell(f, 0);
    end
    wait_cycles(lead);

    read_inv_status(data);
    if (data[3:0] != 4'(StaleBurst)) tb_error($sformatf("%0d credits before the burst", data[3:0]));
    irq_owed[stale_key()] += StaleBurst;
    if (stall > 0) bsp_tb_top.u_host.hdr_stall_pct = 100;

    // Write the burst
    for (int i = 0; i < StaleBurst; i++) begin
      int scope;
      int func;
      int pages = int'(rng.below(64));
      addr_t first;
      if (i == all_slot) begin
        scope = InvScopeAll;
        func = 0;
      end else begin
        scope = int'(rng.below(2));
        func = (i == 0) ? 1 + int'(rng.below(StaleFuncs - 1)) : int'(rng.below(StaleFuncs));
      end
      if (func == 0 && rng.chance(50))
        first = StaleEntryIova & ~addr_t'(4095);
      else
        first = data_base(func) + addr_t'(rng.below(2048)) * 4096;
      stale_post_command(scope, func, pages, first);
      scopes = {scopes, $sformatf(" %s%0d", scope == InvScopeAll ? "all" :
                                  scope == InvScopeFunc ? "f" : "r", func)};
    end

    // Release the RQ headers
    if (stall > 0) begin
      wait_cycles(stall);
      bsp_tb_top.u_host.hdr_stall_pct = 0;
    end
    stale_settle(inv_done(data), StaleBurst, earlier_messages, done_step, messages);
    tb_note($sformatf("round %0d: commands%s, RQ held %0d cycles", round, scopes, stall));
    stale_account($sformatf("round %0d", round), StaleBurst, done_step, messages, first_fault,
                  first_write, tally);
    wait_records(40_000);
  endtask

  task automatic stale_run(input bit remap, input string name);
    stale_tally_t tally = '{default: 0};
    for (int pass = 0; pass < StalePasses; pass++) begin
      set_budget(400_000);
      rng = new(seed * 1009 + pass * 101 + int'(remap));
      tb_note($sformatf("pass %0d of %0d", pass + 1, StalePasses));
      stale_bring_up(remap);
      stale_warm(tally);
      for (int round = 0; round < StaleRounds; round++) stale_burst(round, tally);
      check_all();
    end
    tb_note($sformatf("%s: %0d groups (%0d single commands, %0d bursts of %0d), %0d commands completed",
                      name, tally.rounds, StalePasses * StaleWarmCommands,
                      StalePasses * StaleRounds, StaleBurst, tally.commands));
    tb_note($sformatf("%s: %0d messages to P, %0d missing in %0d groups, %0d FK_MSIX_XLAT, %0d to Q",
                      name, tally.messages, tally.lost, tally.short_rounds, tally.xlat_faults,
                      tally.remapped));
  endtask

  // P unmapped, so a message translated again from P faults and is lost
  task automatic test_msix_stale_translation();
    stale_run(0, "stale translation");
  endtask

  // P mapped to Q, so a message translated again from P would go to Q
  task automatic test_msix_stale_translation_remapped();
    stale_run(1, "stale translation, P remapped");
  endtask

  `BSP_TEST("test_msix_stale_translation", test_msix_stale_translation)
  `BSP_TEST("test_msix_stale_translation_remapped", test_msix_stale_translation_remapped)
