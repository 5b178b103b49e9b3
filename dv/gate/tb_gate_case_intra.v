// One intra-only case on the netlist in Icarus, with the plusargs and outputs of the RTL
// testbench (tb.log with its DONE records, stream.264), so that run_case.sh checks it
`timescale 1ns / 1ps
module tb_gate_case_intra;

  localparam integer CommandsAhead = 2;
  localparam integer MaxBytes = 1 << 20;
  localparam integer WatchdogCycles = 2_000_000;

  `include "kul_gate_case.vh"

  // Flattened stream structs: pix_req {tvalid, tdata, tlast, tuser},
  // bs_req {tvalid, tdata, tkeep, tlast, tuser}
  reg pix_valid = 1'b0;
  reg [31:0] pix_data = 32'h0;
  reg pix_last = 1'b0;
  reg pix_user = 1'b0;
  wire [34:0] pix_req = {pix_valid, pix_data, pix_last, pix_user};
  wire pix_ready;

  wire [38:0] bs_req;
  wire bs_valid = bs_req[38];
  wire [31:0] bs_data = bs_req[37:6];
  wire [3:0] bs_keep = bs_req[5:2];
  wire bs_last = bs_req[1];
  reg bs_ready = 1'b0;
  wire irq;

  kul_enc_intra_top u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .pix_req_i(pix_req),
      .pix_rsp_o(pix_ready),
      .bs_req_o (bs_req),
      .bs_rsp_i (bs_ready),
      .irq_o    (irq)
  );

  integer input_fd = 0;

  task automatic fail(input [8*200-1:0] message);
    begin
      errors = errors + 1;
      $display("tb_gate_case_intra: ERROR %0s", message);
      if (log_fd != 0) $fdisplay(log_fd, "ERROR %0s", message);
    end
  endtask

  // Stimulus timing keys of the RTL testbench, which do not change the stream and are not
  // followed here
  task take_case_key(input [8*1024-1:0] line, input [8*64-1:0] key, input integer value,
                     output known);
    begin
      known = key == "build" || key == "source" || key == "row_cycles" || key == "pix_gap" ||
          key == "bs_ready";
    end
  endtask

  task check_case(output ok);
    begin
      ok = width >= 32 && height >= 16 && frames >= 1 && width % 4 == 0 && height % 2 == 0;
      if (!ok) fail("case has no valid picture size or frame count");
    end
  endtask

  // Sequence and picture registers, as the RTL testbench writes them with rate control off
  task push_picture(input integer pic);
    integer pitch;
    begin
      pitch = (width + 63) / 64 * 64;
      write_reg(RegPicSize, {4'h0, height[11:0], 3'h0, width[12:0]});
      write_reg(RegSrcPitch, {pitch[15:0], pitch[15:0]});
      write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b0});
      write_reg(RegBitrate, 32'd1000000);
      write_reg(RegCpbSize, 32'd1000000);
      write_reg(RegFrameRate, {16'd1, 16'd30});
      write_reg(RegSliceMax, 32'h0);
      write_reg(RegDeblock, 32'h0);
      write_reg(RegFrameCtrl, {12'h0, pic[3:0], 2'b00, qp[5:0], 7'h0, 1'b1});
      write_reg(RegCtrl, 32'h1);
    end
  endtask

  // Pixels: luma lines with a chroma line after every second one, a picture only after
  // its command
  integer pushed = 0;
  integer feeding = 1;
  integer pic;
  integer index;
  integer x;
  integer i;
  integer offset;

  initial begin
    wait (pushed > 0);
    for (pic = 0; pic < frames; pic = pic + 1) begin
      wait (pushed > pic);
      for (index = 0; index < height * 3 / 2; index = index + 1) begin
        if (index % 3 == 2) offset = width * height + (index / 3) * width;
        else offset = (index - index / 3) * width;
        if ($fseek(input_fd, pic * width * height * 3 / 2 + offset, 0) != 0) begin
          fail("cannot seek in the input");
        end
        for (x = 0; x < width / 4; x = x + 1) begin
          @(negedge clk);
          for (i = 0; i < 4; i = i + 1) pix_data[8*i+:8] = $fgetc(input_fd);
          pix_user  = index == 0 && x == 0;
          pix_last  = x == width / 4 - 1;
          pix_valid = 1'b1;
          #1;
          while (pix_ready !== 1'b1) begin
            if (pix_ready !== 1'b0) fail("pixel TREADY unknown");
            @(negedge clk);
            #1;
          end
          @(posedge clk);
          @(negedge clk);
          pix_valid = 1'b0;
        end
      end
    end
    feeding = 0;
  end

  // Bitstream sink, ready in three of four cycles, bytes kept in arrival order
  reg [7:0] received[0:MaxBytes-1];
  integer received_count = 0;
  integer taken = 0;
  integer lane;

  always @(negedge clk) begin
    bs_ready = rst_n && (cycle % 4 != 3);
    #1;
    if (rst_n) begin
      if (bs_valid !== 1'b0 && bs_valid !== 1'b1) fail("bitstream TVALID unknown");
      if (bs_valid === 1'b1 && (^bs_keep === 1'bx || bs_last === 1'bx)) begin
        fail("bitstream TKEEP or TLAST unknown");
      end
      if (bs_valid === 1'b1 && bs_ready) begin
        for (lane = 0; lane < 4; lane = lane + 1) begin
          if (bs_keep[lane]) begin
            if (^bs_data[8*lane+:8] === 1'bx) fail("bitstream byte unknown");
            received[received_count] = bs_data[8*lane+:8];
            received_count = received_count + 1;
          end
        end
      end
    end
  end

  // Done records
  integer accounted = 0;
  integer bytes;
  integer k;

  task collect_done(output any);
    reg [31:0] info;
    begin
      any = 1'b0;
      read_reg(RegStatus);
      if (read_data[10:8] != 0) begin
        any = 1'b1;
        read_reg(RegDoneBytes);
        bytes = read_data;
        read_reg(RegDoneInfo);
        info = read_data;
        if (!info[31]) fail("DONE_INFO not valid while DONE_COUNT is nonzero");
        $fdisplay(log_fd, "DONE pic %0d status %0d bytes %0d avg_qp %0d", accounted, info[1:0],
                  bytes, info[13:8]);
        $display("tb_gate_case_intra: picture %0d, status %0d, %0d bytes at cycle %0d", accounted,
                 info[1:0], bytes, cycle);
        if (info[1:0] != 0) fail("picture ended with a nonzero status");
        if (taken + bytes > received_count) fail("record has more bytes than were received");
        for (k = 0; k < bytes && taken < received_count; k = k + 1) begin
          $fwrite(stream_fd, "%c", received[taken]);
          taken = taken + 1;
        end
        accounted = accounted + 1;
      end
    end
  endtask

  // Main sequence
  reg ok;
  reg any;
  reg got;

  initial begin
    // A falling edge of the reset, which starts the asynchronous reset of every flop
    #2 rst_n = 1'b0;

    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("input=%s", input_path)) input_path = "";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    log_fd = $fopen({out_dir, "/tb.log"}, "w");
    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    input_fd = $fopen(input_path, "rb");
    if (log_fd == 0 || stream_fd == 0 || input_fd == 0) begin
      $display("tb_gate_case_intra: ERROR cannot open the case files");
      $finish;
    end
    read_case(ok);
    if (ok) check_case(ok);
    $fdisplay(log_fd, "case %0s, %0dx%0d, %0d pictures, netlist", case_path, width, height, frames);

    // Reset from the unknown state, then the first access in the first cycle after reset
    if (ok) begin
      repeat (5) @(posedge clk);
      #1 rst_n = 1'b1;
      repeat (2) @(posedge clk);
      read_reg(RegId);
      if (read_data !== 32'h4B41_0180) fail("ID register");
      read_reg(RegStatus);
      if (read_data !== 32'h4) fail("STATUS after reset");
      write_reg(RegIrqEnable, 32'h1F);
    end

    while (ok && accounted < frames && cycle < WatchdogCycles) begin
      any = 1'b0;
      if (pushed < frames && pushed - accounted < CommandsAhead) begin
        push_picture(pushed);
        pushed = pushed + 1;
        any = 1'b1;
      end
      collect_done(got);
      if (!got && !any) repeat (64) @(posedge clk);
    end
    if (accounted < frames) begin
      fail("watchdog before the last record");
      read_reg(RegStatus);
      $fdisplay(log_fd, "at the watchdog: %0d pictures pushed, %0d bytes received, STATUS %h",
                pushed, received_count, read_data);
    end

    // Final state
    repeat (20) @(posedge clk);
    read_reg(RegIrqStatus);
    if (read_data[0] !== 1'b1 || read_data[3:1] !== 3'b000) fail("IRQ_STATUS at the end");
    read_reg(RegError);
    if (read_data !== 32'h0) fail("ERROR at the end");
    read_reg(RegStatus);
    if (read_data[1:0] !== 2'b00 || read_data[10:4] !== 7'h0) fail("STATUS at the end");
    if (irq !== 1'b1) fail("irq_o not high at the end");
    if (taken != received_count) fail("bitstream bytes after the last record");
    if (feeding) fail("pixels not all taken");
    $fdisplay(log_fd, "stream bytes %0d, cycles %0d", taken, cycle);
    $fdisplay(log_fd, "TB %0s %0d errors", errors == 0 ? "PASS" : "FAIL", errors);
    $fclose(log_fd);
    $fclose(stream_fd);
    $display("tb_gate_case_intra: %0s, %0d errors, %0d cycles", errors == 0 ? "PASS" : "FAIL",
             errors, cycle);
    $finish;
  end

endmodule
