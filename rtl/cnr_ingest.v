`include "cnr_defs.vh"

module cnr_ingest #(
    parameter integer NUM_CARRIERS = 32
) (
    input wire clk,
    input wire rst_n,

    input wire                   s_axis_sample_tvalid,
    input wire [2*`CNR_IN_W-1:0] s_axis_sample_tdata,
    input wire [ `CNR_CAR_W-1:0] s_axis_sample_tuser,

    input wire [`CNR_SHIFT_W-1:0] cfg_dc_shift,
    input wire                    counter_load,
    input wire [`CNR_FRAME_W-1:0] counter_load_value,
    input wire                    realign_req,

    output wire [`CNR_FRAME_W-1:0] frame_index,
    output wire [`CNR_FRAME_W-1:0] counter_offset,
    output wire [`CNR_FRAME_W-1:0] sample_count,
    output wire                    aligned,
    output wire                    realign_event,
    output wire                    stat_drop,

    output wire                    in_valid,
    output wire [  `CNR_CAR_W-1:0] in_carrier,
    output wire                    in_sample_valid,
    output wire                    in_gap,
    output wire [`CNR_FRAME_W-1:0] in_frame,
    output wire [ `CNR_SNUM_W-1:0] in_sample_num,
    output wire [   `CNR_IN_W-1:0] in_i,
    output wire [   `CNR_IN_W-1:0] in_q
);

  localparam integer CAR_IDX_W = $clog2(NUM_CARRIERS);
  localparam integer FRAME_W = `CNR_FRAME_W;
  localparam integer HALF_W = FRAME_W / 2;
  localparam integer IN_W = `CNR_IN_W;
  localparam integer SNUM_W = `CNR_SNUM_W;
  localparam integer DC_FRAC = (1 << `CNR_SHIFT_W) - 1;
  localparam integer DC_W = IN_W + DC_FRAC;
  localparam integer CTX_W = 2 * DC_W + SNUM_W;
  localparam signed [DC_W-1:0] DC_HALF = 1 << (DC_FRAC - 1);
  localparam integer BLANK_W = $clog2(NUM_CARRIERS + 1);
  localparam integer LAST_SLOT_INT = NUM_CARRIERS - 1;
  localparam integer CTX_READ_STAGE = 1;
  localparam integer CTX_WRITE_STAGE = 3;
  localparam [`CNR_CAR_W-1:0] LAST_SLOT = LAST_SLOT_INT[`CNR_CAR_W-1:0];
  localparam [`CNR_CAR_W:0] SLOT_COUNT = NUM_CARRIERS[`CNR_CAR_W:0];
  localparam [BLANK_W-1:0] BLANK_SLOTS = LAST_SLOT_INT[BLANK_W-1:0];

  generate
    if (CTX_WRITE_STAGE - CTX_READ_STAGE > `CNR_LOOP_SPAN) begin : g_bad_span
      cnr_elab_error_ingest_loop_span u_error ();
    end
    if (NUM_CARRIERS > `CNR_MAX_CARRIERS || NUM_CARRIERS < 2) begin : g_bad_carriers
      cnr_elab_error_ingest_carriers u_error ();
    end
  endgenerate

  // input beat
  reg                            beat_valid_reg;
  reg         [      2*IN_W-1:0] beat_data_reg;
  reg         [  `CNR_CAR_W-1:0] beat_slot_reg;

  // time base
  reg                            running_reg;
  reg         [  `CNR_CAR_W-1:0] slot_reg;
  reg         [  `CNR_CAR_W-1:0] slot_next;
  reg         [     FRAME_W-1:0] frame_reg;
  reg         [     FRAME_W-1:0] count_reg;
  reg                            realign_pending_reg;
  reg                            realign_pending_next;
  reg                            aligned_reg;
  reg                            aligned_next;
  reg         [     BLANK_W-1:0] blank_reg;
  reg         [     BLANK_W-1:0] blank_next;
  reg                            load_pending_reg;
  reg                            load_pending_next;
  reg         [     FRAME_W-1:0] load_value_reg;
  reg                            realign_event_reg;
  reg                            stat_drop_reg;

  wire                           slot_in_range;
  wire                           align_now;
  wire                           first_now;
  wire                           realign_now;
  wire                           active;
  wire        [  `CNR_CAR_W-1:0] slot_this;
  wire                           frame_start;
  wire        [     FRAME_W-1:0] frame_this;
  wire                           load_apply;
  wire        [     FRAME_W-1:0] count_this;
  wire                           match;
  wire                           drop;
  wire                           blank_this;

  // stage 1 record
  reg                            r1_valid_reg;
  reg         [  `CNR_CAR_W-1:0] r1_carrier_reg;
  reg                            r1_sample_valid_reg;
  reg                            r1_gap_reg;
  reg         [     FRAME_W-1:0] r1_frame_reg;
  reg         [     FRAME_W-1:0] r1_count_reg;
  reg signed  [        IN_W-1:0] r1_i_reg;
  reg signed  [        IN_W-1:0] r1_q_reg;

  // stage 2 record
  reg                            r2_valid_reg;
  reg         [  `CNR_CAR_W-1:0] r2_carrier_reg;
  reg                            r2_sample_valid_reg;
  reg                            r2_gap_reg;
  reg         [     FRAME_W-1:0] r2_frame_reg;
  reg signed  [        IN_W-1:0] r2_i_reg;
  reg signed  [        IN_W-1:0] r2_q_reg;
  reg         [     FRAME_W-1:0] r2_count_reg;
  reg         [        HALF_W:0] r2_offset_lo_reg;

  // stage 3 record
  reg                            r3_valid_reg;
  reg         [  `CNR_CAR_W-1:0] r3_carrier_reg;
  reg                            r3_sample_valid_reg;
  reg                            r3_gap_reg;
  reg         [     FRAME_W-1:0] r3_frame_reg;
  reg signed  [        IN_W-1:0] r3_i_reg;
  reg signed  [        IN_W-1:0] r3_q_reg;
  reg         [`CNR_SHIFT_W-1:0] r3_shift_reg;
  reg signed  [        DC_W-1:0] r3_dc_i_reg;
  reg signed  [        DC_W-1:0] r3_dc_q_reg;
  reg signed  [          DC_W:0] r3_diff_i_reg;
  reg signed  [          DC_W:0] r3_diff_q_reg;
  reg signed  [        DC_W-1:0] r3_round_i_reg;
  reg signed  [        DC_W-1:0] r3_round_q_reg;
  reg         [      SNUM_W-1:0] r3_num_reg;
  reg         [     FRAME_W-1:0] r3_count_reg;
  reg         [     FRAME_W-1:0] r3_offset_reg;

  // stage 4 record
  reg                            r4_valid_reg;
  reg         [  `CNR_CAR_W-1:0] r4_carrier_reg;
  reg                            r4_sample_valid_reg;
  reg                            r4_gap_reg;
  reg         [     FRAME_W-1:0] r4_frame_reg;
  reg signed  [          IN_W:0] r4_i_reg;
  reg signed  [          IN_W:0] r4_q_reg;
  reg         [      SNUM_W-1:0] r4_num_reg;
  reg         [     FRAME_W-1:0] r4_count_reg;
  reg         [     FRAME_W-1:0] r4_offset_reg;

  // dc blocker context
  wire        [       CTX_W-1:0] ctx_rd_data;
  wire                           ctx_wr_en;
  wire        [       CTX_W-1:0] ctx_wr_data;
  wire signed [        DC_W-1:0] ctx_dc_i;
  wire signed [        DC_W-1:0] ctx_dc_q;
  wire        [      SNUM_W-1:0] ctx_num;
  wire signed [          DC_W:0] diff_i;
  wire signed [          DC_W:0] diff_q;
  wire signed [          DC_W:0] step_i;
  wire signed [          DC_W:0] step_q;
  wire                           unused_step_sign;
  wire signed [        DC_W-1:0] dc_sum_i;
  wire signed [        DC_W-1:0] dc_sum_q;
  wire signed [        DC_W-1:0] dc_new_i;
  wire signed [        DC_W-1:0] dc_new_q;
  wire signed [          IN_W:0] blocked_i;
  wire signed [          IN_W:0] blocked_q;
  wire                           bypass;
  wire        [        IN_W-1:0] sat_i;
  wire        [        IN_W-1:0] sat_q;

  // input beat
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= s_axis_sample_tvalid;
    end
  end

  always @(posedge clk) begin
    beat_data_reg <= s_axis_sample_tdata;
    beat_slot_reg <= s_axis_sample_tuser;
  end

  // alignment and slot check
  assign slot_in_range = ({1'b0, beat_slot_reg} < SLOT_COUNT);
  assign align_now = beat_valid_reg && slot_in_range && (!running_reg || realign_pending_reg);
  assign first_now = align_now && !running_reg;
  assign realign_now = align_now && running_reg;
  assign active = running_reg || first_now;
  assign slot_this = align_now ? beat_slot_reg : slot_reg;
  assign match = beat_valid_reg && (beat_slot_reg == slot_this);
  assign drop = active && beat_valid_reg && !match;

  // a realignment starts a new frame only where its slot wraps past the expected one, so a
  // stream that kept its alignment keeps its frame index
  assign frame_start = running_reg && ((slot_reg == {`CNR_CAR_W{1'b0}}) ||
                                       (realign_now && (beat_slot_reg < slot_reg)));
  assign frame_this = frame_reg + {{(FRAME_W - 1) {1'b0}}, frame_start};
  assign load_apply = load_pending_reg && (frame_start || first_now);
  assign count_this = load_apply ? load_value_reg : count_reg + {{(FRAME_W - 1) {1'b0}}, frame_start};

  // one frame after a realignment is discarded so that no carrier comes back
  // inside a downstream read-modify-write span
  assign blank_this = realign_now || (blank_reg != {BLANK_W{1'b0}});

  always @(*) begin
    slot_next = slot_reg;
    if (active) begin
      slot_next = (slot_this == LAST_SLOT) ? {`CNR_CAR_W{1'b0}} : slot_this + 1'b1;
    end
  end

  always @(*) begin
    blank_next = blank_reg;
    if (realign_now) begin
      blank_next = BLANK_SLOTS;
    end else if (blank_reg != {BLANK_W{1'b0}}) begin
      blank_next = blank_reg - 1'b1;
    end
  end

  always @(*) begin
    realign_pending_next = realign_req || (realign_pending_reg && !align_now);
    aligned_next = !realign_req && (aligned_reg || align_now);
    load_pending_next = counter_load || (load_pending_reg && !load_apply);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg         <= 1'b0;
      slot_reg            <= {`CNR_CAR_W{1'b0}};
      frame_reg           <= {FRAME_W{1'b0}};
      count_reg           <= {FRAME_W{1'b0}};
      realign_pending_reg <= 1'b0;
      aligned_reg         <= 1'b0;
      blank_reg           <= {BLANK_W{1'b0}};
      load_pending_reg    <= 1'b0;
      load_value_reg      <= {FRAME_W{1'b0}};
      realign_event_reg   <= 1'b0;
      stat_drop_reg       <= 1'b0;
    end else begin
      running_reg         <= active;
      slot_reg            <= slot_next;
      frame_reg           <= frame_this;
      count_reg           <= count_this;
      realign_pending_reg <= realign_pending_next;
      aligned_reg         <= aligned_next;
      blank_reg           <= blank_next;
      load_pending_reg    <= load_pending_next;
      if (counter_load) begin
        load_value_reg <= counter_load_value;
      end
      realign_event_reg <= realign_now;
      stat_drop_reg     <= drop;
    end
  end

  // stage 1
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= active && !blank_this;
    end
  end

  always @(posedge clk) begin
    r1_carrier_reg      <= slot_this;
    r1_sample_valid_reg <= beat_valid_reg;
    r1_gap_reg          <= drop;
    r1_i_reg            <= match ? beat_data_reg[IN_W-1:0] : {IN_W{1'b0}};
    r1_q_reg            <= match ? beat_data_reg[2*IN_W-1:IN_W] : {IN_W{1'b0}};
  end

  cnr_context_ram #(
      .WIDTH       (CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dc_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (r1_valid_reg),
      .rd_carrier(r1_carrier_reg[CAR_IDX_W-1:0]),
      .rd_data   (ctx_rd_data),
      .wr_en     (ctx_wr_en),
      .wr_carrier(r3_carrier_reg[CAR_IDX_W-1:0]),
      .wr_data   (ctx_wr_data)
  );

  assign ctx_dc_i = ctx_rd_data[DC_W-1:0];
  assign ctx_dc_q = ctx_rd_data[2*DC_W-1:DC_W];
  assign ctx_num  = ctx_rd_data[CTX_W-1:2*DC_W];

  // stage 2
  assign diff_i   = {r2_i_reg[IN_W-1], r2_i_reg, {DC_FRAC{1'b0}}} - {ctx_dc_i[DC_W-1], ctx_dc_i};
  assign diff_q   = {r2_q_reg[IN_W-1], r2_q_reg, {DC_FRAC{1'b0}}} - {ctx_dc_q[DC_W-1], ctx_dc_q};

  always @(posedge clk) begin
    if (!rst_n) begin
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
      r4_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
      r3_valid_reg <= r2_valid_reg;
      r4_valid_reg <= r3_valid_reg;
    end
  end

  always @(posedge clk) begin
    r2_carrier_reg      <= r1_carrier_reg;
    r2_sample_valid_reg <= r1_sample_valid_reg;
    r2_gap_reg          <= r1_gap_reg;
    r2_i_reg            <= r1_i_reg;
    r2_q_reg            <= r1_q_reg;
  end

  // time base snapshot, offset subtracted in two halves
  always @(posedge clk) begin
    if (!rst_n) begin
      r1_frame_reg     <= {FRAME_W{1'b0}};
      r1_count_reg     <= {FRAME_W{1'b0}};
      r2_frame_reg     <= {FRAME_W{1'b0}};
      r2_count_reg     <= {FRAME_W{1'b0}};
      r2_offset_lo_reg <= {(HALF_W + 1) {1'b0}};
      r3_frame_reg     <= {FRAME_W{1'b0}};
      r3_count_reg     <= {FRAME_W{1'b0}};
      r3_offset_reg    <= {FRAME_W{1'b0}};
      r4_frame_reg     <= {FRAME_W{1'b0}};
      r4_count_reg     <= {FRAME_W{1'b0}};
      r4_offset_reg    <= {FRAME_W{1'b0}};
    end else begin
      r1_frame_reg <= frame_this;
      r1_count_reg <= count_this;
      r2_frame_reg <= r1_frame_reg;
      r2_count_reg <= r1_count_reg;
      r2_offset_lo_reg <= {1'b0, r1_count_reg[HALF_W-1:0]} - {1'b0, r1_frame_reg[HALF_W-1:0]};
      r3_frame_reg <= r2_frame_reg;
      r3_count_reg <= r2_count_reg;
      r3_offset_reg[HALF_W-1:0] <= r2_offset_lo_reg[HALF_W-1:0];
      r3_offset_reg[FRAME_W-1:HALF_W] <= r2_count_reg[FRAME_W-1:HALF_W] - r2_frame_reg[FRAME_W-1:HALF_W]
          - {{(HALF_W - 1) {1'b0}}, r2_offset_lo_reg[HALF_W]};
      r4_frame_reg <= r3_frame_reg;
      r4_count_reg <= r3_count_reg;
      r4_offset_reg <= r3_offset_reg;
    end
  end

  always @(posedge clk) begin
    r3_carrier_reg      <= r2_carrier_reg;
    r3_sample_valid_reg <= r2_sample_valid_reg;
    r3_gap_reg          <= r2_gap_reg;
    r3_i_reg            <= r2_i_reg;
    r3_q_reg            <= r2_q_reg;
    r3_shift_reg        <= cfg_dc_shift;
    r3_dc_i_reg         <= ctx_dc_i;
    r3_dc_q_reg         <= ctx_dc_q;
    r3_diff_i_reg       <= diff_i;
    r3_diff_q_reg       <= diff_q;
    r3_round_i_reg      <= ctx_dc_i + DC_HALF;
    r3_round_q_reg      <= ctx_dc_q + DC_HALF;
    r3_num_reg          <= ctx_num;
  end

  // stage 3, tracker update and blocked sample
  assign bypass = (r3_shift_reg == {`CNR_SHIFT_W{1'b0}});
  assign step_i = r3_diff_i_reg >>> r3_shift_reg;
  assign step_q = r3_diff_q_reg >>> r3_shift_reg;
  // the tracker stays between its old value and the sample, so DC_W bits hold
  // the sum, and the shift is at least one wherever the step is used
  assign unused_step_sign = step_i[DC_W] ^ step_q[DC_W];
  assign dc_sum_i = r3_dc_i_reg + step_i[DC_W-1:0];
  assign dc_sum_q = r3_dc_q_reg + step_q[DC_W-1:0];
  assign dc_new_i = bypass ? {DC_W{1'b0}} : dc_sum_i;
  assign dc_new_q = bypass ? {DC_W{1'b0}} : dc_sum_q;
  assign blocked_i = {r3_i_reg[IN_W-1], r3_i_reg}
      - (bypass ? {(IN_W + 1) {1'b0}} : {r3_round_i_reg[DC_W-1], r3_round_i_reg[DC_W-1:DC_FRAC]});
  assign blocked_q = {r3_q_reg[IN_W-1], r3_q_reg}
      - (bypass ? {(IN_W + 1) {1'b0}} : {r3_round_q_reg[DC_W-1], r3_round_q_reg[DC_W-1:DC_FRAC]});

  assign ctx_wr_en = r3_valid_reg && r3_sample_valid_reg;
  assign ctx_wr_data = {r3_num_reg + 1'b1, dc_new_q, dc_new_i};

  always @(posedge clk) begin
    r4_carrier_reg      <= r3_carrier_reg;
    r4_sample_valid_reg <= r3_sample_valid_reg;
    r4_gap_reg          <= r3_gap_reg;
    r4_i_reg            <= blocked_i;
    r4_q_reg            <= blocked_q;
    r4_num_reg          <= r3_num_reg;
  end

  // stage 4, saturation
  assign sat_i = (r4_i_reg[IN_W] != r4_i_reg[IN_W-1]) ? {r4_i_reg[IN_W], {(IN_W - 1) {!r4_i_reg[IN_W]}}} :
      r4_i_reg[IN_W-1:0];
  assign sat_q = (r4_q_reg[IN_W] != r4_q_reg[IN_W-1]) ? {r4_q_reg[IN_W], {(IN_W - 1) {!r4_q_reg[IN_W]}}} :
      r4_q_reg[IN_W-1:0];

  assign in_valid = r4_valid_reg;
  assign in_carrier = r4_carrier_reg;
  assign in_sample_valid = r4_valid_reg && r4_sample_valid_reg;
  assign in_gap = r4_valid_reg && r4_gap_reg;
  assign in_frame = r4_frame_reg;
  assign in_sample_num = r4_num_reg;
  assign in_i = in_sample_valid ? sat_i : {IN_W{1'b0}};
  assign in_q = in_sample_valid ? sat_q : {IN_W{1'b0}};

  assign frame_index = r4_frame_reg;
  assign counter_offset = r4_offset_reg;
  assign sample_count = r4_count_reg;
  assign aligned = aligned_reg;
  assign realign_event = realign_event_reg;
  assign stat_drop = stat_drop_reg;

endmodule
