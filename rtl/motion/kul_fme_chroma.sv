// Chroma eighth-sample prediction (H.264 8.4.2.2.2) of one output row a cycle from two
// consecutive window rows. A block of n rows takes n + 1 reads, and the first read of a
// block only primes the previous-row register.
module kul_fme_chroma #(
  parameter type tag_t = logic
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  valid_i,
  input  logic                  first_i,
  input  tag_t                  tag_i,
  input  logic [47:0][7:0]          data_i,
  input  logic [ 3:0]           offset_i,
  input  logic [ 2:0]           frac_x_i,
  input  logic [ 2:0]           frac_y_i,
  output logic                  valid_o,
  output tag_t                  tag_o,
  output logic [ 7:0][1:0][7:0] pred_o,
  output logic                  busy_o
);

  // Row alignment
  logic [8:0][1:0][7:0] cur_q;
  logic [8:0][1:0][7:0] prev_q;
  logic [2:0] frac_x_q;
  logic [2:0] frac_y_q;
  logic valid1_q;
  tag_t tag1_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned k = 0; k < 9; k++) begin
        cur_q[k][0] <= data_i[6'({offset_i, 1'b0})+6'(2*k)];
        cur_q[k][1] <= data_i[6'({offset_i, 1'b0})+6'(2*k+1)];
      end
      prev_q   <= cur_q;
      frac_x_q <= frac_x_i;
      frac_y_q <= frac_y_i;
      tag1_q   <= tag_i;
    end
  end

  // Bilinear weights and rounding
  always_ff @(posedge clk_i) begin
    logic [6:0] weight_a;
    logic [6:0] weight_b;
    logic [6:0] weight_c;
    logic [6:0] weight_d;
    weight_a = (7'd8 - 7'(frac_x_q)) * (7'd8 - 7'(frac_y_q));
    weight_b = 7'(frac_x_q) * (7'd8 - 7'(frac_y_q));
    weight_c = (7'd8 - 7'(frac_x_q)) * 7'(frac_y_q);
    weight_d = 7'(frac_x_q) * 7'(frac_y_q);
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        logic [13:0] sum;
        sum = 14'(weight_a) * 14'(prev_q[k][c]) + 14'(weight_b) * 14'(prev_q[k+1][c]) +
            14'(weight_c) * 14'(cur_q[k][c]) + 14'(weight_d) * 14'(cur_q[k+1][c]) + 14'd32;
        pred_o[k][c] <= 8'(sum >> 6);
      end
    end
    tag_o <= tag1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid1_q <= valid_i && !first_i;
      valid_o  <= valid1_q;
    end
  end

  assign busy_o = valid1_q || valid_o;

endmodule
