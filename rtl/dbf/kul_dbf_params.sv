// Boundary strengths of every 4x4 edge segment and threshold indices of a macroblock
module kul_dbf_params
  import kul_pkg::*;
  import kul_dbf_pkg::*;
(
  // Position and epoch fields of the macroblock infos are not needed here
  // verilator lint_off UNUSEDSIGNAL
  input  dbf_info_t                   cur_i,
  input  dbf_info_t                   left_i,
  // verilator lint_on UNUSEDSIGNAL
  input  dbf_above_t                  above_i,
  input  logic                        left_avail_i,
  input  logic                        up_avail_i,
  input  logic                        disable_i,
  input  logic signed [3:0]           alpha_offset_div2_i,
  input  logic signed [3:0]           beta_offset_div2_i,
  input  logic signed [4:0]           chroma_qp_offset_i,
  output logic        [3:0][3:0][2:0] bs_vert_o,
  output logic        [3:0][3:0][2:0] bs_horz_o,
  output dbf_index_t  [2:0]           luma_index_o,
  output dbf_index_t  [2:0]           chroma_index_o
);

  localparam int unsigned CtxInternal = 0;
  localparam int unsigned CtxLeft = 1;
  localparam int unsigned CtxTop = 2;

  function automatic logic mv_far(input mv_t a, input mv_t b);
    logic signed [MvWidth:0] dx;
    logic signed [MvWidth:0] dy;
    dx = (MvWidth + 1)'(a.x) - (MvWidth + 1)'(b.x);
    dy = (MvWidth + 1)'(a.y) - (MvWidth + 1)'(b.y);
    return (dx >= 4) || (dx <= -4) || (dy >= 4) || (dy <= -4);
  endfunction

  function automatic logic [2:0] strength(input logic mb_edge, input logic intra_p,
                                          input logic intra_q, input logic nz_p, input logic nz_q,
                                          input mv_t mv_p, input mv_t mv_q);
    if (intra_p || intra_q) return mb_edge ? 3'd4 : 3'd3;
    if (nz_p || nz_q) return 3'd2;
    if (mv_far(mv_p, mv_q)) return 3'd1;
    return 3'd0;
  endfunction

  function automatic dbf_index_t make_index(input int qp_av, input int offset_a,
                                            input int offset_b);
    dbf_index_t index;
    int a;
    int b;
    a = qp_av + offset_a;
    b = qp_av + offset_b;
    index.index_a = 6'((a < 0) ? 0 : (a > 51) ? 51 : a);
    index.index_b = 6'((b < 0) ? 0 : (b > 51) ? 51 : b);
    return index;
  endfunction

  // Boundary strength per edge and 4x4 segment
  always_comb begin
    for (int e = 0; e < 4; e++) begin
      for (int i = 0; i < 4; i++) begin
        logic [3:0] q_blk;
        logic [3:0] p_blk;
        logic skip_edge;

        // Vertical edge e, block row i
        q_blk = 4'(4 * i + e);
        p_blk = 4'(4 * i + e - 1);
        skip_edge = disable_i || ((e == 0) && !left_avail_i) ||
            (cur_i.transform_8x8 && ((e & 1) == 1));
        if (skip_edge) begin
          bs_vert_o[e][i] = 3'd0;
        end else if (e == 0) begin
          bs_vert_o[e][i] = strength(
            1'b1,
            left_i.intra,
            cur_i.intra,
            left_i.nonzero[4*i+3],
            cur_i.nonzero[q_blk],
            left_i.quad_mv[2*(i/2)+1],
            cur_i.quad_mv[2*(i/2)]
          );
        end else begin
          bs_vert_o[e][i] = strength(
            1'b0,
            cur_i.intra,
            cur_i.intra,
            cur_i.nonzero[p_blk],
            cur_i.nonzero[q_blk],
            cur_i.quad_mv[2*(i/2)+(e-1)/2],
            cur_i.quad_mv[2*(i/2)+e/2]
          );
        end

        // Horizontal edge e, block column i
        q_blk = 4'(4 * e + i);
        p_blk = 4'(4 * (e - 1) + i);
        skip_edge = disable_i || ((e == 0) && !up_avail_i) || (cur_i.transform_8x8 && ((e & 1) == 1));
        if (skip_edge) begin
          bs_horz_o[e][i] = 3'd0;
        end else if (e == 0) begin
          bs_horz_o[e][i] = strength(
            1'b1,
            above_i.intra,
            cur_i.intra,
            above_i.nonzero[i],
            cur_i.nonzero[q_blk],
            above_i.mv[i/2],
            cur_i.quad_mv[i/2]
          );
        end else begin
          bs_horz_o[e][i] = strength(
            1'b0,
            cur_i.intra,
            cur_i.intra,
            cur_i.nonzero[p_blk],
            cur_i.nonzero[q_blk],
            cur_i.quad_mv[2*((e-1)/2)+i/2],
            cur_i.quad_mv[2*(e/2)+i/2]
          );
        end
      end
    end
  end

  // Threshold indices of the internal, left and top edge contexts
  always_comb begin
    int offset_a;
    int offset_b;
    int qpc_cur;
    int qpc_left;
    int qpc_above;
    offset_a = 2 * int'(alpha_offset_div2_i);
    offset_b = 2 * int'(beta_offset_div2_i);
    qpc_cur = int'(chroma_qp(int'(cur_i.qp) + int'(chroma_qp_offset_i)));
    qpc_left = int'(chroma_qp(int'(left_i.qp) + int'(chroma_qp_offset_i)));
    qpc_above = int'(chroma_qp(int'(above_i.qp) + int'(chroma_qp_offset_i)));
    luma_index_o[CtxInternal] = make_index(int'(cur_i.qp), offset_a, offset_b);
    luma_index_o[CtxLeft] =
        make_index((int'(cur_i.qp) + int'(left_i.qp) + 1) >>> 1, offset_a, offset_b);
    luma_index_o[CtxTop] =
        make_index((int'(cur_i.qp) + int'(above_i.qp) + 1) >>> 1, offset_a, offset_b);
    chroma_index_o[CtxInternal] = make_index(qpc_cur, offset_a, offset_b);
    chroma_index_o[CtxLeft] = make_index((qpc_cur + qpc_left + 1) >>> 1, offset_a, offset_b);
    chroma_index_o[CtxTop] = make_index((qpc_cur + qpc_above + 1) >>> 1, offset_a, offset_b);
  end

endmodule
