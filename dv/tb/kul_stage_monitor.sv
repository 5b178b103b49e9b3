// Stage scoreboard of the frame encoder against the reference model's stage traces
`ifndef KUL_STAGE_DUT
`define KUL_STAGE_DUT $root.tb_enc_top.u_dut
`endif

// The monitor reads only the struct fields that the traces hold
/* verilator lint_off UNUSEDSIGNAL */
module kul_stage_monitor;
  import kul_pkg::*;

  import "DPI-C" function int kul_trace_load(input string dir);
  import "DPI-C" function int kul_trace_has(
    input string stage,
    input int pic,
    input int addr
  );
  import "DPI-C" function int kul_trace_int(
    input string stage,
    input int pic,
    input int addr,
    input string key,
    output int value
  );
  import "DPI-C" function int kul_trace_list(
    input string stage,
    input int pic,
    input int addr,
    input string key,
    output int values[32],
    output byte known[32]
  );
  import "DPI-C" function int kul_trace_hex(
    input string stage,
    input int pic,
    input int addr,
    input string key,
    output byte data[512],
    output byte known[512]
  );

  typedef enum logic [3:0] {
    ChPic,
    ChSrc,
    ChIme,
    ChIpe,
    ChFme,
    ChFinal,
    ChEcRec,
    ChEcBlk,
    ChEcBits,
    ChCommit,
    ChDbfIn,
    ChWb,
    NumChannels
  } channel_e;

  localparam int MaxReports = 8;

  // Channel names and the unit that drives each channel
  string channel_name[NumChannels] = '{
      "pic",
      "src",
      "ime",
      "ipe",
      "fme",
      "final",
      "ec_rec",
      "ec_blk",
      "ec_bits",
      "commit",
      "dbf_in",
      "wb"
  };
  string channel_unit[NumChannels] = '{
      "kul_mb_ctrl",
      "kul_fetch",
      "kul_ime",
      "kul_ipe",
      "kul_fme",
      "kul_rec",
      "kul_rec",
      "kul_rec",
      "kul_ec",
      "kul_nal",
      "kul_rec",
      "kul_dbf"
  };

  wire clk = `KUL_STAGE_DUT.clk_i;
  wire rst_n = `KUL_STAGE_DUT.rst_ni;

  bit enabled;
  string trace_dir;
  longint unsigned cycle;
  int pic_index;
  int width_mbs;
  int height_mbs;

  // Results per channel
  int traffic[NumChannels];
  int units_seen[NumChannels];
  int units_expected[NumChannels];
  int mismatches[NumChannels];
  int bad_units[NumChannels];
  int reports[NumChannels];
  int first_pic[NumChannels];
  int first_addr[NumChannels];
  longint unsigned first_cycle[NumChannels];
  string first_text[NumChannels];
  bit unit_bad;
  bit diverged;

  // A macroblock on a beat channel spans several beats, so its count and bad flag are
  // carried between cycles
  int beat_count[NumChannels];
  bit carried_bad[NumChannels];

  // A macroblock of an epoch that a restart or a stop ends is dropped at kul_ec and kul_nal
  // but still crosses the channels before them. Units on those channels are therefore held
  // until kul_nal commits their address: a unit of the committing epoch is then counted and
  // its mismatches reported, a unit of another epoch is counted as dropped.
  typedef struct {
    int id;
    channel_e ch;
    int epoch;
    int addr;
    longint unsigned cycle;
    bit bad;
    int fields;
  } held_t;

  typedef struct {
    int id;
    string text;
  } held_text_t;

  held_t held[$];
  held_text_t held_texts[$];
  int committed[int];
  int next_hold;
  bit holding[NumChannels];
  int hold_id[NumChannels];
  int hold_epoch[NumChannels];
  int hold_addr[NumChannels];
  longint unsigned hold_cycle[NumChannels];
  int hold_fields[NumChannels];
  int dropped[NumChannels];

  // Coefficient blocks carry no address. Each group up to its last block belongs to the next
  // record on the kul_ec record channel that has blocks, in order. After a stop the blocks
  // of a dropped macroblock can still drain into kul_ec after the next picture has
  // started, so the pairing runs through the stopped attempt and across picture starts,
  // and a group whose record came before the current picture started is counted as
  // dropped.
  typedef struct {
    int epoch;
    int addr;
    bit compare;
  } blk_owner_t;

  coef_blk_t blocks[$];
  int group_sizes[$];
  int group_count;
  blk_owner_t blk_owners[$];
  int stale_groups;

  // FieldSliceStart is checked with the macroblock that follows it
  bit slice_pending;
  int slice_pending_addr;
  int slice_pending_qp;

  // Bit fields from kul_ec, gathered per macroblock up to its FieldMbEnd
  bit field_bits[$];

  // kul_nal, not kul_ec, writes the I_PCM alignment zeros, so the monitor inserts them where
  // kul_ec asked for them before comparing with the trace, which counts them
  int align_at;

  // Reconstruction write commands waiting for their beats
  typedef struct {
    longint addr;
    int beats;
  } write_cmd_t;

  write_cmd_t write_cmds[$];
  int write_beat;

  // The model codes a stopped picture twice, first as the attempt that the stop cuts and
  // then as the recovery IDR picture, and traces only the second. The monitor therefore
  // skips the first start of that picture and gives the recovery its number.
  int stop_pic;
  bit attempt;
  bit attempt_done;
  bit attempt_stopped;
  longint unsigned attempt_cycle;
  bit stray_stop;

  initial begin
    enabled = 1'b0;
    diverged = 1'b0;
    cycle = 0;
    pic_index = -1;
    width_mbs = 0;
    height_mbs = 0;
    write_beat = 0;
    align_at = -1;
    next_hold = 0;
    stop_pic = -1;
    attempt = 1'b0;
    attempt_done = 1'b0;
    attempt_stopped = 1'b0;
    attempt_cycle = 0;
    stray_stop = 1'b0;
    group_count = 0;
    stale_groups = 0;
    slice_pending = 1'b0;
    slice_pending_addr = 0;
    slice_pending_qp = 0;
    for (int ch = 0; ch < int'(NumChannels); ch++) begin
      holding[ch] = 1'b0;
      hold_id[ch] = 0;
      hold_epoch[ch] = 0;
      hold_addr[ch] = 0;
      hold_cycle[ch] = 0;
      hold_fields[ch] = 0;
      dropped[ch] = 0;
      traffic[ch] = 0;
      units_seen[ch] = 0;
      units_expected[ch] = 0;
      mismatches[ch] = 0;
      bad_units[ch] = 0;
      reports[ch] = 0;
      first_pic[ch] = -1;
      first_addr[ch] = -1;
      first_cycle[ch] = 0;
      first_text[ch] = "";
      beat_count[ch] = 0;
      carried_bad[ch] = 1'b0;
    end
    if ($value$plusargs("trace=%s", trace_dir)) begin
      if (kul_trace_load(trace_dir) == 10) begin
        enabled  = 1'b1;
        stop_pic = stopped_picture(trace_dir);
        $display("kul_stage_monitor: stage traces from %s", trace_dir);
      end else begin
        $display("kul_stage_monitor: ERROR cannot read the stage traces in %s", trace_dir);
        $display("TEST stage_traces FAIL");
      end
    end
  end

  // The model's cut points of the stopped picture, one line each, start with its number
  function automatic int stopped_picture(string dir);
    int fd;
    int pic;
    fd = $fopen({dir, "/stops.txt"}, "r");
    if (fd == 0) return -1;
    if ($fscanf(fd, "%d", pic) != 1) pic = -1;
    $fclose(fd);
    return pic;
  endfunction

  // Mismatch bookkeeping

  function automatic void report(channel_e ch, int addr, string text, longint unsigned seen_cycle);
    mismatches[ch]++;
    // The first divergence is printed at once, because a run that ends in $fatal skips
    // the final block
    if (first_pic[ch] < 0) begin
      first_pic[ch]   = pic_index;
      first_addr[ch]  = addr;
      first_cycle[ch] = seen_cycle;
      first_text[ch]  = text;
      if (!diverged) $display("kul_stage_monitor: first divergence on %s", text);
      diverged = 1'b1;
    end
    if (first_pic[ch] == pic_index && first_addr[ch] == addr && reports[ch] < MaxReports) begin
      reports[ch]++;
      $display("kul_stage_monitor: mismatch on %s", text);
    end
  endfunction

  function automatic void mismatch(channel_e ch, int addr, string name, string expected,
                                   string seen);
    string text;
    unit_bad = 1'b1;
    text = $sformatf(
        "%s (%s): picture %0d, macroblock %0d, %s expected %s, seen %s",
        channel_name[ch],
        channel_unit[ch],
        pic_index,
        addr,
        name,
        expected,
        seen
    );
    if (!holding[ch]) begin
      report(ch, addr, text, cycle);
    end else begin
      hold_fields[ch]++;
      if (hold_fields[ch] <= MaxReports) held_texts.push_back('{hold_id[ch], text});
    end
  endfunction

  function automatic void unit_start();
    unit_bad = 1'b0;
  endfunction

  // Open a held unit of a macroblock channel
  function automatic void unit_hold(channel_e ch, int epoch, int addr);
    holding[ch] = 1'b1;
    hold_id[ch] = next_hold++;
    hold_epoch[ch] = epoch;
    hold_addr[ch] = addr;
    hold_cycle[ch] = cycle;
    hold_fields[ch] = 0;
  endfunction

  function automatic void count_unit(channel_e ch, bit bad);
    traffic[ch]++;
    units_seen[ch]++;
    if (bad) bad_units[ch]++;
  endfunction

  // Count a held unit and report its mismatches, or drop it with its texts. Only the first
  // few texts of a unit are kept, the rest only count.
  function automatic void resolve(held_t unit, bit keep);
    held_text_t rest[$];
    int kept = 0;
    foreach (held_texts[k]) begin
      if (held_texts[k].id != unit.id) begin
        rest.push_back(held_texts[k]);
      end else if (keep) begin
        report(unit.ch, unit.addr, held_texts[k].text, unit.cycle);
        kept++;
      end
    end
    held_texts = rest;
    if (keep) begin
      mismatches[unit.ch] += unit.fields - kept;
      count_unit(unit.ch, unit.bad);
    end else begin
      dropped[unit.ch]++;
    end
  endfunction

  function automatic void unit_end(channel_e ch);
    held_t unit;
    if (!holding[ch]) begin
      count_unit(ch, unit_bad);
      return;
    end
    holding[ch] = 1'b0;
    unit = '{
        hold_id[ch],
        ch,
        hold_epoch[ch],
        hold_addr[ch],
        hold_cycle[ch],
        unit_bad,
        hold_fields[ch]
    };
    if (committed.exists(unit.addr)) resolve(unit, committed[unit.addr] == unit.epoch);
    else held.push_back(unit);
  endfunction

  // A commit settles every held unit of its address
  function automatic void settle(int addr, int epoch);
    held_t rest[$];
    committed[addr] = epoch;
    foreach (held[k]) begin
      if (held[k].addr == addr) resolve(held[k], held[k].epoch == epoch);
      else rest.push_back(held[k]);
    end
    held = rest;
  endfunction

  // Units never committed belong to a stopped picture
  function automatic void drop_held();
    foreach (held[k]) resolve(held[k], 1'b0);
    held.delete();
    held_texts.delete();
    committed.delete();
    foreach (holding[ch]) holding[ch] = 1'b0;
  endfunction

  function automatic bit line_present(channel_e ch, string stage, int addr);
    if (kul_trace_has(stage, pic_index, addr) != 0) return 1'b1;
    mismatch(ch, addr, "macroblock", "none", "one");
    return 1'b0;
  endfunction

  // Compare one integer field. Open fields (x) and fields absent from the line are skipped,
  // an absent field being a gap of the trace rather than of the design.
  function automatic void check(channel_e ch, string stage, int addr, string key, int seen);
    int expected;
    if (kul_trace_int(stage, pic_index, addr, key, expected) != 1) return;
    if (expected != seen)
      mismatch(ch, addr, key, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  function automatic int expected_int(string stage, int addr, string key);
    int value;
    void'(kul_trace_int(stage, pic_index, addr, key, value));
    return value;
  endfunction

  function automatic void check_beat(channel_e ch, string stage, int addr, int index, beat_t data,
                                     logic [15:0] mask);
    byte expected[512];
    byte known[512];
    string key;
    key = $sformatf("b%0d", index);
    if (kul_trace_hex(stage, pic_index, addr, key, expected, known) < 16) begin
      mismatch(ch, addr, "beat", $sformatf("at most %0d beats", index), $sformatf("beat %0d", index
               ));
      return;
    end
    for (int k = 0; k < 16; k++) begin
      if (known[k] != 0 && mask[k] && data[8*k+:8] != $unsigned(expected[k])) begin
        mismatch(ch, addr, $sformatf("%s byte %0d", key, k), $sformatf(
                 "%02h", $unsigned(expected[k])), $sformatf("%02h", data[8*k+:8]));
      end
    end
  endfunction

  function automatic void check_token(channel_e ch, string stage, mb_token_t token);
    int addr = int'(token.addr);
    check(ch, stage, addr, "x", int'(token.x));
    check(ch, stage, addr, "y", int'(token.y));
    check(ch, stage, addr, "slice_first", int'(token.slice_first));
    check(ch, stage, addr, "qp", int'(token.qp));
    check(ch, stage, addr, "forced", int'(token.forced));
  endfunction

  function automatic void check_vec(channel_e ch, string stage, int addr, string name, mv_t mv);
    check(ch, stage, addr, {name, ".x"}, int'(mv.x));
    check(ch, stage, addr, {name, ".y"}, int'(mv.y));
  endfunction

  function automatic void check_rec(channel_e ch, mb_rec_t r);
    int addr = int'(r.token.addr);
    if (!line_present(ch, "rec", addr)) return;
    check_token(ch, "rec", r.token);
    check(ch, "rec", addr, "mb_type", int'(r.mb_type));
    check(ch, "rec", addr, "transform_8x8", int'(r.transform_8x8));
    check(ch, "rec", addr, "i16_mode", int'(r.i16_mode));
    check(ch, "rec", addr, "chroma_mode", int'(r.chroma_mode));
    for (int k = 0; k < 16; k++) begin
      check(ch, "rec", addr, $sformatf("intra_modes%0d", k), int'(r.intra_modes[k]));
      check(ch, "rec", addr, $sformatf("prev_intra_flag%0d", k), int'(r.prev_intra_flag[k]));
      check(ch, "rec", addr, $sformatf("rem_intra_mode%0d", k), int'(r.rem_intra_mode[k]));
    end
    for (int i = 0; i < 4; i++) begin
      check_vec(ch, "rec", addr, $sformatf("mv%0d", i), r.mv[i]);
      check_vec(ch, "rec", addr, $sformatf("mvd%0d", i), r.mvd[i]);
    end
    check(ch, "rec", addr, "cbp", int'(r.cbp));
    check(ch, "rec", addr, "qp_delta", int'(r.qp_delta));
    check(ch, "rec", addr, "qp_dbf", int'(r.qp_dbf));
    for (int k = 0; k < 16; k++) begin
      check(ch, "rec", addr, $sformatf("luma_tc%0d", k), int'(r.luma_tc[k]));
    end
    for (int k = 0; k < 8; k++) begin
      check(ch, "rec", addr, $sformatf("chroma_tc%0d", k), int'(r.chroma_tc[k/4][k%4]));
    end
  endfunction

  // Beat channels, header checked on the first beat
  function automatic bit first_beat(channel_e ch);
    unit_bad = (beat_count[ch] == 0) ? 1'b0 : carried_bad[ch];
    return beat_count[ch] == 0;
  endfunction

  function automatic void next_beat(channel_e ch, string stage, int addr, beat_t data, logic last);
    if (kul_trace_has(stage, pic_index, addr) != 0) begin
      check_beat(ch, stage, addr, beat_count[ch], data, '1);
    end
    beat_count[ch]++;
    carried_bad[ch] = unit_bad;
    if (last) begin
      check(ch, stage, addr, "beats", beat_count[ch]);
      beat_count[ch] = 0;
      unit_end(ch);
    end
  endfunction

  function automatic void on_src(mb_token_t token, beat_t data, logic last);
    int addr = int'(token.addr);
    if (first_beat(ChSrc)) begin
      unit_hold(ChSrc, int'(token.epoch), addr);
      if (line_present(ChSrc, "src", addr)) check_token(ChSrc, "src", token);
    end
    next_beat(ChSrc, "src", addr, data, last);
  endfunction

  function automatic void on_ime(ime_result_t r, beat_t data, logic last);
    int addr = int'(r.token.addr);
    if (first_beat(ChIme)) unit_hold(ChIme, int'(r.token.epoch), addr);
    if (beat_count[ChIme] == 0 && line_present(ChIme, "ime", addr)) begin
      check_token(ChIme, "ime", r.token);
      check(ChIme, "ime", addr, "part", int'(r.part));
      for (int i = 0; i < 4; i++) check_vec(ChIme, "ime", addr, $sformatf("mv%0d", i), r.mv[i]);
      check(ChIme, "ime", addr, "cost", int'(r.cost));
    end
    next_beat(ChIme, "ime", addr, data, last);
  endfunction

  function automatic void on_fme(fme_result_t r, beat_t data, logic last);
    int addr = int'(r.token.addr);
    if (first_beat(ChFme)) unit_hold(ChFme, int'(r.token.epoch), addr);
    if (beat_count[ChFme] == 0 && line_present(ChFme, "fme", addr)) begin
      check_token(ChFme, "fme", r.token);
      check(ChFme, "fme", addr, "part", int'(r.part));
      for (int i = 0; i < 4; i++) check_vec(ChFme, "fme", addr, $sformatf("mv%0d", i), r.mv[i]);
      check(ChFme, "fme", addr, "cost", int'(r.cost));
      check(ChFme, "fme", addr, "skip_valid", int'(r.skip_valid));
      check_vec(ChFme, "fme", addr, "skip_mv", r.skip_mv);
      check(ChFme, "fme", addr, "skip_cost", int'(r.skip_cost));
    end
    next_beat(ChFme, "fme", addr, data, last);
  endfunction

  // The record into kul_dbf is checked against the record trace, its beats against the
  // unfiltered reconstruction
  function automatic void on_dbf(mb_rec_t r, beat_t data, logic last);
    if (first_beat(ChDbfIn)) begin
      unit_hold(ChDbfIn, int'(r.token.epoch), int'(r.token.addr));
      check_rec(ChDbfIn, r);
    end
    next_beat(ChDbfIn, "recon", int'(r.token.addr), data, last);
  endfunction

  function automatic void on_ipe(ipe_result_t r);
    int addr = int'(r.token.addr);
    unit_start();
    unit_hold(ChIpe, int'(r.token.epoch), addr);
    if (line_present(ChIpe, "ipe", addr)) begin
      check_token(ChIpe, "ipe", r.token);
      for (int k = 0; k < 16; k++) begin
        check(ChIpe, "ipe", addr, $sformatf("i4_modes%0d", k), int'(r.i4_modes[k]));
      end
      check(ChIpe, "ipe", addr, "i4_cost", int'(r.i4_cost));
      for (int k = 0; k < 4; k++) begin
        check(ChIpe, "ipe", addr, $sformatf("i8_modes%0d", k), int'(r.i8_modes[k]));
      end
      check(ChIpe, "ipe", addr, "i8_cost", int'(r.i8_cost));
      check(ChIpe, "ipe", addr, "i16_mode", int'(r.i16_mode));
      check(ChIpe, "ipe", addr, "i16_cost", int'(r.i16_cost));
      check(ChIpe, "ipe", addr, "chroma_mode", int'(r.chroma_mode));
    end
    unit_end(ChIpe);
  endfunction

  // Blocks that the record announces, from its type and coded block pattern
  function automatic int record_blocks(mb_rec_t r);
    int luma = 0;
    int chroma;
    for (int b = 0; b < 4; b++) luma += r.cbp[b] ? 4 : 0;
    chroma = (r.cbp[5:4] == 2'd0) ? 0 : (r.cbp[5:4] == 2'd1) ? 2 : 10;
    case (r.mb_type)
      MbPSkip:  return 0;
      MbIPcm:   return 24;
      MbI16x16: return 1 + (r.cbp[3:0] != 0 ? 16 : 0) + chroma;
      default:  return luma + chroma;
    endcase
  endfunction

  // A record whose groups came before the picture started belongs to an earlier picture
  function automatic void add_owner(mb_rec_t r, bit compare);
    if (record_blocks(r) == 0) return;
    if (stale_groups != 0) begin
      stale_groups--;
      compare = 1'b0;
    end
    blk_owners.push_back('{int'(r.token.epoch), int'(r.token.addr), compare});
    match_blocks();
  endfunction

  function automatic void on_rec(channel_e ch, mb_rec_t r);
    unit_start();
    unit_hold(ch, int'(r.token.epoch), int'(r.token.addr));
    check_rec(ch, r);
    unit_end(ch);
    if (ch == ChEcRec) add_owner(r, 1'b1);
  endfunction

  function automatic void check_blocks(blk_owner_t owner, int size);
    int addr = owner.addr;
    int count;
    unit_start();
    unit_hold(ChEcBlk, owner.epoch, addr);
    if (line_present(ChEcBlk, "blk", addr)) begin
      count = expected_int("blk", addr, "blocks");
      if (count != size) begin
        mismatch(ChEcBlk, addr, "blocks", $sformatf("%0d", count), $sformatf("%0d", size));
      end
      for (int k = 0; k < size && k < count; k++) begin
        int values[32];
        byte known[32];
        string key;
        key = $sformatf("blk%0d", k);
        void'(kul_trace_list("blk", pic_index, addr, key, values, known));
        if (int'(blocks[k].kind) != values[0] || int'(blocks[k].index) != values[1]) begin
          mismatch(ChEcBlk, addr, {key, " kind,index"}, $sformatf("%0d,%0d", values[0], values[1]),
                   $sformatf("%0d,%0d", blocks[k].kind, blocks[k].index));
        end
        for (int i = 0; i < 16; i++) begin
          int level = int'(blocks[k].level[i]);
          if (known[2+i] != 0 && level != values[2+i]) begin
            mismatch(ChEcBlk, addr, $sformatf("%s level %0d", key, i), $sformatf("%0d", values[2+i]
                     ), $sformatf("%0d", level));
          end
        end
      end
    end
    unit_end(ChEcBlk);
  endfunction

  // Pair whole block groups with the records that own them, whichever came first
  function automatic void match_blocks();
    while (blk_owners.size() != 0 && group_sizes.size() != 0) begin
      int size = group_sizes.pop_front();
      blk_owner_t owner = blk_owners.pop_front();
      if (owner.compare) check_blocks(owner, size);
      else dropped[ChEcBlk]++;
      repeat (size) void'(blocks.pop_front());
    end
  endfunction

  function automatic void on_block(coef_blk_t b);
    blocks.push_back(b);
    group_count++;
    if (!b.last) return;
    group_sizes.push_back(group_count);
    group_count = 0;
    match_blocks();
  endfunction

  // Data bits are compared at the FieldMbEnd that closes the macroblock
  function automatic void on_field(bit_field_t f);
    int addr;
    case (f.kind)
      FieldData: begin
        if (f.len == 0 && f.bits[0]) align_at = field_bits.size();
        for (int i = int'(f.len) - 1; i >= 0; i--) field_bits.push_back(f.bits[i]);
      end
      FieldSliceStart: begin
        slice_pending = 1'b1;
        slice_pending_addr = int'(f.bits[15:0]);
        slice_pending_qp = int'(f.bits[21:16]);
        field_bits.delete();
        align_at = -1;
      end
      FieldMbEnd: begin
        byte expected[512];
        byte known[512];
        int length;
        int padding;
        addr = int'(f.bits[15:0]);
        unit_start();
        unit_hold(ChEcBits, int'(f.bits[18:16]), addr);
        if (slice_pending && slice_pending_addr != addr) begin
          mismatch(ChEcBits, addr, "slice start", $sformatf("%0d", addr), $sformatf(
                   "%0d", slice_pending_addr));
        end
        if (line_present(ChEcBits, "bits", addr)) begin
          check(ChEcBits, "bits", addr, "slice_start", int'(slice_pending));
          if (slice_pending) check(ChEcBits, "bits", addr, "slice_qp", slice_pending_qp);
          if (align_at >= 0) begin
            padding = (8 - (expected_int("bits", addr, "phase") + align_at) % 8) % 8;
            repeat (padding) field_bits.insert(align_at, 1'b0);
          end
          length = expected_int("bits", addr, "len");
          void'(kul_trace_hex("bits", pic_index, addr, "bits", expected, known));
          if (length != field_bits.size()) begin
            mismatch(ChEcBits, addr, "length", $sformatf("%0d", length), $sformatf(
                     "%0d", field_bits.size()));
          end
          foreach (field_bits[i]) begin
            bit want;
            if (i >= length) break;
            want = expected[i/8][7-(i%8)];
            if (known[i/8] != 0 && field_bits[i] != want) begin
              mismatch(ChEcBits, addr, $sformatf("bit %0d", i), $sformatf("%0d", want), $sformatf(
                       "%0d", field_bits[i]));
              break;
            end
          end
        end
        unit_end(ChEcBits);
        field_bits.delete();
        align_at = -1;
        slice_pending = 1'b0;
      end
      FieldSliceEnd: begin
        field_bits.delete();
        align_at = -1;
      end
      default: ;
    endcase
  endfunction

  // Older traces carry no commit field, and there the commit equals len
  function automatic void on_commit(commit_t c);
    int addr = int'(c.addr);
    int value;
    settle(addr, int'(c.epoch));
    unit_start();
    if (line_present(ChCommit, "bits", addr)) begin
      if (kul_trace_int("bits", pic_index, addr, "commit", value) == 1)
        check(ChCommit, "bits", addr, "commit", int'(c.bits));
      else check(ChCommit, "bits", addr, "len", int'(c.bits));
    end
    unit_end(ChCommit);
  endfunction

  // Reconstruction writes, mapped back to macroblock beats through the tiled layout
  function automatic void on_write_beat(beat_t data, strb_t strb);
    longint address;
    longint offset;
    longint luma_bytes;
    longint column_bytes;
    int column;
    int row;
    int addr;
    int index;
    if (write_cmds.size() == 0) return;
    address = write_cmds[0].addr + 64'sd16 * longint'(write_beat);
    offset = address - longint'(`KUL_STAGE_DUT.pic.cmd.frame.recon_base);
    luma_bytes = 64'sd256 * longint'(width_mbs) * longint'(height_mbs);
    if (offset < luma_bytes) begin
      column_bytes = 64'sd256 * longint'(height_mbs);
      row = int'((offset % column_bytes) / 64'sd16);
      addr = row / 16;
      index = row % 16;
    end else begin
      offset -= luma_bytes;
      column_bytes = 64'sd128 * longint'(height_mbs);
      row = int'((offset % column_bytes) / 64'sd16);
      addr = row / 8;
      index = 16 + row % 8;
    end
    column = int'(offset / column_bytes);
    addr   = addr * width_mbs + column;
    unit_start();
    if (offset < 0 || column >= width_mbs) begin
      mismatch(ChWb, -1, "address", "inside the reconstruction", $sformatf("%h", address));
    end else if (line_present(ChWb, "dbf", addr)) begin
      check_beat(ChWb, "dbf", addr, index, data, strb);
    end
    if (unit_bad) bad_units[ChWb]++;
    traffic[ChWb]++;
    write_beat++;
    if (write_beat == write_cmds[0].beats) begin
      void'(write_cmds.pop_front());
      write_beat = 0;
    end
  endfunction

  // Picture context at its start. Block groups still owed to records of the last picture,
  // or records still owed to its groups, are kept for the pairing but not compared.
  function automatic void clear_macroblocks();
    drop_held();
    foreach (blk_owners[k]) blk_owners[k].compare = 1'b0;
    stale_groups = group_sizes.size() + ((group_count != 0 && blk_owners.size() == 0) ? 1 : 0);
    field_bits.delete();
    align_at = -1;
    slice_pending = 1'b0;
  endfunction

  function automatic void on_pic_start(pic_t pic);
    clear_macroblocks();
    if (attempt) end_attempt();
    if (!attempt_done && pic_index + 1 == stop_pic) begin
      attempt = 1'b1;
      attempt_done = 1'b1;
      attempt_stopped = 1'b0;
      attempt_cycle = cycle;
      return;
    end
    stray_stop = 1'b0;
    pic_index++;
    unit_start();
    if (line_present(ChPic, "pic", 0)) begin
      width_mbs  = expected_int("pic", 0, "width_mbs");
      height_mbs = expected_int("pic", 0, "height_mbs");
      check(ChPic, "pic", 0, "p_pic", int'(pic.p_pic));
      check(ChPic, "pic", 0, "width_mbs", int'(pic.width_mbs));
      check(ChPic, "pic", 0, "height_mbs", int'(pic.height_mbs));
      for (int ch = int'(ChSrc); ch < int'(NumChannels); ch++) begin
        if (ch != int'(ChEcBlk)) units_expected[ch] += width_mbs * height_mbs;
      end
      for (int addr = 0; addr < width_mbs * height_mbs; addr++) begin
        if (expected_int("blk", addr, "blocks") != 0) units_expected[ChEcBlk]++;
      end
    end
    unit_end(ChPic);
    units_expected[ChPic]++;
  endfunction

  function automatic void end_attempt();
    attempt = 1'b0;
    if (attempt_stopped) begin
      $display(
          "kul_stage_monitor: picture %0d stopped as the model's attempt, %0d cycles not compared",
          stop_pic, cycle - attempt_cycle);
    end else begin
      report(
          ChPic, 0, $sformatf(
          "pic (kul_mb_ctrl): picture %0d, expected a stop in its first start, seen none", stop_pic
          ), cycle);
    end
  endfunction

  // A stop anywhere else leaves the model's numbering, so it counts as a mismatch
  function automatic void on_stop();
    if (attempt) begin
      attempt_stopped = 1'b1;
    end else if (!stray_stop) begin
      stray_stop = 1'b1;
      report(ChPic, 0, $sformatf(
             "pic (kul_mb_ctrl): picture %0d, stop expected none, seen one", pic_index), cycle);
    end
  endfunction

  // A reset starts the sequence again and drops partial macroblocks
  function automatic void on_reset();
    clear_macroblocks();
    blocks.delete();
    group_sizes.delete();
    group_count = 0;
    blk_owners.delete();
    stale_groups = 0;
    pic_index = -1;
    attempt = 1'b0;
    write_cmds.delete();
    write_beat = 0;
    for (int ch = 0; ch < int'(NumChannels); ch++) begin
      units_seen[ch] = 0;
      units_expected[ch] = 0;
      beat_count[ch] = 0;
      carried_bad[ch] = 1'b0;
    end
  endfunction

  // Handshakes sampled at the clock edge
  initial
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        if (enabled) on_reset();
      end else if (enabled) begin
        cycle++;
        if (`KUL_STAGE_DUT.pic_start) on_pic_start(`KUL_STAGE_DUT.pic);
        if (`KUL_STAGE_DUT.stopped && (attempt || pic_index >= 0)) on_stop();
        if (pic_index >= 0 && !attempt) begin
          if (`KUL_STAGE_DUT.src_valid && `KUL_STAGE_DUT.src_ready) begin
            on_src(`KUL_STAGE_DUT.src_token, `KUL_STAGE_DUT.src_beat.data,
                   `KUL_STAGE_DUT.src_beat.last);
          end
          if (`KUL_STAGE_DUT.ime_out_valid && `KUL_STAGE_DUT.ime_out_ready) begin
            on_ime(`KUL_STAGE_DUT.ime_result, `KUL_STAGE_DUT.ime_beat.data,
                   `KUL_STAGE_DUT.ime_beat.last);
          end
          if (`KUL_STAGE_DUT.ipe_out_valid && `KUL_STAGE_DUT.ipe_out_ready) begin
            on_ipe(`KUL_STAGE_DUT.ipe_result);
          end
          if (`KUL_STAGE_DUT.fme_out_valid && `KUL_STAGE_DUT.fme_out_ready) begin
            on_fme(`KUL_STAGE_DUT.fme_result, `KUL_STAGE_DUT.fme_beat.data,
                   `KUL_STAGE_DUT.fme_beat.last);
          end
          if (`KUL_STAGE_DUT.final_valid) on_rec(ChFinal, `KUL_STAGE_DUT.final_rec);
          if (`KUL_STAGE_DUT.ec_rec_valid && `KUL_STAGE_DUT.ec_rec_ready) begin
            on_rec(ChEcRec, `KUL_STAGE_DUT.ec_rec);
          end
          if (`KUL_STAGE_DUT.ec_blk_valid && `KUL_STAGE_DUT.ec_blk_ready) begin
            on_block(`KUL_STAGE_DUT.ec_blk);
          end
          if (`KUL_STAGE_DUT.field_valid && `KUL_STAGE_DUT.field_ready) begin
            on_field(`KUL_STAGE_DUT.field);
          end
          if (`KUL_STAGE_DUT.commit_valid) on_commit(`KUL_STAGE_DUT.commit);
          if (`KUL_STAGE_DUT.dbf_valid && `KUL_STAGE_DUT.dbf_ready) begin
            on_dbf(`KUL_STAGE_DUT.dbf_rec, `KUL_STAGE_DUT.dbf_beat.data,
                   `KUL_STAGE_DUT.dbf_beat.last);
          end

          // Commands are queued before their data beats are matched in the same cycle
          if (`KUL_STAGE_DUT.rec_dma_req.cmd_valid && `KUL_STAGE_DUT.rec_dma_rsp.cmd_ready) begin
            write_cmds.push_back('{longint'(`KUL_STAGE_DUT.rec_dma_req.cmd.addr),
                                 int'(`KUL_STAGE_DUT.rec_dma_req.cmd.len) + 1});
          end
          if (`KUL_STAGE_DUT.rec_dma_req.data_valid && `KUL_STAGE_DUT.rec_dma_rsp.data_ready) begin
            on_write_beat(`KUL_STAGE_DUT.rec_dma_req.data, `KUL_STAGE_DUT.rec_dma_req.strb);
          end
        end else if (attempt) begin
          // Records and blocks of the attempt are only paired
          if (`KUL_STAGE_DUT.ec_rec_valid && `KUL_STAGE_DUT.ec_rec_ready) begin
            add_owner(`KUL_STAGE_DUT.ec_rec, 1'b0);
          end
          if (`KUL_STAGE_DUT.ec_blk_valid && `KUL_STAGE_DUT.ec_blk_ready) begin
            on_block(`KUL_STAGE_DUT.ec_blk);
          end
        end
      end
    end

  // Results, and the unit whose output diverged first
  final begin
    int first;
    first = -1;
    if (enabled) begin
      if (attempt) end_attempt();
      for (int ch = 0; ch < int'(NumChannels); ch++) begin
        int missing;
        if (traffic[ch] == 0) continue;

        // The write-back may split and repeat rows, so only its values are checked
        missing = (ch == int'(ChWb)) ? 0 : units_expected[ch] - units_seen[ch];
        if (missing != 0) begin
          $display("kul_stage_monitor: %s (%s) carried %0d of %0d macroblocks", channel_name[ch],
                   channel_unit[ch], units_seen[ch], units_expected[ch]);
        end
        $display(
            "kul_stage_monitor: %s (%s) %0d units, %0d with mismatches, %0d mismatching fields",
            channel_name[ch], channel_unit[ch], traffic[ch], bad_units[ch], mismatches[ch]);
        if (dropped[ch] != 0) begin
          $display("kul_stage_monitor: %s (%s) %0d units of dropped macroblocks not compared",
                   channel_name[ch], channel_unit[ch], dropped[ch]);
        end
        $display("TEST stage_%s %s", channel_name[ch],
                 (mismatches[ch] == 0 && missing == 0) ? "PASS" : "FAIL");
        if (first_pic[ch] >= 0 && (first < 0 || first_cycle[ch] < first_cycle[first])) first = ch;
      end
      if (first >= 0) begin
        $display("kul_stage_monitor: first divergence at monitor cycle %0d on %s",
                 first_cycle[first], first_text[first]);
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
