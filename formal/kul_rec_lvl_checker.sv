// Level entry 25 of the kul_rec output buffer after an I_PCM macroblock (mutant M44)
module kul_rec_lvl_checker (
    input logic       clk_i,
    input logic       extra_write_i,
    input logic       we_i,
    input logic [4:0] entry_i,
    input logic       wr_slot_i,
    input logic       re_i,
    input logic [5:0] raddr_i
);

  // The RAM keeps its contents through a reset, so the marks do too
  logic [1:0] marked_q = '0;

  always_ff @(posedge clk_i) begin
    if (extra_write_i) begin
      marked_q[wr_slot_i] <= 1'b1;
    end else if (we_i && (entry_i == 5'd25)) begin
      marked_q[wr_slot_i] <= 1'b0;
    end
  end

  // verilog_format: off
  marked_never_read : assert property (@(posedge clk_i)
      !(re_i && (raddr_i[4:0] == 5'd25) && marked_q[raddr_i[5]]));
  // verilog_format: on

endmodule
