// Simulation model of an ASAP7 register-file macro

module bsp_fakeregfile_model #(
    parameter  int unsigned Bits  = 64,
    parameter  int unsigned Words = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem_q[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

endmodule
