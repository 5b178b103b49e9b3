// Unit testbench of kul_nal: parses the ring contents back with its own Exp-Golomb reader
module tb_kul_nal;
  import kul_pkg::*;

`include "kul_dpi.svh"

  localparam int RingSize = 256;
  localparam int Watchdog = 400_000;

  // Set at its declaration, because a random start of 1 and a later write of 0 would give a
  // falling edge at time 0 and an extra $urandom draw that shifts the stimulus
  logic clk = 1'b0;
  logic rst_n;
  pic_t pic;
  logic pic_start;
  logic in_valid;
  logic in_ready;
  bit_field_t in_field;
  logic commit_valid;
  commit_t commit;
  logic rc_seq_ready;
  logic [23:0] init_cpb_delay;
  logic pic_bits_valid;
  logic [31:0] pic_bits;
  logic filler_valid;
  logic [31:0] filler_bytes;
  ring_t ring;
  logic [31:0] ring_wr_ptr;
  dma_wr_req_t dma_req;
  dma_wr_rsp_t dma_rsp;
  logic pic_done;
  logic [31:0] pic_bytes;
  logic [31:0] pic_offset;
  epoch_t epoch;
  logic stop;
  logic ring_reset;
  logic restart_valid;
  mb_addr_t restart_addr;
  logic slice_done;
  logic [31:0] slice_end_ptr;
  logic ring_stall;

  kul_nal #(
    .Cfg(EncCfg)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .pic_i           (pic),
    .pic_start_i     (pic_start),
    .epoch_i         (epoch),
    .stop_i          (stop),
    .ring_reset_i    (ring_reset),
    .restart_valid_o (restart_valid),
    .restart_addr_o  (restart_addr),
    .bs_req_o        (),
    .bs_rsp_i        ('0),
    .in_valid_i      (in_valid),
    .in_ready_o      (in_ready),
    .in_i            (in_field),
    .commit_valid_o  (commit_valid),
    .commit_o        (commit),
    .rc_seq_ready_i  (rc_seq_ready),
    .init_cpb_delay_i(init_cpb_delay),
    .pic_bits_valid_o(pic_bits_valid),
    .pic_bits_o      (pic_bits),
    .filler_valid_i  (filler_valid),
    .filler_bytes_i  (filler_bytes),
    .ring_i          (ring),
    .ring_wr_ptr_o   (ring_wr_ptr),
    .dma_req_o       (dma_req),
    .dma_rsp_i       (dma_rsp),
    .pic_done_o      (pic_done),
    .pic_bytes_o     (pic_bytes),
    .pic_offset_o    (pic_offset),
    .slice_done_o    (slice_done),
    .slice_end_ptr_o (slice_end_ptr),
    .ring_stall_o    (ring_stall)
  );

  // Cycles in which a beat waits for the reader to free ring bytes
  int full_stalls;
  always @(posedge clk) begin
    if (rst_n && dut.u_out.g_ring.u_ring.need_push && dut.u_out.g_ring.u_ring.beat_in_ready && dut.u_out.g_ring.u_ring.cmd_in_ready &&
        !dut.u_out.g_ring.u_ring.can_push) full_stalls++;
  end

  // Cycles in which the filler NAL header waits at the ring writer while its body is loaded
  int header_waits;
  always @(posedge clk) begin
    if (rst_n && dut.u_out.fill_left_q != '0 && !dut.item_valid_q && dut.hold_empty &&
        dut.bytes_valid && !dut.bytes_ready) header_waits++;
  end

  always #1 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_kul_nal: watchdog, state %0d", dut.state_q);
  end

  // ---------------------------------------------------------------------------------------
  // DMA write client and ring memory

  bit [7:0] memory[RingSize];
  bit written[RingSize];
  int pending_beats[$];
  int pending_addr[$];
  int response_delay[$];
  int beat_index;
  int current_addr;
  int current_left;
  int ready_gap;
  int overwrite_errors;
  int commands_seen;

  always @(negedge clk) begin
    dma_rsp.cmd_ready = ($urandom_range(0, 99) >= ready_gap);
    dma_rsp.data_ready = ($urandom_range(0, 99) >= ready_gap);
  end

  int responses_due[$];
  always @(posedge clk) begin
    dma_rsp.resp_valid <= 1'b0;
    dma_rsp.resp_err <= 1'b0;
    if (rst_n) begin
      if (dma_req.cmd_valid && dma_rsp.cmd_ready) begin
        commands_seen++;
        pending_addr.push_back(int'(dma_req.cmd.addr - ring.base));
        pending_beats.push_back(int'(dma_req.cmd.len) + 1);
      end
      if (dma_req.data_valid && dma_rsp.data_ready) begin
        int offset;
        if (current_left == 0) begin
          current_addr = pending_addr.pop_front();
          current_left = pending_beats.pop_front();
          beat_index = 0;
        end
        offset = current_addr + 16 * beat_index;
        for (int i = 0; i < 16; i++) begin
          if (dma_req.strb[i]) begin
            int at;
            at = (offset + i) % RingSize;
            // A byte may only be written where the reader has taken the old one
            if (written[at]) overwrite_errors++;
            memory[at] = dma_req.data[8*i+:8];
            written[at] = 1'b1;
          end
        end
        beat_index++;
        current_left--;
        if ((current_left == 0) != dma_req.data_last) $error("tb_kul_nal: data_last misplaced");
        if (current_left == 0) responses_due.push_back(cycle + $urandom_range(2, 20));
      end
      if (responses_due.size() != 0 && responses_due[0] <= cycle) begin
        void'(responses_due.pop_front());
        dma_rsp.resp_valid <= 1'b1;
      end
    end
  end

  // Software reader: takes bytes up to the write pointer, now and then late. A ring move
  // starts it again at offset 0, and stream_base marks where the new ring starts.
  bit [7:0] stream[$];
  int stream_base;
  int read_lag;
  always @(posedge clk) begin
    if (!rst_n) begin
      ring.rd_ptr <= '0;
    end else if (ring_reset) begin
      ring.rd_ptr <= '0;
      written = '{default: 1'b0};
    end else if ($urandom_range(0, 99) >= read_lag && ring.rd_ptr != ring_wr_ptr) begin
      int at;
      at = ring.rd_ptr;
      if (!written[at]) $error("tb_kul_nal: byte %0d below the write pointer not written", at);
      stream.push_back(memory[at]);
      written[at] = 1'b0;
      ring.rd_ptr <= (ring.rd_ptr + 1) % RingSize;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fields, commits and picture results

  typedef struct {
    int kind;
    bit [31:0] bits;
    int len;
  } field_s;

  field_s fields[$];
  int commit_got[$];
  int commit_errors;
  int commits_seen;
  int bits_reported;
  int bytes_done;
  int offset_done;
  bit done_seen;

  always @(posedge clk) begin
    if (rst_n && commit_valid) begin
      commits_seen++;
      commit_got.push_back(int'(commit.bits));
    end
    if (rst_n && pic_bits_valid) bits_reported = pic_bits;
    if (rst_n && pic_done) begin
      done_seen = 1'b1;
      bytes_done = pic_bytes;
      offset_done = pic_offset;
    end
  end

  int filler_request;
  always @(posedge clk) begin
    filler_valid <= 1'b0;
    if (rst_n && pic_bits_valid) begin
      filler_valid <= 1'b1;
      filler_bytes <= filler_request;
    end
  end

  task automatic drive_fields();
    foreach (fields[i]) begin
      @(negedge clk);
      while ($urandom_range(0, 99) < 20) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_field.kind = field_kind_e'(fields[i].kind);
      in_field.bits = fields[i].bits;
      in_field.len = 6'(fields[i].len);
      in_valid = 1'b1;
      while (!in_ready) @(negedge clk);
      @(posedge clk);
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Random slice data with long runs of zero bytes and small values
  string slice_bits[$];
  int slice_first_mb[$];
  int slice_qp[$];

  // Pictures since the IDR picture, counted here without a wrap
  int since_idr;

  function automatic string bits_of(longint value, int length);
    string s;
    s = "";
    for (int i = length - 1; i >= 0; i--) s = {s, value[i] ? "1" : "0"};
    return s;
  endfunction

  function automatic void make_picture(int mbs, int slices, bit adversarial);
    int per_slice;
    fields = {};
    slice_bits = {};
    slice_first_mb = {};
    slice_qp = {};
    per_slice = (mbs + slices - 1) / slices;
    for (int mb = 0; mb < mbs; mb++) begin
      if (mb % per_slice == 0) begin
        int qp;
        qp = $urandom_range(0, 51);
        fields.push_back('{kind: FieldSliceStart, bits: {7'd0, epoch, 6'(qp), 16'(mb)}, len: 0});
        slice_bits.push_back("");
        slice_first_mb.push_back(mb);
        slice_qp.push_back(qp);
      end
      for (int f = 0; f < $urandom_range(1, 12); f++) begin
        int len;
        bit [31:0] value;
        len = $urandom_range(1, 32);
        value = adversarial ? (($urandom_range(0, 3) == 0) ? 32'($urandom_range(0, 3)) : 32'd0) : $urandom;
        if (len < 32) value &= (32'd1 << len) - 1;
        if ($urandom_range(0, 19) == 0) begin
          // pcm_alignment_zero_bit request
          fields.push_back('{kind: FieldData, bits: 32'd1, len: 0});
          slice_bits[$] = {slice_bits[$], "A"};
        end
        fields.push_back('{kind: FieldData, bits: value, len: len});
        slice_bits[$] = {slice_bits[$], bits_of(value, len)};
      end
      fields.push_back('{kind: FieldMbEnd, bits: {13'd0, epoch, 16'(mb)}, len: 0});
      slice_bits[$] = {slice_bits[$], "M"};
      if (mb % per_slice == per_slice - 1 || mb == mbs - 1) begin
        fields.push_back('{kind: FieldSliceEnd, bits: 0, len: 0});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Byte stream checks

  bit [7:0] nal[$];
  int bit_at;
  int errors;

  function automatic int read_bits(int n);
    int value;
    value = 0;
    for (int i = 0; i < n; i++) begin
      value = (value << 1) | ((nal[bit_at / 8] >> (7 - bit_at % 8)) & 1);
      bit_at++;
    end
    return value;
  endfunction

  function automatic int read_ue();
    int zeros;
    zeros = 0;
    while (read_bits(1) == 0) zeros++;
    return (1 << zeros) - 1 + read_bits(zeros);
  endfunction

  function automatic int read_se();
    int k;
    k = read_ue();
    return (k % 2) ? (k + 1) / 2 : -(k / 2);
  endfunction

  task automatic expect_value(string what, int got, int want);
    if (got != want) begin
      errors++;
      $display("tb_kul_nal: %s is %0d, expected %0d", what, got, want);
    end
  endtask

  // Checks rbsp_trailing_bits at the read position and the end of the NAL unit
  task automatic expect_trailing(string what);
    expect_value({what, " stop bit"}, read_bits(1), 1);
    while (bit_at % 8 != 0) expect_value({what, " alignment"}, read_bits(1), 0);
    expect_value({what, " length"}, bit_at / 8, nal.size());
  endtask

  // Splits an access unit into NAL units, removes emulation prevention and checks it
  int emulation_errors;
  int nal_types[$];
  bit [7:0] payloads[$][$];

  task automatic split_access_unit(bit [7:0] au[$]);
    int i;
    nal_types = {};
    payloads = {};
    i = 0;
    while (i < au.size()) begin
      bit [7:0] body[$];
      if (!(au[i] == 0 && au[i+1] == 0 && au[i+2] == 0 && au[i+3] == 1)) begin
        errors++;
        $display("tb_kul_nal: no start code at byte %0d", i);
        return;
      end
      i += 4;
      nal_types.push_back(au[i] & 8'h1f);
      body = {};
      body.push_back(au[i]);
      i++;
      while (i < au.size() && !(i + 3 < au.size() && au[i] == 0 && au[i+1] == 0 && au[i+2] == 0 && au[i+3] == 1)) begin
        if (i + 2 < au.size() && au[i] == 0 && au[i+1] == 0 && au[i+2] <= 3) begin
          if (au[i+2] != 3) emulation_errors++;
          body.push_back(au[i]);
          body.push_back(au[i+1]);
          i += 3;
        end else begin
          body.push_back(au[i]);
          i++;
        end
      end
      payloads.push_back(body);
    end
  endtask

  // SPS size fields as last parsed
  int sps_width_mbs_minus1;
  int sps_height_map_units_minus1;
  int sps_cropping;
  int sps_crop[4];

  task automatic check_sps(int width, int height, bit rc);
    int w_mbs;
    int h_mbs;
    bit crop;
    w_mbs = (width + 15) / 16;
    h_mbs = (height + 15) / 16;
    bit_at = 8;
    expect_value("profile_idc", read_bits(8), 100);
    expect_value("constraint flags", read_bits(8), 0);
    expect_value("level_idc", read_bits(8), 51);
    expect_value("sps id", read_ue(), 0);
    expect_value("chroma_format_idc", read_ue(), 1);
    expect_value("bit depth luma", read_ue(), 0);
    expect_value("bit depth chroma", read_ue(), 0);
    expect_value("transform bypass", read_bits(1), 0);
    expect_value("scaling matrix", read_bits(1), 0);
    expect_value("log2_max_frame_num_minus4", read_ue(), 0);
    expect_value("pic_order_cnt_type", read_ue(), 2);
    expect_value("max_num_ref_frames", read_ue(), 1);
    expect_value("gaps", read_bits(1), 0);
    sps_width_mbs_minus1 = read_ue();
    expect_value("width in mbs minus 1", sps_width_mbs_minus1, w_mbs - 1);
    sps_height_map_units_minus1 = read_ue();
    expect_value("height in map units minus 1", sps_height_map_units_minus1, h_mbs - 1);
    expect_value("frame_mbs_only", read_bits(1), 1);
    expect_value("direct_8x8_inference", read_bits(1), 1);
    crop = (width % 16 != 0) || (height % 16 != 0);
    sps_cropping = read_bits(1);
    expect_value("frame_cropping_flag", sps_cropping, crop);
    sps_crop = '{0, 0, 0, 0};
    if (sps_cropping != 0) begin
      foreach (sps_crop[i]) sps_crop[i] = read_ue();
      expect_value("crop left", sps_crop[0], 0);
      expect_value("crop right", sps_crop[1], (16 * w_mbs - width) / 2);
      expect_value("crop top", sps_crop[2], 0);
      expect_value("crop bottom", sps_crop[3], (16 * h_mbs - height) / 2);
    end
    expect_value("vui present", read_bits(1), 1);
    expect_value("vui flags", read_bits(4), 0);
    expect_value("timing present", read_bits(1), 1);
    expect_value("num_units_in_tick", read_bits(32), pic.cmd.seq.fps_den);
    expect_value("time_scale", read_bits(32), 2 * pic.cmd.seq.fps_num);
    expect_value("fixed_frame_rate", read_bits(1), 1);
    expect_value("nal_hrd present", read_bits(1), rc);
    if (rc) begin
      expect_value("cpb_cnt_minus1", read_ue(), 0);
      expect_value("bit_rate_scale", read_bits(4), 0);
      expect_value("cpb_size_scale", read_bits(4), 0);
      expect_value("bit_rate_value_minus1", read_ue(), pic.cmd.seq.bitrate / 64 - 1);
      expect_value("cpb_size_value_minus1", read_ue(), pic.cmd.seq.cpb_size / 16 - 1);
      expect_value("cbr_flag", read_bits(1), 1);
      expect_value("initial delay length", read_bits(5), 23);
      expect_value("removal delay length", read_bits(5), 23);
      expect_value("output delay length", read_bits(5), 23);
      expect_value("time_offset_length", read_bits(5), 24);
    end
    expect_value("vcl_hrd present", read_bits(1), 0);
    if (rc) expect_value("low_delay_hrd", read_bits(1), 0);
    expect_value("pic_struct present", read_bits(1), 0);
    expect_value("bitstream restriction", read_bits(1), 0);
    expect_trailing("sps");
  endtask

  task automatic check_pps();
    bit_at = 8;
    expect_value("pps id", read_ue(), 0);
    expect_value("pps sps id", read_ue(), 0);
    expect_value("entropy_coding_mode", read_bits(1), 0);
    expect_value("bottom_field_pic_order", read_bits(1), 0);
    expect_value("num_slice_groups_minus1", read_ue(), 0);
    expect_value("num_ref_idx_l0_minus1", read_ue(), 0);
    expect_value("num_ref_idx_l1_minus1", read_ue(), 0);
    expect_value("weighted_pred", read_bits(1), 0);
    expect_value("weighted_bipred", read_bits(2), 0);
    expect_value("pic_init_qp_minus26", read_se(), 0);
    expect_value("pic_init_qs_minus26", read_se(), 0);
    expect_value("chroma_qp_index_offset", read_se(), pic.cmd.seq.chroma_qp_offset);
    expect_value("deblocking control", read_bits(1), 1);
    expect_value("constrained_intra_pred", read_bits(1), 0);
    expect_value("redundant_pic_cnt", read_bits(1), 0);
    expect_value("transform_8x8_mode", read_bits(1), 1);
    expect_value("pic_scaling_matrix", read_bits(1), 0);
    expect_value("second chroma offset", read_se(), pic.cmd.seq.chroma_qp_offset);
    expect_trailing("pps");
  endtask

  task automatic check_sei(bit idr, int n);
    bit_at = 8;
    if (idr) begin
      expect_value("bp payload type", read_bits(8), 0);
      expect_value("bp payload size", read_bits(8), 7);
      expect_value("bp sps id", read_ue(), 0);
      expect_value("initial_cpb_removal_delay", read_bits(24), init_cpb_delay);
      expect_value("initial offset", read_bits(24), 0);
      expect_value("bp alignment one", read_bits(1), 1);
      expect_value("bp alignment zeros", read_bits(6), 0);
    end
    expect_value("pt payload type", read_bits(8), 1);
    expect_value("pt payload size", read_bits(8), 6);
    expect_value("cpb_removal_delay", read_bits(24), (2 * n) % (1 << 24));
    expect_value("dpb_output_delay", read_bits(24), 0);
    expect_trailing("sei");
  endtask

  task automatic check_slice(int index, bit idr);
    string data;
    int header_bits;
    int mb_bits;
    bit_at = 8;
    expect_value("first_mb_in_slice", read_ue(), slice_first_mb[index]);
    expect_value("slice_type", read_ue(), pic.p_pic ? 0 : 2);
    expect_value("slice pps id", read_ue(), 0);
    expect_value("frame_num", read_bits(4), pic.frame_num);
    if (idr) expect_value("idr_pic_id", read_ue(), pic.idr_pic_id);
    if (pic.p_pic) begin
      expect_value("num_ref_idx_override", read_bits(1), 0);
      expect_value("ref_pic_list_modification", read_bits(1), 0);
    end
    if (idr) begin
      expect_value("no_output_of_prior_pics", read_bits(1), 0);
      expect_value("long_term_reference", read_bits(1), 0);
    end else begin
      expect_value("adaptive_ref_pic_marking", read_bits(1), 0);
    end
    expect_value("slice_qp_delta", read_se(), slice_qp[index] - 26);
    expect_value("disable_deblocking_filter_idc", read_ue(), pic.cmd.seq.deblock_disable);
    if (!pic.cmd.seq.deblock_disable) begin
      expect_value("alpha offset", read_se(), pic.cmd.seq.alpha_offset_div2);
      expect_value("beta offset", read_se(), pic.cmd.seq.beta_offset_div2);
    end
    // A commit counts the macroblock's data bits and its alignment zeros
    data = slice_bits[index];
    mb_bits = 0;
    for (int i = 0; i < data.len(); i++) begin
      if (data[i] == "A") begin
        while (bit_at % 8 != 0) begin
          expect_value("pcm alignment", read_bits(1), 0);
          mb_bits++;
        end
      end else if (data[i] == "M") begin
        if (commit_got.size() == 0 || commit_got.pop_front() != mb_bits) commit_errors++;
        mb_bits = 0;
      end else begin
        int bit_value;
        mb_bits++;
        bit_value = read_bits(1);
        if (bit_value != (data[i] == "1")) begin
          errors++;
          if (errors < 5) $display("tb_kul_nal: slice %0d data bit %0d differs", index, i);
        end
      end
    end
    expect_trailing("slice");
  endtask

  task automatic run_picture(bit idr, bit p, bit rc, int mbs, int slices, bit adversarial,
                             int filler, output bit pass);
    bit [7:0] au[$];
    int start;
    int slice_index;
    errors = 0;
    emulation_errors = 0;
    commit_errors = 0;
    commits_seen = 0;
    commit_got = {};
    done_seen = 1'b0;
    filler_request = filler;
    make_picture(mbs, slices, adversarial);
    @(negedge clk);
    pic.cmd.frame.idr = idr;
    pic.p_pic = p;
    pic.cmd.seq.rc_enable = rc;
    pic.num_mbs = 16'(mbs);
    if (idr) since_idr = 0;
    else since_idr++;
    pic.pics_since_idr = since_idr;
    if (idr) pic.frame_num = 0;
    else pic.frame_num = pic.frame_num + 1;
    pic_start = 1'b1;
    start = stream.size();
    @(negedge clk);
    pic_start = 1'b0;
    drive_fields();
    while (!done_seen) @(negedge clk);
    while (ring.rd_ptr != ring_wr_ptr) @(negedge clk);
    repeat (4) @(negedge clk);
    for (int i = start; i < stream.size(); i++) au.push_back(stream[i]);
    expect_value("pic_bytes", bytes_done, au.size());
    expect_value("pic_offset", offset_done, (start - stream_base) % RingSize);
    expect_value("pic_bits", bits_reported, 8 * (au.size() - filler));
    split_access_unit(au);
    slice_index = 0;
    foreach (payloads[k]) begin
      nal = payloads[k];
      case (nal_types[k])
        7: check_sps(pic.cmd.seq.width, pic.cmd.seq.height, rc);
        8: check_pps();
        6: check_sei(idr, since_idr);
        5, 1: begin
          expect_value("slice nal type", nal_types[k], idr ? 5 : 1);
          expect_value("slice nal_ref_idc", (nal[0] >> 5) & 3, 3);
          check_slice(slice_index, idr);
          slice_index++;
        end
        12: begin
          expect_value("filler size", nal.size() + 4, filler);
          for (int i = 1; i < nal.size() - 1; i++) expect_value("filler byte", nal[i] & 8'hff, 8'hff);
          expect_value("filler trailing", nal[nal.size()-1] & 8'hff, 8'h80);
        end
        default: begin
          errors++;
          $display("tb_kul_nal: unexpected NAL type %0d", nal_types[k]);
        end
      endcase
    end
    expect_value("slices", slice_index, slices);
    expect_value("nal units", nal_types.size(),
                 slices + (idr ? 2 : 0) + (rc ? 1 : 0) + (filler != 0 ? 1 : 0));
    expect_value("emulation", emulation_errors, 0);
    expect_value("commits", commits_seen, mbs);
    expect_value("commit bits", commit_errors, 0);
    expect_value("overwrites", overwrite_errors, 0);
    pass = (errors == 0);
  endtask

  // ---------------------------------------------------------------------------------------
  // Slice size limit: kul_ec and kul_mb_ctrl are played by the testbench, and the expected
  // sizes come from the model's Exp-Golomb and emulation-prevention functions

  int restarts_seen[$];
  int slice_ends_seen[$];
  int ring_ptr_behind;

  always @(posedge clk) begin
    if (rst_n && restart_valid) restarts_seen.push_back(int'(restart_addr));
    if (rst_n && slice_done) begin
      slice_ends_seen.push_back(int'(slice_end_ptr));
      // The write pointer may be ahead by the bytes of the next slice, never behind
      if ((int'(ring_wr_ptr) - int'(slice_end_ptr) + RingSize) % RingSize >= RingSize / 2) begin
        ring_ptr_behind++;
      end
    end
  end

  function automatic string ue_string(int value);
    byte code[64];
    int length;
    string text;
    length = kul_ue_bits(value, code);
    text = "";
    for (int i = 0; i < length; i++) text = {text, code[i] ? "1" : "0"};
    return text;
  endfunction

  function automatic string se_string(int value);
    byte code[64];
    int length;
    string text;
    length = kul_se_bits(value, code);
    text = "";
    for (int i = 0; i < length; i++) text = {text, code[i] ? "1" : "0"};
    return text;
  endfunction

  // Header byte and slice header of a P slice, as the encoder specification lists them
  function automatic string slice_head(int first, int qp);
    string text;
    text = {"01100001", ue_string(first), ue_string(0), ue_string(0),
            bits_of(pic.frame_num, 4), "0", "0", "0", se_string(qp - 26),
            ue_string(pic.cmd.seq.deblock_disable)};
    if (!pic.cmd.seq.deblock_disable) begin
      text = {text, se_string(pic.cmd.seq.alpha_offset_div2),
              se_string(pic.cmd.seq.beta_offset_div2)};
    end
    return text;
  endfunction

  // NAL unit bytes of a closed slice, emulation prevention included
  function automatic int closed_size(string text, output bit [7:0] rbsp[$]);
    byte raw[4096];
    byte out[6144];
    string closed;
    closed = {text, "1"};
    while (closed.len() % 8 != 0) closed = {closed, "0"};
    rbsp = {};
    for (int i = 0; i < closed.len() / 8; i++) begin
      bit [7:0] value;
      for (int b = 0; b < 8; b++) value[7-b] = (closed[8*i+b] == "1");
      raw[i] = value;
      rbsp.push_back(value);
    end
    return kul_emulation_prevent(raw, closed.len() / 8, out);
  endfunction

  task automatic send_field(field_kind_e kind, bit [31:0] bits, int len);
    @(negedge clk);
    while ($urandom_range(0, 99) < 10) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    in_field.kind = kind;
    in_field.bits = bits;
    in_field.len = 6'(len);
    in_valid = 1'b1;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic send_string(string text);
    int at;
    at = 0;
    while (at < text.len()) begin
      int len;
      bit [31:0] value;
      len = (text.len() - at > 32) ? 32 : text.len() - at;
      value = '0;
      for (int i = 0; i < len; i++) value = (value << 1) | 32'(text[at+i] == "1");
      send_field(FieldData, value, len);
      at += len;
    end
  endtask

  // With tail_emulation set, every coded macroblock ends in a 1 and then zeros up to the
  // seventh bit of a byte. The closed slice then has 00 00 01 in its last bytes, so the size
  // check at that macroblock must count an emulation-prevention byte among the closing bits.
  // A miscount only changes a decision near the limit, so the run must see at least one
  // check that fits with fewer than 6 bytes to spare.
  bit tail_emulation;
  int near_limit;

  function automatic string zero_tail(int length);
    string text;
    text = "1";
    for (int i = 0; i < 23 || (length + 1 + i) % 8 != 7; i++) text = {text, "0"};
    return text;
  endfunction

  task automatic run_limited(int mbs, int limit, int skip_percent, output bit pass);
    string data[$];
    bit skip[$];
    string slice_text;
    string slices_expected[$];
    int commits_expected[$];
    int restarts_expected[$];
    int first;
    int run;
    int qp;
    int m;
    int start;
    bit [7:0] au[$];
    bit [7:0] rbsp[$];
    int slice_index;
    int largest;

    errors = 0;
    emulation_errors = 0;
    commit_got = {};
    commits_seen = 0;
    restarts_seen = {};
    slice_ends_seen = {};
    ring_ptr_behind = 0;
    done_seen = 1'b0;
    filler_request = 0;
    near_limit = 0;

    // Macroblock bits, with runs of zero bytes now and then
    for (int i = 0; i < mbs; i++) begin
      string text;
      skip.push_back($urandom_range(0, 99) < skip_percent);
      text = "";
      if (!skip[i]) begin
        int length;
        length = $urandom_range(8, 300);
        for (int b = 0; b < length; b++) begin
          text = {text, ($urandom_range(0, 3) == 0) ? "1" : "0"};
        end
      end
      data.push_back(text);
    end

    @(negedge clk);
    pic.cmd.frame.idr = 1'b0;
    pic.p_pic = 1'b1;
    pic.cmd.seq.rc_enable = 1'b0;
    pic.cmd.seq.slice_max_bytes = 16'(limit);
    pic.num_mbs = 16'(mbs);
    pic.frame_num = pic.frame_num + 1;
    pic_start = 1'b1;
    start = stream.size();
    @(negedge clk);
    pic_start = 1'b0;

    qp = 30;
    first = 0;
    run = 0;
    m = 0;
    slice_text = "";
    while (m < mbs) begin
      string mb_text;
      string trial;
      int size;
      bit last;
      bit fits;
      last = (m == mbs - 1);
      if (m == first) begin
        send_field(FieldSliceStart, {7'd0, epoch, 6'(qp), 16'(m)}, 0);
        slice_text = slice_head(first, qp);
        run = 0;
      end

      // kul_ec writes the run in front of a coded macroblock, and after the last one
      if (!skip[m]) mb_text = {ue_string(run), data[m]};
      else if (last) mb_text = ue_string(run + 1);
      else mb_text = "";
      if (tail_emulation && !skip[m]) begin
        mb_text = {mb_text, zero_tail(slice_text.len() + mb_text.len())};
      end
      send_string(mb_text);
      send_field(FieldMbEnd, {13'd0, epoch, 16'(m)}, 0);

      trial = {slice_text, mb_text};
      if (skip[m] && !last) trial = {trial, ue_string(run + 1)};
      size = closed_size(trial, rbsp);
      fits = (m == first) || (size <= limit);
      if (m != first && size <= limit && size > limit - 6) near_limit++;
      repeat (30) @(negedge clk);

      if (!fits) begin
        restarts_expected.push_back(m);
        if (run != 0) begin
          slice_text = {slice_text, ue_string(run)};
          commits_expected[$] = ue_string(run).len();
        end
        slices_expected.push_back(slice_text);

        // Leftovers of the dropped epoch, then the new slice at the same macroblock
        epoch = epoch + 1'b1;
        send_field(FieldData, 32'h5, 3);
        send_field(FieldMbEnd, {13'd0, 3'(epoch - 1'b1), 16'(m + 1)}, 0);
        send_field(FieldSliceEnd, '0, 0);
        first = m;
      end else begin
        slice_text = {slice_text, mb_text};
        commits_expected.push_back(mb_text.len());
        run = (skip[m] && !last) ? run + 1 : 0;
        m++;
      end
    end
    send_field(FieldSliceEnd, '0, 0);
    slices_expected.push_back(slice_text);

    while (!done_seen) @(negedge clk);
    while (ring.rd_ptr != ring_wr_ptr) @(negedge clk);
    repeat (4) @(negedge clk);
    for (int i = start; i < stream.size(); i++) au.push_back(stream[i]);
    split_access_unit(au);

    // Every slice against its expected bytes and the limit
    expect_value("restarts", restarts_seen.size(), restarts_expected.size());
    foreach (restarts_expected[i]) begin
      if (i < restarts_seen.size()) expect_value("restart address", restarts_seen[i], restarts_expected[i]);
    end
    expect_value("slices", payloads.size(), slices_expected.size());
    largest = 0;
    slice_index = 0;
    foreach (payloads[k]) begin
      int size;
      size = closed_size(slices_expected[k], rbsp);
      if (payloads[k].size() != rbsp.size()) begin
        errors++;
        $display("tb_kul_nal: slice %0d has %0d bytes, expected %0d", k, payloads[k].size(), rbsp.size());
      end else begin
        foreach (rbsp[i]) begin
          if (payloads[k][i] != rbsp[i]) begin
            errors++;
            $display("tb_kul_nal: slice %0d byte %0d is %h, expected %h", k, i, payloads[k][i], rbsp[i]);
            break;
          end
        end
      end
      if (size > largest) largest = size;
    end
    expect_value("emulation", emulation_errors, 0);
    expect_value("commits", commit_got.size(), commits_expected.size());
    foreach (commits_expected[i]) begin
      if (i < commit_got.size()) expect_value("commit bits", commit_got[i], commits_expected[i]);
    end

    // Slice ends: one per slice, at the ring offset after its last byte
    expect_value("slice ends", slice_ends_seen.size(), slices_expected.size());
    begin
      int at;
      int k;
      at = start;
      k = 0;
      while (at < stream.size()) begin
        int next;
        next = at + 4;
        while (next < stream.size() && !(next + 3 < stream.size() && stream[next] == 0 &&
               stream[next+1] == 0 && stream[next+2] == 0 && stream[next+3] == 1)) next++;
        if (k < slice_ends_seen.size()) begin
          expect_value("slice end", slice_ends_seen[k], (next - stream_base) % RingSize);
        end
        k++;
        at = next;
      end
    end
    expect_value("slice end ahead of the write pointer", ring_ptr_behind, 0);
    $display("tb_kul_nal: %0d macroblocks, limit %0d, %0d restarts, largest slice %0d bytes",
             mbs, limit, restarts_seen.size(), largest);
    pass = (errors == 0) && (restarts_seen.size() != 0);
    if (tail_emulation) begin
      $display("tb_kul_nal: %0d checks within 6 bytes under the limit", near_limit);
      pass = pass && (near_limit != 0);
    end
    pic.cmd.seq.slice_max_bytes = '0;
  endtask

  // A stop after a number of macroblocks: the open slice ends after the last committed one,
  // and with the reader held off the bytes without ring space are dropped
  // With boundary set the stop comes settle cycles after the last macroblock end instead,
  // or after the slice start when stop_at is 0, and no field follows it.
  task automatic run_stopped(int mbs, int stop_at, bit hold_reader, output bit pass,
                             input bit boundary = 1'b0, input int settle = 0);
    string slice_text;
    string mb_text;
    string closed_texts[$];
    int run;
    int start;
    int start_offset;
    int committed;
    bit [7:0] au[$];
    bit [7:0] rbsp[$];

    errors = 0;
    emulation_errors = 0;
    commit_got = {};
    closed_texts = {""};
    done_seen = 1'b0;
    @(negedge clk);
    pic.cmd.frame.idr = 1'b0;
    pic.p_pic = 1'b1;
    pic.cmd.seq.rc_enable = 1'b0;
    pic.num_mbs = 16'(mbs);
    pic.frame_num = pic.frame_num + 1;
    if (hold_reader) read_lag = 100;
    pic_start = 1'b1;
    start = stream.size();
    start_offset = int'(ring_wr_ptr);
    @(negedge clk);
    pic_start = 1'b0;

    send_field(FieldSliceStart, {7'd0, epoch, 6'd28, 16'd0}, 0);
    slice_text = slice_head(0, 28);
    run = 0;
    for (int m = 0; m < stop_at; m++) begin
      if ($urandom_range(0, 2) == 0) begin
        mb_text = "";
      end else begin
        mb_text = ue_string(run);
        for (int b = 0; b < (hold_reader ? $urandom_range(300, 600) : $urandom_range(8, 200)); b++) begin
          mb_text = {mb_text, ($urandom_range(0, 2) == 0) ? "1" : "0"};
        end
      end
      send_string(mb_text);
      send_field(FieldMbEnd, {13'd0, epoch, 16'(m)}, 0);
      slice_text = {slice_text, mb_text};
      run = (mb_text.len() == 0) ? run + 1 : 0;
      closed_texts.push_back((run != 0) ? {slice_text, ue_string(run)} : slice_text);
      if (!boundary || m + 1 < stop_at) repeat (30) @(negedge clk);
    end
    slice_text = closed_texts[stop_at];

    if (boundary) begin
      repeat (settle) @(negedge clk);
      stop = 1'b1;
      epoch = epoch + 1'b1;
    end else begin
      // The stop comes in the middle of the next macroblock
      send_field(FieldData, 32'h0001_2345, 20);
      stop = 1'b1;
      epoch = epoch + 1'b1;
      send_field(FieldData, 32'h0000_0007, 5);
      send_field(FieldMbEnd, {13'd0, 3'(epoch - 1'b1), 16'(stop_at)}, 0);
    end
    while (!done_seen) @(negedge clk);
    @(negedge clk);
    stop = 1'b0;
    read_lag = 0;
    while (ring.rd_ptr != ring_wr_ptr) @(negedge clk);
    repeat (4) @(negedge clk);
    for (int i = start; i < stream.size(); i++) au.push_back(stream[i]);

    // A stop in the cycles of the last macroblock's size check may leave that macroblock
    // out, and the slice must then end before it
    committed = commit_got.size();
    if (boundary && committed + 1 == stop_at) begin
      stop_at = committed;
      slice_text = closed_texts[stop_at];
    end
    expect_value("stopped picture bytes", bytes_done, au.size());
    expect_value("stopped picture offset", offset_done, start_offset);
    void'(closed_size(slice_text, rbsp));
    if (hold_reader) begin
      // A prefix of the slice, cut where a beat found no space
      byte raw[4096];
      byte coded[6144];
      int coded_size;
      foreach (rbsp[i]) raw[i] = rbsp[i];
      coded_size = kul_emulation_prevent(raw, rbsp.size(), coded);
      if (au.size() >= 4 + coded_size) begin
        errors++;
        $display("tb_kul_nal: %0d bytes written with the reader held", au.size());
      end
      foreach (au[i]) begin
        bit [7:0] want;
        want = (i < 3) ? 8'h00 : (i == 3) ? 8'h01 : coded[i-4];
        if (au[i] != want) begin
          errors++;
          $display("tb_kul_nal: stopped picture byte %0d is %h, expected %h", i, au[i], want);
          break;
        end
      end
    end else if (stop_at == 0) begin
      // The slice had no committed macroblock, so it is left out with its header
      expect_value("stopped picture bytes without a commit", au.size(), 0);
    end else begin
      split_access_unit(au);
      expect_value("stopped picture NAL units", payloads.size(), 1);
      if (payloads.size() == 1) begin
        expect_value("stopped slice bytes", payloads[0].size(), rbsp.size());
        foreach (rbsp[i]) begin
          if (i < payloads[0].size() && payloads[0][i] != rbsp[i]) begin
            errors++;
            $display("tb_kul_nal: stopped slice byte %0d is %h, expected %h", i, payloads[0][i], rbsp[i]);
            break;
          end
        end
      end
      expect_value("emulation", emulation_errors, 0);
    end
    expect_value("stopped picture commits", commit_got.size(), stop_at);
    pass = (errors == 0);
  endtask

  // Ring moves: the reader's pointer and the testbench memory start again at offset 0
  task automatic move_ring(int size);
    @(negedge clk);
    ring.size = 32'(size);
    ring_reset = 1'b1;
    @(negedge clk);
    ring_reset = 1'b0;
    stream_base = stream.size();
    repeat (4) @(negedge clk);
  endtask

  int stall_cycles;
  always @(posedge clk) if (rst_n && ring_stall) stall_cycles++;

  // A ring below 32 bytes, the reset value 0 included, must take no byte of a picture. The
  // picture waits until a stop, which then ends it with no byte written. A tiny P picture
  // of one macroblock would fit in a 16-byte ring, and an IDR picture with its parameter
  // sets in none.
  task automatic run_small_ring(int size, bit idr, output bit pass);
    int commands_before;
    int stream_before;
    errors = 0;
    done_seen = 1'b0;
    commit_got = {};
    commits_seen = 0;
    filler_request = 0;
    move_ring(size);
    commands_before = commands_seen;
    stream_before = stream.size();
    stall_cycles = 0;

    fields = {};
    fields.push_back('{kind: FieldSliceStart, bits: {7'd0, epoch, 6'd26, 16'd0}, len: 0});
    fields.push_back('{kind: FieldData, bits: 32'h5, len: 3});
    fields.push_back('{kind: FieldMbEnd, bits: {13'd0, epoch, 16'd0}, len: 0});
    fields.push_back('{kind: FieldSliceEnd, bits: 0, len: 0});
    @(negedge clk);
    pic.cmd.frame.idr = idr;
    pic.p_pic = !idr;
    pic.cmd.seq.rc_enable = idr;
    pic.num_mbs = 16'd1;
    if (idr) since_idr = 0;
    else since_idr++;
    pic.pics_since_idr = since_idr;
    if (idr) pic.frame_num = 0;
    else pic.frame_num = pic.frame_num + 1;
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
    drive_fields();
    repeat (3000) @(negedge clk);
    expect_value("commands to a small ring", commands_seen - commands_before, 0);
    expect_value("picture done on a small ring", done_seen, 0);
    if (stall_cycles < 2000) begin
      errors++;
      $display("tb_kul_nal: %0d ring stall cycles on a ring of %0d bytes", stall_cycles, size);
    end

    stop = 1'b1;
    epoch = epoch + 1'b1;
    while (!done_seen) @(negedge clk);
    @(negedge clk);
    stop = 1'b0;
    repeat (30) @(negedge clk);
    expect_value("stopped bytes on a small ring", bytes_done, 0);
    expect_value("commands after the stop", commands_seen - commands_before, 0);
    expect_value("bytes read from a small ring", stream.size() - stream_before, 0);
    expect_value("write pointer of a small ring", ring_wr_ptr, 0);
    move_ring(RingSize);
    pass = (errors == 0);
  endtask

  // A stop at a point of the filler: mode 0 just after the mark, mode 1 while the sequencer
  // is about to send the filler header, mode 2 once after_bytes filler bytes have been read
  // from the ring. A filler that has not started must be left out, and one that has must be
  // closed at once with its trailing byte, so that every NAL unit stays whole.
  task automatic run_filler_stop(int mode, int filler, int after_bytes, output bit pass);
    bit [7:0] au[$];
    int start;
    int slice_index;
    int filler_units;
    int filler_size;
    errors = 0;
    emulation_errors = 0;
    commit_errors = 0;
    commits_seen = 0;
    commit_got = {};
    done_seen = 1'b0;
    bits_reported = 0;
    filler_units = 0;
    filler_size = 0;
    filler_request = filler;
    make_picture(6, 1, 1'b0);
    @(negedge clk);
    pic.cmd.frame.idr = 1'b0;
    pic.p_pic = 1'b1;
    pic.cmd.seq.rc_enable = 1'b1;
    pic.num_mbs = 16'd6;
    since_idr++;
    pic.pics_since_idr = since_idr;
    pic.frame_num = pic.frame_num + 1;
    pic_start = 1'b1;
    start = stream.size();
    @(negedge clk);
    pic_start = 1'b0;
    fork
      drive_fields();
      begin
        while (bits_reported == 0) @(negedge clk);
        if (mode == 1) begin
          while (dut.state_q.name() != "NalFiller") @(negedge clk);
        end else if (mode == 2) begin
          while (stream.size() - start < bits_reported / 8 + after_bytes) @(negedge clk);
        end
        stop = 1'b1;
        epoch = epoch + 1'b1;
      end
    join
    while (!done_seen) @(negedge clk);
    @(negedge clk);
    stop = 1'b0;
    read_lag = 0;
    while (ring.rd_ptr != ring_wr_ptr) @(negedge clk);
    repeat (4) @(negedge clk);
    for (int i = start; i < stream.size(); i++) au.push_back(stream[i]);
    expect_value("stopped filler picture bytes", bytes_done, au.size());
    expect_value("stopped filler picture offset", offset_done, (start - stream_base) % RingSize);
    split_access_unit(au);
    slice_index = 0;
    foreach (payloads[k]) begin
      nal = payloads[k];
      case (nal_types[k])
        6: check_sei(1'b0, since_idr);
        1: begin
          check_slice(slice_index, 1'b0);
          slice_index++;
        end
        12: begin
          filler_units++;
          filler_size = nal.size() + 4;
          for (int i = 1; i < nal.size() - 1; i++) expect_value("filler byte", nal[i], 8'hff);
          expect_value("filler trailing", nal[nal.size()-1], 8'h80);
          expect_value("filler as the last NAL unit", k, payloads.size() - 1);
        end
        default: begin
          errors++;
          $display("tb_kul_nal: unexpected NAL type %0d", nal_types[k]);
        end
      endcase
    end
    expect_value("slices", slice_index, 1);
    expect_value("commits", commits_seen, 6);
    expect_value("commit bits", commit_errors, 0);
    expect_value("emulation", emulation_errors, 0);
    expect_value("filler units", filler_units, (mode == 2) ? 1 : 0);
    if (filler_units != 0 && (filler_size >= filler || filler_size < 6)) begin
      errors++;
      $display("tb_kul_nal: stopped filler of %0d bytes, requested %0d", filler_size, filler);
    end
    $display("tb_kul_nal: filler stop mode %0d, %0d bytes, filler of %0d", mode, au.size(),
             filler_size);
    pass = (errors == 0);
  endtask

  int failures;

  task automatic report(string name, bit pass);
    $display("TEST %s %s", name, pass ? "PASS" : "FAIL");
    if (!pass) failures++;
  endtask

  initial begin
    bit pass;
    failures = 0;
    cycle = 0;
    overwrite_errors = 0;
    rst_n = 1'b0;
    pic = '0;
    since_idr = 0;
    pic_start = 1'b0;
    in_valid = 1'b0;
    in_field = '0;
    rc_seq_ready = 1'b1;
    init_cpb_delay = 24'h12_3456;
    filler_valid = 1'b0;
    filler_bytes = '0;
    ring.base = 40'h10_0000;
    ring.size = RingSize;
    dma_rsp = '0;
    epoch = '0;
    stop = 1'b0;
    ring_reset = 1'b0;
    tail_emulation = 1'b0;
    current_left = 0;
    ready_gap = 10;
    read_lag = 0;
    stream_base = 0;
    commands_seen = 0;
    void'($urandom(32'h5eed_0a11));
    pic.cmd.seq.width = 13'd100;
    pic.cmd.seq.height = 12'd72;
    pic.width_mbs = 9'd7;
    pic.height_mbs = 9'd5;
    pic.cmd.seq.bitrate = 32'd2_000_000;
    pic.cmd.seq.cpb_size = 32'd1_000_000;
    pic.cmd.seq.fps_num = 16'd30;
    pic.cmd.seq.fps_den = 16'd1;
    pic.cmd.seq.chroma_qp_offset = -5'sd3;
    pic.cmd.seq.alpha_offset_div2 = 4'sd2;
    pic.cmd.seq.beta_offset_div2 = -4'sd1;
    pic.idr_pic_id = 16'd5;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    run_picture(1'b1, 1'b0, 1'b1, 6, 1, 1'b0, 0, pass);
    report("parameter_sets_and_slice_header", pass);

    run_picture(1'b0, 1'b1, 1'b1, 8, 3, 1'b1, 0, pass);
    report("emulation_prevention", pass);

    pic.cmd.seq.deblock_disable = 1'b1;
    run_picture(1'b0, 1'b1, 1'b0, 5, 2, 1'b0, 0, pass);
    report("rate_control_off", pass);

    pic.cmd.seq.deblock_disable = 1'b0;
    run_picture(1'b0, 1'b1, 1'b1, 4, 1, 1'b0, 37, pass);
    report("filler", pass);

    // A slow reader keeps the ring full, so writes wait for free bytes
    read_lag = 95;
    ready_gap = 40;
    pic.cmd.seq.width = 13'd112;
    pic.cmd.seq.height = 12'd80;
    full_stalls = 0;
    run_picture(1'b1, 1'b0, 1'b1, 40, 2, 1'b1, 9, pass);
    $display("tb_kul_nal: %0d cycles waited on a full ring", full_stalls);
    report("ring_full_and_wrap", pass && full_stalls > 0);

    // Fillers behind a full ring, so that the header bytes of some filler NAL unit wait at
    // the ring writer and the body must not start before they have left
    begin
      bit all_pass;
      int sizes[10];
      sizes = '{7, 21, 22, 38, 40, 53, 8, 16, 23, 70};
      all_pass = 1'b1;
      header_waits = 0;
      read_lag = 95;
      foreach (sizes[i]) begin
        run_picture(1'b0, 1'b1, 1'b1, 30 + i, 1, 1'b0, sizes[i], pass);
        all_pass &= pass;
      end
      $display("tb_kul_nal: %0d cycles of a filler header waiting at the ring", header_waits);
      report("filler_behind_full_ring", all_pass && header_waits > 0);
    end
    read_lag = 0;
    ready_gap = 10;

    run_limited(60, 120, 30, pass);
    report("slice_limit_restart", pass);

    run_limited(80, 200, 70, pass);
    report("slice_limit_skip_runs", pass);

    run_stopped(30, 12, 1'b0, pass);
    report("stop_closes_slice", pass);

    run_stopped(30, 20, 1'b1, pass);
    report("stop_with_full_ring", pass);

    run_limited(40, 150, 30, pass);
    report("picture_after_stop", pass);

    tail_emulation = 1'b1;
    run_limited(60, 150, 0, pass);
    report("slice_limit_tail_emulation", pass);
    tail_emulation = 1'b0;

    // Stops between macroblocks, from the cycle after the last macroblock end to well
    // after its check, and stops just after a slice start
    begin
      bit all_pass;
      int settles[6];
      settles = '{0, 1, 2, 4, 7, 30};
      all_pass = 1'b1;
      foreach (settles[i]) begin
        run_stopped(20, 3 + i, 1'b0, pass, 1'b1, settles[i]);
        all_pass &= pass;
      end
      report("stop_between_macroblocks", all_pass);
      all_pass = 1'b1;
      foreach (settles[i]) begin
        run_stopped(20, 0, 1'b0, pass, 1'b1, settles[i]);
        all_pass &= pass;
      end
      report("stop_before_first_commit", all_pass);
    end

    run_limited(40, 150, 30, pass);
    report("picture_after_stops", pass);

    // 1080p is coded as 68 macroblock rows (1088 lines), and the SPS crops the last 8
    // lines in chroma units of 2. Only the parameter sets depend on the size, so a few
    // macroblocks are enough.
    pic.cmd.seq.width = 13'd1920;
    pic.cmd.seq.height = 12'd1080;
    pic.width_mbs = 9'd120;
    pic.height_mbs = 9'd68;
    sps_cropping = -1;
    run_picture(1'b1, 1'b0, 1'b1, 4, 1, 1'b0, 0, pass);
    expect_value("1080p pic_width_in_mbs_minus1", sps_width_mbs_minus1, 119);
    expect_value("1080p pic_height_in_map_units_minus1", sps_height_map_units_minus1, 67);
    expect_value("1080p frame_cropping_flag", sps_cropping, 1);
    expect_value("1080p frame_crop_right_offset", sps_crop[1], 0);
    expect_value("1080p frame_crop_bottom_offset", sps_crop[3], 4);
    report("hd_1080_cropping", pass && errors == 0);

    run_small_ring(0, 1'b1, pass);
    report("ring_size_zero", pass);
    run_small_ring(16, 1'b0, pass);
    report("ring_size_16", pass);

    // Stops before the filler starts, and inside a filler that runs behind a slow and a
    // fast reader
    begin
      bit all_pass;
      int lags[4];
      lags = '{0, 60, 85, 95};
      all_pass = 1'b1;
      run_filler_stop(0, 900, 0, pass);
      all_pass &= pass;
      run_filler_stop(1, 900, 0, pass);
      all_pass &= pass;
      report("stop_before_filler", all_pass);
      all_pass = 1'b1;
      foreach (lags[i]) begin
        read_lag = lags[i];
        run_filler_stop(2, 1200, 40 + 150 * i, pass);
        all_pass &= pass;
      end
      report("stop_inside_filler", all_pass);
    end

    // The next picture has a filler of its own, which must start from an empty body
    run_picture(1'b0, 1'b1, 1'b1, 4, 1, 1'b0, 37, pass);
    report("filler_after_stops", pass);

    // cpb_removal_delay past 2^17 and at its largest value
    begin
      bit all_pass;
      all_pass = 1'b1;
      since_idr = 65_535;
      run_picture(1'b0, 1'b1, 1'b1, 4, 1, 1'b0, 0, pass);
      all_pass &= pass;
      run_picture(1'b0, 1'b1, 1'b1, 4, 1, 1'b0, 0, pass);
      all_pass &= pass;
      since_idr = (1 << 23) - 2;
      run_picture(1'b0, 1'b1, 1'b1, 4, 1, 1'b0, 0, pass);
      all_pass &= pass;
      report("removal_delay_24_bits", all_pass);
    end

    if (failures != 0) $fatal(1, "tb_kul_nal: %0d tests failed", failures);
    $display("tb_kul_nal: end at %0t", $time);
    $finish;
  end

endmodule
