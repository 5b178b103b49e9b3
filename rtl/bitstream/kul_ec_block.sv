// CAVLC code engine. It walks one scanned block at a time through coeff_token, the
// trailing-one signs, the levels, total_zeros and run_before, two codes a cycle, and
// passes I_PCM samples through eight to a cycle. A second stage turns the items into
// codes and a third merges each pair into one chunk for the packer.
module kul_ec_block
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
  import kul_cavlc_tables_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      in_valid_i,
  output logic      in_ready_o,
  input  scan_blk_t in_i,
  output logic      out_valid_o,
  input  logic      out_ready_i,
  output chunk_t    out_o,
  output logic      out_mb_last_o
);

  typedef enum logic [2:0] {
    PhaseToken,
    PhaseLevels,
    PhaseZeros,
    PhaseRuns,
    PhasePcm
  } phase_e;

  typedef enum logic [2:0] {
    ItemNone,
    ItemToken,
    ItemRaw,
    ItemLevel,
    ItemZeros,
    ItemRun
  } item_e;

  typedef struct packed {
    item_e item;
    logic [16:0] level_code;
    logic [2:0] suffix_length;
    logic [3:0] run;
    logic [3:0] zeros_left;
    code_t raw;
  } slot_t;

  typedef struct packed {
    logic [2:0] table_sel;
    logic [4:0] total;
    logic [1:0] ones;
    logic [3:0] zeros;
    logic chroma_dc;
  } block_info_t;

  typedef struct packed {
    slot_t first;
    slot_t second;
    block_info_t info;
    logic mb_last;
  } pair_t;

  scan_blk_t cur_q;
  logic cur_valid_q;
  phase_e phase_q;
  phase_e phase_d;
  logic [4:0] index_q;
  logic [4:0] index_d;
  logic [2:0] suffix_q;
  logic [2:0] suffix_d;
  logic [3:0] zeros_left_q;
  logic [3:0] zeros_left_d;
  logic block_done;
  pair_t pair_d;
  pair_t pair_q;
  logic pair_valid_q;
  code_t code_first_q;
  code_t code_second_q;
  logic code_valid_q;
  logic code_mb_last_q;
  logic advance;

  assign advance = !out_valid_o || out_ready_i;
  assign in_ready_o = advance && (!cur_valid_q || block_done);

  function automatic slot_t level_slot(input level_t level, input logic adjust,
                                       input logic [2:0] suffix_length);
    slot_t slot;
    slot = '0;
    slot.item = ItemLevel;
    slot.level_code = level_code(level, adjust);
    slot.suffix_length = suffix_length;
    return slot;
  endfunction

  function automatic slot_t run_slot(input logic [3:0] run, input logic [3:0] zeros_left);
    slot_t slot;
    slot = '0;
    slot.item = ItemRun;
    slot.run = run;
    slot.zeros_left = zeros_left;
    return slot;
  endfunction

  function automatic slot_t raw_slot(input logic [31:0] bits, input logic [5:0] len);
    slot_t slot;
    slot = '0;
    slot.item = ItemRaw;
    slot.raw = '{bits: bits, len: len};
    return slot;
  endfunction

  // Item selection
  always_comb begin
    logic [2:0] suffix_mid;
    logic [3:0] zeros_mid;
    logic [4:0] next_index;
    logic after_levels_done;

    phase_d = phase_q;
    index_d = index_q;
    suffix_d = suffix_q;
    zeros_left_d = zeros_left_q;
    block_done = 1'b0;
    suffix_mid = '0;
    zeros_mid = '0;
    next_index = '0;
    pair_d = '0;
    pair_d.info.table_sel = cur_q.table_sel;
    pair_d.info.total = cur_q.total;
    pair_d.info.ones = cur_q.ones;
    pair_d.info.zeros = cur_q.zeros;
    pair_d.info.chroma_dc = (cur_q.kind == BlkChromaDc);

    // total_zeros is absent for a full block, and so are the runs when no zero is left
    after_levels_done = cur_q.full;

    case (phase_q)
      PhaseToken: begin
        pair_d.first.item = ItemToken;
        pair_d.second = raw_slot(32'(cur_q.ones_sign >> (2'd3 - cur_q.ones)), 6'(cur_q.ones));
        index_d = 5'(cur_q.ones);
        suffix_d = (cur_q.total > 5'd10 && cur_q.ones < 2'd3) ? 3'd1 : 3'd0;
        zeros_left_d = cur_q.zeros;
        if (cur_q.total == '0) block_done = 1'b1;
        else if (cur_q.total > 5'(cur_q.ones)) phase_d = PhaseLevels;
        else if (!after_levels_done) phase_d = PhaseZeros;
        else block_done = 1'b1;
      end

      PhaseLevels: begin
        pair_d.first = level_slot(cur_q.list[index_q[3:0]],
                                  index_q == 5'(cur_q.ones) && cur_q.ones < 2'd3, suffix_q);
        suffix_mid = next_suffix(suffix_q, cur_q.list[index_q[3:0]]);
        suffix_d = suffix_mid;
        next_index = index_q + 5'd1;
        if (next_index < cur_q.total) begin
          pair_d.second = level_slot(cur_q.list[next_index[3:0]], 1'b0, suffix_mid);
          suffix_d = next_suffix(suffix_mid, cur_q.list[next_index[3:0]]);
          next_index = index_q + 5'd2;
        end
        index_d = next_index;
        if (next_index >= cur_q.total) begin
          if (!after_levels_done) phase_d = PhaseZeros;
          else block_done = 1'b1;
        end
      end

      PhaseZeros: begin
        pair_d.first.item = ItemZeros;
        zeros_mid = zeros_left_q;
        if (cur_q.total > 5'd1 && zeros_left_q != '0) begin
          pair_d.second = run_slot(cur_q.run[0], zeros_left_q);
          zeros_mid = zeros_left_q - cur_q.run[0];
        end
        zeros_left_d = zeros_mid;
        index_d = 5'd1;
        if (cur_q.total > 5'd2 && zeros_mid != '0) phase_d = PhaseRuns;
        else block_done = 1'b1;
      end

      PhaseRuns: begin
        pair_d.first = run_slot(cur_q.run[index_q[3:0]], zeros_left_q);
        zeros_mid = zeros_left_q - cur_q.run[index_q[3:0]];
        next_index = index_q + 5'd1;
        if (next_index + 5'd1 < cur_q.total && zeros_mid != '0) begin
          pair_d.second = run_slot(cur_q.run[next_index[3:0]], zeros_mid);
          zeros_mid = zeros_mid - cur_q.run[next_index[3:0]];
          next_index = index_q + 5'd2;
        end
        zeros_left_d = zeros_mid;
        index_d = next_index;
        if (next_index + 5'd1 >= cur_q.total || zeros_mid == '0) block_done = 1'b1;
      end

      PhasePcm: begin
        pair_d.first = raw_slot({cur_q.list[{index_q[0], 3'd0}][7:0], cur_q.list[{index_q[0], 3'd1}][7:0],
                                 cur_q.list[{index_q[0], 3'd2}][7:0], cur_q.list[{index_q[0], 3'd3}][7:0]},
                                6'd32);
        pair_d.second = raw_slot({cur_q.list[{index_q[0], 3'd4}][7:0], cur_q.list[{index_q[0], 3'd5}][7:0],
                                  cur_q.list[{index_q[0], 3'd6}][7:0], cur_q.list[{index_q[0], 3'd7}][7:0]},
                                 6'd32);
        index_d = index_q + 5'd1;
        if (index_q[0]) block_done = 1'b1;
      end

      default: block_done = 1'b1;
    endcase

    pair_d.mb_last = block_done && cur_q.mb_last;
  end

  // Block and walk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      phase_q <= PhaseToken;
      index_q <= '0;
      suffix_q <= '0;
      zeros_left_q <= '0;
    end else if (advance) begin
      if (!cur_valid_q || block_done) begin
        cur_valid_q <= in_valid_i;
        if (in_valid_i) cur_q <= in_i;
        phase_q <= (in_i.kind == BlkPcm) ? PhasePcm : PhaseToken;
        index_q <= '0;
      end else begin
        phase_q <= phase_d;
        index_q <= index_d;
      end
      suffix_q <= suffix_d;
      zeros_left_q <= zeros_left_d;
    end
  end

  // Items to codes
  function automatic code_t slot_code(input slot_t slot, input block_info_t pair);
    vlc_t vlc;
    case (slot.item)
      ItemToken: begin
        vlc = coeff_token(token_table_e'(pair.table_sel), pair.total, pair.ones);
        return '{bits: 32'(vlc.bits), len: 6'(vlc.len)};
      end
      ItemRaw: return slot.raw;
      ItemLevel: return level_vlc(slot.level_code, slot.suffix_length);
      ItemZeros: begin
        if (pair.chroma_dc) vlc = total_zeros_dc(pair.total[1:0], pair.zeros[1:0]);
        else vlc = total_zeros(pair.total[3:0], pair.zeros);
        return '{bits: 32'(vlc.bits), len: 6'(vlc.len)};
      end
      ItemRun: begin
        vlc = run_before(slot.zeros_left, slot.run);
        return '{bits: 32'(vlc.bits), len: 6'(vlc.len)};
      end
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_q <= '0;
      code_valid_q <= 1'b0;
      code_first_q <= '0;
      code_second_q <= '0;
      code_mb_last_q <= 1'b0;
      out_valid_o <= 1'b0;
      out_o <= '0;
      out_mb_last_o <= 1'b0;
    end else if (advance) begin
      pair_valid_q <= cur_valid_q;
      pair_q <= pair_d;
      code_valid_q <= pair_valid_q;
      code_first_q <= slot_code(pair_q.first, pair_q.info);
      code_second_q <= slot_code(pair_q.second, pair_q.info);
      code_mb_last_q <= pair_q.mb_last;
      out_valid_o <= code_valid_q;
      out_o.marker <= 1'b0;
      out_o.kind <= FieldData;
      out_o.marker_bits <= '0;
      out_o.bits <= (ChunkWidth'(code_first_q.bits) << code_second_q.len) |
          ChunkWidth'(code_second_q.bits);
      out_o.len <= ChunkLenWidth'(code_first_q.len) + ChunkLenWidth'(code_second_q.len);
      out_mb_last_o <= code_mb_last_q;
    end
  end

`ifndef SYNTHESIS
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
    else $error("kul_ec_block: chunk changed under backpressure");
  total_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid_q && cur_q.kind != BlkPcm |-> cur_q.total <= 5'd16)
    else $error("kul_ec_block: TotalCoeff above 16");
  zeros_never_wrap : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid_q && phase_q == PhaseRuns |-> zeros_left_q <= cur_q.zeros)
    else $error("kul_ec_block: zerosLeft wrapped");
`endif

endmodule
