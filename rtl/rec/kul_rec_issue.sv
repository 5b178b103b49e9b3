// Residual blocks for the transform engine and the transform size decision
module kul_rec_issue
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  rec_state_e             state_i,
    input  logic       [ 3:0]      count_i,
    input  logic       [ 3:0]      blk_i,
    input  logic                   block8_i,
    input  logic                   use_8x8_i,
    input  mb_pix_t                src_i,
    input  mb_pix_t                pred_i,
    input  logic       [ 2:0]      rem6_i,
    input  logic       [ 3:0]      div6_i,
    input  logic       [ 2:0]      chroma_rem6_i,
    input  logic       [ 3:0]      chroma_div6_i,
    input  logic                   intra_i,
    input  logic                   eng_ready_i,
    input  deq_t       [15:0]      dc_luma_i,
    input  deq_t       [ 1:0][3:0] dc_chroma_i,
    output logic                   eng_valid_o,
    output xform_op_t              eng_op_o,
    output res_t       [63:0]      eng_res_o,
    output res_t       [63:0]      tsize_res_o
);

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

  xform_op_t op_base;

  always_comb begin
    op_base = '0;
    op_base.rem6 = rem6_i;
    op_base.div6 = div6_i;
    op_base.intra = intra_i;
  end

  always_comb begin
    logic [63:0][7:0] src_pix;
    logic [63:0][7:0] pred_pix;
    eng_valid_o = 1'b0;
    eng_op_o = op_base;
    src_pix = '0;
    pred_pix = '0;
    case (state_i)
      StInterLuma: begin
        if (use_8x8_i) begin
          eng_valid_o = eng_ready_i;
          eng_op_o.kind = OpBlock8;
          eng_op_o.blk = {2'b00, count_i[1:0]};
          src_pix = get_block8(src_i, count_i[1:0]);
          pred_pix = get_block8(pred_i, count_i[1:0]);
        end else begin
          eng_valid_o = 1'b1;
          eng_op_o.kind = OpBlock4;
          eng_op_o.blk = count_i[3:0];
          src_pix[15:0] = get_block4(src_i, 2'd0, count_i[3:0]);
          pred_pix[15:0] = get_block4(pred_i, 2'd0, count_i[3:0]);
        end
      end
      StLumaDcPass, StLumaAcPass: begin
        eng_valid_o = 1'b1;
        eng_op_o.kind = (state_i == StLumaDcPass) ? OpDc4 : OpAc4;
        eng_op_o.blk = count_i[3:0];
        eng_op_o.dc = dc_luma_i[{blk4_pos(count_i[3:0]) [7:6], blk4_pos(count_i[3:0]) [3:2]}];
        src_pix[15:0] = get_block4(src_i, 2'd0, count_i[3:0]);
        pred_pix[15:0] = get_block4(pred_i, 2'd0, count_i[3:0]);
      end
      StBlockIssue: begin
        eng_valid_o = eng_ready_i;
        if (block8_i) begin
          eng_op_o.kind = OpBlock8;
          eng_op_o.blk = {2'b00, blk_i[1:0]};
          src_pix = get_block8(src_i, blk_i[1:0]);
          pred_pix = get_block8(pred_i, blk_i[1:0]);
        end else begin
          eng_op_o.kind  = OpBlock4;
          eng_op_o.blk   = blk_i;
          src_pix[15:0]  = get_block4(src_i, 2'd0, blk_i);
          pred_pix[15:0] = get_block4(pred_i, 2'd0, blk_i);
        end
      end
      StChromaDcPass, StChromaAcPass: begin
        eng_valid_o = (state_i == StChromaAcPass) || eng_ready_i;
        eng_op_o.kind = (state_i == StChromaDcPass) ? OpDc4 : OpAc4;
        eng_op_o.plane = count_i[2] ? 2'd2 : 2'd1;
        eng_op_o.blk = {2'b00, count_i[1:0]};
        eng_op_o.rem6 = chroma_rem6_i;
        eng_op_o.div6 = chroma_div6_i;
        eng_op_o.dc = dc_chroma_i[count_i[2]][count_i[1:0]];
        src_pix[15:0] = get_block4(src_i, count_i[2] ? 2'd2 : 2'd1, {2'b00, count_i[1:0]});
        pred_pix[15:0] = get_block4(pred_i, count_i[2] ? 2'd2 : 2'd1, {2'b00, count_i[1:0]});
      end
      default: eng_valid_o = 1'b0;
    endcase
    for (int i = 0; i < 64; i++) eng_res_o[i] = res_t'(src_pix[i]) - res_t'(pred_pix[i]);
  end

  // Transform size residuals, one 8x8 block a cycle
  res_t [63:0] tsize_res;

  always_comb begin
    logic [63:0][7:0] src_pix;
    logic [63:0][7:0] pred_pix;
    src_pix  = get_block8(src_i, count_i[1:0]);
    pred_pix = get_block8(pred_i, count_i[1:0]);
    for (int i = 0; i < 64; i++) tsize_res[i] = res_t'(src_pix[i]) - res_t'(pred_pix[i]);
  end

  assign tsize_res_o = tsize_res;

endmodule
