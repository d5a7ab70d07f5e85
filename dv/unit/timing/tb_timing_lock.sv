`timescale 1ns / 1ps

module tb_timing_lock;

  localparam integer CB_W = 21;
  localparam integer EB_W = 26;
  localparam integer LATENCY = 4;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic signed [CB_W-1:0] cb_i;
  logic signed [CB_W-1:0] cb_q;
  logic signed [31:0] sq_i;
  logic signed [31:0] sq_q;
  logic [EB_W-1:0] eb;
  logic pre_sym = 1'b0;
  logic block_end = 1'b0;
  logic [15:0] thr;
  logic [15:0] thr_late;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [CB_W-1:0] out_cb_i;
  logic signed [CB_W-1:0] out_cb_q;
  logic [EB_W-1:0] out_eb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pass;

  // the threshold is a configuration word, which the unit takes one stage after the sums
  always @(posedge clk) thr_late <= thr;

  cnr_timing_lock #(
      .CB_W(CB_W),
      .EB_W(EB_W)
  ) u_lock (
      .clk         (clk),
      .in_cb_i     (cb_i),
      .in_cb_q     (cb_q),
      .in_sq_i     (sq_i),
      .in_sq_q     (sq_q),
      .in_eb       (eb),
      .in_pre_sym  (pre_sym),
      .in_block_end(block_end),
      .in_thr      (thr_late),
      .out_cb_i    (out_cb_i),
      .out_cb_q    (out_cb_q),
      .out_eb      (out_eb),
      .out_pass    (pass)
  );

  initial begin
    string vectors;
    int fd, n, count, bad, passed, wide, drain;
    logic [31:0] word[8];
    bit expect_pass[$];
    bit expect_block[$];
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/unit/timing/vectors";
    fd = $fopen({vectors, "/lock.hex"}, "r");
    if (fd == 0) begin
      $display("FAIL timing_lock: lock.hex missing");
      $fatal(1);
    end
    count = 0;
    bad = 0;
    passed = 0;
    wide = 0;
    drain = 0;
    thr = 16'd0;
    repeat (2) @(negedge clk);

    // one block end per clock, then blocks without an end, which never pass
    for (int k = 0; drain < LATENCY; k++) begin
      n = 0;
      if (!$feof(fd))
        n = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h\n",
            word[0],
            word[1],
            word[2],
            word[3],
            word[4],
            word[5],
            word[6],
            word[7]
        );
      cb_i = word[0][CB_W-1:0];
      cb_q = word[1][CB_W-1:0];
      sq_i = word[2];
      sq_q = word[3];
      eb = word[4][EB_W-1:0];
      pre_sym = word[5][0];
      thr = word[6][15:0];
      block_end = (n == 8) && (k % 7 != 3);
      if (n == 8) begin
        expect_pass.push_back(block_end && word[7][0]);
        expect_block.push_back(block_end);
        if (block_end && word[4] >= 32'h100000) wide++;
      end else begin
        expect_pass.push_back(1'b0);
        expect_block.push_back(1'b0);
        drain++;
      end
      @(posedge clk);
      #0.1;
      if (expect_pass.size() >= LATENCY) begin
        bit want;
        bit block;
        want  = expect_pass.pop_front();
        block = expect_block.pop_front();
        if (block) count++;
        if (pass) passed++;
        if (pass !== want) begin
          bad++;
          if (bad < 5) $display("timing lock mismatch: got %b want %b", pass, want);
        end
      end
      @(negedge clk);
    end
    $fclose(fd);

    $display("timing lock: %0d blocks, %0d pass, %0d with an energy sum of 2^20 or more", count,
             passed, wide);
    if (bad != 0 || count < 10000 || wide < 1000) begin
      $display("FAIL timing_lock: %0d of %0d decisions wrong", bad, count);
      $fatal(1);
    end
    $display("PASS timing_lock (%0d random blocks, bit-exact)", count);
    $finish;
  end

endmodule
