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

// Each macro of the platform is a thin shell around the model of its kind
`define KUL_GATE_RAM_SP(name, depth, width, addr_width) \
  module name ( \
      input clk, \
      input ce_in, \
      input we_in, \
      input [addr_width-1:0] addr_in, \
      input [width-1:0] wd_in, \
      output [width-1:0] rd_out \
  ); \
    kul_gate_ram_sp #( \
        .Depth(depth), \
        .Width(width), \
        .AddrWidth(addr_width) \
    ) u_model ( \
        .clk(clk), \
        .ce_in(ce_in), \
        .we_in(we_in), \
        .addr_in(addr_in), \
        .wd_in(wd_in), \
        .rd_out(rd_out) \
    ); \
  endmodule

`define KUL_GATE_REGFILE(name, depth, width, addr_width) \
  module name ( \
      input wclk, \
      input wen_in, \
      input [addr_width-1:0] waddr_in, \
      input [width-1:0] wdata_in, \
      input [width-1:0] wmask_in, \
      input rclk, \
      input ren_in, \
      input [addr_width-1:0] raddr_in, \
      output [width-1:0] rdata_out \
  ); \
    kul_gate_regfile #( \
        .Depth(depth), \
        .Width(width), \
        .AddrWidth(addr_width) \
    ) u_model ( \
        .wclk(wclk), \
        .wen_in(wen_in), \
        .waddr_in(waddr_in), \
        .wdata_in(wdata_in), \
        .wmask_in(wmask_in), \
        .rclk(rclk), \
        .ren_in(ren_in), \
        .raddr_in(raddr_in), \
        .rdata_out(rdata_out) \
    ); \
  endmodule

`KUL_GATE_RAM_SP(fakeram_256x128, 256, 128, 8)
`KUL_GATE_RAM_SP(fakeram_256x64, 256, 64, 8)
`KUL_GATE_RAM_SP(fakeram7_128x64, 128, 64, 7)
`KUL_GATE_RAM_SP(fakeram7_256x32, 256, 32, 8)
`KUL_GATE_RAM_SP(fakeram7_64x256, 64, 256, 6)
`KUL_GATE_RAM_SP(fakeram_512x8, 512, 8, 9)
`KUL_GATE_REGFILE(fakeregfile_128x64, 128, 64, 7)
`KUL_GATE_REGFILE(fakeregfile_64x64, 64, 64, 6)
`KUL_GATE_REGFILE(fakeregfile_32x46, 32, 46, 5)
