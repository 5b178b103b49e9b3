// Unit testbench of kul_nal: parses the ring contents back with its own Exp-Golomb reader
module tb_kul_nal;
  import kul_pkg::*;

  localparam int RingSize = 256;
  localparam int Watchdog = 400_000;

  logic clk;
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

  kul_nal #(
    .Cfg(EncCfg)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .pic_i           (pic),
    .pic_start_i     (pic_start),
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
    .pic_offset_o    (pic_offset)
  );

  // Cycles in which a beat waits for the reader to free ring bytes
  int full_stalls;
  always @(posedge clk) begin
    if (rst_n && dut.g_ring.u_ring.need_push && dut.g_ring.u_ring.beat_in_ready && dut.g_ring.u_ring.cmd_in_ready &&
        !dut.g_ring.u_ring.can_push) full_stalls++;
  end

  initial clk = 1'b0;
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

  // Software reader: takes bytes up to the write pointer, now and then late
  bit [7:0] stream[$];
  int read_lag;
  always @(posedge clk) begin
    if (!rst_n) begin
      ring.rd_ptr <= '0;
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
        fields.push_back('{kind: FieldSliceStart, bits: {10'd0, 6'(qp), 16'(mb)}, len: 0});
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
      fields.push_back('{kind: FieldMbEnd, bits: 32'(mb), len: 0});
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
    expect_value("width in mbs minus 1", read_ue(), w_mbs - 1);
    expect_value("height in map units minus 1", read_ue(), h_mbs - 1);
    expect_value("frame_mbs_only", read_bits(1), 1);
    expect_value("direct_8x8_inference", read_bits(1), 1);
    crop = (width % 16 != 0) || (height % 16 != 0);
    expect_value("frame_cropping_flag", read_bits(1), crop);
    if (crop) begin
      expect_value("crop left", read_ue(), 0);
      expect_value("crop right", read_ue(), (16 * w_mbs - width) / 2);
      expect_value("crop top", read_ue(), 0);
      expect_value("crop bottom", read_ue(), (16 * h_mbs - height) / 2);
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
    if (idr) pic.pics_since_idr = 0;
    else pic.pics_since_idr = pic.pics_since_idr + 1;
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
    expect_value("pic_offset", offset_done, start % RingSize);
    expect_value("pic_bits", bits_reported, 8 * (au.size() - filler));
    split_access_unit(au);
    slice_index = 0;
    foreach (payloads[k]) begin
      nal = payloads[k];
      case (nal_types[k])
        7: check_sps(pic.cmd.seq.width, pic.cmd.seq.height, rc);
        8: check_pps();
        6: check_sei(idr, pic.pics_since_idr);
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
    current_left = 0;
    ready_gap = 10;
    read_lag = 0;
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
    read_lag = 0;
    ready_gap = 10;

    if (failures != 0) $fatal(1, "tb_kul_nal: %0d tests failed", failures);
    $finish;
  end

endmodule
