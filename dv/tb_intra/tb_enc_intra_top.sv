// Top-level testbench of the intra-only build
module tb_enc_intra_top;
  import kul_pkg::*;
  import kul_tb_regs_pkg::*;

`ifdef KUL_SMALL_CFG
  localparam cfg_t DutCfg = IntraSmallCfg;
`else
  localparam cfg_t DutCfg = IntraCfg;
`endif

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned RowCyclesPerMb = 395;
  localparam int unsigned CommandsAhead = 2;
  localparam int unsigned AbortWait = 20000;

  // When the abort is written after its input line: once a slice is leaving, right after a
  // slice's last beat, or at once
  localparam int AbortWhenOpen = 0;
  localparam int AbortWhenRowEnd = 1;
  localparam int AbortWhenNow = 2;

  // How the line malform_line of the aborted picture breaks the picture size
  localparam int MalformNone = 0;
  localparam int MalformEarly = 1;
  localparam int MalformLate = 2;
  localparam int MalformTuser = 3;

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegError = 12'h014;
  localparam logic [11:0] RegPicSize = 12'h020;
  localparam logic [11:0] RegSrcPitch = 12'h024;
  localparam logic [11:0] RegRcCtrl = 12'h028;
  localparam logic [11:0] RegBitrate = 12'h02C;
  localparam logic [11:0] RegCpbSize = 12'h030;
  localparam logic [11:0] RegFrameRate = 12'h034;
  localparam logic [11:0] RegSliceMax = 12'h038;
  localparam logic [11:0] RegDeblock = 12'h03C;
  localparam logic [11:0] RegFrameCtrl = 12'h060;
  localparam logic [11:0] RegSrcLumaLo = 12'h040;
  localparam logic [11:0] RegSrcChromaLo = 12'h048;
  localparam logic [11:0] RegReconLo = 12'h050;
  localparam logic [11:0] RegRefLo = 12'h058;
  localparam logic [11:0] RegRingBaseLo = 12'h070;
  localparam logic [11:0] RegRingSize = 12'h078;
  localparam logic [11:0] RegRingWrPtr = 12'h07C;
  localparam logic [11:0] RegDoneBytes = 12'h090;
  localparam logic [11:0] RegDoneOffset = 12'h094;
  localparam logic [11:0] RegDoneInfo = 12'h098;
  localparam logic [11:0] RegPerfCycles = 12'h0A0;
  localparam logic [11:0] RegPerfMbs = 12'h0A4;
  localparam logic [11:0] RegPerfSrcStall = 12'h0AC;
  localparam logic [11:0] RegPerfRingStall = 12'h0B0;
  localparam logic [11:0] RegPerfWinStall = 12'h0B4;
  localparam logic [11:0] RegRingThreshold = 12'h0C0;
  localparam logic [11:0] RegSliceEndPtr = 12'h0C4;
  localparam logic [11:0] RegSliceCount = 12'h0C8;

  localparam logic [31:0] ErrQueueFull = 32'h2;
  localparam logic [31:0] ErrInvalidCmd = 32'h4;
  localparam logic [31:0] IrqCmdError = 32'h8;
  localparam logic [31:0] IrqSliceDone = 32'h20;
  localparam logic [31:0] IrqRingLevel = 32'h40;

  // Cycles that a full done queue is left unread before the stream is checked for a start
  localparam int unsigned DoneHoldCycles = 20000;

  localparam logic [31:0] CtrlPush = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlResume = 32'h4;

  // Case settings
  typedef struct {
    int width;
    int height;
    int frames;
    int qp;
    int rc;
    longint bitrate;
    longint cpb_size;
    int fps_num;
    int fps_den;
    int qp_min;
    int qp_max;
    int qp_step;
    int deblock_disable;
    int alpha_div2;
    int beta_div2;
    int chroma_qp_offset;
    int pix_gap;
    int bs_ready;
    int row_cycles;
    int reset_at;
    int abort_picture;
    int abort_line;
    int abort_when;
    int refusals;
    int early_access;
    int command_checks;
    int cpb_check;
    int latency_check;
    int register_checks;
    int queue_checks;
    int done_hold;
    int idle_abort;
    int idle_abort_line;
    int idle_abort_beat;
    int idle_abort_again;
    int idle_abort_stall;
    int drop_line;
    int abort_beat;
    int feed_through_abort;
    int malform;
    int malform_line;
    int bs_stall_at;
    int bs_stall_cycles;
    int pixels_first;
    int abort_twice;
    int underflow_expected;
    int untagged_picture;
    int abort_push_cycles;
    longint restart_cpb_size;
    int record_abort_picture;
    int apb_noise;
  } case_t;

  case_t cfg;
  string case_path;
  string input_path;
  string out_dir;
  int log_fd = 0;
  int stream_fd = 0;
  int input_fd = 0;

  int width_mbs;
  int commands_total;
  int height_mbs;
  int lines_per_picture;
  int beats_per_line;
  longint unsigned latency_target;
  longint unsigned malform_bound;
  longint unsigned watchdog_cycles = 0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  longint unsigned progress_cycle = 0;
  always @(posedge clk) cycle++;

  // Device and models
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axis_pix_req_t pix_req;
  axis_pix_rsp_t pix_rsp;
  axis_bs_req_t bs_req;
  axis_bs_rsp_t bs_rsp;
  logic irq;

  kul_enc_intra_top #(
      .Cfg(DutCfg)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .pix_req_i(pix_req),
      .pix_rsp_o(pix_rsp),
      .bs_req_o (bs_req),
      .bs_rsp_i (bs_rsp),
      .irq_o    (irq)
  );

  kul_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // The top synchronizes the release of rst_ni over two clock edges
  kul_apb_checker #(
      .ReleaseEdges(2)
  ) u_apb_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  kul_axis_source #(
      .req_t(axis_pix_req_t),
      .rsp_t(axis_pix_rsp_t),
      .Seed (3)
  ) u_source (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (pix_req),
      .rsp_i (pix_rsp)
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

  kul_axis_rules #(
      .req_t(axis_pix_req_t),
      .rsp_t(axis_pix_rsp_t),
      .Name("pixels"),
      .ReleaseEdges(2),
      .DeviceSends(1'b0)
  ) u_pix_rules (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (pix_req),
      .rsp_i (pix_rsp)
  );

  kul_axis_rules #(
      .req_t(axis_bs_req_t),
      .rsp_t(axis_bs_rsp_t),
      .Name("bitstream"),
      .ReleaseEdges(2),
      .DeviceSends(1'b1)
  ) u_bs_rules (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (bs_req),
      .rsp_i (bs_rsp)
  );

  kul_bs_monitor #(
      .req_t(axis_bs_req_t),
      .rsp_t(axis_bs_rsp_t)
  ) u_monitor (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (bs_req),
      .rsp_i (bs_rsp)
  );

  // Port events by clock edge: irq_o rises, the last slice beat of every access unit and the
  // completion of CTRL writes. The edge of irq_o is the one after which it reads high.
  longint unsigned edge_count = 0;
  always @(posedge clk) edge_count <= edge_count + 1;

  bit irq_before = 1'b0;
  int irq_rises = 0;
  longint unsigned irq_rise_edge = 0;
  bit out_open = 1'b0;
  bit out_header = 1'b0;
  int out_type = -1;
  int out_slices = 0;
  longint unsigned unit_end_edge[$];
  longint unsigned push_edge = 0;
  longint unsigned abort_edge = 0;

  always @(posedge clk) begin
    if (irq && !irq_before) begin
      irq_rises++;
      irq_rise_edge = edge_count - 1;
    end
    irq_before = irq;

    if (!rst_n) begin
      out_open = 1'b0;
      unit_end_edge.delete();
    end else if (bs_req.tvalid && bs_rsp.tready) begin
      if (!out_open) begin
        out_open   = 1'b1;
        out_header = 1'b1;
        if (bs_req.tuser) out_slices = 0;
      end else begin
        if (out_header && bs_req.tkeep[0]) begin
          out_type   = int'(bs_req.tdata[4:0]);
          out_header = 1'b0;
        end
        if (bs_req.tlast) begin
          out_open = 1'b0;
          if (!out_header && (out_type == 1 || out_type == 5) && ++out_slices == height_mbs) begin
            unit_end_edge.push_back(edge_count);
          end
        end
      end
    end

    if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        apb_req.paddr == RegCtrl) begin
      if (apb_req.pwdata[0]) push_edge = edge_count;
      if (apb_req.pwdata[1]) abort_edge = edge_count;
    end
  end

  // Errors
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("tb_enc_intra_top: ERROR %s", message);
    if (log_fd != 0) $fdisplay(log_fd, "ERROR %s", message);
  endfunction

  // Case file
  function automatic int parse_int(string text);
    int value = 0;
    void'($sscanf(text, "%d", value));
    return value;
  endfunction

  task automatic read_case(output bit ok);
    int fd;
    string line;
    string key;
    string value;
    cfg = '{
        width: 0,
        height: 0,
        frames: 0,
        qp: 26,
        rc: 0,
        bitrate: 1000000,
        cpb_size: 1000000,
        fps_num: 30,
        fps_den: 1,
        qp_min: 0,
        qp_max: 51,
        qp_step: 4,
        deblock_disable: 0,
        alpha_div2: 0,
        beta_div2: 0,
        chroma_qp_offset: 0,
        pix_gap: 20,
        bs_ready: 70,
        row_cycles: 0,
        reset_at: 0,
        abort_picture: -1,
        abort_line: 0,
        abort_when: AbortWhenOpen,
        refusals: 0,
        early_access: 0,
        command_checks: 0,
        cpb_check: 0,
        latency_check: 1,
        register_checks: 0,
        queue_checks: 0,
        done_hold: 0,
        idle_abort: -1,
        idle_abort_line: -1,
        idle_abort_beat: 0,
        idle_abort_again: -1,
        idle_abort_stall: 0,
        drop_line: -1,
        abort_beat: 0,
        feed_through_abort: 0,
        malform: MalformNone,
        malform_line: 0,
        bs_stall_at: 0,
        bs_stall_cycles: 0,
        pixels_first: 0,
        abort_twice: 0,
        underflow_expected: 0,
        untagged_picture: -1,
        abort_push_cycles: 0,
        restart_cpb_size: 0,
        record_abort_picture: -1,
        apb_noise: 0
    };
    ok = 1'b0;
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read case %s", case_path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          line = line.substr(0, i - 1);
          break;
        end
      end
      key   = "";
      value = "";
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      case (key)
        "width": cfg.width = parse_int(value);
        "height": cfg.height = parse_int(value);
        "frames": cfg.frames = parse_int(value);
        "qp": cfg.qp = parse_int(value);
        "rc": cfg.rc = parse_int(value);
        "bitrate": cfg.bitrate = parse_int(value);
        "cpb_size": cfg.cpb_size = parse_int(value);
        "fps_num": cfg.fps_num = parse_int(value);
        "fps_den": cfg.fps_den = parse_int(value);
        "qp_min": cfg.qp_min = parse_int(value);
        "qp_max": cfg.qp_max = parse_int(value);
        "qp_step": cfg.qp_step = parse_int(value);
        "deblock_disable": cfg.deblock_disable = parse_int(value);
        "alpha_div2": cfg.alpha_div2 = parse_int(value);
        "beta_div2": cfg.beta_div2 = parse_int(value);
        "chroma_qp_offset": cfg.chroma_qp_offset = parse_int(value);
        "pix_gap": cfg.pix_gap = parse_int(value);
        "bs_ready": cfg.bs_ready = parse_int(value);
        "row_cycles": cfg.row_cycles = parse_int(value);
        "reset_at": cfg.reset_at = parse_int(value);
        "abort_picture": cfg.abort_picture = parse_int(value);
        "abort_line": cfg.abort_line = parse_int(value);
        "abort_when": begin
          case (value)
            "open": cfg.abort_when = AbortWhenOpen;
            "row_end": cfg.abort_when = AbortWhenRowEnd;
            "now": cfg.abort_when = AbortWhenNow;
            default: fail($sformatf("abort_when %s is not open, row_end or now", value));
          endcase
        end
        "refusals": cfg.refusals = parse_int(value);
        "early_access": cfg.early_access = parse_int(value);
        "malform": begin
          case (value)
            "early": cfg.malform = MalformEarly;
            "late":  cfg.malform = MalformLate;
            "tuser": cfg.malform = MalformTuser;
            default: fail($sformatf("malform %s is not early, late or tuser", value));
          endcase
        end
        "malform_line": cfg.malform_line = parse_int(value);
        "bs_stall_at": cfg.bs_stall_at = parse_int(value);
        "bs_stall_cycles": cfg.bs_stall_cycles = parse_int(value);
        "pixels_first": cfg.pixels_first = parse_int(value);
        "abort_twice": cfg.abort_twice = parse_int(value);
        "underflow_expected": cfg.underflow_expected = parse_int(value);
        "untagged_picture": cfg.untagged_picture = parse_int(value);
        "command_checks": cfg.command_checks = parse_int(value);
        "cpb_check": cfg.cpb_check = parse_int(value);
        "latency_check": cfg.latency_check = parse_int(value);
        "register_checks": cfg.register_checks = parse_int(value);
        "queue_checks": cfg.queue_checks = parse_int(value);
        "done_hold": cfg.done_hold = parse_int(value);
        "idle_abort": cfg.idle_abort = parse_int(value);
        "idle_abort_line": cfg.idle_abort_line = parse_int(value);
        "idle_abort_beat": cfg.idle_abort_beat = parse_int(value);
        "idle_abort_again": cfg.idle_abort_again = parse_int(value);
        "idle_abort_stall": cfg.idle_abort_stall = parse_int(value);
        "drop_line": cfg.drop_line = parse_int(value);
        "abort_beat": cfg.abort_beat = parse_int(value);
        "feed_through_abort": cfg.feed_through_abort = parse_int(value);
        "abort_push_cycles": cfg.abort_push_cycles = parse_int(value);
        "restart_cpb_size": cfg.restart_cpb_size = parse_int(value);
        "record_abort_picture": cfg.record_abort_picture = parse_int(value);
        "apb_noise": cfg.apb_noise = parse_int(value);
        default: ;
      endcase
    end
    $fclose(fd);
    if (cfg.width < 32 || cfg.height < 16 || cfg.frames < 1 || cfg.width % 4 != 0 ||
        cfg.height % 2 != 0) begin
      fail("case has no valid picture size for the intra build or no frame count");
      return;
    end
    if (cfg.pixels_first != 0 && (cfg.reset_at != 0 || cfg.queue_checks != 0)) begin
      fail("pixels_first needs no reset_at and no queue_checks");
      return;
    end
    if (cfg.underflow_expected != 0 && (cfg.rc == 0 || cfg.abort_picture >= 0 || cfg.reset_at != 0))
    begin
      fail("underflow_expected needs rate control and no stop");
      return;
    end
    if (cfg.untagged_picture >= 0 && (cfg.untagged_picture == 0 ||
        cfg.untagged_picture + 1 >= cfg.frames || cfg.abort_picture >= 0 || cfg.reset_at != 0 ||
        cfg.rc != 0)) begin
      fail("untagged_picture needs an earlier and a later picture, no stop and rate control off");
      return;
    end
    if (cfg.cpb_check != 0 && cfg.rc == 0) begin
      fail("cpb_check needs rate control");
      return;
    end
    if (cfg.abort_picture >= 0 && (cfg.abort_picture + 1 >= cfg.frames || cfg.reset_at != 0)) begin
      fail("abort_picture needs a later picture and no reset_at");
      return;
    end
    if ((cfg.queue_checks != 0 && cfg.frames < 6) || (cfg.done_hold != 0 && cfg.queue_checks == 0)) begin
      fail("queue_checks needs six pictures, and done_hold needs queue_checks");
      return;
    end
    if ((cfg.drop_line >= 0 || cfg.malform != MalformNone) && cfg.abort_picture < 0) begin
      fail("drop_line and malform need abort_picture");
      return;
    end
    if ((cfg.idle_abort == 0 && cfg.idle_abort_line < 0) || cfg.idle_abort >= cfg.frames ||
        (cfg.idle_abort >= 0 && (cfg.abort_picture >= 0 || cfg.reset_at != 0 ||
                                 cfg.untagged_picture >= 0 || cfg.queue_checks != 0))) begin
      fail("idle_abort needs an earlier picture or idle_abort_line, and no other stop");
      return;
    end
    if (cfg.idle_abort_line >= 0 && cfg.idle_abort + 1 >= cfg.frames) begin
      fail("idle_abort_line needs a picture after the one it cuts");
      return;
    end
    if ((cfg.abort_push_cycles != 0 || cfg.restart_cpb_size != 0) && (cfg.abort_picture < 0 ||
        cfg.drop_line >= 0 || cfg.malform != MalformNone)) begin
      fail("abort_push_cycles and restart_cpb_size need abort_picture and no broken input");
      return;
    end
    if (cfg.abort_push_cycles != 0 && cfg.abort_push_cycles < 6) begin
      fail("abort_push_cycles below 6 leaves no room for the second push");
      return;
    end
    if (cfg.record_abort_picture >= 0 && (cfg.record_abort_picture == 0 ||
        cfg.record_abort_picture + 2 >= cfg.frames || cfg.abort_picture >= 0 ||
        cfg.reset_at != 0 || cfg.idle_abort >= 0 || cfg.queue_checks != 0 ||
        cfg.untagged_picture >= 0 || cfg.bs_ready != 100 || cfg.pix_gap != 0)) begin
      fail("record_abort_picture needs an earlier and two later pictures, no gaps on either stream and no other stop");
      return;
    end
    ok = 1'b1;
  endtask

  // Last value written to each parameter register since reset
  logic [31:0] param_written[ParamCount];
  longint unsigned param_reads = 0;

  task automatic reset_params();
    for (int i = 0; i < ParamCount; i++) param_written[i] = param_reset(param_addr(i));
  endtask

  // Register access
  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic slverr;

    // Under apb_noise a parameter write also sets random reserved bits, which the register
    // must drop
    if (cfg.apb_noise != 0 && is_param(addr)) data |= 32'($urandom) & ~param_fields(addr);
    u_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("write of %h to %h refused", data, addr));
    else if (is_param(addr)) param_written[param_index(addr)] = data;
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("read of %h refused", addr));
  endtask

  // Two passes over the parameter registers, each read against the last write masked to
  // the register's fields
  task automatic check_params(string when);
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] expected;
    for (int pass = 1; pass <= 2; pass++) begin
      for (int i = 0; i < ParamCount; i++) begin
        addr = param_addr(i);
        expected = param_written[i] & param_fields(addr);
        read_reg(addr, data);
        param_reads++;
        if (data !== expected) begin
          fail($sformatf("%s reads %h on pass %0d before %s, written %h, expected %h",
                         param_name(addr), data, pass, when, param_written[i], expected));
        end
      end
    end
  endtask

  // Under apb_noise every push is preceded by the read-back of the parameter registers
  task automatic write_push(string what);
    if (cfg.apb_noise != 0) check_params(what);
    write_reg(RegCtrl, CtrlPush);
  endtask

  task automatic write_sequence(int width);
    int pitch = (width + 63) / 64 * 64;
    write_reg(RegPicSize, {4'h0, 12'(cfg.height), 3'h0, 13'(width)});
    write_reg(RegSrcPitch, {16'(pitch), 16'(pitch)});
    write_reg(RegRcCtrl, {
              4'h0, 4'(cfg.qp_step), 2'h0, 6'(cfg.qp_max), 2'h0, 6'(cfg.qp_min), 7'h0, 1'(cfg.rc)});
    write_reg(RegBitrate, 32'(cfg.bitrate));
    write_reg(RegCpbSize, 32'(cfg.cpb_size));
    write_reg(RegFrameRate, {16'(cfg.fps_den), 16'(cfg.fps_num)});
    write_reg(RegSliceMax, 32'h0);
    write_reg(RegDeblock, {
              11'h0,
              5'(cfg.chroma_qp_offset),
              4'h0,
              4'(cfg.beta_div2),
              4'(cfg.alpha_div2),
              3'h0,
              1'(cfg.deblock_disable)
              });
  endtask

  // A push that must be refused with INVALID_CMD or NOT_IDR, leaving no command queued
  task automatic expect_refused(string what, logic [31:0] error_bit);
    logic slverr;
    logic [31:0] data;
    if (cfg.apb_noise != 0) check_params($sformatf("the push with %s", what));
    u_apb.write(RegCtrl, CtrlPush, slverr);
    if (!slverr) fail($sformatf("push with %s accepted", what));
    read_reg(RegError, data);
    if ((data & error_bit) == 0) fail($sformatf("ERROR %h after the push with %s", data, what));
    read_reg(RegStatus, data);
    if (data[6:4] != 0) fail($sformatf("STATUS %h after the refused push with %s", data, what));
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
  endtask

  task automatic check_refusals();
    write_sequence(16);
    write_reg(RegFrameCtrl, {12'h0, 4'h0, 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
    expect_refused("a width of one macroblock", 32'h4);
    write_sequence(cfg.width);
    write_reg(RegSliceMax, 32'd1500);
    expect_refused("a nonzero SLICE_MAX", 32'h4);
    write_reg(RegSliceMax, 32'h0);
  endtask

  // A refused push must set exactly the ERROR bit of the first failing check, and the encoder
  // may pop a command meanwhile, so CMD_COUNT must not rise
  task automatic expect_refused_exactly(string what, logic [31:0] error_bits);
    logic slverr;
    logic [31:0] status_before;
    logic [31:0] data;
    read_reg(RegStatus, status_before);
    if (cfg.apb_noise != 0) check_params($sformatf("the push with %s", what));
    u_apb.write(RegCtrl, CtrlPush, slverr);
    if (!slverr) fail($sformatf("push with %s accepted", what));
    read_reg(RegError, data);
    if (data != error_bits) begin
      fail($sformatf("ERROR %h after the push with %s, expected %h", data, what, error_bits));
    end
    read_reg(RegStatus, data);
    if (data[6:4] > status_before[6:4]) begin
      fail($sformatf(
           "CMD_COUNT %0d after the refused push with %s, %0d before",
           data[6:4],
           what,
           status_before[6:4]
           ));
    end
    read_reg(RegIrqStatus, data);
    if ((data & IrqCmdError) == 0) fail($sformatf("CMD_ERROR not set by the push with %s", what));
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, IrqCmdError);
  endtask

  // Field checks of the intra build, from reset with no command queued
  task automatic check_commands();
    int narrow[4] = '{20, 24, 28, 34};
    longint mbs = longint'(width_mbs) * height_mbs;
    longint bound;
    longint rate_bound;
    longint least;
    longint most;
    write_sequence(cfg.width);
    write_reg(RegFrameCtrl, {12'h0, 4'h0, 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
    if (cfg.command_checks != 0) begin
      foreach (narrow[i]) begin
        write_reg(RegPicSize, {4'h0, 12'(cfg.height), 3'h0, 13'(narrow[i])});
        expect_refused_exactly($sformatf("WIDTH %0d", narrow[i]), ErrInvalidCmd);
      end
      write_sequence(cfg.width);
    end

    // The smallest CPB that holds a forced picture of one slice a row, and one picture's
    // bits with a margin of 48 + BITRATE / 65536 for the filler and the HRD. The largest
    // keeps 90000 * CPB_SIZE within (2^24 - 1) * BITRATE.
    if (cfg.cpb_check != 0) begin
      bound = 3 * (16 * mbs + 1024 + 256 * (height_mbs - 1));
      rate_bound = (cfg.bitrate * cfg.fps_den + cfg.fps_num - 1) / cfg.fps_num + 48
          + cfg.bitrate / 65536;
      least = ((bound > rate_bound ? bound : rate_bound) + 15) / 16 * 16;
      most = longint'(16_777_215) * cfg.bitrate / 90000 / 16 * 16;
      $fdisplay(log_fd, "smallest CPB_SIZE %0d bits, largest %0d", least, most);
      write_reg(RegCpbSize, 32'(least - 16));
      expect_refused_exactly($sformatf("CPB_SIZE %0d", least - 16), ErrInvalidCmd);
      if (most + 16 <= longint'(32'hFFFF_FFF0)) begin
        write_reg(RegCpbSize, 32'(most + 16));
        expect_refused_exactly($sformatf("CPB_SIZE %0d", most + 16), ErrInvalidCmd);
      end
      write_reg(RegCpbSize, 32'(cfg.cpb_size));
    end
  endtask

  // Registers that the intra build ignores or does not keep, from reset
  task automatic check_registers();
    logic [11:0] unkept[4] = '{
        RegPerfSrcStall,
        RegPerfRingStall,
        RegPerfWinStall,
        RegRingThreshold
    };
    logic [11:0] read_only[2] = '{RegSliceEndPtr, RegSliceCount};
    logic [31:0] data;
    logic slverr;

    // Memory and ring registers hold any value and do not affect a push, except bits 3:0 of
    // the ring base and size, which read as 0
    write_reg(RegSrcLumaLo, 32'h0000_0013);
    write_reg(RegSrcChromaLo, 32'h0000_0021);
    write_reg(RegReconLo, 32'h0000_0008);
    write_reg(RegRefLo, 32'h0000_0004);
    write_reg(RegRingBaseLo, 32'h0000_1004);
    write_reg(RegRingSize, 32'h0000_2007);
    read_reg(RegSrcLumaLo, data);
    if (data != 32'h13) fail($sformatf("SRC_LUMA_LO reads %h, written 00000013", data));
    read_reg(RegReconLo, data);
    if (data != 32'h8) fail($sformatf("RECON_LO reads %h, written 00000008", data));
    read_reg(RegRingBaseLo, data);
    if (data != 32'h1000) fail($sformatf("RING_BASE_LO reads %h, written 00001004", data));
    read_reg(RegRingSize, data);
    if (data != 32'h2000) fail($sformatf("RING_SIZE reads %h, written 00002007", data));
    read_reg(RegRingWrPtr, data);
    if (data != 0) fail($sformatf("RING_WR_PTR reads %h after a ring write", data));

    // Registers from 0x0AC to 0x0C8 read 0, accept writes or refuse them as read-only
    foreach (unkept[i]) begin
      write_reg(unkept[i], 32'h0000_1234);
      read_reg(unkept[i], data);
      if (data != 0) fail($sformatf("register %h reads %h in the intra build", unkept[i], data));
    end
    foreach (read_only[i]) begin
      u_apb.write(read_only[i], 32'h0000_0005, slverr);
      if (!slverr) fail($sformatf("write to read-only register %h accepted", read_only[i]));
      read_reg(RegError, data);
      if (data == 0) fail($sformatf("no ERROR bit after the write to %h", read_only[i]));
      read_reg(RegIrqStatus, data);
      if ((data & IrqCmdError) == 0) begin
        fail($sformatf("CMD_ERROR not set by the write to %h", read_only[i]));
      end
      write_reg(RegError, 32'hFFFF_FFFF);
      write_reg(RegIrqStatus, IrqCmdError);
      read_reg(read_only[i], data);
      if (data != 0) fail($sformatf("register %h reads %h in the intra build", read_only[i], data));
    end

    // Addresses between them that no build maps
    u_apb.read(12'h0B8, data, slverr);
    if (!slverr) fail("read of unmapped address 0B8 completed without PSLVERR");
    read_reg(RegError, data);
    if (data != 32'h1) fail($sformatf("ERROR %h after the read of 0B8, expected UNMAPPED", data));
    write_reg(RegError, 32'hFFFF_FFFF);
    u_apb.write(12'h0A8, 32'h0000_0001, slverr);
    if (!slverr) fail("write to unmapped address 0A8 completed without PSLVERR");
    read_reg(RegError, data);
    if (data != 32'h1) fail($sformatf("ERROR %h after the write to 0A8, expected UNMAPPED", data));
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, IrqCmdError);

    // Every IRQ_ENABLE bit can be written, SLICE_DONE and RING_LEVEL included
    write_reg(RegIrqEnable, 32'h7F);
    read_reg(RegIrqEnable, data);
    if (data != 32'h7F) fail($sformatf("IRQ_ENABLE reads %h, written 0000007F", data));
  endtask

  // After the last picture: counters, unkept registers and the interrupt output
  task automatic check_registers_at_end();
    logic [11:0] unkept[6] = '{
        RegPerfSrcStall,
        RegPerfRingStall,
        RegPerfWinStall,
        RegRingThreshold,
        RegSliceEndPtr,
        RegSliceCount
    };
    longint unsigned mbs = longint'(accounted) * width_mbs * height_mbs;
    logic [31:0] data;
    read_reg(RegIrqStatus, data);
    if ((data & (IrqSliceDone | IrqRingLevel)) != 0) begin
      fail($sformatf("IRQ_STATUS %h sets SLICE_DONE or RING_LEVEL in the intra build", data));
    end
    foreach (unkept[i]) begin
      read_reg(unkept[i], data);
      if (data != 0) fail($sformatf("register %h reads %h after the pictures", unkept[i], data));
    end
    read_reg(RegPerfMbs, data);
    if (cfg.abort_picture < 0 && data != 32'(mbs)) begin
      fail($sformatf("PERF_MBS %0d after %0d pictures, expected %0d", data, accounted, mbs));
    end
    read_reg(RegPerfCycles, data);
    if (data == 0 || longint'(data) > cycle - reset_end_cycle) begin
      fail($sformatf("PERF_CYCLES %0d over %0d cycles since reset", data, cycle - reset_end_cycle));
    end

    // irq_o follows IRQ_STATUS and IRQ_ENABLE one cycle after the write
    write_reg(RegIrqEnable, 32'h0);
    repeat (2) @(posedge clk);
    if (irq) fail("irq_o high with IRQ_ENABLE 0");
    write_reg(RegIrqEnable, 32'h1);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq_o low with PIC_DONE set and enabled");
    write_reg(RegIrqStatus, 32'h1);
    repeat (2) @(posedge clk);
    if (irq) fail("irq_o high after PIC_DONE was cleared");
    write_reg(RegIrqEnable, 32'h1F);
    write_reg(RegIrqStatus, 32'h1);
  endtask

  // Pictures: commands pushed ahead of their pixels, records collected in order
  int next_push = 0;
  int accounted = 0;
  int commands_queued = 0;
  int feed_gate = 0;
  bit abort_requested = 1'b0;
  longint unsigned abort_deadline = 0;
  bit abort_written = 1'b0;
  bit abort_open = 1'b0;
  int generation = 0;
  bit pixel_hold = 1'b0;
  bit pixels_released = 1'b0;
  bit untagged_hold = 1'b1;
  bit untagged_sent = 1'b0;
  int lost_picture = -1;
  bit done_hold_checked = 1'b0;
  bit idle_abort_done = 1'b0;
  bit idle_abort_requested = 1'b0;
  longint unsigned idle_abort_deadline = 0;
  longint unsigned malformed_sent_cycle = 0;
  bit malformed_coded = 1'b0;
  longint unsigned reset_end_cycle = 0;

  longint unsigned first_push_edge = 0;

  task automatic push_picture(int pic);
    write_sequence(cfg.width);

    // The memory bases do not affect a push in the intra build, so under apb_noise they take
    // random values for the read-back
    if (cfg.apb_noise != 0) begin
      for (int addr = int'(RegSrcLumaLo); addr < int'(RegFrameCtrl); addr += 4) begin
        write_reg(12'(addr), 32'($urandom));
      end
    end
    write_reg(RegFrameCtrl, {12'h0, 4'(pic % 16), 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
    write_push($sformatf("the push of picture %0d", pic));
    if (pic == 0) first_push_edge = push_edge;
    commands_queued++;

    // Only INVALID_CMD applies here, because the sequence is unchanged and no IDR is required
    if (cfg.command_checks != 0 && pic == 0) begin
      write_reg(RegFrameCtrl, {12'h0, 4'h1, 2'b00, 6'(cfg.qp), 7'h0, 1'b0});
      expect_refused_exactly("IDR clear after an accepted IDR command", ErrInvalidCmd);
    end

    // Pixels after an aborted picture wait for the recovery, so that none meets a halted
    // encoder, unless the case sends them straight on
    if (!(abort_open && pic > cfg.abort_picture) || cfg.feed_through_abort != 0) begin
      feed_gate = input_of(pic) + 1;
    end
  endtask

  // Input: luma lines with a chroma line after every second one
  function automatic bit is_chroma_line(int index);
    return index % 3 == 2;
  endfunction

  // Row whose input ends with this line, or -1
  function automatic int row_ended_by(int index);
    int chroma;
    if (!is_chroma_line(index)) return -1;
    chroma = index / 3;
    if (chroma % 8 == 7 || chroma == cfg.height / 2 - 1) return chroma / 8;
    return -1;
  endfunction

  task automatic queue_line(int pic, int index);
    longint frame_bytes = longint'(cfg.width) * cfg.height * 3 / 2;
    longint offset;
    axis_pix_req_t beat;
    int shape = pic == cfg.abort_picture && index == cfg.malform_line ? cfg.malform : MalformNone;
    int beats = beats_per_line;
    if (shape == MalformEarly) beats = beats_per_line / 2;
    if (shape == MalformLate) beats = beats_per_line + beats_per_line / 2;
    if (shape != MalformNone) malformed_sent_cycle = cycle;
    if (is_chroma_line(index)) begin
      offset = longint'(cfg.width) * cfg.height + longint'(index / 3) * cfg.width;
    end else begin
      offset = longint'(index - index / 3);
      offset = offset * cfg.width;
    end
    if ($fseek(input_fd, longint'(pic) * frame_bytes + offset, 0) != 0) begin
      fail($sformatf("cannot seek to line %0d of picture %0d", index, pic));
      return;
    end
    for (int x = 0; x < beats; x++) begin
      beat = '0;
      for (int i = 0; i < 4; i++) beat.tdata[8*i+:8] = 8'($fgetc(input_fd));
      beat.tuser = x == 0 && (index == 0 || shape == MalformTuser) && pic != cfg.untagged_picture;
      beat.tlast = x == beats - 1;
      u_source.push(beat);
    end
  endtask

  // Input picture that a command codes, past a picture sent without tuser or lost to an abort
  function automatic int input_of(int pic);
    if (cfg.untagged_picture >= 0 && pic >= cfg.untagged_picture) return pic + 1;
    if (lost_picture >= 0 && pic >= lost_picture) return pic + 1;
    return pic;
  endfunction

  // An input picture waits for its command, for a hold, or behind a picture without tuser
  function automatic bit input_waits(int pic);
    if (pixel_hold) return 1'b1;
    if (cfg.untagged_picture >= 0 && pic == cfg.untagged_picture + 1 && untagged_hold) return 1'b1;
    return !(feed_gate > pic || sent_before_push(pic) || sent_before_idle_abort(pic));
  endfunction

  // With idle_abort_line the camera starts the picture of the command after the idle abort
  // as soon as the encoder is idle, so that the abort finds its first lines taken
  function automatic bit sent_before_idle_abort(int pic);
    return cfg.idle_abort_line >= 0 && pic == cfg.idle_abort && accounted >= cfg.idle_abort &&
        pixels_released;
  endfunction

  // The first picture of a pixels_first case leaves as soon as reset is released
  function automatic bit sent_before_push(int pic);
    return cfg.pixels_first != 0 && pic == 0 && pixels_released;
  endfunction

  // The feeder keeps about two lines queued, so that a reset finds little to throw away
  longint unsigned feed_origin = 0;
  longint unsigned lines_fed = 0;

  task automatic feed_pixels();
    int gen;
    forever begin
      gen = generation;
      for (int pic = 0; pic < cfg.frames && gen == generation; pic++) begin
        while (input_waits(pic) && gen == generation) @(posedge clk);
        for (int index = 0; index < lines_per_picture && gen == generation; index++) begin
          if (pic == cfg.abort_picture && index == cfg.drop_line) continue;
          while (u_source.pending() > 2 * beats_per_line && gen == generation) @(posedge clk);
          if (cfg.row_cycles > 0) begin
            if (lines_fed == 0) feed_origin = cycle;
            while (cycle < feed_origin + lines_fed * cfg.row_cycles / 24 && gen == generation)
            @(posedge clk);
          end
          if (gen != generation) break;
          queue_line(pic, index);
          lines_fed++;
        end
        if (pic == cfg.untagged_picture && gen == generation) untagged_sent = 1'b1;
      end
      while (gen == generation) @(posedge clk);
      lines_fed = 0;
    end
  endtask

  // Input monitor: the time each row's last beat was taken, and the abort trigger
  int in_picture = -1;
  int in_line = 0;
  int in_beat = 0;
  longint unsigned row_in_time[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_picture <= -1;
      in_line <= 0;
      in_beat <= 0;
    end else if (pix_req.tvalid && pix_rsp.tready) begin
      automatic int picture = in_picture;
      automatic int line = in_line;
      automatic int beat = in_beat + 1;
      if (pix_req.tuser && !(cfg.malform == MalformTuser && in_picture == cfg.abort_picture &&
                             line == cfg.malform_line)) begin
        picture = in_picture + 1;
        line = 0;
        beat = 1;
      end
      if (picture == cfg.abort_picture && line == cfg.abort_line && beat == cfg.abort_beat) begin
        abort_requested = 1'b1;
      end
      if (picture == cfg.idle_abort && line == cfg.idle_abort_line && beat == cfg.idle_abort_beat &&
          cfg.idle_abort_line >= 0) begin
        idle_abort_requested = 1'b1;
      end
      if (pix_req.tlast) begin
        if (picture >= 0 && row_ended_by(line) >= 0) begin
          row_in_time[picture*1024+row_ended_by(line)] = $time;
        end
        line++;
        beat = 0;
        if (picture == cfg.abort_picture && line == cfg.abort_line && cfg.abort_beat == 0) begin
          abort_requested = 1'b1;
        end
        if (picture == cfg.idle_abort && line == cfg.idle_abort_line && cfg.idle_abort_beat == 0 &&
            cfg.idle_abort_line >= 0) begin
          idle_abort_requested = 1'b1;
        end
      end
      in_picture <= picture;
      in_line <= line;
      in_beat <= beat;
    end
  end

  // Latency of every row of a finished picture against the target of two row times
  longint unsigned worst_latency = 0;
  string worst_where = "none";
  int rows_measured = 0;

  task automatic measure_rows(int pic, longint unsigned end_offset);
    longint unsigned when;
    longint unsigned latency;
    int row = 0;
    // The input monitor counts a lost picture, since it started with tuser
    int source = lost_picture >= 0 && pic >= lost_picture ? pic + 1 : pic;
    while (u_monitor.pop_slice_end(
        end_offset, when
    )) begin
      if (row >= height_mbs) begin
        fail($sformatf("picture %0d has more than %0d slices", pic, height_mbs));
        row++;
        continue;
      end
      if (!row_in_time.exists(source * 1024 + row)) begin
        fail($sformatf("slice %0d of picture %0d ended before its input rows", row, pic));
      end else if (when <= row_in_time[source*1024+row]) begin
        fail($sformatf("slice %0d of picture %0d ended before its last input beat", row, pic));
      end else begin
        latency = (when - row_in_time[source*1024+row]) / ClockPeriod;
        rows_measured++;
        if (latency > worst_latency) begin
          worst_latency = latency;
          worst_where   = $sformatf("picture %0d row %0d", pic, row);
        end
        if (latency > latency_target && cfg.latency_check != 0) begin
          fail($sformatf(
               "row %0d of picture %0d took %0d cycles from its last pixel, target %0d",
               row,
               pic,
               latency,
               latency_target
               ));
        end
      end
      row++;
    end
    if (row != height_mbs) begin
      fail($sformatf("picture %0d has %0d slices, expected %0d", pic, row, height_mbs));
    end
  endtask

  // Bytes of one access unit, from the monitor into the stream file or dropped
  longint unsigned stream_bytes = 0;
  int unsigned underflow_records = 0;
  longint unsigned record_bytes = 0;

  byte unsigned dropped_q[$];

  task automatic take_access_unit(int pic, longint unsigned bytes, bit keep);
    bit first;
    byte unsigned value;
    dropped_q.delete();
    if (bytes > u_monitor.pending()) begin
      fail($sformatf(
           "record of picture %0d has %0d bytes, only %0d received", pic, bytes, u_monitor.pending()
           ));
      bytes = u_monitor.pending();
    end
    for (longint unsigned i = 0; i < bytes; i++) begin
      value = u_monitor.pop_byte(first);
      if (first != (i == 0)) begin
        fail($sformatf("TUSER on byte %0d of the access unit of picture %0d", i, pic));
      end
      if (keep) $fwrite(stream_fd, "%c", value);
      else dropped_q.push_back(value);
    end
    if (keep) stream_bytes += bytes;
    record_bytes += bytes;
  endtask

  task automatic collect_done(output bit any);
    string record_kind = "DONE";
    logic [31:0] status;
    logic [31:0] bytes;
    logic [31:0] info;
    any = 1'b0;
    read_reg(RegStatus, status);
    if (status[10:8] == 0) return;
    any = 1'b1;
    progress_cycle = cycle;
    read_reg(RegDoneBytes, bytes);
    read_reg(RegDoneInfo, info);
    if (!info[31]) begin
      fail("DONE_INFO not valid while DONE_COUNT is nonzero");
      return;
    end
    commands_queued--;
    // Underflow records are compared with the model and the stream checker by run_case.sh
    if (info[2]) begin
      underflow_records++;
      if (cfg.underflow_expected == 0) begin
        fail($sformatf("CPB underflow reported for picture %0d", accounted));
      end
    end
    if (is_malformed(accounted)) record_kind = "MALFORMED";
    $fdisplay(log_fd, "%s pic %0d status %0d bytes %0d avg_qp %0d cycle %0d underflow %0d",
              record_kind, accounted, info[1:0], bytes, info[13:8], cycle, info[2]);
    case (info[1:0])
      2'd0:
      if (is_malformed(accounted)) begin
        take_access_unit(accounted, longint'(bytes), 1'b0);
        drop_slice_ends(u_monitor.taken);
        malformed_coded = 1'b1;
      end else begin
        take_access_unit(accounted, longint'(bytes), 1'b1);
        measure_rows(accounted, u_monitor.taken);
        $display("tb_enc_intra_top: picture %0d, %0d bytes, average QP %0d", accounted, bytes,
                 info[13:8]);
      end
      2'd2: begin
        if (!abort_written || accounted != cfg.abort_picture) begin
          fail($sformatf("picture %0d ended with status 2 without an abort", accounted));
        end
        if (u_monitor.packet_open()) fail("bitstream packet still open after the aborted record");
        take_access_unit(accounted, longint'(bytes), 1'b0);
        drop_slice_ends(u_monitor.taken);
        if (cfg.abort_push_cycles != 0) check_stopped_headers();
        recover_from_abort(cfg.abort_picture + 1);
      end
      default: fail($sformatf("picture %0d ended with status %0d", accounted, info[1:0]));
    endcase
    accounted++;
  endtask

  // NAL unit types of the bytes of a stopped access unit
  function automatic string dropped_nal_types();
    string types = "";
    for (int i = 0; i + 4 < dropped_q.size(); i++) begin
      if (dropped_q[i] == 0 && dropped_q[i+1] == 0 && dropped_q[i+2] == 0 && dropped_q[i+3] == 1)
      begin
        types = {types, $sformatf(" %0d", dropped_q[i+4] & 8'h1F)};
      end
    end
    return types;
  endfunction

  // An abort soon after the push must stop the picture during its set-up, which the SEI ends,
  // so the stopped record holds at most the parameter sets
  task automatic check_stopped_headers();
    string types = dropped_nal_types();
    bit late = 1'b0;
    $fdisplay(log_fd, "STOPPED record of %0d bytes holds NAL units%s", dropped_q.size(), types);
    for (int i = 0; i + 4 < dropped_q.size(); i++) begin
      if (dropped_q[i] == 0 && dropped_q[i+1] == 0 && dropped_q[i+2] == 0 && dropped_q[i+3] == 1 &&
          !((dropped_q[i+4] & 8'h1F) inside {8'd7, 8'd8})) begin
        late = 1'b1;
      end
    end
    if (late) begin
      fail($sformatf("stopped record holds NAL units%s: the abort came after the picture set-up",
                     types));
    end
  endtask

  function automatic bit is_malformed(int pic);
    return cfg.malform != MalformNone && pic == cfg.abort_picture;
  endfunction

  // The picture with a broken line must be coded, whatever its content, and then an abort
  // and RESUME give a clean start at the next tuser
  task automatic recover_from_malformed();
    logic [31:0] data;
    request_abort();
    repeat (20) @(posedge clk);
    read_reg(RegStatus, data);
    if (data[0] || data[1] || !data[2] || data[6:4] != 0 || data[10:8] != 0) begin
      fail($sformatf(
           "STATUS %h after the abort of an idle encoder, expected IDR_REQUIRED alone", data));
    end
    write_reg(RegCtrl, CtrlResume);
    next_push  = cfg.abort_picture + 1;
    abort_open = 1'b0;
    $fdisplay(log_fd, "abort after the malformed picture at cycle %0d, next picture %0d", cycle,
              next_push);
  endtask

  // Slices of an aborted picture count for nothing
  task automatic drop_slice_ends(longint unsigned end_offset);
    longint unsigned when;
    bit found;
    do found = u_monitor.pop_slice_end(end_offset, when); while (found);
  endtask

  task automatic request_abort();
    string packet = u_monitor.packet_open() ? "open" : "closed";
    $fdisplay(log_fd, "abort at cycle %0d, %0d lines and %0d beats of picture %0d taken, packet %s",
              cycle, in_line, in_beat, in_picture, packet);
    u_monitor.note_abort();
    write_reg(RegCtrl, CtrlAbort);
    $fdisplay(log_fd, "abort written at cycle %0d, %0d lines and %0d beats taken", cycle, in_line,
              in_beat);
    abort_written = 1'b1;

    // The abort drops every beat taken, so a picture that has started is lost and the command
    // after RESUME codes the next one
    if (in_picture > cfg.abort_picture) begin
      lost_picture = in_picture;
      commands_total--;
      $fdisplay(log_fd, "LOST picture %0d, its first beats were taken before the abort",
                lost_picture);
    end
  endtask

  // After the abort: discarded records, HALTED, a refused P command, RESUME
  task automatic recover_from_abort(int resume_from);
    logic [31:0] data;
    logic [31:0] info;
    logic [31:0] bytes;
    logic [31:0] offset;
    int unsigned waited = 0;
    do begin
      read_reg(RegStatus, data);
      waited++;
    end while (!data[1] && waited < 10000);
    if (!data[1] || !data[2]) begin
      fail($sformatf("STATUS %h after the abort, expected HALTED and IDR_REQUIRED", data));
    end
    while (commands_queued > 0) begin
      read_reg(RegDoneBytes, bytes);
      read_reg(RegDoneOffset, offset);
      read_reg(RegDoneInfo, info);
      if (!info[31] || info[1:0] != 2'd3) fail($sformatf("record %h for a queued command", info));
      else if (bytes != 0 || offset != 0 || info[13:8] != 0 || info[2])
        fail($sformatf("discarded record: %0d bytes at %0d, info %h", bytes, offset, info));
      commands_queued--;
    end
    read_reg(RegStatus, data);
    if (data[6:4] != 0 || data[10:8] != 0) begin
      fail($sformatf("STATUS %h after the discarded records", data));
    end
    read_reg(RegIrqStatus, data);
    if (!data[4]) fail($sformatf("IRQ_STATUS %h after the abort, ABORTED not set", data));

    // A second abort while halted changes nothing
    if (cfg.abort_twice != 0) begin
      write_reg(RegCtrl, CtrlAbort);
      repeat (20) @(posedge clk);
      read_reg(RegStatus, data);
      if (data[0] || !data[1] || !data[2] || data[6:4] != 0 || data[10:8] != 0) begin
        fail($sformatf("STATUS %h after a second abort while halted", data));
      end
    end

    write_reg(RegFrameCtrl, {12'h0, 4'h0, 2'b00, 6'(cfg.qp), 7'h0, 1'b0});
    expect_refused("IDR clear", 32'h14);
    write_reg(RegCtrl, CtrlResume);
    read_reg(RegStatus, data);
    if (data[1]) fail("HALTED still set after RESUME");
    if (cfg.restart_cpb_size != 0) cfg.cpb_size = cfg.restart_cpb_size;
    next_push  = resume_from;
    abort_open = 1'b0;
    $fdisplay(log_fd, "abort recovered at cycle %0d, next picture %0d", cycle, next_push);
  endtask

  // The abort that stops the picture a fixed number of edges after its push, with a second
  // IDR command queued behind it by a bare PUSH. A write called at a falling edge completes
  // two rising edges later.
  task automatic abort_after_push();
    longint unsigned pushed = push_edge;
    longint unsigned target = pushed + longint'(cfg.abort_push_cycles);
    if (next_push < commands_total) begin
      write_push($sformatf("the second push of picture %0d", cfg.abort_picture));
      commands_queued++;
      next_push++;
    end
    do @(negedge clk); while (edge_count + 2 < target);
    request_abort();
    $fdisplay(log_fd, "abort completed %0d edges after the push of picture %0d",
              abort_edge - pushed, cfg.abort_picture);
    if (abort_edge != target) begin
      fail($sformatf(
           "abort completed %0d edges after the push, expected %0d",
           abort_edge - pushed,
           cfg.abort_push_cycles
           ));
    end
  endtask

  // Abort at the edge that pushes the done record of picture A. A first pass runs up to that
  // push without the abort and measures it from the first push on irq_o, which is registered
  // and so rises one edge after the push sets PIC_DONE. IRQ_STATUS is cleared after every
  // record before A. The testbench then
  // resets the encoder and repeats the same stimulus cycle for cycle (sink always ready, no
  // input gaps), and the second pass writes the abort so that it completes at that edge.
  // irq_o must then show A's record pushed at the abort's edge.
  bit record_abort_written = 1'b0;
  bit record_abort_recovered = 1'b0;
  int irq_cleared_after = 0;
  longint record_push_offset = -1;

  task automatic abort_at_record_push();
    int picture = cfg.record_abort_picture;
    longint unsigned target;
    longint unsigned waited = 0;
    int rises;
    record_abort_written = 1'b1;

    // irq_o must fall so that it rises again for the record of A
    write_reg(RegIrqStatus, 32'h7F);
    repeat (3) @(negedge clk);
    if (irq || unit_end_edge.size() > picture) begin
      fail($sformatf("picture %0d ended or irq_o high before the abort was armed", picture));
      return;
    end
    rises = irq_rises;

    // First pass: the record push of A, then a reset and the same stimulus again
    if (record_push_offset < 0) begin
      while (irq_rises == rises && waited < 100_000) begin
        @(negedge clk);
        waited++;
      end
      if (irq_rises == rises) begin
        fail($sformatf("no record of picture %0d seen on irq_o", picture));
        return;
      end
      record_push_offset = longint'(irq_rise_edge) - 1 - longint'(first_push_edge);
      $fdisplay(log_fd, "PROBE record of picture %0d pushed %0d edges after the first push",
                picture, record_push_offset);
      $fdisplay(log_fd, "reset at cycle %0d with %0d pictures pushed, %0d done; starting over",
                cycle, next_push, accounted);
      generation++;
      restart_outputs();
      reset_and_setup();
      progress_cycle = cycle;
      irq_cleared_after = 0;
      record_abort_written = 1'b0;
      return;
    end

    target = first_push_edge + longint'(record_push_offset);
    do @(negedge clk); while (edge_count + 2 < target);
    request_record_abort();

    // Corner reached: the record of A pushed at the edge that completes the abort
    while (irq_rises == rises && waited < 100_000) begin
      @(negedge clk);
      waited++;
    end
    if (irq_rises == rises) begin
      fail($sformatf("no record of picture %0d seen on irq_o after the abort", picture));
    end else if (irq_rise_edge - 1 != abort_edge) begin
      fail($sformatf(
           "abort completed at edge %0d, record of picture %0d pushed at edge %0d: corner not reached",
           abort_edge,
           picture,
           irq_rise_edge - 1
           ));
    end else begin
      $fdisplay(log_fd, "CORNER abort completed at edge %0d, the edge that pushes the record of picture %0d",
                abort_edge, picture);
    end
  endtask

  task automatic request_record_abort();
    $fdisplay(log_fd, "abort at cycle %0d, %0d lines and %0d beats of picture %0d taken", cycle,
              in_line, in_beat, in_picture);
    u_monitor.note_abort();
    write_reg(RegCtrl, CtrlAbort);

    // The beats taken of the next picture are dropped with it
    if (in_picture > cfg.record_abort_picture) begin
      lost_picture = in_picture;
      commands_total--;
      $fdisplay(log_fd, "LOST picture %0d, its first beats were taken before the abort",
                lost_picture);
    end
  endtask

  // After the record of A (status 0): HALTED, status 3 for the queued command, ABORTED,
  // RESUME. Without the stop the run ends here, with what the encoder did instead.
  task automatic recover_after_record_abort();
    logic [31:0] data;
    logic [31:0] info;
    int unsigned waited = 0;
    record_abort_recovered = 1'b1;
    do begin
      read_reg(RegStatus, data);
      waited++;
    end while (!data[1] && waited < 2000);
    if (data[1]) begin
      recover_from_abort(cfg.record_abort_picture + 1);
      return;
    end
    fail($sformatf("STATUS %h after the abort at the record push of picture %0d, expected HALTED and IDR_REQUIRED",
                   data, cfg.record_abort_picture));
    read_reg(RegIrqStatus, data);
    if (!data[4]) fail($sformatf("IRQ_STATUS %h after the abort, ABORTED not set", data));
    do begin
      read_reg(RegStatus, data);
      waited++;
    end while (data[10:8] == 0 && waited < 20_000);
    if (data[10:8] != 0) begin
      read_reg(RegDoneInfo, info);
      fail($sformatf("the queued command ended with status %0d, expected 3", info[1:0]));
    end
    finish_run();
  endtask

  // One long sink stall, which fills every buffer behind the output and stops the input
  task automatic stall_sink();
    if (cfg.bs_stall_cycles == 0) return;
    while (cycle < longint'(cfg.bs_stall_at)) @(posedge clk);
    $fdisplay(log_fd, "sink stalled at cycle %0d for %0d cycles", cycle, cfg.bs_stall_cycles);
    u_sink.set_ready_percent(0);
    repeat (cfg.bs_stall_cycles) @(posedge clk);
    u_sink.set_ready_percent(cfg.bs_ready);
    $fdisplay(log_fd, "sink released at cycle %0d, %0d pixel beats waiting", cycle,
              u_source.pending());
  endtask

  // Watchdogs on the whole run and on progress
  initial begin
    wait (watchdog_cycles != 0);
    forever begin
      @(posedge clk);
      if (cycle >= watchdog_cycles) begin
        fail($sformatf(
             "watchdog after %0d cycles, %0d of %0d pictures done", cycle, accounted, commands_total
             ));
        finish_run();
      end
      if (cycle - progress_cycle > 200_000 + 4000 * longint'(width_mbs) * height_mbs) begin
        fail($sformatf(
             "no record for %0d cycles, %0d of %0d pictures done",
             cycle - progress_cycle,
             accounted,
             commands_total
             ));
        finish_run();
      end
    end
  end

  task automatic finish_run();
    string latency_note = cfg.latency_check != 0 ? "" : " (not checked in this case)";
    if (cfg.apb_noise != 0) check_noise();
    errors += u_apb_checker.errors + u_apb.errors + u_pix_rules.errors + u_bs_rules.errors +
        u_monitor.errors + u_sink.errors;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "stream bytes %0d, done record bytes %0d, NAL units %0d, cut %0d",
                stream_bytes, record_bytes, u_monitor.nal_units, u_monitor.cut_units);
      $fdisplay(log_fd, "LATENCY worst %0d cycles (%s) over %0d rows, target %0d%s", worst_latency,
                worst_where, rows_measured, latency_target, latency_note);
      $fdisplay(log_fd, "end at cycle %0d", cycle);
      $fdisplay(log_fd, "TB %s %0d errors", errors == 0 ? "PASS" : "FAIL", errors);
      $fclose(log_fd);
    end
    if (stream_fd != 0) $fclose(stream_fd);
    $display("tb_enc_intra_top: worst row latency %0d cycles (%s), target %0d", worst_latency,
             worst_where, latency_target);
    $display("tb_enc_intra_top: %s, %0d errors", errors == 0 ? "PASS" : "FAIL", errors);
    if (errors != 0) $fatal(1, "tb_enc_intra_top: %0d errors", errors);
    $finish;
  endtask

  // A transfer holds the bus for two cycles, and the idle cycle in which the requester waits
  // to start it repeats the last noise draw. Every other cycle of the run must have carried
  // noise, give or take a few wait states after a reset.
  task automatic check_noise();
    longint unsigned busy = 4 * u_apb.transfers + 16;
    longint unsigned least = cycle > busy ? cycle - busy : 0;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "APB noise in %0d idle cycles of %0d, %0d transfers, %0d parameter reads",
                u_apb.noise_cycles, cycle, u_apb.transfers, param_reads);
    end
    if (u_apb.noise_cycles < least || u_apb.noise_cycles == 0) begin
      fail($sformatf(
           "APB noise in only %0d cycles, at least %0d expected", u_apb.noise_cycles, least));
    end
    if (param_reads == 0) fail("no parameter register read back under APB noise");
  endtask

  // Reset, then the first access in the first cycle after the block leaves reset
  task automatic reset_and_setup();
    logic [31:0] data;
    logic slverr;
    rst_n = 1'b0;
    reset_params();
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    pixels_released = 1'b1;

    // With early_access the first write starts while the release is still synchronized. Its
    // access phase begins at the second edge, where the block is still in reset, so it must
    // wait at least once and then complete normally.
    if (cfg.early_access != 0) begin
      u_apb.write(RegIrqEnable, 32'h0000_005A, slverr);
      $fdisplay(log_fd, "write started in the reset release took %0d wait states",
                u_apb.last_waits);
      if (slverr || u_apb.last_waits == 0) begin
        fail($sformatf(
             "write started in the reset release: PSLVERR %b after %0d wait states",
             slverr,
             u_apb.last_waits
             ));
      end
      read_reg(RegIrqEnable, data);
      if (data != 32'h0000_005A) fail($sformatf("IRQ_ENABLE %h after the early write", data));
    end else begin
      repeat (2) @(posedge clk);
      #1;
    end
    read_reg(RegId, data);
    if (data != 32'h4B41_0180) fail($sformatf("ID reads %h", data));
    if (cfg.early_access == 0 && u_apb.last_waits != 0) begin
      fail($sformatf("first access after reset took %0d wait states", u_apb.last_waits));
    end
    read_reg(RegStatus, data);
    if (data != 32'h4) fail($sformatf("STATUS reads %h after reset", data));
    reset_end_cycle = cycle;
    write_reg(RegIrqEnable, 32'h1F);
    if (cfg.refusals != 0) check_refusals();
    if (cfg.register_checks != 0) check_registers();
    if (cfg.command_checks != 0 || cfg.cpb_check != 0) check_commands();
  endtask

  // Five commands with their pixels held: one popped and four queued, so that a push meets a
  // full queue
  task automatic fill_command_queue();
    logic [31:0] data;
    pixel_hold = 1'b1;
    do begin
      push_picture(next_push);
      next_push++;
      read_reg(RegStatus, data);
    end while (data[6:4] < 4 && next_push < 6);
    if (data[6:4] != 4) fail($sformatf("STATUS %h after %0d pushes", data, next_push));
    write_reg(RegPicSize, {4'h0, 12'(cfg.height), 3'h0, 13'd16});
    expect_refused_exactly("WIDTH 16 into a full queue", ErrQueueFull);
    write_sequence(cfg.width);
    write_reg(RegFrameCtrl, {12'h0, 4'(next_push % 16), 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
    expect_refused_exactly("a valid command into a full queue", ErrQueueFull);
    read_reg(RegStatus, data);
    if (data[6:4] != 4) fail($sformatf("STATUS %h after the pushes into a full queue", data));
    pixel_hold = 1'b0;
  endtask

  // With four records unread no picture may start, so the stream stops after four access units
  task automatic check_done_hold(output bit progressed);
    logic [31:0] data;
    progressed = 1'b0;
    read_reg(RegStatus, data);
    if (data[10:8] < 4) return;
    progressed = 1'b1;
    progress_cycle = cycle;
    repeat (DoneHoldCycles) @(posedge clk);
    read_reg(RegStatus, data);
    $fdisplay(log_fd, "done queue full at cycle %0d, STATUS %h, %0d access units", cycle, data,
              u_monitor.access_units);
    if (data[10:8] != 4 || data[6:4] != 3'(commands_queued - 4)) begin
      fail($sformatf(
           "STATUS %h with the done queue full and %0d commands pushed", data, commands_queued));
    end
    if (u_monitor.access_units != 4 || u_monitor.packet_open()) begin
      fail($sformatf(
           "%0d access units (packet %s) while the done queue was full",
           u_monitor.access_units,
           u_monitor.packet_open() ? "open" : "closed"
           ));
    end
    done_hold_checked = 1'b1;
  endtask

  // Beats before a tuser are discarded, so the command waits with no record until the next
  // picture arrives with its tuser
  task automatic check_untagged();
    logic [31:0] data;
    longint unsigned wait_cycles = longint'(RowCyclesPerMb) * width_mbs * height_mbs;
    bit any;
    while (accounted < cfg.untagged_picture) begin
      collect_done(any);
      if (!any) repeat (8) @(posedge clk);
    end
    while (u_source.pending() != 0) @(posedge clk);
    repeat (wait_cycles) @(posedge clk);
    read_reg(RegStatus, data);
    $fdisplay(log_fd, "picture %0d sent without tuser, %0d cycles later STATUS %h",
              cfg.untagged_picture, wait_cycles, data);
    if (accounted != cfg.untagged_picture || data[10:8] != 0) begin
      fail($sformatf(
           "a record for command %0d came before a picture with tuser (STATUS %h)",
           cfg.untagged_picture,
           data
           ));
    end
    progress_cycle = cycle;
    untagged_hold  = 1'b0;
  endtask

  // An abort with nothing queued or running sets IDR_REQUIRED alone. It drops every beat
  // taken, so a picture whose tuser was taken is lost and the next command codes the first
  // picture that starts after the abort.
  task automatic abort_while_idle();
    logic [31:0] data;
    int unsigned waited = 0;
    string packet;
    do begin
      read_reg(RegStatus, data);
      waited++;
    end while (data[0] && waited < 1000);
    if (cfg.idle_abort_stall != 0) begin
      u_sink.set_ready_percent(0);
      repeat (2) @(posedge clk);
    end
    packet = u_monitor.packet_open() ? "open" : "closed";
    $fdisplay(log_fd, "abort while idle at cycle %0d, STATUS %h, packet %s", cycle, data, packet);
    write_reg(RegCtrl, CtrlAbort);
    $fdisplay(log_fd,
              "abort while idle written at cycle %0d, %0d lines and %0d beats of picture %0d taken",
              cycle, in_line, in_beat, in_picture);
    note_idle_loss();

    // A second abort, back to back or while the input is still discarding
    if (cfg.idle_abort_again >= 0) begin
      repeat (cfg.idle_abort_again) @(posedge clk);
      write_reg(RegCtrl, CtrlAbort);
      $fdisplay(log_fd,
                "second abort while idle written at cycle %0d, %0d lines and %0d beats taken",
                cycle, in_line, in_beat);
    end

    // Nothing may be offered on the stream while idle, a cut beat included
    for (int i = 0; i < 20; i++) begin
      @(posedge clk);
      if (bs_req.tvalid) begin
        fail($sformatf("bitstream beat offered at cycle %0d after an abort while idle", cycle));
        break;
      end
    end
    read_reg(RegStatus, data);
    if (data[0] || data[1] || !data[2] || data[6:4] != 0 || data[10:8] != 0) begin
      fail($sformatf("STATUS %h after an abort while idle, expected IDR_REQUIRED alone", data));
    end
    read_reg(RegError, data);
    if (data != 0) fail($sformatf("ERROR %h after an abort while idle", data));
    read_reg(RegIrqStatus, data);
    $fdisplay(log_fd, "IRQ_STATUS %h after the abort while idle", data);
    if (data[4]) fail($sformatf("IRQ_STATUS %h sets ABORTED after an abort while idle", data));
    if (u_monitor.pending() != 0 || u_monitor.packet_open()) begin
      fail($sformatf(
           "%0d bytes received (packet %s) after an abort while idle",
           u_monitor.pending(),
           u_monitor.packet_open() ? "open" : "closed"
           ));
    end

    // The sink stays stalled while the next command starts
    if (cfg.idle_abort_stall != 0) begin
      fork
        begin
          repeat (cfg.idle_abort_stall) @(posedge clk);
          $fdisplay(log_fd, "sink released at cycle %0d after the abort while idle", cycle);
          u_sink.set_ready_percent(cfg.bs_ready);
        end
      join_none
    end
    idle_abort_done = 1'b1;
  endtask

  // Every picture whose tuser beat was taken before the abort is lost. The testbench handles
  // one such picture, which is all that a line buffer of two rows can hold for the cases.
  task automatic note_idle_loss();
    int next_input = input_of(accounted);
    if (in_picture < next_input) return;
    if (in_picture > next_input) begin
      fail($sformatf(
           "pictures %0d to %0d started before the abort while idle", next_input, in_picture));
      return;
    end
    lost_picture = in_picture;
    commands_total--;
    $fdisplay(log_fd, "LOST picture %0d, its first beats were taken before the abort while idle",
              lost_picture);
  endtask

  // Everything seen before a reset is dropped, and the sequence starts again
  task automatic restart_outputs();
    $fclose(stream_fd);
    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    next_push = 0;
    accounted = 0;
    commands_queued = 0;
    feed_gate = 0;
    stream_bytes = 0;
    underflow_records = 0;
    record_bytes = 0;
    row_in_time.delete();
  endtask

  // Main sequence
  initial begin
    bit ok;
    bit any;
    logic [31:0] data;
    longint unsigned reset_cycle;
    int seed;

    seed = 1;
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("input=%s", input_path)) input_path = "";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("seed=%d", seed));
    log_fd = $fopen({out_dir, "/tb.log"}, "w");
    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    input_fd = $fopen(input_path, "rb");
    if (log_fd == 0 || stream_fd == 0) begin
      fail($sformatf("cannot write into %s", out_dir));
      finish_run();
    end
    if (input_fd == 0) begin
      fail($sformatf("cannot read %s", input_path));
      finish_run();
    end
    read_case(ok);
    if (!ok) finish_run();
    u_apb.noise = cfg.apb_noise != 0;

    width_mbs = (cfg.width + 15) / 16;
    commands_total = cfg.untagged_picture >= 0 ? cfg.frames - 1 : cfg.frames;
    height_mbs = (cfg.height + 15) / 16;
    lines_per_picture = cfg.height * 3 / 2;
    beats_per_line = cfg.width / 4;
    latency_target = 2 * RowCyclesPerMb * longint'(width_mbs);
    malform_bound = 4 * RowCyclesPerMb * longint'(width_mbs) * height_mbs;
    abort_open = cfg.abort_picture >= 0;
    u_source.set_gap_percent(cfg.pix_gap);
    u_sink.set_ready_percent(cfg.bs_ready);
    watchdog_cycles = 1_000_000 + longint'(cfg.frames) * width_mbs * height_mbs * 4000;
    if (cfg.row_cycles > 0) watchdog_cycles += longint'(cfg.frames) * height_mbs * cfg.row_cycles;
    $fdisplay(log_fd, "case %s, %0dx%0d, %0d pictures, seed %0d, latency target %0d cycles",
              case_path, cfg.width, cfg.height, cfg.frames, seed, latency_target);

    #1;
    if (cfg.pixels_first != 0) begin
      fork
        feed_pixels();
      join_none
    end
    reset_and_setup();
    reset_cycle = cfg.reset_at > 0 ? cycle + longint'(cfg.reset_at) : 0;
    progress_cycle = cycle;
    fork
      if (cfg.pixels_first == 0) feed_pixels();
      stall_sink();
    join_none
    if (cfg.queue_checks != 0) fill_command_queue();

    while (accounted < commands_total) begin
      any = 1'b0;
      if (reset_cycle != 0 && cycle >= reset_cycle) begin
        $fdisplay(log_fd, "reset at cycle %0d with %0d pictures pushed, %0d done; starting over",
                  cycle, next_push, accounted);
        reset_cycle = 0;
        generation++;
        restart_outputs();
        reset_and_setup();
        progress_cycle = cycle;
      end
      // The abort waits a while for a slice on the way out, so that the cut is exercised
      if (abort_requested && !abort_written) begin
        if (abort_deadline == 0) abort_deadline = cycle + AbortWait;
        case (cfg.abort_when)
          AbortWhenRowEnd: begin
            // The monitor closes the packet one edge after its last beat
            bit closed;
            closed = 1'b0;
            while (!closed && cycle < abort_deadline) begin
              @(posedge clk);
              if (bs_req.tvalid && bs_rsp.tready && bs_req.tlast) begin
                @(posedge clk);
                closed = !u_monitor.packet_open();
              end
            end
            if (!closed) fail("no slice ended before the abort");
            request_abort();
          end
          AbortWhenNow: request_abort();
          default: if (u_monitor.packet_open() || cycle >= abort_deadline) request_abort();
        endcase
      end
      // The picture may end before all its beats are taken, when the encoder reads the broken
      // line as the start of another picture
      if (cfg.malform != MalformNone && abort_open && !abort_written) begin
        if (malformed_coded) begin
          recover_from_malformed();
        end else if (malformed_sent_cycle != 0 && cycle > malformed_sent_cycle + malform_bound) begin
          fail($sformatf(
               "picture %0d not coded within %0d cycles of its malformed line",
               cfg.abort_picture,
               malform_bound
               ));
          request_abort();
        end
      end
      if (untagged_sent && untagged_hold) check_untagged();
      if (next_push == cfg.idle_abort && !idle_abort_done && accounted == next_push) begin
        if (cfg.idle_abort_line < 0 || idle_abort_requested) begin
          abort_while_idle();
        end else begin
          if (idle_abort_deadline == 0) idle_abort_deadline = cycle + AbortWait;
          if (cycle >= idle_abort_deadline) begin
            fail($sformatf(
                 "line %0d beat %0d of picture %0d not taken within %0d cycles",
                 cfg.idle_abort_line,
                 cfg.idle_abort_beat,
                 cfg.idle_abort,
                 AbortWait
                 ));
            abort_while_idle();
          end
        end
      end
      // A pixels_first case pushes its first command once the pixels have waited a while
      if (cfg.pixels_first != 0 && next_push == 0 && cycle >= reset_end_cycle + 2000 &&
          !(cfg.idle_abort == 0 && !idle_abort_done)) begin
        $fdisplay(log_fd, "first push at cycle %0d, %0d pixel beats taken before it", cycle,
                  u_pix_rules.transfers);
      end
      if (next_push < commands_total && next_push - accounted < CommandsAhead &&
          !(cfg.pixels_first != 0 && next_push == 0 && cycle < reset_end_cycle + 2000) &&
          !(abort_written && abort_open) && !(next_push == cfg.idle_abort && !idle_abort_done) &&
          !(cfg.malform != MalformNone && abort_open && next_push > cfg.abort_picture)) begin
        push_picture(next_push);
        next_push++;
        any = 1'b1;
        if (cfg.abort_push_cycles != 0 && next_push == cfg.abort_picture + 1 && !abort_written) begin
          abort_after_push();
        end
      end
      if (cfg.record_abort_picture > 0 && accounted < cfg.record_abort_picture &&
          accounted > irq_cleared_after) begin
        write_reg(RegIrqStatus, 32'h7F);
        irq_cleared_after = accounted;
      end
      if (cfg.record_abort_picture > 0 && !record_abort_written &&
          accounted == cfg.record_abort_picture && next_push > accounted + 1) begin
        abort_at_record_push();
        if (!record_abort_written) continue;
      end
      if (record_abort_written && !record_abort_recovered &&
          accounted == cfg.record_abort_picture + 1) begin
        recover_after_record_abort();
      end
      if (cfg.done_hold != 0 && !done_hold_checked) check_done_hold(ok);
      else collect_done(ok);
      if (!ok && !any) repeat (8) @(posedge clk);
    end

    // Final state
    repeat (20) @(posedge clk);
    read_reg(RegIrqStatus, data);
    if (!data[0]) fail("PIC_DONE never set");
    if (data[2] || data[3]) fail($sformatf("IRQ_STATUS %h at the end", data));
    if (data[1] != (underflow_records != 0)) begin
      fail($sformatf("IRQ_STATUS %h at the end after %0d underflow records", data, underflow_records
           ));
    end
    read_reg(RegError, data);
    if (data != 0) fail($sformatf("ERROR %h at the end", data));
    read_reg(RegStatus, data);
    if (data[0] || data[1] || data[6:4] != 0 || data[10:8] != 0) begin
      fail($sformatf("STATUS %h at the end", data));
    end
    if (!irq) fail("irq_o low with PIC_DONE enabled and set");
    read_reg(RegPerfMbs, data);
    $fdisplay(log_fd, "PERF_MBS %0d", data);
    if (cfg.register_checks != 0) check_registers_at_end();
    if (u_monitor.pending() != 0) begin
      fail($sformatf("%0d bitstream bytes after the last record", u_monitor.pending()));
    end
    if (u_monitor.packet_open()) fail("bitstream packet open after the last record");
    if (u_source.pending() != 0) fail($sformatf("%0d pixel beats not taken", u_source.pending()));
    finish_run();
  end

endmodule
