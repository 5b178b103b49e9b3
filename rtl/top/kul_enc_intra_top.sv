// Kullu-AVC intra-only low-latency encoder. Pixels arrive on AXI4-Stream into the line
// buffer of kul_stream_in, every picture is an IDR picture with one slice a macroblock
// row, and the bitstream leaves on AXI4-Stream. Intra estimation and the source path
// stand in for the search and refine stages, and there is no memory port, no window and
// no deblocking, because nothing reads the reconstruction outside its row.
module kul_enc_intra_top
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = IntraCfg,
  parameter type apb_req_t = kul_pkg::apb_req_t,
  parameter type apb_rsp_t = kul_pkg::apb_rsp_t,
  parameter type axis_pix_req_t = kul_pkg::axis_pix_req_t,
  parameter type axis_pix_rsp_t = kul_pkg::axis_pix_rsp_t,
  parameter type axis_bs_req_t = kul_pkg::axis_bs_req_t,
  parameter type axis_bs_rsp_t = kul_pkg::axis_bs_rsp_t
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  apb_req_t      apb_req_i,
  output apb_rsp_t      apb_rsp_o,
  input  axis_pix_req_t pix_req_i,
  output axis_pix_rsp_t pix_rsp_o,
  output axis_bs_req_t  bs_req_o,
  input  axis_bs_rsp_t  bs_rsp_i,
  output logic          irq_o
);

  logic rst_n;

  kul_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Control
  logic resume;
  logic stopped;
  logic idle_abort;
  epoch_t epoch;
  pic_t pic;
  logic pic_start;

  // Issue and rate control
  logic issue_valid;
  logic issue_ready;
  mb_token_t issue;
  logic rc_seq_ready;
  logic [23:0] init_cpb_delay;

  // Source macroblocks into intra estimation and the source path
  logic src_valid;
  logic src_ready;
  mb_token_t src_token;
  mb_beat_t src_beat;
  logic ipe_in_ready;
  logic pass_in_ready;

  // Estimation and reconstruction
  logic ipe_out_valid;
  logic ipe_out_ready;
  ipe_result_t ipe_result;
  logic pass_out_valid;
  logic pass_out_ready;
  fme_result_t pass_result;
  mb_beat_t pass_beat;
  logic final_valid;
  mb_rec_t final_rec;

  // Coding
  logic ec_rec_valid;
  logic ec_rec_ready;
  mb_rec_t ec_rec;
  logic ec_blk_valid;
  logic ec_blk_ready;
  coef_blk_t ec_blk;
  logic field_valid;
  logic field_ready;
  bit_field_t field;
  logic commit_valid;
  commit_t commit;
  logic restart_valid;
  mb_addr_t restart_addr;
  logic pic_bits_valid;
  logic [31:0] pic_bits;
  logic filler_valid;
  logic [31:0] filler_bytes;
  logic nal_pic_done;
  logic [31:0] nal_pic_bytes;
  logic [31:0] nal_pic_offset;

  // No deblocking unit reports a picture here, so that report is always in
  kul_ctrl #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .apb_req_i       (apb_req_i),
    .apb_rsp_o       (apb_rsp_o),
    .irq_o           (irq_o),
    .ring_o          (),
    .ring_wr_ptr_i   ('0),
    .ring_reset_o    (),
    .dma_error_i     (1'b0),
    .slice_done_i    (1'b0),
    .slice_end_ptr_i ('0),
    .src_stall_i     (1'b0),
    .ring_stall_i    (1'b0),
    .win_stall_i     (1'b0),
    .pic_o           (pic),
    .pic_start_o     (pic_start),
    .resume_o        (resume),
    .stopped_o       (stopped),
    .idle_abort_o    (idle_abort),
    .epoch_o         (epoch),
    .issue_valid_o   (issue_valid),
    .issue_ready_i   (issue_ready),
    .issue_o         (issue),
    .final_valid_i   (final_valid),
    .final_addr_i    (final_rec.token.addr),
    .final_epoch_i   (final_rec.token.epoch),
    .commit_valid_i  (commit_valid),
    .commit_i        (commit),
    .restart_valid_i (restart_valid),
    .restart_addr_i  (restart_addr),
    .nal_pic_done_i  (nal_pic_done),
    .nal_pic_bytes_i (nal_pic_bytes),
    .nal_pic_offset_i(nal_pic_offset),
    .dbf_pic_done_i  (1'b1),
    .rc_seq_ready_o  (rc_seq_ready),
    .init_cpb_delay_o(init_cpb_delay),
    .pic_bits_valid_i(pic_bits_valid),
    .pic_bits_i      (pic_bits),
    .filler_valid_o  (filler_valid),
    .filler_bytes_o  (filler_bytes)
  );

  kul_stream_in #(
    .Cfg           (Cfg),
    .axis_pix_req_t(axis_pix_req_t),
    .axis_pix_rsp_t(axis_pix_rsp_t)
  ) u_stream_in (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .stopped_i    (stopped),
    .resume_i     (resume),
    .flush_i      (idle_abort),
    .pix_req_i    (pix_req_i),
    .pix_rsp_o    (pix_rsp_o),
    .issue_valid_i(issue_valid),
    .issue_ready_o(issue_ready),
    .issue_i      (issue),
    .out_valid_o  (src_valid),
    .out_ready_i  (src_ready),
    .out_token_o  (src_token),
    .out_beat_o   (src_beat)
  );

  // Lock-step fork into intra estimation and the source path
  assign src_ready = ipe_in_ready && pass_in_ready;

  kul_ipe #(
    .Cfg(Cfg)
  ) u_ipe (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (src_valid && pass_in_ready),
    .in_ready_o   (ipe_in_ready),
    .in_token_i   (src_token),
    .in_beat_i    (src_beat),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .out_valid_o  (ipe_out_valid),
    .out_ready_i  (ipe_out_ready),
    .out_o        (ipe_result)
  );

  kul_stream_pass u_pass (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .pic_start_i (pic_start),
    .in_valid_i  (src_valid && ipe_in_ready),
    .in_ready_o  (pass_in_ready),
    .in_token_i  (src_token),
    .in_beat_i   (src_beat),
    .out_valid_o (pass_out_valid),
    .out_ready_i (pass_out_ready),
    .out_result_o(pass_result),
    .out_beat_o  (pass_beat)
  );

  // The reconstruction has no reader outside the row, so its channel is always taken
  kul_rec #(
    .Cfg(Cfg)
  ) u_rec (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .pic_i         (pic),
    .pic_start_i   (pic_start),
    .fme_valid_i   (pass_out_valid),
    .fme_ready_o   (pass_out_ready),
    .fme_result_i  (pass_result),
    .fme_beat_i    (pass_beat),
    .ipe_valid_i   (ipe_out_valid),
    .ipe_ready_o   (ipe_out_ready),
    .ipe_i         (ipe_result),
    .md_valid_o    (),
    .md_o          (),
    .final_valid_o (final_valid),
    .final_o       (final_rec),
    .ec_rec_valid_o(ec_rec_valid),
    .ec_rec_ready_i(ec_rec_ready),
    .ec_rec_o      (ec_rec),
    .ec_blk_valid_o(ec_blk_valid),
    .ec_blk_ready_i(ec_blk_ready),
    .ec_blk_o      (ec_blk),
    .dbf_valid_o   (),
    .dbf_ready_i   (1'b1),
    .dbf_rec_o     (),
    .dbf_beat_o    ()
  );

  kul_ec #(
    .Cfg(Cfg)
  ) u_ec (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .pic_i      (pic),
    .pic_start_i(pic_start),
    .epoch_i    (epoch),
    .rec_valid_i(ec_rec_valid),
    .rec_ready_o(ec_rec_ready),
    .rec_i      (ec_rec),
    .blk_valid_i(ec_blk_valid),
    .blk_ready_o(ec_blk_ready),
    .blk_i      (ec_blk),
    .out_valid_o(field_valid),
    .out_ready_i(field_ready),
    .out_o      (field)
  );

  // Cfg.intra_only selects the stream writer inside kul_nal, so the ring and DMA side
  // is tied off
  kul_nal #(
    .Cfg          (Cfg),
    .axis_bs_req_t(axis_bs_req_t),
    .axis_bs_rsp_t(axis_bs_rsp_t)
  ) u_nal (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .pic_i           (pic),
    .pic_start_i     (pic_start),
    .epoch_i         (epoch),
    .stop_i          (stopped),
    .ring_reset_i    (1'b0),
    .in_valid_i      (field_valid),
    .in_ready_o      (field_ready),
    .in_i            (field),
    .commit_valid_o  (commit_valid),
    .commit_o        (commit),
    .restart_valid_o (restart_valid),
    .restart_addr_o  (restart_addr),
    .rc_seq_ready_i  (rc_seq_ready),
    .init_cpb_delay_i(init_cpb_delay),
    .pic_bits_valid_o(pic_bits_valid),
    .pic_bits_o      (pic_bits),
    .filler_valid_i  (filler_valid),
    .filler_bytes_i  (filler_bytes),
    .ring_i          ('0),
    .ring_wr_ptr_o   (),
    .dma_req_o       (),
    .dma_rsp_i       ('0),
    .bs_req_o        (bs_req_o),
    .bs_rsp_i        (bs_rsp_i),
    .pic_done_o      (nal_pic_done),
    .pic_bytes_o     (nal_pic_bytes),
    .pic_offset_o    (nal_pic_offset),
    .slice_done_o    (),
    .slice_end_ptr_o (),
    .ring_stall_o    ()
  );

`ifndef SYNTHESIS
  no_p_picture :
  assert property (@(posedge clk_i) disable iff (!rst_n) pic_start |-> !pic.p_pic)
  else $error("kul_enc_intra_top: P picture started");
  one_slice_a_row :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      issue_valid |-> (32'(issue.slice_first) == 32'(issue.y) * 32'(pic.width_mbs)))
  else $error("kul_enc_intra_top: macroblock %0d outside its row slice", issue.addr);
`endif

endmodule
