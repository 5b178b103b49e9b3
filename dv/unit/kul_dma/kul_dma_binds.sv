// Proof properties of the read path, checked on every beat of the unit tests
bind kul_dma_rd kul_dma_rd_checker u_rd_check (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .client_req_i(client_req_i),
  .client_rsp_i(client_rsp_o),
  .ar_i        (ar_o),
  .ar_valid_i  (ar_valid_o),
  .ar_ready_i  (ar_ready_i),
  .r_i         (r_i),
  .r_valid_i   (r_valid_i),
  .r_ready_i   (r_ready_o),
  .track_i     (2'b11)
);
