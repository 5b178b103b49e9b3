// Candidate engine of kul_fme. A step issues one 4x4 block pair a cycle for each of its
// candidates (nine half-sample or eight quarter-sample ones around mv_i, or the single
// vector of a final or skip pass) through two interpolator and SATD lanes. Search steps
// end in the best key of the partition, final and skip passes write their prediction.
module kul_fme_search
  import kul_pkg::*;
  import kul_motion_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              start_i,
  input  lane_mode_e                        mode_i,
  input  logic                              quarter_i,
  input  mv_t                               mv_i,
  input  mv_t                               region_mv_i,
  input  mv_t                               pred_mv_i,
  input  logic       [ 6:0]                 lambda_i,
  input  logic       [ 4:0]                 part_x_i,
  input  logic       [ 4:0]                 part_y_i,
  input  logic       [ 4:0]                 part_w_i,
  input  logic       [ 4:0]                 part_h_i,
  input  logic       [21:0][21:0][7:0]      region_i,
  input  beat_t      [15:0]                 src_i,
  output logic                              busy_o,
  output fme_key_t                          best_o,
  output logic       [19:0]                 skip_satd_o,
  output logic       [ 1:0]                 luma_valid_o,
  output logic       [ 1:0]                 luma_skip_o,
  output logic       [ 1:0][ 1:0]           luma_bx_o,
  output logic       [ 1:0][ 1:0]           luma_by_o,
  output logic       [ 1:0][ 3:0][3:0][7:0] luma_pred_o
);

  // Candidate issue to the two lanes
  logic issue_active_q;
  lane_mode_e issue_mode_q;
  logic issue_quarter_q;
  logic [1:0] cand_x_q;
  logic [1:0] cand_y_q;
  logic [1:0] pair_x_q;
  logic [1:0] pair_y_q;
  logic [3:0] cand_index;
  mv_t base_mv_q;
  mv_t region_mv_q;
  mv_t issue_mv;
  logic issue_last_pair;
  logic issue_last_cand;
  logic issue_fire;

  function automatic mv_comp_t step(input logic [1:0] index, input logic half);
    mv_comp_t offset;
    offset = mv_comp_t'(index) - mv_comp_t'(1);
    return half ? (offset <<< 1) : offset;
  endfunction

  assign cand_index = {cand_y_q, 2'b00} - {2'b00, cand_y_q} + {2'b00, cand_x_q};
  assign issue_mv.x = (issue_mode_q == LaneSearch) ? base_mv_q.x + step(
      cand_x_q, !issue_quarter_q
  ) : base_mv_q.x;
  assign issue_mv.y = (issue_mode_q == LaneSearch) ? base_mv_q.y + step(
      cand_y_q, !issue_quarter_q
  ) : base_mv_q.y;
  assign issue_last_pair = ({pair_x_q, 3'b000} + 5'd8 >= part_w_i) &&
      (5'({pair_y_q, 2'b00}) + 5'd4 >= part_h_i);
  assign issue_last_cand = (issue_mode_q != LaneSearch) || ((cand_x_q == 2'd2) && (cand_y_q == 2'd2));
  assign issue_fire = issue_active_q;

  logic [1:0] lane_valid;
  lane_tag_t [1:0] lane_tag;
  logic [1:0][8:0][8:0][7:0] lane_window;

  always_comb begin
    logic [4:0] offset_x;
    logic [4:0] offset_y;
    offset_x = 5'(unsigned'((issue_mv.x >>> 2) - (region_mv_q.x >>> 2) + 12'sd1));
    offset_y = 5'(unsigned'((issue_mv.y >>> 2) - (region_mv_q.y >>> 2) + 12'sd1));
    for (int unsigned l = 0; l < 2; l++) begin
      logic [4:0] wx;
      logic [4:0] wy;
      wx = {pair_x_q, 3'b000} + 5'(l << 2) + offset_x;
      wy = 5'({pair_y_q, 2'b00}) + offset_y;
      lane_valid[l] = issue_fire;
      lane_tag[l].mode = issue_mode_q;
      lane_tag[l].cand = cand_index;
      lane_tag[l].last = issue_last_pair;
      lane_tag[l].bx = 2'(part_x_i >> 2) + {pair_x_q[0], 1'b0} + 2'(l);
      lane_tag[l].by = 2'(part_y_i >> 2) + pair_y_q;
      for (int unsigned r = 0; r < 9; r++) begin
        for (int unsigned c = 0; c < 9; c++) begin
          lane_window[l][r][c] = region_i[wy+5'(r)][wx+5'(c)];
        end
      end
    end
  end

  // Lane inputs are registered because the region select is a wide mux
  logic [1:0] lane_valid_q;
  lane_tag_t [1:0] lane_tag_q;
  logic [1:0][8:0][8:0][7:0] lane_window_q;
  logic [1:0] lane_frac_x_q;
  logic [1:0] lane_frac_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= lane_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_tag_q <= lane_tag;
    lane_window_q <= lane_window;
    lane_frac_x_q <= unsigned'(issue_mv.x[1:0]);
    lane_frac_y_q <= unsigned'(issue_mv.y[1:0]);
  end

  // Interpolator and SATD lanes
  logic [1:0] interp_valid;
  lane_tag_t [1:0] interp_tag;
  logic [1:0][3:0][3:0][7:0] interp_pred;
  logic [1:0] satd_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both lanes carry the same candidate, so only lane 0's tag is read
  lane_tag_t [1:0] satd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][14:0] satd;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    logic [3:0][3:0][7:0] src_block;

    always_comb begin
      for (int unsigned r = 0; r < 4; r++) begin
        for (int unsigned c = 0; c < 4; c++) begin
          src_block[r][c] = src_i[{interp_tag[l].by, 2'(r)}][8*{interp_tag[l].bx, 2'(c)}+:8];
        end
      end
    end

    kul_fme_interp #(
      .tag_t(lane_tag_t)
    ) u_interp (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (lane_valid_q[l]),
      .tag_i   (lane_tag_q[l]),
      .window_i(lane_window_q[l]),
      .frac_x_i(lane_frac_x_q),
      .frac_y_i(lane_frac_y_q),
      .valid_o (interp_valid[l]),
      .tag_o   (interp_tag[l]),
      .pred_o  (interp_pred[l])
    );

    kul_fme_satd #(
      .tag_t(lane_tag_t)
    ) u_satd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(interp_valid[l] && (interp_tag[l].mode != LaneFinal)),
      .tag_i  (interp_tag[l]),
      .src_i  (src_block),
      .pred_i (interp_pred[l]),
      .valid_o(satd_valid[l]),
      .tag_o  (satd_tag[l]),
      .satd_o (satd[l])
    );
  end

  // Vector cost, distance and range of the nine candidates of the current step. They
  // follow base_mv_q and pred_mv_i two cycles later, well before the first SATD returns.
  logic [8:0][3:0] tab_bits_x_q;
  logic [8:0][3:0] tab_bits_y_q;
  fme_key_t [8:0] tab_key1_q;
  logic [8:0] tab_in_range1_q;
  fme_key_t [8:0] tab_key_q;
  logic [8:0] tab_in_range_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned cy = 0; cy < 3; cy++) begin
      for (int unsigned cx = 0; cx < 3; cx++) begin
        mv_t v;
        v.x = base_mv_q.x + step(2'(cx), !issue_quarter_q);
        v.y = base_mv_q.y + step(2'(cy), !issue_quarter_q);
        tab_bits_x_q[3*cy+cx] <= mvd_bitlen(14'(v.x) - 14'(pred_mv_i.x));
        tab_bits_y_q[3*cy+cx] <= mvd_bitlen(14'(v.y) - 14'(pred_mv_i.y));
        tab_key1_q[3*cy+cx].cost <= '0;
        tab_key1_q[3*cy+cx].l1 <= 10'(v.x[11] ? unsigned'(-v.x) : unsigned'(v.x)) +
            10'(v.y[11] ? unsigned'(-v.y) : unsigned'(v.y));
        tab_key1_q[3*cy+cx].vy <= 9'(unsigned'(v.y + 12'sd131));
        tab_key1_q[3*cy+cx].vx <= 10'(unsigned'(v.x + 12'sd259));
        tab_in_range1_q[3*cy+cx] <= (v.x >= -12'sd259) && (v.x <= 12'sd255) &&
            (v.y >= -12'sd131) && (v.y <= 12'sd127);
      end
    end
    for (int unsigned i = 0; i < 9; i++) begin
      tab_key_q[i] <= tab_key1_q[i];
      tab_key_q[i].cost <= 20'(lambda_i) *
          ((20'(tab_bits_x_q[i]) + 20'(tab_bits_y_q[i])) * 20'd2 + 20'd2);
    end
    tab_in_range_q <= tab_in_range1_q;
  end

  // Candidate SATD totals, then the cost compare against the best key
  logic [19:0] satd_acc_q;
  logic [19:0] cand_satd;
  logic [19:0] total_q;
  logic [3:0] total_cand_q;
  logic total_search_q;
  logic total_skip_q;
  fme_key_t best_q;
  fme_key_t cand_key;
  logic [1:0] pending_q;
  logic [19:0] skip_satd_q;

  assign cand_satd = satd_acc_q + 20'(satd[0]) + 20'(satd[1]);

  always_comb begin
    cand_key = tab_key_q[total_cand_q];
    cand_key.cost = tab_key_q[total_cand_q].cost + total_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satd_acc_q <= '0;
      total_q <= '0;
      total_cand_q <= '0;
      total_search_q <= 1'b0;
      total_skip_q <= 1'b0;
      best_q <= '1;
      skip_satd_q <= '0;
    end else begin
      total_search_q <= satd_valid[0] && satd_tag[0].last && (satd_tag[0].mode == LaneSearch);
      total_skip_q   <= satd_valid[0] && satd_tag[0].last && (satd_tag[0].mode == LaneSkip);
      if (satd_valid[0]) begin
        satd_acc_q <= satd_tag[0].last ? '0 : cand_satd;
        total_q <= cand_satd;
        total_cand_q <= satd_tag[0].cand;
      end
      if (total_search_q && tab_in_range_q[total_cand_q] && (cand_key < best_q)) begin
        best_q <= cand_key;
      end
      if (total_skip_q) begin
        skip_satd_q <= total_q;
      end
      if (start_i && (mode_i == LaneSearch) && !quarter_i) begin
        best_q <= '1;
      end
    end
  end

  // Step sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_mode_q <= LaneSearch;
      issue_quarter_q <= 1'b0;
      cand_x_q <= '0;
      cand_y_q <= '0;
      pair_x_q <= '0;
      pair_y_q <= '0;
      base_mv_q <= '0;
      region_mv_q <= '0;
      pending_q <= '0;
    end else begin
      if (start_i) begin
        issue_active_q <= 1'b1;
        issue_mode_q <= mode_i;
        issue_quarter_q <= quarter_i;
        cand_x_q <= '0;
        cand_y_q <= '0;
        pair_x_q <= '0;
        pair_y_q <= '0;
        base_mv_q <= mv_i;
        region_mv_q <= region_mv_i;
      end else if (issue_active_q) begin
        if (!issue_last_pair) begin
          if ({pair_x_q, 3'b000} + 5'd8 >= part_w_i) begin
            pair_x_q <= '0;
            pair_y_q <= pair_y_q + 2'd1;
          end else begin
            pair_x_q <= pair_x_q + 2'd1;
          end
        end else begin
          pair_x_q <= '0;
          pair_y_q <= '0;
          if (issue_last_cand) begin
            issue_active_q <= 1'b0;
          end else if (cand_x_q == 2'd2) begin
            cand_x_q <= '0;
            cand_y_q <= cand_y_q + 2'd1;
          end else if (issue_quarter_q && (cand_x_q == 2'd0) && (cand_y_q == 2'd1)) begin
            // the centre is the best half-sample candidate, already scored
            cand_x_q <= 2'd2;
          end else begin
            cand_x_q <= cand_x_q + 2'd1;
          end
        end
      end
      pending_q <= pending_q + 2'(issue_fire && issue_last_pair && issue_last_cand) -
          2'((interp_valid[0] && interp_tag[0].last && (interp_tag[0].mode == LaneFinal)) ||
             (total_search_q && (total_cand_q == 4'd8)) || total_skip_q);
    end
  end

  assign busy_o = issue_active_q || (pending_q != '0);
  assign best_o = best_q;
  assign skip_satd_o = skip_satd_q;

  for (genvar l = 0; l < 2; l++) begin : g_write
    assign luma_valid_o[l] = interp_valid[l] && (interp_tag[l].mode != LaneSearch);
    assign luma_skip_o[l] = (interp_tag[l].mode == LaneSkip);
    assign luma_bx_o[l] = interp_tag[l].bx;
    assign luma_by_o[l] = interp_tag[l].by;
  end

  assign luma_pred_o = interp_pred;

// verilog_format: off
`ifndef SYNTHESIS
  start_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
    else $error("kul_fme_search: step started while busy");
  lanes_together : assert property (@(posedge clk_i) disable iff (!rst_ni) satd_valid[0] ==
      satd_valid[1])
    else $error("kul_fme_search: SATD lanes out of step");
  pending_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= 2'd1)
    else $error("kul_fme_search: more than one step in flight");
`endif
// verilog_format: on

endmodule
