// Transform, quantization and scan helpers of kul_rec
package kul_rec_pkg;

  localparam int unsigned ResWidth = 10;
  localparam int unsigned CoefWidth = 20;
  localparam int unsigned DeqWidth = 32;
  localparam int unsigned ResidWidth = 12;

  typedef logic signed [ResWidth-1:0] res_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic signed [DeqWidth-1:0] deq_t;
  typedef logic signed [ResidWidth-1:0] resid_t;
  typedef logic [7:0] pix_t;

  // Dequantization shapes of 8.5 with flat scaling
  typedef enum logic [1:0] {
    DeqPlain = 2'd0,
    DeqQuarter = 2'd1,
    DeqHalf = 2'd2
  } deq_shape_e;

  // Frame zig-zag scans, raster position of each scan index
  localparam logic [15:0][3:0] Scan4 = {
    4'd15,
    4'd14,
    4'd11,
    4'd7,
    4'd10,
    4'd13,
    4'd12,
    4'd9,
    4'd6,
    4'd3,
    4'd2,
    4'd5,
    4'd8,
    4'd4,
    4'd1,
    4'd0
  };

  localparam logic [63:0][5:0] Scan8 = {
    6'd63,
    6'd62,
    6'd55,
    6'd47,
    6'd54,
    6'd61,
    6'd60,
    6'd53,
    6'd46,
    6'd39,
    6'd31,
    6'd38,
    6'd45,
    6'd52,
    6'd59,
    6'd58,
    6'd51,
    6'd44,
    6'd37,
    6'd30,
    6'd23,
    6'd15,
    6'd22,
    6'd29,
    6'd36,
    6'd43,
    6'd50,
    6'd57,
    6'd56,
    6'd49,
    6'd42,
    6'd35,
    6'd28,
    6'd21,
    6'd14,
    6'd7,
    6'd6,
    6'd13,
    6'd20,
    6'd27,
    6'd34,
    6'd41,
    6'd48,
    6'd40,
    6'd33,
    6'd26,
    6'd19,
    6'd12,
    6'd5,
    6'd4,
    6'd11,
    6'd18,
    6'd25,
    6'd32,
    6'd24,
    6'd17,
    6'd10,
    6'd3,
    6'd2,
    6'd9,
    6'd16,
    6'd8,
    6'd1,
    6'd0
  };

  // Position classes
  function automatic logic [2:0] class4(input int row, input int col);
    if ((row % 2 == 0) && (col % 2 == 0)) return 3'd0;
    if ((row % 2 == 1) && (col % 2 == 1)) return 3'd1;
    return 3'd2;
  endfunction

  function automatic logic [2:0] class8(input int row, input int col);
    if ((row % 4 == 0) && (col % 4 == 0)) return 3'd0;
    if ((row % 2 == 1) && (col % 2 == 1)) return 3'd1;
    if ((row % 4 == 2) && (col % 4 == 2)) return 3'd2;
    if (((row % 4 == 0) && (col % 2 == 1)) || ((row % 2 == 1) && (col % 4 == 0))) return 3'd3;
    if (((row % 4 == 0) && (col % 4 == 2)) || ((row % 4 == 2) && (col % 4 == 0))) return 3'd4;
    return 3'd5;
  endfunction

  // Forward scale factors MF, classes 0 to 2 of 4x4 then 0 to 5 of 8x8
  function automatic logic [14:0] quant_mf(input logic [2:0] rem6, input logic is8x8,
                                           input logic [2:0] cls);
    logic [8:0][14:0] row;
    case (rem6)
      3'd0:
      row = {
        15'd15481,
        15'd16777,
        15'd12222,
        15'd20972,
        15'd11428,
        15'd13107,
        15'd8066,
        15'd5243,
        15'd13107
      };
      3'd1:
      row = {
        15'd14290,
        15'd14980,
        15'd11058,
        15'd19174,
        15'd10826,
        15'd11916,
        15'd7490,
        15'd4660,
        15'd11916
      };
      3'd2:
      row = {
        15'd11985,
        15'd12710,
        15'd9675,
        15'd15978,
        15'd8943,
        15'd10082,
        15'd6554,
        15'd4194,
        15'd10082
      };
      3'd3:
      row = {
        15'd11259, 15'd11984, 15'd8931, 15'd14913, 15'd8228, 15'd9362, 15'd5825, 15'd3647, 15'd9362
      };
      3'd4:
      row = {
        15'd9777, 15'd10486, 15'd7740, 15'd13159, 15'd7346, 15'd8192, 15'd5243, 15'd3355, 15'd8192
      };
      default:
      row = {
        15'd8640, 15'd9118, 15'd6830, 15'd11570, 15'd6428, 15'd7282, 15'd4559, 15'd2893, 15'd7282
      };
    endcase
    return is8x8 ? row[3+int'(cls)] : row[cls];
  endfunction

  // normAdjust of 8.5.9, classes as quant_mf
  function automatic logic [5:0] dequant_v(input logic [2:0] rem6, input logic is8x8,
                                           input logic [2:0] cls);
    logic [8:0][5:0] row;
    case (rem6)
      3'd0: row = {6'd24, 6'd25, 6'd19, 6'd32, 6'd18, 6'd20, 6'd13, 6'd16, 6'd10};
      3'd1: row = {6'd26, 6'd28, 6'd21, 6'd35, 6'd19, 6'd22, 6'd14, 6'd18, 6'd11};
      3'd2: row = {6'd31, 6'd33, 6'd24, 6'd42, 6'd23, 6'd26, 6'd16, 6'd20, 6'd13};
      3'd3: row = {6'd33, 6'd35, 6'd26, 6'd45, 6'd25, 6'd28, 6'd18, 6'd23, 6'd14};
      3'd4: row = {6'd38, 6'd40, 6'd30, 6'd51, 6'd28, 6'd32, 6'd20, 6'd25, 6'd16};
      default: row = {6'd43, 6'd46, 6'd34, 6'd58, 6'd32, 6'd36, 6'd23, 6'd29, 6'd18};
    endcase
    return is8x8 ? row[3+int'(cls)] : row[cls];
  endfunction

  // QP split into QP / 6 and QP % 6 without a divider
  function automatic logic [6:0] qp_div6_rem6(input logic [5:0] qp);
    logic [3:0] quotient;
    logic [5:0] rest;
    quotient = '0;
    rest = qp;
    for (int step = 8; step >= 1; step = step / 2) begin
      if (rest >= 6'(6 * step)) begin
        rest = rest - 6'(6 * step);
        quotient = quotient + 4'(step);
      end
    end
    return {quotient, rest[2:0]};
  endfunction

  // One-dimensional forward 4-point transform
  function automatic logic [3:0][CoefWidth-1:0] fwd4_1d(input logic [3:0][CoefWidth-1:0] x);
    coef_t s03, s12, d03, d12;
    logic [3:0][CoefWidth-1:0] y;
    s03  = coef_t'(x[0]) + coef_t'(x[3]);
    s12  = coef_t'(x[1]) + coef_t'(x[2]);
    d03  = coef_t'(x[0]) - coef_t'(x[3]);
    d12  = coef_t'(x[1]) - coef_t'(x[2]);
    y[0] = s03 + s12;
    y[1] = (d03 <<< 1) + d12;
    y[2] = s03 - s12;
    y[3] = d03 - (d12 <<< 1);
    return y;
  endfunction

  // One-dimensional 4-point Hadamard
  function automatic logic [3:0][CoefWidth-1:0] had4_1d(input logic [3:0][CoefWidth-1:0] x);
    coef_t s01, s23, d01, d23;
    logic [3:0][CoefWidth-1:0] y;
    s01  = coef_t'(x[0]) + coef_t'(x[1]);
    s23  = coef_t'(x[2]) + coef_t'(x[3]);
    d01  = coef_t'(x[0]) - coef_t'(x[1]);
    d23  = coef_t'(x[2]) - coef_t'(x[3]);
    y[0] = s01 + s23;
    y[1] = s01 - s23;
    y[2] = d01 - d23;
    y[3] = d01 + d23;
    return y;
  endfunction

  // One-dimensional forward 8-point transform
  function automatic logic [7:0][CoefWidth-1:0] fwd8_1d(input logic [7:0][CoefWidth-1:0] x);
    coef_t s07, s16, s25, s34, d07, d16, d25, d34;
    coef_t a0, a1, a2, a3, a4, a5, a6, a7;
    logic [7:0][CoefWidth-1:0] y;
    s07  = coef_t'(x[0]) + coef_t'(x[7]);
    s16  = coef_t'(x[1]) + coef_t'(x[6]);
    s25  = coef_t'(x[2]) + coef_t'(x[5]);
    s34  = coef_t'(x[3]) + coef_t'(x[4]);
    d07  = coef_t'(x[0]) - coef_t'(x[7]);
    d16  = coef_t'(x[1]) - coef_t'(x[6]);
    d25  = coef_t'(x[2]) - coef_t'(x[5]);
    d34  = coef_t'(x[3]) - coef_t'(x[4]);

    a0   = s07 + s34;
    a1   = s16 + s25;
    a2   = s07 - s34;
    a3   = s16 - s25;
    a4   = d16 + d25 + (d07 + (d07 >>> 1));
    a5   = d07 - d34 - (d25 + (d25 >>> 1));
    a6   = d07 + d34 - (d16 + (d16 >>> 1));
    a7   = d16 - d25 + (d34 + (d34 >>> 1));

    y[0] = a0 + a1;
    y[1] = a4 + (a7 >>> 2);
    y[2] = a2 + (a3 >>> 1);
    y[3] = a5 + (a6 >>> 2);
    y[4] = a0 - a1;
    y[5] = a6 - (a5 >>> 2);
    y[6] = (a2 >>> 1) - a3;
    y[7] = (a4 >>> 2) - a7;
    return y;
  endfunction

  // One-dimensional inverse 4-point transform of 8.5.12.2
  function automatic logic [3:0][DeqWidth-1:0] inv4_1d(input logic [3:0][DeqWidth-1:0] d);
    deq_t e0, e1, e2, e3;
    logic [3:0][DeqWidth-1:0] f;
    e0   = deq_t'(d[0]) + deq_t'(d[2]);
    e1   = deq_t'(d[0]) - deq_t'(d[2]);
    e2   = (deq_t'(d[1]) >>> 1) - deq_t'(d[3]);
    e3   = deq_t'(d[1]) + (deq_t'(d[3]) >>> 1);
    f[0] = e0 + e3;
    f[1] = e1 + e2;
    f[2] = e1 - e2;
    f[3] = e0 - e3;
    return f;
  endfunction

  // One-dimensional inverse 8-point transform of 8.5.13.2
  function automatic logic [7:0][DeqWidth-1:0] inv8_1d(input logic [7:0][DeqWidth-1:0] d);
    deq_t d0, d1, d2, d3, d4, d5, d6, d7;
    deq_t e0, e1, e2, e3, e4, e5, e6, e7;
    deq_t f0, f1, f2, f3, f4, f5, f6, f7;
    logic [7:0][DeqWidth-1:0] g;
    d0   = deq_t'(d[0]);
    d1   = deq_t'(d[1]);
    d2   = deq_t'(d[2]);
    d3   = deq_t'(d[3]);
    d4   = deq_t'(d[4]);
    d5   = deq_t'(d[5]);
    d6   = deq_t'(d[6]);
    d7   = deq_t'(d[7]);

    e0   = d0 + d4;
    e1   = -d3 + d5 - d7 - (d7 >>> 1);
    e2   = d0 - d4;
    e3   = d1 + d7 - d3 - (d3 >>> 1);
    e4   = (d2 >>> 1) - d6;
    e5   = -d1 + d7 + d5 + (d5 >>> 1);
    e6   = d2 + (d6 >>> 1);
    e7   = d3 + d5 + d1 + (d1 >>> 1);

    f0   = e0 + e6;
    f1   = e1 + (e7 >>> 2);
    f2   = e2 + e4;
    f3   = e3 + (e5 >>> 2);
    f4   = e2 - e4;
    f5   = (e3 >>> 2) - e5;
    f6   = e0 - e6;
    f7   = e7 - (e1 >>> 2);

    g[0] = f0 + f7;
    g[1] = f2 + f5;
    g[2] = f4 + f3;
    g[3] = f6 + f1;
    g[4] = f6 - f1;
    g[5] = f4 - f3;
    g[6] = f2 - f5;
    g[7] = f0 - f7;
    return g;
  endfunction

  // Two-dimensional transforms on raster arrays
  function automatic logic [15:0][CoefWidth-1:0] fwd4_2d(input logic [15:0][CoefWidth-1:0] x);
    logic [15:0][CoefWidth-1:0] rows, y;
    logic [3:0][CoefWidth-1:0] line;
    for (int r = 0; r < 4; r++) begin
      line = fwd4_1d(x[4*r+:4]);
      rows[4*r+:4] = line;
    end
    for (int c = 0; c < 4; c++) begin
      line = fwd4_1d({rows[12+c], rows[8+c], rows[4+c], rows[c]});
      for (int r = 0; r < 4; r++) y[4*r+c] = line[r];
    end
    return y;
  endfunction

  function automatic logic [15:0][CoefWidth-1:0] had4_2d(input logic [15:0][CoefWidth-1:0] x);
    logic [15:0][CoefWidth-1:0] rows, y;
    logic [3:0][CoefWidth-1:0] line;
    for (int r = 0; r < 4; r++) begin
      line = had4_1d(x[4*r+:4]);
      rows[4*r+:4] = line;
    end
    for (int c = 0; c < 4; c++) begin
      line = had4_1d({rows[12+c], rows[8+c], rows[4+c], rows[c]});
      for (int r = 0; r < 4; r++) y[4*r+c] = line[r];
    end
    return y;
  endfunction

  function automatic logic [63:0][CoefWidth-1:0] fwd8_rows(input logic [63:0][CoefWidth-1:0] x);
    logic [63:0][CoefWidth-1:0] y;
    for (int r = 0; r < 8; r++) y[8*r+:8] = fwd8_1d(x[8*r+:8]);
    return y;
  endfunction

  function automatic logic [63:0][CoefWidth-1:0] fwd8_cols(input logic [63:0][CoefWidth-1:0] x);
    logic [63:0][CoefWidth-1:0] y;
    logic [ 7:0][CoefWidth-1:0] line;
    for (int c = 0; c < 8; c++) begin
      for (int r = 0; r < 8; r++) line[r] = x[8*r+c];
      line = fwd8_1d(line);
      for (int r = 0; r < 8; r++) y[8*r+c] = line[r];
    end
    return y;
  endfunction

  function automatic logic [63:0][DeqWidth-1:0] inv8_rows(input logic [63:0][DeqWidth-1:0] d);
    logic [63:0][DeqWidth-1:0] y;
    for (int r = 0; r < 8; r++) y[8*r+:8] = inv8_1d(d[8*r+:8]);
    return y;
  endfunction

  function automatic logic [63:0][DeqWidth-1:0] inv8_cols(input logic [63:0][DeqWidth-1:0] d);
    logic [63:0][DeqWidth-1:0] y;
    logic [ 7:0][DeqWidth-1:0] line;
    for (int c = 0; c < 8; c++) begin
      for (int r = 0; r < 8; r++) line[r] = d[8*r+c];
      line = inv8_1d(line);
      for (int r = 0; r < 8; r++) y[8*r+c] = line[r];
    end
    return y;
  endfunction

  // Reconstruction with clipping to 8 bits
  function automatic pix_t recon_pixel(input pix_t pred, input resid_t r);
    logic signed [ResidWidth:0] sum;
    sum = (ResidWidth + 1)'(signed'({1'b0, pred})) + (ResidWidth + 1)'(r);
    if (sum < 0) return 8'd0;
    if (sum > 255) return 8'd255;
    return sum[7:0];
  endfunction

  // Dead-zone quantizer of one coefficient
  function automatic kul_pkg::level_t quantize(input coef_t w, input logic [14:0] mf,
                                               input logic [4:0] qbits, input logic [25:0] offset);
    logic [CoefWidth-1:0] magnitude;
    logic [40:0] product;
    logic [kul_pkg::LevelWidth-1:0] shifted;
    magnitude = w[CoefWidth-1] ? CoefWidth'(-w) : CoefWidth'(w);
    product   = 41'(magnitude) * 41'(mf) + 41'(offset);
    shifted   = kul_pkg::LevelWidth'(product >> qbits);
    return w[CoefWidth-1] ? -kul_pkg::level_t'(shifted) : kul_pkg::level_t'(shifted);
  endfunction

  // Dequantizer of one level with flat scaling
  function automatic deq_t dequantize(input kul_pkg::level_t c, input logic [5:0] v,
                                      input logic [3:0] qp_div6, input deq_shape_e shape);
    deq_t scaled;
    scaled = (deq_t'(c) * deq_t'({26'd0, v})) <<< qp_div6;
    case (shape)
      DeqQuarter: return (scaled + deq_t'(2)) >>> 2;
      DeqHalf: return scaled >>> 1;
      default: return scaled;
    endcase
  endfunction


  // Rounding offsets floor(2^qbits / 3), halved for inter
  function automatic logic [25:0] quant_offset(input logic [4:0] qbits, input logic intra);
    logic [25:0] third;
    case (qbits)
      5'd15:   third = 26'd10922;
      5'd16:   third = 26'd21845;
      5'd17:   third = 26'd43690;
      5'd18:   third = 26'd87381;
      5'd19:   third = 26'd174762;
      5'd20:   third = 26'd349525;
      5'd21:   third = 26'd699050;
      5'd22:   third = 26'd1398101;
      5'd23:   third = 26'd2796202;
      5'd24:   third = 26'd5592405;
      default: third = 26'd11184810;
    endcase
    return intra ? third : (third >> 1);
  endfunction

  // Block kinds of the transform engine
  typedef enum logic [1:0] {
    OpBlock4 = 2'd0,
    OpBlock8 = 2'd1,
    OpAc4 = 2'd2,
    OpDc4 = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [1:0] plane;
    logic [3:0] blk;
    logic [2:0] rem6;
    logic [3:0] div6;
    logic intra;
    deq_t dc;
  } xform_op_t;

  // Pixel offsets {y, x} of a 4x4 block in decoding order
  function automatic logic [7:0] blk4_pos(input logic [3:0] blk);
    return {blk[3], blk[1], 2'b00, blk[2], blk[0], 2'b00};
  endfunction

  // Working pixels of a macroblock, 24 beats of 16 samples
  typedef logic [23:0][15:0][7:0] mb_pix_t;

  // Quadrant vectors of a partition result
  function automatic logic [3:0][2*kul_pkg::MvWidth-1:0] quadrants(input kul_pkg::part_e part,
                                                                   input kul_pkg::mv_t [3:0] mv);
    case (part)
      kul_pkg::Part16x16: return {mv[0], mv[0], mv[0], mv[0]};
      kul_pkg::Part16x8: return {mv[1], mv[1], mv[0], mv[0]};
      kul_pkg::Part8x16: return {mv[1], mv[0], mv[1], mv[0]};
      default: return mv;
    endcase
  endfunction

  // Sequencer states of the reconstruction core
  typedef enum logic [4:0] {
    StIdle,
    StRowUp,
    StRowUpRight,
    StRowWait,
    StDecide,
    StForceSkip,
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
  } rec_state_e;

  // Row store word: bottom pixels and final state of one macroblock column
  typedef struct packed {
    logic [15:0][7:0] luma;
    logic [15:0][7:0] chroma;
    kul_pkg::mv_t q2;
    kul_pkg::mv_t q3;
    logic intra;
    logic [3:0][3:0] modes;
    logic [3:0][4:0] tc;
    logic [1:0][1:0][4:0] chroma_tc;
  } row_entry_t;

  // Left macroblock: right column and final state
  typedef struct packed {
    logic [15:0][7:0] luma;
    logic [1:0][7:0][7:0] chroma;
    kul_pkg::mv_t q1;
    kul_pkg::mv_t q3;
    logic intra;
    logic [3:0][3:0] modes;
    logic [3:0][4:0] tc;
    logic [1:0][1:0][4:0] chroma_tc;
  } left_entry_t;

  // Intra modes chosen by the estimate
  typedef struct packed {
    logic [15:0][3:0] i4_modes;
    logic [3:0][3:0] i8_modes;
    logic [1:0] i16_mode;
    logic [1:0] chroma_mode;
  } intra_choice_t;

  // Intra candidate cost on a P picture, a bit wider than cost_t so the penalty never wraps
  typedef logic [kul_pkg::CostWidth:0] intra_cost_t;

  // Four bits of lambda, the growth of an I_NxN mb_type in a P slice
  function automatic intra_cost_t intra_penalty(input kul_pkg::qp_t qp);
    return intra_cost_t'(kul_pkg::lambda(qp)) << 2;
  endfunction

endpackage
