`include "cnr_defs.vh"

module cnr_acq #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer ETA_ENTRIES  = MAX_PREAMBLE / 8 + 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`CNR_ETA_W*ETA_ENTRIES-1:0] cfg_eta,
    input wire [          `CNR_SHIFT_W-1:0] cfg_hist_shift,

    input wire                  pre_wr_en,
    input wire [`CNR_CAR_W-1:0] pre_wr_carrier,
    input wire [           2:0] pre_wr_word,
    input wire [          31:0] pre_wr_data,

    input wire                  mf_valid,
    input wire [`CNR_CAR_W-1:0] mf_carrier,
    input wire                  mf_sample_valid,
    input wire [ `CNR_MF_W-1:0] mf_i,
    input wire [ `CNR_MF_W-1:0] mf_q,

    input wire                   srch_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the tag carrier only serves the bound checker, which compares it with the delayed record
    input wire [ `CNR_CAR_W-1:0] srch_carrier,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   srch_active,
    input wire                   srch_first,
    input wire                   srch_last,
    input wire [ `CNR_SEG_W-1:0] srch_segments,
    input wire [`CNR_QIDX_W-1:0] srch_qidx,
    input wire [`CNR_CAND_W-1:0] srch_index,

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

  // history rails, see the acquisition chapter for the choice of width
  localparam integer HIST_W = 10;
  localparam integer CAR_W = $clog2(NUM_CARRIERS);
  localparam integer NUM_SEG = MAX_PREAMBLE / 8;
  localparam integer LEVELS = $clog2(NUM_SEG);
  localparam integer C_W = HIST_W + 3;
  localparam integer P_W = 2 * C_W - 1;
  localparam integer SQ_W = 2 * HIST_W - 2;
  localparam integer S_W = P_W + LEVELS;
  localparam integer E_W = SQ_W + 4 + LEVELS;
  localparam integer T_W = E_W + 3;
  localparam integer CORR_LATENCY = 9 + LEVELS;
  localparam [`CNR_CAR_W:0] CARRIERS = NUM_CARRIERS[`CNR_CAR_W:0];

  generate
    if (MAX_PREAMBLE % 32 != 0 || ETA_ENTRIES != NUM_SEG + 1 || `CNR_BC_LATENCY != 3) begin : g_bad_params
      cnr_elab_error_acq_params u_error ();
    end
  endgenerate

  reg  [         `CNR_SHIFT_W-1:0] hist_shift_reg;

  // record up to the search tag
  reg  [                      2:0] valid_pipe_reg;
  reg  [                      2:0] sample_valid_pipe_reg;
  reg  [         3*`CNR_CAR_W-1:0] carrier_pipe_reg;
  wire [2*HIST_W*MAX_PREAMBLE-1:0] samples;
  wire [         MAX_PREAMBLE-1:0] signs;
  wire [           `CNR_SEG_W-1:0] seg_tag;
  wire [           `CNR_SEG_W-1:0] seg_hold;
  wire [        2*C_W*NUM_SEG-1:0] corr;
  wire [                  S_W-1:0] power_tag;
  wire [                  S_W-1:0] power_hold;
  wire [                  S_W-1:0] power_prior;
  wire [                  E_W-1:0] energy;
  wire [                  T_W-1:0] thresh;
  wire                             pass;

  // window end
  wire                             end_valid;
  wire [           `CNR_CAR_W-1:0] end_carrier;
  wire [          `CNR_QIDX_W-1:0] end_qidx;
  wire [           `CNR_SEG_W-1:0] end_segments;
  wire                             end_found;
  wire [          `CNR_CAND_W-1:0] end_index;
  wire [                  S_W-1:0] end_peak;
  wire [                  T_W-1:0] end_thresh;
  wire [                  S_W-1:0] end_runner;
  wire [                  E_W-1:0] end_energy;
  wire [                  S_W-1:0] end_before;
  wire [                  S_W-1:0] end_after;
  wire [        2*C_W*NUM_SEG-1:0] end_corr;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= 3'b000;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], mf_valid};
    end
  end

  // The history shift is registered at the input, because the quantizer rounds, shifts and saturates by
  // it in one cycle, which is more than the input port budget leaves. The quantizer works in the cycle
  // after the sample's arrival, so it sees the shift of that arrival cycle as before, and the gain
  // estimate sees a change one clock later.
  always @(posedge clk) begin
    hist_shift_reg <= cfg_hist_shift;
  end

  always @(posedge clk) begin
    sample_valid_pipe_reg <= {sample_valid_pipe_reg[1:0], mf_sample_valid};
    carrier_pipe_reg      <= {carrier_pipe_reg[2*`CNR_CAR_W-1:0], mf_carrier};
  end

  cnr_acq_hist #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .HIST_W      (HIST_W),
      .CAR_W       (CAR_W)
  ) u_hist (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_hist_shift (hist_shift_reg),
      .pre_wr_en      (pre_wr_en && ({1'b0, pre_wr_carrier} < CARRIERS)),
      .pre_wr_carrier (pre_wr_carrier[CAR_W-1:0]),
      .pre_wr_word    (pre_wr_word),
      .pre_wr_data    (pre_wr_data),
      .in_valid       (mf_valid),
      .in_carrier     (mf_carrier[CAR_W-1:0]),
      .in_sample_valid(mf_sample_valid),
      .in_i           (mf_i),
      .in_q           (mf_q),
      .out_samples    (samples),
      .out_signs      (signs)
  );

  cnr_acq_corr #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W       (CAR_W),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .ETA_ENTRIES (ETA_ENTRIES),
      .HIST_W      (HIST_W),
      .NUM_SEG     (NUM_SEG),
      .LEVELS      (LEVELS),
      .C_W         (C_W),
      .P_W         (P_W),
      .SQ_W        (SQ_W),
      .S_W         (S_W),
      .E_W         (E_W),
      .T_W         (T_W)
  ) u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_eta        (cfg_eta),
      .in_valid       (valid_pipe_reg[2]),
      .in_carrier     (carrier_pipe_reg[2*`CNR_CAR_W+:CAR_W]),
      .in_sample_valid(sample_valid_pipe_reg[2]),
      .in_samples     (samples),
      .in_signs       (signs),
      .in_seg_tag     (seg_tag),
      .in_seg_hold    (seg_hold),
      .out_corr       (corr),
      .out_power_tag  (power_tag),
      .out_power_hold (power_hold),
      .out_power_prior(power_prior),
      .out_energy     (energy),
      .out_thresh     (thresh),
      .out_pass       (pass)
  );

  cnr_acq_track #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_SEG     (NUM_SEG),
      .C_W         (C_W),
      .S_W         (S_W),
      .E_W         (E_W),
      .T_W         (T_W),
      .LATENCY     (CORR_LATENCY)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (valid_pipe_reg[2]),
      .in_carrier     (carrier_pipe_reg[2*`CNR_CAR_W+:`CNR_CAR_W]),
      .in_sample_valid(sample_valid_pipe_reg[2]),
      .srch_valid     (srch_valid),
      .srch_active    (srch_active),
      .srch_first     (srch_first),
      .srch_last      (srch_last),
      .srch_segments  (srch_segments),
      .srch_qidx      (srch_qidx),
      .srch_index     (srch_index),
      .seg_tag        (seg_tag),
      .seg_hold       (seg_hold),
      .corr           (corr),
      .power_tag      (power_tag),
      .power_hold     (power_hold),
      .power_prior    (power_prior),
      .energy         (energy),
      .thresh         (thresh),
      .pass           (pass),
      .end_valid      (end_valid),
      .end_carrier    (end_carrier),
      .end_qidx       (end_qidx),
      .end_segments   (end_segments),
      .end_found      (end_found),
      .end_index      (end_index),
      .end_peak       (end_peak),
      .end_thresh     (end_thresh),
      .end_runner     (end_runner),
      .end_energy     (end_energy),
      .end_before     (end_before),
      .end_after      (end_after),
      .end_corr       (end_corr)
  );

  cnr_acq_est #(
      .NUM_SEG(NUM_SEG),
      .LEVELS (LEVELS),
      .C_W    (C_W),
      .S_W    (S_W),
      .E_W    (E_W),
      .T_W    (T_W)
  ) u_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_hist_shift(hist_shift_reg),
      .in_valid      (end_valid),
      .in_carrier    (end_carrier),
      .in_qidx       (end_qidx),
      .in_segments   (end_segments),
      .in_found      (end_found),
      .in_index      (end_index),
      .in_peak       (end_peak),
      .in_thresh     (end_thresh),
      .in_runner     (end_runner),
      .in_energy     (end_energy),
      .in_before     (end_before),
      .in_after      (end_after),
      .in_corr       (end_corr),
      .res_valid     (res_valid),
      .res_carrier   (res_carrier),
      .res_qidx      (res_qidx),
      .res_found     (res_found),
      .res_index     (res_index),
      .res_frac      (res_frac),
      .res_freq      (res_freq),
      .res_gain      (res_gain),
      .res_peak      (res_peak),
      .res_runner    (res_runner),
      .res_thresh    (res_thresh)
  );

endmodule
