// =============================================================================
// thb_zcodec_ref_pkg.sv
// Reference depth codec model
// =============================================================================
//
// Readings chosen where the codec specification leaves a question open:
//
// 1. A D24 CLEAR block decodes to the whole 32-bit clear value in every word.
//    The compressor compares whole 32-bit words, and the format table says a
//    D24 word with a non-zero upper byte can be stored as CLEAR, so the
//    sentence that decoded D24 words have a zero upper byte is taken to cover
//    the plane and offset modes only.
// 2. Consistency item 3 covers every payload bit inside the first k sectors
//    that no layout field covers, including the tail of the last sector
//    after a D24 P1_8X8 tile or an offset layout, not only the padding named
//    in the record placement table.
// 3. A compressed block that arrives with poison is RAW and its data is the
//    block exactly as received, poisoned sectors included.
// 4. POISON and every invalid code are reported as a failure of item 1.
//

`include "thb_defs.vh"

package thb_zcodec_ref_pkg;

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  // Block or payload bit n is bit n mod 8 of byte n div 8
  typedef logic [2047:0] zblock_t;
  typedef logic [511:0] zbeat_t;

  typedef struct packed {
    logic [3:0] code;
    logic [3:0] sectors;
    logic [7:0] poison;
    zblock_t    payload;
  } zenc_t;

  // Failed consistency items in bits 1 to 6, as numbered in the specification
  typedef struct packed {
    zblock_t    block;
    logic       fail;
    logic [6:0] items;
  } zdec_t;

  localparam int CORNER_UL = 0;
  localparam int CORNER_UR = 1;
  localparam int CORNER_LL = 2;
  localparam int CORNER_LR = 3;

  typedef longint region_t[8][8];
  typedef int rows_t[8];

  // ===========================================================================
  // Codes, formats and sizes
  // ===========================================================================

  function automatic int value_width(logic [1:0] fmt);
    /*verilator no_inline_task*/
    case (fmt)
      `THB_ZFMT_D16:  return 16;
      `THB_ZFMT_D24:  return 24;
      `THB_ZFMT_D32F: return 32;
      default:        return 0;
    endcase
  endfunction

  function automatic int pixel_count(logic [1:0] fmt);
    /*verilator no_inline_task*/
    return (fmt == `THB_ZFMT_D16) ? 128 : 64;
  endfunction

  function automatic int half_count(logic [1:0] fmt);
    /*verilator no_inline_task*/
    return (fmt == `THB_ZFMT_D16) ? 2 : 1;
  endfunction

  // Sector count of a code, 0 for an invalid code
  function automatic int code_sectors(logic [3:0] code, logic [1:0] fmt);
    /*verilator no_inline_task*/
    if (fmt == 2'd3) return (code == `THB_ZCODE_RAW) ? 8 : 0;
    case (code)
      `THB_ZCODE_RAW:    return 8;
      `THB_ZCODE_CLEAR:  return 0;
      `THB_ZCODE_P1_8X8: return (fmt == `THB_ZFMT_D16) ? 1 : (fmt == `THB_ZFMT_D24) ? 1 : 0;
      `THB_ZCODE_P2_8X8: return (fmt == `THB_ZFMT_D16) ? 2 : (fmt == `THB_ZFMT_D24) ? 1 : 0;
      `THB_ZCODE_P1_4X4: return (fmt == `THB_ZFMT_D16) ? 2 : (fmt == `THB_ZFMT_D24) ? 1 : 0;
      `THB_ZCODE_PX_4X4: return (fmt == `THB_ZFMT_D16) ? 4 : (fmt == `THB_ZFMT_D24) ? 2 : 0;
      `THB_ZCODE_OFS12:  return (fmt == `THB_ZFMT_D16) ? 7 : 4;
      `THB_ZCODE_OFS16:  return (fmt == `THB_ZFMT_D16) ? 0 : 5;
      default:           return 0;
    endcase
  endfunction

  function automatic bit code_valid(logic [3:0] code, logic [1:0] fmt);
    /*verilator no_inline_task*/
    if (code == `THB_ZCODE_POISON) return 1'b1;
    if (fmt == 2'd3) return code == `THB_ZCODE_RAW;
    if (code == `THB_ZCODE_RAW || code == `THB_ZCODE_CLEAR) return 1'b1;
    return code_sectors(code, fmt) != 0;
  endfunction

  // Beats of a block on either unit's payload side
  function automatic int payload_beats(int sectors);
    /*verilator no_inline_task*/
    return (sectors <= 2) ? 1 : (sectors + 1) / 2;
  endfunction

  function automatic string code_name(logic [3:0] code);
    /*verilator no_inline_task*/
    case (code)
      `THB_ZCODE_RAW:    return "RAW";
      `THB_ZCODE_CLEAR:  return "CLEAR";
      `THB_ZCODE_P1_8X8: return "P1_8X8";
      `THB_ZCODE_P2_8X8: return "P2_8X8";
      `THB_ZCODE_P1_4X4: return "P1_4X4";
      `THB_ZCODE_PX_4X4: return "PX_4X4";
      `THB_ZCODE_OFS12:  return "OFS12";
      `THB_ZCODE_OFS16:  return "OFS16";
      `THB_ZCODE_POISON: return "POISON";
      default:           return $sformatf("CODE%0h", code);
    endcase
  endfunction

  function automatic string format_name(logic [1:0] fmt);
    /*verilator no_inline_task*/
    case (fmt)
      `THB_ZFMT_D16:  return "D16";
      `THB_ZFMT_D24:  return "D24";
      `THB_ZFMT_D32F: return "D32F";
      default:        return "FMT3";
    endcase
  endfunction

  // ===========================================================================
  // Pixels and fields
  // ===========================================================================

  // Raw word of pixel (x, y): 16 bits for D16, 32 bits otherwise
  function automatic longint unsigned get_word(zblock_t blk, logic [1:0] fmt, int x, int y);
    /*verilator no_inline_task*/
    if (fmt == `THB_ZFMT_D16) return longint'(blk[(32*y+2*x)*8+:16]);
    return longint'(blk[(32*y+4*x)*8+:32]);
  endfunction

  function automatic void set_word(ref zblock_t blk, input logic [1:0] fmt, input int x,
                                   input int y, input longint unsigned value);
    /*verilator no_inline_task*/
    if (fmt == `THB_ZFMT_D16) blk[(32*y+2*x)*8+:16] = value[15:0];
    else blk[(32*y+4*x)*8+:32] = value[31:0];
  endfunction

  // Word of raster index p
  function automatic longint unsigned get_raster(zblock_t blk, logic [1:0] fmt, int p);
    /*verilator no_inline_task*/
    if (fmt == `THB_ZFMT_D16) return get_word(blk, fmt, p % 16, p / 16);
    return get_word(blk, fmt, p % 8, p / 8);
  endfunction

  function automatic void set_raster(ref zblock_t blk, input logic [1:0] fmt, input int p,
                                     input longint unsigned value);
    /*verilator no_inline_task*/
    if (fmt == `THB_ZFMT_D16) set_word(blk, fmt, p % 16, p / 16, value);
    else set_word(blk, fmt, p % 8, p / 8, value);
  endfunction

  function automatic void put_field(ref zblock_t pay, input int pos, input int width,
                                    input longint value);
    /*verilator no_inline_task*/
    for (int b = 0; b < width; b++) pay[pos+b] = value[b];
  endfunction

  function automatic longint unsigned get_field(zblock_t pay, int pos, int width);
    /*verilator no_inline_task*/
    longint unsigned v = 0;
    for (int b = 0; b < width; b++) v[b] = pay[pos+b];
    return v;
  endfunction

  function automatic longint get_signed(zblock_t pay, int pos, int width);
    /*verilator no_inline_task*/
    longint unsigned v = get_field(pay, pos, width);
    if (v[width-1]) return longint'(v) - (longint'(1) << width);
    return longint'(v);
  endfunction

  function automatic bit fits_signed(longint value, int width);
    /*verilator no_inline_task*/
    return value >= -(longint'(1) << (width - 1)) && value <= (longint'(1) << (width - 1)) - 1;
  endfunction

  // Section 5.6: a reference value against a field of width f
  function automatic bit ref_fits(longint value, int f, int w);
    /*verilator no_inline_task*/
    if (f >= w) return 1'b1;
    return (value >> f) == (longint'(1) << (w - f)) - 1;
  endfunction

  // ===========================================================================
  // Regions and frames
  // ===========================================================================

  // Region z[i][j] of the tile or subtile at pixel (x0, y0)
  function automatic region_t get_region(zblock_t blk, logic [1:0] fmt, int x0, int y0, int n);
    /*verilator no_inline_task*/
    region_t z;
    for (int i = 0; i < 8; i++) for (int j = 0; j < 8; j++) z[i][j] = 0;
    for (int i = 0; i < n; i++)
    for (int j = 0; j < n; j++) z[i][j] = longint'(get_word(blk, fmt, x0 + i, y0 + j));
    return z;
  endfunction

  // Tile-local column and row of frame position (x, y) of corner k
  function automatic int frame_i(int n, int k, int x);
    /*verilator no_inline_task*/
    return (k == CORNER_UR || k == CORNER_LR) ? n - 1 - x : x;
  endfunction

  function automatic int frame_j(int n, int k, int y);
    /*verilator no_inline_task*/
    return (k == CORNER_LL || k == CORNER_LR) ? n - 1 - y : y;
  endfunction

  function automatic longint frame_w(region_t z, int n, int k, int x, int y);
    /*verilator no_inline_task*/
    return z[frame_i(n, k, x)][frame_j(n, k, y)];
  endfunction

  function automatic longint step_h(region_t z, int n, int k, int x, int y);
    /*verilator no_inline_task*/
    return frame_w(z, n, k, x, y) - frame_w(z, n, k, x - 1, y);
  endfunction

  function automatic longint step_v(region_t z, int n, int k, int y);
    /*verilator no_inline_task*/
    return frame_w(z, n, k, 0, y) - frame_w(z, n, k, 0, y - 1);
  endfunction

  // Section 5.2: differentials of the region whose frame row y holds count[y] pixels
  function automatic bit plane_fit(region_t z, int n, int k, rows_t count, output longint dx,
                                   output longint dy);
    /*verilator no_inline_task*/
    longint hmin = 0, hmax = 0, vmin = 0, vmax = 0, s;
    bit hany = 0, vany = 0;
    for (int y = 0; y < n; y++) begin
      if (y >= 1 && count[y] >= 1) begin
        s = step_v(z, n, k, y);
        if (!vany || s < vmin) vmin = s;
        if (!vany || s > vmax) vmax = s;
        vany = 1;
      end
      for (int x = 1; x < count[y]; x++) begin
        s = step_h(z, n, k, x, y);
        if (!hany || s < hmin) hmin = s;
        if (!hany || s > hmax) hmax = s;
        hany = 1;
      end
    end
    dx = hany ? hmin : 0;
    dy = vany ? vmin : 0;
    return (hmax - hmin <= 1) && (vmax - vmin <= 1);
  endfunction

  // Correction bit of frame position (x, y), which is not the reference pixel
  function automatic logic corr_bit(region_t z, int n, int k, int x, int y, longint dx, longint dy);
    /*verilator no_inline_task*/
    longint c = (x >= 1) ? step_h(z, n, k, x, y) - dx : step_v(z, n, k, y) - dy;
    return c[0];
  endfunction

  // ===========================================================================
  // One plane (Section 5.3)
  // ===========================================================================

  typedef struct {
    bit     ok;
    longint refv;
    longint dx;
    longint dy;
  } one_fit_t;

  function automatic one_fit_t fit_one(region_t z, int n, int w, int ref_w, int diff_w);
    /*verilator no_inline_task*/
    one_fit_t r;
    rows_t    full;
    for (int y = 0; y < 8; y++) full[y] = n;
    r.ok = plane_fit(z, n, CORNER_UL, full, r.dx, r.dy);
    r.refv = z[0][0];
    r.ok = r.ok && fits_signed(r.dx, diff_w) && fits_signed(r.dy, diff_w) &&
        ref_fits(r.refv, ref_w, w);
    return r;
  endfunction

  // Record: ref at 0, dx, dy, then corrections for u = 1 to n*n-1
  function automatic void put_one(ref zblock_t pay, input int pos, input region_t z, input int n,
                                  input one_fit_t f, input int ref_w, input int diff_w);
    /*verilator no_inline_task*/
    int cpos = pos + ref_w + 2 * diff_w;
    put_field(pay, pos, ref_w, f.refv);
    put_field(pay, pos + ref_w, diff_w, f.dx);
    put_field(pay, pos + ref_w + diff_w, diff_w, f.dy);
    for (int u = 1; u < n * n; u++)
    pay[cpos+u-1] = corr_bit(z, n, CORNER_UL, u % n, u / n, f.dx, f.dy);
  endfunction

  // ===========================================================================
  // Two planes (Section 5.4)
  // ===========================================================================

  typedef struct {
    bit     ok;
    int     d;
    rows_t  a;
    longint ref_a;
    longint ref_b;
    longint dx_a;
    longint dy_a;
    longint dx_b;
    longint dy_b;
  } two_fit_t;

  function automatic bit tolerated(longint s, longint anchor);
    /*verilator no_inline_task*/
    return (s - anchor <= 1) && (anchor - s <= 1);
  endfunction

  // Capacity C(K, y) of every row of corner k's frame
  function automatic rows_t capacity(region_t z, int n, int k);
    /*verilator no_inline_task*/
    rows_t  cap;
    longint h_anchor = step_h(z, n, k, 1, 0);
    longint v_anchor = step_v(z, n, k, 1);
    int m = 1, r;
    while (m < n && tolerated(step_v(z, n, k, m), v_anchor)) m++;
    for (int y = 0; y < 8; y++) begin
      cap[y] = 0;
      if (y < n && y < m) begin
        r = 1;
        while (r < n && tolerated(step_h(z, n, k, r, y), h_anchor)) r++;
        cap[y] = r;
      end
    end
    return cap;
  endfunction

  function automatic two_fit_t fit_two(region_t z, int n, int w, int d, int ref_a_w, int ref_b_w,
                                       int diff_w);
    /*verilator no_inline_task*/
    two_fit_t r;
    int corner_a = (d != 0) ? CORNER_UR : CORNER_UL;
    int corner_b = (d != 0) ? CORNER_LL : CORNER_LR;
    rows_t cap_a = capacity(z, n, corner_a);
    rows_t cap_b = capacity(z, n, corner_b);
    rows_t count_b;
    int upper, lower, run;
    bit ok_a, ok_b;
    r.d  = d;
    r.ok = 1;
    run  = n;
    for (int j = 0; j < 8; j++) begin
      r.a[j] = 0;
      count_b[j] = 0;
    end
    for (int j = 0; j < n; j++) begin
      upper = cap_a[j];
      if (j == n - 1 && upper > n - 1) upper = n - 1;
      if (upper < run) run = upper;
      r.a[j] = run;
      lower  = n - cap_b[n-1-j];
      if (r.a[j] < lower) r.ok = 0;
    end
    for (int y = 0; y < n; y++) count_b[y] = n - r.a[n-1-y];
    ok_a = plane_fit(z, n, corner_a, r.a, r.dx_a, r.dy_a);
    ok_b = plane_fit(z, n, corner_b, count_b, r.dx_b, r.dy_b);
    r.ref_a = frame_w(z, n, corner_a, 0, 0);
    r.ref_b = frame_w(z, n, corner_b, 0, 0);
    r.ok = r.ok && ok_a && ok_b && fits_signed(r.dx_a, diff_w) && fits_signed(r.dy_a, diff_w) &&
        fits_signed(r.dx_b, diff_w) && fits_signed(r.dy_b, diff_w) &&
        ref_fits(r.ref_a, ref_a_w, w) && ref_fits(r.ref_b, ref_b_w, w);
    return r;
  endfunction

  function automatic bit is_ref_pixel(int n, int d, int u);
    /*verilator no_inline_task*/
    if (d == 0) return u == 0 || u == n * n - 1;
    return u == n - 1 || u == n * (n - 1);
  endfunction

  // Section 5.7: corrections of both planes in tile raster order
  function automatic void put_two_corr(ref zblock_t pay, input int pos, input region_t z,
                                       input int n, input two_fit_t f);
    /*verilator no_inline_task*/
    int corner_a = (f.d != 0) ? CORNER_UR : CORNER_UL;
    int corner_b = (f.d != 0) ? CORNER_LL : CORNER_LR;
    int bit_pos = pos;
    int xa, ya, xb, yb;
    for (int u = 0; u < n * n; u++) begin
      if (is_ref_pixel(n, f.d, u)) continue;
      xa = frame_i(n, corner_a, u % n);
      ya = frame_j(n, corner_a, u / n);
      xb = frame_i(n, corner_b, u % n);
      yb = frame_j(n, corner_b, u / n);
      if (xa < f.a[ya]) pay[bit_pos] = corr_bit(z, n, corner_a, xa, ya, f.dx_a, f.dy_a);
      else pay[bit_pos] = corr_bit(z, n, corner_b, xb, yb, f.dx_b, f.dy_b);
      bit_pos++;
    end
  endfunction

  // Section 8.2: 26-bit tile break-point field
  function automatic logic [25:0] tile_bp_encode(rows_t a);
    /*verilator no_inline_task*/
    logic [25:0] bp = '0;
    int g;
    if (a[0] <= 7) begin
      for (int k = 0; k < 8; k++) bp[3*k+1+:3] = a[k][2:0];
    end else begin
      bp[0] = 1'b1;
      for (int k = 0; k < 8; k++) begin
        g = 0;
        for (int y = 0; y < 8; y++) if (a[y] > k) g++;
        bp[3*k+1+:3] = 3'(g - 1);
      end
    end
    return bp;
  endfunction

  // Section 8.1: subtile sequences in ascending lexicographic order
  function automatic int subtile_bp_index(rows_t a);
    /*verilator no_inline_task*/
    int index = 0;
    for (int a0 = 0; a0 <= 4; a0++)
    for (int a1 = 0; a1 <= a0; a1++)
    for (int a2 = 0; a2 <= a1; a2++)
    for (int a3 = 0; a3 <= a2; a3++) begin
      if (a0 == a[0] && a1 == a[1] && a2 == a[2] && a3 == a[3]) return index;
      index++;
    end
    return -1;
  endfunction

  function automatic rows_t subtile_bp_sequence(int index);
    /*verilator no_inline_task*/
    rows_t a;
    int i = 0;
    for (int y = 0; y < 8; y++) a[y] = 0;
    for (int a0 = 0; a0 <= 4; a0++)
    for (int a1 = 0; a1 <= a0; a1++)
    for (int a2 = 0; a2 <= a1; a2++)
    for (int a3 = 0; a3 <= a2; a3++) begin
      if (i == index) begin
        a[0] = a0;
        a[1] = a1;
        a[2] = a2;
        a[3] = a3;
      end
      i++;
    end
    return a;
  endfunction

  // ===========================================================================
  // Compressor
  // ===========================================================================

  function automatic bit d24_upper_zero(zblock_t blk, logic [1:0] fmt);
    /*verilator no_inline_task*/
    if (fmt != `THB_ZFMT_D24) return 1'b1;
    for (int p = 0; p < 64; p++) if (get_raster(blk, fmt, p) >> 24 != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit try_clear(zblock_t blk, logic [1:0] fmt, logic [31:0] clear);
    /*verilator no_inline_task*/
    for (int p = 0; p < pixel_count(fmt); p++) begin
      if (fmt == `THB_ZFMT_D16) begin
        if (get_raster(blk, fmt, p) != longint'(clear[15:0])) return 1'b0;
      end else if (get_raster(blk, fmt, p) != longint'(clear)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit try_p1_8x8(zblock_t blk, logic [1:0] fmt, ref zblock_t pay);
    /*verilator no_inline_task*/
    int w = value_width(fmt);
    for (int h = 0; h < half_count(fmt); h++) begin
      region_t  z = get_region(blk, fmt, 8 * h, 0, 8);
      one_fit_t f = fit_one(z, 8, w, 24, 20);
      if (!f.ok) return 1'b0;
      put_one(pay, 128 * h, z, 8, f, 24, 20);
    end
    return 1'b1;
  endfunction

  function automatic bit try_p2_8x8(zblock_t blk, logic [1:0] fmt, ref zblock_t pay);
    /*verilator no_inline_task*/
    int w = value_width(fmt);
    int pos;
    for (int h = 0; h < half_count(fmt); h++) begin
      region_t  z = get_region(blk, fmt, 8 * h, 0, 8);
      two_fit_t f = fit_two(z, 8, w, 0, 22, 21, 15);
      if (!f.ok) f = fit_two(z, 8, w, 1, 22, 21, 15);
      if (!f.ok) return 1'b0;
      pos = 256 * h;
      pay[pos] = f.d[0];
      put_field(pay, pos + 1, 26, longint'(tile_bp_encode(f.a)));
      put_field(pay, pos + 27, 22, f.ref_a);
      put_field(pay, pos + 49, 21, f.ref_b);
      put_field(pay, pos + 70, 15, f.dx_a);
      put_field(pay, pos + 85, 15, f.dy_a);
      put_field(pay, pos + 100, 15, f.dx_b);
      put_field(pay, pos + 115, 15, f.dy_b);
      put_two_corr(pay, pos + 130, z, 8, f);
    end
    return 1'b1;
  endfunction

  function automatic int subtile_x(int t);
    /*verilator no_inline_task*/
    return 8 * (t / 4) + 4 * (t % 2);
  endfunction

  function automatic int subtile_y(int t);
    /*verilator no_inline_task*/
    return 4 * ((t % 4) / 2);
  endfunction

  function automatic bit try_p1_4x4(zblock_t blk, logic [1:0] fmt, ref zblock_t pay);
    /*verilator no_inline_task*/
    int w = value_width(fmt);
    for (int t = 0; t < 4 * half_count(fmt); t++) begin
      region_t  z = get_region(blk, fmt, subtile_x(t), subtile_y(t), 4);
      one_fit_t f = fit_one(z, 4, w, 21, 14);
      if (!f.ok) return 1'b0;
      put_one(pay, 64 * t, z, 4, f, 21, 14);
    end
    return 1'b1;
  endfunction

  function automatic bit try_px_4x4(zblock_t blk, logic [1:0] fmt, ref zblock_t pay);
    /*verilator no_inline_task*/
    int w = value_width(fmt);
    int pos;
    for (int t = 0; t < 4 * half_count(fmt); t++) begin
      region_t  z = get_region(blk, fmt, subtile_x(t), subtile_y(t), 4);
      one_fit_t f1 = fit_one(z, 4, w, 21, 14);
      two_fit_t f2;
      pos = 128 * t;
      if (f1.ok) begin
        put_field(pay, pos, 7, 127);
        put_one(pay, pos + 7, z, 4, f1, 21, 14);
        continue;
      end
      f2 = fit_two(z, 4, w, 0, 23, 23, 15);
      if (!f2.ok) f2 = fit_two(z, 4, w, 1, 23, 23, 15);
      if (!f2.ok) return 1'b0;
      put_field(pay, pos, 7, longint'(subtile_bp_index(f2.a)));
      pay[pos+7] = f2.d[0];
      put_field(pay, pos + 8, 23, f2.ref_a);
      put_field(pay, pos + 31, 23, f2.ref_b);
      put_field(pay, pos + 54, 15, f2.dx_a);
      put_field(pay, pos + 69, 15, f2.dy_a);
      put_field(pay, pos + 84, 15, f2.dx_b);
      put_field(pay, pos + 99, 15, f2.dy_b);
      put_two_corr(pay, pos + 114, z, 4, f2);
    end
    return 1'b1;
  endfunction

  // Section 6
  function automatic bit try_ofs(zblock_t blk, logic [1:0] fmt, int n, ref zblock_t pay);
    /*verilator no_inline_task*/
    int w = value_width(fmt);
    longint zmin, zmax, z;
    longint lim = longint'(1) << (n - 1);
    zmin = longint'(get_raster(blk, fmt, 0));
    zmax = zmin;
    for (int p = 1; p < pixel_count(fmt); p++) begin
      z = longint'(get_raster(blk, fmt, p));
      if (z < zmin) zmin = z;
      if (z > zmax) zmax = z;
    end
    put_field(pay, 0, w, zmin);
    put_field(pay, w, w, zmax);
    for (int p = 0; p < pixel_count(fmt); p++) begin
      z = longint'(get_raster(blk, fmt, p));
      if (z - zmin < lim) put_field(pay, 2 * w + n * p, n, z - zmin);
      else if (zmax - z < lim) put_field(pay, 2 * w + n * p, n, lim | (zmax - z));
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic zenc_t encode(zblock_t blk, logic [1:0] fmt, logic [31:0] clear,
                                   logic [7:0] poison);
    /*verilator no_inline_task*/
    zenc_t   r;
    zblock_t pay;
    bit      planes;
    r.poison  = '0;
    r.payload = '0;

    // Poisoned or unknown format
    if (poison != 0 || fmt == 2'd3) begin
      r.code    = `THB_ZCODE_RAW;
      r.sectors = 4'd8;
      r.payload = blk;
      r.poison  = poison;
      return r;
    end

    // Preference order
    r.code = `THB_ZCODE_RAW;
    planes = fmt != `THB_ZFMT_D32F && d24_upper_zero(blk, fmt);
    pay = '0;
    if (try_clear(blk, fmt, clear)) r.code = `THB_ZCODE_CLEAR;
    else if (planes && try_p1_8x8(blk, fmt, pay)) r.code = `THB_ZCODE_P1_8X8;
    else begin
      pay = '0;
      if (planes && try_p2_8x8(blk, fmt, pay)) r.code = `THB_ZCODE_P2_8X8;
      else begin
        pay = '0;
        if (planes && try_p1_4x4(blk, fmt, pay)) r.code = `THB_ZCODE_P1_4X4;
        else begin
          pay = '0;
          if (planes && try_px_4x4(blk, fmt, pay)) r.code = `THB_ZCODE_PX_4X4;
          else begin
            pay = '0;
            if (d24_upper_zero(blk, fmt) && try_ofs(blk, fmt, 12, pay)) r.code = `THB_ZCODE_OFS12;
            else begin
              pay = '0;
              if (fmt != `THB_ZFMT_D16 && d24_upper_zero(blk, fmt) && try_ofs(blk, fmt, 16, pay))
                r.code = `THB_ZCODE_OFS16;
              else pay = blk;
            end
          end
        end
      end
    end
    r.sectors = 4'(code_sectors(r.code, fmt));
    if (r.code != `THB_ZCODE_CLEAR) r.payload = pay;
    return r;
  endfunction

  // ===========================================================================
  // Decompressor
  // ===========================================================================

  // Payload bits that the layout of a code covers
  function automatic zblock_t layout_mask(logic [3:0] code, logic [1:0] fmt, zblock_t pay);
    /*verilator no_inline_task*/
    zblock_t m = '0;
    int w = value_width(fmt);
    case (code)
      `THB_ZCODE_RAW: m = '1;
      `THB_ZCODE_P1_8X8: for (int h = 0; h < half_count(fmt); h++) m[128*h+:127] = '1;
      `THB_ZCODE_P2_8X8: for (int h = 0; h < half_count(fmt); h++) m[256*h+:192] = '1;
      `THB_ZCODE_P1_4X4: for (int t = 0; t < 4 * half_count(fmt); t++) m[64*t+:64] = '1;
      `THB_ZCODE_PX_4X4:
      for (int t = 0; t < 4 * half_count(fmt); t++) begin
        if (pay[128*t+:7] == 7'd127) m[128*t+:71] = '1;
        else m[128*t+:128] = '1;
      end
      `THB_ZCODE_OFS12: for (int b = 0; b < 2 * w + 12 * pixel_count(fmt); b++) m[b] = 1'b1;
      `THB_ZCODE_OFS16: for (int b = 0; b < 2 * w + 16 * pixel_count(fmt); b++) m[b] = 1'b1;
      default: m = '0;
    endcase
    return m;
  endfunction

  // Reference field read back, with item 3 for a D16 field wider than W
  function automatic longint read_ref(zblock_t pay, int pos, int f, int w, ref logic [6:0] items);
    /*verilator no_inline_task*/
    longint unsigned v = get_field(pay, pos, f);
    if (f > w && (v >> w) != 0) items[3] = 1'b1;
    if (f < w) v = v | (((longint'(1) << (w - f)) - 1) << f);
    return longint'(v);
  endfunction

  // Rebuild one plane over count[] of corner k's frame into the block
  function automatic void rebuild(
      ref zblock_t blk, ref logic [6:0] items, input logic [1:0] fmt, input int x0, input int y0,
      input int n, input int k, input rows_t count, input longint refv, input longint dx,
      input longint dy, input zblock_t pay, input int cpos, input int d, input bit two);
    /*verilator no_inline_task*/
    longint col, v, lim;
    int i, j, u, bit_pos, refs;
    lim = (longint'(1) << value_width(fmt)) - 1;
    col = refv;
    for (int y = 0; y < n; y++) begin
      if (count[y] == 0) break;
      for (int x = 0; x < count[y]; x++) begin
        i = frame_i(n, k, x);
        j = frame_j(n, k, y);
        u = n * j + i;
        refs = 0;
        for (int q = 0; q < u; q++) if (two ? is_ref_pixel(n, d, q) : q == 0) refs++;
        bit_pos = cpos + u - refs;
        if (x == 0) begin
          if (y >= 1) col = col + dy + longint'(pay[bit_pos]);
          v = col;
        end else v = v + dx + longint'(pay[bit_pos]);
        if (v < 0 || v > lim) items[5] = 1'b1;
        set_word(blk, fmt, x0 + i, y0 + j, longint'(v[31:0]));
      end
    end
  endfunction

  function automatic void decode_one(ref zblock_t blk, ref logic [6:0] items, input logic [1:0] fmt,
                                     input zblock_t pay, input int pos, input int x0, input int y0,
                                     input int n, input int ref_w, input int diff_w);
    /*verilator no_inline_task*/
    rows_t  full;
    longint refv = read_ref(pay, pos, ref_w, value_width(fmt), items);
    longint dx = get_signed(pay, pos + ref_w, diff_w);
    longint dy = get_signed(pay, pos + ref_w + diff_w, diff_w);
    for (int y = 0; y < 8; y++) full[y] = n;
    rebuild(blk, items, fmt, x0, y0, n, CORNER_UL, full, refv, dx, dy, pay,
            pos + ref_w + 2 * diff_w, 0, 1'b0);
  endfunction

  // Both planes of a two-plane record, given its partition
  function automatic void decode_two(ref zblock_t blk, ref logic [6:0] items, input logic [1:0] fmt,
                                     input zblock_t pay, input int x0, input int y0, input int n,
                                     input int d, input rows_t a, input longint ref_a,
                                     input longint ref_b, input longint dx_a, input longint dy_a,
                                     input longint dx_b, input longint dy_b, input int cpos);
    /*verilator no_inline_task*/
    rows_t count_b;
    for (int y = 0; y < 8; y++) count_b[y] = (y < n) ? n - a[n-1-y] : 0;
    rebuild(blk, items, fmt, x0, y0, n, (d != 0) ? CORNER_UR : CORNER_UL, a, ref_a, dx_a, dy_a, pay,
            cpos, d, 1'b1);
    rebuild(blk, items, fmt, x0, y0, n, (d != 0) ? CORNER_LL : CORNER_LR, count_b, ref_b, dx_b,
            dy_b, pay, cpos, d, 1'b1);
  endfunction

  // Section 8.2 read back, with items 3 and 4
  function automatic bit tile_bp_decode(logic [25:0] bp, ref logic [6:0] items, output rows_t a);
    /*verilator no_inline_task*/
    int e[8];
    bit ok = 1;
    for (int k = 0; k < 8; k++) e[k] = int'(bp[3*k+1+:3]);
    if (bp[25]) items[3] = 1'b1;
    for (int k = 0; k < 7; k++) if (e[k+1] > e[k]) ok = 0;
    if (!bp[0] && e[0] < 1) ok = 0;
    if (bp[0] && e[7] > 6) ok = 0;
    for (int y = 0; y < 8; y++) begin
      if (!bp[0]) a[y] = e[y];
      else begin
        a[y] = 0;
        for (int k = 0; k < 8; k++) if (e[k] + 1 > y) a[y]++;
      end
    end
    if (!ok) items[4] = 1'b1;
    return ok;
  endfunction

  function automatic zdec_t decode(logic [3:0] code, logic [1:0] fmt, logic [31:0] clear,
                                   zblock_t payload, logic [7:0] poison);
    /*verilator no_inline_task*/
    zdec_t r;
    zblock_t pay = '0;
    zblock_t blk = '0;
    zblock_t pad;
    logic [6:0] items = '0;
    int k = code_sectors(code, fmt);
    int w = value_width(fmt);
    int n, pos, index;
    rows_t a;
    longint zmin, zmax, distance, v;

    // Items 1 and 2
    if (!code_valid(code, fmt) || code == `THB_ZCODE_POISON) items[1] = 1'b1;
    for (int s = 0; s < k; s++) if (poison[s]) items[2] = 1'b1;
    for (int s = 0; s < k; s++) pay[256*s+:256] = payload[256*s+:256];

    // Item 3: padding
    pad = ~layout_mask(code, fmt, pay);
    for (int b = 256 * k; b < 2048; b++) pad[b] = 1'b0;
    if (!items[1] && (pay & pad) != 0) items[3] = 1'b1;

    if (!items[1]) begin
      case (code)
        `THB_ZCODE_RAW: blk = pay;
        `THB_ZCODE_CLEAR:
        for (int p = 0; p < pixel_count(fmt); p++) set_raster(blk, fmt, p, longint'(clear));
        `THB_ZCODE_P1_8X8:
        for (int h = 0; h < half_count(fmt); h++)
        decode_one(blk, items, fmt, pay, 128 * h, 8 * h, 0, 8, 24, 20);
        `THB_ZCODE_P2_8X8:
        for (int h = 0; h < half_count(fmt); h++) begin
          pos = 256 * h;
          if (tile_bp_decode(26'(get_field(pay, pos + 1, 26)), items, a))
            decode_two(blk, items, fmt, pay, 8 * h, 0, 8, int'(pay[pos]), a, read_ref(
                       pay, pos + 27, 22, w, items), read_ref(pay, pos + 49, 21, w, items),
                       get_signed(pay, pos + 70, 15), get_signed(pay, pos + 85, 15), get_signed(
                       pay, pos + 100, 15), get_signed(pay, pos + 115, 15), pos + 130);
        end
        `THB_ZCODE_P1_4X4:
        for (int t = 0; t < 4 * half_count(fmt); t++)
        decode_one(blk, items, fmt, pay, 64 * t, subtile_x(t), subtile_y(t), 4, 21, 14);
        `THB_ZCODE_PX_4X4:
        for (int t = 0; t < 4 * half_count(fmt); t++) begin
          pos   = 128 * t;
          index = int'(get_field(pay, pos, 7));
          if (index == 127)
            decode_one(blk, items, fmt, pay, pos + 7, subtile_x(t), subtile_y(t), 4, 21, 14);
          else if (index >= 1 && index <= 68)
            decode_two(blk, items, fmt, pay, subtile_x(t), subtile_y(t), 4, int'(pay[pos+7]),
                       subtile_bp_sequence(index), read_ref(pay, pos + 8, 23, w, items), read_ref(
                       pay, pos + 31, 23, w, items), get_signed(pay, pos + 54, 15), get_signed(
                       pay, pos + 69, 15), get_signed(pay, pos + 84, 15), get_signed(
                       pay, pos + 99, 15), pos + 114);
          else items[4] = 1'b1;
        end
        `THB_ZCODE_OFS12, `THB_ZCODE_OFS16: begin
          n = (code == `THB_ZCODE_OFS12) ? 12 : 16;
          zmin = longint'(get_field(pay, 0, w));
          zmax = longint'(get_field(pay, w, w));
          if (zmin > zmax) items[6] = 1'b1;
          for (int p = 0; p < pixel_count(fmt); p++) begin
            distance = longint'(get_field(pay, 2 * w + n * p, n - 1));
            v = pay[2*w+n*p+n-1] ? zmax - distance : zmin + distance;
            if (v < zmin || v > zmax) items[6] = 1'b1;
            set_raster(blk, fmt, p, longint'(v[31:0]));
          end
        end
        default: ;
      endcase
    end

    r.items = items;
    r.fail  = items != 0;
    r.block = r.fail ? '0 : blk;
    return r;
  endfunction

  // ===========================================================================
  // Beats and bytes
  // ===========================================================================

  function automatic zbeat_t beat_of(zblock_t blk, int b);
    /*verilator no_inline_task*/
    return blk[512*b+:512];
  endfunction

  function automatic logic [7:0] byte_of(zblock_t blk, int index);
    /*verilator no_inline_task*/
    return blk[8*index+:8];
  endfunction

  function automatic string block_hex(zblock_t blk);
    /*verilator no_inline_task*/
    string s = "";
    for (int r = 0; r < 8; r++) begin
      for (int c = 31; c >= 0; c--) s = {s, $sformatf("%02h", blk[8*(32*r+c)+:8])};
      s = {s, "\n"};
    end
    return s;
  endfunction

endpackage
