// One candidate of the kul_ime_sad array: 256 absolute differences summed into the nine
// partition SADs over four register stages
module kul_ime_lane
  import kul_pkg::*;
  import kul_motion_pkg::*;
(
  input  logic                            clk_i,
  input  beat_t [        15:0]            src_i,
  input  logic  [        15:0][15:0][7:0] ref_i,
  output logic  [ImeParts-1:0][15:0]      part_o
);

  typedef logic [9:0] row_sum_t;
  typedef logic [11:0] sad4_t;
  typedef logic [13:0] sad8_t;
  typedef logic [15:0] sad_t;

  // Absolute differences, summed per 4-pixel row of each 4x4 block
  row_sum_t [15:0][3:0] row_sum_d;
  row_sum_t [15:0][3:0] row_sum_q;

  always_comb begin
    /* verilator unroll_full */
    for (int unsigned b = 0; b < 16; b++) begin
      /* verilator unroll_full */
      for (int unsigned i = 0; i < 4; i++) begin
        row_sum_d[b][i] = '0;
        /* verilator unroll_full */
        for (int unsigned j = 0; j < 4; j++) begin
          logic [7:0] s;
          logic [7:0] r;
          logic [7:0] ad;
          s  = src_i[4*(b>>2)+i][8*(4*(b&3)+j)+:8];
          r  = ref_i[4*(b>>2)+i][4*(b&3)+j];
          ad = (s > r) ? s - r : r - s;
          row_sum_d[b][i] += row_sum_t'(ad);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_sum_q <= row_sum_d;
  end

  // 4x4 sums
  sad4_t [15:0] sad4_q;

  always_ff @(posedge clk_i) begin
    /* verilator unroll_full */
    for (int unsigned b = 0; b < 16; b++) begin
      sad4_q[b] <= sad4_t'(row_sum_q[b][0]) + sad4_t'(row_sum_q[b][1]) +
          sad4_t'(row_sum_q[b][2]) + sad4_t'(row_sum_q[b][3]);
    end
  end

  // 8x8 sums
  sad8_t [3:0] sad8_q;

  always_ff @(posedge clk_i) begin
    /* verilator unroll_full */
    for (int unsigned q = 0; q < 4; q++) begin
      sad8_q[q] <= sad8_t'(sad4_q[8*(q>>1)+2*(q&1)]) + sad8_t'(sad4_q[8*(q>>1)+2*(q&1)+1]) +
          sad8_t'(sad4_q[8*(q>>1)+2*(q&1)+4]) + sad8_t'(sad4_q[8*(q>>1)+2*(q&1)+5]);
    end
  end

  // Partition sums: 16x16, 16x8 top and bottom, 8x16 left and right, four 8x8
  sad_t [ImeParts-1:0] part_q;

  always_ff @(posedge clk_i) begin
    part_q[0] <= sad_t'(sad8_q[0]) + sad_t'(sad8_q[1]) + sad_t'(sad8_q[2]) + sad_t'(sad8_q[3]);
    part_q[1] <= sad_t'(sad8_q[0]) + sad_t'(sad8_q[1]);
    part_q[2] <= sad_t'(sad8_q[2]) + sad_t'(sad8_q[3]);
    part_q[3] <= sad_t'(sad8_q[0]) + sad_t'(sad8_q[2]);
    part_q[4] <= sad_t'(sad8_q[1]) + sad_t'(sad8_q[3]);
    /* verilator unroll_full */
    for (int unsigned q = 0; q < 4; q++) begin
      part_q[5+q] <= sad_t'(sad8_q[q]);
    end
  end

  assign part_o = part_q;

endmodule
