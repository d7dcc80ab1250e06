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

    // Whole line list of a tag, one cycle later
    input  logic                    group_read_i,
    input  tag_t                    group_tag_i,
    output line_t [LinesPerTag-1:0] group_line_o,

    // Line read, data one cycle after the grant
    input  logic  read_req_i,
    input  line_t read_line_i,
    output logic  read_grant_o,
    output data_t read_data_o,

    // Line return, one line from the drain and a tag's lines at once from the purge
    input logic                    free_i,
    input line_t                   free_line_i,
    input logic  [LinesPerTag-1:0] group_free_i,
    input line_t [LinesPerTag-1:0] group_free_line_i
);

  localparam int unsigned PoolCountW = $clog2(LinesPerBank + 1);
  localparam int unsigned NumFree = LinesPerTag + 1;

  logic [NumBank-1:0] pool_avail, pool_pop;
  logic [ BankLineW-1:0] pool_head[NumBank];
  logic [PoolCountW-1:0] pool_free[NumBank];
  logic [NumBank-1:0] bank_space, bank_write, bank_read, bank_grant;
  data_t bank_data[NumBank];

  logic [BankW-1:0] preferred, chosen;
  logic found;
  logic alloc_fire, new_fire, reuse_fire;
  line_t alloc_line, write_line;
  line_t [NumDataTag-1:0] last_line_q;
  logic [BankW-1:0] read_bank;
  logic [BankW-1:0] read_bank_q;
  logic [NumFree-1:0] return_valid;
  line_t [NumFree-1:0] return_line;
  line_t [LinesPerTag-1:0] list_data;
  logic [LineIndexW-1:0] list_index_q;
  logic list_read_q;
  line_t list_held_q;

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
  assign write_line = alloc_reuse_i ? last_line_q[data_index(alloc_tag_i)] : alloc_line;

  always_ff @(posedge clk_i) begin
    if (new_fire) last_line_q[data_index(alloc_tag_i)] <= alloc_line;
  end

  // Route reads and returns
  assign read_bank = read_line_i[LineW-1-:BankW];
  assign read_grant_o = read_req_i && bank_grant[read_bank];
  assign return_valid = {group_free_i, free_i};
  assign return_line = {group_free_line_i, free_line_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_bank_q <= '0;
    else if (read_grant_o) read_bank_q <= read_bank;
  end

  assign read_data_o = bank_data[read_bank_q];

  for (genvar b = 0; b < NumBank; b++) begin : g_bank
    logic [NumFree-1:0] bank_return;
    logic [NumFree-1:0][BankLineW-1:0] bank_return_line;

    assign pool_pop[b]   = new_fire && (chosen == BankW'(b));
    assign bank_write[b] = alloc_fire && (write_line[LineW-1-:BankW] == BankW'(b));
    assign bank_read[b]  = read_req_i && (read_bank == BankW'(b));

    for (genvar p = 0; p < NumFree; p++) begin : g_return
      assign bank_return[p] = return_valid[p] && (return_line[p][LineW-1-:BankW] == BankW'(b));
      assign bank_return_line[p] = return_line[p][BankLineW-1:0];
    end

    bsp_cpl_lines #(
        .NumFree(NumFree)
    ) u_lines (
        .clk_i,
        .rst_ni,
        .avail_o    (pool_avail[b]),
        .head_o     (pool_head[b]),
        .pop_i      (pool_pop[b]),
        .free_i     (bank_return),
        .free_line_i(bank_return_line),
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

  // Line lists, one RAM per line index, so a tag's whole list reads in one cycle
  for (genvar i = 0; i < LinesPerTag; i++) begin : g_list
    bsp_ram_1r1w #(
        .Width(LineW),
        .Depth(NumDataTag)
    ) u_list (
        .clk_i,
        .rd_en_i  (group_read_i || (list_read_i && list_index_i == LineIndexW'(i))),
        .rd_addr_i(group_read_i ? data_index(group_tag_i) : data_index(list_tag_i)),
        .rd_data_o(list_data[i]),
        .wr_en_i  (new_fire && alloc_index_i == LineIndexW'(i)),
        .wr_addr_i(data_index(alloc_tag_i)),
        .wr_data_i(alloc_line)
    );
  end

  // Hold the drain's line until its next read, because a purge read replaces every RAM output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) list_read_q <= 1'b0;
    else list_read_q <= list_read_i;
  end

  always_ff @(posedge clk_i) begin
    if (list_read_i) list_index_q <= list_index_i;
    if (list_read_q) list_held_q <= list_data[list_index_q];
  end

  assign list_line_o  = list_read_q ? list_data[list_index_q] : list_held_q;
  assign group_line_o = list_data;

`ifndef SYNTHESIS
  logic [LineCountW-1:0] in_use_q;
  logic [NumLine-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
      owned_q  <= '0;
    end else begin
      in_use_q <= in_use_q + LineCountW'(new_fire) - LineCountW'($countones(return_valid));
      for (int unsigned p = 0; p < NumFree; p++) begin
        if (return_valid[p]) owned_q[return_line[p]] <= 1'b0;
      end
      if (new_fire) owned_q[alloc_line] <= 1'b1;
    end
  end

  logic [LinesPerTag-1:0] owned_group;
  for (genvar i = 0; i < LinesPerTag; i++) begin : g_owned
    assign owned_group[i] = owned_q[group_free_line_i[i]];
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
  `BSP_ASSERT(LineGroupFreeOwned, (group_free_i & ~owned_group) == '0)
  `BSP_ASSERT(LineListOnePort, !(list_read_i && group_read_i))
  `BSP_ASSERT(LineReadOwned, read_grant_o |-> owned_q[read_line_i])
  `BSP_ASSERT_KNOWN(LineGrantKnown, alloc_grant_o)
`endif

endmodule
