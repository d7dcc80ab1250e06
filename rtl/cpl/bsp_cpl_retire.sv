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

  logic [1:0] b_count_q;
  logic b_err_q;
  logic b_take, b_error;
  logic [1:0] bursts;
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

  // Retire requests on their last response. The purge has already retired a dropped job.
  assign bursts = start_dropped ? 2'd0 : resp_head.bursts;
  assign axi_bready_o = resp_valid && start_valid && (bursts != '0);
  assign b_take = axi_bvalid_i && axi_bready_o;
  assign b_error = b_err_q || (b_take && axi_bresp_i[1]);
  assign resp_pop = resp_valid && start_valid
                    && ((bursts == '0) || (b_take && (b_count_q + 1'b1 == bursts)));

  always_comb begin
    if (bursts != '0 && b_error) done_status = ST_AXI_ERR;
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
  `BSP_ASSERT(BOnlyExpected, axi_bvalid_i |-> resp_valid)
  `BSP_ASSERT_KNOWN(BReadyKnown, axi_bready_o)
  `BSP_ASSERT_KNOWN(DoneValidKnown, done_valid_o)
`endif

endmodule
