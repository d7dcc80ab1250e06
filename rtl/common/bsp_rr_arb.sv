// Round-robin arbiter

`include "bsp_assert.svh"

module bsp_rr_arb #(
    parameter  int unsigned NumReq = 16,
    localparam int unsigned IndexW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] req_i,
    input  logic [IndexW-1:0] ptr_i,
    output logic              valid_o,
    output logic [NumReq-1:0] grant_o,
    output logic [IndexW-1:0] index_o
);

  logic [NumReq-1:0] upper;
  logic [NumReq-1:0] upper_first;
  logic [NumReq-1:0] all_first;

  // Take the first request at or above the pointer, else the first overall
  assign upper = req_i & ({NumReq{1'b1}} << ptr_i);
  assign upper_first = upper & (~upper + NumReq'(1));
  assign all_first = req_i & (~req_i + NumReq'(1));
  assign grant_o = (upper != '0) ? upper_first : all_first;
  assign valid_o = (req_i != '0);

  // Encode the grant
  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (grant_o[i]) index_o |= IndexW'(i);
    end
  end

`ifndef SYNTHESIS
  `BSP_ASSERT(RrArbGrantOneHot, $onehot0(grant_o))
  `BSP_ASSERT(RrArbGrantIsRequest, (grant_o & ~req_i) == '0)
  `BSP_ASSERT(RrArbValidGrants, valid_o == (grant_o != '0))
`endif

endmodule
