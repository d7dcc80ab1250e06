// Single-port RAM wrapper

module bsp_ram_1p #(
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

  // Macro table: words and bits of each single-port kind
  localparam int unsigned NumKind = 6;
  localparam int unsigned KindDepth[NumKind] = '{256, 64, 128, 256, 256, 2048};
  localparam int unsigned KindWidth[NumKind] = '{256, 256, 64, 32, 34, 39};

  // Placed footprint of each kind with a 2 um halo on every side, in units of 0.0001 um^2.
  // The kind with the smallest total footprint is picked, not the one with the fewest spare
  // bits, because small kinds lose area to their halos and their extra rows widen the read mux.
  localparam longint unsigned KindArea[NumKind] = '{
      32780000,
      18923000,
      5304320,
      5685600,
      5947800,
      41506980
  };

  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    longint unsigned best_area = 64'hffff_ffff_ffff_ffff;
    for (int unsigned kind = 0; kind < NumKind; kind++) begin
      longint unsigned area;
      area = ((64'(Width) + 64'(KindWidth[kind]) - 64'd1) / 64'(KindWidth[kind]))
             * ((64'(Depth) + 64'(KindDepth[kind]) - 64'd1) / 64'(KindDepth[kind]))
             * KindArea[kind];
      if (area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef BSP_ASAP7_MACROS
  localparam bit UseMacro = (Width * Depth > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned TileDepth = KindDepth[Kind];
    localparam int unsigned TileWidth = KindWidth[Kind];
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
