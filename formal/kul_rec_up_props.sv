// Reset value of up_q in kul_rec: a copy that resets to all ones (mutant M17) and loads
// where up_q loads. Until the first load the sequencer stays in the states before any read
// of up_q, and from then on the copy equals up_q, so no read sees the reset value.
module kul_rec_up_props
  import kul_pkg::*;
  import kul_rec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input pic_t pic_i,
    input logic pic_start_i,
    input logic fme_valid_i,
    input fme_result_t fme_result_i,
    input mb_beat_t fme_beat_i,
    input logic ipe_valid_i,
    input ipe_result_t ipe_i,
    input logic ec_rec_ready_i,
    input logic ec_blk_ready_i,
    input logic dbf_ready_i
);

  `include "kul_rec_harness.svh"

  // Mutant copy of up_q
  logic loaded_q;
  row_entry_t up_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q  <= 1'b0;
      up_copy_q <= '1;
    end else if (u_rec.u_seq.state_q == StRowUpRight) begin
      loaded_q  <= 1'b1;
      up_copy_q <= u_rec.row_rdata;
    end
  end

  // verilog_format: off
  before_first_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (loaded_q || (u_rec.u_seq.state_q == StIdle) || (u_rec.u_seq.state_q == StRowUp) ||
      (u_rec.u_seq.state_q == StRowUpRight)));
  copy_agrees : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!loaded_q || (up_copy_q == u_rec.u_seq.up_q)));
  // verilog_format: on

endmodule
