// kul_fifo with free inputs under the order and occupancy properties of kul_fifo_checker.
// The top data bit tags the tracked entry, and at most one tagged entry is pushed between
// resets and clears, so the tracked entry differs from every other one.
module kul_fifo_props #(
  parameter int unsigned Depth = 4,
  parameter int unsigned PayloadWidth = 3,
  parameter int unsigned MaxFlopBits = 4096,
  parameter bit ExpectRam = 1'b0,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  clear_i,
  input logic                  in_valid_i,
  input logic [PayloadWidth:0] in_data_i,
  input logic                  out_ready_i
);

  typedef logic [PayloadWidth:0] data_t;

  logic in_ready;
  logic out_valid;
  data_t out_data;
  logic [CountWidth-1:0] count;

  kul_fifo #(
    .data_t     (data_t),
    .Depth      (Depth),
    .MaxFlopBits(MaxFlopBits)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  kul_fifo_checker #(
    .data_t(data_t),
    .Depth (Depth)
  ) u_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_i (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_i(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_i (out_data),
    .count_i    (count),
    .track_i    (in_data_i[PayloadWidth])
  );

  // Environment: reset first, then one tagged push at most until the next reset or clear
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (u_check.seen_q) begin
      assume (!(in_valid_i && in_data_i[PayloadWidth]));
    end
  end

  // Verible splits labelled assertions, so they keep their own layout
  // verilog_format: off
  // The storage kind under proof
  storage_kind : assert property (@(posedge clk_i) (u_fifo.UseRam == ExpectRam));

  // verilog_format: on

  // Reach a full FIFO with the tracked entry last, then its exit
  logic deep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deep_q <= 1'b0;
    end else if (clear_i) begin
      deep_q <= 1'b0;
    end else if (u_check.tracking_q && (32'(u_check.ahead_q) == Depth - 1)) begin
      deep_q <= 1'b1;
    end
  end

  // verilog_format: off
  full_with_tracked_last : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (u_check.tracking_q && (32'(u_check.ahead_q) == Depth - 1) && !in_ready));
  tracked_out_from_last : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (deep_q && u_check.tracking_q && (u_check.ahead_q == '0) && out_ready_i));
  // verilog_format: on

endmodule
