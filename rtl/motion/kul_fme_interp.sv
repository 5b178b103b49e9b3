// Luma sample interpolation of one 4x4 block (H.264 8.4.2.2.1). The block's integer
// sample G of output (i, j) is window[i+2][j+2]. Stage 1 forms the unrounded horizontal
// and vertical six-tap sums, stage 2 the centre sums from the unrounded horizontal ones
// and the rounded half samples, and stage 3 picks or averages per fractional position.
module kul_fme_interp #(
  parameter type tag_t = logic
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 valid_i,
  input  tag_t                 tag_i,
  input  logic [8:0][8:0][7:0] window_i,
  input  logic [1:0]           frac_x_i,
  input  logic [1:0]           frac_y_i,
  output logic                 valid_o,
  output tag_t                 tag_o,
  output logic [3:0][3:0][7:0] pred_o
);

  typedef logic signed [15:0] tap_t;
  typedef logic signed [20:0] tap2_t;

  function automatic tap_t six_tap(input logic [7:0] e, input logic [7:0] f, input logic [7:0] g,
                                   input logic [7:0] h, input logic [7:0] i, input logic [7:0] j);
    return signed'(16'(e)) + signed'(16'(j)) - 16'sd5 * (signed'(16'(f)) + signed'(16'(i))) +
        16'sd20 * (signed'(16'(g)) + signed'(16'(h)));
  endfunction

  function automatic tap2_t six_tap_wide(input tap_t e, input tap_t f, input tap_t g, input tap_t h,
                                         input tap_t i, input tap_t j);
    return 21'(e) + 21'(j) - 21'sd5 * (21'(f) + 21'(i)) + 21'sd20 * (21'(g) + 21'(h));
  endfunction

  function automatic logic [7:0] clip_pixel(input logic signed [20:0] v);
    if (v < 0) return 8'd0;
    if (v > 21'sd255) return 8'd255;
    return v[7:0];
  endfunction

  function automatic logic [7:0] avg(input logic [7:0] a, input logic [7:0] b);
    return 8'((9'(a) + 9'(b) + 9'd1) >> 1);
  endfunction

  // Stage 1: horizontal sums on rows 0..8, vertical sums on columns 2..6
  tap_t [8:0][3:0] b1_q;
  tap_t [3:0][4:0] h1_q;
  logic [4:0][4:0][7:0] full_q;
  logic [1:0] frac_x1_q;
  logic [1:0] frac_y1_q;
  logic valid1_q;
  tag_t tag1_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < 9; r++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        b1_q[r][c] <= six_tap(
            window_i[r][c],
            window_i[r][c+1],
            window_i[r][c+2],
            window_i[r][c+3],
            window_i[r][c+4],
            window_i[r][c+5]
        );
      end
    end
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned c = 0; c < 5; c++) begin
        h1_q[r][c] <= six_tap(
            window_i[r][c+2],
            window_i[r+1][c+2],
            window_i[r+2][c+2],
            window_i[r+3][c+2],
            window_i[r+4][c+2],
            window_i[r+5][c+2]
        );
      end
    end
    for (int unsigned r = 0; r < 5; r++) begin
      for (int unsigned c = 0; c < 5; c++) begin
        full_q[r][c] <= window_i[r+2][c+2];
      end
    end
    frac_x1_q <= frac_x_i;
    frac_y1_q <= frac_y_i;
    tag1_q <= tag_i;
  end

  // Stage 2: centre sums and rounded half samples
  tap2_t [3:0][3:0] j1_q;
  logic [4:0][3:0][7:0] b_q;
  logic [3:0][4:0][7:0] h_q;
  logic [4:0][4:0][7:0] full2_q;
  logic [1:0] frac_x2_q;
  logic [1:0] frac_y2_q;
  logic valid2_q;
  tag_t tag2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        j1_q[r][c] <= six_tap_wide(b1_q[r][c], b1_q[r+1][c], b1_q[r+2][c], b1_q[r+3][c],
                                   b1_q[r+4][c], b1_q[r+5][c]);
      end
    end
    for (int unsigned r = 0; r < 5; r++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        b_q[r][c] <= clip_pixel((21'(b1_q[r+2][c]) + 21'sd16) >>> 5);
      end
    end
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned c = 0; c < 5; c++) begin
        h_q[r][c] <= clip_pixel((21'(h1_q[r][c]) + 21'sd16) >>> 5);
      end
    end
    full2_q <= full_q;
    frac_x2_q <= frac_x1_q;
    frac_y2_q <= frac_y1_q;
    tag2_q <= tag1_q;
  end

  // Stage 3: position select (Table 8-12 letters in the comments)
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned c = 0; c < 4; c++) begin
        logic [7:0] g;
        logic [7:0] gr;
        logic [7:0] gd;
        logic [7:0] b;
        logic [7:0] s;
        logic [7:0] h;
        logic [7:0] m;
        logic [7:0] j;
        g  = full2_q[r][c];
        gr = full2_q[r][c+1];
        gd = full2_q[r+1][c];
        b  = b_q[r][c];
        s  = b_q[r+1][c];
        h  = h_q[r][c];
        m  = h_q[r][c+1];
        j  = clip_pixel((j1_q[r][c] + 21'sd512) >>> 10);
        case ({
          frac_x2_q, frac_y2_q
        })
          4'b00_00: pred_o[r][c] <= g;
          4'b00_01: pred_o[r][c] <= avg(g, h);  // d
          4'b00_10: pred_o[r][c] <= h;
          4'b00_11: pred_o[r][c] <= avg(gd, h);  // n
          4'b01_00: pred_o[r][c] <= avg(g, b);  // a
          4'b01_01: pred_o[r][c] <= avg(b, h);  // e
          4'b01_10: pred_o[r][c] <= avg(h, j);  // i
          4'b01_11: pred_o[r][c] <= avg(h, s);  // p
          4'b10_00: pred_o[r][c] <= b;
          4'b10_01: pred_o[r][c] <= avg(b, j);  // f
          4'b10_10: pred_o[r][c] <= j;
          4'b10_11: pred_o[r][c] <= avg(j, s);  // q
          4'b11_00: pred_o[r][c] <= avg(gr, b);  // c
          4'b11_01: pred_o[r][c] <= avg(b, m);  // g
          4'b11_10: pred_o[r][c] <= avg(j, m);  // k
          default:  pred_o[r][c] <= avg(m, s);  // r
        endcase
      end
    end
    tag_o <= tag2_q;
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
