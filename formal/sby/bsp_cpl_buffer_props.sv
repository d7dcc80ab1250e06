// Line pool proof

module bsp_cpl_buffer_props
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  alloc_req_i,
    input logic  alloc_reuse_i,
    input tag_t  alloc_tag_i,
    input logic  new_fire,
    input logic  reuse_fire,
    input line_t alloc_line,
    input line_t write_line,
    input line_t reuse_line,
    input logic  free_i,
    input line_t free_line_i,
    input logic [$clog2(LinesPerBank+1)-1:0] pool_free[NumBank],

    // Free list contents per bank
    input logic [$clog2(LinesPerBank+1)-1:0] fresh0,
    input logic [BankLineW-1:0]               list0[LinesPerBank],
    input logic [$clog2(LinesPerBank)-1:0]    read0,
    input logic [$clog2(LinesPerBank)-1:0]    write0,
    input logic [$clog2(LinesPerBank+1)-1:0] count0,
    input logic [$clog2(LinesPerBank+1)-1:0] fresh1,
    input logic [BankLineW-1:0]               list1[LinesPerBank],
    input logic [$clog2(LinesPerBank)-1:0]    read1,
    input logic [$clog2(LinesPerBank)-1:0]    write1,
    input logic [$clog2(LinesPerBank+1)-1:0] count1,
    input logic [$clog2(LinesPerBank+1)-1:0] fresh2,
    input logic [BankLineW-1:0]               list2[LinesPerBank],
    input logic [$clog2(LinesPerBank)-1:0]    read2,
    input logic [$clog2(LinesPerBank)-1:0]    write2,
    input logic [$clog2(LinesPerBank+1)-1:0] count2,
    input logic [$clog2(LinesPerBank+1)-1:0] fresh3,
    input logic [BankLineW-1:0]               list3[LinesPerBank],
    input logic [$clog2(LinesPerBank)-1:0]    read3,
    input logic [$clog2(LinesPerBank)-1:0]    write3,
    input logic [$clog2(LinesPerBank+1)-1:0] count3
);

  localparam int unsigned TotalW = $clog2(NumLine + 1) + 1;

  logic started_q;
  logic [NumLine-1:0] owned_q;
  logic [TotalW-1:0] owned_count, pool_total;
  logic [NumTag-1:0] tag_started_q;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;
  initial started_q = 1'b0;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Finish only a line the tag still holds, and return only held lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_started_q <= '0;
    else if (new_fire) tag_started_q[alloc_tag_i] <= 1'b1;
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (alloc_req_i && alloc_reuse_i) begin
        assume (tag_started_q[alloc_tag_i] && owned_q[reuse_line]);
      end
      if (free_i) begin
        assume (owned_q[free_line_i]);
        assume (!(alloc_req_i && alloc_reuse_i && reuse_line == free_line_i));
      end
    end
  end

  // Track owned lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (free_i) owned_q[free_line_i] <= 1'b0;
      if (new_fire) owned_q[alloc_line] <= 1'b1;
    end
  end

  always_comb begin
    owned_count = '0;
    pool_total  = '0;
    for (int unsigned l = 0; l < NumLine; l++) owned_count += TotalW'(owned_q[l]);
    for (int unsigned b = 0; b < NumBank; b++) pool_total += TotalW'(pool_free[b]);
  end

  // Count each line once, owned or in its bank's free list
  localparam int unsigned PoolCountW = $clog2(LinesPerBank + 1);
  localparam int unsigned PointerW = $clog2(LinesPerBank);
  logic [NumBank-1:0][PoolCountW-1:0] fresh, count;
  logic [NumBank-1:0][PointerW-1:0] read, write;
  logic [NumBank-1:0][LinesPerBank-1:0][BankLineW-1:0] list;
  logic [NumLine-1:0][5:0] listed;

  assign fresh = {fresh3, fresh2, fresh1, fresh0};
  assign count = {count3, count2, count1, count0};
  assign read  = {read3, read2, read1, read0};
  assign write = {write3, write2, write1, write0};

  always_comb begin
    for (int unsigned i = 0; i < LinesPerBank; i++) begin
      list[0][i] = list0[i];
      list[1][i] = list1[i];
      list[2][i] = list2[i];
      list[3][i] = list3[i];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBank; b++) begin
      for (int unsigned l = 0; l < LinesPerBank; l++) begin
        listed[b*LinesPerBank+l] = 6'(l >= 32'(fresh[b]));
        for (int unsigned i = 0; i < LinesPerBank; i++) begin
          if (32'(i) < 32'(count[b])
              && list[b][(32'(read[b]) + i) % LinesPerBank] == BankLineW'(l)) begin
            listed[b*LinesPerBank+l] += 6'd1;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NumBank; b++) begin : g_bank_check
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        LineListRange : assert (32'(count[b]) <= LinesPerBank && 32'(fresh[b]) <= LinesPerBank);
        LineListPointers :
        assert (32'(write[b]) == (32'(read[b]) + 32'(count[b])) % LinesPerBank);
      end
    end
  end

  for (genvar l = 0; l < NumLine; l++) begin : g_line
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        LineListedOnce : assert (32'(listed[l]) + 32'(owned_q[l]) == 1);
      end
    end
  end

  // Check the pool
  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      LineAllocFree : assert (!new_fire || !owned_q[alloc_line]);
      LineAllocNotFreed : assert (!(new_fire && free_i && free_line_i == alloc_line));
      LineReuseHeld : assert (!reuse_fire || owned_q[write_line]);
      LineCount : assert (32'(owned_count) + 32'(pool_total) == NumLine);
      LineCountLimit : assert (32'(owned_count) <= NumLine);
    end
  end

  always @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      LineCoverHeld : cover (owned_count >= TotalW'(6));
      LineCoverReuse : cover (reuse_fire);
    end
  end

endmodule

bind bsp_cpl_buffer bsp_cpl_buffer_props u_props (
    .clk_i,
    .rst_ni,
    .alloc_req_i,
    .alloc_reuse_i,
    .alloc_tag_i,
    .new_fire,
    .reuse_fire,
    .alloc_line,
    .write_line,
    .reuse_line  (last_line_q[alloc_tag_i]),
    .free_i,
    .free_line_i,
    .pool_free,
    .fresh0     (g_bank[0].u_pool.fresh_q),
    .list0      (g_bank[0].u_pool.u_returned.mem_q),
    .read0      (g_bank[0].u_pool.u_returned.rd_ptr_q),
    .write0     (g_bank[0].u_pool.u_returned.wr_ptr_q),
    .count0     (g_bank[0].u_pool.u_returned.count_q),
    .fresh1     (g_bank[1].u_pool.fresh_q),
    .list1      (g_bank[1].u_pool.u_returned.mem_q),
    .read1      (g_bank[1].u_pool.u_returned.rd_ptr_q),
    .write1     (g_bank[1].u_pool.u_returned.wr_ptr_q),
    .count1     (g_bank[1].u_pool.u_returned.count_q),
    .fresh2     (g_bank[2].u_pool.fresh_q),
    .list2      (g_bank[2].u_pool.u_returned.mem_q),
    .read2      (g_bank[2].u_pool.u_returned.rd_ptr_q),
    .write2     (g_bank[2].u_pool.u_returned.wr_ptr_q),
    .count2     (g_bank[2].u_pool.u_returned.count_q),
    .fresh3     (g_bank[3].u_pool.fresh_q),
    .list3      (g_bank[3].u_pool.u_returned.mem_q),
    .read3      (g_bank[3].u_pool.u_returned.rd_ptr_q),
    .write3     (g_bank[3].u_pool.u_returned.wr_ptr_q),
    .count3     (g_bank[3].u_pool.u_returned.count_q)
);
