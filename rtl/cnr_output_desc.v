`include "cnr_defs.vh"

module cnr_output_desc (
    input wire clk,
    input wire rst_n,

    // release from burst control
    input  wire                           rel_valid,
    output wire                           rel_ready,
    input  wire [         `CNR_OUT_W-1:0] rel_outcome,
    input  wire [         `CNR_RSN_W-1:0] rel_reason,
    input  wire [         `CNR_TAG_W-1:0] rel_tag,
    input  wire [                    7:0] rel_carrier,
    input  wire [       `CNR_FRAME_W-1:0] rel_start,
    input  wire [    `CNR_FRAME_LO_W-1:0] rel_start_lo,
    input  wire [       `CNR_PHASE_W-1:0] rel_freq,
    input  wire [        `CNR_GAIN_W-1:0] rel_gain,
    input  wire [      `CNR_METRIC_W-1:0] rel_peak,
    input  wire [      `CNR_METRIC_W-1:0] rel_runner,
    input  wire [      `CNR_METRIC_W-1:0] rel_thresh,
    input  wire                           rel_tlock,
    input  wire                           rel_clock,
    input  wire                           rel_frozen,
    input  wire [        `CNR_SLIP_W-1:0] rel_slips,
    input  wire [       `CNR_PHASE_W-1:0] rel_fine_freq,
    input  wire [    `CNR_FRAME_LO_W-1:0] rel_arrival_lo,
    input  wire [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac,
    input  wire [       `CNR_COUNT_W-1:0] rel_count,
    input  wire                           rel_overflow,
    input  wire [       `CNR_COUNT_W-1:0] rel_erasures,
    input  wire                           rel_gap,
    input  wire                           rel_trunc,

    // descriptors
    output wire                   m_axis_desc_tvalid,
    input  wire                   m_axis_desc_tready,
    output wire [`CNR_DESC_W-1:0] m_axis_desc_tdata,

    // statistics
    output wire stat_found,
    output wire stat_missed,
    output wire stat_aborted,
    output wire stat_overflow
);

  localparam integer DEPTH = 4;
  localparam integer HALF_W = `CNR_FRAME_W / 2;

  // stage 1: fields, arrival distance and total frequency
  reg                            s1_valid_reg;
  reg  [        `CNR_DESC_W-1:0] s1_desc_reg;
  reg  [       `CNR_FRAME_W-1:0] s1_start_reg;
  reg  [    `CNR_FRAME_LO_W-1:0] s1_distance_reg;
  reg  [`CNR_ARRIVAL_FRAC_W-1:0] s1_frac_reg;
  reg                            s1_found_reg;

  // stage 2: low half of the arrival sum
  reg                            s2_valid_reg;
  reg  [        `CNR_DESC_W-1:0] s2_desc_reg;
  reg  [             HALF_W-1:0] s2_start_hi_reg;
  reg  [               HALF_W:0] s2_low_reg;
  reg  [`CNR_ARRIVAL_FRAC_W-1:0] s2_frac_reg;
  reg                            s2_found_reg;

  reg  [        `CNR_DESC_W-1:0] fields;
  reg  [        `CNR_DESC_W-1:0] desc_word;
  wire                           distance_sign;
  wire [             HALF_W-1:0] arrival_hi;
  wire                           rel_take;
  wire                           fifo_in_ready;
  wire                           fifo_valid;
  wire [                    2:0] fifo_count;
  wire                           desc_take;

  reg                            stat_found_reg;
  reg                            stat_missed_reg;
  reg                            stat_aborted_reg;
  reg                            stat_overflow_reg;

  // ready only while empty, so that no descriptor waits here behind the one at the port
  assign rel_ready = rst_n && fifo_in_ready &&
      ({1'b0, fifo_count} + {3'd0, s1_valid_reg} + {3'd0, s2_valid_reg} == 4'd0);
  assign rel_take = rel_valid && rel_ready;

  // every field but the arrival time
  always @(*) begin
    fields = {`CNR_DESC_W{1'b0}};
    fields[`CNR_DESC_OUTCOME] = rel_outcome;
    fields[`CNR_DESC_REASON] = rel_reason;
    fields[`CNR_DESC_CARRIER] = rel_carrier;
    fields[`CNR_DESC_TAG] = rel_tag;
    fields[`CNR_DESC_FREQ] = rel_freq + rel_fine_freq;
    fields[`CNR_DESC_GAIN] = rel_gain;
    fields[`CNR_DESC_PEAK] = rel_peak;
    fields[`CNR_DESC_RUNNER] = rel_runner;
    fields[`CNR_DESC_THRESH] = rel_thresh;
    fields[`CNR_DESC_TLOCK] = rel_tlock;
    fields[`CNR_DESC_CLOCK] = rel_clock;
    fields[`CNR_DESC_FROZEN] = rel_frozen;
    fields[`CNR_DESC_GAP] = rel_gap;
    fields[`CNR_DESC_OVERFLOW] = rel_overflow;
    fields[`CNR_DESC_TRUNC] = rel_trunc;
    fields[`CNR_DESC_SLIPS] = rel_slips;
    fields[`CNR_DESC_COUNT] = rel_count;
    fields[`CNR_DESC_ERASURES] = rel_erasures;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= rel_take;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  // a pulse centre before the window's first frame gives a negative distance, whose sign
  // extension into the high half is taken there as one less
  assign distance_sign = s1_distance_reg[`CNR_FRAME_LO_W-1];

  always @(posedge clk) begin
    if (rel_take) begin
      s1_desc_reg <= fields;
      s1_start_reg <= rel_start;
      s1_distance_reg <= rel_arrival_lo - rel_start_lo;
      s1_frac_reg <= rel_arrival_frac;
      s1_found_reg <= (rel_outcome == `CNR_OUT_FOUND);
    end
    if (s1_valid_reg) begin
      s2_desc_reg <= s1_desc_reg;
      s2_start_hi_reg <= s1_start_reg[`CNR_FRAME_W-1:HALF_W] -
          {{(HALF_W - 1) {1'b0}}, distance_sign};
      s2_low_reg <= {1'b0, s1_start_reg[HALF_W-1:0]} +
          {1'b0, {(HALF_W - `CNR_FRAME_LO_W) {distance_sign}}, s1_distance_reg};
      s2_frac_reg <= s1_frac_reg;
      s2_found_reg <= s1_found_reg;
    end
  end

  // arrival = start * 128 + signed distance * 128 + fraction, zero unless found
  assign arrival_hi = s2_start_hi_reg + {{(HALF_W - 1) {1'b0}}, s2_low_reg[HALF_W]};

  always @(*) begin
    desc_word = s2_desc_reg;
    if (s2_found_reg) begin
      desc_word[`CNR_DESC_ARRIVAL] = {arrival_hi, s2_low_reg[HALF_W-1:0], s2_frac_reg};
    end
  end

  cnr_fifo #(
      .WIDTH(`CNR_DESC_W),
      .DEPTH(DEPTH)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s2_valid_reg),
      .s_ready(fifo_in_ready),
      .s_data (desc_word),
      .m_valid(fifo_valid),
      .m_ready(m_axis_desc_tready),
      .m_data (m_axis_desc_tdata),
      .count  (fifo_count)
  );

  assign m_axis_desc_tvalid = rst_n && fifo_valid;
  assign desc_take = m_axis_desc_tvalid && m_axis_desc_tready;

  // counted as each descriptor leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      stat_found_reg <= 1'b0;
      stat_missed_reg <= 1'b0;
      stat_aborted_reg <= 1'b0;
      stat_overflow_reg <= 1'b0;
    end else begin
      stat_found_reg <= desc_take && m_axis_desc_tdata[`CNR_DESC_OUTCOME] == `CNR_OUT_FOUND;
      stat_missed_reg <= desc_take && m_axis_desc_tdata[`CNR_DESC_OUTCOME] == `CNR_OUT_MISSED;
      stat_aborted_reg <= desc_take && m_axis_desc_tdata[`CNR_DESC_OUTCOME] == `CNR_OUT_ABORTED;
      stat_overflow_reg <= desc_take && m_axis_desc_tdata[`CNR_DESC_OVERFLOW];
    end
  end

  assign stat_found = stat_found_reg;
  assign stat_missed = stat_missed_reg;
  assign stat_aborted = stat_aborted_reg;
  assign stat_overflow = stat_overflow_reg;

endmodule
