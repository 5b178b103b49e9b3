// total_zeros of chroma DC (mutant M55 changes its default arm): a block scanned at
// maxNumCoeff 4 that codes total_zeros (TotalCoeff from 1 to 3) always has one of the
// nine pairs of the table, so the default arm is never taken.
module kul_cavlc_dc_zeros_props
  import kul_pkg::*;
  import kul_cavlc_tables_pkg::total_zeros_dc;
(
    input level_t [15:0] level_i
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic [4:0] total;
  logic [1:0] ones;
  logic [2:0] ones_sign;
  logic [3:0] zeros;
  level_t [15:0] list;
  logic [15:0][3:0] run;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_cavlc_scan u_scan (
      .level_i    (level_i),
      .max_coeff_i(5'd4),
      .total_o    (total),
      .ones_o     (ones),
      .ones_sign_o(ones_sign),
      .zeros_o    (zeros),
      .list_o     (list),
      .run_o      (run)
  );

  always_comb begin
    if ((total != '0) && (total < 5'd4)) begin
      pair_in_table : assert ((zeros <= 4'(3'd4 - 3'(total))) && (total[4:2] == '0));
      // Every code of the table is at least one bit long, the default arm none
      default_not_taken : assert (total_zeros_dc(total[1:0], zeros[1:0]).len != '0);
    end
  end

endmodule
