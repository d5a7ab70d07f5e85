`include "cnr_defs.vh"

module cnr_timing_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer LATENCY = 36
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   rp_valid,
    input wire [ `CNR_CAR_W-1:0] rp_carrier,
    input wire                   rp_sample_valid,
    input wire                   rp_launch,
    input wire                   tm_valid,
    // carrier numbers at or above NUM_CARRIERS never occur
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `CNR_CAR_W-1:0] tm_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            1:0] tm_count,
    input wire                   tm_sym,
    input wire                   tm_sym_sel,
    input wire [`CNR_KIND_W-1:0] tm_kind,
    input wire                   tm_known,
    input wire                   tm_pre_end,
    input wire                   tm_last,
    input wire [ `CNR_BST_W-1:0] tm_state,
    input wire                   tm_launch,
    input wire                   tm_abort,
    input wire                   tm_gap,
    input wire                   tm_end,
    input wire [ `CNR_OUT_W-1:0] tm_outcome,
    input wire [ `CNR_RSN_W-1:0] tm_reason,
    input wire                   tm_tlock
);

  localparam integer INDEX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  wire [INDEX_W-1:0] tm_index = tm_carrier[INDEX_W-1:0];

  // record delayed by the unit latency, and the bursts open per carrier
  logic [LATENCY:1] valid_d;
  logic [`CNR_CAR_W-1:0] carrier_d[LATENCY+1];
  logic [NUM_CARRIERS-1:0] open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[LATENCY-1:1], rp_valid};
    end
    carrier_d[1] <= rp_carrier;
    for (int k = 2; k <= LATENCY; k++) carrier_d[k] <= carrier_d[k-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else if (tm_valid) begin
      if (tm_end || tm_abort) open[tm_index] <= 1'b0;
      if (tm_launch) open[tm_index] <= 1'b1;
    end
  end

  a_idle_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tm_valid |-> {tm_count, tm_sym, tm_sym_sel, tm_kind, tm_known, tm_pre_end, tm_last, tm_state, tm_launch,
                     tm_abort, tm_gap, tm_end, tm_outcome, tm_reason, tm_tlock} == '0)
  else $error("control fields not zero between records");

  a_launch_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid && rp_launch |-> rp_sample_valid)
  else $error("launch on a visit without a sample");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      tm_valid == valid_d[LATENCY] && (!tm_valid || tm_carrier == carrier_d[LATENCY]))
  else $error("timing record out of step with the replay record");

  a_symbol_in_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      tm_valid && tm_sym |-> tm_count != 2'd0 && (!tm_sym_sel || tm_count == 2'd2))
  else $error("symbol strobe outside the interpolants");

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tm_valid && tm_last |-> tm_sym && tm_kind == `CNR_KIND_DATA && tm_end && tm_outcome == `CNR_OUT_FOUND)
  else $error("last symbol without a found end");

  a_pre_end :
  assert property (@(posedge clk) disable iff (!rst_n) tm_valid && tm_pre_end |-> tm_sym && tm_kind == `CNR_KIND_PREAMBLE)
  else $error("preamble end on a non-preamble symbol");

  a_end_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      tm_valid && tm_end |-> tm_last || tm_launch ||
      (tm_outcome == `CNR_OUT_MISSED && tm_reason == `CNR_RSN_TIMING))
  else $error("burst ended without last symbol, launch or timeout");

  a_end_open :
  assert property (@(posedge clk) disable iff (!rst_n) tm_valid && tm_end |-> open[tm_index])
  else $error("end of a burst that is not open");

  a_quiet_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) tm_valid && !open[tm_index] |-> tm_count == 2'd0)
  else $error("interpolants for a carrier without a burst");

  // a launch record that ends an open burst carries the state of that burst
  a_launch_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      tm_valid && tm_launch |-> tm_state ==
      ((open[tm_index] && !tm_abort && tm_tlock) ? `CNR_BST_TRAINING : `CNR_BST_TIMING))
  else $error("launch record not in the state of the burst it ends or the timing state");

endmodule

bind cnr_timing cnr_timing_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .LATENCY     (OUT_STAGE)
) u_timing_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .rp_valid       (rp_valid),
    .rp_carrier     (rp_carrier),
    .rp_sample_valid(rp_sample_valid),
    .rp_launch      (rp_launch),
    .tm_valid       (tm_valid),
    .tm_carrier     (tm_carrier),
    .tm_count       (tm_count),
    .tm_sym         (tm_sym),
    .tm_sym_sel     (tm_sym_sel),
    .tm_kind        (tm_kind),
    .tm_known       (tm_known),
    .tm_pre_end     (tm_pre_end),
    .tm_last        (tm_last),
    .tm_state       (tm_state),
    .tm_launch      (tm_launch),
    .tm_abort       (tm_abort),
    .tm_gap         (tm_gap),
    .tm_end         (tm_end),
    .tm_outcome     (tm_outcome),
    .tm_reason      (tm_reason),
    .tm_tlock       (tm_tlock)
);
