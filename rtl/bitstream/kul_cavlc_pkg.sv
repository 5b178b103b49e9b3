// CAVLC code tables (ITU-T H.264 clause 9.2, Tables 9-5, 9-7, 9-8, 9-9 and 9-10) and the
// coded_block_pattern mapping of Table 9-4 for chroma format 1. The case tables were
// generated from the standard's figures.
package kul_cavlc_pkg;

  localparam int unsigned VlcWidth = 16;

  typedef struct packed {
    logic [VlcWidth-1:0] bits;
    logic [4:0] len;
  } vlc_t;

  // coeff_token table selected by nC
  typedef enum logic [2:0] {
    TokenNc0 = 3'd0,
    TokenNc2 = 3'd1,
    TokenNc4 = 3'd2,
    TokenNc8 = 3'd3,
    TokenChromaDc = 3'd4
  } token_table_e;

  // Code of up to 32 significant bits. A longer code has leading zeros above them.
  typedef struct packed {
    logic [31:0] bits;
    logic [5:0] len;
  } code_t;

  localparam int unsigned ChunkWidth = 72;
  localparam int unsigned ChunkLenWidth = 7;

  // Two codes merged, or a marker that passes to kul_nal as its own field
  typedef struct packed {
    logic marker;
    kul_pkg::field_kind_e kind;
    logic [31:0] marker_bits;
    logic [ChunkWidth-1:0] bits;
    logic [ChunkLenWidth-1:0] len;
  } chunk_t;

  // Block after the scan, ready for the code engine
  typedef struct packed {
    kul_pkg::blk_kind_e kind;
    logic mb_last;
    logic [2:0] table_sel;
    logic [4:0] total;
    logic [1:0] ones;
    logic [2:0] ones_sign;
    logic [3:0] zeros;
    logic full;
    kul_pkg::level_t [15:0] list;
    logic [15:0][3:0] run;
  } scan_blk_t;

  function automatic token_table_e token_table(input logic signed [5:0] nc);
    if (nc < 0) return TokenChromaDc;
    if (nc < 2) return TokenNc0;
    if (nc < 4) return TokenNc2;
    if (nc < 8) return TokenNc4;
    return TokenNc8;
  endfunction

  // Table 9-5, keyed by table, TotalCoeff and TrailingOnes
  function automatic vlc_t coeff_token(input token_table_e table_sel, input logic [4:0] total,
                                      input logic [1:0] ones);
    if (table_sel == TokenNc8) begin
      if (total == '0) return '{bits: 16'h0003, len: 5'd6};
      return '{bits: VlcWidth'({4'(total - 5'd1), ones}), len: 5'd6};
    end
    case ({table_sel, total, ones})
      {TokenNc0, 5'd0, 2'd0}: return '{bits: 16'h0001, len: 5'd1};
      {TokenNc0, 5'd1, 2'd0}: return '{bits: 16'h0005, len: 5'd6};
      {TokenNc0, 5'd1, 2'd1}: return '{bits: 16'h0001, len: 5'd2};
      {TokenNc0, 5'd2, 2'd0}: return '{bits: 16'h0007, len: 5'd8};
      {TokenNc0, 5'd2, 2'd1}: return '{bits: 16'h0004, len: 5'd6};
      {TokenNc0, 5'd2, 2'd2}: return '{bits: 16'h0001, len: 5'd3};
      {TokenNc0, 5'd3, 2'd0}: return '{bits: 16'h0007, len: 5'd9};
      {TokenNc0, 5'd3, 2'd1}: return '{bits: 16'h0006, len: 5'd8};
      {TokenNc0, 5'd3, 2'd2}: return '{bits: 16'h0005, len: 5'd7};
      {TokenNc0, 5'd3, 2'd3}: return '{bits: 16'h0003, len: 5'd5};
      {TokenNc0, 5'd4, 2'd0}: return '{bits: 16'h0007, len: 5'd10};
      {TokenNc0, 5'd4, 2'd1}: return '{bits: 16'h0006, len: 5'd9};
      {TokenNc0, 5'd4, 2'd2}: return '{bits: 16'h0005, len: 5'd8};
      {TokenNc0, 5'd4, 2'd3}: return '{bits: 16'h0003, len: 5'd6};
      {TokenNc0, 5'd5, 2'd0}: return '{bits: 16'h0007, len: 5'd11};
      {TokenNc0, 5'd5, 2'd1}: return '{bits: 16'h0006, len: 5'd10};
      {TokenNc0, 5'd5, 2'd2}: return '{bits: 16'h0005, len: 5'd9};
      {TokenNc0, 5'd5, 2'd3}: return '{bits: 16'h0004, len: 5'd7};
      {TokenNc0, 5'd6, 2'd0}: return '{bits: 16'h000f, len: 5'd13};
      {TokenNc0, 5'd6, 2'd1}: return '{bits: 16'h0006, len: 5'd11};
      {TokenNc0, 5'd6, 2'd2}: return '{bits: 16'h0005, len: 5'd10};
      {TokenNc0, 5'd6, 2'd3}: return '{bits: 16'h0004, len: 5'd8};
      {TokenNc0, 5'd7, 2'd0}: return '{bits: 16'h000b, len: 5'd13};
      {TokenNc0, 5'd7, 2'd1}: return '{bits: 16'h000e, len: 5'd13};
      {TokenNc0, 5'd7, 2'd2}: return '{bits: 16'h0005, len: 5'd11};
      {TokenNc0, 5'd7, 2'd3}: return '{bits: 16'h0004, len: 5'd9};
      {TokenNc0, 5'd8, 2'd0}: return '{bits: 16'h0008, len: 5'd13};
      {TokenNc0, 5'd8, 2'd1}: return '{bits: 16'h000a, len: 5'd13};
      {TokenNc0, 5'd8, 2'd2}: return '{bits: 16'h000d, len: 5'd13};
      {TokenNc0, 5'd8, 2'd3}: return '{bits: 16'h0004, len: 5'd10};
      {TokenNc0, 5'd9, 2'd0}: return '{bits: 16'h000f, len: 5'd14};
      {TokenNc0, 5'd9, 2'd1}: return '{bits: 16'h000e, len: 5'd14};
      {TokenNc0, 5'd9, 2'd2}: return '{bits: 16'h0009, len: 5'd13};
      {TokenNc0, 5'd9, 2'd3}: return '{bits: 16'h0004, len: 5'd11};
      {TokenNc0, 5'd10, 2'd0}: return '{bits: 16'h000b, len: 5'd14};
      {TokenNc0, 5'd10, 2'd1}: return '{bits: 16'h000a, len: 5'd14};
      {TokenNc0, 5'd10, 2'd2}: return '{bits: 16'h000d, len: 5'd14};
      {TokenNc0, 5'd10, 2'd3}: return '{bits: 16'h000c, len: 5'd13};
      {TokenNc0, 5'd11, 2'd0}: return '{bits: 16'h000f, len: 5'd15};
      {TokenNc0, 5'd11, 2'd1}: return '{bits: 16'h000e, len: 5'd15};
      {TokenNc0, 5'd11, 2'd2}: return '{bits: 16'h0009, len: 5'd14};
      {TokenNc0, 5'd11, 2'd3}: return '{bits: 16'h000c, len: 5'd14};
      {TokenNc0, 5'd12, 2'd0}: return '{bits: 16'h000b, len: 5'd15};
      {TokenNc0, 5'd12, 2'd1}: return '{bits: 16'h000a, len: 5'd15};
      {TokenNc0, 5'd12, 2'd2}: return '{bits: 16'h000d, len: 5'd15};
      {TokenNc0, 5'd12, 2'd3}: return '{bits: 16'h0008, len: 5'd14};
      {TokenNc0, 5'd13, 2'd0}: return '{bits: 16'h000f, len: 5'd16};
      {TokenNc0, 5'd13, 2'd1}: return '{bits: 16'h0001, len: 5'd15};
      {TokenNc0, 5'd13, 2'd2}: return '{bits: 16'h0009, len: 5'd15};
      {TokenNc0, 5'd13, 2'd3}: return '{bits: 16'h000c, len: 5'd15};
      {TokenNc0, 5'd14, 2'd0}: return '{bits: 16'h000b, len: 5'd16};
      {TokenNc0, 5'd14, 2'd1}: return '{bits: 16'h000e, len: 5'd16};
      {TokenNc0, 5'd14, 2'd2}: return '{bits: 16'h000d, len: 5'd16};
      {TokenNc0, 5'd14, 2'd3}: return '{bits: 16'h0008, len: 5'd15};
      {TokenNc0, 5'd15, 2'd0}: return '{bits: 16'h0007, len: 5'd16};
      {TokenNc0, 5'd15, 2'd1}: return '{bits: 16'h000a, len: 5'd16};
      {TokenNc0, 5'd15, 2'd2}: return '{bits: 16'h0009, len: 5'd16};
      {TokenNc0, 5'd15, 2'd3}: return '{bits: 16'h000c, len: 5'd16};
      {TokenNc0, 5'd16, 2'd0}: return '{bits: 16'h0004, len: 5'd16};
      {TokenNc0, 5'd16, 2'd1}: return '{bits: 16'h0006, len: 5'd16};
      {TokenNc0, 5'd16, 2'd2}: return '{bits: 16'h0005, len: 5'd16};
      {TokenNc0, 5'd16, 2'd3}: return '{bits: 16'h0008, len: 5'd16};
      {TokenNc2, 5'd0, 2'd0}: return '{bits: 16'h0003, len: 5'd2};
      {TokenNc2, 5'd1, 2'd0}: return '{bits: 16'h000b, len: 5'd6};
      {TokenNc2, 5'd1, 2'd1}: return '{bits: 16'h0002, len: 5'd2};
      {TokenNc2, 5'd2, 2'd0}: return '{bits: 16'h0007, len: 5'd6};
      {TokenNc2, 5'd2, 2'd1}: return '{bits: 16'h0007, len: 5'd5};
      {TokenNc2, 5'd2, 2'd2}: return '{bits: 16'h0003, len: 5'd3};
      {TokenNc2, 5'd3, 2'd0}: return '{bits: 16'h0007, len: 5'd7};
      {TokenNc2, 5'd3, 2'd1}: return '{bits: 16'h000a, len: 5'd6};
      {TokenNc2, 5'd3, 2'd2}: return '{bits: 16'h0009, len: 5'd6};
      {TokenNc2, 5'd3, 2'd3}: return '{bits: 16'h0005, len: 5'd4};
      {TokenNc2, 5'd4, 2'd0}: return '{bits: 16'h0007, len: 5'd8};
      {TokenNc2, 5'd4, 2'd1}: return '{bits: 16'h0006, len: 5'd6};
      {TokenNc2, 5'd4, 2'd2}: return '{bits: 16'h0005, len: 5'd6};
      {TokenNc2, 5'd4, 2'd3}: return '{bits: 16'h0004, len: 5'd4};
      {TokenNc2, 5'd5, 2'd0}: return '{bits: 16'h0004, len: 5'd8};
      {TokenNc2, 5'd5, 2'd1}: return '{bits: 16'h0006, len: 5'd7};
      {TokenNc2, 5'd5, 2'd2}: return '{bits: 16'h0005, len: 5'd7};
      {TokenNc2, 5'd5, 2'd3}: return '{bits: 16'h0006, len: 5'd5};
      {TokenNc2, 5'd6, 2'd0}: return '{bits: 16'h0007, len: 5'd9};
      {TokenNc2, 5'd6, 2'd1}: return '{bits: 16'h0006, len: 5'd8};
      {TokenNc2, 5'd6, 2'd2}: return '{bits: 16'h0005, len: 5'd8};
      {TokenNc2, 5'd6, 2'd3}: return '{bits: 16'h0008, len: 5'd6};
      {TokenNc2, 5'd7, 2'd0}: return '{bits: 16'h000f, len: 5'd11};
      {TokenNc2, 5'd7, 2'd1}: return '{bits: 16'h0006, len: 5'd9};
      {TokenNc2, 5'd7, 2'd2}: return '{bits: 16'h0005, len: 5'd9};
      {TokenNc2, 5'd7, 2'd3}: return '{bits: 16'h0004, len: 5'd6};
      {TokenNc2, 5'd8, 2'd0}: return '{bits: 16'h000b, len: 5'd11};
      {TokenNc2, 5'd8, 2'd1}: return '{bits: 16'h000e, len: 5'd11};
      {TokenNc2, 5'd8, 2'd2}: return '{bits: 16'h000d, len: 5'd11};
      {TokenNc2, 5'd8, 2'd3}: return '{bits: 16'h0004, len: 5'd7};
      {TokenNc2, 5'd9, 2'd0}: return '{bits: 16'h000f, len: 5'd12};
      {TokenNc2, 5'd9, 2'd1}: return '{bits: 16'h000a, len: 5'd11};
      {TokenNc2, 5'd9, 2'd2}: return '{bits: 16'h0009, len: 5'd11};
      {TokenNc2, 5'd9, 2'd3}: return '{bits: 16'h0004, len: 5'd9};
      {TokenNc2, 5'd10, 2'd0}: return '{bits: 16'h000b, len: 5'd12};
      {TokenNc2, 5'd10, 2'd1}: return '{bits: 16'h000e, len: 5'd12};
      {TokenNc2, 5'd10, 2'd2}: return '{bits: 16'h000d, len: 5'd12};
      {TokenNc2, 5'd10, 2'd3}: return '{bits: 16'h000c, len: 5'd11};
      {TokenNc2, 5'd11, 2'd0}: return '{bits: 16'h0008, len: 5'd12};
      {TokenNc2, 5'd11, 2'd1}: return '{bits: 16'h000a, len: 5'd12};
      {TokenNc2, 5'd11, 2'd2}: return '{bits: 16'h0009, len: 5'd12};
      {TokenNc2, 5'd11, 2'd3}: return '{bits: 16'h0008, len: 5'd11};
      {TokenNc2, 5'd12, 2'd0}: return '{bits: 16'h000f, len: 5'd13};
      {TokenNc2, 5'd12, 2'd1}: return '{bits: 16'h000e, len: 5'd13};
      {TokenNc2, 5'd12, 2'd2}: return '{bits: 16'h000d, len: 5'd13};
      {TokenNc2, 5'd12, 2'd3}: return '{bits: 16'h000c, len: 5'd12};
      {TokenNc2, 5'd13, 2'd0}: return '{bits: 16'h000b, len: 5'd13};
      {TokenNc2, 5'd13, 2'd1}: return '{bits: 16'h000a, len: 5'd13};
      {TokenNc2, 5'd13, 2'd2}: return '{bits: 16'h0009, len: 5'd13};
      {TokenNc2, 5'd13, 2'd3}: return '{bits: 16'h000c, len: 5'd13};
      {TokenNc2, 5'd14, 2'd0}: return '{bits: 16'h0007, len: 5'd13};
      {TokenNc2, 5'd14, 2'd1}: return '{bits: 16'h000b, len: 5'd14};
      {TokenNc2, 5'd14, 2'd2}: return '{bits: 16'h0006, len: 5'd13};
      {TokenNc2, 5'd14, 2'd3}: return '{bits: 16'h0008, len: 5'd13};
      {TokenNc2, 5'd15, 2'd0}: return '{bits: 16'h0009, len: 5'd14};
      {TokenNc2, 5'd15, 2'd1}: return '{bits: 16'h0008, len: 5'd14};
      {TokenNc2, 5'd15, 2'd2}: return '{bits: 16'h000a, len: 5'd14};
      {TokenNc2, 5'd15, 2'd3}: return '{bits: 16'h0001, len: 5'd13};
      {TokenNc2, 5'd16, 2'd0}: return '{bits: 16'h0007, len: 5'd14};
      {TokenNc2, 5'd16, 2'd1}: return '{bits: 16'h0006, len: 5'd14};
      {TokenNc2, 5'd16, 2'd2}: return '{bits: 16'h0005, len: 5'd14};
      {TokenNc2, 5'd16, 2'd3}: return '{bits: 16'h0004, len: 5'd14};
      {TokenNc4, 5'd0, 2'd0}: return '{bits: 16'h000f, len: 5'd4};
      {TokenNc4, 5'd1, 2'd0}: return '{bits: 16'h000f, len: 5'd6};
      {TokenNc4, 5'd1, 2'd1}: return '{bits: 16'h000e, len: 5'd4};
      {TokenNc4, 5'd2, 2'd0}: return '{bits: 16'h000b, len: 5'd6};
      {TokenNc4, 5'd2, 2'd1}: return '{bits: 16'h000f, len: 5'd5};
      {TokenNc4, 5'd2, 2'd2}: return '{bits: 16'h000d, len: 5'd4};
      {TokenNc4, 5'd3, 2'd0}: return '{bits: 16'h0008, len: 5'd6};
      {TokenNc4, 5'd3, 2'd1}: return '{bits: 16'h000c, len: 5'd5};
      {TokenNc4, 5'd3, 2'd2}: return '{bits: 16'h000e, len: 5'd5};
      {TokenNc4, 5'd3, 2'd3}: return '{bits: 16'h000c, len: 5'd4};
      {TokenNc4, 5'd4, 2'd0}: return '{bits: 16'h000f, len: 5'd7};
      {TokenNc4, 5'd4, 2'd1}: return '{bits: 16'h000a, len: 5'd5};
      {TokenNc4, 5'd4, 2'd2}: return '{bits: 16'h000b, len: 5'd5};
      {TokenNc4, 5'd4, 2'd3}: return '{bits: 16'h000b, len: 5'd4};
      {TokenNc4, 5'd5, 2'd0}: return '{bits: 16'h000b, len: 5'd7};
      {TokenNc4, 5'd5, 2'd1}: return '{bits: 16'h0008, len: 5'd5};
      {TokenNc4, 5'd5, 2'd2}: return '{bits: 16'h0009, len: 5'd5};
      {TokenNc4, 5'd5, 2'd3}: return '{bits: 16'h000a, len: 5'd4};
      {TokenNc4, 5'd6, 2'd0}: return '{bits: 16'h0009, len: 5'd7};
      {TokenNc4, 5'd6, 2'd1}: return '{bits: 16'h000e, len: 5'd6};
      {TokenNc4, 5'd6, 2'd2}: return '{bits: 16'h000d, len: 5'd6};
      {TokenNc4, 5'd6, 2'd3}: return '{bits: 16'h0009, len: 5'd4};
      {TokenNc4, 5'd7, 2'd0}: return '{bits: 16'h0008, len: 5'd7};
      {TokenNc4, 5'd7, 2'd1}: return '{bits: 16'h000a, len: 5'd6};
      {TokenNc4, 5'd7, 2'd2}: return '{bits: 16'h0009, len: 5'd6};
      {TokenNc4, 5'd7, 2'd3}: return '{bits: 16'h0008, len: 5'd4};
      {TokenNc4, 5'd8, 2'd0}: return '{bits: 16'h000f, len: 5'd8};
      {TokenNc4, 5'd8, 2'd1}: return '{bits: 16'h000e, len: 5'd7};
      {TokenNc4, 5'd8, 2'd2}: return '{bits: 16'h000d, len: 5'd7};
      {TokenNc4, 5'd8, 2'd3}: return '{bits: 16'h000d, len: 5'd5};
      {TokenNc4, 5'd9, 2'd0}: return '{bits: 16'h000b, len: 5'd8};
      {TokenNc4, 5'd9, 2'd1}: return '{bits: 16'h000e, len: 5'd8};
      {TokenNc4, 5'd9, 2'd2}: return '{bits: 16'h000a, len: 5'd7};
      {TokenNc4, 5'd9, 2'd3}: return '{bits: 16'h000c, len: 5'd6};
      {TokenNc4, 5'd10, 2'd0}: return '{bits: 16'h000f, len: 5'd9};
      {TokenNc4, 5'd10, 2'd1}: return '{bits: 16'h000a, len: 5'd8};
      {TokenNc4, 5'd10, 2'd2}: return '{bits: 16'h000d, len: 5'd8};
      {TokenNc4, 5'd10, 2'd3}: return '{bits: 16'h000c, len: 5'd7};
      {TokenNc4, 5'd11, 2'd0}: return '{bits: 16'h000b, len: 5'd9};
      {TokenNc4, 5'd11, 2'd1}: return '{bits: 16'h000e, len: 5'd9};
      {TokenNc4, 5'd11, 2'd2}: return '{bits: 16'h0009, len: 5'd8};
      {TokenNc4, 5'd11, 2'd3}: return '{bits: 16'h000c, len: 5'd8};
      {TokenNc4, 5'd12, 2'd0}: return '{bits: 16'h0008, len: 5'd9};
      {TokenNc4, 5'd12, 2'd1}: return '{bits: 16'h000a, len: 5'd9};
      {TokenNc4, 5'd12, 2'd2}: return '{bits: 16'h000d, len: 5'd9};
      {TokenNc4, 5'd12, 2'd3}: return '{bits: 16'h0008, len: 5'd8};
      {TokenNc4, 5'd13, 2'd0}: return '{bits: 16'h000d, len: 5'd10};
      {TokenNc4, 5'd13, 2'd1}: return '{bits: 16'h0007, len: 5'd9};
      {TokenNc4, 5'd13, 2'd2}: return '{bits: 16'h0009, len: 5'd9};
      {TokenNc4, 5'd13, 2'd3}: return '{bits: 16'h000c, len: 5'd9};
      {TokenNc4, 5'd14, 2'd0}: return '{bits: 16'h0009, len: 5'd10};
      {TokenNc4, 5'd14, 2'd1}: return '{bits: 16'h000c, len: 5'd10};
      {TokenNc4, 5'd14, 2'd2}: return '{bits: 16'h000b, len: 5'd10};
      {TokenNc4, 5'd14, 2'd3}: return '{bits: 16'h000a, len: 5'd10};
      {TokenNc4, 5'd15, 2'd0}: return '{bits: 16'h0005, len: 5'd10};
      {TokenNc4, 5'd15, 2'd1}: return '{bits: 16'h0008, len: 5'd10};
      {TokenNc4, 5'd15, 2'd2}: return '{bits: 16'h0007, len: 5'd10};
      {TokenNc4, 5'd15, 2'd3}: return '{bits: 16'h0006, len: 5'd10};
      {TokenNc4, 5'd16, 2'd0}: return '{bits: 16'h0001, len: 5'd10};
      {TokenNc4, 5'd16, 2'd1}: return '{bits: 16'h0004, len: 5'd10};
      {TokenNc4, 5'd16, 2'd2}: return '{bits: 16'h0003, len: 5'd10};
      {TokenNc4, 5'd16, 2'd3}: return '{bits: 16'h0002, len: 5'd10};
      {TokenChromaDc, 5'd0, 2'd0}: return '{bits: 16'h0001, len: 5'd2};
      {TokenChromaDc, 5'd1, 2'd0}: return '{bits: 16'h0007, len: 5'd6};
      {TokenChromaDc, 5'd1, 2'd1}: return '{bits: 16'h0001, len: 5'd1};
      {TokenChromaDc, 5'd2, 2'd0}: return '{bits: 16'h0004, len: 5'd6};
      {TokenChromaDc, 5'd2, 2'd1}: return '{bits: 16'h0006, len: 5'd6};
      {TokenChromaDc, 5'd2, 2'd2}: return '{bits: 16'h0001, len: 5'd3};
      {TokenChromaDc, 5'd3, 2'd0}: return '{bits: 16'h0003, len: 5'd6};
      {TokenChromaDc, 5'd3, 2'd1}: return '{bits: 16'h0003, len: 5'd7};
      {TokenChromaDc, 5'd3, 2'd2}: return '{bits: 16'h0002, len: 5'd7};
      {TokenChromaDc, 5'd3, 2'd3}: return '{bits: 16'h0005, len: 5'd6};
      {TokenChromaDc, 5'd4, 2'd0}: return '{bits: 16'h0002, len: 5'd6};
      {TokenChromaDc, 5'd4, 2'd1}: return '{bits: 16'h0003, len: 5'd8};
      {TokenChromaDc, 5'd4, 2'd2}: return '{bits: 16'h0002, len: 5'd8};
      {TokenChromaDc, 5'd4, 2'd3}: return '{bits: 16'h0000, len: 5'd7};
      default: return '0;
    endcase
  endfunction

  // Tables 9-7 and 9-8, total_zeros of 4x4 blocks
  function automatic vlc_t total_zeros(input logic [3:0] total, input logic [3:0] zeros);
    case ({total, zeros})
      {4'd1, 4'd0}: return '{bits: 16'h0001, len: 5'd1};
      {4'd1, 4'd1}: return '{bits: 16'h0003, len: 5'd3};
      {4'd1, 4'd2}: return '{bits: 16'h0002, len: 5'd3};
      {4'd1, 4'd3}: return '{bits: 16'h0003, len: 5'd4};
      {4'd1, 4'd4}: return '{bits: 16'h0002, len: 5'd4};
      {4'd1, 4'd5}: return '{bits: 16'h0003, len: 5'd5};
      {4'd1, 4'd6}: return '{bits: 16'h0002, len: 5'd5};
      {4'd1, 4'd7}: return '{bits: 16'h0003, len: 5'd6};
      {4'd1, 4'd8}: return '{bits: 16'h0002, len: 5'd6};
      {4'd1, 4'd9}: return '{bits: 16'h0003, len: 5'd7};
      {4'd1, 4'd10}: return '{bits: 16'h0002, len: 5'd7};
      {4'd1, 4'd11}: return '{bits: 16'h0003, len: 5'd8};
      {4'd1, 4'd12}: return '{bits: 16'h0002, len: 5'd8};
      {4'd1, 4'd13}: return '{bits: 16'h0003, len: 5'd9};
      {4'd1, 4'd14}: return '{bits: 16'h0002, len: 5'd9};
      {4'd1, 4'd15}: return '{bits: 16'h0001, len: 5'd9};
      {4'd2, 4'd0}: return '{bits: 16'h0007, len: 5'd3};
      {4'd2, 4'd1}: return '{bits: 16'h0006, len: 5'd3};
      {4'd2, 4'd2}: return '{bits: 16'h0005, len: 5'd3};
      {4'd2, 4'd3}: return '{bits: 16'h0004, len: 5'd3};
      {4'd2, 4'd4}: return '{bits: 16'h0003, len: 5'd3};
      {4'd2, 4'd5}: return '{bits: 16'h0005, len: 5'd4};
      {4'd2, 4'd6}: return '{bits: 16'h0004, len: 5'd4};
      {4'd2, 4'd7}: return '{bits: 16'h0003, len: 5'd4};
      {4'd2, 4'd8}: return '{bits: 16'h0002, len: 5'd4};
      {4'd2, 4'd9}: return '{bits: 16'h0003, len: 5'd5};
      {4'd2, 4'd10}: return '{bits: 16'h0002, len: 5'd5};
      {4'd2, 4'd11}: return '{bits: 16'h0003, len: 5'd6};
      {4'd2, 4'd12}: return '{bits: 16'h0002, len: 5'd6};
      {4'd2, 4'd13}: return '{bits: 16'h0001, len: 5'd6};
      {4'd2, 4'd14}: return '{bits: 16'h0000, len: 5'd6};
      {4'd3, 4'd0}: return '{bits: 16'h0005, len: 5'd4};
      {4'd3, 4'd1}: return '{bits: 16'h0007, len: 5'd3};
      {4'd3, 4'd2}: return '{bits: 16'h0006, len: 5'd3};
      {4'd3, 4'd3}: return '{bits: 16'h0005, len: 5'd3};
      {4'd3, 4'd4}: return '{bits: 16'h0004, len: 5'd4};
      {4'd3, 4'd5}: return '{bits: 16'h0003, len: 5'd4};
      {4'd3, 4'd6}: return '{bits: 16'h0004, len: 5'd3};
      {4'd3, 4'd7}: return '{bits: 16'h0003, len: 5'd3};
      {4'd3, 4'd8}: return '{bits: 16'h0002, len: 5'd4};
      {4'd3, 4'd9}: return '{bits: 16'h0003, len: 5'd5};
      {4'd3, 4'd10}: return '{bits: 16'h0002, len: 5'd5};
      {4'd3, 4'd11}: return '{bits: 16'h0001, len: 5'd6};
      {4'd3, 4'd12}: return '{bits: 16'h0001, len: 5'd5};
      {4'd3, 4'd13}: return '{bits: 16'h0000, len: 5'd6};
      {4'd4, 4'd0}: return '{bits: 16'h0003, len: 5'd5};
      {4'd4, 4'd1}: return '{bits: 16'h0007, len: 5'd3};
      {4'd4, 4'd2}: return '{bits: 16'h0005, len: 5'd4};
      {4'd4, 4'd3}: return '{bits: 16'h0004, len: 5'd4};
      {4'd4, 4'd4}: return '{bits: 16'h0006, len: 5'd3};
      {4'd4, 4'd5}: return '{bits: 16'h0005, len: 5'd3};
      {4'd4, 4'd6}: return '{bits: 16'h0004, len: 5'd3};
      {4'd4, 4'd7}: return '{bits: 16'h0003, len: 5'd4};
      {4'd4, 4'd8}: return '{bits: 16'h0003, len: 5'd3};
      {4'd4, 4'd9}: return '{bits: 16'h0002, len: 5'd4};
      {4'd4, 4'd10}: return '{bits: 16'h0002, len: 5'd5};
      {4'd4, 4'd11}: return '{bits: 16'h0001, len: 5'd5};
      {4'd4, 4'd12}: return '{bits: 16'h0000, len: 5'd5};
      {4'd5, 4'd0}: return '{bits: 16'h0005, len: 5'd4};
      {4'd5, 4'd1}: return '{bits: 16'h0004, len: 5'd4};
      {4'd5, 4'd2}: return '{bits: 16'h0003, len: 5'd4};
      {4'd5, 4'd3}: return '{bits: 16'h0007, len: 5'd3};
      {4'd5, 4'd4}: return '{bits: 16'h0006, len: 5'd3};
      {4'd5, 4'd5}: return '{bits: 16'h0005, len: 5'd3};
      {4'd5, 4'd6}: return '{bits: 16'h0004, len: 5'd3};
      {4'd5, 4'd7}: return '{bits: 16'h0003, len: 5'd3};
      {4'd5, 4'd8}: return '{bits: 16'h0002, len: 5'd4};
      {4'd5, 4'd9}: return '{bits: 16'h0001, len: 5'd5};
      {4'd5, 4'd10}: return '{bits: 16'h0001, len: 5'd4};
      {4'd5, 4'd11}: return '{bits: 16'h0000, len: 5'd5};
      {4'd6, 4'd0}: return '{bits: 16'h0001, len: 5'd6};
      {4'd6, 4'd1}: return '{bits: 16'h0001, len: 5'd5};
      {4'd6, 4'd2}: return '{bits: 16'h0007, len: 5'd3};
      {4'd6, 4'd3}: return '{bits: 16'h0006, len: 5'd3};
      {4'd6, 4'd4}: return '{bits: 16'h0005, len: 5'd3};
      {4'd6, 4'd5}: return '{bits: 16'h0004, len: 5'd3};
      {4'd6, 4'd6}: return '{bits: 16'h0003, len: 5'd3};
      {4'd6, 4'd7}: return '{bits: 16'h0002, len: 5'd3};
      {4'd6, 4'd8}: return '{bits: 16'h0001, len: 5'd4};
      {4'd6, 4'd9}: return '{bits: 16'h0001, len: 5'd3};
      {4'd6, 4'd10}: return '{bits: 16'h0000, len: 5'd6};
      {4'd7, 4'd0}: return '{bits: 16'h0001, len: 5'd6};
      {4'd7, 4'd1}: return '{bits: 16'h0001, len: 5'd5};
      {4'd7, 4'd2}: return '{bits: 16'h0005, len: 5'd3};
      {4'd7, 4'd3}: return '{bits: 16'h0004, len: 5'd3};
      {4'd7, 4'd4}: return '{bits: 16'h0003, len: 5'd3};
      {4'd7, 4'd5}: return '{bits: 16'h0003, len: 5'd2};
      {4'd7, 4'd6}: return '{bits: 16'h0002, len: 5'd3};
      {4'd7, 4'd7}: return '{bits: 16'h0001, len: 5'd4};
      {4'd7, 4'd8}: return '{bits: 16'h0001, len: 5'd3};
      {4'd7, 4'd9}: return '{bits: 16'h0000, len: 5'd6};
      {4'd8, 4'd0}: return '{bits: 16'h0001, len: 5'd6};
      {4'd8, 4'd1}: return '{bits: 16'h0001, len: 5'd4};
      {4'd8, 4'd2}: return '{bits: 16'h0001, len: 5'd5};
      {4'd8, 4'd3}: return '{bits: 16'h0003, len: 5'd3};
      {4'd8, 4'd4}: return '{bits: 16'h0003, len: 5'd2};
      {4'd8, 4'd5}: return '{bits: 16'h0002, len: 5'd2};
      {4'd8, 4'd6}: return '{bits: 16'h0002, len: 5'd3};
      {4'd8, 4'd7}: return '{bits: 16'h0001, len: 5'd3};
      {4'd8, 4'd8}: return '{bits: 16'h0000, len: 5'd6};
      {4'd9, 4'd0}: return '{bits: 16'h0001, len: 5'd6};
      {4'd9, 4'd1}: return '{bits: 16'h0000, len: 5'd6};
      {4'd9, 4'd2}: return '{bits: 16'h0001, len: 5'd4};
      {4'd9, 4'd3}: return '{bits: 16'h0003, len: 5'd2};
      {4'd9, 4'd4}: return '{bits: 16'h0002, len: 5'd2};
      {4'd9, 4'd5}: return '{bits: 16'h0001, len: 5'd3};
      {4'd9, 4'd6}: return '{bits: 16'h0001, len: 5'd2};
      {4'd9, 4'd7}: return '{bits: 16'h0001, len: 5'd5};
      {4'd10, 4'd0}: return '{bits: 16'h0001, len: 5'd5};
      {4'd10, 4'd1}: return '{bits: 16'h0000, len: 5'd5};
      {4'd10, 4'd2}: return '{bits: 16'h0001, len: 5'd3};
      {4'd10, 4'd3}: return '{bits: 16'h0003, len: 5'd2};
      {4'd10, 4'd4}: return '{bits: 16'h0002, len: 5'd2};
      {4'd10, 4'd5}: return '{bits: 16'h0001, len: 5'd2};
      {4'd10, 4'd6}: return '{bits: 16'h0001, len: 5'd4};
      {4'd11, 4'd0}: return '{bits: 16'h0000, len: 5'd4};
      {4'd11, 4'd1}: return '{bits: 16'h0001, len: 5'd4};
      {4'd11, 4'd2}: return '{bits: 16'h0001, len: 5'd3};
      {4'd11, 4'd3}: return '{bits: 16'h0002, len: 5'd3};
      {4'd11, 4'd4}: return '{bits: 16'h0001, len: 5'd1};
      {4'd11, 4'd5}: return '{bits: 16'h0003, len: 5'd3};
      {4'd12, 4'd0}: return '{bits: 16'h0000, len: 5'd4};
      {4'd12, 4'd1}: return '{bits: 16'h0001, len: 5'd4};
      {4'd12, 4'd2}: return '{bits: 16'h0001, len: 5'd2};
      {4'd12, 4'd3}: return '{bits: 16'h0001, len: 5'd1};
      {4'd12, 4'd4}: return '{bits: 16'h0001, len: 5'd3};
      {4'd13, 4'd0}: return '{bits: 16'h0000, len: 5'd3};
      {4'd13, 4'd1}: return '{bits: 16'h0001, len: 5'd3};
      {4'd13, 4'd2}: return '{bits: 16'h0001, len: 5'd1};
      {4'd13, 4'd3}: return '{bits: 16'h0001, len: 5'd2};
      {4'd14, 4'd0}: return '{bits: 16'h0000, len: 5'd2};
      {4'd14, 4'd1}: return '{bits: 16'h0001, len: 5'd2};
      {4'd14, 4'd2}: return '{bits: 16'h0001, len: 5'd1};
      {4'd15, 4'd0}: return '{bits: 16'h0000, len: 5'd1};
      {4'd15, 4'd1}: return '{bits: 16'h0001, len: 5'd1};
      default: return '0;
    endcase
  endfunction

  // Table 9-9 (a), total_zeros of 4:2:0 chroma DC
  function automatic vlc_t total_zeros_dc(input logic [1:0] total, input logic [1:0] zeros);
    case ({total, zeros})
      {2'd1, 2'd0}: return '{bits: 16'h0001, len: 5'd1};
      {2'd1, 2'd1}: return '{bits: 16'h0001, len: 5'd2};
      {2'd1, 2'd2}: return '{bits: 16'h0001, len: 5'd3};
      {2'd1, 2'd3}: return '{bits: 16'h0000, len: 5'd3};
      {2'd2, 2'd0}: return '{bits: 16'h0001, len: 5'd1};
      {2'd2, 2'd1}: return '{bits: 16'h0001, len: 5'd2};
      {2'd2, 2'd2}: return '{bits: 16'h0000, len: 5'd2};
      {2'd3, 2'd0}: return '{bits: 16'h0001, len: 5'd1};
      {2'd3, 2'd1}: return '{bits: 16'h0000, len: 5'd1};
      default: return '0;
    endcase
  endfunction

  // Table 9-10, zerosLeft above 6 shares the last column
  function automatic vlc_t run_before(input logic [3:0] zeros_left, input logic [3:0] run);
    logic [2:0] column;
    column = (zeros_left > 4'd6) ? 3'd7 : zeros_left[2:0];
    case ({column, run})
      {3'd1, 4'd0}: return '{bits: 16'h0001, len: 5'd1};
      {3'd1, 4'd1}: return '{bits: 16'h0000, len: 5'd1};
      {3'd2, 4'd0}: return '{bits: 16'h0001, len: 5'd1};
      {3'd2, 4'd1}: return '{bits: 16'h0001, len: 5'd2};
      {3'd2, 4'd2}: return '{bits: 16'h0000, len: 5'd2};
      {3'd3, 4'd0}: return '{bits: 16'h0003, len: 5'd2};
      {3'd3, 4'd1}: return '{bits: 16'h0002, len: 5'd2};
      {3'd3, 4'd2}: return '{bits: 16'h0001, len: 5'd2};
      {3'd3, 4'd3}: return '{bits: 16'h0000, len: 5'd2};
      {3'd4, 4'd0}: return '{bits: 16'h0003, len: 5'd2};
      {3'd4, 4'd1}: return '{bits: 16'h0002, len: 5'd2};
      {3'd4, 4'd2}: return '{bits: 16'h0001, len: 5'd2};
      {3'd4, 4'd3}: return '{bits: 16'h0001, len: 5'd3};
      {3'd4, 4'd4}: return '{bits: 16'h0000, len: 5'd3};
      {3'd5, 4'd0}: return '{bits: 16'h0003, len: 5'd2};
      {3'd5, 4'd1}: return '{bits: 16'h0002, len: 5'd2};
      {3'd5, 4'd2}: return '{bits: 16'h0003, len: 5'd3};
      {3'd5, 4'd3}: return '{bits: 16'h0002, len: 5'd3};
      {3'd5, 4'd4}: return '{bits: 16'h0001, len: 5'd3};
      {3'd5, 4'd5}: return '{bits: 16'h0000, len: 5'd3};
      {3'd6, 4'd0}: return '{bits: 16'h0003, len: 5'd2};
      {3'd6, 4'd1}: return '{bits: 16'h0000, len: 5'd3};
      {3'd6, 4'd2}: return '{bits: 16'h0001, len: 5'd3};
      {3'd6, 4'd3}: return '{bits: 16'h0003, len: 5'd3};
      {3'd6, 4'd4}: return '{bits: 16'h0002, len: 5'd3};
      {3'd6, 4'd5}: return '{bits: 16'h0005, len: 5'd3};
      {3'd6, 4'd6}: return '{bits: 16'h0004, len: 5'd3};
      {3'd7, 4'd0}: return '{bits: 16'h0007, len: 5'd3};
      {3'd7, 4'd1}: return '{bits: 16'h0006, len: 5'd3};
      {3'd7, 4'd2}: return '{bits: 16'h0005, len: 5'd3};
      {3'd7, 4'd3}: return '{bits: 16'h0004, len: 5'd3};
      {3'd7, 4'd4}: return '{bits: 16'h0003, len: 5'd3};
      {3'd7, 4'd5}: return '{bits: 16'h0002, len: 5'd3};
      {3'd7, 4'd6}: return '{bits: 16'h0001, len: 5'd3};
      {3'd7, 4'd7}: return '{bits: 16'h0001, len: 5'd4};
      {3'd7, 4'd8}: return '{bits: 16'h0001, len: 5'd5};
      {3'd7, 4'd9}: return '{bits: 16'h0001, len: 5'd6};
      {3'd7, 4'd10}: return '{bits: 16'h0001, len: 5'd7};
      {3'd7, 4'd11}: return '{bits: 16'h0001, len: 5'd8};
      {3'd7, 4'd12}: return '{bits: 16'h0001, len: 5'd9};
      {3'd7, 4'd13}: return '{bits: 16'h0001, len: 5'd10};
      {3'd7, 4'd14}: return '{bits: 16'h0001, len: 5'd11};
      default: return '0;
    endcase
  endfunction

  // Table 9-4 read backwards, coded_block_pattern to codeNum
  function automatic logic [5:0] cbp_code_num(input logic [5:0] cbp, input logic intra);
    if (intra) begin
      case (cbp)
        6'd0: return 6'd3;
        6'd1: return 6'd29;
        6'd2: return 6'd30;
        6'd3: return 6'd17;
        6'd4: return 6'd31;
        6'd5: return 6'd18;
        6'd6: return 6'd37;
        6'd7: return 6'd8;
        6'd8: return 6'd32;
        6'd9: return 6'd38;
        6'd10: return 6'd19;
        6'd11: return 6'd9;
        6'd12: return 6'd20;
        6'd13: return 6'd10;
        6'd14: return 6'd11;
        6'd15: return 6'd2;
        6'd16: return 6'd16;
        6'd17: return 6'd33;
        6'd18: return 6'd34;
        6'd19: return 6'd21;
        6'd20: return 6'd35;
        6'd21: return 6'd22;
        6'd22: return 6'd39;
        6'd23: return 6'd4;
        6'd24: return 6'd36;
        6'd25: return 6'd40;
        6'd26: return 6'd23;
        6'd27: return 6'd5;
        6'd28: return 6'd24;
        6'd29: return 6'd6;
        6'd30: return 6'd7;
        6'd31: return 6'd1;
        6'd32: return 6'd41;
        6'd33: return 6'd42;
        6'd34: return 6'd43;
        6'd35: return 6'd25;
        6'd36: return 6'd44;
        6'd37: return 6'd26;
        6'd38: return 6'd46;
        6'd39: return 6'd12;
        6'd40: return 6'd45;
        6'd41: return 6'd47;
        6'd42: return 6'd27;
        6'd43: return 6'd13;
        6'd44: return 6'd28;
        6'd45: return 6'd14;
        6'd46: return 6'd15;
        6'd47: return 6'd0;
        default: return '0;
      endcase
    end
    case (cbp)
      6'd0: return 6'd0;
      6'd1: return 6'd2;
      6'd2: return 6'd3;
      6'd3: return 6'd7;
      6'd4: return 6'd4;
      6'd5: return 6'd8;
      6'd6: return 6'd17;
      6'd7: return 6'd13;
      6'd8: return 6'd5;
      6'd9: return 6'd18;
      6'd10: return 6'd9;
      6'd11: return 6'd14;
      6'd12: return 6'd10;
      6'd13: return 6'd15;
      6'd14: return 6'd16;
      6'd15: return 6'd11;
      6'd16: return 6'd1;
      6'd17: return 6'd32;
      6'd18: return 6'd33;
      6'd19: return 6'd36;
      6'd20: return 6'd34;
      6'd21: return 6'd37;
      6'd22: return 6'd44;
      6'd23: return 6'd40;
      6'd24: return 6'd35;
      6'd25: return 6'd45;
      6'd26: return 6'd38;
      6'd27: return 6'd41;
      6'd28: return 6'd39;
      6'd29: return 6'd42;
      6'd30: return 6'd43;
      6'd31: return 6'd19;
      6'd32: return 6'd6;
      6'd33: return 6'd24;
      6'd34: return 6'd25;
      6'd35: return 6'd20;
      6'd36: return 6'd26;
      6'd37: return 6'd21;
      6'd38: return 6'd46;
      6'd39: return 6'd28;
      6'd40: return 6'd27;
      6'd41: return 6'd47;
      6'd42: return 6'd22;
      6'd43: return 6'd29;
      6'd44: return 6'd23;
      6'd45: return 6'd30;
      6'd46: return 6'd31;
      6'd47: return 6'd12;
      default: return '0;
    endcase
  endfunction


  function automatic logic [5:0] bit_length(input logic [31:0] value);
    logic [5:0] length;
    length = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) length = 6'(i + 1);
    end
    return length;
  endfunction

  // ue(v) of 9.1
  function automatic code_t ue_code(input logic [16:0] value);
    logic [31:0] plus_one;
    plus_one = 32'(value) + 32'd1;
    return '{bits: plus_one, len: 6'(2 * bit_length(plus_one) - 1)};
  endfunction

  // se(v) of 9.1.1
  function automatic code_t se_code(input logic signed [15:0] value);
    logic [16:0] mapped;
    if (value > 0) mapped = 17'(2 * 32'(value) - 1);
    else mapped = 17'(-2 * 32'(value));
    return ue_code(mapped);
  endfunction

  // levelCode of 9.2.2.1 from a nonzero level
  function automatic logic [16:0] level_code(input kul_pkg::level_t level, input logic adjust);
    logic [16:0] magnitude;
    logic [16:0] code;
    magnitude = level[15] ? 17'(-32'(level)) : 17'(level);
    code = level[15] ? (17'(2) * magnitude - 17'd1) : (17'(2) * magnitude - 17'd2);
    return adjust ? code - 17'd2 : code;
  endfunction

  // level_prefix and level_suffix of one level. Past the regular prefixes the escape
  // value levelCode - (15 << suffixLength) - (suffixLength == 0 ? 15 : 0) + 4096 is sent
  // with its leading one as the prefix terminator, which covers prefix 15 and the High
  // profile prefixes of 16 and more in one formula.
  function automatic code_t level_vlc(input logic [16:0] code, input logic [2:0] suffix_length);
    logic [16:0] prefix;
    logic [17:0] escape;
    logic [5:0] escape_bits;
    logic [16:0] suffix;
    prefix = code >> suffix_length;
    suffix = code & ((17'd1 << suffix_length) - 17'd1);
    if (suffix_length == '0) begin
      if (code < 17'd14) return '{bits: 32'd1, len: 6'(code + 17'd1)};
      if (code < 17'd30) return '{bits: 32'(17'd2 + code), len: 6'd19};
      escape = 18'(code) - 18'd30 + 18'd4096;
    end else begin
      if (prefix < 17'd15) begin
        return '{bits: (32'd1 << suffix_length) | 32'(suffix),
                 len: 6'(prefix + 17'd1 + 17'(suffix_length))};
      end
      escape = 18'(code) - (18'd15 << suffix_length) + 18'd4096;
    end
    escape_bits = bit_length(32'(escape));
    return '{bits: 32'(escape), len: 6'(2 * escape_bits + 6'd2)};
  endfunction

  // suffixLength after one level
  function automatic logic [2:0] next_suffix(input logic [2:0] suffix_length,
                                             input kul_pkg::level_t level);
    logic [2:0] updated;
    logic [16:0] magnitude;
    updated = (suffix_length == '0) ? 3'd1 : suffix_length;
    magnitude = level[15] ? 17'(-32'(level)) : 17'(level);
    if (updated < 3'd6 && magnitude > (17'd3 << (updated - 3'd1))) updated = updated + 3'd1;
    return updated;
  endfunction

  // Bit items of kul_nal. The controls pass through the packer to the ring or stream writer.
  localparam logic [2:0] CtlData = 3'd0;
  localparam logic [2:0] CtlNalStart = 3'd1;
  localparam logic [2:0] CtlMark = 3'd2;
  localparam logic [2:0] CtlFlush = 3'd3;
  localparam logic [2:0] CtlSliceEnd = 3'd4;
  localparam logic [2:0] CtlCheck = 3'd5;

  // Emulation prevention of 7.4.1. A byte of 0x00 to 0x03 after two zero bytes gets an
  // 0x03 in front of it, and the inserted byte restarts the zero count.
  typedef struct packed {
    logic insert;
    logic [1:0] zeros;
  } ep_byte_t;

  function automatic ep_byte_t ep_byte(input logic [1:0] zeros, input logic [7:0] value);
    ep_byte_t result;
    logic [1:0] count;
    result.insert = (zeros == 2'd2) && (value <= 8'h03);
    count = result.insert ? 2'd0 : zeros;
    result.zeros = (value == 8'h00) ? ((count == 2'd2) ? 2'd2 : count + 2'd1) : 2'd0;
    return result;
  endfunction

  // Header that kul_nal_items builds, one item a step
  typedef enum logic [2:0] {
    HeaderNone,
    HeaderSps,
    HeaderPps,
    HeaderSei,
    HeaderSlice
  } nal_header_e;

  // An item with keep set accepts every item before it, the others wait for a check
  typedef struct packed {
    logic used;
    logic keep;
    logic [2:0] ctl;
    logic [31:0] bits;
    logic [5:0] len;
  } nal_item_t;

  // ue(v) of values up to 32 bits, leading zeros implied past 32 bits
  function automatic nal_item_t ue_item(input logic [31:0] value);
    logic [32:0] plus_one;
    logic [5:0] length;
    plus_one = {1'b0, value} + 33'd1;
    length = '0;
    for (int i = 0; i < 33; i++) begin
      if (plus_one[i]) length = 6'(i + 1);
    end
    return '{used: 1'b1, keep: 1'b1, ctl: CtlData, bits: plus_one[31:0],
             len: 6'(2 * length - 6'd1)};
  endfunction

  function automatic nal_item_t se_item(input logic signed [15:0] value);
    code_t code;
    code = se_code(value);
    return '{used: 1'b1, keep: 1'b1, ctl: CtlData, bits: code.bits, len: code.len};
  endfunction

  function automatic nal_item_t fixed_item(input logic [31:0] bits, input int unsigned len);
    return '{used: 1'b1, keep: 1'b1, ctl: CtlData, bits: bits, len: 6'(len)};
  endfunction

  function automatic nal_item_t nal_item(input logic [7:0] header);
    return '{used: 1'b1, keep: 1'b1, ctl: CtlNalStart, bits: 32'(header), len: 6'd0};
  endfunction

  function automatic nal_item_t ctl_item(input logic [2:0] ctl);
    return '{used: 1'b1, keep: 1'b1, ctl: ctl, bits: '0, len: 6'd0};
  endfunction

endpackage
