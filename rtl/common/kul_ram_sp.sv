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
    kul_ram_1r1w #(
      .Depth  (Depth),
      .Width  (Width),
      .OnePort(1'b1)
    ) u_macros (
      .clk_i  (clk_i),
      .we_i   (req_i && we_i),
      .waddr_i(addr_i),
      .wdata_i(wdata_i),
      .re_i   (req_i && !we_i),
      .raddr_i(addr_i),
      .rdata_o(rdata_o)
    );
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

  address_in_range : assert property (@(posedge clk_i) clocked && req_i |-> (32'(addr_i) < Depth))
    else $error("kul_ram_sp: address %0d out of range", addr_i);
`endif

endmodule
