// MSI-X tables and message delivery

`include "bsp_assert.svh"

module bsp_msix
  import bsp_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output logic                   init_done_o,

  // Register bus
  input  logic                   reg_valid_i,
  input  reg_req_t               reg_req_i,
  output logic                   reg_ack_o,
  output reg_rsp_t               reg_rsp_o,

  // Function state
  input  func_mask_t             func_bme_i,
  input  func_mask_t             func_teardown_i,
  input  func_mask_t             func_scrub_i,
  input  func_sb_t [NumFunc-1:0] func_sb_i,
  input  func_mask_t             epoch_i,

  // Events
  input  logic                   event_valid_i,
  output logic                   event_ready_o,
  input  msix_event_t            event_i,
  input  logic                   inv_event_i,
  input  logic                   fault_event_i,

  // Translation of message addresses
  output logic                   xlat_req_valid_o,
  input  logic                   xlat_req_ready_i,
  output xlat_req_t              xlat_req_o,
  input  logic                   xlat_rsp_valid_i,
  input  xlat_rsp_t              xlat_rsp_i,

  // Messages to RQ
  output logic                   msi_hdr_valid_o,
  input  logic                   msi_hdr_ready_i,
  output rq_hdr_t                msi_hdr_o,
  input  logic                   msi_drop_i,
  output logic                   msi_data_valid_o,
  input  logic                   msi_data_ready_i,
  output rq_beat_t               msi_data_o,

  // Holdings
  output func_mask_t             old_busy_o,

  // Faults
  output logic                   fault_valid_o,
  output fault_t                 fault_o
);

endmodule
