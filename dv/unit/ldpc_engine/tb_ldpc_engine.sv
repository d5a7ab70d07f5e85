`timescale 1ns / 1ps
`include "cnr_ldpc_defs.vh"

module tb_ldpc_engine;

  localparam integer NUM_CARRIERS = 32;
  localparam integer SLOTS = 2 * NUM_CARRIERS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer POOL_ADDR_W = $clog2(SLOTS * 48);
  localparam integer POOL_WORDS = SLOTS * 48;
  localparam integer ITER_W = `CNR_LDPC_ITER_W;
  localparam integer RUN_CYCLES = 128;
  localparam integer ITERATION_CYCLES = 186;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #0.833 clk = !clk;

  // engine ports
  reg                         run_valid = 1'b0;
  wire                        run_ready;
  reg  [`CNR_LDPC_CODE_W-1:0] run_code = '0;
  reg  [                 2:0] run_count = '0;
  reg  [          ITER_W-1:0] run_max_iter = '0;
  reg  [        4*SLOT_W-1:0] run_slots = '0;
  wire                        pool_rd_valid;
  reg                         pool_rd_ready = 1'b0;
  wire [     POOL_ADDR_W-1:0] pool_rd_addr;
  reg                         pool_rd_data_valid = 1'b0;
  reg  [               239:0] pool_rd_data = '0;
  wire                        load_done;
  wire [        4*SLOT_W-1:0] load_slots;
  wire [                 2:0] load_count;
  wire                        res_valid;
  wire [                 2:0] res_count;
  wire [        4*ITER_W-1:0] res_iter;
  wire [                 3:0] res_decoded;
  reg                         res_rd_en = 1'b0;
  reg  [                 1:0] res_rd_cw = '0;
  reg  [                 4:0] res_rd_beat = '0;
  wire [`CNR_LDPC_DATA_W-1:0] res_rd_data;
  reg                         res_done = 1'b0;

  cnr_ldpc_engine #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_valid         (run_valid),
      .run_ready         (run_ready),
      .run_code          (run_code),
      .run_count         (run_count),
      .run_max_iter      (run_max_iter),
      .run_slots         (run_slots),
      .pool_rd_valid     (pool_rd_valid),
      .pool_rd_ready     (pool_rd_ready),
      .pool_rd_addr      (pool_rd_addr),
      .pool_rd_data_valid(pool_rd_data_valid),
      .pool_rd_data      (pool_rd_data),
      .load_done         (load_done),
      .load_slots        (load_slots),
      .load_count        (load_count),
      .res_valid         (res_valid),
      .res_count         (res_count),
      .res_iter          (res_iter),
      .res_decoded       (res_decoded),
      .res_rd_en         (res_rd_en),
      .res_rd_cw         (res_rd_cw),
      .res_rd_beat       (res_rd_beat),
      .res_rd_data       (res_rd_data),
      .res_done          (res_done)
  );

  // vectors
  typedef struct {
    int code;
    int count;
    int max_iter;
    int id[4];
    int iters[4];
    int failed[4];
    logic [239:0] words[4][$];
    logic [63:0] beats[4][$];
  } run_t;

  run_t runs[$];
  run_t expected[$];
  int run_limit[$];
  string vectors;
  string table_file;
  int refuse_percent;
  int stall_max;
  int reset_cycle;
  int budget;
  int errors = 0;
  int checked_codewords = 0;
  int checked_runs = 0;
  int lost_runs = 0;
  int resets = 0;
  bit in_reset = 1'b0;
  int checking = 0;
  longint cycle = 0;
  int seed;

  task automatic read_vectors();
    int stimulus;
    int expected_file;
    int status;
    int total;
    int iterations;
    int codeword = 0;
    stimulus = $fopen({vectors, "/engine_runs.hex"}, "r");
    expected_file = $fopen({vectors, "/engine_expect.hex"}, "r");
    if (stimulus == 0 || expected_file == 0) begin
      $display("FAIL cannot open the vectors in %s", vectors);
      $finish;
    end
    status = $fscanf(stimulus, "%h", total);
    for (int r = 0; r < total; r++) begin
      run_t run;
      int   lift;
      int   kb;
      int   n;
      int   beats;
      status = $fscanf(stimulus, "%h %h %h", run.code, run.count, run.max_iter);
      if (status != 3) begin
        $display("FAIL vectors: run %0d unreadable", r);
        $finish;
      end
      lift = run.code & 3;
      kb = 24 - ((run.code >> 2) == 0 ? 12 : (run.code >> 2) == 1 ? 8 : (run.code >> 2) == 2 ? 6 : 4);
      n = 24 * (24 << lift);
      beats = (kb * (24 << lift) + 63) / 64;
      for (int g = 0; g < 4; g++) begin
        run.words[g].delete();
        run.beats[g].delete();
      end
      for (int g = 0; g < run.count; g++) begin
        logic [239:0] word;
        logic [  4:0] llr;
        for (int bit_index = 0; bit_index < n; bit_index++) begin
          status = $fscanf(stimulus, "%h", llr);
          word[(bit_index%48)*5+:5] = llr;
          if (bit_index % 48 == 47) run.words[g].push_back(word);
        end
        run.id[g] = codeword++;
        status = $fscanf(expected_file, "%h %h", run.iters[g], run.failed[g]);
        for (int b = 0; b < beats; b++) begin
          logic [63:0] beat;
          status = $fscanf(expected_file, "%h", beat);
          run.beats[g].push_back(beat);
        end
        if (status != 1) begin
          $display("FAIL vectors: expected values of codeword %0d unreadable", run.id[g]);
          $finish;
        end
      end
      runs.push_back(run);
      iterations = 0;
      for (int g = 0; g < run.count; g++) begin
        if (run.iters[g] > iterations) iterations = run.iters[g];
      end
      run_limit.push_back(RUN_CYCLES + ITERATION_CYCLES * iterations);
    end
    $fclose(stimulus);
    $fclose(expected_file);
  endtask

  // codeword pool behind an arbiter that refuses at random
  logic [239:0] pool[POOL_WORDS];
  logic slot_busy[SLOTS];
  logic [239:0] return_data[2];
  logic return_valid[2];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    pool_rd_ready <= ($urandom_range(99) >= refuse_percent);
    return_valid[0] <= pool_rd_valid && pool_rd_ready;
    return_data[0] <= pool[pool_rd_addr];
    return_valid[1] <= return_valid[0];
    return_data[1] <= return_data[0];
  end

  always @(*) begin
    pool_rd_data_valid = return_valid[1];
    pool_rd_data = return_valid[1] ? return_data[1] : 'x;
  end

  always @(posedge clk) begin
    if (rst_n && load_done) begin
      for (int g = 0; g < load_count; g++) begin
        slot_busy[load_slots[g*SLOT_W+:SLOT_W]] = 1'b0;
      end
    end
  end

  // run dispatch
  int dispatched = 0;
  int presented[4];
  int presented_count = 0;

  task automatic dispatch();
    while (dispatched < runs.size()) begin
      run_t run;
      int   slot_list[4];
      int   found;
      run   = runs[dispatched];
      found = 0;
      while (found < run.count) begin
        found = 0;
        for (int s = 0; s < SLOTS && found < run.count; s++) begin
          if (!slot_busy[s]) begin
            slot_list[found] = s;
            found++;
          end
        end
        if (found < run.count) @(posedge clk);
      end
      presented_count = run.count;
      for (int g = 0; g < run.count; g++) begin
        presented[g] = slot_list[g];
        slot_busy[slot_list[g]] = 1'b1;
        for (int w = 0; w < run.words[g].size(); w++) begin
          pool[slot_list[g]*48+w] = run.words[g][w];
        end
      end
      @(negedge clk);
      run_valid = 1'b1;
      run_code = run.code[`CNR_LDPC_CODE_W-1:0];
      run_count = run.count[2:0];
      run_max_iter = run.max_iter[ITER_W-1:0];
      run_slots = '0;
      for (int g = 0; g < run.count; g++) begin
        run_slots[g*SLOT_W+:SLOT_W] = slot_list[g][SLOT_W-1:0];
      end
      @(posedge clk);
      while (!(run_ready && rst_n)) @(posedge clk);
      expected.push_back(run);
      dispatched++;
      presented_count = 0;
      @(negedge clk);
      run_valid = 1'b0;
    end
  endtask

  // result check
  task automatic check_results();
    forever begin
      run_t run;
      int   stall;
      @(posedge clk);
      if (!(res_valid && rst_n) || in_reset) continue;
      if (expected.size() == 0) begin
        $display("FAIL result without a run at cycle %0d", cycle);
        errors++;
        continue;
      end
      run = expected.pop_front();
      checking = 1;
      if (int'(res_count) != run.count) begin
        $display("FAIL run code %0d: count %0d, expected %0d", run.code, res_count, run.count);
        errors++;
      end
      for (int g = 0; g < run.count; g++) begin
        if (int'(res_iter[g*ITER_W+:ITER_W]) != run.iters[g] || res_decoded[g] != (run.failed[g] == 0)) begin
          $display(
              "FAIL codeword %0d (code %0d, lane group %0d of %0d): %0d iterations %s, expected %0d %s",
              run.id[g], run.code, g, run.count, res_iter[g*ITER_W+:ITER_W],
              res_decoded[g] ? "decoded" : "failed", run.iters[g],
              (run.failed[g] != 0) ? "failed" : "decoded");
          errors++;
        end
      end
      stall = (stall_max > 0) ? $urandom_range(stall_max) : 0;
      repeat (stall) @(posedge clk);
      if (in_reset) begin
        checking = 0;
        continue;
      end
      for (int g = 0; g < run.count && !in_reset; g++) begin
        for (int b = 0; b < run.beats[g].size() && !in_reset; b++) begin
          @(negedge clk);
          res_rd_en   = 1'b1;
          res_rd_cw   = g[1:0];
          res_rd_beat = b[4:0];
          @(posedge clk);
          @(negedge clk);
          res_rd_en = 1'b0;
          if (in_reset) break;
          if (res_rd_data !== run.beats[g][b]) begin
            $display(
                "FAIL codeword %0d (code %0d, lane group %0d of %0d) beat %0d: %h, expected %h",
                run.id[g], run.code, g, run.count, b, res_rd_data, run.beats[g][b]);
            errors++;
          end
        end
        if (!in_reset) checked_codewords++;
      end
      checking = 0;
      if (in_reset) continue;
      @(negedge clk);
      res_done = 1'b1;
      @(negedge clk);
      res_done = 1'b0;
      checked_runs++;
    end
  endtask

  // A run's result must come within the latency bound for its iterations, counted from the later of its
  // offer and the release of the previous result or a reset, plus the pool reads the bench refused since.
  longint offer_cycle[$];
  longint offer_refusals[$];
  longint release_cycle = 0;
  longint release_refusals = 0;
  longint refusals = 0;
  longint closest = -1;
  int taken_runs = 0;
  int next_result = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_result = taken_runs;
      release_cycle = cycle;
      release_refusals = refusals;
    end else begin
      if (pool_rd_valid && !pool_rd_ready) refusals++;
      if (run_valid && offer_cycle.size() == taken_runs) begin
        offer_cycle.push_back(cycle);
        offer_refusals.push_back(refusals);
      end
      if (run_valid && run_ready) taken_runs++;
      if (res_valid && res_done) begin
        next_result++;
        release_cycle = cycle;
        release_refusals = refusals;
      end else if (!res_valid && next_result < offer_cycle.size()) begin
        check_deadline();
      end
    end
  end

  task automatic check_deadline();
    bit offer_later = offer_cycle[next_result] > release_cycle;
    longint start = offer_later ? offer_cycle[next_result] : release_cycle;
    longint allowed = longint'(run_limit[next_result]) + refusals -
        (offer_later ? offer_refusals[next_result] : release_refusals);
    if (closest < 0 || allowed - (cycle - start) < closest) closest = allowed - (cycle - start);
    if (cycle - start > allowed) begin
      $display("FAIL run %0d has no result %0d cycles after it could start, bound %0d",
               next_result, cycle - start, allowed);
      $finish;
    end
  endtask

  // cycles in which a finished run waits because both output halves are full
  int held_cycles = 0;
  int expect_held;

  always @(posedge clk) begin
    if (rst_n && dut.hold_valid_reg && dut.u_output.full_reg == 2'b11) held_cycles++;
  end

  // reads that wait for the write of a layer two or more before their own
  int deep_waits = 0;
  int expect_deep;
  int layer_number = 0;
  int writer[32];

  always @(posedge clk) begin
    if (!rst_n || dut.core_start) begin
      layer_number = 0;
    end else begin
      if (dut.u_issue.head_valid && !dut.u_issue.column_free &&
          layer_number - writer[dut.u_issue.rd_column] >= 2) begin
        deep_waits++;
      end
      if (dut.u_issue.rd_valid) begin
        writer[dut.u_issue.rd_column] = layer_number;
        if (dut.u_issue.rd_layer_last) layer_number++;
      end
    end
  end

  // cycles per iteration from the reads of edge 0
  longint iteration_start[$];
  int cpi_worst[16];
  int cpi_runs[16];
  int decode_code;
  longint last_start;
  int last_iter;

  always @(posedge clk) begin
    if (rst_n && dut.core_start) begin
      decode_code = int'(dut.core_code);
      last_iter   = 0;
    end
    if (rst_n && dut.u_issue.rd_valid && dut.u_issue.rd_edge == 0) begin
      if (dut.u_issue.rd_iter > 1 && last_iter == int'(dut.u_issue.rd_iter) - 1) begin
        if (cycle - last_start > longint'(cpi_worst[decode_code]))
          cpi_worst[decode_code] = int'(cycle - last_start);
        cpi_runs[decode_code]++;
      end
      last_start = cycle;
      last_iter  = int'(dut.u_issue.rd_iter);
    end
  end

  task automatic report_table();
    int fd;
    string rates[4] = '{"1/2", "2/3", "3/4", "5/6"};
    fd = (table_file != "") ? $fopen(table_file, "w") : 0;
    $display("code rate Z   cycles/iteration budget");
    for (int code = 0; code < 16; code++) begin
      if ((code & 3) == 3 || cpi_runs[code] == 0) continue;
      $display("%4d %4s %3d %8d %6d %s", code, rates[code>>2], 24 << (code & 3), cpi_worst[code],
               budget, (budget > 0 && cpi_worst[code] > budget) ? "over" : "");
      if (fd != 0) $fdisplay(fd, "%0d %0d %0d", code, cpi_worst[code], budget);
      if (budget > 0 && cpi_worst[code] > budget) begin
        $display("FAIL code %0d takes %0d cycles an iteration, budget %0d", code, cpi_worst[code],
                 budget);
        errors++;
      end
    end
    if (fd != 0) $fclose(fd);
  endtask

  // Reset in mid-run: the runs in the engine are lost, their slots return, and the run on offer stays
  // on offer so that it is taken in the first cycle after the reset.
  task automatic reset_in_run();
    if (!dut.core_busy_reg) begin
      reset_cycle = reset_cycle + 1;
      return;
    end
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    res_rd_en = 1'b0;
    res_done = 1'b0;
    resets++;
    $display("reset at cycle %0d with %0d runs in the engine", cycle, expected.size());
    lost_runs += expected.size() + checking;
    checking = 0;
    expected.delete();
    for (int slot = 0; slot < SLOTS; slot++) slot_busy[slot] = 1'b0;
    for (int g = 0; g < presented_count; g++) slot_busy[presented[g]] = 1'b1;
    repeat (8) @(posedge clk);
    if (run_ready || res_valid || pool_rd_valid || load_done) begin
      $display("FAIL a handshake is active in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    @(posedge clk);
    if (run_valid && !run_ready) begin
      $display("FAIL the run on offer was not taken in the first cycle after the reset");
      errors++;
    end
    if (run_valid) $display("run taken in the first cycle after the reset");
  endtask

  initial begin
    int timeout;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    if (!$value$plusargs("table=%s", table_file)) table_file = "";
    if (!$value$plusargs("refuse=%d", refuse_percent)) refuse_percent = 0;
    if (!$value$plusargs("stall=%d", stall_max)) stall_max = 0;
    if (!$value$plusargs("reset=%d", reset_cycle)) reset_cycle = 0;
    if (!$value$plusargs("budget=%d", budget)) budget = 186;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("held=%d", expect_held)) expect_held = 0;
    if (!$value$plusargs("deep=%d", expect_deep)) expect_deep = 0;
    void'($urandom(seed));
    for (int s = 0; s < SLOTS; s++) slot_busy[s] = 1'b0;
    read_vectors();
    $display("%0d runs from %s", runs.size(), vectors);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      dispatch();
      check_results();
    join_none
    timeout = 0;
    while (checked_runs + lost_runs < runs.size() && timeout < 4000000) begin
      @(posedge clk);
      timeout++;
      if (reset_cycle > 0 && cycle == reset_cycle) reset_in_run();
    end
    if (checked_runs + lost_runs < runs.size()) begin
      $display("FAIL %0d of %0d runs checked before the time-out", checked_runs, runs.size());
      errors++;
    end
    if (reset_cycle > 0 && (resets == 0 || lost_runs == 0)) begin
      $display("FAIL the reset at cycle %0d met no run in the engine", reset_cycle);
      errors++;
    end
    report_table();
    $display("%0d cycles with a finished run held by a full output buffer", held_cycles);
    $display("%0d cycles with a read waiting for a write two or more layers before", deep_waits);
    if (expect_deep > 0 && deep_waits == 0) begin
      $display("FAIL no read waited for a write two layers before");
      errors++;
    end
    if (expect_held > 0 && held_cycles == 0) begin
      $display("FAIL the output buffer never held a finished run");
      errors++;
    end
    $display("%0d cycles to spare on the run closest to its result bound", closest);
    $display("%0d runs, %0d codewords checked, %0d runs lost in %0d resets", checked_runs,
             checked_codewords, lost_runs, resets);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
