// Register interface tests for kul_regs
module tb_kul_regs;
  import kul_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;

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

  // Field bits
  localparam int unsigned CtrlPush = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlResume = 2;
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusHalted = 1;
  localparam int unsigned StatusIdrRequired = 2;
  localparam int unsigned IrqPicDone = 0;
  localparam int unsigned IrqCpbUnderflow = 1;
  localparam int unsigned IrqDmaError = 2;
  localparam int unsigned IrqCmdError = 3;
  localparam int unsigned IrqAborted = 4;
  localparam int unsigned IrqSliceDone = 5;
  localparam int unsigned IrqRingLevel = 6;
  localparam int unsigned ErrUnmapped = 0;
  localparam int unsigned ErrQueueFull = 1;
  localparam int unsigned ErrInvalidCmd = 2;
  localparam int unsigned ErrSeqChange = 3;
  localparam int unsigned ErrNotIdr = 4;
  localparam int unsigned ErrRingBusy = 5;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } reg_info_t;

  // Read-write registers with their reset values and implemented bits
  reg_info_t rw_regs[] = '{
      '{RegIrqEnable, 32'h0000_0000, 32'h0000_007F},
      '{RegPicSize, 32'h0000_0000, 32'h0FFF_1FFF},
      '{RegSrcPitch, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegRcCtrl, 32'h0433_0000, 32'h0F3F_3F01},
      '{RegBitrate, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegCpbSize, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegFrameRate, 32'h0001_001E, 32'hFFFF_FFFF},
      '{RegSliceMax, 32'h0000_0000, 32'h0000_FFFF},
      '{RegDeblock, 32'h0000_0000, 32'h001F_0FF1},
      '{RegSrcLumaLo, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegSrcLumaHi, 32'h0000_0000, 32'h0000_00FF},
      '{RegSrcChromaLo, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegSrcChromaHi, 32'h0000_0000, 32'h0000_00FF},
      '{RegReconLo, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegReconHi, 32'h0000_0000, 32'h0000_00FF},
      '{RegRefLo, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegRefHi, 32'h0000_0000, 32'h0000_00FF},
      '{RegFrameCtrl, 32'h0000_1A00, 32'h000F_3F01},
      '{RegRingBaseLo, 32'h0000_0000, 32'hFFFF_FFF0},
      '{RegRingBaseHi, 32'h0000_0000, 32'h0000_00FF},
      '{RegRingSize, 32'h0000_0000, 32'hFFFF_FFF0},
      '{RegRingThreshold, 32'h0000_0000, 32'hFFFF_FFFF}
  };

  // Read-only registers and their reset values (ring write pointer driven to 0)
  reg_info_t ro_regs[] = '{
      '{RegId, 32'h4B41_0100, 32'hFFFF_FFFF},
      '{RegStatus, 32'h0000_0004, 32'hFFFF_FFFF},
      '{RegRingWrPtr, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegDoneBytes, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegDoneOffset, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegDoneInfo, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegPerfCycles, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegPerfMbs, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegSliceEndPtr, 32'h0000_0000, 32'hFFFF_FFFF},
      '{RegSliceCount, 32'h0000_0000, 32'hFFFF_FFFF}
  };

  // Stall counters, cleared by a write of any value
  logic [11:0] stall_regs[3] = '{RegPerfSrcStall, RegPerfRingStall, RegPerfWinStall};

  logic [11:0] unmapped_addrs[] = '{
      12'h018,
      12'h01C,
      12'h064,
      12'h068,
      12'h06C,
      12'h084,
      12'h088,
      12'h08C,
      12'h09C,
      12'h0A8,
      12'h100,
      12'h800,
      12'hFFC
  };

  // Clock, reset and the device
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic cmd_valid;
  logic cmd_ready = 1'b0;
  cmd_t cmd;
  logic done_valid = 1'b0;
  logic done_ready;
  done_rec_t done = '0;
  ring_t ring;
  logic [31:0] ring_wr_ptr = '0;
  logic abort;
  logic resume;
  logic halted = 1'b0;
  logic busy = 1'b0;
  logic dma_error = 1'b0;
  logic slice_done = 1'b0;
  logic [31:0] slice_end_ptr = '0;
  logic src_stall = 1'b0;
  logic ring_stall = 1'b0;
  logic win_stall = 1'b0;
  logic ring_reset;
  logic irq;

  kul_regs #(
      .Cfg      (EncCfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .cmd_valid_o  (cmd_valid),
      .cmd_ready_i  (cmd_ready),
      .cmd_o        (cmd),
      .done_valid_i (done_valid),
      .done_ready_o (done_ready),
      .done_i       (done),
      .ring_o       (ring),
      .ring_wr_ptr_i(ring_wr_ptr),
      .abort_o      (abort),
      .resume_o     (resume),
      .halted_i     (halted),
      .busy_i       (busy),
      .dma_error_i  (dma_error),
      .slice_done_i   (slice_done),
      .slice_end_ptr_i(slice_end_ptr),
      .src_stall_i    (src_stall),
      .ring_stall_i   (ring_stall),
      .win_stall_i    (win_stall),
      .ring_reset_o (ring_reset),
      .irq_o        (irq)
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

  // Intra-only build with its own APB master and an idle encoder
  apb_req_t intra_apb_req;
  apb_rsp_t intra_apb_rsp;
  logic intra_cmd_valid;
  cmd_t intra_cmd;
  logic intra_cmd_ready = 1'b0;
  logic intra_abort;
  logic intra_resume;
  logic intra_irq;

  kul_regs #(
      .Cfg      (IntraCfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut_intra (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (intra_apb_req),
      .apb_rsp_o    (intra_apb_rsp),
      .cmd_valid_o  (intra_cmd_valid),
      .cmd_ready_i  (intra_cmd_ready),
      .cmd_o        (intra_cmd),
      .done_valid_i (1'b0),
      .done_ready_o (),
      .done_i       ('0),
      .ring_o       (),
      .ring_wr_ptr_i('0),
      .abort_o      (intra_abort),
      .resume_o     (intra_resume),
      .halted_i     (1'b0),
      .busy_i       (1'b0),
      .dma_error_i  (1'b0),
      .slice_done_i   (slice_done),
      .slice_end_ptr_i(slice_end_ptr),
      .src_stall_i    (src_stall),
      .ring_stall_i   (ring_stall),
      .win_stall_i    (win_stall),
      .ring_reset_o (),
      .irq_o        (intra_irq)
  );

  kul_apb_master u_apb_intra (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(intra_apb_req),
      .apb_rsp_i(intra_apb_rsp)
  );

  // Reduced configurations of both builds, each with its own APB master and an idle encoder
  apb_req_t small_apb_req;
  apb_rsp_t small_apb_rsp;
  logic small_cmd_valid;
  logic small_cmd_ready = 1'b0;
  apb_req_t intra_small_apb_req;
  apb_rsp_t intra_small_apb_rsp;
  logic intra_small_cmd_valid;
  logic intra_small_cmd_ready = 1'b0;

  kul_regs #(
      .Cfg      (EncSmallCfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut_small (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (small_apb_req),
      .apb_rsp_o      (small_apb_rsp),
      .cmd_valid_o    (small_cmd_valid),
      .cmd_ready_i    (small_cmd_ready),
      .cmd_o          (),
      .done_valid_i   (1'b0),
      .done_ready_o   (),
      .done_i         ('0),
      .ring_o         (),
      .ring_wr_ptr_i  ('0),
      .abort_o        (),
      .resume_o       (),
      .halted_i       (1'b0),
      .busy_i         (1'b0),
      .dma_error_i    (1'b0),
      .slice_done_i   (1'b0),
      .slice_end_ptr_i('0),
      .src_stall_i    (1'b0),
      .ring_stall_i   (1'b0),
      .win_stall_i    (1'b0),
      .ring_reset_o   (),
      .irq_o          ()
  );

  kul_apb_master u_apb_small (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(small_apb_req),
      .apb_rsp_i(small_apb_rsp)
  );

  kul_regs #(
      .Cfg      (IntraSmallCfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut_intra_small (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (intra_small_apb_req),
      .apb_rsp_o      (intra_small_apb_rsp),
      .cmd_valid_o    (intra_small_cmd_valid),
      .cmd_ready_i    (intra_small_cmd_ready),
      .cmd_o          (),
      .done_valid_i   (1'b0),
      .done_ready_o   (),
      .done_i         ('0),
      .ring_o         (),
      .ring_wr_ptr_i  ('0),
      .abort_o        (),
      .resume_o       (),
      .halted_i       (1'b0),
      .busy_i         (1'b0),
      .dma_error_i    (1'b0),
      .slice_done_i   (1'b0),
      .slice_end_ptr_i('0),
      .src_stall_i    (1'b0),
      .ring_stall_i   (1'b0),
      .win_stall_i    (1'b0),
      .ring_reset_o   (),
      .irq_o          ()
  );

  kul_apb_master u_apb_intra_small (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(intra_small_apb_req),
      .apb_rsp_i(intra_small_apb_rsp)
  );

  // Pulse counters for the control outputs
  int unsigned abort_pulses = 0;
  int unsigned resume_pulses = 0;
  int unsigned ring_reset_pulses = 0;
  int unsigned irq_cycles = 0;
  int unsigned intra_abort_pulses = 0;
  int unsigned intra_resume_pulses = 0;
  int unsigned intra_irq_cycles = 0;
  int unsigned run_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) run_cycles++;
    if (rst_n && abort) abort_pulses++;
    if (rst_n && resume) resume_pulses++;
    if (rst_n && ring_reset) ring_reset_pulses++;
    if (rst_n && irq) irq_cycles++;
    if (rst_n && intra_abort) intra_abort_pulses++;
    if (rst_n && intra_resume) intra_resume_pulses++;
    if (rst_n && intra_irq) intra_irq_cycles++;
  end

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned failures = 0;
  int unsigned case_errors = 0;

  // Nothing leaves the block while it is in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cmd_valid && !apb_rsp.pready && !irq)
  else begin
    errors++;
    $display("tb_kul_regs: FAILED output active during reset");
  end

  function automatic void expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("tb_kul_regs: FAILED %s", what);
    end
  endfunction

  task automatic begin_case();
    case_errors = errors;
  endtask

  task automatic end_case(string name);
    bit pass = (errors == case_errors);
    $display("TEST %s %s", name, pass ? "PASS" : "FAIL");
    if (!pass) failures++;
  endtask

  // APB helpers that check PSLVERR
  task automatic write_reg(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    logic slverr;
    u_apb.write(addr, data, slverr);
    expect_true(slverr === expect_error, $sformatf(
                "write %h = %h pslverr %b, expected %b", addr, data, slverr, expect_error));
    expect_true(u_apb.last_waits == 0, $sformatf(
                "write %h took %0d wait states", addr, u_apb.last_waits));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    logic slverr;
    u_apb.read(addr, data, slverr);
    expect_true(slverr === expect_error, $sformatf(
                "read %h pslverr %b, expected %b", addr, slverr, expect_error));
    expect_true(u_apb.last_waits == 0, $sformatf(
                "read %h took %0d wait states", addr, u_apb.last_waits));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, logic [31:0] mask = '1,
                            string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    expect_true((data & mask) === (want & mask), $sformatf(
                "%s register %h reads %h, expected %h", what, addr, data & mask, want & mask));
  endtask

  // The intra-only build
  task automatic intra_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    logic slverr;
    u_apb_intra.write(addr, data, slverr);
    expect_true(slverr === expect_error, $sformatf(
                "intra write %h = %h pslverr %b, expected %b", addr, data, slverr, expect_error));
    expect_true(u_apb_intra.last_waits == 0, $sformatf(
                "intra write %h took %0d wait states", addr, u_apb_intra.last_waits));
  endtask

  task automatic intra_expect(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] value;
    logic slverr;
    u_apb_intra.read(addr, value, slverr);
    expect_true(!slverr && value === want, $sformatf(
                "intra %s: register %h reads %h, expected %h", what, addr, value, want));
  endtask

  task automatic intra_pop();
    @(negedge clk);
    intra_cmd_ready = 1'b1;
    @(negedge clk);
    intra_cmd_ready = 1'b0;
  endtask

  // Clear every W1C bit
  task automatic clear_flags();
    write_reg(RegError, 32'hFFFF_FFFF);
    write_reg(RegIrqStatus, 32'hFFFF_FFFF);
  endtask

  task automatic expect_error_bits(logic [31:0] want, string what);
    logic [31:0] data;
    read_reg(RegError, data);
    expect_true(data === want, $sformatf("%s: ERROR %h, expected %h", what, data, want));
  endtask

  task automatic push(bit expect_error = 1'b0);
    write_reg(RegCtrl, 32'(1) << CtrlPush, expect_error);
  endtask

  function automatic logic [3:0] status_cmd_count(logic [31:0] status);
    return {1'b0, status[6:4]};
  endfunction

  task automatic cmd_count(output int unsigned count);
    logic [31:0] data;
    read_reg(RegStatus, data);
    count = data[6:4];
  endtask

  // Accept one command from the queue and return it
  task automatic pop_cmd(output cmd_t popped);
    int unsigned waited = 0;
    @(negedge clk);
    cmd_ready = 1'b1;
    forever begin
      @(posedge clk);
      if (cmd_valid) break;
      waited++;
      if (waited > 20) break;
    end
    expect_true(cmd_valid, "command available to pop");
    popped = cmd;
    @(negedge clk);
    cmd_ready = 1'b0;
  endtask

  // Push one done record from the encoder side
  task automatic push_done(done_rec_t record);
    int unsigned waited = 0;
    @(negedge clk);
    done = record;
    done_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (done_ready) break;
      waited++;
      if (waited > 20) break;
    end
    expect_true(done_ready, "done queue accepts a record");
    @(negedge clk);
    done_valid = 1'b0;
  endtask

  function automatic done_rec_t make_done(int unsigned n, done_status_e status,
                                          bit underflow = 1'b0);
    done_rec_t record;
    record.bytes = 32'h1000 + n * 32'h111;
    record.ring_offset = 32'h80 * n;
    record.status = status;
    record.cpb_underflow = underflow;
    record.avg_qp = qp_t'(20 + n);
    return record;
  endfunction

  function automatic logic [31:0] done_info(done_rec_t record);
    return {1'b1, 17'h0, record.avg_qp, 5'h0, record.cpb_underflow, record.status};
  endfunction

  // A valid 176x144 setup
  task automatic program_valid(bit idr, logic [5:0] qp = 6'd26, logic [3:0] tag = 4'd0);
    write_reg(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd176});
    write_reg(RegSrcPitch, {16'd256, 16'd192});
    write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b0});
    write_reg(RegBitrate, 32'd1_000_000);
    write_reg(RegCpbSize, 32'd1_000_000);
    write_reg(RegFrameRate, {16'd1, 16'd30});
    write_reg(RegSliceMax, 32'd0);
    write_reg(RegDeblock, 32'd0);
    write_reg(RegSrcLumaLo, 32'h0010_0000);
    write_reg(RegSrcLumaHi, 32'h0);
    write_reg(RegSrcChromaLo, 32'h0020_0000);
    write_reg(RegSrcChromaHi, 32'h0);
    write_reg(RegReconLo, 32'h0030_0000);
    write_reg(RegReconHi, 32'h0);
    write_reg(RegRefLo, 32'h0040_0000);
    write_reg(RegRefHi, 32'h0);
    write_reg(RegFrameCtrl, {12'h0, tag, 2'b00, qp, 7'h0, idr});
  endtask

  // Reset helpers. The release comes just after a rising edge, so the next setup phase
  // falls in the first cycle after reset.
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    cmd_ready = 1'b0;
    done_valid = 1'b0;
    busy = 1'b0;
    halted = 1'b0;
    dma_error = 1'b0;
    ring_wr_ptr = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Test cases
  task automatic test_first_access();
    logic [31:0] data;
    begin_case();
    read_reg(RegId, data);
    expect_true(data == 32'h4B41_0100, $sformatf("ID %h right after reset", data));
    expect_true(u_apb.last_waits == 0, "first access completes without wait states");
    end_case("regs_first_access_after_reset");
  endtask

  task automatic test_reset_values();
    begin_case();
    foreach (rw_regs[i]) expect_reg(rw_regs[i].addr, rw_regs[i].reset_value, '1, "reset");
    foreach (ro_regs[i]) expect_reg(ro_regs[i].addr, ro_regs[i].reset_value, '1, "reset");
    expect_reg(RegCtrl, 32'h0, '1, "reset");
    expect_reg(RegIrqStatus, 32'h0, '1, "reset");
    expect_reg(RegError, 32'h0, '1, "reset");
    expect_reg(RegRingRdPtr, 32'h0, '1, "reset");
    expect_true(!cmd_valid && !irq && !abort && !resume, "outputs idle second_count reset");
    expect_true(done_ready, "done queue ready second_count reset");
    expect_true(ring.base == '0 && ring.size == '0 && ring.rd_ptr == '0, "ring output reset");
    end_case("regs_reset_values");
  endtask

  task automatic test_access();
    logic [31:0] patterns[] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_5A5A, 32'h5A5A_A5A5};
    logic [31:0] data;
    begin_case();

    // Read-write registers keep exactly their implemented bits
    foreach (patterns[p]) begin
      foreach (rw_regs[i]) write_reg(rw_regs[i].addr, patterns[p] ^ 32'(i * 32'h0101_0101));
      foreach (rw_regs[i]) begin
        expect_reg(rw_regs[i].addr, (patterns[p] ^ 32'(i * 32'h0101_0101)) & rw_regs[i].mask, '1,
                   "read back");
      end
    end

    // Read-only registers refuse writes and keep their value
    foreach (ro_regs[i]) begin
      if (ro_regs[i].addr == RegDoneInfo || ro_regs[i].addr == RegStatus) continue;
      clear_flags();
      read_reg(ro_regs[i].addr, data);
      write_reg(ro_regs[i].addr, ~data, 1'b1);
      expect_reg(ro_regs[i].addr, data, ro_regs[i].addr == RegPerfCycles ? 32'h0 : '1, "RO kept");
      read_reg(RegError, data);
      expect_true(data != 0, $sformatf("write to RO %h sets an ERROR bit", ro_regs[i].addr));
      expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, 32'(1) << IrqCmdError, "CMD_ERROR");
    end
    clear_flags();
    write_reg(RegStatus, 32'hFFFF_FFFF, 1'b1);
    expect_reg(RegStatus, 32'h4, 32'h0000_0007, "STATUS kept");

    // CTRL reads as zero
    write_reg(RegCtrl, 32'h0);
    expect_reg(RegCtrl, 32'h0, '1, "CTRL");
    clear_flags();

    // Put every register back to its reset value
    foreach (rw_regs[i]) write_reg(rw_regs[i].addr, rw_regs[i].reset_value);
    end_case("regs_access");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    begin_case();
    foreach (unmapped_addrs[i]) begin
      clear_flags();
      read_reg(unmapped_addrs[i], data, 1'b1);
      expect_error_bits(32'(1) << ErrUnmapped, $sformatf("read %h", unmapped_addrs[i]));
      expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, "CMD_ERROR second_count unmapped read");
      clear_flags();
      write_reg(unmapped_addrs[i], 32'hFFFF_FFFF, 1'b1);
      expect_error_bits(32'(1) << ErrUnmapped, $sformatf("write %h", unmapped_addrs[i]));
    end

    // A refused write changes no register
    foreach (rw_regs[i]) expect_reg(rw_regs[i].addr, rw_regs[i].reset_value, '1, "untouched");
    expect_reg(RegStatus, 32'h4, '1, "STATUS untouched");
    clear_flags();
    end_case("regs_unmapped");
  endtask

  // Push an IDR command and check every field of it at the queue output
  task automatic test_push_fields();
    cmd_t popped;
    int unsigned count;
    begin_case();
    write_reg(RegPicSize, {4'h0, 12'd720, 3'h0, 13'd1278});
    write_reg(RegSrcPitch, {16'd1344, 16'd1280});
    write_reg(RegRcCtrl, {4'h0, 4'd7, 2'h0, 6'd45, 2'h0, 6'd9, 7'h0, 1'b1});
    write_reg(RegBitrate, 32'd5_000_000);
    write_reg(RegCpbSize, 32'd2_000_000);
    write_reg(RegFrameRate, {16'd1001, 16'd30000});
    write_reg(RegSliceMax, 32'd0);
    write_reg(RegDeblock, {11'h0, 5'b10100, 4'h0, 4'b1010, 4'b0011, 3'h0, 1'b1});
    write_reg(RegSrcLumaLo, 32'h1234_5640);
    write_reg(RegSrcLumaHi, 32'h0000_00AB);
    write_reg(RegSrcChromaLo, 32'h2345_6780);
    write_reg(RegSrcChromaHi, 32'h0000_00CD);
    write_reg(RegReconLo, 32'h3456_7890);
    write_reg(RegReconHi, 32'h0000_0012);
    write_reg(RegRefLo, 32'h4567_89A0);
    write_reg(RegRefHi, 32'h0000_0034);
    write_reg(RegFrameCtrl, {12'h0, 4'd9, 2'b00, 6'd33, 7'h0, 1'b1});
    push();
    cmd_count(count);
    expect_true(count == 1, $sformatf("CMD_COUNT %0d second_count one push", count));

    // Later writes change only later commands
    write_reg(RegFrameCtrl, {12'h0, 4'd3, 2'b00, 6'd20, 7'h0, 1'b1});
    write_reg(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd176});
    pop_cmd(popped);
    expect_true(popped.seq.width == 13'd1278 && popped.seq.height == 12'd720, "picture size");
    expect_true(popped.seq.src_pitch_luma == 16'd1280 && popped.seq.src_pitch_chroma == 16'd1344,
                "pitches");
    expect_true(
        popped.seq.rc_enable && popped.seq.qp_min == 6'd9 && popped.seq.qp_max == 6'd45 &&
                popped.seq.qp_step == 4'd7,
        "rate control fields");
    expect_true(popped.seq.bitrate == 32'd5_000_000 && popped.seq.cpb_size == 32'd2_000_000,
                "bitrate and CPB size");
    expect_true(popped.seq.fps_num == 16'd30000 && popped.seq.fps_den == 16'd1001, "frame rate");
    expect_true(popped.seq.slice_max_bytes == 16'd0, "slice limit");
    expect_true(
        popped.seq.deblock_disable && popped.seq.alpha_offset_div2 == 4'sd3 &&
                popped.seq.beta_offset_div2 == -4'sd6 && popped.seq.chroma_qp_offset == -5'sd12,
        "deblocking fields");
    expect_true(
        popped.frame.src_luma_base == 40'hAB_1234_5640 &&
                popped.frame.src_chroma_base == 40'hCD_2345_6780,
        "source bases");
    expect_true(
        popped.frame.recon_base == 40'h12_3456_7890 && popped.frame.ref_base == 40'h34_4567_89A0,
        "recon and reference bases");
    expect_true(popped.frame.idr && popped.frame.qp == 6'd33 && popped.frame.src_tag == 4'd9,
                "frame control");
    expect_true(!cmd_valid, "queue empty second_count pop");
    expect_reg(RegStatus, 32'h0, 32'h0000_0074, "IDR accepted");
    clear_flags();
    end_case("regs_push_fields");
  endtask

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    string what;
  } bad_field_t;

  task automatic test_invalid_cmd();
    bad_field_t cases[] = '{
        '{RegPicSize, {4'h0, 12'd144, 3'h0, 13'd175}, "odd width"},
        '{RegPicSize, {4'h0, 12'd145, 3'h0, 13'd176}, "odd height"},
        '{RegPicSize, {4'h0, 12'd144, 3'h0, 13'd14}, "width below 16"},
        '{RegPicSize, {4'h0, 12'd14, 3'h0, 13'd176}, "height below 16"},
        '{RegPicSize, {4'h0, 12'd144, 3'h0, 13'd4098}, "width above 4096"},
        '{RegPicSize, {4'h0, 12'd2306, 3'h0, 13'd176}, "height above 2304"},
        '{RegSrcPitch, {16'd256, 16'd200}, "luma pitch not a multiple of 64"},
        '{RegSrcPitch, {16'd200, 16'd256}, "chroma pitch not a multiple of 64"},
        '{RegSrcPitch, {16'd256, 16'd128}, "luma pitch below the width"},
        '{RegSrcPitch, {16'd128, 16'd256}, "chroma pitch below the width"},
        '{RegSrcLumaLo, 32'h0010_0020, "luma base alignment"},
        '{RegSrcChromaLo, 32'h0020_0010, "chroma base alignment"},
        '{RegReconLo, 32'h0030_0008, "recon base alignment"},
        '{RegRefLo, 32'h0040_0004, "reference base alignment"},
        '{RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd52, 7'h0, 1'b1}, "QP 52"},
        '{RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd52, 2'h0, 6'd0, 7'h0, 1'b0}, "QP_MAX 52"},
        '{RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd20, 2'h0, 6'd21, 7'h0, 1'b0}, "QP_MIN above QP_MAX"},
        '{RegFrameRate, {16'd1, 16'd0}, "FPS_NUM zero"},
        '{RegFrameRate, {16'd0, 16'd30}, "FPS_DEN zero"},
        '{RegDeblock, {11'h0, 5'd0, 4'h0, 4'd0, 4'd7, 3'h0, 1'b0}, "alpha 7"},
        '{RegDeblock, {11'h0, 5'd0, 4'h0, 4'd0, 4'b1001, 3'h0, 1'b0}, "alpha -7"},
        '{RegDeblock, {11'h0, 5'd0, 4'h0, 4'b1000, 4'd0, 3'h0, 1'b0}, "beta -8"},
        '{RegDeblock, {11'h0, 5'd13, 4'h0, 4'd0, 4'd0, 3'h0, 1'b0}, "chroma offset 13"},
        '{RegDeblock, {11'h0, 5'b10011, 4'h0, 4'd0, 4'd0, 3'h0, 1'b0}, "chroma offset -13"},
        '{RegSliceMax, 32'd1, "slice limit 1"},
        '{RegSliceMax, 32'd639, "slice limit 639"}
    };
    bad_field_t rc_cases[] = '{
        '{RegBitrate, 32'd0, "bitrate zero"},
        '{RegBitrate, 32'd1_000_001, "bitrate not a multiple of 64"},
        '{RegCpbSize, 32'd0, "CPB size zero"},
        '{RegCpbSize, 32'd1_000_008, "CPB size not a multiple of 16"}
    };
    int unsigned count;
    begin_case();
    foreach (cases[i]) begin
      program_valid(1'b1);
      clear_flags();
      write_reg(cases[i].addr, cases[i].value);
      push(1'b1);
      expect_error_bits(32'(1) << ErrInvalidCmd, cases[i].what);
      expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, cases[i].what);
      cmd_count(count);
      expect_true(count == 0 && !cmd_valid, {cases[i].what, ": nothing queued"});
    end

    // Rate fields count only with rate control on
    foreach (rc_cases[i]) begin
      program_valid(1'b1);
      write_reg(rc_cases[i].addr, rc_cases[i].value);
      clear_flags();
      push();
      expect_error_bits(32'h0, {rc_cases[i].what, " with rate control off"});
      write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b1});
      push(1'b1);
      expect_error_bits(32'(1) << ErrInvalidCmd, rc_cases[i].what);
      cmd_count(count);
      expect_true(count == 1, {rc_cases[i].what, ": only the first push queued"});
      begin
        cmd_t popped;
        pop_cmd(popped);
      end
    end

    // Limits that are still valid
    program_valid(1'b1);
    write_reg(RegPicSize, {4'h0, 12'd2304, 3'h0, 13'd4096});
    write_reg(RegSrcPitch, {16'd4096, 16'd4096});
    write_reg(RegDeblock, {11'h0, 5'b10100, 4'h0, 4'b1010, 4'd6, 3'h0, 1'b0});
    write_reg(RegFrameCtrl, {12'h0, 4'd15, 2'b00, 6'd51, 7'h0, 1'b1});
    clear_flags();
    push();
    program_valid(1'b1);
    write_reg(RegPicSize, {4'h0, 12'd16, 3'h0, 13'd16});
    write_reg(RegSrcPitch, {16'd64, 16'd64});
    push();
    program_valid(1'b1);
    write_reg(RegSliceMax, 32'd640);
    push();
    program_valid(1'b1);
    write_reg(RegSliceMax, 32'h0001_FFFF);
    push();
    expect_error_bits(32'h0, "limits accepted");
    cmd_count(count);
    expect_true(count == 4, "every limit command queued");
    while (cmd_valid) begin
      cmd_t popped;
      pop_cmd(popped);
      expect_true(popped.seq.slice_max_bytes inside {16'd0, 16'd640, 16'hFFFF},
                  $sformatf("slice limit %0d queued", popped.seq.slice_max_bytes));
    end
    clear_flags();
    end_case("regs_invalid_cmd");
  endtask

  // An IDR command with rate control on is refused when even a fully forced picture
  // could underflow half the CPB. X0 bounds the slices beyond the first.
  function automatic bit cpb_too_small(int width, int height, logic [31:0] cpb_size,
                                       int slice_max = 0, bit intra = 1'b0);
    longint mbs;
    longint extra;
    mbs = longint'((width + 15) / 16) * longint'((height + 15) / 16);
    if (intra) extra = longint'((height + 15) / 16) - 1;
    else if (slice_max != 0) extra = mbs >> 7;
    else extra = 0;
    return 3 * (16 * mbs + 1024 + 256 * extra) > 2 * longint'(cpb_size >> 1);
  endfunction

  // The CPB must also hold one picture's bits and a margin of 48 + BITRATE / 65536 bits,
  // (CPB_SIZE - margin) * FPS_NUM >= BITRATE * FPS_DEN
  function automatic longint rate_margin(logic [31:0] bitrate);
    return 48 + longint'(bitrate) / 65536;
  endfunction

  function automatic bit cpb_below_rate(logic [31:0] cpb_size, logic [31:0] bitrate,
                                        logic [15:0] fps_num, logic [15:0] fps_den);
    return (longint'(cpb_size) - rate_margin(bitrate)) * longint'(fps_num)
        < longint'(bitrate) * longint'(fps_den);
  endfunction

  // The CPB must drain within 2^24 - 1 ticks of 90 kHz, 90000 * CPB_SIZE <= (2^24 - 1) *
  // BITRATE, or the first initial_cpb_removal_delay does not fit its 24 bits
  function automatic bit cpb_beyond_delay(logic [31:0] cpb_size, logic [31:0] bitrate);
    return 90_000 * longint'(cpb_size) > 64'd16_777_215 * longint'(bitrate);
  endfunction

  // Largest CPB_SIZE of the 16-bit granule that the delay bound accepts
  function automatic longint most_delay_cpb(logic [31:0] bitrate);
    return 64'd16_777_215 * longint'(bitrate) / 90_000 / 16 * 16;
  endfunction

  // Smallest CPB_SIZE of the 16-bit granule that the rate bound accepts
  function automatic longint least_rate_cpb(logic [31:0] bitrate, logic [15:0] fps_num,
                                            logic [15:0] fps_den);
    longint picture_bits;
    picture_bits = (longint'(bitrate) * longint'(fps_den) + longint'(fps_num) - 1) /
        longint'(fps_num);
    return (picture_bits + rate_margin(bitrate) + 15) / 16 * 16;
  endfunction

  // Largest BITRATE of the 64-bit granule that the rate bound accepts with a CPB
  function automatic longint most_rate_bitrate(logic [31:0] cpb_size, logic [15:0] fps_num,
                                               logic [15:0] fps_den);
    longint most;
    most = (longint'(cpb_size) - 48) * longint'(fps_num) / longint'(fps_den) / 64 * 64;
    while (most > 0 && cpb_below_rate(cpb_size, 32'(most), fps_num, fps_den)) most -= 64;
    return most;
  endfunction

  task automatic try_cpb(int width, int height, logic [31:0] cpb_size, bit idr, bit rc_on,
                         int slice_max = 0, logic [31:0] bitrate = 32'd64_000,
                         logic [15:0] fps_num = 16'd30, logic [15:0] fps_den = 16'd1);
    bit refuse;
    int unsigned count;
    refuse = idr && rc_on && (cpb_too_small(width, height, cpb_size, slice_max) ||
                              cpb_below_rate(cpb_size, bitrate, fps_num, fps_den) ||
                              cpb_beyond_delay(cpb_size, bitrate));
    write_reg(RegBitrate, bitrate);
    write_reg(RegFrameRate, {fps_den, fps_num});
    write_reg(RegSliceMax, 32'(slice_max));
    write_reg(RegPicSize, {4'h0, 12'(height), 3'h0, 13'(width)});
    write_reg(RegSrcPitch, {16'd4096, 16'd4096});
    write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, rc_on});
    write_reg(RegCpbSize, cpb_size);
    write_reg(RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, idr});
    clear_flags();
    push(refuse);
    expect_error_bits(refuse ? 32'(1) << ErrInvalidCmd : 32'h0, $sformatf(
                      "%0dx%0d CPB %0d IDR %0d rate control %0d slice limit %0d bitrate %0d %0d/%0d",
                      width, height, cpb_size, idr, rc_on, slice_max, bitrate, fps_num, fps_den));
    cmd_count(count);
    expect_true(count == (refuse ? 0 : 1), "CPB check: queue count");
    if (!refuse) begin
      cmd_t popped;
      pop_cmd(popped);
    end
  endtask

  task automatic test_cpb_check();
    int intra_heights[2] = '{144, 1080};
    begin_case();
    apply_reset();
    program_valid(1'b1);

    // At 64,000 bit/s and 30 pictures a second the rate bound is 2,192 bits, below every
    // forced-picture bound here. 176x144 has 99 macroblocks, so that bound is
    // 3 * (16 * 99 + 1024) = 7824 bits.
    try_cpb(176, 144, 32'd7824, 1'b1, 1'b1);
    try_cpb(176, 144, 32'd7808, 1'b1, 1'b1);
    try_cpb(176, 144, 32'd7808, 1'b1, 1'b0);
    try_cpb(4096, 2304, 32'd1_772_544, 1'b1, 1'b1);
    try_cpb(4096, 2304, 32'd1_772_528, 1'b1, 1'b1);

    // P commands of the accepted sequence are not checked
    try_cpb(176, 144, 32'd7824, 1'b1, 1'b1);
    try_cpb(176, 144, 32'd7824, 1'b0, 1'b1);

    // Random sizes around the bound
    for (int i = 0; i < 40; i++) begin
      int width;
      int height;
      longint bound;
      logic [31:0] cpb_size;
      width = 2 * $urandom_range(2048, 8);
      height = 2 * $urandom_range(1152, 8);
      if (((width + 15) / 16) * ((height + 15) / 16) > 36864) continue;
      bound = 3 * (16 * longint'(((width + 15) / 16) * ((height + 15) / 16)) + 1024);
      cpb_size = 32'((bound + longint'($urandom_range(64)) - 32) & ~longint'(15));
      try_cpb(width, height, cpb_size, 1'b1, 1'b1);
    end

    // With a slice limit, N >> 7 slices beyond the first: 1920x1088 has 8160 macroblocks,
    // so the bound is 3 * (16 * 8160 + 1024 + 256 * 63) = 443136 bits
    try_cpb(1920, 1088, 32'd443_136, 1'b1, 1'b1, 640);
    try_cpb(1920, 1088, 32'd443_120, 1'b1, 1'b1, 640);
    try_cpb(1920, 1088, 32'd443_120, 1'b1, 1'b1, 0);
    try_cpb(176, 144, 32'd7824, 1'b1, 1'b1, 65535);
    try_cpb(176, 144, 32'd7808, 1'b1, 1'b1, 65535);
    try_cpb(2048, 1024, 32'd445_440, 1'b1, 1'b1, 640);
    try_cpb(2048, 1024, 32'd445_424, 1'b1, 1'b1, 640);
    for (int i = 0; i < 20; i++) begin
      int width;
      int height;
      longint bound;
      logic [31:0] cpb_size;
      width = 2 * $urandom_range(2048, 8);
      height = 2 * $urandom_range(1152, 8);
      if (((width + 15) / 16) * ((height + 15) / 16) > 36864) continue;
      bound = 3 * (16 * longint'(((width + 15) / 16) * ((height + 15) / 16)) + 1024 +
                   256 * (longint'(((width + 15) / 16) * ((height + 15) / 16)) >> 7));
      cpb_size = 32'((bound + longint'($urandom_range(64)) - 32) & ~longint'(15));
      try_cpb(width, height, cpb_size, 1'b1, 1'b1, $urandom_range(65535, 640));
    end
    write_reg(RegSliceMax, 32'd0);

    // The intra build counts one slice a macroblock row: 176x144 needs 13968 bits
    intra_write(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b1});
    intra_write(RegBitrate, 32'd64_000);
    foreach (intra_heights[h]) begin
      int rows;
      logic [31:0] bound;
      rows = (intra_heights[h] + 15) / 16;
      bound = 32'(3 * (16 * 11 * rows + 1024 + 256 * (rows - 1)));
      if (intra_heights[h] == 144) expect_true(bound == 32'd13_968, "intra bound at 176x144");
      for (int below = 0; below < 2; below++) begin
        logic [31:0] cpb_size;
        cpb_size = bound - 32'(16 * below);
        intra_write(RegPicSize, {4'h0, 12'(intra_heights[h]), 3'h0, 13'd176});
        intra_write(RegCpbSize, cpb_size);
        intra_write(RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, 1'b1});
        intra_write(RegError, 32'hFFFF_FFFF);
        intra_write(RegCtrl, 32'(1) << CtrlPush, below == 1);
        intra_expect(RegError, (below == 1) ? 32'(1) << ErrInvalidCmd : 32'h0, $sformatf(
                     "intra 176x%0d CPB %0d", intra_heights[h], cpb_size));
        expect_true(intra_cmd_valid == (below == 0), "intra CPB check: queue");
        if (intra_cmd_valid) intra_pop();
      end
    end
    intra_write(RegRcCtrl, 32'h0433_0000);
    intra_write(RegBitrate, 32'd0);
    intra_write(RegCpbSize, 32'd0);
    clear_flags();
    end_case("regs_cpb_check");
  endtask

  // Completed access phases, for the back-to-back check
  longint unsigned cycle = 0;
  longint unsigned access_cycle = 0;
  longint unsigned previous_access_cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (rst_n && apb_req.psel && apb_req.penable && apb_rsp.pready) begin
      previous_access_cycle = access_cycle;
      access_cycle = cycle;
    end
  end

  // A 16x16 picture, whose forced-picture bound of 3120 bits stays below the rate bounds
  task automatic try_rate(logic [31:0] cpb_size, logic [31:0] bitrate, logic [15:0] fps_num,
                          logic [15:0] fps_den, string what = "");
    try_cpb(16, 16, cpb_size, 1'b1, 1'b1, 0, bitrate, fps_num, fps_den);
    if (what != "") begin
      expect_true(cpb_below_rate(cpb_size, bitrate, fps_num, fps_den) == (what == "refused"),
                  $sformatf("CPB %0d bitrate %0d %0d/%0d is %s by the rate bound", cpb_size,
                            bitrate, fps_num, fps_den, what));
    end
  endtask

  // A register write and the push back to back, from an accepted or refused setup
  task automatic write_then_push(logic [11:0] addr, logic [31:0] value, logic [31:0] cpb_size,
                                 logic [31:0] bitrate, logic [15:0] fps_num,
                                 logic [15:0] fps_den, bit want_refuse, string what);
    logic write_slverr;
    logic push_slverr;
    bit refuse;
    int unsigned count;
    case (addr)
      RegCpbSize: cpb_size = value;
      RegBitrate: bitrate = value;
      default: {fps_den, fps_num} = value;
    endcase
    refuse = cpb_below_rate(cpb_size, bitrate, fps_num, fps_den) ||
        cpb_beyond_delay(cpb_size, bitrate);
    expect_true(refuse == want_refuse, {what, ": setting on the intended side of the bound"});
    clear_flags();
    u_apb.write_pair(addr, value, RegCtrl, 32'(1) << CtrlPush, write_slverr, push_slverr);
    expect_true(access_cycle - previous_access_cycle == 2, $sformatf(
                "%s: push access %0d cycles after the write access", what,
                access_cycle - previous_access_cycle));
    expect_true(!write_slverr && push_slverr === refuse, $sformatf(
                "%s: pslverr %b %b, expected 0 %b", what, write_slverr, push_slverr, refuse));
    expect_error_bits(refuse ? 32'(1) << ErrInvalidCmd : 32'h0, what);
    cmd_count(count);
    expect_true(count == (refuse ? 0 : 1), {what, ": queue count"});
    if (!refuse) begin
      cmd_t popped;
      pop_cmd(popped);
      expect_true(popped.seq.cpb_size == cpb_size && popped.seq.bitrate == bitrate &&
                      popped.seq.fps_num == fps_num && popped.seq.fps_den == fps_den,
                  {what, ": queued with the new values"});
    end
  endtask

  task automatic test_cpb_rate();
    logic [15:0] rates[6][2] = '{
        '{16'd30, 16'd1},
        '{16'd30000, 16'd1001},
        '{16'd25, 16'd1},
        '{16'd60000, 16'd1001},
        '{16'd24000, 16'd1001},
        '{16'd1, 16'd1}
    };
    logic [31:0] bitrates[4] = '{32'd640_000, 32'd1_000_000, 32'd5_000_000, 32'd99_999_936};
    begin_case();
    apply_reset();
    program_valid(1'b1);
    write_reg(RegPicSize, {4'h0, 12'd16, 3'h0, 13'd16});
    write_reg(RegSrcPitch, {16'd64, 16'd64});

    // 640,000 bit/s at 30 pictures a second is 21,334 bits a picture at most and a margin
    // of 57, so 16,000 is refused and 21,392 is the smallest accepted CPB
    try_rate(32'd16_000, 32'd640_000, 16'd30, 16'd1, "refused");
    try_rate(32'd21_376, 32'd640_000, 16'd30, 16'd1, "refused");
    try_rate(32'd21_392, 32'd640_000, 16'd30, 16'd1, "accepted");

    // Equality is accepted: (4048 - 48) * 24 = 3840 * 25 = 96,000
    try_rate(32'd4048, 32'd3840, 16'd24, 16'd25, "accepted");
    try_rate(32'd4048, 32'd3904, 16'd24, 16'd25, "refused");
    try_rate(32'd4032, 32'd3840, 16'd24, 16'd25, "refused");

    // Equality with BITRATE >> 16 in the margin: (35,040 - 48 - 16) * 30 = 1,049,280
    try_rate(32'd35_040, 32'd1_049_280, 16'd30, 16'd1, "accepted");
    try_rate(32'd35_040, 32'd1_049_344, 16'd30, 16'd1, "refused");
    try_rate(32'd35_024, 32'd1_049_280, 16'd30, 16'd1, "refused");

    // At, below and above the smallest accepted CPB
    foreach (rates[r]) begin
      foreach (bitrates[b]) begin
        longint least;
        least = least_rate_cpb(bitrates[b], rates[r][0], rates[r][1]);
        try_rate(32'(least), bitrates[b], rates[r][0], rates[r][1], "accepted");
        try_rate(32'(least - 16), bitrates[b], rates[r][0], rates[r][1], "refused");
        try_rate(32'(least + 16), bitrates[b], rates[r][0], rates[r][1], "accepted");
      end
    end

    // The largest bitrate that a CPB accepts, and the next one up
    foreach (rates[r]) begin
      logic [31:0] cpb_size;
      longint most;
      cpb_size = 32'd250_016;
      most = most_rate_bitrate(cpb_size, rates[r][0], rates[r][1]);
      try_rate(cpb_size, 32'(most), rates[r][0], rates[r][1], "accepted");
      try_rate(cpb_size, 32'(most + 64), rates[r][0], rates[r][1], "refused");
    end

    // Random settings near the bound
    for (int i = 0; i < 60; i++) begin
      logic [15:0] fps_num;
      logic [15:0] fps_den;
      logic [31:0] bitrate;
      longint least;
      fps_num = 16'($urandom_range(65535, 1));
      fps_den = 16'($urandom_range(65535, 1));
      bitrate = 32'($urandom_range(1_562_500, 1)) * 32'd64;
      least = least_rate_cpb(bitrate, fps_num, fps_den);
      if (least > 64'hFFFF_FF00) continue;
      try_rate(32'(least - 16 + 16 * $urandom_range(2)), bitrate, fps_num, fps_den);
    end

    // Rate control off is not checked
    try_cpb(16, 16, 32'd16_000, 1'b1, 1'b0, 0, 32'd640_000);

    // Each register written and the push right behind it, either way across the bound
    write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b1});
    write_reg(RegCpbSize, 32'd21_392);
    write_reg(RegBitrate, 32'd640_000);
    write_reg(RegFrameRate, {16'd1, 16'd30});
    write_reg(RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, 1'b1});
    write_then_push(RegCpbSize, 32'd21_376, 32'd21_392, 32'd640_000, 16'd30, 16'd1, 1'b1,
                    "CPB_SIZE 21,376 then push");
    write_then_push(RegCpbSize, 32'd21_392, 32'd21_376, 32'd640_000, 16'd30, 16'd1, 1'b0,
                    "CPB_SIZE 21,392 then push");
    write_then_push(RegBitrate, 32'd640_064, 32'd21_392, 32'd640_000, 16'd30, 16'd1, 1'b1,
                    "BITRATE 640,064 then push");
    write_then_push(RegBitrate, 32'd640_000, 32'd21_392, 32'd640_064, 16'd30, 16'd1, 1'b0,
                    "BITRATE 640,000 then push");
    write_then_push(RegFrameRate, {16'd1001, 16'd30000}, 32'd21_392, 32'd640_000, 16'd30, 16'd1,
                    1'b1, "FRAME_RATE 30000/1001 then push");
    write_then_push(RegFrameRate, {16'd1, 16'd30}, 32'd21_392, 32'd640_000, 16'd30000, 16'd1001,
                    1'b0, "FRAME_RATE 30/1 then push");
    clear_flags();
    end_case("regs_cpb_rate");
  endtask

  // Settings where the delay bound alone decides
  task automatic try_delay(int width, int height, logic [31:0] cpb_size, logic [31:0] bitrate,
                           logic [15:0] fps_num, logic [15:0] fps_den, string what);
    expect_true(!cpb_too_small(width, height, cpb_size) &&
                    !cpb_below_rate(cpb_size, bitrate, fps_num, fps_den),
                $sformatf("CPB %0d bitrate %0d: only the delay bound applies", cpb_size, bitrate));
    expect_true(cpb_beyond_delay(cpb_size, bitrate) == (what == "refused"), $sformatf(
                "CPB %0d bitrate %0d is %s by the delay bound", cpb_size, bitrate, what));
    try_cpb(width, height, cpb_size, 1'b1, 1'b1, 0, bitrate, fps_num, fps_den);
  endtask

  task automatic test_cpb_delay();
    logic [31:0] bitrates[5] = '{32'd64, 32'd640, 32'd64_000, 32'd1_000_000, 32'd23_039_936};
    begin_case();
    apply_reset();
    program_valid(1'b1);
    write_reg(RegSrcPitch, {16'd64, 16'd64});

    // 90000 * CPB_SIZE = 16,777,215 * BITRATE first holds on the granules at 32,000 bit/s
    // and 5,965,232 bits, and at 720 times both (4,294,967,040 bits, the largest CPB_SIZE
    // of the granule that equality allows)
    try_delay(16, 16, 32'd5_965_232, 32'd32_000, 16'd30, 16'd1, "accepted");
    try_delay(16, 16, 32'd5_965_248, 32'd32_000, 16'd30, 16'd1, "refused");
    try_delay(16, 16, 32'd5_965_216, 32'd32_000, 16'd30, 16'd1, "accepted");
    try_delay(16, 16, 32'd5_965_232, 32'd31_936, 16'd30, 16'd1, "refused");
    try_delay(16, 16, 32'd4_294_967_040, 32'd23_040_000, 16'd30, 16'd1, "accepted");
    try_delay(16, 16, 32'd4_294_967_056, 32'd23_040_000, 16'd30, 16'd1, "refused");
    try_delay(16, 16, 32'd4_294_967_024, 32'd23_040_000, 16'd30, 16'd1, "accepted");
    try_delay(16, 16, 32'd4_294_967_040, 32'd23_039_936, 16'd30, 16'd1, "refused");

    // At 64 bit/s the CPB may hold 11,930 bits, so 11,920 is the largest CPB_SIZE
    try_delay(16, 16, 32'd11_920, 32'd64, 16'd30, 16'd1, "accepted");
    try_delay(16, 16, 32'd11_936, 32'd64, 16'd30, 16'd1, "refused");
    try_delay(48, 32, 32'd3_200_000, 32'd64, 16'd1, 16'd2, "refused");

    // Largest accepted CPB_SIZE and the next one up
    foreach (bitrates[b]) begin
      longint most;
      most = most_delay_cpb(bitrates[b]);
      try_delay(16, 16, 32'(most), bitrates[b], 16'd1, 16'd1, "accepted");
      try_delay(16, 16, 32'(most + 16), bitrates[b], 16'd1, 16'd1, "refused");
    end

    // The largest CPB_SIZE at the largest BITRATE, where the products are widest
    try_delay(16, 16, 32'hFFFF_FFF0, 32'hFFFF_FFC0, 16'd30, 16'd1, "accepted");

    // P commands of the accepted sequence are not checked
    try_cpb(16, 16, 32'd11_920, 1'b1, 1'b1, 0, 32'd64);
    try_cpb(16, 16, 32'd11_920, 1'b0, 1'b1, 0, 32'd64);

    // Rate control off is not checked
    try_cpb(16, 16, 32'd3_200_000, 1'b1, 1'b0, 0, 32'd64);

    // CPB_SIZE and BITRATE written with the push right behind, either way across the bound
    write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b1});
    write_reg(RegCpbSize, 32'd11_920);
    write_reg(RegBitrate, 32'd64);
    write_reg(RegFrameRate, {16'd1, 16'd30});
    write_reg(RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, 1'b1});
    write_then_push(RegCpbSize, 32'd11_936, 32'd11_920, 32'd64, 16'd30, 16'd1, 1'b1,
                    "CPB_SIZE 11,936 at 64 bit/s then push");
    write_then_push(RegCpbSize, 32'd11_920, 32'd11_936, 32'd64, 16'd30, 16'd1, 1'b0,
                    "CPB_SIZE 11,920 at 64 bit/s then push");
    write_reg(RegCpbSize, 32'd5_965_232);
    write_reg(RegBitrate, 32'd32_000);
    write_then_push(RegBitrate, 32'd31_936, 32'd5_965_232, 32'd32_000, 16'd30, 16'd1, 1'b1,
                    "BITRATE 31,936 then push");
    write_then_push(RegBitrate, 32'd32_000, 32'd5_965_232, 32'd31_936, 16'd30, 16'd1, 1'b0,
                    "BITRATE 32,000 then push");

    // Random bitrates at and above the largest accepted CPB_SIZE
    for (int i = 0; i < 40; i++) begin
      logic [31:0] bitrate;
      longint most;
      bitrate = 32'($urandom_range(360_000, 1)) * 32'd64;
      most = most_delay_cpb(bitrate);
      try_delay(16, 16, 32'(most), bitrate, 16'd1, 16'd1, "accepted");
      try_delay(16, 16, 32'(most + 16), bitrate, 16'd1, 16'd1, "refused");
    end
    clear_flags();
    end_case("regs_cpb_delay");
  endtask

  task automatic test_idr_rules();
    int unsigned count;
    cmd_t popped;
    begin_case();

    // After reset only IDR
    apply_reset();
    program_valid(1'b0);
    push(1'b1);
    expect_error_bits(32'(1) << ErrNotIdr, "P second_count reset");
    expect_reg(RegStatus, 32'h4, 32'h0000_0074, "IDR still required");
    program_valid(1'b1);
    clear_flags();
    push();
    expect_reg(RegStatus, 32'h10, 32'h0000_0074, "IDR accepted");

    // P with the same sequence
    program_valid(1'b0, 6'd30, 4'd1);
    push();
    expect_error_bits(32'h0, "P with the same sequence");

    // A changed sequence register needs IDR
    write_reg(RegBitrate, 32'd2_000_000);
    push(1'b1);
    expect_error_bits(32'(1) << ErrSeqChange, "P second_count a sequence change");
    clear_flags();
    write_reg(RegBitrate, 32'd1_000_000);
    write_reg(RegDeblock, 32'h1);
    push(1'b1);
    expect_error_bits(32'(1) << ErrSeqChange, "P second_count a deblocking change");
    clear_flags();
    write_reg(RegDeblock, 32'h0);
    write_reg(RegSrcLumaLo, 32'h0050_0000);
    push();
    expect_error_bits(32'h0, "P second_count a picture register change");

    // A new IDR takes a new sequence, and the next P compares against it
    write_reg(RegBitrate, 32'd2_000_000);
    write_reg(RegFrameCtrl, {12'h0, 4'd2, 2'b00, 6'd26, 7'h0, 1'b1});
    push();
    write_reg(RegFrameCtrl, {12'h0, 4'd3, 2'b00, 6'd26, 7'h0, 1'b0});
    expect_error_bits(32'h0, "IDR with a new sequence");
    cmd_count(count);
    expect_true(count == 4, $sformatf("four commands queued, CMD_COUNT %0d", count));

    // Queue full comes first_count every other check
    write_reg(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd175});
    push(1'b1);
    expect_error_bits(32'(1) << ErrQueueFull, "full queue with an invalid command");
    expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, "CMD_ERROR on a full queue");
    cmd_count(count);
    expect_true(count == 4, "queue unchanged by a refused push");
    pop_cmd(popped);
    expect_true(popped.frame.idr && popped.frame.src_tag == 4'd0, "first command first");
    clear_flags();

    // Invalid comes first_count NOT_IDR and SEQ_CHANGE
    apply_reset();
    program_valid(1'b0);
    write_reg(RegFrameRate, {16'd1, 16'd0});
    push(1'b1);
    expect_error_bits(32'(1) << ErrInvalidCmd, "invalid P command second_count reset");
    end_case("regs_idr_rules");
  endtask

  task automatic test_queue_full();
    int unsigned count;
    cmd_t popped;
    begin_case();
    apply_reset();
    program_valid(1'b1, 6'd10, 4'd0);
    push();
    for (int n = 1; n < 4; n++) begin
      write_reg(RegFrameCtrl, {12'h0, 4'(n), 2'b00, 6'(10 + n), 7'h0, 1'b0});
      push();
    end
    cmd_count(count);
    expect_true(count == 4, "four commands queued");
    clear_flags();
    write_reg(RegFrameCtrl, {12'h0, 4'd4, 2'b00, 6'd14, 7'h0, 1'b0});
    push(1'b1);
    expect_error_bits(32'(1) << ErrQueueFull, "fifth push");
    expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, "CMD_ERROR on the fifth push");

    // One pop makes room, and order is kept
    pop_cmd(popped);
    expect_true(popped.frame.src_tag == 4'd0 && popped.frame.qp == 6'd10, "oldest first");
    clear_flags();
    push();
    for (int n = 1; n < 5; n++) begin
      pop_cmd(popped);
      expect_true(popped.frame.src_tag == 4'(n) && popped.frame.qp == 6'(10 + n), $sformatf(
                  "command %0d in order", n));
    end
    expect_true(!cmd_valid, "queue drained");
    end_case("regs_queue_full");
  endtask

  // A push in the cycle the encoder pops: both happen
  task automatic test_push_pop_same_cycle();
    int unsigned count;
    cmd_t popped;
    logic slverr;
    begin_case();
    apply_reset();
    program_valid(1'b1, 6'd10, 4'd0);
    push();
    write_reg(RegFrameCtrl, {12'h0, 4'd1, 2'b00, 6'd11, 7'h0, 1'b0});
    push();
    write_reg(RegFrameCtrl, {12'h0, 4'd2, 2'b00, 6'd12, 7'h0, 1'b0});

    // The access phase of the push meets the pop at the same rising edge
    fork
      u_apb.write(RegCtrl, 32'(1) << CtrlPush, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        cmd_ready = 1'b1;
        @(posedge clk);
        expect_true(cmd_valid && cmd.frame.src_tag == 4'd0, "head popped with the push");
        @(negedge clk);
        cmd_ready = 1'b0;
      end
    join
    expect_true(!slverr, "push accepted");
    cmd_count(count);
    expect_true(count == 2, $sformatf("CMD_COUNT %0d second_count push and pop", count));
    pop_cmd(popped);
    expect_true(popped.frame.src_tag == 4'd1, "second command next");
    pop_cmd(popped);
    expect_true(popped.frame.src_tag == 4'd2 && popped.frame.qp == 6'd12, "pushed command last");
    end_case("regs_push_pop_same_cycle");
  endtask

  task automatic test_done_queue();
    logic [31:0] data;
    done_rec_t records[5];
    logic slverr;
    begin_case();
    apply_reset();
    for (int n = 0; n < 5; n++) begin
      records[n] = make_done(n, done_status_e'(n % 4), n == 1);
    end

    // Empty pop
    read_reg(RegDoneInfo, data);
    expect_true(data == 32'h0, "empty DONE_INFO reads 0");
    expect_reg(RegError, 32'h0, '1, "empty pop is no error");
    expect_reg(RegStatus, 32'h4, '1, "DONE_COUNT 0");

    // Four records fill the queue
    for (int n = 0; n < 4; n++) push_done(records[n]);
    expect_reg(RegStatus, 32'h404, '1, "DONE_COUNT 4");
    @(negedge clk);
    expect_true(!done_ready, "full done queue refuses");
    expect_reg(RegIrqStatus, (32'(1) << IrqPicDone) | (32'(1) << IrqCpbUnderflow), 32'h03,
               "done events");

    // Head fields, then pops in order
    for (int n = 0; n < 2; n++) begin
      expect_reg(RegDoneBytes, records[n].bytes, '1, "DONE_BYTES");
      expect_reg(RegDoneOffset, records[n].ring_offset, '1, "DONE_OFFSET");
      expect_reg(RegDoneBytes, records[n].bytes, '1, "DONE_BYTES read twice");
      read_reg(RegDoneInfo, data);
      expect_true(data == done_info(records[n]), $sformatf(
                  "DONE_INFO %h, expected %h", data, done_info(records[n])));
    end
    expect_reg(RegStatus, 32'h204, 32'h0000_0700, "DONE_COUNT 2");

    // A record pushed at the edge of a pop
    fork
      u_apb.read(RegDoneInfo, data, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        done = records[4];
        done_valid = 1'b1;
        @(posedge clk);
        expect_true(done_ready, "push beside the pop");
        @(negedge clk);
        done_valid = 1'b0;
      end
    join
    expect_true(data == done_info(records[2]), "pop beside the push returns the head");
    expect_reg(RegStatus, 32'h204, 32'h0000_0700, "DONE_COUNT second_count push and pop");
    read_reg(RegDoneInfo, data);
    expect_true(data == done_info(records[3]), "fourth record");
    expect_reg(RegDoneBytes, records[4].bytes, '1, "fifth record at the head");
    read_reg(RegDoneInfo, data);
    expect_true(data == done_info(records[4]), "fifth record");
    read_reg(RegDoneInfo, data);
    expect_true(data == 32'h0, "queue empty again");
    expect_reg(RegStatus, 32'h4, '1, "DONE_COUNT back to 0");
    clear_flags();
    end_case("regs_done_queue");
  endtask

  task automatic test_irq();
    logic slverr;
    begin_case();
    apply_reset();
    write_reg(RegIrqEnable, 32'h1F);

    // Event alone sets, irq_o follows one cycle later
    @(negedge clk);
    dma_error = 1'b1;
    @(negedge clk);
    dma_error = 1'b0;
    expect_true(!irq, "irq_o not yet high in the cycle second_count the event");
    @(negedge clk);
    expect_true(irq, "irq_o high one cycle later");
    expect_reg(RegIrqStatus, 32'(1) << IrqDmaError, '1, "DMA_ERROR set");

    // Clear alone clears, irq_o drops
    write_reg(RegIrqStatus, 32'(1) << IrqDmaError);
    @(negedge clk);
    expect_true(!irq, "irq_o low second_count clear");
    expect_reg(RegIrqStatus, 32'h0, '1, "cleared");

    // Set and clear at the same edge: the bit stays set
    fork
      u_apb.write(RegIrqStatus, 32'(1) << IrqDmaError, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        dma_error = 1'b1;
        @(negedge clk);
        dma_error = 1'b0;
      end
    join
    expect_reg(RegIrqStatus, 32'(1) << IrqDmaError, '1, "DMA_ERROR survives its clear");
    write_reg(RegIrqStatus, 32'h1F);
    expect_reg(RegIrqStatus, 32'h0, '1, "cleared");

    fork
      u_apb.write(RegIrqStatus, 32'(1) << IrqPicDone, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        done = make_done(0, DoneOk);
        done_valid = 1'b1;
        @(negedge clk);
        done_valid = 1'b0;
      end
    join
    expect_reg(RegIrqStatus, 32'(1) << IrqPicDone, '1, "PIC_DONE survives its clear");
    begin
      logic [31:0] data;
      read_reg(RegDoneInfo, data);
    end

    // Masking
    write_reg(RegIrqStatus, 32'h1F);
    write_reg(RegIrqEnable, 32'h1E);
    push_done(make_done(1, DoneOk));
    repeat (2) @(negedge clk);
    expect_true(!irq, "masked PIC_DONE keeps irq_o low");
    expect_reg(RegIrqStatus, 32'(1) << IrqPicDone, '1, "masked bit still recorded");
    write_reg(RegIrqEnable, 32'h1F);
    repeat (2) @(negedge clk);
    expect_true(irq, "enabling a pending bit raises irq_o");
    begin
      logic [31:0] data;
      read_reg(RegDoneInfo, data);
    end
    write_reg(RegIrqStatus, 32'h1F);
    repeat (2) @(negedge clk);
    expect_true(!irq, "irq_o low with nothing pending");

    // CMD_ERROR from a refused access
    begin
      logic [31:0] data;
      read_reg(12'h018, data, 1'b1);
    end
    repeat (2) @(negedge clk);
    expect_true(irq, "CMD_ERROR raises irq_o");
    clear_flags();
    end_case("regs_irq");
  endtask

  task automatic test_ring();
    logic [31:0] data;
    int unsigned pulses;
    begin_case();
    apply_reset();
    write_reg(RegRingBaseLo, 32'h0080_000F);
    write_reg(RegRingBaseHi, 32'h0000_0001);
    write_reg(RegRingSize, 32'h0001_000F);
    expect_true(ring.base == 40'h01_0080_0000 && ring.size == 32'h0001_0000,
                "ring output drops the low four bits");
    expect_reg(RegRingBaseLo, 32'h0080_0000, '1, "base low four bits read 0");
    expect_reg(RegRingSize, 32'h0001_0000, '1, "size low four bits read 0");

    // Read pointer bounds
    write_reg(RegRingRdPtr, 32'h0000_FFF0);
    expect_true(ring.rd_ptr == 32'h0000_FFF0, "read pointer output");
    clear_flags();
    write_reg(RegRingRdPtr, 32'h0001_0000, 1'b1);
    expect_error_bits(32'(1) << ErrInvalidCmd, "read pointer at the ring size");
    expect_reg(RegRingRdPtr, 32'h0000_FFF0, '1, "read pointer kept");
    clear_flags();

    // Write pointer comes from the encoder
    ring_wr_ptr = 32'h0000_1230;
    expect_reg(RegRingWrPtr, 32'h0000_1230, '1, "RING_WR_PTR");

    // A ring write resets both pointers, the write pointer by a pulse to the ring writer
    pulses = ring_reset_pulses;
    write_reg(RegRingRdPtr, 32'h100);
    expect_true(ring_reset_pulses == pulses, "no ring reset from a read pointer write");
    write_reg(RegRingSize, 32'h0002_0000);
    expect_true(ring_reset_pulses == pulses + 1, "ring reset pulse from RING_SIZE");
    expect_reg(RegRingRdPtr, 32'h0, '1, "read pointer reset by RING_SIZE");
    write_reg(RegRingRdPtr, 32'h100);
    write_reg(RegRingBaseLo, 32'h0090_0000);
    expect_true(ring_reset_pulses == pulses + 2, "ring reset pulse from RING_BASE_LO");
    expect_reg(RegRingRdPtr, 32'h0, '1, "read pointer reset by RING_BASE_LO");
    write_reg(RegRingRdPtr, 32'h100);
    write_reg(RegRingBaseHi, 32'h0000_0002);
    expect_true(ring_reset_pulses == pulses + 3, "ring reset pulse from RING_BASE_HI");
    expect_reg(RegRingRdPtr, 32'h0, '1, "read pointer reset by RING_BASE_HI");
    write_reg(RegRingRdPtr, 32'h100);

    // Refused while busy
    @(negedge clk);
    busy = 1'b1;
    for (int i = 0; i < 3; i++) begin
      automatic logic [11:0] addrs[3] = '{RegRingBaseLo, RegRingBaseHi, RegRingSize};
      clear_flags();
      write_reg(addrs[i], 32'h0000_0040, 1'b1);
      expect_error_bits(32'(1) << ErrRingBusy, $sformatf("ring write %h while busy", addrs[i]));
    end
    expect_reg(RegRingBaseLo, 32'h0090_0000, '1, "base kept");
    expect_reg(RegRingBaseHi, 32'h0000_0002, '1, "base kept");
    expect_reg(RegRingSize, 32'h0002_0000, '1, "size kept");
    expect_reg(RegRingRdPtr, 32'h100, '1, "read pointer kept");
    expect_true(ring_reset_pulses == pulses + 3, "no ring reset from a refused write");

    // The read pointer moves while busy
    write_reg(RegRingRdPtr, 32'h200);
    expect_true(ring.rd_ptr == 32'h200, "read pointer while busy");
    @(negedge clk);
    busy = 1'b0;

    // Refused while a command is queued
    program_valid(1'b1);
    push();
    clear_flags();
    write_reg(RegRingSize, 32'h0004_0000, 1'b1);
    expect_error_bits(32'(1) << ErrRingBusy, "ring write with a command queued");
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    write_reg(RegRingSize, 32'h0004_0000);
    expect_reg(RegRingSize, 32'h0004_0000, '1, "ring write when idle");
    expect_true(ring_reset_pulses == pulses + 4, "ring reset pulse when idle again");
    clear_flags();
    end_case("regs_ring");
  endtask

  task automatic test_control();
    int unsigned aborts;
    int unsigned resumes;
    logic [31:0] data;
    begin_case();
    apply_reset();
    program_valid(1'b1);
    push();
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    expect_reg(RegStatus, 32'h0, 32'h7, "IDR accepted");

    // Status inputs
    @(negedge clk);
    busy   = 1'b1;
    halted = 1'b1;
    expect_reg(RegStatus, 32'h3, 32'h3, "BUSY and HALTED");
    @(negedge clk);
    busy   = 1'b0;
    halted = 1'b0;
    expect_reg(RegStatus, 32'h0, 32'h3, "BUSY and HALTED clear");

    // Abort and resume pulse once each
    aborts  = abort_pulses;
    resumes = resume_pulses;
    write_reg(RegCtrl, 32'(1) << CtrlAbort);
    repeat (3) @(negedge clk);
    expect_true(abort_pulses == aborts + 1 && resume_pulses == resumes, "one abort pulse");
    expect_reg(RegStatus, 32'h4, 32'h4, "abort while idle requires IDR");
    write_reg(RegCtrl, 32'(1) << CtrlResume);
    repeat (3) @(negedge clk);
    expect_true(resume_pulses == resumes + 1 && abort_pulses == aborts + 1, "one resume pulse");


    // Abort of a running picture with one command queued behind it
    program_valid(1'b1);
    push();
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    program_valid(1'b0, 6'd27, 4'd1);
    push();
    clear_flags();
    @(negedge clk);
    busy = 1'b1;
    write_reg(RegCtrl, 32'(1) << CtrlAbort);
    repeat (5) @(negedge clk);
    expect_true(abort_pulses == aborts + 2, "abort pulse while busy");

    // A P command pushed while the picture stops is queued and discarded with the rest
    expect_reg(RegStatus, 32'h0, 32'h4, "IDR_REQUIRED waits for the stopped record");
    program_valid(1'b0, 6'd27, 4'd3);
    push();
    push_done(make_done(3, DoneAborted));
    expect_reg(RegStatus, 32'h4, 32'h4, "IDR_REQUIRED with the stopped record");
    begin
      cmd_t popped;
      pop_cmd(popped);
      expect_true(popped.frame.src_tag == 4'd1, "queued command handed over for discard");
      pop_cmd(popped);
      expect_true(popped.frame.src_tag == 4'd3, "command pushed while stopping discarded");
    end
    push_done(make_done(4, DoneDiscarded));
    push_done(make_done(5, DoneDiscarded));
    @(negedge clk);
    busy   = 1'b0;
    halted = 1'b1;
    repeat (3) @(negedge clk);
    expect_reg(RegStatus, 32'h6, 32'h77, "HALTED and IDR_REQUIRED after the abort");
    expect_reg(RegIrqStatus, (32'(1) << IrqAborted) | (32'(1) << IrqPicDone), 32'h1F,
               "ABORTED and PIC_DONE");
    program_valid(1'b0, 6'd27, 4'd2);
    push(1'b1);
    expect_error_bits(32'(1) << ErrNotIdr, "P after an abort");
    read_reg(RegDoneInfo, data);
    expect_true(data[31] && data[1:0] == 2'd2, "aborted record");
    read_reg(RegDoneInfo, data);
    expect_true(data[31] && data[1:0] == 2'd3, "discarded record");
    read_reg(RegDoneInfo, data);
    expect_true(data[31] && data[1:0] == 2'd3, "second discarded record");
    write_reg(RegCtrl, 32'(1) << CtrlResume);
    @(negedge clk);
    halted = 1'b0;
    clear_flags();

    // An error record requires IDR and discards nothing here
    program_valid(1'b1);
    push();
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    expect_reg(RegStatus, 32'h0, 32'h4, "IDR accepted again");
    @(negedge clk);
    dma_error = 1'b1;
    @(negedge clk);
    dma_error = 1'b0;
    push_done(make_done(0, DoneError));
    expect_reg(RegStatus, 32'h4, 32'h4, "error requires IDR");
    expect_reg(RegIrqStatus, 32'h5, 32'h1F, "DMA_ERROR and PIC_DONE");
    program_valid(1'b0);
    clear_flags();
    push(1'b1);
    expect_error_bits(32'(1) << ErrNotIdr, "P second_count an error");
    read_reg(RegDoneInfo, data);
    expect_true(data[1:0] == 2'd1 && data[31], "error record");
    clear_flags();
    end_case("regs_control");
  endtask

  // ABORTED waits until the stop has written its records and the encoder has halted, also
  // for an abort whose access phase meets the record push of a coded picture
  task automatic test_abort_end();
    logic [31:0] data;
    begin_case();
    apply_reset();

    // Abort of a running picture: ABORTED stays clear while status 3 records are written
    program_valid(1'b1);
    push();
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    clear_flags();
    @(negedge clk);
    busy = 1'b1;
    write_reg(RegCtrl, 32'(1) << CtrlAbort);
    push_done(make_done(1, DoneAborted));
    push_done(make_done(2, DoneDiscarded));
    expect_reg(RegIrqStatus, 32'(1) << IrqPicDone, 32'h1F, "no ABORTED while still busy");
    expect_reg(RegStatus, 32'h5, 32'h7, "BUSY and IDR_REQUIRED before the halt");
    @(negedge clk);
    busy   = 1'b0;
    halted = 1'b1;
    @(negedge clk);
    expect_reg(RegIrqStatus, (32'(1) << IrqAborted) | (32'(1) << IrqPicDone), 32'h1F,
               "ABORTED after the halt");
    expect_reg(RegStatus, 32'h6, 32'h7, "HALTED and IDR_REQUIRED with ABORTED");
    read_reg(RegDoneInfo, data);
    read_reg(RegDoneInfo, data);
    write_reg(RegCtrl, 32'(1) << CtrlResume);
    @(negedge clk);
    halted = 1'b0;

    // Abort whose access phase completes at the edge that pushes a status 0 record
    program_valid(1'b1);
    push();
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    program_valid(1'b0, 6'd27, 4'd1);
    push();
    clear_flags();
    @(negedge clk);
    busy = 1'b1;
    fork
      write_reg(RegCtrl, 32'(1) << CtrlAbort);
      begin
        repeat (2) @(negedge clk);
        done = make_done(3, DoneOk);
        done_valid = 1'b1;
        @(negedge clk);
        done_valid = 1'b0;
      end
    join
    expect_reg(RegStatus, 32'h115, 32'h777, "IDR_REQUIRED with a record pushed at the abort");
    expect_reg(RegIrqStatus, 32'(1) << IrqPicDone, 32'h1F, "PIC_DONE and no ABORTED yet");
    begin
      cmd_t popped;
      pop_cmd(popped);
    end
    push_done(make_done(4, DoneDiscarded));
    @(negedge clk);
    busy   = 1'b0;
    halted = 1'b1;
    @(negedge clk);
    expect_reg(RegIrqStatus, (32'(1) << IrqAborted) | (32'(1) << IrqPicDone), 32'h1F,
               "ABORTED after an abort at the record push");
    expect_reg(RegStatus, 32'h206, 32'h777, "HALTED and IDR_REQUIRED after the record push");
    read_reg(RegDoneInfo, data);
    expect_true(data[31] && data[1:0] == 2'd0, "coded picture keeps status 0");
    read_reg(RegDoneInfo, data);
    expect_true(data[31] && data[1:0] == 2'd3, "queued command discarded");
    write_reg(RegCtrl, 32'(1) << CtrlResume);
    @(negedge clk);
    halted = 1'b0;
    clear_flags();
    end_case("regs_abort_end");
  endtask

  task automatic test_perf();
    logic [31:0] first_count;
    logic [31:0] second_count;
    begin_case();
    read_reg(RegPerfCycles, first_count);
    @(negedge clk);
    busy = 1'b1;
    repeat (100) @(negedge clk);
    busy = 1'b0;
    repeat (3) @(negedge clk);
    read_reg(RegPerfCycles, second_count);
    expect_true(second_count - first_count == 100, $sformatf(
                "PERF_CYCLES counted %0d busy cycles", second_count - first_count));
    read_reg(RegPerfCycles, first_count);
    expect_true(first_count == second_count, "PERF_CYCLES holds while idle");
    end_case("regs_perf_cycles");
  endtask

  // Every started picture counts its macroblocks, whatever its status, and a discarded
  // command counts none
  typedef struct {
    int width;
    int height;
    done_status_e status;
  } perf_pic_t;

  task automatic test_perf_mbs();
    perf_pic_t pics[] = '{
        '{176, 144, DoneOk},
        '{64, 48, DoneError},
        '{176, 144, DoneAborted},
        '{30, 18, DoneDiscarded},
        '{1920, 1080, DoneOk}
    };
    logic [31:0] start_count;
    logic [31:0] count;
    int unsigned expected;
    begin_case();
    apply_reset();
    read_reg(RegPerfMbs, start_count);
    expected = 0;
    foreach (pics[i]) begin
      cmd_t popped;
      program_valid(1'b1);
      write_reg(RegPicSize, {4'h0, 12'(pics[i].height), 3'h0, 13'(pics[i].width)});
      write_reg(RegSrcPitch, {16'd2048, 16'd2048});
      push();
      pop_cmd(popped);
      push_done(make_done(i, pics[i].status));
      if (pics[i].status != DoneDiscarded) begin
        expected += ((pics[i].width + 15) / 16) * ((pics[i].height + 15) / 16);
      end
      read_reg(RegPerfMbs, count);
      expect_true(count - start_count == expected, $sformatf(
                  "PERF_MBS counted %0d after picture %0d, expected %0d", count - start_count, i,
                  expected));
      read_reg(RegDoneInfo, count);
    end
    clear_flags();
    end_case("regs_perf_mbs");
  endtask

  task automatic intra_try(int width, logic [15:0] slice_max, bit idr, bit refuse,
                           logic [31:0] error_bit, string what);
    intra_write(RegPicSize, {4'h0, 12'd144, 3'h0, 13'(width)});
    intra_write(RegSliceMax, 32'(slice_max));
    intra_write(RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, idr});
    intra_write(RegError, 32'hFFFF_FFFF);
    intra_write(RegCtrl, 32'(1) << CtrlPush, refuse);
    intra_expect(RegError, refuse ? error_bit : 32'h0, what);
    expect_true(intra_cmd_valid == !refuse, {"intra ", what, ": queue"});
    if (intra_cmd_valid) intra_pop();
  endtask

  task automatic test_intra_build();
    begin_case();
    apply_reset();
    intra_expect(RegId, 32'h4B41_0180, "ID");

    // No source or memory setup is needed, so pitches and bases stay at reset
    intra_write(RegSrcLumaLo, 32'h0000_0013);
    intra_try(176, 16'd0, 1'b1, 1'b0, 32'h0, "176 wide");
    intra_try(32, 16'd0, 1'b1, 1'b0, 32'h0, "two macroblocks wide");
    intra_try(20, 16'd0, 1'b1, 1'b1, 32'(1) << ErrInvalidCmd, "20 pixels wide");
    intra_try(28, 16'd0, 1'b1, 1'b1, 32'(1) << ErrInvalidCmd, "28 pixels wide");
    intra_try(16, 16'd0, 1'b1, 1'b1, 32'(1) << ErrInvalidCmd, "one macroblock wide");
    intra_try(18, 16'd0, 1'b1, 1'b1, 32'(1) << ErrInvalidCmd, "width not a multiple of 4");
    intra_try(176, 16'd640, 1'b1, 1'b1, 32'(1) << ErrInvalidCmd, "slice limit 640");
    intra_try(176, 16'd1, 1'b1, 1'b1, 32'(1) << ErrInvalidCmd, "slice limit 1");
    intra_try(176, 16'd0, 1'b0, 1'b1, 32'(1) << ErrInvalidCmd, "P command");
    intra_try(176, 16'd0, 1'b1, 1'b0, 32'h0, "IDR again");
    intra_write(RegError, 32'hFFFF_FFFF);
    intra_write(RegIrqStatus, 32'hFFFF_FFFF);
    end_case("regs_intra_build");
  endtask

  // Reduced configurations: 4 macroblocks wide and 576 macroblocks in all
  task automatic small_write(bit intra, logic [11:0] addr, logic [31:0] data,
                             bit expect_error = 1'b0);
    logic slverr;
    if (intra) u_apb_intra_small.write(addr, data, slverr);
    else u_apb_small.write(addr, data, slverr);
    expect_true(slverr === expect_error, $sformatf(
                "small write %h = %h pslverr %b, expected %b", addr, data, slverr, expect_error));
  endtask

  task automatic small_try(bit intra, int width, int height, bit refuse, string what);
    logic [31:0] error_bits;
    logic [15:0] pitch;
    logic slverr;
    bit queued;
    pitch = 16'((width + 63) / 64 * 64);
    small_write(intra, RegPicSize, {4'h0, 12'(height), 3'h0, 13'(width)});
    small_write(intra, RegSrcPitch, {pitch, pitch});
    small_write(intra, RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, 1'b1});
    small_write(intra, RegError, 32'hFFFF_FFFF);
    small_write(intra, RegCtrl, 32'(1) << CtrlPush, refuse);
    if (intra) u_apb_intra_small.read(RegError, error_bits, slverr);
    else u_apb_small.read(RegError, error_bits, slverr);
    expect_true(!slverr && error_bits === (refuse ? 32'(1) << ErrInvalidCmd : 32'h0), $sformatf(
                "%s: ERROR %h", what, error_bits));
    queued = intra ? intra_small_cmd_valid : small_cmd_valid;
    expect_true(queued == !refuse, {what, ": queue"});
    if (queued) begin
      @(negedge clk);
      if (intra) intra_small_cmd_ready = 1'b1;
      else small_cmd_ready = 1'b1;
      @(negedge clk);
      intra_small_cmd_ready = 1'b0;
      small_cmd_ready = 1'b0;
    end
  endtask

  task automatic test_small_limits();
    begin_case();
    apply_reset();
    small_try(1'b0, 64, 16, 1'b0, "frame 64x16");
    small_try(1'b0, 80, 16, 1'b1, "frame 80x16");
    small_try(1'b0, 66, 16, 1'b1, "frame 66x16");
    small_try(1'b0, 96, 16, 1'b1, "frame 96x16");
    small_try(1'b0, 64, 2304, 1'b0, "frame 64x2304, 576 macroblocks");
    small_try(1'b0, 50, 2304, 1'b0, "frame 50x2304");
    small_try(1'b0, 16, 2306, 1'b1, "frame 16x2306");
    small_try(1'b1, 64, 16, 1'b0, "intra 64x16");
    small_try(1'b1, 68, 16, 1'b1, "intra 68x16");
    small_try(1'b1, 96, 32, 1'b1, "intra 96x32");
    small_try(1'b1, 32, 2304, 1'b0, "intra 32x2304");
    end_case("regs_small_limits");
  endtask

  // Sequence start flag of pushed commands
  task automatic expect_seq_start(bit want, string what);
    cmd_t popped;
    pop_cmd(popped);
    expect_true(popped.frame.seq_start === want, $sformatf(
                "%s: seq_start %b, expected %b", what, popped.frame.seq_start, want));
  endtask

  task automatic write_frame_ctrl(bit idr, logic [3:0] tag = 4'd0);
    write_reg(RegFrameCtrl, {12'h0, tag, 2'b00, 6'd26, 7'h0, idr});
  endtask

  task automatic test_seq_start();
    bad_field_t changes[] = '{
        '{RegPicSize, {4'h0, 12'd144, 3'h0, 13'd160}, "PIC_SIZE"},
        '{RegSrcPitch, {16'd256, 16'd256}, "SRC_PITCH"},
        '{RegRcCtrl, {4'h0, 4'd5, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b0}, "RC_CTRL"},
        '{RegBitrate, 32'd3_000_000, "BITRATE"},
        '{RegCpbSize, 32'd2_000_000, "CPB_SIZE"},
        '{RegFrameRate, {16'd1, 16'd25}, "FRAME_RATE"},
        '{RegSliceMax, 32'd640, "SLICE_MAX"},
        '{RegDeblock, 32'h0000_0001, "DEBLOCK"}
    };
    bad_field_t restore[] = '{
        '{RegPicSize, {4'h0, 12'd144, 3'h0, 13'd176}, "PIC_SIZE"},
        '{RegSrcPitch, {16'd256, 16'd192}, "SRC_PITCH"},
        '{RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b0}, "RC_CTRL"},
        '{RegBitrate, 32'd1_000_000, "BITRATE"},
        '{RegCpbSize, 32'd1_000_000, "CPB_SIZE"},
        '{RegFrameRate, {16'd1, 16'd30}, "FRAME_RATE"},
        '{RegSliceMax, 32'd0, "SLICE_MAX"},
        '{RegDeblock, 32'h0000_0000, "DEBLOCK"}
    };
    begin_case();

    // First command after reset, then commands of the same sequence
    apply_reset();
    program_valid(1'b1);
    push();
    expect_seq_start(1'b1, "first IDR after reset");
    write_frame_ctrl(1'b0, 4'd1);
    push();
    expect_seq_start(1'b0, "P in the sequence");
    write_frame_ctrl(1'b1, 4'd2);
    push();
    expect_seq_start(1'b0, "IDR with the same sequence");
    write_reg(RegSrcLumaLo, 32'h0060_0000);
    write_frame_ctrl(1'b0, 4'd3);
    push();
    expect_seq_start(1'b0, "P after a picture register change");

    // Every sequence register alone starts a sequence, and so does changing it back
    foreach (changes[i]) begin
      write_reg(changes[i].addr, changes[i].value);
      write_frame_ctrl(1'b1);
      push();
      expect_seq_start(1'b1, {"IDR with a new ", changes[i].what});
      write_frame_ctrl(1'b0);
      push();
      expect_seq_start(1'b0, {"P after the new ", changes[i].what});
      write_reg(restore[i].addr, restore[i].value);
      write_frame_ctrl(1'b1);
      push();
      expect_seq_start(1'b1, {"IDR with ", changes[i].what, " changed back"});
    end

    // A register written and restored before the push changes nothing
    write_reg(RegBitrate, 32'd4_000_000);
    write_reg(RegBitrate, 32'd1_000_000);
    write_frame_ctrl(1'b1);
    push();
    expect_seq_start(1'b0, "sequence register restored before the push");

    // Refused pushes are not accepted commands
    clear_flags();
    write_reg(RegFrameRate, {16'd1, 16'd25});
    write_frame_ctrl(1'b0);
    push(1'b1);
    expect_error_bits(32'(1) << ErrSeqChange, "P with a new frame rate");
    write_frame_ctrl(1'b1);
    push();
    expect_seq_start(1'b1, "IDR after a refused P of the new sequence");
    clear_flags();
    write_reg(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd175});
    push(1'b1);
    expect_error_bits(32'(1) << ErrInvalidCmd, "invalid IDR");
    write_reg(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd176});
    write_frame_ctrl(1'b0);
    push();
    expect_seq_start(1'b0, "P after a refused invalid IDR");
    clear_flags();

    // After an abort while idle
    write_reg(RegCtrl, 32'(1) << CtrlAbort);
    write_reg(RegCtrl, 32'(1) << CtrlResume);
    write_frame_ctrl(1'b1);
    push();
    expect_seq_start(1'b1, "IDR after an abort while idle");
    write_frame_ctrl(1'b0);
    push();
    expect_seq_start(1'b0, "P after that IDR");

    // After a stopped picture
    write_frame_ctrl(1'b1);
    push();
    expect_seq_start(1'b0, "IDR before the stop");
    @(negedge clk);
    busy = 1'b1;
    write_reg(RegCtrl, 32'(1) << CtrlAbort);
    push_done(make_done(0, DoneAborted));
    @(negedge clk);
    busy   = 1'b0;
    halted = 1'b1;
    write_reg(RegCtrl, 32'(1) << CtrlResume);
    @(negedge clk);
    halted = 1'b0;
    push();
    expect_seq_start(1'b1, "IDR after a stopped picture");

    // After an AXI error record
    @(negedge clk);
    busy = 1'b1;
    dma_error = 1'b1;
    @(negedge clk);
    dma_error = 1'b0;
    push_done(make_done(1, DoneError));
    @(negedge clk);
    busy = 1'b0;
    push();
    expect_seq_start(1'b1, "IDR after an error record");
    begin
      logic [31:0] data;
      read_reg(RegDoneInfo, data);
      read_reg(RegDoneInfo, data);
    end
    clear_flags();

    // Intra build: first command after reset, the same sequence, a new sequence
    intra_write(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd176});
    intra_write(RegFrameCtrl, {12'h0, 4'd0, 2'b00, 6'd26, 7'h0, 1'b1});
    intra_write(RegCtrl, 32'(1) << CtrlPush);
    expect_true(intra_cmd_valid && intra_cmd.frame.seq_start, "intra: first command");
    intra_pop();
    intra_write(RegCtrl, 32'(1) << CtrlPush);
    expect_true(intra_cmd_valid && !intra_cmd.frame.seq_start, "intra: same sequence");
    intra_pop();
    intra_write(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd160});
    intra_write(RegCtrl, 32'(1) << CtrlPush);
    expect_true(intra_cmd_valid && intra_cmd.frame.seq_start, "intra: new width");
    intra_pop();
    end_case("regs_seq_start");
  endtask

  // One slice end from the bitstream side
  task automatic pulse_slice_done(logic [31:0] end_ptr);
    @(negedge clk);
    slice_done = 1'b1;
    slice_end_ptr = end_ptr;
    @(negedge clk);
    slice_done = 1'b0;
    slice_end_ptr = 32'hDEAD_BEEF;
  endtask

  task automatic test_slice_done();
    logic slverr;
    cmd_t popped;
    begin_case();
    apply_reset();
    expect_reg(RegSliceEndPtr, 32'h0, '1, "SLICE_END_PTR reset");
    expect_reg(RegSliceCount, 32'h0, '1, "SLICE_COUNT reset");
    write_reg(RegIrqEnable, 32'(1) << IrqSliceDone);
    program_valid(1'b1);
    push();
    pop_cmd(popped);

    // Each slice end sets the bit, takes its pointer and counts
    pulse_slice_done(32'h0000_0123);
    @(negedge clk);
    expect_true(irq, "SLICE_DONE raises irq_o");
    expect_reg(RegIrqStatus, 32'(1) << IrqSliceDone, '1, "SLICE_DONE set");
    expect_reg(RegSliceEndPtr, 32'h0000_0123, '1, "first slice end");
    expect_reg(RegSliceCount, 32'd1, '1, "one slice");
    pulse_slice_done(32'h0000_0456);
    pulse_slice_done(32'h0001_0789);
    expect_reg(RegSliceEndPtr, 32'h0001_0789, '1, "latest slice end");
    expect_reg(RegSliceCount, 32'd3, '1, "three slices");
    write_reg(RegIrqStatus, 32'(1) << IrqSliceDone);
    expect_reg(RegIrqStatus, 32'h0, '1, "SLICE_DONE cleared");
    @(negedge clk);
    expect_true(!irq, "irq_o low after the clear");

    // A slice end meeting its clear keeps the bit and still counts
    fork
      u_apb.write(RegIrqStatus, 32'(1) << IrqSliceDone, slverr);
      begin
        @(negedge clk);
        @(negedge clk);
        slice_done = 1'b1;
        slice_end_ptr = 32'h0000_0ABC;
        @(negedge clk);
        slice_done = 1'b0;
      end
    join
    expect_reg(RegIrqStatus, 32'(1) << IrqSliceDone, '1, "SLICE_DONE survives its clear");
    expect_reg(RegSliceEndPtr, 32'h0000_0ABC, '1, "slice end beside the clear");
    expect_reg(RegSliceCount, 32'd4, '1, "slice beside the clear counted");

    // The next picture restarts the count and keeps the pointer
    write_frame_ctrl(1'b0, 4'd1);
    push();
    expect_reg(RegSliceCount, 32'd4, '1, "count kept while the command waits");
    pop_cmd(popped);
    expect_reg(RegSliceCount, 32'd0, '1, "count restarts at the pop");
    expect_reg(RegSliceEndPtr, 32'h0000_0ABC, '1, "pointer kept at the pop");
    pulse_slice_done(32'h0000_0C00);
    pulse_slice_done(32'h0000_0D00);
    expect_reg(RegSliceCount, 32'd2, '1, "two slices in the second picture");

    // A slice end at the edge of the pop counts in the new picture
    write_frame_ctrl(1'b0, 4'd2);
    push();
    @(negedge clk);
    cmd_ready = 1'b1;
    slice_done = 1'b1;
    slice_end_ptr = 32'h0000_0E00;
    @(posedge clk);
    expect_true(cmd_valid, "command popped with the slice end");
    @(negedge clk);
    cmd_ready = 1'b0;
    slice_done = 1'b0;
    expect_reg(RegSliceCount, 32'd1, '1, "slice end beside the pop");
    expect_reg(RegSliceEndPtr, 32'h0000_0E00, '1, "pointer of the slice beside the pop");

    // Both registers are read-only
    clear_flags();
    write_reg(RegSliceEndPtr, 32'h1234_5678, 1'b1);
    expect_error_bits(32'(1) << ErrUnmapped, "SLICE_END_PTR write");
    clear_flags();
    write_reg(RegSliceCount, 32'h0000_0009, 1'b1);
    expect_error_bits(32'(1) << ErrUnmapped, "SLICE_COUNT write");
    expect_reg(RegSliceEndPtr, 32'h0000_0E00, '1, "SLICE_END_PTR kept");
    expect_reg(RegSliceCount, 32'd1, '1, "SLICE_COUNT kept");

    // A ring configuration write clears the pointer, not the count
    write_reg(RegRingSize, 32'h0000_4000);
    expect_reg(RegSliceEndPtr, 32'h0, '1, "SLICE_END_PTR after a ring write");
    expect_reg(RegSliceCount, 32'd1, '1, "SLICE_COUNT after a ring write");
    clear_flags();
    end_case("regs_slice_done");
  endtask

  // RING_LEVEL through irq_o, with only that bit enabled
  task automatic expect_level_bit(bit want, string what);
    repeat (6) @(negedge clk);
    expect_true(irq === want, $sformatf("%s: irq_o %b, expected %b", what, irq, want));
    expect_reg(RegIrqStatus, want ? 32'(1) << IrqRingLevel : 32'h0, '1, what);
  endtask

  task automatic test_ring_level();
    logic slverr;
    begin_case();
    apply_reset();
    write_reg(RegIrqEnable, 32'(1) << IrqRingLevel);
    write_reg(RegRingSize, 32'h0000_1000);
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0800;
    expect_level_bit(1'b0, "threshold 0 never sets");

    // Threshold written above the level
    write_reg(RegRingThreshold, 32'h0000_0900);
    expect_reg(RegRingThreshold, 32'h0000_0900, '1, "RING_THRESHOLD");
    expect_level_bit(1'b0, "threshold above the level");
    @(negedge clk);
    ring_wr_ptr = 32'h0000_08FF;
    expect_level_bit(1'b0, "one byte below the threshold");

    // The level reaches the threshold: the bit sets at the third edge, irq_o one later
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0900;
    repeat (3) @(negedge clk);
    expect_true(!irq, "irq_o low three edges after the pointer");
    @(negedge clk);
    expect_true(irq, "irq_o high four edges after the pointer");
    expect_reg(RegIrqStatus, 32'(1) << IrqRingLevel, '1, "RING_LEVEL set at the threshold");

    // Once per crossing
    write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);
    expect_level_bit(1'b0, "cleared while above");
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0A00;
    expect_level_bit(1'b0, "level grows without a new crossing");
    write_reg(RegRingRdPtr, 32'h0000_0200);
    expect_level_bit(1'b0, "level back below");
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0B00;
    expect_level_bit(1'b1, "second crossing");
    write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);

    // Level across the end of the ring: (0x080 - 0xF00) mod 0x1000 = 0x180
    write_reg(RegRingRdPtr, 32'h0000_0F00);
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0080;
    write_reg(RegRingThreshold, 32'h0000_0181);
    expect_level_bit(1'b0, "wrapped level one below the threshold");

    // A threshold written at the level sets the bit one edge after the write
    write_reg(RegRingThreshold, 32'h0000_0180);
    expect_true(!irq, "irq_o low when the threshold write ends");
    @(negedge clk);
    expect_true(!irq, "irq_o low one edge later");
    @(negedge clk);
    expect_true(irq, "irq_o high two edges later");
    expect_level_bit(1'b1, "threshold written at the wrapped level");

    // Written again below the level while the bit is clear, it sets again
    write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);
    expect_level_bit(1'b0, "cleared above the threshold");
    write_reg(RegRingThreshold, 32'h0000_0100);
    expect_level_bit(1'b1, "threshold lowered under the level re-arms");
    write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);

    // A threshold of RING_SIZE is never reached by a full ring
    write_reg(RegRingThreshold, 32'h0000_1000);
    write_reg(RegRingRdPtr, 32'h0000_0000);
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0FFF;
    expect_level_bit(1'b0, "full ring under a threshold of RING_SIZE");
    write_reg(RegRingThreshold, 32'h0000_0FFF);
    expect_level_bit(1'b1, "full ring at RING_SIZE - 1");
    write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);

    // A crossing at the edge of its clear keeps the bit
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0100;
    write_reg(RegRingThreshold, 32'h0000_0800);
    expect_level_bit(1'b0, "below again");
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0900;
    u_apb.write(RegIrqStatus, 32'(1) << IrqRingLevel, slverr);
    expect_level_bit(1'b1, "RING_LEVEL survives its clear");
    write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);

    // One cycle later the clear wins
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0100;
    expect_level_bit(1'b0, "below once more");
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0900;
    @(negedge clk);
    u_apb.write(RegIrqStatus, 32'(1) << IrqRingLevel, slverr);
    expect_level_bit(1'b0, "clear after the crossing");

    // Threshold 0 turns the interrupt off
    write_reg(RegRingThreshold, 32'h0);
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0100;
    repeat (6) @(negedge clk);
    ring_wr_ptr = 32'h0000_0F00;
    expect_level_bit(1'b0, "threshold 0");
    @(negedge clk);
    ring_wr_ptr = '0;
    clear_flags();
    write_reg(RegIrqEnable, 32'h0);
    end_case("regs_ring_level");
  endtask

  // Stall taps are driven at the falling edge, so each high stretch is whole cycles
  task automatic stall_for(int unsigned which, int unsigned cycles);
    @(negedge clk);
    case (which)
      0: src_stall = 1'b1;
      1: ring_stall = 1'b1;
      default: win_stall = 1'b1;
    endcase
    repeat (cycles) @(negedge clk);
    src_stall  = 1'b0;
    ring_stall = 1'b0;
    win_stall  = 1'b0;
  endtask

  task automatic set_stall(int unsigned which, logic value);
    case (which)
      0: src_stall = value;
      1: ring_stall = value;
      default: win_stall = value;
    endcase
  endtask

  task automatic test_stall_counters();
    int unsigned expected[3] = '{0, 0, 0};
    logic [31:0] data;
    logic slverr;
    begin_case();
    apply_reset();
    foreach (stall_regs[i]) expect_reg(stall_regs[i], 32'h0, '1, "stall counter reset");

    // Each counter counts its own tap, whatever BUSY says
    for (int round = 0; round < 2; round++) begin
      for (int unsigned i = 0; i < 3; i++) begin
        @(negedge clk);
        busy = (round == 1);
        stall_for(i, 17 + 5 * i + round);
        expected[i] += 17 + 5 * i + round;
        foreach (stall_regs[j]) begin
          expect_reg(stall_regs[j], expected[j], '1, $sformatf("counter %0d after tap %0d", j, i));
        end
      end
    end
    @(negedge clk);
    busy = 1'b0;

    // A read sees stalls up to two cycles before its setup phase
    for (int unsigned i = 0; i < 3; i++) begin
      @(negedge clk);
      set_stall(i, 1'b1);
      fork
        u_apb.read(stall_regs[i], data, slverr);
        begin
          @(negedge clk);
          set_stall(i, 1'b0);
        end
      join
      expect_true(data == expected[i], $sformatf(
                  "counter %0d misses the stall just before the setup phase: %0d", i, data));
      expected[i]++;
      expect_reg(stall_regs[i], expected[i], '1, "stall before the setup phase, next read");
      @(negedge clk);
      set_stall(i, 1'b1);
      @(negedge clk);
      set_stall(i, 1'b0);
      read_reg(stall_regs[i], data);
      expected[i]++;
      expect_true(data == expected[i], $sformatf(
                  "counter %0d has the stall two cycles before the setup phase: %0d", i, data));
    end

    // A write of any value clears only its own counter
    for (int unsigned i = 0; i < 3; i++) begin
      write_reg(stall_regs[i], 32'h5A5A_0000 + i);
      expected[i] = 0;
      foreach (stall_regs[j]) expect_reg(stall_regs[j], expected[j], '1, "after a clear");
    end
    expect_error_bits(32'h0, "stall counter writes are no error");

    // A clear keeps the stall of its access phase and drops the one before it
    for (int unsigned i = 0; i < 3; i++) begin
      stall_for(i, 4);
      fork
        u_apb.write(stall_regs[i], 32'h0, slverr);
        begin
          @(negedge clk);
          @(negedge clk);
          set_stall(i, 1'b1);
          @(negedge clk);
          set_stall(i, 1'b0);
        end
      join
      expect_reg(stall_regs[i], 32'd1, '1, "stall in the access phase of the clear");
      fork
        u_apb.write(stall_regs[i], 32'h0, slverr);
        begin
          @(negedge clk);
          set_stall(i, 1'b1);
          @(negedge clk);
          set_stall(i, 1'b0);
        end
      join
      expect_reg(stall_regs[i], 32'd0, '1, "stall in the setup phase of the clear");
    end

    // Wrap at 32 bits, from a value placed just below the top
    for (int unsigned i = 0; i < 3; i++) begin
      @(negedge clk);
      u_dut.u_monitor.stall_count_q[i] = 32'hFFFF_FFFE;
      stall_for(i, 3);
      expect_reg(stall_regs[i], 32'h0000_0001, '1, "counter wraps");
      write_reg(stall_regs[i], 32'hFFFF_FFFF);
      expect_reg(stall_regs[i], 32'h0, '1, "cleared after the wrap");
    end
    end_case("regs_stall_counters");
  endtask

  // The intra build keeps none of the new registers
  task automatic test_intra_new_regs();
    logic [11:0] zero_regs[] = '{RegPerfSrcStall, RegPerfRingStall, RegPerfWinStall,
                                  RegRingThreshold, RegSliceEndPtr, RegSliceCount};
    begin_case();
    apply_reset();
    intra_write(RegRingSize, 32'h0000_0100);
    intra_write(RegRingRdPtr, 32'h0000_0010);
    intra_write(RegRingThreshold, 32'h0000_0010);
    intra_write(RegIrqEnable, 32'h0000_0060);
    intra_expect(RegIrqEnable, 32'h0000_0060, "SLICE_DONE and RING_LEVEL enables");
    pulse_slice_done(32'h0000_0040);
    stall_for(0, 5);
    stall_for(1, 5);
    stall_for(2, 5);
    repeat (6) @(negedge clk);
    foreach (zero_regs[i]) intra_expect(zero_regs[i], 32'h0, "new register reads 0");
    intra_expect(RegIrqStatus, 32'h0, "no slice or level event");
    intra_write(RegPerfSrcStall, 32'h1);
    intra_write(RegSliceEndPtr, 32'h1, 1'b1);
    intra_write(RegSliceCount, 32'h1, 1'b1);
    intra_expect(RegError, 32'(1) << ErrUnmapped, "read-only slice registers");
    intra_write(RegError, 32'hFFFF_FFFF);
    intra_write(RegIrqStatus, 32'hFFFF_FFFF);
    intra_write(RegIrqEnable, 32'h0);

    // The frame encoder saw the same taps
    expect_reg(RegSliceCount, 32'd1, '1, "frame encoder counted the slice");
    expect_reg(RegPerfWinStall, 32'd5, '1, "frame encoder counted the window stall");
    clear_flags();
    end_case("regs_intra_new_regs");
  endtask

  // Registers sit at word addresses, so an address with either low bit set is not in the map
  task automatic test_unaligned();
    logic [11:0] addrs[] = '{12'h001, 12'h002, 12'h003, 12'h006, 12'h00A, 12'h012, 12'h022,
                              12'h0C5};
    logic [31:0] data;
    int unsigned count;
    int unsigned aborts;
    begin_case();
    apply_reset();
    program_valid(1'b1);
    aborts = abort_pulses;
    foreach (addrs[i]) begin
      clear_flags();
      read_reg(addrs[i], data, 1'b1);
      expect_error_bits(32'(1) << ErrUnmapped, $sformatf("read %h", addrs[i]));
      clear_flags();
      write_reg(addrs[i], 32'h0000_0003, 1'b1);
      expect_error_bits(32'(1) << ErrUnmapped, $sformatf("write %h", addrs[i]));
    end

    // Nothing was pushed, aborted or written by the refused writes
    cmd_count(count);
    expect_true(count == 0 && abort_pulses == aborts, "unaligned CTRL write pushed or aborted");
    expect_reg(RegIrqEnable, 32'h0, '1, "IRQ_ENABLE after unaligned writes");
    expect_reg(RegPicSize, {4'h0, 12'd144, 3'h0, 13'd176}, '1, "PIC_SIZE after unaligned writes");
    expect_reg(RegRingThreshold, 32'h0, '1, "RING_THRESHOLD after unaligned writes");
    clear_flags();
    end_case("regs_unaligned");
  endtask

  // A crossing of the old threshold at the edge that completes a RING_THRESHOLD write still
  // sets RING_LEVEL, and so does one an edge before it. The new threshold lies above the
  // level, so the crossing is the only way for the bit to be set.
  task automatic test_level_meets_threshold_write();
    logic slverr;
    begin_case();
    apply_reset();
    write_reg(RegRingSize, 32'h0000_1000);
    for (int delay = 0; delay < 2; delay++) begin
      write_reg(RegRingThreshold, 32'h0000_0800);
      @(negedge clk);
      ring_wr_ptr = 32'h0000_0700;
      repeat (6) @(negedge clk);
      write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);
      expect_reg(RegIrqStatus, 32'h0, '1, "RING_LEVEL clear below the threshold");

      // The bit sets at the third rising edge after the pointer change, which is the edge
      // that completes a write whose setup phase starts at the next falling edge.
      @(negedge clk);
      ring_wr_ptr = 32'h0000_0850;
      repeat (delay) @(negedge clk);
      u_apb.write(RegRingThreshold, 32'h0000_0900, slverr);
      repeat (6) @(negedge clk);
      expect_reg(RegIrqStatus, 32'(1) << IrqRingLevel, '1, $sformatf(
                 "crossing %0d edges before the threshold write completes", delay));
      write_reg(RegIrqStatus, 32'(1) << IrqRingLevel);
    end
    @(negedge clk);
    ring_wr_ptr = '0;
    write_reg(RegRingThreshold, 32'h0);
    clear_flags();
    end_case("regs_level_meets_threshold_write");
  endtask

  // PSTRB and PPROT are ignored, so every write takes the whole word
  task automatic test_strobe_prot();
    logic [3:0] strobes[4] = '{4'h0, 4'h1, 4'h8, 4'h6};
    logic [31:0] data;
    logic slverr;
    int unsigned count;
    int unsigned aborts;
    int unsigned resumes;
    begin_case();
    apply_reset();
    foreach (strobes[i]) begin
      logic [31:0] value;
      value = 32'h1357_9BDF ^ 32'(i * 32'h1111_1111);
      u_apb.write_attr(RegBitrate, value, strobes[i], 3'(2 * i + 1), slverr);
      expect_true(!slverr, $sformatf("write with PSTRB %b refused", strobes[i]));
      u_apb.read_attr(RegBitrate, 3'(6 - 2 * i), data, slverr);
      expect_true(!slverr && data == value, $sformatf(
                  "BITRATE %h after a write of %h with PSTRB %b", data, value, strobes[i]));
    end
    write_reg(RegBitrate, 32'h0);

    // Clear, push and counter clear without strobes
    @(negedge clk);
    dma_error = 1'b1;
    @(negedge clk);
    dma_error = 1'b0;
    u_apb.write_attr(RegIrqStatus, 32'hFFFF_FFFF, 4'h0, 3'b111, slverr);
    expect_reg(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after a clear without strobes");
    program_valid(1'b1);
    u_apb.write_attr(RegCtrl, 32'(1) << CtrlPush, 4'h0, 3'b111, slverr);
    expect_true(!slverr, "push without strobes refused");
    cmd_count(count);
    expect_true(count == 1, $sformatf("CMD_COUNT %0d after a push without strobes", count));
    if (cmd_valid) begin
      cmd_t popped;
      pop_cmd(popped);
    end
    stall_for(0, 5);
    u_apb.write_attr(RegPerfSrcStall, 32'h0, 4'h0, 3'b101, slverr);
    expect_reg(RegPerfSrcStall, 32'h0, '1, "PERF_SRC_STALL after a clear without strobes");

    // Reserved CTRL bits do nothing
    aborts  = abort_pulses;
    resumes = resume_pulses;
    write_reg(RegCtrl, 32'hFFFF_FFF8);
    repeat (3) @(negedge clk);
    cmd_count(count);
    expect_true(count == 0 && abort_pulses == aborts && resume_pulses == resumes,
                "reserved CTRL bits pushed, aborted or resumed");
    expect_error_bits(32'h0, "accesses with strobes, protection and reserved bits");
    clear_flags();
    end_case("regs_strobe_prot");
  endtask

  // A write of 1 clears only its own bit, and zeros and reserved bits clear nothing
  task automatic test_w1c_bits();
    logic [31:0] data;
    begin_case();
    apply_reset();
    write_reg(RegIrqEnable, 32'h7F);

    // Three events and two error causes
    @(negedge clk);
    dma_error = 1'b1;
    @(negedge clk);
    dma_error = 1'b0;
    push_done(make_done(0, DoneOk));
    read_reg(12'h018, data, 1'b1);
    write_reg(RegRingSize, 32'h0000_0100);
    write_reg(RegRingRdPtr, 32'h0000_0100, 1'b1);
    expect_reg(RegIrqStatus, 32'h0D, '1, "PIC_DONE, DMA_ERROR and CMD_ERROR");
    expect_error_bits(32'h05, "UNMAPPED and INVALID_CMD");

    write_reg(RegIrqStatus, 32'hFFFF_FF80);
    write_reg(RegError, 32'hFFFF_FFC0);
    expect_reg(RegIrqStatus, 32'h0D, '1, "IRQ_STATUS after a write of reserved bits");
    expect_error_bits(32'h05, "ERROR after a write of reserved bits");

    // One bit at a time
    write_reg(RegIrqStatus, 32'(1) << IrqDmaError);
    expect_reg(RegIrqStatus, 32'h09, '1, "DMA_ERROR cleared alone");
    write_reg(RegError, 32'(1) << ErrUnmapped);
    expect_error_bits(32'h04, "UNMAPPED cleared alone");
    write_reg(RegIrqStatus, 32'(1) << IrqPicDone);
    expect_reg(RegIrqStatus, 32'h08, '1, "PIC_DONE cleared alone");
    @(negedge clk);
    expect_true(irq, "irq_o held by CMD_ERROR");
    write_reg(RegIrqStatus, 32'(1) << IrqCmdError);
    write_reg(RegError, 32'(1) << ErrInvalidCmd);
    expect_reg(RegIrqStatus, 32'h0, '1, "IRQ_STATUS empty");
    expect_error_bits(32'h0, "ERROR empty");
    @(negedge clk);
    expect_true(!irq, "irq_o low with nothing pending");
    read_reg(RegDoneInfo, data);
    write_reg(RegIrqEnable, 32'h0);
    end_case("regs_w1c_bits");
  endtask

  // NOT_IDR comes before SEQ_CHANGE and QUEUE_FULL before SEQ_CHANGE, and every refusal
  // sets CMD_ERROR
  task automatic expect_refusal(logic [31:0] error_bits, string what);
    clear_flags();
    push(1'b1);
    expect_error_bits(error_bits, what);
    expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, {what, ": CMD_ERROR"});
  endtask

  task automatic test_refusal_order();
    int unsigned count;
    cmd_t popped;
    begin_case();
    apply_reset();
    program_valid(1'b1);
    push();
    pop_cmd(popped);

    // A new sequence after an abort while idle
    write_reg(RegCtrl, 32'(1) << CtrlAbort);
    expect_reg(RegStatus, 32'h4, 32'h4, "abort while idle requires IDR");
    write_reg(RegBitrate, 32'd2_000_000);
    write_frame_ctrl(1'b0, 4'd1);
    expect_refusal(32'(1) << ErrNotIdr, "P with a new sequence after an abort");

    // A full queue and a new sequence
    write_reg(RegBitrate, 32'd1_000_000);
    write_frame_ctrl(1'b1, 4'd2);
    push();
    write_frame_ctrl(1'b0, 4'd3);
    repeat (3) push();
    cmd_count(count);
    expect_true(count == 4, $sformatf("CMD_COUNT %0d, expected 4", count));
    write_reg(RegBitrate, 32'd2_000_000);
    expect_refusal(32'(1) << ErrQueueFull, "P with a new sequence into a full queue");

    // With room, the same push is a sequence change
    pop_cmd(popped);
    expect_refusal(32'(1) << ErrSeqChange, "P with a new sequence");
    write_reg(RegBitrate, 32'd1_000_000);

    // Refused ring writes
    clear_flags();
    write_reg(RegRingSize, 32'h0000_1000, 1'b1);
    expect_error_bits(32'(1) << ErrRingBusy, "RING_SIZE with commands queued");
    expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, "RING_BUSY: CMD_ERROR");
    repeat (3) pop_cmd(popped);
    clear_flags();
    write_reg(RegRingSize, 32'h0000_1000);
    write_reg(RegRingRdPtr, 32'h0000_1000, 1'b1);
    expect_error_bits(32'(1) << ErrInvalidCmd, "RING_RD_PTR at RING_SIZE");
    expect_reg(RegIrqStatus, 32'(1) << IrqCmdError, '1, "RING_RD_PTR refused: CMD_ERROR");
    clear_flags();
    end_case("regs_refusal_order");
  endtask

  // Reset clears the new state, and the first access after it reads a new register
  task automatic test_new_regs_reset();
    logic [31:0] data;
    begin_case();
    apply_reset();
    write_reg(RegRingSize, 32'h0000_1000);
    write_reg(RegRingThreshold, 32'h0000_0100);
    write_reg(RegIrqEnable, 32'h0000_0060);
    @(negedge clk);
    ring_wr_ptr = 32'h0000_0200;
    pulse_slice_done(32'h0000_0200);
    stall_for(0, 3);
    stall_for(1, 3);
    stall_for(2, 3);
    repeat (6) @(negedge clk);
    expect_reg(RegIrqStatus, 32'h0000_0060, '1, "both new events before reset");
    expect_true(irq, "irq_o before reset");
    @(negedge clk);
    rst_n = 1'b0;
    ring_wr_ptr = '0;
    repeat (2) @(negedge clk);
    expect_true(!irq, "irq_o low in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    read_reg(RegPerfSrcStall, data);
    expect_true(data == 32'h0, $sformatf("PERF_SRC_STALL %h in the first access after reset", data));
    expect_true(u_apb.last_waits == 0, "first access after reset has no wait states");
    foreach (stall_regs[i]) expect_reg(stall_regs[i], 32'h0, '1, "stall counter after reset");
    expect_reg(RegRingThreshold, 32'h0, '1, "RING_THRESHOLD after reset");
    expect_reg(RegSliceEndPtr, 32'h0, '1, "SLICE_END_PTR after reset");
    expect_reg(RegSliceCount, 32'h0, '1, "SLICE_COUNT after reset");
    expect_reg(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after reset");
    expect_reg(RegIrqEnable, 32'h0, '1, "IRQ_ENABLE after reset");
    end_case("regs_new_regs_reset");
  endtask

  // Reset asserted in the middle of an access, with both queues holding entries
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic slverr;
    begin_case();
    program_valid(1'b1);
    push();
    write_reg(RegIrqEnable, 32'h1F);
    push_done(make_done(2, DoneOk));
    write_reg(RegRingSize, 32'h100, 1'b1);
    write_reg(RegDeblock, 32'h0000_0AA0);
    expect_true(irq && cmd_valid, "traffic first_count reset");
    fork
      u_apb.write(RegPicSize, 32'h0090_00B0, slverr);
      begin
        @(negedge clk);
        rst_n = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    expect_true(!cmd_valid && !irq && !apb_rsp.pready, "quiet in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    read_reg(RegStatus, data);
    expect_true(data == 32'h4, $sformatf("STATUS %h in the first access second_count reset", data));
    expect_true(u_apb.last_waits == 0, "first access second_count reset has no wait states");
    expect_reg(RegPicSize, 32'h0, '1, "write cut by reset left no trace");
    expect_reg(RegDeblock, 32'h0, '1, "registers reset");
    expect_reg(RegDoneInfo, 32'h0, '1, "done queue emptied");
    expect_reg(RegIrqStatus, 32'h0, '1, "interrupts cleared");
    expect_true(!cmd_valid, "command queue emptied");
    end_case("regs_reset_mid_traffic");
  endtask

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
  } reg_value_t;

  // Two reads of every register in turn, each after a random number of noisy idle cycles
  task automatic noisy_reads(bit intra, reg_value_t expected[$], int unsigned passes);
    logic [31:0] data;
    logic slverr;
    int unsigned waits;
    for (int pass = 0; pass < passes; pass++) begin
      foreach (expected[i]) begin
        repeat (2) begin
          repeat ($urandom_range(40)) @(negedge clk);
          if (intra) begin
            u_apb_intra.read(expected[i].addr, data, slverr);
            waits = u_apb_intra.last_waits;
          end else begin
            u_apb.read(expected[i].addr, data, slverr);
            waits = u_apb.last_waits;
          end
          expect_true(!slverr && waits == 0 && data === expected[i].value, $sformatf(
                      "%s read %h under noise: %h pslverr %b, %0d waits, expected %h",
                      intra ? "intra" : "frame", expected[i].addr, data, slverr, waits,
                      expected[i].value));
        end
      end
    end
  endtask

  // Random requests with PSEL low and random PWDATA in reads must not change any register of
  // either build, push, abort, resume, raise an event or clear a flag or counter
  task automatic test_bus_noise();
    reg_value_t frame_values[] = '{
        '{RegIrqEnable, 32'h0000_0054},
        '{RegPicSize, 32'h0120_0160},
        '{RegSrcPitch, 32'h01C0_0180},
        '{RegRcCtrl, 32'h0328_0C01},
        '{RegBitrate, 32'h001E_8480},
        '{RegCpbSize, 32'h0016_E360},
        '{RegFrameRate, 32'h03E9_7530},
        '{RegSliceMax, 32'h0000_05DC},
        '{RegDeblock, 32'h0005_0D20},
        '{RegSrcLumaLo, 32'h1234_5640},
        '{RegSrcLumaHi, 32'h0000_0012},
        '{RegSrcChromaLo, 32'h2345_6780},
        '{RegSrcChromaHi, 32'h0000_0023},
        '{RegReconLo, 32'h3456_7890},
        '{RegReconHi, 32'h0000_0034},
        '{RegRefLo, 32'h4567_89A0},
        '{RegRefHi, 32'h0000_0045},
        '{RegFrameCtrl, 32'h0007_1E01},
        '{RegRingBaseLo, 32'h5678_9AB0},
        '{RegRingBaseHi, 32'h0000_0056},
        '{RegRingSize, 32'h0001_2340},
        '{RegRingRdPtr, 32'h0000_4560},
        '{RegRingThreshold, 32'h0002_0000}
    };
    reg_value_t intra_values[] = '{
        '{RegIrqEnable, 32'h0000_002B},
        '{RegPicSize, 32'h00F0_0140},
        '{RegSrcPitch, 32'h0200_0140},
        '{RegRcCtrl, 32'h052D_0801},
        '{RegBitrate, 32'h002D_C6C0},
        '{RegCpbSize, 32'h001E_8480},
        '{RegFrameRate, 32'h0001_0019},
        '{RegSliceMax, 32'h0000_0A5C},
        '{RegDeblock, 32'h001D_04E1},
        '{RegSrcLumaLo, 32'h6543_2100},
        '{RegSrcLumaHi, 32'h0000_0065},
        '{RegSrcChromaLo, 32'h7654_3200},
        '{RegSrcChromaHi, 32'h0000_0076},
        '{RegReconLo, 32'h8765_4320},
        '{RegReconHi, 32'h0000_0087},
        '{RegRefLo, 32'h9876_5430},
        '{RegRefHi, 32'h0000_0098},
        '{RegFrameCtrl, 32'h000B_1601},
        '{RegRingBaseLo, 32'hA987_6540},
        '{RegRingBaseHi, 32'h0000_00A9},
        '{RegRingSize, 32'h0000_8000},
        '{RegRingRdPtr, 32'h0000_1230}
    };

    // Every other mapped register with its value once the events below have been raised.
    // PERF_MBS counts the 22 by 18 macroblocks of the 352x288 picture.
    reg_value_t frame_status_values[] = '{
        '{RegCtrl, 32'h0},
        '{RegStatus, 32'h0},
        '{RegIrqStatus, 32'h0000_002F},
        '{RegError, 32'h0000_0025},
        '{RegRingWrPtr, 32'h0},
        '{RegDoneBytes, 32'h0},
        '{RegDoneOffset, 32'h0},
        '{RegDoneInfo, 32'h0},
        '{RegPerfCycles, 32'd100},
        '{RegPerfMbs, 32'd396},
        '{RegPerfSrcStall, 32'd37},
        '{RegPerfRingStall, 32'd21},
        '{RegPerfWinStall, 32'd13},
        '{RegSliceEndPtr, 32'h0000_3450},
        '{RegSliceCount, 32'd1}
    };
    reg_value_t intra_status_values[] = '{
        '{RegCtrl, 32'h0},
        '{RegStatus, 32'h0},
        '{RegIrqStatus, 32'h0000_0008},
        '{RegError, 32'h0000_0003},
        '{RegRingWrPtr, 32'h0},
        '{RegDoneBytes, 32'h0},
        '{RegDoneOffset, 32'h0},
        '{RegDoneInfo, 32'h0},
        '{RegPerfCycles, 32'h0},
        '{RegPerfMbs, 32'h0},
        '{RegPerfSrcStall, 32'h0},
        '{RegPerfRingStall, 32'h0},
        '{RegPerfWinStall, 32'h0},
        '{RegSliceEndPtr, 32'h0},
        '{RegSliceCount, 32'h0}
    };
    reg_value_t frame_expected[$];
    reg_value_t intra_expected[$];
    longint unsigned frame_noise;
    longint unsigned intra_noise;
    int unsigned aborts;
    int unsigned resumes;
    int unsigned ring_resets;
    int unsigned irqs;
    int unsigned intra_aborts;
    int unsigned intra_resumes;
    int unsigned intra_irqs;
    int unsigned cycles;
    cmd_t popped;
    done_rec_t record;
    logic [31:0] data;
    begin_case();
    apply_reset();

    // Values of valid IDR commands, taken once by each build
    foreach (frame_values[i]) write_reg(frame_values[i].addr, frame_values[i].value);
    foreach (intra_values[i]) intra_write(intra_values[i].addr, intra_values[i].value);

    // The error response sets IDR_REQUIRED as well, so it comes before the IDR push
    @(negedge clk);
    dma_error = 1'b1;
    @(negedge clk);
    dma_error = 1'b0;
    push();
    pop_cmd(popped);
    intra_write(RegSliceMax, 32'h0);
    intra_write(RegCtrl, 32'(1) << CtrlPush);
    expect_true(intra_cmd_valid, "intra command queued before the noise");
    if (intra_cmd_valid) intra_pop();

    // Frame encoder flags and counts. The picture ends with an underflow and its record is
    // popped again, because every noisy read of DONE_INFO would pop it.
    record = make_done(3, DoneOk, 1'b1);
    push_done(record);
    read_reg(RegDoneInfo, data);
    expect_true(data == done_info(record), $sformatf(
                "DONE_INFO %h before the noise, expected %h", data, done_info(record)));
    pulse_slice_done(32'h0000_3450);
    read_reg(12'h018, data, 1'b1);
    write_reg(RegRingRdPtr, 32'h0001_2340, 1'b1);

    // The refused ring write takes three of the 100 busy cycles
    @(negedge clk);
    busy = 1'b1;
    write_reg(RegRingSize, 32'h0000_8000, 1'b1);
    repeat (97) @(negedge clk);
    busy = 1'b0;

    stall_for(0, 37);
    stall_for(1, 21);
    stall_for(2, 13);

    // Intra flags from a full command queue and an unmapped write
    repeat (4) intra_write(RegCtrl, 32'(1) << CtrlPush);
    intra_write(RegCtrl, 32'(1) << CtrlPush, 1'b1);
    repeat (4) begin
      expect_true(intra_cmd_valid, "intra command of the full queue");
      intra_pop();
    end
    intra_write(12'h018, 32'hFFFF_FFFF, 1'b1);

    // The intra build refuses any slice limit but 0, so a stray push there sets INVALID_CMD.
    // With IDR_REQUIRED now clear in both, a stray abort shows in STATUS.
    intra_write(RegSliceMax, 32'h0000_0A5C);

    foreach (frame_values[i]) frame_expected.push_back(frame_values[i]);
    foreach (frame_status_values[i]) frame_expected.push_back(frame_status_values[i]);
    frame_expected.push_back('{RegId, 32'h4B41_0100});
    foreach (intra_values[i]) intra_expected.push_back(intra_values[i]);
    foreach (intra_status_values[i]) intra_expected.push_back(intra_status_values[i]);
    intra_expected.push_back('{RegId, 32'h4B41_0180});
    intra_expected.push_back('{RegRingThreshold, 32'h0});

    aborts = abort_pulses;
    resumes = resume_pulses;
    ring_resets = ring_reset_pulses;
    irqs = irq_cycles;
    intra_aborts = intra_abort_pulses;
    intra_resumes = intra_resume_pulses;
    intra_irqs = intra_irq_cycles;
    cycles = run_cycles;
    frame_noise = u_apb.noise_cycles;
    intra_noise = u_apb_intra.noise_cycles;
    u_apb.noise = 1'b1;
    u_apb_intra.noise = 1'b1;
    fork
      noisy_reads(1'b0, frame_expected, 3);
      noisy_reads(1'b1, intra_expected, 3);
    join
    repeat (500) @(negedge clk);
    u_apb.noise = 1'b0;
    u_apb_intra.noise = 1'b0;
    frame_noise = u_apb.noise_cycles - frame_noise;
    intra_noise = u_apb_intra.noise_cycles - intra_noise;
    expect_true(frame_noise >= 3000 && intra_noise >= 3000, $sformatf(
                "only %0d and %0d noisy idle cycles", frame_noise, intra_noise));

    // Quiet bus again
    foreach (frame_expected[i]) expect_reg(frame_expected[i].addr, frame_expected[i].value, '1,
                                           "after noise");
    foreach (intra_expected[i]) intra_expect(intra_expected[i].addr, intra_expected[i].value,
                                             "after noise");
    expect_true(!cmd_valid && !intra_cmd_valid, "command queued by noise");
    expect_true(ring.base == 40'h56_5678_9AB0 && ring.size == 32'h0001_2340 &&
                    ring.rd_ptr == 32'h0000_4560, "ring output after noise");
    expect_true(abort_pulses == aborts && resume_pulses == resumes &&
                    intra_abort_pulses == intra_aborts && intra_resume_pulses == intra_resumes,
                "abort or resume under noise");
    expect_true(ring_reset_pulses == ring_resets, "ring reset under noise");

    // DMA_ERROR in the frame encoder and CMD_ERROR in the intra build hold irq_o high, so a
    // stray clear of either drops it
    cycles = run_cycles - cycles;
    expect_true(irq_cycles - irqs == cycles && intra_irq_cycles - intra_irqs == cycles,
                $sformatf("irq_o high in %0d and %0d of %0d cycles under noise",
                          irq_cycles - irqs, intra_irq_cycles - intra_irqs, cycles));

    write_reg(RegIrqEnable, 32'h0);
    intra_write(RegIrqEnable, 32'h0);
    intra_write(RegSliceMax, 32'h0);
    clear_flags();
    foreach (stall_regs[i]) write_reg(stall_regs[i], 32'h0);
    intra_write(RegError, 32'hFFFF_FFFF);
    intra_write(RegIrqStatus, 32'hFFFF_FFFF);
    end_case("regs_bus_noise");
  endtask

  // Sequence
  initial begin
    int unsigned seed = 1;

    // Stimulus seed of its own, so that +verilator+seed changes only the initial values
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    test_first_access();
    test_reset_values();
    test_access();
    test_unmapped();
    test_push_fields();
    test_invalid_cmd();
    test_cpb_check();
    test_cpb_rate();
    test_idr_rules();
    test_queue_full();
    test_push_pop_same_cycle();
    test_done_queue();
    test_irq();
    test_ring();
    test_control();
    test_abort_end();
    test_perf();
    test_perf_mbs();
    test_intra_build();
    test_small_limits();
    test_seq_start();
    test_slice_done();
    test_ring_level();
    test_stall_counters();
    test_intra_new_regs();
    test_strobe_prot();
    test_unaligned();
    test_w1c_bits();
    test_level_meets_threshold_write();
    test_refusal_order();
    test_new_regs_reset();
    test_reset_mid_traffic();
    test_cpb_delay();
    test_bus_noise();
    begin_case();
    expect_true(u_apb_checker.errors == 0 && u_apb.errors == 0 && u_apb_intra.errors == 0,
                "APB protocol");
    end_case("regs_apb_protocol");
    if (failures != 0) $fatal(1, "tb_kul_regs: %0d tests failed", failures);
    $display("tb_kul_regs: end at %0t", $time);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST regs_watchdog FAIL");
    $fatal(1, "tb_kul_regs: watchdog");
  end

endmodule
