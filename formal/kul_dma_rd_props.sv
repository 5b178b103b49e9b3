// kul_dma_rd at Outstanding bursts in flight, with free clients and an AXI subordinate
// that answers in order per ID, in any order across IDs and at any time. With
// FreeResponses the R channel is free instead, any beat on either ID at any time. Commands
// are narrowed to AddrWidth address bits and LenWidth length bits, and CheckBits data bits
// are compared.
module kul_dma_rd_props
  import kul_pkg::*;
#(
    parameter int unsigned Outstanding = 4,
    parameter int unsigned AddrWidth = 8,
    parameter int unsigned LenWidth = 5,
    parameter int unsigned CheckBits = 1,
    parameter bit CheckCommands = 1'b1,
  parameter bit FreeResponses = 1'b0,
    localparam int unsigned NumClients = 2,
    localparam int unsigned QueueWidth = $clog2(Outstanding + 1),
    localparam int unsigned BeatShift = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      active_i,
    input logic     [NumClients-1:0] cmd_valid_i,
    input dma_cmd_t                  cmd_i       [NumClients],
    input logic     [NumClients-1:0] data_ready_i,
    input logic     [NumClients-1:0] track_i,
    input logic                      ar_ready_i,
    input logic                      r_valid_i,
    input logic                      r_pick_i,
    input logic                      r_last_i,
    input beat_t                     r_data_i,
    input logic     [           1:0] r_resp_i
);

  function automatic cfg_t small_cfg();
    cfg_t cfg = EncCfg;
    cfg.rd_outstanding = Outstanding;
    return cfg;
  endfunction

  localparam cfg_t SmallCfg = small_cfg();

  dma_rd_req_t client_req[NumClients];
  dma_rd_rsp_t client_rsp[NumClients];
  axi_ax_t ar;
  logic ar_valid;
  axi_r_t r;
  logic r_valid;
  logic r_ready;
  logic error;

  for (genvar c = 0; c < NumClients; c++) begin : g_req
    assign client_req[c].cmd_valid = cmd_valid_i[c];
    assign client_req[c].cmd.addr = addr_t'({cmd_i[c].addr[AddrWidth-1:BeatShift], 4'h0});
    assign client_req[c].cmd.len = 8'(cmd_i[c].len[LenWidth-1:0]);
    assign client_req[c].data_ready = data_ready_i[c];
  end

  kul_dma_rd #(
      .Cfg(SmallCfg)
  ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_i),
      .client_req_i(client_req),
      .client_rsp_o(client_rsp),
      .ar_o        (ar),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (ar_ready_i),
      .r_i         (r),
      .r_valid_i   (r_valid),
      .r_ready_o   (r_ready),
      .error_o     (error)
  );

  kul_dma_rd_checker #(
      .CheckBits (CheckBits),
      .CountWidth   (LenWidth + 4),
      .CheckCommands(CheckCommands)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .client_req_i(client_req),
      .client_rsp_i(client_rsp),
      .ar_i        (ar),
      .ar_valid_i  (ar_valid),
      .ar_ready_i  (ar_ready_i),
      .r_i         (r),
      .r_valid_i   (r_valid),
      .r_ready_i   (r_ready),
      .track_i     (track_i)
  );

  // Subordinate: burst lengths queued per ID, head in entry 0
  logic [7:0] length_q[NumClients][Outstanding];
  logic [QueueWidth-1:0] queued_q[NumClients];
  logic [7:0] beat_q[NumClients];
  logic ar_fire;
  logic r_fire;

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire  = r_valid && r_ready;

  always_comb begin
    r = '0;
    r.id = r_pick_i ? ArIdReference : ArIdSource;
    r.data = r_data_i;
    r.resp = r_resp_i;
    r.last = FreeResponses ? r_last_i : (beat_q[r_pick_i] == length_q[r_pick_i][0]);
  end

  assign r_valid = r_valid_i && (FreeResponses || (queued_q[r_pick_i] != '0));

  for (genvar c = 0; c < NumClients; c++) begin : g_sub
    logic push;
    logic pop;

    assign push = ar_fire && (ar.id[0] == c[0]);
    assign pop  = r_fire && (r_pick_i == c[0]) && r.last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queued_q[c] <= '0;
        beat_q[c]   <= '0;
      end else begin
        queued_q[c] <= queued_q[c] + QueueWidth'(push) - QueueWidth'(pop);
        if (r_fire && (r_pick_i == c[0])) begin
          beat_q[c] <= r.last ? '0 : beat_q[c] + 8'd1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (pop) begin
        for (int i = 0; i < Outstanding - 1; i++) begin
          length_q[c][i] <= length_q[c][i+1];
        end
      end
      if (push) begin
        length_q[c][32'(queued_q[c])-32'(pop)] <= ar.len;
      end
    end
  end

  // Reset first
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // verilog_format: off
  subordinate_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (FreeResponses || (32'(queued_q[0]) + 32'(queued_q[1]) <= Outstanding)));
  all_in_flight : cover property (@(posedge clk_i) disable iff (!rst_ni)
      ((32'(queued_q[0]) + 32'(queued_q[1]) == Outstanding) && (queued_q[0] != '0) &&
      (queued_q[1] != '0)));
  tracked_after_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_check.g_client[1].tracking_q && (u_check.g_client[1].ahead_q == '0) &&
      client_rsp[1].data_valid && data_ready_i[1] && (queued_q[0] != '0)));
  // verilog_format: on

endmodule
