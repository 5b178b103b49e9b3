// One frame encoder case on the netlist in Icarus, with the plusargs and outputs of the RTL
// testbench (tb.log with its picture records, stream.264, recon.yuv), so that run_case.sh
// checks it
`timescale 1ns / 1ps
module tb_gate_case_enc;

  localparam integer MaxFrames = 16;
  localparam integer MaxWidth = 64;
  localparam integer MaxBytes = 1 << 20;
  localparam integer MemWords = 1 << 16;
  localparam integer ReconBuffers = 3;

  // Memory map of the RTL testbench
  localparam [63:0] SrcBase = 64'h12_0000_0000;
  localparam [63:0] SrcFrameStride = 64'h0200_0000;
  localparam [63:0] SrcChromaOffset = 64'h0100_0000;
  localparam [63:0] ReconBase = 64'h34_0000_0000;
  localparam [63:0] ReconStride = 64'h0100_0000;
  localparam [63:0] RingBase = 64'h56_0000_0000;

  `include "kul_gate_case.vh"

  // Flattened AXI structs: axi_req {aw, aw_valid, w, w_valid, b_ready, ar, ar_valid,
  // r_ready} with aw and ar {id, addr, len, size, burst, lock, cache, prot, qos} and w {data,
  // strb, last}, axi_rsp {aw_ready, w_ready, b_valid, b {id, resp}, ar_ready, r_valid, r {id,
  // data, resp, last}}
  wire [287:0] axi_req;
  wire [3:0] aw_id = axi_req[287:284];
  wire [39:0] aw_addr = axi_req[283:244];
  wire [7:0] aw_len = axi_req[243:236];
  wire [2:0] aw_size = axi_req[235:233];
  wire [1:0] aw_burst = axi_req[232:231];
  wire [11:0] aw_attributes = axi_req[230:219];
  wire aw_valid = axi_req[218];
  wire [127:0] w_data = axi_req[217:90];
  wire [15:0] w_strb = axi_req[89:74];
  wire w_last = axi_req[73];
  wire w_valid = axi_req[72];
  wire b_ready = axi_req[71];
  wire [3:0] ar_id = axi_req[70:67];
  wire [39:0] ar_addr = axi_req[66:27];
  wire [7:0] ar_len = axi_req[26:19];
  wire [2:0] ar_size = axi_req[18:16];
  wire [1:0] ar_burst = axi_req[15:14];
  wire [11:0] ar_attributes = axi_req[13:2];
  wire ar_valid = axi_req[1];
  wire r_ready = axi_req[0];

  reg aw_ready = 1'b0;
  reg w_ready = 1'b0;
  reg b_valid = 1'b0;
  reg [3:0] b_id = 4'h0;
  reg [1:0] b_resp = 2'b00;
  reg ar_ready = 1'b0;
  reg r_valid = 1'b0;
  reg [3:0] r_id = 4'h0;
  reg [127:0] r_data = 128'h0;
  reg [1:0] r_resp = 2'b00;
  reg r_last = 1'b0;
  wire [145:0] axi_rsp = {
    aw_ready, w_ready, b_valid, b_id, b_resp, ar_ready, r_valid, r_id, r_data, r_resp, r_last
  };

  reg [11:0] src_rows = 12'h0;
  reg [3:0] src_tag = 4'h0;
  wire irq;

  // The RTL at the reduced configuration of the netlist, or at its own
