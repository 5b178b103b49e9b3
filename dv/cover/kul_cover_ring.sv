// Cover points of the bitstream ring writer, bound into kul_nal_ring
module kul_cover_ring (
    input logic clk_i,
    input logic rst_ni,
    input logic stall_i,
    input logic drop_i
);

  ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_i);
  ring_full_after_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);

endmodule
