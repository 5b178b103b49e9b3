// Intra16x16 (8.3.3) and chroma (8.3.4) prediction, one 16-sample row a cycle. The
// plane parameters and DC values are registered from the neighbours first, so a row can
// be asked for from the second cycle after the neighbours settle. A chroma row holds Cb
// and Cr interleaved like the source beats.
module kul_rec_ipred16 (
    input  logic                  clk_i,
    input  logic                  chroma_i,
    input  logic [ 1:0]           mode_i,
    input  logic [ 3:0]           row_i,
    input  logic [15:0][7:0]      luma_top_i,
    input  logic [15:0][7:0]      luma_left_i,
    input  logic [ 7:0]           luma_corner_i,
    input  logic [ 1:0][7:0][7:0] chroma_top_i,
    input  logic [ 1:0][7:0][7:0] chroma_left_i,
    input  logic [ 1:0][7:0]      chroma_corner_i,
    input  logic                  top_avail_i,
    input  logic                  left_avail_i,
    output logic [15:0][7:0]      row_o
);

  typedef logic signed [19:0] plane_t;

  function automatic logic [7:0] clip_pixel(input plane_t v);
    if (v < 0) return 8'd0;
    if (v > 255) return 8'd255;
    return v[7:0];
  endfunction

  // Luma plane and DC
  plane_t luma_h, luma_v, luma_a, luma_b, luma_c;
  logic [12:0] luma_top_sum, luma_left_sum;
  logic [7:0] luma_dc;

  always_comb begin
    luma_h = '0;
    luma_v = '0;
    for (int k = 0; k < 8; k++) begin
      plane_t far_top, near_top, far_left, near_left;
      far_top = plane_t'(luma_top_i[8+k]);
      near_top = (k == 7) ? plane_t'(luma_corner_i) : plane_t'(luma_top_i[6-k]);
      far_left = plane_t'(luma_left_i[8+k]);
      near_left = (k == 7) ? plane_t'(luma_corner_i) : plane_t'(luma_left_i[6-k]);
      luma_h = luma_h + plane_t'(k + 1) * (far_top - near_top);
      luma_v = luma_v + plane_t'(k + 1) * (far_left - near_left);
    end
    luma_a = plane_t'(16) * (plane_t'(luma_left_i[15]) + plane_t'(luma_top_i[15]));
    luma_b = (plane_t'(5) * luma_h + plane_t'(32)) >>> 6;
    luma_c = (plane_t'(5) * luma_v + plane_t'(32)) >>> 6;

    luma_top_sum = '0;
    luma_left_sum = '0;
    for (int k = 0; k < 16; k++) begin
      luma_top_sum  = luma_top_sum + 13'(luma_top_i[k]);
      luma_left_sum = luma_left_sum + 13'(luma_left_i[k]);
    end
    if (top_avail_i && left_avail_i) luma_dc = 8'((luma_top_sum + luma_left_sum + 13'd16) >> 5);
    else if (left_avail_i) luma_dc = 8'((luma_left_sum + 13'd8) >> 4);
    else if (top_avail_i) luma_dc = 8'((luma_top_sum + 13'd8) >> 4);
    else luma_dc = 8'd128;
  end

  // Chroma plane and the DC of each 4x4 block (8.3.4.1 to 8.3.4.3)
  plane_t [1:0] chroma_a, chroma_b, chroma_c;
  logic [1:0][3:0][7:0] chroma_dc;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      plane_t h, v;
      logic [1:0][9:0] top_sum, left_sum;
      h = '0;
      v = '0;
      for (int k = 0; k < 4; k++) begin
        plane_t near_top, near_left;
        near_top = (k == 3) ? plane_t'(chroma_corner_i[p]) : plane_t'(chroma_top_i[p][2-k]);
        near_left = (k == 3) ? plane_t'(chroma_corner_i[p]) : plane_t'(chroma_left_i[p][2-k]);
        h = h + plane_t'(k + 1) * (plane_t'(chroma_top_i[p][4+k]) - near_top);
        v = v + plane_t'(k + 1) * (plane_t'(chroma_left_i[p][4+k]) - near_left);
      end
      chroma_a[p] = plane_t'(16) * (plane_t'(chroma_left_i[p][7]) + plane_t'(chroma_top_i[p][7]));
      chroma_b[p] = (plane_t'(34) * h + plane_t'(32)) >>> 6;
      chroma_c[p] = (plane_t'(34) * v + plane_t'(32)) >>> 6;

      for (int half = 0; half < 2; half++) begin
        top_sum[half]  = '0;
        left_sum[half] = '0;
        for (int k = 0; k < 4; k++) begin
          top_sum[half]  = top_sum[half] + 10'(chroma_top_i[p][4*half+k]);
          left_sum[half] = left_sum[half] + 10'(chroma_left_i[p][4*half+k]);
        end
      end
      for (int blk = 0; blk < 4; blk++) begin
        logic [9:0] t, l;
        t = top_sum[blk%2];
        l = left_sum[blk/2];
        if (blk == 1) begin
          // Upper right block prefers the row above
          if (top_avail_i) chroma_dc[p][blk] = 8'((t + 10'd2) >> 2);
          else if (left_avail_i) chroma_dc[p][blk] = 8'((l + 10'd2) >> 2);
          else chroma_dc[p][blk] = 8'd128;
        end else if (blk == 2) begin
          // Lower left block prefers the left column
          if (left_avail_i) chroma_dc[p][blk] = 8'((l + 10'd2) >> 2);
          else if (top_avail_i) chroma_dc[p][blk] = 8'((t + 10'd2) >> 2);
          else chroma_dc[p][blk] = 8'd128;
        end else begin
          if (top_avail_i && left_avail_i)
            chroma_dc[p][blk] = 8'(({1'b0, t} + {1'b0, l} + 11'd4) >> 3);
          else if (left_avail_i) chroma_dc[p][blk] = 8'((l + 10'd2) >> 2);
          else if (top_avail_i) chroma_dc[p][blk] = 8'((t + 10'd2) >> 2);
          else chroma_dc[p][blk] = 8'd128;
        end
      end
    end
  end

  // Registered parameters
  plane_t luma_a_q, luma_b_q, luma_c_q;
  logic [7:0] luma_dc_q;
  plane_t [1:0] chroma_a_q, chroma_b_q, chroma_c_q;
  logic [1:0][3:0][7:0] chroma_dc_q;
  logic [15:0][7:0] luma_top_q, luma_left_q;
  logic [1:0][7:0][7:0] chroma_top_q, chroma_left_q;

  always_ff @(posedge clk_i) begin
    luma_a_q <= luma_a;
    luma_b_q <= luma_b;
    luma_c_q <= luma_c;
    luma_dc_q <= luma_dc;
    chroma_a_q <= chroma_a;
    chroma_b_q <= chroma_b;
    chroma_c_q <= chroma_c;
    chroma_dc_q <= chroma_dc;
    luma_top_q <= luma_top_i;
    luma_left_q <= luma_left_i;
    chroma_top_q <= chroma_top_i;
    chroma_left_q <= chroma_left_i;
  end

  // One row
  logic [15:0][7:0] row;

  always_comb begin
    row = '0;
    if (!chroma_i) begin
      for (int x = 0; x < 16; x++) begin
        case (mode_i)
          2'd0: row[x] = luma_top_q[x];
          2'd1: row[x] = luma_left_q[row_i];
          2'd2: row[x] = luma_dc_q;
          default: begin
            row[x] = clip_pixel((luma_a_q + luma_b_q * plane_t'(x - 7) +
                                 luma_c_q * (plane_t'(row_i) - plane_t'(7)) +
                                 plane_t'(16)) >>> 5);
          end
        endcase
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        for (int x = 0; x < 8; x++) begin
          case (mode_i)
            2'd0: row[2*x+p] = chroma_dc_q[p][2*int'(row_i[2])+x/4];
            2'd1: row[2*x+p] = chroma_left_q[p][row_i[2:0]];
            2'd2: row[2*x+p] = chroma_top_q[p][x];
            default: begin
              row[2*x+p] = clip_pixel((chroma_a_q[p] + chroma_b_q[p] * plane_t'(x - 3) +
                                       chroma_c_q[p] * (plane_t'(row_i[2:0]) - plane_t'(3)) +
                                       plane_t'(16)) >>> 5);
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_o <= row;
  end

endmodule
