// Proof properties of the command and done queues, checked on every access of the unit tests
bind kul_regs kul_regs_done_checker #(
    .CmdDepth (Cfg.cmd_depth),
    .DoneDepth(Cfg.done_depth)
) u_done_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .apb_req_i   (apb_req_i),
    .apb_rsp_i   (apb_rsp_o),
    .cmd_valid_i (cmd_valid_o),
    .cmd_ready_i (cmd_ready_i),
    .done_valid_i(done_valid_i),
    .done_ready_i(done_ready_o),
    .done_i      (done_i),
    .abort_i     (abort_o),
    .busy_i      (busy_i),
    .dma_error_i (dma_error_i),
    .track_i     (1'b1)
);
