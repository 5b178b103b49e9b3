// Types and helpers shared by the motion units
package kul_motion_pkg;
  import kul_pkg::*;

  // Bottom vectors of a finished macroblock, as the row below reads them
  typedef struct packed {
    logic inter;
    mv_t  q2;
    mv_t  q3;
  } row_entry_t;

  // A neighbour vector with its reference (inter means reference index 0)
  typedef struct packed {
    logic inter;
    mv_t  mv;
  } ref_mv_t;

  // One neighbouring partition for vector prediction
  typedef struct packed {
    logic avail;
    logic inter;
    mv_t  mv;
  } nb_mv_t;

  // Integer search geometry
  localparam int unsigned ImeLanes = 32;
  localparam int unsigned ImeBands = 4;
  localparam int unsigned ImeCols = ImeLanes + 15;
  localparam int unsigned ImeRows = 79;
  localparam int unsigned ImeParts = 9;
  localparam int unsigned ImeCostWidth = 17;

  // Candidate row tag, one per window row in the search pipeline
  typedef struct packed {
    logic valid;
    logic slot;
    logic [1:0] band;
    logic [5:0] dy_index;
    logic first;
    logic last;
  } ime_tag_t;

  // Compare key: cost, then |dx| + |dy|, then dy, then dx (offsets made unsigned)
  typedef struct packed {
    logic [ImeCostWidth-1:0] cost;
    logic [6:0] l1;
    logic [5:0] dy;
    logic [6:0] dx;
  } ime_key_t;

  function automatic ime_key_t key_min(input ime_key_t a, input ime_key_t b);
    return (b < a) ? b : a;
  endfunction

  // Quadrant vector of a partition result (8x8 quadrants in raster order)
  function automatic mv_t quad_mv(input part_e part, input mv_t [3:0] mv, input int unsigned q);
    case (part)
      Part16x16: return mv[0];
      Part16x8:  return (q >= 2) ? mv[1] : mv[0];
      Part8x16:  return q[0] ? mv[1] : mv[0];
      Part8x8:   return mv[q[1:0]];
      default:   return mv[0];
    endcase
  endfunction

  function automatic logic is_inter(input mb_type_e mb_type);
    return (mb_type == MbPSkip) || (mb_type == MbP16x16) || (mb_type == MbP16x8) ||
        (mb_type == MbP8x16) || (mb_type == MbP8x8);
  endfunction

  // P_Skip records carry their vector in mv[0] like a 16x16 macroblock
  function automatic part_e rec_part(input mb_type_e mb_type);
    case (mb_type)
      MbP16x8: return Part16x8;
      MbP8x16: return Part8x16;
      MbP8x8: return Part8x8;
      MbPSkip, MbP16x16, MbI4x4, MbI8x8, MbI16x16, MbIPcm: return Part16x16;
      default: return Part16x16;
    endcase
  endfunction

  // Records carry one vector per quadrant, and the row below needs the bottom two
  function automatic row_entry_t rec_entry(input mb_type_e mb_type, input mv_t [1:0] bottom_mv);
    row_entry_t entry;
    entry.inter = is_inter(mb_type);
    entry.q2 = entry.inter ? bottom_mv[0] : '0;
    entry.q3 = entry.inter ? bottom_mv[1] : '0;
    return entry;
  endfunction

  // se_len(v) is 2 * bitlen(|v|) + 1, so two components cost 2 * (bx + by) + 2
  function automatic logic [3:0] mvd_bitlen(input logic signed [13:0] v);
    logic [13:0] mag;
    logic [ 3:0] n;
    mag = v[13] ? unsigned'(-v) : unsigned'(v);
    n   = '0;
    for (int unsigned i = 0; i < 14; i++) begin
      if (mag[i]) n = 4'(i + 32'd1);
    end
    return n;
  endfunction

  // Median prediction (8.4.1.3.1) once C has been replaced by D where needed
  function automatic mv_t mvp_median(input nb_mv_t a, input nb_mv_t b, input nb_mv_t c);
    nb_mv_t nb_b;
    nb_mv_t nb_c;
    mv_t va;
    mv_t vb;
    mv_t vc;
    logic ma;
    logic mb;
    logic mc;
    mv_t pred;
    nb_b = b;
    nb_c = c;
    if (!b.avail && !c.avail && a.avail) begin
      nb_b = a;
      nb_c = a;
    end
    ma = a.avail && a.inter;
    mb = nb_b.avail && nb_b.inter;
    mc = nb_c.avail && nb_c.inter;
    va = ma ? a.mv : '0;
    vb = mb ? nb_b.mv : '0;
    vc = mc ? nb_c.mv : '0;
    if (ma && !mb && !mc) begin
      pred = va;
    end else if (!ma && mb && !mc) begin
      pred = vb;
    end else if (!ma && !mb && mc) begin
      pred = vc;
    end else begin
      pred.x = median3(va.x, vb.x, vc.x);
      pred.y = median3(va.y, vb.y, vc.y);
    end
    return pred;
  endfunction

  // Neighbour vectors around the current macroblock: the right quadrants of the left
  // estimate, the bottom quadrants above, and the current macroblock's first three
  // quadrants (the last one is never a neighbour)
  typedef struct packed {
    nb_mv_t left1;
    nb_mv_t left3;
    nb_mv_t up2;
    nb_mv_t up3;
    nb_mv_t up_right2;
    nb_mv_t up_left3;
    mv_t [2:0] cur;
  } mb_nb_t;

  function automatic nb_mv_t own_quad(input mv_t mv);
    nb_mv_t nb;
    nb.avail = 1'b1;
    nb.inter = 1'b1;
    nb.mv = mv;
    return nb;
  endfunction

  // Partition predictor (8.4.1.3) with the neighbours of 6.4.11.7 for partitions of at
  // least 8x8. C is replaced by D when C is not available.
  function automatic mv_t mvp_part(input part_e part, input logic [1:0] index, input mb_nb_t nb);
    nb_mv_t a;
    nb_mv_t b;
    nb_mv_t c;
    nb_mv_t d;
    a = nb.left1;
    b = nb.up2;
    c = nb.up_right2;
    d = nb.up_left3;
    case (part)
      Part16x8: begin
        if (index != '0) begin
          a = nb.left3;
          b = own_quad(nb.cur[0]);
          c = '0;
          d = nb.left1;
        end
      end
      Part8x16: begin
        if (index == '0) begin
          c = nb.up3;
        end else begin
          a = own_quad(nb.cur[0]);
          b = nb.up3;
          d = nb.up2;
        end
      end
      Part8x8: begin
        case (index)
          2'd0: c = nb.up3;
          2'd1: begin
            a = own_quad(nb.cur[0]);
            b = nb.up3;
            d = nb.up2;
          end
          2'd2: begin
            a = nb.left3;
            b = own_quad(nb.cur[0]);
            c = own_quad(nb.cur[1]);
            d = nb.left1;
          end
          default: begin
            a = own_quad(nb.cur[2]);
            b = own_quad(nb.cur[1]);
            c = '0;
            d = own_quad(nb.cur[0]);
          end
        endcase
      end
      Part16x16: ;
      default:   ;
    endcase
    if (!c.avail) begin
      c = d;
    end
    if ((part == Part16x8) && (index == '0) && (b.avail && b.inter)) return b.mv;
    if ((part == Part16x8) && (index != '0) && (a.avail && a.inter)) return a.mv;
    if ((part == Part8x16) && (index == '0) && (a.avail && a.inter)) return a.mv;
    if ((part == Part8x16) && (index != '0) && (c.avail && c.inter)) return c.mv;
    return mvp_median(a, b, c);
  endfunction

  // P_Skip vector (8.4.1.1) from A, B and C (already replaced by D where needed)
  function automatic mv_t pskip_mv(input nb_mv_t a, input nb_mv_t b, input nb_mv_t c);
    if (!a.avail || !b.avail) return '0;
    if ((a.avail && a.inter) && (a.mv == '0)) return '0;
    if ((b.avail && b.inter) && (b.mv == '0)) return '0;
    return mvp_median(a, b, c);
  endfunction

  // Refinement lanes and compare key (cost, then |x| + |y|, then y, then x, made unsigned)
  typedef enum logic [1:0] {
    LaneSearch,
    LaneFinal,
    LaneSkip
  } lane_mode_e;

  typedef struct packed {
    lane_mode_e mode;
    logic [3:0] cand;
    logic last;
    logic [1:0] bx;
    logic [1:0] by;
  } lane_tag_t;

  typedef struct packed {
    logic [19:0] cost;
    logic [9:0]  l1;
    logic [8:0]  vy;
    logic [9:0]  vx;
  } fme_key_t;

  function automatic mv_t fme_key_mv(input logic [9:0] vx, input logic [8:0] vy);
    mv_t mv;
    mv.x = mv_comp_t'(vx) - 12'sd259;
    mv.y = mv_comp_t'(vy) - 12'sd131;
    return mv;
  endfunction

endpackage
