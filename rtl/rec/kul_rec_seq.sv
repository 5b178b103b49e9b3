// Sequencer of kul_rec. It takes a joined macroblock, makes the mode decision and walks
// the working macroblock through the neighbour reads, the transform passes, the size check
// and the commit. The intra blocks go one at a time because each is predicted from the
// reconstruction of the blocks before it.
module kul_rec_seq
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                p_pic_i,
    input  logic                take_i,
    input  mb_token_t           in_token_i,
    input  part_e               in_part_i,
    input  mv_t           [3:0] in_mv_i,
    input  mv_t                 in_skip_mv_i,
    input  logic                in_skip_i,
    input  logic                in_intra_i,
    input  mb_type_e            in_intra_type_i,
    // The modes are read here, the costs and the token were read in kul_rec_in
    /* verilator lint_off UNUSEDSIGNAL */
    input  ipe_result_t         ipe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_entry_t          row_rdata_i,
    input  mv_t                 skip_mv_i,
    input  logic                tsize_done_i,
    input  logic                tsize_use_8x8_i,
    input  logic                issuing_i,
    input  logic                eng_busy_i,
    input  logic                dc_busy_i,
    input  logic                dc_done_i,
    input  logic                eng_resid_valid_i,
    input  logic                count_done_i,
    output rec_state_e          state_o,
    output logic          [4:0] count_o,
    output logic          [3:0] blk_o,
    output logic                dc_start_o,
    output mb_token_t           token_o,
    output part_e               part_o,
    output mv_t           [3:0] part_mv_o,
    output intra_choice_t       modes_o,
    output mb_type_e            type_o,
    output mv_t           [3:0] mv_o,
    output logic                use_8x8_o,
    output logic                intra_o,
    output logic                block8_o,
    output row_entry_t          up_o,
    output row_entry_t          up_right_o
);

  rec_state_e state_q;
  logic [4:0] count_q;
  logic [3:0] blk_q;
  logic dc_start;
  mb_token_t token_q;
  part_e part_q;
  mv_t [3:0] part_mv_q;
  intra_choice_t ipe_cur_q;
  mb_type_e type_q;
  mv_t [3:0] mv_q;
  logic use_8x8_q;
  row_entry_t up_q;
  row_entry_t up_right_q;
  logic intra_mb;
  logic block8;
  logic pass_last;

  assign intra_mb = (type_q == MbI4x4) || (type_q == MbI8x8) || (type_q == MbI16x16);
  assign block8 = (type_q == MbI8x8);


  assign pass_last = (state_q == StChromaDcPass || state_q == StChromaAcPass) ?
                     (count_q == 5'd7) : (count_q == 5'd15);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
      blk_q <= '0;
      dc_start <= 1'b0;
      token_q <= '0;
      part_q <= Part16x16;
      part_mv_q <= '0;
      ipe_cur_q <= '0;
      type_q <= MbPSkip;
      mv_q <= '0;
      use_8x8_q <= 1'b0;
      up_q <= '0;
      up_right_q <= '0;
    end else begin
      dc_start <= 1'b0;

      case (state_q)
        StIdle: begin
          if (take_i) begin
            state_q <= StRowUp;
            token_q <= in_token_i;
            part_q <= in_part_i;
            part_mv_q <= in_mv_i;
            ipe_cur_q.i4_modes <= ipe_i.i4_modes;
            ipe_cur_q.i8_modes <= ipe_i.i8_modes;
            ipe_cur_q.i16_mode <= ipe_i.i16_mode;
            ipe_cur_q.chroma_mode <= ipe_i.chroma_mode;
            count_q <= '0;
            blk_q <= '0;
            if (!p_pic_i || in_intra_i) begin
              type_q <= in_intra_type_i;
              mv_q   <= '0;
            end else if (in_skip_i) begin
              type_q <= MbP16x16;
              mv_q   <= {4{in_skip_mv_i}};
            end else begin
              case (in_part_i)
                Part16x16: type_q <= MbP16x16;
                Part16x8:  type_q <= MbP16x8;
                Part8x16:  type_q <= MbP8x16;
                default:   type_q <= MbP8x8;
              endcase
              mv_q <= quadrants(in_part_i, in_mv_i);
            end
            if (in_skip_i) begin
              part_q <= Part16x16;
              part_mv_q <= {4{in_skip_mv_i}};
            end

            // Forced: the skip candidate when there is one, Intra16x16 DC otherwise
            if (in_token_i.forced) begin
              ipe_cur_q.i16_mode <= 2'd2;
              ipe_cur_q.chroma_mode <= 2'd0;
              if (!p_pic_i || !in_skip_i) begin
                type_q <= MbI16x16;
                mv_q   <= '0;
              end
            end
          end
        end

        StRowUp: state_q <= StRowUpRight;

        StRowUpRight: begin
          state_q <= StRowWait;
          up_q <= row_rdata_i;
        end

        StRowWait: begin
          state_q <= StDecide;
          up_right_q <= row_rdata_i;
        end

        // The predictor registers settle here
        StDecide: begin
          count_q <= '0;
          if (token_q.forced) begin
            state_q <= (type_q == MbI16x16) ? StPred16 : StForceSkip;
          end else if (!intra_mb) begin
            state_q <= StTsize;
          end else if (type_q == MbI16x16) begin
            state_q <= StPred16;
          end else begin
            state_q <= StBlockPred;
          end
        end

        // The skip candidate becomes P_Skip only with the vector from final neighbours.
        // The left macroblock can have fallen back to I_PCM after its notice, and then
        // we code Intra16x16 DC, which stays within the forced size bound.
        StForceSkip: begin
          if (mv_q[0] == skip_mv_i) begin
            state_q <= StFinish;
          end else begin
            type_q  <= MbI16x16;
            mv_q    <= '0;
            state_q <= StPred16;
          end
        end

        StTsize: begin
          count_q <= (count_q[3:2] == 2'd3) ? {3'd0, count_q[1:0] + 2'd1} : count_q + 5'd4;
          if (count_q == 5'd15) begin
            state_q <= StTsizeWait;
          end
        end

        StTsizeWait: begin
          if (tsize_done_i) begin
            use_8x8_q <= tsize_use_8x8_i;
            count_q   <= '0;
            state_q   <= StInterLuma;
          end
        end

        StInterLuma: begin
          if (issuing_i) begin
            count_q <= count_q + 5'd1;
            if ((use_8x8_q && count_q == 5'd3) || count_q == 5'd15) begin
              count_q <= '0;
              state_q <= StChromaDcPass;
            end
          end
        end

        StPred16: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'd17) begin
            count_q <= '0;
            state_q <= token_q.forced ? StChromaPred : StLumaDcPass;
          end
        end

        StLumaDcPass: begin
          count_q <= count_q + 5'd1;
          if (pass_last) begin
            state_q <= StLumaDcRun;
          end
        end

        StLumaDcRun: begin
          if (!eng_busy_i && !dc_busy_i && !dc_start && count_q != '0) begin
            dc_start <= 1'b1;
            count_q  <= '0;
          end
          if (dc_done_i) begin
            count_q <= '0;
            state_q <= StLumaAcPass;
          end
        end

        StLumaAcPass: begin
          count_q <= count_q + 5'd1;
          if (pass_last) begin
            count_q <= '0;
            state_q <= StChromaPred;
          end
        end

        // Intra4x4 and Intra8x8 blocks, one at a time through the engine
        StBlockPred: state_q <= StBlockStore;

        StBlockStore: state_q <= StBlockIssue;

        StBlockIssue: begin
          if (issuing_i) begin
            state_q <= StBlockWait;
          end
        end

        StBlockWait: begin
          if (eng_resid_valid_i) begin
            blk_q <= blk_q + 4'd1;
            if ((block8 && blk_q == 4'd3) || blk_q == 4'd15) begin
              count_q <= '0;
              state_q <= StChromaPred;
            end else begin
              state_q <= StBlockPred;
            end
          end
        end

        StChromaPred: begin
          if (!intra_mb) begin
            if (!eng_busy_i) begin
              count_q <= '0;
              state_q <= StChromaDcPass;
            end
          end else begin
            count_q <= count_q + 5'd1;
            if (count_q == 5'd9) begin
              count_q <= '0;
              state_q <= token_q.forced ? StFinish : StChromaDcPass;
            end
          end
        end

        StChromaDcPass: begin
          if (issuing_i) begin
            count_q <= count_q + 5'd1;
            if (pass_last) begin
              state_q <= StChromaDcRun;
            end
          end
        end

        StChromaDcRun: begin
          if (!eng_busy_i && !dc_busy_i && !dc_start && count_q != '0) begin
            dc_start <= 1'b1;
            count_q  <= '0;
          end
          if (dc_done_i) begin
            count_q <= '0;
            state_q <= StChromaAcPass;
          end
        end

        StChromaAcPass: begin
          count_q <= count_q + 5'd1;
          if (pass_last) begin
            count_q <= '0;
            state_q <= StFinish;
          end
        end

        // Wait for the last blocks, the record is frozen on the way out
        StFinish: begin
          if (!eng_busy_i) begin
            state_q <= StCount;
            count_q <= '0;
          end
        end

        // I_PCM when the coded size is over the limit
        StCount: begin
          if (count_q != '1) count_q <= count_q + 5'd1;
          if (count_done_i) begin
            state_q <= StWrite;
            count_q <= '0;
          end
        end

        StWrite: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'd26) begin
            state_q <= StCommit;
          end
        end

        StCommit: state_q <= StIdle;

        default: state_q <= StIdle;
      endcase
    end
  end

  assign state_o = state_q;
  assign count_o = count_q;
  assign blk_o = blk_q;
  assign dc_start_o = dc_start;
  assign token_o = token_q;
  assign part_o = part_q;
  assign part_mv_o = part_mv_q;
  assign modes_o = ipe_cur_q;
  assign type_o = type_q;
  assign mv_o = mv_q;
  assign use_8x8_o = use_8x8_q;
  assign intra_o = intra_mb;
  assign block8_o = block8;
  assign up_o = up_q;
  assign up_right_o = up_right_q;

endmodule
