// =============================================================================
// thb_ras_err.v
// Error event merge, counters and record queue
// =============================================================================

`include "thb_defs.vh"

module thb_ras_err #(
    parameter SOURCES = `THB_NUM_SLICES + `THB_NUM_CLUSTERS + 1,
    parameter integer DEPTH = 32
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Events, slices first, then clusters, then the crossbar
    input  wire [           SOURCES-1:0] s_evt_valid,
    input  wire [SOURCES*`THB_EVT_W-1:0] s_evt_data,
    // Register side effects
    input  wire                          ce_clear,
    input  wire                          ue_clear,
    input  wire                          first_clear,
    input  wire                          queue_pop,
    // Register values
    output wire [   `THB_APB_DATA_W-1:0] ce_count,
    output wire [   `THB_APB_DATA_W-1:0] ue_count,
    output wire [       `THB_ADDR_W-1:0] first_addr,
    output wire [   `THB_APB_DATA_W-1:0] first_info,
    output wire [                   5:0] queue_count,
    output wire [                  15:0] queue_dropped,
    output wire [       `THB_ADDR_W-1:0] head_addr,
    output wire [   `THB_APB_DATA_W-1:0] head_info,
    // Interrupt causes, one cycle each
    output wire                          corrected_seen,
    output wire                          uncorrected_seen,
    output wire                          overflow_seen,
    output wire                          fatal_seen,
    // Registered events, shared with the group counters
    output wire [           SOURCES-1:0] m_evt_valid,
    output wire [SOURCES*`THB_EVT_W-1:0] m_evt_data
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam EVT_W = `THB_EVT_W;
  localparam ADDR_W = `THB_ADDR_W;
  localparam DATA_W = `THB_APB_DATA_W;
  localparam SRC_W = `THB_EVT_SRC_W;
  localparam SYN_W = `THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1;
  localparam UNIT_W = 4;
  localparam SLICES = `THB_NUM_SLICES;
  localparam CLUSTERS = `THB_NUM_CLUSTERS;
  localparam CLUSTER_UNIT_BASE = 8;

  // The depth is a power of two from 4 to 32, so the pointers wrap by
  // themselves and every count fits the six bits of ERRQ_STATUS
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = 6;
  localparam DROP_W = 16;
  localparam RANK_W = 4;
  localparam SUM_W = 4;

  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  // Stored record: syndrome, unit, source, severity, address
  localparam REC_ADDR_LSB = 0;
  localparam REC_SEV = ADDR_W;
  localparam REC_SRC_LSB = REC_SEV + 1;
  localparam REC_UNIT_LSB = REC_SRC_LSB + SRC_W;
  localparam REC_SYN_LSB = REC_UNIT_LSB + UNIT_W;
  localparam REC_W = REC_SYN_LSB + SYN_W;

  // Information word of FIRST_ERR_INFO and ERRQ_INFO
  localparam INFO_VALID = 31;
  localparam INFO_UNCORRECTED = 30;
  localparam INFO_SRC_LSB = 24;
  localparam INFO_UNIT_LSB = 16;
  localparam INFO_SYN_LSB = 0;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  reg     [       SOURCES-1:0] evt_valid_reg;
  reg     [ SOURCES*EVT_W-1:0] evt_data_reg;

  reg     [        DATA_W-1:0] ce_reg;
  reg     [        DATA_W-1:0] ue_reg;
  reg                          first_valid_reg;
  reg     [         REC_W-1:0] first_reg;
  reg     [         REC_W-1:0] queue_reg         [0:DEPTH-1];
  reg     [         PTR_W-1:0] head_reg;
  reg     [         PTR_W-1:0] tail_reg;
  reg     [       COUNT_W-1:0] count_reg;
  reg     [        DROP_W-1:0] dropped_reg;

  reg     [ SOURCES*REC_W-1:0] records;
  reg     [SOURCES*RANK_W-1:0] ranks;
  reg     [         SUM_W-1:0] total;
  reg     [         SUM_W-1:0] corrected_total;
  reg     [         SUM_W-1:0] uncorrected_total;
  reg                          fatal_found;
  reg     [       SOURCES-1:0] accept;
  reg     [         REC_W-1:0] first_pick;
  reg                          first_found;
  reg     [         DEPTH-1:0] slot_write;
  reg     [   DEPTH*REC_W-1:0] slot_data;
  reg     [ SOURCES*PTR_W-1:0] slot_of;
  /* verilator lint_off UNUSEDSIGNAL */
  // The slot is the sum modulo the depth
  reg     [       COUNT_W-1:0] slot_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  wire    [       COUNT_W-1:0] free_slots;
  wire    [       COUNT_W-1:0] accepted;
  wire    [       COUNT_W-1:0] dropped_now;
  wire                         pop_taken;
  wire                         pop_empty;
  wire    [          DATA_W:0] ce_sum;
  wire    [          DATA_W:0] ue_sum;
  wire    [          DROP_W:0] dropped_sum;
  wire    [         REC_W-1:0] head_record;

  integer                      source;
  integer                      lower;
  integer                      slot;

  // ===========================================================================
  // Capture
  // ===========================================================================

  // Every source is registered here first, because the events come from units
  // spread over the whole die.
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= {SOURCES{1'b0}};
    end else begin
      evt_valid_reg <= s_evt_valid;
    end
  end

  always @(posedge clk) begin
    evt_data_reg <= s_evt_data;
  end

  // ===========================================================================
  // Records and ranks
  // ===========================================================================

  localparam [UNIT_W-1:0] CLUSTER_UNIT_OFFSET = CLUSTER_UNIT_BASE - SLICES;

  function automatic [UNIT_W-1:0] unit_of;
    input [UNIT_W-1:0] index;
    begin
      if (index < SLICES) begin
        unit_of = index;
      end else if (index < SLICES + CLUSTERS) begin
        unit_of = index + CLUSTER_UNIT_OFFSET;
      end else begin
        unit_of = `THB_EVT_UNIT_XBAR;
      end
    end
  endfunction

  always @(*) begin
    records = {SOURCES * REC_W{1'b0}};
    ranks = {SOURCES * RANK_W{1'b0}};
    total = {SUM_W{1'b0}};
    corrected_total = {SUM_W{1'b0}};
    uncorrected_total = {SUM_W{1'b0}};
    fatal_found = 1'b0;
    first_pick = {REC_W{1'b0}};
    first_found = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      records[source*REC_W+REC_ADDR_LSB+:ADDR_W] =
          evt_data_reg[source*EVT_W+`THB_EVT_ADDR_LSB+:ADDR_W];
      records[source*REC_W+REC_SEV] = evt_data_reg[source*EVT_W+`THB_EVT_SEV];
      records[source*REC_W+REC_SRC_LSB+:SRC_W] = evt_data_reg[source*EVT_W+`THB_EVT_SRC_LSB+:SRC_W];
      records[source*REC_W+REC_UNIT_LSB+:UNIT_W] = unit_of(source[UNIT_W-1:0]);
      records[source*REC_W+REC_SYN_LSB+:SYN_W] = evt_data_reg[source*EVT_W+`THB_EVT_SYN_LSB+:SYN_W];

      // Events ahead of this one in the same cycle
      for (lower = 0; lower < source; lower = lower + 1) begin
        ranks[source*RANK_W+:RANK_W] = ranks[source*RANK_W+:RANK_W] + {{RANK_W - 1{1'b0}}, evt_valid_reg[lower]};
      end

      if (evt_valid_reg[source]) begin
        total = total + 1'b1;
        if (evt_data_reg[source*EVT_W+`THB_EVT_SRC_LSB+:SRC_W] == `THB_EVT_FATAL) begin
          fatal_found = 1'b1;
        end
        if (evt_data_reg[source*EVT_W+`THB_EVT_SEV] == `THB_EVT_SEV_UNCORRECTED) begin
          uncorrected_total = uncorrected_total + 1'b1;
        end else begin
          corrected_total = corrected_total + 1'b1;
        end
        if (!first_found) begin
          first_found = 1'b1;
          first_pick  = records[source*REC_W+:REC_W];
        end
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A clear in the same cycle as new events leaves the new events counted
  assign ce_sum = {1'b0, ce_clear ? {DATA_W{1'b0}} : ce_reg} + {{DATA_W - SUM_W + 1{1'b0}}, corrected_total};
  assign ue_sum = {1'b0, ue_clear ? {DATA_W{1'b0}} : ue_reg} + {{DATA_W - SUM_W + 1{1'b0}}, uncorrected_total};

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_reg <= {DATA_W{1'b0}};
      ue_reg <= {DATA_W{1'b0}};
    end else begin
      ce_reg <= ce_sum[DATA_W] ? {DATA_W{1'b1}} : ce_sum[DATA_W-1:0];
      ue_reg <= ue_sum[DATA_W] ? {DATA_W{1'b1}} : ue_sum[DATA_W-1:0];
    end
  end

  // ===========================================================================
  // First error
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      first_reg       <= {REC_W{1'b0}};
    end else if (!first_valid_reg || first_clear) begin
      first_valid_reg <= first_found;
      first_reg       <= first_pick;
    end
  end

  // ===========================================================================
  // Record queue
  // ===========================================================================

  // Space is taken as it stands at the start of the cycle, so an entry freed by
  // a pop is offered to events of the next cycle.
  assign free_slots = FULL_COUNT - count_reg;
  assign accepted = ({2'b00, total} > free_slots) ? free_slots : {2'b00, total};
  assign dropped_now = {2'b00, total} - accepted;
  assign pop_taken = queue_pop && (count_reg != {COUNT_W{1'b0}});
  assign pop_empty = queue_pop && (count_reg == {COUNT_W{1'b0}});

  always @(*) begin
    accept = {SOURCES{1'b0}};
    slot_write = {DEPTH{1'b0}};
    slot_data = {DEPTH * REC_W{1'b0}};
    slot_of = {SOURCES * PTR_W{1'b0}};
    slot_sum = {COUNT_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      slot_sum = {{COUNT_W - PTR_W{1'b0}}, tail_reg} + {{COUNT_W - RANK_W{1'b0}}, ranks[source*RANK_W+:RANK_W]};
      slot_of[source*PTR_W+:PTR_W] = slot_sum[PTR_W-1:0];
      accept[source] = evt_valid_reg[source] &&
          ({{COUNT_W - RANK_W{1'b0}}, ranks[source*RANK_W+:RANK_W]} < free_slots);
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (accept[source] && (slot_of[source*PTR_W+:PTR_W] == slot[PTR_W-1:0])) begin
          slot_write[slot] = 1'b1;
          slot_data[slot*REC_W+:REC_W] = slot_data[slot*REC_W+:REC_W] | records[source*REC_W+:REC_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      head_reg  <= head_reg + {{PTR_W - 1{1'b0}}, pop_taken};
      tail_reg  <= tail_reg + accepted[PTR_W-1:0];
      count_reg <= count_reg + accepted - {{COUNT_W - 1{1'b0}}, pop_taken};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (slot_write[slot]) begin
        queue_reg[slot] <= slot_data[slot*REC_W+:REC_W];
      end
    end
  end

  // Records lost to a full queue
  assign dropped_sum = {1'b0, pop_empty ? {DROP_W{1'b0}} : dropped_reg} + {{DROP_W - COUNT_W + 1{1'b0}}, dropped_now};

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_reg <= {DROP_W{1'b0}};
    end else begin
      dropped_reg <= dropped_sum[DROP_W] ? {DROP_W{1'b1}} : dropped_sum[DROP_W-1:0];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  function automatic [DATA_W-1:0] info_of;
    input valid;
    input [REC_W-1:0] record;
    begin
      info_of = {DATA_W{1'b0}};
      if (valid) begin
        info_of[INFO_VALID] = 1'b1;
        info_of[INFO_UNCORRECTED] = record[REC_SEV];
        info_of[INFO_SRC_LSB+:SRC_W] = record[REC_SRC_LSB+:SRC_W];
        info_of[INFO_UNIT_LSB+:UNIT_W] = record[REC_UNIT_LSB+:UNIT_W];
        info_of[INFO_SYN_LSB+:SYN_W] = record[REC_SYN_LSB+:SYN_W];
      end
    end
  endfunction

  assign head_record = queue_reg[head_reg];

  assign ce_count = ce_reg;
  assign ue_count = ue_reg;
  assign first_addr = first_valid_reg ? first_reg[REC_ADDR_LSB+:ADDR_W] : {ADDR_W{1'b0}};
  assign first_info = info_of(first_valid_reg, first_reg);
  assign queue_count = count_reg;
  assign queue_dropped = dropped_reg;
  assign head_addr = (count_reg != {COUNT_W{1'b0}}) ? head_record[REC_ADDR_LSB+:ADDR_W] : {ADDR_W{1'b0}};
  assign head_info = info_of(count_reg != {COUNT_W{1'b0}}, head_record);

  assign corrected_seen = (corrected_total != {SUM_W{1'b0}});
  assign uncorrected_seen = (uncorrected_total != {SUM_W{1'b0}});
  assign overflow_seen = (dropped_now != {COUNT_W{1'b0}});
  assign fatal_seen = fatal_found;

  assign m_evt_valid = evt_valid_reg;
  assign m_evt_data = evt_data_reg;

endmodule
