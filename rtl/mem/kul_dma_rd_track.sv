// Read tracking of a DMA read client. Every issued command leaves its tag in a FIFO, and
// returned beats are matched to the oldest tag and counted within their command. A flush
// marks every command already issued as stale, so its beats are dropped on return.
// Unused FIFO status outputs are left open on purpose
// verilator lint_off PINCONNECTEMPTY
module kul_dma_rd_track #(
  parameter type tag_t = logic,
  parameter int unsigned Depth = 16,
  parameter int unsigned BeatWidth = 3
) (
  input  logic                 clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions use the reset only to disable themselves
  input  logic                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                 flush_i,
  input  logic                 cmd_fire_i,
  input  logic                 cmd_discard_i,
  input  tag_t                 cmd_tag_i,
  output logic                 ready_o,
  input  logic                 data_valid_i,
  input  logic                 data_last_i,
  output tag_t                 tag_o,
  output logic [BeatWidth-1:0] beat_o,
  output logic                 end_o,
  output logic                 drop_o
);

  localparam int CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    tag_t tag;
    logic discard;
  } entry_t;

  entry_t entry_in;
  entry_t head;
  logic head_valid;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] stale_q;
  logic [BeatWidth-1:0] beat_q;

  assign entry_in.tag = cmd_tag_i;
  assign entry_in.discard = cmd_discard_i;

  kul_fifo #(
    .data_t(entry_t),
    .Depth (Depth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (cmd_fire_i),
    .in_ready_o (ready_o),
    .in_data_i  (entry_in),
    .out_valid_o(head_valid),
    .out_ready_i(end_o),
    .out_data_o (head),
    .count_o    (count)
  );

  assign tag_o = head.tag;
  assign beat_o = beat_q;
  assign end_o = data_valid_i && data_last_i;
  assign drop_o = (stale_q != '0) || head.discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      stale_q <= '0;
    end else begin
      if (data_valid_i) begin
        beat_q <= end_o ? '0 : beat_q + BeatWidth'(1);
      end

      // Commands tracked at a flush, with the one issued in the same cycle, are stale
      if (flush_i) begin
        stale_q <= count + CountWidth'(cmd_fire_i) - CountWidth'(end_o);
      end else if (end_o && (stale_q != '0)) begin
        stale_q <= stale_q - CountWidth'(1'b1);
      end
    end
  end

`ifndef SYNTHESIS
  data_tracked : assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid_i |-> head_valid)
    else $error("kul_dma_rd_track: read beat with no command in flight");
  issue_with_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_fire_i |-> ready_o)
    else $error("kul_dma_rd_track: command issued with the tracking FIFO full");
`endif

endmodule
