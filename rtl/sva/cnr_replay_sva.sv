`include "cnr_defs.vh"

module cnr_replay_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer LATENCY = 13
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     mf_valid,
    input wire [   `CNR_CAR_W-1:0] mf_carrier,
    input wire                     mf_sample_valid,
    input wire                     rpl_valid,
    input wire [   `CNR_CAR_W-1:0] rpl_carrier,
    input wire                     rpl_launch,
    input wire                     rpl_abort,
    input wire                     rp_valid,
    input wire [   `CNR_CAR_W-1:0] rp_carrier,
    input wire                     rp_sample_valid,
    input wire                     rp_gap,
    input wire [`CNR_SAMPLE_W-1:0] rp_i,
    input wire [`CNR_SAMPLE_W-1:0] rp_q,
    input wire                     rp_launch,
    input wire                     rp_abort
);

  localparam integer TAG = `CNR_BC_LATENCY;

  // live record and tag delayed to the replay output
  logic [LATENCY:0] settled;
  logic [LATENCY:0] live_valid;
  logic [LATENCY:0] live_sample;
  logic [`CNR_CAR_W-1:0] live_carrier[LATENCY+1];
  logic [LATENCY:0] tag_launch;
  logic [LATENCY:0] tag_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[LATENCY-1:0], 1'b1};
    end
    live_valid <= {live_valid[LATENCY-1:0], mf_valid};
    live_sample <= {live_sample[LATENCY-1:0], mf_valid && mf_sample_valid};
    live_carrier[0] <= mf_carrier;
    for (int k = 1; k <= LATENCY; k++) begin
      live_carrier[k] <= live_carrier[k-1];
    end
    tag_launch <= {tag_launch[LATENCY-1:0], rpl_valid && rpl_launch};
    tag_abort  <= {tag_abort[LATENCY-1:0], rpl_valid && rpl_abort};
  end

  a_tag_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_valid |-> settled[TAG] && live_valid[TAG-1] && rpl_carrier == live_carrier[TAG-1])
  else $error("launch tag for carrier %0d does not match the delayed record", rpl_carrier);

  a_launch_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_valid && (rpl_launch || rpl_abort) |-> live_sample[TAG-1])
  else $error("launch or abort on a visit without a sample");

  a_carrier_range :
  assert property (@(posedge clk) disable iff (!rst_n) mf_valid |-> int'(mf_carrier) < NUM_CARRIERS)
  else $error("live record for carrier %0d out of range", mf_carrier);

  a_bank_parity :
  assert property (@(posedge clk) disable iff (!rst_n) mf_valid && mf_sample_valid && $past(
      mf_valid && mf_sample_valid
  ) |-> mf_carrier[0] != $past(
      mf_carrier[0]
  ))
  else $error("two ring accesses of one bank parity in a row");

  a_record :
  assert property (@(posedge clk) disable iff (!rst_n) settled[LATENCY] |->
      rp_valid == live_valid[LATENCY-1] && (!rp_valid || rp_carrier == live_carrier[LATENCY-1]))
  else $error("replay record does not follow the live record");

  a_replay_on_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled[LATENCY] && rp_sample_valid |-> live_sample[LATENCY-1])
  else $error("replayed sample on a visit without a live sample");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rp_sample_valid |-> rp_i == '0 && rp_q == '0 && !rp_gap)
  else $error("replay record without a sample carries data");

  a_tag_inband :
  assert property (@(posedge clk) disable iff (!rst_n) settled[LATENCY] |->
      rp_launch == tag_launch[LATENCY-TAG-1] && rp_abort == tag_abort[LATENCY-TAG-1])
  else $error("launch or abort not aligned with its sample");

endmodule

bind cnr_replay cnr_replay_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .LATENCY     (TAG_STAGE + DEROT_LATENCY)
) u_replay_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .mf_valid       (mf_valid),
    .mf_carrier     (mf_carrier),
    .mf_sample_valid(mf_sample_valid),
    .rpl_valid      (rpl_valid),
    .rpl_carrier    (rpl_carrier),
    .rpl_launch     (rpl_launch),
    .rpl_abort      (rpl_abort),
    .rp_valid       (rp_valid),
    .rp_carrier     (rp_carrier),
    .rp_sample_valid(rp_sample_valid),
    .rp_gap         (rp_gap),
    .rp_i           (rp_i),
    .rp_q           (rp_q),
    .rp_launch      (rp_launch),
    .rp_abort       (rp_abort)
);
