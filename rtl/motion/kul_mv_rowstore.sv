// Final bottom vectors of the row above, one entry per macroblock column
module kul_mv_rowstore
  import kul_pkg::*;
  import kul_motion_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg,
  localparam int unsigned Depth = Cfg.max_width_mbs,
  localparam int unsigned ColWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 32'd1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      final_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the type, vectors and column of a record are kept
  input  mb_rec_t                   final_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                      rd_valid_i,
  input  logic       [ColWidth-1:0] rd_col_i,
  output row_entry_t                rd_entry_o
);

  localparam int unsigned EntryWidth = $bits(row_entry_t);

  row_entry_t wr_entry;
  logic [EntryWidth-1:0] rd_data;

  assign wr_entry   = rec_entry(final_i.mb_type, final_i.mv[3:2]);
  assign rd_entry_o = row_entry_t'(rd_data);

  kul_ram_1r1w #(
    .Depth(Depth),
    .Width(EntryWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (final_valid_i),
    .waddr_i(ColWidth'(final_i.token.x)),
    .wdata_i(wr_entry),
    .re_i   (rd_valid_i),
    .raddr_i(rd_col_i),
    .rdata_o(rd_data)
  );

// verilog_format: off
`ifndef SYNTHESIS
  column_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni) final_valid_i |->
      (32'(final_i.token.x) < Depth))
    else $error("kul_mv_rowstore: final record column out of range");
`endif
// verilog_format: on

endmodule
