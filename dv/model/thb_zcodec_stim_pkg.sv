// =============================================================================
// thb_zcodec_stim_pkg.sv
// Depth codec test blocks and corrupted payloads
// =============================================================================

`include "thb_defs.vh"

package thb_zcodec_stim_pkg;

  import thb_zcodec_ref_pkg::*;
  import thb_zraster_pkg::*;

  // ===========================================================================
  // Cases
  // ===========================================================================

  typedef enum int {
    KIND_RASTER,
    KIND_CLEAR,
    KIND_CONSTANT,
    KIND_PLANE,
    KIND_TWO_PLANE,
    KIND_DIAGONAL,
    KIND_D16_JUMP,
    KIND_FLOAT,
    KIND_NOISE,
    KIND_LIMIT_IN,
    KIND_LIMIT_OUT,
    KIND_POISON,
    KIND_FORMAT3,
    KIND_COUNT
  } kind_t;

  // allow: codes the case was built to reach, 0 for any
  typedef struct {
    zblock_t     block;
    logic [1:0]  fmt;
    logic [31:0] clear;
    logic [7:0]  poison;
    kind_t       kind;
    logic [15:0] allow;
    int          want_d;
    string       name;
  } zcase_t;

  zcase_t cases[$];

  function automatic string kind_name(kind_t k);
    /*verilator no_inline_task*/
    case (k)
      KIND_RASTER:    return "raster";
      KIND_CLEAR:     return "clear";
      KIND_CONSTANT:  return "constant";
      KIND_PLANE:     return "plane";
      KIND_TWO_PLANE: return "two-plane";
      KIND_DIAGONAL:  return "corner-edge";
      KIND_D16_JUMP:  return "d16-jump";
      KIND_FLOAT:     return "d32f-pattern";
      KIND_NOISE:     return "noise";
      KIND_LIMIT_IN:  return "limit-in";
      KIND_LIMIT_OUT: return "limit-out";
      KIND_POISON:    return "poison";
      KIND_FORMAT3:   return "format3";
      default:        return "?";
    endcase
  endfunction

  function automatic logic [15:0] code_bit(logic [3:0] code);
    /*verilator no_inline_task*/
    return 16'(1) << code;
  endfunction

  function automatic void add_case(zblock_t blk, logic [1:0] fmt, logic [31:0] clear, kind_t kind,
                                   logic [15:0] allow, string name, int want_d, logic [7:0] poison);
    zcase_t c;
    c.block = blk;
    c.fmt = fmt;
    c.clear = clear;
    c.poison = poison;
    c.kind = kind;
    c.allow = allow;
    c.want_d = want_d;
    c.name = name;
    cases.push_back(c);
  endfunction

  function automatic void add(zblock_t blk, logic [1:0] fmt, logic [31:0] clear, kind_t kind,
                              logic [15:0] allow, string name);
    add_case(blk, fmt, clear, kind, allow, name, -1, 8'h00);
  endfunction

  // A clear value that no plane or offset block will meet by chance
  function automatic logic [31:0] far_clear(logic [1:0] fmt);
    /*verilator no_inline_task*/
    return (fmt == `THB_ZFMT_D32F) ? 32'h3F80_0000 : (fmt == `THB_ZFMT_D24) ? 32'h00FF_FFFF :
        32'hFFFF_FFFF;
  endfunction

  function automatic longint unsigned rand64();
    /*verilator no_inline_task*/
    return {$urandom, $urandom};
  endfunction

  // ===========================================================================
  // Painting
  // ===========================================================================

  // Plane floor(ref + gx*x + gy*y) in corner k's frame of the region at (x0, y0)
  function automatic void paint_plane(
      ref zblock_t blk, input logic [1:0] fmt, input int x0, input int y0, input int n, input int k,
      input longint ref_fixed, input longint gx, input longint gy, input rows_t count);
    /*verilator no_inline_task*/
    longint v;
    for (int y = 0; y < n; y++)
    for (int x = 0; x < count[y]; x++) begin
      v = (ref_fixed + gx * x + gy * y) >>> FRAC;
      set_word(blk, fmt, x0 + frame_i(n, k, x), y0 + frame_j(n, k, y), longint'(v));
    end
  endfunction

  function automatic rows_t full_rows(int n);
    /*verilator no_inline_task*/
    rows_t r;
    for (int y = 0; y < 8; y++) r[y] = n;
    return r;
  endfunction

  // Gradient in FRAC fraction bits with magnitude below limit pixels per step
  function automatic longint rand_gradient(longint limit);
    /*verilator no_inline_task*/
    longint g = longint'($urandom_range(0, 32'hFFFF_FFFF)) % (limit << FRAC);
    return ($urandom_range(0, 1) == 1) ? -g : g;
  endfunction

  // Reference in FRAC fraction bits, far enough from both ends for n steps of g
  function automatic longint safe_ref(logic [1:0] fmt, int n, longint gx, longint gy, longint low);
    /*verilator no_inline_task*/
    longint top = (fmt == `THB_ZFMT_D16) ? 65535 : 16777215;
    longint span = ((gx < 0 ? -gx : gx) + (gy < 0 ? -gy : gy)) * (n - 1) / (longint'(1) << FRAC)
        + 2;
    longint lo = low + ((gx < 0 ? -gx : gx) + (gy < 0 ? -gy : gy)) * (n - 1) / (longint'(1) << FRAC)
        + 2;
    longint hi = top - span;
    if (hi < lo) return lo << FRAC;
    return (lo + longint'({$urandom} % (hi - lo + 1))) << FRAC;
  endfunction

  function automatic longint rand_range(longint lo, longint hi);
    /*verilator no_inline_task*/
    return lo + longint'(rand64() % longint'(hi - lo + 1));
  endfunction

  // Random monotone partition with A's and B's reference pixels in place
  function automatic rows_t rand_partition(int n);
    /*verilator no_inline_task*/
    rows_t a;
    int run = n;
    for (int y = 0; y < 8; y++) a[y] = 0;
    for (int j = 0; j < n; j++) begin
      a[j] = $urandom_range(0, run);
      if (j == 0 && a[j] < 2) a[j] = 2;
      if (j == n - 1 && a[j] > n - 1) a[j] = n - 1;
      run = a[j];
    end
    return a;
  endfunction

  // Two planes of corners (UL, LR) for d = 0 or (UR, LL) for d = 1
  function automatic void paint_two(ref zblock_t blk, input logic [1:0] fmt, input int x0,
                                    input int y0, input int n, input int d, input rows_t a,
                                    input longint ref_a, input longint gxa, input longint gya,
                                    input longint ref_b, input longint gxb, input longint gyb);
    /*verilator no_inline_task*/
    rows_t count_b;
    for (int y = 0; y < 8; y++) count_b[y] = (y < n) ? n - a[n-1-y] : 0;
    paint_plane(blk, fmt, x0, y0, n, (d != 0) ? CORNER_UR : CORNER_UL, ref_a, gxa, gya, a);
    paint_plane(blk, fmt, x0, y0, n, (d != 0) ? CORNER_LL : CORNER_LR, ref_b, gxb, gyb, count_b);
  endfunction

  // ===========================================================================
  // Directed blocks
  // ===========================================================================

  function automatic void add_clears(logic [1:0] fmt);
    zblock_t blk;
    logic [31:0] clear;
    for (int r = 0; r < 4; r++) begin
      clear = $urandom;
      if (fmt == `THB_ZFMT_D24 && r < 2) clear[31:24] = 0;
      blk = '0;
      for (int p = 0; p < pixel_count(fmt); p++) set_raster(blk, fmt, p, longint'(clear));
      add(blk, fmt, clear, KIND_CLEAR, code_bit(`THB_ZCODE_CLEAR), "clear");

      // One pixel off, so not CLEAR
      set_raster(blk, fmt, $urandom_range(0, pixel_count(fmt) - 1), longint'(clear ^ 32'h1));
      add(blk, fmt, clear, KIND_CLEAR, ~code_bit(`THB_ZCODE_CLEAR), "clear-one-off");
    end

    // D16 compares the low half only
    if (fmt == `THB_ZFMT_D16) begin
      blk = '0;
      for (int p = 0; p < 128; p++) set_raster(blk, fmt, p, 64'h1234);
      add(blk, fmt, 32'hABCD_1234, KIND_CLEAR, code_bit(`THB_ZCODE_CLEAR), "clear-d16-upper");
    end
  endfunction

  function automatic void add_constants(logic [1:0] fmt);
    zblock_t blk;
    longint unsigned v;
    for (int r = 0; r < 4; r++) begin
      v = (fmt == `THB_ZFMT_D16) ? $urandom_range(0, 65535) : (fmt == `THB_ZFMT_D24) ?
          $urandom_range(0, 24'hFF_FFFF) : $urandom;
      if (r == 0) v = 0;
      blk = '0;
      for (int p = 0; p < pixel_count(fmt); p++) set_raster(blk, fmt, p, v);
      add(blk, fmt, far_clear(fmt) ^ 32'h5, KIND_CONSTANT, (fmt == `THB_ZFMT_D32F) ? code_bit(
          `THB_ZCODE_OFS12) : code_bit(`THB_ZCODE_P1_8X8), "constant");
    end

    // A stencil byte keeps D24 raw unless it is the clear value
    if (fmt == `THB_ZFMT_D24) begin
      blk = '0;
      for (int p = 0; p < 64; p++) set_raster(blk, fmt, p, 64'h0100_0000 | longint'(p));
      add(blk, fmt, 32'h0, KIND_CONSTANT, code_bit(`THB_ZCODE_RAW), "d24-upper-byte");
    end
  endfunction

  // One plane over the block, grown from corner k of every tile
  function automatic void add_planes(logic [1:0] fmt);
    zblock_t blk;
    longint gx, gy, r0;
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < 6; r++) begin
        gx  = rand_gradient((r < 3) ? 4 : 2000);
        gy  = rand_gradient((r < 3) ? 4 : 2000);
        blk = '0;
        for (int h = 0; h < half_count(fmt); h++) begin
          r0 = safe_ref(fmt, 8, gx, gy, (fmt == `THB_ZFMT_D24 && r % 2 == 1) ? 24'hE0_0000 : 0);
          paint_plane(blk, fmt, 8 * h, 0, 8, k, r0, gx, gy, full_rows(8));
        end
        add(blk, fmt, far_clear(fmt), KIND_PLANE, code_bit(`THB_ZCODE_P1_8X8), $sformatf(
            "plane-corner%0d", k));
      end

      // Subtile planes with their own references
      for (int r = 0; r < 4; r++) begin
        blk = '0;
        for (int t = 0; t < 4 * half_count(fmt); t++) begin
          gx = rand_gradient(200);
          gy = rand_gradient(200);
          r0 = safe_ref(fmt, 4, gx, gy, (fmt == `THB_ZFMT_D24) ? 24'hE0_0000 : 0);
          paint_plane(blk, fmt, subtile_x(t), subtile_y(t), 4, k, r0, gx, gy, full_rows(4));
        end
        add(blk, fmt, far_clear(fmt), KIND_PLANE, 0, $sformatf("subtile-planes-corner%0d", k));
      end
    end
  endfunction

  // Two planes per tile or subtile on random monotone partitions
  function automatic void add_two_planes(logic [1:0] fmt);
    zblock_t blk;
    rows_t   a;
    longint gxa, gya, gxb, gyb, ra, rb, low_a, low_b;
    for (int n = 4; n <= 8; n += 4) begin
      for (int r = 0; r < 12; r++) begin
        blk = '0;
        for (int t = 0; t < ((n == 8) ? 1 : 4) * half_count(fmt); t++) begin
          int x0 = (n == 8) ? 8 * t : subtile_x(t);
          int y0 = (n == 8) ? 0 : subtile_y(t);
          int d = $urandom_range(0, 1);
          a = rand_partition(n);
          gxa = rand_gradient(8);
          gya = rand_gradient(8);
          gxb = rand_gradient(8);
          gyb = rand_gradient(8);
          low_a = (fmt == `THB_ZFMT_D24) ? ((n == 8) ? 24'hC0_0000 : 24'h80_0000) : 0;
          low_b = (fmt == `THB_ZFMT_D24) ? ((n == 8) ? 24'hE0_0000 : 24'h80_0000) : 0;
          ra = safe_ref(fmt, n, gxa, gya, low_a);
          rb = safe_ref(fmt, n, gxb, gyb, low_b);
          // Keep the planes apart so the edge is not tolerated
          if ((ra > rb ? ra - rb : rb - ra) < (longint'(200) << FRAC))
            rb = ra ^ (longint'(1) << (FRAC + 12));
          paint_two(blk, fmt, x0, y0, n, d, a, ra, gxa, gya, rb, gxb, gyb);
        end
        add(blk, fmt, far_clear(fmt), KIND_TWO_PLANE, 0, $sformatf("two-plane-n%0d", n));
      end
    end
  endfunction

  // Edge through two corners: the main diagonal fits d = 1 only, the other d = 0 only
  function automatic void add_diagonals(logic [1:0] fmt);
    zblock_t blk;
    rows_t a;
    logic [15:0] allow;
    longint ra, rb;
    for (int n = 4; n <= 8; n += 4) begin
      for (int d = 0; d < 2; d++) begin
        for (int r = 0; r < 4; r++) begin
          blk = '0;
          for (int t = 0; t < ((n == 8) ? 1 : 4) * half_count(fmt); t++) begin
            int x0 = (n == 8) ? 8 * t : subtile_x(t);
            int y0 = (n == 8) ? 0 : subtile_y(t);
            for (int j = 0; j < 8; j++) a[j] = (j < n) ? n - j : 0;
            ra = (fmt == `THB_ZFMT_D16) ? 64'd1000 : 64'hE0_1000;
            rb = (fmt == `THB_ZFMT_D16) ? 64'd40000 : 64'hF0_1000;
            if (r % 2 == 1) {ra, rb} = {rb, ra};
            ra = (ra + $urandom_range(0, 255)) << FRAC;
            rb = (rb + $urandom_range(0, 255)) << FRAC;
            paint_two(blk, fmt, x0, y0, n, d, a, ra, rand_gradient(3), rand_gradient(3), rb,
                      rand_gradient(3), rand_gradient(3));
          end
          allow = (n == 8) ? code_bit(`THB_ZCODE_P2_8X8) : code_bit(`THB_ZCODE_PX_4X4);
          add_case(blk, fmt, far_clear(fmt), KIND_DIAGONAL, allow, $sformatf(
                   "corner-edge-n%0d-d%0d", n, d), d, 8'h00);
        end
      end
    end
  endfunction

  // Full-range jumps inside a D16 tile, which wrap to small steps in 16 bits
  function automatic void add_d16_jumps();
    zblock_t blk;
    logic [1:0] fmt = `THB_ZFMT_D16;
    longint v;
    for (int h = 0; h < 2; h++) begin
      for (int r = 0; r < 6; r++) begin
        blk = '0;
        for (int y = 0; y < 8; y++)
        for (int x = 0; x < 16; x++) set_word(blk, fmt, x, y, longint'(100 + x + 16 * y));
        case (r)
          0: for (int x = 0; x < 8; x++) set_word(blk, fmt, 8 * h + x, 0, (x == 0) ? 65535 : x - 1);
          1: for (int x = 0; x < 8; x++) set_word(blk, fmt, 8 * h + x, 0, (x == 0) ? 0 : 65536 - x);
          2: for (int y = 0; y < 8; y++) set_word(blk, fmt, 8 * h, y, (y == 0) ? 65535 : y - 1);
          3:
          for (int y = 0; y < 8; y++)
          for (int x = 0; x < 8; x++) begin
            v = (65530 + x + y) % 65536;
            set_word(blk, fmt, 8 * h + x, y, longint'(v));
          end
          4:
          for (int y = 0; y < 8; y++)
          for (int x = 0; x < 8; x++) set_word(blk, fmt, 8 * h + x, y, (x + y) % 2 ? 65535 : 0);
          default:
          for (int y = 4; y < 8; y++)
          for (int x = 4; x < 8; x++) begin
            v = (65534 + (x - 4) + 2 * (y - 4)) % 65536;
            set_word(blk, fmt, 8 * h + x, y, longint'(v));
          end
        endcase
        add(blk, fmt, far_clear(fmt), KIND_D16_JUMP, (r < 3) ? ~code_bit(`THB_ZCODE_P1_8X8) : 0,
            $sformatf("d16-jump-h%0d-%0d", h, r));
      end
    end
  endfunction

  // D32F patterns taken as unsigned integers
  function automatic void add_floats();
    zblock_t blk;
    logic [1:0] fmt = `THB_ZFMT_D32F;
    logic [31:0] base, v;
    for (int r = 0; r < 24; r++) begin
      blk  = '0;
      base = $urandom;
      case (r % 6)
        0: base[31] = 1'b1;
        1: base = 32'h7FC0_0000 | ($urandom & 32'h003F_FFFF);
        2: base = 32'h7FFF_FF00;
        3: base = 32'h0000_0000;
        default: ;
      endcase
      for (int p = 0; p < 64; p++) begin
        case (r % 6)
          2: v = base + $urandom_range(0, 511);
          3: v = (p % 3 == 0) ? 32'h8000_0000 : $urandom_range(0, 15);
          4: v = base + $urandom_range(0, 40000);
          5: v = $urandom;
          default: v = base + $urandom_range(0, 4000);
        endcase
        set_raster(blk, fmt, p, longint'(v));
      end
      add(blk, fmt, far_clear(fmt), KIND_FLOAT, 0, $sformatf("d32f-pattern-%0d", r % 6));
    end

    // Special values as a clear and as constants
    for (int s = 0; s < 5; s++) begin
      v = (s == 0) ? 32'h8000_0000 : (s == 1) ? 32'h7F80_0000 : (s == 2) ? 32'hFF80_0000 :
          (s == 3) ? 32'h7FC0_0001 : 32'h0000_0001;
      blk = '0;
      for (int p = 0; p < 64; p++) set_raster(blk, fmt, p, longint'(v));
      add(blk, fmt, v, KIND_FLOAT, code_bit(`THB_ZCODE_CLEAR), "d32f-special-clear");
      add(blk, fmt, 32'h3F80_0000, KIND_FLOAT, code_bit(`THB_ZCODE_OFS12), "d32f-special-const");
    end
  endfunction

  function automatic void add_noise(logic [1:0] fmt);
    zblock_t blk;
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 64; i++) blk[32*i+:32] = $urandom;
      if (fmt == `THB_ZFMT_D24 && r % 2 == 0)
        for (int p = 0; p < 64; p++) set_raster(blk, fmt, p, get_raster(blk, fmt, p) & 24'hFF_FFFF);
      add(blk, fmt, far_clear(fmt), KIND_NOISE, code_bit(`THB_ZCODE_RAW), "noise");
    end
  endfunction

  // Offsets: every pixel within 2^(n-1)-1 of zmin or zmax, one pixel on the limit
  function automatic void add_offset_limits(logic [1:0] fmt, int n, bit outside);
    zblock_t blk;
    longint lim = (longint'(1) << (n - 1)) - 1;
    longint range_top = (fmt == `THB_ZFMT_D16) ? 65535 : (fmt == `THB_ZFMT_D24) ? 16777215 :
        4294967295;
    longint span, zmin, v;
    int edge_pixel;
    for (int r = 0; r < 2; r++) begin
      span = outside ? 3 * lim : lim + 1 + longint'($urandom_range(0, 1000));
      if (fmt == `THB_ZFMT_D16 && n == 12) span = outside ? 5000 : 3000;
      zmin = rand_range(0, range_top - span);
      blk  = '0;
      for (int p = 0; p < pixel_count(fmt); p++) begin
        v = ($urandom_range(0, 1) == 1) ? zmin + rand_range(0, lim) :
            zmin + span - rand_range(0, lim);
        set_raster(blk, fmt, p, v);
      end
      set_raster(blk, fmt, 0, zmin);
      set_raster(blk, fmt, 1, zmin + span);
      edge_pixel = $urandom_range(2, pixel_count(fmt) - 1);
      if (r == 0) set_raster(blk, fmt, edge_pixel, zmin + lim + (outside ? 1 : 0));
      else set_raster(blk, fmt, edge_pixel, zmin + span - lim - (outside ? 1 : 0));
      add(blk, fmt, far_clear(fmt), outside ? KIND_LIMIT_OUT : KIND_LIMIT_IN, outside ? ~code_bit(
          (n == 12) ? `THB_ZCODE_OFS12 : `THB_ZCODE_OFS16) : code_bit(
          (n == 12) ? `THB_ZCODE_OFS12 : `THB_ZCODE_OFS16), $sformatf(
          "ofs%0d-%s-%s", n, (r == 0) ? "low" : "high", outside ? "out" : "in"));
    end
  endfunction

  // Largest differentials of each plane field, one step inside and outside
  function automatic void add_plane_limits(logic [1:0] fmt);
    zblock_t blk;
    longint g, r0, top;
    rows_t a;
    top = (fmt == `THB_ZFMT_D16) ? 65535 : 16777215;

    // P1_8X8: 20-bit differentials, reachable in D24 only
    if (fmt == `THB_ZFMT_D24) begin
      for (int c = 0; c < 8; c++) begin
        g = (c % 2 == 0) ? 524287 : -524288;
        if (c >= 4) g = (g > 0) ? g + 1 : g - 1;
        blk = '0;
        r0  = (g > 0) ? 0 : top;
        if (c % 4 < 2)
          paint_plane(blk, fmt, 0, 0, 8, CORNER_UL, r0 << FRAC, g << FRAC, 0, full_rows(8));
        else paint_plane(blk, fmt, 0, 0, 8, CORNER_UL, r0 << FRAC, 0, g << FRAC, full_rows(8));
        add(blk, fmt, far_clear(fmt), (c < 4) ? KIND_LIMIT_IN : KIND_LIMIT_OUT, (c < 4) ? code_bit(
            `THB_ZCODE_P1_8X8) : code_bit(`THB_ZCODE_RAW), $sformatf("p1-8x8-diff-%0d", g));
      end
    end

    // P1_4X4 14-bit, then the 15-bit two-plane slot
    for (int c = 0; c < 8; c++) begin
      longint base;
      g = (c % 2 == 0) ? 8191 : -8192;
      if (c >= 4) g = (g > 0) ? g + 1 : g - 1;
      blk = '0;
      for (int t = 0; t < 4 * half_count(fmt); t++) begin
        base = (fmt == `THB_ZFMT_D24) ? 64'hE0_0000 + 64'h4_0000 * t : 64'h0;
        r0   = (g > 0) ? base + 3 * t : top - 3 * t;
        if (fmt == `THB_ZFMT_D16 && g > 0) r0 = 3 * t;
        if (c % 4 < 2)
          paint_plane(blk, fmt, subtile_x(t), subtile_y(t), 4, CORNER_UL, r0 << FRAC, g << FRAC,
                      longint'(t) << FRAC, full_rows(4));
        else
          paint_plane(blk, fmt, subtile_x(t), subtile_y(t), 4, CORNER_UL, r0 << FRAC,
                      longint'(t) << FRAC, g << FRAC, full_rows(4));
      end
      add(blk, fmt, far_clear(fmt), (c < 4) ? KIND_LIMIT_IN : KIND_LIMIT_OUT, (c < 4) ? code_bit(
          `THB_ZCODE_P1_4X4) : code_bit(`THB_ZCODE_PX_4X4), $sformatf("p1-4x4-diff-%0d", g));
    end

    // Two-plane slot: 15-bit differentials of plane A
    for (int c = 0; c < 4; c++) begin
      g = (c % 2 == 0) ? 16383 : -16384;
      if (c >= 2) g = (g > 0) ? g + 1 : g - 1;
      blk = '0;
      for (int t = 0; t < 4 * half_count(fmt); t++) begin
        for (int j = 0; j < 8; j++) a[j] = (j < 4) ? 4 - j : 0;
        r0 = (g > 0) ? ((fmt == `THB_ZFMT_D24) ? 64'h80_0000 : 64'h0) : top;
        paint_two(blk, fmt, subtile_x(t), subtile_y(t), 4, 0, a, r0 << FRAC, g << FRAC, 0,
                  ((g > 0) ? top - 10 : 64'hC0_0000 & top) << FRAC, 64'h3 << FRAC, 64'h1 << FRAC);
      end
      add(blk, fmt, far_clear(fmt), (c < 2) ? KIND_LIMIT_IN : KIND_LIMIT_OUT, (c < 2) ? code_bit(
          `THB_ZCODE_PX_4X4) : ~code_bit(`THB_ZCODE_PX_4X4), $sformatf("px-two-diff-%0d", g));
    end

    // D24 reference fields with implied ones
    if (fmt == `THB_ZFMT_D24) begin
      for (int c = 0; c < 2; c++) begin
        blk = '0;
        for (int t = 0; t < 4; t++) begin
          r0 = (t == 1) ? ((c == 0) ? 64'hE0_0000 : 64'hDF_FFFF) : 64'hE1_0000 + 64'h1_0000 * t;
          paint_plane(blk, fmt, subtile_x(t), subtile_y(t), 4, CORNER_UL, r0 << FRAC,
                      longint'(3 + t) << FRAC, longint'(7 * t) << FRAC, full_rows(4));
        end
        add(blk, fmt, far_clear(fmt), (c == 0) ? KIND_LIMIT_IN : KIND_LIMIT_OUT,
            (c == 0) ? code_bit(`THB_ZCODE_P1_4X4) : code_bit(`THB_ZCODE_PX_4X4),
            (c == 0) ? "p1-4x4-ref-e00000" : "p1-4x4-ref-dfffff");
      end

      // P2_8X8 plane A 22 bits and plane B 21 bits, on an edge that fits d = 0 only
      for (int c = 0; c < 4; c++) begin
        longint ra = (c == 1) ? 64'hBF_FFFF : 64'hC0_0000;
        longint rb = (c == 3) ? 64'hDF_FFFF : 64'hE0_0000;
        blk = '0;
        for (int j = 0; j < 8; j++) a[j] = 8 - j;
        paint_two(blk, fmt, 0, 0, 8, 0, a, ra << FRAC, 64'h2_8000, 64'h1_4000, rb << FRAC,
                  64'h4_0000, 64'h0_C000);
        add_case(blk, fmt, far_clear(fmt), (c % 2 == 0) ? KIND_LIMIT_IN : KIND_LIMIT_OUT,
                 (c % 2 == 0) ? code_bit(`THB_ZCODE_P2_8X8) : ~code_bit(`THB_ZCODE_P2_8X8),
                 $sformatf("p2-8x8-ref-%06h-%06h", ra, rb), (c % 2 == 0) ? 0 : -1, 8'h00);
      end
    end
  endfunction

  // Poisoned sectors force RAW
  function automatic void add_poisoned(logic [1:0] fmt);
    zblock_t blk;
    logic [7:0] poison;
    for (int r = 0; r < 6; r++) begin
      blk = '0;
      for (int p = 0; p < pixel_count(fmt); p++) set_raster(blk, fmt, p, longint'(far_clear(fmt)));
      if (r >= 3) for (int i = 0; i < 64; i++) blk[32*i+:32] = $urandom;
      poison = (r == 0) ? 8'h01 : (r == 1) ? 8'h80 : 8'($urandom_range(1, 255));
      add_case(blk, fmt, far_clear(fmt), KIND_POISON, code_bit(`THB_ZCODE_RAW), "poisoned", -1,
               poison);
    end
  endfunction

  // Every directed case for every format
  function automatic void build_directed();
    zblock_t blk;
    for (int f = 0; f < 3; f++) begin
      logic [1:0] fmt = 2'(f);
      add_clears(fmt);
      add_constants(fmt);
      add_noise(fmt);
      add_poisoned(fmt);
      add_offset_limits(fmt, 12, 0);
      add_offset_limits(fmt, 12, 1);
      if (fmt != `THB_ZFMT_D16) begin
        add_offset_limits(fmt, 16, 0);
        add_offset_limits(fmt, 16, 1);
      end
      if (fmt != `THB_ZFMT_D32F) begin
        add_planes(fmt);
        add_two_planes(fmt);
        add_diagonals(fmt);
        add_plane_limits(fmt);
      end
    end
    add_d16_jumps();
    add_floats();

    // Format 3 is always raw
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < 64; i++) blk[32*i+:32] = (r == 0) ? 32'h0 : $urandom;
      add(blk, 2'd3, 32'h0, KIND_FORMAT3, code_bit(`THB_ZCODE_RAW), "format3");
    end
  endfunction

  // Blocks of random surfaces at each triangle size
  function automatic void build_raster(int surfaces_per_format);
    tri_size_t size;
    int triangles;
    logic [31:0] clear;
    for (int f = 0; f < 3; f++) begin
      for (int s = 0; s < surfaces_per_format; s++) begin
        size = tri_size_t'(s % 3);
        triangles = (size == TRI_LARGE) ? 2 + $urandom_range(0, 2) : (size == TRI_MEDIUM) ?
            6 + $urandom_range(0, 10) : 20 + $urandom_range(0, 40);
        clear = far_clear(2'(f));
        random_surface(2'(f), (f == 0) ? 64'hFFFF : longint'(clear), triangles, size);
        for (int by = 0; by < SURF_BLOCKS_Y; by++)
        for (int bx = 0; bx < SURF_BLOCKS_X; bx++)
        add(surface_block(bx, by), 2'(f), clear, KIND_RASTER, 0, $sformatf(
            "raster-%s", (size == TRI_LARGE) ? "large" : (size == TRI_MEDIUM) ? "medium" : "small"
            ));
      end
    end
  endfunction

  // The case checks itself against the reasons it was built
  function automatic string case_problem(zcase_t c);
    zenc_t e = encode(c.block, c.fmt, c.clear, c.poison);
    if (c.allow != 0 && !c.allow[e.code])
      return $sformatf("built for codes %04h, model chose %s", c.allow, code_name(e.code));
    if (c.want_d >= 0 && e.code == `THB_ZCODE_P2_8X8 && int'(e.payload[0]) != c.want_d)
      return $sformatf("built for d = %0d, model chose d = %0d", c.want_d, e.payload[0]);
    if (c.want_d >= 0 && e.code == `THB_ZCODE_PX_4X4 && int'(e.payload[7]) != c.want_d)
      return $sformatf("built for d = %0d, model chose d = %0d", c.want_d, e.payload[7]);
    return "";
  endfunction

  // ===========================================================================
  // Corrupted payloads
  // ===========================================================================

  typedef struct {
    logic [3:0]  code;
    logic [1:0]  fmt;
    logic [31:0] clear;
    zblock_t     payload;
    logic [7:0]  poison;
    int          target;
    string       name;
  } zbad_t;

  // Item 0 marks a change outside the payload, which must not poison
  function automatic bit corrupt(zenc_t e, logic [1:0] fmt, logic [31:0] clear, int target,
                                 output zbad_t c);
    int k = int'(e.sectors);
    int w = value_width(fmt);
    int pos, t, beats;
    zblock_t pad;
    c.code = e.code;
    c.fmt = fmt;
    c.clear = clear;
    c.payload = e.payload;
    c.poison = 8'h00;
    c.target = target;
    c.name = "";
    case (target)
      0: begin
        beats = payload_beats(k);
        if (2 * beats <= k) return 0;
        pos = 256 * k + $urandom_range(0, 2 * 256 * beats - 256 * k - 1);
        c.payload[pos] = ~c.payload[pos];
        c.poison[$urandom_range(k, 2*beats-1)] = 1'b1;
        c.name = "outside-payload";
      end
      1: begin
        case ($urandom_range(
            0, 3
        ))
          0: begin
            c.code = 4'(8 + $urandom_range(0, 6));
            c.name = "reserved-code";
          end
          1: begin
            c.code = `THB_ZCODE_POISON;
            c.name = "poison-code";
          end
          2: begin
            c.fmt  = 2'd3;
            c.code = 4'($urandom_range(1, 7));
            c.name = "format3-code";
          end
          default: begin
            if (fmt == `THB_ZFMT_D32F) c.code = 4'($urandom_range(2, 5));
            else if (fmt == `THB_ZFMT_D16) c.code = `THB_ZCODE_OFS16;
            else return 0;
            c.name = "dash-code";
          end
        endcase
      end
      2: begin
        if (k == 0) return 0;
        c.poison[$urandom_range(0, k-1)] = 1'b1;
        c.name = "payload-poison";
      end
      3: begin
        pad = ~layout_mask(e.code, fmt, e.payload);
        for (int b = 256 * k; b < 2048; b++) pad[b] = 1'b0;
        case ($urandom_range(
            0, 2
        ))
          0: begin
            if (pad == 0) return 0;
            do pos = $urandom_range(0, 256 * k - 1); while (!pad[pos]);
            c.payload[pos] = 1'b1;
            c.name = "padding";
          end
          1: begin
            if (e.code != `THB_ZCODE_P2_8X8) return 0;
            c.payload[256*$urandom_range(0, half_count(fmt)-1)+26] = 1'b1;
            c.name = "tile-bp-bit25";
          end
          default: begin
            if (fmt != `THB_ZFMT_D16) return 0;
            case (e.code)
              `THB_ZCODE_P1_8X8: pos = 128 * $urandom_range(0, 1) + $urandom_range(16, 23);
              `THB_ZCODE_P2_8X8: begin
                if ($urandom_range(0, 1) == 1)
                  pos = 256 * $urandom_range(0, 1) + 27 + $urandom_range(16, 21);
                else pos = 256 * $urandom_range(0, 1) + 49 + $urandom_range(16, 20);
              end
              `THB_ZCODE_P1_4X4: pos = 64 * $urandom_range(0, 7) + $urandom_range(16, 20);
              `THB_ZCODE_PX_4X4: begin
                t = $urandom_range(0, 7);
                if (e.payload[128*t+:7] == 7'd127) pos = 128 * t + 7 + $urandom_range(16, 20);
                else
                  pos = 128 * t + (($urandom_range(0, 1) == 1) ? 8 : 31) + $urandom_range(16, 22);
              end
              default: return 0;
            endcase
            c.payload[pos] = 1'b1;
            c.name = "d16-ref-upper";
          end
        endcase
      end
      4: begin
        if (e.code == `THB_ZCODE_P2_8X8) begin
          pos = 256 * $urandom_range(0, half_count(fmt) - 1) + 1;
          case ($urandom_range(
              0, 2
          ))
            0: begin
              c.payload[pos] = 1'b0;
              c.payload[pos+1+:3] = 3'd0;
              c.name = "tile-bp-s0-e0-zero";
            end
            1: begin
              t = $urandom_range(0, 6);
              if (c.payload[pos+1+3*t+:3] == 3'd7) return 0;
              c.payload[pos+1+3*(t+1)+:3] = c.payload[pos+1+3*t+:3] + 3'd1;
              c.name = "tile-bp-rising";
            end
            default: begin
              c.payload[pos] = 1'b1;
              for (int q = 0; q < 8; q++) c.payload[pos+1+3*q+:3] = 3'd7;
              c.name = "tile-bp-s1-e7";
            end
          endcase
        end else if (e.code == `THB_ZCODE_PX_4X4) begin
          t = $urandom_range(0, 4 * half_count(fmt) - 1);
          case ($urandom_range(
              0, 2
          ))
            0: c.payload[128*t+:7] = 7'd0;
            1: c.payload[128*t+:7] = 7'd69;
            default: c.payload[128*t+:7] = 7'($urandom_range(70, 126));
          endcase
          c.name = "subtile-bp-index";
        end else return 0;
      end
      5: begin
        case (e.code)
          `THB_ZCODE_P1_8X8: begin
            pos = 128 * $urandom_range(0, half_count(fmt) - 1);
            c.payload[pos+24+:20] = ($urandom_range(0, 1) == 1) ? 20'h7_FFFF : 20'h8_0000;
          end
          `THB_ZCODE_P2_8X8: begin
            pos = 256 * $urandom_range(0, half_count(fmt) - 1);
            c.payload[pos+85+:15] = ($urandom_range(0, 1) == 1) ? 15'h3FFF : 15'h4000;
          end
          `THB_ZCODE_P1_4X4: begin
            pos = 64 * $urandom_range(0, 4 * half_count(fmt) - 1);
            c.payload[pos+35+:14] = ($urandom_range(0, 1) == 1) ? 14'h1FFF : 14'h2000;
          end
          `THB_ZCODE_PX_4X4: begin
            pos = 128 * $urandom_range(0, 4 * half_count(fmt) - 1);
            if (c.payload[pos+:7] == 7'd127)
              c.payload[pos+7+35+:14] = ($urandom_range(0, 1) == 1) ? 14'h1FFF : 14'h2000;
            else c.payload[pos+69+:15] = ($urandom_range(0, 1) == 1) ? 15'h3FFF : 15'h4000;
          end
          default: return 0;
        endcase
        c.name = "pixel-range";
      end
      6: begin
        if (e.code != `THB_ZCODE_OFS12 && e.code != `THB_ZCODE_OFS16) return 0;
        t = (e.code == `THB_ZCODE_OFS12) ? 12 : 16;
        if ($urandom_range(0, 1) == 1) begin
          c.payload[0+:32] = '0;
          if (fmt == `THB_ZFMT_D16) c.payload[0+:32] = {e.payload[0+:16], e.payload[16+:16]};
          else if (fmt == `THB_ZFMT_D24) c.payload[0+:48] = {e.payload[0+:24], e.payload[24+:24]};
          else c.payload[0+:64] = {e.payload[0+:32], e.payload[32+:32]};
          c.name = "ofs-zmin-above-zmax";
        end else begin
          pos = 2 * w + t * $urandom_range(0, pixel_count(fmt) - 1);
          c.payload[pos+:16] = (c.payload[pos+:16] & ~((32'h1 << t) - 1)) | ((32'h1 << t) - 1);
          if ($urandom_range(0, 1) == 1) c.payload[pos+t-1] = 1'b0;
          c.name = "ofs-distance";
        end
      end
      8: begin
        // Partitions the greedy encoder never makes but the check accepts
        if (e.code == `THB_ZCODE_P2_8X8) begin
          pos = 256 * $urandom_range(0, half_count(fmt) - 1) + 1;
          c.payload[pos] = 1'($urandom_range(0, 1));
          t = c.payload[pos] ? $urandom_range(0, 6) : 1;
          for (int q = 0; q < 8; q++) begin
            c.payload[pos+1+3*q+:3] = 3'(t);
            if (q > 0 || c.payload[pos]) t = $urandom_range(0, t);
          end
          c.payload[pos+25] = 1'b0;
        end else if (e.code == `THB_ZCODE_PX_4X4) begin
          t = $urandom_range(0, 4 * half_count(fmt) - 1);
          if (e.payload[128*t+:7] == 7'd127) return 0;
          c.payload[128*t+:7] = 7'($urandom_range(1, 4));
        end else return 0;
        c.name = "rare-partition";
      end
      default: begin
        // Random damage, judged by the model alone
        c.name = "random-flip";
        for (int f = 0; f < 1 + $urandom_range(0, 2); f++) begin
          if (k > 0) pos = $urandom_range(0, 256 * k - 1);
          else pos = $urandom_range(0, 511);
          c.payload[pos] = ~c.payload[pos];
        end
        if ($urandom_range(0, 7) == 0) c.code = 4'($urandom);
      end
    endcase
    return 1;
  endfunction

endpackage
