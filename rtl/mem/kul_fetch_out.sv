// Builds the 28 beats of one source macroblock from a fetched group buffer. Each step
// reads one buffer beat, and the beat is clamped to the last picture column or row on
// the way out. The row above takes three reads (left, own and right beats) and its
// chroma two, so a macroblock takes 29 steps, and 28 in row 0 where the row above is zero.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_fetch_out
  import kul_pkg::*;
#(
  parameter int unsigned OutDepth = 4
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the picture size is used
  input  pic_t            pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic            clear_i,
  input  logic            start_i,
  input  mb_token_t       token_i,
  input  logic            buffer_i,
  output logic            busy_o,
  output logic            done_o,
  output logic            rd_en_o,
  output logic      [7:0] rd_addr_o,
  input  beat_t           rd_data_i,
  output logic            out_valid_o,
  input  logic            out_ready_i,
  output mb_token_t       out_token_o,
  output mb_beat_t        out_beat_o
);

  localparam logic [6:0] SlotChroma = 7'd64;
  localparam logic [6:0] SlotLumaAbove = 7'd96;
  localparam logic [6:0] SlotChromaAbove = 7'd102;
  localparam int unsigned CountWidth = $clog2(OutDepth + 1);

  typedef enum logic [2:0] {
    StepLuma,
    StepChroma,
    StepZero,
    StepSaveLeft,
    StepAbove,
    StepAboveRight,
    StepSaveChromaLeft,
    StepChromaAbove
  } step_e;

  typedef struct packed {
    mb_token_t token;
    mb_beat_t beat;
  } out_entry_t;

  logic busy_q;
  logic [4:0] step_q;
  mb_token_t token_q;
  logic buffer_q;
  step_e step;
  logic step_read;
  logic step_fire;
  logic stage_valid_q;
  step_e stage_step_q;
  logic stage_last_q;
  logic corner_valid_q;
  logic [7:0] left_pixel_q;
  logic [15:0] chroma_left_q;
  beat_t own_q;
  logic [15:0] chroma_own_q;
  logic push;
  logic push_ready;
  out_entry_t push_entry;
  logic [CountWidth-1:0] count;
  logic room;
  logic [1:0] beat_in_piece;
  logic signed [13:0] last_column;
  logic signed [12:0] last_pair;
  logic signed [12:0] last_row;
  logic signed [12:0] last_chroma_row;
  logic [3:0] luma_slot_row;
  logic [2:0] chroma_slot_row;
  logic [6:0] slot;
  beat_t clamped;
  logic [4:0] last_step;

  // Picture edges relative to this macroblock
  assign beat_in_piece = token_q.x[1:0];
  assign last_column = $signed({1'b0, pic_i.cmd.seq.width}) - 14'sd1 -
      $signed({2'b00, token_q.x, 4'd0});
  assign last_pair = $signed({1'b0, pic_i.cmd.seq.width[12:1]}) - 13'sd1 -
      $signed({2'b00, token_q.x, 3'd0});
  assign last_row = $signed({1'b0, pic_i.cmd.seq.height}) - 13'sd1 -
      $signed({1'b0, token_q.y, 4'd0});
  assign last_chroma_row = $signed({2'b00, pic_i.cmd.seq.height[11:1]}) - 13'sd1 -
      $signed({2'b00, token_q.y, 3'd0});

  assign last_step = (token_q.y == '0) ? 5'd27 : 5'd28;

  // Step schedule
  always_comb begin
    step = StepLuma;
    step_read = 1'b1;
    luma_slot_row = step_q[3:0];
    chroma_slot_row = step_q[2:0];
    if (last_row < $signed({9'd0, step_q[3:0]})) begin
      luma_slot_row = last_row[3:0];
    end
    if (last_chroma_row < $signed({10'd0, step_q[2:0]})) begin
      chroma_slot_row = last_chroma_row[2:0];
    end
    slot = {1'b0, luma_slot_row, beat_in_piece};
    if (step_q >= 5'd16 && step_q < 5'd24) begin
      step = StepChroma;
      slot = SlotChroma + {2'd0, chroma_slot_row, beat_in_piece};
    end else if (step_q >= 5'd24 && token_q.y == '0) begin
      step = StepZero;
      step_read = 1'b0;
    end else if (step_q >= 5'd24) begin
      case (step_q)
        5'd24: begin
          step = StepSaveLeft;
          slot = SlotLumaAbove + 7'(beat_in_piece);
        end
        5'd25: begin
          step = StepAbove;
          slot = SlotLumaAbove + 7'(beat_in_piece) + 7'd1;
        end
        5'd26: begin
          step = StepAboveRight;
          slot = SlotLumaAbove + 7'(beat_in_piece) + 7'd2;
        end
        5'd27: begin
          step = StepSaveChromaLeft;
          slot = SlotChromaAbove + 7'(beat_in_piece);
        end
        5'd28: begin
          step = StepChromaAbove;
          slot = SlotChromaAbove + 7'(beat_in_piece) + 7'd1;
        end
        default: begin
          step = StepChromaAbove;
          slot = SlotChromaAbove + 7'(beat_in_piece) + 7'd1;
        end
      endcase
    end
  end

  // Leave room in the output queue for the beat in the read stage
  assign room = (32'(count) + 32'(stage_valid_q) + 32'(corner_valid_q) + 1) < OutDepth;
  assign step_fire = busy_q && room;
  assign rd_en_o = step_fire && step_read;
  assign rd_addr_o = {buffer_q, slot};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      token_q <= '0;
      buffer_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_step_q <= StepLuma;
      stage_last_q <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= step_fire;
      stage_step_q <= step;
      stage_last_q <= (step_q == last_step);
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
        token_q <= token_i;
        buffer_q <= buffer_i;
      end else if (step_fire) begin
        step_q <= step_q + 5'd1;
        if (step_q == last_step) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Busy until the last beat is queued, so the token stays put
  assign busy_o = busy_q || stage_valid_q || corner_valid_q;
  assign done_o = step_fire && (step_q == last_step);

  // Clamp a luma beat to the last column
  function automatic beat_t clamp_luma(input logic [255:0] pixels, input logic signed [13:0] last,
                                       input int first);
    beat_t result;
    for (int i = 0; i < 16; i++) begin
      int index;
      index = first + i;
      if (int'(last) < index) begin
        index = int'(last[4:0]);
      end
      result[8*i+:8] = pixels[8*index+:8];
    end
    return result;
  endfunction

  // Clamp a chroma beat to the last Cb/Cr pair
  function automatic beat_t clamp_chroma(input beat_t pairs, input logic signed [12:0] last);
    beat_t result;
    for (int i = 0; i < 8; i++) begin
      int index;
      index = i;
      if (int'(last) < index) begin
        index = int'(last[2:0]);
      end
      result[16*i+:16] = pairs[16*index+:16];
    end
    return result;
  endfunction

  // Beat assembly one cycle after the read
  always_comb begin
    push = 1'b0;
    push_entry.token = token_q;
    push_entry.beat.data = '0;
    push_entry.beat.last = 1'b0;
    clamped = '0;
    if (corner_valid_q) begin
      push = 1'b1;
      push_entry.beat.last = 1'b1;
      if (token_q.x == '0) begin
        push_entry.beat.data = {112'd0, chroma_own_q};
      end else begin
        push_entry.beat.data = {112'd0, chroma_left_q};
      end
    end else if (stage_valid_q) begin
      case (stage_step_q)
        StepLuma: begin
          push = 1'b1;
          clamped = clamp_luma({128'd0, rd_data_i}, last_column, 0);
        end
        StepChroma, StepChromaAbove: begin
          push = 1'b1;
          clamped = clamp_chroma(rd_data_i, last_pair);
        end
        StepZero: begin
          push = 1'b1;
          push_entry.beat.last = stage_last_q;
        end
        StepAbove: begin
          push = 1'b1;
          clamped = clamp_luma({128'd0, rd_data_i}, last_column, 0);
        end
        StepAboveRight: begin
          push = 1'b1;
          clamped = clamp_luma({rd_data_i, own_q}, last_column, 16);
          clamped[127:64] = '0;
          clamped[71:64] = (token_q.x == '0) ? own_q[7:0] : left_pixel_q;
        end
        StepSaveLeft, StepSaveChromaLeft: ;
        default: ;
      endcase
      push_entry.beat.data = clamped;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corner_valid_q <= 1'b0;
      left_pixel_q <= '0;
      chroma_left_q <= '0;
      own_q <= '0;
      chroma_own_q <= '0;
    end else if (clear_i) begin
      corner_valid_q <= 1'b0;
    end else begin
      corner_valid_q <= stage_valid_q && (stage_step_q == StepChromaAbove);
      if (stage_valid_q) begin
        case (stage_step_q)
          StepSaveLeft: left_pixel_q <= rd_data_i[127:120];
          StepAbove: own_q <= rd_data_i;
          StepSaveChromaLeft: chroma_left_q <= rd_data_i[127:112];
          StepChromaAbove: chroma_own_q <= rd_data_i[15:0];
          StepLuma, StepChroma, StepZero, StepAboveRight: ;
          default: ;
        endcase
      end
    end
  end

  kul_fifo #(
    .data_t(out_entry_t),
    .Depth (OutDepth)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (push),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o ({out_token_o, out_beat_o}),
    .count_o    (count)
  );

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_ready)
    else $error("kul_fetch_out: beat pushed into a full queue");
  start_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !busy_o)
    else $error("kul_fetch_out: start while busy");
  one_push : assert property (@(posedge clk_i) disable iff (!rst_ni)
      corner_valid_q |-> !stage_valid_q)
    else $error("kul_fetch_out: two beats in one cycle");
`endif
// verilog_format: on

endmodule
