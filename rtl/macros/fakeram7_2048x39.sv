// Simulation model of fakeram7_2048x39

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  bsp_fakeram_model #(
      .Bits (39),
      .Words(2048)
  ) u_model (
      .clk,
      .ce_in,
      .we_in,
      .addr_in,
      .wd_in,
      .rd_out
  );

endmodule
