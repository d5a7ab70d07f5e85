`include "cnr_defs.vh"

module cnr_acq_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     mf_valid,
    input wire [   `CNR_CAR_W-1:0] mf_carrier,
    input wire                     mf_sample_valid,
    input wire                     srch_valid,
    input wire [   `CNR_CAR_W-1:0] srch_carrier,
    input wire                     srch_active,
    input wire                     srch_first,
    input wire                     srch_last,
    input wire [   `CNR_SEG_W-1:0] srch_segments,
    input wire [  `CNR_CAND_W-1:0] srch_index,
    input wire                     est_valid,
    input wire [   `CNR_SEG_W-1:0] est_segments,
    input wire                     res_valid,
    input wire [   `CNR_CAR_W-1:0] res_carrier,
    input wire [  `CNR_QIDX_W-1:0] res_qidx,
    input wire                     res_found,
    input wire [  `CNR_CAND_W-1:0] res_index,
    input wire [  `CNR_FRAC_W-1:0] res_frac,
    input wire [ `CNR_PHASE_W-1:0] res_freq,
    input wire [  `CNR_GAIN_W-1:0] res_gain,
    input wire [`CNR_METRIC_W-1:0] res_peak,
    input wire [`CNR_METRIC_W-1:0] res_runner,
    input wire [`CNR_METRIC_W-1:0] res_thresh
);

  localparam integer DELAY = `CNR_BC_LATENCY;
  localparam integer CAR_W = $clog2(NUM_CARRIERS);

  // matched-filter record as the search tag sees it
  logic [DELAY-1:0] valid_pipe;
  logic [DELAY-1:0] sample_valid_pipe;
  logic [`CNR_CAR_W-1:0] carrier_pipe[DELAY];

  // per-carrier window state, for the ordering checks
  logic [NUM_CARRIERS-1:0] open_window;
  logic [`CNR_CAND_W-1:0] next_index[NUM_CARRIERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DELAY-2:0], mf_valid};
    end
    sample_valid_pipe <= {sample_valid_pipe[DELAY-2:0], mf_sample_valid};
    carrier_pipe[0]   <= mf_carrier;
    for (int d = 1; d < DELAY; d++) begin
      carrier_pipe[d] <= carrier_pipe[d-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_window <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        next_index[c] <= '0;
      end
    end else if (srch_valid && srch_active && int'(srch_carrier) < NUM_CARRIERS) begin
      open_window[srch_carrier[CAR_W-1:0]] <= !srch_last;
      next_index[srch_carrier[CAR_W-1:0]]  <= srch_index + 1'b1;
    end
  end

  a_carrier_range :
  assert property (@(posedge clk) disable iff (!rst_n) mf_valid |-> int'(mf_carrier) < NUM_CARRIERS)
  else $error("matched-filter record for carrier %0d out of range", mf_carrier);

  a_tag_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      srch_valid |-> valid_pipe[DELAY-1] && srch_carrier == carrier_pipe[DELAY-1])
  else
    $error(
        "search tag for carrier %0d does not match the record of carrier %0d",
        srch_carrier,
        carrier_pipe[DELAY-1]
    );

  a_active_sample :
  assert property (@(posedge clk) disable iff (!rst_n) srch_valid && srch_active |-> sample_valid_pipe[DELAY-1])
  else $error("search candidate on an idle slot of carrier %0d", srch_carrier);

  a_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      srch_valid && srch_active |-> srch_segments >= `CNR_SEG_MIN && int'(srch_segments) <= MAX_PREAMBLE / 8)
  else $error("search tag with %0d segments", srch_segments);

  a_last_active :
  assert property (@(posedge clk) disable iff (!rst_n) srch_valid && srch_last |-> srch_active)
  else $error("last candidate flag without a candidate");

  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n) srch_valid && srch_active && srch_first |-> srch_index == 0)
  else $error("first candidate with index %0d", srch_index);

  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      srch_valid && srch_active && !srch_first |->
      open_window[srch_carrier[CAR_W-1:0]] && srch_index == next_index[srch_carrier[CAR_W-1:0]])
  else $error("candidate %0d of carrier %0d out of order", srch_index, srch_carrier);

  // the estimator's scale table is filled only for the segment counts that validation lets through
  a_est_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid |-> est_segments >= `CNR_SEG_W'(4) && est_segments <= `CNR_SEG_W'(MAX_PREAMBLE / 8))
  else $error("estimator takes %0d segments", est_segments);

  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !$isunknown(
      {
        res_carrier,
        res_qidx,
        res_found,
        res_index,
        res_frac,
        res_freq,
        res_gain,
        res_peak,
        res_runner,
        res_thresh
      }
  ))
  else $error("acquisition result with unknown bits");

  // a saturated threshold no longer tells a missed window from a found one
  a_res_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && (res_found || res_thresh != {`CNR_METRIC_W{1'b1}}) |-> res_found == (res_peak >= res_thresh))
  else
    $error(
        "reported peak %0d and threshold %0d disagree with found %0d",
        res_peak,
        res_thresh,
        res_found
    );

  a_res_frac_range :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $signed(
      res_frac
  ) >= -8'sd64 && $signed(
      res_frac
  ) <= 8'sd64)
  else $error("fractional timing %0d outside half a sample", $signed(res_frac));

  a_res_missed_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_found |-> res_frac == 0 && res_freq == 0 && res_gain == 0 && res_runner <= res_peak)
  else $error("missed window with estimates or a runner-up above its best candidate");

endmodule

bind cnr_acq cnr_acq_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .MAX_PREAMBLE(MAX_PREAMBLE)
) u_acq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .mf_valid       (mf_valid),
    .mf_carrier     (mf_carrier),
    .mf_sample_valid(mf_sample_valid),
    .srch_valid     (srch_valid),
    .srch_carrier   (srch_carrier),
    .srch_active    (srch_active),
    .srch_first     (srch_first),
    .srch_last      (srch_last),
    .srch_segments  (srch_segments),
    .srch_index     (srch_index),
    .est_valid      (end_valid),
    .est_segments   (end_segments),
    .res_valid      (res_valid),
    .res_carrier    (res_carrier),
    .res_qidx       (res_qidx),
    .res_found      (res_found),
    .res_index      (res_index),
    .res_frac       (res_frac),
    .res_freq       (res_freq),
    .res_gain       (res_gain),
    .res_peak       (res_peak),
    .res_runner     (res_runner),
    .res_thresh     (res_thresh)
);
