`include "cnr_defs.vh"

module cnr_acq_est #(
    parameter integer NUM_SEG = 16,
    parameter integer LEVELS = $clog2(NUM_SEG),
    parameter integer C_W = 13,
    parameter integer S_W = 29,
    parameter integer E_W = 26,
    parameter integer T_W = 29,
    parameter integer ITERATIONS = 14
) (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_SHIFT_W-1:0] cfg_hist_shift,

    input wire                     in_valid,
    input wire [   `CNR_CAR_W-1:0] in_carrier,
    input wire [  `CNR_QIDX_W-1:0] in_qidx,
    input wire [   `CNR_SEG_W-1:0] in_segments,
    input wire                     in_found,
    input wire [  `CNR_CAND_W-1:0] in_index,
    input wire [          S_W-1:0] in_peak,
    input wire [          T_W-1:0] in_thresh,
    input wire [          S_W-1:0] in_runner,
    input wire [          E_W-1:0] in_energy,
    input wire [          S_W-1:0] in_before,
    input wire [          S_W-1:0] in_after,
    input wire [2*C_W*NUM_SEG-1:0] in_corr,

    output wire                     res_valid,
    output wire [   `CNR_CAR_W-1:0] res_carrier,
    output wire [  `CNR_QIDX_W-1:0] res_qidx,
    output wire                     res_found,
    output wire [  `CNR_CAND_W-1:0] res_index,
    output wire [  `CNR_FRAC_W-1:0] res_frac,
    output wire [ `CNR_PHASE_W-1:0] res_freq,
    output wire [  `CNR_GAIN_W-1:0] res_gain,
    output wire [`CNR_METRIC_W-1:0] res_peak,
    output wire [`CNR_METRIC_W-1:0] res_runner,
    output wire [`CNR_METRIC_W-1:0] res_thresh
);

  `include "cnr_farrow_tables.vh"

  localparam integer LATENCY = 4 + LEVELS + ITERATIONS;
  localparam integer BRANCH_LATENCY = 12;
  localparam integer FRAC_LATENCY = 20;
  localparam integer LOW_W = (S_W + 1) / 2;
  localparam integer HIGH_W = S_W - LOW_W;
  localparam integer DIV_W = S_W + 3;
  localparam integer DIV_STEPS = 10;
  localparam integer V_W = DIV_STEPS - 1;
  localparam integer HALF_SAMPLE = 1 << (`CNR_FRAC_W - 2);
  localparam [`CNR_FRAC_W:0] HALF_WIDE = HALF_SAMPLE[`CNR_FRAC_W:0];
  localparam integer TOP = S_W + (S_W % 2);
  localparam integer HALF_W = 4;
  localparam integer RSQRT_ENTRIES = 128;
  localparam integer SCALE_ENTRIES = 1 << `CNR_SEG_W;
  localparam integer SCALE_FILLED = 33;
  localparam integer TABLE_W = 16;
  localparam [31:0] GAIN_MAX = (1 << `CNR_GAIN_W) - 1;
  localparam integer SIDE_W = `CNR_CAR_W + `CNR_QIDX_W + 1 + `CNR_CAND_W + 3 * `CNR_METRIC_W;
  localparam integer WIDE_W = (S_W > T_W) ? S_W : T_W;
  localparam [`CNR_METRIC_W-1:0] METRIC_MAX = {`CNR_METRIC_W{1'b1}};

  generate
    if (LATENCY <= BRANCH_LATENCY || LATENCY <= FRAC_LATENCY || TOP < 16) begin : g_bad_widths
      cnr_elab_error_acq_est_widths u_error ();
    end
  endgenerate

  // round(2^15 / sqrt(m)) at the centre of each 1/32 step of m in [1, 5)
  // the normalised mantissa keeps the index below 96, the rest fills the table to the index range
  function [RSQRT_ENTRIES*TABLE_W-1:0] rsqrt_table;
    input integer entries;
    integer entry;
    integer bit_index;
    reg [63:0] root;
    reg [63:0] trial;
    reg [63:0] divisor;
    begin
      rsqrt_table = {RSQRT_ENTRIES * TABLE_W{1'b0}};
      for (entry = 0; entry < entries; entry = entry + 1) begin
        divisor = {32'd0, 2 * (entry + 32) + 1};
        root = 64'd0;
        for (bit_index = TABLE_W; bit_index >= 0; bit_index = bit_index - 1) begin
          trial = root | (64'd1 << bit_index);
          if ((2 * trial - 1) * (2 * trial - 1) * divisor <= (64'd1 << 38)) begin
            root = trial;
          end
        end
        rsqrt_table[entry*TABLE_W+:TABLE_W] = root[TABLE_W-1:0];
      end
    end
  endfunction

  // round(1024 sqrt(56 K)), since S - E is 56 K |a|^2 on average
  // validation keeps K at or below 32, so the entries above stay zero
  function [SCALE_ENTRIES*TABLE_W-1:0] scale_table;
    input integer entries;
    integer segments;
    integer bit_index;
    reg [63:0] root;
    reg [63:0] trial;
    begin
      scale_table = {SCALE_ENTRIES * TABLE_W{1'b0}};
      for (segments = 1; segments < entries; segments = segments + 1) begin
        root = 64'd0;
        for (bit_index = TABLE_W; bit_index >= 0; bit_index = bit_index - 1) begin
          trial = root | (64'd1 << bit_index);
          if ((2 * trial - 1) * (2 * trial - 1) <= ({32'd0, 224 * segments} << 20)) begin
            root = trial;
          end
        end
        scale_table[segments*TABLE_W+:TABLE_W] = root[TABLE_W-1:0];
      end
    end
  endfunction

  // the reported metrics saturate, because S of a burst near full scale needs more bits than the
  // descriptor field holds
  function [`CNR_METRIC_W-1:0] sat_metric;
    input [WIDE_W-1:0] value;
    reg [WIDE_W+`CNR_METRIC_W-1:0] extended;
    begin
      extended   = {{`CNR_METRIC_W{1'b0}}, value};
      sat_metric = (|extended[WIDE_W+`CNR_METRIC_W-1:`CNR_METRIC_W]) ? METRIC_MAX : extended[`CNR_METRIC_W-1:0];
    end
  endfunction

  localparam [RSQRT_ENTRIES*TABLE_W-1:0] RSQRT = rsqrt_table(RSQRT_ENTRIES);
  localparam [SCALE_ENTRIES*TABLE_W-1:0] SCALE = scale_table(SCALE_FILLED);

  // valid and side fields
  reg         [                LATENCY-1:0] valid_pipe_reg;
  wire        [                 SIDE_W-1:0] side_out;
  wire        [             `CNR_CAR_W-1:0] out_carrier;
  wire        [            `CNR_QIDX_W-1:0] out_qidx;
  wire                                      out_found;
  wire        [            `CNR_CAND_W-1:0] out_index;
  wire        [          `CNR_METRIC_W-1:0] out_peak;
  wire        [          `CNR_METRIC_W-1:0] out_runner;
  wire        [          `CNR_METRIC_W-1:0] out_thresh;
  wire        [          `CNR_METRIC_W-1:0] peak_sat;
  wire        [          `CNR_METRIC_W-1:0] runner_sat;
  wire        [          `CNR_METRIC_W-1:0] thresh_sat;
  wire        [           `CNR_PHASE_W-1:0] out_freq;
  wire        [            `CNR_FRAC_W-1:0] out_frac;
  wire        [            `CNR_GAIN_W-1:0] out_gain;

  // fraction
  reg         [                    LOW_W:0] diff_low1_reg;
  reg         [                    LOW_W:0] rise_low1_reg;
  reg         [                    LOW_W:0] fall_low1_reg;
  reg         [                 HIGH_W-1:0] peak_high1_reg;
  reg         [                 HIGH_W-1:0] before_high1_reg;
  reg         [                 HIGH_W-1:0] after_high1_reg;
  reg signed  [                      S_W:0] diff2_reg;
  reg signed  [                      S_W:0] rise2_reg;
  reg signed  [                      S_W:0] fall2_reg;
  wire        [                    S_W-1:0] diff_negated;
  wire        [                    S_W-1:0] diff_mag;
  wire        [                  DIV_W-2:0] den_sum;
  reg         [    DIV_W*(DIV_STEPS+1)-1:0] rem_reg;
  reg         [    DIV_W*(DIV_STEPS+1)-1:0] divisor_reg;
  reg         [DIV_STEPS*(DIV_STEPS+1)-1:0] quotient_reg;
  reg         [                DIV_STEPS:0] neg_pipe_reg;
  reg         [                DIV_STEPS:0] zero_pipe_reg;
  reg         [                DIV_STEPS:0] sat_pipe_reg;
  reg         [    (DIV_W-1)*DIV_STEPS-1:0] step_sum;
  wire        [              DIV_STEPS-1:0] quotient;
  reg         [                      V_W:0] v_pipe_reg       [14:18];
  reg         [                        2:0] flag_pipe_reg    [14:19];
  reg         [                       13:0] square_pipe_reg  [14:16];
  reg         [                       13:0] fifth15_reg;
  reg signed  [                       15:0] inner16_reg;
  reg signed  [                       13:0] middle17_reg;
  reg         [                       13:0] outer18_reg;
  reg         [                       23:0] offset19_reg;
  reg         [            `CNR_FRAC_W-1:0] frac_reg;
  wire        [            `CNR_FRAC_W-1:0] frac_mag;
  // polynomial products keep only the bits between their range and their rounding point
  // verilator lint_off UNUSEDSIGNAL
  wire        [                       24:0] offset_rounded;
  wire        [                  2*V_W+1:0] vertex_square;
  wire        [                       28:0] fifth_full;
  wire signed [                       30:0] middle_full;
  // verilator lint_on UNUSEDSIGNAL

  // gain
  reg signed  [                      S_W:0] excess1_reg;
  reg         [                    S_W-1:0] clamp2_reg;
  reg         [                    S_W-1:0] clamp3_reg;
  reg         [                 HALF_W-1:0] half3_reg;
  // fixed-point products keep only the bits between their range and their rounding point
  // verilator lint_off UNUSEDSIGNAL
  reg         [                    TOP-1:0] mant4_reg;
  reg         [                TABLE_W-1:0] root5_reg;
  reg         [                       15:0] mant5_reg;
  reg         [                TABLE_W-1:0] root6_reg;
  reg         [                       15:0] mant6_reg;
  reg         [                       16:0] square6_reg;
  reg         [                TABLE_W-1:0] root7_reg;
  reg         [                       17:0] prod7_reg;
  reg         [                TABLE_W-1:0] root8_reg;
  reg         [                       15:0] newton8_reg;
  reg         [                       16:0] refined9_reg;
  reg         [                       31:0] scaled10_reg;
  reg         [                       31:0] shifted11_reg;
  reg         [            `CNR_GAIN_W-1:0] gain_reg;
  reg         [           `CNR_SHIFT_W-1:0] shift_pipe_reg   [  0:9];
  reg         [                TABLE_W-1:0] scale_pipe_reg   [  0:8];
  reg         [                 HALF_W-1:0] half_pipe_reg    [ 4:10];
  reg         [                 HALF_W-1:0] half_next;
  wire        [                       32:0] square_full;
  wire        [                       31:0] prod_full;
  wire        [                       32:0] newton_full;
  wire        [                        5:0] shift_total;
  wire        [                       17:0] newton_diff;
  wire        [                        6:0] rsqrt_index;
  wire        [                       32:0] gain_full;
  // verilator lint_on UNUSEDSIGNAL

  integer                                   step;

  // frequency
  cnr_acq_freq #(
      .NUM_SEG   (NUM_SEG),
      .C_W       (C_W),
      .LEVELS    (LEVELS),
      .ITERATIONS(ITERATIONS)
  ) u_freq (
      .clk        (clk),
      .in_corr    (in_corr),
      .in_segments(in_segments),
      .out_freq   (out_freq)
  );

  // parabola through the peak and its neighbours, offset (after - before) / (2 (2 peak - before - after)).
  // The three differences are taken in two halves with the borrow registered between them, and the
  // denominator is summed from its two sides at the divider input, because a subtraction at the full width
  // of the sums did not fit a stage.
  always @(posedge clk) begin
    diff_low1_reg <= {1'b0, in_after[LOW_W-1:0]} - {1'b0, in_before[LOW_W-1:0]};
    rise_low1_reg <= {1'b0, in_peak[LOW_W-1:0]} - {1'b0, in_before[LOW_W-1:0]};
    fall_low1_reg <= {1'b0, in_peak[LOW_W-1:0]} - {1'b0, in_after[LOW_W-1:0]};
    peak_high1_reg <= in_peak[S_W-1:LOW_W];
    before_high1_reg <= in_before[S_W-1:LOW_W];
    after_high1_reg <= in_after[S_W-1:LOW_W];
  end

  always @(posedge clk) begin
    diff2_reg <= {
      {1'b0, after_high1_reg} - {1'b0, before_high1_reg} - {{HIGH_W{1'b0}}, diff_low1_reg[LOW_W]},
      diff_low1_reg[LOW_W-1:0]
    };
    rise2_reg <= {
      {1'b0, peak_high1_reg} - {1'b0, before_high1_reg} - {{HIGH_W{1'b0}}, rise_low1_reg[LOW_W]},
      rise_low1_reg[LOW_W-1:0]
    };
    fall2_reg <= {
      {1'b0, peak_high1_reg} - {1'b0, after_high1_reg} - {{HIGH_W{1'b0}}, fall_low1_reg[LOW_W]},
      fall_low1_reg[LOW_W-1:0]
    };
  end

  assign diff_negated = -diff2_reg[S_W-1:0];
  assign diff_mag = diff2_reg[S_W] ? diff_negated : diff2_reg[S_W-1:0];
  assign den_sum = {rise2_reg[S_W], rise2_reg} + {fall2_reg[S_W], fall2_reg};

  // one quotient bit per stage, in 1/256 sample. The divider is non-restoring, so a stage is one add or
  // subtract picked by the sign of the registered remainder. Each bit is the sign of the new remainder, which
  // is the restoring quotient bit wherever the divider does not saturate, so no correction step follows.
  // The divider saturates where the denominator is not positive or not above |after - before|. That holds
  // exactly where a neighbour is at or above the peak, so the test takes the two sides and needs no add.
  always @(posedge clk) begin
    rem_reg[0+:DIV_W] <= {3'b000, diff_mag};
    divisor_reg[0+:DIV_W] <= {den_sum, 1'b0};
    quotient_reg[0+:DIV_STEPS] <= {DIV_STEPS{1'b0}};
    neg_pipe_reg[0] <= diff2_reg[S_W];
    zero_pipe_reg[0] <= (diff2_reg == 0);
    sat_pipe_reg[0] <= (rise2_reg <= 0) || (fall2_reg <= 0);
    for (step = 0; step < DIV_STEPS; step = step + 1) begin
      rem_reg[(step+1)*DIV_W+:DIV_W] <= {step_sum[step*(DIV_W-1)+:DIV_W-1], 1'b0};
      quotient_reg[(step+1)*DIV_STEPS+:DIV_STEPS] <= {
        quotient_reg[step*DIV_STEPS+:DIV_STEPS-1], ~step_sum[(step+1)*(DIV_W-1)-1]
      };
      divisor_reg[(step+1)*DIV_W+:DIV_W] <= divisor_reg[step*DIV_W+:DIV_W];
      neg_pipe_reg[step+1] <= neg_pipe_reg[step];
      zero_pipe_reg[step+1] <= zero_pipe_reg[step];
      sat_pipe_reg[step+1] <= sat_pipe_reg[step];
    end
  end

  // 2 rem and the divisor are both even, so the add leaves out their low bit
  always @(*) begin : p_div_step
    integer index;
    reg add_divisor;
    for (index = 0; index < DIV_STEPS; index = index + 1) begin
      add_divisor = rem_reg[(index+1)*DIV_W-1];
      step_sum[index*(DIV_W-1)+:DIV_W-1] = rem_reg[index*DIV_W+:DIV_W-1] +
          (divisor_reg[index*DIV_W+1+:DIV_W-1] ^ {(DIV_W - 1) {~add_divisor}}) +
          {{(DIV_W - 2) {1'b0}}, ~add_divisor};
    end
  end

  assign quotient = quotient_reg[DIV_STEPS*DIV_STEPS+:DIV_STEPS];

  // vertex v in 1/1024 sample mapped to the pulse offset by c1 v + c3 v^3 + c5 v^5, because the parabola
  // through a squared raised cosine is biased by up to 0.07 sample
  assign vertex_square = quotient[V_W:0] * quotient[V_W:0];
  assign fifth_full = square_pipe_reg[14] * FRAC_C5[14:0];
  assign middle_full = $signed({1'b0, square_pipe_reg[16]}) * inner16_reg;
  assign offset_rounded = {1'b0, offset19_reg} + 25'd32768;
  assign frac_mag = (offset_rounded[`CNR_FRAC_W+16:16] > HALF_WIDE) ? HALF_SAMPLE[`CNR_FRAC_W-1:0] : offset_rounded[`CNR_FRAC_W+15:16];

  always @(posedge clk) begin : p_correction
    integer d;
    v_pipe_reg[14] <= quotient[V_W:0];
    flag_pipe_reg[14] <= {
      neg_pipe_reg[DIV_STEPS], zero_pipe_reg[DIV_STEPS], sat_pipe_reg[DIV_STEPS]
    };
    for (d = 15; d <= 18; d = d + 1) begin
      v_pipe_reg[d] <= v_pipe_reg[d-1];
    end
    for (d = 15; d <= 19; d = d + 1) begin
      flag_pipe_reg[d] <= flag_pipe_reg[d-1];
    end
    square_pipe_reg[14] <= vertex_square[17:4];
    square_pipe_reg[15] <= square_pipe_reg[14];
    square_pipe_reg[16] <= square_pipe_reg[15];
    fifth15_reg <= fifth_full[28:15];
    inner16_reg <= FRAC_C3[15:0] + $signed({2'b00, fifth15_reg});
    middle17_reg <= middle_full[29:16];
    outer18_reg <= FRAC_C1[13:0] + middle17_reg;
    offset19_reg <= v_pipe_reg[18] * outer18_reg;
  end

  always @(posedge clk) begin
    if (flag_pipe_reg[19][1]) begin
      frac_reg <= {`CNR_FRAC_W{1'b0}};
    end else if (flag_pipe_reg[19][0]) begin
      frac_reg <= flag_pipe_reg[19][2] ? -HALF_SAMPLE[`CNR_FRAC_W-1:0] : HALF_SAMPLE[`CNR_FRAC_W-1:0];
    end else begin
      frac_reg <= flag_pipe_reg[19][2] ? -frac_mag : frac_mag;
    end
  end

  // gain 2^24 / (2^shift sqrt((S - E) / (56 K))), from 1 / sqrt(S - E) by table and one Newton step
  always @(*) begin : p_half
    integer position;
    half_next = {HALF_W{1'b0}};
    for (position = 0; position < S_W; position = position + 1) begin
      if (clamp2_reg[position]) begin
        half_next = position[HALF_W:1];
      end
    end
  end

  assign rsqrt_index = mant4_reg[TOP-1-:7] - 7'd32;
  assign newton_diff = 18'd49152 - prod7_reg;
  assign square_full = root5_reg * root5_reg + 33'd16384;
  assign prod_full   = mant6_reg * square6_reg[15:0];
  assign newton_full = root8_reg * newton8_reg + 33'd16384;
  assign shift_total = {2'b00, half_pipe_reg[10]} + {2'b00, shift_pipe_reg[9]};
  assign gain_full   = {1'b0, shifted11_reg} + 33'd1;

  always @(posedge clk) begin
    excess1_reg <= $signed({1'b0, in_peak}) - $signed({{(S_W - E_W + 1) {1'b0}}, in_energy});
    clamp2_reg <= (excess1_reg <= 0) ? {{(S_W - 1) {1'b0}}, 1'b1} : excess1_reg[S_W-1:0];
    clamp3_reg <= clamp2_reg;
    half3_reg <= half_next;
    mant4_reg <= {{(TOP - S_W) {1'b0}}, clamp3_reg} << (TOP - 2 - 2 * half3_reg);
    root5_reg <= RSQRT[rsqrt_index*TABLE_W+:TABLE_W];
    mant5_reg <= mant4_reg[TOP-1-:16];
    root6_reg <= root5_reg;
    mant6_reg <= mant5_reg;
    square6_reg <= square_full[31:15];
    root7_reg <= root6_reg;
    prod7_reg <= {1'b0, prod_full[31:15]} + {17'd0, prod_full[14]};
    root8_reg <= root7_reg;
    newton8_reg <= (prod7_reg > 18'd49152) ? 16'd0 : newton_diff[15:0];
    refined9_reg <= newton_full[31:15];
    scaled10_reg <= refined9_reg[15:0] * scale_pipe_reg[8];
    shifted11_reg <= scaled10_reg >> shift_total;
    gain_reg <= (gain_full[32:1] > GAIN_MAX) ? GAIN_MAX[`CNR_GAIN_W-1:0] : gain_full[`CNR_GAIN_W:1];
  end

  always @(posedge clk) begin : p_gain_side
    integer d;
    shift_pipe_reg[0] <= cfg_hist_shift;
    scale_pipe_reg[0] <= SCALE[in_segments*TABLE_W+:TABLE_W];
    for (d = 1; d < 10; d = d + 1) begin
      shift_pipe_reg[d] <= shift_pipe_reg[d-1];
    end
    for (d = 1; d < 9; d = d + 1) begin
      scale_pipe_reg[d] <= scale_pipe_reg[d-1];
    end
    half_pipe_reg[4] <= half3_reg;
    for (d = 5; d <= 10; d = d + 1) begin
      half_pipe_reg[d] <= half_pipe_reg[d-1];
    end
  end

  assign peak_sat   = sat_metric(in_peak);
  assign runner_sat = sat_metric(in_runner);
  assign thresh_sat = sat_metric(in_thresh);

  // alignment with the frequency branch
  cnr_acq_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(LATENCY)
  ) u_side (
      .clk     (clk),
      .in_data ({in_carrier, in_qidx, in_found, in_index, peak_sat, runner_sat, thresh_sat}),
      .out_data(side_out)
  );

  cnr_acq_delay #(
      .WIDTH(`CNR_GAIN_W),
      .DEPTH(LATENCY - BRANCH_LATENCY)
  ) u_branch (
      .clk     (clk),
      .in_data (gain_reg),
      .out_data(out_gain)
  );

  cnr_acq_delay #(
      .WIDTH(`CNR_FRAC_W),
      .DEPTH(LATENCY - FRAC_LATENCY)
  ) u_frac_delay (
      .clk     (clk),
      .in_data (frac_reg),
      .out_data(out_frac)
  );

  always @(posedge clk) begin : p_valid
    integer d;
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg[0] <= in_valid;
      for (d = 1; d < LATENCY; d = d + 1) begin
        valid_pipe_reg[d] <= valid_pipe_reg[d-1];
      end
    end
  end

  assign {out_carrier, out_qidx, out_found, out_index, out_peak, out_runner, out_thresh} = side_out;

  assign res_valid = valid_pipe_reg[LATENCY-1];
  assign res_carrier = out_carrier;
  assign res_qidx = out_qidx;
  assign res_found = out_found;
  assign res_index = out_index;
  assign res_frac = out_found ? out_frac : {`CNR_FRAC_W{1'b0}};
  assign res_freq = out_found ? out_freq : {`CNR_PHASE_W{1'b0}};
  assign res_gain = out_found ? out_gain : {`CNR_GAIN_W{1'b0}};
  assign res_peak = out_peak;
  assign res_runner = out_runner;
  assign res_thresh = out_thresh;

endmodule
