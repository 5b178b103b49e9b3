// The kul_ime testbench at the lane count of the reduced configuration
module tb_kul_ime_small;
  import kul_pkg::*;

  // The pictures of the testbench are up to seven macroblocks wide, so only the lane count
  // is taken from EncSmallCfg and the row store keeps the width of EncCfg
  function automatic cfg_t small_lanes_cfg();
    cfg_t cfg;
    cfg = EncCfg;
    cfg.ime_candidates = EncSmallCfg.ime_candidates;
    return cfg;
  endfunction

  tb_kul_ime #(
    .Cfg (small_lanes_cfg()),
    .Name("ime_small")
  ) u_tb ();

endmodule
