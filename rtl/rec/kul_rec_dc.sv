// DC Hadamard paths of kul_rec for Intra16x16 luma and 4:2:0 chroma. The DCs of the
// 4x4 blocks are collected by block position, transformed into registers, and quantized
// one lane a cycle. The levels then go through the inverse Hadamard, again registered,
// and the DC scaling of 8.5.10 and 8.5.11 one lane a cycle, since a macroblock needs
// this only once.
module kul_rec_dc
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               collect_valid_i,
    input  logic   [ 1:0]      collect_plane_i,
    input  logic   [ 3:0]      collect_blk_i,
    input  coef_t              collect_dc_i,
    input  logic               start_i,
    input  logic               chroma_i,
    input  logic   [ 2:0]      luma_rem6_i,
    input  logic   [ 3:0]      luma_div6_i,
    input  logic   [ 2:0]      chroma_rem6_i,
    input  logic   [ 3:0]      chroma_div6_i,
    input  logic               intra_i,
    output logic               busy_o,
    output logic               done_o,
    output level_t [15:0]      luma_level_o,
    output level_t [ 1:0][3:0] chroma_level_o,
    output deq_t   [15:0]      luma_dc_o,
    output deq_t   [ 1:0][3:0] chroma_dc_o
);

  typedef enum logic [2:0] {
    DcIdle    = 3'd0,
    DcForward = 3'd1,
    DcQuant   = 3'd2,
    DcInverse = 3'd3,
    DcScale   = 3'd4
  } dc_state_e;

  dc_state_e state_q;
  logic [3:0] index_q;
  logic chroma_q;

  coef_t [15:0] luma_in_q;
  coef_t [1:0][3:0] chroma_in_q;
  level_t [15:0] luma_c_q;
  level_t [1:0][3:0] chroma_c_q;

  // Collection by block position
  always_ff @(posedge clk_i) begin
    if (collect_valid_i) begin
      if (collect_plane_i == 2'd0) begin
        luma_in_q[{
          collect_blk_i[3], collect_blk_i[1], collect_blk_i[2], collect_blk_i[0]
        }] <= collect_dc_i;
      end else begin
        chroma_in_q[collect_plane_i[1]][collect_blk_i[1:0]] <= collect_dc_i;
      end
    end
  end

  // Forward Hadamards, registered so that the quantizer lane starts from flops
  logic [15:0][CoefWidth-1:0] luma_had;
  coef_t [1:0][3:0] chroma_had;
  logic [15:0][CoefWidth-1:0] luma_had_q;
  coef_t [1:0][3:0] chroma_had_q;

  assign luma_had = had4_2d(luma_in_q);

  always_ff @(posedge clk_i) begin
    if (state_q == DcForward) begin
      luma_had_q   <= luma_had;
      chroma_had_q <= chroma_had;
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      chroma_had[p][0] = chroma_in_q[p][0] + chroma_in_q[p][1] + chroma_in_q[p][2] +
                         chroma_in_q[p][3];
      chroma_had[p][1] = chroma_in_q[p][0] - chroma_in_q[p][1] + chroma_in_q[p][2] -
                         chroma_in_q[p][3];
      chroma_had[p][2] = chroma_in_q[p][0] + chroma_in_q[p][1] - chroma_in_q[p][2] -
                         chroma_in_q[p][3];
      chroma_had[p][3] = chroma_in_q[p][0] - chroma_in_q[p][1] - chroma_in_q[p][2] +
                         chroma_in_q[p][3];
    end
  end

  // One quantizer lane. The QP and the rounding offset are held from the forward step,
  // so the lanes see no port on their path.
  logic [2:0] rem6;
  logic [3:0] div6;
  logic [4:0] qbits;
  logic [25:0] offset;
  coef_t lane_coef;
  level_t lane_level;

  logic [3:0] div6_in;

  assign div6_in = chroma_q ? chroma_div6_i : luma_div6_i;

  always_ff @(posedge clk_i) begin
    if (state_q == DcForward) begin
      rem6   <= chroma_q ? chroma_rem6_i : luma_rem6_i;
      div6   <= div6_in;
      offset <= quant_offset(5'(15 + int'(div6_in)), intra_i) << 1;
    end
  end

  assign qbits = 5'(16 + int'(div6));

  always_comb begin
    if (chroma_q) begin
      lane_coef = chroma_had_q[index_q[2]][index_q[1:0]];
    end else begin
      lane_coef = (coef_t'(luma_had_q[index_q]) + coef_t'(1)) >>> 1;
    end
    lane_level = quantize(lane_coef, quant_mf(rem6, 1'b0, 3'd0), qbits, offset);
  end

  // Inverse Hadamards of the levels, registered before the scaling lane
  logic [15:0][CoefWidth-1:0] luma_c_wide;
  logic [15:0][CoefWidth-1:0] luma_f;
  coef_t [1:0][3:0] chroma_f;
  logic [15:0][CoefWidth-1:0] luma_f_q;
  coef_t [1:0][3:0] chroma_f_q;

  always_ff @(posedge clk_i) begin
    if (state_q == DcInverse) begin
      luma_f_q   <= luma_f;
      chroma_f_q <= chroma_f;
    end
  end

  always_comb begin
    for (int i = 0; i < 16; i++) luma_c_wide[i] = CoefWidth'(luma_c_q[i]);
    luma_f = had4_2d(luma_c_wide);
    for (int p = 0; p < 2; p++) begin
      chroma_f[p][0] = coef_t'(chroma_c_q[p][0]) + coef_t'(chroma_c_q[p][1]) +
                       coef_t'(chroma_c_q[p][2]) + coef_t'(chroma_c_q[p][3]);
      chroma_f[p][1] = coef_t'(chroma_c_q[p][0]) - coef_t'(chroma_c_q[p][1]) +
                       coef_t'(chroma_c_q[p][2]) - coef_t'(chroma_c_q[p][3]);
      chroma_f[p][2] = coef_t'(chroma_c_q[p][0]) + coef_t'(chroma_c_q[p][1]) -
                       coef_t'(chroma_c_q[p][2]) - coef_t'(chroma_c_q[p][3]);
      chroma_f[p][3] = coef_t'(chroma_c_q[p][0]) - coef_t'(chroma_c_q[p][1]) -
                       coef_t'(chroma_c_q[p][2]) + coef_t'(chroma_c_q[p][3]);
    end
  end

  // One scaling lane
  deq_t   lane_dc;
  level_t scale_in;

  always_comb begin
    if (chroma_q) begin
      scale_in = level_t'(chroma_f_q[index_q[2]][index_q[1:0]]);
      lane_dc  = dequantize(scale_in, dequant_v(rem6, 1'b0, 3'd0), div6, DeqHalf);
    end else begin
      scale_in = level_t'(luma_f_q[index_q]);
      lane_dc  = dequantize(scale_in, dequant_v(rem6, 1'b0, 3'd0), div6, DeqQuarter);
    end
  end

  // Sequencer
  logic last_index;

  assign last_index = chroma_q ? (index_q == 4'd7) : (index_q == 4'd15);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= DcIdle;
      index_q  <= '0;
      chroma_q <= 1'b0;
      done_o   <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (clear_i) begin
        state_q <= DcIdle;
        index_q <= '0;
      end else begin
        case (state_q)
          DcIdle: begin
            if (start_i) begin
              state_q  <= DcForward;
              index_q  <= '0;
              chroma_q <= chroma_i;
            end
          end
          DcForward: state_q <= DcQuant;
          DcQuant: begin
            index_q <= last_index ? '0 : index_q + 4'd1;
            if (last_index) begin
              state_q <= DcInverse;
            end
          end
          DcInverse: state_q <= DcScale;
          DcScale: begin
            index_q <= last_index ? '0 : index_q + 4'd1;
            if (last_index) begin
              state_q <= DcIdle;
              done_o  <= 1'b1;
            end
          end
          default:   state_q <= DcIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == DcQuant) begin
      if (chroma_q) begin
        chroma_c_q[index_q[2]][index_q[1:0]] <= lane_level;
      end else begin
        luma_c_q[index_q] <= lane_level;
      end
    end
    if (state_q == DcScale) begin
      if (chroma_q) begin
        chroma_dc_o[index_q[2]][index_q[1:0]] <= lane_dc;
      end else begin
        luma_dc_o[index_q] <= lane_dc;
      end
    end
  end

  assign busy_o = (state_q != DcIdle);

  // Luma DC levels leave in zig-zag order, chroma DC in raster order
  always_comb begin
    for (int k = 0; k < 16; k++) luma_level_o[k] = luma_c_q[Scan4[k]];
  end
  assign chroma_level_o = chroma_c_q;

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == DcIdle))
  else $error("kul_rec_dc: start while busy");
  no_collect_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) collect_valid_i |-> (state_q == DcIdle))
  else $error("kul_rec_dc: collection during a transform");
`endif

endmodule
