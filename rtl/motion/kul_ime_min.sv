// Minimum of each run of Ways adjacent search keys, per partition
module kul_ime_min
  import kul_motion_pkg::*;
#(
  parameter int unsigned Keys = 4,
  parameter int unsigned Ways = 4
) (
  input  ime_key_t [     Keys-1:0][ImeParts-1:0] keys_i,
  output ime_key_t [Keys/Ways-1:0][ImeParts-1:0] min_o
);

  for (genvar g = 0; g < Keys / Ways; g++) begin : g_run
    for (genvar p = 0; p < ImeParts; p++) begin : g_part
      if (Ways == 4) begin : g_four
        assign min_o[g][p] = key_min(key_min(keys_i[4*g][p], keys_i[4*g+1][p]),
                                     key_min(keys_i[4*g+2][p], keys_i[4*g+3][p]));
      end else if (Ways == 2) begin : g_two
        assign min_o[g][p] = key_min(keys_i[2*g][p], keys_i[2*g+1][p]);
      end else begin : g_one
        assign min_o[g][p] = keys_i[g][p];
      end
    end
  end

// verilog_format: off
`ifndef SYNTHESIS
  if (((Ways != 1) && (Ways != 2) && (Ways != 4)) || (Keys % Ways != 0)) begin : g_ways_check
    $error("kul_ime_min: %0d keys do not split into runs of %0d", Keys, Ways);
  end
`endif
// verilog_format: on

endmodule
