// Tag pool and tag table

`include "bsp_assert.svh"

module bsp_cpl_tags
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Issue
    output logic      fetch_tag_valid_o,
    output tag_t      fetch_tag_o,
    output logic      data_tag_valid_o,
    output tag_t      data_tag_o,
    input  logic      issue_valid_i,
    // The full host address is kept by the fault address RAM
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_issue_t issue_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Intake
    input  tag_t       rx_tag_i,
    output tag_state_t rx_state_o,
    input  logic       rx_write_i,
    input  tag_t       rx_write_tag_i,
    input  tag_flags_t rx_flags_i,
    input  tag_count_t rx_count_i,
    input  logic       rx_done_i,
    input  tag_t       rx_done_tag_i,
    input  logic       rx_fetch_free_i,

    // Sweep
    output logic         [NumTag-1:0] busy_o,
    input  tag_t                      sweep_tag_i,
    output tag_state_t                sweep_state_o,
    input  logic                      sweep_valid_i,
    input  sweep_event_t              sweep_i,

    // Drain
    input logic     drain_end_valid_i,
    input job_end_t drain_end_i
);

  localparam int unsigned FetchCountW = $clog2(NumFetchTag + 1);
  localparam int unsigned DataCountW = $clog2(NumDataTag + 1);

  tag_flags_t [NumTag-1:0] flags_q;
  tag_fixed_t [NumTag-1:0] fixed_q;
  tag_count_t [NumTag-1:0] count_q;

  logic issue_fetch, issue_data;
  logic sweep_release_fetch, sweep_release_data;
  logic drain_free;
  logic fetch_push, data_push;
  tag_t fetch_push_tag, data_push_tag;
  logic [FetchCountW-1:0] fetch_free;
  logic [ DataCountW-1:0] data_free;
  logic fetch_avail, data_avail;
  tag_fixed_t issue_fixed;
  tag_count_t issue_count;

  // Read ports
  assign rx_state_o = '{
          flags: flags_q[rx_tag_i],
          fixed: fixed_q[rx_tag_i],
          count: count_q[rx_tag_i]
      };
  assign sweep_state_o = '{
          flags: flags_q[sweep_tag_i],
          fixed: fixed_q[sweep_tag_i],
          count: count_q[sweep_tag_i]
      };

  assign issue_fixed = '{
          tclass: issue_i.tclass,
          func: issue_i.func,
          qnum: issue_i.qnum,
          epoch: issue_i.epoch,
          fetch_id: issue_i.owner[FetchIdW-1:0],
          lo6: issue_i.host_lo[6]
      };
  assign issue_count = '{
          pos: PosW'(issue_i.host_lo[5:0]),
          remaining: PosW'(issue_i.len),
          nlines: '0
      };

  // Keep each entry in its own registers, so the tables stay flip-flops with several ports
  for (genvar t = 0; t < NumTag; t++) begin : g_entry
    logic issue_hit, rx_hit, done_hit, timeout_hit, release_hit, end_hit;
    tag_flags_t flags_d;

    assign issue_hit = issue_valid_i && (issue_i.tag == tag_t'(t));
    assign rx_hit = rx_write_i && (rx_write_tag_i == tag_t'(t));
    assign done_hit = rx_done_i && (rx_done_tag_i == tag_t'(t));
    assign timeout_hit = sweep_valid_i && sweep_i.timeout && (sweep_i.tag == tag_t'(t));
    assign release_hit = sweep_valid_i && sweep_i.release_tag && (sweep_i.tag == tag_t'(t));
    assign end_hit = drain_end_valid_i && (drain_end_i.tag == tag_t'(t));

    // Update control flags
    always_comb begin
      flags_d = flags_q[t];
      if (issue_hit) flags_d = '{busy: 1'b1, pending: 1'b1, default: 1'b0};
      if (rx_hit) flags_d = rx_flags_i;
      if (done_hit) flags_d.busy = 1'b0;
      if (timeout_hit) begin
        flags_d.pending = 1'b0;
        flags_d.quar = 1'b1;
        flags_d.ready = (sweep_i.fixed.tclass == TC_DATA);
      end
      if (release_hit) begin
        flags_d.busy = 1'b0;
        flags_d.quar = 1'b0;
      end
      if (end_hit) begin
        flags_d.ready = 1'b0;
        if (!drain_end_i.quar) flags_d.busy = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) flags_q[t] <= '0;
      else flags_q[t] <= flags_d;
    end

    // Record the issue and progress
    always_ff @(posedge clk_i) begin
      if (issue_hit) fixed_q[t] <= issue_fixed;
      if (issue_hit) count_q[t] <= issue_count;
      else if (rx_hit) count_q[t] <= rx_count_i;
    end

    assign busy_o[t] = flags_q[t].busy;
  end

  // Free lists per class
  assign issue_fetch = issue_valid_i && (issue_i.tclass == TC_FETCH);
  assign issue_data = issue_valid_i && (issue_i.tclass == TC_DATA);
  assign sweep_release_fetch = sweep_valid_i && sweep_i.release_tag
                               && (sweep_i.fixed.tclass == TC_FETCH);
  assign sweep_release_data = sweep_valid_i && sweep_i.release_tag
                              && (sweep_i.fixed.tclass == TC_DATA);
  assign drain_free = drain_end_valid_i && !drain_end_i.quar;

  assign fetch_push = rx_fetch_free_i || sweep_release_fetch;
  assign fetch_push_tag = rx_fetch_free_i ? rx_done_tag_i : sweep_i.tag;
  assign data_push = drain_free || sweep_release_data;
  assign data_push_tag = drain_free ? drain_end_i.tag : sweep_i.tag;

  bsp_cpl_pool #(
      .Width(TagW),
      .Count(NumFetchTag),
      .First(FirstFetchTag)
  ) u_fetch_pool (
      .clk_i,
      .rst_ni,
      .avail_o    (fetch_avail),
      .head_o     (fetch_tag_o),
      .pop_i      (issue_fetch),
      .push_i     (fetch_push),
      .push_data_i(fetch_push_tag),
      .free_o     (fetch_free)
  );

  bsp_cpl_pool #(
      .Width(TagW),
      .Count(NumDataTag),
      .First(FirstDataTag)
  ) u_data_pool (
      .clk_i,
      .rst_ni,
      .avail_o    (data_avail),
      .head_o     (data_tag_o),
      .pop_i      (issue_data),
      .push_i     (data_push),
      .push_data_i(data_push_tag),
      .free_o     (data_free)
  );

  assign fetch_tag_valid_o = init_done_i && fetch_avail;
  assign data_tag_valid_o  = init_done_i && data_avail;

  logic unused_fields;
  assign unused_fields = ^{issue_i.dev_off, sweep_i.nlines, drain_end_i.func, drain_end_i.lines,
                           fetch_free, data_free};

`ifndef SYNTHESIS

  // Ownership
  `BSP_ASSERT(TagIssueFree, issue_valid_i |-> !flags_q[issue_i.tag].busy)
  `BSP_ASSERT(TagIssueFetchHead, issue_fetch |-> fetch_tag_valid_o && issue_i.tag == fetch_tag_o)
  `BSP_ASSERT(TagIssueDataHead, issue_data |-> data_tag_valid_o && issue_i.tag == data_tag_o)
  `BSP_ASSERT(TagIssueWalkRange,
              issue_valid_i && issue_i.tclass == TC_WALK |-> issue_i.tag < TagW'(NumWalkTag))
  `BSP_ASSERT(TagFetchFreeDone, rx_fetch_free_i |-> rx_done_i)
  `BSP_ASSERT(
      TagDoneBusy,
      rx_done_i |-> flags_q[rx_done_tag_i].busy && !flags_q[rx_done_tag_i].pending && !flags_q[rx_done_tag_i].quar)
  `BSP_ASSERT(TagDataFreeBusy,
              drain_free |-> flags_q[drain_end_i.tag].busy && flags_q[drain_end_i.tag].ready)
  `BSP_ASSERT(
      TagReleaseQuar,
      sweep_valid_i && sweep_i.release_tag |-> flags_q[sweep_i.tag].quar && !flags_q[sweep_i.tag].ready)
  `BSP_ASSERT(TagTimeoutPending, sweep_valid_i && sweep_i.timeout |-> flags_q[sweep_i.tag].pending)
  `BSP_ASSERT(TagOnePushFetch, !(rx_fetch_free_i && sweep_release_fetch))
  `BSP_ASSERT(TagOnePushData, !(drain_free && sweep_release_data))

  // Writers never meet on one tag
  `BSP_ASSERT(
      TagIssueAlone,
      issue_valid_i |-> !(rx_write_i && rx_write_tag_i == issue_i.tag) && !(sweep_valid_i && sweep_i.tag == issue_i.tag) && !(drain_end_valid_i && drain_end_i.tag == issue_i.tag))
  `BSP_ASSERT(
      TagRxAlone,
      rx_write_i |-> !(sweep_valid_i && sweep_i.tag == rx_write_tag_i) && !(drain_end_valid_i && drain_end_i.tag == rx_write_tag_i))
  `BSP_ASSERT(TagRxPending, rx_write_i |-> flags_q[rx_write_tag_i].pending)
  `BSP_ASSERT_KNOWN(TagIssueKnown, issue_valid_i)
`endif

endmodule
