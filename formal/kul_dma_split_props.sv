// kul_dma_split with free commands and burst backpressure
module kul_dma_split_props
  import kul_pkg::*;
(
  input logic     clk_i,
  input logic     rst_ni,
  input logic     cmd_valid_i,
  input dma_cmd_t cmd_i,
  input logic     burst_ready_i
);

  logic cmd_ready;
  logic burst_valid;
  addr_t burst_addr;
  logic [7:0] burst_len;
  logic burst_last;

  kul_dma_split u_split (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (cmd_valid_i),
    .cmd_ready_o  (cmd_ready),
    .cmd_i        (cmd_i),
    .burst_valid_o(burst_valid),
    .burst_ready_i(burst_ready_i),
    .burst_addr_o (burst_addr),
    .burst_len_o  (burst_len),
    .burst_last_o (burst_last)
  );

  kul_dma_split_checker u_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (cmd_valid_i),
    .cmd_ready_i  (cmd_ready),
    .cmd_i        (cmd_i),
    .burst_valid_i(burst_valid),
    .burst_ready_i(burst_ready_i),
    .burst_addr_i (burst_addr),
    .burst_len_i  (burst_len),
    .burst_last_i (burst_last)
  );

  // Reset first, then beat-aligned commands
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // verilog_format: off
  cmd_aligned : assume property (@(posedge clk_i) disable iff (!rst_ni)
      (!cmd_valid_i || (cmd_i.addr[3:0] == '0)));

  // A burst cut at the page end, and one cut at 16 beats
  cut_at_page : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (burst_valid && !burst_last && (burst_len < 8'd15) &&
      (9'(burst_addr[11:4]) + 9'(burst_len) == 9'd255)));
  cut_at_16 : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (burst_valid && !burst_last && (burst_len == 8'd15)));
  // verilog_format: on

endmodule
