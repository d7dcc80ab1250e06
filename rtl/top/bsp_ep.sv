// Endpoint function layer top

`include "bsp_assert.svh"

module bsp_ep
  import bsp_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // Host requests in
  input  logic                    cq_valid_i,
  output logic                    cq_ready_o,
  input  logic                    cq_sop_i,
  input  logic                    cq_eop_i,
  input  hdr_t                    cq_hdr_i,
  input  func_t                   cq_func_i,
  input  logic [BarW-1:0]         cq_bar_i,
  input  lanes_t                  cq_dw_en_i,
  input  data_t                   cq_data_i,
  output logic                    cq_np_ok_o,

  // Completions out
  output logic                    cc_valid_o,
  input  logic                    cc_ready_i,
  output logic                    cc_sop_o,
  output logic                    cc_eop_o,
  output hdr_t                    cc_hdr_o,
  output func_t                   cc_func_o,
  output lanes_t                  cc_dw_en_o,
  output data_t                   cc_data_o,

  // Requests out
  output logic                    rq_hdr_valid_o,
  input  logic                    rq_hdr_ready_i,
  output hdr_t                    rq_hdr_o,
  output func_t                   rq_hdr_func_o,
  output logic                    rq_data_valid_o,
  input  logic                    rq_data_ready_i,
  output data_t                   rq_data_o,
  output lanes_t                  rq_data_dw_en_o,
  output logic                    rq_data_last_o,

  // Completions in
  input  logic                    rc_valid_i,
  output logic                    rc_ready_o,
  input  logic                    rc_sop_i,
  input  logic                    rc_eop_i,
  input  hdr_t                    rc_hdr_i,
  input  func_t                   rc_func_i,
  input  lanes_t                  rc_dw_en_i,
  input  data_t                   rc_data_i,

  // Sideband
  input  logic                    sb_vf_enable_i,
  input  logic [15:0]             sb_num_vfs_i,
  input  func_mask_t              sb_bme_i,
  input  func_mask_t              sb_mse_i,
  input  logic [NumFunc-1:0][2:0] sb_mps_i,
  input  logic [NumFunc-1:0][2:0] sb_mrrs_i,
  input  func_mask_t              sb_msix_en_i,
  input  func_mask_t              sb_msix_mask_i,
  input  func_mask_t              sb_flr_i,
  output func_mask_t              sb_flr_done_o,

  // AXI4 manager
  output logic                    m_axi_awvalid_o,
  input  logic                    m_axi_awready_i,
  output logic [AxiIdW-1:0]       m_axi_awid_o,
  output dev_addr_t               m_axi_awaddr_o,
  output logic [7:0]              m_axi_awlen_o,
  output logic [2:0]              m_axi_awsize_o,
  output logic [1:0]              m_axi_awburst_o,
  output logic                    m_axi_wvalid_o,
  input  logic                    m_axi_wready_i,
  output data_t                   m_axi_wdata_o,
  output strb_t                   m_axi_wstrb_o,
  output logic                    m_axi_wlast_o,
  input  logic                    m_axi_bvalid_i,
  output logic                    m_axi_bready_o,
  input  logic [AxiIdW-1:0]       m_axi_bid_i,
  input  logic [1:0]              m_axi_bresp_i,
  output logic                    m_axi_arvalid_o,
  input  logic                    m_axi_arready_i,
  output logic [AxiIdW-1:0]       m_axi_arid_o,
  output dev_addr_t               m_axi_araddr_o,
  output logic [7:0]              m_axi_arlen_o,
  output logic [2:0]              m_axi_arsize_o,
  output logic [1:0]              m_axi_arburst_o,
  input  logic                    m_axi_rvalid_i,
  output logic                    m_axi_rready_o,
  input  logic [AxiIdW-1:0]       m_axi_rid_i,
  input  data_t                   m_axi_rdata_i,
  input  logic [1:0]              m_axi_rresp_i,
  input  logic                    m_axi_rlast_i
);

  localparam int unsigned NumFaultSrc = 9;

  // Fault sources that a register write can raise: the front end and both queue outputs
  localparam logic [NumFaultSrc-1:0] RegFaultSrc = 9'b0_0000_0111;

  // Initialization
  logic queue_init_done, xlat_init_done, sched_init_done, cpl_init_done;
  logic wr_init_done, msix_init_done, func_init_done;
  logic init_done;

  // Function state
  func_mask_t func_enabled, func_bme, func_mse, func_teardown, func_scrub;
  func_mask_t func_teardown_start, regs_busy;
  func_sb_t [NumFunc-1:0] func_sb;
  aperture_t [NumFunc-1:0] aperture;
  func_mask_t epoch;

  // Register bus
  logic [NumRegUnit-1:0] reg_valid;
  reg_req_t reg_req;
  logic [NumRegUnit-1:0] reg_ack;
  reg_rsp_t [NumRegUnit-1:0] reg_rsp;

  // Translation clients
  logic [NumXlatClient-1:0] xlat_req_valid, xlat_req_ready, xlat_rsp_valid;
  xlat_req_t [NumXlatClient-1:0] xlat_req;
  xlat_rsp_t [NumXlatClient-1:0] xlat_rsp;

  // Walks
  logic walk_valid, walk_ready, walk_cpl_valid;
  walk_req_t walk;
  walk_cpl_t walk_cpl;

  // Fetches
  logic fetch_valid, fetch_ready, fetch_cpl_valid;
  fetch_req_t fetch;
  fetch_cpl_t fetch_cpl;

  // Work and retirement
  logic work_valid, work_ready, issued_valid;
  work_t work;
  logic [NumCtx-1:0] stage_free;
  issued_t issued;
  logic h2d_done_valid, d2h_done_valid, h2d_fail_valid;
  req_done_t h2d_done, d2h_done;
  qid_t h2d_fail_queue;
  status_e h2d_fail_status;
  logic [NumQueue-1:0] queue_halted;

  // Tags
  logic fetch_tag_valid, data_tag_valid, rd_issue_valid;
  tag_t fetch_tag, data_tag;
  rd_issue_t rd_issue;
  logic [1:0] release_valid;
  quota_release_t [1:0] release_q;

  // RQ sources
  logic rec_hdr_valid, rec_hdr_ready, rec_drop, rec_data_valid, rec_data_ready;
  rq_hdr_t rec_hdr;
  rq_beat_t rec_data;
  logic msi_hdr_valid, msi_hdr_ready, msi_drop, msi_data_valid, msi_data_ready;
  rq_hdr_t msi_hdr;
  rq_beat_t msi_data;
  logic wr_req_valid, wr_req_ready;
  wr_req_t wr_req;
  logic wr_hdr_valid, wr_hdr_ready, wr_drop, wr_data_valid, wr_data_ready;
  rq_hdr_t wr_hdr;
  rq_beat_t wr_data;

  // Interrupt events
  logic msix_event_valid, msix_event_ready;
  msix_event_t msix_event;
  logic inv_event, fault_event;

  // Holdings and invalidation
  func_mask_t queue_old_busy, sched_old_busy, cpl_old_busy, wr_old_busy, msix_old_busy;
  func_mask_t queue_busy, sched_busy, cpl_busy, wr_busy;
  func_mask_t inv_req, inv_done;
  logic quota_overcommit;
  logic [NumFunc-1:0][WeightW-1:0] weight;

  // Faults
  logic [NumFaultSrc-1:0] fault_valid;
  fault_t [NumFaultSrc-1:0] fault;

  // Release reset synchronously
  logic rst_n;

  bsp_rst_sync u_rst_sync (
    .clk_i,
    .rst_ni,
    .rst_no (rst_n)
  );

  assign init_done = queue_init_done && xlat_init_done && sched_init_done && cpl_init_done
                     && wr_init_done && msix_init_done && func_init_done;

  bsp_regs u_regs (
    .clk_i,
    .rst_ni               (rst_n),
    .init_done_i          (init_done),
    .cq_valid_i,
    .cq_ready_o,
    .cq_i                 ('{hdr: cq_hdr_i, func: cq_func_i, bar: cq_bar_i, sop: cq_sop_i,
                             eop: cq_eop_i, dw_en: cq_dw_en_i, data: cq_data_i}),
    .cq_np_ok_o,
    .cc_valid_o,
    .cc_ready_i,
    .cc_sop_o,
    .cc_eop_o,
    .cc_hdr_o,
    .cc_func_o,
    .cc_dw_en_o,
    .cc_data_o,
    .reg_valid_o          (reg_valid),
    .reg_req_o            (reg_req),
    .reg_ack_i            (reg_ack),
    .reg_rsp_i            (reg_rsp),
    .func_enabled_i       (func_enabled),
    .func_mse_i           (func_mse),
    .func_teardown_i      (func_teardown),
    .func_teardown_start_i(func_teardown_start),
    .func_busy_o          (regs_busy),
    .quota_overcommit_i   (quota_overcommit),
    .fault_valid_o        (fault_valid[0]),
    .fault_o              (fault[0])
  );

  // The front end answers its own global registers and never selects itself
  assign reg_ack[RU_REGS] = 1'b0;
  assign reg_rsp[RU_REGS] = '0;

  `BSP_ASSERT(RegsNeverSelectSelf, !reg_valid[RU_REGS])

  bsp_queue u_queue (
    .clk_i,
    .rst_ni            (rst_n),
    .init_done_o     (queue_init_done),
    .reg_valid_i     (reg_valid[RU_QUEUE]),
    .reg_req_i       (reg_req),
    .reg_ack_o       (reg_ack[RU_QUEUE]),
    .reg_rsp_o       (reg_rsp[RU_QUEUE]),
    .func_enabled_i  (func_enabled),
    .func_bme_i      (func_bme),
    .func_teardown_i (func_teardown),
    .func_scrub_i    (func_scrub),
    .func_sb_i       (func_sb),
    .epoch_i         (epoch),
    .regs_busy_i     (regs_busy),
    .xlat_req_valid_o(xlat_req_valid[XC_QUEUE]),
    .xlat_req_ready_i(xlat_req_ready[XC_QUEUE]),
    .xlat_req_o      (xlat_req[XC_QUEUE]),
    .xlat_rsp_valid_i(xlat_rsp_valid[XC_QUEUE]),
    .xlat_rsp_i      (xlat_rsp[XC_QUEUE]),
    .fetch_valid_o   (fetch_valid),
    .fetch_ready_i   (fetch_ready),
    .fetch_o         (fetch),
    .fetch_cpl_valid_i(fetch_cpl_valid),
    .fetch_cpl_i     (fetch_cpl),
    .work_valid_o    (work_valid),
    .work_ready_i    (work_ready),
    .work_o          (work),
    .stage_free_i    (stage_free),
    .issued_valid_i  (issued_valid),
    .issued_i        (issued),
    .h2d_done_valid_i(h2d_done_valid),
    .h2d_done_i      (h2d_done),
    .d2h_done_valid_i(d2h_done_valid),
    .d2h_done_i      (d2h_done),
    .rec_hdr_valid_o (rec_hdr_valid),
    .rec_hdr_ready_i (rec_hdr_ready),
    .rec_hdr_o       (rec_hdr),
    .rec_drop_i      (rec_drop),
    .rec_data_valid_o(rec_data_valid),
    .rec_data_ready_i(rec_data_ready),
    .rec_data_o      (rec_data),
    .msix_valid_o    (msix_event_valid),
    .msix_ready_i    (msix_event_ready),
    .msix_o          (msix_event),
    .old_busy_o      (queue_old_busy),
    .func_busy_o     (queue_busy),
    .halted_o        (queue_halted),
    .fault_valid_o   (fault_valid[2:1]),
    .fault_o         (fault[2:1])
  );

  bsp_xlat u_xlat (
    .clk_i,
    .rst_ni            (rst_n),
    .init_done_o     (xlat_init_done),
    .reg_valid_i     (reg_valid[RU_XLAT]),
    .reg_req_i       (reg_req),
    .reg_ack_o       (reg_ack[RU_XLAT]),
    .reg_rsp_o       (reg_rsp[RU_XLAT]),
    .func_enabled_i  (func_enabled),
    .func_teardown_i (func_teardown),
    .weight_i        (weight),
    .req_valid_i     (xlat_req_valid),
    .req_ready_o     (xlat_req_ready),
    .req_i           (xlat_req),
    .rsp_valid_o     (xlat_rsp_valid),
    .rsp_o           (xlat_rsp),
    .walk_valid_o    (walk_valid),
    .walk_ready_i    (walk_ready),
    .walk_o          (walk),
    .walk_cpl_valid_i(walk_cpl_valid),
    .walk_cpl_i      (walk_cpl),
    .epoch_o         (epoch),
    .inv_req_i       (inv_req),
    .inv_done_o      (inv_done),
    .queue_old_busy_i(queue_old_busy),
    .sched_old_busy_i(sched_old_busy),
    .cpl_old_busy_i  (cpl_old_busy),
    .wr_old_busy_i   (wr_old_busy),
    .msix_old_busy_i (msix_old_busy),
    .inv_event_o     (inv_event),
    .fault_valid_o   (fault_valid[3]),
    .fault_o         (fault[3])
  );

  bsp_sched u_sched (
    .clk_i,
    .rst_ni            (rst_n),
    .init_done_o       (sched_init_done),
    .reg_valid_i       (reg_valid[RU_SCHED]),
    .reg_req_i         (reg_req),
    .reg_ack_o         (reg_ack[RU_SCHED]),
    .reg_rsp_o         (reg_rsp[RU_SCHED]),
    .func_enabled_i    (func_enabled),
    .func_bme_i        (func_bme),
    .func_teardown_i   (func_teardown),
    .func_scrub_i      (func_scrub),
    .func_sb_i         (func_sb),
    .epoch_i           (epoch),
    .work_valid_i      (work_valid),
    .work_ready_o      (work_ready),
    .work_i            (work),
    .stage_free_o      (stage_free),
    .issued_valid_o    (issued_valid),
    .issued_o          (issued),
    .h2d_done_valid_i  (h2d_done_valid),
    .h2d_done_i        (h2d_done),
    .d2h_done_valid_i  (d2h_done_valid),
    .d2h_done_i        (d2h_done),
    .h2d_fail_valid_i  (h2d_fail_valid),
    .h2d_fail_queue_i  (h2d_fail_queue),
    .h2d_fail_status_i (h2d_fail_status),
    .halted_i          (queue_halted),
    .xlat_req_valid_o  (xlat_req_valid[XC_SCHED]),
    .xlat_req_ready_i  (xlat_req_ready[XC_SCHED]),
    .xlat_req_o        (xlat_req[XC_SCHED]),
    .xlat_rsp_valid_i  (xlat_rsp_valid[XC_SCHED]),
    .xlat_rsp_i        (xlat_rsp[XC_SCHED]),
    .fetch_tag_valid_i (fetch_tag_valid),
    .fetch_tag_i       (fetch_tag),
    .data_tag_valid_i  (data_tag_valid),
    .data_tag_i        (data_tag),
    .rd_issue_valid_o  (rd_issue_valid),
    .rd_issue_o        (rd_issue),
    .release_valid_i   (release_valid),
    .release_i         (release_q),
    .walk_valid_i      (walk_valid),
    .walk_ready_o      (walk_ready),
    .walk_i            (walk),
    .fetch_valid_i     (fetch_valid),
    .fetch_ready_o     (fetch_ready),
    .fetch_i           (fetch),
    .rec_hdr_valid_i   (rec_hdr_valid),
    .rec_hdr_ready_o   (rec_hdr_ready),
    .rec_hdr_i         (rec_hdr),
    .rec_drop_o        (rec_drop),
    .rec_data_valid_i  (rec_data_valid),
    .rec_data_ready_o  (rec_data_ready),
    .rec_data_i        (rec_data),
    .msi_hdr_valid_i   (msi_hdr_valid),
    .msi_hdr_ready_o   (msi_hdr_ready),
    .msi_hdr_i         (msi_hdr),
    .msi_drop_o        (msi_drop),
    .msi_data_valid_i  (msi_data_valid),
    .msi_data_ready_o  (msi_data_ready),
    .msi_data_i        (msi_data),
    .wr_req_valid_o    (wr_req_valid),
    .wr_req_ready_i    (wr_req_ready),
    .wr_req_o          (wr_req),
    .wr_hdr_valid_i    (wr_hdr_valid),
    .wr_hdr_ready_o    (wr_hdr_ready),
    .wr_hdr_i          (wr_hdr),
    .wr_drop_o         (wr_drop),
    .wr_data_valid_i   (wr_data_valid),
    .wr_data_ready_o   (wr_data_ready),
    .wr_data_i         (wr_data),
    .rq_hdr_valid_o,
    .rq_hdr_ready_i,
    .rq_hdr_o,
    .rq_hdr_func_o,
    .rq_data_valid_o,
    .rq_data_ready_i,
    .rq_data_o,
    .rq_data_dw_en_o,
    .rq_data_last_o,
    .old_busy_o        (sched_old_busy),
    .func_busy_o       (sched_busy),
    .quota_overcommit_o(quota_overcommit),
    .weight_o          (weight),
    .fault_valid_o     (fault_valid[4]),
    .fault_o           (fault[4])
  );

  bsp_cpl u_cpl (
    .clk_i,
    .rst_ni            (rst_n),
    .init_done_o      (cpl_init_done),
    .reg_valid_i      (reg_valid[RU_CPL]),
    .reg_req_i        (reg_req),
    .reg_ack_o        (reg_ack[RU_CPL]),
    .reg_rsp_o        (reg_rsp[RU_CPL]),
    .func_teardown_i  (func_teardown),
    .func_teardown_start_i(func_teardown_start),
    .aperture_i       (aperture),
    .epoch_i          (epoch),
    .rc_valid_i,
    .rc_ready_o,
    .rc_sop_i,
    .rc_eop_i,
    .rc_hdr_i,
    .rc_func_i,
    .rc_dw_en_i,
    .rc_data_i,
    .fetch_tag_valid_o(fetch_tag_valid),
    .fetch_tag_o      (fetch_tag),
    .data_tag_valid_o (data_tag_valid),
    .data_tag_o       (data_tag),
    .rd_issue_valid_i (rd_issue_valid),
    .rd_issue_i       (rd_issue),
    .release_valid_o  (release_valid),
    .release_o        (release_q),
    .walk_cpl_valid_o (walk_cpl_valid),
    .walk_cpl_o       (walk_cpl),
    .fetch_cpl_valid_o(fetch_cpl_valid),
    .fetch_cpl_o      (fetch_cpl),
    .h2d_done_valid_o (h2d_done_valid),
    .h2d_done_o       (h2d_done),
    .h2d_fail_valid_o (h2d_fail_valid),
    .h2d_fail_queue_o (h2d_fail_queue),
    .h2d_fail_status_o(h2d_fail_status),
    .axi_awvalid_o    (m_axi_awvalid_o),
    .axi_awready_i    (m_axi_awready_i),
    .axi_awid_o       (m_axi_awid_o),
    .axi_awaddr_o     (m_axi_awaddr_o),
    .axi_awlen_o      (m_axi_awlen_o),
    .axi_awsize_o     (m_axi_awsize_o),
    .axi_awburst_o    (m_axi_awburst_o),
    .axi_wvalid_o     (m_axi_wvalid_o),
    .axi_wready_i     (m_axi_wready_i),
    .axi_wdata_o      (m_axi_wdata_o),
    .axi_wstrb_o      (m_axi_wstrb_o),
    .axi_wlast_o      (m_axi_wlast_o),
    .axi_bvalid_i     (m_axi_bvalid_i),
    .axi_bready_o     (m_axi_bready_o),
    .axi_bid_i        (m_axi_bid_i),
    .axi_bresp_i      (m_axi_bresp_i),
    .old_busy_o       (cpl_old_busy),
    .func_busy_o      (cpl_busy),
    .fault_valid_o    (fault_valid[6:5]),
    .fault_o          (fault[6:5])
  );

  bsp_wr u_wr (
    .clk_i,
    .rst_ni            (rst_n),
    .init_done_o     (wr_init_done),
    .func_teardown_i (func_teardown),
    .func_teardown_start_i(func_teardown_start),
    .aperture_i      (aperture),
    .epoch_i         (epoch),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_hdr_valid_o  (wr_hdr_valid),
    .wr_hdr_ready_i  (wr_hdr_ready),
    .wr_hdr_o        (wr_hdr),
    .wr_drop_i       (wr_drop),
    .wr_data_valid_o (wr_data_valid),
    .wr_data_ready_i (wr_data_ready),
    .wr_data_o       (wr_data),
    .d2h_done_valid_o(d2h_done_valid),
    .d2h_done_o      (d2h_done),
    .axi_arvalid_o   (m_axi_arvalid_o),
    .axi_arready_i   (m_axi_arready_i),
    .axi_arid_o      (m_axi_arid_o),
    .axi_araddr_o    (m_axi_araddr_o),
    .axi_arlen_o     (m_axi_arlen_o),
    .axi_arsize_o    (m_axi_arsize_o),
    .axi_arburst_o   (m_axi_arburst_o),
    .axi_rvalid_i    (m_axi_rvalid_i),
    .axi_rready_o    (m_axi_rready_o),
    .axi_rid_i       (m_axi_rid_i),
    .axi_rdata_i     (m_axi_rdata_i),
    .axi_rresp_i     (m_axi_rresp_i),
    .axi_rlast_i     (m_axi_rlast_i),
    .old_busy_o      (wr_old_busy),
    .func_busy_o     (wr_busy),
    .fault_valid_o   (fault_valid[7]),
    .fault_o         (fault[7])
  );

  bsp_msix u_msix (
    .clk_i,
    .rst_ni            (rst_n),
    .init_done_o     (msix_init_done),
    .reg_valid_i     (reg_valid[RU_MSIX]),
    .reg_req_i       (reg_req),
    .reg_ack_o       (reg_ack[RU_MSIX]),
    .reg_rsp_o       (reg_rsp[RU_MSIX]),
    .func_bme_i      (func_bme),
    .func_teardown_i (func_teardown),
    .func_scrub_i    (func_scrub),
    .func_sb_i       (func_sb),
    .epoch_i         (epoch),
    .event_valid_i   (msix_event_valid),
    .event_ready_o   (msix_event_ready),
    .event_i         (msix_event),
    .inv_event_i     (inv_event),
    .fault_event_i   (fault_event),
    .xlat_req_valid_o(xlat_req_valid[XC_MSIX]),
    .xlat_req_ready_i(xlat_req_ready[XC_MSIX]),
    .xlat_req_o      (xlat_req[XC_MSIX]),
    .xlat_rsp_valid_i(xlat_rsp_valid[XC_MSIX]),
    .xlat_rsp_i      (xlat_rsp[XC_MSIX]),
    .msi_hdr_valid_o (msi_hdr_valid),
    .msi_hdr_ready_i (msi_hdr_ready),
    .msi_hdr_o       (msi_hdr),
    .msi_drop_i      (msi_drop),
    .msi_data_valid_o(msi_data_valid),
    .msi_data_ready_i(msi_data_ready),
    .msi_data_o      (msi_data),
    .old_busy_o      (msix_old_busy),
    .fault_valid_o   (fault_valid[8]),
    .fault_o         (fault[8])
  );

  bsp_func #(
    .NumFaultSrc(NumFaultSrc),
    .RegFaultSrc(RegFaultSrc)
  ) u_func (
    .clk_i,
    .rst_ni               (rst_n),
    .init_done_o          (func_init_done),
    .sb_vf_enable_i,
    .sb_num_vfs_i,
    .sb_bme_i,
    .sb_mse_i,
    .sb_mps_i,
    .sb_mrrs_i,
    .sb_msix_en_i,
    .sb_msix_mask_i,
    .sb_flr_i,
    .sb_flr_done_o,
    .reg_valid_i          (reg_valid[RU_FUNC]),
    .reg_req_i            (reg_req),
    .reg_ack_o            (reg_ack[RU_FUNC]),
    .reg_rsp_o            (reg_rsp[RU_FUNC]),
    .func_enabled_o       (func_enabled),
    .func_bme_o           (func_bme),
    .func_mse_o           (func_mse),
    .func_teardown_o      (func_teardown),
    .func_teardown_start_o(func_teardown_start),
    .func_scrub_o         (func_scrub),
    .func_sb_o            (func_sb),
    .aperture_o           (aperture),
    .regs_busy_i          (regs_busy),
    .queue_busy_i         (queue_busy),
    .sched_busy_i         (sched_busy),
    .cpl_busy_i           (cpl_busy),
    .wr_busy_i            (wr_busy),
    .inv_req_o            (inv_req),
    .inv_done_i           (inv_done),
    .fault_valid_i        (fault_valid),
    .fault_i              (fault),
    .fault_event_o        (fault_event)
  );

endmodule
