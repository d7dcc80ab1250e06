// Round-robin pick

`include "bsp_assert.svh"

module bsp_sched_rr #(
    parameter int unsigned N = 64,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [     N-1:0] req_i,
    input  logic [IndexW-1:0] ptr_i,
    output logic              any_o,
    output logic [     N-1:0] onehot_o,
    output logic [IndexW-1:0] index_o
);

  logic [N-1:0] upper;
  logic [N-1:0] upper_first;
  logic [N-1:0] all_first;

  // Take the first request at or above the pointer, else the first overall
  assign upper = req_i & ({N{1'b1}} << ptr_i);
  assign upper_first = upper & (~upper + N'(1));
  assign all_first = req_i & (~req_i + N'(1));
  assign onehot_o = (upper != '0) ? upper_first : all_first;
  assign any_o = (req_i != '0);

  // Encode the winner
  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot_o[i]) index_o |= IndexW'(i);
    end
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(RrOneHot, $onehot0(onehot_o))
  `BSP_ASSERT(RrGrantIsRequest, (onehot_o & ~req_i) == '0)
  `BSP_ASSERT(RrAnyGrants, any_o == (onehot_o != '0))
`endif

endmodule
