// Splits DMA commands into INCR bursts of at most 16 beats that stay inside one 4 KB page
module kul_dma_split
  import kul_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           cmd_valid_i,
  output logic           cmd_ready_o,
  input  dma_cmd_t       cmd_i,
  output logic           burst_valid_o,
  input  logic           burst_ready_i,
  output addr_t          burst_addr_o,
  output logic     [7:0] burst_len_o,
  output logic           burst_last_o
);

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned CountWidth = 9;

  typedef logic [CountWidth-1:0] count_t;

  logic busy_q;
  addr_t addr_q;
  count_t remaining_q;
  count_t page_left;
  count_t beats;
  logic burst_fire;

  // Beats left in this page and in the command
  assign page_left = count_t'(PageBeats) - count_t'(addr_q[11:BeatShift]);

  always_comb begin
    beats = remaining_q;
    if (beats > count_t'(MaxBurstBeats)) begin
      beats = count_t'(MaxBurstBeats);
    end
    if (beats > page_left) begin
      beats = page_left;
    end
  end

  assign burst_valid_o = busy_q;
  assign burst_addr_o = addr_q;
  assign burst_len_o = 8'(beats - count_t'(1));
  assign burst_last_o = (beats == remaining_q);
  assign burst_fire = burst_valid_o && burst_ready_i;
  assign cmd_ready_o = !busy_q || (burst_fire && burst_last_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      addr_q <= '0;
      remaining_q <= '0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      busy_q <= 1'b1;
      addr_q <= {cmd_i.addr[AxiAddrWidth-1:BeatShift], BeatShift'(0)};
      remaining_q <= count_t'(cmd_i.len) + count_t'(1);
    end else if (burst_fire) begin
      busy_q <= !burst_last_o;
      addr_q <= addr_q + addr_t'({beats, BeatShift'(0)});
      remaining_q <= remaining_q - beats;
    end
  end

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  burst_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o && !burst_ready_i |=> burst_valid_o && $stable(burst_addr_o) &&
      $stable(burst_len_o) && $stable(burst_last_o))
    else $error("kul_dma_split: burst changed under backpressure");
  burst_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_o |-> (32'(burst_addr_o[11:BeatShift]) + 32'(burst_len_o) < PageBeats))
    else $error("kul_dma_split: burst crosses a 4 KB boundary");
  command_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> (cmd_i.addr[BeatShift-1:0] == '0))
    else $error("kul_dma_split: command address not beat aligned");
`endif
// verilog_format: on

endmodule
