// Clock, reset and X check shared by the netlist reset testbenches
`timescale 1ns / 1ps
module kul_gate_reset_check #(
    parameter integer NumControls = 1,
    parameter [NumControls*128-1:0] Names = 0,
    parameter TopName = "top",
    parameter integer ResetCycles = 8,
    parameter integer SettleCycles = 4,
    parameter integer CheckCycles = 64
) (
    output reg clk,
    output reg rst_n,
    input [NumControls-1:0] controls
);

  integer first_bad[0:NumControls-1];
  integer cycle;
  integer i;
  integer errors;
  integer unknown_in_reset;

  initial clk = 1'b0;
  always #1.302 clk = ~clk;

  initial begin
    for (i = 0; i < NumControls; i = i + 1) first_bad[i] = -1;
    errors = 0;
    unknown_in_reset = 0;

    // With +no_reset the reset is never asserted, which must leave some output unknown and
    // fail the check. That run shows that the check sees X at all.
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    repeat (ResetCycles) @(posedge clk);
    if (^controls === 1'bx) unknown_in_reset = 1;

    // Release away from the clock edge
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

    // Report
    for (i = NumControls - 1; i >= 0; i = i - 1) begin
      if (first_bad[i] >= 0) begin
        $display("FAIL %0s is %b %0d cycles after the reset release", Names[i*128+:128],
                 controls[i], first_bad[i]);
      end else begin
        $display("ok %0s = %b", Names[i*128+:128], controls[i]);
      end
    end
    if (unknown_in_reset) $display("note: some control output was unknown during reset");
    if (errors == 0) $display("PASS reset check of %0s", TopName);
    else $display("FAIL reset check of %0s: %0d outputs unknown", TopName, errors);
    $finish;
  end

endmodule
