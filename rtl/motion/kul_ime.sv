// Integer motion estimation. Each P macroblock locks the search window, streams window
// rows into kul_ime_sad in passes of 79 (four bands of 32 columns, each band split into
// 32 / ime_candidates passes) and gets back the best candidate of each of the nine
// partitions, from which the mode of lowest cost is chosen. The next macroblock starts
// feeding while the previous one drains, because its predictor needs the left result only
// by the time its first candidate row reaches the cost stage.
module kul_ime
  import kul_pkg::*;
  import kul_motion_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the width and the picture type are used
  input  pic_t        pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        pic_start_i,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  mb_token_t   in_token_i,
  input  mb_beat_t    in_beat_i,
  output win_req_t    win_req_o,
  input  win_rsp_t    win_rsp_i,
  input  logic        final_valid_i,
  input  mb_rec_t     final_i,
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output ime_result_t out_result_o,
  output mb_beat_t    out_beat_o
);

  localparam int unsigned BeatDepth = 2 * SrcBeats;
  localparam int unsigned ColWidth = (Cfg.max_width_mbs > 1) ? unsigned'($clog2(
      Cfg.max_width_mbs
  )) : 32'd1;
  localparam int unsigned DrainCycles = WinRdLatency + 1;

  // Search lanes and the column passes of each band
  localparam int unsigned Lanes = Cfg.ime_candidates;
  localparam int unsigned Passes = ImeLanes / Lanes;
  localparam int unsigned PassWidth = (Passes > 1) ? unsigned'($clog2(Passes)) : 32'd1;
  localparam int unsigned SadCols = ImeCols - ImeLanes + Lanes;
  localparam int unsigned RowsPerMb = ImeBands * Passes * ImeRows;

  typedef enum logic [1:0] {
    FeedIdle,
    FeedLock,
    FeedRun,
    FeedDrain
  } feed_state_e;

  typedef enum logic [1:0] {
    NbIdle,
    NbReadUp,
    NbReadUpRight,
    NbWait
  } nb_state_e;

  // Input beats
  logic [4:0] in_count_q;
  logic next_full_q;
  mb_token_t next_token_q;
  beat_t [15:0] next_luma_q;
  logic in_fire;
  logic beat_push;
  logic beat_in_ready;
  mb_beat_t beat_push_data;

  // No input is accepted during reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign in_ready_o = active_q && !next_full_q && ((in_count_q >= 5'(SrcBeats)) || beat_in_ready);
  assign in_fire = in_valid_i && in_ready_o;
  assign beat_push = in_fire && (in_count_q < 5'(SrcBeats));
  assign beat_push_data.data = in_beat_i.data;
  assign beat_push_data.last = (in_count_q == 5'(SrcBeats - 1));

  logic start;
  logic bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q   <= '0;
      next_full_q  <= 1'b0;
      next_token_q <= '0;
    end else begin
      if (in_fire) begin
        if (in_count_q == '0) begin
          next_token_q <= in_token_i;
        end
        if (in_beat_i.last) begin
          in_count_q  <= '0;
          next_full_q <= 1'b1;
        end else begin
          in_count_q <= in_count_q + 5'd1;
        end
      end
      if (start || bypass) begin
        next_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && (in_count_q < 5'd16)) begin
      next_luma_q[in_count_q[3:0]] <= in_beat_i.data;
    end
  end

  // Feed sequencer
  feed_state_e feed_q;
  logic [1:0] band_q;
  logic [PassWidth-1:0] pass_q;
  logic [6:0] row_q;
  logic [1:0] drain_q;
  logic slot_q;
  logic [1:0] inflight_q;
  logic [1:0] res_count;
  logic res_in_ready;
  logic credit_ok;
  logic feed_last;
  logic pass_last;
  logic mode_push;

  assign credit_ok = (32'(res_count) + 32'(inflight_q)) < 32'd2;
  assign start = (feed_q == FeedLock) && win_rsp_i.lock_ready;
  assign bypass = (feed_q == FeedIdle) && next_full_q && !pic_i.p_pic && (inflight_q == '0) &&
      res_in_ready && !pic_start_i;
  assign pass_last = (pass_q == PassWidth'(Passes - 1));
  assign feed_last = (band_q == 2'(ImeBands - 1)) && pass_last && (row_q == 7'(ImeRows - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_q <= FeedIdle;
      band_q <= '0;
      pass_q <= '0;
      row_q <= '0;
      drain_q <= '0;
      slot_q <= 1'b0;
      inflight_q <= '0;
    end else begin
      case (feed_q)
        FeedIdle: begin
          if (next_full_q && pic_i.p_pic && credit_ok && !pic_start_i) begin
            feed_q <= FeedLock;
          end
        end
        FeedLock: begin
          if (win_rsp_i.lock_ready) begin
            feed_q <= FeedRun;
            band_q <= '0;
            pass_q <= '0;
            row_q  <= '0;
            slot_q <= !slot_q;
          end
        end
        FeedRun: begin
          if (feed_last) begin
            feed_q  <= FeedDrain;
            drain_q <= 2'(DrainCycles - 1);
          end else if (row_q == 7'(ImeRows - 1)) begin
            row_q <= '0;
            if (pass_last) begin
              pass_q <= '0;
              band_q <= band_q + 2'd1;
            end else begin
              pass_q <= pass_q + PassWidth'(1);
            end
          end else begin
            row_q <= row_q + 7'd1;
          end
        end
        FeedDrain: begin
          if (drain_q == '0) begin
            feed_q <= FeedIdle;
          end else begin
            drain_q <= drain_q - 2'd1;
          end
        end
        default: feed_q <= FeedIdle;
      endcase
      inflight_q <= inflight_q + 2'(start) - 2'(mode_push);
    end
  end

  // Current macroblock, one slot per macroblock in flight
  mb_token_t [1:0] token_q;
  logic [1:0][6:0] lambda_q;
  beat_t [15:0] cur_luma_q;
  logic start_slot;

  assign start_slot = !slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q  <= '0;
      lambda_q <= '0;
    end else if (start) begin
      token_q[start_slot]  <= next_token_q;
      lambda_q[start_slot] <= lambda(next_token_q.qp);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      cur_luma_q <= next_luma_q;
    end
  end

  // Window requests
  mb_x_t feed_x;
  mb_y_t feed_y;
  ime_tag_t issue_tag;

  assign feed_x = token_q[slot_q].x;
  assign feed_y = token_q[slot_q].y;
  assign issue_tag.valid = (row_q >= 7'd15);
  assign issue_tag.slot = slot_q;
  assign issue_tag.band = band_q;
  assign issue_tag.dy_index = 6'(row_q - 7'd15);
  assign issue_tag.first = (band_q == '0) && (pass_q == '0) && (row_q == 7'd15);
  assign issue_tag.last = feed_last;

  always_comb begin
    win_req_o = '0;
    win_req_o.lock_valid = (feed_q == FeedLock);
    win_req_o.lock_x = next_token_q.x;
    win_req_o.lock_y = next_token_q.y;
    win_req_o.rd_valid = (feed_q == FeedRun);
    win_req_o.rd.col = signed'({2'b00, feed_x} + {7'b0, band_q, 1'b0}) - 10'sd4;
    win_req_o.rd.row = signed'({1'b0, feed_y, 4'b0000} + {6'b0, row_q}) - 13'sd32;
    win_req_o.rd.chroma = 1'b0;
  end

  // Read data alignment
  logic [WinRdLatency-1:0] rd_issued_q;
  ime_tag_t [WinRdLatency-1:0] rd_tag_q;
  logic [WinRdLatency-1:0][PassWidth-1:0] rd_pass_q;
  logic [PassWidth-1:0] sad_pass;
  logic [4:0] sad_column;
  logic [SadCols-1:0][7:0] sad_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issued_q <= '0;
      rd_tag_q <= '0;
      rd_pass_q <= '0;
    end else begin
      rd_issued_q[0] <= win_req_o.rd_valid;
      rd_tag_q[0] <= issue_tag;
      rd_pass_q[0] <= pass_q;
      for (int unsigned i = 1; i < WinRdLatency; i++) begin
        rd_issued_q[i] <= rd_issued_q[i-1];
        rd_tag_q[i] <= rd_tag_q[i-1];
        rd_pass_q[i] <= rd_pass_q[i-1];
      end
    end
  end

  // A pass reads the three strips of its band and keeps the columns of its own lanes
  assign sad_pass   = rd_pass_q[WinRdLatency-1];
  assign sad_column = 5'(32'(sad_pass) * Lanes);

  always_comb begin
    sad_row = win_rsp_i.rd_data[SadCols-1:0];
    for (int unsigned p = 1; p < Passes; p++) begin
      if (sad_pass == PassWidth'(p)) begin
        sad_row = win_rsp_i.rd_data[p*Lanes+:SadCols];
      end
    end
  end

  // Search datapath
  mv_t [1:0] pest_q;
  logic best_valid;
  logic best_slot;
  ime_key_t [ImeParts-1:0] best;
  logic sad_busy;

  kul_ime_sad #(
    .Lanes(Lanes)
  ) u_sad (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .load_i      (rd_issued_q[WinRdLatency-1]),
    .row_i       (sad_row),
    .tag_i       (rd_tag_q[WinRdLatency-1]),
    .column_i    (sad_column),
    .src_i       (cur_luma_q),
    .pest_i      (pest_q),
    .lambda_i    (lambda_q),
    .best_valid_o(best_valid),
    .best_slot_o (best_slot),
    .best_o      (best),
    .busy_o      (sad_busy)
  );

  // Row store of final vectors
  nb_state_e nb_q;
  logic rs_rd_valid;
  logic [ColWidth-1:0] rs_rd_col;
  row_entry_t rs_entry;
  ref_mv_t up_q;
  ref_mv_t up_right_q;
  ref_mv_t up_left_q;
  ref_mv_t saved_up_q;
  mb_token_t nb_token;

  assign nb_token = token_q[slot_q];
  assign rs_rd_valid = (nb_q == NbReadUp) || (nb_q == NbReadUpRight);
  assign rs_rd_col = (nb_q == NbReadUp) ? ColWidth'(nb_token.x) : ColWidth'(nb_token.x + 8'd1);

  kul_mv_rowstore #(
    .Cfg(Cfg)
  ) u_rowstore (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .final_valid_i(final_valid_i),
    .final_i      (final_i),
    .rd_valid_i   (rs_rd_valid),
    .rd_col_i     (rs_rd_col),
    .rd_entry_o   (rs_entry)
  );

  // The upper entry of this macroblock is kept as the upper-left entry of the next one,
  // because the row store column may already hold the left macroblock's own record by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nb_q <= NbIdle;
      up_q <= '0;
      up_right_q <= '0;
      up_left_q <= '0;
      saved_up_q <= '0;
    end else begin
      case (nb_q)
        NbIdle: begin
          if (start) begin
            nb_q <= NbReadUp;
          end
        end
        NbReadUp: nb_q <= NbReadUpRight;
        NbReadUpRight: begin
          nb_q <= NbWait;
          up_q <= '{inter: rs_entry.inter, mv: rs_entry.q2};
          up_left_q <= saved_up_q;
          saved_up_q <= '{inter: rs_entry.inter, mv: rs_entry.q3};
        end
        NbWait: begin
          nb_q <= NbIdle;
          up_right_q <= '{inter: rs_entry.inter, mv: rs_entry.q2};
        end
        default:  nb_q <= NbIdle;
      endcase
    end
  end

  // Estimated predictor, once the left macroblock's result is known
  logic pest_pending_q;
  logic [1:0] pest_valid_q;
  mv_t left_mv_q;
  mb_addr_t left_addr_q;
  logic pest_fire;
  nb_mv_t nb_a;
  nb_mv_t nb_b;
  nb_mv_t nb_c;
  logic [MbXWidth:0] width_mbs;

  assign width_mbs = pic_i.width_mbs;
  assign pest_fire = pest_pending_q && (nb_q == NbIdle) && (inflight_q == 2'd1);

  always_comb begin
    nb_a.avail = avail_left(nb_token);
    nb_a.inter = 1'b1;
    nb_a.mv = left_mv_q;
    nb_b.avail = avail_up(nb_token, width_mbs);
    nb_b.inter = up_q.inter;
    nb_b.mv = up_q.mv;
    if (avail_up_right(nb_token, width_mbs)) begin
      nb_c.avail = 1'b1;
      nb_c.inter = up_right_q.inter;
      nb_c.mv = up_right_q.mv;
    end else begin
      nb_c.avail = avail_up_left(nb_token, width_mbs);
      nb_c.inter = up_left_q.inter;
      nb_c.mv = up_left_q.mv;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pest_pending_q <= 1'b0;
      pest_valid_q <= '0;
      pest_q <= '0;
    end else begin
      if (start) begin
        pest_pending_q <= 1'b1;
        pest_valid_q[start_slot] <= 1'b0;
      end else if (pest_fire) begin
        pest_pending_q <= 1'b0;
        pest_valid_q[slot_q] <= 1'b1;
        pest_q[slot_q] <= mvp_median(nb_a, nb_b, nb_c);
      end
    end
  end

  // Mode costs
  logic mode_valid_q;
  logic mode_slot_q;
  cost_t [3:0] mode_cost_q;
  ime_key_t [ImeParts-1:0] mode_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_valid_q <= 1'b0;
      mode_slot_q  <= 1'b0;
    end else begin
      mode_valid_q <= best_valid;
      mode_slot_q  <= best_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (best_valid) begin
      cost_t lam;
      lam = cost_t'(lambda_q[best_slot]);
      mode_key_q <= best;
      mode_cost_q[0] <= cost_t'(best[0].cost) + lam;
      mode_cost_q[1] <= cost_t'(best[1].cost) + cost_t'(best[2].cost) + 3 * lam;
      mode_cost_q[2] <= cost_t'(best[3].cost) + cost_t'(best[4].cost) + 3 * lam;
      mode_cost_q[3] <= cost_t'(best[5].cost) + cost_t'(best[6].cost) + cost_t'(best[7].cost) +
          cost_t'(best[8].cost) + 9 * lam;
    end
  end

  // Mode choice, ties in the order 16x16, 16x8, 8x16, 8x8
  function automatic mv_t key_mv(input logic [6:0] dx, input logic [5:0] dy);
    mv_t mv;
    mv.x = (mv_comp_t'(dx) - mv_comp_t'(64)) <<< 2;
    mv.y = (mv_comp_t'(dy) - mv_comp_t'(32)) <<< 2;
    return mv;
  endfunction

  ime_result_t mode_result;
  logic [1:0] pick_low;
  logic [1:0] pick_high;
  logic [1:0] pick;

  assign mode_push = mode_valid_q;
  assign pick_low = (mode_cost_q[1] < mode_cost_q[0]) ? 2'd1 : 2'd0;
  assign pick_high = (mode_cost_q[3] < mode_cost_q[2]) ? 2'd3 : 2'd2;
  assign pick = (mode_cost_q[pick_high] < mode_cost_q[pick_low]) ? pick_high : pick_low;

  always_comb begin
    mode_result = '0;
    mode_result.token = token_q[mode_slot_q];
    mode_result.part = part_e'(pick);
    mode_result.cost = mode_cost_q[pick];
    case (part_e'(pick))
      Part16x16: begin
        mode_result.mv[0] = key_mv(mode_key_q[0].dx, mode_key_q[0].dy);
      end
      Part16x8: begin
        mode_result.mv[0] = key_mv(mode_key_q[1].dx, mode_key_q[1].dy);
        mode_result.mv[1] = key_mv(mode_key_q[2].dx, mode_key_q[2].dy);
      end
      Part8x16: begin
        mode_result.mv[0] = key_mv(mode_key_q[3].dx, mode_key_q[3].dy);
        mode_result.mv[1] = key_mv(mode_key_q[4].dx, mode_key_q[4].dy);
      end
      Part8x8: begin
        for (int unsigned q = 0; q < 4; q++) begin
          mode_result.mv[q] = key_mv(mode_key_q[5+q].dx, mode_key_q[5+q].dy);
        end
      end
      default: ;
    endcase
  end

  // Left estimate for the next macroblock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_mv_q   <= '0;
      left_addr_q <= '0;
    end else if (mode_push) begin
      left_mv_q   <= quad_mv(mode_result.part, mode_result.mv, 1);
      left_addr_q <= mode_result.token.addr;
    end
  end

  // Results and forwarded source beats
  ime_result_t bypass_result;
  ime_result_t res_push_data;
  logic res_out_valid;
  logic beat_out_valid;
  logic out_fire;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;

  always_comb begin
    bypass_result = '0;
    bypass_result.token = next_token_q;
    res_push_data = mode_push ? mode_result : bypass_result;
  end

  kul_fifo #(
    .data_t(ime_result_t),
    .Depth (2)
  ) u_res_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (mode_push || bypass),
    .in_ready_o (res_in_ready),
    .in_data_i  (res_push_data),
    .out_valid_o(res_out_valid),
    .out_ready_i(out_fire && out_beat_o.last),
    .out_data_o (out_result_o),
    .count_o    (res_count)
  );

  kul_fifo #(
    .data_t(mb_beat_t),
    .Depth (BeatDepth)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (beat_push),
    .in_ready_o (beat_in_ready),
    .in_data_i  (beat_push_data),
    .out_valid_o(beat_out_valid),
    .out_ready_i(out_fire),
    .out_data_o (out_beat_o),
    .count_o    (beat_count)
  );

  assign out_valid_o = res_out_valid && beat_out_valid;
  assign out_fire = out_valid_o && out_ready_i;

// verilog_format: off
`ifndef SYNTHESIS
  if ((Lanes == 0) || (ImeLanes % Lanes != 0)) begin : g_lanes_check
    $error("kul_ime: ime_candidates of %0d does not divide %0d", Lanes, ImeLanes);
  end

  // Window rows issued since the lock, for the pass count
  int unsigned rows_issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_issued_q <= 0;
    end else if (start) begin
      rows_issued_q <= 0;
    end else if (win_req_o.rd_valid) begin
      rows_issued_q <= rows_issued_q + 1;
    end
  end

  input_last_on_final_beat : assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |->
      (in_beat_i.last == (in_count_q == 5'(SearchBeats - 1))))
    else $error("kul_ime: input macroblock is not %0d beats", SearchBeats);
  input_token_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire &&
      (in_count_q != '0) |-> (in_token_i == next_token_q))
    else $error("kul_ime: token changed inside a macroblock");
  read_data_returns : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_issued_q[WinRdLatency-1] |-> win_rsp_i.rd_valid)
    else $error("kul_ime: window read data missing");
  lock_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) win_req_o.lock_valid &&
      !win_rsp_i.lock_ready |=> win_req_o.lock_valid && $stable(win_req_o.lock_x) &&
      $stable(win_req_o.lock_y))
    else $error("kul_ime: lock request dropped or changed");
  predictor_ready : assert property (@(posedge clk_i) disable iff (!rst_ni) win_req_o.rd_valid &&
      issue_tag.valid |-> pest_valid_q[slot_q])
    else $error("kul_ime: candidate row issued before its predictor");
  result_has_room : assert property (@(posedge clk_i) disable iff (!rst_ni) mode_push |->
      res_in_ready && !bypass)
    else $error("kul_ime: result FIFO full at mode decision");
  left_is_previous : assert property (@(posedge clk_i) disable iff (!rst_ni) pest_fire && nb_a.avail
      |-> (left_addr_q + mb_addr_t'(1) == nb_token.addr))
    else $error("kul_ime: left estimate is not the left macroblock");
  inflight_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= 2'd2)
    else $error("kul_ime: more than two macroblocks in flight");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i
      |=> out_valid_o && $stable(out_result_o) && $stable(out_beat_o))
    else $error("kul_ime: output changed under backpressure");
  beat_count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(beat_count) <=
      BeatDepth)
    else $error("kul_ime: beat FIFO count out of range");
  pass_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pass_q) < Passes)
    else $error("kul_ime: pass %0d of %0d", pass_q, Passes);
  rows_per_macroblock : assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_req_o.rd_valid && feed_last |-> (rows_issued_q == RowsPerMb - 1))
    else $error("kul_ime: %0d window rows in a macroblock, expected %0d", rows_issued_q + 1,
                RowsPerMb);
  idle_at_picture_start : assert property (@(posedge clk_i) disable iff (!rst_ni) pic_start_i |->
      (feed_q == FeedIdle) && (inflight_q == '0) && !sad_busy)
    else $error("kul_ime: picture started with a macroblock in flight");
`endif
// verilog_format: on

endmodule
