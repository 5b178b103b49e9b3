// Types and helpers shared by the motion units
package kul_motion_pkg;
  import kul_pkg::*;

  // Bottom vectors of a finished macroblock, as the row below reads them
  typedef struct packed {
    logic inter;
    mv_t  q2;
    mv_t  q3;
  } row_entry_t;

  // One neighbouring partition for vector prediction
  typedef struct packed {
    logic avail;
    logic inter;
    mv_t  mv;
  } nb_mv_t;

  localparam nb_mv_t NbNone = '{avail: 1'b0, inter: 1'b0, mv: '0};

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
      Part16x8: return (q >= 2) ? mv[1] : mv[0];
      Part8x16: return q[0] ? mv[1] : mv[0];
      default: return mv[q[1:0]];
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
      default: return Part16x16;
    endcase
  endfunction

  function automatic row_entry_t rec_entry(input mb_rec_t rec);
    row_entry_t entry;
    entry.inter = is_inter(rec.mb_type);
    entry.q2 = entry.inter ? quad_mv(rec_part(rec.mb_type), rec.mv, 2) : '0;
    entry.q3 = entry.inter ? quad_mv(rec_part(rec.mb_type), rec.mv, 3) : '0;
    return entry;
  endfunction

  function automatic logic [3:0] bitlen13(input logic [12:0] v);
    logic [3:0] n;
    n = '0;
    for (int i = 0; i < 13; i++) begin
      if (v[i]) n = 4'(i + 1);
    end
    return n;
  endfunction

  // se_len(v) is 2 * bitlen(|v|) + 1, so two components cost 2 * (bx + by) + 2
  function automatic logic [3:0] mvd_bitlen(input logic signed [13:0] v);
    logic [13:0] mag;
    mag = v[13] ? 14'(-v) : 14'(v);
    return bitlen13(mag[12:0]);
  endfunction

  function automatic mv_comp_t median3(input mv_comp_t a, input mv_comp_t b, input mv_comp_t c);
    logic ab;
    logic bc;
    logic ac;
    ab = a < b;
    bc = b < c;
    ac = a < c;
    if (ab == bc) return b;
    if (ab != ac) return a;
    return c;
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

endpackage
