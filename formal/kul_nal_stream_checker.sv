// Byte order and packet properties of kul_nal_stream, for the proof and the testbench.
// A byte chosen by track_i and track_index_i is followed from its chunk to its beat, where
// its value is compared and its beat must carry tlast exactly when the byte ends its NAL
// unit. Bytes still in the buffer at a stop are dropped by design.
module kul_nal_stream_checker
  import kul_pkg::*;
#(
    parameter  int unsigned CheckBits  = 8,
    localparam int unsigned BeatBytes  = AxisBsWidth / 8,
    localparam int unsigned CountWidth = 7
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pic_start_i,
    input logic                    in_valid_i,
    input logic                    in_ready_i,
    input logic         [3:0]      in_count_i,
    input logic         [7:0][7:0] in_bytes_i,
    input logic         [2:0]      in_ctl_i,
    input logic                    fill_valid_i,
    input logic                    fill_ready_i,
    input logic         [4:0]      fill_count_i,
    input logic                    stop_i,
    input axis_bs_req_t            bs_req_i,
    input axis_bs_rsp_t            bs_rsp_i,
    input logic                    track_i,
    input logic         [3:0]      track_index_i
);

  localparam logic [2:0] CtlData = 3'd0;
  localparam logic [2:0] CtlNalStart = 3'd1;
  localparam logic [2:0] CtlMark = 3'd2;
  localparam logic [2:0] CtlFlush = 3'd3;
  localparam logic [2:0] CtlSliceEnd = 3'd4;

  typedef logic [CountWidth-1:0] count_t;

  logic stop_seen_q;
  logic discard_q;
  logic stop_edge;
  logic take;
  logic take_data;
  count_t chunk_bytes;
  logic unit_ends;
  logic beat;
  count_t beat_bytes;
  count_t pending_q;
  logic [7:0] chunk_byte;

  assign stop_edge = stop_i && !stop_seen_q;
  assign take = (in_valid_i && in_ready_i) || (fill_valid_i && fill_ready_i);
  assign take_data = take && !discard_q &&
      (fill_valid_i || (in_ctl_i == CtlData) || (in_ctl_i == CtlNalStart));
  assign chunk_bytes = fill_valid_i ? count_t'(fill_count_i) : count_t'(in_count_i);
  assign chunk_byte = fill_valid_i ? 8'hff : in_bytes_i[track_index_i[2:0]];
  assign beat = bs_req_i.tvalid && bs_rsp_i.tready;
  assign beat_bytes = count_t'($countones(bs_req_i.tkeep));

  // A unit ends before the chunk with the next start code, and at a slice end, a Mark or a
  // Flush
  assign unit_ends = take && !discard_q && !fill_valid_i &&
      ((in_ctl_i == CtlSliceEnd) || (in_ctl_i == CtlMark) || (in_ctl_i == CtlFlush) ||
       (in_ctl_i == CtlNalStart) || ((in_count_i == 4'd5) && (in_bytes_i[0] == 8'h00) &&
       (in_bytes_i[1] == 8'h00) && (in_bytes_i[2] == 8'h00) && (in_bytes_i[3] == 8'h01)));

  // Abort state as the writer sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_seen_q <= 1'b0;
      discard_q   <= 1'b0;
    end else begin
      stop_seen_q <= stop_i;
      if (stop_edge) begin
        discard_q <= 1'b1;
      end else if (pic_start_i) begin
        discard_q <= 1'b0;
      end
    end
  end

  // Bytes taken and not yet sent. A stop keeps only the beat waiting at the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (stop_edge) begin
      pending_q <= (bs_req_i.tvalid && !bs_rsp_i.tready) ? beat_bytes : '0;
    end else begin
      pending_q <= pending_q + (take_data ? chunk_bytes : '0) - (beat ? beat_bytes : '0);
    end
  end

  // Tracked byte, the bytes ahead of it, and whether it ends its unit
  logic tracking_q;
  count_t ahead_q;
  logic [CheckBits-1:0] tracked_q;
  logic newer_q;
  logic unit_last_q;
  logic at_port;
  logic in_beat;
  logic last_in_beat;

  assign at_port = bs_req_i.tvalid && (ahead_q < beat_bytes);
  assign in_beat = tracking_q && beat && (ahead_q < beat_bytes);
  assign last_in_beat = (ahead_q + count_t'(1) == beat_bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      newer_q <= 1'b0;
      unit_last_q <= 1'b0;
    end else begin
      if (!tracking_q) begin
        if (take_data && track_i && (count_t'(track_index_i) < chunk_bytes)) begin
          tracking_q <= 1'b1;
          ahead_q <= pending_q - (beat ? beat_bytes : '0) + count_t'(track_index_i);
          newer_q <= (count_t'(track_index_i) + count_t'(1) < chunk_bytes);
          unit_last_q <= 1'b0;
        end
      end else if (stop_edge && !(at_port && !bs_rsp_i.tready)) begin
        tracking_q <= 1'b0;
      end else if (beat) begin
        if (ahead_q < beat_bytes) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - beat_bytes;
        end
      end

      if (tracking_q && !stop_edge && !newer_q) begin
        if (unit_ends) begin
          unit_last_q <= 1'b1;
        end else if (take_data && (chunk_bytes != '0)) begin
          newer_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && take_data && track_i) begin
      tracked_q <= CheckBits'(chunk_byte);
    end
  end

  // Unit open at the input, for the environment of the proof
  logic input_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_open_q <= 1'b0;
    end else if (stop_edge) begin
      input_open_q <= 1'b0;
    end else if (take_data && (chunk_bytes != '0)) begin
      input_open_q <= 1'b1;
    end else if (unit_ends) begin
      input_open_q <= 1'b0;
    end
  end

  // Open packet at the port, and the beat held under backpressure
  logic open_q;
  logic held_q;
  axis_bs_req_t held_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      if (beat) open_q <= !bs_req_i.tlast;
      held_q <= bs_req_i.tvalid && !bs_rsp_i.tready;
    end
  end

  always_ff @(posedge clk_i) begin
    held_beat_q <= bs_req_i;
  end

  // Verible splits labelled assertions, so they keep their own layout
  // verilog_format: off

  // Beats: held under backpressure, no empty beat but a closing one
  beat_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!held_q || (bs_req_i == held_beat_q)));
  empty_beat_closes : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(bs_req_i.tvalid && (bs_req_i.tkeep == '0)) || bs_req_i.tlast));
  nothing_unsent : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!bs_req_i.tvalid || (beat_bytes <= pending_q)));

  // A picture starts after the last packet before it has closed, aborted or not
  packet_closed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(beat && bs_req_i.tuser) || !open_q));

  // Order: the tracked byte leaves after exactly the bytes ahead of it, with tlast on its
  // beat exactly when it ends its unit
  tracked_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tracking_q || (ahead_q < pending_q)));
  tracked_value : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tracking_q && at_port) ||
      (bs_req_i.tdata[8*ahead_q[1:0]+:CheckBits] == tracked_q)));
  tracked_ends_unit : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tracking_q && at_port) ||
      ((last_in_beat && bs_req_i.tlast) == unit_last_q)));

  // verilog_format: on

`ifndef SYNTHESIS
  // A run that never follows a byte to the port has checked nothing of the order
  int unsigned tracked_out;
  int unsigned tracked_last;

  initial begin
    tracked_out  = 0;
    tracked_last = 0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && in_beat) begin
      tracked_out <= tracked_out + 1;
      if (unit_last_q) tracked_last <= tracked_last + 1;
    end
  end

  final begin
    $display("kul_nal_stream_checker %m: %0d tracked bytes out, %0d of them ending a unit",
             tracked_out, tracked_last);
  end
`endif

endmodule
