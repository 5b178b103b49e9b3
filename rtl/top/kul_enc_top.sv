// Kullu-AVC frame encoder. The macroblock pipeline runs fetch, search (kul_ime beside
// kul_ipe), refine, reconstruct, code and deblock, each stage handing whole macroblocks
// to the next over valid/ready. kul_rec publishes every finished macroblock's record on
// the final bus, from which the earlier stages keep their own row stores.
module kul_enc_top
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter type apb_req_t = kul_pkg::apb_req_t,
  parameter type apb_rsp_t = kul_pkg::apb_rsp_t,
  parameter type axi_req_t = kul_pkg::axi_req_t,
  parameter type axi_rsp_t = kul_pkg::axi_rsp_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  apb_req_t        apb_req_i,
  output apb_rsp_t        apb_rsp_o,
  output axi_req_t        axi_req_o,
  input  axi_rsp_t        axi_rsp_i,
  input  logic     [11:0] src_rows_i,
  input  logic     [ 3:0] src_tag_i,
  output logic            irq_o
);

  logic rst_n;

  kul_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Control
  ring_t ring;
  logic [31:0] ring_wr_ptr;
  logic ring_reset;
  logic slice_done;
  logic [31:0] slice_end_ptr;
  logic src_stall;
  logic ring_stall;
  logic win_stall;
  logic stopped;
  logic dma_error;
  pic_t pic;
  logic pic_start;

  // Issue and rate control
  logic issue_valid;
  logic issue_ready;
  mb_token_t issue;
  logic rc_seq_ready;
  logic [23:0] init_cpb_delay;

  // Source stream into the search stage
  logic src_valid;
  logic src_ready;
  mb_token_t src_token;
  mb_beat_t src_beat;
  logic ime_in_ready;
  logic ipe_in_ready;

  // Search, refine and reconstruct
  logic ime_out_valid;
  logic ime_out_ready;
  ime_result_t ime_result;
  mb_beat_t ime_beat;
  logic ipe_out_valid;
  logic ipe_out_ready;
  ipe_result_t ipe_result;
  logic fme_out_valid;
  logic fme_out_ready;
  fme_result_t fme_result;
  mb_beat_t fme_beat;
  logic md_valid;
  md_notice_t md;
  logic final_valid;
  mb_rec_t final_rec;

  // Window
  win_req_t search_win_req;
  win_rsp_t search_win_rsp;
  win_req_t refine_win_req;
  win_rsp_t refine_win_rsp;

  // Coding and deblocking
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
  epoch_t epoch;
  logic restart_valid;
  mb_addr_t restart_addr;
  logic pic_bits_valid;
  logic [31:0] pic_bits;
  logic filler_valid;
  logic [31:0] filler_bytes;
  logic nal_pic_done;
  logic [31:0] nal_pic_bytes;
  logic [31:0] nal_pic_offset;
  logic dbf_valid;
  logic dbf_ready;
  mb_rec_t dbf_rec;
  mb_beat_t dbf_beat;
  logic dbf_pic_done;

  // DMA clients
  dma_rd_req_t src_dma_req;
  dma_rd_rsp_t src_dma_rsp;
  dma_rd_req_t ref_dma_req;
  dma_rd_rsp_t ref_dma_rsp;
  dma_wr_req_t rec_dma_req;
  dma_wr_rsp_t rec_dma_rsp;
  dma_wr_req_t bs_dma_req;
  dma_wr_rsp_t bs_dma_rsp;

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
    .ring_o          (ring),
    .ring_wr_ptr_i   (ring_wr_ptr),
    .ring_reset_o    (ring_reset),
    .dma_error_i     (dma_error),
    .slice_done_i    (slice_done),
    .slice_end_ptr_i (slice_end_ptr),
    .src_stall_i     (src_stall),
    .ring_stall_i    (ring_stall),
    .win_stall_i     (win_stall),
    .pic_o           (pic),
    .pic_start_o     (pic_start),
    .resume_o        (),
    .stopped_o       (stopped),
    .idle_abort_o    (),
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
    .dbf_pic_done_i  (dbf_pic_done),
    .rc_seq_ready_o  (rc_seq_ready),
    .init_cpb_delay_o(init_cpb_delay),
    .pic_bits_valid_i(pic_bits_valid),
    .pic_bits_i      (pic_bits),
    .filler_valid_o  (filler_valid),
    .filler_bytes_o  (filler_bytes)
  );

  kul_fetch #(
    .Cfg         (Cfg),
    .dma_rd_req_t(dma_rd_req_t),
    .dma_rd_rsp_t(dma_rd_rsp_t)
  ) u_fetch (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .stopped_i    (stopped),
    .issue_valid_i(issue_valid),
    .issue_ready_o(issue_ready),
    .issue_i      (issue),
    .src_rows_i   (src_rows_i),
    .src_tag_i    (src_tag_i),
    .dma_req_o    (src_dma_req),
    .dma_rsp_i    (src_dma_rsp),
    .out_valid_o  (src_valid),
    .out_ready_i  (src_ready),
    .out_token_o  (src_token),
    .out_beat_o   (src_beat),
    .src_stall_o  (src_stall)
  );

  // Lock-step fork into the search stage
  assign src_ready = ime_in_ready && ipe_in_ready;

  kul_ime #(
    .Cfg(Cfg)
  ) u_ime (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (src_valid && ipe_in_ready),
    .in_ready_o   (ime_in_ready),
    .in_token_i   (src_token),
    .in_beat_i    (src_beat),
    .win_req_o    (search_win_req),
    .win_rsp_i    (search_win_rsp),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .out_valid_o  (ime_out_valid),
    .out_ready_i  (ime_out_ready),
    .out_result_o (ime_result),
    .out_beat_o   (ime_beat)
  );

  kul_ipe #(
    .Cfg(Cfg)
  ) u_ipe (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (src_valid && ime_in_ready),
    .in_ready_o   (ipe_in_ready),
    .in_token_i   (src_token),
    .in_beat_i    (src_beat),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .out_valid_o  (ipe_out_valid),
    .out_ready_i  (ipe_out_ready),
    .out_o        (ipe_result)
  );

  kul_refwin #(
    .Cfg         (Cfg),
    .dma_rd_req_t(dma_rd_req_t),
    .dma_rd_rsp_t(dma_rd_rsp_t)
  ) u_refwin (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .pic_i       (pic),
    .pic_start_i (pic_start),
    .dma_req_o   (ref_dma_req),
    .dma_rsp_i   (ref_dma_rsp),
    .search_req_i(search_win_req),
    .search_rsp_o(search_win_rsp),
    .refine_req_i(refine_win_req),
    .refine_rsp_o(refine_win_rsp),
    .win_stall_o (win_stall)
  );

  kul_fme #(
    .Cfg(Cfg)
  ) u_fme (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .pic_i        (pic),
    .pic_start_i  (pic_start),
    .in_valid_i   (ime_out_valid),
    .in_ready_o   (ime_out_ready),
    .in_result_i  (ime_result),
    .in_beat_i    (ime_beat),
    .win_req_o    (refine_win_req),
    .win_rsp_i    (refine_win_rsp),
    .final_valid_i(final_valid),
    .final_i      (final_rec),
    .md_valid_i   (md_valid),
    .md_i         (md),
    .out_valid_o  (fme_out_valid),
    .out_ready_i  (fme_out_ready),
    .out_result_o (fme_result),
    .out_beat_o   (fme_beat)
  );

  kul_rec #(
    .Cfg(Cfg)
  ) u_rec (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .pic_i         (pic),
    .pic_start_i   (pic_start),
    .fme_valid_i   (fme_out_valid),
    .fme_ready_o   (fme_out_ready),
    .fme_result_i  (fme_result),
    .fme_beat_i    (fme_beat),
    .ipe_valid_i   (ipe_out_valid),
    .ipe_ready_o   (ipe_out_ready),
    .ipe_i         (ipe_result),
    .md_valid_o    (md_valid),
    .md_o          (md),
    .final_valid_o (final_valid),
    .final_o       (final_rec),
    .ec_rec_valid_o(ec_rec_valid),
    .ec_rec_ready_i(ec_rec_ready),
    .ec_rec_o      (ec_rec),
    .ec_blk_valid_o(ec_blk_valid),
    .ec_blk_ready_i(ec_blk_ready),
    .ec_blk_o      (ec_blk),
    .dbf_valid_o   (dbf_valid),
    .dbf_ready_i   (dbf_ready),
    .dbf_rec_o     (dbf_rec),
    .dbf_beat_o    (dbf_beat)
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

  kul_nal #(
    .Cfg         (Cfg),
    .dma_wr_req_t(dma_wr_req_t),
    .dma_wr_rsp_t(dma_wr_rsp_t)
  ) u_nal (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .pic_i           (pic),
    .pic_start_i     (pic_start),
    .epoch_i         (epoch),
    .stop_i          (stopped),
    .ring_reset_i    (ring_reset),
    .restart_valid_o (restart_valid),
    .restart_addr_o  (restart_addr),
    .bs_req_o        (),
    .bs_rsp_i        ('0),
    .in_valid_i      (field_valid),
    .in_ready_o      (field_ready),
    .in_i            (field),
    .commit_valid_o  (commit_valid),
    .commit_o        (commit),
    .rc_seq_ready_i  (rc_seq_ready),
    .init_cpb_delay_i(init_cpb_delay),
    .pic_bits_valid_o(pic_bits_valid),
    .pic_bits_o      (pic_bits),
    .filler_valid_i  (filler_valid),
    .filler_bytes_i  (filler_bytes),
    .ring_i          (ring),
    .ring_wr_ptr_o   (ring_wr_ptr),
    .dma_req_o       (bs_dma_req),
    .dma_rsp_i       (bs_dma_rsp),
    .pic_done_o      (nal_pic_done),
    .pic_bytes_o     (nal_pic_bytes),
    .pic_offset_o    (nal_pic_offset),
    .slice_done_o    (slice_done),
    .slice_end_ptr_o (slice_end_ptr),
    .ring_stall_o    (ring_stall)
  );

  kul_dbf #(
    .Cfg         (Cfg),
    .dma_wr_req_t(dma_wr_req_t),
    .dma_wr_rsp_t(dma_wr_rsp_t)
  ) u_dbf (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .pic_i         (pic),
    .pic_start_i   (pic_start),
    .in_valid_i    (dbf_valid),
    .in_ready_o    (dbf_ready),
    .in_rec_i      (dbf_rec),
    .in_beat_i     (dbf_beat),
    .stop_i        (stopped),
    .epoch_i       (epoch),
    .commit_valid_i(commit_valid),
    .commit_i      (commit),
    .dma_req_o     (rec_dma_req),
    .dma_rsp_i     (rec_dma_rsp),
    .pic_done_o    (dbf_pic_done)
  );

  kul_dma #(
    .Cfg         (Cfg),
    .axi_req_t   (axi_req_t),
    .axi_rsp_t   (axi_rsp_t),
    .dma_rd_req_t(dma_rd_req_t),
    .dma_rd_rsp_t(dma_rd_rsp_t),
    .dma_wr_req_t(dma_wr_req_t),
    .dma_wr_rsp_t(dma_wr_rsp_t)
  ) u_dma (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .axi_req_o(axi_req_o),
    .axi_rsp_i(axi_rsp_i),
    .src_req_i(src_dma_req),
    .src_rsp_o(src_dma_rsp),
    .ref_req_i(ref_dma_req),
    .ref_rsp_o(ref_dma_rsp),
    .rec_req_i(rec_dma_req),
    .rec_rsp_o(rec_dma_rsp),
    .bs_req_i (bs_dma_req),
    .bs_rsp_o (bs_dma_rsp),
    .error_o  (dma_error)
  );

endmodule
