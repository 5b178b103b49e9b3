// Command side of one DMA client: a small command queue, the burst splitter, and a FIFO
// of issued bursts that tells which burst ends its command when the burst completes.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_dma_bursts
  import kul_pkg::*;
#(
  parameter int unsigned Outstanding = 32
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           active_i,
  input  logic           cmd_valid_i,
  output logic           cmd_ready_o,
  input  dma_cmd_t       cmd_i,
  output logic           burst_valid_o,
  input  logic           burst_grant_i,
  output addr_t          burst_addr_o,
  output logic     [7:0] burst_len_o,
  output logic           track_ready_o,
  input  logic           complete_i,
  output logic           complete_valid_o,
  output logic           complete_last_o
);

  logic cmd_in_ready;
  logic cmd_valid;
  logic cmd_ready;
  dma_cmd_t cmd;
  logic burst_last;

  kul_fifo #(
    .data_t(dma_cmd_t),
    .Depth (2)
  ) u_cmd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (cmd_valid_i && active_i),
    .in_ready_o (cmd_in_ready),
    .in_data_i  (cmd_i),
    .out_valid_o(cmd_valid),
    .out_ready_i(cmd_ready),
    .out_data_o (cmd),
    .count_o    ()
  );

  assign cmd_ready_o = cmd_in_ready && active_i;

  kul_dma_split u_split (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (cmd_valid),
    .cmd_ready_o  (cmd_ready),
    .cmd_i        (cmd),
    .burst_valid_o(burst_valid_o),
    .burst_ready_i(burst_grant_i),
    .burst_addr_o (burst_addr_o),
    .burst_len_o  (burst_len_o),
    .burst_last_o (burst_last)
  );

  // Issued bursts, one bit each: the burst ends its command
  kul_fifo #(
    .data_t(logic),
    .Depth (Outstanding)
  ) u_track_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (burst_grant_i),
    .in_ready_o (track_ready_o),
    .in_data_i  (burst_last),
    .out_valid_o(complete_valid_o),
    .out_ready_i(complete_i),
    .out_data_o (complete_last_o),
    .count_o    ()
  );

endmodule
