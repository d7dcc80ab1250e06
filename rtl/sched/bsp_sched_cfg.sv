// Scheduler weight and quota registers

`include "bsp_assert.svh"

module bsp_sched_cfg
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     reg_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_ack_o,
    output reg_rsp_t reg_rsp_o,

    output logic [   NumFunc-1:0][   WeightW-1:0] weight_o,
    output logic [   NumFunc-1:0][ TagQuotaW-1:0] tag_guarantee_o,
    output logic [   NumFunc-1:0][ TagQuotaW-1:0] tag_max_o,
    output logic [   NumFunc-1:0][LineQuotaW-1:0] line_guarantee_o,
    output logic [   NumFunc-1:0][LineQuotaW-1:0] line_max_o,
    output logic [ TagCountW-1:0]                 tag_shared_o,
    output logic [LineCountW-1:0]                 line_shared_o,
    output logic                                  overcommit_o
);

  localparam int unsigned TagSumW = TagQuotaW + FuncW + 1;
  localparam int unsigned LineSumW = LineQuotaW + FuncW + 1;
  localparam logic [TagQuotaW-1:0] TagMinReset = TagQuotaW'(2);
  localparam logic [TagQuotaW-1:0] TagMaxReset = TagQuotaW'(NumDataTag);
  localparam logic [LineQuotaW-1:0] LineMinReset = LineQuotaW'(8);
  localparam logic [LineQuotaW-1:0] LineMaxReset = LineQuotaW'(NumLine);
  localparam logic [RegAddrW-1:0] BlockBytes = RegAddrW'(NumFunc * MgFuncStride);

  logic [NumFunc-1:0][WeightW-1:0] weight_q;
  logic [NumFunc-1:0][TagQuotaW-1:0] tag_min_q, tag_max_q;
  logic [NumFunc-1:0][LineQuotaW-1:0] line_min_q, line_max_q;
  logic [NumFunc-1:0][ TagQuotaW-1:0] tag_guarantee_q;
  logic [NumFunc-1:0][LineQuotaW-1:0] line_guarantee_q;
  logic [TagSumW-1:0] tag_sum_q, tag_sum_d;
  logic [LineSumW-1:0] line_sum_q, line_sum_d;
  logic [TagCountW-1:0] tag_shared_q;
  logic [LineCountW-1:0] line_shared_q;
  logic overcommit_q;
  logic ack_q;
  reg_rsp_t rsp_q;

  logic [RegAddrW-1:0] offset;
  logic in_block;
  func_t func;
  logic word_quota, word_line;
  logic access, hit;
  logic [WeightW-1:0] weight_new;
  logic [TagQuotaW-1:0] tag_min_new, tag_max_new;
  logic [LineQuotaW-1:0] line_min_new, line_max_new;
  logic [63:0] rdata;

  // Decode the per-function block
  assign offset = reg_req_i.addr - MgFuncBase;
  assign in_block = reg_req_i.mgmt && (reg_req_i.addr >= MgFuncBase) && (offset < BlockBytes);
  assign func = func_t'(offset >> $clog2(MgFuncStride));
  assign word_quota = (offset[5:3] == 3'd0);
  assign word_line = (offset[5:3] == 3'd1);
  assign access = reg_valid_i && !ack_q;
  assign hit = in_block && (word_quota || word_line);

  // Merge written bytes
  always_comb begin
    weight_new   = weight_q[func];
    tag_min_new  = tag_min_q[func];
    tag_max_new  = tag_max_q[func];
    line_min_new = line_min_q[func];
    line_max_new = line_max_q[func];
    if (word_quota) begin
      if (reg_req_i.wstrb[0]) weight_new = reg_req_i.wdata[7:0];
      if (reg_req_i.wstrb[4]) tag_min_new = reg_req_i.wdata[39:32];
      if (reg_req_i.wstrb[6]) tag_max_new = reg_req_i.wdata[55:48];
    end else begin
      if (reg_req_i.wstrb[0]) line_min_new[7:0] = reg_req_i.wdata[7:0];
      if (reg_req_i.wstrb[1]) line_min_new[10:8] = reg_req_i.wdata[10:8];
      if (reg_req_i.wstrb[2]) line_max_new[7:0] = reg_req_i.wdata[23:16];
      if (reg_req_i.wstrb[3]) line_max_new[10:8] = reg_req_i.wdata[26:24];
    end
    // A weight of zero is kept as one so every function has a quantum
    if (weight_new == '0) weight_new = WeightW'(1);
  end

  // Read the addressed word
  always_comb begin
    rdata = '0;
    if (word_quota) begin
      rdata[7:0]   = weight_q[func];
      rdata[39:32] = tag_min_q[func];
      rdata[55:48] = tag_max_q[func];
    end else begin
      rdata[10:0]  = line_min_q[func];
      rdata[26:16] = line_max_q[func];
    end
  end

  // Keep the sums of minimums current
  always_comb begin
    tag_sum_d  = tag_sum_q;
    line_sum_d = line_sum_q;
    if (access && hit && reg_req_i.write) begin
      tag_sum_d  = tag_sum_q - TagSumW'(tag_min_q[func]) + TagSumW'(tag_min_new);
      line_sum_d = line_sum_q - LineSumW'(line_min_q[func]) + LineSumW'(line_min_new);
    end
  end

  // Register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        weight_q[f]   <= WeightW'(1);
        tag_min_q[f]  <= TagMinReset;
        tag_max_q[f]  <= TagMaxReset;
        line_min_q[f] <= LineMinReset;
        line_max_q[f] <= LineMaxReset;
      end
    end else if (access && hit && reg_req_i.write) begin
      weight_q[func]   <= weight_new;
      tag_min_q[func]  <= tag_min_new;
      tag_max_q[func]  <= tag_max_new;
      line_min_q[func] <= line_min_new;
      line_max_q[func] <= line_max_new;
    end
  end

  // Bound each guaranteed share by MAX. The sums keep the written MIN.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        tag_guarantee_q[f]  <= (TagMinReset < TagMaxReset) ? TagMinReset : TagMaxReset;
        line_guarantee_q[f] <= (LineMinReset < LineMaxReset) ? LineMinReset : LineMaxReset;
      end
    end else if (access && hit && reg_req_i.write) begin
      tag_guarantee_q[func]  <= (tag_min_new < tag_max_new) ? tag_min_new : tag_max_new;
      line_guarantee_q[func] <= (line_min_new < line_max_new) ? line_min_new : line_max_new;
    end
  end

  // Shared pool sizes and overcommit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_sum_q <= TagSumW'(NumFunc * TagMinReset);
      line_sum_q <= LineSumW'(NumFunc * LineMinReset);
      tag_shared_q <= TagCountW'(NumDataTag - NumFunc * TagMinReset);
      line_shared_q <= LineCountW'(NumLine - NumFunc * LineMinReset);
      overcommit_q <= 1'b0;
    end else begin
      tag_sum_q <= tag_sum_d;
      line_sum_q <= line_sum_d;
      tag_shared_q <= (tag_sum_q >= TagSumW'(NumDataTag)) ? '0
                      : TagCountW'(TagSumW'(NumDataTag) - tag_sum_q);
      line_shared_q <= (line_sum_q >= LineSumW'(NumLine)) ? '0
                       : LineCountW'(LineSumW'(NumLine) - line_sum_q);
      overcommit_q <= (tag_sum_q > TagSumW'(NumDataTag)) || (line_sum_q > LineSumW'(NumLine));
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        rsp_q.err   <= !hit;
        rsp_q.rdata <= (hit && !reg_req_i.write) ? rdata : '0;
      end
    end
  end

  assign reg_ack_o = ack_q;
  assign reg_rsp_o = rsp_q;
  assign weight_o = weight_q;
  assign tag_guarantee_o = tag_guarantee_q;
  assign tag_max_o = tag_max_q;
  assign line_guarantee_o = line_guarantee_q;
  assign line_max_o = line_max_q;
  assign tag_shared_o = tag_shared_q;
  assign line_shared_o = line_shared_q;
  assign overcommit_o = overcommit_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(CfgAckPulse, ack_q |=> !ack_q)
  `BSP_ASSERT(CfgAckHasRequest, ack_q |-> reg_valid_i)
  `BSP_ASSERT(CfgReqStable, reg_valid_i && !ack_q |=> $stable(reg_req_i))
  for (genvar f = 0; f < NumFunc; f++) begin : g_weight
    `BSP_ASSERT(CfgWeightNonZero, weight_q[f] != '0)
    `BSP_ASSERT(CfgTagGuaranteeBounded,
                tag_guarantee_q[f] <= tag_min_q[f] && tag_guarantee_q[f] <= tag_max_q[f])
    `BSP_ASSERT(CfgLineGuaranteeBounded,
                line_guarantee_q[f] <= line_min_q[f] && line_guarantee_q[f] <= line_max_q[f])
  end
`endif

endmodule
