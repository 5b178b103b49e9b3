// Yosys map for the elaboration check: wide $mux and $bwmux cells cut into 64-bit slices

(* techmap_celltype = "$mux" *)
module elab_split_mux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar base;
  for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
    localparam PART = WIDTH - base < SLICE ? WIDTH - base : SLICE;
    \$mux #(
        .WIDTH(PART)
    ) u_slice (
        .A(A[base+:PART]),
        .B(B[base+:PART]),
        .S(S),
        .Y(Y[base+:PART])
    );
  end
endmodule

(* techmap_celltype = "$bwmux" *)
module elab_split_bwmux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar base;
  for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
    localparam PART = WIDTH - base < SLICE ? WIDTH - base : SLICE;
    \$bwmux #(
        .WIDTH(PART)
    ) u_slice (
        .A(A[base+:PART]),
        .B(B[base+:PART]),
        .S(S[base+:PART]),
        .Y(Y[base+:PART])
    );
  end
endmodule
