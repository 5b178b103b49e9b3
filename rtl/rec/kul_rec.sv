// Reconstruction stage. It joins the refine and intra estimation results of a
// macroblock, makes the mode decision, and runs the residual through the transform
// engine block by block, predicting intra blocks from its own reconstruction. When the
// macroblock is finished its record is published on the final bus and handed with the
// levels and the reconstruction to the output buffer for kul_ec and kul_dbf. A macroblock
// whose coded size exceeds MaxMbBits goes out as I_PCM instead.
module kul_rec
  import kul_pkg::*;
  import kul_rec_pkg::*;
#(
    parameter cfg_t Cfg = EncCfg
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Only the picture type, the width and the chroma QP offset are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_t        pic_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        pic_start_i,
    input  logic        fme_valid_i,
    output logic        fme_ready_o,
    input  fme_result_t fme_result_i,
    input  mb_beat_t    fme_beat_i,
    input  logic        ipe_valid_i,
    output logic        ipe_ready_o,
    input  ipe_result_t ipe_i,
    output logic        md_valid_o,
    output md_notice_t  md_o,
    output logic        final_valid_o,
    output mb_rec_t     final_o,
    output logic        ec_rec_valid_o,
    input  logic        ec_rec_ready_i,
    output mb_rec_t     ec_rec_o,
    output logic        ec_blk_valid_o,
    input  logic        ec_blk_ready_i,
    output coef_blk_t   ec_blk_o,
    output logic        dbf_valid_o,
    input  logic        dbf_ready_i,
    output mb_rec_t     dbf_rec_o,
    output mb_beat_t    dbf_beat_o
);

  localparam int unsigned Columns = Cfg.max_width_mbs;
  localparam int unsigned ColWidth = $clog2(Columns);

  typedef struct packed {
    logic [15:0][7:0] luma;
    logic [15:0][7:0] chroma;
    mv_t q2;
    mv_t q3;
    logic intra;
    logic [3:0][3:0] modes;
    logic [3:0][4:0] tc;
    logic [1:0][1:0][4:0] chroma_tc;
  } row_entry_t;

  typedef struct packed {
    logic [15:0][7:0] luma;
    logic [1:0][7:0][7:0] chroma;
    mv_t q1;
    mv_t q3;
    logic intra;
    logic [3:0][3:0] modes;
    logic [3:0][4:0] tc;
    logic [1:0][1:0][4:0] chroma_tc;
  } left_entry_t;

  typedef enum logic [4:0] {
    StIdle,
    StRowUp,
    StRowUpRight,
    StRowWait,
    StDecide,
    StTsize,
    StTsizeWait,
    StInterLuma,
    StPred16,
    StLumaDcPass,
    StLumaDcRun,
    StLumaAcPass,
    StBlockPred,
    StBlockStore,
    StBlockIssue,
    StBlockWait,
    StChromaPred,
    StChromaDcPass,
    StChromaDcRun,
    StChromaAcPass,
    StFinish,
    StCount,
    StWrite,
    StCommit
  } state_e;

  // ---------------------------------------------------------------------------
  // Input join
  // ---------------------------------------------------------------------------
  logic in_full;
  mb_token_t in_token;
  part_e in_part;
  mv_t [3:0] in_mv;
  mv_t in_skip_mv;
  logic in_skip;
  mb_pix_t in_src;
  mb_pix_t in_pred;
  logic ipe_full;
  // The intra result arrives in order, so its own token is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  ipe_result_t ipe_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_take;

  kul_rec_in u_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .p_pic_i     (pic_i.p_pic),
      .fme_valid_i (fme_valid_i),
      .fme_ready_o (fme_ready_o),
      .fme_result_i(fme_result_i),
      .fme_beat_i  (fme_beat_i),
      .ipe_valid_i (ipe_valid_i),
      .ipe_ready_o (ipe_ready_o),
      .ipe_i       (ipe_i),
      .md_valid_o  (md_valid_o),
      .md_o        (md_o),
      .take_i      (core_take),
      .full_o      (in_full),
      .token_o     (in_token),
      .part_o      (in_part),
      .mv_o        (in_mv),
      .skip_mv_o   (in_skip_mv),
      .skip_o      (in_skip),
      .src_o       (in_src),
      .pred_o      (in_pred),
      .ipe_full_o  (ipe_full),
      .ipe_o       (ipe_q)
  );

  // ---------------------------------------------------------------------------
  // Working macroblock
  // ---------------------------------------------------------------------------
  state_e state_q;
  mb_token_t token_q;
  part_e part_q;
  mv_t [3:0] part_mv_q;
  typedef struct packed {
    logic [15:0][3:0] i4_modes;
    logic [3:0][3:0] i8_modes;
    logic [1:0] i16_mode;
    logic [1:0] chroma_mode;
  } intra_choice_t;

  intra_choice_t ipe_cur_q;
  mb_pix_t src_q;
  mb_pix_t pred_q;
  mb_pix_t rec_q;
  mb_type_e type_q;
  mv_t [3:0] mv_q;
  logic use_8x8_q;
  logic [4:0] count_q;
  logic pcm_q;
  logic slot_free;

  logic [2:0] rem6;
  logic [3:0] div6;
  logic [2:0] chroma_rem6;
  logic [3:0] chroma_div6;
  qp_t chroma_qp_value;
  logic intra_mb;

  assign core_take = (state_q == StIdle) && in_full && ipe_full && slot_free && !pic_start_i;
  assign {div6, rem6} = qp_div6_rem6(token_q.qp);
  assign chroma_qp_value = chroma_qp(int'(token_q.qp) + int'(pic_i.cmd.seq.chroma_qp_offset));
  assign {chroma_div6, chroma_rem6} = qp_div6_rem6(chroma_qp_value);
  assign intra_mb = (type_q == MbI4x4) || (type_q == MbI8x8) || (type_q == MbI16x16);

  // Neighbour state
  logic left_avail, up_avail, up_right_avail, up_left_avail;
  row_entry_t up_q;
  // The upper-right and upper-left entries are whole row-store words, and only the
  // fields at those corners are read
  /* verilator lint_off UNUSEDSIGNAL */
  row_entry_t up_right_q;
  row_entry_t up_left_q;
  /* verilator lint_on UNUSEDSIGNAL */
  left_entry_t left_q;
  logic row_re;
  logic [ColWidth-1:0] row_raddr;
  row_entry_t row_rdata;
  logic row_we;
  logic [ColWidth-1:0] row_waddr;
  row_entry_t row_wdata;

  assign left_avail = avail_left(token_q);
  assign up_avail = avail_up(token_q, pic_i.width_mbs);
  assign up_right_avail = avail_up_right(token_q, pic_i.width_mbs);
  assign up_left_avail = avail_up_left(token_q, pic_i.width_mbs);

  kul_ram_1r1w #(
      .Depth(Columns),
      .Width($bits(row_entry_t))
  ) u_row_store (
      .clk_i  (clk_i),
      .we_i   (row_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata)
  );

  assign row_re = (state_q == StRowUp) || (state_q == StRowUpRight);
  assign row_raddr = (state_q == StRowUp) ? ColWidth'(token_q.x) :
                     ColWidth'(token_q.x + mb_x_t'(1));

  // Motion vector predictors
  mv_t [3:0] mvp;
  mv_t skip_mv;

  kul_rec_mvp u_mvp (
      .clk_i           (clk_i),
      .part_i          (part_q),
      .mv_i            (part_mv_q[2:0]),
      .left_avail_i    (left_avail),
      .left_intra_i    (left_q.intra),
      .left_q1_i       (left_q.q1),
      .left_q3_i       (left_q.q3),
      .up_avail_i      (up_avail),
      .up_intra_i      (up_q.intra),
      .up_q2_i         (up_q.q2),
      .up_q3_i         (up_q.q3),
      .up_right_avail_i(up_right_avail),
      .up_right_intra_i(up_right_q.intra),
      .up_right_q2_i   (up_right_q.q2),
      .up_left_avail_i (up_left_avail),
      .up_left_intra_i (up_left_q.intra),
      .up_left_q3_i    (up_left_q.q3),
      .mvp_o           (mvp),
      .skip_mv_o       (skip_mv)
  );

  // ---------------------------------------------------------------------------
  // Block access
  // ---------------------------------------------------------------------------
  function automatic logic [15:0][7:0] get_block4(input mb_pix_t pix, input logic [1:0] plane,
                                                  input logic [3:0] blk);
    logic [15:0][7:0] out;
    logic [7:0] pos;
    pos = blk4_pos(blk);
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        if (plane == 2'd0) begin
          out[4*r+c] = pix[pos[7:4]+4'(r)][pos[3:0]+4'(c)];
        end else begin
          out[4*r+c] = pix[5'd16+5'({blk[1], 2'b00})+5'(r)][{blk[0], 2'b00, 1'b0} + 4'(2 * c) +
                           4'(plane - 2'd1)];
        end
      end
    end
    return out;
  endfunction

  function automatic logic [63:0][7:0] get_block8(input mb_pix_t pix, input logic [1:0] b8);
    logic [63:0][7:0] out;
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        out[8*r+c] = pix[{b8[1], 3'(r)}][{b8[0], 3'(c)}];
      end
    end
    return out;
  endfunction

  // I_PCM block of 16 samples: luma rows 0 to 15, then Cb and Cr two rows a block
  function automatic level_t [15:0] pcm_block(input mb_pix_t pix, input logic [4:0] index);
    level_t [15:0] out;
    for (int i = 0; i < 16; i++) begin
      logic [3:0] lane;
      lane = 4'(i);
      if (!index[4]) begin
        out[i] = level_t'({8'd0, pix[index][lane]});
      end else begin
        out[i] = level_t'({8'd0, pix[5'd16+5'({index[1:0], lane[3]})][{lane[2:0], index[2]}]});
      end
    end
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Transform engine, DC paths and transform size
  // ---------------------------------------------------------------------------
  logic eng_valid;
  logic eng_ready;
  xform_op_t eng_op;
  res_t [63:0] eng_res;
  logic eng_dc_valid;
  // The engine returns the whole operation with each result, and each consumer reads
  // the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  xform_op_t eng_dc_op;
  coef_t eng_dc;
  logic eng_lvl_valid;
  xform_op_t eng_lvl_op;
  logic [1:0] eng_lvl_quarter;
  level_t [15:0] eng_lvl;
  logic eng_resid_valid;
  xform_op_t eng_resid_op;
  /* verilator lint_on UNUSEDSIGNAL */
  resid_t [63:0] eng_resid;
  logic eng_busy;

  kul_rec_xform u_xform (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (eng_valid),
      .in_ready_o   (eng_ready),
      .in_op_i      (eng_op),
      .in_res_i     (eng_res),
      .dc_valid_o   (eng_dc_valid),
      .dc_op_o      (eng_dc_op),
      .dc_o         (eng_dc),
      .lvl_valid_o  (eng_lvl_valid),
      .lvl_op_o     (eng_lvl_op),
      .lvl_quarter_o(eng_lvl_quarter),
      .lvl_o        (eng_lvl),
      .resid_valid_o(eng_resid_valid),
      .resid_op_o   (eng_resid_op),
      .resid_o      (eng_resid),
      .busy_o       (eng_busy)
  );

  logic dc_start;
  logic dc_busy;
  logic dc_done;
  level_t [15:0] dc_luma_level;
  level_t [1:0][3:0] dc_chroma_level;
  deq_t [15:0] dc_luma;
  deq_t [1:0][3:0] dc_chroma;

  kul_rec_dc u_dc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .collect_valid_i(eng_dc_valid),
      .collect_plane_i(eng_dc_op.plane),
      .collect_blk_i  (eng_dc_op.blk),
      .collect_dc_i   (eng_dc),
      .start_i        (dc_start),
      .chroma_i       (state_q == StChromaDcRun),
      .luma_rem6_i    (rem6),
      .luma_div6_i    (div6),
      .chroma_rem6_i  (chroma_rem6),
      .chroma_div6_i  (chroma_div6),
      .intra_i        (intra_mb),
      .busy_o         (dc_busy),
      .done_o         (dc_done),
      .luma_level_o   (dc_luma_level),
      .chroma_level_o (dc_chroma_level),
      .luma_dc_o      (dc_luma),
      .chroma_dc_o    (dc_chroma)
  );

  logic tsize_start;
  logic tsize_valid;
  res_t [63:0] tsize_res;
  logic tsize_done;
  logic tsize_use_8x8;

  kul_rec_tsize u_tsize (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (tsize_start),
      .in_valid_i(tsize_valid),
      .in_res_i  (tsize_res),
      .done_o    (tsize_done),
      .use_8x8_o (tsize_use_8x8)
  );

  // ---------------------------------------------------------------------------
  // Intra prediction
  // ---------------------------------------------------------------------------
  logic [3:0] blk_q;
  logic block8;
  logic [3:0] blk_x0, blk_y0;
  logic [3:0] blk_mode;
  logic [15:0][7:0] nb_top;
  logic [7:0][7:0] nb_left;
  logic [7:0] nb_corner;
  logic nb_top_avail, nb_left_avail, nb_corner_avail, nb_top_right_avail;
  logic [15:0][7:0] pred4;
  logic [63:0][7:0] pred8;

  assign block8   = (type_q == MbI8x8);
  assign blk_x0   = block8 ? {blk_q[0], 3'b000} : blk4_pos(blk_q) [3:0];
  assign blk_y0   = block8 ? {blk_q[1], 3'b000} : blk4_pos(blk_q) [7:4];
  assign blk_mode = block8 ? ipe_cur_q.i8_modes[blk_q[1:0]] : ipe_cur_q.i4_modes[blk_q];

  // Neighbours of the current 4x4 or 8x8 block with the upper-right substitution
  always_comb begin
    int size;
    size = block8 ? 8 : 4;
    nb_top_avail = (blk_y0 != '0) || up_avail;
    nb_left_avail = (blk_x0 != '0) || left_avail;
    if (blk_x0 == '0 && blk_y0 == '0) nb_corner_avail = up_left_avail;
    else if (blk_x0 == '0) nb_corner_avail = left_avail;
    else if (blk_y0 == '0) nb_corner_avail = up_avail;
    else nb_corner_avail = 1'b1;
    if (block8) begin
      case (blk_q[1:0])
        2'd0: nb_top_right_avail = up_avail;
        2'd1: nb_top_right_avail = up_right_avail;
        2'd2: nb_top_right_avail = 1'b1;
        default: nb_top_right_avail = 1'b0;
      endcase
    end else if (blk_q == 4'd3 || blk_q == 4'd7 || blk_q == 4'd11 || blk_q == 4'd13 ||
                 blk_q == 4'd15) begin
      nb_top_right_avail = 1'b0;
    end else if (blk_y0 == '0) begin
      nb_top_right_avail = (blk_x0 == 4'd12) ? up_right_avail : up_avail;
    end else begin
      nb_top_right_avail = 1'b1;
    end

    nb_top = '0;
    for (int i = 0; i < 16; i++) begin
      logic [4:0] x;
      x = 5'(blk_x0) + 5'(i);
      if (i < size || nb_top_right_avail) begin
        if (blk_y0 == '0) begin
          nb_top[i] = x[4] ? up_right_q.luma[x[3:0]] : up_q.luma[x[3:0]];
        end else begin
          nb_top[i] = rec_q[blk_y0-4'd1][x[3:0]];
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
      nb_left[i] = (blk_x0 == '0) ? left_q.luma[y] : rec_q[y][blk_x0-4'd1];
    end

    if (blk_x0 == '0 && blk_y0 == '0) nb_corner = up_left_q.luma[15];
    else if (blk_x0 == '0) nb_corner = left_q.luma[blk_y0-4'd1];
    else if (blk_y0 == '0) nb_corner = up_q.luma[blk_x0-4'd1];
    else nb_corner = rec_q[blk_y0-4'd1][blk_x0-4'd1];
  end

  kul_rec_ipred_nxn #(
      .N(4)
  ) u_ipred4 (
      .clk_i         (clk_i),
      .mode_i        (blk_mode),
      .top_i         (nb_top[7:0]),
      .left_i        (nb_left[3:0]),
      .corner_i      (nb_corner),
      .top_avail_i   (nb_top_avail),
      .left_avail_i  (nb_left_avail),
      .corner_avail_i(nb_corner_avail),
      .pred_o        (pred4)
  );

  kul_rec_ipred_nxn #(
      .N(8)
  ) u_ipred8 (
      .clk_i         (clk_i),
      .mode_i        (blk_mode),
      .top_i         (nb_top),
      .left_i        (nb_left),
      .corner_i      (nb_corner),
      .top_avail_i   (nb_top_avail),
      .left_avail_i  (nb_left_avail),
      .corner_avail_i(nb_corner_avail),
      .pred_o        (pred8)
  );

  // 16x16 and chroma rows
  logic [15:0][7:0] pred_row;
  logic [1:0][7:0][7:0] chroma_top;
  logic [1:0][7:0] chroma_corner;
  logic pred_chroma;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 8; k++) chroma_top[p][k] = up_q.chroma[2*k+p];
      chroma_corner[p] = up_left_q.chroma[14+p];
    end
  end

  assign pred_chroma = (state_q == StChromaPred);

  kul_rec_ipred16 u_ipred16 (
      .clk_i          (clk_i),
      .chroma_i       (pred_chroma),
      .mode_i         (pred_chroma ? ipe_cur_q.chroma_mode : ipe_cur_q.i16_mode),
      .row_i          (4'(count_q - 5'd1)),
      .luma_top_i     (up_q.luma),
      .luma_left_i    (left_q.luma),
      .luma_corner_i  (up_left_q.luma[15]),
      .chroma_top_i   (chroma_top),
      .chroma_left_i  (left_q.chroma),
      .chroma_corner_i(chroma_corner),
      .top_avail_i    (up_avail),
      .left_avail_i   (left_avail),
      .row_o          (pred_row)
  );

  // ---------------------------------------------------------------------------
  // Issue to the engine
  // ---------------------------------------------------------------------------
  logic issuing;
  xform_op_t op_base;

  always_comb begin
    op_base = '0;
    op_base.rem6 = rem6;
    op_base.div6 = div6;
    op_base.intra = intra_mb;
  end

  always_comb begin
    logic [63:0][7:0] src_pix;
    logic [63:0][7:0] pred_pix;
    eng_valid = 1'b0;
    eng_op = op_base;
    src_pix = '0;
    pred_pix = '0;
    case (state_q)
      StInterLuma: begin
        if (use_8x8_q) begin
          eng_valid = eng_ready;
          eng_op.kind = OpBlock8;
          eng_op.blk = {2'b00, count_q[1:0]};
          src_pix = get_block8(src_q, count_q[1:0]);
          pred_pix = get_block8(pred_q, count_q[1:0]);
        end else begin
          eng_valid = 1'b1;
          eng_op.kind = OpBlock4;
          eng_op.blk = count_q[3:0];
          src_pix[15:0] = get_block4(src_q, 2'd0, count_q[3:0]);
          pred_pix[15:0] = get_block4(pred_q, 2'd0, count_q[3:0]);
        end
      end
      StLumaDcPass, StLumaAcPass: begin
        eng_valid = 1'b1;
        eng_op.kind = (state_q == StLumaDcPass) ? OpDc4 : OpAc4;
        eng_op.blk = count_q[3:0];
        eng_op.dc = dc_luma[{blk4_pos(count_q[3:0]) [7:6], blk4_pos(count_q[3:0]) [3:2]}];
        src_pix[15:0] = get_block4(src_q, 2'd0, count_q[3:0]);
        pred_pix[15:0] = get_block4(pred_q, 2'd0, count_q[3:0]);
      end
      StBlockIssue: begin
        eng_valid = eng_ready;
        if (block8) begin
          eng_op.kind = OpBlock8;
          eng_op.blk = {2'b00, blk_q[1:0]};
          src_pix = get_block8(src_q, blk_q[1:0]);
          pred_pix = get_block8(pred_q, blk_q[1:0]);
        end else begin
          eng_op.kind = OpBlock4;
          eng_op.blk = blk_q;
          src_pix[15:0] = get_block4(src_q, 2'd0, blk_q);
          pred_pix[15:0] = get_block4(pred_q, 2'd0, blk_q);
        end
      end
      StChromaDcPass, StChromaAcPass: begin
        eng_valid = (state_q == StChromaAcPass) || eng_ready;
        eng_op.kind = (state_q == StChromaDcPass) ? OpDc4 : OpAc4;
        eng_op.plane = count_q[2] ? 2'd2 : 2'd1;
        eng_op.blk = {2'b00, count_q[1:0]};
        eng_op.rem6 = chroma_rem6;
        eng_op.div6 = chroma_div6;
        eng_op.dc = dc_chroma[count_q[2]][count_q[1:0]];
        src_pix[15:0] = get_block4(src_q, count_q[2] ? 2'd2 : 2'd1, {2'b00, count_q[1:0]});
        pred_pix[15:0] = get_block4(pred_q, count_q[2] ? 2'd2 : 2'd1, {2'b00, count_q[1:0]});
      end
      default: eng_valid = 1'b0;
    endcase
    for (int i = 0; i < 64; i++) eng_res[i] = res_t'(src_pix[i]) - res_t'(pred_pix[i]);
  end

  assign issuing = eng_valid && eng_ready;

  // Transform size residuals, one 8x8 block a cycle
  assign tsize_start = (state_q == StDecide);
  assign tsize_valid = (state_q == StTsize);

  always_comb begin
    logic [63:0][7:0] src_pix;
    logic [63:0][7:0] pred_pix;
    src_pix  = get_block8(src_q, count_q[1:0]);
    pred_pix = get_block8(pred_q, count_q[1:0]);
    for (int i = 0; i < 64; i++) tsize_res[i] = res_t'(src_pix[i]) - res_t'(pred_pix[i]);
  end

  // ---------------------------------------------------------------------------
  // Levels, counts and the reconstruction write-back
  // ---------------------------------------------------------------------------
  logic lvl_we;
  logic [4:0] lvl_entry;
  level_t [15:0] lvl_data;
  logic [26:0] nonzero_q;
  logic [15:0][4:0] luma_tc_q;
  logic [1:0][3:0][4:0] chroma_tc_q;
  logic [4:0] lvl_count;
  logic [4:0] lvl_slot;

  always_comb begin
    lvl_count = '0;
    for (int k = 0; k < 16; k++) lvl_count = lvl_count + 5'(eng_lvl[k] != '0);
    if (eng_lvl_op.plane == 2'd0) begin
      lvl_slot = 5'd1 + ((eng_lvl_op.kind == OpBlock8) ?
                         5'({eng_lvl_op.blk[1:0], eng_lvl_quarter}) : 5'(eng_lvl_op.blk));
    end else begin
      lvl_slot = ((eng_lvl_op.plane == 2'd1) ? 5'd19 : 5'd23) + 5'(eng_lvl_op.blk[1:0]);
    end
  end

  logic [4:0] write_index;

  always_comb begin
    lvl_we = 1'b0;
    lvl_entry = lvl_slot;
    lvl_data = eng_lvl;
    write_index = count_q;
    if (eng_lvl_valid) begin
      lvl_we = 1'b1;
    end else if (state_q == StWrite && pcm_q) begin
      lvl_we = (count_q < 5'd24);
      lvl_entry = count_q + 5'd1;
      lvl_data = pcm_block(src_q, count_q);
    end else if (state_q == StWrite && count_q >= 5'd24) begin
      lvl_we = 1'b1;
      case (count_q)
        5'd24: begin
          lvl_entry = 5'd0;
          lvl_data  = dc_luma_level;
        end
        5'd25: begin
          lvl_entry = 5'd17;
          lvl_data = '0;
          lvl_data[3:0] = dc_chroma_level[0];
        end
        default: begin
          lvl_entry = 5'd18;
          lvl_data = '0;
          lvl_data[3:0] = dc_chroma_level[1];
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  qp_t qp_prev_q;
  qp_t qp_pred;
  mb_rec_t rec_out_q;
  logic [26:0] coded_q;

  assign qp_pred = (token_q.addr == token_q.slice_first) ? token_q.qp : qp_prev_q;

  // Final decisions
  logic [15:0] prev_flag;
  logic [15:0][2:0] rem_mode;
  logic [15:0][3:0] intra_modes;
  logic [3:0] cbp_luma;
  logic [1:0] cbp_chroma;
  logic skip_final;
  mb_type_e type_final;
  logic sends_qp;
  qp_t qp_coded;
  logic signed [6:0] qp_diff;
  logic [26:0] coded;

  kul_rec_record u_record (
      .type_i       (type_q),
      .i4_modes_i   (ipe_cur_q.i4_modes),
      .i8_modes_i   (ipe_cur_q.i8_modes),
      .left_avail_i (left_avail),
      .left_modes_i (left_q.modes),
      .up_avail_i   (up_avail),
      .up_modes_i   (up_q.modes),
      .nonzero_i    (nonzero_q),
      .chroma_dc_i  (dc_chroma_level),
      .mv_i         (mv_q[0]),
      .skip_mv_i    (skip_mv),
      .qp_i         (token_q.qp),
      .qp_pred_i    (qp_pred),
      .prev_flag_o  (prev_flag),
      .rem_mode_o   (rem_mode),
      .intra_modes_o(intra_modes),
      .cbp_luma_o   (cbp_luma),
      .cbp_chroma_o (cbp_chroma),
      .skip_o       (skip_final),
      .type_o       (type_final),
      .sends_qp_o   (sends_qp),
      .qp_coded_o   (qp_coded),
      .qp_delta_o   (qp_diff),
      .coded_o      (coded)
  );

  // Size of the coded macroblock for the I_PCM decision
  logic bits_idle;
  logic [15:0] mb_bits;
  logic count_done;
  logic pcm_go;

  kul_rec_bits u_bits (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (core_take),
      .left_avail_i     (left_avail),
      .up_avail_i       (up_avail),
      .left_tc_i        (left_q.tc),
      .up_tc_i          (up_q.tc),
      .left_chroma_tc_i (left_q.chroma_tc),
      .up_chroma_tc_i   (up_q.chroma_tc),
      .luma_tc_i        (luma_tc_q),
      .chroma_tc_i      (chroma_tc_q),
      .blk_valid_i      (eng_lvl_valid),
      .blk_slot_i       (lvl_slot),
      .blk_ac_i         (eng_lvl_op.kind == OpAc4),
      .blk_level_i      (eng_lvl),
      .luma_dc_valid_i  (dc_done && state_q == StLumaDcRun),
      .luma_dc_i        (dc_luma_level),
      .chroma_dc_valid_i(dc_done && state_q == StChromaDcRun),
      .chroma_dc_i      (dc_chroma_level),
      .rec_i            (rec_out_q),
      .idle_o           (bits_idle),
      .bits_o           (mb_bits)
  );

  // The header lengths need three cycles after the record is frozen
  assign count_done = (state_q == StCount) && bits_idle && (count_q >= 5'd3);
  assign pcm_go = count_done && (rec_out_q.mb_type != MbPSkip) && (32'(mb_bits) > MaxMbBits);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic pass_last;

  assign pass_last = (state_q == StChromaDcPass || state_q == StChromaAcPass) ?
                     (count_q == 5'd7) : (count_q == 5'd15);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
      blk_q <= '0;
      dc_start <= 1'b0;
      qp_prev_q <= '0;
      token_q <= '0;
      part_q <= Part16x16;
      part_mv_q <= '0;
      ipe_cur_q <= '0;
      type_q <= MbPSkip;
      mv_q <= '0;
      use_8x8_q <= 1'b0;
      pcm_q <= 1'b0;
      up_q <= '0;
      up_right_q <= '0;
      up_left_q <= '0;
      left_q <= '0;
      nonzero_q <= '0;
      luma_tc_q <= '0;
      chroma_tc_q <= '0;
      rec_out_q <= '0;
      coded_q <= '0;
      final_valid_o <= 1'b0;
      final_o <= '0;
    end else begin
      dc_start <= 1'b0;
      final_valid_o <= 1'b0;

      // Level counts as they come out of the quantizer
      if (eng_lvl_valid) begin
        nonzero_q[lvl_slot] <= (lvl_count != '0);
        if (eng_lvl_op.plane == 2'd0) begin
          luma_tc_q[lvl_slot-5'd1] <= lvl_count;
        end else begin
          chroma_tc_q[eng_lvl_op.plane[1]][eng_lvl_op.blk[1:0]] <= lvl_count;
        end
      end

      case (state_q)
        StIdle: begin
          if (core_take) begin
            state_q <= StRowUp;
            token_q <= in_token;
            part_q <= in_part;
            part_mv_q <= in_mv;
            ipe_cur_q.i4_modes <= ipe_q.i4_modes;
            ipe_cur_q.i8_modes <= ipe_q.i8_modes;
            ipe_cur_q.i16_mode <= ipe_q.i16_mode;
            ipe_cur_q.chroma_mode <= ipe_q.chroma_mode;
            nonzero_q <= '0;
            pcm_q <= 1'b0;
            luma_tc_q <= '0;
            chroma_tc_q <= '0;
            count_q <= '0;
            blk_q <= '0;
            if (!pic_i.p_pic) begin
              if (ipe_q.i16_cost <= ipe_q.i8_cost && ipe_q.i16_cost <= ipe_q.i4_cost) begin
                type_q <= MbI16x16;
              end else if (ipe_q.i8_cost <= ipe_q.i4_cost) begin
                type_q <= MbI8x8;
              end else begin
                type_q <= MbI4x4;
              end
              mv_q <= '0;
            end else if (in_skip) begin
              type_q <= MbP16x16;
              mv_q   <= {4{in_skip_mv}};
            end else begin
              case (in_part)
                Part16x16: type_q <= MbP16x16;
                Part16x8:  type_q <= MbP16x8;
                Part8x16:  type_q <= MbP8x16;
                default:   type_q <= MbP8x8;
              endcase
              mv_q <= quadrants(in_part, in_mv);
            end
            if (in_skip) begin
              part_q <= Part16x16;
              part_mv_q <= {4{in_skip_mv}};
            end
          end
        end

        StRowUp: state_q <= StRowUpRight;

        StRowUpRight: begin
          state_q <= StRowWait;
          up_q <= row_rdata;
        end

        StRowWait: begin
          state_q <= StDecide;
          up_right_q <= row_rdata;
        end

        // The predictor registers settle here
        StDecide: begin
          count_q <= '0;
          if (pic_i.p_pic) begin
            state_q <= StTsize;
          end else if (type_q == MbI16x16) begin
            state_q <= StPred16;
          end else begin
            state_q <= StBlockPred;
          end
        end

        StTsize: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'd3) begin
            state_q <= StTsizeWait;
          end
        end

        StTsizeWait: begin
          if (tsize_done) begin
            use_8x8_q <= tsize_use_8x8;
            count_q   <= '0;
            state_q   <= StInterLuma;
          end
        end

        StInterLuma: begin
          if (issuing) begin
            count_q <= count_q + 5'd1;
            if ((use_8x8_q && count_q == 5'd3) || count_q == 5'd15) begin
              count_q <= '0;
              state_q <= StChromaDcPass;
            end
          end
        end

        StPred16: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'd17) begin
            count_q <= '0;
            state_q <= StLumaDcPass;
          end
        end

        StLumaDcPass: begin
          count_q <= count_q + 5'd1;
          if (pass_last) begin
            state_q <= StLumaDcRun;
          end
        end

        StLumaDcRun: begin
          if (!eng_busy && !dc_busy && !dc_start && count_q != '0) begin
            dc_start <= 1'b1;
            count_q  <= '0;
          end
          if (dc_done) begin
            count_q <= '0;
            state_q <= StLumaAcPass;
          end
        end

        StLumaAcPass: begin
          count_q <= count_q + 5'd1;
          if (pass_last) begin
            count_q <= '0;
            state_q <= StChromaPred;
          end
        end

        // Intra4x4 and Intra8x8 blocks, one at a time through the engine
        StBlockPred: state_q <= StBlockStore;

        StBlockStore: state_q <= StBlockIssue;

        StBlockIssue: begin
          if (issuing) begin
            state_q <= StBlockWait;
          end
        end

        StBlockWait: begin
          if (eng_resid_valid) begin
            blk_q <= blk_q + 4'd1;
            if ((block8 && blk_q == 4'd3) || blk_q == 4'd15) begin
              count_q <= '0;
              state_q <= StChromaPred;
            end else begin
              state_q <= StBlockPred;
            end
          end
        end

        StChromaPred: begin
          if (pic_i.p_pic) begin
            if (!eng_busy) begin
              count_q <= '0;
              state_q <= StChromaDcPass;
            end
          end else begin
            count_q <= count_q + 5'd1;
            if (count_q == 5'd9) begin
              count_q <= '0;
              state_q <= StChromaDcPass;
            end
          end
        end

        StChromaDcPass: begin
          if (issuing) begin
            count_q <= count_q + 5'd1;
            if (pass_last) begin
              state_q <= StChromaDcRun;
            end
          end
        end

        StChromaDcRun: begin
          if (!eng_busy && !dc_busy && !dc_start && count_q != '0) begin
            dc_start <= 1'b1;
            count_q  <= '0;
          end
          if (dc_done) begin
            count_q <= '0;
            state_q <= StChromaAcPass;
          end
        end

        StChromaAcPass: begin
          count_q <= count_q + 5'd1;
          if (pass_last) begin
            count_q <= '0;
            state_q <= StFinish;
          end
        end

        // Wait for the last blocks, then freeze the record
        StFinish: begin
          if (!eng_busy) begin
            state_q <= StCount;
            count_q <= '0;
            coded_q <= coded;
            rec_out_q.token <= token_q;
            rec_out_q.token.qp <= qp_coded;
            rec_out_q.mb_type <= type_final;
            rec_out_q.transform_8x8 <= (type_final == MbI8x8) ||
                                       (!intra_mb && use_8x8_q && cbp_luma != '0);
            rec_out_q.i16_mode <= (type_q == MbI16x16) ? ipe_cur_q.i16_mode : 2'd0;
            rec_out_q.chroma_mode <= intra_mb ? ipe_cur_q.chroma_mode : 2'd0;
            rec_out_q.intra_modes <= intra_modes;
            rec_out_q.prev_intra_flag <= (type_q == MbI4x4 || type_q == MbI8x8) ? prev_flag : '0;
            rec_out_q.rem_intra_mode <= (type_q == MbI4x4 || type_q == MbI8x8) ? rem_mode : '0;
            rec_out_q.mv <= mv_q;
            for (int p = 0; p < 4; p++) begin
              rec_out_q.mvd[p].x <= part_mv_q[p].x - mvp[p].x;
              rec_out_q.mvd[p].y <= part_mv_q[p].y - mvp[p].y;
            end
            if (skip_final || intra_mb) begin
              rec_out_q.mvd <= '0;
            end else if (type_q == MbP16x16) begin
              rec_out_q.mvd[3:1] <= '0;
            end else if (type_q == MbP16x8 || type_q == MbP8x16) begin
              rec_out_q.mvd[3:2] <= '0;
            end
            rec_out_q.cbp <= skip_final ? 6'd0 : {cbp_chroma, cbp_luma};
            rec_out_q.qp_delta <= sends_qp ? qp_diff : 7'sd0;
            rec_out_q.qp_dbf <= qp_coded;
            rec_out_q.luma_tc <= luma_tc_q;
            rec_out_q.chroma_tc <= chroma_tc_q;
          end
        end

        // I_PCM when the coded size is over the limit
        StCount: begin
          if (count_q != '1) count_q <= count_q + 5'd1;
          if (count_done) begin
            state_q <= StWrite;
            count_q <= '0;
          end
          if (pcm_go) begin
            pcm_q <= 1'b1;
            coded_q <= 27'h1FF_FFFE;
            rec_out_q.token.qp <= qp_pred;
            rec_out_q.mb_type <= MbIPcm;
            rec_out_q.transform_8x8 <= 1'b0;
            rec_out_q.i16_mode <= '0;
            rec_out_q.chroma_mode <= '0;
            rec_out_q.intra_modes <= {16{4'd2}};
            rec_out_q.prev_intra_flag <= '0;
            rec_out_q.rem_intra_mode <= '0;
            rec_out_q.mv <= '0;
            rec_out_q.mvd <= '0;
            rec_out_q.cbp <= '0;
            rec_out_q.qp_delta <= '0;
            rec_out_q.qp_dbf <= '0;
            rec_out_q.luma_tc <= {16{5'd16}};
            rec_out_q.chroma_tc <= {8{5'd16}};
          end
        end

        StWrite: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'd26) begin
            state_q <= StCommit;
          end
        end

        StCommit: begin
          state_q <= StIdle;
          final_valid_o <= 1'b1;
          final_o <= rec_out_q;
          qp_prev_q <= rec_out_q.token.qp;
          up_left_q <= up_q;
          for (int r = 0; r < 16; r++) left_q.luma[r] <= rec_q[r][15];
          for (int r = 0; r < 8; r++) begin
            left_q.chroma[0][r] <= rec_q[16+r][14];
            left_q.chroma[1][r] <= rec_q[16+r][15];
          end
          left_q.q1 <= rec_out_q.mv[1];
          left_q.q3 <= rec_out_q.mv[3];
          left_q.intra <= intra_mb || pcm_q;
          left_q.tc <= {
            rec_out_q.luma_tc[15], rec_out_q.luma_tc[13], rec_out_q.luma_tc[7], rec_out_q.luma_tc[5]
          };
          for (int p = 0; p < 2; p++) begin
            left_q.chroma_tc[p] <= {rec_out_q.chroma_tc[p][3], rec_out_q.chroma_tc[p][1]};
          end
          left_q.modes <= {
            rec_out_q.intra_modes[15],
            rec_out_q.intra_modes[13],
            rec_out_q.intra_modes[7],
            rec_out_q.intra_modes[5]
          };
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Working pixels
  always_ff @(posedge clk_i) begin
    if (core_take) begin
      src_q  <= in_src;
      pred_q <= in_pred;
    end
    if (pcm_go) begin
      rec_q <= src_q;
    end
    if (state_q == StPred16 && count_q >= 5'd2) begin
      pred_q[count_q-5'd2] <= pred_row;
    end
    if (state_q == StChromaPred && !pic_i.p_pic && count_q >= 5'd2) begin
      pred_q[5'd16+count_q-5'd2] <= pred_row;
    end
    if (state_q == StBlockStore) begin
      if (block8) begin
        for (int r = 0; r < 8; r++) begin
          for (int c = 0; c < 8; c++) begin
            pred_q[{blk_q[1], 3'(r)}][{blk_q[0], 3'(c)}] <= pred8[8*r+c];
          end
        end
      end else begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            pred_q[blk_y0+4'(r)][blk_x0+4'(c)] <= pred4[4*r+c];
          end
        end
      end
    end
    if (eng_resid_valid) begin
      if (eng_resid_op.kind == OpBlock8) begin
        for (int r = 0; r < 8; r++) begin
          for (int c = 0; c < 8; c++) begin
            rec_q[{eng_resid_op.blk[1], 3'(r)}][{eng_resid_op.blk[0], 3'(c)}] <=
                recon_pixel(pred_q[{eng_resid_op.blk[1], 3'(r)}][{eng_resid_op.blk[0], 3'(c)}],
                            eng_resid[8*r+c]);
          end
        end
      end else if (eng_resid_op.plane == 2'd0) begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            rec_q[blk4_pos(
                eng_resid_op.blk
            ) [7:4]+4'(r)][blk4_pos(
                eng_resid_op.blk
            ) [3:0]+4'(c)] <= recon_pixel(
                pred_q[blk4_pos(
                    eng_resid_op.blk
                ) [7:4]+4'(r)][blk4_pos(
                    eng_resid_op.blk
                ) [3:0]+4'(c)],
                eng_resid[4*r+c]
            );
          end
        end
      end else begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            logic [4:0] row;
            logic [3:0] col;
            row = 5'd16 + 5'({eng_resid_op.blk[1], 2'b00}) + 5'(r);
            col = {eng_resid_op.blk[0], 3'b000} + 4'(2 * c) + 4'(eng_resid_op.plane[1]);
            rec_q[row][col] <= recon_pixel(pred_q[row][col], eng_resid[4*r+c]);
          end
        end
      end
    end
  end

  // Row store write at commit
  assign row_we = (state_q == StCommit);
  assign row_waddr = ColWidth'(token_q.x);

  always_comb begin
    row_wdata.luma = rec_q[15];
    row_wdata.chroma = rec_q[23];
    row_wdata.q2 = rec_out_q.mv[2];
    row_wdata.q3 = rec_out_q.mv[3];
    row_wdata.intra = intra_mb || pcm_q;
    row_wdata.tc = {
      rec_out_q.luma_tc[15], rec_out_q.luma_tc[14], rec_out_q.luma_tc[11], rec_out_q.luma_tc[10]
    };
    for (int p = 0; p < 2; p++) begin
      row_wdata.chroma_tc[p] = {rec_out_q.chroma_tc[p][3], rec_out_q.chroma_tc[p][2]};
    end
    row_wdata.modes = {
      rec_out_q.intra_modes[15],
      rec_out_q.intra_modes[14],
      rec_out_q.intra_modes[11],
      rec_out_q.intra_modes[10]
    };
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  kul_rec_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lvl_we_i      (lvl_we),
      .lvl_entry_i   (lvl_entry),
      .lvl_data_i    (lvl_data),
      .beat_we_i     (state_q == StWrite && count_q < 5'd24),
      .beat_index_i  (write_index),
      .beat_data_i   (rec_q[write_index]),
      .commit_i      (state_q == StCommit),
      .commit_rec_i  (rec_out_q),
      .commit_coded_i(coded_q),
      .slot_free_o   (slot_free),
      .ec_rec_valid_o(ec_rec_valid_o),
      .ec_rec_ready_i(ec_rec_ready_i),
      .ec_rec_o      (ec_rec_o),
      .ec_blk_valid_o(ec_blk_valid_o),
      .ec_blk_ready_i(ec_blk_ready_i),
      .ec_blk_o      (ec_blk_o),
      .dbf_valid_o   (dbf_valid_o),
      .dbf_ready_i   (dbf_ready_i),
      .dbf_rec_o     (dbf_rec_o),
      .dbf_beat_o    (dbf_beat_o)
  );

`ifndef SYNTHESIS
  issue_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_valid |-> eng_ready)
  else $error("kul_rec: engine issue refused");
  one_final_per_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_valid_o |-> (state_q == StIdle))
  else $error("kul_rec: final record outside idle");
`endif

endmodule
