// Two-port ASAP7 register-file tile

module bsp_macro_1r1w #(
    parameter int unsigned Kind = 0,
    localparam int unsigned MaxAddrW = 7,
    localparam int unsigned MaxWidth = 64
) (
    input  logic                clk_i,
    input  logic                rd_en_i,
    input  logic [MaxAddrW-1:0] rd_addr_i,
    output logic [MaxWidth-1:0] rd_data_o,
    input  logic                wr_en_i,
    input  logic [MaxAddrW-1:0] wr_addr_i,
    input  logic [MaxWidth-1:0] wr_data_i
);

  // Select the macro by kind, in the order of the bsp_ram_pkg tables
  if (Kind == 0) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i[6:0]),
        .rdata_out(rd_data_o[63:0]),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i[6:0]),
        .wdata_in (wr_data_i[63:0]),
        .wmask_in ({64{1'b1}})
    );
  end else if (Kind == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i[5:0]),
        .rdata_out(rd_data_o[63:0]),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i[5:0]),
        .wdata_in (wr_data_i[63:0]),
        .wmask_in ({64{1'b1}})
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i[4:0]),
        .rdata_out(rd_data_o[45:0]),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i[4:0]),
        .wdata_in (wr_data_i[45:0]),
        .wmask_in ({46{1'b1}})
    );
    assign rd_data_o[MaxWidth-1:46] = '0;
  end

endmodule
