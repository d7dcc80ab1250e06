// Completion unit ownership assertions

`include "bsp_assert.svh"

module bsp_cpl_sva
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue
    input logic      rd_issue_valid_i,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input rd_issue_t rd_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Deliveries
    input logic       walk_cpl_valid_o,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_cpl_t  walk_cpl_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       fetch_cpl_valid_o,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input fetch_cpl_t fetch_cpl_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       h2d_done_valid_o,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input req_done_t  h2d_done_o,
    /* verilator lint_on UNUSEDSIGNAL */

    // Intake check
    input logic  rx_accept,
    input logic  rx_check,
    input tag_t  rx_tag,
    input func_t rx_func,

    // Tag table and lines
    input logic  [NumTag-1:0] tag_busy,
    input logic               tag_freed_rx,
    input tag_t               tag_freed_rx_tag,
    input logic               drain_end_valid,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_end_t           drain_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               sweep_valid,
    // Only the fields the checks need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input sweep_event_t       sweep_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               line_new,
    input line_t              line_alloc,
    input logic               line_free,
    input line_t              line_freed,
    input logic  [LinesPerTag-1:0] line_group_free,
    input line_t [LinesPerTag-1:0] line_group_freed
);

  localparam int unsigned ReadCountW = TagCountW;

  logic [NumTag-1:0] owned_q, quarantined_q, freed;
  func_t [NumTag-1:0] owner_func_q;
  logic [NumWalker-1:0] walk_open_q;
  logic [NumFetchTag-1:0] fetch_open_q;
  logic [NumSlot-1:0][ReadCountW-1:0] reads_open_q;
  logic [NumLine-1:0] line_owned_q;
  logic [FetchIdW-1:0] issue_fetch_id;
  logic issue_take;

  assign issue_fetch_id = rd_issue_i.owner[FetchIdW-1:0];
  assign issue_take = rd_issue_valid_i && !rd_issue_i.dropped;

  // Track tags, walks, fetches and data reads
  always_comb begin
    for (int unsigned t = 0; t < NumTag; t++) begin
      freed[t] = (tag_freed_rx && tag_freed_rx_tag == tag_t'(t))
              || (sweep_valid && sweep_event.release_tag && sweep_event.tag == tag_t'(t))
              || (drain_end_valid && !drain_end.quar && drain_end.tag == tag_t'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      quarantined_q <= '0;
      owner_func_q <= '0;
      walk_open_q <= '0;
      fetch_open_q <= '0;
      reads_open_q <= '0;
      line_owned_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTag; t++) begin
        if (freed[t]) owned_q[t] <= 1'b0;
        if (sweep_valid && sweep_event.timeout && sweep_event.tag == tag_t'(t)) begin
          quarantined_q[t] <= 1'b1;
        end
        if (freed[t]) quarantined_q[t] <= 1'b0;
      end
      if (issue_take) begin
        owned_q[rd_issue_i.tag] <= 1'b1;
        owner_func_q[rd_issue_i.tag] <= rd_issue_i.func;
      end

      for (int unsigned w = 0; w < NumWalker; w++) begin
        if (walk_cpl_valid_o && walk_cpl_o.walker == walker_t'(w)) walk_open_q[w] <= 1'b0;
      end
      if (rd_issue_valid_i && rd_issue_i.tclass == TC_WALK) walk_open_q[walker_t'(rd_issue_i.tag)] <= 1'b1;

      for (int unsigned i = 0; i < NumFetchTag; i++) begin
        if (fetch_cpl_valid_o && fetch_cpl_o.last && fetch_cpl_o.fetch_id == FetchIdW'(i)) begin
          fetch_open_q[i] <= 1'b0;
        end
      end
      if (rd_issue_valid_i && rd_issue_i.tclass == TC_FETCH) fetch_open_q[issue_fetch_id] <= 1'b1;

      for (int unsigned s = 0; s < NumSlot; s++) begin
        reads_open_q[s] <= reads_open_q[s]
            + ReadCountW'(rd_issue_valid_i && rd_issue_i.tclass == TC_DATA
                          && rd_issue_i.owner == slot_t'(s))
            - ReadCountW'(h2d_done_valid_o && h2d_done_o.slot == slot_t'(s));
      end

      if (line_free) line_owned_q[line_freed] <= 1'b0;
      for (int unsigned i = 0; i < LinesPerTag; i++) begin
        if (line_group_free[i]) line_owned_q[line_group_freed[i]] <= 1'b0;
      end
      if (line_new) line_owned_q[line_alloc] <= 1'b1;
    end
  end

  // Check ownership and deliveries
  `BSP_ASSERT(CplIssueUnowned, issue_take |-> !owned_q[rd_issue_i.tag])
  `BSP_ASSERT(CplAcceptOwned,
              rx_check && rx_accept |-> owned_q[rx_tag] && !quarantined_q[rx_tag]
                                        && owner_func_q[rx_tag] == rx_func)
  `BSP_ASSERT(CplWalkDelivery, walk_cpl_valid_o |-> walk_open_q[walk_cpl_o.walker])
  `BSP_ASSERT(CplFetchDelivery, fetch_cpl_valid_o |-> fetch_open_q[fetch_cpl_o.fetch_id])
  `BSP_ASSERT(CplDataDone, h2d_done_valid_o |-> reads_open_q[h2d_done_o.slot] != '0)
  `BSP_ASSERT(CplLineAllocFree, line_new |-> !line_owned_q[line_alloc])
  `BSP_ASSERT(CplLineFreeOwned, line_free |-> line_owned_q[line_freed])

  for (genvar i = 0; i < LinesPerTag; i++) begin : g_group
    `BSP_ASSERT(CplLineGroupFreeOwned, line_group_free[i] |-> line_owned_q[line_group_freed[i]])
  end

  for (genvar t = 0; t < NumTag; t++) begin : g_tag
    `BSP_ASSERT(CplBusyOwned, tag_busy[t] == owned_q[t])
    `BSP_ASSERT(CplFreedOnce, freed[t] |-> owned_q[t])
  end

endmodule

bind bsp_cpl bsp_cpl_sva u_sva (
    .clk_i,
    .rst_ni,
    .rd_issue_valid_i,
    .rd_issue_i,
    .walk_cpl_valid_o,
    .walk_cpl_o,
    .fetch_cpl_valid_o,
    .fetch_cpl_o,
    .h2d_done_valid_o,
    .h2d_done_o,
    .rx_accept       (u_rx.accept),
    .rx_check        (u_rx.s1_valid_q && u_rx.s1_sop_q && u_rx.advance),
    .rx_tag          (u_rx.s1_tag_q),
    .rx_func         (u_rx.s1_func_q),
    .tag_busy        (tag_busy),
    .tag_freed_rx    (rx_done),
    .tag_freed_rx_tag(rx_done_tag),
    .drain_end_valid (drain_end_valid),
    .drain_end       (drain_end),
    .sweep_valid     (sweep_valid),
    .sweep_event     (sweep_event),
    .line_new        (u_buffer.new_fire),
    .line_alloc      (u_buffer.alloc_line),
    .line_free       (line_free),
    .line_freed      (free_line),
    .line_group_free (group_free),
    .line_group_freed(group_free_line)
);
