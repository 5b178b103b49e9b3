// Unit testbench of kul_mb_ctrl with behavioural models of the units around it
module tb_kul_mb_ctrl;
  import kul_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned MaxInFlight = 6;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic done_valid;
  logic done_ready;
  done_rec_t done;
  pic_t pic;
  logic pic_start;
  logic busy;
  logic abort;
  logic stopped;
  logic resume;
  logic halted;
  logic issue_valid;
  logic issue_ready;
  mb_token_t issue;
  logic qp_req_valid;
  logic qp_req_ready;
  rc_qp_req_t qp_req;
  logic qp_valid;
  qp_t qp;
  logic rc_pic_ready;
  qp_t avg_qp;
  logic cpb_underflow;
  logic final_valid;
  mb_addr_t final_addr;
  logic nal_pic_done;
  logic [31:0] nal_pic_bytes;
  logic [31:0] nal_pic_offset;
  logic dbf_pic_done;

  kul_mb_ctrl #(
    .Cfg(EncCfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cmd_valid_i     (cmd_valid),
    .cmd_ready_o     (cmd_ready),
    .cmd_i           (cmd),
    .done_valid_o    (done_valid),
    .done_ready_i    (done_ready),
    .done_o          (done),
    .pic_o           (pic),
    .pic_start_o     (pic_start),
    .busy_o          (busy),
    .abort_i         (abort),
    .resume_i        (resume),
    .halted_o        (halted),
    .stopped_o       (stopped),
    .issue_valid_o   (issue_valid),
    .issue_ready_i   (issue_ready),
    .issue_o         (issue),
    .qp_req_valid_o  (qp_req_valid),
    .qp_req_ready_i  (qp_req_ready),
    .qp_req_o        (qp_req),
    .qp_valid_i      (qp_valid),
    .qp_i            (qp),
    .rc_pic_ready_i  (rc_pic_ready),
    .avg_qp_i        (avg_qp),
    .cpb_underflow_i (cpb_underflow),
    .final_valid_i   (final_valid),
    .final_addr_i    (final_addr),
    .nal_pic_done_i  (nal_pic_done),
    .nal_pic_bytes_i (nal_pic_bytes),
    .nal_pic_offset_i(nal_pic_offset),
    .dbf_pic_done_i  (dbf_pic_done)
  );

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST watchdog FAIL");
      $fatal(1, "tb_kul_mb_ctrl: watchdog expired at cycle %0d", cycle);
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endtask

  // Knobs
  int unsigned issue_ready_pct;
  int unsigned rec_latency_max;
  int unsigned software_pop_pct;

  // Expected picture numbering, updated at every picture start
  int exp_frame_num;
  int exp_idr_pic_id;
  int exp_since_idr;
  bit exp_idr_seen;
  int exp_epoch;
  bit epoch_grace;
  int pic_count;

  // Current picture as the models see it
  int cur_w;
  int cur_h;
  int cur_n;
  int cur_pic_index;
  bit cur_stopped;
  int unsigned cur_bytes;
  int unsigned cur_offset;
  qp_t cur_avg_qp;
  logic cur_underflow;

  function automatic qp_t model_qp(input int pic_index, input int addr);
    return qp_t'((pic_index * 13 + addr * 7) % 52);
  endfunction

  // Command queue on the register side
  cmd_t cmdq[$];
  cmd_t started_cmd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= (cmdq.size() != 0);
      cmd <= (cmdq.size() != 0) ? cmdq[0] : cmd_t'('0);
    end else begin
      if (cmd_valid && cmd_ready) begin
        if (!done_ready) fail("command popped while the done queue is full");
        started_cmd = cmdq.pop_front();
      end
      cmd_valid <= (cmdq.size() != 0);
      cmd <= (cmdq.size() != 0) ? cmdq[0] : cmd_t'('0);
    end
  end

  // Done queue with a slow software reader
  done_rec_t doneq  [$];
  done_rec_t records[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
      doneq.delete();
    end else begin
      if (done_valid && done_ready) begin
        doneq.push_back(done);
        records.push_back(done);
      end
      if ((doneq.size() != 0) && ($urandom_range(99) < software_pop_pct)) begin
        void'(doneq.pop_front());
      end
      done_ready <= (doneq.size() < 4);
    end
  end

  // Picture start checks
  always @(posedge clk) begin
    if (rst_n && pic_start) begin
      bit idr;
      idr = started_cmd.frame.idr;
      if (idr) begin
        exp_frame_num  = 0;
        exp_since_idr  = 0;
        exp_idr_pic_id = exp_idr_seen ? (exp_idr_pic_id + 1) % 65536 : 0;
        exp_idr_seen   = 1;
      end else begin
        exp_frame_num = (exp_frame_num + 1) % 16;
        exp_since_idr++;
      end
      cur_w = (int'(started_cmd.seq.width) + 15) / 16;
      cur_h = (int'(started_cmd.seq.height) + 15) / 16;
      cur_n = cur_w * cur_h;
      cur_pic_index = pic_count++;
      cur_stopped = 0;
      if (stopped) fail("stop flag still set at the next picture");
      if (pic.cmd != started_cmd) fail("pic_o.cmd differs from the popped command");
      if (int'(pic.width_mbs) != cur_w)
        fail($sformatf("width_mbs %0d, expected %0d", pic.width_mbs, cur_w));
      if (int'(pic.height_mbs) != cur_h)
        fail($sformatf("height_mbs %0d, expected %0d", pic.height_mbs, cur_h));
      if (int'(pic.num_mbs) != cur_n)
        fail($sformatf("num_mbs %0d, expected %0d", pic.num_mbs, cur_n));
      if (pic.p_pic != !idr) fail("p_pic wrong");
      if (int'(pic.frame_num) != exp_frame_num)
        fail($sformatf("frame_num %0d, expected %0d", pic.frame_num, exp_frame_num));
      if (int'(pic.idr_pic_id) != exp_idr_pic_id)
        fail($sformatf("idr_pic_id %0d, expected %0d", pic.idr_pic_id, exp_idr_pic_id));
      if (int'(pic.pics_since_idr) != exp_since_idr)
        fail($sformatf("pics_since_idr %0d, expected %0d", pic.pics_since_idr, exp_since_idr));
      if (!busy) fail("busy low at picture start");
    end
  end

  // Rate control model
  int qp_pending_addr;
  int qp_delay;
  bit qp_pending;
  int rc_delay;
  int next_qp_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_pic_ready <= 1'b0;
      qp_req_ready <= 1'b0;
      qp_valid <= 1'b0;
      qp <= '0;
      avg_qp <= '0;
      cpb_underflow <= 1'b0;
      qp_pending = 0;
      rc_delay   = 0;
    end else begin
      qp_valid <= 1'b0;
      if (pic_start) begin
        rc_pic_ready <= 1'b0;
        rc_delay = $urandom_range(20);
        qp_pending = 0;
        next_qp_addr = 0;
        cur_avg_qp = qp_t'($urandom_range(51));
        cur_underflow = 1'($urandom_range(1));
        avg_qp <= cur_avg_qp;
        cpb_underflow <= cur_underflow;
      end else if (!rc_pic_ready && busy) begin
        if (rc_delay == 0) rc_pic_ready <= 1'b1;
        else rc_delay--;
      end

      if (qp_req_valid && qp_req_ready) begin
        if (!rc_pic_ready) fail("QP requested before the picture QP was ready");
        if (qp_pending) fail("second QP request while one is pending");
        if (int'(qp_req.addr) != next_qp_addr)
          fail($sformatf("QP request for %0d, expected %0d", qp_req.addr, next_qp_addr));
        next_qp_addr++;
        qp_pending = 1;
        qp_pending_addr = int'(qp_req.addr);
        qp_delay = $urandom_range(8);
      end else if (qp_pending && !pic_start) begin
        if (qp_delay == 0) begin
          qp_valid <= 1'b1;
          qp <= model_qp(cur_pic_index, qp_pending_addr);
          qp_pending = 0;
        end else begin
          qp_delay--;
        end
      end
      qp_req_ready <= ($urandom_range(99) < 70);
    end
  end

  // Pipeline model: issue, in-order finish on the final bus, end-of-picture reports
  typedef struct {
    int addr;
    int unsigned finish;
  } flight_t;

  flight_t flight[$];
  int stall_cycles;

  function automatic int next_need(input int addr);
    return (addr % cur_w < cur_w - 1) ? addr - cur_w + 1 : addr - cur_w;
  endfunction
  int exp_addr;
  int finished;
  int unsigned last_finish;
  int nal_delay;
  int dbf_delay;
  bit nal_armed;
  bit dbf_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ready <= 1'b0;
      final_valid <= 1'b0;
      final_addr <= '0;
      nal_pic_done <= 1'b0;
      dbf_pic_done <= 1'b0;
      nal_pic_bytes <= '0;
      nal_pic_offset <= '0;
      flight.delete();
      nal_armed = 0;
      dbf_armed = 0;
    end else begin
      final_valid  <= 1'b0;
      nal_pic_done <= 1'b0;
      dbf_pic_done <= 1'b0;

      if (pic_start) begin
        exp_addr = 0;
        finished = 0;
        flight.delete();
        nal_armed   = 0;
        dbf_armed   = 0;
        last_finish = cycle;
      end

      // Issue checks against the interlock rule, before this edge's finish counts
      if (issue_valid && issue_ready) begin
        int x;
        int y;
        int need;
        flight_t f;
        x = exp_addr % cur_w;
        y = exp_addr / cur_w;
        if (int'(issue.addr) != exp_addr)
          fail($sformatf("issued %0d, expected %0d", issue.addr, exp_addr));
        if (int'(issue.x) != x || int'(issue.y) != y)
          fail($sformatf(
               "token %0d at (%0d,%0d), expected (%0d,%0d)", issue.addr, issue.x, issue.y, x, y));
        if (issue.slice_first != '0) fail("slice_first not 0");
        if (issue.qp != model_qp(cur_pic_index, exp_addr))
          fail($sformatf(
               "token %0d QP %0d, expected %0d",
               exp_addr,
               issue.qp,
               model_qp(
                   cur_pic_index, exp_addr
               )
               ));
        // The token waiting in the slot at the stop keeps the old epoch
        if (int'(issue.epoch) != exp_epoch % 8
            && !(epoch_grace && int'(issue.epoch) == (exp_epoch + 7) % 8))
          fail($sformatf("epoch %0d, expected %0d", issue.epoch, exp_epoch % 8));
        epoch_grace = 0;
        if (issue.last != (exp_addr == cur_n - 1))
          fail($sformatf("last flag wrong at %0d", exp_addr));
        if (y > 0) begin
          need = next_need(exp_addr);
          if (finished <= need)
            fail($sformatf(
                 "MB %0d issued before MB %0d finished (%0d finished)", exp_addr, need, finished));
        end
        f.addr   = exp_addr;
        f.finish = last_finish + 1 + $urandom_range(rec_latency_max);
        if (f.finish < cycle + 4) f.finish = cycle + 4;
        last_finish = f.finish;
        flight.push_back(f);
        exp_addr++;
      end

      if (final_valid) begin
        finished++;
      end

      // The next macroblock must not wait long once its upper neighbours are done
      if (issue_valid && issue_ready) begin
        stall_cycles = 0;
      end else if (busy && rc_pic_ready && !cur_stopped && exp_addr < cur_n
          && (exp_addr < cur_w || finished > next_need(
              exp_addr
          ))) begin
        stall_cycles += int'(issue_ready);
        if (stall_cycles == 200)
          fail($sformatf("MB %0d held back with its neighbours finished", exp_addr));
      end else begin
        stall_cycles = 0;
      end

      if (flight.size() != 0 && flight[0].finish <= cycle) begin
        flight_t f;
        f = flight.pop_front();
        final_valid <= 1'b1;
        final_addr  <= mb_addr_t'(f.addr);
        if (f.addr == cur_n - 1) begin
          nal_armed = 1;
          dbf_armed = 1;
          nal_delay = $urandom_range(60);
          dbf_delay = $urandom_range(60);
        end
      end

      // After a stop the rest of the picture is still issued and ends as usual
      if (abort && busy && !cur_stopped) begin
        cur_stopped = 1;
        epoch_grace = 1;
      end

      if (nal_armed) begin
        if (nal_delay == 0) begin
          nal_armed  = 0;
          cur_bytes  = $urandom();
          cur_offset = $urandom();
          nal_pic_done   <= 1'b1;
          nal_pic_bytes  <= cur_bytes;
          nal_pic_offset <= cur_offset;
        end else begin
          nal_delay--;
        end
      end
      if (dbf_armed) begin
        if (dbf_delay == 0) begin
          dbf_armed = 0;
          dbf_pic_done <= 1'b1;
        end else begin
          dbf_delay--;
        end
      end

      issue_ready <= (flight.size() < MaxInFlight) && ($urandom_range(99) < issue_ready_pct);
    end
  end

  // Stimulus helpers
  function automatic cmd_t make_cmd(input int width, input int height, input bit idr);
    cmd_t c;
    c = '0;
    c.seq.width = 13'(width);
    c.seq.height = 12'(height);
    c.seq.src_pitch_luma = 16'((width + 63) / 64 * 64);
    c.seq.src_pitch_chroma = 16'((width + 63) / 64 * 64);
    c.seq.fps_num = 16'd30;
    c.seq.fps_den = 16'd1;
    c.seq.qp_max = 6'd51;
    c.frame.idr = idr;
    c.frame.qp = qp_t'($urandom_range(51));
    c.frame.src_tag = 4'($urandom_range(15));
    c.frame.src_luma_base = addr_t'($urandom()) << 6;
    return c;
  endfunction

  task automatic push_cmd(input cmd_t c);
    while (cmdq.size() >= 4) @(posedge clk);
    cmdq.push_back(c);
  endtask

  task automatic wait_records(input int count);
    int unsigned start;
    start = cycle;
    while (records.size() < count) begin
      @(posedge clk);
      if (cycle - start > 1_500_000) begin
        fail("records did not arrive");
        return;
      end
    end
  endtask

  task automatic wait_idle();
    do @(posedge clk); while (busy || cmdq.size() != 0 || cmd_valid);
    repeat (3) @(posedge clk);
  endtask

  // Pictures are checked at start and issue by the models, records by status here
  task automatic run_pictures(input string name, input int count, input int min_w, input int max_w,
                              input int min_h, input int max_h, input int idr_pct);
    int unsigned errors_before;
    int exp_bytes[$];
    errors_before = errors;
    records.delete();
    for (int i = 0; i < count; i++) begin
      int w;
      int h;
      bit idr;
      w = 16 * $urandom_range(max_w, min_w) - 2 * $urandom_range(7);
      h = 16 * $urandom_range(max_h, min_h) - 2 * $urandom_range(7);
      if (w < 16) w = 16;
      if (h < 16) h = 16;
      idr = (i == 0) || ($urandom_range(99) < idr_pct);
      push_cmd(make_cmd(w, h, idr));
    end
    wait_records(count);
    foreach (records[i]) begin
      if (records[i].status != DoneOk)
        fail($sformatf("record %0d status %0d", i, records[i].status));
    end
    wait_idle();
    if (halted) fail("halted after normal pictures");
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Record contents are checked as they are pushed
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      if (done.status == DoneOk) begin
        if (done.bytes != cur_bytes || done.ring_offset != cur_offset)
          fail("record bytes or offset wrong");
        if (done.avg_qp != cur_avg_qp || done.cpb_underflow != cur_underflow)
          fail("record QP or underflow wrong");
        if (finished != cur_n)
          fail($sformatf("record pushed after %0d of %0d macroblocks", finished, cur_n));
        if (cur_stopped) fail("stopped picture reported as encoded");
      end else if (done.status == DoneAborted) begin
        if (!cur_stopped) fail("aborted record without an abort");
        if (!stopped) fail("stop flag low at the stopped record");
        if (done.bytes != cur_bytes) fail("aborted record bytes wrong");
        if (finished != cur_n)
          fail($sformatf("stopped record pushed after %0d of %0d macroblocks", finished, cur_n));
      end
    end
  end

  task automatic test_abort(input string name, input int width_mbs, input int queued);
    int unsigned errors_before;
    int stop_at;
    errors_before = errors;
    records.delete();
    push_cmd(make_cmd(16 * width_mbs, 16 * 6, 1'b1));
    for (int i = 0; i < queued; i++) push_cmd(make_cmd(16 * width_mbs, 16 * 6, 1'b0));

    // Stop somewhere in the middle of issue
    wait (pic_start);
    stop_at = $urandom_range(width_mbs * 3, 1);
    do @(posedge clk); while (exp_addr < stop_at);
    repeat ($urandom_range(5)) @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    exp_epoch++;

    wait_records(1 + queued);
    do @(posedge clk); while (busy);
    @(posedge clk);
    if (records[0].status != DoneAborted)
      fail($sformatf("stopped picture status %0d", records[0].status));
    for (int i = 1; i <= queued; i++) begin
      if (records[i].status != DoneDiscarded)
        fail($sformatf("queued command %0d status %0d", i, records[i].status));
    end
    if (!halted) fail("not halted after abort");
    if (cmdq.size() != 0) fail("queue not emptied by abort");

    // Halted: a new command waits until resume
    push_cmd(make_cmd(32, 32, 1'b1));
    repeat (50) @(posedge clk);
    if (busy || records.size() != 1 + queued) fail("picture started while halted");
    resume <= 1'b1;
    @(posedge clk);
    resume <= 1'b0;
    wait_records(2 + queued);
    if (records[1+queued].status != DoneOk) fail("picture after resume not encoded");
    wait_idle();
    $display("TEST %s %s", name, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Reset in the middle of a picture, then a command waiting in the first cycle after it
  task automatic test_reset_mid_picture();
    int unsigned errors_before;
    errors_before = errors;
    records.delete();
    push_cmd(make_cmd(64, 96, 1'b1));
    push_cmd(make_cmd(64, 96, 1'b0));
    wait (pic_start);
    do @(posedge clk); while (exp_addr < 5);
    rst_n <= 1'b0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (busy || halted || pic_start || issue_valid || qp_req_valid || done_valid
          || (cmd_ready && cmd_valid)) begin
        fail("control output active in reset");
      end
    end
    records.delete();
    exp_idr_seen = 0;
    exp_epoch = 0;
    cmdq.delete();
    cmdq.push_back(make_cmd(48, 32, 1'b1));
    cmdq.push_back(make_cmd(48, 32, 1'b0));
    @(posedge clk);
    rst_n <= 1'b1;
    wait_records(2);
    foreach (records[i]) begin
      if (records[i].status != DoneOk) fail("picture after reset not encoded");
    end
    wait_idle();
    $display("TEST reset_mid_picture %s", (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  task automatic test_abort_idle();
    int unsigned errors_before;
    errors_before = errors;
    records.delete();
    wait_idle();
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    repeat (5) @(posedge clk);
    if (halted || busy) fail("abort while idle changed the state");
    push_cmd(make_cmd(48, 16, 1'b1));
    wait_records(1);
    if (records[0].status != DoneOk) fail("picture after idle abort not encoded");
    wait_idle();
    $display("TEST abort_idle %s", (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  task automatic test_done_full();
    int unsigned errors_before;
    errors_before = errors;
    records.delete();
    software_pop_pct = 0;
    for (int i = 0; i < 6; i++) push_cmd(make_cmd(32, 16, i == 0));
    repeat (3000) @(posedge clk);
    if (records.size() != 4) fail($sformatf("%0d records with a full done queue", records.size()));
    if (busy) fail("picture started with no room for its record");
    software_pop_pct = 5;
    wait_records(6);
    wait_idle();
    $display("TEST done_queue_full %s", (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    abort = 1'b0;
    resume = 1'b0;
    exp_epoch = 0;
    exp_idr_seen = 0;
    pic_count = 0;
    issue_ready_pct = 80;
    rec_latency_max = 40;
    software_pop_pct = 20;
    void'($urandom(32'h6b75_6c31));

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_pictures("width_1", 4, 1, 1, 1, 6, 30);
    run_pictures("width_2", 4, 2, 2, 1, 6, 30);
    run_pictures("width_3", 4, 3, 3, 1, 6, 30);

    rec_latency_max = 300;
    issue_ready_pct = 30;
    run_pictures("slow_pipeline", 6, 1, 4, 1, 4, 30);

    rec_latency_max = 2;
    issue_ready_pct = 100;
    run_pictures("fast_pipeline", 6, 1, 5, 1, 4, 30);

    rec_latency_max = 40;
    issue_ready_pct = 80;
    run_pictures("qcif", 3, 11, 11, 9, 9, 0);
    run_pictures("frame_num_wrap", 20, 1, 2, 1, 1, 0);
    run_pictures("random_sizes", 30, 1, 12, 1, 8, 25);

    test_done_full();
    test_abort("abort_mid_picture", 4, 2);
    test_abort("abort_width_1", 1, 3);
    test_abort_idle();
    test_reset_mid_picture();

    if (errors != 0) begin
      $fatal(1, "tb_kul_mb_ctrl: %0d errors", errors);
    end
    $finish;
  end

endmodule
