`include "cnr_defs.vh"

// random stimulus on the free inputs of the window-to-descriptor harness, for runs far deeper than the proof

module bc_out_random;

  logic clk = 1'b0;
  logic reset_in;
  logic cmd_valid_in;
  logic [1:0] cmd_carrier_in;
  logic cmd_range_in;
  logic cmd_bad_in;
  logic cmd_wide_in;
  logic [1:0] cmd_length_in;
  logic [1:0] cmd_lead_in;
  logic [3:0] enable_in;
  logic [1:0] min_lead_in;
  logic flush_in;
  logic flush_all_in;
  logic [1:0] flush_carrier_in;
  logic realign_in;
  logic load_in;
  logic [2:0] load_value_in;
  logic sample_valid_in;
  logic gap_in;
  logic acq_take_in;
  logic [1:0] acq_pick_in;
  logic acq_found_in;
  logic [`CNR_CAND_W-1:0] acq_index_in;
  logic lane_data_in;
  logic lane_end_in;
  logic lane_found_in;
  logic lane_late_in;
  logic lane_gap_in;
  logic soft_ready_in;
  logic desc_ready_in;

  int cycles;
  int flush_rate;
  int stall_rate;
  int found;
  int beats;
  int longest;

  bc_out_formal u_harness (.*);

  function automatic logic one_in(int n);
    return ($urandom % n) == 0;
  endfunction

  // count found descriptors and soft beats, so a run that never retires a burst is seen, and keep the
  // longest time from a window's end to its descriptor
  always @(posedge clk) begin
    if (u_harness.desc_found) found++;
    if (u_harness.soft_valid && u_harness.soft_ready) beats++;
    if (u_harness.u_window_sva.desc_fire && u_harness.u_window_sva.desc_in_range &&
        int'(u_harness.u_window_sva.window_time[u_harness.desc_c][u_harness.u_window_sva.oldest]) > longest) begin
      longest = int'(u_harness.u_window_sva.window_time[u_harness.desc_c][u_harness.u_window_sva.oldest]);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400000;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 300;
    if (!$value$plusargs("stall_rate=%d", stall_rate)) stall_rate = 4;

    for (int i = 0; i < cycles; i++) begin
      reset_in = one_in(20000);

      cmd_valid_in = one_in(6);
      cmd_carrier_in = 2'($urandom);
      cmd_range_in = one_in(20);
      cmd_bad_in = one_in(20);
      cmd_wide_in = 1'($urandom);
      cmd_length_in = 2'($urandom);
      cmd_lead_in = 2'($urandom);

      enable_in = one_in(50) ? 4'($urandom) : 4'hf;
      min_lead_in = one_in(8) ? 2'($urandom) : 2'd0;
      flush_in = one_in(flush_rate);
      flush_all_in = 1'($urandom);
      flush_carrier_in = 2'($urandom);
      realign_in = one_in(4 * flush_rate);
      load_in = one_in(500);
      load_value_in = 3'($urandom);
      sample_valid_in = !one_in(8);
      gap_in = one_in(100);

      acq_take_in = one_in(2);
      acq_pick_in = 2'($urandom);
      acq_found_in = !one_in(4);
      acq_index_in = 7'($urandom);

      lane_data_in = !one_in(3);
      lane_end_in = one_in(40);
      lane_found_in = !one_in(3);
      lane_late_in = one_in(10);
      lane_gap_in = one_in(100);

      soft_ready_in = !one_in(stall_rate);
      desc_ready_in = !one_in(stall_rate);

      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end

    if (found == 0) begin
      $display("FAIL bc_out_random: no found descriptor in %0d cycles", cycles);
      $fatal(1);
    end
    if (u_harness.u_window_sva.BOUND > 0) begin
      $display(
          "PASS bc_out_random: %0d cycles, %0d found descriptors, %0d soft beats, at most %0d cycles from a window's end to its descriptor (bound %0d)",
          cycles, found, beats, longest, u_harness.u_window_sva.BOUND);
    end else begin
      $display("PASS bc_out_random: %0d cycles, %0d found descriptors, %0d soft beats", cycles,
               found, beats);
    end
    $finish;
  end

endmodule
