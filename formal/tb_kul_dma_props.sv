// The kul_dma proof wrapper under random legal inputs, so that its properties also run
// as concurrent assertions in simulation
module tb_kul_dma_props;
  import kul_pkg::*;

  localparam int unsigned NumClients = 2;
  localparam int unsigned Cycles = 200_000;
  localparam int unsigned Seed = 21;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NumClients-1:0] rd_cmd_valid = '0;
  dma_cmd_t rd_cmd [NumClients];
  logic [NumClients-1:0] rd_data_ready = '0;
  logic [NumClients-1:0] track_rd = '0;
  logic [NumClients-1:0] wr_cmd_valid = '0;
  dma_cmd_t wr_cmd [NumClients];
  logic [NumClients-1:0] wr_data_valid = '0;
  beat_t wr_data = '0;
  logic [NumClients-1:0] wr_resp_ready = '0;
  logic [NumClients-1:0] track_wr = '0;
  logic ar_ready = 1'b0;
  logic r_valid = 1'b0;
  logic r_pick = 1'b0;
  logic [1:0] r_resp = '0;
  logic aw_ready = 1'b0;
  logic w_ready = 1'b0;
  logic b_valid = 1'b0;
  logic b_pick = 1'b0;
  logic [1:0] b_resp = '0;

  always #5 clk = !clk;

  kul_dma_props u_props (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rd_cmd_valid_i (rd_cmd_valid),
    .rd_cmd_i       (rd_cmd),
    .rd_data_ready_i(rd_data_ready),
    .track_rd_i     (track_rd),
    .wr_cmd_valid_i (wr_cmd_valid),
    .wr_cmd_i       (wr_cmd),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_i      (wr_data),
    .wr_resp_ready_i(wr_resp_ready),
    .track_wr_i     (track_wr),
    .ar_ready_i     (ar_ready),
    .r_valid_i      (r_valid),
    .r_pick_i       (r_pick),
    .r_resp_i       (r_resp),
    .aw_ready_i     (aw_ready),
    .w_ready_i      (w_ready),
    .b_valid_i      (b_valid),
    .b_pick_i       (b_pick),
    .b_resp_i       (b_resp)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Mostly short commands, some near a page end, some long
  function automatic dma_cmd_t random_cmd();
    dma_cmd_t cmd;
    int unsigned pick = $urandom % 100;
    cmd.addr = {8'($urandom), $urandom};
    cmd.addr[3:0] = '0;
    if (chance(30)) cmd.addr[11:4] = 8'(8'd255 - 8'($urandom % 20));
    if (pick < 60) cmd.len = 8'($urandom % 8);
    else if (pick < 90) cmd.len = 8'($urandom % 40);
    else cmd.len = 8'($urandom);
    return cmd;
  endfunction

  // The proof wrapper only lets a write client give beats that its commands owe
  function automatic int unsigned write_beats_due(int c);
    return (c == 0) ? u_props.g_wr.g_client[0].beats_due_q : u_props.g_wr.g_client[1].beats_due_q;
  endfunction

  int unsigned rd_done [NumClients];
  int unsigned wr_done [NumClients];
  int unsigned resets = 0;
  int unsigned busy_percent = 70;

  // Tracked commands finished
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.g_rd.g_client[0].tracking_q && u_props.g_rd.g_client[0].ahead_q == '0 &&
          u_props.rd_rsp[0].data_valid && u_props.rd_rsp[0].data_last && rd_data_ready[0]) begin
        rd_done[0]++;
      end
      if (u_props.g_rd.g_client[1].tracking_q && u_props.g_rd.g_client[1].ahead_q == '0 &&
          u_props.rd_rsp[1].data_valid && u_props.rd_rsp[1].data_last && rd_data_ready[1]) begin
        rd_done[1]++;
      end
      if (u_props.g_wr.g_client[0].tracking_q && u_props.g_wr.g_client[0].ahead_q == '0 &&
          u_props.wr_rsp[0].resp_valid && wr_resp_ready[0]) begin
        wr_done[0]++;
      end
      if (u_props.g_wr.g_client[1].tracking_q && u_props.g_wr.g_client[1].ahead_q == '0 &&
          u_props.wr_rsp[1].resp_valid && wr_resp_ready[1]) begin
        wr_done[1]++;
      end
    end
  end

  initial begin
    void'($urandom(Seed));
    for (int c = 0; c < NumClients; c++) begin
      rd_cmd[c] = '0;
      wr_cmd[c] = '0;
      rd_done[c] = 0;
      wr_done[c] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // A new traffic density now and then, and a reset in mid-traffic
      if (cycle % 5000 == 0) busy_percent = 20 + $urandom % 80;
      if (cycle % 20000 == 19999) begin
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end

      for (int c = 0; c < NumClients; c++) begin
        rd_cmd_valid[c] = chance(busy_percent / 2);
        rd_cmd[c] = random_cmd();
        wr_cmd_valid[c] = chance(busy_percent / 2);
        wr_cmd[c] = random_cmd();
        rd_data_ready[c] = chance(busy_percent);
        wr_data_valid[c] = (write_beats_due(c) != 0) && chance(busy_percent);
        wr_resp_ready[c] = chance(busy_percent);
        track_rd[c] = chance(30);
        track_wr[c] = chance(30);
      end
      wr_data = {$urandom, $urandom, $urandom, $urandom};
      ar_ready = chance(busy_percent);
      r_valid = chance(busy_percent);
      r_pick = chance(50);
      r_resp = chance(3) ? AxiRespSlvErr : AxiRespOkay;
      aw_ready = chance(busy_percent);
      w_ready = chance(busy_percent);
      b_valid = chance(busy_percent);
      b_pick = chance(50);
      b_resp = chance(3) ? AxiRespSlvErr : AxiRespOkay;
    end

    $display("tracked reads %0d %0d, tracked writes %0d %0d, resets %0d", rd_done[0], rd_done[1],
             wr_done[0], wr_done[1], resets);
    if (rd_done[0] > 100 && rd_done[1] > 100 && wr_done[0] > 100 && wr_done[1] > 100) begin
      $display("TEST formal_sim_dma PASS");
    end else begin
      $display("TEST formal_sim_dma FAIL");
      $fatal(1, "too few tracked commands finished");
    end
    $finish;
  end

endmodule
