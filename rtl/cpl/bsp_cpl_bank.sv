// Buffer bank with write queue

`include "bsp_assert.svh"

module bsp_cpl_bank
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
#(
    parameter int unsigned QueueDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Writes, taken only while there is space
    output logic                   wr_space_o,
    input  logic                   wr_valid_i,
    input  logic   [BankLineW-1:0] wr_index_i,
    input  lanes_t                 wr_dw_en_i,
    input  data_t                  wr_data_i,

    // Reads, data one cycle after the grant
    input  logic                  rd_valid_i,
    input  logic  [BankLineW-1:0] rd_index_i,
    output logic                  rd_grant_o,
    output data_t                 rd_data_o
);

  localparam int unsigned PtrW = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  logic [QueueDepth-1:0] entry_valid_q;
  logic [BankLineW-1:0] entry_index_q[QueueDepth];
  lanes_t entry_dw_en_q[QueueDepth];
  data_t entry_data_q[QueueDepth];
  logic [PtrW-1:0] head_q, tail_q;
  logic [CountW-1:0] count_q;

  logic full, match, write_head;

  assign full = (count_q == CountW'(QueueDepth));
  assign wr_space_o = !full;

  // Find a queued write to the line being read
  always_comb begin
    match = wr_valid_i && (wr_index_i == rd_index_i);
    for (int e = 0; e < QueueDepth; e++) begin
      if (entry_valid_q[e] && entry_index_q[e] == rd_index_i) match = 1'b1;
    end
  end

  // Give the read the RAM unless it would pass a queued write or the queue is full.
  assign rd_grant_o = rd_valid_i && !full && !match;
  assign write_head = !rd_grant_o && (count_q != '0);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Move the queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      if (write_head) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q <= next_ptr(head_q);
      end
      if (wr_valid_i) begin
        entry_valid_q[tail_q] <= 1'b1;
        tail_q <= next_ptr(tail_q);
      end
      count_q <= count_q + CountW'(wr_valid_i) - CountW'(write_head);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      entry_index_q[tail_q] <= wr_index_i;
      entry_dw_en_q[tail_q] <= wr_dw_en_i;
      entry_data_q[tail_q]  <= wr_data_i;
    end
  end

  // Build the bank from one RAM per dword lane, so a line can be filled by several TLPs
  for (genvar lane = 0; lane < NumLane; lane++) begin : g_lane
    logic lane_write;

    assign lane_write = write_head && entry_dw_en_q[head_q][lane];

    bsp_ram_1p #(
        .Width(32),
        .Depth(LinesPerBank)
    ) u_ram (
        .clk_i,
        .req_i  (rd_grant_o || lane_write),
        .write_i(!rd_grant_o),
        .addr_i (rd_grant_o ? rd_index_i : entry_index_q[head_q]),
        .wdata_i(entry_data_q[head_q][32*lane+:32]),
        .rdata_o(rd_data_o[32*lane+:32])
    );
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(BankNoOverflow, wr_valid_i |-> wr_space_o)
  `BSP_ASSERT(BankCountRange, count_q <= CountW'(QueueDepth))
  `BSP_ASSERT(BankWriteLanes, wr_valid_i |-> wr_dw_en_i != '0)
  `BSP_ASSERT_KNOWN(BankGrantKnown, rd_grant_o)
`endif

endmodule
