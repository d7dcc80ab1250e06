// Device-to-host write path

`include "bsp_assert.svh"

module bsp_wr
  import bsp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  output logic                    init_done_o,

  // Function state
  input  func_mask_t              func_teardown_i,
  input  aperture_t [NumFunc-1:0] aperture_i,
  input  func_mask_t              epoch_i,

  // Write requests from the scheduler
  input  logic                    wr_req_valid_i,
  output logic                    wr_req_ready_o,
  input  wr_req_t                 wr_req_i,

  // Headers and payload to RQ
  output logic                    wr_hdr_valid_o,
  input  logic                    wr_hdr_ready_i,
  output rq_hdr_t                 wr_hdr_o,
  input  logic                    wr_drop_i,
  output logic                    wr_data_valid_o,
  input  logic                    wr_data_ready_i,
  output rq_beat_t                wr_data_o,

  // Per-TLP acceptance
  output logic                    d2h_done_valid_o,
  output req_done_t               d2h_done_o,

  // AXI read channels
  output logic                    axi_arvalid_o,
  input  logic                    axi_arready_i,
  output logic [AxiIdW-1:0]       axi_arid_o,
  output dev_addr_t               axi_araddr_o,
  output logic [7:0]              axi_arlen_o,
  output logic [2:0]              axi_arsize_o,
  output logic [1:0]              axi_arburst_o,
  input  logic                    axi_rvalid_i,
  output logic                    axi_rready_o,
  input  logic [AxiIdW-1:0]       axi_rid_i,
  input  data_t                   axi_rdata_i,
  input  logic [1:0]              axi_rresp_i,
  input  logic                    axi_rlast_i,

  // Holdings
  output func_mask_t              old_busy_o,
  output func_mask_t              func_busy_o,

  // Faults
  output logic                    fault_valid_o,
  output fault_t                  fault_o
);

endmodule
