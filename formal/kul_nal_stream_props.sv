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

  // Lemmas for the induction. They tie the checker's count and tracked byte to the
  // writer's buffer and output register, and hold in every reachable state.
  logic [2:0] out_bytes;
  logic [5:0] tracked_slot;
  logic in_buffer;

  assign out_bytes = u_stream.out_valid_q ? 3'($countones(u_stream.out_keep_q)) : 3'd0;
  assign in_buffer = u_check.tracking_q && (u_check.ahead_q >= 7'(out_bytes));
  assign tracked_slot = 6'(u_check.ahead_q - 7'(out_bytes));

  // verilog_format: off
  same_discard : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((u_check.discard_q == u_stream.discard_q) && (u_check.stop_seen_q == u_stream.stop_seen_q)));
  count_match : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_check.pending_q == 7'(u_stream.fill_q) + 7'(out_bytes)));
  discard_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_stream.discard_q || ((u_stream.fill_q == '0) && !u_check.input_open_q)));
  no_stale_end : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((u_stream.end_q >> u_stream.fill_q) == '0));
  buffer_value : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!in_buffer || (u_stream.buf_q[tracked_slot][CheckBits-1:0] == u_check.tracked_q)));
  buffer_end : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!in_buffer || (u_stream.end_q[tracked_slot] == u_check.unit_last_q)));
  newest_byte : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(u_check.tracking_q && !u_check.newer_q && !u_check.unit_last_q) ||
      (u_check.ahead_q + 7'd1 == u_check.pending_q)));
  newer_bytes : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(in_buffer && u_check.newer_q) ||
      (u_check.ahead_q + 7'd1 < u_check.pending_q)));
  loaded_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_stream.out_valid_q ? (u_stream.open_q == !u_stream.out_last_q) :
      (u_stream.open_q == u_check.open_q)));
  cut_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_stream.cut_pending_q || u_stream.open_q));
  discard_cut : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_stream.discard_q || !u_stream.open_q || u_stream.cut_pending_q));
  start_closed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_stream.au_start_q || !u_stream.open_q || u_stream.cut_pending_q));
  first_beat_closed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(u_stream.out_valid_q && u_stream.out_user_q) || !u_check.open_q));
  input_closed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_stream.discard_q ||
      ((u_stream.fill_q == '0) ? !u_check.input_open_q :
      (u_stream.end_q[5'(u_stream.fill_q - 6'd1)] != u_check.input_open_q))));
  keep_contiguous : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_stream.out_valid_q || (u_stream.out_keep_q == 4'b0000) ||
      (u_stream.out_keep_q == 4'b0001) || (u_stream.out_keep_q == 4'b0011) ||
      (u_stream.out_keep_q == 4'b0111) || (u_stream.out_keep_q == 4'b1111)));
  port_not_newest : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(u_check.tracking_q && !in_buffer) || u_check.newer_q || u_check.unit_last_q));
  newest_closes : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!((u_stream.fill_q == '0) && !u_stream.cut_pending_q) || !u_stream.open_q));
  fill_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_stream.fill_q <= 6'd32));
  // verilog_format: on

  // A tracked byte that ends its unit under backpressure, and a packet cut by a stop
  // verilog_format: off
  tracked_last_out : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_check.tracking_q && u_check.unit_last_q && u_check.in_beat && u_check.held_q));
  cut_packet : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (bs_req.tvalid && bs_rsp_i.tready && bs_req.tlast && (bs_req.tkeep == '0)));
  // verilog_format: on

endmodule
