// Picture and macroblock sequencer. It pops a command, broadcasts the picture context
// with pic_start_o and, once rate control has the picture QP, issues the macroblocks in
// raster order. The QP of the next macroblock is fetched from kul_rc while the current
// token waits in the issue slot for the row interlock on the final bus. The picture
// ends when kul_nal and kul_dbf report it done, and its record goes to the done queue.
// On an abort or AXI error we keep issuing the rest of the picture under stopped_o,
// which kul_fetch answers without reading the source, because kul_rec and kul_nal only
// return to idle at the end of a whole picture. The queued commands are then discarded.
module kul_mb_ctrl
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              cmd_valid_i,
  output logic              cmd_ready_o,
  input  cmd_t              cmd_i,
  output logic              done_valid_o,
  input  logic              done_ready_i,
  output done_rec_t         done_o,
  output pic_t              pic_o,
  output logic              pic_start_o,
  output logic              busy_o,
  input  logic              abort_i,
  input  logic              resume_i,
  output logic              halted_o,
  output logic              stopped_o,
  output logic              issue_valid_o,
  input  logic              issue_ready_i,
  output mb_token_t         issue_o,
  output logic              qp_req_valid_o,
  input  logic              qp_req_ready_i,
  output rc_qp_req_t        qp_req_o,
  input  logic              qp_valid_i,
  input  qp_t               qp_i,
  input  logic              rc_pic_ready_i,
  input  qp_t               avg_qp_i,
  input  logic              cpb_underflow_i,
  input  logic              final_valid_i,
  input  mb_addr_t          final_addr_i,
  input  logic              nal_pic_done_i,
  input  logic       [31:0] nal_pic_bytes_i,
  input  logic       [31:0] nal_pic_offset_i,
  input  logic              dbf_pic_done_i
);

  typedef logic [MbXWidth:0] width_mbs_t;
  typedef logic [MbYWidth:0] height_mbs_t;
  typedef logic [MbAddrWidth:0] mb_count_t;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StStart,
    StWaitRc,
    StIssue,
    StDrain,
    StDone,
    StDiscard
  } state_e;

  typedef enum logic [1:0] {
    FrontReq,
    FrontWait,
    FrontHold,
    FrontEnd
  } front_e;

  state_e state_q;
  front_e front_q;
  pic_t pic_q;
  logic halted_q;
  logic stopped_q;
  epoch_t epoch_q;
  logic idr_seen_q;
  logic nal_done_q;
  logic dbf_done_q;
  logic [31:0] nal_bytes_q;
  logic [31:0] nal_offset_q;
  mb_count_t finished_q;

  // Front: QP request for the next macroblock
  mb_addr_t next_addr_q;
  mb_x_t next_x_q;
  mb_y_t next_y_q;
  qp_t hold_qp_q;

  // Issue slot
  mb_token_t slot_q;
  logic slot_full_q;
  logic slot_wait_q;
  mb_count_t slot_need_q;

  logic running;
  logic stop;
  logic pop;
  logic issue_fire;
  logic qp_ready;
  qp_t slot_qp;
  logic slot_load;
  logic front_last;
  logic issue_done;
  logic interlock_ok;

  assign running = (state_q == StIssue);
  assign stop = abort_i && (state_q inside {StSetup, StStart, StWaitRc, StIssue, StDrain})
      && !stopped_q;
  assign pop = cmd_valid_i && cmd_ready_o;

  // Front and slot handoff
  assign qp_ready = running
      && (((front_q == FrontWait) && qp_valid_i) || (front_q == FrontHold));
  assign slot_qp = (front_q == FrontHold) ? hold_qp_q : qp_i;
  assign issue_fire = issue_valid_o && issue_ready_i;
  assign slot_load = qp_ready && (!slot_full_q || issue_fire);
  assign front_last = (32'(next_addr_q) + 1 == 32'(pic_q.num_mbs));
  assign issue_done = (front_q == FrontEnd) && !slot_full_q;

  // Row interlock: the upper-right macroblock, or the upper one in the last column,
  // must have left kul_rec
  assign interlock_ok = !slot_wait_q || (finished_q >= slot_need_q);

  assign qp_req_valid_o = running && (front_q == FrontReq);
  assign qp_req_o = '{addr: next_addr_q};
  assign issue_valid_o = running && slot_full_q && interlock_ok;
  assign issue_o = slot_q;

  // Token for the slot
  mb_token_t load_token;
  mb_count_t load_need;

  always_comb begin
    load_token = '0;
    load_token.addr = next_addr_q;
    load_token.x = next_x_q;
    load_token.y = next_y_q;
    load_token.slice_first = '0;
    load_token.qp = slot_qp;
    load_token.epoch = epoch_q;
    load_token.last = front_last;

    if (9'(next_x_q) + 9'd1 == pic_q.width_mbs) begin
      load_need = mb_count_t'(next_addr_q) - mb_count_t'(pic_q.width_mbs) + mb_count_t'(1);
    end else begin
      load_need = mb_count_t'(next_addr_q) - mb_count_t'(pic_q.width_mbs) + mb_count_t'(2);
    end
  end

  // Picture sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      stopped_q <= 1'b0;
      epoch_q   <= '0;
      halted_q  <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (pop) begin
            state_q <= StSetup;
          end
        end
        StSetup: state_q <= StStart;
        StStart: state_q <= StWaitRc;
        StWaitRc: begin
          if (rc_pic_ready_i) begin
            state_q <= StIssue;
          end
        end
        StIssue: begin
          if (issue_done) begin
            state_q <= StDrain;
          end
        end
        StDrain: begin
          if (nal_done_q && dbf_done_q) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          if (done_ready_i) begin
            state_q <= stopped_q ? StDiscard : StIdle;
          end
        end
        StDiscard: begin
          if (!cmd_valid_i) begin
            state_q  <= StIdle;
            halted_q <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase

      if (stop) begin
        stopped_q <= 1'b1;
        epoch_q   <= epoch_q + 1'b1;
      end else if (state_q == StIdle) begin
        stopped_q <= 1'b0;
      end

      if (resume_i && (state_q == StIdle)) begin
        halted_q <= 1'b0;
      end
    end
  end

  assign cmd_ready_o = ((state_q == StIdle) && !halted_q && done_ready_i)
      || ((state_q == StDiscard) && done_ready_i);
  assign busy_o = (state_q != StIdle);
  assign halted_o = halted_q;
  assign stopped_o = stopped_q;
  assign pic_start_o = (state_q == StStart);

  // Picture context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pic_q <= '0;
      idr_seen_q <= 1'b0;
    end else begin
      if (pop && (state_q == StIdle)) begin
        pic_q.cmd <= cmd_i;
        pic_q.width_mbs <= width_mbs_t'((14'(cmd_i.seq.width) + 14'd15) >> 4);
        pic_q.height_mbs <= height_mbs_t'((13'(cmd_i.seq.height) + 13'd15) >> 4);
        pic_q.p_pic <= !cmd_i.frame.idr;
        if (cmd_i.frame.idr) begin
          pic_q.frame_num <= '0;
          pic_q.pics_since_idr <= '0;
          pic_q.idr_pic_id <= idr_seen_q ? pic_q.idr_pic_id + 16'd1 : '0;
          idr_seen_q <= 1'b1;
        end else begin
          pic_q.frame_num <= pic_q.frame_num + 4'd1;
          pic_q.pics_since_idr <= pic_q.pics_since_idr + 16'd1;
        end
      end
      if (state_q == StSetup) begin
        pic_q.num_mbs <= MbAddrWidth'(pic_q.width_mbs * pic_q.height_mbs);
      end
    end
  end

  assign pic_o = pic_q;

  // Completion reports of the picture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nal_done_q   <= 1'b0;
      dbf_done_q   <= 1'b0;
      nal_bytes_q  <= '0;
      nal_offset_q <= '0;
      finished_q   <= '0;
    end else if (pic_start_o) begin
      nal_done_q <= 1'b0;
      dbf_done_q <= 1'b0;
      finished_q <= '0;
    end else begin
      if (nal_pic_done_i) begin
        nal_done_q   <= 1'b1;
        nal_bytes_q  <= nal_pic_bytes_i;
        nal_offset_q <= nal_pic_offset_i;
      end
      if (dbf_pic_done_i) begin
        dbf_done_q <= 1'b1;
      end
      if (final_valid_i) begin
        finished_q <= mb_count_t'(final_addr_i) + 1'b1;
      end
    end
  end

  // Front
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= FrontReq;
      next_addr_q <= '0;
      next_x_q <= '0;
      next_y_q <= '0;
      hold_qp_q <= '0;
    end else if (!running) begin
      front_q <= FrontReq;
      next_addr_q <= '0;
      next_x_q <= '0;
      next_y_q <= '0;
    end else begin
      case (front_q)
        FrontReq: begin
          if (qp_req_ready_i) begin
            front_q <= FrontWait;
          end
        end
        FrontWait, FrontHold: begin
          if (slot_load) begin
            front_q <= front_last ? FrontEnd : FrontReq;
            next_addr_q <= next_addr_q + 1'b1;
            if (9'(next_x_q) + 9'd1 == pic_q.width_mbs) begin
              next_x_q <= '0;
              next_y_q <= next_y_q + 1'b1;
            end else begin
              next_x_q <= next_x_q + 1'b1;
            end
          end else if (qp_ready && (front_q == FrontWait)) begin
            front_q   <= FrontHold;
            hold_qp_q <= qp_i;
          end
        end
        FrontEnd: ;
        default:  front_q <= FrontReq;
      endcase
    end
  end

  // Issue slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      slot_full_q <= 1'b0;
      slot_wait_q <= 1'b0;
      slot_need_q <= '0;
    end else if (!running) begin
      slot_full_q <= 1'b0;
    end else if (slot_load) begin
      slot_q <= load_token;
      slot_full_q <= 1'b1;
      slot_wait_q <= (next_y_q != '0);
      slot_need_q <= load_need;
    end else if (issue_fire) begin
      slot_full_q <= 1'b0;
    end
  end

  // Done record
  always_comb begin
    done_o = '0;
    done_valid_o = 1'b0;
    if (state_q == StDone) begin
      done_valid_o = 1'b1;
      done_o.bytes = nal_bytes_q;
      done_o.ring_offset = nal_offset_q;
      if (stopped_q) begin
        done_o.status = DoneAborted;
      end else begin
        done_o.status = DoneOk;
        done_o.cpb_underflow = cpb_underflow_i;
        done_o.avg_qp = avg_qp_i;
      end
    end else if (state_q == StDiscard) begin
      done_valid_o  = cmd_valid_i;
      done_o.status = DoneDiscarded;
    end
  end

`ifndef SYNTHESIS
  issue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && !issue_ready_i && !abort_i |=> issue_valid_o && $stable(
      issue_o
  ))
  else $error("kul_mb_ctrl: issue token dropped or changed under backpressure");
  qp_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qp_req_valid_o && !qp_req_ready_i && !abort_i |=> qp_req_valid_o && $stable(
      qp_req_o
  ))
  else $error("kul_mb_ctrl: QP request dropped or changed");
  done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("kul_mb_ctrl: done record dropped or changed");
  qp_only_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qp_valid_i && running |-> front_q == FrontWait)
  else $error("kul_mb_ctrl: QP arrived without a request");
  finished_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_i && !stopped_q && busy_o |-> mb_count_t'(final_addr_i) == finished_q)
  else $error("kul_mb_ctrl: macroblock %0d finished out of order", final_addr_i);
  issue_interlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && (issue_o.y != '0) |-> finished_q >= slot_need_q)
  else $error("kul_mb_ctrl: macroblock %0d issued before its upper neighbours", issue_o.addr);
  pic_in_limits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pic_start_o |-> (32'(pic_o.width_mbs) <= Cfg.max_width_mbs)
      && (32'(pic_o.height_mbs) <= Cfg.max_height_mbs) && (32'(pic_o.num_mbs) <= Cfg.max_mbs))
  else $error("kul_mb_ctrl: picture larger than the configuration allows");
  pic_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_o && !pic_start_o && (state_q != StSetup) && $past(
      busy_o
  ) |-> $stable(
      pic_o
  ))
  else $error("kul_mb_ctrl: picture context changed during the picture");
`endif

endmodule
