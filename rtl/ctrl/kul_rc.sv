// Rate control with the CPB model of a CBR hypothetical reference decoder. A picture
// state machine sets the sequence state at the command that starts a sequence and carries
// it across later IDR pictures, derives the target, QP and buffering delay of each
// picture, and afterwards takes its bits, sizes the filler and averages the QP. The
// filler holds the fullness at an aim level from which a picture's share of the rate
// passes the underflow guard, and the target is capped a quarter below what the guard
// allows, the slices that a slice limit can close included.
// The macroblock QPs and the forcing rule come from kul_rc_mb. Wide products and
// quotients share one sequential multiplier and one shift-subtract divider.
module kul_rc
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  // Only the rate-control fields of the picture context are read
  // verilator lint_off UNUSEDSIGNAL
  input  pic_t              pic_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic              pic_start_i,
  input  logic              stop_i,
  output logic              pic_ready_o,
  output logic              seq_ready_o,
  output logic       [23:0] init_cpb_delay_o,
  input  logic              qp_req_valid_i,
  output logic              qp_req_ready_o,
  input  rc_qp_req_t        qp_req_i,
  output logic              qp_valid_o,
  output qp_t               qp_o,
  output logic              qp_forced_o,
  input  logic              commit_valid_i,
  input  commit_t           commit_i,
  input  logic              pic_bits_valid_i,
  input  logic       [31:0] pic_bits_i,
  output logic              filler_valid_o,
  output logic       [31:0] filler_bytes_o,
  output qp_t               avg_qp_o,
  output logic              underflow_o
);

  localparam int unsigned FullWidth = 56;
  localparam int unsigned FrameBitsWidth = 48;
  localparam int unsigned TargetWidth = 50;
  localparam int unsigned RecipWidth = 25;
  localparam int unsigned SumQpWidth = 22;
  localparam int unsigned RecipShift = 24;
  localparam int unsigned MaxDelay = (1 << 24) - 1;
  localparam int unsigned DelayClock = 90000;
  localparam int unsigned ReserveWidth = 18;
  // ceil(2^33 / 3): the high word of F times this is floor(2F / 3) for F below 2^32
  localparam logic [31:0] TwoThirds = 32'hAAAA_AAAB;
  // The target cap leaves this shift of the guard's allowance below it, for a picture that
  // ends above its target
  localparam int unsigned CapMarginShift = 2;

  typedef logic signed [FullWidth-1:0] full_t;
  typedef logic [FrameBitsWidth-1:0] frame_bits_t;
  typedef logic [TargetWidth-1:0] target_t;
  typedef logic [RecipWidth-1:0] recip_t;
  typedef logic [5:0] bitlen_t;

  typedef enum logic [5:0] {
    RcIdle,
    RcMulRate,
    RcDivFrame,
    RcDivRecip,
    RcMulTick,
    RcDivTick,
    RcReserve,
    RcAimSum,
    RcAimRaw,
    RcAimClimb,
    RcAimLow,
    RcAimTop,
    RcAimHalf,
    RcMulDelay,
    RcDivDelay,
    RcWrap,
    RcRise,
    RcOffset,
    RcTarget,
    RcClamp,
    RcMulGuard,
    RcCloses,
    RcSliceMin,
    RcSliceSum,
    RcSliceCut,
    RcMargin,
    RcCap,
    RcFloor,
    RcMulTarget,
    RcPicQp,
    RcRun,
    RcDrain,
    RcExcess,
    RcLimit,
    RcFiller,
    RcUpdate,
    RcMulAvg,
    RcReport
  } state_e;

  function automatic bitlen_t bitlen(input target_t value);
    bitlen_t length;
    length = '0;
    for (int i = 0; i < int'(TargetWidth); i++) begin
      if (value[i]) begin
        length = bitlen_t'(i + 1);
      end
    end
    return length;
  endfunction

  function automatic qp_t clip_qp(input logic signed [7:0] value, input qp_t low, input qp_t high);
    if (value < $signed({2'b0, low})) begin
      return low;
    end else if (value > $signed({2'b0, high})) begin
      return high;
    end
    return qp_t'(value);
  endfunction

  state_e state_q;
  logic op_started_q;
  logic rc_on;
  logic first_pic_q;
  logic prev_idr_q;
  logic seq_valid_q;
  logic pic_ready_q;
  logic seq_ready_q;
  logic bits_pending_q;
  logic [31:0] pic_bits_q;

  // Sequence state
  frame_bits_t rate_den_q;
  frame_bits_t frame_bits_q;
  logic [15:0] frame_rem_q;
  recip_t recip_q;
  logic [16:0] tick_q;
  logic [15:0] tick_rem_q;
  logic [ReserveWidth-1:0] reserve_q;
  full_t top_q;
  full_t aim_q;
  logic [55:0] delay_num_q;
  logic [23:0] init_delay_q;

  // Buffer and picture state
  full_t full_q;
  logic [15:0] acc_q;
  logic wrap_q;
  logic [16:0] tick_acc_q;
  logic [15:0] tick_frac_q;
  logic tick_carry_q;
  logic [31:0] hrd_offset_q;
  logic [32:0] delay_extra_q;
  full_t guard_q;
  logic [35:0] closes_q;
  logic [15:0] early_cap_q;
  logic [15:0] restart_cap_q;
  logic [17:0] slice_count_q;
  full_t offset_q;
  full_t t0_q;
  target_t target_q;
  target_t mb_target_q;
  bitlen_t target_len_q;
  qp_t qp_pic_q;
  qp_t qp_prev_q;
  logic signed [3:0] adjust_prev_q;
  qp_t qp_idr_q;
  logic signed [3:0] adjust_idr_q;
  full_t bits_over_q;
  full_t excess_q;
  logic [31:0] filler_q;
  logic underflow_q;
  qp_t avg_qp_q;
  logic filler_valid_q;

  assign rc_on = pic_i.cmd.seq.rc_enable;

  // Shared multiplier and divider
  logic mul_start;
  logic [63:0] mul_a;
  logic [31:0] mul_b;
  logic mul_done;
  logic [95:0] mul_product;
  logic div_start;
  logic [55:0] div_dividend;
  logic [31:0] div_divisor;
  logic div_done;
  logic [55:0] div_quotient;
  logic [31:0] div_remainder;

  kul_rc_mul #(
    .AChunks(4),
    .BChunks(2)
  ) u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (mul_start),
    .a_i      (mul_a),
    .b_i      (mul_b),
    .done_o   (mul_done),
    .product_o(mul_product)
  );

  kul_rc_div #(
    .DividendWidth(56),
    .DivisorWidth (32)
  ) u_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (div_start),
    .dividend_i (div_dividend),
    .divisor_i  (div_divisor),
    .done_o     (div_done),
    .quotient_o (div_quotient),
    .remainder_o(div_remainder)
  );

  logic [SumQpWidth-1:0] sum_qp;
  logic op_done;
  logic op_wait;

  assign op_wait = state_q inside {RcMulRate, RcDivFrame, RcDivRecip, RcMulTick, RcDivTick,
      RcMulDelay, RcDivDelay, RcMulGuard, RcMulTarget, RcMulAvg};
  assign op_done = op_started_q && ((state_q inside {RcMulRate, RcMulTick, RcMulDelay, RcMulGuard,
      RcMulTarget, RcMulAvg}) ? mul_done : div_done);

  always_comb begin
    mul_start = 1'b0;
    mul_a = '0;
    mul_b = '0;
    div_start = 1'b0;
    div_dividend = '0;
    div_divisor = '0;
    case (state_q)
      RcMulRate: begin
        mul_start = !op_started_q;
        mul_a = 64'(pic_i.cmd.seq.bitrate);
        mul_b = 32'(pic_i.cmd.seq.fps_den);
      end
      RcDivFrame: begin
        div_start = !op_started_q;
        div_dividend = 56'(rate_den_q);
        div_divisor = 32'(pic_i.cmd.seq.fps_num);
      end
      RcDivRecip: begin
        div_start = !op_started_q;
        div_dividend = 56'(1) << RecipShift;
        div_divisor = 32'(pic_i.num_mbs);
      end
      RcMulTick: begin
        mul_start = !op_started_q;
        mul_a = 64'(frame_rem_q);
        mul_b = DelayClock;
      end
      RcDivTick: begin
        div_start = !op_started_q;
        div_dividend = delay_num_q;
        div_divisor = 32'(pic_i.cmd.seq.fps_num);
      end
      RcMulDelay: begin
        mul_start = !op_started_q;
        mul_a = (full_q > 0) ? 64'(full_q) : '0;
        mul_b = DelayClock;
      end
      RcMulGuard: begin
        mul_start = !op_started_q;
        mul_a = (full_q > 0) ? 64'(full_q) : '0;
        mul_b = TwoThirds;
      end
      RcDivDelay: begin
        div_start = !op_started_q;
        div_dividend = delay_num_q;
        div_divisor = pic_i.cmd.seq.bitrate;
      end
      RcMulTarget: begin
        mul_start = !op_started_q;
        mul_a = 64'(target_q);
        mul_b = 32'(recip_q);
      end
      RcMulAvg: begin
        mul_start = !op_started_q;
        mul_a = 64'(sum_qp);
        mul_b = 32'(recip_q);
      end
      RcIdle, RcWrap, RcRise, RcOffset, RcTarget, RcClamp, RcCap, RcFloor, RcPicQp, RcRun: ;
      RcCloses, RcSliceMin, RcSliceSum, RcSliceCut, RcMargin: ;
      RcReserve, RcAimSum, RcAimRaw, RcAimClimb, RcAimLow, RcAimTop, RcAimHalf: ;
      RcDrain, RcExcess, RcLimit, RcFiller, RcUpdate, RcReport: ;
      default: ;
    endcase
  end

  // Picture arithmetic
  full_t half_cpb;
  logic frame_wrap;
  logic double_target;
  logic [16:0] acc_sum;
  logic [16:0] tick_frac_sum;
  logic tick_wrap;
  logic [8:0] extra_slices;
  logic slice_limit;
  logic [15:0] last_mb;
  logic [15:0] early_max;
  bitlen_t close_shift;
  logic [3:0] lag_mbs;
  full_t t0_floor;
  full_t bits_shifted;
  full_t excess_bytes;

  assign half_cpb = full_t'(pic_i.cmd.seq.cpb_size[31:1]);

  // Only an IDR picture after a P picture, or at a sequence start, gets a double target
  assign double_target = !pic_i.p_pic && (first_pic_q || !prev_idr_q);
  assign acc_sum = 17'(acc_q) + 17'(frame_rem_q);
  assign frame_wrap = (acc_sum >= 17'(pic_i.cmd.seq.fps_num));
  assign tick_frac_sum = 17'(tick_frac_q) + 17'(tick_rem_q);
  assign tick_wrap = (tick_frac_sum >= 17'(pic_i.cmd.seq.fps_num));

  // Guard reserve at the last macroblock: the macroblocks in flight, the picture's syntax
  // and the slices of the IDR command check
  always_comb begin
    if (Cfg.intra_only != 0) begin
      extra_slices = pic_i.height_mbs - 9'd1;
    end else if (pic_i.cmd.seq.slice_max_bytes != '0) begin
      extra_slices = 9'(pic_i.num_mbs >> RcForcedSliceShift);
    end else begin
      extra_slices = '0;
    end
  end

  // Slices that the guard can count at the last macroblock of a picture within its cap:
  // early closes, each after Lag macroblocks at least, and restarts, one a macroblock
  // and bounded by the bits as well from RcRestartBoundMin on
  assign slice_limit = (Cfg.intra_only == 0) && (pic_i.cmd.seq.slice_max_bytes != '0);
  assign last_mb = pic_i.num_mbs - 16'd1;
  assign early_max = last_mb >> $clog2(Cfg.rc_lag);
  assign close_shift = bitlen(target_t'(pic_i.cmd.seq.slice_max_bytes)) + 6'd2;

  assign lag_mbs = (32'(pic_i.num_mbs) < Cfg.rc_lag) ? 4'(pic_i.num_mbs) : 4'(Cfg.rc_lag);
  assign t0_floor = full_t'(frame_bits_q[FrameBitsWidth-1:2]);
  assign excess_bytes = (excess_q + 7) >>> 3;
  assign bits_shifted = bits_over_q >>> ((target_len_q > 6'd4) ? target_len_q - 6'd4 : 6'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RcIdle;
      op_started_q <= 1'b0;
      first_pic_q <= 1'b1;
      prev_idr_q <= 1'b0;
      seq_valid_q <= 1'b0;
      pic_ready_q <= 1'b0;
      seq_ready_q <= 1'b0;
      bits_pending_q <= 1'b0;
      pic_bits_q <= '0;
      rate_den_q <= '0;
      frame_bits_q <= '0;
      frame_rem_q <= '0;
      recip_q <= '0;
      tick_q <= '0;
      tick_rem_q <= '0;
      reserve_q <= '0;
      top_q <= '0;
      aim_q <= '0;
      delay_num_q <= '0;
      init_delay_q <= '0;
      full_q <= '0;
      acc_q <= '0;
      wrap_q <= 1'b0;
      tick_acc_q <= '0;
      tick_frac_q <= '0;
      tick_carry_q <= 1'b0;
      hrd_offset_q <= '0;
      delay_extra_q <= '0;
      guard_q <= '0;
      closes_q <= '0;
      early_cap_q <= '0;
      restart_cap_q <= '0;
      slice_count_q <= '0;
      offset_q <= '0;
      t0_q <= '0;
      target_q <= '0;
      mb_target_q <= '0;
      target_len_q <= '0;
      qp_pic_q <= '0;
      qp_prev_q <= '0;
      adjust_prev_q <= '0;
      qp_idr_q <= '0;
      adjust_idr_q <= '0;
      bits_over_q <= '0;
      excess_q <= '0;
      filler_q <= '0;
      underflow_q <= 1'b0;
      avg_qp_q <= '0;
      filler_valid_q <= 1'b0;
    end else begin
      filler_valid_q <= 1'b0;

      if (op_wait) begin
        op_started_q <= !op_done;
      end else begin
        op_started_q <= 1'b0;
      end

      if (pic_bits_valid_i) begin
        bits_pending_q <= 1'b1;
        pic_bits_q <= pic_bits_i;
      end

      if (pic_start_i) begin
        op_started_q <= 1'b0;
        bits_pending_q <= 1'b0;
        underflow_q <= 1'b0;
        pic_ready_q <= !rc_on;
        first_pic_q <= pic_i.cmd.frame.seq_start;
        if (!pic_i.p_pic) begin
          seq_ready_q <= 1'b0;
        end
        if (pic_i.cmd.frame.seq_start) begin
          seq_valid_q <= 1'b1;
        end

        // Only a sequence start sets the rate state, and every other picture rises first
        if (!rc_on) begin
          state_q <= pic_i.p_pic ? RcRun : RcDivRecip;
        end else if (pic_i.cmd.frame.seq_start) begin
          state_q <= RcMulRate;
        end else begin
          state_q <= RcWrap;
        end
      end else if (stop_i) begin
        // A stop ends whatever the picture still computes. The set-up divisions can outlast a
        // stopped picture, and the next command's context is loaded two cycles before it starts.
        state_q <= RcIdle;
        seq_valid_q <= 1'b0;
      end else begin
        case (state_q)
          RcIdle: ;

          // Sequence state at an IDR picture
          RcMulRate: begin
            if (op_done) begin
              rate_den_q <= mul_product[FrameBitsWidth-1:0];
              state_q <= RcDivFrame;
            end
          end
          RcDivFrame: begin
            if (op_done) begin
              frame_bits_q <= frame_bits_t'(div_quotient);
              frame_rem_q <= div_remainder[15:0];
              state_q <= RcDivRecip;
            end
          end
          RcDivRecip: begin
            if (op_done) begin
              recip_q <= recip_t'(div_quotient) + recip_t'(div_remainder != '0);
              if (rc_on) begin
                full_q <= half_cpb;
                acc_q <= '0;
                tick_acc_q <= '0;
                tick_frac_q <= '0;
                hrd_offset_q <= '0;
                state_q <= RcMulTick;
              end else begin
                seq_ready_q <= 1'b1;
                state_q <= RcRun;
              end
            end
          end
          // Ticks of the fraction of a bit that the rise leaves in acc
          RcMulTick: begin
            if (op_done) begin
              delay_num_q <= mul_product[55:0];
              state_q <= RcDivTick;
            end
          end
          RcDivTick: begin
            if (op_done) begin
              tick_q <= div_quotient[16:0];
              tick_rem_q <= div_remainder[15:0];
              state_q <= RcReserve;
            end
          end

          // Aim level of the filler
          RcReserve: begin
            reserve_q <= ReserveWidth'(lag_mbs * RcForceInFlightBits) + ReserveWidth'(RcForceOverheadBits)
                + (ReserveWidth'(extra_slices) << RcSliceHeaderShift);
            top_q <= full_t'(pic_i.cmd.seq.cpb_size) + ~full_t'(pic_i.cmd.seq.bitrate[31:16]);
            aim_q <= half_cpb + full_t'(frame_bits_q[FrameBitsWidth-1:1]);
            state_q <= RcAimSum;
          end
          RcAimSum: begin
            offset_q <= full_t'(frame_bits_q) + full_t'(reserve_q);
            t0_q <= full_t'(frame_bits_q) + full_t'(reserve_q) + 1;
            state_q <= RcAimRaw;
          end
          RcAimRaw: begin
            t0_q <= offset_q + (t0_q >>> 1);
            offset_q <= full_t'(frame_bits_q) + 48;
            state_q <= RcAimClimb;
          end
          // The climb from half the CPB is paid out of the rate, so it is held to half a
          // picture
          RcAimClimb: begin
            aim_q <= (t0_q < aim_q) ? t0_q : aim_q;
            state_q <= RcAimLow;
          end
          RcAimLow: begin
            aim_q <= (aim_q > offset_q) ? aim_q : offset_q;
            state_q <= RcAimTop;
          end
          RcAimTop: begin
            aim_q <= (aim_q < top_q) ? aim_q : top_q;
            state_q <= RcAimHalf;
          end
          RcAimHalf: begin
            aim_q <= (aim_q > half_cpb) ? aim_q : half_cpb;
            state_q <= RcMulDelay;
          end

          // Buffering delay from the HRD timeline. The sum of the offset and the tick
          // fraction is registered while the product is formed.
          RcMulDelay: begin
            delay_extra_q <= 33'(hrd_offset_q) + 33'(tick_acc_q) + 33'(tick_frac_q != '0);
            if (op_done) begin
              delay_num_q <= mul_product[55:0] + 56'(delay_extra_q);
              state_q <= RcDivDelay;
            end
          end
          RcDivDelay: begin
            if (op_done) begin
              init_delay_q <= (div_quotient >= 56'(MaxDelay)) ? 24'(MaxDelay)
                  : div_quotient[23:0] + 24'(div_remainder != '0);
              // The first delay is rounded up, and the HRD keeps the excess for the sequence
              if (first_pic_q) begin
                hrd_offset_q <= (div_remainder != '0) ? pic_i.cmd.seq.bitrate - div_remainder : '0;
              end
              seq_ready_q <= 1'b1;
              state_q <= RcOffset;
            end
          end

          // Fullness rise before every later picture. The remainder carry is
          // registered first to keep it off the wide add.
          RcWrap: begin
            wrap_q <= frame_wrap;
            acc_q <= frame_wrap ? 16'(acc_sum - 17'(pic_i.cmd.seq.fps_num)) : 16'(acc_sum);
            tick_carry_q <= tick_wrap;
            tick_frac_q <= tick_wrap ? 16'(tick_frac_sum - 17'(pic_i.cmd.seq.fps_num))
                : 16'(tick_frac_sum);
            state_q <= RcRise;
          end
          RcRise: begin
            full_q <= full_q + full_t'(frame_bits_q) + full_t'(wrap_q);
            tick_acc_q <= 17'(18'(tick_acc_q) + 18'(tick_q) + 18'(tick_carry_q)
                - (wrap_q ? 18'(DelayClock) : 18'd0));
            state_q <= pic_i.p_pic ? RcOffset : RcMulDelay;
          end

          // Picture target
          RcOffset: begin
            offset_q <= full_q - aim_q;
            state_q  <= RcTarget;
          end
          RcTarget: begin
            t0_q <= full_t'(frame_bits_q) + (offset_q >>> 2);
            state_q <= RcClamp;
          end
          RcClamp: begin
            t0_q <= ((t0_q > t0_floor) ? t0_q : t0_floor) <<< double_target;
            state_q <= RcMulGuard;
          end

          // Cap a quarter below the guard's allowance, floor last. With a slice limit the
          // allowance leaves room for the slices that the guard counts at two thirds of the
          // fullness.
          RcMulGuard: begin
            if (op_done) begin
              guard_q <= full_t'(mul_product[63:32]) - full_t'(reserve_q);
              closes_q <= 36'(mul_product[63:32]) + (36'(mul_product[63:32]) << 3);
              state_q <= RcCloses;
            end
          end
          RcCloses: begin
            closes_q <= closes_q >> close_shift;
            state_q  <= RcSliceMin;
          end
          RcSliceMin: begin
            early_cap_q <= (closes_q < 36'(early_max)) ? closes_q[15:0] : early_max;
            restart_cap_q <= ((pic_i.cmd.seq.slice_max_bytes >= 16'(RcRestartBoundMin))
                && (closes_q < 36'(last_mb))) ? closes_q[15:0] : last_mb;
            state_q <= RcSliceSum;
          end
          RcSliceSum: begin
            slice_count_q <= slice_limit
                ? 18'(RcSliceSpare) + 18'(early_cap_q) + 18'(restart_cap_q) : '0;
            state_q <= RcSliceCut;
          end
          RcSliceCut: begin
            guard_q <= guard_q - full_t'({slice_count_q, 8'b0});
            state_q <= RcMargin;
          end
          RcMargin: begin
            guard_q <= guard_q - ((guard_q > 0) ? (guard_q >> CapMarginShift) : full_t'(0));
            state_q <= RcCap;
          end
          RcCap: begin
            t0_q <= (t0_q < guard_q) ? t0_q : guard_q;
            state_q <= RcFloor;
          end
          RcFloor: begin
            target_q <= target_t'((t0_q > t0_floor) ? t0_q : t0_floor);
            state_q  <= RcMulTarget;
          end
          RcMulTarget: begin
            target_len_q <= bitlen(target_q);
            if (op_done) begin
              mb_target_q <= mul_product[RecipShift+:TargetWidth];
              state_q <= RcPicQp;
            end
          end
          RcPicQp: begin
            // An IDR picture inside a sequence follows the previous IDR picture
            if (first_pic_q) begin
              qp_pic_q <= pic_i.cmd.frame.qp;
            end else if (pic_i.p_pic) begin
              qp_pic_q <= clip_qp(
                $signed(
                  {2'b00, qp_prev_q}
                ) + 8'(adjust_prev_q),
                pic_i.cmd.seq.qp_min,
                pic_i.cmd.seq.qp_max
              );
            end else begin
              qp_pic_q <= clip_qp(
                $signed(
                  {2'b00, qp_idr_q}
                ) + 8'(adjust_idr_q),
                pic_i.cmd.seq.qp_min,
                pic_i.cmd.seq.qp_max
              );
            end
            pic_ready_q <= 1'b1;
            state_q <= RcRun;
          end

          // After the picture
          RcRun: begin
            if (bits_pending_q) begin
              bits_pending_q <= 1'b0;
              state_q <= rc_on ? RcDrain : RcMulAvg;
            end
          end
          RcDrain: begin
            full_q <= full_q - full_t'(pic_bits_q);
            bits_over_q <= full_t'(pic_bits_q) - full_t'(target_q);
            wrap_q <= frame_wrap;
            state_q <= RcExcess;
          end
          RcExcess: begin
            underflow_q <= (full_q < 0);
            excess_q <= full_q + full_t'(frame_bits_q) + full_t'(wrap_q);
            // QP rises by up to 4 and falls by up to 2
            if (bits_shifted > 4) begin
              adjust_prev_q <= 4'sd4;
            end else if (bits_shifted < -2) begin
              adjust_prev_q <= -4'sd2;
            end else begin
              adjust_prev_q <= 4'(bits_shifted);
            end
            state_q <= RcLimit;
          end
          RcLimit: begin
            excess_q <= excess_q - aim_q;
            state_q  <= RcFiller;
          end
          RcFiller: begin
            if (excess_q <= 0) begin
              filler_q <= '0;
            end else if (excess_bytes > 6) begin
              filler_q <= unsigned'(excess_bytes[31:0]);
            end else begin
              filler_q <= 32'd6;
            end
            state_q <= RcUpdate;
          end
          RcUpdate: begin
            full_q  <= full_q - full_t'({filler_q, 3'b000});
            state_q <= RcMulAvg;
          end
          RcMulAvg: begin
            if (op_done) begin
              avg_qp_q <= mul_product[RecipShift+:QpWidth];
              state_q  <= RcReport;
            end
          end
          RcReport: begin
            // The next picture QP follows this picture QP rather than the average, so the
            // macroblock loop's moves are not carried from picture to picture
            qp_prev_q <= qp_pic_q;
            if (!pic_i.p_pic) begin
              qp_idr_q <= qp_pic_q;
              adjust_idr_q <= adjust_prev_q;
            end
            first_pic_q <= 1'b0;
            prev_idr_q <= !pic_i.p_pic;
            filler_valid_q <= 1'b1;
            if (!rc_on) begin
              filler_q <= '0;
            end
            state_q <= RcIdle;
          end
          default: state_q <= RcIdle;
        endcase
      end
    end
  end

  // Both ready flags drop in the start cycle itself, so a unit that samples them with
  // pic_start_i never sees the previous picture's or sequence's state
  assign pic_ready_o = pic_ready_q && !pic_start_i;
  assign seq_ready_o = seq_ready_q && !(pic_start_i && !pic_i.p_pic);
  assign init_cpb_delay_o = init_delay_q;
  assign filler_valid_o = filler_valid_q;
  assign filler_bytes_o = filler_q;
  assign avg_qp_o = avg_qp_q;
  assign underflow_o = underflow_q;

  // Macroblock QP, forcing and the QP sum
  kul_rc_mb #(
    .Cfg        (Cfg),
    .FullWidth  (FullWidth),
    .TargetWidth(TargetWidth),
    .SumQpWidth (SumQpWidth)
  ) u_mb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pic_start_i   (pic_start_i),
    .rc_on_i       (rc_on),
    .num_mbs_i     (pic_i.num_mbs),
    .rows_i        (pic_i.height_mbs),
    .slice_max_i   (pic_i.cmd.seq.slice_max_bytes),
    .frame_qp_i    (pic_i.cmd.frame.qp),
    .qp_min_i      (pic_i.cmd.seq.qp_min),
    .qp_max_i      (pic_i.cmd.seq.qp_max),
    .qp_step_i     (pic_i.cmd.seq.qp_step),
    .pic_ready_i   (pic_ready_q),
    .qp_pic_i      (qp_pic_q),
    .target_len_i  (target_len_q),
    .mb_target_i   (mb_target_q),
    .target_i      (target_q),
    .limit_load_i  (state_q == RcPicQp),
    .full_i        (full_q),
    .qp_req_valid_i(qp_req_valid_i),
    .qp_req_ready_o(qp_req_ready_o),
    .qp_req_i      (qp_req_i),
    .qp_valid_o    (qp_valid_o),
    .qp_o          (qp_o),
    .qp_forced_o   (qp_forced_o),
    .commit_valid_i(commit_valid_i),
    .commit_i      (commit_i),
    .sum_qp_o      (sum_qp)
  );

`ifndef SYNTHESIS
  average_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == RcMulAvg) && op_done |-> mul_product[95:RecipShift+QpWidth] == '0)
  else $error("kul_rc: average QP overflow");
  target_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RcFloor |-> (((t0_q > t0_floor) ? t0_q : t0_floor) >>> (TargetWidth - 1)) == 0)
  else $error("kul_rc: picture target too wide");
  filler_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == RcFiller) && (excess_q > 0) |-> (excess_bytes >>> 32) == 0)
  else $error("kul_rc: filler size beyond 32 bits");
  aim_below_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RcMulDelay && first_pic_q |-> aim_q <= top_q && aim_q >= half_cpb)
  else $error("kul_rc: aim level outside half the CPB to the top");
  reserve_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RcAimSum |-> 32'(reserve_q) == 32'(lag_mbs) * RcForceInFlightBits
      + RcForceOverheadBits + (32'(extra_slices) << RcSliceHeaderShift))
  else $error("kul_rc: guard reserve too wide");
  // The IDR command check keeps 90000 * CPB_SIZE within 2^24 - 1 ticks at the rate, and the
  // fullness never rises above the aim level, so the delay product and the guard product
  // stay within their operand widths
  fullness_within_aim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == RcOffset |-> full_q <= aim_q)
  else $error("kul_rc: fullness above the aim level");
  delay_product_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == RcMulDelay) && op_done |-> mul_product[95:56] == '0)
  else $error("kul_rc: delay product beyond 56 bits");
  guard_operand_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RcMulGuard |-> (full_q >>> 32) == 0 || full_q < 0)
  else $error("kul_rc: fullness beyond 32 bits at the guard allowance");
  sequence_starts_at_idr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pic_start_i && pic_i.cmd.frame.seq_start |-> !pic_i.p_pic)
  else $error("kul_rc: sequence start on a P picture");
  sequence_before_idr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pic_start_i && rc_on |-> pic_i.cmd.frame.seq_start || seq_valid_q)
  else $error("kul_rc: picture without a started sequence");
  filler_within_fullness :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RcUpdate && !stop_i |=> filler_q == '0 || (filler_q >= 32'd6 && full_q >= 0))
  else $error("kul_rc: filler below six bytes or beyond the fullness");
  bits_after_picture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pic_bits_valid_i |-> pic_ready_q)
  else $error("kul_rc: picture bits before the picture QP");
`endif

endmodule
