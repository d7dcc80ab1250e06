// Completion unit testbench

module tb_cpl;

  import bsp_pkg::*;

  localparam time ClkPeriod = 2ns;

  // Function, walker and fetch numbers fold into the reduced-size build
  localparam int FetchIds = (NumFetchTag < 16) ? NumFetchTag : 16;
  localparam int WalkUr = 3 % NumWalker;
  localparam int WalkTimeout = 5 % NumWalker;
  localparam int FetchPoison = 7 % NumFetchTag;
  localparam int FetchTimeout = 9 % NumFetchTag;
  localparam int WalkCrs = (WalkUr + 1) % NumWalker;
  localparam int FetchCrs = (FetchPoison + 1) % NumFetchTag;

  function automatic int fn(int f);
    return f % NumFunc;
  endfunction

  // Kinds of completion the host model sends
  typedef enum int {
    SEND_NORMAL,
    SEND_POISON_FIRST,
    SEND_POISON_LAST,
    SEND_UR,
    SEND_CA,
    SEND_CRS,
    SEND_NONE
  } send_e;

  typedef struct {
    int tag;
    int func;
    int status;
    bit poison;
    bit has_data;
    longint addr;
    int bytes;
    int byte_count;
  } tlp_t;

  typedef struct {
    tag_class_e tclass;
    int func;
    int qnum;
    int owner;
    longint host;
    longint dev_off;
    int len;
    int epoch;
    status_e outcome;
  } req_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic init_done_o;
  logic reg_valid_i;
  reg_req_t reg_req_i;
  logic reg_ack_o;
  reg_rsp_t reg_rsp_o;
  func_mask_t func_teardown_i, func_teardown_start_i, teardown_req;
  aperture_t [NumFunc-1:0] aperture_i;
  func_mask_t epoch_i;
  logic rc_valid_i, rc_ready_o, rc_sop_i, rc_eop_i;
  hdr_t   rc_hdr_i;
  func_t  rc_func_i;
  lanes_t rc_dw_en_i;
  data_t  rc_data_i;
  logic fetch_tag_valid_o, data_tag_valid_o;
  tag_t fetch_tag_o, data_tag_o;
  logic rd_issue_valid_i;
  rd_issue_t rd_issue_i;
  logic [1:0] release_valid_o;
  quota_release_t [1:0] release_o;
  logic walk_cpl_valid_o;
  walk_cpl_t walk_cpl_o;
  logic fetch_cpl_valid_o;
  fetch_cpl_t fetch_cpl_o;
  logic h2d_done_valid_o;
  req_done_t h2d_done_o;
  logic h2d_fail_valid_o;
  qid_t h2d_fail_queue_o;
  status_e h2d_fail_status_o;
  logic axi_awvalid_o, axi_awready_i;
  logic [AxiIdW-1:0] axi_awid_o;
  dev_addr_t axi_awaddr_o;
  logic [7:0] axi_awlen_o;
  logic [2:0] axi_awsize_o;
  logic [1:0] axi_awburst_o;
  logic axi_wvalid_o, axi_wready_i;
  data_t axi_wdata_o;
  strb_t axi_wstrb_o;
  logic  axi_wlast_o;
  logic axi_bvalid_i, axi_bready_o;
  logic [AxiIdW-1:0] axi_bid_i;
  logic [1:0] axi_bresp_i;
  func_mask_t old_busy_o, func_busy_o;
  logic   [1:0] fault_valid_o;
  fault_t [1:0] fault_o;

  bsp_cpl dut (.*);

  always #(ClkPeriod / 2) clk_i = ~clk_i;

  // Register teardown requests as bsp_func does, with the start shown in the cycle before
  always @(posedge clk_i) func_teardown_i <= teardown_req;
  assign func_teardown_start_i = teardown_req & ~func_teardown_i;

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("  ERROR %0t: %s", $time, msg);
  endfunction

  task automatic check(string name, bit ok);
    if (ok && errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // Host memory contents
  function automatic logic [7:0] host_byte(longint addr);
    longint mix;
    mix = addr * 131 ^ (addr >> 7) ^ (addr >> 13) ^ 64'h5a;
    return mix[7:0];
  endfunction

  // Reset in traffic abandons whatever the models were doing
  bit flush = 1'b0;

  // Knobs
  int rc_gap_pct = 6;
  int split_any_pct = 30;
  int aw_ready_pct = 100;
  int aw_grants = -1;
  int w_ready_pct = 100;
  int b_delay_max = 0;
  longint axi_error_lo = -1;
  longint axi_error_hi = -1;

  // Bookkeeping
  req_t reqs[int];
  tlp_t tlp_queue[int][$];
  int send_tags[$];
  logic [7:0] allowed[longint];
  bit written[longint];
  status_e slot_expect[int];
  bit slot_busy[int];
  int slot_func[int];
  longint slot_dev_lo[int];
  int slot_len[int];
  int done_count = 0;
  bit slot_either[int];
  int teardown_drops = 0;
  int fault_count[16];
  int unexpected_func[$];
  longint aperture_addr[$];
  int lines_out = 0;
  int tags_out[NumFunc];
  int lines_issued[NumFunc];
  int lines_released[NumFunc];
  int tags_released[NumFunc];
  longint dev_next = 64'h1000;
  int aw_presented[NumFunc];
  int next_slot = 0;
  int w_beats = 0;
  int zero_beats = 0;
  longint dropped_lo[$];
  int dropped_len[$];
  int fetch_seen[int][$];
  bit walk_done[int];
  bit walk_err[int];
  bit fetch_done[int];
  bit fetch_err[int];
  status_e fetch_status[int];
  time slot_issued_at[int];
  time notice_at[int];
  int notice_count = 0;

  // Answer timed-out reads once their tags are in quarantine
  int late_pending[$];
  int late_sent = 0;

  always @(posedge clk_i) begin
    for (int i = late_pending.size() - 1; i >= 0; i--) begin
      int tag;
      tag = late_pending[i];
      if (dut.u_tags.flags_q[tag].quar) begin
        plan_completions(tag, reqs[tag], SEND_NORMAL);
        late_sent += tlp_queue[tag].size();
        late_pending.delete(i);
      end
    end
  end

  // Count sweep stalls to show the conflict paths run
  int sweep_holds = 0;
  always @(posedge clk_i) if (rst_ni && dut.u_sweep.hold) sweep_holds++;

  // Fault and release monitors
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < 2; p++) begin
        if (fault_valid_o[p]) fault_count[fault_o[p].kind]++;
        if (fault_valid_o[p] && fault_o[p].kind == FK_CPL_UNEXPECTED) begin
          unexpected_func.push_back(int'(fault_o[p].func));
        end
        if (fault_valid_o[p] && fault_o[p].kind == FK_APERTURE) begin
          aperture_addr.push_back(longint'(fault_o[p].addr));
        end
        if (release_valid_o[p]) begin
          lines_released[release_o[p].func] += release_o[p].lines;
          tags_released[release_o[p].func] += release_o[p].tag;
          lines_out -= release_o[p].lines;
        end
      end
    end
  end

  // Completion headers
  function automatic hdr_t make_hdr(tlp_t t, int ndw);
    cpl_hdr_t h;
    h = '0;
    h.dw0.fmt = t.has_data ? FmtData3 : FmtNoData3;
    h.dw0.kind = TypeCpl;
    h.dw0.ep = t.poison;
    h.dw0.length = 10'(ndw);
    h.tag = 8'(t.tag);
    h.lower_addr = 7'(t.addr);
    h.byte_count = 12'(t.byte_count);
    h.status = cpl_status_e'(t.status);
    return hdr_t'(h);
  endfunction

  // Drive one beat and wait for it to be taken
  task automatic drive_beat(logic sop, logic eop, hdr_t hdr, int func, lanes_t dw_en, data_t data);
    rc_valid_i = 1'b1;
    rc_sop_i   = sop;
    rc_eop_i   = eop;
    rc_hdr_i   = hdr;
    rc_func_i  = func_t'(func);
    rc_dw_en_i = dw_en;
    rc_data_i  = data;
    do @(posedge clk_i); while (!rc_ready_o && !flush);
    #0.1;
    rc_valid_i = 1'b0;
    rc_sop_i   = 1'b0;
    rc_eop_i   = 1'b0;
    while ($urandom_range(
        99
    ) < rc_gap_pct) begin
      @(posedge clk_i);
      #0.1;
    end
  endtask

  task automatic send_tlp(tlp_t t);
    longint first_dw;
    int ndw, lane0, nbeats;
    hdr_t hdr;
    if (!t.has_data) begin
      drive_beat(1'b1, 1'b1, make_hdr(t, 0), t.func, '0, '0);
      return;
    end
    first_dw = t.addr & ~64'd3;
    ndw = int'(((t.addr & 3) + t.bytes + 3) / 4);
    lane0 = int'((first_dw >> 2) % 16);
    nbeats = (lane0 + ndw + 15) / 16;
    hdr = make_hdr(t, ndw);
    for (int b = 0; b < nbeats && !flush; b++) begin
      lanes_t dw_en;
      data_t  data;
      dw_en = '0;
      data  = '0;
      for (int lane = 0; lane < 16; lane++) begin
        int i;
        i = b * 16 + lane - lane0;
        if (i >= 0 && i < ndw) begin
          dw_en[lane] = 1'b1;
          for (int k = 0; k < 4; k++) data[32*lane+8*k+:8] = host_byte(first_dw + 4 * i + k);
        end
      end
      drive_beat(b == 0, b == nbeats - 1, hdr, t.func, dw_en, data);
    end
  endtask

  // Split a read at random 64-byte or dword boundaries
  task automatic plan_completions(int tag, req_t r, send_e how);
    longint addr;
    int left;
    bit first;
    tlp_t t;
    addr  = r.host;
    left  = r.len;
    first = 1'b1;
    if (how == SEND_NONE) return;
    if (how == SEND_UR || how == SEND_CA || how == SEND_CRS) begin
      t = '{
          tag: tag,
          func: r.func,
          status: (how == SEND_UR) ? 1 : (how == SEND_CA) ? 4 : 2,
          poison: 1'b0,
          has_data: 1'b0,
          addr: addr,
          bytes: 0,
          byte_count: left
      };
      tlp_queue[tag].push_back(t);
      send_tags.push_back(tag);
      return;
    end
    while (left > 0) begin
      int chunk;
      if ($urandom_range(99) < split_any_pct) begin
        // Any dword boundary
        chunk = int'(4 - (addr % 4)) + 4 * $urandom_range(40);
      end else begin
        // Read completion boundaries of 64 bytes
        chunk = int'(64 - (addr % 64));
        while (chunk < left && $urandom_range(1) == 1) chunk += 64;
      end
      if (chunk > left) chunk = left;
      t = '{
          tag: tag,
          func: r.func,
          status: 0,
          poison:
          (
          (how == SEND_POISON_FIRST) && first
          ) || (
          (how == SEND_POISON_LAST) && chunk == left
          ),
          has_data: 1'b1,
          addr: addr,
          bytes: chunk,
          byte_count: left
      };
      tlp_queue[tag].push_back(t);
      addr += chunk;
      left -= chunk;
      first = 1'b0;
    end
    send_tags.push_back(tag);
  endtask

  // Host model: interleave TLPs of different tags, keep each tag in order
  initial begin
    rc_valid_i = 1'b0;
    rc_sop_i   = 1'b0;
    rc_eop_i   = 1'b0;
    rc_hdr_i   = '0;
    rc_func_i  = '0;
    rc_dw_en_i = '0;
    rc_data_i  = '0;
    forever begin
      @(posedge clk_i);
      #0.1;
      while (send_tags.size() != 0 && !flush) begin
        int pick, tag;
        tlp_t t;
        pick = $urandom_range(send_tags.size() - 1);
        tag = send_tags[pick];
        t = tlp_queue[tag].pop_front();
        if (tlp_queue[tag].size() == 0) begin
          send_tags.delete(pick);
          tlp_queue.delete(tag);
        end
        send_tlp(t);
      end
    end
  end

  // Scheduler model: take the offered tag and issue, one caller at a time
  bit issue_lock = 1'b0;

  task automatic issue(tag_class_e tclass, int func, int qnum, int owner, longint host,
                       longint dev_off, int len, int epoch, output int tag);
    @(posedge clk_i);
    #0.1;
    while (issue_lock) begin
      @(posedge clk_i);
      #0.1;
    end
    issue_lock = 1'b1;
    if (tclass == TC_FETCH) begin
      while (!fetch_tag_valid_o && !flush) begin
        @(posedge clk_i);
        #0.1;
      end
      tag = int'(fetch_tag_o);
    end else if (tclass == TC_DATA) begin
      while ((!data_tag_valid_o || lines_out + int'((host % 64 + len + 63) / 64) > NumLine)
             && !flush) begin
        @(posedge clk_i);
        #0.1;
      end
      tag = int'(data_tag_o);
    end else begin
      tag = owner;
    end
    if (flush) begin
      tag = -1;
      issue_lock = 1'b0;
      return;
    end
    rd_issue_valid_i = 1'b1;
    rd_issue_i = '{
        tag: tag_t'(tag),
        tclass: tclass,
        func: func_t'(func),
        qnum: queue_t'(qnum),
        owner: slot_t'(owner),
        epoch: 1'(epoch),
        len: req_len_t'(len),
        host_lo: host[11:0],
        host_addr: host_addr_t'(host),
        dev_off: {dev_off[63:DevAddrW] != '0, dev_off[DevAddrW-1:0]},
        dropped: 1'b0
    };
    if (tclass == TC_DATA) begin
      lines_out += int'((host % 64 + len + 63) / 64);
      lines_issued[func] += int'((host % 64 + len + 63) / 64);
      tags_out[func]++;
    end
    @(posedge clk_i);
    #0.1;
    rd_issue_valid_i = 1'b0;
    issue_lock = 1'b0;
  endtask

  // A fetch dropped at the RQ gate gets no tag, only an answer
  task automatic issue_dropped(int func, int qnum, int owner);
    @(posedge clk_i);
    #0.1;
    while (issue_lock) begin
      @(posedge clk_i);
      #0.1;
    end
    issue_lock = 1'b1;
    rd_issue_valid_i = 1'b1;
    rd_issue_i = '{
        tag: '0,
        tclass: TC_FETCH,
        func: func_t'(func),
        qnum: queue_t'(qnum),
        owner: slot_t'(owner),
        epoch: 1'b0,
        len: req_len_t'(32),
        host_lo: '0,
        host_addr: '0,
        dev_off: '0,
        dropped: 1'b1
    };
    @(posedge clk_i);
    #0.1;
    rd_issue_valid_i = 1'b0;
    issue_lock = 1'b0;
  endtask

  // Fetch read with the host answer planned at once
  task automatic fetch_read(int id, longint host, int len);
    int tag;
    req_t r;
    r = '{
        tclass: TC_FETCH,
        func: fn(id),
        qnum: id % 16,
        owner: id,
        host: host,
        dev_off: 0,
        len: len,
        epoch: 0,
        outcome: ST_OK
    };
    issue(TC_FETCH, r.func, r.qnum, id, host, 0, len, 0, tag);
    reqs[tag] = r;
    plan_completions(tag, r, SEND_NORMAL);
  endtask

  // Data read with the host answer planned at once
  task automatic data_read(int func, longint host, int len, longint dev_off, send_e how,
                           status_e outcome);
    int tag, slot;
    req_t   r;
    longint base;
    slot = next_slot;
    next_slot = (next_slot + 1) % NumSlot;
    while (slot_busy.exists(slot)) @(posedge clk_i);
    slot_busy[slot] = 1'b1;
    slot_expect[slot] = outcome;
    slot_func[slot] = func;
    base = longint'(aperture_i[func].base);
    slot_dev_lo[slot] = base + dev_off;
    slot_len[slot] = len;
    if (outcome == ST_OK || outcome == ST_AXI_ERR) begin
      for (int j = 0; j < len; j++) allowed[base+dev_off+j] = host_byte(host + j);
    end
    slot_issued_at[slot] = $time;
    issue(TC_DATA, func, func % QueuesPerFunc, slot, host, dev_off, len, epoch_i[func], tag);
    if (tag < 0) return;
    r = '{
        tclass: TC_DATA,
        func: func,
        qnum: func % QueuesPerFunc,
        owner: slot,
        host: host,
        dev_off: dev_off,
        len: len,
        epoch: epoch_i[func],
        outcome: outcome
    };
    reqs[tag] = r;
    plan_completions(tag, r, how);
  endtask

  // Random host placement inside one naturally aligned 512-byte block
  task automatic random_data_read(int func, send_e how, status_e outcome);
    longint host, dev_off;
    int len, lo;
    lo  = $urandom_range(511);
    len = $urandom_range(1, 512 - lo);
    if ($urandom_range(3) == 0) begin
      lo  = 64 * $urandom_range(7);
      len = 64 * $urandom_range(1, 8 - lo / 64);
    end
    host = (longint'($urandom()) << 12) + lo;
    dev_off = dev_next + $urandom_range(63);
    if ($urandom_range(7) == 0) dev_off = ((dev_next + 4395) & ~64'hfff) - $urandom_range(1, 300);
    dev_next = dev_off + len + 64;
    data_read(func, host, len, dev_off, how, outcome);
  endtask

  // AXI memory with backpressure and in-order responses
  typedef struct {
    longint addr;
    int len;
  } burst_t;
  burst_t aw_queue[$];
  bit b_queue[$];

  initial begin
    axi_awready_i = 1'b0;
    forever begin
      @(posedge clk_i);
      if (axi_awvalid_o && axi_awready_i) begin
        if (aw_grants > 0) aw_grants--;
        if (axi_awsize_o != 3'd6 || axi_awburst_o != 2'b01) error("AW size or burst");
        if ((axi_awaddr_o & 48'h3f) != 0) error("AW not beat aligned");
        if ((axi_awaddr_o & 48'hfff) + 64 * (axi_awlen_o + 1) > 4096) error("AW crosses 4 KiB");
        aw_queue.push_back('{addr: longint'(axi_awaddr_o), len: int'(axi_awlen_o)});
      end
      #0.1;
      axi_awready_i = !flush && aw_grants != 0 && ($urandom_range(99) < aw_ready_pct);
    end
  end

  // Count write addresses as they are first presented, per function
  function automatic int aw_func(dev_addr_t addr);
    return int'(longint'(addr) / 64'h10_0000_0000) - 1;
  endfunction

  logic aw_open_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni && axi_awvalid_o && !aw_open_q) begin
      aw_presented[aw_func(axi_awaddr_o)]++;
      if (func_teardown_i[aw_func(axi_awaddr_o)]) error("write address presented in teardown");
    end
    aw_open_q <= rst_ni && axi_awvalid_o && !axi_awready_i;
  end

  initial begin
    int beat;
    burst_t burst;
    bit active;
    active = 1'b0;
    beat = 0;
    beat = 0;
    axi_wready_i = 1'b0;
    forever begin
      @(posedge clk_i);
      if (axi_wvalid_o && axi_wready_i) begin
        w_beats++;
        if (axi_wstrb_o == '0) zero_beats++;
        if (!active) begin
          burst  = aw_queue.pop_front();
          active = 1'b1;
          beat   = 0;
        end
        for (int p = 0; p < 64; p++) begin
          if (axi_wstrb_o[p]) begin
            longint addr;
            addr = burst.addr + 64 * beat + p;
            if (!allowed.exists(addr)) error($sformatf("write outside any request at %h", addr));
            else if (allowed[addr] != axi_wdata_o[8*p+:8]) begin
              error($sformatf(
                    "data at %h is %h, expected %h", addr, axi_wdata_o[8*p+:8], allowed[addr]));
            end
            written[addr] = 1'b1;
          end
        end
        if (axi_wlast_o != (beat == burst.len)) error("WLAST does not match AWLEN");
        if (axi_wlast_o) begin
          b_queue.push_back(burst.addr >= axi_error_lo && burst.addr < axi_error_hi);
          active = 1'b0;
        end
        beat++;
      end
      #0.1;
      if (flush) active = 1'b0;
      axi_wready_i = !flush && (active || aw_queue.size() != 0) &&
          ($urandom_range(99) < w_ready_pct);
    end
  end

  initial begin
    axi_bvalid_i = 1'b0;
    axi_bresp_i = 2'b00;
    axi_bid_i = '0;
    forever begin
      @(posedge clk_i);
      if (axi_bvalid_i && axi_bready_o) begin
        void'(b_queue.pop_front());
        #0.1;
        axi_bvalid_i = 1'b0;
      end else begin
        #0.1;
      end
      if (flush) axi_bvalid_i = 1'b0;
      if (!flush && !axi_bvalid_i && b_queue.size() != 0 && $urandom_range(b_delay_max) == 0) begin
        axi_bvalid_i = 1'b1;
        axi_bresp_i  = b_queue[0] ? 2'b10 : 2'b00;
      end
    end
  end

  // Check that a failure notice names the queue of a data read in flight
  always @(posedge clk_i) begin
    if (rst_ni && h2d_fail_valid_o) begin
      bit found;
      found = 1'b0;
      foreach (reqs[t]) begin
        if (reqs[t].tclass == TC_DATA && slot_busy.exists(reqs[t].owner)
            && qid(func_t'(reqs[t].func), queue_t'(reqs[t].qnum)) == h2d_fail_queue_o)
          found = 1'b1;
      end
      if (!found) begin
        error($sformatf("failure notice for queue %0d without a data read", h2d_fail_queue_o));
      end
      if (!(h2d_fail_status_o inside {ST_CPL_UR, ST_CPL_CA, ST_POISON, ST_TIMEOUT})) begin
        error($sformatf("failure notice with status %s", h2d_fail_status_o.name()));
      end
      notice_at[int'(h2d_fail_queue_o)] = $time;
      notice_count++;
    end
  end

  // Check every H2D result against its plan
  always @(posedge clk_i) begin
    if (rst_ni && h2d_done_valid_o) begin
      int slot;
      slot = int'(h2d_done_o.slot);
      done_count++;
      if (!slot_busy.exists(slot)) error($sformatf("h2d_done for idle slot %0d", slot));
      else begin
        // A completion error or timeout names the read's queue before the read is done
        if (h2d_done_o.status inside {ST_CPL_UR, ST_CPL_CA, ST_POISON, ST_TIMEOUT}) begin
          int queue;
          queue = int'(qid(func_t'(slot_func[slot]), queue_t'(slot_func[slot] % QueuesPerFunc)));
          if (!notice_at.exists(queue) || notice_at[queue] < slot_issued_at[slot])
            error($sformatf("slot %0d ended with %s before a failure notice for its queue", slot,
                            h2d_done_o.status.name()));
        end

        // A read dropped by teardown writes only bursts presented before the teardown, and may
        // retire before they land, so its bytes stay allowed until the write side is empty
        if (slot_either.exists(slot) && h2d_done_o.status == ST_GATE_DROP) begin
          teardown_drops++;
          dropped_lo.push_back(slot_dev_lo[slot]);
          dropped_len.push_back(slot_len[slot]);
          slot_expect[slot] = ST_GATE_DROP;
          slot_either.delete(slot);
        end
        if (h2d_done_o.status != slot_expect[slot]) begin
          error($sformatf(
                "slot %0d status %s, expected %s",
                slot,
                h2d_done_o.status.name(),
                slot_expect[slot].name()
                ));
        end
        for (int j = 0; j < slot_len[slot]; j++) begin
          longint addr;
          if (slot_expect[slot] != ST_OK && slot_expect[slot] != ST_AXI_ERR) break;
          addr = slot_dev_lo[slot] + j;
          if (slot_expect[slot] == ST_OK && !written.exists(addr)) begin
            error($sformatf("slot %0d byte %h never written", slot, addr));
            break;
          end
          allowed.delete(addr);
          written.delete(addr);
        end
        slot_busy.delete(slot);
        tags_out[slot_func[slot]]--;
      end
    end
  end

  // Walk and fetch deliveries
  always @(posedge clk_i) begin
    if (rst_ni && walk_cpl_valid_o) begin
      int tag;
      tag = int'(walk_cpl_o.walker);
      if (!reqs.exists(tag) || walk_done.exists(tag)) error("unexpected walk delivery");
      else begin
        walk_done[tag] = 1'b1;
        walk_err[tag]  = walk_cpl_o.err;
        if (!walk_cpl_o.err) begin
          for (int i = 0; i < 64; i++) begin
            if (walk_cpl_o.data[8*i+:8] != host_byte(reqs[tag].host + i)) begin
              error($sformatf("walk %0d byte %0d wrong", tag, i));
              break;
            end
          end
        end
      end
    end
    if (rst_ni && fetch_cpl_valid_o) begin
      int id;
      id = int'(fetch_cpl_o.fetch_id);
      if (fetch_done.exists(id)) error($sformatf("fetch %0d delivery after last", id));
      for (int lane = 0; lane < 16; lane++) begin
        if (fetch_cpl_o.dw_en[lane]) fetch_seen[id].push_back(int'(fetch_cpl_o.offset) + 4 * lane);
      end
      foreach (reqs[tag]) begin
        if (reqs[tag].tclass == TC_FETCH && reqs[tag].owner == id) begin
          longint start;
          start = reqs[tag].host & ~64'h3f;
          for (int lane = 0; lane < 16; lane++) begin
            if (fetch_cpl_o.dw_en[lane]) begin
              for (int k = 0; k < 4; k++) begin
                if (fetch_cpl_o.data[32*lane+8*k+:8] != host_byte(
                        start + fetch_cpl_o.offset + 4 * lane + k
                    )) begin
                  error($sformatf("fetch %0d data wrong at lane %0d", id, lane));
                end
              end
            end
          end
        end
      end
      if (fetch_cpl_o.last) begin
        fetch_done[id] = 1'b1;
        fetch_err[id] = fetch_cpl_o.err;
        fetch_status[id] = fetch_cpl_o.status;
      end
    end
  end

  // Register access
  task automatic reg_access(bit write, logic [15:0] addr, logic [63:0] wdata, bit mgmt,
                            output reg_rsp_t rsp);
    @(posedge clk_i);
    #0.1;
    reg_valid_i = 1'b1;
    reg_req_i   = '{func: '0, mgmt: mgmt, addr: addr, write: write, wdata: wdata, wstrb: 8'hff};
    do @(posedge clk_i); while (!reg_ack_o);
    rsp = reg_rsp_o;
    #0.1;
    reg_valid_i = 1'b0;
  endtask

  task automatic wait_idle(int limit);
    int cycles;
    cycles = 0;
    while ((send_tags.size() != 0 || slot_busy.size() != 0 || func_busy_o != '0
            || dut.u_drain.u_retire.count_q != '0 || b_queue.size() != 0)
           && cycles < limit) begin
      @(posedge clk_i);
      cycles++;
    end
    repeat (20) @(posedge clk_i);
    if (cycles >= limit) error($sformatf("not idle after %0d cycles", limit));

    // Forget the bytes of dropped reads once no write is left
    if (cycles < limit) begin
      foreach (dropped_lo[i]) begin
        for (int j = 0; j < dropped_len[i]; j++) begin
          allowed.delete(dropped_lo[i] + j);
          written.delete(dropped_lo[i] + j);
        end
      end
      dropped_lo.delete();
      dropped_len.delete();
    end
  endtask

  task automatic wait_sent();
    while (send_tags.size() != 0 || rc_valid_i) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
  endtask

  function automatic int faults(fault_kind_e kind);
    return fault_count[kind];
  endfunction

  // Tests
  initial begin
    reg_rsp_t rsp;
    int tag, base_faults[16], base_notices;
    reg_valid_i = 1'b0;
    reg_req_i = '0;
    rd_issue_valid_i = 1'b0;
    rd_issue_i = '0;
    teardown_req = '0;
    epoch_i = '0;
    for (int f = 0; f < NumFunc; f++) begin
      aperture_i[f] = '{
          base: dev_addr_t'(64'h10_0000_0000 * (f + 1)),
          size: dev_addr_t'(64'h4000_0000)
      };
    end
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    while (!init_done_o) @(posedge clk_i);
    if (rc_ready_o !== 1'b1) error("RC not ready after init");

    // Register
    $display("Test: timeout register");
    reg_access(1'b0, MgCplTimeout, '0, 1'b1, rsp);
    if (rsp.err || rsp.rdata != 64'h4000) error($sformatf("reset value %h", rsp.rdata));
    reg_access(1'b1, MgCplTimeout, 64'h1234, 1'b1, rsp);
    reg_access(1'b0, MgCplTimeout, '0, 1'b1, rsp);
    if (rsp.err || rsp.rdata != 64'h1234) error($sformatf("readback %h", rsp.rdata));
    reg_access(1'b0, 16'h0010, '0, 1'b1, rsp);
    if (!rsp.err) error("unmapped offset accepted");
    reg_access(1'b0, MgCplTimeout, '0, 1'b0, rsp);
    if (!rsp.err) error("function BAR access accepted");
    reg_access(1'b1, MgCplTimeout, 64'h4000, 1'b1, rsp);
    check("cpl_timeout_register", 1'b1);

    // One aligned 512-byte read
    $display("Test: aligned 512-byte read");
    data_read(fn(1), 64'h2000_0000, 512, 64'h0, SEND_NORMAL, ST_OK);
    wait_idle(5000);
    check("cpl_aligned_read", done_count == 1);

    // Random placement, splits and interleaving with AXI backpressure
    $display("Test: random reads with backpressure");
    aw_ready_pct = 60;
    w_ready_pct  = 70;
    b_delay_max  = 6;
    for (int i = 0; i < 400; i++) begin
      random_data_read($urandom_range(NumFunc - 1), SEND_NORMAL, ST_OK);
      if (i % 100 == 99) $display("  %0d reads issued", i + 1);
    end
    wait_idle(200000);
    check("cpl_random_reads", done_count == 401);
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    b_delay_max  = 0;

    // Fill the buffer behind a stalled AXI port, then let it drain
    $display("Test: full buffer");
    begin
      int most;
      most = 0;
      w_ready_pct = 0;
      rc_gap_pct = 0;
      fork
        for (int i = 0; i < 300; i++) begin
          longint dev_off;
          dev_off  = dev_next + $urandom_range(63);
          dev_next = dev_off + 600;
          data_read($urandom_range(NumFunc - 1), (longint'($urandom()) << 12) + 512 * (i % 8), 512,
                    dev_off, SEND_NORMAL, ST_OK);
        end
        begin
          for (int c = 0; c < 6000; c++) begin
            @(posedge clk_i);
            if (lines_out > most) most = lines_out;
          end
          $display("  %0d lines held with AXI stalled", most);
          if (most < NumLine - 8) error("buffer never filled");
          w_ready_pct  = 40;
          aw_ready_pct = 50;
          b_delay_max  = 3;
        end
      join
      wait_idle(200000);
      w_ready_pct  = 100;
      aw_ready_pct = 100;
      b_delay_max  = 0;
      rc_gap_pct   = 6;
    end
    check("cpl_full_buffer", done_count == 701);

    // Walks and fetches among data reads
    $display("Test: walks and fetches");
    fork
      begin
        for (int w = 0; w < NumWalker; w++) begin
          req_t r;
          r = '{
              tclass: TC_WALK,
              func: 0,
              qnum: 0,
              owner: w,
              host: (longint'($urandom()) << 12) + 64 * $urandom_range(63),
              dev_off: 0,
              len: 64,
              epoch: 0,
              outcome: ST_OK
          };
          issue(TC_WALK, 0, 0, w, r.host, 0, 64, 0, tag);
          reqs[tag] = r;
          plan_completions(tag, r, SEND_NORMAL);
        end
      end
      begin
        for (int id = 0; id < FetchIds; id++) begin
          int count;
          count = $urandom_range(1, 8);
          fetch_read(id, (longint'($urandom()) << 12) + 256 * $urandom_range(15) +
                     32 * $urandom_range(8 - count), 32 * count);
        end
      end
      begin
        for (int i = 0; i < 40; i++) random_data_read($urandom_range(3), SEND_NORMAL, ST_OK);
      end
    join
    wait_idle(50000);
    for (int w = 0; w < NumWalker; w++) begin
      if (!walk_done.exists(w) || walk_err[w]) error($sformatf("walk %0d not delivered", w));
    end
    for (int id = 0; id < FetchIds; id++) begin
      if (!fetch_done.exists(id) || fetch_err[id]) error($sformatf("fetch %0d incomplete", id));
      foreach (reqs[t]) begin
        if (reqs[t].tclass == TC_FETCH && reqs[t].owner == id
            && fetch_seen[id].size() != reqs[t].len / 4) begin
          error($sformatf("fetch %0d delivered %0d dwords", id, fetch_seen[id].size()));
        end
      end
    end
    check("cpl_walk_fetch", 1'b1);
    foreach (reqs[t]) if (reqs[t].tclass != TC_DATA) reqs.delete(t);
    walk_done.delete();
    walk_err.delete();
    fetch_done.delete();
    fetch_err.delete();
    fetch_seen.delete();

    // Drop fetches while completions of other fetches are delivered
    $display("Test: dropped fetches");
    begin
      int split;
      split = FetchIds / 2;
      rc_gap_pct = 0;
      fork
        begin
          for (int id = 0; id < split; id++) begin
            fetch_read(id, (longint'($urandom()) << 12) + 256 * $urandom_range(15), 256);
          end
        end
        begin
          for (int id = split; id < FetchIds; id++) begin
            for (int c = 0; c < 2000 && !dut.rx_fetch_cpl_valid; c++) @(posedge clk_i);
            issue_dropped(fn(id), id % 16, id);
          end
        end
      join
      wait_idle(50000);
      rc_gap_pct = 6;
      for (int id = 0; id < FetchIds; id++) begin
        if (!fetch_done.exists(id)) error($sformatf("fetch %0d never answered", id));
        else if (id < split && fetch_err[id]) error($sformatf("fetch %0d ended in error", id));
        else if (id >= split && (!fetch_err[id] || fetch_status[id] != ST_GATE_DROP))
          error($sformatf("dropped fetch %0d answered with status %0d", id, fetch_status[id]));
      end
    end
    check("cpl_dropped_fetch", 1'b1);
    foreach (reqs[t]) if (reqs[t].tclass != TC_DATA) reqs.delete(t);
    fetch_done.delete();
    fetch_err.delete();
    fetch_seen.delete();
    fetch_status.delete();

    // Poison, UR, CA and CRS end data reads with nothing written
    $display("Test: completion errors");
    base_faults = fault_count;
    base_notices = notice_count;
    data_read(fn(2), 64'h3000_0000, 256, dev_next, SEND_POISON_FIRST, ST_POISON);
    dev_next += 512;
    data_read(fn(2), 64'h3000_1000, 512, dev_next, SEND_UR, ST_CPL_UR);
    dev_next += 1024;
    data_read(fn(3), 64'h3000_2040, 100, dev_next, SEND_CA, ST_CPL_CA);
    dev_next += 1024;
    data_read(fn(3), 64'h3000_3000, 64, dev_next, SEND_CRS, ST_CPL_UR);
    dev_next += 1024;
    data_read(fn(3), 64'h3000_4000, 128, dev_next, SEND_NORMAL, ST_OK);
    dev_next += 1024;
    begin
      req_t r;
      r = '{
          tclass: TC_WALK,
          func: 0,
          qnum: 0,
          owner: WalkUr,
          host: 64'h4000_0040,
          dev_off: 0,
          len: 64,
          epoch: 0,
          outcome: ST_CPL_UR
      };
      issue(TC_WALK, 0, 0, WalkUr, r.host, 0, 64, 0, tag);
      reqs[tag] = r;
      plan_completions(tag, r, SEND_UR);
      r = '{
          tclass: TC_FETCH,
          func: fn(5),
          qnum: 1,
          owner: FetchPoison,
          host: 64'h4000_1020,
          dev_off: 0,
          len: 96,
          epoch: 0,
          outcome: ST_CPL_UR
      };
      issue(TC_FETCH, fn(5), 1, FetchPoison, r.host, 0, 96, 0, tag);
      reqs[tag] = r;
      plan_completions(tag, r, SEND_POISON_FIRST);

      // Send CRS to a walk and a fetch
      r.tclass = TC_WALK;
      r.func = 0;
      r.qnum = 0;
      r.owner = WalkCrs;
      r.host = 64'h4000_2000;
      r.len = 64;
      issue(TC_WALK, 0, 0, WalkCrs, r.host, 0, 64, 0, tag);
      reqs[tag] = r;
      plan_completions(tag, r, SEND_CRS);
      r.tclass = TC_FETCH;
      r.func = fn(6);
      r.qnum = 2;
      r.owner = FetchCrs;
      r.host = 64'h4000_3040;
      r.len = 128;
      issue(TC_FETCH, fn(6), 2, FetchCrs, r.host, 0, 128, 0, tag);
      reqs[tag] = r;
      plan_completions(tag, r, SEND_CRS);
    end
    wait_idle(20000);
    if (faults(FK_CPL_POISON) - base_faults[FK_CPL_POISON] != 2) error("poison faults");
    if (faults(FK_CPL_UR) - base_faults[FK_CPL_UR] != 5) error("UR faults");
    if (faults(FK_CPL_CA) - base_faults[FK_CPL_CA] != 1) error("CA faults");
    $display("  %0d failure notices for 4 failed data reads", notice_count - base_notices);
    if (notice_count - base_notices != 4) error("failure notices of data reads");
    if (!walk_done.exists(WalkUr) || !walk_err[WalkUr]) error("walk UR not reported");
    if (!walk_done.exists(WalkCrs) || !walk_err[WalkCrs]) error("walk CRS not reported");
    if (!fetch_done.exists(FetchCrs) || fetch_status[FetchCrs] != ST_CPL_UR) begin
      error("fetch CRS not reported as UR");
    end
    if (!fetch_done.exists(
            FetchPoison
        ) || !fetch_err[FetchPoison] || fetch_status[FetchPoison] != ST_POISON) begin
      error("fetch poison not reported");
    end
    check("cpl_completion_errors", 1'b1);
    walk_done.delete();
    walk_err.delete();
    fetch_done.delete();
    fetch_err.delete();
    fetch_seen.delete();
    foreach (reqs[t]) if (reqs[t].tclass != TC_DATA) reqs.delete(t);

    // Completions that do not continue a request are dropped and logged
    $display("Test: unexpected completions");
    base_faults = fault_count;
    begin
      tlp_t t;
      int   ntag;
      // Free tag
      t = '{
          tag: 200,
          func: 1,
          status: 0,
          poison: 1'b0,
          has_data: 1'b1,
          addr: 64'h40,
          bytes: 64,
          byte_count: 64
      };
      tlp_queue[200].push_back(t);
      send_tags.push_back(200);
      wait_idle(2000);
      // Wrong function, Lower Address and Byte Count against a live read
      rc_gap_pct = 0;
      data_read(fn(4), 64'h5000_0000, 256, dev_next, SEND_NONE, ST_OK);
      ntag = int'(rd_issue_i.tag);
      dev_next += 1024;
      t = '{
          tag: ntag,
          func: fn(5),
          status: 0,
          poison: 1'b0,
          has_data: 1'b1,
          addr: 64'h5000_0000,
          bytes: 64,
          byte_count: 256
      };
      tlp_queue[ntag].push_back(t);
      t.func = 4;
      t.addr = 64'h5000_0040;
      tlp_queue[ntag].push_back(t);
      t.addr = 64'h5000_0000;
      t.byte_count = 192;
      tlp_queue[ntag].push_back(t);
      send_tags.push_back(ntag);
      wait_sent();
      plan_completions(ntag, reqs[ntag], SEND_NORMAL);
      wait_idle(5000);
      // Repeat of the last completion after the read finished
      t = '{
          tag: ntag,
          func: fn(4),
          status: 0,
          poison: 1'b0,
          has_data: 1'b1,
          addr: 64'h5000_00c0,
          bytes: 64,
          byte_count: 64
      };
      tlp_queue[ntag].push_back(t);
      send_tags.push_back(ntag);
      wait_idle(2000);
      rc_gap_pct = 6;
    end
    if (faults(FK_CPL_UNEXPECTED) - base_faults[FK_CPL_UNEXPECTED] != 5) begin
      error($sformatf(
            "%0d unexpected faults, expected 5",
            faults(
                FK_CPL_UNEXPECTED
            ) - base_faults[FK_CPL_UNEXPECTED]
            ));
    end
    check("cpl_unexpected", 1'b1);

    // Reserved completion status codes are unexpected and leave the read waiting
    $display("Test: reserved completion status");
    base_faults = fault_count;
    unexpected_func.delete();
    begin
      int reserved[4] = '{3, 5, 6, 7};
      int data_tag, fetch_tag, fetch_id;
      req_t r;
      tlp_t t;
      fetch_id = FetchIds - 1;
      data_read(fn(9), 64'h5100_0040, 200, dev_next, SEND_NONE, ST_OK);
      data_tag = int'(rd_issue_i.tag);
      dev_next += 1024;
      r = '{
          tclass: TC_FETCH,
          func: fn(10),
          qnum: 3,
          owner: fetch_id,
          host: 64'h5100_2000,
          dev_off: 0,
          len: 128,
          epoch: 0,
          outcome: ST_OK
      };
      issue(TC_FETCH, r.func, r.qnum, fetch_id, r.host, 0, r.len, 0, fetch_tag);
      reqs[fetch_tag] = r;

      // Send each reserved code to both reads, once without data and once with
      foreach (reserved[i]) begin
        t = '{
            tag: data_tag,
            func: fn(9),
            status: reserved[i],
            poison: 1'b0,
            has_data: i[0],
            addr: 64'h5100_0040,
            bytes: i[0] ? 64 : 0,
            byte_count: 200
        };
        tlp_queue[data_tag].push_back(t);
        t.tag = fetch_tag;
        t.func = fn(10);
        t.addr = r.host;
        t.byte_count = r.len;
        tlp_queue[fetch_tag].push_back(t);
      end
      send_tags.push_back(data_tag);
      send_tags.push_back(fetch_tag);
      wait_sent();
      if (!dut.u_tags.flags_q[data_tag].busy || !dut.u_tags.flags_q[fetch_tag].busy)
        error("a reserved status ended its read");
      if (fetch_done.exists(fetch_id)) error("fetch answered by a reserved status");

      // Complete both reads normally
      plan_completions(data_tag, reqs[data_tag], SEND_NORMAL);
      plan_completions(fetch_tag, r, SEND_NORMAL);
      wait_idle(5000);
      if (!fetch_done.exists(fetch_id) || fetch_err[fetch_id]) error("fetch did not complete");
    end
    if (faults(FK_CPL_UNEXPECTED) - base_faults[FK_CPL_UNEXPECTED] != 8) begin
      error($sformatf("%0d unexpected faults, expected 8",
                      faults(FK_CPL_UNEXPECTED) - base_faults[FK_CPL_UNEXPECTED]));
    end
    if (faults(FK_CPL_CA) != base_faults[FK_CPL_CA]) error("reserved status taken as CA");
    if (faults(FK_CPL_UR) != base_faults[FK_CPL_UR]) error("reserved status taken as UR");
    foreach (unexpected_func[i]) begin
      if (unexpected_func[i] != fn(9) && unexpected_func[i] != fn(10))
        error($sformatf("unexpected fault names function %0d", unexpected_func[i]));
    end
    check("cpl_reserved_status", 1'b1);
    fetch_done.delete();
    fetch_err.delete();
    fetch_seen.delete();
    fetch_status.delete();
    foreach (reqs[t]) if (reqs[t].tclass != TC_DATA) reqs.delete(t);

    // Aperture and AXI errors
    $display("Test: aperture and AXI errors");
    base_faults = fault_count;
    aperture_i[fn(6)].size = dev_addr_t'(64'h2000);
    // The first burst fits and is written, the burst past the 4 KiB line is not
    for (int j = 0; j < 128; j++) begin
      allowed[longint'(aperture_i[fn(6)].base)+64'h1f80+j] = host_byte(64'h6000_0000 + j);
    end
    data_read(fn(6), 64'h6000_0000, 256, 64'h1f80, SEND_NORMAL, ST_APERTURE);
    data_read(fn(6), 64'h6000_1000, 128, 64'h1e00, SEND_NORMAL, ST_OK);
    data_read(fn(6), 64'h6000_3000, 64, 64'h2000, SEND_NORMAL, ST_APERTURE);
    axi_error_lo = longint'(aperture_i[fn(7)].base) + 64'h10_0000;
    axi_error_hi = axi_error_lo + 64'h1000;
    data_read(fn(7), 64'h6000_2000, 512, 64'h10_0000, SEND_NORMAL, ST_AXI_ERR);
    wait_idle(10000);
    for (int j = 0; j < 128; j++) begin
      longint addr;
      addr = longint'(aperture_i[fn(6)].base) + 64'h1f80 + j;
      if (!written.exists(addr)) error("first burst inside the aperture not written");
      allowed.delete(addr);
      written.delete(addr);
    end
    aperture_i[fn(6)].size = dev_addr_t'(64'h4000_0000);
    axi_error_lo = -1;
    axi_error_hi = -1;
    if (faults(FK_APERTURE) - base_faults[FK_APERTURE] != 2) error("aperture faults");
    if (faults(FK_AXI_WR) - base_faults[FK_AXI_WR] != 1) error("AXI fault");
    check("cpl_aperture_axi_error", 1'b1);

    // Offsets at and past 2^48 fail and log their low 48 bits
    $display("Test: offsets past the device address width");
    base_faults = fault_count;
    aperture_addr.delete();
    data_read(fn(6), 64'h6100_0000, 256, 64'h0100_0000_0000_0064, SEND_NORMAL, ST_APERTURE);
    data_read(fn(6), 64'h6100_1000, 64, 64'h0001_0000_0000_0000, SEND_NORMAL, ST_APERTURE);
    data_read(fn(6), 64'h6100_2000, 128, 64'hffff_ffff_ffff_ffc0, SEND_NORMAL, ST_APERTURE);
    data_read(fn(6), 64'h6100_3000, 256, 64'h0000_ffff_ffff_ff80, SEND_NORMAL, ST_APERTURE);
    wait_idle(10000);
    if (faults(FK_APERTURE) - base_faults[FK_APERTURE] != 4) error("aperture faults");
    aperture_addr.sort();
    if (aperture_addr.size() != 4 || aperture_addr[0] != 64'h0 || aperture_addr[1] != 64'h64
        || aperture_addr[2] != 64'hffff_ffff_ff80 || aperture_addr[3] != 64'hffff_ffff_ffc0) begin
      error("aperture fault addresses");
    end
    check("cpl_aperture_past_width", 1'b1);

    // Teardown discards arriving data
    $display("Test: teardown");
    teardown_req[fn(8)] = 1'b1;
    for (int i = 0; i < 6; i++) random_data_read(fn(8), SEND_NORMAL, ST_GATE_DROP);
    for (int i = 0; i < 6; i++) random_data_read(fn(9), SEND_NORMAL, ST_OK);
    wait_idle(20000);
    teardown_req[fn(8)] = 1'b0;
    check("cpl_teardown", func_busy_o == '0);

    // Teardown while data waits in the buffer behind a stalled AXI port
    $display("Test: teardown with data buffered");
    begin
      int first_slot;
      aw_ready_pct = 0;
      w_ready_pct  = 0;
      first_slot   = next_slot;
      for (int i = 0; i < 12; i++) random_data_read(fn(15), SEND_NORMAL, ST_OK);
      for (int i = 0; i < 12; i++) slot_either[(first_slot+i)%NumSlot] = 1'b1;
      wait_sent();
      repeat (50) @(posedge clk_i);
      #0.1;
      teardown_req[fn(15)] = 1'b1;
      repeat (20) @(posedge clk_i);
      if (!func_busy_o[fn(15)]) error("function idle with writes waiting");
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      wait_idle(20000);
      teardown_req[fn(15)] = 1'b0;
      $display("  %0d of 12 reads dropped", teardown_drops);
      if (teardown_drops < 8) error("too few reads dropped");
      slot_either.delete();
    end
    check("cpl_teardown_buffered", func_busy_o == '0);

    // Timeouts
    $display("Test: timeouts and quarantine");
    base_faults = fault_count;
    base_notices = notice_count;
    reg_access(1'b1, MgCplTimeout, 64'h4, 1'b1, rsp);
    begin
      int dtag, wtag, ftag;
      int   released_before;
      req_t r;
      data_read(fn(10), 64'h7000_0000, 192, dev_next, SEND_NONE, ST_TIMEOUT);
      dtag = int'(rd_issue_i.tag);
      dev_next += 1024;
      r = '{
          tclass: TC_WALK,
          func: 0,
          qnum: 0,
          owner: WalkTimeout,
          host: 64'h7000_1000,
          dev_off: 0,
          len: 64,
          epoch: 0,
          outcome: ST_TIMEOUT
      };
      issue(TC_WALK, 0, 0, WalkTimeout, r.host, 0, 64, 0, wtag);
      reqs[wtag] = r;
      r = '{
          tclass: TC_FETCH,
          func: fn(10),
          qnum: 2,
          owner: FetchTimeout,
          host: 64'h7000_2000,
          dev_off: 0,
          len: 64,
          epoch: 0,
          outcome: ST_TIMEOUT
      };
      issue(TC_FETCH, fn(10), 2, FetchTimeout, r.host, 0, 64, 0, ftag);
      reqs[ftag] = r;
      // First part of the data read arrives, the rest never does
      begin
        tlp_t t;
        t = '{
            tag: dtag,
            func: fn(10),
            status: 0,
            poison: 1'b0,
            has_data: 1'b1,
            addr: 64'h7000_0000,
            bytes: 64,
            byte_count: 192
        };
        tlp_queue[dtag].push_back(t);
        send_tags.push_back(dtag);
      end
      released_before = tags_released[fn(10)];
      for (
          int c = 0; c < 4000 && !(slot_busy.size() == 0 && fetch_done.exists(FetchTimeout)); c++
      ) begin
        @(posedge clk_i);
      end
      // Quarantine lasts at least four ticks, more than one sweep
      repeat (400) @(posedge clk_i);
      if (!fetch_done.exists(FetchTimeout) || fetch_status[FetchTimeout] != ST_TIMEOUT)
        error("fetch timeout");
      if (walk_done.exists(WalkTimeout)) error("walk reported before quarantine ends");
      if (func_busy_o[fn(10)]) error("function busy after timeout");
      if (tags_released[fn(10)] != released_before) error("tag returned during quarantine");
      // Late completion for the quarantined tag
      begin
        tlp_t t;
        t = '{
            tag: dtag,
            func: fn(10),
            status: 0,
            poison: 1'b0,
            has_data: 1'b1,
            addr: 64'h7000_0040,
            bytes: 128,
            byte_count: 128
        };
        tlp_queue[dtag].push_back(t);
        send_tags.push_back(dtag);
      end
      repeat (2000) @(posedge clk_i);
      if (!walk_done.exists(WalkTimeout) || !walk_err[WalkTimeout])
        error("walk timeout not reported");
      if (tags_released[fn(10)] != released_before + 1) error("quarantined tag not returned");
    end
    if (faults(FK_CPL_TIMEOUT) - base_faults[FK_CPL_TIMEOUT] != 3) begin
      error($sformatf("%0d timeout faults", faults(FK_CPL_TIMEOUT) - base_faults[FK_CPL_TIMEOUT]));
    end
    if (faults(FK_CPL_UNEXPECTED) - base_faults[FK_CPL_UNEXPECTED] != 1) error("late completion");
    $display("  failure notices for the timed-out data read: %0d", notice_count - base_notices);
    if (notice_count - base_notices != 1) error("failure notice of the data timeout");
    reg_access(1'b1, MgCplTimeout, 64'h4000, 1'b1, rsp);
    check("cpl_timeout_quarantine", 1'b1);
    foreach (reqs[t]) if (reqs[t].tclass != TC_DATA) reqs.delete(t);

    // A completion meets the sweep that would time its tag out, so the sweep must wait
    $display("Test: completion racing its timeout");
    base_faults = fault_count;
    reg_access(1'b1, MgCplTimeout, 64'h0, 1'b1, rsp);
    begin
      int race_tag;
      logic [16:0] stamp;
      tlp_t t;
      data_read(fn(14), 64'h7100_0040, 64, dev_next, SEND_NONE, ST_OK);
      race_tag = int'(rd_issue_i.tag);
      dev_next += 256;
      @(posedge clk_i);
      stamp = dut.u_sweep.now_q;
      // Send the completion so it sits in stage 0 when the sweep checks the expired tag
      do
      @(posedge clk_i);
      while (!(int'(dut.u_sweep.read_tag_q) == race_tag && !dut.u_sweep.hold &&
               17'(dut.u_sweep.now_q - stamp) > 17'd1));
      #0.1;
      t = '{
          tag: race_tag,
          func: fn(14),
          status: 0,
          poison: 1'b0,
          has_data: 1'b1,
          addr: 64'h7100_0040,
          bytes: 64,
          byte_count: 64
      };
      rc_gap_pct = 0;
      send_tlp(t);
      rc_gap_pct = 6;
      wait_idle(5000);
      $display("  %0d sweep holds so far", sweep_holds);
    end
    if (faults(FK_CPL_TIMEOUT) != base_faults[FK_CPL_TIMEOUT])
      error("tag timed out under its completion");
    if (faults(FK_CPL_UNEXPECTED) != base_faults[FK_CPL_UNEXPECTED]) error("completion dropped");
    reg_access(1'b1, MgCplTimeout, 64'h4000, 1'b1, rsp);
    check("cpl_timeout_race", 1'b1);

    // Epoch holdings
    $display("Test: epoch holdings");
    epoch_i[fn(11)] = 1'b0;
    data_read(fn(11), 64'h8000_0000, 64, dev_next, SEND_NONE, ST_OK);
    tag = int'(rd_issue_i.tag);
    dev_next += 256;
    @(posedge clk_i);
    if (old_busy_o[fn(11)]) error("old_busy with current epoch");
    epoch_i[fn(11)] = 1'b1;
    @(posedge clk_i);
    #0.1;
    if (!old_busy_o[fn(11)] || !func_busy_o[fn(11)]) error("old_busy not raised after flip");
    plan_completions(tag, reqs[tag], SEND_NORMAL);
    wait_idle(5000);
    if (old_busy_o != '0 || func_busy_o != '0) error("holdings left");
    epoch_i[fn(11)] = 1'b0;
    check("cpl_epoch_holdings", 1'b1);

    // Errors and timeouts mixed into normal traffic, with late answers to timed-out reads
    $display("Test: random mix with timeouts");
    base_faults = fault_count;
    reg_access(1'b1, MgCplTimeout, 64'h3, 1'b1, rsp);
    begin
      int timeouts, poisons, urs, cas, holds_before;
      timeouts = 0;
      poisons = 0;
      urs = 0;
      cas = 0;
      late_sent = 0;
      holds_before = sweep_holds;
      aw_ready_pct = 70;
      w_ready_pct = 80;
      b_delay_max = 4;
      for (int i = 0; i < 240; i++) begin
        int pick;
        pick = $urandom_range(99);
        if (pick < 8) begin
          random_data_read($urandom_range(NumFunc - 1), SEND_NONE, ST_TIMEOUT);
          timeouts++;
          late_pending.push_back(int'(rd_issue_i.tag));
        end else if (pick < 16) begin
          random_data_read($urandom_range(NumFunc - 1),
                           (pick < 12) ? SEND_POISON_FIRST : SEND_POISON_LAST, ST_POISON);
          poisons++;
        end else if (pick < 19) begin
          random_data_read($urandom_range(NumFunc - 1), SEND_UR, ST_CPL_UR);
          urs++;
        end else if (pick < 22) begin
          random_data_read($urandom_range(NumFunc - 1), SEND_CA, ST_CPL_CA);
          cas++;
        end else begin
          random_data_read($urandom_range(NumFunc - 1), SEND_NORMAL, ST_OK);
        end
        repeat ($urandom_range(4, 12)) @(posedge clk_i);
        if (i % 60 == 59) $display("  %0d reads issued", i + 1);
      end
      wait_idle(100000);
      repeat (3000) @(posedge clk_i);
      wait_idle(10000);
      $display("  %0d timeouts, %0d late completions, %0d sweep holds", timeouts, late_sent,
               sweep_holds - holds_before);
      if (faults(FK_CPL_TIMEOUT) - base_faults[FK_CPL_TIMEOUT] != timeouts) error("timeout faults");
      if (faults(FK_CPL_POISON) - base_faults[FK_CPL_POISON] != poisons) error("poison faults");
      if (faults(FK_CPL_UR) - base_faults[FK_CPL_UR] != urs) error("UR faults");
      if (faults(FK_CPL_CA) - base_faults[FK_CPL_CA] != cas) error("CA faults");
      if (faults(FK_CPL_UNEXPECTED) - base_faults[FK_CPL_UNEXPECTED] != late_sent) begin
        error($sformatf(
              "%0d unexpected faults for %0d late completions",
              faults(
                  FK_CPL_UNEXPECTED
              ) - base_faults[FK_CPL_UNEXPECTED],
              late_sent
              ));
      end
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      b_delay_max  = 0;
    end
    reg_access(1'b1, MgCplTimeout, 64'h4000, 1'b1, rsp);
    check("cpl_random_mix", 1'b1);

    // Rate with aligned 512-byte reads, RC at 15 beats in 16, AXI always ready
    $display("Test: drain rate");
    begin
      int start_beats, cycles;
      rc_gap_pct = 6;
      split_any_pct = 0;
      fork
        for (int i = 0; i < 1000; i++) begin
          longint dev_off;
          dev_off  = (dev_next + 63) & ~64'h3f;
          dev_next = dev_off + 512;
          data_read(fn(12 + i % 8), (longint'(i) << 12) + 64'h9000_0000, 512, dev_off, SEND_NORMAL,
                    ST_OK);
        end
        begin
          repeat (2000) @(posedge clk_i);
          start_beats = w_beats;
          cycles = 4000;
          repeat (cycles) @(posedge clk_i);
          $display("  drain rate %0.3f beats per cycle", real'(w_beats - start_beats) / cycles);
          if (real'(w_beats - start_beats) / cycles < 0.9) error("drain below 0.9 beats per cycle");
        end
      join
      wait_idle(100000);
      split_any_pct = 30;
    end
    check("cpl_drain_rate", 1'b1);

    // A poisoned last piece discards lines already written
    $display("Test: poisoned last completion");
    base_faults = fault_count;
    data_read(fn(13), 64'h3100_0000, 512, dev_next, SEND_POISON_LAST, ST_POISON);
    dev_next += 1024;
    data_read(fn(13), 64'h3100_1010, 300, dev_next, SEND_POISON_LAST, ST_POISON);
    dev_next += 1024;
    data_read(fn(13), 64'h3100_2000, 200, dev_next, SEND_NORMAL, ST_OK);
    dev_next += 1024;
    wait_idle(10000);
    if (faults(FK_CPL_POISON) - base_faults[FK_CPL_POISON] != 2) error("poison faults");
    check("cpl_poison_last", 1'b1);

    // Teardown of a function whose data waits behind other functions' writes on a stalled port
    // Other functions' reads of a single beat leave the drain holding a job's last item.
    for (int other_len = 512; other_len >= 64; other_len -= 448) begin
      int victim, others, victim_reads, first_slot, drops_before, cycles, writes_before;
      $display("Test: teardown behind other functions' writes of %0d bytes", other_len);
      victim = fn(17);
      others = (NumLine / 32 < 20) ? NumLine / 32 : 20;
      // Single-beat reads must fill the W queue and the line read stage ahead of the function
      if (other_len == 64 && others < 6) others = 6;
      victim_reads = (NumLine - others * other_len / 64) / 8 - 1;
      aw_ready_pct = (other_len == 64) ? 100 : 0;
      w_ready_pct = 0;
      rc_gap_pct = 0;
      split_any_pct = 50;
      drops_before = teardown_drops;
      for (int i = 0; i < others; i++) begin
        longint dev_off;
        dev_off  = (other_len == 64) ? (dev_next + 63) & ~64'h3f : dev_next + $urandom_range(63);
        dev_next = dev_off + 600;
        data_read(fn(victim + 1 + i % (NumFunc - 1)), (longint'($urandom()) << 12) + 512 * (i % 8),
                  other_len, dev_off, SEND_NORMAL, ST_OK);
      end
      wait_sent();
      first_slot = next_slot;
      for (int i = 0; i < victim_reads; i++) begin
        longint dev_off;
        dev_off  = dev_next + $urandom_range(63);
        dev_next = dev_off + 600;
        data_read(victim, (longint'($urandom()) << 12) + 512 * (i % 8), 512, dev_off, SEND_NORMAL,
                  ST_OK);
      end
      for (int i = 0; i < victim_reads; i++) slot_either[(first_slot+i)%NumSlot] = 1'b1;
      wait_sent();
      $display("  %0d lines held, %0d of them by the function torn down", lines_out,
               lines_issued[victim] - lines_released[victim]);
      writes_before = w_beats;
      if (other_len == 64 && !(dut.u_drain.u_move.b_valid_q && dut.u_drain.u_move.b_q.job_last))
        error("drain not holding a job's last item");
      #0.1;
      teardown_req[victim] = 1'b1;
      cycles = 0;
      while (func_busy_o[victim] && cycles < 2000) begin
        @(posedge clk_i);
        cycles++;
      end
      repeat (2) @(posedge clk_i);
      $display("  function idle %0d cycles after teardown, with the AXI port stalled", cycles);
      if (cycles > 300) error("teardown waited for other functions' writes");
      if (lines_released[victim] != lines_issued[victim]) error("lines of the function held");
      if (w_beats != writes_before) error("AXI port moved while stalled");
      aw_ready_pct = 50;
      w_ready_pct  = 40;
      b_delay_max  = 3;
      wait_idle(100000);
      teardown_req[victim] = 1'b0;
      $display("  %0d of %0d reads dropped", teardown_drops - drops_before, victim_reads);
      if (teardown_drops - drops_before != victim_reads) error("a read of the function landed");
      slot_either.delete();
      aw_ready_pct = 100;
      w_ready_pct = 100;
      b_delay_max = 0;
      rc_gap_pct = 6;
      split_any_pct = 30;
    end
    check("cpl_teardown_behind_other_writes", 1'b1);

    // Teardown while the function's data is arriving and other functions drain slowly
    $display("Test: teardown during random traffic");
    begin
      int victim, drops_before;
      drops_before = teardown_drops;
      victim = fn(24);
      aw_ready_pct = 60;
      w_ready_pct = 30;
      b_delay_max = 6;
      fork
        for (int i = 0; i < 150; i++) begin
          random_data_read(fn(victim + 1 + i % (NumFunc - 1)), SEND_NORMAL, ST_OK);
        end
        begin
          for (int i = 0; i < 40; i++) begin
            // Mark the slot only once its last read is done, whose drop would clear the mark
            while (slot_busy.exists(next_slot)) @(posedge clk_i);
            slot_either[next_slot] = 1'b1;
            random_data_read(victim, SEND_NORMAL, ST_OK);
            repeat ($urandom_range(2, 10)) @(posedge clk_i);
          end
        end
        begin
          repeat (600) @(posedge clk_i);
          #0.1;
          teardown_req[victim] = 1'b1;
        end
      join
      wait_idle(200000);
      teardown_req[victim] = 1'b0;
      $display("  %0d reads of the function dropped", teardown_drops - drops_before);
      slot_either.delete();
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      b_delay_max  = 0;
    end
    check("cpl_teardown_random", func_busy_o == '0);

    // A read that fails on the host writes nothing, even where the device would fail the write
    $display("Test: failed reads over an AXI error");
    base_faults = fault_count;
    begin
      int victim, presented;
      victim = fn(28);
      presented = aw_presented[victim];
      axi_error_lo = longint'(aperture_i[victim].base) + 64'h20_0000;
      axi_error_hi = axi_error_lo + 64'h1000;
      data_read(victim, 64'h3200_0000, 256, 64'h20_0040, SEND_CA, ST_CPL_CA);
      data_read(victim, 64'h3200_1000, 512, 64'h20_0200, SEND_POISON_LAST, ST_POISON);
      data_read(victim, 64'h3200_2000, 128, 64'h20_0600, SEND_NORMAL, ST_AXI_ERR);
      wait_idle(10000);
      axi_error_lo = -1;
      axi_error_hi = -1;
      if (aw_presented[victim] - presented != 1) begin
        error($sformatf("%0d write addresses for one good read", aw_presented[victim] - presented));
      end
      if (faults(FK_AXI_WR) - base_faults[FK_AXI_WR] != 1) error("AXI faults");
      if (faults(FK_CPL_CA) - base_faults[FK_CPL_CA] != 1) error("CA faults");
      if (faults(FK_CPL_POISON) - base_faults[FK_CPL_POISON] != 1) error("poison faults");
    end
    check("cpl_failed_read_no_axi_write", 1'b1);

    // Teardown stops a job's second burst after its first was taken
    $display("Test: teardown between two bursts");
    begin
      int victim, presented;
      longint dev_off, host, first_lo;
      victim = fn(27);
      dev_off = ((dev_next + 64'h1fff) & ~64'hfff) - 64;
      dev_next = dev_off + 1024;
      host = 64'h3300_0000;
      first_lo = longint'(aperture_i[victim].base) + dev_off;
      for (int j = 0; j < 64; j++) allowed[first_lo+j] = host_byte(host + j);
      aw_grants = 0;
      data_read(victim, host, 512, dev_off, SEND_NORMAL, ST_GATE_DROP);
      while (!(axi_awvalid_o && aw_func(axi_awaddr_o) == victim)) @(posedge clk_i);
      #0.1;
      aw_grants = 1;

      // Start the teardown in the cycle the first burst is taken
      #0.1;
      while (!(axi_awvalid_o && axi_awready_i)) begin
        @(posedge clk_i);
        #0.2;
      end
      teardown_req[victim] = 1'b1;
      presented = aw_presented[victim];
      repeat (20) @(posedge clk_i);
      #0.1;
      aw_grants = -1;
      wait_idle(5000);
      teardown_req[victim] = 1'b0;
      if (aw_presented[victim] != presented) error("second burst sent during teardown");
      for (int j = 0; j < 64; j++) begin
        if (!written.exists(first_lo + j)) begin
          error("first burst not written");
          break;
        end
      end
      for (int j = 0; j < 64; j++) begin
        allowed.delete(first_lo + j);
        written.delete(first_lo + j);
      end
      if (lines_released[victim] != lines_issued[victim]) error("lines of the function held");
    end
    check("cpl_teardown_second_burst", func_busy_o == '0);

    // Teardown stops a started job whose address waits behind another function's
    $display("Test: teardown with the address not yet presented");
    begin
      int victim, other, presented;
      victim = fn(26);
      other = fn(25);
      aw_ready_pct = 0;
      w_ready_pct = 0;
      data_read(other, 64'h3400_0000, 64, (dev_next + 63) & ~64'h3f, SEND_NORMAL, ST_OK);
      dev_next += 1024;
      while (!(axi_awvalid_o && aw_func(axi_awaddr_o) == other)) @(posedge clk_i);
      data_read(victim, 64'h3400_1000, 512, dev_next, SEND_NORMAL, ST_GATE_DROP);
      dev_next += 1024;
      wait_sent();
      if (dut.u_drain.u_move.aw_count_q != 2 || !dut.u_drain.u_move.aw_started)
        error("job of the function not started behind the other address");
      #0.1;
      teardown_req[victim] = 1'b1;
      presented = aw_presented[victim];
      repeat (20) @(posedge clk_i);
      #0.1;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      wait_idle(5000);
      teardown_req[victim] = 1'b0;
      if (aw_presented[victim] != presented) error("address sent during teardown");
      if (lines_released[victim] != lines_issued[victim]) error("lines of the function held");
    end
    check("cpl_teardown_address_waiting", func_busy_o == '0);

    // Teardown frees the lines of a job whose address was taken while its beats wait behind
    // another function's beats on a stalled W channel, and the job retires before its response
    $display("Test: teardown flushes a job behind stalled write data");
    begin
      int victim, other, slot, presented, held, cycles, zero_before, writes_before;
      longint dev_off;
      victim = fn(29);
      other = fn(30);
      aw_ready_pct = 100;
      w_ready_pct = 0;
      rc_gap_pct = 0;
      zero_before = zero_beats;
      presented = aw_presented[victim];
      for (int i = 0; i < 2; i++) begin
        dev_off  = (dev_next + 63) & ~64'h3f;
        dev_next = dev_off + 1024;
        data_read(other, 64'h3500_0000 + 64 * i, 64, dev_off, SEND_NORMAL, ST_OK);
      end
      wait_sent();
      slot = next_slot;
      slot_either[slot] = 1'b1;
      dev_off  = (dev_next + 63) & ~64'h3f;
      dev_next = dev_off + 1024;
      data_read(victim, 64'h3500_1000, 512, dev_off, SEND_NORMAL, ST_OK);
      wait_sent();
      repeat (20) @(posedge clk_i);
      held = lines_issued[victim] - lines_released[victim];
      $display("  %0d lines of the function held, %0d of its addresses presented", held,
               aw_presented[victim] - presented);
      if (held == 0 || aw_presented[victim] == presented)
        error("job of the function not waiting with its address taken");
      writes_before = w_beats;
      #0.1;
      teardown_req[victim] = 1'b1;
      cycles = 0;
      while (lines_released[victim] != lines_issued[victim] && cycles < 1000) begin
        @(posedge clk_i);
        cycles++;
      end
      $display("  lines of the function free %0d cycles after teardown, with W stalled", cycles);
      if (cycles > 40) error("lines of the function held behind another function's beats");
      while (func_busy_o[victim] && cycles < 1000) begin
        @(posedge clk_i);
        cycles++;
      end
      $display("  function idle %0d cycles after teardown, with W stalled", cycles);
      if (cycles > 60) error("teardown waited for another function's write data");
      if (slot_either.exists(slot)) error("job of the function not ended as dropped");
      if (w_beats != writes_before) error("W channel moved while stalled");
      #0.1;
      w_ready_pct = 100;
      wait_idle(5000);
      teardown_req[victim] = 1'b0;
      $display("  %0d beats without strobes", zero_beats - zero_before);
      if (zero_beats == zero_before) error("no beat without strobes for the flushed lines");
      slot_either.delete();
      rc_gap_pct = 6;
    end
    check("cpl_teardown_flush_stalled_w", func_busy_o == '0);

    // A job whose address never left retires at once in teardown, although the write response
    // of another function's earlier job is stalled
    $display("Test: teardown retires a job behind another function's stalled address");
    begin
      int victim, other, slot, presented, held, cycles, writes_before;
      longint dev_off;
      victim = fn(31);
      other = fn(32);
      aw_ready_pct = 0;
      w_ready_pct = 0;
      rc_gap_pct = 0;
      presented = aw_presented[victim];
      dev_off = (dev_next + 63) & ~64'h3f;
      dev_next = dev_off + 1024;
      data_read(other, 64'h3600_0000, 64, dev_off, SEND_NORMAL, ST_OK);
      while (!(axi_awvalid_o && aw_func(axi_awaddr_o) == other)) @(posedge clk_i);
      slot = next_slot;
      slot_either[slot] = 1'b1;
      dev_off  = dev_next + 17;
      dev_next = dev_off + 1024;
      data_read(victim, 64'h3600_1000, 512, dev_off, SEND_NORMAL, ST_OK);
      wait_sent();
      repeat (20) @(posedge clk_i);
      held = lines_issued[victim] - lines_released[victim];
      $display("  %0d lines of the function held", held);
      if (held == 0 || !dut.u_drain.u_move.aw_started)
        error("job of the function not started behind the other address");
      writes_before = w_beats;
      #0.1;
      teardown_req[victim] = 1'b1;
      cycles = 0;
      while (func_busy_o[victim] && cycles < 1000) begin
        @(posedge clk_i);
        cycles++;
      end
      $display("  function idle %0d cycles after teardown, with AW and W stalled", cycles);
      if (cycles > 60) error("teardown waited for another function's write");
      if (lines_released[victim] != lines_issued[victim]) error("lines of the function held");
      if (slot_either.exists(slot)) error("job of the function not ended as dropped");
      if (w_beats != writes_before) error("W channel moved while stalled");

      // End the teardown first, so only the retired job keeps its address back
      #0.1;
      teardown_req[victim] = 1'b0;
      repeat (5) @(posedge clk_i);
      #0.1;
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      wait_idle(5000);
      if (aw_presented[victim] != presented) error("address of a retired job sent");
      slot_either.delete();
      rc_gap_pct = 6;
    end
    check("cpl_teardown_retire_behind_address", func_busy_o == '0);

    // A table read is counted against no function
    $display("Test: table read holds no function");
    begin
      req_t r;
      int   walker;
      walker = 1 % NumWalker;
      walk_done.delete();
      walk_err.delete();
      r = '{
          tclass: TC_WALK,
          func: 0,
          qnum: 0,
          owner: walker,
          host: 64'h7200_0040,
          dev_off: 0,
          len: 64,
          epoch: epoch_i[0],
          outcome: ST_OK
      };
      issue(TC_WALK, 0, 0, walker, r.host, 0, 64, epoch_i[0], tag);
      reqs[tag] = r;
      repeat (3) @(posedge clk_i);
      if (func_busy_o[0] || old_busy_o[0]) error("table read counted for the PF");
      epoch_i[0] = !epoch_i[0];
      repeat (3) @(posedge clk_i);
      if (old_busy_o[0]) error("table read counted in the PF's old epoch");
      plan_completions(tag, r, SEND_NORMAL);
      wait_idle(5000);
      if (!walk_done.exists(walker) || walk_err[walker]) error("table read not delivered");
      epoch_i[0] = !epoch_i[0];
      walk_done.delete();
      walk_err.delete();
      reqs.delete(tag);
    end
    check("cpl_walk_no_function", 1'b1);

    // Everything returned
    $display("Test: quota returned");
    for (int f = 0; f < NumFunc; f++) begin
      if (lines_released[f] != lines_issued[f]) begin
        error($sformatf("function %0d lines %0d of %0d", f, lines_released[f], lines_issued[f]));
      end
    end
    if (dut.u_tags.u_data_pool.free_o != NumDataTag) error("data tags missing");
    if (dut.u_tags.u_fetch_pool.free_o != NumFetchTag) error("fetch tags missing");
    check("cpl_quota_returned", lines_out == 0);

    // Reset in the middle of traffic, then use every port in the first cycle after it
    $display("Test: reset in traffic");
    begin
      int got;
      w_ready_pct = 50;
      fork
        for (int i = 0; i < 200 && !flush; i++) begin
          random_data_read($urandom_range(NumFunc - 1), SEND_NORMAL, ST_OK);
        end
        begin
          repeat (1500) @(posedge clk_i);
          #0.1;
          flush  = 1'b1;
          rst_ni = 1'b0;
        end
      join
      repeat (5) @(posedge clk_i);
      reqs.delete();
      tlp_queue.delete();
      send_tags.delete();
      allowed.delete();
      written.delete();
      slot_expect.delete();
      slot_busy.delete();
      aw_queue.delete();
      b_queue.delete();
      lines_out = 0;
      for (int f = 0; f < NumFunc; f++) begin
        lines_issued[f] = 0;
        lines_released[f] = 0;
        tags_released[f] = 0;
        tags_out[f] = 0;
      end
      w_ready_pct = 100;
      #0.1;
      flush = 1'b0;
      rst_ni = 1'b1;
      got = done_count;
      fork
        data_read(fn(20), 64'ha000_0000, 512, dev_next, SEND_NORMAL, ST_OK);
        begin
          do begin
            @(posedge clk_i);
            #0.1;
          end while (!init_done_o);
          if (!rc_ready_o) error("RC not ready in the first cycle after init");
          reg_valid_i = 1'b1;
          reg_req_i = '{
              func: '0,
              mgmt: 1'b1,
              addr: MgCplTimeout,
              write: 1'b0,
              wdata: '0,
              wstrb: 8'hff
          };
          @(posedge clk_i);
          if (!reg_ack_o || reg_rsp_o.rdata != 64'h4000) error("register after reset");
          #0.1;
          reg_valid_i = 1'b0;
        end
      join
      dev_next += 1024;
      wait_idle(10000);
      if (done_count != got + 1) error("read after reset did not finish");
      if (lines_released[fn(20)] != 8) error("lines after reset");
      if (dut.u_tags.u_data_pool.free_o != NumDataTag) error("data tags after reset");
    end
    check("cpl_reset_in_traffic", 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(ClkPeriod * 3000000);
    $display("TIMEOUT");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
