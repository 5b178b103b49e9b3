// Transform size choice of inter macroblocks. Each 8x8 luma residual block is held at the
// input for four cycles, and each cycle we transform two of its columns through the 8x8
// and the 4x4 Hadamards and add up their magnitudes. After the four blocks the 8x8
// transform is chosen when the summed SA8D is below the summed SATD4.
module kul_rec_tsize
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic        in_valid_i,
    input  res_t [63:0] in_res_i,
    output logic        done_o,
    output logic        use_8x8_o
);

  localparam int unsigned SumWidth = 24;
  localparam int unsigned Blocks = 4;

  typedef logic signed [15:0] had_t;
  typedef logic [1:0] step_t;

  // Sylvester-ordered 8-point Hadamard
  function automatic logic [7:0][15:0] had8_1d(input logic [7:0][15:0] x);
    had_t [7:0] a, b, c;
    for (int i = 0; i < 4; i++) begin
      a[i]   = had_t'(x[i]) + had_t'(x[i+4]);
      a[i+4] = had_t'(x[i]) - had_t'(x[i+4]);
    end
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 2; i++) begin
        b[4*h+i]   = a[4*h+i] + a[4*h+i+2];
        b[4*h+i+2] = a[4*h+i] - a[4*h+i+2];
      end
    end
    for (int i = 0; i < 4; i++) begin
      c[2*i]   = b[2*i] + b[2*i+1];
      c[2*i+1] = b[2*i] - b[2*i+1];
    end
    return c;
  endfunction

  function automatic logic [3:0][15:0] had4_line(input logic [3:0][15:0] x);
    had_t s01, s23, d01, d23;
    logic [3:0][15:0] y;
    s01  = had_t'(x[0]) + had_t'(x[1]);
    s23  = had_t'(x[2]) + had_t'(x[3]);
    d01  = had_t'(x[0]) - had_t'(x[1]);
    d23  = had_t'(x[2]) - had_t'(x[3]);
    y[0] = s01 + s23;
    y[1] = s01 - s23;
    y[2] = d01 - d23;
    y[3] = d01 + d23;
    return y;
  endfunction

  function automatic had_t add_sub(input had_t a, input had_t b, input logic subtract);
    return subtract ? a - b : a + b;
  endfunction

  function automatic logic [15:0] magnitude(input logic [15:0] v);
    return v[15] ? -v : v;
  endfunction

  // Stage 1: two columns of each row's transforms
  // Step s takes columns 2s and 2s + 1. Their Sylvester rows differ only in the sign of
  // the odd inputs, so each row needs one signed even sum and one odd sum. The two 4x4
  // columns of a step lie in one half of the block and use the same trick on four inputs.
  step_t step_q;
  logic s1_valid_q;
  step_t s1_step_q;
  logic [7:0][1:0][15:0] s1_col8_q;
  logic [7:0][1:0][15:0] s1_col4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
      if (start_i) begin
        step_q <= '0;
      end else if (in_valid_i) begin
        step_q <= step_q + step_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_step_q <= step_q;
      for (int r = 0; r < 8; r++) begin
        had_t [7:0] x;
        had_t even, odd;
        had_t [3:0] half;
        for (int c = 0; c < 8; c++) x[c] = had_t'(in_res_i[8*r+c]);

        even = add_sub(add_sub(x[0], x[2], step_q[0]), add_sub(x[4], x[6], step_q[0]), step_q[1]);
        odd  = add_sub(add_sub(x[1], x[3], step_q[0]), add_sub(x[5], x[7], step_q[0]), step_q[1]);
        s1_col8_q[r][0] <= even + odd;
        s1_col8_q[r][1] <= even - odd;

        half = step_q[1] ? x[7:4] : x[3:0];
        s1_col4_q[r][0] <= add_sub(half[0] + half[1], half[2] + half[3], step_q[0]);
        s1_col4_q[r][1] <= add_sub(half[0] - half[1], half[2] - half[3], step_q[0]);
      end
    end
  end

  // Stage 2: column transforms and magnitudes
  logic s2_valid_q;
  step_t s2_step_q;
  logic [1:0][7:0][15:0] s2_abs8_q;
  logic [1:0][7:0][15:0] s2_abs4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_step_q <= s1_step_q;
      for (int j = 0; j < 2; j++) begin
        logic [7:0][15:0] column8;
        logic [3:0][15:0] upper;
        logic [3:0][15:0] lower;
        for (int r = 0; r < 8; r++) column8[r] = s1_col8_q[r][j];
        column8 = had8_1d(column8);
        upper   = had4_line({s1_col4_q[3][j], s1_col4_q[2][j], s1_col4_q[1][j], s1_col4_q[0][j]});
        lower   = had4_line({s1_col4_q[7][j], s1_col4_q[6][j], s1_col4_q[5][j], s1_col4_q[4][j]});
        for (int r = 0; r < 8; r++) s2_abs8_q[j][r] <= magnitude(column8[r]);
        for (int r = 0; r < 4; r++) begin
          s2_abs4_q[j][r]   <= magnitude(upper[r]);
          s2_abs4_q[j][r+4] <= magnitude(lower[r]);
        end
      end
    end
  end

  // Stage 3: sums of the step, the 4x4 ones per quadrant
  logic s3_valid_q;
  step_t s3_step_q;
  logic [SumWidth-1:0] s3_sum8_q;
  logic [1:0][SumWidth-1:0] s3_sum4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      logic [SumWidth-1:0] sum8;
      logic [1:0][SumWidth-1:0] sum4;
      sum8 = '0;
      sum4 = '0;
      for (int j = 0; j < 2; j++) begin
        for (int r = 0; r < 8; r++) begin
          sum8 = sum8 + SumWidth'(s2_abs8_q[j][r]);
          sum4[r/4] = sum4[r/4] + SumWidth'(s2_abs4_q[j][r]);
        end
      end
      s3_step_q <= s2_step_q;
      s3_sum8_q <= sum8;
      s3_sum4_q <= sum4;
    end
  end

  // Stage 4: block and quadrant sums
  // A quadrant is complete after two steps and a block after four. The rounding of each
  // is applied to its own sum, as the reference defines SA8D and SATD4 per block.
  logic [SumWidth-1:0] block8_q;
  logic [1:0][SumWidth-1:0] quadrant_q;
  logic block_end_q;
  logic quadrant_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_end_q <= 1'b0;
      quadrant_end_q <= 1'b0;
    end else begin
      block_end_q <= s3_valid_q && (s3_step_q == 2'd3);
      quadrant_end_q <= s3_valid_q && s3_step_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      block8_q <= (s3_step_q == 2'd0) ? s3_sum8_q : block8_q + s3_sum8_q;
      for (int h = 0; h < 2; h++) begin
        quadrant_q[h] <= s3_step_q[0] ? quadrant_q[h] + s3_sum4_q[h] : s3_sum4_q[h];
      end
    end
  end

  // Totals over the macroblock
  logic [SumWidth-1:0] total8_q;
  logic [SumWidth-1:0] total4_q;
  logic [2:0] count_q;
  logic finish_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total8_q <= '0;
      total4_q <= '0;
      count_q <= '0;
      finish_q <= 1'b0;
      done_o <= 1'b0;
      use_8x8_o <= 1'b0;
    end else begin
      done_o   <= finish_q;
      finish_q <= 1'b0;
      if (finish_q) begin
        use_8x8_o <= total8_q < total4_q;
      end
      if (start_i) begin
        total8_q <= '0;
        total4_q <= '0;
        count_q  <= '0;
      end else begin
        if (block_end_q) begin
          total8_q <= total8_q + ((block8_q + SumWidth'(2)) >> 2);
          count_q  <= count_q + 3'd1;
          finish_q <= (count_q == 3'(Blocks - 1));
        end
        if (quadrant_end_q) begin
          total4_q <= total4_q + (quadrant_q[0] >> 1) + (quadrant_q[1] >> 1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  four_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_end_q |-> (count_q < 3'(Blocks)))
  else $error("kul_rec_tsize: more than four blocks");
  block_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && (step_q != 2'd0) |-> $stable(
      in_res_i
  ))
  else $error("kul_rec_tsize: block changed within its four steps");
`endif

endmodule
