// Source read commands for one group of four macroblocks in one macroblock row: the
// row above (with one beat either side for the corner pixels), then the 64-byte pieces
// of every luma and chroma row that lies inside the picture.
module kul_fetch_req
  import kul_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the source geometry and bases are used
  input  pic_t           pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic           start_i,
  input  logic           buffer_i,
  input  mb_y_t          group_y_i,
  input  logic     [5:0] group_piece_i,
  input  logic           abort_i,
  output logic           busy_o,
  output logic           done_o,
  output logic           done_buffer_o,
  output logic           cmd_valid_o,
  input  logic           cmd_ready_i,
  output dma_cmd_t       cmd_o,
  output logic           cmd_buffer_o,
  output logic     [6:0] cmd_slot_o,
  output logic           cmd_discard_o
);

  // Buffer slots of one group
  localparam logic [6:0] SlotChroma = 7'd64;
  localparam logic [6:0] SlotLumaAbove = 7'd96;
  localparam logic [6:0] SlotChromaAbove = 7'd102;
  localparam int unsigned PieceBytes = 64;

  typedef enum logic [2:0] {
    ReqIdle,
    ReqMultiply,
    ReqRowBase,
    ReqAboveBase,
    ReqLumaAbove,
    ReqChromaAbove,
    ReqLumaRows,
    ReqChromaRows
  } req_state_e;

  req_state_e state_q;
  logic buffer_q;
  mb_y_t y_q;
  logic [5:0] piece_q;
  logic [23:0] luma_offset_q;
  logic [23:0] chroma_offset_q;
  addr_t luma_addr_q;
  addr_t chroma_addr_q;
  logic [4:0] row_q;
  logic [4:0] luma_rows_q;
  logic [3:0] chroma_rows_q;
  logic first_piece;
  logic right_beat;
  logic abort_q;
  logic fire;
  logic [12:0] rows_left;
  logic [11:0] chroma_rows_left;
  addr_t piece_offset;

  assign first_piece = (piece_q == '0);
  assign right_beat = ({piece_q, 6'd0} + 12'd64) < 12'(pic_i.cmd.seq.width);
  assign fire = cmd_valid_o && cmd_ready_i;
  assign piece_offset = addr_t'({piece_q, 6'd0});

  // Rows of this macroblock row inside the picture
  assign rows_left = 13'(pic_i.cmd.seq.height) - 13'({y_q, 4'd0});
  assign chroma_rows_left = 12'(pic_i.cmd.seq.height[11:1]) - 12'({y_q, 3'd0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ReqIdle;
      buffer_q <= 1'b0;
      y_q <= '0;
      piece_q <= '0;
      luma_offset_q <= '0;
      chroma_offset_q <= '0;
      luma_addr_q <= '0;
      chroma_addr_q <= '0;
      row_q <= '0;
      luma_rows_q <= '0;
      chroma_rows_q <= '0;
      abort_q <= 1'b0;
    end else begin
      // An abort lets a presented command finish its handshake
      if (abort_i && cmd_valid_o && !fire) begin
        abort_q <= 1'b1;
      end else if (fire) begin
        abort_q <= 1'b0;
      end

      case (state_q)
        ReqIdle: begin
          if (start_i) begin
            state_q <= ReqMultiply;
            buffer_q <= buffer_i;
            y_q <= group_y_i;
            piece_q <= group_piece_i;
          end
        end
        ReqMultiply: begin
          luma_offset_q <= 24'(y_q) * 24'(pic_i.cmd.seq.src_pitch_luma);
          chroma_offset_q <= 24'(y_q) * 24'(pic_i.cmd.seq.src_pitch_chroma);
          luma_rows_q <= (rows_left > 13'd16) ? 5'd16 : 5'(rows_left);
          chroma_rows_q <= (chroma_rows_left > 12'd8) ? 4'd8 : 4'(chroma_rows_left);
          state_q <= ReqRowBase;
        end
        ReqRowBase: begin
          luma_addr_q <= pic_i.cmd.frame.src_luma_base + addr_t'({luma_offset_q, 4'd0}) +
              piece_offset;
          chroma_addr_q <= pic_i.cmd.frame.src_chroma_base + addr_t'({chroma_offset_q, 3'd0}) +
              piece_offset;
          state_q <= ReqAboveBase;
        end
        ReqAboveBase: begin
          // The row above starts one beat left of the piece, except in the first piece
          if (y_q != '0) begin
            luma_addr_q <= luma_addr_q - addr_t'(pic_i.cmd.seq.src_pitch_luma) -
                (first_piece ? addr_t'(0) : addr_t'(16));
            chroma_addr_q <= chroma_addr_q - addr_t'(pic_i.cmd.seq.src_pitch_chroma) -
                (first_piece ? addr_t'(0) : addr_t'(16));
          end
          row_q <= '0;
          state_q <= (y_q == '0) ? ReqLumaRows : ReqLumaAbove;
        end
        ReqLumaAbove: begin
          if (fire) begin
            luma_addr_q <= luma_addr_q + addr_t'(pic_i.cmd.seq.src_pitch_luma) +
                (first_piece ? addr_t'(0) : addr_t'(16));
            state_q <= ReqChromaAbove;
          end
        end
        ReqChromaAbove: begin
          if (fire) begin
            chroma_addr_q <= chroma_addr_q + addr_t'(pic_i.cmd.seq.src_pitch_chroma) +
                (first_piece ? addr_t'(0) : addr_t'(16));
            state_q <= ReqLumaRows;
          end
        end
        ReqLumaRows: begin
          if (fire) begin
            luma_addr_q <= luma_addr_q + addr_t'(pic_i.cmd.seq.src_pitch_luma);
            row_q <= (row_q + 5'd1 == luma_rows_q) ? '0 : row_q + 5'd1;
            if (row_q + 5'd1 == luma_rows_q) begin
              state_q <= ReqChromaRows;
            end
          end
        end
        ReqChromaRows: begin
          if (fire) begin
            chroma_addr_q <= chroma_addr_q + addr_t'(pic_i.cmd.seq.src_pitch_chroma);
            row_q <= row_q + 5'd1;
            if (row_q + 5'd1 == 5'(chroma_rows_q)) begin
              state_q <= ReqIdle;
            end
          end
        end
        default: state_q <= ReqIdle;
      endcase

      // Abort ends the group once nothing is presented
      if ((abort_i || abort_q) && (!cmd_valid_o || fire)) begin
        state_q <= ReqIdle;
      end
    end
  end

  // Command for the current state
  always_comb begin
    cmd_valid_o = 1'b0;
    cmd_o = '0;
    cmd_slot_o = '0;
    case (state_q)
      ReqLumaAbove: begin
        cmd_valid_o = 1'b1;
        cmd_o.addr = luma_addr_q;
        cmd_o.len = 8'd3 + (first_piece ? 8'd0 : 8'd1) + (right_beat ? 8'd1 : 8'd0);
        cmd_slot_o = SlotLumaAbove + (first_piece ? 7'd1 : 7'd0);
      end
      ReqChromaAbove: begin
        cmd_valid_o = 1'b1;
        cmd_o.addr = chroma_addr_q;
        cmd_o.len = first_piece ? 8'd3 : 8'd4;
        cmd_slot_o = SlotChromaAbove + (first_piece ? 7'd1 : 7'd0);
      end
      ReqLumaRows: begin
        cmd_valid_o = 1'b1;
        cmd_o.addr = luma_addr_q;
        cmd_o.len = 8'(PieceBytes / 16 - 1);
        cmd_slot_o = {row_q, 2'd0};
      end
      ReqChromaRows: begin
        cmd_valid_o = 1'b1;
        cmd_o.addr = chroma_addr_q;
        cmd_o.len = 8'(PieceBytes / 16 - 1);
        cmd_slot_o = SlotChroma + {row_q, 2'd0};
      end
      ReqIdle, ReqMultiply, ReqRowBase, ReqAboveBase: ;
      default: ;
    endcase
  end

  assign cmd_buffer_o = buffer_q;
  assign cmd_discard_o = abort_i || abort_q;
  assign busy_o = (state_q != ReqIdle);
  assign done_o = (state_q == ReqChromaRows) && fire && (row_q + 5'd1 == 5'(chroma_rows_q)) &&
      !abort_i && !abort_q;
  assign done_buffer_o = buffer_q;

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  cmd_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
    else $error("kul_fetch_req: command changed under backpressure");
  start_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !busy_o)
    else $error("kul_fetch_req: start while busy");
`endif
// verilog_format: on

endmodule
