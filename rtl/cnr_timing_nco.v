`include "cnr_defs.vh"

module cnr_timing_nco #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = `CNR_CAR_W,
    parameter integer PHASE_F = 28,
    parameter integer STEP_W = 27,
    parameter integer MU_W = 15
) (
    input wire clk,
    input wire rst_n,

    // visit, stage 0
    input wire                   in_valid,
    input wire [      CAR_W-1:0] in_carrier,
    input wire                   in_sample_valid,
    input wire                   in_launch,
    input wire [`CNR_FRAC_W-1:0] in_frac,

    // loop filter output, stage 1
    input wire signed [STEP_W-1:0] in_step,

    // strobes, stage 2
    output reg                  out_valid,
    output reg  [    CAR_W-1:0] out_carrier,
    output reg  [          1:0] out_count,
    output reg                  out_first_sym,
    output wire [     MU_W-1:0] out_mu0,
    output wire [     MU_W-1:0] out_mu1,
    output reg  [PHASE_F+2-1:0] out_pos0,
    output reg  [PHASE_F+2-1:0] out_pos1,
    output reg  [PHASE_F+2-1:0] out_phase,
    output reg                  out_pending,
    output reg                  out_running,
    output reg                  out_sample_valid,
    output reg                  out_launch
);

  localparam integer PHASE_W = PHASE_F + 2;
  localparam integer SUM_W = PHASE_F + 4;
  localparam integer STATE_W = PHASE_W + 4;
  localparam integer SPAN = 2;
  localparam integer CTX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer LAUNCH_BASE = `CNR_LAUNCH_LEAD - 6;
  localparam [1:0] LAUNCH_WHOLE = LAUNCH_BASE[1:0];

  generate
    if (SPAN > `CNR_LOOP_SPAN) begin : g_bad_span
      cnr_elab_error_nco_span u_error ();
    end
    if (LAUNCH_BASE < 1 || LAUNCH_BASE > 2) begin : g_bad_lead
      cnr_elab_error_nco_launch_lead u_error ();
    end
  endgenerate

  wire        [    STATE_W-1:0] ctx_rd_data;
  reg                           ctx_wr_en;
  reg         [    STATE_W-1:0] ctx_wr_data;

  // stage 1
  reg                           s1_valid_reg;
  reg         [      CAR_W-1:0] s1_carrier_reg;
  reg                           s1_sample_valid_reg;
  reg                           s1_launch_reg;
  reg         [`CNR_FRAC_W-1:0] s1_frac_reg;

  wire        [    PHASE_W-1:0] s1_phase;
  wire                          s1_next_sym;
  wire                          s1_started;
  wire                          s1_running;
  wire                          s1_pending;
  wire signed [      SUM_W-1:0] s1_step;
  wire signed [      SUM_W-1:0] s1_base;
  wire signed [      SUM_W-1:0] s1_plus_one;
  wire signed [      SUM_W-1:0] s1_plus_two;

  // stage 2
  reg                           s2_valid_reg;
  reg         [      CAR_W-1:0] s2_carrier_reg;
  reg                           s2_sample_valid_reg;
  reg                           s2_launch_reg;
  reg         [`CNR_FRAC_W-1:0] s2_frac_reg;
  reg         [    PHASE_W-1:0] s2_phase_reg;
  reg                           s2_next_sym_reg;
  reg                           s2_started_reg;
  reg                           s2_running_reg;
  reg                           s2_pending_reg;
  reg         [      SUM_W-1:0] s2_pos0_reg;
  // the bits above the phase range carry only the sign of a position before the next base
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [      SUM_W-1:0] s2_after_one_reg;
  reg         [      SUM_W-1:0] s2_after_two_reg;
  wire        [      SUM_W-1:0] s2_pos1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                           strobe0;
  reg                           strobe1;
  reg         [    PHASE_W-1:0] phase_next;
  reg                           next_sym_next;
  reg                           running_next;
  reg                           started_next;
  reg                           pending_next;
  wire        [    PHASE_W-1:0] launch_phase;

  cnr_context_ram #(
      .WIDTH       (STATE_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CTX_W)
  ) u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier[CTX_W-1:0]),
      .rd_data   (ctx_rd_data),
      .wr_en     (ctx_wr_en),
      .wr_carrier(s2_carrier_reg[CTX_W-1:0]),
      .wr_data   (ctx_wr_data)
  );

  // context fields
  assign s1_phase    = ctx_rd_data[PHASE_W-1:0];
  assign s1_next_sym = ctx_rd_data[PHASE_W];
  assign s1_started  = ctx_rd_data[PHASE_W+1];
  assign s1_running  = ctx_rd_data[PHASE_W+2];
  assign s1_pending  = ctx_rd_data[PHASE_W+3];

  // the phase plus one and two steps of this visit, relative to the next base
  assign s1_step = {{(SUM_W - STEP_W) {in_step[STEP_W-1]}}, in_step};
  assign s1_base = $signed({2'b00, s1_phase});
  assign s1_plus_one = s1_base + s1_step;
  assign s1_plus_two = s1_base + (s1_step <<< 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      out_valid    <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_carrier_reg      <= in_carrier;
    s1_sample_valid_reg <= in_sample_valid;
    s1_launch_reg       <= in_launch;
    s1_frac_reg         <= in_frac;

    s2_carrier_reg      <= s1_carrier_reg;
    s2_sample_valid_reg <= s1_sample_valid_reg;
    s2_launch_reg       <= s1_launch_reg;
    s2_frac_reg         <= s1_frac_reg;
    s2_phase_reg        <= s1_phase;
    s2_next_sym_reg     <= s1_next_sym;
    s2_started_reg      <= s1_started;
    s2_running_reg      <= s1_running;
    s2_pending_reg      <= s1_pending;

    // A pending phase is the interpolant after a symbol strobe, placed in the previous visit.
    // The interpolant after it is one step of this visit further on, so that it takes the
    // symbol's loop update.
    s2_pos0_reg         <= s1_pending ? s1_plus_one : s1_base;
    s2_after_one_reg    <= s1_pending ? s1_plus_two : s1_plus_one;
    s2_after_two_reg    <= s1_plus_two;
  end

  // the first interpolant of a burst, seven interpolants ahead of preamble symbol 0, lies
  // LAUNCH_LEAD - 7 + frac samples after the launch sample, which is one sample more after the
  // base of the visit that follows the launch
  assign launch_phase = {LAUNCH_WHOLE, {PHASE_F{1'b0}}} +
      {{(PHASE_W - PHASE_F + 7 - `CNR_FRAC_W) {s2_frac_reg[`CNR_FRAC_W-1]}}, s2_frac_reg, {(PHASE_F - 7) {1'b0}}};

  assign s2_pos1 = s2_after_one_reg + {{(SUM_W - PHASE_F - 1) {1'b0}}, 1'b1, {PHASE_F{1'b0}}};

  // strobe selection and next phase
  always @(*) begin
    strobe0       = 1'b0;
    strobe1       = 1'b0;
    phase_next    = s2_phase_reg;
    next_sym_next = s2_next_sym_reg;
    running_next  = s2_running_reg;
    started_next  = s2_started_reg;
    pending_next  = s2_pending_reg;

    if (s2_sample_valid_reg && s2_running_reg) begin
      pending_next = 1'b0;
      if (s2_pos0_reg[SUM_W-1:PHASE_F] == {(SUM_W - PHASE_F) {1'b0}}) begin
        strobe0 = 1'b1;
        started_next = 1'b1;
        // A pending visit never reaches a second strobe. The gate makes that hold also for context
        // words that reset cannot reach, from which the NCO's induction proof starts.
        if (s2_after_one_reg[SUM_W-1] && !s2_pending_reg) begin
          strobe1 = 1'b1;
          if (s2_next_sym_reg) begin
            phase_next   = s2_pos1[PHASE_W-1:0];
            pending_next = 1'b1;
          end else begin
            phase_next = s2_after_two_reg[PHASE_W-1:0] + {2'b01, {PHASE_F{1'b0}}};
          end
        end else begin
          phase_next = s2_after_one_reg[PHASE_W-1:0];
          next_sym_next = !s2_next_sym_reg;
        end
      end else begin
        phase_next = s2_pos0_reg[PHASE_W-1:0] - {2'b01, {PHASE_F{1'b0}}};
      end
    end

    if (s2_launch_reg) begin
      phase_next    = launch_phase;
      next_sym_next = 1'b0;
      running_next  = 1'b1;
      started_next  = 1'b0;
      pending_next  = 1'b0;
    end
  end

  always @(*) begin
    ctx_wr_en   = s2_valid_reg;
    ctx_wr_data = {pending_next, running_next, started_next, next_sym_next, phase_next};
  end

  always @(posedge clk) begin
    out_carrier      <= s2_carrier_reg;
    out_count        <= {strobe1, strobe0 && !strobe1};
    out_first_sym    <= s2_next_sym_reg;
    out_pos0         <= s2_pos0_reg[PHASE_W-1:0];
    out_pos1         <= s2_pos1[PHASE_W-1:0];
    out_phase        <= phase_next;
    out_pending      <= pending_next;
    out_running      <= s2_running_reg && s2_started_reg;
    out_sample_valid <= s2_sample_valid_reg;
    out_launch       <= s2_launch_reg;
  end

  assign out_mu0 = out_pos0[PHASE_F-1-:MU_W];
  assign out_mu1 = out_pos1[PHASE_F-1-:MU_W];

endmodule
