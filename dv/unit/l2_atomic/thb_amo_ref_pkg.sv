// =============================================================================
// thb_amo_ref_pkg.sv
// Reference results of the atomic opcodes
// =============================================================================

`include "thb_defs.vh"

package thb_amo_ref_pkg;

  typedef struct {
    logic [63:0] old_value;
    logic [63:0] new_value;
    bit          write;
    bit          err;
  } amo_result_t;

  // Old value at bit 0, operand and compare value at bit 0, size in bytes
  function automatic amo_result_t amo_apply(int unsigned op, int unsigned bytes,
                                            logic [63:0] old_value, logic [63:0] operand,
                                            logic [63:0] compare);
    amo_result_t        r;
    longint             a_signed;
    longint             b_signed;
    logic        [63:0] a;
    logic        [63:0] b;
    logic        [63:0] c;
    logic        [63:0] keep;
    logic        [63:0] value;

    keep = (bytes == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
    a = old_value & keep;
    b = operand & keep;
    c = compare & keep;
    if (bytes == 8) begin
      a_signed = $signed(a);
      b_signed = $signed(b);
    end else begin
      a_signed = longint'($signed(a[31:0]));
      b_signed = longint'($signed(b[31:0]));
    end

    r.old_value = a;
    r.err = 0;
    r.write = 1;
    case (op)
      0: value = a + b;
      1: value = a & b;
      2: value = a | b;
      3: value = a ^ b;
      4: value = (a_signed < b_signed) ? a : b;
      5: value = (a_signed > b_signed) ? a : b;
      6: value = (a < b) ? a : b;
      7: value = (a > b) ? a : b;
      8: value = b;
      9: begin
        value   = (a == c) ? b : a;
        r.write = (a == c);
      end
      default: begin
        value   = a;
        r.err   = 1;
        r.write = 0;
      end
    endcase
    r.new_value = value & keep;
    return r;
  endfunction

  // Byte mask of an access inside its 64-byte chunk
  function automatic logic [63:0] amo_lanes(logic [5:0] offset, int unsigned bytes);
    logic [63:0] mask;
    mask = (bytes == 8) ? 64'hFF : 64'hF;
    return mask << offset;
  endfunction

endpackage
