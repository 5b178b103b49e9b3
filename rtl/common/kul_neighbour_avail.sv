// Neighbour availability of a macroblock, registered from its token
module kul_neighbour_avail
  import kul_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   load_i,
    input  mb_token_t              token_i,
    input  logic      [MbXWidth:0] width_mbs_i,
    output logic                   left_o,
    output logic                   up_o,
    output logic                   up_right_o,
    output logic                   up_left_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_o <= 1'b0;
      up_o <= 1'b0;
      up_right_o <= 1'b0;
      up_left_o <= 1'b0;
    end else if (load_i) begin
      left_o <= avail_left(token_i);
      up_o <= avail_up(token_i, width_mbs_i);
      up_right_o <= avail_up_right(token_i, width_mbs_i);
      up_left_o <= avail_up_left(token_i, width_mbs_i);
    end
  end

`ifndef SYNTHESIS
  up_left_needs_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_left_o |-> (left_o && up_o))
  else $error("kul_neighbour_avail: upper-left available without left and upper");
`endif

endmodule
