// Round-robin pick

module bsp_queue_rr #(
  parameter int unsigned Width = 16,
  localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic [Width-1:0]  request_i,
  input  logic [IndexW-1:0] pointer_i,
  output logic              valid_o,
  output logic [IndexW-1:0] index_o
);

  // Lowest request at or after the pointer, else the lowest overall
  always_comb begin
    index_o = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i]) index_o = IndexW'(i);
    end
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i] && IndexW'(i) >= pointer_i) index_o = IndexW'(i);
    end
  end

  assign valid_o = |request_i;

endmodule
