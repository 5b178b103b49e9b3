// Input join of kul_rec. The refine beats of one macroblock are collected with the intra
// estimate, keeping the source and either the inter or the skip prediction as the
// decision on the header says, and the mode decision notice leaves with the first beat.
module kul_rec_in
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              p_pic_i,
    input  logic              fme_valid_i,
    output logic              fme_ready_o,
    input  fme_result_t       fme_result_i,
    input  mb_beat_t          fme_beat_i,
    input  logic              ipe_valid_i,
    output logic              ipe_ready_o,
    input  ipe_result_t       ipe_i,
    output logic              md_valid_o,
    output md_notice_t        md_o,
    input  logic              take_i,
    output logic              full_o,
    output mb_token_t         token_o,
    output part_e             part_o,
    output mv_t         [3:0] mv_o,
    output mv_t               skip_mv_o,
    output logic              skip_o,
    output mb_pix_t           src_o,
    output mb_pix_t           pred_o,
    output logic              ipe_full_o,
    output ipe_result_t       ipe_o
);

  logic in_full_q;
  logic [6:0] in_count_q;
  mb_token_t in_token_q;
  part_e in_part_q;
  mv_t [3:0] in_mv_q;
  mv_t in_skip_mv_q;
  logic in_skip_q;
  mb_pix_t in_src_q;
  mb_pix_t in_pred_q;
  logic ipe_full_q;
  ipe_result_t ipe_q;
  logic take_beat;
  logic use_skip;
  logic forced_intra;

  assign fme_ready_o = !in_full_q;
  assign ipe_ready_o = !ipe_full_q;
  assign take_beat = fme_valid_i && fme_ready_o;
  assign use_skip = p_pic_i && fme_result_i.skip_valid &&
                    (fme_result_i.token.forced || (fme_result_i.skip_cost <= fme_result_i.cost));
  assign forced_intra = fme_result_i.token.forced && !use_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_full_q <= 1'b0;
      in_count_q <= '0;
      in_skip_q <= 1'b0;
      in_token_q <= '0;
      in_part_q <= Part16x16;
      in_mv_q <= '0;
      in_skip_mv_q <= '0;
      ipe_full_q <= 1'b0;
      ipe_q <= '0;
    end else begin
      if (take_beat) begin
        in_count_q <= fme_beat_i.last ? '0 : in_count_q + 7'd1;
        if (fme_beat_i.last) begin
          in_full_q <= 1'b1;
          in_token_q <= fme_result_i.token;
          in_part_q <= fme_result_i.part;
          in_mv_q <= fme_result_i.mv;
          in_skip_mv_q <= fme_result_i.skip_mv;
          in_skip_q <= use_skip;
        end
      end else if (take_i) begin
        in_full_q <= 1'b0;
      end
      if (ipe_valid_i && ipe_ready_o) begin
        ipe_full_q <= 1'b1;
        ipe_q <= ipe_i;
      end else if (take_i) begin
        ipe_full_q <= 1'b0;
      end
    end
  end

  // Source beats first, then the inter or the skip prediction that the decision keeps
  always_ff @(posedge clk_i) begin
    if (take_beat) begin
      if (in_count_q < 7'd24) begin
        in_src_q[in_count_q[4:0]] <= fme_beat_i.data;
      end else if (in_count_q < 7'd48) begin
        if (!use_skip) in_pred_q[5'(in_count_q-7'd24)] <= fme_beat_i.data;
      end else begin
        if (use_skip) in_pred_q[5'(in_count_q-7'd48)] <= fme_beat_i.data;
      end
    end
  end

  // Mode decision notice as soon as the first beat shows the refine header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_valid_o <= 1'b0;
      md_o <= '0;
    end else begin
      md_valid_o <= take_beat && (in_count_q == '0);
      if (take_beat && (in_count_q == '0)) begin
        md_o.addr  <= fme_result_i.token.addr;
        md_o.intra <= !p_pic_i || forced_intra;
        if (!p_pic_i || forced_intra) begin
          md_o.mv <= '0;
        end else if (use_skip) begin
          md_o.mv <= {4{fme_result_i.skip_mv}};
        end else begin
          md_o.mv <= quadrants(fme_result_i.part, fme_result_i.mv);
        end
      end
    end
  end

  assign full_o = in_full_q;
  assign token_o = in_token_q;
  assign part_o = in_part_q;
  assign mv_o = in_mv_q;
  assign skip_mv_o = in_skip_mv_q;
  assign skip_o = in_skip_q;
  assign src_o = in_src_q;
  assign pred_o = in_pred_q;
  assign ipe_full_o = ipe_full_q;
  assign ipe_o = ipe_q;

`ifndef SYNTHESIS
  beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_beat && fme_beat_i.last |-> (in_count_q == (p_pic_i ? 7'd71 : 7'd23)))
  else $error("kul_rec_in: wrong beat count for the picture type");
  at_most_72_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_beat && !fme_beat_i.last |-> (in_count_q < 7'd71))
  else $error("kul_rec_in: more than 72 beats in a macroblock");
  take_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (in_full_q && ipe_full_q))
  else $error("kul_rec_in: take without a complete macroblock");
`endif

endmodule
