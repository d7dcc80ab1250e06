// Request scheduler and RQ multiplexer

`include "bsp_assert.svh"

module bsp_sched
  import bsp_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                init_done_o,

  // Register bus
  input  logic                reg_valid_i,
  input  reg_req_t            reg_req_i,
  output logic                reg_ack_o,
  output reg_rsp_t            reg_rsp_o,

  // Function state
  input  func_mask_t          func_enabled_i,
  input  func_mask_t          func_bme_i,
  input  func_mask_t          func_teardown_i,
  input  func_mask_t          func_scrub_i,
  input  func_sb_t [NumFunc-1:0] func_sb_i,
  input  func_mask_t          epoch_i,

  // Work from the queues
  input  logic                work_valid_i,
  output logic                work_ready_o,
  input  work_t               work_i,
  output logic [NumCtx-1:0]   stage_free_o,
  output logic                issued_valid_o,
  output issued_t             issued_o,

  // Translation
  output logic                xlat_req_valid_o,
  input  logic                xlat_req_ready_i,
  output xlat_req_t           xlat_req_o,
  input  logic                xlat_rsp_valid_i,
  input  xlat_rsp_t           xlat_rsp_i,

  // Tags
  input  logic                fetch_tag_valid_i,
  input  tag_t                fetch_tag_i,
  input  logic                data_tag_valid_i,
  input  tag_t                data_tag_i,
  output logic                rd_issue_valid_o,
  output rd_issue_t           rd_issue_o,
  input  logic [1:0]          release_valid_i,
  input  quota_release_t [1:0] release_i,

  // Walk reads
  input  logic                walk_valid_i,
  output logic                walk_ready_o,
  input  walk_req_t           walk_i,

  // Descriptor fetches
  input  logic                fetch_valid_i,
  output logic                fetch_ready_o,
  input  fetch_req_t          fetch_i,

  // Completion records
  input  logic                rec_hdr_valid_i,
  output logic                rec_hdr_ready_o,
  input  rq_hdr_t             rec_hdr_i,
  output logic                rec_drop_o,
  input  logic                rec_data_valid_i,
  output logic                rec_data_ready_o,
  input  rq_beat_t            rec_data_i,

  // MSI-X writes
  input  logic                msi_hdr_valid_i,
  output logic                msi_hdr_ready_o,
  input  rq_hdr_t             msi_hdr_i,
  output logic                msi_drop_o,
  input  logic                msi_data_valid_i,
  output logic                msi_data_ready_o,
  input  rq_beat_t            msi_data_i,

  // D2H writes
  output logic                wr_req_valid_o,
  input  logic                wr_req_ready_i,
  output wr_req_t             wr_req_o,
  input  logic                wr_hdr_valid_i,
  output logic                wr_hdr_ready_o,
  input  rq_hdr_t             wr_hdr_i,
  output logic                wr_drop_o,
  input  logic                wr_data_valid_i,
  output logic                wr_data_ready_o,
  input  rq_beat_t            wr_data_i,

  // Requests out
  output logic                rq_hdr_valid_o,
  input  logic                rq_hdr_ready_i,
  output hdr_t                rq_hdr_o,
  output func_t               rq_hdr_func_o,
  output logic                rq_data_valid_o,
  input  logic                rq_data_ready_i,
  output data_t               rq_data_o,
  output lanes_t              rq_data_dw_en_o,
  output logic                rq_data_last_o,

  // Holdings and status
  output func_mask_t          old_busy_o,
  output func_mask_t          func_busy_o,
  output logic                quota_overcommit_o,

  // Faults
  output logic                fault_valid_o,
  output fault_t              fault_o
);

endmodule
