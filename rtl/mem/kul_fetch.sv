// NV12 source fetch. Macroblocks are fetched in groups of four along a row (one 64-byte
// piece per source row) into two group buffers, running up to two groups ahead of the
// issued macroblocks while the source rows are in memory. A token whose group is not
// the next buffered one (a slice restart) drops the buffers and restarts the fetch at
// its group. Beats of commands already in flight at that point are dropped on return.
// After a stop every token is passed on at once with whatever the buffer holds, so the
// rest of a stopped picture waits on neither the row count nor the memory.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_fetch
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter type dma_rd_req_t = kul_pkg::dma_rd_req_t,
  parameter type dma_rd_rsp_t = kul_pkg::dma_rd_rsp_t
) (
  input  logic               clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions use the reset only to disable themselves
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the source fields and the size are used
  input  pic_t               pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic               pic_start_i,
  input  logic               stopped_i,
  input  logic               issue_valid_i,
  output logic               issue_ready_o,
  input  mb_token_t          issue_i,
  input  logic        [11:0] src_rows_i,
  input  logic        [ 3:0] src_tag_i,
  output dma_rd_req_t        dma_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // A read error ends the picture through the DMA error line, so data_err is not used
  input  dma_rd_rsp_t        dma_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic               out_valid_o,
  input  logic               out_ready_i,
  output mb_token_t          out_token_o,
  output mb_beat_t           out_beat_o,
  output logic               src_stall_o
);

  localparam int NumBuffers = 2;
  localparam int unsigned TrackDepth = Cfg.rd_outstanding;
  localparam int unsigned PendingWidth = 6;

  typedef logic [5:0] piece_t;
  typedef logic [PendingWidth-1:0] pending_t;

  typedef struct packed {
    logic buffer;
    logic [6:0] slot;
  } track_t;

  // Picture state
  logic running_q;
  logic [11:0] src_rows_q;
  logic [3:0] src_tag_q;
  logic [3:0] tag_distance;
  logic all_rows;
  logic [12:0] rows_needed;
  logic rows_ready;

  // Group buffers
  logic [NumBuffers-1:0] used_q;
  logic [NumBuffers-1:0] issued_q;
  mb_y_t group_y_q [NumBuffers];
  piece_t group_piece_q [NumBuffers];
  pending_t pending_q [NumBuffers];
  logic alloc_q;
  logic head_q;
  logic [NumBuffers-1:0] buffer_ready;

  // Next group to fetch
  mb_y_t next_y_q;
  piece_t next_piece_q;
  logic next_done_q;
  logic last_piece;

  // Token queue and decisions
  logic token_valid;
  logic token_ready;
  mb_token_t token;
  piece_t token_piece;
  logic token_take;
  logic flush;
  mb_y_t flush_y;
  piece_t flush_piece;
  logic token_hit;
  logic token_stale;
  logic token_ends_group;
  logic free_after_q;
  logic [12:0] token_rows_needed;
  logic token_rows_ready;

  // Requests and tracking
  logic req_start;
  logic req_busy;
  logic req_done;
  logic req_done_buffer;
  logic cmd_valid;
  logic cmd_fire;
  dma_cmd_t cmd;
  logic cmd_buffer;
  logic [6:0] cmd_slot;
  logic cmd_discard;
  logic track_ready;
  track_t track_in;
  track_t track_head;
  logic [2:0] beat;
  logic data_fire;
  logic data_end;
  logic data_drop;

  // Output engine
  logic out_busy;
  logic out_done;
  logic out_start;
  logic rd_en;
  logic [7:0] rd_addr;
  beat_t rd_data;

  // Source rows available to this picture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_rows_q <= '0;
      src_tag_q <= '0;
    end else begin
      src_rows_q <= src_rows_i;
      src_tag_q <= src_tag_i;
    end
  end

  assign tag_distance = src_tag_q - pic_i.cmd.frame.src_tag;
  assign all_rows = (tag_distance != '0) && !tag_distance[3];
  assign rows_needed = ({1'b0, next_y_q, 4'd0} + 13'd16 > 13'(pic_i.cmd.seq.height)) ?
      13'(pic_i.cmd.seq.height) : {1'b0, next_y_q, 4'd0} + 13'd16;
  assign rows_ready = all_rows || ((tag_distance == '0) && (13'(src_rows_q) >= rows_needed));

  // Group buffers and the fetch order
  assign last_piece = ({1'b0, next_piece_q, 2'd0} + 9'd4) >= pic_i.width_mbs;
  assign req_start = running_q && !flush && !next_done_q && !used_q[alloc_q] && !req_busy &&
      rows_ready;

  for (genvar b = 0; b < NumBuffers; b++) begin : g_ready
    assign buffer_ready[b] = used_q[b] && issued_q[b] && (pending_q[b] == '0);
  end

  // Head token against the oldest buffer
  assign token_piece = piece_t'(token.x[MbXWidth-1:2]);
  assign token_hit = used_q[head_q] && (group_y_q[head_q] == token.y) &&
      (group_piece_q[head_q] == token_piece);
  assign token_ends_group = (token.x[1:0] == 2'd3) ||
      ({1'b0, token.x} + 9'd1 == pic_i.width_mbs);
  assign token_stale = token_valid && stopped_i;
  assign out_start = token_valid && !out_busy && !pic_start_i &&
      (token_stale || (token_hit && buffer_ready[head_q]));
  assign token_take = out_start;

  // Source stall tap
  assign token_rows_needed = ({1'b0, token.y, 4'd0} + 13'd16 > 13'(pic_i.cmd.seq.height)) ?
      13'(pic_i.cmd.seq.height) : {1'b0, token.y, 4'd0} + 13'd16;
  assign token_rows_ready = all_rows ||
      ((tag_distance == '0) && (13'(src_rows_q) >= token_rows_needed));
  assign src_stall_o = token_valid && !token_stale && !token_hit && !token_rows_ready;

  // Anything but the next group in fetch order restarts the fetch at the token
  always_comb begin
    flush = 1'b0;
    flush_y = token.y;
    flush_piece = token_piece;
    if (pic_start_i) begin
      flush = 1'b1;
      flush_y = '0;
      flush_piece = '0;
    end else if (token_valid && !out_busy && !token_hit && !token_stale) begin
      if (used_q[head_q] || next_done_q || (next_y_q != token.y) ||
          (next_piece_q != token_piece)) begin
        flush = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      used_q <= '0;
      issued_q <= '0;
      alloc_q <= 1'b0;
      head_q <= 1'b0;
      next_y_q <= '0;
      next_piece_q <= '0;
      next_done_q <= 1'b1;
      free_after_q <= 1'b0;
      for (int b = 0; b < NumBuffers; b++) begin
        group_y_q[b] <= '0;
        group_piece_q[b] <= '0;
        pending_q[b] <= '0;
      end
    end else if (flush) begin
      running_q <= running_q || pic_start_i;
      used_q <= '0;
      issued_q <= '0;
      alloc_q <= 1'b0;
      head_q <= 1'b0;
      next_y_q <= flush_y;
      next_piece_q <= flush_piece;
      next_done_q <= 1'b0;
      free_after_q <= 1'b0;
      for (int b = 0; b < NumBuffers; b++) begin
        pending_q[b] <= '0;
      end
    end else begin
      // Allocation
      if (req_start) begin
        used_q[alloc_q] <= 1'b1;
        issued_q[alloc_q] <= 1'b0;
        group_y_q[alloc_q] <= next_y_q;
        group_piece_q[alloc_q] <= next_piece_q;
        alloc_q <= !alloc_q;
        if (last_piece) begin
          next_piece_q <= '0;
          next_y_q <= next_y_q + mb_y_t'(1);
          next_done_q <= ({1'b0, next_y_q} + 9'd1 >= pic_i.height_mbs);
        end else begin
          next_piece_q <= next_piece_q + piece_t'(1);
        end
      end
      if (req_done) begin
        issued_q[req_done_buffer] <= 1'b1;
      end

      // Commands in flight per buffer
      for (int b = 0; b < NumBuffers; b++) begin
        pending_q[b] <= pending_q[b] +
            pending_t'(cmd_fire && !cmd_discard && (cmd_buffer == b[0])) -
            pending_t'(data_end && !data_drop && (track_head.buffer == b[0]));
      end

      // Release a buffer after the last macroblock of its group
      if (out_start) begin
        free_after_q <= token_ends_group && !token_stale;
      end
      if (out_done && free_after_q) begin
        used_q[head_q] <= 1'b0;
        head_q <= !head_q;
      end
    end
  end

  // Issued tokens, taken only once a picture has started
  assign issue_ready_o = token_ready && running_q;

  kul_fifo #(
    .data_t(mb_token_t),
    .Depth (2)
  ) u_token_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (pic_start_i),
    .in_valid_i (issue_valid_i && running_q),
    .in_ready_o (token_ready),
    .in_data_i  (issue_i),
    .out_valid_o(token_valid),
    .out_ready_i(token_take),
    .out_data_o (token),
    .count_o    ()
  );

  kul_fetch_req u_req (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .pic_i        (pic_i),
    .start_i      (req_start),
    .buffer_i     (alloc_q),
    .group_y_i    (next_y_q),
    .group_piece_i(next_piece_q),
    .abort_i      (flush),
    .busy_o       (req_busy),
    .done_o       (req_done),
    .done_buffer_o(req_done_buffer),
    .cmd_valid_o  (cmd_valid),
    .cmd_ready_i  (dma_rsp_i.cmd_ready && track_ready),
    .cmd_o        (cmd),
    .cmd_buffer_o (cmd_buffer),
    .cmd_slot_o   (cmd_slot),
    .cmd_discard_o(cmd_discard)
  );

  // The command is offered only while its tracking entry fits
  always_comb begin
    dma_req_o = '0;
    dma_req_o.cmd_valid = cmd_valid && track_ready;
    dma_req_o.cmd = cmd;
    dma_req_o.data_ready = 1'b1;
  end

  assign cmd_fire = cmd_valid && track_ready && dma_rsp_i.cmd_ready;
  assign track_in.buffer = cmd_buffer;
  assign track_in.slot = cmd_slot;

  // Commands already tracked when the buffers are dropped are stale
  kul_dma_rd_track #(
    .tag_t    (track_t),
    .Depth    (TrackDepth),
    .BeatWidth(3)
  ) u_track (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush),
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

  // Returned beats into the group buffers
  assign data_fire = dma_rsp_i.data_valid;

  kul_ram_1r1w #(
    .Depth(NumBuffers * 128),
    .Width(AxiDataWidth)
  ) u_buffer (
    .clk_i  (clk_i),
    .we_i   (data_fire && !data_drop),
    .waddr_i({track_head.buffer, track_head.slot + 7'(beat)}),
    .wdata_i(dma_rsp_i.data),
    .re_i   (rd_en),
    .raddr_i(rd_addr),
    .rdata_o(rd_data)
  );

  kul_fetch_out u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pic_i      (pic_i),
    .clear_i    (pic_start_i),
    .start_i    (out_start),
    .token_i    (token),
    .buffer_i   (head_q),
    .busy_o     (out_busy),
    .done_o     (out_done),
    .rd_en_o    (rd_en),
    .rd_addr_o  (rd_addr),
    .rd_data_i  (rd_data),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_token_o(out_token_o),
    .out_beat_o (out_beat_o)
  );

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  beats_in_command : assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_fire && !data_end |-> (beat < 3'd5))
    else $error("kul_fetch: command longer than six beats");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !pic_start_i |=> pic_start_i || (out_valid_o &&
      $stable(out_beat_o) && $stable(out_token_o)))
    else $error("kul_fetch: output changed under backpressure");
  dma_cmd_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_req_o.cmd_valid && !dma_rsp_i.cmd_ready |=> dma_req_o.cmd_valid &&
      $stable(dma_req_o.cmd))
    else $error("kul_fetch: DMA command changed under backpressure");
  width_supported : assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q |-> (32'(pic_i.width_mbs) <= Cfg.max_width_mbs))
    else $error("kul_fetch: picture wider than the configuration");
  reads_inside_rows : assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_start |-> rows_ready)
    else $error("kul_fetch: group started before its rows are in memory");
  stall_holds_output : assert property (@(posedge clk_i) disable iff (!rst_ni)
      src_stall_o |-> !out_start)
    else $error("kul_fetch: macroblock sent while its source rows are missing");
`endif
// verilog_format: on

endmodule
