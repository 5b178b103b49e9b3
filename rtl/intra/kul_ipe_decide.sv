// Mode decisions of intra estimation. Engine results arrive in pairs and in job order, so
// each 4x4 and 8x8 block is decided before the next block's first result, which lets the
// predicted mode use the blocks already chosen. A pair passes a cost step, which sums the
// SATD and adds both possible mode penalties, and then a decision step, which picks the
// penalty by the predicted mode and keeps the running minimum.
module kul_ipe_decide
  import kul_pkg::*;
  import kul_ipe_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        start_i,
  input  logic  [ 6:0]                lambda_i,
  input  logic                        mb_left_i,
  input  logic                        mb_up_i,
  input  logic  [ 3:0][          3:0] left_i4_i,
  input  logic  [ 1:0][          3:0] left_i8_i,
  input  logic  [ 3:0][          3:0] up_modes_i,
  input  logic  [ 1:0]                valid_i,
  input  job_t  [ 1:0]                job_i,
  input  logic  [ 1:0][SatdWidth-1:0] satd_i,
  output logic                        done_o,
  output logic  [15:0][          3:0] i4_modes_o,
  output cost_t                       i4_cost_o,
  output logic  [ 3:0][          3:0] i8_modes_o,
  output cost_t                       i8_cost_o,
  output logic  [ 1:0]                i16_mode_o,
  output cost_t                       i16_cost_o,
  output logic  [ 1:0]                chroma_mode_o,
  output logic  [ 3:0][          3:0] i4_right_o,
  output logic  [ 1:0][          3:0] i8_right_o
);

  // Chosen modes in raster order of the 4x4 and 8x8 blocks
  logic [15:0][3:0] i4_raster_q;
  logic [3:0][3:0] i8_raster_q;
  logic [15:0][3:0] i4_modes_q;
  cost_t i4_sum_q;
  cost_t i8_sum_q;
  cost_t best_cost_q;
  logic [3:0] best_mode_q;
  logic best_valid_q;
  cost_t acc_q;
  logic [1:0] i16_mode_q;
  cost_t i16_cost_q;
  logic [1:0] chroma_mode_q;
  logic done_q;
  logic i4_add_q;
  logic i8_add_q;

  // Costs of a pair, registered once with each of the two mode penalties
  logic cost_valid_q;
  job_kind_e cost_kind_q;
  logic [3:0] cost_blk_q;
  logic [1:0][3:0] cost_mode_q;
  logic [1:0] cost_ok_q;
  logic cost_start_q;
  logic cost_end_q;
  cost_t [1:0] cost_hit_q;
  cost_t [1:0] cost_miss_q;

  // Only the block, mode, sub-block and kind of the engine 0 tag are looked at
  // verilator lint_off UNUSEDSIGNAL
  job_t job;
  // verilator lint_on UNUSEDSIGNAL
  cost_t pair_sum;
  cost_t [1:0] cost_base;
  logic [1:0] cost_ok;
  logic block_start;
  logic block_end;
  logic group_end;
  cost_t lambda_cost;
  cost_t lambda_miss;
  cost_t lambda_six;
  logic [3:0] pred_mode;
  cost_t [1:0] mode_cost;
  logic [1:0] take;
  cost_t next_cost;
  logic [3:0] next_mode;
  logic next_valid;

  assign job = job_i[0];
  assign lambda_cost = cost_t'(lambda_i);
  assign lambda_miss = lambda_cost << 2;
  assign lambda_six = cost_t'(lambda_cost * 6);
  assign pair_sum = cost_t'(satd_i[0]) + cost_t'(satd_i[1]);

  // Cost step. The penalty depends on the predicted mode, which waits for the decision of
  // the block before, so both penalties are added here and the decision step picks one.
  always_comb begin
    cost_ok     = '0;
    cost_base   = '0;
    block_start = 1'b0;
    block_end   = 1'b0;
    group_end   = 1'b0;
    if (valid_i[0]) begin
      case (job.kind)
        JobI4: begin
          for (int e = 0; e < 2; e++) begin
            cost_ok[e]   = job_i[e].valid && job_i[e].allowed;
            cost_base[e] = cost_t'(satd_i[e]);
          end
          block_start = (job.mode == 4'd0);
          block_end   = (job.mode == 4'd8);
        end
        JobI8: begin
          cost_ok[0]   = job.allowed && job.sub[1];
          cost_base[0] = acc_q + pair_sum;
          block_start  = (job.mode == 4'd0) && !job.sub[1];
          block_end    = (job.mode == 4'd8) && job.sub[1];
        end
        JobI16: begin
          cost_ok[0]   = job.allowed && (job.sub == 4'd14);
          cost_base[0] = acc_q + pair_sum;
          block_start  = (job.mode == 4'd0) && (job.sub == 4'd0);
          block_end    = (job.mode == 4'd3) && (job.sub == 4'd14);
        end
        JobChroma: begin
          cost_ok[0]   = job.allowed && (job.sub == 4'd3);
          cost_base[0] = acc_q + pair_sum;
          block_start  = (job.mode == 4'd0) && (job.sub == 4'd0);
          block_end    = (job.mode == 4'd3) && (job.sub == 4'd3);
        end
      endcase
      group_end = (job.kind == JobI4) || (job.kind == JobI8 && job.sub[1]) ||
          (job.kind == JobI16 && job.sub == 4'd14) || (job.kind == JobChroma && job.sub == 4'd3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_valid_q <= 1'b0;
      cost_kind_q  <= JobI4;
      cost_blk_q   <= '0;
      cost_mode_q  <= '0;
      cost_ok_q    <= '0;
      cost_start_q <= 1'b0;
      cost_end_q   <= 1'b0;
      cost_hit_q   <= '0;
      cost_miss_q  <= '0;
      acc_q        <= '0;
    end else begin
      cost_valid_q <= valid_i[0] && !start_i;
      if (start_i) begin
        acc_q <= '0;
      end else if (valid_i[0]) begin
        acc_q        <= group_end ? '0 : acc_q + pair_sum;
        cost_kind_q  <= job.kind;
        cost_blk_q   <= job.blk;
        cost_mode_q  <= {job_i[1].mode, job.mode};
        cost_ok_q    <= cost_ok;
        cost_start_q <= block_start;
        cost_end_q   <= block_end;
        for (int e = 0; e < 2; e++) begin
          if (job.kind == JobI4 || job.kind == JobI8) begin
            cost_hit_q[e]  <= cost_base[e] + lambda_cost;
            cost_miss_q[e] <= cost_base[e] + lambda_miss;
          end else begin
            cost_hit_q[e]  <= cost_base[e];
            cost_miss_q[e] <= cost_base[e];
          end
        end
      end
    end
  end

  // Predicted mode of the block the costs belong to (8.3.1.1 and 8.3.2.1)
  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    logic a_ok;
    logic b_ok;
    logic [3:0] mode_a;
    logic [3:0] mode_b;
    mode_a = 4'd2;
    mode_b = 4'd2;
    if (cost_kind_q == JobI8) begin
      bx   = {1'b0, cost_blk_q[0]};
      by   = {1'b0, cost_blk_q[1]};
      a_ok = (bx != 2'd0) || mb_left_i;
      b_ok = (by != 2'd0) || mb_up_i;
      if (bx != 2'd0) mode_a = i8_raster_q[{by[0], 1'b0}];
      else mode_a = left_i8_i[by[0]];
      if (by != 2'd0) mode_b = i8_raster_q[{1'b0, bx[0]}];
      else mode_b = up_modes_i[{bx[0], 1'b0}];
    end else begin
      bx   = {cost_blk_q[2], cost_blk_q[0]};
      by   = {cost_blk_q[3], cost_blk_q[1]};
      a_ok = (bx != 2'd0) || mb_left_i;
      b_ok = (by != 2'd0) || mb_up_i;
      if (bx != 2'd0) mode_a = i4_raster_q[{by, bx-2'd1}];
      else mode_a = left_i4_i[by];
      if (by != 2'd0) mode_b = i4_raster_q[{by-2'd1, bx}];
      else mode_b = up_modes_i[bx];
    end
    if (!a_ok || !b_ok) pred_mode = 4'd2;
    else pred_mode = (mode_a < mode_b) ? mode_a : mode_b;
  end

  // Running minimum, lowest mode on ties because modes arrive in increasing order. The
  // three comparisons run side by side: engine 1 is measured against engine 0 when
  // engine 0 wins, and against the kept cost otherwise.
  always_comb begin
    logic base_valid;
    logic below_0;
    logic below_1;
    logic below_pair;
    for (int e = 0; e < 2; e++) begin
      mode_cost[e] = (cost_mode_q[e] == pred_mode) ? cost_hit_q[e] : cost_miss_q[e];
    end
    base_valid = best_valid_q && !cost_start_q;
    below_0 = mode_cost[0] < best_cost_q;
    below_1 = mode_cost[1] < best_cost_q;
    below_pair = mode_cost[1] < mode_cost[0];
    take[0] = cost_ok_q[0] && (!base_valid || below_0);
    take[1] = cost_ok_q[1] && (take[0] ? below_pair : (!base_valid || below_1));
    if (take[1]) begin
      next_cost = mode_cost[1];
      next_mode = cost_mode_q[1];
    end else if (take[0]) begin
      next_cost = mode_cost[0];
      next_mode = cost_mode_q[0];
    end else begin
      next_cost = cost_start_q ? '0 : best_cost_q;
      next_mode = cost_start_q ? 4'd0 : best_mode_q;
    end
    next_valid = base_valid || (|take);
  end

  // Decision step. A block's cost is added to its sum a cycle later from best_cost_q, to
  // keep the comparison and the sum out of one cycle. The sums start at the 6 * lambda of
  // the macroblock, so the costs leave straight from the registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i4_raster_q <= '0;
      i8_raster_q <= '0;
      i4_modes_q <= '0;
      i4_sum_q <= '0;
      i8_sum_q <= '0;
      i4_add_q <= 1'b0;
      i8_add_q <= 1'b0;
      best_cost_q <= '0;
      best_mode_q <= '0;
      best_valid_q <= 1'b0;
      i16_mode_q <= '0;
      i16_cost_q <= '0;
      chroma_mode_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q   <= 1'b0;
      i4_add_q <= 1'b0;
      i8_add_q <= 1'b0;
      if (start_i) begin
        i4_sum_q <= lambda_six;
        i8_sum_q <= lambda_six;
        best_valid_q <= 1'b0;
      end else begin
        if (i4_add_q) i4_sum_q <= i4_sum_q + best_cost_q;
        if (i8_add_q) i8_sum_q <= i8_sum_q + best_cost_q;
        if (cost_valid_q) begin
          best_cost_q  <= next_cost;
          best_mode_q  <= next_mode;
          best_valid_q <= next_valid;
          if (cost_end_q) begin
            case (cost_kind_q)
              JobI4: begin
                i4_raster_q[{
                  cost_blk_q[3], cost_blk_q[1], cost_blk_q[2], cost_blk_q[0]
                }] <= next_mode;
                i4_modes_q[cost_blk_q] <= next_mode;
                i4_add_q <= 1'b1;
              end
              JobI8: begin
                i8_raster_q[cost_blk_q[1:0]] <= next_mode;
                i8_add_q <= 1'b1;
              end
              JobI16: begin
                i16_mode_q <= next_mode[1:0];
                i16_cost_q <= next_cost;
              end
              JobChroma: begin
                chroma_mode_q <= next_mode[1:0];
                done_q <= 1'b1;
              end
            endcase
          end
        end
      end
    end
  end

  assign done_o = done_q;
  assign i4_modes_o = i4_modes_q;
  assign i4_cost_o = i4_sum_q;
  assign i8_modes_o = i8_raster_q;
  assign i8_cost_o = i8_sum_q;
  assign i16_mode_o = i16_mode_q;
  assign i16_cost_o = i16_cost_q;
  assign chroma_mode_o = chroma_mode_q;
  for (genvar r = 0; r < 4; r++) begin : g_i4_right
    assign i4_right_o[r] = i4_raster_q[4*r+3];
  end
  assign i8_right_o = {i8_raster_q[3], i8_raster_q[1]};

  // verilog_format: off
`ifndef SYNTHESIS
  pairs_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[1] |-> valid_i[0] && (job_i[1].kind == job_i[0].kind))
    else $error("kul_ipe_decide: engine results out of step");
  block_has_mode : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cost_valid_q && cost_end_q |-> next_valid)
    else $error("kul_ipe_decide: block ended without an allowed mode");
`endif
// verilog_format: on

endmodule
