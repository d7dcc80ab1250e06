// Free-line map of one buffer bank

`include "bsp_assert.svh"

module bsp_cpl_lines
  import bsp_pkg::*;
  import bsp_cpl_pkg::*;
#(
    parameter  int unsigned NumFree = 2,
    localparam int unsigned CountW  = $clog2(LinesPerBank + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, lowest free line first
    output logic                 avail_o,
    output logic [BankLineW-1:0] head_o,
    input  logic                 pop_i,

    // Returns, any number in one cycle
    input logic [NumFree-1:0]                free_i,
    input logic [NumFree-1:0][BankLineW-1:0] free_line_i,

    output logic [CountW-1:0] free_o
);

  logic [LinesPerBank-1:0] free_q, free_d;
  logic [CountW-1:0] count_q;
  logic [LinesPerBank-1:0] lowest, returned;
  logic [CountW-1:0] returned_count;

  // Find the lowest free line
  assign lowest = free_q & (~free_q + 1'b1);

  always_comb begin
    head_o = '0;
    for (int unsigned l = 0; l < LinesPerBank; l++) begin
      if (lowest[l]) head_o |= BankLineW'(l);
    end
  end

  assign avail_o = (count_q != '0);
  assign free_o  = count_q;

  // Mark returned lines
  always_comb begin
    returned = '0;
    returned_count = '0;
    for (int unsigned p = 0; p < NumFree; p++) begin
      if (free_i[p]) begin
        returned[free_line_i[p]] = 1'b1;
        returned_count += CountW'(1);
      end
    end
  end

  assign free_d = (free_q & ~(pop_i ? lowest : '0)) | returned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q  <= '1;
      count_q <= CountW'(LinesPerBank);
    end else begin
      free_q  <= free_d;
      count_q <= count_q - CountW'(pop_i) + returned_count;
    end
  end

`ifndef SYNTHESIS
  logic returns_distinct;

  always_comb begin
    returns_distinct = 1'b1;
    for (int unsigned p = 0; p < NumFree; p++) begin
      for (int unsigned q = p + 1; q < NumFree; q++) begin
        if (free_i[p] && free_i[q] && free_line_i[p] == free_line_i[q]) returns_distinct = 1'b0;
      end
    end
  end

  `BSP_ASSERT(LinesNoEmptyPop, pop_i |-> avail_o)
  `BSP_ASSERT(LinesReturnHeld, (returned & free_q) == '0)
  `BSP_ASSERT(LinesReturnsDistinct, returns_distinct)
  `BSP_ASSERT(LinesCountMatches, 32'(count_q) == $countones(free_q))
  `BSP_ASSERT_KNOWN(LinesAvailKnown, avail_o)
`endif

endmodule
