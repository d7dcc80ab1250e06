// Free list with a fresh counter

`include "bsp_assert.svh"

module bsp_cpl_pool #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Count  = 16,
    parameter  int unsigned First  = 0,
    localparam int unsigned CountW = $clog2(Count + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic              avail_o,
    output logic [ Width-1:0] head_o,
    input  logic              pop_i,
    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    output logic [CountW-1:0] free_o
);

  logic [CountW-1:0] fresh_q;
  logic fresh_left;
  logic fifo_valid;
  logic fifo_pop;
  logic fifo_ready;
  logic [Width-1:0] fifo_head;
  logic [CountW-1:0] fifo_count;

  // Hand out never-used entries first, so the list needs no clearing at reset
  assign fresh_left = (fresh_q != CountW'(Count));
  assign avail_o = fresh_left || fifo_valid;
  assign head_o = fresh_left ? Width'(First + fresh_q) : fifo_head;
  assign fifo_pop = pop_i && !fresh_left;
  assign free_o = CountW'(Count) - fresh_q + fifo_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= '0;
    else if (pop_i && fresh_left) fresh_q <= fresh_q + 1'b1;
  end

  bsp_fifo #(
      .Width(Width),
      .Depth(Count)
  ) u_returned (
      .clk_i,
      .rst_ni,
      .clear_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_data_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    (fifo_count)
  );

`ifndef SYNTHESIS
  `BSP_ASSERT(PoolNoEmptyPop, pop_i |-> avail_o)
  `BSP_ASSERT(PoolNoOverflow, push_i |-> fifo_ready)
  `BSP_ASSERT(PoolFreeRange, free_o <= CountW'(Count))
  `BSP_ASSERT_KNOWN(PoolAvailKnown, avail_o)
`endif

endmodule
