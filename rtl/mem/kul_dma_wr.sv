// Write side of the DMA. Client beats are buffered per client, and a burst is granted
// AW only when all of its beats are buffered, so W never waits on a client and one slow
// client cannot stall the other's data. W follows AW order through a small order queue.
// B responses are matched per AWID and folded into one response per command.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_dma_wr
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter type dma_wr_req_t = kul_pkg::dma_wr_req_t,
  parameter type dma_wr_rsp_t = kul_pkg::dma_wr_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        active_i,
  input  dma_wr_req_t client_req_i[2],
  output dma_wr_rsp_t client_rsp_o[2],
  output axi_ax_t     aw_o,
  output logic        aw_valid_o,
  input  logic        aw_ready_i,
  output axi_w_t      w_o,
  output logic        w_valid_o,
  input  logic        w_ready_i,
  input  axi_b_t      b_i,
  input  logic        b_valid_i,
  output logic        b_ready_o,
  output logic        error_o
);

  localparam int unsigned NumClients = 2;
  localparam int unsigned Outstanding = Cfg.wr_outstanding;
  localparam int unsigned OutWidth = $clog2(Outstanding + 1);
  localparam int unsigned DataDepth = 16;
  localparam int unsigned FillWidth = $clog2(DataDepth + 1);

  typedef logic [FillWidth-1:0] fill_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
  } wr_beat_t;

  typedef struct packed {
    logic client;
    logic [3:0] len;
  } w_order_t;

  logic [NumClients-1:0] burst_valid;
  addr_t burst_addr [NumClients];
  logic [7:0] burst_len [NumClients];
  logic [NumClients-1:0] track_ready;
  logic [NumClients-1:0] track_head;
  logic [NumClients-1:0] track_pop;
  logic [NumClients-1:0] track_valid;
  logic [NumClients-1:0] data_valid;
  logic [NumClients-1:0] resp_ready;
  logic [NumClients-1:0] resp_push;
  logic [NumClients-1:0] data_pop;
  logic [NumClients-1:0] err_acc_q;
  logic [NumClients-1:0] request;
  logic [NumClients-1:0] grant;
  wr_beat_t data_head [NumClients];
  fill_t level [NumClients];
  fill_t reserved_q [NumClients];
  logic aw_in_ready;
  logic order_in_ready;
  logic order_valid;
  w_order_t order_next;
  w_order_t order_head;
  logic w_in_ready;
  logic w_push;
  axi_w_t w_next;
  logic [3:0] beat_q;
  logic aw_push;
  axi_ax_t aw_next;
  logic [OutWidth-1:0] outstanding_q;
  logic b_fire;
  logic b_client;
  logic b_err;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    localparam logic ClientId = c[0];
    logic data_in_ready;
    logic resp_valid;
    logic resp_err;
    wr_beat_t beat_in;
    fill_t burst_beats;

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
      .burst_grant_i   (grant[c]),
      .burst_addr_o    (burst_addr[c]),
      .burst_len_o     (burst_len[c]),
      .track_ready_o   (track_ready[c]),
      .complete_i      (track_pop[c]),
      .complete_valid_o(track_valid[c]),
      .complete_last_o (track_head[c])
    );

    // Beat buffer
    assign beat_in.data = client_req_i[c].data;
    assign beat_in.strb = client_req_i[c].strb;

    kul_fifo #(
      .data_t(wr_beat_t),
      .Depth (DataDepth)
    ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (client_req_i[c].data_valid && active_i),
      .in_ready_o (data_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(data_valid[c]),
      .out_ready_i(data_pop[c]),
      .out_data_o (data_head[c]),
      .count_o    (level[c])
    );

    // Beats already promised to granted bursts
    assign burst_beats = fill_t'(burst_len[c]) + fill_t'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[c] <= '0;
      end else begin
        reserved_q[c] <= reserved_q[c] + (grant[c] ? burst_beats : '0) - fill_t'(data_pop[c]);
      end
    end

    assign request[c] = burst_valid[c] && track_ready[c] && (level[c] - reserved_q[c] >= burst_beats);

    // Command responses
    kul_fifo #(
      .data_t(logic),
      .Depth (2)
    ) u_resp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (resp_push[c]),
      .in_ready_o (resp_ready[c]),
      .in_data_i  (b_err),
      .out_valid_o(resp_valid),
      .out_ready_i(client_req_i[c].resp_ready),
      .out_data_o (resp_err),
      .count_o    ()
    );

    assign client_rsp_o[c].data_ready = data_in_ready && active_i;
    assign client_rsp_o[c].resp_valid = resp_valid;
    assign client_rsp_o[c].resp_err = resp_err;

    assign data_pop[c] = w_push && (order_head.client == ClientId);
    assign track_pop[c] = b_fire && (b_client == ClientId);
    assign resp_push[c] = track_pop[c] && track_head[c];
  end

  // Round-robin arbitration per burst
  kul_dma_arb #(
    .Id0(AwIdRecon),
    .Id1(AwIdBitstream)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (aw_in_ready && order_in_ready && (32'(outstanding_q) < Outstanding)),
    .request_i   (request),
    .burst_addr_i(burst_addr),
    .burst_len_i (burst_len),
    .grant_o     (grant),
    .ax_o        (aw_next)
  );

  assign aw_push = |grant;

  assign order_next.client = grant[1];
  assign order_next.len = grant[1] ? burst_len[1][3:0] : burst_len[0][3:0];

  kul_fifo #(
    .data_t(axi_ax_t),
    .Depth (2)
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (aw_push),
    .in_ready_o (aw_in_ready),
    .in_data_i  (aw_next),
    .out_valid_o(aw_valid_o),
    .out_ready_i(aw_ready_i),
    .out_data_o (aw_o),
    .count_o    ()
  );

  // W in AW order
  kul_fifo #(
    .data_t(w_order_t),
    .Depth (Outstanding)
  ) u_order_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (aw_push),
    .in_ready_o (order_in_ready),
    .in_data_i  (order_next),
    .out_valid_o(order_valid),
    .out_ready_i(w_push && w_next.last),
    .out_data_o (order_head),
    .count_o    ()
  );

  assign w_push = order_valid && w_in_ready;
  assign w_next.data = data_head[order_head.client].data;
  assign w_next.strb = data_head[order_head.client].strb;
  assign w_next.last = (beat_q == order_head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_push) begin
      beat_q <= w_next.last ? '0 : beat_q + 4'd1;
    end
  end

  kul_fifo #(
    .data_t(axi_w_t),
    .Depth (2)
  ) u_w_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (w_push),
    .in_ready_o (w_in_ready),
    .in_data_i  (w_next),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (w_o),
    .count_o    ()
  );

  // B acceptance and error folding
  assign b_ready_o = active_i && (&resp_ready);
  assign b_fire = b_valid_i && b_ready_o;
  assign b_client = (b_i.id == AwIdBitstream);
  assign b_err = (b_i.resp != AxiRespOkay) || err_acc_q[b_client];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q <= '0;
      outstanding_q <= '0;
      error_o <= 1'b0;
    end else begin
      if (b_fire) begin
        err_acc_q[b_client] <= b_err && !track_head[b_client];
      end
      outstanding_q <= outstanding_q + OutWidth'(aw_push) - OutWidth'(b_fire);
      error_o <= b_fire && (b_i.resp != AxiRespOkay);
    end
  end

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  logic reserved_ok;
  assign reserved_ok = (reserved_q[0] <= level[0]) && (reserved_q[1] <= level[1]);

  reserve_covered : assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserved_ok)
    else $error("kul_dma_wr: more beats reserved than buffered");
  aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_o))
    else $error("kul_dma_wr: AW changed under backpressure");
  w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o))
    else $error("kul_dma_wr: W changed under backpressure");
  b_known_id : assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> (b_i.id == AwIdRecon) || (b_i.id == AwIdBitstream))
    else $error("kul_dma_wr: B with an unknown ID");
  b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (track_pop & ~track_valid) == '0)
    else $error("kul_dma_wr: B for an ID with no write outstanding");
  w_buffered : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_pop & ~data_valid) == '0)
    else $error("kul_dma_wr: W beat sent before the client gave it");
  outstanding_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_q) <= Outstanding)
    else $error("kul_dma_wr: too many writes outstanding");
`endif
// verilog_format: on

endmodule
