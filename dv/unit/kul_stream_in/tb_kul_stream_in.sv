// Unit testbench of kul_stream_in: pixel stream in, macroblock beats checked against the
// same pixels with the replication of the coded size
module tb_kul_stream_in;
  import kul_pkg::*;

  localparam int Watchdog = 3_000_000;
  localparam int MbBeats = 28;

  // Set at its declaration, because a random start of 1 and a later write of 0 would give a
  // falling edge at time 0 and an extra $urandom draw that shifts the stimulus
  logic clk = 1'b0;
  logic rst_n;
  pic_t pic;
  logic pic_start;
  logic stopped;
  logic resume;
  logic flush;
  axis_pix_req_t pix_req;
  axis_pix_rsp_t pix_rsp;
  logic issue_valid;
  logic issue_ready;
  mb_token_t issue;
  logic out_valid;
  logic out_ready;
  mb_token_t out_token;
  mb_beat_t out_beat;

  kul_stream_in #(
    .Cfg(IntraCfg)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .stopped_i    (stopped),
    .resume_i     (resume),
    .flush_i      (flush),
    .pix_req_i    (pix_req),
    .pix_rsp_o    (pix_rsp),
    .issue_valid_i(issue_valid),
    .issue_ready_o(issue_ready),
    .issue_i      (issue),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready),
    .out_token_o  (out_token),
    .out_beat_o   (out_beat)
  );

  always #1 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_kul_stream_in: watchdog");
  end

  int errors;

  // ---------------------------------------------------------------------------------------
  // Pictures: planes as the source gives them

  typedef struct {
    int width;
    int height;
    byte unsigned luma[];
    byte unsigned chroma[];  // Cb/Cr pairs, width bytes a line
  } picture_t;

  function automatic picture_t make_picture(int width, int height);
    picture_t p;
    p.width  = width;
    p.height = height;
    p.luma   = new[width * height];
    p.chroma = new[width * height / 2];
    foreach (p.luma[i]) p.luma[i] = 8'($urandom_range(255));
    foreach (p.chroma[i]) p.chroma[i] = 8'($urandom_range(255));
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Source: beats with random gaps, tvalid held until taken

  typedef struct packed {
    logic [31:0] data;
    logic last;
    logic user;
  } src_beat_t;

  src_beat_t src_queue[$];
  int src_gap_percent;
  logic src_taken;
  always @(posedge clk) src_taken <= pix_req.tvalid && pix_rsp.tready;

  // Lines of a picture in stream order, optionally only its first lines or with extra ones
  task automatic queue_picture(picture_t p, int luma_lines);
    int chroma_line;
    chroma_line = 0;
    for (int y = 0; y < luma_lines; y++) begin
      for (int b = 0; b < p.width / 4; b++) begin
        src_beat_t beat;
        int row;
        row = (y < p.height) ? y : p.height - 1;
        for (int i = 0; i < 4; i++) beat.data[8*i+:8] = p.luma[row*p.width+4*b+i];
        beat.last = (b == p.width / 4 - 1);
        beat.user = (y == 0) && (b == 0);
        src_queue.push_back(beat);
      end
      if (y % 2 == 1) begin
        for (int b = 0; b < p.width / 4; b++) begin
          src_beat_t beat;
          int row;
          row = (chroma_line < p.height / 2) ? chroma_line : p.height / 2 - 1;
          for (int i = 0; i < 4; i++) beat.data[8*i+:8] = p.chroma[row*p.width+4*b+i];
          beat.last = (b == p.width / 4 - 1);
          beat.user = 1'b0;
          src_queue.push_back(beat);
        end
        chroma_line++;
      end
    end
  endtask

  task automatic queue_junk(int beats);
    for (int b = 0; b < beats; b++) begin
      src_beat_t beat;
      beat.data = $urandom;
      beat.last = ($urandom_range(7) == 0);
      beat.user = 1'b0;
      src_queue.push_back(beat);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      pix_req = '0;
    end else begin
      if (src_taken && pix_req.tvalid) begin
        void'(src_queue.pop_front());
        pix_req.tvalid = 1'b0;
      end
      if (!pix_req.tvalid && src_queue.size() != 0 && $urandom_range(99) >= src_gap_percent) begin
        pix_req.tvalid = 1'b1;
        pix_req.tdata  = src_queue[0].data;
        pix_req.tlast  = src_queue[0].last;
        pix_req.tuser  = src_queue[0].user;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Encoder side: picture start, tokens, expected beats

  typedef struct {
    mb_token_t token;
    bit check;
    logic [MbBeats-1:0][127:0] beats;
  } expect_t;

  expect_t expected[$];
  int received_mbs;
  int sink_ready_percent;
  logic issue_taken;
  always @(posedge clk) issue_taken <= issue_valid && issue_ready;

  function automatic logic [MbBeats-1:0][127:0] mb_beats(picture_t p, int mbx, int mby);
    logic [MbBeats-1:0][127:0] beats;
    beats = '0;
    for (int j = 0; j < 16; j++) begin
      int row;
      row = (16 * mby + j < p.height) ? 16 * mby + j : p.height - 1;
      for (int i = 0; i < 16; i++) begin
        int column;
        column = (16 * mbx + i < p.width) ? 16 * mbx + i : p.width - 1;
        beats[j][8*i+:8] = p.luma[row*p.width+column];
      end
    end
    for (int k = 0; k < 8; k++) begin
      int row;
      row = (8 * mby + k < p.height / 2) ? 8 * mby + k : p.height / 2 - 1;
      for (int i = 0; i < 8; i++) begin
        int pair;
        pair = (8 * mbx + i < p.width / 2) ? 8 * mbx + i : p.width / 2 - 1;
        beats[16+k][16*i+:8] = p.chroma[row*p.width+2*pair];
        beats[16+k][16*i+8+:8] = p.chroma[row*p.width+2*pair+1];
      end
    end
    return beats;
  endfunction

  task automatic set_picture(int width, int height);
    pic = '0;
    pic.cmd.seq.width = 13'(width);
    pic.cmd.seq.height = 12'(height);
    pic.cmd.frame.idr = 1'b1;
    pic.width_mbs = 9'((width + 15) / 16);
    pic.height_mbs = 9'((height + 15) / 16);
    pic.num_mbs = 16'(((width + 15) / 16) * ((height + 15) / 16));
  endtask

  // Encode one picture: start, issue every macroblock, wait for all of them
  task automatic encode_picture(picture_t p, bit check, int stop_after);
    int width_mbs;
    int height_mbs;
    int target;
    width_mbs  = (p.width + 15) / 16;
    height_mbs = (p.height + 15) / 16;
    @(negedge clk);
    set_picture(p.width, p.height);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
    target = received_mbs;
    for (int n = 0; n < width_mbs * height_mbs; n++) begin
      expect_t e;
      if (n == stop_after) break;
      e.token = '0;
      e.token.addr = 16'(n);
      e.token.x = 8'(n % width_mbs);
      e.token.y = 8'(n / width_mbs);
      e.token.qp = 6'($urandom_range(51));
      e.token.last = (n == width_mbs * height_mbs - 1);
      e.check = check;
      e.beats = mb_beats(p, n % width_mbs, n / width_mbs);
      expected.push_back(e);
      target++;
      issue = e.token;
      issue_valid = 1'b1;
      do @(negedge clk); while (!issue_taken);
      issue_valid = 1'b0;
      while ($urandom_range(3) == 0) @(negedge clk);
    end
    while (received_mbs != target) @(negedge clk);
  endtask

  // Sink
  always @(negedge clk) out_ready = ($urandom_range(99) < sink_ready_percent);

  int beat_index;
  logic [MbBeats-1:0][127:0] got;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index = 0;
    end else if (out_valid && out_ready) begin
      if (expected.size() == 0) begin
        $display("tb_kul_stream_in: beat with no macroblock issued");
        errors++;
      end else begin
        if (out_token != expected[0].token) begin
          $display("tb_kul_stream_in: token %0d, %0d expected", out_token.addr,
                   expected[0].token.addr);
          errors++;
        end
        if (out_beat.last != (beat_index == MbBeats - 1)) begin
          $display("tb_kul_stream_in: last on beat %0d", beat_index);
          errors++;
        end
        got[beat_index] = out_beat.data;
        beat_index++;
        if (out_beat.last || beat_index == MbBeats) begin
          if (expected[0].check) begin
            for (int b = 0; b < MbBeats; b++) begin
              if (got[b] != expected[0].beats[b]) begin
                $display("tb_kul_stream_in: mb (%0d,%0d) beat %0d %h, %h expected",
                         expected[0].token.x, expected[0].token.y, b, got[b], expected[0].beats[b]);
                errors++;
                break;
              end
            end
          end
          void'(expected.pop_front());
          beat_index = 0;
          received_mbs++;
        end
      end
    end
  end

  task automatic wait_source_empty();
    while (src_queue.size() != 0 || pix_req.tvalid) @(negedge clk);
  endtask

  task automatic report(string name, int errors_before);
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests

  // Back-to-back pictures with the source running ahead of the encoder
  task automatic run_sizes(string name, int pictures, int gap, int ready, int widths[$],
                           int heights[$]);
    int errors_before;
    picture_t list[$];
    errors_before = errors;
    src_gap_percent = gap;
    sink_ready_percent = ready;
    for (int k = 0; k < pictures; k++) begin
      list.push_back(make_picture(widths[k%widths.size()], heights[k%heights.size()]));
      queue_picture(list[$], list[$].height);
    end
    foreach (list[k]) encode_picture(list[k], 1, -1);
    wait_source_empty();
    report(name, errors_before);
  endtask

  // A picture cut short by the next tuser and one with extra lines: the encoder gets every
  // macroblock of both, and the picture after each comes out exactly
  task automatic run_restart(string name);
    int errors_before;
    picture_t short_pic;
    picture_t next_pic;
    picture_t long_pic;
    picture_t last_pic;
    errors_before = errors;
    src_gap_percent = 20;
    sink_ready_percent = 70;
    short_pic = make_picture(48, 48);
    next_pic = make_picture(48, 48);
    long_pic = make_picture(64, 32);
    last_pic = make_picture(64, 32);
    queue_picture(short_pic, 21);
    queue_picture(next_pic, 48);
    queue_picture(long_pic, 52);
    queue_picture(last_pic, 32);
    encode_picture(short_pic, 0, -1);
    encode_picture(next_pic, 1, -1);
    encode_picture(long_pic, 1, -1);
    encode_picture(last_pic, 1, -1);
    wait_source_empty();
    report(name, errors_before);
  endtask

  // Abort: lines held are dropped, input waits for RESUME, then beats up to the next
  // tuser are discarded
  task automatic run_abort(string name, int rounds);
    int errors_before;
    errors_before = errors;
    for (int r = 0; r < rounds; r++) begin
      picture_t aborted;
      picture_t next_pic;
      int stall_cycles;
      src_gap_percent = 10;
      sink_ready_percent = 80;
      aborted = make_picture(64, 48);
      next_pic = make_picture(32 + 4 * $urandom_range(12), 32);
      queue_picture(aborted, 48);
      encode_picture(aborted, 1, 1 + $urandom_range(7));
      @(negedge clk);
      stopped = 1'b1;
      repeat (40) @(negedge clk);
      stopped = 1'b0;
      // Held until RESUME
      src_queue.delete();
      queue_junk(50);
      queue_picture(next_pic, 32);
      stall_cycles = 0;
      repeat (30) begin
        @(negedge clk);
        if (pix_rsp.tready) stall_cycles++;
      end
      if (stall_cycles != 0) begin
        $display("%s: input taken before RESUME", name);
        errors++;
      end
      resume = 1'b1;
      @(negedge clk);
      resume = 1'b0;
      encode_picture(next_pic, 1, -1);
      wait_source_empty();
    end
    report(name, errors_before);
  endtask

  // Abort while idle: the rows of a picture that no command took are dropped, and without
  // RESUME the input discards beats up to the next tuser, which starts the coded picture
  task automatic run_idle_flush(string name, int rounds);
    int errors_before;
    errors_before = errors;
    for (int r = 0; r < rounds; r++) begin
      picture_t leftover;
      picture_t next_pic;
      int ready_cycles;
      src_gap_percent = 10;
      sink_ready_percent = 80;
      leftover = make_picture(64, 48);
      next_pic = make_picture(32 + 4 * $urandom_range(12), 32);
      queue_picture(leftover, 20 + $urandom_range(24));
      // Even rounds flush once the input has stopped, odd ones while beats still arrive
      if (r % 2 == 0) begin
        repeat (3000) @(negedge clk);
      end else begin
        repeat (50 + $urandom_range(1500)) @(negedge clk);
      end
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      queue_junk(50);
      queue_picture(next_pic, 32);
      ready_cycles = 0;
      repeat (4) begin
        @(negedge clk);
        if (pix_rsp.tready) ready_cycles++;
      end
      if (ready_cycles == 0) begin
        $display("%s: input not taken after the flush", name);
        errors++;
      end
      encode_picture(next_pic, 1, -1);
      wait_source_empty();
    end
    report(name, errors_before);
  endtask

  // Reset in mid-picture: no transfer in reset, beats before the next tuser are dropped
  task automatic run_reset(string name);
    int errors_before;
    picture_t first_pic;
    picture_t next_pic;
    errors_before = errors;
    src_gap_percent = 0;
    sink_ready_percent = 100;
    first_pic = make_picture(80, 32);
    next_pic = make_picture(80, 32);
    queue_picture(first_pic, 32);
    repeat (100) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (pix_rsp.tready || out_valid) begin
      $display("%s: port ready in reset", name);
      errors++;
    end
    src_queue.delete();
    expected.delete();
    queue_junk(20);
    queue_picture(next_pic, 32);
    rst_n = 1'b1;
    encode_picture(next_pic, 1, -1);
    wait_source_empty();
    report(name, errors_before);
  endtask

  initial begin
    void'($urandom(11));
    rst_n = 1'b0;
    pic = '0;
    pic_start = 1'b0;
    stopped = 1'b0;
    resume = 1'b0;
    flush = 1'b0;
    issue_valid = 1'b0;
    issue = '0;
    src_gap_percent = 0;
    sink_ready_percent = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_sizes("stream_in_widths", 13, 0, 100, '{32, 36, 40, 44, 48, 52, 56, 60, 64, 68, 72, 76, 80},
              '{32});
    run_sizes("stream_in_crop", 8, 30, 60, '{36, 52, 68, 80}, '{18, 34, 46, 16, 22});
    run_sizes("stream_in_backpressure", 6, 50, 30, '{48, 80, 44}, '{48, 40});
    run_restart("stream_in_tuser_restart");
    run_abort("stream_in_abort", 4);
    run_idle_flush("stream_in_idle_flush", 4);
    run_reset("stream_in_reset");

    if (errors != 0) $fatal(1, "tb_kul_stream_in: %0d errors", errors);
    $display("tb_kul_stream_in: end at %0t", $time);
    $finish;
  end

endmodule
