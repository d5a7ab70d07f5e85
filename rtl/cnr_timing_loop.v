`include "cnr_defs.vh"

module cnr_timing_loop #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 5,
    parameter integer STEP_W = 27,
    parameter integer OMEGA_W = 24
) (
    input wire clk,
    input wire rst_n,

    // gains and lock threshold
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_kp_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_ki_acq,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_kp_trk,
    input wire [`CNR_GAIN_CFG_W-1:0] cfg_ki_trk,
    input wire [               15:0] cfg_lock_thr,

    // visit, stage 0
    input wire             in_valid,
    input wire [CAR_W-1:0] in_carrier,

    // context write, stage 13
    input wire             wr_en,
    input wire [CAR_W-1:0] wr_carrier,

    // loop state read at stage 1, lock carried to stage 3
    output wire signed [STEP_W-1:0] out_step,
    output reg                      out_lock,

    // interpolants and flags of the visit, stage 8
    input wire signed [`CNR_SAMPLE_W-1:0] in_y0_i,
    input wire signed [`CNR_SAMPLE_W-1:0] in_y0_q,
    input wire signed [`CNR_SAMPLE_W-1:0] in_y1_i,
    input wire signed [`CNR_SAMPLE_W-1:0] in_y1_q,
    input wire                            sym_sel8,
    input wire                            pre_sym8,
    input wire                            pre_bit8,

    // flags of the visit, stages 9 and 13
    input wire pre_sym9,
    input wire block_end9,
    input wire gardner13,
    input wire sym13,
    input wire has0_13,
    input wire has1_13,
    input wire first_sym13,
    input wire block_end13,
    input wire launch13,

    // symbol interpolant, stage 8
    output wire signed [`CNR_SAMPLE_W-1:0] out_sym_i,
    output wire signed [`CNR_SAMPLE_W-1:0] out_sym_q
);

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer CB_W = SW + 5;
  localparam integer EB_W = 26;
  localparam integer POWER_W = 2 * SW + 1;
  localparam integer NORM_W = 4;
  localparam integer COUNT_W = 4;
  localparam integer NORM_CTX_W = NORM_W + COUNT_W;

  // context fields, prev and mid as {q, i}
  localparam integer LOOP_EB = 0;
  localparam integer LOOP_CB_Q = LOOP_EB + EB_W;
  localparam integer LOOP_CB_I = LOOP_CB_Q + CB_W;
  localparam integer LOOP_LOCK = LOOP_CB_I + CB_W;
  localparam integer LOOP_MID = LOOP_LOCK + 1;
  localparam integer LOOP_PREV = LOOP_MID + 2 * SW;
  localparam integer LOOP_OMEGA = LOOP_PREV + 2 * SW;
  localparam integer LOOP_STEP = LOOP_OMEGA + OMEGA_W;
  localparam integer LOOP_W = LOOP_STEP + STEP_W;

  // configuration
  reg [`CNR_GAIN_CFG_W-1:0] kp_acq_reg;
  reg [`CNR_GAIN_CFG_W-1:0] ki_acq_reg;
  reg [`CNR_GAIN_CFG_W-1:0] kp_trk_reg;
  reg [`CNR_GAIN_CFG_W-1:0] ki_trk_reg;
  reg [15:0] lock_thr_reg;

  always @(posedge clk) begin
    kp_acq_reg   <= cfg_kp_acq;
    ki_acq_reg   <= cfg_ki_acq;
    kp_trk_reg   <= cfg_kp_trk;
    ki_trk_reg   <= cfg_ki_trk;
    lock_thr_reg <= cfg_lock_thr;
  end

  wire [LOOP_W-1:0] loop_rd;
  reg  [LOOP_W-1:0] loop_wr;

  cnr_context_ram #(
      .WIDTH       (LOOP_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_loop_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (loop_rd),
      .wr_en     (wr_en),
      .wr_carrier(wr_carrier),
      .wr_data   (loop_wr)
  );

  // error shift and preamble count, in a context of their own
  wire [NORM_CTX_W-1:0] norm_rd;
  reg  [NORM_CTX_W-1:0] norm_wr;

  cnr_context_ram #(
      .WIDTH       (NORM_CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_norm_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (norm_rd),
      .wr_en     (wr_en),
      .wr_carrier(wr_carrier),
      .wr_data   (norm_wr)
  );

  assign out_step = loop_rd[LOOP_STEP+:STEP_W];

  reg s2_lock_reg;

  always @(posedge clk) begin
    s2_lock_reg <= loop_rd[LOOP_LOCK];
    out_lock <= s2_lock_reg;
  end

  // context word carried down the pipeline
  reg [LOOP_W-1:0] loop_pipe[2:13];
  reg signed [NORM_W-1:0] norm_pipe[2:13];
  reg [COUNT_W-1:0] count_pipe[2:13];
  reg [13:10] pre_sym_pipe;

  integer k;

  always @(posedge clk) begin
    loop_pipe[2]  <= loop_rd;
    norm_pipe[2]  <= norm_rd[NORM_W-1:0];
    count_pipe[2] <= norm_rd[NORM_CTX_W-1:NORM_W];
    for (k = 3; k <= 13; k = k + 1) begin
      loop_pipe[k]  <= loop_pipe[k-1];
      norm_pipe[k]  <= norm_pipe[k-1];
      count_pipe[k] <= count_pipe[k-1];
    end
    pre_sym_pipe <= {pre_sym_pipe[12:10], pre_sym9};
  end

  // stage 8: symbol interpolant, Gardner difference, lock sums
  wire signed [SW-1:0] ysym_i;
  wire signed [SW-1:0] ysym_q;
  wire signed [SW-1:0] ymid_i;
  wire signed [SW-1:0] ymid_q;
  wire signed [SW-1:0] prev8_i;
  wire signed [SW-1:0] prev8_q;
  wire signed [SW-1:0] mid8_i;
  wire signed [SW-1:0] mid8_q;
  wire signed [CB_W-1:0] cb8_i;
  wire signed [CB_W-1:0] cb8_q;
  wire signed [CB_W-1:0] ysym_wide_i;
  wire signed [CB_W-1:0] ysym_wide_q;
  wire signed [SW:0] diff8_i;
  wire signed [SW:0] diff8_q;

  assign ysym_i = sym_sel8 ? in_y1_i : in_y0_i;
  assign ysym_q = sym_sel8 ? in_y1_q : in_y0_q;
  assign prev8_i = loop_pipe[8][LOOP_PREV+:SW];
  assign prev8_q = loop_pipe[8][LOOP_PREV+SW+:SW];
  assign mid8_i = loop_pipe[8][LOOP_MID+:SW];
  assign mid8_q = loop_pipe[8][LOOP_MID+SW+:SW];
  assign ymid_i = sym_sel8 ? in_y0_i : mid8_i;
  assign ymid_q = sym_sel8 ? in_y0_q : mid8_q;
  assign cb8_i = loop_pipe[8][LOOP_CB_I+:CB_W];
  assign cb8_q = loop_pipe[8][LOOP_CB_Q+:CB_W];
  assign ysym_wide_i = {{(CB_W - SW) {ysym_i[SW-1]}}, ysym_i};
  assign ysym_wide_q = {{(CB_W - SW) {ysym_q[SW-1]}}, ysym_q};
  assign diff8_i = {prev8_i[SW-1], prev8_i} - {ysym_i[SW-1], ysym_i};
  assign diff8_q = {prev8_q[SW-1], prev8_q} - {ysym_q[SW-1], ysym_q};
  assign out_sym_i = ysym_i;
  assign out_sym_q = ysym_q;

  function automatic signed [SW-1:0] clip_sample(input signed [SW:0] value);
    begin
      if (value[SW] != value[SW-1]) clip_sample = {value[SW], {(SW - 1) {!value[SW]}}};
      else clip_sample = value[SW-1:0];
    end
  endfunction

  reg signed [SW-1:0] s9_diff_i_reg;
  reg signed [SW-1:0] s9_diff_q_reg;
  reg signed [SW-1:0] s9_mid_i_reg;
  reg signed [SW-1:0] s9_mid_q_reg;
  reg signed [CB_W-1:0] s9_cb_i_reg;
  reg signed [CB_W-1:0] s9_cb_q_reg;
  reg signed [2*SW-1:0] s9_sq_i_reg;
  reg signed [2*SW-1:0] s9_sq_q_reg;
  reg [2*SW-1:0] sym_pipe[9:13];
  reg [2*SW-1:0] y0_pipe[9:13];
  reg [2*SW-1:0] y1_pipe[9:13];

  always @(posedge clk) begin
    s9_diff_i_reg <= clip_sample(diff8_i);
    s9_diff_q_reg <= clip_sample(diff8_q);
    s9_mid_i_reg  <= ymid_i;
    s9_mid_q_reg  <= ymid_q;
    s9_sq_i_reg   <= ysym_i * ysym_i;
    s9_sq_q_reg   <= ysym_q * ysym_q;

    // known symbol bit 1 means -1
    if (pre_sym8) begin
      s9_cb_i_reg <= pre_bit8 ? cb8_i - ysym_wide_i : cb8_i + ysym_wide_i;
      s9_cb_q_reg <= pre_bit8 ? cb8_q - ysym_wide_q : cb8_q + ysym_wide_q;
    end else begin
      s9_cb_i_reg <= cb8_i;
      s9_cb_q_reg <= cb8_q;
    end

    sym_pipe[9] <= {ysym_q, ysym_i};
    y0_pipe[9]  <= {in_y0_q, in_y0_i};
    y1_pipe[9]  <= {in_y1_q, in_y1_i};
    for (k = 10; k <= 13; k = k + 1) begin
      sym_pipe[k] <= sym_pipe[k-1];
      y0_pipe[k]  <= y0_pipe[k-1];
      y1_pipe[k]  <= y1_pipe[k-1];
    end
  end

  // stage 9 to 12: Gardner error and PI loop filter
  reg signed [2*SW-1:0] s10_prod_i_reg;
  reg signed [2*SW-1:0] s10_prod_q_reg;
  reg signed [  SW-1:0] s11_error_reg;
  reg signed [ SW+16:0] s12_kp_term_reg;
  reg signed [ SW+16:0] s12_ki_term_reg;
  reg signed [ SW+18:0] s13_omega_sum_reg;
  reg signed [ SW+18:0] s13_step_sum_reg;
  localparam signed [2*SW-10:0] ERROR_MAX = (1 <<< (SW - 1)) - 1;
  localparam signed [2*SW-10:0] ERROR_MIN = -(1 <<< (SW - 1));
  // the divided error keeps only the bits above 2^-12 of the unit, so at least the low 10 of the sum go
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*SW:0] error_sum;
  reg signed [2*SW:0] error_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [2*SW-10:0] error_shifted;
  wire lock11;
  wire signed [OMEGA_W-1:0] omega12;
  wire signed [SW+18:0] omega12_wide;
  wire signed [SW+18:0] ki12_wide;
  wire signed [SW+18:0] kp12_wide;

  assign error_sum = {s10_prod_i_reg[2*SW-1], s10_prod_i_reg} + {s10_prod_q_reg[2*SW-1], s10_prod_q_reg};
  assign error_shifted = error_scaled[2*SW-10:0];

  // the error is divided by 2^(12 + shift), shift -2 to 7
  always @(*) begin
    case (norm_pipe[10])
      -4'sd2:  error_scaled = error_sum >>> 10;
      -4'sd1:  error_scaled = error_sum >>> 11;
      4'sd1:   error_scaled = error_sum >>> 13;
      4'sd2:   error_scaled = error_sum >>> 14;
      4'sd3:   error_scaled = error_sum >>> 15;
      4'sd4:   error_scaled = error_sum >>> 16;
      4'sd5:   error_scaled = error_sum >>> 17;
      4'sd6:   error_scaled = error_sum >>> 18;
      4'sd7:   error_scaled = error_sum >>> 19;
      default: error_scaled = error_sum >>> 12;
    endcase
  end

  assign lock11 = loop_pipe[11][LOOP_LOCK];
  assign omega12 = loop_pipe[12][LOOP_OMEGA+:OMEGA_W];
  assign omega12_wide = {{(SW + 19 - OMEGA_W) {omega12[OMEGA_W-1]}}, omega12};
  assign ki12_wide = {{10{s12_ki_term_reg[SW+16]}}, s12_ki_term_reg[SW+16:8]};
  assign kp12_wide = {{2{s12_kp_term_reg[SW+16]}}, s12_kp_term_reg};

  always @(posedge clk) begin
    s10_prod_i_reg <= s9_diff_i_reg * s9_mid_i_reg;
    s10_prod_q_reg <= s9_diff_q_reg * s9_mid_q_reg;

    if (error_shifted > ERROR_MAX) begin
      s11_error_reg <= {1'b0, {(SW - 1) {1'b1}}};
    end else if (error_shifted < ERROR_MIN) begin
      s11_error_reg <= {1'b1, {(SW - 1) {1'b0}}};
    end else begin
      s11_error_reg <= error_shifted[SW-1:0];
    end

    s12_kp_term_reg   <= s11_error_reg * $signed({1'b0, lock11 ? kp_trk_reg : kp_acq_reg});
    s12_ki_term_reg   <= s11_error_reg * $signed({1'b0, lock11 ? ki_trk_reg : ki_acq_reg});

    s13_omega_sum_reg <= omega12_wide + ki12_wide;
    s13_step_sum_reg  <= omega12_wide + ki12_wide + kp12_wide;
  end

  // stage 9 to 12: block power and the error shift from its leading one, 0 from 2^23 to 2^25 - 1
  reg signed [SW-1:0] rail9_i;
  reg signed [SW-1:0] rail9_q;
  reg signed [SW-1:0] s10_rail_i_reg;
  reg signed [SW-1:0] s10_rail_q_reg;
  reg [2*SW-1:0] s11_power_i_reg;
  reg [2*SW-1:0] s11_power_q_reg;
  // the shift needs only the leading one from 2^22 up, and two rails stay below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POWER_W-1:0] s12_power_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [NORM_W-1:0] s13_norm_reg;
  reg signed [NORM_W-1:0] norm12;
  integer b;

  // block sum over the n = 1, 2, 4, 8 or 16 symbols so far, divided by n
  always @(*) begin
    case (count_pipe[9])
      4'd0: begin
        rail9_i = s9_cb_i_reg[SW-1:0];
        rail9_q = s9_cb_q_reg[SW-1:0];
      end
      4'd1: begin
        rail9_i = s9_cb_i_reg[SW:1];
        rail9_q = s9_cb_q_reg[SW:1];
      end
      4'd3: begin
        rail9_i = s9_cb_i_reg[SW+1:2];
        rail9_q = s9_cb_q_reg[SW+1:2];
      end
      4'd7: begin
        rail9_i = s9_cb_i_reg[SW+2:3];
        rail9_q = s9_cb_q_reg[SW+2:3];
      end
      default: begin
        rail9_i = s9_cb_i_reg[SW+3:4];
        rail9_q = s9_cb_q_reg[SW+3:4];
      end
    endcase
  end

  function automatic signed [NORM_W-1:0] lead_shift(input [4:0] lead);
    begin
      if (lead >= 5'd24) lead_shift = {1'b0, lead[2:0]};
      else if (lead == 5'd23) lead_shift = 4'sd0;
      else lead_shift = -4'sd1;
    end
  endfunction

  always @(*) begin
    norm12 = -4'sd2;
    for (b = 22; b < 2 * SW; b = b + 1) begin
      if (s12_power_reg[b]) norm12 = lead_shift(b[4:0]);
    end
  end

  always @(posedge clk) begin
    s10_rail_i_reg  <= rail9_i;
    s10_rail_q_reg  <= rail9_q;
    s11_power_i_reg <= s10_rail_i_reg * s10_rail_i_reg;
    s11_power_q_reg <= s10_rail_q_reg * s10_rail_q_reg;
    s12_power_reg   <= {1'b0, s11_power_i_reg} + {1'b0, s11_power_q_reg};
    s13_norm_reg    <= norm12;
  end

  // stage 9 to 12: lock metric over blocks of 16 preamble symbols
  wire signed [CB_W-1:0] cb13_i;
  wire signed [CB_W-1:0] cb13_q;
  wire [EB_W-1:0] eb13;
  wire lock_pass13;

  cnr_timing_lock #(
      .CB_W(CB_W),
      .EB_W(EB_W)
  ) u_lock (
      .clk         (clk),
      .in_cb_i     (s9_cb_i_reg),
      .in_cb_q     (s9_cb_q_reg),
      .in_sq_i     (s9_sq_i_reg),
      .in_sq_q     (s9_sq_q_reg),
      .in_eb       (loop_pipe[9][LOOP_EB+:EB_W]),
      .in_pre_sym  (pre_sym9),
      .in_block_end(block_end9),
      .in_thr      (lock_thr_reg),
      .out_cb_i    (cb13_i),
      .out_cb_q    (cb13_q),
      .out_eb      (eb13),
      .out_pass    (lock_pass13)
  );

  // stage 13: context write-back
  localparam signed [SW+18:0] STEP_MAX = (1 <<< (STEP_W - 1)) - 1;
  localparam signed [SW+18:0] STEP_MIN = -(1 <<< (STEP_W - 1));
  localparam signed [SW+18:0] OMEGA_MAX = (1 <<< (OMEGA_W - 1)) - 1;
  localparam signed [SW+18:0] OMEGA_MIN = -(1 <<< (OMEGA_W - 1));

  reg signed [STEP_W-1:0] step_next;
  reg signed [OMEGA_W-1:0] omega_next;
  reg [2*SW-1:0] prev_next;
  reg [2*SW-1:0] mid_next;
  reg lock_next;
  reg signed [CB_W-1:0] cb_i_next;
  reg signed [CB_W-1:0] cb_q_next;
  reg [EB_W-1:0] eb_next;
  reg signed [NORM_W-1:0] norm_next;
  reg [COUNT_W-1:0] count_next;

  wire signed [STEP_W-1:0] step13;
  wire signed [OMEGA_W-1:0] omega13;
  wire [2*SW-1:0] prev13;
  wire [2*SW-1:0] mid13;
  wire lock13;

  assign step13  = loop_pipe[13][LOOP_STEP+:STEP_W];
  assign omega13 = loop_pipe[13][LOOP_OMEGA+:OMEGA_W];
  assign prev13  = loop_pipe[13][LOOP_PREV+:2*SW];
  assign mid13   = loop_pipe[13][LOOP_MID+:2*SW];
  assign lock13  = loop_pipe[13][LOOP_LOCK];

  always @(*) begin
    step_next  = step13;
    omega_next = omega13;
    if (gardner13) begin
      if (s13_step_sum_reg > STEP_MAX) step_next = STEP_MAX[STEP_W-1:0];
      else if (s13_step_sum_reg < STEP_MIN) step_next = STEP_MIN[STEP_W-1:0];
      else step_next = s13_step_sum_reg[STEP_W-1:0];
      if (s13_omega_sum_reg > OMEGA_MAX) omega_next = OMEGA_MAX[OMEGA_W-1:0];
      else if (s13_omega_sum_reg < OMEGA_MIN) omega_next = OMEGA_MIN[OMEGA_W-1:0];
      else omega_next = s13_omega_sum_reg[OMEGA_W-1:0];
    end

    prev_next = sym13 ? sym_pipe[13] : prev13;
    if (has1_13 && first_sym13) begin
      mid_next = y1_pipe[13];
    end else if (has0_13 && !first_sym13) begin
      mid_next = y0_pipe[13];
    end else begin
      mid_next = mid13;
    end

    lock_next = lock13 || lock_pass13;
    if (block_end13) begin
      cb_i_next = {CB_W{1'b0}};
      cb_q_next = {CB_W{1'b0}};
      eb_next   = {EB_W{1'b0}};
    end else begin
      cb_i_next = cb13_i;
      cb_q_next = cb13_q;
      eb_next   = eb13;
    end

    // the shift is measured after preamble symbols 0, 1, 3 and 7 and at every block end up to the lock
    count_next = count_pipe[13];
    norm_next  = norm_pipe[13];
    if (pre_sym_pipe[13]) begin
      if (count_pipe[13] != {COUNT_W{1'b1}}) count_next = count_pipe[13] + 1'b1;
      case (count_pipe[13])
        4'd0, 4'd1, 4'd3, 4'd7: norm_next = s13_norm_reg;
        default: ;
      endcase
    end
    if (block_end13 && !lock13) norm_next = s13_norm_reg;

    // a launch starts the loop and the lock sums from zero
    if (launch13) begin
      step_next = {STEP_W{1'b0}};
      omega_next = {OMEGA_W{1'b0}};
      prev_next = {2 * SW{1'b0}};
      mid_next = {2 * SW{1'b0}};
      lock_next = 1'b0;
      cb_i_next = {CB_W{1'b0}};
      cb_q_next = {CB_W{1'b0}};
      eb_next = {EB_W{1'b0}};
      norm_next = {NORM_W{1'b0}};
      count_next = {COUNT_W{1'b0}};
    end

    norm_wr = {count_next, norm_next};
    loop_wr = {LOOP_W{1'b0}};
    loop_wr[LOOP_STEP+:STEP_W] = step_next;
    loop_wr[LOOP_OMEGA+:OMEGA_W] = omega_next;
    loop_wr[LOOP_PREV+:2*SW] = prev_next;
    loop_wr[LOOP_MID+:2*SW] = mid_next;
    loop_wr[LOOP_LOCK] = lock_next;
    loop_wr[LOOP_CB_I+:CB_W] = cb_i_next;
    loop_wr[LOOP_CB_Q+:CB_W] = cb_q_next;
    loop_wr[LOOP_EB+:EB_W] = eb_next;
  end

endmodule
