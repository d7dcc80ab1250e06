// Write responses and request retirement

`include "bsp_assert.svh"

module bsp_cpl_retire
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input func_mask_t func_teardown_i,

    // Responses each job waits for
    input  logic                                  resp_push_i,
    input  resp_entry_t                           resp_i,
    output seq_t                                  resp_seq_o,
    output logic        [$clog2(RespDepth+1)-1:0] resp_count_o,

    // Job progress by place: items ended, items flushed by teardown, an address presented
    input logic ended_valid_i,
    input seq_t ended_seq_i,
    input logic flushed_valid_i,
    input seq_t flushed_seq_i,
    input logic issued_valid_i,
    input seq_t issued_seq_i,

    // Whether the job owning the address at the head of the AW queue in the next cycle will
    // have retired by then
    input  seq_t aw_seq_next_i,
    output logic aw_early_next_o,

    // Job starts in order, a dropped job without a response
    input logic start_i,
    input logic start_dropped_i,

    // Bursts sent for each job with a write address, fewer when teardown stopped one
    input logic       sent_valid_i,
    input logic [1:0] sent_i,

    // AXI write response
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,
    input  logic [AxiIdW-1:0] axi_bid_i,
    input  logic [       1:0] axi_bresp_i,

    // Request done
    output logic      done_valid_o,
    output req_done_t done_o,
    output func_t     done_func_o,
    output logic      fault_valid_o,
    output fault_t    fault_o
);

  localparam int unsigned CountW = $clog2(RespDepth + 1);

  logic resp_ready, resp_valid, resp_pop;
  resp_entry_t resp_head;
  resp_entry_t resp_q[RespDepth];
  seq_t head_q, tail_q;
  logic [CountW-1:0] count_q;
  logic [RespDepth-1:0] valid_q, ended_q, flushed_q, issued_q, early_q, early_d, head_mask;
  logic [RespDepth-1:0] candidate, candidate_q, fire_set;
  logic early_fire, head_silent;
  seq_t early_seq;
  slot_t early_slot;
  func_t early_func;
  status_e early_status;
  logic start_valid, start_dropped, start_ready;
  logic sent_valid, sent_ready, sent_pop, need_sent, head_valid, cut;
  logic [1:0] sent;

  logic [1:0] b_count_q;
  logic b_err_q;
  logic b_take, b_error;
  logic done_valid_q, fault_valid_q;
  req_done_t done_q;
  func_t done_func_q;
  fault_t fault_q;
  status_e done_status;

  function automatic seq_t next_seq(seq_t seq);
    return (seq == SeqW'(RespDepth - 1)) ? '0 : seq + 1'b1;
  endfunction

  // Hold responses in job order, each addressable by its place
  assign resp_ready = (count_q != CountW'(RespDepth));
  assign resp_valid = (count_q != '0);
  assign resp_head = resp_q[head_q];
  assign resp_seq_o = tail_q;
  assign resp_count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      valid_q <= '0;
      ended_q <= '0;
      flushed_q <= '0;
      issued_q <= '0;
      early_q <= '0;
    end else begin
      if (ended_valid_i) ended_q[ended_seq_i] <= 1'b1;
      if (flushed_valid_i) flushed_q[flushed_seq_i] <= 1'b1;
      if (issued_valid_i) issued_q[issued_seq_i] <= 1'b1;
      early_q <= early_d;
      if (resp_pop) begin
        head_q <= next_seq(head_q);
        valid_q[head_q] <= 1'b0;
      end
      if (resp_push_i) begin
        tail_q <= next_seq(tail_q);
        valid_q[tail_q] <= 1'b1;
        ended_q[tail_q] <= 1'b0;
        flushed_q[tail_q] <= 1'b0;
        issued_q[tail_q] <= 1'b0;
      end
      count_q <= count_q + CountW'(resp_push_i) - CountW'(resp_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_push_i) resp_q[tail_q] <= resp_i;
  end

  // Retire a torn-down function's job out of order once its items have ended, so the function
  // never waits for writes ahead of its own on AXI. Only a job at the head whose burst was
  // presented waits for its response, because the subordinate alone holds it. A retired entry
  // stays in place to keep the response order, takes the response of any burst presented and
  // later leaves without a done. A function stays in teardown until this done, so the
  // candidates are registered to shorten the path.
  always_comb begin
    for (int s = 0; s < RespDepth; s++) begin
      candidate[s] = valid_q[s] && ended_q[s] && !early_q[s] && func_teardown_i[resp_q[s].func]
                     && !(issued_q[s] && SeqW'(s) == head_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) candidate_q <= '0;
    else candidate_q <= candidate;
  end

  assign head_mask = RespDepth'(1) << head_q;
  assign fire_set = candidate_q & valid_q & ~early_q & ~(issued_q & head_mask);

  always_comb begin
    early_seq = '0;
    for (int s = RespDepth - 1; s >= 0; s--) begin
      if (fire_set[s]) early_seq = SeqW'(s);
    end
  end

  assign early_fire = (fire_set != '0);
  assign early_slot = resp_q[early_seq].slot;
  assign early_func = resp_q[early_seq].func;
  assign early_status = resp_q[early_seq].status;

  // Form the early marks of the next cycle, for the AW queue to look up ahead
  always_comb begin
    early_d = early_q;
    if (early_fire) early_d[early_seq] = 1'b1;
    if (resp_push_i) early_d[tail_q] = 1'b0;
  end

  assign aw_early_next_o = early_d[aw_seq_next_i];

  // Record job starts in job order
  bsp_fifo #(
      .Width(1),
      .Depth(RespDepth)
  ) u_start (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (start_i),
      .in_ready_o (start_ready),
      .in_data_i  (start_dropped_i),
      .out_valid_o(start_valid),
      .out_ready_i(resp_pop),
      .out_data_o (start_dropped),
      .count_o    ()
  );

  // Record the bursts each write address sent, in job order
  bsp_fifo #(
      .Width(2),
      .Depth(RespDepth)
  ) u_sent (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (sent_valid_i),
      .in_ready_o (sent_ready),
      .in_data_i  (sent_i),
      .out_valid_o(sent_valid),
      .out_ready_i(sent_pop),
      .out_data_o (sent),
      .count_o    ()
  );

  // Retire requests on their last response. The purge has already retired a dropped job. Take
  // responses before the count of bursts sent is known, because the subordinate may hold the
  // second address until the first response is taken.
  assign head_valid = resp_valid && start_valid;
  assign need_sent = (resp_head.bursts != '0);
  assign cut = need_sent && (sent != resp_head.bursts);
  assign axi_bready_o = head_valid && need_sent && !start_dropped
                        && !(sent_valid && b_count_q == sent);
  assign b_take = axi_bvalid_i && axi_bready_o;
  assign b_error = b_err_q || (b_take && axi_bresp_i[1]);

  // Retire a job only after its items have ended, so its done never comes before its tag and
  // lines are returned. An early done takes the done port, so a head that reports its own waits
  // one cycle.
  assign head_silent = start_dropped || early_q[head_q];
  assign resp_pop = head_valid && (start_dropped || ended_q[head_q])
                    && (!need_sent || (sent_valid && b_count_q + 2'(b_take) == sent))
                    && !(early_fire && !head_silent);
  assign sent_pop = resp_pop && need_sent;

  // End a job whose bursts or items teardown stopped as a dropped read
  always_comb begin
    if (b_error) done_status = ST_AXI_ERR;
    else if ((cut || flushed_q[head_q]) && resp_head.status == ST_OK) done_status = ST_GATE_DROP;
    else done_status = resp_head.status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_count_q <= '0;
      b_err_q <= 1'b0;
      done_valid_q <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      if (resp_pop) begin
        b_count_q <= '0;
        b_err_q   <= 1'b0;
      end else if (b_take) begin
        b_count_q <= b_count_q + 1'b1;
        b_err_q   <= b_error;
      end
      done_valid_q <= (resp_pop && !head_silent) || early_fire;
      fault_valid_q <= resp_pop && !head_silent
                       && (done_status == ST_AXI_ERR || done_status == ST_APERTURE);
    end
  end

  // Report an early done as the purge would, with no fault
  always_ff @(posedge clk_i) begin
    if (early_fire) begin
      done_q <= '{
          slot: early_slot,
          status: (early_status == ST_OK || early_status == ST_APERTURE) ? ST_GATE_DROP : early_status
      };
      done_func_q <= early_func;
    end else if (resp_pop) begin
      done_q <= '{slot: resp_head.slot, status: done_status};
      done_func_q <= resp_head.func;
      fault_q <= '{
          func: resp_head.func,
          qnum: resp_head.qnum,
          kind: (done_status == ST_AXI_ERR) ? FK_AXI_WR : FK_APERTURE,
          addr: 64'(resp_head.addr)
      };
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign done_func_o = done_func_q;
  assign fault_valid_o = fault_valid_q;
  assign fault_o = fault_q;

  logic unused_inputs;
  assign unused_inputs = ^{axi_bid_i, axi_bresp_i[0]};

`ifndef SYNTHESIS
  seq_t aw_seq_ahead_q;
  logic aw_early_ahead_q;

  always_ff @(posedge clk_i) begin
    aw_seq_ahead_q   <= aw_seq_next_i;
    aw_early_ahead_q <= aw_early_next_o;
  end

  `BSP_ASSERT(AwEarlyAhead, aw_early_ahead_q == early_q[aw_seq_ahead_q])
  `BSP_ASSERT(RespNoOverflow, resp_push_i |-> resp_ready)
  `BSP_ASSERT(EndedInQueue, ended_valid_i |-> valid_q[ended_seq_i])
  `BSP_ASSERT(FlushedInQueue, flushed_valid_i |-> valid_q[flushed_seq_i])
  `BSP_ASSERT(IssuedInQueue, issued_valid_i |-> valid_q[issued_seq_i])
  `BSP_ASSERT(EarlyNeverIssued, issued_valid_i |-> !early_q[issued_seq_i])
  `BSP_ASSERT(EarlyOnlyTeardown, early_fire |-> func_teardown_i[early_func])
  `BSP_ASSERT(DroppedNeverEnded, head_valid && start_dropped |-> !ended_q[head_q])
  `BSP_ASSERT(StartNoOverflow, start_i |-> start_ready)
  `BSP_ASSERT(SentNoOverflow, sent_valid_i |-> sent_ready)
  `BSP_ASSERT(SentNoMore, head_valid && need_sent && sent_valid |-> sent <= resp_head.bursts)
  `BSP_ASSERT(SentNoneDropped, head_valid && start_dropped && need_sent && sent_valid |->
              sent == '0)
  `BSP_ASSERT(BCountInJob, head_valid |-> b_count_q <= resp_head.bursts)
  `BSP_ASSERT(BOnlyExpected, axi_bvalid_i |-> resp_valid)
  `BSP_ASSERT_KNOWN(BReadyKnown, axi_bready_o)
  `BSP_ASSERT_KNOWN(DoneValidKnown, done_valid_o)
`endif

endmodule
