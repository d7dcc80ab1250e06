// Ordering and sliding fairness tests

  // RQ write TLPs as they cross the port
  typedef struct {
    int func;
    addr_t start;
    int bytes;
    longint unsigned header_at;
    longint unsigned last_beat_at;
  } rq_write_note_t;

  rq_write_note_t rq_write_notes[$];
  int rq_write_open[$];

  // Log every write header and the cycle of its last payload beat
  task automatic watch_rq_writes();
    forever begin
      @(posedge bsp_tb_top.clk);
      if (!bsp_tb_top.rst_n) begin
        rq_write_open.delete();
        continue;
      end
      if (bsp_tb_top.rq_hdr_valid && bsp_tb_top.rq_hdr_ready) begin
        mem_hdr_t header = mem_hdr_t'(bsp_tb_top.rq_hdr);
        if (header.dw0.fmt[1]) begin
          rq_write_note_t note;
          note.func = int'(bsp_tb_top.rq_hdr_func);
          note.start = mem_hdr_addr(bsp_tb_top.rq_hdr);
          note.bytes = 4 * ((header.dw0.length == 0) ? 1024 : int'(header.dw0.length));
          note.header_at = cycle;
          note.last_beat_at = 0;
          rq_write_notes.push_back(note);
          rq_write_open.push_back(rq_write_notes.size() - 1);
        end
      end
      if (bsp_tb_top.rq_data_valid && bsp_tb_top.rq_data_ready && bsp_tb_top.rq_data_last &&
          rq_write_open.size() > 0)
        rq_write_notes[rq_write_open.pop_front()].last_beat_at = cycle;
    end
  endtask

  // Completions on RC, checked for address order within a read and counted where reads interleave
  int rc_interleaves;
  int rc_order_errors;

  task automatic watch_rc_order();
    int next_low[int];
    int remaining[int];
    int previous_tag = -1;
    forever begin
      @(posedge bsp_tb_top.clk);
      if (!bsp_tb_top.rst_n) begin
        next_low.delete();
        remaining.delete();
        previous_tag = -1;
        continue;
      end
      if (bsp_tb_top.rc_valid && bsp_tb_top.rc_ready && bsp_tb_top.rc_sop) begin
        cpl_hdr_t header = cpl_hdr_t'(bsp_tb_top.rc_hdr);
        int tag = int'(header.tag);
        int count = (header.byte_count == 0) ? 4096 : int'(header.byte_count);
        int bytes = 4 * int'(header.dw0.length) - int'(header.lower_addr[1:0]);
        if (bytes > count) bytes = count;

        // Continue the read where its previous completion ended
        if (remaining.exists(tag) && remaining[tag] > 0 &&
            (count != remaining[tag] || int'(header.lower_addr) != next_low[tag])) begin
          if (rc_order_errors == 0)
            tb_error($sformatf("tag %0d completion at %h for %0d bytes, expected %h for %0d",
                               tag, header.lower_addr, count, next_low[tag], remaining[tag]));
          rc_order_errors++;
        end
        if (previous_tag >= 0 && previous_tag != tag && remaining.exists(previous_tag) &&
            remaining[previous_tag] > 0)
          rc_interleaves++;
        remaining[tag] = count - bytes;
        next_low[tag] = (int'(header.lower_addr) + bytes) % 128;
        previous_tag = tag;
      end
    end
  endtask

  // Copy payload of one direction in the whole bins between two cycles, in percent of 64 bytes per
  // cycle, or -1 when no whole bin fits
  function automatic real payload_rate(bit write, longint unsigned first, longint unsigned last);
    int first_bin = int'((first + PerfBin - 1) / PerfBin);
    int end_bin = int'(last / PerfBin);
    if (end_bin <= first_bin) return -1.0;
    return 100.0 * real'(payload_in(write, first_bin, end_bin - first_bin)) /
           real'(longint'(DataBytes) * PerfBin * (end_bin - first_bin));
  endfunction

  function automatic bit overlaps_range(addr_t start, int bytes, addr_t base, int unsigned length);
    return start < base + addr_t'(length) && base < start + addr_t'(bytes);
  endfunction

  // Fenced H2D copies read host bytes that the D2H copy just before them wrote

  localparam int FenceRounds = 8;
  localparam int FenceDataStallPct = 95;

  task automatic test_fence_h2d_reads_d2h_bytes();
    int func = 1;
    int unsigned lengths[FenceRounds] = '{4096, 2048, 3001, 512, 8192, 1500, 6000, 257};
    addr_t host_pa_of[FenceRounds];
    addr_t source_off[FenceRounds];
    addr_t dest_off[FenceRounds];
    int ahead = 0;
    int bad_bytes = 0;
    set_budget(400_000);
    init_dut();
    rq_write_notes.delete();
    rq_write_open.delete();
    bsp_tb_top.u_host.read_log.delete();
    rc_interleaves = 0;
    rc_order_errors = 0;
    fork
      watch_rq_writes();
      watch_rc_order();
    join_none
    bring_up(func, 1, 0);

    // Warm the ring and the data pages so that the fenced reads wait on the fence only
    add_copy(func, 0, DIR_H2D, 4096);
    ring_doorbell(func, 0);
    wait_records(30_000);
    wait_messages(5000);

    // Each round writes fresh host bytes over an old pattern, then reads them back fenced
    for (int r = 0; r < FenceRounds; r++) begin
      int unsigned length = lengths[r];
      addr_t iova = host_alloc(func, length + 64, 64) + addr_t'(r * 5 % 64);
      source_off[r] = dev_alloc(func, length + 64, 64) + addr_t'(r * 11 % 64);
      dest_off[r] = dev_alloc(func, length + 64, 64) + addr_t'(r * 7 % 64);
      fill_source(func, DIR_H2D, iova, 0, length);
      fill_source(func, DIR_D2H, iova, source_off[r], length);
      host_pa_of[r] = host_pa(func, iova, 1);
      post_copy(func, 0, DIR_D2H, iova, source_off[r], length, 0);
      post_copy(func, 0, DIR_H2D, iova, dest_off[r], length, r == FenceRounds - 1, 0, 1);
    end

    // Hold the RQ data channel back so that the D2H payload trails its headers
    tb_note($sformatf("%0d rounds of D2H then fenced H2D on f%0d, RQ data ready %0d%% of cycles",
                      FenceRounds, func, 100 - FenceDataStallPct));
    bsp_tb_top.u_host.data_stall_pct = FenceDataStallPct;
    ring_doorbell(func, 0);
    wait_records(300_000);
    bsp_tb_top.u_host.data_stall_pct = 0;

    // Place each fenced read against the D2H writes of its round
    for (int r = 0; r < FenceRounds; r++) begin
      longint unsigned last_header = 0;
      longint unsigned last_beat = 0;
      longint unsigned first_read = 0;
      int writes = 0;
      foreach (rq_write_notes[i])
        if (rq_write_notes[i].func == func &&
            overlaps_range(rq_write_notes[i].start, rq_write_notes[i].bytes, host_pa_of[r],
                           lengths[r])) begin
          writes++;
          if (rq_write_notes[i].header_at > last_header) last_header = rq_write_notes[i].header_at;
          if (rq_write_notes[i].last_beat_at > last_beat)
            last_beat = rq_write_notes[i].last_beat_at;
        end
      foreach (bsp_tb_top.u_host.read_log[i])
        if (bsp_tb_top.u_host.read_log[i].func == func &&
            bsp_tb_top.u_host.read_log[i].tag >= int'(FirstDataTag) &&
            overlaps_range(bsp_tb_top.u_host.read_log[i].start, bsp_tb_top.u_host.read_log[i].bytes,
                           host_pa_of[r], lengths[r]) &&
            (first_read == 0 || bsp_tb_top.u_host.read_log[i].cycle < first_read))
          first_read = bsp_tb_top.u_host.read_log[i].cycle;
      if (writes == 0 || first_read == 0) begin
        tb_error($sformatf("round %0d: %0d D2H writes and no fenced read seen", r, writes));
        continue;
      end
      tb_note($sformatf("round %0d: %0d bytes, last D2H header %0d and beat %0d, fenced read %0d",
                        r, lengths[r], last_header, last_beat, first_read));
      if (first_read <= last_header)
        tb_error($sformatf("round %0d: fenced read accepted at %0d, before the D2H header at %0d",
                           r, first_read, last_header));
      if (first_read < last_beat) ahead++;
    end
    tb_note($sformatf("measure: fence_reads_before_d2h_payload %0d of %0d rounds (target >= 1)",
                      ahead, FenceRounds));
    if (ahead == 0)
      tb_error("no fenced read header was accepted while D2H payload was still arriving");
    tb_note($sformatf("%0d completions interleaved with an unfinished read, %0d out of order",
                      rc_interleaves, rc_order_errors));
    if (rc_interleaves == 0) tb_error("the host model never interleaved completions of two reads");

    // The device copy holds the D2H source, not the old host pattern
    for (int r = 0; r < FenceRounds; r++)
      for (int unsigned i = 0; i < lengths[r]; i++) begin
        byte unsigned expected = axi_mem.read8(dev_base(func) + source_off[r] + addr_t'(i));
        byte unsigned seen = axi_mem.read8(dev_base(func) + dest_off[r] + addr_t'(i));
        if (seen != expected) begin
          if (bad_bytes == 0)
            tb_error($sformatf("round %0d byte %0d: fenced H2D wrote %h, the D2H copy wrote %h",
                               r, i, seen, expected));
          bad_bytes++;
        end
      end
    tb_note($sformatf("%0d bytes of the fenced copies differ from the D2H sources", bad_bytes));
    check_all();
  endtask

  // Read and write shares over sliding windows

  localparam int SlideSpanBins = 300;
  localparam int SlideStepBins = 4;
  localparam int unsigned SlideCopyBytes = 65536;

  // Weights 1 to 8, every function backlogged both ways, windows of 65,536 cycles every 4,096
  task automatic test_fairness_sliding_windows();
    int funcs = 64;
    int log2 = 5;
    int posted = (1 << log2) - 2;
    int first_bin;
    real worst[2];
    string names[2] = '{"read", "write"};
    set_budget(1_000_000);
    init_dut();
    model_off();
    bsp_tb_top.u_axi.check_targets = 0;
    window_cycles = PerfBin;
    warm_up(funcs, 1, 1, log2, 1);

    // Queue 64 KiB copies over one buffer per direction, since their data is never checked
    for (int f = 0; f < funcs; f++)
      for (int n = 0; n < posted; n++) begin
        post_load(f, 0, DIR_H2D, data_base(f), 0, SlideCopyBytes);
        post_load(f, 1, DIR_D2H, data_base(f) + 64'h10_0000, 64'h1_0000, SlideCopyBytes);
      end
    ring_counted(funcs);
    first_bin = int'((cycle + FairWarmup + PerfBin - 1) / PerfBin);
    tb_note($sformatf("load running, windows from cycle %0d to %0d, one every %0d cycles",
                      first_bin * PerfBin, (first_bin + SlideSpanBins) * PerfBin,
                      SlideStepBins * PerfBin));
    while (cycle < longint'(first_bin + SlideSpanBins + 1) * PerfBin) begin
      wait_cycles(16_384);
      tb_note($sformatf("%0d of %0d cycles measured", cycle > first_bin * PerfBin ?
                        cycle - first_bin * PerfBin : 0, SlideSpanBins * PerfBin));
    end

    // Each direction against its own weighted share
    for (int write = 0; write < 2; write++) begin
      check_weighted_shares(write == 1, first_bin, funcs, {"sliding_", names[write]},
                            SlideSpanBins, SlideStepBins);
      worst[write] = share_worst;
    end
    for (int write = 0; write < 2; write++)
      tb_note($sformatf("measure: fairness_%s_worst_deviation %0.2f%% (target <= %0.0f%%)",
                        names[write], worst[write], PerfShareTolerance));
    expect_backlog(funcs, 2, posted + 1);
    expect_clean_run();
  endtask

  `BSP_TEST("test_fence_h2d_reads_d2h_bytes", test_fence_h2d_reads_d2h_bytes)
  `BSP_TEST("test_fairness_sliding_windows", test_fairness_sliding_windows)
