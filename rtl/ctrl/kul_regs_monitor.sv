// Counters and ring status behind the APB registers. The ring level is computed from the
// pointers in two registered steps and compared with RING_THRESHOLD in a third. A threshold
// write re-arms the comparison, so a level already above the new threshold still raises the
// event. The intra build keeps none of the slice, stall or level state.
module kul_regs_monitor
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter int unsigned NumStalls = 3
) (
  input logic clk_i,
  input logic rst_ni,
  input logic busy_i,
  input logic pic_start_i,
  input logic [MbAddrWidth-1:0] pic_mbs_i,
  input logic pic_end_i,
  input logic [NumStalls-1:0] stall_i,
  input logic [NumStalls-1:0] stall_clear_i,
  output logic [31:0] stall_count_o[NumStalls],
  output logic [31:0] perf_cycles_o,
  output logic [31:0] perf_mbs_o,
  input logic ring_reset_i,
  input logic [31:0] ring_wr_ptr_i,
  input logic [31:0] ring_rd_ptr_i,
  input logic [31:0] ring_size_i,
  input logic threshold_write_i,
  input logic [31:0] threshold_i,
  output logic [31:0] threshold_o,
  output logic level_event_o,
  input logic slice_done_i,
  input logic [31:0] slice_end_ptr_i,
  output logic [31:0] slice_end_ptr_o,
  output logic [15:0] slice_count_o,
  output logic slice_event_o
);

  localparam bit Enabled = (Cfg.intra_only == 0);

  // Busy cycles and coded macroblocks
  logic [31:0] perf_cycles_q;
  logic [31:0] perf_mbs_q;
  logic [MbAddrWidth-1:0] pic_mbs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_cycles_q <= '0;
      perf_mbs_q <= '0;
      pic_mbs_q <= '0;
    end else begin
      if (busy_i) begin
        perf_cycles_q <= perf_cycles_q + 32'd1;
      end
      if (pic_start_i) begin
        pic_mbs_q <= pic_mbs_i;
      end
      if (pic_end_i) begin
        perf_mbs_q <= perf_mbs_q + 32'(pic_mbs_q);
      end
    end
  end

  assign perf_cycles_o = perf_cycles_q;
  assign perf_mbs_o = perf_mbs_q;

  // Stall counters
  // The taps come from units across the pipeline, so we flop them before the adders. A
  // clear therefore drops the tap of the cycle before the write's access phase and keeps
  // the one of the access phase itself.
  logic [NumStalls-1:0] stall_q;
  logic [31:0] stall_count_q[NumStalls];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
      for (int i = 0; i < NumStalls; i++) begin
        stall_count_q[i] <= '0;
      end
    end else begin
      stall_q <= Enabled ? stall_i : '0;
      for (int i = 0; i < NumStalls; i++) begin
        if (stall_clear_i[i]) begin
          stall_count_q[i] <= '0;
        end else if (stall_q[i]) begin
          stall_count_q[i] <= stall_count_q[i] + 32'd1;
        end
      end
    end
  end

  assign stall_count_o = stall_count_q;

  // Slice ends
  logic [31:0] slice_end_ptr_q;
  logic [15:0] slice_count_q;
  logic slice_done;

  assign slice_done = Enabled && slice_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_end_ptr_q <= '0;
      slice_count_q   <= '0;
    end else begin
      if (slice_done) begin
        slice_end_ptr_q <= slice_end_ptr_i;
      end else if (ring_reset_i) begin
        slice_end_ptr_q <= '0;
      end

      // A slice end in the cycle of a picture start counts in the new picture
      if (pic_start_i) begin
        slice_count_q <= {15'd0, slice_done};
      end else if (slice_done) begin
        slice_count_q <= slice_count_q + 16'd1;
      end
    end
  end

  assign slice_end_ptr_o = slice_end_ptr_q;
  assign slice_count_o   = slice_count_q;
  assign slice_event_o   = slice_done;

  // Ring level
  logic [32:0] level_diff_q;
  logic [31:0] level_q;
  logic [31:0] threshold_q;
  logic above;
  logic above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_diff_q <= '0;
      level_q <= '0;
      threshold_q <= '0;
      above_q <= 1'b0;
    end else begin
      level_diff_q <= {1'b0, ring_wr_ptr_i} - {1'b0, ring_rd_ptr_i};
      level_q <= level_diff_q[32] ? level_diff_q[31:0] + ring_size_i : level_diff_q[31:0];
      if (threshold_write_i && Enabled) begin
        threshold_q <= threshold_i;
      end
      above_q <= above && !threshold_write_i;
    end
  end

  assign above = (threshold_q != '0) && (level_q >= threshold_q);
  assign level_event_o = above && !above_q;
  assign threshold_o = threshold_q;

`ifndef SYNTHESIS
  slice_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_done |-> (slice_count_q != '1))
  else $error("kul_regs_monitor: slice count overflow");
  if (!Enabled) begin : g_intra_checks
    intra_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !level_event_o && !slice_event_o && (threshold_q == '0) && (stall_q == '0))
    else $error("kul_regs_monitor: ring, slice or stall state in the intra build");
  end
`endif

endmodule
