// Intra4x4 and Intra8x8 sample prediction of 8.3.1.2 and 8.3.2.2 for one block. The
// caller supplies the neighbours with the upper-right samples already substituted, and
// for the 8x8 modes already through the reference filter of 8.3.2.2.1. The inputs come
// from registers and the output is combinational.
module kul_rec_ipred_nxn #(
    parameter int unsigned N = 4
) (
    input  logic [    3:0]      mode_i,
    input  logic [2*N-1:0][7:0] top_i,
    input  logic [  N-1:0][7:0] left_i,
    input  logic [    7:0]      corner_i,
    input  logic                top_avail_i,
    input  logic                left_avail_i,
    output logic [N*N-1:0][7:0] pred_o
);

  typedef logic [9:0] sum_t;

  function automatic logic [7:0] avg2(input sum_t a, input sum_t b);
    return 8'((a + b + sum_t'(1)) >> 1);
  endfunction

  function automatic logic [7:0] avg3(input sum_t a, input sum_t b, input sum_t c);
    return 8'((a + (b << 1) + c + sum_t'(2)) >> 2);
  endfunction

  // Border access with index -1 meaning the corner sample. Indices past the ends occur
  // only in branches that the mode does not select, and are clamped.
  function automatic sum_t t(input int i);
    if (i < 0) return sum_t'(corner_i);
    if (i > 2 * N - 1) return sum_t'(top_i[2*N-1]);
    return sum_t'(top_i[i]);
  endfunction

  function automatic sum_t l(input int i);
    if (i < 0) return sum_t'(corner_i);
    if (i > N - 1) return sum_t'(left_i[N-1]);
    return sum_t'(left_i[i]);
  endfunction

  // DC value
  logic [11:0] top_sum;
  logic [11:0] left_sum;
  logic [ 7:0] dc;

  always_comb begin
    top_sum  = '0;
    left_sum = '0;
    for (int i = 0; i < N; i++) begin
      top_sum  = top_sum + 12'(top_i[i]);
      left_sum = left_sum + 12'(left_i[i]);
    end
    if (top_avail_i && left_avail_i) begin
      dc = 8'((top_sum + left_sum + 12'(N)) >> $clog2(2 * N));
    end else if (left_avail_i) begin
      dc = 8'((left_sum + 12'(N / 2)) >> $clog2(N));
    end else if (top_avail_i) begin
      dc = 8'((top_sum + 12'(N / 2)) >> $clog2(N));
    end else begin
      dc = 8'd128;
    end
  end

  // Directional modes
  always_comb begin
    pred_o = '0;
    for (int y = 0; y < N; y++) begin
      for (int x = 0; x < N; x++) begin
        int z;
        logic [7:0] p;
        z = 0;
        p = dc;
        case (mode_i)
          4'd0: p = top_i[x];
          4'd1: p = left_i[y];
          4'd3: begin
            if (x == N - 1 && y == N - 1) p = avg3(t(2 * N - 2), t(2 * N - 1), t(2 * N - 1));
            else p = avg3(t(x + y), t(x + y + 1), t(x + y + 2));
          end
          4'd4: begin
            if (x > y) p = avg3(t(x - y - 2), t(x - y - 1), t(x - y));
            else if (x < y) p = avg3(l(y - x - 2), l(y - x - 1), l(y - x));
            else p = avg3(t(0), sum_t'(corner_i), l(0));
          end
          4'd5: begin
            z = 2 * x - y;
            if (z >= 0 && z % 2 == 0) p = avg2(t(x - (y >> 1) - 1), t(x - (y >> 1)));
            else if (z >= 0) p = avg3(t(x - (y >> 1) - 2), t(x - (y >> 1) - 1), t(x - (y >> 1)));
            else if (z == -1) p = avg3(l(0), sum_t'(corner_i), t(0));
            else p = avg3(l(y - 2 * x - 1), l(y - 2 * x - 2), l(y - 2 * x - 3));
          end
          4'd6: begin
            z = 2 * y - x;
            if (z >= 0 && z % 2 == 0) p = avg2(l(y - (x >> 1) - 1), l(y - (x >> 1)));
            else if (z >= 0) p = avg3(l(y - (x >> 1) - 2), l(y - (x >> 1) - 1), l(y - (x >> 1)));
            else if (z == -1) p = avg3(l(0), sum_t'(corner_i), t(0));
            else p = avg3(t(x - 2 * y - 1), t(x - 2 * y - 2), t(x - 2 * y - 3));
          end
          4'd7: begin
            if (y % 2 == 0) p = avg2(t(x + (y >> 1)), t(x + (y >> 1) + 1));
            else p = avg3(t(x + (y >> 1)), t(x + (y >> 1) + 1), t(x + (y >> 1) + 2));
          end
          4'd8: begin
            z = x + 2 * y;
            if (z < 2 * N - 3 && z % 2 == 0) p = avg2(l(y + (x >> 1)), l(y + (x >> 1) + 1));
            else if (z < 2 * N - 3)
              p = avg3(l(y + (x >> 1)), l(y + (x >> 1) + 1), l(y + (x >> 1) + 2));
            else if (z == 2 * N - 3) p = avg3(l(N - 2), l(N - 1), l(N - 1));
            else p = left_i[N-1];
          end
          default: p = dc;
        endcase
        pred_o[N*y+x] = p;
      end
    end
  end

endmodule
