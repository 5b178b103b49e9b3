// Chroma sample filter across one edge (8.7.2.3 and 8.7.2.4), combinational
module kul_dbf_chroma_filter (
  input  logic [1:0][7:0] p_i,
  input  logic [1:0][7:0] q_i,
  input  logic [2:0]      bs_i,
  input  logic [7:0]      alpha_i,
  input  logic [4:0]      beta_i,
  input  logic [4:0]      tc0_i,
  output logic [1:0][7:0] p_o,
  output logic [1:0][7:0] q_o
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

  wide_t p0, p1;
  wide_t q0, q1;
  wide_t tc;
  wide_t raw_delta;
  wide_t delta;
  logic  filter_on;

  assign p0 = wide_t'({4'd0, p_i[0]});
  assign p1 = wide_t'({4'd0, p_i[1]});
  assign q0 = wide_t'({4'd0, q_i[0]});
  assign q1 = wide_t'({4'd0, q_i[1]});

  assign filter_on = (bs_i != '0) && (absdiff(
      p_i[0], q_i[0]
  ) < wide_t'({4'd0, alpha_i})) && (absdiff(
      p_i[1], p_i[0]
  ) < wide_t'({7'd0, beta_i})) && (absdiff(
      q_i[1], q_i[0]
  ) < wide_t'({7'd0, beta_i}));

  // Chroma tc is tc0 + 1
  assign tc = wide_t'({7'd0, tc0_i}) + wide_t'(1);
  assign raw_delta = (((q0 - p0) <<< 2) + (p1 - q1) + wide_t'(4)) >>> 3;
  assign delta = (raw_delta < -tc) ? -tc : (raw_delta > tc) ? tc : raw_delta;

  always_comb begin
    p_o = p_i;
    q_o = q_i;
    if (filter_on) begin
      if (bs_i == 3'd4) begin
        p_o[0] = low8(((p1 <<< 1) + p0 + q1 + wide_t'(2)) >>> 2);
        q_o[0] = low8(((q1 <<< 1) + q0 + p1 + wide_t'(2)) >>> 2);
      end else begin
        p_o[0] = clip1(p0 + delta);
        q_o[0] = clip1(q0 - delta);
      end
    end
  end

endmodule
