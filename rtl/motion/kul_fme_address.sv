// Window read address of one row of a kul_fme region or chroma load
module kul_fme_address
  import kul_pkg::*;
(
  input  mb_x_t                      cur_x_i,
  input  mb_y_t                      cur_y_i,
  input  logic                       chroma_i,
  input  mv_t                        mv_i,
  input  part_e                      part_i,
  input  logic        [         1:0] index_i,
  input  logic        [         4:0] height_i,
  input  logic        [         5:0] count_i,
  output logic signed [MbXWidth+1:0] col_o,
  output logic signed [        12:0] row_o,
  output logic        [         4:0] offset_o,
  output logic        [         5:0] rows_o
);

  logic [4:0] part_x;
  logic [4:0] part_y;
  logic signed [MbXWidth+1:0] col_limit;

  assign part_x = ((part_i == Part8x16) || (part_i == Part8x8)) ? {1'b0, index_i[0], 3'b0} : 5'd0;
  assign part_y = (part_i == Part16x8) ? {1'b0, index_i[0], 3'b0} :
      (part_i == Part8x8) ? {1'b0, index_i[1], 3'b0} : 5'd0;
  assign col_limit = signed'({2'b00, cur_x_i}) + 10'sd3;

  always_comb begin
    logic signed [12:0] base_x;
    logic signed [12:0] base_y;
    logic signed [12:0] luma_x0;
    logic signed [12:0] luma_y0;
    logic signed [12:0] chroma_x0;
    logic signed [12:0] chroma_y0;
    logic signed [MbXWidth+1:0] strip;
    base_x = signed'({1'b0, cur_x_i, 4'b0000}) + signed'(13'(part_x));
    base_y = signed'({1'b0, cur_y_i, 4'b0000}) + signed'(13'(part_y));
    luma_x0 = base_x + 13'(mv_i.x >>> 2) - 13'sd3;
    luma_y0 = base_y + 13'(mv_i.y >>> 2) - 13'sd3;
    chroma_x0 = (base_x >>> 1) + 13'(mv_i.x >>> 3);
    chroma_y0 = (base_y >>> 1) + 13'(mv_i.y >>> 3);
    if (chroma_i) begin
      strip = (MbXWidth + 2)'(chroma_x0 >>> 3);
      col_o = (strip > col_limit) ? col_limit : strip;
      row_o = chroma_y0 + signed'(13'(count_i));
      offset_o = 5'(unsigned'(chroma_x0 - 13'(col_o <<< 3)));
    end else begin
      strip = (MbXWidth + 2)'(luma_x0 >>> 4);
      col_o = (strip > col_limit) ? col_limit : strip;
      row_o = luma_y0 + signed'(13'(count_i));
      offset_o = 5'(unsigned'(luma_x0 - 13'(col_o <<< 4)));
    end
    rows_o = chroma_i ? (6'(height_i >> 1) + 6'd1) : (6'(height_i) + 6'd6);
  end

endmodule
