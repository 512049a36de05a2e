// =============================================================================
// thb_l1.v
// L1 data cache of one cluster
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1 #(
    parameter MSHRS       = `THB_L1_MSHRS,
    parameter WCB_ENTRIES = `THB_L1_WCB_ENTRIES,
    parameter SLOTS       = `THB_L1_SLOTS
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Cluster requests
    input  wire                         s_core_valid,
    output wire                         s_core_ready,
    input  wire [        `THB_OP_W-1:0] s_core_op,
    input  wire [     `THB_SCOPE_W-1:0] s_core_scope,
    input  wire [       `THB_SEM_W-1:0] s_core_sem,
    input  wire [     `THB_MTYPE_W-1:0] s_core_mtype,
    input  wire [      `THB_WAVE_W-1:0] s_core_wave,
    input  wire [  `THB_CORE_TAG_W-1:0] s_core_tag,
    input  wire [      `THB_ADDR_W-1:0] s_core_addr,
    input  wire [      `THB_MASK_W-1:0] s_core_mask,
    input  wire [      `THB_BEAT_W-1:0] s_core_wdata,
    input  wire [    `THB_AMO_OP_W-1:0] s_core_amo_op,
    input  wire                         s_core_amo_size,
    input  wire [  `THB_AMO_DATA_W-1:0] s_core_amo_cmp,
    // Cluster responses
    output wire                         s_core_rsp_valid,
    input  wire                         s_core_rsp_ready,
    output wire [  `THB_CORE_TAG_W-1:0] s_core_rsp_tag,
    output wire [      `THB_BEAT_W-1:0] s_core_rsp_data,
    output wire                         s_core_rsp_err,
    // Depth back end
    input  wire                         s_zb_valid,
    output wire                         s_zb_ready,
    input  wire                         s_zb_write,
    input  wire [      `THB_SIZE_W-1:0] s_zb_size,
    input  wire [      `THB_ADDR_W-1:0] s_zb_addr,
    input  wire [    `THB_ZB_TAG_W-1:0] s_zb_tag,
    input  wire                         s_zb_wvalid,
    output wire                         s_zb_wready,
    input  wire [      `THB_BEAT_W-1:0] s_zb_wdata,
    input  wire [      `THB_MASK_W-1:0] s_zb_wstrb,
    input  wire                         s_zb_wlast,
    output wire                         s_zb_rsp_valid,
    input  wire                         s_zb_rsp_ready,
    output wire [    `THB_ZB_TAG_W-1:0] s_zb_rsp_tag,
    output wire                         s_zb_rsp_write,
    output wire [      `THB_BEAT_W-1:0] s_zb_rsp_data,
    output wire [`THB_BEAT_INDEX_W-1:0] s_zb_rsp_beat,
    output wire                         s_zb_rsp_last,
    output wire                         s_zb_rsp_err,
    // Crossbar
    output wire                         m_req_valid,
    output wire [     `THB_SLICE_W-1:0] m_req_slice,
    output wire [      `THB_XREQ_W-1:0] m_req_data,
    input  wire [  `THB_NUM_SLICES-1:0] s_req_credit,
    output wire                         m_wd_valid,
    output wire [     `THB_SLICE_W-1:0] m_wd_slice,
    output wire [       `THB_XWD_W-1:0] m_wd_data,
    input  wire [  `THB_NUM_SLICES-1:0] s_wd_credit,
    input  wire                         s_rsp_valid,
    output wire                         s_rsp_ready,
    input  wire [      `THB_XRSP_W-1:0] s_rsp_data,
    input  wire                         s_ack_valid,
    output wire                         s_ack_ready,
    input  wire [      `THB_XACK_W-1:0] s_ack_data,
    // Configuration, errors and status
    input  wire [  `THB_CFG_IDLE_W-1:0] cfg_wcb_idle,
    output wire                         m_evt_valid,
    output wire [       `THB_EVT_W-1:0] m_evt_data,
    output wire                         init_done
);

  localparam BEAT_W = `THB_BEAT_W;
  localparam TAG_W = `THB_CORE_TAG_W;
  localparam WAVES = `THB_WAVES;
  localparam MR_W = `THB_MR_W;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  wire                                      cur_gen;
  wire                                      cur_epoch;
  wire                                      sweep_done;
  wire                                      flip;

  // Arrays
  wire                                      arr_rd_en;
  wire [                 `THB_L1_SET_W-1:0] arr_rd_set;
  wire                                      arr_rd_chunk;
  wire [                 `THB_L1_TAG_W-1:0] arr_cmp_tag;
  wire [                 `THB_L1_SET_W-1:0] arr_cmp_set;
  wire [                  `THB_L1_WAYS-1:0] arr_cmp_hit;
  wire [                  `THB_L1_WAYS-1:0] arr_cmp_tag_err;
  wire [               `THB_L1_DATAE_W-1:0] arr_cmp_data;
  wire [                 `THB_L1_SET_W-1:0] arr_victim_set;
  wire [                 `THB_L1_WAY_W-1:0] arr_victim_way;
  wire                                      arr_tag_wr_en;
  wire [                 `THB_L1_SET_W-1:0] arr_tag_wr_set;
  wire [                 `THB_L1_WAY_W-1:0] arr_tag_wr_way;
  wire [                 `THB_L1_TAG_W-1:0] arr_tag_wr_tag;
  wire                                      arr_inv_en;
  wire [                 `THB_L1_SET_W-1:0] arr_inv_set;
  wire [                  `THB_L1_WAYS-1:0] arr_inv_ways;
  wire                                      arr_data_wr_en;
  wire [                 `THB_L1_SET_W-1:0] arr_data_wr_set;
  wire [                 `THB_L1_WAY_W-1:0] arr_data_wr_way;
  wire                                      arr_data_wr_chunk;
  wire [                        BEAT_W-1:0] arr_data_wr_data;
  wire                                      arr_data_wr_keep_parity;
  wire [                   `THB_MASK_W-1:0] arr_data_wr_parity;

  // MSHRs
  wire [                `THB_L1_LINE_W-1:0] mshr_cam_line;
  wire [                         MSHRS-1:0] mshr_cam_match;
  wire [                         MSHRS-1:0] mshr_valid_vec;
  wire [                         MSHRS-1:0] mshr_noinstall_vec;
  wire [                         MSHRS-1:0] mshr_filled_vec;
  wire [                         MSHRS-1:0] mshr_gen_vec;
  wire [                         MSHRS-1:0] mshr_same_type_vec;
  wire                                      mshr_old_gen_live;
  wire [                `THB_L1_MSHR_W-1:0] mshr_free_index;
  wire                                      mshr_free_found;
  wire [                         MSHRS-1:0] mshr_full_vec;
  wire                                      mshr_alloc_en;
  wire [                `THB_L1_LINE_W-1:0] mshr_alloc_line;
  wire [                  `THB_MTYPE_W-1:0] mshr_alloc_mtype;
  wire                                      mshr_alloc_sysscope;
  wire                                      mshr_alloc_noinstall;
  wire                                      mshr_merge_en;
  wire [                `THB_L1_MSHR_W-1:0] mshr_merge_index;
  wire [                          MR_W-1:0] mshr_entry;
  wire                                      mshr_mark_en;
  wire [                         MSHRS-1:0] mshr_mark_vec;
  wire [                `THB_L1_MSHR_W-1:0] mshr_send_index;
  wire [                `THB_L1_LINE_W-1:0] mshr_send_line;
  wire [                  `THB_MTYPE_W-1:0] mshr_send_mtype;
  wire                                      mshr_send_sysscope;
  wire                                      fill_beat_valid;
  wire                                      fill_beat_ready;
  wire [                `THB_L1_MSHR_W-1:0] fill_beat_index;
  wire                                      fill_beat_chunk;
  wire                                      fill_beat_last;
  wire                                      fill_beat_err;
  wire [                        BEAT_W-1:0] fill_beat_data;
  wire                                      fill_req_valid;
  wire                                      fill_req_buf;
  wire                                      fill_req_take;
  wire                                      fill_buf;
  wire                                      fill_chunk;
  wire [                        BEAT_W-1:0] fill_data;
  wire [                   `THB_MASK_W-1:0] fill_parity;
  wire [                `THB_L1_LINE_W-1:0] fill_line;
  wire [`THB_L1_SET_W*`THB_L1_FILLBUFS-1:0] fill_buf_sets;
  wire                                      fill_installable;
  wire                                      fill_done;
  wire                                      mshr_ans_valid;
  wire                                      mshr_ans_ready;
  wire [                          MR_W-1:0] mshr_ans_entry;
  wire [                        BEAT_W-1:0] mshr_ans_data;
  wire                                      mshr_ans_err;

  // WCB
  wire [                `THB_L1_LINE_W-1:0] wcb_cam_line;
  wire [                   WCB_ENTRIES-1:0] wcb_cam_match;
  wire [                   WCB_ENTRIES-1:0] wcb_valid_vec;
  wire [                   WCB_ENTRIES-1:0] wcb_queued_vec;
  wire [                   WCB_ENTRIES-1:0] wcb_epoch_vec;
  wire [                   WCB_ENTRIES-1:0] wcb_same_type_vec;
  wire [                 `THB_L1_WCB_W-1:0] wcb_free_index;
  wire                                      wcb_free_found;
  wire [                 `THB_L1_WCB_W-1:0] wcb_oldest_index;
  wire                                      wcb_oldest_found;
  wire                                      wcb_write_en;
  wire                                      wcb_write_alloc;
  wire [                 `THB_L1_WCB_W-1:0] wcb_write_index;
  wire [                   WCB_ENTRIES-1:0] wcb_write_select;
  wire [                `THB_L1_LINE_W-1:0] wcb_write_line;
  wire [                  `THB_MTYPE_W-1:0] wcb_write_mtype;
  wire                                      wcb_write_chunk;
  wire [                   `THB_MASK_W-1:0] wcb_write_mask;
  wire [                        BEAT_W-1:0] wcb_write_data;
  wire [                   `THB_WAVE_W-1:0] wcb_write_wave;
  wire                                      wcb_merge_read;
  wire                                      wcb_write_full;
  wire                                      wcb_write_wave_new;
  wire                                      wcb_push_en;
  wire [                 `THB_L1_WCB_W-1:0] wcb_push_index;

  // Port
  wire                                      push0_en;
  wire [                     `THB_SC_W-1:0] push0_cmd;
  wire                                      push1_en;
  wire [                     `THB_SC_W-1:0] push1_cmd;
  wire                                      sendq_room;
  wire                                      slot_alloc_en;
  wire [                   `THB_XREQ_W-1:0] slot_alloc_req;
  wire [                        BEAT_W-1:0] slot_alloc_data;
  wire [                   `THB_MASK_W-1:0] slot_alloc_mask;
  wire [                          MR_W-1:0] slot_alloc_entry;
  wire                                      slot_alloc_respond;
  wire [                `THB_L1_SLOT_W-1:0] slot_free_index;
  wire                                      slot_free_found;

  // Scope unit
  wire                                      scope_start_en;
  wire [                               1:0] scope_start_kind;
  wire                                      scope_start_rel;
  wire                                      scope_start_rel_sys;
  wire                                      scope_start_acq;
  wire                                      scope_start_acq_sys;
  wire [                         WAVES-1:0] scope_rel_done_vec;
  wire [                         WAVES-1:0] scope_rel_err_vec;
  wire [                         WAVES-1:0] scope_idle_vec;
  wire                                      scope_rel_clear_en;
  wire                                      item_inc_en;
  wire                                      wave_wr_inc_en;
  wire                                      ld_inc_en;
  wire [                   `THB_WAVE_W-1:0] d_wave;
  wire [                         TAG_W-1:0] d_tag;

  // Errors
  wire                                      pipe_evt_valid;
  wire [                    `THB_EVT_W-1:0] pipe_evt_data;
  wire                                      mshr_evt_valid;
  wire                                      mshr_evt_ready;
  wire [                    `THB_EVT_W-1:0] mshr_evt_data;
  wire                                      mshr_fatal;
  wire                                      wcb_evt_valid;
  wire [                    `THB_EVT_W-1:0] wcb_evt_data;
  wire                                      wcb_evt_hold;
  wire                                      scope_evt_valid;
  wire [                    `THB_EVT_W-1:0] scope_evt_data;
  wire                                      scope_evt_room;
  wire                                      fatal;

  // Hits
  wire                                      hit_push;
  wire                                      hit_push_ready;
  wire [                        BEAT_W-1:0] hit_data;

  // ===========================================================================
  // Units
  // ===========================================================================

  thb_l1_array u_array (
      .clk                (clk),
      .rst_n              (rst_n),
      .flip               (flip),
      .cur_gen            (cur_gen),
      .sweep_done         (sweep_done),
      .init_done          (init_done),
      .rd_en              (arr_rd_en),
      .rd_set             (arr_rd_set),
      .rd_chunk           (arr_rd_chunk),
      .cmp_tag            (arr_cmp_tag),
      .cmp_set            (arr_cmp_set),
      .cmp_hit            (arr_cmp_hit),
      .cmp_tag_err        (arr_cmp_tag_err),
      .cmp_data           (arr_cmp_data),
      .victim_set         (arr_victim_set),
      .victim_way         (arr_victim_way),
      .tag_wr_en          (arr_tag_wr_en),
      .tag_wr_set         (arr_tag_wr_set),
      .tag_wr_way         (arr_tag_wr_way),
      .tag_wr_tag         (arr_tag_wr_tag),
      .inv_en             (arr_inv_en),
      .inv_set            (arr_inv_set),
      .inv_ways           (arr_inv_ways),
      .data_wr_en         (arr_data_wr_en),
      .data_wr_set        (arr_data_wr_set),
      .data_wr_way        (arr_data_wr_way),
      .data_wr_chunk      (arr_data_wr_chunk),
      .data_wr_data       (arr_data_wr_data),
      .data_wr_keep_parity(arr_data_wr_keep_parity),
      .data_wr_parity_in  (arr_data_wr_parity)
  );

  wire [`THB_CR_W-1:0] core_req = {
    s_core_amo_cmp,
    s_core_amo_size,
    s_core_amo_op,
    s_core_wdata,
    s_core_mask,
    s_core_addr,
    s_core_tag,
    s_core_wave,
    s_core_mtype,
    s_core_sem,
    s_core_scope,
    s_core_op
  };

  thb_l1_pipe #(
      .MSHRS      (MSHRS),
      .WCB_ENTRIES(WCB_ENTRIES)
  ) u_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_done              (init_done),
      .s_core_valid           (s_core_valid),
      .s_core_ready           (s_core_ready),
      .s_core_req             (core_req),
      .arr_rd_en              (arr_rd_en),
      .arr_rd_set             (arr_rd_set),
      .arr_rd_chunk           (arr_rd_chunk),
      .arr_cmp_tag            (arr_cmp_tag),
      .arr_cmp_set            (arr_cmp_set),
      .arr_cmp_hit            (arr_cmp_hit),
      .arr_cmp_tag_err        (arr_cmp_tag_err),
      .arr_cmp_data           (arr_cmp_data),
      .arr_victim_set         (arr_victim_set),
      .arr_victim_way         (arr_victim_way),
      .arr_tag_wr_en          (arr_tag_wr_en),
      .arr_tag_wr_set         (arr_tag_wr_set),
      .arr_tag_wr_way         (arr_tag_wr_way),
      .arr_tag_wr_tag         (arr_tag_wr_tag),
      .arr_inv_en             (arr_inv_en),
      .arr_inv_set            (arr_inv_set),
      .arr_inv_ways           (arr_inv_ways),
      .arr_data_wr_en         (arr_data_wr_en),
      .arr_data_wr_set        (arr_data_wr_set),
      .arr_data_wr_way        (arr_data_wr_way),
      .arr_data_wr_chunk      (arr_data_wr_chunk),
      .arr_data_wr_data       (arr_data_wr_data),
      .arr_data_wr_keep_parity(arr_data_wr_keep_parity),
      .arr_data_wr_parity     (arr_data_wr_parity),
      .mshr_cam_line          (mshr_cam_line),
      .mshr_cam_match         (mshr_cam_match),
      .mshr_valid_vec         (mshr_valid_vec),
      .mshr_noinstall_vec     (mshr_noinstall_vec),
      .mshr_filled_vec        (mshr_filled_vec),
      .mshr_gen_vec           (mshr_gen_vec),
      .mshr_same_type_vec     (mshr_same_type_vec),
      .mshr_free_index        (mshr_free_index),
      .mshr_free_found        (mshr_free_found),
      .mshr_full_vec          (mshr_full_vec),
      .mshr_alloc_en          (mshr_alloc_en),
      .mshr_alloc_line        (mshr_alloc_line),
      .mshr_alloc_mtype       (mshr_alloc_mtype),
      .mshr_alloc_sysscope    (mshr_alloc_sysscope),
      .mshr_alloc_noinstall   (mshr_alloc_noinstall),
      .mshr_merge_en          (mshr_merge_en),
      .mshr_merge_index       (mshr_merge_index),
      .mshr_entry             (mshr_entry),
      .mshr_mark_en           (mshr_mark_en),
      .mshr_mark_vec          (mshr_mark_vec),
      .fill_req_valid         (fill_req_valid),
      .fill_req_buf           (fill_req_buf),
      .fill_req_take          (fill_req_take),
      .fill_buf               (fill_buf),
      .fill_chunk             (fill_chunk),
      .fill_data              (fill_data),
      .fill_parity            (fill_parity),
      .fill_line              (fill_line),
      .fill_buf_sets          (fill_buf_sets),
      .fill_installable       (fill_installable),
      .fill_done              (fill_done),
      .wcb_cam_line           (wcb_cam_line),
      .wcb_cam_match          (wcb_cam_match),
      .wcb_valid_vec          (wcb_valid_vec),
      .wcb_queued_vec         (wcb_queued_vec),
      .wcb_epoch_vec          (wcb_epoch_vec),
      .wcb_same_type_vec      (wcb_same_type_vec),
      .wcb_free_index         (wcb_free_index),
      .wcb_free_found         (wcb_free_found),
      .wcb_oldest_index       (wcb_oldest_index),
      .wcb_oldest_found       (wcb_oldest_found),
      .wcb_write_en           (wcb_write_en),
      .wcb_write_alloc        (wcb_write_alloc),
      .wcb_write_index        (wcb_write_index),
      .wcb_write_select       (wcb_write_select),
      .wcb_write_line         (wcb_write_line),
      .wcb_write_mtype        (wcb_write_mtype),
      .wcb_write_chunk        (wcb_write_chunk),
      .wcb_write_mask         (wcb_write_mask),
      .wcb_write_data         (wcb_write_data),
      .wcb_write_wave         (wcb_write_wave),
      .wcb_merge_read         (wcb_merge_read),
      .wcb_evt_hold           (wcb_evt_hold),
      .wcb_write_full         (wcb_write_full),
      .wcb_write_wave_new     (wcb_write_wave_new),
      .wcb_push_en            (wcb_push_en),
      .wcb_push_index         (wcb_push_index),
      .push0_en               (push0_en),
      .push0_cmd              (push0_cmd),
      .push1_en               (push1_en),
      .push1_cmd              (push1_cmd),
      .sendq_room             (sendq_room),
      .slot_alloc_en          (slot_alloc_en),
      .slot_alloc_req         (slot_alloc_req),
      .slot_alloc_data        (slot_alloc_data),
      .slot_alloc_mask        (slot_alloc_mask),
      .slot_alloc_entry       (slot_alloc_entry),
      .slot_alloc_respond     (slot_alloc_respond),
      .slot_free_index        (slot_free_index),
      .slot_free_found        (slot_free_found),
      .cur_gen                (cur_gen),
      .cur_epoch              (cur_epoch),
      .scope_start_en         (scope_start_en),
      .scope_start_kind       (scope_start_kind),
      .scope_start_rel        (scope_start_rel),
      .scope_start_rel_sys    (scope_start_rel_sys),
      .scope_start_acq        (scope_start_acq),
      .scope_start_acq_sys    (scope_start_acq_sys),
      .scope_rel_done_vec     (scope_rel_done_vec),
      .scope_rel_err_vec      (scope_rel_err_vec),
      .scope_idle_vec         (scope_idle_vec),
      .scope_rel_clear_en     (scope_rel_clear_en),
      .item_inc_en            (item_inc_en),
      .wave_wr_inc_en         (wave_wr_inc_en),
      .ld_inc_en              (ld_inc_en),
      .d_wave                 (d_wave),
      .d_tag                  (d_tag),
      .hit_push               (hit_push),
      .hit_push_ready         (hit_push_ready),
      .hit_data               (hit_data),
      .m_evt_valid            (pipe_evt_valid),
      .m_evt_data             (pipe_evt_data)
  );

  thb_l1_mshr #(
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cur_gen         (cur_gen),
      .cam_line        (mshr_cam_line),
      .cam_match       (mshr_cam_match),
      .valid_vec       (mshr_valid_vec),
      .noinstall_vec   (mshr_noinstall_vec),
      .filled_vec      (mshr_filled_vec),
      .gen_vec         (mshr_gen_vec),
      .same_type_vec   (mshr_same_type_vec),
      .old_gen_live    (mshr_old_gen_live),
      .free_index      (mshr_free_index),
      .free_found      (mshr_free_found),
      .full_vec        (mshr_full_vec),
      .alloc_en        (mshr_alloc_en),
      .alloc_line      (mshr_alloc_line),
      .alloc_mtype     (mshr_alloc_mtype),
      .alloc_sysscope  (mshr_alloc_sysscope),
      .alloc_noinstall (mshr_alloc_noinstall),
      .merge_en        (mshr_merge_en),
      .merge_index     (mshr_merge_index),
      .entry           (mshr_entry),
      .mark_en         (mshr_mark_en),
      .mark_vec        (mshr_mark_vec),
      .send_index      (mshr_send_index),
      .send_line       (mshr_send_line),
      .send_mtype      (mshr_send_mtype),
      .send_sysscope   (mshr_send_sysscope),
      .beat_valid      (fill_beat_valid),
      .beat_ready      (fill_beat_ready),
      .beat_index      (fill_beat_index),
      .beat_chunk      (fill_beat_chunk),
      .beat_last       (fill_beat_last),
      .beat_err        (fill_beat_err),
      .beat_data       (fill_beat_data),
      .fill_req_valid  (fill_req_valid),
      .fill_req_buf    (fill_req_buf),
      .fill_req_take   (fill_req_take),
      .fill_buf        (fill_buf),
      .fill_chunk      (fill_chunk),
      .fill_data       (fill_data),
      .fill_parity     (fill_parity),
      .fill_line       (fill_line),
      .fill_buf_sets   (fill_buf_sets),
      .fill_installable(fill_installable),
      .fill_done       (fill_done),
      .ans_valid       (mshr_ans_valid),
      .ans_ready       (mshr_ans_ready),
      .ans_entry       (mshr_ans_entry),
      .ans_data        (mshr_ans_data),
      .ans_err         (mshr_ans_err),
      .evt_valid       (mshr_evt_valid),
      .evt_ready       (mshr_evt_ready),
      .evt_data        (mshr_evt_data),
      .fatal           (mshr_fatal)
  );

  // ===========================================================================
  // Write buffer, crossbar port, scope unit and responses
  // ===========================================================================

  thb_l1_back #(
      .WCB_ENTRIES(WCB_ENTRIES),
      .SLOTS      (SLOTS)
  ) u_back (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .cfg_wcb_idle       (cfg_wcb_idle),
      .wcb_cam_line       (wcb_cam_line),
      .wcb_cam_match      (wcb_cam_match),
      .wcb_valid_vec      (wcb_valid_vec),
      .wcb_queued_vec     (wcb_queued_vec),
      .wcb_epoch_vec      (wcb_epoch_vec),
      .wcb_same_type_vec  (wcb_same_type_vec),
      .wcb_free_index     (wcb_free_index),
      .wcb_free_found     (wcb_free_found),
      .wcb_oldest_index   (wcb_oldest_index),
      .wcb_oldest_found   (wcb_oldest_found),
      .wcb_write_en       (wcb_write_en),
      .wcb_write_alloc    (wcb_write_alloc),
      .wcb_write_index    (wcb_write_index),
      .wcb_write_select   (wcb_write_select),
      .wcb_write_line     (wcb_write_line),
      .wcb_write_mtype    (wcb_write_mtype),
      .wcb_write_chunk    (wcb_write_chunk),
      .wcb_write_mask     (wcb_write_mask),
      .wcb_write_data     (wcb_write_data),
      .wcb_write_wave     (wcb_write_wave),
      .wcb_merge_read     (wcb_merge_read),
      .wcb_write_full     (wcb_write_full),
      .wcb_write_wave_new (wcb_write_wave_new),
      .wcb_push_en        (wcb_push_en),
      .wcb_push_index     (wcb_push_index),
      .push0_en           (push0_en),
      .push0_cmd          (push0_cmd),
      .push1_en           (push1_en),
      .push1_cmd          (push1_cmd),
      .sendq_room         (sendq_room),
      .slot_alloc_en      (slot_alloc_en),
      .slot_alloc_req     (slot_alloc_req),
      .slot_alloc_data    (slot_alloc_data),
      .slot_alloc_mask    (slot_alloc_mask),
      .slot_alloc_entry   (slot_alloc_entry),
      .slot_alloc_respond (slot_alloc_respond),
      .slot_free_index    (slot_free_index),
      .slot_free_found    (slot_free_found),
      .mshr_send_index    (mshr_send_index),
      .mshr_send_line     (mshr_send_line),
      .mshr_send_mtype    (mshr_send_mtype),
      .mshr_send_sysscope (mshr_send_sysscope),
      .fill_beat_valid    (fill_beat_valid),
      .fill_beat_ready    (fill_beat_ready),
      .fill_beat_index    (fill_beat_index),
      .fill_beat_chunk    (fill_beat_chunk),
      .fill_beat_last     (fill_beat_last),
      .fill_beat_err      (fill_beat_err),
      .fill_beat_data     (fill_beat_data),
      .mshr_ans_valid     (mshr_ans_valid),
      .mshr_ans_ready     (mshr_ans_ready),
      .mshr_ans_entry     (mshr_ans_entry),
      .mshr_ans_data      (mshr_ans_data),
      .mshr_ans_err       (mshr_ans_err),
      .cur_epoch          (cur_epoch),
      .flip               (flip),
      .flip_allowed       (init_done && sweep_done && !mshr_old_gen_live),
      .scope_start_en     (scope_start_en),
      .scope_start_kind   (scope_start_kind),
      .scope_start_rel    (scope_start_rel),
      .scope_start_rel_sys(scope_start_rel_sys),
      .scope_start_acq    (scope_start_acq),
      .scope_start_acq_sys(scope_start_acq_sys),
      .scope_rel_done_vec (scope_rel_done_vec),
      .scope_rel_err_vec  (scope_rel_err_vec),
      .scope_idle_vec     (scope_idle_vec),
      .scope_rel_clear_en (scope_rel_clear_en),
      .item_inc_en        (item_inc_en),
      .wave_wr_inc_en     (wave_wr_inc_en),
      .ld_inc_en          (ld_inc_en),
      .d_wave             (d_wave),
      .d_tag              (d_tag),
      .hit_push           (hit_push),
      .hit_push_ready     (hit_push_ready),
      .hit_push_data      (hit_data),
      .s_core_rsp_valid   (s_core_rsp_valid),
      .s_core_rsp_ready   (s_core_rsp_ready),
      .s_core_rsp_tag     (s_core_rsp_tag),
      .s_core_rsp_data    (s_core_rsp_data),
      .s_core_rsp_err     (s_core_rsp_err),
      .s_zb_valid         (s_zb_valid),
      .s_zb_ready         (s_zb_ready),
      .s_zb_write         (s_zb_write),
      .s_zb_size          (s_zb_size),
      .s_zb_addr          (s_zb_addr),
      .s_zb_tag           (s_zb_tag),
      .s_zb_wvalid        (s_zb_wvalid),
      .s_zb_wready        (s_zb_wready),
      .s_zb_wdata         (s_zb_wdata),
      .s_zb_wstrb         (s_zb_wstrb),
      .s_zb_wlast         (s_zb_wlast),
      .s_zb_rsp_valid     (s_zb_rsp_valid),
      .s_zb_rsp_ready     (s_zb_rsp_ready),
      .s_zb_rsp_tag       (s_zb_rsp_tag),
      .s_zb_rsp_write     (s_zb_rsp_write),
      .s_zb_rsp_data      (s_zb_rsp_data),
      .s_zb_rsp_beat      (s_zb_rsp_beat),
      .s_zb_rsp_last      (s_zb_rsp_last),
      .s_zb_rsp_err       (s_zb_rsp_err),
      .m_req_valid        (m_req_valid),
      .m_req_slice        (m_req_slice),
      .m_req_data         (m_req_data),
      .s_req_credit       (s_req_credit),
      .m_wd_valid         (m_wd_valid),
      .m_wd_slice         (m_wd_slice),
      .m_wd_data          (m_wd_data),
      .s_wd_credit        (s_wd_credit),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_ready        (s_rsp_ready),
      .s_rsp_data         (s_rsp_data),
      .s_ack_valid        (s_ack_valid),
      .s_ack_ready        (s_ack_ready),
      .s_ack_data         (s_ack_data),
      .fatal              (fatal),
      .wcb_evt_hold       (wcb_evt_hold),
      .wcb_evt_valid      (wcb_evt_valid),
      .wcb_evt_data       (wcb_evt_data),
      .scope_evt_room     (scope_evt_room),
      .scope_evt_valid    (scope_evt_valid),
      .scope_evt_data     (scope_evt_data)
  );

  // ===========================================================================
  // Error records
  // ===========================================================================

  thb_l1_evq u_evq (
      .clk            (clk),
      .rst_n          (rst_n),
      .pipe_evt_valid (pipe_evt_valid),
      .pipe_evt_data  (pipe_evt_data),
      .mshr_evt_valid (mshr_evt_valid),
      .mshr_evt_ready (mshr_evt_ready),
      .mshr_evt_data  (mshr_evt_data),
      .mshr_fatal     (mshr_fatal),
      .wcb_evt_valid  (wcb_evt_valid),
      .wcb_evt_data   (wcb_evt_data),
      .wcb_evt_hold   (wcb_evt_hold),
      .scope_evt_valid(scope_evt_valid),
      .scope_evt_data (scope_evt_data),
      .scope_evt_room (scope_evt_room),
      .m_evt_valid    (m_evt_valid),
      .m_evt_data     (m_evt_data),
      .fatal          (fatal)
  );

endmodule
