// Unit testbench of kul_ec against a bit-string CAVLC and syntax encoder
module tb_kul_ec;
  import kul_pkg::*;
  import tb_cavlc_tables::*;

`include "kul_dpi.svh"

  localparam int MaxWidth = 8;
  localparam int MaxMbs = 64;
  localparam int Watchdog = 200_000;

  logic clk;
  logic rst_n;
  pic_t pic;
  logic pic_start;
  logic rec_valid;
  logic rec_ready;
  mb_rec_t rec;
  logic blk_valid;
  logic blk_ready;
  coef_blk_t blk;
  logic out_valid;
  logic out_ready;
  bit_field_t out;

  kul_ec #(
    .Cfg(EncCfg)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .pic_i      (pic),
    .pic_start_i(pic_start),
    .epoch_i    (epoch),
    .rec_valid_i(rec_valid),
    .rec_ready_o(rec_ready),
    .rec_i      (rec),
    .blk_valid_i(blk_valid),
    .blk_ready_o(blk_ready),
    .blk_i      (blk),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_o      (out)
  );

  // Block length unit beside the coder
  logic len_valid;
  level_t [15:0] len_levels;
  logic [4:0] len_max;
  logic signed [5:0] len_nc;
  logic len_out_valid;
  logic [9:0] len_bits;

  kul_cavlc_len u_len (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .valid_i    (len_valid),
    .level_i    (len_levels),
    .max_coeff_i(len_max),
    .nc_i       (len_nc),
    .valid_o    (len_out_valid),
    .bits_o     (len_bits)
  );

  int len_expected[$];
  int len_checked;
  int len_errors;

  always @(posedge clk) begin
    if (rst_n && len_out_valid) begin
      if (len_expected.size() == 0) begin
        len_errors++;
      end else begin
        int want;
        want = len_expected.pop_front();
        if (want != int'(len_bits)) begin
          len_errors++;
          if (len_errors < 4) $display("tb_kul_ec: block length %0d, expected %0d", len_bits, want);
        end
        len_checked++;
      end
    end
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "tb_kul_ec: watchdog, seq %0d front %0d queue %0d engine %0d chunk %0d observed %s", dut.seq_q, dut.u_front.front_q, dut.queue_valid, dut.engine_valid, dut.chunk_valid_q, observed);
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus of one picture

  mb_rec_t mbs[MaxMbs];
  coef_blk_t blocks[MaxMbs][$];

  // Macroblocks of an older epoch, sent ahead of the picture and never coded
  epoch_t epoch;
  mb_rec_t stale_mbs[$];
  coef_blk_t stale_blocks[$][$];
  int width_mbs;
  int height_mbs;
  int num_mbs;
  bit p_picture;
  int valid_gap;
  int ready_gap;
  // Share of intra macroblocks in P pictures, in percent
  int p_intra_pct;

  // Conditions seen by the reference encoder
  int seen_full;
  int seen_prefix14;
  int seen_prefix15;
  int seen_prefix16;
  int seen_first_after_ones;
  int seen_suffix_one;
  int seen_only_left;
  int seen_only_up;
  // Intra macroblocks of a P picture that end a pending mb_skip_run, by type
  int seen_intra_after_skip[4];
  int model_blocks;
  int model_mismatches;

  function automatic level_t random_level(int style);
    int magnitude;
    case (style)
      0: magnitude = 1;
      1: magnitude = 1 + $urandom_range(0, 3);
      2: magnitude = 1 + $urandom_range(0, 40);
      default: magnitude = 1 + $urandom_range(0, 3000);
    endcase
    return $urandom_range(0, 1) ? level_t'(magnitude) : level_t'(-magnitude);
  endfunction

  function automatic coef_blk_t make_block(blk_kind_e kind, int index, int density, int style);
    coef_blk_t b;
    int count;
    b = '0;
    b.kind = kind;
    b.index = 5'(index);
    count = (kind == BlkLumaAc || kind == BlkChromaAc) ? 15 : (kind == BlkChromaDc) ? 4 : 16;
    for (int i = 0; i < 16; i++) begin
      if (kind == BlkPcm) b.level[i] = level_t'($urandom_range(0, 255));
      else if (i >= count) b.level[i] = level_t'($urandom_range(0, 7));
      else if ($urandom_range(0, 99) < density) b.level[i] = random_level(style);
      else b.level[i] = '0;
    end
    return b;
  endfunction

  // Blocks of a macroblock in syntax order
  task automatic add_blocks(int addr, int density, int style);
    mb_rec_t r;
    coef_blk_t b;
    r = mbs[addr];
    blocks[addr] = {};
    if (r.mb_type == MbIPcm) begin
      for (int i = 0; i < 24; i++) blocks[addr].push_back(make_block(BlkPcm, i, 0, 0));
    end else if (r.mb_type != MbPSkip) begin
      if (r.mb_type == MbI16x16) begin
        blocks[addr].push_back(make_block(BlkLumaDc, 0, density, style));
        if (r.cbp[3:0] != 0) begin
          for (int i = 0; i < 16; i++) blocks[addr].push_back(make_block(BlkLumaAc, i, density, style));
        end
      end else begin
        for (int i = 0; i < 16; i++) begin
          if (r.cbp[i/4]) blocks[addr].push_back(make_block(BlkLuma4x4, i, density, style));
        end
      end
      if (r.cbp[5:4] != 0) begin
        for (int c = 0; c < 2; c++) blocks[addr].push_back(make_block(BlkChromaDc, c, density, style));
      end
      if (r.cbp[5:4] == 2) begin
        for (int i = 0; i < 8; i++) blocks[addr].push_back(make_block(BlkChromaAc, i, density, style));
      end
    end
    if (blocks[addr].size() != 0) begin
      b = blocks[addr][$];
      b.last = 1'b1;
      blocks[addr][$] = b;
    end
  endtask

  function automatic mb_rec_t random_mb(int addr, int slice_first, int qp);
    mb_rec_t r;
    int pick;
    r = '0;
    r.token.addr = mb_addr_t'(addr);
    r.token.x = mb_x_t'(addr % width_mbs);
    r.token.y = mb_y_t'(addr / width_mbs);
    r.token.slice_first = mb_addr_t'(slice_first);
    r.token.qp = qp_t'(qp);
    r.token.last = (addr == num_mbs - 1);
    pick = $urandom_range(0, 99);
    if (p_picture && p_intra_pct > 0 && $urandom_range(0, 99) < p_intra_pct) begin
      pick = $urandom_range(0, 3);
      r.mb_type = (pick == 0) ? MbI4x4 : (pick == 1) ? MbI8x8 : (pick == 2) ? MbI16x16 : MbIPcm;
    end else if (p_picture) begin
      if (pick < 25) r.mb_type = MbPSkip;
      else if (pick < 45) r.mb_type = MbP16x16;
      else if (pick < 60) r.mb_type = MbP16x8;
      else if (pick < 75) r.mb_type = MbP8x16;
      else if (pick < 93) r.mb_type = MbP8x8;
      else r.mb_type = MbIPcm;
    end else begin
      if (pick < 35) r.mb_type = MbI4x4;
      else if (pick < 60) r.mb_type = MbI8x8;
      else if (pick < 93) r.mb_type = MbI16x16;
      else r.mb_type = MbIPcm;
    end
    r.transform_8x8 = (r.mb_type == MbI8x8) ? 1'b1 : 1'($urandom_range(0, 1));
    r.i16_mode = 2'($urandom_range(0, 3));
    r.chroma_mode = 2'($urandom_range(0, 3));
    r.prev_intra_flag = 16'($urandom);
    for (int i = 0; i < 16; i++) r.rem_intra_mode[i] = 3'($urandom_range(0, 7));
    for (int i = 0; i < 4; i++) begin
      r.mvd[i].x = mv_comp_t'($signed($urandom_range(0, 1100)) - 550);
      r.mvd[i].y = mv_comp_t'($signed($urandom_range(0, 600)) - 300);
      if ($urandom_range(0, 3) == 0) r.mvd[i].x = '0;
    end
    r.cbp = 6'($urandom_range(0, 47));
    if ($urandom_range(0, 5) == 0) r.cbp = '0;
    if (r.mb_type == MbI16x16) r.cbp = {r.cbp[5:4] == 3 ? 2'd2 : r.cbp[5:4], r.cbp[0] ? 4'hf : 4'h0};
    if (r.cbp[5:4] == 3) r.cbp[5:4] = 2'd2;
    r.qp_delta = 7'($signed($urandom_range(0, 51)) - 26);
    if (r.mb_type == MbIPcm || r.mb_type == MbPSkip) r.cbp = '0;
    if (!(r.mb_type inside {MbI4x4, MbI8x8}) && r.cbp[3:0] == 0) r.transform_8x8 = 1'b0;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference encoder

  int ref_luma_tc[MaxMbs][16];
  int ref_chroma_tc[MaxMbs][2][4];
  string expected;

  function automatic string bits_of(longint value, int length);
    string s;
    s = "";
    for (int i = length - 1; i >= 0; i--) s = {s, value[i] ? "1" : "0"};
    return s;
  endfunction

  function automatic string ue(longint value);
    int n;
    n = 0;
    while ((value + 1) >> (n + 1) != 0) n++;
    return {bits_of(0, n), bits_of(value + 1, n + 1)};
  endfunction

  function automatic string se(longint value);
    return (value > 0) ? ue(2 * value - 1) : ue(-2 * value);
  endfunction

  // level_prefix and level_suffix found by walking the decoder's levelCode ranges (9.2.2.1)
  function automatic string level_bits(int code, int suffix_length);
    int start;
    int size;
    for (int prefix = 0; prefix < 32; prefix++) begin
      if (prefix == 14 && suffix_length == 0) size = 4;
      else if (prefix >= 15) size = prefix - 3;
      else size = suffix_length;
      start = ((prefix < 15 ? prefix : 15) << suffix_length);
      if (prefix >= 15 && suffix_length == 0) start += 15;
      if (prefix >= 16) start += (1 << (prefix - 3)) - 4096;
      if (code >= start && code < start + (1 << size)) begin
        if (suffix_length == 0 && prefix == 14) seen_prefix14++;
        if (suffix_length == 0 && prefix == 15) seen_prefix15++;
        if (prefix >= 16) seen_prefix16++;
        return {bits_of(0, prefix), "1", bits_of(code - start, size)};
      end
    end
    $fatal(1, "tb_kul_ec: level code %0d out of range", code);
    return "";
  endfunction

  function automatic string block_bits(coef_blk_t b, int nc, output int total);
    int count;
    int levels[$];
    int positions[$];
    int ones;
    int suffix_length;
    int zeros;
    int zeros_left;
    int table_index;
    int code;
    int magnitude;
    string s;

    count = (b.kind == BlkLumaAc || b.kind == BlkChromaAc) ? 15 : (b.kind == BlkChromaDc) ? 4 : 16;
    for (int i = count - 1; i >= 0; i--) begin
      if (b.level[i] != 0) begin
        levels.push_back(int'(b.level[i]));
        positions.push_back(i);
      end
    end
    total = levels.size();
    ones = 0;
    while (ones < 3 && ones < total && (levels[ones] == 1 || levels[ones] == -1)) ones++;

    if (nc == -1) table_index = 4;
    else if (nc < 2) table_index = 0;
    else if (nc < 4) table_index = 1;
    else if (nc < 8) table_index = 2;
    else table_index = 3;
    s = coeff_token(table_index, total, ones);
    if (s == "") $fatal(1, "tb_kul_ec: no coeff_token for %0d %0d", total, ones);
    if (total == 0) return s;

    for (int i = 0; i < ones; i++) s = {s, levels[i] < 0 ? "1" : "0"};

    suffix_length = (total > 10 && ones < 3) ? 1 : 0;
    if (suffix_length == 1) seen_suffix_one++;
    for (int i = ones; i < total; i++) begin
      code = (levels[i] > 0) ? 2 * levels[i] - 2 : -2 * levels[i] - 1;
      if (i == ones && ones < 3) begin
        code -= 2;
        seen_first_after_ones++;
      end
      s = {s, level_bits(code, suffix_length)};
      magnitude = (levels[i] < 0) ? -levels[i] : levels[i];
      if (suffix_length == 0) suffix_length = 1;
      if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
    end

    zeros = positions[0] + 1 - total;
    if (total < count) begin
      s = {s, (b.kind == BlkChromaDc) ? total_zeros_chroma_dc(total, zeros) : total_zeros(total, zeros)};
    end else begin
      seen_full++;
    end
    zeros_left = zeros;
    for (int i = 0; i < total - 1 && zeros_left > 0; i++) begin
      int run;
      run = positions[i] - positions[i+1] - 1;
      s = {s, run_before(zeros_left, run)};
      zeros_left -= run;
    end
    return s;
  endfunction

  // The C model's block bits, checked against the string encoder above
  function automatic string model_block_bits(coef_blk_t b, int nc, output int total);
    int levels[16];
    byte bits[1024];
    int length;
    int count;
    string own;
    string model;
    own = block_bits(b, nc, total);
    count = (b.kind == BlkLumaAc || b.kind == BlkChromaAc) ? 15 : (b.kind == BlkChromaDc) ? 4 : 16;
    for (int i = 0; i < 16; i++) levels[i] = (i < count) ? int'(b.level[i]) : 0;
    length = kul_cavlc_block(levels, count, nc, bits);
    model = "";
    for (int i = 0; i < length; i++) model = {model, bits[i] != 0 ? "1" : "0"};
    model_blocks++;
    if (model != own) begin
      model_mismatches++;
      if (model_mismatches < 4) $display("tb_kul_ec: model %s, testbench %s", model, own);
    end
    return model;
  endfunction

  function automatic int block_nc(mb_rec_t r, coef_blk_t b);
    int x;
    int y;
    int a;
    int u;
    bit has_a;
    bit has_u;
    int addr;
    addr = r.token.addr;
    if (b.kind == BlkChromaDc) return -1;
    if (b.kind == BlkChromaAc) begin
      int c;
      c = b.index / 4;
      x = b.index % 2;
      y = (b.index % 4) / 2;
      has_a = (x > 0) || (r.token.x > 0 && addr - 1 >= r.token.slice_first);
      has_u = (y > 0) || (r.token.y > 0 && addr - width_mbs >= r.token.slice_first);
      if (has_a) a = (x > 0) ? ref_chroma_tc[addr][c][y*2] : ref_chroma_tc[addr-1][c][y*2+1];
      if (has_u) u = (y > 0) ? ref_chroma_tc[addr][c][x] : ref_chroma_tc[addr-width_mbs][c][2+x];
    end else begin
      int index;
      index = (b.kind == BlkLumaDc) ? 0 : b.index;
      x = (index / 4 % 2) * 2 + index % 2;
      y = (index / 8) * 2 + (index / 2) % 2;
      has_a = (x > 0) || (r.token.x > 0 && addr - 1 >= r.token.slice_first);
      has_u = (y > 0) || (r.token.y > 0 && addr - width_mbs >= r.token.slice_first);
      if (has_a) a = (x > 0) ? ref_luma_tc[addr][y*4+x-1] : ref_luma_tc[addr-1][y*4+3];
      if (has_u) u = (y > 0) ? ref_luma_tc[addr][(y-1)*4+x] : ref_luma_tc[addr-width_mbs][12+x];
    end
    if (has_a && !has_u) seen_only_left++;
    if (has_u && !has_a) seen_only_up++;
    if (has_a && has_u) return (a + u + 1) >> 1;
    if (has_a) return a;
    if (has_u) return u;
    return 0;
  endfunction

  function automatic int cbp_code(int cbp, bit intra);
    for (int i = 0; i < 48; i++) begin
      if (intra && CbpIntra[i] == cbp) return i;
      if (!intra && CbpInter[i] == cbp) return i;
    end
    return -1;
  endfunction

  function automatic string mb_header(mb_rec_t r, int skip_run);
    string s;
    bit intra;
    int i_type;
    int parts;
    s = "";
    intra = r.mb_type inside {MbI4x4, MbI8x8, MbI16x16, MbIPcm};
    case (r.mb_type)
      MbI16x16: i_type = 1 + r.i16_mode + 4 * r.cbp[5:4] + (r.cbp[3:0] != 0 ? 12 : 0);
      MbIPcm: i_type = 25;
      default: i_type = 0;
    endcase
    if (p_picture) s = {s, ue(skip_run)};
    if (!p_picture) s = {s, ue(i_type)};
    else if (intra) s = {s, ue(5 + i_type)};
    else s = {s, ue(r.mb_type == MbP16x8 ? 1 : r.mb_type == MbP8x16 ? 2 : r.mb_type == MbP8x8 ? 3 : 0)};
    if (r.mb_type == MbIPcm) return s;
    if (r.mb_type == MbP8x8) s = {s, "1111"};
    if (r.mb_type inside {MbI4x4, MbI8x8}) s = {s, r.transform_8x8 ? "1" : "0"};
    if (r.mb_type inside {MbI4x4, MbI8x8}) begin
      for (int i = 0; i < (r.mb_type == MbI4x4 ? 16 : 4); i++) begin
        s = {s, r.prev_intra_flag[i] ? "1" : {"0", bits_of(r.rem_intra_mode[i], 3)}};
      end
    end
    if (intra) s = {s, ue(r.chroma_mode)};
    parts = (r.mb_type == MbP16x16) ? 1 : (r.mb_type inside {MbP16x8, MbP8x16}) ? 2 :
        (r.mb_type == MbP8x8) ? 4 : 0;
    for (int i = 0; i < parts; i++) s = {s, se(r.mvd[i].x), se(r.mvd[i].y)};
    if (r.mb_type != MbI16x16) begin
      s = {s, ue(cbp_code(r.cbp, intra))};
      if (!intra && r.cbp[3:0] != 0) s = {s, r.transform_8x8 ? "1" : "0"};
    end
    if (r.cbp != 0 || r.mb_type == MbI16x16) s = {s, se(r.qp_delta)};
    return s;
  endfunction

  // Expected field stream of a picture, markers in brackets
  task automatic reference_picture(int first = 0, int stop = -1);
    int skip_run;
    int total;
    bit open;
    expected = "";
    skip_run = 0;
    open = 0;
    for (int addr = first; addr < ((stop < 0) ? num_mbs : stop); addr++) begin
      mb_rec_t r;
      r = mbs[addr];
      for (int i = 0; i < 16; i++) ref_luma_tc[addr][i] = (r.mb_type == MbIPcm) ? 16 : 0;
      for (int c = 0; c < 2; c++) for (int i = 0; i < 4; i++) ref_chroma_tc[addr][c][i] = (r.mb_type == MbIPcm) ? 16 : 0;
      if (r.token.addr == r.token.slice_first) begin
        if (open) begin
          if (skip_run > 0) expected = {expected, ue(skip_run)};
          if (skip_run > 0) expected = {expected, $sformatf("[E%0d]", addr - 1)};
          expected = {expected, "[X]"};
        end
        expected = {expected, $sformatf("[S%0d.%0d]", r.token.qp, addr)};
        open = 1;
        skip_run = 0;
      end else if (skip_run > 0) begin
        expected = {expected, $sformatf("[E%0d]", addr - 1)};
      end
      if (r.mb_type == MbPSkip) begin
        skip_run++;
        if (r.token.last) begin
          expected = {expected, ue(skip_run), $sformatf("[E%0d][X]", addr)};
          open = 0;
        end
        continue;
      end
      if (p_picture && skip_run > 0) begin
        case (r.mb_type)
          MbI4x4: seen_intra_after_skip[0]++;
          MbI8x8: seen_intra_after_skip[1]++;
          MbI16x16: seen_intra_after_skip[2]++;
          MbIPcm: seen_intra_after_skip[3]++;
          default: ;
        endcase
      end
      expected = {expected, mb_header(r, skip_run)};
      skip_run = 0;
      if (r.mb_type == MbIPcm) begin
        expected = {expected, "[A]"};
        foreach (blocks[addr][k]) begin
          for (int i = 0; i < 16; i++) expected = {expected, bits_of(blocks[addr][k].level[i], 8)};
        end
      end else begin
        foreach (blocks[addr][k]) begin
          coef_blk_t b;
          int nc;
          b = blocks[addr][k];
          nc = block_nc(r, b);
          expected = {expected, model_block_bits(b, nc, total)};
          if (b.kind == BlkChromaAc) begin
            ref_chroma_tc[addr][b.index/4][b.index%4] = total;
          end else if (b.kind != BlkChromaDc && b.kind != BlkLumaDc) begin
            int x;
            int y;
            x = (b.index / 4 % 2) * 2 + b.index % 2;
            y = (b.index / 8) * 2 + (b.index / 2) % 2;
            ref_luma_tc[addr][y*4+x] = total;
          end
        end
      end
      expected = {expected, $sformatf("[E%0d]", addr)};
      if (r.token.last) begin
        expected = {expected, "[X]"};
        open = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Drivers and monitor

  string observed;
  int mb_end_cycles[$];

  // Fields after a picture start up to the new epoch's first FieldSliceStart. Only fields
  // that carry an older epoch can be told apart and dropped by kul_nal.
  bit watch_start;
  epoch_t watch_epoch;
  int split_at;
  int tagged_fields;
  int untagged_fields;

  // Inputs change at the falling edge, and ready is sampled there too
  task automatic drive_records();
    for (int addr = -stale_mbs.size(); addr < num_mbs; addr++) begin
      @(negedge clk);
      while ($urandom_range(0, 99) < valid_gap) begin
        rec_valid = 1'b0;
        @(negedge clk);
      end
      rec = (addr < 0) ? stale_mbs[addr+stale_mbs.size()] : mbs[addr];
      rec_valid = 1'b1;
      while (!rec_ready) @(negedge clk);
      @(posedge clk);
    end
    @(negedge clk);
    rec_valid = 1'b0;
  endtask

  task automatic drive_blocks();
    coef_blk_t queue[$];
    for (int addr = -stale_mbs.size(); addr < num_mbs; addr++) begin
      queue = (addr < 0) ? stale_blocks[addr+stale_mbs.size()] : blocks[addr];
      foreach (queue[k]) begin
        @(negedge clk);
        while ($urandom_range(0, 99) < valid_gap) begin
          blk_valid = 1'b0;
          @(negedge clk);
        end
        blk = queue[k];
        blk_valid = 1'b1;
        while (!blk_ready) @(negedge clk);
        @(posedge clk);
      end
    end
    @(negedge clk);
    blk_valid = 1'b0;
  endtask

  bit monitor_on;
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && monitor_on) begin
      if (watch_start && split_at < 0) begin
        if (out.kind == FieldSliceStart && epoch_t'(out.bits[24:22]) == watch_epoch) begin
          split_at = observed.len();
        end else if ((out.kind == FieldMbEnd && epoch_t'(out.bits[18:16]) != watch_epoch) ||
                     (out.kind == FieldSliceStart && epoch_t'(out.bits[24:22]) != watch_epoch)) begin
          tagged_fields++;
        end else begin
          untagged_fields++;
        end
      end
      case (out.kind)
        FieldData: begin
          if (out.len == 0) begin
            if (out.bits != 1) $error("tb_kul_ec: empty data field without the align flag");
            observed = {observed, "[A]"};
          end else begin
            if (out.len > 32) $error("tb_kul_ec: field longer than 32 bits");
            if (out.len < 32 && (out.bits >> out.len) != 0) $error("tb_kul_ec: field not right-aligned");
            observed = {observed, bits_of(out.bits, out.len)};
          end
        end
        FieldSliceStart: observed = {observed, $sformatf("[S%0d.%0d]", out.bits[21:16], out.bits[15:0])};
        FieldMbEnd: begin
          observed = {observed, $sformatf("[E%0d]", out.bits[15:0])};
          mb_end_cycles.push_back(cycle);
        end
        default: observed = {observed, "[X]"};
      endcase
    end
  end

  // After a stop kul_nal drops every field, so it is always ready until the next picture
  bit drain_ready;

  always @(negedge clk) begin
    if (!rst_n) out_ready = 1'b0;
    else out_ready = drain_ready || ($urandom_range(0, 99) >= ready_gap);
  end

  function automatic int count_markers(string s, string marker);
    int n;
    n = 0;
    for (int i = 0; i + marker.len() <= s.len(); i++) begin
      if (s.substr(i, i + marker.len() - 1) == marker) n++;
    end
    return n;
  endfunction

  task automatic run_picture(output bit pass);
    int slice_markers;
    observed = "";
    mb_end_cycles = {};
    reference_picture();
    slice_markers = count_markers(expected, "[X]");
    @(negedge clk);
    pic.p_pic = p_picture;
    pic.width_mbs = 9'(width_mbs);
    pic.height_mbs = 9'(height_mbs);
    pic.num_mbs = 16'(num_mbs);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
    fork
      drive_records();
      drive_blocks();
    join
    while (count_markers(observed, "[X]") < slice_markers) @(posedge clk);
    repeat (20) @(posedge clk);
    pass = (observed == expected);
    if (!pass) begin
      int i;
      i = 0;
      while (i < observed.len() && i < expected.len() && observed[i] == expected[i]) i++;
      $display("tb_kul_ec: mismatch at %0d of %0d/%0d", i, observed.len(), expected.len());
      $display("  expected ...%s", expected.substr(i < 60 ? 0 : i - 60, i + 60 < expected.len() ? i + 60 : expected.len() - 1));
      $display("  observed ...%s", observed.substr(i < 60 ? 0 : i - 60, i + 60 < observed.len() ? i + 60 : observed.len() - 1));
    end
  endtask

  // Length-stage blocks whose last level lies one below, at and one above the first
  // levelCode of every escape prefix, for each suffixLength. The levels ahead of it raise
  // suffixLength by one each, and a first level above 3 takes it from 0 to 2.
  task automatic send_escape_lengths(output int blocks, output bit walk_ok);
    blocks = 0;
    walk_ok = 1'b1;
    for (int s = 0; s <= 6; s++) begin
      for (int prefix = (s == 0) ? 14 : 15; prefix <= 19; prefix++) begin
        int start;
        start = (prefix < 15 ? prefix : 15) << s;
        if (prefix >= 15 && s == 0) start += 15;
        if (prefix >= 16) start += (1 << (prefix - 3)) - 4096;
        for (int code = start - 1; code <= start + 1; code++) begin
          int coded[$];
          int levels[16];
          int target;
          int suffix_length;
          byte bits[1024];

          // Leading levels, then the target, whose code drops by 2 when it comes first
          if (s == 1) coded.push_back(2);
          for (int k = 2; k <= s; k++) coded.push_back(100);
          target = (coded.size() == 0) ? code + 2 : code;
          coded.push_back((target % 2 == 0) ? target / 2 + 1 : -(target + 1) / 2);

          // suffixLength at the target, by the rule of the reference encoder above
          suffix_length = 0;
          for (int k = 0; k + 1 < coded.size(); k++) begin
            int magnitude;
            magnitude = (coded[k] < 0) ? -coded[k] : coded[k];
            if (suffix_length == 0) suffix_length = 1;
            if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) suffix_length++;
          end
          if (suffix_length != s) walk_ok = 1'b0;

          levels = '{default: 0};
          for (int k = 0; k < coded.size(); k++) levels[15-k] = coded[k];
          len_expected.push_back(kul_cavlc_block(levels, 16, 0, bits));
          @(negedge clk);
          len_valid = 1'b1;
          for (int i = 0; i < 16; i++) len_levels[i] = level_t'(levels[i]);
          len_max = 5'd16;
          len_nc = '0;
          blocks++;
        end
      end
    end
    @(negedge clk);
    len_valid = 1'b0;
  endtask

  task automatic report(string name, bit pass);
    if (pass) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL", name);
    if (!pass) failures++;
  endtask

  function automatic void new_picture(int width, int height, bit p);
    width_mbs = width;
    height_mbs = height;
    num_mbs = width * height;
    p_picture = p;
  endfunction

  function automatic void clear_seen();
    seen_full = 0;
    seen_prefix14 = 0;
    seen_prefix15 = 0;
    seen_prefix16 = 0;
    seen_first_after_ones = 0;
    seen_suffix_one = 0;
    seen_only_left = 0;
    seen_only_up = 0;
  endfunction

  // One inter macroblock around a single chosen 4x4 block
  function automatic void single_block_picture(level_t levels[16]);
    new_picture(1, 1, 1'b1);
    mbs[0] = '0;
    mbs[0].token.last = 1'b1;
    mbs[0].token.qp = 6'd26;
    mbs[0].mb_type = MbP16x16;
    mbs[0].cbp = 6'd1;
    blocks[0] = {};
    for (int i = 0; i < 4; i++) begin
      coef_blk_t b;
      b = '0;
      b.kind = BlkLuma4x4;
      b.index = 5'(i);
      if (i == 0) for (int k = 0; k < 16; k++) b.level[k] = levels[k];
      b.last = (i == 3);
      blocks[0].push_back(b);
    end
  endfunction

  // A restart or a stop while macroblocks of the old epoch are still arriving. The old
  // records go first, the epoch moves on after cut_record of them were taken, and the
  // records of the new epoch follow. With a stop the remaining old blocks wait until the
  // next picture has started, as they can at the top level. The next picture cannot start
  // within a few cycles of a stop, because the stopped picture's bytes must be written
  // first, so we give it at least 40.
  mb_rec_t cut_mbs[$];
  coef_blk_t cut_blocks[$][$];
  string expected_old;
  string observed_old;
  int records_taken;
  bit pause_at_cut;
  bit cut_seen;
  bit start_seen;

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) records_taken++;
  end

  task automatic send_record(mb_rec_t r);
    @(negedge clk);
    while ($urandom_range(0, 99) < valid_gap) begin
      rec_valid = 1'b0;
      @(negedge clk);
    end
    rec = r;
    rec_valid = 1'b1;
    while (!rec_ready) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic send_block(coef_blk_t b);
    @(negedge clk);
    while ($urandom_range(0, 99) < valid_gap) begin
      blk_valid = 1'b0;
      @(negedge clk);
    end
    blk = b;
    blk_valid = 1'b1;
    while (!blk_ready) @(negedge clk);
    @(posedge clk);
  endtask

  task automatic run_epoch_cut(int cut_record, int first, bit old_p, bit new_p, bit stop,
                               output bit pass, input bit close = 1'b0);
    int slice_markers;
    int prefix;
    observed = "";
    observed_old = "";
    records_taken = 0;
    cut_seen = 1'b0;
    start_seen = 1'b0;
    p_picture = new_p;
    reference_picture(first);
    slice_markers = count_markers(expected, "[X]");
    @(negedge clk);
    pic.p_pic = old_p;
    pic.width_mbs = 9'(width_mbs);
    pic.height_mbs = 9'(height_mbs);
    pic.num_mbs = 16'(num_mbs);
    pic_start = 1'b1;
    @(negedge clk);
    pic_start = 1'b0;
    fork
      begin
        foreach (cut_mbs[i]) begin
          send_record(cut_mbs[i]);
          if (pause_at_cut && i == cut_record) begin
            @(negedge clk);
            rec_valid = 1'b0;
            wait (cut_seen);
          end
        end
        @(negedge clk);
        rec_valid = 1'b0;
        wait (cut_seen && (!stop || start_seen));
        for (int addr = first; addr < num_mbs; addr++) send_record(mbs[addr]);
        @(negedge clk);
        rec_valid = 1'b0;
      end
      begin
        foreach (cut_blocks[i]) begin
          foreach (cut_blocks[i][k]) begin
            if (stop && cut_seen && !start_seen) begin
              @(negedge clk);
              blk_valid = 1'b0;
              wait (start_seen);
            end
            send_block(cut_blocks[i][k]);
          end
        end
        @(negedge clk);
        blk_valid = 1'b0;
        wait (cut_seen && (!stop || start_seen));
        for (int addr = first; addr < num_mbs; addr++) begin
          foreach (blocks[addr][k]) send_block(blocks[addr][k]);
        end
        @(negedge clk);
        blk_valid = 1'b0;
      end
      begin
        wait (records_taken > cut_record);
        repeat ($urandom_range(0, 12)) @(negedge clk);
        @(negedge clk);
        epoch = epoch + epoch_t'(1);
        cut_seen = 1'b1;
        if (stop) begin
          if (close) begin
            repeat ($urandom_range(1, 8)) @(negedge clk);
          end else begin
            drain_ready = 1'b1;
            repeat ($urandom_range(40, 100)) @(negedge clk);
            drain_ready = 1'b0;
          end
          observed_old = observed;
          observed = "";
          watch_epoch = epoch;
          split_at = -1;
          tagged_fields = 0;
          untagged_fields = 0;
          watch_start = close;
          pic.p_pic = new_p;
          pic_start = 1'b1;
          @(negedge clk);
          pic_start = 1'b0;
          start_seen = 1'b1;
        end
      end
    join
    while (count_markers(observed, "[X]") < slice_markers) @(posedge clk);
    repeat (20) @(posedge clk);
    watch_start = 1'b0;

    // Old-epoch fields that carry their epoch may come before the new slice
    if (close && split_at >= 0) observed = observed.substr(split_at, observed.len() - 1);
    if (close && (split_at < 0 || untagged_fields != 0)) begin
      $display("tb_kul_ec: %0d fields without an epoch and %0d with an older one after the start",
               untagged_fields, tagged_fields);
      observed = {"[untagged]", observed};
    end

    // Without a picture start the old fields end where the new slice starts
    if (!stop) begin
      prefix = observed.len() - expected.len();
      if (prefix >= 0) begin
        observed_old = observed.substr(0, prefix - 1);
        observed = observed.substr(prefix, observed.len() - 1);
      end
    end
    pass = (observed == expected) && (observed_old.len() <= expected_old.len()) &&
        (observed_old.len() == 0 || expected_old.substr(0, observed_old.len() - 1) == observed_old);
    if (!pass) begin
      $display("tb_kul_ec: epoch cut after record %0d, new epoch from %0d, stop %0d", cut_record,
               first, stop);
      $display("  old expected %s", expected_old);
      $display("  old observed %s", observed_old);
      $display("  new expected %s", expected);
      $display("  new observed %s", observed);
    end
  endtask

  int failures;

  initial begin
    bit pass;
    level_t levels[16];
    string worked;

    failures = 0;
    p_intra_pct = 0;
    cycle = 0;
    monitor_on = 1'b1;
    rst_n = 1'b0;
    epoch = '0;
    pic = '0;
    pic_start = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    blk_valid = 1'b0;
    blk = '0;
    len_valid = 1'b0;
    len_levels = '0;
    len_max = 5'd16;
    len_nc = '0;
    valid_gap = 0;
    ready_gap = 0;
    void'($urandom(32'h5eed_0ec0));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Worked example of the reference notes in the first block of a lone P_L0_16x16
    // macroblock. Header 1 1 1 1 011 0 1, then block 0 at nC 0: coeff_token 0000000110,
    // sign 1, levels 0001 0010 00010 111, total_zeros 0011, run_before 00. Blocks 1 and 2
    // see only the left or only the upper block 0 (nC 5, 1111), block 3 has nC 0 (1).
    levels = '{default: 0};
    levels[0] = -2;
    levels[1] = 4;
    levels[2] = 3;
    levels[3] = -3;
    levels[6] = -1;
    single_block_picture(levels);
    worked = {"[S26.0]", "1", "1", "1", "1", "011", "0", "1",
              "0000000110", "1", "0001", "0010", "00010", "111", "0011", "00",
              "1111", "1111", "1", "[E0][X]"};
    run_picture(pass);
    report("worked_example", pass && expected == worked && observed == worked);

    // Sixteen nonzero coefficients, total_zeros absent
    clear_seen();
    for (int i = 0; i < 16; i++) levels[i] = (i % 3 == 0) ? -level_t'(i + 2) : level_t'(i % 2 + 1);
    single_block_picture(levels);
    run_picture(pass);
    report("sixteen_coefficients", pass && seen_full > 0);

    // Escapes at suffixLength 0: levelCode 14 to 29 takes prefix 14, 30 and up prefix 15
    clear_seen();
    levels = '{default: 0};
    levels[0] = 2;
    levels[1] = 9;
    single_block_picture(levels);
    run_picture(pass);
    begin
      bit first_pass;
      first_pass = pass && seen_prefix14 > 0;
      clear_seen();
      levels = '{default: 0};
      levels[0] = -40;
      levels[2] = 17;
      single_block_picture(levels);
      run_picture(pass);
      report("escape_prefix_14", first_pass);
      report("escape_prefix_15", pass && seen_prefix15 > 0);
    end

    clear_seen();
    levels = '{default: 0};
    levels[0] = 3000;
    levels[1] = -2500;
    levels[3] = 1;
    single_block_picture(levels);
    run_picture(pass);
    report("escape_prefix_16", pass && seen_prefix16 > 0);

    // First level after fewer than three trailing ones
    clear_seen();
    levels = '{default: 0};
    levels[0] = 2;
    levels[4] = -1;
    levels[7] = 1;
    single_block_picture(levels);
    run_picture(pass);
    report("first_level_after_ones", pass && seen_first_after_ones > 0);

    // suffixLength starts at 1 above ten coefficients with fewer than three trailing ones
    clear_seen();
    for (int i = 0; i < 16; i++) levels[i] = (i < 12) ? level_t'(i + 2) : '0;
    levels[11] = 1;
    single_block_picture(levels);
    run_picture(pass);
    report("suffix_length_one", pass && seen_suffix_one > 0);

    // nC with one neighbour: a row of macroblocks and a column split into slices
    clear_seen();
    new_picture(4, 3, 1'b0);
    for (int addr = 0; addr < num_mbs; addr++) begin
      mbs[addr] = random_mb(addr, (addr >= 6) ? 6 : 0, 30);
      mbs[addr].mb_type = MbI4x4;
      mbs[addr].cbp = 6'h2f;
      add_blocks(addr, 50, 1);
    end
    run_picture(pass);
    report("nc_one_neighbour", pass && seen_only_left > 0 && seen_only_up > 0);

    // Random pictures with slices, backpressure and gaps
    begin
      bit all_pass;
      all_pass = 1'b1;
      for (int picture = 0; picture < 24; picture++) begin
        int slice_first;
        new_picture($urandom_range(1, MaxWidth), $urandom_range(1, 4), picture % 2);
        valid_gap = $urandom_range(0, 30);
        ready_gap = $urandom_range(0, 50);
        slice_first = 0;
        for (int addr = 0; addr < num_mbs; addr++) begin
          if (addr > 0 && $urandom_range(0, 9) == 0) slice_first = addr;
          mbs[addr] = random_mb(addr, slice_first, $urandom_range(0, 51));
          add_blocks(addr, $urandom_range(5, 100), $urandom_range(0, 3));
        end
        run_picture(pass);
        all_pass &= pass;
      end
      valid_gap = 0;
      ready_gap = 0;
      report("random_pictures", all_pass);
    end

    // Records of an older epoch are taken with their blocks and give no field
    new_picture(5, 2, 1'b1);
    valid_gap = 10;
    ready_gap = 20;
    epoch = 3'd1;
    for (int addr = 0; addr < 4; addr++) begin
      mbs[addr] = random_mb(addr + 3, 3, 20);
      add_blocks(addr, 60, 0);
      stale_mbs.push_back(mbs[addr]);
      stale_blocks.push_back(blocks[addr]);
    end
    for (int addr = 0; addr < num_mbs; addr++) begin
      mbs[addr] = random_mb(addr, (addr >= 4) ? 4 : 0, 24);
      mbs[addr].token.epoch = epoch;
      add_blocks(addr, 40, 0);
    end
    run_picture(pass);
    report("older_epoch_dropped", pass);
    stale_mbs = {};
    stale_blocks = {};
    epoch = '0;
    valid_gap = 0;
    ready_gap = 0;

    // Densest macroblock: 384 coefficients, measured over a run of such macroblocks
    begin
      int cycles;
      new_picture(8, 1, 1'b0);
      for (int addr = 0; addr < num_mbs; addr++) begin
        mbs[addr] = random_mb(addr, 0, 20);
        mbs[addr].mb_type = (addr % 2) ? MbI4x4 : MbI16x16;
        mbs[addr].cbp = 6'h2f;
        add_blocks(addr, 100, 1);
      end
      run_picture(pass);
      cycles = (mb_end_cycles[num_mbs-1] - mb_end_cycles[1]) / (num_mbs - 2);
      $display("tb_kul_ec: densest macroblock takes %0d cycles", cycles);
      report("densest_macroblock", pass && cycles <= 240);
    end

    // Block lengths, one block a cycle, against the C model
    len_checked = 0;
    len_errors = 0;
    for (int n = 0; n < 3000; n++) begin
      coef_blk_t b;
      int levels[16];
      byte bits[1024];
      int count;
      int nc;
      blk_kind_e kind;
      kind = (n % 4 == 0) ? BlkChromaDc : (n % 4 == 1) ? BlkLumaAc : BlkLuma4x4;
      b = make_block(kind, 0, $urandom_range(0, 100), $urandom_range(0, 3));
      count = (kind == BlkLumaAc) ? 15 : (kind == BlkChromaDc) ? 4 : 16;
      nc = (kind == BlkChromaDc) ? -1 : $urandom_range(0, 16);
      for (int i = 0; i < 16; i++) levels[i] = (i < count) ? int'(b.level[i]) : 0;
      len_expected.push_back(kul_cavlc_block(levels, count, nc, bits));
      @(negedge clk);
      len_valid = 1'b1;
      len_levels = b.level;
      len_max = 5'(count);
      len_nc = 6'(nc);
    end
    @(negedge clk);
    len_valid = 1'b0;
    repeat (10) @(negedge clk);
    report("block_length", len_checked == 3000 && len_errors == 0 && len_expected.size() == 0);

    // Block lengths at the escape boundaries, 108 blocks
    begin
      int blocks;
      bit walk_ok;
      len_checked = 0;
      len_errors = 0;
      send_escape_lengths(blocks, walk_ok);
      repeat (10) @(negedge clk);
      report("block_length_escapes", walk_ok && blocks == 108 && len_checked == blocks &&
             len_errors == 0 && len_expected.size() == 0);
    end

    // Intra macroblocks of every type in P pictures, after runs of skipped macroblocks
    begin
      bit all_pass;
      mb_type_e order[12];
      all_pass = 1'b1;
      seen_intra_after_skip = '{default: 0};
      order = '{MbPSkip, MbPSkip, MbI4x4, MbPSkip, MbI8x8, MbPSkip, MbPSkip, MbPSkip, MbI16x16,
                MbPSkip, MbIPcm, MbI16x16};
      new_picture(4, 3, 1'b1);
      for (int addr = 0; addr < num_mbs; addr++) begin
        mbs[addr] = random_mb(addr, (addr >= 7) ? 7 : 0, 28);
        mbs[addr].mb_type = order[addr];
        mbs[addr].transform_8x8 = (order[addr] == MbI8x8);
        if (order[addr] inside {MbPSkip, MbIPcm}) mbs[addr].cbp = '0;
        if (order[addr] == MbI16x16) mbs[addr].cbp = (addr == 8) ? 6'h0f : 6'h20;
        add_blocks(addr, 40, 1);
      end
      run_picture(pass);
      all_pass &= pass;
      p_intra_pct = 40;
      valid_gap = 15;
      ready_gap = 25;
      for (int picture = 0; picture < 12; picture++) begin
        int slice_first;
        new_picture($urandom_range(1, MaxWidth), $urandom_range(1, 4), 1'b1);
        slice_first = 0;
        for (int addr = 0; addr < num_mbs; addr++) begin
          if (addr > 0 && $urandom_range(0, 7) == 0) slice_first = addr;
          mbs[addr] = random_mb(addr, slice_first, $urandom_range(0, 51));
          add_blocks(addr, $urandom_range(5, 100), $urandom_range(0, 3));
        end
        run_picture(pass);
        all_pass &= pass;
      end
      p_intra_pct = 0;
      valid_gap = 0;
      ready_gap = 0;
      $display("tb_kul_ec: intra after a pending skip run: I4x4 %0d, I8x8 %0d, I16x16 %0d, I_PCM %0d",
               seen_intra_after_skip[0], seen_intra_after_skip[1], seen_intra_after_skip[2],
               seen_intra_after_skip[3]);
      report("p_intra_types", all_pass && seen_intra_after_skip[0] > 0 &&
             seen_intra_after_skip[1] > 0 && seen_intra_after_skip[2] > 0 &&
             seen_intra_after_skip[3] > 0);
    end

    // A slice restart and a stop in the middle of a picture, at random points, then a
    // stop with the next picture starting 1 to 8 cycles after it and the output held back
    for (int cut_kind = 0; cut_kind < 3; cut_kind++) begin
      bit stop;
      bit close;
      bit all_pass;
      stop = (cut_kind != 0);
      close = (cut_kind == 2);
      all_pass = 1'b1;
      valid_gap = 10;
      ready_gap = 20;
      for (int trial = 0; trial < 16; trial++) begin
        int old_count;
        int first;
        int cut_record;
        bit old_p;
        new_picture($urandom_range(2, MaxWidth), $urandom_range(2, 4), 1'b1);
        old_p = (trial % 4 != 3);
        p_picture = old_p;
        old_count = $urandom_range(3, num_mbs - 1);
        cut_record = $urandom_range(1, old_count - 1);
        first = stop ? 0 : $urandom_range(1, cut_record);
        for (int addr = 0; addr < old_count; addr++) begin
          mbs[addr] = random_mb(addr, 0, $urandom_range(10, 40));
          mbs[addr].token.epoch = epoch;
          add_blocks(addr, $urandom_range(5, 80), $urandom_range(0, 2));
        end

        // A skipped macroblock whose end is held back when the epoch moves on, with the
        // next record only after it
        pause_at_cut = (trial % 4 == 1) && old_p && !close;
        if (pause_at_cut) begin
          mbs[cut_record].mb_type = MbPSkip;
          mbs[cut_record].cbp = '0;
          mbs[cut_record].transform_8x8 = 1'b0;
          blocks[cut_record] = {};
        end
        reference_picture(0, old_count);
        expected_old = expected;
        cut_mbs = {};
        cut_blocks = {};
        for (int addr = 0; addr < old_count; addr++) begin
          cut_mbs.push_back(mbs[addr]);
          cut_blocks.push_back(blocks[addr]);
        end
        p_picture = stop ? (trial % 2 == 1) : old_p;
        for (int addr = first; addr < num_mbs; addr++) begin
          mbs[addr] = random_mb(addr, first, $urandom_range(10, 40));
          mbs[addr].token.epoch = epoch + epoch_t'(1);
          add_blocks(addr, $urandom_range(5, 80), $urandom_range(0, 2));
        end
        run_epoch_cut(cut_record, first, old_p, p_picture, stop, pass, close);
        all_pass &= pass;
      end
      valid_gap = 0;
      ready_gap = 0;
      report(close ? "stop_close_start" : stop ? "stop_mid_picture" : "restart_mid_picture",
             all_pass);
    end
    cut_mbs = {};
    cut_blocks = {};
    pause_at_cut = 1'b0;

    report("model_agreement", model_blocks > 0 && model_mismatches == 0);
    $display("tb_kul_ec: %0d blocks checked against the C model", model_blocks);

    if (failures != 0) $fatal(1, "tb_kul_ec: %0d tests failed", failures);
    $finish;
  end

endmodule
