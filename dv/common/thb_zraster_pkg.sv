// =============================================================================
// thb_zraster_pkg.sv
// Triangle rasterizer for depth test surfaces
// =============================================================================

`include "thb_defs.vh"

package thb_zraster_pkg;

  import thb_zcodec_ref_pkg::*;

  // ===========================================================================
  // Surface
  // ===========================================================================

  // Four by four blocks: 64 by 32 pixels for D16, 32 by 32 otherwise
  localparam int SURF_BLOCKS_X = 4;
  localparam int SURF_BLOCKS_Y = 4;
  localparam int SURF_MAX_W = 64;
  localparam int SURF_H = 32;
  localparam int SUB = 16;  // subpixel steps per pixel
  localparam int FRAC = 16;  // fraction bits of interpolated depth

  typedef enum int {
    TRI_LARGE,
    TRI_MEDIUM,
    TRI_SMALL
  } tri_size_t;

  logic [1:0] surf_fmt;
  int surf_w;
  longint unsigned surf[SURF_MAX_W][SURF_H];
  bit surf_round;
  bit surf_depth_test;

  function automatic int block_w(logic [1:0] fmt);
    /*verilator no_inline_task*/
    return (fmt == `THB_ZFMT_D16) ? 16 : 8;
  endfunction

  // Single-precision pattern of a non-negative real, mantissa truncated
  function automatic logic [31:0] float_bits(real value);
    /*verilator no_inline_task*/
    logic [63:0] d = $realtobits(value);
    int e;
    if (value <= 0.0) return 32'h0;
    e = int'(d[62:52]) - 1023 + 127;
    if (e <= 0) return 32'h0;
    return {1'b0, 8'(e), d[51:29]};
  endfunction

  function automatic longint unsigned max_value(logic [1:0] fmt);
    /*verilator no_inline_task*/
    return (fmt == `THB_ZFMT_D16) ? 64'hFFFF : 64'hFF_FFFF;
  endfunction

  // Stored word of an interpolated depth in FRAC fraction bits
  function automatic longint unsigned store(longint z_fixed);
    longint z = surf_round ? (z_fixed + (longint'(1) << (FRAC - 1))) >>> FRAC : z_fixed >>> FRAC;
    longint top = (surf_fmt == `THB_ZFMT_D32F) ? 64'hFF_FFFF : longint'(max_value(surf_fmt));
    if (z < 0) z = 0;
    if (z > top) z = top;
    if (surf_fmt == `THB_ZFMT_D32F) return longint'(float_bits(real'(z) / 16777216.0));
    return longint'(z);
  endfunction

  function automatic void surface_clear(logic [1:0] fmt, longint unsigned value, bit round_mode,
                                        bit depth_test);
    surf_fmt = fmt;
    surf_w = SURF_BLOCKS_X * block_w(fmt);
    surf_round = round_mode;
    surf_depth_test = depth_test;
    for (int x = 0; x < SURF_MAX_W; x++) for (int y = 0; y < SURF_H; y++) surf[x][y] = value;
  endfunction

  // ===========================================================================
  // Triangles
  // ===========================================================================

  function automatic longint edge_fn(longint ax, longint ay, longint bx, longint by, longint px,
                                     longint py);
    /*verilator no_inline_task*/
    return (px - ax) * (by - ay) - (py - ay) * (bx - ax);
  endfunction

  // Depth of a pixel as an unsigned value for the depth test
  function automatic longint unsigned depth_key(longint unsigned word);
    /*verilator no_inline_task*/
    return word;
  endfunction

  function automatic real rand_unit();
    /*verilator no_inline_task*/
    return real'($urandom) / 4294967296.0;
  endfunction

  // Random triangle with depths in [near, far] of the full range
  function automatic int draw_triangle(tri_size_t size, real near, real far);
    longint vx[3], vy[3];
    real vz[3], a, b, c, det, scale, zc;
    longint cx, cy, radius, area, e0, e1, e2, px, py, gx, gy, z0;
    longint unsigned word;
    int drawn = 0;
    scale = (surf_fmt == `THB_ZFMT_D16) ? 65535.0 : 16777215.0;
    case (size)
      TRI_LARGE:  radius = 40 + $urandom_range(0, 120);
      TRI_MEDIUM: radius = 6 + $urandom_range(0, 14);
      default:    radius = 1 + $urandom_range(0, 3);
    endcase
    cx = $urandom_range(0, surf_w * SUB - 1);
    cy = $urandom_range(0, SURF_H * SUB - 1);
    for (int k = 0; k < 3; k++) begin
      vx[k] = cx + longint'($urandom_range(0, 2 * radius * SUB)) - radius * SUB;
      vy[k] = cy + longint'($urandom_range(0, 2 * radius * SUB)) - radius * SUB;
      vz[k] = (near + (far - near) * rand_unit()) * scale;
    end
    area = edge_fn(vx[0], vy[0], vx[1], vy[1], vx[2], vy[2]);
    if (area == 0) return 0;

    // Plane setup in pixel units, then fixed point from the first pixel centre
    det = real'(area) / real'(SUB * SUB);
    a = ((vz[1] - vz[0]) * real'(vy[2] - vy[0]) - (vz[2] - vz[0]) * real'(vy[1] - vy[0]))
        / real'(SUB) / det;
    b = ((vz[2] - vz[0]) * real'(vx[1] - vx[0]) - (vz[1] - vz[0]) * real'(vx[2] - vx[0]))
        / real'(SUB) / det;
    if (a > 1.0e7 || a < -1.0e7 || b > 1.0e7 || b < -1.0e7) return 0;
    c  = vz[0] - a * real'(vx[0]) / real'(SUB) - b * real'(vy[0]) / real'(SUB);
    zc = c + a * 0.5 + b * 0.5;
    gx = longint'(a * 65536.0);
    gy = longint'(b * 65536.0);
    z0 = longint'(zc * 65536.0);

    for (int y = 0; y < SURF_H; y++) begin
      for (int x = 0; x < surf_w; x++) begin
        px = x * SUB + SUB / 2;
        py = y * SUB + SUB / 2;
        e0 = edge_fn(vx[0], vy[0], vx[1], vy[1], px, py);
        e1 = edge_fn(vx[1], vy[1], vx[2], vy[2], px, py);
        e2 = edge_fn(vx[2], vy[2], vx[0], vy[0], px, py);
        if (area < 0) begin
          e0 = -e0;
          e1 = -e1;
          e2 = -e2;
        end
        if (e0 < 0 || e1 < 0 || e2 < 0) continue;
        word = store(z0 + gx * x + gy * y);
        if (surf_depth_test && depth_key(word) > depth_key(surf[x][y])) continue;
        surf[x][y] = word;
        drawn++;
      end
    end
    return drawn;
  endfunction

  // Block (bx, by) of the surface
  function automatic zblock_t surface_block(int bx, int by);
    zblock_t blk = '0;
    int bw = block_w(surf_fmt);
    for (int y = 0; y < 8; y++)
    for (int x = 0; x < bw; x++) set_word(blk, surf_fmt, x, y, surf[bx*bw+x][by*8+y]);
    return blk;
  endfunction

  // A surface of random triangles, its depth range narrow or full
  function automatic void random_surface(logic [1:0] fmt, longint unsigned clear_word,
                                         int triangles, tri_size_t size);
    real near, far;
    surface_clear(fmt, clear_word, $urandom_range(0, 1) == 1, $urandom_range(0, 3) != 0);
    for (int t = 0; t < triangles; t++) begin
      case ($urandom_range(
          0, 3
      ))
        0: begin
          near = 0.0;
          far  = 1.0;
        end
        1: begin
          near = 0.875;
          far  = 1.0;
        end
        2: begin
          near = 0.97;
          far  = 0.999;
        end
        default: begin
          near = rand_unit();
          far  = near + (1.0 - near) * rand_unit();
        end
      endcase
      void'(draw_triangle(size, near, far));
    end
  endfunction

endpackage
