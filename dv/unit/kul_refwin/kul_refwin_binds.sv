// Slot ownership, checked on every lock and fetch of the unit tests
bind kul_refwin kul_refwin_checker #(
    .NumSlots(NumSlots)
) u_slot_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (pic_start_i),
    .valid_i        (valid_q),
    .done_i         (done_q),
    .strip_i        (strip_q),
    .write_i        (write),
    .write_slot_i   (track_head.slot),
    .held_valid_i   ({refine_held_valid, search_held_valid}),
    .held_low_i     ({refine_held_low, search_held_low}),
    .held_high_i    ({refine_held_high, search_held_high}),
    .held_pos_i     ({refine_held_pos, search_held_pos}),
    .request_valid_i({refine_request_valid, search_request_valid}),
    .granted_i      ({refine_rsp_o.lock_ready, search_rsp_o.lock_ready}),
    .request_low_i  ({refine_request_low, search_request_low}),
    .request_high_i ({refine_request_high, search_request_high}),
    .request_pos_i  ({refine_request_pos, search_request_pos})
);

// Release bound of a fetch, checked while the test memory keeps to these waits
bind kul_refwin kul_refwin_release_checker #(
    .NumSlots  (NumSlots),
    .CmdWait   (16),
    .BeatWait  (192),
    .TrackDepth(TrackDepth)
) u_release_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (pic_start_i),
    .allocate_i  ((state_q == FetchIdle) && fetch_go && !skip && victim_found && track_ready),
    .slot_i      (victim),
    .done_i      (done_q),
    .cmd_valid_i (dma_req_o.cmd_valid),
    .cmd_ready_i (dma_rsp_i.cmd_ready),
    .head_valid_i(u_track.head_valid),
    .head_end_i  (data_end),
    .track_i     (1'b1)
);
