`include "cnr_defs.vh"

module cnr_timing_estimator #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 5,
    parameter integer MU_W = 15
) (
    input wire clk,
    input wire rst_n,

    // visit, stage 0
    input wire             in_valid,
    input wire [CAR_W-1:0] in_carrier,

    // context write, stage 13
    input wire             wr_en,
    input wire [CAR_W-1:0] wr_carrier,

    // sample line, stage 2
    input wire [8*2*`CNR_SAMPLE_W-1:0] in_window,
    input wire [4*`CNR_FRAME_LO_W-1:0] in_frames,

    // sequencer labels, stage 3
    input wire                  sample3,
    input wire                  pre_first3,
    input wire                  pre_sym3,
    input wire                  pre_bit3,
    input wire [      MU_W-1:0] mu_sym3,
    input wire [`CNR_SEG_W-1:0] segments3,

    // symbol interpolant and flags, stage 8
    input wire signed [`CNR_SAMPLE_W-1:0] in_sym_i,
    input wire signed [`CNR_SAMPLE_W-1:0] in_sym_q,
    input wire                            pre_sym8,
    input wire                            pre_bit8,

    // flags, stage 13
    input wire sample13,
    input wire pre_sym13,
    input wire pre_bit13,
    input wire launch13,

    // arrival of the burst that ends at this visit, stage 36
    output wire [    `CNR_FRAME_LO_W-1:0] out_arrival_lo,
    output wire [`CNR_ARRIVAL_FRAC_W-1:0] out_arrival_frac
);

  `include "cnr_farrow_tables.vh"

  localparam integer SW = `CNR_SAMPLE_W;
  localparam integer LO_W = `CNR_FRAME_LO_W;
  localparam integer FRAMES_W = 4 * LO_W;
  localparam integer C_W = SW + 8;
  localparam integer DER_W = 21;
  localparam integer D_W = 26;
  localparam integer ACC_W = 24;
  localparam integer RPOS_W = 24;
  localparam integer DEV_W = 16;
  localparam integer KACC_W = 26;
  localparam integer KSUM_W = 13;

  // context fields, with the preamble strobe whose derivative the next sample completes
  localparam integer ARR_EV_MU = 0;
  localparam integer ARR_EV_BIT = ARR_EV_MU + MU_W;
  localparam integer ARR_EV_VALID = ARR_EV_BIT + 1;
  localparam integer ARR_ANCHOR = ARR_EV_VALID + 1;
  localparam integer ARR_MU0 = ARR_ANCHOR + FRAMES_W;
  localparam integer ARR_RPOS = ARR_MU0 + MU_W;
  localparam integer ARR_ACC = ARR_RPOS + RPOS_W;
  localparam integer ARR_D_Q = ARR_ACC + ACC_W;
  localparam integer ARR_D_I = ARR_D_Q + D_W;
  localparam integer ARR_C_Q = ARR_D_I + D_W;
  localparam integer ARR_C_I = ARR_C_Q + C_W;
  localparam integer ARR_KVALID = ARR_C_I + C_W;
  localparam integer ARR_KHIST = ARR_KVALID + KAPPA_LAGS;
  localparam integer ARR_KACC = ARR_KHIST + KAPPA_LAGS;
  localparam integer ARR_W = ARR_KACC + KACC_W;

  wire [ARR_W-1:0] arr_rd;
  reg  [ARR_W-1:0] arr_wr;

  cnr_context_ram #(
      .WIDTH       (ARR_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W)
  ) u_arr_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (in_valid),
      .rd_carrier(in_carrier),
      .rd_data   (arr_rd),
      .wr_en     (wr_en),
      .wr_carrier(wr_carrier),
      .wr_data   (arr_wr)
  );

  // context word carried down the pipeline
  reg [ARR_W-1:0] arr_pipe[2:13];

  integer k;

  always @(posedge clk) begin
    arr_pipe[2] <= arr_rd;
    for (k = 3; k <= 13; k = k + 1) begin
      arr_pipe[k] <= arr_pipe[k-1];
    end
  end

  // fraction of the stored strobe, stage 2
  reg [MU_W-1:0] s2_ev_mu_reg;

  always @(posedge clk) begin
    s2_ev_mu_reg <= arr_rd[ARR_EV_MU+:MU_W];
  end

  // derivative for the preamble strobe of the previous sample, stage 12
  wire signed [DER_W-1:0] der_i;
  wire signed [DER_W-1:0] der_q;

  cnr_timing_diff #(
      .MU_W (MU_W),
      .OUT_W(DER_W)
  ) u_diff (
      .clk      (clk),
      .in_window(in_window),
      .in_mu    (s2_ev_mu_reg),
      .out_i    (der_i),
      .out_q    (der_q)
  );

  // stage 3: position of the strobe against the nominal preamble grid, Q.15 samples
  localparam signed [RPOS_W-1:0] ONE_SAMPLE = 1 <<< MU_W;
  reg signed [RPOS_W-1:0] s2_rpos_reg;
  reg signed [RPOS_W-1:0] s3_rpos_reg;
  reg [FRAMES_W-1:0] s3_frames_reg;
  reg s3_ev_valid_reg;
  reg s2_ev_valid_reg;
  reg signed [RPOS_W-1:0] s4_dev_reg;
  reg signed [RPOS_W-1:0] s4_rpos_reg;
  wire signed [RPOS_W-1:0] mu_sym_wide;

  assign mu_sym_wide = {{(RPOS_W - MU_W) {1'b0}}, mu_sym3};

  always @(posedge clk) begin
    s2_rpos_reg <= arr_rd[ARR_RPOS+:RPOS_W];
    s3_rpos_reg <= s2_rpos_reg;
    s3_frames_reg <= in_frames;
    s2_ev_valid_reg <= arr_rd[ARR_EV_VALID];
    s3_ev_valid_reg <= s2_ev_valid_reg;

    if (pre_first3) begin
      s4_dev_reg  <= {RPOS_W{1'b0}};
      s4_rpos_reg <= -mu_sym_wide - ONE_SAMPLE;
    end else begin
      s4_dev_reg <= s3_rpos_reg + mu_sym_wide;
      s4_rpos_reg <= s3_rpos_reg + (sample3 ? ONE_SAMPLE : {RPOS_W{1'b0}}) -
          (pre_sym3 ? (ONE_SAMPLE <<< 1) : {RPOS_W{1'b0}});
    end
  end

  // stage 4: the sample that completes a stored strobe's derivative, and the anchor of symbol 0
  reg [12:4] ev_consume_pipe;
  reg [12:4] ev_bit_pipe;
  reg [MU_W-1:0] s4_mu_sym_reg;
  reg [MU_W-1:0] mu_sym_pipe[5:13];
  reg [MU_W-1:0] mu0_pipe[4:13];
  reg [FRAMES_W-1:0] anchor_pipe[4:13];
  wire ev_consume3;

  assign ev_consume3 = s3_ev_valid_reg && sample3;

  always @(posedge clk) begin
    ev_consume_pipe <= {ev_consume_pipe[11:4], ev_consume3};
    ev_bit_pipe <= {ev_bit_pipe[11:4], arr_pipe[3][ARR_EV_BIT]};

    s4_mu_sym_reg <= mu_sym3;
    mu_sym_pipe[5] <= s4_mu_sym_reg;
    for (k = 6; k <= 13; k = k + 1) begin
      mu_sym_pipe[k] <= mu_sym_pipe[k-1];
    end
    mu0_pipe[4] <= pre_first3 ? mu_sym3 : arr_pipe[3][ARR_MU0+:MU_W];
    anchor_pipe[4] <= pre_first3 ? s3_frames_reg : arr_pipe[3][ARR_ANCHOR+:FRAMES_W];
    for (k = 5; k <= 13; k = k + 1) begin
      mu0_pipe[k] <= mu0_pipe[k-1];
      anchor_pipe[k] <= anchor_pipe[k-1];
    end
  end

  // stage 4 to 6: mean deviation over the preamble, Q.20 samples
  localparam signed [RPOS_W-1:0] DEV_MAX = (1 <<< (DEV_W - 1)) - 1;
  localparam signed [RPOS_W-1:0] DEV_MIN = -(1 <<< (DEV_W - 1));
  reg signed [DEV_W-1:0] dev_short;
  reg signed [DEV_W+16:0] s5_dev_prod_reg;
  reg signed [ACC_W-1:0] s6_acc_reg;
  reg [15:0] s4_recip_reg;
  reg signed [RPOS_W-1:0] rpos_pipe[5:13];
  wire signed [ACC_W-1:0] c5_acc;
  // the product is scaled to Q.20 and the accumulator width bounds it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DEV_W+16:0] dev_term;
  /* verilator lint_on UNUSEDSIGNAL */

  assign c5_acc   = arr_pipe[5][ARR_ACC+:ACC_W];
  assign dev_term = s5_dev_prod_reg >>> (MU_W - 2 + RECIP_FRAC - 20);

  always @(*) begin
    if ((s4_dev_reg >>> 2) > DEV_MAX) begin
      dev_short = {1'b0, {(DEV_W - 1) {1'b1}}};
    end else if ((s4_dev_reg >>> 2) < DEV_MIN) begin
      dev_short = {1'b1, {(DEV_W - 1) {1'b0}}};
    end else begin
      dev_short = s4_dev_reg[DEV_W+1:2];
    end
  end

  always @(posedge clk) begin
    s4_recip_reg <= recip_length(segments3);
    s5_dev_prod_reg <= dev_short * $signed({1'b0, s4_recip_reg});
    s6_acc_reg <= c5_acc + dev_term[ACC_W-1:0];

    rpos_pipe[5] <= s4_rpos_reg;
    for (k = 6; k <= 13; k = k + 1) begin
      rpos_pipe[k] <= rpos_pipe[k-1];
    end
  end

  reg signed [ACC_W-1:0] acc_new_pipe[7:13];

  always @(posedge clk) begin
    acc_new_pipe[7] <= s6_acc_reg;
    for (k = 8; k <= 13; k = k + 1) begin
      acc_new_pipe[k] <= acc_new_pipe[k-1];
    end
  end

  // stage 4 to 9: estimator gain over the preamble, sum of g(n) s_k s_k-n / L in Q.24
  reg [KAPPA_LAGS-1:0] s4_kflip_reg;
  reg [KAPPA_LAGS-1:0] s4_kvalid_reg;
  reg signed [KSUM_W-1:0] s5_kpair_reg[0:KAPPA_LAGS/2-1];
  reg signed [KSUM_W-1:0] s6_kquad_reg[0:1];
  reg signed [KSUM_W-1:0] s7_kterm_reg;
  reg signed [KSUM_W+16:0] s8_kprod_reg;
  reg [15:0] recip_pipe[5:7];
  reg signed [KACC_W-1:0] kacc_new_pipe[9:13];
  wire [KAPPA_LAGS-1:0] khist3;
  wire [KAPPA_LAGS-1:0] kvalid3;
  wire signed [KACC_W-1:0] kacc8;
  // the product keeps Q.24 and drops the bits below it
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [KSUM_W+16:0] kprod_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign khist3 = arr_pipe[3][ARR_KHIST+:KAPPA_LAGS];
  assign kvalid3 = arr_pipe[3][ARR_KVALID+:KAPPA_LAGS];
  assign kacc8 = arr_pipe[8][ARR_KACC+:KACC_W];
  assign kprod_shifted = s8_kprod_reg >>> (RECIP_FRAC + KAPPA_FRAC - 24);

  function automatic signed [KSUM_W-1:0] lag_term(input integer lag, input flip, input valid);
    reg signed [KSUM_W-1:0] slope;
    begin
      slope = $signed(KAPPA_LAG[16*lag+:KSUM_W]);
      if (!valid) lag_term = {KSUM_W{1'b0}};
      else if (flip) lag_term = -slope;
      else lag_term = slope;
    end
  endfunction

  always @(posedge clk) begin
    s4_kflip_reg  <= khist3 ^ {KAPPA_LAGS{pre_bit3}};
    s4_kvalid_reg <= kvalid3;
    for (k = 0; k < KAPPA_LAGS / 2; k = k + 1) begin
      s5_kpair_reg[k] <= lag_term(2 * k + 1, s4_kflip_reg[2*k], s4_kvalid_reg[2*k]) +
          lag_term(2 * k + 2, s4_kflip_reg[2*k+1], s4_kvalid_reg[2*k+1]);
    end
    s6_kquad_reg[0] <= s5_kpair_reg[0] + s5_kpair_reg[1];
    s6_kquad_reg[1] <= s5_kpair_reg[2] + s5_kpair_reg[3];
    s7_kterm_reg <= s6_kquad_reg[0] + s6_kquad_reg[1];
    recip_pipe[5] <= s4_recip_reg;
    recip_pipe[6] <= recip_pipe[5];
    recip_pipe[7] <= recip_pipe[6];
    s8_kprod_reg <= s7_kterm_reg * $signed({1'b0, recip_pipe[7]});
    kacc_new_pipe[9] <= kacc8 + kprod_shifted[KACC_W-1:0];
    for (k = 10; k <= 13; k = k + 1) begin
      kacc_new_pipe[k] <= kacc_new_pipe[k-1];
    end
  end

  // stage 8: coherent correlation over the preamble
  reg signed  [C_W-1:0] c_new_pipe  [9:13][0:1];
  wire signed [C_W-1:0] c8_i;
  wire signed [C_W-1:0] c8_q;
  wire signed [C_W-1:0] ysym_wide_i;
  wire signed [C_W-1:0] ysym_wide_q;

  assign c8_i = arr_pipe[8][ARR_C_I+:C_W];
  assign c8_q = arr_pipe[8][ARR_C_Q+:C_W];
  assign ysym_wide_i = {{(C_W - SW) {in_sym_i[SW-1]}}, in_sym_i};
  assign ysym_wide_q = {{(C_W - SW) {in_sym_q[SW-1]}}, in_sym_q};

  always @(posedge clk) begin
    // known symbol bit 1 means -1
    if (pre_sym8) begin
      c_new_pipe[9][0] <= pre_bit8 ? c8_i - ysym_wide_i : c8_i + ysym_wide_i;
      c_new_pipe[9][1] <= pre_bit8 ? c8_q - ysym_wide_q : c8_q + ysym_wide_q;
    end else begin
      c_new_pipe[9][0] <= c8_i;
      c_new_pipe[9][1] <= c8_q;
    end
    for (k = 10; k <= 13; k = k + 1) begin
      c_new_pipe[k][0] <= c_new_pipe[k-1][0];
      c_new_pipe[k][1] <= c_new_pipe[k-1][1];
    end
  end

  // stage 12: derivative sums of the previous sample's preamble strobe
  reg signed  [D_W-1:0] s13_d_i_reg;
  reg signed  [D_W-1:0] s13_d_q_reg;
  wire signed [D_W-1:0] d12_i;
  wire signed [D_W-1:0] d12_q;
  wire signed [D_W-1:0] der_i_wide;
  wire signed [D_W-1:0] der_q_wide;

  assign d12_i = arr_pipe[12][ARR_D_I+:D_W];
  assign d12_q = arr_pipe[12][ARR_D_Q+:D_W];
  assign der_i_wide = {{(D_W - DER_W) {der_i[DER_W-1]}}, der_i};
  assign der_q_wide = {{(D_W - DER_W) {der_q[DER_W-1]}}, der_q};

  always @(posedge clk) begin
    if (ev_consume_pipe[12]) begin
      s13_d_i_reg <= ev_bit_pipe[12] ? d12_i - der_i_wide : d12_i + der_i_wide;
      s13_d_q_reg <= ev_bit_pipe[12] ? d12_q - der_q_wide : d12_q + der_q_wide;
    end else begin
      s13_d_i_reg <= d12_i;
      s13_d_q_reg <= d12_q;
    end
  end

  // stage 13: context write-back
  reg signed [C_W-1:0] c_i_next;
  reg signed [C_W-1:0] c_q_next;
  reg signed [D_W-1:0] d_i_next;
  reg signed [D_W-1:0] d_q_next;
  reg signed [ACC_W-1:0] acc_next;
  reg ev_valid_next;
  reg ev_bit_next;
  reg [MU_W-1:0] ev_mu_next;
  reg signed [C_W-1:0] ended_c_i;
  reg signed [C_W-1:0] ended_c_q;
  reg signed [D_W-1:0] ended_d_i;
  reg signed [D_W-1:0] ended_d_q;
  reg signed [ACC_W-1:0] ended_acc;
  reg [KAPPA_LAGS-1:0] khist_next;
  reg [KAPPA_LAGS-1:0] kvalid_next;
  reg signed [KACC_W-1:0] kacc_next;
  reg signed [KACC_W-1:0] ended_kacc;
  wire [KAPPA_LAGS-1:0] khist13;
  wire [KAPPA_LAGS-1:0] kvalid13;
  wire signed [KACC_W-1:0] kacc13;
  wire signed [ACC_W-1:0] acc13;

  assign acc13 = arr_pipe[13][ARR_ACC+:ACC_W];
  assign khist13 = arr_pipe[13][ARR_KHIST+:KAPPA_LAGS];
  assign kvalid13 = arr_pipe[13][ARR_KVALID+:KAPPA_LAGS];
  assign kacc13 = arr_pipe[13][ARR_KACC+:KACC_W];

  always @(*) begin
    c_i_next = c_new_pipe[13][0];
    c_q_next = c_new_pipe[13][1];
    d_i_next = s13_d_i_reg;
    d_q_next = s13_d_q_reg;
    if (pre_sym13) begin
      acc_next = acc_new_pipe[13];
    end else begin
      acc_next = acc13;
    end

    if (sample13) begin
      ev_valid_next = pre_sym13;
      ev_bit_next = pre_bit13;
      ev_mu_next = mu_sym_pipe[13];
    end else begin
      ev_valid_next = arr_pipe[13][ARR_EV_VALID];
      ev_bit_next = arr_pipe[13][ARR_EV_BIT];
      ev_mu_next = arr_pipe[13][ARR_EV_MU+:MU_W];
    end

    ended_c_i = c_i_next;
    ended_c_q = c_q_next;
    ended_d_i = d_i_next;
    ended_d_q = d_q_next;
    if (pre_sym13) begin
      khist_next  = {khist13[KAPPA_LAGS-2:0], pre_bit13};
      kvalid_next = {kvalid13[KAPPA_LAGS-2:0], 1'b1};
      kacc_next   = kacc_new_pipe[13];
    end else begin
      khist_next  = khist13;
      kvalid_next = kvalid13;
      kacc_next   = kacc13;
    end

    ended_acc  = acc_next;
    ended_kacc = kacc_next;

    // a launch starts every sum from zero
    if (launch13) begin
      c_i_next = {C_W{1'b0}};
      c_q_next = {C_W{1'b0}};
      d_i_next = {D_W{1'b0}};
      d_q_next = {D_W{1'b0}};
      acc_next = {ACC_W{1'b0}};
      ev_valid_next = 1'b0;
      ev_bit_next = 1'b0;
      ev_mu_next = {MU_W{1'b0}};
      khist_next = {KAPPA_LAGS{1'b0}};
      kvalid_next = {KAPPA_LAGS{1'b0}};
      kacc_next = {KACC_W{1'b0}};
    end

    arr_wr = {ARR_W{1'b0}};
    arr_wr[ARR_KACC+:KACC_W] = kacc_next;
    arr_wr[ARR_KHIST+:KAPPA_LAGS] = khist_next;
    arr_wr[ARR_KVALID+:KAPPA_LAGS] = kvalid_next;
    arr_wr[ARR_C_I+:C_W] = c_i_next;
    arr_wr[ARR_C_Q+:C_W] = c_q_next;
    arr_wr[ARR_D_I+:D_W] = d_i_next;
    arr_wr[ARR_D_Q+:D_W] = d_q_next;
    arr_wr[ARR_ACC+:ACC_W] = acc_next;
    arr_wr[ARR_RPOS+:RPOS_W] = rpos_pipe[13];
    arr_wr[ARR_MU0+:MU_W] = mu0_pipe[13];
    arr_wr[ARR_ANCHOR+:FRAMES_W] = anchor_pipe[13];
    arr_wr[ARR_EV_VALID] = ev_valid_next;
    arr_wr[ARR_EV_BIT] = ev_bit_next;
    arr_wr[ARR_EV_MU+:MU_W] = ev_mu_next;
  end

  // arrival estimate for the end record, which may also launch the next burst
  cnr_timing_arrival #(
      .C_W   (C_W),
      .D_W   (D_W),
      .BASE_W(ACC_W),
      .MU_W  (MU_W),
      .KACC_W(KACC_W)
  ) u_arrival (
      .clk         (clk),
      .in_c_i      (ended_c_i),
      .in_c_q      (ended_c_q),
      .in_d_i      (ended_d_i),
      .in_d_q      (ended_d_q),
      .in_base     (ended_acc),
      .in_mu0      (mu0_pipe[13]),
      .in_anchor   (anchor_pipe[13]),
      .in_kappa_sum(ended_kacc),
      .out_lo      (out_arrival_lo),
      .out_frac    (out_arrival_frac)
  );

endmodule
