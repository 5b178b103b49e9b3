// Window read return of kul_fme: read tags delayed to the data and the two luma regions
module kul_fme_region
  import kul_pkg::*;
#(
  parameter int unsigned RegionSize = 22
) (
  input  logic                                                      clk_i,
  input  logic                                                      rst_ni,
  input  logic                                                      rd_valid_i,
  input  logic                                                      rd_chroma_i,
  input  logic                                                      rd_skip_i,
  input  logic                                                      rd_buf_i,
  input  logic [          5:0]                                      rd_row_i,
  input  logic [          4:0]                                      rd_offset_i,
  input  mv_t                                                       rd_mv_i,
  input  logic                                                      data_valid_i,
  input  logic [WinPixels-1:0][           7:0]                      data_i,
  output logic                                                      busy_o,
  output logic                                                      chroma_valid_o,
  output logic                                                      chroma_skip_o,
  output logic [          5:0]                                      chroma_row_o,
  output logic [          3:0]                                      chroma_offset_o,
  output logic [          2:0]                                      chroma_frac_x_o,
  output logic [          2:0]                                      chroma_frac_y_o,
  output logic [          1:0][RegionSize-1:0][RegionSize-1:0][7:0] region_o
);

  localparam int unsigned Ret = WinRdLatency - 1;

  // Read tags, aligned to the returning data
  logic [WinRdLatency-1:0] ret_valid_q;
  logic [WinRdLatency-1:0] ret_chroma_q;
  logic [WinRdLatency-1:0][5:0] ret_row_q;
  logic [WinRdLatency-1:0][4:0] ret_offset_q;
  logic [WinRdLatency-1:0] ret_skip_q;
  logic [WinRdLatency-1:0] ret_buf_q;
  logic [WinRdLatency-1:0][2:0] ret_frac_x_q;
  logic [WinRdLatency-1:0][2:0] ret_frac_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
      ret_chroma_q <= '0;
      ret_row_q <= '0;
      ret_offset_q <= '0;
      ret_skip_q <= '0;
      ret_buf_q <= '0;
      ret_frac_x_q <= '0;
      ret_frac_y_q <= '0;
    end else begin
      ret_valid_q[0] <= rd_valid_i;
      ret_chroma_q[0] <= rd_chroma_i;
      ret_row_q[0] <= rd_row_i;
      ret_offset_q[0] <= rd_offset_i;
      ret_skip_q[0] <= rd_skip_i;
      ret_buf_q[0] <= rd_buf_i;
      ret_frac_x_q[0] <= unsigned'(rd_mv_i.x[2:0]);
      ret_frac_y_q[0] <= unsigned'(rd_mv_i.y[2:0]);
      for (int unsigned i = 1; i < WinRdLatency; i++) begin
        ret_valid_q[i] <= ret_valid_q[i-1];
        ret_chroma_q[i] <= ret_chroma_q[i-1];
        ret_row_q[i] <= ret_row_q[i-1];
        ret_offset_q[i] <= ret_offset_q[i-1];
        ret_skip_q[i] <= ret_skip_q[i-1];
        ret_buf_q[i] <= ret_buf_q[i-1];
        ret_frac_x_q[i] <= ret_frac_x_q[i-1];
        ret_frac_y_q[i] <= ret_frac_y_q[i-1];
      end
    end
  end

  logic ret_luma;

  assign ret_luma = ret_valid_q[Ret] && !ret_chroma_q[Ret];
  assign busy_o = (ret_valid_q != '0);
  assign chroma_valid_o = ret_valid_q[Ret] && ret_chroma_q[Ret];
  assign chroma_skip_o = ret_skip_q[Ret];
  assign chroma_row_o = ret_row_q[Ret];
  assign chroma_offset_o = ret_offset_q[Ret][3:0];
  assign chroma_frac_x_o = ret_frac_x_q[Ret];
  assign chroma_frac_y_o = ret_frac_y_q[Ret];

  // Luma regions, two so that the next partition's region loads during the search
  logic [1:0][RegionSize-1:0][RegionSize-1:0][7:0] region_q;

  always_ff @(posedge clk_i) begin
    if (ret_luma) begin
      for (int unsigned c = 0; c < RegionSize; c++) begin
        region_q[ret_buf_q[Ret]][ret_row_q[Ret]][c] <= data_i[6'(ret_offset_q[Ret])+6'(c)];
      end
    end
  end

  assign region_o = region_q;

  // verilog_format: off
`ifndef SYNTHESIS
  read_data_returns : assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_q[Ret] |->
      data_valid_i)
    else $error("kul_fme_region: window read data missing");
  luma_row_in_region : assert property (@(posedge clk_i) disable iff (!rst_ni) ret_luma |->
      (32'(ret_row_q[Ret]) < RegionSize))
    else $error("kul_fme_region: luma row outside the region");
`endif
// verilog_format: on

endmodule