`ifdef KUL_SMALL_CFG
  kul_enc_top #(
      .Cfg(kul_pkg::EncSmallCfg)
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
`else
  kul_enc_top u_dut (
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
`endif

  integer recon_fd = 0;

  // An unknown output of the netlist fails every cycle, so only the first errors are
  // printed, and the run stops once they are all there rather than wait for the watchdog
  localparam integer MaxErrors = 50;
  reg give_up = 1'b0;

  task automatic fail(input [8*200-1:0] message);
    begin
      errors = errors + 1;
      if (errors <= MaxErrors) begin
        $display("tb_gate_case_enc: ERROR %0s at cycle %0d", message, cycle);
        if (log_fd != 0) $fdisplay(log_fd, "ERROR %0s", message);
      end
      if (errors == MaxErrors) give_up = 1'b1;
    end
  endtask

  // Case keys beyond the picture settings
  integer idr_period = 0;
  integer ring_size = 65536;

  task take_case_key(input [8*1024-1:0] line, input [8*64-1:0] key, input integer value,
                     output known);
    integer count;
    reg [8*64-1:0] name;
    reg [8*64-1:0] word;
    begin
      known = 1'b1;
      if (key == "idr_period") idr_period = value;
      else if (key == "ring_size") ring_size = value;
      else if (key == "build") begin
        word  = "";
        count = $sscanf(line, "%s %s", name, word);
        fail({"case of another build: ", word});
      end else known = key == "source";
    end
  endtask

  task check_case(output ok);
    begin
      ok = width >= 16 && width <= MaxWidth && height >= 16 && width % 2 == 0 && height % 2 == 0 &&
          frames >= 1 && frames <= MaxFrames && ring_size >= 4096 && ring_size % 16 == 0;
      if (!ok) fail("case has no valid picture size, frame count or ring size");
    end
  endtask

  // Sizes and the layout of the backing store: every source picture (luma, then chroma),
  // the reconstruction buffers and the ring, each a run of 16-byte words
  integer width_mbs;
  integer height_mbs;
  integer num_mbs;
  integer luma_pitch;
  integer chroma_pitch;
  integer luma_words;
  integer chroma_words;
  integer picture_words;
  integer recon_words;
  integer recon_first;
  integer ring_first;
  integer ring_words;

  reg [127:0] mem[0:MemWords-1];

  task set_layout(output ok);
    begin
      width_mbs = (width + 15) / 16;
      height_mbs = (height + 15) / 16;
      num_mbs = width_mbs * height_mbs;
      luma_pitch = (width + 63) / 64 * 64 + 64;
      chroma_pitch = luma_pitch + 64;
      luma_words = luma_pitch * height / 16;
      chroma_words = chroma_pitch * height / 32;
      picture_words = luma_words + chroma_words;
      recon_words = 24 * num_mbs;
      recon_first = frames * picture_words;
      ring_first = recon_first + ReconBuffers * recon_words;
      ring_words = ring_size / 16;
      ok = ring_first + ring_words <= MemWords;
      if (!ok) fail("case does not fit in the memory of the netlist testbench");
    end
  endtask

  function [63:0] src_luma_base(input integer pic);
    src_luma_base = SrcBase + pic * SrcFrameStride;
  endfunction

  function [63:0] src_chroma_base(input integer pic);
    src_chroma_base = SrcBase + pic * SrcFrameStride + SrcChromaOffset;
  endfunction

  function [63:0] recon_base(input integer pic);
    recon_base = ReconBase + (pic % ReconBuffers) * ReconStride;
  endfunction

  // Word of the backing store that holds an address, -1 outside every region
  function automatic integer word_of(input [63:0] addr);
    integer p;
    reg [63:0] base;
    begin
      word_of = -1;
      for (p = 0; p < frames; p = p + 1) begin
        base = src_luma_base(p);
        if (addr >= base && addr < base + luma_words * 16) begin
          word_of = p * picture_words + (addr - base) / 16;
        end
        base = src_chroma_base(p);
        if (addr >= base && addr < base + chroma_words * 16) begin
          word_of = p * picture_words + luma_words + (addr - base) / 16;
        end
      end
      for (p = 0; p < ReconBuffers; p = p + 1) begin
        base = recon_base(p);
        if (addr >= base && addr < base + recon_words * 16) begin
          word_of = recon_first + p * recon_words + (addr - base) / 16;
        end
      end
      if (addr >= RingBase && addr < RingBase + ring_size) begin
        word_of = ring_first + (addr - RingBase) / 16;
      end
    end
  endfunction

  // Reads come from the sources and the buffers, writes go to the buffers and the ring
  function automatic burst_allowed(input [63:0] addr, input [2:0] size, input integer beats,
                                   input write);
    reg [63:0] last_byte;
    integer first;
    integer last;
    begin
      last_byte = ((addr >> size) << size) + (beats << size) - 1;
      first = word_of(addr);
      last = word_of(last_byte);
      burst_allowed = first >= 0 && last - first == (last_byte >> 4) - (addr >> 4) &&
          (write ? first >= recon_first : first < ring_first);
    end
  endfunction

  function automatic [7:0] byte_at(input [63:0] addr);
    integer word;
    reg [127:0] data;
    begin
      word = word_of(addr);
      data = word >= 0 ? mem[word] : 128'h0;
      byte_at = data[8*(addr%16)+:8];
    end
  endfunction

  task write_byte(input [63:0] addr, input [7:0] value);
    integer word;
    reg [127:0] data;
    begin
      word = word_of(addr);
      if (word < 0) begin
        fail("source byte outside the memory map");
      end else begin
        data = mem[word];
        data[8*(addr%16)+:8] = value;
        mem[word] = data;
      end
    end
  endtask

  // Source pictures into memory at their pitches, unwritten memory at 0 as in the RTL
  // testbench's memory model
  task load_sources(output ok);
    integer fd;
    integer pic;
    integer row;
    integer x;
    integer value;
    reg [63:0] frame_offset;
    begin
      ok = 1'b1;
      for (x = 0; x < MemWords; x = x + 1) mem[x] = 128'h0;
      fd = $fopen(input_path, "rb");
      if (fd == 0) begin
        fail("cannot read the input");
        ok = 1'b0;
      end
      for (pic = 0; pic < frames && ok; pic = pic + 1) begin
        frame_offset = pic * width * height * 3 / 2;
        if ($fseek(fd, frame_offset, 0) != 0) ok = 1'b0;
        for (row = 0; row < height * 3 / 2 && ok; row = row + 1) begin
          for (x = 0; x < width && ok; x = x + 1) begin
            value = $fgetc(fd);
            if (value < 0) ok = 1'b0;
            else if (row < height) write_byte(src_luma_base(pic) + row * luma_pitch + x, value);
            else write_byte(src_chroma_base(pic) + (row - height) * chroma_pitch + x, value);
          end
        end
      end
      if (fd != 0) $fclose(fd);
      if (!ok) fail("input ends before the last picture");
    end
  endtask

  // Random timing of the memory, reproducible from +seed
  reg [31:0] random_state = 32'h2545_F491;

  task next_random(output [31:0] value);
    begin
      random_state = random_state ^ (random_state << 13);
      random_state = random_state ^ (random_state >> 17);
      random_state = random_state ^ (random_state << 5);
      value = random_state;
    end
  endtask

  // AXI4 memory: bursts answered in order of their addresses, reads after 4 to 35 cycles,
  // write responses after 2 to 17, ready in three of four cycles and a gap in one of eight
  // response cycles
  localparam integer MaxReads = 64;
  localparam integer MaxWrites = 32;
  localparam integer MaxWriteBeats = 256;

  reg [63:0] read_addr[0:MaxReads-1];
  reg [7:0] read_len[0:MaxReads-1];
  reg [2:0] read_size[0:MaxReads-1];
  reg [3:0] read_id[0:MaxReads-1];
  integer read_due[0:MaxReads-1];
  integer read_head = 0;
  integer read_count = 0;
  integer read_beat = 0;

  reg [63:0] aw_queue_addr[0:MaxWrites-1];
  reg [7:0] aw_queue_len[0:MaxWrites-1];
  reg [2:0] aw_queue_size[0:MaxWrites-1];
  reg [3:0] aw_queue_id[0:MaxWrites-1];
  integer aw_head = 0;
  integer aw_count = 0;

  reg [127:0] w_queue_data[0:MaxWriteBeats-1];
  reg [15:0] w_queue_strb[0:MaxWriteBeats-1];
  reg w_queue_last[0:MaxWriteBeats-1];
  integer w_head = 0;
  integer w_count = 0;
  integer write_beat = 0;

  reg [3:0] b_queue_id[0:MaxWrites-1];
  integer b_queue_due[0:MaxWrites-1];
  integer b_head = 0;
  integer b_count = 0;

  integer read_bursts = 0;
  integer write_bursts = 0;

  // Attribute fields {lock, cache, prot, qos} the specification gives for every request
  localparam [11:0] AxiAttributes = {1'b0, 4'b0011, 3'b000, 4'b0000};

  function automatic [63:0] beat_addr(input [63:0] addr, input [2:0] size, input integer beat);
    begin
      beat_addr = beat == 0 ? addr : ((addr >> size) << size) + (beat << size);
    end
  endfunction

  task write_beat_to_memory(input [63:0] addr, input [2:0] size, input integer beat,
                            input [127:0] data, input [15:0] strb);
    reg [63:0] at;
    integer word;
    integer lane;
    integer lane_low;
    integer lane_high;
    reg [127:0] merged;
    begin
      at = beat_addr(addr, size, beat);
      word = word_of(at);
      lane_low = at % 16;
      lane_high = (((at >> size) << size) % 16) + (1 << size);
      if (word >= 0) begin
        merged = mem[word];
        for (lane = 0; lane < 16; lane = lane + 1) begin
          if (strb[lane] && lane >= lane_low && lane < lane_high) begin
            merged[8*lane+:8] = data[8*lane+:8];
          end
        end
        mem[word] = merged;
      end
    end
  endtask

  reg out_of_reset = 1'b0;
  reg [31:0] random_value;
  reg [8*200-1:0] axi_text;
  reg [63:0] held_ar = 64'h0;
  reg [63:0] held_aw = 64'h0;
  integer slot;
  reg read_taken = 1'b0;
  reg response_taken = 1'b0;
  reg request_accepted;

  // An AR or AW request at the next rising edge. A burst outside the map is still taken and
  // answered (reads with zeros), so that the run goes on to its end.
  task check_address(input write, input valid, input ready, input [3:0] id, input [39:0] addr,
                     input [7:0] len, input [2:0] size, input [1:0] burst, input [11:0] attributes,
                     output accepted);
    begin
      accepted = 1'b0;
      if (valid === 1'b1 && ^{id, addr, len, size, burst} === 1'bx) begin
        fail(write ? "AXI write address unknown" : "AXI read address unknown");
      end else if (valid === 1'b1 && ready) begin
        accepted = 1'b1;
        if (burst != 2'b01 || attributes != AxiAttributes || size > 3'd4) begin
          $sformat(axi_text, "%0s burst at %h with burst type %0d, attributes %h, size %0d",
                   write ? "write" : "read", addr, burst, attributes, size);
          fail(axi_text);
        end
        if (!burst_allowed(addr, size, len + 1, write)) begin
          $sformat(axi_text, "%0s of %0d beats at %h outside the %0s", write ? "write" : "read",
                   len + 1, addr, write ? "ring and reconstruction" : "source and reference");
          fail(axi_text);
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      read_head = 0;
      read_count = 0;
      read_beat = 0;
      aw_head = 0;
      aw_count = 0;
      w_head = 0;
      w_count = 0;
      write_beat = 0;
      b_head = 0;
      b_count = 0;
      aw_ready = 1'b0;
      w_ready = 1'b0;
      ar_ready = 1'b0;
      r_valid = 1'b0;
      r_last = 1'b0;
      b_valid = 1'b0;
      read_taken = 1'b0;
      response_taken = 1'b0;
    end else if (out_of_reset) begin
      // A beat or response taken at the last rising edge leaves the port only now, because
      // the port must hold until that edge
      if (read_taken) r_valid = 1'b0;
      if (response_taken) b_valid = 1'b0;

      // Read data, a beat held until it is taken
      if (!r_valid && read_count > 0 && read_due[read_head] <= cycle) begin
        next_random(random_value);
        if (random_value[2:0] != 3'd0) begin
          r_valid = 1'b1;
          r_id = read_id[read_head];
          slot = word_of(beat_addr(read_addr[read_head], read_size[read_head], read_beat));
          r_data = slot >= 0 ? mem[slot] : 128'h0;
          r_resp = 2'b00;
          r_last = read_beat == read_len[read_head];
        end
      end

      // Write response
      if (!b_valid && b_count > 0 && b_queue_due[b_head] <= cycle) begin
        next_random(random_value);
        if (random_value[2:0] != 3'd0) begin
          b_valid = 1'b1;
          b_id = b_queue_id[b_head];
          b_resp = 2'b00;
        end
      end

      next_random(random_value);
      ar_ready = read_count < MaxReads && random_value[1:0] != 2'd0;
      aw_ready = aw_count + b_count < MaxWrites && random_value[3:2] != 2'd0;
      w_ready  = w_count < MaxWriteBeats && random_value[5:4] != 2'd0;

      // Handshakes of the next rising edge
      #1;
      if (^{ar_valid, aw_valid, w_valid, r_ready, b_ready} === 1'bx) begin
        fail("AXI valid or ready unknown");
      end

      check_address(1'b0, ar_valid, ar_ready, ar_id, ar_addr, ar_len, ar_size, ar_burst,
                    ar_attributes, request_accepted);
      if (request_accepted) begin
        slot = (read_head + read_count) % MaxReads;
        read_addr[slot] = ar_addr;
        read_len[slot] = ar_len;
        read_size[slot] = ar_size;
        read_id[slot] = ar_id;
        next_random(random_value);
        read_due[slot] = cycle + 5 + random_value[4:0];
        read_count = read_count + 1;
        read_bursts = read_bursts + 1;
      end

      check_address(1'b1, aw_valid, aw_ready, aw_id, aw_addr, aw_len, aw_size, aw_burst,
                    aw_attributes, request_accepted);
      if (request_accepted) begin
        slot = (aw_head + aw_count) % MaxWrites;
        aw_queue_addr[slot] = aw_addr;
        aw_queue_len[slot] = aw_len;
        aw_queue_size[slot] = aw_size;
        aw_queue_id[slot] = aw_id;
        aw_count = aw_count + 1;
        write_bursts = write_bursts + 1;
      end

      if (w_valid === 1'b1 && w_ready) begin
        if (^{w_strb, w_last} === 1'bx) fail("AXI write strobes or WLAST unknown");
        slot = (w_head + w_count) % MaxWriteBeats;
        w_queue_data[slot] = w_data;
        w_queue_strb[slot] = w_strb;
        w_queue_last[slot] = w_last;
        w_count = w_count + 1;
      end

      read_taken = r_valid && r_ready === 1'b1;
      if (read_taken) begin
        if (r_last) begin
          read_head  = (read_head + 1) % MaxReads;
          read_count = read_count - 1;
          read_beat  = 0;
        end else begin
          read_beat = read_beat + 1;
        end
      end

      response_taken = b_valid && b_ready === 1'b1;
      if (response_taken) begin
        b_head  = (b_head + 1) % MaxWrites;
        b_count = b_count - 1;
      end

      // Write data into memory once its address is known. An unknown data byte is kept,
      // so that it shows in the ring or the reconstruction.
      while (aw_count > 0 && w_count > 0) begin
        write_beat_to_memory(aw_queue_addr[aw_head], aw_queue_size[aw_head], write_beat,
                             w_queue_data[w_head], w_queue_strb[w_head]);
        if (w_queue_last[w_head] != (write_beat == aw_queue_len[aw_head])) begin
          $sformat(axi_text, "WLAST %0d on beat %0d of a %0d-beat burst", w_queue_last[w_head],
                   write_beat, aw_queue_len[aw_head] + 1);
          fail(axi_text);
        end
        w_head  = (w_head + 1) % MaxWriteBeats;
        w_count = w_count - 1;
        if (write_beat == aw_queue_len[aw_head]) begin
          slot = (b_head + b_count) % MaxWrites;
          b_queue_id[slot] = aw_queue_id[aw_head];
          next_random(random_value);
          b_queue_due[slot] = cycle + 3 + random_value[3:0];
          b_count = b_count + 1;
          aw_head = (aw_head + 1) % MaxWrites;
          aw_count = aw_count - 1;
          write_beat = 0;
        end else begin
          write_beat = write_beat + 1;
        end
      end

      // Address and data held while they wait for ready
      if (held_ar[63] && !(ar_valid === 1'b1 && held_ar[39:0] == ar_addr)) begin
        fail("AXI read address dropped or changed before ARREADY");
      end
      if (held_aw[63] && !(aw_valid === 1'b1 && held_aw[39:0] == aw_addr)) begin
        fail("AXI write address dropped or changed before AWREADY");
      end
      held_ar = {ar_valid === 1'b1 && !ar_ready, 23'h0, ar_addr};
      held_aw = {aw_valid === 1'b1 && !aw_ready, 23'h0, aw_addr};
    end
  end

  task write_address(input [11:0] low_reg, input [11:0] high_reg, input [63:0] addr);
    begin
      write_reg(low_reg, addr[31:0]);
      write_reg(high_reg, {24'h0, addr[39:32]});
    end
  endtask

  function is_idr(input integer pic);
    is_idr = pic == 0 || (idr_period > 0 && pic % idr_period == 0);
  endfunction

  // Sequence, picture and push, as the RTL testbench writes them with rate control off
  integer pushed = 0;
  integer collected = 0;
  integer push_cycle[0:MaxFrames-1];
  integer done_cycle[0:MaxFrames-1];

  task push_picture(input integer pic);
    begin
      write_reg(RegPicSize, {4'h0, height[11:0], 3'h0, width[12:0]});
      write_reg(RegSrcPitch, {chroma_pitch[15:0], luma_pitch[15:0]});
      write_reg(RegRcCtrl, {4'h0, 4'd4, 2'h0, 6'd51, 2'h0, 6'd0, 7'h0, 1'b0});
      write_reg(RegBitrate, 32'd1000000);
      write_reg(RegCpbSize, 32'd1000000);
      write_reg(RegFrameRate, {16'd1, 16'd30});
      write_reg(RegSliceMax, 32'h0);
      write_reg(RegDeblock, 32'h0);
      write_address(RegSrcLumaLo, RegSrcLumaHi, src_luma_base(pic));
      write_address(RegSrcChromaLo, RegSrcChromaHi, src_chroma_base(pic));
      write_address(RegReconLo, RegReconHi, recon_base(pic));
      write_address(RegRefLo, RegRefHi, recon_base(pic + ReconBuffers - 1));
      write_reg(RegFrameCtrl, {12'h0, pic[3:0], 2'b00, qp[5:0], 7'h0, is_idr(pic)});
      write_reg(RegCtrl, 32'h1);
      push_cycle[pic] = cycle;

      // Every row of the picture is in memory from its push on
      @(negedge clk);
      src_tag  = pic[3:0];
      src_rows = height[11:0];
    end
  endtask

  // Bitstream ring, read through the testbench's own memory as software would read it
  reg [7:0] ring_bytes[0:MaxBytes-1];
  integer ring_read = 0;
  integer ring_taken = 0;
  integer ring_kept = 0;
  integer stream_bytes = 0;
  integer record_bytes = 0;
  reg [31:0] write_ptr;

  task drain_ring;
    begin
      read_reg(RegRingWrPtr);
      write_ptr = read_data;
      if (^write_ptr === 1'bx || write_ptr >= ring_size) begin
        $sformat(text, "RING_WR_PTR %0d outside the ring", write_ptr);
        fail(text);
      end else if (write_ptr != ring_read) begin
        while (ring_read != write_ptr) begin
          if (ring_kept == MaxBytes) begin
            fail("more ring bytes than the testbench keeps");
            ring_read = write_ptr;
          end else begin
            ring_bytes[ring_kept] = byte_at(RingBase + ring_read);
            ring_kept = ring_kept + 1;
            ring_read = (ring_read + 1) % ring_size;
            stream_bytes = stream_bytes + 1;
          end
        end
        write_reg(RegRingRdPtr, write_ptr);
      end
    end
  endtask

  // Reconstruction, from macroblock columns into planar 4:2:0
  task dump_recon(input integer pic);
    reg [63:0] base;
    reg [63:0] chroma;
    reg [7:0] value;
    integer x;
    integer y;
    integer component;
    begin
      base   = recon_base(pic);
      chroma = base + 256 * num_mbs;
      for (y = 0; y < 16 * height_mbs; y = y + 1) begin
        for (x = 0; x < 16 * width_mbs; x = x + 1) begin
          value = byte_at(base + (x / 16) * 256 * height_mbs + 16 * y + x % 16);
          if (^value === 1'bx) fail("reconstruction byte unknown");
          $fwrite(recon_fd, "%c", value);
        end
      end
      for (component = 0; component < 2; component = component + 1) begin
        for (y = 0; y < 8 * height_mbs; y = y + 1) begin
          for (x = 0; x < 8 * width_mbs; x = x + 1) begin
            value = byte_at(chroma + (x / 8) * 128 * height_mbs + 16 * y + 2 * (x % 8) + component);
            if (^value === 1'bx) fail("reconstruction byte unknown");
            $fwrite(recon_fd, "%c", value);
          end
        end
      end
    end
  endtask

  // Progress in the simulator's output, which times the cycles of a long netlist run
  always @(negedge clk) begin
    if (cycle % 10000 == 0 && cycle > 0) begin
      $display("tb_gate_case_enc: cycle %0d, %0d of %0d pictures done", cycle, collected, frames);
      $fflush;
    end
  end

  // Done records
  reg [31:0] done_status;
  reg [31:0] done_bytes;
  reg [31:0] done_offset;
  reg [31:0] done_info;
  integer expected_offset = 0;
  integer progress_cycle = 0;
  integer picture_cycles;
  integer seen;
  integer p_cycles = 0;
  integer p_pictures = 0;
  integer k;

  task collect_done(output any);
    begin
      any = 1'b0;
      read_reg(RegStatus);
      done_status = read_data;
      seen = cycle;
      if (done_status[10:8] != 0) begin
        any = 1'b1;
        drain_ring;
        read_reg(RegDoneBytes);
        done_bytes = read_data;
        read_reg(RegDoneOffset);
        done_offset = read_data;
        read_reg(RegDoneInfo);
        done_info = read_data;
        if (!done_info[31]) begin
          fail("DONE_INFO not valid while DONE_COUNT is nonzero");
        end else begin
          done_cycle[collected] = seen;
          progress_cycle = cycle;
          picture_cycles = seen - push_cycle[collected];
          if (collected > 0 && done_cycle[collected-1] > push_cycle[collected]) begin
            picture_cycles = seen - done_cycle[collected-1];
          end
          if (done_info[1:0] != 2'd0) begin
            $sformat(text, "picture %0d ended with status %0d", collected, done_info[1:0]);
            fail(text);
          end
          if (done_offset != expected_offset) begin
            $sformat(text, "picture %0d at ring offset %0d, expected %0d", collected, done_offset,
                     expected_offset);
            fail(text);
          end
          expected_offset = (expected_offset + done_bytes) % ring_size;
          record_bytes = record_bytes + done_bytes;
          if (done_bytes > ring_kept - ring_taken) begin
            $sformat(text, "picture %0d has %0d bytes, only %0d read from the ring", collected,
                     done_bytes, ring_kept - ring_taken);
            fail(text);
          end
          for (k = 0; k < done_bytes && ring_taken < ring_kept; k = k + 1) begin
            if (^ring_bytes[ring_taken] === 1'bx) fail("bitstream byte unknown");
            $fwrite(stream_fd, "%c", ring_bytes[ring_taken]);
            ring_taken = ring_taken + 1;
          end
          if (done_info[2]) $fdisplay(log_fd, "CPB underflow reported for picture %0d", collected);
          $fdisplay(
              log_fd,
              "pic %0d %0s status %0d bytes %0d offset %0d avg_qp %0d cycles %0d cycles_per_mb %0.1f",
              collected, is_idr(collected) ? "I" : "P", done_info[1:0], done_bytes, done_offset,
              done_info[13:8], picture_cycles, picture_cycles * 1.0 / num_mbs);
          $display("tb_gate_case_enc: picture %0d (%0s) %0d bytes, %0.1f cycles per macroblock",
                   collected, is_idr(collected) ? "I" : "P", done_bytes,
                   picture_cycles * 1.0 / num_mbs);
          if (!is_idr(collected)) begin
            p_cycles   = p_cycles + picture_cycles;
            p_pictures = p_pictures + 1;
          end
          dump_recon(collected);
          collected = collected + 1;
        end
      end
    end
  endtask

  // Main sequence
  integer watchdog_cycles;
  integer progress_limit;
  integer seed = 1;
  reg ok;
  reg any;
  reg got;

  initial begin
    // A falling edge of the reset, which starts the asynchronous reset of every flop
    #2 rst_n = 1'b0;

    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("input=%s", input_path)) input_path = "";
    if (!$value$plusargs("outdir=%s", out_dir)) out_dir = ".";
    if ($value$plusargs("seed=%d", seed)) random_state = random_state ^ (seed * 32'h85EB_CA6B);
    if (random_state == 0) random_state = 1;
    log_fd = $fopen({out_dir, "/tb.log"}, "w");
    stream_fd = $fopen({out_dir, "/stream.264"}, "wb");
    recon_fd = $fopen({out_dir, "/recon.yuv"}, "wb");
    if (log_fd == 0 || stream_fd == 0 || recon_fd == 0) begin
      $display("tb_gate_case_enc: ERROR cannot write into the output folder");
      $finish;
    end
    read_case(ok);
    if (ok) check_case(ok);
    if (ok) set_layout(ok);
    if (ok) load_sources(ok);
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) begin
      watchdog_cycles = 2_000_000 + frames * num_mbs * 2000;
    end
    $fdisplay(log_fd, "case %0s, %0dx%0d, %0d pictures, seed %0d, netlist testbench", case_path,
              width, height, frames, seed);

    // Reset from the unknown state, then the first access in the first cycle after reset
    if (ok) begin
      repeat (5) @(posedge clk);
      #1 rst_n = 1'b1;
      repeat (2) @(posedge clk);
      out_of_reset = 1'b1;
      read_reg(RegId);
      if (read_data !== 32'h4B41_0100) fail("ID register");
      read_reg(RegStatus);
      if (read_data !== 32'h4) fail("STATUS after reset");
      read_reg(RegRingWrPtr);
      if (read_data !== 32'h0) fail("RING_WR_PTR after reset");
      write_address(RegRingBaseLo, RegRingBaseHi, RingBase);
      write_reg(RegRingSize, ring_size);
      write_reg(RegIrqEnable, 32'h1F);
      progress_cycle = cycle;
    end

    // Push, drain and collect until every picture is back
    progress_limit = 20_000 + 8000 * num_mbs;
    while (ok && !give_up && collected < frames && cycle < watchdog_cycles &&
           cycle - progress_cycle < progress_limit) begin
      any = 1'b0;
      if (pushed < frames && pushed - collected < ReconBuffers) begin
        push_picture(pushed);
        pushed = pushed + 1;
        any = 1'b1;
      end
      drain_ring;
      collect_done(got);
      if (!got && !any) repeat (8) @(posedge clk);
    end
    if (collected < frames) begin
      $sformat(text,
               "stopped after %0d cycles, %0d since the last record, %0d of %0d pictures done",
               cycle, cycle - progress_cycle, collected, frames);
      fail(text);
    end
    drain_ring;

    // Final state
    read_reg(RegIrqStatus);
    if (read_data[0] !== 1'b1) fail("PIC_DONE never set");
    if (read_data[3:2] !== 2'b00) fail("IRQ_STATUS shows an error");
    read_reg(RegError);
    if (read_data !== 32'h0) fail("ERROR at the end");
    read_reg(RegStatus);
    if (read_data[1:0] !== 2'b00 || read_data[6:4] !== 3'h0 || read_data[10:8] !== 3'h0) begin
      fail("STATUS at the end");
    end
    if (irq !== 1'b1) fail("irq_o not high with PIC_DONE enabled and set");
    read_reg(RegPerfMbs);
    $fdisplay(log_fd, "PERF_MBS %0d", read_data);
    read_reg(RegPerfCycles);
    $fdisplay(log_fd, "PERF_CYCLES %0d", read_data);
    if (ring_taken != ring_kept) begin
      $sformat(text, "%0d bytes in the ring after the last record", ring_kept - ring_taken);
      fail(text);
    end
    if (stream_bytes != record_bytes) begin
      $sformat(text, "%0d bytes read from the ring, %0d in done records", stream_bytes,
               record_bytes);
      fail(text);
    end
    if (read_count != 0 || aw_count != 0 || w_count != 0 || b_count != 0 || r_valid || b_valid) begin
      fail("AXI transactions outstanding at the end");
    end

    $fdisplay(log_fd, "stream bytes %0d, done record bytes %0d", stream_bytes, record_bytes);
    if (p_pictures > 0) begin
      $fdisplay(log_fd, "PERF p_cycles_per_mb %0.1f over %0d P pictures",
                p_cycles * 1.0 / (p_pictures * num_mbs), p_pictures);
    end
    $fdisplay(log_fd, "AXI read bursts %0d, write bursts %0d", read_bursts, write_bursts);
    $fdisplay(log_fd, "end at cycle %0d", cycle);
    $fdisplay(log_fd, "TB %0s %0d errors", errors == 0 ? "PASS" : "FAIL", errors);
    $fclose(log_fd);
    $fclose(stream_fd);
    $fclose(recon_fd);
    $display("tb_gate_case_enc: %0s, %0d errors, %0d cycles", errors == 0 ? "PASS" : "FAIL",
             errors, cycle);
    $finish;
  end

endmodule
