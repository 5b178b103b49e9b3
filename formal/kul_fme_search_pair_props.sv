// Miter of kul_fme_search against its mutant M16, in which pair_y_q resets to all ones. The
// script gives u_mutant that reset value, both copies leave reset together and see the same
// inputs, and the step sequencer must agree, with pair_y_q only while a step issues. The
// lane tag and window are loaded every cycle from these registers and the inputs, and
// every register of the interpolator and SATD lanes other than the valid bits is loaded
// every cycle from the stage before, so a valid lane result depends only on the sequencer
// state in the cycle it was issued.
module kul_fme_search_pair_props
  import kul_pkg::*;
  import kul_motion_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         start_i,
  input lane_mode_e                   mode_i,
  input logic                         quarter_i,
  input mv_t                          mv_i,
  input mv_t                          region_mv_i,
  input mv_t                          pred_mv_i,
  input logic       [ 6:0]            lambda_i,
  input logic       [ 4:0]            part_x_i,
  input logic       [ 4:0]            part_y_i,
  input logic       [ 4:0]            part_w_i,
  input logic       [ 4:0]            part_h_i,
  input logic       [21:0][21:0][7:0] region_i,
  input beat_t      [15:0]            src_i
);

  typedef struct packed {
    logic busy;
    fme_key_t best;
    logic [19:0] skip_satd;
    logic [1:0] luma_valid;
    logic [1:0] luma_skip;
    logic [1:0][1:0] luma_bx;
    logic [1:0][1:0] luma_by;
    logic [1:0][3:0][3:0][7:0] luma_pred;
  } search_out_t;

  search_out_t gold;
  search_out_t mutant;

  kul_fme_search u_gold (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .mode_i      (mode_i),
    .quarter_i   (quarter_i),
    .mv_i        (mv_i),
    .region_mv_i (region_mv_i),
    .pred_mv_i   (pred_mv_i),
    .lambda_i    (lambda_i),
    .part_x_i    (part_x_i),
    .part_y_i    (part_y_i),
    .part_w_i    (part_w_i),
    .part_h_i    (part_h_i),
    .region_i    (region_i),
    .src_i       (src_i),
    .busy_o      (gold.busy),
    .best_o      (gold.best),
    .skip_satd_o (gold.skip_satd),
    .luma_valid_o(gold.luma_valid),
    .luma_skip_o (gold.luma_skip),
    .luma_bx_o   (gold.luma_bx),
    .luma_by_o   (gold.luma_by),
    .luma_pred_o (gold.luma_pred)
  );

  kul_fme_search u_mutant (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .mode_i      (mode_i),
    .quarter_i   (quarter_i),
    .mv_i        (mv_i),
    .region_mv_i (region_mv_i),
    .pred_mv_i   (pred_mv_i),
    .lambda_i    (lambda_i),
    .part_x_i    (part_x_i),
    .part_y_i    (part_y_i),
    .part_w_i    (part_w_i),
    .part_h_i    (part_h_i),
    .region_i    (region_i),
    .src_i       (src_i),
    .busy_o      (mutant.busy),
    .best_o      (mutant.best),
    .skip_satd_o (mutant.skip_satd),
    .luma_valid_o(mutant.luma_valid),
    .luma_skip_o (mutant.luma_skip),
    .luma_bx_o   (mutant.luma_bx),
    .luma_by_o   (mutant.luma_by),
    .luma_pred_o (mutant.luma_pred)
  );

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // kul_fme keeps every issued block pair inside the loaded region. Reads past the region
  // are undefined, and the two copies would see different values there.
  int window_x;
  int window_y;

  assign window_x = int'(u_gold.issue_mv.x >>> 2) - int'(u_gold.region_mv_q.x >>> 2) + 1 +
      8 * int'(u_gold.pair_x_q);
  assign window_y = int'(u_gold.issue_mv.y >>> 2) - int'(u_gold.region_mv_q.y >>> 2) + 1 +
      4 * int'(u_gold.pair_y_q);

  always_comb begin
    if (u_gold.issue_active_q) begin
      assume ((window_x >= 0) && (window_x + 13 <= 22) && (window_y >= 0) && (window_y + 9 <= 22));
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // Issue state, with the row of the block pair only while a step is issuing
      issue_agrees :
      assert ((u_gold.issue_active_q == u_mutant.issue_active_q) &&
          (u_gold.issue_mode_q == u_mutant.issue_mode_q) &&
          (u_gold.issue_quarter_q == u_mutant.issue_quarter_q) &&
          (u_gold.cand_x_q == u_mutant.cand_x_q) && (u_gold.cand_y_q == u_mutant.cand_y_q) &&
          (u_gold.pair_x_q == u_mutant.pair_x_q) && (u_gold.base_mv_q == u_mutant.base_mv_q) &&
          (u_gold.region_mv_q == u_mutant.region_mv_q));
      if (u_gold.issue_active_q) begin
        pair_row_agrees : assert (u_gold.pair_y_q == u_mutant.pair_y_q);
      end

      // Lane valid and fraction
      lane_valid_agrees :
      assert ((u_gold.lane_valid_q == u_mutant.lane_valid_q) &&
          (u_gold.lane_frac_x_q == u_mutant.lane_frac_x_q) &&
          (u_gold.lane_frac_y_q == u_mutant.lane_frac_y_q));
    end
  end

endmodule
