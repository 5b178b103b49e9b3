// Deblocking filter types and threshold tables
package kul_dbf_pkg;
  import kul_pkg::*;

  localparam int unsigned DbfSlots = 4;
  localparam int unsigned SlotBeats = 32;
  localparam int unsigned MbBeats = 24;
  localparam int unsigned LumaLines = 20;
  localparam int unsigned ChromaLines = 10;

  // What the filter keeps of a macroblock record
  typedef struct packed {
    mb_addr_t addr;
    epoch_t epoch;
    mb_x_t x;
    mb_y_t y;
    logic intra;
    logic transform_8x8;
    logic [15:0] nonzero;
    mv_t [3:0] quad_mv;
    qp_t qp;
  } dbf_info_t;

  // Bottom edge of a macroblock, kept in the line store
  typedef struct packed {
    logic intra;
    logic [3:0] nonzero;
    mv_t [1:0] mv;
    qp_t qp;
  } dbf_above_t;

  // Thresholds of one edge context, tc0 indexed by bS - 1
  typedef struct packed {
    logic [7:0] alpha;
    logic [4:0] beta;
    logic [2:0][4:0] tc0;
  } dbf_thr_t;

  typedef struct packed {
    logic [5:0] index_a;
    logic [5:0] index_b;
  } dbf_index_t;

  // Lines of the filter chains and the tag that travels with each
  typedef logic [LumaLines-1:0][7:0] dbf_luma_vec_t;
  typedef logic [ChromaLines-1:0][7:0] dbf_chroma_vec_t;

  typedef struct packed {
    logic valid;
    logic horz;
    logic [3:0] index;
    logic [11:0][7:0] keep;
  } dbf_tag_t;

  function automatic logic is_intra(input mb_type_e mb_type);
    return (mb_type == MbI4x4) || (mb_type == MbI8x8) || (mb_type == MbI16x16) ||
        (mb_type == MbIPcm);
  endfunction

  // Raster position (4 * row + column) of a 4x4 block given by luma4x4BlkIdx
  function automatic logic [3:0] blk_raster(input logic [3:0] blk);
    return {blk[3], blk[1], blk[2], blk[0]};
  endfunction

  // The record fields of entropy coding are not needed by the filter
  // verilator lint_off UNUSEDSIGNAL
  function automatic dbf_info_t info_from_rec(input mb_rec_t rec);
    dbf_info_t info;
    logic [15:0] nz_blk;
    logic [3:0] nz8;
    info.addr = rec.token.addr;
    info.epoch = rec.token.epoch;
    info.x = rec.token.x;
    info.y = rec.token.y;
    info.intra = is_intra(rec.mb_type);
    info.transform_8x8 = rec.transform_8x8;
    info.qp = rec.qp_dbf;
    for (int b = 0; b < 16; b++) begin
      nz_blk[b] = (rec.luma_tc[b] != '0);
    end
    for (int b8 = 0; b8 < 4; b8++) begin
      nz8[b8] = |nz_blk[4*b8+:4];
    end
    for (int b = 0; b < 16; b++) begin
      info.nonzero[blk_raster(4'(b))] = rec.transform_8x8 ? nz8[b/4] : nz_blk[b];
    end

    // Records carry one vector per 8x8 quadrant
    info.quad_mv = rec.mv;
    return info;
  endfunction

  function automatic dbf_above_t above_from_info(input dbf_info_t info);
    dbf_above_t above;
    above.intra = info.intra;
    above.nonzero = info.nonzero[15:12];
    above.mv = {info.quad_mv[3], info.quad_mv[2]};
    above.qp = info.qp;
    return above;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Table 8-16, alpha' by indexA
  function automatic logic [7:0] alpha_table(input logic [5:0] index);
    case (index)
      6'd16, 6'd17: return 8'd4;
      6'd18: return 8'd5;
      6'd19: return 8'd6;
      6'd20: return 8'd7;
      6'd21: return 8'd8;
      6'd22: return 8'd9;
      6'd23: return 8'd10;
      6'd24: return 8'd12;
      6'd25: return 8'd13;
      6'd26: return 8'd15;
      6'd27: return 8'd17;
      6'd28: return 8'd20;
      6'd29: return 8'd22;
      6'd30: return 8'd25;
      6'd31: return 8'd28;
      6'd32: return 8'd32;
      6'd33: return 8'd36;
      6'd34: return 8'd40;
      6'd35: return 8'd45;
      6'd36: return 8'd50;
      6'd37: return 8'd56;
      6'd38: return 8'd63;
      6'd39: return 8'd71;
      6'd40: return 8'd80;
      6'd41: return 8'd90;
      6'd42: return 8'd101;
      6'd43: return 8'd113;
      6'd44: return 8'd127;
      6'd45: return 8'd144;
      6'd46: return 8'd162;
      6'd47: return 8'd182;
      6'd48: return 8'd203;
      6'd49: return 8'd226;
      6'd50, 6'd51: return 8'd255;
      default: return 8'd0;
    endcase
  endfunction

  // Table 8-16, beta' by indexB
  function automatic logic [4:0] beta_table(input logic [5:0] index);
    if (index < 6'd16) return 5'd0;
    if (index < 6'd19) return 5'd2;
    if (index < 6'd23) return 5'd3;
    if (index < 6'd26) return 5'd4;
    if (index > 6'd51) return 5'd0;
    return 5'((index >> 1) - 6'd7);
  endfunction

  // Table 8-17, tC0' for bS 1, 2 and 3
  function automatic logic [2:0][4:0] tc0_table(input logic [5:0] index);
    case (index)
      6'd17, 6'd18, 6'd19, 6'd20: return {5'd1, 5'd0, 5'd0};
      6'd21, 6'd22: return {5'd1, 5'd1, 5'd0};
      6'd23, 6'd24, 6'd25, 6'd26: return {5'd1, 5'd1, 5'd1};
      6'd27, 6'd28, 6'd29, 6'd30: return {5'd2, 5'd1, 5'd1};
      6'd31, 6'd32: return {5'd3, 5'd2, 5'd1};
      6'd33: return {5'd3, 5'd2, 5'd2};
      6'd34: return {5'd4, 5'd2, 5'd2};
      6'd35, 6'd36: return {5'd4, 5'd3, 5'd2};
      6'd37: return {5'd5, 5'd3, 5'd3};
      6'd38, 6'd39: return {5'd6, 5'd4, 5'd3};
      6'd40: return {5'd7, 5'd5, 5'd4};
      6'd41: return {5'd8, 5'd5, 5'd4};
      6'd42: return {5'd9, 5'd6, 5'd4};
      6'd43: return {5'd10, 5'd7, 5'd5};
      6'd44: return {5'd11, 5'd8, 5'd6};
      6'd45: return {5'd13, 5'd8, 5'd6};
      6'd46: return {5'd14, 5'd10, 5'd7};
      6'd47: return {5'd16, 5'd11, 5'd8};
      6'd48: return {5'd18, 5'd12, 5'd9};
      6'd49: return {5'd20, 5'd13, 5'd10};
      6'd50: return {5'd23, 5'd15, 5'd11};
      6'd51: return {5'd25, 5'd17, 5'd13};
      default: return '0;
    endcase
  endfunction

  function automatic dbf_thr_t thr_from_index(input dbf_index_t index);
    dbf_thr_t thr;
    thr.alpha = alpha_table(index.index_a);
    thr.beta  = beta_table(index.index_b);
    thr.tc0   = tc0_table(index.index_a);
    return thr;
  endfunction

endpackage
