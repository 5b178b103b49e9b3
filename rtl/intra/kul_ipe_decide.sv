// Mode decisions of intra estimation. Engine results arrive in pairs and in job order, so
// each 4x4 and 8x8 block is decided before the next block's first result, which lets the
// predicted mode use the blocks already chosen.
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

  // Only the block, mode, sub-block and kind of the engine 0 tag are looked at
  // verilator lint_off UNUSEDSIGNAL
  job_t job;
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0] pred_mode;
  cost_t pair_sum;
  cost_t mode_cost[2];
  logic mode_ok[2];
  cost_t next_cost;
  logic [3:0] next_mode;
  logic next_valid;
  logic block_start;
  logic block_end;
  logic group_end;
  cost_t lambda_cost;

  assign job = job_i[0];
  assign lambda_cost = cost_t'(lambda_i);
  assign pair_sum = cost_t'(satd_i[0]) + cost_t'(satd_i[1]);

  // Predicted mode of the block the results belong to (8.3.1.1 and 8.3.2.1)
  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    logic a_ok;
    logic b_ok;
    logic [3:0] mode_a;
    logic [3:0] mode_b;
    mode_a = 4'd2;
    mode_b = 4'd2;
    if (job.kind == JobI8) begin
      bx   = {1'b0, job.blk[0]};
      by   = {1'b0, job.blk[1]};
      a_ok = (bx != 2'd0) || mb_left_i;
      b_ok = (by != 2'd0) || mb_up_i;
      if (bx != 2'd0) mode_a = i8_raster_q[{by[0], 1'b0}];
      else mode_a = left_i8_i[by[0]];
      if (by != 2'd0) mode_b = i8_raster_q[{1'b0, bx[0]}];
      else mode_b = up_modes_i[{bx[0], 1'b0}];
    end else begin
      bx   = {job.blk[2], job.blk[0]};
      by   = {job.blk[3], job.blk[1]};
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

  // Costs of the modes completed by this pair
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      mode_cost[e] = '0;
      mode_ok[e]   = 1'b0;
    end
    block_start = 1'b0;
    block_end   = 1'b0;
    group_end   = 1'b0;
    if (valid_i[0]) begin
      case (job.kind)
        JobI4: begin
          for (int e = 0; e < 2; e++) begin
            mode_ok[e] = job_i[e].valid && job_i[e].allowed;
            mode_cost[e] = cost_t'(satd_i[e]) + ((job_i[e].mode == pred_mode) ? lambda_cost :
                (lambda_cost << 2));
          end
          block_start = (job.mode == 4'd0);
          block_end   = (job.mode == 4'd8);
        end
        JobI8: begin
          mode_ok[0] = job.allowed && job.sub[1];
          mode_cost[0] = acc_q + pair_sum + ((job.mode == pred_mode) ? lambda_cost : (lambda_cost << 2));
          block_start = (job.mode == 4'd0) && !job.sub[1];
          block_end = (job.mode == 4'd8) && job.sub[1];
        end
        JobI16: begin
          mode_ok[0] = job.allowed && (job.sub == 4'd14);
          mode_cost[0] = acc_q + pair_sum;
          block_start = (job.mode == 4'd0) && (job.sub == 4'd0);
          block_end = (job.mode == 4'd3) && (job.sub == 4'd14);
        end
        JobChroma: begin
          mode_ok[0] = job.allowed && (job.sub == 4'd3);
          mode_cost[0] = acc_q + pair_sum;
          block_start = (job.mode == 4'd0) && (job.sub == 4'd0);
          block_end = (job.mode == 4'd3) && (job.sub == 4'd3);
        end
      endcase
      group_end = (job.kind == JobI4) || (job.kind == JobI8 && job.sub[1]) ||
          (job.kind == JobI16 && job.sub == 4'd14) || (job.kind == JobChroma && job.sub == 4'd3);
    end
  end

  // Running minimum, lowest mode on ties because modes arrive in increasing order
  always_comb begin
    next_cost  = block_start ? '0 : best_cost_q;
    next_mode  = block_start ? 4'd0 : best_mode_q;
    next_valid = block_start ? 1'b0 : best_valid_q;
    for (int e = 0; e < 2; e++) begin
      if (mode_ok[e] && (!next_valid || mode_cost[e] < next_cost)) begin
        next_cost  = mode_cost[e];
        next_mode  = job_i[e].mode;
        next_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i4_raster_q <= '0;
      i8_raster_q <= '0;
      i4_modes_q <= '0;
      i4_sum_q <= '0;
      i8_sum_q <= '0;
      best_cost_q <= '0;
      best_mode_q <= '0;
      best_valid_q <= 1'b0;
      acc_q <= '0;
      i16_mode_q <= '0;
      i16_cost_q <= '0;
      chroma_mode_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        i4_sum_q <= '0;
        i8_sum_q <= '0;
        acc_q <= '0;
        best_valid_q <= 1'b0;
      end else if (valid_i[0]) begin
        best_cost_q <= next_cost;
        best_mode_q <= next_mode;
        best_valid_q <= next_valid;
        acc_q <= group_end ? '0 : acc_q + pair_sum;
        if (block_end) begin
          case (job.kind)
            JobI4: begin
              i4_raster_q[{job.blk[3], job.blk[1], job.blk[2], job.blk[0]}] <= next_mode;
              i4_modes_q[job.blk] <= next_mode;
              i4_sum_q <= i4_sum_q + next_cost;
            end
            JobI8: begin
              i8_raster_q[job.blk[1:0]] <= next_mode;
              i8_sum_q <= i8_sum_q + next_cost;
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

  assign done_o = done_q;
  assign i4_modes_o = i4_modes_q;
  assign i4_cost_o = i4_sum_q + cost_t'(lambda_cost * 6);
  assign i8_modes_o = i8_raster_q;
  assign i8_cost_o = i8_sum_q + cost_t'(lambda_cost * 6);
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
      valid_i[0] && block_end |-> next_valid)
    else $error("kul_ipe_decide: block ended without an allowed mode");
`endif
// verilog_format: on

endmodule
