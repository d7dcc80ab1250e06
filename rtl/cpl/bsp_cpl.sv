// Completion intake, buffer and drain

`include "bsp_assert.svh"

module bsp_cpl
  import bsp_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Register bus
    input  logic     reg_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_ack_o,
    output reg_rsp_t reg_rsp_o,

    // Function state
    input func_mask_t               func_teardown_i,
    input func_mask_t               func_teardown_start_i,
    input aperture_t  [NumFunc-1:0] aperture_i,
    input func_mask_t               epoch_i,

    // Completions in
    input  logic   rc_valid_i,
    output logic   rc_ready_o,
    input  logic   rc_sop_i,
    input  logic   rc_eop_i,
    input  hdr_t   rc_hdr_i,
    input  func_t  rc_func_i,
    input  lanes_t rc_dw_en_i,
    input  data_t  rc_data_i,

    // Tags
    output logic                 fetch_tag_valid_o,
    output tag_t                 fetch_tag_o,
    output logic                 data_tag_valid_o,
    output tag_t                 data_tag_o,
    input  logic                 rd_issue_valid_i,
    input  rd_issue_t            rd_issue_i,
    output logic           [1:0] release_valid_o,
    output quota_release_t [1:0] release_o,

    // Deliveries
    output logic       walk_cpl_valid_o,
    output walk_cpl_t  walk_cpl_o,
    output logic       fetch_cpl_valid_o,
    output fetch_cpl_t fetch_cpl_o,
    output logic       h2d_done_valid_o,
    output req_done_t  h2d_done_o,
    output logic       h2d_fail_valid_o,
    output qid_t       h2d_fail_queue_o,
    output status_e    h2d_fail_status_o,

    // AXI write channels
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
    output logic                   axi_wlast_o,
    input  logic                   axi_bvalid_i,
    output logic                   axi_bready_o,
    input  logic      [AxiIdW-1:0] axi_bid_i,
    input  logic      [       1:0] axi_bresp_i,

    // Holdings
    output func_mask_t old_busy_o,
    output func_mask_t func_busy_o,

    // Faults
    output logic   [1:0] fault_valid_o,
    output fault_t [1:0] fault_o
);

  import bsp_cpl_pkg::*;

  logic init_done_q;
  logic [TimeoutW-1:0] timeout_q;
  logic reg_hit;
  logic unused_reg_func;

  // Tag table wiring
  tag_t rx_tag_read;
  tag_state_t rx_state;
  logic rx_write;
  tag_t rx_write_tag;
  tag_flags_t rx_flags;
  tag_count_t rx_count;
  logic rx_done;
  tag_t rx_done_tag;
  logic rx_fetch_free;
  logic [NumTag-1:0] tag_busy;
  tag_t sweep_tag;
  tag_state_t sweep_state;

  // Intake, sweep and drain wiring
  logic line_req, line_reuse, line_grant;
  tag_t line_tag;
  logic [LineIndexW-1:0] line_index;
  lanes_t line_dw_en;
  data_t line_data;
  logic rx_ready_push;
  ready_entry_t rx_ready_entry;
  logic rx_end_valid;
  req_end_t rx_end;
  logic [NumHazard-1:0] hazard_valid;
  tag_t [NumHazard-1:0] hazard_tag;
  logic rx_event_busy;
  logic sweep_valid;
  sweep_event_t sweep_event;
  logic ready_push;
  ready_entry_t ready_entry;
  logic list_read;
  tag_t list_tag;
  logic [LineIndexW-1:0] list_index;
  line_t list_line;
  logic group_read;
  tag_t group_tag;
  line_t [LinesPerTag-1:0] group_line;
  logic read_req, read_grant;
  line_t read_line;
  data_t read_data;
  logic line_free;
  line_t free_line;
  logic [LinesPerTag-1:0] group_free;
  line_t [LinesPerTag-1:0] group_free_line;
  logic drain_end_valid;
  job_end_t drain_end;
  logic done_valid;
  func_t done_func;

  // Finish initialization at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_done_q <= 1'b0;
    else init_done_q <= 1'b1;
  end

  assign init_done_o = init_done_q;

  // Completion timeout register
  assign reg_hit = reg_req_i.mgmt && (reg_req_i.addr == MgCplTimeout);
  assign unused_reg_func = ^reg_req_i.func;
  assign reg_ack_o = reg_valid_i;
  assign reg_rsp_o = '{err: !reg_hit, rdata: reg_hit ? 64'(timeout_q) : '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= TimeoutW'(16'h4000);
    end else if (reg_valid_i && reg_req_i.write && reg_hit) begin
      if (reg_req_i.wstrb[0]) timeout_q[7:0] <= reg_req_i.wdata[7:0];
      if (reg_req_i.wstrb[1]) timeout_q[15:8] <= reg_req_i.wdata[15:8];
    end
  end

  // Take a read into the tag table; a fetch dropped at the RQ gate never gets a tag
  logic issue_take;
  logic rx_fetch_cpl_valid;
  fetch_cpl_t rx_fetch_cpl;
  logic dropped_valid, dropped_pop, dropped_ready;
  logic [FetchIdW-1:0] dropped_id;

  assign issue_take = rd_issue_valid_i && !rd_issue_i.dropped;

  // Answer dropped fetches when no completion is delivered to the queue
  bsp_fifo #(
      .Width(FetchIdW),
      .Depth(NumFetchTag)
  ) u_dropped_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (rd_issue_valid_i && rd_issue_i.dropped),
      .in_ready_o (dropped_ready),
      .in_data_i  (FetchIdW'(rd_issue_i.owner)),
      .out_valid_o(dropped_valid),
      .out_ready_i(dropped_pop),
      .out_data_o (dropped_id),
      .count_o    ()
  );

  assign dropped_pop = dropped_valid && !rx_fetch_cpl_valid;
  assign fetch_cpl_valid_o = rx_fetch_cpl_valid || dropped_valid;
  always_comb begin
    fetch_cpl_o = rx_fetch_cpl;
    if (!rx_fetch_cpl_valid) begin
      fetch_cpl_o = '0;
      fetch_cpl_o.fetch_id = dropped_id;
      fetch_cpl_o.last = 1'b1;
      fetch_cpl_o.err = 1'b1;
      fetch_cpl_o.status = ST_GATE_DROP;
    end
  end

  bsp_cpl_tags u_tags (
      .clk_i,
      .rst_ni,
      .init_done_i      (init_done_q),
      .fetch_tag_valid_o,
      .fetch_tag_o,
      .data_tag_valid_o,
      .data_tag_o,
      .issue_valid_i    (issue_take),
      .issue_i          (rd_issue_i),
      .rx_tag_i         (rx_tag_read),
      .rx_state_o       (rx_state),
      .rx_write_i       (rx_write),
      .rx_write_tag_i   (rx_write_tag),
      .rx_flags_i       (rx_flags),
      .rx_count_i       (rx_count),
      .rx_done_i        (rx_done),
      .rx_done_tag_i    (rx_done_tag),
      .rx_fetch_free_i  (rx_fetch_free),
      .busy_o           (tag_busy),
      .sweep_tag_i      (sweep_tag),
      .sweep_state_o    (sweep_state),
      .sweep_valid_i    (sweep_valid),
      .sweep_i          (sweep_event),
      .drain_end_valid_i(drain_end_valid),
      .drain_end_i      (drain_end)
  );

  logic   rx_fault_valid;
  fault_t rx_fault;

  bsp_cpl_rx u_rx (
      .clk_i,
      .rst_ni,
      .init_done_i      (init_done_q),
      .func_teardown_i,
      .rc_valid_i,
      .rc_ready_o,
      .rc_sop_i,
      .rc_eop_i,
      .rc_hdr_i,
      .rc_func_i,
      .rc_dw_en_i,
      .rc_data_i,
      .tag_read_o       (rx_tag_read),
      .tag_state_i      (rx_state),
      .tag_write_o      (rx_write),
      .tag_write_tag_o  (rx_write_tag),
      .tag_flags_o      (rx_flags),
      .tag_count_o      (rx_count),
      .tag_done_o       (rx_done),
      .tag_done_tag_o   (rx_done_tag),
      .fetch_free_o     (rx_fetch_free),
      .line_req_o       (line_req),
      .line_reuse_o     (line_reuse),
      .line_tag_o       (line_tag),
      .line_index_o     (line_index),
      .line_dw_en_o     (line_dw_en),
      .line_data_o      (line_data),
      .line_grant_i     (line_grant),
      .ready_push_o     (rx_ready_push),
      .ready_entry_o    (rx_ready_entry),
      .end_valid_o      (rx_end_valid),
      .end_o            (rx_end),
      .hazard_valid_o   (hazard_valid),
      .hazard_tag_o     (hazard_tag),
      .event_busy_o     (rx_event_busy),
      .sweep_valid_i    (sweep_valid),
      .sweep_i          (sweep_event),
      .walk_cpl_valid_o,
      .walk_cpl_o,
      .fetch_cpl_valid_o(rx_fetch_cpl_valid),
      .fetch_cpl_o      (rx_fetch_cpl),
      .fault_valid_o    (rx_fault_valid),
      .fault_o          (rx_fault),
      .fail_valid_o     (h2d_fail_valid_o),
      .fail_queue_o     (h2d_fail_queue_o),
      .fail_status_o    (h2d_fail_status_o)
  );

  // Replace the tag by the read's host address in completion faults
  logic fault_lookup_q;
  fault_t fault_held_q;
  host_addr_t fault_addr;

  bsp_ram_1r1w #(
      .Width(HostAddrW),
      .Depth(NumTag)
  ) u_fault_addr (
      .clk_i,
      .rd_en_i  (rx_fault_valid),
      .rd_addr_i(rx_fault.addr[TagW-1:0]),
      .rd_data_o(fault_addr),
      .wr_en_i  (issue_take),
      .wr_addr_i(rd_issue_i.tag),
      .wr_data_i(rd_issue_i.host_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_lookup_q <= 1'b0;
      fault_held_q   <= '0;
    end else begin
      fault_lookup_q <= rx_fault_valid;
      fault_held_q   <= rx_fault;
    end
  end

  assign fault_valid_o[0] = fault_lookup_q;
  always_comb begin
    fault_o[0] = fault_held_q;
    if (fault_held_q.kind != FK_CPL_UNEXPECTED) fault_o[0].addr = fault_addr;
  end

  bsp_cpl_sweep u_sweep (
      .clk_i,
      .rst_ni,
      .timeout_i     (timeout_q),
      .issue_valid_i (issue_take),
      .issue_tag_i   (rd_issue_i.tag),
      .busy_i        (tag_busy),
      .state_tag_o   (sweep_tag),
      .state_i       (sweep_state),
      .hazard_valid_i(hazard_valid),
      .hazard_tag_i  (hazard_tag),
      .rx_busy_i     (rx_event_busy),
      .drain_busy_i  (drain_end_valid),
      .event_valid_o (sweep_valid),
      .event_o       (sweep_event)
  );

  bsp_cpl_buffer u_buffer (
      .clk_i,
      .rst_ni,
      .alloc_req_i      (line_req),
      .alloc_reuse_i    (line_reuse),
      .alloc_tag_i      (line_tag),
      .alloc_index_i    (line_index),
      .alloc_dw_en_i    (line_dw_en),
      .alloc_data_i     (line_data),
      .alloc_grant_o    (line_grant),
      .list_read_i      (list_read),
      .list_tag_i       (list_tag),
      .list_index_i     (list_index),
      .list_line_o      (list_line),
      .group_read_i     (group_read),
      .group_tag_i      (group_tag),
      .group_line_o     (group_line),
      .read_req_i       (read_req),
      .read_line_i      (read_line),
      .read_grant_o     (read_grant),
      .read_data_o      (read_data),
      .free_i           (line_free),
      .free_line_i      (free_line),
      .group_free_i     (group_free),
      .group_free_line_i(group_free_line)
  );

  // Queue timed-out data tags so the drain frees their lines
  assign ready_push = rx_ready_push
                      || (sweep_valid && sweep_event.timeout && sweep_event.fixed.tclass == TC_DATA);
  assign ready_entry = rx_ready_push ? rx_ready_entry : '{
          tag: sweep_event.tag,
          func: sweep_event.fixed.func,
          kind: END_TIMEOUT,
          nlines: sweep_event.nlines
      };

  bsp_cpl_drain u_drain (
      .clk_i,
      .rst_ni,
      .func_teardown_i,
      .func_teardown_start_i,
      .aperture_i,
      .issue_valid_i    (issue_take),
      .issue_i          (rd_issue_i),
      .ready_push_i     (ready_push),
      .ready_entry_i    (ready_entry),
      .list_read_o      (list_read),
      .list_tag_o       (list_tag),
      .list_index_o     (list_index),
      .list_line_i      (list_line),
      .group_read_o     (group_read),
      .group_tag_o      (group_tag),
      .group_line_i     (group_line),
      .read_req_o       (read_req),
      .read_line_o      (read_line),
      .read_grant_i     (read_grant),
      .read_data_i      (read_data),
      .free_o           (line_free),
      .free_line_o      (free_line),
      .group_free_o     (group_free),
      .group_free_line_o(group_free_line),
      .end_valid_o      (drain_end_valid),
      .end_o            (drain_end),
      .axi_awvalid_o,
      .axi_awready_i,
      .axi_awid_o,
      .axi_awaddr_o,
      .axi_awlen_o,
      .axi_awsize_o,
      .axi_awburst_o,
      .axi_wvalid_o,
      .axi_wready_i,
      .axi_wdata_o,
      .axi_wstrb_o,
      .axi_wlast_o,
      .axi_bvalid_i,
      .axi_bready_o,
      .axi_bid_i,
      .axi_bresp_i,
      .done_valid_o     (done_valid),
      .done_o           (h2d_done_o),
      .done_func_o      (done_func),
      .fault_valid_o    (fault_valid_o[1]),
      .fault_o          (fault_o[1])
  );

  assign h2d_done_valid_o = done_valid;

  // Return quota
  logic  sweep_release_q;
  func_t sweep_release_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_release_q <= 1'b0;
      sweep_release_func_q <= '0;
    end else begin
      sweep_release_q <= sweep_valid && sweep_event.release_tag
                         && sweep_event.fixed.tclass == TC_DATA;
      sweep_release_func_q <= sweep_event.fixed.func;
    end
  end

  assign release_valid_o = {sweep_release_q, drain_end_valid};
  assign release_o[0] = '{
          func: drain_end.func,
          tag: !drain_end.quar,
          lines: 4'(drain_end.lines)
      };
  assign release_o[1] = '{func: sweep_release_func_q, tag: 1'b1, lines: '0};

  // Count holdings per function and epoch. A table read belongs to no function, because once an
  // invalidation marks its walk stale the result is discarded and teardown must not wait for it.
  logic sweep_timeout, issue_counted, end_counted, timeout_counted;
  logic [TagCountW-1:0] epoch_count_q[NumFunc] [2];
  logic [TagCountW-1:0] busy_count_q [NumFunc];

  assign sweep_timeout = sweep_valid && sweep_event.timeout;
  assign issue_counted = issue_take && rd_issue_i.tclass != TC_WALK;
  assign end_counted = rx_end_valid && rx_end.tclass != TC_WALK;
  assign timeout_counted = sweep_timeout && sweep_event.fixed.tclass != TC_WALK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumFunc; f++) begin
        epoch_count_q[f][0] <= '0;
        epoch_count_q[f][1] <= '0;
        busy_count_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        for (int e = 0; e < 2; e++) begin
          epoch_count_q[f][e] <= epoch_count_q[f][e]
              + TagCountW'(issue_counted && rd_issue_i.func == func_t'(f)
                           && rd_issue_i.epoch == 1'(e))
              - TagCountW'(end_counted && rx_end.func == func_t'(f) && rx_end.epoch == 1'(e))
              - TagCountW'(timeout_counted && sweep_event.fixed.func == func_t'(f)
                           && sweep_event.fixed.epoch == 1'(e));
        end
        busy_count_q[f] <= busy_count_q[f]
            + TagCountW'(issue_counted && rd_issue_i.func == func_t'(f))
            - TagCountW'(end_counted && rx_end.tclass == TC_FETCH && rx_end.func == func_t'(f))
            - TagCountW'(timeout_counted && sweep_event.fixed.tclass == TC_FETCH
                         && sweep_event.fixed.func == func_t'(f))
            - TagCountW'(done_valid && done_func == func_t'(f));
      end
    end
  end

  for (genvar f = 0; f < NumFunc; f++) begin : g_hold
    assign old_busy_o[f]  = (epoch_count_q[f][!epoch_i[f]] != '0);
    assign func_busy_o[f] = (busy_count_q[f] != '0);
  end

`ifndef SYNTHESIS
  // Ready queue membership
  logic [NumTag-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (ready_push) queued_q[ready_entry.tag] <= 1'b1;
      if (drain_end_valid) queued_q[drain_end.tag] <= 1'b0;
    end
  end

  `BSP_ASSERT(ReadyPushOnce, ready_push |-> !queued_q[ready_entry.tag])
  `BSP_ASSERT(ReadyPushOwned, ready_push |-> tag_busy[ready_entry.tag])
  `BSP_ASSERT(DrainEndQueued, drain_end_valid |-> queued_q[drain_end.tag])
  `BSP_ASSERT(
      ReadyOnePush,
      !(rx_ready_push && sweep_valid && sweep_event.timeout && sweep_event.fixed.tclass == TC_DATA))
  `BSP_ASSERT(EndCountNoUnderflow, end_counted |-> epoch_count_q[rx_end.func][rx_end.epoch] != '0)
  `BSP_ASSERT(DoneCountNoUnderflow, done_valid |-> busy_count_q[done_func] != '0)
  `BSP_ASSERT_KNOWN(RegAckKnown, reg_ack_o)
  `BSP_ASSERT_KNOWN(ReleaseKnown, release_valid_o)
  `BSP_ASSERT_KNOWN(DoneKnown, h2d_done_valid_o)
  `BSP_ASSERT_KNOWN(FaultKnown, fault_valid_o)
  `BSP_ASSERT(IssueClassRange, rd_issue_valid_i |-> rd_issue_i.tclass != 2'd3)
  `BSP_ASSERT(NoIssueBeforeInit, rd_issue_valid_i |-> init_done_q)
  `BSP_ASSERT(DroppedNeverLost, rd_issue_valid_i && rd_issue_i.dropped |-> dropped_ready)
  `BSP_ASSERT(DroppedOnlyFetch,
              rd_issue_valid_i && rd_issue_i.dropped |-> rd_issue_i.tclass == TC_FETCH)
  `BSP_ASSERT(RcOnlyAfterInit, rc_valid_i && rc_ready_o |-> init_done_q)
`endif

endmodule
