// Front of the macroblock coder. It keeps the total_coeff counts of the left macroblock and
// of the row above, gives each coefficient block its nC from the available neighbours, and
// scans it into levels, trailing ones and runs for the code engine. A record is taken only
// when the sequencer has room for it, so both see the macroblocks in the same order.
module kul_ec_front
  import kul_pkg::*;
  import kul_cavlc_pkg::*;
#(
  parameter cfg_t Cfg = EncCfg
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  pic_t      pic_i,
  input  logic      rec_valid_i,
  output logic      rec_ready_o,
  input  mb_rec_t   rec_i,
  input  logic      syntax_ready_i,
  input  logic      blk_valid_i,
  output logic      blk_ready_o,
  input  coef_blk_t blk_i,
  output logic      out_valid_o,
  input  logic      out_ready_i,
  output scan_blk_t out_o
);

  localparam int unsigned ColumnWidth = $clog2(Cfg.max_width_mbs);
  localparam int unsigned TcWidth = 5;
  localparam int unsigned RowStoreWidth = 8 * TcWidth;

  typedef enum logic [1:0] {
    FrontIdle,
    FrontLoad,
    FrontBlocks,
    FrontFinish
  } front_e;

  function automatic logic has_blocks(input mb_type_e mb_type, input logic [5:0] cbp);
    return (mb_type == MbIPcm) || (mb_type == MbI16x16) || (mb_type != MbPSkip && cbp != '0);
  endfunction

  // Neighbour counts and nC

  front_e front_q;
  logic [ColumnWidth-1:0] front_x_q;
  logic front_left_q;
  logic front_up_q;
  logic [15:0][TcWidth-1:0] luma_tc_q;
  logic [1:0][3:0][TcWidth-1:0] chroma_tc_q;
  logic [3:0][TcWidth-1:0] left_luma_q;
  logic [1:0][1:0][TcWidth-1:0] left_chroma_q;
  logic [3:0][TcWidth-1:0] up_luma_q;
  logic [1:0][1:0][TcWidth-1:0] up_chroma_q;
  logic [RowStoreWidth-1:0] row_rdata;
  logic [RowStoreWidth-1:0] row_wdata;
  logic row_write;
  logic rec_take;
  logic blk_take;
  logic front_has_blocks_q;

  logic s1_valid_q;
  logic s1_ready;
  coef_blk_t s1_blk_q;
  logic signed [5:0] s1_nc_q;
  logic [4:0] s1_max_q;

  assign rec_ready_o = (front_q == FrontIdle) && syntax_ready_i;
  assign rec_take = rec_valid_i && rec_ready_o;
  assign blk_ready_o = (front_q == FrontBlocks) && (!s1_valid_q || s1_ready);
  assign blk_take = blk_valid_i && blk_ready_o;
  assign row_write = (front_q == FrontFinish);

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      row_wdata[i*TcWidth+:TcWidth] = luma_tc_q[12+i];
    end
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 2; i++) begin
        row_wdata[(4+2*c+i)*TcWidth+:TcWidth] = chroma_tc_q[c][2+i];
      end
    end
  end

  kul_ram_1r1w #(
    .Depth(Cfg.max_width_mbs),
    .Width(RowStoreWidth)
  ) u_row_store (
    .clk_i  (clk_i),
    .we_i   (row_write),
    .waddr_i(front_x_q),
    .wdata_i(row_wdata),
    .re_i   (rec_take),
    .raddr_i(ColumnWidth'(rec_i.token.x)),
    .rdata_o(row_rdata)
  );

  // Block position and its nC
  logic [1:0] blk_x;
  logic [1:0] blk_y;
  logic blk_chroma;
  logic blk_comp;
  logic [TcWidth-1:0] count_a;
  logic [TcWidth-1:0] count_b;
  logic avail_a;
  logic avail_b;
  logic signed [5:0] blk_nc;
  logic [4:0] blk_max;
  logic [4:0] blk_total;

  always_comb begin
    blk_chroma = (blk_i.kind == BlkChromaAc);
    blk_comp = blk_i.index[2];
    if (blk_chroma) begin
      blk_x = {1'b0, blk_i.index[0]};
      blk_y = {1'b0, blk_i.index[1]};
    end else if (blk_i.kind == BlkLumaDc) begin
      blk_x = '0;
      blk_y = '0;
    end else begin
      blk_x = {blk_i.index[2], blk_i.index[0]};
      blk_y = {blk_i.index[3], blk_i.index[1]};
    end

    avail_a = (blk_x != '0) || front_left_q;
    avail_b = (blk_y != '0) || front_up_q;
    if (blk_chroma) begin
      count_a = (blk_x != '0) ? chroma_tc_q[blk_comp][{blk_y[0], 1'b0}] :
          left_chroma_q[blk_comp][blk_y[0]];
      count_b = (blk_y != '0) ? chroma_tc_q[blk_comp][{1'b0, blk_x[0]}] :
          up_chroma_q[blk_comp][blk_x[0]];
    end else begin
      count_a = (blk_x != '0) ? luma_tc_q[{blk_y, blk_x - 2'd1}] : left_luma_q[blk_y];
      count_b = (blk_y != '0) ? luma_tc_q[{blk_y - 2'd1, blk_x}] : up_luma_q[blk_x];
    end

    // nC from the available neighbours
    if (blk_i.kind == BlkChromaDc) blk_nc = -6'sd1;
    else if (avail_a && avail_b) blk_nc = 6'((count_a + count_b + TcWidth'(1)) >> 1);
    else if (avail_a) blk_nc = 6'(count_a);
    else if (avail_b) blk_nc = 6'(count_b);
    else blk_nc = '0;

    case (blk_i.kind)
      BlkLumaAc, BlkChromaAc: blk_max = 5'd15;
      BlkChromaDc: blk_max = 5'd4;
      default: blk_max = 5'd16;
    endcase

    blk_total = '0;
    for (int i = 0; i < 16; i++) begin
      blk_total = blk_total + 5'((blk_i.level[i] != '0) && (5'(i) < blk_max));
    end
  end

  // Front state and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= FrontIdle;
      front_x_q <= '0;
      front_left_q <= 1'b0;
      front_up_q <= 1'b0;
      front_has_blocks_q <= 1'b0;
      luma_tc_q <= '0;
      chroma_tc_q <= '0;
      left_luma_q <= '0;
      left_chroma_q <= '0;
      up_luma_q <= '0;
      up_chroma_q <= '0;
    end else begin
      case (front_q)
        FrontIdle: begin
          if (rec_take) begin
            front_q <= FrontLoad;
            front_x_q <= ColumnWidth'(rec_i.token.x);
            front_left_q <= avail_left(rec_i.token);
            front_up_q <= avail_up(rec_i.token, pic_i.width_mbs);
            front_has_blocks_q <= has_blocks(rec_i.mb_type, rec_i.cbp);
            // I_PCM counts 16 in every block, other blocks start at zero
            for (int i = 0; i < 16; i++) begin
              luma_tc_q[i] <= (rec_i.mb_type == MbIPcm) ? TcWidth'(16) : '0;
            end
            for (int c = 0; c < 2; c++) begin
              for (int i = 0; i < 4; i++) begin
                chroma_tc_q[c][i] <= (rec_i.mb_type == MbIPcm) ? TcWidth'(16) : '0;
              end
            end
          end
        end

        FrontLoad: begin
          for (int i = 0; i < 4; i++) begin
            up_luma_q[i] <= row_rdata[i*TcWidth+:TcWidth];
          end
          for (int c = 0; c < 2; c++) begin
            for (int i = 0; i < 2; i++) begin
              up_chroma_q[c][i] <= row_rdata[(4+2*c+i)*TcWidth+:TcWidth];
            end
          end
          front_q <= front_has_blocks_q ? FrontBlocks : FrontFinish;
        end

        FrontBlocks: begin
          if (blk_take) begin
            if (blk_i.kind == BlkLuma4x4 || blk_i.kind == BlkLumaAc) begin
              luma_tc_q[{blk_y, blk_x}] <= blk_total;
            end else if (blk_chroma) begin
              chroma_tc_q[blk_comp][{blk_y[0], blk_x[0]}] <= blk_total;
            end
            if (blk_i.last) front_q <= FrontFinish;
          end
        end

        default: begin
          for (int i = 0; i < 4; i++) begin
            left_luma_q[i] <= luma_tc_q[{2'(i), 2'd3}];
          end
          for (int c = 0; c < 2; c++) begin
            for (int i = 0; i < 2; i++) begin
              left_chroma_q[c][i] <= chroma_tc_q[c][{1'(i), 1'b1}];
            end
          end
          front_q <= FrontIdle;
        end
      endcase
    end
  end

  // Scan stage

  scan_blk_t scan;
  logic [4:0] scan_total;
  logic [1:0] scan_ones;
  logic [2:0] scan_ones_sign;
  logic [3:0] scan_zeros;
  level_t [15:0] scan_list;
  logic [15:0][3:0] scan_run;
  logic scan_ready;

  assign s1_ready = scan_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_blk_q <= '0;
      s1_nc_q <= '0;
      s1_max_q <= '0;
    end else if (!s1_valid_q || s1_ready) begin
      s1_valid_q <= blk_take;
      if (blk_take) begin
        s1_blk_q <= blk_i;
        s1_nc_q <= blk_nc;
        s1_max_q <= blk_max;
      end
    end
  end

  kul_cavlc_scan u_scan (
    .level_i    (s1_blk_q.level),
    .max_coeff_i(s1_max_q),
    .total_o    (scan_total),
    .ones_o     (scan_ones),
    .ones_sign_o(scan_ones_sign),
    .zeros_o    (scan_zeros),
    .list_o     (scan_list),
    .run_o      (scan_run)
  );

  // Every field of the block is written here. Verilator orders logic by whole variables, and
  // with the scan outputs wired straight into some fields it ran this block before them in
  // the instrumented build, so full took the TotalCoeff of the block before.
  always_comb begin
    scan.kind = s1_blk_q.kind;
    scan.mb_last = s1_blk_q.last;
    scan.table_sel = token_table(s1_nc_q);
    scan.total = scan_total;
    scan.ones = scan_ones;
    scan.ones_sign = scan_ones_sign;
    scan.zeros = scan_zeros;
    scan.run = scan_run;
    scan.full = (scan_total == s1_max_q);
    // I_PCM samples pass in block order
    scan.list = (s1_blk_q.kind == BlkPcm) ? s1_blk_q.level : scan_list;
  end

  kul_fifo #(
    .data_t(scan_blk_t),
    .Depth (2)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_valid_i (s1_valid_q),
    .in_ready_o (scan_ready),
    .in_data_i  (scan),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o),
    .count_o    ()
  );

`ifndef SYNTHESIS
  nc_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_take && blk_i.kind != BlkChromaDc |-> blk_nc >= 0 && blk_nc <= 6'sd16)
    else $error("kul_ec_front: nC out of range");
  total_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_take |-> blk_total <= blk_max)
    else $error("kul_ec_front: more coefficients than the block holds");
  rec_only_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_take |-> front_q == FrontIdle)
    else $error("kul_ec_front: record taken while a macroblock is open");
`endif

endmodule
