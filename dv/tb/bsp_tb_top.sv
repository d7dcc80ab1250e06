// Endpoint testbench top

module bsp_tb_top;

  import bsp_pkg::*;
  import bsp_mem_pkg::*;
  import bsp_tb_pkg::*;

  // Clock near 480 MHz, one unit is 1 ps
  logic clk;

  // The block resets asynchronously while the models sample the reset at the edge
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #1042 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Host requests in
  logic                    cq_valid;
  logic                    cq_ready;
  logic                    cq_sop;
  logic                    cq_eop;
  hdr_t                    cq_hdr;
  func_t                   cq_func;
  logic [BarW-1:0]         cq_bar;
  lanes_t                  cq_dw_en;
  data_t                   cq_data;
  logic                    cq_np_ok;

  // Completions out
  logic                    cc_valid;
  logic                    cc_ready;
  logic                    cc_sop;
  logic                    cc_eop;
  hdr_t                    cc_hdr;
  func_t                   cc_func;
  lanes_t                  cc_dw_en;
  data_t                   cc_data;

  // Requests out
  logic                    rq_hdr_valid;
  logic                    rq_hdr_ready;
  hdr_t                    rq_hdr;
  func_t                   rq_hdr_func;
  logic                    rq_data_valid;
  logic                    rq_data_ready;
  data_t                   rq_data;
  lanes_t                  rq_data_dw_en;
  logic                    rq_data_last;

  // Completions in
  logic                    rc_valid;
  logic                    rc_ready;
  logic                    rc_sop;
  logic                    rc_eop;
  hdr_t                    rc_hdr;
  func_t                   rc_func;
  lanes_t                  rc_dw_en;
  data_t                   rc_data;

  // Sideband
  logic                    sb_vf_enable;
  logic [15:0]             sb_num_vfs;
  func_mask_t              sb_bme;
  func_mask_t              sb_mse;
  logic [NumFunc-1:0][2:0] sb_mps;
  logic [NumFunc-1:0][2:0] sb_mrrs;
  func_mask_t              sb_msix_en;
  func_mask_t              sb_msix_mask;
  func_mask_t              sb_flr;
  func_mask_t              sb_flr_done;

  // AXI4
  logic                    awvalid;
  logic                    awready;
  logic [AxiIdW-1:0]       awid;
  dev_addr_t               awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    wvalid;
  logic                    wready;
  data_t                   wdata;
  strb_t                   wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [AxiIdW-1:0]       bid;
  logic [1:0]              bresp;
  logic                    arvalid;
  logic                    arready;
  logic [AxiIdW-1:0]       arid;
  dev_addr_t               araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic                    rvalid;
  logic                    rready;
  logic [AxiIdW-1:0]       rid;
  data_t                   rdata;
  logic [1:0]              rresp;
  logic                    rlast;

  bsp_ep u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cq_valid_i      (cq_valid),
    .cq_ready_o      (cq_ready),
    .cq_sop_i        (cq_sop),
    .cq_eop_i        (cq_eop),
    .cq_hdr_i        (cq_hdr),
    .cq_func_i       (cq_func),
    .cq_bar_i        (cq_bar),
    .cq_dw_en_i      (cq_dw_en),
    .cq_data_i       (cq_data),
    .cq_np_ok_o      (cq_np_ok),
    .cc_valid_o      (cc_valid),
    .cc_ready_i      (cc_ready),
    .cc_sop_o        (cc_sop),
    .cc_eop_o        (cc_eop),
    .cc_hdr_o        (cc_hdr),
    .cc_func_o       (cc_func),
    .cc_dw_en_o      (cc_dw_en),
    .cc_data_o       (cc_data),
    .rq_hdr_valid_o  (rq_hdr_valid),
    .rq_hdr_ready_i  (rq_hdr_ready),
    .rq_hdr_o        (rq_hdr),
    .rq_hdr_func_o   (rq_hdr_func),
    .rq_data_valid_o (rq_data_valid),
    .rq_data_ready_i (rq_data_ready),
    .rq_data_o       (rq_data),
    .rq_data_dw_en_o (rq_data_dw_en),
    .rq_data_last_o  (rq_data_last),
    .rc_valid_i      (rc_valid),
    .rc_ready_o      (rc_ready),
    .rc_sop_i        (rc_sop),
    .rc_eop_i        (rc_eop),
    .rc_hdr_i        (rc_hdr),
    .rc_func_i       (rc_func),
    .rc_dw_en_i      (rc_dw_en),
    .rc_data_i       (rc_data),
    .sb_vf_enable_i  (sb_vf_enable),
    .sb_num_vfs_i    (sb_num_vfs),
    .sb_bme_i        (sb_bme),
    .sb_mse_i        (sb_mse),
    .sb_mps_i        (sb_mps),
    .sb_mrrs_i       (sb_mrrs),
    .sb_msix_en_i    (sb_msix_en),
    .sb_msix_mask_i  (sb_msix_mask),
    .sb_flr_i        (sb_flr),
    .sb_flr_done_o   (sb_flr_done),
    .m_axi_awvalid_o (awvalid),
    .m_axi_awready_i (awready),
    .m_axi_awid_o    (awid),
    .m_axi_awaddr_o  (awaddr),
    .m_axi_awlen_o   (awlen),
    .m_axi_awsize_o  (awsize),
    .m_axi_awburst_o (awburst),
    .m_axi_wvalid_o  (wvalid),
    .m_axi_wready_i  (wready),
    .m_axi_wdata_o   (wdata),
    .m_axi_wstrb_o   (wstrb),
    .m_axi_wlast_o   (wlast),
    .m_axi_bvalid_i  (bvalid),
    .m_axi_bready_o  (bready),
    .m_axi_bid_i     (bid),
    .m_axi_bresp_i   (bresp),
    .m_axi_arvalid_o (arvalid),
    .m_axi_arready_i (arready),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (araddr),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_rvalid_i  (rvalid),
    .m_axi_rready_o  (rready),
    .m_axi_rid_i     (rid),
    .m_axi_rdata_i   (rdata),
    .m_axi_rresp_i   (rresp),
    .m_axi_rlast_i   (rlast)
  );

  bsp_host_bfm u_host (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .rq_hdr_valid_i  (rq_hdr_valid),
    .rq_hdr_ready_o  (rq_hdr_ready),
    .rq_hdr_i        (rq_hdr),
    .rq_hdr_func_i   (rq_hdr_func),
    .rq_data_valid_i (rq_data_valid),
    .rq_data_ready_o (rq_data_ready),
    .rq_data_i       (rq_data),
    .rq_data_dw_en_i (rq_data_dw_en),
    .rq_data_last_i  (rq_data_last),
    .rc_valid_o      (rc_valid),
    .rc_ready_i      (rc_ready),
    .rc_sop_o        (rc_sop),
    .rc_eop_o        (rc_eop),
    .rc_hdr_o        (rc_hdr),
    .rc_func_o       (rc_func),
    .rc_dw_en_o      (rc_dw_en),
    .rc_data_o       (rc_data),
    .sb_vf_enable_i  (sb_vf_enable),
    .sb_num_vfs_i    (sb_num_vfs),
    .sb_bme_i        (sb_bme),
    .sb_mps_i        (sb_mps),
    .sb_mrrs_i       (sb_mrrs)
  );

  bsp_mmio_bfm u_mmio (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .cq_valid_o (cq_valid),
    .cq_ready_i (cq_ready),
    .cq_sop_o   (cq_sop),
    .cq_eop_o   (cq_eop),
    .cq_hdr_o   (cq_hdr),
    .cq_func_o  (cq_func),
    .cq_bar_o   (cq_bar),
    .cq_dw_en_o (cq_dw_en),
    .cq_data_o  (cq_data),
    .cq_np_ok_i (cq_np_ok),
    .cc_valid_i (cc_valid),
    .cc_ready_o (cc_ready),
    .cc_sop_i   (cc_sop),
    .cc_eop_i   (cc_eop),
    .cc_hdr_i   (cc_hdr),
    .cc_func_i  (cc_func),
    .cc_dw_en_i (cc_dw_en),
    .cc_data_i  (cc_data)
  );

  bsp_sideband_bfm u_sb (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .sb_vf_enable_o (sb_vf_enable),
    .sb_num_vfs_o   (sb_num_vfs),
    .sb_bme_o       (sb_bme),
    .sb_mse_o       (sb_mse),
    .sb_mps_o       (sb_mps),
    .sb_mrrs_o      (sb_mrrs),
    .sb_msix_en_o   (sb_msix_en),
    .sb_msix_mask_o (sb_msix_mask),
    .sb_flr_o       (sb_flr),
    .sb_flr_done_i  (sb_flr_done)
  );

  bsp_axi_mem u_axi (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .awvalid_i (awvalid),
    .awready_o (awready),
    .awid_i    (awid),
    .awaddr_i  (awaddr),
    .awlen_i   (awlen),
    .awsize_i  (awsize),
    .awburst_i (awburst),
    .wvalid_i  (wvalid),
    .wready_o  (wready),
    .wdata_i   (wdata),
    .wstrb_i   (wstrb),
    .wlast_i   (wlast),
    .bvalid_o  (bvalid),
    .bready_i  (bready),
    .bid_o     (bid),
    .bresp_o   (bresp),
    .arvalid_i (arvalid),
    .arready_o (arready),
    .arid_i    (arid),
    .araddr_i  (araddr),
    .arlen_i   (arlen),
    .arsize_i  (arsize),
    .arburst_i (arburst),
    .rvalid_o  (rvalid),
    .rready_i  (rready),
    .rid_o     (rid),
    .rdata_o   (rdata),
    .rresp_o   (rresp),
    .rlast_o   (rlast)
  );

  bsp_tests u_tests ();

  // Test selection and budget
  string test_name = "test_smoke_mmio";
  longint unsigned budget = 100_000;
  bit finished;

  // Return one edge after release, so that every model has seen the reset end
  task automatic reset_dut(input int cycles = 16);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Report and stop
  function automatic void finish_test(string reason);
    if (finished) return;
    finished = 1;
    if (reason == "" && error_count == 0) $display("PASS %s", test_name);
    else if (reason != "") $display("FAIL %s: %s", test_name, reason);
    else $display("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
    $finish;
  endfunction

  // Nothing moves while in reset or before initialization ends
  bit initializing;

  initial initializing = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) initializing <= 1'b1;
    else if (cq_ready) initializing <= 1'b0;
    if (!rst_n && (cc_valid || rq_hdr_valid || rq_data_valid || awvalid || wvalid || arvalid))
      tb_error("a valid output is high during reset");
    if (rst_n && initializing && !cq_ready && (rc_ready || rq_hdr_valid || rq_data_valid || awvalid || wvalid ||
                                  arvalid || sb_flr_done != '0))
      tb_error("a port moved before initialization ended");
  end

  // Output channels of the block, each as valid, ready and its payload
  localparam int ChannelCount = 6;

  typedef struct packed {
    logic [511:0] data;
    logic [127:0] header;
    logic [63:0]  extra;
  } channel_payload_t;

  logic [ChannelCount-1:0] channel_valid;
  logic [ChannelCount-1:0] channel_ready;
  channel_payload_t channel_payload[ChannelCount];
  logic [ChannelCount-1:0] channel_waiting = '0;
  channel_payload_t channel_held[ChannelCount];
  string channel_name[ChannelCount] = '{"RQ header", "RQ data", "CC", "AXI AW", "AXI W", "AXI AR"};

  always_comb begin
    channel_valid = {arvalid, wvalid, awvalid, cc_valid, rq_data_valid, rq_hdr_valid};
    channel_ready = {arready, wready, awready, cc_ready, rq_data_ready, rq_hdr_ready};
    channel_payload[0] = '{data: '0, header: rq_hdr, extra: 64'(rq_hdr_func)};
    channel_payload[1] = '{data: rq_data, header: '0, extra: {47'h0, rq_data_last, rq_data_dw_en}};
    channel_payload[2] = '{data: cc_data, header: cc_hdr,
                           extra: {40'h0, cc_sop, cc_eop, cc_func, cc_dw_en}};
    channel_payload[3] = '{data: '0, header: 128'(awaddr),
                           extra: 64'({awid, awlen, awsize, awburst})};
    channel_payload[4] = '{data: wdata, header: 128'(wlast), extra: wstrb};
    channel_payload[5] = '{data: '0, header: 128'(araddr),
                           extra: 64'({arid, arlen, arsize, arburst})};
  end

  // Check that a beat waiting for ready keeps valid and its payload
  always @(posedge clk) begin
    for (int c = 0; c < ChannelCount; c++) begin
      if (rst_n && channel_waiting[c] &&
          (!channel_valid[c] || channel_payload[c] != channel_held[c]))
        tb_error($sformatf("%s beat %s while waiting for ready", channel_name[c],
                           channel_valid[c] ? "changed" : "withdrawn"));
      channel_waiting[c] <= rst_n && channel_valid[c] && !channel_ready[c];
      channel_held[c] <= channel_payload[c];
    end
    if (rst_n && awvalid && awid != '0) tb_error($sformatf("AXI AW with ID %0d", awid));
    if (rst_n && arvalid && arid != '0) tb_error($sformatf("AXI AR with ID %0d", arid));
  end

  // Stop a test that outruns its budget
  always @(posedge clk) begin
    if (!finished && cycle > budget)
      finish_test($sformatf("watchdog at cycle %0d (budget %0d)", cycle, budget));
  end

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    host_mem = new("host");
    axi_mem = new("axi");
`ifdef BSP_REF_MODEL
    ref_model = new();
`endif
    u_host.set_seed(seed);
    u_mmio.set_seed(seed);
    u_axi.set_seed(seed);
    $display("[0] start %s seed %0d", test_name, seed);
    u_tests.selected = test_name;
    u_tests.go = 1;
    @(posedge clk);
    if (!u_tests.started) finish_test($sformatf("no test named %s", test_name));
    wait (u_tests.done);
    finish_test("");
  end

endmodule
