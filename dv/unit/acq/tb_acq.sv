`timescale 1ns / 1ps
`include "cnr_defs.vh"
`include "cnr_eta_table.vh"

module tb_acq;

  localparam integer NUM_CARRIERS = 32;
  localparam integer MAX_PREAMBLE = 128;
  localparam integer ETA_ENTRIES = MAX_PREAMBLE / 8 + 1;
  localparam [`CNR_ETA_TABLE_ENTRIES*`CNR_ETA_W-1:0] ETA_TABLE = `CNR_ETA_RESET;
  localparam integer TAG_W = 3 + `CNR_SEG_W + `CNR_QIDX_W + `CNR_CAND_W;
  // gain against the burst's own, because the estimate comes out low off the pulse peak and under a
  // frequency offset (up to 1.243 times the burst's own from 14 dB up at +-2 % in make test-model-strong)
  localparam real GAIN_RATIO_LOW = 0.95;
  localparam real GAIN_RATIO_HIGH = 1.25;
  localparam integer RES_W = `CNR_QIDX_W + 1 + `CNR_CAND_W + `CNR_FRAC_W + `CNR_PHASE_W + `CNR_GAIN_W +
      3 * `CNR_METRIC_W;

  logic                              clk;
  logic                              rst_n;
  logic [`CNR_ETA_W*ETA_ENTRIES-1:0] cfg_eta;
  logic [          `CNR_SHIFT_W-1:0] cfg_hist_shift = '0;
  logic                              pre_wr_en = 1'b0;
  logic [            `CNR_CAR_W-1:0] pre_wr_carrier = '0;
  logic [                       2:0] pre_wr_word = '0;
  logic [                      31:0] pre_wr_data = '0;
  logic                              mf_valid = 1'b0;
  logic [            `CNR_CAR_W-1:0] mf_carrier = '0;
  logic                              mf_sample_valid = 1'b0;
  logic [             `CNR_MF_W-1:0] mf_i = '0;
  logic [             `CNR_MF_W-1:0] mf_q = '0;
  logic                              srch_valid;
  logic [            `CNR_CAR_W-1:0] srch_carrier;
  logic                              srch_active;
  logic                              srch_first;
  logic                              srch_last;
  logic [            `CNR_SEG_W-1:0] srch_segments;
  logic [           `CNR_QIDX_W-1:0] srch_qidx;
  logic [           `CNR_CAND_W-1:0] srch_index;
  wire                               res_valid;
  wire  [            `CNR_CAR_W-1:0] res_carrier;
  wire  [           `CNR_QIDX_W-1:0] res_qidx;
  wire                               res_found;
  wire  [           `CNR_CAND_W-1:0] res_index;
  wire  [           `CNR_FRAC_W-1:0] res_frac;
  wire  [          `CNR_PHASE_W-1:0] res_freq;
  wire  [           `CNR_GAIN_W-1:0] res_gain;
  wire  [         `CNR_METRIC_W-1:0] res_peak;
  wire  [         `CNR_METRIC_W-1:0] res_runner;
  wire  [         `CNR_METRIC_W-1:0] res_thresh;

  // search tag, driven with the record and delayed by the burst control latency
  logic [                 TAG_W-1:0] tag_now = '0;
  logic                              tag_valid_now = 1'b0;
  logic [                 TAG_W-1:0] tag_pipe               [`CNR_BC_LATENCY];
  logic [       `CNR_BC_LATENCY-1:0] tag_valid_pipe;
  logic [            `CNR_CAR_W-1:0] tag_carrier_pipe       [`CNR_BC_LATENCY];

  cnr_acq #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .ETA_ENTRIES (ETA_ENTRIES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_eta        (cfg_eta),
      .cfg_hist_shift (cfg_hist_shift),
      .pre_wr_en      (pre_wr_en),
      .pre_wr_carrier (pre_wr_carrier),
      .pre_wr_word    (pre_wr_word),
      .pre_wr_data    (pre_wr_data),
      .mf_valid       (mf_valid),
      .mf_carrier     (mf_carrier),
      .mf_sample_valid(mf_sample_valid),
      .mf_i           (mf_i),
      .mf_q           (mf_q),
      .srch_valid     (srch_valid),
      .srch_carrier   (srch_carrier),
      .srch_active    (srch_active),
      .srch_first     (srch_first),
      .srch_last      (srch_last),
      .srch_segments  (srch_segments),
      .srch_qidx      (srch_qidx),
      .srch_index     (srch_index),
      .res_valid      (res_valid),
      .res_carrier    (res_carrier),
      .res_qidx       (res_qidx),
      .res_found      (res_found),
      .res_index      (res_index),
      .res_frac       (res_frac),
      .res_freq       (res_freq),
      .res_gain       (res_gain),
      .res_peak       (res_peak),
      .res_runner     (res_runner),
      .res_thresh     (res_thresh)
  );

  assign cfg_eta = ETA_TABLE[ETA_ENTRIES*`CNR_ETA_W-1:0];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_pipe <= '0;
    end else begin
      tag_valid_pipe <= {tag_valid_pipe[`CNR_BC_LATENCY-2:0], tag_valid_now};
    end
    tag_pipe[0] <= tag_now;
    tag_carrier_pipe[0] <= mf_carrier;
    for (int d = 1; d < `CNR_BC_LATENCY; d++) begin
      tag_pipe[d] <= tag_pipe[d-1];
      tag_carrier_pipe[d] <= tag_carrier_pipe[d-1];
    end
  end

  assign srch_valid = tag_valid_pipe[`CNR_BC_LATENCY-1];
  assign srch_carrier = tag_carrier_pipe[`CNR_BC_LATENCY-1];
  assign {srch_active, srch_first, srch_last, srch_segments, srch_qidx, srch_index} =
      tag_pipe[`CNR_BC_LATENCY-1];

  // expected results
  typedef struct {
    int  phase;
    int  carrier;
    int  qidx;
    int  found;
    int  index;
    int  peak;
    int  thresh;
    int  runner;
    int  energy;
    int  prev_power;
    int  next_power;
    real frac;
    real freq;
    real gain;
    real truth_gain;
  } expect_t;

  expect_t expected[$];
  string dir;
  string test_name;
  int errors;
  int results;
  int window_ends;
  int found_count;
  int phase;
  int iso_carrier;
  int expected_count;
  int max_found;
  longint clocks;
  real worst_frac;
  real worst_freq;
  real worst_gain;
  real worst_ratio;
  logic [RES_W-1:0] iso_results[2][$];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %s", what);
    end
  endtask

  function automatic real wrap_freq(real value);
    real wrapped = value;
    while (wrapped > 32768.0) wrapped -= 65536.0;
    while (wrapped < -32768.0) wrapped += 65536.0;
    return wrapped;
  endfunction

  // results against the model, integers exactly, estimates within their bounds
  task automatic check_result();
    begin
      expect_t e;
      real diff;
      if (results >= expected.size()) begin
        fail($sformatf("result %0d for carrier %0d beyond the expected list", results, res_carrier
             ));
      end else begin
        e = expected[results];
        if (int'(res_carrier) != e.carrier || int'(res_qidx) != e.qidx || int'(res_found) != e.found ||
            int'(res_index) != e.index || int'(res_peak) != e.peak || int'(res_thresh) != e.thresh ||
            int'(res_runner) != e.runner) begin
          fail($sformatf(
               "window %0d carrier %0d/%0d qidx %0d/%0d found %0d/%0d index %0d/%0d peak %0d/%0d thresh %0d/%0d runner %0d/%0d",
               results,
               res_carrier,
               e.carrier,
               res_qidx,
               e.qidx,
               res_found,
               e.found,
               res_index,
               e.index,
               res_peak,
               e.peak,
               res_thresh,
               e.thresh,
               res_runner,
               e.runner
               ));
        end
        if (e.found != 0) begin
          diff = $itor($signed(res_frac)) - e.frac;
          if (diff < 0) diff = -diff;
          if (diff > worst_frac) worst_frac = diff;
          if (diff > 1.0)
            fail($sformatf("window %0d frac %0d expected %f", results, $signed(res_frac), e.frac));
          diff = wrap_freq($itor($signed(res_freq)) - e.freq);
          if (diff < 0) diff = -diff;
          if (diff > worst_freq) worst_freq = diff;
          if (diff > 1.0)
            fail($sformatf("window %0d freq %0d expected %f", results, $signed(res_freq), e.freq));
          diff = $itor(res_gain) - e.gain;
          if (diff < 0) diff = -diff;
          if (diff / (1.0 + e.gain) > worst_gain) worst_gain = diff / (1.0 + e.gain);
          if (diff > 1.0 + e.gain / 2048.0) begin
            fail($sformatf("window %0d gain %0d expected %f", results, res_gain, e.gain));
          end
          // against the burst's own amplitude where the stimulus gives it
          if (e.truth_gain > 0.0) begin
            diff = $itor(res_gain) / e.truth_gain;
            if (diff > worst_ratio) worst_ratio = diff;
            if (diff < GAIN_RATIO_LOW || diff > GAIN_RATIO_HIGH)
              fail($sformatf(
                   "window %0d gain %0d is %.3f times the burst's own %.1f", results, res_gain, diff, e.truth_gain));
          end
          found_count++;
        end else if (res_frac != 0 || res_freq != 0 || res_gain != 0) begin
          fail($sformatf("window %0d missed but carries estimates", results));
        end else if (e.truth_gain > 0.0) begin
          fail($sformatf("window %0d holds a burst but is missed", results));
        end
      end
      if (iso_carrier >= 0 && int'(res_carrier) == iso_carrier) begin
        iso_results[phase].push_back({
                                     res_qidx,
                                     res_found,
                                     res_index,
                                     res_frac,
                                     res_freq,
                                     res_gain,
                                     res_peak,
                                     res_runner,
                                     res_thresh
                                     });
      end
      results++;
    end
  endtask

  // neighbours and energy at the peak, from the window-end record
  task automatic check_window_end();
    begin
      if (window_ends < expected.size()) begin
        expect_t e = expected[window_ends];
        if (int'(dut.u_track.end_before) != e.prev_power || int'(dut.u_track.end_after) != e.next_power ||
            int'(dut.u_track.end_energy) != e.energy) begin
          fail($sformatf(
               "window %0d before %0d/%0d after %0d/%0d energy %0d/%0d",
               window_ends,
               dut.u_track.end_before,
               e.prev_power,
               dut.u_track.end_after,
               e.next_power,
               dut.u_track.end_energy,
               e.energy
               ));
        end
      end
      window_ends++;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && res_valid) check_result();
      if (rst_n && dut.u_track.end_valid) check_window_end();
    end
  end

  task automatic load_expected();
    int fd;
    string line;
    fd = $fopen({dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no config.txt in %s", test_name, dir);
    void'($fscanf(fd, "%d %d", expected_count, iso_carrier));
    $fclose(fd);
    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no expected.txt in %s", test_name, dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      expect_t e;
      if (line.len() < 2) continue;
      if ($sscanf(
              line,
              "E %d %d %d %d %d %d %d %d %d %d %d %f %f %f %f",
              e.phase,
              e.carrier,
              e.qidx,
              e.found,
              e.index,
              e.peak,
              e.thresh,
              e.runner,
              e.energy,
              e.prev_power,
              e.next_power,
              e.frac,
              e.freq,
              e.gain,
              e.truth_gain
          ) != 15) begin
        $fatal(1, "FAIL %s: unparsed expected line %s", test_name, line);
      end
      expected.push_back(e);
    end
    $fclose(fd);
    if (expected.size() != expected_count) $fatal(1, "FAIL %s: expected list is short", test_name);
  endtask

  task automatic run_stimulus();
    int fd;
    string line;
    // fields are parsed as int and cut to their port widths
    // verilator lint_off UNUSEDSIGNAL
    int valid, carrier, sample_valid, value_i, value_q;
    int has_tag, active, first, last, segments, qidx, index;
    int word;
    // verilator lint_on UNUSEDSIGNAL
    int data;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL %s: no stim.txt in %s", test_name, dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      @(negedge clk);
      pre_wr_en = 1'b0;
      mf_valid = 1'b0;
      tag_valid_now = 1'b0;
      case (line.getc(
          0
      ))
        "C": begin
          if ($sscanf(
                  line,
                  "C %d %d %d %d %d %d %d %d %d %d %d %d",
                  valid,
                  carrier,
                  sample_valid,
                  value_i,
                  value_q,
                  has_tag,
                  active,
                  first,
                  last,
                  segments,
                  qidx,
                  index
              ) != 12) begin
            $fatal(1, "FAIL %s: unparsed stimulus line %s", test_name, line);
          end
          mf_valid = valid[0];
          mf_carrier = carrier[`CNR_CAR_W-1:0];
          mf_sample_valid = sample_valid[0];
          mf_i = value_i[`CNR_MF_W-1:0];
          mf_q = value_q[`CNR_MF_W-1:0];
          tag_valid_now = has_tag[0];
          tag_now = {
            active[0],
            first[0],
            last[0],
            segments[`CNR_SEG_W-1:0],
            qidx[`CNR_QIDX_W-1:0],
            index[`CNR_CAND_W-1:0]
          };
          clocks++;
        end
        "P": begin
          if ($sscanf(line, "P %d %d %h", carrier, word, data) != 3) begin
            $fatal(1, "FAIL %s: unparsed preamble line %s", test_name, line);
          end
          pre_wr_en = 1'b1;
          pre_wr_carrier = carrier[`CNR_CAR_W-1:0];
          pre_wr_word = word[2:0];
          pre_wr_data = data;
        end
        "S": begin
          if ($sscanf(line, "S %d", data) != 1)
            $fatal(1, "FAIL %s: unparsed shift line %s", test_name, line);
          cfg_hist_shift = data[`CNR_SHIFT_W-1:0];
        end
        "R": begin
          // let every window of the phase report before the reset
          repeat (80) @(negedge clk);
          rst_n = 1'b0;
          repeat (4) @(negedge clk);
          rst_n = 1'b1;
          phase++;
        end
        default: $fatal(1, "FAIL %s: unknown stimulus line %s", test_name, line);
      endcase
    end
    $fclose(fd);
    @(negedge clk);
    mf_valid = 1'b0;
    tag_valid_now = 1'b0;
    repeat (120) @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    errors = 0;
    results = 0;
    window_ends = 0;
    found_count = 0;
    phase = 0;
    iso_carrier = -1;
    expected_count = 0;
    clocks = 0;
    worst_frac = 0.0;
    worst_freq = 0.0;
    worst_gain = 0.0;
    worst_ratio = 0.0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "FAIL acq: no +dir");
    if (!$value$plusargs("test=%s", test_name)) test_name = "acq";
    if (!$value$plusargs("max_found=%d", max_found)) max_found = -1;
    load_expected();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_stimulus();

    if (results != expected.size()) begin
      fail($sformatf("%0d results for %0d windows", results, expected.size()));
    end
    if (window_ends != expected.size()) begin
      fail($sformatf("%0d window ends for %0d windows", window_ends, expected.size()));
    end
    if (iso_carrier >= 0) begin
      if (iso_results[0].size() == 0 || iso_results[0].size() != iso_results[1].size()) begin
        fail($sformatf(
             "carrier %0d has %0d results alone and %0d with neighbours",
             iso_carrier,
             iso_results[0].size(),
             iso_results[1].size()
             ));
      end else begin
        foreach (iso_results[0][n]) begin
          if (iso_results[0][n] !== iso_results[1][n]) begin
            fail($sformatf("carrier %0d result %0d differs with neighbours busy", iso_carrier, n));
          end
        end
      end
    end
    // noise-only runs, the specification's false detection limit
    if (max_found >= 0 && found_count > max_found) begin
      fail($sformatf("%0d windows found on noise alone, limit %0d", found_count, max_found));
    end
    $display(
        "INFO %s: %0d clocks, %0d windows, %0d found, worst frac %.3f, freq %.3f LSB, gain %.2e relative",
        test_name, clocks, results, found_count, worst_frac, worst_freq, worst_gain);
    if (worst_ratio > 0.0) $display("INFO %s: largest gain %.3f times the bursts' own", test_name, worst_ratio);
    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
