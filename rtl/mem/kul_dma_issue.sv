// Burst issue of one DMA side. Each client's commands are split into bursts, the two
// clients take turns per burst onto one address channel, and the bursts in flight are
// counted against the side's limit. The read and write sides add their own conditions
// through room_i and enable_i, and retire a burst with retire_i.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_dma_issue
  import kul_pkg::*;
#(
  parameter int unsigned Outstanding = 32,
  parameter logic [AxiIdWidth-1:0] Id0 = '0,
  parameter logic [AxiIdWidth-1:0] Id1 = '0
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              active_i,
  input  logic     [   1:0] cmd_valid_i,
  output logic     [   1:0] cmd_ready_o,
  input  dma_cmd_t          cmd_i           [2],
  input  logic     [   1:0] room_i,
  input  logic              enable_i,
  output logic     [   1:0] grant_o,
  output logic     [   7:0] burst_len_o     [2],
  input  logic     [   1:0] complete_i,
  output logic     [   1:0] complete_valid_o,
  output logic     [   1:0] complete_last_o,
  input  logic              retire_i,
  output axi_ax_t           ax_o,
  output logic              ax_valid_o,
  input  logic              ax_ready_i
);

  localparam int unsigned NumClients = 2;
  localparam int unsigned OutWidth = $clog2(Outstanding + 1);

  logic [NumClients-1:0] burst_valid;
  addr_t burst_addr [NumClients];
  logic [NumClients-1:0] track_ready;
  logic [NumClients-1:0] request;
  logic ax_in_ready;
  logic ax_push;
  axi_ax_t ax_next;
  logic [OutWidth-1:0] outstanding_q;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    kul_dma_bursts #(
      .Outstanding(Outstanding)
    ) u_bursts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_i),
      .cmd_valid_i     (cmd_valid_i[c]),
      .cmd_ready_o     (cmd_ready_o[c]),
      .cmd_i           (cmd_i[c]),
      .burst_valid_o   (burst_valid[c]),
      .burst_grant_i   (grant_o[c]),
      .burst_addr_o    (burst_addr[c]),
      .burst_len_o     (burst_len_o[c]),
      .track_ready_o   (track_ready[c]),
      .complete_i      (complete_i[c]),
      .complete_valid_o(complete_valid_o[c]),
      .complete_last_o (complete_last_o[c])
    );

    assign request[c] = burst_valid[c] && track_ready[c] && room_i[c];
  end

  // Round-robin arbitration per burst
  kul_dma_arb #(
    .Id0(Id0),
    .Id1(Id1)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (ax_in_ready && enable_i && (32'(outstanding_q) < Outstanding)),
    .request_i   (request),
    .burst_addr_i(burst_addr),
    .burst_len_i (burst_len_o),
    .grant_o     (grant_o),
    .ax_o        (ax_next)
  );

  assign ax_push = |grant_o;

  kul_fifo #(
    .data_t(axi_ax_t),
    .Depth (2)
  ) u_ax_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (ax_push),
    .in_ready_o (ax_in_ready),
    .in_data_i  (ax_next),
    .out_valid_o(ax_valid_o),
    .out_ready_i(ax_ready_i),
    .out_data_o (ax_o),
    .count_o    ()
  );

  // Bursts in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutWidth'(ax_push) - OutWidth'(retire_i);
    end
  end

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  ax_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ax_valid_o && !ax_ready_i |=> ax_valid_o && $stable(ax_o))
    else $error("kul_dma_issue: address changed under backpressure");
  outstanding_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_q) <= Outstanding)
    else $error("kul_dma_issue: too many bursts outstanding");
`endif
// verilog_format: on

endmodule
