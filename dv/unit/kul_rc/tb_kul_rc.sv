// Unit testbench of kul_rc against the rate-control equations computed in 64 bits
module tb_kul_rc;
  import kul_pkg::*;

  localparam int unsigned Watchdog = 20_000_000;
  localparam int Lag = 8;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pic_t pic;
  logic pic_start;
  logic stop;
  logic pic_ready;
  logic seq_ready;
  logic [23:0] init_cpb_delay;
  logic qp_req_valid;
  logic qp_req_ready;
  rc_qp_req_t qp_req;
  logic qp_valid;
  qp_t qp;
  logic qp_forced;
  logic commit_valid;
  commit_t commit;
  logic pic_bits_valid;
  logic [31:0] pic_bits;
  logic filler_valid;
  logic [31:0] filler_bytes;
  qp_t avg_qp;
  logic underflow;

  // The intra build's instance sees the same stimulus and differs only in its slice bound
  logic intra_qp_req_ready;
  logic intra_qp_valid;
  qp_t intra_qp;
  logic intra_qp_forced;
  logic intra_seq_ready;
  logic [23:0] intra_init_cpb_delay;
  logic intra_pic_ready;
  logic intra_filler_valid;
  logic [31:0] intra_filler_bytes;
  qp_t intra_avg_qp;
  logic intra_underflow;

  kul_rc #(
    .Cfg(EncCfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .pic_i           (pic),
    .pic_start_i     (pic_start),
    .stop_i          (stop),
    .pic_ready_o     (pic_ready),
    .seq_ready_o     (seq_ready),
    .init_cpb_delay_o(init_cpb_delay),
    .qp_req_valid_i  (qp_req_valid),
    .qp_req_ready_o  (qp_req_ready),
    .qp_req_i        (qp_req),
    .qp_valid_o      (qp_valid),
    .qp_o            (qp),
    .qp_forced_o     (qp_forced),
    .commit_valid_i  (commit_valid),
    .commit_i        (commit),
    .pic_bits_valid_i(pic_bits_valid),
    .pic_bits_i      (pic_bits),
    .filler_valid_o  (filler_valid),
    .filler_bytes_o  (filler_bytes),
    .avg_qp_o        (avg_qp),
    .underflow_o     (underflow)
  );

  kul_rc #(
    .Cfg(IntraCfg)
  ) u_intra (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .pic_i           (pic),
    .pic_start_i     (pic_start),
    .stop_i          (stop),
    .pic_ready_o     (intra_pic_ready),
    .seq_ready_o     (intra_seq_ready),
    .init_cpb_delay_o(intra_init_cpb_delay),
    .qp_req_valid_i  (qp_req_valid),
    .qp_req_ready_o  (intra_qp_req_ready),
    .qp_req_i        (qp_req),
    .qp_valid_o      (intra_qp_valid),
    .qp_o            (intra_qp),
    .qp_forced_o     (intra_qp_forced),
    .commit_valid_i  (commit_valid),
    .commit_i        (commit),
    .pic_bits_valid_i(pic_bits_valid),
    .pic_bits_i      (pic_bits),
    .filler_valid_o  (intra_filler_valid),
    .filler_bytes_o  (intra_filler_bytes),
    .avg_qp_o        (intra_avg_qp),
    .underflow_o     (intra_underflow)
  );

  `include "kul_dpi.svh"

  int unsigned cycle;
  int unsigned errors;
  int unsigned c_model_checks;
  int unsigned qp_apart_checks;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST watchdog FAIL");
      $fatal(1, "tb_kul_rc: watchdog expired at cycle %0d", cycle);
    end
  end

  int errors_shown;

  // The first errors of every test are shown
  function automatic void fail(input string msg);
    errors++;
    errors_shown++;
    if (errors_shown <= 8) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endfunction

  localparam longint DelayMax = (longint'(1) << 24) - 1;

  function automatic int bitlen(input longint value);
    int length;
    length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  function automatic longint clip3(input longint low, input longint high, input longint value);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic bit fits_int(input longint value);
    return (value >= -(longint'(1) << 31)) && (value < (longint'(1) << 31));
  endfunction

  function automatic longint max2(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min2(input longint a, input longint b);
    return (a < b) ? a : b;
  endfunction

  // (a * b) >> 24 without a 64-bit overflow
  function automatic longint mul_shift24(input longint a, input longint b);
    logic [127:0] product;
    product = 128'(a) * 128'(b);
    return longint'(product >> 24);
  endfunction

  // Slices beyond the first that the underflow guard reserves for at the picture end
  function automatic longint slices_x0(input pic_t p, input bit intra);
    if (intra) return longint'(p.height_mbs) - 1;
    if (p.cmd.seq.slice_max_bytes != 0) return longint'(p.num_mbs) >> 7;
    return 0;
  endfunction

  // The three CPB_SIZE bounds of an IDR command with rate control on
  function automatic bit seq_accepted(input seq_params_t s, input int width_mbs,
                                      input int height_mbs, input bit intra);
    pic_t p;
    longint cpb;
    longint bitrate;
    longint margin;
    p = make_pic(s, width_mbs, height_mbs, 1, 0);
    cpb = longint'(s.cpb_size);
    bitrate = longint'(s.bitrate);
    margin = 48 + (bitrate >> 16);
    if (3 * (16 * longint'(p.num_mbs) + 1024 + 256 * slices_x0(p, intra)) > 2 * (cpb >> 1))
      return 0;
    if (cpb * longint'(s.fps_num) < bitrate * longint'(s.fps_den) + margin * longint'(s.fps_num))
      return 0;
    return 90000 * cpb <= DelayMax * bitrate;
  endfunction

  // Rate-control model of one build
  class rc_model;
    bit intra;
    longint fb_q;
    longint fb_r;
    longint recip;
    longint tick_q;
    longint tick_r;
    longint reserve;
    longint top;
    longint aim;
    longint full;
    longint acc;
    longint z;
    longint zr;
    longint k;
    longint init_delay;
    longint cap;
    longint cap_g;
    longint cap_y;
    longint cap_c;
    longint cap_xs;
    longint target;
    longint mb_target;
    longint target_prev;
    longint bits_prev;
    int qp_prev;
    longint target_idr;
    longint bits_idr;
    int qp_idr;
    int qp_pic;
    bit first;
    bit prev_idr;
    int single_idr;
    longint force_full;
    bit forced_sticky;
    bit last_budget_only;
    int first_forced;
    int budget_starts;
    int forced_pictures;
    // Early-close term of the last need(): c(n) and the side of min(c(n), (N - 1) / D)
    longint need_c;
    bit need_c_capped;
    // Pictures whose guard forcing began with c(n) below and above (N - 1) / D
    int guard_c_below;
    int guard_c_above;

    function new(input bit intra_build);
      intra = intra_build;
      single_idr = 0;
      budget_starts = 0;
      forced_pictures = 0;
      guard_c_below = 0;
      guard_c_above = 0;
      prev_idr = 0;
    endfunction

    // Rounded up, so the HRD has received at least F bits at the first removal
    function longint delay_ticks(input longint bitrate);
      logic [127:0] sum;
      logic [127:0] ticks;
      sum = 128'(90000) * 128'(max2(full, 0)) + 128'(k) + 128'(z) + 128'(zr != 0);
      ticks = (sum + 128'(bitrate) - 1) / 128'(bitrate);
      return (ticks > 128'(DelayMax)) ? DelayMax : longint'(ticks);
    endfunction

    function void pic_start(input pic_t p);
      longint cpb;
      longint fps_num;
      longint t0;
      longint t1;
      longint share;
      cpb = longint'(p.cmd.seq.cpb_size);
      fps_num = longint'(p.cmd.seq.fps_num);
      if (!p.p_pic && !p.cmd.seq.rc_enable) begin
        recip = ((longint'(1) << 24) + longint'(p.num_mbs) - 1) / longint'(p.num_mbs);
      end
      if (p.cmd.frame.seq_start) begin
        fb_q = (longint'(p.cmd.seq.bitrate) * longint'(p.cmd.seq.fps_den)) / fps_num;
        fb_r = (longint'(p.cmd.seq.bitrate) * longint'(p.cmd.seq.fps_den)) % fps_num;
        recip = ((longint'(1) << 24) + longint'(p.num_mbs) - 1) / longint'(p.num_mbs);
        tick_q = (90000 * fb_r) / fps_num;
        tick_r = (90000 * fb_r) % fps_num;
        reserve = min2(longint'(p.num_mbs), Lag) * 3300 + 1024 + 256 * slices_x0(p, intra);
        top = cpb - 1 - (longint'(p.cmd.seq.bitrate) >> 16);
        share = fb_q + reserve;
        aim = max2(cpb >> 1, min2(top, max2(fb_q + 48,
            min2(share + ((share + 1) >> 1), (cpb >> 1) + (fb_q >> 1)))));
        full = cpb >> 1;
        acc = 0;
        z = 0;
        zr = 0;
        k = 0;
        first = 1;
      end else begin
        full = full + fb_q;
        acc = acc + fb_r;
        z = z + tick_q;
        zr = zr + tick_r;
        if (zr >= fps_num) begin
          z = z + 1;
          zr = zr - fps_num;
        end
        if (acc >= fps_num) begin
          full = full + 1;
          acc = acc - fps_num;
          z = z - 90000;
        end
        first = 0;
      end
      if (90000 * acc != fps_num * z + zr)
        fail($sformatf("tick fraction %0d + %0d / %0d apart from %0d bits / %0d", z, zr, fps_num,
                       acc, fps_num));

      if (p.cmd.seq.rc_enable && !p.p_pic) begin
        init_delay = delay_ticks(longint'(p.cmd.seq.bitrate));
        if (first) begin
          k = longint'(p.cmd.seq.bitrate) * init_delay - 90000 * full;
          if (k < 0 || k >= longint'(p.cmd.seq.bitrate))
            fail($sformatf("first delay remainder %0d outside the rate", k));
        end
      end
      force_full = full;

      // Target
      t0 = fb_q + ((full - aim) >>> 2);
      t0 = max2(t0, fb_q >> 2);
      if (p.p_pic || (!first && prev_idr)) begin
        t1 = t0;
        if (!p.p_pic) single_idr++;
      end else begin
        t1 = t0 << 1;
      end
      // Y = floor(2 * max(F, 0) / 3), G = Y - res - 256 * XS, with XS the slices that the
      // guard can count at the last macroblock beyond those of res, and the cap L a quarter
      // of a positive G below G
      cap_y = (2 * max2(full, 0)) / 3;
      cap_c = 0;
      cap_xs = 0;
      if (!intra && p.cmd.seq.slice_max_bytes != 0) begin
        cap_c = (9 * cap_y) >> (bitlen(longint'(p.cmd.seq.slice_max_bytes)) + 2);
        cap_xs = 2 + min2(cap_c, (longint'(p.num_mbs) - 1) / Lag) +
          ((p.cmd.seq.slice_max_bytes >= 16'd800) ? min2(cap_c, longint'(p.num_mbs) - 1) :
                                                    longint'(p.num_mbs) - 1);
      end
      cap_g = cap_y - reserve - 256 * cap_xs;
      cap = cap_g - (max2(cap_g, 0) >> 2);
      target = max2(min2(t1, cap), fb_q >> 2);
      mb_target = mul_shift24(target, recip);

      // Picture QP
      if (!p.cmd.seq.rc_enable || first) begin
        qp_pic = int'(p.cmd.frame.qp);
      end else begin
        longint s_prev;
        longint bits_before;
        longint target_before;
        int qp_before;

        // An IDR picture inside the sequence follows the previous IDR picture
        bits_before = p.p_pic ? bits_prev : bits_idr;
        target_before = p.p_pic ? target_prev : target_idr;
        qp_before = p.p_pic ? qp_prev : qp_idr;
        s_prev = max2(0, bitlen(target_before) - 4);
        qp_pic = int'(clip3(
          longint'(p.cmd.seq.qp_min),
          longint'(p.cmd.seq.qp_max),
          qp_before + clip3(
            -2, 4, (bits_before - target_before) >>> s_prev)
        ));
        if (fits_int(bits_before) && fits_int(target_before)) begin
          c_model_checks++;
          if (kul_rc_pic_qp(
              qp_before,
              int'(bits_before),
              int'(target_before),
              int'(p.cmd.seq.qp_min),
              int'(p.cmd.seq.qp_max)
            ) != qp_pic) begin
            fail("picture QP differs from the C model's kul_rc_pic_qp");
          end
        end
      end
      forced_sticky = 0;
      first_forced = -1;
    endfunction

    function int mb_qp(input pic_t p, input int n, input longint committed);
      longint gap;
      longint shift;
      if (!p.cmd.seq.rc_enable) return int'(p.cmd.frame.qp);
      if (n < Lag) return qp_pic;
      gap   = committed - longint'(n - Lag + 1) * mb_target;
      shift = max2(0, bitlen(target) - 4);
      return int'(clip3(
        longint'(p.cmd.seq.qp_min),
        longint'(p.cmd.seq.qp_max),
        qp_pic + clip3(
          -longint'(p.cmd.seq.qp_step), longint'(p.cmd.seq.qp_step), gap >>> shift)
      ));
    endfunction

    // Bits the picture can still reach with macroblock n coded and the rest forced
    function longint need(input pic_t p, input int n, input longint committed,
                          input int restarts);
      longint base;
      longint slices;
      longint tail;
      tail = longint'(int'(p.num_mbs) - n - 1);
      base = committed + longint'((n + 1 < Lag) ? n + 1 : Lag) * 3300 + tail * 16;
      need_c = 0;
      need_c_capped = 0;
      if (intra) begin
        slices = longint'(p.height_mbs) - 1;
      end else if (p.cmd.seq.slice_max_bytes != 0) begin
        // Early closes: c(n) = (9 * B(n)) >> (bitlen(SLICE_MAX) + 2), and at most
        // (N - 1) / D, since an early-closed slice holds D macroblocks at least (D = Lag)
        need_c = (9 * base) >> (bitlen(longint'(p.cmd.seq.slice_max_bytes)) + 2);
        need_c_capped = need_c > (longint'(p.num_mbs) - 1) / Lag;
        slices = longint'(restarts) + 2 + (tail >> 7) +
          min2(need_c, (longint'(p.num_mbs) - 1) / Lag);
      end else begin
        slices = 0;
      end
      return base + 1024 + 256 * slices;
    endfunction

    function bit force_cond(input pic_t p, input int n, input longint committed,
                            input int restarts = 0);
      bit guard;
      bit budget;
      guard = 3 * need(p, n, committed, restarts) > 2 * force_full;
      budget = p.cmd.seq.rc_enable && (n >= Lag) &&
        (mb_qp(p, n, committed) == int'(p.cmd.seq.qp_max)) &&
        (committed + Lag * mb_target >= target - 256);
      last_budget_only = budget && !guard;
      return guard || budget;
    endfunction

    // Forcing of macroblock n in issue order, sticky to the picture end
    // With restarts, the slice restarts of the picture at macroblocks below n
    function bit forced_next(input pic_t p, input int n, input longint committed,
                             input int restarts = 0);
      bit forced;
      forced = p.cmd.seq.rc_enable && (forced_sticky || force_cond(p, n, committed, restarts));
      if (forced && !forced_sticky) begin
        first_forced = n;
        forced_pictures++;
        if (last_budget_only) budget_starts++;
        else if (!intra && p.cmd.seq.slice_max_bytes != 0) begin
          if (need_c_capped) guard_c_above++;
          else guard_c_below++;
        end
      end
      forced_sticky = forced;
      return forced;
    endfunction

    // Returns the filler size and updates the buffer
    function longint pic_end(input pic_t p, input longint bits, input longint sum_qp,
                             output bit under, output int average);
      longint rise;
      longint excess;
      longint filler;
      filler = 0;
      under = 0;
      average = int'(mul_shift24(sum_qp, recip));
      prev_idr = !p.p_pic;
      if (!p.cmd.seq.rc_enable) return 0;
      full = full - bits;
      under = (full < 0);
      rise = fb_q + ((acc + fb_r >= longint'(p.cmd.seq.fps_num)) ? 1 : 0);
      excess = full + rise - aim;
      if (excess > 0) filler = 6 + max2(0, ((excess + 7) >> 3) - 6);

      c_model_checks++;
      if (kul_rc_filler_bytes(full, rise, aim) != filler)
        fail("filler size differs from the C model's kul_rc_filler_bytes");
      full = full - 8 * filler;
      bits_prev = bits;
      target_prev = target;
      // The average QP is reported only. The next picture starts from this picture QP.
      if (average != qp_pic) qp_apart_checks++;
      qp_prev = qp_pic;
      if (!p.p_pic) begin
        bits_idr = bits;
        target_idr = target;
        qp_idr = qp_pic;
      end
      return filler;
    endfunction
  endclass

  // Buffering-period delays from the HRD timeline of H.264 C.3 with cbr_flag 1, in exact
  // fractions over FPS_NUM * BITRATE, from what the ports showed of the sequence
  class hrd_timeline;
    bit valid;
    longint first_delay;
    longint pictures;
    longint arrived;
    int checks;

    function new();
      valid = 0;
      checks = 0;
    endfunction

    function void restart(input longint delay);
      valid = 1;
      first_delay = delay;
      pictures = 0;
      arrived = 0;
    endfunction

    // Fullness of the next picture's removal in whole bits, as the rate-control model has it
    function longint full_next(input seq_params_t s);
      return (longint'(s.cpb_size) >> 1) +
        (pictures * longint'(s.bitrate) * longint'(s.fps_den)) / longint'(s.fps_num) - arrived;
    endfunction

    function void add(input longint access_unit_bits);
      pictures++;
      arrived += access_unit_bits;
    endfunction

    // dtg90 of the next picture as floor and ceiling, with under set below one tick
    function void dtg90(input seq_params_t s, output longint low, output longint high,
                        output bit under);
      logic signed [127:0] numer;
      logic signed [127:0] denom;
      logic signed [127:0] quot;
      denom = 128'(s.fps_num) * 128'(s.bitrate);
      numer = 128'(first_delay) * denom + 128'(90000) * 128'(pictures) * 128'(s.fps_den) *
        128'(s.bitrate) - 128'(90000) * 128'(arrived) * 128'(s.fps_num);
      under = numer < denom;
      quot = numer / denom;
      if (numer < 0 && quot * denom != numer) quot = quot - 1;
      low = longint'(quot);
      high = (quot * denom == numer) ? low : low + 1;
    endfunction

    function void check(input seq_params_t s, input longint delay, input string build);
      longint low;
      longint high;
      bit under;
      if (!valid) return;
      dtg90(s, low, high, under);
      if (under) return;
      checks++;
      if (delay < min2(low, DelayMax) || delay > min2(high, DelayMax))
        fail($sformatf("%s picture %0d: initial_cpb_removal_delay %0d outside dtg90 %0d to %0d",
                       build, pictures, delay, low, high));
    endfunction
  endclass

  rc_model frame_ref;
  rc_model intra_ref;
  hrd_timeline frame_hrd;
  hrd_timeline intra_hrd;
  hrd_timeline frame_model_hrd;
  hrd_timeline intra_model_hrd;

  function automatic void models_start(input pic_t p);
    frame_ref.pic_start(p);
    intra_ref.pic_start(p);
  endfunction

  // Stimulus state
  int bits_mode;
  int force_bits;
  int commit_pct;
  int max_jump;
  int qp_trace[$];
  int returned;
  longint mb_bits[];
  // Slice restarts of the pictures that run_pic drives: issue goes back to each of these
  // macroblocks, in increasing order, once it has answered RestartAhead macroblocks more,
  // and nothing from the restart point on commits before the restart
  localparam int RestartAhead = 5;
  int restart_mbs[$];
  int restarts_issued;
  // Picture bits rounded so that the filler brings the fullness back to aim exactly
  bit align_filler;

  function automatic seq_params_t make_seq(input bit rc, input int bitrate, input int cpb,
                                           input int fps_num, input int fps_den, input int qp_min,
                                           input int qp_max, input int qp_step);
    seq_params_t s;
    s = '0;
    s.rc_enable = rc;
    s.bitrate = 32'(bitrate);
    s.cpb_size = 32'(cpb);
    s.fps_num = 16'(fps_num);
    s.fps_den = 16'(fps_den);
    s.qp_min = qp_t'(qp_min);
    s.qp_max = qp_t'(qp_max);
    s.qp_step = 4'(qp_step);
    return s;
  endfunction

  function automatic pic_t make_pic(input seq_params_t s, input int width_mbs, input int height_mbs,
                                    input bit idr, input int cmd_qp);
    pic_t p;
    p = '0;
    p.cmd.seq = s;
    p.cmd.seq.width = 13'(16 * width_mbs);
    p.cmd.seq.height = 12'(16 * height_mbs);
    p.cmd.frame.idr = idr;
    p.cmd.frame.seq_start = idr;
    p.cmd.frame.qp = qp_t'(cmd_qp);
    p.width_mbs = 9'(width_mbs);
    p.height_mbs = 9'(height_mbs);
    p.num_mbs = 16'(width_mbs * height_mbs);
    p.p_pic = !idr;
    return p;
  endfunction

  function automatic longint draw_bits(input int n);
    longint base;
    base = (frame_ref.mb_target > 0) ? frame_ref.mb_target : 1;
    unique case (bits_mode)
      0:
      return longint'($urandom_range(
        int'(clip3(1, 65535, base * 3 / 2)), int'(clip3(0, 65535, base / 2))
      ));
      1: return longint'($urandom_range(int'(clip3(0, 65535, base / 8))));
      2: return clip3(0, 65535, base * 4 + longint'($urandom_range(200)));
      3: return (n < int'(mb_bits.size()) - Lag - 1) ? 0 : 65535;
      5: return longint'(force_bits);
      6: return (n < 4) ? longint'(force_bits) : 0;
      // Every macroblock commits the macroblock target: a picture on its target, after the
      // reference (7) or after the frame instance (8)
      7: return clip3(0, 65535, frame_ref.mb_target);
      8: return clip3(0, 65535, longint'(u_dut.mb_target_q));
      default: return longint'($urandom_range(65535));
    endcase
  endfunction


  // Requests every macroblock's QP while a second process commits them
  longint last_filler;
  longint last_intra_filler;
  int forced_seen;
  bit intra_forced_seen;

  // Picture start state of one instance against its model
  function automatic void check_start(input pic_t p, input rc_model ref_model, input string build,
                                      input longint target, input longint mb_target,
                                      input longint full, input logic [23:0] delay);
    if (target != ref_model.target)
      fail($sformatf("%s target %0d, expected %0d", build, target, ref_model.target));
    if (mb_target != ref_model.mb_target)
      fail($sformatf("%s macroblock target %0d, expected %0d", build, mb_target,
                     ref_model.mb_target));
    if (full != ref_model.full)
      fail($sformatf("%s fullness before picture %0d, expected %0d", build, full, ref_model.full));
    if (!p.p_pic && longint'(delay) != ref_model.init_delay)
      fail($sformatf("%s initial_cpb_removal_delay %0d, expected %0d", build, delay,
                     ref_model.init_delay));
  endfunction

  // Buffering period of an IDR picture against the HRD timeline
  function automatic void check_timeline(input pic_t p, input hrd_timeline timeline,
                                         input logic [23:0] delay, input string build);
    if (p.cmd.frame.seq_start) begin
      if (p.cmd.seq.rc_enable) timeline.restart(longint'(delay));
      else timeline.valid = 0;
    end else if (p.cmd.seq.rc_enable && !p.p_pic) begin
      timeline.check(p.cmd.seq, longint'(delay), build);
    end
  endfunction

  // Requests every macroblock's QP while a second process commits them
  task automatic run_pic(input pic_t p, input int header_bits);
    int n_mbs;
    int committed_count;
    longint sum_qp;
    longint intra_sum_qp;
    longint total;
    longint exp_filler;
    bit exp_under;
    int exp_avg;
    int unsigned start;
    int commit_limit;
    int qp_of[];
    int intra_qp_of[];
    n_mbs = int'(p.num_mbs);

    pic <= p;
    pic_start <= 1'b1;
    @(negedge clk);
    if (pic_ready || intra_pic_ready) fail("pic_ready high in the start cycle");
    if (!p.p_pic && (seq_ready || intra_seq_ready))
      fail("seq_ready high in the start cycle of an IDR picture");
    @(posedge clk);
    pic_start <= 1'b0;
    models_start(p);
    start = cycle;
    @(posedge clk);
    while (!pic_ready || !intra_pic_ready) @(posedge clk);
    if (!p.cmd.seq.rc_enable && cycle - start > 2) fail("picture QP late with rate control off");
    if (p.cmd.seq.rc_enable) begin
      check_start(p, frame_ref, "frame", longint'(u_dut.target_q), longint'(u_dut.mb_target_q),
                  longint'(u_dut.full_q), init_cpb_delay);
      check_start(p, intra_ref, "intra", longint'(u_intra.target_q),
                  longint'(u_intra.mb_target_q), longint'(u_intra.full_q), intra_init_cpb_delay);
      if (!seq_ready || !intra_seq_ready) fail("seq_ready low with the picture ready");
    end
    check_timeline(p, frame_hrd, init_cpb_delay, "frame");
    check_timeline(p, intra_hrd, intra_init_cpb_delay, "intra");

    // The model's own delays against the timeline of its own fillers
    check_timeline(p, frame_model_hrd, 24'(frame_ref.init_delay), "frame model");
    check_timeline(p, intra_model_hrd, 24'(intra_ref.init_delay), "intra model");

    mb_bits = new[n_mbs];
    total   = header_bits;
    for (int i = 0; i < n_mbs; i++) begin
      mb_bits[i] = draw_bits(i);
      total += mb_bits[i];
    end
    if (align_filler && p.cmd.seq.rc_enable) begin
      longint excess;
      excess = frame_ref.full - total - frame_ref.aim + frame_ref.fb_q +
        ((frame_ref.acc + frame_ref.fb_r >= longint'(p.cmd.seq.fps_num)) ? 1 : 0);
      if (excess > 48) total += excess % 8;
    end

    returned = 0;
    committed_count = 0;
    sum_qp = 0;
    intra_sum_qp = 0;
    qp_of = new[n_mbs];
    intra_qp_of = new[n_mbs];
    commit_limit = (restart_mbs.size() > 0) ? restart_mbs[0] : n_mbs;
    fork
      begin
        longint prefix;
        int prev_qp;
        int n;
        int next_restart;
        int restarts_done[$];
        bit frame_forced_at[];
        bit intra_forced_at[];
        frame_forced_at = new[n_mbs];
        intra_forced_at = new[n_mbs];
        prev_qp = -1;
        n = 0;
        next_restart = 0;
        while (n < n_mbs) begin
          int expected;
          int intra_expected;
          bit want_forced;
          bit intra_forced;
          int below;
          prefix = 0;
          for (int j = 0; j + Lag <= n; j++) prefix += mb_bits[j];
          below = 0;
          foreach (restarts_done[k]) if (restarts_done[k] < n) below++;
          qp_req_valid <= 1'b1;
          qp_req.addr  <= mb_addr_t'(n);
          @(posedge clk);
          while (!qp_req_ready) @(posedge clk);
          qp_req_valid <= 1'b0;
          while (!qp_valid) @(posedge clk);
          expected = frame_ref.mb_qp(p, n, prefix);
          intra_expected = intra_ref.mb_qp(p, n, prefix);
          if (p.cmd.seq.rc_enable && fits_int(
              prefix
            ) && fits_int(
              frame_ref.mb_target
            ) && fits_int(
              frame_ref.target
            ) && fits_int(
              longint'(n) * frame_ref.mb_target
            )) begin
            c_model_checks++;
            if (kul_rc_mb_qp(
                frame_ref.qp_pic,
                int'(prefix),
                n,
                int'(frame_ref.mb_target),
                int'(frame_ref.target),
                int'(p.cmd.seq.qp_min),
                int'(p.cmd.seq.qp_max),
                int'(p.cmd.seq.qp_step)
              ) != expected) begin
              fail($sformatf("MB %0d QP of the testbench equations differs from kul_rc_mb_qp", n));
            end
          end
          if (int'(qp) != expected) fail($sformatf("MB %0d QP %0d, expected %0d", n, qp, expected));
          want_forced = frame_ref.forced_next(p, n, prefix, below);
          if (qp_forced !== want_forced)
            fail($sformatf("MB %0d forced %0d, expected %0d", n, qp_forced, want_forced));
          intra_forced = intra_ref.forced_next(p, n, prefix, below);
          if (!intra_qp_valid || int'(intra_qp) != intra_expected ||
              intra_qp_forced !== intra_forced)
            fail($sformatf(
                 "intra build MB %0d valid %0d QP %0d forced %0d, expected QP %0d forced %0d",
                 n,
                 intra_qp_valid,
                 intra_qp,
                 intra_qp_forced,
                 intra_expected,
                 intra_forced
                 ));
          intra_forced_seen |= intra_forced && !want_forced;
          if (qp_forced || intra_qp_forced) forced_seen++;
          if (n >= Lag && committed_count < n - Lag + 1)
            fail($sformatf("MB %0d QP before commit of %0d", n, n - Lag));
          if (prev_qp >= 0 && (int'(qp) - prev_qp > max_jump || prev_qp - int'(qp) > max_jump)) begin
            max_jump = (int'(qp) > prev_qp) ? int'(qp) - prev_qp : prev_qp - int'(qp);
          end
          prev_qp = int'(qp);
          qp_trace.push_back(int'(qp));
          qp_of[n] = int'(qp);
          intra_qp_of[n] = int'(intra_qp);
          frame_forced_at[n] = want_forced;
          intra_forced_at[n] = intra_forced;
          returned = n + 1;
          if (next_restart < restart_mbs.size() &&
              n == restart_mbs[next_restart] + RestartAhead) begin
            // The restart: forcing goes back to what it was before the restart point
            repeat (5) @(posedge clk);
            n = restart_mbs[next_restart];
            restarts_done.push_back(n);
            restarts_issued++;
            next_restart++;
            returned = n;
            commit_limit = (next_restart < restart_mbs.size()) ? restart_mbs[next_restart] : n_mbs;
            frame_ref.forced_sticky = (n > 0) && frame_forced_at[n-1];
            intra_ref.forced_sticky = (n > 0) && intra_forced_at[n-1];
          end else begin
            n++;
          end
        end
        // The average QP counts each committed macroblock once
        for (int i = 0; i < n_mbs; i++) begin
          sum_qp += longint'(qp_of[i]);
          intra_sum_qp += longint'(intra_qp_of[i]);
        end
      end
      begin
        while (committed_count < n_mbs) begin
          @(posedge clk);
          commit_valid <= 1'b0;
          if (committed_count < returned && committed_count < commit_limit &&
              $urandom_range(99) < commit_pct) begin
            commit_valid <= 1'b1;
            commit.addr  <= mb_addr_t'(committed_count);
            commit.bits  <= 16'(mb_bits[committed_count]);
            committed_count++;
          end
        end
        @(posedge clk);
        commit_valid <= 1'b0;
      end
    join

    repeat ($urandom_range(20)) @(posedge clk);
    pic_bits_valid <= 1'b1;
    pic_bits <= 32'(total);
    @(posedge clk);
    pic_bits_valid <= 1'b0;
    while (!filler_valid || !intra_filler_valid) @(posedge clk);
    exp_filler = frame_ref.pic_end(p, total, sum_qp, exp_under, exp_avg);
    frame_model_hrd.add(total + 8 * exp_filler);
    last_filler = longint'(filler_bytes);
    if (longint'(filler_bytes) != exp_filler)
      fail($sformatf("filler %0d bytes, expected %0d", filler_bytes, exp_filler));
    if (underflow != exp_under)
      fail($sformatf("underflow %0d, expected %0d", underflow, exp_under));
    if (int'(avg_qp) != exp_avg) fail($sformatf("average QP %0d, expected %0d", avg_qp, exp_avg));
    if (p.cmd.seq.rc_enable && longint'(u_dut.full_q) != frame_ref.full)
      fail($sformatf("fullness after picture %0d, expected %0d", u_dut.full_q, frame_ref.full));

    exp_filler = intra_ref.pic_end(p, total, intra_sum_qp, exp_under, exp_avg);
    intra_model_hrd.add(total + 8 * exp_filler);
    last_intra_filler = longint'(intra_filler_bytes);
    if (longint'(intra_filler_bytes) != exp_filler || intra_underflow != exp_under ||
        int'(intra_avg_qp) != exp_avg)
      fail($sformatf(
           "intra build filler %0d underflow %0d average QP %0d, expected %0d %0d %0d",
           intra_filler_bytes,
           intra_underflow,
           intra_avg_qp,
           exp_filler,
           exp_under,
           exp_avg
           ));
    if (p.cmd.seq.rc_enable && longint'(u_intra.full_q) != intra_ref.full)
      fail($sformatf("intra build fullness after picture %0d, expected %0d", u_intra.full_q,
                     intra_ref.full));
    frame_hrd.add(total + 8 * longint'(filler_bytes));
    intra_hrd.add(total + 8 * longint'(intra_filler_bytes));
    @(posedge clk);
  endtask

  task automatic report(input string name, input int unsigned errors_before);
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
    errors_shown = 0;
  endtask

  // 1 Mbit/s at 30 fps: 33,333 bits a frame and one more on every third picture
  task automatic test_remainder();
    int unsigned errors_before;
    seq_params_t s;
    longint start_full;
    errors_before = errors;
    s = make_seq(1, 1_000_000, 1_000_000, 30, 1, 10, 51, 4);
    bits_mode = 1;
    run_pic(make_pic(s, 11, 9, 1, 30), 800);
    if (frame_ref.fb_q != 33333 || frame_ref.fb_r != 10) fail("frame bits of 1 Mbit/s at 30 fps");
    for (int i = 0; i < 44; i++) begin
      run_pic(make_pic(s, 11, 9, 0, 30), 300);
    end
    report("rc_1mbps_30fps", errors_before);
  endtask

  task automatic test_random_sequences();
    int unsigned errors_before;
    errors_before = errors;
    for (int seq = 0; seq < 12; seq++) begin
      seq_params_t s;
      int fps_num;
      int fps_den;
      int w;
      int h;
      int qp_min;
      unique case (seq % 4)
        0: begin
          fps_num = 30000;
          fps_den = 1001;
        end
        1: begin
          fps_num = 25;
          fps_den = 1;
        end
        2: begin
          fps_num = 60;
          fps_den = 1;
        end
        default: begin
          fps_num = $urandom_range(120, 1);
          fps_den = $urandom_range(4, 1);
        end
      endcase
      qp_min = $urandom_range(30);
      s = make_seq(
        1,
        64 * $urandom_range(
          1_500_000, 1000
        ),
        0,
        fps_num,
        fps_den,
        qp_min,
        $urandom_range(
          51, qp_min
        ),
        $urandom_range(
          15)
      );
      w = $urandom_range(12, 1);
      h = $urandom_range(9, 1);

      // SLICE_MAX 0, or from 640 to 65,535 on both sides of 800
      unique case (seq % 4)
        0: s.slice_max_bytes = 16'd0;
        1: s.slice_max_bytes = 16'($urandom_range(799, 640));
        2: s.slice_max_bytes = 16'($urandom_range(1200, 800));
        default: s.slice_max_bytes = 16'($urandom_range(65535, 1201));
      endcase

      // Only sequences that the IDR command check accepts, half of them close to the least CPB
      s.cpb_size = 32'(draw_cpb(s, w, h, seq % 2));
      if (s.cpb_size == 0) fail("no CPB_SIZE accepted");
      for (int i = 0; i < 8; i++) begin
        bits_mode = $urandom_range(4);
        run_pic(make_pic(s, w, h, i == 0, $urandom_range(51)), $urandom_range(4000));
      end
    end
    report("rc_random_sequences", errors_before);
  endtask

  task automatic test_qp_jump();
    int unsigned errors_before;
    seq_params_t s;
    errors_before = errors;
    max_jump = 0;
    // An I picture target of 7,936 bits over 64 macroblocks gives a shift of 9, so 55
    // empty macroblocks pull the QP down by 14 and one full one pushes it up by 15
    s = make_seq(1, 119_040, 200_000, 30, 1, 0, 51, 15);
    bits_mode = 3;
    run_pic(make_pic(s, 8, 8, 1, 26), 500);
    run_pic(make_pic(s, 8, 8, 1, 26), 500);
    if (max_jump <= 26) fail($sformatf("largest QP jump %0d, not above 26", max_jump));
    report("rc_qp_jump", errors_before);
  endtask

  task automatic test_rc_off();
    int unsigned errors_before;
    seq_params_t s;
    errors_before = errors;
    s = make_seq(0, 0, 0, 30, 1, 0, 51, 4);
    bits_mode = 4;
    run_pic(make_pic(s, 7, 3, 1, 33), 100);
    run_pic(make_pic(s, 7, 3, 0, 17), 100);
    run_pic(make_pic(s, 1, 1, 1, 51), 100);
    run_pic(make_pic(s, 3, 1, 0, 0), 100);
    report("rc_off", errors_before);
  endtask

  task automatic test_underflow_filler();
    int unsigned errors_before;
    seq_params_t s;
    errors_before = errors;
    s = make_seq(1, 500_000, 400_000, 25, 1, 0, 51, 6);
    bits_mode = 2;
    run_pic(make_pic(s, 5, 4, 1, 20), 50_000);
    run_pic(make_pic(s, 5, 4, 0, 20), 400_000);
    if (!underflow) fail("no underflow after an oversized picture");
    bits_mode = 1;
    for (int i = 0; i < 12; i++) run_pic(make_pic(s, 5, 4, 0, 20), 0);
    report("rc_underflow_filler", errors_before);
  endtask

  task automatic test_small_pictures();
    int unsigned errors_before;
    seq_params_t s;
    errors_before = errors;
    s = make_seq(1, 256_000, 512_000, 30, 1, 5, 45, 3);
    for (int n = 1; n <= 10; n++) begin
      bits_mode = $urandom_range(4);
      run_pic(make_pic(s, n, 1, 1, 25), 200);
      run_pic(make_pic(s, n, 1, 0, 25), 200);
    end
    report("rc_small_pictures", errors_before);
  endtask

  // A picture cut short by a new picture start, as after an abort
  task automatic test_restart();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    errors_before = errors;
    s = make_seq(1, 1_000_000, 2_000_000, 30, 1, 0, 51, 4);
    p = make_pic(s, 6, 4, 1, 28);
    pic <= p;
    pic_start <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;
    @(posedge clk);
    while (!pic_ready) @(posedge clk);

    // QPs up to the lag come at once, the next one waits for a commit that never comes
    for (int n = 0; n <= Lag; n++) begin
      qp_req_valid <= 1'b1;
      qp_req.addr  <= mb_addr_t'(n);
      @(posedge clk);
      while (!qp_req_ready) @(posedge clk);
      qp_req_valid <= 1'b0;
      if (n < Lag) begin
        while (!qp_valid) @(posedge clk);
      end
    end
    repeat (20) @(posedge clk);
    if (qp_valid) fail("QP returned without the commit it waits for");
    repeat (3) @(posedge clk);
    bits_mode = 0;
    run_pic(make_pic(s, 6, 4, 1, 28), 1000);
    run_pic(make_pic(s, 6, 4, 0, 28), 1000);
    report("rc_restart", errors_before);
  endtask

  // Register extremes inside the CPB bounds: the largest rate whose picture fits a 32-bit
  // CPB, and 64 bit/s at 65535 pictures a second, where a picture adds no whole bit and
  // the target is 0
  task automatic test_extreme_rates();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    errors_before = errors;
    s = make_seq(1, 32'hFFFE_0000, 32'hFFFF_FFF0, 1, 1, 0, 51, 15);
    if (!seq_accepted(s, 4, 3, 0) || !seq_accepted(s, 4, 3, 1))
      fail("largest rate refused by the CPB bounds");
    bits_mode = 4;
    run_pic(make_pic(s, 4, 3, 1, 40), 1000);
    run_pic(make_pic(s, 4, 3, 0, 40), 1000);
    if (frame_ref.target != frame_ref.cap || frame_ref.cap >= frame_ref.fb_q)
      fail($sformatf("P picture target %0d not capped below %0d", frame_ref.target,
                     frame_ref.fb_q));
    run_pic(make_pic(s, 4, 3, 0, 40), 1000);

    // An IDR picture inside the sequence starts from about 2^32 bits, so 90,000 times its
    // fullness needs 49 bits
    p = make_pic(s, 4, 3, 1, 40);
    p.cmd.frame.seq_start = 1'b0;
    run_pic(p, 1000);
    if (frame_ref.init_delay < 90_000 || frame_ref.init_delay > 90_010)
      fail($sformatf("IDR picture inside the sequence expected %0d ticks", frame_ref.init_delay));

    // 11,920 bits is the largest CPB that 64 bit/s accepts
    s = make_seq(1, 64, 11_920, 65535, 1, 10, 40, 2);
    if (!seq_accepted(s, 3, 5, 0) || !seq_accepted(s, 3, 5, 1))
      fail("64 bit/s with a CPB of 11,920 refused");
    s.cpb_size = 11_936;
    if (seq_accepted(s, 3, 5, 0)) fail("64 bit/s with a CPB of 11,936 accepted");
    s.cpb_size = 11_920;
    bits_mode = 1;
    run_pic(make_pic(s, 3, 5, 1, 22), 100);
    if (init_cpb_delay != 24'd8_381_250) fail("first delay at 64 bit/s");
    run_pic(make_pic(s, 3, 5, 0, 22), 100);
    if (frame_ref.target != 0) fail($sformatf("target %0d at 64 bit/s", frame_ref.target));
    run_pic(make_pic(s, 3, 5, 0, 22), 0);
    p = make_pic(s, 3, 5, 1, 22);
    p.cmd.frame.seq_start = 1'b0;
    run_pic(p, 0);
    run_pic(make_pic(s, 3, 5, 0, 22), 0);
    report("rc_extreme_rates", errors_before);
  endtask

  // Reset while a picture waits on commits, then a new sequence right after it
  task automatic test_reset_mid_picture();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    errors_before = errors;
    s = make_seq(1, 3_000_000, 3_000_000, 25, 1, 0, 51, 6);
    p = make_pic(s, 5, 5, 1, 30);
    pic <= p;
    pic_start <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;
    @(posedge clk);
    while (!pic_ready) @(posedge clk);
    for (int n = 0; n <= Lag; n++) begin
      qp_req_valid <= 1'b1;
      qp_req.addr  <= mb_addr_t'(n);
      @(posedge clk);
      while (!qp_req_ready) @(posedge clk);
      qp_req_valid <= 1'b0;
      if (n < Lag) begin
        while (!qp_valid) @(posedge clk);
      end
    end
    rst_n <= 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (pic_ready || seq_ready || qp_req_ready || qp_valid || filler_valid || underflow) begin
        fail("rate-control output active in reset");
      end
    end
    @(posedge clk);
    rst_n <= 1'b1;
    bits_mode = 0;
    run_pic(make_pic(s, 5, 5, 1, 30), 2000);
    run_pic(make_pic(s, 5, 5, 0, 30), 2000);
    report("rc_reset_mid_picture", errors_before);
  endtask


  // Forcing from several macroblocks, from macroblock 0 and never, with a constant load
  // of 2,000 bits a macroblock on 6x5 macroblocks, and once with a load that falls back
  // below the bound so that only the sticky rule keeps the forcing
  task automatic test_force_start();
    int unsigned errors_before;
    seq_params_t s;
    int cpb_sizes[6];
    int starts[$];
    bit saw_zero;
    bit saw_none;
    bit saw_sticky;
    errors_before = errors;
    cpb_sizes = '{4000, 20000, 60000, 120000, 180000, 1000000};
    saw_zero = 0;
    saw_none = 0;
    saw_sticky = 0;
    foreach (cpb_sizes[i]) begin
      s = make_seq(1, 64_000, cpb_sizes[i], 30, 1, 0, 51, 4);
      bits_mode = 5;
      force_bits = 2000;
      run_pic(make_pic(s, 6, 5, 1, 30), 500);
      $display("tb_kul_rc: CPB %0d, forced from macroblock %0d", cpb_sizes[i], frame_ref.first_forced);
      if (frame_ref.first_forced == 0) saw_zero = 1;
      else if (frame_ref.first_forced < 0) saw_none = 1;
      else begin
        bit known;
        known = 0;
        foreach (starts[k]) if (starts[k] == frame_ref.first_forced) known = 1;
        if (!known) starts.push_back(frame_ref.first_forced);
      end
    end

    // 4 x 20,000 bits and then nothing: the bound is passed at macroblock 11 and falls
    // back under it later
    s = make_seq(1, 64_000, 322_400, 30, 1, 0, 51, 4);
    bits_mode = 6;
    force_bits = 20000;
    run_pic(make_pic(s, 6, 5, 1, 30), 500);
    $display("tb_kul_rc: falling load, forced from macroblock %0d", frame_ref.first_forced);
    if (frame_ref.first_forced > 0 && !frame_ref.force_cond(make_pic(s, 6, 5, 1, 30), 29, 80000)) begin
      saw_sticky = 1;
    end
    if (!saw_zero || !saw_none || starts.size() < 3 || !saw_sticky) begin
      fail($sformatf(
           "forcing cases not reached: zero %0d none %0d starts %p sticky %0d",
           saw_zero,
           saw_none,
           starts,
           saw_sticky
           ));
    end
    report("rc_force_start", errors_before);
  endtask

  // A slice restart: macroblocks from n_restart are issued again after later ones were
  // answered. The reissued answers follow the formula, forcing that began above the
  // restart point begins again at the same macroblock, and the average QP counts each
  // committed macroblock once.
  task automatic test_force_restart(input int slice_max, input int cpb, input int expected_first);
    int unsigned errors_before;
    int restarts;
    bit forced_before_pass[2];
    seq_params_t s;
    pic_t p;
    int n_mbs;
    int first_cond;
    int restart_at;
    int last_before;
    int committed_count;
    int limit;
    int answered;
    bit cond_at[];
    int qp_of[];
    longint prefix_of[];
    longint sum_commit;
    longint sum_issue;
    longint total;
    longint exp_filler;
    bit exp_under;
    int exp_avg;
    bit intra_under;
    int intra_avg;
    errors_before = errors;

    // 8x5 macroblocks of 1,000 bits, with the CPB chosen for the bound to be passed at
    // the expected macroblock
    s = make_seq(1, 64_000, cpb, 30, 1, 0, 51, 4);
    s.slice_max_bytes = 16'(slice_max);
    p = make_pic(s, 8, 5, 1, 30);
    n_mbs = int'(p.num_mbs);
    pic <= p;
    pic_start <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;
    models_start(p);
    @(posedge clk);
    while (!pic_ready) @(posedge clk);

    cond_at = new[n_mbs];
    qp_of = new[n_mbs];
    prefix_of = new[n_mbs];
    mb_bits = new[n_mbs];
    total = 700;
    for (int i = 0; i < n_mbs; i++) begin
      mb_bits[i] = 1000;
      total += mb_bits[i];
    end
    for (int i = 0; i < n_mbs; i++) begin
      prefix_of[i] = 0;
      for (int j = 0; j + Lag <= i; j++) prefix_of[i] += mb_bits[j];
    end
    first_cond = -1;
    for (int i = n_mbs - 1; i >= 0; i--) begin
      if (frame_ref.force_cond(p, i, prefix_of[i])) first_cond = i;
    end
    if (first_cond != expected_first)
      fail($sformatf("restart case set up wrong, bound passed at %0d", first_cond));
    restart_at = first_cond - 3;
    last_before = first_cond + 3;
    sum_commit = 0;
    sum_issue = 0;
    committed_count = 0;
    limit = restart_at;
    answered = 0;
    restarts = 0;
    forced_before_pass = '{1'b0, 1'b0};

    fork
      begin
        int n;
        n = 0;
        while (n < n_mbs) begin
          bit want_forced;
          qp_req_valid <= 1'b1;
          qp_req.addr  <= mb_addr_t'(n);
          @(posedge clk);
          while (!qp_req_ready) @(posedge clk);
          qp_req_valid <= 1'b0;
          while (!qp_valid) @(posedge clk);
          cond_at[n]  = frame_ref.force_cond(p, n, prefix_of[n], (n > restart_at) ? restarts : 0);
          want_forced = 0;
          for (int j = 0; j <= n; j++) want_forced |= cond_at[j];
          if (qp_forced !== want_forced)
            fail($sformatf("restart: MB %0d forced %0d, expected %0d", n, qp_forced, want_forced));
          if (int'(qp) != frame_ref.mb_qp(p, n, prefix_of[n]))
            fail($sformatf(
                 "restart: MB %0d QP %0d, expected %0d", n, qp, frame_ref.mb_qp(p, n, prefix_of[n])));
          if (n == first_cond - 1) forced_before_pass[restarts] = qp_forced;
          qp_of[n] = int'(qp);
          sum_issue += longint'(qp);
          answered = n + 1;
          if (n == last_before && limit == restart_at) begin
            // Nothing from the restart point on has committed, so issue goes back there
            repeat (5) @(posedge clk);
            n = restart_at;
            restarts = 1;
            answered = restart_at;
            limit = n_mbs;
          end else begin
            n++;
          end
        end
      end
      begin
        while (committed_count < n_mbs) begin
          @(posedge clk);
          commit_valid <= 1'b0;
          // Commit only what the current issue pass has answered
          if (committed_count < limit && committed_count < answered && $urandom_range(
              99
            ) < 50) begin
            commit_valid <= 1'b1;
            commit.addr  <= mb_addr_t'(committed_count);
            commit.bits  <= 16'(mb_bits[committed_count]);
            committed_count++;
          end
        end
        @(posedge clk);
        commit_valid <= 1'b0;
      end
    join

    if (forced_before_pass[0] || (forced_before_pass[1] != (slice_max != 0)))
      fail($sformatf(
           "restart: MB %0d forced %0d then %0d",
           first_cond - 1,
           forced_before_pass[0],
           forced_before_pass[1]
           ));
    for (int i = 0; i < n_mbs; i++) sum_commit += longint'(qp_of[i]);
    repeat (3) @(posedge clk);
    pic_bits_valid <= 1'b1;
    pic_bits <= 32'(total);
    @(posedge clk);
    pic_bits_valid <= 1'b0;
    while (!filler_valid) @(posedge clk);
    exp_filler = frame_ref.pic_end(p, total, sum_commit, exp_under, exp_avg);
    void'(intra_ref.pic_end(p, total, sum_commit, intra_under, intra_avg));
    frame_hrd.valid = 0;
    intra_hrd.valid = 0;
    frame_model_hrd.valid = 0;
    intra_model_hrd.valid = 0;
    if (int'(avg_qp) != exp_avg)
      fail($sformatf("restart: average QP %0d, expected %0d", avg_qp, exp_avg));
    if (mul_shift24(sum_issue, frame_ref.recip) == longint'(exp_avg))
      fail("restart case cannot tell the sum at commit from the sum at issue");
    if (longint'(filler_bytes) != exp_filler) fail("restart: filler size");
    @(posedge clk);
    report($sformatf("rc_force_restart_slice_max_%0d", slice_max), errors_before);
  endtask


  // IDR pictures inside a sequence keep the buffer, take their delay from the carried
  // fullness and their QP from the previous IDR picture, and a sequence start resets it
  task automatic test_idr_in_sequence();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    longint half;
    int qp_from_p;
    int single_before;
    errors_before = errors;
    s = make_seq(1, 1_000_000, 500_000, 30, 1, 10, 45, 4);
    half = 250_000;
    for (int round = 0; round < 3; round++) begin
      p = make_pic(s, 11, 9, 1, 30);
      p.cmd.frame.seq_start = (round == 0);
      bits_mode = (round == 1) ? 1 : 0;
      run_pic(p, 1000);
      if (round > 0) begin
        if (frame_ref.full + longint'(filler_bytes) * 8 + frame_ref.bits_prev == half)
          fail("IDR picture inside the sequence started from half the CPB");
        if (longint'(init_cpb_delay) == (90000 * half) / 1_000_000)
          fail("IDR picture inside the sequence carries the delay of a sequence start");
      end
      for (int i = 0; i < 5; i++) begin
        bits_mode = 2;
        run_pic(make_pic(s, 11, 9, 0, 30), 300);
      end

      // The next IDR picture must not follow the P pictures
      qp_from_p = int'(clip3(
        10,
        45,
        frame_ref.qp_prev + clip3(
          -2, 4, (frame_ref.bits_prev - frame_ref.target_prev) >>> max2(0, bitlen(frame_ref.target_prev) - 4))
      ));
      if (round > 0 && qp_from_p == int'(clip3(
          10,
          45,
          frame_ref.qp_idr + clip3(
            -2, 4, (frame_ref.bits_idr - frame_ref.target_idr) >>> max2(0, bitlen(frame_ref.target_idr) - 4))
        )))
        fail("IDR and P histories give the same QP, the case cannot tell them apart");
    end

    // Back-to-back IDR pictures get a single picture's target
    single_before = frame_ref.single_idr;
    for (int i = 0; i < 3; i++) begin
      p = make_pic(s, 11, 9, 1, 30);
      p.cmd.frame.seq_start = 1'b0;
      bits_mode = 0;
      run_pic(p, 1000);
    end
    if (frame_ref.single_idr - single_before != 2) fail("back-to-back IDR pictures with a double target");

    // A new sequence starts over
    p = make_pic(s, 11, 9, 1, 33);
    bits_mode = 0;
    run_pic(p, 1000);
    if (longint'(init_cpb_delay) != (90000 * half) / 1_000_000) fail("sequence start delay");
    report("rc_idr_in_sequence", errors_before);
  endtask

  // Forcing with a slice limit at several limits and buffer sizes, where the slice bound
  // moves the forcing point
  task automatic test_slice_bound();
    int unsigned errors_before;
    seq_params_t s;
    int slice_limits[4];
    int cpb_sizes[4];
    int moved;
    int first_plain;
    errors_before = errors;
    slice_limits = '{640, 1000, 4095, 65535};
    cpb_sizes = '{60_000, 200_000, 400_000, 900_000};
    moved = 0;
    foreach (slice_limits[i]) begin
      foreach (cpb_sizes[j]) begin
        s = make_seq(1, 256_000, cpb_sizes[j], 30, 1, 0, 51, 4);
        bits_mode = 5;
        force_bits = 2500;
        run_pic(make_pic(s, 12, 9, 1, 30), 500);
        first_plain = frame_ref.first_forced;
        s.slice_max_bytes = 16'(slice_limits[i]);
        run_pic(make_pic(s, 12, 9, 1, 30), 500);
        $display("tb_kul_rc: SLICE_MAX %0d, CPB %0d, forced from %0d (%0d without a limit)",
                 slice_limits[i], cpb_sizes[j], frame_ref.first_forced, first_plain);
        if (frame_ref.first_forced != first_plain) moved++;
      end
    end
    if (moved < 4) fail($sformatf("slice bound moved the forcing point in only %0d runs", moved));
    if (!intra_forced_seen) fail("no picture where only the intra build's row slices forced");
    report("rc_slice_bound", errors_before);
  endtask

  // Content that overspends at QP_MAX with a CPB far from underflow: the budget stops the
  // picture, and only with QP at its limit
  task automatic test_budget_forcing();
    int unsigned errors_before;
    seq_params_t s;
    int starts_before;
    errors_before = errors;
    starts_before = frame_ref.budget_starts;
    s = make_seq(1, 256_000, 4_000_000, 30, 1, 20, 36, 4);
    bits_mode = 2;
    run_pic(make_pic(s, 12, 9, 1, 30), 800);
    for (int i = 0; i < 6; i++) run_pic(make_pic(s, 12, 9, 0, 30), 300);
    if (frame_ref.budget_starts - starts_before < 3)
      fail($sformatf("budget forcing started only %0d pictures", frame_ref.budget_starts - starts_before));

    // The same load below QP_MAX never forces
    starts_before = frame_ref.budget_starts;
    s = make_seq(1, 256_000, 4_000_000, 30, 1, 0, 51, 4);
    bits_mode = 0;
    for (int i = 0; i < 4; i++) run_pic(make_pic(s, 12, 9, i == 0, 30), 300);
    if (frame_ref.budget_starts != starts_before) fail("budget forcing below QP_MAX");
    report("rc_budget_forcing", errors_before);
  endtask

  // An excess of a few bits still takes the smallest filler NAL unit of six bytes, and 49
  // bits the first size above it. 300 kbit/s at 30 fps adds exactly 10,000 bits a picture,
  // so the header size sets the excess of each picture.
  task automatic test_small_filler();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    int excess[4];
    longint start_full;
    errors_before = errors;
    excess = '{20, 48, 49, 1};
    s = make_seq(1, 300_000, 200_000, 30, 1, 10, 45, 4);
    bits_mode = 5;
    force_bits = 1200;
    foreach (excess[i]) begin
      start_full = (i == 0) ? 100_000 : frame_ref.full + 10_000;
      run_pic(make_pic(s, 4, 2, i == 0, 30),
              int'(start_full + 10_000 - 100_000 - excess[i] - 8 * 1200));
      if (last_filler != ((excess[i] > 48) ? 7 : 6))
        fail($sformatf("excess of %0d bits gave %0d filler bytes", excess[i], last_filler));
    end

    // An IDR picture inside the sequence after an underflow starts from an empty buffer,
    // so its initial_cpb_removal_delay is 0
    s = make_seq(1, 500_000, 400_000, 25, 1, 0, 51, 6);
    bits_mode = 2;
    run_pic(make_pic(s, 5, 4, 1, 20), 50_000);
    run_pic(make_pic(s, 5, 4, 0, 20), 400_000);
    if (frame_ref.full + 20_000 >= 0) fail("buffer not below empty before the IDR picture");
    p = make_pic(s, 5, 4, 1, 20);
    p.cmd.frame.seq_start = 1'b0;
    bits_mode = 1;
    run_pic(p, 1000);
    if (frame_ref.init_delay != 0) fail("IDR picture after an underflow with a delay");
    report("rc_small_filler", errors_before);
  endtask

  // Fullness at the start of the next picture of the sequence
  function automatic longint next_full(input seq_params_t s);
    return frame_ref.full + frame_ref.fb_q + ((frame_ref.acc + frame_ref.fb_r >= longint'(s.fps_num)) ? 1 : 0);
  endfunction

  // A CPB under two pictures, where aim is a picture's bits and 48. At 640,000 bit/s and 30
  // pictures a second the least CPB_SIZE accepted is 21,392, a picture adds 21,333 bits and
  // aim is 21,381.
  // The filler must fit in what the picture leaves, and 40 bits left take none.
  task automatic test_filler_fit();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    longint start_full;
    longint left;
    int fillers;
    errors_before = errors;
    fillers = 0;
    s = make_seq(1, 640_000, 21_392, 30, 1, 0, 51, 4);
    if (!seq_accepted(s, 2, 2, 0) || !seq_accepted(s, 2, 2, 1)) fail("21,392 bits refused");
    s.cpb_size = 21_376;
    if (seq_accepted(s, 2, 2, 0)) fail("21,376 bits accepted");
    s.cpb_size = 21_392;
    bits_mode = 5;
    force_bits = 200;

    // 135 bytes leave 9,616 bits, and a filler of 1,196 bytes brings the fullness to 48
    run_pic(make_pic(s, 2, 2, 1, 30), 1080 - 4 * 200);
    if (frame_ref.aim != 21_381 || last_filler != 1196 || frame_ref.full != 48 || underflow)
      fail($sformatf("135-byte picture: aim %0d, filler %0d, fullness %0d", frame_ref.aim,
                     last_filler, frame_ref.full));

    // 40 bits left allow no filler of six bytes, and none is asked for
    start_full = next_full(s);
    run_pic(make_pic(s, 2, 2, 0, 30), int'(start_full - 40) - 4 * 200);
    if (last_filler != 0 || frame_ref.full != 40 || underflow)
      fail($sformatf("40 bits left: filler %0d, fullness %0d", last_filler, frame_ref.full));

    // An IDR picture inside the sequence, and an underflow gets no filler
    start_full = next_full(s);
    p = make_pic(s, 2, 2, 1, 30);
    p.cmd.frame.seq_start = 1'b0;
    run_pic(p, int'(start_full + 100) - 4 * 200);
    if (last_filler != 0 || frame_ref.full != -100 || !underflow)
      fail($sformatf("underflow: filler %0d, fullness %0d, underflow %0d", last_filler,
                     frame_ref.full, underflow));

    // A run of IDR pictures in the smallest CPB that 176x144 accepts in the intra build.
    // Every filler must leave the fullness between 0 and aim minus a picture's bits.
    s = make_seq(1, 245_760, 13_968, 30, 1, 0, 51, 4);
    if (!seq_accepted(s, 11, 9, 1)) fail("13,968 bits refused in the intra build");
    force_bits = 20;
    for (int i = 0; i < 6; i++) begin
      p = make_pic(s, 11, 9, 1, 30);
      p.cmd.frame.seq_start = (i == 0);
      run_pic(p, 1500 + 100 * i);

      // 90,000 x 6,984 / 245,760 is 2,557.6 ticks
      if (i == 0 && init_cpb_delay != 24'd2558)
        fail($sformatf("sequence start delay %0d, expected 2558", init_cpb_delay));
      left = frame_ref.full + 8 * last_filler;
      if (frame_ref.aim != 11_080 || left < 8 * last_filler || frame_ref.full < 0 ||
          frame_ref.full + 8192 > frame_ref.aim)
        fail($sformatf("IDR picture %0d leaves %0d bits, filler %0d", i, frame_ref.full,
                       last_filler));
      left = intra_ref.full + 8 * last_intra_filler;
      if (left < 8 * last_intra_filler || intra_ref.full < 0 ||
          intra_ref.full + 8192 > intra_ref.aim)
        fail($sformatf("intra build IDR picture %0d leaves %0d bits, filler %0d", i,
                       intra_ref.full, last_intra_filler));
      if (last_filler > 0) fillers++;
    end
    if (fillers < 4) fail($sformatf("only %0d IDR pictures with filler", fillers));
    report("rc_filler_fit", errors_before);
  endtask

  // Outputs that a stopped picture must leave as they are until the next start
  logic [23:0] held_delay;
  logic held_seq_ready;
  logic held_pic_ready;
  logic held_filler_valid;

  task automatic check_held(input int cycles, input string when);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (init_cpb_delay != held_delay || seq_ready != held_seq_ready || pic_ready != held_pic_ready
          || filler_valid != held_filler_valid || intra_init_cpb_delay != held_delay
          || intra_seq_ready != held_seq_ready)
        fail($sformatf("output changed %0d cycles %s", i + 1, when));
      @(posedge clk);
    end
  endtask

  // A stop anywhere in the set-up of a sequence start, then the next command's context
  // loaded a few cycles before its start, as kul_mb_ctrl does at its pop. The stopped
  // set-up must not go on, and the next picture must follow the equations.
  task automatic test_stop_in_setup();
    int unsigned errors_before;
    seq_params_t first;
    seq_params_t next;
    pic_t p;
    errors_before = errors;
    first = make_seq(1, 128_000, 20_000, 56, 1, 0, 51, 4);
    for (int i = 0; i < 66; i++) begin
      int stop_at;
      int held;
      int gap;

      // The set-up takes 212 cycles to the picture QP, so the steps of four reach its end
      stop_at = (i < 54) ? 4 * i : $urandom_range(250);
      held = $urandom_range(60, 1);
      gap = $urandom_range(120, 2);
      pic <= make_pic(first, 4, 2, 1, 30);
      pic_start <= 1'b1;
      @(posedge clk);
      pic_start <= 1'b0;
      repeat (stop_at) @(posedge clk);
      stop <= 1'b1;
      @(negedge clk);
      held_delay = init_cpb_delay;
      held_seq_ready = seq_ready;
      held_pic_ready = pic_ready;
      held_filler_valid = filler_valid;
      @(posedge clk);
      check_held(held, "into the stop");

      // Every fourth next command has rate control off
      next = make_seq(i % 4 != 3, 128_000, 16_000, 56, 1, 0, 51, 4);
      p = make_pic(next, 4, 2, 1, 26);
      stop <= 1'b0;
      pic <= p;
      check_held(gap, "after the next context was loaded");
      bits_mode = 0;
      run_pic(p, 600);
    end
    report("rc_stop_in_setup", errors_before);
  endtask

  // A CPB of 1.5 pictures at 80x64: 1,810,752 bit/s and 30 pictures a second with a
  // CPB_SIZE of 90,528 gives aim = 45,264 + 30,179 = 75,443, where the guard leaves
  // G = 22,871 bits of the 60,358 of a picture and the target is L = 22,871 - 5,717 =
  // 17,154 (16,578 in the intra build, from G = 22,103). Pictures of 18,300 bits lie
  // between T and T + 2^11 in both builds, where steady content settles, so the picture QP
  // holds. They must run on the capped target, the filler must hold the fullness at aim,
  // and no macroblock may be forced.
  task automatic test_low_delay_cpb();
    int unsigned errors_before;
    int forced_before;
    seq_params_t s;
    longint full;
    longint frame_cap;
    longint intra_cap;
    errors_before = errors;
    forced_before = forced_seen;
    s = make_seq(1, 1_810_752, 90_528, 30, 1, 0, 51, 4);
    if (!seq_accepted(s, 5, 4, 0) || !seq_accepted(s, 5, 4, 1)) fail("low-delay CPB refused");
    bits_mode = 5;
    for (int i = 0; i < 24; i++) begin
      force_bits = (i == 0) ? 100 : 900;
      full = frame_hrd.full_next(s);
      run_pic(make_pic(s, 5, 4, i == 0, 30), (i == 0) ? 800 : 300);
      if (i == 0) begin
        if (longint'(u_dut.target_q) != 15_089)
          fail($sformatf("first picture target %0d, expected 15,089", u_dut.target_q));
      end else begin
        if (full < 75_436 || full > 75_443)
          fail($sformatf("picture %0d starts from %0d bits, not at 75,443", i, full));
        frame_cap = (2 * full) / 3 - 27_424;
        intra_cap = (2 * full) / 3 - 28_192;
        frame_cap = frame_cap - (frame_cap >> 2);
        intra_cap = intra_cap - (intra_cap >> 2);
        if (longint'(u_dut.target_q) != frame_cap || longint'(u_intra.target_q) != intra_cap)
          fail($sformatf("picture %0d target %0d and %0d in the intra build, expected the caps %0d and %0d",
                         i, u_dut.target_q, u_intra.target_q, frame_cap, intra_cap));
        if (full == 75_443 && (longint'(u_dut.target_q) != 17_154 ||
                               longint'(u_intra.target_q) != 16_578))
          fail($sformatf("targets %0d and %0d at aim, expected 17,154 and 16,578", u_dut.target_q,
                         u_intra.target_q));
      end
      if (last_filler == 0 || last_intra_filler == 0 || underflow || intra_underflow)
        fail($sformatf("picture %0d filler %0d and %0d, underflow %0d and %0d", i, last_filler,
                       last_intra_filler, underflow, intra_underflow));
    end
    if (frame_hrd.full_next(s) < 75_436 || intra_hrd.full_next(s) < 75_436)
      fail("fullness after the last picture below aim");
    if (forced_seen != forced_before)
      fail($sformatf("%0d macroblocks forced", forced_seen - forced_before));
    report("rc_low_delay_cpb", errors_before);
  endtask

  // Later buffering periods from the HRD timeline: at 44,928 bit/s and 30 pictures a second
  // with a CPB_SIZE of 18,352 the first delay is 18,382 with 26,496 left over, and after a
  // first picture of 1,648 bits an IDR picture carries 18,081, where the fullness alone
  // gives 18,079
  task automatic test_delay_remainder();
    int unsigned errors_before;
    int checks_before;
    seq_params_t s;
    pic_t p;
    errors_before = errors;
    checks_before = frame_hrd.checks;
    s = make_seq(1, 44_928, 18_352, 30, 1, 0, 51, 4);
    if (!seq_accepted(s, 4, 2, 0) || !seq_accepted(s, 4, 2, 1)) fail("sequence refused");
    bits_mode = 5;
    force_bits = 100;
    run_pic(make_pic(s, 4, 2, 1, 30), 1648 - 8 * 100);
    if (init_cpb_delay != 24'd18_382 || intra_init_cpb_delay != 24'd18_382)
      fail($sformatf("first delay %0d and %0d, expected 18,382", init_cpb_delay,
                     intra_init_cpb_delay));
    if (frame_ref.k != 26_496 || intra_ref.k != 26_496) fail("first delay remainder");
    if (last_filler != 0 || last_intra_filler != 0) fail("filler after the first picture");

    p = make_pic(s, 4, 2, 1, 30);
    p.cmd.frame.seq_start = 1'b0;
    run_pic(p, 1000);
    if (frame_ref.z != 54_000 || frame_ref.full + 8 * last_filler + 1000 + 800 != 9025)
      fail("second picture not from 9,025 bits with 54,000 tick fractions");
    if (init_cpb_delay != 24'd18_081 || intra_init_cpb_delay != 24'd18_081)
      fail($sformatf("second delay %0d and %0d, expected 18,081", init_cpb_delay,
                     intra_init_cpb_delay));

    // Pictures of odd sizes and IDR pictures at 29.97 pictures a second
    s = make_seq(1, 44_928, 18_352, 30_000, 1_001, 0, 51, 4);
    for (int i = 0; i < 16; i++) begin
      p = make_pic(s, 4, 2, (i % 3) == 0, 30);
      p.cmd.frame.seq_start = (i == 0);
      force_bits = 10 + i;
      run_pic(p, 331 + 37 * i);
    end
    if (frame_hrd.checks - checks_before < 6)
      fail($sformatf("only %0d delays checked on the timeline", frame_hrd.checks - checks_before));
    report("rc_delay_remainder", errors_before);
  endtask

  // The tick fraction rounded up: at 448 bit/s and 19 pictures a second zr is never 0 from
  // the second picture on, and K = 256. The bits of the picture before an IDR picture are
  // chosen so that 90,000 * F + K + z is a multiple of the rate there, where only the
  // (zr != 0) term lifts the delay to the ceiling of dtg90. Its floor is also inside C.3.
  task automatic test_delay_tick_round();
    int unsigned errors_before;
    seq_params_t s;
    pic_t p;
    longint acc;
    longint z;
    longint zr;
    longint carry;
    longint full;
    longint rise;
    longint goal;
    longint sum;
    bit found;
    errors_before = errors;
    s = make_seq(1, 448, 8000, 19, 1, 0, 51, 4);
    if (!seq_accepted(s, 1, 1, 0) || !seq_accepted(s, 1, 1, 1)) fail("sequence refused");
    bits_mode = 5;
    force_bits = 0;
    run_pic(make_pic(s, 1, 1, 1, 30), 200);
    if (frame_ref.k != 256) fail($sformatf("first delay remainder %0d, expected 256", frame_ref.k));
    found = 0;
    for (int i = 1; i < 40 && !found; i++) begin
      // Fractions at the start of this picture and of the next
      acc = frame_ref.acc + frame_ref.fb_r;
      carry = (acc >= 19) ? 1 : 0;
      full = frame_ref.full + frame_ref.fb_q + carry;
      acc = acc - 19 * carry;
      rise = frame_ref.fb_q + ((acc + frame_ref.fb_r >= 19) ? 1 : 0);
      z = frame_ref.z;
      zr = frame_ref.zr;
      for (int step = 0; step < 2; step++) begin
        z = z + frame_ref.tick_q;
        zr = zr + frame_ref.tick_r;
        if (zr >= 19) begin
          z = z + 1;
          zr = zr - 19;
        end
      end
      z = z - 90000 * ((frame_ref.acc + 2 * frame_ref.fb_r) / 19);
      goal = -1;
      if (zr != 0) begin
        for (longint f = full + rise - 1000; f < full + rise - 1000 + 448 && goal < 0; f++) begin
          if ((90000 * f + frame_ref.k + z) % 448 == 0) goal = f;
        end
      end
      if (goal < 0) begin
        run_pic(make_pic(s, 1, 1, 0, 30), 40);
        continue;
      end

      // This picture leaves goal - rise, below the fullness it started from, so it takes no
      // filler
      run_pic(make_pic(s, 1, 1, 0, 30), int'(full + rise - goal));
      if (last_filler != 0 || frame_ref.full + rise != goal) fail("picture before the IDR picture");
      p = make_pic(s, 1, 1, 1, 30);
      p.cmd.frame.seq_start = 1'b0;
      sum = 90000 * goal + frame_ref.k + z;
      run_pic(p, 200);
      if (frame_ref.z != z || frame_ref.zr != zr) fail("tick fraction predicted wrong");
      if (longint'(init_cpb_delay) != sum / 448 + 1 || longint'(intra_init_cpb_delay) != sum / 448 + 1)
        fail($sformatf("delay %0d and %0d with the tick fraction %0d / 19, expected %0d",
                       init_cpb_delay, intra_init_cpb_delay, zr, sum / 448 + 1));
      found = 1;
    end
    if (!found) fail("no picture where the tick fraction decides the delay");
    report("rc_delay_tick_round", errors_before);
  endtask

  // A CPB_SIZE drawn from what the three bounds of both builds accept, or 0 when they
  // leave none. A low-delay draw stays within 64,000 bits of the least.
  function automatic longint draw_cpb(input seq_params_t s, input int width_mbs,
                                      input int height_mbs, input bit low_delay);
    pic_t p;
    longint picture;
    longint low;
    longint high;
    longint cpb;
    seq_params_t t;
    p = make_pic(s, width_mbs, height_mbs, 1, 0);
    picture = (longint'(s.bitrate) * longint'(s.fps_den) + longint'(s.fps_num) - 1) /
      longint'(s.fps_num);
    low = max2(3 * (16 * longint'(p.num_mbs) + 1024 + 256 * slices_x0(p, 1)),
               picture + 48 + (longint'(s.bitrate) >> 16));
    low = (low + 15) / 16;
    high = min2(DelayMax * longint'(s.bitrate) / 90000, 32'hFFFF_FFF0) / 16;
    if (low > high) return 0;
    cpb = low + longint'($urandom_range(int'(min2(high - low, low_delay ? 4000 : 6_000_000))));
    t = s;
    t.cpb_size = 32'(16 * cpb);
    if (!seq_accepted(t, width_mbs, height_mbs, 0) || !seq_accepted(t, width_mbs, height_mbs, 1))
      fail($sformatf("drawn CPB_SIZE %0d refused", 16 * cpb));
    t.cpb_size = 32'(16 * (low - 1));
    if (seq_accepted(t, width_mbs, height_mbs, 1))
      fail($sformatf("CPB_SIZE %0d below the least accepted", 16 * (low - 1)));
    return 16 * cpb;
  endfunction

  // Random accepted sequences with IDR pictures inside them: every later buffering period
  // must lie between the floor and the ceiling of dtg90
  task automatic test_hrd_delays();
    int unsigned errors_before;
    int checks_before;
    int retries;
    errors_before = errors;
    checks_before = frame_hrd.checks + intra_hrd.checks;
    retries = 0;
    for (int seq = 0; seq < 16; seq++) begin
      seq_params_t s;
      longint cpb;
      int fps_num;
      int fps_den;
      int w;
      int h;
      pic_t p;
      unique case (seq % 4)
        0: begin
          fps_num = 30000;
          fps_den = 1001;
        end
        1: begin
          fps_num = 25;
          fps_den = 1;
        end
        2: begin
          fps_num = 60000;
          fps_den = 1001;
        end
        default: begin
          fps_num = $urandom_range(65535, 1);
          fps_den = $urandom_range(100, 1);
        end
      endcase
      w = $urandom_range(12, 1);
      h = $urandom_range(9, 1);
      s = make_seq(1, 64 * $urandom_range(400_000, 100), 0, fps_num, fps_den, 0, 51, 4);
      cpb = draw_cpb(s, w, h, seq % 2);
      if (cpb == 0) begin
        seq--;
        retries++;
        if (retries > 100) break;
        continue;
      end
      s.cpb_size = 32'(cpb);
      for (int i = 0; i < 12; i++) begin
        p = make_pic(s, w, h, i == 0 || $urandom_range(2) == 0, $urandom_range(51));
        p.cmd.frame.seq_start = (i == 0);
        bits_mode = $urandom_range(1);
        run_pic(p, $urandom_range(2000));
      end
    end
    if (frame_hrd.checks + intra_hrd.checks - checks_before < 60)
      fail($sformatf("only %0d delays checked on the timeline",
                     frame_hrd.checks + intra_hrd.checks - checks_before));
    report("rc_hrd_delays", errors_before);
  endtask

  // aim on each branch: half the CPB, one picture's share and half again, half the CPB and
  // half a picture, a picture and 48 bits, and top. Small
  // pictures leave the filler to set the fullness that every later picture starts from.
  task automatic run_aim(input seq_params_t s, input int width_mbs, input int height_mbs,
                         input longint frame_aim, input longint intra_aim, input string branch);
    longint full;
    bits_mode = 5;
    force_bits = 20;
    for (int i = 0; i < 6; i++) begin
      if (i == 1 && (frame_ref.aim != frame_aim || intra_ref.aim != intra_aim))
        fail($sformatf("%s: aim %0d and %0d in the model", branch, frame_ref.aim, intra_ref.aim));
      full = frame_hrd.full_next(s);
      run_pic(make_pic(s, width_mbs, height_mbs, i == 0, 30), 300);
      if (i >= 2 && (full < frame_aim - 7 || full > frame_aim))
        fail($sformatf("%s: picture %0d starts from %0d, aim %0d", branch, i, full, frame_aim));
      full = intra_hrd.full_next(s);
      if (i >= 2 && (full < intra_aim - 7 || full > intra_aim))
        fail($sformatf("%s: intra build picture %0d starts from %0d, aim %0d", branch, i, full,
                       intra_aim));
    end
  endtask

  task automatic test_aim_branches();
    int unsigned errors_before;
    seq_params_t s;
    errors_before = errors;

    // 1 Mbit/s with a CPB of 1,000,000 bits: 1.5 x (33,333 + 27,424) is 91,136
    s = make_seq(1, 1_000_000, 1_000_000, 30, 1, 0, 51, 4);
    run_aim(s, 11, 9, 500_000, 500_000, "half the CPB");

    // 960,000 bit/s at 80x64 with 160,000 bits: 59,424 + 29,712 in the frame encoder and
    // 60,192 + 30,096 with the three row slices of the intra build, below 80,000 + 16,000
    s = make_seq(1, 960_000, 160_000, 30, 1, 0, 51, 4);
    run_aim(s, 5, 4, 89_136, 90_288, "share");

    // The same with 120,000 bits: the climb from 60,000 is held to 16,000
    s = make_seq(1, 960_000, 120_000, 30, 1, 0, 51, 4);
    run_aim(s, 5, 4, 76_000, 76_000, "half a picture");

    // 640,000 bit/s at 32x32 with 21,392 bits: 10,696 + 10,666 is below 21,333 + 48
    s = make_seq(1, 640_000, 21_392, 30, 1, 0, 51, 4);
    run_aim(s, 2, 2, 21_381, 21_381, "a picture and 48 bits");

    // 100 Mbit/s at 32x32 with the least CPB accepted, 3,334,912 bits: top is 3,333,386,
    // below 1,667,456 + 1,666,666
    s = make_seq(1, 100_000_000, 3_334_912, 30, 1, 0, 51, 4);
    run_aim(s, 2, 2, 3_333_386, 3_333_386, "top");
    report("rc_aim_branches", errors_before);
  endtask

  // A low-delay CPB with a slice limit: 80x64 (N = 20) at 1,906,752 bit/s and 30
  // pictures a second, CPB_SIZE 95,328 and SLICE_MAX 1,173, where aim is 79,443. The
  // picture bits are rounded so that the filler brings every P picture back to aim exactly,
  // and there Y = 52,962, c = 58, XS = 2 + 2 + 19 = 23, G = 19,650 and L = 19,650 - 4,912 =
  // 14,738, so the floor 63,558 >> 2 = 15,889 sets the target and t_mb = 794.
  // Every macroblock commits the frame instance's t_mb, a picture on its target, with no
  // restart and with two, and no macroblock may be forced. The intra build has XS = 0 and
  // its three row slices in res: G = 52,962 - 28,192 = 24,770 and T = L = 24,770 - 6,192 =
  // 18,578.
  task automatic test_slice_cap_low_delay();
    int unsigned errors_before;
    int forced_before;
    int restart_counts[2];
    seq_params_t s;
    longint full;
    errors_before = errors;
    forced_before = forced_seen;
    restart_counts = '{0, 2};
    s = make_seq(1, 1_906_752, 95_328, 30, 1, 0, 51, 4);
    s.slice_max_bytes = 16'd1173;
    if (!seq_accepted(s, 5, 4, 0) || !seq_accepted(s, 5, 4, 1)) fail("low-delay CPB refused");
    align_filler = 1;
    restart_mbs.delete();
    bits_mode = 5;
    force_bits = 100;
    run_pic(make_pic(s, 5, 4, 1, 30), 800);
    // The first picture from 47,664 bits: Y = 31,776, c = 34, XS = 23, G = L = -1,536, so
    // the floor fb_q >> 2 sets the target
    if (frame_ref.aim != 79_443 || intra_ref.aim != 79_443)
      fail($sformatf("aim %0d and %0d, expected 79,443", frame_ref.aim, intra_ref.aim));
    if (frame_ref.cap_xs != 23 || frame_ref.cap_g != -1_536 || frame_ref.cap != -1_536 ||
        longint'(u_dut.target_q) != 15_889)
      fail($sformatf("first picture XS %0d G %0d L %0d target %0d, expected 23, -1,536, -1,536, 15,889",
                     frame_ref.cap_xs, frame_ref.cap_g, frame_ref.cap, u_dut.target_q));
    bits_mode = 8;
    foreach (restart_counts[r]) begin
      for (int i = 0; i < 6; i++) begin
        restart_mbs.delete();
        if (restart_counts[r] == 2) begin
          restart_mbs.push_back(6);
          restart_mbs.push_back(12);
        end
        full = frame_hrd.full_next(s);
        run_pic(make_pic(s, 5, 4, 0, 30), 300);
        if (full != 79_443 || intra_hrd.full_next(s) != 79_443 || frame_ref.full != 79_443 -
            frame_ref.fb_q - ((frame_ref.acc + frame_ref.fb_r >= 30) ? 1 : 0))
          fail($sformatf("%0d restarts, picture %0d starts from %0d bits, not at aim",
                         restart_counts[r], i, full));
        if (frame_ref.cap_y != 52_962 || frame_ref.cap_c != 58 || frame_ref.cap_xs != 23 ||
            frame_ref.cap_g != 19_650 || frame_ref.cap != 14_738 || frame_ref.target != 15_889 ||
            frame_ref.mb_target != 794)
          fail($sformatf("reference Y %0d c %0d XS %0d G %0d L %0d T %0d t_mb %0d, expected 52,962 58 23 19,650 14,738 15,889 794",
                         frame_ref.cap_y, frame_ref.cap_c, frame_ref.cap_xs, frame_ref.cap_g,
                         frame_ref.cap, frame_ref.target, frame_ref.mb_target));
        if (longint'(u_dut.target_q) != 15_889 || longint'(u_dut.mb_target_q) != 794)
          fail($sformatf("%0d restarts: target %0d t_mb %0d at aim, expected 15,889 and 794",
                         restart_counts[r], u_dut.target_q, u_dut.mb_target_q));
        if (longint'(u_intra.target_q) != 18_578)
          fail($sformatf("intra build target %0d at aim, expected 18,578", u_intra.target_q));
        if (frame_ref.first_forced >= 0 || intra_ref.first_forced >= 0 || underflow ||
            intra_underflow || last_filler == 0)
          fail($sformatf("%0d restarts, picture %0d: reference forced from %0d and %0d, underflow %0d, filler %0d",
                         restart_counts[r], i, frame_ref.first_forced, intra_ref.first_forced,
                         underflow, last_filler));
      end
    end
    restart_mbs.delete();
    align_filler = 0;
    if (restarts_issued != 12) fail($sformatf("%0d restarts issued, expected 12", restarts_issued));
    if (forced_seen != forced_before)
      fail($sformatf("%0d macroblocks forced in pictures on their target", forced_seen - forced_before));
    report("rc_slice_cap_low_delay", errors_before);
  endtask

  // One sequence start with G = Y - res - 256 * XS whose target is the cap L, checked in
  // the reference and at the frame instance's target, then P pictures on their target
  task automatic run_cap_case(input seq_params_t s, input int width_mbs, input int height_mbs,
                              input longint exp_c, input longint exp_xs, input longint exp_g,
                              input longint exp_cap, input longint exp_intra_target,
                              input string name);
    bits_mode = 5;
    force_bits = 20;
    run_pic(make_pic(s, width_mbs, height_mbs, 1, 30), 500);
    $display("tb_kul_rc: %s: Y %0d c %0d XS %0d G %0d L %0d target %0d, intra build %0d", name,
             frame_ref.cap_y, frame_ref.cap_c, frame_ref.cap_xs, frame_ref.cap_g, frame_ref.cap,
             u_dut.target_q, u_intra.target_q);
    if (frame_ref.cap_c != exp_c || frame_ref.cap_xs != exp_xs || frame_ref.cap_g != exp_g ||
        frame_ref.cap != exp_cap || frame_ref.target != exp_cap)
      fail($sformatf("%s: reference c %0d XS %0d G %0d L %0d T %0d, expected %0d %0d %0d %0d",
                     name, frame_ref.cap_c, frame_ref.cap_xs, frame_ref.cap_g, frame_ref.cap,
                     frame_ref.target, exp_c, exp_xs, exp_g, exp_cap));
    if (longint'(u_dut.target_q) != exp_cap)
      fail($sformatf("%s: target %0d, expected the cap %0d", name, u_dut.target_q, exp_cap));
    if (intra_ref.cap_xs != 0 || longint'(u_intra.target_q) != exp_intra_target)
      fail($sformatf("%s: intra build XS %0d target %0d, expected 0 and %0d", name,
                     intra_ref.cap_xs, u_intra.target_q, exp_intra_target));
    bits_mode = 8;
    for (int i = 0; i < 3; i++) run_pic(make_pic(s, width_mbs, height_mbs, 0, 30), 300);
  endtask

  // The branches of XS and of the guard's early-close term with a nonzero SLICE_MAX. At
  // 20x10 (N = 200, (N - 1) / D = 24) with 300,000 bit/s and a CPB_SIZE of 270,000 the first
  // picture has Y = 90,000 and c = 197, between (N - 1) / D and N - 1 (a large picture at a
  // small fullness), and res = 27,680 with X0 = 1: SLICE_MAX 800 takes the restarts as
  // min(c, N - 1) = 197 and 799 as N - 1 = 199. The intra build's target stays T1 = 20,000,
  // below its L of 45,204. At 5x4 (N = 20, (N - 1) / D = 2) with 600,000 bit/s and a
  // CPB_SIZE of 120,000 it has Y = 40,000 (a small picture at a large fullness): c = 87
  // with SLICE_MAX 799 and 800, c = 43 with 1,173, both above N - 1 = 19, and c = 1 with
  // 65,535, below (N - 1) / D. There L = 5,016 with XS = 23 is just above the floor 5,000,
  // and the intra build has G = 11,808 and L = 8,856. Then the guard at 2,000 bits a macroblock on
  // the same 5x4: c(13) = 42 above (N - 1) / D with 1,173 forces from 13 (c(n) alone gave
  // 9), c(13) = 1 below it with 65,535 also from 13.
  task automatic test_slice_cap_branches();
    int unsigned errors_before;
    seq_params_t s;
    int above_before;
    int below_before;
    errors_before = errors;
    align_filler = 0;
    restart_mbs.delete();

    s = make_seq(1, 300_000, 270_000, 30, 1, 0, 51, 4);
    s.slice_max_bytes = 16'd800;
    run_cap_case(s, 20, 10, 197, 2 + 24 + 197, 90_000 - 27_680 - 256 * 223, 5_232 - 1_308,
                 20_000, "SLICE_MAX 800, c between (N - 1) / D and N - 1");
    s.slice_max_bytes = 16'd799;
    run_cap_case(s, 20, 10, 197, 2 + 24 + 199, 90_000 - 27_680 - 256 * 225, 4_720 - 1_180,
                 20_000, "SLICE_MAX 799, c between (N - 1) / D and N - 1");

    s = make_seq(1, 600_000, 120_000, 30, 1, 0, 51, 4);
    s.slice_max_bytes = 16'd800;
    run_cap_case(s, 5, 4, 87, 2 + 2 + 19, 40_000 - 27_424 - 256 * 23, 6_688 - 1_672,
                 11_808 - 2_952, "SLICE_MAX 800, c above N - 1");
    s.slice_max_bytes = 16'd799;
    run_cap_case(s, 5, 4, 87, 2 + 2 + 19, 40_000 - 27_424 - 256 * 23, 6_688 - 1_672,
                 11_808 - 2_952, "SLICE_MAX 799, c above N - 1");
    s.slice_max_bytes = 16'd1173;
    run_cap_case(s, 5, 4, 43, 2 + 2 + 19, 40_000 - 27_424 - 256 * 23, 6_688 - 1_672,
                 11_808 - 2_952, "SLICE_MAX 1,173, c above N - 1");
    s.slice_max_bytes = 16'd65535;
    run_cap_case(s, 5, 4, 1, 2 + 1 + 1, 40_000 - 27_424 - 256 * 4, 11_552 - 2_888,
                 11_808 - 2_952, "SLICE_MAX 65,535, c below (N - 1) / D");

    // The guard's early-close term on both sides of (N - 1) / D
    above_before = frame_ref.guard_c_above;
    below_before = frame_ref.guard_c_below;
    bits_mode = 5;
    force_bits = 2000;
    s.slice_max_bytes = 16'd1173;
    run_pic(make_pic(s, 5, 4, 1, 30), 500);
    if (frame_ref.first_forced != 13 || frame_ref.need_c != 42 ||
        frame_ref.guard_c_above != above_before + 1)
      fail($sformatf("SLICE_MAX 1,173: forced from %0d with c(n) %0d, expected 13 and 42",
                     frame_ref.first_forced, frame_ref.need_c));
    s.slice_max_bytes = 16'd65535;
    run_pic(make_pic(s, 5, 4, 1, 30), 500);
    if (frame_ref.first_forced != 13 || frame_ref.need_c != 1 ||
        frame_ref.guard_c_below != below_before + 1)
      fail($sformatf("SLICE_MAX 65,535: forced from %0d with c(n) %0d, expected 13 and 1",
                     frame_ref.first_forced, frame_ref.need_c));
    report("rc_slice_cap_branches", errors_before);
  endtask

  // SLICE_MAX 0 and the intra build, where XS = 0 and G = Y - res. At 5x4 the cap sets
  // both targets (G = 12,576 and L = 9,432, and 11,808 and 8,856 with the intra build's three
  // row slices), at 20x10 neither (L = 46,932 and 45,204 above T1 = 20,000). The guard at
  // 2,000 bits a macroblock forces from 14 in the frame encoder and from 13 in the intra
  // build.
  task automatic test_slice_cap_unchanged();
    int unsigned errors_before;
    seq_params_t s;
    errors_before = errors;
    align_filler = 0;
    restart_mbs.delete();
    s = make_seq(1, 600_000, 120_000, 30, 1, 0, 51, 4);
    run_cap_case(s, 5, 4, 0, 0, 40_000 - 27_424, 12_576 - 3_144, 11_808 - 2_952,
                 "SLICE_MAX 0 at 5x4");
    bits_mode = 5;
    force_bits = 2000;
    run_pic(make_pic(s, 5, 4, 1, 30), 500);
    if (frame_ref.first_forced != 14 || intra_ref.first_forced != 13)
      fail($sformatf("SLICE_MAX 0: forced from %0d and %0d in the intra build, expected 14 and 13",
                     frame_ref.first_forced, intra_ref.first_forced));
    s = make_seq(1, 300_000, 270_000, 30, 1, 0, 51, 4);
    bits_mode = 5;
    force_bits = 20;
    run_pic(make_pic(s, 20, 10, 1, 30), 500);
    if (frame_ref.cap_xs != 0 || frame_ref.cap_g != 62_576 || intra_ref.cap_g != 60_272 ||
        frame_ref.cap != 62_576 - 15_644 || intra_ref.cap != 60_272 - 15_068 ||
        longint'(u_dut.target_q) != 20_000 || longint'(u_intra.target_q) != 20_000)
      fail($sformatf("SLICE_MAX 0 at 20x10: caps %0d and %0d, targets %0d and %0d",
                     frame_ref.cap, intra_ref.cap, u_dut.target_q, u_intra.target_q));
    bits_mode = 8;
    for (int i = 0; i < 3; i++) run_pic(make_pic(s, 20, 10, 0, 30), 300);
    report("rc_slice_cap_unchanged", errors_before);
  endtask

  // A picture of a sequence at 176x144 (N = 99) against its cap and target, in both builds
  task automatic check_cap(input string name, input longint exp_g, input longint exp_cap,
                           input longint exp_target, input longint exp_mb_target,
                           input longint exp_intra_g, input longint exp_intra_target);
    $display("tb_kul_rc: %s: G %0d L %0d target %0d t_mb %0d, intra build G %0d target %0d",
             name, frame_ref.cap_g, frame_ref.cap, u_dut.target_q, u_dut.mb_target_q,
             intra_ref.cap_g, u_intra.target_q);
    if (frame_ref.cap_g != exp_g || frame_ref.cap != exp_cap || frame_ref.target != exp_target ||
        frame_ref.mb_target != exp_mb_target || intra_ref.cap_g != exp_intra_g ||
        intra_ref.target != exp_intra_target)
      fail($sformatf("%s: reference G %0d L %0d T %0d t_mb %0d, intra G %0d T %0d, expected %0d %0d %0d %0d, %0d %0d",
                     name, frame_ref.cap_g, frame_ref.cap, frame_ref.target, frame_ref.mb_target,
                     intra_ref.cap_g, intra_ref.target, exp_g, exp_cap, exp_target, exp_mb_target,
                     exp_intra_g, exp_intra_target));
    if (longint'(u_dut.target_q) != exp_target || longint'(u_dut.mb_target_q) != exp_mb_target)
      fail($sformatf("%s: target %0d t_mb %0d, expected %0d and %0d", name, u_dut.target_q,
                     u_dut.mb_target_q, exp_target, exp_mb_target));
    if (longint'(u_intra.target_q) != exp_intra_target)
      fail($sformatf("%s: intra build target %0d, expected %0d", name, u_intra.target_q,
                     exp_intra_target));
  endtask

  // A sequence start and two P pictures at aim of the 176x144 settings of rc_cap_margin
  // with a nonzero SLICE_MAX, where G = 58,372 - 256 * XS
  task automatic run_slice_cap(input seq_params_t s, input logic [15:0] slice_max,
                               input longint exp_c, input longint exp_xs, input longint exp_cap,
                               input longint exp_target, input longint exp_mb_target);
    string name;
    name = $sformatf("SLICE_MAX %0d at aim", slice_max);
    s.slice_max_bytes = slice_max;
    bits_mode = 5;
    run_pic(make_pic(s, 11, 9, 1, 30), 800);
    bits_mode = 7;
    for (int i = 0; i < 2; i++) begin
      run_pic(make_pic(s, 11, 9, 0, 30), 300);
      if (frame_ref.cap_c != exp_c || frame_ref.cap_xs != exp_xs)
        fail($sformatf("%s: c %0d XS %0d, expected %0d and %0d", name, frame_ref.cap_c,
                       frame_ref.cap_xs, exp_c, exp_xs));
      check_cap(name, 58_372 - 256 * exp_xs, exp_cap, exp_target, exp_mb_target, 56_324, 42_243);
    end
  endtask

  // The cap L = G - (max(G, 0) >> 2) at 176x144 and 30 pictures a second. At 3,088,768
  // bit/s and a CPB_SIZE of 154,432 (fb_q 102,958, recip 169,467) aim is 128,695, and a P
  // picture that starts there has Y = 85,796, G = 85,796 - 27,424 = 58,372 and T = L =
  // 58,372 - 14,593 = 43,779 with t_mb 442. The intra build's eight row slices give
  // res = 29,472, G = 56,324 and T = L = 42,243 (t_mb 426). T1 = 102,958 lies above G here
  // at every fullness, so T1 between L and G needs 900,000 bit/s and a CPB_SIZE of
  // 180,000, where aim is half the CPB and the pictures at aim have T1 = 30,000, G = 32,576
  // and L = 24,432 (G = 30,528 and L = 22,896 in the intra build).
  task automatic test_cap_margin();
    int unsigned errors_before;
    int forced_before;
    seq_params_t s;
    longint full;
    errors_before = errors;
    restart_mbs.delete();
    s = make_seq(1, 3_088_768, 154_432, 30, 1, 0, 51, 4);
    if (!seq_accepted(s, 11, 9, 0) || !seq_accepted(s, 11, 9, 1)) fail("sequence refused");

    // The first picture from 77,216 bits: G = 51,477 - 27,424 = 24,053 and L = 18,040 are
    // below the floor 25,739 (t_mb 259), and the intra build's G is 22,005
    align_filler = 1;
    bits_mode = 5;
    force_bits = 100;
    run_pic(make_pic(s, 11, 9, 1, 30), 800);
    if (frame_ref.aim != 128_695 || intra_ref.aim != 128_695)
      fail($sformatf("aim %0d and %0d, expected 128,695", frame_ref.aim, intra_ref.aim));
    check_cap("sequence start", 24_053, 24_053 - 6_013, 25_739, 259, 22_005, 25_739);

    // P pictures on their target at aim
    forced_before = forced_seen;
    bits_mode = 7;
    for (int i = 0; i < 3; i++) begin
      full = frame_hrd.full_next(s);
      run_pic(make_pic(s, 11, 9, 0, 30), 300);
      if (full != 128_695 || intra_hrd.full_next(s) != 128_695)
        fail($sformatf("P picture %0d starts from %0d bits, not at aim", i, full));
      check_cap("P picture at aim", 58_372, 58_372 - 14_593, 43_779, 442, 56_324, 42_243);
    end

    // 600 bits a macroblock, 59,700 bits in all, is a third above the target, and its
    // 91 macroblocks before the last D commit 54,600 bits, not above either G
    bits_mode = 5;
    force_bits = 600;
    run_pic(make_pic(s, 11, 9, 0, 30), 300);
    check_cap("P picture a third above its target", 58_372, 43_779, 43_779, 442, 56_324, 42_243);
    if (frame_ref.first_forced >= 0 || intra_ref.first_forced >= 0 || forced_seen != forced_before)
      fail($sformatf("pictures at aim forced from %0d and %0d, %0d macroblocks forced",
                     frame_ref.first_forced, intra_ref.first_forced, forced_seen - forced_before));

    // A picture of 200,000 bits underflows, and with the carry of the bit fraction the next
    // starts from 128,695 - 200,000 + 102,959 = 31,654 bits: Y = 21,102 and G = L = -6,322
    // (-8,370 in the intra build), so the target is the floor, 25,739
    force_bits = 100;
    run_pic(make_pic(s, 11, 9, 0, 30), 200_000 - 99 * 100);
    if (!underflow || !intra_underflow) fail("no underflow after 200,000 bits");
    full = frame_hrd.full_next(s);
    run_pic(make_pic(s, 11, 9, 0, 30), 300);
    if (full != 31_654) fail($sformatf("picture after the underflow from %0d bits, not 31,654", full));
    check_cap("G below 0", -6_322, -6_322, 25_739, 259, -8_370, 25_739);

    // SLICE_MAX 65,535 at aim: c = (9 x 85,796) >> 18 = 2, XS = 2 + 2 + 2 = 6, G = 56,836
    // and T = L = 42,627 (t_mb 430). SLICE_MAX 1,500: c = 94, XS = 2 + 12 + 94 = 108,
    // G = 30,724 and L = 23,043, below the floor 25,739. The intra build ignores SLICE_MAX.
    run_slice_cap(s, 16'd65535, 2, 6, 56_836 - 14_209, 42_627, 430);
    run_slice_cap(s, 16'd1500, 94, 108, 30_724 - 7_681, 25_739, 259);

    // T1 between L and G. The sequence start at aim has T1 = 60,000, above G.
    s = make_seq(1, 900_000, 180_000, 30, 1, 0, 51, 4);
    if (!seq_accepted(s, 11, 9, 0) || !seq_accepted(s, 11, 9, 1)) fail("sequence refused");
    bits_mode = 5;
    run_pic(make_pic(s, 11, 9, 1, 30), 800);
    if (frame_ref.aim != 90_000 || intra_ref.aim != 90_000)
      fail($sformatf("aim %0d and %0d, expected 90,000", frame_ref.aim, intra_ref.aim));
    check_cap("sequence start at aim", 32_576, 32_576 - 8_144, 24_432, 246, 30_528, 30_528 - 7_632);
    bits_mode = 7;
    for (int i = 0; i < 3; i++) begin
      full = frame_hrd.full_next(s);
      run_pic(make_pic(s, 11, 9, 0, 30), 300);
      if (full != 90_000) fail($sformatf("P picture %0d starts from %0d bits, not at aim", i, full));
      check_cap("T1 between L and G", 32_576, 24_432, 24_432, 246, 30_528, 22_896);
    end
    align_filler = 0;
    report("rc_cap_margin", errors_before);
  endtask

  initial begin
    errors = 0;
    errors_shown = 0;
    frame_ref = new(0);
    intra_ref = new(1);
    frame_hrd = new();
    intra_hrd = new();
    frame_model_hrd = new();
    intra_model_hrd = new();
    intra_forced_seen = 0;
    forced_seen = 0;
    c_model_checks = 0;
    qp_apart_checks = 0;
    cycle = 0;
    pic = '0;
    pic_start = 1'b0;
    stop = 1'b0;
    qp_req_valid = 1'b0;
    qp_req = '0;
    commit_valid = 1'b0;
    commit = '0;
    pic_bits_valid = 1'b0;
    pic_bits = '0;
    commit_pct = 60;
    max_jump = 0;
    align_filler = 0;
    restart_mbs.delete();
    restarts_issued = 0;
    void'($urandom(32'h6b75_6c72));

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_remainder();
    test_qp_jump();
    test_rc_off();
    test_underflow_filler();
    test_small_pictures();
    test_restart();
    test_extreme_rates();
    test_reset_mid_picture();
    test_force_start();
    test_idr_in_sequence();
    test_slice_bound();
    test_budget_forcing();
    test_force_restart(0, 120_000, 20);

    // The restart below 20 adds a slice, which moves the bound to 19 in the second pass.
    // With 640 and 1,500 the early-close term is (N - 1) / D = 4 (c(n) is 87 and 43), with
    // 65,535 it is c(n) = 1.
    test_force_restart(640, 124_224, 20);
    test_force_restart(1500, 124_224, 20);
    test_force_restart(65535, 121_920, 20);
    commit_pct = 20;
    test_random_sequences();
    test_small_filler();
    test_filler_fit();
    test_stop_in_setup();
    test_low_delay_cpb();
    test_delay_remainder();
    test_delay_tick_round();
    test_aim_branches();
    test_hrd_delays();
    test_slice_cap_low_delay();
    test_slice_cap_branches();
    test_slice_cap_unchanged();
    test_cap_margin();

    $display("%0d values cross-checked against the C model", c_model_checks);
    $display("%0d delays of the instances checked on the HRD timeline",
             frame_hrd.checks + intra_hrd.checks);
    $display("%0d model delays checked on the HRD timeline",
             frame_model_hrd.checks + intra_model_hrd.checks);
    if (frame_model_hrd.checks == 0) fail("no model delay checked on the HRD timeline");
    if (c_model_checks == 0) fail("no cross-check against the C model ran");
    $display("%0d pictures with an average QP apart from the picture QP", qp_apart_checks);
    if (qp_apart_checks == 0) fail("no picture had an average QP apart from its picture QP");
    if (errors != 0) begin
      $fatal(1, "tb_kul_rc: %0d errors", errors);
    end
    $finish;
  end

endmodule
