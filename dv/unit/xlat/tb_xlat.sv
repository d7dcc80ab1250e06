// Translation unit testbench

module tb_xlat;

  import bsp_pkg::*;
  import xlat_model_pkg::*;

  localparam int Timeout = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Design under test
  logic init_done;
  logic reg_valid;
  reg_req_t reg_req;
  logic reg_ack;
  reg_rsp_t reg_rsp;
  logic [NumXlatClient-1:0] req_valid, req_ready, rsp_valid;
  xlat_req_t [NumXlatClient-1:0] req;
  xlat_rsp_t [NumXlatClient-1:0] rsp;
  logic walk_valid, walk_ready, walk_cpl_valid;
  walk_req_t walk;
  walk_cpl_t walk_cpl;
  func_mask_t epoch, inv_req, inv_done, old_busy;
  logic   inv_event;
  logic   fault_valid;
  fault_t fault;
  bsp_xlat_pkg::weight_t [NumFunc-1:0] weight = '{default: 8'd1};

  bsp_xlat dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_o     (init_done),
      .reg_valid_i     (reg_valid),
      .reg_req_i       (reg_req),
      .reg_ack_o       (reg_ack),
      .reg_rsp_o       (reg_rsp),
      .func_enabled_i  ('1),
      .func_teardown_i ('0),
      .weight_i        (weight),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_i           (req),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .walk_valid_o    (walk_valid),
      .walk_ready_i    (walk_ready),
      .walk_o          (walk),
      .walk_cpl_valid_i(walk_cpl_valid),
      .walk_cpl_i      (walk_cpl),
      .epoch_o         (epoch),
      .inv_req_i       (inv_req),
      .inv_done_o      (inv_done),
      .queue_old_busy_i('0),
      .sched_old_busy_i(old_busy),
      .cpl_old_busy_i  ('0),
      .wr_old_busy_i   ('0),
      .msix_old_busy_i ('0),
      .inv_event_o     (inv_event),
      .fault_valid_o   (fault_valid),
      .fault_o         (fault)
  );

  // Test bookkeeping
  int cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    if (errors <= 8) $display("  error at cycle %0d: %s", cycle, what);
  endfunction

  // Recount 4 KiB entries per function from the valid bits and the way RAMs
  bsp_xlat_pkg::leaf_entry_t peek_entry[Leaf4kWays][Leaf4kSets];

  for (genvar w = 0; w < Leaf4kWays; w++) begin : g_peek
    always_comb begin
      for (int set = 0; set < Leaf4kSets; set++) begin
        peek_entry[w][set] = dut.u_lookup.u_leaf.g_way[w].u_ram.g_flops.mem_q[set];
      end
    end
  end

  function automatic void check_leaf_cache();
    int count[NumFunc];
    for (int f = 0; f < NumFunc; f++) count[f] = 0;
    for (int set = 0; set < Leaf4kSets; set++) begin
      for (int w = 0; w < Leaf4kWays; w++) begin
        if (!dut.u_lookup.u_leaf.valid_q[set][w]) continue;
        count[peek_entry[w][set].func]++;
        for (int v = w + 1; v < Leaf4kWays; v++) begin
          if (dut.u_lookup.u_leaf.valid_q[set][v]
              && peek_entry[v][set].func == peek_entry[w][set].func
              && peek_entry[v][set].pointer == peek_entry[w][set].pointer
              && peek_entry[v][set].vtag == peek_entry[w][set].vtag) begin
            fail($sformatf("set %0d holds one page in ways %0d and %0d", set, w, v));
          end
        end
      end
    end
    for (int f = 0; f < NumFunc; f++) begin
      if (count[f] != int'(dut.u_lookup.u_leaf.count_q[f])) begin
        fail($sformatf(
             "function %0d holds %0d leaves, counted %0d",
             f,
             count[f],
             dut.u_lookup.u_leaf.count_q[f]
             ));
      end
    end
  endfunction

  task automatic finish_test(string name);
    check_leaf_cache();
    if (errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors", name, errors);
      failed++;
    end
    errors = 0;
  endtask

  // Client models: requests wait in a queue, responses are checked against the table model
  xlat_req_t send_q[NumXlatClient][$];
  xlat_req_t outstanding[NumXlatClient][int];
  xlat_rsp_t answers[NumXlatClient][int];
  bit watched[NumXlatClient][int];
  bit in_use[NumXlatClient][int];

  // Old 4 KiB leaves that may still be answered while their invalidation runs
  int allowed_old[logic [115:0]];
  int old_answers = 0;
  int next_id[NumXlatClient];
  int present_pct = 100;
  bit auto_retry = 1'b1;
  bit check_model = 1'b1;
  int responses = 0;
  int retries = 0;
  int slot_retries = 0;
  int fault_responses = 0;
  int fault_events = 0;

  function automatic bit leaf_matches(expect_t expected, xlat_rsp_t got, int func);
    if (got.fault != expected.fault) return 1'b0;
    if (expected.fault != XF_NONE) return 1'b1;
    return got.leaf.size == expected.size && got.leaf.va_page == expected.va_page
        && got.leaf.pa_page == expected.pa_page && got.leaf.read == expected.read
        && got.leaf.write == expected.write && got.leaf.func == func_t'(func);
  endfunction

  function automatic void take_response(int c, xlat_rsp_t got);
    xlat_req_t asked;
    expect_t   expected;
    if (!outstanding[c].exists(int'(got.id))) begin
      fail($sformatf("client %0d: response for id %0d with nothing outstanding", c, got.id));
      return;
    end
    asked = outstanding[c][int'(got.id)];
    outstanding[c].delete(int'(got.id));
    responses++;
    if (got.retry) begin
      retries++;
      if (auto_retry) begin
        send_q[c].push_back(asked);
        return;
      end
    end else begin
      // Only the queue client's faults are logged by the unit itself
      if (got.fault != XF_NONE && c == int'(XC_QUEUE)) fault_responses++;
      if (got.fault == XF_NONE && got.leaf.epoch != epoch[asked.func]) begin
        fail($sformatf(
             "leaf epoch %0d, function %0d is at %0d", got.leaf.epoch, asked.func, epoch[asked.func]
             ));
      end
      if (check_model) begin
        expected = translate(int'(asked.func), asked.iova, asked.write);
        if (!leaf_matches(
                expected, got, int'(asked.func)
            ) && got.fault == XF_NONE && allowed_old.exists(
                {8'(asked.func), got.leaf.va_page, got.leaf.pa_page}
            )) begin
          old_answers++;
        end else if (!leaf_matches(expected, got, int'(asked.func))) begin
          if (trace_on)
            trace.push_back($sformatf(
                            "%0d ERROR f%0d page %h got %h",
                            cycle,
                            asked.func,
                            asked.iova[38:12],
                            got.leaf.pa_page
                            ));
          fail($sformatf(
               "f%0d iova %h w%0d: got fault %s size %s pa %h, expected %s %s %h",
               asked.func,
               asked.iova,
               asked.write,
               got.fault.name(),
               got.leaf.size.name(),
               got.leaf.pa_page,
               expected.fault.name(),
               expected.size.name(),
               expected.pa_page
               ));
        end
      end
    end
    if (watched[c].exists(int'(got.id))) answers[c][int'(got.id)] = got;
    in_use[c].delete(int'(got.id));
  endfunction

  for (genvar c = 0; c < NumXlatClient; c++) begin : g_client
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_valid[c] <= 1'b0;
        req[c] <= '0;
      end else begin
        if (req_valid[c] && req_ready[c]) begin
          outstanding[c][int'(req[c].id)] = req[c];
          void'(send_q[c].pop_front());
        end
        if (rsp_valid[c]) take_response(c, rsp[c]);
        if (req_valid[c] && !req_ready[c]) begin
          req_valid[c] <= 1'b1;
        end else if (send_q[c].size() > 0 && $urandom_range(99) < present_pct) begin
          req_valid[c] <= 1'b1;
          req[c] <= send_q[c][0];
        end else begin
          req_valid[c] <= 1'b0;
        end
      end
    end
  end

  // Queue one lookup and return its id
  function automatic int send(int c, int func, logic [63:0] iova, bit write);
    xlat_req_t one;
    int id;
    do begin
      id = next_id[c];
      next_id[c] = (next_id[c] + 1) % 256;
    end while (in_use[c].exists(
        id
    ));
    in_use[c][id] = 1'b1;
    one.func = func_t'(func);
    one.iova = iova;
    one.write = write;
    one.id = XlatIdW'(id);
    send_q[c].push_back(one);
    return id;
  endfunction

  function automatic int busy_count();
    int total = 0;
    for (int c = 0; c < NumXlatClient; c++) total += send_q[c].size() + outstanding[c].size();
    return total;
  endfunction

  task automatic wait_idle();
    int start = cycle;
    while (busy_count() != 0) begin
      @(negedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("lookups still pending: %0d", busy_count()));
        dump_state();
        return;
      end
    end
  endtask

  task automatic wait_below(int level);
    int start = cycle;
    while (busy_count() > level) begin
      @(negedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("lookups still pending: %0d", busy_count()));
        dump_state();
        return;
      end
    end
  endtask

  // Show where lookups are stuck
  task automatic dump_state();
    for (int c = 0; c < NumXlatClient; c++) begin
      $display("  client %0d: %0d queued, %0d outstanding", c, send_q[c].size(),
               outstanding[c].size());
    end
    for (int s = 0; s < 32; s++) begin
      $display("  slot %0d: state %0d walker %0d", s, dut.u_lookup.slot_state_q[s],
               dut.u_lookup.slot_walker_q[s]);
    end
    for (int w = 0; w < NumWalker; w++) begin
      $display("  walker %0d: state %0d stale %0d fill %0d refs %0d", w, dut.u_walk.state_q[w],
               dut.u_walk.stale_q[w], dut.u_walk.fill_pending_q[w], dut.walker_refs[w]);
    end
    $display("  walk responder: %0d pending", walk_pending.size());
  endtask

  // Ask one question and wait for the answer
  task automatic lookup(int c, int func, logic [63:0] iova, bit write, output xlat_rsp_t got);
    int id;
    int start = cycle;
    id = send(c, func, iova, write);
    watched[c][id] = 1'b1;
    while (!answers[c].exists(
        id
    )) begin
      @(negedge clk);
      if (cycle - start > Timeout) begin
        fail("lookup timed out");
        got = '0;
        return;
      end
    end
    got = answers[c][id];
    answers[c].delete(id);
    watched[c].delete(id);
  endtask

  function automatic void forget_answers();
    for (int c = 0; c < NumXlatClient; c++) begin
      answers[c].delete();
      watched[c].delete();
    end
  endfunction

  // Count misses retried for lack of a slot
  always @(posedge clk) begin
    if (rst_n && dut.u_lookup.slot_short) slot_retries++;
  end

  // Count fault events against faulting responses
  always @(posedge clk) begin
    if (rst_n && fault_valid) begin
      fault_events++;
      if (fault.kind != FK_XLAT) fail("fault kind is not FK_XLAT");
    end
  end

  // Count the pipeline paths taken
  int hits_leaf = 0;
  int hits_large = 0;
  int merges = 0;
  int waits = 0;
  int replays = 0;
  int upper_starts = 0;
  int bottom_starts = 0;
  int walk_starts = 0;
  int leaf_fills = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_lookup.p3_q.valid && dut.u_lookup.p3_q.kind == 2'd0
        && dut.u_lookup.respond && !dut.u_lookup.rsp.retry) begin
      if (dut.u_lookup.leaf_hit) hits_leaf++;
      else if (dut.u_lookup.large_hit_i) hits_large++;
    end
    if (rst_n && dut.u_lookup.attach && !dut.u_lookup.start) merges++;
    if (rst_n && dut.u_lookup.wait_walker) waits++;
    if (rst_n && dut.u_lookup.take_replay) replays++;
    if (rst_n && dut.u_lookup.start && dut.u_lookup.start_o.level != 2'd2) upper_starts++;
    if (rst_n && dut.u_lookup.start && dut.u_lookup.start_o.level == 2'd0) bottom_starts++;
    if (rst_n && dut.u_lookup.start) walk_starts++;
    if (rst_n && dut.u_lookup.u_leaf.fill_i) leaf_fills++;
  end

  // Time each flow's wait for a walker turn, and count the walks of other flows that start
  // meanwhile. A flow is a function's reads or its writes. Flow g may start at most
  // step(f) / step(g) + 1 of them, where step is the walk tag step of the function's weight.
  localparam int NumFlow = 2 * NumFunc;

  int turn_waits = 0;
  int turn_wait_longest = 0;
  int turn_ahead_most = 0;
  int asking_since[NumFlow];
  int walks_ahead[NumFlow][NumFlow];

  initial for (int f = 0; f < NumFlow; f++) asking_since[f] = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      int served;
      served = (dut.u_lookup.take_turn && !dut.u_lookup.take_hold) ? int'(dut.u_lookup.turn_flow_q)
                                                                   : -1;
      for (int f = 0; f < NumFlow; f++) begin
        if (!dut.u_lookup.asking_flow[f]) begin
          asking_since[f] = -1;
          continue;
        end
        if (asking_since[f] < 0) begin
          asking_since[f] = cycle;
          for (int g = 0; g < NumFlow; g++) walks_ahead[f][g] = 0;
        end
        if (dut.u_lookup.charge && int'(dut.u_lookup.p3_flow) != f) begin
          int g, bound;
          g = int'(dut.u_lookup.p3_flow);
          bound = int'(bsp_xlat_pkg::WalkStep[weight[f/2]])
                / int'(bsp_xlat_pkg::WalkStep[weight[g/2]]) + 1;
          walks_ahead[f][g]++;
          if (walks_ahead[f][g] > turn_ahead_most) turn_ahead_most = walks_ahead[f][g];
          if (walks_ahead[f][g] > bound)
            fail($sformatf("flow %0d started %0d walks while flow %0d waited", g,
                           walks_ahead[f][g], f));
        end
        if (served == f) begin
          turn_waits++;
          if (cycle - asking_since[f] > turn_wait_longest)
            turn_wait_longest = cycle - asking_since[f];
          asking_since[f] = cycle;
          for (int g = 0; g < NumFlow; g++) walks_ahead[f][g] = 0;
        end
      end
    end
  end

  // Trace of cache and invalidation events, written out when the table-change test fails
  string trace[$];
  bit trace_on = 1'b0;

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (dut.u_lookup.u_leaf.fill_write)
        trace.push_back($sformatf(
                        "%0d fill f%0d page %h ppn %h walker %0d way %b",
                        cycle,
                        dut.u_lookup.u_leaf.p3_func_q,
                        bsp_xlat_pkg::leaf_page(
                            dut.u_lookup.u_leaf.p3_set_q,
                            dut.u_lookup.u_leaf.p3_func_q,
                            dut.u_lookup.u_leaf.p3_pointer_q,
                            dut.u_lookup.u_leaf.p3_vtag_q
                        ),
                        dut.u_lookup.p3_q.ppn,
                        dut.u_lookup.p3_q.walker,
                        dut.u_lookup.u_leaf.victim_mask
                        ));
      if (dut.u_lookup.start)
        trace.push_back($sformatf(
                        "%0d start walker %0d f%0d page %h level %0d",
                        cycle,
                        dut.u_lookup.start_o.walker,
                        dut.u_lookup.start_o.func,
                        dut.u_lookup.start_o.page,
                        dut.u_lookup.start_o.level
                        ));
      if (dut.mark)
        trace.push_back($sformatf(
                        "%0d mark %h range %0d %h-%h",
                        cycle,
                        dut.scope.mask[7:0],
                        dut.scope.range,
                        dut.scope.first,
                        dut.scope.last
                        ));
      if (dut.flip != 0) trace.push_back($sformatf("%0d flip %h", cycle, dut.flip[7:0]));
      if (dut.u_lookup.u_leaf.sweep_i && dut.u_lookup.u_leaf.p3_clear_q != 0)
        trace.push_back($sformatf(
                        "%0d sweep set %h clear %b",
                        cycle,
                        dut.u_lookup.u_leaf.p3_set_q,
                        dut.u_lookup.u_leaf.p3_clear_q
                        ));
      if (walk_cpl_valid)
        trace.push_back(
            $sformatf(
            "%0d walk done walker %0d addr %h", cycle, walk_cpl.walker, walk_cpl.data[63:0]));
    end
  end

  function automatic void dump_trace();
    string name;
    int file;
    if (!$value$plusargs("trace=%s", name)) return;
    file = $fopen(name, "w");
    foreach (trace[k]) $fdisplay(file, "%s", trace[k]);
    $fclose(file);
    $display("  trace written to %s", name);
  endfunction

  // Walk responder: latency, backpressure and failing groups
  typedef struct {
    walker_t walker;
    logic [PhysAddrW-1:6] addr;
    int due;
    bit err;
    logic [511:0] data;
  } walk_item_t;

  walk_item_t walk_pending[$];
  int walk_latency_min = 2;
  int walk_latency_max = 40;
  int walk_ready_pct = 80;
  int walk_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ready <= 1'b0;
      walk_cpl_valid <= 1'b0;
      walk_cpl <= '0;
      walk_pending.delete();
    end else begin
      if (walk_valid && walk_ready) begin
        foreach (walk_pending[i]) begin
          if (walk_pending[i].walker == walk.walker) fail("two reads for one walker");
        end
        // Read the host memory when the request arrives, as the host would
        begin
          walk_item_t item;
          item.walker = walk.walker;
          item.addr = walk.addr;
          item.due = cycle + $urandom_range(walk_latency_max, walk_latency_min);
          item.err = error_groups.exists(addr_t'(walk.addr));
          for (int w = 0; w < 8; w++) begin
            item.data[64*w+:64] = read_word((addr_t'(walk.addr) << 6) + addr_t'(8 * w));
          end
          walk_pending.push_back(item);
        end
        walk_count++;
      end
      walk_ready <= $urandom_range(99) < walk_ready_pct;
      walk_cpl_valid <= 1'b0;
      foreach (walk_pending[i]) begin
        if (walk_pending[i].due <= cycle) begin
          walk_cpl_t done;
          done.walker = walk_pending[i].walker;
          done.err = walk_pending[i].err;
          done.data = walk_pending[i].data;
          walk_cpl_valid <= 1'b1;
          walk_cpl <= done;
          walk_pending.delete(i);
          break;
        end
      end
    end
  end

  // Register bus, one access at a time across processes
  bit reg_busy = 1'b0;

  task automatic reg_access(bit mgmt, logic [15:0] addr, bit write, logic [63:0] wdata,
                            logic [7:0] wstrb, output logic [63:0] rdata, output logic err);
    int start = cycle;
    while (reg_busy) @(negedge clk);
    reg_busy = 1'b1;
    @(negedge clk);
    reg_valid = 1'b1;
    reg_req   = '{func: '0, mgmt: mgmt, addr: addr, write: write, wdata: wdata, wstrb: wstrb};
    do begin
      @(negedge clk);
      if (cycle - start > 1000) begin
        fail("register access not acknowledged");
        break;
      end
    end while (!reg_ack);
    rdata = reg_rsp.rdata;
    err = reg_rsp.err;
    reg_valid = 1'b0;
    reg_busy = 1'b0;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [63:0] data, logic [7:0] strb = 8'hff);
    logic [63:0] rdata;
    logic err;
    reg_access(1'b1, addr, 1'b1, data, strb, rdata, err);
    if (err) fail($sformatf("write of %h refused", addr));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [63:0] data);
    logic err;
    reg_access(1'b1, addr, 1'b0, '0, '0, data, err);
    if (err) fail($sformatf("read of %h refused", addr));
  endtask

  function automatic logic [15:0] func_reg(int func, logic [5:0] field);
    return MgFuncBase + 16'(func * MgFuncStride) + 16'(field);
  endfunction

  task automatic set_root(int func, logic [39:0] ppn);
    roots[func] = ppn;
    reg_write(func_reg(func, MfXlatRoot), {12'b0, ppn, 12'b0});
  endtask

  task automatic set_ctrl(int func, bit bypass_on, int cap_leaf, int cap_large, int cap_upper);
    bypass[func] = bypass_on;
    reg_write(func_reg(func, MfXlatCtrl), {
              32'b0, 8'(cap_upper), 8'(cap_large), 8'(cap_leaf), 7'b0, bypass_on});
  endtask

  function automatic logic [7:0] status_count(logic [63:0] word);
    return word[47:40];
  endfunction

  // Push a PF invalidation command
  bit inv_busy = 1'b0;

  task automatic invalidate(inv_scope_e scope, int func, logic [63:0] iova, int pages);
    while (inv_busy) @(negedge clk);
    inv_busy = 1'b1;
    reg_write(MgInvAddr, iova);
    reg_write(MgInvCmd, {32'b0, 16'(pages - 1), 2'b0, 6'(func), 6'b0, 2'(scope)}, 8'h0f);
    inv_busy = 1'b0;
  endtask

  task automatic wait_count(logic [7:0] target);
    logic [63:0] word;
    int start = cycle;
    do begin
      reg_read(MgInvCmd, word);
      if (cycle - start > Timeout) begin
        fail("invalidation did not complete");
        return;
      end
    end while (status_count(
        word
    ) != target);
  endtask

  // Tables used by the tests
  localparam logic [63:0] Region1G = 64'h0000_0000_4000_0000;
  localparam logic [63:0] Region2M = 64'h0000_0000_8000_0000;
  localparam logic [63:0] Region4K = 64'h0000_0000_c000_0000;
  localparam logic [63:0] RegionFaults = 64'h0000_0001_0000_0000;
  localparam logic [63:0] RegionUnmapped = 64'h0000_0001_4000_0000;

  logic [63:0] pool_iova[$];
  int pool_func[$];

  function automatic void pool_add(int func, logic [63:0] iova);
    pool_iova.push_back(iova);
    pool_func.push_back(func);
  endfunction

  function automatic logic [39:0] leaf_ppn(int func, int index);
    return 40'h80000 + 40'(func * 4096 + index * 3);
  endfunction

  task automatic build_tables();
    for (int f = 1; f <= 2; f++) begin
      logic [39:0] root;
      root = new_table();
      set_root(f, root);
      map(f, Region1G, 2, 40'(f + 8) << 18, 1, f == 1);
      for (int k = 0; k < 4; k++)
      map(f, Region2M + (64'(k) << 21), 1, 40'(f * 64 + k + 512) << 9, 1, 1);
      for (int p = 0; p < 128; p++) begin
        int kind;
        kind = (p * 7 + f) % 16;
        if (kind == 3) continue;
        map(f, Region4K + (64'(p) << 12), 0, leaf_ppn(f, p), kind != 5, kind != 6 && kind != 7);
      end
      set_entry(f, RegionFaults, 0, make_pte(40'h1234, 1, 1, 1, 1) | 64'h20);
      set_entry(f, RegionFaults + 64'h1000, 0, make_pte(40'h1235, 1, 1, 1, 0));
      set_entry(f, RegionFaults + 64'h2000, 0, make_pte(40'h1236, 1, 1, 1, 1) | (64'h1 << 60));
      set_entry(f, RegionFaults + 64'h20_0000, 1, make_pte(40'h4_0001, 1, 1, 1, 1));
      set_entry(f, RegionUnmapped + 64'h4000_0000, 2, make_pte(40'h8_0200, 1, 1, 1, 1));
    end

    // Function 5: reads of one bottom group and one middle group fail
    set_root(5, new_table());
    for (int p = 0; p < 16; p++) map(5, Region4K + (64'(p) << 12), 0, leaf_ppn(5, p), 1, 1);
    map(5, Region2M, 1, 40'(700) << 9, 1, 1);
    error_groups[group_of(5, Region4K+64'h8000, 0)] = 1'b1;
    error_groups[group_of(5, Region2M, 1)] = 1'b1;

    // Function 3 bypasses, function 4 keeps root 0 over an empty page
    set_ctrl(3, 1, 0, 0, 0);

    // Fill the address pool
    for (int f = 1; f <= 5; f++) begin
      if (f == 3) begin
        for (int i = 0; i < 16; i++) pool_add(f, {$urandom(), $urandom()});
        continue;
      end
      for (int i = 0; i < 4; i++) pool_add(f, Region1G + 64'($urandom_range(32'h3fff_ffff)));
      for (int i = 0; i < 12; i++) pool_add(f, Region2M + 64'($urandom_range(32'h7f_ffff)));
      for (int p = 0; p < 136; p++)
      pool_add(f, Region4K + (64'(p) << 12) + 64'($urandom_range(4095)));
      for (int p = 0; p < 3; p++) pool_add(f, RegionFaults + (64'(p) << 12) + 64'h10);
      pool_add(f, RegionFaults + 64'h20_0000);
      pool_add(f, RegionUnmapped + 64'h8);
      pool_add(f, RegionUnmapped + 64'h4000_0010);
      pool_add(f, 64'h0000_0080_0000_0000 | 64'($urandom()));
    end
  endtask

  // Send random lookups from every client
  task automatic random_traffic(int count, int only_func = -1);
    for (int n = 0; n < count; n++) begin
      int pick;
      do
      pick = $urandom_range(pool_iova.size() - 1);
      while (only_func >= 0 && pool_func[pick] != only_func);
      void'(send(
          $urandom_range(NumXlatClient - 1), pool_func[pick], pool_iova[pick], $urandom_range(1)
      ));
      if (n % 64 == 63) wait_below(96);
    end
    wait_idle();
    forget_answers();
  endtask

  // Tests
  task automatic test_registers();
    logic [63:0] word;
    logic err;
    reg_read(MgInvCmd, word);
    if (word[35:32] != 4'(InvQueueDepth) || word[47:40] != 0 || word[48]) begin
      fail($sformatf("status after reset %h", word));
    end
    reg_write(func_reg(9, MfXlatRoot), 64'h1234_5678_9abc_d123);
    reg_read(func_reg(9, MfXlatRoot), word);
    if (word != 64'h0004_5678_9abc_d000) fail($sformatf("root read back %h", word));
    reg_write(func_reg(9, MfXlatRoot), 64'h0000_0000_0000_0000, 8'h06);
    reg_read(func_reg(9, MfXlatRoot), word);
    if (word != 64'h0004_5678_9a00_0000) fail($sformatf("root after strobes %h", word));
    reg_write(func_reg(9, MfXlatCtrl), 64'hffff_ffff_aabb_ccdd, 8'h04);
    reg_read(func_reg(9, MfXlatCtrl), word);
    if (word != 64'h0000_0000_00bb_0000) fail($sformatf("control read back %h", word));
    reg_write(func_reg(9, MfXlatCtrl), 64'h0);
    reg_write(func_reg(9, MfXlatRoot), 64'h0);
    reg_write(MgInvAddr, 64'hfedc_ba98_7654_3210);
    reg_read(MgInvAddr, word);
    if (word != 64'hfedc_ba98_7654_3000) fail($sformatf("invalidation address %h", word));
    reg_access(1'b1, func_reg(9, MfFault), 1'b0, '0, '0, word, err);
    if (!err) fail("unmapped offset answered");
    reg_access(1'b0, MfXlatRoot, 1'b0, '0, '0, word, err);
    if (!err) fail("function BAR access answered");
  endtask

  task automatic test_bypass();
    xlat_rsp_t got;
    for (int i = 0; i < 20; i++) begin
      logic [63:0] iova;
      iova = {$urandom(), $urandom()};
      lookup(i % NumXlatClient, 3, iova, i[0], got);
      if (got.leaf.size != LEAF_BYPASS || got.leaf.pa_page != iova[63:12]) fail("bypass leaf");
    end
    forget_answers();
  endtask

  task automatic test_faults();
    xlat_rsp_t got;
    int events;
    events = fault_events;
    lookup(0, 1, RegionFaults + 64'h10, 0, got);
    if (got.fault != XF_RESERVED) fail("reserved bits not reported");
    lookup(0, 1, RegionFaults + 64'h1010, 0, got);
    if (got.fault != XF_NONE || got.leaf.size != LEAF_4K || got.leaf.pa_page != 52'h1235)
      fail("bottom entry without leaf bit refused");
    lookup(1, 1, RegionFaults + 64'h2010, 0, got);
    if (got.fault != XF_RESERVED) fail("high reserved bits not reported");
    lookup(1, 1, RegionFaults + 64'h20_0010, 0, got);
    if (got.fault != XF_MISALIGNED) fail("misaligned 2 MiB leaf not reported");
    lookup(2, 1, RegionUnmapped + 64'h4000_0010, 0, got);
    if (got.fault != XF_MISALIGNED) fail("misaligned 1 GiB leaf not reported");
    lookup(2, 1, RegionUnmapped, 0, got);
    if (got.fault != XF_INVALID) fail("invalid entry not reported");
    lookup(0, 1, 64'h0000_0080_0000_0000, 0, got);
    if (got.fault != XF_RANGE) fail("range not reported");
    lookup(0, 1, Region1G, 1, got);
    if (got.fault != XF_NONE) fail("writable 1 GiB leaf refused");
    lookup(0, 2, Region1G, 1, got);
    if (got.fault != XF_PERMISSION) fail("read-only 1 GiB leaf written");
    lookup(1, 5, Region4K + 64'h8000, 0, got);
    if (got.fault != XF_WALK_ERROR) fail("failed bottom read not reported");
    lookup(1, 5, Region2M + 64'h1000, 0, got);
    if (got.fault != XF_WALK_ERROR) fail("failed middle read not reported");
    lookup(2, 4, Region4K, 0, got);
    if (got.fault != XF_INVALID) fail("empty root not reported");
    repeat (4) @(negedge clk);
    if (fault_events - events != 4) fail($sformatf("%0d fault events", fault_events - events));
    forget_answers();
  endtask

  task automatic test_cache_reuse();
    xlat_rsp_t got;
    int walks;
    walks = walk_count;
    lookup(0, 1, Region4K + 64'h1_0123, 0, got);
    if (walk_count - walks != 3) fail($sformatf("first walk took %0d reads", walk_count - walks));
    walks = walk_count;
    lookup(1, 1, Region4K + 64'h1_0fff, 0, got);
    for (int p = 16; p <= 16 + bsp_xlat_pkg::FillAhead; p++)
      lookup(p % 3, 1, Region4K + (64'(p) << 12), 0, got);
    if (walk_count != walks) fail($sformatf("group neighbours took %0d reads", walk_count - walks));

    // Reach the rest of the group, which later fills place
    for (int p = 17 + bsp_xlat_pkg::FillAhead; p < 24; p++)
      lookup(p % 3, 1, Region4K + (64'(p) << 12), 0, got);
    if (walk_count - walks != (bsp_xlat_pkg::GroupEntries - 1) / (bsp_xlat_pkg::FillAhead + 1))
      fail($sformatf("rest of the group took %0d reads", walk_count - walks));

    // Fill neighbours whose bottom entries leave bit 3 clear
    for (int p = 0; p < 8; p++)
      set_entry(1, RegionFaults + (64'(p + 8) << 12), 0, make_pte(40'h1240 + 40'(p), 1, 1, 1, 0));
    lookup(0, 1, RegionFaults + 64'h8000, 0, got);
    walks = walk_count;
    for (int p = 9; p <= 8 + bsp_xlat_pkg::FillAhead; p++)
      lookup(p % 3, 1, RegionFaults + (64'(p) << 12), 0, got);
    if (walk_count != walks) fail($sformatf("leaves without bit 3 took %0d reads", walk_count - walks));

    walks = walk_count;
    lookup(0, 1, Region4K + 64'h4_0000, 0, got);
    if (walk_count - walks != 1)
      fail($sformatf("cached pointer left %0d reads", walk_count - walks));
    walks = walk_count;
    lookup(0, 1, Region2M + 64'h20_0000, 0, got);
    lookup(1, 1, Region2M + 64'h3f_f000, 1, got);
    if (walk_count - walks != 2) fail($sformatf("2 MiB leaf took %0d reads", walk_count - walks));
    walks = walk_count;
    lookup(2, 2, Region4K + 64'h1_0123, 0, got);
    if (walk_count == walks) fail("other function hit a cached leaf");
    forget_answers();
  endtask

  // Two walks of different functions on the same sets finish in consecutive cycles, so their
  // fills meet in the pipeline
  task automatic test_fill_hazard();
    xlat_rsp_t got;
    logic [63:0] region;
    region = RegionUnmapped + 64'h2000_0000;
    for (int f = 1; f <= 2; f++) begin
      for (int g = 0; g < 24; g++) map(f, region + (64'(8 * g + 5) << 12), 0, leaf_ppn(f, g), 1, 1);
      lookup(0, f, region + (64'(8 * 20 + 5) << 12), 0, got);
    end
    walk_latency_min = 20;
    walk_latency_max = 20;
    walk_ready_pct   = 100;
    for (int g = 0; g < 16; g++) begin
      void'(send(0, 1, region + (64'(8 * g + 5) << 12), 0));
      void'(send(1, 2, region + (64'(8 * g + 5) << 12), 1));
      wait_idle();
      for (int f = 1; f <= 2; f++) lookup(2, f, region + (64'(8 * g + 5) << 12), 0, got);
    end
    walk_latency_min = 2;
    walk_latency_max = 40;
    walk_ready_pct   = 80;
    forget_answers();
  endtask

  task automatic test_random();
    int walks, asked;
    walks = walk_count;
    asked = responses;
    random_traffic(3000);
    if (retries != slot_retries) begin
      fail($sformatf("%0d retries without invalidation", retries - slot_retries));
    end
    if (walk_count - walks >= responses - asked) fail("caches saved no walks");
    $display("  %0d lookups, %0d walk reads", responses - asked, walk_count - walks);
  endtask

  task automatic test_slow_walks();
    walk_latency_min = 150;
    walk_latency_max = 400;
    walk_ready_pct   = 30;
    random_traffic(800);
    walk_latency_min = 2;
    walk_latency_max = 40;
    walk_ready_pct   = 80;
  endtask

  // Table pointers of consecutive regions take odd and even sets, apart from their first leaves
  task automatic test_pointer_sets();
    localparam logic [63:0] RegionSpread = 64'h0000_0003_0000_0000;
    xlat_rsp_t got;
    int odd, even, shared;
    set_root(7, new_table());
    for (int r = 0; r < 16; r++) begin
      map(7, RegionSpread + (64'(r) << 21), 0, leaf_ppn(7, r), 1, 1);
      lookup(r % 2, 7, RegionSpread + (64'(r) << 21), 0, got);
    end
    wait_idle();
    repeat (20) @(negedge clk);

    // Count pointer sets by parity and those shared with a first leaf
    odd = 0;
    even = 0;
    shared = 0;
    for (int set = 0; set < Leaf4kSets; set++) begin
      for (int w = 0; w < Leaf4kWays; w++) begin
        if (!dut.u_lookup.u_leaf.valid_q[set][w] || peek_entry[w][set].func != 7) continue;
        if (!peek_entry[w][set].pointer) continue;
        if (set % 2 == 1) odd++;
        else even++;
        for (int v = 0; v < Leaf4kWays; v++) begin
          if (dut.u_lookup.u_leaf.valid_q[set][v] && peek_entry[v][set].func == 7
              && !peek_entry[v][set].pointer && peek_entry[v][set].vtag == peek_entry[w][set].vtag)
            shared++;
        end
      end
    end
    $display("  16 pointers: %0d in odd sets, %0d in even sets, %0d beside their first leaf", odd,
             even, shared);
    if (odd + even != 16) fail($sformatf("%0d pointers cached", odd + even));
    if (odd == 0 || even == 0) fail("pointers take sets of one parity");
    if (shared != 0) fail($sformatf("%0d pointers share the set of their first leaf", shared));
    forget_answers();
  endtask

  // A leaf used again and again, like a ring page, stays in a set that single-use leaves pass
  // through. Pages k x 129 of the region share one set.
  localparam logic [63:0] RegionHot = 64'h0000_0003_8000_0000;

  task automatic test_reused_kept();
    xlat_rsp_t got;
    int walks;
    set_root(10, new_table());
    for (int k = 0; k <= 12; k++)
      map(10, RegionHot + (64'(k * 129) << 12), 0, leaf_ppn(10, k), 1, 1);
    for (int n = 0; n < 3; n++) lookup(n % 2, 10, RegionHot, 0, got);

    // Pass twelve leaves through the set, using the hot page after every fourth
    for (int k = 1; k <= 12; k++) begin
      lookup(k % 2, 10, RegionHot + (64'(k * 129) << 12), 0, got);
      if (k % 4 == 0) begin
        walks = walk_count;
        lookup(0, 10, RegionHot, 0, got);
        if (walk_count != walks) fail($sformatf("hot page walked again after %0d fills", k));
      end
    end
    forget_answers();
  endtask

  function automatic int assoc_count(bit large_cache, int func);
    int total = 0;
    for (int e = 0; e < LargeEntries; e++) begin
      if (large_cache && dut.u_large.valid_q[e] && dut.u_large.key_q[e].func == func_t'(func))
        total++;
      if (!large_cache && dut.u_upper.valid_q[e] && dut.u_upper.key_q[e].func == func_t'(func))
        total++;
    end
    return total;
  endfunction

  // Cached lookups and owed slots while misses of another function hold every slot
  localparam logic [63:0] RegionBusy = 64'h0000_0003_4000_0000;

  function automatic int slots_held();
    int held = 0;
    for (int s = 0; s < 32; s++) held += int'(dut.u_lookup.slot_state_q[s] != 0);
    return held;
  endfunction

  task automatic test_hit_beside_misses();
    xlat_rsp_t got;
    int start, waited;
    set_root(6, new_table());
    set_root(7, new_table());
    for (int g = 0; g < 96; g++) map(6, RegionBusy + (64'(8 * g) << 12), 0, leaf_ppn(6, g), 1, 1);
    for (int g = 0; g < 2; g++) map(7, RegionBusy + (64'(8 * g) << 12), 0, leaf_ppn(7, g), 1, 1);
    lookup(0, 2, Region4K, 0, got);

    // Fill the slots with slow misses of function 6
    walk_latency_min = 4000;
    walk_latency_max = 4000;
    for (int g = 0; g < 48; g++) void'(send(1, 6, RegionBusy + (64'(8 * g) << 12), 0));
    repeat (300) @(negedge clk);
    $display("  %0d slots held by misses of function 6", slots_held());
    if (slots_held() < 31) fail($sformatf("misses hold only %0d slots", slots_held()));

    // Look up a cached leaf of function 2
    start = cycle;
    lookup(0, 2, Region4K, 0, got);
    waited = cycle - start;
    $display("  cached lookup answered after %0d cycles", waited);
    if (waited > 40) fail($sformatf("cached lookup waited %0d cycles", waited));
    wait_idle();
    $display("  every miss of function 6 answered by cycle %0d", cycle);

    // Drop the retried misses of function 6, which leaves it owed a slot it never takes
    walk_latency_min = 1000;
    walk_latency_max = 1000;
    auto_retry = 1'b0;
    for (int g = 48; g < 96; g++) void'(send(1, 6, RegionBusy + (64'(8 * g) << 12), 0));
    repeat (300) @(negedge clk);
    auto_retry = 1'b1;

    // Miss twice on function 7, the second time after it was given an owed slot
    for (int g = 0; g < 2; g++) begin
      start = cycle;
      lookup(0, 7, RegionBusy + (64'(8 * g) << 12), 0, got);
      $display("  miss %0d of function 7 answered after %0d cycles", g, cycle - start);
      if (got.retry || got.fault != XF_NONE) fail("miss of function 7 not translated");
    end
    walk_latency_min = 2;
    walk_latency_max = 40;
    wait_idle();
    forget_answers();
  endtask

  task automatic test_caps();
    logic [63:0] word;
    int leaf_peak, large_peak, upper_peak;
    reg_read(MgInvCmd, word);
    invalidate(INV_FUNC, 2, 0, 1);
    wait_count(status_count(word) + 1);
    set_ctrl(2, 0, 4, 1, 1);
    leaf_peak  = 0;
    large_peak = 0;
    upper_peak = 0;
    fork
      random_traffic(1500, 2);
      forever begin
        @(negedge clk);
        leaf_peak = leaf_peak > int'(dut.u_lookup.u_leaf.count_q[2]) ? leaf_peak
                  : int'(dut.u_lookup.u_leaf.count_q[2]);
        large_peak = large_peak > assoc_count(1, 2) ? large_peak : assoc_count(1, 2);
        upper_peak = upper_peak > assoc_count(0, 2) ? upper_peak : assoc_count(0, 2);
      end
    join_any
    disable fork;
    $display("  peak occupancy of function 2: %0d leaves, %0d large, %0d upper", leaf_peak,
             large_peak, upper_peak);
    if (leaf_peak != 4) fail("4 KiB cap not reached or exceeded");
    if (large_peak != 1) fail("large-leaf cap not reached or exceeded");
    if (upper_peak != 1) fail("upper-level cap not reached or exceeded");
    set_ctrl(2, 0, 0, 0, 0);
  endtask

  task automatic test_range();
    xlat_rsp_t got;
    expect_t moved;
    logic [63:0] word;
    logic [7:0] count;
    logic [63:0] page;
    logic old_epoch;
    int walks;
    page = Region4K + 64'h2_0000;
    reg_read(MgInvCmd, word);
    count = status_count(word);
    lookup(0, 1, page, 0, got);
    check_model = 1'b0;
    map(1, page, 0, 40'h7_7777, 1, 1);
    lookup(0, 1, page, 0, got);
    if (got.leaf.pa_page == 52'h7_7777) fail("changed leaf seen before invalidation");
    lookup(0, 2, page, 0, got);
    old_epoch = epoch[1];
    invalidate(INV_RANGE, 1, page, 1);
    wait_count(count + 1);
    if (epoch[1] == old_epoch) fail("epoch did not flip");
    lookup(0, 1, page, 0, got);
    if (got.leaf.pa_page != 52'h7_7777) fail("range invalidation left the old leaf");
    walks = walk_count;
    lookup(1, 2, page, 0, got);
    if (walk_count != walks) fail("range invalidation touched another function");

    // Change a 2 MiB leaf and invalidate one page inside it
    lookup(0, 1, Region2M + 64'h40_1000, 0, got);
    map(1, Region2M + 64'h40_0000, 1, 40'h9_0200, 1, 1);
    invalidate(INV_RANGE, 1, Region2M + 64'h40_3000, 1);
    wait_count(count + 2);
    lookup(0, 1, Region2M + 64'h40_1000, 0, got);
    if (got.leaf.pa_page != 52'h9_0200) fail("range left a large leaf");

    // Move a whole bottom table and invalidate one page of it outside the cached group
    invalidate(INV_FUNC, 1, 0, 1);
    wait_count(count + 3);
    lookup(0, 1, Region4K + 64'h1_0000, 0, got);
    // Let the group fills land, because the invalidation would drop the pointer
    repeat (100) @(negedge clk);
    swap_bottom(1, Region4K, 40'h20_0000);
    invalidate(INV_RANGE, 1, Region4K + 64'h4_0000, 1);
    wait_count(count + 4);
    lookup(0, 1, Region4K + 64'h4_0000, 0, got);
    moved = translate(1, Region4K + 64'h4_0000, 0);
    if (got.leaf.pa_page != moved.pa_page) fail("range left the table pointer of its region");
    invalidate(INV_FUNC, 1, 0, 1);
    wait_count(count + 5);
    check_model = 1'b1;
    forget_answers();
  endtask

  task automatic test_function_all();
    xlat_rsp_t got;
    logic [63:0] word;
    logic [7:0] count;
    int events;
    reg_read(MgInvCmd, word);
    count  = status_count(word);
    events = 0;
    random_traffic(300, 2);
    map(2, Region4K + 64'h3000, 0, 40'h6_6666, 1, 1);
    map(2, Region1G, 2, 40'hc << 18, 1, 1);
    invalidate(INV_FUNC, 2, 0, 1);
    fork
      begin
        repeat (400) begin
          @(negedge clk);
          if (inv_event) events++;
        end
      end
    join_none
    wait_count(count + 1);
    random_traffic(300, 2);
    map(1, Region4K + 64'h3000, 0, 40'h5_5555, 1, 1);
    map(5, Region4K + 64'h1000, 0, 40'h5_5556, 1, 0);
    invalidate(INV_ALL, 0, 0, 1);
    wait_count(count + 2);
    random_traffic(600);
    wait fork;
    if (events != 1) fail($sformatf("%0d completion events for one command", events));
    lookup(0, 2, Region4K + 64'h3000, 0, got);
    if (got.leaf.pa_page != 52'h6_6666) fail("function invalidation missed");
  endtask

  task automatic test_drain();
    int marks;
    logic [2:0] done_mask;
    logic [63:0] word;
    logic [7:0] count;
    logic old_epoch;
    int start;
    reg_read(MgInvCmd, word);
    count = status_count(word);
    @(negedge clk);
    old_busy[1] = 1'b1;
    old_epoch   = epoch[1];
    invalidate(INV_FUNC, 1, 0, 1);
    repeat (300) @(negedge clk);
    reg_read(MgInvCmd, word);
    if (status_count(word) != count) fail("completed while a request of the old epoch was held");
    if (epoch[1] == old_epoch) fail("front half did not run");

    // A teardown of another function finishes while function 1 drains
    inv_req[2] = 1'b1;
    start = cycle;
    while (!inv_done[2]) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        fail("teardown invalidation of function 2 waited for function 1");
        break;
      end
    end
    inv_req[2] = 1'b0;

    // Fill the command queue behind the draining function
    for (int i = 0; i < InvQueueDepth + 1; i++) invalidate(INV_FUNC, 1, 0, 1);
    reg_read(MgInvCmd, word);
    if (word[35:32] != 0 || !word[48]) fail($sformatf("full queue status %h", word));
    reg_write(MgInvCmd, 64'h1_0000_0000_0000, 8'h40);
    reg_read(MgInvCmd, word);
    if (word[48]) fail("overflow did not clear");
    @(negedge clk);
    old_busy[1] = 1'b0;
    wait_count(count + 1 + 8'(InvQueueDepth));
    random_traffic(300, 1);

    // Teardowns of several functions share one sweep
    marks = 0;
    @(negedge clk);
    inv_req[5:3] = 3'b111;
    done_mask = '0;
    start = cycle;
    while (done_mask != 3'b111 && cycle - start < 2000) begin
      @(negedge clk);
      if (dut.mark) marks++;
      done_mask |= inv_done[5:3];
    end
    inv_req[5:3] = '0;
    if (done_mask != 3'b111) fail("teardown of functions 3 to 5 not done");
    if (marks != 1) fail($sformatf("%0d passes for three teardowns", marks));
  endtask

  task automatic test_race();
    xlat_rsp_t got;
    logic [63:0] word;
    logic [7:0] count;
    logic [63:0] page;
    int id;
    page = RegionUnmapped + 64'h1000_0000;
    map(1, page, 0, 40'h3_3333, 1, 1);
    map(1, page + 64'h1_0000, 0, 40'h3_3334, 1, 1);
    lookup(0, 1, page + 64'h1_0000, 0, got);
    reg_read(MgInvCmd, word);
    count = status_count(word);
    walk_latency_min = 300;
    walk_latency_max = 300;
    auto_retry = 1'b0;
    check_model = 1'b0;
    id = send(0, 1, page, 0);
    watched[0][id] = 1'b1;
    repeat (20) @(negedge clk);
    map(1, page, 0, 40'h4_4444, 1, 1);
    invalidate(INV_RANGE, 1, page, 1);
    while (!answers[0].exists(id)) @(negedge clk);
    got = answers[0][id];
    if (!got.retry) fail("walk raced by invalidation was answered");
    walk_latency_min = 2;
    walk_latency_max = 40;
    wait_count(count + 1);
    lookup(0, 1, page, 0, got);
    if (got.retry || got.leaf.pa_page != 52'h4_4444) fail("stale walk filled the cache");
    auto_retry  = 1'b1;
    check_model = 1'b1;
    forget_answers();
  endtask

  task automatic test_reset();
    xlat_rsp_t got;
    int retries_before;
    fork
      random_traffic(400);
      begin
        repeat (300) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    for (int c = 0; c < NumXlatClient; c++) begin
      send_q[c].delete();
      outstanding[c].delete();
      answers[c].delete();
      watched[c].delete();
      in_use[c].delete();
    end
    repeat (4) @(negedge clk);
    for (int f = 0; f < NumFunc; f++) begin
      roots[f]  = '0;
      bypass[f] = 1'b0;
    end
    retries_before = retries;
    rst_n = 1'b1;
    void'(send(0, 1, Region4K, 0));
    while (!init_done) @(negedge clk);
    wait_idle();
    if (retries != retries_before) fail("retry after reset");
    set_ctrl(3, 1, 0, 0, 0);
    lookup(1, 3, 64'h1234_5000, 1, got);
    forget_answers();
  endtask

  // Invalidate at random while every client looks up; the tables do not change, so every
  // answer must still match the model
  task automatic test_traffic_invalidation();
    logic [63:0] word;
    logic [ 7:0] count;
    int commands, requests, done_seen, retries_before, events;
    bit stop, counting;
    reg_read(MgInvCmd, word);
    count = status_count(word);
    commands = 0;
    requests = 0;
    done_seen = 0;
    events = 0;
    retries_before = retries;
    stop = 1'b0;

    // Count completion events until every command is done
    counting = 1'b1;
    fork
      while (counting) begin
        @(negedge clk);
        if (inv_event) events++;
      end
    join_none
    fork
      begin
        random_traffic(2500);
        stop = 1'b1;
      end
      while (!stop) begin
        int pick;
        repeat ($urandom_range(300, 20)) @(negedge clk);
        pick = $urandom_range(9);
        reg_read(MgInvCmd, word);
        if (word[35:32] == 0) begin
          old_busy = '0;
        end else if (pick < 4) begin
          invalidate(INV_RANGE, pick % 2 + 1, Region4K + (64'($urandom_range(127)) << 12),
                     $urandom_range(200, 1));
          commands++;
        end else if (pick < 6) begin
          invalidate(INV_FUNC, 5, 0, 1);
          commands++;
        end else if (pick == 6) begin
          invalidate(INV_ALL, 0, 0, 1);
          commands++;
        end else if (pick == 7 && !inv_req[2]) begin
          inv_req[2] = 1'b1;
          requests++;
        end else begin
          old_busy[$urandom_range(2)] = $urandom_range(1);
        end
      end
      begin
        int quiet = 0;
        while (quiet < 2000) begin
          @(negedge clk);
          if (stop) begin
            old_busy = '0;
            quiet++;
          end
          if (inv_done[2]) begin
            if (!inv_req[2]) fail("teardown done without a request");
            inv_req[2] = 1'b0;
            done_seen++;
          end
        end
      end
    join
    wait_count(count + 8'(commands));
    repeat (8) @(negedge clk);
    counting = 1'b0;
    if (inv_req[2]) begin
      fail("teardown request not answered");
      inv_req[2] = 1'b0;
    end
    if (done_seen != requests) fail($sformatf("%0d teardowns, %0d done", requests, done_seen));
    if (events != commands) fail($sformatf("%0d completion events for %0d commands", events, commands));
    $display("  %0d commands, %0d teardowns, %0d events, %0d retries", commands, requests, events,
             retries - retries_before);
  endtask

  typedef struct {
    int func;
    logic [51:0] page;
    logic [51:0] ppn;
  } hold_t;

  // Accept the old leaves before the tables change
  function automatic void allow_holds(hold_t list[$]);
    foreach (list[i]) begin
      logic [115:0] key;
      key = {8'(list[i].func), list[i].page, list[i].ppn};
      allowed_old[key] = allowed_old.exists(key) ? allowed_old[key] + 1 : 1;
    end
  endfunction

  // Change leaves and whole bottom tables under traffic, each change followed by a range
  // invalidation; an old leaf is accepted only until its command is seen complete
  task automatic test_remap_traffic();
    hold_t holds[int][$];
    logic [63:0] word;
    logic [7:0] last_count, step;
    int issued, completed, changes;
    bit stop;
    logic [39:0] delta;
    reg_read(MgInvCmd, word);
    last_count = status_count(word);
    issued = 0;
    completed = 0;
    changes = 0;
    delta = 40'h10_0000;
    stop = 1'b0;
    old_answers = 0;
    trace_on = 1'b1;
    fork
      begin
        random_traffic(3000);
        stop = 1'b1;
      end
      while (!stop) begin
        int func;
        repeat ($urandom_range(300, 60)) @(negedge clk);
        reg_read(MgInvCmd, word);
        if (word[35:32] == 0) continue;
        func = $urandom_range(2, 1);
        issued++;
        changes++;
        if ($urandom_range(3) == 0) begin
          for (int p = 0; p < 128; p++) begin
            expect_t old;
            old = translate(func, Region4K + (64'(p) << 12), 0);
            if (old.fault == XF_NONE || old.fault == XF_PERMISSION) begin
              holds[issued].push_back('{func, old.va_page, old.pa_page});
            end
          end
          allow_holds(holds[issued]);
          swap_bottom(func, Region4K, delta);
          trace.push_back($sformatf("%0d tb swap f%0d command %0d", cycle, func, issued));
          delta = delta + 40'h1000;
          invalidate(INV_RANGE, func, Region4K, 512);
        end else begin
          logic [63:0] iova;
          expect_t old;
          iova = Region4K + (64'($urandom_range(127)) << 12);
          old  = translate(func, iova, 0);
          if (old.fault == XF_NONE || old.fault == XF_PERMISSION) begin
            holds[issued].push_back('{func, old.va_page, old.pa_page});
            allow_holds(holds[issued]);
            map(func, iova, 0, old.pa_page[39:0] + delta, old.read, old.write);
            trace.push_back($sformatf(
                            "%0d tb remap f%0d page %h from %h to %h command %0d",
                            cycle,
                            func,
                            iova[38:12],
                            old.pa_page,
                            old.pa_page[39:0] + delta,
                            issued
                            ));
            delta = delta + 40'h1000;
          end
          invalidate(INV_RANGE, func, iova, 1);
        end
      end
      while (!stop || completed < issued) begin
        logic [7:0] count;
        repeat (16) @(negedge clk);
        reg_read(MgInvCmd, word);
        count = status_count(word);
        step = count - last_count;
        last_count = count;
        for (int n = completed + 1; n <= completed + int'(step); n++) begin
          if (!holds.exists(n)) continue;
          foreach (holds[n][i]) begin
            logic [115:0] key;
            key = {8'(holds[n][i].func), holds[n][i].page, holds[n][i].ppn};
            allowed_old[key]--;
            if (allowed_old[key] == 0) allowed_old.delete(key);
          end
          holds.delete(n);
          trace.push_back($sformatf("%0d tb release command %0d", cycle, n));
        end
        completed += int'(step);
      end
    join
    random_traffic(600);
    trace_on = 1'b0;
    if (errors != 0) dump_trace();
    $display("  %0d changes, %0d answers with a leaf still being invalidated", changes,
             old_answers);
  endtask

  task automatic restore_tables();
    for (int f = 1; f <= 2; f++) set_root(f, roots_saved[f]);
    set_root(5, roots_saved[5]);
  endtask

  logic [39:0] roots_saved[NumFunc];

  // Sequential copies of many functions, two each, every copy asking for its next page once
  // the last one is answered, as a copy context does. Table reads answer after 600 cycles.
  localparam logic [63:0] RegionStream = 64'h0000_0002_0000_0000;

  task automatic test_streams();
    int first_func = 8;
    int pages = 40;
    int streams = 2 * (NumFunc - first_func);
    int finished = 0;
    int reads_before, starts_before, bottom_before, saved_min, saved_max;
    for (int f = first_func; f < NumFunc; f++) begin
      set_root(f, new_table());
      for (int p = 0; p < pages; p++) begin
        map(f, RegionStream + (64'(p) << 12), 0, (40'(f) << 20) | 40'(p), 1, 1);
        map(f, RegionStream + 64'h40_0000 + (64'(p) << 12), 0, (40'(f) << 20) | 40'(p + 1024), 1,
            1);
      end
    end
    saved_min = walk_latency_min;
    saved_max = walk_latency_max;
    walk_latency_min = 600;
    walk_latency_max = 600;
    reads_before = walk_count;
    starts_before = walk_starts;
    bottom_before = bottom_starts;
    turn_waits = 0;
    turn_wait_longest = 0;
    turn_ahead_most = 0;

    // Run every copy in its own process
    for (int f = first_func; f < NumFunc; f++) begin
      for (int half = 0; half < 2; half++) begin
        fork
          automatic int func = f;
          automatic int client = half;
          automatic logic [63:0] base = RegionStream + (half == 1 ? 64'h40_0000 : 64'h0);
          begin
            for (int p = 0; p < pages; p++) begin
              xlat_rsp_t got;
              lookup(client, func, base + (64'(p) << 12), client == 1, got);
              if (got.fault != XF_NONE) fail($sformatf("stream f%0d page %0d faulted", func, p));
              repeat ($urandom_range(3000)) @(negedge clk);
            end
            finished++;
          end
        join_none
      end
    end
    while (finished < streams) @(negedge clk);
    $display("  %0d copies of %0d pages: %0d table reads, %0.3f a page", streams, pages,
             walk_count - reads_before, real'(walk_count - reads_before) / real'(streams * pages));
    $display("  %0d walks, %0d of them from a cached bottom table", walk_starts - starts_before,
             bottom_starts - bottom_before);
    $display("  %0d walker turns, longest wait %0d cycles, at most %0d walks of one other flow",
             turn_waits, turn_wait_longest, turn_ahead_most);
    if (turn_waits == 0) fail("no function waited for a walker turn");
    walk_latency_min = saved_min;
    walk_latency_max = saved_max;
  endtask

  // Copies on every function, a read copy on the first half of the pages and a write copy on the
  // second, each lookup on a block 16 KiB from the last
  bit copies_stop;
  int copies_finished;

  task automatic start_paired_copies(int first_func, int funcs, int pages, logic [63:0] region);
    copies_stop = 1'b0;
    copies_finished = 0;
    for (int f = first_func; f < first_func + funcs; f++) begin
      for (int half = 0; half < 2; half++) begin
        fork
          automatic int func = f;
          automatic int client = half;
          begin
            for (int p = client * pages; p < (client + 1) * pages && !copies_stop; p++) begin
              xlat_rsp_t got;
              lookup(client, func, region + (64'(4 * p) << 12), client == 1, got);
              if (got.fault != XF_NONE) fail($sformatf("copy f%0d page %0d faulted", func, p));
              repeat ($urandom_range(200)) @(negedge clk);
            end
            copies_finished++;
          end
        join_none
      end
    end
  endtask

  // Stop the copies after their current lookups
  task automatic stop_paired_copies(int funcs);
    copies_stop = 1'b1;
    while (copies_finished < 2 * funcs) @(negedge clk);
  endtask

  // Misses of sixteen functions with weights 1 to 8, two copies each, on blocks 16 KiB apart so
  // every lookup needs a walk of its own. The shared walkers are saturated, and each function's
  // walks must follow its weight.
  localparam logic [63:0] RegionWeighted = 64'h0000_0003_0000_0000;
  localparam int WeightedWarmup = 20_000;
  localparam int WeightedSpan = 120_000;
  localparam real WeightedTolerance = 0.15;

  bit weighted_counting = 1'b0;
  int weighted_walks[NumFunc];

  always @(posedge clk) begin
    if (rst_n && weighted_counting && dut.u_lookup.charge)
      weighted_walks[dut.u_lookup.p3_q.func]++;
  end

  task automatic test_weighted_turns();
    int first_func = 16;
    int funcs = 16;
    int pages = 128;
    int weight_sum = 0;
    int total = 0;
    int saved_min, saved_max;
    real worst = 0.0;
    int worst_func = 0;
    for (int f = first_func; f < first_func + funcs; f++) begin
      weight[f] = 8'(1 + f % 8);
      weight_sum += 1 + f % 8;
      set_root(f, new_table());
      for (int p = 0; p < 2 * pages; p++) begin
        map(f, RegionWeighted + (64'(4 * p) << 12), 0, (40'(f) << 20) | 40'(p), 1, 1);
      end
    end
    for (int f = 0; f < NumFunc; f++) weighted_walks[f] = 0;
    saved_min = walk_latency_min;
    saved_max = walk_latency_max;
    walk_latency_min = 600;
    walk_latency_max = 600;
    turn_waits = 0;
    turn_wait_longest = 0;
    turn_ahead_most = 0;

    start_paired_copies(first_func, funcs, pages, RegionWeighted);
    repeat (WeightedWarmup) @(negedge clk);
    weighted_counting = 1'b1;
    repeat (WeightedSpan) @(negedge clk);
    weighted_counting = 1'b0;
    stop_paired_copies(funcs);

    // Compare each function's walks with its weighted share
    for (int f = first_func; f < first_func + funcs; f++) total += weighted_walks[f];
    for (int w = 1; w <= 8; w++) begin
      real sum = 0.0;
      for (int f = first_func; f < first_func + funcs; f++) begin
        real ratio;
        if (1 + f % 8 != w) continue;
        ratio = real'(weighted_walks[f]) * real'(weight_sum) / (real'(total) * real'(w));
        sum += ratio;
        if ((ratio > 1.0 ? ratio - 1.0 : 1.0 - ratio) > worst) begin
          worst = ratio > 1.0 ? ratio - 1.0 : 1.0 - ratio;
          worst_func = f;
        end
      end
      $display("  weight %0d: %0.3f of the weighted share of walks on average", w,
               sum / real'(funcs / 8));
    end
    $display("  %0d walks in %0d cycles, worst f%0d at %0.1f%% off its share", total,
             WeightedSpan, worst_func, 100.0 * worst);
    $display("  %0d walker turns, longest wait %0d cycles, at most %0d walks of one other flow",
             turn_waits, turn_wait_longest, turn_ahead_most);
    if (worst > WeightedTolerance)
      fail($sformatf("f%0d is %0.1f%% off its share of walks", worst_func, 100.0 * worst));
    for (int f = first_func; f < first_func + funcs; f++) weight[f] = 8'd1;
    walk_latency_min = saved_min;
    walk_latency_max = saved_max;
    wait_idle();
  endtask

  // Reads and writes of sixteen functions at equal weight, every lookup on a block of its own, so
  // every flow waits for walks. Equal tags must alternate the directions, because serving every
  // waiting flow of one direction before the other stalls all copies of that direction together.
  localparam logic [63:0] RegionTurns = 64'h0000_0005_0000_0000;
  localparam int TurnsWarmup = 20_000;
  localparam int TurnsSpan = 60_000;
  localparam int TurnsRunLimit = 6;

  bit turns_counting = 1'b0;
  int turns_run = 0;
  int turns_run_longest = 0;
  int turns_runs = 0;
  int turns_walks = 0;
  logic turns_last_write;

  always @(posedge clk) begin
    if (rst_n && turns_counting && dut.u_lookup.charge) begin
      if (turns_walks > 0 && dut.u_lookup.p3_q.write == turns_last_write) begin
        turns_run++;
      end else begin
        turns_run = 1;
        turns_runs++;
      end
      if (turns_run > turns_run_longest) turns_run_longest = turns_run;
      turns_last_write = dut.u_lookup.p3_q.write;
      turns_walks++;
    end
  end

  task automatic test_direction_turns();
    int first_func = 32;
    int funcs = 16;
    int pages = 96;
    int saved_min, saved_max;
    for (int f = first_func; f < first_func + funcs; f++) begin
      set_root(f, new_table());
      for (int p = 0; p < 2 * pages; p++) begin
        map(f, RegionTurns + (64'(4 * p) << 12), 0, (40'(f) << 20) | 40'(p), 1, 1);
      end
    end
    saved_min = walk_latency_min;
    saved_max = walk_latency_max;
    walk_latency_min = 600;
    walk_latency_max = 600;

    start_paired_copies(first_func, funcs, pages, RegionTurns);
    repeat (TurnsWarmup) @(negedge clk);
    turns_counting = 1'b1;
    repeat (TurnsSpan) @(negedge clk);
    turns_counting = 1'b0;
    stop_paired_copies(funcs);

    // Compare the longest run of walks in one direction with the limit
    $display("  %0d walks in %0d runs of one direction, longest %0d", turns_walks, turns_runs,
             turns_run_longest);
    if (turns_walks == 0) fail("no walks started");
    if (turns_run_longest > TurnsRunLimit)
      fail($sformatf("%0d walks in a row went to one direction", turns_run_longest));
    walk_latency_min = saved_min;
    walk_latency_max = saved_max;
    wait_idle();
  endtask

  // Layouts a power of two apart, with every function on six pages of its own window
  localparam logic [63:0] RegionStride = 64'h0000_0004_0000_0000;

  task automatic test_stride_sets();
    xlat_rsp_t got;
    logic [63:0] word;
    logic [7:0] count;
    int walks;

    // Check that each stride gives every function its own leaf and pointer set
    for (int shift = 0; shift <= bsp_xlat_pkg::PageW; shift++) begin
      bit leaf_taken[Leaf4kSets];
      bit pointer_taken[Leaf4kSets];
      int clashes = 0;
      for (int f = 0; f < NumFunc; f++) begin
        bsp_xlat_pkg::set_t leaf =
            bsp_xlat_pkg::leaf_set(func_t'(f), bsp_xlat_pkg::page_t'(64'(f) << shift));
        bsp_xlat_pkg::set_t pointer =
            bsp_xlat_pkg::pointer_set(func_t'(f), bsp_xlat_pkg::RegionW'(64'(f) << shift));
        if (leaf_taken[leaf]) clashes++;
        if (shift <= bsp_xlat_pkg::RegionW && pointer_taken[pointer]) clashes++;
        leaf_taken[leaf] = 1'b1;
        pointer_taken[pointer] = 1'b1;
      end
      if (clashes != 0) fail($sformatf("stride 2^%0d pages: %0d functions share a set", shift,
                                       clashes));
    end

    // Start from an empty cache
    reg_read(MgInvCmd, word);
    count = status_count(word);
    invalidate(INV_ALL, 0, 0, 1);
    wait_count(count + 1);

    // Map six pages per function at a 1 MiB stride and use each once
    for (int f = 0; f < NumFunc; f++) begin
      set_root(f, new_table());
      for (int p = 0; p < 6; p++) begin
        map(f, RegionStride + (64'(f) << 20) + (64'(p) << 12), 0, leaf_ppn(f, p + 100), 1, 1);
      end
    end
    for (int f = 0; f < NumFunc; f++) begin
      for (int p = 0; p < 6; p++) begin
        lookup(p % 2, f, RegionStride + (64'(f) << 20) + (64'(p) << 12), 0, got);
        if (got.fault != XF_NONE) fail($sformatf("f%0d page %0d faulted", f, p));
      end
    end
    wait_idle();

    // Look every page up again without a table read
    walks = walk_count;
    for (int f = 0; f < NumFunc; f++) begin
      for (int p = 0; p < 6; p++) begin
        lookup(p % 2, f, RegionStride + (64'(f) << 20) + (64'(p) << 12), 0, got);
      end
    end
    $display("  %0d functions at a 1 MiB stride: %0d table reads on the second pass", NumFunc,
             walk_count - walks);
    if (walk_count != walks) fail($sformatf("%0d leaves replaced", walk_count - walks));
    forget_answers();
  endtask

  // Run every test
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 20261;
    void'($urandom(seed));
    $display("xlat: seed %0d", seed);
    reg_valid = 1'b0;
    reg_req   = '0;
    inv_req   = '0;
    old_busy  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    $display("xlat: init done at cycle %0d", cycle);

    $display("xlat: registers");
    test_registers();
    finish_test("registers");

    build_tables();
    $display("xlat: tables built, %0d pool addresses", pool_iova.size());

    $display("xlat: bypass");
    test_bypass();
    finish_test("bypass");

    $display("xlat: faults");
    test_faults();
    finish_test("faults");

    $display("xlat: cache reuse");
    test_cache_reuse();
    finish_test("cache_reuse");

    $display("xlat: fills meeting in the pipeline");
    test_fill_hazard();
    finish_test("fill_hazard");

    $display("xlat: random lookups");
    test_random();
    finish_test("random");

    $display("xlat: slow walks");
    test_slow_walks();
    finish_test("slow_walks");

    $display("xlat: pointer sets");
    test_pointer_sets();
    finish_test("pointer_sets");

    $display("xlat: leaves used again kept");
    test_reused_kept();
    finish_test("reused_kept");

    $display("xlat: cached lookup beside misses");
    test_hit_beside_misses();
    finish_test("hit_beside_misses");

    $display("xlat: occupancy caps");
    test_caps();
    finish_test("caps");

    $display("xlat: range invalidation");
    test_range();
    finish_test("inv_range");

    $display("xlat: function and global invalidation");
    test_function_all();
    finish_test("inv_function_all");

    $display("xlat: drain barrier and command queue");
    test_drain();
    finish_test("inv_drain");

    $display("xlat: walk raced by invalidation");
    test_race();
    finish_test("inv_race");

    $display("xlat: invalidation under traffic");
    test_traffic_invalidation();
    finish_test("inv_traffic");

    $display("xlat: table changes under traffic");
    test_remap_traffic();
    finish_test("remap_traffic");

    for (int f = 0; f < NumFunc; f++) roots_saved[f] = roots[f];
    $display("xlat: reset under traffic");
    test_reset();
    restore_tables();
    random_traffic(600);
    finish_test("reset");

    $display("xlat: sequential copies of many functions");
    test_streams();
    finish_test("streams");

    $display("xlat: sets of strided layouts");
    test_stride_sets();
    finish_test("stride_sets");

    $display("xlat: walker turns by weight");
    test_weighted_turns();
    finish_test("weighted_turns");

    $display("xlat: walker turns across directions");
    test_direction_turns();
    finish_test("direction_turns");

    if (fault_events != fault_responses) begin
      $display("FAIL fault_events: %0d events for %0d faulting responses", fault_events,
               fault_responses);
      failed++;
    end else begin
      $display("PASS fault_events");
      passed++;
    end
    $display("xlat: %0d responses, %0d retries (%0d for lack of a slot), %0d faults", responses,
             retries, slot_retries, fault_responses);
    $display("xlat: hits %0d in 4 KiB, %0d in large; %0d merged, %0d waited, %0d replayed",
             hits_leaf, hits_large, merges, waits, replays);
    $display("xlat: %0d walks started below the top, %0d leaf fills", upper_starts, leaf_fills);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(4 * 1000 * 1000);
    $display("FAIL watchdog: run did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
