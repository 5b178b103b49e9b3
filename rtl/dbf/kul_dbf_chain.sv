// Filter chains of the deblocking engine. A luma line of 20 samples passes four stages,
// and each stage filters one of the four edges that cross it. A chroma line of 10 samples
// of each component passes two filter stages and two plain delay stages, so both chains
// deliver a line four cycles after it enters. Tags travel with the lines and select the
// strengths and thresholds of each stage.
module kul_dbf_chain
  import kul_dbf_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  dbf_luma_vec_t                   luma_i,
  input  dbf_tag_t                        luma_tag_i,
  input  dbf_chroma_vec_t [1:0]           chroma_i,
  input  dbf_tag_t                        chroma_tag_i,
  input  logic            [3:0][3:0][2:0] bs_vert_i,
  input  logic            [3:0][3:0][2:0] bs_horz_i,
  input  dbf_thr_t        [2:0]           luma_thr_i,
  input  dbf_thr_t        [2:0]           chroma_thr_i,
  output dbf_luma_vec_t                   luma_o,
  output dbf_tag_t                        luma_tag_o,
  output dbf_chroma_vec_t [1:0]           chroma_o,
  output dbf_tag_t                        chroma_tag_o
);

  localparam int unsigned CtxInternal = 0;
  localparam int unsigned CtxLeft = 1;
  localparam int unsigned CtxTop = 2;

  dbf_luma_vec_t [3:0] luma_vec;
  dbf_tag_t [3:0] luma_tag;
  dbf_luma_vec_t [3:0] luma_filtered;
  dbf_luma_vec_t [3:0] luma_stage_q;
  dbf_tag_t [3:0] luma_tag_q;
  dbf_chroma_vec_t [3:0][1:0] chroma_vec;
  dbf_tag_t [3:0] chroma_tag;
  dbf_chroma_vec_t [3:0][1:0] chroma_filtered;
  dbf_chroma_vec_t [3:0][1:0] chroma_stage_q;
  dbf_tag_t [3:0] chroma_tag_q;

  function automatic logic [4:0] pick_tc0(input logic [2:0][4:0] tc0, input logic [2:0] bs);
    case (bs)
      3'd1: return tc0[0];
      3'd2: return tc0[1];
      3'd3: return tc0[2];
      default: return '0;
    endcase
  endfunction

  // Luma chain, one edge a stage
  assign luma_vec[0] = luma_i;
  assign luma_tag[0] = luma_tag_i;

  for (genvar k = 0; k < 4; k++) begin : g_luma_stage
    logic [2:0] bs;
    dbf_thr_t thr;
    logic [3:0][7:0] p_in;
    logic [3:0][7:0] q_in;
    logic [3:0][7:0] p_out;
    logic [3:0][7:0] q_out;
    dbf_luma_vec_t filtered;

    assign bs = luma_tag[k].horz ? bs_horz_i[k][luma_tag[k].index[3:2]] :
        bs_vert_i[k][luma_tag[k].index[3:2]];
    if (k == 0) begin : g_edge_ctx
      assign thr = luma_tag[k].horz ? luma_thr_i[CtxTop] : luma_thr_i[CtxLeft];
    end else begin : g_inner_ctx
      assign thr = luma_thr_i[CtxInternal];
    end

    for (genvar j = 0; j < 4; j++) begin : g_tap
      assign p_in[j] = luma_vec[k][4*k+3-j];
      assign q_in[j] = luma_vec[k][4*k+4+j];
    end

    kul_dbf_filter #(
      .Chroma(1'b0)
    ) u_filter (
      .p_i    (p_in),
      .q_i    (q_in),
      .bs_i   (bs),
      .alpha_i(thr.alpha),
      .beta_i (thr.beta),
      .tc0_i  (pick_tc0(thr.tc0, bs)),
      .p_o    (p_out),
      .q_o    (q_out)
    );

    always_comb begin
      filtered = luma_vec[k];
      for (int j = 0; j < 4; j++) begin
        filtered[4*k+3-j] = p_out[j];
        filtered[4*k+4+j] = q_out[j];
      end
    end

    assign luma_filtered[k] = filtered;
  end

  // Chroma chain, two edges then two delay stages
  assign chroma_vec[0] = chroma_i;
  assign chroma_tag[0] = chroma_tag_i;

  for (genvar k = 0; k < 4; k++) begin : g_chroma_stage
    dbf_chroma_vec_t [1:0] filtered;

    if (k < 2) begin : g_filter
      logic [2:0] bs;
      dbf_thr_t thr;

      assign bs = chroma_tag[k].horz ? bs_horz_i[2*k][chroma_tag[k].index[2:1]] :
          bs_vert_i[2*k][chroma_tag[k].index[2:1]];
      if (k == 0) begin : g_edge_ctx
        assign thr = chroma_tag[k].horz ? chroma_thr_i[CtxTop] : chroma_thr_i[CtxLeft];
      end else begin : g_inner_ctx
        assign thr = chroma_thr_i[CtxInternal];
      end

      for (genvar c = 0; c < 2; c++) begin : g_comp
        logic [3:0][7:0] p_in;
        logic [3:0][7:0] q_in;
        // The chroma filter passes p2, p3, q2 and q3 through unused
        // verilator lint_off UNUSEDSIGNAL
        logic [3:0][7:0] p_out;
        logic [3:0][7:0] q_out;
        // verilator lint_on UNUSEDSIGNAL

        assign p_in[0] = chroma_vec[k][c][4*k+1];
        assign p_in[1] = chroma_vec[k][c][4*k];
        assign p_in[3:2] = '0;
        assign q_in[0] = chroma_vec[k][c][4*k+2];
        assign q_in[1] = chroma_vec[k][c][4*k+3];
        assign q_in[3:2] = '0;

        kul_dbf_filter #(
          .Chroma(1'b1)
        ) u_filter (
          .p_i    (p_in),
          .q_i    (q_in),
          .bs_i   (bs),
          .alpha_i(thr.alpha),
          .beta_i (thr.beta),
          .tc0_i  (pick_tc0(thr.tc0, bs)),
          .p_o    (p_out),
          .q_o    (q_out)
        );

        always_comb begin
          filtered[c] = chroma_vec[k][c];
          filtered[c][4*k+1] = p_out[0];
          filtered[c][4*k] = p_out[1];
          filtered[c][4*k+2] = q_out[0];
          filtered[c][4*k+3] = q_out[1];
        end
      end
    end else begin : g_delay
      assign filtered = chroma_vec[k];
    end

    assign chroma_filtered[k] = filtered;
  end

  // Stage registers of both chains
  for (genvar k = 0; k < 4; k++) begin : g_stage
    always_ff @(posedge clk_i) begin
      luma_stage_q[k] <= luma_filtered[k];
      chroma_stage_q[k] <= chroma_filtered[k];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        luma_tag_q[k] <= '0;
        chroma_tag_q[k] <= '0;
      end else begin
        luma_tag_q[k] <= luma_tag[k];
        chroma_tag_q[k] <= chroma_tag[k];
      end
    end

    if (k < 3) begin : g_next
      assign luma_vec[k+1] = luma_stage_q[k];
      assign luma_tag[k+1] = luma_tag_q[k];
      assign chroma_vec[k+1] = chroma_stage_q[k];
      assign chroma_tag[k+1] = chroma_tag_q[k];
    end
  end

  assign luma_o = luma_stage_q[3];
  assign luma_tag_o = luma_tag_q[3];
  assign chroma_o = chroma_stage_q[3];
  assign chroma_tag_o = chroma_tag_q[3];

  // verilog_format: off
`ifndef SYNTHESIS
  chroma_index_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      chroma_tag_i.valid |-> !chroma_tag_i.index[3])
    else $error("kul_dbf_chain: chroma line index past 7");
`endif
// verilog_format: on

endmodule
