// Routing and order properties of the DMA read path, for the proof and the kul_dma
// testbench. Each client's beats are counted from command to delivery, and an R beat
// marked by track_i is followed from the bus to its client and compared there.
module kul_dma_rd_checker
  import kul_pkg::*;
#(
    parameter int unsigned CheckBits = AxiDataWidth,
    parameter int unsigned CountWidth = 16,
    parameter bit CheckCommands = 1'b1,
    localparam int unsigned NumClients = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input dma_rd_req_t                  client_req_i[NumClients],
    input dma_rd_rsp_t                  client_rsp_i[NumClients],
    input axi_ax_t                      ar_i,
    input logic                         ar_valid_i,
    input logic                         ar_ready_i,
    input axi_r_t                       r_i,
    input logic                         r_valid_i,
    input logic                         r_ready_i,
    input logic        [NumClients-1:0] track_i
);

  typedef logic [CountWidth-1:0] count_t;

  logic ar_fire;
  logic r_fire;

  assign ar_fire = ar_valid_i && ar_ready_i;
  assign r_fire  = r_valid_i && r_ready_i;

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    localparam logic [AxiIdWidth-1:0] Id = (c == 0) ? ArIdSource : ArIdReference;

    logic cmd_fire;
    logic ar_here;
    logic r_here;
    logic beat_fire;
    count_t cmd_beats;
    count_t ar_beats;
    count_t unissued_q;
    count_t owed_q;
    count_t in_flight_q;
    logic tracking_q;
    count_t ahead_q;
    logic [CheckBits-1:0] tracked_q;
    logic cmd_tracking_q;
    count_t cmd_ahead_q;
    count_t position_q;
    logic [7:0] length_q;

    assign cmd_fire = client_req_i[c].cmd_valid && client_rsp_i[c].cmd_ready;
    assign ar_here = ar_fire && (ar_i.id == Id);
    assign r_here = r_fire && (r_i.id == Id);
    assign beat_fire = client_rsp_i[c].data_valid && client_req_i[c].data_ready;
    assign cmd_beats = count_t'(client_req_i[c].cmd.len) + count_t'(1);
    assign ar_beats = count_t'(ar_i.len) + count_t'(1);

    // Beats asked for and not yet on AR, owed to the client, and taken from R and not yet
    // delivered
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unissued_q <= '0;
        owed_q <= '0;
        in_flight_q <= '0;
      end else begin
        unissued_q <= unissued_q + (cmd_fire ? cmd_beats : '0) - (ar_here ? ar_beats : '0);
        owed_q <= owed_q + (cmd_fire ? cmd_beats : '0) - count_t'(beat_fire);
        in_flight_q <= in_flight_q + count_t'(r_here) - count_t'(beat_fire);
      end
    end

    // Tracked R beat and the beats of this client ahead of it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tracking_q <= 1'b0;
        ahead_q <= '0;
      end else if (r_here && track_i[c] && !tracking_q) begin
        tracking_q <= 1'b1;
        ahead_q <= in_flight_q - count_t'(beat_fire);
      end else if (tracking_q && beat_fire) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - count_t'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (r_here && track_i[c] && !tracking_q) begin
        tracked_q <= r_i.data[CheckBits-1:0];
      end
    end

    // Tracked command: beats owed ahead of it, then its own beats
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_tracking_q <= 1'b0;
        cmd_ahead_q <= '0;
        position_q <= '0;
      end else if (cmd_fire && track_i[c] && !cmd_tracking_q) begin
        cmd_tracking_q <= 1'b1;
        cmd_ahead_q <= owed_q - count_t'(beat_fire);
        position_q <= '0;
      end else if (cmd_tracking_q && beat_fire) begin
        if (cmd_ahead_q != '0) begin
          cmd_ahead_q <= cmd_ahead_q - count_t'(1);
        end else if (position_q == count_t'(length_q)) begin
          cmd_tracking_q <= 1'b0;
        end else begin
          position_q <= position_q + count_t'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (cmd_fire && track_i[c] && !cmd_tracking_q) begin
        length_q <= client_req_i[c].cmd.len;
      end
    end

    // Verible splits labelled assertions, so they keep their own layout
    // verilog_format: off

    beat_taken : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!client_rsp_i[c].data_valid || (in_flight_q != '0)));

    // Order: the tracked beat reaches this client after exactly the beats ahead of it
    tracked_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!tracking_q || (ahead_q < in_flight_q)));
    tracked_at_client : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(tracking_q && (ahead_q == '0) && client_rsp_i[c].data_valid) ||
        (client_rsp_i[c].data[CheckBits-1:0] == tracked_q)));

    // verilog_format: on

    if (CheckCommands) begin : g_commands
      // verilog_format: off

      // A client's bursts ask for no more than its commands, and it gets no beat it is not
      // owed
      ar_asked : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!ar_here || (ar_beats <= unissued_q)));
      beat_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!client_rsp_i[c].data_valid || (owed_q != '0)));

      // Command ends: last on beat len + 1 of the tracked command only
      end_before_tracked : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(cmd_tracking_q && (cmd_ahead_q == count_t'(1)) && client_rsp_i[c].data_valid) ||
          client_rsp_i[c].data_last));
      last_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(cmd_tracking_q && (cmd_ahead_q == '0) && client_rsp_i[c].data_valid) ||
          (client_rsp_i[c].data_last == (position_q == count_t'(length_q)))));

      // verilog_format: on
    end

`ifndef SYNTHESIS
    // A run that never follows a beat to its client has checked nothing of the routing
    int unsigned tracked_out;

    initial tracked_out = 0;

    always_ff @(posedge clk_i) begin
      if (rst_ni && tracking_q && (ahead_q == '0) && beat_fire) tracked_out <= tracked_out + 1;
    end

    final begin
      $display("kul_dma_rd_checker %m: %0d tracked beats delivered", tracked_out);
    end
`endif
  end

  // verilog_format: off
  ar_known_id : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!ar_valid_i || (ar_i.id == ArIdSource) || (ar_i.id == ArIdReference)));
  // verilog_format: on

endmodule
