// Output side of kul_rec. It counts the levels as they leave the quantizer, freezes the
// record, measures the coded size and falls back to I_PCM above MaxMbBits, then publishes
// the final state (final bus, left state, row store word) and hands the macroblock to the
// output buffer for kul_ec and kul_dbf. A forced macroblock has no levels and keeps QPpred.
module kul_rec_result
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      p_pic_i,
    input  rec_state_e                state_i,
    input  logic          [ 4:0]      count_i,
    input  logic                      take_i,
    input  logic                      eng_busy_i,
    input  mb_token_t                 token_i,
    input  mb_type_e                  type_i,
    input  logic                      intra_i,
    input  logic                      use_8x8_i,
    input  intra_choice_t             modes_i,
    input  mv_t           [ 3:0]      mv_i,
    input  mv_t           [ 3:0]      part_mv_i,
    input  mv_t           [ 3:0]      mvp_i,
    input  mv_t                       skip_mv_i,
    input  logic                      left_avail_i,
    input  logic                      up_avail_i,
    input  row_entry_t                up_i,
    input  logic                      lvl_valid_i,
    input  op_kind_e                  lvl_kind_i,
    input  logic          [ 1:0]      lvl_plane_i,
    input  logic          [ 3:0]      lvl_blk_i,
    input  logic          [ 1:0]      lvl_quarter_i,
    input  level_t        [15:0]      lvl_i,
    input  logic                      luma_dc_valid_i,
    input  logic                      chroma_dc_valid_i,
    input  level_t        [15:0]      dc_luma_level_i,
    input  level_t        [ 1:0][3:0] dc_chroma_level_i,
    input  mb_pix_t                   src_i,
    input  mb_pix_t                   rec_i,
    output logic                      count_done_o,
    output logic                      pcm_go_o,
    output left_entry_t               left_o,
    output row_entry_t                up_left_o,
    output row_entry_t                row_wdata_o,
    output logic                      final_valid_o,
    output mb_rec_t                   final_o,
    output logic                      slot_free_o,
    output logic                      ec_rec_valid_o,
    input  logic                      ec_rec_ready_i,
    output mb_rec_t                   ec_rec_o,
    output logic                      ec_blk_valid_o,
    input  logic                      ec_blk_ready_i,
    output coef_blk_t                 ec_blk_o,
    output logic                      dbf_valid_o,
    input  logic                      dbf_ready_i,
    output mb_rec_t                   dbf_rec_o,
    output mb_beat_t                  dbf_beat_o
);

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

  // The DC paths still hold the previous macroblock when a forced one skips them
  level_t [15:0] dc_luma_level;
  level_t [1:0][3:0] dc_chroma_level;

  assign dc_luma_level   = token_i.forced ? '0 : dc_luma_level_i;
  assign dc_chroma_level = token_i.forced ? '0 : dc_chroma_level_i;

  // Levels and counts
  logic lvl_we;
  logic [4:0] lvl_entry;
  level_t [15:0] lvl_data;
  logic [26:0] nonzero_q;
  logic [15:0][4:0] luma_tc_q;
  logic [1:0][3:0][4:0] chroma_tc_q;
  logic [4:0] lvl_count;
  logic [4:0] lvl_slot;
  logic pcm_q;

  always_comb begin
    lvl_count = '0;
    for (int k = 0; k < 16; k++) lvl_count = lvl_count + 5'(lvl_i[k] != '0);
    if (lvl_plane_i == 2'd0) begin
      lvl_slot = 5'd1 + ((lvl_kind_i == OpBlock8) ?
                         5'({lvl_blk_i[1:0], lvl_quarter_i}) : 5'(lvl_blk_i));
    end else begin
      lvl_slot = ((lvl_plane_i == 2'd1) ? 5'd19 : 5'd23) + 5'(lvl_blk_i[1:0]);
    end
  end

  logic [4:0] write_index;

  always_comb begin
    lvl_we = 1'b0;
    lvl_entry = lvl_slot;
    lvl_data = lvl_i;
    write_index = count_i;
    if (lvl_valid_i) begin
      lvl_we = 1'b1;
    end else if (state_i == StWrite && pcm_q) begin
      lvl_we = (count_i < 5'd24);
      lvl_entry = count_i + 5'd1;
      lvl_data = pcm_block(src_i, count_i);
    end else if (state_i == StWrite && count_i >= 5'd24) begin
      lvl_we = 1'b1;
      case (count_i)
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

  // Record
  qp_t qp_prev_q;
  qp_t qp_pred;
  mb_rec_t rec_out_q;
  logic [26:0] coded_q;
  left_entry_t left_q;
  row_entry_t up_left_q;

  assign qp_pred = (token_i.addr == token_i.slice_first) ? token_i.qp : qp_prev_q;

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
      .type_i       (type_i),
      .i4_modes_i   (modes_i.i4_modes),
      .i8_modes_i   (modes_i.i8_modes),
      .left_avail_i (left_avail_i),
      .left_modes_i (left_q.modes),
      .up_avail_i   (up_avail_i),
      .up_modes_i   (up_i.modes),
      .nonzero_i    (nonzero_q),
      .chroma_dc_i  (dc_chroma_level),
      .mv_i         (mv_i[0]),
      .skip_mv_i    (skip_mv_i),
      .qp_i         (token_i.forced ? qp_pred : token_i.qp),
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
      .clear_i          (take_i),
      .p_pic_i          (p_pic_i),
      .left_avail_i     (left_avail_i),
      .up_avail_i       (up_avail_i),
      .left_tc_i        (left_q.tc),
      .up_tc_i          (up_i.tc),
      .left_chroma_tc_i (left_q.chroma_tc),
      .up_chroma_tc_i   (up_i.chroma_tc),
      .luma_tc_i        (luma_tc_q),
      .chroma_tc_i      (chroma_tc_q),
      .blk_valid_i      (lvl_valid_i),
      .blk_slot_i       (lvl_slot),
      .blk_ac_i         (lvl_kind_i == OpAc4),
      .blk_level_i      (lvl_i),
      .luma_dc_valid_i  (luma_dc_valid_i),
      .luma_dc_i        (dc_luma_level),
      .chroma_dc_valid_i(chroma_dc_valid_i),
      .chroma_dc_i      (dc_chroma_level),
      .rec_i            (rec_out_q),
      .idle_o           (bits_idle),
      .bits_o           (mb_bits)
  );

  // The header lengths need three cycles after the record is frozen
  assign count_done = (state_i == StCount) && bits_idle && (count_i >= 5'd3);
  assign pcm_go = count_done && !token_i.forced && (rec_out_q.mb_type != MbPSkip) &&
                  (32'(mb_bits) > MaxMbBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_prev_q <= '0;
      pcm_q <= 1'b0;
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
      final_valid_o <= 1'b0;

      // Level counts as they come out of the quantizer
      if (lvl_valid_i) begin
        nonzero_q[lvl_slot] <= (lvl_count != '0);
        if (lvl_plane_i == 2'd0) begin
          luma_tc_q[lvl_slot-5'd1] <= lvl_count;
        end else begin
          chroma_tc_q[lvl_plane_i[1]][lvl_blk_i[1:0]] <= lvl_count;
        end
      end

      if (take_i) begin
        nonzero_q <= '0;
        pcm_q <= 1'b0;
        luma_tc_q <= '0;
        chroma_tc_q <= '0;
      end

      // Record frozen once the last blocks are out of the engine
      if (state_i == StFinish && !eng_busy_i) begin
        coded_q <= coded;
        rec_out_q.token <= token_i;
        rec_out_q.token.qp <= qp_coded;
        rec_out_q.mb_type <= type_final;
        rec_out_q.transform_8x8 <= (type_final == MbI8x8) ||
                                   (!intra_i && use_8x8_i && cbp_luma != '0);
        rec_out_q.i16_mode <= (type_i == MbI16x16) ? modes_i.i16_mode : 2'd0;
        rec_out_q.chroma_mode <= intra_i ? modes_i.chroma_mode : 2'd0;
        rec_out_q.intra_modes <= intra_modes;
        rec_out_q.prev_intra_flag <= (type_i == MbI4x4 || type_i == MbI8x8) ? prev_flag : '0;
        rec_out_q.rem_intra_mode <= (type_i == MbI4x4 || type_i == MbI8x8) ? rem_mode : '0;
        rec_out_q.mv <= mv_i;
        for (int p = 0; p < 4; p++) begin
          rec_out_q.mvd[p].x <= part_mv_i[p].x - mvp_i[p].x;
          rec_out_q.mvd[p].y <= part_mv_i[p].y - mvp_i[p].y;
        end
        if (skip_final || intra_i) begin
          rec_out_q.mvd <= '0;
        end else if (type_i == MbP16x16) begin
          rec_out_q.mvd[3:1] <= '0;
        end else if (type_i == MbP16x8 || type_i == MbP8x16) begin
          rec_out_q.mvd[3:2] <= '0;
        end
        rec_out_q.cbp <= skip_final ? 6'd0 : {cbp_chroma, cbp_luma};
        rec_out_q.qp_delta <= sends_qp ? qp_diff : 7'sd0;
        rec_out_q.qp_dbf <= qp_coded;
        rec_out_q.luma_tc <= luma_tc_q;
        rec_out_q.chroma_tc <= chroma_tc_q;
      end

      // I_PCM when the coded size is over the limit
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

      // Final state for the macroblocks that follow
      if (state_i == StCommit) begin
        final_valid_o <= 1'b1;
        final_o <= rec_out_q;
        qp_prev_q <= rec_out_q.token.qp;
        up_left_q <= up_i;
        for (int r = 0; r < 16; r++) left_q.luma[r] <= rec_i[r][15];
        for (int r = 0; r < 8; r++) begin
          left_q.chroma[0][r] <= rec_i[16+r][14];
          left_q.chroma[1][r] <= rec_i[16+r][15];
        end
        left_q.q1 <= rec_out_q.mv[1];
        left_q.q3 <= rec_out_q.mv[3];
        left_q.intra <= intra_i || pcm_q;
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
    end
  end

  // Row store word at commit
  always_comb begin
    row_wdata_o.luma = rec_i[15];
    row_wdata_o.chroma = rec_i[23];
    row_wdata_o.q2 = rec_out_q.mv[2];
    row_wdata_o.q3 = rec_out_q.mv[3];
    row_wdata_o.intra = intra_i || pcm_q;
    row_wdata_o.tc = {
      rec_out_q.luma_tc[15], rec_out_q.luma_tc[14], rec_out_q.luma_tc[11], rec_out_q.luma_tc[10]
    };
    for (int p = 0; p < 2; p++) begin
      row_wdata_o.chroma_tc[p] = {rec_out_q.chroma_tc[p][3], rec_out_q.chroma_tc[p][2]};
    end
    row_wdata_o.modes = {
      rec_out_q.intra_modes[15],
      rec_out_q.intra_modes[14],
      rec_out_q.intra_modes[11],
      rec_out_q.intra_modes[10]
    };
  end

  assign count_done_o = count_done;
  assign pcm_go_o = pcm_go;
  assign left_o = left_q;
  assign up_left_o = up_left_q;

  // Output buffer
  kul_rec_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lvl_we_i      (lvl_we),
      .lvl_entry_i   (lvl_entry),
      .lvl_data_i    (lvl_data),
      .beat_we_i     (state_i == StWrite && count_i < 5'd24),
      .beat_index_i  (write_index),
      .beat_data_i   (rec_i[write_index]),
      .commit_i      (state_i == StCommit),
      .commit_rec_i  (rec_out_q),
      .commit_coded_i(coded_q),
      .slot_free_o   (slot_free_o),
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

endmodule
