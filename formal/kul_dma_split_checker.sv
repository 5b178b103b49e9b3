// Bursts of one kul_dma_split against the command they came from
module kul_dma_split_checker
  import kul_pkg::*;
(
  input logic           clk_i,
  input logic           rst_ni,
  input logic           cmd_valid_i,
  input logic           cmd_ready_i,
  input dma_cmd_t       cmd_i,
  input logic           burst_valid_i,
  input logic           burst_ready_i,
  input addr_t          burst_addr_i,
  input logic     [7:0] burst_len_i,
  input logic           burst_last_i
);

  localparam int unsigned BeatShift = 4;
  localparam int unsigned CountWidth = 9;

  typedef logic [CountWidth-1:0] count_t;

  logic cmd_fire;
  logic burst_fire;
  count_t burst_beats;
  addr_t next_addr_q;
  count_t remaining_q;

  assign cmd_fire = cmd_valid_i && cmd_ready_i;
  assign burst_fire = burst_valid_i && burst_ready_i;
  assign burst_beats = count_t'(burst_len_i) + count_t'(1);

  // Beats of the current command not yet in a burst, and where the next burst starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (cmd_fire) begin
      remaining_q <= count_t'(cmd_i.len) + count_t'(1);
    end else if (burst_fire) begin
      remaining_q <= remaining_q - burst_beats;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_fire) begin
      next_addr_q <= cmd_i.addr;
    end else if (burst_fire) begin
      next_addr_q <= next_addr_q + addr_t'({burst_beats, 4'h0});
    end
  end

  // verilog_format: off
  burst_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (burst_valid_i == (remaining_q != '0)));
  burst_contiguous : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!burst_valid_i || (burst_addr_i == next_addr_q)));
  burst_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!burst_valid_i || ((burst_len_i < 8'd16) && (burst_beats <= remaining_q) &&
      (burst_last_i == (burst_beats == remaining_q)))));
  burst_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!burst_valid_i ||
      (9'(burst_addr_i[11:BeatShift]) + 9'(burst_len_i) < 9'd256)));
  command_after_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!cmd_fire || (remaining_q == '0) || (burst_fire && burst_last_i)));
  // verilog_format: on

endmodule
