`include "cnr_defs.vh"

module cnr_mf_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer LATENCY = 10
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    in_valid,
    input wire [  `CNR_CAR_W-1:0] in_carrier,
    input wire                    in_sample_valid,
    input wire [`CNR_FRAME_W-1:0] in_frame,
    input wire [ `CNR_SNUM_W-1:0] in_sample_num,
    input wire                    mf_valid,
    input wire [  `CNR_CAR_W-1:0] mf_carrier,
    input wire                    mf_sample_valid,
    input wire                    mf_gap,
    input wire [`CNR_FRAME_W-1:0] mf_frame,
    input wire [ `CNR_SNUM_W-1:0] mf_sample_num,
    input wire [   `CNR_MF_W-1:0] mf_i,
    input wire [   `CNR_MF_W-1:0] mf_q
);

  // input record delayed to the output
  logic [LATENCY:0] settled;
  logic [LATENCY:0] delayed_valid;
  logic [LATENCY:0] delayed_sample;
  logic [`CNR_CAR_W-1:0] delayed_carrier[LATENCY+1];
  logic [`CNR_FRAME_W-1:0] delayed_frame[LATENCY+1];
  logic [`CNR_SNUM_W-1:0] delayed_num[LATENCY+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[LATENCY-1:0], 1'b1};
    end
    delayed_valid <= {delayed_valid[LATENCY-1:0], in_valid};
    delayed_sample <= {delayed_sample[LATENCY-1:0], in_sample_valid};
    delayed_carrier[0] <= in_carrier;
    delayed_frame[0] <= in_frame;
    delayed_num[0] <= in_sample_num;
    for (int k = 1; k <= LATENCY; k++) begin
      delayed_carrier[k] <= delayed_carrier[k-1];
      delayed_frame[k] <= delayed_frame[k-1];
      delayed_num[k] <= delayed_num[k-1];
    end
  end

  a_record :
  assert property (@(posedge clk) disable iff (!rst_n) settled[LATENCY] |->
      mf_valid == delayed_valid[LATENCY-1] &&
      (!mf_valid || (mf_carrier == delayed_carrier[LATENCY-1] &&
                     mf_sample_valid == delayed_sample[LATENCY-1] &&
                     mf_sample_num == delayed_num[LATENCY-1])))
  else $error("matched-filter record does not follow its input");

  a_centre_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled[LATENCY] && mf_sample_valid |-> mf_frame <= delayed_frame[LATENCY-1])
  else $error("centre frame after the input frame");

  a_carrier_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_carrier) < NUM_CARRIERS)
  else $error("input record for carrier %0d out of range", in_carrier);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !mf_sample_valid |-> mf_i == '0 && mf_q == '0 && !mf_gap)
  else $error("record without a sample carries data");

endmodule

bind cnr_mf cnr_mf_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .LATENCY     (DELAY)
) u_mf_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_carrier     (in_carrier),
    .in_sample_valid(in_sample_valid),
    .in_frame       (in_frame),
    .in_sample_num  (in_sample_num),
    .mf_valid       (mf_valid),
    .mf_carrier     (mf_carrier),
    .mf_sample_valid(mf_sample_valid),
    .mf_gap         (mf_gap),
    .mf_frame       (mf_frame),
    .mf_sample_num  (mf_sample_num),
    .mf_i           (mf_i),
    .mf_q           (mf_q)
);
