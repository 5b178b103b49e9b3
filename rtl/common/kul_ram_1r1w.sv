// Two-port RAM wrapper, one read and one write port, one cycle read latency
module kul_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  // Set by kul_ram_sp, which never reads and writes in one cycle, to build from the
  // cheaper one-port macros
  parameter bit OnePort = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o
);

  // The ASAP7 flow defines KUL_FAKERAM and refuses arrays over 4096 bits as flops
`ifdef KUL_FAKERAM
  // Macro kinds 0 to 5 are fakeram_256x128, fakeram_256x64, fakeram7_128x64,
  // fakeram7_256x32, fakeram7_64x256 and fakeram_512x8 (one port), kinds 6 to 8
  // fakeregfile_128x64, fakeregfile_64x64 and fakeregfile_32x46 (one read and one write
  // port, write mask tied high), with their areas in um^2
  localparam int NumKinds = 9;
  localparam int KindDepth[NumKinds] = '{256, 256, 128, 256, 64, 512, 128, 64, 32};
  localparam int KindWidth[NumKinds] = '{128, 64, 64, 32, 256, 8, 64, 64, 46};
  localparam int KindArea[NumKinds] = '{1376, 688, 344, 344, 1517, 172, 275, 229, 82};
  localparam int FirstKind = OnePort ? 0 : 6;
  localparam int LastKind = OnePort ? 5 : 8;

  // The kind of the family whose tiling of Depth x Width takes the least area
  function automatic int best_kind();
    int best = FirstKind;
    int best_area = 0;
    for (int k = FirstKind; k <= LastKind; k++) begin
      int tiles = ((Depth + KindDepth[k] - 1) / KindDepth[k]) *
          ((Width + KindWidth[k] - 1) / KindWidth[k]);
      if (k == FirstKind || tiles * KindArea[k] < best_area) begin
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
    logic [Width-1:0] mem_q [Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // A read of the address written in the same cycle returns the old data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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

    logic [31:0] waddr_wide;
    logic [31:0] raddr_wide;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [RowWidth-1:0] wrow;
    logic [RowWidth-1:0] rrow;
    logic [RowWidth-1:0] rrow_q;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] rdata_wide[Rows];

    assign waddr_wide = 32'(waddr_i);
    assign raddr_wide = 32'(raddr_i);
    assign tile_waddr = waddr_wide[TileAddrWidth-1:0];
    assign tile_raddr = raddr_wide[TileAddrWidth-1:0];
    assign wrow = (Rows > 1) ? waddr_wide[TileAddrWidth+:RowWidth] : '0;
    assign rrow = (Rows > 1) ? raddr_wide[TileAddrWidth+:RowWidth] : '0;
    assign wdata_wide = (Cols * TileWidth)'(wdata_i);

    // The macros hold their output between reads, so the row select does too
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    assign rdata_o = rdata_wide[rrow_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write;
      logic read;

      assign write = we_i && (wrow == RowWidth'(r));
      assign read = re_i && (rrow == RowWidth'(r));

      // A one-port macro takes the write address, which kul_ram_sp makes the read address
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == 0) begin : g_256x128
          fakeram_256x128 u_ram (
            .clk    (clk_i),
            .ce_in  (read || write),
            .we_in  (write),
            .addr_in(tile_waddr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 1) begin : g_256x64
          fakeram_256x64 u_ram (
            .clk    (clk_i),
            .ce_in  (read || write),
            .we_in  (write),
            .addr_in(tile_waddr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 2) begin : g_128x64
          fakeram7_128x64 u_ram (
            .clk    (clk_i),
            .ce_in  (read || write),
            .we_in  (write),
            .addr_in(tile_waddr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 3) begin : g_256x32
          fakeram7_256x32 u_ram (
            .clk    (clk_i),
            .ce_in  (read || write),
            .we_in  (write),
            .addr_in(tile_waddr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 4) begin : g_64x256
          fakeram7_64x256 u_ram (
            .clk    (clk_i),
            .ce_in  (read || write),
            .we_in  (write),
            .addr_in(tile_waddr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 5) begin : g_512x8
          fakeram_512x8 u_ram (
            .clk    (clk_i),
            .ce_in  (read || write),
            .we_in  (write),
            .addr_in(tile_waddr),
            .wd_in  (wdata_wide[c*TileWidth+:TileWidth]),
            .rd_out (rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 6) begin : g_rf_128x64
          fakeregfile_128x64 u_ram (
            .wclk     (clk_i),
            .wen_in   (write),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read),
            .raddr_in (tile_raddr),
            .rdata_out(rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 7) begin : g_rf_64x64
          fakeregfile_64x64 u_ram (
            .wclk     (clk_i),
            .wen_in   (write),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read),
            .raddr_in (tile_raddr),
            .rdata_out(rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end else begin : g_rf_32x46
          fakeregfile_32x46 u_ram (
            .wclk     (clk_i),
            .wen_in   (write),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[c*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read),
            .raddr_in (tile_raddr),
            .rdata_out(rdata_wide[r][c*TileWidth+:TileWidth])
          );
        end
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Addresses are not checked at the first clock edge. When the core reset is already low
  // as a two-state simulation starts, the flops that drive them see no reset edge and keep
  // their power-up values until that edge.
  bit clocked;

  initial begin
    clocked = 1'b0;
  end

  always @(posedge clk_i) begin
    clocked <= 1'b1;
  end

  write_in_range : assert property (@(posedge clk_i) clocked && we_i |-> (32'(waddr_i) < Depth))
    else $error("kul_ram_1r1w: write address %0d out of range", waddr_i);
  read_in_range : assert property (@(posedge clk_i) clocked && re_i |-> (32'(raddr_i) < Depth))
    else $error("kul_ram_1r1w: read address %0d out of range", raddr_i);
`endif

endmodule
