// Invalidation barrier assertions

`include "bsp_assert.svh"

module bsp_xlat_inv_sva
  import bsp_pkg::*;
  import bsp_xlat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input inv_scope_e cmd_scope,
    input func_t      cmd_func,
    input logic       cmd_pop_o,
    input func_mask_t inv_req_i,
    input func_mask_t inv_done_o,
    input func_mask_t old_busy_i,
    input func_mask_t flip_o,
    input logic [7:0] done_count_o,
    input func_mask_t pf_ended_q,
    input logic       all_ended_q
);

  localparam int unsigned CountW = 2;
  localparam int unsigned PopW = $clog2(NumFunc + 1);

  func_mask_t request_open_q, request_flipped_q, request_prev_q;
  logic [NumFunc-1:0][CountW-1:0] command_open_q;
  func_mask_t command_flipped_q;
  logic [CountW-1:0] all_open_q;
  func_mask_t all_flipped_q;
  func_mask_t command_func;
  logic command_all;
  logic [PopW:0] ended_now;

  // Note a drain seen after the settle time since each flip
  localparam int unsigned SettleCycles = 4;
  logic [NumFunc-1:0][2:0] since_flip_q;
  func_mask_t drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_flip_q <= '1;
      drained_q <= '1;
    end else begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        if (flip_o[f]) begin
          since_flip_q[f] <= '0;
          drained_q[f] <= 1'b0;
        end else begin
          if (since_flip_q[f] != '1) since_flip_q[f] <= since_flip_q[f] + 1'b1;
          if (32'(since_flip_q[f]) >= SettleCycles && !old_busy_i[f]) drained_q[f] <= 1'b1;
        end
      end
    end
  end

  // Track teardown requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_open_q <= '0;
      request_flipped_q <= '0;
      request_prev_q <= '0;
    end else begin
      request_prev_q <= inv_req_i;
      request_open_q <= (request_open_q & ~inv_done_o) | (inv_req_i & ~request_prev_q);
      request_flipped_q <= (request_flipped_q | flip_o) & ~(inv_req_i & ~request_prev_q);
    end
  end

  // Track PF commands
  assign command_all  = cmd_scope != INV_RANGE && cmd_scope != INV_FUNC;
  assign command_func = func_mask_t'(1) << cmd_func;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_open_q <= '0;
      command_flipped_q <= '0;
      all_open_q <= '0;
      all_flipped_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFunc; f++) begin
        command_open_q[f] <= command_open_q[f] - CountW'(pf_ended_q[f])
                           + CountW'(cmd_pop_o && !command_all && command_func[f]);
        if (cmd_pop_o && !command_all && command_func[f]) command_flipped_q[f] <= 1'b0;
        else if (flip_o[f]) command_flipped_q[f] <= 1'b1;
      end
      all_open_q <= all_open_q - CountW'(all_ended_q) + CountW'(cmd_pop_o && command_all);
      all_flipped_q <= (cmd_pop_o && command_all) ? '0 : all_flipped_q | flip_o;
    end
  end

  // Count completions
  always_comb begin
    ended_now = (PopW + 1)'(all_ended_q);
    for (int unsigned f = 0; f < NumFunc; f++) ended_now += (PopW + 1)'(pf_ended_q[f]);
  end

  // Check the barrier
  for (genvar f = 0; f < NumFunc; f++) begin : g_func
    `BSP_ASSERT(InvFlipOldBusyLow, flip_o[f] |-> drained_q[f])
    `BSP_ASSERT(InvRequestDoneDrained,
                inv_done_o[f] |-> request_open_q[f] && request_flipped_q[f] && $past(!old_busy_i[f]))
    `BSP_ASSERT(InvCommandDoneDrained,
                pf_ended_q[f] |-> command_open_q[f] != '0 && command_flipped_q[f]
                                  && $past(!old_busy_i[f]))
  end

  `BSP_ASSERT(InvAllDoneDrained, all_ended_q |-> all_open_q != '0 && all_flipped_q == '1)
  `BSP_ASSERT(InvDoneCount, 1'b1 |=> done_count_o == $past(done_count_o) + 8'($past(ended_now)))

endmodule

bind bsp_xlat_inv bsp_xlat_inv_sva u_sva (
    .clk_i,
    .rst_ni,
    .cmd_scope(cmd_i.scope),
    .cmd_func (cmd_i.func),
    .cmd_pop_o,
    .inv_req_i,
    .inv_done_o,
    .old_busy_i,
    .flip_o,
    .done_count_o,
    .pf_ended_q,
    .all_ended_q
);
