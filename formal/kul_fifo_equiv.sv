// kul_fifo in RAM against kul_fifo in flops, same inputs, same ports cycle by cycle
module kul_fifo_equiv #(
  parameter int unsigned Depth = 5,
  parameter int unsigned Width = 4,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             clear_i,
  input logic             in_valid_i,
  input logic [Width-1:0] in_data_i,
  input logic             out_ready_i
);

  typedef logic [Width-1:0] data_t;

  logic flop_in_ready;
  logic flop_out_valid;
  data_t flop_out_data;
  logic [CountWidth-1:0] flop_count;
  logic ram_in_ready;
  logic ram_out_valid;
  data_t ram_out_data;
  logic [CountWidth-1:0] ram_count;

  kul_fifo #(
    .data_t     (data_t),
    .Depth      (Depth),
    .MaxFlopBits(Depth * Width)
  ) u_flop (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (flop_in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(flop_out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (flop_out_data),
    .count_o    (flop_count)
  );

  kul_fifo #(
    .data_t     (data_t),
    .Depth      (Depth),
    .MaxFlopBits(0)
  ) u_ram (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (ram_in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(ram_out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (ram_out_data),
    .count_o    (ram_count)
  );

  // Reset first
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
  storage_kinds : assert property (@(posedge clk_i)
      (!u_flop.UseRam && u_ram.UseRam));
  same_handshake : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((ram_in_ready == flop_in_ready) && (ram_out_valid == flop_out_valid) &&
      (ram_count == flop_count)));
  same_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!flop_out_valid || (ram_out_data == flop_out_data)));
  // verilog_format: on

endmodule
