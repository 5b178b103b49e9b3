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
  localparam int unsigned DataDepth = 4;

  typedef struct packed {
    beat_t data;
    logic last;
    logic err;
  } rd_beat_t;

  logic [NumClients-1:0] cmd_valid;
  logic [NumClients-1:0] cmd_ready;
  dma_cmd_t cmd [NumClients];
  logic [NumClients-1:0] track_head;
  logic [NumClients-1:0] track_pop;
  logic [NumClients-1:0] track_valid;
  logic [NumClients-1:0] data_ready;
  logic [NumClients-1:0] data_push;
  logic [NumClients-1:0] burst_err_q;
  logic r_fire;
  logic r_end;
  logic r_err;
  logic r_client;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    localparam logic ClientId = c[0];
    rd_beat_t beat_in;
    rd_beat_t beat_out;
    logic beat_valid;

    assign cmd_valid[c] = client_req_i[c].cmd_valid;
    assign cmd[c] = client_req_i[c].cmd;
    assign client_rsp_o[c].cmd_ready = cmd_ready[c];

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

    assign data_push[c] = r_fire && (r_client == ClientId);
    assign track_pop[c] = data_push[c] && r_i.last;
  end

  // Bursts onto AR, each client on its own ID
  kul_dma_issue #(
    .Outstanding(Outstanding),
    .Id0        (ArIdSource),
    .Id1        (ArIdReference)
  ) u_issue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_i        (active_i),
    .cmd_valid_i     (cmd_valid),
    .cmd_ready_o     (cmd_ready),
    .cmd_i           (cmd),
    .room_i          ('1),
    .enable_i        (1'b1),
    .grant_o         (),
    .burst_len_o     (),
    .complete_i      (track_pop),
    .complete_valid_o(track_valid),
    .complete_last_o (track_head),
    .retire_i        (r_end),
    .ax_o            (ar_o),
    .ax_valid_o      (ar_valid_o),
    .ax_ready_i      (ar_ready_i)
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
      error_o <= 1'b0;
    end else begin
      if (r_fire) begin
        burst_err_q[r_client] <= r_err && !r_i.last;
      end
      error_o <= r_end && r_err;
    end
  end

// verilog_format: off
`ifndef SYNTHESIS
  r_known_id : assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> (r_i.id == ArIdSource) || (r_i.id == ArIdReference))
    else $error("kul_dma_rd: R beat with an unknown ID");
  r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_push & ~track_valid) == '0)
    else $error("kul_dma_rd: R beat for an ID with no read outstanding");
`endif
// verilog_format: on

endmodule
