// Synchronous FIFO with valid/ready on both sides. A FIFO of up to MaxFlopBits keeps its
// entries in flops. A larger one keeps them in kul_ram_1r1w behind a two-entry prefetch
// queue that always holds the oldest entries, so the head is a flop and shows up the cycle
// after its push, exactly as in the flop version. Both take a push and a pop every cycle.
module kul_fifo #(
  parameter type data_t = logic [31:0],
  parameter int unsigned Depth = 2,
  parameter int unsigned MaxFlopBits = 4096,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  clear_i,
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  data_t                 in_data_i,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output data_t                 out_data_o,
  output logic [CountWidth-1:0] count_o
);

  // Synthesis refuses flop arrays over 4096 bits. Two entries or fewer stay in flops
  // because the prefetch queue alone is that big.
  localparam int unsigned PrefetchDepth = 2;
  localparam bit UseRam = (Depth > PrefetchDepth) && (Depth * $bits(data_t) > MaxFlopBits);

  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountWidth'(Depth));
  assign out_valid_o = (count_q != '0);
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  if (!UseRam) begin : g_flop
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

    data_t mem_q [Depth];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;

    assign out_data_o = mem_q[rd_ptr_q];

    function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
      return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrWidth'(1);
    endfunction

    // Pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (clear_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    // Storage
    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end
  end else begin : g_ram
    // The prefetch queue and the read in flight always hold the two oldest entries, so
    // the RAM never needs more than Depth - 2
    localparam int unsigned RamDepth = Depth - PrefetchDepth;
    localparam int unsigned Width = $bits(data_t);
    localparam int unsigned RamAddrWidth = (RamDepth > 1) ? $clog2(RamDepth) : 1;
    localparam int unsigned RamCountWidth = $clog2(RamDepth + 1);

    logic [RamAddrWidth-1:0] ram_wr_ptr_q;
    logic [RamAddrWidth-1:0] ram_rd_ptr_q;
    logic [RamCountWidth-1:0] ram_count_q;
    logic read_pending_q;
    logic [1:0] prefetch_count_q;
    data_t head_q;
    data_t next_q;
    data_t head_d;
    data_t next_d;
    logic [Width-1:0] ram_rdata;
    logic [1:0] kept;
    logic [1:0] settled;
    logic bypass;
    logic ram_write;
    logic ram_read;

    assign out_data_o = head_q;

    function automatic logic [RamAddrWidth-1:0] next_ptr(input logic [RamAddrWidth-1:0] ptr);
      return (32'(ptr) == RamDepth - 1) ? '0 : ptr + RamAddrWidth'(1);
    endfunction

    // Routing. settled counts the prefetch entries after this cycle's pop and the
    // landing read. A push goes straight to the prefetch queue when the RAM is empty and
    // there is room behind the landing read, otherwise into the RAM.
    assign kept = prefetch_count_q - 2'(pop);
    assign settled = kept + 2'(read_pending_q);
    assign bypass = push && (ram_count_q == '0) && (settled < 2'd2);
    assign ram_write = push && !bypass && !clear_i;
    assign ram_read = (ram_count_q != '0) && (settled < 2'd2) && !clear_i;

    kul_ram_1r1w #(
      .Depth(RamDepth),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(ram_wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(ram_rd_ptr_q),
      .rdata_o(ram_rdata)
    );

    // Prefetch fill: shift on pop, then the landing read, then the bypassed push
    always_comb begin
      logic [1:0] slot;

      head_d = head_q;
      next_d = next_q;
      if (pop) begin
        head_d = next_q;
      end

      slot = kept;
      if (read_pending_q) begin
        if (slot == 2'd0) begin
          head_d = data_t'(ram_rdata);
        end else begin
          next_d = data_t'(ram_rdata);
        end
        slot = slot + 2'd1;
      end

      if (bypass) begin
        if (slot == 2'd0) begin
          head_d = in_data_i;
        end else begin
          next_d = in_data_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      head_q <= head_d;
      next_q <= next_d;
    end

    // Pointers and occupancy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_wr_ptr_q <= '0;
        ram_rd_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
        prefetch_count_q <= '0;
      end else if (clear_i) begin
        ram_wr_ptr_q <= '0;
        ram_rd_ptr_q <= '0;
        ram_count_q <= '0;
        read_pending_q <= 1'b0;
        prefetch_count_q <= '0;
      end else begin
        if (ram_write) begin
          ram_wr_ptr_q <= next_ptr(ram_wr_ptr_q);
        end
        if (ram_read) begin
          ram_rd_ptr_q <= next_ptr(ram_rd_ptr_q);
        end
        ram_count_q <= RamCountWidth'(32'(ram_count_q) + 32'(ram_write) - 32'(ram_read));
        read_pending_q <= ram_read;
        prefetch_count_q <= settled + 2'(bypass);
      end
    end

    // Verible splits labelled assertions, so they keep their own layout
    // verilog_format: off
`ifndef SYNTHESIS
    entries_add_up : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (32'(count_q) == 32'(prefetch_count_q) + 32'(read_pending_q) + 32'(ram_count_q)))
      else $error("kul_fifo: entries lost between prefetch and RAM");
    head_present : assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((count_q != '0) == (prefetch_count_q != '0)))
      else $error("kul_fifo: head not in the prefetch queue");
    prefetch_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (32'(prefetch_count_q) + 32'(read_pending_q) <= PrefetchDepth))
      else $error("kul_fifo: prefetch queue overrun");
    no_read_of_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(ram_write && ram_read && (ram_wr_ptr_q == ram_rd_ptr_q)))
      else $error("kul_fifo: RAM read of the address being written");
`endif
    // verilog_format: on
  end

  // verilog_format: off
`ifndef SYNTHESIS
  no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(count_q) <= Depth))
    else $error("kul_fifo: count above depth");
  out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
    else $error("kul_fifo: head changed under backpressure");
`endif
  // verilog_format: on

endmodule
