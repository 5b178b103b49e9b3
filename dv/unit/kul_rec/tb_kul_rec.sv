// kul_rec unit testbench
module tb_kul_rec;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned BudgetCycles = 330;
  localparam int unsigned Runs = 4;

  logic clk;
  logic rst_n;
  logic xform_start;
  logic xform_done;
  int xform_errors;
  logic [Runs-1:0] mb_start;
  logic [Runs-1:0] mb_done;
  int mb_errors[Runs];
  int mb_count[Runs];
  int mb_busy[Runs];
  int mb_pcm[Runs];
  int mb_near[Runs];
  int forced_skip;
  int forced_intra;
  int forced_fallback;
  int forced_p_sized;
  int wins[Runs][3];
  int ties[Runs][3];
  int p_intra_types[Runs][3];
  int p_intra_pcm[Runs];
  int forced_after_intra[Runs];
  int mode2[Runs];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_xform u_tb_xform (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (xform_start),
      .done_o  (xform_done),
      .errors_o(xform_errors)
  );

  // Mixed I and P pictures with two slices at every QP
  tb_rec_mb #(
      .Width (5),
      .Height(4),
      .Seed  (7)
  ) u_tb_mb_wide (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (mb_start[0]),
      .pictures_i(12),
      .p_only_i  (1'b0),
      .qp_low_i  (0),
      .qp_high_i (51),
      .force_pct_i(0),
      .wins_o    (wins[0]),
      .ties_o    (ties[0]),
      .p_intra_types_o(p_intra_types[0]),
      .p_intra_pcm_o(p_intra_pcm[0]),
      .forced_after_intra_o(forced_after_intra[0]),
      .mode2_o   (mode2[0]),
      .done_o    (mb_done[0]),
      .errors_o  (mb_errors[0]),
      .mbs_o     (mb_count[0]),
      .busy_max_o(mb_busy[0]),
      .pcm_o     (mb_pcm[0]),
      .near_o    (mb_near[0]),
      .forced_skip_o(),
      .forced_intra_o(),
      .forced_fallback_o(),
      .forced_p_sized_o()
  );

  // One macroblock wide, so the upper-right neighbour never exists
  tb_rec_mb #(
      .Width (1),
      .Height(6),
      .Seed  (11)
  ) u_tb_mb_narrow (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (mb_start[1]),
      .pictures_i(9),
      .p_only_i  (1'b0),
      .qp_low_i  (0),
      .qp_high_i (51),
      .force_pct_i(0),
      .wins_o    (wins[1]),
      .ties_o    (ties[1]),
      .p_intra_types_o(p_intra_types[1]),
      .p_intra_pcm_o(p_intra_pcm[1]),
      .forced_after_intra_o(forced_after_intra[1]),
      .mode2_o   (mode2[1]),
      .done_o    (mb_done[1]),
      .errors_o  (mb_errors[1]),
      .mbs_o     (mb_count[1]),
      .busy_max_o(mb_busy[1]),
      .pcm_o     (mb_pcm[1]),
      .near_o    (mb_near[1]),
      .forced_skip_o(),
      .forced_intra_o(),
      .forced_fallback_o(),
      .forced_p_sized_o()
  );

  // Low QP only, where the largest levels and reconstruction errors occur
  tb_rec_mb #(
      .Width (3),
      .Height(3),
      .Seed  (23)
  ) u_tb_mb_low_qp (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (mb_start[2]),
      .pictures_i(9),
      .p_only_i  (1'b0),
      .qp_low_i  (0),
      .qp_high_i (6),
      .force_pct_i(0),
      .wins_o    (wins[2]),
      .ties_o    (ties[2]),
      .p_intra_types_o(p_intra_types[2]),
      .p_intra_pcm_o(p_intra_pcm[2]),
      .forced_after_intra_o(forced_after_intra[2]),
      .mode2_o   (mode2[2]),
      .done_o    (mb_done[2]),
      .errors_o  (mb_errors[2]),
      .mbs_o     (mb_count[2]),
      .busy_max_o(mb_busy[2]),
      .pcm_o     (mb_pcm[2]),
      .near_o    (mb_near[2]),
      .forced_skip_o(),
      .forced_intra_o(),
      .forced_fallback_o(),
      .forced_p_sized_o()
  );

  // Forcing from a random macroblock to the end of most pictures, I and P
  tb_rec_mb #(
      .Width (4),
      .Height(3),
      .Seed  (31)
  ) u_tb_mb_forced (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (mb_start[3]),
      .pictures_i(15),
      .p_only_i  (1'b0),
      .qp_low_i  (0),
      .qp_high_i (51),
      .force_pct_i(80),
      .wins_o    (wins[3]),
      .ties_o    (ties[3]),
      .p_intra_types_o(p_intra_types[3]),
      .p_intra_pcm_o(p_intra_pcm[3]),
      .forced_after_intra_o(forced_after_intra[3]),
      .mode2_o   (mode2[3]),
      .done_o    (mb_done[3]),
      .errors_o  (mb_errors[3]),
      .mbs_o     (mb_count[3]),
      .busy_max_o(mb_busy[3]),
      .pcm_o     (mb_pcm[3]),
      .near_o    (mb_near[3]),
      .forced_skip_o(forced_skip),
      .forced_intra_o(forced_intra),
      .forced_fallback_o(forced_fallback),
      .forced_p_sized_o(forced_p_sized)
  );

  initial begin
    int cycles = 0;
    while (cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end
    $display("TEST watchdog FAIL");
    $fatal(1, "tb_kul_rec: watchdog after %0d cycles", cycles);
  end

  // Planted-fault runs stop at the first mismatch, so a killed fault costs a few seconds
  initial begin
    if ($test$plusargs("stop_on_fail")) begin
      forever begin
        @(posedge clk);
        if (xform_errors != 0 || u_tb_xform.errors != 0 || u_tb_mb_wide.errors != 0 ||
            u_tb_mb_narrow.errors != 0 || u_tb_mb_low_qp.errors != 0 ||
            u_tb_mb_forced.errors != 0) begin
          $display("TEST stop_on_fail FAIL (first mismatch)");
          $fatal(1, "tb_kul_rec: stopped at the first mismatch");
        end
      end
    end
  end

  initial begin
    int total;
    int expected[Runs];
    string names[Runs];
    expected = '{12 * 20, 9 * 6, 9 * 9, 15 * 12};
    names = '{"rec_mb_5x4_all_qp", "rec_mb_1x6_all_qp", "rec_mb_3x3_low_qp", "rec_mb_4x3_forced"};
    void'($urandom(32'h5EC0_0001));
    rst_n = 1'b0;
    xform_start = 1'b0;
    mb_start = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    xform_start = 1'b1;
    wait (xform_done);
    total = xform_errors;

    // Each run gets its own reset, since every DUT starts from random state
    for (int r = 0; r < Runs; r++) begin
      mb_start[r] = 1'b1;
      wait (mb_done[r]);
      $display("TEST %s %s (%0d macroblocks)", names[r],
               (mb_errors[r] == 0 && mb_count[r] == expected[r]) ? "PASS" : "FAIL", mb_count[r]);
      total += mb_errors[r] + ((mb_count[r] == expected[r]) ? 0 : 1);
      $display("TEST %s_budget %s (%0d cycles at most, budget %0d)", names[r],
               (mb_busy[r] <= BudgetCycles) ? "PASS" : "FAIL", mb_busy[r], BudgetCycles);
      total += (mb_busy[r] <= BudgetCycles) ? 0 : 1;
    end

    // The decision itself is checked on every macroblock above, and this asks that both
    // outcomes and sizes close to the limit actually occurred
    begin
      int pcm_total = 0;
      int near_total = 0;
      int coded_total = 0;
      for (int r = 0; r < Runs; r++) begin
        pcm_total += mb_pcm[r];
        near_total += mb_near[r];
        coded_total += mb_count[r] - mb_pcm[r];
      end
      $display("TEST rec_pcm_decision %s (%0d I_PCM, %0d within 200 bits of the limit)",
               (pcm_total > 0 && coded_total > 0 && near_total > 0 && total == 0) ? "PASS" : "FAIL",
               pcm_total, near_total);
      if (pcm_total == 0 || coded_total == 0 || near_total == 0) total++;
    end

    // Every macroblock of the forced run is checked above, and this asks that all three
    // ways of coding a forced macroblock occurred
    $display("TEST rec_forced %s (%0d P_Skip, %0d Intra16x16 DC, %0d of them without the final skip vector)",
             (forced_skip > 0 && forced_intra > 0 && forced_fallback > 0 && mb_errors[3] == 0) ?
             "PASS" : "FAIL", forced_skip, forced_intra, forced_fallback);
    if (forced_skip == 0 || forced_intra == 0 || forced_fallback == 0) total++;

    // Forced Intra16x16 sizes in P pictures carry the mb_type offset of a P slice
    $display("TEST rec_forced_p_size %s (%0d forced Intra16x16 sizes in P pictures)",
             (forced_p_sized > 0 && mb_errors[3] == 0) ? "PASS" : "FAIL", forced_p_sized);
    if (forced_p_sized == 0) total++;

    // Intra candidates of P pictures: every winner and tie of the decision, every intra type,
    // the I_PCM fallback, forcing after intra and the mode 2 rule, each checked above on
    // every macroblock and asked here to have occurred
    begin
      int win_total[3];
      int tie_total[3];
      int type_total[3];
      int pcm_total;
      int mode2_total;
      bit clean;
      win_total = '{0, 0, 0};
      tie_total = '{0, 0, 0};
      type_total = '{0, 0, 0};
      pcm_total = 0;
      mode2_total = 0;
      clean = 1'b1;
      for (int r = 0; r < Runs; r++) begin
        for (int k = 0; k < 3; k++) begin
          win_total[k] += wins[r][k];
          tie_total[k] += ties[r][k];
          type_total[k] += p_intra_types[r][k];
        end
        pcm_total += p_intra_pcm[r];
        mode2_total += mode2[r];
        if (mb_errors[r] != 0) clean = 1'b0;
      end
      $display("TEST rec_p_decision %s (skip %0d, inter %0d, intra %0d, ties skip/inter %0d, skip/intra %0d, inter/intra %0d)",
               (clean && win_total[0] > 0 && win_total[1] > 0 && win_total[2] > 0 &&
                tie_total[0] > 0 && tie_total[1] > 0 && tie_total[2] > 0) ? "PASS" : "FAIL",
               win_total[0], win_total[1], win_total[2], tie_total[0], tie_total[1], tie_total[2]);
      if (win_total[0] == 0 || win_total[1] == 0 || win_total[2] == 0 || tie_total[0] == 0 ||
          tie_total[1] == 0 || tie_total[2] == 0)
        total++;
      $display("TEST rec_p_intra_types %s (Intra16x16 %0d, Intra8x8 %0d, Intra4x4 %0d)",
               (clean && type_total[0] > 0 && type_total[1] > 0 && type_total[2] > 0) ?
               "PASS" : "FAIL", type_total[0], type_total[1], type_total[2]);
      if (type_total[0] == 0 || type_total[1] == 0 || type_total[2] == 0) total++;
      $display("TEST rec_p_intra_pcm %s (%0d intra macroblocks of P pictures as I_PCM)",
               (clean && pcm_total > 0) ? "PASS" : "FAIL", pcm_total);
      if (pcm_total == 0) total++;
      $display("TEST rec_p_forced_after_intra %s (%0d forced macroblocks right of an intra one)",
               (mb_errors[3] == 0 && forced_after_intra[3] > 0) ? "PASS" : "FAIL",
               forced_after_intra[3]);
      if (forced_after_intra[3] == 0) total++;
      $display("TEST rec_p_mode2 %s (%0d blocks with an inter left and an upper mode 0)",
               (clean && mode2_total > 0) ? "PASS" : "FAIL", mode2_total);
      if (mode2_total == 0) total++;
    end

    if (total != 0) begin
      $fatal(1, "tb_kul_rec: %0d errors", total);
    end
    $finish;
  end

endmodule
