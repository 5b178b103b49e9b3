// Slice size tracker. It counts the bytes of the current NAL unit with emulation
// prevention from the same items that kul_nal_pack gets, but a macroblock ahead of it,
// and at every macroblock check it gives the size of the unit as if the slice were
// closed there. The state at the last accepted check is kept so that a rejected
// macroblock can be rolled back.
module kul_nal_size
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  logic [ 1:0] in_kind_i,
  input  logic [31:0] in_bits_i,
  input  logic [ 5:0] in_len_i,
  input  logic [16:0] in_run_i,
  output logic        size_valid_o,
  output logic [31:0] size_o,
  input  logic        accept_i,
  input  logic        restore_i,
  output logic [ 2:0] bit_pos_o
);

  localparam logic [1:0] KindData = 2'd0;
  localparam logic [1:0] KindStart = 2'd1;
  localparam logic [1:0] KindCheck = 2'd2;
  // Parameter-set items reach 63 bits, as in the packer
  localparam int unsigned AccWidth = 96;
  localparam int unsigned TailWidth = 40;

  typedef struct packed {
    logic [7:0]  partial;
    logic [2:0]  count;
    logic [1:0]  zeros;
    logic [31:0] bytes;
  } point_t;

  logic [AccWidth-1:0] acc_q;
  logic [6:0] count_q;
  logic [1:0] zeros_q;
  logic [31:0] bytes_q;
  point_t saved_q;

  logic emit_word;
  logic emit_tail;
  logic take_data;
  logic take_start;
  logic take_check;
  logic [2:0] byte_count;
  logic [31:0] word;
  logic [6:0] count_left;

  // One check at a time, and the sequencer waits for its answer
  logic tail_valid_q;

  assign emit_word  = (count_q >= 7'd32);
  assign emit_tail  = !emit_word && in_valid_i && (in_kind_i == KindCheck) && (count_q >= 7'd8);
  assign count_left = emit_word ? count_q - 7'd32 : count_q;
  assign take_start = in_valid_i && (in_kind_i == KindStart);
  assign take_data  = in_valid_i && (in_kind_i == KindData) && (count_left < 7'd32);
  assign take_check = in_valid_i && (in_kind_i == KindCheck) && (count_q < 7'd8) && !tail_valid_q;

  always_comb begin
    case (in_kind_i)
      KindData:  in_ready_o = (count_left < 7'd32);
      KindCheck: in_ready_o = (count_q < 7'd8) && !tail_valid_q;
      default:   in_ready_o = 1'b1;
    endcase
  end

  always_comb begin
    if (emit_word) begin
      byte_count = 3'd4;
      word = 32'(acc_q >> (count_q - 7'd32));
    end else begin
      byte_count = 3'(count_q >> 3);
      word = 32'(acc_q << (7'd32 - count_q));
    end
  end

  // Emulation-prevention bytes among the bytes leaving this cycle
  logic [2:0] inserted;
  logic [1:0] zeros_next;

  always_comb begin
    ep_byte_t step;
    inserted   = '0;
    zeros_next = zeros_q;
    for (int i = 0; i < 4; i++) begin
      step = ep_byte(zeros_next, word[31-8*i-:8]);
      if (3'(i) < byte_count) begin
        inserted   = inserted + 3'(step.insert);
        zeros_next = step.zeros;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q   <= '0;
      count_q <= '0;
      zeros_q <= '0;
      bytes_q <= '0;
    end else if (restore_i) begin
      acc_q   <= AccWidth'(saved_q.partial);
      count_q <= 7'(saved_q.count);
      zeros_q <= saved_q.zeros;
      bytes_q <= saved_q.bytes;
    end else if (take_start) begin
      // The header byte follows the start code, and neither needs prevention
      acc_q   <= '0;
      count_q <= '0;
      zeros_q <= '0;
      bytes_q <= 32'd1;
    end else begin
      if (emit_word || emit_tail) begin
        zeros_q <= zeros_next;
        bytes_q <= bytes_q + 32'(byte_count) + 32'(inserted);
      end
      if (take_data) begin
        acc_q   <= (acc_q << in_len_i) | AccWidth'(in_bits_i);
        count_q <= count_left + 7'(in_len_i);
      end else if (emit_word) begin
        count_q <= count_left;
      end else if (emit_tail) begin
        count_q <= {4'd0, count_q[2:0]};
      end
    end
  end

  // Checkpoint
  point_t here;

  assign here = '{partial: acc_q[7:0], count: count_q[2:0], zeros: zeros_q, bytes: bytes_q};
  assign bit_pos_o = saved_q.count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_q <= '0;
    end else if (accept_i) begin
      saved_q <= here;
    end
  end

  // Closing bits: the partial byte, the pending mb_skip_run and rbsp_trailing_bits
  logic [TailWidth-1:0] tail_q;
  logic [2:0] tail_bytes_q;
  logic [1:0] tail_zeros_q;
  logic [31:0] tail_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_q <= '0;
      tail_bytes_q <= '0;
      tail_zeros_q <= '0;
      tail_base_q <= '0;
    end else begin
      tail_valid_q <= take_check;
      if (take_check) begin
        code_t run_code;
        logic [5:0] run_len;
        logic [5:0] length;
        logic [TailWidth-1:0] bits;
        logic [7:0] mask;
        run_code = ue_code(in_run_i);
        run_len = (in_run_i != '0) ? run_code.len : 6'd0;
        length = 6'(count_q[2:0]) + run_len + 6'd1;
        mask = (8'd1 << count_q[2:0]) - 8'd1;
        bits = TailWidth'(acc_q[7:0] & mask);
        bits = (bits << run_len) | ((in_run_i != '0) ? TailWidth'(run_code.bits) : '0);
        bits = (bits << 1) | TailWidth'(1);
        tail_q <= bits << (6'(TailWidth) - length);
        tail_bytes_q <= 3'((length + 6'd7) >> 3);
        tail_zeros_q <= zeros_q;
        tail_base_q <= bytes_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_valid_o <= 1'b0;
      size_o <= '0;
    end else begin
      size_valid_o <= tail_valid_q;
      if (tail_valid_q) begin
        ep_byte_t step;
        logic [1:0] zeros;
        logic [2:0] extra;
        zeros = tail_zeros_q;
        extra = '0;
        for (int i = 0; i < TailWidth / 8; i++) begin
          step = ep_byte(zeros, tail_q[TailWidth-1-8*i-:8]);
          if (3'(i) < tail_bytes_q) begin
            extra = extra + 3'(step.insert);
            zeros = step.zeros;
          end
        end
        size_o <= tail_base_q + 32'(tail_bytes_q) + 32'(extra);
      end
    end
  end

`ifndef SYNTHESIS
  count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) < AccWidth)
  else $error("kul_nal_size: accumulator overflow");
  no_input_during_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_valid_q |-> !(take_data || take_start))
  else $error("kul_nal_size: item taken while a check is open");
  restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_i |-> !accept_i && !take_data && !take_start)
  else $error("kul_nal_size: restore together with other work");
`endif

endmodule
