// Restoring shift-subtract divider, one quotient bit a cycle
module kul_rc_div #(
  parameter int unsigned DividendWidth = 48,
  parameter int unsigned DivisorWidth  = 32
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     start_i,
  input  logic [DividendWidth-1:0] dividend_i,
  input  logic [ DivisorWidth-1:0] divisor_i,
  output logic                     done_o,
  output logic [DividendWidth-1:0] quotient_o,
  output logic [ DivisorWidth-1:0] remainder_o
);
  localparam int unsigned CountWidth = $clog2(DividendWidth + 1);
  localparam logic [CountWidth-1:0] LastStep = 1;

  logic [DividendWidth-1:0] quotient_q;
  logic [DivisorWidth-1:0] remainder_q;
  logic [DivisorWidth-1:0] divisor_q;
  logic [CountWidth-1:0] count_q;
  logic busy_q;
  logic done_q;

  // One step
  logic [DivisorWidth:0] shifted;
  logic [DivisorWidth-1:0] difference;
  logic fits;

  assign shifted = {remainder_q, quotient_q[DividendWidth-1]};
  assign difference = shifted[DivisorWidth-1:0] - divisor_q;
  assign fits = (shifted >= {1'b0, divisor_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quotient_q <= '0;
      remainder_q <= '0;
      divisor_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        quotient_q <= dividend_i;
        remainder_q <= '0;
        divisor_q <= divisor_i;
        count_q <= CountWidth'(DividendWidth);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        quotient_q <= {quotient_q[DividendWidth-2:0], fits};
        remainder_q <= fits ? difference : shifted[DivisorWidth-1:0];
        count_q <= count_q - 1'b1;
        if (count_q == LastStep) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

`ifndef SYNTHESIS
  remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && (divisor_q != '0) |-> remainder_q < divisor_q)
  else $error("kul_rc_div: partial remainder not below the divisor");
  done_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !busy_q && $past(busy_q))
  else $error("kul_rc_div: done without a division");
`endif

endmodule
