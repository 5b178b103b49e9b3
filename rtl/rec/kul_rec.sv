// Reconstruction stage. It joins the refine and intra estimation results of a
// macroblock, makes the mode decision, and runs the residual through the transform
// engine block by block, predicting intra blocks from its own reconstruction. When the
// macroblock is finished its record is published on the final bus and handed with the
// levels and the reconstruction to the output buffer for kul_ec and kul_dbf. A macroblock
// whose coded size exceeds MaxMbBits goes out as I_PCM instead, and a token with forced
// set skips the transform and leaves as P_Skip or as Intra16x16 DC without levels.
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

  // ---------------------------------------------------------------------------
  // Input join
  // ---------------------------------------------------------------------------
  logic in_full;
  mb_token_t in_token;
  part_e in_part;
  mv_t [3:0] in_mv;
  mv_t in_skip_mv;
  logic in_skip;
  logic in_intra;
  mb_type_e in_intra_type;
  mb_pix_t in_src;
  mb_pix_t in_pred;
  logic ipe_full;
  // The intra result arrives in order, so its own token is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  ipe_result_t ipe_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_take;
  logic force_valid;
  logic force_skip;

  kul_rec_in u_in (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .p_pic_i      (pic_i.p_pic),
      .fme_valid_i  (fme_valid_i),
      .fme_ready_o  (fme_ready_o),
      .fme_result_i (fme_result_i),
      .fme_beat_i   (fme_beat_i),
      .ipe_valid_i  (ipe_valid_i),
      .ipe_ready_o  (ipe_ready_o),
      .ipe_i        (ipe_i),
      .md_valid_o   (md_valid_o),
      .md_o         (md_o),
      .take_i       (core_take),
      .force_valid_i(force_valid),
      .force_skip_i (force_skip),
      .full_o       (in_full),
      .token_o      (in_token),
      .part_o       (in_part),
      .mv_o         (in_mv),
      .skip_mv_o    (in_skip_mv),
      .skip_o       (in_skip),
      .intra_o      (in_intra),
      .intra_type_o (in_intra_type),
      .src_o        (in_src),
      .pred_o       (in_pred),
      .ipe_full_o   (ipe_full),
      .ipe_o        (ipe_q)
  );

  // ---------------------------------------------------------------------------
  // Working macroblock
  // ---------------------------------------------------------------------------
  rec_state_e state_q;
  mb_token_t token_q;
  part_e part_q;
  mv_t [3:0] part_mv_q;
  intra_choice_t ipe_cur_q;
  mb_pix_t src_q;
  mb_pix_t pred_q;
  mb_pix_t rec_q;
  mb_type_e type_q;
  mv_t [3:0] mv_q;
  logic use_8x8_q;
  logic [4:0] count_q;
  logic [3:0] blk_q;
  logic dc_start;
  logic slot_free;
  logic count_done;
  logic pcm_go;

  logic [2:0] rem6;
  logic [3:0] div6;
  logic [2:0] chroma_rem6;
  logic [3:0] chroma_div6;
  qp_t chroma_qp_value;
  logic intra_mb;
  logic block8;
  logic forced_dc;

  assign core_take = (state_q == StIdle) && in_full && ipe_full && slot_free && !pic_start_i;
  assign {div6, rem6} = qp_div6_rem6(token_q.qp);
  assign chroma_qp_value = chroma_qp(int'(token_q.qp) + int'(pic_i.cmd.seq.chroma_qp_offset));
  assign {chroma_div6, chroma_rem6} = qp_div6_rem6(chroma_qp_value);
  assign forced_dc = token_q.forced && (state_q == StPred16) && (count_q == 5'd17);

  // Neighbour state
  logic left_avail, up_avail, up_right_avail, up_left_avail;
  row_entry_t up_q;
  // The upper-right and upper-left entries are whole row-store words, and only the
  // fields at those corners are read. The counts and modes of the left entry are read
  // in kul_rec_result.
  /* verilator lint_off UNUSEDSIGNAL */
  row_entry_t up_right_q;
  row_entry_t up_left_q;
  left_entry_t left_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_re;
  logic [ColWidth-1:0] row_raddr;
  row_entry_t row_rdata;
  logic row_we;
  logic [ColWidth-1:0] row_waddr;
  row_entry_t row_wdata;

  // Availability is decided from the incoming token as it is taken, so the slice and
  // width compares do not sit in front of the vector prediction
  kul_neighbour_avail u_avail (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (core_take),
      .token_i    (in_token),
      .width_mbs_i(pic_i.width_mbs),
      .left_o     (left_avail),
      .up_o       (up_avail),
      .up_right_o (up_right_avail),
      .up_left_o  (up_left_avail)
  );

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
  assign row_we = (state_q == StCommit);
  assign row_waddr = ColWidth'(token_q.x);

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

  // Forced candidate against the final P_Skip vector
  assign force_valid = (state_q == StForceSkip);
  assign force_skip  = (mv_q[0] == skip_mv);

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
  logic issuing;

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

  assign tsize_start = (state_q == StDecide);
  assign tsize_valid = (state_q == StTsize);

  kul_rec_issue u_issue (
      .state_i      (state_q),
      .count_i      (count_q[3:0]),
      .blk_i        (blk_q),
      .block8_i     (block8),
      .use_8x8_i    (use_8x8_q),
      .src_i        (src_q),
      .pred_i       (pred_q),
      .rem6_i       (rem6),
      .div6_i       (div6),
      .chroma_rem6_i(chroma_rem6),
      .chroma_div6_i(chroma_div6),
      .intra_i      (intra_mb),
      .eng_ready_i  (eng_ready),
      .dc_luma_i    (dc_luma),
      .dc_chroma_i  (dc_chroma),
      .eng_valid_o  (eng_valid),
      .eng_op_o     (eng_op),
      .eng_res_o    (eng_res),
      .tsize_res_o  (tsize_res)
  );

  assign issuing = eng_valid && eng_ready;

  // ---------------------------------------------------------------------------
  // Intra prediction and the working pixels
  // ---------------------------------------------------------------------------
  logic [3:0] blk_x0, blk_y0;
  logic [15:0][7:0] pred4;
  logic [63:0][7:0] pred8;
  logic [15:0][7:0] pred_row;
  logic pred_chroma;

  assign pred_chroma = (state_q == StChromaPred);

  kul_rec_nbr u_nbr (
      .clk_i           (clk_i),
      .block8_i        (block8),
      .blk_i           (blk_q),
      .modes_i         (ipe_cur_q),
      .chroma_i        (pred_chroma),
      .row_i           (4'(count_q - 5'd1)),
      .rec_luma_i      (rec_q[15:0]),
      .up_luma_i       (up_q.luma),
      .up_chroma_i     (up_q.chroma),
      .up_right_luma_i (up_right_q.luma),
      .up_left_luma_i  (up_left_q.luma[15]),
      .up_left_chroma_i(up_left_q.chroma[15:14]),
      .left_luma_i     (left_q.luma),
      .left_chroma_i   (left_q.chroma),
      .left_avail_i    (left_avail),
      .up_avail_i      (up_avail),
      .up_right_avail_i(up_right_avail),
      .up_left_avail_i (up_left_avail),
      .blk_x0_o        (blk_x0),
      .blk_y0_o        (blk_y0),
      .pred4_o         (pred4),
      .pred8_o         (pred8),
      .pred_row_o      (pred_row)
  );

  kul_rec_pix u_pix (
      .clk_i         (clk_i),
      .take_i        (core_take),
      .src_i         (in_src),
      .pred_i        (in_pred),
      .pcm_i         (pcm_go),
      .state_i       (state_q),
      .count_i       (count_q),
      .intra_chroma_i(intra_mb),
      .copy_i        (token_q.forced && (state_q == StFinish)),
      .pred_row_i    (pred_row),
      .block8_i      (block8),
      .blk_i         (blk_q[1:0]),
      .blk_x0_i      (blk_x0),
      .blk_y0_i      (blk_y0),
      .pred4_i       (pred4),
      .pred8_i       (pred8),
      .resid_valid_i (eng_resid_valid),
      .resid_kind_i  (eng_resid_op.kind),
      .resid_plane_i (eng_resid_op.plane),
      .resid_blk_i   (eng_resid_op.blk),
      .resid_i       (eng_resid),
      .src_o         (src_q),
      .pred_o        (pred_q),
      .rec_o         (rec_q)
  );

  // ---------------------------------------------------------------------------
  // Record, size, final state and output buffer
  // ---------------------------------------------------------------------------
  kul_rec_result u_result (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .p_pic_i          (pic_i.p_pic),
      .state_i          (state_q),
      .count_i          (count_q),
      .take_i           (core_take),
      .eng_busy_i       (eng_busy),
      .token_i          (token_q),
      .type_i           (type_q),
      .intra_i          (intra_mb),
      .use_8x8_i        (use_8x8_q),
      .modes_i          (ipe_cur_q),
      .mv_i             (mv_q),
      .part_mv_i        (part_mv_q),
      .mvp_i            (mvp),
      .skip_mv_i        (skip_mv),
      .left_avail_i     (left_avail),
      .up_avail_i       (up_avail),
      .up_i             (up_q),
      .lvl_valid_i      (eng_lvl_valid),
      .lvl_kind_i       (eng_lvl_op.kind),
      .lvl_plane_i      (eng_lvl_op.plane),
      .lvl_blk_i        (eng_lvl_op.blk),
      .lvl_quarter_i    (eng_lvl_quarter),
      .lvl_i            (eng_lvl),
      .luma_dc_valid_i  ((dc_done && state_q == StLumaDcRun) || forced_dc),
      .chroma_dc_valid_i(dc_done && state_q == StChromaDcRun),
      .dc_luma_level_i  (dc_luma_level),
      .dc_chroma_level_i(dc_chroma_level),
      .src_i            (src_q),
      .rec_i            (rec_q),
      .count_done_o     (count_done),
      .pcm_go_o         (pcm_go),
      .left_o           (left_q),
      .up_left_o        (up_left_q),
      .row_wdata_o      (row_wdata),
      .final_valid_o    (final_valid_o),
      .final_o          (final_o),
      .slot_free_o      (slot_free),
      .ec_rec_valid_o   (ec_rec_valid_o),
      .ec_rec_ready_i   (ec_rec_ready_i),
      .ec_rec_o         (ec_rec_o),
      .ec_blk_valid_o   (ec_blk_valid_o),
      .ec_blk_ready_i   (ec_blk_ready_i),
      .ec_blk_o         (ec_blk_o),
      .dbf_valid_o      (dbf_valid_o),
      .dbf_ready_i      (dbf_ready_i),
      .dbf_rec_o        (dbf_rec_o),
      .dbf_beat_o       (dbf_beat_o)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  kul_rec_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .p_pic_i          (pic_i.p_pic),
      .take_i           (core_take),
      .in_token_i       (in_token),
      .in_part_i        (in_part),
      .in_mv_i          (in_mv),
      .in_skip_mv_i     (in_skip_mv),
      .in_skip_i        (in_skip),
      .in_intra_i       (in_intra),
      .in_intra_type_i  (in_intra_type),
      .ipe_i            (ipe_q),
      .row_rdata_i      (row_rdata),
      .skip_mv_i        (skip_mv),
      .tsize_done_i     (tsize_done),
      .tsize_use_8x8_i  (tsize_use_8x8),
      .issuing_i        (issuing),
      .eng_busy_i       (eng_busy),
      .dc_busy_i        (dc_busy),
      .dc_done_i        (dc_done),
      .eng_resid_valid_i(eng_resid_valid),
      .count_done_i     (count_done),
      .state_o          (state_q),
      .count_o          (count_q),
      .blk_o            (blk_q),
      .dc_start_o       (dc_start),
      .token_o          (token_q),
      .part_o           (part_q),
      .part_mv_o        (part_mv_q),
      .modes_o          (ipe_cur_q),
      .type_o           (type_q),
      .mv_o             (mv_q),
      .use_8x8_o        (use_8x8_q),
      .intra_o          (intra_mb),
      .block8_o         (block8),
      .up_o             (up_q),
      .up_right_o       (up_right_q)
  );


`ifndef SYNTHESIS
  issue_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_valid |-> eng_ready)
  else $error("kul_rec: engine issue refused");
  one_final_per_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_valid_o |-> (state_q == StIdle))
  else $error("kul_rec: final record outside idle");
  logic block_store;
  assign block_store = (state_q == StBlockStore);
  block_held_for_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_store |-> $stable(blk_q))
  else $error("kul_rec: block changed between selection and store");
`endif

endmodule
