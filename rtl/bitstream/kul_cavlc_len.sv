// Bit length of one CAVLC block, one block a cycle. The scan takes the first stage and
// the level lengths follow the suffixLength chain four levels a stage.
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

  localparam int unsigned Stages = 4;
  localparam int unsigned LevelsPerStage = 4;

  typedef struct packed {
    logic [4:0] total;
    logic [1:0] ones;
    level_t [15:0] list;
    logic [2:0] suffix_length;
    logic [9:0] bits;
  } walk_t;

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

  // Token, signs, total_zeros and runs
  logic [9:0] fixed_bits;

  always_comb begin
    vlc_t vlc;
    logic [3:0] zeros_left;
    fixed_bits = '0;
    vlc = coeff_token(token_table(nc_i), total, ones);
    fixed_bits = 10'(vlc.len) + 10'(ones);
    if (total != '0 && total < max_coeff_i) begin
      if (nc_i < 0) vlc = total_zeros_dc(total[1:0], zeros[1:0]);
      else vlc = total_zeros(total[3:0], zeros);
      fixed_bits = fixed_bits + 10'(vlc.len);
    end
    zeros_left = zeros;
    for (int i = 0; i < 15; i++) begin
      if (5'(i + 1) < total && zeros_left != '0) begin
        vlc = run_before(zeros_left, run[i]);
        fixed_bits = fixed_bits + 10'(vlc.len);
        zeros_left = zeros_left - run[i];
      end
    end
  end

  walk_t [Stages:0] walk_q;
  logic [Stages:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q[0] <= '0;
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
      walk_q[0].total <= total;
      walk_q[0].ones <= ones;
      walk_q[0].list <= list;
      walk_q[0].suffix_length <= (total > 5'd10 && ones < 2'd3) ? 3'd1 : 3'd0;
      walk_q[0].bits <= fixed_bits;
    end
  end

  // Level lengths
  for (genvar s = 0; s < Stages; s++) begin : gen_stage
    walk_t walk;

    always_comb begin
      code_t code;
      int unsigned index;
      code = '0;
      index = 0;
      walk = walk_q[s];
      for (int k = 0; k < LevelsPerStage; k++) begin
        index = s * LevelsPerStage + k;
        if (5'(index) >= 5'(walk_q[s].ones) && 5'(index) < walk_q[s].total) begin
          code = level_vlc(level_code(walk_q[s].list[index],
                                      5'(index) == 5'(walk_q[s].ones) && walk_q[s].ones < 2'd3),
                           walk.suffix_length);
          walk.bits = walk.bits + 10'(code.len);
          walk.suffix_length = next_suffix(walk.suffix_length, walk_q[s].list[index]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_q[s+1] <= '0;
        valid_q[s+1] <= 1'b0;
      end else begin
        walk_q[s+1] <= walk;
        valid_q[s+1] <= valid_q[s];
      end
    end
  end

  assign valid_o = valid_q[Stages];
  assign bits_o = walk_q[Stages].bits;

`ifndef SYNTHESIS
  coefficient_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> max_coeff_i inside {5'd4, 5'd15, 5'd16})
    else $error("kul_cavlc_len: maxNumCoeff must be 4, 15 or 16");
  chroma_dc_size : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && nc_i < 0 |-> max_coeff_i == 5'd4)
    else $error("kul_cavlc_len: nC of -1 needs four coefficients");
`endif

endmodule
