// kul_refwin against a reference picture in memory: lock and read sequences of both
// clients along the rows, restarts, reissued macroblocks, picture starts in mid-fetch and
// small widths
module tb_kul_refwin;
  import kul_pkg::*;

  localparam cfg_t Cfg = EncCfg;
  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned NumClients = 2;
  localparam int unsigned MaxLag = 4;

  typedef struct {
    longint unsigned due;
    logic [WinPixels-1:0][7:0] data;
    string what;
  } read_t;

  typedef enum int {
    ClientIdle,
    ClientLocking,
    ClientReading
  } client_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  pic_t pic;
  logic pic_start;
  dma_rd_req_t dma_req;
  dma_rd_rsp_t dma_rsp;
  win_req_t win_req [NumClients];
  win_rsp_t win_rsp [NumClients];
  logic win_stall;

  always #5 clk = !clk;

  kul_refwin #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .pic_i       (pic),
    .pic_start_i (pic_start),
    .dma_req_o   (dma_req),
    .dma_rsp_i   (dma_rsp),
    .search_req_i(win_req[0]),
    .search_rsp_o(win_rsp[0]),
    .refine_req_i(win_req[1]),
    .refine_rsp_o(win_rsp[1]),
    .win_stall_o (win_stall)
  );

  // Reference picture: W x H macroblocks, luma and interleaved chroma
  int unsigned mbs_w;
  int unsigned mbs_h;
  addr_t ref_base;
  byte unsigned luma [];
  byte unsigned chroma [];

  // Knobs
  int unsigned read_percent = 60;
  int unsigned reads_min = 8;
  int unsigned reads_max = 40;
  int unsigned hold_cycles = 0;
  bit edge_reads = 1'b0;
  bit running = 1'b0;

  int unsigned failures = 0;
  longint unsigned cycle = 0;
  longint unsigned pic_start_cycle = 0;

  task automatic fail(string message);
    failures++;
    if (failures < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic byte unsigned luma_at(int x, int y);
    int index;
    if (x < 0) x = 0;
    if (y < 0) y = 0;
    if (x > 16 * int'(mbs_w) - 1) x = 16 * int'(mbs_w) - 1;
    if (y > 16 * int'(mbs_h) - 1) y = 16 * int'(mbs_h) - 1;
    index = y * 16 * int'(mbs_w) + x;
    return luma[index];
  endfunction

  function automatic logic [15:0] chroma_at(int x, int y);
    int index;
    if (x < 0) x = 0;
    if (y < 0) y = 0;
    if (x > 8 * int'(mbs_w) - 1) x = 8 * int'(mbs_w) - 1;
    if (y > 8 * int'(mbs_h) - 1) y = 8 * int'(mbs_h) - 1;
    index = 2 * (y * 8 * int'(mbs_w) + x);
    return {chroma[index+1], chroma[index]};
  endfunction

  // Memory image in the macroblock-column layout
  function automatic byte unsigned memory_byte(addr_t addr);
    longint unsigned offset;
    int unsigned column;
    int unsigned row;
    int unsigned lane;
    if (addr < ref_base) return 8'hEE;
    offset = longint'(addr - ref_base);
    if (offset < 256 * mbs_w * mbs_h) begin
      column = int'(offset / (256 * mbs_h));
      row = int'((offset % (256 * mbs_h)) / 16);
      lane = int'(offset % 16);
      return luma_at(int'(16 * column + lane), int'(row));
    end
    offset -= 256 * mbs_w * mbs_h;
    if (offset < 128 * mbs_w * mbs_h) begin
      automatic logic [15:0] pair;
      column = int'(offset / (128 * mbs_h));
      row = int'((offset % (128 * mbs_h)) / 16);
      lane = int'(offset % 16);
      pair = chroma_at(int'(8 * column + lane / 2), int'(row));
      return (lane % 2 == 0) ? pair[7:0] : pair[15:8];
    end
    return 8'hEE;
  endfunction

  // Reference memory, and every command checked against the picture and counted
  int unsigned luma_commands = 0;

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
        automatic longint unsigned offset = longint'(dma_req.cmd.addr - ref_base);
        automatic int unsigned bytes = 16 * (int'(dma_req.cmd.len) + 1);
        // Commands of the previous picture may still be accepted just after a picture start
        if (dma_req.cmd.addr < ref_base || offset + bytes > 384 * mbs_w * mbs_h) begin
          if (cycle > pic_start_cycle + 8) begin
            fail($sformatf("read at %h outside the reference picture", dma_req.cmd.addr));
          end
        end else if (offset < 256 * mbs_w * mbs_h) begin
          if ((offset % (256 * mbs_h)) + bytes > 256 * mbs_h) fail("luma read crosses a column");
          luma_commands++;
        end else begin
          automatic longint unsigned chroma_offset = offset - 256 * mbs_w * mbs_h;
          if ((chroma_offset % (128 * mbs_h)) + bytes > 128 * mbs_h) begin
            fail("chroma read crosses a column");
          end
        end
      end
    end
  end

  // Fetch distance at the ports. The window may fetch three strips past the search lock
  // and anything inside the refine lock. Strips count in raster order, so near the end of a
  // row the lookahead runs into the first strips of the next row, and before the first lock
  // the search is taken to be at macroblock (0,0).
  bit held_valid [NumClients];
  mb_x_t held_x [NumClients];
  mb_y_t held_y [NumClients];
  int fetch_limit [4];
  bit command_waiting = 1'b0;

  function automatic int lock_edge(int c, int x, int y);
    int high = x + ((c == 0) ? 4 : 5);
    if (high > int'(mbs_w) - 1) high = int'(mbs_w) - 1;
    return y * int'(mbs_w) + high + ((c == 0) ? 3 : 0);
  endfunction

  function automatic int current_limit();
    int limit = lock_edge(0, 0, 0);
    int edge_now;
    for (int c = 0; c < NumClients; c++) begin
      if (held_valid[c]) begin
        edge_now = lock_edge(c, int'(held_x[c]), int'(held_y[c]));
        if (edge_now > limit) limit = edge_now;
      end
      if (win_req[c].lock_valid) begin
        edge_now = lock_edge(c, int'(win_req[c].lock_x), int'(win_req[c].lock_y));
        if (edge_now > limit) limit = edge_now;
      end
    end
    return limit;
  endfunction

  // Strip of a luma command from its first row and length, or -1 when none matches
  function automatic int luma_strip(longint unsigned offset, int unsigned len);
    int column = int'(offset / (256 * mbs_h));
    int row = int'((offset % (256 * mbs_h)) / 16);
    int last = 16 * int'(mbs_h) - 1;
    for (int y = 0; y < int'(mbs_h); y++) begin
      automatic int top = (16 * y - 35 < 0) ? 0 : 16 * y - 35;
      automatic int bottom = (16 * y + 50 > last) ? last : 16 * y + 50;
      if (row == top && int'(len) == bottom - top) return y * int'(mbs_w) + column;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_waiting <= 1'b0;
      foreach (fetch_limit[i]) fetch_limit[i] = 0;
      for (int c = 0; c < NumClients; c++) held_valid[c] = 1'b0;
    end else begin
      for (int i = 3; i > 0; i--) fetch_limit[i] = fetch_limit[i-1];
      fetch_limit[0] = current_limit();

      // Each luma command is checked when first presented. The fetch decides on a strip
      // three cycles earlier, so the limit is the largest of the last four cycles.
      if (dma_req.cmd_valid && !command_waiting && !pic_start &&
          cycle > pic_start_cycle + 8 && dma_req.cmd.addr >= ref_base &&
          longint'(dma_req.cmd.addr - ref_base) < 256 * mbs_w * mbs_h) begin
        automatic int strip = luma_strip(longint'(dma_req.cmd.addr - ref_base),
                                         int'(dma_req.cmd.len));
        automatic int limit = fetch_limit[0];
        foreach (fetch_limit[i]) if (fetch_limit[i] > limit) limit = fetch_limit[i];
        if (strip < 0) begin
          fail($sformatf("luma read at %h len %0d is no strip", dma_req.cmd.addr,
                         dma_req.cmd.len));
        end else if (strip > limit) begin
          fail($sformatf("strip %0d fetched with the locks allowing up to %0d", strip, limit));
        end
      end
      command_waiting <= dma_req.cmd_valid && !dma_rsp.cmd_ready;

      // Held locks
      for (int c = 0; c < NumClients; c++) begin
        if (pic_start) begin
          held_valid[c] = 1'b0;
        end else if (win_req[c].lock_valid && win_rsp[c].lock_ready) begin
          held_valid[c] = 1'b1;
          held_x[c] = win_req[c].lock_x;
          held_y[c] = win_req[c].lock_y;
        end
      end
    end
  end

  // Stall output: a lock request of either client waiting for its grant
  longint unsigned stall_cycles = 0;

  always @(posedge clk or negedge rst_n) begin
    if (rst_n) begin
      automatic bit waiting = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        if (win_req[c].lock_valid && !win_rsp[c].lock_ready) waiting = 1'b1;
      end
      if (win_stall !== waiting) begin
        fail($sformatf("win_stall_o %b with lock wait %b", win_stall, waiting));
      end
      if (waiting) stall_cycles++;
    end
  end

  // Expected read
  function automatic logic [WinPixels-1:0][7:0] expected_read(int col, int row, bit chroma_read);
    logic [WinPixels-1:0][7:0] data;
    for (int j = 0; j < 3; j++) begin
      for (int b = 0; b < 16; b++) begin
        if (chroma_read) begin
          automatic logic [15:0] pair = chroma_at(8 * (col + j) + b / 2, row);
          data[16*j+b] = (b % 2 == 0) ? pair[7:0] : pair[15:8];
        end else begin
          data[16*j+b] = luma_at(16 * (col + j) + b, row);
        end
      end
    end
    return data;
  endfunction

  // Macroblocks in the order both clients see them. A slice restart reissues from an
  // earlier macroblock after the later ones have gone through.
  int unsigned mb_order [$];
  int unsigned reissue_percent = 0;

  // Client pipeline: search runs at most MaxLag macroblocks ahead of refine. Positions
  // count entries of mb_order.
  client_state_e client_state [NumClients];
  int unsigned next_pos [NumClients];
  int unsigned current_pos [NumClients];
  int unsigned current_mb [NumClients];
  int unsigned finished [NumClients];
  int unsigned reads_left [NumClients];
  int unsigned hold_left [NumClients];
  read_t reads [NumClients][$];
  longint unsigned lock_wait [NumClients];
  longint unsigned lock_count [NumClients];
  longint unsigned lock_start [NumClients];
  longint unsigned read_count = 0;
  longint unsigned tick [NumClients];
  bit restart_request = 1'b0;

  function automatic bit may_lock(int c);
    if (!running || next_pos[c] >= mb_order.size()) return 1'b0;
    if (c == 0) return (next_pos[0] <= finished[1] + MaxLag);
    return (finished[0] > next_pos[1]);
  endfunction

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    localparam int Reach = (c == 0) ? 4 : 5;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        win_req[c] <= '0;
        client_state[c] = ClientIdle;
        reads[c].delete();
        tick[c] = 0;
      end else begin
        tick[c]++;
        // Read results, exactly WinRdLatency cycles after the read
        if (win_rsp[c].rd_valid) begin
          if (reads[c].size() == 0) begin
            fail($sformatf("client %0d read data with no read", c));
          end else begin
            automatic read_t expected = reads[c].pop_front();
            if (expected.due != tick[c]) fail($sformatf("client %0d read latency", c));
            if (expected.data != win_rsp[c].rd_data) begin
              fail($sformatf("client %0d %s: %h, expected %h", c, expected.what,
                             win_rsp[c].rd_data, expected.data));
            end
          end
        end

        win_req[c].rd_valid <= 1'b0;
        case (client_state[c])
          ClientIdle: begin
            if (may_lock(c) && !pic_start) begin
              current_pos[c] = next_pos[c];
              current_mb[c] = mb_order[current_pos[c]];
              win_req[c].lock_valid <= 1'b1;
              win_req[c].lock_x <= mb_x_t'(current_mb[c] % mbs_w);
              win_req[c].lock_y <= mb_y_t'(current_mb[c] / mbs_w);
              lock_start[c] = cycle;
              client_state[c] = ClientLocking;
            end
          end
          ClientLocking: begin
            if (win_rsp[c].lock_ready) begin
              win_req[c].lock_valid <= 1'b0;
              lock_wait[c] += cycle - lock_start[c];
              lock_count[c]++;
              reads_left[c] = reads_min + $urandom % (reads_max - reads_min + 1);
              hold_left[c] = hold_cycles;
              client_state[c] = ClientReading;
            end
          end
          default: begin
            if (hold_left[c] != 0) hold_left[c]--;
            if (reads_left[c] != 0 && ($urandom % 100) < read_percent) begin
              automatic int x = int'(current_mb[c] % mbs_w);
              automatic int y = int'(current_mb[c] / mbs_w);
              automatic int col = x - Reach + int'($urandom % (2 * Reach - 1));
              automatic bit chroma_read = (c == 1) && ($urandom % 3 == 0);
              automatic int row = chroma_read ? 8 * y - 17 + int'($urandom % 42) :
                  16 * y - 35 + int'($urandom % 86);
              automatic read_t entry;
              // The outermost strips and rows that a lock allows, as a skip or refine
              // region at the ends of the vector range reads them
              if (edge_reads) begin
                col = ($urandom % 2) ? x - Reach : x + Reach - 2;
                if (chroma_read) row = ($urandom % 2) ? 8 * y - 17 : 8 * y + 24;
                else row = ($urandom % 2) ? 16 * y - 35 : 16 * y + 50;
              end
              // Valid in the cycle after this edge, data WinRdLatency cycles later
              entry.due = tick[c] + longint'(WinRdLatency) + 1;
              entry.data = expected_read(col, row, chroma_read);
              entry.what = $sformatf("mb (%0d,%0d) col %0d row %0d chroma %0d", x, y, col, row,
                                     chroma_read);
              reads[c].push_back(entry);
              win_req[c].rd_valid <= 1'b1;
              win_req[c].rd.col <= (MbXWidth + 2)'(col);
              win_req[c].rd.row <= 13'(row);
              win_req[c].rd.chroma <= chroma_read;
              reads_left[c]--;
              read_count++;
            end
            if (reads_left[c] == 0 && hold_left[c] == 0) begin
              finished[c] = current_pos[c] + 1;
              next_pos[c] = current_pos[c] + 1;
              client_state[c] = ClientIdle;
            end
          end
        endcase

        // Restart: both clients drop their macroblocks and go back to refine's position
        if (restart_request && c == 1 && client_state[0] != ClientLocking &&
            client_state[1] != ClientLocking) begin
          automatic int unsigned back = (client_state[1] == ClientReading) ? current_pos[1] :
              next_pos[1];
          client_state[0] = ClientIdle;
          client_state[1] = ClientIdle;
          next_pos[0] = back;
          next_pos[1] = back;
          finished[0] = back;
          finished[1] = back;
          restart_request = 1'b0;
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired");
    $fatal(1, "tb_kul_refwin: watchdog");
  end

  task automatic start_picture(int unsigned w, int unsigned h);
    @(posedge clk);
    running = 1'b0;
    while (client_state[0] == ClientLocking || client_state[1] == ClientLocking) begin
      @(posedge clk);
    end
    pulse_picture_start(w, h);
  endtask

  task automatic pulse_picture_start(int unsigned w, int unsigned h);
    mbs_w = w;
    mbs_h = h;
    ref_base = addr_t'(40'h20_0000_0000) + addr_t'(($urandom % 1024) * 4096);
    luma = new[256 * w * h];
    chroma = new[128 * w * h];
    foreach (luma[i]) luma[i] = 8'($urandom);
    foreach (chroma[i]) chroma[i] = 8'($urandom);
    u_memory.image.delete();
    for (int i = 0; i < 384 * w * h; i++) begin
      u_memory.image[ref_base+addr_t'(i)] = memory_byte(ref_base + addr_t'(i));
    end
    pic <= '0;
    pic.cmd.frame.ref_base <= ref_base;
    pic.width_mbs <= 9'(w);
    pic.height_mbs <= 9'(h);
    pic.num_mbs <= 16'(w * h);
    pic.p_pic <= 1'b1;
    pic_start <= 1'b1;
    pic_start_cycle = cycle;
    for (int c = 0; c < NumClients; c++) begin
      client_state[c] = ClientIdle;
      next_pos[c] = 0;
      finished[c] = 0;
    end
    build_order(w * h);
    luma_commands = 0;
    @(posedge clk);
    pic_start <= 1'b0;
    running = 1'b1;
  endtask

  // Raster order, with up to six restarts going back as far as eight macroblocks
  function automatic void build_order(int unsigned total);
    int unsigned m = 0;
    int unsigned restarts = 0;
    mb_order.delete();
    while (m < total) begin
      mb_order.push_back(m);
      if (restarts < 6 && ($urandom % 100) < reissue_percent) begin
        m = m - $urandom % ((m < 7) ? m + 1 : 8);
        restarts++;
      end else begin
        m++;
      end
    end
  endfunction

  task automatic wait_picture(int unsigned limit);
    int unsigned waited = 0;
    while (finished[1] < mb_order.size() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (finished[1] < mb_order.size()) begin
      fail($sformatf("picture %0dx%0d stopped at entry %0d of %0d", mbs_w, mbs_h, finished[1],
                     mb_order.size()));
    end
    repeat (4) @(posedge clk);
  endtask

  // Each strip is fetched once when nothing goes back
  task automatic check_single_fetch();
    if (luma_commands != mbs_w * mbs_h) begin
      fail($sformatf("%0d strips fetched for %0d macroblocks", luma_commands, mbs_w * mbs_h));
    end
  endtask

  task automatic report(string name, int unsigned failures_before);
    $display("TEST %s %s", name, (failures == failures_before) ? "PASS" : "FAIL");
  endtask

  int unsigned base_failures;

  initial begin
    pic = '0;
    pic_start = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      lock_wait[c] = 0;
      lock_count[c] = 0;
      next_pos[c] = 0;
      finished[c] = 0;
    end
    mbs_w = 1;
    mbs_h = 1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Narrow pictures, where strips beyond the picture are replicas of the edge
    base_failures = failures;
    for (int w = 1; w <= 3; w++) begin
      for (int h = 1; h <= 4; h += 3) begin
        start_picture(w, h);
        wait_picture(200_000);
        check_single_fetch();
      end
    end
    report("refwin_narrow", base_failures);

    // Wider pictures along whole rows
    base_failures = failures;
    for (int i = 0; i < 6; i++) begin
      start_picture(4 + $urandom % 14, 1 + $urandom % 4);
      wait_picture(400_000);
      check_single_fetch();
    end
    report("refwin_rows", base_failures);

    // Slice restarts going back to the refine position
    base_failures = failures;
    for (int i = 0; i < 6; i++) begin
      start_picture(1 + $urandom % 12, 2 + $urandom % 3);
      for (int r = 0; r < 4; r++) begin
        repeat (200 + $urandom % 1500) @(posedge clk);
        restart_request = 1'b1;
        while (restart_request) @(posedge clk);
      end
      wait_picture(400_000);
    end
    report("refwin_restart", base_failures);

    // Reissued macroblocks: both clients finish the later macroblocks in order, then go
    // back, so the search client goes back while the refine client still reads ahead
    base_failures = failures;
    reissue_percent = 6;
    for (int i = 0; i < 10; i++) begin
      start_picture(1 + $urandom % 14, 2 + $urandom % 3);
      wait_picture(400_000);
    end
    u_memory.latency_min = 150;
    u_memory.latency_max = 250;
    for (int i = 0; i < 4; i++) begin
      start_picture(3 + $urandom % 20, 2);
      wait_picture(800_000);
    end
    u_memory.latency_min = 1;
    u_memory.latency_max = 80;
    reissue_percent = 0;
    report("refwin_reissue", base_failures);

    // A new picture while strips are in flight
    base_failures = failures;
    for (int i = 0; i < 6; i++) begin
      start_picture(3 + $urandom % 10, 2 + $urandom % 3);
      repeat (50 + $urandom % 800) @(posedge clk);
      start_picture(1 + $urandom % 12, 1 + $urandom % 3);
      wait_picture(400_000);
    end
    report("refwin_abort", base_failures);

    // Reset in mid-picture, then a picture from the first cycle after reset
    base_failures = failures;
    for (int i = 0; i < 3; i++) begin
      start_picture(3 + $urandom % 10, 2 + $urandom % 3);
      repeat (100 + $urandom % 1500) @(posedge clk);
      #3 rst_n = 1'b0;
      running = 1'b0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      pulse_picture_start(1 + $urandom % 12, 1 + $urandom % 3);
      wait_picture(400_000);
    end
    report("refwin_reset", base_failures);

    // Reads of both clients at the outermost strips and rows of every lock, on a CIF picture
    base_failures = failures;
    edge_reads = 1'b1;
    start_picture(22, 18);
    wait_picture(2_000_000);
    check_single_fetch();
    edge_reads = 1'b0;
    report("refwin_edge_rows", base_failures);

    // Lock wait at 200 cycles of read latency with 330 cycles a macroblock
    base_failures = failures;
    u_memory.latency_min = 200;
    u_memory.latency_max = 200;
    u_memory.cmd_ready_percent = 100;
    u_memory.data_percent = 100;
    hold_cycles = 330;
    for (int c = 0; c < NumClients; c++) begin
      lock_wait[c] = 0;
      lock_count[c] = 0;
    end
    start_picture(20, 2);
    wait_picture(400_000);
    check_single_fetch();
    $display("refwin_pace: search waits %0.1f and refine %0.1f cycles a lock on average",
             real'(lock_wait[0]) / real'(lock_count[0]), real'(lock_wait[1]) /
             real'(lock_count[1]));
    report("refwin_pace", base_failures);

    // A new picture while a strip command waits for its handshake. Just after a search
    // lock is granted the window fetches ahead of it, so the memory stops taking commands
    // there and the clients stop locking, as start_picture needs.
    base_failures = failures;
    u_memory.latency_min = 1;
    u_memory.latency_max = 80;
    u_memory.data_percent = 80;
    hold_cycles = 0;
    begin
      automatic int unsigned held_starts = 0;
      for (int i = 0; i < 16; i++) begin
        automatic int unsigned waited = 0;
        u_memory.cmd_ready_percent = 70;
        start_picture(10 + $urandom % 10, 2 + $urandom % 3);
        repeat (20 + $urandom % 400) @(posedge clk);
        while (client_state[0] != ClientLocking && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        while (client_state[0] == ClientLocking && waited < 10_000) begin
          @(posedge clk);
          waited++;
        end
        u_memory.cmd_ready_percent = 0;
        running = 1'b0;
        waited = 0;
        while ((client_state[0] == ClientLocking || client_state[1] == ClientLocking) &&
               waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        if (client_state[0] == ClientLocking || client_state[1] == ClientLocking) begin
          u_memory.cmd_ready_percent = 70;
          while (client_state[0] == ClientLocking || client_state[1] == ClientLocking) begin
            @(posedge clk);
          end
        end
        waited = 0;
        while (!(dma_req.cmd_valid && !dma_rsp.cmd_ready) && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        if (dma_req.cmd_valid && !dma_rsp.cmd_ready) held_starts++;
        pulse_picture_start(1 + $urandom % 12, 1 + $urandom % 3);

        // The held command is exempt from the picture checks only within 8 cycles
        u_memory.cmd_ready_percent = 100;
        repeat (4) @(posedge clk);
        u_memory.cmd_ready_percent = 70;
        wait_picture(400_000);
      end
      $display("refwin_start_held_command: %0d of 16 starts with a command held", held_starts);
      if (held_starts == 0) fail("no picture start met a held command");
    end
    report("refwin_start_held_command", base_failures);

    // The stall output was checked in every cycle, and it must have been seen high
    base_failures = failures;
    $display("refwin_stall: %0d cycles with a lock request waiting", stall_cycles);
    if (stall_cycles == 0) fail("win_stall_o never asserted");
    report("refwin_stall", base_failures);

    $display("refwin: %0d reads checked", read_count);
    if (failures != 0) $fatal(1, "tb_kul_refwin: %0d failures", failures);
    $finish;
  end

endmodule
