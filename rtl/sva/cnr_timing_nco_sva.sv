module cnr_timing_nco_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 6,
    parameter integer PHASE_F = 28,
    parameter integer STEP_W = 27
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire signed [ STEP_W-1:0] in_step,
    input wire                      out_valid,
    // carrier numbers at or above NUM_CARRIERS never occur
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [  CAR_W-1:0] out_carrier,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        [        1:0] out_count,
    input wire                      out_first_sym,
    input wire        [PHASE_F+1:0] out_pos0,
    input wire        [PHASE_F+1:0] out_pos1,
    input wire        [PHASE_F+1:0] out_phase,
    input wire                      out_pending,
    input wire                      out_running,
    input wire                      out_sample_valid,
    input wire                      out_launch
);

  localparam integer WIDE = PHASE_F + 4;
  localparam integer INDEX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  wire [INDEX_W-1:0] out_index = out_carrier[INDEX_W-1:0];

  // step of the visit, a skip since the last sample, and the phase left for the next visit
  logic signed [STEP_W-1:0] step_d1;
  logic signed [STEP_W-1:0] step_d2;
  logic [NUM_CARRIERS-1:0] skipped;
  logic [NUM_CARRIERS-1:0] have_phase;
  logic [NUM_CARRIERS-1:0] last_pending;
  logic [PHASE_F+1:0] last_phase[NUM_CARRIERS];
  logic [WIDE-1:0] advanced;
  logic [WIDE-1:0] resumed;
  wire [WIDE-1:0] one = {{3{1'b0}}, 1'b1, {PHASE_F{1'b0}}};
  wire steady = out_valid && out_sample_valid && out_running && !out_launch;
  wire after_symbol = out_count == 2'd2 && out_first_sym;
  wire [WIDE-1:0] step_wide = {{(WIDE - STEP_W) {step_d2[STEP_W-1]}}, step_d2};

  // after a symbol strobe and the midpoint in one sample, the next visit adds its own step
  always_comb begin
    if (out_count == 2'd0) advanced = {2'b00, out_pos0} - one;
    else if (out_count == 2'd1) advanced = {2'b00, out_pos0} + step_wide;
    else if (after_symbol) advanced = {2'b00, out_pos1};
    else advanced = {2'b00, out_pos1} + step_wide;
    resumed = {2'b00, last_phase[out_index]} + (last_pending[out_index] ? step_wide : {WIDE{1'b0}});
  end

  always_ff @(posedge clk) begin
    step_d1 <= in_step;
    step_d2 <= step_d1;
    if (!rst_n) begin
      skipped <= '0;
      have_phase <= '0;
    end else if (out_valid) begin
      if (out_sample_valid || out_launch) skipped[out_index] <= steady && out_count == 2'd0;
      last_phase[out_index]   <= out_phase;
      last_pending[out_index] <= out_pending;
      have_phase[out_index]   <= 1'b1;
    end
  end

  a_fraction_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_count != 2'd0 |-> out_pos0[PHASE_F+1:PHASE_F] == 2'd0)
  else $error("nco strobe fraction outside [0,1)");

  a_fraction_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_count == 2'd2 |-> out_pos1[PHASE_F+1:PHASE_F] == 2'd0)
  else $error("nco second strobe fraction outside [0,1)");

  a_two_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_count != 2'd3)
  else $error("nco count 3");

  a_next_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_running && !out_launch |-> !out_phase[PHASE_F+1])
  else $error("nco next strobe two or more samples away");

  a_one_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && skipped[out_index] |-> out_count != 2'd0)
  else $error("nco skipped two samples in a row");

  a_advance :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> {2'b00, out_phase} == advanced)
  else $error("nco phase did not advance by the step");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> out_pending == after_symbol)
  else $error("nco pending flag not set by a symbol strobe and its midpoint alone");

  a_pending_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_pending |-> out_phase[PHASE_F+1:PHASE_F-2] == 4'b0011)
  else $error("nco pending interpolant outside the last quarter of its sample");

  a_continuity :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && have_phase[out_index] |-> {2'b00, out_pos0} == resumed)
  else $error("nco visit does not start from the phase the last visit left");

endmodule

bind cnr_timing_nco cnr_timing_nco_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CAR_W       (CAR_W),
    .PHASE_F     (PHASE_F),
    .STEP_W      (STEP_W)
) u_timing_nco_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_step         (in_step),
    .out_valid       (out_valid),
    .out_carrier     (out_carrier),
    .out_count       (out_count),
    .out_first_sym   (out_first_sym),
    .out_pos0        (out_pos0),
    .out_pos1        (out_pos1),
    .out_phase       (out_phase),
    .out_pending     (out_pending),
    .out_running     (out_running),
    .out_sample_valid(out_sample_valid),
    .out_launch      (out_launch)
);
