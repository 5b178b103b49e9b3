// AXI4-Stream source model with random gaps
module kul_axis_source #(
    parameter type req_t = kul_pkg::axis_pix_req_t,
    parameter type rsp_t = kul_pkg::axis_pix_rsp_t,
    parameter int unsigned Seed = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output req_t req_o,
    input  rsp_t rsp_i
);

  // Percentage of cycles with valid withheld between beats
  int unsigned gap_percent = 20;
  longint unsigned beats_sent = 0;

  req_t beat_q[$];
  req_t current_q;
  int unsigned rng_state;

  initial begin
    int unsigned seed_mix;
    seed_mix = 0;
    void'($value$plusargs("axis_seed=%d", seed_mix));
    rng_state = (Seed * 32'h9E37_79B9) ^ (seed_mix * 32'hC2B2_AE35) ^ 32'h27D4_EB2F;
    if (rng_state == 0) rng_state = 1;
  end

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Queue one beat; tvalid of the argument is ignored
  task automatic push(req_t beat);
    beat_q.push_back(beat);
  endtask

  function automatic int unsigned pending();
    return beat_q.size() + (current_q.tvalid ? 1 : 0);
  endfunction

  task automatic wait_empty();
    while (pending() != 0) @(posedge clk_i);
  endtask

  task automatic set_gap_percent(int unsigned percent);
    gap_percent = percent;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q.delete();
      current_q <= '0;
    end else begin
      if (current_q.tvalid && rsp_i.tready) beats_sent++;
      if (!current_q.tvalid || rsp_i.tready) begin
        if (beat_q.size() != 0 && (next_random() % 100) >= gap_percent) begin
          automatic req_t beat = beat_q.pop_front();
          beat.tvalid = 1'b1;
          current_q <= beat;
        end else begin
          current_q <= '0;
        end
      end
    end
  end

  assign req_o = current_q;

endmodule
