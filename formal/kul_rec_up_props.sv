// Reset value of up_q in kul_rec: a copy that resets to all ones (mutant M17) and loads
// where up_q loads. Until the first load the sequencer stays in the states before any read
// of up_q, and from then on the copy equals up_q, so no read sees the reset value.
module kul_rec_up_props
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input pic_t pic_i,
    input logic pic_start_i,
    input logic fme_valid_i,
    input fme_result_t fme_result_i,
    input mb_beat_t fme_beat_i,
    input logic ipe_valid_i,
    input ipe_result_t ipe_i,
    input logic ec_rec_ready_i,
    input logic ec_blk_ready_i,
    input logic dbf_ready_i
);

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

  // Mutant copy of up_q
  logic loaded_q;
  row_entry_t up_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q  <= 1'b0;
      up_copy_q <= '1;
    end else if (u_rec.u_seq.state_q == StRowUpRight) begin
      loaded_q  <= 1'b1;
      up_copy_q <= u_rec.row_rdata;
    end
  end

  // verilog_format: off
  before_first_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (loaded_q || (u_rec.u_seq.state_q == StIdle) || (u_rec.u_seq.state_q == StRowUp) ||
      (u_rec.u_seq.state_q == StRowUpRight)));
  copy_agrees : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!loaded_q || (up_copy_q == u_rec.u_seq.up_q)));
  // verilog_format: on

endmodule
