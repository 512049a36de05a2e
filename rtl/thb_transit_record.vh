// =============================================================================
// thb_transit_record.vh
// Error record of a transit RAM
// =============================================================================

// Included inside a module body. A fatal record is also uncorrected.
function [`THB_EVT_W-1:0] thb_transit_record;
  input [`THB_TRAM_ID_W-1:0] record_ram;
  input record_uncorrected;
  input record_fatal;
  input [`THB_ADDR_W-1:0] record_addr;
  begin
    thb_transit_record = {`THB_EVT_W{1'b0}};
    thb_transit_record[`THB_EVT_SEV] = record_uncorrected || record_fatal;
    thb_transit_record[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = record_fatal ? `THB_EVT_FATAL : `THB_EVT_TRANSIT;
    thb_transit_record[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = record_addr;
    thb_transit_record[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = record_ram;
  end
endfunction
