// kul_dma against the AXI memory model: random traffic, errors, reset and bursts in flight
module tb_kul_dma;
  import kul_pkg::*;

  localparam cfg_t Cfg = EncCfg;
  localparam int unsigned NumClients = 2;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned ReadWords = 4096;
  localparam int unsigned WriteWords = 1024;
  localparam int unsigned WatchdogCycles = 3_000_000;

  typedef longint unsigned word_t;

  typedef struct {
    addr_t addr;
    int unsigned len;
  } command_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  dma_rd_req_t rd_req [NumClients];
  dma_rd_rsp_t rd_rsp [NumClients];
  dma_wr_req_t wr_req [NumClients];
  dma_wr_rsp_t wr_rsp [NumClients];
  logic error;

  always #5 clk = !clk;

  kul_dma #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .axi_req_o(axi_req),
    .axi_rsp_i(axi_rsp),
    .src_req_i(rd_req[0]),
    .src_rsp_o(rd_rsp[0]),
    .ref_req_i(rd_req[1]),
    .ref_rsp_o(rd_rsp[1]),
    .rec_req_i(wr_req[0]),
    .rec_rsp_o(wr_rsp[0]),
    .bs_req_i (wr_req[1]),
    .bs_rsp_o (wr_rsp[1]),
    .error_o  (error)
  );

  kul_axi_mem #(
    .Seed(7)
  ) u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .axi_req_i(axi_req),
    .axi_rsp_o(axi_rsp)
  );

  kul_axi_checker u_check (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .axi_req_i(axi_req),
    .axi_rsp_i(axi_rsp)
  );

  // Regions
  function automatic addr_t read_base(int client);
    return 40'h01_0000_0000 + addr_t'(client) * 40'h10_0000;
  endfunction

  function automatic addr_t write_base(int client);
    return 40'h02_0000_0000 + addr_t'(client) * 40'h10_0000;
  endfunction

  function automatic beat_t pattern(word_t word);
    logic [31:0] w;
    w = word[31:0];
    return {w ^ 32'h9E37_79B9, ~w, w * 32'h0100_0193, w + 32'h1357_9BDF};
  endfunction

  // Knobs
  int unsigned cmd_percent = 60;
  int unsigned ready_percent = 70;
  int unsigned data_percent = 70;
  int unsigned max_len = 255;
  bit whole_bursts = 1'b0;
  addr_t err_lo = '0;
  addr_t err_hi = '0;

  // Scoreboard
  int unsigned failures = 0;
  int unsigned rd_left [NumClients];
  int unsigned wr_left [NumClients];
  command_t rd_exp [NumClients][$];
  int unsigned rd_beat [NumClients];
  command_t wr_gen [NumClients][$];
  command_t wr_exp [NumClients][$];
  int unsigned wr_beat [NumClients];
  beat_t exp_mem [word_t];
  longint unsigned rd_beats_seen = 0;
  longint unsigned rd_err_beats = 0;
  longint unsigned wr_resps_seen = 0;
  longint unsigned wr_err_resps = 0;
  longint unsigned cycle = 0;

  task automatic fail(string message);
    failures++;
    if (failures < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // Independent burst split: does the burst holding beat `beat` of the command hit errors
  function automatic bit beat_in_error(command_t cmd, int unsigned beat);
    addr_t start = cmd.addr;
    int unsigned first = 0;
    int unsigned remaining = cmd.len + 1;
    while (remaining != 0) begin
      int unsigned page_left = (4096 - int'(start[11:0])) / BeatBytes;
      int unsigned beats = remaining;
      if (beats > 16) beats = 16;
      if (beats > page_left) beats = page_left;
      if (beat < first + beats) begin
        return (err_hi > err_lo) && (start < err_hi) &&
            (start + addr_t'(beats * BeatBytes) > err_lo);
      end
      start += addr_t'(beats * BeatBytes);
      first += beats;
      remaining -= beats;
    end
    return 1'b0;
  endfunction

  function automatic bit command_in_error(command_t cmd);
    for (int unsigned beat = 0; beat <= cmd.len; beat++) begin
      if (beat_in_error(cmd, beat)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned random_len();
    int unsigned pick = $urandom % 100;
    int unsigned len;
    if (whole_bursts) return 15;
    if (pick < 50) len = $urandom % 8;
    else if (pick < 85) len = $urandom % 41;
    else len = $urandom % 256;
    return (len > max_len) ? max_len : len;
  endfunction

  function automatic dma_cmd_t random_cmd(addr_t base, int unsigned words);
    dma_cmd_t cmd;
    int unsigned len = random_len();
    int unsigned word = $urandom % (words - len);
    if (whole_bursts) word = word & ~32'hF;
    cmd.addr = base + addr_t'(word) * BeatBytes;
    cmd.len = 8'(len);
    return cmd;
  endfunction

  // Read clients
  for (genvar c = 0; c < NumClients; c++) begin : g_rd
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_req[c] <= '0;
        rd_exp[c].delete();
        rd_beat[c] = 0;
      end else begin
        if (rd_req[c].cmd_valid && rd_rsp[c].cmd_ready) begin
          rd_exp[c].push_back('{rd_req[c].cmd.addr, int'(rd_req[c].cmd.len)});
        end
        if (!rd_req[c].cmd_valid || rd_rsp[c].cmd_ready) begin
          if (rd_left[c] != 0 && ($urandom % 100) < cmd_percent) begin
            rd_req[c].cmd_valid <= 1'b1;
            rd_req[c].cmd <= random_cmd(read_base(c), ReadWords);
            rd_left[c]--;
          end else begin
            rd_req[c].cmd_valid <= 1'b0;
          end
        end

        if (rd_rsp[c].data_valid && rd_req[c].data_ready) begin
          if (rd_exp[c].size() == 0) begin
            fail($sformatf("client %0d read beat with no command", c));
          end else begin
            automatic command_t cmd = rd_exp[c][0];
            automatic addr_t addr = cmd.addr + addr_t'(rd_beat[c] * BeatBytes);
            automatic bit bad = beat_in_error(cmd, rd_beat[c]);
            rd_beats_seen++;
            if (bad) rd_err_beats++;
            if (rd_rsp[c].data_err != bad) begin
              fail($sformatf("client %0d beat at %h data_err %0d", c, addr, rd_rsp[c].data_err));
            end
            if (!bad && rd_rsp[c].data != pattern(word_t'(addr) >> 4)) begin
              fail($sformatf("client %0d beat at %h data %h", c, addr, rd_rsp[c].data));
            end
            if (rd_rsp[c].data_last != (rd_beat[c] == cmd.len)) begin
              fail($sformatf("client %0d beat %0d of %0d last %0d", c, rd_beat[c], cmd.len + 1,
                             rd_rsp[c].data_last));
            end
            if (rd_beat[c] == cmd.len) begin
              void'(rd_exp[c].pop_front());
              rd_beat[c] = 0;
            end else begin
              rd_beat[c]++;
            end
          end
        end
        rd_req[c].data_ready <= ($urandom % 100) < ready_percent;
      end
    end
  end

  // Write clients
  for (genvar c = 0; c < NumClients; c++) begin : g_wr
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_req[c] <= '0;
        wr_gen[c].delete();
        wr_exp[c].delete();
        wr_beat[c] = 0;
      end else begin
        // Commands
        if (wr_req[c].cmd_valid && wr_rsp[c].cmd_ready) begin
          wr_exp[c].push_back('{wr_req[c].cmd.addr, int'(wr_req[c].cmd.len)});
        end
        if (!wr_req[c].cmd_valid || wr_rsp[c].cmd_ready) begin
          if (wr_left[c] != 0 && ($urandom % 100) < cmd_percent) begin
            automatic dma_cmd_t cmd = random_cmd(write_base(c), WriteWords);
            wr_req[c].cmd_valid <= 1'b1;
            wr_req[c].cmd <= cmd;
            wr_gen[c].push_back('{cmd.addr, int'(cmd.len)});
            wr_left[c]--;
          end else begin
            wr_req[c].cmd_valid <= 1'b0;
          end
        end

        // Beats in command order
        if (wr_req[c].data_valid && wr_rsp[c].data_ready) begin
          automatic command_t cmd = wr_gen[c][0];
          automatic word_t word = word_t'(cmd.addr + addr_t'(wr_beat[c] * BeatBytes)) >> 4;
          if (!beat_in_error(cmd, wr_beat[c])) begin
            automatic beat_t merged = exp_mem.exists(word) ? exp_mem[word] : '0;
            for (int lane = 0; lane < BeatBytes; lane++) begin
              if (wr_req[c].strb[lane]) merged[8*lane+:8] = wr_req[c].data[8*lane+:8];
            end
            exp_mem[word] = merged;
          end
          if (wr_beat[c] == cmd.len) begin
            void'(wr_gen[c].pop_front());
            wr_beat[c] = 0;
          end else begin
            wr_beat[c]++;
          end
        end
        if (!wr_req[c].data_valid || wr_rsp[c].data_ready) begin
          if (wr_gen[c].size() != 0 && ($urandom % 100) < data_percent) begin
            wr_req[c].data_valid <= 1'b1;
            wr_req[c].data <= {$urandom, $urandom, $urandom, $urandom};
            wr_req[c].strb <= (($urandom % 4) == 0) ? strb_t'($urandom) : '1;
            wr_req[c].data_last <= (wr_beat[c] == wr_gen[c][0].len);
          end else begin
            wr_req[c].data_valid <= 1'b0;
          end
        end

        // Responses
        if (wr_rsp[c].resp_valid && wr_req[c].resp_ready) begin
          if (wr_exp[c].size() == 0) begin
            fail($sformatf("client %0d write response with no command", c));
          end else begin
            automatic bit bad = command_in_error(wr_exp[c][0]);
            wr_resps_seen++;
            if (bad) wr_err_resps++;
            if (wr_rsp[c].resp_err != bad) begin
              fail($sformatf("client %0d write at %h resp_err %0d", c, wr_exp[c][0].addr,
                             wr_rsp[c].resp_err));
            end
            void'(wr_exp[c].pop_front());
          end
        end
        wr_req[c].resp_ready <= ($urandom % 100) < ready_percent;
      end
    end
  end

  // Error pulse one cycle after each error response is taken
  logic error_expected_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_expected_q <= 1'b0;
    end else begin
      cycle++;
      if (error != error_expected_q) begin
        fail($sformatf("error_o %0d, expected %0d", error, error_expected_q));
      end
      error_expected_q <= (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last &&
                           axi_rsp.r.resp != AxiRespOkay) ||
          (axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b.resp != AxiRespOkay);
    end
  end

  // Bursts in flight, seen at the memory
  int reads_in_flight = 0;
  int writes_in_flight = 0;
  int max_reads_in_flight = 0;
  int max_writes_in_flight = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_flight = 0;
      writes_in_flight = 0;
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) reads_in_flight++;
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) reads_in_flight--;
      if (axi_req.aw_valid && axi_rsp.aw_ready) writes_in_flight++;
      if (axi_rsp.b_valid && axi_req.b_ready) writes_in_flight--;
      if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
      if (writes_in_flight > max_writes_in_flight) max_writes_in_flight = writes_in_flight;
    end
  end

  // Ready and valid stay low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClients; c++) begin
        if (rd_rsp[c].cmd_ready || wr_rsp[c].cmd_ready || wr_rsp[c].data_ready) begin
          fail("client port ready during reset");
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired");
    $fatal(1, "tb_kul_dma: watchdog");
  end

  // Memory image
  task automatic fill_read_regions();
    for (int c = 0; c < NumClients; c++) begin
      for (int unsigned word = 0; word < ReadWords; word++) begin
        word_t index = (word_t'(read_base(c)) >> 4) + word_t'(word);
        u_mem.mem[index] = pattern(index);
      end
    end
  endtask

  task automatic clear_write_regions();
    for (int c = 0; c < NumClients; c++) begin
      for (int unsigned word = 0; word < WriteWords; word++) begin
        word_t index = (word_t'(write_base(c)) >> 4) + word_t'(word);
        if (u_mem.mem.exists(index)) u_mem.mem.delete(index);
      end
    end
    exp_mem.delete();
  endtask

  function automatic bit drained();
    for (int c = 0; c < NumClients; c++) begin
      if (rd_left[c] != 0 || wr_left[c] != 0 || rd_exp[c].size() != 0 ||
          wr_gen[c].size() != 0 || wr_exp[c].size() != 0 || rd_req[c].cmd_valid ||
          wr_req[c].cmd_valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic start_traffic(int unsigned reads, int unsigned writes);
    for (int c = 0; c < NumClients; c++) begin
      rd_left[c] = reads;
      wr_left[c] = writes;
    end
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned waited = 0;
    while (!drained() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!drained()) fail("traffic did not drain");
    repeat (20) @(posedge clk);
  endtask

  task automatic check_memory();
    foreach (exp_mem[word]) begin
      beat_t seen = u_mem.mem.exists(word) ? u_mem.mem[word] : '0;
      if (seen != exp_mem[word]) begin
        fail($sformatf("memory word %h is %h, expected %h", word << 4, seen, exp_mem[word]));
      end
    end
  endtask

  task automatic report(string name, int unsigned failures_before);
    bit ok = (failures == failures_before) && (u_check.errors == 0) &&
        (u_mem.protocol_errors == 0);
    $display("TEST %s %s", name, ok ? "PASS" : "FAIL");
  endtask

  task automatic set_error_window(addr_t low, addr_t high);
    err_lo = low;
    err_hi = high;
    u_mem.set_error_range(longint'(low), longint'(high));
  endtask

  int unsigned base_failures;

  initial begin
    for (int c = 0; c < NumClients; c++) begin
      rd_left[c] = 0;
      wr_left[c] = 0;
    end
    #1 rst_n = 1'b0;
    fill_read_regions();
    u_mem.set_read_latency(1, 80);
    u_mem.set_write_latency(1, 40);
    u_mem.set_ready_percent(60);
    u_mem.set_gap_percent(25);
    u_mem.set_interleave(1'b1);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random traffic on all four clients
    base_failures = failures;
    set_error_window('0, '0);
    start_traffic(400, 250);
    wait_drained(600_000);
    check_memory();
    if (rd_beats_seen == 0 || wr_resps_seen == 0) fail("no traffic");
    $display("dma_random: %0d read beats, %0d write responses, %0d cycles", rd_beats_seen,
             wr_resps_seen, cycle);
    report("dma_random", base_failures);

    // Error responses on part of every region
    base_failures = failures;
    rd_beats_seen = 0;
    wr_resps_seen = 0;
    max_len = 40;
    set_error_window(read_base(0) + 40'h2000, read_base(0) + 40'h6000);
    start_traffic(150, 0);
    wait_drained(300_000);
    set_error_window(read_base(1) + 40'h0800, read_base(1) + 40'h8000);
    start_traffic(150, 0);
    wait_drained(300_000);
    set_error_window(write_base(0) + 40'h1000, write_base(1) + 40'h1000);
    start_traffic(0, 150);
    wait_drained(300_000);
    check_memory();
    $display("dma_errors: %0d error read beats, %0d error write responses", rd_err_beats,
             wr_err_resps);
    if (rd_err_beats == 0 || wr_err_resps == 0) fail("no errors were injected");
    set_error_window('0, '0);
    max_len = 255;
    report("dma_errors", base_failures);

    // Reset in mid-traffic, then traffic from the first cycle after reset
    base_failures = failures;
    for (int round = 0; round < 3; round++) begin
      start_traffic(300, 200);
      repeat (500 + ($urandom % 3000)) @(posedge clk);
      #3 rst_n = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        rd_left[c] = 0;
        wr_left[c] = 0;
      end
      repeat (4) @(posedge clk);
      clear_write_regions();
      #3 rst_n = 1'b1;
      start_traffic(60, 40);
      wait_drained(300_000);
      check_memory();
    end
    report("dma_reset", base_failures);

    // Bursts in flight at 200 cycles of read latency
    base_failures = failures;
    whole_bursts = 1'b1;
    cmd_percent = 100;
    ready_percent = 100;
    data_percent = 100;
    u_mem.set_read_latency(200, 200);
    u_mem.set_write_latency(200, 200);
    u_mem.set_quiet();
    max_reads_in_flight = 0;
    max_writes_in_flight = 0;
    begin
      automatic longint unsigned start_cycle = cycle;
      automatic longint unsigned start_beats = rd_beats_seen;
      start_traffic(200, 100);
      wait_drained(300_000);
      $display("dma_outstanding: %0d read bursts and %0d write bursts in flight at most",
               max_reads_in_flight, max_writes_in_flight);
      $display("dma_outstanding: %0.2f read beats per cycle",
               real'(rd_beats_seen - start_beats) / real'(cycle - start_cycle));
    end
    if (max_reads_in_flight < int'(Cfg.rd_outstanding)) fail("too few reads in flight");
    if (max_writes_in_flight < int'(Cfg.wr_outstanding)) fail("too few writes in flight");
    check_memory();
    report("dma_outstanding", base_failures);

    if (failures != 0 || u_check.errors != 0 || u_mem.protocol_errors != 0) begin
      $fatal(1, "tb_kul_dma: %0d failures", failures);
    end
    $finish;
  end

endmodule
