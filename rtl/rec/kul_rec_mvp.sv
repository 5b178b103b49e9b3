// Motion vector predictors of 8.4.1.3 and the P_Skip vector of 8.4.1.1 from final
// neighbours. Partitions are no smaller than 8x8, so every neighbour is an 8x8 quadrant
// of this or a neighbouring macroblock. The result is registered once.
module kul_rec_mvp
  import kul_pkg::*;
(
    input  logic        clk_i,
    input  part_e       part_i,
    input  mv_t   [2:0] mv_i,
    input  logic        left_avail_i,
    input  logic        left_intra_i,
    input  mv_t         left_q1_i,
    input  mv_t         left_q3_i,
    input  logic        up_avail_i,
    input  logic        up_intra_i,
    input  mv_t         up_q2_i,
    input  mv_t         up_q3_i,
    input  logic        up_right_avail_i,
    input  logic        up_right_intra_i,
    input  mv_t         up_right_q2_i,
    input  logic        up_left_avail_i,
    input  logic        up_left_intra_i,
    input  mv_t         up_left_q3_i,
    output mv_t   [3:0] mvp_o,
    output mv_t         skip_mv_o
);

  // Neighbour quadrant with availability and reference index 0 or -1
  typedef struct packed {
    logic avail;
    logic ref0;
    mv_t  mv;
  } nb_t;

  typedef enum logic [1:0] {
    DirNone = 2'd0,
    DirA = 2'd1,
    DirB = 2'd2,
    DirC = 2'd3
  } dir_e;

  function automatic nb_t neighbour(input logic avail, input logic intra, input mv_t mv);
    nb_t n;
    n.avail = avail;
    n.ref0 = avail && !intra;
    n.mv = n.ref0 ? mv : '0;
    return n;
  endfunction

  function automatic nb_t own_part(input mv_t mv);
    nb_t n;
    n.avail = 1'b1;
    n.ref0 = 1'b1;
    n.mv = mv;
    return n;
  endfunction

  // 8.4.1.3 with C replaced by D when C is not available
  function automatic mv_t predict(input nb_t a, input nb_t b, input nb_t c_raw, input nb_t d,
                                  input dir_e dir);
    nb_t c;
    mv_t p;
    c = c_raw.avail ? c_raw : d;
    if (dir == DirA && a.ref0) return a.mv;
    if (dir == DirB && b.ref0) return b.mv;
    if (dir == DirC && c.ref0) return c.mv;
    if (!b.avail && !c.avail && a.avail) begin
      b = a;
      c = a;
    end
    if (a.ref0 && !b.ref0 && !c.ref0) return a.mv;
    if (!a.ref0 && b.ref0 && !c.ref0) return b.mv;
    if (!a.ref0 && !b.ref0 && c.ref0) return c.mv;
    p.x = median3(a.mv.x, b.mv.x, c.mv.x);
    p.y = median3(a.mv.y, b.mv.y, c.mv.y);
    return p;
  endfunction

  nb_t left_q1, left_q3, up_q2, up_q3, up_right_q2, up_left_q3, none;
  mv_t [3:0] mvp;
  mv_t skip_mv;

  assign left_q1 = neighbour(left_avail_i, left_intra_i, left_q1_i);
  assign left_q3 = neighbour(left_avail_i, left_intra_i, left_q3_i);
  assign up_q2 = neighbour(up_avail_i, up_intra_i, up_q2_i);
  assign up_q3 = neighbour(up_avail_i, up_intra_i, up_q3_i);
  assign up_right_q2 = neighbour(up_right_avail_i, up_right_intra_i, up_right_q2_i);
  assign up_left_q3 = neighbour(up_left_avail_i, up_left_intra_i, up_left_q3_i);
  assign none = '0;

  always_comb begin
    mvp = '0;
    case (part_i)
      Part16x16: begin
        mvp[0] = predict(left_q1, up_q2, up_right_q2, up_left_q3, DirNone);
      end
      Part16x8: begin
        mvp[0] = predict(left_q1, up_q2, up_right_q2, up_left_q3, DirB);
        mvp[1] = predict(left_q3, own_part(mv_i[0]), none, left_q1, DirA);
      end
      Part8x16: begin
        mvp[0] = predict(left_q1, up_q2, up_q3, up_left_q3, DirA);
        mvp[1] = predict(own_part(mv_i[0]), up_q3, up_right_q2, up_q2, DirC);
      end
      default: begin
        mvp[0] = predict(left_q1, up_q2, up_q3, up_left_q3, DirNone);
        mvp[1] = predict(own_part(mv_i[0]), up_q3, up_right_q2, up_q2, DirNone);
        mvp[2] = predict(left_q3, own_part(mv_i[0]), own_part(mv_i[1]), left_q1, DirNone);
        mvp[3] = predict(own_part(mv_i[2]), own_part(mv_i[1]), none, own_part(mv_i[0]), DirNone);
      end
    endcase

    // P_Skip: zero at the left or upper edge or next to a zero vector
    if (!left_q1.avail || !up_q2.avail || (left_q1.ref0 && left_q1.mv == '0) ||
        (up_q2.ref0 && up_q2.mv == '0)) begin
      skip_mv = '0;
    end else begin
      skip_mv = predict(left_q1, up_q2, up_right_q2, up_left_q3, DirNone);
    end
  end

  always_ff @(posedge clk_i) begin
    mvp_o <= mvp;
    skip_mv_o <= skip_mv;
  end

endmodule
