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
  localparam integer SCALED_W = 19;
  localparam integer PRODUCT_W = SCALED_W + 17;
  localparam integer POST_SHIFT = 22;
  localparam integer GUARD_W = 8;
  localparam integer LIMIT_W = `CNR_PHASE_W + 1;
  localparam integer WIDE = 40;

  // pipeline stages, cycles after the timing record
  localparam integer SEGMENT_READ_STAGE = 1;
  localparam integer SEGMENT_WRITE_STAGE = 3;
  localparam integer ANGLE_STAGE = SEGMENT_WRITE_STAGE + STEPS + 1;
  localparam integer SLOPE_READ_STAGE = ANGLE_STAGE - 1;
  localparam integer SLOPE_WRITE_STAGE = ANGLE_STAGE + 3;

  generate
    if (SEGMENT_WRITE_STAGE - SEGMENT_READ_STAGE > `CNR_LOOP_SPAN ||
        SLOPE_WRITE_STAGE - SLOPE_READ_STAGE > `CNR_LOOP_SPAN ||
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
  // stage 18 has no three-operand add
  wire signed [ LINE_W-1:0] line17 = slope_pipe[ANGLE_STAGE+1][P_LINE+:LINE_W];
  wire signed [SLOPE_W-1:0] slope_sum17 = slope_pipe[ANGLE_STAGE+1][P_SLOPE+:SLOPE_W];
  reg signed  [ TERM_W-1:0] term_reg;
  reg signed  [SLOPE_W-1:0] base_reg;

  always @(posedge clk) begin
    term_reg <= $signed(step_reg) * $signed({1'b0, segment_pipe[ANGLE_STAGE+1]});
    base_reg <= slope_sum17 + {{(SLOPE_W - LINE_W) {line17[LINE_W-1]}}, line17};
  end

  // stage 18: the running sums. line_j = line_(j-1) + j d_j and slope_j = slope_(j-1) + line_j give
  // slope_(J-1) = sum j (J - j) d_j without knowing J, and a first segment adds nothing since j = 0
  wire [P_W-1:0] slope18 = slope_pipe[SLOPE_WRITE_STAGE-1];
  wire signed [LINE_W-1:0] line18 = slope18[P_LINE+:LINE_W];
  wire signed [LINE_W-1:0] term_wide = {{(LINE_W - TERM_W) {term_reg[TERM_W-1]}}, term_reg};
  wire signed [LINE_W-1:0] line_next = line18 + term_wide;
  wire signed [SLOPE_W-1:0] slope_next = base_reg + {{(SLOPE_W - LINE_W) {term_wide[LINE_W-1]}}, term_wide};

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

  // stages 19 and 20: capture limit less the guard of J = j + 1 segments. A CAPTURE below the guard
  // passes no burst. Its borrow is kept as a flag beside the limit, so that the compare's operands stay
  // as wide as before and its depth does not grow
  reg [GUARD_W-1:0] guard;

  always @(*) begin
    case (segment_pipe[SLOPE_WRITE_STAGE])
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
