// Picture and macroblock sequencer. It pops a command, broadcasts the picture context
// with pic_start_o and issues the macroblocks in raster order, asking kul_rc for each QP
// while the previous token waits in the issue slot for the row interlock and, with a
// slice limit, for the early slice close check. A restart from kul_nal bumps the epoch,
// drops the slot and reissues from its address as a new slice. A stop also bumps the
// epoch and then waits for the pipeline to drain and for kul_nal and kul_dbf to end the
// picture.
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
  output logic              idle_abort_o,
  output epoch_t            epoch_o,
  output logic              issue_valid_o,
  input  logic              issue_ready_i,
  output mb_token_t         issue_o,
  output logic              qp_req_valid_o,
  input  logic              qp_req_ready_i,
  output rc_qp_req_t        qp_req_o,
  input  logic              qp_valid_i,
  input  qp_t               qp_i,
  input  logic              qp_forced_i,
  input  logic              rc_pic_ready_i,
  input  qp_t               avg_qp_i,
  input  logic              cpb_underflow_i,
  input  logic              final_valid_i,
  input  mb_addr_t          final_addr_i,
  input  epoch_t            final_epoch_i,
  input  logic              commit_valid_i,
  // Commits carry their epoch for kul_rc, and arrive here in address order anyway
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t           commit_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic              restart_valid_i,
  input  mb_addr_t          restart_addr_i,
  input  logic              nal_pic_done_i,
  input  logic       [31:0] nal_pic_bytes_i,
  input  logic       [31:0] nal_pic_offset_i,
  input  logic              dbf_pic_done_i
);

  localparam int unsigned Lag = Cfg.rc_lag;
  localparam bit IntraOnly = (Cfg.intra_only != 0);
  localparam int unsigned PlaceDepth = 16;
  localparam int unsigned PlaceWidth = $clog2(PlaceDepth);

  typedef logic [MbXWidth:0] width_mbs_t;
  typedef logic [MbYWidth:0] height_mbs_t;
  typedef logic [MbAddrWidth:0] mb_count_t;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StStart,
    StWaitRc,
    StRun,
    StStop,
    StDone,
    StDiscard
  } state_e;

  typedef enum logic [1:0] {
    FrontReq,
    FrontWait,
    FrontHold,
    FrontEnd
  } front_e;

  typedef enum logic [1:0] {
    SlotEmpty,
    SlotCheck,
    SlotClose,
    SlotReady
  } slot_e;

  typedef struct packed {
    mb_x_t x;
    mb_y_t y;
  } place_t;

  state_e state_q;
  pic_t pic_q;
  logic halted_q;
  logic stopped_q;
  logic cut_short_q;
  logic idle_abort_q;
  epoch_t epoch_q;
  logic idr_seen_q;
  logic nal_done_q;
  logic dbf_done_q;
  logic [31:0] nal_bytes_q;
  logic [31:0] nal_offset_q;
  mb_count_t finished_q;
  mb_count_t in_flight_q;

  // Front: QP request for the next macroblock
  front_e front_q;
  mb_addr_t next_addr_q;
  mb_x_t next_x_q;
  mb_y_t next_y_q;
  qp_t hold_qp_q;
  logic hold_forced_q;
  logic discard_q;

  // Issue slot
  slot_e slot_q;
  mb_token_t slot_token_q;
  logic slot_wait_q;
  mb_count_t slot_need_q;
  mb_addr_t slice_first_q;

  // Positions of recent tokens, looked up by a restart
  place_t place_q[PlaceDepth];

  logic stop;
  logic restart;
  logic pop;
  logic running;
  logic slice_limit;
  mb_count_t committed;
  logic lag_committed;
  logic qp_arrived;
  logic qp_ready;
  qp_t slot_qp;
  logic slot_forced;
  logic slot_load;
  logic front_last;
  logic issue_fire;
  logic interlock_ok;
  logic check_done;
  logic check_close;
  logic final_current;

  assign pop = cmd_valid_i && cmd_ready_o;

  // A picture that is coded and waits in StDone for its record push is stopped too. Its
  // record keeps status 0, but the queue is still discarded and the encoder halts.
  assign stop = abort_i && !stopped_q &&
      (state_q inside {StSetup, StStart, StWaitRc, StRun, StDone});
  assign restart = restart_valid_i && (state_q == StRun) && !stopped_q && !stop;
  assign running = (state_q == StRun) && !stopped_q;
  assign slice_limit = !IntraOnly && (pic_q.cmd.seq.slice_max_bytes != '0);

  // With a slice limit the QP of m is only asked for once m - D has committed. kul_rc
  // then always answers, and a request that a restart makes stale can be drained.
  assign lag_committed = !slice_limit || (32'(next_addr_q) < Lag)
      || (committed + mb_count_t'(Lag) > mb_count_t'(next_addr_q));

  // Front and slot handoff
  assign qp_arrived = (front_q == FrontWait) && qp_valid_i && !discard_q;
  assign qp_ready = running && (qp_arrived || (front_q == FrontHold));
  assign slot_qp = (front_q == FrontHold) ? hold_qp_q : qp_i;
  assign slot_forced = (front_q == FrontHold) ? hold_forced_q : qp_forced_i;
  assign issue_fire = issue_valid_o && issue_ready_i;
  assign slot_load = qp_ready && ((slot_q == SlotEmpty) || issue_fire) && !restart;
  assign front_last = (32'(next_addr_q) + 1 == 32'(pic_q.num_mbs));

  // Row interlock: the upper-right macroblock, or the upper one in the last column,
  // must have left kul_rec
  assign interlock_ok = !slot_wait_q || (finished_q >= slot_need_q);

  assign qp_req_valid_o = running && (front_q == FrontReq) && lag_committed;
  assign qp_req_o = '{addr: next_addr_q};
  assign issue_valid_o = running && (slot_q == SlotReady) && interlock_ok;
  assign issue_o = slot_token_q;
  assign epoch_o = epoch_q;

  // Token for the slot
  mb_token_t load_token;
  mb_count_t load_need;
  logic row_start;

  always_comb begin
    row_start = (next_x_q == '0);
    load_token = '0;
    load_token.addr = next_addr_q;
    load_token.x = next_x_q;
    load_token.y = next_y_q;
    load_token.slice_first = (IntraOnly && row_start) ? next_addr_q : slice_first_q;
    load_token.qp = slot_qp;
    load_token.epoch = epoch_q;
    load_token.forced = slot_forced;
    load_token.last = front_last;

    if (9'(next_x_q) + 9'd1 == pic_q.width_mbs) begin
      load_need = mb_count_t'(next_addr_q) - mb_count_t'(pic_q.width_mbs) + mb_count_t'(1);
    end else begin
      load_need = mb_count_t'(next_addr_q) - mb_count_t'(pic_q.width_mbs) + mb_count_t'(2);
    end
  end

  // Picture sequencing
  logic drained;

  assign drained = nal_done_q && dbf_done_q && (in_flight_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      stopped_q   <= 1'b0;
      cut_short_q <= 1'b0;
      epoch_q     <= '0;
      halted_q    <= 1'b0;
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
          if (stopped_q || stop) begin
            state_q <= StStop;
          end else if (rc_pic_ready_i) begin
            state_q <= StRun;
          end
        end
        StRun: begin
          if (stopped_q || stop) begin
            state_q <= StStop;
          end else if (drained) begin
            state_q <= StDone;
          end
        end
        StStop: begin
          if (drained) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          if (done_ready_i) begin
            state_q <= (stopped_q || stop) ? StDiscard : StIdle;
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

      if (stop || restart) begin
        epoch_q <= epoch_q + 1'b1;
      end

      if (stop) begin
        stopped_q <= 1'b1;
      end else if (state_q == StIdle) begin
        stopped_q <= 1'b0;
      end

      if (stop && (state_q != StDone)) begin
        cut_short_q <= 1'b1;
      end else if (state_q == StIdle) begin
        cut_short_q <= 1'b0;
      end

      if (resume_i && (state_q == StIdle)) begin
        halted_q <= 1'b0;
      end
    end
  end

  // An abort with no picture under way stops nothing here. It is passed on a cycle later,
  // so that the stream input drops what it holds in the cycle in which a stop would.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_abort_q <= 1'b0;
    end else begin
      idle_abort_q <= abort_i && (state_q == StIdle) && !halted_q;
    end
  end

  assign cmd_ready_o = ((state_q == StIdle) && !halted_q && done_ready_i)
      || ((state_q == StDiscard) && done_ready_i);
  assign busy_o = (state_q != StIdle);
  assign halted_o = halted_q;
  assign stopped_o = stopped_q;
  assign idle_abort_o = idle_abort_q;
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
          pic_q.idr_pic_id <= idr_seen_q ? pic_q.idr_pic_id + 16'd1 : '0;
          idr_seen_q <= 1'b1;
        end else begin
          pic_q.frame_num <= pic_q.frame_num + 4'd1;
        end

        // Pictures for cpb_removal_delay. An IDR picture counts from the IDR picture before
        // it, and only the first picture of a sequence starts from 0.
        if (cmd_i.frame.seq_start) begin
          pic_q.pics_since_idr <= '0;
        end else if (pic_q.p_pic) begin
          pic_q.pics_since_idr <= pic_q.pics_since_idr + 23'd1;
        end else begin
          pic_q.pics_since_idr <= 23'd1;
        end
      end
      if (state_q == StSetup) begin
        pic_q.num_mbs <= MbAddrWidth'(pic_q.width_mbs * pic_q.height_mbs);
      end
    end
  end

  assign pic_o = pic_q;

  // Completion reports and the interlock count. Finish notices of another epoch belong
  // to macroblocks that a restart dropped, and everything below the restart address has
  // already finished. A stop also bumps the epoch, but then every notice still counts.
  assign final_current = final_valid_i && ((final_epoch_i == epoch_q) || stopped_q);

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
      if (restart) begin
        finished_q <= mb_count_t'(restart_addr_i);
      end else if (final_current) begin
        finished_q <= mb_count_t'(final_addr_i) + 1'b1;
      end
    end
  end

  // Every issued token leaves kul_rec exactly once, whatever its epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + mb_count_t'(issue_fire) - mb_count_t'(final_valid_i);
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
      hold_forced_q <= 1'b0;
      discard_q <= 1'b0;
    end else if (pic_start_o) begin
      front_q <= FrontReq;
      next_addr_q <= '0;
      next_x_q <= '0;
      next_y_q <= '0;
      discard_q <= 1'b0;
    end else if (restart) begin
      next_addr_q <= restart_addr_i;
      next_x_q <= place_q[restart_addr_i[PlaceWidth-1:0]].x;
      next_y_q <= place_q[restart_addr_i[PlaceWidth-1:0]].y;
      case (front_q)
        FrontWait: begin
          if (qp_valid_i) begin
            front_q   <= FrontReq;
            discard_q <= 1'b0;
          end else begin
            discard_q <= 1'b1;
          end
        end
        FrontReq: begin
          if (qp_req_valid_o && qp_req_ready_i) begin
            front_q   <= FrontWait;
            discard_q <= 1'b1;
          end
        end
        default: front_q <= FrontReq;
      endcase
    end else if (running) begin
      case (front_q)
        FrontReq: begin
          if (qp_req_valid_o && qp_req_ready_i) begin
            front_q <= FrontWait;
          end
        end
        FrontWait, FrontHold: begin
          if ((front_q == FrontWait) && discard_q) begin
            if (qp_valid_i) begin
              front_q   <= FrontReq;
              discard_q <= 1'b0;
            end
          end else if (slot_load) begin
            front_q <= front_last ? FrontEnd : FrontReq;
            next_addr_q <= next_addr_q + 1'b1;
            if (9'(next_x_q) + 9'd1 == pic_q.width_mbs) begin
              next_x_q <= '0;
              next_y_q <= next_y_q + 1'b1;
            end else begin
              next_x_q <= next_x_q + 1'b1;
            end
          end else if (qp_arrived) begin
            front_q <= FrontHold;
            hold_qp_q <= qp_i;
            hold_forced_q <= qp_forced_i;
          end
        end
        FrontEnd: ;
        default:  front_q <= FrontReq;
      endcase
    end
  end

  // Issue slot. A slot token waits for the early close check, which may make it the first
  // macroblock of a new slice, and then for the interlock.
  logic check_start;
  logic slice_start;
  mb_addr_t slice_start_addr;

  assign check_start = running && (slot_q == SlotCheck) && slice_limit;
  assign slice_start = restart || (check_done && check_close && (slot_q == SlotClose) && running);
  assign slice_start_addr = restart ? restart_addr_i : slot_token_q.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= SlotEmpty;
      slot_token_q <= '0;
      slot_wait_q <= 1'b0;
      slot_need_q <= '0;
      slice_first_q <= '0;
      for (int i = 0; i < PlaceDepth; i++) begin
        place_q[i] <= '0;
      end
    end else if (pic_start_o || stop || stopped_q) begin
      slot_q <= SlotEmpty;
      slice_first_q <= '0;
    end else if (restart) begin
      slot_q <= SlotEmpty;
      slice_first_q <= restart_addr_i;
    end else begin
      case (slot_q)
        SlotCheck: slot_q <= slice_limit ? SlotClose : SlotReady;
        SlotClose: begin
          if (check_done) begin
            slot_q <= SlotReady;
            if (check_close) begin
              slot_token_q.slice_first <= slot_token_q.addr;
              slice_first_q <= slot_token_q.addr;
            end
          end
        end
        default:   ;
      endcase

      if (issue_fire) begin
        slot_q <= SlotEmpty;
      end

      if (slot_load) begin
        slot_q <= SlotCheck;
        slot_token_q <= load_token;
        slot_wait_q <= !IntraOnly && (next_y_q != '0);
        slot_need_q <= load_need;
        place_q[next_addr_q[PlaceWidth-1:0]] <= '{x: next_x_q, y: next_y_q};
        if (IntraOnly && row_start) begin
          slice_first_q <= next_addr_q;
        end
      end
    end
  end

  kul_mb_slice #(
    .Cfg(Cfg)
  ) u_slice (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pic_start_i       (pic_start_o),
    .slice_max_i       (slice_limit ? pic_q.cmd.seq.slice_max_bytes : 16'd0),
    .commit_valid_i    (commit_valid_i),
    .commit_addr_i     (commit_i.addr),
    .commit_bits_i     (commit_i.bits),
    .slice_start_i     (slice_start),
    .slice_start_addr_i(slice_start_addr),
    .check_start_i     (check_start),
    .check_addr_i      (slot_token_q.addr),
    .check_first_i     (slot_token_q.slice_first),
    .cancel_i          (restart || stop),
    .check_done_o      (check_done),
    .check_close_o     (check_close),
    .committed_o       (committed)
  );

  // Done record
  always_comb begin
    done_o = '0;
    done_valid_o = 1'b0;
    if (state_q == StDone) begin
      done_valid_o = 1'b1;
      done_o.bytes = nal_bytes_q;
      done_o.ring_offset = nal_offset_q;
      if (cut_short_q) begin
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
      issue_valid_o && !issue_ready_i && !abort_i && !restart_valid_i |=> issue_valid_o
      && $stable(
      issue_o
  ))
  else $error("kul_mb_ctrl: issue token dropped or changed under backpressure");
  qp_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qp_req_valid_o && !qp_req_ready_i && !abort_i && !restart_valid_i |=> qp_req_valid_o
      && $stable(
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
      final_current && !restart && !stopped_q && busy_o
      |-> mb_count_t'(final_addr_i) == finished_q)
  else $error("kul_mb_ctrl: macroblock %0d finished out of order", final_addr_i);
  issue_interlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && (issue_o.y != '0) && !IntraOnly |-> finished_q >= slot_need_q)
  else $error("kul_mb_ctrl: macroblock %0d issued before its upper neighbours", issue_o.addr);
  issue_after_lag_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && slice_limit && (32'(issue_o.addr) >= Lag)
      |-> committed + mb_count_t'(Lag) > mb_count_t'(issue_o.addr))
  else $error("kul_mb_ctrl: macroblock %0d issued before its lag commit", issue_o.addr);
  restart_in_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart |-> (mb_count_t'(restart_addr_i) < mb_count_t'(next_addr_q) + 1'b1)
      && (mb_count_t'(restart_addr_i) + mb_count_t'(PlaceDepth) > mb_count_t'(next_addr_q)))
  else $error("kul_mb_ctrl: restart address %0d out of reach", restart_addr_i);
  in_flight_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_i |-> (in_flight_q != '0) || issue_fire)
  else $error("kul_mb_ctrl: finish notice without a macroblock in flight");
  pic_in_limits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pic_start_o |-> (32'(pic_o.width_mbs) <= Cfg.max_width_mbs)
      && (32'(pic_o.height_mbs) <= Cfg.max_height_mbs) && (32'(pic_o.num_mbs) <= Cfg.max_mbs))
  else $error("kul_mb_ctrl: picture larger than the configuration allows");
  idle_abort_not_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_abort_o |-> !stopped_q && !halted_q && (state_q inside {StIdle, StSetup}))
  else $error("kul_mb_ctrl: idle abort passed on during a stop");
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
