`include "cnr_defs.vh"

// random stimulus on the free inputs of the proof harness, long runs reach what the solver does not

module bc_random;

  logic clk = 1'b0;
  logic reset_in;
  logic cmd_valid_in;
  logic [1:0] cmd_carrier_in;
  logic cmd_range_in;
  logic cmd_bad_in;
  logic cmd_wide_in;
  logic [1:0] cmd_length_in;
  logic [1:0] cmd_lead_in;
  logic [`CNR_FRAME_W-1:0] cmd_start_in;
  logic [3:0] enable_in;
  logic [1:0] min_lead_in;
  logic flush_in;
  logic flush_all_in;
  logic [1:0] flush_carrier_in;
  logic realign_in;
  logic [`CNR_FRAME_W-1:0] frame_in;
  logic [`CNR_FRAME_W-1:0] index_in;
  logic [`CNR_FRAME_W-1:0] offset_in;
  logic [`CNR_SNUM_W-1:0] snum_in;
  logic sample_valid_in;
  logic gap_in;
  logic acq_take_in;
  logic [1:0] acq_pick_in;
  logic acq_found_in;
  logic [`CNR_CAND_W-1:0] acq_index_in;
  logic [1:0] out_event_in;
  logic tlast_take_in;
  logic [1:0] tlast_pick_in;
  logic rel_ready_in;

  int cycles;
  int tlast_rate;
  int flush_rate;

  bc_formal u_harness (.*);

  function automatic logic one_in(int n);
    return ($urandom % n) == 0;
  endfunction

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400000;
    if (!$value$plusargs("tlast_rate=%d", tlast_rate)) tlast_rate = 8;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 300;

    for (int i = 0; i < cycles; i++) begin
      reset_in = one_in(5000);

      cmd_valid_in = one_in(3);
      cmd_carrier_in = 2'($urandom);
      cmd_range_in = one_in(10);
      cmd_bad_in = one_in(10);
      cmd_wide_in = 1'($urandom);
      cmd_length_in = 2'($urandom);
      cmd_lead_in = 2'($urandom);
      cmd_start_in = {16'($urandom), 32'($urandom)};

      enable_in = one_in(20) ? 4'($urandom) : 4'hf;
      min_lead_in = one_in(4) ? 2'($urandom) : 2'd0;
      flush_in = one_in(flush_rate);
      flush_all_in = 1'($urandom);
      flush_carrier_in = 2'($urandom);
      realign_in = one_in(4 * flush_rate);

      frame_in = {16'($urandom), 32'($urandom)};
      index_in = {16'($urandom), 32'($urandom)};
      offset_in = {16'($urandom), 32'($urandom)};
      snum_in = 16'($urandom);
      sample_valid_in = !one_in(8);
      gap_in = one_in(50);

      acq_take_in = one_in(2);
      acq_pick_in = 2'($urandom);
      acq_found_in = !one_in(4);
      acq_index_in = 7'($urandom);

      // the soft sink takes a tlast beat rarely, so beats wait across later bursts
      out_event_in = one_in(3) ? 2'd2 : 2'd1;
      tlast_take_in = one_in(tlast_rate);
      tlast_pick_in = 2'($urandom);
      rel_ready_in = one_in(2);

      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end

    $display("PASS bc_random: %0d cycles", cycles);
    $finish;
  end

endmodule
