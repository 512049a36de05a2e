// =============================================================================
// thb_scope.v
// Scope and fence unit of one cluster
// =============================================================================

`include "thb_defs.vh"
`include "l1/thb_l1_fields.vh"

module thb_scope (
    input  wire                       clk,
    input  wire                       rst_n,
    // Operations from the decide stage
    input  wire                       start_en,
    input  wire [                1:0] start_kind,
    input  wire [    `THB_WAVE_W-1:0] start_wave,
    input  wire [`THB_CORE_TAG_W-1:0] start_tag,
    input  wire                       start_rel,
    input  wire                       start_rel_sys,
    input  wire                       start_acq,
    input  wire                       start_acq_sys,
    output wire [     `THB_WAVES-1:0] rel_done_vec,
    output wire [     `THB_WAVES-1:0] rel_err_vec,
    output wire [     `THB_WAVES-1:0] idle_vec,
    input  wire                       rel_clear_en,
    input  wire [    `THB_WAVE_W-1:0] rel_clear_wave,
    // Epochs and counters
    output wire                       cur_epoch,
    input  wire                       item_inc_en,
    input  wire                       item_inc_epoch,
    input  wire                       wave_wr_inc_en,
    input  wire [    `THB_WAVE_W-1:0] wave_wr_inc_wave,
    input  wire                       ld_inc_en,
    input  wire                       ld_inc_epoch,
    input  wire [    `THB_WAVE_W-1:0] ld_inc_wave,
    input  wire                       ack_dec_en,
    input  wire                       ack_dec_epoch,
    input  wire [     `THB_WAVES-1:0] ack_dec_waves,
    input  wire                       ans_en,
    input  wire                       ans_write,
    input  wire                       ans_epoch,
    input  wire [    `THB_WAVE_W-1:0] ans_wave,
    // Data of load-acquires and atomics with acquire
    input  wire                       acq_data_en,
    input  wire [    `THB_WAVE_W-1:0] acq_data_wave,
    input  wire [    `THB_BEAT_W-1:0] acq_data,
    input  wire                       acq_data_err,
    // Generation
    output wire                       flip,
    input  wire                       flip_allowed,
    // System barrier and acquire packets
    output wire                       pkt_valid,
    output wire                       pkt_acquire,
    output wire [   `THB_SLICE_W-1:0] pkt_slice,
    input  wire                       pkt_take,
    input  wire                       barrier_ack,
    input  wire                       barrier_err,
    input  wire                       acquire_ack,
    // Responses
    output wire                       rsp_valid,
    input  wire                       rsp_ready,
    output wire [`THB_CORE_TAG_W-1:0] rsp_tag,
    output wire [    `THB_BEAT_W-1:0] rsp_data,
    output wire                       rsp_err,
    // Errors
    input  wire                       fatal,
    input  wire                       evt_room,
    output wire                       evt_valid,
    output wire [     `THB_EVT_W-1:0] evt_data
);

  localparam WAVES = `THB_WAVES;
  localparam WAVE_W = `THB_WAVE_W;
  localparam WR_W = 6;
  localparam LD_W = 10;
  localparam WAVE_WR_W = 5;

  // Operation kinds
  localparam [1:0] KIND_FENCE = 2'd0;
  localparam [1:0] KIND_RELEASE = 2'd1;
  localparam [1:0] KIND_ACQ_DATA = 2'd2;
  localparam [1:0] KIND_FAIL = 2'd3;

  // Wavefront states
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_REL = 3'd1;
  localparam [2:0] W_DATA = 3'd2;
  localparam [2:0] W_SACQ = 3'd3;
  localparam [2:0] W_FLIP = 3'd4;
  localparam [2:0] W_RSP = 3'd5;

  // Release batch and system acquire round
  localparam [1:0] B_IDLE = 2'd0;
  localparam [1:0] B_DRAIN = 2'd1;
  localparam [1:0] B_SEND = 2'd2;
  localparam [1:0] B_WAIT = 2'd3;
  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_SEND = 2'd1;
  localparam [1:0] R_WAIT = 2'd2;

  localparam [2:0] ALL_SLICES = `THB_NUM_SLICES;

  // ===========================================================================
  // Epoch counters
  // ===========================================================================

  reg             epoch_reg;
  reg  [WR_W-1:0] wr_count_reg[0:1];
  reg  [LD_W-1:0] ld_count_reg[0:1];
  wire            batch_start;

  assign cur_epoch = epoch_reg;

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
      for (e = 0; e < 2; e = e + 1) begin
        wr_count_reg[e] <= {WR_W{1'b0}};
        ld_count_reg[e] <= {LD_W{1'b0}};
      end
    end else begin
      if (batch_start) begin
        epoch_reg <= ~epoch_reg;
      end
      for (e = 0; e < 2; e = e + 1) begin
        wr_count_reg[e] <= wr_count_reg[e] +
            {{(WR_W - 1) {1'b0}}, item_inc_en && (item_inc_epoch == e[0])} -
            {{(WR_W - 1) {1'b0}}, ack_dec_en && (ack_dec_epoch == e[0])} -
            {{(WR_W - 1) {1'b0}}, ans_en && ans_write && (ans_epoch == e[0])};
        ld_count_reg[e] <= ld_count_reg[e] +
            {{(LD_W - 1) {1'b0}}, ld_inc_en && (ld_inc_epoch == e[0])} -
            {{(LD_W - 1) {1'b0}}, ans_en && !ans_write && (ans_epoch == e[0])};
      end
    end
  end

  // ===========================================================================
  // Per-wavefront counters
  // ===========================================================================

  reg     [WAVE_WR_W-1:0] wave_wr_reg[0:WAVES-1];
  reg     [     LD_W-1:0] wave_ld_reg[0:WAVES-1];

  integer                 w;
  always @(posedge clk) begin
    for (w = 0; w < WAVES; w = w + 1) begin
      if (!rst_n) begin
        wave_wr_reg[w] <= {WAVE_WR_W{1'b0}};
        wave_ld_reg[w] <= {LD_W{1'b0}};
      end else begin
        wave_wr_reg[w] <= wave_wr_reg[w] +
            {{(WAVE_WR_W - 1) {1'b0}}, wave_wr_inc_en && (wave_wr_inc_wave == w[WAVE_W-1:0])} -
            {{(WAVE_WR_W - 1) {1'b0}}, ack_dec_en && ack_dec_waves[w]} -
            {{(WAVE_WR_W - 1) {1'b0}}, ans_en && ans_write && (ans_wave == w[WAVE_W-1:0])};
        wave_ld_reg[w] <= wave_ld_reg[w] +
            {{(LD_W - 1) {1'b0}}, ld_inc_en && (ld_inc_wave == w[WAVE_W-1:0])} -
            {{(LD_W - 1) {1'b0}}, ans_en && !ans_write && (ans_wave == w[WAVE_W-1:0])};
      end
    end
  end

  // ===========================================================================
  // Wavefront states
  // ===========================================================================

  reg  [                2:0] state_reg     [0:WAVES-1];
  reg  [`THB_CORE_TAG_W-1:0] tag_reg       [0:WAVES-1];
  reg  [          WAVES-1:0] rel_sys_reg;
  reg  [          WAVES-1:0] acq_reg;
  reg  [          WAVES-1:0] acq_sys_reg;
  reg  [          WAVES-1:0] store_rel_reg;
  reg  [          WAVES-1:0] has_data_reg;
  reg  [          WAVES-1:0] rel_done_reg;
  reg  [          WAVES-1:0] rel_err_reg;
  reg  [          WAVES-1:0] in_batch_reg;
  reg  [          WAVES-1:0] in_round_reg;

  wire [          WAVES-1:0] rel_vec;
  wire [          WAVES-1:0] sacq_vec;
  wire [          WAVES-1:0] flip_vec;
  wire [          WAVES-1:0] rsp_vec;
  wire                       batch_done;
  reg                        bar_err_reg;
  wire                       round_start;
  wire                       round_done;
  wire                       rsp_pick;
  wire [         WAVE_W-1:0] rsp_pick_wave;
  wire                       rsp_take;
  reg  [         WAVE_W-1:0] rsp_wave_reg;

  genvar g;
  generate
    for (g = 0; g < WAVES; g = g + 1) begin : gen_state_vec
      assign rel_vec[g]  = (state_reg[g] == W_REL);
      assign sacq_vec[g] = (state_reg[g] == W_SACQ);
      assign flip_vec[g] = (state_reg[g] == W_FLIP);
      assign rsp_vec[g]  = (state_reg[g] == W_RSP);
      assign idle_vec[g] = (state_reg[g] == W_IDLE);
    end
  endgenerate

  assign rel_done_vec = rel_done_reg;
  assign rel_err_vec = rel_err_reg;
  assign flip = flip_allowed && (|flip_vec);

  // State after the acquire part is known
  function [2:0] after_release;
    input acq;
    input acq_sys;
    begin
      if (!acq) begin
        after_release = W_RSP;
      end else if (acq_sys) begin
        after_release = W_SACQ;
      end else begin
        after_release = W_FLIP;
      end
    end
  endfunction

  always @(posedge clk) begin
    for (w = 0; w < WAVES; w = w + 1) begin
      if (!rst_n) begin
        state_reg[w] <= W_IDLE;
      end else if (start_en && start_wave == w[WAVE_W-1:0]) begin
        case (start_kind)
          KIND_FENCE: state_reg[w] <= start_rel ? W_REL : after_release(start_acq, start_acq_sys);
          KIND_RELEASE: state_reg[w] <= W_REL;
          KIND_ACQ_DATA: state_reg[w] <= W_DATA;
          default: state_reg[w] <= W_RSP;
        endcase
      end else begin
        case (state_reg[w])
          W_REL: begin
            if (batch_done && in_batch_reg[w]) begin
              state_reg[w] <= store_rel_reg[w] ? W_IDLE : after_release(acq_reg[w], acq_sys_reg[w]);
            end
          end
          W_DATA: begin
            if (acq_data_en && acq_data_wave == w[WAVE_W-1:0]) begin
              state_reg[w] <= acq_sys_reg[w] ? W_SACQ : W_FLIP;
            end
          end
          W_SACQ: begin
            if (round_done && in_round_reg[w]) begin
              state_reg[w] <= W_FLIP;
            end
          end
          W_FLIP: begin
            if (flip) begin
              state_reg[w] <= W_RSP;
            end
          end
          W_RSP: begin
            if (rsp_take && rsp_wave_reg == w[WAVE_W-1:0]) begin
              state_reg[w] <= W_IDLE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Flags
  always @(posedge clk) begin
    if (!rst_n) begin
      rel_done_reg  <= {WAVES{1'b0}};
      rel_err_reg   <= {WAVES{1'b0}};
      store_rel_reg <= {WAVES{1'b0}};
      has_data_reg  <= {WAVES{1'b0}};
    end else begin
      for (w = 0; w < WAVES; w = w + 1) begin
        if (start_en && start_wave == w[WAVE_W-1:0]) begin
          store_rel_reg[w] <= (start_kind == KIND_RELEASE);
          has_data_reg[w]  <= 1'b0;
        end else if (acq_data_en && acq_data_wave == w[WAVE_W-1:0]) begin
          has_data_reg[w] <= 1'b1;
        end

        // A failed access keeps the error of its release for its response
        if (start_en && start_wave == w[WAVE_W-1:0]) begin
          rel_err_reg[w] <= (start_kind == KIND_FAIL);
        end else if (batch_done && in_batch_reg[w] && rel_sys_reg[w] && bar_err_reg) begin
          rel_err_reg[w] <= 1'b1;
        end

        if (rel_clear_en && rel_clear_wave == w[WAVE_W-1:0]) begin
          rel_done_reg[w] <= 1'b0;
        end else if (batch_done && in_batch_reg[w] && store_rel_reg[w]) begin
          rel_done_reg[w] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start_en) begin
      tag_reg[start_wave]     <= start_tag;
      rel_sys_reg[start_wave] <= start_rel_sys;
      acq_reg[start_wave]     <= start_acq || (start_kind == KIND_ACQ_DATA);
      acq_sys_reg[start_wave] <= start_acq_sys;
    end
  end

  // ===========================================================================
  // Release batch
  // ===========================================================================

  reg [1:0] batch_state_reg;
  reg batch_sys_reg;
  reg [2:0] bar_sent_reg;
  reg [2:0] bar_acks_reg;
  wire drain_epoch = ~epoch_reg;
  // After a fatal error a lost answer may never come back to its counter,
  // so drains end at once and every release completes with an error.
  wire       drained = fatal || ((wr_count_reg[drain_epoch] == {WR_W{1'b0}}) &&
      (ld_count_reg[drain_epoch] == {LD_W{1'b0}}));
  wire bar_pkt = (batch_state_reg == B_SEND);

  assign batch_start = (batch_state_reg == B_IDLE) && (|rel_vec);
  assign batch_done = ((batch_state_reg == B_DRAIN) && drained && !batch_sys_reg) ||
      ((batch_state_reg == B_WAIT) && (bar_acks_reg == ALL_SLICES));

  always @(posedge clk) begin
    if (!rst_n) begin
      batch_state_reg <= B_IDLE;
      batch_sys_reg   <= 1'b0;
      in_batch_reg    <= {WAVES{1'b0}};
      bar_sent_reg    <= 3'd0;
      bar_acks_reg    <= 3'd0;
      bar_err_reg     <= 1'b0;
    end else begin
      if (barrier_ack) begin
        bar_acks_reg <= bar_acks_reg + 1'b1;
      end
      if (barrier_ack && barrier_err) begin
        bar_err_reg <= 1'b1;
      end
      case (batch_state_reg)
        B_IDLE: begin
          if (batch_start) begin
            batch_state_reg <= B_DRAIN;
            in_batch_reg    <= rel_vec;
            batch_sys_reg   <= |(rel_vec & rel_sys_reg);
          end
        end
        B_DRAIN: begin
          if (drained) begin
            if (batch_sys_reg) begin
              batch_state_reg <= B_SEND;
              bar_sent_reg    <= 3'd0;
              bar_acks_reg    <= 3'd0;
              bar_err_reg     <= 1'b0;
            end else begin
              batch_state_reg <= B_IDLE;
              in_batch_reg    <= {WAVES{1'b0}};
            end
          end
        end
        B_SEND: begin
          if (pkt_take && bar_pkt) begin
            bar_sent_reg <= bar_sent_reg + 1'b1;
            if (bar_sent_reg == ALL_SLICES - 1) begin
              batch_state_reg <= B_WAIT;
            end
          end
        end
        default: begin
          if (batch_done) begin
            batch_state_reg <= B_IDLE;
            in_batch_reg    <= {WAVES{1'b0}};
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // System acquire round
  // ===========================================================================

  reg [1:0] round_state_reg;
  reg [2:0] acq_sent_reg;
  reg [2:0] acq_acks_reg;

  assign round_start = (round_state_reg == R_IDLE) && (|sacq_vec);
  assign round_done  = (round_state_reg == R_WAIT) && (acq_acks_reg == ALL_SLICES);

  always @(posedge clk) begin
    if (!rst_n) begin
      round_state_reg <= R_IDLE;
      in_round_reg    <= {WAVES{1'b0}};
      acq_sent_reg    <= 3'd0;
      acq_acks_reg    <= 3'd0;
    end else begin
      if (acquire_ack) begin
        acq_acks_reg <= acq_acks_reg + 1'b1;
      end
      case (round_state_reg)
        R_IDLE: begin
          if (round_start) begin
            round_state_reg <= R_SEND;
            in_round_reg    <= sacq_vec;
            acq_sent_reg    <= 3'd0;
            acq_acks_reg    <= 3'd0;
          end
        end
        R_SEND: begin
          if (pkt_take && !bar_pkt) begin
            acq_sent_reg <= acq_sent_reg + 1'b1;
            if (acq_sent_reg == ALL_SLICES - 1) begin
              round_state_reg <= R_WAIT;
            end
          end
        end
        default: begin
          if (round_done) begin
            round_state_reg <= R_IDLE;
            in_round_reg    <= {WAVES{1'b0}};
          end
        end
      endcase
    end
  end

  // Barriers first
  assign pkt_valid   = bar_pkt || (round_state_reg == R_SEND);
  assign pkt_acquire = !bar_pkt;
  assign pkt_slice   = bar_pkt ? bar_sent_reg[`THB_SLICE_W-1:0] : acq_sent_reg[`THB_SLICE_W-1:0];

  // ===========================================================================
  // Responses
  // ===========================================================================

  // The acquire data cannot be fetched again (an atomic was performed), so
  // each granule carries SECDED, with the error bit of the answer as its
  // poison bit. A read starts only with room for its error record.
  localparam GRANULES = `THB_TB_GRANULES;
  localparam EVT_W = `THB_EVT_W;

  reg                    rsp_busy_reg;
  reg                    rsp_check_reg;
  wire [  `THB_TB_W-1:0] ram_code;
  wire [  `THB_TB_W-1:0] ram_rdata;
  wire [`THB_BEAT_W-1:0] ram_data;
  wire [   GRANULES-1:0] ram_poison;
  wire [   GRANULES-1:0] ram_single;
  wire [   GRANULES-1:0] ram_double;
  wire                   rsp_start = rsp_pick && !rsp_busy_reg && evt_room;
  wire                   rsp_has_data = has_data_reg[rsp_wave_reg];
  reg  [      EVT_W-1:0] evt_record;

  thb_prio_enc #(
      .N(WAVES)
  ) u_rsp_enc (
      .in   (rsp_vec),
      .index(rsp_pick_wave),
      .found(rsp_pick)
  );

  thb_l1_beat_enc u_acq_enc (
      .data  (acq_data),
      .poison({GRANULES{acq_data_err}}),
      .code  (ram_code)
  );

  thb_ram_1r1w #(
      .WIDTH (`THB_TB_W),
      .DEPTH (WAVES),
      .ADDR_W(WAVE_W)
  ) u_acq_ram (
      .clk    (clk),
      .wr_en  (acq_data_en),
      .wr_addr(acq_data_wave),
      .wr_data(ram_code),
      .rd_en  (rsp_start),
      .rd_addr(rsp_pick_wave),
      .rd_data(ram_rdata)
  );

  thb_l1_beat_dec u_acq_dec (
      .code      (ram_rdata),
      .data      (ram_data),
      .poison    (ram_poison),
      .err_single(ram_single),
      .err_double(ram_double)
  );

  assign rsp_valid = rsp_busy_reg;
  assign rsp_take  = rsp_valid && rsp_ready;
  assign rsp_tag   = tag_reg[rsp_wave_reg];
  assign rsp_data  = rsp_has_data ? ram_data : {`THB_BEAT_W{1'b0}};
  assign rsp_err   = (rsp_has_data && (|(ram_poison | ram_double))) || rel_err_reg[rsp_wave_reg];

  // Error record, once in the cycle after the read
  always @(*) begin
    evt_record = {EVT_W{1'b0}};
    evt_record[`THB_EVT_SEV] = |ram_double;
    evt_record[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = `THB_EVT_TRANSIT;
    evt_record[`THB_EVT_ADDR_LSB+:WAVE_W] = rsp_wave_reg;
    evt_record[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] = `THB_TRAM_SCOPE;
  end

  assign evt_valid = rsp_check_reg && rsp_has_data && (|(ram_single | ram_double));
  assign evt_data  = evt_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_busy_reg  <= 1'b0;
      rsp_check_reg <= 1'b0;
      rsp_wave_reg  <= {WAVE_W{1'b0}};
    end else begin
      rsp_check_reg <= rsp_start;
      if (!rsp_busy_reg) begin
        if (rsp_start) begin
          rsp_busy_reg <= 1'b1;
          rsp_wave_reg <= rsp_pick_wave;
        end
      end else if (rsp_take) begin
        rsp_busy_reg <= 1'b0;
      end
    end
  end

endmodule
