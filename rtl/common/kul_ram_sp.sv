// Single-port RAM wrapper, one cycle read latency
module kul_ram_sp #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  // The ASAP7 flow defines KUL_FAKERAM and refuses arrays over 4096 bits as flops
`ifdef KUL_FAKERAM
  // Macro kinds: fakeram_256x128, fakeram_256x64, fakeram7_128x64, fakeram7_256x32,
  // fakeram7_64x256 and fakeram_512x8, with their areas in um^2
  localparam int NumKinds = 6;
  localparam int KindDepth[NumKinds] = '{256, 256, 128, 256, 64, 512};
  localparam int KindWidth[NumKinds] = '{128, 64, 64, 32, 256, 8};
  localparam int KindArea[NumKinds] = '{1376, 688, 344, 344, 1517, 172};

  // The kind whose tiling of Depth x Width takes the least area
  function automatic int best_kind();
    int best = 0;
    int best_area = 0;
    for (int k = 0; k < NumKinds; k++) begin
      int tiles = ((Depth + KindDepth[k] - 1) / KindDepth[k]) *
          ((Width + KindWidth[k] - 1) / KindWidth[k]);
      if (k == 0 || tiles * KindArea[k] < best_area) begin
        best = k;
        best_area = tiles * KindArea[k];
      end
    end
    return best;
  endfunction

  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
    // Behavioral model; synthesis maps large instances to macros
    logic [Width-1:0] mem_q [Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

`ifdef KUL_FAKERAM
  if (UseMacro) begin : g_macro
    localparam int Kind = best_kind();
    localparam int TileDepth = KindDepth[Kind];
    localparam int TileWidth = KindWidth[Kind];
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [31:0] addr_wide;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] rdata_wide[Rows];

    assign addr_wide = 32'(addr_i);
    assign tile_addr = addr_wide[TileAddrWidth-1:0];
    assign row = (Rows > 1) ? addr_wide[TileAddrWidth+:RowWidth] : '0;
    assign wdata_wide = (Cols * TileWidth)'(wdata_i);

    // The macros hold their output between reads, so the row select does too
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    assign rdata_o = rdata_wide[row_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;

      assign ce = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == 0) begin : g_256x128
          fakeram_256x128 u_ram (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 1) begin : g_256x64
          fakeram_256x64 u_ram (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 2) begin : g_128x64
          fakeram7_128x64 u_ram (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 3) begin : g_256x32
          fakeram7_256x32 u_ram (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 4) begin : g_64x256
          fakeram7_64x256 u_ram (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else begin : g_512x8
          fakeram_512x8 u_ram (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  address_in_range : assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
    else $error("kul_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
