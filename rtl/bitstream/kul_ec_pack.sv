// Packs chunks of up to 72 bits into 32-bit fields. A marker first flushes the bits
// held, then leaves as a field of its own, so no field spans a macroblock boundary. A
// picture start clears what a stopped picture left behind.
module kul_ec_pack
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       clear_i,
  input  logic       in_valid_i,
  output logic       in_ready_o,
  input  chunk_t     in_i,
  output logic       out_valid_o,
  input  logic       out_ready_i,
  output bit_field_t out_o
);

  localparam int unsigned AccWidth = 104;
  localparam int unsigned CountWidth = 7;

  logic [AccWidth-1:0] acc_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_left;
  logic out_free;
  logic emit_full;
  logic emit_partial;
  logic emit_marker;
  logic take_data;
  logic [31:0] window;

  assign out_free = !out_valid_o || out_ready_i;
  assign emit_full = out_free && (count_q >= CountWidth'(32));
  assign emit_partial = out_free && in_valid_i && in_i.marker && (count_q != '0) &&
      (count_q < CountWidth'(32));
  assign emit_marker = out_free && in_valid_i && in_i.marker && (count_q == '0);
  assign count_left = emit_full ? count_q - CountWidth'(32) : count_q;
  assign take_data = in_valid_i && !in_i.marker && (count_left < CountWidth'(32));
  assign in_ready_o = take_data || emit_marker;
  assign window = 32'(acc_q >> (emit_full ? count_q - CountWidth'(32) : '0));

  // Accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      if (take_data) begin
        acc_q <= (acc_q << in_i.len) | AccWidth'(in_i.bits);
        count_q <= count_left + in_i.len;
      end else if (emit_full) begin
        count_q <= count_left;
      end else if (emit_partial) begin
        count_q <= '0;
      end
    end
  end

  // Field register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o <= '0;
    end else if (clear_i) begin
      out_valid_o <= 1'b0;
    end else if (out_free) begin
      out_valid_o <= emit_full || emit_partial || emit_marker;
      if (emit_full) begin
        out_o <= '{kind: FieldData, bits: window, len: 6'd32};
      end else if (emit_partial) begin
        out_o <= '{kind: FieldData,
                   bits: acc_q[31:0] & ((32'd1 << count_q[4:0]) - 32'd1),
                   len: 6'(count_q)};
      end else if (emit_marker) begin
        out_o <= '{kind: in_i.kind, bits: in_i.marker_bits, len: 6'd0};
      end
    end
  end

`ifndef SYNTHESIS
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !clear_i |=> out_valid_o && $stable(out_o))
    else $error("kul_ec_pack: field changed under backpressure");
  count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) <= AccWidth - 1)
    else $error("kul_ec_pack: accumulator overflow");
  chunk_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_i.marker |-> 32'(in_i.len) <= ChunkWidth)
    else $error("kul_ec_pack: chunk longer than 72 bits");
`endif

endmodule
