// kul_ec with a picture start a few cycles after a stop
module tb_kul_ec_stop;

  tb_kul_ec #(
    .CloseStart(1'b1)
  ) u_bench ();

endmodule
