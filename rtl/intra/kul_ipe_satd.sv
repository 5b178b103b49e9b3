// 4x4 Hadamard SATD engine, three register stages, one block a cycle
module kul_ipe_satd
  import kul_ipe_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  valid_i,
  input  job_t                  job_i,
  input  blk4_t                 src_i,
  input  blk4_t                 pred_i,
  output logic                  valid_o,
  output job_t                  job_o,
  output logic  [SatdWidth-1:0] satd_o
);

  typedef logic signed [11:0] row_coef_t;
  typedef logic [13:0] abs_coef_t;

  row_coef_t [3:0][3:0] rows;
  row_coef_t [3:0][3:0] rows_q;
  abs_coef_t [3:0][3:0] coefs;
  abs_coef_t [3:0][3:0] coefs_q;
  logic [2:0] valid_q;
  job_t [2:0] job_q;
  logic [SatdWidth:0] sum;
  logic [SatdWidth-1:0] satd_q;

  // Differences and the horizontal transform
  always_comb begin
    for (int y = 0; y < 4; y++) begin
      row_coef_t d0, d1, d2, d3;
      row_coef_t s01, s23, t01, t23;
      d0 = row_coef_t'({1'b0, src_i[y][0]}) - row_coef_t'({1'b0, pred_i[y][0]});
      d1 = row_coef_t'({1'b0, src_i[y][1]}) - row_coef_t'({1'b0, pred_i[y][1]});
      d2 = row_coef_t'({1'b0, src_i[y][2]}) - row_coef_t'({1'b0, pred_i[y][2]});
      d3 = row_coef_t'({1'b0, src_i[y][3]}) - row_coef_t'({1'b0, pred_i[y][3]});
      s01 = d0 + d1;
      s23 = d2 + d3;
      t01 = d0 - d1;
      t23 = d2 - d3;
      rows[y][0] = s01 + s23;
      rows[y][1] = s01 - s23;
      rows[y][2] = t01 - t23;
      rows[y][3] = t01 + t23;
    end
  end

  // Vertical transform and magnitudes
  always_comb begin
    for (int x = 0; x < 4; x++) begin
      logic signed [13:0] s01, s23, t01, t23;
      logic signed [13:0] c[4];
      s01  = 14'(rows_q[0][x]) + 14'(rows_q[1][x]);
      s23  = 14'(rows_q[2][x]) + 14'(rows_q[3][x]);
      t01  = 14'(rows_q[0][x]) - 14'(rows_q[1][x]);
      t23  = 14'(rows_q[2][x]) - 14'(rows_q[3][x]);
      c[0] = s01 + s23;
      c[1] = s01 - s23;
      c[2] = t01 - t23;
      c[3] = t01 + t23;
      for (int k = 0; k < 4; k++) begin
        coefs[k][x] = (c[k] < 0) ? abs_coef_t'(-c[k]) : abs_coef_t'(c[k]);
      end
    end
  end

  always_comb begin
    sum = '0;
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        sum = sum + (SatdWidth + 1)'(coefs_q[y][x]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rows_q  <= rows;
    coefs_q <= coefs;
    satd_q  <= sum[SatdWidth:1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      job_q   <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      job_q   <= {job_q[1:0], job_i};
    end
  end

  assign valid_o = valid_q[2];
  assign job_o   = job_q[2];
  assign satd_o  = satd_q;

endmodule
