`include "cnr_defs.vh"

module cnr_carrier_loop #(
    parameter integer THETA_W  = 24,
    parameter integer FREQ_W   = 24,
    parameter integer LOCK_N_W = 9,
    parameter integer AMB_W    = 24,
    parameter integer PIL_W    = 18,
    parameter integer ERR_W    = 17,
    parameter integer LOOP_W   = 168
) (
    input wire clk,

    // registers
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk,
    input wire [               15:0] cfg_cr_lock_thr,

    // stage 10: context and pilot and preamble sums
    input wire [LOOP_W-1:0] loop_state,
    input wire [ PIL_W-1:0] block_re,
    input wire [ PIL_W-1:0] block_im,
    input wire [ AMB_W-1:0] amb_re,
    input wire [ AMB_W-1:0] amb_im,

    // stage 11: detector
    input wire signed [      ERR_W-1:0] err,
    input wire        [            2:0] block_position,
    input wire        [            2:0] amb_position,
    input wire                          sym11,
    input wire        [`CNR_KIND_W-1:0] kind11,

    // stage 12
    input wire               sym12,
    input wire [THETA_W-1:0] theta,
    input wire [   FREQ_W:0] freq_load_rd,

    // stage 13
    input wire                    sym13,
    input wire [ `CNR_KIND_W-1:0] kind13,
    input wire [  `CNR_MOD_W-1:0] mod13,
    input wire                    launch,
    input wire                    coarse_valid,
    input wire [`CNR_PHASE_W-1:0] coarse,

    // stage 13 results
    output reg  [     LOOP_W-1:0] loop_next,
    output reg  [    THETA_W-1:0] theta_next,
    output reg  [`CNR_SLIP_W-1:0] slips_next,
    output wire [            2:0] amb_position13,
    output wire                   freq_used,
    output wire                   lock_flag
);

  `include "cnr_carrier_ctx.vh"

  localparam integer WIDE = 40;
  localparam integer STEP_W = 28;

  // lock metric word, as the context lays it out
  localparam integer METRIC_W = 16;

  generate
    if (LOOP_W != M_W) begin : g_bad_width
      cnr_elab_error_carrier_loop_width u_error ();
    end
    if (M_GEAR - M_LOCKM != METRIC_W) begin : g_bad_metric
      cnr_elab_error_carrier_loop_metric u_error ();
    end
  endgenerate

  // saturation limits of the loop words
  localparam signed [WIDE-1:0] STEP_MAX = (1 <<< (STEP_W - 1)) - 1;
  localparam signed [WIDE-1:0] STEP_MIN = -(1 <<< (STEP_W - 1));
  localparam signed [WIDE-1:0] FREQ_MAX = (1 <<< (FREQ_W - 1)) - 1;
  localparam signed [WIDE-1:0] FREQ_MIN = -(1 <<< (FREQ_W - 1));
  localparam signed [WIDE-1:0] METRIC_MAX = (1 <<< METRIC_W) - 1;

  function [STEP_W-1:0] sat_step;
    input signed [WIDE-1:0] value;
    begin
      if (value > STEP_MAX) begin
        sat_step = STEP_MAX[STEP_W-1:0];
      end else if (value < STEP_MIN) begin
        sat_step = STEP_MIN[STEP_W-1:0];
      end else begin
        sat_step = value[STEP_W-1:0];
      end
    end
  endfunction

  function [METRIC_W-1:0] sat_metric;
    input signed [WIDE-1:0] value;
    begin
      if (value > METRIC_MAX) begin
        sat_metric = METRIC_MAX[METRIC_W-1:0];
      end else if (value < 0) begin
        sat_metric = {METRIC_W{1'b0}};
      end else begin
        sat_metric = value[METRIC_W-1:0];
      end
    end
  endfunction


  integer             k;

  // context and sums beside the loop
  reg     [  M_W-1:0] loop_pipe        [11:13];
  reg     [PIL_W-1:0] block_re_pipe_reg[11:13];
  reg     [PIL_W-1:0] block_im_pipe_reg[11:13];
  reg     [AMB_W-1:0] amb_re_pipe_reg  [11:13];
  reg     [AMB_W-1:0] amb_im_pipe_reg  [11:13];

  always @(posedge clk) begin
    loop_pipe[11] <= loop_state;
    block_re_pipe_reg[11] <= block_re;
    block_im_pipe_reg[11] <= block_im;
    amb_re_pipe_reg[11] <= amb_re;
    amb_im_pipe_reg[11] <= amb_im;
    for (k = 12; k <= 13; k = k + 1) begin
      loop_pipe[k] <= loop_pipe[k-1];
      block_re_pipe_reg[k] <= block_re_pipe_reg[k-1];
      block_im_pipe_reg[k] <= block_im_pipe_reg[k-1];
      amb_re_pipe_reg[k] <= amb_re_pipe_reg[k-1];
      amb_im_pipe_reg[k] <= amb_im_pipe_reg[k-1];
    end
  end

  // stage 11: loop gains, slip test
  wire       [ M_W-1:0] loop11 = loop_pipe[11];
  wire                  pilot11 = kind11 == `CNR_KIND_PILOT;
  wire       [     2:0] count11 = loop11[M_NPIL+:3];
  wire       [     2:0] count11_next = (count11 == 3'd7) ? 3'd7 : count11 + 3'd1;

  reg signed [WIDE-1:0] kp_err_reg;
  reg signed [WIDE-1:0] ki_err_reg;
  reg signed [WIDE-1:0] err_sq_reg;
  reg                   slip_reg;
  reg                   seed_reg;
  reg                   seed13_reg;
  reg        [     2:0] block_position_reg;
  reg        [     2:0] amb_position_reg;
  reg        [     2:0] count12_reg;
  reg                   slip;

  // averaged over two pilots, or the same sector at two blocks in a row
  always @(*) begin
    slip = 1'b0;
    if (pilot11 && block_position != 3'd0) begin
      if (count11_next >= 3'd2) begin
        slip = 1'b1;
      end else if (loop11[M_PREVV] && loop11[M_PREVP+:3] == block_position) begin
        slip = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    kp_err_reg <= $signed({1'b0, loop11[M_GEAR] ? cfg_cr_kp_trk : cfg_cr_kp_acq}) * err;
    ki_err_reg <= $signed({1'b0, loop11[M_GEAR] ? cfg_cr_ki_trk : cfg_cr_ki_acq}) * err;
    err_sq_reg <= err * err;
    slip_reg <= slip;
    seed_reg <= !loop11[M_SEEDED] && sym11 && kind11 == `CNR_KIND_PREAMBLE;
    block_position_reg <= block_position;
    amb_position_reg <= amb_position;
    count12_reg <= count11_next;
  end

  // stage 12: loop filter
  wire [FREQ_W-1:0] freq12 = loop_pipe[12][M_FREQ+:FREQ_W];
  wire [METRIC_W-1:0] metric12 = loop_pipe[12][M_LOCKM+:METRIC_W];

  // the step saturates as a 28-bit turn, of which the phase keeps the low 24 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [STEP_W-1:0] step;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [WIDE-1:0] freq_value;
  reg [METRIC_W-1:0] lock_value;
  reg signed [WIDE-1:0] err_sq_q16;
  reg [THETA_W-1:0] theta_reg;
  reg [FREQ_W-1:0] freq_reg;
  reg [METRIC_W-1:0] lock_metric_reg;
  reg slip13_reg;
  reg [2:0] block_position13_reg;
  reg [2:0] amb_position13_reg;
  reg [2:0] count13_reg;
  reg freq_used_reg;

  // the fine frequency replaces the loop frequency at the first payload symbol
  wire freq_load = freq_load_rd[FREQ_W];
  wire [FREQ_W-1:0] loop_freq = freq_load ? freq_load_rd[FREQ_W-1:0] : freq12;

  always @(*) begin
    step = sat_step(
      $signed(
          {{(WIDE - FREQ_W) {loop_freq[FREQ_W-1]}}, loop_freq}) +
        (kp_err_reg >>> 4) + (ki_err_reg >>> 12)
    );
    freq_value = $signed({{(WIDE - FREQ_W) {loop_freq[FREQ_W-1]}}, loop_freq}) +
        (ki_err_reg >>> 12);
    err_sq_q16 = err_sq_reg >>> 8;
    if (err_sq_q16 > METRIC_MAX) begin
      err_sq_q16 = METRIC_MAX;
    end
    lock_value = sat_metric(
      $signed(
          {{(WIDE - METRIC_W) {1'b0}}, metric12}
      ) + ((err_sq_q16 - $signed(
          {{(WIDE - METRIC_W) {1'b0}}, metric12})) >>> 3)
    );
  end

  always @(posedge clk) begin
    if (sym12) begin
      theta_reg <= theta + step[THETA_W-1:0];
      freq_reg        <= (freq_value > FREQ_MAX) ? FREQ_MAX[FREQ_W-1:0] :
          ((freq_value < FREQ_MIN) ? FREQ_MIN[FREQ_W-1:0] : freq_value[FREQ_W-1:0]);
      lock_metric_reg <= lock_value;
    end else begin
      theta_reg       <= theta;
      freq_reg        <= loop_freq;
      lock_metric_reg <= metric12;
    end
    slip13_reg           <= slip_reg && sym12;
    seed13_reg           <= seed_reg;
    block_position13_reg <= block_position_reg;
    amb_position13_reg   <= amb_position_reg;
    count13_reg          <= count12_reg;
    freq_used_reg        <= freq_load && sym12;
  end

  // stage 13: snap, lock, ambiguity sum from the first lock
  wire [M_W-1:0] loop13 = loop_pipe[13];
  wire lock_now = lock_metric_reg < cfg_cr_lock_thr;
  wire preamble13 = sym13 && kind13 == `CNR_KIND_PREAMBLE;
  wire amb13 = preamble13 && (loop13[M_GEAR] || lock_now);

  reg [THETA_W-1:0] snap;

  always @(*) begin
    loop_next = loop13;
    snap = {seed13_reg ? amb_position13_reg : block_position13_reg, {(THETA_W - 3) {1'b0}}};
    theta_next = (slip13_reg || seed13_reg) ? theta_reg + snap : theta_reg;
    slips_next = loop13[M_SLIPS+:`CNR_SLIP_W];
    if (slip13_reg && slips_next != {`CNR_SLIP_W{1'b1}}) begin
      slips_next = slips_next + 1'b1;
    end

    loop_next[M_FREQ+:FREQ_W]       = freq_reg;
    loop_next[M_LOCKM+:METRIC_W]    = lock_metric_reg;
    loop_next[M_SLIPS+:`CNR_SLIP_W] = slips_next;
    if (seed13_reg) begin
      loop_next[M_SEEDED] = 1'b1;
    end
    if (sym13) begin
      loop_next[M_LOCKED] = lock_now;
      loop_next[M_GEAR]   = loop13[M_GEAR] || lock_now;
    end

    if (amb13) begin
      loop_next[M_AR+:AMB_W]       = amb_re_pipe_reg[13];
      loop_next[M_AI+:AMB_W]       = amb_im_pipe_reg[13];
      loop_next[M_NLOCK+:LOCK_N_W] = loop13[M_NLOCK+:LOCK_N_W] + 1'b1;
    end

    // pilot blocks: running sum, sector, block history
    if (sym13 && kind13 == `CNR_KIND_PILOT) begin
      loop_next[M_NPIL+:3]   = count13_reg;
      loop_next[M_BR+:PIL_W] = block_re_pipe_reg[13];
      loop_next[M_BI+:PIL_W] = block_im_pipe_reg[13];
      loop_next[M_CURP+:3]   = block_position13_reg;
    end else if (sym13 && loop13[M_NPIL+:3] != 3'd0) begin
      loop_next[M_NPIL+:3]  = 3'd0;
      loop_next[M_PREVV]    = 1'b1;
      loop_next[M_PREVP+:3] = loop13[M_CURP+:3];
    end
    if (slip13_reg) begin
      loop_next[M_NPIL+:3] = 3'd0;
      loop_next[M_PREVV]   = 1'b0;
    end

    // the coarse frequency arrives with the timing launch, which can come a visit before the
    // equalizer's when the ending burst still owes its last symbol
    if (coarse_valid) begin
      loop_next[M_COARSE+:`CNR_PHASE_W] = coarse;
    end

    // launch
    if (launch) begin
      loop_next                         = {M_W{1'b0}};
      theta_next                        = {THETA_W{1'b0}};
      loop_next[M_LOCKM+:METRIC_W]      = {METRIC_W{1'b1}};
      loop_next[M_MOD+:`CNR_MOD_W]      = mod13;
      loop_next[M_COARSE+:`CNR_PHASE_W] = coarse_valid ? coarse : loop13[M_COARSE+:`CNR_PHASE_W];
    end
  end

  // the ending burst's flag, taken before a launch on the same record clears the context
  assign lock_flag = sym13 ? lock_now : loop13[M_LOCKED];
  assign amb_position13 = amb_position13_reg;
  assign freq_used = freq_used_reg;

endmodule
