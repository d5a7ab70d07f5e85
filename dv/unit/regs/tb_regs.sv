`include "cnr_defs.vh"

// monitors keep scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// int indices address arrays that need fewer bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_regs;

  localparam int NC = 16;
  localparam int MAX_PREAMBLE = 128;
  localparam int ETA_ENTRIES = MAX_PREAMBLE / 8 + 1;
  localparam int PRE_WORDS = MAX_PREAMBLE / 32;
  localparam int NUM_REGS = 33 + ETA_ENTRIES + NC * (1 + PRE_WORDS);
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [47:0] COUNT_STEP = 48'h0000_7FFF_FFF1;

  bit clk;
  logic rst_n;
  longint cycle;

  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [15:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;

  logic [`CNR_FRAME_W-1:0] sample_count;
  logic aligned;
  logic [NC-1:0] carrier_busy;
  logic stat_drop, stat_cmd, stat_found, stat_missed, stat_aborted, stat_overflow;

  logic counter_load, realign_req, flush_req, flush_all, pre_wr_en;
  logic [`CNR_FRAME_W-1:0] counter_load_value;
  logic [`CNR_CAR_W-1:0] flush_carrier, pre_wr_carrier;
  logic [2:0] pre_wr_word;
  logic [31:0] pre_wr_data;
  logic [NC-1:0] cfg_enable;
  logic [2*NC-1:0] cfg_rolloff;
  logic [4*NC-1:0] cfg_pilot_pat;
  logic [16*ETA_ENTRIES-1:0] cfg_eta;
  logic [3:0] cfg_dc_shift, cfg_hist_shift, cfg_lms_mu_train, cfg_lms_mu_dd;
  logic [15:0]
      cfg_min_lead, cfg_tm_kp_acq, cfg_tm_ki_acq, cfg_tm_kp_trk, cfg_tm_ki_trk, cfg_tm_lock_thr;
  logic [15:0]
      cfg_train_thr, cfg_freeze_hi, cfg_freeze_lo, cfg_cr_kp_acq, cfg_cr_ki_acq, cfg_cr_kp_trk;
  logic [15:0] cfg_cr_ki_trk, cfg_cr_lock_thr, cfg_capture_limit;
  logic [11:0] cfg_tm_timeout, cfg_train_timeout;

  cnr_regs #(
      .NUM_CARRIERS(NC),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .ETA_ENTRIES (ETA_ENTRIES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .sample_count      (sample_count),
      .aligned           (aligned),
      .carrier_busy      (carrier_busy),
      .stat_drop         (stat_drop),
      .stat_cmd          (stat_cmd),
      .stat_found        (stat_found),
      .stat_missed       (stat_missed),
      .stat_aborted      (stat_aborted),
      .stat_overflow     (stat_overflow),
      .counter_load      (counter_load),
      .counter_load_value(counter_load_value),
      .realign_req       (realign_req),
      .flush_req         (flush_req),
      .flush_all         (flush_all),
      .flush_carrier     (flush_carrier),
      .cfg_enable        (cfg_enable),
      .cfg_rolloff       (cfg_rolloff),
      .cfg_pilot_pat     (cfg_pilot_pat),
      .pre_wr_en         (pre_wr_en),
      .pre_wr_carrier    (pre_wr_carrier),
      .pre_wr_word       (pre_wr_word),
      .pre_wr_data       (pre_wr_data),
      .cfg_eta           (cfg_eta),
      .cfg_dc_shift      (cfg_dc_shift),
      .cfg_hist_shift    (cfg_hist_shift),
      .cfg_min_lead      (cfg_min_lead),
      .cfg_tm_kp_acq     (cfg_tm_kp_acq),
      .cfg_tm_ki_acq     (cfg_tm_ki_acq),
      .cfg_tm_kp_trk     (cfg_tm_kp_trk),
      .cfg_tm_ki_trk     (cfg_tm_ki_trk),
      .cfg_tm_lock_thr   (cfg_tm_lock_thr),
      .cfg_tm_timeout    (cfg_tm_timeout),
      .cfg_lms_mu_train  (cfg_lms_mu_train),
      .cfg_lms_mu_dd     (cfg_lms_mu_dd),
      .cfg_train_thr     (cfg_train_thr),
      .cfg_freeze_hi     (cfg_freeze_hi),
      .cfg_freeze_lo     (cfg_freeze_lo),
      .cfg_train_timeout (cfg_train_timeout),
      .cfg_cr_kp_acq     (cfg_cr_kp_acq),
      .cfg_cr_ki_acq     (cfg_cr_ki_acq),
      .cfg_cr_kp_trk     (cfg_cr_kp_trk),
      .cfg_cr_ki_trk     (cfg_cr_ki_trk),
      .cfg_cr_lock_thr   (cfg_cr_lock_thr),
      .cfg_capture_limit (cfg_capture_limit)
  );

  always #1 clk = ~clk;

  // seeded generator
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  // expected map, addresses from the C header
  string reg_name[NUM_REGS];
  logic [15:0] reg_addr[NUM_REGS];
  string reg_access[NUM_REGS];
  bit reg_known[NUM_REGS];
  logic [31:0] reg_reset[NUM_REGS];
  logic [31:0] reg_mask[NUM_REGS];
  logic [31:0] shadow[NUM_REGS];
  int num_regs;

  string test_name;
  int errors;

  logic [15:0] unmapped[] = '{
      16'h0002,
      16'h002C,
      16'h0098,
      16'h00FC,
      16'h0100 + 16'(4 * ETA_ENTRIES),
      16'h01FC,
      16'h0800,
      16'h1004,
      16'h1008,
      16'h1000 + 16'(16 * NC),
      16'h13F0,
      16'h2000 + 16'(4 * PRE_WORDS),
      16'h2000 + 16'(32 * NC),
      16'h2001,
      16'h3000,
      16'hFFFC
  };

  task automatic fail(string message);
    if (errors < 10) $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    errors++;
  endtask

  function automatic int find(string name);
    for (int i = 0; i < num_regs; i++) if (reg_name[i] == name) return i;
    return -1;
  endfunction

  // sample counter and its history
  logic [47:0] count_history[longint];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    sample_count <= sample_count + COUNT_STEP;
    count_history[cycle+1] = sample_count + COUNT_STEP;
  end

  // output pulses
  int loads, realigns, flushes, table_writes;
  logic [47:0] last_load;
  logic last_flush_all;
  logic [5:0] last_flush_carrier, last_pre_carrier;
  logic [ 2:0] last_pre_word;
  logic [31:0] last_pre_data;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (counter_load) begin
        loads++;
        last_load = counter_load_value;
      end
      if (realign_req) realigns++;
      if (flush_req) begin
        flushes++;
        last_flush_all = flush_all;
        last_flush_carrier = flush_carrier;
      end
      if (pre_wr_en) begin
        table_writes++;
        last_pre_carrier = pre_wr_carrier;
        last_pre_word = pre_wr_word;
        last_pre_data = pre_wr_data;
      end
    end
  end

  // nothing accepted or offered in reset
  always @(negedge clk) begin
    if (rst_n === 1'b0 && cycle > 0) begin
      if (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 || bvalid !== 1'b0 || rvalid !== 1'b0)
        fail("bus active in reset");
    end
  end

  // bus master
  task automatic bus_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    bit aw_done, w_done;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic bus_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_write(int index, logic [31:0] data, logic [1:0] expected);
    logic [1:0] resp;
    bus_write(reg_addr[index], data, 4'hF, resp);
    if (resp !== expected)
      fail($sformatf("write %s response %0d, expected %0d", reg_name[index], resp, expected));
  endtask

  task automatic expect_read(int index, logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    bus_read(reg_addr[index], data, resp);
    if (resp !== OKAY) fail($sformatf("read %s response %0d", reg_name[index], resp));
    if (data !== expected)
      fail($sformatf("read %s = %h, expected %h", reg_name[index], data, expected));
  endtask

  // every register against the shadow
  task automatic check_all();
    for (int i = 0; i < num_regs; i++) begin
      if (reg_name[i] == "COUNT_LO" || reg_name[i] == "COUNT_HI") continue;
      if (!reg_known[i] && reg_access[i] != "rw") continue;
      expect_read(i, shadow[i]);
    end
  endtask

  // every global output against its register
  task automatic check_outputs();
    logic [15:0] field;
    if (cfg_dc_shift !== shadow[find(
            "SHIFTS"
        )][3:0] || cfg_hist_shift !== shadow[find(
            "SHIFTS"
        )][11:8])
      fail("shift outputs");
    if (cfg_lms_mu_train !== shadow[find(
            "LMS_MU"
        )][3:0] || cfg_lms_mu_dd !== shadow[find(
            "LMS_MU"
        )][11:8])
      fail("step outputs");
    if (cfg_tm_timeout !== shadow[find(
            "TM_TIMEOUT"
        )][11:0] || cfg_train_timeout !== shadow[find(
            "TRAIN_TIMEOUT"
        )][11:0])
      fail("timeout outputs");
    foreach (output_names[k]) begin
      field = output_values(k);
      if (field !== shadow[find(output_names[k])][15:0])
        fail($sformatf("output of %s", output_names[k]));
    end
  endtask

  string output_names[16] = '{
      "MIN_LEAD",
      "CAPTURE",
      "TM_KP_ACQ",
      "TM_KI_ACQ",
      "TM_KP_TRK",
      "TM_KI_TRK",
      "TM_LOCK",
      "TRAIN_THR",
      "FREEZE_HI",
      "FREEZE_LO",
      "CR_KP_ACQ",
      "CR_KI_ACQ",
      "CR_KP_TRK",
      "CR_KI_TRK",
      "CR_LOCK",
      "LOAD_HI"
  };

  function automatic logic [15:0] output_values(int k);
    case (k)
      0: return cfg_min_lead;
      1: return cfg_capture_limit;
      2: return cfg_tm_kp_acq;
      3: return cfg_tm_ki_acq;
      4: return cfg_tm_kp_trk;
      5: return cfg_tm_ki_trk;
      6: return cfg_tm_lock_thr;
      7: return cfg_train_thr;
      8: return cfg_freeze_hi;
      9: return cfg_freeze_lo;
      10: return cfg_cr_kp_acq;
      11: return cfg_cr_ki_acq;
      12: return cfg_cr_kp_trk;
      13: return cfg_cr_ki_trk;
      14: return cfg_cr_lock_thr;
      default: return shadow[find("LOAD_HI")][15:0];
    endcase
  endfunction

  task automatic load_map();
    int fd, count;
    string name, access;
    int known;
    logic [31:0] address, reset, mask;
    fd = $fopen({build_dir, "/regs.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s: no %s/regs.txt", test_name, build_dir);
      $fatal(1);
    end
    num_regs = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s %h %s %d %h %h\n", name, address, access, known, reset, mask);
      if (count != 6) break;
      reg_name[num_regs] = name;
      reg_addr[num_regs] = address[15:0];
      reg_access[num_regs] = access;
      reg_known[num_regs] = known != 0;
      reg_reset[num_regs] = reset;
      reg_mask[num_regs] = mask;
      shadow[num_regs] = reset;
      num_regs++;
    end
    $fclose(fd);
    if (num_regs != NUM_REGS)
      fail($sformatf("%0d registers in the map, expected %0d", num_regs, NUM_REGS));
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < num_regs; i++) shadow[i] = reg_reset[i];
  endtask

  // tests
  task automatic test_reset_values();
    // the high word is latched by a COUNT_LO read, so it goes first
    expect_read(find("COUNT_HI"), reg_reset[find("COUNT_HI")]);
    for (int i = 0; i < num_regs; i++) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      if (reg_name[i] == "COUNT_HI") continue;
      bus_read(reg_addr[i], data, resp);
      if (resp !== OKAY) fail($sformatf("read %s response %0d", reg_name[i], resp));
      if (reg_known[i] && data !== reg_reset[i])
        fail($sformatf("%s reset %h, expected %h", reg_name[i], data, reg_reset[i]));
    end
    if (cfg_enable !== {NC{1'b1}} || cfg_rolloff !== {NC{2'd2}} || cfg_pilot_pat !== '0)
      fail("carrier outputs at reset");
    for (int k = 0; k < ETA_ENTRIES; k++)
      if (cfg_eta[16*k+:16] !== reg_reset[find($sformatf("ETA.%0d", k))][15:0])
        fail("eta output at reset");
    check_outputs();
  endtask

  task automatic test_access();
    logic [31:0] data;
    logic [1:0] resp;
    int previous;

    // read-write registers and tables, through their header addresses
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < num_regs; i++) begin
        if (reg_access[i] == "rw" || reg_access[i] == "cfg" || reg_access[i] == "pre") begin
          logic [31:0] value;
          value = rnd();
          previous = table_writes;
          expect_write(i, value, OKAY);
          shadow[i] = value & reg_mask[i];
          if (reg_access[i] == "pre" && table_writes != previous + 1)
            fail("preamble write not forwarded");
          if (reg_access[i] == "pre" && (last_pre_data !== value ||
              {last_pre_carrier, last_pre_word} !== {6'(reg_addr[i][11:5]), reg_addr[i][4:2]}))
            fail("forwarded preamble write");
        end
      end
    end
    check_all();

    // outputs follow the registers
    for (int c = 0; c < NC; c++) begin
      int i;
      i = find($sformatf("CARRIER_CFG.%0d", c));
      if (cfg_enable[c] !== shadow[i][0] || cfg_rolloff[2*c+:2] !== shadow[i][2:1] ||
          cfg_pilot_pat[4*c+:4] !== shadow[i][7:4])
        fail($sformatf("carrier %0d outputs", c));
    end
    for (int k = 0; k < ETA_ENTRIES; k++)
      if (cfg_eta[16*k+:16] !== shadow[find($sformatf("ETA.%0d", k))][15:0]) fail("eta outputs");
    check_outputs();

    // read-only registers refuse writes
    foreach (reg_access[i]) begin
      if (i >= num_regs) break;
      if (reg_access[i] == "ro") expect_write(i, 32'hFFFF_FFFF, SLVERR);
    end

    // a partial write is refused and has no effect
    for (int i = 0; i < num_regs; i++) begin
      if (reg_access[i] == "rw" && (rnd() % 4) == 0) begin
        bus_write(reg_addr[i], ~shadow[i], 4'b0011, resp);
        if (resp !== SLVERR) fail($sformatf("partial write to %s accepted", reg_name[i]));
      end
    end
    check_all();

    // status follows the aligned input
    aligned = 1'b1;
    expect_read(find("STATUS"), 32'd1);
    aligned = 1'b0;
    expect_read(find("STATUS"), 32'd0);

    // write-one pulses
    expect_read(find("CONTROL"), 32'd0);
    previous = realigns;
    expect_write(find("CONTROL"), 32'h1, OKAY);
    repeat (2) @(posedge clk);
    if (realigns != previous + 1) fail("realign pulse");
    previous = flushes;
    expect_write(find("CONTROL"), 32'h0000_0502, OKAY);
    repeat (2) @(posedge clk);
    if (flushes != previous + 1 || last_flush_all !== 1'b0 || last_flush_carrier !== 6'd5)
      fail("flush of one carrier");
    expect_write(find("CONTROL"), 32'h0000_3F04, OKAY);
    repeat (2) @(posedge clk);
    if (flushes != previous + 2 || last_flush_all !== 1'b1) fail("flush of all carriers");
    expect_write(find("CONTROL"), {18'd0, 6'(NC), 8'h02}, SLVERR);
    repeat (2) @(posedge clk);
    if (flushes != previous + 2) fail("flush of a carrier out of range took effect");

    // unmapped addresses
    foreach (unmapped[j]) begin
      bus_read(unmapped[j], data, resp);
      if (resp !== SLVERR || data !== 32'd0) fail($sformatf("read of unmapped %h", unmapped[j]));
      previous = table_writes;
      bus_write(unmapped[j], 32'hA5A5_A5A5, 4'hF, resp);
      if (resp !== SLVERR) fail($sformatf("write to unmapped %h", unmapped[j]));
      if (table_writes != previous) fail("unmapped write reached a table");
    end
    check_all();
  endtask


  task automatic test_busy();
    for (int round = 0; round < 4; round++) begin
      carrier_busy = NC'(rnd());
      for (int c = 0; c < NC; c++) begin
        int i;
        int previous;
        logic [31:0] value;
        value = rnd();
        i = find($sformatf("CARRIER_CFG.%0d", c));
        expect_write(i, value, carrier_busy[c] ? SLVERR : OKAY);
        if (!carrier_busy[c]) shadow[i] = value & reg_mask[i];
        i = find($sformatf("PREAMBLE.%0d.%0d", c, rnd() % PRE_WORDS));
        previous = table_writes;
        expect_write(i, value, carrier_busy[c] ? SLVERR : OKAY);
        if (!carrier_busy[c]) begin
          shadow[i] = value;
          if (table_writes != previous + 1 || last_pre_carrier !== 6'(c))
            fail("table write of an idle carrier");
        end else if (table_writes != previous) fail("table write of a busy carrier forwarded");
      end
      check_all();
    end
    carrier_busy = '0;
  endtask

  task automatic test_counter();
    logic [31:0] low, high, high_again;
    logic [1:0] resp;
    longint start;
    for (int n = 0; n < 50; n++) begin
      bit found;
      start = cycle;
      bus_read(reg_addr[find("COUNT_LO")], low, resp);
      if (resp !== OKAY) fail("COUNT_LO response");
      repeat (rnd() % 5) @(negedge clk);
      bus_read(reg_addr[find("COUNT_HI")], high, resp);
      bus_read(reg_addr[find("COUNT_HI")], high_again, resp);
      if (high !== high_again) fail("COUNT_HI changed without a COUNT_LO read");
      found = 1'b0;
      for (longint t = start; t <= cycle; t++)
      if (count_history.exists(t) && count_history[t] == {high[15:0], low}) found = 1'b1;
      if (!found || high[31:16] !== 16'd0)
        fail($sformatf("torn counter read %h_%h", high[15:0], low));
    end

    // the low write commits the high word written previous it
    for (int n = 0; n < 10; n++) begin
      logic [47:0] value;
      int previous;
      value = {16'(rnd()), 32'(rnd())};
      previous = loads;
      expect_write(find("LOAD_HI"), {16'd0, value[47:32]}, OKAY);
      repeat (3) @(posedge clk);
      if (loads != previous) fail("LOAD_HI committed a load");
      expect_write(find("LOAD_LO"), value[31:0], OKAY);
      repeat (3) @(posedge clk);
      if (loads != previous + 1 || last_load !== value)
        fail($sformatf("load %h, expected %h", last_load, value));
      shadow[find("LOAD_HI")] = {16'd0, value[47:32]};
      shadow[find("LOAD_LO")] = value[31:0];
    end
    check_all();
  endtask

  // statistics inputs, pulsed by the bench
  int stat_expected[6];
  bit stat_random;
  logic [5:0] stat_force;

  always @(negedge clk) begin
    logic [5:0] pulse;
    pulse = stat_random ? 6'(rnd()) & 6'(rnd()) : stat_force;
    {stat_overflow, stat_aborted, stat_missed, stat_found, stat_cmd, stat_drop} = pulse;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int k = 0; k < 6; k++)
      if ((({stat_overflow, stat_aborted, stat_missed, stat_found, stat_cmd, stat_drop} >> k) & 1) != 0)
        stat_expected[k]++;
    end
  end

  task automatic test_stats();
    string names[6] = '{
        "STAT_DROPS",
        "STAT_COMMANDS",
        "STAT_FOUND",
        "STAT_MISSED",
        "STAT_ABORTED",
        "STAT_OVERFLOWS"
    };
    // counts against the pulses seen
    stat_random = 1'b1;
    repeat (500) @(negedge clk);
    stat_random = 1'b0;
    repeat (2) @(negedge clk);
    for (int k = 0; k < 6; k++) expect_read(find(names[k]), 32'(stat_expected[k]));

    // clear on write
    for (int k = 0; k < 6; k++) begin
      expect_write(find(names[k]), 32'h0, OKAY);
      stat_expected[k] = 0;
      expect_read(find(names[k]), 32'd0);
    end

    // an event in the clear cycle is kept, the clear acts one cycle after the handshake
    for (int offset = 0; offset < 3; offset++) begin
      logic [1:0] resp;
      fork
        bus_write(reg_addr[find("STAT_FOUND")], 32'h0, 4'hF, resp);
        begin
          @(posedge clk);
          while (!(awvalid && awready)) @(posedge clk);
          repeat (offset) @(posedge clk);
          stat_force = 6'b000100;
          @(posedge clk);
          stat_force = 6'b0;
        end
      join
      repeat (3) @(negedge clk);
      expect_read(find("STAT_FOUND"), 32'd1);
      expect_write(find("STAT_FOUND"), 32'h0, OKAY);
      stat_expected[2] = 0;
    end
  endtask

  task automatic test_races();
    logic [31:0] data;
    logic [1:0] resp;
    int i;
    i = find("MIN_LEAD");

    // read and write of one register accepted together: the read sees the old value
    for (int n = 0; n < 8; n++) begin
      logic [31:0] old, value;
      old   = shadow[i];
      value = rnd() & reg_mask[i];
      fork
        bus_write(reg_addr[i], value, 4'hF, resp);
        bus_read(reg_addr[i], data, resp);
      join
      if (data !== old)
        fail($sformatf("read with a write returned %h, expected the old %h", data, old));
      shadow[i] = value;
      expect_read(i, value);
    end

    // two writes in a row: the later one stays
    expect_write(i, 32'h1111, OKAY);
    expect_write(i, 32'h2222, OKAY);
    shadow[i] = 32'h2222;
    expect_read(i, 32'h2222);

    // a carrier turning busy one cycle after the handshake refuses the write
    i = find("CARRIER_CFG.3");
    fork
      begin
        bus_write(reg_addr[i], 32'h0, 4'hF, resp);
        if (resp !== SLVERR) fail("write as the carrier turned busy");
      end
      begin
        @(posedge clk);
        while (!(awvalid && awready)) @(posedge clk);
        @(negedge clk);
        carrier_busy[3] = 1'b1;
      end
    join
    carrier_busy = '0;
    expect_read(i, shadow[i]);

    // a carrier turning idle in the handshake cycle takes the write
    carrier_busy[3] = 1'b1;
    fork
      begin
        bus_write(reg_addr[i], 32'h0, 4'hF, resp);
        if (resp !== OKAY) fail("write as the carrier turned idle");
      end
      begin
        @(posedge clk);
        while (!(awvalid && awready)) @(posedge clk);
        @(negedge clk);
        carrier_busy[3] = 1'b0;
      end
    join
    shadow[i] = 32'h0;
    expect_read(i, 32'h0);
  endtask

  task automatic test_reset_first_cycle();
    logic [31:0] data;
    logic [1:0] resp;
    int i;
    i = find("CAPTURE");
    expect_write(i, 32'h1234, OKAY);

    // reset with a write and a read in flight
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = reg_addr[i];
    wvalid  = 1'b1;
    wdata   = 32'h4321;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = reg_addr[i];
    bready  = 1'b0;
    rready  = 1'b0;
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    repeat (3) @(negedge clk);
    for (int k = 0; k < num_regs; k++) shadow[k] = reg_reset[k];

    // first cycle after reset: both channels are taken at once
    rst_n   = 1'b1;
    awvalid = 1'b1;
    awaddr  = reg_addr[i];
    wvalid  = 1'b1;
    wdata   = 32'h0BEE;
    arvalid = 1'b1;
    araddr  = reg_addr[i];
    @(posedge clk);
    if (!(awready && wready && arready)) fail("request not taken in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!(bvalid || rvalid));
    repeat (3) @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    shadow[i] = 32'h0BEE;
    check_all();
  endtask

  string build_dir;

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dir=%s", build_dir)) build_dir = ".";
    rng_state = 64'h2545_F491_4F6C_DD1D ^ longint'(seed);
    errors = 0;
    cycle = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    sample_count = 48'h0123_4567_89AB;
    aligned = 1'b0;
    carrier_busy = '0;
    stat_random = 1'b0;
    stat_force = '0;
    rst_n = 1'b0;
    load_map();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "reset_values": test_reset_values();
      "access": test_access();
      "busy": test_busy();
      "counter": test_counter();
      "stats": test_stats();
      "races": test_races();
      "reset_first_cycle": test_reset_first_cycle();
      default: fail("unknown test");
    endcase

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish(0);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
