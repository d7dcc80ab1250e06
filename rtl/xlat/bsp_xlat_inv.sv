// Invalidation engine and drain barrier

`include "bsp_assert.svh"

module bsp_xlat_inv
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PF command queue
    input  logic     cmd_valid_i,
    input  inv_cmd_t cmd_i,
    output logic     cmd_pop_o,

    // Function teardown requests
    input  func_mask_t inv_req_i,
    output func_mask_t inv_done_o,

    // Old-epoch holdings of every unit, ORed
    input func_mask_t old_busy_i,

    // Epochs
    output func_mask_t epoch_o,
    output func_mask_t flip_o,

    // Front half
    output logic       mark_o,
    output inv_scope_t scope_o,
    output logic       sweep_valid_o,
    output set_t       sweep_set_o,
    input  logic       sweep_ready_i,
    input  logic       sweep_busy_i,

    // Completion
    output logic [7:0] done_count_o,
    output logic       inv_event_o
);

  // Holdings are sampled this many cycles after a flip, so a unit may register old_busy twice
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  localparam int unsigned PopW = $clog2(NumFunc + 1);

  typedef enum logic [2:0] {
    INV_IDLE,
    INV_PREP,
    INV_MARK,
    INV_SWEEP,
    INV_SETTLE,
    INV_FLIP
  } inv_state_e;

  inv_state_e state_q, state_d;
  inv_scope_t scope_q, scope_d;
  logic [15:0] pages_q, pages_d;
  func_mask_t batch_req_q, batch_req_d;
  func_mask_t batch_pf_q, batch_pf_d;
  logic batch_all_q, batch_all_d;
  set_t sweep_set_q, sweep_set_d;
  logic [SetW:0] sweep_left_q, sweep_left_d;
  page_t sweep_page_q, sweep_page_d;
  func_t sweep_func_q, sweep_func_d;
  logic sweep_range_q, sweep_range_d;
  logic [1:0] sweep_pointers_q, sweep_pointers_d;
  logic [RegionW-1:0] first_region, last_region;

  func_mask_t epoch_q;
  func_mask_t draining_q;
  func_mask_t req_member_q;
  func_mask_t pf_member_q;
  logic all_member_q;
  func_mask_t pending_q;
  func_mask_t req_seen_q;
  logic [SettleW-1:0] settle_q;
  func_mask_t done_q;
  func_mask_t pf_ended_q;
  logic all_ended_q;
  logic [7:0] done_count_q;
  logic [7:0] sent_count_q;
  logic event_q;

  func_mask_t requests, head_func, ending, flip;
  logic head_all, head_ok, take_requests, take_head, merge_head;
  logic [PopW-1:0] pf_ended_count;
  logic [ PageW:0] last_sum;

  // Collect teardown requests on their rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q <= '0;
    end else begin
      req_seen_q <= inv_req_i;
    end
  end

  // Choose the next batch
  assign requests = pending_q & ~draining_q;
  assign head_all = cmd_i.scope != INV_RANGE && cmd_i.scope != INV_FUNC;
  assign head_func = func_mask_t'(1) << cmd_i.func;
  assign head_ok = cmd_valid_i && (head_all ? draining_q == '0 : (draining_q & head_func) == '0);
  assign merge_head = head_ok && cmd_i.scope == INV_FUNC;
  assign take_requests = state_q == INV_IDLE && requests != '0;
  assign take_head = state_q == INV_IDLE && head_ok && (requests == '0 || merge_head);
  assign cmd_pop_o = take_head;

  assign first_region = scope_q.first[PageW-1:LevelIndexW];
  assign last_region = scope_q.last[PageW-1:LevelIndexW];

  // Saturate the range end at the top of the IOVA space
  assign last_sum = {1'b0, scope_q.first} + (PageW + 1)'(pages_q);

  // Step through the front half
  always_comb begin
    state_d = state_q;
    scope_d = scope_q;
    pages_d = pages_q;
    batch_req_d = batch_req_q;
    batch_pf_d = batch_pf_q;
    batch_all_d = batch_all_q;
    sweep_set_d = sweep_set_q;
    sweep_left_d = sweep_left_q;
    sweep_page_d = sweep_page_q;
    sweep_func_d = sweep_func_q;
    sweep_range_d = sweep_range_q;
    sweep_pointers_d = sweep_pointers_q;
    flip = '0;
    unique case (state_q)
      INV_IDLE: begin
        if (take_requests) begin
          scope_d = '0;
          scope_d.mask = requests | (merge_head ? head_func : '0);
          pages_d = '0;
          batch_req_d = requests;
          batch_pf_d = merge_head ? head_func : '0;
          batch_all_d = 1'b0;
          state_d = INV_PREP;
        end else if (take_head) begin
          scope_d = '0;
          scope_d.mask = head_all ? '1 : head_func;
          scope_d.range = cmd_i.scope == INV_RANGE;
          scope_d.first = cmd_i.first;
          pages_d = cmd_i.pages_minus_one;
          batch_req_d = '0;
          batch_pf_d = head_all ? '0 : head_func;
          batch_all_d = head_all;
          sweep_func_d = cmd_i.func;
          state_d = INV_PREP;
        end
      end
      INV_PREP: begin
        scope_d.last = last_sum[PageW] ? '1 : last_sum[PageW-1:0];
        // Visit the table pointer sets of the first and last region of a short range, then the
        // set of each of its pages. A long range or a whole function visits every set.
        sweep_page_d = scope_q.first;
        if (scope_q.range && pages_q < 16'(Leaf4kSets)) begin
          sweep_set_d = pointer_set(sweep_func_q, first_region);
          sweep_left_d = (SetW + 1)'(pages_q);
          sweep_range_d = 1'b1;
          sweep_pointers_d = 2'd2;
        end else begin
          sweep_set_d = '0;
          sweep_left_d = (SetW + 1)'(Leaf4kSets - 1);
          sweep_range_d = 1'b0;
          sweep_pointers_d = 2'd0;
        end
        state_d = INV_MARK;
      end
      INV_MARK: begin
        state_d = INV_SWEEP;
      end
      INV_SWEEP: begin
        if (sweep_ready_i && sweep_pointers_q == 2'd2) begin
          sweep_set_d = pointer_set(sweep_func_q, last_region);
          sweep_pointers_d = 2'd1;
        end else if (sweep_ready_i && sweep_pointers_q == 2'd1) begin
          sweep_set_d = leaf_set(sweep_func_q, sweep_page_q);
          sweep_pointers_d = 2'd0;
        end else if (sweep_ready_i) begin
          sweep_page_d = sweep_page_q + 1'b1;
          sweep_set_d  = sweep_range_q ? leaf_set(sweep_func_q, sweep_page_d) : sweep_set_q + 1'b1;
          sweep_left_d = sweep_left_q - 1'b1;
          if (sweep_left_q == '0) state_d = INV_SETTLE;
        end
      end
      INV_SETTLE: begin
        if (!sweep_busy_i) state_d = INV_FLIP;
      end
      INV_FLIP: begin
        flip = scope_q.mask;
        state_d = INV_IDLE;
      end
      default: state_d = INV_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INV_IDLE;
      scope_q <= '0;
      pages_q <= '0;
      batch_req_q <= '0;
      batch_pf_q <= '0;
      batch_all_q <= 1'b0;
      sweep_set_q <= '0;
      sweep_left_q <= '0;
      sweep_page_q <= '0;
      sweep_func_q <= '0;
      sweep_range_q <= 1'b0;
      sweep_pointers_q <= '0;
    end else begin
      state_q <= state_d;
      scope_q <= scope_d;
      pages_q <= pages_d;
      batch_req_q <= batch_req_d;
      batch_pf_q <= batch_pf_d;
      batch_all_q <= batch_all_d;
      sweep_set_q <= sweep_set_d;
      sweep_left_q <= sweep_left_d;
      sweep_page_q <= sweep_page_d;
      sweep_func_q <= sweep_func_d;
      sweep_range_q <= sweep_range_d;
      sweep_pointers_q <= sweep_pointers_d;
    end
  end

  // End drains once no old-epoch request is left
  assign ending = draining_q & ~old_busy_i & {NumFunc{settle_q == '0}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      draining_q <= '0;
      req_member_q <= '0;
      pf_member_q <= '0;
      all_member_q <= 1'b0;
      pending_q <= '0;
      settle_q <= '0;
      done_q <= '0;
      pf_ended_q <= '0;
      all_ended_q <= 1'b0;
    end else begin
      epoch_q <= epoch_q ^ flip;
      draining_q <= (draining_q & ~ending) | flip;
      pending_q <= (pending_q & ~(take_requests ? requests : '0)) | (inv_req_i & ~req_seen_q);
      if (flip != '0) begin
        settle_q <= SettleW'(SettleCycles);
        req_member_q <= (req_member_q & ~ending) | batch_req_q;
        pf_member_q <= (pf_member_q & ~ending) | batch_pf_q;
        all_member_q <= all_member_q | batch_all_q;
      end else begin
        if (settle_q != '0) settle_q <= settle_q - 1'b1;
        req_member_q <= req_member_q & ~ending;
        pf_member_q  <= pf_member_q & ~ending;
        if (all_member_q && (draining_q & ~ending) == '0) all_member_q <= 1'b0;
      end
      done_q <= ending & req_member_q;
      pf_ended_q <= ending & pf_member_q;
      all_ended_q <= flip == '0 && all_member_q && (draining_q & ~ending) == '0;
    end
  end

  // Count completed PF commands
  always_comb begin
    pf_ended_count = '0;
    for (int unsigned f = 0; f < NumFunc; f++) pf_ended_count += PopW'(pf_ended_q[f]);
  end

  // Raise one event for each completed command. Several commands can complete in one cycle, so
  // the events still owed are the distance from DONE to a count of those sent, one a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
      sent_count_q <= '0;
      event_q <= 1'b0;
    end else begin
      done_count_q <= done_count_q + 8'(pf_ended_count) + 8'(all_ended_q);
      event_q <= done_count_q != sent_count_q;
      if (done_count_q != sent_count_q) sent_count_q <= sent_count_q + 1'b1;
    end
  end

  assign epoch_o = epoch_q;
  assign flip_o = flip;
  assign mark_o = state_q == INV_MARK;
  assign scope_o = scope_q;
  assign sweep_valid_o = state_q == INV_SWEEP;
  assign sweep_set_o = sweep_set_q;
  assign inv_done_o = done_q;
  assign done_count_o = done_count_q;
  assign inv_event_o = event_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(InvFlipOnlyIdleDrain, (flip & draining_q) == '0)
  `BSP_ASSERT(InvDoneOnlyMembers, (done_q & draining_q) == '0)
  `BSP_ASSERT_STABLE(InvSweepHeld, sweep_valid_o, sweep_ready_i, sweep_set_o)
  `BSP_ASSERT(InvPopWhenValid, cmd_pop_o |-> cmd_valid_i)
  `BSP_ASSERT(InvEventsOwedBound, 8'(done_count_q - sent_count_q) < 8'd128)
`endif

endmodule
