`include "cnr_defs.vh"

module cnr_carrier_sva #(
    parameter integer CTX_AW = 5
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   tm_valid,
    input wire                   fine_valid,
    input wire [     CTX_AW-1:0] fine_ctx,
    input wire                   eqc_preamble,
    input wire                   eqc_launch,
    input wire                   eqo_valid,
    input wire [ `CNR_CAR_W-1:0] eqo_carrier,
    input wire                   sym_valid,
    input wire [ `CNR_CAR_W-1:0] sym_carrier,
    input wire                   sym_strobe,
    input wire                   sym_end,
    input wire                   sym_launch,
    input wire [ `CNR_OUT_W-1:0] sym_outcome,
    input wire [ `CNR_RSN_W-1:0] sym_reason,
    input wire [`CNR_SLIP_W-1:0] sym_slips,
    input wire                   sym_clock,
    input wire                   rec_valid,
    input wire [     CTX_AW-1:0] rec_ctx,
    input wire                   rec_sym,
    input wire                   rec_pre,
    input wire                   rec_launch,
    input wire                   hold_pass
);

  // the equalizer record follows the timing record by nine cycles, the output by fourteen more. The
  // antecedents take the sampled rst_n, because disable iff reads rst_n after the clock edge and so lets the
  // attempt that starts at the last edge of a one-cycle reset run on into the cleared pipeline
  a_input_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tm_valid |-> ##9 eqo_valid);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && eqo_valid |-> ##14 sym_valid);
  // carrier of each equalizer record, fourteen records back
  reg     [`CNR_CAR_W-1:0] carrier_pipe[1:14];
  integer                  k;

  always @(posedge clk) begin
    carrier_pipe[1] <= eqo_carrier;
    for (k = 2; k <= 14; k = k + 1) begin
      carrier_pipe[k] <= carrier_pipe[k-1];
    end
  end

  a_carrier :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> sym_carrier == carrier_pipe[14]);

  // records reach the fine-frequency estimator in slot order, so one carrier's records are never
  // adjacent, and its labels come only with the record one cycle ahead of them
  a_fine_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fine_valid && $past(
      rst_n && fine_valid
  ) |-> fine_ctx != $past(
      fine_ctx
  ));
  a_fine_labels :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (eqc_preamble || eqc_launch) |-> $past(
      rst_n && fine_valid
  ));

  // a preamble symbol comes only after a launch of its carrier since reset
  reg [(1<<CTX_AW)-1:0] launched_reg;
  reg [     CTX_AW-1:0] label_ctx_reg;

  always @(posedge clk) begin
    label_ctx_reg <= fine_ctx;
    if (!rst_n) begin
      launched_reg <= {(1 << CTX_AW) {1'b0}};
    end else if (eqc_launch) begin
      launched_reg[label_ctx_reg] <= 1'b1;
    end
  end

  a_fine_launch_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && eqc_preamble |-> launched_reg[label_ctx_reg]);

  a_strobe_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sym_strobe || sym_end || sym_launch |-> sym_valid);

  // a found burst carries no reason, a missed one always does
  a_found_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_end && sym_outcome == `CNR_OUT_FOUND |-> sym_reason == `CNR_RSN_NONE);
  a_missed_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_end && sym_outcome == `CNR_OUT_MISSED |-> sym_reason != `CNR_RSN_NONE);
  c_slip_reported :
  cover property (@(posedge clk) disable iff (!rst_n) sym_end && sym_slips != 4'd0);

  // clock flag only with the class test of the burst's last preamble symbol, which a launch clears after
  // the end of the burst before it on the same record
  reg  [(1<<CTX_AW)-1:0] held_reg;
  reg                    held_expect_reg;
  wire                   held_now = (rec_sym && rec_pre) ? hold_pass : held_reg[rec_ctx];

  always @(posedge clk) begin
    held_expect_reg <= held_now;
    if (!rst_n) begin
      held_reg <= {(1 << CTX_AW) {1'b0}};
    end else if (rec_valid) begin
      held_reg[rec_ctx] <= held_now && !rec_launch;
    end
  end

  a_clock_held :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid && sym_clock |-> held_expect_reg);
  c_clock_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      sym_end && sym_outcome == `CNR_OUT_FOUND && !sym_clock);

endmodule

bind cnr_carrier cnr_carrier_sva #(
    .CTX_AW(CTX_AW)
) u_carrier_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tm_valid    (tm_valid),
    .fine_valid  (head_valid_pipe[1]),
    .fine_ctx    (head_ctx_pipe[1]),
    .eqc_preamble(eqc_preamble),
    .eqc_launch  (eqc_launch),
    .eqo_valid   (eqo_valid),
    .eqo_carrier (eqo_carrier),
    .sym_valid   (sym_valid),
    .sym_carrier (sym_carrier),
    .sym_strobe  (sym_strobe),
    .sym_end     (sym_end),
    .sym_launch  (sym_launch),
    .sym_outcome (sym_outcome),
    .sym_reason  (sym_reason),
    .sym_slips   (sym_slips),
    .sym_clock   (sym_clock),
    .rec_valid   (record_pipe[OUT_STAGE-1][R_VALID]),
    .rec_ctx     (record_pipe[OUT_STAGE-1][R_CAR+:CTX_AW]),
    .rec_sym     (record_pipe[OUT_STAGE-1][R_SYM]),
    .rec_pre     (record_pipe[OUT_STAGE-1][R_PRE]),
    .rec_launch  (record_pipe[OUT_STAGE-1][R_LAUNCH]),
    .hold_pass   (u_status.hold_pass_pipe[22])
);
