`include "cnr_ldpc_defs.vh"

// The bank harness under random stimulus, with every checker's concurrent assertions. Commands carry tags in
// sequence per carrier and bursts follow them in order, with skipped, repeated and foreign tags mixed in.
module ldpc_bank_random;

  localparam integer NUM_CARRIERS = 4;

  reg clk = 1'b0;
  reg reset_free = 1'b0;
  reg cmd_offer = 1'b0;
  reg [2:0] cmd_carrier = 3'd0;
  reg [1:0] cmd_mod = 2'd0;
  reg [3:0] cmd_code = 4'd0;
  reg [1:0] cmd_tag = 2'd0;
  reg [1:0] cmd_count = 2'd0;
  reg soft_offer = 1'b0;
  reg [2:0] soft_carrier = 3'd0;
  reg [1:0] soft_tag = 2'd0;
  reg [1:0] soft_kind = 2'd0;
  reg soft_last = 1'b0;
  reg status_ready = 1'b0;
  reg data_ready = 1'b0;

  ldpc_bank_formal u_harness (
      .clk              (clk),
      .reset_free       (reset_free),
      .cmd_offer        (cmd_offer),
      .cmd_carrier      (cmd_carrier),
      .cmd_mod          (cmd_mod),
      .cmd_code         (cmd_code),
      .cmd_tag          (cmd_tag),
      .cmd_count        (cmd_count),
      .soft_offer       (soft_offer),
      .soft_carrier     (soft_carrier),
      .soft_tag         (soft_tag),
      .soft_kind        (soft_kind),
      .soft_last        (soft_last),
      .status_ready_free(status_ready),
      .data_ready_free  (data_ready)
  );

  integer cycles;
  integer tlast_rate;
  integer stall_rate;
  integer reset_rate;
  integer cmd_rate;
  integer cycle;
  integer status_beats[8];
  integer runs;
  integer handoffs;
  integer max_waited;
  integer max_wait_age;
  integer max_held_age;
  reg [1:0] cmd_seq[NUM_CARRIERS];
  reg [1:0] burst_seq[NUM_CARRIERS];
  reg [2:0] next_carrier;

  always #1 clk = !clk;

  // offers change on the falling edge, and count as sent when the harness loads them
  always @(negedge clk) begin
    if (u_harness.rst_n && cmd_offer && (!u_harness.cmd_valid_reg || u_harness.cmd_ready) && cmd_carrier < 3'd4) begin
      cmd_seq[cmd_carrier[1:0]] <= cmd_seq[cmd_carrier[1:0]] + 1'b1;
    end
    if (u_harness.rst_n && soft_offer && (!u_harness.soft_valid_reg || u_harness.soft_ready) && soft_carrier < 3'd4 &&
        (soft_last || soft_kind[1])) begin
      burst_seq[soft_carrier[1:0]] <= burst_seq[soft_carrier[1:0]] + 1'b1;
    end

    reset_free <= reset_rate != 0 && $urandom_range(reset_rate - 1) == 0;
    status_ready <= stall_rate == 0 || $urandom_range(stall_rate) != 0;
    data_ready <= stall_rate == 0 || $urandom_range(stall_rate) != 0;

    next_carrier = ($urandom_range(63) == 0) ? 3'(4 + $urandom_range(3)) : 3'($urandom_range(3));
    cmd_offer <= $urandom_range(cmd_rate) == 0;
    cmd_carrier <= next_carrier;
    cmd_mod <= ($urandom_range(31) == 0) ? 2'd3 : 2'($urandom_range(2));
    cmd_code <= {2'($urandom_range(3)), ($urandom_range(31) == 0) ? 2'd3 : 2'($urandom_range(2))};
    cmd_tag <= ($urandom_range(31) == 0) ? 2'($urandom) : cmd_seq[next_carrier[1:0]];
    cmd_count <= ($urandom_range(31) == 0) ? 2'd0 : 2'(1 + $urandom_range(2));

    next_carrier = ($urandom_range(127) == 0) ? 3'(4 + $urandom_range(3)) : 3'($urandom_range(3));
    soft_offer <= $urandom_range(3) != 0;
    soft_carrier <= next_carrier;
    soft_tag <= ($urandom_range(255) == 0) ? 2'($urandom) : burst_seq[next_carrier[1:0]];
    case ($urandom_range(199))
      0, 1: soft_kind <= 2'd2;
      2, 3, 4: soft_kind <= 2'd3;
      5, 6, 7, 8, 9, 10, 11, 12, 13, 14: soft_kind <= 2'd1;
      default: soft_kind <= 2'd0;
    endcase
    soft_last <= $urandom_range(tlast_rate) == 0;
  end

  // counts and the longest waits seen by the bank checker
  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.status_valid && u_harness.status_ready) begin
        status_beats[u_harness.status_data[`CNR_LDPC_ST_OUTCOME]] += 1;
      end
      runs += $countones(u_harness.u_dut.run_valid & u_harness.u_dut.run_ready);
      handoffs += u_harness.u_dut.cw_valid;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (u_harness.u_dut.u_bank_sva.waited[c] > max_waited) begin
          max_waited = u_harness.u_dut.u_bank_sva.waited[c];
        end
      end
      for (int s = 0; s < 2 * NUM_CARRIERS; s++) begin
        if (u_harness.u_dut.u_bank_sva.wait_age[s] > max_wait_age) begin
          max_wait_age = u_harness.u_dut.u_bank_sva.wait_age[s];
        end
        if (u_harness.u_dut.u_bank_sva.held_age[s] > max_held_age) begin
          max_held_age = u_harness.u_dut.u_bank_sva.held_age[s];
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("tlast_rate=%d", tlast_rate)) tlast_rate = 400;
    if (!$value$plusargs("stall_rate=%d", stall_rate)) stall_rate = 0;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("cmd_rate=%d", cmd_rate)) cmd_rate = 60;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      cmd_seq[c] = 2'd0;
      burst_seq[c] = 2'd0;
    end
    for (int o = 0; o < 8; o++) begin
      status_beats[o] = 0;
    end
    runs = 0;
    handoffs = 0;
    max_waited = 0;
    max_wait_age = 0;
    max_held_age = 0;
    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
    end
    $display("ldpc_bank_random: %0d cycles, %0d handoffs, %0d runs", cycles, handoffs, runs);
    $display("status beats: decoded %0d, failed %0d, not received %0d, aborted %0d, orphan %0d, rejected %0d",
             status_beats[0], status_beats[1], status_beats[2], status_beats[3], status_beats[4],
             status_beats[5]);
    $display("longest waits: status %0d, dispatch %0d, return %0d", max_waited, max_wait_age, max_held_age);
    $finish;
  end

endmodule
