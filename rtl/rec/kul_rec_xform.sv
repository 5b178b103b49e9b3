// Residual transform engine of kul_rec. A 4x4 block enters every cycle, an 8x8 block
// every four, and each runs forward transform, dead-zone quantization, dequantization
// and the inverse transform of 8.5. The 8x8 quantizer reuses the sixteen lanes over four
// cycles, one interleaved 4x4 block of the 8x8 scan per cycle. Levels leave in scan
// order, residuals leave as (x + 32) >> 6 for the caller to add to its prediction.
module kul_rec_xform
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  xform_op_t        in_op_i,
    input  res_t      [63:0] in_res_i,
    output logic             dc_valid_o,
    output xform_op_t        dc_op_o,
    output coef_t            dc_o,
    output logic             lvl_valid_o,
    output xform_op_t        lvl_op_o,
    output logic      [ 1:0] lvl_quarter_o,
    output level_t    [15:0] lvl_o,
    output logic             resid_valid_o,
    output xform_op_t        resid_op_o,
    output resid_t    [63:0] resid_o,
    output logic             busy_o
);

  localparam int unsigned Lanes = 16;

  // Stage 1: issue
  logic s1_valid_q;
  xform_op_t s1_op_q;
  res_t [63:0] s1_res_q;

  // Stage 2: rows of the forward transform
  logic s2_valid_q;
  xform_op_t s2_op_q;
  logic [63:0][CoefWidth-1:0] s2_coef_q;

  // Stage 3: columns, then the quantizer reads quarters
  logic s3_valid_q;
  xform_op_t s3_op_q;
  logic [63:0][CoefWidth-1:0] s3_coef_q;
  logic [1:0] quarter_q;

  // Stage 4: levels
  logic s4_valid_q;
  xform_op_t s4_op_q;
  logic [1:0] s4_quarter_q;
  level_t [Lanes-1:0] s4_level_q;

  // Stage 5: dequantized coefficients
  logic s5_valid_q;
  xform_op_t s5_op_q;
  logic [63:0][DeqWidth-1:0] s5_deq_q;

  // Stages 6 and 7: inverse rows and columns
  logic s6_valid_q;
  xform_op_t s6_op_q;
  logic [63:0][DeqWidth-1:0] s6_deq_q;
  logic s7_valid_q;
  xform_op_t s7_op_q;
  resid_t [63:0] s7_resid_q;

  logic block8_in_flight;
  logic s3_block8_last;
  logic s4_take;

  // An 8x8 block holds the quantizer for four cycles, so nothing may follow it closely
  assign block8_in_flight = (s1_valid_q && s1_op_q.kind == OpBlock8) ||
                            (s2_valid_q && s2_op_q.kind == OpBlock8) ||
                            (s3_valid_q && s3_op_q.kind == OpBlock8);
  assign in_ready_o = !block8_in_flight;
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q ||
                  s6_valid_q || s7_valid_q;

  assign s3_block8_last = (s3_op_q.kind != OpBlock8) || (quarter_q == 2'd3);
  assign s4_take = s3_valid_q && (s3_op_q.kind != OpDc4);

  // Issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i && in_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      s1_op_q  <= in_op_i;
      s1_res_q <= in_res_i;
    end
  end

  // Forward rows
  logic [63:0][CoefWidth-1:0] s1_wide;
  logic [15:0][CoefWidth-1:0] s1_wide4;

  always_comb begin
    for (int i = 0; i < 64; i++) s1_wide[i] = CoefWidth'(s1_res_q[i]);
    for (int i = 0; i < 16; i++) s1_wide4[i] = CoefWidth'(s1_res_q[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_op_q <= s1_op_q;
      if (s1_op_q.kind == OpBlock8) begin
        s2_coef_q <= fwd8_rows(s1_wide);
      end else begin
        s2_coef_q <= '0;
        s2_coef_q[15:0] <= fwd4_2d(s1_wide4);
      end
    end
  end

  // Forward columns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      quarter_q  <= '0;
    end else begin
      if (s3_valid_q && !s3_block8_last) begin
        quarter_q <= quarter_q + 2'd1;
      end else begin
        s3_valid_q <= s2_valid_q;
        quarter_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && (!s3_valid_q || s3_block8_last)) begin
      s3_op_q   <= s2_op_q;
      s3_coef_q <= (s2_op_q.kind == OpBlock8) ? fwd8_cols(s2_coef_q) : s2_coef_q;
    end
  end

  // DC of a 4x4 block for the Hadamard paths
  assign dc_valid_o = s3_valid_q && (s3_op_q.kind == OpDc4);
  assign dc_op_o = s3_op_q;
  assign dc_o = coef_t'(s3_coef_q[0]);

  // Quantizer lanes
  logic [4:0] qbits;
  logic [25:0] offset;
  coef_t [Lanes-1:0] lane_coef;
  logic [Lanes-1:0][2:0] lane_class;
  level_t [Lanes-1:0] lane_level;

  assign qbits = (s3_op_q.kind == OpBlock8) ? 5'(16 + int'(s3_op_q.div6)) :
                                             5'(15 + int'(s3_op_q.div6));
  assign offset = quant_offset(qbits, s3_op_q.intra);

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      if (s3_op_q.kind == OpBlock8) begin
        lane_coef[k] = coef_t'(s3_coef_q[Scan8[4*k+int'(quarter_q)]]);
        lane_class[k] =
            class8(int'(Scan8[4*k+int'(quarter_q)]) / 8, int'(Scan8[4*k+int'(quarter_q)]) % 8);
      end else begin
        lane_coef[k]  = coef_t'(s3_coef_q[Scan4[k]]);
        lane_class[k] = class4(int'(Scan4[k]) / 4, int'(Scan4[k]) % 4);
      end
      lane_level[k] = quantize(lane_coef[k], quant_mf(s3_op_q.rem6, s3_op_q.kind == OpBlock8,
                                                      lane_class[k]), qbits, offset);
    end
    if (s3_op_q.kind == OpAc4) begin
      lane_level[0] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s4_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_take) begin
      s4_op_q <= s3_op_q;
      s4_quarter_q <= quarter_q;
      s4_level_q <= lane_level;
    end
  end

  // Levels in scan order; AC blocks drop scan position 0
  always_comb begin
    lvl_o = s4_level_q;
    if (s4_op_q.kind == OpAc4) begin
      for (int k = 0; k < Lanes - 1; k++) lvl_o[k] = s4_level_q[k+1];
      lvl_o[Lanes-1] = '0;
    end
  end

  assign lvl_valid_o = s4_valid_q;
  assign lvl_op_o = s4_op_q;
  assign lvl_quarter_o = s4_quarter_q;

  // Dequantizer lanes
  deq_t [Lanes-1:0] lane_deq;
  logic s5_done;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      if (s4_op_q.kind == OpBlock8) begin
        lane_deq[k] = dequantize(
          s4_level_q[k],
          dequant_v(
            s4_op_q.rem6,
            1'b1,
            class8(
              int'(Scan8[4*k+int'(s4_quarter_q)]) / 8, int'(Scan8[4*k+int'(s4_quarter_q)]) % 8)
          ),
          s4_op_q.div6,
          DeqQuarter
        );
      end else begin
        lane_deq[k] = dequantize(
          s4_level_q[k],
          dequant_v(
            s4_op_q.rem6, 1'b0, class4(int'(Scan4[k]) / 4, int'(Scan4[k]) % 4)
          ),
          s4_op_q.div6,
          DeqPlain
        );
      end
    end
    if (s4_op_q.kind == OpAc4) begin
      lane_deq[0] = s4_op_q.dc;
    end
  end

  assign s5_done = s4_valid_q && ((s4_op_q.kind != OpBlock8) || (s4_quarter_q == 2'd3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s5_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_op_q <= s4_op_q;
      if (s4_op_q.kind == OpBlock8) begin
        for (int k = 0; k < Lanes; k++) begin
          s5_deq_q[Scan8[4*k+int'(s4_quarter_q)]] <= lane_deq[k];
        end
      end else begin
        for (int k = 0; k < Lanes; k++) s5_deq_q[Scan4[k]] <= lane_deq[k];
      end
    end
  end

  // Inverse rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_op_q <= s5_op_q;
      if (s5_op_q.kind == OpBlock8) begin
        s6_deq_q <= inv8_rows(s5_deq_q);
      end else begin
        s6_deq_q <= s5_deq_q;
        for (int r = 0; r < 4; r++) s6_deq_q[4*r+:4] <= inv4_1d(s5_deq_q[4*r+:4]);
      end
    end
  end

  // Inverse columns and the final rounding
  logic [63:0][DeqWidth-1:0] s6_cols;

  logic [ 3:0][DeqWidth-1:0] s6_line;

  always_comb begin
    s6_cols = '0;
    s6_line = '0;
    if (s6_op_q.kind == OpBlock8) begin
      s6_cols = inv8_cols(s6_deq_q);
    end else begin
      for (int c = 0; c < 4; c++) begin
        s6_line = inv4_1d({s6_deq_q[12+c], s6_deq_q[8+c], s6_deq_q[4+c], s6_deq_q[c]});
        for (int r = 0; r < 4; r++) s6_cols[4*r+c] = s6_line[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_op_q <= s6_op_q;
      for (int i = 0; i < 64; i++) begin
        s7_resid_q[i] <= resid_t'((deq_t'(s6_cols[i]) + deq_t'(32)) >>> 6);
      end
    end
  end

  assign resid_valid_o = s7_valid_q;
  assign resid_op_o = s7_op_q;
  assign resid_o = s7_resid_q;

`ifndef SYNTHESIS
  issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o)
  else $error("kul_rec_xform: issue while an 8x8 block holds the quantizer");
  quarter_only_8x8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_op_q.kind != OpBlock8) |-> (quarter_q == 2'd0))
  else $error("kul_rec_xform: quarter count on a 4x4 block");
`endif

endmodule
