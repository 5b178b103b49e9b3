// Reset check of the intra-only build's netlist from unknown state
`timescale 1ns / 1ps
module tb_gate_reset_intra;

  wire clk;
  wire rst_n;

  // Inputs idle and known, the bitstream sink ready
  wire [53:0] apb_req = 54'b0;
  wire [34:0] pix_req = 35'b0;
  wire bs_rsp = 1'b1;

  wire [33:0] apb_rsp;
  wire pix_rsp;
  wire [38:0] bs_req;
  wire irq;

  kul_enc_intra_top u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .pix_req_i(pix_req),
      .pix_rsp_o(pix_rsp),
      .bs_req_o (bs_req),
      .bs_rsp_i (bs_rsp),
      .irq_o    (irq)
  );

  // Control outputs, by their bit in the port structs
  kul_gate_reset_check #(
      .NumControls(6),
      .Names({
        128'("apb pready"),
        128'("apb pslverr"),
        128'("pix tready"),
        128'("bs tvalid"),
        128'("bs tlast"),
        128'("irq")
      }),
      .TopName("kul_enc_intra_top")
  ) u_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .controls({apb_rsp[33], apb_rsp[0], pix_rsp, bs_req[38], bs_req[1], irq})
  );

endmodule
