// Unit testbench of kul_dbf against the reference model's macroblock deblocking
`include "kul_dpi.svh"

module tb_kul_dbf;
  import kul_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int MaxW = 6;
  localparam int MaxH = 5;
  localparam longint ReconBase = 64'h10_0000;

  logic clk;
  logic rst_n;
  pic_t pic;
  logic pic_start;
  logic in_valid;
  logic in_ready;
  mb_rec_t in_rec;
  mb_beat_t in_beat;
  logic commit_valid;
  commit_t commit;
  dma_wr_req_t dma_req;
  dma_wr_rsp_t dma_rsp;
  logic pic_done;
  epoch_t epoch = '0;
  bit restart_early = 1'b0;

  kul_dbf #(
    .Cfg(EncCfg)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .pic_i         (pic),
    .pic_start_i   (pic_start),
    .epoch_i       (epoch),
    .in_valid_i    (in_valid),
    .in_ready_o    (in_ready),
    .in_rec_i      (in_rec),
    .in_beat_i     (in_beat),
    .commit_valid_i(commit_valid),
    .commit_i      (commit),
    .dma_req_o     (dma_req),
    .dma_rsp_i     (dma_rsp),
    .pic_done_o    (pic_done)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int n_done, n_pop, n_start;
  always @(posedge clk) begin
    if (dut.core_done) n_done++;
    if (dut.pop) n_pop++;
    if (dut.start_valid && dut.start_ready) n_start++;
  end

  // The stop tests of kul_dbf run beside these, on their own instance
  tb_kul_dbf_stop #(
    .Embedded(1'b1)
  ) u_stop ();

  // Watchdog of our own tests, which end before the stop tests may
  bit own_done;

  initial begin
    #4000000;
    if (own_done) begin
      wait (0);
    end
    $display("watchdog: queue %0d head %0d commits %0d core %0d wb idle %0d beats %0d", dut.count_q,
             dut.head.addr, dut.commit_count_q, dut.u_core.state_q, dut.wb_idle, dut.u_wb.count_q);
    $display("  starts %0d dones %0d pops %0d last %0d", n_start, n_done, n_pop,
             dut.core_done_addr);
    $display("  filtered %0d active %0d done %0d", dut.all_filtered_q, dut.pic_active_q, pic_done);
    $display("TEST watchdog FAIL");
    $fatal(1, "watchdog expired");
  end

  // Picture under test
  int width;
  int height;
  int errors;
  byte unsigned src_luma[MaxH*16][MaxW*16];
  byte unsigned src_chroma[2][MaxH*8][MaxW*8];
  byte unsigned exp_luma[MaxH*16][MaxW*16];
  byte unsigned exp_chroma[2][MaxH*8][MaxW*8];
  mb_rec_t recs[MaxH*MaxW];

  // Knobs of the traffic
  int cmd_ready_pct;
  int data_ready_pct;
  int resp_delay_max;
  int in_gap_pct;
  int commit_lag_max;

  // Memory model
  byte unsigned mem[longint];
  int writes[longint];
  int bad_writes;

  // DMA write responder: commands, then their beats, then delayed in-order responses
  typedef struct {
    longint addr;
    int len;
  } wcmd_t;

  wcmd_t cmd_fifo[$];
  longint resp_due[$];
  int beat_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rsp <= '0;
      cmd_fifo.delete();
      resp_due.delete();
      beat_index <= 0;
    end else begin
      dma_rsp.cmd_ready  <= ($urandom_range(99) < cmd_ready_pct);
      dma_rsp.data_ready <= ($urandom_range(99) < data_ready_pct);
      if (dma_req.cmd_valid && dma_rsp.cmd_ready) begin
        cmd_fifo.push_back('{addr: longint'(dma_req.cmd.addr), len: int'(dma_req.cmd.len)});
      end
      if (dma_req.data_valid && dma_rsp.data_ready) begin
        if (cmd_fifo.size() == 0) begin
          $display("ERROR beat without a command");
          bad_writes++;
        end else begin
          longint a;
          a = cmd_fifo[0].addr + 16 * beat_index;
          for (int i = 0; i < 16; i++) mem[a+i] = dma_req.data[8*i+:8];
          if (writes.exists(a)) writes[a]++;
          else writes[a] = 1;
          if (dma_req.data_last != (beat_index == cmd_fifo[0].len)) begin
            $display("ERROR last flag wrong at beat %0d of %0d", beat_index, cmd_fifo[0].len);
            bad_writes++;
          end
          if (beat_index == cmd_fifo[0].len) begin
            void'(cmd_fifo.pop_front());
            beat_index <= 0;
            resp_due.push_back(cycle + $urandom_range(resp_delay_max));
          end else begin
            beat_index <= beat_index + 1;
          end
        end
      end
      if (resp_due.size() != 0 && resp_due[0] <= cycle) begin
        void'(resp_due.pop_front());
        dma_rsp.resp_valid <= 1'b1;
      end else begin
        dma_rsp.resp_valid <= 1'b0;
      end
    end
  end

  // Content and records
  function automatic int clip255(int v);
    return v < 0 ? 0 : v > 255 ? 255 : v;
  endfunction

  // Chroma columns q0, q1, p1, p0 around every chroma edge. From luma QP 44 the chroma QP
  // is at least 37, where beta is 11 or more, and the normal filter takes p0 to 1 - 2, so
  // Clip1 must give 0.
  int dark_chroma[4] = '{0, 10, 1, 1};

  task automatic make_content(int style);
    int base;
    base = $urandom_range(40, 200);
    for (int y = 0; y < height * 16; y++) begin
      for (int x = 0; x < width * 16; x++) begin
        int v;
        case (style)
          0: v = $urandom_range(255);
          1: v = base + (x / 4) % 3 * 3 + (y / 4) % 2 * 4 + $urandom_range(2);
          default: v = base + ((x / 4 + y / 4) % 2) * 2 + ((x + y) / 8) % 5 + $urandom_range(1);
        endcase
        src_luma[y][x] = byte'(clip255(v));
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int y = 0; y < height * 8; y++) begin
        for (int x = 0; x < width * 8; x++) begin
          int v;
          v = (style == 0) ? $urandom_range(255) :
              (style == 3) ? dark_chroma[x%4] :
              base - 20 + c * 30 + (x / 4) % 2 * 3 + (y / 4) % 2 * 2 + $urandom_range(2);
          src_chroma[c][y][x] = byte'(clip255(v));
        end
      end
    end
  endtask

  // kind: 0 any, 1 intra only, 2 inter only, 3 inter with the 8x8 transform
  task automatic make_records(int kind, int qp_lo, int qp_hi);
    for (int n = 0; n < width * height; n++) begin
      mb_rec_t r;
      int t;
      r = '0;
      r.token.addr = mb_addr_t'(n);
      r.token.x = mb_x_t'(n % width);
      r.token.y = mb_y_t'(n / width);
      case (kind)
        1: t = $urandom_range(5, 8);
        2, 3: t = $urandom_range(0, 4);
        default: t = $urandom_range(0, 8);
      endcase
      r.mb_type = mb_type_e'(t);
      r.transform_8x8 = (t == 6) || ((t >= 1 && t <= 4) && (kind == 3 || $urandom_range(1)));
      r.qp_dbf = qp_t'($urandom_range(qp_lo, qp_hi));
      if (t == 8) r.qp_dbf = '0;
      for (int b = 0; b < 16; b++) begin
        r.luma_tc[b] = ($urandom_range(3) == 0) ? 5'($urandom_range(1, 16)) : '0;
      end
      if (t == 0) r.luma_tc = '0;
      // One vector per quadrant, repeated as the partition shape requires
      for (int k = 0; k < 4; k++) begin
        r.mv[k].x = mv_comp_t'($signed($urandom_range(12)) - 6);
        r.mv[k].y = mv_comp_t'($signed($urandom_range(12)) - 6);
      end
      case (r.mb_type)
        MbP16x8: r.mv = {r.mv[2], r.mv[2], r.mv[0], r.mv[0]};
        MbP8x16: r.mv = {r.mv[1], r.mv[0], r.mv[1], r.mv[0]};
        MbP8x8:  ;
        default: r.mv = {4{r.mv[0]}};
      endcase
      recs[n] = r;
    end
  endtask

  // Reference model record: intra, t8, qp, raster nonzero mask, quadrant vectors
  function automatic void model_rec(input mb_rec_t r, output int rec[12]);
    rec[0] = (r.mb_type inside {MbI4x4, MbI8x8, MbI16x16, MbIPcm}) ? 1 : 0;
    rec[1] = r.transform_8x8 ? 1 : 0;
    rec[2] = int'(r.qp_dbf);
    rec[3] = 0;
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) begin
        int blk;
        blk = 8 * (by / 2) + 4 * (bx / 2) + 2 * (by % 2) + (bx % 2);
        if (r.luma_tc[blk] != 0) rec[3] |= 1 << (4 * by + bx);
      end
    end
    for (int q = 0; q < 4; q++) begin
      rec[4+2*q] = int'(r.mv[q].x);
      rec[5+2*q] = int'(r.mv[q].y);
    end
  endfunction

  // Expected picture: the model filters each macroblock in raster order
  task automatic build_expected();
    exp_luma   = src_luma;
    exp_chroma = src_chroma;
    for (int n = 0; n < width * height; n++) begin
      int mx, my;
      int area[600];
      int area_out[600];
      int rc[12], rl[12], ru[12];
      int params[6];
      mx = n % width;
      my = n / width;
      for (int r = -4; r < 16; r++) begin
        for (int c = -4; c < 16; c++) begin
          int y, x;
          y = 16 * my + r;
          x = 16 * mx + c;
          area[(r+4)*20+(c+4)] = (y >= 0 && x >= 0) ? int'(exp_luma[y][x]) : 0;
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int r = -2; r < 8; r++) begin
          for (int c = -2; c < 8; c++) begin
            int y, x;
            y = 8 * my + r;
            x = 8 * mx + c;
            area[400+100*p+(r+2)*10+(c+2)] = (y >= 0 && x >= 0) ? int'(exp_chroma[p][y][x]) : 0;
          end
        end
      end
      model_rec(recs[n], rc);
      if (mx > 0) model_rec(recs[n-1], rl);
      else rl = '{default: 0};
      if (my > 0) model_rec(recs[n-width], ru);
      else ru = '{default: 0};
      params[0] = (mx > 0);
      params[1] = (my > 0);
      params[2] = int'(pic.cmd.seq.deblock_disable);
      params[3] = int'(pic.cmd.seq.alpha_offset_div2);
      params[4] = int'(pic.cmd.seq.beta_offset_div2);
      params[5] = int'(pic.cmd.seq.chroma_qp_offset);
      kul_deblock_mb(area, rc, rl, ru, params, area_out);
      for (int r = -4; r < 16; r++) begin
        for (int c = -4; c < 16; c++) begin
          int y, x;
          y = 16 * my + r;
          x = 16 * mx + c;
          if (y >= 0 && x >= 0) exp_luma[y][x] = byte'(area_out[(r+4)*20+(c+4)]);
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int r = -2; r < 8; r++) begin
          for (int c = -2; c < 8; c++) begin
            int y, x;
            y = 8 * my + r;
            x = 8 * mx + c;
            if (y >= 0 && x >= 0) exp_chroma[p][y][x] = byte'(area_out[400+100*p+(r+2)*10+(c+2)]);
          end
        end
      end
    end
  endtask

  // Input driver
  task automatic send_mb(int n, epoch_t epoch, bit alt);
    mb_rec_t r;
    r = recs[n];
    r.token.epoch = epoch;
    for (int b = 0; b < 24; b++) begin
      mb_beat_t beat;
      beat = '0;
      for (int i = 0; i < 16; i++) begin
        byte unsigned v;
        if (b < 16) v = src_luma[16*(n/width)+b][16*(n%width)+i];
        else v = src_chroma[i%2][8*(n/width)+b-16][8*(n%width)+i/2];
        if (alt) v = v ^ 8'h5A;
        beat.data[8*i+:8] = v;
      end
      beat.last = (b == 23);
      @(negedge clk);
      while ($urandom_range(
          99
      ) < in_gap_pct) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_rec   = r;
      in_beat  = beat;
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

  // Commit thread
  typedef struct {
    int addr;
    int epoch;
  } cmt_t;
  cmt_t commit_q[$];

  initial begin
    commit_valid = 1'b0;
    commit = '0;
    forever begin
      @(negedge clk);
      if (commit_q.size() != 0 && $urandom_range(commit_lag_max) == 0) begin
        cmt_t c;
        c = commit_q.pop_front();
        commit_valid = 1'b1;
        commit.addr = mb_addr_t'(c.addr);
        commit.epoch = epoch_t'(c.epoch);
        commit.bits = 16'd100;
      end else begin
        commit_valid = 1'b0;
      end
    end
  end

  task automatic start_picture(int w, int h, bit dis, int a_off, int b_off, int c_off);
    width = w;
    height = h;
    pic = '0;
    pic.width_mbs = 9'(w);
    pic.height_mbs = 9'(h);
    pic.num_mbs = 16'(w * h);
    pic.cmd.seq.deblock_disable = dis;
    pic.cmd.seq.alpha_offset_div2 = 4'(a_off);
    pic.cmd.seq.beta_offset_div2 = 4'(b_off);
    pic.cmd.seq.chroma_qp_offset = 5'(c_off);
    pic.cmd.frame.recon_base = addr_t'(ReconBase);
    mem.delete();
    writes.delete();
    bad_writes = 0;
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
  endtask

  // Compare every beat of the reconstruction with the expected picture
  task automatic check_memory(string name, longint cycles);
    int mism;
    int missing;
    int extra;
    int changed;
    longint chroma_base;
    mism = 0;
    missing = 0;
    extra = 0;
    chroma_base = ReconBase + 256 * width * height;
    for (int x = 0; x < width; x++) begin
      for (int y = 0; y < height; y++) begin
        for (int r = 0; r < 24; r++) begin
          longint a;
          a = (r < 16) ? ReconBase + (x * height + y) * 256 + 16 * r :
              chroma_base + (x * height + y) * 128 + 16 * (r - 16);
          if (!writes.exists(a)) begin
            missing++;
            continue;
          end
          if (writes[a] != 1) extra++;
          writes.delete(a);
          for (int i = 0; i < 16; i++) begin
            byte unsigned e;
            e = (r < 16) ? exp_luma[16*y+r][16*x+i] : exp_chroma[i%2][8*y+r-16][8*x+i/2];
            if (mem[a+i] != e) begin
              if (mism < 8) begin
                $display("  mismatch mb (%0d,%0d) row %0d byte %0d: got %0d expected %0d", x, y, r,
                         i, mem[a+i], e);
              end
              mism++;
            end
          end
        end
      end
    end
    extra += writes.size();
    changed = 0;
    for (int y = 0; y < height * 16; y++) begin
      for (int x = 0; x < width * 16; x++) changed += (exp_luma[y][x] != src_luma[y][x]);
    end
    for (int c = 0; c < 2; c++) begin
      for (int y = 0; y < height * 8; y++) begin
        for (int x = 0; x < width * 8; x++) changed += (exp_chroma[c][y][x] != src_chroma[c][y][x]);
      end
    end
    if (mism == 0 && missing == 0 && extra == 0 && bad_writes == 0) begin
      $display("TEST %s PASS (%0d samples changed by the filter, %0d cycles, %0d per macroblock)",
               name, changed, cycles, cycles / (width * height));
    end else begin
      $display("TEST %s FAIL (%0d mismatching bytes, %0d beats missing, %0d extra, %0d bad)", name,
               mism, missing, extra, bad_writes);
      errors++;
    end
  endtask

  // One picture: send every macroblock with commits, wait for pic_done, check
  task automatic run_picture(string name, int w, int h, bit dis, int a_off, int b_off, int c_off,
                             int style, int kind, int qp_lo, int qp_hi, int restart_at);
    longint t0;
    start_picture(w, h, dis, a_off, b_off, c_off);
    make_content(style);
    make_records(kind, qp_lo, qp_hi);
    build_expected();
    t0 = cycle;
    epoch = 3'd0;
    for (int n = 0; n < w * h; n++) begin
      if (n == restart_at) begin
        // Stale copies of the next few macroblocks are sent and never committed. The restart
        // reaches the unit after them (slot replacement) or before them (drop at the input).
        if (restart_early) epoch = 3'd1;
        for (int k = n; k < n + 3 && k < w * h; k++) send_mb(k, 3'd0, 1'b1);
        epoch = 3'd1;
        if ($urandom_range(1)) commit_q.push_back('{addr: n, epoch: 1});
        else begin
          send_mb(n, 3'd1, 1'b0);
          commit_q.push_back('{addr: n, epoch: 1});
          continue;
        end
        send_mb(n, 3'd1, 1'b0);
        continue;
      end
      if (restart_at >= 0 && n > restart_at) begin
        commit_q.push_back('{addr: n, epoch: 1});
        send_mb(n, 3'd1, 1'b0);
      end else begin
        commit_q.push_back('{addr: n, epoch: 0});
        send_mb(n, 3'd0, 1'b0);
      end
    end
    while (!pic_done) @(posedge clk);
    if (cmd_fifo.size() != 0 || resp_due.size() != 0) begin
      $display("ERROR pic_done with writes outstanding");
      bad_writes++;
    end
    check_memory(name, cycle - t0);
  endtask

  // Reset in the middle of a picture, with writes and commits still in flight
  task automatic reset_mid_picture(int w, int h, int count);
    start_picture(w, h, 0, 0, 0, 0);
    make_content(1);
    make_records(0, 26, 40);
    for (int n = 0; n < count; n++) begin
      commit_q.push_back('{addr: n, epoch: 0});
      send_mb(n, 3'd0, 1'b0);
    end
    repeat ($urandom_range(5, 60)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    commit_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    pic_start = 1'b0;
    in_valid = 1'b0;
    in_rec = '0;
    in_beat = '0;
    pic = '0;
    cmd_ready_pct = 100;
    data_ready_pct = 100;
    resp_delay_max = 4;
    in_gap_pct = 0;
    commit_lag_max = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // Throughput with no backpressure
    run_picture("dbf_throughput", 6, 5, 0, 0, 0, 0, 1, 0, 28, 40, -1);

    cmd_ready_pct = 70;
    data_ready_pct = 60;
    resp_delay_max = 60;
    in_gap_pct = 20;
    commit_lag_max = 30;
    run_picture("dbf_random_mixed", 5, 4, 0, 0, 0, 0, 1, 0, 20, 51, -1);
    run_picture("dbf_intra_strong", 4, 3, 0, 0, 0, 0, 2, 1, 24, 51, -1);
    run_picture("dbf_inter_4x4_mv", 4, 3, 0, 0, 0, 0, 2, 2, 24, 51, -1);
    run_picture("dbf_inter_8x8", 4, 3, 0, 0, 0, 0, 1, 3, 24, 51, -1);
    run_picture("dbf_offsets_pos", 3, 3, 0, 6, 6, 12, 1, 0, 10, 45, -1);
    run_picture("dbf_offsets_neg", 3, 3, 0, -6, -5, -12, 1, 0, 20, 51, -1);
    run_picture("dbf_disable", 3, 2, 1, 0, 0, 0, 1, 0, 30, 51, -1);
    run_picture("dbf_noise", 3, 2, 0, 3, 3, 0, 0, 0, 40, 51, -1);
    run_picture("dbf_one_column", 1, 4, 0, 0, 0, 0, 1, 0, 26, 45, -1);
    run_picture("dbf_one_row", 5, 1, 0, 0, 0, 0, 1, 0, 26, 45, -1);
    run_picture("dbf_single_mb", 1, 1, 0, 0, 0, 0, 2, 1, 30, 45, -1);
    run_picture("dbf_restart", 5, 3, 0, 0, 0, 0, 1, 0, 26, 45, 7);
    restart_early = 1'b1;
    run_picture("dbf_restart_early", 5, 3, 0, 0, 0, 0, 1, 0, 26, 45, 6);
    restart_early = 1'b0;
    reset_mid_picture(4, 3, 7);
    run_picture("dbf_after_reset", 4, 3, 0, 0, 0, 0, 1, 0, 26, 45, -1);
    commit_lag_max = 200;
    run_picture("dbf_slow_commits", 4, 3, 0, 0, 0, 0, 1, 0, 26, 45, -1);
    run_picture("dbf_chroma_clip_low", 4, 3, 0, 0, 0, 0, 3, 2, 44, 51, -1);

    own_done = 1'b1;
    wait (u_stop.finished);
    if (errors == 0 && u_stop.failures == 0) $finish;
    else $fatal(1, "%0d tests failed, %0d stop test failures", errors, u_stop.failures);
  end

endmodule
