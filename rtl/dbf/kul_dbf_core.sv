// Deblocking engine for one committed macroblock at a time. Rows go through the four-edge
// filter chain (kul_dbf_chain) for the vertical edges, then the columns of the same working
// array go through it for the horizontal edges. Finished rows are then sent to the write-back
// queue, the line store and the left buffer, which holds the previous macroblock until its
// right columns are final.
module kul_dbf_core
  import kul_pkg::*;
  import kul_dbf_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  localparam int unsigned SlotAddrWidth = $clog2(DbfSlots * SlotBeats),
  localparam int unsigned SlotWidth = $clog2(DbfSlots)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Only the picture size, the filter controls and the reconstruction base are used
  // verilator lint_off UNUSEDSIGNAL
  input  pic_t                          pic_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                          start_valid_i,
  output logic                          start_ready_o,
  input  dbf_info_t                     start_info_i,
  input  logic      [    SlotWidth-1:0] start_slot_i,
  output logic                          slot_re_o,
  output logic      [SlotAddrWidth-1:0] slot_raddr_o,
  input  beat_t                         slot_rdata_i,
  input  logic                          wb_space_i,
  output logic                          wb_cmd_valid_o,
  output dma_cmd_t                      wb_cmd_o,
  output logic                          wb_beat_valid_o,
  output beat_t                         wb_beat_o,
  output logic                          done_o,
  output mb_addr_t                      done_addr_o
);

  localparam int unsigned MaxWidth = Cfg.max_width_mbs;
  localparam int unsigned ColWidth = $clog2(MaxWidth);
  localparam int unsigned TileWidth = 17;

  typedef enum logic [2:0] {
    StIdle,
    StPrep,
    StVert,
    StHorz,
    StOut,
    StDrain
  } state_e;

  typedef logic [15:0][7:0] row_t;

  typedef struct packed {
    logic valid;
    logic from_ram;
    logic to_wb;
    logic cmd_valid;
    dma_cmd_t cmd;
    logic left_we;
    logic [5:0] left_addr;
    logic luma_line_we;
    logic chroma_line_we;
    logic [1:0] line_row;
    mb_x_t line_col;
  } move_t;

  state_e state_q;
  logic [5:0] count_q;
  dbf_info_t cur_q;
  dbf_info_t left_q;
  logic [SlotWidth-1:0] slot_q;
  logic half_q;

  logic [LumaLines-1:0][15:0][7:0] luma_q;
  logic [1:0][ChromaLines-1:0][7:0][7:0] chroma_q;

  logic [3:0][3:0][2:0] bs_vert_q;
  logic [3:0][3:0][2:0] bs_horz_q;
  dbf_index_t [2:0] luma_index_q;
  dbf_index_t [2:0] chroma_index_q;
  dbf_thr_t [2:0] luma_thr_q;
  dbf_thr_t [2:0] chroma_thr_q;

  logic [TileWidth-1:0] tile_q;
  logic [TileWidth-1:0] tile_left_q;
  logic [TileWidth-1:0] tile_above_q;
  addr_t chroma_base_q;
  addr_t luma_cur_q;
  addr_t luma_left_q;
  addr_t luma_above_q;
  addr_t chroma_cur_q;
  addr_t chroma_left_q;
  addr_t chroma_above_q;

  logic left_avail;
  logic up_avail;
  logic last_col;
  logic last_row;
  logic [7:0] luma_len;
  logic [7:0] chroma_len;

  // Line stores and the left buffer
  logic line_rec_re;
  logic line_rec_we;
  dbf_above_t line_rec_rdata;
  logic luma_line_re;
  logic [ColWidth+1:0] luma_line_raddr;
  beat_t luma_line_rdata;
  logic luma_line_we;
  logic [ColWidth+1:0] luma_line_waddr;
  logic chroma_line_re;
  logic [ColWidth:0] chroma_line_raddr;
  beat_t chroma_line_rdata;
  logic chroma_line_we;
  logic [ColWidth:0] chroma_line_waddr;
  logic left_re;
  logic [5:0] left_raddr;
  beat_t left_rdata;
  logic left_we;
  logic [5:0] left_waddr;
  beat_t left_wdata;

  // Filter chain
  dbf_luma_vec_t luma_in;
  dbf_tag_t luma_in_tag;
  dbf_luma_vec_t luma_out;
  dbf_tag_t luma_out_tag;
  dbf_chroma_vec_t [1:0] chroma_in;
  dbf_tag_t chroma_in_tag;
  dbf_chroma_vec_t [1:0] chroma_out;
  dbf_tag_t chroma_out_tag;

  logic read_valid_q;
  logic [4:0] read_index_q;

  // Move pipeline of the output phase
  move_t move;
  move_t move_q;
  beat_t move_data_q;
  beat_t move_row;
  beat_t move_data;

  logic [3:0][3:0][2:0] bs_vert;
  logic [3:0][3:0][2:0] bs_horz;
  dbf_index_t [2:0] luma_index;
  dbf_index_t [2:0] chroma_index;

  function automatic beat_t chroma_row_beat(input logic [7:0][7:0] cb, input logic [7:0][7:0] cr);
    beat_t beat;
    for (int i = 0; i < 8; i++) begin
      beat[16*i+:8]   = cb[i];
      beat[16*i+8+:8] = cr[i];
    end
    return beat;
  endfunction

  assign left_avail = (cur_q.x != '0);
  assign up_avail = (cur_q.y != '0);
  assign last_col = ({1'b0, cur_q.x} + 9'd1 == pic_i.width_mbs);
  assign last_row = ({1'b0, cur_q.y} + 9'd1 == pic_i.height_mbs);
  assign luma_len = last_row ? 8'd15 : 8'd12;
  assign chroma_len = last_row ? 8'd7 : 8'd6;
  assign start_ready_o = (state_q == StIdle) && wb_space_i;

  // Storage
  kul_ram_1r1w #(
    .Depth(MaxWidth),
    .Width($bits(dbf_above_t))
  ) u_line_rec (
    .clk_i  (clk_i),
    .we_i   (line_rec_we),
    .waddr_i(ColWidth'(cur_q.x)),
    .wdata_i(above_from_info(cur_q)),
    .re_i   (line_rec_re),
    .raddr_i(ColWidth'(cur_q.x)),
    .rdata_o(line_rec_rdata)
  );

  kul_ram_1r1w #(
    .Depth(4 * MaxWidth),
    .Width(AxiDataWidth)
  ) u_luma_line (
    .clk_i  (clk_i),
    .we_i   (luma_line_we),
    .waddr_i(luma_line_waddr),
    .wdata_i(move_data),
    .re_i   (luma_line_re),
    .raddr_i(luma_line_raddr),
    .rdata_o(luma_line_rdata)
  );

  kul_ram_1r1w #(
    .Depth(2 * MaxWidth),
    .Width(AxiDataWidth)
  ) u_chroma_line (
    .clk_i  (clk_i),
    .we_i   (chroma_line_we),
    .waddr_i(chroma_line_waddr),
    .wdata_i(move_data),
    .re_i   (chroma_line_re),
    .raddr_i(chroma_line_raddr),
    .rdata_o(chroma_line_rdata)
  );

  kul_ram_1r1w #(
    .Depth(2 * SlotBeats),
    .Width(AxiDataWidth)
  ) u_left (
    .clk_i  (clk_i),
    .we_i   (left_we),
    .waddr_i(left_waddr),
    .wdata_i(left_wdata),
    .re_i   (left_re),
    .raddr_i(left_raddr),
    .rdata_o(left_rdata)
  );

  // Edge strengths and thresholds
  kul_dbf_params u_params (
    .cur_i              (cur_q),
    .left_i             (left_q),
    .above_i            (line_rec_rdata),
    .left_avail_i       (left_avail),
    .up_avail_i         (up_avail),
    .disable_i          (pic_i.cmd.seq.deblock_disable),
    .alpha_offset_div2_i(pic_i.cmd.seq.alpha_offset_div2),
    .beta_offset_div2_i (pic_i.cmd.seq.beta_offset_div2),
    .chroma_qp_offset_i (pic_i.cmd.seq.chroma_qp_offset),
    .bs_vert_o          (bs_vert),
    .bs_horz_o          (bs_horz),
    .luma_index_o       (luma_index),
    .chroma_index_o     (chroma_index)
  );

  // Reads of the preparation and vertical phases
  always_comb begin
    line_rec_re = 1'b0;
    luma_line_re = 1'b0;
    luma_line_raddr = {ColWidth'(cur_q.x), count_q[1:0]};
    chroma_line_re = 1'b0;
    chroma_line_raddr = {ColWidth'(cur_q.x), count_q[0]};
    slot_re_o = 1'b0;
    slot_raddr_o = {slot_q, count_q[4:0]};
    left_re = 1'b0;
    left_raddr = {half_q, count_q[4:0]};
    if (state_q == StPrep) begin
      line_rec_re = (count_q == 6'd0);
      luma_line_re = (count_q < 6'd4);
      chroma_line_re = (count_q < 6'd2);
    end else if (state_q == StVert) begin
      slot_re_o = (count_q < 6'(MbBeats));
      left_re   = (count_q < 6'(MbBeats));
    end else if (state_q == StOut) begin
      left_re = move.from_ram;
      left_raddr = move.left_addr;
    end
  end

  // Chain inputs
  always_comb begin
    row_t slot_row;
    row_t left_row;
    slot_row = slot_rdata_i;
    left_row = left_rdata;
    luma_in = '0;
    luma_in_tag = '0;
    chroma_in = '0;
    chroma_in_tag = '0;
    if (state_q == StVert && read_valid_q) begin
      if (read_index_q < 5'd16) begin
        luma_in = {slot_row, left_row[15:12]};
        luma_in_tag.valid = 1'b1;
        luma_in_tag.index = read_index_q[3:0];
        luma_in_tag.keep = left_row[11:0];
      end else begin
        for (int i = 0; i < 8; i++) begin
          chroma_in[0][2+i] = slot_row[2*i];
          chroma_in[1][2+i] = slot_row[2*i+1];
        end
        chroma_in[0][0] = left_row[12];
        chroma_in[1][0] = left_row[13];
        chroma_in[0][1] = left_row[14];
        chroma_in[1][1] = left_row[15];
        chroma_in_tag.valid = 1'b1;
        chroma_in_tag.index = {1'b0, read_index_q[2:0]};
        chroma_in_tag.keep = left_row[11:0];
      end
    end else if (state_q == StHorz) begin
      if (count_q < 6'd16) begin
        for (int r = 0; r < LumaLines; r++) begin
          luma_in[r] = luma_q[r][count_q[3:0]];
        end
        luma_in_tag.valid = 1'b1;
        luma_in_tag.horz  = 1'b1;
        luma_in_tag.index = count_q[3:0];
      end
      if (count_q < 6'd8) begin
        for (int c = 0; c < 2; c++) begin
          for (int r = 0; r < ChromaLines; r++) begin
            chroma_in[c][r] = chroma_q[c][r][count_q[2:0]];
          end
        end
        chroma_in_tag.valid = 1'b1;
        chroma_in_tag.horz  = 1'b1;
        chroma_in_tag.index = {1'b0, count_q[2:0]};
      end
    end
  end

  // Edge filters, four cycles deep
  kul_dbf_chain u_chain (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .luma_i      (luma_in),
    .luma_tag_i  (luma_in_tag),
    .chroma_i    (chroma_in),
    .chroma_tag_i(chroma_in_tag),
    .bs_vert_i   (bs_vert_q),
    .bs_horz_i   (bs_horz_q),
    .luma_thr_i  (luma_thr_q),
    .chroma_thr_i(chroma_thr_q),
    .luma_o      (luma_out),
    .luma_tag_o  (luma_out_tag),
    .chroma_o    (chroma_out),
    .chroma_tag_o(chroma_out_tag)
  );

  // Output phase moves: upper tile, left tile, then the current macroblock
  always_comb begin
    logic [4:0] beat;
    move = '0;
    beat = '0;
    if (state_q == StOut) begin
      move.valid = 1'b1;
      if (count_q < 6'd4) begin
        move.to_wb = 1'b1;
        if (count_q == 6'd0) begin
          move.cmd_valid = 1'b1;
          move.cmd = '{addr: luma_above_q + addr_t'(13 * 16), len: 8'd2};
        end else if (count_q == 6'd3) begin
          move.cmd_valid = 1'b1;
          move.cmd = '{addr: chroma_above_q + addr_t'(7 * 16), len: 8'd0};
        end
      end else if (count_q < 6'd28) begin
        beat = 5'(count_q - 6'd4);
        move.from_ram = 1'b1;
        move.left_addr = {half_q, beat};
        move.to_wb = ({3'd0, beat} <= luma_len) ||
            ((beat >= 5'd16) && ({3'd0, beat - 5'd16} <= chroma_len));
        move.cmd_valid = (beat == 5'd0) || (beat == 5'd16);
        if (beat == 5'd0) begin
          move.cmd = '{addr: luma_left_q, len: luma_len};
        end else begin
          move.cmd = '{addr: chroma_left_q, len: chroma_len};
        end
        move.luma_line_we = (beat >= 5'd12) && (beat < 5'd16);
        move.chroma_line_we = (beat >= 5'd22);
        move.line_row = (beat >= 5'd22) ? 2'(beat - 5'd22) : 2'(beat - 5'd12);
        move.line_col = cur_q.x - mb_x_t'(1);
      end else begin
        beat = 5'(count_q - 6'd28);
        move.left_we = 1'b1;
        move.left_addr = {!half_q, beat};
        move.to_wb = last_col && (({3'd0, beat} <= luma_len) ||
            ((beat >= 5'd16) && ({3'd0, beat - 5'd16} <= chroma_len)));
        move.cmd_valid = last_col && ((beat == 5'd0) || (beat == 5'd16));
        if (beat == 5'd0) begin
          move.cmd = '{addr: luma_cur_q, len: luma_len};
        end else begin
          move.cmd = '{addr: chroma_cur_q, len: chroma_len};
        end
        move.luma_line_we = last_col && (beat >= 5'd12) && (beat < 5'd16);
        move.chroma_line_we = last_col && (beat >= 5'd22);
        move.line_row = (beat >= 5'd22) ? 2'(beat - 5'd22) : 2'(beat - 5'd12);
        move.line_col = cur_q.x;
      end
    end
  end

  // Row of the working array that a move takes
  always_comb begin
    move_row = '0;
    if (count_q < 6'd3) begin
      move_row = luma_q[count_q[1:0]+2'd1];
    end else if (count_q == 6'd3) begin
      move_row = chroma_row_beat(chroma_q[0][1], chroma_q[1][1]);
    end else if (count_q >= 6'd28 && count_q < 6'd44) begin
      move_row = luma_q[5'(count_q-6'd24)];
    end else if (count_q >= 6'd44) begin
      move_row = chroma_row_beat(chroma_q[0][4'(count_q-6'd42)], chroma_q[1][4'(count_q-6'd42)]);
    end
  end

  assign move_data = move_q.from_ram ? left_rdata : move_data_q;

  // Dispatch of the move issued in the previous cycle
  assign wb_cmd_valid_o = move_q.valid && move_q.cmd_valid;
  assign wb_cmd_o = move_q.cmd;
  assign wb_beat_valid_o = move_q.valid && move_q.to_wb;
  assign wb_beat_o = move_data;
  assign luma_line_we = move_q.valid && move_q.luma_line_we;
  assign luma_line_waddr = {ColWidth'(move_q.line_col), move_q.line_row};
  assign chroma_line_we = move_q.valid && move_q.chroma_line_we;
  assign chroma_line_waddr = {ColWidth'(move_q.line_col), move_q.line_row[0]};
  assign line_rec_we = (state_q == StOut) && (count_q == 6'd28);

  // Left buffer writes: filtered left columns in the vertical phase, the new macroblock later
  always_comb begin
    row_t row;
    left_we = 1'b0;
    left_waddr = '0;
    left_wdata = '0;
    row = '0;
    if (luma_out_tag.valid && !luma_out_tag.horz) begin
      row[11:0] = luma_out_tag.keep;
      row[15:12] = luma_out[3:0];
      left_we = 1'b1;
      left_waddr = {half_q, 1'b0, luma_out_tag.index};
      left_wdata = row;
    end else if (chroma_out_tag.valid && !chroma_out_tag.horz) begin
      row[11:0] = chroma_out_tag.keep;
      row[12] = chroma_out[0][0];
      row[13] = chroma_out[1][0];
      row[14] = chroma_out[0][1];
      row[15] = chroma_out[1][1];
      left_we = 1'b1;
      left_waddr = {half_q, 2'b10, chroma_out_tag.index[2:0]};
      left_wdata = row;
    end else if (move_q.valid && move_q.left_we) begin
      left_we = 1'b1;
      left_waddr = move_q.left_addr;
      left_wdata = move_data;
    end
  end

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
      cur_q <= '0;
      left_q <= '0;
      slot_q <= '0;
      half_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      move_q <= '0;
    end else begin
      read_valid_q <= (state_q == StVert) && (count_q < 6'(MbBeats));
      read_index_q <= count_q[4:0];
      move_q <= move;
      case (state_q)
        StIdle: begin
          if (start_valid_i && start_ready_o) begin
            state_q <= StPrep;
            count_q <= '0;
            cur_q   <= start_info_i;
            slot_q  <= start_slot_i;
          end
        end
        StPrep: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'd4) begin
            state_q <= StVert;
            count_q <= '0;
          end
        end
        StVert: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'(MbBeats + 4)) begin
            state_q <= StHorz;
            count_q <= '0;
          end
        end
        StHorz: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'd19) begin
            state_q <= StOut;
            count_q <= up_avail ? 6'd0 : left_avail ? 6'd4 : 6'd28;
          end
        end
        StOut: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'd3 && !left_avail) begin
            count_q <= 6'd28;
          end else if (count_q == 6'd51) begin
            state_q <= StDrain;
          end
        end
        StDrain: begin
          state_q <= StIdle;
          left_q  <= cur_q;
          half_q  <= !half_q;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign done_o = (state_q == StDrain);
  assign done_addr_o = cur_q.addr;

  // Working array
  always_ff @(posedge clk_i) begin
    if (state_q == StPrep) begin
      if (count_q >= 6'd1 && count_q <= 6'd4) begin
        luma_q[2'(count_q-6'd1)] <= luma_line_rdata;
      end
      if (count_q >= 6'd1 && count_q <= 6'd2) begin
        for (int i = 0; i < 8; i++) begin
          chroma_q[0][count_q[1]][i] <= chroma_line_rdata[16*i+:8];
          chroma_q[1][count_q[1]][i] <= chroma_line_rdata[16*i+8+:8];
        end
      end
    end
    if (luma_out_tag.valid) begin
      if (luma_out_tag.horz) begin
        for (int r = 0; r < LumaLines; r++) begin
          luma_q[r][luma_out_tag.index] <= luma_out[r];
        end
      end else begin
        luma_q[5'd4+5'(luma_out_tag.index)] <= luma_out[19:4];
      end
    end
    if (chroma_out_tag.valid) begin
      for (int c = 0; c < 2; c++) begin
        if (chroma_out_tag.horz) begin
          for (int r = 0; r < ChromaLines; r++) begin
            chroma_q[c][r][chroma_out_tag.index[2:0]] <= chroma_out[c][r];
          end
        end else begin
          chroma_q[c][4'd2+4'(chroma_out_tag.index[2:0])] <= chroma_out[c][9:2];
        end
      end
    end
  end

  // Thresholds and tile addresses, computed over the preparation cycles
  always_ff @(posedge clk_i) begin
    move_data_q <= move_row;
    if (state_q == StPrep) begin
      case (count_q)
        6'd0: begin
          tile_q <= TileWidth'(cur_q.x) * TileWidth'(pic_i.height_mbs) + TileWidth'(cur_q.y);
        end
        6'd1: begin
          bs_vert_q <= bs_vert;
          bs_horz_q <= bs_horz;
          luma_index_q <= luma_index;
          chroma_index_q <= chroma_index;
          tile_left_q <= tile_q - TileWidth'(pic_i.height_mbs);
          tile_above_q <= tile_q - TileWidth'(1);
          chroma_base_q <= pic_i.cmd.frame.recon_base + (addr_t'(pic_i.num_mbs) << 8);
        end
        6'd2: begin
          for (int i = 0; i < 3; i++) begin
            luma_thr_q[i]   <= thr_from_index(luma_index_q[i]);
            chroma_thr_q[i] <= thr_from_index(chroma_index_q[i]);
          end
          luma_cur_q <= pic_i.cmd.frame.recon_base + (addr_t'(tile_q) << 8);
          luma_left_q <= pic_i.cmd.frame.recon_base + (addr_t'(tile_left_q) << 8);
          luma_above_q <= pic_i.cmd.frame.recon_base + (addr_t'(tile_above_q) << 8);
          chroma_cur_q <= chroma_base_q + (addr_t'(tile_q) << 7);
          chroma_left_q <= chroma_base_q + (addr_t'(tile_left_q) << 7);
          chroma_above_q <= chroma_base_q + (addr_t'(tile_above_q) << 7);
        end
        default: ;
      endcase
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  one_chain_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(luma_out_tag.valid && !luma_out_tag.horz && chroma_out_tag.valid &&
        !chroma_out_tag.horz))
    else $error("kul_dbf_core: luma and chroma rows leave the chain together");
  no_left_write_clash : assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_q.valid && move_q.left_we |-> !luma_out_tag.valid && !chroma_out_tag.valid)
    else $error("kul_dbf_core: left buffer write clash");
  start_in_picture : assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid_i && start_ready_o |->
      ({1'b0, start_info_i.x} < pic_i.width_mbs) &&
      ({1'b0, start_info_i.y} < pic_i.height_mbs))
    else $error("kul_dbf_core: macroblock outside the picture");
`endif
// verilog_format: on

endmodule
