// Register map of the APB block
package kul_regs_pkg;
  import kul_pkg::*;

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] reg_data_t;

  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrCtrl = 12'h004;
  localparam reg_addr_t AddrStatus = 12'h008;
  localparam reg_addr_t AddrIrqStatus = 12'h00C;
  localparam reg_addr_t AddrIrqEnable = 12'h010;
  localparam reg_addr_t AddrError = 12'h014;
  localparam reg_addr_t AddrPicSize = 12'h020;
  localparam reg_addr_t AddrSrcPitch = 12'h024;
  localparam reg_addr_t AddrRcCtrl = 12'h028;
  localparam reg_addr_t AddrBitrate = 12'h02C;
  localparam reg_addr_t AddrCpbSize = 12'h030;
  localparam reg_addr_t AddrFrameRate = 12'h034;
  localparam reg_addr_t AddrSliceMax = 12'h038;
  localparam reg_addr_t AddrDeblock = 12'h03C;
  localparam reg_addr_t AddrSrcLumaLo = 12'h040;
  localparam reg_addr_t AddrSrcLumaHi = 12'h044;
  localparam reg_addr_t AddrSrcChromaLo = 12'h048;
  localparam reg_addr_t AddrSrcChromaHi = 12'h04C;
  localparam reg_addr_t AddrReconLo = 12'h050;
  localparam reg_addr_t AddrReconHi = 12'h054;
  localparam reg_addr_t AddrRefLo = 12'h058;
  localparam reg_addr_t AddrRefHi = 12'h05C;
  localparam reg_addr_t AddrFrameCtrl = 12'h060;
  localparam reg_addr_t AddrRingBaseLo = 12'h070;
  localparam reg_addr_t AddrRingBaseHi = 12'h074;
  localparam reg_addr_t AddrRingSize = 12'h078;
  localparam reg_addr_t AddrRingWrPtr = 12'h07C;
  localparam reg_addr_t AddrRingRdPtr = 12'h080;
  localparam reg_addr_t AddrDoneBytes = 12'h090;
  localparam reg_addr_t AddrDoneOffset = 12'h094;
  localparam reg_addr_t AddrDoneInfo = 12'h098;
  localparam reg_addr_t AddrPerfCycles = 12'h0A0;
  localparam reg_addr_t AddrPerfMbs = 12'h0A4;
  localparam reg_addr_t AddrPerfSrcStall = 12'h0AC;
  localparam reg_addr_t AddrPerfRingStall = 12'h0B0;
  localparam reg_addr_t AddrPerfWinStall = 12'h0B4;
  localparam reg_addr_t AddrRingThreshold = 12'h0C0;
  localparam reg_addr_t AddrSliceEndPtr = 12'h0C4;
  localparam reg_addr_t AddrSliceCount = 12'h0C8;

endpackage
