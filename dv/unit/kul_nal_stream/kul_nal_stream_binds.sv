// Proof properties of the bitstream writer, checked on every byte of the unit tests
bind kul_nal_stream kul_nal_stream_checker u_stream_check (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .pic_start_i  (pic_start_i),
  .in_valid_i   (in_valid_i),
  .in_ready_i   (in_ready_o),
  .in_count_i   (in_count_i),
  .in_bytes_i   (in_bytes_i),
  .in_ctl_i     (in_ctl_i),
  .fill_valid_i (fill_valid_i),
  .fill_ready_i (fill_ready_o),
  .fill_count_i (fill_count_i),
  .stop_i       (stop_i),
  .bs_req_i     (bs_req_o),
  .bs_rsp_i     (bs_rsp_i),
  .track_i      (1'b1),
  .track_index_i({1'b0, taken_bytes_q[2:0]})
);
