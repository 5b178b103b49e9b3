// Bus-functional models checked against each other
module tb_bfm;
  import kul_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumIds = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Drop reset after time 0 so that every asynchronous reset sees an edge
  initial #1 rst_n = 1'b0;

  axi_req_t axi_req;
  axi_ax_t drv_aw;
  logic drv_aw_valid = 1'b0;
  axi_w_t drv_w;
  logic drv_w_valid = 1'b0;
  axi_ax_t drv_ar;
  logic drv_ar_valid = 1'b0;
  logic drv_r_ready;
  logic drv_b_ready;

  always_comb begin
    axi_req = '0;
    axi_req.aw = drv_aw;
    axi_req.aw_valid = drv_aw_valid;
    axi_req.w = drv_w;
    axi_req.w_valid = drv_w_valid;
    axi_req.ar = drv_ar;
    axi_req.ar_valid = drv_ar_valid;
    axi_req.r_ready = drv_r_ready;
    axi_req.b_ready = drv_b_ready;
  end
  axi_rsp_t axi_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axis_bs_req_t bs_req;
  axis_bs_rsp_t bs_rsp;

  kul_axi_mem #(
      .Seed(7)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  kul_axi_checker u_axi_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  kul_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  kul_apb_checker u_apb_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  kul_axis_source #(
      .req_t(axis_bs_req_t),
      .rsp_t(axis_bs_rsp_t),
      .Seed (3)
  ) u_source (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (bs_req),
      .rsp_i (bs_rsp)
  );

  kul_axis_sink #(
      .req_t(axis_bs_req_t),
      .rsp_t(axis_bs_rsp_t),
      .Seed (5)
  ) u_sink (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (bs_req),
      .rsp_o (bs_rsp)
  );

  // Small APB completer with random wait states
  logic [31:0] apb_regs[16];
  int unsigned apb_wait_count;
  int unsigned apb_rng = 32'h1234_5678;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rsp <= '0;
      apb_wait_count = 0;
    end else begin
      apb_rsp <= '0;
      if (apb_req.psel && apb_req.penable && !apb_rsp.pready) begin
        apb_rng ^= apb_rng << 13;
        apb_rng ^= apb_rng >> 17;
        apb_rng ^= apb_rng << 5;
        if (apb_rng % 3 == 0) begin
          apb_rsp.pready  <= 1'b1;
          apb_rsp.pslverr <= apb_req.paddr[11:6] != '0;
          apb_rsp.prdata  <= apb_req.pwrite ? 32'h0 : apb_regs[apb_req.paddr[5:2]];
          if (apb_req.pwrite && apb_req.paddr[11:6] == '0) begin
            apb_regs[apb_req.paddr[5:2]] <= apb_req.pwdata;
          end
        end
      end
    end
  end

  // AXI manager driver
  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int unsigned len;
  } burst_t;

  logic [7:0] expected[longint unsigned];
  burst_t read_pending[NumIds][$];
  int unsigned read_beat[NumIds];
  int unsigned writes_pending[NumIds];
  int unsigned data_errors = 0;
  int unsigned error_beats = 0;
  int unsigned error_responses = 0;
  int unsigned interleaves = 0;
  int unsigned completed_reads = 0;
  int last_read_id = -1;
  bit last_read_open = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned ar_cycle = 0;
  longint unsigned first_r_cycle = 0;
  int unsigned rng = 32'hCAFE_F00D;
  int unsigned failures = 0;

  function automatic int unsigned random_word();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic logic [7:0] pattern(longint unsigned addr, int unsigned salt);
    return 8'(addr * 7 + (addr >> 8) * 13 + salt);
  endfunction


  // Response side: check read data against the expected bytes, count write responses
  always @(posedge clk) begin
    cycle++;
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) ar_cycle = cycle;
    if (rst_n && axi_rsp.r_valid && first_r_cycle == 0) first_r_cycle = cycle;
    if (rst_n && axi_rsp.r_valid && axi_req.r_ready) begin
      automatic int id = int'(axi_rsp.r.id);
      if (read_pending[id].size() == 0) begin
        data_errors++;
      end else begin
        automatic burst_t burst = read_pending[id][0];
        if (last_read_open && last_read_id != id) interleaves++;
        if (axi_rsp.r.resp != AxiRespOkay) begin
          error_beats++;
        end else begin
          for (int lane = 0; lane < 16; lane++) begin
            automatic longint unsigned addr = burst.addr + 16 * read_beat[id] + lane;
            automatic logic [7:0] want = expected.exists(addr) ? expected[addr] : 8'h00;
            if (axi_rsp.r.data[8*lane+:8] !== want) data_errors++;
          end
        end
        read_beat[id]++;
        last_read_id   = id;
        last_read_open = !axi_rsp.r.last;
        if (axi_rsp.r.last) begin
          void'(read_pending[id].pop_front());
          read_beat[id] = 0;
          completed_reads++;
        end
      end
    end
    if (rst_n && axi_rsp.b_valid && axi_req.b_ready) begin
      if (writes_pending[axi_rsp.b.id] == 0) data_errors++;
      else writes_pending[axi_rsp.b.id]--;
      if (axi_rsp.b.resp != AxiRespOkay) error_responses++;
    end
  end

  // Ready with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_r_ready <= 1'b0;
      drv_b_ready <= 1'b0;
    end else begin
      drv_r_ready <= random_word() % 4 != 0;
      drv_b_ready <= random_word() % 4 != 0;
    end
  end

  function automatic axi_ax_t make_ax(logic [3:0] id, longint unsigned addr, int unsigned len);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr_t'(addr);
    ax.len = 8'(len);
    ax.size = 3'd4;
    ax.burst = AxiBurstIncr;
    ax.cache = 4'b0011;
    return ax;
  endfunction

  // Drivers change signals at the falling edge, once per step
  task automatic issue_read(logic [3:0] id, longint unsigned addr, int unsigned len);
    burst_t burst;
    burst.id   = id;
    burst.addr = addr;
    burst.len  = len;
    read_pending[id].push_back(burst);
    @(negedge clk);
    drv_ar = make_ax(id, addr, len);
    drv_ar_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    drv_ar_valid = 1'b0;
  endtask

  // Address and data sent from separate processes so W may lead AW
  task automatic issue_write(logic [3:0] id, longint unsigned addr, int unsigned len,
                             int unsigned salt, logic [15:0] strb_mask);
    fork
      begin
        @(negedge clk);
        drv_aw = make_ax(id, addr, len);
        drv_aw_valid = 1'b1;
        do @(posedge clk); while (!axi_rsp.aw_ready);
        @(negedge clk);
        drv_aw_valid = 1'b0;
      end
      begin
        repeat (random_word() % 3) @(posedge clk);
        for (int unsigned beat = 0; beat <= len; beat++) begin
          axi_w_t w;
          w = '0;
          for (int lane = 0; lane < 16; lane++) begin
            w.data[8*lane+:8] = pattern(addr + 16 * beat + lane, salt);
          end
          w.strb = (beat == 0) ? strb_mask : 16'hFFFF;
          w.last = (beat == len);
          @(negedge clk);
          drv_w = w;
          drv_w_valid = 1'b1;
          do @(posedge clk); while (!axi_rsp.w_ready);
        end
        @(negedge clk);
        drv_w_valid = 1'b0;
      end
    join
    for (int unsigned beat = 0; beat <= len; beat++) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (beat != 0 || strb_mask[lane]) begin
          expected[addr+16*beat+lane] = pattern(addr + 16 * beat + lane, salt);
        end
      end
    end
    writes_pending[id]++;
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    forever begin
      automatic int unsigned busy = 0;
      for (int id = 0; id < NumIds; id++) busy += read_pending[id].size() + writes_pending[id];
      if (busy == 0) break;
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        $display("tb_bfm: traffic did not drain");
        break;
      end
    end
  endtask

  function automatic longint unsigned random_burst_addr(longint unsigned base, int unsigned len);
    longint unsigned addr;
    do begin
      addr = base + 16 * (random_word() % 4096);
    end while ((addr % 4096) + 16 * (len + 1) > 4096);
    return addr;
  endfunction

  task automatic report(string name, bit pass);
    $display("TEST %s %s", name, pass ? "PASS" : "FAIL");
    if (!pass) failures++;
  endtask

  // Tests
  initial begin
    logic [31:0] rdata;
    logic slverr;
    bit ok;
    int unsigned baseline;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Faults that the checkers must see (run with +negative +verilator+error+limit+100)
    if ($test$plusargs("negative")) begin
      issue_read(4'd0, 64'h1_0FF0, 1);
      issue_write(4'd1, 64'h2_0000, 3, 1, 16'hFFFF);
      @(negedge clk);
      drv_w = '0;
      drv_w.last = 1'b1;
      drv_w_valid = 1'b1;
      do @(posedge clk); while (!axi_rsp.w_ready);
      @(negedge clk);
      drv_w_valid = 1'b0;
      @(negedge clk);
      drv_aw = make_ax(4'd1, 64'h2_0100, 3);
      drv_aw_valid = 1'b1;
      do @(posedge clk); while (!axi_rsp.aw_ready);
      @(negedge clk);
      drv_aw_valid = 1'b0;
      repeat (300) @(posedge clk);
      $display("checker errors %0d, memory errors %0d", u_axi_checker.errors,
               u_mem.protocol_errors);
      report("axi_checker_negative", u_axi_checker.errors >= 2 && u_mem.protocol_errors >= 1);
      $finish;
    end

    // Random writes then reads across IDs
    for (int n = 0; n < 200; n++) begin
      automatic int unsigned len = random_word() % 16;
      automatic longint unsigned addr = random_burst_addr(64'h1_0000, len);
      issue_write(4'(n % NumIds), addr, len, n, 16'(random_word()) | 16'h0001);
    end
    wait_idle();
    baseline = data_errors;
    fork
      for (int n = 0; n < 300; n++) begin
        automatic int unsigned len = random_word() % 16;
        issue_read(4'(random_word() % NumIds), random_burst_addr(64'h1_0000, len), len);
      end
    join
    wait_idle();
    report("axi_mem_random_traffic",
           data_errors == 0 && completed_reads == 300 &&
           u_axi_checker.errors == 0 && u_mem.protocol_errors == 0);
    report("axi_mem_interleave_across_ids", interleaves > 0);

    // File load with a pitch, then dump back
    begin
      int fd;
      fd = $fopen("bfm_pattern.bin", "wb");
      for (int i = 0; i < 40 * 6; i++) $fwrite(fd, "%c", 8'(i * 5 + 1));
      $fclose(fd);
      u_mem.load_file("bfm_pattern.bin", 40, 64'h20_0000, 40, 5, 64, ok);
      fd = $fopen("bfm_dump.bin", "wb");
      u_mem.dump_file(fd, 64'h20_0000, 40, 5, 64);
      $fclose(fd);
      fd = $fopen("bfm_dump.bin", "rb");
      for (int i = 0; i < 40 * 5; i++) begin
        automatic int value = $fgetc(fd);
        if (value != ((i + 40) * 5 + 1) % 256) ok = 1'b0;
      end
      $fclose(fd);
      if (u_mem.read_byte(64'h20_0000 + 64 + 39) != 8'(119 * 5 + 1)) ok = 1'b0;
      if (u_mem.read_byte(64'h20_0000 + 40) != 8'h00) ok = 1'b0;
      report("axi_mem_load_dump", ok);
    end

    // Fixed read latency with no backpressure
    u_mem.set_read_latency(200, 200);
    u_mem.set_quiet();
    first_r_cycle = 0;
    issue_read(4'd1, 64'h1_0000, 3);
    wait_idle();
    report("axi_mem_fixed_latency", first_r_cycle - ar_cycle == 200);
    u_mem.set_read_latency(4, 40);
    u_mem.set_ready_percent(70);
    u_mem.set_gap_percent(20);

    // Reordering: a long-latency burst on ID 0 is overtaken by ID 1
    u_mem.set_read_latency(300, 300);
    fork
      issue_read(4'd0, 64'h1_0000, 0);
    join
    u_mem.set_read_latency(5, 5);
    first_r_cycle = 0;
    issue_read(4'd1, 64'h1_0100, 0);
    repeat (50) @(posedge clk);
    ok = (read_pending[0].size() == 1) && (read_pending[1].size() == 0);
    wait_idle();
    report("axi_mem_reorder_across_ids", ok && data_errors == 0);
    u_mem.set_read_latency(4, 40);

    // Error injection on reads and writes
    u_mem.set_error_range(64'h3_0000, 64'h3_0100);
    baseline = error_beats;
    issue_read(4'd2, 64'h3_00C0, 7);
    issue_write(4'd3, 64'h3_0000, 1, 77, 16'hFFFF);
    wait_idle();
    ok = (error_beats - baseline == 8) && (error_responses == 1) &&
        (u_mem.read_byte(64'h3_0000) == 0);
    expected.delete(64'h3_0000);
    for (int i = 0; i < 32; i++) expected.delete(64'h3_0000 + i);
    report("axi_mem_error_injection", ok && data_errors == 0);
    u_mem.set_error_range(0, 0);

    // Reset in mid-traffic drops outstanding transactions
    u_mem.set_read_latency(20, 60);
    for (int n = 0; n < 20; n++) issue_read(4'(n % NumIds), 64'h1_0000 + 64 * n, 3);
    @(negedge clk);
    rst_n = 1'b0;
    for (int id = 0; id < NumIds; id++) begin
      read_pending[id].delete();
      read_beat[id] = 0;
      writes_pending[id] = 0;
    end
    repeat (3) @(posedge clk);
    ok = !axi_rsp.r_valid && !axi_rsp.b_valid && !axi_rsp.ar_ready;
    rst_n <= 1'b1;
    baseline = data_errors;
    repeat (200) @(posedge clk);
    ok = ok && (data_errors == baseline);
    issue_read(4'd0, 64'h1_0000, 3);
    wait_idle();
    report("axi_mem_reset_drops", ok && data_errors == baseline);

    // Stream source into sink
    ok = 1'b1;
    for (int n = 0; n < 500; n++) begin
      axis_bs_req_t beat;
      beat = '0;
      beat.tdata = 32'(n * 32'h9E37_79B1);
      beat.tkeep = 4'hF;
      beat.tlast = (n % 7 == 6);
      u_source.push(beat);
    end
    for (int n = 0; n < 500; n++) begin
      axis_bs_req_t beat;
      u_sink.pop(beat);
      if (beat.tdata != 32'(n * 32'h9E37_79B1) || beat.tlast != (n % 7 == 6)) ok = 1'b0;
    end
    report("axis_source_sink", ok && u_sink.errors == 0);

    // APB master against a completer with wait states
    ok = 1'b1;
    for (int n = 0; n < 16; n++) begin
      u_apb.write(12'(4 * n), 32'(n * 16'h1111), slverr);
      if (slverr) ok = 1'b0;
    end
    for (int n = 0; n < 16; n++) begin
      u_apb.read(12'(4 * n), rdata, slverr);
      if (slverr || rdata != 32'(n * 16'h1111)) ok = 1'b0;
    end
    u_apb.read(12'h100, rdata, slverr);
    if (!slverr) ok = 1'b0;
    report("apb_master", ok && u_apb_checker.errors == 0);

    report("bfm_protocol",
           u_axi_checker.errors == 0 && u_apb_checker.errors == 0 &&
           u_mem.protocol_errors == 0 && u_apb.errors == 0);
    if (failures != 0) $fatal(1, "tb_bfm: %0d tests failed", failures);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST tb_bfm_watchdog FAIL");
    $fatal(1, "tb_bfm: watchdog");
  end

endmodule
