// Macroblock side of kul_rc: the QP of each issued macroblock from the bits committed
// Lag macroblocks earlier, the forcing rules (a CPB underflow bound with every slice header
// counted, and a picture budget spent at QP_MAX), and the QP sum of the committed
// macroblocks for the picture average.
module kul_rc_mb
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter int unsigned FullWidth = 56,
  parameter int unsigned TargetWidth = 50,
  parameter int unsigned SumQpWidth = 22
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          pic_start_i,
  input  logic                          rc_on_i,
  input  logic        [           15:0] num_mbs_i,
  input  logic        [            8:0] rows_i,
  input  logic        [           15:0] slice_max_i,
  input  qp_t                           frame_qp_i,
  input  qp_t                           qp_min_i,
  input  qp_t                           qp_max_i,
  input  logic        [            3:0] qp_step_i,
  input  logic                          pic_ready_i,
  input  qp_t                           qp_pic_i,
  input  logic        [            5:0] target_len_i,
  input  logic        [TargetWidth-1:0] mb_target_i,
  input  logic        [TargetWidth-1:0] target_i,
  input  logic                          limit_load_i,
  input  logic signed [  FullWidth-1:0] full_i,
  input  logic                          qp_req_valid_i,
  output logic                          qp_req_ready_o,
  input  rc_qp_req_t                    qp_req_i,
  output logic                          qp_valid_o,
  output qp_t                           qp_o,
  output logic                          qp_forced_o,
  input  logic                          commit_valid_i,
  // Commits arrive in address order and only of the current epoch
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t                       commit_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic        [ SumQpWidth-1:0] sum_qp_o
);

  localparam int unsigned Lag = Cfg.rc_lag;
  localparam int unsigned TableDepth = 2 * Lag;
  localparam int unsigned SlotWidth = $clog2(TableDepth);

  // Underflow bound terms
  localparam int unsigned ForceNeedWidth = 48;
  localparam int unsigned ForceBaseWidth = 34;
  localparam int unsigned ForceLimitWidth = ForceNeedWidth + 3;
  localparam int unsigned ForceTailShift = 4;
  localparam int unsigned BudgetHeaderBits = 256;
  localparam int unsigned BudgetWidth = TargetWidth + 4;

  typedef logic signed [FullWidth-1:0] full_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ForceNeedWidth-1:0] need_t;
  typedef logic [ForceNeedWidth+1:0] need3_t;
  typedef logic [ForceBaseWidth-1:0] base_t;
  typedef logic [ForceBaseWidth+3:0] base9_t;
  typedef logic signed [ForceLimitWidth-1:0] force_limit_t;
  typedef logic [4:0] shift_t;
  typedef logic [BudgetWidth-1:0] budget_t;
  typedef logic [$clog2(Lag):0] in_flight_t;

  typedef enum logic [3:0] {
    MbIdle,
    MbWait,
    MbDiff,
    MbShift,
    MbEarly,
    MbSlices,
    MbNeed,
    MbTriple,
    MbClip,
    MbOut
  } mb_state_e;

  function automatic qp_t clip_qp(input logic signed [7:0] value, input qp_t low, input qp_t high);
    if (value < $signed({2'b0, low})) begin
      return low;
    end else if (value > $signed({2'b0, high})) begin
      return high;
    end
    return qp_t'(value);
  endfunction

  // Twice the fullness, saturated to the range that three times a need can reach
  function automatic force_limit_t force_limit(input full_t fullness);
    if (fullness < 0) return '1;
    if ((fullness >>> (ForceNeedWidth + 1)) != 0) return {1'b0, {(ForceLimitWidth - 1) {1'b1}}};
    return force_limit_t'(fullness <<< 1);
  endfunction

  function automatic shift_t bitlen16(input logic [15:0] value);
    shift_t length;
    length = '0;
    for (int i = 0; i < 16; i++) begin
      if (value[i]) begin
        length = shift_t'(i + 1);
      end
    end
    return length;
  endfunction

  // Limit of the picture, taken with the picture QP
  force_limit_t force_limit_q;
  logic [15:0] early_max_q;
  logic [SumQpWidth-1:0] sum_qp_q;

  // An early close ends a slice of Lag macroblocks at least, so a picture has at most
  // (N - 1) / Lag of them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_limit_q <= '0;
      early_max_q   <= '0;
    end else if (limit_load_i) begin
      force_limit_q <= force_limit(full_i);
      early_max_q   <= (num_mbs_i - 16'd1) >> $clog2(Lag);
    end
  end

  // Per-address tables indexed by the low address bits. Commits come in address order and
  // fill the running sums, and a request reads the sums at its lagging macroblock, so a
  // macroblock issued again after a slice restart gets the same answer as the first time.
  logic [TableDepth-1:0][31:0] cum_bits_q;
  logic [TableDepth-1:0][FullWidth-1:0] cum_linear_q;
  qp_t [TableDepth-1:0] qp_table_q;
  logic [31:0] commit_sum_q;
  logic [FullWidth-1:0] commit_linear_q;
  mb_addr_t committed_q;
  slot_t commit_slot;
  logic [31:0] commit_sum_next;
  logic [FullWidth-1:0] commit_linear_next;

  assign commit_slot = slot_t'(commit_i.addr);
  assign commit_sum_next = commit_sum_q + 32'(commit_i.bits);
  assign commit_linear_next = commit_linear_q + FullWidth'(mb_target_i);

  // The average QP counts committed macroblocks only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      commit_sum_q <= '0;
      commit_linear_q <= '0;
      sum_qp_q <= '0;
    end else if (pic_start_i) begin
      committed_q <= '0;
      commit_sum_q <= '0;
      commit_linear_q <= '0;
      sum_qp_q <= '0;
    end else if (commit_valid_i) begin
      committed_q <= committed_q + 1'b1;
      commit_sum_q <= commit_sum_next;
      commit_linear_q <= commit_linear_next;
      sum_qp_q <= sum_qp_q + SumQpWidth'(qp_table_q[commit_slot]);
    end
  end

  // Macroblock QP and forcing pipeline
  mb_state_e mb_state_q;
  mb_addr_t mb_next_q;
  mb_addr_t req_addr_q;
  mb_addr_t lag_addr_q;
  logic early_q;
  logic [19:0] tail_q;
  logic [19:0] in_flight_q;
  logic [31:0] lag_bits_q;
  logic [FullWidth-1:0] lag_linear_q;
  logic [20:0] fixed_need_q;
  base_t base_q;
  base9_t base9_q;
  need_t slices_q;
  logic [15:0] early_closes_q;
  need_t need_q;
  need3_t need3_q;
  mb_addr_t restarts_q;
  mb_addr_t req_restarts_q;
  logic [MbAddrWidth-RcForcedSliceShift-1:0] tail_slices_q;
  full_t gap_q;
  logic signed [4:0] step_adjust_q;
  qp_t mb_qp_q;
  logic over_q;
  logic qp_valid_q;
  logic qp_forced_q;
  logic forced_seen_q;
  mb_addr_t forced_first_q;
  logic accept;
  logic lag_ready;
  full_t gap_shifted;
  full_t step_limit;
  in_flight_t in_flight_mbs;
  mb_addr_t tail_mbs;
  logic slice_limit;
  shift_t early_shift;
  need_t early_closes;
  budget_t budget_flight;
  budget_t budget_q;
  logic budget_over_q;
  qp_t clip_result;

  assign qp_req_ready_o = pic_ready_i && (mb_state_q == MbIdle) && !pic_start_i;
  assign accept = qp_req_valid_i && qp_req_ready_o;
  assign lag_ready = early_q || (committed_q > lag_addr_q);
  assign step_limit = full_t'(qp_step_i);
  assign gap_shifted = gap_q >>> ((target_len_i > 6'd4) ? target_len_i - 6'd4 : 6'd0);
  assign in_flight_mbs = (qp_req_i.addr < mb_addr_t'(Lag)) ? in_flight_t'(qp_req_i.addr + 1'b1) :
      in_flight_t'(Lag);
  assign tail_mbs = num_mbs_i - qp_req_i.addr - 1'b1;

  // Slices beyond the first: one a row in the intra build, a bound from the restarts seen,
  // the forced tail and the early closes with a slice limit
  assign slice_limit = (Cfg.intra_only == 0) && (slice_max_i != '0);
  assign early_shift = bitlen16(slice_max_i) + 5'd2;
  assign early_closes = need_t'(base9_q) >> early_shift;

  // Budget forcing counts the lagging macroblocks at the macroblock target
  assign budget_flight = budget_t'(mb_target_i) * budget_t'(Lag) + budget_t'(BudgetHeaderBits);
  assign clip_result = clip_qp($signed({2'b00, qp_pic_i}) + 8'(step_adjust_q), qp_min_i, qp_max_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_state_q <= MbIdle;
      mb_next_q <= '0;
      req_addr_q <= '0;
      lag_addr_q <= '0;
      early_q <= 1'b0;
      tail_q <= '0;
      in_flight_q <= '0;
      lag_bits_q <= '0;
      lag_linear_q <= '0;
      fixed_need_q <= '0;
      base_q <= '0;
      base9_q <= '0;
      slices_q <= '0;
      early_closes_q <= '0;
      need_q <= '0;
      need3_q <= '0;
      budget_q <= '0;
      budget_over_q <= 1'b0;
      restarts_q <= '0;
      req_restarts_q <= '0;
      tail_slices_q <= '0;
      gap_q <= '0;
      step_adjust_q <= '0;
      mb_qp_q <= '0;
      over_q <= 1'b0;
      qp_valid_q <= 1'b0;
      qp_forced_q <= 1'b0;
      forced_seen_q <= 1'b0;
      forced_first_q <= '0;
    end else if (pic_start_i) begin
      mb_state_q <= MbIdle;
      mb_next_q <= '0;
      restarts_q <= '0;
      qp_valid_q <= 1'b0;
      qp_forced_q <= 1'b0;
      forced_seen_q <= 1'b0;
    end else begin
      qp_valid_q <= 1'b0;
      case (mb_state_q)
        MbIdle: begin
          if (accept) begin
            mb_next_q <= qp_req_i.addr + 1'b1;
            req_addr_q <= qp_req_i.addr;
            lag_addr_q <= qp_req_i.addr - mb_addr_t'(Lag);
            early_q <= (32'(qp_req_i.addr) < Lag);
            tail_q <= 20'(tail_mbs) << ForceTailShift;
            tail_slices_q <= tail_mbs[MbAddrWidth-1:RcForcedSliceShift];
            in_flight_q <= 20'(in_flight_mbs * RcForceInFlightBits);

            // A request below the next address follows a slice restart there
            req_restarts_q <= restarts_q;
            if (qp_req_i.addr < mb_next_q) begin
              restarts_q <= restarts_q + 1'b1;
            end
            if (!rc_on_i) begin
              mb_qp_q <= frame_qp_i;
              over_q <= 1'b0;
              mb_state_q <= MbOut;
            end else begin
              mb_state_q <= MbWait;
            end
          end
        end

        // Macroblocks from Lag on wait for the commit Lag macroblocks back
        MbWait: begin
          if (lag_ready) begin
            lag_bits_q   <= early_q ? '0 : cum_bits_q[slot_t'(lag_addr_q)];
            lag_linear_q <= early_q ? '0 : cum_linear_q[slot_t'(lag_addr_q)];
            fixed_need_q <= 21'(tail_q) + 21'(in_flight_q);
            mb_state_q   <= MbDiff;
          end
        end
        MbDiff: begin
          gap_q <= full_t'(lag_bits_q) - full_t'(lag_linear_q);
          base_q <= base_t'(lag_bits_q) + base_t'(fixed_need_q);
          budget_q <= budget_t'(lag_bits_q) + budget_flight;
          mb_state_q <= MbShift;
        end
        MbShift: begin
          if (gap_shifted > step_limit) begin
            step_adjust_q <= $signed({1'b0, qp_step_i});
          end else if (gap_shifted < -step_limit) begin
            step_adjust_q <= -$signed({1'b0, qp_step_i});
          end else begin
            step_adjust_q <= 5'(gap_shifted);
          end
          base9_q <= base9_t'(base_q) + (base9_t'(base_q) << 3);
          budget_over_q <= !early_q && (budget_q >= budget_t'(target_i));
          mb_state_q <= MbEarly;
        end

        // The variable shift and the bound by the macroblock count get a cycle of their
        // own ahead of the slice sum
        MbEarly: begin
          early_closes_q <= (early_closes < need_t'(early_max_q)) ? early_closes[15:0]
              : early_max_q;
          mb_state_q <= MbSlices;
        end
        MbSlices: begin
          if (Cfg.intra_only != 0) begin
            slices_q <= need_t'(rows_i) - 1'b1;
          end else if (slice_limit) begin
            slices_q <= need_t'(req_restarts_q) + need_t'(RcSliceSpare) + need_t'(tail_slices_q)
                + need_t'(early_closes_q);
          end else begin
            slices_q <= '0;
          end
          mb_state_q <= MbNeed;
        end
        MbNeed: begin
          need_q <= need_t'(base_q) + need_t'(RcForceOverheadBits) + (slices_q << RcSliceHeaderShift);
          mb_state_q <= MbTriple;
        end
        MbTriple: begin
          need3_q <= need3_t'(need_q) + (need3_t'(need_q) << 1);
          mb_state_q <= MbClip;
        end
        MbClip: begin
          if (early_q) begin
            mb_qp_q <= qp_pic_i;
          end else begin
            mb_qp_q <= clip_result;
          end

          // Underflow guard, or the budget spent with QP already at its limit
          over_q <= ($signed(
            {1'b0, need3_q}
          ) > force_limit_q) || (budget_over_q && (clip_result == qp_max_i));
          mb_state_q <= MbOut;
        end

        // Forcing is sticky from the lowest forced address, which a reissued macroblock
        // below it finds again by the same formula
        MbOut: begin
          qp_valid_q  <= 1'b1;
          qp_forced_q <= over_q || (forced_seen_q && (forced_first_q < req_addr_q));
          if (over_q && (!forced_seen_q || (req_addr_q < forced_first_q))) begin
            forced_seen_q  <= 1'b1;
            forced_first_q <= req_addr_q;
          end
          mb_state_q <= MbIdle;
        end
        default: mb_state_q <= MbIdle;
      endcase
    end
  end

  // Table writes
  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      cum_bits_q[commit_slot]   <= commit_sum_next;
      cum_linear_q[commit_slot] <= commit_linear_next;
    end
    if (mb_state_q == MbOut) begin
      qp_table_q[slot_t'(req_addr_q)] <= mb_qp_q;
    end
  end

  assign qp_valid_o = qp_valid_q;
  assign qp_o = mb_qp_q;
  assign qp_forced_o = qp_forced_q;
  assign sum_qp_o = sum_qp_q;

`ifndef SYNTHESIS
  commits_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> commit_i.addr == committed_q)
  else $error("kul_rc: commit of %0d, expected %0d", commit_i.addr, committed_q);
  requests_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> (qp_req_i.addr <= mb_next_q) && (qp_req_i.addr >= committed_q))
  else
    $error(
      "kul_rc: QP request for %0d, next %0d, committed %0d", qp_req_i.addr, mb_next_q, committed_q
    );
  lag_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mb_state_q == MbWait) && lag_ready && !early_q |-> 32'(committed_q - lag_addr_q) <= TableDepth)
  else $error("kul_rc: commit table overwritten before its request");
  qp_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i && rc_on_i |-> 32'(mb_next_q - commit_i.addr) <= TableDepth)
  else $error("kul_rc: QP table overwritten before its commit");
  forced_needs_rc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qp_valid_o && qp_forced_o |-> rc_on_i)
  else $error("kul_rc: forced macroblock with rate control off");
  qp_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qp_valid_o |-> 32'(qp_o) <= 51)
  else $error("kul_rc: QP %0d out of range", qp_o);
`endif

endmodule
