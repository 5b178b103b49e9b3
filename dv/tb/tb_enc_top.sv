// Top-level testbench of the frame encoder
module tb_enc_top;
  import kul_pkg::*;
  import kul_tb_regs_pkg::*;

`ifdef KUL_SMALL_CFG
  localparam cfg_t DutCfg = EncSmallCfg;
`else
  localparam cfg_t DutCfg = EncCfg;
`endif

  // Memory map of the test
  localparam longint unsigned SrcBase = 64'h12_0000_0000;
  localparam longint unsigned SrcFrameStride = 64'h0200_0000;
  localparam longint unsigned SrcChromaOffset = 64'h0100_0000;
  localparam longint unsigned ReconBase = 64'h34_0000_0000;
  localparam longint unsigned ReconStride = 64'h0100_0000;
  localparam longint unsigned RingBase = 64'h56_0000_0000;
  localparam longint unsigned RingRebase = 64'h56_0010_0000;
  localparam int unsigned ReconBuffers = 3;

  // Abort timing: the wait before the abort and the bound from the abort write to the record
  localparam longint unsigned AbortDelayPerMb = 1000;
  localparam longint unsigned AbortRecordBound = 20_000;
  // Cycles that a command pushed while HALTED must stay in the queue
  localparam int unsigned HaltedWait = 2000;
  // Cycles from the RING_RD_PTR write that frees a full ring to the next ring write
  localparam longint unsigned RingResumeCycles = 3;
  // Picture that tag_hold keeps waiting on the camera tag
  localparam int TagHoldPicture = 1;
  // Buffers that overlap, where only the end of every picture is checked
  localparam int OverlapRef = 1;
  localparam int OverlapRing = 2;

  // Stall counters: source rows withheld in picture 1, the ring not read in picture 2, and
  // the window counter of picture 3 at the lowest read latency against picture 4 at 200
  localparam int StallRowsPicture = 1;
  localparam int StallRingPicture = 2;
  localparam int FastMemoryPicture = 3;
  localparam int SlowMemoryPicture = 4;

  // What an abort waits for before it is written
  localparam int AbortOnRows = 0;
  localparam int AbortOnRingFull = 1;
  localparam int AbortOnRestart = 2;
  localparam int AbortOnBytes = 3;

  // Cycles from the edge that pushes a done record to the cycle in which the testbench
  // first samples irq_o high for it. An abort one edge earlier stops the picture and one
  // edge later finds the encoder idle, which is how the value was found.
  localparam longint unsigned RecordIrqLead = 2;
  // Cycles from the stopped picture's irq_o to the RESUME that starts the next picture
  localparam longint unsigned ResumeAtOnceBound = 40;
  // Cycles that a picture waits on a ring smaller than one beat before the abort
  localparam int unsigned SmallRingWait = 20_000;

  // Cycles from the start of an APB write to the cycle it completes, as the restart monitor
  // counts them
  localparam longint unsigned ApbWriteLead = 3;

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
  localparam logic [11:0] RegSrcLumaLo = 12'h040;
  localparam logic [11:0] RegSrcLumaHi = 12'h044;
  localparam logic [11:0] RegSrcChromaLo = 12'h048;
  localparam logic [11:0] RegSrcChromaHi = 12'h04C;
  localparam logic [11:0] RegReconLo = 12'h050;
  localparam logic [11:0] RegReconHi = 12'h054;
  localparam logic [11:0] RegRefLo = 12'h058;
  localparam logic [11:0] RegRefHi = 12'h05C;
  localparam logic [11:0] RegFrameCtrl = 12'h060;
  localparam logic [11:0] RegRingBaseLo = 12'h070;
  localparam logic [11:0] RegRingBaseHi = 12'h074;
  localparam logic [11:0] RegRingSize = 12'h078;
  localparam logic [11:0] RegRingWrPtr = 12'h07C;
  localparam logic [11:0] RegRingRdPtr = 12'h080;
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

  // Case settings
  typedef struct {
    int width;
    int height;
    int frames;
    int qp;
    int idr_period;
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
    int slice_max;
    int ring_size;
    int ring_drain_delay;
    int rows_paced;
    int rdlat;
    int axi_ready;
    int axi_gap;
    int perf_target;
    int recon_offset;
    int reset_at;
    int error_picture;
    int error_row;
    longint refuse_cpb_size;
    int abort_picture;
    int abort_rows;
    int abort_on;
    int abort_restart;
    int stream_error_picture;
    int error_resp;
    int abort_in_stop;
    int ring_rebase;
    int slice_irq;
    int ring_threshold;
    int stall_rows;
    int stall_ring;
    int early_access;
    int abort_halted;
    int tag_hold;
    int overlap;
    int ring_resume;
    int error_after_abort;
    int zero_ring;
    int abort_tag_behind;
    int resume_at_once;
    int abort_bytes;
    int ring_read_chunk;
    int aborted_read;
    int abort_at_record;
    int expect_dbf_split;
    int apb_noise;
  } case_t;

  // Widths pushed at 16 rows that must be refused, one refuse_width line each
  int refuse_widths[$];

  case_t cfg;
  string case_path;
  string input_path;
  string out_dir;
  int log_fd;
  int stream_fd;
  int recon_fd;

  // Derived sizes
  int width_mbs;
  int height_mbs;
  int num_mbs;
  int luma_pitch;
  int chroma_pitch;
  longint unsigned watchdog_cycles;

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
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic [11:0] src_rows = '0;
  logic [3:0] src_tag = '0;
  logic irq;

  kul_enc_top #(
      .Cfg(DutCfg)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .src_rows_i(src_rows),
      .src_tag_i (src_tag),
      .irq_o     (irq)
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

  kul_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // Stage scoreboard against the model's stage traces, active with +trace=DIR
  kul_stage_monitor u_stage_monitor ();

  kul_axi_checker #(
      .ReleaseEdges(2)
  ) u_axi_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  // Errors
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("tb_enc_top: ERROR %s", message);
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
        idr_period: 0,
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
        slice_max: 0,
        ring_size: 65536,
        ring_drain_delay: 0,
        rows_paced: 0,
        rdlat: 0,
        axi_ready: 0,
        axi_gap: 0,
        perf_target: 0,
        recon_offset: 0,
        reset_at: 0,
        error_picture: 0,
        error_row: 0,
        refuse_cpb_size: 0,
        abort_picture: -1,
        abort_rows: 0,
        abort_on: AbortOnRows,
        abort_restart: 1,
        stream_error_picture: 0,
        error_resp: 2,
        abort_in_stop: 0,
        ring_rebase: 0,
        slice_irq: 0,
        ring_threshold: 0,
        stall_rows: 0,
        stall_ring: 0,
        early_access: 0,
        abort_halted: 0,
        tag_hold: 0,
        overlap: 0,
        ring_resume: 0,
        error_after_abort: 0,
        zero_ring: 0,
        abort_tag_behind: 0,
        resume_at_once: 0,
        abort_bytes: 0,
        ring_read_chunk: 0,
        aborted_read: 0,
        abort_at_record: 0,
        expect_dbf_split: 0,
        apb_noise: 0
    };
    refuse_widths.delete();
    ok = 1'b0;
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read case %s", case_path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      int hash;
      hash = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          hash = i;
          break;
        end
      end
      if (hash >= 0) line = line.substr(0, hash - 1);
      key   = "";
      value = "";
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      case (key)
        "width": cfg.width = parse_int(value);
        "height": cfg.height = parse_int(value);
        "frames": cfg.frames = parse_int(value);
        "qp": cfg.qp = parse_int(value);
        "idr_period": cfg.idr_period = parse_int(value);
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
        "slice_max": cfg.slice_max = parse_int(value);
        "ring_size": cfg.ring_size = parse_int(value);
        "ring_drain_delay": cfg.ring_drain_delay = parse_int(value);
        "rows_paced": cfg.rows_paced = parse_int(value);
        "rdlat": cfg.rdlat = parse_int(value);
        "axi_ready": cfg.axi_ready = parse_int(value);
        "axi_gap": cfg.axi_gap = parse_int(value);
        "perf_target": cfg.perf_target = parse_int(value);
        "recon_offset": cfg.recon_offset = parse_int(value);
        "reset_at": cfg.reset_at = parse_int(value);
        "error_picture": cfg.error_picture = parse_int(value);
        "error_row": cfg.error_row = parse_int(value);
        "refuse_cpb_size": cfg.refuse_cpb_size = parse_int(value);
        "abort_picture": cfg.abort_picture = parse_int(value);
        "abort_rows": cfg.abort_rows = parse_int(value);
        "abort_on": begin
          case (value)
            "rows": cfg.abort_on = AbortOnRows;
            "ring_full": cfg.abort_on = AbortOnRingFull;
            "restart": cfg.abort_on = AbortOnRestart;
            "bytes": cfg.abort_on = AbortOnBytes;
            default: fail($sformatf("abort_on %s is not rows, ring_full, restart or bytes", value));
          endcase
        end
        "abort_restart": cfg.abort_restart = parse_int(value);
        "stream_error_picture": cfg.stream_error_picture = parse_int(value);
        "error_resp": cfg.error_resp = parse_int(value);
        "abort_in_stop": cfg.abort_in_stop = parse_int(value);
        "ring_rebase": cfg.ring_rebase = parse_int(value);
        "slice_irq": cfg.slice_irq = parse_int(value);
        "ring_threshold": cfg.ring_threshold = parse_int(value);
        "stall_rows": cfg.stall_rows = parse_int(value);
        "stall_ring": cfg.stall_ring = parse_int(value);
        "early_access": cfg.early_access = parse_int(value);
        "abort_halted": cfg.abort_halted = parse_int(value);
        "tag_hold": cfg.tag_hold = parse_int(value);
        "overlap": cfg.overlap = parse_int(value);
        "ring_resume": cfg.ring_resume = parse_int(value);
        "error_after_abort": cfg.error_after_abort = parse_int(value);
        "zero_ring": cfg.zero_ring = parse_int(value);
        "abort_tag_behind": cfg.abort_tag_behind = parse_int(value);
        "resume_at_once": cfg.resume_at_once = parse_int(value);
        "abort_bytes": cfg.abort_bytes = parse_int(value);
        "ring_read_chunk": cfg.ring_read_chunk = parse_int(value);
        "aborted_read": cfg.aborted_read = parse_int(value);
        "abort_at_record": cfg.abort_at_record = parse_int(value);
        "expect_dbf_split": cfg.expect_dbf_split = parse_int(value);
        "apb_noise": cfg.apb_noise = parse_int(value);
        "refuse_width": refuse_widths.push_back(parse_int(value));
        default: ;
      endcase
    end
    $fclose(fd);
    if (cfg.width < 16 || cfg.height < 16 || cfg.frames < 1 || cfg.width % 2 != 0 ||
        cfg.height % 2 != 0) begin
      fail("case has no valid picture size or frame count");
      return;
    end
    ok = 1'b1;
  endtask

  // Addresses
  function automatic longint unsigned src_luma_base(int pic);
    return SrcBase + longint'(pic) * SrcFrameStride;
  endfunction

  function automatic longint unsigned src_chroma_base(int pic);
    return src_luma_base(pic) + SrcChromaOffset;
  endfunction

  function automatic longint unsigned recon_base(int pic);
    return ReconBase + longint'(pic % ReconBuffers) * ReconStride + longint'(cfg.recon_offset);
  endfunction

  // The picture stopped by an AXI error or an abort is coded again as an IDR picture
  function automatic bit is_idr(int pic);
    return pic == 0 || (cfg.idr_period > 0 && pic % cfg.idr_period == 0) ||
        (cfg.error_picture > 0 && pic == cfg.error_picture) ||
        (cfg.stream_error_picture > 0 && pic == cfg.stream_error_picture) ||
        (cfg.abort_picture > 0 && pic == cfg.abort_picture);
  endfunction

  // IDR pictures of the command sequence before any stop
  function automatic bit scheduled_idr(int pic);
    return pic == 0 || (cfg.idr_period > 0 && pic % cfg.idr_period == 0);
  endfunction

  // The picture that an error or abort stops, before the stop
  function automatic int stop_picture();
    if (cfg.error_picture > 0) return cfg.error_picture;
    if (cfg.stream_error_picture > 0) return cfg.stream_error_picture;
    return cfg.abort_picture;
  endfunction

  // Register access
  logic [31:0] param_written[int];

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("write of %h to %h refused", data, addr));
    else if (is_param(addr)) param_written[int'(addr)] = data;
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("read of %h refused", addr));
  endtask

  // Source pictures
  task automatic load_rows(int pic, int first_row, int rows);
    bit ok;
    longint unsigned frame_offset = longint'(pic) * cfg.width * cfg.height * 3 / 2;
    u_mem.load_file(input_path, frame_offset + longint'(first_row) * cfg.width, src_luma_base(pic
                    ) + longint'(first_row) * luma_pitch, cfg.width, rows, luma_pitch, ok);
    if (!ok) fail($sformatf("cannot load luma rows of picture %0d", pic));
  endtask

  task automatic load_chroma_rows(int pic, int first_row, int rows);
    bit ok;
    longint unsigned frame_offset = longint'(pic) * cfg.width * cfg.height * 3 / 2;
    u_mem.load_file(
        input_path,
        frame_offset + longint'(cfg.width) * cfg.height + longint'(first_row) * cfg.width,
        src_chroma_base(pic) + longint'(first_row) * chroma_pitch, cfg.width, rows, chroma_pitch,
        ok);
    if (!ok) fail($sformatf("cannot load chroma rows of picture %0d", pic));
  endtask

  // Sequence registers, written before every push
  task automatic write_sequence();
    write_reg(RegPicSize, {4'h0, 12'(cfg.height), 3'h0, 13'(cfg.width)});
    write_reg(RegSrcPitch, {16'(chroma_pitch), 16'(luma_pitch)});
    write_reg(RegRcCtrl, {
              4'h0, 4'(cfg.qp_step), 2'h0, 6'(cfg.qp_max), 2'h0, 6'(cfg.qp_min), 7'h0, 1'(cfg.rc)});
    write_reg(RegBitrate, 32'(cfg.bitrate));
    write_reg(RegCpbSize, 32'(cfg.cpb_size));
    write_reg(RegFrameRate, {16'(cfg.fps_den), 16'(cfg.fps_num)});
    write_reg(RegSliceMax, 32'(cfg.slice_max));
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

  // Pictures pushed, done records collected
  bit stall_mode = 1'b0;
  bit one_at_a_time = 1'b0;
  bit error_pending = 1'b0;
  bit abort_pending = 1'b0;
  bit abort_sent = 1'b0;
  int pushed = 0;
  int collected = 0;
  longint unsigned push_cycle[int];
  longint unsigned done_cycle[int];

  task automatic write_address(logic [11:0] low_reg, logic [11:0] high_reg, longint unsigned addr);
    write_reg(low_reg, addr[31:0]);
    write_reg(high_reg, {24'h0, addr[39:32]});
  endtask

  // Sequence and picture registers
  always @(negedge rst_n) param_written.delete();

  // A stray write in the setup phase of a read may show only in the next read of the same
  // register, so each one is read twice
  task automatic check_params(int pic);
    logic [31:0] data;
    logic [31:0] expected;
    for (int pass = 0; pass < 2; pass++) begin
      for (int addr = RegPicSize; addr <= RegFrameCtrl; addr += 4) begin
        expected = param_written.exists(addr) ? param_written[addr] : param_reset(12'(addr));
        expected &= param_fields(12'(addr));
        read_reg(12'(addr), data);
        if (data !== expected) begin
          fail($sformatf("picture %0d: %s reads %h in read %0d, expected %h", pic,
                         param_name(12'(addr)), data, pass + 1, expected));
        end
      end
    end
  endtask

  task automatic push_picture(int pic);
    bit attempt;
    write_sequence();
    write_address(RegSrcLumaLo, RegSrcLumaHi, src_luma_base(pic));
    write_address(RegSrcChromaLo, RegSrcChromaHi, src_chroma_base(pic));
    write_address(RegReconLo, RegReconHi, recon_base(pic));
    // overlap 1 points the reference at the buffer that the picture writes
    write_address(RegRefLo, RegRefHi, recon_base(
                  cfg.overlap == OverlapRef ? pic : pic + ReconBuffers - 1));
    // The attempt that a stop cuts is P unless the IDR period makes it IDR
    attempt = (abort_pending && pic == cfg.abort_picture) ||
        (error_pending && cfg.stream_error_picture > 0 && pic == cfg.stream_error_picture);
    write_reg(
        RegFrameCtrl, {
        12'h0, 4'(pic % 16), 2'b00, 6'(cfg.qp), 7'h0, 1'(attempt ? scheduled_idr(pic) : is_idr(pic))
        });
    if (cfg.apb_noise != 0) check_params(pic);
    write_reg(RegCtrl, 32'h1);
    push_cycle[pic] = cycle;

    // Pictures queued behind the one to be aborted leave the camera on its tag, because a
    // later tag would release every row of it
    if (cfg.rows_paced == 0 && !(abort_pending && pic > cfg.abort_picture) &&
        !(stall_mode && pic == StallRowsPicture) &&
        !(cfg.tag_hold > 0 && pic == TagHoldPicture)) begin
      @(negedge clk);
      src_tag = 4'(pic % 16);
      src_rows = 12'(abort_pending && pic == cfg.abort_picture && cfg.abort_on == AbortOnRows ?
                     cfg.abort_rows : cfg.height);

      // A camera tag that far behind the command makes none of its rows count
      if (abort_pending && pic == cfg.abort_picture && cfg.abort_tag_behind > 0) begin
        src_tag  = 4'((pic + 16 - cfg.abort_tag_behind % 16) % 16);
        src_rows = 12'(cfg.height);
      end
    end
  endtask

  // Bitstream ring
  longint unsigned ring_base = RingBase;
  bit ring_hold = 1'b0;
  longint unsigned ring_read = 0;
  longint unsigned stream_bytes = 0;
  longint unsigned last_drain_cycle = 0;
  byte unsigned ring_bytes[$];

  task automatic drain_ring();
    logic [31:0] write_ptr;
    if (ring_hold) return;
    read_reg(RegRingWrPtr, write_ptr);
    if (write_ptr >= 32'(cfg.ring_size)) begin
      fail($sformatf("RING_WR_PTR %0d outside the ring", write_ptr));
      return;
    end
    if (write_ptr == 32'(ring_read)) return;
    for (int taken = 0; 32'(ring_read) != write_ptr; taken++) begin
      if (cfg.ring_read_chunk > 0 && taken == cfg.ring_read_chunk) break;
      ring_bytes.push_back(u_mem.read_byte(ring_base + ring_read));
      ring_read = (ring_read + 1) % cfg.ring_size;
      stream_bytes++;
    end
    write_reg(RegRingRdPtr, 32'(ring_read));
    last_drain_cycle = cycle;
    progress_cycle   = cycle;
  endtask

  // Reconstruction, de-tiled from macroblock columns into planar 4:2:0
  task automatic dump_recon(int pic);
    longint unsigned base = recon_base(pic);
    longint unsigned chroma = base + 256 * longint'(width_mbs) * height_mbs;
    int coded_width = 16 * width_mbs;
    int coded_height = 16 * height_mbs;
    for (int y = 0; y < coded_height; y++) begin
      for (int x = 0; x < coded_width; x++) begin
        $fwrite(recon_fd, "%c", u_mem.read_byte(
                base + longint'(x / 16) * 256 * height_mbs + 16 * y + x % 16));
      end
    end
    for (int component = 0; component < 2; component++) begin
      for (int y = 0; y < coded_height / 2; y++) begin
        for (int x = 0; x < coded_width / 2; x++) begin
          $fwrite(recon_fd, "%c", u_mem.read_byte(
                  chroma + longint'(x / 8) * 128 * height_mbs + 16 * y + 2 * (x % 8) + component));
        end
      end
    end
  endtask

  // Done records
  int ended_pictures = 0;
  int stopped_fd = 0;
  byte unsigned stream_all[$];
  longint unsigned record_ends[$];
  longint unsigned early_before = 0;
  longint unsigned expected_offset = 0;
  longint unsigned record_bytes = 0;
  longint unsigned p_cycles = 0;
  int p_pictures = 0;

  // The bytes of a stopped picture are whole NAL units. A unit ends with its stop bit, so its
  // last byte is nonzero. A filler NAL unit may only come last, as a four-byte start code,
  // the header 0x0C, bytes 0xFF and the trailing 0x80, at least 6 bytes in all. With a full
  // ring at the stop the bytes end where the ring was full, so the last unit may be cut.
  byte unsigned stopped_bytes[$];
  bit filler_before_abort = 1'b0;

  task automatic check_stopped_units(int pic);
    int unit_count = 0;
    int start = -1;
    int filler_at = -1;
    bit ring_full = cfg.abort_on == AbortOnRingFull;
    for (int i = 0; i + 3 < stopped_bytes.size(); i++) begin
      if (stopped_bytes[i] != 0 || stopped_bytes[i+1] != 0 || stopped_bytes[i+2] != 1) continue;
      if (filler_at >= 0) begin
        fail($sformatf("stopped picture %0d has a NAL unit at byte %0d after its filler", pic, i));
      end
      if (start >= 0) check_stopped_unit(pic, start, i);
      start = i + 3;
      unit_count++;
      if ((stopped_bytes[i+3] & 8'h1F) == 8'd12) filler_at = i > 0 ? i - 1 : 0;
    end
    if (filler_at >= 0) begin
      check_stopped_filler(pic, filler_at, ring_full);
    end else if (start >= 0 && !ring_full) begin
      check_stopped_unit(pic, start, stopped_bytes.size());
    end

    // An abort that came after the filler had started must leave that filler whole
    if (filler_before_abort && filler_at < 0) begin
      fail($sformatf("stopped picture %0d does not end in the filler that had started", pic));
    end
    $fdisplay(log_fd, "stopped picture %0d: %0d bytes in %0d NAL units, filler of %0d bytes",
              pic, stopped_bytes.size(), unit_count,
              filler_at < 0 ? 0 : stopped_bytes.size() - filler_at);
  endtask

  // A unit from its header byte up to the next start code, whose leading zero byte belongs
  // to that start code
  task automatic check_stopped_unit(int pic, int first, int next_code);
    int last = next_code - 1;
    if (last > first && stopped_bytes[last] == 0 && next_code < stopped_bytes.size()) last--;
    if (last <= first || stopped_bytes[last] == 0) begin
      fail($sformatf("stopped picture %0d: NAL unit at byte %0d has no stop bit", pic, first));
    end
  endtask

  task automatic check_stopped_filler(int pic, int first, bit ring_full);
    int last = stopped_bytes.size() - 1;
    if (stopped_bytes[first] != 0 || stopped_bytes[first+1] != 0 || stopped_bytes[first+2] != 0) begin
      fail($sformatf("stopped picture %0d: filler at byte %0d lacks a four-byte start code",
                     pic, first));
    end
    if (!ring_full && last - first + 1 < 6) begin
      fail($sformatf("stopped picture %0d: filler at byte %0d has %0d bytes, fewer than 6",
                     pic, first, last - first + 1));
    end
    if (!ring_full && stopped_bytes[last] != 8'h80) begin
      fail($sformatf("stopped picture %0d: filler at byte %0d ends in %h, not 80", pic, first,
                     stopped_bytes[last]));
    end
    for (int i = first + 5; i < last; i++) begin
      if (stopped_bytes[i] != 8'hFF) begin
        fail($sformatf("stopped picture %0d: filler byte %h at %0d", pic, stopped_bytes[i], i));
        break;
      end
    end
  endtask

  task automatic collect_done(output bit any);
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] bytes;
    logic [31:0] offset;
    logic [31:0] info;
    longint unsigned seen;
    longint unsigned cycles;
    any = 1'b0;
    if (ring_hold) return;
    read_reg(RegStatus, status);
    seen = cycle;
    if (status[10:8] == 0) return;
    any = 1'b1;
    drain_ring();
    read_reg(RegDoneBytes, bytes);

    // Software that reads a few bytes at a time takes the rest of the picture first
    for (
        int reads = 0;
        cfg.ring_read_chunk > 0 && longint'(bytes) > ring_bytes.size() && reads < cfg.ring_size;
        reads++
    ) begin
      drain_ring();
    end
    read_reg(RegDoneOffset, offset);
    read_reg(RegDoneInfo, info);
    if (!info[31]) begin
      fail("DONE_INFO not valid while DONE_COUNT is nonzero");
      return;
    end
    done_cycle[collected] = seen;
    progress_cycle = cycle;
    cycles = seen - push_cycle[collected];
    if (done_cycle.exists(collected - 1) && done_cycle[collected-1] > push_cycle[collected]) begin
      cycles = seen - done_cycle[collected-1];
    end
    if (info[1:0] != 2'd0 && !(info[1:0] == 2'd1 && error_pending && collected == stop_picture())
        && !(info[1:0] == 2'd2 && abort_sent && collected == cfg.abort_picture)) begin
      fail($sformatf("picture %0d ended with status %0d", collected, info[1:0]));
    end
    if (32'(expected_offset) != offset) begin
      fail($sformatf(
           "picture %0d at ring offset %0d, expected %0d", collected, offset, expected_offset));
    end
    expected_offset = (expected_offset + bytes) % cfg.ring_size;
    record_bytes += bytes;

    // Bytes of a stopped picture are kept apart from the stream
    if (info[1:0] == 2'd1 || info[1:0] == 2'd2) begin
      $fdisplay(log_fd, "STOPPED picture %0d status %0d bytes %0d", collected, info[1:0], bytes);
      if (stopped_fd == 0) stopped_fd = $fopen({out_dir, "/stopped.bin"}, "wb");
    end
    if (longint'(bytes) > ring_bytes.size()) begin
      fail($sformatf(
           "picture %0d has %0d bytes, only %0d read from the ring",
           collected,
           bytes,
           ring_bytes.size()
           ));
    end
    stopped_bytes.delete();
    for (longint unsigned i = 0; i < longint'(bytes) && ring_bytes.size() != 0; i++) begin
      byte unsigned value = ring_bytes.pop_front();
      if (info[1:0] != 2'd0) stopped_bytes.push_back(value);
      if (info[1:0] == 2'd0) stream_all.push_back(value);
      if (info[1:0] == 2'd0) $fwrite(stream_fd, "%c", value);
      else if (stopped_fd != 0) $fwrite(stopped_fd, "%c", value);
      // The memory keeps no byte of a write answered with an error, so with
      // error_after_abort the start of a stopped picture is not in the ring
      if (info[1:0] == 2'd2 && cfg.error_after_abort == 0 && i < 4 &&
          value != (i == 3 ? 8'h01 : 8'h00)) begin
        fail($sformatf("aborted picture %0d does not start with a start code", collected));
      end
    end
    // An error response keeps its bytes out of memory, so only an abort's bytes are parsed
    if (info[1:0] == 2'd2 && cfg.error_after_abort == 0) check_stopped_units(collected);
    ended_pictures++;
    if (info[2]) $fdisplay(log_fd, "CPB underflow reported for picture %0d", collected);
    $fdisplay(
        log_fd,
        "pic %0d %s status %0d bytes %0d offset %0d avg_qp %0d cycles %0d cycles_per_mb %0.1f",
        collected, is_idr(collected) ? "I" : "P", info[1:0], bytes, offset, info[13:8], cycles,
        real'(cycles) / num_mbs);
    $display("tb_enc_top: picture %0d (%s) %0d bytes, %0.1f cycles per macroblock", collected,
             is_idr(collected) ? "I" : "P", bytes, real'(cycles) / num_mbs);
    if (!is_idr(collected) && collected > 0) begin
      p_cycles += cycles;
      p_pictures++;
    end
    if (info[1:0] == 2'd0) record_ends.push_back(stream_all.size());
    if (info[1:0] == 2'd0 && cfg.slice_irq != 0) begin
      read_reg(RegSliceCount, data);
      $fdisplay(log_fd,
                "picture %0d: SLICE_COUNT %0d, %0d bytes read on SLICE_DONE before the record",
                collected, data[15:0], early_bytes - early_before);
      if (data[15:0] > 1 && early_bytes == early_before) begin
        fail($sformatf(
             "picture %0d has %0d slices and none was read before its record", collected, data[15:0]
             ));
      end
      early_before = early_bytes;
    end
    if (info[1:0] == 2'd0 && (cfg.stall_rows > 0 || cfg.stall_ring > 0))
      check_stall_counters(collected);
    if (info[1:0] == 2'd0) begin
      dump_recon(collected);
      collected++;
      if (record_abort_sent && collected == 1) begin
        record_abort_sent = 1'b0;
        recover_from_stop(1'b1, collected);
      end
    end else if (info[1:0] == 2'd1 && error_pending) begin
      recover_from_stop(1'b0, collected + 1);
    end else if (info[1:0] == 2'd2 && abort_sent) begin
      recover_from_stop(1'b1, collected + 1);
    end else begin
      collected++;
    end
  endtask

  // After an AXI error or abort: discarded records, HALTED, a refused P command, RESUME

  // Set when RESUME was written as soon as the stop finished, and when the recovery IDR was
  // pushed with it
  bit resumed_early = 1'b0;
  bit recovery_pushed = 1'b0;

  task automatic recover_from_stop(bit aborted, int first_queued);
    logic [31:0] data;
    logic [31:0] info;
    logic [31:0] bytes;
    logic [31:0] offset;
    logic slverr;
    int unsigned waited = 0;
    string cause = aborted ? "abort" : "error";
    if (aborted) begin
      abort_sent = 1'b0;
      if (cfg.error_after_abort != 0) begin
        u_mem.set_error_range(0, 0);
        if (ring_writes_after_abort == 0)
          fail("no bitstream write after the abort to answer with an error");
      end
      if (first_queued == collected) begin
        $fdisplay(log_fd, "abort taken with the record of picture %0d", collected - 1);
      end else begin
        $fdisplay(log_fd, "picture %0d stopped by the abort as expected", collected);
      end
    end else begin
      error_pending = 1'b0;
      u_mem.set_error_range(0, 0);
      $fdisplay(log_fd, "picture %0d stopped by the injected error as expected", collected);
    end

    // Every command queued behind the stopped picture comes back as discarded
    if (resumed_early) begin
      read_reg(RegStatus, data);
      if (data[1]) fail($sformatf("STATUS %h, HALTED set again after the RESUME", data));
      if (!recovery_pushed && !data[2])
        fail($sformatf("STATUS %h after the %s, expected IDR_REQUIRED", data, cause));
    end else begin
      do begin
        read_reg(RegStatus, data);
        waited++;
      end while (!data[1] && waited < 10000);
      if (!data[1] || !data[2]) begin
        fail($sformatf("STATUS %h after the %s, expected HALTED and IDR_REQUIRED", data, cause));

        // Without the stop the queued commands go on, and nothing below would match
        if (cfg.abort_at_record != 0) finish_run();
      end
    end
    read_reg(RegIrqStatus, data);
    if (aborted && !data[4])
      fail($sformatf("IRQ_STATUS %h, ABORTED not set after the abort", data));
    if (aborted && cfg.error_after_abort == 0 && data[2])
      fail($sformatf("IRQ_STATUS %h, DMA_ERROR set by the abort", data));
    if (aborted && cfg.error_after_abort != 0 && !data[2])
      fail($sformatf("IRQ_STATUS %h, DMA_ERROR not set by the error after the abort", data));
    if (!aborted && !data[2]) fail("DMA_ERROR not set after the error response");
    if (!aborted && cfg.abort_in_stop != 0) begin
      if (!abort_in_stop_sent) fail("no abort was written while the error stopped the picture");
      else if (!data[4])
        fail($sformatf("IRQ_STATUS %h, ABORTED not set by the abort in the stop", data));
    end
    if (!aborted && cfg.abort_in_stop == 0 && data[4])
      fail($sformatf("IRQ_STATUS %h, ABORTED set without an abort", data));
    for (int pic = first_queued; pic < pushed; pic++) begin
      read_reg(RegDoneBytes, bytes);
      read_reg(RegDoneOffset, offset);
      read_reg(RegDoneInfo, info);
      if (!info[31] || info[1:0] != 2'd3)
        fail($sformatf("record %h for queued picture %0d", info, pic));
      else if (bytes != 0 || offset != 0 || info[13:8] != 0 || info[2])
        fail($sformatf("discarded record of queued picture %0d: %0d bytes at %0d, info %h",
                       pic, bytes, offset, info));
    end
    $fdisplay(log_fd, "%0d queued commands discarded", pushed - first_queued);

    // The recovery IDR pushed with the RESUME may be coded and reported by now. Only
    // DMA_ERROR is cleared, because PIC_DONE of the recovery may already be set.
    if (recovery_pushed) begin
      if (!aborted) write_reg(RegIrqStatus, 32'h4);
      recovery_pushed = 1'b0;
      resumed_early   = 1'b0;
      done_cycle.delete(collected);
      pushed = collected + 1;
      return;
    end
    read_reg(RegStatus, data);
    if (data[6:4] != 0 || data[10:8] != 0)
      fail($sformatf("STATUS %h after the discarded records", data));

    // Only IDR is accepted now
    write_reg(RegFrameCtrl, {12'h0, 4'(collected % 16), 2'b00, 6'(cfg.qp), 7'h0, 1'b0});
    u_apb.write(RegCtrl, 32'h1, slverr);
    if (!slverr) fail("P command accepted after the error");
    read_reg(RegError, data);
    if (data != 32'h10) fail($sformatf("ERROR %h after the refused P command", data));
    read_reg(RegStatus, data);
    if (data[6:4] != 0) fail($sformatf("STATUS %h, the refused P command was queued", data));
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    if (cfg.abort_halted != 0) abort_while_halted();
    if (!resumed_early) begin
      write_reg(RegCtrl, 32'h4);
      read_reg(RegStatus, data);
      if (data[1]) fail("HALTED still set after RESUME");
    end
    resumed_early = 1'b0;

    // Start again at the stopped picture, which abort_halted has pushed already
    done_cycle.delete(collected);
    pushed = cfg.abort_halted != 0 ? collected + 1 : collected;
    ring_bytes.delete();
  endtask

  // The recovery IDR pushed while HALTED waits for RESUME. An abort in that state finds the
  // encoder idle, so it only sets IDR_REQUIRED and the queued IDR stays.
  task automatic abort_while_halted();
    logic [31:0] data;
    logic slverr;
    bit ok = 1'b1;
    push_picture(collected);
    repeat (HaltedWait) @(posedge clk);
    read_reg(RegStatus, data);
    if (data[0] || !data[1] || data[2] || data[6:4] != 1 || data[10:8] != 0) begin
      fail($sformatf("STATUS %h with the IDR pushed while HALTED, expected 0x012", data));
      ok = 1'b0;
    end

    write_reg(RegCtrl, 32'h2);
    repeat (HaltedWait) @(posedge clk);
    read_reg(RegStatus, data);
    if (data[0] || !data[1] || !data[2] || data[6:4] != 1 || data[10:8] != 0) begin
      fail($sformatf(
           "STATUS %h after an abort while HALTED with the IDR queued, expected 0x016", data));
      ok = 1'b0;
    end
    read_reg(RegIrqStatus, data);
    if (data != 0) begin
      fail($sformatf("IRQ_STATUS %h after an abort while idle, expected 0", data));
      ok = 1'b0;
    end

    // Only IDR is accepted after the abort, and the refusal leaves the queue as it was
    write_reg(RegFrameCtrl, {12'h0, 4'(collected % 16), 2'b00, 6'(cfg.qp), 7'h0, 1'b0});
    u_apb.write(RegCtrl, 32'h1, slverr);
    read_reg(RegError, data);
    if (!slverr || data != 32'h10) begin
      fail($sformatf("P push after the abort while idle: PSLVERR %b, ERROR %h", slverr, data));
      ok = 1'b0;
    end
    read_reg(RegStatus, data);
    if (data[6:4] != 1) begin
      fail($sformatf("STATUS %h after the refused P push, expected one command", data));
      ok = 1'b0;
    end
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    $fdisplay(log_fd, "IDR of picture %0d pushed while HALTED, kept through an abort while idle",
              collected);

    // The rest of the run would only wait for a record that does not come
    if (!ok) finish_run();
  endtask

  // AXI transactions issued and completed, for the drain check of the abort
  longint unsigned reads_issued = 0;
  longint unsigned reads_done = 0;
  longint unsigned writes_issued = 0;
  longint unsigned writes_done = 0;
  longint unsigned abort_cycle = 0;
  longint unsigned abort_record_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_issued <= 0;
      reads_done <= 0;
      writes_issued <= 0;
      writes_done <= 0;
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) reads_issued <= reads_issued + 1;
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) reads_done <= reads_done + 1;
      if (axi_req.aw_valid && axi_rsp.aw_ready) writes_issued <= writes_issued + 1;
      if (axi_rsp.b_valid && axi_req.b_ready) writes_done <= writes_done + 1;
    end
  end

  // IRQ_STATUS is cleared before the abort, so irq_o next rises with the PIC_DONE of the
  // stopped picture's record, one cycle after the record is pushed
  always @(posedge clk) begin
    if (abort_sent && abort_record_cycle == 0 && irq) begin
      abort_record_cycle = cycle;
      if (reads_issued != reads_done || writes_issued != writes_done) begin
        fail($sformatf(
             "abort record with %0d reads and %0d writes outstanding",
             reads_issued - reads_done,
             writes_issued - writes_done
             ));
      end
    end
  end

  // The first error response of the stopped picture, for an abort written while it stops
  longint unsigned error_seen_cycle = 0;
  bit abort_in_stop_sent = 1'b0;

  always @(posedge clk) begin
    logic [1:0] resp;
    resp = 2'b00;
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.resp[1]) resp = axi_rsp.r.resp;
    if (axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b.resp[1]) resp = axi_rsp.b.resp;
    if (rst_n && error_pending && error_seen_cycle == 0 && resp[1]) begin
      error_seen_cycle = cycle;
      $fdisplay(log_fd, "first error response at cycle %0d, RESP %0d", cycle, resp);
      if (int'(resp) != cfg.error_resp) begin
        fail($sformatf("error response %0d, the case asks for %0d", resp, cfg.error_resp));
      end
    end
  end

  // CTRL.ABORT while the error's stop is in progress. The error sets the record status and
  // both interrupt bits are set. HALTED must still be clear after the write, or the abort
  // did not meet the stop.
  task automatic abort_in_stop();
    logic [31:0] data;
    write_reg(RegCtrl, 32'h2);
    abort_in_stop_sent = 1'b1;
    $fdisplay(log_fd, "abort at cycle %0d, %0d cycles after the first error response", cycle,
              cycle - error_seen_cycle);
    read_reg(RegStatus, data);
    if (data[1])
      fail($sformatf("STATUS %h after the abort, the error's stop had already ended", data));
  endtask

  // Abort of a picture that waits on its source rows, with commands queued behind it
  task automatic abort_mid_picture();
    logic [31:0] data;
    longint unsigned delay = AbortDelayPerMb * longint'(num_mbs);
    repeat (delay) @(posedge clk);
    drain_ring();
    read_reg(RegStatus, data);
    if (!data[0] || data[10:8] != 0) begin
      fail(
          $sformatf(
          "STATUS %h before the abort, picture %0d should wait on its rows", data, cfg.abort_picture
          ));
    end
    if (int'(data[6:4]) != pushed - collected - 1) begin
      fail($sformatf(
           "STATUS %h before the abort, expected %0d queued commands", data, pushed - collected - 1
           ));
    end
    clear_irq_before_abort();
    if (cfg.resume_at_once != 0) prepare_recovery(cfg.abort_picture);
    send_abort(0);
    if (cfg.resume_at_once != 0) resume_at_once(cfg.abort_picture);
  endtask

  task automatic clear_irq_before_abort();
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    @(posedge clk);
    #1;
    if (irq) fail("irq_o high after IRQ_STATUS was cleared");
  endtask

  // Bitstream write addresses after an abort that error_after_abort answers with errors
  longint unsigned error_after_abort_cycle = 0;
  int ring_writes_after_abort = 0;

  always @(posedge clk) begin
    if (rst_n && error_after_abort_cycle != 0 && abort_sent && axi_req.aw_valid &&
        axi_rsp.aw_ready &&
        inside_region(
            longint'(axi_req.aw.addr), 16, ring_base, longint'(cfg.ring_size)
        )) begin
      ring_writes_after_abort++;
    end
  end

  // Abort, then the record within the bound. With at_cycle set, the write completes in
  // that cycle. The stop waits on neither held rows nor the ring.
  task automatic send_abort(longint unsigned at_cycle);
    logic [31:0] data;
    logic [ 2:0] records_before;
    read_reg(RegStatus, data);
    records_before = data[10:8];
    abort_record_cycle = 0;
    if (at_cycle != 0) begin
      if (cycle + ApbWriteLead > at_cycle) begin
        fail($sformatf("abort for cycle %0d started too late, at cycle %0d", at_cycle, cycle));
      end
      while (cycle + ApbWriteLead < at_cycle) @(posedge clk);
    end
    write_reg(RegCtrl, 32'h2);

    // With error_after_abort every bitstream write from here on gets an error response,
    // which meets the stop that the abort has started
    if (cfg.error_after_abort != 0) begin
      u_mem.set_error_range(ring_base, ring_base + longint'(cfg.ring_size));
      error_after_abort_cycle = cycle;
      $fdisplay(log_fd, "bitstream writes answered with errors from the abort at cycle %0d", cycle);
    end
    abort_cycle = cycle;
    abort_pending = 1'b0;
    abort_sent = 1'b1;
    if (cfg.abort_picture >= 0) begin
      $fdisplay(log_fd, "abort at cycle %0d, %0d cycles after picture %0d was pushed", abort_cycle,
                abort_cycle - push_cycle[cfg.abort_picture], cfg.abort_picture);
    end
    if (cfg.aborted_read != 0) read_aborted_then_status();

    do begin
      read_reg(RegStatus, data);
    end while (data[10:8] == records_before && cycle - abort_cycle < 4 * AbortRecordBound);
    if (data[10:8] == records_before || abort_record_cycle == 0) begin
      fail($sformatf("no record within %0d cycles of the abort", 4 * AbortRecordBound));
    end else begin
      $fdisplay(log_fd, "abort record after %0d cycles", abort_record_cycle - abort_cycle);
      if (abort_record_cycle - abort_cycle > AbortRecordBound) begin
        fail($sformatf(
             "abort record after %0d cycles, bound %0d",
             abort_record_cycle - abort_cycle,
             AbortRecordBound
             ));
      end
    end
  endtask

  // IRQ_STATUS read back to back from the abort on, and STATUS read in the next two cycles
  // after the read that first shows ABORTED. By then the abort must have written every
  // record and set HALTED, so a RESUME written at once is taken.
  task automatic read_aborted_then_status();
    logic [31:0] irq_status;
    logic [31:0] status;
    logic [31:0] expected;
    int unsigned polls;
    logic slverr;
    u_apb.read_until(RegIrqStatus, 32'h10, RegStatus, AbortRecordBound / 2, irq_status, status,
                     polls, slverr);
    if (slverr) fail("IRQ_STATUS or STATUS read refused after the abort");
    if (polls == 0) begin
      fail($sformatf("ABORTED not set within %0d cycles of the abort", AbortRecordBound));
      finish_run();
    end
    if (polls == 1) begin
      fail("ABORTED already set at the first read after the abort, its edge was not seen");
    end
    $fdisplay(log_fd, "ABORTED first read set %0d reads after the abort, STATUS then %h", polls,
              status);

    // Stopped picture and queued commands in the done queue, nothing queued, halted
    expected = {21'h0, 3'(pushed - collected), 5'h0, 3'b110};
    if (status != expected) begin
      fail($sformatf("STATUS %h right after ABORTED read set, expected %h", status, expected));
      finish_run();
    end
    write_reg(RegCtrl, 32'h4);
    read_reg(RegStatus, status);
    if (status[1]) begin
      fail($sformatf("STATUS %h after a RESUME written once ABORTED read set", status));
      finish_run();
    end
    resumed_early = 1'b1;
  endtask

  // Registers of the recovery IDR, written while the stopped picture still waits so that
  // only the PUSH remains once the stop has ended
  task automatic prepare_recovery(int pic);
    write_sequence();
    write_address(RegSrcLumaLo, RegSrcLumaHi, src_luma_base(pic));
    write_address(RegSrcChromaLo, RegSrcChromaHi, src_chroma_base(pic));
    write_address(RegReconLo, RegReconHi, recon_base(pic));
    write_address(RegRefLo, RegRefHi, recon_base(pic + ReconBuffers - 1));
    write_reg(RegFrameCtrl, {12'h0, 4'(pic % 16), 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
  endtask

  // PUSH and RESUME as soon as HALTED reads set after the stopped picture's record, with the
  // rows of the new command available, so the next picture starts while the macroblocks of
  // the stopped one may still drain
  bit recovery_prepared = 1'b0;
  bit recovery_at_once_seen = 1'b0;

  task automatic resume_at_once(int pic);
    logic [31:0] data;
    int unsigned reads = 0;
    do begin
      read_reg(RegStatus, data);
      reads++;
    end while (!data[1] && reads < 1000);
    if (!data[1]) begin
      fail($sformatf("STATUS %h, HALTED not set after the stopped record", data));
      finish_run();
    end
    if (data[6:4] != 0) fail($sformatf("STATUS %h, commands still queued after the stop", data));

    // Every AXI transaction of the stop has completed once HALTED is set. The recovery
    // reads the same source, so its error range goes now rather than when the record is
    // popped, which can be after the recovery has fetched that row.
    if (error_pending) u_mem.set_error_range(0, 0);
    write_reg(RegCtrl, 32'h1);
    push_cycle[pic] = cycle;
    write_reg(RegCtrl, 32'h4);
    @(negedge clk);
    src_tag  = 4'(pic % 16);
    src_rows = 12'(cfg.height);
    recovery_at_once_seen = 1'b1;
    if (error_pending) begin
      $fdisplay(log_fd,
                "recovery IDR pushed and RESUME written %0d cycles after the first error response",
                cycle - error_seen_cycle);
    end else begin
      $fdisplay(log_fd,
                "recovery IDR pushed and RESUME written %0d cycles after the stopped record",
                cycle - abort_record_cycle);
      if (abort_record_cycle == 0 || cycle - abort_record_cycle > ResumeAtOnceBound) begin
        fail($sformatf(
             "RESUME came %0d cycles after the stopped record, bound %0d",
             cycle - abort_record_cycle,
             ResumeAtOnceBound
             ));
      end
    end
    read_reg(RegStatus, data);
    if (!data[0] || data[1] || data[6:4] != 0) begin
      fail($sformatf("STATUS %h after the recovery push and RESUME, expected BUSY", data));
    end
    resumed_early   = 1'b1;
    recovery_pushed = 1'b1;
  endtask

  // Pictures started and slice restarts. The picture start and the restart strobe are read
  // inside the top by hierarchical reference, only to time the abort and the bitstream error
  // that a case places on a restart. The beats into kul_dbf are read the same way, to see
  // whether a picture starts while a macroblock is part-way through the deblocking input.
  int pictures_started = 0;
  int dbf_beats = 0;
  bit dbf_split_at_recovery = 1'b0;
  int stop_restarts = 0;
  bit restart_probe = 1'b0;
  longint unsigned abort_target = 0;
  longint unsigned stop_restart_cycle = 0;
  longint unsigned abort_write_cycle = 0;
  bit abort_met_restart = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pictures_started = 0;
      dbf_beats = 0;
    end else begin
      if (u_dut.pic_start) begin
        pictures_started++;
        if (dbf_beats > 0) begin
          $fdisplay(log_fd, "start %0d at cycle %0d with %0d beats of a macroblock in kul_dbf",
                    pictures_started, cycle, dbf_beats);
          if (cfg.resume_at_once != 0 && pictures_started == stop_picture() + 2)
            dbf_split_at_recovery = 1'b1;
        end
        if (abort_pending && cfg.abort_on == AbortOnRingFull &&
            pictures_started == cfg.abort_picture + 1) begin
          ring_hold = 1'b1;
          $fdisplay(log_fd, "ring no longer read from cycle %0d", cycle);
        end
      end
      if (u_dut.restart_valid) begin
        $fdisplay(log_fd, "restart of macroblock %0d in picture %0d at cycle %0d",
                  u_dut.restart_addr, pictures_started - 1, cycle);
        if ((abort_pending || error_pending) && pictures_started - 1 == stop_picture()) begin
          stop_restarts++;
          if (stop_restarts == cfg.abort_restart) on_stop_restart();
        end
      end
      if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
          apb_req.paddr == RegCtrl && apb_req.pwdata[1]) begin
        abort_write_cycle = cycle;
        abort_met_restart = u_dut.restart_valid;
      end
      if (u_dut.dbf_valid && u_dut.dbf_ready) dbf_beats = u_dut.dbf_beat.last ? 0 : dbf_beats + 1;
    end
  end

  task automatic on_stop_restart();
    stop_restart_cycle = cycle;
    if (restart_probe && abort_pending && cfg.abort_on == AbortOnRestart) begin
      $fdisplay(log_fd, "PROBE restart_cycle %0d", cycle);
      finish_run();
    end
    if (error_pending && cfg.stream_error_picture > 0) begin
      u_mem.set_error_range(ring_base, ring_base + longint'(cfg.ring_size));
      $fdisplay(log_fd, "bitstream writes answered with errors from cycle %0d", cycle);
    end
  endtask

  // Abort in the cycle of a restart found by an earlier run of the same case and seed
  task automatic abort_on_restart();
    clear_irq_before_abort();
    send_abort(abort_target);
    $fdisplay(log_fd, "abort write completed at cycle %0d, restart strobe %0d", abort_write_cycle,
              abort_met_restart);
    if (abort_write_cycle != abort_target || !abort_met_restart) begin
      fail($sformatf(
           "abort completed at cycle %0d without the restart strobe, restart expected at %0d",
           abort_write_cycle,
           abort_target
           ));
    end
  endtask

  // Abort while the ring is full and software does not read it
  // Waits until RING_WR_PTR has not moved for a while with the ring unread, which the
  // watchdog would otherwise count as a hang
  task automatic wait_ring_stalled(output logic [31:0] write_ptr,
                                   output longint unsigned free_bytes);
    logic [31:0] last_ptr = '1;
    longint unsigned stable_since = cycle;
    do begin
      repeat (200) @(posedge clk);
      read_reg(RegRingWrPtr, write_ptr);
      free_bytes = (ring_read + longint'(cfg.ring_size) - longint'(write_ptr) - 1) % cfg.ring_size;
      if (write_ptr != last_ptr) stable_since = cycle;
      last_ptr = write_ptr;
      progress_cycle = cycle;
    end while ((free_bytes >= 16 || cycle - stable_since < 2000) && cycle - stable_since < 20_000);
  endtask

  task automatic abort_on_ring_full();
    logic [31:0] write_ptr;
    longint unsigned free_bytes;
    wait_ring_stalled(write_ptr, free_bytes);
    if (free_bytes >= 16) begin
      fail($sformatf("ring writes stopped with %0d bytes free before the abort", free_bytes));
    end
    $fdisplay(log_fd, "ring stalled at cycle %0d, write pointer %0d, %0d bytes free", cycle,
              write_ptr, free_bytes);
    clear_irq_before_abort();
    send_abort(0);
    ring_hold = 1'b0;
  endtask

  // Abort once abort_bytes of the picture have their write responses (RING_WR_PTR), which
  // the case sets past the picture's slices, so the filler has started. The picture's bytes
  // up to the write pointer must hold the filler's header, or the corner was missed, and the
  // stopped picture must then end in that filler, closed whole.
  task automatic abort_on_bytes();
    logic [31:0] write_ptr;
    longint unsigned unread;
    longint unsigned written;
    byte unsigned seen[$];
    bit filler_seen = 1'b0;
    read_reg(RegRingWrPtr, write_ptr);
    unread  = (longint'(write_ptr) + cfg.ring_size - ring_read) % cfg.ring_size;
    written = stream_bytes + unread - record_bytes;
    if (written < longint'(cfg.abort_bytes)) return;

    seen = ring_bytes;
    for (longint unsigned i = 0; i < unread; i++) begin
      seen.push_back(u_mem.read_byte(ring_base + (ring_read + i) % cfg.ring_size));
    end
    for (int i = 0; i + 3 < seen.size(); i++) begin
      if (seen[i] == 0 && seen[i+1] == 0 && seen[i+2] == 1 && (seen[i+3] & 8'h1F) == 8'd12)
        filler_seen = 1'b1;
    end
    $fdisplay(log_fd, "abort with %0d bytes of picture %0d written, filler started %0d", written,
              cfg.abort_picture, filler_seen);
    if (!filler_seen) fail($sformatf("abort at %0d bytes came before the filler", written));
    filler_before_abort = filler_seen;
    clear_irq_before_abort();
    send_abort(0);
  endtask

  // New ring after a picture: a busy write is refused, an idle one clears both pointers
  bit ring_rebased = 1'b0;
  bit ring_busy_tried = 1'b0;

  task automatic try_busy_ring_write();
    logic [31:0] data;
    logic slverr;
    read_reg(RegStatus, data);
    if (!data[0] || data[10:8] != 0) return;
    ring_busy_tried = 1'b1;
    u_apb.write(RegRingSize, 32'(cfg.ring_size), slverr);
    if (!slverr) fail("RING_SIZE write accepted while BUSY");
    read_reg(RegError, data);
    if (data != 32'h20)
      fail($sformatf("ERROR %h after the busy ring write, expected RING_BUSY", data));
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'h8);
    $fdisplay(log_fd, "ring write refused while picture %0d is busy", collected);
  endtask

  task automatic rebase_ring();
    logic [31:0] data;
    do begin
      drain_ring();
      read_reg(RegStatus, data);
    end while (data[0] || data[6:4] != 0);
    drain_ring();
    ring_base = RingRebase;
    write_reg(RegRingBaseLo, RingRebase[31:0]);
    write_reg(RegRingBaseHi, {24'h0, RingRebase[39:32]});
    read_reg(RegRingWrPtr, data);
    if (data != 0) fail($sformatf("RING_WR_PTR %0d after the RING_BASE write", data));
    read_reg(RegRingRdPtr, data);
    if (data != 0) fail($sformatf("RING_RD_PTR %0d after the RING_BASE write", data));
    ring_read = 0;
    expected_offset = 0;
    ring_rebased = 1'b1;
    $fdisplay(log_fd, "ring moved to %h before picture %0d", RingRebase, pushed);
  endtask

  // Bytes from the read pointer up to a ring offset, taken as software would take them
  task automatic take_ring_bytes(logic [31:0] upto);
    while (32'(ring_read) != upto) begin
      ring_bytes.push_back(u_mem.read_byte(ring_base + ring_read));
      ring_read = (ring_read + 1) % cfg.ring_size;
      stream_bytes++;
    end
    write_reg(RegRingRdPtr, upto);
    last_drain_cycle = cycle;
    progress_cycle   = cycle;
  endtask

  // Slices read on SLICE_DONE while their picture is coded. Every slice end is kept as a
  // stream offset, and a start code must follow it unless the picture ends there.
  longint unsigned slice_end_offsets[$];
  longint unsigned early_bytes = 0;
  int slice_reads = 0;
  int slice_reads_busy = 0;

  task automatic read_slices();
    logic [31:0] data;
    logic [31:0] end_ptr;
    logic [31:0] write_ptr;
    logic [31:0] count;
    longint unsigned to_end;
    longint unsigned to_write;
    read_reg(RegIrqStatus, data);
    if (!data[5]) return;
    write_reg(RegIrqStatus, 32'h20);
    read_reg(RegStatus, data);
    read_reg(RegSliceEndPtr, end_ptr);
    read_reg(RegSliceCount, count);
    read_reg(RegRingWrPtr, write_ptr);
    to_end   = (longint'(end_ptr) + cfg.ring_size - ring_read) % cfg.ring_size;
    to_write = (longint'(write_ptr) + cfg.ring_size - ring_read) % cfg.ring_size;
    if (to_end > to_write) begin
      fail($sformatf("SLICE_END_PTR %0d beyond RING_WR_PTR %0d", end_ptr, write_ptr));
      return;
    end
    if (to_end == 0) return;
    take_ring_bytes(end_ptr);
    early_bytes += to_end;
    slice_end_offsets.push_back(stream_bytes);
    slice_reads++;
    if (data[0]) slice_reads_busy++;
    $fdisplay(log_fd, "slice end at ring offset %0d, SLICE_COUNT %0d, %0d bytes, busy %0d",
              end_ptr, count[15:0], to_end, data[0]);
  endtask

  task automatic check_slice_ends(const ref byte unsigned stream[$],
                                  const ref longint unsigned record_ends[$]);
    foreach (slice_end_offsets[i]) begin
      longint unsigned at = slice_end_offsets[i];
      bit at_record_end = 1'b0;
      foreach (record_ends[k]) if (record_ends[k] == at) at_record_end = 1'b1;
      if (!at_record_end && (at + 4 > stream.size() || stream[at] != 0 || stream[at+1] != 0 ||
                             stream[at+2] != 0 || stream[at+3] != 1)) begin
        fail($sformatf("no start code after the slice end at stream offset %0d", at));
      end
    end
    if (slice_reads_busy == 0) fail("no slice was read while its picture was coded");
    $fdisplay(log_fd, "%0d slices read on SLICE_DONE, %0d of them while BUSY, %0d bytes",
              slice_reads, slice_reads_busy, early_bytes);
  endtask

  // Ring read only on RING_LEVEL, except for the rest of a picture at its record
  int level_irqs = 0;

  task automatic read_on_level();
    logic [31:0] data;
    logic [31:0] write_ptr;
    longint unsigned level;
    read_reg(RegIrqStatus, data);
    if (!data[6]) return;
    write_reg(RegIrqStatus, 32'h40);
    read_reg(RegRingWrPtr, write_ptr);
    level = (longint'(write_ptr) + cfg.ring_size - ring_read) % cfg.ring_size;
    level_irqs++;
    if (level < longint'(cfg.ring_threshold)) begin
      fail($sformatf(
           "RING_LEVEL set with %0d bytes in the ring, threshold %0d", level, cfg.ring_threshold));
    end
    $fdisplay(log_fd, "RING_LEVEL at cycle %0d with %0d bytes in the ring", cycle, level);
    take_ring_bytes(write_ptr);
  endtask

  // Stall counters of one picture against the testbench's own counts
  longint unsigned ring_write_cycle = 0;
  longint unsigned window_stalls[int];

  // Write data follows the order of the write addresses, so each beat is matched to its burst
  bit write_to_ring[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_to_ring.delete();
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        write_to_ring.push_back(inside_region(
                                longint'(axi_req.aw.addr), 16, ring_base, longint'(cfg.ring_size)));
      end
      if (axi_req.w_valid && axi_rsp.w_ready && write_to_ring.size() != 0) begin
        if (write_to_ring[0]) ring_write_cycle = cycle;
        if (axi_req.w.last) void'(write_to_ring.pop_front());
      end
    end
  end

  // Window lock waits of both clients, read from the top's lock channels, against which
  // PERF_WIN_STALL must match exactly. A clear counts from its access phase on, and a read
  // returns the waits up to two cycles before its setup phase.
  longint unsigned lock_waits = 0;
  longint unsigned lock_waits_two_back = 0;
  longint unsigned lock_waits_cleared = 0;
  longint unsigned window_expected = 0;

  always @(posedge clk) begin
    bit waiting;
    waiting = (u_dut.search_win_req.lock_valid && !u_dut.search_win_rsp.lock_ready) ||
        (u_dut.refine_win_req.lock_valid && !u_dut.refine_win_rsp.lock_ready);
    if (!rst_n) begin
      lock_waits_cleared = lock_waits;
    end else if (apb_req.psel && apb_req.paddr == RegPerfWinStall) begin
      if (apb_req.pwrite && apb_req.penable && apb_rsp.pready) lock_waits_cleared = lock_waits;
      if (!apb_req.pwrite && !apb_req.penable) begin
        window_expected = lock_waits_two_back - lock_waits_cleared;
      end
    end
    lock_waits_two_back = lock_waits;
    if (rst_n && waiting) lock_waits++;
  end

  task automatic clear_stall_counters();
    write_reg(RegPerfSrcStall, 32'h0);
    write_reg(RegPerfRingStall, 32'h0);
    write_reg(RegPerfWinStall, 32'h0);
  endtask

  task automatic withhold_rows(int pic);
    @(negedge clk);
    src_tag  = 4'(pic % 16);
    src_rows = '0;
    repeat (cfg.stall_rows) @(negedge clk);
    src_rows = 12'(cfg.height);
  endtask

  longint unsigned ring_stall_expected = 0;

  // Cycles from the RING_RD_PTR write that frees a full ring to the next ring write address,
  // with the cycles in which the write address channel carried another burst. Logged only,
  // because the writer first gathers its burst.
  bit resume_watch = 1'b0;
  bit resume_seen = 1'b0;
  longint unsigned resume_write_cycle = 0;
  longint unsigned resume_other_cycles = 0;

  always @(posedge clk) begin
    if (resume_watch && resume_write_cycle == 0 && apb_req.psel && apb_req.penable &&
        apb_rsp.pready && apb_req.pwrite && apb_req.paddr == RegRingRdPtr) begin
      resume_write_cycle = cycle;
    end else if (resume_watch && resume_write_cycle != 0 && axi_req.aw_valid) begin
      if (inside_region(longint'(axi_req.aw.addr), 16, ring_base, longint'(cfg.ring_size))) begin
        resume_watch = 1'b0;
        resume_seen  = 1'b1;
        $fdisplay(log_fd,
                  "ring writes resume %0d cycles after RING_RD_PTR, %0d with another write address",
                  cycle - resume_write_cycle, resume_other_cycles);
      end else begin
        resume_other_cycles++;
      end
    end
  end

  task automatic hold_ring_full();
    logic [31:0] write_ptr;
    longint unsigned free_bytes;
    ring_hold = 1'b1;
    wait_ring_stalled(write_ptr, free_bytes);
    if (free_bytes >= 16) begin
      fail($sformatf("ring writes stopped with %0d bytes free in the ring stall picture", free_bytes
           ));
    end
    repeat (cfg.stall_ring) @(posedge clk);
    progress_cycle = cycle;
    ring_hold = 1'b0;
    ring_stall_expected = cycle - ring_write_cycle;
    resume_watch = 1'b1;
    if (cfg.ring_resume != 0) begin
      check_ring_resume();
    end else begin
      drain_ring();
    end
    ring_stall_expected += ApbWriteLead;
  endtask

  // The encoder must take bytes again within three cycles of the RING_RD_PTR write that
  // frees the full ring. A read of PERF_RING_STALL counts up to two cycles before its setup
  // phase, so the counter may grow by the cycles from the read's start to the end of that
  // write, two more and three more, and not at all afterwards.
  task automatic check_ring_resume();
    logic [31:0] at_read;
    logic [31:0] at_resume;
    logic [31:0] at_end;
    longint unsigned read_cycle;
    longint unsigned bound;
    read_cycle = cycle;
    read_reg(RegPerfRingStall, at_read);
    drain_ring();
    bound = cycle - read_cycle + 2 + RingResumeCycles;
    repeat (20) @(posedge clk);
    read_reg(RegPerfRingStall, at_resume);
    repeat (40) @(posedge clk);
    read_reg(RegPerfRingStall, at_end);
    $fdisplay(log_fd, "PERF_RING_STALL grew by %0d across the freeing write, bound %0d",
              at_resume - at_read, bound);
    if (longint'(at_resume - at_read) > bound) begin
      fail($sformatf("ring stall went on %0d cycles across the RING_RD_PTR write, bound %0d",
                     at_resume - at_read, bound));
    end
    if (at_end != at_resume) begin
      fail($sformatf("PERF_RING_STALL grew from %0d to %0d after the ring was read", at_resume,
                     at_end));
    end
  endtask

  task automatic check_stall_counters(int pic);
    logic [31:0] src;
    logic [31:0] ring;
    logic [31:0] window;
    read_reg(RegPerfSrcStall, src);
    read_reg(RegPerfRingStall, ring);
    read_reg(RegPerfWinStall, window);
    window_stalls[pic] = window;
    $fdisplay(log_fd, "STALL picture %0d source %0d ring %0d window %0d", pic, src, ring, window);
    $fdisplay(log_fd, "window lock waits counted by the testbench %0d", window_expected);
    if (longint'(window) != window_expected) begin
      fail($sformatf(
           "PERF_WIN_STALL %0d, the lock channels waited %0d cycles", window, window_expected));
    end
    case (pic)
      StallRowsPicture: begin
        if (src > cfg.stall_rows || src + cfg.stall_rows / 50 + 100 < cfg.stall_rows) begin
          fail($sformatf("PERF_SRC_STALL %0d with rows withheld for %0d cycles", src, cfg.stall_rows
               ));
        end
      end
      StallRingPicture: begin
        $fdisplay(log_fd, "ring full for %0d cycles by the AXI port", ring_stall_expected);
        if (ring_stall_expected < cfg.stall_ring) fail("ring stall shorter than the hold");
        if (ring > ring_stall_expected + ring_stall_expected / 50 + 100 ||
            ring + ring_stall_expected / 50 + 100 < ring_stall_expected) begin
          fail($sformatf("PERF_RING_STALL %0d, ring full for %0d cycles", ring, ring_stall_expected
               ));
        end
      end
      SlowMemoryPicture: begin
        if (window_stalls.exists(
                FastMemoryPicture
            ) && window <= window_stalls[FastMemoryPicture]) begin
          fail($sformatf(
               "PERF_WIN_STALL %0d at 200 cycles of latency, %0d at the lowest",
               window,
               window_stalls[FastMemoryPicture]
               ));
        end
      end
      default: ;
    endcase
    // The rows of a new tag are raised just after the push, so a few stall cycles are normal
    if (pic != StallRowsPicture && src > 16) begin
      fail($sformatf("PERF_SRC_STALL %0d with every row there", src));
    end
    if (pic != StallRingPicture && ring > 16) begin
      fail($sformatf("PERF_RING_STALL %0d with the ring read", ring));
    end
  endtask

  // With the camera eight pictures ahead of a command none of its rows count, and seven
  // ahead all of them, whatever src_rows_i says
  int source_locked = -1;

  task automatic hold_source_tag(int pic);
    logic [31:0] data;
    @(negedge clk);
    src_tag = 4'((pic + 8) % 16);
    src_rows = 12'(cfg.height);
    source_locked = pic;
    repeat (cfg.tag_hold) @(negedge clk);
    read_reg(RegStatus, data);
    if (!data[0] || data[10:8] != 0) begin
      fail($sformatf(
           "STATUS %h while picture %0d waits with the camera eight pictures ahead", data, pic));
    end
    source_locked = -1;
    @(negedge clk);
    src_tag = 4'((pic + 7) % 16);
    src_rows = '0;
    progress_cycle = cycle;
    $fdisplay(log_fd,
              "picture %0d held %0d cycles by a camera tag eight ahead, released at seven ahead",
              pic, cfg.tag_hold);
  endtask

  // An IDR push with rate control and a CPB outside the limits of the IDR command check
  task automatic push_refused_cpb(longint cpb);
    logic [31:0] data;
    logic slverr;
    case_t saved = cfg;
    cfg.cpb_size = cpb;
    cfg.rc = 1;
    write_sequence();
    cfg = saved;
    write_address(RegSrcLumaLo, RegSrcLumaHi, src_luma_base(0));
    write_address(RegSrcChromaLo, RegSrcChromaHi, src_chroma_base(0));
    write_address(RegReconLo, RegReconHi, recon_base(0));
    write_address(RegRefLo, RegRefHi, recon_base(ReconBuffers - 1));
    write_reg(RegFrameCtrl, {12'h0, 4'h0, 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
    u_apb.write(RegCtrl, 32'h1, slverr);
    if (!slverr) begin
      fail($sformatf("IDR push with CPB_SIZE %0d accepted", cpb));
      finish_run();
    end
    read_reg(RegError, data);
    if (data != 32'h4)
      fail($sformatf("ERROR %h after CPB_SIZE %0d, expected INVALID_CMD", data, cpb));
    read_reg(RegIrqStatus, data);
    if (!data[3]) fail($sformatf("IRQ_STATUS %h, CMD_ERROR not set by the refused push", data));
    read_reg(RegStatus, data);
    if (data[6:4] != 0) fail($sformatf("STATUS %h after the refused push", data));

    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    read_reg(RegError, data);
    if (data != 0) fail($sformatf("ERROR %h after write one to clear", data));
    read_reg(RegIrqStatus, data);
    if (data != 0) fail($sformatf("IRQ_STATUS %h after write one to clear", data));
  endtask

  // An IDR push whose width in macroblocks exceeds the configuration, at 16 rows
  task automatic push_refused_width(int width);
    logic [31:0] data;
    logic slverr;
    int pitch = (width + 63) / 64 * 64;
    case_t saved = cfg;
    cfg.width  = width;
    cfg.height = 16;
    write_sequence();
    cfg = saved;
    write_reg(RegSrcPitch, {16'(pitch), 16'(pitch)});
    write_address(RegSrcLumaLo, RegSrcLumaHi, src_luma_base(0));
    write_address(RegSrcChromaLo, RegSrcChromaHi, src_chroma_base(0));
    write_address(RegReconLo, RegReconHi, recon_base(0));
    write_address(RegRefLo, RegRefHi, recon_base(ReconBuffers - 1));
    write_reg(RegFrameCtrl, {12'h0, 4'h0, 2'b00, 6'(cfg.qp), 7'h0, 1'b1});
    u_apb.write(RegCtrl, 32'h1, slverr);

    // An accepted push starts a picture that no check here follows
    if (!slverr) begin
      fail($sformatf(
           "push of %0dx16 accepted, %0d macroblocks wide against a limit of %0d",
           width,
           (width + 15) / 16,
           DutCfg.max_width_mbs
           ));
      finish_run();
    end
    read_reg(RegError, data);
    if (data != 32'h4)
      fail($sformatf("ERROR %h after the push of %0dx16, expected INVALID_CMD", data, width));
    read_reg(RegIrqStatus, data);
    if (!data[3]) fail($sformatf("IRQ_STATUS %h, CMD_ERROR not set by the refused push", data));
    read_reg(RegStatus, data);
    if (data != 32'h4) fail($sformatf("STATUS %h after the refused push, expected 0x004", data));
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    $fdisplay(log_fd, "push of %0dx16 refused with INVALID_CMD, width limit %0d macroblocks",
              width, DutCfg.max_width_mbs);
  endtask

  // A ring smaller than a beat: the picture waits and writes nothing until the abort, whose
  // record has no bytes. RING_SIZE 0 is its reset value and is not written.
  int stray_writes = 0;

  always @(posedge clk) begin
    longint unsigned recon_size;
    bit to_recon;
    recon_size = 384 * longint'(num_mbs);
    to_recon = 1'b0;
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
      for (int buffer = 0; buffer < ReconBuffers; buffer++) begin
        if (inside_region(
                longint'(axi_req.aw.addr),
                16 * (longint'(axi_req.aw.len) + 1),
                recon_base(
                    buffer
                ),
                recon_size
            ))
          to_recon = 1'b1;
      end
      if (!to_recon) stray_writes++;
    end
  end

  task automatic probe_small_ring(int size);
    logic [31:0] data;
    logic [31:0] bytes;
    logic [31:0] offset;
    logic [31:0] info;
    logic slverr;
    int saved = cfg.ring_size;
    int unsigned waited = 0;
    cfg.ring_size = size;
    $fdisplay(log_fd, "reset at cycle %0d for a ring of %0d bytes", cycle, size);
    reset_and_setup();
    read_reg(RegRingSize, data);
    if (data != 32'(size)) fail($sformatf("RING_SIZE reads %0d, expected %0d", data, size));
    clear_stall_counters();
    stray_writes = 0;
    push_picture(0);
    repeat (SmallRingWait) @(posedge clk);
    progress_cycle = cycle;

    // The picture is coded and its bytes wait for ring space
    read_reg(RegStatus, data);
    if (!data[0] || data[10:8] != 0)
      fail($sformatf("STATUS %h with a ring of %0d bytes, expected BUSY and no record", data, size
           ));
    read_reg(RegPerfRingStall, data);
    $fdisplay(log_fd, "ring of %0d bytes: %0d stray write bursts, PERF_RING_STALL %0d", size,
              stray_writes, data);
    if (data < SmallRingWait / 2)
      fail($sformatf(
           "PERF_RING_STALL %0d with a ring of %0d bytes, the writer did not wait", data, size));
    if (stray_writes != 0)
      fail($sformatf(
           "%0d write bursts with a ring of %0d bytes before the abort", stray_writes, size));
    read_reg(RegRingWrPtr, data);
    if (data != 0) fail($sformatf("RING_WR_PTR %0d with a ring of %0d bytes", data, size));

    // No read pointer fits a ring this small
    u_apb.write(RegRingRdPtr, 32'(size), slverr);
    read_reg(RegError, data);
    if (!slverr || data != 32'h4) begin
      fail($sformatf(
           "RING_RD_PTR write of %0d with a ring of %0d bytes: PSLVERR %b, ERROR %h",
           size,
           size,
           slverr,
           data
           ));
    end
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);

    // Abort, then a record of status 2 without bytes
    write_reg(RegCtrl, 32'h2);
    do begin
      read_reg(RegStatus, data);
      waited++;
    end while (!(data[1] && data[10:8] == 1) && waited < AbortRecordBound);
    read_reg(RegDoneBytes, bytes);
    read_reg(RegDoneOffset, offset);
    read_reg(RegDoneInfo, info);
    if (!info[31] || info[1:0] != 2'd2 || bytes != 0 || offset != 0) begin
      fail($sformatf(
           "record %h of %0d bytes at %0d after the abort with a ring of %0d bytes",
           info,
           bytes,
           offset,
           size
           ));
    end
    read_reg(RegStatus, data);
    if (data != 32'h6) fail($sformatf("STATUS %h after the abort, expected 0x006", data));
    read_reg(RegIrqStatus, data);
    if (!data[0] || !data[4]) fail($sformatf("IRQ_STATUS %h after the abort", data));
    if (stray_writes != 0)
      fail($sformatf("%0d write bursts with a ring of %0d bytes", stray_writes, size));
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    write_reg(RegCtrl, 32'h4);
    cfg.ring_size = saved;
    if (errors != 0) finish_run();
  endtask

  // Abort whose access phase completes at the clock edge that pushes picture 0's record,
  // with picture 1 queued. The edge comes from a first run of both pictures, after which
  // the block is reset and the same accesses are made again, so the encoder repeats its
  // cycles exactly up to the abort.
  bit record_abort_pending = 1'b0;
  bit record_abort_sent = 1'b0;
  longint unsigned record_abort_target = 0;
  longint unsigned record_start = 0;
  longint unsigned record_irq_cycle = 0;
  bit record_irq_watch = 1'b0;
  int snapshot_run = 0;
  longint unsigned first_run_reads[longint unsigned];
  longint unsigned first_run_writes[longint unsigned];
  longint unsigned second_run_reads[longint unsigned];
  longint unsigned second_run_writes[longint unsigned];
  int run_seed = 1;

  always @(posedge clk) begin
    if (record_irq_watch && record_irq_cycle == 0 && irq) record_irq_cycle = cycle;
    if (snapshot_run == 1) begin
      first_run_reads[cycle-record_start]  = reads_issued;
      first_run_writes[cycle-record_start] = writes_issued;
    end else if (snapshot_run == 2) begin
      second_run_reads[cycle-record_start]  = reads_issued;
      second_run_writes[cycle-record_start] = writes_issued;
    end
  end

  task automatic prepare_record_abort();
    logic [31:0] data;
    longint unsigned lead = RecordIrqLead;
    int unsigned reads = 0;
    void'($value$plusargs("record_lead=%d", lead));
    if (cfg.frames != 2 || cfg.rows_paced != 0 || cfg.reset_at != 0 || cfg.abort_picture >= 0 ||
        cfg.error_picture > 0 || cfg.stream_error_picture > 0) begin
      fail("abort_at_record needs two pictures and no other stop, pacing or reset");
      finish_run();
    end

    // First run: both pictures coded, irq_o of picture 0's record timed from the start
    record_start = cycle;
    snapshot_run = 1;
    record_irq_cycle = 0;
    record_irq_watch = 1'b1;
    push_picture(0);
    push_picture(1);
    do begin
      repeat (50) @(posedge clk);
      read_reg(RegStatus, data);
      reads++;
    end while (!(data[10:8] == 2 && !data[0]) && reads < 100_000);
    snapshot_run = 0;
    record_irq_watch = 1'b0;
    if (record_irq_cycle == 0 || data[10:8] != 2) begin
      fail($sformatf("first run of the record abort did not end, STATUS %h", data));
      finish_run();
    end
    $fdisplay(log_fd, "first run: irq_o for picture 0 at %0d cycles, its record pushed at %0d",
              record_irq_cycle - record_start, record_irq_cycle - record_start - lead);

    // Second run from reset, with the abort placed on the record push
    $fdisplay(log_fd, "reset at cycle %0d after the first run; starting over", cycle);
    restart_outputs();
    u_mem.reseed(run_seed);
    reset_and_setup();
    record_abort_target = cycle + (record_irq_cycle - record_start) - lead;
    record_start = cycle;
    snapshot_run = 2;
    push_picture(0);
    pushed = 1;
    push_picture(1);
    pushed = 2;
    clear_irq_before_abort();
    record_abort_pending = 1'b1;
  endtask

  task automatic abort_at_record_push();
    longint unsigned offset = record_abort_target - record_start;
    record_abort_pending = 1'b0;
    send_abort(record_abort_target);
    snapshot_run = 0;
    $fdisplay(log_fd, "abort write completed at cycle %0d for the record push at %0d, irq_o at %0d",
              abort_write_cycle - record_start, offset, abort_record_cycle - record_start);
    if (abort_write_cycle != record_abort_target) begin
      fail($sformatf(
           "abort completed at cycle %0d, the record push was at %0d",
           abort_write_cycle - record_start,
           offset
           ));
    end
    if (!first_run_reads.exists(
            offset
        ) || !second_run_reads.exists(
            offset
        ) || first_run_reads[offset] != second_run_reads[offset] ||
            first_run_writes[offset] != second_run_writes[offset]) begin
      fail("the second run issued other AXI traffic than the first before the abort");
    end
    record_abort_sent = 1'b1;
  endtask

  // For an even CPB_SIZE the forced-picture rule reduces to CPB_SIZE >= 3 * (16 * N + 1024).
  // The rate rule asks for (CPB_SIZE - 48 - BITRATE / 65536) * FPS_NUM >= BITRATE * FPS_DEN,
  // and the delay rule for 90000 * CPB_SIZE <= (2^24 - 1) * BITRATE. The lower limit is the
  // larger of the first two bounds rounded up to the 16-bit granule of the register, and the
  // upper limit the delay bound rounded down to it.
  function automatic longint rate_margin();
    return 48 + cfg.bitrate / 65536;
  endfunction

  function automatic bit cpb_refused(longint cpb);
    return 3 * (16 * longint'(num_mbs) + 1024) > 2 * (cpb >> 1)
        || (cpb - rate_margin()) * cfg.fps_num < cfg.bitrate * cfg.fps_den
        || 90000 * cpb > longint'(16_777_215) * cfg.bitrate;
  endfunction

  task automatic check_cpb_limit();
    longint bound = 3 * (16 * longint'(num_mbs) + 1024);
    longint rate_bound = (cfg.bitrate * cfg.fps_den + cfg.fps_num - 1) / cfg.fps_num
        + rate_margin();
    longint limit = ((bound > rate_bound ? bound : rate_bound) + 15) / 16 * 16;
    longint upper = longint'(16_777_215) * cfg.bitrate / 90000 / 16 * 16;
    if (!cpb_refused(cfg.refuse_cpb_size)) begin
      fail($sformatf("refuse_cpb_size %0d is not outside the limits %0d and %0d",
                     cfg.refuse_cpb_size, limit, upper));
      return;
    end
    push_refused_cpb(cfg.refuse_cpb_size);

    // A size above the delay bound is checked with the least refused size above it, the
    // others with the largest refused size below the lower limit
    if (cfg.refuse_cpb_size > upper) begin
      if (upper + 16 != cfg.refuse_cpb_size && upper + 16 <= longint'(32'hFFFF_FFF0))
        push_refused_cpb(upper + 16);
      $fdisplay(log_fd, "CPB_SIZE %0d and %0d refused, upper limit %0d, case CPB_SIZE %0d%s",
                cfg.refuse_cpb_size, upper + 16, upper, cfg.cpb_size,
                cfg.cpb_size == upper ? " (the upper limit, accepted with picture 0)" : "");
    end else begin
      if (limit - 16 != cfg.refuse_cpb_size) push_refused_cpb(limit - 16);
      $fdisplay(log_fd, "CPB_SIZE %0d and %0d refused, limit %0d, case CPB_SIZE %0d%s",
                cfg.refuse_cpb_size, limit - 16, limit, cfg.cpb_size,
                cfg.cpb_size == limit ? " (the limit, accepted with picture 0)" : "");
    end
  endtask

  // Source rows raised a few at a time, with the rows written just before they count
  task automatic capture_paced();
    int step = 2;
    int wait_cycles = cfg.rows_paced * width_mbs;
    for (int pic = 0; pic < cfg.frames; pic++) begin
      @(negedge clk);
      src_tag  = 4'(pic % 16);
      src_rows = '0;
      for (int row = 0; row < cfg.height; row += step) begin
        load_rows(pic, row, step);
        load_chroma_rows(pic, row / 2, step / 2);
        repeat (wait_cycles) @(negedge clk);
        src_rows = 12'(row + step);
      end
    end
  endtask

  task automatic load_all_pictures();
    for (int pic = 0; pic < cfg.frames; pic++) begin
      load_rows(pic, 0, cfg.height);
      load_chroma_rows(pic, 0, cfg.height / 2);
    end
  endtask

  // Address map: reads from sources and reconstruction buffers, writes to buffers and ring
  function automatic bit inside_region(longint unsigned addr, longint unsigned bytes,
                                       longint unsigned base, longint unsigned size);
    return addr >= base && addr + bytes <= base + size;
  endfunction

  function automatic bit read_allowed(longint unsigned addr, longint unsigned bytes);
    longint unsigned recon_size = 384 * longint'(num_mbs);
    for (int pic = 0; pic < cfg.frames; pic++) begin
      if (inside_region(addr, bytes, src_luma_base(pic), longint'(luma_pitch) * cfg.height))
        return 1'b1;
      if (inside_region(addr, bytes, src_chroma_base(pic), longint'(chroma_pitch) * cfg.height / 2))
        return 1'b1;
    end
    for (int buffer = 0; buffer < ReconBuffers; buffer++) begin
      if (inside_region(addr, bytes, recon_base(buffer), recon_size)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit write_allowed(longint unsigned addr, longint unsigned bytes);
    longint unsigned recon_size = 384 * longint'(num_mbs);
    if (inside_region(addr, bytes, ring_base, longint'(cfg.ring_size))) return 1'b1;
    for (int buffer = 0; buffer < ReconBuffers; buffer++) begin
      if (inside_region(addr, bytes, recon_base(buffer), recon_size)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cfg.frames > 0) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready && !read_allowed(
              longint'(axi_req.ar.addr), 16 * (longint'(axi_req.ar.len) + 1)
          )) begin
        fail($sformatf(
             "read of %0d beats at %h outside the source and reference",
             axi_req.ar.len + 1,
             axi_req.ar.addr
             ));
      end
      if (source_locked >= 0 && axi_req.ar_valid && (inside_region(
              longint'(axi_req.ar.addr),
              16,
              src_luma_base(
                  source_locked
              ),
              longint'(luma_pitch) * cfg.height
          ) || inside_region(
              longint'(axi_req.ar.addr),
              16,
              src_chroma_base(
                  source_locked
              ),
              longint'(chroma_pitch) * cfg.height / 2
          ))) begin
        fail($sformatf(
             "source read at %h of picture %0d before any of its rows count",
             axi_req.ar.addr,
             source_locked
             ));
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready && !write_allowed(
              longint'(axi_req.aw.addr), 16 * (longint'(axi_req.aw.len) + 1)
          )) begin
        fail($sformatf(
             "write of %0d beats at %h outside the ring and reconstruction",
             axi_req.aw.len + 1,
             axi_req.aw.addr
             ));
      end
    end
  end

  // Watchdogs on the whole run and on progress, which is a record or ring data

  initial begin
    wait (watchdog_cycles != 0);
    forever begin
      @(posedge clk);
      if (cycle >= watchdog_cycles) begin
        fail($sformatf(
             "watchdog after %0d cycles, %0d of %0d pictures done", cycle, collected, cfg.frames));
        finish_run();
      end
      if (cycle - progress_cycle > 500_000 + 2000 * longint'(num_mbs)) begin
        fail($sformatf(
             "no record or ring data for %0d cycles, %0d of %0d pictures done",
             cycle - progress_cycle,
             collected,
             cfg.frames
             ));
        finish_run();
      end
    end
  end

  task automatic finish_run();
    logic [31:0] data;
    errors += u_axi_checker.errors + u_apb_checker.errors + u_mem.protocol_errors + u_apb.errors;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "stream bytes %0d, done record bytes %0d", stream_bytes, record_bytes);
      if (p_pictures > 0) begin
        $fdisplay(log_fd, "PERF p_cycles_per_mb %0.1f over %0d P pictures",
                  real'(p_cycles) / (p_pictures * num_mbs), p_pictures);
      end
      $fdisplay(log_fd, "AXI read bursts %0d, write bursts %0d", u_mem.read_bursts,
                u_mem.write_bursts);
      $fdisplay(log_fd, "end at cycle %0d", cycle);
      $fdisplay(log_fd, "TB %s %0d errors", errors == 0 ? "PASS" : "FAIL", errors);
      $fclose(log_fd);
    end
    if (p_pictures > 0) begin
      $display("tb_enc_top: P pictures average %0.1f cycles per macroblock",
               real'(p_cycles) / (p_pictures * num_mbs));
    end
    if (stream_fd != 0) $fclose(stream_fd);
    if (stopped_fd != 0) $fclose(stopped_fd);
    if (recon_fd != 0) $fclose(recon_fd);
    $display("tb_enc_top: %s, %0d errors", errors == 0 ? "PASS" : "FAIL", errors);
    if (errors != 0) $fatal(1, "tb_enc_top: %0d errors", errors);
    $finish;
  endtask

  // Reset, then the first access in the first cycle after the block leaves reset
  task automatic reset_and_setup();
    logic [31:0] data;
    logic slverr;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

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
    if (data != 32'h4B41_0100) fail($sformatf("ID reads %h", data));
    if (cfg.early_access == 0 && u_apb.last_waits != 0) begin
      fail($sformatf("first access after reset took %0d wait states", u_apb.last_waits));
    end
    read_reg(RegStatus, data);
    if (data != 32'h4) fail($sformatf("STATUS reads %h after reset", data));
    read_reg(RegRingWrPtr, data);
    if (data != 32'h0) fail($sformatf("RING_WR_PTR reads %h after reset", data));

    // Ring and interrupts
    // overlap 2 places the ring over the first reconstruction buffer
    ring_base = cfg.overlap == OverlapRing ? recon_base(0) : RingBase;
    write_reg(RegRingBaseLo, ring_base[31:0]);
    write_reg(RegRingBaseHi, {24'h0, ring_base[39:32]});
    if (cfg.ring_size != 0) write_reg(RegRingSize, 32'(cfg.ring_size));
    write_reg(RegIrqEnable, 32'h1F);
    if (cfg.ring_threshold > 0) write_reg(RegRingThreshold, 32'(cfg.ring_threshold));
  endtask

  // Everything collected before a reset is dropped, and the sequence starts again
  task automatic restart_outputs();
    $fclose(stream_fd);
    $fclose(recon_fd);
    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    recon_fd = $fopen({out_dir, "/recon.yuv"}, "wb");
    pushed = 0;
    collected = 0;
    ended_pictures = 0;
    push_cycle.delete();
    done_cycle.delete();
    ring_read = 0;
    ring_bytes.delete();
    stream_bytes = 0;
    record_bytes = 0;
    expected_offset = 0;
    p_cycles = 0;
    p_pictures = 0;
    last_drain_cycle = cycle;
  endtask

  longint unsigned reset_cycle = 0;
  longint unsigned error_address = 0;
  longint unsigned source_error_address = 0;

  // Main sequence
  initial begin
    bit ok;
    bit any;
    logic [31:0] data;
    int seed;

    seed = 1;
    log_fd = 0;
    stream_fd = 0;
    recon_fd = 0;
    watchdog_cycles = 0;
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("input=%s", input_path)) input_path = "";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    void'($value$plusargs("seed=%d", seed));
    u_mem.reseed(seed);
    run_seed = seed;
    log_fd = $fopen({out_dir, "/tb.log"}, "w");
    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    recon_fd = $fopen({out_dir, "/recon.yuv"}, "wb");
    if (log_fd == 0 || stream_fd == 0 || recon_fd == 0) begin
      fail($sformatf("cannot write into %s", out_dir));
      finish_run();
    end
    read_case(ok);
    if (!ok) finish_run();
    u_apb.noise = cfg.apb_noise != 0;
    void'($value$plusargs("rdlat=%d", cfg.rdlat));
    void'($value$plusargs("ring_size=%d", cfg.ring_size));

    width_mbs = (cfg.width + 15) / 16;
    height_mbs = (cfg.height + 15) / 16;
    num_mbs = width_mbs * height_mbs;
    luma_pitch = ((cfg.width + 63) / 64) * 64 + 64;
    chroma_pitch = luma_pitch + 64;
    watchdog_cycles = 2_000_000 + longint'(cfg.frames) * num_mbs * 2000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    $fdisplay(log_fd, "case %s, %0dx%0d, %0d pictures, seed %0d", case_path, cfg.width, cfg.height,
              cfg.frames, seed);

    // Memory timing
    if (cfg.rdlat > 0) begin
      u_mem.set_read_latency(cfg.rdlat, cfg.rdlat);
      u_mem.set_quiet();
      $fdisplay(log_fd, "memory read latency fixed at %0d cycles", cfg.rdlat);
    end

    // Backpressure, also on top of a fixed latency, which turns it off
    if (cfg.axi_ready > 0) u_mem.set_ready_percent(cfg.axi_ready);
    if (cfg.axi_gap > 0) u_mem.set_gap_percent(cfg.axi_gap);
    if (cfg.axi_ready > 0 || cfg.axi_gap > 0) begin
      $fdisplay(log_fd, "AXI ready %0d%% of cycles, response gaps %0d%%", cfg.axi_ready,
                cfg.axi_gap);
    end
    if (cfg.rows_paced == 0) load_all_pictures();
    if (cfg.rows_paced != 0 && cfg.reset_at != 0) fail("rows_paced and reset_at do not combine");
    if (cfg.error_picture > 0) begin
      if (cfg.rows_paced != 0 || cfg.reset_at != 0 || cfg.error_picture >= cfg.frames ||
          cfg.error_row < 0 || cfg.error_row >= cfg.height) begin
        fail("error_picture needs a later picture, a row inside it and no rows_paced or reset_at");
      end
      source_error_address = src_luma_base(cfg.error_picture) +
          longint'(cfg.error_row) * luma_pitch;
      u_mem.set_error_range(source_error_address, source_error_address + 64);
      error_pending = 1'b1;
    end
    if (cfg.error_resp != 2 && cfg.error_resp != 3)
      fail("error_resp must be 2 (SLVERR) or 3 (DECERR)");
    u_mem.set_error_response(2'(cfg.error_resp));
    if (cfg.abort_in_stop != 0 && (cfg.error_picture == 0 && cfg.stream_error_picture == 0)) begin
      fail("abort_in_stop needs error_picture or stream_error_picture");
    end
    if (cfg.abort_picture >= 0) begin
      if (cfg.rows_paced != 0 || cfg.reset_at != 0 || cfg.error_picture > 0 ||
          cfg.stream_error_picture > 0 || cfg.abort_picture < 1 ||
          cfg.abort_picture >= cfg.frames || (cfg.abort_on == AbortOnRows &&
          (cfg.abort_rows < 0 || cfg.abort_rows % 16 != 0 || cfg.abort_rows + 16 > cfg.height))) begin
        fail("abort_picture needs a later picture, rows short of the height and no other stop");
      end
      if (cfg.abort_on == AbortOnRestart && cfg.slice_max == 0)
        fail("abort_on restart needs slice_max");
      abort_pending = 1'b1;
    end
    if (cfg.stream_error_picture > 0) begin
      if (cfg.rows_paced != 0 || cfg.reset_at != 0 || cfg.error_picture > 0 ||
          cfg.stream_error_picture >= cfg.frames || cfg.slice_max == 0) begin
        fail("stream_error_picture needs a later picture, slice_max and no other stop");
      end
      error_pending = 1'b1;
    end
    stall_mode = cfg.stall_rows > 0 || cfg.stall_ring > 0;
    one_at_a_time = stall_mode || cfg.slice_irq != 0 || cfg.tag_hold > 0;
    if (cfg.tag_hold > 0 && (cfg.frames <= TagHoldPicture || cfg.rows_paced != 0 ||
                             cfg.reset_at != 0 || cfg.abort_picture >= 0)) begin
      fail("tag_hold needs a second picture and no pacing, reset or abort");
    end
    if (stall_mode && (cfg.frames <= SlowMemoryPicture || cfg.stall_rows <= 0 ||
                       cfg.stall_ring <= 0 || cfg.rows_paced != 0 || cfg.reset_at != 0)) begin
      fail("stall counters need five pictures, stall_rows and stall_ring, and no pacing or reset");
    end
    restart_probe = $test$plusargs("restart_probe");
    void'($value$plusargs("abort_cycle=%d", abort_target));
    if (cfg.abort_on == AbortOnRestart && abort_pending && !restart_probe && abort_target == 0) begin
      fail("abort_on restart needs +abort_cycle from a run with +restart_probe");
    end
    if ($value$plusargs("err_addr=%h", error_address)) begin
      u_mem.set_error_range(error_address, error_address + 16);
      $fdisplay(log_fd, "error responses for %h", error_address);
    end

    if (cfg.zero_ring != 0 && (cfg.frames != 1 || cfg.rows_paced != 0 || cfg.reset_at != 0 ||
                               cfg.abort_picture >= 0 || cfg.error_picture > 0)) begin
      fail("zero_ring needs one picture and no pacing, reset or stop");
    end
    if (cfg.resume_at_once != 0 && !(cfg.abort_on == AbortOnRows && cfg.abort_picture + 1 ==
                                     cfg.frames) && !(cfg.error_picture + 1 == cfg.frames &&
                                     cfg.abort_in_stop == 0)) begin
      fail("resume_at_once needs an abort on rows or a source error, of the last picture");
    end
    if (cfg.aborted_read != 0 && (cfg.abort_picture < 0 || cfg.resume_at_once != 0 ||
                                  cfg.abort_halted != 0 || cfg.error_after_abort != 0)) begin
      fail("aborted_read needs an abort and no resume_at_once, abort_halted or error_after_abort");
    end
    if (cfg.abort_on == AbortOnBytes && (cfg.abort_bytes <= 0 || cfg.abort_picture < 1)) begin
      fail("abort_on bytes needs abort_bytes and a later picture");
    end
    if (cfg.ring_size < 32 || cfg.ring_size % 16 != 0) fail("ring_size must be 32 or more, in 16s");

    // A ring of 0 bytes and one of 16, each after its own reset, before the case itself
    #1;
    if (cfg.zero_ring != 0) begin
      probe_small_ring(0);
      probe_small_ring(16);
      $fdisplay(log_fd, "reset at cycle %0d after the small rings; starting over", cycle);
      restart_outputs();
    end
    reset_and_setup();
    if (cfg.abort_at_record != 0) prepare_record_abort();
    reset_cycle = cfg.reset_at > 0 ? cycle + longint'(cfg.reset_at) : 0;
    if (cfg.refuse_cpb_size > 0) check_cpb_limit();
    foreach (refuse_widths[i]) push_refused_width(refuse_widths[i]);
    progress_cycle = cycle;

    if (cfg.rows_paced != 0) begin
      fork
        capture_paced();
      join_none
    end

    // Push, drain and collect until every picture is back
    while (collected < cfg.frames) begin
      any = 1'b0;
      if (reset_cycle != 0 && cycle >= reset_cycle) begin
        $fdisplay(log_fd, "reset at cycle %0d with %0d pictures pushed, %0d done; starting over",
                  cycle, pushed, collected);
        reset_cycle = 0;
        restart_outputs();
        reset_and_setup();
      end
      if (cfg.ring_rebase > 0 && !ring_rebased && pushed == cfg.ring_rebase) begin
        if (!ring_busy_tried) try_busy_ring_write();
        if (collected == pushed) rebase_ring();
      end
      if (pushed < cfg.frames && pushed - collected < ReconBuffers &&
          !(cfg.ring_rebase > 0 && !ring_rebased && pushed == cfg.ring_rebase) &&
          !(one_at_a_time && pushed != collected)) begin
        if (stall_mode) begin
          clear_stall_counters();
          if (pushed == FastMemoryPicture) begin
            u_mem.set_read_latency(1, 1);
            u_mem.set_quiet();
          end
          if (pushed == SlowMemoryPicture) u_mem.set_read_latency(200, 200);
          if (pushed == StallRowsPicture) begin
            @(negedge clk);
            src_tag  = 4'(pushed % 16);
            src_rows = '0;
          end
        end
        push_picture(pushed);
        pushed++;
        any = 1'b1;
        if (stall_mode && pushed - 1 == StallRowsPicture) begin
          repeat (cfg.stall_rows) @(negedge clk);
          src_rows = 12'(cfg.height);
        end
        if (stall_mode && pushed - 1 == StallRingPicture) hold_ring_full();
        if (cfg.tag_hold > 0 && pushed - 1 == TagHoldPicture) hold_source_tag(TagHoldPicture);
      end
      if (abort_pending && cfg.abort_on == AbortOnRingFull && ring_hold) abort_on_ring_full();
      if (cfg.abort_in_stop != 0 && error_pending && error_seen_cycle != 0 && !abort_in_stop_sent)
        abort_in_stop();
      if (cfg.resume_at_once != 0 && cfg.error_picture > 0 && pushed == cfg.frames &&
          !recovery_prepared) begin
        prepare_recovery(cfg.error_picture);
        recovery_prepared = 1'b1;
      end
      if (cfg.resume_at_once != 0 && error_pending && error_seen_cycle != 0 && !recovery_pushed)
        resume_at_once(cfg.error_picture);
      if (abort_pending && cfg.abort_on == AbortOnRestart && abort_target != 0 &&
          cycle + 200 >= abort_target) begin
        abort_on_restart();
      end
      if (abort_pending && cfg.abort_on == AbortOnBytes && collected == cfg.abort_picture &&
          pushed > cfg.abort_picture) begin
        abort_on_bytes();
      end
      if (record_abort_pending && cycle + 200 >= record_abort_target) abort_at_record_push();
      if (abort_pending && cfg.abort_on == AbortOnRows && collected == cfg.abort_picture &&
          pushed == (cfg.frames < cfg.abort_picture + ReconBuffers ?
                     cfg.frames : cfg.abort_picture + ReconBuffers)) begin
        abort_mid_picture();
      end
      if (cfg.slice_irq != 0) read_slices();
      else if (cfg.ring_threshold > 0) read_on_level();
      else if (cycle - last_drain_cycle >= longint'(cfg.ring_drain_delay)) drain_ring();
      collect_done(ok);
      if (!ok && !any) repeat (8) @(posedge clk);
    end
    drain_ring();

    // Final state
    read_reg(RegIrqStatus, data);
    if (!data[0]) fail("PIC_DONE never set");
    if (data[2] || data[3]) fail($sformatf("IRQ_STATUS %h shows an error", data));
    read_reg(RegError, data);
    if (data != 0) fail($sformatf("ERROR %h at the end", data));
    read_reg(RegStatus, data);
    if (data[0] || data[1] || data[6:4] != 0 || data[10:8] != 0) begin
      fail($sformatf("STATUS %h at the end", data));
    end
    if (!irq) fail("irq_o low with PIC_DONE enabled and set");
    read_reg(RegPerfMbs, data);
    $fdisplay(log_fd, "PERF_MBS %0d", data);
    if (data != 32'(ended_pictures * num_mbs)) begin
      fail($sformatf(
           "PERF_MBS %0d after %0d pictures of status 0 to 2, expected %0d",
           data,
           ended_pictures,
           ended_pictures * num_mbs
           ));
    end
    read_reg(RegPerfCycles, data);
    $fdisplay(log_fd, "PERF_CYCLES %0d", data);
    if (ring_bytes.size() != 0)
      fail($sformatf("%0d bytes in the ring after the last record", ring_bytes.size()));
    if (abort_pending || error_pending)
      fail($sformatf("picture %0d was never stopped", stop_picture()));
    if (record_abort_pending || record_abort_sent) fail("the abort at the record push never came");
    if (cfg.resume_at_once != 0 && !recovery_at_once_seen)
      fail("the recovery IDR was not pushed as soon as HALTED read set");
    if (cfg.expect_dbf_split != 0 && !dbf_split_at_recovery)
      fail("the recovery picture started with no macroblock part-way into kul_dbf");
    if (cfg.ring_rebase > 0 && (!ring_rebased || !ring_busy_tried))
      fail("ring not moved as the case asks");
    if (cfg.slice_irq != 0) check_slice_ends(stream_all, record_ends);
    if (cfg.ring_resume != 0 && !resume_seen) fail("no ring write after the full ring was read");
    if (cfg.ring_threshold > 0) begin
      $fdisplay(log_fd, "%0d RING_LEVEL interrupts at threshold %0d", level_irqs,
                cfg.ring_threshold);
      if (level_irqs == 0) fail("RING_LEVEL never set");
    end
    if (stream_bytes != record_bytes) begin
      fail($sformatf("%0d bytes read from the ring, %0d in done records", stream_bytes, record_bytes
           ));
    end
    // The bus is idle between polls for most of a run, so less noise than a quarter of the
    // cycles means that the requester was not in noise mode
    if (cfg.apb_noise != 0) begin
      $fdisplay(log_fd, "APB noise in %0d idle cycles of %0d", u_apb.noise_cycles, cycle);
      if (u_apb.noise_cycles < cycle / 4)
        fail($sformatf("APB noise in only %0d of %0d cycles", u_apb.noise_cycles, cycle));
    end
    finish_run();
  end

endmodule
