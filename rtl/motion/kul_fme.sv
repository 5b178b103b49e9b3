// Fractional refinement, inter prediction and the skip candidate. For each partition of
// the searched mode we load a 22 by 22 luma region around the integer vector, score the
// nine half-sample and eight quarter-sample candidates with two interpolator and SATD
// lanes, rebuild the winner's prediction and stream its chroma. The skip vector follows
// once mode decision of the left macroblock is known, and both predictions leave with
// the source beats.
module kul_fme
  import kul_pkg::*;
  import kul_motion_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the width and the picture type are used
  input  pic_t        pic_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        pic_start_i,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  ime_result_t in_result_i,
  input  mb_beat_t    in_beat_i,
  output win_req_t    win_req_o,
  input  win_rsp_t    win_rsp_i,
  input  logic        final_valid_i,
  input  mb_rec_t     final_i,
  input  logic        md_valid_i,
  input  md_notice_t  md_i,
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output fme_result_t out_result_o,
  output mb_beat_t    out_beat_o
);

  localparam int unsigned RegionSize = 22;

  typedef struct packed {
    logic skip;
    logic [2:0] row;
    logic [2:0] col;
  } chroma_tag_t;

  typedef enum logic [3:0] {
    StIdle,
    StNeighbours,
    StLoad,
    StHalf,
    StQuarter,
    StFinal,
    StSkipWait,
    StSkipLoad,
    StSkipLuma,
    StDone
  } state_e;

  // Input beats and the next macroblock
  logic [4:0] in_count_q;
  logic next_full_q;
  ime_result_t next_result_q;
  beat_t [15:0] next_luma_q;
  logic in_fire;
  logic beat_in_ready;
  mb_beat_t beat_push_data;
  logic take_next;

  // No input is accepted during reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign in_ready_o = active_q && !next_full_q && beat_in_ready;
  assign in_fire = in_valid_i && in_ready_o;
  assign beat_push_data.data = in_beat_i.data;
  assign beat_push_data.last = (in_count_q == 5'(SrcBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      next_full_q <= 1'b0;
      next_result_q <= '0;
    end else begin
      if (in_fire) begin
        if (in_count_q == '0) begin
          next_result_q <= in_result_i;
        end
        if (in_beat_i.last) begin
          in_count_q  <= '0;
          next_full_q <= 1'b1;
        end else begin
          in_count_q <= in_count_q + 5'd1;
        end
      end
      if (take_next) begin
        next_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && (in_count_q < 5'd16)) begin
      next_luma_q[in_count_q[3:0]] <= in_beat_i.data;
    end
  end

  // Macroblock state
  logic load_started_q;
  logic chroma_busy;
  state_e state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The search cost is not needed here
  ime_result_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t [15:0] src_q;
  logic slot_free;
  fme_result_t res_q;
  logic res_push;
  logic [1:0] part_q;
  logic [1:0] num_parts;
  logic [4:0] part_x;
  logic [4:0] part_y;
  logic [4:0] part_w;
  logic [4:0] part_h;
  logic [6:0] lambda_cur;
  mv_t [3:0] refined_q;
  cost_t [3:0] part_cost_q;
  mv_t pred_mv_q;
  logic last_part;
  mb_x_t cur_x;
  mb_y_t cur_y;

  assign cur_x = cur_q.token.x;
  assign cur_y = cur_q.token.y;
  assign lambda_cur = lambda(cur_q.token.qp);
  // The slot flag is stale in the cycle a result is handed over, so no start then
  assign take_next = ((state_q == StIdle) && next_full_q && slot_free && !res_push &&
      !pic_start_i) && (!pic_i.p_pic || win_rsp_i.lock_ready);

  logic  skip_phase;
  part_e geometry;

  // The skip candidate is handled as one 16x16 partition
  assign skip_phase = (state_q == StSkipWait) || (state_q == StSkipLoad) || (state_q == StSkipLuma);
  assign geometry = skip_phase ? Part16x16 : cur_q.part;

  always_comb begin
    case (cur_q.part)
      Part16x8:  num_parts = 2'd1;
      Part8x16:  num_parts = 2'd1;
      Part8x8:   num_parts = 2'd3;
      Part16x16: num_parts = 2'd0;
      default:   num_parts = 2'd0;
    endcase
    part_w = ((geometry == Part16x16) || (geometry == Part16x8)) ? 5'd16 : 5'd8;
    part_h = ((geometry == Part16x16) || (geometry == Part8x16)) ? 5'd16 : 5'd8;
    part_x = ((geometry == Part8x16) || (geometry == Part8x8)) ? {1'b0, part_q[0], 3'b0} : 5'd0;
    part_y = (geometry == Part16x8) ? {1'b0, part_q[0], 3'b0} :
        (geometry == Part8x8) ? {1'b0, part_q[1], 3'b0} : 5'd0;
  end

  assign last_part = (part_q == num_parts);

  // Neighbour vectors and the skip vector
  logic [1:0] nb_step_q;
  mb_nb_t nb;
  mv_t skip_mv;
  logic skip_in_range;
  logic skip_ready;

  kul_fme_neighbours #(
    .Cfg(Cfg)
  ) u_neighbours (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pic_start_i    (pic_start_i),
    .width_mbs_i    (pic_i.width_mbs),
    .final_valid_i  (final_valid_i),
    .final_i        (final_i),
    .md_valid_i     (md_valid_i),
    .md_i           (md_i),
    .token_i        (cur_q.token),
    .part_i         (cur_q.part),
    .refined_i      (refined_q),
    .step_valid_i   (state_q == StNeighbours),
    .step_i         (nb_step_q),
    .left_write_i   ((state_q == StDone) && pic_i.p_pic),
    .nb_o           (nb),
    .skip_mv_o      (skip_mv),
    .skip_in_range_o(skip_in_range),
    .skip_ready_o   (skip_ready)
  );

  // Region loads and chroma reads
  logic [5:0] rd_count_q;
  logic rd_active_q;
  logic rd_chroma_q;
  logic rd_skip_q;
  mv_t rd_mv_q;
  logic [5:0] rd_rows;
  logic rd_fire;
  logic signed [MbXWidth+1:0] rd_col;
  logic signed [12:0] rd_row;
  logic [4:0] rd_offset;
  logic [1:0] rd_part_q;
  logic prefetched_q;

  assign rd_fire = rd_active_q;

  kul_fme_address u_address (
    .cur_x_i (cur_x),
    .cur_y_i (cur_y),
    .chroma_i(rd_chroma_q),
    .mv_i    (rd_mv_q),
    .part_i  (geometry),
    .index_i (rd_part_q),
    .height_i(part_h),
    .count_i (rd_count_q),
    .col_o   (rd_col),
    .row_o   (rd_row),
    .offset_o(rd_offset),
    .rows_o  (rd_rows)
  );

  // Window read return and the luma regions
  logic ret_busy;
  logic ret_chroma;
  logic ret_skip;
  logic [5:0] ret_row;
  logic [3:0] ret_offset;
  logic [2:0] ret_frac_x;
  logic [2:0] ret_frac_y;
  logic [1:0][RegionSize-1:0][RegionSize-1:0][7:0] region;

  kul_fme_region #(
    .RegionSize(RegionSize)
  ) u_region (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_valid_i     (rd_fire),
    .rd_chroma_i    (rd_chroma_q),
    .rd_skip_i      (rd_skip_q),
    .rd_buf_i       (rd_part_q[0]),
    .rd_row_i       (rd_count_q),
    .rd_offset_i    (rd_offset),
    .rd_mv_i        (rd_mv_q),
    .data_valid_i   (win_rsp_i.rd_valid),
    .data_i         (win_rsp_i.rd_data),
    .busy_o         (ret_busy),
    .chroma_valid_o (ret_chroma),
    .chroma_skip_o  (ret_skip),
    .chroma_row_o   (ret_row),
    .chroma_offset_o(ret_offset),
    .chroma_frac_x_o(ret_frac_x),
    .chroma_frac_y_o(ret_frac_y),
    .region_o       (region)
  );

  always_comb begin
    win_req_o = '0;
    win_req_o.lock_valid = (state_q == StIdle) && next_full_q && pic_i.p_pic &&
        slot_free && !res_push && !pic_start_i;
    win_req_o.lock_x = next_result_q.token.x;
    win_req_o.lock_y = next_result_q.token.y;
    win_req_o.rd_valid = rd_fire;
    win_req_o.rd.col = rd_col;
    win_req_o.rd.row = rd_row;
    win_req_o.rd.chroma = rd_chroma_q;
  end

  // Candidate engine
  logic search_start;
  lane_mode_e search_mode;
  logic search_quarter;
  mv_t search_mv;
  mv_t search_region_mv;
  logic search_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // The distance field only matters inside the compare
  fme_key_t best;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [19:0] skip_satd;
  logic [1:0] luma_write;
  logic [1:0] luma_skip;
  logic [1:0][1:0] luma_bx;
  logic [1:0][1:0] luma_by;
  logic [1:0][3:0][3:0][7:0] luma_pred;

  kul_fme_search u_search (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (search_start),
    .mode_i      (search_mode),
    .quarter_i   (search_quarter),
    .mv_i        (search_mv),
    .region_mv_i (search_region_mv),
    .pred_mv_i   (pred_mv_q),
    .lambda_i    (lambda_cur),
    .part_x_i    (part_x),
    .part_y_i    (part_y),
    .part_w_i    (part_w),
    .part_h_i    (part_h),
    .region_i    (region[part_q[0]]),
    .src_i       (src_q),
    .busy_o      (search_busy),
    .best_o      (best),
    .skip_satd_o (skip_satd),
    .luma_valid_o(luma_write),
    .luma_skip_o (luma_skip),
    .luma_bx_o   (luma_bx),
    .luma_by_o   (luma_by),
    .luma_pred_o (luma_pred)
  );

  // Chroma prediction
  logic chroma_valid;
  chroma_tag_t chroma_tag;
  logic [7:0][1:0][7:0] chroma_pred;
  chroma_tag_t chroma_in_tag;

  assign chroma_in_tag.skip = ret_skip;
  assign chroma_in_tag.row  = 3'(ret_row - 6'd1 + 6'(part_y >> 1));
  assign chroma_in_tag.col  = 3'(part_x >> 1);

  kul_fme_chroma #(
    .tag_t(chroma_tag_t)
  ) u_chroma (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (ret_chroma),
    .first_i (ret_row == '0),
    .tag_i   (chroma_in_tag),
    .data_i  (win_rsp_i.rd_data),
    .offset_i(ret_offset),
    .frac_x_i(ret_frac_x),
    .frac_y_i(ret_frac_y),
    .valid_o (chroma_valid),
    .tag_o   (chroma_tag),
    .pred_o  (chroma_pred),
    .busy_o  (chroma_busy)
  );

  // Sequencer
  logic work_idle;

  assign work_idle = !rd_active_q && !ret_busy && !search_busy;

  // Steps start on the transition itself to save a cycle per step
  always_comb begin
    search_start = 1'b0;
    search_mode = LaneSearch;
    search_quarter = 1'b0;
    search_mv = fme_key_mv(best.vx, best.vy);
    search_region_mv = cur_q.mv[part_q];
    case (state_q)
      StLoad: begin
        search_start = load_started_q && work_idle;
        search_mv = cur_q.mv[part_q];
      end
      StHalf: begin
        search_start   = work_idle;
        search_quarter = 1'b1;
      end
      StQuarter: begin
        search_start = work_idle;
        search_mode  = LaneFinal;
      end
      StSkipLoad: begin
        search_start = work_idle;
        search_mode = LaneSkip;
        search_mv = rd_mv_q;
        search_region_mv = rd_mv_q;
      end
      StIdle, StNeighbours, StFinal, StSkipWait, StSkipLuma, StDone: ;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      cur_q <= '0;
      part_q <= '0;
      refined_q <= '0;
      part_cost_q <= '0;
      pred_mv_q <= '0;
      nb_step_q <= '0;
      rd_active_q <= 1'b0;
      rd_count_q <= '0;
      rd_chroma_q <= 1'b0;
      rd_skip_q <= 1'b0;
      rd_mv_q <= '0;
      load_started_q <= 1'b0;
      rd_part_q <= '0;
      prefetched_q <= 1'b0;
      res_q <= '0;
      res_push <= 1'b0;
    end else begin
      res_push <= 1'b0;

      // Region and chroma reads
      if (rd_active_q) begin
        if (rd_count_q + 6'd1 == rd_rows) begin
          rd_active_q <= 1'b0;
          rd_count_q  <= '0;
        end else begin
          rd_count_q <= rd_count_q + 6'd1;
        end
      end

      case (state_q)
        StIdle: begin
          if (take_next) begin
            cur_q <= next_result_q;
            src_q <= next_luma_q;
            refined_q <= '0;
            part_cost_q <= '0;
            part_q <= '0;
            state_q <= pic_i.p_pic ? StNeighbours : StDone;
            nb_step_q <= '0;
          end
        end
        StNeighbours: begin
          nb_step_q <= nb_step_q + 2'd1;
          if (nb_step_q == 2'd2) begin
            state_q <= StLoad;
          end
        end
        StLoad: begin
          // Start the region read unless it was prefetched, then the half step once every
          // row is in, prefetching the next partition's region meanwhile
          pred_mv_q <= mvp_part(cur_q.part, part_q, nb);
          if (!load_started_q) begin
            load_started_q <= 1'b1;
            rd_active_q <= 1'b1;
            rd_chroma_q <= 1'b0;
            rd_skip_q <= 1'b0;
            rd_part_q <= part_q;
            rd_mv_q <= cur_q.mv[part_q];
          end else if (work_idle) begin
            load_started_q <= 1'b0;
            prefetched_q   <= !last_part;
            if (!last_part) begin
              rd_active_q <= 1'b1;
              rd_chroma_q <= 1'b0;
              rd_skip_q <= 1'b0;
              rd_part_q <= part_q + 2'd1;
              rd_mv_q <= cur_q.mv[part_q+2'd1];
            end
            state_q <= StHalf;
          end
        end
        StHalf: begin
          if (work_idle) begin
            state_q <= StQuarter;
          end
        end
        StQuarter: begin
          if (work_idle) begin
            state_q <= StFinal;
            refined_q[part_q] <= fme_key_mv(best.vx, best.vy);
            part_cost_q[part_q] <= cost_t'(best.cost);
            rd_active_q <= 1'b1;
            rd_chroma_q <= 1'b1;
            rd_part_q <= part_q;
            rd_mv_q <= fme_key_mv(best.vx, best.vy);
          end
        end
        StFinal: begin
          // The final luma and the chroma reads run together
          if (work_idle && !chroma_busy) begin
            if (last_part) begin
              state_q <= StSkipWait;
            end else begin
              part_q <= part_q + 2'd1;
              load_started_q <= prefetched_q;
              state_q <= StLoad;
            end
          end
        end
        StSkipWait: begin
          part_q <= '0;
          if (skip_ready) begin
            if (skip_in_range) begin
              // The skip pass never uses the first region row, and for a skip vector below
              // -32 samples that row lies above the strip, so the load starts at row 1
              state_q <= StSkipLoad;
              rd_active_q <= 1'b1;
              rd_count_q <= 6'd1;
              rd_chroma_q <= 1'b0;
              rd_skip_q <= 1'b1;
              rd_part_q <= '0;
              rd_mv_q <= skip_mv;
            end else begin
              state_q <= StDone;
            end
            res_q.skip_valid <= skip_in_range;
            res_q.skip_mv <= skip_mv;
          end
        end
        StSkipLoad: begin
          if (work_idle) begin
            state_q <= StSkipLuma;
            rd_active_q <= 1'b1;
            rd_chroma_q <= 1'b1;
          end
        end
        StSkipLuma: begin
          if (work_idle && !chroma_busy) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          // Publish the result and hand the slot to the output
          state_q <= StIdle;
          res_push <= 1'b1;
          res_q.token <= cur_q.token;
          res_q.part <= cur_q.part;
          res_q.cost <= part_cost_q[0] + part_cost_q[1] + part_cost_q[2] +
              part_cost_q[3] + cost_t'(lambda_cur) * ((cur_q.part == Part16x16) ? 20'd1 :
              (cur_q.part == Part8x8) ? 20'd9 : 20'd3);
          res_q.skip_cost <= cost_t'(skip_satd);
          for (int unsigned q = 0; q < 4; q++) begin
            res_q.mv[q] <= (2'(q) <= num_parts) ? refined_q[q] : '0;
          end
          if (!pic_i.p_pic) begin
            res_q <= '0;
            res_q.token <= cur_q.token;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Prediction buffers and output

  kul_fme_out u_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pic_start_i   (pic_start_i),
    .p_pic_i       (pic_i.p_pic),
    .src_valid_i   (in_fire),
    .src_ready_o   (beat_in_ready),
    .src_beat_i    (beat_push_data),
    .slot_free_o   (slot_free),
    .luma_valid_i  (luma_write),
    .luma_skip_i   (luma_skip),
    .luma_bx_i     (luma_bx),
    .luma_by_i     (luma_by),
    .luma_pred_i   (luma_pred),
    .chroma_valid_i(chroma_valid),
    .chroma_skip_i (chroma_tag.skip),
    .chroma_row_i  (chroma_tag.row),
    .chroma_col_i  (chroma_tag.col),
    .chroma_width_i(4'(part_w >> 1)),
    .chroma_pred_i (chroma_pred),
    .done_i        (res_push),
    .result_i      (res_q),
    .out_valid_o   (out_valid_o),
    .out_ready_i   (out_ready_i),
    .out_result_o  (out_result_o),
    .out_beat_o    (out_beat_o)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  input_last_on_final_beat : assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |->
      (in_beat_i.last == (in_count_q == 5'(SrcBeats - 1))))
    else $error("kul_fme: input macroblock is not %0d beats", SrcBeats);
  lock_stable : assert property (@(posedge clk_i) disable iff (!rst_ni) win_req_o.lock_valid &&
      !win_rsp_i.lock_ready |=> win_req_o.lock_valid && $stable(win_req_o.lock_x) &&
      $stable(win_req_o.lock_y))
    else $error("kul_fme: lock request dropped or changed");
  region_offset_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire &&
      !rd_chroma_q |-> (32'(rd_offset) + RegionSize <= WinPixels))
    else $error("kul_fme: luma region outside the three strips");
`endif
// verilog_format: on

endmodule
