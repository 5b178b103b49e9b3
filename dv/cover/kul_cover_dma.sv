// Cover points of the AXI error responses, bound into kul_dma
module kul_cover_dma (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       r_take_i,
    input logic [1:0] r_resp_i,
    input logic       b_take_i,
    input logic [1:0] b_resp_i
);

  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  read_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && r_resp_i == RespSlvErr);
  read_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && r_resp_i == RespDecErr);
  write_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take_i && b_resp_i == RespSlvErr);
  write_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take_i && b_resp_i == RespDecErr);

endmodule
