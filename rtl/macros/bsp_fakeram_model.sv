// Simulation model of an ASAP7 single-port macro

module bsp_fakeram_model #(
    parameter  int unsigned Bits  = 32,
    parameter  int unsigned Words = 256,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

  logic [Bits-1:0] mem_q[Words];

  // Read returns X on a write cycle, as the macro does not define it
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
