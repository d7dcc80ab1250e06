// Weighted deficit round robin

`include "bsp_assert.svh"

module bsp_sched_drr
  import bsp_pkg::*;
  import bsp_sched_pkg::*;
#(
    parameter bit HasQuota = 1'b1,
    parameter int unsigned ChargeDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumFunc-1:0][WeightW-1:0] weight_i,
    input func_mask_t                            active_i,
    input func_mask_t                            has_work_i,
    input func_mask_t                            ready_i,
    input logic       [NumFunc-1:0][ReqLenW-1:0] len_i,
    input func_mask_t                            scrub_i,
    input logic                                  issue_busy_i,

    // Quota admission, registered by the quota counters
    input func_mask_t min_ok_i,
    input func_mask_t own_block_i,
    input func_mask_t res_ok_i,
    input func_mask_t stuck_i,

    // Room downstream for one more request
    input logic accept_i,

    // Bytes sent outside the pick (records, MSI-X)
    input  logic                charge_valid_i,
    output logic                charge_ready_o,
    input  func_t               charge_func_i,
    input  logic  [ChargeW-1:0] charge_bytes_i,

    output logic       pick_valid_o,
    output func_t      pick_func_o,
    output func_mask_t pick_onehot_o
);

  localparam deficit_t Rest = DeficitW'(RestDeficit);
  localparam deficit_t Floor = -(DeficitW'(1) <<< (DeficitW - 2));

  deficit_t [NumFunc-1:0] deficit_q;
  func_mask_t part_q, cover_q, idle_q;
  logic issue_busy_q;
  logic cooldown_q;
  func_t ptr_q, ptr_d;

  func_mask_t can, wait_req, bypass, normal_req;
  logic bypass_any, normal_any;
  func_mask_t bypass_onehot, normal_onehot;
  func_t bypass_index, normal_index;
  logic act, pick, raise;
  func_mask_t pick_onehot;
  func_t pick_func;

  logic charge_valid, charge_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, the ready output covers it
  logic [$clog2(ChargeDepth + 1)-1:0] charge_count;
  /* verilator lint_on UNUSEDSIGNAL */
  func_t charge_func;
  logic [ChargeW-1:0] charge_bytes;

  // Register participation and coverage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
      cover_q <= '0;
      idle_q <= '0;
      issue_busy_q <= 1'b0;
    end else begin
      issue_busy_q <= issue_busy_i;
      for (int unsigned f = 0; f < NumFunc; f++) begin
        part_q[f]  <= active_i[f] && has_work_i[f] && ready_i[f];
        cover_q[f] <= deficit_q[f] >= $signed(DeficitW'(len_i[f]));
        idle_q[f]  <= !(active_i[f] && has_work_i[f]);
      end
    end
  end

  // Classify functions for the pick
  assign can = part_q & cover_q & (HasQuota ? res_ok_i : '1);
  // Keep a function that waits on room nobody returns out of the round, so the pointer can
  // pass it and the deficits can rise for the functions that can still read
  assign wait_req = HasQuota ? (part_q & cover_q & ~own_block_i & ~res_ok_i & ~stuck_i) : '0;
  assign bypass = HasQuota ? (part_q & cover_q & min_ok_i) : '0;
  assign normal_req = can | wait_req;

  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_bypass_rr (
      .clk_i,
      .rst_ni,
      .req_i  (bypass),
      .ptr_i  (ptr_q),
      .valid_o(bypass_any),
      .grant_o(bypass_onehot),
      .index_o(bypass_index)
  );

  bsp_rr_arb #(
      .NumReq(NumFunc)
  ) u_normal_rr (
      .clk_i,
      .rst_ni,
      .req_i  (normal_req),
      .ptr_i  (ptr_q),
      .valid_o(normal_any),
      .grant_o(normal_onehot),
      .index_o(normal_index)
  );

  // Pick, wait or raise
  always_comb begin
    act = !cooldown_q;
    pick = 1'b0;
    raise = 1'b0;
    pick_onehot = '0;
    pick_func = '0;
    ptr_d = ptr_q;
    if (act) begin
      if (bypass_any && accept_i) begin
        pick = 1'b1;
        pick_onehot = bypass_onehot;
        pick_func = bypass_index;
      end else if (normal_any) begin
        if (can[normal_index] && accept_i) begin
          pick = 1'b1;
          pick_onehot = normal_onehot;
          pick_func = normal_index;
          ptr_d = normal_index + func_t'(1);
        end else begin
          ptr_d = normal_index;
        end
      end else if ((part_q != '0) && !issue_busy_q) begin
        // Hold the raise while a pass is out, because that function's next request is not known yet
        raise = 1'b1;
      end
    end
  end

  // Queue outside charges and apply them between picks
  bsp_fifo #(
      .Width(FuncW + ChargeW),
      .Depth(ChargeDepth)
  ) u_charge_fifo (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (charge_valid_i),
      .in_ready_o (charge_ready_o),
      .in_data_i  ({charge_func_i, charge_bytes_i}),
      .out_valid_o(charge_valid),
      .out_ready_i(charge_pop),
      .out_data_o ({charge_func, charge_bytes}),
      .count_o    (charge_count)
  );

  assign charge_pop = charge_valid && !pick && !raise;

  // Next deficits
  deficit_t [NumFunc-1:0] deficit_d;

  always_comb begin
    for (int unsigned f = 0; f < NumFunc; f++) begin
      deficit_t quantum, bank, charged;
      quantum = $signed(DeficitW'(weight_i[f]) << 6);
      bank = $signed(DeficitW'(weight_i[f]) << (6 + BankShift)) + Rest;
      charged = deficit_q[f] - $signed(DeficitW'(charge_bytes));
      deficit_d[f] = deficit_q[f];
      if (scrub_i[f]) begin
        deficit_d[f] = Rest;
      end else if (pick_onehot[f]) begin
        deficit_d[f] = deficit_q[f] - $signed(DeficitW'(len_i[f]));
      end else if (raise && part_q[f]) begin
        deficit_d[f] = (deficit_q[f] + quantum > quantum + Rest) ? quantum + Rest
                       : deficit_q[f] + quantum;
      end else if (raise && !idle_q[f]) begin
        // Bank the quanta of a function waiting for its next request, such as a translation, so
        // the rounds it misses meanwhile do not lower its share
        deficit_d[f] = (deficit_q[f] + quantum > bank) ? bank : deficit_q[f] + quantum;
      end else if (raise && idle_q[f] && (deficit_q[f] < Rest)) begin
        deficit_d[f] = (deficit_q[f] + quantum > Rest) ? Rest : deficit_q[f] + quantum;
      end else if (charge_pop && (charge_func == func_t'(f))) begin
        deficit_d[f] = (charged < Floor) ? Floor : charged;
      end else if (idle_q[f] && (deficit_q[f] > Rest)) begin
        deficit_d[f] = Rest;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < NumFunc; f++) deficit_q[f] <= Rest;
      cooldown_q <= 1'b0;
      ptr_q <= '0;
    end else begin
      deficit_q <= deficit_d;
      cooldown_q <= pick || raise;
      ptr_q <= ptr_d;
    end
  end

  assign pick_valid_o  = pick;
  assign pick_func_o   = pick_func;
  assign pick_onehot_o = pick_onehot;

`ifndef SYNTHESIS
  `BSP_ASSERT(DrrPickOneHot, pick |-> $onehot(pick_onehot))
  `BSP_ASSERT(DrrPickCovered, pick |-> cover_q[pick_func] && part_q[pick_func])
  `BSP_ASSERT(DrrPickIssues, pick |-> accept_i)
  `BSP_ASSERT(DrrPickSpaced, pick |=> !pick)
  `BSP_ASSERT(DrrPickOrRaise, !(pick && raise))
  `BSP_ASSERT(DrrPickAdmitted, pick && HasQuota |-> res_ok_i[pick_func])
  for (genvar f = 0; f < NumFunc; f++) begin : g_assert
    `BSP_ASSERT(DrrDeficitAboveFloor, deficit_q[f] >= Floor - Rest)
    `BSP_ASSERT(DrrDeficitBelowBank,
                deficit_q[f] <= $signed(DeficitW'((2 ** WeightW - 1) << (6 + BankShift))) + Rest)
  end
`endif

endmodule
