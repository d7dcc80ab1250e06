// Context output queues

`include "bsp_assert.svh"

module bsp_sched_ctx_out
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter bit D2h = 1'b0,
    parameter int unsigned OutDepth = 8,
    parameter int unsigned XlatDepth = 4,
    parameter int unsigned IssuedDepth = 4,
    parameter int unsigned FaultDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input func_mask_t epoch_i,

    // Passes in flight, each holding room in the queue it will push
    input  logic    [CtxNumStage-1:0] stage_valid_i,
    input  ctx_op_e [CtxNumStage-1:0] stage_op_i,
    output logic                      out_ok_o,
    output logic                      xlat_ok_o,
    output logic                      issued_ok_o,
    output logic                      fault_ok_o,

    // Records from the pass pipeline
    input logic       out_push_i,
    input sched_req_t out_entry_i,
    input logic       xlat_push_i,
    input xlat_req_t  xlat_entry_i,
    input logic       issued_push_i,
    input issued_t    issued_entry_i,
    input logic       fault_push_i,
    input fault_t     fault_entry_i,

    // Queue outputs
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output sched_req_t req_o,

    output logic      xlat_valid_o,
    input  logic      xlat_ready_i,
    output xlat_req_t xlat_o,

    output logic    issued_valid_o,
    input  logic    issued_ready_i,
    output issued_t issued_o,

    output logic   fault_valid_o,
    input  logic   fault_ready_i,
    output fault_t fault_o,

    // Functions with a waiting request, and with one of the old epoch
    output func_mask_t queued_o,
    output func_mask_t queued_old_o
);

  localparam int unsigned ReqW = $bits(sched_req_t);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned XlatCountW = $clog2(XlatDepth + 1);
  localparam int unsigned IssuedCountW = $clog2(IssuedDepth + 1);
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);

  logic out_ready;
  logic [OutCountW-1:0] out_count;
  logic [OutDepth-1:0] out_entry_valid;
  logic [OutDepth-1:0][ReqW-1:0] out_entries;
  logic xlat_in_ready;
  logic [XlatCountW-1:0] xlat_count;
  logic issued_in_ready;
  logic [IssuedCountW-1:0] issued_count;
  logic fault_in_ready;
  logic [FaultCountW-1:0] fault_count;
  logic [2:0] inflight_out, inflight_xlat, inflight_issued, inflight_fault;

  // Count passes that will push into each queue
  always_comb begin
    inflight_out = '0;
    inflight_xlat = '0;
    inflight_issued = '0;
    inflight_fault = '0;
    for (int unsigned s = 0; s < CtxNumStage; s++) begin
      if (stage_valid_i[s]) begin
        if (stage_op_i[s] == OP_ISSUE || (!D2h && stage_op_i[s] != OP_PREP)) inflight_out += 3'd1;
        if (stage_op_i[s] == OP_PREP) inflight_xlat += 3'd1;
        if (D2h && stage_op_i[s] != OP_PREP) inflight_issued += 3'd1;
        if (stage_op_i[s] == OP_FAULT) inflight_fault += 3'd1;
      end
    end
  end

  assign out_ok_o = (32'(out_count) + 32'(inflight_out)) < OutDepth;
  assign xlat_ok_o = (32'(xlat_count) + 32'(inflight_xlat)) < XlatDepth;
  assign issued_ok_o = !D2h || ((32'(issued_count) + 32'(inflight_issued)) < IssuedDepth);
  assign fault_ok_o = (32'(fault_count) + 32'(inflight_fault)) < FaultDepth;

  // Queue the records
  bsp_sched_queue #(
      .Width(ReqW),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk_i,
      .rst_ni,
      .in_valid_i   (out_push_i),
      .in_ready_o   (out_ready),
      .in_data_i    (out_entry_i),
      .out_valid_o  (req_valid_o),
      .out_ready_i  (req_ready_i),
      .out_data_o   (req_o),
      .count_o      (out_count),
      .entry_valid_o(out_entry_valid),
      .entry_o      (out_entries)
  );

  bsp_fifo #(
      .Width($bits(xlat_req_t)),
      .Depth(XlatDepth)
  ) u_xlat_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (xlat_push_i),
      .in_ready_o (xlat_in_ready),
      .in_data_i  (xlat_entry_i),
      .out_valid_o(xlat_valid_o),
      .out_ready_i(xlat_ready_i),
      .out_data_o (xlat_o),
      .count_o    (xlat_count)
  );

  // Report write descriptor ends here. Read descriptors end on the RQ side, where drops are seen.
  if (D2h) begin : g_issued
    bsp_fifo #(
        .Width($bits(issued_t)),
        .Depth(IssuedDepth)
    ) u_issued_fifo (
        .clk_i,
        .rst_ni,
        .clear_i    (1'b0),
        .in_valid_i (issued_push_i),
        .in_ready_o (issued_in_ready),
        .in_data_i  (issued_entry_i),
        .out_valid_o(issued_valid_o),
        .out_ready_i(issued_ready_i),
        .out_data_o (issued_o),
        .count_o    (issued_count)
    );
  end else begin : g_no_issued
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_issued;
    assign unused_issued = ^{issued_ready_i, issued_entry_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign issued_in_ready = 1'b1;
    assign issued_valid_o = 1'b0;
    assign issued_o = '0;
    assign issued_count = '0;
  end

  bsp_fifo #(
      .Width($bits(fault_t)),
      .Depth(FaultDepth)
  ) u_fault_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (fault_push_i),
      .in_ready_o (fault_in_ready),
      .in_data_i  (fault_entry_i),
      .out_valid_o(fault_valid_o),
      .out_ready_i(fault_ready_i),
      .out_data_o (fault_o),
      .count_o    (fault_count)
  );

  // Report waiting requests by function
  func_t [OutDepth-1:0] out_func;
  logic [OutDepth-1:0] out_translated, out_epoch;

  for (genvar i = 0; i < OutDepth; i++) begin : g_out_fields
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the function, kind and epoch of a waiting request matter here
    sched_req_t entry;
    /* verilator lint_on UNUSEDSIGNAL */
    assign entry = sched_req_t'(out_entries[i]);
    assign out_func[i] = entry.func;
    assign out_translated[i] = !entry.marker && !entry.void_req;
    assign out_epoch[i] = entry.epoch;
  end

  always_comb begin
    queued_o = '0;
    queued_old_o = '0;
    for (int unsigned i = 0; i < OutDepth; i++) begin
      if (out_entry_valid[i]) begin
        queued_o[out_func[i]] = 1'b1;
        if (out_translated[i] && out_epoch[i] != epoch_i[out_func[i]]) begin
          queued_old_o[out_func[i]] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(CtxOutRoom, out_push_i |-> out_ready)
  `BSP_ASSERT(CtxXlatRoom, xlat_push_i |-> xlat_in_ready)
  `BSP_ASSERT(CtxIssuedRoom, issued_push_i |-> issued_in_ready)
  `BSP_ASSERT(CtxFaultRoom, fault_push_i |-> fault_in_ready)
  `BSP_ASSERT(CtxXlatStable, xlat_valid_o && !xlat_ready_i |=> $stable(xlat_o))
  `BSP_ASSERT(CtxReqStable, req_valid_o && !req_ready_i |=> $stable(req_o))
`endif

endmodule
