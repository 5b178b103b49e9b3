// Validity checks of a command on the sequence and picture registers. The result is
// registered, because a push never follows a register write in fewer than two cycles, so
// the registers have held their new values for a whole cycle when the push reads it. The
// CPB rate bound takes two 32x16 products and a 17x16 one, and the CPB delay bound a 32x17
// and a 32x24 one. We register the products first and compare them in the access phase of
// the push.
module kul_regs_check
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input logic clk_i,
  input logic rst_ni,
  // QP_STEP, DISABLE, SRC_TAG and the sequence start have no invalid values
  // verilator lint_off UNUSEDSIGNAL
  input seq_params_t seq_i,
  input frame_params_t frame_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic invalid_o
);

  localparam int unsigned MaxWidth = 4096;
  localparam int unsigned MaxHeight = 2304;
  localparam int unsigned MinSize = 16;
  localparam int unsigned MaxQp = 51;
  localparam int unsigned MinSliceMax = 640;
  localparam int unsigned MinIntraWidth = 32;
  localparam int unsigned CpbSyntaxSlices = 4;
  localparam int unsigned CpbRateMargin = 48;
  localparam int unsigned MarginWidth = 17;
  localparam int unsigned ProductWidth = 49;
  localparam int unsigned TicksPerSecond = 90_000;
  localparam int unsigned MaxCpbTicks = 32'hFF_FFFF;
  localparam int unsigned DelayProductWidth = 56;

  localparam bit IntraBuild = (Cfg.intra_only != 0);

  logic [9:0] width_mbs;
  logic [8:0] height_mbs;
  logic [13:0] width_64;
  logic size_ok;
  logic pitch_ok;
  logic base_ok;
  logic qp_ok;
  logic rate_ok;
  logic deblock_ok;
  logic slice_ok;
  logic build_ok;
  logic cpb_ok;
  logic fields_ok;
  logic [18:0] frame_mbs;
  logic [11:0] extra_slices;
  logic [12:0] syntax_slices;
  logic [23:0] forced_bits;
  logic [25:0] forced_bits_x3;

  assign width_mbs  = 10'((14'(seq_i.width) + 14'd15) >> 4);
  assign height_mbs = 9'((13'(seq_i.height) + 13'd15) >> 4);
  assign width_64   = (14'(seq_i.width) + 14'd63) & ~14'd63;
  assign frame_mbs  = 19'(width_mbs) * 19'(height_mbs);

  // A fully forced IDR picture costs 16 bits a macroblock, 1024 bits of syntax and 256 for
  // every slice beyond the first. The 3/2 margin for emulation prevention must still fit
  // in half the CPB. The 1024 bits are counted as four extra slices, so one adder does both.
  always_comb begin
    if (IntraBuild) begin
      extra_slices = 12'(height_mbs) - 12'd1;
    end else if (seq_i.slice_max_bytes != '0) begin
      extra_slices = 12'(frame_mbs >> 7);
    end else begin
      extra_slices = '0;
    end
  end

  assign syntax_slices = {1'b0, extra_slices} + 13'(CpbSyntaxSlices);
  assign forced_bits = {1'b0, frame_mbs, 4'b0} + {3'b0, syntax_slices, 8'b0};
  assign forced_bits_x3 = {2'b0, forced_bits} + {1'b0, forced_bits, 1'b0};

  always_comb begin
    size_ok = !seq_i.width[0] && !seq_i.height[0]
        && (32'(seq_i.width) >= MinSize) && (32'(seq_i.width) <= MaxWidth)
        && (32'(seq_i.height) >= MinSize) && (32'(seq_i.height) <= MaxHeight)
        && (32'(width_mbs) <= Cfg.max_width_mbs) && (32'(height_mbs) <= Cfg.max_height_mbs)
        && (32'(frame_mbs) <= Cfg.max_mbs);

    pitch_ok = (seq_i.src_pitch_luma[5:0] == '0) && (seq_i.src_pitch_chroma[5:0] == '0)
        && (16'(width_64) <= seq_i.src_pitch_luma) && (16'(width_64) <= seq_i.src_pitch_chroma);

    base_ok = (frame_i.src_luma_base[5:0] == '0) && (frame_i.src_chroma_base[5:0] == '0)
        && (frame_i.recon_base[3:0] == '0) && (frame_i.ref_base[3:0] == '0);

    qp_ok = (32'(frame_i.qp) <= MaxQp) && (32'(seq_i.qp_min) <= MaxQp)
        && (32'(seq_i.qp_max) <= MaxQp) && (seq_i.qp_min <= seq_i.qp_max);

    rate_ok = (seq_i.fps_num != '0) && (seq_i.fps_den != '0)
        && (!seq_i.rc_enable || ((seq_i.bitrate != '0) && (seq_i.bitrate[5:0] == '0)
        && (seq_i.cpb_size != '0) && (seq_i.cpb_size[3:0] == '0)));

    deblock_ok = (seq_i.alpha_offset_div2 >= -4'sd6) && (seq_i.alpha_offset_div2 <= 4'sd6)
        && (seq_i.beta_offset_div2 >= -4'sd6) && (seq_i.beta_offset_div2 <= 4'sd6)
        && (seq_i.chroma_qp_offset >= -5'sd12) && (seq_i.chroma_qp_offset <= 5'sd12);

    slice_ok = (seq_i.slice_max_bytes == '0)
        || (!IntraBuild && (32'(seq_i.slice_max_bytes) >= MinSliceMax));

    // The intra build has no source or picture memory, so it ignores pitches and bases
    build_ok = IntraBuild
        ? ((seq_i.width[1:0] == '0) && (32'(seq_i.width) >= MinIntraWidth) && frame_i.idr)
        : (pitch_ok && base_ok);

    cpb_ok = !(seq_i.rc_enable && frame_i.idr)
        || (32'(forced_bits_x3) <= {seq_i.cpb_size[31:1], 1'b0});

    fields_ok = size_ok && qp_ok && rate_ok && deblock_ok && slice_ok && build_ok && cpb_ok;
  end

  // CPB rate bound, CPB_SIZE * FPS_NUM >= BITRATE * FPS_DEN + margin * FPS_NUM with a
  // margin of 48 + (BITRATE >> 16) bits. BITRATE >> 16 stands in for BITRATE / 90000, the
  // most that the rounded-up removal delay adds to the fullness, because it needs no divide
  // and is never smaller. The margin goes on the right as a third product, so synthesis
  // builds one adder tree for each side instead of a subtractor ahead of a multiplier.
  logic [MarginWidth-1:0] margin_bits;
  logic [ProductWidth-1:0] cpb_bits;
  logic [ProductWidth-1:0] need_bits;

  assign margin_bits = MarginWidth'(CpbRateMargin) + MarginWidth'(seq_i.bitrate[31:16]);
  assign cpb_bits = ProductWidth'(seq_i.cpb_size) * ProductWidth'(seq_i.fps_num);
  assign need_bits = ProductWidth'(seq_i.bitrate) * ProductWidth'(seq_i.fps_den)
      + ProductWidth'(seq_i.fps_num) * ProductWidth'(margin_bits);

  // CPB delay bound, 90000 * CPB_SIZE <= (2^24 - 1) * BITRATE, so that the first
  // initial_cpb_removal_delay fits its 24 bits. Both sides are in ticks times BITRATE.
  logic [DelayProductWidth-1:0] cpb_ticks;
  logic [DelayProductWidth-1:0] max_ticks;

  assign cpb_ticks = DelayProductWidth'(seq_i.cpb_size) * DelayProductWidth'(TicksPerSecond);
  assign max_ticks = DelayProductWidth'(seq_i.bitrate) * DelayProductWidth'(MaxCpbTicks);

  // Registered checks
  logic fields_ok_q;
  logic rate_bound_on_q;
  logic [ProductWidth-1:0] cpb_bits_q;
  logic [ProductWidth-1:0] need_bits_q;
  logic [DelayProductWidth-1:0] cpb_ticks_q;
  logic [DelayProductWidth-1:0] max_ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_ok_q <= 1'b0;
      rate_bound_on_q <= 1'b0;
      cpb_bits_q <= '0;
      need_bits_q <= '0;
      cpb_ticks_q <= '0;
      max_ticks_q <= '0;
    end else begin
      fields_ok_q <= fields_ok;
      rate_bound_on_q <= seq_i.rc_enable && frame_i.idr;
      cpb_bits_q <= cpb_bits;
      need_bits_q <= need_bits;
      cpb_ticks_q <= cpb_ticks;
      max_ticks_q <= max_ticks;
    end
  end

  assign invalid_o = !fields_ok_q
      || (rate_bound_on_q && ((cpb_bits_q < need_bits_q) || (cpb_ticks_q > max_ticks_q)));

`ifndef SYNTHESIS
  // Rate and delay bounds in 64-bit arithmetic on the current registers
  logic expected_invalid;

  always_comb begin
    expected_invalid = !fields_ok || (seq_i.rc_enable && frame_i.idr
        && (((longint'(seq_i.cpb_size) - longint'(CpbRateMargin)
        - (longint'(seq_i.bitrate) >>> 16)) * longint'(seq_i.fps_num)
        < longint'(seq_i.bitrate) * longint'(seq_i.fps_den))
        || (longint'(TicksPerSecond) * longint'(seq_i.cpb_size)
        > longint'(MaxCpbTicks) * longint'(seq_i.bitrate))));
  end

  settled_result_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && $stable({seq_i, frame_i}) |-> invalid_o == expected_invalid)
  else $error("kul_regs_check: result does not match registers held for a cycle");
`endif

endmodule
