  // kul_rec with every input free, after a reset in the first cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic fme_ready;
  logic ipe_ready;
  logic md_valid;
  md_notice_t md;
  logic final_valid;
  mb_rec_t final_rec;
  logic ec_rec_valid;
  mb_rec_t ec_rec;
  logic ec_blk_valid;
  coef_blk_t ec_blk;
  logic dbf_valid;
  mb_rec_t dbf_rec;
  mb_beat_t dbf_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_rec u_rec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pic_i(pic_i),
      .pic_start_i(pic_start_i),
      .fme_valid_i(fme_valid_i),
      .fme_ready_o(fme_ready),
      .fme_result_i(fme_result_i),
      .fme_beat_i(fme_beat_i),
      .ipe_valid_i(ipe_valid_i),
      .ipe_ready_o(ipe_ready),
      .ipe_i(ipe_i),
      .md_valid_o(md_valid),
      .md_o(md),
      .final_valid_o(final_valid),
      .final_o(final_rec),
      .ec_rec_valid_o(ec_rec_valid),
      .ec_rec_ready_i(ec_rec_ready_i),
      .ec_rec_o(ec_rec),
      .ec_blk_valid_o(ec_blk_valid),
      .ec_blk_ready_i(ec_blk_ready_i),
      .ec_blk_o(ec_blk),
      .dbf_valid_o(dbf_valid),
      .dbf_ready_i(dbf_ready_i),
      .dbf_rec_o(dbf_rec),
      .dbf_beat_o(dbf_beat)
  );

  // Reset first
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
