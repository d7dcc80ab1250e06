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

    input logic  [LinesPerTag-1:0] group_free_i,
    input line_t [LinesPerTag-1:0] group_free_line_i,

    // Free-line maps per bank
    input logic [LinesPerBank-1:0] map0,
    input logic [LinesPerBank-1:0] map1,
    input logic [LinesPerBank-1:0] map2,
    input logic [LinesPerBank-1:0] map3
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
      // A group is any set of held lines. Its returns fill the low ports in increasing line
      // order, which covers every set and keeps the solver from trying each order.
      assume ((group_free_i & (group_free_i + 1'b1)) == '0);
      for (int unsigned i = 0; i < LinesPerTag; i++) begin
        if (group_free_i[i]) begin
          assume (owned_q[group_free_line_i[i]]);
          assume (!(alloc_req_i && alloc_reuse_i && reuse_line == group_free_line_i[i]));
          assume (!(free_i && free_line_i == group_free_line_i[i]));
          if (i > 0) assume (group_free_line_i[i] > group_free_line_i[i-1]);
        end
      end
    end
  end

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

  // Count each line once, owned or free in its bank's map
  logic [NumBank-1:0][LinesPerBank-1:0] map;

  assign map = {map3, map2, map1, map0};

  for (genvar l = 0; l < NumLine; l++) begin : g_line
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        LineListedOnce :
        assert (32'(map[l/LinesPerBank][l%LinesPerBank]) + 32'(owned_q[l]) == 1);
      end
    end
  end

  // Check the pool
  for (genvar i = 0; i < LinesPerTag; i++) begin : g_group_check
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        LineGroupAllocNotFreed :
        assert (!(new_fire && group_free_i[i] && group_free_line_i[i] == alloc_line));
      end
    end
  end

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
      LineCoverGroupFree : cover ($countones(group_free_i) >= 2);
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
    .reuse_line  (last_line_q[data_index(alloc_tag_i)]),
    .free_i,
    .free_line_i,
    .pool_free,
    .group_free_i,
    .group_free_line_i,
    .map0       (g_bank[0].u_lines.free_q),
    .map1       (g_bank[1].u_lines.free_q),
    .map2       (g_bank[2].u_lines.free_q),
    .map3       (g_bank[3].u_lines.free_q)
);
