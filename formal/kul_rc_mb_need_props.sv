// Reset value of fixed_need_q in kul_rc_mb: a copy that resets to all ones (mutant M45)
// and loads where fixed_need_q loads. MbDiff, the only state that reads the register, is
// entered from MbWait after the load, so the copy equals fixed_need_q in every read.
module kul_rc_mb_need_props
  import kul_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               pic_start_i,
    input logic               rc_on_i,
    input logic        [15:0] num_mbs_i,
    input logic        [ 8:0] rows_i,
    input logic        [15:0] slice_max_i,
    input qp_t                frame_qp_i,
    input qp_t                qp_min_i,
    input qp_t                qp_max_i,
    input logic        [ 3:0] qp_step_i,
    input logic               pic_ready_i,
    input qp_t                qp_pic_i,
    input logic        [ 5:0] target_len_i,
    input logic        [49:0] mb_target_i,
    input logic        [49:0] target_i,
    input logic               limit_load_i,
    input logic signed [55:0] full_i,
    input logic               qp_req_valid_i,
    input rc_qp_req_t         qp_req_i,
    input logic               commit_valid_i,
    input commit_t            commit_i
);

  // Values of mb_state_e in kul_rc_mb
  localparam logic [3:0] StateWait = 4'd1;
  localparam logic [3:0] StateDiff = 4'd2;

  /* verilator lint_off UNUSEDSIGNAL */
  logic qp_req_ready;
  logic qp_valid;
  qp_t qp;
  logic qp_forced;
  logic [21:0] sum_qp;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_rc_mb u_mb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pic_start_i   (pic_start_i),
      .rc_on_i       (rc_on_i),
      .num_mbs_i     (num_mbs_i),
      .rows_i        (rows_i),
      .slice_max_i   (slice_max_i),
      .frame_qp_i    (frame_qp_i),
      .qp_min_i      (qp_min_i),
      .qp_max_i      (qp_max_i),
      .qp_step_i     (qp_step_i),
      .pic_ready_i   (pic_ready_i),
      .qp_pic_i      (qp_pic_i),
      .target_len_i  (target_len_i),
      .mb_target_i   (mb_target_i),
      .target_i      (target_i),
      .limit_load_i  (limit_load_i),
      .full_i        (full_i),
      .qp_req_valid_i(qp_req_valid_i),
      .qp_req_ready_o(qp_req_ready),
      .qp_req_i      (qp_req_i),
      .qp_valid_o    (qp_valid),
      .qp_o          (qp),
      .qp_forced_o   (qp_forced),
      .commit_valid_i(commit_valid_i),
      .commit_i      (commit_i),
      .sum_qp_o      (sum_qp)
  );

  // Reset first
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // The mutant's register
  logic [20:0] mutant_need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mutant_need_q <= '1;
    end else if (!pic_start_i && (u_mb.mb_state_q == StateWait) && u_mb.lag_ready) begin
      mutant_need_q <= 21'(u_mb.tail_q) + 21'(u_mb.in_flight_q);
    end
  end

  always_comb begin
    if (rst_ni && !first_q && (u_mb.mb_state_q == StateDiff)) begin
      need_agrees : assert (mutant_need_q == u_mb.fixed_need_q);
    end
  end

endmodule
