// Transform size choice of inter macroblocks. One 8x8 luma residual block a cycle goes
// through the 8x8 and 4x4 Hadamards, and after the four blocks the 8x8 transform is
// chosen when the summed SA8D is below the summed SATD4.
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

  typedef logic signed [15:0] had_t;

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

  function automatic logic [15:0] magnitude(input logic [15:0] v);
    return v[15] ? -v : v;
  endfunction

  // Stage 1: rows
  logic s1_valid_q;
  logic [63:0][15:0] s1_row8_q;
  logic [63:0][15:0] s1_row4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int r = 0; r < 8; r++) begin
        logic [7:0][15:0] line;
        for (int c = 0; c < 8; c++) line[c] = 16'(in_res_i[8*r+c]);
        s1_row8_q[8*r+:8]   <= had8_1d(line);
        s1_row4_q[8*r+:4]   <= had4_line(line[3:0]);
        s1_row4_q[8*r+4+:4] <= had4_line(line[7:4]);
      end
    end
  end

  // Stage 2: columns and magnitudes
  logic s2_valid_q;
  logic [63:0][15:0] s2_abs8_q;
  logic [63:0][15:0] s2_abs4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int c = 0; c < 8; c++) begin
        logic [7:0][15:0] column8;
        logic [3:0][15:0] upper;
        logic [3:0][15:0] lower;
        for (int r = 0; r < 8; r++) column8[r] = s1_row8_q[8*r+c];
        column8 = had8_1d(column8);
        upper   = had4_line({s1_row4_q[24+c], s1_row4_q[16+c], s1_row4_q[8+c], s1_row4_q[c]});
        lower   = had4_line({s1_row4_q[56+c], s1_row4_q[48+c], s1_row4_q[40+c], s1_row4_q[32+c]});
        for (int r = 0; r < 8; r++) s2_abs8_q[8*r+c] <= magnitude(column8[r]);
        for (int r = 0; r < 4; r++) begin
          s2_abs4_q[8*r+c] <= magnitude(upper[r]);
          s2_abs4_q[8*(r+4)+c] <= magnitude(lower[r]);
        end
      end
    end
  end

  // Stage 3: block sums, SATD4 per 4x4 quadrant
  logic s3_valid_q;
  logic [SumWidth-1:0] s3_sa8d_q;
  logic [SumWidth-1:0] s3_satd_q;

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
      logic [3:0][SumWidth-1:0] sum4;
      sum8 = '0;
      sum4 = '0;
      for (int i = 0; i < 64; i++) begin
        sum8 = sum8 + SumWidth'(s2_abs8_q[i]);
        sum4[2*((i/8)/4)+(i%8)/4] = sum4[2*((i/8)/4)+(i%8)/4] + SumWidth'(s2_abs4_q[i]);
      end
      s3_sa8d_q <= (sum8 + SumWidth'(2)) >> 2;
      s3_satd_q <= (sum4[0] >> 1) + (sum4[1] >> 1) + (sum4[2] >> 1) + (sum4[3] >> 1);
    end
  end

  // Totals over the macroblock
  logic [SumWidth-1:0] total8_q;
  logic [SumWidth-1:0] total4_q;
  logic [2:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total8_q <= '0;
      total4_q <= '0;
      count_q <= '0;
      done_o <= 1'b0;
      use_8x8_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        total8_q <= '0;
        total4_q <= '0;
        count_q  <= '0;
      end else if (s3_valid_q) begin
        total8_q <= total8_q + s3_sa8d_q;
        total4_q <= total4_q + s3_satd_q;
        count_q  <= count_q + 3'd1;
        if (count_q == 3'd3) begin
          done_o <= 1'b1;
          use_8x8_o <= (total8_q + s3_sa8d_q) < (total4_q + s3_satd_q);
        end
      end
    end
  end

`ifndef SYNTHESIS
  four_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> (count_q < 3'd4))
  else $error("kul_rec_tsize: more than four blocks");
`endif

endmodule
