// =============================================================================
// thb_l2_slice_maint_report.v
// Scrubber result check, report and event
// =============================================================================

`include "thb_defs.vh"
`include "l2/thb_l2_fields.vh"

module thb_l2_slice_maint_report #(
    parameter SLICE_ID = 0
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                       1:0] head_kind,
    input  wire                              head_report,
    input  wire                              head_scrub,
    input  wire [         `THB_L2_WAY_W-1:0] head_way,
    input  wire                              report_take,
    input  wire [                       3:0] result_double,
    input  wire                              result_valid,
    input  wire [`THB_L2_WAYS*`THB_TE_W-1:0] s_rsp_entries,
    input  wire [         `THB_L2_SET_W-1:0] s_rsp_set,
    input  wire [                       1:0] s_rsp_status,
    input  wire                              s_rsp_valid,
    input  wire [         `THB_L2_TAG_W-1:0] scrub_tag_reg,
    output wire [            `THB_EVT_W-1:0] m_evt_data,
    output wire                              m_evt_valid,
    output reg  [                       2:0] report_reg,
    output wire                              result_ready
);

  localparam ADDR_W = `THB_ADDR_W;
  localparam WAY_W = `THB_L2_WAY_W;
  localparam TAG_W = `THB_L2_TAG_W;
  localparam TE_W = `THB_TE_W;
  localparam REPORT_W = 3;
  localparam [1:0] KIND_PROBE = 2'd0;
  localparam [1:0] KIND_LINE = 2'd1;
  localparam [1:0] KIND_POISON = 2'd3;
  localparam [1:0] STATUS_BUSY = 2'd2;
  localparam [REPORT_W-1:0] R_IDLE = 3'd0;
  localparam [REPORT_W-1:0] R_PROBE = 3'd1;
  localparam [REPORT_W-1:0] R_PROBE_WAIT = 3'd2;
  localparam [REPORT_W-1:0] R_DROP = 3'd3;
  localparam [REPORT_W-1:0] R_DROP_WAIT = 3'd4;
  localparam [REPORT_W-1:0] R_DONE = 3'd5;
  localparam [REPORT_W-1:0] R_POISON = 3'd6;
  localparam [REPORT_W-1:0] R_POISON_WAIT = 3'd7;

  `include "thb_slice_hash.vh"

  // ===========================================================================
  // Scrubber reports
  // ===========================================================================

  // A scrubber result is checked against a new probe of its set. A way that
  // no longer holds the queried tag, or is pending, was replaced after the
  // query and is not reported. A double-bit word in a clean line drops the
  // line with a flush operation, which writes back anything a client wrote
  // since the probe. In a dirty line the array keeps the word uncorrectable,
  // so reads fail and the write-back carries WPOISON, and a poison operation
  // marks the dirty sectors that hold such a word in the tag.
  wire [WAY_W-1:0] report_partner;
  wire [ TE_W-1:0] report_entry;
  wire [ TE_W-1:0] partner_entry;
  wire             report_rsp;
  wire             drop_rsp;
  wire             poison_rsp;
  wire             report_found;
  wire             report_dirty;
  wire             report_double;

  assign report_rsp = s_rsp_valid && head_scrub && head_report && (head_kind == KIND_PROBE);
  assign drop_rsp = s_rsp_valid && head_scrub && head_report && (head_kind == KIND_LINE);
  assign poison_rsp = s_rsp_valid && head_scrub && head_report && (head_kind == KIND_POISON);
  assign report_partner = {head_way[WAY_W-1:1], !head_way[0]};
  assign report_entry = s_rsp_entries[head_way*TE_W+:TE_W];
  assign partner_entry = s_rsp_entries[report_partner*TE_W+:TE_W];
  assign report_found = (report_entry[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] == scrub_tag_reg) &&
      (report_entry[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] != 4'd0) &&
      !report_entry[`THB_TE_PENDING];
  assign report_dirty = (report_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] != 4'd0) ||
      (report_entry[`THB_TE_MANAGED] &&
       (partner_entry[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] != 4'd0));
  assign report_double = (result_double != 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      report_reg <= R_IDLE;
    end else begin
      case (report_reg)
        R_IDLE: begin
          if (result_valid) begin
            report_reg <= R_PROBE;
          end
        end
        R_PROBE: begin
          if (report_take) begin
            report_reg <= R_PROBE_WAIT;
          end
        end
        R_PROBE_WAIT: begin
          if (report_rsp) begin
            report_reg <= !(report_found && report_double) ? R_DONE :
                (report_dirty ? R_POISON : R_DROP);
          end
        end
        R_DROP: begin
          if (report_take) begin
            report_reg <= R_DROP_WAIT;
          end
        end
        R_DROP_WAIT: begin
          if (drop_rsp) begin
            report_reg <= (s_rsp_status == STATUS_BUSY) ? R_DROP : R_DONE;
          end
        end
        R_POISON: begin
          if (report_take) begin
            report_reg <= R_POISON_WAIT;
          end
        end
        R_POISON_WAIT: begin
          if (poison_rsp) begin
            report_reg <= (s_rsp_status == STATUS_BUSY) ? R_POISON : R_DONE;
          end
        end
        default: begin
          report_reg <= R_IDLE;
        end
      endcase
    end
  end

  assign result_ready = (report_reg == R_DONE);

  // ===========================================================================
  // Scrubber events
  // ===========================================================================

  reg [`THB_EVT_W-1:0] evt_data_reg;
  reg [    ADDR_W-1:0] report_addr;
  reg                  evt_valid_reg;

  // Line address from the tag, as the decide stage forms it
  always @(*) begin
    report_addr = {scrub_tag_reg[TAG_W-1:1], s_rsp_set, 2'b00, scrub_tag_reg[0], 7'd0};
    report_addr[9:8] = thb_slice_of(report_addr) ^ SLICE_ID[1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= report_rsp && report_found;
    end
  end

  always @(posedge clk) begin
    if (report_rsp) begin
      evt_data_reg <= {
        {(`THB_EVT_SYN_MSB - `THB_EVT_SYN_LSB + 1) {1'b0}},
        report_addr,
        `THB_EVT_SCRUB,
        (report_double && report_dirty) ? `THB_EVT_SEV_UNCORRECTED : `THB_EVT_SEV_CORRECTED
      };
    end
  end

  assign m_evt_valid = evt_valid_reg;
  assign m_evt_data  = evt_data_reg;


  wire unused_ok;
  assign unused_ok = &{1'b0, report_entry, partner_entry};

endmodule
