// Proof property of mutant M44, checked on every level read of the unit tests
bind kul_rec_result kul_rec_lvl_checker u_lvl_check (
    .clk_i        (clk_i),
    .extra_write_i(!lvl_valid_i && (state_i == StWrite) && pcm_q && (count_i == 5'd24)),
    .we_i         (lvl_we),
    .entry_i      (lvl_entry),
    .wr_slot_i    (u_out.wr_slot_q),
    .re_i         (u_out.lvl_re),
    .raddr_i      (u_out.lvl_raddr)
);
