`include "cnr_defs.vh"

module cnr_ingest_sva #(
    parameter integer NUM_CARRIERS = 32
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`CNR_FRAME_W-1:0] frame_index,
    input wire [`CNR_FRAME_W-1:0] counter_offset,
    input wire [`CNR_FRAME_W-1:0] sample_count,
    input wire                    in_valid,
    input wire [  `CNR_CAR_W-1:0] in_carrier,
    input wire                    in_sample_valid,
    input wire                    in_gap,
    input wire [`CNR_FRAME_W-1:0] in_frame,
    input wire [ `CNR_SNUM_W-1:0] in_sample_num,
    input wire [   `CNR_IN_W-1:0] in_i,
    input wire [   `CNR_IN_W-1:0] in_q
);

  // valid-sample count per carrier
  logic [`CNR_SNUM_W-1:0] count   [`CNR_MAX_CARRIERS];
  logic                   started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        count[c] <= '0;
      end
      started <= 1'b0;
    end else begin
      started <= 1'b1;
      if (in_valid && in_sample_valid) begin
        count[in_carrier] <= in_sample_num + 1'b1;
      end
    end
  end

  function automatic logic [`CNR_CAR_W-1:0] next_slot(logic [`CNR_CAR_W-1:0] slot);
    return (int'(slot) == NUM_CARRIERS - 1) ? '0 : slot + 1'b1;
  endfunction

  a_carrier_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_carrier) < NUM_CARRIERS)
  else $error("record for carrier %0d out of range", in_carrier);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && $past(
      in_valid
  ) |-> in_carrier == next_slot(
      $past(in_carrier)
  ))
  else $error("consecutive records not in slot order");

  a_frame_step :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && $past(
      in_valid
  ) |-> in_frame == $past(
      in_frame
  ) + (in_carrier == '0))
  else $error("frame index does not step at slot 0");

  a_frame_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> frame_index >= $past(
      frame_index
  ))
  else $error("frame index went back");

  a_counter :
  assert property (@(posedge clk) disable iff (!rst_n) sample_count == frame_index + counter_offset)
  else $error("sample counter is not frame index plus offset");

  a_gap_sample :
  assert property (@(posedge clk) disable iff (!rst_n) in_gap |-> in_valid && in_sample_valid)
  else $error("gap on a record without a sample");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !in_sample_valid |-> in_i == '0 && in_q == '0)
  else $error("idle slot carries sample data");

  a_sample_num :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_sample_num == count[in_carrier])
  else $error("sample count of carrier %0d skipped", in_carrier);

endmodule

bind cnr_ingest cnr_ingest_sva #(
    .NUM_CARRIERS(NUM_CARRIERS)
) u_ingest_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_index    (frame_index),
    .counter_offset (counter_offset),
    .sample_count   (sample_count),
    .in_valid       (in_valid),
    .in_carrier     (in_carrier),
    .in_sample_valid(in_sample_valid),
    .in_gap         (in_gap),
    .in_frame       (in_frame),
    .in_sample_num  (in_sample_num),
    .in_i           (in_i),
    .in_q           (in_q)
);
