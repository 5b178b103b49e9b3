// SATD4 of one 4x4 difference block, (sum |H D H^T|) >> 1, in three stages
module kul_fme_satd #(
  parameter type tag_t = logic
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  valid_i,
  input  tag_t                  tag_i,
  input  logic [ 3:0][3:0][7:0] src_i,
  input  logic [ 3:0][3:0][7:0] pred_i,
  output logic                  valid_o,
  output tag_t                  tag_o,
  output logic [14:0]           satd_o
);

  typedef logic signed [11:0] row_t;
  typedef logic signed [13:0] coef_t;

  // Differences and the horizontal transform
  row_t [3:0][3:0] row_q;
  logic valid1_q;
  tag_t tag1_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < 4; r++) begin
      row_t d0;
      row_t d1;
      row_t d2;
      row_t d3;
      d0 = signed'(12'(src_i[r][0])) - signed'(12'(pred_i[r][0]));
      d1 = signed'(12'(src_i[r][1])) - signed'(12'(pred_i[r][1]));
      d2 = signed'(12'(src_i[r][2])) - signed'(12'(pred_i[r][2]));
      d3 = signed'(12'(src_i[r][3])) - signed'(12'(pred_i[r][3]));
      row_q[r][0] <= d0 + d1 + d2 + d3;
      row_q[r][1] <= d0 + d1 - d2 - d3;
      row_q[r][2] <= d0 - d1 - d2 + d3;
      row_q[r][3] <= d0 - d1 + d2 - d3;
    end
    tag1_q <= tag_i;
  end

  // Vertical transform and magnitudes
  logic [3:0][3:0][12:0] mag_q;
  logic valid2_q;
  tag_t tag2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < 4; c++) begin
      coef_t t0;
      coef_t t1;
      coef_t t2;
      coef_t t3;
      t0 = 14'(row_q[0][c]) + 14'(row_q[1][c]) + 14'(row_q[2][c]) + 14'(row_q[3][c]);
      t1 = 14'(row_q[0][c]) + 14'(row_q[1][c]) - 14'(row_q[2][c]) - 14'(row_q[3][c]);
      t2 = 14'(row_q[0][c]) - 14'(row_q[1][c]) - 14'(row_q[2][c]) + 14'(row_q[3][c]);
      t3 = 14'(row_q[0][c]) - 14'(row_q[1][c]) + 14'(row_q[2][c]) - 14'(row_q[3][c]);
      mag_q[0][c] <= 13'(t0[13] ? unsigned'(-t0) : unsigned'(t0));
      mag_q[1][c] <= 13'(t1[13] ? unsigned'(-t1) : unsigned'(t1));
      mag_q[2][c] <= 13'(t2[13] ? unsigned'(-t2) : unsigned'(t2));
      mag_q[3][c] <= 13'(t3[13] ? unsigned'(-t3) : unsigned'(t3));
    end
    tag2_q <= tag1_q;
  end

  // Sum and halve
  always_ff @(posedge clk_i) begin
    logic [15:0] sum;
    sum = '0;
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        sum += 16'(mag_q[r][c]);
      end
    end
    satd_o <= sum[15:1];
    tag_o  <= tag2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid_o  <= valid2_q;
    end
  end

endmodule
