// Search datapath of kul_ime. A 16 by (Lanes + 15) register array shifts in one window
// row a cycle and presents Lanes horizontally adjacent candidates, starting at column_i
// of the band, to as many kul_ime_lane instances, each of which sums its nine partition
// SADs. The vector cost is added, and a two-stage minimum per partition feeds the running
// best of the macroblock.
module kul_ime_sad
  import kul_pkg::*;
  import kul_motion_pkg::*;
#(
  parameter int unsigned Lanes = ImeLanes
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         load_i,
  input  logic     [  Lanes+14:0][7:0] row_i,
  input  ime_tag_t                     tag_i,
  input  logic     [         4:0]      column_i,
  input  beat_t    [        15:0]      src_i,
  input  mv_t      [         1:0]      pest_i,
  input  logic     [         1:0][6:0] lambda_i,
  output logic                         best_valid_o,
  output logic                         best_slot_o,
  output ime_key_t [ImeParts-1:0]      best_o,
  output logic                         busy_o
);

  localparam int unsigned Columns = ImeCols - ImeLanes + Lanes;
  localparam int unsigned Groups = (Lanes > 4) ? Lanes / 4 : 1;
  localparam int unsigned GroupLanes = Lanes / Groups;
  localparam int unsigned Pairs = (Groups > 4) ? Groups / 4 : 1;
  localparam int unsigned PairGroups = Groups / Pairs;

  typedef logic [15:0] sad_t;
  typedef logic [12:0] mv_cost_t;

  // Reference array
  // Every loop of this module carries an unroll_full pragma, so that Verilator selects the
  // packed arrays at constant offsets. Rolled, they simulate about three times slower.
  logic [15:0][Columns-1:0][7:0] array_q;
  ime_tag_t tag0_q;
  logic [4:0] column0_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      /* verilator unroll_full */
      for (int unsigned r = 0; r < 15; r++) begin
        array_q[r] <= array_q[r+1];
      end
      array_q[15] <= row_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag0_q <= '0;
      column0_q <= '0;
    end else begin
      tag0_q <= tag_i;
      tag0_q.valid <= load_i && tag_i.valid;
      column0_q <= column_i;
    end
  end

  // Partition SADs, one lane a candidate, ready with tag4_q
  sad_t [Lanes-1:0][ImeParts-1:0] part_q;

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    logic [15:0][15:0][7:0] lane_ref;

    always_comb begin
      /* verilator unroll_full */
      for (int unsigned r = 0; r < 16; r++) begin
        lane_ref[r] = array_q[r][k+:16];
      end
    end

    kul_ime_lane u_lane (
        .clk_i (clk_i),
        .src_i (src_i),
        .ref_i (lane_ref),
        .part_o(part_q[k])
    );
  end

  // Vector cost lengths against the macroblock's predictor
  logic [Lanes-1:0][3:0] len_x_d;
  logic [3:0] len_y_d;
  ime_tag_t tag1_q;
  logic [Lanes-1:0][3:0] len_x_q;
  logic [3:0] len_y_q;

  always_comb begin
    mv_t pest;
    logic signed [13:0] dy4;
    pest = pest_i[tag0_q.slot];
    dy4 = signed'(14'({tag0_q.dy_index, 2'b00})) - 14'sd128;
    len_y_d = mvd_bitlen(dy4 - 14'(pest.y));
    /* verilator unroll_full */
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic [6:0] dx_offset;
      logic signed [13:0] dx4;
      dx_offset = {tag0_q.band, column0_q + 5'(k)};
      dx4 = signed'(14'({dx_offset, 2'b00})) - 14'sd256;
      len_x_d[k] = mvd_bitlen(dx4 - 14'(pest.x));
    end
  end

  always_ff @(posedge clk_i) begin
    len_x_q <= len_x_d;
    len_y_q <= len_y_d;
  end

  // Vector bits and the lambda product
  logic [Lanes-1:0][5:0] bits_q;
  ime_tag_t tag2_q;
  mv_cost_t [Lanes-1:0] mv_cost3_q;
  ime_tag_t tag3_q;
  mv_cost_t [Lanes-1:0] mv_cost4_q;
  ime_tag_t tag4_q;
  logic [4:0] column1_q;
  logic [4:0] column2_q;
  logic [4:0] column3_q;
  logic [4:0] column4_q;

  always_ff @(posedge clk_i) begin
    /* verilator unroll_full */
    for (int unsigned k = 0; k < Lanes; k++) begin
      bits_q[k] <= ((6'(len_x_q[k]) + 6'(len_y_q)) << 1) + 6'd2;
      mv_cost3_q[k] <= mv_cost_t'(lambda_i[tag2_q.slot]) * mv_cost_t'(bits_q[k]);
    end
    mv_cost4_q <= mv_cost3_q;
  end

  // Costs and compare keys
  ime_key_t [Lanes-1:0][ImeParts-1:0] key_q;
  ime_tag_t tag5_q;

  always_ff @(posedge clk_i) begin
    /* verilator unroll_full */
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic [6:0] dx_offset;
      logic [6:0] abs_dx;
      logic [6:0] abs_dy;
      dx_offset = {tag4_q.band, column4_q + 5'(k)};
      abs_dx = dx_offset[6] ? {1'b0, dx_offset[5:0]} : 7'd64 - dx_offset;
      abs_dy = tag4_q.dy_index[5] ? {2'b0, tag4_q.dy_index[4:0]} : 7'd32 - {1'b0, tag4_q.dy_index};
      /* verilator unroll_full */
      for (int unsigned p = 0; p < ImeParts; p++) begin
        key_q[k][p].cost <= ImeCostWidth'(part_q[k][p]) + ImeCostWidth'(mv_cost4_q[k]);
        key_q[k][p].l1   <= abs_dx + abs_dy;
        key_q[k][p].dy   <= tag4_q.dy_index;
        key_q[k][p].dx   <= dx_offset;
      end
    end
  end

  // Minimum over the lanes, for 32 lanes 32 to 8, 8 to 2, then 2 to 1 with the running
  // best. Fewer lanes take the same three stages with narrower trees.
  ime_key_t [Groups-1:0][ImeParts-1:0] group_min;
  ime_key_t [Groups-1:0][ImeParts-1:0] group_min_q;
  ime_key_t [Pairs-1:0][ImeParts-1:0] pair_min;
  ime_key_t [Pairs-1:0][ImeParts-1:0] pair_min_q;
  ime_key_t [ImeParts-1:0] row_min;
  ime_tag_t tag6_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last stage needs only the flags of its tag
  ime_tag_t tag7_q;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_ime_min #(
    .Keys(Lanes),
    .Ways(GroupLanes)
  ) u_group_min (
    .keys_i(key_q),
    .min_o (group_min)
  );

  kul_ime_min #(
    .Keys(Groups),
    .Ways(PairGroups)
  ) u_pair_min (
    .keys_i(group_min_q),
    .min_o (pair_min)
  );

  kul_ime_min #(
    .Keys(Pairs),
    .Ways(Pairs)
  ) u_row_min (
    .keys_i(pair_min_q),
    .min_o (row_min)
  );

  always_ff @(posedge clk_i) begin
    group_min_q <= group_min;
    pair_min_q <= pair_min;
  end

  // Running best of the macroblock
  ime_key_t [ImeParts-1:0] best_q;

  always_ff @(posedge clk_i) begin
    if (tag7_q.valid) begin
      /* verilator unroll_full */
      for (int unsigned p = 0; p < ImeParts; p++) begin
        best_q[p] <= tag7_q.first ? row_min[p] : key_min(best_q[p], row_min[p]);
      end
    end
  end

  // Stage tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= '0;
      tag2_q <= '0;
      tag3_q <= '0;
      tag4_q <= '0;
      tag5_q <= '0;
      tag6_q <= '0;
      tag7_q <= '0;
      column1_q <= '0;
      column2_q <= '0;
      column3_q <= '0;
      column4_q <= '0;
      best_valid_o <= 1'b0;
      best_slot_o <= 1'b0;
    end else begin
      tag1_q <= tag0_q;
      tag2_q <= tag1_q;
      tag3_q <= tag2_q;
      tag4_q <= tag3_q;
      tag5_q <= tag4_q;
      tag6_q <= tag5_q;
      tag7_q <= tag6_q;
      column1_q <= column0_q;
      column2_q <= column1_q;
      column3_q <= column2_q;
      column4_q <= column3_q;
      best_valid_o <= tag7_q.valid && tag7_q.last;
      best_slot_o <= tag7_q.slot;
    end
  end

  assign best_o = best_q;
  assign busy_o = tag0_q.valid || tag1_q.valid || tag2_q.valid || tag3_q.valid ||
      tag4_q.valid || tag5_q.valid || tag6_q.valid || tag7_q.valid;

// verilog_format: off
`ifndef SYNTHESIS
  if ((Lanes == 0) || (ImeLanes % Lanes != 0)) begin : g_lanes_check
    $error("kul_ime_sad: %0d lanes do not divide %0d", Lanes, ImeLanes);
  end

  column_in_band : assert property (@(posedge clk_i) disable iff (!rst_ni) load_i && tag_i.valid
      |-> (32'(column_i) % Lanes == 0) && (32'(column_i) + Lanes <= ImeLanes))
    else $error("kul_ime_sad: first lane at column %0d of the band", column_i);
  first_before_last : assert property (@(posedge clk_i) disable iff (!rst_ni) tag7_q.valid &&
      tag7_q.last |-> !tag7_q.first)
    else $error("kul_ime_sad: a macroblock with a single candidate row");
`endif
// verilog_format: on

endmodule
