// kul_mb_ctrl with behavioural models of the units around it, for one build
module tb_mb_ctrl_bench
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter int unsigned Seed = 1,
  parameter string Name = "enc"
) (
  output logic finished_o,
  output int unsigned errors_o
);

  localparam int unsigned MaxInFlight = 6;
  localparam int Lag = int'(Cfg.rc_lag);
  localparam bit IntraOnly = (Cfg.intra_only != 0);

  // The frame encoder runs about 4.7 million more cycles in its long P sequence. A bench
  // that has finished keeps counting while the other one runs, so its watchdog is off.
  localparam int unsigned Watchdog = IntraOnly ? 4_000_000 : 10_000_000;

  // Set at its declaration, because a random start of 1 and a later write of 0 would give a
  // falling edge at time 0 and an extra $urandom draw that shifts the stimulus
  logic clk = 1'b0;
  logic rst_n;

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
  epoch_t epoch;
  logic issue_valid;
  logic issue_ready;
  mb_token_t issue;
  logic qp_req_valid;
  logic qp_req_ready;
  rc_qp_req_t qp_req;
  logic qp_valid;
  qp_t qp;
  logic qp_forced;
  logic rc_pic_ready;
  qp_t avg_qp;
  logic cpb_underflow;
  logic final_valid;
  mb_addr_t final_addr;
  epoch_t final_epoch;
  logic commit_valid;
  commit_t commit;
  logic restart_valid;
  mb_addr_t restart_addr;
  logic nal_pic_done;
  logic [31:0] nal_pic_bytes;
  logic [31:0] nal_pic_offset;
  logic dbf_pic_done;

  kul_mb_ctrl #(
    .Cfg(Cfg)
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
    .epoch_o         (epoch),
    .issue_valid_o   (issue_valid),
    .issue_ready_i   (issue_ready),
    .issue_o         (issue),
    .qp_req_valid_o  (qp_req_valid),
    .qp_req_ready_i  (qp_req_ready),
    .qp_req_o        (qp_req),
    .qp_valid_i      (qp_valid),
    .qp_i            (qp),
    .qp_forced_i     (qp_forced),
    .rc_pic_ready_i  (rc_pic_ready),
    .avg_qp_i        (avg_qp),
    .cpb_underflow_i (cpb_underflow),
    .final_valid_i   (final_valid),
    .final_addr_i    (final_addr),
    .final_epoch_i   (final_epoch),
    .commit_valid_i  (commit_valid),
    .commit_i        (commit),
    .restart_valid_i (restart_valid),
    .restart_addr_i  (restart_addr),
    .nal_pic_done_i  (nal_pic_done),
    .nal_pic_bytes_i (nal_pic_bytes),
    .nal_pic_offset_i(nal_pic_offset),
    .dbf_pic_done_i  (dbf_pic_done)
  );

  int unsigned cycle;
  int unsigned errors;

  assign errors_o = errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog && !finished_o) begin
      $display("TEST %s_watchdog FAIL", Name);
      $fatal(1, "tb_kul_mb_ctrl %s: watchdog expired at cycle %0d", Name, cycle);
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR %s @%0d: %s", Name, cycle, msg);
    end
  endtask

  // Knobs
  int unsigned issue_ready_pct;
  int unsigned rec_latency_max;
  int unsigned commit_latency_max;
  int unsigned software_pop_pct;
  int unsigned bits_max;
  int unsigned restart_pct;
  bit done_blocked;

  // Expected picture numbering, updated at every picture start
  int exp_frame_num;
  int exp_idr_pic_id;
  int exp_since_idr;
  bit exp_prev_idr;
  bit exp_idr_seen;
  bit next_seq_start;
  int exp_epoch;
  int pic_count;

  // Current picture as the models see it
  int cur_w;
  int cur_h;
  int cur_n;
  int cur_slice_max;
  int cur_pic_index;
  bit cur_stopped;
  bit cur_halting;
  int unsigned cur_bytes;
  int unsigned cur_offset;
  qp_t cur_avg_qp;
  logic cur_underflow;

  // Statistics over a test
  int early_closes;
  int restarts;
  int forced_tokens;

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
      done_ready <= (doneq.size() < 4) && !done_blocked;
    end
  end

  // Picture start checks
  always @(posedge clk) begin
    if (rst_n && pic_start) begin
      bit idr;
      idr = started_cmd.frame.idr;
      if (idr) begin
        exp_frame_num  = 0;
        exp_idr_pic_id = exp_idr_seen ? (exp_idr_pic_id + 1) % 65536 : 0;
        exp_idr_seen   = 1;
      end else begin
        exp_frame_num = (exp_frame_num + 1) % 16;
      end

      // cpb_removal_delay / 2: pictures since the previous IDR picture, 0 at a sequence start
      if (started_cmd.frame.seq_start) exp_since_idr = 0;
      else if (exp_prev_idr) exp_since_idr = 1;
      else exp_since_idr++;
      exp_prev_idr = idr;
      cur_w = (int'(started_cmd.seq.width) + 15) / 16;
      cur_h = (int'(started_cmd.seq.height) + 15) / 16;
      cur_n = cur_w * cur_h;
      cur_slice_max = int'(started_cmd.seq.slice_max_bytes);
      cur_pic_index = pic_count++;
      cur_stopped = 0;
      cur_halting = 0;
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
      if (24'({pic.pics_since_idr, 1'b0}) != 24'(2 * exp_since_idr))
        fail($sformatf(
             "cpb_removal_delay %0d at %0d pictures since the IDR picture, expected %0d",
             24'({pic.pics_since_idr, 1'b0}),
             exp_since_idr,
             24'(2 * exp_since_idr)
             ));
      if (!busy) fail("busy low at picture start");
    end
  end

  // Committed bits of the picture, kept by the bitstream model
  int unsigned mb_bits[int];
  int committed;

  // Rate control model. Every answer is remembered, because a reissued macroblock must
  // carry the answer to its latest request.
  int qp_pending_addr;
  int qp_delay;
  bit qp_pending;
  int rc_delay;
  int next_qp_addr;
  qp_t answer_qp[int];
  bit answer_forced[int];
  int request_serial;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_pic_ready <= 1'b0;
      qp_req_ready <= 1'b0;
      qp_valid <= 1'b0;
      qp <= '0;
      qp_forced <= 1'b0;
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
        answer_qp.delete();
        answer_forced.delete();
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
        if (cur_slice_max != 0 && int'(qp_req.addr) >= Lag && committed <= int'(qp_req.addr) - Lag)
          fail($sformatf(
               "QP of %0d asked before the commit of %0d", qp_req.addr, int'(qp_req.addr) - Lag));
        next_qp_addr = int'(qp_req.addr) + 1;
        qp_pending = 1;
        qp_pending_addr = int'(qp_req.addr);
        qp_delay = $urandom_range(8);
      end else if (qp_pending && !pic_start) begin
        if (qp_delay == 0) begin
          qp_t value;
          bit  forced;
          value  = qp_t'($urandom_range(51));
          forced = ($urandom_range(99) < 20);
          qp_valid <= 1'b1;
          qp <= value;
          qp_forced <= forced;
          answer_qp[qp_pending_addr] = value;
          answer_forced[qp_pending_addr] = forced;
          qp_pending = 0;
        end else begin
          qp_delay--;
        end
      end
      qp_req_ready <= ($urandom_range(99) < 70);
    end
  end

  // Pipeline model: issue, in-order finish on the final bus, commits and restarts from
  // the bitstream model, end-of-picture reports
  typedef struct {
    int addr;
    int epoch;
    int slice_first;
    int unsigned finish;
  } flight_t;

  flight_t flight[$];
  flight_t coded[$];
  int stall_cycles;

  function automatic int next_need(input int addr);
    return (addr % cur_w < cur_w - 1) ? addr - cur_w + 1 : addr - cur_w;
  endfunction

  // Expected slice start of macroblock m from the committed bits, by the rule of the
  // encoder specification
  function automatic int expected_first(input int m, input int first);
    longint slice_bits;
    longint count;
    if (IntraOnly) return m - m % cur_w;
    if (cur_slice_max == 0 || m - Lag < first) return first;
    slice_bits = 0;
    for (int a = first; a <= m - Lag; a++) slice_bits += longint'(mb_bits[a]);
    count = longint'(m - Lag - first + 1);
    if (slice_bits * (count + Lag) > 8 * longint'(cur_slice_max) * count) return m;
    return first;
  endfunction

  int exp_addr;
  int exp_first;
  int finished;
  int unsigned last_finish;
  int unsigned commit_at;
  int restart_pending;
  int nal_delay;
  int dbf_delay;
  bit nal_armed;
  bit dbf_armed;
  bit nal_done_seen;
  bit dbf_done_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ready <= 1'b0;
      final_valid <= 1'b0;
      final_addr <= '0;
      final_epoch <= '0;
      commit_valid <= 1'b0;
      commit <= '0;
      restart_valid <= 1'b0;
      restart_addr <= '0;
      nal_pic_done <= 1'b0;
      dbf_pic_done <= 1'b0;
      nal_pic_bytes <= '0;
      nal_pic_offset <= '0;
      flight.delete();
      coded.delete();
      nal_armed = 0;
      dbf_armed = 0;
    end else begin
      final_valid   <= 1'b0;
      commit_valid  <= 1'b0;
      restart_valid <= 1'b0;
      nal_pic_done  <= 1'b0;
      dbf_pic_done  <= 1'b0;

      if (pic_start) begin
        exp_addr  = 0;
        exp_first = 0;
        finished  = 0;
        committed = 0;
        mb_bits.delete();
        flight.delete();
        coded.delete();
        nal_armed = 0;
        dbf_armed = 0;
        nal_done_seen = 0;
        dbf_done_seen = 0;
        last_finish = cycle;
        commit_at = cycle;
      end

      // Issue checks, before this edge's finish and commit count
      if (issue_valid && issue_ready) begin
        int x;
        int y;
        int need;
        int first;
        flight_t f;
        x = exp_addr % cur_w;
        y = exp_addr / cur_w;
        if (cur_stopped) fail($sformatf("MB %0d issued after the stop", issue.addr));
        if (int'(issue.addr) != exp_addr)
          fail($sformatf("issued %0d, expected %0d", issue.addr, exp_addr));
        if (int'(issue.x) != x || int'(issue.y) != y)
          fail($sformatf(
               "token %0d at (%0d,%0d), expected (%0d,%0d)", issue.addr, issue.x, issue.y, x, y));
        first = expected_first(exp_addr, exp_first);
        if (first != exp_first && !IntraOnly) early_closes++;
        exp_first = first;
        if (int'(issue.slice_first) != exp_first)
          fail($sformatf(
               "token %0d slice_first %0d, expected %0d", exp_addr, issue.slice_first, exp_first));
        if (!answer_qp.exists(exp_addr)) begin
          fail($sformatf("token %0d issued without a QP answer", exp_addr));
        end else begin
          if (issue.qp != answer_qp[exp_addr] || issue.forced != answer_forced[exp_addr])
            fail($sformatf(
                 "token %0d QP %0d forced %0d, expected %0d and %0d",
                 exp_addr,
                 issue.qp,
                 issue.forced,
                 answer_qp[exp_addr],
                 answer_forced[exp_addr]
                 ));
          forced_tokens += int'(issue.forced);
        end
        if (int'(issue.epoch) != exp_epoch % 8)
          fail($sformatf("token %0d epoch %0d, expected %0d", exp_addr, issue.epoch, exp_epoch % 8
               ));
        if (issue.last != (exp_addr == cur_n - 1))
          fail($sformatf("last flag wrong at %0d", exp_addr));
        if (y > 0 && !IntraOnly) begin
          need = next_need(exp_addr);
          if (finished <= need)
            fail($sformatf(
                 "MB %0d issued before MB %0d finished (%0d finished)", exp_addr, need, finished));
        end
        if (cur_slice_max != 0 && exp_addr >= Lag && committed <= exp_addr - Lag)
          fail($sformatf("MB %0d issued before the commit of %0d", exp_addr, exp_addr - Lag));
        f.addr = exp_addr;
        f.epoch = exp_epoch;
        f.slice_first = exp_first;
        f.finish = last_finish + 1 + $urandom_range(rec_latency_max);
        if (f.finish < cycle + 4) f.finish = cycle + 4;
        last_finish = f.finish;
        flight.push_back(f);
        exp_addr++;
      end

      // The next macroblock must not wait long once its upper neighbours are done
      if (issue_valid && issue_ready) begin
        stall_cycles = 0;
      end else if (busy && rc_pic_ready && !cur_stopped && exp_addr < cur_n
          && restart_pending < 0 && answer_qp.exists(
              exp_addr
          ) && (cur_slice_max == 0) && (IntraOnly || exp_addr < cur_w || finished > next_need(
              exp_addr
          ))) begin
        stall_cycles += int'(issue_ready);
        if (stall_cycles == 200)
          fail($sformatf("MB %0d held back with its neighbours finished", exp_addr));
      end else begin
        stall_cycles = 0;
      end

      // Finish notices carry the epoch the token was issued with
      if (flight.size() != 0 && flight[0].finish <= cycle) begin
        flight_t f;
        f = flight.pop_front();
        final_valid <= 1'b1;
        final_addr  <= mb_addr_t'(f.addr);
        final_epoch <= epoch_t'(f.epoch);
        if (f.epoch == exp_epoch && !cur_stopped) begin
          finished = f.addr + 1;
          coded.push_back(f);
        end
      end

      // Bitstream model: commits in order, or a restart at a macroblock that is not the
      // first of its slice. Macroblocks of an old epoch are dropped.
      if (coded.size() != 0 && coded[0].epoch != exp_epoch) begin
        void'(coded.pop_front());
      end else if (coded.size() != 0 && commit_at <= cycle && !cur_stopped) begin
        flight_t f;
        f = coded.pop_front();
        commit_at = cycle + 1 + $urandom_range(commit_latency_max);
        if (f.addr != f.slice_first && !IntraOnly && cur_slice_max != 0 && $urandom_range(
                999
            ) < restart_pct) begin
          restart_valid <= 1'b1;
          restart_addr  <= mb_addr_t'(f.addr);
          restart_pending = f.addr;
          restarts++;
        end else begin
          mb_bits[f.addr] = $urandom_range(bits_max);
          commit_valid <= 1'b1;
          commit.addr  <= mb_addr_t'(f.addr);
          commit.epoch <= epoch_t'(f.epoch);
          commit.bits  <= 16'(mb_bits[f.addr]);
          committed = f.addr + 1;
          if (f.addr == cur_n - 1) begin
            nal_armed = 1;
            dbf_armed = 1;
            nal_delay = $urandom_range(60);
            dbf_delay = $urandom_range(60);
          end
        end
      end

      // The restart seen by the DUT at this edge
      if (restart_valid) begin
        exp_epoch++;
        exp_addr = int'(restart_addr);
        exp_first = int'(restart_addr);
        finished = int'(restart_addr);
        next_qp_addr = int'(restart_addr);
        restart_pending = -1;
        coded.delete();
      end

      // A stop ends issue at once, and kul_nal and kul_dbf end the picture on their own. A
      // picture whose record is already offered stays coded, and only the halt follows.
      if (abort && busy && !cur_stopped && !cur_halting) begin
        exp_epoch++;
        if (done_valid) begin
          cur_halting = 1;
        end else begin
          cur_stopped = 1;
          coded.delete();
          nal_armed = 1;
          dbf_armed = 1;
          nal_delay = $urandom_range(200);
          dbf_delay = $urandom_range(200);
        end
      end

      if (nal_armed) begin
        if (nal_delay == 0) begin
          nal_armed = 0;
          nal_done_seen = 1;
          cur_bytes = $urandom();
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
          dbf_done_seen = 1;
          dbf_pic_done <= 1'b1;
        end else begin
          dbf_delay--;
        end
      end

      issue_ready <= (flight.size() < MaxInFlight) && ($urandom_range(99) < issue_ready_pct);
    end
  end

  initial restart_pending = -1;

  // Record contents are checked as they are pushed
  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      if (!nal_done_seen || !dbf_done_seen) fail("record pushed before the picture ended");
      if (flight.size() != 0)
        fail($sformatf("record pushed with %0d macroblocks in flight", flight.size()));
      if (done.status == DoneOk) begin
        if (done.bytes != cur_bytes || done.ring_offset != cur_offset)
          fail("record bytes or offset wrong");
        if (done.avg_qp != cur_avg_qp || done.cpb_underflow != cur_underflow)
          fail("record QP or underflow wrong");
        if (finished != cur_n || committed != cur_n)
          fail($sformatf("record pushed after %0d of %0d macroblocks", finished, cur_n));
        if (cur_stopped) fail("stopped picture reported as encoded");
      end else if (done.status == DoneAborted) begin
        if (!cur_stopped) fail("aborted record without an abort");
        if (!stopped) fail("stop flag low at the stopped record");
        if (done.bytes != cur_bytes) fail("aborted record bytes wrong");
      end
    end
  end

  // Stimulus helpers
  function automatic cmd_t make_cmd(input int width, input int height, input bit idr,
                                    input int slice_max = 0);
    cmd_t c;
    c = '0;
    c.seq.width = 13'(width);
    c.seq.height = 12'(height);
    c.seq.src_pitch_luma = 16'((width + 63) / 64 * 64);
    c.seq.src_pitch_chroma = 16'((width + 63) / 64 * 64);
    c.seq.fps_num = 16'd30;
    c.seq.fps_den = 16'd1;
    c.seq.qp_max = 6'd51;
    c.seq.slice_max_bytes = 16'(slice_max);
    c.frame.idr = idr || IntraOnly;
    c.frame.qp = qp_t'($urandom_range(51));
    c.frame.src_tag = 4'($urandom_range(15));
    c.frame.src_luma_base = addr_t'($urandom()) << 6;

    // Sequence start after reset and abort, and at half the other IDR commands, picked by
    // the parity of their QP so that the random stream stays as it was
    c.frame.seq_start = c.frame.idr && (next_seq_start || c.frame.qp[0]);
    if (c.frame.idr) next_seq_start = 1'b0;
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

  task automatic report(input string test, input int unsigned errors_before);
    $display("TEST %s_%s %s", Name, test, (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Pictures are checked at start and issue by the models, records by status here
  task automatic run_pictures(input string test, input int count, input int min_w, input int max_w,
                              input int min_h, input int max_h, input int idr_pct,
                              input int slice_max = 0);
    int unsigned errors_before;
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
      push_cmd(make_cmd(w, h, idr, slice_max));
    end
    wait_records(count);
    foreach (records[i]) begin
      if (records[i].status != DoneOk)
        fail($sformatf("record %0d status %0d", i, records[i].status));
    end
    wait_idle();
    if (halted) fail("halted after normal pictures");
    report(test, errors_before);
  endtask

  // Early close: the bit budget per macroblock is chosen so that slices of a few
  // macroblocks to a few rows form, and every token is checked against the formula
  task automatic test_early_close(input string test, input int slice_max, input int max_bits);
    int unsigned errors_before;
    errors_before = errors;
    early_closes = 0;
    bits_max = max_bits;
    run_pictures({test, "_run"}, 4, 3, 12, 2, 6, 30, slice_max);
    if (early_closes == 0) fail("no early close happened");
    $display("%s %s: %0d early closes", Name, test, early_closes);
    report(test, errors_before);
  endtask

  task automatic test_restart(input string test, input int pct);
    int unsigned errors_before;
    errors_before = errors;
    restarts = 0;
    restart_pct = pct;
    bits_max = 3000;
    run_pictures({test, "_run"}, 6, 2, 10, 2, 5, 30, 60000);
    restart_pct = 0;
    if (restarts == 0) fail("no restart happened");
    $display("%s %s: %0d restarts", Name, test, restarts);
    report(test, errors_before);
  endtask

  task automatic test_abort(input string test, input int width_mbs, input int queued,
                            input int slice_max);
    int unsigned errors_before;
    int stop_at;
    errors_before = errors;
    records.delete();
    push_cmd(make_cmd(16 * width_mbs, 16 * 6, 1'b1, slice_max));
    for (int i = 0; i < queued; i++) push_cmd(make_cmd(16 * width_mbs, 16 * 6, 1'b0, slice_max));

    // Stop somewhere in the middle of issue
    wait (pic_start);
    stop_at = $urandom_range(width_mbs * 3, 1);
    do @(posedge clk); while (exp_addr < stop_at);
    repeat ($urandom_range(5)) @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;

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
    next_seq_start = 1'b1;
    push_cmd(make_cmd(32, 32, 1'b1));
    repeat (50) @(posedge clk);
    if (busy || records.size() != 1 + queued) fail("picture started while halted");
    resume <= 1'b1;
    @(posedge clk);
    resume <= 1'b0;
    wait_records(2 + queued);
    if (records[1+queued].status != DoneOk) fail("picture after resume not encoded");
    wait_idle();
    report(test, errors_before);
  endtask

  // An abort that finds the picture coded, in the cycle of its record push or while a full
  // done queue holds the record back. The record keeps status 0 and the encoder halts.
  task automatic test_abort_coded(input string test, input int queued, input bit wait_room);
    int unsigned errors_before;
    errors_before = errors;
    records.delete();
    push_cmd(make_cmd(48, 32, 1'b1));
    for (int i = 0; i < queued; i++) push_cmd(make_cmd(48, 32, 1'b0));
    wait (pic_start);

    if (wait_room) begin
      done_blocked = 1'b1;
      do @(negedge clk); while (!done_valid);
      repeat (20) @(negedge clk);
      abort <= 1'b1;
      @(negedge clk);
      abort <= 1'b0;
      if (!stopped) fail("stop flag low after an abort at a held record");
      repeat (10) @(negedge clk);
      done_blocked = 1'b0;
    end else begin
      do @(negedge clk); while (!(done_valid && done_ready));
      abort <= 1'b1;
      @(negedge clk);
      abort <= 1'b0;
      if (!stopped && busy) fail("stop flag low after an abort at the record push");
    end

    wait_records(1 + queued);
    do @(posedge clk); while (busy);
    @(posedge clk);
    if (records[0].status != DoneOk)
      fail($sformatf("coded picture status %0d", records[0].status));
    for (int i = 1; i <= queued; i++) begin
      if (records[i].status != DoneDiscarded)
        fail($sformatf("queued command %0d status %0d", i, records[i].status));
    end
    if (!halted) fail("not halted after an abort at the record");
    if (cmdq.size() != 0) fail("queue not emptied by the abort");

    push_cmd(make_cmd(32, 32, 1'b1));
    repeat (50) @(posedge clk);
    if (busy || records.size() != 1 + queued) fail("picture started while halted");
    resume <= 1'b1;
    @(posedge clk);
    resume <= 1'b0;
    wait_records(2 + queued);
    if (records[1+queued].status != DoneOk) fail("picture after resume not encoded");
    wait_idle();
    report(test, errors_before);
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
          || (cmd_ready && cmd_valid) || epoch != '0) begin
        fail("control output active in reset");
      end
    end
    records.delete();
    exp_idr_seen = 0;
    exp_epoch = 0;
    restart_pending = -1;
    cmdq.delete();
    next_seq_start = 1'b1;
    cmdq.push_back(make_cmd(48, 32, 1'b1));
    cmdq.push_back(make_cmd(48, 32, 1'b0));
    @(posedge clk);
    rst_n <= 1'b1;
    wait_records(2);
    foreach (records[i]) begin
      if (records[i].status != DoneOk) fail("picture after reset not encoded");
    end
    wait_idle();
    report("reset_mid_picture", errors_before);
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
    report("abort_idle", errors_before);
  endtask

  // One IDR picture and then P pictures of one macroblock until cpb_removal_delay is past
  // 2^17, with the pipeline models at their fastest. Every picture start checks the count.
  task automatic test_removal_delay_long();
    localparam int PPictures = 65_540;
    int unsigned errors_before;
    int unsigned start;
    errors_before = errors;
    records.delete();
    rec_latency_max = 2;
    issue_ready_pct = 100;
    commit_latency_max = 2;
    start = cycle;
    push_cmd(make_cmd(16, 16, 1'b1));
    for (int i = 0; i < PPictures; i++) push_cmd(make_cmd(16, 16, 1'b0));
    wait_records(PPictures + 1);
    foreach (records[i]) begin
      if (records[i].status != DoneOk)
        fail($sformatf("record %0d status %0d", i, records[i].status));
    end
    wait_idle();
    if (exp_since_idr != PPictures)
      fail($sformatf("%0d pictures since the IDR picture, expected %0d", exp_since_idr, PPictures));
    if (24'({pic.pics_since_idr, 1'b0}) != 24'(2 * PPictures))
      fail($sformatf("last cpb_removal_delay %0d", 24'({pic.pics_since_idr, 1'b0})));
    $display("%s removal_delay_long: %0d pictures in %0d cycles", Name, PPictures + 1,
             cycle - start);
    rec_latency_max = 40;
    issue_ready_pct = 80;
    commit_latency_max = 30;
    report("removal_delay_long", errors_before);
  endtask

  task automatic test_done_full();
    int unsigned errors_before;
    errors_before = errors;
    records.delete();
    while (doneq.size() != 0) @(posedge clk);
    software_pop_pct = 0;
    for (int i = 0; i < 6; i++) push_cmd(make_cmd(32, 16, i == 0));
    repeat (3000) @(posedge clk);
    if (records.size() != 4) fail($sformatf("%0d records with a full done queue", records.size()));
    if (busy) fail("picture started with no room for its record");
    software_pop_pct = 5;
    wait_records(6);
    wait_idle();
    report("done_queue_full", errors_before);
  endtask

  initial begin
    int unsigned errors_before;
    finished_o = 1'b0;
    errors = 0;
    cycle = 0;
    abort = 1'b0;
    resume = 1'b0;
    exp_epoch = 0;
    exp_idr_seen = 0;
    exp_prev_idr = 0;
    next_seq_start = 1'b1;
    pic_count = 0;
    issue_ready_pct = 80;
    rec_latency_max = 40;
    commit_latency_max = 30;
    software_pop_pct = 20;
    bits_max = 2000;
    restart_pct = 0;
    done_blocked = 1'b0;
    forced_tokens = 0;
    void'($urandom(Seed));

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (IntraOnly) begin
      run_pictures("width_2", 4, 2, 2, 1, 6, 0);
      run_pictures("width_3", 4, 3, 3, 1, 6, 0);
      rec_latency_max = 300;
      issue_ready_pct = 30;
      run_pictures("slow_pipeline", 4, 2, 6, 1, 4, 0);
      rec_latency_max = 2;
      issue_ready_pct = 100;
      run_pictures("fast_pipeline", 4, 2, 8, 1, 4, 0);
      rec_latency_max = 40;
      issue_ready_pct = 80;
      run_pictures("row_slices", 10, 2, 12, 1, 8, 0);
      test_abort("abort_mid_picture", 4, 2, 0);
      test_abort_coded("abort_at_record", 2, 1'b0);
      test_abort_coded("abort_held_record", 1, 1'b1);
    end else begin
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

      test_early_close("early_close_640", 640, 1200);
      test_early_close("early_close_1500", 1500, 3000);
      rec_latency_max = 2;
      issue_ready_pct = 100;
      commit_latency_max = 2;
      test_early_close("early_close_fast", 2000, 4000);
      rec_latency_max = 40;
      issue_ready_pct = 80;
      commit_latency_max = 30;

      test_restart("restart", 150);
      rec_latency_max = 2;
      issue_ready_pct = 100;
      commit_latency_max = 2;
      test_restart("restart_fast", 300);
      rec_latency_max = 40;
      issue_ready_pct = 80;
      commit_latency_max = 30;

      test_done_full();
      test_abort("abort_mid_picture", 4, 2, 0);
      test_abort("abort_width_1", 1, 3, 0);
      test_abort("abort_slices", 5, 1, 700);
      test_abort_coded("abort_at_record", 2, 1'b0);
      test_abort_coded("abort_held_record", 3, 1'b1);
      test_abort_idle();
      test_reset_mid_picture();
      test_removal_delay_long();
    end

    errors_before = errors;
    if (forced_tokens == 0) fail("no forced token seen");
    report("forced_flag", errors_before);
    finished_o = 1'b1;
  end

endmodule
