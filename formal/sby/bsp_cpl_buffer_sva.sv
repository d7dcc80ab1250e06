// Line pool assertions

`include "bsp_assert.svh"

module bsp_cpl_buffer_sva
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  new_fire,
    input logic  reuse_fire,
    input line_t alloc_line,
    input line_t write_line,
    input logic  free_i,
    input line_t free_line_i,
    input logic  [LinesPerTag-1:0] group_free_i,
    input line_t [LinesPerTag-1:0] group_free_line_i,
    input logic [$clog2(LinesPerBank+1)-1:0] pool_free[NumBank]
);

  localparam int unsigned TotalW = $clog2(NumLine + 1) + 1;

  logic [NumLine-1:0] owned_q;
  logic [TotalW-1:0] owned_count, pool_total;

  // Track owned lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (free_i) owned_q[free_line_i] <= 1'b0;
      for (int unsigned i = 0; i < LinesPerTag; i++) begin
        if (group_free_i[i]) owned_q[group_free_line_i[i]] <= 1'b0;
      end
      if (new_fire) owned_q[alloc_line] <= 1'b1;
    end
  end

  always_comb begin
    owned_count = '0;
    pool_total  = '0;
    for (int unsigned l = 0; l < NumLine; l++) owned_count += TotalW'(owned_q[l]);
    for (int unsigned b = 0; b < NumBank; b++) pool_total += TotalW'(pool_free[b]);
  end

  // Check the pool
  `BSP_ASSERT(LineAllocFree, new_fire |-> !owned_q[alloc_line])
  `BSP_ASSERT(LineAllocNotFreed, new_fire && free_i |-> free_line_i != alloc_line)
  for (genvar i = 0; i < LinesPerTag; i++) begin : g_group
    `BSP_ASSERT(LineGroupAllocNotFreed,
                new_fire && group_free_i[i] |-> group_free_line_i[i] != alloc_line)
  end
  `BSP_ASSERT(LineReuseHeld, reuse_fire |-> owned_q[write_line])
  `BSP_ASSERT(LineCount, 32'(owned_count) + 32'(pool_total) == NumLine)
  `BSP_ASSERT(LineCountLimit, 32'(owned_count) <= NumLine)

endmodule

bind bsp_cpl_buffer bsp_cpl_buffer_sva u_sva (
    .clk_i,
    .rst_ni,
    .new_fire,
    .reuse_fire,
    .alloc_line,
    .write_line,
    .free_i,
    .free_line_i,
    .group_free_i,
    .group_free_line_i,
    .pool_free
);
