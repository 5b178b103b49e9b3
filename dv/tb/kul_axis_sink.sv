// AXI4-Stream sink model with random backpressure
module kul_axis_sink #(
    parameter type req_t = kul_pkg::axis_bs_req_t,
    parameter type rsp_t = kul_pkg::axis_bs_rsp_t,
    parameter int unsigned Seed = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,
    output rsp_t rsp_o
);

  // Percentage of cycles with tready high
  int unsigned ready_percent = 70;
  int unsigned errors = 0;

  req_t beat_q[$];
  logic ready_q;
  int unsigned rng_state;

  initial begin
    int unsigned seed_mix;
    seed_mix = 0;
    void'($value$plusargs("axis_seed=%d", seed_mix));
    rng_state = (Seed * 32'h85EB_CA6B) ^ (seed_mix * 32'h1656_67B1) ^ 32'h9E37_79B9;
    if (rng_state == 0) rng_state = 1;
  end

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  task automatic set_ready_percent(int unsigned percent);
    ready_percent = percent;
  endtask

  function automatic int unsigned available();
    return beat_q.size();
  endfunction

  task automatic pop(output req_t beat);
    while (beat_q.size() == 0) @(posedge clk_i);
    beat = beat_q.pop_front();
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      if (req_i.tvalid && ready_q) beat_q.push_back(req_i);
      ready_q <= (next_random() % 100) < ready_percent;
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.tready = ready_q;
  end

  stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.tvalid && !rsp_o.tready |=> req_i.tvalid && $stable(
      req_i
  ))
  else begin
    errors++;
    $display("kul_axis_sink: ERROR stream beat dropped or changed before TREADY");
  end

endmodule
