// Reset check of the frame encoder's netlist from unknown state
`timescale 1ns / 1ps
module tb_gate_reset_enc;

  wire clk;
  wire rst_n;

  // Inputs idle and known
  wire [53:0] apb_req = 54'b0;
  wire [145:0] axi_rsp = 146'b0;
  wire [11:0] src_rows = 12'b0;
  wire [3:0] src_tag = 4'b0;

  wire [33:0] apb_rsp;
  wire [287:0] axi_req;
  wire irq;

  kul_enc_top u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .src_rows_i(src_rows),
      .src_tag_i (src_tag),
      .irq_o     (irq)
  );

  // Control outputs, by their bit in the port structs. w.last is W payload, which AXI lets
  // take any value while w_valid is low, so it is checked only together with w_valid.
  kul_gate_reset_check #(
      .NumControls(9),
      .Names({
        128'("apb pready"),
        128'("apb pslverr"),
        128'("axi aw_valid"),
        128'("axi w_valid"),
        128'("axi w_last&valid"),
        128'("axi b_ready"),
        128'("axi ar_valid"),
        128'("axi r_ready"),
        128'("irq")
      }),
      .TopName("kul_enc_top")
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .controls({
        apb_rsp[33],
        apb_rsp[0],
        axi_req[218],
        axi_req[72],
        axi_req[72] & axi_req[73],
        axi_req[71],
        axi_req[1],
        axi_req[0],
        irq
      })
  );

endmodule
