// Transform engine and DC path checks against the reference of 8.5
`include "kul_dpi.svh"

module tb_xform
  import kul_pkg::*;
  import kul_rec_pkg::*;
  import kul_rec_ref_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    output logic done_o,
    output int   errors_o
);

  logic in_valid;
  logic in_ready;
  xform_op_t in_op;
  res_t [63:0] in_res;
  logic dc_valid;
  xform_op_t dc_op;
  coef_t dc_value;
  logic lvl_valid;
  xform_op_t lvl_op;
  logic [1:0] lvl_quarter;
  level_t [15:0] lvl;
  logic resid_valid;
  xform_op_t resid_op;
  resid_t [63:0] resid;
  logic busy;

  logic dc_start;
  logic dc_chroma;
  logic [2:0] luma_rem6;
  logic [3:0] luma_div6;
  logic [2:0] chroma_rem6;
  logic [3:0] chroma_div6;
  logic dc_intra;
  logic dc_busy;
  logic dc_done;
  level_t [15:0] dc_luma_level;
  level_t [1:0][3:0] dc_chroma_level;
  deq_t [15:0] dc_luma_scaled;
  deq_t [1:0][3:0] dc_chroma_scaled;

  kul_rec_xform u_xform (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_op_i      (in_op),
      .in_res_i     (in_res),
      .dc_valid_o   (dc_valid),
      .dc_op_o      (dc_op),
      .dc_o         (dc_value),
      .lvl_valid_o  (lvl_valid),
      .lvl_op_o     (lvl_op),
      .lvl_quarter_o(lvl_quarter),
      .lvl_o        (lvl),
      .resid_valid_o(resid_valid),
      .resid_op_o   (resid_op),
      .resid_o      (resid),
      .busy_o       (busy)
  );

  kul_rec_dc u_dc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .collect_valid_i(dc_valid),
      .collect_plane_i(dc_op.plane),
      .collect_blk_i  (dc_op.blk),
      .collect_dc_i   (dc_value),
      .start_i        (dc_start),
      .chroma_i       (dc_chroma),
      .luma_rem6_i    (luma_rem6),
      .luma_div6_i    (luma_div6),
      .chroma_rem6_i  (chroma_rem6),
      .chroma_div6_i  (chroma_div6),
      .intra_i        (dc_intra),
      .busy_o         (dc_busy),
      .done_o         (dc_done),
      .luma_level_o   (dc_luma_level),
      .chroma_level_o (dc_chroma_level),
      .luma_dc_o      (dc_luma_scaled),
      .chroma_dc_o    (dc_chroma_scaled)
  );

  // Expected outputs in issue order
  // Queues of unpacked arrays lose data in this simulator, so rows are packed
  typedef logic [63:0][31:0] row_t;
  row_t exp_level[$];
  row_t exp_resid[$];

  function automatic row_t pack16(input int v[16]);
    row_t r = '0;
    for (int i = 0; i < 16; i++) r[i] = v[i];
    return r;
  endfunction

  function automatic row_t pack64(input int v[64]);
    row_t r = '0;
    for (int i = 0; i < 64; i++) r[i] = v[i];
    return r;
  endfunction
  int exp_count[$];
  // Every block but a DC one leaves a residual, tagged with the op it was issued with
  xform_op_t exp_op[$];

  int errors;
  int checked_levels;
  int checked_blocks;

  function automatic int random_residual(int shape);
    case (shape)
      0: return int'($urandom_range(510)) - 255;
      1: return int'($urandom_range(16)) - 8;
      2: return ($urandom_range(7) == 0) ? int'($urandom_range(120)) - 60 : 0;
      default: return int'($urandom_range(60)) - 30;
    endcase
  endfunction

  function automatic xform_op_t make_op(op_kind_e kind, int plane, int blk, int qp, bit intra);
    xform_op_t op;
    op = '0;
    op.kind = kind;
    op.plane = 2'(plane);
    op.blk = 4'(blk);
    op.rem6 = 3'(qp % 6);
    op.div6 = 4'(qp / 6);
    op.intra = intra;
    return op;
  endfunction

  // Stimulus changes on the falling edge, so ready is settled when valid goes up
  task automatic issue(input xform_op_t op, input int res[64], input int count);
    while (!in_ready) @(negedge clk_i);
    if (op.kind != OpDc4) exp_op.push_back(op);
    in_op = op;
    for (int i = 0; i < 64; i++) in_res[i] = res_t'((i < count) ? res[i] : 0);
    in_valid = 1'b1;
    @(negedge clk_i);
    in_valid = 1'b0;
  endtask

  // Level and residual monitors
  always @(posedge clk_i) begin
    if (rst_ni && lvl_valid) begin
      row_t expect_row;
      if (exp_level.size() == 0) begin
        $display("tb_xform: unexpected level block");
        errors++;
      end else begin
        expect_row = exp_level.pop_front();
        for (int k = 0; k < 16; k++) begin
          level_t got;
          got = lvl[k];
          if (int'(got) != int'(expect_row[k])) begin
            if (errors < 10) begin
              $display("tb_xform: level mismatch kind %0d blk %0d q %0d k %0d: %0d != %0d",
                       lvl_op.kind, lvl_op.blk, lvl_quarter, k, got, int'(expect_row[k]));
            end
            errors++;
          end
        end
        checked_levels++;
      end
    end
    if (rst_ni && resid_valid) begin
      row_t expect_row;
      int   n;
      xform_op_t expect_op;
      if (exp_resid.size() == 0 || exp_op.size() == 0) begin
        $display("tb_xform: unexpected residual");
        errors++;
      end else begin
        expect_row = exp_resid.pop_front();
        n = exp_count.pop_front();
        expect_op = exp_op.pop_front();
        if (resid_op != expect_op) begin
          if (errors < 10) begin
            $display("tb_xform: residual tagged kind %0d blk %0d, kind %0d blk %0d expected",
                     resid_op.kind, resid_op.blk, expect_op.kind, expect_op.blk);
          end
          errors++;
        end
        for (int k = 0; k < n; k++) begin
          resid_t got;
          got = resid[k];
          if (int'(got) != int'(expect_row[k])) begin
            if (errors < 10) begin
              $display("tb_xform: residual mismatch kind %0d blk %0d k %0d: %0d != %0d",
                       resid_op.kind, resid_op.blk, k, got, int'(expect_row[k]));
            end
            errors++;
          end
        end
        checked_blocks++;
      end
    end
  end

  task automatic drain();
    repeat (12) @(negedge clk_i);
    while (busy || dc_busy) @(negedge clk_i);
  endtask

  task automatic run_block4(int qp, bit intra, int shape);
    int res[64], level[16], r16[16], out64[64], coef0;
    int res16[16];
    for (int i = 0; i < 16; i++) begin
      res16[i] = random_residual(shape);
      res[i]   = res16[i];
    end
    block4(res16, qp, intra, 1'b0, 0, level, r16, coef0);
    begin
      int c_model[16], l_model[16], s_model[16];
      kul_fwd4x4(res16, c_model);
      kul_quant4x4(c_model, qp, int'(intra), l_model);
      kul_scan4x4(l_model, s_model);
      if (s_model != level) begin
        $display("tb_xform: reference and model differ at qp %0d", qp);
        $display("res %p", res16);
        $display("ref %p", level);
        $display("mod %p", s_model);
        errors++;
      end
    end
    for (int i = 0; i < 16; i++) out64[i] = r16[i];
    exp_level.push_back(pack16(level));
    exp_resid.push_back(pack64(out64));
    exp_count.push_back(16);
    issue(make_op(OpBlock4, 0, 0, qp, intra), res, 16);
  endtask

  task automatic run_block8(int qp, bit intra, int shape);
    int res[64], level[4][16], r64[64];
    for (int i = 0; i < 64; i++) res[i] = random_residual(shape);
    block8(res, qp, intra, level, r64);
    for (int q = 0; q < 4; q++) exp_level.push_back(pack16(level[q]));
    exp_resid.push_back(pack64(r64));
    exp_count.push_back(64);
    issue(make_op(OpBlock8, 0, 0, qp, intra), res, 64);
  endtask

  // Intra16x16 luma: DC pass, Hadamard, then the AC pass with the scaled DCs
  task automatic run_luma16(int qp, int shape);
    int res[16][16], dc_in[16], dc_level[16], dc_scaled[16];
    int level[16], r16[16], out64[64], coef0, res64[64], dummy[16];
    for (int b = 0; b < 16; b++) begin
      for (int i = 0; i < 16; i++) res[b][i] = random_residual(shape);
      block4(res[b], qp, 1'b1, 1'b1, 0, level, r16, coef0);
      dc_in[4*(int'(blk4_pos(4'(b)))>>6)+((int'(blk4_pos(4'(b)))>>2)&3)] = coef0;
    end
    luma_dc(dc_in, qp, dc_level, dc_scaled);
    for (int b = 0; b < 16; b++) begin
      for (int i = 0; i < 16; i++) res64[i] = res[b][i];
      issue(make_op(OpDc4, 0, b, qp, 1'b1), res64, 16);
    end
    drain();
    luma_rem6 = 3'(qp % 6);
    luma_div6 = 4'(qp / 6);
    dc_chroma = 1'b0;
    dc_intra  = 1'b1;
    dc_start  = 1'b1;
    @(negedge clk_i);
    dc_start = 1'b0;
    @(negedge clk_i);
    while (dc_busy) @(negedge clk_i);
    @(negedge clk_i);
    for (int k = 0; k < 16; k++) begin
      level_t got_level;
      deq_t   got_scaled;
      got_level  = dc_luma_level[k];
      got_scaled = dc_luma_scaled[k];
      if (int'(got_level) != dc_level[k] || int'(got_scaled) != dc_scaled[k]) begin
        if (errors < 10) begin
          $display("tb_xform: luma DC %0d qp %0d: level %0d/%0d scaled %0d/%0d", k, qp, got_level,
                   dc_level[k], got_scaled, dc_scaled[k]);
        end
        errors++;
      end
    end
    for (int b = 0; b < 16; b++) begin
      int raster;
      xform_op_t op;
      raster = 4 * (int'(blk4_pos(4'(b))) >> 6) + ((int'(blk4_pos(4'(b))) >> 2) & 3);
      block4(res[b], qp, 1'b1, 1'b1, dc_scaled[raster], level, r16, coef0);
      for (int i = 0; i < 16; i++) out64[i] = r16[i];
      exp_level.push_back(pack16(level));
      exp_resid.push_back(pack64(out64));
      exp_count.push_back(16);
      for (int i = 0; i < 16; i++) res64[i] = res[b][i];
      op = make_op(OpAc4, 0, b, qp, 1'b1);
      op.dc = dc_luma_scaled[raster];
      issue(op, res64, 16);
    end
    drain();
    dummy[0] = 0;
  endtask

  // Both chroma components of one macroblock
  task automatic run_chroma(int qpc, bit intra, int shape);
    int res[2][4][16], dc_in[2][4], dc_level[2][4], dc_scaled[2][4];
    int level[16], r16[16], out64[64], coef0, res64[64], lv4[4], sc4[4];
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < 4; b++) begin
        for (int i = 0; i < 16; i++) res[p][b][i] = random_residual(shape);
        block4(res[p][b], qpc, intra, 1'b1, 0, level, r16, coef0);
        dc_in[p][b] = coef0;
        for (int i = 0; i < 16; i++) res64[i] = res[p][b][i];
        issue(make_op(OpDc4, p + 1, b, qpc, intra), res64, 16);
      end
      chroma_dc(dc_in[p], qpc, intra, lv4, sc4);
      dc_level[p]  = lv4;
      dc_scaled[p] = sc4;
    end
    drain();
    chroma_rem6 = 3'(qpc % 6);
    chroma_div6 = 4'(qpc / 6);
    dc_chroma = 1'b1;
    dc_intra = intra;
    dc_start = 1'b1;
    @(negedge clk_i);
    dc_start = 1'b0;
    @(negedge clk_i);
    while (dc_busy) @(negedge clk_i);
    @(negedge clk_i);
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < 4; b++) begin
        level_t got_level;
        deq_t   got_scaled;
        got_level  = dc_chroma_level[p][b];
        got_scaled = dc_chroma_scaled[p][b];
        if (int'(got_level) != dc_level[p][b] || int'(got_scaled) != dc_scaled[p][b]) begin
          if (errors < 10) begin
            $display("tb_xform: chroma DC %0d/%0d qp %0d: level %0d/%0d scaled %0d/%0d", p, b, qpc,
                     got_level, dc_level[p][b], got_scaled, dc_scaled[p][b]);
          end
          errors++;
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < 4; b++) begin
        xform_op_t op;
        block4(res[p][b], qpc, intra, 1'b1, dc_scaled[p][b], level, r16, coef0);
        for (int i = 0; i < 16; i++) out64[i] = r16[i];
        exp_level.push_back(pack16(level));
        exp_resid.push_back(pack64(out64));
        exp_count.push_back(16);
        for (int i = 0; i < 16; i++) res64[i] = res[p][b][i];
        op = make_op(OpAc4, p + 1, b, qpc, intra);
        op.dc = dc_chroma_scaled[p][b];
        issue(op, res64, 16);
      end
    end
    drain();
  endtask

  initial begin
    in_valid = 1'b0;
    in_op = '0;
    in_res = '0;
    dc_start = 1'b0;
    dc_chroma = 1'b0;
    luma_rem6 = '0;
    luma_div6 = '0;
    chroma_rem6 = '0;
    chroma_div6 = '0;
    dc_intra = 1'b0;
    errors = 0;
    checked_levels = 0;
    checked_blocks = 0;
    done_o = 1'b0;
    errors_o = 0;
    build_zz8();
    wait (start_i);
    @(negedge clk_i);

    // 4x4 and 8x8 blocks at every QP, intra and inter, several residual shapes
    for (int qp = 0; qp < 52; qp++) begin
      for (int intra = 0; intra < 2; intra++) begin
        for (int n = 0; n < 12; n++) run_block4(qp, 1'(intra), n % 4);
        for (int n = 0; n < 4; n++) run_block8(qp, 1'(intra), n % 4);
      end
    end
    drain();
    $display("TEST xform_4x4_8x8_all_qp %s (%0d level blocks, %0d residual blocks)",
             (errors == 0 && checked_blocks == 52 * 2 * 16) ? "PASS" : "FAIL", checked_levels,
             checked_blocks);
    errors_o += errors;
    if (checked_blocks != 52 * 2 * 16) errors_o++;
    errors = 0;
    checked_blocks = 0;

    // Intra16x16 luma and chroma DC paths at every QP
    for (int qp = 0; qp < 52; qp++) begin
      run_luma16(qp, qp % 4);
      run_chroma(qp, 1'b1, (qp + 1) % 4);
      run_chroma(qp, 1'b0, (qp + 2) % 4);
    end
    $display("TEST xform_dc_paths_all_qp %s (%0d residual blocks)",
             (errors == 0 && checked_blocks == 52 * 32) ? "PASS" : "FAIL", checked_blocks);
    errors_o += errors;
    if (checked_blocks != 52 * 32) errors_o++;
    done_o = 1'b1;
  end

endmodule
