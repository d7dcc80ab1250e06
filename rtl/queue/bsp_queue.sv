// Queues, descriptor prefetch and retirement

`include "bsp_assert.svh"

module bsp_queue
  import bsp_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic        init_done_o,

  // Register bus
  input  logic        reg_valid_i,
  input  reg_req_t    reg_req_i,
  output logic        reg_ack_o,
  output reg_rsp_t    reg_rsp_o,

  // Function state
  input  func_mask_t  func_enabled_i,
  input  func_mask_t  func_bme_i,
  input  func_mask_t  func_teardown_i,
  input  func_mask_t  func_scrub_i,
  input  func_mask_t  epoch_i,

  // Translation
  output logic        xlat_req_valid_o,
  input  logic        xlat_req_ready_i,
  output xlat_req_t   xlat_req_o,
  input  logic        xlat_rsp_valid_i,
  input  xlat_rsp_t   xlat_rsp_i,

  // Descriptor fetch
  output logic        fetch_valid_o,
  input  logic        fetch_ready_i,
  output fetch_req_t  fetch_o,
  input  logic        fetch_cpl_valid_i,
  input  fetch_cpl_t  fetch_cpl_i,

  // Work to the scheduler
  output logic        work_valid_o,
  input  logic        work_ready_i,
  output work_t       work_o,
  input  logic [NumCtx-1:0] stage_free_i,
  input  logic        issued_valid_i,
  input  issued_t     issued_i,

  // Request completion
  input  logic        h2d_done_valid_i,
  input  req_done_t   h2d_done_i,
  input  logic        d2h_done_valid_i,
  input  req_done_t   d2h_done_i,

  // Completion records to RQ
  output logic        rec_hdr_valid_o,
  input  logic        rec_hdr_ready_i,
  output rq_hdr_t     rec_hdr_o,
  input  logic        rec_drop_i,
  output logic        rec_data_valid_o,
  input  logic        rec_data_ready_i,
  output rq_beat_t    rec_data_o,

  // Interrupt events
  output logic        msix_valid_o,
  input  logic        msix_ready_i,
  output msix_event_t msix_o,

  // Holdings
  output func_mask_t  old_busy_o,
  output func_mask_t  func_busy_o,

  // Faults
  output logic [1:0]  fault_valid_o,
  output fault_t [1:0] fault_o
);

endmodule
