// =============================================================================
// thb_l2_slice.v
// L2 slice, raw path
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice #(
    parameter SLICE_ID = 0
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Requests
    input  wire                            s_req_valid,
    output wire                            s_req_ready,
    input  wire [         `THB_XREQ_W-1:0] s_req_data,
    input  wire [      `THB_CLUSTER_W-1:0] s_req_cluster,
    output wire [   `THB_NUM_CLUSTERS-1:0] m_req_admit,
    // Write data
    input  wire                            s_wd_valid,
    output wire                            s_wd_ready,
    input  wire [          `THB_XWD_W-1:0] s_wd_data,
    // Responses
    output wire                            m_rsp_valid,
    output wire [      `THB_CLUSTER_W-1:0] m_rsp_cluster,
    output wire [         `THB_XRSP_W-1:0] m_rsp_data,
    input  wire [   `THB_NUM_CLUSTERS-1:0] s_rsp_credit,
    // Acknowledgements
    output wire                            m_ack_valid,
    output wire [      `THB_CLUSTER_W-1:0] m_ack_cluster,
    output wire [         `THB_XACK_W-1:0] m_ack_data,
    input  wire [   `THB_NUM_CLUSTERS-1:0] s_ack_credit,
    // AXI write address
    output wire [       `THB_AXI_ID_W-1:0] m_axi_awid,
    output wire [         `THB_ADDR_W-1:0] m_axi_awaddr,
    output wire [      `THB_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                     2:0] m_axi_awsize,
    output wire [                     1:0] m_axi_awburst,
    output wire                            m_axi_awlock,
    output wire [                     3:0] m_axi_awcache,
    output wire [                     2:0] m_axi_awprot,
    output wire [                     3:0] m_axi_awqos,
    output wire [     `THB_AXI_ATOP_W-1:0] m_axi_awatop,
    output wire                            m_axi_awvalid,
    input  wire                            m_axi_awready,
    // AXI write data
    output wire [         `THB_BEAT_W-1:0] m_axi_wdata,
    output wire [         `THB_MASK_W-1:0] m_axi_wstrb,
    output wire                            m_axi_wlast,
    output wire [       `THB_POISON_W-1:0] m_axi_wpoison,
    output wire                            m_axi_wvalid,
    input  wire                            m_axi_wready,
    // AXI write response
    input  wire [       `THB_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                     1:0] m_axi_bresp,
    input  wire                            m_axi_bvalid,
    output wire                            m_axi_bready,
    // AXI read address
    output wire [       `THB_AXI_ID_W-1:0] m_axi_arid,
    output wire [         `THB_ADDR_W-1:0] m_axi_araddr,
    output wire [      `THB_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                     2:0] m_axi_arsize,
    output wire [                     1:0] m_axi_arburst,
    output wire                            m_axi_arlock,
    output wire [                     3:0] m_axi_arcache,
    output wire [                     2:0] m_axi_arprot,
    output wire [                     3:0] m_axi_arqos,
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    // AXI read data
    input  wire [       `THB_AXI_ID_W-1:0] m_axi_rid,
    input  wire [         `THB_BEAT_W-1:0] m_axi_rdata,
    input  wire [                     1:0] m_axi_rresp,
    input  wire                            m_axi_rlast,
    input  wire [       `THB_POISON_W-1:0] m_axi_rpoison,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready,
    // Configuration
    input  wire [    `THB_CFG_RETRY_W-1:0] cfg_retry,
    input  wire [  `THB_CFG_TIMEOUT_W-1:0] cfg_timeout,
    input  wire                            cfg_scrub_enable,
    input  wire [    `THB_CFG_SCRUB_W-1:0] cfg_scrub_interval,
    // Surface table
    input  wire                            s_surf_wr_valid,
    input  wire [   `THB_SURF_INDEX_W-1:0] s_surf_wr_index,
    input  wire [         `THB_SURF_W-1:0] s_surf_wr_data,
    // Maintenance
    input  wire                            s_maint_valid,
    output wire                            s_maint_ready,
    input  wire [     `THB_MAINT_OP_W-1:0] s_maint_op,
    input  wire [         `THB_ADDR_W-1:0] s_maint_start,
    input  wire [         `THB_ADDR_W-1:0] s_maint_end,
    input  wire [   `THB_SURF_INDEX_W-1:0] s_maint_surface,
    output wire                            m_maint_done,
    output wire                            m_maint_err,
    // Error events
    output wire                            m_evt_valid,
    output wire [          `THB_EVT_W-1:0] m_evt_data,
    // Quarantine table
    output wire [`THB_L2_QUAR_ENTRIES-1:0] m_quar_valid,
    output wire                            m_quar_whole,
    output wire [`THB_L2_QUAR_TABLE_W-1:0] m_quar_entry,
    input  wire                            s_quar_clear_valid,
    input  wire [`THB_L2_QUAR_ENTRIES-1:0] s_quar_clear_entries,
    input  wire                            s_quar_clear_whole,
    output wire                            init_done
);

  localparam WAIT_W = `THB_L2_WAIT_W;
  localparam TRK_W = `THB_L2_TRK_W;
  localparam DESC_W = `THB_WD_W;
  localparam DEST_W = `THB_L2_DEST_W;
  localparam INFO_W = 11;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // Admission and pool
  wire [              WAIT_W:0] wait_free_count;
  wire [            WAIT_W-1:0] wait_free0;
  wire [            WAIT_W-1:0] wait_free1;
  wire [               TRK_W:0] trk_free_count;
  wire [                   7:0] wbb_room;
  wire [                   5:0] na_room;
  wire                          res_park;
  wire                          res_release;
  wire                          park_ok;
  wire                          alloc0;
  wire                          alloc1;
  wire [            DESC_W-1:0] alloc_desc0;
  wire [            DESC_W-1:0] alloc_desc1;
  wire [                   2:0] alloc_left;
  wire                          in_valid;
  wire                          in_ready;
  wire [            DESC_W-1:0] in_desc;
  wire [            WAIT_W-1:0] in_entry;
  wire                          in_entry_ready;
  wire                          land_valid;
  wire [            WAIT_W-1:0] land_entry;
  wire                          land_slot;
  wire [   `THB_L2_WDATA_W-1:0] land_data;
  wire [                   1:0] land_touched;
  wire [                   1:0] land_full;
  wire                          land_part_last;

  // Tracker candidates and grants
  wire                          fill_cand_valid;
  wire [             TRK_W-1:0] fill_cand_trk;
  wire [            WAIT_W-1:0] fill_cand_entry;
  wire [     `THB_L2_SET_W-1:0] fill_cand_set;
  wire                          fill_cand_none;
  wire                          line_cand_valid;
  wire [             TRK_W-1:0] line_cand_trk;
  wire [            WAIT_W-1:0] line_cand_entry;
  wire [     `THB_L2_SET_W-1:0] line_cand_set;
  wire                          line_cand_na;
  wire                          park_cand_valid;
  wire [             TRK_W-1:0] park_cand_trk;
  wire [            WAIT_W-1:0] park_cand_entry;
  wire [     `THB_L2_SET_W-1:0] park_cand_set;
  wire                          grant_fill;
  wire                          grant_line;
  wire                          grant_park;
  wire [             TRK_W-1:0] grant_trk;

  // Lookups
  wire [            WAIT_W-1:0] c_entry;
  wire                          refetch_valid;
  wire                          refetch_ready;
  wire [            WAIT_W-1:0] refetch_entry;
  wire [            DESC_W-1:0] refetch_desc;
  wire                          drop_beat;
  wire [     `THB_L2_WAITS-1:0] refetch_entries;
  wire [            DESC_W-1:0] c_desc;
  wire [                   3:0] c_touched;
  wire [                   3:0] c_full;
  wire                          c_wbb_valid;
  wire [     `THB_L2_WBB_W-1:0] c_wbb_id;
  wire                          c_deferred;
  wire                          c_deferred_epoch;
  wire                          cmd_defer;
  wire                          defer_epoch;
  wire                          bar_start;
  wire                          defer_clear;
  wire [             TRK_W-1:0] d_trk;
  wire [         `THB_TI_W-1:0] d_trk_info;
  wire [            WAIT_W-1:0] d_primary;
  wire [                   2:0] d_left;

  // Decide commands
  wire                          cmd_alloc;
  wire                          cmd_reuse;
  wire [         `THB_TA_W-1:0] cmd_alloc_info;
  wire                          cmd_join;
  wire                          cmd_park;
  wire                          cmd_park_pop;
  wire                          cmd_park_move;
  wire                          cmd_hold;
  wire                          cmd_line_done;
  wire                          cmd_inflight_dec;
  wire                          cmd_written;
  wire                          cmd_stale;
  wire [                   3:0] cmd_clean_poison;
  wire                          cmd_epoch;
  wire                          d_trk_stale;
  wire [             TRK_W-1:0] cmd_trk;
  wire [             TRK_W-1:0] cmd_trk2;
  wire [            WAIT_W-1:0] cmd_entry;
  wire [                   3:0] cmd_sectors;
  wire                          cmd_set_wbb;
  wire [     `THB_L2_WBB_W-1:0] cmd_wbb_id;
  wire                          cmd_part_done;
  wire                          cmd_own_done;
  wire [             TRK_W-1:0] free_trk;
  wire                          cur_gen;
  wire [                   1:0] gen_live;
  wire                          na_done_valid;
  wire [             TRK_W-1:0] na_done_trk;

  // Data engine
  wire                          mac_valid;
  wire [        `THB_MAC_W-1:0] mac_data;
  wire [    `THB_L2_MACQ_W-1:0] mac_count;
  wire                          start_valid;
  wire [             TRK_W-1:0] start_trk;
  wire                          fill_done_valid;
  wire [             TRK_W-1:0] fill_done_trk;
  wire                          wdone_valid;
  wire [            WAIT_W-1:0] wdone_entry;
  wire                          fw_valid;
  wire                          fw_ready;
  wire [         `THB_FW_W-1:0] fw_data;
  wire                          fw_block;

  // Output side
  wire                          na_valid;
  wire                          na_ready;
  wire [            WAIT_W-1:0] na_entry;
  wire [                   1:0] na_chunk;
  wire [       `THB_BEAT_W-1:0] na_data;
  wire                          na_err;
  wire [            WAIT_W-1:0] rsp_entry;
  wire [            DESC_W-1:0] rsp_desc;
  wire [                   2:0] rsp_left;
  wire                          beat_done_valid;
  wire [            WAIT_W-1:0] beat_done_entry;
  wire                          beat_done_fwd;
  wire                          fwd_valid;
  wire                          fwd_ready;
  wire [            WAIT_W-1:0] fwd_entry;
  wire [                   1:0] fwd_chunk;
  wire [       `THB_BEAT_W-1:0] fwd_data;
  wire                          fwd_err;
  wire [                   1:0] fwd_sectors;
  wire                          fwd_second;
  wire                          fwd_taken;
  wire                          wack_valid;
  wire [            INFO_W-1:0] wack_info;
  wire                          bar_push;
  wire [            INFO_W-1:0] bar_info;
  wire                          acq_valid;
  wire [            INFO_W-1:0] acq_info;
  wire                          bar_valid;
  wire                          bar_ready;
  wire                          bar_done;
  wire                          bar_err;
  wire                          bar_idle;

  // Data array
  wire                          cmd_valid;
  wire                          cmd_ready;
  wire                          cmd_write;
  wire [     `THB_L2_SET_W-1:0] cmd_set;
  wire [     `THB_L2_WAY_W-1:0] cmd_way;
  wire                          cmd_half;
  wire [       `THB_MASK_W-1:0] cmd_mask;
  wire [       `THB_BEAT_W-1:0] cmd_data;
  wire [            DEST_W-1:0] cmd_dest;
  wire                          cmd_pair;
  wire                          rd_valid;
  wire [       `THB_BEAT_W-1:0] rd_data;
  wire [            DEST_W-1:0] rd_dest;
  wire                          rd_half;
  wire [     `THB_POISON_W-1:0] rd_word_single;
  wire [     `THB_POISON_W-1:0] rd_word_double;
  wire                          mrg_valid;
  wire [       `THB_MASK_W-1:0] mrg_mask;
  wire [    `THB_L2_LINE_W-1:0] mrg_line;
  wire [            WAIT_W-1:0] look_entry;
  wire [            DESC_W-1:0] look_desc;
  wire                          wait_evt_valid;
  wire [        `THB_EVT_W-1:0] wait_evt_data;
  wire                          data_busy;

  // Memory interface
  wire                          rd_req_valid;
  wire                          rd_req_ready;
  wire [       `THB_ADDR_W-1:0] rd_req_addr;
  wire [                   3:0] rd_req_sectors;
  wire [                   7:0] rd_req_tag;
  wire                          fill_valid;
  wire                          fill_ready;
  wire [       `THB_BEAT_W-1:0] fill_data;
  wire [                   1:0] fill_chunk;
  wire [                   1:0] fill_sector_valid;
  wire [     `THB_POISON_W-1:0] fill_poison;
  wire [                   7:0] fill_tag;
  wire                          fill_meta;
  wire                          fill_last;
  wire                          fill_err;

  // Quarantine
  wire                          mif_rd_valid;
  wire                          mif_rd_ready;
  wire [       `THB_ADDR_W-1:0] mif_rd_addr;
  wire [                   3:0] mif_rd_sectors;
  wire [                   7:0] mif_rd_tag;
  wire                          mif_rd_meta;
  wire                          quar_req_hit;
  wire                          quar_req_set_hit;
  wire                          mif_fill_valid;
  wire                          mif_fill_ready;
  wire [       `THB_BEAT_W-1:0] mif_fill_data;
  wire [                   1:0] mif_fill_chunk;
  wire [                   1:0] mif_fill_sector_valid;
  wire [     `THB_POISON_W-1:0] mif_fill_poison;
  wire [                   7:0] mif_fill_tag;
  wire                          mif_fill_meta;
  wire                          mif_fill_last;
  wire                          mif_fill_err;
  wire                          wbb_alloc_valid;
  wire [       `THB_ADDR_W-1:0] wbb_alloc_addr;
  wire [     `THB_L2_WBB_W-1:0] wbb_alloc_id;
  wire [                   2:0] wbb_room_meta;
  wire                          wbb_wr_valid;
  wire [     `THB_L2_WBB_W-1:0] wbb_wr_id;
  wire                          wbb_wr_half;
  wire [       `THB_BEAT_W-1:0] wbb_wr_data;
  wire [       `THB_MASK_W-1:0] wbb_wr_mask;
  wire [     `THB_POISON_W-1:0] wbb_wr_poison;
  wire                          wbb_wr_last;
  wire                          wdone_mem_valid;
  wire [     `THB_L2_WBB_W-1:0] wdone_mem_id;
  wire [       `THB_ADDR_W-1:0] wdone_mem_addr;
  wire                          wdone_mem_err;
  wire                          match_valid;
  wire [                  32:0] match_line;
  wire                          match_hit;
  wire [     `THB_L2_WBB_W-1:0] match_id;
  wire                          mif_evt_valid;
  wire [        `THB_EVT_W-1:0] mif_evt_data;
  wire                          mif_busy;
  wire                          tag_evt_valid;
  wire [        `THB_EVT_W-1:0] tag_evt_data;

  // Managed blocks and metadata
  wire                          tag_init_done;
  wire                          meta_init_done;
  wire                          in_pair;
  wire [            WAIT_W-1:0] in_pair_entry;
  wire                          in_pair_ready;
  wire                          in_pair_full;
  wire                          wbb_spare;
  wire                          trk_spare;
  wire                          wack_err;
  wire                          cmd_hi;
  wire                          tag_match_valid;
  wire [                  32:0] tag_match_line;
  wire                          sib_valid;
  wire [                  32:0] sib_line;
  wire                          sib_grant;
  wire                          tag_look_valid;
  wire [       `THB_ADDR_W-1:0] tag_look_addr;
  wire                          code_look_valid;
  wire [       `THB_ADDR_W-1:0] code_look_addr;
  wire                          look_valid;
  wire                          look_valid_out;
  wire                          look_managed;
  wire                          look_compress;
  wire [ `THB_SURF_INDEX_W-1:0] look_surface;
  wire [       `THB_ZFMT_W-1:0] look_format;
  wire [                  31:0] look_clear;
  wire [       `THB_ADDR_W-1:0] look_meta_line;
  wire [`THB_META_NIBBLE_W-1:0] look_nibble;
  wire                          code_push;
  wire [       `THB_ADDR_W-1:0] code_push_addr;
  wire                          code_push_raw;
  wire [                   3:0] code_count;
  wire                          code_valid;
  wire                          code_ready;
  wire [    `THB_META_OP_W-1:0] code_op;
  wire [       `THB_ADDR_W-1:0] code_line;
  wire [`THB_META_NIBBLE_W-1:0] code_nibble;
  wire [      `THB_ZCODE_W-1:0] code_value;
  wire                          meta_code_valid;
  wire [   `THB_META_TAG_W-1:0] meta_code_tag;
  wire [      `THB_ZCODE_W-1:0] meta_code_value;
  wire                          meta_code_err;
  wire                          meta_lost_valid;
  wire                          meta_lost_ready;
  wire [       `THB_ADDR_W-1:0] meta_lost_line;
  wire                          quar_lost_valid;
  wire                          quar_lost_ready;
  wire [       `THB_ADDR_W-1:0] quar_lost_addr;
  wire                          meta_rd_valid;
  wire                          meta_rd_ready;
  wire [       `THB_ADDR_W-1:0] meta_rd_addr;
  wire [   `THB_META_TRK_W-1:0] meta_rd_tag;
  wire                          meta_fill_ready;
  wire                          meta_wb_valid;
  wire                          meta_wb_ready;
  wire [       `THB_ADDR_W-1:0] meta_wb_addr;
  wire [       `THB_BEAT_W-1:0] meta_wb_data;
  wire [     `THB_POISON_W-1:0] meta_wb_poison;
  wire                          meta_maint_valid;
  wire [ `THB_META_MAINT_W-1:0] meta_maint_op;
  wire                          meta_maint_ready;
  wire                          meta_maint_done;
  wire                          meta_maint_err;
  wire                          meta_evt_valid;
  wire [        `THB_EVT_W-1:0] meta_evt_data;
  wire                          trk_rd_valid;
  wire                          trk_rd_ready;
  wire [       `THB_ADDR_W-1:0] trk_rd_addr;
  wire [                   3:0] trk_rd_sectors;
  wire [                   3:0] trk_rd_even;
  wire [                   7:0] trk_rd_tag;
  wire                          trk_fill_ready;
  wire                          rd_req_meta;

  wire                          dec_wbb_alloc_valid;
  wire [       `THB_ADDR_W-1:0] dec_wbb_alloc_addr;
  wire                          dq_wbb_valid;
  wire [     `THB_L2_WBB_W-1:0] dq_wbb_id;
  wire                          dq_wbb_half;
  wire [       `THB_BEAT_W-1:0] dq_wbb_data;
  wire [       `THB_MASK_W-1:0] dq_wbb_mask;
  wire [     `THB_POISON_W-1:0] dq_wbb_poison;
  wire                          dq_wbb_last;
  wire                          meta_wb_take;
  wire                          meta_wb_done;
  reg                           meta_hold_reg;
  reg  [     `THB_L2_WBB_W-1:0] meta_hold_id_reg;
  reg                           meta_hold_half_reg;
  reg  [       `THB_BEAT_W-1:0] meta_hold_data_reg;
  reg  [     `THB_POISON_W-1:0] meta_hold_poison_reg;
  reg  [       `THB_ADDR_W-1:0] meta_wb_line             [0:3];

  wire                          code_read;
  wire [   `THB_META_TAG_W-1:0] code_tag;
  wire                          slot_valid;
  wire                          slot_grant;
  wire [   `THB_L2_ZSLOT_W-1:0] slot_id;
  wire                          slot_free_valid;
  wire [   `THB_L2_ZSLOT_W-1:0] slot_free;
  wire [                   1:0] zwr_valid;
  wire [   `THB_L2_ZSLOT_W-1:0] zwr_slot;
  wire [                   1:0] zwr_beat;
  wire [                   1:0] zwr_poison;
  wire                          zblock_valid;
  wire                          zblock_ready;
  wire [         `THB_ZB_W-1:0] zblock_data;
  wire                          dec_valid;
  wire                          dec_ready;
  wire [             TRK_W-1:0] dec_trk;
  wire [                   1:0] dec_index;
  wire [       `THB_BEAT_W-1:0] dec_data;
  wire                          dec_poison;
  wire [                   1:0] dec_sectors;
  wire                          dec_last;
  wire                          dec_check_fail;
  wire [                  32:0] dec_line;
  wire                          dec_transit;
  wire                          zev_evt_valid;
  wire                          zev_evt_double;
  wire                          zev_evt_fatal;
  wire [     `THB_L2_WBB_W-1:0] zev_evt_wbb;
  wire [                   5:0] zev_evt_row;

  wire                          zev_beat;
  wire                          zev_wbb_valid;
  wire                          zev_wbb_ready;
  wire [     `THB_L2_WBB_W-1:0] zev_wbb_id;
  wire                          zev_wbb_half;
  wire [       `THB_BEAT_W-1:0] zev_wbb_data;
  wire [       `THB_MASK_W-1:0] zev_wbb_mask;
  wire [     `THB_POISON_W-1:0] zev_wbb_poison;
  wire                          zev_wbb_last;
  wire                          dq_wbb_take;

  // Atomics
  wire                          dq_cmd_valid;
  wire                          dq_cmd_ready;
  wire                          dq_cmd_write;
  wire [     `THB_L2_SET_W-1:0] dq_cmd_set;
  wire [     `THB_L2_WAY_W-1:0] dq_cmd_way;
  wire                          dq_cmd_half;
  wire [       `THB_MASK_W-1:0] dq_cmd_mask;
  wire [       `THB_BEAT_W-1:0] dq_cmd_data;
  wire [            DEST_W-1:0] dq_cmd_dest;
  wire                          dq_cmd_pair;
  wire                          side_write;
  wire [                   1:0] side_bank;
  wire [       `THB_BEAT_W-1:0] side_data;
  wire                          side_room;
  wire                          arr_cmd_block;
  wire [     `THB_POISON_W-1:0] arr_cmd_poison;
  wire                          trk_out_rd_valid;
  wire                          trk_out_rd_ready;
  wire [       `THB_ADDR_W-1:0] trk_out_rd_addr;
  wire [                   3:0] trk_out_rd_sectors;
  wire [                   7:0] trk_out_rd_tag;
  wire                          trk_in_fill_valid;
  wire                          trk_in_fill_ready;
  wire [       `THB_BEAT_W-1:0] trk_in_fill_data;
  wire [                   1:0] trk_in_fill_chunk;
  wire [                   1:0] trk_in_fill_sector_valid;
  wire [                   7:0] trk_in_fill_tag;
  wire                          trk_in_fill_last;
  wire                          trk_in_fill_err;
  wire [     `THB_POISON_W-1:0] trk_in_fill_poison;
  wire                          trk_na_valid;
  wire                          trk_na_ready;
  wire [            WAIT_W-1:0] trk_na_entry;
  wire [                   1:0] trk_na_chunk;
  wire [       `THB_BEAT_W-1:0] trk_na_data;
  wire                          trk_na_err;
  wire                          amo_valid;
  wire                          amo_ready;
  wire [       `THB_ADDR_W-1:0] amo_addr;
  wire [     `THB_AMO_OP_W-1:0] amo_op;
  wire                          amo_size;
  wire [   `THB_AMO_DATA_W-1:0] amo_operand;
  wire [   `THB_AMO_DATA_W-1:0] amo_compare;
  wire [                   7:0] amo_tag;
  wire                          amo_res_valid;
  wire                          amo_res_ready;
  wire [                   7:0] amo_res_tag;
  wire [       `THB_BEAT_W-1:0] amo_res_data;
  wire                          amo_res_err;
  wire                          amo_mif_valid;
  wire                          amo_mif_ready;
  wire                          amo_lost;
  wire [       `THB_ADDR_W-1:0] amo_lost_addr;
  wire                          amo_lost_ready;
  wire                          amo_lost_valid;
  wire                          amo_mem_idle;
  wire [  `THB_L2_TRACKERS-1:0] amo_rd_block;
  wire                          amo_busy;
  wire                          out_bar_valid;

  // Maintenance and scrub
  wire                          maint_cand_valid;
  wire [     `THB_L2_SET_W-1:0] maint_cand_set;
  wire                          maint_cand_block;
  wire [     `THB_L2_TAG_W-1:0] maint_cand_tag;
  wire                          grant_maint;
  wire                          new_hold;
  wire [                   1:0] d_maint_kind;
  wire [     `THB_L2_WAY_W-1:0] d_maint_way;
  wire [     `THB_L2_TAG_W-1:0] d_maint_tag;
  wire [                   2:0] d_maint_action;
  wire [                   3:0] d_maint_sectors;
  wire                          maint_rsp_valid;
  wire [     `THB_L2_SET_W-1:0] maint_rsp_set;
  wire [                   1:0] maint_rsp_status;
  wire [     `THB_L2_ROW_W-1:0] maint_rsp_entries;
  wire                          maint_rsp_write;
  wire [     `THB_L2_WBB_W-1:0] maint_rsp_wbb;
  wire                          maint_respin;
  wire                          pair_live;
  wire                          park_empty;
  wire                          meta_code_in_valid;
  wire                          meta_code_in_ready;
  wire [    `THB_META_OP_W-1:0] meta_code_in_op;
  wire [       `THB_ADDR_W-1:0] meta_code_in_line;
  wire                          arr_cmd_valid;
  wire                          arr_cmd_ready;
  wire                          arr_cmd_write;
  wire [     `THB_L2_SET_W-1:0] arr_cmd_set;
  wire [     `THB_L2_WAY_W-1:0] arr_cmd_way;
  wire                          arr_cmd_half;
  wire [       `THB_MASK_W-1:0] arr_cmd_mask;
  wire [       `THB_BEAT_W-1:0] arr_cmd_data;
  wire [            DEST_W-1:0] arr_cmd_dest;
  wire                          arr_cmd_pair;
  wire                          rd_client_valid;
  wire                          scrub_evt_valid;
  wire [        `THB_EVT_W-1:0] scrub_evt_data;
  wire                          maint_busy;

  assign init_done = tag_init_done && meta_init_done;

  // ===========================================================================
  // Metadata cache and surface lookup
  // ===========================================================================

  thb_meta #(
      .SLICE_ID(SLICE_ID)
  ) u_meta (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_surf_wr_valid (s_surf_wr_valid),
      .s_surf_wr_index (s_surf_wr_index),
      .s_surf_wr_data  (s_surf_wr_data),
      .s_look_valid    (look_valid),
      .s_look_addr     (tag_look_valid ? tag_look_addr : code_look_addr),
      .m_look_valid    (look_valid_out),
      .m_look_managed  (look_managed),
      .m_look_compress (look_compress),
      .m_look_surface  (look_surface),
      .m_look_format   (look_format),
      .m_look_clear    (look_clear),
      .m_look_meta_line(look_meta_line),
      .m_look_nibble   (look_nibble),
      .s_code_valid    (meta_code_in_valid),
      .s_code_ready    (meta_code_in_ready),
      .s_code_op       (meta_code_in_op),
      .s_code_line     (meta_code_in_line),
      .s_code_nibble   (code_nibble),
      .s_code_value    (code_value),
      .s_code_tag      (code_tag),
      .m_code_valid    (meta_code_valid),
      .m_code_ready    (1'b1),
      .m_code_tag      (meta_code_tag),
      .m_code_value    (meta_code_value),
      .m_code_err      (meta_code_err),
      .m_rd_valid      (meta_rd_valid),
      .m_rd_ready      (meta_rd_ready),
      .m_rd_addr       (meta_rd_addr),
      .m_rd_tag        (meta_rd_tag),
      .s_fill_valid    (fill_valid && fill_meta),
      .s_fill_ready    (meta_fill_ready),
      .s_fill_data     (fill_data),
      .s_fill_tag      (fill_tag[`THB_META_TRK_W-1:0]),
      .s_fill_err      (fill_err),
      .s_fill_poison   (fill_poison),
      .m_wb_valid      (meta_wb_valid),
      .m_wb_ready      (meta_wb_ready),
      .m_wb_addr       (meta_wb_addr),
      .m_wb_data       (meta_wb_data),
      .m_wb_poison     (meta_wb_poison),
      .s_wb_done_valid (meta_wb_done),
      .s_wb_done_addr  (meta_wb_line[wdone_mem_id[1:0]]),
      .s_wb_done_err   (wdone_mem_err),
      .s_maint_valid   (meta_maint_valid),
      .s_maint_ready   (meta_maint_ready),
      .s_maint_op      (meta_maint_op),
      .m_maint_done    (meta_maint_done),
      .m_maint_err     (meta_maint_err),
      .m_lost_valid    (meta_lost_valid),
      .m_lost_ready    (meta_lost_ready),
      .m_lost_line     (meta_lost_line),
      .m_evt_valid     (meta_evt_valid),
      .m_evt_data      (meta_evt_data),
      .init_done       (meta_init_done)
  );

  assign look_valid = tag_look_valid || code_look_valid;

  // ---- Code table, compressor and decompressor
  thb_l2_slice_zpath u_zpath (
      .clk(clk),
      .rst_n(rst_n),
      .free_trk(free_trk),
      .rd_data(rd_data),
      .rd_dest(rd_dest),
      .rd_word_double(rd_word_double),
      .fill_data(fill_data),
      .tag_look_valid(tag_look_valid),
      .code_look_valid(code_look_valid),
      .code_look_addr(code_look_addr),
      .look_valid_out(look_valid_out),
      .look_managed(look_managed),
      .look_compress(look_compress),
      .look_format(look_format),
      .look_clear(look_clear),
      .look_meta_line(look_meta_line),
      .look_nibble(look_nibble),
      .code_push(code_push),
      .code_push_addr(code_push_addr),
      .code_push_raw(code_push_raw),
      .code_count(code_count),
      .code_valid(code_valid),
      .code_ready(code_ready),
      .code_op(code_op),
      .code_line(code_line),
      .code_nibble(code_nibble),
      .code_value(code_value),
      .code_read(code_read),
      .code_tag(code_tag),
      .slot_valid(slot_valid),
      .slot_grant(slot_grant),
      .slot_id(slot_id),
      .slot_free_valid(slot_free_valid),
      .slot_free(slot_free),
      .zwr_valid(zwr_valid),
      .zwr_slot(zwr_slot),
      .zwr_beat(zwr_beat),
      .zwr_poison(zwr_poison),
      .zblock_valid(zblock_valid),
      .zblock_ready(zblock_ready),
      .zblock_data(zblock_data),
      .dec_valid(dec_valid),
      .dec_ready(dec_ready),
      .dec_trk(dec_trk),
      .dec_index(dec_index),
      .dec_data(dec_data),
      .dec_poison(dec_poison),
      .dec_sectors(dec_sectors),
      .dec_last(dec_last),
      .dec_check_fail(dec_check_fail),
      .dec_transit(dec_transit),
      .zev_beat(zev_beat),
      .zev_wbb_valid(zev_wbb_valid),
      .zev_wbb_ready(zev_wbb_ready),
      .zev_wbb_id(zev_wbb_id),
      .zev_wbb_half(zev_wbb_half),
      .zev_wbb_data(zev_wbb_data),
      .zev_wbb_mask(zev_wbb_mask),
      .zev_wbb_poison(zev_wbb_poison),
      .zev_wbb_last(zev_wbb_last),
      .zev_evt_valid(zev_evt_valid),
      .zev_evt_double(zev_evt_double),
      .zev_evt_fatal(zev_evt_fatal),
      .zev_evt_wbb(zev_evt_wbb),
      .zev_evt_row(zev_evt_row),
      .rd_client_valid(rd_client_valid)
  );

  // ---- Metadata write-backs into the reserved WBB entries
  localparam META_WBB_FIRST = 124;


  // The decide stage owns the allocation port, the data engine the write port
  assign meta_wb_ready = !meta_hold_reg && !dec_wbb_alloc_valid && (wbb_room_meta != 3'd0);
  assign meta_wb_take = meta_wb_valid && meta_wb_ready;
  assign wbb_alloc_valid = dec_wbb_alloc_valid || meta_wb_take;
  assign wbb_alloc_addr = dec_wbb_alloc_valid ? dec_wbb_alloc_addr :
      {meta_wb_addr[`THB_ADDR_W-1:7], 7'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_hold_reg <= 1'b0;
    end else if (meta_wb_take) begin
      meta_hold_reg <= 1'b1;
    end else if (!dq_wbb_take && !zev_wbb_valid) begin
      meta_hold_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (meta_wb_take) begin
      meta_hold_id_reg <= wbb_alloc_id;
      meta_hold_half_reg <= meta_wb_addr[6];
      meta_hold_data_reg <= meta_wb_data;
      meta_hold_poison_reg <= meta_wb_poison;
      meta_wb_line[wbb_alloc_id[1:0]] <= meta_wb_addr;
    end
  end

  // The data engine first, then the compressor, then a metadata line. A
  // managed eviction beat goes to the compressor instead.
  assign dq_wbb_take = dq_wbb_valid && !zev_beat;
  assign zev_wbb_ready = !dq_wbb_take;
  assign wbb_wr_valid = dq_wbb_take || zev_wbb_valid || meta_hold_reg;
  assign wbb_wr_id = dq_wbb_take ? dq_wbb_id : (zev_wbb_valid ? zev_wbb_id : meta_hold_id_reg);
  assign wbb_wr_half = dq_wbb_take ? dq_wbb_half :
      (zev_wbb_valid ? zev_wbb_half : meta_hold_half_reg);
  assign wbb_wr_data = dq_wbb_take ? dq_wbb_data :
      (zev_wbb_valid ? zev_wbb_data : meta_hold_data_reg);
  assign wbb_wr_mask = dq_wbb_take ? dq_wbb_mask :
      (zev_wbb_valid ? zev_wbb_mask : {`THB_MASK_W{1'b1}});
  assign wbb_wr_poison = dq_wbb_take ? dq_wbb_poison :
      (zev_wbb_valid ? zev_wbb_poison : meta_hold_poison_reg);
  assign wbb_wr_last = dq_wbb_take ? dq_wbb_last : (zev_wbb_valid ? zev_wbb_last : 1'b1);
  assign meta_wb_done = wdone_mem_valid && (wdone_mem_id >= META_WBB_FIRST[`THB_L2_WBB_W-1:0]);

  // Write-back matches: the tag pipeline first, then pair trackers
  assign match_valid = tag_match_valid || sib_valid;
  assign match_line = tag_match_valid ? tag_match_line : sib_line;
  assign sib_grant = sib_valid && !tag_match_valid;

  // Only a block payload reads more than four sectors. An odd count of those
  // is rounded up to whole 64-byte beats, because memory returns an odd
  // count in 32-byte beats.
  assign trk_rd_even = (trk_rd_sectors > 4'd4) ? (trk_rd_sectors + {3'd0, trk_rd_sectors[0]}) :
      trk_rd_sectors;

  // Memory reads: metadata lines first, since data trackers may wait on them
  assign rd_req_meta = meta_rd_valid;
  assign rd_req_valid = meta_rd_valid || trk_rd_valid;
  assign rd_req_addr = meta_rd_valid ? meta_rd_addr : trk_rd_addr;
  assign rd_req_sectors = meta_rd_valid ? 4'd2 : trk_rd_even;
  assign rd_req_tag = meta_rd_valid ? {{(8 - `THB_META_TRK_W) {1'b0}}, meta_rd_tag} : trk_rd_tag;
  assign meta_rd_ready = rd_req_ready;
  assign trk_rd_ready = rd_req_ready && !meta_rd_valid;
  assign fill_ready = fill_meta ? meta_fill_ready : trk_fill_ready;

  // ===========================================================================
  // Admission
  // ===========================================================================

  // ===========================================================================
  // Response room
  // ===========================================================================

  wire                         room_release;
  wire [   `THB_CLUSTER_W-1:0] room_cluster;
  wire                         room_two;
  wire [        `THB_RI_W-1:0] fill_cand_room;
  wire [        `THB_RI_W-1:0] line_cand_room;
  wire [        `THB_RI_W-1:0] park_cand_room;
  wire                         fill_room_ok;
  wire                         line_room_ok;
  wire                         park_room_ok;
  wire                         fwd_claim;
  wire [   `THB_CLUSTER_W-1:0] fwd_cluster;
  wire                         fwd_two;
  wire                         fwd_room;
  wire [`THB_NUM_CLUSTERS-1:0] replay_wait;
  wire [`THB_NUM_CLUSTERS-1:0] fwd_room_one;
  wire [`THB_NUM_CLUSTERS-1:0] fwd_room_two;
  wire [`THB_NUM_CLUSTERS-1:0] fwd_room_four;
  wire [    `THB_L2_WAITS-1:0] block_held;

  thb_l2_adm u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_data     (s_req_data),
      .s_req_cluster  (s_req_cluster),
      .m_req_admit    (m_req_admit),
      .s_wd_valid     (s_wd_valid),
      .s_wd_ready     (s_wd_ready),
      .s_wd_data      (s_wd_data),
      .s_rsp_credit   (s_rsp_credit),
      .s_ack_credit   (s_ack_credit),
      .room_release   (room_release),
      .room_cluster   (room_cluster),
      .room_two       (room_two),
      .fill_cand_room (fill_cand_room),
      .line_cand_room (line_cand_room),
      .park_cand_room (park_cand_room),
      .fill_room_ok   (fill_room_ok),
      .line_room_ok   (line_room_ok),
      .park_room_ok   (park_room_ok),
      .grant_fill     (grant_fill),
      .grant_line     (grant_line),
      .grant_park     (grant_park),
      .fwd_claim      (fwd_claim),
      .fwd_cluster    (fwd_cluster),
      .fwd_two        (fwd_two),
      .fwd_room       (fwd_room),
      .replay_wait    (replay_wait),
      .fwd_room_one   (fwd_room_one),
      .fwd_room_two   (fwd_room_two),
      .fwd_room_four  (fwd_room_four),
      .wait_free_count(wait_free_count),
      .wait_free0     (wait_free0),
      .wait_free1     (wait_free1),
      .trk_free_count (trk_free_count),
      .wbb_room       (wbb_room),
      .na_room        (na_room),
      .res_park       (res_park),
      .res_release    (res_release),
      .park_ok        (park_ok),
      .wbb_spare      (wbb_spare),
      .trk_spare      (trk_spare),
      .alloc0         (alloc0),
      .alloc1         (alloc1),
      .alloc_desc0    (alloc_desc0),
      .alloc_desc1    (alloc_desc1),
      .alloc_left     (alloc_left),
      .m_in_valid     (in_valid),
      .m_in_ready     (in_ready),
      .m_in_desc      (in_desc),
      .m_in_entry     (in_entry),
      .m_in_pair      (in_pair),
      .m_in_pair_entry(in_pair_entry),
      .s_refetch_valid(refetch_valid),
      .s_refetch_ready(refetch_ready),
      .s_refetch_entry(refetch_entry),
      .s_refetch_desc (refetch_desc),
      .land_valid     (land_valid),
      .land_entry     (land_entry),
      .land_slot      (land_slot),
      .land_data      (land_data),
      .land_touched   (land_touched),
      .land_full      (land_full),
      .land_part_last (land_part_last)
  );

  // ===========================================================================
  // Tag pipeline
  // ===========================================================================

  thb_l2_tag #(
      .SLICE_ID(SLICE_ID)
  ) u_tag (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (tag_init_done),
      .s_in_valid       (in_valid),
      .s_in_ready       (in_ready),
      .s_in_desc        (in_desc),
      .s_in_entry       (in_entry),
      .in_entry_ready   (in_entry_ready),
      .in_pair          (in_pair),
      .in_pair_ready    (in_pair_ready),
      .in_pair_full     (in_pair_full),
      .fill_cand_valid  (fill_cand_valid),
      .fill_cand_trk    (fill_cand_trk),
      .fill_cand_entry  (fill_cand_entry),
      .fill_cand_set    (fill_cand_set),
      .fill_cand_none   (fill_cand_none),
      .line_cand_valid  (line_cand_valid),
      .line_cand_trk    (line_cand_trk),
      .line_cand_entry  (line_cand_entry),
      .line_cand_set    (line_cand_set),
      .line_cand_na     (line_cand_na),
      .park_cand_valid  (park_cand_valid),
      .park_cand_trk    (park_cand_trk),
      .park_cand_entry  (park_cand_entry),
      .park_cand_set    (park_cand_set),
      .park_ok          (park_ok),
      .grant_fill       (grant_fill),
      .grant_line       (grant_line),
      .grant_park       (grant_park),
      .grant_trk        (grant_trk),
      .fill_room_ok     (fill_room_ok),
      .line_room_ok     (line_room_ok),
      .park_room_ok     (park_room_ok),
      .maint_cand_valid (maint_cand_valid),
      .maint_cand_set   (maint_cand_set),
      .maint_cand_block (maint_cand_block),
      .maint_cand_tag   (maint_cand_tag),
      .grant_maint      (grant_maint),
      .new_hold         (new_hold),
      .d_maint_kind     (d_maint_kind),
      .d_maint_way      (d_maint_way),
      .d_maint_tag      (d_maint_tag),
      .d_maint_action   (d_maint_action),
      .d_maint_sectors  (d_maint_sectors),
      .m_maint_rsp_valid(maint_rsp_valid),
      .m_maint_rsp_set  (maint_rsp_set),
      .m_maint_status   (maint_rsp_status),
      .m_maint_entries  (maint_rsp_entries),
      .m_maint_rsp_write(maint_rsp_write),
      .m_maint_rsp_wbb  (maint_rsp_wbb),
      .m_maint_respin   (maint_respin),
      .c_entry          (c_entry),
      .c_desc           (c_desc),
      .c_refetch        (refetch_entries[c_entry]),
      .c_touched        (c_touched),
      .c_full           (c_full),
      .c_wbb_valid      (c_wbb_valid),
      .c_wbb_id         (c_wbb_id),
      .c_deferred       (c_deferred),
      .c_deferred_epoch (c_deferred_epoch),
      .d_trk            (d_trk),
      .d_trk_info       (d_trk_info),
      .d_trk_stale      (d_trk_stale),
      .d_primary        (d_primary),
      .d_left           (d_left),
      .cmd_alloc        (cmd_alloc),
      .cmd_reuse        (cmd_reuse),
      .cmd_alloc_info   (cmd_alloc_info),
      .cmd_join         (cmd_join),
      .cmd_park         (cmd_park),
      .cmd_park_pop     (cmd_park_pop),
      .cmd_park_move    (cmd_park_move),
      .cmd_hold         (cmd_hold),
      .cmd_line_done    (cmd_line_done),
      .cmd_inflight_dec (cmd_inflight_dec),
      .cmd_written      (cmd_written),
      .cmd_stale        (cmd_stale),
      .cmd_clean_poison (cmd_clean_poison),
      .cmd_epoch        (cmd_epoch),
      .cmd_trk          (cmd_trk),
      .cmd_trk2         (cmd_trk2),
      .cmd_entry        (cmd_entry),
      .cmd_sectors      (cmd_sectors),
      .cmd_set_wbb      (cmd_set_wbb),
      .cmd_wbb_id       (cmd_wbb_id),
      .cmd_defer        (cmd_defer),
      .defer_epoch      (defer_epoch),
      .cmd_part_done    (cmd_part_done),
      .cmd_own_done     (cmd_own_done),
      .free_trk         (free_trk),
      .cur_gen          (cur_gen),
      .gen_live         (gen_live),
      .na_done_valid    (na_done_valid),
      .na_done_trk      (na_done_trk),
      .na_room          (na_room),
      .res_park         (res_park),
      .res_release      (res_release),
      .room_release     (room_release),
      .room_cluster     (room_cluster),
      .room_two         (room_two),
      .m_mac_valid      (mac_valid),
      .m_mac_data       (mac_data),
      .mac_count        (mac_count),
      .m_wbb_alloc_valid(dec_wbb_alloc_valid),
      .m_wbb_alloc_addr (dec_wbb_alloc_addr),
      .wbb_alloc_id     (wbb_alloc_id),
      .m_match_valid    (tag_match_valid),
      .m_match_line     (tag_match_line),
      .match_hit        (match_hit),
      .match_id         (match_id),
      .wdone_valid      (wdone_mem_valid),
      .wdone_id         (wdone_mem_id),
      .m_wack_valid     (wack_valid),
      .m_wack_info      (wack_info),
      .m_bar_push       (bar_push),
      .m_bar_info       (bar_info),
      .m_acq_valid      (acq_valid),
      .m_acq_info       (acq_info),
      .s_bar_start      (bar_start),
      .m_defer_clear    (defer_clear),
      .m_look_valid     (tag_look_valid),
      .m_look_addr      (tag_look_addr),
      .s_quar_hit       (quar_req_hit),
      .s_quar_set_hit   (quar_req_set_hit),
      .look_managed     (look_managed),
      .look_format      (look_format),
      .look_clear       (look_clear),
      .wbb_spare        (wbb_spare),
      .trk_spare        (trk_spare),
      .m_wack_err       (wack_err),
      .cmd_hi           (cmd_hi),
      .m_code_push      (code_push),
      .m_code_raw       (code_push_raw),
      .m_code_read      (code_read),
      .m_code_addr      (code_push_addr),
      .code_count       (code_count),
      .m_evt_valid      (tag_evt_valid),
      .m_evt_data       (tag_evt_data)
  );

  // ===========================================================================
  // Trackers and wait entries
  // ===========================================================================

  thb_l2_trk u_trk (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc0             (alloc0),
      .alloc1             (alloc1),
      .alloc_desc0        (alloc_desc0),
      .alloc_desc1        (alloc_desc1),
      .alloc_left         (alloc_left),
      .wait_free0         (wait_free0),
      .wait_free1         (wait_free1),
      .wait_free_count    (wait_free_count),
      .land_valid         (land_valid),
      .land_entry         (land_entry),
      .land_slot          (land_slot),
      .land_touched       (land_touched),
      .land_full          (land_full),
      .land_part_last     (land_part_last),
      .in_entry           (in_entry),
      .in_entry_ready     (in_entry_ready),
      .in_pair_entry      (in_pair_entry),
      .in_pair_ready      (in_pair_ready),
      .in_pair_full       (in_pair_full),
      .fill_cand_valid    (fill_cand_valid),
      .fill_cand_trk      (fill_cand_trk),
      .fill_cand_entry    (fill_cand_entry),
      .fill_cand_set      (fill_cand_set),
      .fill_cand_none     (fill_cand_none),
      .line_cand_valid    (line_cand_valid),
      .line_cand_trk      (line_cand_trk),
      .line_cand_entry    (line_cand_entry),
      .line_cand_set      (line_cand_set),
      .line_cand_na       (line_cand_na),
      .park_cand_valid    (park_cand_valid),
      .park_cand_trk      (park_cand_trk),
      .park_cand_entry    (park_cand_entry),
      .park_cand_set      (park_cand_set),
      .grant_fill         (grant_fill),
      .grant_line         (grant_line),
      .grant_park         (grant_park),
      .grant_trk          (grant_trk),
      .block_held         (block_held),
      .fill_cand_room     (fill_cand_room),
      .line_cand_room     (line_cand_room),
      .park_cand_room     (park_cand_room),
      .fill_room_ok       (fill_room_ok),
      .line_room_ok       (line_room_ok),
      .park_room_ok       (park_room_ok),
      .replay_wait        (replay_wait),
      .c_entry            (c_entry),
      .c_desc             (c_desc),
      .c_touched          (c_touched),
      .c_full             (c_full),
      .c_wbb_valid        (c_wbb_valid),
      .c_wbb_id           (c_wbb_id),
      .c_deferred         (c_deferred),
      .c_deferred_epoch   (c_deferred_epoch),
      .d_trk              (d_trk),
      .d_trk_info         (d_trk_info),
      .d_primary          (d_primary),
      .d_left             (d_left),
      .cmd_alloc          (cmd_alloc),
      .cmd_reuse          (cmd_reuse),
      .cmd_alloc_info     (cmd_alloc_info),
      .cmd_join           (cmd_join),
      .cmd_park           (cmd_park),
      .cmd_park_pop       (cmd_park_pop),
      .cmd_park_move      (cmd_park_move),
      .cmd_hold           (cmd_hold),
      .cmd_line_done      (cmd_line_done),
      .cmd_inflight_dec   (cmd_inflight_dec),
      .cmd_written        (cmd_written),
      .cmd_clean_poison   (cmd_clean_poison),
      .cmd_stale          (cmd_stale),
      .rd_block           (amo_rd_block),
      .cmd_hi             (cmd_hi),
      .cmd_trk            (cmd_trk),
      .cmd_trk2           (cmd_trk2),
      .cmd_entry          (cmd_entry),
      .cmd_sectors        (cmd_sectors),
      .cmd_set_wbb        (cmd_set_wbb),
      .cmd_wbb_id         (cmd_wbb_id),
      .cmd_defer          (cmd_defer),
      .defer_epoch        (defer_epoch),
      .cmd_part_done      (cmd_part_done),
      .cmd_own_done       (cmd_own_done),
      .free_trk           (free_trk),
      .trk_free_count     (trk_free_count),
      .cur_gen            (cur_gen),
      .gen_live           (gen_live),
      .pair_live          (pair_live),
      .park_empty         (park_empty),
      .na_done_valid      (na_done_valid),
      .na_done_trk        (na_done_trk),
      .start_valid        (start_valid),
      .start_trk          (start_trk),
      .fill_done_valid    (fill_done_valid),
      .fill_done_trk      (fill_done_trk),
      .wdone_valid        (wdone_valid),
      .wdone_entry        (wdone_entry),
      .m_fw_valid         (fw_valid),
      .m_fw_ready         (fw_ready),
      .m_fw_data          (fw_data),
      .m_fw_block         (fw_block),
      .m_rd_valid         (trk_out_rd_valid),
      .m_rd_ready         (trk_out_rd_ready),
      .m_rd_addr          (trk_out_rd_addr),
      .m_rd_sectors       (trk_out_rd_sectors),
      .m_rd_tag           (trk_out_rd_tag),
      .s_fill_valid       (trk_in_fill_valid),
      .s_fill_ready       (trk_in_fill_ready),
      .s_fill_data        (trk_in_fill_data),
      .s_fill_chunk       (trk_in_fill_chunk),
      .s_fill_sector_valid(trk_in_fill_sector_valid),
      .s_fill_tag         (trk_in_fill_tag),
      .s_fill_last        (trk_in_fill_last),
      .s_fill_err         (trk_in_fill_err),
      .s_fill_poison      (trk_in_fill_poison),
      .s_code_valid       (meta_code_valid),
      .s_code_tag         (meta_code_tag),
      .s_code_value       (meta_code_value),
      .s_code_err         (meta_code_err),
      .m_slot_valid       (slot_valid),
      .slot_grant         (slot_grant),
      .slot_id            (slot_id),
      .m_free_valid       (slot_free_valid),
      .m_free_slot        (slot_free),
      .m_zwr_valid        (zwr_valid),
      .m_zwr_slot         (zwr_slot),
      .m_zwr_beat         (zwr_beat),
      .m_zwr_poison       (zwr_poison),
      .m_block_valid      (zblock_valid),
      .m_block_ready      (zblock_ready),
      .m_block_data       (zblock_data),
      .s_dec_valid        (dec_valid),
      .s_dec_ready        (dec_ready),
      .s_dec_trk          (dec_trk),
      .s_dec_index        (dec_index),
      .s_dec_data         (dec_data),
      .s_dec_poison       (dec_poison),
      .s_dec_sectors      (dec_sectors),
      .s_dec_last         (dec_last),
      .dec_line           (dec_line),
      .mem_wdone_valid    (wdone_mem_valid),
      .mem_wdone_id       (wdone_mem_id),
      .m_sib_valid        (sib_valid),
      .m_sib_line         (sib_line),
      .sib_grant          (sib_grant),
      .sib_hit            (match_hit),
      .sib_id             (match_id),
      .m_fwd_valid        (fwd_valid),
      .m_fwd_ready        (fwd_ready),
      .m_fwd_entry        (fwd_entry),
      .m_fwd_chunk        (fwd_chunk),
      .m_fwd_data         (fwd_data),
      .m_fwd_err          (fwd_err),
      .m_fwd_sectors      (fwd_sectors),
      .m_fwd_second       (fwd_second),
      .fwd_taken          (fwd_taken),
      .m_na_valid         (trk_na_valid),
      .m_na_ready         (trk_na_ready),
      .m_na_entry         (trk_na_entry),
      .m_na_chunk         (trk_na_chunk),
      .m_na_data          (trk_na_data),
      .m_na_err           (trk_na_err),
      .rsp_entry          (rsp_entry),
      .rsp_desc           (rsp_desc),
      .rsp_left           (rsp_left),
      .look_entry         (look_entry),
      .look_desc          (look_desc),
      .beat_done_valid    (beat_done_valid),
      .beat_done_entry    (beat_done_entry),
      .beat_done_fwd      (beat_done_fwd)
  );

  // ===========================================================================
  // Data command engine and data array
  // ===========================================================================

  thb_l2_dq #(
      .DEST_W(DEST_W)
  ) u_dq (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_mac_valid     (mac_valid),
      .s_mac_data      (mac_data),
      .mac_count       (mac_count),
      .s_fill_valid    (fw_valid),
      .s_fill_ready    (fw_ready),
      .s_fill_data     (fw_data),
      .s_fill_block    (fw_block),
      .land_valid      (land_valid),
      .land_entry      (land_entry),
      .land_slot       (land_slot),
      .land_data       (land_data),
      .m_cmd_valid     (dq_cmd_valid),
      .m_cmd_ready     (dq_cmd_ready),
      .m_cmd_write     (dq_cmd_write),
      .m_cmd_set       (dq_cmd_set),
      .m_cmd_way       (dq_cmd_way),
      .m_cmd_half      (dq_cmd_half),
      .m_cmd_mask      (dq_cmd_mask),
      .m_cmd_data      (dq_cmd_data),
      .m_cmd_dest      (dq_cmd_dest),
      .m_cmd_pair      (dq_cmd_pair),
      .m_side_write    (side_write),
      .m_side_bank     (side_bank),
      .m_side_data     (side_data),
      .side_room       (side_room),
      .s_rd_valid      (rd_client_valid),
      .s_rd_data       (rd_data),
      .s_rd_dest       (rd_dest),
      .s_rd_half       (rd_half),
      .s_rd_word_double(rd_word_double),
      .look_entry      (look_entry),
      .look_desc       (look_desc),
      .s_mrg_valid     (mrg_valid),
      .s_mrg_dest      (rd_dest),
      .mrg_line        (mrg_line),
      .m_evt_valid     (wait_evt_valid),
      .m_evt_data      (wait_evt_data),
      .m_wbb_valid     (dq_wbb_valid),
      .m_wbb_id        (dq_wbb_id),
      .m_wbb_half      (dq_wbb_half),
      .m_wbb_data      (dq_wbb_data),
      .m_wbb_mask      (dq_wbb_mask),
      .m_wbb_poison    (dq_wbb_poison),
      .m_wbb_last      (dq_wbb_last),
      .start_valid     (start_valid),
      .start_trk       (start_trk),
      .fill_done_valid (fill_done_valid),
      .fill_done_trk   (fill_done_trk),
      .wdone_valid     (wdone_valid),
      .wdone_entry     (wdone_entry)
  );

  // ---- Atomic unit, operands and AXI5 atomics
  thb_l2_slice_amo #(
      .DEST_W(DEST_W)
  ) u_amo (
      .clk                (clk),
      .rst_n              (rst_n),
      .adm_valid          (alloc0),
      .adm_two            (alloc1),
      .adm_entry0         (wait_free0),
      .adm_entry1         (wait_free1),
      .adm_req            (s_req_data),
      .land_valid         (land_valid),
      .land_entry         (land_entry),
      .land_data          (land_data[`THB_BEAT_W-1:0]),
      .s_cmd_valid        (dq_cmd_valid),
      .s_cmd_ready        (dq_cmd_ready),
      .s_cmd_write        (dq_cmd_write),
      .s_cmd_set          (dq_cmd_set),
      .s_cmd_way          (dq_cmd_way),
      .s_cmd_half         (dq_cmd_half),
      .s_cmd_mask         (dq_cmd_mask),
      .s_cmd_data         (dq_cmd_data),
      .s_cmd_dest         (dq_cmd_dest),
      .s_cmd_pair         (dq_cmd_pair),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_write        (cmd_write),
      .m_cmd_set          (cmd_set),
      .m_cmd_way          (cmd_way),
      .m_cmd_half         (cmd_half),
      .m_cmd_mask         (cmd_mask),
      .m_cmd_data         (cmd_data),
      .m_cmd_dest         (cmd_dest),
      .m_cmd_pair         (cmd_pair),
      .rd_valid           (rd_client_valid),
      .rd_data            (rd_data),
      .rd_dest            (rd_dest),
      .rd_word_double     (rd_word_double),
      .cmd_alloc          (cmd_alloc),
      .cmd_reuse          (cmd_reuse),
      .free_trk           (free_trk),
      .cmd_trk            (cmd_trk),
      .cmd_alloc_info     (cmd_alloc_info),
      .cmd_epoch          (cmd_epoch),
      .epoch              (defer_epoch),
      .cmd_stale          (cmd_stale),
      .cmd_trk2           (cmd_trk2),
      .d_trk              (d_trk),
      .d_trk_stale        (d_trk_stale),
      .s_trd_valid        (trk_out_rd_valid),
      .s_trd_ready        (trk_out_rd_ready),
      .s_trd_addr         (trk_out_rd_addr),
      .s_trd_sectors      (trk_out_rd_sectors),
      .s_trd_tag          (trk_out_rd_tag),
      .m_trd_valid        (trk_rd_valid),
      .m_trd_ready        (trk_rd_ready),
      .m_trd_addr         (trk_rd_addr),
      .m_trd_sectors      (trk_rd_sectors),
      .m_trd_tag          (trk_rd_tag),
      .m_amo_valid        (amo_valid),
      .m_amo_ready        (amo_ready),
      .m_amo_addr         (amo_addr),
      .m_amo_op           (amo_op),
      .m_amo_size         (amo_size),
      .m_amo_operand      (amo_operand),
      .m_amo_compare      (amo_compare),
      .m_amo_tag          (amo_tag),
      .s_amo_valid        (amo_res_valid),
      .s_amo_ready        (amo_res_ready),
      .s_amo_tag          (amo_res_tag),
      .s_amo_data         (amo_res_data),
      .s_amo_err          (amo_res_err),
      .s_fill_valid       (fill_valid && !fill_meta),
      .s_fill_ready       (trk_fill_ready),
      .s_fill_data        (fill_data),
      .s_fill_chunk       (fill_chunk),
      .s_fill_sector_valid(fill_sector_valid),
      .s_fill_tag         (fill_tag),
      .s_fill_last        (fill_last),
      .s_fill_err         (fill_err),
      .s_fill_poison      (fill_poison),
      .m_fill_valid       (trk_in_fill_valid),
      .m_fill_ready       (trk_in_fill_ready),
      .m_fill_data        (trk_in_fill_data),
      .m_fill_chunk       (trk_in_fill_chunk),
      .m_fill_sector_valid(trk_in_fill_sector_valid),
      .m_fill_tag         (trk_in_fill_tag),
      .m_fill_last        (trk_in_fill_last),
      .m_fill_err         (trk_in_fill_err),
      .m_fill_poison      (trk_in_fill_poison),
      .s_na_valid         (trk_na_valid),
      .s_na_ready         (trk_na_ready),
      .s_na_entry         (trk_na_entry),
      .s_na_chunk         (trk_na_chunk),
      .s_na_data          (trk_na_data),
      .s_na_err           (trk_na_err),
      .m_na_valid         (na_valid),
      .m_na_ready         (na_ready),
      .m_na_entry         (na_entry),
      .m_na_chunk         (na_chunk),
      .m_na_data          (na_data),
      .m_na_err           (na_err),
      .mem_idle           (amo_mem_idle),
      .rd_block           (amo_rd_block),
      .busy               (amo_busy)
  );

  // Only the data engine marks a write as a whole-block fill or names
  // poisoned words
  assign arr_cmd_block = arr_cmd_write && arr_cmd_dest[`THB_DEST_BLOCK];
  assign arr_cmd_poison = arr_cmd_write ? arr_cmd_dest[`THB_DEST_WPOIS_MSB:`THB_DEST_WPOIS_LSB] :
      {`THB_POISON_W{1'b0}};

  thb_l2_data #(
      .DEST_W(DEST_W)
  ) u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_cmd_valid     (arr_cmd_valid),
      .s_cmd_ready     (arr_cmd_ready),
      .s_cmd_write     (arr_cmd_write),
      .s_cmd_set       (arr_cmd_set),
      .s_cmd_way       (arr_cmd_way),
      .s_cmd_half      (arr_cmd_half),
      .s_cmd_mask      (arr_cmd_mask),
      .s_cmd_data      (arr_cmd_data),
      .s_cmd_pair      (arr_cmd_pair),
      .s_cmd_dest      (arr_cmd_dest),
      .s_cmd_block     (arr_cmd_block),
      .s_cmd_poison    (arr_cmd_poison),
      .s_side_write    (side_write),
      .s_side_bank     (side_bank),
      .s_side_data     (side_data),
      .side_room       (side_room),
      .m_rd_valid      (rd_valid),
      .m_rd_data       (rd_data),
      .m_rd_dest       (rd_dest),
      .m_rd_half       (rd_half),
      .m_rd_word_single(rd_word_single),
      .m_rd_word_double(rd_word_double),
      .m_mrg_valid     (mrg_valid),
      .m_mrg_mask      (mrg_mask),
      .busy            (data_busy)
  );

  // ===========================================================================
  // Responses and acknowledgements
  // ===========================================================================

  wire [             1:0] out_evt_valid;
  wire [2*`THB_EVT_W-1:0] out_evt_data;

  thb_l2_out #(
      .DEST_W(DEST_W)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_rd_valid      (rd_client_valid),
      .s_rd_data       (rd_data),
      .s_rd_dest       (rd_dest),
      .s_rd_half       (rd_half),
      .s_rd_word_double(rd_word_double),
      .m_refetch_valid (refetch_valid),
      .m_refetch_ready (refetch_ready),
      .m_refetch_entry (refetch_entry),
      .m_refetch_desc  (refetch_desc),
      .drop_beat       (drop_beat),
      .refetch_entries (refetch_entries),
      .s_na_valid      (na_valid),
      .s_na_ready      (na_ready),
      .s_na_entry      (na_entry),
      .s_na_chunk      (na_chunk),
      .s_na_data       (na_data),
      .s_na_err        (na_err),
      .s_fwd_valid     (fwd_valid),
      .s_fwd_ready     (fwd_ready),
      .s_fwd_entry     (fwd_entry),
      .s_fwd_chunk     (fwd_chunk),
      .s_fwd_data      (fwd_data),
      .s_fwd_err       (fwd_err),
      .s_fwd_sectors   (fwd_sectors),
      .s_fwd_second    (fwd_second),
      .fwd_taken       (fwd_taken),
      .fwd_room_one    (fwd_room_one),
      .fwd_room_two    (fwd_room_two),
      .fwd_room_four   (fwd_room_four),
      .fwd_claim       (fwd_claim),
      .fwd_cluster     (fwd_cluster),
      .fwd_two         (fwd_two),
      .fwd_room        (fwd_room),
      .block_held      (block_held),
      .rsp_entry       (rsp_entry),
      .rsp_desc        (rsp_desc),
      .rsp_left        (rsp_left),
      .beat_done_valid (beat_done_valid),
      .beat_done_entry (beat_done_entry),
      .beat_done_fwd   (beat_done_fwd),
      .s_wack_valid    (wack_valid),
      .s_wack_info     (wack_info),
      .s_wack_err      (wack_err),
      .s_bar_push      (bar_push),
      .s_bar_info      (bar_info),
      .s_acq_valid     (acq_valid),
      .s_acq_info      (acq_info),
      .m_bar_start     (bar_start),
      .s_defer_clear   (defer_clear),
      .m_bar_valid     (out_bar_valid),
      .m_bar_ready     (bar_ready && amo_mem_idle),
      .s_bar_done      (bar_done),
      .s_bar_err       (bar_err),
      .bar_idle        (bar_idle),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_cluster   (m_rsp_cluster),
      .m_rsp_data      (m_rsp_data),
      .m_ack_valid     (m_ack_valid),
      .m_ack_cluster   (m_ack_cluster),
      .m_ack_data      (m_ack_data),
      .m_evt_valid     (out_evt_valid),
      .m_evt_data      (out_evt_data)
  );

  // ===========================================================================
  // Memory interface
  // ===========================================================================

  // The line of a timed-out atomic enters the quarantine as its result
  // leaves, so no later access of the line reaches memory first
  assign amo_res_valid = amo_mif_valid && (!amo_lost || amo_lost_ready);
  assign amo_mif_ready = amo_res_ready && (!amo_lost || amo_lost_ready);
  assign amo_lost_valid = amo_mif_valid && amo_mif_ready && amo_lost;

  // A lost metadata line takes the quarantine's lost-line port first,
  // because the metadata cache holds it and waits, while the atomic's line is
  // offered only in the cycle its result leaves
  assign meta_lost_ready = quar_lost_ready;
  assign amo_lost_ready = quar_lost_ready && !meta_lost_valid;
  assign quar_lost_valid = meta_lost_valid || amo_lost_valid;
  assign quar_lost_addr = meta_lost_valid ? meta_lost_line : amo_lost_addr;

  // A barrier waits for the atomics already given a tracker
  assign bar_valid = out_bar_valid && amo_mem_idle;

  thb_mif_core #(
      .RD_TAG_W(8)
  ) u_mif (
      .clk                (clk),
      .rst_n              (rst_n),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awqos        (m_axi_awqos),
      .m_axi_awatop       (m_axi_awatop),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wpoison      (m_axi_wpoison),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arlock       (m_axi_arlock),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arqos        (m_axi_arqos),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rpoison      (m_axi_rpoison),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .s_rd_valid         (mif_rd_valid),
      .s_rd_ready         (mif_rd_ready),
      .s_rd_addr          (mif_rd_addr),
      .s_rd_sectors       (mif_rd_sectors),
      .s_rd_tag           (mif_rd_tag),
      .s_rd_meta          (mif_rd_meta),
      .m_fill_valid       (mif_fill_valid),
      .m_fill_ready       (mif_fill_ready),
      .m_fill_data        (mif_fill_data),
      .m_fill_chunk       (mif_fill_chunk),
      .m_fill_sector_valid(mif_fill_sector_valid),
      .m_fill_poison      (mif_fill_poison),
      .m_fill_tag         (mif_fill_tag),
      .m_fill_meta        (mif_fill_meta),
      .m_fill_last        (mif_fill_last),
      .m_fill_err         (mif_fill_err),
      .s_wbb_alloc_valid  (wbb_alloc_valid),
      .s_wbb_alloc_meta   (meta_wb_take),
      .s_wbb_alloc_addr   (wbb_alloc_addr),
      .m_wbb_alloc_id     (wbb_alloc_id),
      .m_wbb_room_data    (wbb_room),
      .m_wbb_room_meta    (wbb_room_meta),
      .s_wbb_wr_valid     (wbb_wr_valid),
      .s_wbb_wr_id        (wbb_wr_id),
      .s_wbb_wr_half      (wbb_wr_half),
      .s_wbb_wr_data      (wbb_wr_data),
      .s_wbb_wr_mask      (wbb_wr_mask),
      .s_wbb_wr_poison    (wbb_wr_poison),
      .s_wbb_wr_last      (wbb_wr_last),
      .m_wdone_valid      (wdone_mem_valid),
      .m_wdone_id         (wdone_mem_id),
      .m_wdone_addr       (wdone_mem_addr),
      .m_wdone_err        (wdone_mem_err),
      .s_match_valid      (match_valid),
      .s_match_line       (match_line),
      .m_match_hit        (match_hit),
      .m_match_id         (match_id),
      .s_amo_valid        (amo_valid),
      .s_amo_ready        (amo_ready),
      .s_amo_addr         (amo_addr),
      .s_amo_op           (amo_op),
      .s_amo_size         (amo_size),
      .s_amo_operand      (amo_operand),
      .s_amo_compare      (amo_compare),
      .s_amo_store        (1'b0),
      .s_amo_tag          (amo_tag),
      .m_amo_valid        (amo_mif_valid),
      .m_amo_ready        (amo_mif_ready),
      .m_amo_tag          (amo_res_tag),
      .m_amo_data         (amo_res_data),
      .m_amo_err          (amo_res_err),
      .m_amo_lost         (amo_lost),
      .m_amo_addr         (amo_lost_addr),
      .s_bar_valid        (bar_valid),
      .s_bar_ready        (bar_ready),
      .m_bar_done         (bar_done),
      .m_bar_err          (bar_err),
      .cfg_retry          (cfg_retry),
      .cfg_timeout        (cfg_timeout),
      .m_evt_valid        (mif_evt_valid),
      .m_evt_data         (mif_evt_data),
      .busy               (mif_busy)
  );

  // ===========================================================================
  // Quarantine and error events
  // ===========================================================================

  thb_l2_slice_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .m_evt_valid(m_evt_valid),
      .m_evt_data(m_evt_data),
      .m_quar_valid(m_quar_valid),
      .m_quar_whole(m_quar_whole),
      .m_quar_entry(m_quar_entry),
      .s_quar_clear_valid(s_quar_clear_valid),
      .s_quar_clear_entries(s_quar_clear_entries),
      .s_quar_clear_whole(s_quar_clear_whole),
      .rd_word_single(rd_word_single),
      .rd_word_double(rd_word_double),
      .quar_req_addr(tag_look_addr),
      .quar_req_hit(quar_req_hit),
      .quar_req_set_hit(quar_req_set_hit),
      .lost_valid(quar_lost_valid),
      .lost_ready(quar_lost_ready),
      .lost_addr(quar_lost_addr),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_addr(rd_req_addr),
      .rd_req_sectors(rd_req_sectors),
      .rd_req_tag(rd_req_tag),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_data(fill_data),
      .fill_chunk(fill_chunk),
      .fill_sector_valid(fill_sector_valid),
      .fill_poison(fill_poison),
      .fill_tag(fill_tag),
      .fill_meta(fill_meta),
      .fill_last(fill_last),
      .fill_err(fill_err),
      .mif_rd_valid(mif_rd_valid),
      .mif_rd_ready(mif_rd_ready),
      .mif_rd_addr(mif_rd_addr),
      .mif_rd_sectors(mif_rd_sectors),
      .mif_rd_tag(mif_rd_tag),
      .mif_rd_meta(mif_rd_meta),
      .mif_fill_valid(mif_fill_valid),
      .mif_fill_ready(mif_fill_ready),
      .mif_fill_data(mif_fill_data),
      .mif_fill_chunk(mif_fill_chunk),
      .mif_fill_sector_valid(mif_fill_sector_valid),
      .mif_fill_poison(mif_fill_poison),
      .mif_fill_tag(mif_fill_tag),
      .mif_fill_meta(mif_fill_meta),
      .mif_fill_last(mif_fill_last),
      .mif_fill_err(mif_fill_err),
      .wbb_alloc_valid(wbb_alloc_valid),
      .wbb_alloc_id(wbb_alloc_id),
      .wbb_alloc_addr(wbb_alloc_addr),
      .wbb_wr_valid(wbb_wr_valid),
      .wbb_wr_id(wbb_wr_id),
      .wdone_mem_valid(wdone_mem_valid),
      .wdone_mem_id(wdone_mem_id),
      .wdone_mem_addr(wdone_mem_addr),
      .wdone_mem_err(wdone_mem_err),
      .mif_evt_valid(mif_evt_valid),
      .mif_evt_data(mif_evt_data),
      .tag_evt_valid(tag_evt_valid),
      .tag_evt_data(tag_evt_data),
      .meta_evt_valid(meta_evt_valid),
      .meta_evt_data(meta_evt_data),
      .rd_req_meta(rd_req_meta),
      .zev_wbb_valid(zev_wbb_valid),
      .dq_wbb_take(dq_wbb_take),
      .rd_client_valid(rd_client_valid),
      .rd_dropped(drop_beat),
      .rd_dest(rd_dest),
      .rd_half(rd_half),
      .mrg_valid(mrg_valid),
      .mrg_mask(mrg_mask),
      .mrg_line(mrg_line),
      .wait_evt_valid(wait_evt_valid),
      .wait_evt_data(wait_evt_data),
      .rsp_addr(rsp_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB]),
      .rsp_size(rsp_desc[`THB_WD_SIZE_MSB:`THB_WD_SIZE_LSB]),
      .scrub_evt_valid(scrub_evt_valid),
      .scrub_evt_data(scrub_evt_data),
      .dec_valid(dec_valid),
      .dec_ready(dec_ready),
      .dec_last(dec_last),
      .dec_check_fail(dec_check_fail),
      .dec_line(dec_line),
      .dec_transit(dec_transit),
      .zev_evt_valid(zev_evt_valid),
      .zev_evt_double(zev_evt_double),
      .zev_evt_fatal(zev_evt_fatal),
      .zev_evt_wbb(zev_evt_wbb),
      .zev_evt_row(zev_evt_row),
      .out_evt_valid(out_evt_valid),
      .out_evt_data(out_evt_data)
  );

  // ===========================================================================
  // Maintenance engine and scrubber
  // ===========================================================================

  thb_l2_slice_maint #(
      .SLICE_ID(SLICE_ID),
      .DEST_W  (DEST_W)
  ) u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .s_maint_valid     (s_maint_valid),
      .s_maint_ready     (s_maint_ready),
      .s_maint_op        (s_maint_op),
      .s_maint_start     (s_maint_start),
      .s_maint_end       (s_maint_end),
      .s_maint_surface   (s_maint_surface),
      .m_maint_done      (m_maint_done),
      .m_maint_err       (m_maint_err),
      .cfg_scrub_enable  (cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval),
      .s_surf_wr_valid   (s_surf_wr_valid),
      .s_surf_wr_index   (s_surf_wr_index),
      .s_surf_wr_data    (s_surf_wr_data),
      .m_tag_valid       (maint_cand_valid),
      .m_tag_set         (maint_cand_set),
      .m_tag_block       (maint_cand_block),
      .m_tag_tag         (maint_cand_tag),
      .s_tag_grant       (grant_maint),
      .d_tag_kind        (d_maint_kind),
      .d_tag_way         (d_maint_way),
      .d_tag_tag         (d_maint_tag),
      .d_tag_action      (d_maint_action),
      .d_tag_sectors     (d_maint_sectors),
      .s_rsp_valid       (maint_rsp_valid),
      .s_rsp_set         (maint_rsp_set),
      .s_rsp_status      (maint_rsp_status),
      .s_rsp_entries     (maint_rsp_entries),
      .s_rsp_write       (maint_rsp_write),
      .s_rsp_wbb         (maint_rsp_wbb),
      .s_respin_valid    (maint_respin),
      .s_new_addr        (in_desc[`THB_WD_ADDR_MSB:`THB_WD_ADDR_LSB]),
      .m_new_hold        (new_hold),
      .pair_live         (pair_live),
      .park_empty        (park_empty),
      .code_count        (code_count),
      .s_wdone_valid     (wdone_mem_valid),
      .s_wdone_id        (wdone_mem_id),
      .s_wdone_err       (wdone_mem_err),
      .m_meta_valid      (meta_maint_valid),
      .m_meta_ready      (meta_maint_ready),
      .m_meta_op         (meta_maint_op),
      .s_meta_done       (meta_maint_done),
      .s_meta_err        (meta_maint_err),
      .s_code_valid      (code_valid),
      .s_code_ready      (code_ready),
      .s_code_op         (code_op),
      .s_code_line       (code_line),
      .m_code_valid      (meta_code_in_valid),
      .m_code_ready      (meta_code_in_ready),
      .m_code_op         (meta_code_in_op),
      .m_code_line       (meta_code_in_line),
      .s_cmd_valid       (cmd_valid),
      .s_cmd_ready       (cmd_ready),
      .s_cmd_write       (cmd_write),
      .s_cmd_set         (cmd_set),
      .s_cmd_way         (cmd_way),
      .s_cmd_half        (cmd_half),
      .s_cmd_mask        (cmd_mask),
      .s_cmd_data        (cmd_data),
      .s_cmd_dest        (cmd_dest),
      .s_cmd_pair        (cmd_pair),
      .m_cmd_valid       (arr_cmd_valid),
      .m_cmd_ready       (arr_cmd_ready),
      .m_cmd_write       (arr_cmd_write),
      .m_cmd_set         (arr_cmd_set),
      .m_cmd_way         (arr_cmd_way),
      .m_cmd_half        (arr_cmd_half),
      .m_cmd_mask        (arr_cmd_mask),
      .m_cmd_data        (arr_cmd_data),
      .m_cmd_dest        (arr_cmd_dest),
      .m_cmd_pair        (arr_cmd_pair),
      .s_rd_valid        (rd_valid),
      .s_rd_dest         (rd_dest),
      .s_rd_half         (rd_half),
      .s_rd_word_single  (rd_word_single),
      .s_rd_word_double  (rd_word_double),
      .m_rd_valid        (rd_client_valid),
      .m_evt_valid       (scrub_evt_valid),
      .m_evt_data        (scrub_evt_data),
      .busy              (maint_busy)
  );

  wire unused_ok;
  assign unused_ok = &{
    1'b0,
    maint_busy,
    wbb_room_meta,
    look_surface,
    mif_busy,
    data_busy,
    bar_idle,
    amo_busy
  };

endmodule
