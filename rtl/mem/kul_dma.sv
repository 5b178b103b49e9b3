// AXI4 master shared by the source and reference read clients (ARID 0 and 1) and the
// reconstruction and bitstream write clients (AWID 0 and 1). The read and write sides
// run independently. Nothing is accepted and no ready is raised until the first cycle
// after reset.
module kul_dma
  import kul_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  parameter type axi_req_t = kul_pkg::axi_req_t,
  parameter type axi_rsp_t = kul_pkg::axi_rsp_t,
  parameter type dma_rd_req_t = kul_pkg::dma_rd_req_t,
  parameter type dma_rd_rsp_t = kul_pkg::dma_rd_rsp_t,
  parameter type dma_wr_req_t = kul_pkg::dma_wr_req_t,
  parameter type dma_wr_rsp_t = kul_pkg::dma_wr_rsp_t
) (
  input  logic        clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions use the reset only to disable themselves
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output axi_req_t    axi_req_o,
  input  axi_rsp_t    axi_rsp_i,
  input  dma_rd_req_t src_req_i,
  output dma_rd_rsp_t src_rsp_o,
  input  dma_rd_req_t ref_req_i,
  output dma_rd_rsp_t ref_rsp_o,
  input  dma_wr_req_t rec_req_i,
  output dma_wr_rsp_t rec_rsp_o,
  input  dma_wr_req_t bs_req_i,
  output dma_wr_rsp_t bs_rsp_o,
  output logic        error_o
);

  logic active_q;
  logic rd_error;
  logic wr_error;
  dma_rd_req_t rd_req [2];
  dma_rd_rsp_t rd_rsp [2];
  dma_wr_req_t wr_req [2];
  dma_wr_rsp_t wr_rsp [2];
  axi_ax_t ar;
  axi_ax_t aw;
  axi_w_t w;
  logic ar_valid;
  logic aw_valid;
  logic w_valid;
  logic r_ready;
  logic b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Clients by AXI ID
  assign rd_req[0] = src_req_i;
  assign rd_req[1] = ref_req_i;
  assign src_rsp_o = rd_rsp[0];
  assign ref_rsp_o = rd_rsp[1];
  assign wr_req[0] = rec_req_i;
  assign wr_req[1] = bs_req_i;
  assign rec_rsp_o = wr_rsp[0];
  assign bs_rsp_o = wr_rsp[1];

  kul_dma_rd #(
    .Cfg         (Cfg),
    .dma_rd_req_t(dma_rd_req_t),
    .dma_rd_rsp_t(dma_rd_rsp_t)
  ) u_rd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .active_i    (active_q),
    .client_req_i(rd_req),
    .client_rsp_o(rd_rsp),
    .ar_o        (ar),
    .ar_valid_o  (ar_valid),
    .ar_ready_i  (axi_rsp_i.ar_ready),
    .r_i         (axi_rsp_i.r),
    .r_valid_i   (axi_rsp_i.r_valid),
    .r_ready_o   (r_ready),
    .error_o     (rd_error)
  );

  kul_dma_wr #(
    .Cfg         (Cfg),
    .dma_wr_req_t(dma_wr_req_t),
    .dma_wr_rsp_t(dma_wr_rsp_t)
  ) u_wr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .active_i    (active_q),
    .client_req_i(wr_req),
    .client_rsp_o(wr_rsp),
    .aw_o        (aw),
    .aw_valid_o  (aw_valid),
    .aw_ready_i  (axi_rsp_i.aw_ready),
    .w_o         (w),
    .w_valid_o   (w_valid),
    .w_ready_i   (axi_rsp_i.w_ready),
    .b_i         (axi_rsp_i.b),
    .b_valid_i   (axi_rsp_i.b_valid),
    .b_ready_o   (b_ready),
    .error_o     (wr_error)
  );

  // AXI request
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready = r_ready;
    axi_req_o.aw = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w = w;
    axi_req_o.w_valid = w_valid;
    axi_req_o.b_ready = b_ready;
  end

  assign error_o = rd_error || wr_error;

  // Verible splits the $stable calls of these assertions, so they keep their own layout
  // verilog_format: off
`ifndef SYNTHESIS
  // The first clock edge is not checked. When the core reset is already low as a two-state
  // simulation starts, the flops see no reset edge and keep their power-up values until
  // that edge.
  bit clocked;

  initial begin
    clocked = 1'b0;
  end

  always @(posedge clk_i) begin
    clocked <= 1'b1;
  end

  quiet_in_reset : assert property (@(posedge clk_i)
      clocked && !active_q |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid &&
      !axi_req_o.w_valid && !axi_req_o.r_ready && !axi_req_o.b_ready)
    else $error("kul_dma: AXI activity before the block left reset");
  clients_quiet_in_reset : assert property (@(posedge clk_i)
      clocked && !active_q |-> !src_rsp_o.cmd_ready && !ref_rsp_o.cmd_ready &&
      !rec_rsp_o.cmd_ready && !bs_rsp_o.cmd_ready && !rec_rsp_o.data_ready &&
      !bs_rsp_o.data_ready)
    else $error("kul_dma: client accepted before the block left reset");
`endif
// verilog_format: on

endmodule
