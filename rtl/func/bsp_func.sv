// Function state, teardown and fault reporting

`include "bsp_assert.svh"

module bsp_func
  import bsp_pkg::*;
#(
  parameter int unsigned NumFaultSrc = 9,
  parameter logic [NumFaultSrc-1:0] RegFaultSrc = '0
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
  output func_mask_t                    func_teardown_start_o,
  output func_mask_t                    func_scrub_o,
  output func_sb_t [NumFunc-1:0]        func_sb_o,
  output aperture_t [NumFunc-1:0]       aperture_o,

  // Teardown drain
  input  func_mask_t                    regs_busy_i,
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

  localparam int unsigned NumKind = 16;
  localparam int unsigned PageW = DevAddrW - PageShift;

  typedef logic [NumKind-1:0] kind_mask_t;
  typedef logic [PageW-1:0] page_t;

  // Sideband

  logic       vf_enable_q;
  logic [15:0] num_vfs_q;
  func_mask_t enabled;
  func_mask_t enabled_last_q;
  func_mask_t bme_q;
  func_mask_t bme_last_q;
  func_mask_t mse_q;
  func_mask_t msix_en_q;
  func_mask_t msix_mask_q;
  func_mask_t flr_q;
  logic [NumFunc-1:0][2:0] mps_q;
  logic [NumFunc-1:0][2:0] mrrs_q;
  logic       init_q;

  // Register the sideband once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vf_enable_q <= 1'b0;
      num_vfs_q <= '0;
      bme_q <= '0;
      bme_last_q <= '0;
      mse_q <= '0;
      msix_en_q <= '0;
      msix_mask_q <= '0;
      flr_q <= '0;
      mps_q <= '0;
      mrrs_q <= '0;
      enabled_last_q <= '0;
      init_q <= 1'b0;
    end else begin
      vf_enable_q <= sb_vf_enable_i;
      num_vfs_q <= sb_num_vfs_i;
      bme_q <= sb_bme_i;
      bme_last_q <= bme_q;
      mse_q <= sb_mse_i;
      msix_en_q <= sb_msix_en_i;
      msix_mask_q <= sb_msix_mask_i;
      flr_q <= sb_flr_i;
      mps_q <= sb_mps_i;
      mrrs_q <= sb_mrrs_i;
      enabled_last_q <= enabled;
      init_q <= 1'b1;
    end
  end

  // Enable the PF and the first NumVFs VFs
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      enabled[f] = (f == 0) || (vf_enable_q && (16'(f) <= num_vfs_q));
    end
  end

  assign init_done_o = init_q;
  assign func_enabled_o = enabled;
  assign func_bme_o = bme_q & enabled;
  assign func_mse_o = mse_q & enabled;

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      func_sb_o[f].bme = bme_q[f] && enabled[f];
      func_sb_o[f].mse = mse_q[f] && enabled[f];
      func_sb_o[f].mps = mps_q[f];
      func_sb_o[f].mrrs = mrrs_q[f];
      func_sb_o[f].msix_en = msix_en_q[f];
      func_sb_o[f].msix_mask = msix_mask_q[f];
    end
  end

  // Teardown

  func_mask_t active_q;
  func_mask_t finish_q;
  func_mask_t want_flr_q;
  func_mask_t want_scrub_q;
  func_mask_t inv_seen_q;
  func_mask_t flr_seen_q;
  func_mask_t flr_start;
  func_mask_t scrub_start;
  func_mask_t start;
  func_mask_t drained;

  // Collect the teardown causes
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      flr_start[f] = flr_q[f] && !flr_seen_q[f];
    end
    for (int f = 0; f < NumFunc; f++) begin
      scrub_start[f] = flr_start[f] || flr_start[0]
                       || ((f != 0) && enabled_last_q[f] && !enabled[f]);
      start[f] = scrub_start[f] || (bme_last_q[f] && !bme_q[f]);
    end
    drained = active_q & ~finish_q & (inv_seen_q | inv_done_i)
              & ~regs_busy_i & ~queue_busy_i & ~sched_busy_i & ~cpl_busy_i & ~wr_busy_i;

    // A PF FLR finishes after every other teardown
    if (want_flr_q[0] && ((active_q & ~finish_q) >> 1) != '0) drained[0] = 1'b0;
  end

  // Step each function through drain and finish
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      finish_q <= '0;
      want_flr_q <= '0;
      want_scrub_q <= '0;
      inv_seen_q <= '0;
      flr_seen_q <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (!flr_q[f]) flr_seen_q[f] <= 1'b0;
        else if (flr_start[f]) flr_seen_q[f] <= 1'b1;

        if (finish_q[f] || !active_q[f]) begin
          active_q[f] <= start[f];
          finish_q[f] <= 1'b0;
          want_flr_q[f] <= flr_start[f];
          want_scrub_q[f] <= scrub_start[f];
          inv_seen_q[f] <= 1'b0;
        end else begin
          want_flr_q[f] <= want_flr_q[f] || flr_start[f];
          want_scrub_q[f] <= want_scrub_q[f] || scrub_start[f];
          if (inv_done_i[f]) inv_seen_q[f] <= 1'b1;
          if (drained[f]) finish_q[f] <= 1'b1;
        end
      end
    end
  end

  assign func_teardown_o = active_q;
  assign func_teardown_start_o = start;
  assign inv_req_o = active_q & ~finish_q & ~inv_seen_q;
  assign func_scrub_o = finish_q & want_scrub_q;
  assign sb_flr_done_o = finish_q & want_flr_q;

  // Register bus

  logic [NumFaultSrc-1:0] event_valid_q;
  logic [15:0] block_offset;
  func_t      block_func;
  logic       in_block;
  logic       reg_fault_busy;
  logic       take;
  logic [63:0] strobe_mask;
  logic       fn_fault_sel;
  logic       fn_info_sel;
  logic       log_sel;
  logic       overflow_sel;
  logic       aper_base_sel;
  logic       aper_size_sel;
  logic       mg_fault_sel;
  logic       log_pop;
  logic       overflow_clear;
  logic [63:0] log_head;
  kind_mask_t status_q [NumFunc];
  page_t      aper_base_q [NumFunc];
  page_t      aper_size_q [NumFunc];
  logic [31:0] overflow;
  logic       unused_block_bits;

  // Hold an access while a fault raised by an earlier register write is on its way, so the access
  // finds it in the status and the log
  assign reg_fault_busy = |((fault_valid_i | event_valid_q) & RegFaultSrc);
  assign take = reg_valid_i && !reg_fault_busy;
  assign block_offset = reg_req_i.addr - MgFuncBase;
  assign block_func = block_offset[6+:FuncW];
  assign in_block = (reg_req_i.addr >= MgFuncBase)
                    && (17'(reg_req_i.addr) < 17'(MgFuncBase) + 17'(NumFunc * MgFuncStride));
  assign unused_block_bits = ^{block_offset[15:6+FuncW], block_offset[2:0]};

  always_comb begin
    for (int b = 0; b < 8; b++) strobe_mask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
  end

  // Select the addressed register
  always_comb begin
    fn_fault_sel = !reg_req_i.mgmt && (reg_req_i.addr == FnFault);
    fn_info_sel = !reg_req_i.mgmt && (reg_req_i.addr == FnInfo);
    log_sel = reg_req_i.mgmt && (reg_req_i.addr == MgFaultLog);
    overflow_sel = reg_req_i.mgmt && (reg_req_i.addr == MgFaultOverflow);
    aper_base_sel = reg_req_i.mgmt && in_block && (block_offset[5:0] == MfAperBase);
    aper_size_sel = reg_req_i.mgmt && in_block && (block_offset[5:0] == MfAperSize);
    mg_fault_sel = reg_req_i.mgmt && in_block && (block_offset[5:0] == MfFault);
  end

  // Answer in the cycle of the request
  always_comb begin
    reg_ack_o = take;
    reg_rsp_o = '0;
    if (fn_fault_sel) reg_rsp_o.rdata = 64'(status_q[reg_req_i.func]);
    else if (fn_info_sel) begin
      reg_rsp_o.rdata[7:0] = 8'(reg_req_i.func);
      reg_rsp_o.rdata[8] = (reg_req_i.func != '0);
    end else if (log_sel) reg_rsp_o.rdata = log_head;
    else if (overflow_sel) reg_rsp_o.rdata = 64'(overflow);
    else if (aper_base_sel) reg_rsp_o.rdata = 64'({aper_base_q[block_func], 12'h000});
    else if (aper_size_sel) reg_rsp_o.rdata = 64'({aper_size_q[block_func], 12'h000});
    else if (mg_fault_sel) reg_rsp_o.rdata = 64'(status_q[block_func]);
    else reg_rsp_o.err = 1'b1;
  end

  assign log_pop = take && !reg_req_i.write && log_sel;
  assign overflow_clear = take && reg_req_i.write && overflow_sel && (reg_req_i.wstrb[3:0] != '0);

  // Program the apertures
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumFunc; f++) begin
        aper_base_q[f] <= '0;
        aper_size_q[f] <= '0;
      end
    end else if (take && reg_req_i.write) begin
      if (aper_base_sel) begin
        aper_base_q[block_func] <= page_t'(((64'({aper_base_q[block_func], 12'h000}) & ~strobe_mask)
                                            | (reg_req_i.wdata & strobe_mask)) >> PageShift);
      end
      if (aper_size_sel) begin
        aper_size_q[block_func] <= page_t'(((64'({aper_size_q[block_func], 12'h000}) & ~strobe_mask)
                                            | (reg_req_i.wdata & strobe_mask)) >> PageShift);
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      aperture_o[f].base = {aper_base_q[f], 12'h000};
      aperture_o[f].size = {aper_size_q[f], 12'h000};
    end
  end

  // Fault status

  fault_t [NumFaultSrc-1:0] event_q;
  kind_mask_t status_set [NumFunc];
  kind_mask_t status_clear [NumFunc];

  // Register the fault events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
      event_q <= '0;
    end else begin
      event_valid_q <= fault_valid_i;
      for (int s = 0; s < NumFaultSrc; s++) begin
        if (fault_valid_i[s]) event_q[s] <= fault_i[s];
      end
    end
  end

  // Decode sets and clears per function
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      status_set[f] = '0;
      status_clear[f] = '0;
    end
    for (int s = 0; s < NumFaultSrc; s++) begin
      if (event_valid_q[s]) status_set[event_q[s].func][event_q[s].kind] = 1'b1;
    end
    if (take && reg_req_i.write && fn_fault_sel) begin
      status_clear[reg_req_i.func] = reg_req_i.wdata[NumKind-1:0] & strobe_mask[NumKind-1:0];
    end
    if (take && reg_req_i.write && mg_fault_sel) begin
      status_clear[block_func] = reg_req_i.wdata[NumKind-1:0] & strobe_mask[NumKind-1:0];
    end
  end

  // Update the status, a scrub wins
  // A VF outside the enabled set keeps its status at zero, so a fault still on its way when the
  // VF was scrubbed cannot set a bit that it would keep when it joins again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumFunc; f++) status_q[f] <= '0;
    end else begin
      for (int f = 0; f < NumFunc; f++) begin
        if (func_scrub_o[f] || !enabled[f]) status_q[f] <= '0;
        else status_q[f] <= (status_q[f] & ~status_clear[f]) | status_set[f];
      end
    end
  end

  // Fault log

  bsp_func_log #(
    .NumFaultSrc(NumFaultSrc)
  ) u_log (
    .clk_i,
    .rst_ni,
    .event_valid_i   (event_valid_q),
    .event_i         (event_q),
    .pop_i           (log_pop),
    .head_o          (log_head),
    .overflow_clear_i(overflow_clear),
    .overflow_o      (overflow),
    .first_entry_o   (fault_event_o)
  );

  // Checks

`ifndef SYNTHESIS
  `BSP_ASSERT(FuncInvOnlyInTeardown, (inv_req_o & ~func_teardown_o) == '0)
  `BSP_ASSERT(FuncScrubInTeardown, (func_scrub_o & ~func_teardown_o) == '0)
  `BSP_ASSERT(FuncScrubOneCycle, (func_scrub_o & $past(func_scrub_o)) == '0)
  `BSP_ASSERT(FuncFlrDoneOneCycle, (sb_flr_done_o & $past(sb_flr_done_o)) == '0)
  `BSP_ASSERT(FuncFlrDoneScrubs, (sb_flr_done_o & ~func_scrub_o) == '0)
  `BSP_ASSERT(FuncFinishAfterInvalidation, (finish_q & ~inv_seen_q) == '0)
  `BSP_ASSERT(FuncPfFlrLast, sb_flr_done_o[0] |-> ((active_q & ~finish_q) >> 1) == '0)
  `BSP_ASSERT(FuncPfAlwaysEnabled, func_enabled_o[0])
  `BSP_ASSERT_KNOWN(FuncTeardownKnown, func_teardown_o)
  `BSP_ASSERT_KNOWN(FuncAckKnown, reg_ack_o)
  `BSP_ASSERT(FuncStartEntersTeardown, (($past(func_teardown_start_o) & ~func_teardown_o) == '0))
  `BSP_COVER(FuncCoverSeveralTeardowns, !$onehot0(active_q))
`endif

endmodule
