// Unit testbench of kul_ipe against the reference model's intra predictions and SATD
module tb_kul_ipe;
  import kul_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  `include "kul_dpi.svh"

  localparam int MaxW = 5;
  localparam int MaxH = 4;
  localparam int AvLeft = 1;
  localparam int AvUp = 2;
  localparam int AvUpRight = 4;
  localparam int AvUpLeft = 8;

  logic clk;
  logic rst_n;
  pic_t pic;
  logic pic_start;
  logic in_valid;
  logic in_ready;
  mb_token_t in_token;
  mb_beat_t in_beat;
  logic final_valid;
  mb_rec_t final_rec;
  logic out_valid;
  logic out_ready;
  ipe_result_t out;

  kul_ipe #(
    .Cfg(EncCfg)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (in_valid),
    .in_ready_o   (in_ready),
    .in_token_i   (in_token),
    .in_beat_i    (in_beat),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready),
    .out_o        (out)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #20000000;
    $display("TEST watchdog FAIL");
    $fatal(1, "watchdog expired");
  end

  // Picture, slices and the final records of every macroblock
  int width;
  int height;
  int errors;
  int mismatches;
  int out_ready_pct;
  int finals_sent;
  // Final types: 0 intra only, 1 intra and inter, 2 inter only
  int final_style;
  // 4x4 and 8x8 blocks whose predicted mode came from an available non-intra upper
  // neighbour as 2 and a left mode below 2
  int inter_up_blocks;
  int in_gap_pct;
  byte unsigned luma[MaxH*16][MaxW*16];
  byte unsigned chroma[2][MaxH*8][MaxW*8];
  int slice_first[MaxH*MaxW];
  int qp[MaxH*MaxW];
  mb_rec_t finals[MaxH*MaxW];
  ipe_result_t expected[MaxH*MaxW];
  ipe_result_t got[$];

  function automatic int luma_at(int x, int y);
    return int'(luma[y][x]);
  endfunction

  // Availability of the macroblock holding sample (x, y) relative to macroblock n
  function automatic bit mb_avail(int n, int dx, int dy);
    int mx, my, m;
    mx = n % width + dx;
    my = n / width + dy;
    if (mx < 0 || my < 0 || mx >= width || my >= height) return 0;
    m = my * width + mx;
    if (m > n) return 0;
    return m >= slice_first[n];
  endfunction

  function automatic int blk4_index(int bx, int by);
    return 8 * (by / 2) + 4 * (bx / 2) + 2 * (by % 2) + (bx % 2);
  endfunction

  // 6.4.12 for a luma sample at (xn, yn) relative to the macroblock, for a block of size n
  // whose index in decoding order is cur (4x4 or 8x8 units)
  function automatic bit sample_avail(int n, int size, int cur, int xn, int yn);
    if (xn < 0 && yn < 0) return mb_avail(n, -1, -1);
    if (xn < 0 && yn < 16) return mb_avail(n, -1, 0);
    if (xn < 0) return 0;
    if (xn < 16 && yn < 0) return mb_avail(n, 0, -1);
    if (xn < 16 && yn < 16) begin
      if (size == 4) return blk4_index(xn / 4, yn / 4) < cur;
      return (2 * (yn / 8) + xn / 8) < cur;
    end
    if (yn < 0) return mb_avail(n, 1, -1);
    return 0;
  endfunction

  function automatic bit is_nxn(mb_rec_t r);
    return r.mb_type == MbI4x4 || r.mb_type == MbI8x8;
  endfunction

  // 8.3.1.1 with constrained_intra_pred_flag 0: an available neighbour that is not
  // Intra4x4 or Intra8x8 counts as mode 2
  function automatic int mode_of_final(mb_rec_t r, int blk);
    if (is_nxn(r)) return int'(r.intra_modes[blk]);
    return 2;
  endfunction

  function automatic int lambda_of(int q);
    return int'(lambda(qp_t'(q)));
  endfunction

  function automatic int satd_of(int src[16], int pred[16]);
    int diff[16];
    for (int k = 0; k < 16; k++) diff[k] = src[k] - pred[k];
    return kul_satd4(diff);
  endfunction

  // Expected result of macroblock n
  task automatic build_expected(int n);
    ipe_result_t r;
    int mx, my, x0, y0, lam;
    int chosen4[16];
    int chosen8[ 4];
    int sum4, sum8;
    mx = n % width;
    my = n / width;
    x0 = 16 * mx;
    y0 = 16 * my;
    lam = lambda_of(qp[n]);
    r = '0;
    r.token.addr = mb_addr_t'(n);
    r.token.x = mb_x_t'(mx);
    r.token.y = mb_y_t'(my);
    r.token.slice_first = mb_addr_t'(slice_first[n]);
    r.token.qp = qp_t'(qp[n]);

    // Intra4x4
    sum4 = 0;
    for (int b = 0; b < 16; b++) begin
      int bx, by, nb[13], av, best, best_cost, pm, ma, mb;
      bit a_ok, b_ok;
      bx = 0;
      by = 0;
      for (int yy = 0; yy < 4; yy++)
      for (int xx = 0; xx < 4; xx++)
      if (blk4_index(xx, yy) == b) begin
        bx = xx;
        by = yy;
      end
      av = 0;
      if (sample_avail(n, 4, b, 4 * bx - 1, 4 * by)) av |= AvLeft;
      if (sample_avail(n, 4, b, 4 * bx, 4 * by - 1)) av |= AvUp;
      if (sample_avail(n, 4, b, 4 * bx + 4, 4 * by - 1)) av |= AvUpRight;
      if (sample_avail(n, 4, b, 4 * bx - 1, 4 * by - 1)) av |= AvUpLeft;
      nb[0] = luma_at(x0 + 4 * bx - 1, y0 + 4 * by - 1);
      for (int k = 0; k < 8; k++) nb[1+k] = luma_at(x0 + 4 * bx + k, y0 + 4 * by - 1);
      for (int k = 0; k < 4; k++) nb[9+k] = luma_at(x0 + 4 * bx - 1, y0 + 4 * by + k);
      a_ok = (av & AvLeft) != 0;
      b_ok = (av & AvUp) != 0;
      if (bx > 0) ma = chosen4[blk4_index(bx-1, by)];
      else ma = a_ok ? int'(expected[n-1].i4_modes[blk4_index(3, by)]) : 2;
      if (by > 0) mb = chosen4[blk4_index(bx, by-1)];
      else mb = b_ok ? mode_of_final(finals[n-width], blk4_index(bx, 3)) : 2;
      pm = (a_ok && b_ok) ? ((ma < mb) ? ma : mb) : 2;
      if (by == 0 && b_ok && a_ok && ma < 2 && !is_nxn(finals[n-width])) inter_up_blocks++;
      best = -1;
      best_cost = 0;
      for (int m = 0; m < 9; m++) begin
        int pred[16], src[16], c;
        if (kul_intra4x4_pred(m, nb, av, pred) == 0) continue;
        for (int k = 0; k < 16; k++) src[k] = luma_at(x0 + 4 * bx + k % 4, y0 + 4 * by + k / 4);
        c = satd_of(src, pred) + lam * ((m == pm) ? 1 : 4);
        if (best < 0 || c < best_cost) begin
          best = m;
          best_cost = c;
        end
      end
      chosen4[b] = best;
      r.i4_modes[b] = 4'(best);
      sum4 += best_cost;
    end
    r.i4_cost = cost_t'(sum4 + 6 * lam);

    // Intra8x8
    sum8 = 0;
    for (int b = 0; b < 4; b++) begin
      int bx, by, nb[25], av, best, best_cost, pm, ma, mb;
      bit a_ok, b_ok;
      bx = b % 2;
      by = b / 2;
      av = 0;
      if (sample_avail(n, 8, b, 8 * bx - 1, 8 * by)) av |= AvLeft;
      if (sample_avail(n, 8, b, 8 * bx, 8 * by - 1)) av |= AvUp;
      if (sample_avail(n, 8, b, 8 * bx + 8, 8 * by - 1)) av |= AvUpRight;
      if (sample_avail(n, 8, b, 8 * bx - 1, 8 * by - 1)) av |= AvUpLeft;
      nb[0] = luma_at(x0 + 8 * bx - 1, y0 + 8 * by - 1);
      for (int k = 0; k < 16; k++) nb[1+k] = luma_at(x0 + 8 * bx + k, y0 + 8 * by - 1);
      for (int k = 0; k < 8; k++) nb[17+k] = luma_at(x0 + 8 * bx - 1, y0 + 8 * by + k);
      a_ok = (av & AvLeft) != 0;
      b_ok = (av & AvUp) != 0;
      if (bx > 0) ma = chosen8[b-1];
      else ma = a_ok ? int'(expected[n-1].i8_modes[b+1]) : 2;
      if (by > 0) mb = chosen8[b-2];
      else if (!b_ok) mb = 2;
      else if (finals[n-width].mb_type == MbI8x8) mb = int'(finals[n-width].intra_modes[4*(b+2)]);
      else mb = mode_of_final(finals[n-width], 4 * (b + 2) + 2);
      pm = (a_ok && b_ok) ? ((ma < mb) ? ma : mb) : 2;
      if (by == 0 && b_ok && a_ok && ma < 2 && !is_nxn(finals[n-width])) inter_up_blocks++;
      best = -1;
      best_cost = 0;
      for (int m = 0; m < 9; m++) begin
        int pred[64], c;
        if (kul_intra8x8_pred(m, nb, av, pred) == 0) continue;
        c = lam * ((m == pm) ? 1 : 4);
        for (int s = 0; s < 4; s++) begin
          int src4[16], pred4[16];
          for (int k = 0; k < 16; k++) begin
            int xx, yy;
            xx = 4 * (s % 2) + k % 4;
            yy = 4 * (s / 2) + k / 4;
            src4[k] = luma_at(x0 + 8 * bx + xx, y0 + 8 * by + yy);
            pred4[k] = pred[8*yy+xx];
          end
          c += satd_of(src4, pred4);
        end
        if (best < 0 || c < best_cost) begin
          best = m;
          best_cost = c;
        end
      end
      chosen8[b] = best;
      r.i8_modes[b] = 4'(best);
      sum8 += best_cost;
    end
    r.i8_cost = cost_t'(sum8 + 6 * lam);

    // Intra16x16 and chroma
    begin
      int nb[33], nbc[17], av, best, best_cost;
      av = (mb_avail(n, -1, 0) ? AvLeft : 0) | (mb_avail(n, 0, -1) ? AvUp : 0) |
          (mb_avail(n, -1, -1) ? AvUpLeft : 0);
      nb[0] = luma_at(x0 - 1, y0 - 1);
      for (int k = 0; k < 16; k++) begin
        nb[1+k]  = luma_at(x0 + k, y0 - 1);
        nb[17+k] = luma_at(x0 - 1, y0 + k);
      end
      best = -1;
      best_cost = 0;
      for (int m = 0; m < 4; m++) begin
        int pred[256], c;
        if (kul_intra16x16_pred(m, nb, av, pred) == 0) continue;
        c = 0;
        for (int s = 0; s < 16; s++) begin
          int src4[16], pred4[16];
          for (int k = 0; k < 16; k++) begin
            int xx, yy;
            xx = 4 * (s % 4) + k % 4;
            yy = 4 * (s / 4) + k / 4;
            src4[k] = luma_at(x0 + xx, y0 + yy);
            pred4[k] = pred[16*yy+xx];
          end
          c += satd_of(src4, pred4);
        end
        if (best < 0 || c < best_cost) begin
          best = m;
          best_cost = c;
        end
      end
      r.i16_mode = 2'(best);
      r.i16_cost = cost_t'(best_cost);

      best = -1;
      best_cost = 0;
      for (int m = 0; m < 4; m++) begin
        int c;
        bit ok;
        c  = 0;
        ok = 1;
        for (int p = 0; p < 2; p++) begin
          int pred[64];
          nbc[0] = (mx > 0 && my > 0) ? int'(chroma[p][8*my-1][8*mx-1]) : 0;
          for (int k = 0; k < 8; k++) begin
            nbc[1+k] = (my > 0) ? int'(chroma[p][8*my-1][8*mx+k]) : 0;
            nbc[9+k] = (mx > 0) ? int'(chroma[p][8*my+k][8*mx-1]) : 0;
          end
          if (kul_chroma_pred(m, nbc, av, pred) == 0) ok = 0;
          for (int s = 0; s < 4; s++) begin
            int src4[16], pred4[16];
            for (int k = 0; k < 16; k++) begin
              int xx, yy;
              xx = 4 * (s % 2) + k % 4;
              yy = 4 * (s / 2) + k / 4;
              src4[k] = int'(chroma[p][8*my+yy][8*mx+xx]);
              pred4[k] = pred[8*yy+xx];
            end
            c += satd_of(src4, pred4);
          end
        end
        if (!ok) continue;
        if (best < 0 || c < best_cost) begin
          best = m;
          best_cost = c;
        end
      end
      r.chroma_mode = 2'(best);
    end
    expected[n] = r;
  endtask

  // Source content: 0 noise, 1 smooth gradients, 2 flat, 3 stripes and edges
  task automatic make_picture(int style);
    for (int y = 0; y < height * 16; y++) begin
      for (int x = 0; x < width * 16; x++) begin
        int v;
        case (style)
          0: v = $urandom_range(255);
          1: v = 30 + 2 * x + y + $urandom_range(3);
          2: v = 100;
          default: v = (((x / 3) + (y / 5)) % 2) ? 220 : 20 + 8 * (y % 4);
        endcase
        luma[y][x] = byte'(v > 255 ? 255 : v);
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int y = 0; y < height * 8; y++) begin
        for (int x = 0; x < width * 8; x++) begin
          int v;
          case (style)
            0: v = $urandom_range(255);
            1: v = 60 + 3 * x - 2 * y + 40 * p + $urandom_range(2);
            2: v = 128;
            default: v = ((x + 2 * y) % 5 < 2) ? 200 : 50;
          endcase
          chroma[p][y][x] = byte'(v < 0 ? 0 : v > 255 ? 255 : v);
        end
      end
    end
  endtask

  task automatic make_finals();
    for (int n = 0; n < width * height; n++) begin
      mb_rec_t r;
      int t;
      r = '0;
      r.token.x = mb_x_t'(n % width);
      r.token.addr = mb_addr_t'(n);
      if (final_style == 0) t = $urandom_range(3);
      else if (final_style == 1) t = $urandom_range(7);
      else t = $urandom_range(4, 7);
      case (t)
        0: r.mb_type = MbI4x4;
        1: r.mb_type = MbI8x8;
        2: r.mb_type = MbI16x16;
        3: r.mb_type = MbIPcm;
        4: r.mb_type = MbPSkip;
        5: r.mb_type = MbP16x16;
        6: r.mb_type = MbP8x16;
        default: r.mb_type = MbP8x8;
      endcase
      for (int b = 0; b < 16; b++) r.intra_modes[b] = 4'($urandom_range(8));
      if (r.mb_type == MbI8x8) begin
        for (int b = 0; b < 16; b++) r.intra_modes[b] = r.intra_modes[b/4*4];
      end
      finals[n] = r;
    end
  endtask

  // The fetch beats of macroblock n
  task automatic send_mb(int n);
    int mx, my;
    mx = n % width;
    my = n / width;
    for (int b = 0; b < 28; b++) begin
      mb_beat_t beat;
      beat = '0;
      for (int i = 0; i < 16; i++) begin
        int v;
        v = 0;
        if (b < 16) v = luma_at(16 * mx + i, 16 * my + b);
        else if (b < 24) v = int'(chroma[i%2][8*my+b-16][8*mx+i/2]);
        else if (my > 0) begin
          if (b == 24) v = luma_at(16 * mx + i, 16 * my - 1);
          else if (b == 25 && i < 8) begin
            v = (mx + 1 < width) ? luma_at(16 * mx + 16 + i, 16 * my - 1) : $urandom_range(255);
          end else if (b == 25 && i == 8) begin
            v = (mx > 0) ? luma_at(16 * mx - 1, 16 * my - 1) : $urandom_range(255);
          end else if (b == 26) v = int'(chroma[i%2][8*my-1][8*mx+i/2]);
          else if (b == 27 && i < 2) v = (mx > 0) ? int'(chroma[i][8*my-1][8*mx-1]) : 0;
        end
        beat.data[8*i+:8] = 8'(v);
      end
      beat.last = (b == 27);
      @(negedge clk);
      while ($urandom_range(
          99
      ) < in_gap_pct) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_beat  = beat;
      in_token = expected[n].token;
      #0.5;
      while (!in_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(posedge clk);
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Result sink with random backpressure
  initial begin
    out_ready = 1'b0;
    forever begin
      @(negedge clk);
      out_ready = ($urandom_range(99) < out_ready_pct);
      #0.5;
      if (out_valid && out_ready) got.push_back(out);
    end
  end

  task automatic send_final(int n);
    @(negedge clk);
    final_valid = 1'b1;
    final_rec   = finals[n];
    @(negedge clk);
    final_valid = 1'b0;
  endtask

  task automatic compare(string name, int n, ipe_result_t g);
    ipe_result_t e;
    e = expected[n];
    if (g !== e) begin
      if (mismatches < 6) begin
        $display("  %s mb %0d: got i4 %h/%0d i8 %h/%0d i16 %0d/%0d c %0d", name, n, g.i4_modes,
                 g.i4_cost, g.i8_modes, g.i8_cost, g.i16_mode, g.i16_cost, g.chroma_mode);
        $display("  %s mb %0d: exp i4 %h/%0d i8 %h/%0d i16 %0d/%0d c %0d", name, n, e.i4_modes,
                 e.i4_cost, e.i8_modes, e.i8_cost, e.i16_mode, e.i16_cost, e.chroma_mode);
      end
      mismatches++;
    end
  endtask

  // One picture. Slices start at the listed addresses.
  task automatic run_picture(string name, int w, int h, int style, bit p_pic, int slice_a,
                             int slice_b, int qp_lo, int qp_hi);
    longint t0;
    int first;
    width = w;
    height = h;
    mismatches = 0;
    pic = '0;
    pic.width_mbs = 9'(w);
    pic.height_mbs = 9'(h);
    pic.num_mbs = 16'(w * h);
    pic.p_pic = p_pic;
    make_picture(style);
    make_finals();
    first = 0;
    for (int n = 0; n < w * h; n++) begin
      if (n == slice_a || n == slice_b) first = n;
      slice_first[n] = first;
      qp[n] = $urandom_range(qp_lo, qp_hi);
    end
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
    t0 = cycle;
    got.delete();
    finals_sent = 0;

    // Macroblock n goes in once the final record above it is out, as the issue interlock
    // would allow, so results queue up in the DUT while the sink holds them back
    fork
      begin
        for (int n = 0; n < w * h; n++) begin
          while (finals_sent < n - w + 1) @(posedge clk);
          build_expected(n);
          send_mb(n);
        end
      end
      begin
        for (int n = 0; n < w * h; n++) begin
          while (got.size() == 0) @(posedge clk);
          compare(name, n, got.pop_front());
          send_final(n);
          finals_sent = n + 1;
        end
      end
    join
    if (mismatches == 0) begin
      $display("TEST %s PASS (%0d cycles, %0d per macroblock)", name, cycle - t0,
               (cycle - t0) / (w * h));
    end else begin
      $display("TEST %s FAIL (%0d of %0d macroblocks differ)", name, mismatches, w * h);
      errors++;
    end
  endtask

  // Reset while a macroblock is being captured or evaluated
  task automatic reset_mid_picture(int w, int h, int count);
    width = w;
    height = h;
    pic = '0;
    pic.width_mbs = 9'(w);
    pic.height_mbs = 9'(h);
    pic.num_mbs = 16'(w * h);
    make_picture(0);
    make_finals();
    for (int n = 0; n < w * h; n++) begin
      slice_first[n] = 0;
      qp[n] = 30;
    end
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
    for (int n = 0; n < count; n++) begin
      build_expected(n);
      send_mb(n);
    end
    repeat ($urandom_range(5, 150)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    final_style = 0;
    rst_n = 1'b0;
    pic_start = 1'b0;
    in_valid = 1'b0;
    in_token = '0;
    in_beat = '0;
    final_valid = 1'b0;
    final_rec = '0;
    pic = '0;
    out_ready_pct = 100;
    in_gap_pct = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    run_picture("ipe_gradient", 4, 3, 1, 0, -1, -1, 20, 40);
    run_picture("ipe_noise", 4, 3, 0, 0, -1, -1, 0, 51);
    out_ready_pct = 50;
    in_gap_pct = 20;
    run_picture("ipe_flat_ties", 3, 3, 2, 0, -1, -1, 10, 30);
    run_picture("ipe_edges", 4, 3, 3, 0, -1, -1, 25, 45);
    run_picture("ipe_slices", 5, 4, 1, 0, 3, 11, 20, 35);
    run_picture("ipe_slices_noise", 5, 3, 0, 0, 6, 9, 28, 28);
    run_picture("ipe_one_column", 1, 4, 3, 0, 2, -1, 24, 30);
    run_picture("ipe_two_columns", 2, 3, 1, 0, -1, -1, 24, 30);

    // P pictures are estimated like I pictures, with inter and P_Skip neighbours above
    final_style = 1;
    run_picture("ipe_p_picture", 3, 2, 0, 1, -1, -1, 24, 30);
    run_picture("ipe_p_slices", 5, 4, 3, 1, 4, 12, 0, 51);
    final_style = 2;
    inter_up_blocks = 0;
    run_picture("ipe_p_inter_above", 4, 4, 3, 1, -1, -1, 20, 34);
    if (inter_up_blocks > 0) begin
      $display("TEST ipe_p_inter_above_mode2 PASS (%0d blocks)", inter_up_blocks);
    end else begin
      $display("TEST ipe_p_inter_above_mode2 FAIL (no block with an inter upper neighbour)");
      errors++;
    end
    final_style = 0;
    reset_mid_picture(3, 2, 2);
    run_picture("ipe_after_reset", 3, 2, 3, 0, -1, -1, 20, 30);

    // A consumer that takes nothing for 2,000 cycles, about eight estimates, fills the
    // result queue, so the next estimate waits for room
    out_ready_pct = 0;
    fork
      begin
        repeat (2000) @(posedge clk);
        out_ready_pct = 100;
      end
    join_none
    run_picture("ipe_stalled_consumer", 5, 2, 1, 0, -1, -1, 20, 30);

    if (errors == 0) $finish;
    else $fatal(1, "%0d tests failed", errors);
  end

endmodule
