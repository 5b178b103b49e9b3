// One client of the reference window with its own copy of the strips, one single-port
// bank per slot. A lock request is resolved against the slot tags in a few cycles and
// is granted once every strip it may read is resident, and the grant keeps a map from
// strip offset to slot. A read clamps its row and columns to the picture and reads
// the three banks in one cycle, and edge columns are replicated on the way out.
module kul_refwin_port
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter int Reach = 5,
  parameter bit HasChroma = 1'b1,
  localparam int NumSlots = int'(Cfg.win_slots),
  localparam int SlotWidth = $clog2(NumSlots),
  localparam int BankDepth = HasChroma ? 128 : 86,
  localparam int StripWidth = 16
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the picture size and type are used
  input  pic_t                      pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                      clear_i,
  input  win_req_t                  req_i,
  output win_rsp_t                  rsp_o,
  input  logic     [  NumSlots-1:0] slot_valid_i,
  input  logic     [  NumSlots-1:0] slot_done_i,
  input  logic     [StripWidth-1:0] slot_strip_i     [NumSlots],
  input  logic                      wr_en_i,
  input  logic     [ SlotWidth-1:0] wr_slot_i,
  input  logic     [           6:0] wr_addr_i,
  input  logic                      wr_chroma_i,
  input  beat_t                     wr_data_i,
  output logic                      held_valid_o,
  output logic     [StripWidth-1:0] held_low_o,
  output logic     [StripWidth-1:0] held_high_o,
  output logic     [StripWidth-1:0] held_pos_o,
  output logic                      request_valid_o,
  output logic     [StripWidth-1:0] request_low_o,
  output logic     [StripWidth-1:0] request_high_o,
  output logic     [StripWidth-1:0] request_pos_o,
  output mb_y_t                     request_y_o,
  output mb_x_t                     request_low_col_o,
  output logic                      rewind_o,
  input  logic                      rewind_ack_i
);

  localparam int MapSize = 11;
  localparam int MapWidth = 4;
  localparam int LumaRows = 86;
  localparam int signed LumaAbove = 35;
  localparam int signed ChromaAbove = 17;

  typedef logic [StripWidth-1:0] strip_t;
  typedef logic [SlotWidth-1:0] slot_t;

  typedef enum logic [2:0] {
    LockIdle,
    LockMultiply,
    LockRange,
    LockEval,
    LockGrant
  } lock_state_e;

  // Lock request
  lock_state_e state_q;
  mb_x_t request_x_q;
  mb_y_t request_y_q;
  strip_t request_base_q;
  strip_t request_low_q;
  strip_t request_high_q;
  strip_t request_pos_q;
  logic [MapWidth-1:0] request_anchor_q;
  mb_x_t request_low_col_q;
  logic [MapWidth-1:0] request_needed_q;
  slot_t request_map_q [MapSize];
  logic rewound_q;

  // Held lock
  logic held_valid_q;
  mb_x_t held_x_q;
  mb_y_t held_y_q;
  strip_t held_low_q;
  strip_t held_high_q;
  strip_t held_pos_q;
  slot_t held_map_q [MapSize];

  logic [NumSlots-1:0] match;
  logic [NumSlots-1:0] present;
  logic [MapWidth-1:0] offset [NumSlots];
  logic [$clog2(NumSlots+1)-1:0] match_count;
  logic [$clog2(NumSlots+1)-1:0] present_count;
  slot_t map_next [MapSize];

  // Slots holding strips of the requested range
  always_comb begin
    match_count = '0;
    present_count = '0;
    for (int i = 0; i < NumSlots; i++) begin
      offset[i] = slot_strip_i[i][MapWidth-1:0] - request_anchor_q;
      present[i] = slot_valid_i[i] && (slot_strip_i[i] >= request_low_q) &&
          (slot_strip_i[i] <= request_high_q);
      match[i] = present[i] && slot_done_i[i];
      match_count += $bits(match_count)'(match[i]);
      present_count += $bits(present_count)'(present[i]);
    end
  end

  always_comb begin
    for (int k = 0; k < MapSize; k++) begin
      map_next[k] = '0;
      for (int i = 0; i < NumSlots; i++) begin
        if (match[i] && (offset[i] == MapWidth'(unsigned'(k)))) begin
          map_next[k] = map_next[k] | slot_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LockIdle;
      request_x_q <= '0;
      request_y_q <= '0;
      request_base_q <= '0;
      request_low_q <= '0;
      request_high_q <= '0;
      request_pos_q <= '0;
      request_anchor_q <= '0;
      request_low_col_q <= '0;
      request_needed_q <= '0;
      rewound_q <= 1'b0;
      held_valid_q <= 1'b0;
      held_x_q <= '0;
      held_y_q <= '0;
      held_low_q <= '0;
      held_high_q <= '0;
      held_pos_q <= '0;
      for (int k = 0; k < MapSize; k++) begin
        request_map_q[k] <= '0;
        held_map_q[k] <= '0;
      end
    end else if (clear_i) begin
      state_q <= LockIdle;
      held_valid_q <= 1'b0;
      rewound_q <= 1'b0;
    end else begin
      case (state_q)
        LockIdle: begin
          if (req_i.lock_valid) begin
            request_x_q <= req_i.lock_x;
            request_y_q <= req_i.lock_y;
            state_q <= LockMultiply;
          end
        end
        LockMultiply: begin
          request_base_q <= strip_t'(request_y_q) * strip_t'(pic_i.width_mbs);
          state_q <= LockRange;
        end
        LockRange: begin
          // Strips the client may read, clamped to the picture
          logic signed [MbXWidth+1:0] low;
          logic [MbXWidth+1:0] high;
          low = $signed({2'b00, request_x_q}) - (MbXWidth + 2)'(Reach);
          high = {2'b00, request_x_q} + (MbXWidth + 2)'(unsigned'(Reach));
          if (low < 0) begin
            low = '0;
          end
          if (high >= (MbXWidth + 2)'(pic_i.width_mbs)) begin
            high = (MbXWidth + 2)'(pic_i.width_mbs) - (MbXWidth + 2)'(1'b1);
          end
          request_low_col_q <= mb_x_t'(low);
          request_low_q <= request_base_q + strip_t'(low);
          request_high_q <= request_base_q + strip_t'(high);
          request_pos_q <= request_base_q + strip_t'(request_x_q);
          request_anchor_q <= MapWidth'(request_base_q) + MapWidth'(request_x_q) - MapWidth'(unsigned'(MapSize / 2));
          request_needed_q <= MapWidth'(high - $unsigned(low)) + MapWidth'(1'b1);
          rewound_q <= 1'b0;
          state_q <= LockEval;
        end
        LockEval: begin
          request_map_q <= map_next;
          if (!pic_i.p_pic || (MapWidth'(match_count) == request_needed_q)) begin
            state_q <= LockGrant;
          end
          if (rewind_ack_i) begin
            rewound_q <= 1'b1;
          end
        end
        LockGrant: begin
          if (req_i.lock_valid) begin
            held_valid_q <= 1'b1;
            held_x_q <= request_x_q;
            held_y_q <= request_y_q;
            held_low_q <= request_low_q;
            held_high_q <= request_high_q;
            held_pos_q <= request_pos_q;
            held_map_q <= request_map_q;
            state_q <= LockIdle;
          end
        end
        default: state_q <= LockIdle;
      endcase
    end
  end

  assign rsp_o.lock_ready = (state_q == LockGrant);
  assign held_valid_o = held_valid_q;
  assign held_low_o = held_low_q;
  assign held_high_o = held_high_q;
  assign held_pos_o = held_pos_q;
  assign request_valid_o = (state_q == LockEval) || (state_q == LockGrant);
  assign request_low_o = request_low_q;
  assign request_high_o = request_high_q;
  assign request_pos_o = request_pos_q;
  assign request_y_o = request_y_q;
  assign request_low_col_o = request_low_col_q;
  assign rewind_o = (state_q == LockEval) && pic_i.p_pic && !rewound_q &&
      (32'(present_count) < 32'(request_needed_q));

  // Read address: three clamped columns and one clamped row
  logic signed [MbXWidth+2:0] column [3];
  logic [MapWidth-1:0] map_index [3];
  slot_t read_slot [3];
  logic [2:0] left_edge;
  logic [2:0] right_edge;
  logic signed [13:0] row;
  logic signed [13:0] last_row;
  logic signed [13:0] row_base;
  logic [6:0] read_addr;

  always_comb begin
    for (int j = 0; j < 3; j++) begin
      column[j] = (MbXWidth + 3)'(req_i.rd.col) + (MbXWidth + 3)'(j);
      left_edge[j] = (column[j] < 0);
      right_edge[j] = !left_edge[j] && (column[j] >= $signed({2'b00, pic_i.width_mbs}));
      if (left_edge[j]) begin
        column[j] = '0;
      end else if (right_edge[j]) begin
        column[j] = $signed({2'b00, pic_i.width_mbs}) - (MbXWidth + 3)'(1);
      end
      map_index[j] = MapWidth'($unsigned(column[j] - $signed({3'b000, held_x_q}) +
          (MbXWidth + 3)'(MapSize / 2)));
      read_slot[j] = held_map_q[map_index[j]];
    end

    if (req_i.rd.chroma) begin
      last_row = $signed({2'b00, pic_i.height_mbs, 3'd0}) - 14'sd1;
      row_base = $signed({3'b000, held_y_q, 3'd0}) - 14'(ChromaAbove) - 14'(LumaRows);
    end else begin
      last_row = $signed({1'b0, pic_i.height_mbs, 4'd0}) - 14'sd1;
      row_base = $signed({2'b00, held_y_q, 4'd0}) - 14'(LumaAbove);
    end
    row = 14'(req_i.rd.row);
    if (row < 0) begin
      row = '0;
    end else if (row > last_row) begin
      row = last_row;
    end
    read_addr = 7'($unsigned(row - row_base));
  end

  // Banks
  beat_t bank_data [NumSlots];
  logic [NumSlots-1:0] bank_read;
  logic bank_write;

  assign bank_write = wr_en_i && (HasChroma || !wr_chroma_i);

  for (genvar i = 0; i < NumSlots; i++) begin : g_bank
    logic write;
    logic [6:0] addr;

    assign bank_read[i] = req_i.rd_valid && ((read_slot[0] == slot_t'(i)) ||
        (read_slot[1] == slot_t'(i)) || (read_slot[2] == slot_t'(i)));
    assign write = bank_write && (wr_slot_i == slot_t'(i));
    assign addr = write ? wr_addr_i : read_addr;

    kul_ram_sp #(
      .Depth(BankDepth),
      .Width(AxiDataWidth)
    ) u_bank (
      .clk_i  (clk_i),
      .req_i  (write || bank_read[i]),
      .we_i   (write),
      .addr_i (addr),
      .wdata_i(wr_data_i),
      .rdata_o(bank_data[i])
    );
  end

  // Output: select, replicate the edge pixel, register
  logic read_q;
  slot_t slot_q [3];
  logic [2:0] left_q;
  logic [2:0] right_q;
  logic chroma_q;
  logic out_valid_q;
  logic [WinPixels-1:0][7:0] out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      left_q <= '0;
      right_q <= '0;
      chroma_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_data_q <= '0;
      for (int j = 0; j < 3; j++) begin
        slot_q[j] <= '0;
      end
    end else begin
      read_q <= req_i.rd_valid;
      slot_q <= read_slot;
      left_q <= left_edge;
      right_q <= right_edge;
      chroma_q <= req_i.rd.chroma;
      out_valid_q <= read_q;
      if (read_q) begin
        for (int j = 0; j < 3; j++) begin
          beat_t beat;
          beat = bank_data[slot_q[j]];
          for (int b = 0; b < 16; b++) begin
            if (chroma_q && left_q[j]) begin
              out_data_q[16*j+b] <= beat[8*(b%2)+:8];
            end else if (chroma_q && right_q[j]) begin
              out_data_q[16*j+b] <= beat[8*(14+b%2)+:8];
            end else if (left_q[j]) begin
              out_data_q[16*j+b] <= beat[7:0];
            end else if (right_q[j]) begin
              out_data_q[16*j+b] <= beat[127:120];
            end else begin
              out_data_q[16*j+b] <= beat[8*b+:8];
            end
          end
        end
      end
    end
  end

  assign rsp_o.rd_valid = out_valid_q;
  assign rsp_o.rd_data = out_data_q;

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  logic signed [MbXWidth+2:0] reach_low;
  logic signed [MbXWidth+2:0] reach_high;
  logic read_outside;
  logic row_outside;

  assign reach_low = $signed({3'b000, held_x_q}) - (MbXWidth + 3)'(Reach);
  assign reach_high = $signed({3'b000, held_x_q}) + (MbXWidth + 3)'(Reach);
  assign read_outside = req_i.rd_valid && (!held_valid_q ||
      ($signed((MbXWidth + 3)'(req_i.rd.col)) < $signed(reach_low)) ||
      ($signed((MbXWidth + 3)'(req_i.rd.col)) + 2 > $signed(reach_high)));
  assign row_outside = req_i.rd_valid && held_valid_q && (req_i.rd.chroma ?
      ((14'(req_i.rd.row) < $signed({3'b000, held_y_q, 3'd0}) - 14'(ChromaAbove)) ||
      (14'(req_i.rd.row) > $signed({3'b000, held_y_q, 3'd0}) + 14'sd24)) :
      ((14'(req_i.rd.row) < $signed({2'b00, held_y_q, 4'd0}) - 14'(LumaAbove)) ||
      (14'(req_i.rd.row) > $signed({2'b00, held_y_q, 4'd0}) + 14'sd50)));

  // Every strip a read maps to must still be resident in its slot
  logic [2:0] read_evicted;

  always_comb begin
    for (int j = 0; j < 3; j++) begin
      read_evicted[j] = !slot_valid_i[read_slot[j]] || !slot_done_i[read_slot[j]] ||
          (slot_strip_i[read_slot[j]] != held_pos_q - strip_t'(held_x_q) + strip_t'(column[j]));
    end
  end

  read_resident : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(req_i.rd_valid && held_valid_q && pic_i.p_pic && !read_outside && (read_evicted != '0)))
    else $error("kul_refwin_port: read of a strip that has left its slot");
  read_in_lock : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(read_outside && pic_i.p_pic))
    else $error("kul_refwin_port: read outside the locked strips");
  row_in_strip : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(row_outside && pic_i.p_pic))
    else $error("kul_refwin_port: read row outside the strip");
  chroma_present : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(req_i.rd_valid && req_i.rd.chroma && !HasChroma))
    else $error("kul_refwin_port: chroma read from the search copy");
  lock_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q != LockIdle) |-> req_i.lock_valid || clear_i)
    else $error("kul_refwin_port: lock request withdrawn");
  no_bank_clash : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bank_write && bank_read[wr_slot_i]))
    else $error("kul_refwin_port: read of a bank being filled");
`endif
// verilog_format: on

endmodule
