// Residual transform engine of kul_rec. A 4x4 block enters every cycle and passes forward
// transform, dead-zone quantization, dequantization and the inverse transform of 8.5 in
// seven stages. An 8x8 block runs its four one-dimensional passes on two shared forward and
// two shared inverse 8-point lines, two rows or columns a cycle, and holds the sixteen
// quantizer lanes for four cycles, one interleaved 4x4 block of the 8x8 scan per cycle.
// Levels leave in scan order, residuals leave as (x + 32) >> 6 for the caller to add.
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
  localparam int unsigned FoldLines = 2;
  localparam int unsigned FoldSteps = 8 / FoldLines;
  localparam int unsigned StepWidth = $clog2(2 * FoldSteps);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(2 * FoldSteps - 1);
  localparam logic [StepWidth-1:0] InverseFreeStep = StepWidth'(FoldSteps - 1);
  // Cycles after an 8x8 issue with the ready low: both forward passes, four quarters,
  // the last level and the first three inverse row steps
  localparam int unsigned HoldCycles = 2 * FoldSteps + 4 + 1 + (FoldSteps - 1);

  typedef logic [StepWidth-1:0] step_t;
  typedef logic [$clog2(HoldCycles+1)-1:0] hold_t;

  // Stage 1: issue, and the residuals of an 8x8 block for its row pass
  logic s1_valid_q;
  xform_op_t s1_op_q;
  res_t [63:0] s1_res_q;

  // 8x8 forward passes: rows of s1 into row_q, then columns of row_q into s3
  logic fwd8_active_q;
  step_t fwd8_step_q;
  logic [63:0][CoefWidth-1:0] row_q;

  // Stage 2: 4x4 forward transform
  logic s2_valid_q;
  xform_op_t s2_op_q;
  logic [15:0][CoefWidth-1:0] s2_coef_q;

  // Stage 3: the quantizer reads quarters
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

  // 8x8 inverse passes: rows of s5 into s6, then columns of s6 into s7
  logic inv8_active_q;
  step_t inv8_step_q;

  // Stages 6 and 7: 4x4 inverse rows, then columns and rounding
  logic s6_valid_q;
  xform_op_t s6_op_q;
  logic [63:0][DeqWidth-1:0] s6_deq_q;
  logic s7_valid_q;
  xform_op_t s7_op_q;
  resid_t [63:0] s7_resid_q;

  logic issue;
  logic issue8;
  hold_t hold_q;
  logic ready_q;
  logic fwd8_row_pass;
  logic fwd8_col_pass;
  logic fwd8_last;
  logic [1:0] fwd8_pair;
  logic inv8_row_pass;
  logic inv8_col_pass;
  logic inv8_last;
  logic [1:0] inv8_pair;
  logic s3_block8;
  logic s4_block8;
  logic s3_block8_last;
  logic s4_take;
  logic inv8_start;

  // Issue
  // One 8x8 block is in flight at a time. Any block may follow it once its inverse row
  // pass has read s5 for the last time, because the follower reaches s5, s6 and s7 only
  // after the column pass has left each of them. The ready comes from a flop, because
  // the issuer turns it into the valid that enables every input register.
  assign s3_block8 = s3_valid_q && (s3_op_q.kind == OpBlock8);
  assign s4_block8 = s4_valid_q && (s4_op_q.kind == OpBlock8);
  assign in_ready_o = ready_q;
  assign issue = in_valid_i && ready_q;
  assign issue8 = issue && (in_op_i.kind == OpBlock8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q  <= '0;
      ready_q <= 1'b1;
    end else begin
      if (issue8) begin
        hold_q <= hold_t'(HoldCycles);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - hold_t'(1);
      end
      ready_q <= !issue8 && (hold_q <= hold_t'(1));
    end
  end

  assign busy_o = s1_valid_q || fwd8_active_q || s2_valid_q || s3_valid_q || s4_valid_q ||
                  s5_valid_q || inv8_active_q || s6_valid_q || s7_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue && !issue8;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_op_q  <= in_op_i;
      s1_res_q <= in_res_i;
    end
  end

  // 8x8 forward pass control
  assign fwd8_row_pass = fwd8_active_q && !fwd8_step_q[StepWidth-1];
  assign fwd8_col_pass = fwd8_active_q && fwd8_step_q[StepWidth-1];
  assign fwd8_last = fwd8_active_q && (fwd8_step_q == LastStep);
  assign fwd8_pair = fwd8_step_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd8_active_q <= 1'b0;
      fwd8_step_q   <= '0;
    end else begin
      if (issue8) begin
        fwd8_active_q <= 1'b1;
        fwd8_step_q   <= '0;
      end else if (fwd8_active_q) begin
        fwd8_step_q <= fwd8_step_q + step_t'(1);
        if (fwd8_last) fwd8_active_q <= 1'b0;
      end
    end
  end

  // Shared forward lines
  logic [FoldLines-1:0][7:0][CoefWidth-1:0] fwd8_in;
  logic [FoldLines-1:0][7:0][CoefWidth-1:0] fwd8_out;

  always_comb begin
    for (int j = 0; j < FoldLines; j++) begin
      for (int i = 0; i < 8; i++) begin
        if (fwd8_col_pass) begin
          fwd8_in[j][i] = row_q[8*i+FoldLines*int'(fwd8_pair)+j];
        end else begin
          fwd8_in[j][i] = CoefWidth'(s1_res_q[8*(FoldLines*int'(fwd8_pair)+j)+i]);
        end
      end
      fwd8_out[j] = fwd8_1d(fwd8_in[j]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd8_row_pass) begin
      for (int r = 0; r < 8; r++) begin
        if (r / FoldLines == int'(fwd8_pair)) row_q[8*r+:8] <= fwd8_out[r%FoldLines];
      end
    end
  end

  // 4x4 forward transform
  logic [15:0][CoefWidth-1:0] s1_wide4;

  always_comb begin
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
      s2_op_q   <= s1_op_q;
      s2_coef_q <= fwd4_2d(s1_wide4);
    end
  end

  // Quantizer input: a 4x4 block from s2, or the column pass of an 8x8 block
  assign s3_block8_last = (s3_op_q.kind != OpBlock8) || (quarter_q == 2'd3);
  assign s4_take = s3_valid_q && (s3_op_q.kind != OpDc4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      quarter_q  <= '0;
    end else begin
      if (s3_valid_q && !s3_block8_last) begin
        quarter_q <= quarter_q + 2'd1;
      end else begin
        s3_valid_q <= s2_valid_q || fwd8_last;
        quarter_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_op_q <= s2_op_q;
      s3_coef_q[15:0] <= s2_coef_q;
    end
    if (fwd8_last) begin
      s3_op_q <= s1_op_q;
    end
    if (fwd8_col_pass) begin
      for (int c = 0; c < 8; c++) begin
        if (c / FoldLines == int'(fwd8_pair)) begin
          for (int r = 0; r < 8; r++) s3_coef_q[8*r+c] <= fwd8_out[c%FoldLines][r];
        end
      end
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

  assign inv8_start = s4_block8 && (s4_quarter_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q && !s4_block8;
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

  // 8x8 inverse pass control
  assign inv8_row_pass = inv8_active_q && !inv8_step_q[StepWidth-1];
  assign inv8_col_pass = inv8_active_q && inv8_step_q[StepWidth-1];
  assign inv8_last = inv8_active_q && (inv8_step_q == LastStep);
  assign inv8_pair = inv8_step_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv8_active_q <= 1'b0;
      inv8_step_q   <= '0;
    end else begin
      if (inv8_start) begin
        inv8_active_q <= 1'b1;
        inv8_step_q   <= '0;
      end else if (inv8_active_q) begin
        inv8_step_q <= inv8_step_q + step_t'(1);
        if (inv8_last) inv8_active_q <= 1'b0;
      end
    end
  end

  // Shared inverse lines
  logic [FoldLines-1:0][7:0][DeqWidth-1:0] inv8_in;
  logic [FoldLines-1:0][7:0][DeqWidth-1:0] inv8_out;

  always_comb begin
    for (int j = 0; j < FoldLines; j++) begin
      for (int i = 0; i < 8; i++) begin
        if (inv8_col_pass) begin
          inv8_in[j][i] = s6_deq_q[8*i+FoldLines*int'(inv8_pair)+j];
        end else begin
          inv8_in[j][i] = s5_deq_q[8*(FoldLines*int'(inv8_pair)+j)+i];
        end
      end
      inv8_out[j] = inv8_1d(inv8_in[j]);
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
      for (int r = 0; r < 4; r++) s6_deq_q[4*r+:4] <= inv4_1d(s5_deq_q[4*r+:4]);
    end
    if (inv8_row_pass) begin
      for (int r = 0; r < 8; r++) begin
        if (r / FoldLines == int'(inv8_pair)) s6_deq_q[8*r+:8] <= inv8_out[r%FoldLines];
      end
    end
  end

  // Inverse columns and the final rounding, sixteen values a cycle
  logic [15:0][DeqWidth-1:0] col_value;
  resid_t [15:0] col_resid;

  always_comb begin
    logic [3:0][DeqWidth-1:0] line;
    for (int c = 0; c < 4; c++) begin
      line = inv4_1d({s6_deq_q[12+c], s6_deq_q[8+c], s6_deq_q[4+c], s6_deq_q[c]});
      for (int r = 0; r < 4; r++) col_value[4*r+c] = line[r];
    end
    if (inv8_col_pass) begin
      for (int j = 0; j < FoldLines; j++) begin
        for (int r = 0; r < 8; r++) col_value[8*j+r] = inv8_out[j][r];
      end
    end
    for (int i = 0; i < 16; i++) begin
      col_resid[i] = resid_t'((deq_t'(col_value[i]) + deq_t'(32)) >>> 6);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q || inv8_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_valid_q) begin
      s7_op_q <= s6_op_q;
      s7_resid_q[15:0] <= col_resid;
    end
    if (inv8_last) begin
      s7_op_q <= s5_op_q;
    end
    if (inv8_col_pass) begin
      for (int c = 0; c < 8; c++) begin
        if (c / FoldLines == int'(inv8_pair)) begin
          for (int r = 0; r < 8; r++) s7_resid_q[8*r+c] <= col_resid[8*(c%FoldLines)+r];
        end
      end
    end
  end

  assign resid_valid_o = s7_valid_q;
  assign resid_op_o = s7_op_q;
  assign resid_o = s7_resid_q;

`ifndef SYNTHESIS
  issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o)
  else $error("kul_rec_xform: issue while an 8x8 block holds the engine");
  ready_matches_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready_o == (!fwd8_active_q && !s3_block8 && !s4_block8 &&
                     !(inv8_active_q && (inv8_step_q < InverseFreeStep))))
  else $error("kul_rec_xform: registered ready differs from the engine state");
  quarter_only_8x8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && (s3_op_q.kind != OpBlock8) |-> (quarter_q == 2'd0))
  else $error("kul_rec_xform: quarter count on a 4x4 block");
  one_quantizer_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(s2_valid_q && (fwd8_last || (s3_valid_q && !s3_block8_last))))
  else $error("kul_rec_xform: two blocks for the quantizer");
  inverse_lines_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(inv8_start && inv8_active_q && !inv8_last))
  else $error("kul_rec_xform: 8x8 inverse pass restarted");
  inverse_rows_own_s5 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s4_valid_q && inv8_row_pass))
  else $error("kul_rec_xform: dequantizer writes s5 during the 8x8 row pass");
  inverse_own_s6 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s5_valid_q && inv8_active_q))
  else $error("kul_rec_xform: 4x4 inverse rows during an 8x8 inverse pass");
  one_residual_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s6_valid_q && inv8_col_pass))
  else $error("kul_rec_xform: 4x4 and 8x8 residuals in one cycle");
`endif

endmodule
