// Unit testbench of kul_mb_ctrl in the frame encoder and the intra-only build
module tb_kul_mb_ctrl;
  import kul_pkg::*;

  logic enc_finished;
  logic intra_finished;
  int unsigned enc_errors;
  int unsigned intra_errors;

  tb_mb_ctrl_bench #(
    .Cfg (EncCfg),
    .Seed(32'h6b75_6c31),
    .Name("enc")
  ) u_enc (
    .finished_o(enc_finished),
    .errors_o  (enc_errors)
  );

  tb_mb_ctrl_bench #(
    .Cfg (IntraCfg),
    .Seed(32'h6b75_6c32),
    .Name("intra")
  ) u_intra (
    .finished_o(intra_finished),
    .errors_o  (intra_errors)
  );

  // The benches clear their flags at time 0, so we look only after that
  initial begin
    #1;
    wait (enc_finished && intra_finished);
    if (enc_errors + intra_errors != 0) begin
      $fatal(1, "tb_kul_mb_ctrl: %0d errors", enc_errors + intra_errors);
    end
    $display("tb_kul_mb_ctrl: end at %0t", $time);
    $finish;
  end

endmodule
