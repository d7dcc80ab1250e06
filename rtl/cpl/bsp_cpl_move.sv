// Drain jobs to AXI writes

`include "bsp_assert.svh"

module bsp_cpl_move
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input func_mask_t func_teardown_i,
    input func_mask_t func_teardown_start_i,

    // Jobs and their write addresses
    input  logic                               job_push_i,
    input  job_t                               job_i,
    output logic      [$clog2(JobDepth+1)-1:0] job_count_o,
    input  logic                               aw_push_i,
    input  aw_entry_t                          aw_i,
    output logic      [ $clog2(AwDepth+1)-1:0] aw_count_o,

    // Jobs of a function in teardown that have not started
    output logic         drop_valid_o,
    output purge_entry_t drop_o,
    input  logic         drop_take_i,

    // Job starts in order, a dropped job without a response
    output logic start_o,
    output logic start_dropped_o,

    // Bursts sent for each write address, in job order
    output logic       sent_valid_o,
    output logic [1:0] sent_o,

    // Job progress by response place
    output logic ended_valid_o,
    output seq_t ended_seq_o,
    output logic flushed_valid_o,
    output seq_t flushed_seq_o,
    output logic issued_valid_o,
    output seq_t issued_seq_o,
    output seq_t aw_seq_next_o,
    input  logic aw_early_next_i,

    // Line buffer
    input  logic                   list_block_i,
    output logic                   list_read_o,
    output tag_t                   list_tag_o,
    output logic  [LineIndexW-1:0] list_index_o,
    input  line_t                  list_line_i,
    output logic                   read_req_o,
    output line_t                  read_line_o,
    input  logic                   read_grant_i,
    input  data_t                  read_data_i,
    output logic                   free_o,
    output line_t                  free_line_o,

    // Tag return, held back in a cycle the purge takes the return port
    input  logic     end_block_i,
    output logic     end_valid_o,
    output job_end_t end_o,

    // AXI write address and data
    output logic                   axi_awvalid_o,
    input  logic                   axi_awready_i,
    output logic      [AxiIdW-1:0] axi_awid_o,
    output dev_addr_t              axi_awaddr_o,
    output logic      [       7:0] axi_awlen_o,
    output logic      [       2:0] axi_awsize_o,
    output logic      [       1:0] axi_awburst_o,
    output logic                   axi_wvalid_o,
    input  logic                   axi_wready_i,
    output data_t                  axi_wdata_o,
    output strb_t                  axi_wstrb_o,
    output logic                   axi_wlast_o
);

  localparam int unsigned WDepth = 4;
  localparam int unsigned BurstDepth = 16;
  localparam int unsigned JobPtrW = $clog2(JobDepth);
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned OwedW = $clog2(MaxReqBeats + 1);
  localparam int unsigned AwPtrW = $clog2(AwDepth);
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);
  localparam logic [AxiIdW-1:0] WriteId = '0;

  typedef struct packed {
    seq_t seq;
    tag_t tag;
    func_t func;
    logic quar;
    logic [LineCntW-1:0] charged;
    logic has_line;
    logic read;
    logic out;
    logic [5:0] shift;
    logic [6:0] lo;
    logic [6:0] hi;
    logic wlast;
    logic job_last;
  } item_t;

  typedef struct packed {
    logic out;
    logic [5:0] shift;
    logic [6:0] lo;
    logic [6:0] hi;
    logic wlast;
  } beat_item_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } w_beat_t;

  // Job queue
  job_t [JobDepth-1:0] job_q;
  logic [JobDepth-1:0] dropped_q;
  logic [JobPtrW-1:0] job_head_q, job_tail_q;
  logic [JobCountW-1:0] job_count_q;
  logic [JobDepth-1:0] drop_candidate;
  logic [JobPtrW-1:0] drop_index;
  job_t job;
  logic job_valid, job_dropped, job_pop, skip;
  logic unused_job;

  // Items
  logic [ItemW-1:0] item_q;
  logic live, r_fire, start_hold;
  item_t r_item;
  logic b_valid_q, b_go, b_ok, b_flush, credit_ok;
  item_t b_q;
  logic [MaxReqBeats-1:0] owed_last_q;
  logic [OwedW-1:0] owed_count_q;
  logic owed_push, owed_pop;
  logic d_valid_q;
  beat_item_t d_q;
  logic e_valid_q;
  beat_item_t e_q;
  data_t e_data_q, prev_q;
  logic end_valid_q;
  job_end_t end_q;
  seq_t end_seq_q;

  // Address and data queues
  aw_entry_t [AwDepth-1:0] aw_q;
  logic [AwDepth-1:0] aw_dropped_q;
  logic [AwPtrW-1:0] aw_head_q, aw_tail_q, aw_start_q;
  logic [AwCountW-1:0] aw_count_q, aw_started_q, aw_started_next;
  aw_entry_t aw_head;
  logic aw_mark, aw_started, aw_pop;
  logic aw_live, aw_cut, aw_fire, aw_last;
  logic aw_second_q, aw_shown_q, aw_sent_q, aw_teardown_q, aw_early_q, aw_valid_q;
  logic aw_live_next, aw_shown_next, aw_teardown_next, aw_valid_next;
  logic w_in, w_ready, w_valid, w_take;
  w_beat_t w_d, w_head;
  logic [$clog2(WDepth+1)-1:0] w_count;
  logic burst_push, burst_ready, burst_valid, burst_send, burst_pop;

  function automatic logic [JobPtrW-1:0] next_job(logic [JobPtrW-1:0] pointer);
    return (pointer == JobPtrW'(JobDepth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [AwPtrW-1:0] next_aw(logic [AwPtrW-1:0] pointer);
    return (pointer == AwPtrW'(AwDepth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Hold jobs in order
  assign job = job_q[job_head_q];
  assign job_valid = (job_count_q != '0);
  assign job_dropped = dropped_q[job_head_q];
  assign job_count_o = job_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_head_q  <= '0;
      job_tail_q  <= '0;
      job_count_q <= '0;
      dropped_q   <= '0;
    end else begin
      if (job_push_i) begin
        job_tail_q <= next_job(job_tail_q);
        dropped_q[job_tail_q] <= 1'b0;
      end
      if (job_pop) job_head_q <= next_job(job_head_q);
      if (drop_take_i) dropped_q[drop_index] <= 1'b1;
      job_count_q <= job_count_q + JobCountW'(job_push_i) - JobCountW'(job_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_push_i) job_q[job_tail_q] <= job_i;
  end

  // Find a waiting job whose function is in teardown. The job at the head is committed once its
  // first item has gone.
  always_comb begin
    drop_index = '0;
    for (int e = JobDepth - 1; e >= 0; e--) begin
      logic [JobPtrW-1:0] offset;
      offset = JobPtrW'(e) - job_head_q;
      drop_candidate[e] = (32'(offset) < 32'(job_count_q)) && !dropped_q[e]
                          && func_teardown_i[job_q[e].func]
                          && !(JobPtrW'(e) == job_head_q && item_q != '0);
      if (drop_candidate[e]) drop_index = JobPtrW'(e);
    end
  end

  assign drop_valid_o = (drop_candidate != '0);
  assign drop_o = '{
          tag: job_q[drop_index].tag,
          func: job_q[drop_index].func,
          slot: job_q[drop_index].slot,
          status: purge_status(job_q[drop_index].kind),
          quar: job_q[drop_index].quar,
          nlines: job_q[drop_index].nlines,
          charged: job_q[drop_index].charged
      };

  // Walk the job's items. A job of a function in teardown waits to be dropped.
  assign skip = job_valid && job_dropped;
  assign unused_job = ^{job.slot, job.kind};
  assign live = job_valid && !job_dropped && !(item_q == '0 && func_teardown_i[job.func]);

  always_comb begin
    logic [BeatCountW-1:0] beat;
    logic first_beat, last_beat;
    beat = BeatCountW'(item_q) - BeatCountW'(job.lead);
    first_beat = (beat == '0);
    last_beat = (beat == job.nbeats - 1'b1);
    r_item = '{
        seq: job.seq,
        tag: job.tag,
        func: job.func,
        quar: job.quar,
        charged: job.charged,
        has_line: (item_q < ItemW'(job.nlines)),
        read: (item_q < ItemW'(job.nlines)) && !job.discard,
        out: !job.discard && (item_q >= ItemW'(job.lead)) && (beat < job.out_beats),
        shift: job.shift,
        lo: first_beat ? 7'(job.dev_lo) : 7'd0,
        hi: last_beat ? job.last_hi : 7'd64,
        wlast: last_beat || (beat == job.first_burst - 1'b1),
        job_last: (item_q == job.items - 1'b1)
    };
  end

  // Start no job while beats owed by a flushed one are still to enter the W queue, so the owed
  // beats are always those of the last job started
  assign start_hold = (item_q == '0) && ((owed_count_q != '0) || b_flush);
  assign r_fire = live && (!b_valid_q || b_go) && !list_block_i && !start_hold;
  assign job_pop = skip || (r_fire && r_item.job_last);
  assign start_o = skip || (r_fire && item_q == '0);
  assign start_dropped_o = skip;
  assign list_read_o = r_fire && r_item.has_line;
  assign list_tag_o = job.tag;
  assign list_index_o = LineIndexW'(item_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) item_q <= '0;
    else if (r_fire) item_q <= r_item.job_last ? '0 : item_q + 1'b1;
  end

  // Read the line when the W queue has room. An item of a function in teardown frees its line
  // without reading it or waiting for room, because other functions' beats ahead of it in the W
  // queue can wait on the subordinate for any time. Its beat is owed as a beat with no strobe.
  assign credit_ok = (32'(w_count) + 32'(d_valid_q) + 32'(e_valid_q) + 32'(owed_count_q) < WDepth);
  assign b_flush = b_valid_q && func_teardown_i[b_q.func];
  assign b_ok = b_valid_q && (credit_ok || b_flush) && !(b_q.job_last && end_block_i);
  assign read_req_o = b_ok && b_q.read && !b_flush;
  assign read_line_o = list_line_i;
  assign b_go = b_ok && (!b_q.read || b_flush || read_grant_i);
  assign free_o = b_go && b_q.has_line;
  assign free_line_o = list_line_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      d_valid_q   <= 1'b0;
      e_valid_q   <= 1'b0;
      end_valid_q <= 1'b0;
    end else begin
      if (r_fire) b_valid_q <= 1'b1;
      else if (b_go) b_valid_q <= 1'b0;
      d_valid_q   <= b_go && !b_flush;
      e_valid_q   <= d_valid_q;
      end_valid_q <= b_go && b_q.job_last;
    end
  end

  // Report the lines charged at issue rather than those written, because the scheduler counted
  // every line the request touches.
  always_ff @(posedge clk_i) begin
    if (r_fire) b_q <= r_item;
    if (b_go) begin
      d_q <= '{out: b_q.out, shift: b_q.shift, lo: b_q.lo, hi: b_q.hi, wlast: b_q.wlast};
    end
    if (d_valid_q) e_q <= d_q;
    if (d_valid_q) e_data_q <= read_data_i;
    if (e_valid_q) prev_q <= e_data_q;
    if (b_go && b_q.job_last) begin
      end_q <= '{tag: b_q.tag, func: b_q.func, quar: b_q.quar, lines: b_q.charged};
      end_seq_q <= b_q.seq;
    end
  end

  assign end_valid_o = end_valid_q;
  assign end_o = end_q;
  assign ended_valid_o = end_valid_q;
  assign ended_seq_o = end_seq_q;
  assign flushed_valid_o = b_go && b_flush;
  assign flushed_seq_o = b_q.seq;

  // Queue the owed beats in order. They enter the W queue once the beats already read have.
  assign owed_push = b_go && b_flush && b_q.out;
  assign owed_pop = (owed_count_q != '0) && !d_valid_q && !e_valid_q && w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_last_q  <= '0;
      owed_count_q <= '0;
    end else begin
      logic [MaxReqBeats-1:0] last;
      logic [OwedW-1:0] count;
      last  = owed_pop ? (owed_last_q >> 1) : owed_last_q;
      count = owed_count_q - OwedW'(owed_pop);
      if (owed_push) last[count] = b_q.wlast;
      owed_last_q  <= last;
      owed_count_q <= count + OwedW'(owed_push);
    end
  end

  // Rotate to device alignment
  always_comb begin
    w_d.data = (e_q.shift == '0) ? e_data_q : DataW'({e_data_q, prev_q} >> (8 * e_q.shift));
    w_d.strb = ({DataBytes{1'b1}} << e_q.lo) & ({DataBytes{1'b1}} >> (7'd64 - e_q.hi));
    w_d.last = e_q.wlast;
    if (owed_pop) w_d = '{data: '0, strb: '0, last: owed_last_q[0]};
  end

  assign w_in = (e_valid_q && e_q.out) || owed_pop;

  bsp_fifo #(
      .Width($bits(w_beat_t)),
      .Depth(WDepth)
  ) u_w (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (w_in),
      .in_ready_o (w_ready),
      .in_data_i  (w_d),
      .out_valid_o(w_valid),
      .out_ready_i(w_take),
      .out_data_o (w_head),
      .count_o    (w_count)
  );

  // Pass each burst's beats to W once its address is presented, or discard them for a burst
  // that teardown stopped
  bsp_fifo #(
      .Width(1),
      .Depth(BurstDepth)
  ) u_burst (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (burst_push),
      .in_ready_o (burst_ready),
      .in_data_i  (!aw_cut),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_send),
      .count_o    ()
  );

  assign w_take = w_valid && burst_valid && (!burst_send || axi_wready_i);
  assign burst_pop = w_take && w_head.last;

  assign axi_wvalid_o = w_valid && burst_valid && burst_send;
  assign axi_wdata_o  = w_head.data;
  assign axi_wstrb_o  = w_head.strb;
  assign axi_wlast_o  = w_head.last;

  // Hold the write addresses in job order, each marked as dropped or not when its job starts
  assign aw_mark = start_o && !job.discard;
  assign aw_head = aw_q[aw_head_q];
  assign aw_count_o = aw_count_q;
  assign aw_started = (aw_started_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_head_q    <= '0;
      aw_tail_q    <= '0;
      aw_start_q   <= '0;
      aw_count_q   <= '0;
      aw_started_q <= '0;
      aw_dropped_q <= '0;
    end else begin
      if (aw_push_i) aw_tail_q <= next_aw(aw_tail_q);
      if (aw_mark) begin
        aw_start_q <= next_aw(aw_start_q);
        aw_dropped_q[aw_start_q] <= skip;
      end
      if (aw_pop) aw_head_q <= next_aw(aw_head_q);
      aw_count_q   <= aw_count_q + AwCountW'(aw_push_i) - AwCountW'(aw_pop);
      aw_started_q <= aw_started_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_push_i) aw_q[aw_tail_q] <= aw_i;
  end

  // Present no burst whose function is in teardown or whose job has retired. A burst once
  // presented stays until taken, as AXI requires, so the check is made only before its first
  // cycle. AWVALID leaves a flop, so both checks are looked up a cycle ahead for the address that
  // will then be at the head.
  assign aw_live = aw_started && !aw_dropped_q[aw_head_q];
  assign aw_cut = aw_live && !aw_shown_q && (aw_teardown_q || aw_early_q);
  assign aw_last = aw_second_q || aw_head.second_burst == '0;
  assign axi_awvalid_o = aw_valid_q;
  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign axi_awid_o = WriteId;
  assign axi_awaddr_o = aw_second_q ? {aw_head.next_page, 12'b0} : {aw_head.line_addr, 6'b0};
  assign axi_awlen_o = 8'(aw_second_q ? aw_head.second_burst : aw_head.first_burst) - 8'd1;
  assign axi_awsize_o = 3'd6;
  assign axi_awburst_o = 2'b01;
  assign aw_pop = (aw_started && aw_dropped_q[aw_head_q]) || ((aw_fire || aw_cut) && aw_last);
  assign burst_push = aw_cut || (axi_awvalid_o && !aw_shown_q);

  // Form the next state of the head. An address pushed in this cycle belongs to a job that has not
  // started, so it cannot be live in the next cycle, and only addresses already held are looked
  // up. Both lookups are made for the head and for the address after it, and the pop selects.
  always_comb begin
    logic [AwPtrW-1:0] after;
    logic [AwCountW-1:0] started_left;
    logic dropped;
    func_mask_t stopping;
    after = next_aw(aw_head_q);
    started_left = aw_started_q - AwCountW'(aw_pop);
    stopping = func_teardown_i | func_teardown_start_i;
    aw_started_next = started_left + AwCountW'(aw_mark);
    if (started_left == '0) dropped = skip;
    else dropped = aw_pop ? aw_dropped_q[after] : aw_dropped_q[aw_head_q];
    aw_live_next = (aw_started_next != '0) && !dropped;
    aw_shown_next = axi_awvalid_o && !axi_awready_i;
    aw_seq_next_o = aw_pop ? aw_q[after].seq : aw_head.seq;
    aw_teardown_next = aw_pop ? stopping[aw_q[after].func] : stopping[aw_head.func];
  end

  assign aw_valid_next = aw_shown_next || (aw_live_next && !aw_teardown_next && !aw_early_next_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_second_q   <= 1'b0;
      aw_shown_q    <= 1'b0;
      aw_sent_q     <= 1'b0;
      aw_teardown_q <= 1'b0;
      aw_early_q    <= 1'b0;
      aw_valid_q    <= 1'b0;
    end else begin
      aw_shown_q    <= aw_shown_next;
      aw_teardown_q <= aw_teardown_next;
      aw_early_q    <= aw_early_next_i;
      aw_valid_q    <= aw_valid_next;
      if (aw_pop) begin
        aw_second_q <= 1'b0;
        aw_sent_q   <= 1'b0;
      end else if (aw_fire || aw_cut) begin
        aw_second_q <= 1'b1;
        aw_sent_q   <= aw_fire;
      end
    end
  end

  // Report the bursts sent when the address entry leaves, and each burst when first presented
  assign sent_valid_o = aw_pop;
  assign sent_o = 2'(aw_sent_q) + 2'(aw_fire);
  assign issued_valid_o = axi_awvalid_o && !aw_shown_q;
  assign issued_seq_o = aw_head.seq;

`ifndef SYNTHESIS
  // Pair W bursts with AW lengths in order. The subordinate may take a whole W burst before its
  // address, so lengths wait on whichever side came first.
  logic [7:0] aw_lens_q[$];
  logic [8:0] w_lens_q[$];
  logic [8:0] w_beats_q;
  logic w_end, w_len_ok, aw_len_ok;
  seq_t aw_seq_ahead_q;

  always_ff @(posedge clk_i) aw_seq_ahead_q <= aw_seq_next_o;

  assign w_end = axi_wvalid_o && axi_wready_i && axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lens_q.delete();
      w_lens_q.delete();
      w_beats_q <= '0;
    end else begin
      if (aw_fire && w_end) begin
        if (aw_lens_q.size() != 0) begin
          void'(aw_lens_q.pop_front());
          aw_lens_q.push_back(axi_awlen_o);
        end else if (w_lens_q.size() != 0) begin
          void'(w_lens_q.pop_front());
          w_lens_q.push_back(w_beats_q);
        end
      end else if (aw_fire) begin
        if (w_lens_q.size() != 0) void'(w_lens_q.pop_front());
        else aw_lens_q.push_back(axi_awlen_o);
      end else if (w_end) begin
        if (aw_lens_q.size() != 0) void'(aw_lens_q.pop_front());
        else w_lens_q.push_back(w_beats_q);
      end
      if (axi_wvalid_o && axi_wready_i) w_beats_q <= axi_wlast_o ? '0 : w_beats_q + 1'b1;
    end
  end

  always_comb begin
    logic check;
    logic [8:0] len;
    check = 1'b0;
    len = '0;
    if (aw_lens_q.size() != 0) begin
      check = 1'b1;
      len = 9'(aw_lens_q[0]);
    end else if (aw_fire && w_lens_q.size() == 0) begin
      check = 1'b1;
      len = 9'(axi_awlen_o);
    end
    w_len_ok = !check || (w_beats_q <= len && axi_wlast_o == (w_beats_q == len));
    aw_len_ok = (w_lens_q.size() == 0) || (w_lens_q[0] == 9'(axi_awlen_o));
  end

  `BSP_ASSERT_STABLE(AwStable, axi_awvalid_o, axi_awready_i, {axi_awaddr_o, axi_awlen_o, axi_awid_o
                     })
  `BSP_ASSERT_STABLE(WStable, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wstrb_o, axi_wlast_o})
  `BSP_ASSERT(WCountMatchesLen, axi_wvalid_o |-> w_len_ok)
  `BSP_ASSERT(AwLenMatchesW, axi_awvalid_o && axi_awready_i |-> aw_len_ok)
  `BSP_ASSERT(AwInsidePage, axi_awvalid_o |-> 32'(axi_awaddr_o[11:6]) + 32'(axi_awlen_o) < 64)
  `BSP_ASSERT(JobNoOverflow, job_push_i |-> job_count_q != JobCountW'(JobDepth))
  `BSP_ASSERT(AwNoOverflow, aw_push_i |-> aw_count_q != AwCountW'(AwDepth))
  `BSP_ASSERT(WNoOverflow, w_in |-> w_ready)
  `BSP_ASSERT(AwMarkHasEntry, aw_mark |-> aw_started_q != aw_count_q)
  `BSP_ASSERT(BurstNoOverflow, burst_push |-> burst_ready)
  `BSP_ASSERT(AwCutNotShown, aw_cut |-> !aw_shown_q && !axi_awvalid_o)
  `BSP_ASSERT(AwShownHeld, aw_shown_q |-> axi_awvalid_o)
  `BSP_ASSERT(AwValidFormed, axi_awvalid_o == (aw_live && !aw_cut))
  `BSP_ASSERT(AwNotInTeardown, axi_awvalid_o && !aw_shown_q |-> !func_teardown_i[aw_head.func])
  `BSP_ASSERT(AwTeardownKept, aw_live && func_teardown_i[aw_head.func] |-> aw_teardown_q)
  `BSP_ASSERT(AwTeardownExact,
              aw_live && !aw_early_q |-> aw_teardown_q == func_teardown_i[aw_head.func])
  `BSP_ASSERT(AwSeqAhead, aw_live |-> aw_seq_ahead_q == aw_head.seq)
  `BSP_ASSERT(DropNotStarted, skip |-> item_q == '0)
  `BSP_ASSERT(DropTakeValid, drop_take_i |-> drop_valid_o)
  `BSP_ASSERT(CommittedLive, item_q != '0 |-> job_valid && !job_dropped)
  `BSP_ASSERT(OwedInRange, 32'(owed_count_q) <= MaxReqBeats)
  `BSP_ASSERT(OwedLastJob, owed_count_q != '0 |-> !(b_go && !b_flush))
  `BSP_ASSERT(OwedBeforeStart, start_o && !skip |-> owed_count_q == '0)
  `BSP_ASSERT(FlushNoRead, b_flush |-> !read_req_o)
  `BSP_ASSERT_KNOWN(AwValidKnown, axi_awvalid_o)
  `BSP_ASSERT_KNOWN(WValidKnown, axi_wvalid_o)
`endif

endmodule
