// Pixel input of the intra-only build. Lines from the AXI4-Stream port go into a line
// buffer of two macroblock-row slots, and each issued macroblock is read back as the 28
// beats of kul_fetch, with the last column and line replicated into the coded size. Rows
// are used in arrival order, so row r is read while row r + 1 is written. Beats 24 to 27
// are always zero, because the upper macroblock is in an earlier slice.
module kul_stream_in
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = IntraCfg,
  parameter type axis_pix_req_t = kul_pkg::axis_pix_req_t,
  parameter type axis_pix_rsp_t = kul_pkg::axis_pix_rsp_t
) (
  input  logic          clk_i,
  // The assertions use the reset only to disable themselves
  /* verilator lint_off SYNCASYNCNET */
  input  logic          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Only the picture size is used
  /* verilator lint_off UNUSEDSIGNAL */
  input  pic_t          pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic          pic_start_i,
  input  logic          stopped_i,
  input  logic          resume_i,
  input  logic          flush_i,
  input  axis_pix_req_t pix_req_i,
  output axis_pix_rsp_t pix_rsp_o,
  input  logic          issue_valid_i,
  output logic          issue_ready_o,
  input  mb_token_t     issue_i,
  output logic          out_valid_o,
  input  logic          out_ready_i,
  output mb_token_t     out_token_o,
  output mb_beat_t      out_beat_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned LumaLines = 16;
  localparam int unsigned ChromaLines = 8;
  localparam int unsigned SlotLines = LumaLines + ChromaLines;
  localparam int unsigned WordsPerLine = Cfg.max_width_mbs;
  localparam int unsigned WordWidth = $clog2(WordsPerLine);
  localparam int unsigned LineWidth = $clog2(NumSlots * SlotLines);
  localparam int unsigned BeatWidth = WordWidth + 2;
  localparam int unsigned RamAddrWidth = LineWidth + WordWidth;
  localparam int unsigned NumLines = NumSlots * SlotLines;
  localparam int unsigned BankWords = 1024;
  localparam int unsigned MbBeats = 28;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic signed [13:0] column_t;
  typedef logic signed [12:0] row_t;

  // The line buffer is split into banks of at most BankWords words, a power of two lines
  // each, or kept whole when it is that small. At 4096 pixels wide that is 12 banks of
  // four lines in 16 macros each.
  function automatic int unsigned lines_per_bank();
    int unsigned lines;
    lines = 16;
    if (NumLines * WordsPerLine <= BankWords) return NumLines;
    for (int i = 0; i < 4; i++) begin
      if (lines * WordsPerLine > BankWords) lines = lines / 2;
    end
    return lines;
  endfunction

  localparam int unsigned LinesPerBank = lines_per_bank();
  localparam int unsigned NumBanks = NumLines / LinesPerBank;
  localparam int unsigned BankDepth = LinesPerBank * WordsPerLine;
  localparam int unsigned BankAddrWidth = (NumBanks > 1) ? $clog2(BankDepth) : RamAddrWidth;
  localparam int unsigned BankWidth = (NumBanks > 1) ? $clog2(NumBanks) : 1;

  typedef enum logic [1:0] {
    InReset,
    InSeek,
    InRun,
    InHold
  } in_mode_e;

  typedef enum logic [1:0] {
    PhaseLuma0,
    PhaseLuma1,
    PhaseChroma
  } phase_e;

  // Slot state
  logic [NumSlots-1:0] full_q;
  logic [NumSlots-1:0] first_q;
  logic [4:0] luma_done_q;
  logic [3:0] chroma_done_q;

  // Writer
  in_mode_e mode_q;
  logic wr_slot_q;
  logic wr_open_q;
  phase_e phase_q;
  logic [BeatWidth:0] beat_q;
  logic [3:0][31:0] word_q;
  logic stop_seen_q;

  logic stop_edge;
  logic drop;
  logic beat_fire;
  logic cut;
  logic line_end;
  logic row_end;
  logic release_writer;
  logic write_en;
  ram_addr_t write_addr;
  beat_t write_data;
  line_t write_line;

  // Reader
  logic rd_slot_q;
  logic free_head;

  assign stop_edge = stopped_i && !stop_seen_q;

  // A stop and an abort while idle both drop every beat taken. After a stop the input is
  // held until RESUME, after an idle abort it seeks the next tuser at once.
  assign drop = stop_edge || flush_i;

  // The port ready comes from flops only. A beat that arrives while the line buffer
  // cannot take it waits in the skid register, which the buffer drains first.
  typedef struct packed {
    logic [AxisPixWidth-1:0] data;
    logic last;
    logic user;
  } pix_beat_t;

  logic skid_valid_q;
  pix_beat_t skid_q;
  logic in_valid;
  logic in_ready;
  pix_beat_t in_beat;

  always_comb begin
    pix_rsp_o = '0;
    pix_rsp_o.tready = !skid_valid_q && ((mode_q == InSeek) || (mode_q == InRun));
  end

  assign in_valid = skid_valid_q || (pix_req_i.tvalid && pix_rsp_o.tready);
  assign in_beat = skid_valid_q ? skid_q : '{
      data: pix_req_i.tdata,
      last: pix_req_i.tlast,
      user: pix_req_i.tuser
    };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else if (drop) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      if (in_ready) skid_valid_q <= 1'b0;
    end else if (pix_req_i.tvalid && pix_rsp_o.tready && !in_ready) begin
      skid_valid_q <= 1'b1;
      skid_q <= in_beat;
    end
  end

  // A tuser beat that finds the row open closes it first and is taken a cycle later
  assign cut = (mode_q == InRun) && in_valid && in_beat.user && wr_open_q;
  always_comb begin
    case (mode_q)
      InSeek:  in_ready = 1'b1;
      InRun:   in_ready = !full_q[wr_slot_q] && !cut;
      default: in_ready = 1'b0;
    endcase
    if (drop || release_writer) in_ready = 1'b0;
  end

  assign beat_fire = in_valid && in_ready && ((mode_q == InRun) || in_beat.user);
  assign line_end  = beat_fire && in_beat.last;
  assign row_end   = line_end && (phase_q == PhaseChroma) && (chroma_done_q == 4'(ChromaLines - 1));

  // Line of the slot that the beat belongs to
  always_comb begin
    logic [5:0] line_in_slot;
    line_in_slot = (phase_q == PhaseChroma) ? 6'(LumaLines) + 6'(chroma_done_q) : 6'(luma_done_q);
    write_line   = line_t'(wr_slot_q ? 6'(SlotLines) + line_in_slot : line_in_slot);
  end

  // Four beats make a word, and a short last word is written at tlast
  assign write_en   = beat_fire && ((beat_q[1:0] == 2'd3) || in_beat.last) && !beat_q[BeatWidth];
  assign write_addr = {write_line, beat_q[BeatWidth-1:2]};
  always_comb begin
    write_data = word_q;
    write_data[32*beat_q[1:0]+:32] = in_beat.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= InReset;
      wr_slot_q <= 1'b0;
      wr_open_q <= 1'b0;
      phase_q <= PhaseLuma0;
      beat_q <= '0;
      word_q <= '0;
      luma_done_q <= '0;
      chroma_done_q <= '0;
      stop_seen_q <= 1'b0;
    end else begin
      stop_seen_q <= stopped_i;
      if (drop) begin
        mode_q <= stop_edge ? InHold : InSeek;
        wr_slot_q <= 1'b0;
        wr_open_q <= 1'b0;
        phase_q <= PhaseLuma0;
        beat_q <= '0;
        luma_done_q <= '0;
        chroma_done_q <= '0;
      end else if (release_writer || cut) begin
        // The row is complete or cut, the next beat opens the other slot
        wr_slot_q <= !wr_slot_q;
        wr_open_q <= 1'b0;
        phase_q <= PhaseLuma0;
        beat_q <= '0;
        luma_done_q <= '0;
        chroma_done_q <= '0;
      end else begin
        if ((mode_q == InReset) || ((mode_q == InHold) && resume_i && !stopped_i)) begin
          mode_q <= InSeek;
        end
        if (beat_fire) begin
          mode_q <= InRun;
          word_q[beat_q[1:0]] <= in_beat.data;
          if (in_beat.user) begin
            // A picture starts at its first line whatever came before
            phase_q <= PhaseLuma0;
            luma_done_q <= '0;
            chroma_done_q <= '0;
          end
          if (row_end) begin
            wr_slot_q <= !wr_slot_q;
            wr_open_q <= 1'b0;
            phase_q <= PhaseLuma0;
            beat_q <= '0;
            luma_done_q <= '0;
            chroma_done_q <= '0;
          end else if (line_end) begin
            wr_open_q <= 1'b1;
            beat_q <= '0;
            case (phase_q)
              PhaseLuma0: phase_q <= PhaseLuma1;
              PhaseLuma1: phase_q <= PhaseChroma;
              default: phase_q <= PhaseLuma0;
            endcase
            if (phase_q == PhaseChroma) begin
              chroma_done_q <= chroma_done_q + 4'd1;
            end else begin
              luma_done_q <= luma_done_q + 5'd1;
            end
          end else begin
            wr_open_q <= 1'b1;
            if (!beat_q[BeatWidth]) beat_q <= beat_q + 1'b1;
          end
        end
      end
    end
  end

  // Slot flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      first_q <= '0;
      rd_slot_q <= 1'b0;
    end else if (drop) begin
      full_q <= '0;
      first_q <= '0;
      rd_slot_q <= 1'b0;
    end else begin
      if (free_head) begin
        full_q[rd_slot_q] <= 1'b0;
        first_q[rd_slot_q] <= 1'b0;
        rd_slot_q <= !rd_slot_q;
      end
      if ((row_end || cut) && !release_writer) begin
        full_q[wr_slot_q] <= 1'b1;
      end
      if (beat_fire && !wr_open_q && !release_writer) begin
        first_q[wr_slot_q] <= in_beat.user;
      end
    end
  end

  // Issued tokens
  logic token_valid;
  logic token_take;
  mb_token_t token;

  kul_fifo #(
    .data_t(mb_token_t),
    .Depth (2)
  ) u_token_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (pic_start_i),
    .in_valid_i (issue_valid_i),
    .in_ready_o (issue_ready_o),
    .in_data_i  (issue_i),
    .out_valid_o(token_valid),
    .out_ready_i(token_take),
    .out_data_o (token),
    .count_o    ()
  );

  // Head row against the token
  logic head_open;
  logic head_written;
  logic head_ready;
  logic head_stale;
  logic head_ahead;
  logic [12:0] rows_left;
  logic [11:0] chroma_rows_left;
  logic row_last_mb;
  logic start;
  logic busy_q;

  assign head_open = (rd_slot_q == wr_slot_q) && wr_open_q && (mode_q == InRun);
  assign head_written = full_q[rd_slot_q] || head_open;
  assign rows_left = 13'(pic_i.cmd.seq.height) - {1'b0, token.y, 4'd0};
  assign chroma_rows_left = 12'(pic_i.cmd.seq.height[11:1]) - {1'b0, token.y, 3'd0};

  // The last row of a picture is complete once the lines of the picture are in
  assign head_ready = full_q[rd_slot_q] || (head_open && (rows_left <= 13'(LumaLines)) &&
      ({8'd0, luma_done_q} >= rows_left) && ({8'd0, chroma_done_q} >= chroma_rows_left));

  // A row left over from a longer picture goes, and a picture that was cut short reads
  // its missing rows from nothing rather than from the next picture
  assign head_stale = (token.y == '0) && full_q[rd_slot_q] && !first_q[rd_slot_q];
  assign head_ahead = (token.y != '0) && head_written && first_q[rd_slot_q];
  assign row_last_mb = ({1'b0, token.x} + 9'd1 == pic_i.width_mbs) || token.last;

  assign start = token_valid && !busy_q && !pic_start_i && !head_stale &&
      (stopped_i || head_ahead || head_ready);
  assign token_take = start;

  // Reader
  logic [4:0] step_q;
  mb_token_t token_q;
  logic consume_q;
  logic rd_line_slot_q;
  logic step_fire;
  logic rd_en;
  logic [4:0] step_next;
  logic read_load;
  ram_addr_t read_next;
  beat_t rd_data;
  logic stage_valid_q;
  logic stage_read_q;
  logic stage_last_q;
  logic [CountWidth-1:0] out_count;
  logic room;
  column_t last_column;
  row_t last_pair;
  row_t last_row;
  row_t last_chroma_row;
  logic [3:0] luma_line;
  logic [2:0] chroma_line;
  logic [5:0] slot_line;

  assign last_column = column_t'(pic_i.cmd.seq.width) - column_t'({token_q.x, 4'd0}) - 14'sd1;
  assign last_pair = row_t'(pic_i.cmd.seq.width[12:1]) - row_t'({token_q.x, 3'd0}) - 13'sd1;
  assign last_row = row_t'(pic_i.cmd.seq.height) - row_t'({token_q.y, 4'd0}) - 13'sd1;
  assign last_chroma_row = row_t'(pic_i.cmd.seq.height[11:1]) - row_t'({token_q.y, 3'd0}) - 13'sd1;

  // Line of the next step. Lines past the picture read its last line.
  assign step_next = step_q + 5'd1;
  always_comb begin
    luma_line   = step_next[3:0];
    chroma_line = step_next[2:0];
    if (last_row < $signed({9'd0, step_next[3:0]})) luma_line = last_row[3:0];
    if (last_chroma_row < $signed({10'd0, step_next[2:0]})) chroma_line = last_chroma_row[2:0];
    slot_line = (step_next < 5'd16) ? {2'b00, luma_line} : 6'(LumaLines) + {3'd0, chroma_line};
    if (rd_line_slot_q) slot_line = slot_line + 6'(SlotLines);
  end

  assign room = (32'(out_count) + 32'(stage_valid_q) + 1) < OutDepth;
  assign step_fire = busy_q && room;
  assign rd_en = step_fire && (step_q < 5'(SlotLines));

  // The read address is registered, loaded with the address of the step that comes next.
  // Step 0 reads luma line 0, which lies inside the picture in every row, so the start
  // needs no line limit.
  assign read_load = start || (step_fire && !pic_start_i);
  assign read_next = start ? {line_t'(rd_slot_q ? 6'(SlotLines) : 6'd0), word_t'(token.x)} :
      {line_t'(slot_line), word_t'(token_q.x)};
  assign free_head = (step_fire && consume_q && (step_q == 5'(SlotLines - 1))) ||
      (token_valid && !busy_q && !pic_start_i && head_stale);

  // The writer follows when the head it was filling leaves
  assign release_writer = free_head && (rd_slot_q == wr_slot_q) && !full_q[rd_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      token_q <= '0;
      consume_q <= 1'b0;
      rd_line_slot_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_read_q <= 1'b0;
      stage_last_q <= 1'b0;
    end else if (pic_start_i) begin
      busy_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= step_fire;
      stage_read_q  <= rd_en;
      stage_last_q  <= (step_q == 5'(MbBeats - 1));
      if (start) begin
        busy_q <= 1'b1;
        step_q <= '0;
        token_q <= token;
        rd_line_slot_q <= rd_slot_q;
        consume_q <= !stopped_i && !head_ahead && row_last_mb;
      end else if (step_fire) begin
        step_q <= step_q + 5'd1;
        if (step_q == 5'(MbBeats - 1)) busy_q <= 1'b0;
      end
    end
  end

  // Line buffer banks
  beat_t bank_data[NumBanks];
  logic [BankWidth-1:0] read_bank_q;

  // Every bank registers its own copy of the read address and of the write, so that a net
  // drives one bank's macros. Yosys would merge the equal copies into one flop without
  // keep. Writes land a cycle after their beat, and a line is read two cycles after its
  // last beat at the earliest (the full flag or line count, then the start), so every read
  // still finds its line written.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    ram_addr_t read_addr_q;
    logic [BankAddrWidth-1:0] write_addr_q;
    beat_t write_data_q;
    logic write_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_addr_q <= '0;
        write_addr_q <= '0;
        write_data_q <= '0;
        write_q <= 1'b0;
      end else begin
        if (read_load) read_addr_q <= read_next;
        write_q <= write_en && !release_writer && ((32'(write_addr) >> BankAddrWidth) == b);
        write_addr_q <= write_addr[BankAddrWidth-1:0];
        write_data_q <= write_data;
      end
    end

    kul_ram_1r1w #(
      .Depth(BankDepth),
      .Width(AxiDataWidth)
    ) u_lines (
      .clk_i  (clk_i),
      .we_i   (write_q),
      .waddr_i(write_addr_q),
      .wdata_i(write_data_q),
      .re_i   (rd_en && ((32'(read_addr_q) >> BankAddrWidth) == b)),
      .raddr_i(read_addr_q[BankAddrWidth-1:0]),
      .rdata_o(bank_data[b])
    );
  end

  // The banks hold their output between reads, so the bank select does too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else if (rd_en) begin
      read_bank_q <= BankWidth'(32'(g_bank[0].read_addr_q) >> BankAddrWidth);
    end
  end

  assign rd_data = bank_data[read_bank_q];

  // Replication of the last column. Each byte lane of the staged beat takes its source byte
  // from a register set in the read cycle, because the column limit depends only on the
  // macroblock, and deriving it after the RAM put a fanout of about 200 on the read path.
  function automatic logic [15:0][3:0] lane_sources(input logic chroma,
                                                    input logic signed [13:0] last_luma,
                                                    input logic signed [12:0] last_chroma);
    logic [15:0][3:0] sources;
    for (int i = 0; i < 16; i++) begin
      int column;
      int pair;
      column = i;
      if (int'(last_luma) < column) column = int'(last_luma[3:0]);
      pair = i / 2;
      if (int'(last_chroma) < pair) pair = int'(last_chroma[2:0]);
      sources[i] = chroma ? 4'(2 * pair + i % 2) : 4'(column);
    end
    return sources;
  endfunction

  logic [15:0][3:0] lane_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_source_q <= '0;
    end else begin
      lane_source_q <= lane_sources(step_q >= 5'(LumaLines), last_column, last_pair);
    end
  end

  typedef struct packed {
    mb_token_t token;
    mb_beat_t  beat;
  } out_entry_t;

  out_entry_t push_entry;
  logic push_ready;

  always_comb begin
    push_entry.token = token_q;
    push_entry.beat.last = stage_last_q;
    for (int i = 0; i < 16; i++) begin
      push_entry.beat.data[8*i+:8] = stage_read_q ? rd_data[8*lane_source_q[i]+:8] : 8'd0;
    end
  end

  kul_fifo #(
    .data_t(out_entry_t),
    .Depth (OutDepth)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (pic_start_i),
    .in_valid_i (stage_valid_q),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o ({out_token_o, out_beat_o}),
    .count_o    (out_count)
  );

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> push_ready)
    else $error("kul_stream_in: beat pushed into a full queue");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !pic_start_i |=> pic_start_i || (out_valid_o &&
      $stable(out_beat_o) && $stable(out_token_o)))
    else $error("kul_stream_in: output changed under backpressure");
  no_write_into_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire |-> !full_q[wr_slot_q])
    else $error("kul_stream_in: beat written into a full slot");
  ready_only_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode_q == InRun) && in_valid && !in_ready |->
      full_q[wr_slot_q] || cut || drop || release_writer)
    else $error("kul_stream_in: input stalled with a free slot");
  flush_while_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |-> !stopped_i && !busy_q && !token_valid && !out_valid_o && !stage_valid_q)
    else $error("kul_stream_in: input flushed while a picture is read");
  flush_seeks : assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |=> (mode_q == InSeek) && (full_q == '0) && !wr_open_q && !skid_valid_q)
    else $error("kul_stream_in: beats kept after a flush");
  skid_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_valid_q |-> !pix_rsp_o.tready)
    else $error("kul_stream_in: port ready while a beat waits");
  width_supported : assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid |-> (32'(pic_i.width_mbs) <= Cfg.max_width_mbs))
    else $error("kul_stream_in: picture wider than the configuration");
  for (genvar b = 1; b < NumBanks; b++) begin : g_copies
    copies_agree : assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_bank[b].read_addr_q == g_bank[0].read_addr_q &&
        g_bank[b].write_addr_q == g_bank[0].write_addr_q &&
        g_bank[b].write_data_q == g_bank[0].write_data_q)
      else $error("kul_stream_in: address copy %0d differs from copy 0", b);
  end
`endif
// verilog_format: on

endmodule
