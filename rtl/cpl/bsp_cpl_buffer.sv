// Completion buffer and line pool

`include "bsp_assert.svh"

module bsp_cpl_buffer
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line allocation and write
    input  logic                    alloc_req_i,
    input  logic                    alloc_reuse_i,
    input  tag_t                    alloc_tag_i,
    input  logic   [LineIndexW-1:0] alloc_index_i,
    input  lanes_t                  alloc_dw_en_i,
    input  data_t                   alloc_data_i,
    output logic                    alloc_grant_o,

    // Line list read, line one cycle later
    input  logic                   list_read_i,
    input  tag_t                   list_tag_i,
    input  logic  [LineIndexW-1:0] list_index_i,
    output line_t                  list_line_o,

    // Line read, data one cycle after the grant
    input  logic  read_req_i,
    input  line_t read_line_i,
    output logic  read_grant_o,
    output data_t read_data_o,

    // Line return
    input logic  free_i,
    input line_t free_line_i
);

  localparam int unsigned PoolCountW = $clog2(LinesPerBank + 1);

  logic [NumBank-1:0] pool_avail, pool_pop, pool_push;
  logic [ BankLineW-1:0] pool_head[NumBank];
  logic [PoolCountW-1:0] pool_free[NumBank];
  logic [NumBank-1:0] bank_space, bank_write, bank_read, bank_grant;
  data_t bank_data[NumBank];

  logic [BankW-1:0] preferred, chosen;
  logic found;
  logic alloc_fire, new_fire, reuse_fire;
  line_t alloc_line, write_line;
  line_t last_line_q[NumTag];
  logic [BankW-1:0] read_bank, free_bank;
  logic [BankW-1:0] read_bank_q;

  // Start the bank search at tag plus line index, so the lines of one request sit in
  // different banks and the drain reads them without a conflict.
  assign preferred = BankW'(alloc_tag_i) + BankW'(alloc_index_i);

  always_comb begin
    found  = 1'b0;
    chosen = preferred;
    for (int step = NumBank - 1; step >= 0; step--) begin
      logic [BankW-1:0] bank;
      bank = preferred + BankW'(step);
      if (pool_avail[bank] && bank_space[bank]) begin
        found  = 1'b1;
        chosen = bank;
      end
    end
  end

  // Finish a partly written line in place. Such a write waits while any bank queue is full,
  // so the grant does not depend on the per-tag line lookup.
  assign alloc_grant_o = alloc_reuse_i ? (&bank_space) : found;
  assign alloc_fire = alloc_req_i && alloc_grant_o;
  assign new_fire = alloc_fire && !alloc_reuse_i;
  assign reuse_fire = alloc_fire && alloc_reuse_i;
  assign alloc_line = {chosen, pool_head[chosen]};
  assign write_line = alloc_reuse_i ? last_line_q[alloc_tag_i] : alloc_line;

  always_ff @(posedge clk_i) begin
    if (new_fire) last_line_q[alloc_tag_i] <= alloc_line;
  end

  // Route reads and returns
  assign read_bank = read_line_i[LineW-1-:BankW];
  assign free_bank = free_line_i[LineW-1-:BankW];
  assign read_grant_o = read_req_i && bank_grant[read_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_bank_q <= '0;
    else if (read_grant_o) read_bank_q <= read_bank;
  end

  assign read_data_o = bank_data[read_bank_q];

  for (genvar b = 0; b < NumBank; b++) begin : g_bank
    assign pool_pop[b]   = new_fire && (chosen == BankW'(b));
    assign pool_push[b]  = free_i && (free_bank == BankW'(b));
    assign bank_write[b] = alloc_fire && (write_line[LineW-1-:BankW] == BankW'(b));
    assign bank_read[b]  = read_req_i && (read_bank == BankW'(b));

    bsp_cpl_pool #(
        .Width(BankLineW),
        .Count(LinesPerBank),
        .First(0)
    ) u_pool (
        .clk_i,
        .rst_ni,
        .avail_o    (pool_avail[b]),
        .head_o     (pool_head[b]),
        .pop_i      (pool_pop[b]),
        .push_i     (pool_push[b]),
        .push_data_i(free_line_i[BankLineW-1:0]),
        .free_o     (pool_free[b])
    );

    bsp_cpl_bank u_bank (
        .clk_i,
        .rst_ni,
        .wr_space_o(bank_space[b]),
        .wr_valid_i(bank_write[b]),
        .wr_index_i(write_line[BankLineW-1:0]),
        .wr_dw_en_i(alloc_dw_en_i),
        .wr_data_i (alloc_data_i),
        .rd_valid_i(bank_read[b]),
        .rd_index_i(read_line_i[BankLineW-1:0]),
        .rd_grant_o(bank_grant[b]),
        .rd_data_o (bank_data[b])
    );
  end

  // Line list per tag, in address order
  bsp_ram_1r1w #(
      .Width(LineW),
      .Depth(NumTag * LinesPerTag)
  ) u_list (
      .clk_i,
      .rd_en_i  (list_read_i),
      .rd_addr_i({list_tag_i, list_index_i}),
      .rd_data_o(list_line_o),
      .wr_en_i  (new_fire),
      .wr_addr_i({alloc_tag_i, alloc_index_i}),
      .wr_data_i(alloc_line)
  );

`ifndef SYNTHESIS
  logic [LineCountW-1:0] in_use_q;
  logic [NumLine-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
      owned_q  <= '0;
    end else begin
      in_use_q <= in_use_q + LineCountW'(new_fire) - LineCountW'(free_i);
      if (new_fire) owned_q[alloc_line] <= 1'b1;
      if (free_i) owned_q[free_line_i] <= 1'b0;
    end
  end

  logic [PoolCountW+BankW-1:0] pool_total;
  always_comb begin
    pool_total = '0;
    for (int b = 0; b < NumBank; b++) pool_total += (PoolCountW + BankW)'(pool_free[b]);
  end

  `BSP_ASSERT(LineCountLimit, in_use_q <= LineCountW'(NumLine))
  `BSP_ASSERT(LineCountPools, 32'(in_use_q) + 32'(pool_total) == NumLine)
  `BSP_ASSERT(LineAllocFree, new_fire |-> !owned_q[alloc_line])
  `BSP_ASSERT(LineReuseOwned, reuse_fire |-> owned_q[write_line])
  `BSP_ASSERT(LineFreeOwned, free_i |-> owned_q[free_line_i])
  `BSP_ASSERT(LineReadOwned, read_grant_o |-> owned_q[read_line_i])
  `BSP_ASSERT_KNOWN(LineGrantKnown, alloc_grant_o)
`endif

endmodule
