// DC levels of kul_rec_bits: a copy of dc_level_q that loads all ones above the four
// chroma levels of the second component (mutant M48). dc_level_q is read only by u_dc_len,
// and every block it takes scans the same in both, because a chroma DC block is scanned at
// maxNumCoeff 4 and a luma DC load writes every level.
module kul_rec_bits_dc_props
  import kul_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     p_pic_i,
    input logic                     left_avail_i,
    input logic                     up_avail_i,
    input logic    [ 3:0][4:0]      left_tc_i,
    input logic    [ 3:0][4:0]      up_tc_i,
    input logic    [ 1:0][1:0][4:0] left_chroma_tc_i,
    input logic    [ 1:0][1:0][4:0] up_chroma_tc_i,
    input logic    [15:0][4:0]      luma_tc_i,
    input logic    [ 1:0][3:0][4:0] chroma_tc_i,
    input logic                     blk_valid_i,
    input logic    [ 4:0]           blk_slot_i,
    input logic                     blk_ac_i,
    input level_t  [15:0]           blk_level_i,
    input logic                     luma_dc_valid_i,
    input level_t  [15:0]           luma_dc_i,
    input logic                     chroma_dc_valid_i,
    input level_t  [ 1:0][3:0]      chroma_dc_i,
    input mb_rec_t                  rec_i,
    input level_t  [15:0]           level_a_i,
    input level_t  [15:0]           level_b_i
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic idle;
  logic [15:0] bits;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_rec_bits u_bits (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .p_pic_i          (p_pic_i),
      .left_avail_i     (left_avail_i),
      .up_avail_i       (up_avail_i),
      .left_tc_i        (left_tc_i),
      .up_tc_i          (up_tc_i),
      .left_chroma_tc_i (left_chroma_tc_i),
      .up_chroma_tc_i   (up_chroma_tc_i),
      .luma_tc_i        (luma_tc_i),
      .chroma_tc_i      (chroma_tc_i),
      .blk_valid_i      (blk_valid_i),
      .blk_slot_i       (blk_slot_i),
      .blk_ac_i         (blk_ac_i),
      .blk_level_i      (blk_level_i),
      .luma_dc_valid_i  (luma_dc_valid_i),
      .luma_dc_i        (luma_dc_i),
      .chroma_dc_valid_i(chroma_dc_valid_i),
      .chroma_dc_i      (chroma_dc_i),
      .rec_i            (rec_i),
      .idle_o           (idle),
      .bits_o           (bits)
  );

  // Reset first
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // The mutant's register, with the loads of dc_level_q
  level_t [15:0] mutant_level_q;

  always_ff @(posedge clk_i) begin
    if (luma_dc_valid_i) begin
      mutant_level_q <= luma_dc_i;
    end else if (chroma_dc_valid_i) begin
      mutant_level_q <= '0;
      mutant_level_q[3:0] <= chroma_dc_i[0];
    end else if (u_bits.chroma_second_q) begin
      mutant_level_q <= '1;
      mutant_level_q[3:0] <= u_bits.chroma_second_level_q;
    end
  end

  // Every block that enters u_dc_len reads the same levels in both, except the twelve
  // above a chroma DC block
  always_comb begin
    if (rst_ni && !first_q && u_bits.dc_valid_q) begin
      chroma_levels_agree : assert (mutant_level_q[3:0] == u_bits.dc_level_q[3:0]);
      if (!u_bits.dc_chroma_q) begin
        luma_levels_agree : assert (mutant_level_q == u_bits.dc_level_q);
      end
    end
  end

  // A chroma DC block is scanned at maxNumCoeff 4, where those twelve levels are not read
  level_t [1:0][15:0] levels;
  logic [1:0][4:0] total;
  logic [1:0][1:0] ones;
  logic [1:0][2:0] ones_sign;
  logic [1:0][3:0] zeros;
  level_t [1:0][15:0] list;
  logic [1:0][15:0][3:0] run;

  assign levels[0] = level_a_i;
  assign levels[1] = {level_b_i[15:4], level_a_i[3:0]};

  for (genvar v = 0; v < 2; v++) begin : g_scan
    kul_cavlc_scan u_scan (
        .level_i    (levels[v]),
        .max_coeff_i(5'd4),
        .total_o    (total[v]),
        .ones_o     (ones[v]),
        .ones_sign_o(ones_sign[v]),
        .zeros_o    (zeros[v]),
        .list_o     (list[v]),
        .run_o      (run[v])
    );
  end

  always_comb begin
    scan_agrees :
    assert ((total[0] == total[1]) && (ones[0] == ones[1]) &&
                          (ones_sign[0] == ones_sign[1]) && (zeros[0] == zeros[1]) &&
                          (list[0] == list[1]) && (run[0] == run[1]));
  end

endmodule
