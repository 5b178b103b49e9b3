// Sequence and picture registers as the register table gives them, for read-back checks
package kul_tb_regs_pkg;

  localparam logic [11:0] ParamFirst = 12'h020;
  localparam logic [11:0] ParamLast = 12'h060;
  localparam int unsigned ParamCount = 17;

  function automatic bit is_param(logic [11:0] addr);
    return addr >= ParamFirst && addr <= ParamLast && addr[1:0] == 2'b00;
  endfunction

  function automatic int unsigned param_index(logic [11:0] addr);
    return 32'(addr - ParamFirst) / 4;
  endfunction

  function automatic logic [11:0] param_addr(int unsigned index);
    return ParamFirst + 12'(4 * index);
  endfunction

  function automatic string param_name(logic [11:0] addr);
    case (addr)
      12'h020: return "PIC_SIZE";
      12'h024: return "SRC_PITCH";
      12'h028: return "RC_CTRL";
      12'h02C: return "BITRATE";
      12'h030: return "CPB_SIZE";
      12'h034: return "FRAME_RATE";
      12'h038: return "SLICE_MAX";
      12'h03C: return "DEBLOCK";
      12'h040: return "SRC_LUMA_LO";
      12'h044: return "SRC_LUMA_HI";
      12'h048: return "SRC_CHROMA_LO";
      12'h04C: return "SRC_CHROMA_HI";
      12'h050: return "RECON_LO";
      12'h054: return "RECON_HI";
      12'h058: return "REF_LO";
      12'h05C: return "REF_HI";
      12'h060: return "FRAME_CTRL";
      default: return $sformatf("%h", addr);
    endcase
  endfunction

  // Implemented bits, reserved bits read as 0
  function automatic logic [31:0] param_fields(logic [11:0] addr);
    case (addr)
      12'h020: return 32'h0FFF_1FFF;
      12'h028: return 32'h0F3F_3F01;
      12'h038: return 32'h0000_FFFF;
      12'h03C: return 32'h001F_0FF1;
      12'h044, 12'h04C, 12'h054, 12'h05C: return 32'h0000_00FF;
      12'h060: return 32'h000F_3F01;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] param_reset(logic [11:0] addr);
    case (addr)
      12'h028: return 32'h0433_0000;
      12'h034: return 32'h0001_001E;
      12'h060: return 32'h0000_1A00;
      default: return 32'h0;
    endcase
  endfunction

endpackage
