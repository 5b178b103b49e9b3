// kul_dma at two reads and two writes outstanding, with free clients and an AXI
// subordinate model that answers in order per ID, in any order across IDs and at any time.
// R data carries the beat address. A proof can keep one side's clients idle and narrow the
// commands to AddrWidth address bits and LenWidth length bits.
module kul_dma_props
  import kul_pkg::*;
#(
  parameter bit ReadTraffic = 1'b1,
  parameter bit WriteTraffic = 1'b1,
  parameter int unsigned AddrWidth = AxiAddrWidth,
  parameter int unsigned LenWidth = 8,
  localparam int unsigned CheckWidth = (AddrWidth < AxiAddrWidth) ? AddrWidth + 1 : AxiAddrWidth,
  localparam int unsigned NumClients = 2,
  localparam int unsigned CountWidth = LenWidth + 4,
  localparam int unsigned BeatShift = 4
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  // Read clients
  input logic [NumClients-1:0] rd_cmd_valid_i,
  input dma_cmd_t              rd_cmd_i      [NumClients],
  input logic [NumClients-1:0] rd_data_ready_i,
  input logic [NumClients-1:0] track_rd_i,
  // Write clients
  input logic [NumClients-1:0] wr_cmd_valid_i,
  input dma_cmd_t              wr_cmd_i      [NumClients],
  input logic [NumClients-1:0] wr_data_valid_i,
  input beat_t                 wr_data_i,
  input logic [NumClients-1:0] wr_resp_ready_i,
  input logic [NumClients-1:0] track_wr_i,
  // AXI subordinate choices
  input logic                  ar_ready_i,
  input logic                  r_valid_i,
  input logic                  r_pick_i,
  input logic [1:0]            r_resp_i,
  input logic                  aw_ready_i,
  input logic                  w_ready_i,
  input logic                  b_valid_i,
  input logic                  b_pick_i,
  input logic [1:0]            b_resp_i
);

  localparam int unsigned Outstanding = 2;

  function automatic cfg_t small_cfg();
    cfg_t cfg = EncCfg;
    cfg.rd_outstanding = Outstanding;
    cfg.wr_outstanding = Outstanding;
    return cfg;
  endfunction

  localparam cfg_t SmallCfg = small_cfg();

  typedef logic [CountWidth-1:0] count_t;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  dma_rd_req_t rd_req [NumClients];
  dma_rd_rsp_t rd_rsp [NumClients];
  dma_wr_req_t wr_req [NumClients];
  dma_wr_rsp_t wr_rsp [NumClients];
  logic error;

  dma_cmd_t rd_cmd [NumClients];
  dma_cmd_t wr_cmd [NumClients];

  for (genvar c = 0; c < NumClients; c++) begin : g_req
    assign rd_cmd[c].addr = addr_t'(rd_cmd_i[c].addr[AddrWidth-1:0]);
    assign rd_cmd[c].len = 8'(rd_cmd_i[c].len[LenWidth-1:0]);
    assign wr_cmd[c].addr = addr_t'(wr_cmd_i[c].addr[AddrWidth-1:0]);
    assign wr_cmd[c].len = 8'(wr_cmd_i[c].len[LenWidth-1:0]);
    assign rd_req[c].cmd_valid = ReadTraffic && rd_cmd_valid_i[c];
    assign rd_req[c].cmd = rd_cmd[c];
    assign rd_req[c].data_ready = rd_data_ready_i[c];
    assign wr_req[c].cmd_valid = WriteTraffic && wr_cmd_valid_i[c];
    assign wr_req[c].cmd = wr_cmd[c];
    assign wr_req[c].data_valid = wr_data_valid_i[c];
    assign wr_req[c].data = wr_data_i;
    assign wr_req[c].strb = '1;
    assign wr_req[c].data_last = 1'b0;
    assign wr_req[c].resp_ready = wr_resp_ready_i[c];
  end

  kul_dma #(
    .Cfg(SmallCfg)
  ) u_dma (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .axi_req_o(axi_req),
    .axi_rsp_i(axi_rsp),
    .src_req_i(rd_req[0]),
    .src_rsp_o(rd_rsp[0]),
    .ref_req_i(rd_req[1]),
    .ref_rsp_o(rd_rsp[1]),
    .rec_req_i(wr_req[0]),
    .rec_rsp_o(wr_rsp[0]),
    .bs_req_i (wr_req[1]),
    .bs_rsp_o (wr_rsp[1]),
    .error_o  (error)
  );

  // Subordinate: a queue of bursts per ID on each side
  addr_t ar_addr_q [NumClients][Outstanding];
  logic [7:0] ar_len_q [NumClients][Outstanding];
  logic [1:0] ar_count_q [NumClients];
  logic [7:0] r_beat_q [NumClients];
  logic [7:0] aw_len_q [NumClients][Outstanding];
  logic [1:0] aw_count_q [NumClients];
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic b_fire;
  logic ar_client;
  logic aw_client;

  assign ar_fire = axi_req.ar_valid && axi_rsp.ar_ready;
  assign r_fire = axi_rsp.r_valid && axi_req.r_ready;
  assign aw_fire = axi_req.aw_valid && axi_rsp.aw_ready;
  assign b_fire = axi_rsp.b_valid && axi_req.b_ready;
  assign ar_client = axi_req.ar.id[0];
  assign aw_client = axi_req.aw.id[0];

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r_valid = r_valid_i && (ar_count_q[r_pick_i] != '0);
    axi_rsp.r.id = AxiIdWidth'(r_pick_i);
    axi_rsp.r.data = beat_t'(ar_addr_q[r_pick_i][0] + addr_t'({r_beat_q[r_pick_i], 4'h0}));
    axi_rsp.r.resp = r_resp_i;
    axi_rsp.r.last = (r_beat_q[r_pick_i] == ar_len_q[r_pick_i][0]);
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready = w_ready_i;
    axi_rsp.b_valid = b_valid_i && (aw_count_q[b_pick_i] != '0);
    axi_rsp.b.id = AxiIdWidth'(b_pick_i);
    axi_rsp.b.resp = b_resp_i;
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_sub
    logic ar_push;
    logic r_pop;
    logic aw_push;
    logic b_pop;

    assign ar_push = ar_fire && (ar_client == c[0]);
    assign r_pop = r_fire && (r_pick_i == c[0]) && axi_rsp.r.last;
    assign aw_push = aw_fire && (aw_client == c[0]);
    assign b_pop = b_fire && (b_pick_i == c[0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_count_q[c] <= '0;
        r_beat_q[c] <= '0;
        aw_count_q[c] <= '0;
      end else begin
        ar_count_q[c] <= ar_count_q[c] + 2'(ar_push) - 2'(r_pop);
        if (r_fire && (r_pick_i == c[0])) begin
          r_beat_q[c] <= axi_rsp.r.last ? '0 : r_beat_q[c] + 8'd1;
        end
        aw_count_q[c] <= aw_count_q[c] + 2'(aw_push) - 2'(b_pop);
      end
    end

    // Head in entry 0
    always_ff @(posedge clk_i) begin
      if (r_pop) begin
        ar_addr_q[c][0] <= ar_addr_q[c][1];
        ar_len_q[c][0] <= ar_len_q[c][1];
      end
      if (ar_push) begin
        ar_addr_q[c][32'(ar_count_q[c]) - 32'(r_pop)] <= axi_req.ar.addr;
        ar_len_q[c][32'(ar_count_q[c]) - 32'(r_pop)] <= axi_req.ar.len;
      end
      if (b_pop) begin
        aw_len_q[c][0] <= aw_len_q[c][1];
      end
      if (aw_push) begin
        aw_len_q[c][32'(aw_count_q[c])-32'(b_pop)] <= axi_req.aw.len;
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

  // Verible splits labelled assertions, so they keep their own layout
  if (ReadTraffic) begin : g_rd
    for (genvar c = 0; c < NumClients; c++) begin : g_client
      logic cmd_fire;
      logic beat_fire;
      count_t cmd_beats;
      count_t owed_q;
      logic tracking_q;
      count_t ahead_q;
      count_t pos_q;
      addr_t addr_q;
      logic [7:0] len_q;

      assign cmd_fire = rd_req[c].cmd_valid && rd_rsp[c].cmd_ready;
      assign beat_fire = rd_rsp[c].data_valid && rd_data_ready_i[c];
      assign cmd_beats = count_t'(rd_cmd[c].len) + count_t'(1);

      // verilog_format: off
      cmd_aligned : assume property (@(posedge clk_i) disable iff (!rst_ni)
          (!rd_cmd_valid_i[c] || (rd_cmd[c].addr[BeatShift-1:0] == '0)));
      // verilog_format: on

      // Beats owed to the client
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          owed_q <= '0;
        end else begin
          owed_q <= owed_q + (cmd_fire ? cmd_beats : '0) - count_t'(beat_fire);
        end
      end

      // Tracked command: beats still ahead of it, then its own beats
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tracking_q <= 1'b0;
          ahead_q <= '0;
          pos_q <= '0;
        end else if (cmd_fire && track_rd_i[c] && !tracking_q) begin
          tracking_q <= 1'b1;
          ahead_q <= owed_q - count_t'(beat_fire);
          pos_q <= '0;
        end else if (tracking_q && beat_fire) begin
          if (ahead_q != '0) begin
            ahead_q <= ahead_q - count_t'(1);
          end else if (pos_q == count_t'(len_q)) begin
            tracking_q <= 1'b0;
          end else begin
            pos_q <= pos_q + count_t'(1);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (cmd_fire && track_rd_i[c] && !tracking_q) begin
          addr_q <= rd_cmd[c].addr;
          len_q <= rd_cmd[c].len;
        end
      end

      // Every beat belongs to a command, and the tracked command's beats come after the
      // beats owed before it, from consecutive addresses, with last on beat len + 1 only
      // verilog_format: off
      beat_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!rd_rsp[c].data_valid || (owed_q != '0)));
      end_before_tracked : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(tracking_q && (ahead_q == count_t'(1)) && rd_rsp[c].data_valid) ||
          rd_rsp[c].data_last));
      last_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(tracking_q && (ahead_q == '0) && rd_rsp[c].data_valid) ||
          (rd_rsp[c].data_last == (pos_q == count_t'(len_q)))));
      data_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(tracking_q && (ahead_q == '0) && rd_rsp[c].data_valid) ||
          (rd_rsp[c].data[CheckWidth-1:0] == CheckWidth'(addr_q + addr_t'({pos_q, 4'h0})))));
      // verilog_format: on
    end

    // Each splitter against its commands
    for (genvar c = 0; c < NumClients; c++) begin : g_split
      kul_dma_split_checker u_check (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cmd_valid_i  (u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.cmd_valid_i),
        .cmd_ready_i  (u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.cmd_ready_o),
        .cmd_i        (u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.cmd_i),
        .burst_valid_i(u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.burst_valid_o),
        .burst_ready_i(u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.burst_ready_i),
        .burst_addr_i (u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.burst_addr_o),
        .burst_len_i  (u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.burst_len_o),
        .burst_last_i (u_dma.u_rd.u_issue.g_client[c].u_bursts.u_split.burst_last_o)
      );
    end

    // verilog_format: off
    ar_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!axi_req.ar_valid || ((axi_req.ar.len < 8'd16) && (axi_req.ar.size == 3'd4) &&
        (axi_req.ar.burst == AxiBurstIncr) && (axi_req.ar.id[AxiIdWidth-1:1] == '0) &&
        (9'(axi_req.ar.addr[11:BeatShift]) + 9'(axi_req.ar.len) < 9'd256))));
    ar_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (32'(ar_count_q[0]) + 32'(ar_count_q[1]) <= Outstanding));
    tracked_read_done : cover property (@(posedge clk_i) disable iff (!rst_ni)
        (g_client[1].tracking_q && (g_client[1].ahead_q == '0) && (g_client[1].len_q != '0) &&
        rd_rsp[1].data_valid && rd_rsp[1].data_last && rd_data_ready_i[1]));
    // verilog_format: on
  end

  if (WriteTraffic) begin : g_wr
    for (genvar c = 0; c < NumClients; c++) begin : g_client
      logic cmd_fire;
      logic beat_fire;
      logic resp_fire;
      logic b_here;
      count_t cmd_beats;
      count_t b_beats;
      count_t beats_due_q;
      count_t cmds_q;
      count_t unacked_q;
      logic tracking_q;
      count_t ahead_q;
      count_t remaining_q;

      assign cmd_fire = wr_req[c].cmd_valid && wr_rsp[c].cmd_ready;
      assign beat_fire = wr_data_valid_i[c] && wr_rsp[c].data_ready;
      assign resp_fire = wr_rsp[c].resp_valid && wr_resp_ready_i[c];
      assign b_here = b_fire && (b_pick_i == c[0]);
      assign cmd_beats = count_t'(wr_cmd[c].len) + count_t'(1);
      assign b_beats = count_t'(aw_len_q[c][0]) + count_t'(1);

      // The client gives the beats of its accepted commands and no more
      // verilog_format: off
      cmd_aligned : assume property (@(posedge clk_i) disable iff (!rst_ni)
          (!wr_cmd_valid_i[c] || (wr_cmd[c].addr[BeatShift-1:0] == '0)));
      beats_given : assume property (@(posedge clk_i) disable iff (!rst_ni)
          (!wr_data_valid_i[c] || (beats_due_q != '0)));
      // verilog_format: on

      // Beats still to give, commands without a response, beats without a B
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          beats_due_q <= '0;
          cmds_q <= '0;
          unacked_q <= '0;
        end else begin
          beats_due_q <= beats_due_q + (cmd_fire ? cmd_beats : '0) - count_t'(beat_fire);
          cmds_q <= cmds_q + count_t'(cmd_fire) - count_t'(resp_fire);
          unacked_q <= unacked_q + (cmd_fire ? cmd_beats : '0) - (b_here ? b_beats : '0);
        end
      end

      // Tracked command: responses ahead of it, and beats without a B up to and
      // including its own
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tracking_q <= 1'b0;
          ahead_q <= '0;
          remaining_q <= '0;
        end else if (cmd_fire && track_wr_i[c] && !tracking_q) begin
          tracking_q <= 1'b1;
          ahead_q <= cmds_q - count_t'(resp_fire);
          remaining_q <= unacked_q + cmd_beats - (b_here ? b_beats : '0);
        end else if (tracking_q) begin
          if (resp_fire) begin
            if (ahead_q == '0) begin
              tracking_q <= 1'b0;
            end else begin
              ahead_q <= ahead_q - count_t'(1);
            end
          end
          if (b_here && (remaining_q != '0)) begin
            remaining_q <= remaining_q - b_beats;
          end
        end
      end

      // Every response belongs to a command, and the tracked command's response is at
      // the head exactly when every beat up to its own has a B
      // verilog_format: off
      resp_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!wr_rsp[c].resp_valid || (cmds_q != '0)));
      bursts_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(tracking_q && b_here && (remaining_q != '0)) || (remaining_q >= b_beats)));
      resp_after_b : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(tracking_q && (ahead_q == '0)) ||
          (wr_rsp[c].resp_valid == (remaining_q == '0))));
      // verilog_format: on
    end

    // Each splitter against its commands
    for (genvar c = 0; c < NumClients; c++) begin : g_split
      kul_dma_split_checker u_check (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cmd_valid_i  (u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.cmd_valid_i),
        .cmd_ready_i  (u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.cmd_ready_o),
        .cmd_i        (u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.cmd_i),
        .burst_valid_i(u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.burst_valid_o),
        .burst_ready_i(u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.burst_ready_i),
        .burst_addr_i (u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.burst_addr_o),
        .burst_len_i  (u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.burst_len_o),
        .burst_last_i (u_dma.u_wr.u_issue.g_client[c].u_bursts.u_split.burst_last_o)
      );
    end

    // verilog_format: off
    aw_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!axi_req.aw_valid || ((axi_req.aw.len < 8'd16) && (axi_req.aw.size == 3'd4) &&
        (axi_req.aw.burst == AxiBurstIncr) && (axi_req.aw.id[AxiIdWidth-1:1] == '0) &&
        (9'(axi_req.aw.addr[11:BeatShift]) + 9'(axi_req.aw.len) < 9'd256))));
    aw_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (32'(aw_count_q[0]) + 32'(aw_count_q[1]) <= Outstanding));
    tracked_write_done : cover property (@(posedge clk_i) disable iff (!rst_ni)
        (g_client[0].tracking_q && (g_client[0].ahead_q == '0) && wr_rsp[0].resp_valid &&
        wr_resp_ready_i[0]));
    // verilog_format: on
  end

endmodule
