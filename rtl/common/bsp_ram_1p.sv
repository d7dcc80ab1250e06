// Single-port RAM wrapper

module bsp_ram_1p
  import bsp_ram_pkg::*;
#(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam bit UseMacro = use_macro(Width, Depth);

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = pick_kind(RAM_1P, Width, Depth);
    localparam macro_kind_t Tile = macro_kind(RAM_1P, Kind);
    localparam int unsigned TileDepth = 32'(Tile.depth);
    localparam int unsigned TileWidth = 32'(Tile.width);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Cols*TileWidth-1:0] row_rdata;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row_q;

    assign wdata_wide = (Cols * TileWidth)'(wdata_i);
    if (Rows > 1) begin : g_row
      assign row = addr_i[AddrW-1:TileAddrW];
    end else begin : g_one_row
      assign row = '0;
    end

    // Remember the row of the last read for the output mux
    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) read_row_q <= row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        // Bits above the kind's width are tied off in the tile
        /* verilator lint_off UNUSEDSIGNAL */
        logic [255:0] tile_rdata;
        /* verilator lint_on UNUSEDSIGNAL */

        bsp_macro_1p #(
            .Kind(Kind)
        ) u_tile (
            .clk_i,
            .req_i  (req_i && (row == RowW'(r))),
            .write_i,
            .addr_i (11'(addr_i[TileAddrW-1:0])),
            .wdata_i(256'(wdata_wide[c*TileWidth+:TileWidth])),
            .rdata_o(tile_rdata)
        );

        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata[TileWidth-1:0];
      end
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
  end else begin : g_flops
    // Behavioural array for small memories and simulation
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) mem_q[addr_i] <= wdata_i;
        else rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
