`include "cnr_defs.vh"

module nco_formal (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_sample_valid,
    input logic in_launch,
    input logic [`CNR_FRAC_W-1:0] in_frac,
    input logic signed [26:0] in_step
);

  localparam int NC = 4;
  localparam int PHASE_F = 28;

  logic [1:0] slot = 2'd0;
  logic started = 1'b0;

  logic out_valid;
  logic [1:0] out_carrier;
  logic [1:0] out_count;
  logic out_first_sym;
  logic [14:0] out_mu0;
  logic [14:0] out_mu1;
  logic [PHASE_F+1:0] out_pos0;
  logic [PHASE_F+1:0] out_pos1;
  logic [PHASE_F+1:0] out_phase;
  logic out_pending;
  logic out_running;
  logic out_sample_valid;
  logic out_launch;

  // one slot per clock, carrier s in slot s
  always_ff @(posedge clk) begin
    slot <= slot + 2'd1;
    started <= 1'b1;
  end

  cnr_timing_nco #(
      .NUM_CARRIERS(NC),
      .CAR_W       (2),
      .PHASE_F     (PHASE_F),
      .STEP_W      (27),
      .MU_W        (15)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_carrier      (slot),
      .in_sample_valid (in_sample_valid),
      .in_launch       (in_launch),
      .in_frac         (in_frac),
      .in_step         (in_step),
      .out_valid       (out_valid),
      .out_carrier     (out_carrier),
      .out_count       (out_count),
      .out_first_sym   (out_first_sym),
      .out_mu0         (out_mu0),
      .out_mu1         (out_mu1),
      .out_pos0        (out_pos0),
      .out_pos1        (out_pos1),
      .out_phase       (out_phase),
      .out_pending     (out_pending),
      .out_running     (out_running),
      .out_sample_valid(out_sample_valid),
      .out_launch      (out_launch)
  );

  // reset in the first cycle, launches only on a valid sample
  always_comb begin
    if (!started) assume (!rst_n);
    if (in_launch) assume (in_valid && in_sample_valid);
  end

  // a skipped strobe of each carrier since its last sample
  logic [NC-1:0] skipped;
  logic [NC-1:0] seen_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped <= '0;
    end else if (out_valid && out_sample_valid) begin
      skipped[out_carrier] <= out_running && !out_launch && out_count == 2'd0;
    end else if (out_valid && out_launch) begin
      skipped[out_carrier] <= 1'b0;
    end
  end

`ifndef NCO_ADVANCE
  // the interpolator fraction stays in [0, 1) and a sample never carries three strobes
  always @(posedge clk) begin
    if (rst_n && out_valid && out_count != 2'd0) assert (out_pos0[PHASE_F+1:PHASE_F] == 2'd0);
    if (rst_n && out_valid && out_count == 2'd2) assert (out_pos1[PHASE_F+1:PHASE_F] == 2'd0);
    if (rst_n && out_valid) assert (out_count != 2'd3);
  end

  // once running, the next strobe is less than two samples away and two skips never follow each other
  always @(posedge clk) begin
    if (rst_n && out_valid && out_running && !out_launch) assert (out_phase[PHASE_F+1] == 1'b0);
    if (rst_n && out_valid && out_sample_valid && out_running && !out_launch && skipped[out_carrier])
      assert (out_count != 2'd0);
  end
`endif

  // The strobes advance by the loop step, and the next phase is what the next visit starts from.
  // After a symbol strobe and the midpoint in one sample, the next visit adds its own step.
  logic signed [26:0] step_d1;
  logic signed [26:0] step_d2;
  logic [PHASE_F+1:0] last_phase[NC];
  logic [NC-1:0] last_pending;
  logic [NC-1:0] have_phase;
  logic [PHASE_F+1:0] one;
  logic [PHASE_F+1:0] step_wide;
  logic [PHASE_F+1:0] advanced;
  logic [PHASE_F+1:0] resumed;
  logic after_symbol;

  // Positions are compared modulo four samples. Reachable phases stay below two samples, which the
  // prove task shows, and the induction then also holds from contexts that reset cannot reach.
  assign one = {2'b01, {PHASE_F{1'b0}}};
  assign step_wide = {{3{step_d2[26]}}, step_d2};
  assign after_symbol = out_count == 2'd2 && out_first_sym;

  always_comb begin
    if (out_count == 2'd0) advanced = out_pos0 - one;
    else if (out_count == 2'd1) advanced = out_pos0 + step_wide;
    else if (after_symbol) advanced = out_pos1;
    else advanced = out_pos1 + step_wide;
    resumed = last_phase[out_carrier] + (last_pending[out_carrier] ? step_wide : '0);
  end

  always_ff @(posedge clk) begin
    step_d1 <= in_step;
    step_d2 <= step_d1;
    if (!rst_n) begin
      have_phase <= '0;
    end else if (out_valid) begin
      last_phase[out_carrier]   <= out_phase;
      last_pending[out_carrier] <= out_pending;
      have_phase[out_carrier]   <= 1'b1;
    end
  end

`ifdef NCO_ADVANCE
  // Cycles since each carrier's last visit. The induction compares a visit with the one before it
  // only when that one lies inside its window, because the shadow is arbitrary until a visit writes it.
  logic [4:0] age[NC];
  logic recent;

  assign recent = have_phase[out_carrier] && age[out_carrier] < 5'd16;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NC; c++) begin
      if (out_valid && out_carrier == c[1:0]) age[c] <= 5'd0;
      else if (age[c] != 5'd31) age[c] <= age[c] + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_sample_valid && out_running && !out_launch) begin
      assert (out_phase == advanced);
      assert (out_pending == after_symbol);
    end
    if (rst_n && out_valid && recent) assert (out_pos0 == resumed);
  end
`else
  always @(posedge clk) begin
    if (rst_n && out_valid && have_phase[out_carrier] && !last_pending[out_carrier])
      assert (out_pos0 == last_phase[out_carrier]);
  end

  // a pending interpolant lies in the last quarter of its sample, so one step of at most a quarter
  // sample never takes the interpolant after it below the next base
  always @(posedge clk) begin
    if (rst_n && out_valid && out_pending) assert (out_phase[PHASE_F+1:PHASE_F-2] == 4'b0011);
  end
`endif

  // reachability of the interesting cases
  always @(posedge clk) begin
    if (rst_n && out_valid) cover (out_running && out_count == 2'd2);
    if (rst_n && out_valid) cover (out_running && out_count == 2'd0 && out_sample_valid);
    if (rst_n && out_valid) cover (out_running && out_sample_valid && last_pending[out_carrier]);
  end

endmodule
