`include "cnr_defs.vh"

module cnr_output #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer QUEUE_DEPTH  = 16
) (
    input wire clk,
    input wire rst_n,

    // symbol record
    input wire                           sym_valid,
    input wire [         `CNR_CAR_W-1:0] sym_carrier,
    input wire                           sym_strobe,
    input wire [        `CNR_KIND_W-1:0] sym_kind,
    input wire [      `CNR_SAMPLE_W-1:0] sym_i,
    input wire [      `CNR_SAMPLE_W-1:0] sym_q,
    // the length comes from the payload count, sym_last is checked against it by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                           sym_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                           sym_launch,
    input wire                           sym_abort,
    input wire [        `CNR_QIDX_W-1:0] sym_qidx,
    input wire [         `CNR_PAY_W-1:0] sym_payload,
    input wire                           sym_gap,
    input wire                           sym_end,
    input wire [        `CNR_QIDX_W-1:0] sym_end_qidx,
    input wire [         `CNR_OUT_W-1:0] sym_outcome,
    input wire [         `CNR_RSN_W-1:0] sym_reason,
    input wire                           sym_tlock,
    input wire                           sym_clock,
    input wire                           sym_frozen,
    input wire [        `CNR_SLIP_W-1:0] sym_slips,
    input wire [       `CNR_PHASE_W-1:0] sym_fine_freq,
    input wire [    `CNR_FRAME_LO_W-1:0] sym_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac,

    // command tags and windows that deliver no data
    input wire                                tag_valid,
    input wire [    $clog2(NUM_CARRIERS)-1:0] tag_carrier,
    input wire [     $clog2(QUEUE_DEPTH)-1:0] tag_qidx,
    input wire [              `CNR_TAG_W-1:0] tag_data,
    input wire [NUM_CARRIERS*QUEUE_DEPTH-1:0] mark_set,

    // soft symbols
    output wire                        m_axis_soft_tvalid,
    input  wire                        m_axis_soft_tready,
    output wire [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata,
    output wire [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser,
    output wire                        m_axis_soft_tlast,

    // retire interface
    output wire                           ret_valid,
    output wire [         `CNR_CAR_W-1:0] ret_carrier,
    output wire [        `CNR_QIDX_W-1:0] ret_qidx,
    output wire                           ret_tlast,
    output wire [         `CNR_OUT_W-1:0] ret_outcome,
    output wire [         `CNR_RSN_W-1:0] ret_reason,
    output wire                           ret_tlock,
    output wire                           ret_clock,
    output wire                           ret_frozen,
    output wire [        `CNR_SLIP_W-1:0] ret_slips,
    output wire [       `CNR_PHASE_W-1:0] ret_fine_freq,
    output wire [    `CNR_FRAME_LO_W-1:0] ret_arrival_lo,
    output wire [`CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac,
    output wire [       `CNR_COUNT_W-1:0] ret_count,
    output wire                           ret_overflow,
    output wire [       `CNR_COUNT_W-1:0] ret_erasures,
    output wire                           ret_gap,
    output wire                           ret_trunc,

    // descriptor release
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

  localparam integer CIDX_W = $clog2(NUM_CARRIERS);
  localparam integer RING_W = 6;
  // Burst control keeps the queue entry of a burst that sent beats until its tlast report, so at most
  // QUEUE_DEPTH bursts of a carrier have an end record here.
  localparam integer END_W = $clog2(QUEUE_DEPTH);
  localparam integer POS_W = `CNR_QIDX_W + `CNR_PAY_W + 1;
  localparam integer ADV_W = `CNR_PAY_W + 1;
  localparam integer SOFT_SHIFT = $clog2(`CNR_UNIT / `CNR_SOFT_SCALE);
  localparam integer ROUND_W = `CNR_SAMPLE_W - SOFT_SHIFT + 1;

  // burst context: active, qidx, payload, delivered, erasures, overflow, gap
  localparam integer CTX_W = 1 + `CNR_QIDX_W + 3 * `CNR_PAY_W + 2;
  localparam integer CTX_GAP = 0;
  localparam integer CTX_OVERFLOW = 1;
  localparam integer CTX_ERASURES = 2;
  localparam integer CTX_DELIVERED = CTX_ERASURES + `CNR_PAY_W;
  localparam integer CTX_PAYLOAD = CTX_DELIVERED + `CNR_PAY_W;
  localparam integer CTX_QIDX = CTX_PAYLOAD + `CNR_PAY_W;
  localparam integer CTX_ACTIVE = CTX_QIDX + `CNR_QIDX_W;

  // read-modify-write span of the burst context, read to write
  localparam integer CTX_SPAN = 3;

  generate
    if (CTX_SPAN > `CNR_LOOP_SPAN || NUM_CARRIERS < 4 || NUM_CARRIERS > `CNR_MAX_CARRIERS ||
        (1 << `CNR_PAY_W) < `CNR_PAY_MAX + 1 || QUEUE_DEPTH < 2 || (1 << END_W) != QUEUE_DEPTH ||
        QUEUE_DEPTH > (1 << `CNR_QIDX_W)) begin : g_bad_params
      cnr_elab_error_output_params u_error ();
    end
  endgenerate

  // stage 1 record
  reg                                s1_valid_reg;
  reg  [             `CNR_CAR_W-1:0] s1_carrier_reg;
  reg                                s1_data_reg;
  reg  [          `CNR_SAMPLE_W-1:0] s1_i_reg;
  reg  [          `CNR_SAMPLE_W-1:0] s1_q_reg;
  reg                                s1_launch_reg;
  reg                                s1_abort_reg;
  reg  [            `CNR_QIDX_W-1:0] s1_qidx_reg;
  reg  [             `CNR_PAY_W-1:0] s1_payload_reg;
  reg                                s1_gap_reg;
  reg                                s1_end_reg;
  reg  [            `CNR_QIDX_W-1:0] s1_end_qidx_reg;
  reg  [             `CNR_OUT_W-1:0] s1_outcome_reg;
  reg  [             `CNR_RSN_W-1:0] s1_reason_reg;
  reg                                s1_tlock_reg;
  reg                                s1_clock_reg;
  reg                                s1_frozen_reg;
  reg  [            `CNR_SLIP_W-1:0] s1_slips_reg;
  reg  [           `CNR_PHASE_W-1:0] s1_fine_freq_reg;
  reg  [        `CNR_FRAME_LO_W-1:0] s1_arrival_lo_reg;
  reg  [    `CNR_ARRIVAL_FRAC_W-1:0] s1_arrival_frac_reg;

  // stage 1 decisions
  wire [                  CTX_W-1:0] ctx_rd_data;
  wire [                 CIDX_W-1:0] s1_index;
  wire                               ctx_active;
  wire [            `CNR_QIDX_W-1:0] ctx_qidx;
  wire [             `CNR_PAY_W-1:0] ctx_payload;
  wire [             `CNR_PAY_W-1:0] ctx_delivered;
  wire [             `CNR_PAY_W-1:0] ctx_erasures;
  wire                               ctx_overflow;
  wire                               ctx_gap;
  wire [                   RING_W:0] ring_used;
  wire                               ring_full;
  wire                               take_data;
  wire                               keep_data;
  wire                               erase_data;
  wire [             `CNR_PAY_W-1:0] delivered;
  wire [             `CNR_PAY_W-1:0] erasures;
  wire                               overflow;
  wire                               gap;
  wire                               end_here;
  wire                               stream_end;
  wire                               abort_here;
  wire                               abort_beat;
  wire [             `CNR_PAY_W-1:0] pads;
  wire [                  ADV_W-1:0] remaining;
  wire [                  ADV_W-1:0] advance;
  wire [                  ADV_W-1:0] advance_last;
  wire [                ROUND_W-1:0] round_i;
  wire [                ROUND_W-1:0] round_q;
  wire [            `CNR_SOFT_W-1:0] soft_i;
  wire [            `CNR_SOFT_W-1:0] soft_q;
  reg  [                  CTX_W-1:0] ctx_next;

  // stage 2
  reg                                s2_valid_reg;
  reg  [             `CNR_CAR_W-1:0] s2_carrier_reg;
  reg                                s2_keep_reg;
  reg  [       `CNR_SOFT_DATA_W-1:0] s2_soft_reg;
  reg  [                  ADV_W-1:0] s2_advance_reg;
  reg  [                  ADV_W-1:0] s2_advance_last_reg;
  reg                                s2_end_push_reg;
  reg                                s2_abort_beat_reg;
  reg  [            `CNR_QIDX_W-1:0] s2_qidx_reg;
  reg  [                  CTX_W-1:0] s2_ctx_reg;
  reg  [             `CNR_PAY_W-1:0] s2_pads_reg;
  reg  [             `CNR_PAY_W-1:0] s2_erasures_reg;
  reg                                s2_overflow_reg;
  reg                                s2_gap_reg;
  reg                                s2_report_reg;
  reg  [             `CNR_OUT_W-1:0] s2_outcome_reg;
  reg  [             `CNR_RSN_W-1:0] s2_reason_reg;
  reg                                s2_tlock_reg;
  reg                                s2_clock_reg;
  reg                                s2_frozen_reg;
  reg  [            `CNR_SLIP_W-1:0] s2_slips_reg;
  reg  [           `CNR_PHASE_W-1:0] s2_fine_freq_reg;
  reg  [        `CNR_FRAME_LO_W-1:0] s2_arrival_lo_reg;
  reg  [    `CNR_ARRIVAL_FRAC_W-1:0] s2_arrival_frac_reg;
  reg  [             `CNR_PAY_W-1:0] s2_count_reg;
  reg                                s2_trunc_reg;
  reg                                s2_mark_reg;
  wire [                 CIDX_W-1:0] s2_index;
  reg  [                  POS_W-1:0] s2_wpos_reg;
  wire [                  POS_W-1:0] s1_wpos;
  wire [                  POS_W-1:0] wpos_next;
  wire [             `CNR_PAY_W-1:0] s2_erasures;

  // write-side pointers, one set per carrier
  reg  [     NUM_CARRIERS*POS_W-1:0] wpos_reg;
  reg  [NUM_CARRIERS*(RING_W+1)-1:0] wr_ptr_reg;
  reg  [ NUM_CARRIERS*(END_W+1)-1:0] end_wr_reg;
  wire [NUM_CARRIERS*(RING_W+1)-1:0] rd_ptr;

  // retire
  reg                                ret_valid_reg;
  reg  [             `CNR_CAR_W-1:0] ret_carrier_reg;
  reg  [            `CNR_QIDX_W-1:0] ret_qidx_reg;
  reg                                ret_tlast_reg;
  reg  [             `CNR_OUT_W-1:0] ret_outcome_reg;
  reg  [             `CNR_RSN_W-1:0] ret_reason_reg;
  reg                                ret_tlock_reg;
  reg                                ret_clock_reg;
  reg                                ret_frozen_reg;
  reg  [            `CNR_SLIP_W-1:0] ret_slips_reg;
  reg  [           `CNR_PHASE_W-1:0] ret_fine_freq_reg;
  reg  [        `CNR_FRAME_LO_W-1:0] ret_arrival_lo_reg;
  reg  [    `CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac_reg;
  reg  [           `CNR_COUNT_W-1:0] ret_count_reg;
  reg                                ret_overflow_reg;
  reg  [           `CNR_COUNT_W-1:0] ret_erasures_reg;
  reg                                ret_gap_reg;
  reg                                ret_trunc_reg;
  wire                               done_valid;
  wire                               done_ready;
  wire [             `CNR_CAR_W-1:0] done_carrier;
  wire [            `CNR_QIDX_W-1:0] done_qidx;

  // stage 1 capture, context read in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= sym_valid;
    end
  end

  always @(posedge clk) begin
    if (sym_valid) begin
      s1_carrier_reg <= sym_carrier;
      s1_data_reg <= sym_strobe && (sym_kind == `CNR_KIND_DATA);
      s1_i_reg <= sym_i;
      s1_q_reg <= sym_q;
      s1_launch_reg <= sym_launch;
      s1_abort_reg <= sym_abort;
      s1_qidx_reg <= sym_qidx;
      s1_payload_reg <= sym_payload;
      s1_gap_reg <= sym_gap;
      s1_end_reg <= sym_end;
      s1_end_qidx_reg <= sym_end_qidx;
      s1_outcome_reg <= sym_outcome;
      s1_reason_reg <= sym_reason;
      s1_tlock_reg <= sym_tlock;
      s1_clock_reg <= sym_clock;
      s1_frozen_reg <= sym_frozen;
      s1_slips_reg <= sym_slips;
      s1_fine_freq_reg <= sym_fine_freq;
      s1_arrival_lo_reg <= sym_arrival_lo;
      s1_arrival_frac_reg <= sym_arrival_frac;
    end
  end

  cnr_context_ram #(
      .WIDTH       (CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (sym_valid),
      .rd_carrier(sym_carrier[CIDX_W-1:0]),
      .rd_data   (ctx_rd_data),
      .wr_en     (s2_valid_reg),
      .wr_carrier(s2_index),
      .wr_data   (s2_ctx_reg)
  );

  assign s1_index = s1_carrier_reg[CIDX_W-1:0];
  assign ctx_active = ctx_rd_data[CTX_ACTIVE];
  assign ctx_qidx = ctx_rd_data[CTX_QIDX+:`CNR_QIDX_W];
  assign ctx_payload = ctx_rd_data[CTX_PAYLOAD+:`CNR_PAY_W];
  assign ctx_delivered = ctx_rd_data[CTX_DELIVERED+:`CNR_PAY_W];
  assign ctx_erasures = ctx_rd_data[CTX_ERASURES+:`CNR_PAY_W];
  assign ctx_overflow = ctx_rd_data[CTX_OVERFLOW];
  assign ctx_gap = ctx_rd_data[CTX_GAP];

  // data symbol: stored while the carrier has room, otherwise an erasure
  assign ring_used = wr_ptr_reg[s1_index*(RING_W+1)+:RING_W+1] - rd_ptr[s1_index*(RING_W+1)+:RING_W+1];
  assign ring_full = ring_used[RING_W];
  assign take_data = s1_data_reg && ctx_active && (ctx_delivered != ctx_payload);
  assign keep_data = take_data && !ring_full;
  assign erase_data = take_data && ring_full;
  assign delivered = ctx_delivered + {{(`CNR_PAY_W - 1) {1'b0}}, take_data};
  assign erasures = ctx_erasures + {{(`CNR_PAY_W - 1) {1'b0}}, erase_data};
  assign overflow = ctx_overflow || erase_data;
  assign gap = ctx_gap || s1_gap_reg;

  // a burst that ends short of its length is padded to it with erasures
  assign end_here = s1_end_reg && ctx_active;
  assign stream_end = end_here && ((s1_outcome_reg == `CNR_OUT_FOUND) || (delivered != {`CNR_PAY_W{1'b0}}));
  assign pads = stream_end ? ctx_payload + ~ctx_delivered + {{(`CNR_PAY_W - 1) {1'b0}}, !take_data} :
      {`CNR_PAY_W{1'b0}};
  assign remaining = {1'b0, ctx_payload} - {1'b0, ctx_delivered};

  // a flushed burst in its payload closes with one abort beat
  assign abort_here = s1_abort_reg && ctx_active && !end_here;
  assign abort_beat = abort_here && (delivered != {`CNR_PAY_W{1'b0}});

  // beats appended, and the offset of the closing beat
  assign advance = stream_end ? remaining :
      {{(ADV_W - 1) {1'b0}}, take_data} + {{(ADV_W - 1) {1'b0}}, abort_beat};
  assign advance_last = stream_end ? {1'b0, ctx_payload} + ~{1'b0, ctx_delivered} :
      {{(ADV_W - 1) {1'b0}}, take_data};

  // soft value, round half up and saturate
  assign round_i = {s1_i_reg[`CNR_SAMPLE_W-1], s1_i_reg[`CNR_SAMPLE_W-1:SOFT_SHIFT]} +
      {{(ROUND_W - 1) {1'b0}}, s1_i_reg[SOFT_SHIFT-1]};
  assign round_q = {s1_q_reg[`CNR_SAMPLE_W-1], s1_q_reg[`CNR_SAMPLE_W-1:SOFT_SHIFT]} +
      {{(ROUND_W - 1) {1'b0}}, s1_q_reg[SOFT_SHIFT-1]};
  assign soft_i = saturate(round_i);
  assign soft_q = saturate(round_q);

  function automatic [`CNR_SOFT_W-1:0] saturate(input [ROUND_W-1:0] value);
    if (value[ROUND_W-1] && !(&value[ROUND_W-2:`CNR_SOFT_W-1])) begin
      saturate = {1'b1, {(`CNR_SOFT_W - 1) {1'b0}}};
    end else if (!value[ROUND_W-1] && (|value[ROUND_W-2:`CNR_SOFT_W-1])) begin
      saturate = {1'b0, {(`CNR_SOFT_W - 1) {1'b1}}};
    end else begin
      saturate = value[`CNR_SOFT_W-1:0];
    end
  endfunction

  // next context, launch after any end or abort in the same record
  always @(*) begin
    ctx_next = ctx_rd_data;
    ctx_next[CTX_DELIVERED+:`CNR_PAY_W] = delivered;
    ctx_next[CTX_ERASURES+:`CNR_PAY_W] = erasures;
    ctx_next[CTX_OVERFLOW] = overflow;
    ctx_next[CTX_GAP] = gap;
    if (end_here || abort_here) begin
      ctx_next[CTX_ACTIVE] = 1'b0;
    end
    if (s1_launch_reg) begin
      ctx_next[CTX_ACTIVE] = 1'b1;
      ctx_next[CTX_QIDX+:`CNR_QIDX_W] = s1_qidx_reg;
      ctx_next[CTX_PAYLOAD+:`CNR_PAY_W] = s1_payload_reg;
      ctx_next[CTX_DELIVERED+:`CNR_PAY_W] = {`CNR_PAY_W{1'b0}};
      ctx_next[CTX_ERASURES+:`CNR_PAY_W] = {`CNR_PAY_W{1'b0}};
      ctx_next[CTX_OVERFLOW] = 1'b0;
      ctx_next[CTX_GAP] = s1_gap_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_carrier_reg <= s1_carrier_reg;
      s2_keep_reg <= keep_data;
      s2_soft_reg <= {soft_q, soft_i};
      s2_advance_reg <= advance;
      s2_advance_last_reg <= advance_last;
      s2_end_push_reg <= stream_end || abort_beat;
      s2_abort_beat_reg <= abort_beat;
      s2_qidx_reg <= end_here ? s1_end_qidx_reg : ctx_qidx;
      s2_ctx_reg <= ctx_next;
      s2_pads_reg <= pads;
      s2_erasures_reg <= erasures;
      s2_overflow_reg <= overflow;
      s2_gap_reg <= gap;
      s2_report_reg <= end_here || abort_here;
      s2_outcome_reg <= end_here ? s1_outcome_reg : `CNR_OUT_ABORTED;
      s2_reason_reg <= end_here ? s1_reason_reg : `CNR_RSN_FLUSH;
      s2_tlock_reg <= end_here && s1_tlock_reg;
      s2_clock_reg <= end_here && s1_clock_reg;
      s2_frozen_reg <= end_here && s1_frozen_reg;
      s2_slips_reg <= end_here ? s1_slips_reg : {`CNR_SLIP_W{1'b0}};
      s2_fine_freq_reg <= end_here ? s1_fine_freq_reg : {`CNR_PHASE_W{1'b0}};
      s2_arrival_lo_reg <= end_here ? s1_arrival_lo_reg : {`CNR_FRAME_LO_W{1'b0}};
      s2_arrival_frac_reg <= end_here ? s1_arrival_frac_reg : {`CNR_ARRIVAL_FRAC_W{1'b0}};
      s2_count_reg <= stream_end ? ctx_payload : delivered;
      s2_trunc_reg <= stream_end && (delivered != ctx_payload);
      s2_mark_reg <= (end_here && !stream_end) || (abort_here && !abort_beat);
      s2_wpos_reg <= s1_wpos;
    end
  end

  // the write position is picked at stage 1, with the update of a stage 2 record of the same carrier
  assign wpos_next = s2_wpos_reg + {{(POS_W - ADV_W) {1'b0}}, s2_advance_reg};
  assign s1_wpos = (s2_valid_reg && s2_index == s1_index) ? wpos_next : wpos_reg[s1_index*POS_W+:POS_W];

  // stage 2: positions, stores and the status report
  assign s2_index = s2_carrier_reg[CIDX_W-1:0];
  assign s2_erasures = s2_erasures_reg + s2_pads_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wpos_reg   <= {(NUM_CARRIERS * POS_W) {1'b0}};
      wr_ptr_reg <= {(NUM_CARRIERS * (RING_W + 1)) {1'b0}};
      end_wr_reg <= {(NUM_CARRIERS * (END_W + 1)) {1'b0}};
    end else if (s2_valid_reg) begin
      wpos_reg[s2_index*POS_W+:POS_W] <= wpos_next;
      if (s2_keep_reg) begin
        wr_ptr_reg[s2_index*(RING_W+1)+:RING_W+1] <= wr_ptr_reg[s2_index*(RING_W+1)+:RING_W+1] + 1'b1;
      end
      if (s2_end_push_reg) begin
        end_wr_reg[s2_index*(END_W+1)+:END_W+1] <= end_wr_reg[s2_index*(END_W+1)+:END_W+1] + 1'b1;
      end
    end
  end

  cnr_output_arb #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CIDX_W      (CIDX_W),
      .POS_W       (POS_W),
      .RING_W      (RING_W),
      .END_W       (END_W)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .wpos(wpos_reg),
      .ring_wr_ptr(wr_ptr_reg),
      .end_wr_ptr(end_wr_reg),
      .ring_rd_ptr(rd_ptr),
      .ring_wr_en(s2_valid_reg && s2_keep_reg),
      .ring_wr_carrier(s2_index),
      .ring_wr_slot(wr_ptr_reg[s2_index*(RING_W+1)+:RING_W]),
      .ring_wr_data({s2_wpos_reg, s2_soft_reg}),
      .end_wr_en(s2_valid_reg && s2_end_push_reg),
      .end_wr_carrier(s2_index),
      .end_wr_slot(end_wr_reg[s2_index*(END_W+1)+:END_W]),
      .end_wr_data({
        s2_wpos_reg + {{(POS_W - ADV_W) {1'b0}}, s2_advance_last_reg},
        s2_abort_beat_reg,
        s2_qidx_reg
      }),
      .tag_wr_en(tag_valid),
      .tag_wr_carrier(tag_carrier),
      .tag_wr_qidx(tag_qidx),
      .tag_wr_data(tag_data),
      .mark_set(mark_set),
      .mark_wr_en(s2_valid_reg && s2_mark_reg),
      .mark_wr_carrier(s2_index),
      .mark_wr_qidx(s2_qidx_reg[END_W-1:0]),
      .m_axis_soft_tvalid(m_axis_soft_tvalid),
      .m_axis_soft_tready(m_axis_soft_tready),
      .m_axis_soft_tdata(m_axis_soft_tdata),
      .m_axis_soft_tuser(m_axis_soft_tuser),
      .m_axis_soft_tlast(m_axis_soft_tlast),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_carrier(done_carrier),
      .done_qidx(done_qidx)
  );

  // status reports go first, tlast reports wait for a free cycle
  assign done_ready = !(s2_valid_reg && s2_report_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= 1'b0;
    end else begin
      ret_valid_reg <= (s2_valid_reg && s2_report_reg) || done_valid;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg && s2_report_reg) begin
      ret_carrier_reg <= s2_carrier_reg;
      ret_qidx_reg <= s2_qidx_reg;
      ret_tlast_reg <= 1'b0;
      ret_outcome_reg <= s2_outcome_reg;
      ret_reason_reg <= s2_reason_reg;
      ret_tlock_reg <= s2_tlock_reg;
      ret_clock_reg <= s2_clock_reg;
      ret_frozen_reg <= s2_frozen_reg;
      ret_slips_reg <= s2_slips_reg;
      ret_fine_freq_reg <= s2_fine_freq_reg;
      ret_arrival_lo_reg <= s2_arrival_lo_reg;
      ret_arrival_frac_reg <= s2_arrival_frac_reg;
      ret_count_reg <= s2_count_reg;
      ret_overflow_reg <= s2_overflow_reg;
      ret_erasures_reg <= s2_erasures;
      ret_gap_reg <= s2_gap_reg;
      ret_trunc_reg <= s2_trunc_reg;
    end else if (done_valid) begin
      ret_carrier_reg <= done_carrier;
      ret_qidx_reg <= done_qidx;
      ret_tlast_reg <= 1'b1;
      ret_outcome_reg <= `CNR_OUT_FOUND;
      ret_reason_reg <= `CNR_RSN_NONE;
      ret_tlock_reg <= 1'b0;
      ret_clock_reg <= 1'b0;
      ret_frozen_reg <= 1'b0;
      ret_slips_reg <= {`CNR_SLIP_W{1'b0}};
      ret_fine_freq_reg <= {`CNR_PHASE_W{1'b0}};
      ret_arrival_lo_reg <= {`CNR_FRAME_LO_W{1'b0}};
      ret_arrival_frac_reg <= {`CNR_ARRIVAL_FRAC_W{1'b0}};
      ret_count_reg <= {`CNR_COUNT_W{1'b0}};
      ret_overflow_reg <= 1'b0;
      ret_erasures_reg <= {`CNR_COUNT_W{1'b0}};
      ret_gap_reg <= 1'b0;
      ret_trunc_reg <= 1'b0;
    end
  end

  assign ret_valid = ret_valid_reg;
  assign ret_carrier = ret_carrier_reg;
  assign ret_qidx = ret_qidx_reg;
  assign ret_tlast = ret_tlast_reg;
  assign ret_outcome = ret_outcome_reg;
  assign ret_reason = ret_reason_reg;
  assign ret_tlock = ret_tlock_reg;
  assign ret_clock = ret_clock_reg;
  assign ret_frozen = ret_frozen_reg;
  assign ret_slips = ret_slips_reg;
  assign ret_fine_freq = ret_fine_freq_reg;
  assign ret_arrival_lo = ret_arrival_lo_reg;
  assign ret_arrival_frac = ret_arrival_frac_reg;
  assign ret_count = ret_count_reg;
  assign ret_overflow = ret_overflow_reg;
  assign ret_erasures = ret_erasures_reg;
  assign ret_gap = ret_gap_reg;
  assign ret_trunc = ret_trunc_reg;

  cnr_output_desc u_desc (
      .clk               (clk),
      .rst_n             (rst_n),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_outcome       (rel_outcome),
      .rel_reason        (rel_reason),
      .rel_tag           (rel_tag),
      .rel_carrier       (rel_carrier),
      .rel_start         (rel_start),
      .rel_start_lo      (rel_start_lo),
      .rel_freq          (rel_freq),
      .rel_gain          (rel_gain),
      .rel_peak          (rel_peak),
      .rel_runner        (rel_runner),
      .rel_thresh        (rel_thresh),
      .rel_tlock         (rel_tlock),
      .rel_clock         (rel_clock),
      .rel_frozen        (rel_frozen),
      .rel_slips         (rel_slips),
      .rel_fine_freq     (rel_fine_freq),
      .rel_arrival_lo    (rel_arrival_lo),
      .rel_arrival_frac  (rel_arrival_frac),
      .rel_count         (rel_count),
      .rel_overflow      (rel_overflow),
      .rel_erasures      (rel_erasures),
      .rel_gap           (rel_gap),
      .rel_trunc         (rel_trunc),
      .m_axis_desc_tvalid(m_axis_desc_tvalid),
      .m_axis_desc_tready(m_axis_desc_tready),
      .m_axis_desc_tdata (m_axis_desc_tdata),
      .stat_found        (stat_found),
      .stat_missed       (stat_missed),
      .stat_aborted      (stat_aborted),
      .stat_overflow     (stat_overflow)
  );

endmodule
