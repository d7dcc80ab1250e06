// I/O address translation

`include "bsp_assert.svh"

module bsp_xlat
  import bsp_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  output logic                         init_done_o,

  // Register bus
  input  logic                         reg_valid_i,
  input  reg_req_t                     reg_req_i,
  output logic                         reg_ack_o,
  output reg_rsp_t                     reg_rsp_o,

  // Function state
  input  func_mask_t                   func_enabled_i,

  // Lookups
  input  logic [NumXlatClient-1:0]     req_valid_i,
  output logic [NumXlatClient-1:0]     req_ready_o,
  input  xlat_req_t [NumXlatClient-1:0] req_i,
  output logic [NumXlatClient-1:0]     rsp_valid_o,
  output xlat_rsp_t [NumXlatClient-1:0] rsp_o,

  // Walk reads
  output logic                         walk_valid_o,
  input  logic                         walk_ready_i,
  output walk_req_t                    walk_o,
  input  logic                         walk_cpl_valid_i,
  input  walk_cpl_t                    walk_cpl_i,

  // Invalidation
  output func_mask_t                   epoch_o,
  input  func_mask_t                   inv_req_i,
  output func_mask_t                   inv_done_o,
  input  func_mask_t                   queue_old_busy_i,
  input  func_mask_t                   sched_old_busy_i,
  input  func_mask_t                   cpl_old_busy_i,
  input  func_mask_t                   wr_old_busy_i,
  input  func_mask_t                   msix_old_busy_i,
  output logic                         inv_event_o,

  // Faults
  output logic                         fault_valid_o,
  output fault_t                       fault_o
);

endmodule
