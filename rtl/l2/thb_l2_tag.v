// =============================================================================
// thb_l2_tag.v
// L2 slice tag pipeline
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_tag #(
    parameter SLICE_ID = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    output wire                      init_done,
    // New requests
    input  wire                      s_in_valid,
    output wire                      s_in_ready,
    input  wire [     `THB_WD_W-1:0] s_in_desc,
    input  wire [`THB_L2_WAIT_W-1:0] s_in_entry,
    input  wire                      in_entry_ready,
    input  wire                      in_pair,
    input  wire                      in_pair_ready,
    input  wire                      in_pair_full,
    // Tracker sources
    input  wire                      fill_cand_valid,
    input  wire [ `THB_L2_TRK_W-1:0] fill_cand_trk,
    input  wire [`THB_L2_WAIT_W-1:0] fill_cand_entry,
    input  wire [ `THB_L2_SET_W-1:0] fill_cand_set,
    input  wire                      fill_cand_none,
    input  wire                      line_cand_valid,
    input  wire [ `THB_L2_TRK_W-1:0] line_cand_trk,
    input  wire [`THB_L2_WAIT_W-1:0] line_cand_entry,
    input  wire [ `THB_L2_SET_W-1:0] line_cand_set,
    input  wire                      line_cand_na,
    input  wire                      park_cand_valid,
    input  wire [ `THB_L2_TRK_W-1:0] park_cand_trk,
    input  wire [`THB_L2_WAIT_W-1:0] park_cand_entry,
    input  wire [ `THB_L2_SET_W-1:0] park_cand_set,
    input  wire                      park_ok,
    output wire                      grant_fill,
    output wire                      grant_line,
    output wire                      grant_park,
    output wire [ `THB_L2_TRK_W-1:0] grant_trk,
    input  wire                      fill_room_ok,
    input  wire                      line_room_ok,
    input  wire                      park_room_ok,
    // Maintenance and scrub source
    input  wire                      maint_cand_valid,
    input  wire [ `THB_L2_SET_W-1:0] maint_cand_set,
    input  wire                      maint_cand_block,
    input  wire [ `THB_L2_TAG_W-1:0] maint_cand_tag,
    output wire                      grant_maint,
    input  wire                      new_hold,
    input  wire [               1:0] d_maint_kind,
    input  wire [ `THB_L2_WAY_W-1:0] d_maint_way,
    input  wire [ `THB_L2_TAG_W-1:0] d_maint_tag,
    input  wire [               2:0] d_maint_action,
    input  wire [               3:0] d_maint_sectors,
    output wire                      m_maint_rsp_valid,
    output wire [ `THB_L2_SET_W-1:0] m_maint_rsp_set,
    output wire [               1:0] m_maint_status,
    output wire [ `THB_L2_ROW_W-1:0] m_maint_entries,
    output wire                      m_maint_rsp_write,
    output wire [ `THB_L2_WBB_W-1:0] m_maint_rsp_wbb,
    output wire                      m_maint_respin,
    // Lookups
    output wire [`THB_L2_WAIT_W-1:0] c_entry,
    input  wire [     `THB_WD_W-1:0] c_desc,
    input  wire [               3:0] c_touched,
    input  wire                      c_refetch,
    input  wire [               3:0] c_full,
    input  wire                      c_wbb_valid,
    input  wire [ `THB_L2_WBB_W-1:0] c_wbb_id,
    input  wire                      c_deferred,
    input  wire                      c_deferred_epoch,
    output wire [ `THB_L2_TRK_W-1:0] d_trk,
    input  wire [     `THB_TI_W-1:0] d_trk_info,
    input  wire                      d_trk_stale,
    output wire [`THB_L2_WAIT_W-1:0] d_primary,
    input  wire [               2:0] d_left,
    // Tracker commands
    output wire                      cmd_alloc,
    output wire                      cmd_reuse,
    output wire [     `THB_TA_W-1:0] cmd_alloc_info,
    output wire                      cmd_join,
    output wire                      cmd_park,
    output wire                      cmd_park_pop,
    output wire                      cmd_park_move,
    output wire                      cmd_hold,
    output wire                      cmd_line_done,
    output wire                      cmd_inflight_dec,
    output wire                      cmd_written,
    output wire                      cmd_stale,
    output wire [               3:0] cmd_clean_poison,
    output wire                      cmd_epoch,
    output wire [ `THB_L2_TRK_W-1:0] cmd_trk,
    output wire [ `THB_L2_TRK_W-1:0] cmd_trk2,
    output wire [`THB_L2_WAIT_W-1:0] cmd_entry,
    output wire [               3:0] cmd_sectors,
    output wire                      cmd_set_wbb,
    output wire [ `THB_L2_WBB_W-1:0] cmd_wbb_id,
    output wire                      cmd_defer,
    output wire                      defer_epoch,
    output wire                      cmd_part_done,
    output wire                      cmd_own_done,
    input  wire [ `THB_L2_TRK_W-1:0] free_trk,
    output wire                      cur_gen,
    input  wire [               1:0] gen_live,
    input  wire                      na_done_valid,
    input  wire [ `THB_L2_TRK_W-1:0] na_done_trk,
    output wire [               5:0] na_room,
    output wire                      res_park,
    output wire                      res_release,
    output wire                      room_release,
    output wire [`THB_CLUSTER_W-1:0] room_cluster,
    output wire                      room_two,
    // Data engine
    output wire                      m_mac_valid,
    output wire [    `THB_MAC_W-1:0] m_mac_data,
    input  wire [`THB_L2_MACQ_W-1:0] mac_count,
    // Write-back buffer
    output wire                      m_wbb_alloc_valid,
    output wire [   `THB_ADDR_W-1:0] m_wbb_alloc_addr,
    input  wire [ `THB_L2_WBB_W-1:0] wbb_alloc_id,
    output wire                      m_match_valid,
    output wire [              32:0] m_match_line,
    input  wire                      match_hit,
    input  wire [ `THB_L2_WBB_W-1:0] match_id,
    input  wire                      wdone_valid,
    input  wire [ `THB_L2_WBB_W-1:0] wdone_id,
    // Acknowledgement queues
    output wire                      m_wack_valid,
    output wire [              10:0] m_wack_info,
    output wire                      m_bar_push,
    output wire [              10:0] m_bar_info,
    output wire                      m_acq_valid,
    output wire [              10:0] m_acq_info,
    input  wire                      s_bar_start,
    output wire                      m_defer_clear,
    // Surface lookup and code writes of evicted blocks
    output wire                      m_look_valid,
    output wire [   `THB_ADDR_W-1:0] m_look_addr,
    input  wire                      s_quar_hit,
    input  wire                      s_quar_set_hit,
    input  wire                      look_managed,
    input  wire [   `THB_ZFMT_W-1:0] look_format,
    input  wire [              31:0] look_clear,
    input  wire                      wbb_spare,
    input  wire                      trk_spare,
    output wire                      m_wack_err,
    output wire                      cmd_hi,
    output wire                      m_code_push,
    output wire                      m_code_raw,
    output wire                      m_code_read,
    output wire [   `THB_ADDR_W-1:0] m_code_addr,
    input  wire [               3:0] code_count,
    // Error events
    output wire                      m_evt_valid,
    output wire [    `THB_EVT_W-1:0] m_evt_data
);

  localparam WAYS = `THB_L2_WAYS;
  localparam SET_W = `THB_L2_SET_W;
  localparam TE_W = `THB_TE_W;
  localparam CODED_W = `THB_TE_CODED_W;
  localparam SW_W = `THB_L2_SETWORD_W;
  localparam SW_CHECK_W = `THB_L2_SETWORD_CHECK;
  localparam ROW_W = WAYS * TE_W;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam WAIT_W = `THB_L2_WAIT_W;

  `include "l2/thb_l2_tag_codes.vh"

  localparam OP_W = OP_TAG_LSB + `THB_L2_TAG_W;

  `include "thb_slice_hash.vh"

  // ===========================================================================
  // Declarations of the stages
  // ===========================================================================

  // The stage registers of thb_l2_tag_stage keep their names here, where the
  // testbench and the bound checker read them
  wire                     r_valid_reg;
  wire [         OP_W-1:0] r_op_reg;
  wire                     c_valid_reg;
  wire [         OP_W-1:0] c_op_reg;
  wire                     d_valid_reg;
  wire [         OP_W-1:0] d_op_reg;
  wire                     d_err_reg;
  wire [    `THB_WD_W-1:0] d_desc_reg;
  wire [              3:0] d_touched_reg;
  wire                     d_refetch_reg;
  wire [              3:0] d_full_reg;
  wire                     d_wbbv_reg;
  wire [`THB_L2_WBB_W-1:0] d_wbb_reg;
  wire                     d_defer_reg;
  wire                     d_defer_epoch_reg;
  wire                     d_look_reg;
  wire                     d_quar_reg;
  wire                     d_quar_set_reg;
  wire [              3:0] w_bank_busy;

  wire                     kill;
  wire                     split_now;
  wire                     pair_busy;
  wire [         OP_W-1:0] a_op;
  wire                     a_grant;
  wire                     cur_gen_reg;
  wire [          SET_W:0] init_ptr;

  // The replay buffer count keeps its register name here, where the
  // testbench and the bound checker read it
  wire [       3*OP_W-1:0] kb_reg;
  wire [              1:0] kb_count_reg;

  wire                     acq_push;
  wire                     defer_dec;
  wire                     defer_inc;
  wire                     sweep_grant;
  wire                     epoch_reg;
  wire                     sweep_active_reg;
  wire [          SET_W:0] sweep_ptr_reg;
  wire [             10:0] d_info;
  wire                     flip;

  thb_l2_tag_gen #(
      .OP_W(OP_W)
  ) u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .acq_push(acq_push),
      .c_op_reg(c_op_reg),
      .c_valid_reg(c_valid_reg),
      .d_defer_epoch_reg(d_defer_epoch_reg),
      .d_op_reg(d_op_reg),
      .d_valid_reg(d_valid_reg),
      .defer_dec(defer_dec),
      .defer_inc(defer_inc),
      .gen_live(gen_live),
      .kb_count_reg(kb_count_reg),
      .kb_reg(kb_reg),
      .r_op_reg(r_op_reg),
      .r_valid_reg(r_valid_reg),
      .s_bar_start(s_bar_start),
      .sweep_grant(sweep_grant),
      .cur_gen(cur_gen),
      .cur_gen_reg(cur_gen_reg),
      .defer_epoch(defer_epoch),
      .epoch_reg(epoch_reg),
      .m_acq_info(m_acq_info),
      .m_acq_valid(m_acq_valid),
      .m_defer_clear(m_defer_clear),
      .sweep_active_reg(sweep_active_reg),
      .sweep_ptr_reg(sweep_ptr_reg),
      .d_info(d_info),
      .flip(flip)
  );

  // ===========================================================================
  // A: arbitration
  // ===========================================================================

  thb_l2_tag_arb #(
      .OP_W(OP_W)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .init_ptr        (init_ptr),
      .s_in_valid      (s_in_valid),
      .s_in_ready      (s_in_ready),
      .s_in_desc       (s_in_desc),
      .s_in_entry      (s_in_entry),
      .in_entry_ready  (in_entry_ready),
      .in_pair         (in_pair),
      .in_pair_ready   (in_pair_ready),
      .in_pair_full    (in_pair_full),
      .new_hold        (new_hold),
      .fill_cand_valid (fill_cand_valid),
      .fill_cand_trk   (fill_cand_trk),
      .fill_cand_entry (fill_cand_entry),
      .fill_cand_set   (fill_cand_set),
      .fill_cand_none  (fill_cand_none),
      .line_cand_valid (line_cand_valid),
      .line_cand_trk   (line_cand_trk),
      .line_cand_entry (line_cand_entry),
      .line_cand_set   (line_cand_set),
      .line_cand_na    (line_cand_na),
      .park_cand_valid (park_cand_valid),
      .park_cand_trk   (park_cand_trk),
      .park_cand_entry (park_cand_entry),
      .park_cand_set   (park_cand_set),
      .park_ok         (park_ok),
      .grant_fill      (grant_fill),
      .grant_line      (grant_line),
      .grant_park      (grant_park),
      .grant_trk       (grant_trk),
      .fill_room_ok    (fill_room_ok),
      .line_room_ok    (line_room_ok),
      .park_room_ok    (park_room_ok),
      .maint_cand_valid(maint_cand_valid),
      .maint_cand_set  (maint_cand_set),
      .maint_cand_block(maint_cand_block),
      .maint_cand_tag  (maint_cand_tag),
      .grant_maint     (grant_maint),
      .sweep_active    (sweep_active_reg),
      .sweep_ptr       (sweep_ptr_reg),
      .sweep_grant     (sweep_grant),
      .kill            (kill),
      .kill_after_d    (split_now),
      .pair_busy       (pair_busy),
      .r_valid         (r_valid_reg),
      .r_op            (r_op_reg),
      .c_valid         (c_valid_reg),
      .c_op            (c_op_reg),
      .d_valid         (d_valid_reg),
      .d_op            (d_op_reg),
      .kb_reg          (kb_reg),
      .kb_count_reg    (kb_count_reg),
      .w_bank_busy     (w_bank_busy),
      .mac_count       (mac_count),
      .code_count      (code_count),
      .a_grant         (a_grant),
      .a_op            (a_op)
  );

  // ===========================================================================
  // Tag RAM
  // ===========================================================================

  wire [   WAYS*CODED_W-1:0] ram_rd_row;
  wire [SW_W+SW_CHECK_W-1:0] ram_rd_word;
  wire [           WAYS-1:0] ram_wr_way_en;
  wire                       ram_wr_word_en;
  wire [          SET_W-1:0] ram_wr_set;
  wire [   WAYS*CODED_W-1:0] ram_wr_row;
  wire [SW_W+SW_CHECK_W-1:0] ram_wr_word;
  wire                       ram_read_fire;
  wire [          SET_W-1:0] ram_read_set;
  wire                       ram_write_fire;
  wire [          SET_W-1:0] ram_write_set;

  assign res_park      = grant_park;
  assign ram_read_fire = a_grant && a_op[OP_RD];
  assign ram_read_set  = a_op[OP_SET_LSB+:SET_W];

  thb_l2_tag_ram u_ram (
      .clk       (clk),
      .rd_en     (ram_read_fire),
      .rd_set    (ram_read_set),
      .rd_row    (ram_rd_row),
      .rd_word   (ram_rd_word),
      .wr_way_en (ram_wr_way_en),
      .wr_word_en(ram_wr_word_en),
      .wr_set    (ram_wr_set),
      .wr_row    (ram_wr_row),
      .wr_word   (ram_wr_word)
  );



  // ===========================================================================
  // D: decide
  // ===========================================================================

  wire [SET_W-1:0] d_set;
  wire [ROW_W-1:0] d_row;
  wire [ SW_W-1:0] d_word;

  assign d_set = d_op_reg[OP_SET_LSB+:SET_W];

  // Non-allocating read table
  wire                   na_hit;
  wire [      TRK_W-1:0] na_hit_trk;
  wire [           32:0] d_line;

  wire [       WAYS-1:0] dec_row_we;
  wire [      ROW_W-1:0] dec_row_new;
  wire                   dec_word_we;
  wire [       SW_W-1:0] dec_word_new;
  wire                   dec_na_insert;
  wire                   dec_na_remove;
  wire                   dec_respin;
  wire                   dec_split;
  wire [ `THB_MAC_W-1:0] dec_split_mac;
  wire [`THB_ADDR_W-1:0] dec_split_addr;
  wire                   dec_mac_valid;
  wire [ `THB_MAC_W-1:0] dec_mac;
  wire                   dec_wbb_alloc;
  wire [`THB_ADDR_W-1:0] dec_wbb_addr;
  wire                   dec_release;
  wire                   split_room;

  // A pair split needs the WBB room of a respin and two macro slots
  assign split_room = wbb_spare && ({1'b0, mac_count} < `THB_L2_MAC_DEPTH - 2);

  thb_l2_tag_decide #(
      .SLICE_ID(SLICE_ID)
  ) u_decide (
      .valid           (d_valid_reg),
      .err             (d_err_reg),
      .kind            (d_op_reg[OP_KIND_LSB+:3]),
      .na_line         (d_op_reg[OP_NA]),
      .entry           (d_op_reg[OP_ENTRY_LSB+:WAIT_W]),
      .trk             (d_op_reg[OP_TRK_LSB+:TRK_W]),
      .set             (d_set),
      .desc            (d_desc_reg),
      .touched         (d_touched_reg),
      .full            (d_full_reg),
      .wbb_valid       (d_wbbv_reg),
      .wbb_id          (d_wbb_reg),
      .deferred        (d_defer_reg),
      .deferred_epoch  (d_defer_epoch_reg),
      .row             (d_row),
      .setword         (d_word),
      .cur_gen         (cur_gen_reg),
      .epoch           (epoch_reg),
      .na_hit          (na_hit),
      .na_trk          (na_hit_trk),
      .ti              (d_trk_info),
      .ti_stale        (d_trk_stale),
      .free_trk        (free_trk),
      .match_hit       (match_hit),
      .match_id        (match_id),
      .wdone_valid     (wdone_valid),
      .wdone_id        (wdone_id),
      .wbb_alloc_id    (wbb_alloc_id),
      .left            (d_left),
      .managed         (d_look_reg && look_managed),
      .blk_full        (d_op_reg[OP_BLK]),
      .wbb_spare       (wbb_spare),
      .split_room      (split_room),
      .trk_spare       (trk_spare),
      .look_format     (look_format),
      .look_clear      (look_clear),
      .quar_hit        (d_quar_reg),
      .quar_set_hit    (d_quar_set_reg),
      .refetch         (d_refetch_reg),
      .maint_kind      (d_maint_kind),
      .maint_way       (d_maint_way),
      .maint_tag       (d_maint_tag),
      .maint_action    (d_maint_action),
      .maint_sectors   (d_maint_sectors),
      .maint_status    (m_maint_status),
      .maint_write     (m_maint_rsp_write),
      .row_we          (dec_row_we),
      .row_new         (dec_row_new),
      .setword_we      (dec_word_we),
      .setword_new     (dec_word_new),
      .mac_valid       (dec_mac_valid),
      .mac             (dec_mac),
      .wbb_alloc       (dec_wbb_alloc),
      .wbb_addr        (dec_wbb_addr),
      .cmd_alloc       (cmd_alloc),
      .cmd_reuse       (cmd_reuse),
      .alloc_info      (cmd_alloc_info),
      .cmd_join        (cmd_join),
      .cmd_park        (cmd_park),
      .cmd_park_pop    (cmd_park_pop),
      .cmd_park_move   (cmd_park_move),
      .cmd_hold        (cmd_hold),
      .cmd_line_done   (cmd_line_done),
      .cmd_inflight_dec(cmd_inflight_dec),
      .cmd_written     (cmd_written),
      .cmd_stale       (cmd_stale),
      .cmd_clean_poison(cmd_clean_poison),
      .cmd_trk         (cmd_trk),
      .cmd_trk2        (cmd_trk2),
      .cmd_sectors     (cmd_sectors),
      .cmd_set_wbb     (cmd_set_wbb),
      .cmd_wbb_id      (cmd_wbb_id),
      .cmd_defer       (cmd_defer),
      .cmd_part_done   (cmd_part_done),
      .cmd_own_done    (cmd_own_done),
      .defer_inc       (defer_inc),
      .defer_dec       (defer_dec),
      .wack            (m_wack_valid),
      .bar_push        (m_bar_push),
      .acq_push        (acq_push),
      .info            (d_info),
      .na_insert       (dec_na_insert),
      .na_remove       (dec_na_remove),
      .line            (d_line),
      .release_resv    (dec_release),
      .respin          (dec_respin),
      .split           (dec_split),
      .split_mac       (dec_split_mac),
      .split_addr      (dec_split_addr),
      .wack_err        (m_wack_err),
      .cmd_hi          (cmd_hi),
      .code_push       (m_code_push),
      .code_raw        (m_code_raw),
      .code_read       (m_code_read),
      .code_addr       (m_code_addr)
  );

  // A tag error in a row read from the RAM kills the operation. A respin
  // replays it the same way after its one eviction. A pair split is decided
  // and kills only the operations behind it.
  wire decided;
  wire kill_err;
  wire respin_now;
  wire d_maint;

  assign kill_err          = d_valid_reg && d_err_reg;
  assign respin_now        = d_valid_reg && !d_err_reg && dec_respin;
  assign decided           = d_valid_reg && !d_err_reg && !dec_respin;
  assign split_now         = decided && dec_split;
  assign kill              = kill_err || respin_now || split_now;

  // Barrier epoch of the operation in decide: its own if it was deferred
  assign cmd_epoch         = d_defer_reg ? d_defer_epoch_reg : epoch_reg;
  assign cmd_entry         = d_op_reg[OP_ENTRY_LSB+:WAIT_W];
  assign m_wack_info       = d_info;
  assign m_bar_info        = d_info;
  assign d_trk             = d_op_reg[OP_TRK_LSB+:TRK_W];
  assign d_primary         = d_desc_reg[`THB_WD_PRIMARY_MSB:`THB_WD_PRIMARY_LSB];

  // Maintenance results, in grant order
  assign d_maint           = d_op_reg[OP_KIND_LSB+:3] == KIND_MAINT;
  assign m_maint_rsp_valid = decided && d_maint;
  assign m_maint_rsp_set   = d_set;
  assign m_maint_entries   = d_row;
  assign m_maint_rsp_wbb   = wbb_alloc_id;
  assign m_maint_respin    = respin_now && d_maint && dec_wbb_alloc;

  // Odd-line eviction of a split
  thb_l2_tag_pair u_pair (
      .clk              (clk),
      .rst_n            (rst_n),
      .split_now        (split_now),
      .split_mac        (dec_split_mac),
      .split_addr       (dec_split_addr),
      .dec_mac_valid    (dec_mac_valid),
      .dec_mac          (dec_mac),
      .dec_wbb_alloc    (dec_wbb_alloc),
      .dec_wbb_addr     (dec_wbb_addr),
      .dec_release      (dec_release),
      .busy             (pair_busy),
      .m_mac_valid      (m_mac_valid),
      .m_mac_data       (m_mac_data),
      .m_wbb_alloc_valid(m_wbb_alloc_valid),
      .m_wbb_alloc_addr (m_wbb_alloc_addr),
      .wbb_alloc_id     (wbb_alloc_id),
      .res_release      (res_release)
  );


  thb_l2_tag_na u_na (
      .rst_n(rst_n),
      .clk(clk),
      .d_trk(d_trk),
      .dec_na_insert(dec_na_insert),
      .dec_na_remove(dec_na_remove),
      .decided(decided),
      .free_trk(free_trk),
      .na_done_trk(na_done_trk),
      .na_done_valid(na_done_valid),
      .na_hit(na_hit),
      .na_hit_trk(na_hit_trk),
      .na_room(na_room),
      .d_line(d_line)
  );

  // Stage registers, C-stage lookups and tag write
  thb_l2_tag_stage #(
      .SLICE_ID(SLICE_ID),
      .OP_W    (OP_W)
  ) u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .a_grant          (a_grant),
      .a_op             (a_op),
      .kill             (kill),
      .ram_rd_row       (ram_rd_row),
      .ram_rd_word      (ram_rd_word),
      .ram_wr_row       (ram_wr_row),
      .ram_wr_set       (ram_wr_set),
      .ram_wr_way_en    (ram_wr_way_en),
      .ram_wr_word      (ram_wr_word),
      .ram_wr_word_en   (ram_wr_word_en),
      .ram_write_fire   (ram_write_fire),
      .ram_write_set    (ram_write_set),
      .init_done        (init_done),
      .init_ptr         (init_ptr),
      .w_bank_busy      (w_bank_busy),
      .c_entry          (c_entry),
      .c_desc           (c_desc),
      .c_touched        (c_touched),
      .c_refetch        (c_refetch),
      .c_full           (c_full),
      .c_wbb_valid      (c_wbb_valid),
      .c_wbb_id         (c_wbb_id),
      .c_deferred       (c_deferred),
      .c_deferred_epoch (c_deferred_epoch),
      .m_match_valid    (m_match_valid),
      .m_match_line     (m_match_line),
      .m_look_valid     (m_look_valid),
      .m_look_addr      (m_look_addr),
      .s_quar_hit       (s_quar_hit),
      .s_quar_set_hit   (s_quar_set_hit),
      .r_valid_reg      (r_valid_reg),
      .r_op_reg         (r_op_reg),
      .c_valid_reg      (c_valid_reg),
      .c_op_reg         (c_op_reg),
      .d_valid_reg      (d_valid_reg),
      .d_op_reg         (d_op_reg),
      .d_row            (d_row),
      .d_word           (d_word),
      .d_err_reg        (d_err_reg),
      .d_desc_reg       (d_desc_reg),
      .d_touched_reg    (d_touched_reg),
      .d_refetch_reg    (d_refetch_reg),
      .d_full_reg       (d_full_reg),
      .d_wbbv_reg       (d_wbbv_reg),
      .d_wbb_reg        (d_wbb_reg),
      .d_defer_reg      (d_defer_reg),
      .d_defer_epoch_reg(d_defer_epoch_reg),
      .d_look_reg       (d_look_reg),
      .d_quar_reg       (d_quar_reg),
      .d_quar_set_reg   (d_quar_set_reg),
      .dec_row_we       (dec_row_we),
      .dec_row_new      (dec_row_new),
      .dec_word_we      (dec_word_we),
      .dec_word_new     (dec_word_new),
      .decided          (decided),
      .kill_err         (kill_err),
      .respin_now       (respin_now),
      .m_evt_valid      (m_evt_valid),
      .m_evt_data       (m_evt_data)
  );

  // ===========================================================================
  // Response room
  // ===========================================================================

  // A read or atomic holds response room from admission or its replay grant
  // to this pass, and keeps it only when the pass queues its response read
  // or the memory read of a non-allocating fetch
  wire [`THB_XOP_W-1:0] d_req_op;
  wire                  d_holds_room;
  wire                  d_answers;

  assign d_req_op = d_desc_reg[`THB_WD_OP_MSB:`THB_WD_OP_LSB];
  assign d_holds_room = ((d_req_op == `THB_XOP_READ) || (d_req_op == `THB_XOP_ATOMIC)) &&
      ((d_op_reg[OP_KIND_LSB+:3] == KIND_NEW) || (d_op_reg[OP_KIND_LSB+:3] == KIND_PARK) ||
       (d_op_reg[OP_KIND_LSB+:3] == KIND_LINE) ||
       ((d_op_reg[OP_KIND_LSB+:3] == KIND_FILL) && !d_op_reg[OP_NA]));
  assign d_answers = (dec_mac_valid && dec_mac[`THB_MAC_RD]) ||
      ((cmd_alloc || cmd_reuse) && cmd_alloc_info[`THB_TA_NA]);
  assign room_release = decided && d_holds_room && !d_answers;
  assign room_cluster = d_desc_reg[`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB];
  assign room_two = (d_req_op == `THB_XOP_READ) &&
      ((d_desc_reg[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB] == `THB_SIZE_128) ||
       (d_desc_reg[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB] == `THB_SIZE_256));

  wire unused_ok;
  assign unused_ok = &{1'b0, ram_write_set, ram_write_fire, d_desc_reg, flip};

endmodule
