// Completion intake, buffer and drain

`include "bsp_assert.svh"

module bsp_cpl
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
  input  func_mask_t             func_teardown_i,
  input  aperture_t [NumFunc-1:0] aperture_i,
  input  func_mask_t             epoch_i,

  // Completions in
  input  logic                   rc_valid_i,
  output logic                   rc_ready_o,
  input  logic                   rc_sop_i,
  input  logic                   rc_eop_i,
  input  hdr_t                   rc_hdr_i,
  input  func_t                  rc_func_i,
  input  lanes_t                 rc_dw_en_i,
  input  data_t                  rc_data_i,

  // Tags
  output logic                   fetch_tag_valid_o,
  output tag_t                   fetch_tag_o,
  output logic                   data_tag_valid_o,
  output tag_t                   data_tag_o,
  input  logic                   rd_issue_valid_i,
  input  rd_issue_t              rd_issue_i,
  output logic [1:0]             release_valid_o,
  output quota_release_t [1:0]   release_o,

  // Deliveries
  output logic                   walk_cpl_valid_o,
  output walk_cpl_t              walk_cpl_o,
  output logic                   fetch_cpl_valid_o,
  output fetch_cpl_t             fetch_cpl_o,
  output logic                   h2d_done_valid_o,
  output req_done_t              h2d_done_o,

  // AXI write channels
  output logic                   axi_awvalid_o,
  input  logic                   axi_awready_i,
  output logic [AxiIdW-1:0]      axi_awid_o,
  output dev_addr_t              axi_awaddr_o,
  output logic [7:0]             axi_awlen_o,
  output logic [2:0]             axi_awsize_o,
  output logic [1:0]             axi_awburst_o,
  output logic                   axi_wvalid_o,
  input  logic                   axi_wready_i,
  output data_t                  axi_wdata_o,
  output strb_t                  axi_wstrb_o,
  output logic                   axi_wlast_o,
  input  logic                   axi_bvalid_i,
  output logic                   axi_bready_o,
  input  logic [AxiIdW-1:0]      axi_bid_i,
  input  logic [1:0]             axi_bresp_i,

  // Holdings
  output func_mask_t             old_busy_o,
  output func_mask_t             func_busy_o,

  // Faults
  output logic [1:0]             fault_valid_o,
  output fault_t [1:0]           fault_o
);

endmodule
