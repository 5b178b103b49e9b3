// Item queue in front of the packer that holds each macroblock's items until its size
// check accepts them. Only accepted items are read out, so a rollback to the last
// accepted item never touches what the packer has already taken.
module kul_nal_hold #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 41
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [Width-1:0] in_data_i,
  input  logic             in_keep_i,
  input  logic             accept_i,
  input  logic             rollback_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [Width-1:0] out_data_o,
  output logic             empty_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned OutDepth = 4;

  typedef logic [AddrWidth:0] ptr_t;

  ptr_t write_q;
  ptr_t kept_q;
  ptr_t read_q;
  logic pending_q;
  logic write;
  logic read;
  logic [Width-1:0] read_data;
  logic [$clog2(OutDepth+1)-1:0] out_count;

  assign in_ready_o = ((write_q - read_q) != ptr_t'(Depth));
  assign write = in_valid_i && in_ready_o;

  // Reads stay below the last accepted item and keep the output queue from overflowing
  assign read = (read_q != kept_q) && (32'(out_count) + 32'(pending_q) < OutDepth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      kept_q <= '0;
      read_q <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= read;
      if (read) read_q <= read_q + 1'b1;
      if (rollback_i) begin
        write_q <= kept_q;
      end else if (write) begin
        write_q <= write_q + 1'b1;
        if (in_keep_i || accept_i) kept_q <= write_q + 1'b1;
      end else if (accept_i) begin
        kept_q <= write_q;
      end
    end
  end

  kul_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (write && !rollback_i),
    .waddr_i(write_q[AddrWidth-1:0]),
    .wdata_i(in_data_i),
    .re_i   (read),
    .raddr_i(read_q[AddrWidth-1:0]),
    .rdata_o(read_data)
  );

  kul_fifo #(
    .data_t(logic [Width-1:0]),
    .Depth (OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (pending_q),
    .in_ready_o (),
    .in_data_i  (read_data),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (out_count)
  );

  assign empty_o = (write_q == read_q) && !pending_q && !out_valid_o;

`ifndef SYNTHESIS
  rollback_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rollback_i |-> !in_valid_i && !accept_i)
  else $error("kul_nal_hold: rollback together with a write or an accept");
  kept_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kept_q - read_q) <= (write_q - read_q))
  else $error("kul_nal_hold: accepted pointer outside the queue");
  out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> 32'(out_count) < OutDepth)
  else $error("kul_nal_hold: output queue overflow");
`endif

endmodule
