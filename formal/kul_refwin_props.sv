// kul_refwin with free inputs under the slot properties of kul_refwin_checker and the
// release bound of kul_refwin_release_checker, at a small number of slots. The picture,
// the lock positions and the DMA are free, apart from the rules the clients and the DMA
// keep: a lock request is held until it is granted, and no read beat comes without a
// command in flight. The release bound also takes the waits of the checker.
module kul_refwin_props
  import kul_pkg::*;
#(
    parameter int unsigned NumSlots = 4,
    parameter bit CheckRelease = 1'b0,
    parameter int unsigned CmdWait = 2,
    parameter int unsigned BeatWait = 2
) (
    input logic        clk_i,
    input logic        rst_ni,
    input pic_t        pic_i,
    input logic        pic_start_i,
    input dma_rd_rsp_t dma_rsp_i,
    input win_req_t    search_req_i,
    input win_req_t    refine_req_i,
    input logic        track_i
);

  function automatic cfg_t window_cfg();
    cfg_t cfg;
    cfg = EncCfg;
    cfg.win_slots = NumSlots;
    return cfg;
  endfunction

  localparam cfg_t Cfg = window_cfg();

  dma_rd_req_t dma_req;
  win_rsp_t search_rsp;
  win_rsp_t refine_rsp;
  logic win_stall;

  kul_refwin #(
      .Cfg(Cfg)
  ) u_win (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pic_i       (pic_i),
      .pic_start_i (pic_start_i),
      .dma_req_o   (dma_req),
      .dma_rsp_i   (dma_rsp_i),
      .search_req_i(search_req_i),
      .search_rsp_o(search_rsp),
      .refine_req_i(refine_req_i),
      .refine_rsp_o(refine_rsp),
      .win_stall_o (win_stall)
  );

  kul_refwin_checker #(
      .NumSlots(NumSlots)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (pic_start_i),
      .valid_i        (u_win.valid_q),
      .done_i         (u_win.done_q),
      .strip_i        (u_win.strip_q),
      .write_i        (u_win.write),
      .write_slot_i   (u_win.track_head.slot),
      .held_valid_i   ({u_win.refine_held_valid, u_win.search_held_valid}),
      .held_low_i     ({u_win.refine_held_low, u_win.search_held_low}),
      .held_high_i    ({u_win.refine_held_high, u_win.search_held_high}),
      .held_pos_i     ({u_win.refine_held_pos, u_win.search_held_pos}),
      .request_valid_i({u_win.refine_request_valid, u_win.search_request_valid}),
      .granted_i      ({refine_rsp.lock_ready, search_rsp.lock_ready}),
      .request_low_i  ({u_win.refine_request_low, u_win.search_request_low}),
      .request_high_i ({u_win.refine_request_high, u_win.search_request_high}),
      .request_pos_i  ({u_win.refine_request_pos, u_win.search_request_pos})
  );

  // Environment
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!dma_rsp_i.data_valid || u_win.u_track.head_valid);
    assume ((u_win.u_search.state_q == 0) || search_req_i.lock_valid || pic_start_i);
    assume ((u_win.u_refine.state_q == 0) || refine_req_i.lock_valid || pic_start_i);
  end

  // Lemmas for the proof. A live tracking entry (not stale, not discarded) writes a slot
  // that is being filled, only a strip's luma and chroma commands share a slot, and the
  // strip being set up has no chroma command in flight yet.
  localparam int unsigned TrackDepth = 16;

  typedef logic [$clog2(NumSlots)-1:0] slot_t;

  logic [TrackDepth-1:0] live;
  slot_t live_slot[TrackDepth];
  logic [TrackDepth-1:0] live_chroma;
  logic [3:0] age[TrackDepth];
  logic setting_up;

  // Entries by FIFO position, with their age behind the head
  always_comb begin
    for (int p = 0; p < TrackDepth; p++) begin
      age[p] = 4'(p) - u_win.u_track.u_fifo.g_flop.rd_ptr_q;
      live[p] = (5'(age[p]) < u_win.u_track.count) && (5'(age[p]) >= u_win.u_track.stale_q) &&
          !u_win.u_track.u_fifo.g_flop.mem_q[p].discard;
      live_slot[p] = u_win.u_track.u_fifo.g_flop.mem_q[p].tag.slot;
      live_chroma[p] = u_win.u_track.u_fifo.g_flop.mem_q[p].tag.chroma;
    end
  end

  assign setting_up = (u_win.state_q != 0) && !u_win.abort_q;

  // verilog_format: off
  stale_counted : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((u_win.u_track.stale_q <= u_win.u_track.count) && (u_win.u_track.count <= 5'd16) &&
      (u_win.u_track.u_fifo.g_flop.wr_ptr_q ==
      u_win.u_track.u_fifo.g_flop.rd_ptr_q + u_win.u_track.count[3:0])));
  setup_slot_filling : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!setting_up || (u_win.valid_q[u_win.fill_slot_q] && !u_win.done_q[u_win.fill_slot_q])));
  for (genvar k = 0; k < TrackDepth; k++) begin : g_entry
    live_slot_filling : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!live[k] || (u_win.valid_q[live_slot[k]] && !u_win.done_q[live_slot[k]])));
    live_setup_luma : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(live[k] && setting_up && (live_slot[k] == u_win.fill_slot_q)) ||
        ((u_win.state_q == 4) && !live_chroma[k])));
    for (genvar j = 0; j < k; j++) begin : g_pair
      live_pair : assert property (@(posedge clk_i) disable iff (!rst_ni)
          (!(live[j] && live[k] && (live_slot[j] == live_slot[k])) ||
          ((age[j] < age[k]) ? (!live_chroma[j] && live_chroma[k]) :
          (!live_chroma[k] && live_chroma[j]))));
    end
  end
  // verilog_format: on

  // Release bound, with a DMA that keeps to the waits of the checker
  logic allocate;

  assign allocate = (u_win.state_q == 0) && u_win.fetch_go && !u_win.skip && u_win.victim_found &&
      u_win.track_ready;

  kul_refwin_release_checker #(
      .NumSlots(NumSlots),
      .CmdWait (CmdWait),
      .BeatWait(BeatWait)
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (pic_start_i),
      .allocate_i  (allocate),
      .slot_i      (u_win.victim),
      .done_i      (u_win.done_q),
      .cmd_valid_i (dma_req.cmd_valid),
      .cmd_ready_i (dma_rsp_i.cmd_ready),
      .head_valid_i(u_win.u_track.head_valid),
      .head_end_i  (u_win.data_end),
      .track_i     (track_i)
  );

  // The release lemmas bound the cycles left to a tracked fetch in each of its phases:
  // waiting for tracking room and for the DMA at each command, then one end wait for each
  // command up to its chroma command. They are immediate assertions, so each constrains the
  // cycle it describes.
  if (CheckRelease) begin : g_release
    localparam int unsigned Bound = 3 + 2 * (BeatWait + CmdWait) + TrackDepth * BeatWait;

    logic own;
    logic [7:0] room;
    logic [7:0] cmd_left;
    logic [7:0] luma_left;
    logic [7:0] chroma_left;
    logic [TrackDepth-1:0] chroma_within;

    // A reset ends tracking anyway, so the release proof runs without a second one
    logic running_q = 1'b0;

    always_ff @(posedge clk_i) begin
      running_q <= running_q || rst_ni;
    end

    always_comb begin
      assume (!u_release.cmd_late && !u_release.head_late);
      assume (!running_q || rst_ni);
    end

    assign own = (u_win.state_q != 0) && (u_win.fill_slot_q == u_release.slot_q);
    assign room = (u_win.u_track.count == 5'd16) ? 8'(BeatWait) - 8'(u_release.head_wait_q) : '0;
    assign cmd_left = 8'(CmdWait) - 8'(u_release.cmd_wait_q);
    assign chroma_left = room + cmd_left + 8'(TrackDepth * BeatWait);
    assign luma_left = room + cmd_left + 8'(BeatWait + CmdWait + TrackDepth * BeatWait);

    for (genvar p = 0; p < TrackDepth; p++) begin : g_chroma
      assign chroma_within[p] = live[p] && live_chroma[p] && (live_slot[p] == u_release.slot_q) &&
          (8'(u_release.age_q) + (8'(age[p]) + 8'd1) * 8'(BeatWait) + 8'd1 <=
          8'(Bound) + 8'(u_release.head_wait_q));
    end

    // verilog_format: off
    always_comb begin
      if (rst_ni) begin
        release_waits :
        assert ((u_release.cmd_wait_q < 3'(CmdWait)) && (u_release.head_wait_q < 3'(BeatWait)) &&
                ((u_release.cmd_wait_q == '0) || dma_req.cmd_valid) &&
                ((u_release.head_wait_q == '0) || u_win.u_track.head_valid) &&
                !(u_release.tracking_q && u_release.slow_q));
        release_no_abort : assert (!u_release.tracking_q || !u_win.abort_q);
        release_abort_command : assert (!u_win.abort_q || dma_req.cmd_valid);
        release_setup :
        assert (!(u_release.tracking_q && own) ||
                ((u_win.state_q == 1) && (u_release.age_q == 0)) ||
                ((u_win.state_q == 2) && (u_release.age_q == 1)) ||
                ((u_win.state_q == 3) && (8'(u_release.age_q) + luma_left < 8'(Bound))) ||
                ((u_win.state_q == 4) && (8'(u_release.age_q) + chroma_left < 8'(Bound))));
        release_data :
        assert (!u_release.tracking_q || own || u_release.completed || (chroma_within != '0));
      end
    end
    // verilog_format: on
  end

  // A fetch beside a slot that a lock holds, and a tracked strip completed
  // verilog_format: off
  fetch_beside_lock : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (allocate && (u_check.owned != '0) && u_win.done_q[0] && u_win.done_q[1]));
  strip_completed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_release.completed && !pic_start_i && (u_release.age_q > 4)));
  // verilog_format: on

endmodule
