// Two-port RAM wrapper, one read and one write port

module bsp_ram_1r1w
  import bsp_ram_pkg::*;
#(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

  localparam bit UseMacro = use_macro(Width, Depth);

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = pick_kind(RAM_1R1W, Width, Depth);
    localparam macro_kind_t Tile = macro_kind(RAM_1R1W, Kind);
    localparam int unsigned TileDepth = 32'(Tile.depth);
    localparam int unsigned TileWidth = 32'(Tile.width);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Cols*TileWidth-1:0] row_rdata;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [RowW-1:0] read_row, write_row;
    logic [RowW-1:0] read_row_q;

    assign wdata_wide = (Cols * TileWidth)'(wr_data_i);
    if (Rows > 1) begin : g_row
      assign read_row  = rd_addr_i[AddrW-1:TileAddrW];
      assign write_row = wr_addr_i[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Remember the row of the last read for the output mux
    always_ff @(posedge clk_i) begin
      if (rd_en_i) read_row_q <= read_row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        // Bits above the kind's width are tied off in the tile
        /* verilator lint_off UNUSEDSIGNAL */
        logic [63:0] tile_rdata;
        /* verilator lint_on UNUSEDSIGNAL */

        bsp_macro_1r1w #(
            .Kind(Kind)
        ) u_tile (
            .clk_i,
            .rd_en_i  (rd_en_i && (read_row == RowW'(r))),
            .rd_addr_i(7'(rd_addr_i[TileAddrW-1:0])),
            .rd_data_o(tile_rdata),
            .wr_en_i  (wr_en_i && (write_row == RowW'(r))),
            .wr_addr_i(7'(wr_addr_i[TileAddrW-1:0])),
            .wr_data_i(64'(wdata_wide[c*TileWidth+:TileWidth]))
        );

        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata[TileWidth-1:0];
      end
    end

    assign rd_data_o = row_rdata[read_row_q][Width-1:0];
  end else begin : g_flops
    // Behavioural array; a read of the address written in the same cycle returns the old data
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
      if (rd_en_i) rdata_q <= mem_q[rd_addr_i];
    end

    assign rd_data_o = rdata_q;
  end

endmodule
