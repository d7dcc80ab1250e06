// Single-port ASAP7 macro tile

module bsp_macro_1p #(
    parameter int unsigned Kind = 0,
    localparam int unsigned MaxAddrW = 11,
    localparam int unsigned MaxWidth = 256
) (
    input  logic                clk_i,
    input  logic                req_i,
    input  logic                write_i,
    input  logic [MaxAddrW-1:0] addr_i,
    input  logic [MaxWidth-1:0] wdata_i,
    output logic [MaxWidth-1:0] rdata_o
);

  // Select the macro by kind, in the order of the bsp_ram_pkg tables
  if (Kind == 0) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk   (clk_i),
        .ce_in (req_i),
        .we_in (write_i),
        .addr_in(addr_i[7:0]),
        .wd_in (wdata_i[255:0]),
        .rd_out(rdata_o[255:0])
    );
  end else if (Kind == 1) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk   (clk_i),
        .ce_in (req_i),
        .we_in (write_i),
        .addr_in(addr_i[5:0]),
        .wd_in (wdata_i[255:0]),
        .rd_out(rdata_o[255:0])
    );
  end else if (Kind == 2) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk   (clk_i),
        .ce_in (req_i),
        .we_in (write_i),
        .addr_in(addr_i[6:0]),
        .wd_in (wdata_i[63:0]),
        .rd_out(rdata_o[63:0])
    );
    assign rdata_o[MaxWidth-1:64] = '0;
  end else if (Kind == 3) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk   (clk_i),
        .ce_in (req_i),
        .we_in (write_i),
        .addr_in(addr_i[7:0]),
        .wd_in (wdata_i[31:0]),
        .rd_out(rdata_o[31:0])
    );
    assign rdata_o[MaxWidth-1:32] = '0;
  end else if (Kind == 4) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk   (clk_i),
        .ce_in (req_i),
        .we_in (write_i),
        .addr_in(addr_i[7:0]),
        .wd_in (wdata_i[33:0]),
        .rd_out(rdata_o[33:0])
    );
    assign rdata_o[MaxWidth-1:34] = '0;
  end else begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk   (clk_i),
        .ce_in (req_i),
        .we_in (write_i),
        .addr_in(addr_i[10:0]),
        .wd_in (wdata_i[38:0]),
        .rd_out(rdata_o[38:0])
    );
    assign rdata_o[MaxWidth-1:39] = '0;
  end

endmodule
