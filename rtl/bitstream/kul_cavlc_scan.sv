// CAVLC block scan: counts, trailing ones and the nonzero levels in coding order
module kul_cavlc_scan
  import kul_pkg::*;
(
  input  level_t [15:0]      level_i,
  input  logic [4:0]         max_coeff_i,
  output logic [4:0]         total_o,
  output logic [1:0]         ones_o,
  output logic [2:0]         ones_sign_o,
  output logic [3:0]         zeros_o,
  output level_t [15:0]      list_o,
  output logic [15:0][3:0]   run_o
);

  logic [15:0] nonzero;
  logic [15:0][4:0] rank;
  logic [15:0][3:0] below;
  logic [4:0] highest;
  logic [2:0] is_one;

  function automatic logic [4:0] ones_above(input logic [15:0] map, input int position);
    logic [4:0] count;
    count = '0;
    for (int i = 15; i > position; i--) count = count + 5'(map[i]);
    return count;
  endfunction

  function automatic logic [3:0] zeros_below(input logic [15:0] map, input int position);
    logic [3:0] count;
    logic stop;
    count = '0;
    stop = 1'b0;
    for (int i = position - 1; i >= 0; i--) begin
      if (map[i]) stop = 1'b1;
      else if (!stop) count = count + 4'd1;
    end
    return count;
  endfunction

  // Nonzero map and ranks from the top
  always_comb begin
    for (int i = 0; i < 16; i++) begin
      nonzero[i] = (level_i[i] != '0) && (5'(i) < max_coeff_i);
    end
  end

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      rank[i] = ones_above(nonzero, i);
      below[i] = zeros_below(nonzero, i);
    end
    total_o = ones_above(nonzero, -1);
  end

  always_comb begin
    highest = '0;
    for (int i = 0; i < 16; i++) begin
      if (nonzero[i]) highest = 5'(i + 1);
    end
    zeros_o = 4'(highest - total_o);
  end

  // Compaction, highest frequency first
  always_comb begin
    list_o = '0;
    run_o = '0;
    for (int j = 0; j < 16; j++) begin
      for (int i = 0; i < 16; i++) begin
        if (nonzero[i] && rank[i] == 5'(j)) begin
          list_o[j] = list_o[j] | level_i[i];
          run_o[j] = run_o[j] | below[i];
        end
      end
    end
  end

  // Trailing ones
  always_comb begin
    for (int j = 0; j < 3; j++) begin
      is_one[j] = (5'(j) < total_o) && (list_o[j] == 16'sd1 || list_o[j] == -16'sd1);
    end
    if (!is_one[0]) ones_o = 2'd0;
    else if (!is_one[1]) ones_o = 2'd1;
    else if (!is_one[2]) ones_o = 2'd2;
    else ones_o = 2'd3;
    ones_sign_o = {list_o[0][15], list_o[1][15], list_o[2][15]};
  end

endmodule
