// Reset value of the read tags of kul_fme_region: a copy of ret_frac_x_q that resets to
// all ones (mutant M56) shifts as the register does, and the two agree whenever a chroma
// read returns, the only time kul_fme_chroma takes the fraction.
module kul_fme_region_frac_props
  import kul_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      rd_valid_i,
    input logic                      rd_chroma_i,
    input logic                      rd_skip_i,
    input logic                      rd_buf_i,
    input logic [          5:0]      rd_row_i,
    input logic [          4:0]      rd_offset_i,
    input mv_t                       rd_mv_i,
    input logic                      data_valid_i,
    input logic [WinPixels-1:0][7:0] data_i
);

  localparam int unsigned Ret = WinRdLatency - 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic busy;
  logic chroma_valid;
  logic chroma_skip;
  logic [5:0] chroma_row;
  logic [3:0] chroma_offset;
  logic [2:0] chroma_frac_x;
  logic [2:0] chroma_frac_y;
  logic [1:0][21:0][21:0][7:0] region;
  /* verilator lint_on UNUSEDSIGNAL */

  kul_fme_region u_region (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_valid_i     (rd_valid_i),
      .rd_chroma_i    (rd_chroma_i),
      .rd_skip_i      (rd_skip_i),
      .rd_buf_i       (rd_buf_i),
      .rd_row_i       (rd_row_i),
      .rd_offset_i    (rd_offset_i),
      .rd_mv_i        (rd_mv_i),
      .data_valid_i   (data_valid_i),
      .data_i         (data_i),
      .busy_o         (busy),
      .chroma_valid_o (chroma_valid),
      .chroma_skip_o  (chroma_skip),
      .chroma_row_o   (chroma_row),
      .chroma_offset_o(chroma_offset),
      .chroma_frac_x_o(chroma_frac_x),
      .chroma_frac_y_o(chroma_frac_y),
      .region_o       (region)
  );

  // Reset first
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // The mutant's register
  logic [WinRdLatency-1:0][2:0] mutant_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mutant_frac_q <= '1;
    end else begin
      mutant_frac_q[0] <= unsigned'(rd_mv_i.x[2:0]);
      for (int unsigned i = 1; i < WinRdLatency; i++) begin
        mutant_frac_q[i] <= mutant_frac_q[i-1];
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q && chroma_valid) begin
      frac_agrees : assert (mutant_frac_q[Ret] == chroma_frac_x);
    end
  end

endmodule
