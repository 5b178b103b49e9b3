// kul_fetch against a source memory model: picture sizes, row counts, restarts, aborts, stops
module tb_kul_fetch;
  import kul_pkg::*;

  localparam cfg_t Cfg = EncCfg;
  localparam int unsigned WatchdogCycles = 3_000_000;

  typedef enum int {
    CameraNewer,
    CameraGrowing,
    CameraOlderFirst,
    CameraStuck
  } camera_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  pic_t pic;
  logic pic_start;
  logic stopped;
  logic issue_valid;
  logic issue_ready;
  mb_token_t issue;
  logic [11:0] src_rows;
  logic [3:0] src_tag;
  dma_rd_req_t dma_req;
  dma_rd_rsp_t dma_rsp;
  logic out_valid;
  logic out_ready;
  mb_token_t out_token;
  mb_beat_t out_beat;
  logic src_stall;

  always #5 clk = !clk;

  kul_fetch #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .stopped_i    (stopped),
    .issue_valid_i(issue_valid),
    .issue_ready_o(issue_ready),
    .issue_i      (issue),
    .src_rows_i   (src_rows),
    .src_tag_i    (src_tag),
    .dma_req_o    (dma_req),
    .dma_rsp_i    (dma_rsp),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready),
    .out_token_o  (out_token),
    .out_beat_o   (out_beat),
    .src_stall_o  (src_stall)
  );

  // Picture under test and the one before it
  int unsigned width;
  int unsigned height;
  int unsigned pitch_luma;
  int unsigned pitch_chroma;
  addr_t luma_base;
  addr_t chroma_base;
  logic [3:0] tag;
  byte unsigned luma [];
  byte unsigned chroma [];
  int unsigned prev_width;
  int unsigned prev_height;
  int unsigned prev_pitch_luma;
  int unsigned prev_pitch_chroma;
  addr_t prev_luma_base;
  addr_t prev_chroma_base;
  bit prev_valid = 1'b0;

  // Knobs
  int unsigned out_ready_percent = 70;
  int unsigned issue_percent = 60;
  int unsigned restart_percent = 0;
  camera_e camera = CameraGrowing;
  int unsigned row_period = 40;

  int unsigned failures = 0;
  longint unsigned cycle = 0;
  longint unsigned pic_start_cycle = 0;

  task automatic fail(string message);
    failures++;
    if (failures < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // Rows of the current picture in memory, by the tag rule
  function automatic int unsigned rows_available();
    logic [3:0] distance = src_tag - tag;
    if (distance == 0) return int'(src_rows);
    if (distance < 8) return height;
    return 0;
  endfunction

  // A command must stay inside one row of one plane, within the rows available
  function automatic bit command_legal(addr_t addr, int unsigned bytes, int unsigned w,
                                       int unsigned h, int unsigned pl, int unsigned pc,
                                       addr_t lb, addr_t cb, int unsigned available);
    longint unsigned offset;
    int unsigned row;
    int unsigned column;
    if (addr >= lb && addr < lb + addr_t'(h * pl)) begin
      offset = longint'(addr - lb);
      row = int'(offset / pl);
      column = int'(offset % pl);
      return (column + bytes <= pl) && (row < h) && (row < available);
    end
    if (addr >= cb && addr < cb + addr_t'(h / 2 * pc)) begin
      offset = longint'(addr - cb);
      row = int'(offset / pc);
      column = int'(offset % pc);
      return (column + bytes <= pc) && (row < h / 2) && (2 * row + 1 < available);
    end
    return 1'b0;
  endfunction

  // Source memory, and every command checked against the rows available
  longint unsigned commands = 0;

  kul_tb_rd_memory u_memory (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (dma_req),
    .rsp_o (dma_rsp)
  );

  always @(posedge clk or negedge rst_n) begin
    if (rst_n) begin
      cycle++;
      if (dma_req.cmd_valid && dma_rsp.cmd_ready) begin
        automatic int unsigned bytes = 16 * (int'(dma_req.cmd.len) + 1);
        automatic bit legal = command_legal(dma_req.cmd.addr, bytes, width, height, pitch_luma,
                                            pitch_chroma, luma_base, chroma_base,
                                            rows_available());
        if (!legal && prev_valid && cycle < pic_start_cycle + 8) begin
          legal = command_legal(dma_req.cmd.addr, bytes, prev_width, prev_height,
                                prev_pitch_luma, prev_pitch_chroma, prev_luma_base,
                                prev_chroma_base, prev_height);
        end
        if (!legal) begin
          fail($sformatf("read at %h of %0d bytes outside the rows available (%0d)",
                         dma_req.cmd.addr, bytes, rows_available()));
        end
        if (dma_req.cmd.addr[3:0] != 0) fail("unaligned read");
        commands++;
      end
    end
  end

  // Source rows arriving from the camera, which moves to a picture before it is encoded
  int unsigned camera_cycles = 0;
  logic [3:0] camera_tag = '0;

  always @(posedge clk) begin
    camera_cycles++;
    case (camera)
      CameraNewer: begin
        src_tag <= camera_tag + 4'd3;
        src_rows <= 12'($urandom);
      end
      CameraStuck: begin
        src_tag  <= camera_tag;
        src_rows <= '0;
      end
      CameraOlderFirst: begin
        src_tag <= camera_tag - 4'd3;
        src_rows <= 12'hFFF;
        if (camera_cycles > 3000) begin
          camera = CameraGrowing;
          src_rows <= '0;
        end
      end
      default: begin
        src_tag <= camera_tag;
        if (camera_cycles % row_period == 0 && int'(src_rows) < height) begin
          src_rows <= src_rows + 12'(1 + $urandom % 3);
        end
      end
    endcase
  end

  // Expected beats, computed from the picture
  function automatic byte unsigned luma_at(int x, int y);
    int index;
    if (x < 0) x = 0;
    if (y < 0) y = 0;
    if (x > int'(width) - 1) x = int'(width) - 1;
    if (y > int'(height) - 1) y = int'(height) - 1;
    index = y * int'(pitch_luma) + x;
    return luma[index];
  endfunction

  function automatic logic [15:0] chroma_at(int x, int y);
    int index;
    if (x < 0) x = 0;
    if (y < 0) y = 0;
    if (x > int'(width / 2) - 1) x = int'(width / 2) - 1;
    if (y > int'(height / 2) - 1) y = int'(height / 2) - 1;
    index = y * int'(pitch_chroma) + 2 * x;
    return {chroma[index+1], chroma[index]};
  endfunction

  function automatic beat_t expected_beat(mb_token_t token, int unsigned index);
    beat_t beat = '0;
    int x0 = 16 * int'(token.x);
    int y0 = 16 * int'(token.y);
    int cx0 = 8 * int'(token.x);
    int cy0 = 8 * int'(token.y);
    if (index < 16) begin
      for (int i = 0; i < 16; i++) beat[8*i+:8] = luma_at(x0 + i, y0 + int'(index));
    end else if (index < 24) begin
      for (int i = 0; i < 8; i++) beat[16*i+:16] = chroma_at(cx0 + i, cy0 + int'(index) - 16);
    end else if (token.y != 0) begin
      case (index)
        24: for (int i = 0; i < 16; i++) beat[8*i+:8] = luma_at(x0 + i, y0 - 1);
        25: begin
          for (int i = 0; i < 8; i++) beat[8*i+:8] = luma_at(x0 + 16 + i, y0 - 1);
          beat[71:64] = luma_at(x0 - 1, y0 - 1);
        end
        26: for (int i = 0; i < 8; i++) beat[16*i+:16] = chroma_at(cx0 + i, cy0 - 1);
        default: beat[15:0] = chroma_at(cx0 - 1, cy0 - 1);
      endcase
    end
    return beat;
  endfunction

  // Output checker
  mb_token_t expected_tokens [$];
  mb_token_t to_issue [$];
  int unsigned out_index = 0;
  longint unsigned mbs_out = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      out_index = 0;
      expected_tokens.delete();
    end else begin
      if (pic_start) begin
        out_index = 0;
        expected_tokens.delete();
      end else if (out_valid && out_ready) begin
        if (expected_tokens.size() == 0) begin
          fail("output beat with no issued macroblock");
        end else begin
          automatic mb_token_t token = expected_tokens[0];
          automatic beat_t beat = expected_beat(token, out_index);
          if (out_token != token) begin
            fail($sformatf("token %p, expected %p", out_token, token));
          end
          // After a stop the beats are don't-care
          if (!stopped && out_beat.data != beat) begin
            fail($sformatf("mb (%0d,%0d) beat %0d is %h, expected %h (picture %0dx%0d)",
                           token.x, token.y, out_index, out_beat.data, beat, width, height));
          end
          if (out_beat.last != (out_index == SearchBeats - 1)) begin
            fail($sformatf("mb (%0d,%0d) beat %0d last %0d", token.x, token.y, out_index,
                           out_beat.last));
          end
          if (out_index == SearchBeats - 1) begin
            void'(expected_tokens.pop_front());
            out_index = 0;
            mbs_out++;
          end else begin
            out_index++;
          end
        end
      end
      out_ready <= ($urandom % 100) < out_ready_percent;
    end
  end

  // Source stall checker. We see a macroblock waiting from its issue until its first beat
  // is presented, but kul_fetch takes it from its head a few cycles earlier. A cycle in
  // which the oldest waiting macroblock has its rows and a later one does not is therefore
  // left open. The high rule also needs rows that never go back within a picture, because
  // only then can a macroblock without rows not be in a fetch buffer.
  mb_token_t waiting [$];
  logic [11:0] rows_before;
  logic [3:0] tag_before;
  int unsigned rows_seen;
  bit rows_went_back;
  longint unsigned stall_high = 0;
  longint unsigned stall_low = 0;
  longint unsigned stall_open = 0;
  int unsigned stall_failures = 0;

  function automatic int unsigned rows_for_picture(logic [11:0] rows, logic [3:0] rows_tag);
    logic [3:0] distance;
    distance = rows_tag - pic.cmd.frame.src_tag;
    if (distance == 0) return int'(rows);
    if (distance < 8) return 1 << 16;
    return 0;
  endfunction

  function automatic bit rows_ready_for(mb_token_t token, int unsigned rows);
    int unsigned needed;
    needed = 16 * int'(token.y) + 16;
    if (needed > int'(pic.cmd.seq.height)) needed = int'(pic.cmd.seq.height);
    return rows >= needed;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting.delete();
      rows_seen = 0;
      rows_went_back = 1'b0;
    end else if (pic_start) begin
      waiting.delete();
      rows_seen = 0;
      rows_went_back = 1'b0;
    end else begin
      int unsigned rows;
      bit any_short;
      bit known;
      bit expected;
      rows = rows_for_picture(rows_before, tag_before);
      any_short = 1'b0;
      known = 1'b1;
      expected = 1'b0;
      if (rows < rows_seen) rows_went_back = 1'b1;
      rows_seen = rows;
      foreach (waiting[i]) begin
        if (!rows_ready_for(waiting[i], rows)) any_short = 1'b1;
      end
      if (stopped || !any_short) begin
        expected = 1'b0;
      end else if (!rows_went_back && !rows_ready_for(waiting[0], rows)) begin
        expected = 1'b1;
      end else begin
        known = 1'b0;
      end

      if (!known) begin
        stall_open++;
      end else begin
        if (expected) stall_high++;
        else stall_low++;
        if (src_stall !== expected) begin
          stall_failures++;
          fail($sformatf("src_stall_o %b, expected %b (%0d macroblocks waiting, %0d rows)",
                         src_stall, expected, waiting.size(), rows));
        end
      end

      if (out_valid && waiting.size() != 0 && out_token == waiting[0]) begin
        void'(waiting.pop_front());
      end
      if (issue_valid && issue_ready) waiting.push_back(issue);
    end
    rows_before = src_rows;
    tag_before  = src_tag;
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired");
    $fatal(1, "tb_kul_fetch: watchdog");
  end

  // Picture setup: the next picture is staged and switched in at pic_start
  int unsigned next_width;
  int unsigned next_height;
  int unsigned next_pitch_luma;
  int unsigned next_pitch_chroma;
  addr_t next_luma_base;
  addr_t next_chroma_base;
  logic [3:0] next_tag;
  byte unsigned next_luma [];
  byte unsigned next_chroma [];
  pic_t next_pic;

  task automatic new_picture(int unsigned w, int unsigned h);
    int unsigned rounded = (w + 63) / 64 * 64;
    next_width = w;
    next_height = h;
    next_pitch_luma = rounded + 64 * ($urandom % 3);
    next_pitch_chroma = rounded + 64 * ($urandom % 3);
    next_luma_base = addr_t'(40'h10_0000_0000) + addr_t'(($urandom % 4096) * 64);
    next_chroma_base = next_luma_base + addr_t'(h * next_pitch_luma) +
        addr_t'(($urandom % 64) * 64);
    next_tag = tag + 4'd1;
    next_luma = new[h * next_pitch_luma];
    next_chroma = new[h / 2 * next_pitch_chroma];
    foreach (next_luma[i]) next_luma[i] = 8'($urandom);
    foreach (next_chroma[i]) next_chroma[i] = 8'($urandom);
    next_pic = '0;
    next_pic.cmd.seq.width = 13'(w);
    next_pic.cmd.seq.height = 12'(h);
    next_pic.cmd.seq.src_pitch_luma = 16'(next_pitch_luma);
    next_pic.cmd.seq.src_pitch_chroma = 16'(next_pitch_chroma);
    next_pic.cmd.frame.src_luma_base = next_luma_base;
    next_pic.cmd.frame.src_chroma_base = next_chroma_base;
    next_pic.cmd.frame.src_tag = next_tag;
    next_pic.width_mbs = 9'((w + 15) / 16);
    next_pic.height_mbs = 9'((h + 15) / 16);
    next_pic.num_mbs = 16'(((w + 15) / 16) * ((h + 15) / 16));
  endtask

  task automatic start_picture();
    @(posedge clk);
    camera_tag = next_tag;
    camera_cycles = 0;
    src_rows <= '0;
    repeat (4) @(posedge clk);
    pulse_picture_start();
  endtask

  task automatic pulse_picture_start();
    to_issue.delete();
    pic_start_cycle = cycle;
    pic <= next_pic;
    pic_start <= 1'b1;

    // Switch the model one edge later, where the output is cleared and not checked
    @(posedge clk);
    prev_width = width;
    prev_height = height;
    prev_pitch_luma = pitch_luma;
    prev_pitch_chroma = pitch_chroma;
    prev_luma_base = luma_base;
    prev_chroma_base = chroma_base;
    width = next_width;
    height = next_height;
    pitch_luma = next_pitch_luma;
    pitch_chroma = next_pitch_chroma;
    luma_base = next_luma_base;
    chroma_base = next_chroma_base;
    tag = next_tag;
    luma = next_luma;
    chroma = next_chroma;
    u_memory.image.delete();
    foreach (luma[i]) u_memory.image[luma_base+addr_t'(i)] = luma[i];
    foreach (chroma[i]) u_memory.image[chroma_base+addr_t'(i)] = chroma[i];
    pic_start <= 1'b0;
  endtask

  // Issue driver

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue <= '0;
    end else begin
      // The token queue is cleared by pic_start, so a handshake then is void
      if (issue_valid && issue_ready && !pic_start && to_issue.size() != 0) begin
        expected_tokens.push_back(issue);
        void'(to_issue.pop_front());
      end
      if (!issue_valid || issue_ready) begin
        if (to_issue.size() != 0 && !pic_start &&
            ($urandom % 100) < issue_percent) begin
          issue_valid <= 1'b1;
          issue <= to_issue[0];
        end else begin
          issue_valid <= 1'b0;
        end
      end
    end
  end

  // Every macroblock in raster order, with restarts going back a few macroblocks
  task automatic issue_picture(int unsigned stop_after);
    queue_picture(stop_after);
    while (to_issue.size() != 0) @(posedge clk);
  endtask

  task automatic queue_picture(int unsigned stop_after);
    int unsigned total = int'(pic.num_mbs);
    int unsigned w = int'(pic.width_mbs);
    int unsigned m = 0;
    int unsigned restarts = 0;
    int unsigned issued = 0;
    epoch_t epoch = '0;
    while (m < total && issued < stop_after) begin
      mb_token_t token = '0;
      token.addr = mb_addr_t'(m);
      token.x = mb_x_t'(m % w);
      token.y = mb_y_t'(m / w);
      token.epoch = epoch;
      token.qp = 6'd26;
      token.last = (m == total - 1);
      to_issue.push_back(token);
      issued++;
      if (m != 0 && restarts < 6 && ($urandom % 100) < restart_percent) begin
        m = m - (1 + $urandom % ((m < 8) ? m : 8));
        epoch = epoch + epoch_t'(1);
        restarts++;
      end else begin
        m++;
      end
    end
  endtask

  task automatic wait_output(int unsigned limit);
    int unsigned waited = 0;
    while (expected_tokens.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (expected_tokens.size() != 0) begin
      fail($sformatf("%0d macroblocks never came out", expected_tokens.size()));
      expected_tokens.delete();
    end
  endtask

  task automatic run_picture(int unsigned w, int unsigned h);
    new_picture(w, h);
    start_picture();
    prev_valid = 1'b1;
    issue_picture(1 << 30);
    wait_output(400_000);
  endtask

  task automatic report(string name, int unsigned failures_before);
    $display("TEST %s %s", name, (failures == failures_before) ? "PASS" : "FAIL");
  endtask

  int unsigned base_failures;
  longint unsigned stop_out_before;

  initial begin
    pic = '0;
    pic_start = 1'b0;
    stopped = 1'b0;
    src_rows = '0;
    src_tag = '0;
    width = 16;
    height = 16;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Fixed and random sizes with the camera still writing
    base_failures = failures;
    camera = CameraGrowing;
    row_period = 30;
    run_picture(16, 16);
    run_picture(32, 32);
    run_picture(48, 16);
    run_picture(50, 34);
    run_picture(16, 80);
    run_picture(66, 18);
    run_picture(130, 46);
    run_picture(200, 24);
    for (int i = 0; i < 10; i++) begin
      run_picture(16 + 2 * ($urandom % 120), 16 + 2 * ($urandom % 40));
    end
    report("fetch_sizes", base_failures);

    // Tag older at first, then the camera catches up; tag newer
    base_failures = failures;
    camera = CameraOlderFirst;
    row_period = 10;
    run_picture(96, 40);
    camera = CameraNewer;
    run_picture(120, 50);
    camera = CameraOlderFirst;
    run_picture(34, 66);
    report("fetch_rows", base_failures);

    // Slice restarts going back a few macroblocks
    base_failures = failures;
    camera = CameraNewer;
    restart_percent = 8;
    for (int i = 0; i < 8; i++) begin
      run_picture(16 + 2 * ($urandom % 100), 16 + 2 * ($urandom % 30));
    end
    run_picture(16, 64);
    restart_percent = 0;
    report("fetch_restart", base_failures);

    // A new picture while reads are in flight
    base_failures = failures;
    for (int i = 0; i < 6; i++) begin
      new_picture(64 + 16 * ($urandom % 8), 32 + 16 * ($urandom % 4));
      start_picture();
      issue_picture(3 + $urandom % 12);
      repeat ($urandom % 100) @(posedge clk);
      run_picture(32 + 2 * ($urandom % 60), 16 + 2 * ($urandom % 20));
    end
    report("fetch_abort", base_failures);

    // A stop with the row count stuck, and a stop with reads in flight
    base_failures = failures;
    for (int i = 0; i < 4; i++) begin
      camera = CameraStuck;
      new_picture(32 + 16 * ($urandom % 6), 32 + 16 * ($urandom % 3));
      start_picture();
      queue_picture(1 << 30);
      stop_out_before = mbs_out;
      repeat (200 + $urandom % 500) @(posedge clk);
      if (mbs_out != stop_out_before) fail("macroblock out before its rows");
      stopped <= 1'b1;
      while (to_issue.size() != 0) @(posedge clk);
      wait_output(20_000);
      stopped <= 1'b0;
      camera = CameraGrowing;
      row_period = 4;
      new_picture(64 + 16 * ($urandom % 4), 32 + 16 * ($urandom % 3));
      start_picture();
      queue_picture(1 << 30);
      repeat (300 + $urandom % 2000) @(posedge clk);
      stopped <= 1'b1;
      while (to_issue.size() != 0) @(posedge clk);
      wait_output(40_000);
      stopped <= 1'b0;
      run_picture(32 + 2 * ($urandom % 60), 16 + 2 * ($urandom % 20));
    end
    row_period = 10;
    report("fetch_stop", base_failures);

    // Reset in mid-picture, then a picture from the first cycle after reset
    base_failures = failures;
    camera = CameraGrowing;
    for (int i = 0; i < 3; i++) begin
      new_picture(48 + 16 * ($urandom % 6), 32 + 16 * ($urandom % 3));
      start_picture();
      prev_valid = 1'b0;
      queue_picture(1 << 30);
      repeat (100 + $urandom % 1500) @(posedge clk);
      #3 rst_n = 1'b0;
      to_issue.delete();
      new_picture(16 + 2 * ($urandom % 60), 16 + 2 * ($urandom % 20));
      camera_tag = next_tag;
      camera_cycles = 0;
      src_rows = '0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      pulse_picture_start();
      issue_picture(1 << 30);
      wait_output(400_000);
    end
    report("fetch_reset", base_failures);

    // Rate at 200 cycles of read latency with no backpressure
    base_failures = failures;
    u_memory.latency_min = 200;
    u_memory.latency_max = 200;
    u_memory.cmd_ready_percent = 100;
    u_memory.data_percent = 100;
    out_ready_percent = 100;
    issue_percent = 100;
    begin
      automatic longint unsigned start_cycle;
      automatic longint unsigned start_mbs;
      new_picture(320, 64);
      start_picture();
      start_cycle = cycle;
      start_mbs = mbs_out;
      issue_picture(1 << 30);
      wait_output(400_000);
      $display("fetch_rate: %0.1f cycles per macroblock at 200 cycles of read latency",
               real'(cycle - start_cycle) / real'(mbs_out - start_mbs));
    end
    report("fetch_rate", base_failures);

    // A new picture while a read command waits for its handshake. The command must still
    // complete, and its data must not reach the new picture's beats.
    base_failures = failures;
    u_memory.latency_min = 1;
    u_memory.latency_max = 80;
    u_memory.data_percent = 80;
    out_ready_percent = 70;
    issue_percent = 60;
    camera = CameraGrowing;
    row_period = 4;
    for (int i = 0; i < 4; i++) begin
      automatic int unsigned waited = 0;
      // Only one or two macroblocks go in, so that no issue is pending at the start
      u_memory.cmd_ready_percent = 0;
      new_picture(64 + 16 * ($urandom % 4), 32 + 16 * ($urandom % 3));
      start_picture();
      issue_picture(1 + $urandom % 2);
      while (!(dma_req.cmd_valid && !dma_rsp.cmd_ready) && waited < 20_000) begin
        @(posedge clk);
        waited++;
      end
      if (!(dma_req.cmd_valid && !dma_rsp.cmd_ready)) fail("no read command held at the start");
      repeat ($urandom % 8) @(posedge clk);
      new_picture(32 + 2 * ($urandom % 60), 16 + 2 * ($urandom % 20));
      camera_tag = next_tag;
      camera_cycles = 0;
      src_rows <= '0;
      prev_valid = 1'b1;
      pulse_picture_start();

      // The held command is judged against the old picture only within 8 cycles
      u_memory.cmd_ready_percent = 100;
      repeat (4) @(posedge clk);
      u_memory.cmd_ready_percent = 70;
      issue_picture(1 << 30);
      wait_output(400_000);
    end
    report("fetch_start_held_command", base_failures);

    // The stall checks of every test above, which must have seen both values
    $display("fetch_stall: %0d cycles checked high, %0d low, %0d left open", stall_high,
             stall_low, stall_open);
    if (stall_high < 1000 || stall_low < 1000) begin
      fail("too few stall cycles checked");
      stall_failures++;
    end
    $display("TEST fetch_stall %s", (stall_failures == 0) ? "PASS" : "FAIL");

    if (failures != 0) $fatal(1, "tb_kul_fetch: %0d failures", failures);
    $finish;
  end

endmodule
