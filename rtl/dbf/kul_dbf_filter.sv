// Sample filter across one edge (8.7.2.3 and 8.7.2.4), combinational. The chroma filter
// is the luma filter with both side activity tests false and tc set to tc0 + 1, so with
// Chroma set only p0, p1, q0 and q1 are read and only p0 and q0 change.
module kul_dbf_filter #(
  parameter bit Chroma = 1'b0
) (
  input  logic [3:0][7:0] p_i,
  input  logic [3:0][7:0] q_i,
  input  logic [2:0]      bs_i,
  input  logic [7:0]      alpha_i,
  input  logic [4:0]      beta_i,
  input  logic [4:0]      tc0_i,
  output logic [3:0][7:0] p_o,
  output logic [3:0][7:0] q_o
);

  typedef logic signed [11:0] wide_t;

  function automatic wide_t absdiff(input logic [7:0] a, input logic [7:0] b);
    wide_t d;
    d = wide_t'({4'd0, a}) - wide_t'({4'd0, b});
    return (d < wide_t'(0)) ? -d : d;
  endfunction

  function automatic logic [7:0] clip1(input wide_t v);
    return (v < wide_t'(0)) ? 8'd0 : (v > wide_t'(255)) ? 8'd255 : v[7:0];
  endfunction

  // Callers pass values already known to lie in 0..255
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [7:0] low8(input wide_t v);
    return v[7:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic wide_t clip3(input wide_t lo, input wide_t hi, input wide_t v);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  wide_t p0, p1, p2, p3;
  wide_t q0, q1, q2, q3;
  wide_t alpha;
  wide_t beta;
  wide_t tc0;
  logic  filter_on;
  logic  ap_small;
  logic  aq_small;
  logic  gap_small;
  wide_t tc;
  wide_t delta;
  wide_t p1_delta;
  wide_t q1_delta;

  assign p0 = wide_t'({4'd0, p_i[0]});
  assign p1 = wide_t'({4'd0, p_i[1]});
  assign p2 = wide_t'({4'd0, p_i[2]});
  assign p3 = wide_t'({4'd0, p_i[3]});
  assign q0 = wide_t'({4'd0, q_i[0]});
  assign q1 = wide_t'({4'd0, q_i[1]});
  assign q2 = wide_t'({4'd0, q_i[2]});
  assign q3 = wide_t'({4'd0, q_i[3]});
  assign alpha = wide_t'({4'd0, alpha_i});
  assign beta = wide_t'({7'd0, beta_i});
  assign tc0 = wide_t'({7'd0, tc0_i});

  // Edge decision
  assign filter_on = (bs_i != '0) && (absdiff(
      p_i[0], q_i[0]
  ) < alpha) && (absdiff(
      p_i[1], p_i[0]
  ) < beta) && (absdiff(
      q_i[1], q_i[0]
  ) < beta);
  assign ap_small = !Chroma && (absdiff(p_i[2], p_i[0]) < beta);
  assign aq_small = !Chroma && (absdiff(q_i[2], q_i[0]) < beta);
  assign gap_small = absdiff(p_i[0], q_i[0]) < ((alpha >>> 2) + wide_t'(2));

  // Normal filter terms
  assign tc = Chroma ? tc0 + wide_t'(1) : tc0 + wide_t'(ap_small) + wide_t'(aq_small);
  assign delta = clip3(-tc, tc, (((q0 - p0) <<< 2) + (p1 - q1) + wide_t'(4)) >>> 3);
  assign p1_delta = clip3(-tc0, tc0, (p2 + ((p0 + q0 + wide_t'(1)) >>> 1) - (p1 <<< 1)) >>> 1);
  assign q1_delta = clip3(-tc0, tc0, (q2 + ((p0 + q0 + wide_t'(1)) >>> 1) - (q1 <<< 1)) >>> 1);

  always_comb begin
    p_o = p_i;
    q_o = q_i;
    if (filter_on) begin
      if (bs_i == 3'd4) begin
        if (ap_small && gap_small) begin
          p_o[0] = low8((p2 + (p1 <<< 1) + (p0 <<< 1) + (q0 <<< 1) + q1 + wide_t'(4)) >>> 3);
          p_o[1] = low8((p2 + p1 + p0 + q0 + wide_t'(2)) >>> 2);
          p_o[2] = low8(((p3 <<< 1) + p2 + (p2 <<< 1) + p1 + p0 + q0 + wide_t'(4)) >>> 3);
        end else begin
          p_o[0] = low8(((p1 <<< 1) + p0 + q1 + wide_t'(2)) >>> 2);
        end
        if (aq_small && gap_small) begin
          q_o[0] = low8((p1 + (p0 <<< 1) + (q0 <<< 1) + (q1 <<< 1) + q2 + wide_t'(4)) >>> 3);
          q_o[1] = low8((p0 + q0 + q1 + q2 + wide_t'(2)) >>> 2);
          q_o[2] = low8(((q3 <<< 1) + q2 + (q2 <<< 1) + q1 + q0 + p0 + wide_t'(4)) >>> 3);
        end else begin
          q_o[0] = low8(((q1 <<< 1) + q0 + p1 + wide_t'(2)) >>> 2);
        end
      end else begin
        p_o[0] = clip1(p0 + delta);
        q_o[0] = clip1(q0 - delta);
        if (ap_small) begin
          p_o[1] = low8(p1 + p1_delta);
        end
        if (aq_small) begin
          q_o[1] = low8(q1 + q1_delta);
        end
      end
    end
  end

endmodule
