// Proof properties of the done records, checked on every command of the unit tests
bind kul_mb_ctrl kul_done_checker u_done_check (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .cmd_valid_i  (cmd_valid_i),
  .cmd_ready_i  (cmd_ready_o),
  .done_valid_i (done_valid_o),
  .done_ready_i (done_ready_i),
  .done_status_i(done_o.status),
  .abort_i      (abort_i)
);
