// AXI4-Stream bitstream writer of the intra-only build. Packed bytes and filler bytes
// queue in a 32-byte buffer and leave four a beat through an output register. The last byte of a NAL unit
// is held until the next chunk shows whether the unit goes on, so that beat can carry
// tlast. A unit ends before the chunk that holds the next start code, and at a slice end,
// a Mark or a Flush.
module kul_nal_stream
  import kul_pkg::*;
#(
  // Both bitstream writers take the same parameters, and this one has no use for Cfg
  /* verilator lint_off UNUSEDPARAM */
  parameter cfg_t Cfg = IntraCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter type axis_bs_req_t = kul_pkg::axis_bs_req_t,
  parameter type axis_bs_rsp_t = kul_pkg::axis_bs_rsp_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     pic_start_i,
  input  logic                     in_valid_i,
  output logic                     in_ready_o,
  input  logic         [ 3:0]      in_count_i,
  input  logic         [ 7:0][7:0] in_bytes_i,
  input  logic         [ 2:0]      in_ctl_i,
  input  logic                     fill_valid_i,
  output logic                     fill_ready_o,
  input  logic         [ 4:0]      fill_count_i,
  input  logic                     stop_i,
  output axis_bs_req_t             bs_req_o,
  input  axis_bs_rsp_t             bs_rsp_i,
  output logic         [31:0]      pic_offset_o,
  output logic                     mark_o,
  output logic         [31:0]      mark_bytes_o,
  output logic                     flush_done_o,
  output logic         [31:0]      flush_bytes_o
);

  localparam logic [2:0] CtlData = 3'd0;
  localparam logic [2:0] CtlNalStart = 3'd1;
  localparam logic [2:0] CtlMark = 3'd2;
  localparam logic [2:0] CtlFlush = 3'd3;
  localparam logic [2:0] CtlSliceEnd = 3'd4;
  localparam int unsigned BufBytes = 32;
  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned BeatBytes = AxisBsWidth / 8;

  typedef logic [5:0] fill_t;

  // Byte buffer
  logic [BufBytes-1:0][7:0] buf_q;
  logic [BufBytes-1:0] end_q;
  fill_t fill_q;

  // Output register
  logic out_valid_q;
  logic [BeatBytes-1:0][7:0] out_data_q;
  logic [BeatBytes-1:0] out_keep_q;
  logic out_last_q;
  logic out_user_q;

  // Picture and abort state
  logic au_start_q;
  logic open_q;
  logic stop_seen_q;
  logic discard_q;
  logic cut_pending_q;
  logic flush_pending_q;
  logic [31:0] taken_bytes_q;
  logic [31:0] sent_bytes_q;

  logic stop_edge;
  logic out_free;
  logic beat_ready;
  logic [2:0] beat_bytes;
  logic beat_last;
  logic load_beat;
  logic load_cut;
  fill_t rest;
  logic cur_valid;
  logic [2:0] cur_ctl;
  fill_t cur_count;
  logic [ChunkBytes-1:0][7:0] cur_bytes;
  logic take;
  logic take_data;
  logic start_code;
  logic unit_ends;

  // Which bytes can leave as the next beat
  always_comb begin
    beat_ready = 1'b0;
    beat_bytes = 3'(BeatBytes);
    beat_last  = 1'b0;
    for (int i = BeatBytes - 1; i >= 0; i--) begin
      if (end_q[i] && (fill_t'(i) < fill_q)) begin
        beat_ready = 1'b1;
        beat_bytes = 3'(i + 1);
        beat_last  = 1'b1;
      end
    end
    if (!beat_last && (fill_q > fill_t'(BeatBytes))) begin
      beat_ready = 1'b1;
    end
  end

  assign stop_edge = stop_i && !stop_seen_q;
  assign out_free = !out_valid_q || bs_rsp_i.tready;
  assign load_cut = out_free && cut_pending_q;
  // A pending cut beat goes first, because the buffer must not shift out bytes that the
  // output register has no room for in that cycle
  assign load_beat = out_free && beat_ready && !discard_q && !stop_edge && !cut_pending_q;
  assign rest = load_beat ? fill_q - fill_t'(beat_bytes) : fill_q;

  // Filler and packed bytes never arrive together
  always_comb begin
    cur_valid = in_valid_i || fill_valid_i;
    cur_ctl   = fill_valid_i ? CtlData : in_ctl_i;
    cur_count = fill_valid_i ? fill_t'(fill_count_i) : fill_t'(in_count_i);
    for (int i = 0; i < ChunkBytes; i++) begin
      cur_bytes[i] = fill_valid_i ? 8'hff : (i < 8) ? in_bytes_i[i%8] : 8'h00;
    end
  end

  // Chunks of up to 16 bytes are taken while the buffer holds 16 or fewer. A Flush waits
  // until the one before it has drained, and bytes taken behind a Flush can keep the buffer
  // from draining, so the Flush must be the last item of the picture.
  assign take = cur_valid && !stop_edge && (discard_q || (fill_q <= fill_t'(ChunkBytes))) &&
      !((cur_ctl == CtlFlush) && flush_pending_q);
  assign in_ready_o = take && !fill_valid_i;
  assign fill_ready_o = take && fill_valid_i;
  assign take_data = take && !discard_q && ((cur_ctl == CtlData) || (cur_ctl == CtlNalStart));

  // Emulation prevention never lets a payload chunk open with 00 00 00 01, so this only
  // matches the start-code chunk of the packer.
  assign start_code = !fill_valid_i && ((in_ctl_i == CtlNalStart) ||
      ((in_count_i == 4'd5) && (in_bytes_i[0] == 8'h00) && (in_bytes_i[1] == 8'h00) &&
       (in_bytes_i[2] == 8'h00) && (in_bytes_i[3] == 8'h01)));
  // A slice end closes the packet at once, so a row's slice never waits for the next row
  assign unit_ends = take && !discard_q &&
      ((cur_ctl == CtlSliceEnd) || (cur_ctl == CtlMark) || (cur_ctl == CtlFlush) || start_code);

  // Buffer shift and append
  logic [BufBytes-1:0][7:0] next_buf;
  logic [BufBytes-1:0] next_end;

  always_comb begin
    next_buf = buf_q;
    next_end = end_q;
    if (load_beat) begin
      for (int i = 0; i < BufBytes; i++) begin
        next_buf[i] = (i + int'(beat_bytes) < BufBytes) ? buf_q[i+int'(beat_bytes)] : 8'h00;
        next_end[i] = (i + int'(beat_bytes) < BufBytes) ? end_q[i+int'(beat_bytes)] : 1'b0;
      end
    end
    if (unit_ends && (rest != '0)) begin
      next_end[5'(rest-fill_t'(1))] = 1'b1;
    end
    if (take_data) begin
      for (int i = 0; i < ChunkBytes; i++) begin
        if ((fill_t'(i) < cur_count) && (int'(rest) + i < BufBytes)) begin
          next_buf[int'(rest)+i] = cur_bytes[i];
          next_end[int'(rest)+i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q  <= '0;
      end_q  <= '0;
      fill_q <= '0;
    end else if (stop_edge) begin
      end_q  <= '0;
      fill_q <= '0;
    end else begin
      buf_q  <= next_buf;
      end_q  <= next_end;
      fill_q <= rest + (take_data ? cur_count : '0);
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= 1'b0;
      open_q      <= 1'b0;
    end else if (load_cut) begin
      // The cut beat carries no byte, it only ends the packet
      out_valid_q <= 1'b1;
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b1;
      out_user_q  <= 1'b0;
      open_q      <= 1'b0;
    end else if (load_beat) begin
      out_valid_q <= 1'b1;
      out_data_q  <= buf_q[BeatBytes-1:0];
      out_keep_q  <= BeatBytes'((5'd1 << beat_bytes) - 5'd1);
      out_last_q  <= beat_last;
      out_user_q  <= au_start_q;
      open_q      <= !beat_last;
    end else if (out_free) begin
      out_valid_q <= 1'b0;
    end
  end

  // Access unit start, abort and flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      au_start_q      <= 1'b0;
      stop_seen_q     <= 1'b0;
      discard_q       <= 1'b0;
      cut_pending_q   <= 1'b0;
      flush_pending_q <= 1'b0;
      taken_bytes_q   <= '0;
      sent_bytes_q    <= '0;
    end else begin
      stop_seen_q <= stop_i;

      if (pic_start_i) begin
        au_start_q <= 1'b1;
      end else if (load_beat) begin
        au_start_q <= 1'b0;
      end

      // An open packet is one whose last loaded beat had no tlast
      if (stop_edge) begin
        discard_q <= 1'b1;
        // A cut loading in this cycle has already ended the packet
        cut_pending_q <= open_q && !load_cut;
      end else begin
        if (pic_start_i) discard_q <= 1'b0;
        if (load_cut) cut_pending_q <= 1'b0;
      end

      if (take && (cur_ctl == CtlFlush)) begin
        flush_pending_q <= 1'b1;
      end else if (flush_done_o) begin
        flush_pending_q <= 1'b0;
      end

      if (pic_start_i) begin
        taken_bytes_q <= '0;
        sent_bytes_q  <= '0;
      end else begin
        if (take_data) taken_bytes_q <= taken_bytes_q + 32'(cur_count);
        if (out_valid_q && bs_rsp_i.tready) begin
          sent_bytes_q <= sent_bytes_q + {29'd0, 3'($countones(out_keep_q))};
        end
      end
    end
  end

  always_comb begin
    bs_req_o = '0;
    bs_req_o.tvalid = out_valid_q;
    bs_req_o.tdata = out_data_q;
    bs_req_o.tkeep = out_keep_q;
    bs_req_o.tlast = out_last_q;
    bs_req_o.tuser = out_user_q;
  end

  assign pic_offset_o = '0;
  assign mark_o = take && (cur_ctl == CtlMark);
  assign mark_bytes_o = taken_bytes_q;
  assign flush_done_o = flush_pending_q && (fill_q == '0) && !out_valid_q && !cut_pending_q;
  assign flush_bytes_o = sent_bytes_q;

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  fill_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fill_q) <= BufBytes)
    else $error("kul_nal_stream: buffer count out of range");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bs_req_o.tvalid && !bs_rsp_i.tready |=> bs_req_o.tvalid && $stable(bs_req_o))
    else $error("kul_nal_stream: beat changed under backpressure");
  chunk_size : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_count_i <= 4'd8)
    else $error("kul_nal_stream: chunk of more than eight bytes");
  fill_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fill_valid_i && in_valid_i))
    else $error("kul_nal_stream: filler and packed bytes at once");
  fill_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i |-> fill_count_i != '0 && fill_count_i <= 5'd16)
    else $error("kul_nal_stream: filler count out of range");
  keep_contiguous : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bs_req_o.tvalid |-> (bs_req_o.tkeep == 4'b0000 || bs_req_o.tkeep == 4'b0001 ||
      bs_req_o.tkeep == 4'b0011 || bs_req_o.tkeep == 4'b0111 || bs_req_o.tkeep == 4'b1111))
    else $error("kul_nal_stream: tkeep has a gap");
  flush_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_pending_q |-> !take_data)
    else $error("kul_nal_stream: bytes taken behind a Flush");
  null_beat_ends : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bs_req_o.tvalid && (bs_req_o.tkeep == '0) |-> bs_req_o.tlast)
    else $error("kul_nal_stream: empty beat without tlast");
`endif
// verilog_format: on

endmodule
