// Cover points of the slice writer, bound into kul_nal
module kul_cover_nal (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        skip_run_restart_i,
    input logic        pic_start_i,
    input logic [12:0] width_i,
    input logic [11:0] height_i,
    input logic [31:0] crop_bottom_i
);

  skip_run_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_run_restart_i);
  // 1920x1080 is coded as 1088 rows, and the SPS crops the 8 rows in units of 2
  hd_1080_cropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pic_start_i && width_i == 13'd1920 && height_i == 12'd1080 && crop_bottom_i == 32'd4);

endmodule
