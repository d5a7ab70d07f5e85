`timescale 1ns / 1ps
`include "cnr_defs.vh"

module tb_timing;

  localparam int NC = 16;
  localparam int MAXPRE = 128;
  localparam int SW = `CNR_SAMPLE_W;
  localparam int TIMEOUT = 48;
  localparam int FARROW_LATENCY = 5;
  localparam int DIFF_LATENCY = 10;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  string vectors;
  int debug_carrier = -1;
  bit trace_arrival = 1'b0;
  string case_name;
  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s", case_name, what);
  endtask

  // interpolator and differentiator against the NumPy model
  logic [8*SW-1:0] f_window;
  logic [14:0] f_mu0, f_mu1;
  logic signed [SW-1:0] f_i0, f_q0, f_i1, f_q1;
  logic [16*SW-1:0] d_window;
  logic [14:0] d_mu;
  logic signed [20:0] d_i, d_q;

  cnr_farrow #(
      .MU_W(15)
  ) u_farrow (
      .clk      (clk),
      .in_window(f_window),
      .in_mu0   (f_mu0),
      .in_mu1   (f_mu1),
      .out_i0   (f_i0),
      .out_q0   (f_q0),
      .out_i1   (f_i1),
      .out_q1   (f_q1)
  );

  cnr_timing_diff #(
      .MU_W (15),
      .OUT_W(21)
  ) u_diff (
      .clk      (clk),
      .in_window(d_window),
      .in_mu    (d_mu),
      .out_i    (d_i),
      .out_q    (d_q)
  );

  task automatic run_interp();
    int fd, n, count, bad;
    logic [15:0] w[12];
    logic [31:0] dw[19];
    logic [63:0] expect_f[$];
    logic [41:0] expect_d[$];
    count = 0;
    bad = 0;
    fd = $fopen({vectors, "/farrow.hex"}, "r");
    if (fd == 0) begin
      fail("farrow.hex missing");
      return;
    end
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          w[0],
          w[1],
          w[2],
          w[3],
          w[4],
          w[5],
          w[6],
          w[7],
          w[8],
          w[9],
          dw[0],
          dw[1],
          dw[2],
          dw[3]
      );
      if (n != 14) break;
      @(negedge clk);
      f_window = {w[7], w[6], w[5], w[4], w[3], w[2], w[1], w[0]};
      f_mu0 = w[8][14:0];
      f_mu1 = w[9][14:0];
      expect_f.push_back({dw[0][15:0], dw[1][15:0], dw[2][15:0], dw[3][15:0]});
      @(posedge clk);
      #0.1;
      if (expect_f.size() >= FARROW_LATENCY) begin
        logic [63:0] e;
        e = expect_f.pop_front();
        count++;
        if ({f_i0, f_q0, f_i1, f_q1} !== e) begin
          bad++;
          if (bad < 5)
            $display("farrow mismatch: got %h %h %h %h want %h", f_i0, f_q0, f_i1, f_q1, e);
        end
      end
    end
    $fclose(fd);
    checks++;
    if (bad != 0 || count < 1000)
      fail($sformatf("cubic interpolator: %0d of %0d wrong", bad, count));
    else $display("PASS interpolator (%0d random cases, bit-exact)", count);

    count = 0;
    bad = 0;
    fd = $fopen({vectors, "/diff.hex"}, "r");
    if (fd == 0) begin
      fail("diff.hex missing");
      return;
    end
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          dw[0],
          dw[1],
          dw[2],
          dw[3],
          dw[4],
          dw[5],
          dw[6],
          dw[7],
          dw[8],
          dw[9],
          dw[10],
          dw[11],
          dw[12],
          dw[13],
          dw[14],
          dw[15],
          dw[16],
          dw[17],
          dw[18]
      );
      if (n != 19) break;
      @(negedge clk);
      for (int j = 0; j < 16; j++) d_window[j*SW+:SW] = dw[j][15:0];
      d_mu = dw[16][14:0];
      expect_d.push_back({dw[17][20:0], dw[18][20:0]});
      @(posedge clk);
      #0.1;
      if (expect_d.size() >= DIFF_LATENCY) begin
        logic [41:0] e;
        e = expect_d.pop_front();
        count++;
        if ({d_i, d_q} !== e) begin
          bad++;
          if (bad < 5) $display("differentiator mismatch: got %h %h want %h", d_i, d_q, e);
        end
      end
    end
    $fclose(fd);
    checks++;
    if (bad != 0 || count < 1000) fail($sformatf("differentiator: %0d of %0d wrong", bad, count));
    else $display("PASS differentiator (%0d random cases, bit-exact)", count);
  endtask

  // unit under test, gains in the register formats (Q0.16 and Q0.24 per interpolant per unit^2)
  logic [15:0] kp_acq = 16'd1311;
  logic [15:0] ki_acq = 16'd1600;
  logic [15:0] kp_trk = 16'd328;
  logic [15:0] ki_trk = 16'd210;
  logic pre_wr_en = 1'b0;
  logic [`CNR_CAR_W-1:0] pre_wr_carrier = '0;
  logic [2:0] pre_wr_word = '0;
  logic [31:0] pre_wr_data = '0;
  logic [`CNR_PILOT_PAT_W*NC-1:0] cfg_pilot_pat;
  logic rp_valid = 1'b0;
  logic [`CNR_CAR_W-1:0] rp_carrier = '0;
  logic rp_sample_valid = 1'b0;
  logic rp_gap = 1'b0;
  logic [`CNR_FRAME_LO_W-1:0] rp_frame_lo = '0;
  logic [SW-1:0] rp_i = '0, rp_q = '0;
  logic rp_launch = 1'b0, rp_abort = 1'b0;
  logic [`CNR_QIDX_W-1:0] rp_qidx = '0;
  logic [`CNR_MOD_W-1:0] rp_mod = '0;
  logic [`CNR_SEG_W-1:0] rp_segments = '0;
  logic [`CNR_PAY_W-1:0] rp_payload = '0;
  logic [`CNR_PLEN_W-1:0] rp_pilot_len = '0;
  logic [`CNR_PSPACE_W-1:0] rp_pilot_space = '0;
  logic [`CNR_FRAC_W-1:0] rp_frac = '0;
  logic [`CNR_PHASE_W-1:0] rp_freq = '0;

  logic tm_valid;
  logic [`CNR_CAR_W-1:0] tm_carrier;
  logic [1:0] tm_count;
  logic signed [SW-1:0] tm_i0, tm_q0, tm_i1, tm_q1;
  logic tm_sym, tm_sym_sel;
  logic [`CNR_KIND_W-1:0] tm_kind;
  logic tm_known, tm_pre_end, tm_last;
  logic [`CNR_BST_W-1:0] tm_state;
  logic tm_launch, tm_abort;
  logic [ `CNR_QIDX_W-1:0] tm_qidx;
  logic [  `CNR_MOD_W-1:0] tm_mod;
  logic [  `CNR_PAY_W-1:0] tm_payload;
  logic [`CNR_PHASE_W-1:0] tm_freq;
  logic tm_gap, tm_end;
  logic [`CNR_QIDX_W-1:0] tm_end_qidx;
  logic [`CNR_OUT_W-1:0] tm_outcome;
  logic [`CNR_RSN_W-1:0] tm_reason;
  logic tm_tlock;
  logic [`CNR_FRAME_LO_W-1:0] tm_arrival_lo;
  logic [`CNR_ARRIVAL_FRAC_W-1:0] tm_arrival_frac;

  cnr_timing #(
      .NUM_CARRIERS(NC),
      .MAX_PREAMBLE(MAXPRE)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pre_wr_en      (pre_wr_en),
      .pre_wr_carrier (pre_wr_carrier),
      .pre_wr_word    (pre_wr_word),
      .pre_wr_data    (pre_wr_data),
      .cfg_pilot_pat  (cfg_pilot_pat),
      .cfg_tm_kp_acq  (kp_acq),
      .cfg_tm_ki_acq  (ki_acq),
      .cfg_tm_kp_trk  (kp_trk),
      .cfg_tm_ki_trk  (ki_trk),
      .cfg_tm_lock_thr(16'd32768),
      .cfg_tm_timeout (12'(TIMEOUT)),
      .rp_valid       (rp_valid),
      .rp_carrier     (rp_carrier),
      .rp_sample_valid(rp_sample_valid),
      .rp_gap         (rp_gap),
      .rp_frame_lo    (rp_frame_lo),
      .rp_i           (rp_i),
      .rp_q           (rp_q),
      .rp_launch      (rp_launch),
      .rp_abort       (rp_abort),
      .rp_qidx        (rp_qidx),
      .rp_mod         (rp_mod),
      .rp_segments    (rp_segments),
      .rp_payload     (rp_payload),
      .rp_pilot_len   (rp_pilot_len),
      .rp_pilot_space (rp_pilot_space),
      .rp_frac        (rp_frac),
      .rp_freq        (rp_freq),
      .tm_valid       (tm_valid),
      .tm_carrier     (tm_carrier),
      .tm_count       (tm_count),
      .tm_i0          (tm_i0),
      .tm_q0          (tm_q0),
      .tm_i1          (tm_i1),
      .tm_q1          (tm_q1),
      .tm_sym         (tm_sym),
      .tm_sym_sel     (tm_sym_sel),
      .tm_kind        (tm_kind),
      .tm_known       (tm_known),
      .tm_pre_end     (tm_pre_end),
      .tm_last        (tm_last),
      .tm_state       (tm_state),
      .tm_launch      (tm_launch),
      .tm_abort       (tm_abort),
      .tm_qidx        (tm_qidx),
      .tm_mod         (tm_mod),
      .tm_payload     (tm_payload),
      .tm_freq        (tm_freq),
      .tm_gap         (tm_gap),
      .tm_end         (tm_end),
      .tm_end_qidx    (tm_end_qidx),
      .tm_outcome     (tm_outcome),
      .tm_reason      (tm_reason),
      .tm_tlock       (tm_tlock),
      .tm_arrival_lo  (tm_arrival_lo),
      .tm_arrival_frac(tm_arrival_frac)
  );

  // pilot pattern of carrier c, also used by the stimulus
  function automatic logic [3:0] pattern_of(logic [3:0] c);
    return 4'(c * 4'd5 + 4'd3);
  endfunction

  // expected bursts
  typedef struct {
    int  carrier, qidx, length, payload, plen, spacing, pattern, modulation, step, kind, launch;
    real truth;
  } burst_t;
  burst_t bursts[$];
  logic [MAXPRE-1:0] preamble[NC];

  // per-carrier observation
  typedef struct {
    bit active;
    int index;
    int symbols;
    int data;
    int interp;
    int mids_since_sym;
    int lead_mids;
    bit seen_sym;
    bit pre_end_seen;
    bit locked;
    int samples_since_sym;
    int span_hist[4];
    int irregular_visits;
    real c_re, c_im;
    real evm_sum;
    int evm_count;
    bit aborted;
  } track_t;
  track_t track[NC];
  int burst_next[NC];
  int sample_index[NC];
  int frame_to_sample[NC][int];
  int found_count = 0, missed_count = 0, checked_arrival = 0;
  real arrival_sq = 0.0, arrival_sum = 0.0, arrival_max = 0.0;
  int span1 = 0, span3 = 0, irregular = 0;
  real evm_worst = 0.0;

  // kind of burst symbol s: 0 preamble, 1 pilot, 2 data, with the pilot index in position
  function automatic int kind_of(burst_t b, int s, output logic [1:0] pilot);
    int rest, position;
    pilot = 2'd0;
    if (s < b.length) return 0;
    rest = s - b.length;
    if (b.plen == 0) return 2;
    position = rest % (b.spacing + b.plen);
    if (position < b.spacing) return 2;
    pilot = 2'(position - b.spacing);
    return 1;
  endfunction

  function automatic int total_symbols(burst_t b);
    if (b.plen == 0) return b.length + b.payload;
    return b.length + b.payload + ((b.payload - 1) / b.spacing) * b.plen;
  endfunction

  task automatic load_case();
    int fd, n;
    logic [3:0] c;
    logic [1:0] w;
    logic [31:0] value;
    burst_t b;
    fd = $fopen({vectors, "/preamble.hex"}, "r");
    if (fd == 0) begin
      fail("preamble.hex missing");
      return;
    end
    while ($fscanf(fd, "%h %h %h\n", c, w, value) == 3) preamble[c][32*w+:32] = value;
    $fclose(fd);
    fd = $fopen({vectors, "/", case_name, ".bursts"}, "r");
    if (fd == 0) begin
      fail("bursts file missing");
      return;
    end
    while (1) begin
      longint truth;
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d\n",
          b.carrier,
          b.qidx,
          b.length,
          b.payload,
          b.plen,
          b.spacing,
          b.pattern,
          b.modulation,
          truth,
          b.step,
          b.kind,
          b.launch
      );
      if (n != 12) break;
      b.truth = real'(truth) / 65536.0;
      bursts.push_back(b);
    end
    $fclose(fd);
    for (int k = 0; k < NC; k++) begin
      burst_next[k]   = -1;
      track[k].active = 0;
      sample_index[k] = 0;
    end
  endtask

  function automatic int find_burst(int c, int qidx);
    for (int k = 0; k < bursts.size(); k++) begin
      if (bursts[k].carrier == c && bursts[k].qidx == qidx && k > burst_next[c]) return k;
    end
    return -1;
  endfunction

  // input fields expected back in order on the timing record
  logic [`CNR_PHASE_W-1:0] freq_expect[$];
  logic gap_expect[$];
  logic sample_expect[$];

  task automatic nearest_error(input int modulation, input real re, input real im,
                               output real err2);
    real best = 1.0e9;
    int  points = (modulation == 0) ? 2 : (modulation == 1) ? 4 : 8;
    for (int p = 0; p < points; p++) begin
      real angle = (modulation == 1) ? 3.14159265358979 / 4.0 + p * 3.14159265358979 / 2.0 :
          p * 2.0 * 3.14159265358979 / points;
      real dr = re - $cos(angle);
      real di = im - $sin(angle);
      if (dr * dr + di * di < best) best = dr * dr + di * di;
    end
    err2 = best;
  endtask

  task automatic on_symbol(int c, real yi, real yq);
    burst_t b;
    int s, kind;
    logic [1:0] position;
    bit want_known;
    b = bursts[track[c].index];
    s = track[c].symbols;
    kind = kind_of(b, s, position);
    if (!track[c].seen_sym) begin
      if (track[c].lead_mids != 7)
        fail($sformatf("carrier %0d: %0d interpolants before symbol 0", c, track[c].lead_mids));
    end else begin
      if (track[c].mids_since_sym != 1)
        fail($sformatf(
             "carrier %0d symbol %0d: %0d mid strobes since the last symbol",
             c,
             s,
             track[c].mids_since_sym
             ));
      if (track[c].samples_since_sym >= 1 && track[c].samples_since_sym <= 3)
        track[c].span_hist[track[c].samples_since_sym]++;
      else
        fail($sformatf(
             "carrier %0d symbol %0d: %0d samples since the last symbol",
             c,
             s,
             track[c].samples_since_sym
             ));
    end
    // the timing lock latches, so no symbol of a burst returns to the timing state
    if (tm_state == `CNR_BST_TRAINING) track[c].locked = 1;
    else if (track[c].locked)
      fail($sformatf("carrier %0d symbol %0d: state %0d after the timing lock", c, s, tm_state));
    track[c].seen_sym = 1;
    track[c].mids_since_sym = 0;
    track[c].samples_since_sym = 0;
    if (s >= total_symbols(b)) begin
      fail($sformatf("carrier %0d qidx %0d: symbol %0d beyond the burst", c, b.qidx, s));
      return;
    end
    if (tm_kind != kind[1:0])
      fail($sformatf("carrier %0d symbol %0d: kind %0d want %0d", c, s, tm_kind, kind));
    want_known = (kind == 0) ? preamble[c][s] : (kind == 1) ? pattern_of(4'(c)) [position] : 1'b0;
    if (kind != 2 && tm_known != want_known)
      fail($sformatf("carrier %0d symbol %0d: known bit wrong", c, s));
    if (tm_pre_end != (s == b.length - 1))
      fail($sformatf("carrier %0d symbol %0d: pre_end %0d", c, s, tm_pre_end));
    if (tm_last != (s == total_symbols(b) - 1))
      fail($sformatf("carrier %0d symbol %0d: last %0d", c, s, tm_last));
    if (kind == 0) begin
      real a = preamble[c][s] ? -1.0 : 1.0;
      track[c].c_re += a * yi;
      track[c].c_im += a * yq;
    end else if (kind == 2 && (b.kind == 0 || b.kind == 5)) begin
      real mag2 = track[c].c_re * track[c].c_re + track[c].c_im * track[c].c_im;
      real scale = b.length / mag2;
      real zr = (yi * track[c].c_re + yq * track[c].c_im) * scale;
      real zi = (yq * track[c].c_re - yi * track[c].c_im) * scale;
      real e2;
      nearest_error(b.modulation, zr, zi, e2);
      track[c].evm_sum += e2;
      track[c].evm_count++;
    end
    if (kind == 2) track[c].data++;
    track[c].symbols++;
  endtask

  task automatic finish_burst(int c);
    burst_t b;
    int idx;
    real err, evm, bound;
    b = bursts[track[c].index];
    if (b.kind == 4) begin
      if (tm_outcome != `CNR_OUT_MISSED || tm_reason != `CNR_RSN_TIMING)
        fail($sformatf("carrier %0d: no-signal burst ended %0d/%0d", c, tm_outcome, tm_reason));
      if (track[c].symbols != TIMEOUT)
        fail($sformatf("carrier %0d: timeout after %0d symbols", c, track[c].symbols));
      if (tm_tlock) fail($sformatf("carrier %0d: timing lock on a burst missed for timing", c));
      missed_count++;
    end else if (b.kind == 2) begin
      bit in_payload = track[c].symbols >= b.length;
      if (in_payload && (tm_outcome != `CNR_OUT_FOUND || tm_reason != `CNR_RSN_NONE))
        fail("cut burst in its payload not found");
      if (!in_payload && (tm_outcome != `CNR_OUT_MISSED || tm_reason != `CNR_RSN_OVERLAP))
        fail("cut burst in its preamble not missed");
      if (!tm_launch) fail("cut burst did not end on the launch record");
      if (track[c].data >= b.payload) fail("cut burst delivered its whole payload");
      if (in_payload) found_count++;
      else missed_count++;
    end else begin
      if (tm_outcome != `CNR_OUT_FOUND)
        fail($sformatf(
             "carrier %0d qidx %0d: outcome %0d reason %0d after %0d symbols",
             c,
             b.qidx,
             tm_outcome,
             tm_reason,
             track[c].symbols
             ));
      if (track[c].symbols != total_symbols(b))
        fail($sformatf(
             "carrier %0d qidx %0d: %0d symbols, want %0d",
             c,
             b.qidx,
             track[c].symbols,
             total_symbols(
                 b
             )
             ));
      if (track[c].data != b.payload)
        fail($sformatf("carrier %0d: %0d data symbols", c, track[c].data));
      if (!tm_last) fail($sformatf("carrier %0d qidx %0d: end without last", c, b.qidx));
      if (!tm_tlock) fail($sformatf("carrier %0d qidx %0d: timing never locked", c, b.qidx));
      if (tm_state != `CNR_BST_TRAINING)
        fail($sformatf("carrier %0d qidx %0d: end record in state %0d", c, b.qidx, tm_state));
      if (!frame_to_sample[c].exists(int'(tm_arrival_lo))) begin
        fail($sformatf(
             "carrier %0d qidx %0d: arrival frame %0d not a sample of the carrier",
             c,
             b.qidx,
             tm_arrival_lo
             ));
      end else begin
        idx = frame_to_sample[c][int'(tm_arrival_lo)];
        err = (real'(idx) + real'(tm_arrival_frac) / 128.0 - b.truth) / 2.0;
        arrival_sq += err * err;
        arrival_sum += err;
        if ((err < 0 ? -err : err) > arrival_max) arrival_max = (err < 0 ? -err : err);
        checked_arrival++;
        if (trace_arrival)
          $display(
              "arr c%0d q%0d L%0d N%0d step%0d err %f", c, b.qidx, b.length, b.payload, b.step, err
          );
        // at high SNR the error is the self-noise of the unknown payload symbols next to the preamble
        // (about 0.4/L symbol RMS) and the extrapolation of the clock estimate to symbol 0; the bound
        // is four times both, with a 50 ppm error in the estimate
        bound = 4.0 * $sqrt((0.4 / b.length) ** 2 + (50.0e-6 * (b.length - 1)) ** 2);
        if ((b.kind == 0 || b.kind == 5) && (err > bound || err < -bound))
          fail($sformatf(
               "carrier %0d qidx %0d L %0d: arrival error %f symbol", c, b.qidx, b.length, err));
      end
      if (track[c].evm_count > 0) begin
        evm = track[c].evm_sum / track[c].evm_count;
        if (evm > evm_worst) evm_worst = evm;
        if (evm > 0.01)
          fail($sformatf("carrier %0d qidx %0d: symbol error power %f", c, b.qidx, evm));
      end
      span1 += track[c].span_hist[1];
      span3 += track[c].span_hist[3];
      irregular += track[c].irregular_visits;
      found_count++;
    end
    track[c].active = 0;
  endtask

  // bench bookkeeping is updated in order inside one clocked process
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit out_sample_valid;
    out_sample_valid = 1'b0;
    if (rst_n && rp_valid) begin
      freq_expect.push_back(rp_freq);
      gap_expect.push_back(rp_gap);
      sample_expect.push_back(rp_sample_valid);
    end
    if (rst_n && tm_valid) begin
      if (freq_expect.size() == 0) begin
        fail("timing record without a replay record");
      end else begin
        out_sample_valid = sample_expect.pop_front();
        if (tm_freq !== freq_expect.pop_front() || tm_gap !== gap_expect.pop_front())
          fail("frequency or gap not passed through in order");
      end
    end
    if (rst_n && tm_valid) begin
      int c;
      c = int'(tm_carrier);
      if (track[c].active) begin
        real yi[2], yq[2];
        yi[0] = real'(tm_i0) / 4096.0;
        yq[0] = real'(tm_q0) / 4096.0;
        yi[1] = real'(tm_i1) / 4096.0;
        yq[1] = real'(tm_q1) / 4096.0;
        if (out_sample_valid) track[c].samples_since_sym++;
        if (out_sample_valid && track[c].seen_sym && (tm_count == 2'd0 || tm_count == 2'd2))
          track[c].irregular_visits++;
        if (debug_carrier == c && track[c].symbols < 40)
          $display(
              "dbg c%0d sym#%0d count %0d sym %0d sel %0d y0 %f %f y1 %f %f state %0d",
              c,
              track[c].symbols,
              tm_count,
              tm_sym,
              tm_sym_sel,
              yi[0],
              yq[0],
              yi[1],
              yq[1],
              tm_state
          );
        for (int n = 0; n < int'(tm_count); n++) begin
          track[c].interp++;
          if (tm_sym && int'(tm_sym_sel) == n) begin
            on_symbol(c, yi[n], yq[n]);
          end else if (track[c].seen_sym) begin
            track[c].mids_since_sym++;
          end else begin
            track[c].lead_mids++;
          end
        end
      end
      if (tm_end) begin
        if (!track[c].active) fail($sformatf("carrier %0d: end without a burst", c));
        else if (bursts[track[c].index].qidx != int'(tm_end_qidx))
          fail($sformatf("carrier %0d: end of qidx %0d", c, tm_end_qidx));
        else finish_burst(c);
      end
      if (tm_abort && track[c].active) begin
        if (bursts[track[c].index].kind != 3) fail($sformatf("carrier %0d: unexpected abort", c));
        track[c].active  = 0;
        track[c].aborted = 1;
      end
      if (tm_launch) begin
        int k;
        if (track[c].active)
          fail($sformatf(
               "carrier %0d: launch while qidx %0d still open", c, bursts[track[c].index].qidx));
        k = find_burst(c, int'(tm_qidx));
        if (k < 0) begin
          fail($sformatf("carrier %0d: launch of unknown qidx %0d", c, tm_qidx));
        end else begin
          if (!tm_end && tm_state != `CNR_BST_TIMING) fail("launch record not in timing state");
          if (int'(tm_mod) != bursts[k].modulation || int'(tm_payload) != bursts[k].payload)
            fail($sformatf("carrier %0d: launch parameters not passed on", c));
          burst_next[c] = k;
          track[c] = '{default: 0};
          track[c].active = 1;
          track[c].index = k;
        end
      end
    end
  end

  // interpolant spacing: interpolant j lies 1 + v samples after interpolant j - 1, where v is the loop
  // step after the update of the last symbol strobe at or before interpolant j - 2 (0 after a launch)
  localparam int NCO_F = 28;
  longint nco_base[NC];
  longint nco_last_pos[NC];
  int nco_count[NC];
  int nco_symbol[NC];
  int update_at[NC];
  longint update_step[NC];
  longint prior_step[NC];
  int spacing_checked;
  int symbol_then_mid;

  task automatic check_spacing(int c, longint position, bit is_symbol);
    longint want;
    int j;
    j = nco_count[c];
    if (j >= 1) begin
      want = (update_at[c] >= 0 && update_at[c] <= j - 2) ? update_step[c] : prior_step[c];
      spacing_checked++;
      if (position - nco_last_pos[c] != (longint'(1) << NCO_F) + want)
        fail($sformatf(
             "carrier %0d interpolant %0d: spacing %0d, want %0d (step of the symbol at interpolant %0d)",
             c,
             j,
             position - nco_last_pos[c],
             (longint'(1) << NCO_F) + want,
             update_at[c]
             ));
    end
    // an update two or more interpolants back is in force for every later interpolant
    if (update_at[c] >= 0 && update_at[c] <= j - 1) begin
      prior_step[c] = update_step[c];
      update_at[c]  = -1;
    end
    if (is_symbol) nco_symbol[c] = j;
    nco_last_pos[c] = position;
    nco_count[c]++;
  endtask

  task automatic note_update(logic [$clog2(NC)-1:0] c, bit launch, bit update, longint step);
    if (launch) begin
      nco_count[c]  = 0;
      nco_symbol[c] = -1;
      update_at[c]  = -1;
      prior_step[c] = 0;
    end else if (update && nco_symbol[c] >= 0) begin
      if (update_at[c] >= 0) prior_step[c] = update_step[c];
      update_at[c]   = nco_symbol[c];
      update_step[c] = step;
    end
    nco_symbol[c] = -1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      spacing_checked = 0;
      symbol_then_mid = 0;
      for (int c = 0; c < NC; c++) begin
        nco_base[c]   = 0;
        nco_count[c]  = 0;
        nco_symbol[c] = -1;
        update_at[c]  = -1;
        prior_step[c] = 0;
      end
    end else begin
      if (dut.u_loop.wr_en)
        note_update(dut.u_loop.wr_carrier, dut.u_loop.launch13, dut.u_loop.gardner13,
                    longint'(dut.u_loop.step_next));
      if (dut.u_nco.out_valid) begin
        int c;
        c = int'(dut.u_nco.out_carrier);
        if (dut.u_nco.out_count != 2'd0) begin
          check_spacing(c, nco_base[c] + longint'(dut.u_nco.out_pos0), dut.u_nco.out_first_sym);
          if (dut.u_nco.out_count == 2'd2) begin
            check_spacing(c, nco_base[c] + longint'(dut.u_nco.out_pos1), !dut.u_nco.out_first_sym);
            if (dut.u_nco.out_first_sym) symbol_then_mid++;
          end
        end
        if (dut.u_nco.out_sample_valid) nco_base[c] += longint'(1) << NCO_F;
      end
    end
  end

  // control fields of the cycles between records
  int idle_checked;

  always @(posedge clk) begin
    if (rst_n && !tm_valid) begin
      idle_checked++;
      if (tm_count != 2'd0 || tm_sym || tm_sym_sel || tm_kind != 2'd0 || tm_known || tm_pre_end || tm_last ||
          tm_state != 3'd0 || tm_launch || tm_abort || tm_gap || tm_end || tm_outcome != 2'd0 ||
          tm_reason != 4'd0 || tm_tlock)
        fail("control fields not zero between records");
    end
  end

  /* verilator lint_on BLKSEQ */

  task automatic run_stream();
    int fd, n, clock;
    logic present, gap, launch, abort;
    logic [15:0] frame, i_word, q_word, freq;
    logic [ 4:0] qidx;
    logic [ 1:0] modulation;
    logic [ 5:0] segments;
    logic [12:0] payload;
    logic [ 2:0] plen;
    logic [ 8:0] pspace;
    logic [ 7:0] frac;
    fd = $fopen({vectors, "/", case_name, ".stream"}, "r");
    if (fd == 0) begin
      fail("stream file missing");
      return;
    end
    clock = 0;
    while (1) begin
      n = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          present,
          gap,
          frame,
          i_word,
          q_word,
          launch,
          abort,
          qidx,
          modulation,
          segments,
          payload,
          plen,
          pspace,
          frac,
          freq
      );
      if (n != 15) break;
      @(negedge clk);
      rp_valid = 1'b1;
      rp_carrier = `CNR_CAR_W'(clock % NC);
      rp_sample_valid = present;
      rp_gap = gap;
      rp_frame_lo = frame;
      rp_i = i_word;
      rp_q = q_word;
      rp_launch = launch;
      rp_abort = abort;
      rp_qidx = qidx;
      rp_mod = modulation;
      rp_segments = segments;
      rp_payload = payload;
      rp_pilot_len = plen;
      rp_pilot_space = pspace;
      rp_frac = frac;
      rp_freq = freq;
      if (present) begin
        frame_to_sample[clock%NC][int'(frame)] = sample_index[clock%NC];
        sample_index[clock%NC]++;
      end
      clock++;
    end
    $fclose(fd);
    @(negedge clk);
    rp_valid  = 1'b0;
    rp_launch = 1'b0;
    rp_abort  = 1'b0;
    repeat (100) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/unit/timing/vectors";
    if (!$value$plusargs("case=%s", case_name)) case_name = "clean";
    if (!$value$plusargs("debug=%d", debug_carrier)) debug_carrier = -1;
    trace_arrival = $test$plusargs("trace_arrival");
    void'($value$plusargs("kp_acq=%d", kp_acq));
    void'($value$plusargs("ki_acq=%d", ki_acq));
    void'($value$plusargs("kp_trk=%d", kp_trk));
    void'($value$plusargs("ki_trk=%d", ki_trk));
    for (int c = 0; c < NC; c++) cfg_pilot_pat[4*c+:4] = pattern_of(4'(c));
    load_case();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < MAXPRE / 32; w++) begin
        @(negedge clk);
        pre_wr_en = 1'b1;
        pre_wr_carrier = `CNR_CAR_W'(c);
        pre_wr_word = 3'(w);
        pre_wr_data = preamble[c][32*w+:32];
      end
    end

    // table writes that must have no effect: words at or past MAX_PREAMBLE/32, carriers at or past
    // NUM_CARRIERS, and data offered with the enable low, which stays on the port for the whole run
    for (int c = 0; c < NC; c++) begin
      for (int w = MAXPRE / 32; w < 8; w++) begin
        @(negedge clk);
        pre_wr_carrier = `CNR_CAR_W'(c);
        pre_wr_word = 3'(w);
        pre_wr_data = ~preamble[c][32*(w%(MAXPRE/32))+:32];
      end
      for (int w = 0; w < MAXPRE / 32; w++) begin
        @(negedge clk);
        pre_wr_carrier = `CNR_CAR_W'(NC + c);
        pre_wr_word = 3'(w);
        pre_wr_data = ~preamble[c][32*w+:32];
      end
    end
    @(negedge clk);
    pre_wr_en = 1'b0;
    for (int c = 0; c < NC; c++) begin
      for (int w = 0; w < MAXPRE / 32; w++) begin
        @(negedge clk);
        pre_wr_carrier = `CNR_CAR_W'(c);
        pre_wr_word = 3'(w);
        pre_wr_data = ~preamble[c][32*w+:32];
      end
    end
    if (case_name == "clean") run_interp();
    run_stream();

    // every launched burst must have ended, and every expected burst must have launched
    for (int c = 0; c < NC; c++) begin
      if (track[c].active)
        fail($sformatf("carrier %0d: qidx %0d never ended", c, bursts[track[c].index].qidx));
    end
    foreach (bursts[k]) begin
      if (k > burst_next[bursts[k].carrier])
        fail($sformatf("carrier %0d qidx %0d never launched", bursts[k].carrier, bursts[k].qidx));
    end
    if (idle_checked == 0) fail("no cycle between records checked");
    if (spacing_checked == 0) fail("no interpolant spacing checked");
    if (case_name == "drift" && symbol_then_mid == 0)
      fail("no symbol strobe with its midpoint in one sample");
    if (case_name == "drift" && (span1 == 0 || span3 == 0))
      fail($sformatf("no symbol spanning 1 and 3 samples (%0d, %0d)", span1, span3));
    if (checked_arrival > 0) begin
      real rms;
      rms = $sqrt(arrival_sq / checked_arrival);
      $display(
          "%s: %0d found, %0d missed, arrival RMS %.5f symbol, mean %.5f, max %.5f over %0d bursts",
          case_name, found_count, missed_count, rms, arrival_sum / checked_arrival, arrival_max,
          checked_arrival);
      if (case_name == "arrival" && !(rms <= 0.02))
        fail($sformatf("arrival RMS %.5f symbol above 0.02", rms));
    end
    $display(
        "%s: worst symbol error power %.5f, spans of 1 and 3 samples %0d and %0d, visits with 0 or 2 interpolants %0d",
        case_name, evm_worst, span1, span3, irregular);
    $display(
        "%s: %0d interpolant spacings checked, %0d symbol strobes with their midpoint in one sample",
        case_name, spacing_checked, symbol_then_mid);
    if (errors == 0) begin
      $display("PASS timing_%s", case_name);
      $finish;
    end else begin
      $display("FAIL timing_%s: %0d errors", case_name, errors);
      $fatal(1);
    end
  end

endmodule
