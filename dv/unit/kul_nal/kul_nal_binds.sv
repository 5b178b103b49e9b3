// Proof properties of the item queue, checked on every item of the unit tests
bind kul_nal_hold kul_nal_hold_checker #(
    .Depth(Depth),
    .Width(Width)
) u_hold_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_i (in_ready_o),
    .in_data_i  (in_data_i),
    .in_keep_i  (in_keep_i),
    .accept_i   (accept_i),
    .rollback_i (rollback_i),
    .out_valid_i(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_i (out_data_o),
    .empty_i    (empty_o),
    .track_i    (1'b1)
);
