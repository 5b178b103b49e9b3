// Bit length of one CAVLC block, one block a cycle over five stages. After the scan we
// work out every level's levelCode and, for each of the seven suffixLength values, its
// code length and whether it raises suffixLength. The suffixLength walk then only picks
// one of those lengths per level, and an adder tree sums the picks with the fixed fields.
module kul_cavlc_len
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
  import kul_cavlc_tables_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              valid_i,
  input  level_t [15:0]     level_i,
  input  logic [4:0]        max_coeff_i,
  input  logic signed [5:0] nc_i,
  output logic              valid_o,
  output logic [9:0]        bits_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned Levels = 16;
  localparam int unsigned MaxSuffix = 6;
  localparam int unsigned Groups = 4;

  typedef logic [5:0] len_t;
  typedef logic [7:0] part_t;
  typedef logic [9:0] bits_t;

  // suffixLength as a thermometer code, bit k set while suffixLength is above k
  typedef logic [MaxSuffix-1:0] suffix_t;

  // Length of one level_prefix and level_suffix, as level_vlc of kul_cavlc_pkg gives it.
  // Past the regular prefixes the length is 28 at level_prefix 15 and grows by two with
  // every further prefix, so we compare levelCode with the start of each prefix.
  function automatic len_t level_length(input logic [16:0] code, input int unsigned suffix_length);
    logic [17:0] escape_start;
    len_t length;
    escape_start = (suffix_length == 0) ? 18'd30 : 18'(15 << suffix_length);
    if (suffix_length == 0 && code < 17'd14) return len_t'(code[3:0]) + len_t'(1);
    if (suffix_length == 0 && code < 17'd30) return len_t'(19);
    if (suffix_length != 0 && 18'(code) < escape_start) begin
      return len_t'(code >> suffix_length) + len_t'(suffix_length + 1);
    end
    length = len_t'(28);
    for (int prefix = 1; prefix <= 5; prefix++) begin
      if (18'(code) >= escape_start + 18'((4096 << prefix) - 4096)) length = length + len_t'(2);
    end
    return length;
  endfunction

  // Scan
  logic [4:0] total;
  logic [1:0] ones;
  logic [2:0] ones_sign;
  logic [3:0] zeros;
  level_t [15:0] list;
  logic [15:0][3:0] run;

  kul_cavlc_scan u_scan (
    .level_i    (level_i),
    .max_coeff_i(max_coeff_i),
    .total_o    (total),
    .ones_o     (ones),
    .ones_sign_o(ones_sign),
    .zeros_o    (zeros),
    .list_o     (list),
    .run_o      (run)
  );

  logic [Stages:1] valid_q;
  logic [4:0] total_q;
  logic [1:0] ones_q;
  logic [3:0] zeros_q;
  level_t [15:0] list_q;
  logic [15:0][3:0] run_q;
  token_table_e table_q;
  logic zeros_coded_q;
  logic suffix_one_q;

  always_ff @(posedge clk_i) begin
    total_q <= total;
    ones_q <= ones;
    zeros_q <= zeros;
    list_q <= list;
    run_q <= run;
    table_q <= token_table(nc_i);
    zeros_coded_q <= (total != '0) && (total < max_coeff_i);
    suffix_one_q <= (total > 5'd10) && (ones < 2'd3);
  end

  // Level codes and suffixLength decisions
  logic [Levels-1:0][16:0] codes;
  logic [Levels-1:0][MaxSuffix-1:0] grow;

  always_comb begin
    for (int i = 0; i < Levels; i++) begin
      logic [16:0] magnitude;
      logic active;
      active = (5'(i) >= 5'(ones_q)) && (5'(i) < total_q);
      magnitude = list_q[i][15] ? 17'(-32'(list_q[i])) : 17'(list_q[i]);
      codes[i] = level_code(list_q[i], 5'(i) == 5'(ones_q) && ones_q < 2'd3);
      grow[i][0] = active;
      for (int k = 1; k < MaxSuffix; k++) begin
        grow[i][k] = active && (magnitude > (17'd3 << (k - 1)));
      end
    end
  end

  // Token, trailing-one signs and total_zeros
  len_t head_len;

  always_comb begin
    vlc_t vlc;
    vlc = coeff_token(table_q, total_q, ones_q);
    head_len = len_t'(vlc.len) + len_t'(ones_q);
    if (zeros_coded_q) begin
      if (table_q == TokenChromaDc) vlc = total_zeros_dc(total_q[1:0], zeros_q[1:0]);
      else vlc = total_zeros(total_q[3:0], zeros_q);
      head_len = head_len + len_t'(vlc.len);
    end
  end

  // run_before. The zeros taken by the runs before each one are summed as a prefix tree,
  // which never wraps because all runs together are total_zeros.
  logic [Levels-1:0][3:0] run_len;

  always_comb begin
    logic [Levels-1:0][3:0] taken;
    vlc_t vlc;
    logic [3:0] zeros_left;
    vlc = '0;
    taken[0] = '0;
    for (int i = 1; i < Levels; i++) taken[i] = run_q[i-1];
    for (int span = 1; span < Levels; span = span * 2) begin
      for (int i = Levels - 1; i >= span; i--) taken[i] = taken[i] + taken[i-span];
    end
    run_len = '0;
    for (int i = 0; i < Levels - 1; i++) begin
      zeros_left = zeros_q - taken[i];
      if (5'(i + 1) < total_q && zeros_left != '0) begin
        vlc = run_before(zeros_left, run_q[i]);
        run_len[i] = 4'(vlc.len);
      end
    end
  end

  logic [Levels-1:0][16:0] code_q;
  logic [Levels-1:0][MaxSuffix-1:0] grow_q;
  suffix_t start_q;
  len_t head_len_q;
  logic [Levels-1:0][3:0] run_len_q;

  always_ff @(posedge clk_i) begin
    code_q <= codes;
    grow_q <= grow;
    start_q <= suffix_t'(suffix_one_q);
    head_len_q <= head_len;
    run_len_q <= run_len;
  end

  // suffixLength walk. A level sets bit k when suffixLength is k and the level raises it,
  // so the walk costs one gate a level. Bit 1 needs only the level, because suffixLength 0
  // becomes 1 before the check.
  suffix_t [Levels:0] reach;
  len_t [Levels-1:0] pick;

  always_comb begin
    suffix_t suffix;
    suffix = start_q;
    reach[0] = suffix;
    for (int i = 0; i < Levels; i++) begin
      for (int k = MaxSuffix - 1; k >= 2; k--) begin
        suffix[k] = suffix[k] || (suffix[k-1] && grow_q[i][k]);
      end
      suffix[1] = suffix[1] || grow_q[i][1];
      suffix[0] = suffix[0] || grow_q[i][0];
      reach[i+1] = suffix;
    end
  end

  always_comb begin
    for (int i = 0; i < Levels; i++) begin
      logic [MaxSuffix:0] at;
      at[0] = !reach[i][0];
      for (int s = 1; s < MaxSuffix; s++) at[s] = reach[i][s-1] && !reach[i][s];
      at[MaxSuffix] = reach[i][MaxSuffix-1];
      pick[i] = '0;
      for (int s = 0; s <= MaxSuffix; s++) begin
        if (at[s]) pick[i] = pick[i] | level_length(code_q[i], s);
      end
      if (!grow_q[i][0]) pick[i] = '0;
    end
  end

  bits_t fixed;

  always_comb begin
    fixed = bits_t'(head_len_q);
    for (int i = 0; i < Levels - 1; i++) fixed = fixed + bits_t'(run_len_q[i]);
  end

  len_t [Levels-1:0] pick_q;
  bits_t fixed_q;

  always_ff @(posedge clk_i) begin
    pick_q <= pick;
    fixed_q <= fixed;
  end

  // Sum tree
  part_t [Groups-1:0] part;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      part[g] = part_t'(pick_q[4*g]) + part_t'(pick_q[4*g+1]) + part_t'(pick_q[4*g+2]) +
                part_t'(pick_q[4*g+3]);
    end
  end

  part_t [Groups-1:0] part_q;
  bits_t head_q;
  bits_t bits_q;

  always_ff @(posedge clk_i) begin
    part_q <= part;
    head_q <= fixed_q;
    bits_q <= head_q + bits_t'(part_q[0]) + bits_t'(part_q[1]) + bits_t'(part_q[2]) +
              bits_t'(part_q[3]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-1:1], valid_i};
  end

  assign valid_o = valid_q[Stages];
  assign bits_o = bits_q;

`ifndef SYNTHESIS
  coefficient_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> max_coeff_i inside {5'd4, 5'd15, 5'd16})
    else $error("kul_cavlc_len: maxNumCoeff must be 4, 15 or 16");
  chroma_dc_size : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && nc_i < 0 |-> max_coeff_i == 5'd4)
    else $error("kul_cavlc_len: nC of -1 needs four coefficients");
  walk_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] |-> ((reach[Levels] >> 1) & ~reach[Levels]) == '0)
    else $error("kul_cavlc_len: suffixLength thermometer code out of order");
`endif

endmodule
