// Cover modules bound into the RTL. A bind whose target is not in a build is ignored.

bind kul_ec_block kul_cover_cavlc u_cover_cavlc (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .token_i(advance && cur_valid_q && phase_q == PhaseToken),
    .table_i({
      cur_q.table_sel == TokenChromaDc,
      cur_q.table_sel == TokenNc8,
      cur_q.table_sel == TokenNc4,
      cur_q.table_sel == TokenNc2,
      cur_q.table_sel == TokenNc0
    }),
    .total_i(cur_q.total),
    .first_level_i  (advance && cur_valid_q && phase_q == PhaseLevels &&
                   index_q == 5'(cur_q.ones) && cur_q.ones < 2'd3),
    .ones_i(cur_q.ones),
    .level_i({
      advance && pair_valid_q && pair_q.second.item == ItemLevel,
      advance && pair_valid_q && pair_q.first.item == ItemLevel
    }),
    .suffix_length_i({pair_q.second.suffix_length, pair_q.first.suffix_length}),
    .level_code_i({pair_q.second.level_code, pair_q.first.level_code})
);

bind kul_ec kul_cover_mb #(
    .IntraOnly(Cfg.intra_only)
) u_cover_mb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pic_i(pic_i),
    .take_i(rec_valid_i && rec_ready_o),
    .rec_i(rec_i),
    .skip_run_picture_end_i(!pic_start_i && chunk_free && !mb_stale && seq_q == SeqSkipLast),
    .skip_run_slice_end_i  (!pic_start_i && chunk_free && seq_q == SeqIdle && emit_valid &&
                          !held_stale && !slice_stale && !head_stale && held_q &&
                          head_starts && skip_run_q != '0)
);

bind kul_nal kul_cover_nal u_cover_nal (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .skip_run_restart_i(!stop_act && state_q == NalClose && item_free && !close_step_q &&
                      run_q != '0 && restart_q),
    .pic_start_i(pic_start_i),
    .width_i(pic_i.cmd.seq.width),
    .height_i(pic_i.cmd.seq.height),
    .crop_bottom_i(u_items.crop_bottom)
);

bind kul_nal_ring kul_cover_ring u_cover_ring (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .stall_i(stall_o),
    .drop_i (drop)
);

bind kul_regs kul_cover_regs u_cover_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy_i      (busy_i),
    .stopping_i  (stopping_q),
    .abort_req_i (abort_req),
    .error_stop_i(error_stop),
    .irq_event_i (irq_event)
);

bind kul_dma kul_cover_dma u_cover_dma (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .r_take_i(axi_rsp_i.r_valid && axi_req_o.r_ready),
    .r_resp_i(axi_rsp_i.r.resp),
    .b_take_i(axi_rsp_i.b_valid && axi_req_o.b_ready),
    .b_resp_i(axi_rsp_i.b.resp)
);
