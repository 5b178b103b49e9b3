// Round-robin grant of the two DMA clients' bursts onto one AR or AW channel
module kul_dma_arb
  import kul_pkg::*;
#(
  parameter logic [AxiIdWidth-1:0] Id0 = '0,
  parameter logic [AxiIdWidth-1:0] Id1 = '0
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          enable_i,
  input  logic    [1:0] request_i,
  input  addr_t         burst_addr_i[2],
  input  logic    [7:0] burst_len_i [2],
  output logic    [1:0] grant_o,
  output axi_ax_t       ax_o
);

  localparam logic [3:0] AxiCacheBufferable = 4'b0011;

  logic priority_q;

  always_comb begin
    grant_o = '0;
    if (enable_i) begin
      if (request_i[priority_q]) begin
        grant_o[priority_q] = 1'b1;
      end else if (request_i[!priority_q]) begin
        grant_o[!priority_q] = 1'b1;
      end
    end
  end

  always_comb begin
    ax_o = '0;
    ax_o.id = grant_o[1] ? Id1 : Id0;
    ax_o.addr = grant_o[1] ? burst_addr_i[1] : burst_addr_i[0];
    ax_o.len = grant_o[1] ? burst_len_i[1] : burst_len_i[0];
    ax_o.size = 3'($clog2(AxiDataWidth / 8));
    ax_o.burst = AxiBurstIncr;
    ax_o.cache = AxiCacheBufferable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= 1'b0;
    end else if (grant_o != '0) begin
      priority_q <= !grant_o[1];
    end
  end

// verilog_format: off
`ifndef SYNTHESIS
  grant_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(grant_o))
    else $error("kul_dma_arb: more than one grant");
`endif
// verilog_format: on

endmodule
