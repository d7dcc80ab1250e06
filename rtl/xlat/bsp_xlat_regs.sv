// Translation registers

`include "bsp_assert.svh"

module bsp_xlat_regs
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input  logic     reg_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_ack_o,
    output reg_rsp_t reg_rsp_o,

    // Per-function settings
    output ppn_t       [NumFunc-1:0] root_o,
    output xlat_ctrl_t [NumFunc-1:0] ctrl_o,

    // PF command queue
    output logic           cmd_valid_o,
    input  logic           cmd_pop_i,
    output inv_cmd_t       cmd_o,
    input  logic     [7:0] done_count_i
);

  localparam int unsigned CmdCountW = $clog2(InvQueueDepth + 1);
  localparam logic [RegAddrW-1:0] FuncBlockEnd = RegAddrW'(MgFuncBase + NumFunc * MgFuncStride);
  localparam int unsigned StrideShift = $clog2(MgFuncStride);

  ppn_t [NumFunc-1:0] root_q;
  xlat_ctrl_t [NumFunc-1:0] ctrl_q;
  logic [HostAddrW-PageShift-1:0] inv_page_q;
  logic overflow_q;
  logic ack_q;
  reg_rsp_t rsp_q;

  logic access, write;
  logic [63:0] byte_mask;
  logic func_hit;
  logic [RegAddrW-1:0] func_offset;
  func_t func;
  logic [5:0] field;
  logic [63:0] root_word, ctrl_word, inv_word, status_word;
  logic [63:0] rdata;
  logic err;
  logic cmd_push, cmd_ready;
  inv_cmd_t cmd_in;
  logic [CmdCountW-1:0] cmd_count;

  // Decode the access
  assign access = reg_valid_i && !ack_q;
  assign write = reg_req_i.write;
  assign func_offset = reg_req_i.addr - MgFuncBase;
  assign func_hit = reg_req_i.mgmt && reg_req_i.addr >= MgFuncBase && reg_req_i.addr < FuncBlockEnd;
  assign func = func_t'(func_offset >> StrideShift);
  assign field = func_offset[5:0];

  always_comb begin
    for (int unsigned i = 0; i < 8; i++) byte_mask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  // Form the read words
  assign root_word = {12'b0, root_q[func], 12'b0};
  assign ctrl_word = {
    32'b0,
    ctrl_q[func].cap_upper,
    ctrl_q[func].cap_large,
    ctrl_q[func].cap_leaf,
    7'b0,
    ctrl_q[func].bypass
  };
  assign inv_word = {inv_page_q, 12'b0};
  assign status_word = {
    15'b0, overflow_q, done_count_i, 4'b0, 4'(InvQueueDepth - int'(cmd_count)), 32'b0
  };

  always_comb begin
    rdata = '0;
    err   = 1'b0;
    if (func_hit && field == MfXlatRoot) rdata = root_word;
    else if (func_hit && field == MfXlatCtrl) rdata = ctrl_word;
    else if (reg_req_i.mgmt && reg_req_i.addr == MgInvAddr) rdata = inv_word;
    else if (reg_req_i.mgmt && reg_req_i.addr == MgInvCmd) rdata = status_word;
    else err = 1'b1;
  end

  // Push commands from writes of the low word
  assign cmd_push = access && write && !err && reg_req_i.addr == MgInvCmd && !func_hit
                 && (reg_req_i.wstrb[3:0] != '0);
  assign cmd_in.scope = inv_scope_e'(reg_req_i.wdata[1:0]);
  assign cmd_in.func = func_t'(reg_req_i.wdata[13:8]);
  assign cmd_in.pages_minus_one = reg_req_i.wdata[31:16];
  assign cmd_in.first = inv_page_q[IovaW-PageShift-1:0];

  bsp_fifo #(
      .Width($bits(inv_cmd_t)),
      .Depth(InvQueueDepth)
  ) u_cmd_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_ready),
      .in_data_i  (cmd_in),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_pop_i),
      .out_data_o (cmd_o),
      .count_o    (cmd_count)
  );

  // Apply writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
      ctrl_q <= '0;
      inv_page_q <= '0;
      overflow_q <= 1'b0;
    end else if (access && write && !err) begin
      if (func_hit && field == MfXlatRoot) begin
        root_q[func] <= ppn_t'(((root_word & ~byte_mask) | (reg_req_i.wdata & byte_mask))
                               >> PageShift);
      end
      if (func_hit && field == MfXlatCtrl) begin
        ctrl_q[func].bypass <= reg_req_i.wstrb[0] ? reg_req_i.wdata[0] : ctrl_q[func].bypass;
        ctrl_q[func].cap_leaf <= reg_req_i.wstrb[1] ? reg_req_i.wdata[15:8] : ctrl_q[func].cap_leaf;
        ctrl_q[func].cap_large <= reg_req_i.wstrb[2] ? reg_req_i.wdata[23:16]
                                                     : ctrl_q[func].cap_large;
        ctrl_q[func].cap_upper <= reg_req_i.wstrb[3] ? reg_req_i.wdata[31:24]
                                                     : ctrl_q[func].cap_upper;
      end
      if (!func_hit && reg_req_i.addr == MgInvAddr) begin
        inv_page_q <= (HostAddrW - PageShift)'(
            ((inv_word & ~byte_mask) | (reg_req_i.wdata & byte_mask)) >> PageShift);
      end
      if (!func_hit && reg_req_i.addr == MgInvCmd) begin
        // A refused push wins over a clear in the same write, so no refusal is lost
        if (cmd_push && !cmd_ready) overflow_q <= 1'b1;
        else if (reg_req_i.wstrb[6] && reg_req_i.wdata[48]) overflow_q <= 1'b0;
      end
    end
  end

  // Acknowledge one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        rsp_q.err   <= err;
        rsp_q.rdata <= write ? 64'b0 : rdata;
      end
    end
  end

  assign reg_ack_o = ack_q;
  assign reg_rsp_o = rsp_q;
  assign root_o = root_q;
  assign ctrl_o = ctrl_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(RegAckOnePulse, ack_q |=> !ack_q)
  `BSP_ASSERT(RegAckFollowsValid, ack_q |-> $past(reg_valid_i))
  `BSP_ASSERT(RegAddrAligned, reg_valid_i |-> reg_req_i.addr[2:0] == '0)
  `BSP_ASSERT(RegReqHeld, reg_valid_i && !reg_ack_o |=> reg_ack_o || (reg_valid_i && $stable
                          (reg_req_i)))
`endif

endmodule
