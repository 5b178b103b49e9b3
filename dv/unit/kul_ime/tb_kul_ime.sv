// Unit testbench of the integer search
`include "kul_dpi.svh"

module tb_kul_ime
  import kul_pkg::*;
#(
  parameter cfg_t  Cfg  = EncCfg,
  parameter string Name = "ime"
);

  localparam int MaxW = 10;
  localparam int MaxH = 6;
  localparam int MaxMbs = MaxW * MaxH;

  // Fewer lanes search the 128 candidate columns in more passes of the window rows, so
  // every time of the search scales with the pass count
  localparam int Passes = 32 / int'(Cfg.ime_candidates);
  localparam int CyclesPerMbTarget = 330 * Passes;
  localparam int Watchdog = 2_000_000 * Passes;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT connections
  pic_t pic;
  logic pic_start;
  logic in_valid;
  logic in_ready;
  mb_token_t in_token;
  mb_beat_t in_beat;
  win_req_t win_req;
  win_rsp_t win_rsp;
  logic final_valid;
  mb_rec_t final_rec;
  logic out_valid;
  logic out_ready;
  ime_result_t out_result;
  mb_beat_t out_beat;

  kul_ime #(
    .Cfg(Cfg)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (in_valid),
    .in_ready_o   (in_ready),
    .in_token_i   (in_token),
    .in_beat_i    (in_beat),
    .win_req_o    (win_req),
    .win_rsp_i    (win_rsp),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready),
    .out_result_o (out_result),
    .out_beat_o   (out_beat)
  );

  // Picture under test
  int width_mbs;
  int height_mbs;
  int num_mbs;
  int p_picture;
  int slice_start[$];
  byte unsigned ref_pix[MaxH*16][MaxW*16];
  byte unsigned src_pix[MaxH*16][MaxW*16];
  beat_t mb_beats[MaxMbs][SearchBeats];
  qp_t mb_qp[MaxMbs];

  // Stimulus knobs
  int lock_delay_max;
  int out_stall_pct;
  int in_gap_pct;
  int final_delay_max;
  int serialize_pct;

  // Progress
  int cycle;
  int issued;
  int finals_sent;
  int results_seen;
  int errors;
  int mb_first_beat_cycle[MaxMbs];
  mb_rec_t recs[MaxMbs];

  // Search range limits reached by an expected vector (left, right, top, bottom)
  bit limit_seen[4];
  int split_seen;

  // Model state: search results of the current picture
  int exp_part[MaxMbs];
  int exp_mvx[MaxMbs][4];
  int exp_mvy[MaxMbs][4];

  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && in_valid && in_ready) begin
      $display("%0d in addr %0d", cycle, in_token.addr);
    end
    if (trace && win_req.lock_valid && win_rsp.lock_ready) begin
      $display("%0d lock (%0d, %0d)", cycle, win_req.lock_x, win_req.lock_y);
    end
    if (trace && out_valid && out_ready) begin
      $display("%0d out addr %0d", cycle, out_result.token.addr);
    end
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST watchdog FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // Reference model, written from the encoder specification and H.264 8.4.1.3

  function automatic int clampi(int lo, int hi, int v);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int ref_at(int px, int py);
    return int'(ref_pix[clampi(0, height_mbs*16-1, py)][clampi(0, width_mbs*16-1, px)]);
  endfunction

  function automatic int lambda_of(int qp);
    return int'(lambda(qp_t'(qp)));
  endfunction

  function automatic int slice_of(int addr);
    int first = 0;
    foreach (slice_start[i]) if (slice_start[i] <= addr) first = slice_start[i];
    return first;
  endfunction

  // Neighbour availability: inside the picture and not before the slice start
  function automatic bit nb_avail(int addr, int dx, int dy);
    int x = addr % width_mbs;
    int y = addr / width_mbs;
    int nx = x + dx;
    int ny = y + dy;
    int naddr;
    if (nx < 0 || nx >= width_mbs || ny < 0) return 0;
    naddr = ny * width_mbs + nx;
    return naddr >= slice_of(addr) && naddr < addr;
  endfunction

  // Vector of quadrant q for a partitioning with vectors mv
  function automatic void quadrant(int part, int mvx[4], int mvy[4], int q, output int vx,
                                   output int vy);
    int idx;
    case (part)
      0: idx = 0;
      1: idx = q / 2;
      2: idx = q % 2;
      default: idx = q;
    endcase
    vx = mvx[idx];
    vy = mvy[idx];
  endfunction

  function automatic void rec_quadrant(int addr, int q, output int is_inter, output int vx,
                                       output int vy);
    int part;
    int mvx[4];
    int mvy[4];
    mb_rec_t r = recs[addr];
    for (int i = 0; i < 4; i++) begin
      mvx[i] = int'(r.mv[i].x);
      mvy[i] = int'(r.mv[i].y);
    end
    case (r.mb_type)
      MbPSkip, MbP16x16: part = 0;
      MbP16x8: part = 1;
      MbP8x16: part = 2;
      MbP8x8: part = 3;
      default: part = -1;
    endcase
    if (part < 0) begin
      is_inter = 0;
      vx = 0;
      vy = 0;
    end else begin
      // Records carry one vector per quadrant
      is_inter = 1;
      vx = mvx[q];
      vy = mvy[q];
    end
  endfunction

  function automatic void put_nb(ref int nb[16], input int slot, input int avail, input int ref_idx,
                                 input int vx, input int vy);
    nb[4*slot]   = avail;
    nb[4*slot+1] = ref_idx;
    nb[4*slot+2] = vx;
    nb[4*slot+3] = vy;
  endfunction

  // Predictors with an intra C (reference index -1) beside an inter D with a vector, which
  // must not replace it
  int intra_c_seen;

  // 16x16 predictor: A from the left search result, B, C and D from final records
  function automatic void predictor(int addr, output int px, output int py);
    int nb[16];
    int mvp[2];
    int inter;
    int vx;
    int vy;
    for (int i = 0; i < 16; i++) nb[i] = 0;
    if (nb_avail(addr, -1, 0)) begin
      int lx[4];
      int ly[4];
      lx = exp_mvx[addr-1];
      ly = exp_mvy[addr-1];
      quadrant(exp_part[addr-1], lx, ly, 1, vx, vy);
      put_nb(nb, 0, 1, 0, vx, vy);
    end
    if (nb_avail(addr, 0, -1)) begin
      rec_quadrant(addr - width_mbs, 2, inter, vx, vy);
      put_nb(nb, 1, 1, inter ? 0 : -1, vx, vy);
    end
    if (nb_avail(addr, 1, -1)) begin
      rec_quadrant(addr - width_mbs + 1, 2, inter, vx, vy);
      put_nb(nb, 2, 1, inter ? 0 : -1, vx, vy);
    end
    if (nb_avail(addr, -1, -1)) begin
      rec_quadrant(addr - width_mbs - 1, 3, inter, vx, vy);
      put_nb(nb, 3, 1, inter ? 0 : -1, vx, vy);
    end
    if (nb[8] && nb[9] < 0 && nb[12] && nb[13] == 0 && (nb[14] != 0 || nb[15] != 0)) begin
      intra_c_seen++;
    end
    kul_mvp(0, 0, nb, mvp);
    px = mvp[0];
    py = mvp[1];
  endfunction

  // Full search of one macroblock
  task automatic model_search(int addr, output int part, output int mvx[4], output int mvy[4],
                              output int cost);
    int x0 = (addr % width_mbs) * 16;
    int y0 = (addr / width_mbs) * 16;
    int lam = lambda_of(int'(mb_qp[addr]));
    int px;
    int py;
    int best_cost[9];
    int best_dx[9];
    int best_dy[9];
    int window[79][143];
    int mode_cost[4];
    predictor(addr, px, py);
    for (int r = 0; r < 79; r++) begin
      for (int c = 0; c < 143; c++) begin
        window[r][c] = ref_at(x0 - 64 + c, y0 - 32 + r);
      end
    end
    for (int p = 0; p < 9; p++) best_cost[p] = -1;
    for (int dy = -32; dy <= 31; dy++) begin
      for (int dx = -64; dx <= 63; dx++) begin
        int s4  [4] [4];
        int s8  [4];
        int sad [9];
        int mvc;
        for (int by = 0; by < 4; by++) begin
          for (int bx = 0; bx < 4; bx++) begin
            int s = 0;
            for (int i = 0; i < 4; i++) begin
              for (int j = 0; j < 4; j++) begin
                int a = int'(src_pix[y0+4*by+i][x0+4*bx+j]);
                int b = window[dy+32+4*by+i][dx+64+4*bx+j];
                s += (a > b) ? a - b : b - a;
              end
            end
            s4[by][bx] = s;
          end
        end
        for (int q = 0; q < 4; q++) begin
          int qy = 2 * (q / 2);
          int qx = 2 * (q % 2);
          s8[q] = s4[qy][qx] + s4[qy][qx+1] + s4[qy+1][qx] + s4[qy+1][qx+1];
        end
        sad[0] = s8[0] + s8[1] + s8[2] + s8[3];
        sad[1] = s8[0] + s8[1];
        sad[2] = s8[2] + s8[3];
        sad[3] = s8[0] + s8[2];
        sad[4] = s8[1] + s8[3];
        for (int q = 0; q < 4; q++) sad[5+q] = s8[q];
        mvc = lam * kul_mvbits(4 * dx, 4 * dy, px, py);
        for (int p = 0; p < 9; p++) begin
          int c = sad[p] + mvc;
          bit better;
          if (best_cost[p] < 0 || c < best_cost[p]) begin
            better = 1;
          end else if (c > best_cost[p]) begin
            better = 0;
          end else begin
            int l_new = ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy);
            int l_old = ((best_dx[p] < 0) ? -best_dx[p] : best_dx[p]) +
                ((best_dy[p] < 0) ? -best_dy[p] : best_dy[p]);
            if (l_new != l_old) better = l_new < l_old;
            else if (dy != best_dy[p]) better = dy < best_dy[p];
            else better = dx < best_dx[p];
          end
          if (better) begin
            best_cost[p] = c;
            best_dx[p]   = dx;
            best_dy[p]   = dy;
          end
        end
      end
    end
    mode_cost[0] = best_cost[0] + lam;
    mode_cost[1] = best_cost[1] + best_cost[2] + 3 * lam;
    mode_cost[2] = best_cost[3] + best_cost[4] + 3 * lam;
    mode_cost[3] = best_cost[5] + best_cost[6] + best_cost[7] + best_cost[8] + 9 * lam;
    part = 0;
    for (int m = 1; m < 4; m++) if (mode_cost[m] < mode_cost[part]) part = m;
    cost = mode_cost[part];
    for (int i = 0; i < 4; i++) begin
      mvx[i] = 0;
      mvy[i] = 0;
    end
    case (part)
      0: begin
        mvx[0] = 4 * best_dx[0];
        mvy[0] = 4 * best_dy[0];
      end
      1, 2: begin
        for (int i = 0; i < 2; i++) begin
          mvx[i] = 4 * best_dx[2*part-1+i];
          mvy[i] = 4 * best_dy[2*part-1+i];
        end
      end
      default: begin
        for (int i = 0; i < 4; i++) begin
          mvx[i] = 4 * best_dx[5+i];
          mvy[i] = 4 * best_dy[5+i];
        end
      end
    endcase
  endtask

  // Search copy of the reference window

  int win_read_errors;

  kul_win_responder #(
    .Reach      (4),
    .ChromaReads(1'b0),
    .Rows       (16 * MaxH),
    .Cols       (16 * MaxW)
  ) u_win (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_i           (win_req),
    .rsp_o           (win_rsp),
    .width_mbs_i     (width_mbs),
    .height_mbs_i    (height_mbs),
    .lock_delay_max_i(lock_delay_max),
    .read_errors_o   (win_read_errors)
  );

  always @(win_read_errors) if (win_read_errors != 0) errors++;

  // Source driver with the row interlock

  int drv_mb;
  int drv_beat;
  bit drv_fire;
  bit drv_active;

  function automatic mb_token_t make_token(int addr);
    mb_token_t t;
    t = '0;
    t.addr = mb_addr_t'(addr);
    t.x = mb_x_t'(addr % width_mbs);
    t.y = mb_y_t'(addr / width_mbs);
    t.slice_first = mb_addr_t'(slice_of(addr));
    t.qp = mb_qp[addr];
    t.epoch = 3'(addr);
    t.last = (addr == num_mbs - 1);
    return t;
  endfunction

  function automatic bit may_issue(int addr);
    int x = addr % width_mbs;
    int y = addr / width_mbs;
    int need;
    if (y == 0) need = -1;
    else if (x < width_mbs - 1) need = addr - width_mbs + 1;
    else need = addr - width_mbs;
    return finals_sent > need;
  endfunction

  bit mb_serial[MaxMbs];

  always @(negedge clk) begin
    if (drv_fire) begin
      drv_beat++;
      if (drv_beat == SearchBeats) begin
        drv_beat = 0;
        drv_mb++;
        issued++;
      end
    end
    drv_fire = 0;
    in_valid = 1'b0;
    in_token = 'x;
    in_beat  = 'x;
    if (rst_n && drv_active && drv_mb < num_mbs && may_issue(
            drv_mb
        ) && (!mb_serial[drv_mb] || finals_sent >= drv_mb) && (drv_beat != 0 || $urandom_range(
            99
        ) >= in_gap_pct)) begin
      in_valid = 1'b1;
      in_token = make_token(drv_mb);
      in_beat.data = mb_beats[drv_mb][drv_beat];
      in_beat.last = (drv_beat == SearchBeats - 1);
      drv_fire = in_ready;
    end
  end

  // Output monitor, checker and final record source

  int mon_beat;
  int fin_queue[$];
  int fin_wait;

  function automatic mb_rec_t random_record(int addr);
    mb_rec_t r;
    int kind;
    r = '0;
    r.token = make_token(addr);
    kind = $urandom_range(9);
    case (kind)
      0: r.mb_type = MbI4x4;
      1: r.mb_type = MbIPcm;
      2: r.mb_type = MbPSkip;
      3: r.mb_type = MbP16x8;
      4: r.mb_type = MbP8x16;
      5: r.mb_type = MbP8x8;
      default: r.mb_type = MbP16x16;
    endcase
    for (int i = 0; i < 4; i++) begin
      r.mv[i].x = mv_comp_t'(int'($urandom_range(518)) - 259);
      r.mv[i].y = mv_comp_t'(int'($urandom_range(262)) - 131);
    end
    return r;
  endfunction

  task automatic check_mb(int addr, ime_result_t res);
    int part;
    int mvx[4];
    int mvy[4];
    int cost;
    bit bad = 0;
    if (res.token != make_token(addr)) begin
      $display("ERROR: MB %0d token mismatch", addr);
      bad = 1;
    end
    if (p_picture) begin
      model_search(addr, part, mvx, mvy, cost);
      exp_part[addr] = part;
      if (part == int'(Part8x16)) split_seen++;
      for (int i = 0; i < 4; i++) begin
        if (mvx[i] == -256) limit_seen[0] = 1;
        if (mvx[i] == 252) limit_seen[1] = 1;
        if (mvy[i] == -128) limit_seen[2] = 1;
        if (mvy[i] == 124) limit_seen[3] = 1;
      end
      exp_mvx[addr] = mvx;
      exp_mvy[addr] = mvy;
      if (int'(res.part) != part || int'(res.cost) != cost) bad = 1;
      for (int i = 0; i < 4; i++) begin
        if (int'(res.mv[i].x) != mvx[i] || int'(res.mv[i].y) != mvy[i]) bad = 1;
      end
      if (bad) begin
        $display("ERROR: MB %0d got part %0d cost %0d mv0 (%0d,%0d) mv1 (%0d,%0d)", addr, res.part,
                 res.cost, res.mv[0].x, res.mv[0].y, res.mv[1].x, res.mv[1].y);
        $display("       expected part %0d cost %0d mv0 (%0d,%0d) mv1 (%0d,%0d)", part, cost,
                 mvx[0], mvy[0], mvx[1], mvy[1]);
      end
    end
    if (bad) errors++;
  endtask

  always @(negedge clk) begin
    // final records, in order, after a random delay
    final_valid = 1'b0;
    final_rec   = 'x;
    if (fin_queue.size() > 0) begin
      if (fin_wait > 0) begin
        fin_wait--;
      end else begin
        int addr;
        addr = fin_queue.pop_front();
        final_valid = 1'b1;
        final_rec = recs[addr];
        finals_sent = addr + 1;
        fin_wait = (final_delay_max > 0) ? $urandom_range(final_delay_max) : 0;
      end
    end

    // output beats: a beat offered with ready set here moves at the next edge
    out_ready = rst_n && ($urandom_range(99) >= out_stall_pct);
    if (out_valid && out_ready) begin
      int addr;
      addr = results_seen;
      if (mon_beat == 0) mb_first_beat_cycle[addr] = cycle;
      if (out_beat.data != mb_beats[addr][mon_beat] ||
          out_beat.last != (mon_beat == SrcBeats - 1)) begin
        $display("ERROR: MB %0d beat %0d mismatch", addr, mon_beat);
        errors++;
      end
      if (mon_beat == SrcBeats - 1) begin
        check_mb(addr, out_result);
        recs[addr] = random_record(addr);
        fin_queue.push_back(addr);
        results_seen++;
        mon_beat = 0;
      end else begin
        mon_beat++;
      end
    end
  end

  // Picture generation

  localparam int ContentRandom = 0;
  localparam int ContentFlat = 1;
  localparam int ContentEdge = 2;
  localparam int ContentSplit = 3;

  function automatic void fill_reference(int content);
    for (int y = 0; y < height_mbs * 16; y++) begin
      for (int x = 0; x < width_mbs * 16; x++) begin
        case (content)
          ContentFlat: ref_pix[y][x] = 8'd90;
          default: ref_pix[y][x] = 8'($urandom_range(255));
        endcase
      end
    end
  endfunction

  // Source luma: the reference moved by a per-macroblock vector, plus noise
  function automatic void fill_source(int content, int qp_lo, int qp_hi);
    for (int m = 0; m < num_mbs; m++) begin
      int x0 = (m % width_mbs) * 16;
      int y0 = (m / width_mbs) * 16;
      int vx;
      int vy;
      int right_vx;
      int right_vy;
      int noise;
      case (content)
        ContentEdge: begin
          int corner = $urandom_range(3);
          vx = (corner % 2) ? 63 : -64;
          vy = (corner / 2) ? 31 : -32;
          if ($urandom_range(1)) vx = $urandom_range(127) - 64;
          else if ($urandom_range(1)) vy = $urandom_range(63) - 32;
          noise = 0;
        end
        ContentSplit: begin
          vx = $urandom_range(80) - 40;
          vy = $urandom_range(40) - 20;
          noise = 0;
        end
        default: begin
          vx = $urandom_range(140) - 70;
          vy = $urandom_range(76) - 38;
          noise = $urandom_range(6);
        end
      endcase

      // The right half moves apart from the left one
      right_vx = vx;
      right_vy = vy;
      if (content == ContentSplit) begin
        right_vx = vx + 5 + $urandom_range(15);
        right_vy = vy - 3 - $urandom_range(8);
      end
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < 16; j++) begin
          int v;
          if (content == ContentFlat) v = 100;
          else if (content == ContentSplit && j >= 8)
            v = ref_at(x0 + j + right_vx, y0 + i + right_vy);
          else v = ref_at(x0 + j + vx, y0 + i + vy) + $urandom_range(2 * noise) - noise;
          src_pix[y0+i][x0+j] = 8'(clampi(0, 255, v));
        end
      end
      mb_qp[m] = qp_t'($urandom_range(qp_hi - qp_lo) + qp_lo);
      for (int b = 0; b < SearchBeats; b++) begin
        for (int k = 0; k < 16; k++) begin
          mb_beats[m][b][8*k+:8] = (b < 16) ? src_pix[y0+b][x0+k] : 8'($urandom_range(255));
        end
      end
    end
  endfunction

  task automatic setup_picture(int w, int h, bit p, int content, int qp_lo, int qp_hi,
                               int slices[$], int serial_pct);
    width_mbs = w;
    height_mbs = h;
    num_mbs = w * h;
    p_picture = p;
    slice_start = slices;
    fill_reference(content);
    for (int y = 0; y < 16 * h; y++) begin
      for (int x = 0; x < 16 * w; x++) u_win.luma[y][x] = int'(ref_pix[y][x]);
    end
    fill_source(content, qp_lo, qp_hi);
    for (int m = 0; m < num_mbs; m++) mb_serial[m] = ($urandom_range(99) < serial_pct);
    pic = '0;
    pic.width_mbs = 9'(w);
    pic.height_mbs = 9'(h);
    pic.num_mbs = mb_addr_t'(num_mbs);
    pic.p_pic = p;
    issued = 0;
    finals_sent = 0;
    results_seen = 0;
    drv_mb = 0;
    drv_beat = 0;
    mon_beat = 0;
  endtask

  task automatic finish_picture(string name, int errors_before);
    while (results_seen < num_mbs || fin_queue.size() > 0) @(negedge clk);
    drv_active = 0;
    repeat (20) @(negedge clk);
    if (errors == errors_before) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL", name);
  endtask

  task automatic run_picture(string name, int w, int h, bit p, int content, int qp_lo, int qp_hi,
                             int slices[$], int serial_pct);
    int errors_before = errors;
    setup_picture(w, h, p, content, qp_lo, qp_hi, slices, serial_pct);
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start  = 1'b0;
    drv_active = 1;
    finish_picture(name, errors_before);
  endtask

  // Reset in the middle of a picture, then a new picture whose first beat is offered in
  // the first cycle after reset
  task automatic run_reset(string name, int cycles_before);
    int errors_before = errors;
    int one_slice[$];
    one_slice = {0};
    setup_picture(4, 3, 1, ContentRandom, 20, 40, one_slice, 0);
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start  = 1'b0;
    drv_active = 1;
    repeat (cycles_before) @(negedge clk);
    rst_n = 1'b0;
    drv_active = 0;
    repeat (4) begin
      @(negedge clk);
      if (in_ready || out_valid || win_req.lock_valid || win_req.rd_valid) begin
        $display("ERROR: a port is active in reset");
        errors++;
      end
    end
    fin_queue.delete();
    fin_wait = 0;
    drv_fire = 0;
    setup_picture(4, 3, 1, ContentRandom, 20, 40, one_slice, 30);
    rst_n = 1'b1;
    pic_start = 1'b1;
    drv_active = 1;
    @(negedge clk);
    pic_start = 1'b0;
    finish_picture(name, errors_before);
  endtask

  int cycles_per_mb;

  initial begin
    int one_slice[$];
    int two_slices[$];
    int three_slices[$];
    one_slice = {0};
    two_slices = {0, 13};
    three_slices = {0, 4, 11};
    errors = 0;
    intra_c_seen = 0;
    cycle = 0;
    drv_active = 0;
    drv_fire = 0;
    pic_start = 1'b0;
    pic = '0;
    final_valid = 1'b0;
    out_ready = 1'b0;
    in_valid = 1'b0;
    fin_wait = 0;
    void'($urandom(32'h1A2B));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Throughput with an immediate lock, no backpressure and no input gaps
    lock_delay_max = 0;
    out_stall_pct = 0;
    in_gap_pct = 0;
    final_delay_max = 0;
    run_picture({Name, "_throughput"}, 6, 3, 1, ContentRandom, 20, 30, one_slice, 0);
    cycles_per_mb = (mb_first_beat_cycle[num_mbs-1] - mb_first_beat_cycle[1]) / (num_mbs - 2);
    $display("INFO kul_ime cycles per macroblock with %0d lanes: %0d, target %0d",
             Cfg.ime_candidates, cycles_per_mb, CyclesPerMbTarget);
    if (cycles_per_mb <= CyclesPerMbTarget) $display("TEST %s_cycles_per_mb PASS", Name);
    else $display("TEST %s_cycles_per_mb FAIL", Name);
    if (cycles_per_mb > CyclesPerMbTarget) errors++;

    // Random content with backpressure, lock delays and slices
    lock_delay_max = 6;
    out_stall_pct = 30;
    in_gap_pct = 20;
    final_delay_max = 40;
    run_picture({Name, "_random"}, 5, 4, 1, ContentRandom, 0, 51, three_slices, 30);

    // Every candidate ties on SAD, so the predictor and the tie rule decide
    run_picture({Name, "_flat_ties"}, 5, 4, 1, ContentFlat, 30, 51, two_slices, 50);

    // Right-column macroblocks issued only after the left one's final record
    final_delay_max = 3;
    run_picture({Name, "_upper_left"}, 4, 4, 1, ContentFlat, 36, 51, one_slice, 100);

    // Best match at the limits of the range and beyond the picture edges
    run_picture({Name, "_range_edges"}, 6, 4, 1, ContentEdge, 0, 4, one_slice, 20);
    run_picture({Name, "_range_edges_more"}, 7, 5, 1, ContentEdge, 0, 4, three_slices, 20);
    $display("INFO search limits reached: left %0d right %0d top %0d bottom %0d", limit_seen[0],
             limit_seen[1], limit_seen[2], limit_seen[3]);
    if (limit_seen[0] && limit_seen[1] && limit_seen[2] && limit_seen[3]) begin
      $display("TEST %s_range_limits_covered PASS", Name);
    end else begin
      $display("TEST %s_range_limits_covered FAIL", Name);
      errors++;
    end

    // Reset under traffic, twice at different points
    run_reset({Name, "_reset_mid_search"}, 700 * Passes);
    run_reset({Name, "_reset_mid_output"}, 1390 * Passes);

    // I picture passes through, then P again
    run_picture({Name, "_i_bypass"}, 4, 3, 0, ContentRandom, 10, 40, one_slice, 0);
    run_picture({Name, "_p_after_i"}, 3, 2, 1, ContentRandom, 10, 40, two_slices, 0);

    // Narrow pictures
    run_picture({Name, "_width_one"}, 1, 3, 1, ContentRandom, 20, 30, one_slice, 50);
    run_picture({Name, "_width_two"}, 2, 3, 1, ContentFlat, 40, 51, one_slice, 100);

    // Halves that move apart, so the 8x16 partition wins
    split_seen = 0;
    run_picture({Name, "_split_halves"}, 4, 3, 1, ContentSplit, 0, 10, one_slice, 20);
    $display("INFO macroblocks coded as 8x16: %0d", split_seen);
    if (split_seen > 0) begin
      $display("TEST %s_split_8x16_chosen PASS", Name);
    end else begin
      $display("TEST %s_split_8x16_chosen FAIL", Name);
      errors++;
    end

    $display("INFO predictors with an intra C beside an inter D: %0d", intra_c_seen);
    if (intra_c_seen > 0) begin
      $display("TEST %s_intra_c_kept PASS", Name);
    end else begin
      $display("TEST %s_intra_c_kept FAIL", Name);
      errors++;
    end

    if (errors == 0) begin
      $display("TEST %s_all PASS", Name);
      $finish;
    end else begin
      $display("TEST %s_all FAIL", Name);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
