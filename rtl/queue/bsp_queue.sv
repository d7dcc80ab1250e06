// Queues, descriptor prefetch and retirement

`include "bsp_assert.svh"

module bsp_queue
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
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
    input func_mask_t func_enabled_i,
    input func_mask_t func_bme_i,
    input func_mask_t func_teardown_i,
    input func_mask_t func_scrub_i,
    input func_sb_t [NumFunc-1:0] func_sb_i,
    input func_mask_t epoch_i,
    input func_mask_t regs_busy_i,

    // Translation
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    input  xlat_rsp_t xlat_rsp_i,

    // Descriptor fetch
    output logic       fetch_valid_o,
    input  logic       fetch_ready_i,
    output fetch_req_t fetch_o,
    input  logic       fetch_cpl_valid_i,
    input  fetch_cpl_t fetch_cpl_i,

    // Work to the scheduler
    output logic                 work_valid_o,
    input  logic                 work_ready_i,
    output work_t                work_o,
    input  logic    [NumCtx-1:0] stage_free_i,
    input  logic                 issued_valid_i,
    input  issued_t              issued_i,

    // Request completion
    input logic      h2d_done_valid_i,
    input req_done_t h2d_done_i,
    input logic      d2h_done_valid_i,
    input req_done_t d2h_done_i,

    // Completion records to RQ
    output logic     rec_hdr_valid_o,
    input  logic     rec_hdr_ready_i,
    output rq_hdr_t  rec_hdr_o,
    input  logic     rec_drop_i,
    output logic     rec_data_valid_o,
    input  logic     rec_data_ready_i,
    output rq_beat_t rec_data_o,

    // Interrupt events
    output logic        msix_valid_o,
    input  logic        msix_ready_i,
    output msix_event_t msix_o,

    // Holdings
    output func_mask_t old_busy_o,
    output func_mask_t func_busy_o,
    output logic [NumQueue-1:0] halted_o,

    // Faults
    output logic   [1:0] fault_valid_o,
    output fault_t [1:0] fault_o
);

  // Queue state and registers
  logic fetch_op_valid, link_valid, link_ready, link_done;
  fetch_op_t  fetch_op;
  link_op_t   link_op;
  func_mask_t fetch_room;
  logic [NumFunc-1:0][DescCountW-1:0] fetch_cap, fetch_limit, slot_avail;
  logic [NumFunc-1:0][SlotCountW-1:0] slot_allow;

  // Keep each fetch within the function's read request size (128 bytes is four descriptors)
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      fetch_limit[f] = fetch_cap[f];
      if (func_sb_i[f].mrrs == 3'd0 && fetch_cap[f] > DescCountW'(4))
        fetch_limit[f] = DescCountW'(4);
    end
  end
  logic chain_valid;
  slot_t chain_prev, chain_next;
  logic ret_valid, ret_ready, ret_done;
  ret_op_t ret_op;
  ret_rsp_t ret_rsp;
  logic free_valid;
  slot_t free_slot;
  func_t free_func;
  logic [NumSlot-1:0] first;
  logic first_set;
  logic [NumQueue-1:0] halted;
  logic [1:0] state_fault_valid;
  fault_t [1:0] state_fault;

  // Slots and intake
  logic reserve_valid, unreserve_valid, alloc_valid, alloc_take;
  quota_event_t reserve, unreserve;
  slot_t alloc_slot;
  logic slot_write_valid;
  slot_write_t slot_write;
  logic append_valid;
  ctx_t append_ctx;
  slot_t append_slot;
  logic skip_valid;
  slot_t skip_slot;
  logic [NumSlot-1:0] done;
  status_e [NumSlot-1:0] status;

  // Release of functions in teardown
  logic [NumSlot-1:0] sent, started, keep, closing;
  func_mask_t handoff_busy, release_hold, func_release;

  // Translation clients
  logic fetch_xreq_valid, fetch_xreq_ready, record_xreq_valid, record_xreq_ready;
  xlat_req_t fetch_xreq, record_xreq;
  logic xlat_sel, xlat_lock_q, xlat_sel_q, xlat_prefer_q;

  // Faults and holdings
  logic desc_fault_valid, desc_fault_pending, desc_fault_pop, desc_fault_room;
  fault_t desc_fault, desc_fault_head;
  func_mask_t func_work;
  func_mask_t fetch_busy, slot_busy, record_busy, fetch_old_busy, record_old_busy;
  logic init_done_q;

  bsp_queue_state u_state (
      .clk_i,
      .rst_ni,
      .reg_valid_i,
      .reg_req_i,
      .reg_ack_o,
      .reg_rsp_o,
      .func_enabled_i,
      .func_bme_i,
      .func_teardown_i,
      .func_scrub_i,
      .regs_busy_i,
      .func_release_i  (func_release),
      .fetch_room_i    (fetch_room),
      .fetch_cap_i     (fetch_limit),
      .fetch_allow_i   (slot_allow),
      .fetch_op_valid_o(fetch_op_valid),
      .fetch_op_o      (fetch_op),
      .link_valid_i    (link_valid),
      .link_ready_o    (link_ready),
      .link_i          (link_op),
      .link_done_o     (link_done),
      .chain_valid_i   (chain_valid),
      .chain_prev_i    (chain_prev),
      .chain_next_i    (chain_next),
      .alloc_valid_i   (alloc_take),
      .alloc_slot_i    (alloc_slot),
      .ret_valid_i     (ret_valid),
      .ret_ready_o     (ret_ready),
      .ret_i           (ret_op),
      .ret_done_o      (ret_done),
      .ret_rsp_o       (ret_rsp),
      .free_valid_o    (free_valid),
      .free_slot_o     (free_slot),
      .free_func_o     (free_func),
      .first_o         (first),
      .first_set_o     (first_set),
      .halted_o        (halted),
      .work_o          (func_work),
      .fault_valid_o   (state_fault_valid),
      .fault_o         (state_fault)
  );

  bsp_queue_slots u_slots (
      .clk_i,
      .rst_ni,
      .reserve_valid_i  (reserve_valid),
      .reserve_i        (reserve),
      .unreserve_valid_i(unreserve_valid),
      .unreserve_i      (unreserve),
      .free_valid_i     (free_valid),
      .free_slot_i      (free_slot),
      .free_func_i      (free_func),
      .alloc_valid_o    (alloc_valid),
      .alloc_slot_o     (alloc_slot),
      .alloc_take_i     (alloc_take),
      .alloc_func_i     (qid_func(slot_write.qid)),
      .avail_o          (slot_avail),
      .allow_o          (slot_allow),
      .busy_o           (slot_busy),
      .work_i           (func_work),
      .func_teardown_i,
      .hold_i           (release_hold),
      .keep_i           (keep),
      .closing_o        (closing),
      .release_o        (func_release)
  );

  // Keep slots that are retiring or have requests in flight
  assign keep = started | (sent & ~done);
  assign release_hold = fetch_busy | handoff_busy;

  bsp_queue_fetch u_fetch (
      .clk_i,
      .rst_ni,
      .func_bme_i,
      .func_teardown_i,
      .epoch_i,
      .halted_i          (halted),
      .fetch_op_valid_i  (fetch_op_valid),
      .fetch_op_i        (fetch_op),
      .fetch_room_o      (fetch_room),
      .fetch_cap_o       (fetch_cap),
      .link_valid_o      (link_valid),
      .link_ready_i      (link_ready),
      .link_o            (link_op),
      .link_done_i       (link_done),
      .chain_valid_o     (chain_valid),
      .chain_prev_o      (chain_prev),
      .chain_next_o      (chain_next),
      .slot_avail_i      (slot_avail),
      .reserve_valid_o   (reserve_valid),
      .reserve_o         (reserve),
      .unreserve_valid_o (unreserve_valid),
      .unreserve_o       (unreserve),
      .alloc_valid_i     (alloc_valid),
      .alloc_slot_i      (alloc_slot),
      .alloc_take_o      (alloc_take),
      .xreq_valid_o      (fetch_xreq_valid),
      .xreq_ready_i      (fetch_xreq_ready),
      .xreq_o            (fetch_xreq),
      .xrsp_valid_i      (xlat_rsp_valid_i && !xlat_rsp_i.id[XlatIdW-1]),
      .xrsp_i            (xlat_rsp_i),
      .fetch_valid_o,
      .fetch_ready_i,
      .fetch_o,
      .fetch_cpl_valid_i,
      .fetch_cpl_i,
      .slot_write_valid_o(slot_write_valid),
      .slot_write_o      (slot_write),
      .append_valid_o    (append_valid),
      .append_ctx_o      (append_ctx),
      .append_slot_o     (append_slot),
      .fault_valid_o     (desc_fault_valid),
      .fault_o           (desc_fault),
      .busy_o            (fetch_busy),
      .old_busy_o        (fetch_old_busy)
  );

  bsp_queue_track u_track (
      .clk_i,
      .rst_ni,
      .slot_write_valid_i(slot_write_valid),
      .slot_write_i      (slot_write),
      .skip_valid_i      (skip_valid),
      .skip_slot_i       (skip_slot),
      .free_valid_i      (free_valid),
      .free_slot_i       (free_slot),
      .issued_valid_i,
      .issued_i,
      .h2d_done_valid_i,
      .h2d_done_i,
      .d2h_done_valid_i,
      .d2h_done_i,
      .done_o            (done),
      .status_o          (status)
  );

  bsp_queue_handoff u_handoff (
      .clk_i,
      .rst_ni,
      .func_enabled_i,
      .func_teardown_i,
      .func_scrub_i,
      .halted_i          (halted),
      .first_i           (first),
      .first_set_i       (first_set),
      .slot_write_valid_i(slot_write_valid),
      .slot_write_i      (slot_write),
      .append_valid_i    (append_valid),
      .append_ctx_i      (append_ctx),
      .append_slot_i     (append_slot),
      .work_valid_o,
      .work_ready_i,
      .work_o,
      .stage_free_i,
      .skip_valid_o      (skip_valid),
      .skip_slot_o       (skip_slot),
      .sent_o            (sent),
      .busy_o            (handoff_busy)
  );

  bsp_queue_retire u_retire (
      .clk_i,
      .rst_ni,
      .func_teardown_i,
      .epoch_i,
      .halted_i          (halted),
      .first_i           (first),
      .done_i            (done),
      .status_i          (status),
      .slot_write_valid_i(slot_write_valid),
      .slot_write_i      (slot_write),
      .free_valid_i      (free_valid),
      .free_slot_i       (free_slot),
      .closing_i         (closing),
      .ret_valid_o       (ret_valid),
      .ret_ready_i       (ret_ready),
      .ret_o             (ret_op),
      .ret_done_i        (ret_done),
      .ret_rsp_i         (ret_rsp),
      .xreq_valid_o      (record_xreq_valid),
      .xreq_ready_i      (record_xreq_ready),
      .xreq_o            (record_xreq),
      .xrsp_valid_i      (xlat_rsp_valid_i && xlat_rsp_i.id[XlatIdW-1]),
      .xrsp_i            (xlat_rsp_i),
      .rec_hdr_valid_o,
      .rec_hdr_ready_i,
      .rec_hdr_o,
      .rec_drop_i,
      .rec_data_valid_o,
      .rec_data_ready_i,
      .rec_data_o,
      .msix_valid_o,
      .msix_ready_i,
      .msix_o,
      .started_o         (started),
      .busy_o            (record_busy),
      .old_busy_o        (record_old_busy)
  );

  // Share the translation port, holding a choice until it is taken
  always_comb begin
    if (xlat_lock_q) xlat_sel = xlat_sel_q;
    else if (fetch_xreq_valid && record_xreq_valid) xlat_sel = xlat_prefer_q;
    else xlat_sel = record_xreq_valid;
  end

  assign xlat_req_valid_o = xlat_sel ? record_xreq_valid : fetch_xreq_valid;
  assign xlat_req_o = xlat_sel ? record_xreq : fetch_xreq;
  assign fetch_xreq_ready = xlat_req_ready_i && !xlat_sel;
  assign record_xreq_ready = xlat_req_ready_i && xlat_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_lock_q <= 1'b0;
      xlat_sel_q <= 1'b0;
      xlat_prefer_q <= 1'b0;
    end else begin
      xlat_lock_q <= xlat_req_valid_o && !xlat_req_ready_i;
      xlat_sel_q  <= xlat_sel;
      if (xlat_req_valid_o && xlat_req_ready_i) xlat_prefer_q <= !xlat_sel;
    end
  end

  // Merge descriptor faults behind register faults
  bsp_fifo #(
      .Width($bits(fault_t)),
      .Depth(4)
  ) u_fault_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (desc_fault_valid),
      .in_ready_o (desc_fault_room),
      .in_data_i  (desc_fault),
      .out_valid_o(desc_fault_pending),
      .out_ready_i(desc_fault_pop),
      .out_data_o (desc_fault_head),
      .count_o    ()
  );

  assign desc_fault_pop = desc_fault_pending && !state_fault_valid[0];
  assign fault_valid_o = {state_fault_valid[1], state_fault_valid[0] || desc_fault_pending};
  assign fault_o = {state_fault[1], state_fault_valid[0] ? state_fault[0] : desc_fault_head};

  // Report holdings and initialization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign func_busy_o = slot_busy | fetch_busy | record_busy;
  assign old_busy_o  = fetch_old_busy | record_old_busy;

  // Halts also stop the descriptors the scheduler holds
  assign halted_o = halted;

  assign init_done_o = init_done_q;

`ifndef SYNTHESIS
  `BSP_ASSERT_STABLE(QueueXlatStable, xlat_req_valid_o, xlat_req_ready_i, xlat_req_o)
  `BSP_ASSERT_STABLE(QueueWorkStable, work_valid_o, work_ready_i, work_o)
  `BSP_ASSERT_STABLE(QueueFetchStable, fetch_valid_o, fetch_ready_i, fetch_o)
  `BSP_ASSERT(QueueWorkCtxFree,
              work_valid_o |-> stage_free_i[{work_o.dir[0], work_o.func}] || $past(work_valid_o))
  `BSP_ASSERT(QueueFaultRoom, desc_fault_valid |-> desc_fault_room)
  `BSP_ASSERT(QueueAllocWrite,
              alloc_take == slot_write_valid && (!alloc_take || slot_write.slot == alloc_slot))
  `BSP_ASSERT_KNOWN(QueueAckKnown, reg_ack_o)
  `BSP_ASSERT_KNOWN(QueueFetchValidKnown, fetch_valid_o)
  `BSP_ASSERT_KNOWN(QueueWorkValidKnown, work_valid_o)
  `BSP_ASSERT_KNOWN(QueueRecValidKnown, rec_hdr_valid_o)
`endif

endmodule
