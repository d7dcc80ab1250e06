// I/O address translation

`include "bsp_assert.svh"

module bsp_xlat
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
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
    input func_mask_t               func_enabled_i,
    input func_mask_t               func_teardown_i,
    input weight_t    [NumFunc-1:0] weight_i,

    // Lookups
    input  logic      [NumXlatClient-1:0] req_valid_i,
    output logic      [NumXlatClient-1:0] req_ready_o,
    input  xlat_req_t [NumXlatClient-1:0] req_i,
    output logic      [NumXlatClient-1:0] rsp_valid_o,
    output xlat_rsp_t [NumXlatClient-1:0] rsp_o,

    // Walk reads
    output logic      walk_valid_o,
    input  logic      walk_ready_i,
    output walk_req_t walk_o,
    input  logic      walk_cpl_valid_i,
    input  walk_cpl_t walk_cpl_i,

    // Invalidation
    output func_mask_t epoch_o,
    input  func_mask_t inv_req_i,
    output func_mask_t inv_done_o,
    input  func_mask_t queue_old_busy_i,
    input  func_mask_t sched_old_busy_i,
    input  func_mask_t cpl_old_busy_i,
    input  func_mask_t wr_old_busy_i,
    input  func_mask_t msix_old_busy_i,
    output logic       inv_event_o,

    // Faults
    output logic   fault_valid_o,
    output fault_t fault_o
);

  logic init_q;
  ppn_t [NumFunc-1:0] root;
  xlat_ctrl_t [NumFunc-1:0] ctrl;
  func_mask_t bypass;
  cap_t [NumFunc-1:0] cap_leaf, cap_large, cap_upper;

  logic cmd_valid, cmd_pop;
  inv_cmd_t cmd;
  logic [7:0] done_count;
  func_mask_t epoch, flip, old_busy;
  logic mark;
  inv_scope_t scope;
  logic sweep_valid, sweep_ready, sweep_busy;
  set_t sweep_set;

  walker_mask_t walker_free, walker_mergeable, walker_done, walker_retry, walker_fill_ok;
  walker_mask_t walker_refs;
  func_t [NumWalker-1:0] walker_func;
  page_t [NumWalker-1:0] walker_page;
  walk_result_t [NumWalker-1:0] walker_result;
  logic start_valid;
  walk_start_t start;

  logic leaf_fill_valid, leaf_fill_ready, leaf_fill_done;
  leaf_fill_t leaf_fill;
  walker_t leaf_fill_done_walker;
  logic large_fill_valid, upper_fill_valid;
  assoc_fill_t large_fill, upper_fill;

  func_t assoc_func;
  logic [AssocTagW-1:0] assoc_tag;
  logic large_hit, upper_hit;
  assoc_entry_t large_entry, upper_entry;

  // Nothing to clear beyond the valid flops, which reset at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_q <= 1'b0;
    else init_q <= 1'b1;
  end

  assign init_done_o = init_q;

  // Registers
  bsp_xlat_regs u_regs (
      .clk_i,
      .rst_ni,
      .reg_valid_i,
      .reg_req_i,
      .reg_ack_o,
      .reg_rsp_o,
      .root_o      (root),
      .ctrl_o      (ctrl),
      .cmd_valid_o (cmd_valid),
      .cmd_pop_i   (cmd_pop),
      .cmd_o       (cmd),
      .done_count_i(done_count)
  );

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      bypass[f] = ctrl[f].bypass;
      cap_leaf[f] = ctrl[f].cap_leaf;
      cap_large[f] = ctrl[f].cap_large;
      cap_upper[f] = ctrl[f].cap_upper;
    end
  end

  // Invalidation
  assign old_busy = queue_old_busy_i | sched_old_busy_i | cpl_old_busy_i | wr_old_busy_i
                  | msix_old_busy_i;

  bsp_xlat_inv u_inv (
      .clk_i,
      .rst_ni,
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .cmd_pop_o    (cmd_pop),
      .inv_req_i,
      .inv_done_o,
      .old_busy_i   (old_busy),
      .epoch_o      (epoch),
      .flip_o       (flip),
      .mark_o       (mark),
      .scope_o      (scope),
      .sweep_valid_o(sweep_valid),
      .sweep_set_o  (sweep_set),
      .sweep_ready_i(sweep_ready),
      .sweep_busy_i (sweep_busy),
      .done_count_o (done_count),
      .inv_event_o
  );

  assign epoch_o = epoch;

  // Lookup pipeline with the 4 KiB cache
  bsp_xlat_lookup u_lookup (
      .clk_i,
      .rst_ni,
      .enable_i               (init_q),
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .rsp_valid_o,
      .rsp_o,
      .teardown_i             (func_teardown_i),
      .bypass_i               (bypass),
      .root_i                 (root),
      .cap_leaf_i             (cap_leaf),
      .weight_i,
      .epoch_i                (epoch),
      .flip_i                 (flip),
      .mark_i                 (mark),
      .scope_i                (scope),
      .sweep_valid_i          (sweep_valid),
      .sweep_set_i            (sweep_set),
      .sweep_ready_o          (sweep_ready),
      .sweep_busy_o           (sweep_busy),
      .leaf_fill_valid_i      (leaf_fill_valid),
      .leaf_fill_ready_o      (leaf_fill_ready),
      .leaf_fill_i            (leaf_fill),
      .leaf_fill_done_o       (leaf_fill_done),
      .leaf_fill_done_walker_o(leaf_fill_done_walker),
      .walker_free_i          (walker_free),
      .walker_mergeable_i     (walker_mergeable),
      .walker_done_i          (walker_done),
      .walker_retry_i         (walker_retry),
      .walker_fill_ok_i       (walker_fill_ok),
      .walker_func_i          (walker_func),
      .walker_page_i          (walker_page),
      .walker_result_i        (walker_result),
      .walker_refs_o          (walker_refs),
      .start_valid_o          (start_valid),
      .start_o                (start),
      .assoc_func_o           (assoc_func),
      .assoc_tag_o            (assoc_tag),
      .large_hit_i            (large_hit),
      .large_i                (large_entry),
      .upper_hit_i            (upper_hit),
      .upper_i                (upper_entry),
      .fault_valid_o,
      .fault_o
  );

  // Large leaves
  bsp_xlat_assoc #(
      .Entries(LargeEntries)
  ) u_large (
      .clk_i,
      .rst_ni,
      .lookup_func_i(assoc_func),
      .lookup_tag_i (assoc_tag),
      .hit_o        (large_hit),
      .entry_o      (large_entry),
      .fill_valid_i (large_fill_valid),
      .fill_i       (large_fill),
      .cap_i        (cap_large),
      .epoch_i      (epoch),
      .clear_i      (mark),
      .scope_i      (scope)
  );

  // Table pointers
  bsp_xlat_assoc #(
      .Entries(UpperEntries)
  ) u_upper (
      .clk_i,
      .rst_ni,
      .lookup_func_i(assoc_func),
      .lookup_tag_i (assoc_tag),
      .hit_o        (upper_hit),
      .entry_o      (upper_entry),
      .fill_valid_i (upper_fill_valid),
      .fill_i       (upper_fill),
      .cap_i        (cap_upper),
      .epoch_i      (epoch),
      .clear_i      (mark),
      .scope_i      (scope)
  );

  // Walkers
  bsp_xlat_walk u_walk (
      .clk_i,
      .rst_ni,
      .start_valid_i          (start_valid),
      .start_i                (start),
      .free_o                 (walker_free),
      .mergeable_o            (walker_mergeable),
      .done_o                 (walker_done),
      .retry_o                (walker_retry),
      .fill_ok_o              (walker_fill_ok),
      .func_o                 (walker_func),
      .page_o                 (walker_page),
      .result_o               (walker_result),
      .refs_i                 (walker_refs),
      .epoch_i                (epoch),
      .flip_i                 (flip),
      .mark_i                 (mark),
      .scope_mask_i           (scope.mask),
      .walk_valid_o,
      .walk_ready_i,
      .walk_o,
      .walk_cpl_valid_i,
      .walk_cpl_i,
      .large_fill_valid_o     (large_fill_valid),
      .large_fill_o           (large_fill),
      .upper_fill_valid_o     (upper_fill_valid),
      .upper_fill_o           (upper_fill),
      .leaf_fill_valid_o      (leaf_fill_valid),
      .leaf_fill_ready_i      (leaf_fill_ready),
      .leaf_fill_o            (leaf_fill),
      .leaf_fill_done_i       (leaf_fill_done),
      .leaf_fill_done_walker_i(leaf_fill_done_walker)
  );

  // Function state is enforced by the requesting units and the RQ gate
  /* verilator lint_off UNUSEDSIGNAL */
  func_mask_t unused_enabled;
  assign unused_enabled = func_enabled_i;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  `BSP_ASSERT(XlatNoTrafficBeforeInit, !init_q |-> req_ready_o == '0)
  `BSP_ASSERT(XlatWalkCplKnown, walk_cpl_valid_i |-> !$isunknown(walk_cpl_i.walker))
  `BSP_ASSERT_KNOWN(XlatRspValidKnown, rsp_valid_o)
  `BSP_ASSERT_KNOWN(XlatWalkValidKnown, walk_valid_o)
`endif

endmodule
