// Write responses and request retirement

`include "bsp_assert.svh"

module bsp_cpl_retire
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Responses each job waits for
    input  logic                                  resp_push_i,
    input  resp_entry_t                           resp_i,
    output logic        [$clog2(RespDepth+1)-1:0] resp_count_o,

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

  logic resp_ready, resp_valid, resp_pop;
  resp_entry_t resp_head;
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

  bsp_fifo #(
      .Width($bits(resp_entry_t)),
      .Depth(RespDepth)
  ) u_resp (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (resp_push_i),
      .in_ready_o (resp_ready),
      .in_data_i  (resp_i),
      .out_valid_o(resp_valid),
      .out_ready_i(resp_pop),
      .out_data_o (resp_head),
      .count_o    (resp_count_o)
  );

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
  assign resp_pop = head_valid
                    && (!need_sent || (sent_valid && b_count_q + 2'(b_take) == sent));
  assign sent_pop = resp_pop && need_sent;

  // End a job whose bursts teardown stopped as a dropped read
  always_comb begin
    if (b_error) done_status = ST_AXI_ERR;
    else if (cut && resp_head.status == ST_OK) done_status = ST_GATE_DROP;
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
      done_valid_q <= resp_pop && !start_dropped;
      fault_valid_q <= resp_pop && !start_dropped
                       && (done_status == ST_AXI_ERR || done_status == ST_APERTURE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_pop) begin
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
  `BSP_ASSERT(RespNoOverflow, resp_push_i |-> resp_ready)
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
