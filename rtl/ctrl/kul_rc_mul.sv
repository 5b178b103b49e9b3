// Sequential multiplier built from one 16x16 product a cycle. The product of chunk
// pair k is registered and added into the result chunks in the next cycle, so the
// multiply and the carry add sit in separate stages.
module kul_rc_mul #(
  parameter int unsigned AChunks = 4,
  parameter int unsigned BChunks = 2,
  localparam int unsigned ChunkWidth = 16,
  localparam int unsigned AWidth = AChunks * ChunkWidth,
  localparam int unsigned BWidth = BChunks * ChunkWidth,
  localparam int unsigned ProductWidth = AWidth + BWidth
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    start_i,
  input  logic [      AWidth-1:0] a_i,
  input  logic [      BWidth-1:0] b_i,
  output logic                    done_o,
  output logic [ProductWidth-1:0] product_o
);

  localparam int unsigned Steps = AChunks * BChunks;
  localparam int unsigned ResultChunks = AChunks + BChunks;
  localparam int unsigned StepWidth = $clog2(Steps + 1);
  localparam int unsigned AIndexWidth = (AChunks > 1) ? $clog2(AChunks) : 1;
  localparam int unsigned BIndexWidth = (BChunks > 1) ? $clog2(BChunks) : 1;
  localparam int unsigned RIndexWidth = $clog2(ResultChunks);

  typedef logic [ChunkWidth-1:0] chunk_t;
  typedef logic [2*ChunkWidth-1:0] partial_t;
  typedef logic [2*ChunkWidth:0] sum_t;
  typedef chunk_t [AChunks-1:0] a_chunks_t;
  typedef chunk_t [BChunks-1:0] b_chunks_t;
  typedef logic [ProductWidth-1:0] product_t;

  a_chunks_t a_q;
  b_chunks_t b_q;
  chunk_t [ResultChunks-1:0] result_q;

  // Product stage
  logic [StepWidth-1:0] step_q;
  logic [AIndexWidth-1:0] a_index_q;
  logic [BIndexWidth-1:0] b_index_q;

  partial_t partial_q;
  logic partial_valid_q;
  logic partial_row_end_q;
  logic [RIndexWidth-1:0] partial_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      b_q <= '0;
      step_q <= '0;
      a_index_q <= '0;
      b_index_q <= '0;
      partial_q <= '0;
      partial_valid_q <= 1'b0;
      partial_row_end_q <= 1'b0;
      partial_pos_q <= '0;
    end else begin
      partial_valid_q <= 1'b0;
      if (start_i) begin
        a_q <= a_chunks_t'(a_i);
        b_q <= b_chunks_t'(b_i);
        step_q <= StepWidth'(Steps);
        a_index_q <= '0;
        b_index_q <= '0;
      end else if (step_q != '0) begin
        partial_q <= a_q[a_index_q] * b_q[b_index_q];
        partial_valid_q <= 1'b1;
        partial_row_end_q <= (32'(a_index_q) == AChunks - 1);
        partial_pos_q <= RIndexWidth'(a_index_q) + RIndexWidth'(b_index_q);
        step_q <= step_q - 1'b1;
        if (32'(a_index_q) == AChunks - 1) begin
          a_index_q <= '0;
          b_index_q <= b_index_q + 1'b1;
        end else begin
          a_index_q <= a_index_q + 1'b1;
        end
      end
    end
  end

  // Accumulate stage
  sum_t sum;
  logic [ChunkWidth:0] carry_q;
  logic done_q;
  assign sum = sum_t'(carry_q) + sum_t'(partial_q) + sum_t'(result_q[partial_pos_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      carry_q  <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        result_q <= '0;
        carry_q  <= '0;
      end else if (partial_valid_q) begin
        result_q[partial_pos_q] <= sum[ChunkWidth-1:0];
        if (partial_row_end_q) begin
          result_q[partial_pos_q+1'b1] <= sum[2*ChunkWidth-1:ChunkWidth];
          carry_q <= '0;
        end else begin
          carry_q <= sum[2*ChunkWidth:ChunkWidth];
        end
        done_q <= (step_q == '0);
      end
    end
  end

  assign done_o = done_q;
  assign product_o = product_t'(result_q);

`ifndef SYNTHESIS
  row_end_carry_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      partial_valid_q && partial_row_end_q |-> !sum[2*ChunkWidth])
  else $error("kul_rc_mul: carry out of a row does not fit one chunk");
  done_after_last_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !partial_valid_q)
  else $error("kul_rc_mul: done before the last partial product");
`endif

endmodule
