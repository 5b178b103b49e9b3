// Cover points of the coded macroblocks, bound into kul_ec where every record arrives
module kul_cover_mb
  import kul_pkg::*;
#(
    parameter int unsigned IntraOnly = 0
) (
    input logic    clk_i,
    input logic    rst_ni,
    input pic_t    pic_i,
    input logic    take_i,
    input mb_rec_t rec_i,
    input logic    skip_run_picture_end_i,
    input logic    skip_run_slice_end_i
);

  mb_token_t token;
  logic right_edge;
  logic left_missing;
  logic up_missing;
  logic up_right_missing;
  logic up_left_missing;
  logic i_take;
  logic p_take;

  assign token = rec_i.token;
  assign right_edge = 9'(token.x) + 9'd1 == 9'(pic_i.width_mbs);
  assign left_missing = !avail_left(token);
  assign up_missing = !avail_up(token, pic_i.width_mbs);
  assign up_right_missing = !avail_up_right(token, pic_i.width_mbs);
  assign up_left_missing = !avail_up_left(token, pic_i.width_mbs);
  assign i_take = take_i && !pic_i.p_pic;
  assign p_take = take_i && pic_i.p_pic;

  // Neighbours at the picture edge
  nbr_a_picture_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && token.x == '0 && token.y != '0);
  nbr_b_picture_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && token.y == '0 && token.x != '0);
  nbr_c_picture_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && token.y != '0 && right_edge);
  nbr_d_picture_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && token.x == '0 && token.y != '0 && up_left_missing);

  // Neighbours inside the picture but in another slice
  if (IntraOnly == 0) begin : g_slice
    nbr_a_slice_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && token.x != '0 && left_missing);
    nbr_b_slice_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && token.y != '0 && up_missing);
    nbr_c_slice_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        take_i && token.y != '0 && !right_edge && up_right_missing);
    nbr_d_slice_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        take_i && token.y != '0 && token.x != '0 && up_left_missing);
  end

  // The intra build's row slices, where A is missing only at the start of a row
  if (IntraOnly != 0) begin : g_row_slice
    nbr_a_row_slice :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        take_i && token.y != '0 && token.x == '0 && left_missing);
    nbr_b_row_slice :
    cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && token.y != '0 && up_missing);
    nbr_c_row_slice :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        take_i && token.y != '0 && !right_edge && up_right_missing);
    nbr_d_row_slice :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        take_i && token.y != '0 && token.x != '0 && up_left_missing);
  end

  // Intra prediction modes. An Intra8x8 record repeats each 8x8 mode over its four
  // 4x4 entries.
  for (genvar m = 0; m < 9; m++) begin : g_intra4x4
    logic used;
    always_comb begin
      used = 1'b0;
      for (int b = 0; b < 16; b++) used |= rec_i.intra_modes[b] == 4'(m);
    end
    in_i_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        i_take && rec_i.mb_type == MbI4x4 && used);
    in_p_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        p_take && rec_i.mb_type == MbI4x4 && used);
  end

  for (genvar m = 0; m < 9; m++) begin : g_intra8x8
    logic used;
    always_comb begin
      used = 1'b0;
      for (int b = 0; b < 16; b += 4) used |= rec_i.intra_modes[b] == 4'(m);
    end
    in_i_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        i_take && rec_i.mb_type == MbI8x8 && used);
    in_p_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        p_take && rec_i.mb_type == MbI8x8 && used);
  end

  for (genvar m = 0; m < 4; m++) begin : g_intra16x16
    in_i_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        i_take && rec_i.mb_type == MbI16x16 && rec_i.i16_mode == 2'(m));
    in_p_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        p_take && rec_i.mb_type == MbI16x16 && rec_i.i16_mode == 2'(m));
  end

  // I_PCM carries no chroma mode, so it is left out here
  for (genvar m = 0; m < 4; m++) begin : g_chroma
    logic intra;
    assign intra = rec_i.mb_type inside {MbI4x4, MbI8x8, MbI16x16};
    in_i_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        i_take && intra && rec_i.chroma_mode == 2'(m));
    in_p_picture :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        p_take && intra && rec_i.chroma_mode == 2'(m));
  end

  // Inter macroblock types and I_PCM
  p_16x16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_take && rec_i.mb_type == MbP16x16);
  p_16x8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_take && rec_i.mb_type == MbP16x8);
  p_8x16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_take && rec_i.mb_type == MbP8x16);
  p_8x8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_take && rec_i.mb_type == MbP8x8);
  p_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_take && rec_i.mb_type == MbPSkip);
  i_pcm_in_i_picture :
  cover property (@(posedge clk_i) disable iff (!rst_ni) i_take && rec_i.mb_type == MbIPcm);
  i_pcm_in_p_picture :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p_take && rec_i.mb_type == MbIPcm);

  // Quantizer limits
  qp_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && rec_i.mb_type != MbPSkip && token.qp == '0);
  qp_51 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && rec_i.mb_type != MbPSkip && token.qp == qp_t'(51));

  // Skip runs that end with their slice
  skip_run_picture_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_run_picture_end_i);
  skip_run_slice_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_run_slice_end_i);

endmodule
