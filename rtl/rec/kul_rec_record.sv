// Final coding decisions of a macroblock once its levels are known: intra mode prediction
// from final neighbours, coded block pattern, the P_Skip conversion and the coded QP.
module kul_rec_record
  import kul_pkg::*;
(
    input  mb_type_e                type_i,
    input  logic        [15:0][3:0] i4_modes_i,
    input  logic        [ 3:0][3:0] i8_modes_i,
    input  logic                    left_avail_i,
    input  logic        [ 3:0][3:0] left_modes_i,
    input  logic                    up_avail_i,
    input  logic        [ 3:0][3:0] up_modes_i,
    input  logic        [26:0]      nonzero_i,
    input  level_t      [ 1:0][3:0] chroma_dc_i,
    input  mv_t                     mv_i,
    input  mv_t                     skip_mv_i,
    input  qp_t                     qp_i,
    input  qp_t                     qp_pred_i,
    output logic        [15:0]      prev_flag_o,
    output logic        [15:0][2:0] rem_mode_o,
    output logic        [15:0][3:0] intra_modes_o,
    output logic        [ 3:0]      cbp_luma_o,
    output logic        [ 1:0]      cbp_chroma_o,
    output logic                    skip_o,
    output mb_type_e                type_o,
    output logic                    sends_qp_o,
    output qp_t                     qp_coded_o,
    output logic signed [ 6:0]      qp_delta_o,
    output logic        [26:0]      coded_o
);

  import kul_rec_pkg::blk4_pos;

  logic signed [7:0] difference;

  // Intra mode prediction from final neighbours (8.3.1.1 and 8.3.2.1)
  always_comb begin
    prev_flag_o = '0;
    rem_mode_o = '0;
    intra_modes_o = {16{4'd2}};
    if (type_i == MbI4x4) begin
      intra_modes_o = i4_modes_i;
    end else if (type_i == MbI8x8) begin
      for (int b = 0; b < 16; b++) intra_modes_o[b] = i8_modes_i[b/4];
    end
    for (int b = 0; b < 16; b++) begin
      logic [3:0] x, y, size, mode_a, mode_b, predicted, mode;
      logic a_ok, b_ok;
      logic [7:0] pos;
      if (type_i == MbI8x8) begin
        pos  = {1'(b / 2), 3'b000, 1'(b % 2), 3'b000};
        size = 4'd8;
      end else begin
        pos  = blk4_pos(4'(b));
        size = 4'd4;
      end
      x = pos[3:0];
      y = pos[7:4];
      a_ok = (x != '0) || left_avail_i;
      b_ok = (y != '0) || up_avail_i;
      mode_a = left_modes_i[y[3:2]];
      mode_b = up_modes_i[x[3:2]];
      for (int k = 0; k < 16; k++) begin
        if (x != '0 && blk4_pos(4'(k)) == {y, x - size}) mode_a = intra_modes_o[k];
        if (y != '0 && blk4_pos(4'(k)) == {y - size, x}) mode_b = intra_modes_o[k];
      end
      predicted = (!a_ok || !b_ok) ? 4'd2 : ((mode_a < mode_b) ? mode_a : mode_b);
      mode = (type_i == MbI8x8) ? i8_modes_i[b%4] : intra_modes_o[b];
      if (type_i != MbI8x8 || b < 4) begin
        prev_flag_o[b] = (mode == predicted);
        rem_mode_o[b]  = (mode < predicted) ? mode[2:0] : 3'(mode - 4'd1);
      end
    end
  end

  // Coded block pattern and the final type

  always_comb begin
    for (int b = 0; b < 4; b++) cbp_luma_o[b] = |nonzero_i[1+4*b+:4];
    if (type_i == MbI16x16) cbp_luma_o = (|nonzero_i[16:1]) ? 4'hf : 4'h0;
    if (|nonzero_i[26:19]) cbp_chroma_o = 2'd2;
    else if (|chroma_dc_i) cbp_chroma_o = 2'd1;
    else cbp_chroma_o = 2'd0;

    skip_o = (type_i == MbP16x16) && (mv_i == skip_mv_i) && (cbp_luma_o == '0) &&
                 (cbp_chroma_o == '0);
    type_o = skip_o ? MbPSkip : type_i;
    sends_qp_o = (type_o == MbI16x16) ||
               ((type_o != MbPSkip) && ({cbp_chroma_o, cbp_luma_o} != '0));
    qp_coded_o = sends_qp_o ? qp_i : qp_pred_i;
    difference = signed'({2'b00, qp_i}) - signed'({2'b00, qp_pred_i});
    if (difference > 8'sd25) difference = difference - 8'sd52;
    else if (difference < -8'sd26) difference = difference + 8'sd52;
    qp_delta_o = difference[6:0];

    coded_o = '0;
    if (type_o != MbPSkip) begin
      if (type_o == MbI16x16) begin
        coded_o[0] = 1'b1;
        if (cbp_luma_o != '0) coded_o[16:1] = '1;
      end else begin
        for (int b = 0; b < 4; b++) coded_o[1+4*b+:4] = {4{cbp_luma_o[b]}};
      end
      if (cbp_chroma_o != '0) coded_o[18:17] = 2'b11;
      if (cbp_chroma_o == 2'd2) coded_o[26:19] = '1;
    end
  end

endmodule
