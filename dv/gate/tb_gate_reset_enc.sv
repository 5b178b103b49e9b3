// Reset check of the frame encoder's netlist from unknown state
`timescale 1ns / 1ps
module tb_gate_reset_enc;

  localparam integer ResetCycles = 8;
  localparam integer SettleCycles = 4;
  localparam integer CheckCycles = 64;

  reg clk = 1'b0;
  reg rst_n;
  always #1.302 clk = ~clk;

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

  // Control outputs, by their bit in the port structs
  localparam integer NumControls = 9;
  wire [NumControls-1:0] controls = {
    apb_rsp[33],  // pready
    apb_rsp[0],  // pslverr
    axi_req[218],  // aw_valid
    axi_req[72],  // w_valid
    axi_req[73],  // w.last
    axi_req[71],  // b_ready
    axi_req[1],  // ar_valid
    axi_req[0],  // r_ready
    irq
  };
  reg [8*16-1:0] names[0:NumControls-1];
  integer first_bad[0:NumControls-1];

  integer cycle;
  integer i;
  integer errors;
  integer unknown_in_reset;

  initial begin
    names[8] = "apb pready";
    names[7] = "apb pslverr";
    names[6] = "axi aw_valid";
    names[5] = "axi w_valid";
    names[4] = "axi w_last";
    names[3] = "axi b_ready";
    names[2] = "axi ar_valid";
    names[1] = "axi r_ready";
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
    if (errors == 0) $display("PASS reset check of kul_enc_top");
    else $display("FAIL reset check of kul_enc_top: %0d outputs unknown", errors);
    $finish;
  end

endmodule
