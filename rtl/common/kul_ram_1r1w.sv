// Two-port RAM wrapper, one read and one write port, one cycle read latency
module kul_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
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

`ifndef SYNTHESIS
  write_in_range : assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
    else $error("kul_ram_1r1w: write address %0d out of range", waddr_i);
  read_in_range : assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
    else $error("kul_ram_1r1w: read address %0d out of range", raddr_i);
`endif

endmodule
