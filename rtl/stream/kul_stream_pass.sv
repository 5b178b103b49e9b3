// Source path of the intra-only build into kul_rec, standing in for the refine stage of
// an I picture: the 24 source beats of each macroblock with a result that holds only the
// token. Two macroblocks are buffered, as the search and refine stages would hold them,
// so kul_ipe keeps taking macroblocks while kul_rec waits for its estimate. A kept beat is
// registered, then written to a RAM whose two oldest entries wait in a prefetch queue, and
// the register bypasses the RAM whenever the queue has room, so the ports see the timing
// of a plain 48-entry FIFO.
module kul_stream_pass
  import kul_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        pic_start_i,
  input  logic        in_valid_i,
  output logic        in_ready_o,
  input  mb_token_t   in_token_i,
  input  mb_beat_t    in_beat_i,
  output logic        out_valid_o,
  input  logic        out_ready_i,
  output fme_result_t out_result_o,
  output mb_beat_t    out_beat_o
);

  localparam int unsigned InBeats = 28;
  localparam int unsigned Depth = 2 * SrcBeats;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned RamDepth = 64;
  localparam int unsigned AddrWidth = $clog2(RamDepth);

  typedef struct packed {
    mb_token_t token;
    mb_beat_t  beat;
  } entry_t;

  localparam int unsigned Width = $bits(entry_t);

  logic [4:0] count_q;
  logic keep;
  logic push;
  logic pop;
  entry_t push_entry;
  logic [FillWidth-1:0] fill_q;
  logic stage_valid_q;
  entry_t stage_q;
  logic [AddrWidth-1:0] write_address_q;
  logic [AddrWidth-1:0] read_address_q;
  logic [FillWidth-1:0] ram_count_q;
  logic read_pending_q;
  logic [1:0] prefetch_count_q;
  entry_t head_q;
  entry_t next_q;
  entry_t head_d;
  entry_t next_d;
  logic [Width-1:0] ram_rdata;
  logic ram_write_q;
  logic [AddrWidth-1:0] ram_waddr_q;
  logic [Width-1:0] ram_wdata_q;
  logic stage_pop;
  logic stage_kept;
  logic bypass;
  logic ram_read;
  logic [1:0] kept;
  logic [1:0] settled;

  // Beats 24 to 27 (the row above) are dropped here
  assign keep = (count_q < 5'(SrcBeats));
  assign in_ready_o = (fill_q != FillWidth'(Depth));
  assign push = in_valid_i && in_ready_o && keep;
  assign push_entry.token = in_token_i;
  assign push_entry.beat.data = in_beat_i.data;
  assign push_entry.beat.last = (count_q == 5'(SrcBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (pic_start_i) begin
      count_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      count_q <= in_beat_i.last ? '0 : count_q + 5'd1;
    end
  end

  // Entries held in the stage, the RAM and the prefetch queue
  assign out_valid_o = (fill_q != '0);
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (pic_start_i) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_q + FillWidth'(push) - FillWidth'(pop);
    end
  end

  // Input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (pic_start_i) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      stage_q <= push_entry;
    end
  end

  // Routing. The stage is the head while the prefetch queue is empty. Otherwise it goes
  // to the prefetch queue when the RAM holds nothing older and there is room behind the
  // landing read, and else it stays in the RAM, where it is written in any case.
  assign kept = prefetch_count_q - 2'(pop && (prefetch_count_q != '0));
  assign settled = kept + 2'(read_pending_q);
  assign stage_pop = pop && (prefetch_count_q == '0);
  assign bypass = stage_valid_q && !stage_pop && (ram_count_q == '0) && (settled < 2'd2);
  assign stage_kept = stage_valid_q && !stage_pop && !bypass;
  assign ram_read = (ram_count_q != '0) && (settled < 2'd2) && !pic_start_i;

  // Every stage entry is written, so the write port depends on flops alone. Its copy is
  // taken on the falling edge because the macros need about 50 ps of hold after their
  // clock, which a path from a rising-edge flop cannot give without a buffer on every bit.
  // The copy has no reset, since a reset arriving at the half period would miss recovery
  // there. It follows the reset stage within half a cycle, and a write during reset only
  // fills RAM words that the cleared pointers no longer cover.
  always_ff @(negedge clk_i) begin
    ram_write_q <= stage_valid_q;
    ram_waddr_q <= write_address_q;
    ram_wdata_q <= stage_q;
  end

  kul_ram_1r1w #(
    .Depth(RamDepth),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (ram_write_q),
    .waddr_i(ram_waddr_q),
    .wdata_i(ram_wdata_q),
    .re_i   (ram_read),
    .raddr_i(read_address_q),
    .rdata_o(ram_rdata)
  );

  // Prefetch fill: shift on pop, then the landing read, then the bypassed stage
  always_comb begin
    logic [1:0] slot;

    head_d = head_q;
    next_d = next_q;
    if (pop && (prefetch_count_q != '0)) begin
      head_d = next_q;
    end

    slot = kept;
    if (read_pending_q) begin
      if (slot == 2'd0) begin
        head_d = entry_t'(ram_rdata);
      end else begin
        next_d = entry_t'(ram_rdata);
      end
      slot = slot + 2'd1;
    end

    if (bypass) begin
      if (slot == 2'd0) begin
        head_d = stage_q;
      end else begin
        next_d = stage_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    next_q <= next_d;
  end

  // Pointers and occupancy. An entry taken from the stage is skipped in the RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_address_q <= '0;
      read_address_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      prefetch_count_q <= '0;
    end else if (pic_start_i) begin
      write_address_q <= '0;
      read_address_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      prefetch_count_q <= '0;
    end else begin
      if (stage_valid_q) begin
        write_address_q <= write_address_q + AddrWidth'(1);
      end
      if (ram_read || (stage_valid_q && !stage_kept)) begin
        read_address_q <= read_address_q + AddrWidth'(1);
      end
      ram_count_q <= ram_count_q + FillWidth'(stage_kept) - FillWidth'(ram_read);
      read_pending_q <= ram_read;
      prefetch_count_q <= settled + 2'(bypass);
    end
  end

  always_comb begin
    out_result_o = '0;
    out_result_o.token = (prefetch_count_q != '0) ? head_q.token : stage_q.token;
  end
  assign out_beat_o = (prefetch_count_q != '0) ? head_q.beat : stage_q.beat;

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  in_beats : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_ready_o |-> (in_beat_i.last == (count_q == 5'(InBeats - 1))))
    else $error("kul_stream_pass: input macroblock is not %0d beats", InBeats);
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !pic_start_i |=> out_valid_o && $stable(out_beat_o) &&
      $stable(out_result_o))
    else $error("kul_stream_pass: output changed under backpressure");
  entries_add_up : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fill_q) == 32'(stage_valid_q) + 32'(ram_count_q) + 32'(read_pending_q) +
      32'(prefetch_count_q))
    else $error("kul_stream_pass: entries lost between stage, RAM and prefetch");
  head_in_place : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prefetch_count_q == '0) |-> (ram_count_q == '0) && !read_pending_q)
    else $error("kul_stream_pass: head neither in the prefetch queue nor in the stage");
  prefetch_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(prefetch_count_q) + 32'(read_pending_q) <= 2)
    else $error("kul_stream_pass: prefetch queue overrun");
  pointers_agree : assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_address_q - read_address_q == ram_count_q)
    else $error("kul_stream_pass: RAM pointers and count disagree");
`endif
// verilog_format: on

endmodule
