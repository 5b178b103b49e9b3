// Early slice close of kul_mb_ctrl. We keep the committed bits of the picture as running
// sums, the last sixteen of them by address, and the sum at the current slice's first
// macroblock. A check for macroblock m then tests S * (k + D) > 8 * SLICE_MAX * k in the
// form k * (S - 8 * SLICE_MAX) + D * S > 0, with k times the margin done by a serial
// shift-add multiplier over the 16 bits of k.
module kul_mb_slice
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     pic_start_i,
  input  logic     [         15:0] slice_max_i,
  input  logic                     commit_valid_i,
  input  mb_addr_t                 commit_addr_i,
  input  logic     [         15:0] commit_bits_i,
  input  logic                     slice_start_i,
  input  mb_addr_t                 slice_start_addr_i,
  input  logic                     check_start_i,
  input  mb_addr_t                 check_addr_i,
  input  mb_addr_t                 check_first_i,
  input  logic                     cancel_i,
  output logic                     check_done_o,
  output logic                     check_close_o,
  output logic     [MbAddrWidth:0] committed_o
);

  localparam int unsigned Lag = Cfg.rc_lag;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned HistoryWidth = $clog2(HistoryDepth);
  localparam int unsigned SumWidth = 32;
  localparam int unsigned MarginWidth = SumWidth + 2;
  localparam int unsigned ProductWidth = MarginWidth + MbAddrWidth + 1;
  localparam int unsigned CountWidth = $clog2(MbAddrWidth + 1);

  typedef logic [MbAddrWidth:0] mb_count_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef logic signed [MarginWidth-1:0] margin_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  typedef enum logic [2:0] {
    CheckIdle,
    CheckSum,
    CheckMargin,
    CheckMultiply,
    CheckCompare
  } check_e;

  // Committed bits
  sum_t total_q;
  sum_t history_q[HistoryDepth];
  mb_count_t committed_q;
  sum_t base_q;
  logic base_pending_q;
  mb_addr_t base_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
      committed_q <= '0;
      for (int i = 0; i < HistoryDepth; i++) begin
        history_q[i] <= '0;
      end
    end else if (pic_start_i) begin
      total_q <= '0;
      committed_q <= '0;
    end else if (commit_valid_i) begin
      total_q <= total_q + sum_t'(commit_bits_i);
      committed_q <= mb_count_t'(commit_addr_i) + 1'b1;
      history_q[commit_addr_i[HistoryWidth-1:0]] <= total_q + sum_t'(commit_bits_i);
    end
  end

  assign committed_o = committed_q;

  // The sum at a new slice's first macroblock is taken once everything before it has
  // committed, which is always before the first check that needs it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      base_pending_q <= 1'b0;
      base_addr_q <= '0;
    end else if (pic_start_i) begin
      base_q <= '0;
      base_pending_q <= 1'b0;
    end else if (slice_start_i) begin
      base_pending_q <= 1'b1;
      base_addr_q <= slice_start_addr_i;
    end else if (base_pending_q && (committed_q == mb_count_t'(base_addr_q))) begin
      base_q <= total_q;
      base_pending_q <= 1'b0;
    end
  end

  // Check of one macroblock
  check_e check_q;
  sum_t slice_bits_q;
  logic [MbAddrWidth-1:0] count_q;
  margin_t margin_q;
  product_t product_q;
  logic [CountWidth-1:0] step_q;
  logic close_q;
  logic done_q;

  logic in_reach;
  mb_count_t lag_addr;
  mb_addr_t count;

  assign in_reach = (slice_max_i != '0)
      && (mb_count_t'(check_addr_i) >= mb_count_t'(check_first_i) + mb_count_t'(Lag));
  assign lag_addr = mb_count_t'(check_addr_i) - mb_count_t'(Lag);
  assign count = mb_addr_t'(lag_addr) - check_first_i + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= CheckIdle;
      slice_bits_q <= '0;
      count_q <= '0;
      margin_q <= '0;
      product_q <= '0;
      step_q <= '0;
      close_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (cancel_i || pic_start_i) begin
        check_q <= CheckIdle;
      end else begin
        case (check_q)
          CheckIdle: begin
            if (check_start_i) begin
              if (in_reach) begin
                check_q <= CheckSum;
                slice_bits_q <= history_q[lag_addr[HistoryWidth-1:0]] - base_q;
                count_q <= count;
              end else begin
                close_q <= 1'b0;
                done_q  <= 1'b1;
              end
            end
          end
          CheckSum: begin
            check_q <= CheckMargin;
            margin_q <= margin_t'({2'b0, slice_bits_q}) - margin_t'({1'b0, slice_max_i, 3'b000});
            product_q <= '0;
            step_q <= '0;
          end
          CheckMargin, CheckMultiply: begin
            check_q <= CheckMultiply;
            product_q <= (product_q <<< 1)
                + (count_q[MbAddrWidth-1] ? product_t'(margin_q) : product_t'(0));
            count_q <= count_q << 1;
            step_q <= step_q + 1'b1;
            if (32'(step_q) == MbAddrWidth - 1) begin
              check_q <= CheckCompare;
            end
          end
          CheckCompare: begin
            check_q <= CheckIdle;
            close_q <= (product_q + product_t'(Lag) * product_t'({1'b0, slice_bits_q}))
                > product_t'(0);
            done_q <= 1'b1;
          end
          default: check_q <= CheckIdle;
        endcase
      end
    end
  end

  assign check_done_o  = done_q;
  assign check_close_o = close_q;

`ifndef SYNTHESIS
  commits_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i && !pic_start_i |-> mb_count_t'(commit_addr_i) == committed_q)
  else $error("kul_mb_slice: commit of %0d out of order", commit_addr_i);
  check_after_lag_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_start_i && in_reach |-> (committed_q > lag_addr) && !base_pending_q)
  else $error("kul_mb_slice: check of %0d before its lag commit", check_addr_i);
  check_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_start_i |-> (check_q == CheckIdle) && !done_q)
  else $error("kul_mb_slice: check started while one is running");
`endif

endmodule
