// Behavioral models of the ASAP7 fakeram and fakeregfile macros for netlist simulation.
// Contents and read data start unknown, or at 0 with KUL_GATE_INIT, and the read data
// holds between reads.

module kul_gate_ram_sp #(
    parameter Depth = 64,
    parameter Width = 32,
    parameter AddrWidth = 6
) (
    input                      clk,
    input                      ce_in,
    input                      we_in,
    input      [AddrWidth-1:0] addr_in,
    input      [    Width-1:0] wd_in,
    output reg [    Width-1:0] rd_out
);

  reg [Width-1:0] mem[0:Depth-1];

`ifdef KUL_GATE_INIT
  integer i;
  initial begin
    rd_out = {Width{1'b0}};
    for (i = 0; i < Depth; i = i + 1) mem[i] = {Width{1'b0}};
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// A read of the address written in the same cycle returns the old data
module kul_gate_regfile #(
    parameter Depth = 64,
    parameter Width = 64,
    parameter AddrWidth = 6
) (
    input                      wclk,
    input                      wen_in,
    input      [AddrWidth-1:0] waddr_in,
    input      [    Width-1:0] wdata_in,
    input      [    Width-1:0] wmask_in,
    input                      rclk,
    input                      ren_in,
    input      [AddrWidth-1:0] raddr_in,
    output reg [    Width-1:0] rdata_out
);

  reg [Width-1:0] mem[0:Depth-1];

`ifdef KUL_GATE_INIT
  integer i;
  initial begin
    rdata_out = {Width{1'b0}};
    for (i = 0; i < Depth; i = i + 1) mem[i] = {Width{1'b0}};
  end
`endif

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);

  kul_gate_ram_sp #(
      .Depth    (256),
      .Width    (128),
      .AddrWidth(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  kul_gate_ram_sp #(
      .Depth    (256),
      .Width    (64),
      .AddrWidth(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  kul_gate_ram_sp #(
      .Depth    (128),
      .Width    (64),
      .AddrWidth(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);

  kul_gate_ram_sp #(
      .Depth    (256),
      .Width    (32),
      .AddrWidth(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  kul_gate_ram_sp #(
      .Depth    (64),
      .Width    (256),
      .AddrWidth(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_512x8 (
    input        clk,
    input        ce_in,
    input        we_in,
    input  [8:0] addr_in,
    input  [7:0] wd_in,
    output [7:0] rd_out
);

  kul_gate_ram_sp #(
      .Depth    (512),
      .Width    (8),
      .AddrWidth(9)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);

  kul_gate_regfile #(
      .Depth    (128),
      .Width    (64),
      .AddrWidth(7)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  kul_gate_regfile #(
      .Depth    (64),
      .Width    (64),
      .AddrWidth(6)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);

  kul_gate_regfile #(
      .Depth    (32),
      .Width    (46),
      .AddrWidth(5)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
