// =============================================================================
// thb_l2_evict.vh
// Eviction fields of a data macro command
// =============================================================================

// Included inside a module body. The valid and poison sectors come from the
// tag entry, and the half flags follow the dirty sectors.
function [`THB_MAC_W-1:0] with_eviction;
  input [`THB_MAC_W-1:0] mac_in;
  input [3:0] way;
  // Only the valid and poison fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input [`THB_TE_W-1:0] tag_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input [3:0] dirty;
  input is_managed;
  input [`THB_L2_WBB_W-1:0] wbb;
  begin
    with_eviction = mac_in;
    with_eviction[`THB_MAC_EV] = 1'b1;
    with_eviction[`THB_MAC_EV_WAY_MSB:`THB_MAC_EV_WAY_LSB] = way;
    with_eviction[`THB_MAC_EV_HALF_MSB:`THB_MAC_EV_HALF_LSB] = {|dirty[3:2], |dirty[1:0]};
    with_eviction[`THB_MAC_EV_WBB_MSB:`THB_MAC_EV_WBB_LSB] = wbb;
    with_eviction[`THB_MAC_EV_VALID_MSB:`THB_MAC_EV_VALID_LSB] =
        tag_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB];
    with_eviction[`THB_MAC_EV_DIRTY_MSB:`THB_MAC_EV_DIRTY_LSB] = dirty;
    with_eviction[`THB_MAC_EV_POIS_MSB:`THB_MAC_EV_POIS_LSB] =
        tag_entry[`THB_TE_POISON_MSB:`THB_TE_POISON_LSB];
    with_eviction[`THB_MAC_EV_MANAGED] = is_managed;
  end
endfunction
