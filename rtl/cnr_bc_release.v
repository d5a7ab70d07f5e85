`include "cnr_defs.vh"

module cnr_bc_release #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CIDX_W = 5,
    parameter integer QBITS = 4
) (
    input wire clk,
    input wire rst_n,

    // report heads, one field group per carrier
    input wire [           NUM_CARRIERS-1:0] head_ready,
    input wire [NUM_CARRIERS*`CNR_OUT_W-1:0] head_outcome_flat,
    input wire [NUM_CARRIERS*`CNR_RSN_W-1:0] head_reason_flat,
    input wire [           NUM_CARRIERS-1:0] head_reason_ram,
    input wire [           NUM_CARRIERS-1:0] head_status_outcome,
    input wire [           NUM_CARRIERS-1:0] head_status_ok,
    input wire [           NUM_CARRIERS-1:0] head_acq_ok,
    input wire [           NUM_CARRIERS-1:0] head_gap,
    input wire [     NUM_CARRIERS*QBITS-1:0] report_qidx_flat,

    // carrier index out of range
    input  wire                    rng_valid,
    output wire                    rng_ready,
    input  wire [             7:0] rng_carrier,
    input  wire [`CNR_FRAME_W-1:0] rng_start,
    input  wire [  `CNR_TAG_W-1:0] rng_tag,

    // grant
    output wire              grant_valid,
    output wire [CIDX_W-1:0] grant_carrier,

    // descriptor words, written at the verdict, the acquisition result and the status report
    input wire                           vrd_valid,
    input wire [       CIDX_W+QBITS-1:0] vrd_addr,
    input wire [         `CNR_TAG_W-1:0] vrd_tag,
    input wire [       `CNR_FRAME_W-1:0] vrd_start_cmd,
    input wire [    `CNR_FRAME_LO_W-1:0] vrd_start_lo,
    input wire [         `CNR_RSN_W-1:0] vrd_reason,
    input wire                           res_hit,
    input wire [       CIDX_W+QBITS-1:0] res_addr,
    input wire [       `CNR_PHASE_W-1:0] res_freq,
    input wire [        `CNR_GAIN_W-1:0] res_gain,
    input wire [      `CNR_METRIC_W-1:0] res_peak,
    input wire [      `CNR_METRIC_W-1:0] res_runner,
    input wire [      `CNR_METRIC_W-1:0] res_thresh,
    input wire                           ret_status_hit,
    input wire [       CIDX_W+QBITS-1:0] ret_addr,
    input wire [         `CNR_OUT_W-1:0] ret_outcome,
    input wire [         `CNR_RSN_W-1:0] ret_reason,
    input wire                           ret_tlock,
    input wire                           ret_clock,
    input wire                           ret_frozen,
    input wire [        `CNR_SLIP_W-1:0] ret_slips,
    input wire [       `CNR_PHASE_W-1:0] ret_fine_freq,
    input wire [    `CNR_FRAME_LO_W-1:0] ret_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac,
    input wire [       `CNR_COUNT_W-1:0] ret_count,
    input wire                           ret_overflow,
    input wire [       `CNR_COUNT_W-1:0] ret_erasures,
    input wire                           ret_gap,
    input wire                           ret_trunc,

    // descriptor release
    output wire                           rel_valid,
    input  wire                           rel_ready,
    output wire [         `CNR_OUT_W-1:0] rel_outcome,
    output wire [         `CNR_RSN_W-1:0] rel_reason,
    output wire [         `CNR_TAG_W-1:0] rel_tag,
    output wire [                    7:0] rel_carrier,
    output wire [       `CNR_FRAME_W-1:0] rel_start,
    output wire [    `CNR_FRAME_LO_W-1:0] rel_start_lo,
    output wire [       `CNR_PHASE_W-1:0] rel_freq,
    output wire [        `CNR_GAIN_W-1:0] rel_gain,
    output wire [      `CNR_METRIC_W-1:0] rel_peak,
    output wire [      `CNR_METRIC_W-1:0] rel_runner,
    output wire [      `CNR_METRIC_W-1:0] rel_thresh,
    output wire                           rel_tlock,
    output wire                           rel_clock,
    output wire                           rel_frozen,
    output wire [        `CNR_SLIP_W-1:0] rel_slips,
    output wire [       `CNR_PHASE_W-1:0] rel_fine_freq,
    output wire [    `CNR_FRAME_LO_W-1:0] rel_arrival_lo,
    output wire [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac,
    output wire [       `CNR_COUNT_W-1:0] rel_count,
    output wire                           rel_overflow,
    output wire [       `CNR_COUNT_W-1:0] rel_erasures,
    output wire                           rel_gap,
    output wire                           rel_trunc
);

  localparam integer ADDR_W = CIDX_W + QBITS;
  localparam integer ENTRIES = NUM_CARRIERS << QBITS;
  localparam integer REQUESTS = NUM_CARRIERS + 1;
  localparam integer REQ_W = $clog2(REQUESTS);
  localparam [REQ_W-1:0] RANGE_INDEX = NUM_CARRIERS[REQ_W-1:0];

  // round robin over the carriers and the out-of-range queue
  wire [REQUESTS-1:0] request = {rng_valid, head_ready};
  reg [REQ_W-1:0] next_reg;
  reg [REQUESTS-1:0] upper_mask;
  reg [REQ_W-1:0] pick_upper;
  reg [REQ_W-1:0] pick_any;
  reg found_upper;
  integer i;

  always @(*) begin
    for (i = 0; i < REQUESTS; i = i + 1) begin
      upper_mask[i] = (i[REQ_W-1:0] >= next_reg);
    end
  end

  wire [REQUESTS-1:0] request_upper = request & upper_mask;

  always @(*) begin
    found_upper = 1'b0;
    pick_upper  = {REQ_W{1'b0}};
    pick_any    = {REQ_W{1'b0}};
    for (i = REQUESTS - 1; i >= 0; i = i - 1) begin
      if (request_upper[i]) begin
        found_upper = 1'b1;
        pick_upper  = i[REQ_W-1:0];
      end
      if (request[i]) begin
        pick_any = i[REQ_W-1:0];
      end
    end
  end

  reg out_valid_reg;
  // a descriptor is read out only once descriptor assembly is empty, so every descriptor that
  // is not yet offered at the port still sits in its queue entry for a flush to reach
  wire can_issue = !out_valid_reg && rel_ready;
  wire [REQ_W-1:0] pick = found_upper ? pick_upper : pick_any;
  wire issue = can_issue && (|request);
  wire pick_range = (pick == RANGE_INDEX);
  wire [CIDX_W-1:0] pick_carrier = pick[CIDX_W-1:0];

  assign grant_valid = issue && !pick_range;
  assign grant_carrier = pick_carrier;
  assign rng_ready = issue && pick_range;
  wire [ADDR_W-1:0] rd_addr = {pick_carrier, report_qidx_flat[pick_carrier*QBITS+:QBITS]};

  // entry words, one cycle after the grant
  wire [`CNR_TAG_W-1:0] rpt_tag;
  wire [`CNR_FRAME_W-1:0] rpt_start;
  wire [`CNR_FRAME_LO_W-1:0] rpt_start_lo;
  wire [`CNR_RSN_W-1:0] rpt_reason;
  wire [`CNR_PHASE_W-1:0] acq_freq;
  wire [`CNR_GAIN_W-1:0] acq_gain;
  wire [`CNR_METRIC_W-1:0] acq_peak;
  wire [`CNR_METRIC_W-1:0] acq_runner;
  wire [`CNR_METRIC_W-1:0] acq_thresh;
  wire [`CNR_OUT_W-1:0] st_outcome;
  wire [`CNR_RSN_W-1:0] st_reason;
  wire st_tlock;
  wire st_clock;
  wire st_frozen;
  wire [`CNR_SLIP_W-1:0] st_slips;
  wire [`CNR_PHASE_W-1:0] st_fine_freq;
  wire [`CNR_FRAME_LO_W-1:0] st_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] st_arrival_frac;
  wire [`CNR_COUNT_W-1:0] st_count;
  wire st_overflow;
  wire [`CNR_COUNT_W-1:0] st_erasures;
  wire st_gap;
  wire st_trunc;

  cnr_ram_1r1w #(
      .WIDTH (`CNR_TAG_W + `CNR_FRAME_W + `CNR_FRAME_LO_W + `CNR_RSN_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_command_ram (
      .clk    (clk),
      .rd_en  (grant_valid),
      .rd_addr(rd_addr),
      .rd_data({rpt_tag, rpt_start, rpt_start_lo, rpt_reason}),
      .wr_en  (vrd_valid),
      .wr_addr(vrd_addr),
      .wr_data({vrd_tag, vrd_start_cmd, vrd_start_lo, vrd_reason})
  );

  cnr_ram_1r1w #(
      .WIDTH (`CNR_PHASE_W + `CNR_GAIN_W + 3 * `CNR_METRIC_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_result_ram (
      .clk    (clk),
      .rd_en  (grant_valid),
      .rd_addr(rd_addr),
      .rd_data({acq_freq, acq_gain, acq_peak, acq_runner, acq_thresh}),
      .wr_en  (res_hit),
      .wr_addr(res_addr),
      .wr_data({res_freq, res_gain, res_peak, res_runner, res_thresh})
  );

  cnr_ram_1r1w #(
      .WIDTH (`CNR_OUT_W + `CNR_RSN_W + 3 + `CNR_SLIP_W + `CNR_PHASE_W + `CNR_FRAME_LO_W +
              `CNR_ARRIVAL_FRAC_W + 2 * `CNR_COUNT_W + 3),
      .DEPTH(ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_status_ram (
      .clk(clk),
      .rd_en(grant_valid),
      .rd_addr(rd_addr),
      .rd_data({
        st_outcome,
        st_reason,
        st_tlock,
        st_clock,
        st_frozen,
        st_slips,
        st_fine_freq,
        st_arrival_lo,
        st_arrival_frac,
        st_count,
        st_overflow,
        st_erasures,
        st_gap,
        st_trunc
      }),
      .wr_en(ret_status_hit),
      .wr_addr(ret_addr),
      .wr_data({
        ret_outcome,
        ret_reason,
        ret_tlock,
        ret_clock,
        ret_frozen,
        ret_slips,
        ret_fine_freq,
        ret_arrival_lo,
        ret_arrival_frac,
        ret_count,
        ret_overflow,
        ret_erasures,
        ret_gap,
        ret_trunc
      })
  );

  // descriptor held until accepted
  reg out_range_reg;
  reg [CIDX_W-1:0] out_carrier_reg;
  reg [`CNR_OUT_W-1:0] out_outcome_reg;
  reg [`CNR_RSN_W-1:0] out_reason_reg;
  reg out_reason_ram_reg;
  reg out_status_outcome_reg;
  reg out_status_ok_reg;
  reg out_acq_ok_reg;
  reg out_gap_reg;
  reg [7:0] out_rng_carrier_reg;
  reg [`CNR_FRAME_W-1:0] out_rng_start_reg;
  reg [`CNR_TAG_W-1:0] out_rng_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      next_reg <= {REQ_W{1'b0}};
    end else begin
      if (issue) begin
        out_valid_reg <= 1'b1;
        next_reg <= (pick == RANGE_INDEX) ? {REQ_W{1'b0}} : pick + 1'b1;
      end else if (rel_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      out_range_reg <= pick_range;
      out_carrier_reg <= pick_carrier;
      out_outcome_reg <= head_outcome_flat[pick_carrier*`CNR_OUT_W+:`CNR_OUT_W];
      out_reason_reg <= head_reason_flat[pick_carrier*`CNR_RSN_W+:`CNR_RSN_W];
      out_reason_ram_reg <= head_reason_ram[pick_carrier];
      out_status_outcome_reg <= head_status_outcome[pick_carrier];
      out_status_ok_reg <= head_status_ok[pick_carrier];
      out_acq_ok_reg <= head_acq_ok[pick_carrier];
      out_gap_reg <= head_gap[pick_carrier];
      out_rng_carrier_reg <= rng_carrier;
      out_rng_start_reg <= rng_start;
      out_rng_tag_reg <= rng_tag;
    end
  end

  // fields
  wire entry = !out_range_reg;
  wire acq_ok = entry && out_acq_ok_reg;
  wire status_ok = entry && out_status_ok_reg;
  reg [`CNR_OUT_W-1:0] outcome;
  reg [`CNR_RSN_W-1:0] reason;

  always @(*) begin
    if (out_range_reg) begin
      outcome = `CNR_OUT_ABORTED;
      reason  = `CNR_RSN_CARRIER_RANGE;
    end else if (out_status_outcome_reg) begin
      outcome = st_outcome;
      reason  = st_reason;
    end else if (out_reason_ram_reg) begin
      outcome = `CNR_OUT_ABORTED;
      reason  = rpt_reason;
    end else begin
      outcome = out_outcome_reg;
      reason  = out_reason_reg;
    end
  end

  assign rel_valid = out_valid_reg;
  assign rel_outcome = outcome;
  assign rel_reason = reason;
  assign rel_tag = entry ? rpt_tag : out_rng_tag_reg;
  assign rel_carrier = entry ? {{(8 - CIDX_W) {1'b0}}, out_carrier_reg} : out_rng_carrier_reg;
  assign rel_start = entry ? rpt_start : out_rng_start_reg;
  assign rel_start_lo = entry ? rpt_start_lo : {`CNR_FRAME_LO_W{1'b0}};
  assign rel_freq = acq_ok ? acq_freq : {`CNR_PHASE_W{1'b0}};
  assign rel_gain = acq_ok ? acq_gain : {`CNR_GAIN_W{1'b0}};
  assign rel_peak = acq_ok ? acq_peak : {`CNR_METRIC_W{1'b0}};
  assign rel_runner = acq_ok ? acq_runner : {`CNR_METRIC_W{1'b0}};
  assign rel_thresh = acq_ok ? acq_thresh : {`CNR_METRIC_W{1'b0}};
  assign rel_tlock = status_ok && st_tlock;
  assign rel_clock = status_ok && st_clock;
  assign rel_frozen = status_ok && st_frozen;
  assign rel_slips = status_ok ? st_slips : {`CNR_SLIP_W{1'b0}};
  assign rel_fine_freq = status_ok ? st_fine_freq : {`CNR_PHASE_W{1'b0}};
  assign rel_arrival_lo = status_ok ? st_arrival_lo : {`CNR_FRAME_LO_W{1'b0}};
  assign rel_arrival_frac = status_ok ? st_arrival_frac : {`CNR_ARRIVAL_FRAC_W{1'b0}};
  assign rel_count = status_ok ? st_count : {`CNR_COUNT_W{1'b0}};
  assign rel_overflow = status_ok && st_overflow;
  assign rel_erasures = status_ok ? st_erasures : {`CNR_COUNT_W{1'b0}};
  // the search part of the gap counts for a window with a status report or a missed search, and
  // never for an aborted window that was not launched
  wire search_gap = out_gap_reg && (status_ok || (outcome != `CNR_OUT_ABORTED));
  assign rel_gap = entry && (search_gap || (status_ok && st_gap));
  assign rel_trunc = status_ok && st_trunc;

endmodule
