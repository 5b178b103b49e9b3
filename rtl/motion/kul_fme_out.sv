// Prediction buffers and output sequencing of kul_fme, two macroblock slots deep
module kul_fme_out
  import kul_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             pic_start_i,
  input  logic                             p_pic_i,
  input  logic                             src_valid_i,
  output logic                             src_ready_o,
  input  mb_beat_t                         src_beat_i,
  output logic                             slot_free_o,
  input  logic        [1:0]                luma_valid_i,
  input  logic        [1:0]                luma_skip_i,
  input  logic        [1:0][1:0]           luma_bx_i,
  input  logic        [1:0][1:0]           luma_by_i,
  input  logic        [1:0][3:0][3:0][7:0] luma_pred_i,
  input  logic                             chroma_valid_i,
  input  logic                             chroma_skip_i,
  input  logic        [2:0]                chroma_row_i,
  input  logic        [2:0]                chroma_col_i,
  input  logic        [3:0]                chroma_width_i,
  input  logic        [7:0][1:0][7:0]      chroma_pred_i,
  input  logic                             done_i,
  input  fme_result_t                      result_i,
  output logic                             out_valid_o,
  input  logic                             out_ready_i,
  output fme_result_t                      out_result_o,
  output mb_beat_t                         out_beat_o
);

  localparam int unsigned BeatDepth = 2 * SrcBeats;
  localparam int unsigned OutBeats = 3 * SrcBeats;

  // Slots
  logic build_slot_q;
  logic out_slot_q;
  logic [1:0] slot_full_q;
  fme_result_t [1:0] result_q;
  beat_t [1:0][15:0] inter_luma_q;
  beat_t [1:0][7:0] inter_chroma_q;
  beat_t [1:0][15:0] skip_luma_q;
  beat_t [1:0][7:0] skip_chroma_q;

  assign slot_free_o = !slot_full_q[build_slot_q];

  // Prediction writes
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < 2; l++) begin
      if (luma_valid_i[l]) begin
        for (int unsigned r = 0; r < 4; r++) begin
          for (int unsigned c = 0; c < 4; c++) begin
            if (luma_skip_i[l]) begin
              skip_luma_q[build_slot_q][{
                luma_by_i[l], 2'(r)
              }][8*{luma_bx_i[l], 2'(c)}+:8] <= luma_pred_i[l][r][c];
            end else begin
              inter_luma_q[build_slot_q][{
                luma_by_i[l], 2'(r)
              }][8*{luma_bx_i[l], 2'(c)}+:8] <= luma_pred_i[l][r][c];
            end
          end
        end
      end
    end
    if (chroma_valid_i) begin
      for (int unsigned k = 0; k < 8; k++) begin
        if (4'(k) < chroma_width_i) begin
          if (chroma_skip_i) begin
            skip_chroma_q[build_slot_q][chroma_row_i][16*(32'(chroma_col_i)+k)+:16] <= {
              chroma_pred_i[k][1], chroma_pred_i[k][0]
            };
          end else begin
            inter_chroma_q[build_slot_q][chroma_row_i][16*(32'(chroma_col_i)+k)+:16] <= {
              chroma_pred_i[k][1], chroma_pred_i[k][0]
            };
          end
        end
      end
    end
    if (done_i) begin
      result_q[build_slot_q] <= result_i;
    end
  end

  // Source beats wait here for their macroblock
  logic beat_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The output marks its own last beat
  mb_beat_t src_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  logic [6:0] out_count_q;
  logic out_fire;

  kul_fifo #(
    .data_t(mb_beat_t),
    .Depth (BeatDepth)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (src_valid_i),
    .in_ready_o (src_ready_o),
    .in_data_i  (src_beat_i),
    .out_valid_o(beat_out_valid),
    .out_ready_i(out_fire && (out_count_q < 7'(SrcBeats))),
    .out_data_o (src_beat),
    .count_o    (beat_count)
  );

  // Output: source beats, then the inter and skip predictions on P pictures
  logic [6:0] out_beats;
  logic p_pic_q;

  assign out_beats = p_pic_q ? 7'(OutBeats) : 7'(SrcBeats);
  assign out_valid_o = slot_full_q[out_slot_q] && ((out_count_q >= 7'(SrcBeats)) || beat_out_valid);
  assign out_fire = out_valid_o && out_ready_i;
  assign out_result_o = result_q[out_slot_q];

  always_comb begin
    logic [6:0] index;
    index = '0;
    out_beat_o.last = (out_count_q == out_beats - 7'd1);
    if (out_count_q < 7'(SrcBeats)) begin
      out_beat_o.data = src_beat.data;
    end else if (out_count_q < 7'(2 * SrcBeats)) begin
      index = out_count_q - 7'(SrcBeats);
      out_beat_o.data = (index < 7'd16) ? inter_luma_q[out_slot_q][index[3:0]] :
          inter_chroma_q[out_slot_q][index[2:0]];
    end else begin
      index = out_count_q - 7'(2 * SrcBeats);
      out_beat_o.data = (index < 7'd16) ? skip_luma_q[out_slot_q][index[3:0]] :
          skip_chroma_q[out_slot_q][index[2:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_slot_q <= 1'b0;
      out_slot_q <= 1'b0;
      out_count_q <= '0;
      slot_full_q <= '0;
      p_pic_q <= 1'b0;
    end else begin
      if (pic_start_i) begin
        p_pic_q <= p_pic_i;
      end
      if (done_i) begin
        slot_full_q[build_slot_q] <= 1'b1;
        build_slot_q <= !build_slot_q;
      end
      if (out_fire) begin
        if (out_beat_o.last) begin
          out_count_q <= '0;
          slot_full_q[out_slot_q] <= 1'b0;
          out_slot_q <= !out_slot_q;
        end else begin
          out_count_q <= out_count_q + 7'd1;
        end
      end
    end
  end

// verilog_format: off
`ifndef SYNTHESIS
  done_into_free_slot : assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |->
      !slot_full_q[build_slot_q])
    else $error("kul_fme_out: macroblock finished into a full slot");
  beat_count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(beat_count) <=
      BeatDepth)
    else $error("kul_fme_out: beat FIFO count out of range");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i
      |=> out_valid_o && $stable(out_result_o) && $stable(out_beat_o))
    else $error("kul_fme_out: output changed under backpressure");
`endif
// verilog_format: on

endmodule
