// Output buffer of kul_rec. Two macroblock slots hold the levels and the reconstruction
// of finished macroblocks. Each slot feeds kul_ec (record, then the coded blocks in
// syntax order) and kul_dbf (record with 24 beats) independently, and is freed when both
// are done. The core writes one slot while the other drains.
module kul_rec_out
  import kul_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             lvl_we_i,
    input  logic      [ 4:0] lvl_entry_i,
    input  level_t    [15:0] lvl_data_i,
    input  logic             beat_we_i,
    input  logic      [ 4:0] beat_index_i,
    input  beat_t            beat_data_i,
    input  logic             commit_i,
    input  mb_rec_t          commit_rec_i,
    input  logic      [26:0] commit_coded_i,
    output logic             slot_free_o,
    output logic             ec_rec_valid_o,
    input  logic             ec_rec_ready_i,
    output mb_rec_t          ec_rec_o,
    output logic             ec_blk_valid_o,
    input  logic             ec_blk_ready_i,
    output coef_blk_t        ec_blk_o,
    output logic             dbf_valid_o,
    input  logic             dbf_ready_i,
    output mb_rec_t          dbf_rec_o,
    output mb_beat_t         dbf_beat_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Entries = 27;
  localparam int unsigned LvlDepth = Slots * 32;
  localparam int unsigned BeatDepth = Slots * 32;

  typedef struct packed {
    blk_kind_e kind;
    logic [4:0] index;
    logic last;
  } blk_tag_t;

  typedef struct packed {
    level_t [15:0] level;
    blk_tag_t tag;
  } blk_entry_t;

  typedef struct packed {
    beat_t data;
    logic  last;
  } beat_entry_t;

  // Slot state
  logic [Slots-1:0] full_q;
  logic [Slots-1:0] rec_sent_q;
  logic [Slots-1:0] blk_done_q;
  logic [Slots-1:0] ec_done_q;
  logic [Slots-1:0] dbf_done_q;
  mb_rec_t [Slots-1:0] rec_q;
  logic [Slots-1:0][26:0] coded_q;
  logic wr_slot_q;
  logic ec_slot_q;
  logic dbf_slot_q;

  assign slot_free_o = !full_q[wr_slot_q];

  // Level and beat storage
  logic lvl_re;
  logic [5:0] lvl_raddr;
  logic [16*LevelWidth-1:0] lvl_rdata;
  logic beat_re;
  logic [5:0] beat_raddr;
  beat_t beat_rdata;

  kul_ram_1r1w #(
      .Depth(LvlDepth),
      .Width(16 * LevelWidth)
  ) u_lvl_ram (
      .clk_i  (clk_i),
      .we_i   (lvl_we_i),
      .waddr_i({wr_slot_q, lvl_entry_i}),
      .wdata_i(lvl_data_i),
      .re_i   (lvl_re),
      .raddr_i(lvl_raddr),
      .rdata_o(lvl_rdata)
  );

  kul_ram_1r1w #(
      .Depth(BeatDepth),
      .Width(AxiDataWidth)
  ) u_beat_ram (
      .clk_i  (clk_i),
      .we_i   (beat_we_i),
      .waddr_i({wr_slot_q, beat_index_i}),
      .wdata_i(beat_data_i),
      .re_i   (beat_re),
      .raddr_i(beat_raddr),
      .rdata_o(beat_rdata)
  );

  // Block walk: the next coded entry at or after the cursor
  logic [4:0] blk_cursor_q;
  logic blk_active;
  logic [26:0] blk_remaining;
  logic [4:0] blk_next;
  logic blk_found;
  logic blk_more;

  assign blk_active = full_q[ec_slot_q] && !blk_done_q[ec_slot_q] && !ec_done_q[ec_slot_q];

  always_comb begin
    blk_remaining = coded_q[ec_slot_q];
    for (int i = 0; i < Entries; i++) begin
      if (i < int'(blk_cursor_q)) blk_remaining[i] = 1'b0;
    end
    blk_found = 1'b0;
    blk_next  = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (blk_remaining[i]) begin
        blk_found = 1'b1;
        blk_next  = 5'(i);
      end
    end
    blk_more = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (blk_remaining[i] && (i > int'(blk_next))) blk_more = 1'b1;
    end
  end

  function automatic blk_tag_t entry_tag(input logic [4:0] entry, input logic pcm, input logic i16,
                                         input logic final_block);
    blk_tag_t tag;
    tag.last = final_block;
    if (pcm) begin
      tag.kind  = BlkPcm;
      tag.index = entry - 5'd1;
    end else if (entry == 5'd0) begin
      tag.kind  = BlkLumaDc;
      tag.index = '0;
    end else if (entry <= 5'd16) begin
      tag.kind  = i16 ? BlkLumaAc : BlkLuma4x4;
      tag.index = entry - 5'd1;
    end else if (entry <= 5'd18) begin
      tag.kind  = BlkChromaDc;
      tag.index = entry - 5'd17;
    end else begin
      tag.kind  = BlkChromaAc;
      tag.index = entry - 5'd19;
    end
    return tag;
  endfunction

  // Reads in flight are counted against the room of the block FIFO
  logic blk_fifo_in_valid;
  logic blk_fifo_in_ready;
  blk_entry_t blk_fifo_in;
  logic [1:0] blk_fifo_count;
  logic blk_rd_pending_q;
  blk_tag_t blk_rd_tag_q;
  logic blk_issue;
  logic is_pcm;
  logic is_i16;

  assign is_pcm = (rec_q[ec_slot_q].mb_type == MbIPcm);
  assign is_i16 = (rec_q[ec_slot_q].mb_type == MbI16x16);
  assign blk_issue = blk_active && blk_found && !blk_rd_pending_q &&
                     (int'(blk_fifo_count) + 32'(blk_rd_pending_q) < 2);
  assign lvl_re = blk_issue;
  assign lvl_raddr = {ec_slot_q, blk_next};

  assign blk_fifo_in.level = lvl_rdata;
  assign blk_fifo_in.tag = blk_rd_tag_q;
  assign blk_fifo_in_valid = blk_rd_pending_q;

  logic blk_fifo_out_valid;
  blk_entry_t blk_fifo_out;

  kul_fifo #(
      .data_t(blk_entry_t),
      .Depth (2)
  ) u_blk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (blk_fifo_in_valid),
      .in_ready_o (blk_fifo_in_ready),
      .in_data_i  (blk_fifo_in),
      .out_valid_o(blk_fifo_out_valid),
      .out_ready_i(ec_blk_ready_i),
      .out_data_o (blk_fifo_out),
      .count_o    (blk_fifo_count)
  );

  assign ec_blk_valid_o = blk_fifo_out_valid;
  assign ec_blk_o.kind  = blk_fifo_out.tag.kind;
  assign ec_blk_o.index = blk_fifo_out.tag.index;
  assign ec_blk_o.level = blk_fifo_out.level;
  assign ec_blk_o.last  = blk_fifo_out.tag.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_rd_pending_q <= 1'b0;
      blk_rd_tag_q <= '0;
    end else begin
      blk_rd_pending_q <= blk_issue;
      if (blk_issue) begin
        blk_rd_tag_q <= entry_tag(blk_next, is_pcm, is_i16, !blk_more);
      end
    end
  end

  // Beat walk for kul_dbf
  logic [4:0] beat_cursor_q;
  logic beat_active;
  logic beat_rd_pending_q;
  logic beat_rd_last_q;
  logic beat_issue;
  logic beat_fifo_in_ready;
  logic [1:0] beat_fifo_count;
  logic beat_fifo_out_valid;
  beat_entry_t beat_fifo_out;

  assign beat_active = full_q[dbf_slot_q] && !dbf_done_q[dbf_slot_q] &&
                       (beat_cursor_q < 5'(SrcBeats));
  assign beat_issue = beat_active && !beat_rd_pending_q &&
                      (int'(beat_fifo_count) + 32'(beat_rd_pending_q) < 2);
  assign beat_re = beat_issue;
  assign beat_raddr = {dbf_slot_q, beat_cursor_q};

  kul_fifo #(
      .data_t(beat_entry_t),
      .Depth (2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (beat_rd_pending_q),
      .in_ready_o (beat_fifo_in_ready),
      .in_data_i  ('{data: beat_rdata, last: beat_rd_last_q}),
      .out_valid_o(beat_fifo_out_valid),
      .out_ready_i(dbf_ready_i),
      .out_data_o (beat_fifo_out),
      .count_o    (beat_fifo_count)
  );

  assign dbf_valid_o = beat_fifo_out_valid;
  assign dbf_beat_o.data = beat_fifo_out.data;
  assign dbf_beat_o.last = beat_fifo_out.last;
  assign dbf_rec_o = rec_q[dbf_slot_q];

  // The record stays with the slot until its last beat has gone
  assign ec_rec_valid_o = full_q[ec_slot_q] && !rec_sent_q[ec_slot_q] && !ec_done_q[ec_slot_q];
  assign ec_rec_o = rec_q[ec_slot_q];

  // Slot bookkeeping
  logic ec_blk_last_done;
  logic dbf_last_done;
  logic ec_finish;

  assign ec_blk_last_done = ec_blk_valid_o && ec_blk_ready_i && blk_fifo_out.tag.last;
  assign dbf_last_done = dbf_valid_o && dbf_ready_i && beat_fifo_out.last;
  assign ec_finish = full_q[ec_slot_q] && !ec_done_q[ec_slot_q] &&
                     (rec_sent_q[ec_slot_q] || (ec_rec_valid_o && ec_rec_ready_i)) &&
                     (blk_done_q[ec_slot_q] || ec_blk_last_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      rec_sent_q <= '0;
      blk_done_q <= '0;
      ec_done_q <= '0;
      dbf_done_q <= '0;
      rec_q <= '0;
      coded_q <= '0;
      wr_slot_q <= 1'b0;
      ec_slot_q <= 1'b0;
      dbf_slot_q <= 1'b0;
      blk_cursor_q <= '0;
      beat_cursor_q <= '0;
      beat_rd_pending_q <= 1'b0;
      beat_rd_last_q <= 1'b0;
    end else begin
      // Coefficient side
      if (ec_rec_valid_o && ec_rec_ready_i) begin
        rec_sent_q[ec_slot_q] <= 1'b1;
      end
      if (blk_issue) begin
        blk_cursor_q <= blk_next + 5'd1;
      end
      if (ec_blk_last_done) begin
        blk_done_q[ec_slot_q] <= 1'b1;
      end
      if (ec_finish) begin
        ec_done_q[ec_slot_q] <= 1'b1;
        ec_slot_q <= !ec_slot_q;
        blk_cursor_q <= '0;
      end

      // Reconstruction side
      beat_rd_pending_q <= beat_issue;
      if (beat_issue) begin
        beat_cursor_q  <= beat_cursor_q + 5'd1;
        beat_rd_last_q <= (beat_cursor_q == 5'(SrcBeats - 1));
      end
      if (dbf_last_done) begin
        dbf_done_q[dbf_slot_q] <= 1'b1;
        dbf_slot_q <= !dbf_slot_q;
        beat_cursor_q <= '0;
      end

      // A slot is free again once both readers are done with it
      for (int s = 0; s < Slots; s++) begin
        if (full_q[s] && ec_done_q[s] && dbf_done_q[s]) begin
          full_q[s] <= 1'b0;
        end
      end

      // Commit of a finished macroblock
      if (commit_i) begin
        rec_q[wr_slot_q] <= commit_rec_i;
        coded_q[wr_slot_q] <= commit_coded_i;
        full_q[wr_slot_q] <= 1'b1;
        rec_sent_q[wr_slot_q] <= 1'b0;
        blk_done_q[wr_slot_q] <= (commit_coded_i == '0);
        ec_done_q[wr_slot_q] <= 1'b0;
        dbf_done_q[wr_slot_q] <= 1'b0;
        wr_slot_q <= !wr_slot_q;
      end
    end
  end

`ifndef SYNTHESIS
  commit_to_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !full_q[wr_slot_q])
  else $error("kul_rec_out: commit into a full slot");
  ec_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ec_rec_valid_o && !ec_rec_ready_i |=> ec_rec_valid_o && $stable(
      ec_rec_o
  ))
  else $error("kul_rec_out: record changed under backpressure");
  dbf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbf_valid_o && !dbf_ready_i |=> dbf_valid_o && $stable(
      dbf_beat_o
  ) && $stable(
      dbf_rec_o
  ))
  else $error("kul_rec_out: beat changed under backpressure");
  blk_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_fifo_in_valid |-> blk_fifo_in_ready)
  else $error("kul_rec_out: block FIFO overrun");
  beat_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_rd_pending_q |-> beat_fifo_in_ready)
  else $error("kul_rec_out: beat FIFO overrun");
`endif

endmodule
