// PF fault log

`include "bsp_assert.svh"

module bsp_func_log
  import bsp_pkg::*;
#(
  parameter int unsigned NumFaultSrc = 9,
  localparam int unsigned OverflowW = 32
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Fault events, all sources in one cycle
  input  logic [NumFaultSrc-1:0]   event_valid_i,
  input  fault_t [NumFaultSrc-1:0] event_i,

  // Register side
  input  logic                     pop_i,
  output logic [63:0]              head_o,
  input  logic                     overflow_clear_i,
  output logic [OverflowW-1:0]     overflow_o,

  // An entry went into an empty log
  output logic                     first_entry_o
);

  localparam int unsigned PtrW = $clog2(FaultLogDepth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned RankW = $clog2(NumFaultSrc + 1);
  localparam int unsigned LogFuncW = 6;
  localparam int unsigned LogQueueW = 4;
  localparam int unsigned LogAddrW = 48;

  typedef struct packed {
    logic [LogFuncW-1:0]  func;
    logic [LogQueueW-1:0] qnum;
    fault_kind_e          kind;
    logic [LogAddrW-1:0]  addr;
  } entry_t;

  entry_t              mem_q [FaultLogDepth];
  logic [PtrW-1:0]     head_q;
  logic [CountW-1:0]   count_q;
  logic [OverflowW-1:0] overflow_q;
  logic                pop;
  logic [CountW:0]     free;
  logic [NumFaultSrc-1:0] accept;
  logic [PtrW-1:0]     slot [NumFaultSrc];
  logic [RankW-1:0]    offered;
  logic [RankW-1:0]    pushed;
  logic [RankW-1:0]    lost;
  entry_t              entry [NumFaultSrc];
  logic [OverflowW-1:0] overflow_plus [1 << RankW];
  logic [CountW:0]     free_if [2];
  logic [NumFaultSrc-1:0] accept_if [2];
  logic [RankW-1:0]    pushed_if [2];
  logic [RankW-1:0]    lost_if [2];
  logic                unused_addr_bits;

  assign pop = pop_i && (count_q != '0);

  // Rank the new faults in source order and place as many as fit. The ranking is made for a
  // log with and without a pop in this cycle, because the pop decodes late from the register bus.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [RankW-1:0] ahead;
      free_if[p] = (CountW + 1)'(FaultLogDepth) - (CountW + 1)'(count_q) + (CountW + 1)'(p);
      ahead = '0;
      pushed_if[p] = '0;
      for (int s = 0; s < NumFaultSrc; s++) begin
        accept_if[p][s] = event_valid_i[s] && ((CountW + 1)'(ahead) < free_if[p]);
        ahead = ahead + RankW'(event_valid_i[s]);
        pushed_if[p] = pushed_if[p] + RankW'(accept_if[p][s]);
      end
      lost_if[p] = ahead - pushed_if[p];
    end
  end

  always_comb begin
    offered = '0;
    for (int s = 0; s < NumFaultSrc; s++) begin
      slot[s] = head_q + PtrW'(count_q) + PtrW'(offered);
      offered = offered + RankW'(event_valid_i[s]);
      entry[s].func = LogFuncW'(event_i[s].func);
      entry[s].qnum = LogQueueW'(event_i[s].qnum);
      entry[s].kind = event_i[s].kind;
      entry[s].addr = event_i[s].addr[LogAddrW-1:0];
    end
  end

  assign free = free_if[pop];
  assign accept = accept_if[pop];
  assign pushed = pushed_if[pop];
  assign lost = lost_if[pop];

  always_comb begin
    unused_addr_bits = 1'b0;
    for (int s = 0; s < NumFaultSrc; s++) begin
      unused_addr_bits ^= ^event_i[s].addr[HostAddrW-1:LogAddrW];
    end
  end

  // Store accepted entries
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumFaultSrc; s++) begin
      if (accept[s]) mem_q[slot[s]] <= entry[s];
    end
  end

  // Add every possible loss count ahead, so only a select follows the ranking
  always_comb begin
    for (int k = 0; k < (1 << RankW); k++) begin
      logic [OverflowW:0] sum;
      sum = {1'b0, overflow_q} + (OverflowW + 1)'(k);
      overflow_plus[k] = sum[OverflowW] ? '1 : sum[OverflowW-1:0];
    end
  end

  // Advance pointers and count what was lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      overflow_q <= '0;
    end else begin
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q - CountW'(pop) + CountW'(pushed);

      if (overflow_clear_i) overflow_q <= OverflowW'(lost);
      else overflow_q <= pop ? overflow_plus[lost_if[1]] : overflow_plus[lost_if[0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) first_entry_o <= 1'b0;
    else first_entry_o <= (count_q == '0) && (pushed != '0);
  end

  always_comb begin
    head_o = '0;
    if (count_q != '0) begin
      head_o[3:0] = mem_q[head_q].kind;
      head_o[9:4] = mem_q[head_q].func;
      head_o[13:10] = mem_q[head_q].qnum;
      head_o[15] = 1'b1;
      head_o[63:16] = mem_q[head_q].addr;
    end
  end

  assign overflow_o = overflow_q;

`ifndef SYNTHESIS
  initial begin
    assert (FaultLogDepth == (1 << PtrW))
    else $fatal(1, "fault log depth must be a power of two");
  end

  `BSP_ASSERT(LogCountBound, count_q <= CountW'(FaultLogDepth))
  `BSP_ASSERT(LogNoLossWithRoom, (lost != '0) |-> ((CountW + 1)'(pushed) == free))
  `BSP_ASSERT(LogAllOrNothingLost, (lost + pushed) == offered)
  `BSP_ASSERT(LogOverflowNoWrap, !overflow_clear_i |=> overflow_q >= $past(overflow_q))
  `BSP_COVER(LogCoverFull, count_q == CountW'(FaultLogDepth))
  `BSP_COVER(LogCoverManyAtOnce, pushed > RankW'(2))
`endif

endmodule
