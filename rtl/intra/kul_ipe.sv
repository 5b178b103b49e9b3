// Intra estimation on source samples. A macroblock and its upper neighbours are captured
// from the fetch beats, then two prediction front ends feed two SATD engines with every
// 4x4 block of every Intra4x4, Intra8x8, Intra16x16 and chroma mode, and the decision
// logic keeps the cheapest mode of each block. I and P pictures are estimated alike.
module kul_ipe
  import kul_pkg::*;
  import kul_ipe_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic        clk_i,
  // The assertions sample rst_ni in their disable condition
  // verilator lint_off SYNCASYNCNET
  input  logic        rst_ni,
  // verilator lint_on SYNCASYNCNET
  // Only the width is used
  // verilator lint_off UNUSEDSIGNAL
  input  pic_t        pic_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic        pic_start_i,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  mb_token_t   in_token_i,
  input  mb_beat_t    in_beat_i,
  input  logic        final_valid_i,
  // The row store keeps the bottom intra modes of a final record
  // verilator lint_off UNUSEDSIGNAL
  input  mb_rec_t     final_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output ipe_result_t out_o
);

  localparam int unsigned MaxWidth = Cfg.max_width_mbs;
  localparam int unsigned ColWidth = $clog2(MaxWidth);
  localparam int unsigned InBeats = 28;
  // Results wait here for kul_rec, which joins them with the refine results two stages
  // later, so the search stage keeps taking macroblocks meanwhile
  localparam int unsigned ResultDepth = 4;

  typedef enum logic [2:0] {
    StCapture,
    StEval,
    StWait,
    StOut
  } state_e;

  typedef logic [15:0][7:0] row_t;
  typedef logic signed [17:0] gradient_t;

  state_e state_q;
  logic [4:0] beat_q;
  mb_token_t token_q;
  logic mb_left_q;
  logic mb_up_q;
  logic mb_up_left_q;
  logic mb_up_right_q;

  // Macroblock and neighbour samples
  logic [15:0][15:0][7:0] src_q;
  logic [1:0][7:0][7:0][7:0] chroma_src_q;
  logic [23:0][7:0] top_q;
  logic [7:0] corner_q;
  logic [1:0][7:0][7:0] chroma_top_q;
  logic [1:0][7:0] chroma_corner_q;
  logic [15:0][7:0] left_q;
  logic [1:0][7:0][7:0] chroma_left_q;
  logic [3:0][3:0] left_i4_q;
  logic [1:0][3:0] left_i8_q;
  logic [3:0][3:0] up_modes;

  // Intra16x16 and chroma DC and plane parameters
  logic [7:0] dc16_q;
  logic [1:0][3:0][7:0] chroma_dc_q;
  gradient_t plane_h_q;
  gradient_t plane_v_q;
  plane_t plane_b_q;
  plane_t plane_c_q;
  plane_t plane_a_q;
  plane_t [15:0] plane_bx_q;
  plane_t [15:0] plane_cy_q;
  gradient_t [1:0] chroma_h_q;
  gradient_t [1:0] chroma_v_q;
  plane_t [1:0] chroma_b_q;
  plane_t [1:0] chroma_c_q;
  plane_t [1:0] chroma_a_q;
  plane_t [1:0][7:0] chroma_bx_q;
  plane_t [1:0][7:0] chroma_cy_q;

  // Job sequencer
  job_kind_e phase_q;
  logic [3:0] outer_q;
  logic [3:0] inner_q;
  logic [2:0] pair_q;
  logic issue;
  logic last_job;
  job_t [1:0] jobs;

  logic in_handshake;
  logic result_push;
  logic result_ready;
  ipe_result_t result;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  logic decide_start;
  logic [1:0] pred_valid;
  job_t [1:0] pred_job;
  blk4_t [1:0] pred_src;
  blk4_t [1:0] pred_blk;
  logic [1:0] satd_valid;
  job_t [1:0] satd_job;
  logic [1:0][SatdWidth-1:0] satd;
  logic decide_done;
  logic [15:0][3:0] i4_modes;
  cost_t i4_cost;
  logic [3:0][3:0] i8_modes;
  cost_t i8_cost;
  logic [1:0] i16_mode;
  cost_t i16_cost;
  logic [1:0] chroma_mode;
  logic [3:0][3:0] i4_right;
  logic [1:0][3:0] i8_right;
  logic [15:0] row_rdata;
  logic [15:0] row_wdata;

  assign in_ready_o   = (state_q == StCapture);
  assign in_handshake = in_valid_i && in_ready_o;
  assign result_push  = (state_q == StOut) && result_ready;

  // Upper modes row store, written from the final records of every picture. Any other
  // type (inter, P_Skip, Intra16x16, I_PCM) enters the predicted mode as 2, because
  // constrained_intra_pred_flag is 0 and such a neighbour is available.
  always_comb begin
    row_wdata = {4{4'd2}};
    if (final_i.mb_type == MbI4x4 || final_i.mb_type == MbI8x8) begin
      row_wdata = {
        final_i.intra_modes[15],
        final_i.intra_modes[14],
        final_i.intra_modes[11],
        final_i.intra_modes[10]
      };
    end
  end

  kul_ram_1r1w #(
    .Depth(MaxWidth),
    .Width(16)
  ) u_row_store (
    .clk_i  (clk_i),
    .we_i   (final_valid_i),
    .waddr_i(ColWidth'(final_i.token.x)),
    .wdata_i(row_wdata),
    .re_i   (in_handshake && in_beat_i.last),
    .raddr_i(ColWidth'(in_token_i.x)),
    .rdata_o(row_rdata)
  );

  assign up_modes = row_rdata;

  // Capture
  always_ff @(posedge clk_i) begin
    if (in_handshake) begin
      row_t beat;
      beat = in_beat_i.data;
      if (beat_q < 5'd16) begin
        src_q[beat_q[3:0]] <= beat;
      end else if (beat_q < 5'd24) begin
        for (int i = 0; i < 8; i++) begin
          chroma_src_q[0][beat_q[2:0]][i] <= beat[2*i];
          chroma_src_q[1][beat_q[2:0]][i] <= beat[2*i+1];
        end
      end else if (beat_q == 5'd24) begin
        top_q[15:0] <= beat;
      end else if (beat_q == 5'd25) begin
        top_q[23:16] <= beat[7:0];
        corner_q <= beat[8];
      end else if (beat_q == 5'd26) begin
        for (int i = 0; i < 8; i++) begin
          chroma_top_q[0][i] <= beat[2*i];
          chroma_top_q[1][i] <= beat[2*i+1];
        end
      end else begin
        chroma_corner_q[0] <= beat[0];
        chroma_corner_q[1] <= beat[1];
      end
    end

    // The right column becomes the next macroblock's left column
    if (result_push) begin
      for (int y = 0; y < 16; y++) left_q[y] <= src_q[y][15];
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < 8; y++) chroma_left_q[c][y] <= chroma_src_q[c][y][7];
      end
    end
  end

  // DC and plane parameters (8.3.3 and 8.3.4), settled a few cycles after capture
  always_ff @(posedge clk_i) begin
    int sum_top;
    int sum_left;
    int h;
    int v;
    sum_top  = 0;
    sum_left = 0;
    for (int k = 0; k < 16; k++) begin
      sum_top += int'(top_q[k]);
      sum_left += int'(left_q[k]);
    end
    if (mb_up_q && mb_left_q) dc16_q <= 8'((sum_top + sum_left + 16) >> 5);
    else if (mb_left_q) dc16_q <= 8'((sum_left + 8) >> 4);
    else if (mb_up_q) dc16_q <= 8'((sum_top + 8) >> 4);
    else dc16_q <= 8'd128;

    h = 0;
    v = 0;
    for (int k = 0; k < 8; k++) begin
      h += (k + 1) * (int'(top_q[8+k]) - ((k == 7) ? int'(corner_q) : int'(top_q[6-k])));
      v += (k + 1) * (int'(left_q[8+k]) - ((k == 7) ? int'(corner_q) : int'(left_q[6-k])));
    end
    plane_h_q <= gradient_t'(h);
    plane_v_q <= gradient_t'(v);
    plane_b_q <= plane_t'((5 * int'(plane_h_q) + 32) >>> 6);
    plane_c_q <= plane_t'((5 * int'(plane_v_q) + 32) >>> 6);
    plane_a_q <= plane_t'(16 * (int'(left_q[15]) + int'(top_q[15])) + 16);
    for (int k = 0; k < 16; k++) begin
      plane_bx_q[k] <= plane_t'(int'(plane_b_q) * (k - 7));
      plane_cy_q[k] <= plane_t'(int'(plane_c_q) * (k - 7));
    end

    for (int c = 0; c < 2; c++) begin
      for (int blk = 0; blk < 4; blk++) begin
        int   st;
        int   sl;
        logic top_first;
        st = 0;
        sl = 0;
        for (int k = 0; k < 4; k++) begin
          st += int'(chroma_top_q[c][4*(blk&1)+k]);
          sl += int'(chroma_left_q[c][4*(blk>>1)+k]);
        end
        // Blocks on the diagonal use both edges, block 1 prefers the top, block 2 the left
        top_first = (blk != 2);
        if ((blk == 0 || blk == 3) && mb_up_q && mb_left_q) begin
          chroma_dc_q[c][blk] <= 8'((st + sl + 4) >> 3);
        end else if (top_first && mb_up_q) begin
          chroma_dc_q[c][blk] <= 8'((st + 2) >> 2);
        end else if (mb_left_q) begin
          chroma_dc_q[c][blk] <= 8'((sl + 2) >> 2);
        end else if (mb_up_q) begin
          chroma_dc_q[c][blk] <= 8'((st + 2) >> 2);
        end else begin
          chroma_dc_q[c][blk] <= 8'd128;
        end
      end

      h = 0;
      v = 0;
      for (int k = 0; k < 4; k++) begin
        h += (k + 1) * (int'(chroma_top_q[c][4+k]) -
            ((k == 3) ? int'(chroma_corner_q[c]) : int'(chroma_top_q[c][2-k])));
        v += (k + 1) * (int'(chroma_left_q[c][4+k]) -
            ((k == 3) ? int'(chroma_corner_q[c]) : int'(chroma_left_q[c][2-k])));
      end
      chroma_h_q[c] <= gradient_t'(h);
      chroma_v_q[c] <= gradient_t'(v);
      chroma_b_q[c] <= plane_t'((34 * int'(chroma_h_q[c]) + 32) >>> 6);
      chroma_c_q[c] <= plane_t'((34 * int'(chroma_v_q[c]) + 32) >>> 6);
      chroma_a_q[c] <= plane_t'(16 * (int'(chroma_left_q[c][7]) + int'(chroma_top_q[c][7])) + 16);
      for (int k = 0; k < 8; k++) begin
        chroma_bx_q[c][k] <= plane_t'(int'(chroma_b_q[c]) * (k - 3));
        chroma_cy_q[c][k] <= plane_t'(int'(chroma_c_q[c]) * (k - 3));
      end
    end
  end

  // Two jobs a cycle: Intra4x4 blocks in decoding order, then Intra8x8, Intra16x16, chroma
  always_comb begin
    jobs = '0;
    for (int e = 0; e < 2; e++) begin
      jobs[e].valid = issue;
      jobs[e].kind  = phase_q;
    end
    last_job = 1'b0;
    case (phase_q)
      JobI4: begin
        for (int e = 0; e < 2; e++) begin
          jobs[e].blk  = outer_q;
          jobs[e].mode = {pair_q, 1'b0} + 4'(e);
        end
        jobs[1].valid = issue && (pair_q != 3'd4);
      end
      JobI8: begin
        for (int e = 0; e < 2; e++) begin
          jobs[e].blk  = outer_q;
          jobs[e].mode = inner_q;
          jobs[e].sub  = {2'd0, pair_q[0], 1'b0} + 4'(e);
        end
      end
      JobI16: begin
        for (int e = 0; e < 2; e++) begin
          jobs[e].mode = inner_q;
          jobs[e].sub  = {pair_q, 1'b0} + 4'(e);
        end
      end
      JobChroma: begin
        for (int e = 0; e < 2; e++) begin
          jobs[e].mode = inner_q;
          jobs[e].sub  = {2'd0, pair_q[1:0]};
          jobs[e].comp = 1'(e);
        end
        last_job = (inner_q == 4'd3) && (pair_q == 3'd3);
      end
    endcase
  end

  assign issue = (state_q == StEval);
  assign decide_start = in_handshake && in_beat_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StCapture;
      beat_q <= '0;
      token_q <= '0;
      mb_left_q <= 1'b0;
      mb_up_q <= 1'b0;
      mb_up_left_q <= 1'b0;
      mb_up_right_q <= 1'b0;
      phase_q <= JobI4;
      outer_q <= '0;
      inner_q <= '0;
      pair_q <= '0;
      left_i4_q <= '0;
      left_i8_q <= '0;
    end else if (pic_start_i) begin
      state_q <= StCapture;
      beat_q  <= '0;
    end else begin
      case (state_q)
        StCapture: begin
          if (in_handshake) begin
            beat_q <= beat_q + 5'd1;
            if (beat_q == 5'd0) begin
              token_q <= in_token_i;
              mb_left_q <= avail_left(in_token_i);
              mb_up_q <= avail_up(in_token_i, pic_i.width_mbs);
              mb_up_left_q <= avail_up_left(in_token_i, pic_i.width_mbs);
              mb_up_right_q <= avail_up_right(in_token_i, pic_i.width_mbs);
            end
            if (in_beat_i.last) begin
              beat_q  <= '0;
              state_q <= StEval;
              phase_q <= JobI4;
              outer_q <= '0;
              inner_q <= '0;
              pair_q  <= '0;
            end
          end
        end
        StEval: begin
          pair_q <= pair_q + 3'd1;
          case (phase_q)
            JobI4: begin
              if (pair_q == 3'd4) begin
                pair_q  <= '0;
                outer_q <= outer_q + 4'd1;
                if (outer_q == 4'd15) begin
                  phase_q <= JobI8;
                  outer_q <= '0;
                end
              end
            end
            JobI8: begin
              if (pair_q == 3'd1) begin
                pair_q  <= '0;
                inner_q <= inner_q + 4'd1;
                if (inner_q == 4'd8) begin
                  inner_q <= '0;
                  outer_q <= outer_q + 4'd1;
                  if (outer_q == 4'd3) begin
                    phase_q <= JobI16;
                    outer_q <= '0;
                  end
                end
              end
            end
            JobI16: begin
              if (pair_q == 3'd7) begin
                pair_q  <= '0;
                inner_q <= inner_q + 4'd1;
                if (inner_q == 4'd3) begin
                  phase_q <= JobChroma;
                  inner_q <= '0;
                end
              end
            end
            JobChroma: begin
              if (pair_q == 3'd3) begin
                pair_q  <= '0;
                inner_q <= inner_q + 4'd1;
              end
              if (last_job) begin
                state_q <= StWait;
              end
            end
          endcase
        end
        StWait: begin
          if (decide_done) begin
            state_q <= StOut;
          end
        end
        StOut: begin
          if (result_push) begin
            state_q   <= StCapture;
            left_i4_q <= i4_right;
            left_i8_q <= i8_right;
          end
        end
        default: state_q <= StCapture;
      endcase
    end
  end

  // Prediction front ends and SATD engines
  for (genvar e = 0; e < 2; e++) begin : g_engine
    kul_ipe_pred u_pred (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (jobs[e]),
      .src_i        (src_q),
      .chroma_src_i (chroma_src_q),
      .top_i        (top_q),
      .corner_i     (corner_q),
      .left_i       (left_q),
      .chroma_top_i (chroma_top_q),
      .chroma_left_i(chroma_left_q),
      .mb_left_i    (mb_left_q),
      .mb_up_i      (mb_up_q),
      .mb_up_left_i (mb_up_left_q),
      .mb_up_right_i(mb_up_right_q),
      .dc16_i       (dc16_q),
      .chroma_dc_i  (chroma_dc_q),
      .plane_a_i    (plane_a_q),
      .plane_b_i    (plane_bx_q),
      .plane_c_i    (plane_cy_q),
      .chroma_a_i   (chroma_a_q),
      .chroma_b_i   (chroma_bx_q),
      .chroma_c_i   (chroma_cy_q),
      .valid_o      (pred_valid[e]),
      .job_o        (pred_job[e]),
      .src_o        (pred_src[e]),
      .pred_o       (pred_blk[e])
    );

    kul_ipe_satd u_satd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pred_valid[e]),
      .job_i  (pred_job[e]),
      .src_i  (pred_src[e]),
      .pred_i (pred_blk[e]),
      .valid_o(satd_valid[e]),
      .job_o  (satd_job[e]),
      .satd_o (satd[e])
    );
  end

  kul_ipe_decide u_decide (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (decide_start),
    .lambda_i     (lambda(token_q.qp)),
    .mb_left_i    (mb_left_q),
    .mb_up_i      (mb_up_q),
    .left_i4_i    (left_i4_q),
    .left_i8_i    (left_i8_q),
    .up_modes_i   (up_modes),
    .valid_i      (satd_valid),
    .job_i        (satd_job),
    .satd_i       (satd),
    .done_o       (decide_done),
    .i4_modes_o   (i4_modes),
    .i4_cost_o    (i4_cost),
    .i8_modes_o   (i8_modes),
    .i8_cost_o    (i8_cost),
    .i16_mode_o   (i16_mode),
    .i16_cost_o   (i16_cost),
    .chroma_mode_o(chroma_mode),
    .i4_right_o   (i4_right),
    .i8_right_o   (i8_right)
  );

  // Result
  always_comb begin
    result.token = token_q;
    result.i4_modes = i4_modes;
    result.i4_cost = i4_cost;
    result.i8_modes = i8_modes;
    result.i8_cost = i8_cost;
    result.i16_mode = i16_mode;
    result.i16_cost = i16_cost;
    result.chroma_mode = chroma_mode;
  end

  kul_fifo #(
    .data_t(ipe_result_t),
    .Depth (ResultDepth)
  ) u_results (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (pic_start_i),
    .in_valid_i (result_push),
    .in_ready_o (result_ready),
    .in_data_i  (result),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o),
    .count_o    (result_count)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  in_beats : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_handshake && in_beat_i.last |-> (beat_q == 5'(InBeats - 1)))
    else $error("kul_ipe: macroblock without 28 beats");
  engines_in_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
      satd_valid[1] |-> satd_valid[0])
    else $error("kul_ipe: engine 1 ahead of engine 0");
  result_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(result_count) <= ResultDepth)
    else $error("kul_ipe: result FIFO overflow");
`endif
// verilog_format: on

endmodule
