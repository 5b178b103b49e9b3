// kul_nal_stream with free inputs under the properties of kul_nal_stream_checker. The
// environment keeps the rules that kul_nal keeps: chunks of at most eight bytes, filler
// alone, nothing behind a Flush, and a picture start only after the previous picture has
// ended its last unit and drained, or after a stop.
module kul_nal_stream_props
  import kul_pkg::*;
#(
    parameter int unsigned CheckBits = 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pic_start_i,
    input logic                    in_valid_i,
    input logic         [3:0]      in_count_i,
    input logic         [7:0][7:0] in_bytes_i,
    input logic         [2:0]      in_ctl_i,
    input logic                    fill_valid_i,
    input logic         [4:0]      fill_count_i,
    input logic                    stop_i,
    input axis_bs_rsp_t            bs_rsp_i,
    input logic                    track_i,
    input logic         [3:0]      track_index_i
);

  logic in_ready;
  logic fill_ready;
  axis_bs_req_t bs_req;
  logic [31:0] pic_offset;
  logic mark;
  logic [31:0] mark_bytes;
  logic flush_done;
  logic [31:0] flush_bytes;

  kul_nal_stream u_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pic_start_i  (pic_start_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready),
      .in_count_i   (in_count_i),
      .in_bytes_i   (in_bytes_i),
      .in_ctl_i     (in_ctl_i),
      .fill_valid_i (fill_valid_i),
      .fill_ready_o (fill_ready),
      .fill_count_i (fill_count_i),
      .stop_i       (stop_i),
      .bs_req_o     (bs_req),
      .bs_rsp_i     (bs_rsp_i),
      .pic_offset_o (pic_offset),
      .mark_o       (mark),
      .mark_bytes_o (mark_bytes),
      .flush_done_o (flush_done),
      .flush_bytes_o(flush_bytes)
  );

  kul_nal_stream_checker #(
      .CheckBits(CheckBits)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pic_start_i  (pic_start_i),
      .in_valid_i   (in_valid_i),
      .in_ready_i   (in_ready),
      .in_count_i   (in_count_i),
      .in_bytes_i   (in_bytes_i),
      .in_ctl_i     (in_ctl_i),
      .fill_valid_i (fill_valid_i),
      .fill_ready_i (fill_ready),
      .fill_count_i (fill_count_i),
      .stop_i       (stop_i),
      .bs_req_i     (bs_req),
      .bs_rsp_i     (bs_rsp_i),
      .track_i      (track_i),
      .track_index_i(track_index_i)
  );

  // Environment
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!(in_valid_i && fill_valid_i));
    assume (!in_valid_i || ((in_count_i <= 4'd8) && (in_ctl_i <= 3'd4)));
    assume (!fill_valid_i || ((fill_count_i != '0) && (fill_count_i <= 5'd16)));
    assume (!(u_stream.flush_pending_q && (fill_valid_i ||
        (in_valid_i && ((in_ctl_i == 3'd0) || (in_ctl_i == 3'd1))))));
    assume (!pic_start_i || u_check.discard_q ||
        (!u_check.input_open_q && (u_check.pending_q == '0)));
  end

  // A tracked byte that ends its unit under backpressure, and a packet cut by a stop
  // verilog_format: off
  tracked_last_out : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_check.tracking_q && u_check.unit_last_q && u_check.in_beat && u_check.held_q));
  cut_packet : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (bs_req.tvalid && bs_rsp_i.tready && bs_req.tlast && (bs_req.tkeep == '0)));
  // verilog_format: on

endmodule
