`include "cnr_defs.vh"

module cnr_tb_scoreboard #(
    parameter int NUM_CARRIERS = 32
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  int                            accepted,
    input  logic                          shift_valid,
    input  int                            shift_index,
    input  longint                        shift_frames,
    input  longint                        sample_count,
    input  logic                          soft_tvalid,
    input  logic                          soft_tready,
    input  logic   [`CNR_SOFT_DATA_W-1:0] soft_tdata,
    input  logic   [`CNR_SOFT_USER_W-1:0] soft_tuser,
    input  logic                          soft_tlast,
    input  logic                          desc_tvalid,
    input  logic                          desc_tready,
    input  logic   [     `CNR_DESC_W-1:0] desc_tdata,
    input  logic                          closing,
    output int                            failures,
    output logic                          idle,
    output logic                          closed
);

  int failure_count = 0;
  bit idle_now;
  bit closed_now;

  assign failures = failure_count;
  assign idle = idle_now;
  assign closed = closed_now;

  localparam int CarrierSlots = 256;

  function automatic logic [`CNR_DESC_W-1:0] field_mask();
    logic [`CNR_DESC_W-1:0] mask;
    mask = '0;
    mask[`CNR_DESC_OUTCOME] = '1;
    mask[`CNR_DESC_REASON] = '1;
    mask[`CNR_DESC_CARRIER] = '1;
    mask[`CNR_DESC_TAG] = '1;
    mask[`CNR_DESC_ARRIVAL] = '1;
    mask[`CNR_DESC_FREQ] = '1;
    mask[`CNR_DESC_GAIN] = '1;
    mask[`CNR_DESC_PEAK] = '1;
    mask[`CNR_DESC_RUNNER] = '1;
    mask[`CNR_DESC_THRESH] = '1;
    mask[`CNR_DESC_TLOCK] = 1'b1;
    mask[`CNR_DESC_CLOCK] = 1'b1;
    mask[`CNR_DESC_FROZEN] = 1'b1;
    mask[`CNR_DESC_GAP] = 1'b1;
    mask[`CNR_DESC_OVERFLOW] = 1'b1;
    mask[`CNR_DESC_TRUNC] = 1'b1;
    mask[`CNR_DESC_SLIPS] = '1;
    mask[`CNR_DESC_COUNT] = '1;
    mask[`CNR_DESC_ERASURES] = '1;
    return mask;
  endfunction

  localparam logic [`CNR_DESC_W-1:0] FieldMask = field_mask();
  localparam int PrintLimit = 20;

  typedef struct {
    int     index;
    int     carrier;
    int     tag;
    int     outcome;
    int     reason;
    int     count;
    longint arrival;
    longint arrival_truth;
    int     frequency;
    bit     truth_valid;
    int     truncated;
    int     overflow;
    int     erasures_min;
    int     erasures_max;
    int     abort;
    int     gap;
    int     slips;
    int     echo;
    int     alternative;
    int     clock;
    int     tlock;
    int     lock;
    int     model_tlock;
    int     clock_found;
    int     clock_missed;
    int     esn0_class;
    int     q_hold;
    int     metric_found;
    int     metric_missed;
    int     last_strobe;
    int     lock_found;
    int     lock_missed;
    int     margin;
    int     margin_low;
    int     margin_high;
    int     noise;
  } desc_expect_t;

  typedef struct {
    int index;
    int length;
    int first;
  } burst_expect_t;

  typedef struct {
    int index;
    int beats;
    int erasures;
    bit aborted;
  } burst_seen_t;

  desc_expect_t  desc_expect         [CarrierSlots] [$];
  burst_expect_t burst_expect        [CarrierSlots] [$];
  // kept public because Verilator otherwise turns this array into a temporary of the one always
  // block that uses it, and the array loses its contents between clocks
  burst_seen_t   burst_seen          [CarrierSlots] [$]  /* verilator public_flat */;
  int            soft_i              [           $];
  int            soft_q              [           $];

  // open burst per carrier
  bit            open                [CarrierSlots];
  bit            stray               [CarrierSlots];
  burst_expect_t current             [CarrierSlots];
  int            position            [CarrierSlots];
  int            erasures            [CarrierSlots];
  int            worst               [CarrierSlots];
  // data symbol after which the open burst is compared by decisions, -1 while by the bound
  int            decided_from        [CarrierSlots];
  int            decisions_compared  [CarrierSlots];
  int            decisions_agreed    [CarrierSlots];

  int            soft_bound;
  int            arrival_tolerance;
  int            truth_tolerance;
  int            frequency_tolerance;
  int            soft_fd;
  int            desc_fd;
  int            report_fd;
  bit            was_in_reset;
  int            descriptors = 0;
  int            beats = 0;

  int            tally               [string];
  // counter offset less aligned frame under which each command was accepted
  longint        command_shift       [int];

  function automatic void fail(string what, string stimulus, string expected, string seen);
    failure_count++;
    if (tally.exists(what)) tally[what]++;
    else tally[what] = 1;
    if (tally[what] <= PrintLimit) begin
      $display("MISMATCH %s | stimulus %s | expected %s | seen %s", what, stimulus, expected, seen);
      $fdisplay(report_fd, "MISMATCH %s | stimulus %s | expected %s | seen %s", what, stimulus,
                expected, seen);
    end
  endfunction

  // model mismatches, each with its burst's decision states against the model's
  int explained = 0;
  int unexplained = 0;

  function automatic void fail_noted(string what, int index, int symbol, string stimulus,
                                     string expected, string seen);
    string note;
    int    verdict;
    verdict = cnr_tb.probe.decision_diff(index, symbol, note);
    if (verdict > 0) explained++;
    else if (verdict == 0) unexplained++;
    fail(what, stimulus, expected, {seen, " | ", note});
  endfunction

  function automatic longint distance(longint a, longint b);
    return a > b ? a - b : b - a;
  endfunction

  // explained differences, and later decisions that fail to agree
  localparam real Pi = 3.141592653589793;
  localparam int AgreementPercent = 99;
  int explained_differences = 0;

  // distance in soft LSB from (x, y) to the decision region of point k pi/4 in M-PSK, which is the
  // wedge of half-width pi/M about it, so that a point near the origin is near every region
  function automatic real region_distance(real x, real y, int point, int order);
    real nearest;
    nearest = -1.0;
    for (int side = -1; side <= 1; side += 2) begin
      real angle;
      real along;
      real across;
      angle  = point * Pi / 4.0 + side * Pi / order;
      along  = x * $cos(angle) + y * $sin(angle);
      across = along >= 0.0 ? x * $sin(angle) - y * $cos(angle) : $sqrt(x * x + y * y);
      if (across < 0.0) across = -across;
      if (nearest < 0.0 || across < nearest) nearest = across;
    end
    return nearest;
  endfunction

  // A slicer decision that differs from the model's while the model's own soft value lies within
  // the soft bound of the boundary is explained, and the burst's later symbols are then compared
  // by decision agreement, because the feedback, LMS and carrier updates differ from there on.
  function automatic void check_decision(int carrier, int symbol, int model_i, int model_q);
    int    index;
    int    rtl;
    int    model;
    int    order;
    real   margin;
    string text;
    index = current[carrier].index;
    rtl   = cnr_tb.probe.rtl_decision(index, symbol);
    model = cnr_tb.probe.model_decision(index, symbol);
    order = cnr_tb.probe.modulation_order(index);
    if (rtl < 0 || model < 0 || order == 0 || rtl == model) return;
    margin = region_distance(model_i / 1000.0, model_q / 1000.0, rtl, order);
    if (margin > real'(soft_bound)) return;
    explained_differences++;
    decided_from[carrier] = symbol;
    text = $sformatf("%s symbol %0d: RTL decision %0d, model decision %0d, model soft value %s",
                     burst_name(index, carrier), symbol, rtl, model, $sformatf(
                     "(%0.3f, %0.3f) %0.3f LSB from the boundary", model_i / 1000.0,
                     model_q / 1000.0, margin));
    $display("EXPLAINED %s", text);
    $fdisplay(report_fd, "EXPLAINED %s", text);
  endfunction

  function automatic void compare_decision(int carrier, int symbol);
    int rtl;
    int model;
    rtl   = cnr_tb.probe.rtl_decision(current[carrier].index, symbol);
    model = cnr_tb.probe.model_decision(current[carrier].index, symbol);
    decisions_compared[carrier]++;
    if (rtl >= 0 && rtl == model) decisions_agreed[carrier]++;
  endfunction

  function automatic void close_decisions(int carrier);
    int    compared;
    int    agreed;
    string text;
    if (decided_from[carrier] < 0) return;
    compared = decisions_compared[carrier];
    agreed = decisions_agreed[carrier];
    text = $sformatf("%s: %0d of %0d decisions after symbol %0d agree with the model",
                     burst_name(current[carrier].index, carrier), agreed, compared,
                     decided_from[carrier]);
    $display("EXPLAINED %s", text);
    $fdisplay(report_fd, "EXPLAINED %s", text);
    if (agreed * 100 < AgreementPercent * compared)
      fail("decision agreement after an explained difference", burst_name(
           current[carrier].index, carrier), $sformatf("at least %0d %%", AgreementPercent),
           $sformatf("%0d of %0d", agreed, compared));
    decided_from[carrier] = -1;
  endfunction

  // The truth check compares with the generator, not the model. Where the RTL lies within the
  // model tolerance, the model's estimate is off the truth by about as much (noise, or an echo),
  // so the mismatch names that instead of the decisions and is not counted against the model.
  function automatic void fail_truth(desc_expect_t want, string name, longint arrival);
    string expected;
    string seen;
    string echo;
    expected = $sformatf("%0d +- %0d (1/256 symbol)", want.arrival_truth, truth_tolerance);
    seen = $sformatf("%0d", arrival);
    if (distance(arrival, want.arrival) > longint'(arrival_tolerance)) begin
      fail_noted("arrival against the truth", want.index, -1, name, expected, seen);
      return;
    end
    echo = "";
    if (want.echo != 0) echo = ", in an echo burst, which the arrival target excludes";
    fail("arrival against the truth", name, expected, $sformatf(
         "%s | the model is %0d from the truth and the RTL within %0d of the model%s", seen,
         want.arrival - want.arrival_truth, arrival_tolerance, echo));
  endfunction

  // the model's terms behind a clock flag taken as found (at the last strobe) or as missed at the
  // last preamble symbol
  function automatic string lock_terms(desc_expect_t want, bit as_found);
    string margin;
    if (want.model_tlock < 0) return "the model did not launch the burst";
    margin = "";
    if (want.margin_low <= want.margin_high)
      margin = $sformatf(", class margin %0.4f dB, %0.4f to %0.4f dB in the RTL's words",
                         want.margin / 10000.0, want.margin_low / 10000.0,
                         want.margin_high / 10000.0);
    if (as_found)
      return $sformatf("model class %0d, Q_HOLD %0d%s, lock metric %0.4f rad^2 at the last strobe %0d",
                       want.esn0_class, want.q_hold, margin, want.metric_found / 65536.0,
                       want.last_strobe);
    return $sformatf("model class %0d, Q_HOLD %0d%s, lock metric %0.4f rad^2 at the last %s",
                     want.esn0_class, want.q_hold, margin, want.metric_missed / 65536.0,
                     "preamble symbol");
  endfunction

  int explained_clocks = 0;

  // Where the model's lock holds and the margin of the RTL's words can lie on either side of the
  // Q_HOLD threshold, the RTL's class can differ from the model's, so a differing clock flag is
  // explained rather than failed.
  function automatic bit clock_explained(desc_expect_t want, int lock, string window, int clock,
                                         string terms);
    string text;
    if (lock != 1 || want.margin_low > 0 || want.margin_high < 0) return 1'b0;
    explained_clocks++;
    text = $sformatf("%s: clock flag RTL %0d, model %0d, class margin within the rounding (%s)",
                     window, desc_tdata[`CNR_DESC_CLOCK], clock, terms);
    $display("EXPLAINED %s", text);
    $fdisplay(report_fd, "EXPLAINED %s", text);
    return 1'b1;
  endfunction

  // An aborted descriptor whose burst sent every soft symbol and tlast first (ended) carries the
  // model's flags as found, and every other aborted descriptor is held to zero flags by the status
  // check. Where the RTL ends a window otherwise than expected, its flags are compared with the
  // model's for the RTL's own end, so that a burst found against the model still shows whether its
  // flags are the model's as found.
  function automatic void check_locks(desc_expect_t want, string name, int outcome, int reason,
                                      bit ended);
    int    tlock;
    int    clock;
    int    lock;
    bit    as_found;
    string basis;
    string window;
    string terms;
    if (outcome == int'(`CNR_OUT_ABORTED) && !(ended && want.outcome == outcome)) return;
    tlock = want.tlock;
    clock = want.clock;
    lock = want.lock;
    as_found = want.outcome == int'(`CNR_OUT_FOUND) || want.outcome == int'(`CNR_OUT_ABORTED);
    basis = "";
    if (outcome != want.outcome || reason != want.reason) begin
      tlock = -1;
      clock = -1;
      lock = -1;
      as_found = outcome == int'(`CNR_OUT_FOUND);
      if (outcome == int'(`CNR_OUT_FOUND)) begin
        tlock = want.model_tlock;
        clock = want.clock_found;
        lock = want.lock_found;
        basis = ", the model's as found";
      end else if (reason == int'(`CNR_RSN_NO_PEAK)) begin
        tlock = 0;
        clock = 0;
        basis = " without a peak";
      end else if (reason >= int'(`CNR_RSN_CARRIER) && reason <= int'(`CNR_RSN_AMBIGUITY)) begin
        tlock = want.model_tlock;
        clock = want.clock_missed;
        lock = want.lock_missed;
        basis = ", the model's as missed at the last preamble symbol";
      end
    end else if (outcome == int'(`CNR_OUT_ABORTED)) begin
      basis = ", the model's as found, sent in full before the abort";
    end
    window = $sformatf("%s tag %0d", name, want.tag);
    if (tlock >= 0 && int'(desc_tdata[`CNR_DESC_TLOCK]) != tlock)
      fail_noted("timing lock flag", want.index, -1, window, $sformatf("%0d%s", tlock, basis),
                 $sformatf("%0d", desc_tdata[`CNR_DESC_TLOCK]));
    if (clock >= 0 && int'(desc_tdata[`CNR_DESC_CLOCK]) != clock) begin
      terms = lock_terms(want, as_found);
      if (!clock_explained(want, lock, window, clock, terms))
        fail_noted("clock flag", want.index, -1, window, $sformatf("%0d%s (%s)", clock, basis,
                   terms), $sformatf("%0d", desc_tdata[`CNR_DESC_CLOCK]));
    end
  endfunction

  function automatic string burst_name(int index, int carrier);
    return $sformatf("command %0d carrier %0d", index, carrier);
  endfunction

  // the alternative that the descriptor's outcome and the burst's end on the soft stream select,
  // or the first one when none fits, so that the mismatches are given against that one
  function automatic int choose_alternative(desc_expect_t alternatives[$], int carrier,
                                            int outcome, int reason);
    bit sent;
    bit aborted;
    sent = burst_seen[carrier].size() != 0 && burst_seen[carrier][0].index == alternatives[0].index;
    aborted = sent && burst_seen[carrier][0].aborted;
    foreach (alternatives[k]) begin
      if (alternatives[k].outcome != outcome || alternatives[k].reason != reason) continue;
      if (alternatives[k].outcome == int'(`CNR_OUT_FOUND) || alternatives[k].abort == 0) begin
        if (sent && !aborted) return k;
      end else if (alternatives[k].abort == 1) begin
        if (aborted) return k;
      end else return k;
    end
    return 0;
  endfunction

  // expected data, written by the runner from the model export
  initial begin
    string outdir;
    string path;
    string line;
    int fd;
    desc_expect_t d;
    burst_expect_t b;
    int fields;
    int i_milli;
    int q_milli;
    for (int c = 0; c < CarrierSlots; c++) begin
      open[c] = 1'b0;
      stray[c] = 1'b0;
      position[c] = 0;
      erasures[c] = 0;
      worst[c] = 0;
      decided_from[c] = -1;
    end
    idle_now = 1'b0;
    closed_now = 1'b0;
    was_in_reset = 1'b1;
    if (!$value$plusargs("soft_bound=%d", soft_bound)) $fatal(1, "scoreboard: +soft_bound missing");
    if (!$value$plusargs("arrival_tolerance=%d", arrival_tolerance))
      $fatal(1, "scoreboard: +arrival_tolerance missing");
    if (!$value$plusargs("truth_tolerance=%d", truth_tolerance))
      $fatal(1, "scoreboard: +truth_tolerance missing");
    if (!$value$plusargs("frequency_tolerance=%d", frequency_tolerance))
      $fatal(1, "scoreboard: +frequency_tolerance missing");
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    soft_fd   = $fopen({outdir, "/soft.log"}, "w");
    desc_fd   = $fopen({outdir, "/desc.log"}, "w");
    report_fd = $fopen({outdir, "/scoreboard.log"}, "w");

    if (!$value$plusargs("exp_desc=%s", path)) $fatal(1, "scoreboard: +exp_desc missing");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "scoreboard: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          d.index,
          d.carrier,
          d.tag,
          d.outcome,
          d.reason,
          d.count,
          d.arrival,
          d.arrival_truth,
          d.frequency,
          d.truth_valid,
          d.truncated,
          d.overflow,
          d.erasures_min,
          d.erasures_max,
          d.abort,
          d.gap,
          d.slips,
          d.echo,
          d.alternative,
          d.clock,
          d.tlock,
          d.lock,
          d.model_tlock,
          d.clock_found,
          d.clock_missed,
          d.esn0_class,
          d.q_hold,
          d.metric_found,
          d.metric_missed,
          d.last_strobe,
          d.lock_found,
          d.lock_missed,
          d.margin,
          d.margin_low,
          d.margin_high,
          d.noise
      );
      if (fields != 36 || d.carrier < 0 || d.carrier >= CarrierSlots)
        $fatal(1, "scoreboard: unreadable descriptor line %s", line);
      desc_expect[d.carrier].push_back(d);
    end
    $fclose(fd);

    if (!$value$plusargs("exp_soft=%s", path)) $fatal(1, "scoreboard: +exp_soft missing");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "scoreboard: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      int carrier;
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line, "burst %d %d %d", b.index, carrier, b.length
          ) != 3 || carrier < 0 || carrier >= NUM_CARRIERS)
        $fatal(1, "scoreboard: expected a burst header, read %s", line);
      b.first = soft_i.size();
      for (int k = 0; k < b.length; k++) begin
        if ($fgets(line, fd) <= 0 || $sscanf(line, "%d %d", i_milli, q_milli) != 2)
          $fatal(1, "scoreboard: burst %0d is short of symbols", b.index);
        soft_i.push_back(i_milli);
        soft_q.push_back(q_milli);
      end
      burst_expect[carrier].push_back(b);
    end
    $fclose(fd);
  end

  // floor(x + 1/2) saturated to the 8-bit range, as the interface defines the soft value
  function automatic int soft_value(int milli);
    int shifted;
    int value;
    shifted = milli + 500;
    value   = shifted / 1000;
    if (shifted < 0 && value * 1000 != shifted) value -= 1;
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  task automatic take_soft();
    int carrier;
    bit abort;
    bit erasure;
    int got_i;
    int got_q;
    int want_i;
    int want_q;
    int model_i;
    int model_q;
    int error;
    bit last_due;
    burst_seen_t seen;
    carrier = int'(soft_tuser[`CNR_CAR_W-1:0]);
    abort   = soft_tuser[`CNR_SOFT_ABORT];
    erasure = soft_tuser[`CNR_SOFT_ERASURE];
    beats++;
    $fdisplay(soft_fd, "%0d %h %h %0d", carrier, soft_tdata, soft_tuser, soft_tlast);
    if (soft_tuser[`CNR_SOFT_NO_DATA]) return;

    if (!open[carrier] && !stray[carrier]) begin
      if (burst_expect[carrier].size() == 0) begin
        fail("soft beat without a burst", $sformatf("carrier %0d", carrier), "no soft symbols",
             $sformatf("beat %h tuser %h at count %0d", soft_tdata, soft_tuser, sample_count));
        stray[carrier] = !soft_tlast;
        return;
      end
      current[carrier] = burst_expect[carrier].pop_front();
      open[carrier] = 1'b1;
      position[carrier] = 0;
      erasures[carrier] = 0;
      worst[carrier] = 0;
      decided_from[carrier] = -1;
      decisions_compared[carrier] = 0;
      decisions_agreed[carrier] = 0;
    end

    if (stray[carrier]) begin
      stray[carrier] = !soft_tlast;
      return;
    end

    if (abort) begin
      if (soft_tdata != '0)
        fail("abort beat with a value", burst_name(current[carrier].index, carrier),
             "zero soft value", $sformatf("%h", soft_tdata));
      if (!soft_tlast)
        fail("abort beat without tlast", burst_name(current[carrier].index, carrier),
             "tlast with abort", "tlast low");
      seen.index = current[carrier].index;
      seen.beats = position[carrier];
      seen.erasures = erasures[carrier];
      seen.aborted = 1'b1;
      burst_seen[carrier].push_back(seen);
      close_decisions(carrier);
      open[carrier] = 1'b0;
      return;
    end

    if (position[carrier] >= current[carrier].length) begin
      fail("soft beat past the burst length", burst_name(current[carrier].index, carrier),
           $sformatf("%0d symbols", current[carrier].length), $sformatf(
           "beat %0d", position[carrier]));
    end else if (erasure) begin
      erasures[carrier]++;
      if (soft_tdata != '0)
        fail("erasure with a value", burst_name(current[carrier].index, carrier), "zero soft value",
             $sformatf("%h at symbol %0d", soft_tdata, position[carrier]));
    end else if (decided_from[carrier] >= 0) begin
      compare_decision(carrier, position[carrier]);
    end else begin
      got_i   = int'($signed(soft_tdata[`CNR_SOFT_W-1:0]));
      got_q   = int'($signed(soft_tdata[2*`CNR_SOFT_W-1:`CNR_SOFT_W]));
      model_i = soft_i[current[carrier].first+position[carrier]];
      model_q = soft_q[current[carrier].first+position[carrier]];
      want_i  = soft_value(model_i);
      want_q  = soft_value(model_q);
      error   = int'(distance(longint'(got_i), longint'(want_i)));
      if (distance(longint'(got_q), longint'(want_q)) > longint'(error))
        error = int'(distance(longint'(got_q), longint'(want_q)));
      if (error > worst[carrier]) worst[carrier] = error;
      if (error > soft_bound)
        fail_noted("soft symbol outside the bound", current[carrier].index, position[carrier],
                   $sformatf("%s symbol %0d", burst_name(current[carrier].index, carrier),
                             position[carrier]),
                   $sformatf("(%0d, %0d) +- %0d from model (%0.3f, %0.3f)", want_i, want_q,
                             soft_bound, model_i / 1000.0, model_q / 1000.0),
                   $sformatf("(%0d, %0d)", got_i, got_q));
      check_decision(carrier, position[carrier], model_i, model_q);
    end

    last_due = position[carrier] == current[carrier].length - 1;
    if (soft_tlast != last_due)
      fail("tlast position", burst_name(current[carrier].index, carrier), $sformatf(
           "tlast on symbol %0d", current[carrier].length - 1), $sformatf(
           "tlast %0d on symbol %0d", soft_tlast, position[carrier]));
    position[carrier]++;

    if (soft_tlast) begin
      seen.index = current[carrier].index;
      seen.beats = position[carrier];
      seen.erasures = erasures[carrier];
      seen.aborted = 1'b0;
      burst_seen[carrier].push_back(seen);
      close_decisions(carrier);
      open[carrier] = 1'b0;
      $fdisplay(report_fd, "burst %s: %0d symbols, %0d erasures, worst error %0d soft LSB",
                burst_name(seen.index, carrier), seen.beats, seen.erasures, worst[carrier]);
    end
  endtask

  task automatic take_desc();
    int carrier;
    desc_expect_t want;
    desc_expect_t alternatives[$];
    int chosen;
    burst_seen_t seen;
    int outcome;
    int reason;
    int tag;
    int count;
    int frequency;
    int erasure_count;
    bit sent;
    bit cut;
    bit flushed;
    longint arrival;
    string name;
    descriptors++;
    carrier = int'(desc_tdata[`CNR_DESC_CARRIER]);
    outcome = int'(desc_tdata[`CNR_DESC_OUTCOME]);
    reason = int'(desc_tdata[`CNR_DESC_REASON]);
    tag = int'(desc_tdata[`CNR_DESC_TAG]);
    count = int'(desc_tdata[`CNR_DESC_COUNT]);
    erasure_count = int'(desc_tdata[`CNR_DESC_ERASURES]);
    frequency = int'($signed(desc_tdata[`CNR_DESC_FREQ]));
    arrival = longint'(desc_tdata[`CNR_DESC_ARRIVAL]);
    $fdisplay(desc_fd, "%h", desc_tdata);

    if (desc_expect[carrier].size() == 0) begin
      fail("descriptor without a window", $sformatf("carrier %0d tag %0d", carrier, tag),
           "no descriptor", $sformatf(
           "outcome %0d reason %0d at count %0d", outcome, reason, sample_count));
      return;
    end
    alternatives.push_back(desc_expect[carrier].pop_front());
    while (desc_expect[carrier].size() != 0 && desc_expect[carrier][0].alternative != 0)
      alternatives.push_back(desc_expect[carrier].pop_front());
    chosen = choose_alternative(alternatives, carrier, outcome, reason);
    want = alternatives[chosen];
    name = burst_name(want.index, carrier);
    if (alternatives.size() > 1)
      name = $sformatf("%s, alternative %0d of %0d", name, chosen, alternatives.size());
    if (command_shift.exists(want.index)) begin
      want.arrival += 128 * command_shift[want.index];
      want.arrival_truth += 128 * command_shift[want.index];
    end

    if ((desc_tdata & ~FieldMask) != '0)
      fail("descriptor reserved bits", name, "zero", $sformatf("%h", desc_tdata & ~FieldMask));
    if (outcome == int'(`CNR_OUT_MISSED) && reason == int'(`CNR_RSN_NO_PEAK)
        && (arrival != 0 || frequency != 0 || desc_tdata[`CNR_DESC_GAIN] != '0))
      fail("unmeasured fields of a window without a peak", name, "arrival, frequency, gain zero",
           $sformatf("%0d, %0d, %0d", arrival, frequency, desc_tdata[`CNR_DESC_GAIN]));

    if (tag != want.tag)
      fail("descriptor tag", name, $sformatf("tag %0d", want.tag), $sformatf("tag %0d", tag));
    if (outcome != want.outcome || reason != want.reason)
      fail_noted("descriptor outcome", want.index, -1, name, $sformatf(
                 "outcome %0d reason %0d", want.outcome, want.reason), $sformatf(
                 "outcome %0d reason %0d", outcome, reason));
    // a burst cut in its payload reports the beats sent before its abort beat, and one sent in
    // full ahead of an aborted descriptor reports all of them with the status of its end
    sent = burst_seen[carrier].size() != 0 && burst_seen[carrier][0].index == want.index;
    cut = sent && burst_seen[carrier][0].aborted;
    flushed = cut || (sent && want.abort == 0);
    if (want.count >= 0 && count != want.count)
      fail("descriptor symbol count", name, $sformatf("%0d", want.count), $sformatf("%0d", count));
    if (want.gap >= 0 && int'(desc_tdata[`CNR_DESC_GAP]) != want.gap)
      fail("gap flag", name, $sformatf("%0d", want.gap), $sformatf(
           "%0d", desc_tdata[`CNR_DESC_GAP]));
    check_locks(want, name, outcome, reason, sent && !cut && want.abort == 0);
    if (want.noise == 1 && outcome == int'(`CNR_OUT_FOUND) && desc_tdata[`CNR_DESC_TLOCK]
        && desc_tdata[`CNR_DESC_CLOCK])
      fail("both locks on data that decode as noise", name, "tlock and clock not both set",
           "tlock 1 clock 1");
    if (int'(desc_tdata[`CNR_DESC_TRUNC]) != want.truncated)
      fail("truncated flag", name, $sformatf("%0d", want.truncated), $sformatf(
           "%0d", desc_tdata[`CNR_DESC_TRUNC]));
    if (outcome == int'(`CNR_OUT_ABORTED) && !flushed && (desc_tdata[`CNR_DESC_SLIPS] != '0
        || desc_tdata[`CNR_DESC_COUNT] != '0 || desc_tdata[`CNR_DESC_ERASURES] != '0
        || desc_tdata[`CNR_DESC_TRUNC:`CNR_DESC_TLOCK] != '0))
      fail("status fields of an aborted window", name, "zero", $sformatf(
           "flags %b slips %0d count %0d erasures %0d", desc_tdata[`CNR_DESC_TRUNC:`CNR_DESC_TLOCK],
           desc_tdata[`CNR_DESC_SLIPS], count, erasure_count));
    else if (outcome == int'(`CNR_OUT_ABORTED) && cut && (desc_tdata[`CNR_DESC_SLIPS] != '0
             || desc_tdata[`CNR_DESC_FROZEN:`CNR_DESC_TLOCK] != '0))
      fail("status fields of an aborted window", name, "tlock, clock, frozen and slips zero",
           $sformatf("tlock %0d clock %0d frozen %0d slips %0d", desc_tdata[`CNR_DESC_TLOCK],
           desc_tdata[`CNR_DESC_CLOCK], desc_tdata[`CNR_DESC_FROZEN], desc_tdata[`CNR_DESC_SLIPS]));
    else if (outcome == int'(`CNR_OUT_ABORTED) && flushed && !cut && want.slips >= 0
             && int'(desc_tdata[`CNR_DESC_SLIPS]) != want.slips)
      fail_noted("slip count", want.index, -1, name, $sformatf("%0d, the model's as found", want.slips),
                 $sformatf("%0d", desc_tdata[`CNR_DESC_SLIPS]));

    if (want.outcome == int'(`CNR_OUT_FOUND) && outcome == int'(`CNR_OUT_FOUND)) begin
      if (distance(arrival, want.arrival) > longint'(arrival_tolerance))
        fail_noted("arrival against the model", want.index, -1, name, $sformatf(
                   "%0d +- %0d (1/256 symbol)", want.arrival, arrival_tolerance), $sformatf(
                   "%0d", arrival));
      if (want.truth_valid && distance(arrival, want.arrival_truth) > longint'(truth_tolerance))
        fail_truth(want, name, arrival);
      if (want.slips >= 0 && int'(desc_tdata[`CNR_DESC_SLIPS]) != want.slips)
        fail_noted("slip count", want.index, -1, name, $sformatf("%0d", want.slips), $sformatf(
                   "%0d", desc_tdata[`CNR_DESC_SLIPS]));
      if (distance(longint'(frequency), longint'(want.frequency)) > longint'(frequency_tolerance))
        fail_noted("frequency against the model", want.index, -1, name, $sformatf(
                   "%0d +- %0d (2^-16 cycle per sample)", want.frequency, frequency_tolerance),
                   $sformatf("%0d", frequency));

      // a found burst reports after its tlast beat
      if (burst_seen[carrier].size() == 0 || burst_seen[carrier][0].index != want.index) begin
        fail("descriptor ahead of its tlast beat", name, "all soft symbols first",
             open[carrier] ? $sformatf("%0d symbols so far", position[carrier]) : "no soft burst");
      end else begin
        seen = burst_seen[carrier].pop_front();
        if (seen.beats != count)
          fail("descriptor count against soft beats", name, $sformatf("%0d beats", seen.beats),
               $sformatf("count %0d", count));
        // erasures of a truncated burst are not overflows, so only an untruncated burst ties the
        // flag to the erasure beats
        if (seen.erasures != erasure_count || (!desc_tdata[`CNR_DESC_TRUNC]
            && desc_tdata[`CNR_DESC_OVERFLOW] != (seen.erasures != 0)))
          fail("erasure accounting", name, $sformatf("%0d erasures", seen.erasures), $sformatf(
               "erasure count %0d overflow %0d", erasure_count, desc_tdata[`CNR_DESC_OVERFLOW]));
        if (want.overflow >= 0 && int'(desc_tdata[`CNR_DESC_OVERFLOW]) != want.overflow)
          fail("overflow flag", name, $sformatf("%0d", want.overflow), $sformatf(
               "%0d with %0d erasures", desc_tdata[`CNR_DESC_OVERFLOW], erasure_count));
        if (want.erasures_min >= 0
            && (seen.erasures < want.erasures_min || seen.erasures > want.erasures_max))
          fail("erasure count", name, $sformatf(
               "%0d..%0d erasure beats", want.erasures_min, want.erasures_max), $sformatf(
               "%0d", seen.erasures));
      end
    end else if (burst_seen[carrier].size() != 0 && burst_seen[carrier][0].index == want.index) begin
      seen = burst_seen[carrier].pop_front();
      if (!seen.aborted && want.abort != 0)
        fail("soft burst for a window not found", name, "no soft symbols", $sformatf(
             "%0d soft beats", seen.beats));
      else if (seen.aborted && want.abort == 0)
        fail("abort beat", name, "every soft symbol and tlast before the descriptor", $sformatf(
             "abort beat after %0d beats", seen.beats));
      else if (seen.beats != count || seen.erasures != erasure_count)
        fail("descriptor count against the beats before the abort beat", name, $sformatf(
             "%0d beats, %0d erasures", seen.beats, seen.erasures), $sformatf(
             "count %0d, erasures %0d", count, erasure_count));
      if (want.erasures_min >= 0
          && (seen.erasures < want.erasures_min || seen.erasures > want.erasures_max))
        fail("erasure count", name, $sformatf(
             "%0d..%0d erasure beats", want.erasures_min, want.erasures_max), $sformatf(
             "%0d", seen.erasures));
    end else if (want.abort >= 0) begin
      fail("abort beat", name, want.abort == 1 ?
           "soft symbols closed by an abort beat before the descriptor" :
           "every soft symbol and tlast before the descriptor",
           open[carrier] ? $sformatf("burst open at symbol %0d", position[carrier])
           : "no abort beat");
    end

    // a window that ends without a found burst sends no soft symbols after its descriptor, so
    // the burst expected for it is failed now rather than waited for
    if (outcome != int'(`CNR_OUT_FOUND) && burst_expect[carrier].size() != 0
        && burst_expect[carrier][0].index == want.index) begin
      fail("soft burst missing", name, $sformatf("%0d symbols", burst_expect[carrier][0].length),
           $sformatf("none before the descriptor, outcome %0d", outcome));
      void'(burst_expect[carrier].pop_front());
    end
  endtask

  function automatic void note_shift(int index, longint frames);
    command_shift[index] = frames;
  endfunction

  // reset ends every accepted window without a descriptor
  task automatic drop_accepted();
    int dropped;
    string open_bursts;
    dropped = 0;
    open_bursts = "";
    for (int c = 0; c < CarrierSlots; c++) begin
      if (open[c])
        open_bursts = {open_bursts, $sformatf(", %s open at symbol %0d", burst_name(
                       current[c].index, c), position[c])};
      while (desc_expect[c].size() != 0 && desc_expect[c][0].index < accepted) begin
        void'(desc_expect[c].pop_front());
        dropped++;
      end
      while (burst_expect[c].size() != 0 && burst_expect[c][0].index < accepted)
      void'(burst_expect[c].pop_front());
      burst_seen[c].delete();
      open[c]  = 1'b0;
      stray[c] = 1'b0;
    end
    $fdisplay(report_fd, "reset at count %0d: %0d windows dropped%s", sample_count, dropped,
              open_bursts);
  endtask

  task automatic report_leftovers();
    for (int c = 0; c < CarrierSlots; c++) begin
      for (int k = 0; k < desc_expect[c].size(); k++) begin
        if (desc_expect[c][k].alternative != 0) continue;
        fail("descriptor missing", burst_name(desc_expect[c][k].index, c), $sformatf(
             "outcome %0d reason %0d tag %0d",
             desc_expect[c][k].outcome,
             desc_expect[c][k].reason,
             desc_expect[c][k].tag
             ), "none");
      end
      if (open[c])
        fail("soft burst incomplete", burst_name(current[c].index, c), $sformatf(
             "%0d symbols", current[c].length), $sformatf("%0d symbols", position[c]));
      for (int k = 0; k < burst_expect[c].size(); k++)
      fail("soft burst missing", burst_name(burst_expect[c][k].index, c), $sformatf(
           "%0d symbols", burst_expect[c][k].length), "none");
    end
    foreach (tally[what]) $fdisplay(report_fd, "%0d x %s", tally[what], what);
    $fdisplay(report_fd, "%0d model mismatches in bursts with a differing decision, %0d that %s",
              explained, unexplained, "no differing decision explains");
    $fdisplay(report_fd, "%0d differing decisions explained by the model's margin",
              explained_differences);
    $fdisplay(report_fd, "%0d differing clock flags explained by the class margin",
              explained_clocks);
    $fdisplay(report_fd, "%0d descriptors, %0d soft beats, %0d failures", descriptors, beats,
              failure_count);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!was_in_reset) drop_accepted();
      was_in_reset <= 1'b1;
    end else begin
      was_in_reset <= 1'b0;
      if (shift_valid) note_shift(shift_index, shift_frames);
      if (soft_tvalid && soft_tready) take_soft();
      if (desc_tvalid && desc_tready) take_desc();
    end
    if (closing && !closed_now) begin
      report_leftovers();
      closed_now <= 1'b1;
    end
    idle_now <= nothing_owed();
  end

  function automatic bit nothing_owed();
    for (int c = 0; c < CarrierSlots; c++)
    if (desc_expect[c].size() != 0 || burst_expect[c].size() != 0 || open[c]) return 1'b0;
    return 1'b1;
  endfunction

endmodule
