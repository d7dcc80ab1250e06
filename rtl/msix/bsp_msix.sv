// MSI-X tables and message delivery

`include "bsp_assert.svh"

module bsp_msix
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
    input func_mask_t               func_bme_i,
    input func_mask_t               func_teardown_i,
    input func_mask_t               func_scrub_i,
    input func_sb_t   [NumFunc-1:0] func_sb_i,
    input func_mask_t               epoch_i,

    // Events
    input  logic        event_valid_i,
    output logic        event_ready_o,
    input  msix_event_t event_i,
    input  logic        inv_event_i,
    input  logic        fault_event_i,

    // Translation of message addresses
    output logic      xlat_req_valid_o,
    input  logic      xlat_req_ready_i,
    output xlat_req_t xlat_req_o,
    input  logic      xlat_rsp_valid_i,
    input  xlat_rsp_t xlat_rsp_i,

    // Messages to RQ
    output logic     msi_hdr_valid_o,
    input  logic     msi_hdr_ready_i,
    output rq_hdr_t  msi_hdr_o,
    input  logic     msi_drop_i,
    output logic     msi_data_valid_o,
    input  logic     msi_data_ready_i,
    output rq_beat_t msi_data_o,

    // Holdings
    output func_mask_t old_busy_o,

    // Faults
    output logic   fault_valid_o,
    output fault_t fault_o
);

  localparam int unsigned NumEntry = NumFunc * MsixVectors;
  localparam int unsigned EntryW = FuncW + MsixVecW;

  typedef logic [MsixVecW-1:0] vector_t;

  // Function state
  func_mask_t msix_en;
  func_mask_t func_masked;
  func_mask_t deliver;
  func_mask_t was_masked_q;
  logic       init_q;

  // Treat teardown as disabled and a bus-master clear as masked
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      msix_en[f] = func_sb_i[f].msix_en && !func_teardown_i[f];
      func_masked[f] = func_sb_i[f].msix_mask || !func_bme_i[f];
      deliver[f] = msix_en[f] && !func_masked[f];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b0;
      was_masked_q <= '1;
    end else begin
      init_q <= 1'b1;
      was_masked_q <= func_masked;
    end
  end

  assign init_done_o = init_q;

  // Table
  logic       [ NumFunc-1:0][MsixVectors-1:0] pending_q;
  logic       [NumEntry-1:0]                  vector_mask;
  logic                                       mask_write;
  logic       [  EntryW-1:0]                  mask_entry;
  logic                                       mask_value;
  vector_t                                    inv_vector;
  logic                                       inv_enable;
  vector_t                                    fault_vector;
  logic                                       fault_enable;
  logic                                       fill_valid;
  logic       [  EntryW-1:0]                  fill_entry;
  logic                                       fill_ready;
  host_addr_t                                 fill_addr;
  logic       [        31:0]                  fill_data;

  bsp_msix_table u_table (
      .clk_i,
      .rst_ni,
      .reg_valid_i,
      .reg_req_i,
      .reg_ack_o,
      .reg_rsp_o,
      .pending_i     (pending_q),
      .func_scrub_i,
      .vector_mask_o (vector_mask),
      .mask_write_o  (mask_write),
      .mask_entry_o  (mask_entry),
      .mask_value_o  (mask_value),
      .inv_vector_o  (inv_vector),
      .inv_enable_o  (inv_enable),
      .fault_vector_o(fault_vector),
      .fault_enable_o(fault_enable),
      .fill_valid_i  (fill_valid),
      .fill_entry_i  (fill_entry),
      .fill_ready_o  (fill_ready),
      .fill_addr_o   (fill_addr),
      .fill_data_o   (fill_data)
  );

  // Register function events before they are judged
  logic        event_head_valid_q;
  msix_event_t event_head_q;
  logic        event_load;
  logic        event_take;

  assign event_ready_o = init_q && (!event_head_valid_q || event_take);
  assign event_load = event_valid_i && event_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_head_valid_q <= 1'b0;
    else if (event_ready_o) event_head_valid_q <= event_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (event_load) event_head_q <= event_i;
  end

  // Judge events against masks
  logic event_masked;
  logic event_direct;
  logic inv_take;
  logic inv_vector_masked;
  logic fault_take;
  logic fault_vector_masked;

  // Merge an event in the cycle the function mask clears with the pending message
  assign event_masked = func_masked[event_head_q.func]
                        || vector_mask[{event_head_q.func, event_head_q.vector}]
                        || (was_masked_q[event_head_q.func]
                            && pending_q[event_head_q.func][event_head_q.vector]);

  assign inv_vector_masked = vector_mask[{FuncW'(0), inv_vector}];
  assign fault_vector_masked = vector_mask[{FuncW'(0), fault_vector}];
  assign inv_take = inv_event_i && inv_enable && msix_en[0];
  assign fault_take = fault_event_i && fault_enable && msix_en[0];

  // Queue events and scan functions for work
  logic    slot_free;
  logic    event_func_room;
  logic    scan_func_room;
  func_t   scan_func;
  func_t   scan_next_func;
  vector_t scan_vector;
  logic    scan_alloc;
  logic    scan_pop;
  logic    head_masked;
  vector_t scan_head;
  logic    alloc_pending;
  vector_t pending_vector;

  bsp_msix_event u_event (
      .clk_i,
      .rst_ni,
      .init_i           (init_q),
      .msix_en_i        (msix_en),
      .func_masked_i    (func_masked),
      .deliver_i        (deliver),
      .vector_mask_i    (vector_mask),
      .pending_i        (pending_q),
      .event_valid_i    (event_head_valid_q),
      .event_ready_o    (),
      .event_i          (event_head_q),
      .event_masked_i   (event_masked),
      .event_take_o     (event_take),
      .event_direct_o   (event_direct),
      .inv_take_i       (inv_take),
      .inv_masked_i     (inv_vector_masked),
      .inv_vector_i     (inv_vector),
      .fault_take_i     (fault_take),
      .fault_masked_i   (fault_vector_masked),
      .fault_vector_i   (fault_vector),
      .slot_free_i      (slot_free),
      .event_func_room_i(event_func_room),
      .scan_func_room_i (scan_func_room),
      .scan_func_o      (scan_func),
      .scan_next_func_o (scan_next_func),
      .scan_vector_o    (scan_vector),
      .scan_alloc_o     (scan_alloc),
      .scan_pop_o       (scan_pop),
      .head_masked_o    (head_masked),
      .scan_head_o      (scan_head),
      .alloc_pending_o  (alloc_pending),
      .pending_vector_o (pending_vector)
  );

  // Form and send messages
  logic    hold_valid;
  func_t   hold_func;
  vector_t hold_vector;

  bsp_msix_msg u_msg (
      .clk_i,
      .rst_ni,
      .func_teardown_i,
      .epoch_i,
      .msix_en_i        (msix_en),
      .func_masked_i    (func_masked),
      .func_scrub_i,
      .mask_write_i     (mask_write),
      .mask_entry_i     (mask_entry),
      .mask_value_i     (mask_value),
      .event_load_i     (event_load),
      .event_next_func_i(event_i.func),
      .event_direct_i   (event_direct),
      .event_i          (event_head_q),
      .scan_alloc_i     (scan_alloc),
      .scan_func_i      (scan_func),
      .scan_next_func_i (scan_next_func),
      .scan_vector_i    (scan_vector),
      .slot_free_o      (slot_free),
      .event_func_room_o(event_func_room),
      .scan_func_room_o (scan_func_room),
      .fill_valid_o     (fill_valid),
      .fill_entry_o     (fill_entry),
      .fill_ready_i     (fill_ready),
      .fill_addr_i      (fill_addr),
      .fill_data_i      (fill_data),
      .xlat_req_valid_o,
      .xlat_req_ready_i,
      .xlat_req_o,
      .xlat_rsp_valid_i,
      .xlat_rsp_i,
      .msi_hdr_valid_o,
      .msi_hdr_ready_i,
      .msi_hdr_o,
      .msi_drop_i,
      .msi_data_valid_o,
      .msi_data_ready_i,
      .msi_data_o,
      .hold_valid_o     (hold_valid),
      .hold_func_o      (hold_func),
      .hold_vector_o    (hold_vector),
      .old_busy_o,
      .fault_valid_o,
      .fault_o
  );

  // Pending bits
  logic [NumFunc-1:0][MsixVectors-1:0] pending_set;
  logic [NumFunc-1:0][MsixVectors-1:0] pending_clear;

  always_comb begin
    pending_set   = '0;
    pending_clear = '0;

    // Return a message held back by a mask
    if (hold_valid) pending_set[hold_func][hold_vector] = 1'b1;

    // Hold back events on masked vectors
    if (event_take && msix_en[event_head_q.func] && event_masked) begin
      pending_set[event_head_q.func][event_head_q.vector] = 1'b1;
    end
    if (inv_take && (func_masked[0] || inv_vector_masked)) pending_set[0][inv_vector] = 1'b1;
    if (fault_take && (func_masked[0] || fault_vector_masked)) begin
      pending_set[0][fault_vector] = 1'b1;
    end

    // Return queued events of masked vectors
    if (scan_pop && head_masked) pending_set[scan_func][scan_head] = 1'b1;

    if (alloc_pending) pending_clear[scan_func][pending_vector] = 1'b1;
  end

  // Clear a pending bit only for its own message, a new set wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_i[f]) pending_q[f] <= '0;
        else pending_q[f] <= (pending_q[f] & ~pending_clear[f]) | pending_set[f];
      end
    end
  end

`ifndef SYNTHESIS
  // Track the pending bit consumed last cycle
  logic consumed_q;
  func_t consumed_func_q;
  vector_t consumed_vector_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumed_q <= 1'b0;
      consumed_func_q <= '0;
      consumed_vector_q <= '0;
    end else begin
      consumed_q <= alloc_pending && !pending_set[scan_func][pending_vector];
      consumed_func_q <= scan_func;
      consumed_vector_q <= pending_vector;
    end
  end

  `BSP_ASSERT(MsixPendingOneMessage, consumed_q |-> !pending_q[consumed_func_q][consumed_vector_q])
  `BSP_ASSERT(MsixDirectUnmasked,
              event_direct |-> !vector_mask[{event_head_q.func, event_head_q.vector}])
  `BSP_ASSERT(MsixScanUnmasked, scan_alloc |-> !vector_mask[{scan_func, scan_vector}])
`endif

endmodule
