`include "cnr_defs.vh"

module cnr_carrier_fit #(
    parameter integer FIT_N_W = 9,
    parameter integer SUM_W   = 24,
    parameter integer TRI_W   = 32
) (
    input wire clk,

    // registers
    input wire [`CNR_PHASE_W-1:0] cfg_capture_limit,

    // stage 14: sums as written to the loop context
    input wire [     FIT_N_W-1:0] fit_n,
    input wire [     FIT_N_W-1:0] lock_n,
    input wire [       SUM_W-1:0] fit_r,
    input wire [       TRI_W-1:0] fit_t,
    input wire [`CNR_PHASE_W-1:0] coarse,
    input wire                    locked,

    // stage 20
    output reg  [`CNR_PHASE_W-1:0] fine,
    output reg                     freq_pass,
    output wire                    lock_pass
);

  localparam integer WIDE = 40;
  localparam integer SHORT_W = 20;

  // saturation limits of the fit numerator and the fine frequency
  localparam signed [WIDE-1:0] SHORT_MAX = (1 <<< (SHORT_W - 1)) - 1;
  localparam signed [WIDE-1:0] SHORT_MIN = -(1 <<< (SHORT_W - 1));
  localparam signed [WIDE-1:0] PHASE_MAX = (1 <<< (`CNR_PHASE_W - 1)) - 1;
  localparam signed [WIDE-1:0] PHASE_MIN = -(1 <<< (`CNR_PHASE_W - 1));

  function [`CNR_PHASE_W-1:0] sat_phase;
    input signed [WIDE-1:0] value;
    begin
      if (value > PHASE_MAX) begin
        sat_phase = PHASE_MAX[`CNR_PHASE_W-1:0];
      end else if (value < PHASE_MIN) begin
        sat_phase = PHASE_MIN[`CNR_PHASE_W-1:0];
      end else begin
        sat_phase = value[`CNR_PHASE_W-1:0];
      end
    end
  endfunction

  integer                       k;

  // stages 14 to 18: fine frequency
  reg signed [        WIDE-1:0] fit_scaled_reg;
  reg signed [       TRI_W-1:0] fit_t_reg;
  reg                           lock_pass14_reg;
  reg signed [        WIDE-1:0] fit_num_reg;
  reg        [            25:0] fit_word;
  reg        [            25:0] fit_word_reg;
  reg        [            25:0] fit_word15_reg;
  reg signed [     SHORT_W-1:0] fit_short_reg;
  reg        [             4:0] fit_post16_reg;
  reg        [            15:0] fit_mant16_reg;
  reg        [             4:0] fit_post17_reg;
  reg signed [        WIDE-1:0] fit_prod_reg;
  reg        [`CNR_PHASE_W-1:0] fine_reg;
  reg signed [        WIDE-1:0] fit_shifted;
  reg        [`CNR_PHASE_W-1:0] coarse_pipe     [14:18];
  reg                           lock_pass_pipe  [15:19];
  reg                           late_pipe       [14:18];

  always @(*) begin
    case (fit_n)
      `include "cnr_carrier_fit_table.vh"
      default: fit_word = 26'd0;
    endcase
  end

  always @(posedge clk) begin
    fit_scaled_reg <= $signed(
        {{(WIDE - SUM_W) {fit_r[SUM_W-1]}}, fit_r}
    ) * $signed(
        {1'b0, fit_n + 1'b1}
    );
    fit_t_reg <= fit_t;
    fit_word_reg <= fit_word;
    coarse_pipe[14] <= coarse;
    lock_pass14_reg <= locked;
    late_pipe[14] <= {lock_n, 1'b0} < {1'b0, fit_n} + 1'b1;
  end

  always @(posedge clk) begin
    fit_num_reg <= (fit_scaled_reg >>> 1) - $signed(
        {{(WIDE - TRI_W) {fit_t_reg[TRI_W-1]}}, fit_t_reg}
    );
    fit_word15_reg <= fit_word_reg;
    lock_pass_pipe[15] <= lock_pass14_reg;
  end

  always @(*) begin
    fit_shifted = fit_num_reg >>> fit_word15_reg[25:21];
  end

  always @(posedge clk) begin
    fit_short_reg <= (fit_shifted > SHORT_MAX) ? SHORT_MAX[SHORT_W-1:0] :
        ((fit_shifted < SHORT_MIN) ? SHORT_MIN[SHORT_W-1:0] : fit_shifted[SHORT_W-1:0]);
    fit_post16_reg <= fit_word15_reg[20:16];
    fit_mant16_reg <= fit_word15_reg[15:0];
  end

  always @(posedge clk) begin
    fit_prod_reg   <= fit_short_reg * $signed({1'b0, fit_mant16_reg});
    fit_post17_reg <= fit_post16_reg;
  end

  always @(posedge clk) begin
    fine_reg <= sat_phase(fit_prod_reg >>> fit_post17_reg);
    for (k = 15; k <= 18; k = k + 1) begin
      coarse_pipe[k] <= coarse_pipe[k-1];
      late_pipe[k]   <= late_pipe[k-1];
    end
    for (k = 16; k <= 19; k = k + 1) begin
      lock_pass_pipe[k] <= lock_pass_pipe[k-1];
    end
  end

  assign lock_pass = lock_pass_pipe[19];

  // stage 19: capture range
  wire signed [WIDE-1:0] total_hi = $signed(
      {{(WIDE - `CNR_PHASE_W) {coarse_pipe[18][`CNR_PHASE_W-1]}}, coarse_pipe[18]}
  ) + $signed(
      {{(WIDE - `CNR_PHASE_W) {fine_reg[`CNR_PHASE_W-1]}}, fine_reg}
  ) - $signed(
      {{(WIDE - `CNR_PHASE_W) {1'b0}}, cfg_capture_limit}
  );
  wire signed [WIDE-1:0] total_lo = $signed(
      {{(WIDE - `CNR_PHASE_W) {coarse_pipe[18][`CNR_PHASE_W-1]}}, coarse_pipe[18]}
  ) + $signed(
      {{(WIDE - `CNR_PHASE_W) {fine_reg[`CNR_PHASE_W-1]}}, fine_reg}
  ) + $signed(
      {{(WIDE - `CNR_PHASE_W) {1'b0}}, cfg_capture_limit}
  );

  // a lock in the second half of the preamble follows a long pull-in, so the coarse estimate must
  // then lie within the limit as well
  wire signed [WIDE-1:0] coarse_hi = $signed(
      {{(WIDE - `CNR_PHASE_W) {coarse_pipe[18][`CNR_PHASE_W-1]}}, coarse_pipe[18]}
  ) - $signed(
      {{(WIDE - `CNR_PHASE_W) {1'b0}}, cfg_capture_limit}
  );
  wire signed [WIDE-1:0] coarse_lo = $signed(
      {{(WIDE - `CNR_PHASE_W) {coarse_pipe[18][`CNR_PHASE_W-1]}}, coarse_pipe[18]}
  ) + $signed(
      {{(WIDE - `CNR_PHASE_W) {1'b0}}, cfg_capture_limit}
  );
  wire coarse_pass = coarse_hi <= 0 && coarse_lo >= 0;

  always @(posedge clk) begin
    freq_pass <= total_hi <= 0 && total_lo >= 0 && (!late_pipe[18] || coarse_pass);
    fine      <= fine_reg;
  end

endmodule
