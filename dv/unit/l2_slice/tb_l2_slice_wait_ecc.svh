// =============================================================================
// tb_l2_slice_wait_ecc.svh
// Slice cases for the wait-data RAM codes
// =============================================================================

// Included inside tb_l2_slice, whose staging backdoor, model, record helpers
// and verdict it uses. A wait-data RAM row holds eight 64-bit data words
// from bit 0, the byte mask from bit 512 and the poison from bit 576, with
// the check bytes of the data words from bit 584 and of the mask and poison
// from bit 648.

localparam int WAIT_DATA_BIT = 5;
localparam int WAIT_DATA_OTHER = 17;
localparam int WAIT_MASK_BIT = 513;
localparam int WAIT_MASK_OTHER = 521;

// ===========================================================================
// Case
// ===========================================================================

// A write of bytes 0 to 3 and 32 to 35 of a line not in the slice waits for
// the line's fill while memory holds its read data, and its wait-data row is
// flipped once it has landed. One flip is corrected and logged as corrected
// at the half. Two flips in a data word are logged as uncorrected, and the
// bytes the row carries are written poisoned, so a read of the half fails
// and logs an uncorrected data record. Two flips in the mask are a fatal
// record, and the whole half is written poisoned. A whole-line write then
// clears the line.
task automatic wait_ecc_case(string name, logic [39:0] a, int bit_a, int bit_b);
  /*verilator no_inline_task*/
  int records;
  int matched;
  int data_ue;
  $display("case: wait-data RAM, bits %0d and %0d", bit_a, bit_b);
  evt_heard.delete();
  evt_listen = 1'b1;
  u_mem.hold_channel("r", 1'b1);
  fork
    staging_wait_arm(bit_a, bit_b, staging_row);
    issue(1, `THB_XOP_WRITE, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a, random_data(),
          {192'd0, 64'h0000_000f_0000_000f});
  join
  wait_cycles(200);
  u_mem.hold_channel("r", 1'b0);
  wait_idle();
  wait_cycles(50);

  matched = heard_staging((bit_b >= 512) ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
                         `THB_TRAM_L2_WAIT_DATA, bit_b >= 0, a, 0);
  if ((matched != 1) || (evt_heard.size() != 1)) begin
    show_heard();
    check_failed({name, ".record"}, $sformatf(
                 "%0d records, %0d of the wait-data RAM at %h, expected one", evt_heard.size(),
                 matched, a));
  end

  if (bit_b >= 0) error_chunks[a[39:6]] = 1'b1;
  read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
  wait_idle();
  wait_cycles(50);
  records = (bit_b >= 0) ? 2 : 1;
  data_ue = 0;
  foreach (evt_heard[i]) begin
    if ((evt_heard[i][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_L2_DATA) &&
        (evt_heard[i][`THB_EVT_SEV] == `THB_EVT_SEV_UNCORRECTED) &&
        (evt_addr(evt_heard[i]) == a)) begin
      data_ue++;
    end
  end
  if ((evt_heard.size() != records) || (data_ue != records - 1)) begin
    show_heard();
    check_failed({name, ".read"}, $sformatf(
                 "%0d records, %0d uncorrected data records at %h, expected %0d and %0d",
                 evt_heard.size(), data_ue, a, records, records - 1));
  end
  evt_listen = 1'b0;

  if (bit_b >= 0) begin
    error_chunks.delete(a[39:6]);
    write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_128, a);
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_128, a);
    wait_idle();
  end
  evt_heard.delete();
endtask

task automatic case_wait_ecc();
  /*verilator no_inline_task*/
  wait_ecc_case("wait_ecc.data_single", make_addr(21'h1e000, 9'd61, 1'b0, 7'd0), WAIT_DATA_BIT,
                -1);
  wait_ecc_case("wait_ecc.data_double", make_addr(21'h1e200, 9'd62, 1'b0, 7'd0), WAIT_DATA_BIT,
                WAIT_DATA_OTHER);
  wait_ecc_case("wait_ecc.mask_single", make_addr(21'h1e400, 9'd63, 1'b0, 7'd0), WAIT_MASK_BIT,
                -1);
  wait_ecc_case("wait_ecc.mask_double", make_addr(21'h1e600, 9'd64, 1'b0, 7'd0), WAIT_MASK_BIT,
                WAIT_MASK_OTHER);
endtask
