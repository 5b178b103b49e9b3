// RBSP packer and emulation prevention. Items of up to 63 bits become bytes, four a
// cycle, and every NAL unit leaves with its start code and header byte in front.
module kul_nal_pack
  import kul_pkg::*;
  import kul_cavlc_pkg::ep_byte_t;
  import kul_cavlc_pkg::ep_byte;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  logic [2:0]  in_ctl_i,
  input  logic [31:0] in_bits_i,
  input  logic [5:0]  in_len_i,
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output logic [3:0]  out_count_o,
  output logic [7:0][7:0] out_bytes_o,
  output logic [2:0]  out_ctl_o,
  output logic        idle_o
);

  // Item controls, shared with kul_nal
  localparam logic [2:0] CtlData = 3'd0;
  localparam logic [2:0] CtlNalStart = 3'd1;

  localparam int unsigned AccWidth = 96;

  logic [AccWidth-1:0] acc_q;
  logic [6:0] count_q;
  logic [1:0] zeros_q;
  logic advance;
  logic emit_word;
  logic emit_tail;
  logic take_data;
  logic take_ctl;
  logic [2:0] byte_count;
  logic [31:0] word;

  assign advance = !out_valid_o || out_ready_i;
  assign emit_word = advance && (count_q >= 7'd32);
  assign emit_tail = advance && !emit_word && in_valid_i && (in_ctl_i != CtlData) &&
      (count_q >= 7'd8);
  assign take_data = advance && in_valid_i && (in_ctl_i == CtlData) &&
      ((emit_word ? count_q - 7'd32 : count_q) < 7'd32);
  assign take_ctl = advance && in_valid_i && (in_ctl_i != CtlData) && (count_q < 7'd8);
  assign in_ready_o = take_data || take_ctl;

  always_comb begin
    if (emit_word) begin
      byte_count = 3'd4;
      word = 32'(acc_q >> (count_q - 7'd32));
    end else begin
      byte_count = 3'(count_q >> 3);
      word = 32'(acc_q << (7'd32 - {count_q[6:3], 3'd0}));
    end
  end

  // Bit accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      count_q <= '0;
    end else if (take_data) begin
      acc_q <= (acc_q << in_len_i) | AccWidth'(in_bits_i);
      count_q <= (emit_word ? count_q - 7'd32 : count_q) + 7'(in_len_i);
    end else if (emit_word) begin
      count_q <= count_q - 7'd32;
    end else if (emit_tail) begin
      count_q <= {4'd0, count_q[2:0]};
    end
  end

  // Emulation prevention over the bytes of one cycle
  logic [7:0][7:0] bytes_d;
  logic [3:0] count_d;
  logic [1:0] zeros_d;

  always_comb begin
    logic [7:0] value;
    ep_byte_t step;
    value = '0;
    step = '0;
    bytes_d = '0;
    count_d = '0;
    zeros_d = zeros_q;
    if (take_ctl && in_ctl_i == CtlNalStart) begin
      bytes_d[0] = 8'h00;
      bytes_d[1] = 8'h00;
      bytes_d[2] = 8'h00;
      bytes_d[3] = 8'h01;
      bytes_d[4] = in_bits_i[7:0];
      count_d = 4'd5;
      zeros_d = '0;
    end else if (emit_word || emit_tail) begin
      for (int i = 0; i < 4; i++) begin
        value = word[31-8*i-:8];
        step = ep_byte(zeros_d, value);
        if (3'(i) < byte_count) begin
          if (step.insert) begin
            bytes_d[count_d[2:0]] = 8'h03;
            count_d = count_d + 4'd1;
          end
          bytes_d[count_d[2:0]] = value;
          count_d = count_d + 4'd1;
          zeros_d = step.zeros;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeros_q <= '0;
      out_valid_o <= 1'b0;
      out_count_o <= '0;
      out_bytes_o <= '0;
      out_ctl_o <= CtlData;
    end else if (advance) begin
      zeros_q <= zeros_d;
      out_valid_o <= (count_d != '0) || (take_ctl && in_ctl_i != CtlNalStart);
      out_count_o <= count_d;
      out_bytes_o <= bytes_d;
      out_ctl_o <= (take_ctl && in_ctl_i != CtlNalStart) ? in_ctl_i : CtlData;
    end
  end

  assign idle_o = !out_valid_o && (count_q == '0);

`ifndef SYNTHESIS
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_bytes_o) &&
      $stable(out_count_o))
    else $error("kul_nal_pack: bytes changed under backpressure");
  aligned_at_control : assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_ctl |-> count_q == '0)
    else $error("kul_nal_pack: NAL boundary inside a byte");
`endif

endmodule
