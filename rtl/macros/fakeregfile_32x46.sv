// Simulation model of fakeregfile_32x46

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  bsp_fakeregfile_model #(
      .Bits (46),
      .Words(32)
  ) u_model (
      .rclk,
      .wclk,
      .ren_in,
      .raddr_in,
      .rdata_out,
      .wen_in,
      .waddr_in,
      .wdata_in,
      .wmask_in
  );

endmodule
