// CAVLC types, Exp-Golomb and level codes, and the bit items of kul_nal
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
