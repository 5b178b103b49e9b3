// Source path of the intra-only build into kul_rec, standing in for the refine stage of
// an I picture: the 24 source beats of each macroblock with a result that holds only the
// token. Two macroblocks are buffered, as the search and refine stages would hold them,
// so kul_ipe keeps taking macroblocks while kul_rec waits for its estimate.
module kul_stream_pass
  import kul_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        pic_start_i,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  mb_token_t   in_token_i,
  input  mb_beat_t    in_beat_i,
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output fme_result_t out_result_o,
  output mb_beat_t    out_beat_o
);

  localparam int unsigned InBeats = 28;
  localparam int unsigned Depth = 2 * SrcBeats;

  typedef struct packed {
    mb_token_t token;
    mb_beat_t  beat;
  } entry_t;

  logic [4:0] count_q;
  logic keep;
  logic push_ready;
  entry_t push_entry;
  entry_t head;

  // Beats 24 to 27 (the row above) are dropped here
  assign keep = (count_q < 5'(SrcBeats));
  assign in_ready_o = push_ready;
  assign push_entry.token = in_token_i;
  assign push_entry.beat.data = in_beat_i.data;
  assign push_entry.beat.last = (count_q == 5'(SrcBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (pic_start_i) begin
      count_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      count_q <= in_beat_i.last ? '0 : count_q + 5'd1;
    end
  end

  kul_fifo #(
    .data_t(entry_t),
    .Depth (Depth)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (pic_start_i),
    .in_valid_i (in_valid_i && keep),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (head),
    .count_o    ()
  );

  always_comb begin
    out_result_o = '0;
    out_result_o.token = head.token;
  end
  assign out_beat_o = head.beat;

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  in_beats : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_ready_o |-> (in_beat_i.last == (count_q == 5'(InBeats - 1))))
    else $error("kul_stream_pass: input macroblock is not %0d beats", InBeats);
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !pic_start_i |=> out_valid_o && $stable(out_beat_o) &&
      $stable(out_result_o))
    else $error("kul_stream_pass: output changed under backpressure");
`endif
// verilog_format: on

endmodule
