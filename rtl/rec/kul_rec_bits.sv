// Size of a macroblock's macroblock_layer() for the I_PCM decision. Residual blocks go
// through CAVLC length pipelines as they leave the quantizer, and the lengths are summed
// per 8x8 luma block and per chroma group, so the coded block pattern can pick the groups
// that the syntax carries. The header fields are measured from the frozen record.
module kul_rec_bits
  import kul_pkg::*;
  import kul_cavlc_tables_pkg::cbp_code_num;
  import kul_cavlc_pkg::bit_length;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     p_pic_i,
    input  logic                     left_avail_i,
    input  logic                     up_avail_i,
    input  logic    [ 3:0][4:0]      left_tc_i,
    input  logic    [ 3:0][4:0]      up_tc_i,
    input  logic    [ 1:0][1:0][4:0] left_chroma_tc_i,
    input  logic    [ 1:0][1:0][4:0] up_chroma_tc_i,
    input  logic    [15:0][4:0]      luma_tc_i,
    input  logic    [ 1:0][3:0][4:0] chroma_tc_i,
    input  logic                     blk_valid_i,
    input  logic    [ 4:0]           blk_slot_i,
    input  logic                     blk_ac_i,
    input  level_t  [15:0]           blk_level_i,
    input  logic                     luma_dc_valid_i,
    input  level_t  [15:0]           luma_dc_i,
    input  logic                     chroma_dc_valid_i,
    input  level_t  [ 1:0][3:0]      chroma_dc_i,
    // Only the syntax fields of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_rec_t                  rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     idle_o,
    output logic    [15:0]           bits_o
);

  localparam int unsigned LenLatency = 5;
  localparam int unsigned SumWidth = 16;

  typedef logic [SumWidth-1:0] sum_t;

  // Group of a block: 8x8 luma block 0 to 3, or chroma AC
  localparam logic [2:0] GroupChromaAc = 3'd4;

  // Intra mb_type values follow the five P types in a P slice
  localparam logic [4:0] PSliceIntraOffset = 5'd5;

  function automatic logic signed [5:0] nc_of(input logic avail_a, input logic [4:0] count_a,
                                              input logic avail_b, input logic [4:0] count_b);
    logic [5:0] both;
    both = (6'(count_a) + 6'(count_b) + 6'd1) >> 1;
    if (avail_a && avail_b) return $signed(both);
    if (avail_a) return $signed(6'(count_a));
    if (avail_b) return $signed(6'(count_b));
    return '0;
  endfunction

  // ue(v) and se(v) lengths
  function automatic logic [5:0] ue_len(input logic [16:0] value);
    return 6'(2 * bit_length(32'(value) + 32'd1) - 1);
  endfunction

  function automatic logic [5:0] se_len(input logic signed [15:0] value);
    if (value > 0) return ue_len(17'(2 * 32'(value) - 1));
    return ue_len(17'(-2 * 32'(value)));
  endfunction

  // ---------------------------------------------------------------------------
  // nC of the incoming block
  // ---------------------------------------------------------------------------
  logic signed [5:0] blk_nc;

  always_comb begin
    logic [3:0] index;
    logic [1:0] bx, by;
    logic [1:0] left_x, up_y;
    logic [4:0] count_a, count_b;
    logic comp;
    logic [1:0] chroma_blk;
    index = '0;
    bx = '0;
    by = '0;
    left_x = '0;
    up_y = '0;
    comp = 1'b0;
    chroma_blk = '0;
    count_a = '0;
    count_b = '0;
    if (blk_slot_i <= 5'd16) begin
      index = 4'(blk_slot_i - 5'd1);
      bx = {index[2], index[0]};
      by = {index[3], index[1]};
      left_x = bx - 2'd1;
      up_y = by - 2'd1;
      if (bx != '0) count_a = luma_tc_i[{by[1], left_x[1], by[0], left_x[0]}];
      else count_a = left_tc_i[by];
      if (by != '0) count_b = luma_tc_i[{up_y[1], bx[1], up_y[0], bx[0]}];
      else count_b = up_tc_i[bx];
      blk_nc = nc_of(bx != '0 || left_avail_i, count_a, by != '0 || up_avail_i, count_b);
    end else begin
      comp = (blk_slot_i >= 5'd23);
      chroma_blk = 2'(blk_slot_i - 5'd19);
      if (chroma_blk[0]) count_a = chroma_tc_i[comp][{chroma_blk[1], 1'b0}];
      else count_a = left_chroma_tc_i[comp][chroma_blk[1]];
      if (chroma_blk[1]) count_b = chroma_tc_i[comp][{1'b0, chroma_blk[0]}];
      else count_b = up_chroma_tc_i[comp][chroma_blk[0]];
      blk_nc = nc_of(chroma_blk[0] || left_avail_i, count_a, chroma_blk[1] || up_avail_i, count_b);
    end
  end

  // nC of luma block 0 from the neighbours alone, for the Intra16x16 DC block
  logic signed [5:0] dc_nc;
  assign dc_nc = nc_of(left_avail_i, left_tc_i[0], up_avail_i, up_tc_i[0]);

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  logic ac_valid_q;
  level_t [15:0] ac_level_q;
  logic [4:0] ac_max_q;
  logic signed [5:0] ac_nc_q;
  logic [2:0] ac_group_q;

  logic dc_valid_q;
  level_t [15:0] dc_level_q;
  logic dc_chroma_q;
  logic chroma_second_q;
  level_t [3:0] chroma_second_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ac_valid_q <= 1'b0;
      dc_valid_q <= 1'b0;
      chroma_second_q <= 1'b0;
    end else begin
      ac_valid_q <= blk_valid_i;
      dc_valid_q <= luma_dc_valid_i || chroma_dc_valid_i || chroma_second_q;
      chroma_second_q <= chroma_dc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_valid_i) begin
      ac_level_q <= blk_level_i;
      ac_max_q <= blk_ac_i ? 5'd15 : 5'd16;
      ac_nc_q <= blk_nc;
      ac_group_q <= (blk_slot_i <= 5'd16) ? {1'b0, 2'((blk_slot_i - 5'd1) >> 2)} : GroupChromaAc;
    end
    if (chroma_dc_valid_i) begin
      chroma_second_level_q <= chroma_dc_i[1];
    end
    if (luma_dc_valid_i) begin
      dc_level_q  <= luma_dc_i;
      dc_chroma_q <= 1'b0;
    end else if (chroma_dc_valid_i) begin
      dc_level_q <= '0;
      dc_level_q[3:0] <= chroma_dc_i[0];
      dc_chroma_q <= 1'b1;
    end else if (chroma_second_q) begin
      dc_level_q <= '0;
      dc_level_q[3:0] <= chroma_second_level_q;
      dc_chroma_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Length pipelines, with the group carried alongside
  // ---------------------------------------------------------------------------
  logic ac_len_valid;
  logic [9:0] ac_len;
  logic dc_len_valid;
  logic [9:0] dc_len;

  kul_cavlc_len u_ac_len (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (ac_valid_q),
      .level_i    (ac_level_q),
      .max_coeff_i(ac_max_q),
      .nc_i       (ac_nc_q),
      .valid_o    (ac_len_valid),
      .bits_o     (ac_len)
  );

  kul_cavlc_len u_dc_len (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (dc_valid_q),
      .level_i    (dc_level_q),
      .max_coeff_i(dc_chroma_q ? 5'd4 : 5'd16),
      .nc_i       (dc_chroma_q ? -6'sd1 : dc_nc),
      .valid_o    (dc_len_valid),
      .bits_o     (dc_len)
  );

  logic [LenLatency:0] ac_flight_q;
  logic [LenLatency:0][2:0] ac_group_pipe_q;
  logic [LenLatency:0] dc_flight_q;
  logic [LenLatency:0] dc_chroma_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ac_flight_q <= '0;
      ac_group_pipe_q <= '0;
      dc_flight_q <= '0;
      dc_chroma_pipe_q <= '0;
    end else begin
      ac_flight_q <= {ac_flight_q[LenLatency-1:0], ac_valid_q};
      ac_group_pipe_q <= {ac_group_pipe_q[LenLatency-1:0], ac_group_q};
      dc_flight_q <= {dc_flight_q[LenLatency-1:0], dc_valid_q};
      dc_chroma_pipe_q <= {dc_chroma_pipe_q[LenLatency-1:0], dc_chroma_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Sums by group
  // ---------------------------------------------------------------------------
  sum_t [3:0] luma_sum_q;
  sum_t chroma_ac_sum_q;
  sum_t luma_dc_sum_q;
  sum_t chroma_dc_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      luma_sum_q <= '0;
      chroma_ac_sum_q <= '0;
      luma_dc_sum_q <= '0;
      chroma_dc_sum_q <= '0;
    end else if (clear_i) begin
      luma_sum_q <= '0;
      chroma_ac_sum_q <= '0;
      luma_dc_sum_q <= '0;
      chroma_dc_sum_q <= '0;
    end else begin
      if (ac_len_valid) begin
        if (ac_group_pipe_q[LenLatency-1] == GroupChromaAc) begin
          chroma_ac_sum_q <= chroma_ac_sum_q + sum_t'(ac_len);
        end else begin
          luma_sum_q[ac_group_pipe_q[LenLatency-1][1:0]] <=
              luma_sum_q[ac_group_pipe_q[LenLatency-1][1:0]] + sum_t'(ac_len);
        end
      end
      if (dc_len_valid) begin
        if (dc_chroma_pipe_q[LenLatency-1]) begin
          chroma_dc_sum_q <= chroma_dc_sum_q + sum_t'(dc_len);
        end else begin
          luma_dc_sum_q <= luma_dc_sum_q + sum_t'(dc_len);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header fields from the record, lengths first and their sum a cycle later
  // ---------------------------------------------------------------------------
  logic [3:0] cbp_luma;
  logic [1:0] cbp_chroma;
  logic i16;
  logic i_nxn;
  logic inter;
  logic [5:0] type_len;
  logic [7:0] pred_len;
  logic [5:0] chroma_len;
  logic [7:0] mvd_len;
  logic [5:0] cbp_len;
  logic [5:0] qp_len;

  assign cbp_luma = rec_i.cbp[3:0];
  assign cbp_chroma = rec_i.cbp[5:4];
  assign i16 = (rec_i.mb_type == MbI16x16);
  assign i_nxn = (rec_i.mb_type == MbI4x4) || (rec_i.mb_type == MbI8x8);
  assign inter = !i16 && !i_nxn;

  always_comb begin
    int parts;
    logic [4:0] i16_type;
    logic [4:0] intra_offset;
    type_len = '0;
    i16_type = '0;
    intra_offset = p_pic_i ? PSliceIntraOffset : '0;
    pred_len = '0;
    chroma_len = '0;
    mvd_len = '0;
    cbp_len = '0;
    qp_len = '0;
    case (rec_i.mb_type)
      MbP16x16: parts = 1;
      MbP16x8, MbP8x16: parts = 2;
      default: parts = 4;
    endcase
    if (i16) begin
      i16_type = 5'd1 + 5'(rec_i.i16_mode) + 5'({cbp_chroma, 2'b00}) +
                 ((cbp_luma != '0) ? 5'd12 : 5'd0);
      type_len = ue_len(17'(i16_type) + 17'(intra_offset));
    end else if (i_nxn) begin
      type_len = ue_len(17'(intra_offset));
    end else begin
      case (rec_i.mb_type)
        MbP16x16: type_len = 6'd1;
        MbP8x8:   type_len = 6'd9;
        default:  type_len = 6'd3;
      endcase
    end

    // transform_size_8x8_flag, then per block the flag and any remainder
    if (i_nxn) begin
      for (int b = 0; b < 16; b++) begin
        if (b < 4 || rec_i.mb_type == MbI4x4) begin
          pred_len = pred_len + 8'(rec_i.prev_intra_flag[b] ? 3'd1 : 3'd4);
        end
      end
      pred_len = pred_len + 8'd1;
    end
    if (!inter) chroma_len = ue_len(17'(rec_i.chroma_mode));

    if (inter) begin
      for (int p = 0; p < 4; p++) begin
        if (p < parts) begin
          mvd_len = mvd_len + 8'(se_len(16'(rec_i.mvd[p].x))) + 8'(se_len(16'(rec_i.mvd[p].y)));
        end
      end
    end

    if (!i16) begin
      cbp_len = ue_len(17'(cbp_code_num(rec_i.cbp, i_nxn))) + 6'(inter && cbp_luma != '0);
    end
    if (i16 || rec_i.cbp != '0) qp_len = se_len(16'(rec_i.qp_delta));
  end

  logic [5:0] type_len_q;
  logic [7:0] pred_len_q;
  logic [5:0] chroma_len_q;
  logic [7:0] mvd_len_q;
  logic [5:0] cbp_len_q;
  logic [5:0] qp_len_q;
  sum_t header_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_len_q <= '0;
      pred_len_q <= '0;
      chroma_len_q <= '0;
      mvd_len_q <= '0;
      cbp_len_q <= '0;
      qp_len_q <= '0;
      header_q <= '0;
    end else begin
      type_len_q <= type_len;
      pred_len_q <= pred_len;
      chroma_len_q <= chroma_len;
      mvd_len_q <= mvd_len;
      cbp_len_q <= cbp_len;
      qp_len_q <= qp_len;
      header_q <= sum_t'(type_len_q) + sum_t'(pred_len_q) + sum_t'(chroma_len_q) +
                  sum_t'(mvd_len_q) + sum_t'(cbp_len_q) + sum_t'(qp_len_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Total, two register stages
  // ---------------------------------------------------------------------------
  sum_t residual;
  logic busy;
  logic drained_q;
  logic idle_q;
  sum_t residual_q;
  sum_t bits_q;

  always_comb begin
    residual = '0;
    if (i16) begin
      residual = luma_dc_sum_q;
      if (cbp_luma != '0)
        residual = residual + luma_sum_q[0] + luma_sum_q[1] + luma_sum_q[2] + luma_sum_q[3];
    end else begin
      for (int b = 0; b < 4; b++) begin
        if (cbp_luma[b]) residual = residual + luma_sum_q[b];
      end
    end
    if (cbp_chroma != '0) residual = residual + chroma_dc_sum_q;
    if (cbp_chroma == 2'd2) residual = residual + chroma_ac_sum_q;
  end

  assign busy = blk_valid_i || luma_dc_valid_i || chroma_dc_valid_i || chroma_second_q ||
                ac_valid_q || dc_valid_q || (ac_flight_q[LenLatency-1:0] != '0) ||
                (dc_flight_q[LenLatency-1:0] != '0) || ac_len_valid || dc_len_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
      idle_q <= 1'b0;
      residual_q <= '0;
      bits_q <= '0;
    end else begin
      drained_q <= !busy && !clear_i;
      idle_q <= drained_q && !busy && !clear_i;
      residual_q <= residual;
      bits_q <= header_q + residual_q;
    end
  end

  assign idle_o = idle_q;
  assign bits_o = bits_q;

`ifndef SYNTHESIS
  ac_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ac_len_valid == ac_flight_q[LenLatency-1])
  else $error("kul_rec_bits: CAVLC length latency differs from the tag pipe");
  dc_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_len_valid == dc_flight_q[LenLatency-1])
  else $error("kul_rec_bits: CAVLC length latency differs from the tag pipe");
  dc_paths_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(luma_dc_valid_i && (chroma_dc_valid_i || chroma_second_q)))
  else $error("kul_rec_bits: luma and chroma DC blocks overlap");
`endif

endmodule
