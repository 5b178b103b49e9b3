// Reference window. Strips (one macroblock column of the reference over the rows that
// a macroblock row can reach) are fetched in raster order into Cfg.win_slots slots and
// written into both client copies at once. The fetch runs three strips ahead of the
// search lock and never evicts a strip that a held or requested lock, or the lookahead,
// still covers. A lock that needs strips no longer resident (a slice restart) moves the
// fetch back to the first of them, and resident strips are skipped on the way.
module kul_refwin
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter type dma_rd_req_t = kul_pkg::dma_rd_req_t,
  parameter type dma_rd_rsp_t = kul_pkg::dma_rd_rsp_t
) (
  /* verilator lint_off SYNCASYNCNET */
  // The assertions use the reset only to disable themselves
  input  logic        clk_i,
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the reference base, the size and the picture type are used
  input  pic_t        pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        pic_start_i,
  output dma_rd_req_t dma_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // A read error ends the picture through the DMA error line, so data_err is not used
  input  dma_rd_rsp_t dma_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  win_req_t    search_req_i,
  output win_rsp_t    search_rsp_o,
  input  win_req_t    refine_req_i,
  output win_rsp_t    refine_rsp_o,
  output logic        win_stall_o
);

  localparam int NumSlots = int'(Cfg.win_slots);
  localparam int SlotWidth = $clog2(NumSlots);
  localparam int unsigned StripWidth = 16;
  localparam int unsigned Lookahead = 3;
  localparam int unsigned TrackDepth = 16;
  localparam int LumaRows = 86;
  localparam int signed LumaAbove = 35;
  localparam int signed LumaBelow = 50;
  localparam int signed ChromaAbove = 17;
  localparam int signed ChromaBelow = 24;
  localparam int LumaBias = 16 * LumaAbove;
  localparam int ChromaBias = 16 * (LumaRows + ChromaAbove);
  localparam logic [6:0] ChromaSlot = 7'd86;

  typedef logic [StripWidth-1:0] strip_t;
  typedef logic [SlotWidth-1:0] slot_t;

  typedef struct packed {
    slot_t slot;
    logic [6:0] addr;
    logic chroma;
  } track_t;

  typedef enum logic [2:0] {
    FetchIdle,
    FetchMultiply,
    FetchAddress,
    FetchLuma,
    FetchChroma
  } fetch_state_e;

  // Slot tags
  logic [NumSlots-1:0] valid_q;
  logic [NumSlots-1:0] done_q;
  strip_t strip_q [NumSlots];

  // Client state
  logic search_held_valid;
  strip_t search_held_low;
  strip_t search_held_high;
  strip_t search_held_pos;
  logic search_request_valid;
  strip_t search_request_low;
  strip_t search_request_high;
  strip_t search_request_pos;
  mb_y_t search_request_y;
  mb_x_t search_request_low_col;
  logic search_rewind;
  logic search_rewind_ack;
  logic refine_held_valid;
  strip_t refine_held_low;
  strip_t refine_held_high;
  strip_t refine_held_pos;
  logic refine_request_valid;
  strip_t refine_request_low;
  strip_t refine_request_high;
  strip_t refine_request_pos;
  mb_y_t refine_request_y;
  mb_x_t refine_request_low_col;
  logic refine_rewind;
  logic refine_rewind_ack;

  // Fetch
  fetch_state_e state_q;
  logic running_q;
  strip_t next_q;
  mb_x_t next_col_q;
  mb_y_t next_row_q;
  slot_t fill_slot_q;
  mb_x_t fill_col_q;
  mb_y_t fill_row_q;
  logic [15:0] column_offset_q;
  addr_t luma_addr_q;
  addr_t chroma_addr_q;
  logic [6:0] luma_len_q;
  logic [6:0] chroma_len_q;
  logic [6:0] luma_start_q;
  logic [6:0] chroma_start_q;
  logic abort_q;
  strip_t search_edge;
  strip_t target;
  logic search_held_stale;
  logic refine_held_stale;
  logic [NumSlots-1:0] protect;
  logic [NumSlots-1:0] free;
  logic [NumSlots-1:0] resident;
  logic victim_found;
  slot_t victim;
  logic fetch_go;
  logic skip;
  logic cmd_valid;
  logic cmd_fire;
  dma_cmd_t cmd;
  track_t track_in;
  track_t track_head;
  logic track_ready;
  logic [6:0] beat;
  logic data_fire;
  logic data_end;
  logic data_drop;
  logic rewind;
  logic search_back;
  logic refine_back;
  logic cmd_discard;

  function automatic logic in_range(strip_t value, strip_t low, strip_t high);
    return (value >= low) && (value <= high);
  endfunction

  // Lookahead edge and fetch limit
  always_comb begin
    strip_t refine_edge;
    if (search_request_valid) begin
      search_edge = search_request_high;
    end else if (search_held_valid) begin
      search_edge = search_held_high;
    end else begin
      search_edge = (pic_i.width_mbs > 9'd5) ? strip_t'(4) : strip_t'(pic_i.width_mbs) - strip_t'(1);
    end
    refine_edge = refine_request_valid ? refine_request_high : '0;
    target = search_edge + strip_t'(Lookahead);
    if (refine_edge > target) begin
      target = refine_edge;
    end
  end

  // A client asking for a lock behind its own held lock is done with the held one. The
  // other client's position says nothing about it, because after a restart the refine
  // client still reads ahead while the search client has already gone back.
  assign search_held_stale = search_request_valid && (search_request_pos < search_held_pos);
  assign refine_held_stale = refine_request_valid && (refine_request_pos < refine_held_pos);

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      protect[i] = (search_held_valid && !search_held_stale &&
          in_range(strip_q[i], search_held_low, search_held_high)) ||
          (search_request_valid && in_range(strip_q[i], search_request_low, search_request_high)) ||
          (refine_held_valid && !refine_held_stale &&
          in_range(strip_q[i], refine_held_low, refine_held_high)) ||
          (refine_request_valid && in_range(strip_q[i], refine_request_low, refine_request_high)) ||
          ((strip_q[i] > search_edge) && (strip_q[i] < next_q));
      free[i] = !valid_q[i] || (done_q[i] && !protect[i]);
      resident[i] = valid_q[i] && (strip_q[i] == next_q);
    end
  end

  always_comb begin
    victim_found = 1'b0;
    victim = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (free[i]) begin
        victim_found = 1'b1;
        victim = slot_t'(i);
      end
    end
  end

  // Strip fetch in raster order
  // Only a request with a strip behind the fetch point moves the fetch back
  assign search_back = search_rewind && (search_request_low < next_q);
  assign refine_back = refine_rewind && (refine_request_low < next_q);
  assign rewind = (state_q == FetchIdle) && !pic_start_i && (search_back || refine_back);
  assign fetch_go = (state_q == FetchIdle) && running_q && pic_i.p_pic && !pic_start_i &&
      !rewind && (32'(next_q) < 32'(pic_i.num_mbs)) && (next_q <= target);
  assign skip = fetch_go && (|resident);
  assign search_rewind_ack = rewind && search_back;
  assign refine_rewind_ack = rewind && !search_back;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FetchIdle;
      running_q <= 1'b0;
      next_q <= '0;
      next_col_q <= '0;
      next_row_q <= '0;
      fill_slot_q <= '0;
      fill_col_q <= '0;
      fill_row_q <= '0;
      column_offset_q <= '0;
      luma_addr_q <= '0;
      chroma_addr_q <= '0;
      luma_len_q <= '0;
      chroma_len_q <= '0;
      luma_start_q <= '0;
      chroma_start_q <= '0;
      abort_q <= 1'b0;
      valid_q <= '0;
      done_q <= '0;
      for (int i = 0; i < NumSlots; i++) begin
        strip_q[i] <= '0;
      end
    end else begin
      // A presented command finishes its handshake before the fetch stops
      if (pic_start_i && cmd_valid && !cmd_fire) begin
        abort_q <= 1'b1;
      end else if (cmd_fire) begin
        abort_q <= 1'b0;
      end

      case (state_q)
        FetchIdle: begin
          if (rewind) begin
            next_q <= search_back ? search_request_low : refine_request_low;
            next_row_q <= search_back ? search_request_y : refine_request_y;
            next_col_q <= search_back ? search_request_low_col : refine_request_low_col;
          end else if (skip || (fetch_go && victim_found && track_ready)) begin
            if (!skip) begin
              valid_q[victim] <= 1'b1;
              done_q[victim] <= 1'b0;
              strip_q[victim] <= next_q;
              fill_slot_q <= victim;
              fill_col_q <= next_col_q;
              fill_row_q <= next_row_q;
              state_q <= FetchMultiply;
            end
            next_q <= next_q + strip_t'(1);
            if ({1'b0, next_col_q} + 9'd1 == pic_i.width_mbs) begin
              next_col_q <= '0;
              next_row_q <= next_row_q + mb_y_t'(1);
            end else begin
              next_col_q <= next_col_q + mb_x_t'(1);
            end
            // Rows of the strip inside the picture
            begin
              logic signed [13:0] top;
              logic signed [13:0] bottom;
              logic signed [13:0] last;
              top = $signed({2'b00, next_row_q, 4'd0}) - 14'(LumaAbove);
              bottom = $signed({2'b00, next_row_q, 4'd0}) + 14'(LumaBelow);
              last = $signed({1'b0, pic_i.height_mbs, 4'd0}) - 14'sd1;
              luma_start_q <= (top < 0) ? 7'($unsigned(-top)) : '0;
              luma_len_q <= 7'($unsigned(((bottom > last) ? last : bottom) - ((top < 0) ? 14'sd0 : top)));
              top = $signed({3'b000, next_row_q, 3'd0}) - 14'(ChromaAbove);
              bottom = $signed({3'b000, next_row_q, 3'd0}) + 14'(ChromaBelow);
              last = $signed({2'b00, pic_i.height_mbs, 3'd0}) - 14'sd1;
              chroma_start_q <= ChromaSlot + ((top < 0) ? 7'($unsigned(-top)) : '0);
              chroma_len_q <= 7'($unsigned(((bottom > last) ? last : bottom) - ((top < 0) ? 14'sd0 : top)));
            end
          end
        end
        FetchMultiply: begin
          column_offset_q <= 16'(fill_col_q) * 16'(pic_i.height_mbs);
          state_q <= FetchAddress;
        end
        FetchAddress: begin
          // Luma column c at c * 256H, chroma column c at 256WH + c * 128H
          luma_addr_q <= pic_i.cmd.frame.ref_base + addr_t'({column_offset_q, 8'd0}) +
              addr_t'({luma_start_q, 4'd0}) - addr_t'(LumaBias) +
              addr_t'({fill_row_q, 8'd0});
          chroma_addr_q <= pic_i.cmd.frame.ref_base + addr_t'({pic_i.num_mbs, 8'd0}) +
              addr_t'({column_offset_q, 7'd0}) + addr_t'({chroma_start_q, 4'd0}) -
              addr_t'(ChromaBias) + addr_t'({fill_row_q, 7'd0});
          state_q <= FetchLuma;
        end
        FetchLuma: begin
          if (cmd_fire) begin
            state_q <= FetchChroma;
          end
        end
        FetchChroma: begin
          if (cmd_fire) begin
            state_q <= FetchIdle;
          end
        end
        default: state_q <= FetchIdle;
      endcase

      // Strip complete
      if (data_end && !data_drop && track_head.chroma) begin
        done_q[track_head.slot] <= 1'b1;
      end

      // Picture start empties the window
      if (pic_start_i) begin
        running_q <= 1'b1;
        valid_q <= '0;
        done_q <= '0;
        next_q <= '0;
        next_col_q <= '0;
        next_row_q <= '0;
      end
      if ((pic_start_i || abort_q) && (!cmd_valid || cmd_fire)) begin
        state_q <= FetchIdle;
      end
    end
  end

  // Read commands and their tracking
  assign cmd_valid = ((state_q == FetchLuma) || (state_q == FetchChroma)) && track_ready;
  assign cmd.addr = (state_q == FetchChroma) ? chroma_addr_q : luma_addr_q;
  assign cmd.len = 8'((state_q == FetchChroma) ? chroma_len_q : luma_len_q);
  assign cmd_fire = cmd_valid && dma_rsp_i.cmd_ready;
  assign cmd_discard = pic_start_i || abort_q;

  always_comb begin
    dma_req_o = '0;
    dma_req_o.cmd_valid = cmd_valid;
    dma_req_o.cmd = cmd;
    dma_req_o.data_ready = 1'b1;
  end

  assign track_in.slot = fill_slot_q;
  assign track_in.addr = (state_q == FetchChroma) ? chroma_start_q : luma_start_q;
  assign track_in.chroma = (state_q == FetchChroma);

  // Commands in flight at a picture start belong to the old reference
  kul_dma_rd_track #(
    .tag_t    (track_t),
    .Depth    (TrackDepth),
    .BeatWidth(7)
  ) u_track (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (pic_start_i),
    .cmd_fire_i   (cmd_fire),
    .cmd_discard_i(cmd_discard),
    .cmd_tag_i    (track_in),
    .ready_o      (track_ready),
    .data_valid_i (dma_rsp_i.data_valid),
    .data_last_i  (dma_rsp_i.data_last),
    .tag_o        (track_head),
    .beat_o       (beat),
    .end_o        (data_end),
    .drop_o       (data_drop)
  );

  assign data_fire = dma_rsp_i.data_valid;

  // Client copies
  logic write;
  logic [6:0] write_addr;

  assign write = data_fire && !data_drop;
  assign write_addr = track_head.addr + beat;

  kul_refwin_port #(
    .Cfg      (Cfg),
    .Reach    (4),
    .HasChroma(1'b0)
  ) u_search (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pic_i            (pic_i),
    .clear_i          (pic_start_i),
    .req_i            (search_req_i),
    .rsp_o            (search_rsp_o),
    .slot_valid_i     (valid_q),
    .slot_done_i      (done_q),
    .slot_strip_i     (strip_q),
    .wr_en_i          (write),
    .wr_slot_i        (track_head.slot),
    .wr_addr_i        (write_addr),
    .wr_chroma_i      (track_head.chroma),
    .wr_data_i        (dma_rsp_i.data),
    .held_valid_o     (search_held_valid),
    .held_low_o       (search_held_low),
    .held_high_o      (search_held_high),
    .held_pos_o       (search_held_pos),
    .request_valid_o  (search_request_valid),
    .request_low_o    (search_request_low),
    .request_high_o   (search_request_high),
    .request_pos_o    (search_request_pos),
    .request_y_o      (search_request_y),
    .request_low_col_o(search_request_low_col),
    .rewind_o         (search_rewind),
    .rewind_ack_i     (search_rewind_ack)
  );

  kul_refwin_port #(
    .Cfg      (Cfg),
    .Reach    (5),
    .HasChroma(1'b1)
  ) u_refine (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pic_i            (pic_i),
    .clear_i          (pic_start_i),
    .req_i            (refine_req_i),
    .rsp_o            (refine_rsp_o),
    .slot_valid_i     (valid_q),
    .slot_done_i      (done_q),
    .slot_strip_i     (strip_q),
    .wr_en_i          (write),
    .wr_slot_i        (track_head.slot),
    .wr_addr_i        (write_addr),
    .wr_chroma_i      (track_head.chroma),
    .wr_data_i        (dma_rsp_i.data),
    .held_valid_o     (refine_held_valid),
    .held_low_o       (refine_held_low),
    .held_high_o      (refine_held_high),
    .held_pos_o       (refine_held_pos),
    .request_valid_o  (refine_request_valid),
    .request_low_o    (refine_request_low),
    .request_high_o   (refine_request_high),
    .request_pos_o    (refine_request_pos),
    .request_y_o      (refine_request_y),
    .request_low_col_o(refine_request_low_col),
    .rewind_o         (refine_rewind),
    .rewind_ack_i     (refine_rewind_ack)
  );

  // Lock wait of either client
  assign win_stall_o = (search_req_i.lock_valid && !search_rsp_o.lock_ready) ||
      (refine_req_i.lock_valid && !refine_rsp_o.lock_ready);

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  logic [NumSlots-1:0] duplicate;

  always_comb begin
    duplicate = '0;
    for (int i = 0; i < NumSlots; i++) begin
      for (int k = 0; k < NumSlots; k++) begin
        if (i != k && valid_q[i] && valid_q[k] && strip_q[i] == strip_q[k]) begin
          duplicate[i] = 1'b1;
        end
      end
    end
  end

  cmd_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_req_o.cmd_valid && !dma_rsp_i.cmd_ready |=> dma_req_o.cmd_valid &&
      $stable(dma_req_o.cmd))
    else $error("kul_refwin: DMA command changed under backpressure");
  strips_unique : assert property (@(posedge clk_i) disable iff (!rst_ni)
      duplicate == '0)
    else $error("kul_refwin: one strip in two slots");
  slots_enough : assert property (@(posedge clk_i) disable iff (!rst_ni)
      NumSlots >= 12)
    else $error("kul_refwin: too few slots for the refine reach");
`endif
// verilog_format: on

endmodule
