// Macroblock syntax and CAVLC. Records enter a front stage that keeps the total_coeff
// neighbour stores and gives each coefficient block its nC, and the scanned blocks queue
// for the code engine. A sequencer writes each macroblock's slice markers, header codes
// and residual in syntax order, and the packer turns the codes into fields for kul_nal.
module kul_ec
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
  import kul_cavlc_tables_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  pic_t       pic_i,
  input  logic       pic_start_i,
  input  epoch_t     epoch_i,
  input  logic       rec_valid_i,
  output logic       rec_ready_o,
  input  mb_rec_t    rec_i,
  input  logic       blk_valid_i,
  output logic       blk_ready_o,
  input  coef_blk_t  blk_i,
  output logic       out_valid_o,
  input  logic       out_ready_i,
  output bit_field_t out_o
);

  localparam int unsigned HeaderPairs = 8;
  localparam int unsigned RunWidth = 17;

  // What the sequencer needs of a record
  typedef struct packed {
    mb_token_t token;
    mb_type_e mb_type;
    logic transform_8x8;
    logic [1:0] i16_mode;
    logic [1:0] chroma_mode;
    logic [15:0] prev_intra_flag;
    logic [15:0][2:0] rem_intra_mode;
    mv_t [3:0] mvd;
    logic [5:0] cbp;
    logic signed [6:0] qp_delta;
  } syntax_t;

  typedef enum logic [3:0] {
    SeqIdle,
    SeqStart,
    SeqBody,
    SeqHeader,
    SeqAlign,
    SeqResidual,
    SeqSkipLast,
    SeqMbEnd,
    SeqSliceEnd,
    SeqDrop
  } seq_e;

  function automatic logic has_blocks(input mb_type_e mb_type, input logic [5:0] cbp);
    return (mb_type == MbIPcm) || (mb_type == MbI16x16) || (mb_type != MbPSkip && cbp != '0);
  endfunction

  function automatic logic is_intra(input mb_type_e mb_type);
    return (mb_type == MbI4x4) || (mb_type == MbI8x8) || (mb_type == MbI16x16) ||
        (mb_type == MbIPcm);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Front, scan and code engine

  logic rec_take;
  logic emit_in_ready;
  logic pack_valid;
  logic queue_valid;
  logic queue_ready;
  scan_blk_t queue_head;
  logic engine_valid;
  logic engine_ready;
  chunk_t engine_chunk;
  logic engine_mb_last;

  assign rec_take = rec_valid_i && rec_ready_o;

  kul_ec_front #(
    .Cfg(Cfg)
  ) u_front (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pic_i         (pic_i),
    .rec_valid_i   (rec_valid_i),
    .rec_ready_o   (rec_ready_o),
    .rec_i         (rec_i),
    .syntax_ready_i(emit_in_ready),
    .blk_valid_i   (blk_valid_i),
    .blk_ready_o   (blk_ready_o),
    .blk_i         (blk_i),
    .out_valid_o   (queue_valid),
    .out_ready_i   (queue_ready),
    .out_o         (queue_head)
  );

  kul_ec_block u_block (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (queue_valid),
    .in_ready_o   (queue_ready),
    .in_i         (queue_head),
    .out_valid_o  (engine_valid),
    .out_ready_i  (engine_ready),
    .out_o        (engine_chunk),
    .out_mb_last_o(engine_mb_last)
  );

  // ---------------------------------------------------------------------------------------
  // Sequencer

  logic emit_valid;
  logic emit_pop;
  syntax_t emit_in;
  syntax_t emit_head;
  syntax_t mb_q;
  seq_e seq_q;
  logic slice_open_q;
  epoch_t slice_epoch_q;
  logic held_q;
  mb_addr_t held_addr_q;
  epoch_t held_epoch_q;
  logic [RunWidth-1:0] skip_run_q;
  logic [HeaderPairs-1:0] pairs_left_q;
  logic chunk_valid_q;
  chunk_t chunk_q;
  logic chunk_ready;
  logic chunk_free;
  logic head_starts;

  assign emit_in = '{
      token: rec_i.token,
      mb_type: rec_i.mb_type,
      transform_8x8: rec_i.transform_8x8,
      i16_mode: rec_i.i16_mode,
      chroma_mode: rec_i.chroma_mode,
      prev_intra_flag: rec_i.prev_intra_flag,
      rem_intra_mode: rec_i.rem_intra_mode,
      mvd: rec_i.mvd,
      cbp: rec_i.cbp,
      qp_delta: rec_i.qp_delta
  };

  kul_fifo #(
    .data_t(syntax_t),
    .Depth (2)
  ) u_emit (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (rec_take),
    .in_ready_o (emit_in_ready),
    .in_data_i  (emit_in),
    .out_valid_o(emit_valid),
    .out_ready_i(emit_pop),
    .out_data_o (emit_head),
    .count_o    ()
  );

  assign chunk_free = !chunk_valid_q || chunk_ready;
  assign head_starts = emit_valid && (emit_head.token.addr == emit_head.token.slice_first);

  // Work of an older epoch belongs to macroblocks that a restart or a stop dropped
  logic held_stale;
  logic slice_stale;
  logic head_stale;
  logic mb_stale;
  logic stale_blocks;

  assign held_stale = held_q && (held_epoch_q != epoch_i);
  assign slice_stale = slice_open_q && (slice_epoch_q != epoch_i);
  assign head_stale = emit_valid && (emit_head.token.epoch != epoch_i);
  assign mb_stale = (seq_q != SeqIdle) && (seq_q != SeqDrop) && (mb_q.token.epoch != epoch_i);

  // A dropped macroblock whose blocks are not yet consumed drains them in SeqDrop
  assign stale_blocks = mb_stale && has_blocks(mb_q.mb_type, mb_q.cbp) &&
      (seq_q inside {SeqStart, SeqBody, SeqHeader, SeqAlign, SeqResidual});

  function automatic chunk_t data_chunk(input code_t first, input code_t second);
    chunk_t chunk;
    chunk = '0;
    chunk.kind = FieldData;
    chunk.bits = (ChunkWidth'(first.bits) << second.len) | ChunkWidth'(second.bits);
    chunk.len = ChunkLenWidth'(first.len) + ChunkLenWidth'(second.len);
    return chunk;
  endfunction

  function automatic chunk_t marker_chunk(input field_kind_e kind, input logic [31:0] bits);
    chunk_t chunk;
    chunk = '0;
    chunk.marker = 1'b1;
    chunk.kind = kind;
    chunk.marker_bits = bits;
    return chunk;
  endfunction

  function automatic code_t bit_code(input logic [31:0] bits, input int unsigned len);
    return '{bits: bits, len: 6'(len)};
  endfunction

  // Intra prediction modes of blocks first to first + count - 1
  function automatic code_t mode_code(input syntax_t mb, input int unsigned first,
                                      input int unsigned count);
    code_t code;
    code = '0;
    for (int unsigned i = first; i < first + count; i++) begin
      if (mb.prev_intra_flag[i]) begin
        code.bits = (code.bits << 1) | 32'd1;
        code.len = code.len + 6'd1;
      end else begin
        code.bits = (code.bits << 4) | 32'(mb.rem_intra_mode[i]);
        code.len = code.len + 6'd4;
      end
    end
    return code;
  endfunction

  // Header pairs of one macroblock, in syntax order
  code_t [HeaderPairs-1:0] pair_first;
  code_t [HeaderPairs-1:0] pair_second;
  logic [HeaderPairs-1:0] pair_used;

  always_comb begin
    logic [5:0] i_type;
    logic [5:0] type_value;
    logic intra;
    logic [2:0] partitions;
    code_t cbp_code;

    intra = is_intra(mb_q.mb_type);
    case (mb_q.mb_type)
      MbI16x16: i_type = 6'd1 + 6'(mb_q.i16_mode) + 6'd4 * 6'(mb_q.cbp[5:4]) +
          ((mb_q.cbp[3:0] != '0) ? 6'd12 : 6'd0);
      MbIPcm: i_type = 6'd25;
      default: i_type = '0;
    endcase
    if (!pic_i.p_pic) type_value = i_type;
    else if (intra) type_value = i_type + 6'd5;
    else begin
      case (mb_q.mb_type)
        MbP16x8: type_value = 6'd1;
        MbP8x16: type_value = 6'd2;
        MbP8x8: type_value = 6'd3;
        default: type_value = 6'd0;
      endcase
    end
    case (mb_q.mb_type)
      MbP16x16: partitions = 3'd1;
      MbP16x8, MbP8x16: partitions = 3'd2;
      MbP8x8: partitions = 3'd4;
      default: partitions = 3'd0;
    endcase

    pair_first = '0;
    pair_second = '0;

    // mb_skip_run and mb_type
    if (pic_i.p_pic) pair_first[0] = ue_code(skip_run_q);
    pair_second[0] = ue_code(17'(type_value));

    // transform_size_8x8_flag, sub_mb_type and the intra modes
    if (mb_q.mb_type == MbI4x4 || mb_q.mb_type == MbI8x8) begin
      pair_first[1] = bit_code(32'(mb_q.transform_8x8), 1);
    end else if (mb_q.mb_type == MbP8x8) begin
      pair_first[1] = bit_code(32'hf, 4);
    end
    if (mb_q.mb_type == MbI4x4) begin
      pair_second[1] = mode_code(mb_q, 0, 8);
      pair_first[2] = mode_code(mb_q, 8, 8);
    end else if (mb_q.mb_type == MbI8x8) begin
      pair_second[1] = mode_code(mb_q, 0, 4);
    end
    if (intra && mb_q.mb_type != MbIPcm) pair_second[2] = ue_code(17'(mb_q.chroma_mode));

    // mvd_l0
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < partitions) begin
        pair_first[3+i] = se_code(16'(mb_q.mvd[i].x));
        pair_second[3+i] = se_code(16'(mb_q.mvd[i].y));
      end
    end

    // coded_block_pattern with the inter transform flag, then mb_qp_delta
    cbp_code = ue_code(17'(cbp_code_num(mb_q.cbp, intra)));
    if (!intra && mb_q.cbp[3:0] != '0) begin
      cbp_code.bits = (cbp_code.bits << 1) | 32'(mb_q.transform_8x8);
      cbp_code.len = cbp_code.len + 6'd1;
    end
    if (mb_q.mb_type != MbI16x16 && mb_q.mb_type != MbIPcm) pair_first[7] = cbp_code;
    if (mb_q.mb_type == MbI16x16 || (mb_q.mb_type != MbIPcm && mb_q.cbp != '0)) begin
      pair_second[7] = se_code(16'(mb_q.qp_delta));
    end

    for (int i = 0; i < HeaderPairs; i++) begin
      pair_used[i] = (pair_first[i].len != '0) || (pair_second[i].len != '0);
    end
  end

  // Next header pair to send
  logic [2:0] pair_next;
  logic pair_found;
  logic [HeaderPairs-1:0] pairs_after;

  always_comb begin
    pair_next = '0;
    pair_found = 1'b0;
    for (int i = HeaderPairs - 1; i >= 0; i--) begin
      if (pairs_left_q[i]) begin
        pair_next = 3'(i);
        pair_found = 1'b1;
      end
    end
    pairs_after = pairs_left_q & ~(HeaderPairs'(1) << pair_next);
  end

  assign engine_ready = chunk_free && !pic_start_i &&
      (((seq_q == SeqResidual) && !mb_stale) || (seq_q == SeqDrop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
      mb_q <= '0;
      slice_open_q <= 1'b0;
      slice_epoch_q <= '0;
      held_q <= 1'b0;
      held_addr_q <= '0;
      held_epoch_q <= '0;
      skip_run_q <= '0;
      pairs_left_q <= '0;
      chunk_valid_q <= 1'b0;
      chunk_q <= '0;
    end else if (pic_start_i) begin
      // A stopped picture can end while the engine still holds chunks of a dropped
      // macroblock, and they must not reach the next picture
      if ((seq_q == SeqDrop) || stale_blocks) begin
        seq_q <= SeqDrop;
      end else begin
        seq_q <= SeqIdle;
      end
      slice_open_q <= 1'b0;
      held_q <= 1'b0;
      skip_run_q <= '0;
      chunk_valid_q <= 1'b0;
    end else begin
      if (chunk_ready) chunk_valid_q <= 1'b0;

      if (chunk_free && mb_stale) begin
        seq_q <= stale_blocks ? SeqDrop : SeqIdle;
      end else if (chunk_free) begin
        case (seq_q)
          SeqIdle: begin
            if (emit_valid) begin
              if (held_stale) begin
                held_q <= 1'b0;
                skip_run_q <= '0;
              end else if (slice_stale) begin
                slice_open_q <= 1'b0;
              end else if (head_stale) begin
                mb_q <= emit_head;
                if (has_blocks(emit_head.mb_type, emit_head.cbp)) seq_q <= SeqDrop;
              end else if (held_q && head_starts && skip_run_q != '0) begin
                // The slice ended in skipped macroblocks, whose run goes with the last one
                chunk_valid_q <= 1'b1;
                chunk_q <= data_chunk('0, ue_code(skip_run_q));
                skip_run_q <= '0;
              end else if (held_q) begin
                chunk_valid_q <= 1'b1;
                chunk_q <= marker_chunk(FieldMbEnd, {13'd0, held_epoch_q, held_addr_q});
                held_q <= 1'b0;
              end else if (head_starts && slice_open_q) begin
                chunk_valid_q <= 1'b1;
                chunk_q <= marker_chunk(FieldSliceEnd, '0);
                slice_open_q <= 1'b0;
              end else begin
                mb_q <= emit_head;
                seq_q <= SeqStart;
              end
            end
          end

          SeqStart: begin
            if (mb_q.token.addr == mb_q.token.slice_first) begin
              chunk_valid_q <= 1'b1;
              chunk_q <= marker_chunk(FieldSliceStart,
                                      {7'd0, mb_q.token.epoch, mb_q.token.qp, mb_q.token.addr});
              slice_open_q <= 1'b1;
              slice_epoch_q <= mb_q.token.epoch;
              skip_run_q <= '0;
            end
            seq_q <= SeqBody;
          end

          SeqBody: begin
            if (mb_q.mb_type == MbPSkip) begin
              skip_run_q <= skip_run_q + RunWidth'(1);
              if (mb_q.token.last) begin
                seq_q <= SeqSkipLast;
              end else begin
                held_q <= 1'b1;
                held_addr_q <= mb_q.token.addr;
                held_epoch_q <= mb_q.token.epoch;
                seq_q <= SeqIdle;
              end
            end else begin
              pairs_left_q <= pair_used;
              seq_q <= SeqHeader;
            end
          end

          SeqHeader: begin
            if (pair_found) begin
              chunk_valid_q <= 1'b1;
              chunk_q <= data_chunk(pair_first[pair_next], pair_second[pair_next]);
            end
            pairs_left_q <= pairs_after;
            if (pairs_after == '0) begin
              skip_run_q <= '0;
              if (mb_q.mb_type == MbIPcm) seq_q <= SeqAlign;
              else if (has_blocks(mb_q.mb_type, mb_q.cbp)) seq_q <= SeqResidual;
              else seq_q <= SeqMbEnd;
            end
          end

          SeqAlign: begin
            // pcm_alignment_zero_bit depends on the slice header length, so kul_nal pads
            chunk_valid_q <= 1'b1;
            chunk_q <= marker_chunk(FieldData, 32'd1);
            seq_q <= SeqResidual;
          end

          SeqResidual: begin
            if (engine_valid) begin
              chunk_valid_q <= 1'b1;
              chunk_q <= engine_chunk;
              if (engine_mb_last) seq_q <= SeqMbEnd;
            end
          end

          SeqSkipLast: begin
            chunk_valid_q <= 1'b1;
            chunk_q <= data_chunk('0, ue_code(skip_run_q));
            skip_run_q <= '0;
            seq_q <= SeqMbEnd;
          end

          SeqMbEnd: begin
            chunk_valid_q <= 1'b1;
            chunk_q <= marker_chunk(FieldMbEnd, {13'd0, mb_q.token.epoch, mb_q.token.addr});
            seq_q <= (mb_q.token.last || ((Cfg.intra_only != 0) &&
                (9'(mb_q.token.x) + 9'd1 == pic_i.width_mbs))) ? SeqSliceEnd : SeqIdle;
          end

          SeqSliceEnd: begin
            chunk_valid_q <= 1'b1;
            chunk_q <= marker_chunk(FieldSliceEnd, '0);
            slice_open_q <= 1'b0;
            seq_q <= SeqIdle;
          end

          default: begin
            if (engine_valid && engine_mb_last) seq_q <= SeqIdle;
          end
        endcase
      end
    end
  end

  assign emit_pop = (seq_q == SeqIdle) && chunk_free && emit_valid && !pic_start_i &&
      !held_stale && !slice_stale && (head_stale || (!held_q && !(head_starts && slice_open_q)));

  kul_ec_pack u_pack (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (pic_start_i),
    .in_valid_i (chunk_valid_q),
    .in_ready_o (chunk_ready),
    .in_i       (chunk_q),
    .out_valid_o(pack_valid),
    .out_ready_i(out_ready_i),
    .out_o      (out_o)
  );

  // The packer clears at the edge that ends the picture start cycle, so a field of the
  // older epoch that it still holds is withdrawn in that cycle rather than handed over
  assign out_valid_o = pack_valid && !pic_start_i;

`ifndef SYNTHESIS
  rec_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(rec_i))
    else $error("kul_ec: record changed under backpressure");
  blk_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_valid_i && !blk_ready_o |=> blk_valid_i && $stable(blk_i))
    else $error("kul_ec: block changed under backpressure");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> pic_start_i || (out_valid_o && $stable(out_o)))
    else $error("kul_ec: field changed under backpressure");
  pcm_blocks_only_for_pcm : assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_q == SeqResidual && engine_valid |-> has_blocks(mb_q.mb_type, mb_q.cbp))
    else $error("kul_ec: residual chunk for a macroblock without blocks");
  skip_in_p_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_q == SeqBody && mb_q.mb_type == MbPSkip |-> pic_i.p_pic)
    else $error("kul_ec: P_Skip in an I picture");
`endif

endmodule
