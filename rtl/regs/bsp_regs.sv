// Register front end

`include "bsp_assert.svh"

module bsp_regs
  import bsp_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      init_done_i,

  // Host requests in
  input  logic                      cq_valid_i,
  output logic                      cq_ready_o,
  input  cq_beat_t                  cq_i,
  output logic                      cq_np_ok_o,

  // Completions out
  output logic                      cc_valid_o,
  input  logic                      cc_ready_i,
  output logic                      cc_sop_o,
  output logic                      cc_eop_o,
  output hdr_t                      cc_hdr_o,
  output func_t                     cc_func_o,
  output lanes_t                    cc_dw_en_o,
  output data_t                     cc_data_o,

  // Register bus
  output logic [NumRegUnit-1:0]     reg_valid_o,
  output reg_req_t                  reg_req_o,
  input  logic [NumRegUnit-1:0]     reg_ack_i,
  input  reg_rsp_t [NumRegUnit-1:0] reg_rsp_i,

  // Function state
  input  func_mask_t                func_enabled_i,
  input  func_mask_t                func_mse_i,
  input  func_mask_t                func_teardown_i,

  // Global status
  input  logic                      quota_overcommit_i,

  // Faults
  output logic                      fault_valid_o,
  output fault_t                    fault_o
);

endmodule
