// Intra neighbours of the current block or macroblock, and the intra predictors fed from
// them. The 4x4 and 8x8 neighbours, their availability and the block mode are selected
// in StBlockPred, the 8x8 ones pass the reference filter of 8.3.2.2.1, and all are
// registered with the block position. The Intra4x4 and Intra8x8 predictors work on the
// registers in StBlockStore, where kul_rec_pix stores their outputs at that position.
module kul_rec_nbr
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            block8_i,
    input  logic          [ 3:0]            blk_i,
    input  intra_choice_t                   modes_i,
    input  logic                            chroma_i,
    input  logic          [ 3:0]            row_i,
    input  logic          [15:0][15:0][7:0] rec_luma_i,
    input  logic          [15:0][ 7:0]      up_luma_i,
    input  logic          [15:0][ 7:0]      up_chroma_i,
    input  logic          [15:0][ 7:0]      up_right_luma_i,
    input  logic          [ 7:0]            up_left_luma_i,
    input  logic          [ 1:0][ 7:0]      up_left_chroma_i,
    input  logic          [15:0][ 7:0]      left_luma_i,
    input  logic          [ 1:0][ 7:0][7:0] left_chroma_i,
    input  logic                            left_avail_i,
    input  logic                            up_avail_i,
    input  logic                            up_right_avail_i,
    input  logic                            up_left_avail_i,
    output logic          [ 3:0]            blk_x0_o,
    output logic          [ 3:0]            blk_y0_o,
    output logic          [15:0][ 7:0]      pred4_o,
    output logic          [63:0][ 7:0]      pred8_o,
    output logic          [15:0][ 7:0]      pred_row_o
);

  logic [3:0] blk_x0, blk_y0;
  logic [3:0] blk_mode;
  logic [15:0][7:0] nb_top;
  logic [7:0][7:0] nb_left;
  logic [7:0] nb_corner;
  logic nb_top_avail, nb_left_avail, nb_corner_avail, nb_top_right_avail;
  logic [15:0][7:0] ref_top;
  logic [7:0][7:0] ref_left;
  logic [7:0] ref_corner;
  logic [3:0] blk_x0_q, blk_y0_q;
  logic [3:0] nb_mode_q;
  logic [15:0][7:0] nb_top_q;
  logic [7:0][7:0] nb_left_q;
  logic [7:0] nb_corner_q;
  logic nb_top_avail_q, nb_left_avail_q;

  assign blk_x0   = block8_i ? {blk_i[0], 3'b000} : blk4_pos(blk_i) [3:0];
  assign blk_y0   = block8_i ? {blk_i[1], 3'b000} : blk4_pos(blk_i) [7:4];
  assign blk_mode = block8_i ? modes_i.i8_modes[blk_i[1:0]] : modes_i.i4_modes[blk_i];
  assign blk_x0_o = blk_x0_q;
  assign blk_y0_o = blk_y0_q;

  // Neighbours of the current 4x4 or 8x8 block with the upper-right substitution
  always_comb begin
    int size;
    size = block8_i ? 8 : 4;
    nb_top_avail = (blk_y0 != '0) || up_avail_i;
    nb_left_avail = (blk_x0 != '0) || left_avail_i;
    if (blk_x0 == '0 && blk_y0 == '0) nb_corner_avail = up_left_avail_i;
    else if (blk_x0 == '0) nb_corner_avail = left_avail_i;
    else if (blk_y0 == '0) nb_corner_avail = up_avail_i;
    else nb_corner_avail = 1'b1;
    if (block8_i) begin
      case (blk_i[1:0])
        2'd0: nb_top_right_avail = up_avail_i;
        2'd1: nb_top_right_avail = up_right_avail_i;
        2'd2: nb_top_right_avail = 1'b1;
        default: nb_top_right_avail = 1'b0;
      endcase
    end else if (blk_i == 4'd3 || blk_i == 4'd7 || blk_i == 4'd11 || blk_i == 4'd13 ||
                 blk_i == 4'd15) begin
      nb_top_right_avail = 1'b0;
    end else if (blk_y0 == '0) begin
      nb_top_right_avail = (blk_x0 == 4'd12) ? up_right_avail_i : up_avail_i;
    end else begin
      nb_top_right_avail = 1'b1;
    end

    nb_top = '0;
    for (int i = 0; i < 16; i++) begin
      logic [4:0] x;
      x = 5'(blk_x0) + 5'(i);
      if (i < size || nb_top_right_avail) begin
        if (blk_y0 == '0) begin
          nb_top[i] = x[4] ? up_right_luma_i[x[3:0]] : up_luma_i[x[3:0]];
        end else begin
          nb_top[i] = rec_luma_i[blk_y0-4'd1][x[3:0]];
        end
      end
    end
    if (!nb_top_right_avail) begin
      for (int i = 4; i < 16; i++) begin
        if (i >= size) nb_top[i] = nb_top[size-1];
      end
    end

    for (int i = 0; i < 8; i++) begin
      logic [3:0] y;
      y = blk_y0 + 4'(i);
      nb_left[i] = (blk_x0 == '0) ? left_luma_i[y] : rec_luma_i[y][blk_x0-4'd1];
    end

    if (blk_x0 == '0 && blk_y0 == '0) nb_corner = up_left_luma_i;
    else if (blk_x0 == '0) nb_corner = left_luma_i[blk_y0-4'd1];
    else if (blk_y0 == '0) nb_corner = up_luma_i[blk_x0-4'd1];
    else nb_corner = rec_luma_i[blk_y0-4'd1][blk_x0-4'd1];
  end

  // Reference filter of the 8x8 modes
  function automatic logic [7:0] avg3(input logic [7:0] a, input logic [7:0] b,
                                      input logic [7:0] c);
    return 8'((10'(a) + (10'(b) << 1) + 10'(c) + 10'd2) >> 2);
  endfunction

  // The filter sits in front of the register because the 8x8 predictor behind it fills
  // the rest of the cycle with its DC sum and mode select. A 4x4 block, and any edge
  // that is not available, keeps its samples as they are.
  always_comb begin
    ref_top = nb_top;
    ref_left = nb_left;
    ref_corner = nb_corner;
    if (block8_i && nb_top_avail) begin
      ref_top[0] = nb_corner_avail ? avg3(nb_corner, nb_top[0], nb_top[1]) :
          avg3(nb_top[0], nb_top[0], nb_top[1]);
      for (int x = 1; x < 15; x++) begin
        ref_top[x] = avg3(nb_top[x-1], nb_top[x], nb_top[x+1]);
      end
      ref_top[15] = avg3(nb_top[14], nb_top[15], nb_top[15]);
    end
    if (block8_i && nb_corner_avail) begin
      if (nb_top_avail && nb_left_avail) begin
        ref_corner = avg3(nb_top[0], nb_corner, nb_left[0]);
      end else if (nb_top_avail) begin
        ref_corner = avg3(nb_corner, nb_corner, nb_top[0]);
      end else if (nb_left_avail) begin
        ref_corner = avg3(nb_corner, nb_corner, nb_left[0]);
      end
    end
    if (block8_i && nb_left_avail) begin
      ref_left[0] = nb_corner_avail ? avg3(nb_corner, nb_left[0], nb_left[1]) :
          avg3(nb_left[0], nb_left[0], nb_left[1]);
      for (int y = 1; y < 7; y++) begin
        ref_left[y] = avg3(nb_left[y-1], nb_left[y], nb_left[y+1]);
      end
      ref_left[7] = avg3(nb_left[6], nb_left[7], nb_left[7]);
    end
  end

  // Selected neighbours. The block position is registered too, because its select also
  // drives the whole neighbour selection and is too slow for an output once buffered.
  // The block number holds from StBlockPred to StBlockStore, where kul_rec_pix reads it.
  always_ff @(posedge clk_i) begin
    blk_x0_q <= blk_x0;
    blk_y0_q <= blk_y0;
    nb_mode_q <= blk_mode;
    nb_top_q <= ref_top;
    nb_left_q <= ref_left;
    nb_corner_q <= ref_corner;
    nb_top_avail_q <= nb_top_avail;
    nb_left_avail_q <= nb_left_avail;
  end

  kul_rec_ipred_nxn #(
      .N(4)
  ) u_ipred4 (
      .mode_i      (nb_mode_q),
      .top_i       (nb_top_q[7:0]),
      .left_i      (nb_left_q[3:0]),
      .corner_i    (nb_corner_q),
      .top_avail_i (nb_top_avail_q),
      .left_avail_i(nb_left_avail_q),
      .pred_o      (pred4_o)
  );

  kul_rec_ipred_nxn #(
      .N(8)
  ) u_ipred8 (
      .mode_i      (nb_mode_q),
      .top_i       (nb_top_q),
      .left_i      (nb_left_q),
      .corner_i    (nb_corner_q),
      .top_avail_i (nb_top_avail_q),
      .left_avail_i(nb_left_avail_q),
      .pred_o      (pred8_o)
  );

  // 16x16 and chroma rows
  logic [1:0][7:0][7:0] chroma_top;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 8; k++) chroma_top[p][k] = up_chroma_i[2*k+p];
    end
  end

  kul_rec_ipred16 u_ipred16 (
      .clk_i          (clk_i),
      .chroma_i       (chroma_i),
      .mode_i         (chroma_i ? modes_i.chroma_mode : modes_i.i16_mode),
      .row_i          (row_i),
      .luma_top_i     (up_luma_i),
      .luma_left_i    (left_luma_i),
      .luma_corner_i  (up_left_luma_i),
      .chroma_top_i   (chroma_top),
      .chroma_left_i  (left_chroma_i),
      .chroma_corner_i(up_left_chroma_i),
      .top_avail_i    (up_avail_i),
      .left_avail_i   (left_avail_i),
      .row_o          (pred_row_o)
  );

endmodule
