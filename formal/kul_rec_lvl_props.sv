// kul_rec under kul_rec_lvl_checker for mutant M44. The mutant also writes level entry 25
// at count 24 of StWrite in an I_PCM macroblock, and its buffer then differs from the
// original's only in that entry until the entry is written again. The checker marks the
// entry over that time, and the proof shows that the coefficient walk never reads it.
module kul_rec_lvl_props
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input pic_t pic_i,
    input logic pic_start_i,
    input logic fme_valid_i,
    input fme_result_t fme_result_i,
    input mb_beat_t fme_beat_i,
    input logic ipe_valid_i,
    input ipe_result_t ipe_i,
    input logic ec_rec_ready_i,
    input logic ec_blk_ready_i,
    input logic dbf_ready_i
);

  `include "kul_rec_harness.svh"

  // The mutant's extra write, in the one cycle where its write enable differs
  logic extra_write;

  assign extra_write = !u_rec.u_result.lvl_valid_i && (u_rec.state_q == StWrite) &&
                       u_rec.u_result.pcm_q && (u_rec.count_q == 5'd24);

  kul_rec_lvl_checker u_check (
      .clk_i        (clk_i),
      .extra_write_i(extra_write),
      .we_i         (u_rec.u_result.lvl_we),
      .entry_i      (u_rec.u_result.lvl_entry),
      .wr_slot_i    (u_rec.u_result.u_out.wr_slot_q),
      .re_i         (u_rec.u_result.u_out.lvl_re),
      .raddr_i      (u_rec.u_result.u_out.lvl_raddr)
  );


  // Lemmas that close the induction. They follow the Cr AC block 2 (entry 25) from its issue
  // at count 6 of StChromaAcPass through the engine to its write, and tie the coded mask
  // to the marks before the freeze, after it and in the output slots.
  rec_state_e st;
  logic [4:0] cnt;
  logic wr;
  logic idle_like;
  logic post_freeze;
  logic pre_freeze;
  logic take;
  logic op25_issue;
  logic [3:0] stage_valid;
  xform_op_t [3:0] stage_op;
  logic inflight25;
  logic chroma_ac_inflight;
  logic ready_states;
  logic issued25_q;
  logic written25_q;

  assign st = u_rec.state_q;
  assign cnt = u_rec.count_q;
  assign wr = u_rec.u_result.u_out.wr_slot_q;
  assign take = u_rec.core_take;
  assign post_freeze = (st == StCount) || (st == StWrite) || (st == StCommit);
  assign pre_freeze = (st != StIdle) && !post_freeze;
  assign idle_like = (st == StIdle) || (st == StRowUp) || (st == StRowUpRight) ||
                     (st == StRowWait) || (st == StDecide) || (st == StForceSkip) ||
                     (st == StTsize) || (st == StTsizeWait) || post_freeze;
  assign ready_states = (st == StChromaAcPass) || (st == StChromaDcRun) ||
                        ((st == StChromaDcPass) && (cnt != '0)) ||
                        ((st == StFinish) && chroma_ac_inflight);
  assign stage_valid = {u_rec.u_xform.s4_valid_q, u_rec.u_xform.s3_valid_q,
                        u_rec.u_xform.s2_valid_q, u_rec.u_xform.s1_valid_q};
  assign stage_op = {u_rec.u_xform.s4_op_q, u_rec.u_xform.s3_op_q,
                     u_rec.u_xform.s2_op_q, u_rec.u_xform.s1_op_q};
  assign op25_issue = u_rec.issuing && (u_rec.eng_op.kind == OpAc4) &&
                      (u_rec.eng_op.plane == 2'd2) && (u_rec.eng_op.blk[1:0] == 2'd2);

  always_comb begin
    inflight25 = 1'b0;
    chroma_ac_inflight = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (stage_valid[k] && (stage_op[k].kind == OpAc4) && (stage_op[k].plane == 2'd2) &&
          (stage_op[k].blk[1:0] == 2'd2)) begin
        inflight25 = 1'b1;
      end
      if (stage_valid[k] && (stage_op[k].kind != OpDc4) && (stage_op[k].plane != 2'd0)) begin
        chroma_ac_inflight = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued25_q  <= 1'b0;
      written25_q <= 1'b0;
    end else if (take) begin
      issued25_q  <= 1'b0;
      written25_q <= 1'b0;
    end else begin
      if (op25_issue) issued25_q <= 1'b1;
      if (u_rec.u_result.lvl_we && (u_rec.u_result.lvl_entry == 5'd25)) written25_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      busy_slot_empty : assert ((st == StIdle) || !u_rec.u_result.u_out.full_q[wr]);
      engine_empty : assert (!idle_like || (stage_valid == '0 && !u_rec.u_xform.busy_o));
      no_early_block8 : assert (!(stage_valid[0] && stage_op[0].kind == OpBlock8) &&
                                !(stage_valid[1] && stage_op[1].kind == OpBlock8));
      // The registered ready of the engine counts down behind the 8x8 block in flight
      ready_after_hold : assert (!u_rec.u_xform.ready_q || (u_rec.u_xform.hold_q == '0));
      hold_forward : assert (!u_rec.u_xform.fwd8_active_q ||
                             (int'(u_rec.u_xform.hold_q) == 16 - int'(u_rec.u_xform.fwd8_step_q)));
      hold_quarter : assert (!u_rec.u_xform.s3_block8 ||
                             (int'(u_rec.u_xform.hold_q) == 8 - int'(u_rec.u_xform.quarter_q)));
      hold_level : assert (!u_rec.u_xform.s4_block8 ||
                           (int'(u_rec.u_xform.hold_q) == 7 - int'(u_rec.u_xform.s4_quarter_q)));
      hold_inverse : assert (!(u_rec.u_xform.inv8_active_q && (u_rec.u_xform.inv8_step_q < 3'd3)) ||
                             (int'(u_rec.u_xform.hold_q) == 3 - int'(u_rec.u_xform.inv8_step_q)));
      forward8_op : assert (!u_rec.u_xform.fwd8_active_q ||
                            ((stage_op[0].kind == OpBlock8) && (stage_op[0].plane == 2'd0)));
      pass_count : assert (!((st == StChromaAcPass) || (st == StChromaDcPass)) || (cnt <= 5'd7));
      pcm_mask : assert (!u_rec.u_result.pcm_q || !u_rec.u_result.coded_q[25]);
      pcm_late : assert (!u_rec.u_result.pcm_q || (st == StIdle) || post_freeze);
      slot_mask0 : assert (!(u_check.marked_q[0] && u_rec.u_result.u_out.full_q[0] &&
                             u_rec.u_result.u_out.coded_q[0][25]));
      slot_mask1 : assert (!(u_check.marked_q[1] && u_rec.u_result.u_out.full_q[1] &&
                             u_rec.u_result.u_out.coded_q[1][25]));
      post_mask : assert (!(post_freeze && !u_rec.u_result.pcm_q && u_rec.u_result.coded_q[25] &&
                            u_check.marked_q[wr]));
      chroma_only_late : assert (!chroma_ac_inflight || (st == StChromaAcPass) || (st == StFinish));
      no_stall_late : assert (!ready_states || u_rec.u_xform.in_ready_o);
      chroma_clear_early : assert (!pre_freeze || (st == StChromaAcPass) || (st == StFinish) ||
                                   (u_rec.u_result.nonzero_q[26:19] == '0));
      issued_in_flight : assert (!(issued25_q && !written25_q) || inflight25);
      issued_late : assert (!issued25_q || (st == StChromaAcPass && cnt == 5'd7) ||
                            (st == StFinish) || post_freeze || (st == StIdle));
      not_issued_early : assert (issued25_q || (st != StChromaAcPass) || (cnt <= 5'd6));
      written_clears : assert (!(pre_freeze && written25_q && u_check.marked_q[wr]));
      pending : assert (!(pre_freeze && u_check.marked_q[wr] &&
                          (u_rec.u_result.nonzero_q[26:19] != '0)) ||
                        (st == StChromaAcPass && cnt <= 5'd6 && !issued25_q) ||
                        (issued25_q && !written25_q));
      finish_issued : assert (!((st == StFinish) && chroma_ac_inflight) || issued25_q);
    end
  end

endmodule
