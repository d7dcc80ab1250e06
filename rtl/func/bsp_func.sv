// Function state, teardown and fault reporting

`include "bsp_assert.svh"

module bsp_func
  import bsp_pkg::*;
#(
  parameter int unsigned NumFaultSrc = 9
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output logic                          init_done_o,

  // Sideband from the controller
  input  logic                          sb_vf_enable_i,
  input  logic [15:0]                   sb_num_vfs_i,
  input  func_mask_t                    sb_bme_i,
  input  func_mask_t                    sb_mse_i,
  input  logic [NumFunc-1:0][2:0]       sb_mps_i,
  input  logic [NumFunc-1:0][2:0]       sb_mrrs_i,
  input  func_mask_t                    sb_msix_en_i,
  input  func_mask_t                    sb_msix_mask_i,
  input  func_mask_t                    sb_flr_i,
  output func_mask_t                    sb_flr_done_o,

  // Register bus
  input  logic                          reg_valid_i,
  input  reg_req_t                      reg_req_i,
  output logic                          reg_ack_o,
  output reg_rsp_t                      reg_rsp_o,

  // Function state
  output func_mask_t                    func_enabled_o,
  output func_mask_t                    func_bme_o,
  output func_mask_t                    func_mse_o,
  output func_mask_t                    func_teardown_o,
  output func_mask_t                    func_scrub_o,
  output func_sb_t [NumFunc-1:0]        func_sb_o,
  output aperture_t [NumFunc-1:0]       aperture_o,

  // Teardown drain
  input  func_mask_t                    queue_busy_i,
  input  func_mask_t                    sched_busy_i,
  input  func_mask_t                    cpl_busy_i,
  input  func_mask_t                    wr_busy_i,
  output func_mask_t                    inv_req_o,
  input  func_mask_t                    inv_done_i,

  // Faults
  input  logic [NumFaultSrc-1:0]        fault_valid_i,
  input  fault_t [NumFaultSrc-1:0]      fault_i,
  output logic                          fault_event_o
);

endmodule
