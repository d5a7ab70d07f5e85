`include "cnr_defs.vh"

module cnr_carrier_fine #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CTX_AW       = 5,
    parameter integer LOCK_N_W     = 9,
    parameter integer OUT_STAGE    = 22
) (
    input wire clk,
    input wire rst_n,

    // registers
    input wire [`CNR_PHASE_W-1:0] cfg_capture_limit,

    // stage 1: record head
    input wire              valid,
    input wire [CTX_AW-1:0] ctx,

    // stage 2: the equalizer's centre sample before the carrier rotation
    input wire                     preamble,
    input wire                     known,
    input wire                     launch,
    input wire [`CNR_SAMPLE_W-1:0] x_i,
    input wire [`CNR_SAMPLE_W-1:0] x_q,

    // stage 14: loop context as written
    input wire [`CNR_PHASE_W-1:0] coarse,
    input wire                    locked,
    input wire [    LOCK_N_W-1:0] lock_n,

    // stage 19: segment index j and class q, to the hold class
    output wire [  `CNR_SEG_W-1:0] segment_hold,
    output wire [`CNR_CLASS_W-1:0] class_hold,

    // stage OUT_STAGE
    output reg  [`CNR_PHASE_W-1:0] fine,
    output reg                     freq_pass,
    output wire                    lock_pass
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer SEG_W = `CNR_SEG_W;
  localparam integer SUM_W = SW + 4;
  localparam integer CORDIC_W = SUM_W + 1;
  localparam integer ANGLE_W = 18;
  localparam integer STEPS = 12;
  localparam integer TERM_W = ANGLE_W + SEG_W;
  localparam integer LINE_W = 27;
  localparam integer SLOPE_W = 31;
  localparam integer SLOPE_LOW_W = 16;
  localparam integer SLOPE_HIGH_W = SLOPE_W - SLOPE_LOW_W;
  localparam integer SCALED_W = 19;
  localparam integer PRODUCT_W = SCALED_W + 17;
  localparam integer POST_SHIFT = 22;
  localparam integer GUARD_W = 8;
  localparam integer LIMIT_W = `CNR_PHASE_W + 1;
  localparam integer WIDE = 40;

  // es/n0 class: rails to their top bits, energies at MAX_PREAMBLE 256 with saturated samples
  localparam integer SEGMENT_LOG = 3;
  localparam integer SEGMENTS_MAX = 32;
  localparam integer CLASS_SHIFT = 6;
  localparam integer CENTRE_W = SW - CLASS_SHIFT;
  localparam integer CENTRE_SQ_W = 2 * CENTRE_W - 1;
  localparam integer ENERGY_TERM_W = CENTRE_SQ_W + 1;
  localparam integer ENERGY_W = ENERGY_TERM_W + SEGMENT_LOG + $clog2(SEGMENTS_MAX);
  localparam integer PEAK_W = SUM_W - CLASS_SHIFT;
  localparam integer PEAK_SQ_W = 2 * (SW - 1 + SEGMENT_LOG - CLASS_SHIFT) + 1;
  localparam integer COHERENT_TERM_W = PEAK_SQ_W + 1;
  localparam integer COHERENT_W = COHERENT_TERM_W + $clog2(SEGMENTS_MAX);
  localparam integer RATIO_W = ((COHERENT_W > ENERGY_W + 3) ? COHERENT_W : ENERGY_W + 3) + 1;
  localparam integer CLASSES = 12;
  localparam integer THRESHOLD_W = 11;
  localparam integer RATIO_SHIFT = 6;
  localparam integer CHUNK_W = 11;
  localparam integer TOP_W = RATIO_W - 2 * CHUNK_W;
  localparam integer PART_W = CHUNK_W + THRESHOLD_W + 1;
  localparam integer CARRY_W = PART_W - CHUNK_W;
  localparam integer TOP_SUM_W = TOP_W + THRESHOLD_W + 1;
  localparam integer CLASS_W = `CNR_CLASS_W;

  // round(64 x 10^(i / 10)) for i = 3 to 14, lowest first
  localparam [CLASSES*THRESHOLD_W-1:0] THRESHOLDS = {
    11'd1608,
    11'd1277,
    11'd1014,
    11'd806,
    11'd640,
    11'd508,
    11'd404,
    11'd321,
    11'd255,
    11'd202,
    11'd161,
    11'd128
  };

  // pipeline stages, cycles after the timing record
  localparam integer SEGMENT_READ_STAGE = 1;
  localparam integer SEGMENT_WRITE_STAGE = 3;
  localparam integer ANGLE_STAGE = SEGMENT_WRITE_STAGE + STEPS + 1;
  localparam integer SLOPE_READ_STAGE = ANGLE_STAGE - 1;
  localparam integer SLOPE_WRITE_STAGE = ANGLE_STAGE + 3;
  localparam integer CLASS_READ_STAGE = 4;
  localparam integer CLASS_WRITE_STAGE = CLASS_READ_STAGE + 2;
  localparam integer TOP_STAGE = CLASS_WRITE_STAGE + 3;
  localparam integer CLASS_STAGE = TOP_STAGE + 2;

  generate
    if (SEGMENT_WRITE_STAGE - SEGMENT_READ_STAGE > `CNR_LOOP_SPAN ||
        SLOPE_WRITE_STAGE - SLOPE_READ_STAGE > `CNR_LOOP_SPAN ||
        CLASS_WRITE_STAGE - CLASS_READ_STAGE > `CNR_LOOP_SPAN ||
        CLASS_STAGE > SLOPE_WRITE_STAGE ||
        OUT_STAGE != SLOPE_WRITE_STAGE + 3) begin : g_bad_loop
      cnr_elab_error_carrier_fine_span u_error ();
    end
  endgenerate

  // segment context: running sum of x conj(a), symbols in the segment, segments closed
  localparam integer G_RE = 0;
  localparam integer G_IM = G_RE + SUM_W;
  localparam integer G_COUNT = G_IM + SUM_W;
  localparam integer G_SEG = G_COUNT + 3;
  localparam integer G_W = G_SEG + SEG_W;

  // slope context: angle of the last segment and the two running sums of the increments
  localparam integer P_ANGLE = 0;
  localparam integer P_LINE = P_ANGLE + ANGLE_W;
  localparam integer P_SLOPE = P_LINE + LINE_W;
  localparam integer P_W = P_SLOPE + SLOPE_W;

  // class context: preamble energy E and segment energy C
  localparam integer Q_ENERGY = 0;
  localparam integer Q_COHERENT = Q_ENERGY + ENERGY_W;
  localparam integer Q_W = Q_COHERENT + COHERENT_W;

  integer k;

  // record head beside the estimate
  reg valid_pipe[2:SLOPE_WRITE_STAGE-1];
  reg [CTX_AW-1:0] ctx_pipe[2:SLOPE_WRITE_STAGE-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 2; k < SLOPE_WRITE_STAGE; k = k + 1) begin
        valid_pipe[k] <= 1'b0;
      end
    end else begin
      valid_pipe[2] <= valid;
      for (k = 3; k < SLOPE_WRITE_STAGE; k = k + 1) begin
        valid_pipe[k] <= valid_pipe[k-1];
      end
    end
  end

  always @(posedge clk) begin
    ctx_pipe[2] <= ctx;
    for (k = 3; k < SLOPE_WRITE_STAGE; k = k + 1) begin
      ctx_pipe[k] <= ctx_pipe[k-1];
    end
  end

  // stage 2: segment sums, the symbol of a launch record still counted for the ending burst
  wire        [   G_W-1:0] segment_rd;
  wire        [       2:0] count = segment_rd[G_COUNT+:3];
  wire        [ SEG_W-1:0] segment = segment_rd[G_SEG+:SEG_W];
  wire signed [      SW:0] term_re = known ? -$signed({x_i[SW-1], x_i}) : $signed({x_i[SW-1], x_i});
  wire signed [      SW:0] term_im = known ? -$signed({x_q[SW-1], x_q}) : $signed({x_q[SW-1], x_q});
  wire        [ SUM_W-1:0] held_re = (count == 3'd0) ? {SUM_W{1'b0}} : segment_rd[G_RE+:SUM_W];
  wire        [ SUM_W-1:0] held_im = (count == 3'd0) ? {SUM_W{1'b0}} : segment_rd[G_IM+:SUM_W];
  wire        [ SUM_W-1:0] sum_re = held_re + {{(SUM_W - SW - 1) {term_re[SW]}}, term_re};
  wire        [ SUM_W-1:0] sum_im = held_im + {{(SUM_W - SW - 1) {term_im[SW]}}, term_im};
  wire                     close = preamble && count == 3'd7;

  reg         [   G_W-1:0] segment_next;
  reg                      segment_wr_en_reg;
  reg         [CTX_AW-1:0] segment_wr_ctx_reg;
  reg         [   G_W-1:0] segment_wr_reg;
  reg         [ SUM_W-1:0] sum_re_reg;
  reg         [ SUM_W-1:0] sum_im_reg;

  always @(*) begin
    segment_next = segment_rd;
    if (preamble) begin
      segment_next[G_RE+:SUM_W] = sum_re;
      segment_next[G_IM+:SUM_W] = sum_im;
      segment_next[G_COUNT+:3]  = count + 3'd1;
      if (close) begin
        segment_next[G_SEG+:SEG_W] = segment + 1'b1;
      end
    end
    if (launch) begin
      segment_next = {G_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_wr_en_reg <= 1'b0;
    end else begin
      segment_wr_en_reg <= valid_pipe[2] && (preamble || launch);
    end
  end

  always @(posedge clk) begin
    segment_wr_ctx_reg <= ctx_pipe[2];
    segment_wr_reg     <= segment_next;
    sum_re_reg         <= sum_re;
    sum_im_reg         <= sum_im;
  end

  cnr_context_ram #(
      .WIDTH       (G_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_segment_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (valid),
      .rd_carrier(ctx),
      .rd_data   (segment_rd),
      .wr_en     (segment_wr_en_reg),
      .wr_carrier(segment_wr_ctx_reg),
      .wr_data   (segment_wr_reg)
  );

  // segment index and labels beside the arctangent
  reg             close_pipe  [3:SLOPE_WRITE_STAGE-1];
  reg             launch_pipe [3:SLOPE_WRITE_STAGE-1];
  reg [SEG_W-1:0] segment_pipe[  3:SLOPE_WRITE_STAGE];

  always @(posedge clk) begin
    close_pipe[3]   <= close;
    launch_pipe[3]  <= launch;
    segment_pipe[3] <= segment;
    for (k = 4; k < SLOPE_WRITE_STAGE; k = k + 1) begin
      close_pipe[k]  <= close_pipe[k-1];
      launch_pipe[k] <= launch_pipe[k-1];
    end
    for (k = 4; k <= SLOPE_WRITE_STAGE; k = k + 1) begin
      segment_pipe[k] <= segment_pipe[k-1];
    end
  end

  // stage 2: centre sample of a preamble symbol, each rail taken to its top bits
  reg signed [CENTRE_W-1:0] centre_re_reg;
  reg signed [CENTRE_W-1:0] centre_im_reg;
  reg preamble_pipe[3:CLASS_WRITE_STAGE-1];

  always @(posedge clk) begin
    centre_re_reg <= preamble ? x_i[SW-1:CLASS_SHIFT] : {CENTRE_W{1'b0}};
    centre_im_reg <= preamble ? x_q[SW-1:CLASS_SHIFT] : {CENTRE_W{1'b0}};
    preamble_pipe[3] <= preamble;
    for (k = 4; k < CLASS_WRITE_STAGE; k = k + 1) begin
      preamble_pipe[k] <= preamble_pipe[k-1];
    end
  end

  // stage 3: squares of the centre sample and of the segment sum as closed. They are at most
  // 2^(CENTRE_SQ_W - 1) and 2^(PEAK_SQ_W - 1), so the bits above are dropped
  wire signed [PEAK_W-1:0] peak_re = sum_re_reg[SUM_W-1:CLASS_SHIFT];
  wire signed [PEAK_W-1:0] peak_im = sum_im_reg[SUM_W-1:CLASS_SHIFT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*CENTRE_W-1:0] centre_re_square = centre_re_reg * centre_re_reg;
  wire signed [2*CENTRE_W-1:0] centre_im_square = centre_im_reg * centre_im_reg;
  wire signed [2*PEAK_W-1:0] peak_re_square = peak_re * peak_re;
  wire signed [2*PEAK_W-1:0] peak_im_square = peak_im * peak_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CENTRE_SQ_W-1:0] centre_re_square_reg;
  reg [CENTRE_SQ_W-1:0] centre_im_square_reg;
  reg [PEAK_SQ_W-1:0] peak_re_square_reg;
  reg [PEAK_SQ_W-1:0] peak_im_square_reg;

  always @(posedge clk) begin
    centre_re_square_reg <= centre_re_square[CENTRE_SQ_W-1:0];
    centre_im_square_reg <= centre_im_square[CENTRE_SQ_W-1:0];
    peak_re_square_reg   <= peak_re_square[PEAK_SQ_W-1:0];
    peak_im_square_reg   <= peak_im_square[PEAK_SQ_W-1:0];
  end

  // stage 4: the record's terms of E and C
  reg [  ENERGY_TERM_W-1:0] energy_term_reg;
  reg [COHERENT_TERM_W-1:0] coherent_term_reg;

  always @(posedge clk) begin
    energy_term_reg <= {1'b0, centre_re_square_reg} + {1'b0, centre_im_square_reg};
    if (close_pipe[CLASS_READ_STAGE]) begin
      coherent_term_reg <= {1'b0, peak_re_square_reg} + {1'b0, peak_im_square_reg};
    end else begin
      coherent_term_reg <= {COHERENT_TERM_W{1'b0}};
    end
  end

  // stage 5: E and C with this record's terms, as though its segment were the last. A launch clears the
  // context for the next burst at the write, after the ending burst's sums have been taken
  wire [Q_W-1:0] class_rd;
  wire [ENERGY_W-1:0] energy_sum = class_rd[Q_ENERGY+:ENERGY_W] +
      {{(ENERGY_W - ENERGY_TERM_W) {1'b0}}, energy_term_reg};
  wire [COHERENT_W-1:0] coherent_sum = class_rd[Q_COHERENT+:COHERENT_W] +
      {{(COHERENT_W - COHERENT_TERM_W) {1'b0}}, coherent_term_reg};

  reg class_wr_en_reg;
  reg class_clear_reg;
  reg [CTX_AW-1:0] class_wr_ctx_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [COHERENT_W-1:0] coherent_reg;
  wire [Q_W-1:0] class_wr = class_clear_reg ? {Q_W{1'b0}} : {coherent_reg, energy_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      class_wr_en_reg <= 1'b0;
    end else begin
      class_wr_en_reg <= valid_pipe[CLASS_WRITE_STAGE-1] &&
          (preamble_pipe[CLASS_WRITE_STAGE-1] || launch_pipe[CLASS_WRITE_STAGE-1]);
    end
  end

  always @(posedge clk) begin
    class_clear_reg  <= launch_pipe[CLASS_WRITE_STAGE-1];
    class_wr_ctx_reg <= ctx_pipe[CLASS_WRITE_STAGE-1];
    energy_reg       <= energy_sum;
    coherent_reg     <= coherent_sum;
  end

  cnr_context_ram #(
      .WIDTH       (Q_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_class_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (valid_pipe[CLASS_READ_STAGE]),
      .rd_carrier(ctx_pipe[CLASS_READ_STAGE]),
      .rd_data   (class_rd),
      .wr_en     (class_wr_en_reg),
      .wr_carrier(class_wr_ctx_reg),
      .wr_data   (class_wr)
  );

  // stage 6: s = C - E and n = 8 E - C
  wire signed [RATIO_W-1:0] coherent_wide = {{(RATIO_W - COHERENT_W) {1'b0}}, coherent_reg};
  wire signed [RATIO_W-1:0] energy_wide = {{(RATIO_W - ENERGY_W) {1'b0}}, energy_reg};
  wire signed [RATIO_W-1:0] energy_eight = {{(RATIO_W - ENERGY_W - 3) {1'b0}}, energy_reg, 3'b000};
  reg signed  [RATIO_W-1:0] signal_reg;
  reg signed  [RATIO_W-1:0] noise_reg;

  always @(posedge clk) begin
    signal_reg <= coherent_wide - energy_wide;
    noise_reg  <= energy_eight - coherent_wide;
  end

  // stages 7 to 9: 64 s >= T n for each threshold, with s and n cut into chunks of CHUNK_W bits, lowest
  // first. Each chunk passes floor(partial sum / 2^CHUNK_W) to the next, and the sign of the top chunk's
  // sum is the sign of 64 s - T n, because the remainders below it are never negative
  wire signed [PART_W-1:0] signal_low = {
    {(PART_W - CHUNK_W - RATIO_SHIFT) {1'b0}}, signal_reg[CHUNK_W-1:0], {RATIO_SHIFT{1'b0}}
  };
  wire signed [CHUNK_W:0] noise_low = {1'b0, noise_reg[CHUNK_W-1:0]};
  reg [CHUNK_W-1:0] signal_mid_reg;
  reg [CHUNK_W-1:0] noise_mid_reg;
  wire signed [PART_W-1:0] signal_mid = {
    {(PART_W - CHUNK_W - RATIO_SHIFT) {1'b0}}, signal_mid_reg, {RATIO_SHIFT{1'b0}}
  };
  wire signed [CHUNK_W:0] noise_mid = {1'b0, noise_mid_reg};
  reg signed [TOP_W-1:0] signal_top_pipe[TOP_STAGE-1:TOP_STAGE];
  reg signed [TOP_W-1:0] noise_top_pipe[TOP_STAGE-1:TOP_STAGE];
  wire signed [TOP_SUM_W-1:0] signal_top = {
    {(TOP_SUM_W - TOP_W - RATIO_SHIFT) {signal_top_pipe[TOP_STAGE][TOP_W-1]}},
    signal_top_pipe[TOP_STAGE],
    {RATIO_SHIFT{1'b0}}
  };
  wire [CLASSES-1:0] above;
  reg [CLASSES-1:0] above_reg;

  always @(posedge clk) begin
    signal_mid_reg               <= signal_reg[2*CHUNK_W-1:CHUNK_W];
    noise_mid_reg                <= noise_reg[2*CHUNK_W-1:CHUNK_W];
    signal_top_pipe[TOP_STAGE-1] <= signal_reg[RATIO_W-1:2*CHUNK_W];
    noise_top_pipe[TOP_STAGE-1]  <= noise_reg[RATIO_W-1:2*CHUNK_W];
    signal_top_pipe[TOP_STAGE]   <= signal_top_pipe[TOP_STAGE-1];
    noise_top_pipe[TOP_STAGE]    <= noise_top_pipe[TOP_STAGE-1];
    above_reg                    <= above;
  end

  genvar t;
  generate
    for (t = 0; t < CLASSES; t = t + 1) begin : g_threshold
      localparam signed [THRESHOLD_W:0] THRESHOLD = {1'b0, THRESHOLDS[t*THRESHOLD_W+:THRESHOLD_W]};

      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ PART_W-1:0] low = signal_low - THRESHOLD * noise_low;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed  [CARRY_W-1:0] carry_low_reg;

      always @(posedge clk) begin
        carry_low_reg <= low[PART_W-1:CHUNK_W];
      end

      wire signed [PART_W-1:0] carry_low = {
        {(PART_W - CARRY_W) {carry_low_reg[CARRY_W-1]}}, carry_low_reg
      };
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PART_W-1:0] mid = signal_mid - THRESHOLD * noise_mid + carry_low;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [CARRY_W-1:0] carry_mid_reg;

      always @(posedge clk) begin
        carry_mid_reg <= mid[PART_W-1:CHUNK_W];
      end

      wire signed [TOP_SUM_W-1:0] carry_mid = {
        {(TOP_SUM_W - CARRY_W) {carry_mid_reg[CARRY_W-1]}}, carry_mid_reg
      };
      wire signed [TOP_SUM_W-1:0] top = signal_top - THRESHOLD * noise_top_pipe[TOP_STAGE] + carry_mid;

      assign above[t] = !top[TOP_SUM_W-1];
    end
  endgenerate

  // stage 10: the class q, the number of thresholds reached
  reg [CLASS_W-1:0] class_count;
  reg [CLASS_W-1:0] class_pipe[CLASS_STAGE:SLOPE_WRITE_STAGE];

  integer c;

  always @(*) begin
    class_count = {CLASS_W{1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      class_count = class_count + {{(CLASS_W - 1) {1'b0}}, above_reg[c]};
    end
  end

  always @(posedge clk) begin
    class_pipe[CLASS_STAGE] <= class_count;
    for (k = CLASS_STAGE + 1; k <= SLOPE_WRITE_STAGE; k = k + 1) begin
      class_pipe[k] <= class_pipe[k-1];
    end
  end

  assign segment_hold = segment_pipe[SLOPE_WRITE_STAGE];
  assign class_hold   = class_pipe[SLOPE_WRITE_STAGE];

  // stages 3 to 15: angle of the segment sum
  wire [ANGLE_W-1:0] angle;

  cnr_carrier_cordic #(
      .IN_W   (SUM_W),
      .WIDTH  (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .STEPS  (STEPS)
  ) u_cordic (
      .clk  (clk),
      .in_re(sum_re_reg),
      .in_im(sum_im_reg),
      .angle(angle)
  );

  // stage 16: increment from the last segment, wrapped to half a turn
  wire [P_W-1:0] slope_rd;
  reg [ANGLE_W-1:0] step_reg;
  reg [ANGLE_W-1:0] angle_pipe[ANGLE_STAGE+1:SLOPE_WRITE_STAGE-1];
  reg [P_W-1:0] slope_pipe[ANGLE_STAGE+1:SLOPE_WRITE_STAGE-1];

  always @(posedge clk) begin
    step_reg <= angle - slope_rd[P_ANGLE+:ANGLE_W];
    angle_pipe[ANGLE_STAGE+1] <= angle;
    slope_pipe[ANGLE_STAGE+1] <= slope_rd;
    for (k = ANGLE_STAGE + 2; k < SLOPE_WRITE_STAGE; k = k + 1) begin
      angle_pipe[k] <= angle_pipe[k-1];
      slope_pipe[k] <= slope_pipe[k-1];
    end
  end

  // stage 17: increment times the segment index, and the two running sums added ahead of it, so that
  // stage 18 has no three-operand add. The slope adds of stages 17 and 18 are split in halves with the
  // upper half formed for both carries, because the whole block's synthesis built them as ripple chains
  // that missed the clock
  wire signed [LINE_W-1:0] line17 = slope_pipe[ANGLE_STAGE+1][P_LINE+:LINE_W];
  wire signed [SLOPE_W-1:0] slope_sum17 = slope_pipe[ANGLE_STAGE+1][P_SLOPE+:SLOPE_W];
  wire [SLOPE_W-1:0] line17_wide = {{(SLOPE_W - LINE_W) {line17[LINE_W-1]}}, line17};
  wire [SLOPE_LOW_W:0] base_low = {1'b0, slope_sum17[SLOPE_LOW_W-1:0]} +
      {1'b0, line17_wide[SLOPE_LOW_W-1:0]};
  wire [SLOPE_HIGH_W-1:0] base_high = slope_sum17[SLOPE_W-1:SLOPE_LOW_W] +
      line17_wide[SLOPE_W-1:SLOPE_LOW_W];
  wire [SLOPE_HIGH_W-1:0] base_high_carry = slope_sum17[SLOPE_W-1:SLOPE_LOW_W] +
      line17_wide[SLOPE_W-1:SLOPE_LOW_W] + 1'b1;
  reg signed [TERM_W-1:0] term_reg;
  reg signed [SLOPE_W-1:0] base_reg;

  always @(posedge clk) begin
    term_reg <= $signed(step_reg) * $signed({1'b0, segment_pipe[ANGLE_STAGE+1]});
    base_reg <= {base_low[SLOPE_LOW_W] ? base_high_carry : base_high, base_low[SLOPE_LOW_W-1:0]};
  end

  // stage 18: the running sums. line_j = line_(j-1) + j d_j and slope_j = slope_(j-1) + line_j give
  // slope_(J-1) = sum j (J - j) d_j without knowing J, and a first segment adds nothing since j = 0
  wire [P_W-1:0] slope18 = slope_pipe[SLOPE_WRITE_STAGE-1];
  wire signed [LINE_W-1:0] line18 = slope18[P_LINE+:LINE_W];
  wire signed [LINE_W-1:0] term_wide = {{(LINE_W - TERM_W) {term_reg[TERM_W-1]}}, term_reg};
  wire signed [LINE_W-1:0] line_next = line18 + term_wide;
  wire [SLOPE_W-1:0] term_slope = {{(SLOPE_W - LINE_W) {term_wide[LINE_W-1]}}, term_wide};
  wire [SLOPE_LOW_W:0] slope_low = {1'b0, base_reg[SLOPE_LOW_W-1:0]} +
      {1'b0, term_slope[SLOPE_LOW_W-1:0]};
  wire [SLOPE_HIGH_W-1:0] slope_high = base_reg[SLOPE_W-1:SLOPE_LOW_W] +
      term_slope[SLOPE_W-1:SLOPE_LOW_W];
  wire [SLOPE_HIGH_W-1:0] slope_high_carry = base_reg[SLOPE_W-1:SLOPE_LOW_W] +
      term_slope[SLOPE_W-1:SLOPE_LOW_W] + 1'b1;
  wire signed [SLOPE_W-1:0] slope_next = {
    slope_low[SLOPE_LOW_W] ? slope_high_carry : slope_high, slope_low[SLOPE_LOW_W-1:0]
  };

  reg [P_W-1:0] slope_wr_next;
  reg slope_wr_en_reg;
  reg [CTX_AW-1:0] slope_wr_ctx_reg;
  reg [P_W-1:0] slope_wr_reg;
  reg signed [SLOPE_W-1:0] slope_reg;

  always @(*) begin
    slope_wr_next = slope18;
    if (close_pipe[SLOPE_WRITE_STAGE-1]) begin
      slope_wr_next[P_ANGLE+:ANGLE_W] = angle_pipe[SLOPE_WRITE_STAGE-1];
      slope_wr_next[P_LINE+:LINE_W]   = line_next;
      slope_wr_next[P_SLOPE+:SLOPE_W] = slope_next;
    end
    if (launch_pipe[SLOPE_WRITE_STAGE-1]) begin
      slope_wr_next = {P_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slope_wr_en_reg <= 1'b0;
    end else begin
      slope_wr_en_reg <= valid_pipe[SLOPE_WRITE_STAGE-1] &&
          (close_pipe[SLOPE_WRITE_STAGE-1] || launch_pipe[SLOPE_WRITE_STAGE-1]);
    end
  end

  always @(posedge clk) begin
    slope_wr_ctx_reg <= ctx_pipe[SLOPE_WRITE_STAGE-1];
    slope_wr_reg     <= slope_wr_next;
    slope_reg        <= slope_next;
  end

  cnr_context_ram #(
      .WIDTH       (P_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_AW)
  ) u_slope_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (valid_pipe[SLOPE_READ_STAGE]),
      .rd_carrier(ctx_pipe[SLOPE_READ_STAGE]),
      .rd_data   (slope_rd),
      .wr_en     (slope_wr_en_reg),
      .wr_carrier(slope_wr_ctx_reg),
      .wr_data   (slope_wr_reg)
  );

  // stages 19 to 21: scale by 1 / (64 W(J)) of J = j + 1 segments, taken as though the segment that
  // just closed were the last
  reg [19:0] fine_word;

  always @(*) begin
    case (segment_pipe[SLOPE_WRITE_STAGE])
      `include "cnr_carrier_fine_table.vh"
      default: fine_word = 20'd0;
    endcase
  end

  reg signed  [ SCALED_W-1:0] scaled_reg;
  reg         [         15:0] mantissa_reg;
  reg signed  [PRODUCT_W-1:0] product_reg;
  // the pre-shift leaves at most SCALED_W significant bits, so the bits above them are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  SLOPE_W-1:0] slope_shifted = slope_reg >>> fine_word[19:16];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    scaled_reg   <= slope_shifted[SCALED_W-1:0];
    mantissa_reg <= fine_word[15:0];
    product_reg  <= scaled_reg * $signed({1'b0, mantissa_reg}) + (1 <<< (POST_SHIFT - 1));
  end

  // stages 19 and 20: capture limit less the guard of J = j + 1 segments and class q. A CAPTURE below
  // the guard passes no burst. Its borrow is kept as a flag beside the limit, so that the compare's
  // operands stay as wide as before and its depth does not grow
  wire [SEG_W+CLASS_W-1:0] guard_index = {
    segment_pipe[SLOPE_WRITE_STAGE], class_pipe[SLOPE_WRITE_STAGE]
  };
  reg [GUARD_W-1:0] guard;

  always @(*) begin
    case (guard_index)
      `include "cnr_carrier_guard_table.vh"
      default: guard = {GUARD_W{1'b0}};
    endcase
  end

  reg [GUARD_W-1:0] guard_reg;
  reg [`CNR_PHASE_W-1:0] limit_reg;
  reg below_guard_reg;
  wire [LIMIT_W-1:0] limit_next = {1'b0, cfg_capture_limit} - {{(LIMIT_W - GUARD_W) {1'b0}}, guard_reg};

  always @(posedge clk) begin
    guard_reg       <= guard;
    limit_reg       <= limit_next[`CNR_PHASE_W-1:0];
    below_guard_reg <= limit_next[LIMIT_W-1];
  end

  wire [`CNR_PHASE_W-1:0] fine21 = {
    {(`CNR_PHASE_W - PRODUCT_W + POST_SHIFT) {product_reg[PRODUCT_W-1]}},
    product_reg[PRODUCT_W-1:POST_SHIFT]
  };

  // stage 14 on: the checks' inputs beside the estimate. A lock in the second half of the preamble,
  // fewer than L / 2 = 4 J symbols from the lock to the end, both counted, needs the coarse estimate
  // within CAPTURE as well, because the loop then pulled in over most of the preamble
  reg [`CNR_PHASE_W-1:0] coarse_pipe[15:OUT_STAGE-1];
  reg late_pipe[15:OUT_STAGE-1];
  reg lock_pipe[15:OUT_STAGE];

  always @(posedge clk) begin
    coarse_pipe[15] <= coarse;
    late_pipe[15]   <= lock_n <= {{(LOCK_N_W - 2 - SEG_W) {1'b0}}, segment_pipe[14], 2'b11};
    lock_pipe[15]   <= locked;
    for (k = 16; k < OUT_STAGE; k = k + 1) begin
      coarse_pipe[k] <= coarse_pipe[k-1];
      late_pipe[k]   <= late_pipe[k-1];
    end
    for (k = 16; k <= OUT_STAGE; k = k + 1) begin
      lock_pipe[k] <= lock_pipe[k-1];
    end
  end

  assign lock_pass = lock_pipe[OUT_STAGE];

  // stage 21: capture range
  wire signed [WIDE-1:0] coarse_wide = $signed(
      {{(WIDE - `CNR_PHASE_W) {coarse_pipe[OUT_STAGE-1][`CNR_PHASE_W-1]}}, coarse_pipe[OUT_STAGE-1]}
  );
  wire signed [WIDE-1:0] fine_wide = $signed(
      {{(WIDE - `CNR_PHASE_W) {fine21[`CNR_PHASE_W-1]}}, fine21}
  );
  wire signed [WIDE-1:0] limit_wide = $signed({{(WIDE - `CNR_PHASE_W) {1'b0}}, limit_reg});
  wire signed [WIDE-1:0] capture_wide = $signed(
      {{(WIDE - `CNR_PHASE_W) {1'b0}}, cfg_capture_limit}
  );
  wire signed [WIDE-1:0] total_hi = coarse_wide + fine_wide - limit_wide;
  wire signed [WIDE-1:0] total_lo = coarse_wide + fine_wide + limit_wide;
  wire sum_pass = !below_guard_reg && total_hi <= 0 && total_lo >= 0;
  wire coarse_pass = coarse_wide <= capture_wide && coarse_wide + capture_wide >= 0;

  always @(posedge clk) begin
    freq_pass <= sum_pass && (!late_pipe[OUT_STAGE-1] || coarse_pass);
    fine      <= fine21;
  end

endmodule
