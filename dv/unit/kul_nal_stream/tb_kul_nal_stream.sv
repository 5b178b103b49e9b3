// Unit testbench of kul_nal_stream: packer-style chunks in, NAL packets checked at the port
module tb_kul_nal_stream;
  import kul_pkg::*;

  localparam logic [2:0] CtlData = 3'd0;
  localparam logic [2:0] CtlMark = 3'd2;
  localparam logic [2:0] CtlFlush = 3'd3;
  localparam logic [2:0] CtlSliceEnd = 3'd4;
  localparam int Watchdog = 2_000_000;

  // Set at its declaration, because a random start of 1 and a later write of 0 would give a
  // falling edge at time 0 and an extra $urandom draw that shifts the stimulus
  logic clk = 1'b0;
  logic rst_n;
  logic pic_start;
  logic in_valid;
  logic in_ready;
  logic [3:0] in_count;
  logic [7:0][7:0] in_bytes;
  logic [2:0] in_ctl;
  logic fill_valid;
  logic fill_ready;
  logic [4:0] fill_count;
  logic stop;
  axis_bs_req_t bs_req;
  axis_bs_rsp_t bs_rsp;
  logic [31:0] pic_offset;
  logic mark;
  logic [31:0] mark_bytes;
  logic flush_done;
  logic [31:0] flush_bytes;

  kul_nal_stream #(
    .Cfg(IntraCfg)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .pic_start_i  (pic_start),
    .in_valid_i   (in_valid),
    .in_ready_o   (in_ready),
    .in_count_i   (in_count),
    .in_bytes_i   (in_bytes),
    .in_ctl_i     (in_ctl),
    .fill_valid_i (fill_valid),
    .fill_ready_o (fill_ready),
    .fill_count_i (fill_count),
    .stop_i       (stop),
    .bs_req_o     (bs_req),
    .bs_rsp_i     (bs_rsp),
    .pic_offset_o (pic_offset),
    .mark_o       (mark),
    .mark_bytes_o (mark_bytes),
    .flush_done_o (flush_done),
    .flush_bytes_o(flush_bytes)
  );

  always #1 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_kul_nal_stream: watchdog");
  end

  // The input handshake as the DUT saw it in the cycle that just ended
  logic in_taken;
  logic fill_taken;
  always @(posedge clk) in_taken <= in_valid && in_ready;
  always @(posedge clk) fill_taken <= fill_valid && fill_ready;

  // Sink: packets as they leave the port
  typedef byte unsigned bytes_t[$];

  bytes_t packets[$];
  bit packet_user[$];
  bit packet_cut[$];
  int packet_end_cycle[$];
  bytes_t current;
  bit current_user;
  bit current_started;
  int errors;
  int ready_percent;
  int beats_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      current = {};
      current_started = 0;
    end else if (bs_req.tvalid && bs_rsp.tready) begin
      beats_total++;
      if (!current_started) current_user = bs_req.tuser;
      else if (bs_req.tuser) begin
        $display("tb_kul_nal_stream: tuser inside a packet");
        errors++;
      end
      current_started = 1;
      for (int i = 0; i < 4; i++) begin
        if (bs_req.tkeep[i]) current.push_back(bs_req.tdata[8*i+:8]);
      end
      if (bs_req.tlast) begin
        packets.push_back(current);
        packet_user.push_back(current_user);
        packet_cut.push_back(bs_req.tkeep == '0);
        packet_end_cycle.push_back(cycle);
        current = {};
        current_started = 0;
      end
    end
  end

  // Port rules: nothing moves in reset, tkeep contiguous and nonzero except on a cut
  always @(posedge clk) begin
    if (!rst_n && bs_req.tvalid) begin
      $display("tb_kul_nal_stream: tvalid during reset");
      errors++;
    end
    if (rst_n && bs_req.tvalid && bs_req.tkeep != 4'h0 && bs_req.tkeep != 4'h1 &&
        bs_req.tkeep != 4'h3 && bs_req.tkeep != 4'h7 && bs_req.tkeep != 4'hf) begin
      $display("tb_kul_nal_stream: tkeep %b", bs_req.tkeep);
      errors++;
    end
    if (rst_n && bs_req.tvalid && !bs_req.tlast && bs_req.tkeep != 4'hf) begin
      $display("tb_kul_nal_stream: short beat without tlast");
      errors++;
    end
  end

  always @(negedge clk) begin
    bs_rsp.tready = ($urandom_range(99) < ready_percent);
  end

  int marks;
  int flushes;
  logic [31:0] last_mark_bytes;
  logic [31:0] last_flush_bytes;
  int flush_cycle;
  always @(posedge clk) begin
    if (rst_n && mark) begin
      marks++;
      last_mark_bytes = mark_bytes;
    end
    if (rst_n && flush_done) begin
      flushes++;
      last_flush_bytes = flush_bytes;
      flush_cycle = cycle;
    end
  end

  // A NAL unit as the packer gives it: start code, header byte, payload with emulation
  // prevention and a nonzero last byte
  function automatic bytes_t make_nal(int length, bit filler);
    bytes_t nal;
    int zeros;
    nal = '{8'h00, 8'h00, 8'h00, 8'h01};
    nal.push_back(filler ? 8'h0c : 8'h65);
    zeros = 0;
    for (int i = 0; i < length; i++) begin
      byte unsigned value;
      if (filler) value = (i == length - 1) ? 8'h80 : 8'hff;
      else if (i == length - 1) value = 8'(1 + $urandom_range(254));
      else if ($urandom_range(3) == 0) value = 8'h00;
      else value = 8'($urandom_range(255));
      if (zeros == 2 && value <= 8'h03) begin
        nal.push_back(8'h03);
        zeros = 0;
      end
      nal.push_back(value);
      zeros = (value == 8'h00) ? ((zeros == 2) ? 2 : zeros + 1) : 0;
    end
    return nal;
  endfunction

  // Inputs change on the falling edge, so the DUT samples them settled
  task automatic send_chunk(bytes_t chunk, logic [2:0] ctl);
    in_valid = 1'b1;
    in_ctl   = ctl;
    in_count = 4'(chunk.size());
    for (int i = 0; i < 8; i++) in_bytes[i] = (i < chunk.size()) ? chunk[i] : 8'h00;
    do @(negedge clk); while (!in_taken);
    in_valid = 1'b0;
    in_bytes = 'x;
    while ($urandom_range(3) == 0) @(negedge clk);
  endtask

  task automatic send_control(logic [2:0] ctl);
    bytes_t none;
    send_chunk(none, ctl);
  endtask

  // A filler body goes through the filler port, up to 16 bytes at a time
  task automatic send_fill(int count);
    fill_valid = 1'b1;
    fill_count = 5'(count);
    do @(negedge clk); while (!fill_taken);
    fill_valid = 1'b0;
    while ($urandom_range(3) == 0) @(negedge clk);
  endtask

  task automatic send_nal(bytes_t nal);
    int pos;
    send_chunk(nal[0:4], CtlData);
    pos = 5;
    if (nal[4] == 8'h0c) begin
      while (pos < nal.size() - 1) begin
        int length;
        length = 1 + $urandom_range(15);
        if (pos + length > nal.size() - 1) length = nal.size() - 1 - pos;
        send_fill(length);
        pos += length;
      end
    end
    while (pos < nal.size()) begin
      int length;
      length = 1 + $urandom_range(5);
      if (pos + length > nal.size()) length = nal.size() - pos;
      send_chunk(nal[pos:pos+length-1], CtlData);
      pos += length;
    end
  endtask

  task automatic start_picture();
    @(negedge clk);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
  endtask

  task automatic wait_flush(int since);
    while (flushes == since) @(negedge clk);
  endtask

  // Compare the packets of one picture with the nal_units sent
  task automatic check_picture(string name, bytes_t nal_units[$], int first_packet);
    int bytes;
    bytes = 0;
    if (packets.size() != first_packet + nal_units.size()) begin
      $display("%s: %0d packets, %0d expected", name, packets.size() - first_packet,
               nal_units.size());
      errors++;
      return;
    end
    foreach (nal_units[u]) begin
      int p = first_packet + u;
      bytes += nal_units[u].size();
      if (packets[p] != nal_units[u]) begin
        $display("%s: packet %0d differs (%0d bytes, %0d expected)", name, u, packets[p].size(),
                 nal_units[u].size());
        errors++;
      end
      if (packet_user[p] != (u == 0)) begin
        $display("%s: packet %0d tuser %0d", name, u, packet_user[p]);
        errors++;
      end
      if (packet_cut[p]) begin
        $display("%s: packet %0d cut", name, u);
        errors++;
      end
    end
    if (last_flush_bytes != 32'(bytes)) begin
      $display("%s: flush bytes %0d, %0d expected", name, last_flush_bytes, bytes);
      errors++;
    end
  endtask

  // Pictures of random nal_units, a mark after the slices and an optional filler unit
  task automatic run_pictures(string name, int pictures, int ready);
    int errors_before;
    errors_before = errors;
    ready_percent = ready;
    for (int p = 0; p < pictures; p++) begin
      bytes_t nal_units[$];
      int first_packet;
      int flush_count;
      int slice_bytes;
      first_packet = packets.size();
      flush_count  = flushes;
      start_picture();
      for (int u = 0; u < 1 + $urandom_range(5); u++) begin
        nal_units.push_back(make_nal($urandom_range(40), 0));
        send_nal(nal_units[$]);
      end
      slice_bytes = 0;
      foreach (nal_units[u]) slice_bytes += nal_units[u].size();
      send_control(CtlMark);
      if (last_mark_bytes != 32'(slice_bytes)) begin
        $display("%s: mark bytes %0d, %0d expected", name, last_mark_bytes, slice_bytes);
        errors++;
      end
      if ($urandom_range(1) == 0) begin
        nal_units.push_back(make_nal(1 + $urandom_range(60), 1));
        send_nal(nal_units[$]);
      end
      send_control(CtlFlush);
      wait_flush(flush_count);
      check_picture(name, nal_units, first_packet);
    end
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // A flush in the middle of a picture ends the unit without any further input
  task automatic run_unit_flush(string name);
    int errors_before;
    bytes_t unit;
    int first_packet;
    int flush_count;
    int sent_cycle;
    errors_before = errors;
    ready_percent = 100;
    first_packet  = packets.size();
    start_picture();
    for (int u = 0; u < 3; u++) begin
      unit = make_nal(10 + $urandom_range(40), 0);
      flush_count = flushes;
      send_nal(unit);
      send_control(CtlFlush);
      sent_cycle = cycle;
      wait_flush(flush_count);
      repeat (4) @(negedge clk);
      if (packets.size() != first_packet + u + 1 || packets[$] != unit) begin
        $display("%s: unit %0d not out after its flush", name, u);
        errors++;
      end else if (packet_end_cycle[$] - sent_cycle > 8) begin
        $display("%s: unit %0d ended %0d cycles after its flush", name, u,
                 packet_end_cycle[$] - sent_cycle);
        errors++;
      end
      repeat ($urandom_range(20)) @(negedge clk);
    end
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Slices of one row each: a slice end closes its packet without further input, and a
  // picture of short slices under heavy backpressure still ends with its one flush
  task automatic run_slice_ends(string name, int pictures);
    int errors_before;
    errors_before = errors;
    for (int p = 0; p < pictures; p++) begin
      bytes_t nal_units[$];
      int first_packet;
      int flush_count;
      ready_percent = (p % 2 == 0) ? 100 : 30;
      first_packet  = packets.size();
      flush_count   = flushes;
      start_picture();
      for (int u = 0; u < 2 + $urandom_range(4); u++) begin
        nal_units.push_back(make_nal(1 + $urandom_range(40), 0));
        send_nal(nal_units[$]);
        send_control(CtlSliceEnd);
        if (ready_percent == 100) begin
          repeat (8) @(negedge clk);
          if (packets.size() != first_packet + u + 1) begin
            $display("%s: slice %0d not out after its slice end", name, u);
            errors++;
          end
        end
      end
      send_control(CtlMark);
      if ($urandom_range(1) == 0) begin
        nal_units.push_back(make_nal(1 + $urandom_range(60), 1));
        send_nal(nal_units[$]);
      end
      send_control(CtlFlush);
      wait_flush(flush_count);
      check_picture(name, nal_units, first_packet);
    end
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Abort: the open packet ends with one empty tlast beat, the rest of the picture is
  // dropped, and the next picture comes out whole
  task automatic run_abort(string name, int rounds);
    int errors_before;
    int cuts;
    errors_before = errors;
    cuts = 0;
    for (int r = 0; r < rounds; r++) begin
      bytes_t nal_units[$];
      int first_packet;
      int flush_count;
      int stop_after;
      int chunks;
      int stop_cycle;
      bit stopped;
      ready_percent = (r % 2 == 0) ? 100 : 60;
      first_packet  = packets.size();
      flush_count   = flushes;
      start_picture();
      for (int u = 0; u < 4; u++) nal_units.push_back(make_nal(20 + $urandom_range(40), 0));
      stop_after = 2 + $urandom_range(40);
      chunks = 0;
      stopped = 0;
      stop_cycle = 0;
      foreach (nal_units[u]) begin
        int pos;
        pos = 0;
        while (pos < nal_units[u].size()) begin
          int length;
          length = (pos == 0) ? 5 : 1 + $urandom_range(5);
          if (pos + length > nal_units[u].size()) length = nal_units[u].size() - pos;
          if (chunks == stop_after) begin
            // Let the port drain a little so a packet is open, then stop
            repeat ($urandom_range(6)) @(negedge clk);
            stop = 1'b1;
            stopped = 1;
            stop_cycle = cycle + 1;
          end
          send_chunk(nal_units[u][pos:pos+length-1], CtlData);
          chunks++;
          pos += length;
        end
      end
      send_control(CtlMark);
      send_control(CtlFlush);
      wait_flush(flush_count);
      repeat (20) @(negedge clk);
      // Every packet but a cut last one is a whole unit, a cut one is a prefix of its unit
      for (int p = first_packet; p < packets.size(); p++) begin
        int u = p - first_packet;
        if (u >= nal_units.size()) begin
          $display("%s: extra packet", name);
          errors++;
        end else if (packet_cut[p]) begin
          cuts++;
          if (p != packets.size() - 1) begin
            $display("%s: packet after the cut", name);
            errors++;
          end
          if (packets[p].size() >= nal_units[u].size() ||
              packets[p] != nal_units[u][0:packets[p].size()-1]) begin
            $display("%s: cut packet %0d is not a prefix of its unit", name, u);
            errors++;
          end
          if (ready_percent == 100 && packet_end_cycle[p] - stop_cycle > 4) begin
            $display("%s: cut beat %0d cycles after the stop", name,
                     packet_end_cycle[p] - stop_cycle);
            errors++;
          end
        end else if (packets[p] != nal_units[u]) begin
          $display("%s: packet %0d differs", name, u);
          errors++;
        end
      end
      if (current_started) begin
        $display("%s: packet left open after the abort", name);
        errors++;
      end
      stop = 1'b0;
      repeat (3) @(negedge clk);
      // The next picture is whole
      run_pictures_quiet(name);
    end
    // The stop points are drawn so that most rounds stop inside an open packet
    if (cuts < rounds / 2) begin
      $display("%s: only %0d of %0d rounds cut a packet", name, cuts, rounds);
      errors++;
    end
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  task automatic run_pictures_quiet(string name);
    bytes_t nal_units[$];
    int first_packet;
    int flush_count;
    first_packet = packets.size();
    flush_count  = flushes;
    start_picture();
    for (int u = 0; u < 2; u++) begin
      nal_units.push_back(make_nal($urandom_range(30), 0));
      send_nal(nal_units[$]);
    end
    send_control(CtlMark);
    send_control(CtlFlush);
    wait_flush(flush_count);
    check_picture(name, nal_units, first_packet);
  endtask

  // Reset in the middle of a picture: the port goes quiet at once and a picture sent
  // right after reset comes out whole
  task automatic run_reset(string name);
    int errors_before;
    bytes_t unit;
    errors_before = errors;
    ready_percent = 70;
    start_picture();
    unit = make_nal(200, 0);
    fork
      send_nal(unit);
      begin
        repeat (30) @(negedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_pictures_quiet(name);
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  initial begin
    // This process forks, so Verilator gives it a generator of its own, seeded from
    // +verilator+seed, which $urandom(7) leaves alone
    void'($urandom(7));
    process::self().srandom(7);
    rst_n = 1'b0;
    pic_start = 1'b0;
    in_valid = 1'b0;
    in_ctl = CtlData;
    fill_valid = 1'b0;
    fill_count = '0;
    in_count = '0;
    in_bytes = '0;
    stop = 1'b0;
    bs_rsp = '0;
    ready_percent = 100;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    run_pictures("nal_stream_units", 20, 100);
    run_pictures("nal_stream_backpressure", 40, 35);
    run_unit_flush("nal_stream_unit_flush");
    run_slice_ends("nal_stream_slice_end", 20);
    run_abort("nal_stream_abort", 12);
    run_reset("nal_stream_reset");

    if (errors != 0) $fatal(1, "tb_kul_nal_stream: %0d errors", errors);
    $display("tb_kul_nal_stream: %0d beats", beats_total);
    $display("tb_kul_nal_stream: end at %0t", $time);
    $finish;
  end

endmodule
