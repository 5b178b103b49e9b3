// Reset value of the kul_dbf commit epoch: a copy of commit_epoch_q that resets to all
// ones (mutant M29) is never read differently from the register itself
module kul_dbf_epoch_props
  import kul_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input pic_t        pic_i,
  input logic        pic_start_i,
  input logic        stop_i,
  input logic        in_valid_i,
  input mb_rec_t     in_rec_i,
  input mb_beat_t    in_beat_i,
  input logic        commit_valid_i,
  input commit_t     commit_i,
  input dma_wr_rsp_t dma_rsp_i
);

  // Small line stores, the epoch logic does not depend on the width
  localparam cfg_t ProofCfg = '{
      max_width_mbs: 4,
      max_height_mbs: 4,
      max_mbs: 16,
      cmd_depth: EncCfg.cmd_depth,
      done_depth: EncCfg.done_depth,
      win_slots: EncCfg.win_slots,
      ime_candidates: EncCfg.ime_candidates,
      rd_outstanding: EncCfg.rd_outstanding,
      wr_outstanding: EncCfg.wr_outstanding,
      rc_lag: EncCfg.rc_lag,
      stage_depth: EncCfg.stage_depth,
      id_value: EncCfg.id_value,
      intra_only: 0
  };

  /* verilator lint_off UNUSEDSIGNAL */
  logic        in_ready;
  dma_wr_req_t dma_req;
  logic        pic_done;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_dbf #(
    .Cfg(ProofCfg)
  ) u_dbf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pic_i         (pic_i),
    .pic_start_i   (pic_start_i),
    .stop_i        (stop_i),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready),
    .in_rec_i      (in_rec_i),
    .in_beat_i     (in_beat_i),
    .commit_valid_i(commit_valid_i),
    .commit_i      (commit_i),
    .dma_req_o     (dma_req),
    .dma_rsp_i     (dma_rsp_i),
    .pic_done_o    (pic_done)
  );

  // The mutant's register, with the same update as commit_epoch_q
  epoch_t mutant_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mutant_epoch_q <= '1;
    end else if (!pic_start_i && commit_valid_i) begin
      mutant_epoch_q <= commit_i.epoch;
    end
  end

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Every read of the epoch, with the mutant's register in its place
  logic head_done_mutant;
  logic head_stale_mutant;
  logic head_counted;

  assign head_counted = u_dbf.head_valid && ({1'b0, u_dbf.head.addr} < u_dbf.commit_count_q);
  assign head_done_mutant = head_counted &&
      ((u_dbf.head.epoch == mutant_epoch_q) || (u_dbf.head.addr < u_dbf.epoch_base_q));
  assign head_stale_mutant = head_counted && (u_dbf.head.epoch != mutant_epoch_q) &&
      (u_dbf.head.addr >= u_dbf.epoch_base_q);

  always_comb begin
    if (rst_ni && !first_q) begin
      epoch_agrees :
      assert ((u_dbf.commit_count_q == '0) || (mutant_epoch_q == u_dbf.commit_epoch_q));
      head_done_agrees : assert (head_done_mutant == u_dbf.head_done);
      head_stale_agrees : assert (head_stale_mutant == u_dbf.head_stale);
      if (commit_valid_i && !pic_start_i && (u_dbf.commit_count_q != '0)) begin
        epoch_change_agrees :
        assert ((commit_i.epoch != mutant_epoch_q) == (commit_i.epoch != u_dbf.commit_epoch_q));
      end
    end
  end

endmodule
