// Source, prediction and reconstruction of the macroblock in work
module kul_rec_pix
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   take_i,
    input  mb_pix_t                src_i,
    input  mb_pix_t                pred_i,
    input  logic                   pcm_i,
    input  rec_state_e             state_i,
    input  logic       [ 4:0]      count_i,
    input  logic                   intra_chroma_i,
    input  logic                   copy_i,
    input  logic       [15:0][7:0] pred_row_i,
    input  logic                   block8_i,
    input  logic       [ 1:0]      blk_i,
    input  logic       [ 3:0]      blk_x0_i,
    input  logic       [ 3:0]      blk_y0_i,
    input  logic       [15:0][7:0] pred4_i,
    input  logic       [63:0][7:0] pred8_i,
    input  logic                   resid_valid_i,
    input  op_kind_e               resid_kind_i,
    input  logic       [ 1:0]      resid_plane_i,
    input  logic       [ 3:0]      resid_blk_i,
    input  resid_t     [63:0]      resid_i,
    output mb_pix_t                src_o,
    output mb_pix_t                pred_o,
    output mb_pix_t                rec_o
);

  mb_pix_t src_q;
  mb_pix_t pred_q;
  mb_pix_t rec_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      src_q  <= src_i;
      pred_q <= pred_i;
    end
    if (pcm_i) begin
      rec_q <= src_q;
    end
    if (copy_i) begin
      rec_q <= pred_q;
    end
    if (state_i == StPred16 && count_i >= 5'd2) begin
      pred_q[count_i-5'd2] <= pred_row_i;
    end
    if (state_i == StChromaPred && intra_chroma_i && count_i >= 5'd2) begin
      pred_q[5'd16+count_i-5'd2] <= pred_row_i;
    end
    if (state_i == StBlockStore) begin
      if (block8_i) begin
        for (int r = 0; r < 8; r++) begin
          for (int c = 0; c < 8; c++) begin
            pred_q[{blk_i[1], 3'(r)}][{blk_i[0], 3'(c)}] <= pred8_i[8*r+c];
          end
        end
      end else begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            pred_q[blk_y0_i+4'(r)][blk_x0_i+4'(c)] <= pred4_i[4*r+c];
          end
        end
      end
    end
    if (resid_valid_i) begin
      if (resid_kind_i == OpBlock8) begin
        for (int r = 0; r < 8; r++) begin
          for (int c = 0; c < 8; c++) begin
            rec_q[{resid_blk_i[1], 3'(r)}][{resid_blk_i[0], 3'(c)}] <= recon_pixel(
                pred_q[{resid_blk_i[1], 3'(r)}][{resid_blk_i[0], 3'(c)}], resid_i[8*r+c]);
          end
        end
      end else if (resid_plane_i == 2'd0) begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            logic [3:0] row;
            logic [3:0] col;
            row = blk4_pos(resid_blk_i) [7:4] + 4'(r);
            col = blk4_pos(resid_blk_i) [3:0] + 4'(c);
            rec_q[row][col] <= recon_pixel(pred_q[row][col], resid_i[4*r+c]);
          end
        end
      end else begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            logic [4:0] row;
            logic [3:0] col;
            row = 5'd16 + 5'({resid_blk_i[1], 2'b00}) + 5'(r);
            col = {resid_blk_i[0], 3'b000} + 4'(2 * c) + 4'(resid_plane_i[1]);
            rec_q[row][col] <= recon_pixel(pred_q[row][col], resid_i[4*r+c]);
          end
        end
      end
    end
  end

  assign src_o  = src_q;
  assign pred_o = pred_q;
  assign rec_o  = rec_q;

endmodule
