// =============================================================================
// thb_l1_pipe.v
// L1 request queue and request pipeline
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_l1_pipe #(
    parameter MSHRS       = `THB_L1_MSHRS,
    parameter WCB_ENTRIES = `THB_L1_WCB_ENTRIES
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      init_done,
    // Core requests
    input  wire                                      s_core_valid,
    output wire                                      s_core_ready,
    input  wire [                     `THB_CR_W-1:0] s_core_req,
    // Arrays
    output wire                                      arr_rd_en,
    output wire [                 `THB_L1_SET_W-1:0] arr_rd_set,
    output wire                                      arr_rd_chunk,
    output wire [                 `THB_L1_TAG_W-1:0] arr_cmp_tag,
    output wire [                 `THB_L1_SET_W-1:0] arr_cmp_set,
    input  wire [                  `THB_L1_WAYS-1:0] arr_cmp_hit,
    input  wire [                  `THB_L1_WAYS-1:0] arr_cmp_tag_err,
    input  wire [               `THB_L1_DATAE_W-1:0] arr_cmp_data,
    output wire [                 `THB_L1_SET_W-1:0] arr_victim_set,
    input  wire [                 `THB_L1_WAY_W-1:0] arr_victim_way,
    output wire                                      arr_tag_wr_en,
    output wire [                 `THB_L1_SET_W-1:0] arr_tag_wr_set,
    output wire [                 `THB_L1_WAY_W-1:0] arr_tag_wr_way,
    output wire [                 `THB_L1_TAG_W-1:0] arr_tag_wr_tag,
    output wire                                      arr_inv_en,
    output wire [                 `THB_L1_SET_W-1:0] arr_inv_set,
    output wire [                  `THB_L1_WAYS-1:0] arr_inv_ways,
    output wire                                      arr_data_wr_en,
    output wire [                 `THB_L1_SET_W-1:0] arr_data_wr_set,
    output wire [                 `THB_L1_WAY_W-1:0] arr_data_wr_way,
    output wire                                      arr_data_wr_chunk,
    output wire [                   `THB_BEAT_W-1:0] arr_data_wr_data,
    output wire                                      arr_data_wr_keep_parity,
    output wire [                   `THB_MASK_W-1:0] arr_data_wr_parity,
    // MSHRs
    output wire [                `THB_L1_LINE_W-1:0] mshr_cam_line,
    input  wire [                         MSHRS-1:0] mshr_cam_match,
    input  wire [                         MSHRS-1:0] mshr_valid_vec,
    input  wire [                         MSHRS-1:0] mshr_noinstall_vec,
    input  wire [                         MSHRS-1:0] mshr_filled_vec,
    input  wire [                         MSHRS-1:0] mshr_gen_vec,
    input  wire [                         MSHRS-1:0] mshr_same_type_vec,
    input  wire [                `THB_L1_MSHR_W-1:0] mshr_free_index,
    input  wire                                      mshr_free_found,
    input  wire [                         MSHRS-1:0] mshr_full_vec,
    output wire                                      mshr_alloc_en,
    output wire [                `THB_L1_LINE_W-1:0] mshr_alloc_line,
    output wire [                  `THB_MTYPE_W-1:0] mshr_alloc_mtype,
    output wire                                      mshr_alloc_sysscope,
    output wire                                      mshr_alloc_noinstall,
    output wire                                      mshr_merge_en,
    output wire [                `THB_L1_MSHR_W-1:0] mshr_merge_index,
    output wire [                     `THB_MR_W-1:0] mshr_entry,
    output wire                                      mshr_mark_en,
    output wire [                         MSHRS-1:0] mshr_mark_vec,
    input  wire                                      fill_req_valid,
    input  wire                                      fill_req_buf,
    output wire                                      fill_req_take,
    output wire                                      fill_buf,
    output wire                                      fill_chunk,
    input  wire [                   `THB_BEAT_W-1:0] fill_data,
    input  wire [                   `THB_MASK_W-1:0] fill_parity,
    input  wire [                `THB_L1_LINE_W-1:0] fill_line,
    input  wire [`THB_L1_SET_W*`THB_L1_FILLBUFS-1:0] fill_buf_sets,
    input  wire                                      fill_installable,
    output wire                                      fill_done,
    // Write-combining buffer
    output wire [                `THB_L1_LINE_W-1:0] wcb_cam_line,
    input  wire [                   WCB_ENTRIES-1:0] wcb_cam_match,
    input  wire [                   WCB_ENTRIES-1:0] wcb_valid_vec,
    input  wire [                   WCB_ENTRIES-1:0] wcb_queued_vec,
    input  wire [                   WCB_ENTRIES-1:0] wcb_epoch_vec,
    input  wire [                   WCB_ENTRIES-1:0] wcb_same_type_vec,
    input  wire [                 `THB_L1_WCB_W-1:0] wcb_free_index,
    input  wire                                      wcb_free_found,
    input  wire [                 `THB_L1_WCB_W-1:0] wcb_oldest_index,
    input  wire                                      wcb_oldest_found,
    output wire                                      wcb_write_en,
    output wire                                      wcb_write_alloc,
    output wire [                 `THB_L1_WCB_W-1:0] wcb_write_index,
    output wire [                   WCB_ENTRIES-1:0] wcb_write_select,
    output wire [                `THB_L1_LINE_W-1:0] wcb_write_line,
    output wire [                  `THB_MTYPE_W-1:0] wcb_write_mtype,
    output wire                                      wcb_write_chunk,
    output wire [                   `THB_MASK_W-1:0] wcb_write_mask,
    output wire [                   `THB_BEAT_W-1:0] wcb_write_data,
    output wire [                   `THB_WAVE_W-1:0] wcb_write_wave,
    output wire                                      wcb_merge_read,
    input  wire                                      wcb_evt_hold,
    input  wire                                      wcb_write_full,
    input  wire                                      wcb_write_wave_new,
    output wire                                      wcb_push_en,
    output wire [                 `THB_L1_WCB_W-1:0] wcb_push_index,
    // Crossbar port
    output wire                                      push0_en,
    output wire [                     `THB_SC_W-1:0] push0_cmd,
    output wire                                      push1_en,
    output wire [                     `THB_SC_W-1:0] push1_cmd,
    input  wire                                      sendq_room,
    output wire                                      slot_alloc_en,
    output wire [                   `THB_XREQ_W-1:0] slot_alloc_req,
    output wire [                   `THB_BEAT_W-1:0] slot_alloc_data,
    output wire [                   `THB_MASK_W-1:0] slot_alloc_mask,
    output wire [                     `THB_MR_W-1:0] slot_alloc_entry,
    output wire                                      slot_alloc_respond,
    input  wire [                `THB_L1_SLOT_W-1:0] slot_free_index,
    input  wire                                      slot_free_found,
    // Scope unit
    input  wire                                      cur_gen,
    input  wire                                      cur_epoch,
    output wire                                      scope_start_en,
    output wire [                               1:0] scope_start_kind,
    output wire                                      scope_start_rel,
    output wire                                      scope_start_rel_sys,
    output wire                                      scope_start_acq,
    output wire                                      scope_start_acq_sys,
    input  wire [                    `THB_WAVES-1:0] scope_rel_done_vec,
    input  wire [                    `THB_WAVES-1:0] scope_rel_err_vec,
    input  wire [                    `THB_WAVES-1:0] scope_idle_vec,
    output wire                                      scope_rel_clear_en,
    output wire                                      item_inc_en,
    output wire                                      wave_wr_inc_en,
    output wire                                      ld_inc_en,
    output wire [                   `THB_WAVE_W-1:0] d_wave,
    output wire [               `THB_CORE_TAG_W-1:0] d_tag,
    // Load hits
    output wire                                      hit_push,
    input  wire                                      hit_push_ready,
    output wire [                   `THB_BEAT_W-1:0] hit_data,
    // Error events
    output wire                                      m_evt_valid,
    output wire [                    `THB_EVT_W-1:0] m_evt_data
);


  localparam CR_W = `THB_CR_W;
  localparam WAYS = `THB_L1_WAYS;
  localparam WAY_W = `THB_L1_WAY_W;
  localparam SET_W = `THB_L1_SET_W;
  localparam LINE_W = `THB_L1_LINE_W;
  localparam BEAT_W = `THB_BEAT_W;
  localparam BYTES = `THB_BEAT_BYTES;

  // Scope operation kinds
  localparam [1:0] KIND_FENCE = 2'd0;
  localparam [1:0] KIND_RELEASE = 2'd1;
  localparam [1:0] KIND_ACQ_DATA = 2'd2;
  localparam [1:0] KIND_FAIL = 2'd3;

  // The hit way's found flag (hit_any) is not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // ===========================================================================
  // Issue, array read and compare
  // ===========================================================================

  wire                       replay;
  wire                       retire;
  wire                       park_valid;
  wire                       park_take;
  wire                       park_leave;
  wire [         LINE_W-1:0] s2_line;
  wire                       d_valid;
  wire                       d_fill;
  wire                       d_park;
  wire                       d_park_line;
  wire                       d_fill_buf;
  wire                       d_fill_chunk;
  wire [           CR_W-1:0] d_req;
  wire [          SET_W-1:0] d_wr_set;
  wire                       d_wr_chunk;
  wire [           WAYS-1:0] d_hit;
  wire [           WAYS-1:0] d_tag_err;
  wire [`THB_L1_DATAE_W-1:0] d_data;
  wire [          MSHRS-1:0] d_mshr_match;
  wire [    WCB_ENTRIES-1:0] d_wcb_match;

  thb_l1_issue #(
      .MSHRS      (MSHRS),
      .WCB_ENTRIES(WCB_ENTRIES)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .s_core_valid   (s_core_valid),
      .s_core_ready   (s_core_ready),
      .s_core_req     (s_core_req),
      .fill_req_valid (fill_req_valid),
      .fill_req_buf   (fill_req_buf),
      .fill_req_take  (fill_req_take),
      .replay         (replay),
      .retire         (retire),
      .park_take      (park_take),
      .park_leave     (park_leave),
      .park_valid     (park_valid),
      .rel_done_vec   (scope_rel_done_vec),
      .arr_rd_en      (arr_rd_en),
      .arr_rd_set     (arr_rd_set),
      .arr_rd_chunk   (arr_rd_chunk),
      .s2_line        (s2_line),
      .arr_cmp_hit    (arr_cmp_hit),
      .arr_cmp_tag_err(arr_cmp_tag_err),
      .arr_cmp_data   (arr_cmp_data),
      .mshr_cam_match (mshr_cam_match),
      .wcb_cam_match  (wcb_cam_match),
      .d_valid        (d_valid),
      .d_fill         (d_fill),
      .d_park         (d_park),
      .d_park_line    (d_park_line),
      .d_fill_buf     (d_fill_buf),
      .d_fill_chunk   (d_fill_chunk),
      .fill_buf_sets  (fill_buf_sets),
      .d_wr_set       (d_wr_set),
      .d_wr_chunk     (d_wr_chunk),
      .d_req          (d_req),
      .d_hit          (d_hit),
      .d_tag_err      (d_tag_err),
      .d_data         (d_data),
      .d_mshr_match   (d_mshr_match),
      .d_wcb_match    (d_wcb_match)
  );

  assign arr_cmp_tag   = s2_line[LINE_W-1:SET_W];
  assign arr_cmp_set   = s2_line[SET_W-1:0];
  assign mshr_cam_line = s2_line;
  assign wcb_cam_line  = s2_line;

  // Request fields
  wire [   `THB_OP_W-1:0] op = d_req[`THB_CR_OP_MSB:`THB_CR_OP_LSB];
  wire [`THB_SCOPE_W-1:0] scope = d_req[`THB_CR_SCOPE_MSB:`THB_CR_SCOPE_LSB];
  wire [  `THB_SEM_W-1:0] sem = d_req[`THB_CR_SEM_MSB:`THB_CR_SEM_LSB];
  wire [`THB_MTYPE_W-1:0] mtype = d_req[`THB_CR_MTYPE_MSB:`THB_CR_MTYPE_LSB];
  wire [ `THB_ADDR_W-1:0] addr = d_req[`THB_CR_ADDR_MSB:`THB_CR_ADDR_LSB];
  wire [ `THB_MASK_W-1:0] mask = d_req[`THB_CR_MASK_MSB:`THB_CR_MASK_LSB];
  wire [      BEAT_W-1:0] wdata = d_req[`THB_CR_WDATA_MSB:`THB_CR_WDATA_LSB];
  wire [      LINE_W-1:0] line = addr[`THB_ADDR_W-1:`THB_ADDR_LINE_LSB];
  wire [       SET_W-1:0] set = addr[`THB_ADDR_LINE_LSB+:SET_W];
  wire                    chunk = addr[`THB_ADDR_CHUNK_LSB];

  assign d_wave = d_req[`THB_CR_WAVE_MSB:`THB_CR_WAVE_LSB];
  assign d_tag  = d_req[`THB_CR_TAG_MSB:`THB_CR_TAG_LSB];

  // ===========================================================================
  // Hazards against the two previous decide cycles
  // ===========================================================================

  wire [WAY_W-1:0] hit_way;
  wire             hit_any = |d_hit;

  thb_prio_enc #(
      .N(WAYS)
  ) u_hit_enc (
      .in   (d_hit),
      .index(hit_way),
      .found()
  );

  wire                   forwarded;
  wire [     BEAT_W-1:0] sel_data;
  wire                   tag_hazard;
  wire [      MSHRS-1:0] mshr_match;
  wire [WCB_ENTRIES-1:0] wcb_match;
  wire                   tag_change;
  wire                   store_hit;
  wire                   load_alloc;
  wire                   store_go;
  wire                   wcb_merge_found;
  reg  [     BEAT_W-1:0] store_merged;

  thb_l1_hazard #(
      .MSHRS      (MSHRS),
      .WCB_ENTRIES(WCB_ENTRIES)
  ) u_hazard (
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (set),
      .chunk         (chunk),
      .line          (line),
      .hit_way       (hit_way),
      .read_data     (d_data[BEAT_W-1:0]),
      .cam_mshr_match(d_mshr_match),
      .cam_wcb_match (d_wcb_match),
      .wcb_valid_vec (wcb_valid_vec),
      .forwarded     (forwarded),
      .sel_data      (sel_data),
      .tag_hazard    (tag_hazard),
      .mshr_match    (mshr_match),
      .wcb_match     (wcb_match),
      .tag_change    (tag_change),
      .tag_set       (arr_inv_set),
      .store_hit     (store_hit),
      .store_data    (store_merged),
      .mshr_alloc    (load_alloc),
      .mshr_index    (mshr_free_index),
      .wcb_alloc     (store_go && !wcb_merge_found),
      .wcb_index     (wcb_free_index)
  );

  // Data parity of the hit chunk
  wire [BYTES-1:0] byte_bad;
  genvar g;
  generate
    for (g = 0; g < BYTES; g = g + 1) begin : gen_data_check
      assign byte_bad[g] = ^{d_data[BEAT_W+g], d_data[8*g+:8]};
    end
  endgenerate
  // Only accesses check parity. A fence's compare results belong to the set
  // of its unused address field and would log another line's error.
  wire checked = (op != `THB_OP_FENCE);
  wire data_err = checked && hit_any && !forwarded && (|byte_bad);
  wire tag_err = checked && (|d_tag_err);
  wire hit_ok = hit_any && !data_err;

  // A load merges only into a miss of its own memory type, and a store only
  // into an entry of its own type. The line's open entry of another type is
  // queued ahead of the store's new one, and an installable miss of another
  // type is marked no-install when the load allocates, so accesses of one
  // line still leave in order.
  wire [MSHRS-1:0] mshr_live = mshr_match & mshr_valid_vec;
  wire [MSHRS-1:0] mshr_current = mshr_live & ~mshr_noinstall_vec &
      ~(mshr_gen_vec ^ {MSHRS{cur_gen}}) & mshr_same_type_vec;
  wire [MSHRS-1:0] mshr_open = mshr_current & ~mshr_filled_vec;
  wire mshr_filled_wait = |(mshr_current & mshr_filled_vec);
  wire [`THB_L1_MSHR_W-1:0] mshr_open_index;
  wire mshr_open_found;
  wire [WCB_ENTRIES-1:0] wcb_unqueued = wcb_match & ~wcb_queued_vec;
  wire [WCB_ENTRIES-1:0] wcb_open = wcb_unqueued & ~(wcb_epoch_vec ^{WCB_ENTRIES{cur_epoch}});
  wire [WCB_ENTRIES-1:0] wcb_merge = wcb_open & wcb_same_type_vec;
  wire wcb_other_found = |(wcb_open & ~wcb_same_type_vec);
  wire wcb_stale = |(wcb_unqueued & (wcb_epoch_vec ^{WCB_ENTRIES{cur_epoch}}));
  wire [`THB_L1_WCB_W-1:0] wcb_open_index;
  wire wcb_open_found;

  thb_prio_enc #(
      .N      (MSHRS),
      .INDEX_W(`THB_L1_MSHR_W)
  ) u_mshr_open_enc (
      .in   (mshr_open),
      .index(mshr_open_index),
      .found(mshr_open_found)
  );

  thb_prio_enc #(
      .N      (WCB_ENTRIES),
      .INDEX_W(`THB_L1_WCB_W)
  ) u_wcb_open_enc (
      .in   (wcb_open),
      .index(wcb_open_index),
      .found(wcb_open_found)
  );

  // At most one open MSHR exists per line, so its full flag is taken by an
  // AND-OR of the open vector. A select by the encoded index would put the
  // 64-way encoder and a 64-way select on the replay path.
  wire merge_full = |(mshr_open & mshr_full_vec);
  assign wcb_merge_found = |wcb_merge;

  // ===========================================================================
  // Decide
  // ===========================================================================

  wire core = d_valid && !d_fill;
  wire is_load = core && (op == `THB_OP_LOAD);
  wire is_store = core && (op == `THB_OP_STORE);
  wire is_atomic = core && (op == `THB_OP_ATOMIC);
  wire is_fence = core && (op == `THB_OP_FENCE);
  wire [`THB_SEM_W-1:0] sem_eff = (op == `THB_OP_FENCE && sem == `THB_SEM_NONE) ?
      `THB_SEM_ACQ_REL : sem;
  wire has_acq = sem_eff[0];
  wire has_rel = sem_eff[1];
  wire scoped = (scope != `THB_SCOPE_WG);
  wire sys = (scope == `THB_SCOPE_SYSTEM);
  wire uncached = (mtype == `THB_MTYPE_UNCACHED);
  wire load_acq = has_acq && scoped;
  wire load_forced = load_acq || uncached || (sys && mtype == `THB_MTYPE_SYSTEM);
  wire store_release = is_store && has_rel;
  wire store_bypass = is_store && (uncached || has_rel);
  wire store_plain = is_store && !store_bypass;
  wire store_empty = store_plain && (mask == {`THB_MASK_W{1'b0}});
  wire rel_wait = (store_release || is_atomic) && has_rel && scoped;
  wire rel_ready = scope_rel_done_vec[d_wave];
  wire rel_failed = rel_wait && rel_ready && scope_rel_err_vec[d_wave];
  wire atomic_acq = is_atomic && has_acq && scoped;
  wire access = is_load || is_store || is_atomic;
  wire wcb_full_wait = !wcb_free_found;

  // Reasons to replay, in order of precedence
  wire block_hazard = access && !store_empty && (tag_hazard || wcb_stale);
  wire block_release = rel_wait && !rel_ready;
  wire block_load = is_load && (load_forced ? (!mshr_free_found || !sendq_room) :
      hit_ok ? !hit_push_ready :
      mshr_filled_wait ? 1'b1 :
      mshr_open_found ? merge_full : (!mshr_free_found || !sendq_room));
  wire block_store = store_plain && !store_empty &&
      (!sendq_room || (!wcb_merge_found && wcb_full_wait) || wcb_evt_hold);
  wire block_bypass = (store_bypass || is_atomic) && (!slot_free_found || !sendq_room);

  // Another release waits for the parked one, because its drain must cover
  // the parked store, which is counted only when it is sent
  wire starts_release = rel_wait || (is_fence && has_rel && scoped);
  wire block_park = !d_park && park_valid &&
      ((access && !store_empty && d_park_line) || starts_release);

  // An access with a parity error waits while the second event of an earlier
  // access is pending, so no event is dropped
  wire evt_pending;
  wire block_event = core && !store_empty && (tag_err || data_err) && evt_pending;

  wire block = block_hazard || block_release || block_load || block_store || block_bypass ||
      block_park || block_event;

  // A release that can be parked retires from the queue instead of replaying
  assign park_take = core && !d_park && block_release && !park_valid && scope_idle_vec[d_wave];

  assign replay = core && block && !park_take;
  wire go = core && !block;
  assign retire = !d_park && (go || park_take);
  assign park_leave = go && d_park;

  // Parity errors turn the way invalid and the access into a miss
  wire err_inval = go && !store_empty && (tag_err || data_err);
  wire bypass_inval = go && (store_bypass || is_atomic) && !rel_failed && hit_any;
  wire load_hit = go && is_load && !load_forced && hit_ok;
  wire load_miss = go && is_load && !load_hit;
  wire load_merge = load_miss && !load_forced && mshr_open_found;
  assign load_alloc = load_miss && !load_merge;
  assign store_go   = go && store_plain && !store_empty;
  assign store_hit  = store_go && hit_ok;
  // An access whose system release failed is not performed. It retires, and
  // the scope unit answers it with the error.
  wire bypass_go = go && (store_bypass || is_atomic) && !rel_failed;
  wire wcb_ahead = (load_alloc || bypass_go) && wcb_open_found;

  // Oldest open entry leaves when a new one is needed and none is in flight
  wire wcb_evict = store_plain && !store_empty && !block_hazard && sendq_room && !wcb_open_found &&
      wcb_full_wait && wcb_oldest_found && !(|(wcb_valid_vec & wcb_queued_vec));

  // Open entry of another memory type closes, also when the store replays
  wire wcb_close = store_plain && !store_empty && !block_hazard && sendq_room && wcb_other_found;

  // ===========================================================================
  // Decide outputs
  // ===========================================================================

  wire [`THB_MR_W-1:0] entry = {
    (load_acq && is_load) || atomic_acq, cur_epoch, chunk, d_wave, d_tag
  };

  // MSHRs
  assign mshr_alloc_en = load_alloc;
  assign mshr_alloc_line = line;
  assign mshr_alloc_mtype = mtype;
  assign mshr_alloc_sysscope = sys;
  assign mshr_alloc_noinstall = load_forced;
  assign mshr_merge_en = load_merge;
  assign mshr_merge_index = mshr_open_index;
  assign mshr_entry = entry;
  assign mshr_mark_en = store_go || bypass_go || (load_alloc && !load_forced);
  assign mshr_mark_vec = mshr_live;

  // WCB
  assign wcb_write_en = store_go;
  assign wcb_write_alloc = !wcb_merge_found;
  assign wcb_write_index = wcb_open_index;
  assign wcb_write_select = wcb_merge;
  assign wcb_write_line = line;
  assign wcb_write_mtype = mtype;
  assign wcb_write_chunk = chunk;
  assign wcb_write_mask = mask;
  assign wcb_write_data = wdata;
  assign wcb_write_wave = d_wave;

  // The chunk is read for the merge unless the store allocates or covers it
  assign wcb_merge_read = store_plain && !store_empty && wcb_merge_found && !(&mask);
  wire wcb_send_full = store_go && wcb_write_full;
  assign wcb_push_en = wcb_ahead || wcb_send_full || wcb_evict || wcb_close;
  assign wcb_push_index = wcb_evict ? wcb_oldest_index : wcb_open_index;

  // Send queue: the WCB entry of the line goes first
  wire [`THB_SC_W-1:0] wcb_cmd = {2'd0, wcb_push_index, `THB_SC_WCB};
  wire [`THB_SC_W-1:0] own_cmd = load_alloc ? {mshr_free_index, `THB_SC_MSHR} :
      {3'd0, slot_free_index, `THB_SC_SLOT};
  wire own_push = load_alloc || bypass_go;

  assign push0_en  = wcb_push_en || own_push;
  assign push0_cmd = wcb_push_en ? wcb_cmd : own_cmd;
  assign push1_en  = wcb_push_en && own_push;
  assign push1_cmd = own_cmd;

  // Bypass slot
  reg [`THB_XREQ_W-1:0] slot_req;
  always @(*) begin
    slot_req = {`THB_XREQ_W{1'b0}};
    slot_req[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = is_atomic ? `THB_XOP_ATOMIC : `THB_XOP_WRITE;
    slot_req[`THB_XREQ_MTYPE_MSB:`THB_XREQ_MTYPE_LSB] = mtype;
    slot_req[`THB_XREQ_SYSSCOPE] = sys;
    slot_req[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB] = `THB_SIZE_64;
    slot_req[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB] = is_atomic ? addr :
        {addr[`THB_ADDR_W-1:`THB_ADDR_CHUNK_LSB], 6'd0};
    slot_req[`THB_XREQ_AMO_OP_MSB:`THB_XREQ_AMO_OP_LSB] =
        d_req[`THB_CR_AMO_OP_MSB:`THB_CR_AMO_OP_LSB];
    slot_req[`THB_XREQ_AMO_SIZE] = d_req[`THB_CR_AMO_SIZE];
    slot_req[`THB_XREQ_AMO_CMP_MSB:`THB_XREQ_AMO_CMP_LSB] =
        d_req[`THB_CR_AMO_CMP_MSB:`THB_CR_AMO_CMP_LSB];
    slot_req[`THB_XREQ_UNIT] = `THB_UNIT_L1;
    slot_req[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB] = `THB_L1_SRC_SLOT | {4'd0, slot_free_index};
  end

  assign slot_alloc_en = bypass_go;
  assign slot_alloc_req = slot_req;
  assign slot_alloc_data = wdata;
  assign slot_alloc_mask = mask;
  assign slot_alloc_entry = entry;
  assign slot_alloc_respond = store_release;

  // Scope unit
  wire start_fence = go && is_fence;
  wire start_release = core && rel_wait && !rel_ready && scope_idle_vec[d_wave] && !block_park;
  wire start_acq_data = (go && is_load && load_acq) || (bypass_go && atomic_acq);
  wire start_fail = go && rel_failed;

  assign scope_start_en = start_fence || start_release || start_acq_data || start_fail;
  assign scope_start_kind = start_fence ? KIND_FENCE : start_release ? KIND_RELEASE :
      start_fail ? KIND_FAIL : KIND_ACQ_DATA;
  assign scope_start_rel = has_rel && scoped;
  assign scope_start_rel_sys = sys;
  assign scope_start_acq = has_acq && scoped;
  assign scope_start_acq_sys = sys;
  assign scope_rel_clear_en = go && rel_wait;

  // Counters
  assign item_inc_en = (store_go && !wcb_merge_found) || bypass_go;
  assign wave_wr_inc_en = (store_go && wcb_write_wave_new) || bypass_go;
  assign ld_inc_en = load_miss;

  // ===========================================================================
  // Array updates
  // ===========================================================================

  wire fill_op = d_valid && d_fill;
  reg fill_install_reg;
  reg [WAY_W-1:0] fill_way_reg;
  wire [SET_W-1:0] fill_set = fill_line[SET_W-1:0];
  wire fill_install0 = fill_op && !d_fill_chunk && fill_installable;
  wire fill_install1 = fill_op && d_fill_chunk && fill_install_reg && fill_installable;

  assign fill_buf = d_fill_buf;
  assign fill_chunk = d_fill_chunk;
  assign fill_done = fill_op && d_fill_chunk;
  assign arr_victim_set = fill_set;

  // Store hit merges its bytes into the chunk read with it
  integer i;
  always @(*) begin
    for (i = 0; i < BYTES; i = i + 1) begin
      store_merged[8*i+:8] = mask[i] ? wdata[8*i+:8] : sel_data[8*i+:8];
    end
  end

  assign arr_inv_en = err_inval || bypass_inval || fill_install0;
  assign arr_inv_set = d_wr_set;
  assign arr_inv_ways = fill_op ? ({{(WAYS - 1) {1'b0}}, 1'b1} << arr_victim_way) :
      ((d_tag_err | (data_err ? d_hit : {WAYS{1'b0}})) & {WAYS{err_inval}}) |
      (d_hit & {WAYS{bypass_inval}});

  assign arr_tag_wr_en = fill_install1;
  assign arr_tag_wr_set = fill_set;
  assign arr_tag_wr_way = fill_way_reg;
  assign arr_tag_wr_tag = fill_line[LINE_W-1:SET_W];

  assign arr_data_wr_en = fill_install0 || fill_install1 || store_hit;
  assign arr_data_wr_set = d_wr_set;
  assign arr_data_wr_way = fill_install0 ? arr_victim_way : fill_op ? fill_way_reg : hit_way;
  assign arr_data_wr_chunk = d_wr_chunk;
  assign arr_data_wr_data = fill_op ? fill_data : store_merged;

  // Fills keep the parity taken at the fill buffer
  assign arr_data_wr_keep_parity = fill_op;
  assign arr_data_wr_parity = fill_parity;

  assign tag_change = arr_inv_en || arr_tag_wr_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_install_reg <= 1'b0;
    end else begin
      if (fill_op && !d_fill_chunk) begin
        fill_install_reg <= fill_install0;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_install0) begin
      fill_way_reg <= arr_victim_way;
    end
  end

  // ===========================================================================
  // Load hits and error events
  // ===========================================================================

  assign hit_push = load_hit;
  assign hit_data = sel_data;

  thb_l1_events u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_inval   (err_inval),
      .tag_err     (tag_err),
      .data_err    (data_err),
      .line        (line),
      .tag_err_ways(d_tag_err),
      .hit_ways    (d_hit),
      .pending     (evt_pending),
      .m_evt_valid (m_evt_valid),
      .m_evt_data  (m_evt_data)
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
