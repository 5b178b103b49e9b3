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

`ifndef SYNTHESIS
  address_in_range : assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
    else $error("kul_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
