// Reference residual coding and decoding for the kul_rec testbench, after 8.5 of H.264
package kul_rec_ref_pkg;

  int norm4[6][3] = '{
      '{10, 16, 13},
      '{11, 18, 14},
      '{13, 20, 16},
      '{14, 23, 18},
      '{16, 25, 20},
      '{18, 29, 23}
  };
  int norm8[6][6] = '{
      '{20, 18, 32, 19, 25, 24},
      '{22, 19, 35, 21, 28, 26},
      '{26, 23, 42, 24, 33, 31},
      '{28, 25, 45, 26, 35, 33},
      '{32, 28, 51, 30, 40, 38},
      '{36, 32, 58, 34, 46, 43}
  };
  int mf4[6][3] = '{
      '{13107, 5243, 8066},
      '{11916, 4660, 7490},
      '{10082, 4194, 6554},
      '{9362, 3647, 5825},
      '{8192, 3355, 5243},
      '{7282, 2893, 4559}
  };
  int mf8[6][6] = '{
      '{13107, 11428, 20972, 12222, 16777, 15481},
      '{11916, 10826, 19174, 11058, 14980, 14290},
      '{10082, 8943, 15978, 9675, 12710, 11985},
      '{9362, 8228, 14913, 8931, 11984, 11259},
      '{8192, 7346, 13159, 7740, 10486, 9777},
      '{7282, 6428, 11570, 6830, 9118, 8640}
  };

  // Zig-zag scans as (x, y) pairs, x across
  int zz4_x[16] = '{0, 1, 0, 0, 1, 2, 3, 2, 1, 0, 1, 2, 3, 3, 2, 3};
  int zz4_y[16] = '{0, 0, 1, 2, 1, 0, 0, 1, 2, 3, 3, 2, 1, 2, 3, 3};

  int zz8[64];

  function automatic void build_zz8();
    int x = 0, y = 0, k = 0;
    bit up = 1;
    while (k < 64) begin
      zz8[k] = 8 * y + x;
      k++;
      if (up) begin
        if (x == 7) begin
          y++;
          up = 0;
        end else if (y == 0) begin
          x++;
          up = 0;
        end else begin
          x++;
          y--;
        end
      end else begin
        if (y == 7) begin
          x++;
          up = 1;
        end else if (x == 0) begin
          y++;
          up = 1;
        end else begin
          x--;
          y++;
        end
      end
    end
  endfunction

  function automatic int cls4(int i, int j);
    if (i % 2 == 0 && j % 2 == 0) return 0;
    if (i % 2 == 1 && j % 2 == 1) return 1;
    return 2;
  endfunction

  function automatic int cls8(int i, int j);
    if (i % 4 == 0 && j % 4 == 0) return 0;
    if (i % 2 == 1 && j % 2 == 1) return 1;
    if (i % 4 == 2 && j % 4 == 2) return 2;
    if ((i % 4 == 0 && j % 2 == 1) || (i % 2 == 1 && j % 4 == 0)) return 3;
    if ((i % 4 == 0 && j % 4 == 2) || (i % 4 == 2 && j % 4 == 0)) return 4;
    return 5;
  endfunction

  function automatic int asr(longint v, int s);
    return int'(v >>> s);
  endfunction

  // Forward transforms
  function automatic void fwd4(input int x[16], output int y[16]);
    int cf[ 4] [4] = '{'{1, 1, 1, 1}, '{2, 1, -1, -2}, '{1, -1, -1, 1}, '{1, -2, 2, -1}};
    int t [16];
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) begin
      t[4*i+j] = 0;
      for (int k = 0; k < 4; k++) t[4*i+j] += cf[i][k] * x[4*k+j];
    end
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) begin
      y[4*i+j] = 0;
      for (int k = 0; k < 4; k++) y[4*i+j] += t[4*i+k] * cf[j][k];
    end
  endfunction

  function automatic void fwd8_line(input int x[8], output int y[8]);
    int a[8];
    int s07 = x[0] + x[7], s16 = x[1] + x[6], s25 = x[2] + x[5], s34 = x[3] + x[4];
    int d07 = x[0] - x[7], d16 = x[1] - x[6], d25 = x[2] - x[5], d34 = x[3] - x[4];
    a[0] = s07 + s34;
    a[1] = s16 + s25;
    a[2] = s07 - s34;
    a[3] = s16 - s25;
    a[4] = d16 + d25 + (d07 + asr(d07, 1));
    a[5] = d07 - d34 - (d25 + asr(d25, 1));
    a[6] = d07 + d34 - (d16 + asr(d16, 1));
    a[7] = d16 - d25 + (d34 + asr(d34, 1));
    y[0] = a[0] + a[1];
    y[1] = a[4] + asr(a[7], 2);
    y[2] = a[2] + asr(a[3], 1);
    y[3] = a[5] + asr(a[6], 2);
    y[4] = a[0] - a[1];
    y[5] = a[6] - asr(a[5], 2);
    y[6] = asr(a[2], 1) - a[3];
    y[7] = asr(a[4], 2) - a[7];
  endfunction

  function automatic void fwd8(input int x[64], output int y[64]);
    int t[64];
    int line[8], out[8];
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) line[c] = x[8*r+c];
      fwd8_line(line, out);
      for (int c = 0; c < 8; c++) t[8*r+c] = out[c];
    end
    for (int c = 0; c < 8; c++) begin
      for (int r = 0; r < 8; r++) line[r] = t[8*r+c];
      fwd8_line(line, out);
      for (int r = 0; r < 8; r++) y[8*r+c] = out[r];
    end
  endfunction

  function automatic int quant(int w, int mf, int qbits, int f);
    longint m = (w < 0) ? -w : w;
    int l = int'((m * mf + f) >> qbits);
    return (w < 0) ? -l : l;
  endfunction

  function automatic int offset(int qbits, bit intra);
    longint full = 64'(1) << qbits;
    return intra ? int'(full / 3) : int'(full / 6);
  endfunction

  // Scaling as written in 8.5.12.1 and 8.5.13.1, LevelScale = 16 * normAdjust
  function automatic int scale4(int c, int qp, int i, int j);
    int ls = 16 * norm4[qp%6][cls4(i, j)];
    if (qp >= 24) return (c * ls) <<< (qp / 6 - 4);
    return asr(longint'(c * ls + (1 << (3 - qp / 6))), 4 - qp / 6);
  endfunction

  function automatic int scale8(int c, int qp, int i, int j);
    int ls = 16 * norm8[qp%6][cls8(i, j)];
    if (qp >= 36) return (c * ls) <<< (qp / 6 - 6);
    return asr(longint'(c * ls + (1 << (5 - qp / 6))), 6 - qp / 6);
  endfunction

  // Inverse transforms of 8.5.12.2 and 8.5.13.2, then (x + 32) >> 6
  function automatic void inv4(input int d[16], output int r[16]);
    int f[16], g[16];
    for (int i = 0; i < 4; i++) begin
      int e0 = d[4*i] + d[4*i+2];
      int e1 = d[4*i] - d[4*i+2];
      int e2 = asr(d[4*i+1], 1) - d[4*i+3];
      int e3 = d[4*i+1] + asr(d[4*i+3], 1);
      f[4*i]   = e0 + e3;
      f[4*i+1] = e1 + e2;
      f[4*i+2] = e1 - e2;
      f[4*i+3] = e0 - e3;
    end
    for (int j = 0; j < 4; j++) begin
      int g0 = f[j] + f[8+j];
      int g1 = f[j] - f[8+j];
      int g2 = asr(f[4+j], 1) - f[12+j];
      int g3 = f[4+j] + asr(f[12+j], 1);
      g[j] = g0 + g3;
      g[4+j] = g1 + g2;
      g[8+j] = g1 - g2;
      g[12+j] = g0 - g3;
    end
    for (int k = 0; k < 16; k++) r[k] = asr(g[k] + 32, 6);
  endfunction

  function automatic void inv8_line(input int d[8], output int g[8]);
    int e[8], f[8];
    e[0] = d[0] + d[4];
    e[1] = -d[3] + d[5] - d[7] - asr(d[7], 1);
    e[2] = d[0] - d[4];
    e[3] = d[1] + d[7] - d[3] - asr(d[3], 1);
    e[4] = asr(d[2], 1) - d[6];
    e[5] = -d[1] + d[7] + d[5] + asr(d[5], 1);
    e[6] = d[2] + asr(d[6], 1);
    e[7] = d[3] + d[5] + d[1] + asr(d[1], 1);
    f[0] = e[0] + e[6];
    f[1] = e[1] + asr(e[7], 2);
    f[2] = e[2] + e[4];
    f[3] = e[3] + asr(e[5], 2);
    f[4] = e[2] - e[4];
    f[5] = asr(e[3], 2) - e[5];
    f[6] = e[0] - e[6];
    f[7] = e[7] - asr(e[1], 2);
    g[0] = f[0] + f[7];
    g[1] = f[2] + f[5];
    g[2] = f[4] + f[3];
    g[3] = f[6] + f[1];
    g[4] = f[6] - f[1];
    g[5] = f[4] - f[3];
    g[6] = f[2] - f[5];
    g[7] = f[0] - f[7];
  endfunction

  function automatic void inv8(input int d[64], output int r[64]);
    int t[64];
    int line[8], out[8];
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) line[j] = d[8*i+j];
      inv8_line(line, out);
      for (int j = 0; j < 8; j++) t[8*i+j] = out[j];
    end
    for (int j = 0; j < 8; j++) begin
      for (int i = 0; i < 8; i++) line[i] = t[8*i+j];
      inv8_line(line, out);
      for (int i = 0; i < 8; i++) r[8*i+j] = asr(out[i] + 32, 6);
    end
  endfunction

  // One 4x4 block: levels in scan order and the decoded residual.
  // With ac_only the DC is replaced by dc_scaled and position 0 is not coded.
  function automatic void block4(input int res[16], input int qp, input bit intra,
                                 input bit ac_only, input int dc_scaled, output int level[16],
                                 output int resid[16], output int coef0);
    int w[16], c[16], d[16];
    int qbits = 15 + qp / 6;
    fwd4(res, w);
    coef0 = w[0];
    for (int k = 0; k < 16; k++) begin
      int i = k / 4, j = k % 4;
      c[k] = quant(w[k], mf4[qp%6][cls4(i, j)], qbits, offset(qbits, intra));
    end
    if (ac_only) c[0] = 0;
    for (int k = 0; k < 16; k++) begin
      int pos = 4 * zz4_y[k] + zz4_x[k];
      level[k] = c[pos];
    end
    if (ac_only) begin
      for (int k = 0; k < 15; k++) level[k] = level[k+1];
      level[15] = 0;
    end
    for (int k = 0; k < 16; k++) d[k] = scale4(c[k], qp, k / 4, k % 4);
    if (ac_only) d[0] = dc_scaled;
    inv4(d, resid);
  endfunction

  // One 8x8 block: the four interleaved 4x4 level lists and the decoded residual
  function automatic void block8(input int res[64], input int qp, input bit intra,
                                 output int level[4][16], output int resid[64]);
    int w[64], c[64], d[64];
    int qbits = 16 + qp / 6;
    fwd8(res, w);
    for (int k = 0; k < 64; k++) begin
      c[k] = quant(w[k], mf8[qp%6][cls8(k/8, k%8)], qbits, offset(qbits, intra));
    end
    for (int k = 0; k < 64; k++) level[k%4][k/4] = c[zz8[k]];
    for (int k = 0; k < 64; k++) d[k] = scale8(c[k], qp, k / 8, k % 8);
    inv8(d, resid);
  endfunction

  // Intra16x16 luma DC: DCs by block position in, zig-zag levels and scaled DCs out
  function automatic void luma_dc(input int dc[16], input int qp, output int level[16],
                                  output int scaled[16]);
    int h[4][4] = '{'{1, 1, 1, 1}, '{1, 1, -1, -1}, '{1, -1, -1, 1}, '{1, -1, 1, -1}};
    int t[16], y[16], c[16], f[16];
    int qbits = 15 + qp / 6;
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) begin
      t[4*i+j] = 0;
      for (int k = 0; k < 4; k++) t[4*i+j] += h[i][k] * dc[4*k+j];
    end
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) begin
      y[4*i+j] = 0;
      for (int k = 0; k < 4; k++) y[4*i+j] += t[4*i+k] * h[k][j];
      y[4*i+j] = asr(y[4*i+j] + 1, 1);
      c[4*i+j] = quant(y[4*i+j], mf4[qp%6][0], qbits + 1, 2 * offset(qbits, 1'b1));
    end
    for (int k = 0; k < 16; k++) level[k] = c[4*zz4_y[k]+zz4_x[k]];
    // 8.5.10
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) begin
      t[4*i+j] = 0;
      for (int k = 0; k < 4; k++) t[4*i+j] += h[i][k] * c[4*k+j];
    end
    for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) begin
      int ls = 16 * norm4[qp%6][0];
      f[4*i+j] = 0;
      for (int k = 0; k < 4; k++) f[4*i+j] += t[4*i+k] * h[k][j];
      if (qp >= 36) scaled[4*i+j] = (f[4*i+j] * ls) <<< (qp / 6 - 6);
      else scaled[4*i+j] = asr(longint'(f[4*i+j] * ls + (1 << (5 - qp / 6))), 6 - qp / 6);
    end
  endfunction

  // Chroma DC of one component, blkIdx order
  function automatic void chroma_dc(input int dc[4], input int qpc, input bit intra,
                                    output int level[4], output int scaled[4]);
    int y[4], f[4];
    int qbits = 15 + qpc / 6;
    int ls = 16 * norm4[qpc%6][0];
    y[0] = dc[0] + dc[1] + dc[2] + dc[3];
    y[1] = dc[0] - dc[1] + dc[2] - dc[3];
    y[2] = dc[0] + dc[1] - dc[2] - dc[3];
    y[3] = dc[0] - dc[1] - dc[2] + dc[3];
    for (int k = 0; k < 4; k++)
    level[k] = quant(y[k], mf4[qpc%6][0], qbits + 1, 2 * offset(qbits, intra));
    f[0] = level[0] + level[1] + level[2] + level[3];
    f[1] = level[0] - level[1] + level[2] - level[3];
    f[2] = level[0] + level[1] - level[2] - level[3];
    f[3] = level[0] - level[1] - level[2] + level[3];
    // 8.5.11.2
    for (int k = 0; k < 4; k++) scaled[k] = asr(longint'((f[k] * ls) <<< (qpc / 6)), 5);
  endfunction

  function automatic int chroma_qp(int qp, int offset_value);
    int table_c[22] = '{
        29,
        30,
        31,
        32,
        32,
        33,
        34,
        34,
        35,
        35,
        36,
        36,
        37,
        37,
        37,
        38,
        38,
        38,
        39,
        39,
        39,
        39
    };
    int q = qp + offset_value;
    q = (q < 0) ? 0 : (q > 51) ? 51 : q;
    return (q < 30) ? q : table_c[q-30];
  endfunction

endpackage
