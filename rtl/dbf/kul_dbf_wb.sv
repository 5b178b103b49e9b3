// Write-back queue of the deblocking filter. Finished beats wait in a ring RAM with their
// DMA commands in a FIFO, and each command is sent and then followed by its beats.
module kul_dbf_wb
  import kul_pkg::*;
#(
  parameter type dma_wr_req_t = kul_pkg::dma_wr_req_t,
  parameter type dma_wr_rsp_t = kul_pkg::dma_wr_rsp_t,
  parameter int unsigned RingBeats = 128,
  parameter int unsigned CmdDepth = 8,
  parameter int unsigned ReserveBeats = 52,
  parameter int unsigned ReserveCmds = 6,
  parameter int unsigned MaxOutstanding = 255
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        cmd_valid_i,
  input  dma_cmd_t    cmd_i,
  input  logic        beat_valid_i,
  input  beat_t       beat_i,
  output logic        space_o,
  output logic        idle_o,
  output dma_wr_req_t dma_req_o,
  // Error responses are reported by kul_dma itself, so resp_err is not used here
  // verilator lint_off UNUSEDSIGNAL
  input  dma_wr_rsp_t dma_rsp_i
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned PtrWidth = $clog2(RingBeats);
  localparam int unsigned CountWidth = PtrWidth + 1;
  localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned OutstandingWidth = $clog2(MaxOutstanding + 1);

  typedef enum logic {
    StCmd,
    StData
  } state_e;

  typedef struct packed {
    beat_t data;
    logic  last;
  } out_beat_t;

  state_e state_q;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [8:0] read_left_q;
  logic read_pending_q;
  logic read_last_q;
  logic [OutstandingWidth-1:0] outstanding_q;

  logic cmd_in_ready;
  logic out_in_ready;
  logic cmd_out_valid;
  logic cmd_out_ready;
  dma_cmd_t cmd_out;
  logic [CmdCountWidth-1:0] cmd_count;
  logic cmd_handshake;
  logic ring_read;
  beat_t ring_data;
  logic out_push;
  out_beat_t out_in;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;
  logic [OutCountWidth-1:0] out_count;
  logic beat_handshake;
  logic resp_handshake;

  // Command FIFO
  kul_fifo #(
    .data_t(dma_cmd_t),
    .Depth (CmdDepth)
  ) u_cmd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (cmd_valid_i),
    .in_ready_o (cmd_in_ready),
    .in_data_i  (cmd_i),
    .out_valid_o(cmd_out_valid),
    .out_ready_i(cmd_out_ready),
    .out_data_o (cmd_out),
    .count_o    (cmd_count)
  );

  // Beat ring
  kul_ram_1r1w #(
    .Depth(RingBeats),
    .Width(AxiDataWidth)
  ) u_ring (
    .clk_i  (clk_i),
    .we_i   (beat_valid_i),
    .waddr_i(wr_ptr_q),
    .wdata_i(beat_i),
    .re_i   (ring_read),
    .raddr_i(rd_ptr_q),
    .rdata_o(ring_data)
  );

  assign space_o = (count_q <= CountWidth'(RingBeats - ReserveBeats)) &&
      (cmd_count <= CmdCountWidth'(CmdDepth - ReserveCmds));

  // Command issue
  assign cmd_handshake = (state_q == StCmd) && cmd_out_valid && dma_rsp_i.cmd_ready;
  assign cmd_out_ready = cmd_handshake;

  // Ring reads run ahead of the DMA into a small FIFO, which covers the RAM latency
  assign ring_read = (state_q == StData) && (read_left_q != '0) && (count_q != '0) &&
      ((32'(out_count) + 32'(read_pending_q)) < OutDepth);
  assign out_push = read_pending_q;
  assign out_in.data = ring_data;
  assign out_in.last = read_last_q;

  kul_fifo #(
    .data_t(out_beat_t),
    .Depth (OutDepth)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (out_push),
    .in_ready_o (out_in_ready),
    .in_data_i  (out_in),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_data_o (out_beat),
    .count_o    (out_count)
  );

  assign out_ready = dma_rsp_i.data_ready;
  assign beat_handshake = out_valid && dma_rsp_i.data_ready;
  assign resp_handshake = dma_rsp_i.resp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StCmd;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      read_left_q <= '0;
      read_pending_q <= 1'b0;
      read_last_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (beat_valid_i) begin
        wr_ptr_q <= wr_ptr_q + PtrWidth'(1);
      end
      if (ring_read) begin
        rd_ptr_q <= rd_ptr_q + PtrWidth'(1);
        read_left_q <= read_left_q - 9'd1;
      end
      count_q <= count_q + CountWidth'(beat_valid_i) - CountWidth'(ring_read);
      read_pending_q <= ring_read;
      read_last_q <= ring_read && (read_left_q == 9'd1);

      case (state_q)
        StCmd: begin
          if (cmd_handshake) begin
            state_q <= StData;
            read_left_q <= {1'b0, cmd_out.len} + 9'd1;
          end
        end
        StData: begin
          if (beat_handshake && out_beat.last) begin
            state_q <= StCmd;
          end
        end
      endcase

      outstanding_q <= outstanding_q + OutstandingWidth'(cmd_handshake) -
          OutstandingWidth'(resp_handshake);
    end
  end

  always_comb begin
    dma_req_o = '0;
    dma_req_o.cmd_valid = (state_q == StCmd) && cmd_out_valid;
    dma_req_o.cmd = cmd_out;
    dma_req_o.data_valid = out_valid;
    dma_req_o.data = out_beat.data;
    dma_req_o.strb = '1;
    dma_req_o.data_last = out_beat.last;
    dma_req_o.resp_ready = 1'b1;
  end

  assign idle_o = (state_q == StCmd) && !cmd_out_valid && (count_q == '0) && (outstanding_q == '0);

  // verilog_format: off
`ifndef SYNTHESIS
  cmd_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_req_o.cmd_valid && !dma_rsp_i.cmd_ready |=>
      dma_req_o.cmd_valid && $stable(dma_req_o.cmd))
    else $error("kul_dbf_wb: command changed under backpressure");
  data_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_req_o.data_valid && !dma_rsp_i.data_ready |=>
      dma_req_o.data_valid && $stable(dma_req_o.data) && $stable(dma_req_o.data_last))
    else $error("kul_dbf_wb: beat changed under backpressure");
  no_ring_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i |-> (32'(count_q) < RingBeats))
    else $error("kul_dbf_wb: ring overflow");
  no_cmd_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> cmd_in_ready)
    else $error("kul_dbf_wb: command FIFO overflow");
  no_out_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_push |-> out_in_ready)
    else $error("kul_dbf_wb: beat FIFO overflow");
  no_stray_response : assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_handshake |-> (outstanding_q != '0) || cmd_handshake)
    else $error("kul_dbf_wb: response without a command");
`endif
// verilog_format: on

endmodule
