// Tag pool assertions

`include "bsp_assert.svh"

module bsp_cpl_tags_sva
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input logic      fetch_tag_valid_o,
    input tag_t      fetch_tag_o,
    input logic      data_tag_valid_o,
    input tag_t      data_tag_o,
    input logic      issue_valid_i,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Intake, sweep and drain
    input logic         rx_done_i,
    input tag_t         rx_done_tag_i,
    input logic         sweep_valid_i,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input sweep_event_t sweep_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         drain_end_valid_i,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_end_t     drain_end_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table and free lists
    input tag_flags_t [NumTag-1:0]           flags,
    input logic                              fetch_push,
    input tag_t                              fetch_push_tag,
    input logic                              data_push,
    input tag_t                              data_push_tag,
    input logic [$clog2(NumFetchTag+1)-1:0] fetch_free,
    input logic [ $clog2(NumDataTag+1)-1:0] data_free
);

  localparam int unsigned FetchCountW = $clog2(NumFetchTag + 1);
  localparam int unsigned DataCountW = $clog2(NumDataTag + 1);

  logic [NumTag-1:0] owned_q, quarantined_q;
  logic [NumTag-1:0] freed, timed_out, released;
  logic [FetchCountW-1:0] fetch_owned;
  logic [DataCountW-1:0] data_owned;

  // Track owners
  always_comb begin
    for (int unsigned t = 0; t < NumTag; t++) begin
      timed_out[t] = sweep_valid_i && sweep_i.timeout && sweep_i.tag == tag_t'(t);
      released[t] = sweep_valid_i && sweep_i.release_tag && sweep_i.tag == tag_t'(t);
      freed[t] = (rx_done_i && rx_done_tag_i == tag_t'(t)) || released[t]
              || (drain_end_valid_i && !drain_end_i.quar && drain_end_i.tag == tag_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      quarantined_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTag; t++) begin
        if (freed[t]) owned_q[t] <= 1'b0;
        if (issue_valid_i && issue_i.tag == tag_t'(t)) owned_q[t] <= 1'b1;
        if (timed_out[t]) quarantined_q[t] <= 1'b1;
        if (released[t]) quarantined_q[t] <= 1'b0;
      end
    end
  end

  always_comb begin
    fetch_owned = '0;
    data_owned  = '0;
    for (int unsigned t = FirstFetchTag; t < FirstDataTag; t++) begin
      fetch_owned += FetchCountW'(owned_q[t]);
    end
    for (int unsigned t = FirstDataTag; t < NumTag; t++) data_owned += DataCountW'(owned_q[t]);
  end

  // Check ownership and the free lists
  `BSP_ASSERT(TagIssueUnowned, issue_valid_i |-> !owned_q[issue_i.tag])
  `BSP_ASSERT(TagFetchHeadFree, fetch_tag_valid_o |-> !owned_q[fetch_tag_o])
  `BSP_ASSERT(TagDataHeadFree, data_tag_valid_o |-> !owned_q[data_tag_o])
  `BSP_ASSERT(TagFetchPushOwned,
              fetch_push |-> owned_q[fetch_push_tag] && fetch_push_tag >= tag_t'(FirstFetchTag)
                             && fetch_push_tag < tag_t'(FirstDataTag))
  `BSP_ASSERT(TagDataPushOwned,
              data_push |-> owned_q[data_push_tag] && data_push_tag >= tag_t'(FirstDataTag))
  `BSP_ASSERT(TagFetchCount, 32'(fetch_free) + 32'(fetch_owned) == NumFetchTag)
  `BSP_ASSERT(TagDataCount, 32'(data_free) + 32'(data_owned) == NumDataTag)

  for (genvar t = 0; t < NumTag; t++) begin : g_tag
    `BSP_ASSERT(TagBusyOwned, flags[t].busy == owned_q[t])
    `BSP_ASSERT(TagQuarantineHeld, flags[t].quar == quarantined_q[t])
    `BSP_ASSERT(TagFreedOnce, freed[t] |-> owned_q[t])
    `BSP_ASSERT(TagQuarantineNotFreed, quarantined_q[t] && freed[t] |-> released[t])
  end

endmodule

bind bsp_cpl_tags bsp_cpl_tags_sva u_sva (
    .clk_i,
    .rst_ni,
    .fetch_tag_valid_o,
    .fetch_tag_o,
    .data_tag_valid_o,
    .data_tag_o,
    .issue_valid_i,
    .issue_i,
    .rx_done_i,
    .rx_done_tag_i,
    .sweep_valid_i,
    .sweep_i,
    .drain_end_valid_i,
    .drain_end_i,
    .flags         (flags_q),
    .fetch_push,
    .fetch_push_tag,
    .data_push,
    .data_push_tag,
    .fetch_free,
    .data_free
);
