// Fetch pick over queues and functions

`include "bsp_assert.svh"

module bsp_queue_pick
  import bsp_pkg::*;
  import bsp_queue_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic       [  NumQueue-1:0]                 eligible_i,
    input  logic       [  NumQueue-1:0]                 active_i,
    input  func_mask_t                                  func_ok_i,
    input  logic       [   NumFunc-1:0][SlotCountW-1:0] allow_i,
    output logic                                        valid_o,
    output qid_t                                        qid_o,
    output logic       [SlotCountW-1:0]                 share_o,
    input  logic                                        taken_i
);

  localparam int unsigned ActiveW = $clog2(QueuesPerFunc + 1);

  logic [NumFunc-1:0][QueueW-1:0] queue_ptr_q;
  logic [FuncW-1:0] func_ptr_q;
  func_mask_t has_q;
  logic [NumFunc-1:0][QueueW-1:0] pick_q;
  logic [NumFunc-1:0][SlotCountW-1:0] share_q;
  logic out_valid_q;
  qid_t out_qid_q;
  logic [SlotCountW-1:0] out_share_q;
  func_mask_t has_d;
  logic [NumFunc-1:0][QueueW-1:0] pick_d;
  logic [NumFunc-1:0][SlotCountW-1:0] share_d;
  logic func_valid;
  logic [FuncW-1:0] func_index;

  // Pick a queue inside each function
  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    bsp_rr_arb #(
        .NumReq(QueuesPerFunc)
    ) u_rr (
        .clk_i,
        .rst_ni,
        .req_i  (eligible_i[f*QueuesPerFunc+:QueuesPerFunc]),
        .ptr_i  (queue_ptr_q[f]),
        .valid_o(has_d[f]),
        .grant_o(),
        .index_o(pick_d[f])
    );
  end

  // Split each function's slots between its queues with work. Without the split, a queue of
  // long descriptors keeps every slot it takes, and the function's other queues run dry.
  always_comb begin
    for (int f = 0; f < NumFunc; f++) begin
      logic [ ActiveW-1:0] count;
      logic [SlotCountW:0] allow;
      count = ActiveW'($countones(active_i[f*QueuesPerFunc+:QueuesPerFunc]));
      allow = {1'b0, allow_i[f]};
      if (count <= ActiveW'(1)) share_d[f] = SlotCountW'(SlotMaxPerFunc);
      else if (count == ActiveW'(2)) share_d[f] = SlotCountW'((allow + (SlotCountW + 1)'(1)) >> 1);
      else if (count <= ActiveW'(4)) share_d[f] = SlotCountW'((allow + (SlotCountW + 1)'(3)) >> 2);
      else share_d[f] = SlotCountW'((allow + (SlotCountW + 1)'(7)) >> 3);
    end
  end

  // Pick a function among those with a queue
  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_func_rr (
      .clk_i,
      .rst_ni,
      .req_i  (has_q & func_ok_i),
      .ptr_i  (func_ptr_q),
      .valid_o(func_valid),
      .grant_o(),
      .index_o(func_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_q <= '0;
      pick_q <= '0;
      share_q <= '0;
      out_valid_q <= 1'b0;
      out_qid_q <= '0;
      out_share_q <= '0;
    end else begin
      has_q <= has_d;
      pick_q <= pick_d;
      share_q <= share_d;
      out_valid_q <= func_valid && !taken_i;
      out_qid_q <= qid(func_t'(func_index), pick_q[func_index]);
      out_share_q <= share_q[func_index];
    end
  end

  // Advance the pointers past a taken pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_ptr_q <= '0;
      func_ptr_q  <= '0;
    end else if (valid_o && taken_i) begin
      queue_ptr_q[qid_func(qid_o)] <= qid_queue(qid_o) + 1'b1;
      func_ptr_q <= qid_func(qid_o) + 1'b1;
    end
  end

  assign valid_o = out_valid_q;
  assign qid_o   = out_qid_q;
  assign share_o = out_share_q;

`ifndef SYNTHESIS
  `BSP_ASSERT(PickTakenValid, taken_i |-> valid_o)
`endif

endmodule
