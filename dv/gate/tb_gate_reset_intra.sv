// Reset check of the intra-only build's netlist from unknown state
`timescale 1ns / 1ps
module tb_gate_reset_intra;

  localparam integer ResetCycles = 8;
  localparam integer SettleCycles = 4;
  localparam integer CheckCycles = 64;

  reg clk = 1'b0;
  reg rst_n;
  always #1.302 clk = ~clk;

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
  localparam integer NumControls = 6;
  wire [NumControls-1:0] controls = {
    apb_rsp[33],  // pready
    apb_rsp[0],  // pslverr
    pix_rsp,  // pixel tready
    bs_req[38],  // bitstream tvalid
    bs_req[1],  // bitstream tlast
    irq
  };
  reg [8*16-1:0] names[0:NumControls-1];
  integer first_bad[0:NumControls-1];

  integer cycle;
  integer i;
  integer errors;
  integer unknown_in_reset;

  initial begin
    names[5] = "apb pready";
    names[4] = "apb pslverr";
    names[3] = "pix tready";
    names[2] = "bs tvalid";
    names[1] = "bs tlast";
    names[0] = "irq";
    for (i = 0; i < NumControls; i = i + 1) first_bad[i] = -1;
    errors = 0;
    unknown_in_reset = 0;

    // Reset from the unknown state, then release away from the clock edge. With +no_reset
    // the reset is never asserted, which must leave outputs unknown and fail the check.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    repeat (ResetCycles) @(posedge clk);
    if (^controls === 1'bx) unknown_in_reset = 1;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SettleCycles) @(posedge clk);

    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      for (i = 0; i < NumControls; i = i + 1) begin
        if ((controls[i] !== 1'b0) && (controls[i] !== 1'b1) && (first_bad[i] < 0)) begin
          first_bad[i] = SettleCycles + cycle;
          errors = errors + 1;
        end
      end
    end

    for (i = NumControls - 1; i >= 0; i = i - 1) begin
      if (first_bad[i] >= 0) begin
        $display("FAIL %0s is %b %0d cycles after the reset release", names[i], controls[i],
                 first_bad[i]);
      end else begin
        $display("ok %0s = %b", names[i], controls[i]);
      end
    end
    if (unknown_in_reset) $display("note: some control output was unknown during reset");
    if (errors == 0) $display("PASS reset check of kul_enc_intra_top");
    else $display("FAIL reset check of kul_enc_intra_top: %0d outputs unknown", errors);
    $finish;
  end

endmodule
