// One kul_fifo instance against a queue model, with its own reset
module tb_kul_fifo_lane #(
  parameter string Name = "fifo",
  parameter int unsigned Depth = 2,
  parameter int unsigned Width = 8,
  parameter int unsigned MaxFlopBits = 4096,
  parameter int unsigned Seed = 1
) (
  input  logic clk_i,
  output logic done_o,
  output logic failed_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned ScenarioCycles = 3000;
  localparam int unsigned FullRateCycles = 4 * Depth + 20;

  typedef logic [Width-1:0] data_t;

  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  data_t in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  data_t out_data;
  logic [CountWidth-1:0] count;
  logic track = 1'b0;

  kul_fifo #(
    .data_t     (data_t),
    .Depth      (Depth),
    .MaxFlopBits(MaxFlopBits)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .clear_i    (clear),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_data),
    .count_o    (count)
  );

  kul_fifo_checker #(
    .data_t(data_t),
    .Depth (Depth)
  ) u_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .clear_i    (clear),
    .in_valid_i (in_valid),
    .in_ready_i (in_ready),
    .in_data_i  (in_data),
    .out_valid_i(out_valid),
    .out_ready_i(out_ready),
    .out_data_i (out_data),
    .count_i    (count),
    .track_i    (track)
  );

  // Model and score
  data_t model [$];
  int unsigned errors = 0;
  int unsigned sequence_number = 0;
  longint unsigned pushes = 0;
  longint unsigned pops = 0;
  longint unsigned tracked_exits = 0;
  int unsigned errors_mark;
  longint unsigned pushes_mark;
  longint unsigned pops_mark;
  longint unsigned tracked_mark;

  // Tracked entries that reached the output, so that every scenario exercises the checker
  always @(posedge clk_i) begin
    if (rst_n && !clear && u_check.tracking_q && u_check.ahead_q == '0 && out_valid &&
        out_ready) begin
      tracked_exits++;
    end
  end

  task automatic error(string message);
    errors++;
    if (errors < 10) $display("ERROR %s at %0t: %s", Name, $time, message);
  endtask

  function automatic data_t random_data();
    data_t value;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      logic [31:0] word = $urandom;
      for (int unsigned k = 0; k < 32 && bit_index + k < Width; k++) begin
        value[bit_index+k] = word[k];
      end
    end
    // Low bits carry a running number so that a duplicate never matches its neighbour
    for (int unsigned k = 0; k < 16 && k < Width; k++) begin
      value[k] = sequence_number[k];
    end
    sequence_number++;
    return value;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Outputs against the model, read in the middle of the cycle
  task automatic check_outputs();
    bit expect_valid = (model.size() != 0);
    if (out_valid !== expect_valid) begin
      error($sformatf("out_valid %b, model holds %0d", out_valid, model.size()));
    end
    if (in_ready !== (model.size() < Depth)) begin
      error($sformatf("in_ready %b, model holds %0d", in_ready, model.size()));
    end
    if (32'(count) !== model.size()) begin
      error($sformatf("count %0d, model holds %0d", count, model.size()));
    end
    if (expect_valid && out_data !== model[0]) begin
      error($sformatf("head %h, expected %h", out_data, model[0]));
    end
  endtask

  // One clock cycle from one falling edge to the next
  task automatic step(bit valid, bit ready, bit clear_now);
    bit push;
    bit pop;

    check_outputs();
    in_valid = valid;
    in_data = valid ? random_data() : data_t'($urandom);
    out_ready = ready;
    clear = clear_now;
    track = chance(50);
    push = valid && (model.size() < Depth);
    pop = ready && (model.size() != 0);

    @(posedge clk_i);
    if (clear_now) begin
      model.delete();
    end else begin
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(in_data);
        pushes++;
      end
    end
    @(negedge clk_i);
  endtask

  task automatic idle_cycles(int unsigned cycles);
    repeat (cycles) step(1'b0, 1'b0, 1'b0);
  endtask

  task automatic drain();
    int unsigned guard = 0;
    while (model.size() != 0 && guard < 4 * Depth + 10) begin
      step(1'b0, 1'b1, 1'b0);
      guard++;
    end
    step(1'b0, 1'b0, 1'b0);
    if (model.size() != 0 || count != '0 || out_valid) begin
      error("not empty after drain");
    end
  endtask

  // Reset asserted between edges and released on a falling edge. The first cycle after
  // release pushes and pops at once.
  task automatic reset_pulse(int unsigned cycles);
    repeat ($urandom_range(1, 4)) #1;
    rst_n = 1'b0;
    clear = 1'b0;
    model.delete();
    in_valid = chance(50);
    out_ready = chance(50);
    in_data = data_t'($urandom);
    repeat (cycles) begin
      @(negedge clk_i);
      if (count != '0 || out_valid || !in_ready) begin
        error("outputs not idle in reset");
      end
    end
    rst_n = 1'b1;
    step(1'b1, 1'b1, 1'b0);
    step(chance(50), 1'b1, 1'b0);
  endtask

  task automatic report(string scenario);
    if (errors == errors_mark && pushes != pushes_mark && pops != pops_mark &&
        tracked_exits != tracked_mark) begin
      $display("TEST %s_%s PASS", Name, scenario);
    end else begin
      $display("TEST %s_%s FAIL", Name, scenario);
      failed_o = 1'b1;
    end
  endtask

  // Traffic with changing valid and ready densities
  task automatic random_traffic(int unsigned cycles, int unsigned clear_percent);
    int unsigned left = cycles;
    while (left != 0) begin
      int unsigned phase = $urandom_range(20, 200);
      int unsigned densities[5] = '{0, 20, 50, 90, 100};
      int unsigned valid_percent = densities[$urandom % 5];
      int unsigned ready_percent = densities[$urandom % 5];
      if (phase > left) phase = left;
      repeat (phase) begin
        step(chance(valid_percent), chance(ready_percent), chance(clear_percent));
      end
      left -= phase;
    end
  endtask

  task automatic mark();
    errors_mark = errors;
    pushes_mark = pushes;
    pops_mark = pops;
    tracked_mark = tracked_exits;
  endtask

  initial begin
    done_o = 1'b0;
    failed_o = 1'b0;
    void'($urandom(Seed));

    // Leave random initial state through reset
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    @(negedge clk_i);

    // First cycle after the first reset
    mark();
    step(1'b1, 1'b1, 1'b0);
    step(1'b1, 1'b1, 1'b0);
    random_traffic(400, 0);
    drain();
    report("first_cycle");

    mark();
    random_traffic(RandomCycles, 0);
    drain();
    report("random");

    // Fill to each level, then offer a push and a pop every cycle. Below Depth the level
    // must hold, and every cycle must pop.
    mark();
    for (int unsigned level = 1; level <= Depth; level++) begin
      int unsigned steady;
      longint unsigned level_pops;
      steady = 0;
      while (model.size() < level) step(1'b1, 1'b0, 1'b0);
      level_pops = pops;
      repeat (FullRateCycles) begin
        if (model.size() == level) steady++;
        step(1'b1, 1'b1, 1'b0);
      end
      if (pops - level_pops != FullRateCycles) begin
        error($sformatf(
              "level %0d: %0d pops in %0d cycles", level, pops - level_pops, FullRateCycles));
      end
      if (level < Depth && steady != FullRateCycles) begin
        error($sformatf("level %0d held for %0d of %0d cycles", level, steady, FullRateCycles));
      end
      drain();
    end
    report("full_rate");

    mark();
    random_traffic(ScenarioCycles, 2);
    drain();
    report("clear");

    mark();
    for (int unsigned round = 0; round < 12; round++) begin
      random_traffic($urandom_range(5, 4 * Depth + 40), 0);
      reset_pulse($urandom_range(1, 3));
      random_traffic($urandom_range(5, 60), 0);
    end
    drain();
    report("reset");

    done_o = 1'b1;
  end

endmodule
