// Unit testbench of the fractional refinement, inter prediction and skip candidate
`include "kul_dpi.svh"

module tb_kul_fme;
  import kul_pkg::*;

  localparam cfg_t Cfg = EncCfg;
  localparam int MaxW = 8;
  localparam int MaxH = 6;
  localparam int MaxMbs = MaxW * MaxH;
  localparam int Watchdog = 3_000_000;
  localparam int OutBeats = 3 * SrcBeats;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pic_t pic;
  logic pic_start;
  logic in_valid;
  logic in_ready;
  ime_result_t in_result;
  mb_beat_t in_beat;
  win_req_t win_req;
  win_rsp_t win_rsp;
  logic final_valid;
  mb_rec_t final_rec;
  logic md_valid;
  md_notice_t md;
  logic out_valid;
  logic out_ready;
  fme_result_t out_result;
  mb_beat_t out_beat;

  kul_fme #(
    .Cfg(Cfg)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (in_valid),
    .in_ready_o   (in_ready),
    .in_result_i  (in_result),
    .in_beat_i    (in_beat),
    .win_req_o    (win_req),
    .win_rsp_i    (win_rsp),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .md_valid_i   (md_valid),
    .md_i         (md),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready),
    .out_result_o (out_result),
    .out_beat_o   (out_beat)
  );

  // Picture under test: reference planes laid out for the model (pitch 128 and 64)
  int width_mbs;
  int height_mbs;
  int num_mbs;
  int p_picture;
  int slice_start[$];
  int ref_luma[16384];
  int ref_cb[4096];
  int ref_cr[4096];
  beat_t mb_beats[MaxMbs][SrcBeats];
  ime_result_t mb_search[MaxMbs];
  mb_rec_t recs[MaxMbs];
  md_notice_t notices[MaxMbs];

  // Stimulus knobs
  int lock_delay_max;
  int out_stall_pct;
  int in_gap_pct;
  int notice_delay_max;
  int sweep;
  bit serial;
  // Skip vector of every macroblock with all three neighbours, when edge_skip is set
  bit edge_skip;
  mv_t edge_mv;
  // Intra macroblocks where (x + 2y) mod 4 is 0, so that every mix of intra and inter A, B,
  // C and D occurs
  bit intra_grid;

  // Progress and coverage
  int cycle;
  int results_seen;
  int notices_sent;
  int errors;
  int mb_first_beat_cycle[MaxMbs];
  int refine_part[MaxMbs];
  int refine_mvx[MaxMbs][4];
  int refine_mvy[MaxMbs][4];
  bit luma_frac_seen[16];
  bit chroma_frac_seen[64];
  int skip_zero_seen[3];
  int wide_vector_seen;
  // Skip vector from an inter A, an intra B and an inter C; skip vector from an intra A
  // and a nonzero inter B; a partition predictor with an intra C and an inter D
  int skip_intra_b_seen;
  int skip_intra_a_seen;
  int intra_c_seen;

  // Cycle logs of input and output handshakes, and replay of the neighbour stimulus
  bit logging;
  bit replay;
  int in_log[$];
  int out_log[$];

  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST watchdog FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // Planted-fault runs stop at the first mismatch, so a killed fault costs a few seconds
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST stop_on_fail FAIL (first mismatch)");
      $fatal(1, "stopped at the first mismatch");
    end
  end

  function automatic int clampi(int lo, int hi, int v);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int slice_of(int addr);
    int first = 0;
    foreach (slice_start[i]) if (slice_start[i] <= addr) first = slice_start[i];
    return first;
  endfunction

  function automatic bit mb_avail(int addr, int dx, int dy);
    int x = addr % width_mbs;
    int y = addr / width_mbs;
    int nx = x + dx;
    int ny = y + dy;
    int naddr;
    if (nx < 0 || nx >= width_mbs || ny < 0) return 0;
    naddr = ny * width_mbs + nx;
    return naddr >= slice_of(addr) && naddr < addr;
  endfunction

  function automatic mb_token_t make_token(int addr);
    mb_token_t t;
    t = '0;
    t.addr = mb_addr_t'(addr);
    t.x = mb_x_t'(addr % width_mbs);
    t.y = mb_y_t'(addr / width_mbs);
    t.slice_first = mb_addr_t'(slice_of(addr));
    t.qp = mb_search[addr].token.qp;
    t.epoch = 3'(addr);
    t.last = (addr == num_mbs - 1);
    return t;
  endfunction

  // Model: partition neighbours by 6.4.11.7, predictors and costs from the C model

  function automatic int part_count(int part);
    return (part == 0) ? 1 : (part == 3) ? 4 : 2;
  endfunction

  function automatic void part_rect(int part, int k, output int px, output int py, output int pw,
                                    output int ph);
    pw = (part == 0 || part == 1) ? 16 : 8;
    ph = (part == 0 || part == 2) ? 16 : 8;
    px = (part == 2) ? 8 * k : (part == 3) ? 8 * (k % 2) : 0;
    py = (part == 1) ? 8 * k : (part == 3) ? 8 * (k / 2) : 0;
  endfunction

  // Partition index covering luma sample (sx, sy) of a macroblock
  function automatic int part_at(int part, int sx, int sy);
    case (part)
      0: return 0;
      1: return sy / 8;
      2: return sx / 8;
      default: return 2 * (sy / 8) + sx / 8;
    endcase
  endfunction

  function automatic int rec_part(mb_type_e t);
    case (t)
      MbPSkip, MbP16x16: return 0;
      MbP16x8: return 1;
      MbP8x16: return 2;
      MbP8x8: return 3;
      default: return -1;
    endcase
  endfunction

  // Neighbour at luma offset (sx, sy) from the macroblock origin as avail, ref, mvx, mvy
  function automatic void neighbour(int addr, int part, int k, int cur_mvx[4], int cur_mvy[4],
                                    int sx, int sy, bit left_from_notice, output int nb[4]);
    int mx = (sx < 0) ? -1 : (sx >= 16) ? 1 : 0;
    int my = (sy < 0) ? -1 : 0;
    int lx = (sx + 16) % 16;
    int ly = (sy + 16) % 16;
    nb = '{0, -1, 0, 0};
    if (mx == 0 && my == 0) begin
      int j = part_at(part, sx, sy);
      if (j < k) nb = '{1, 0, cur_mvx[j], cur_mvy[j]};
      return;
    end
    if (mx == 1 && my == 0) return;
    if (!mb_avail(addr, mx, my)) return;
    if (my == 0) begin
      // left macroblock: its refine result, or its mode decision for the skip vector
      int n = addr - 1;
      if (left_from_notice) begin
        int q = 2 * (ly / 8) + lx / 8;
        if (notices[n].intra) nb = '{1, -1, 0, 0};
        else nb = '{1, 0, int'(notices[n].mv[q].x), int'(notices[n].mv[q].y)};
      end else begin
        int j = part_at(refine_part[n], lx, ly);
        nb = '{1, 0, refine_mvx[n][j], refine_mvy[n][j]};
      end
    end else begin
      int n = addr + my * width_mbs + mx;
      int p = rec_part(recs[n].mb_type);
      if (p < 0) begin
        nb = '{1, -1, 0, 0};
      end else begin
        int q = 2 * (ly / 8) + lx / 8;
        nb = '{1, 0, int'(recs[n].mv[q].x), int'(recs[n].mv[q].y)};
      end
    end
  endfunction

  function automatic void neighbours(int addr, int part, int k, int cur_mvx[4], int cur_mvy[4],
                                     bit skip, output int nb[16]);
    int px;
    int py;
    int pw;
    int ph;
    int one[4];
    part_rect(part, k, px, py, pw, ph);
    neighbour(addr, part, k, cur_mvx, cur_mvy, px - 1, py, skip, one);
    for (int i = 0; i < 4; i++) nb[i] = one[i];
    neighbour(addr, part, k, cur_mvx, cur_mvy, px, py - 1, skip, one);
    for (int i = 0; i < 4; i++) nb[4+i] = one[i];
    neighbour(addr, part, k, cur_mvx, cur_mvy, px + pw, py - 1, skip, one);
    for (int i = 0; i < 4; i++) nb[8+i] = one[i];
    neighbour(addr, part, k, cur_mvx, cur_mvy, px - 1, py - 1, skip, one);
    for (int i = 0; i < 4; i++) nb[12+i] = one[i];
  endfunction

  function automatic int src_pixel(int addr, int r, int c);
    return int'(mb_beats[addr][r][8*c+:8]);
  endfunction

  // SATD of a rectangle against the luma prediction for vector (mvx, mvy)
  function automatic int satd_rect(int addr, int px, int py, int pw, int ph, int mvx, int mvy,
                                   output int pred[256]);
    int x0 = 16 * (addr % width_mbs);
    int y0 = 16 * (addr / width_mbs);
    int sum = 0;
    kul_luma_interp(ref_luma, 16 * width_mbs, 16 * height_mbs, x0 + px, y0 + py, mvx, mvy, pw, ph,
                    pred);
    for (int by = 0; by < ph; by += 4) begin
      for (int bx = 0; bx < pw; bx += 4) begin
        int diff[16];
        for (int i = 0; i < 4; i++) begin
          for (int j = 0; j < 4; j++) begin
            diff[4*i+j] = src_pixel(addr, py + by + i, px + bx + j) - pred[16*(by+i)+bx+j];
          end
        end
        sum += kul_satd4(diff);
      end
    end
    return sum;
  endfunction

  function automatic bit better(int cost, int vx, int vy, int best_cost, int best_x, int best_y);
    int l_new = ((vx < 0) ? -vx : vx) + ((vy < 0) ? -vy : vy);
    int l_old = ((best_x < 0) ? -best_x : best_x) + ((best_y < 0) ? -best_y : best_y);
    if (cost != best_cost) return cost < best_cost;
    if (l_new != l_old) return l_new < l_old;
    if (vy != best_y) return vy < best_y;
    return vx < best_x;
  endfunction

  // Expected macroblock: result fields and the 72 output beats
  function automatic void model_mb(int addr, output fme_result_t res, output beat_t beats[72]);
    int part = int'(mb_search[addr].part);
    int lam = int'(lambda(mb_search[addr].token.qp));
    int mvx[4];
    int mvy[4];
    int total = 0;
    int pred[256];
    int x0 = 16 * (addr % width_mbs);
    int y0 = 16 * (addr / width_mbs);
    int nb[16];
    int skip_mv[2];
    res = '0;
    res.token = make_token(addr);
    res.part = mb_search[addr].part;
    for (int i = 0; i < 4; i++) begin
      mvx[i] = 0;
      mvy[i] = 0;
    end
    for (int b = 0; b < 24; b++) beats[b] = mb_beats[addr][b];
    for (int k = 0; k < part_count(part); k++) begin
      int px;
      int py;
      int pw;
      int ph;
      int mvp[2];
      int best_cost = -1;
      int best_x = 0;
      int best_y = 0;
      int cx = int'(mb_search[addr].mv[k].x);
      int cy = int'(mb_search[addr].mv[k].y);
      part_rect(part, k, px, py, pw, ph);
      neighbours(addr, part, k, mvx, mvy, 0, nb);
      if (nb[8] && nb[9] < 0 && nb[12] && nb[13] == 0 && (nb[14] != 0 || nb[15] != 0)) begin
        intra_c_seen++;
      end
      kul_mvp(part, k, nb, mvp);
      for (int step = 0; step < 2; step++) begin
        int bx = (step == 0) ? cx : best_x;
        int by = (step == 0) ? cy : best_y;
        int scale = (step == 0) ? 2 : 1;
        for (int oy = -1; oy <= 1; oy++) begin
          for (int ox = -1; ox <= 1; ox++) begin
            int vx = bx + scale * ox;
            int vy = by + scale * oy;
            int cost;
            if (vx < -259 || vx > 255 || vy < -131 || vy > 127) continue;
            cost = satd_rect(addr, px, py, pw, ph, vx, vy, pred) +
                lam * kul_mvbits(vx, vy, mvp[0], mvp[1]);
            if (best_cost < 0 || better(cost, vx, vy, best_cost, best_x, best_y)) begin
              best_cost = cost;
              best_x = vx;
              best_y = vy;
            end
          end
        end
      end
      mvx[k] = best_x;
      mvy[k] = best_y;
      if (best_x < -256 || best_x > 252 || best_y < -128 || best_y > 124) wide_vector_seen++;
      total += best_cost;
      res.mv[k].x = mv_comp_t'(best_x);
      res.mv[k].y = mv_comp_t'(best_y);
      void'(satd_rect(addr, px, py, pw, ph, best_x, best_y, pred));
      for (int r = 0; r < ph; r++) begin
        for (int c = 0; c < pw; c++) beats[24+py+r][8*(px+c)+:8] = 8'(pred[16*r+c]);
      end
      luma_frac_seen[4*(best_y&3)+(best_x&3)]   = 1;
      chroma_frac_seen[8*(best_y&7)+(best_x&7)] = 1;
      begin
        int cb[64];
        int cr[64];
        kul_chroma_interp(ref_cb, 8 * width_mbs, 8 * height_mbs, x0 / 2 + px / 2, y0 / 2 + py / 2,
                          best_x, best_y, pw / 2, ph / 2, cb);
        kul_chroma_interp(ref_cr, 8 * width_mbs, 8 * height_mbs, x0 / 2 + px / 2, y0 / 2 + py / 2,
                          best_x, best_y, pw / 2, ph / 2, cr);
        for (int r = 0; r < ph / 2; r++) begin
          for (int c = 0; c < pw / 2; c++) begin
            beats[40+py/2+r][16*(px/2+c)+:8]   = 8'(cb[8*r+c]);
            beats[40+py/2+r][16*(px/2+c)+8+:8] = 8'(cr[8*r+c]);
          end
        end
      end
    end
    total += lam * ((part == 0) ? 1 : (part == 3) ? 9 : 3);
    res.cost = cost_t'(total);
    refine_part[addr] = part;
    refine_mvx[addr] = mvx;
    refine_mvy[addr] = mvy;

    // Skip candidate from the left mode decision and the final records
    neighbours(addr, 0, 0, mvx, mvy, 1, nb);
    kul_pskip_mv(nb, skip_mv);
    if (nb[0] && nb[1] == 0 && (nb[2] != 0 || nb[3] != 0) && nb[4] && nb[5] < 0 && nb[8] &&
        nb[9] == 0) begin
      skip_intra_b_seen++;
    end
    if (nb[0] && nb[1] < 0 && nb[4] && nb[5] == 0 && (nb[6] != 0 || nb[7] != 0)) begin
      skip_intra_a_seen++;
    end
    if (!nb[0] || !nb[4]) skip_zero_seen[0]++;
    else if (nb[1] == 0 && nb[2] == 0 && nb[3] == 0) skip_zero_seen[1]++;
    else if (nb[5] == 0 && nb[6] == 0 && nb[7] == 0) skip_zero_seen[2]++;
    res.skip_mv.x = mv_comp_t'(skip_mv[0]);
    res.skip_mv.y = mv_comp_t'(skip_mv[1]);
    res.skip_valid = skip_mv[0] >= -259 && skip_mv[0] <= 255 && skip_mv[1] >= -131 &&
        skip_mv[1] <= 127;
    if (res.skip_valid) begin
      int cb[64];
      int cr[64];
      res.skip_cost = cost_t'(satd_rect(addr, 0, 0, 16, 16, skip_mv[0], skip_mv[1], pred));
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 16; c++) beats[48+r][8*c+:8] = 8'(pred[16*r+c]);
      end
      kul_chroma_interp(ref_cb, 8 * width_mbs, 8 * height_mbs, x0 / 2, y0 / 2, skip_mv[0],
                        skip_mv[1], 8, 8, cb);
      kul_chroma_interp(ref_cr, 8 * width_mbs, 8 * height_mbs, x0 / 2, y0 / 2, skip_mv[0],
                        skip_mv[1], 8, 8, cr);
      for (int r = 0; r < 8; r++) begin
        for (int c = 0; c < 8; c++) begin
          beats[64+r][16*c+:8]   = 8'(cb[8*r+c]);
          beats[64+r][16*c+8+:8] = 8'(cr[8*r+c]);
        end
      end
      luma_frac_seen[4*(skip_mv[1]&3)+(skip_mv[0]&3)]   = 1;
      chroma_frac_seen[8*(skip_mv[1]&7)+(skip_mv[0]&7)] = 1;
    end
  endfunction

  // Refine copy of the reference window

  int win_read_errors;

  kul_win_responder #(
    .Reach      (5),
    .ChromaReads(1'b1),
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

  function automatic int luma_at(int px, int py);
    return ref_luma[128*clampi(0, 16*height_mbs-1, py)+clampi(0, 16*width_mbs-1, px)];
  endfunction

  function automatic void load_window();
    for (int y = 0; y < 16 * height_mbs; y++) begin
      for (int x = 0; x < 16 * width_mbs; x++) u_win.luma[y][x] = ref_luma[128*y+x];
    end
    for (int y = 0; y < 8 * height_mbs; y++) begin
      for (int x = 0; x < 8 * width_mbs; x++) begin
        u_win.cb[y][x] = ref_cb[64*y+x];
        u_win.cr[y][x] = ref_cr[64*y+x];
      end
    end
  endfunction

  // Lane work per macroblock. Every partition scores its nine half-sample vectors and the
  // eight new quarter-sample ones and then builds its final prediction, each vector one pair
  // of 4x4 blocks a cycle over the partition, so a macroblock takes 18 * 8 pairs plus 8 for
  // the skip prediction. Extra pairs are lane time lost against the stage budget.
  int lane_pairs;
  int mb_lane_pairs[MaxMbs];

  function automatic int expected_lane_pairs(bit p, bit skip);
    if (!p) return 0;
    return 18 * 256 / 32 + (skip ? 256 / 32 : 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_pairs = 0;
    end else begin
      if (dut.u_search.issue_fire) lane_pairs++;
      if (dut.res_push) begin
        mb_lane_pairs[int'(dut.res_q.token.addr)] = lane_pairs;
        lane_pairs = 0;
      end
    end
  end

  // A region load writes only the buffer it names. The corner pixel of the other buffer
  // weighs 1/1024 in a diagonal half sample, so a stray write there seldom shows at the
  // outputs and is caught here instead.
  logic [21:0][21:0][7:0] other_region;
  int other_buffer;

  always @(posedge clk) begin
    if (other_buffer >= 0 && dut.u_region.region_q[other_buffer] != other_region) begin
      $display("ERROR: a load into region buffer %0d changed buffer %0d", 1 - other_buffer,
               other_buffer);
      errors++;
    end
    other_buffer = -1;
    if (rst_n && dut.u_region.ret_luma) begin
      other_buffer = 1 - int'(dut.u_region.ret_buf_q[WinRdLatency-1]);
      other_region = dut.u_region.region_q[other_buffer];
    end
  end

  // Driver, output checker, mode decision notices and final records

  int drv_mb;
  int drv_beat;
  bit drv_fire;
  bit drv_active;
  int mon_beat;
  fme_result_t mon_result;
  beat_t exp_beats[72];
  int notice_queue[$];
  int notice_wait;

  always @(negedge clk) begin
    if (drv_fire) begin
      drv_beat++;
      if (drv_beat == SrcBeats) begin
        drv_beat = 0;
        drv_mb++;
      end
    end
    drv_fire  = 0;
    in_valid  = 1'b0;
    in_result = 'x;
    in_beat   = 'x;
    if (rst_n && drv_active && drv_mb < num_mbs &&
        (serial ? drv_mb <= notices_sent : drv_mb <= notices_sent + 1) &&
        (drv_beat != 0 || $urandom_range(
            99
        ) >= in_gap_pct)) begin
      in_valid = 1'b1;
      in_result = mb_search[drv_mb];
      in_result.token = make_token(drv_mb);
      in_beat.data = mb_beats[drv_mb][drv_beat];
      in_beat.last = (drv_beat == SrcBeats - 1);
      drv_fire = in_ready;
      if (logging && drv_fire) in_log.push_back(cycle);
    end
  end

  function automatic bit grid_intra(int addr);
    return ((addr % width_mbs) + 2 * (addr / width_mbs)) % 4 == 0;
  endfunction

  function automatic mv_t nonzero_mv();
    mv_t mv;
    mv.x = mv_comp_t'(int'($urandom_range(1, 90)) * ($urandom_range(1) ? 1 : -1));
    mv.y = mv_comp_t'(int'($urandom_range(0, 50)) - 25);
    return mv;
  endfunction

  function automatic md_notice_t make_notice(int addr);
    md_notice_t n;
    n = '0;
    n.addr = mb_addr_t'(addr);
    if (sweep) begin
      // every eighth-sample phase in turn, between opposite upper neighbours
      int fx = (addr % width_mbs - 1 + sweep / 2) % 8;
      int fy = (addr / width_mbs - 1 + 4 * (sweep % 2)) % 8;
      n.mv[1].x = mv_comp_t'(8 * ((addr % 5) - 2) + fx);
      n.mv[1].y = mv_comp_t'(8 * ((addr % 3) - 1) + fy);
      n.mv[0]   = n.mv[1];
      n.mv[2]   = n.mv[1];
      n.mv[3]   = n.mv[1];
      return n;
    end
    if (edge_skip) begin
      n.mv = {4{edge_mv}};
      return n;
    end
    if (intra_grid) begin
      n.intra = grid_intra(addr);
      n.mv = {4{nonzero_mv()}};
      return n;
    end
    n.intra = ($urandom_range(5) == 0);
    if ($urandom_range(7) == 0) begin
      n.mv = '0;
    end else begin
      for (int q = 0; q < 4; q++) begin
        n.mv[q].x = mv_comp_t'(int'($urandom_range(200)) - 100);
        n.mv[q].y = mv_comp_t'(int'($urandom_range(120)) - 60);
      end
    end
    return n;
  endfunction

  function automatic mb_rec_t make_record(int addr);
    mb_rec_t r;
    int kind;
    r = '0;
    r.token = make_token(addr);
    if (sweep) begin
      int s = ((addr % width_mbs) % 2) ? 1 : -1;
      r.mb_type = MbP16x16;
      for (int q = 0; q < 4; q++) begin
        r.mv[q].x = mv_comp_t'(s * 200);
        r.mv[q].y = mv_comp_t'(s * 100);
      end
      return r;
    end
    if (edge_skip) begin
      r.mb_type = MbP16x16;
      r.mv = {4{edge_mv}};
      return r;
    end
    if (intra_grid) begin
      // intra records carry stray vectors, which must not be read
      r.mb_type = !grid_intra(addr) ? MbP16x16 : (addr % 2) ? MbI16x16 : MbIPcm;
      r.mv = {4{nonzero_mv()}};
      return r;
    end
    kind = $urandom_range(9);
    case (kind)
      0: r.mb_type = MbI16x16;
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
      if ($urandom_range(9) == 0) r.mv[i] = '0;
    end
    return r;
  endfunction

  function automatic void check_mb(int addr, fme_result_t got, beat_t got_beats[72]);
    fme_result_t exp;
    beat_t beats[72];
    bit bad = 0;
    int count = p_picture ? OutBeats : SrcBeats;
    if (p_picture) begin
      model_mb(addr, exp, beats);
    end else begin
      exp = '0;
      exp.token = make_token(addr);
      for (int b = 0; b < 24; b++) beats[b] = mb_beats[addr][b];
    end
    if (got.token != exp.token) bad = 1;
    if (p_picture) begin
      if (got.part != exp.part || got.cost != exp.cost || got.skip_valid != exp.skip_valid ||
          got.skip_mv != exp.skip_mv)
        bad = 1;
      if (exp.skip_valid && got.skip_cost != exp.skip_cost) bad = 1;
      for (int k = 0; k < part_count(int'(exp.part)); k++) if (got.mv[k] != exp.mv[k]) bad = 1;
    end
    if (bad) begin
      $display(
          "ERROR: MB %0d result: part %0d cost %0d mv (%0d,%0d) (%0d,%0d) skip %0d (%0d,%0d) %0d",
          addr, got.part, got.cost, got.mv[0].x, got.mv[0].y, got.mv[1].x, got.mv[1].y,
          got.skip_valid, got.skip_mv.x, got.skip_mv.y, got.skip_cost);
      $display("       expected: part %0d cost %0d mv (%0d,%0d) (%0d,%0d) skip %0d (%0d,%0d) %0d",
               exp.part, exp.cost, exp.mv[0].x, exp.mv[0].y, exp.mv[1].x, exp.mv[1].y,
               exp.skip_valid, exp.skip_mv.x, exp.skip_mv.y, exp.skip_cost);
    end
    if (mb_lane_pairs[addr] != expected_lane_pairs(p_picture != 0, exp.skip_valid)) begin
      $display("ERROR: MB %0d took %0d lane pairs, expected %0d", addr, mb_lane_pairs[addr],
               expected_lane_pairs(p_picture != 0, exp.skip_valid));
      bad = 1;
    end
    for (int b = 0; b < count; b++) begin
      if (b >= 48 && !exp.skip_valid) continue;
      if (got_beats[b] != beats[b]) begin
        $display("ERROR: MB %0d beat %0d got %h expected %h", addr, b, got_beats[b], beats[b]);
        bad = 1;
      end
    end
    if (bad) errors++;
  endfunction

  beat_t got_beats[72];

  always @(negedge clk) begin
    // mode decision notices and final records, in order, after the output of each macroblock
    md_valid = 1'b0;
    md = 'x;
    final_valid = 1'b0;
    final_rec = 'x;
    if (notice_queue.size() > 0) begin
      if (notice_wait > 0) begin
        notice_wait--;
      end else begin
        int addr;
        addr = notice_queue.pop_front();
        md_valid = 1'b1;
        md = notices[addr];
        final_valid = 1'b1;
        final_rec = recs[addr];
        notices_sent = addr + 1;
        notice_wait = (notice_delay_max > 0) ? $urandom_range(notice_delay_max) : 0;
      end
    end

    out_ready = rst_n && ($urandom_range(99) >= out_stall_pct);
    if (out_valid && out_ready) begin
      int addr;
      int count;
      if (logging) out_log.push_back(cycle);
      addr  = results_seen;
      count = p_picture ? OutBeats : SrcBeats;
      if (mon_beat == 0) begin
        mb_first_beat_cycle[addr] = cycle;
        mon_result = out_result;
      end else if (out_result != mon_result) begin
        $display("ERROR: MB %0d header changed inside the macroblock", addr);
        errors++;
      end
      if (out_beat.last != (mon_beat == count - 1)) begin
        $display("ERROR: MB %0d last flag on beat %0d", addr, mon_beat);
        errors++;
      end
      got_beats[mon_beat] = out_beat.data;
      if (mon_beat == count - 1) begin
        check_mb(addr, mon_result, got_beats);
        if (trace) $display("%0d MB %0d checked", cycle, addr);
        if (!replay) begin
          notices[addr] = make_notice(addr);
          recs[addr] = make_record(addr);
        end
        notice_queue.push_back(addr);
        results_seen++;
        mon_beat = 0;
      end else begin
        mon_beat++;
      end
    end
  end

  // Pictures

  function automatic void fill_picture(int flat, int qp_lo, int qp_hi, int part_mode);
    for (int y = 0; y < 16 * height_mbs; y++) begin
      for (int x = 0; x < 16 * width_mbs; x++) begin
        ref_luma[128*y+x] = flat ? 77 : ((x * 7 + y * 13) % 97 + $urandom_range(158));
      end
    end
    for (int y = 0; y < 8 * height_mbs; y++) begin
      for (int x = 0; x < 8 * width_mbs; x++) begin
        ref_cb[64*y+x] = flat ? 120 : $urandom_range(255);
        ref_cr[64*y+x] = flat ? 130 : $urandom_range(255);
      end
    end
    for (int m = 0; m < num_mbs; m++) begin
      int x0 = 16 * (m % width_mbs);
      int y0 = 16 * (m / width_mbs);
      int vx = $urandom_range(40) - 20;
      int vy = $urandom_range(20) - 10;
      ime_result_t s;
      // search results feed only the refinement, so any in-range vector will do
      s = '0;
      s.token.qp = qp_t'($urandom_range(qp_hi - qp_lo) + qp_lo);
      s.part = part_e'((part_mode >= 0) ? part_mode : $urandom_range(3));
      for (int k = 0; k < 4; k++) begin
        int ex = (k == 0 || $urandom_range(2) == 0) ? 0 : $urandom_range(6) - 3;
        int ey = (k == 0 || $urandom_range(2) == 0) ? 0 : $urandom_range(6) - 3;
        if ($urandom_range(7) == 0) begin
          ex = $urandom_range(1) ? 63 - vx : -64 - vx;
          ey = $urandom_range(1) ? 31 - vy : -32 - vy;
        end
        s.mv[k].x = mv_comp_t'(4 * clampi(-64, 63, vx + ex));
        s.mv[k].y = mv_comp_t'(4 * clampi(-32, 31, vy + ey));
      end
      for (int k = (s.part == Part16x16) ? 1 : (s.part == Part8x8) ? 4 : 2; k < 4; k++) begin
        s.mv[k] = '0;
      end
      mb_search[m] = s;
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 16; c++) begin
          int v = luma_at(x0 + c + vx, y0 + r + vy) + $urandom_range(8) - 4;
          mb_beats[m][r][8*c+:8] = flat ? 8'd90 : 8'(clampi(0, 255, v));
        end
      end
      for (int r = 16; r < 24; r++) mb_beats[m][r] = {$urandom, $urandom, $urandom, $urandom};
    end
  endfunction

  task automatic setup_picture(int w, int h, bit p, int flat, int qp_lo, int qp_hi, int part_mode,
                               int slices[$]);
    width_mbs = w;
    height_mbs = h;
    num_mbs = w * h;
    p_picture = p;
    slice_start = slices;
    fill_picture(flat, qp_lo, qp_hi, part_mode);
    load_window();
    pic = '0;
    pic.width_mbs = 9'(w);
    pic.height_mbs = 9'(h);
    pic.num_mbs = mb_addr_t'(num_mbs);
    pic.p_pic = p;
    rewind_picture();
  endtask

  function automatic void rewind_picture();
    results_seen = 0;
    notices_sent = 0;
    drv_mb = 0;
    drv_beat = 0;
    mon_beat = 0;
    for (int m = 0; m < MaxMbs; m++) mb_lane_pairs[m] = -1;
  endfunction

  task automatic finish_picture(string name, int errors_before);
    while (results_seen < num_mbs || notice_queue.size() > 0) @(negedge clk);
    drv_active = 0;
    repeat (20) @(negedge clk);
    if (errors == errors_before) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL", name);
  endtask

  task automatic run_picture(string name, int w, int h, bit p, int flat, int qp_lo, int qp_hi,
                             int part_mode, int slices[$]);
    int errors_before = errors;
    setup_picture(w, h, p, flat, qp_lo, qp_hi, part_mode, slices);
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start  = 1'b0;
    drv_active = 1;
    finish_picture(name, errors_before);
  endtask

  // Reset in the middle of a picture, then a new picture offered from the first cycle
  task automatic run_reset(string name, int cycles_before);
    int errors_before = errors;
    int one_slice[$];
    one_slice = {0};
    setup_picture(4, 3, 1, 0, 20, 40, -1, one_slice);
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
    notice_queue.delete();
    notice_wait = 0;
    drv_fire = 0;
    setup_picture(4, 3, 1, 0, 20, 40, -1, one_slice);
    rst_n = 1'b1;
    pic_start = 1'b1;
    drv_active = 1;
    @(negedge clk);
    pic_start = 1'b0;
    finish_picture(name, errors_before);
  endtask

  // A reset leaves no work behind, so a picture offered in the first cycle after a reset
  // must move every beat in the same cycle, counted from its first input beat, as the same
  // picture with the same neighbours offered to an idle unit
  task automatic run_reset_timing(string name, int cycles_before);
    int errors_before = errors;
    int one_slice[$];
    int reset_in[$];
    int reset_out[$];
    bit same;
    one_slice = {0};
    setup_picture(4, 3, 1, 0, 20, 40, -1, one_slice);
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start  = 1'b0;
    drv_active = 1;
    repeat (cycles_before) @(negedge clk);
    rst_n = 1'b0;
    drv_active = 0;
    repeat (4) @(negedge clk);
    notice_queue.delete();
    notice_wait = 0;
    drv_fire = 0;

    // Sixteen-by-sixteen partitions keep every step the full length
    setup_picture(4, 3, 1, 0, 20, 40, 0, one_slice);
    in_log.delete();
    out_log.delete();
    logging = 1;
    rst_n = 1'b1;
    pic_start = 1'b1;
    drv_active = 1;
    @(negedge clk);
    pic_start = 1'b0;
    finish_picture({name, "_after_reset"}, errors_before);
    reset_in  = in_log;
    reset_out = out_log;

    repeat (50) @(negedge clk);
    rewind_picture();
    in_log.delete();
    out_log.delete();
    replay = 1;
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start  = 1'b0;
    drv_active = 1;
    finish_picture({name, "_idle"}, errors);
    logging = 0;
    replay = 0;

    same = (reset_in.size() == in_log.size()) && (reset_out.size() == out_log.size()) &&
        (reset_in.size() > 0);
    for (int i = 0; same && i < reset_in.size(); i++) begin
      same = (reset_in[i] - reset_in[0]) == (in_log[i] - in_log[0]);
    end
    for (int i = 0; same && i < reset_out.size(); i++) begin
      same = (reset_out[i] - reset_in[0]) == (out_log[i] - in_log[0]);
      if (!same) begin
        $display("ERROR: output beat %0d at +%0d after reset, +%0d when idle", i,
                 reset_out[i] - reset_in[0], out_log[i] - in_log[0]);
      end
    end
    if (same) begin
      $display("TEST %s PASS", name);
    end else begin
      $display("TEST %s FAIL", name);
      errors++;
    end
  endtask

  int cycles_per_mb;
  int worst_cycles;

  initial begin
    int one_slice[$];
    int two_slices[$];
    int luma_count;
    int chroma_count;
    int edge_rows[5] = '{-131, -130, -129, -128, 127};
    int edge_cols[5] = '{-259, 255, 3, -258, 254};
    one_slice = {0};
    two_slices = {0, 9};
    errors = 0;
    worst_cycles = 0;
    cycle = 0;
    drv_active = 0;
    drv_fire = 0;
    pic_start = 1'b0;
    pic = '0;
    final_valid = 1'b0;
    md_valid = 1'b0;
    out_ready = 1'b0;
    in_valid = 1'b0;
    notice_wait = 0;
    sweep = 0;
    serial = 0;
    edge_skip = 0;
    intra_grid = 0;
    edge_mv = '0;
    logging = 0;
    replay = 0;
    other_buffer = -1;
    void'($urandom(32'h5EED));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Each partitioning alone at full rate, measuring cycles per macroblock
    lock_delay_max = 0;
    out_stall_pct = 0;
    in_gap_pct = 0;
    notice_delay_max = 0;
    for (int mode = 0; mode < 4; mode++) begin
      string name;
      name = $sformatf("fme_part_%0d", mode);
      run_picture(name, 5, 3, 1, 0, 20, 32, mode, one_slice);
      cycles_per_mb = (mb_first_beat_cycle[num_mbs-1] - mb_first_beat_cycle[1]) / (num_mbs - 2);
      $display("INFO kul_fme cycles per macroblock, partitioning %0d: %0d", mode, cycles_per_mb);
      if (cycles_per_mb > worst_cycles) worst_cycles = cycles_per_mb;
    end
    if (worst_cycles <= 330) begin
      $display("TEST fme_cycles_per_mb PASS");
    end else begin
      $display("TEST fme_cycles_per_mb FAIL");
      errors++;
    end

    // Random partitions, vectors, neighbours and slices with backpressure
    lock_delay_max = 5;
    out_stall_pct = 25;
    in_gap_pct = 20;
    notice_delay_max = 30;
    run_picture("fme_random", 6, 4, 1, 0, 0, 51, -1, two_slices);
    run_picture("fme_flat_ties", 4, 3, 1, 1, 10, 51, -1, one_slice);
    run_picture("fme_i_bypass", 3, 2, 0, 0, 10, 40, -1, one_slice);
    run_picture("fme_p_after_i", 4, 2, 1, 0, 10, 40, -1, two_slices);

    // Each macroblock enters only after the left one's final record, so the row store
    // column of the upper-left neighbour already holds the left macroblock's record
    serial = 1;
    notice_delay_max = 2;
    run_picture("fme_upper_left", 4, 5, 1, 0, 20, 51, -1, one_slice);
    run_picture("fme_upper_left_8x8", 3, 4, 1, 0, 20, 51, 3, one_slice);
    serial = 0;
    notice_delay_max = 30;

    // Reset under traffic
    run_reset("fme_reset_mid_refine", 600);
    run_reset("fme_reset_mid_output", 1250);

    // First cycles after a reset against an idle unit, with no random stalls
    lock_delay_max = 0;
    out_stall_pct = 0;
    in_gap_pct = 0;
    notice_delay_max = 0;
    run_reset_timing("fme_reset_timing", 700);
    lock_delay_max = 5;
    out_stall_pct = 25;
    in_gap_pct = 20;

    // Skip vectors walking through every eighth-sample phase
    notice_delay_max = 3;
    for (int i = 0; i < 4; i++) begin
      sweep = i + 1;
      run_picture($sformatf("fme_frac_sweep_%0d", i), 8, 5, 1, 0, 20, 30, -1, one_slice);
    end
    sweep = 0;
    luma_count = 0;
    chroma_count = 0;
    for (int i = 0; i < 16; i++) luma_count += luma_frac_seen[i];
    for (int i = 0; i < 64; i++) chroma_count += chroma_frac_seen[i];
    $display("INFO luma fractional positions %0d of 16, chroma %0d of 64", luma_count,
             chroma_count);
    if (luma_count == 16 && chroma_count == 64) begin
      $display("TEST fme_frac_coverage PASS");
    end else begin
      $display("TEST fme_frac_coverage FAIL");
      errors++;
    end
    $display("INFO skip vector zero by availability %0d, by A %0d, by B %0d", skip_zero_seen[0],
             skip_zero_seen[1], skip_zero_seen[2]);
    $display("INFO refined vectors outside the integer range: %0d", wide_vector_seen);
    if (skip_zero_seen[0] > 0 && skip_zero_seen[1] > 0 && skip_zero_seen[2] > 0) begin
      $display("TEST fme_skip_zero_cases PASS");
    end else begin
      $display("TEST fme_skip_zero_cases FAIL");
      errors++;
    end

    // Skip vectors at the ends of the vertical range, whose region starts above the
    // strip rows that the refine lock covers
    edge_skip = 1;
    foreach (edge_rows[i]) begin
      edge_mv.y = mv_comp_t'(edge_rows[i]);
      edge_mv.x = mv_comp_t'(edge_cols[i]);
      run_picture($sformatf("fme_skip_edge_%0d", i), 4, 4, 1, 0, 20, 40, -1, one_slice);
    end
    edge_skip = 0;

    // Intra neighbours for the skip vector and the partition predictors
    intra_grid = 1;
    skip_intra_b_seen = 0;
    skip_intra_a_seen = 0;
    intra_c_seen = 0;
    run_picture("fme_intra_grid", 6, 5, 1, 0, 16, 40, -1, one_slice);
    run_picture("fme_intra_grid_slices", 7, 4, 1, 0, 16, 40, -1, two_slices);
    intra_grid = 0;
    $display("INFO skip with intra B %0d, skip with intra A %0d, predictor with intra C %0d",
             skip_intra_b_seen, skip_intra_a_seen, intra_c_seen);
    if (skip_intra_b_seen > 0 && skip_intra_a_seen > 0 && intra_c_seen > 0) begin
      $display("TEST fme_intra_neighbour_cases PASS");
    end else begin
      $display("TEST fme_intra_neighbour_cases FAIL");
      errors++;
    end

    if (errors == 0) begin
      $display("TEST fme_all PASS");
      $finish;
    end else begin
      $display("TEST fme_all FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
