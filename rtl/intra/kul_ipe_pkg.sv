// Intra estimation types and the sample prediction equations of 8.3
package kul_ipe_pkg;

  typedef enum logic [1:0] {
    JobI4 = 2'd0,
    JobI8 = 2'd1,
    JobI16 = 2'd2,
    JobChroma = 2'd3
  } job_kind_e;

  // One 4x4 block of one mode for one SATD engine
  typedef struct packed {
    logic valid;
    job_kind_e kind;
    logic [3:0] blk;
    logic [3:0] mode;
    logic [3:0] sub;
    logic comp;
    logic allowed;
  } job_t;

  // Neighbouring samples of a 4x4 or 8x8 block (top holds the upper-right samples too)
  typedef struct packed {
    logic [15:0][7:0] top;
    logic [7:0][7:0] left;
    logic [7:0] corner;
    logic up;
    logic lf;
    logic ul;
    logic ur;
  } refs_t;

  typedef logic [3:0][3:0][7:0] blk4_t;
  typedef logic signed [15:0] plane_t;

  localparam int unsigned SatdWidth = 16;

  // Callers pass values already known to lie in 0..255
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [7:0] low8(input int v);
    return v[7:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int avg2(input int a, input int b);
    return (a + b + 1) >>> 1;
  endfunction

  function automatic int avg3(input int a, input int b, input int c);
    return (a + 2 * b + c + 2) >>> 2;
  endfunction

  // The sample functions take parts of the reference set, and a sample fits in 8 bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic int top_at(input refs_t r, input int k);
    return (k < 0) ? int'(r.corner) : int'(r.top[k[3:0]]);
  endfunction

  function automatic int left_at(input refs_t r, input int k);
    return (k < 0) ? int'(r.corner) : int'(r.left[k[2:0]]);
  endfunction

  // Allowed 4x4 and 8x8 modes for the available neighbours
  function automatic logic nxn_allowed(input logic [3:0] mode, input logic up, input logic lf,
                                       input logic ul);
    case (mode)
      4'd0, 4'd3, 4'd7: return up;
      4'd1, 4'd8: return lf;
      4'd2: return 1'b1;
      4'd4, 4'd5, 4'd6: return up && lf && ul;
      default: return 1'b0;
    endcase
  endfunction

  // Intra16x16 modes are V, H, DC, plane and chroma modes are DC, H, V, plane
  function automatic logic i16_allowed(input logic [3:0] mode, input logic up, input logic lf,
                                       input logic ul);
    case (mode)
      4'd0: return up;
      4'd1: return lf;
      4'd2: return 1'b1;
      4'd3: return up && lf && ul;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic chroma_allowed(input logic [3:0] mode, input logic up, input logic lf,
                                          input logic ul);
    case (mode)
      4'd0: return 1'b1;
      4'd1: return lf;
      4'd2: return up;
      4'd3: return up && lf && ul;
      default: return 1'b0;
    endcase
  endfunction

  // DC of a 4x4 (8.3.1.2.3) or 8x8 (8.3.2.2.4) block
  function automatic logic [7:0] nxn_dc(input refs_t r, input logic n8);
    int n;
    int sum_top;
    int sum_left;
    n = n8 ? 8 : 4;
    sum_top = 0;
    sum_left = 0;
    for (int k = 0; k < 8; k++) begin
      if (k < n) begin
        sum_top += int'(r.top[k]);
        sum_left += int'(r.left[k]);
      end
    end
    if (r.up && r.lf) return low8((sum_top + sum_left + n) >>> (n8 ? 4 : 3));
    if (r.lf) return low8((sum_left + (n8 ? 4 : 2)) >>> (n8 ? 3 : 2));
    if (r.up) return low8((sum_top + (n8 ? 4 : 2)) >>> (n8 ? 3 : 2));
    return 8'd128;
  endfunction

  // One sample of a 4x4 (8.3.1.2) or 8x8 (8.3.2.2) directional prediction
  function automatic logic [7:0] nxn_sample(input refs_t r, input logic n8, input logic [3:0] mode,
                                            input int x, input int y, input logic [7:0] dc);
    int n;
    int v;
    int z;
    n = n8 ? 8 : 4;
    case (mode)
      4'd0: v = top_at(r, x);
      4'd1: v = left_at(r, y);
      4'd3: begin
        if (x == n - 1 && y == n - 1) begin
          v = (top_at(r, 2 * n - 2) + 3 * top_at(r, 2 * n - 1) + 2) >>> 2;
        end else begin
          v = avg3(top_at(r, x + y), top_at(r, x + y + 1), top_at(r, x + y + 2));
        end
      end
      4'd4: begin
        if (x > y) v = avg3(top_at(r, x - y - 2), top_at(r, x - y - 1), top_at(r, x - y));
        else if (x < y) v = avg3(left_at(r, y - x - 2), left_at(r, y - x - 1), left_at(r, y - x));
        else v = avg3(top_at(r, 0), int'(r.corner), left_at(r, 0));
      end
      4'd5: begin
        z = 2 * x - y;
        if (z >= 0 && z[0] == 1'b0) begin
          v = avg2(top_at(r, x - (y >>> 1) - 1), top_at(r, x - (y >>> 1)));
        end else if (z > 0) begin
          v = avg3(top_at(r, x - (y >>> 1) - 2), top_at(r, x - (y >>> 1) - 1),
                   top_at(r, x - (y >>> 1)));
        end else if (z == -1) begin
          v = avg3(left_at(r, 0), int'(r.corner), top_at(r, 0));
        end else begin
          v = avg3(left_at(r, y - 2 * x - 1), left_at(r, y - 2 * x - 2), left_at(r, y - 2 * x - 3));
        end
      end
      4'd6: begin
        z = 2 * y - x;
        if (z >= 0 && z[0] == 1'b0) begin
          v = avg2(left_at(r, y - (x >>> 1) - 1), left_at(r, y - (x >>> 1)));
        end else if (z > 0) begin
          v = avg3(
              left_at(
                  r, y - (x >>> 1) - 2
              ),
              left_at(
                  r, y - (x >>> 1) - 1
              ),
              left_at(
                  r, y - (x >>> 1))
          );
        end else if (z == -1) begin
          v = avg3(left_at(r, 0), int'(r.corner), top_at(r, 0));
        end else begin
          v = avg3(top_at(r, x - 2 * y - 1), top_at(r, x - 2 * y - 2), top_at(r, x - 2 * y - 3));
        end
      end
      4'd7: begin
        if (y[0] == 1'b0) begin
          v = avg2(top_at(r, x + (y >>> 1)), top_at(r, x + (y >>> 1) + 1));
        end else begin
          v = avg3(top_at(r, x + (y >>> 1)), top_at(r, x + (y >>> 1) + 1),
                   top_at(r, x + (y >>> 1) + 2));
        end
      end
      4'd8: begin
        z = x + 2 * y;
        if (z < 2 * n - 3 && z[0] == 1'b0) begin
          v = avg2(left_at(r, y + (x >>> 1)), left_at(r, y + (x >>> 1) + 1));
        end else if (z < 2 * n - 3) begin
          v = avg3(
              left_at(
                  r, y + (x >>> 1)
              ),
              left_at(
                  r, y + (x >>> 1) + 1
              ),
              left_at(
                  r, y + (x >>> 1) + 2)
          );
        end else if (z == 2 * n - 3) begin
          v = (left_at(r, n - 2) + 3 * left_at(r, n - 1) + 2) >>> 2;
        end else begin
          v = left_at(r, n - 1);
        end
      end
      default: v = int'(dc);
    endcase
    return low8(v);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reference sample filtering of 8.3.2.2.1, after the upper-right substitution
  function automatic refs_t filter_refs(input refs_t r);
    refs_t f;
    f = r;
    if (r.up) begin
      f.top[0] = r.ul ? low8(avg3(int'(r.corner), int'(r.top[0]), int'(r.top[1]))) :
          low8((3 * int'(r.top[0]) + int'(r.top[1]) + 2) >>> 2);
      for (int x = 1; x < 15; x++) begin
        f.top[x] = low8(avg3(int'(r.top[x-1]), int'(r.top[x]), int'(r.top[x+1])));
      end
      f.top[15] = low8((int'(r.top[14]) + 3 * int'(r.top[15]) + 2) >>> 2);
    end
    if (r.ul) begin
      if (r.up && r.lf) begin
        f.corner = low8(avg3(int'(r.top[0]), int'(r.corner), int'(r.left[0])));
      end else if (r.up) begin
        f.corner = low8((3 * int'(r.corner) + int'(r.top[0]) + 2) >>> 2);
      end else if (r.lf) begin
        f.corner = low8((3 * int'(r.corner) + int'(r.left[0]) + 2) >>> 2);
      end
    end
    if (r.lf) begin
      f.left[0] = r.ul ? low8(avg3(int'(r.corner), int'(r.left[0]), int'(r.left[1]))) :
          low8((3 * int'(r.left[0]) + int'(r.left[1]) + 2) >>> 2);
      for (int y = 1; y < 7; y++) begin
        f.left[y] = low8(avg3(int'(r.left[y-1]), int'(r.left[y]), int'(r.left[y+1])));
      end
      f.left[7] = low8((int'(r.left[6]) + 3 * int'(r.left[7]) + 2) >>> 2);
    end
    return f;
  endfunction

  function automatic logic [7:0] clip_pixel(input int v);
    return (v < 0) ? 8'd0 : (v > 255) ? 8'd255 : low8(v);
  endfunction

endpackage
