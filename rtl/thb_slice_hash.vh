// =============================================================================
// thb_slice_hash.vh
// Address to slice hash function
// =============================================================================

// Included inside a module body. Both lines of a 256-byte block map to one
// slice, and the four blocks of an aligned kilobyte map to four slices.
function [`THB_SLICE_W-1:0] thb_slice_of;
  input [`THB_ADDR_W-1:0] addr;
  integer pair;
  begin
    thb_slice_of = addr[`THB_ADDR_SLICE_MSB:`THB_ADDR_SLICE_LSB];
    for (pair = `THB_ADDR_FOLD_LSB; pair < `THB_ADDR_W; pair = pair + 2) begin
      thb_slice_of = thb_slice_of ^ addr[pair+:2];
    end
  end
endfunction
