// Neighbour vectors of kul_fme. We read the upper and upper-right entries of the row
// store in two steps when a macroblock starts, keep the upper-left entry from the
// macroblock before, and hold the refine result of the left macroblock. The skip vector
// is built from the left macroblock's mode decision notice and the final upper entries.
// Neighbour availability is registered in the first step, so the picture width stays out
// of the vector predictor and the skip vector.
module kul_fme_neighbours
  import kul_pkg::*;
  import kul_motion_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    pic_start_i,
  input  logic       [MbXWidth:0] width_mbs_i,
  input  logic                    final_valid_i,
  input  mb_rec_t                 final_i,
  input  logic                    md_valid_i,
  input  md_notice_t              md_i,
  input  mb_token_t               token_i,
  input  part_e                   part_i,
  input  mv_t        [       3:0] refined_i,
  input  logic                    step_valid_i,
  input  logic       [       1:0] step_i,
  input  logic                    left_write_i,
  output mb_nb_t                  nb_o,
  output mv_t                     skip_mv_o,
  output logic                    skip_in_range_o,
  output logic                    skip_ready_o
);

  localparam int unsigned ColWidth = (Cfg.max_width_mbs > 1) ? unsigned'($clog2(
      Cfg.max_width_mbs
  )) : 32'd1;

  // Row store of final vectors and the saved upper-left entry
  row_entry_t rs_entry;
  ref_mv_t up2_q;
  ref_mv_t up3_q;
  ref_mv_t up_right2_q;
  ref_mv_t up_left3_q;
  ref_mv_t saved_up3_q;

  kul_mv_rowstore #(
    .Cfg(Cfg)
  ) u_rowstore (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .final_valid_i(final_valid_i),
    .final_i      (final_i),
    .rd_valid_i   (step_valid_i && (step_i != 2'd2)),
    .rd_col_i     ((step_i == '0) ? ColWidth'(token_i.x) : ColWidth'(token_i.x + 8'd1)),
    .rd_entry_o   (rs_entry)
  );

  // Left estimate and mode decision notice
  part_e left_part_q;
  mv_t [3:0] left_mv_q;
  logic md_seen_q;
  md_notice_t md_q;

  // Availability of the left, upper, upper-right and upper-left macroblocks
  logic left_ok_q;
  logic up_ok_q;
  logic up_right_ok_q;
  logic up_left_ok_q;

  kul_neighbour_avail u_avail (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .load_i     (step_valid_i && (step_i == 2'd0)),
    .token_i    (token_i),
    .width_mbs_i(width_mbs_i),
    .left_o     (left_ok_q),
    .up_o       (up_ok_q),
    .up_right_o (up_right_ok_q),
    .up_left_o  (up_left_ok_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up2_q <= '0;
      up3_q <= '0;
      up_right2_q <= '0;
      up_left3_q <= '0;
      saved_up3_q <= '0;
      left_part_q <= Part16x16;
      left_mv_q <= '0;
    end else begin
      if (step_valid_i && (step_i == 2'd1)) begin
        up2_q <= '{inter: rs_entry.inter, mv: rs_entry.q2};
        up3_q <= '{inter: rs_entry.inter, mv: rs_entry.q3};
        up_left3_q <= saved_up3_q;
        saved_up3_q <= '{inter: rs_entry.inter, mv: rs_entry.q3};
      end
      if (step_valid_i && (step_i == 2'd2)) begin
        up_right2_q <= '{inter: rs_entry.inter, mv: rs_entry.q2};
      end
      if (left_write_i) begin
        left_part_q <= part_i;
        left_mv_q   <= refined_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_seen_q <= 1'b0;
      md_q <= '0;
    end else if (pic_start_i) begin
      md_seen_q <= 1'b0;
    end else if (md_valid_i) begin
      md_seen_q <= 1'b1;
      md_q <= md_i;
    end
  end

  always_comb begin
    nb_o.left1 = '{avail: left_ok_q, inter: 1'b1, mv: quad_mv(left_part_q, left_mv_q, 1)};
    nb_o.left3 = '{avail: left_ok_q, inter: 1'b1, mv: quad_mv(left_part_q, left_mv_q, 3)};
    nb_o.up2 = '{avail: up_ok_q, inter: up2_q.inter, mv: up2_q.mv};
    nb_o.up3 = '{avail: up_ok_q, inter: up3_q.inter, mv: up3_q.mv};
    nb_o.up_right2 = '{avail: up_right_ok_q, inter: up_right2_q.inter, mv: up_right2_q.mv};
    nb_o.up_left3 = '{avail: up_left_ok_q, inter: up_left3_q.inter, mv: up_left3_q.mv};
    for (int unsigned q = 0; q < 3; q++) begin
      nb_o.cur[q] = quad_mv(part_i, refined_i, q);
    end
  end

  // Skip vector, A from the left mode decision
  nb_mv_t skip_a;
  nb_mv_t skip_c;

  always_comb begin
    skip_a.avail = nb_o.left1.avail;
    skip_a.inter = !md_q.intra;
    skip_a.mv = md_q.intra ? '0 : md_q.mv[1];
    skip_c = nb_o.up_right2.avail ? nb_o.up_right2 : nb_o.up_left3;
    skip_mv_o = pskip_mv(skip_a, nb_o.up2, skip_c);
    skip_in_range_o = (skip_mv_o.x >= -12'sd259) && (skip_mv_o.x <= 12'sd255) &&
        (skip_mv_o.y >= -12'sd131) && (skip_mv_o.y <= 12'sd127);
    skip_ready_o = !nb_o.left1.avail || (md_seen_q && (md_q.addr + mb_addr_t'(1) == token_i.addr));
  end

endmodule
