// Cover points of the CAVLC code engine, bound into kul_ec_block
module kul_cover_cavlc (
    input logic             clk_i,
    input logic             rst_ni,
    // Token phase of a block
    input logic             token_i,
    // coeff_token table: nC 0 to 1, 2 to 3, 4 to 7, 8 and up, and -1 for chroma DC
    input logic [4:0]       table_i,
    input logic [4:0]       total_i,
    // First level of a block
    input logic             first_level_i,
    input logic [1:0]       ones_i,
    // Level items as they are turned into codes
    input logic [1:0]       level_i,
    input logic [1:0][ 2:0] suffix_length_i,
    input logic [1:0][16:0] level_code_i
);

  // levelCode 14 to 29 takes level_prefix 14 at suffixLength 0, and the next 4096 values
  // take the escape with level_prefix 15
  logic [1:0] prefix14;
  logic [1:0] prefix15;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign prefix14[s] = level_i[s] && suffix_length_i[s] == '0 &&
        level_code_i[s] >= 17'd14 && level_code_i[s] < 17'd30;
    assign prefix15[s] = level_i[s] && suffix_length_i[s] == '0 &&
        level_code_i[s] >= 17'd30 && level_code_i[s] < 17'd4126;
  end

  sixteen_coefficients :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_i && total_i == 5'd16);
  level_prefix_14_suffix_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |prefix14);
  level_prefix_15_suffix_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |prefix15);
  first_level_ones_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_level_i && ones_i == 2'd0);
  first_level_ones_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_level_i && ones_i == 2'd1);
  first_level_ones_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_level_i && ones_i == 2'd2);
  nc_0_to_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_i && table_i[0]);
  nc_2_to_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_i && table_i[1]);
  nc_4_to_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_i && table_i[2]);
  nc_8_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_i && table_i[3]);
  nc_chroma_dc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_i && table_i[4]);

endmodule
