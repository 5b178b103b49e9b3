// kul_fifo in flops and in RAM against a queue model
module tb_kul_fifo;

  localparam int unsigned NumLanes = 6;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned EquivCycles = 30_000;

  logic clk = 1'b0;
  logic [NumLanes:0] done;
  logic [NumLanes:0] failed;

  always #5 clk = !clk;

  // Flop storage
  tb_kul_fifo_lane #(
    .Name ("fifo_d2_w8_flop"),
    .Depth(2),
    .Width(8),
    .Seed (11)
  ) u_d2_w8 (
    .clk_i   (clk),
    .done_o  (done[0]),
    .failed_o(failed[0])
  );

  tb_kul_fifo_lane #(
    .Name ("fifo_d5_w33_flop"),
    .Depth(5),
    .Width(33),
    .Seed (12)
  ) u_d5_w33 (
    .clk_i   (clk),
    .done_o  (done[1]),
    .failed_o(failed[1])
  );

  // RAM storage at the sizes of the design
  tb_kul_fifo_lane #(
    .Name ("fifo_d48_w129_ram"),
    .Depth(48),
    .Width(129),
    .Seed (13)
  ) u_d48_w129 (
    .clk_i   (clk),
    .done_o  (done[2]),
    .failed_o(failed[2])
  );

  tb_kul_fifo_lane #(
    .Name ("fifo_d64_w72_ram"),
    .Depth(64),
    .Width(72),
    .Seed (14)
  ) u_d64_w72 (
    .clk_i   (clk),
    .done_o  (done[3]),
    .failed_o(failed[3])
  );

  // RAM storage forced at small sizes, including a RAM of one entry
  tb_kul_fifo_lane #(
    .Name       ("fifo_d3_w8_ram"),
    .Depth      (3),
    .Width      (8),
    .MaxFlopBits(0),
    .Seed       (15)
  ) u_d3_w8 (
    .clk_i   (clk),
    .done_o  (done[4]),
    .failed_o(failed[4])
  );

  tb_kul_fifo_lane #(
    .Name       ("fifo_d5_w33_ram"),
    .Depth      (5),
    .Width      (33),
    .MaxFlopBits(0),
    .Seed       (16)
  ) u_d5_w33_ram (
    .clk_i   (clk),
    .done_o  (done[5]),
    .failed_o(failed[5])
  );

  // Both storage kinds side by side under the same inputs, compared by the assertions of
  // kul_fifo_equiv
  logic equiv_rst_n = 1'b0;
  logic equiv_clear = 1'b0;
  logic equiv_in_valid = 1'b0;
  logic [128:0] equiv_in_data = '0;
  logic equiv_out_ready = 1'b0;

  kul_fifo_equiv #(
    .Depth(5),
    .Width(33)
  ) u_equiv_d5_w33 (
    .clk_i      (clk),
    .rst_ni     (equiv_rst_n),
    .clear_i    (equiv_clear),
    .in_valid_i (equiv_in_valid),
    .in_data_i  (equiv_in_data[32:0]),
    .out_ready_i(equiv_out_ready)
  );

  kul_fifo_equiv #(
    .Depth(48),
    .Width(129)
  ) u_equiv_d48_w129 (
    .clk_i      (clk),
    .rst_ni     (equiv_rst_n),
    .clear_i    (equiv_clear),
    .in_valid_i (equiv_in_valid),
    .in_data_i  (equiv_in_data),
    .out_ready_i(equiv_out_ready)
  );

  initial begin
    int unsigned valid_percent = 50;
    int unsigned ready_percent = 50;
    int unsigned pops = 0;
    int unsigned full_cycles = 0;

    done[NumLanes] = 1'b0;
    failed[NumLanes] = 1'b0;
    void'($urandom(17));
    repeat (3) @(negedge clk);
    equiv_rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < EquivCycles; cycle++) begin
      @(negedge clk);
      if (u_equiv_d48_w129.flop_out_valid && equiv_out_ready) pops++;
      if (!u_equiv_d48_w129.flop_in_ready) full_cycles++;
      if (cycle % 200 == 0) begin
        valid_percent = ($urandom % 5) * 25;
        ready_percent = ($urandom % 5) * 25;
      end
      if (cycle % 5000 == 4999) begin
        equiv_rst_n = 1'b0;
        @(negedge clk);
        equiv_rst_n = 1'b1;
      end
      equiv_in_valid = ($urandom % 100) < valid_percent;
      equiv_out_ready = ($urandom % 100) < ready_percent;
      equiv_clear = ($urandom % 1000) == 0;
      equiv_in_data = {$urandom, $urandom, $urandom, $urandom, 1'($urandom)};
    end
    if (pops > 1000 && full_cycles > 100) begin
      $display("TEST fifo_equiv PASS");
    end else begin
      $display("TEST fifo_equiv FAIL");
      failed[NumLanes] = 1'b1;
    end
    done[NumLanes] = 1'b1;
  end

  // Storage kind of each lane
  initial begin
    if (u_d2_w8.u_dut.UseRam || u_d5_w33.u_dut.UseRam) begin
      $display("TEST fifo_branch_select FAIL");
      $fatal(1, "small FIFO not in flops");
    end
    if (!u_d48_w129.u_dut.UseRam || !u_d64_w72.u_dut.UseRam || !u_d3_w8.u_dut.UseRam ||
        !u_d5_w33_ram.u_dut.UseRam) begin
      $display("TEST fifo_branch_select FAIL");
      $fatal(1, "large FIFO not in RAM");
    end
    $display("TEST fifo_branch_select PASS");
  end

  initial begin
    int unsigned cycles = 0;
    while (done != '1 && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (done != '1) begin
      $display("TEST fifo_watchdog FAIL");
      $fatal(1, "watchdog after %0d cycles", cycles);
    end
    if (failed != '0) begin
      $fatal(1, "%0d lanes failed", $countones(failed));
    end
    $finish;
  end

endmodule
