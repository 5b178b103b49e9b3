// Read side of the DMA. Each client's commands are split into bursts, the two clients
// share AR round-robin per burst, and each client gets its own ARID, so its data comes
// back in order. R beats are sorted into small per-client FIFOs by RID, and a per-client
// FIFO of issued bursts tells which beat ends a command.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_dma_rd
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter type dma_rd_req_t = kul_pkg::dma_rd_req_t,
  parameter type dma_rd_rsp_t = kul_pkg::dma_rd_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        active_i,
  input  dma_rd_req_t client_req_i[2],
  output dma_rd_rsp_t client_rsp_o[2],
  output axi_ax_t     ar_o,
  output logic        ar_valid_o,
  input  logic        ar_ready_i,
  input  axi_r_t      r_i,
  input  logic        r_valid_i,
  output logic        r_ready_o,
  output logic        error_o
);

  localparam int unsigned NumClients = 2;
  localparam int unsigned Outstanding = Cfg.rd_outstanding;
  localparam int unsigned OutWidth = $clog2(Outstanding + 1);
  localparam int unsigned DataDepth = 4;

  typedef struct packed {
    beat_t data;
    logic last;
    logic err;
  } rd_beat_t;

  logic [NumClients-1:0] burst_valid;
  logic [NumClients-1:0] burst_ready;
  addr_t burst_addr [NumClients];
  logic [7:0] burst_len [NumClients];
  logic [NumClients-1:0] track_ready;
  logic [NumClients-1:0] track_head;
  logic [NumClients-1:0] track_pop;
  logic [NumClients-1:0] track_valid;
  logic [NumClients-1:0] data_ready;
  logic [NumClients-1:0] data_push;
  logic [NumClients-1:0] burst_err_q;
  logic [NumClients-1:0] request;
  logic [NumClients-1:0] grant;
  logic ar_in_ready;
  logic ar_push;
  axi_ax_t ar_next;
  logic [OutWidth-1:0] outstanding_q;
  logic r_fire;
  logic r_end;
  logic r_err;
  logic r_client;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    localparam logic ClientId = c[0];
    rd_beat_t beat_in;
    rd_beat_t beat_out;
    logic beat_valid;

    kul_dma_bursts #(
      .Outstanding(Outstanding)
    ) u_bursts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_i),
      .cmd_valid_i     (client_req_i[c].cmd_valid),
      .cmd_ready_o     (client_rsp_o[c].cmd_ready),
      .cmd_i           (client_req_i[c].cmd),
      .burst_valid_o   (burst_valid[c]),
      .burst_grant_i   (burst_ready[c]),
      .burst_addr_o    (burst_addr[c]),
      .burst_len_o     (burst_len[c]),
      .track_ready_o   (track_ready[c]),
      .complete_i      (track_pop[c]),
      .complete_valid_o(track_valid[c]),
      .complete_last_o (track_head[c])
    );

    // Returned beats
    assign beat_in.data = r_i.data;
    assign beat_in.last = r_i.last && track_head[c];
    assign beat_in.err = r_err;

    kul_fifo #(
      .data_t(rd_beat_t),
      .Depth (DataDepth)
    ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (data_push[c]),
      .in_ready_o (data_ready[c]),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(client_req_i[c].data_ready),
      .out_data_o (beat_out),
      .count_o    ()
    );

    assign client_rsp_o[c].data_valid = beat_valid;
    assign client_rsp_o[c].data = beat_out.data;
    assign client_rsp_o[c].data_last = beat_out.last;
    assign client_rsp_o[c].data_err = beat_out.err;

    assign request[c] = burst_valid[c] && track_ready[c];
    assign burst_ready[c] = grant[c];
    assign data_push[c] = r_fire && (r_client == ClientId);
    assign track_pop[c] = data_push[c] && r_i.last;
  end

  // Round-robin arbitration per burst
  kul_dma_arb #(
    .Id0(ArIdSource),
    .Id1(ArIdReference)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (ar_in_ready && (32'(outstanding_q) < Outstanding)),
    .request_i   (request),
    .burst_addr_i(burst_addr),
    .burst_len_i (burst_len),
    .grant_o     (grant),
    .ax_o        (ar_next)
  );

  assign ar_push = |grant;

  kul_fifo #(
    .data_t(axi_ax_t),
    .Depth (2)
  ) u_ar_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (ar_push),
    .in_ready_o (ar_in_ready),
    .in_data_i  (ar_next),
    .out_valid_o(ar_valid_o),
    .out_ready_i(ar_ready_i),
    .out_data_o (ar_o),
    .count_o    ()
  );

  // R acceptance and error marking
  assign r_ready_o = active_i && (&data_ready);
  assign r_fire = r_valid_i && r_ready_o;
  assign r_client = (r_i.id == ArIdReference);
  assign r_err = (r_i.resp != AxiRespOkay) || burst_err_q[r_client];
  assign r_end = r_fire && r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_err_q <= '0;
      outstanding_q <= '0;
      error_o <= 1'b0;
    end else begin
      if (r_fire) begin
        burst_err_q[r_client] <= r_err && !r_i.last;
      end
      outstanding_q <= outstanding_q + OutWidth'(ar_push) - OutWidth'(r_end);
      error_o <= r_end && r_err;
    end
  end

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o))
    else $error("kul_dma_rd: AR changed under backpressure");
  r_known_id : assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> (r_i.id == ArIdSource) || (r_i.id == ArIdReference))
    else $error("kul_dma_rd: R beat with an unknown ID");
  r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_push & ~track_valid) == '0)
    else $error("kul_dma_rd: R beat for an ID with no read outstanding");
  outstanding_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_q) <= Outstanding)
    else $error("kul_dma_rd: too many reads outstanding");
`endif
// verilog_format: on

endmodule
