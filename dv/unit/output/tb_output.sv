`include "cnr_defs.vh"

// monitors keep scoreboard state with blocking assignments from several processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
module tb_output;

  localparam int NC = 16;
  localparam int RING = 64;
  localparam int HOLD_SLACK = 5;
  localparam int QUEUE_DEPTH = 16;
  localparam int OUT_FOUND = int'(`CNR_OUT_FOUND);
  localparam int OUT_MISSED = int'(`CNR_OUT_MISSED);
  localparam int OUT_ABORTED = int'(`CNR_OUT_ABORTED);
  localparam int RSN_NONE = int'(`CNR_RSN_NONE);
  localparam int RSN_TIMING = int'(`CNR_RSN_TIMING);
  localparam int RSN_AMBIGUITY = int'(`CNR_RSN_AMBIGUITY);
  localparam int RSN_FLUSH = int'(`CNR_RSN_FLUSH);

  typedef enum int {
    END_NORMAL,
    END_TRUNC,
    END_ABORT,
    END_ABORT_PRE,
    END_MISSED,
    END_SKIP
  } end_kind_t;

  typedef enum int {
    GEN_IDLE,
    GEN_PRE,
    GEN_DATA,
    GEN_CLOSE
  } gen_state_t;

  typedef struct {
    int        carrier;
    int        qidx;
    int        tag;
    int        payload;
    end_kind_t kind;
    int        cut;
    int        delivered;
    bit        gap;
    int        outcome;
    int        reason;
    bit        tlock;
    bit        clock_lock;
    bit        frozen;
    int        slips;
    int        fine_freq;
    int        arrival_lo;
    int        arrival_frac;
    bit        status_seen;
    longint    status_cycle;
    int        rep_count;
    int        rep_erasures;
    bit        rep_overflow;
    bit        rep_trunc;
    bit        rep_gap;
    bit        tlast_seen;
    longint    tlast_cycle;
  } burst_t;

  typedef struct {
    logic [15:0] data;
    bit          erasure;
    bit          abort;
    bit          no_data;
    int          tag;
    bit          last;
  } beat_t;

  bit clk;
  logic rst_n;
  longint cycle;

  logic sym_valid;
  logic [`CNR_CAR_W-1:0] sym_carrier;
  logic sym_strobe;
  logic [`CNR_KIND_W-1:0] sym_kind;
  logic [`CNR_SAMPLE_W-1:0] sym_i, sym_q;
  logic sym_last, sym_launch, sym_abort;
  logic [`CNR_QIDX_W-1:0] sym_qidx, sym_end_qidx;
  logic [`CNR_PAY_W-1:0] sym_payload;
  logic sym_gap, sym_end;
  logic [`CNR_OUT_W-1:0] sym_outcome;
  logic [`CNR_RSN_W-1:0] sym_reason;
  logic sym_tlock, sym_clock, sym_frozen;
  logic [`CNR_SLIP_W-1:0] sym_slips;
  logic [`CNR_PHASE_W-1:0] sym_fine_freq;
  logic [`CNR_FRAME_LO_W-1:0] sym_arrival_lo;
  logic [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac;

  logic soft_tvalid, soft_tready, soft_tlast;
  logic [`CNR_SOFT_DATA_W-1:0] soft_tdata;
  logic [`CNR_SOFT_USER_W-1:0] soft_tuser;

  logic ret_valid, ret_tlast, ret_tlock, ret_clock, ret_frozen, ret_overflow, ret_gap, ret_trunc;
  logic [`CNR_CAR_W-1:0] ret_carrier;
  logic [`CNR_QIDX_W-1:0] ret_qidx;
  logic [`CNR_OUT_W-1:0] ret_outcome;
  logic [`CNR_RSN_W-1:0] ret_reason;
  logic [`CNR_SLIP_W-1:0] ret_slips;
  logic [`CNR_PHASE_W-1:0] ret_fine_freq;
  logic [`CNR_FRAME_LO_W-1:0] ret_arrival_lo;
  logic [`CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac;
  logic [`CNR_COUNT_W-1:0] ret_count, ret_erasures;

  logic rel_valid, rel_ready;
  logic [`CNR_OUT_W-1:0] rel_outcome;
  logic [`CNR_RSN_W-1:0] rel_reason;
  logic [`CNR_TAG_W-1:0] rel_tag;
  logic [7:0] rel_carrier;
  logic [`CNR_FRAME_W-1:0] rel_start;
  logic [`CNR_FRAME_LO_W-1:0] rel_start_lo, rel_arrival_lo;
  logic [`CNR_PHASE_W-1:0] rel_freq, rel_fine_freq;
  logic [`CNR_GAIN_W-1:0] rel_gain;
  logic [`CNR_METRIC_W-1:0] rel_peak, rel_runner, rel_thresh;
  logic rel_tlock, rel_clock, rel_frozen, rel_overflow, rel_gap, rel_trunc;
  logic [`CNR_SLIP_W-1:0] rel_slips;
  logic [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac;
  logic [`CNR_COUNT_W-1:0] rel_count, rel_erasures;

  logic tag_valid;
  logic [3:0] tag_carrier;
  logic [3:0] tag_qidx;
  logic [`CNR_TAG_W-1:0] tag_data;
  logic [NC*QUEUE_DEPTH-1:0] mark_set;

  logic desc_tvalid, desc_tready;
  logic [`CNR_DESC_W-1:0] desc_tdata;
  logic stat_found, stat_missed, stat_aborted, stat_overflow;

  cnr_output #(
      .NUM_CARRIERS(NC),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sym_valid         (sym_valid),
      .sym_carrier       (sym_carrier),
      .sym_strobe        (sym_strobe),
      .sym_kind          (sym_kind),
      .sym_i             (sym_i),
      .sym_q             (sym_q),
      .sym_last          (sym_last),
      .sym_launch        (sym_launch),
      .sym_abort         (sym_abort),
      .sym_qidx          (sym_qidx),
      .sym_payload       (sym_payload),
      .sym_gap           (sym_gap),
      .sym_end           (sym_end),
      .sym_end_qidx      (sym_end_qidx),
      .sym_outcome       (sym_outcome),
      .sym_reason        (sym_reason),
      .sym_tlock         (sym_tlock),
      .sym_clock         (sym_clock),
      .sym_frozen        (sym_frozen),
      .sym_slips         (sym_slips),
      .sym_fine_freq     (sym_fine_freq),
      .sym_arrival_lo    (sym_arrival_lo),
      .sym_arrival_frac  (sym_arrival_frac),
      .tag_valid         (tag_valid),
      .tag_carrier       (tag_carrier),
      .tag_qidx          (tag_qidx),
      .tag_data          (tag_data),
      .mark_set          (mark_set),
      .m_axis_soft_tvalid(soft_tvalid),
      .m_axis_soft_tready(soft_tready),
      .m_axis_soft_tdata (soft_tdata),
      .m_axis_soft_tuser (soft_tuser),
      .m_axis_soft_tlast (soft_tlast),
      .ret_valid         (ret_valid),
      .ret_carrier       (ret_carrier),
      .ret_qidx          (ret_qidx),
      .ret_tlast         (ret_tlast),
      .ret_outcome       (ret_outcome),
      .ret_reason        (ret_reason),
      .ret_tlock         (ret_tlock),
      .ret_clock         (ret_clock),
      .ret_frozen        (ret_frozen),
      .ret_slips         (ret_slips),
      .ret_fine_freq     (ret_fine_freq),
      .ret_arrival_lo    (ret_arrival_lo),
      .ret_arrival_frac  (ret_arrival_frac),
      .ret_count         (ret_count),
      .ret_overflow      (ret_overflow),
      .ret_erasures      (ret_erasures),
      .ret_gap           (ret_gap),
      .ret_trunc         (ret_trunc),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_outcome       (rel_outcome),
      .rel_reason        (rel_reason),
      .rel_tag           (rel_tag),
      .rel_carrier       (rel_carrier),
      .rel_start         (rel_start),
      .rel_start_lo      (rel_start_lo),
      .rel_freq          (rel_freq),
      .rel_gain          (rel_gain),
      .rel_peak          (rel_peak),
      .rel_runner        (rel_runner),
      .rel_thresh        (rel_thresh),
      .rel_tlock         (rel_tlock),
      .rel_clock         (rel_clock),
      .rel_frozen        (rel_frozen),
      .rel_slips         (rel_slips),
      .rel_fine_freq     (rel_fine_freq),
      .rel_arrival_lo    (rel_arrival_lo),
      .rel_arrival_frac  (rel_arrival_frac),
      .rel_count         (rel_count),
      .rel_overflow      (rel_overflow),
      .rel_erasures      (rel_erasures),
      .rel_gap           (rel_gap),
      .rel_trunc         (rel_trunc),
      .m_axis_desc_tvalid(desc_tvalid),
      .m_axis_desc_tready(desc_tready),
      .m_axis_desc_tdata (desc_tdata),
      .stat_found        (stat_found),
      .stat_missed       (stat_missed),
      .stat_aborted      (stat_aborted),
      .stat_overflow     (stat_overflow)
  );

  always #1 clk = ~clk;

  // seeded generator, independent of the simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  // soft value: round half up of z * 32 / 4096, saturated to 8 bits
  function automatic logic [7:0] soft_of(int z);
    real scaled;
    int  value;
    scaled = $floor(real'(z) / 128.0 + 0.5);
    value  = int'(scaled);
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return value[7:0];
  endfunction

  // test configuration
  string test_name;
  int errors;
  int percent_normal, percent_trunc, percent_abort, percent_abort_pre, percent_missed;
  int percent_skip;
  int sink_mode;
  int max_payload;
  int min_payload;
  longint first_stall;
  longint run_cycles;
  bit reset_in_traffic;
  bit desc_test;
  bit generating;
  bit first_after_reset;
  bit draining;

  // bench state
  burst_t bursts[$];
  int gen_burst[NC];
  gen_state_t gen_state[NC];
  int gen_wait[NC];
  int next_qidx[NC];
  int in_flight[NC];
  int data_z_i[int][$];
  int data_z_q[int][$];
  int status_queue[NC][$];
  int stream_queue[NC][$];
  int tlast_queue[NC][$];
  beat_t partial[NC][$];
  longint sym_cycle[NC][$];
  bit sym_kept[NC][$];
  longint real_accept_cycle[NC][$];
  int erasure_beats_total;
  int overflow_bursts;
  int trunc_bursts;
  int abort_beats;
  int bursts_checked;
  int markers_checked;
  int tlast_reports;

  task automatic fail(string message);
    if (errors < 10) $display("FAIL %s: %s (cycle %0d)", test_name, message, cycle);
    errors++;
  endtask

  function automatic void pick_kind(ref burst_t b);
    int roll;
    int total;
    total = percent_normal + percent_trunc + percent_abort + percent_abort_pre + percent_missed;
    roll  = int'(rnd() % total);
    if (roll < percent_normal) b.kind = END_NORMAL;
    else if (roll < percent_normal + percent_trunc) b.kind = END_TRUNC;
    else if (roll < percent_normal + percent_trunc + percent_abort) b.kind = END_ABORT;
    else if (roll < total - percent_missed) b.kind = END_ABORT_PRE;
    else b.kind = END_MISSED;
    b.cut = 0;
    if (b.kind == END_TRUNC) b.cut = rnd_range(0, b.payload - 1);
    if (b.kind == END_ABORT) b.cut = rnd_range(1, b.payload);
  endfunction

  function automatic int new_burst(int c);
    burst_t b;
    b.carrier = c;
    b.qidx = next_qidx[c];
    next_qidx[c] = (next_qidx[c] + 1) % QUEUE_DEPTH;
    b.tag = rnd_range(0, 65535);
    tag_valid = 1'b1;
    tag_carrier = 4'(c);
    tag_qidx = 4'(b.qidx);
    tag_data = 16'(b.tag);
    b.payload = chance(10) ? rnd_range(1, 3) : rnd_range(min_payload, max_payload);
    pick_kind(b);
    b.tlock = chance(50);
    b.clock_lock = chance(50);
    b.frozen = chance(50);
    b.slips = rnd_range(0, 15);
    b.fine_freq = rnd_range(0, 65535);
    b.arrival_lo = rnd_range(0, 65535);
    b.arrival_frac = rnd_range(0, 127);
    bursts.push_back(b);
    in_flight[c]++;
    return bursts.size() - 1;
  endfunction

  task automatic clear_record();
    sym_valid = 1'b1;
    sym_strobe = 1'b0;
    sym_kind = `CNR_KIND_PREAMBLE;
    sym_i = 16'(rnd());
    sym_q = 16'(rnd());
    sym_last = 1'b0;
    sym_launch = 1'b0;
    sym_abort = 1'b0;
    sym_qidx = 5'(rnd());
    sym_payload = 13'(rnd());
    sym_gap = 1'b0;
    sym_end = 1'b0;
    sym_end_qidx = 5'(rnd());
    sym_outcome = 2'(rnd());
    sym_reason = 4'(rnd());
    sym_tlock = 1'(rnd());
    sym_clock = 1'(rnd());
    sym_frozen = 1'(rnd());
    sym_slips = 4'(rnd());
    sym_fine_freq = 16'(rnd());
    sym_arrival_lo = 16'(rnd());
    sym_arrival_frac = 7'(rnd());
  endtask

  task automatic put_end(int id, int outcome, int reason);
    bursts[id].outcome = outcome;
    bursts[id].reason = reason;
    sym_end = 1'b1;
    sym_end_qidx = 5'(bursts[id].qidx);
    sym_outcome = 2'(outcome);
    sym_reason = 4'(reason);
    sym_tlock = bursts[id].tlock;
    sym_clock = bursts[id].clock_lock;
    sym_frozen = bursts[id].frozen;
    sym_slips = 4'(bursts[id].slips);
    sym_fine_freq = 16'(bursts[id].fine_freq);
    sym_arrival_lo = 16'(bursts[id].arrival_lo);
    sym_arrival_frac = 7'(bursts[id].arrival_frac);
    status_queue[bursts[id].carrier].push_back(id);
  endtask

  // a window that burst control passes over without a launch
  task automatic put_skip(int c);
    int id;
    id = new_burst(c);
    bursts[id].kind = END_SKIP;
    mark_set[c*QUEUE_DEPTH+bursts[id].qidx] = 1'b1;
    stream_queue[c].push_back(id);
    gen_wait[c] = rnd_range(0, 4);
  endtask

  task automatic put_launch(int c);
    int id;
    id = new_burst(c);
    gen_burst[c] = id;
    sym_launch = 1'b1;
    sym_qidx = 5'(bursts[id].qidx);
    sym_payload = 13'(bursts[id].payload);
    bursts[id].gap = sym_gap;
    gen_state[c] = GEN_PRE;
    gen_wait[c] = rnd_range(1, 6);
  endtask

  task automatic put_data(int id);
    int zi, zq;
    zi = chance(5) ? rnd_range(-32768, 32767) : rnd_range(-5000, 5000);
    zq = chance(5) ? rnd_range(-32768, 32767) : rnd_range(-5000, 5000);
    if (chance(3)) zi = 64 * rnd_range(-40, 40);
    sym_strobe = 1'b1;
    sym_kind = `CNR_KIND_DATA;
    sym_i = 16'(zi);
    sym_q = 16'(zq);
    data_z_i[id].push_back(zi);
    data_z_q[id].push_back(zq);
    bursts[id].delivered++;
    sym_cycle[bursts[id].carrier].push_back(cycle);
  endtask

  // one record for carrier c
  task automatic drive_record(logic [5:0] carrier);
    int id;
    int c;
    c = int'(carrier);
    clear_record();
    sym_carrier = carrier;
    if (!generating) begin
      sym_valid = chance(90);
      return;
    end
    sym_gap = chance(2);
    id = gen_burst[c];
    if (id >= 0 && gen_state[c] != GEN_IDLE && sym_gap) bursts[id].gap = 1'b1;

    case (gen_state[c])
      GEN_IDLE: begin
        if (gen_wait[c] > 0) gen_wait[c]--;
        else if (!draining && in_flight[c] < QUEUE_DEPTH) begin
          if (chance(percent_skip)) put_skip(c);
          else put_launch(c);
        end
      end
      GEN_PRE: begin
        if (chance(40)) begin
          sym_strobe = 1'b1;
          sym_kind   = `CNR_KIND_PREAMBLE;
        end
        if (gen_wait[c] > 0) gen_wait[c]--;
        else if (bursts[id].kind == END_MISSED) begin
          put_end(id, OUT_MISSED, rnd_range(RSN_TIMING, RSN_AMBIGUITY));
          stream_queue[c].push_back(id);
          gen_state[c] = GEN_IDLE;
          gen_wait[c]  = rnd_range(0, 4);
          if (chance(30) && in_flight[c] < QUEUE_DEPTH) put_launch(c);
        end else if (bursts[id].kind == END_ABORT_PRE) begin
          sym_abort = 1'b1;
          status_queue[c].push_back(id);
          stream_queue[c].push_back(id);
          bursts[id].outcome = OUT_ABORTED;
          bursts[id].reason = RSN_FLUSH;
          gen_state[c] = GEN_IDLE;
          gen_wait[c] = rnd_range(0, 4);
        end else if (bursts[id].kind == END_TRUNC && bursts[id].cut == 0) begin
          gen_state[c] = GEN_CLOSE;
        end else begin
          gen_state[c] = GEN_DATA;
        end
      end
      GEN_DATA: begin
        if (chance(50)) begin
          if (chance(10)) begin
            sym_strobe = 1'b1;
            sym_kind   = `CNR_KIND_PILOT;
          end else begin
            put_data(id);
            if (bursts[id].kind == END_NORMAL && bursts[id].delivered == bursts[id].payload) begin
              sym_last = 1'b1;
              put_end(id, OUT_FOUND, RSN_NONE);
              stream_queue[c].push_back(id);
              gen_state[c] = GEN_IDLE;
              gen_wait[c]  = rnd_range(0, 8);
            end else if (bursts[id].kind != END_NORMAL && bursts[id].delivered == bursts[id].cut) begin
              gen_state[c] = GEN_CLOSE;
              if (bursts[id].kind == END_ABORT && (chance(
                      30
                  ) || bursts[id].cut == bursts[id].payload)) begin
                sym_abort = 1'b1;
                bursts[id].outcome = OUT_ABORTED;
                bursts[id].reason = RSN_FLUSH;
                status_queue[c].push_back(id);
                stream_queue[c].push_back(id);
                gen_state[c] = GEN_IDLE;
                gen_wait[c]  = rnd_range(0, 8);
              end
            end
          end
        end
      end
      GEN_CLOSE: begin
        if (bursts[id].kind == END_TRUNC && in_flight[c] > QUEUE_DEPTH - 1) begin
          // a later launch needs a free queue entry, so the cut waits
        end else if (bursts[id].kind == END_TRUNC) begin
          put_end(id, OUT_FOUND, RSN_NONE);
          stream_queue[c].push_back(id);
          put_launch(c);
        end else begin
          sym_abort = 1'b1;
          bursts[id].outcome = OUT_ABORTED;
          bursts[id].reason = RSN_FLUSH;
          status_queue[c].push_back(id);
          stream_queue[c].push_back(id);
          gen_state[c] = GEN_IDLE;
          gen_wait[c]  = rnd_range(0, 8);
        end
      end
      default: ;
    endcase
  endtask

  // sink patterns: 0 always ready, 1 random, 2 long stalls, 3 one stall from reset
  longint stall_until;
  longint free_until;

  function automatic bit sink_ready();
    case (sink_mode)
      0: return 1'b1;
      1: return chance(50);
      3: return cycle >= first_stall;
      default: begin
        if (cycle < stall_until) return 1'b0;
        if (cycle < free_until) return chance(80);
        stall_until = cycle + longint'(rnd_range(2000, 8000));
        free_until  = stall_until + longint'(rnd_range(500, 3000));
        return 1'b0;
      end
    endcase
  endfunction

  // check one closed stream against its burst
  task automatic check_stream(int id);
    int erased, erased_in_data, expected_len;
    burst_t b;
    b = bursts[id];
    erased = 0;
    erased_in_data = 0;
    foreach (partial[b.carrier][k]) begin
      if (partial[b.carrier][k].tag != b.tag)
        fail($sformatf(
             "carrier %0d qidx %0d beat %0d: tag %h, expected %h",
             b.carrier,
             b.qidx,
             k,
             partial[b.carrier][k].tag,
             b.tag
             ));
    end

    // a window without a data symbol closes with one marker beat
    if (b.kind == END_MISSED || b.kind == END_ABORT_PRE || b.kind == END_SKIP) begin
      beat_t beat;
      if (partial[b.carrier].size() != 1) begin
        fail($sformatf(
             "carrier %0d qidx %0d: %0d beats for a window without data",
             b.carrier,
             b.qidx,
             partial[b.carrier].size()
             ));
        return;
      end
      beat = partial[b.carrier][0];
      if (!beat.no_data || !beat.last || beat.erasure || beat.abort || beat.data != 16'd0)
        fail($sformatf("carrier %0d qidx %0d: marker beat fields", b.carrier, b.qidx));
      if (b.kind != END_SKIP && !b.status_seen) fail("marker before its status report");
      markers_checked++;
      return;
    end

    expected_len = (b.kind == END_ABORT) ? b.delivered + 1 : b.payload;
    if (partial[b.carrier].size() != expected_len) begin
      fail($sformatf(
           "carrier %0d qidx %0d: %0d beats, expected %0d",
           b.carrier,
           b.qidx,
           partial[b.carrier].size(),
           expected_len
           ));
      return;
    end
    for (int k = 0; k < expected_len; k++) begin
      beat_t beat;
      beat = partial[b.carrier][k];
      if (beat.last != (k == expected_len - 1))
        fail($sformatf("tlast at beat %0d of %0d", k, expected_len));
      if (b.kind == END_ABORT && k == expected_len - 1) begin
        if (!beat.abort || beat.erasure || beat.no_data || beat.data != 16'd0)
          fail("abort beat flags or data");
        abort_beats++;
        continue;
      end
      if (beat.abort) fail("abort bit on a symbol beat");
      if (beat.no_data) fail("no-data bit on a symbol beat");
      if (k >= b.delivered) begin
        if (!beat.erasure || beat.data != 16'd0) fail($sformatf("pad %0d is not an erasure", k));
        erased++;
      end else if (beat.erasure) begin
        if (beat.data != 16'd0) fail("erasure with data");
        erased++;
        erased_in_data++;
        sym_kept[b.carrier].push_back(1'b0);
      end else begin
        logic [15:0] expected;
        expected = {soft_of(data_z_q[id][k]), soft_of(data_z_i[id][k])};
        if (beat.data != expected)
          fail($sformatf(
               "carrier %0d beat %0d: soft %h, expected %h (z %0d, %0d)",
               b.carrier,
               k,
               beat.data,
               expected,
               data_z_i[id][k],
               data_z_q[id][k]
               ));
        sym_kept[b.carrier].push_back(1'b1);
      end
    end
    if (!b.status_seen) fail("stream closed before its status report");
    if (b.rep_erasures != erased)
      fail($sformatf("erasure count %0d, saw %0d", b.rep_erasures, erased));
    if (b.rep_overflow != (erased_in_data > 0)) fail("overflow flag");
    if (b.rep_trunc != (b.kind == END_TRUNC && b.cut < b.payload)) fail("truncated flag");
    erasure_beats_total += erased;
    if (erased_in_data > 0) overflow_bursts++;
    if (b.rep_trunc) trunc_bursts++;
    bursts_checked++;
  endtask

  // soft sink monitor
  always @(posedge clk) begin
    if (rst_n === 1'b1 && soft_tvalid && soft_tready) begin
      int c;
      beat_t beat;
      c = int'(soft_tuser[5:0]);
      beat.data = soft_tdata;
      beat.erasure = soft_tuser[`CNR_SOFT_ERASURE];
      beat.abort = soft_tuser[`CNR_SOFT_ABORT];
      beat.no_data = soft_tuser[`CNR_SOFT_NO_DATA];
      beat.tag = int'(soft_tuser[`CNR_SOFT_TAG]);
      beat.last = soft_tlast;
      if (c >= NC) fail("carrier tag out of range");
      else begin
        partial[c].push_back(beat);
        if (!beat.erasure && !beat.abort && !beat.no_data) real_accept_cycle[c].push_back(cycle);
        if (beat.last) begin
          if (stream_queue[c].size() == 0)
            fail($sformatf("tlast on carrier %0d with no burst closed", c));
          else begin
            int id;
            id = stream_queue[c].pop_front();
            check_stream(id);
            bursts[id].tlast_seen  = 1'b1;
            bursts[id].tlast_cycle = cycle;
            tlast_queue[c].push_back(id);
          end
          partial[c].delete();
        end
      end
    end
  end

  // retire monitor
  always @(posedge clk) begin
    if (rst_n === 1'b1 && ret_valid) begin
      int c, id;
      c = int'(ret_carrier);
      if (!ret_tlast) begin
        if (status_queue[c].size() == 0)
          fail($sformatf("status report for carrier %0d not expected", c));
        else begin
          id = status_queue[c].pop_front();
          if (ret_qidx != 5'(bursts[id].qidx)) fail("status qidx");
          if (ret_outcome != 2'(bursts[id].outcome) || ret_reason != 4'(bursts[id].reason))
            fail($sformatf(
                 "status outcome %0d reason %0d, expected %0d %0d",
                 ret_outcome,
                 ret_reason,
                 bursts[id].outcome,
                 bursts[id].reason
                 ));
          if (bursts[id].outcome != OUT_ABORTED) begin
            if (ret_tlock != bursts[id].tlock || ret_clock != bursts[id].clock_lock ||
                ret_frozen != bursts[id].frozen || ret_slips != 4'(bursts[id].slips) ||
                ret_fine_freq != 16'(bursts[id].fine_freq) || ret_arrival_lo != 16'(bursts[id].arrival_lo) ||
                ret_arrival_frac != 7'(bursts[id].arrival_frac))
              fail("status fields from the end record");
          end
          if (ret_gap != bursts[id].gap) fail("gap flag");
          case (bursts[id].kind)
            END_NORMAL, END_TRUNC:
            if (ret_count != 13'(bursts[id].payload)) fail("count of a found burst");
            END_ABORT: if (ret_count != 13'(bursts[id].delivered)) fail("count of a flushed burst");
            default:
            if (ret_count != 0 || ret_erasures != 0) fail("count of a burst without symbols");
          endcase
          bursts[id].status_seen  = 1'b1;
          bursts[id].status_cycle = cycle;
          bursts[id].rep_count = int'(ret_count);
          bursts[id].rep_erasures = int'(ret_erasures);
          bursts[id].rep_overflow = ret_overflow;
          bursts[id].rep_trunc = ret_trunc;
          bursts[id].rep_gap = ret_gap;
        end
      end else begin
        if (tlast_queue[c].size() == 0)
          fail($sformatf("tlast report for carrier %0d not expected", c));
        else begin
          id = tlast_queue[c].pop_front();
          if (ret_qidx != 5'(bursts[id].qidx)) fail("tlast report qidx");
          if (bursts[id].kind != END_SKIP && (!bursts[id].status_seen || bursts[id].status_cycle >= cycle))
            fail("tlast report before status");
          if (bursts[id].tlast_cycle >= cycle) fail("tlast report before the beat was taken");
          if (ret_outcome != 0 || ret_reason != 0 || ret_tlock || ret_clock || ret_frozen ||
              ret_slips != 0 || ret_fine_freq != 0 || ret_arrival_lo != 0 || ret_arrival_frac != 0 ||
              ret_count != 0 || ret_overflow || ret_erasures != 0 || ret_gap || ret_trunc)
            fail($sformatf("tlast report for carrier %0d with non-zero status fields", c));
          tlast_reports++;
          in_flight[c]--;
        end
      end
    end
  end

  // stream rules: valid held, data stable, quiet in reset
  logic held_valid;
  logic [`CNR_SOFT_DATA_W+`CNR_SOFT_USER_W:0] held_word;
  logic desc_held_valid;
  logic [`CNR_DESC_W-1:0] desc_held_word;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      held_valid <= 1'b0;
      desc_held_valid <= 1'b0;
    end else begin
      if (held_valid && (!soft_tvalid || {soft_tlast, soft_tuser, soft_tdata} != held_word))
        fail("soft beat changed while stalled");
      if (desc_held_valid && (!desc_tvalid || desc_tdata != desc_held_word))
        fail("descriptor changed while stalled");
      held_valid <= soft_tvalid && !soft_tready;
      held_word <= {soft_tlast, soft_tuser, soft_tdata};
      desc_held_valid <= desc_tvalid && !desc_tready;
      desc_held_word <= desc_tdata;
    end
  end

  always @(negedge clk) begin
    if (rst_n === 1'b0 && cycle > 1 && (soft_tvalid !== 1'b0 || desc_tvalid !== 1'b0 || rel_ready !== 1'b0))
      fail("port active during reset");
  end

  // descriptor reference
  typedef struct {logic [`CNR_DESC_W-1:0] word;} desc_t;
  desc_t desc_expected[$];
  int desc_found, desc_missed, desc_aborted, desc_overflow;
  int stat_found_count, stat_missed_count, stat_aborted_count, stat_overflow_count;

  function automatic logic [`CNR_DESC_W-1:0] pack_desc();
    logic [`CNR_DESC_W-1:0] w;
    longint unsigned arrival;
    longint distance;
    w = '0;
    w[1:0] = rel_outcome;
    w[7:4] = rel_reason;
    w[15:8] = rel_carrier;
    w[31:16] = rel_tag;
    // a peak before the window's start gives a negative distance
    distance = longint'(signed'(16'(rel_arrival_lo - rel_start_lo)));
    arrival = longint'(rel_start) * 128 + distance * 128 + longint'(rel_arrival_frac);
    arrival &= (64'd1 << 55) - 1;
    if (rel_outcome == `CNR_OUT_FOUND) w[86:32] = arrival[54:0];
    w[111:96] = 16'(int'(rel_freq) + int'(rel_fine_freq));
    w[127:112] = rel_gain;
    w[151:128] = rel_peak;
    w[175:152] = rel_runner;
    w[199:176] = rel_thresh;
    w[200] = rel_tlock;
    w[201] = rel_clock;
    w[202] = rel_frozen;
    w[203] = rel_gap;
    w[204] = rel_overflow;
    w[205] = rel_trunc;
    w[211:208] = rel_slips;
    w[228:216] = rel_count;
    w[244:232] = rel_erasures;
    return w;
  endfunction

  task automatic drive_release();
    rel_valid = desc_test && chance(40);
    rel_outcome = 2'(rnd_range(0, 2));
    rel_reason = 4'(rnd());
    rel_tag = 16'(rnd());
    rel_carrier = 8'(rnd());
    rel_start = {16'(rnd()), 32'(rnd())};
    if (chance(20)) rel_start[47:24] = 24'hFFFFFF;
    rel_start_lo = 16'(rnd());
    rel_freq = 16'(rnd());
    rel_gain = 16'(rnd());
    rel_peak = 24'(rnd());
    rel_runner = 24'(rnd());
    rel_thresh = 24'(rnd());
    rel_tlock = 1'(rnd());
    rel_clock = 1'(rnd());
    rel_frozen = 1'(rnd());
    rel_slips = 4'(rnd());
    rel_fine_freq = 16'(rnd());
    rel_arrival_lo = 16'(rnd());
    rel_arrival_frac = 7'(rnd());
    rel_count = 13'(rnd());
    rel_overflow = 1'(rnd());
    rel_erasures = 13'(rnd());
    rel_gap = 1'(rnd());
    rel_trunc = 1'(rnd());
  endtask

  always @(posedge clk) begin
    if (first_after_reset) begin
      if (!(rel_valid && rel_ready)) fail("release not taken in the first cycle after reset");
      first_after_reset <= 1'b0;
    end
    if (rst_n === 1'b1) begin
      if (rel_valid && rel_ready) begin
        desc_t d;
        d.word = pack_desc();
        desc_expected.push_back(d);
      end
      if (desc_tvalid && desc_tready) begin
        if (desc_expected.size() == 0) fail("descriptor without a release");
        else begin
          desc_t d;
          d = desc_expected.pop_front();
          if (desc_tdata !== d.word)
            fail($sformatf("descriptor %h, expected %h", desc_tdata, d.word));
          case (desc_tdata[1:0])
            `CNR_OUT_FOUND: desc_found++;
            `CNR_OUT_MISSED: desc_missed++;
            `CNR_OUT_ABORTED: desc_aborted++;
            default: ;
          endcase
          if (desc_tdata[204]) desc_overflow++;
        end
      end
      stat_found_count += int'(stat_found);
      stat_missed_count += int'(stat_missed);
      stat_aborted_count += int'(stat_aborted);
      stat_overflow_count += int'(stat_overflow);
    end
  end

  // a symbol is erased only while its buffer holds RING real beats
  task automatic check_erasure_rule();
    for (int c = 0; c < NC; c++) begin
      int kept_before;
      int accept_index;
      kept_before  = 0;
      accept_index = 0;
      for (int j = 0; j < sym_kept[c].size(); j++) begin
        int held;
        while (accept_index < real_accept_cycle[c].size() && real_accept_cycle[c][accept_index] <= sym_cycle[c][j])
        accept_index++;
        held = kept_before - accept_index;
        if (!sym_kept[c][j] && held < RING)
          fail($sformatf("carrier %0d symbol %0d erased with %0d beats held", c, j, held));
        if (sym_kept[c][j] && held > RING + HOLD_SLACK)
          fail($sformatf("carrier %0d symbol %0d kept with %0d beats held", c, j, held));
        if (sym_kept[c][j]) kept_before++;
      end
    end
  endtask

  task automatic reset_bench();
    bursts.delete();
    data_z_i.delete();
    data_z_q.delete();
    for (int c = 0; c < NC; c++) begin
      gen_burst[c] = -1;
      gen_state[c] = GEN_IDLE;
      gen_wait[c]  = c % 3;
      status_queue[c].delete();
      stream_queue[c].delete();
      tlast_queue[c].delete();
      partial[c].delete();
      in_flight[c] = 0;
      next_qidx[c] = 0;
      sym_cycle[c].delete();
      sym_kept[c].delete();
      real_accept_cycle[c].delete();
    end
    desc_expected.delete();
    desc_found = 0;
    desc_missed = 0;
    desc_aborted = 0;
    desc_overflow = 0;
    stat_found_count = 0;
    stat_missed_count = 0;
    stat_aborted_count = 0;
    stat_overflow_count = 0;
  endtask

  task automatic step();
    @(negedge clk);
    tag_valid = 1'b0;
    tag_carrier = 4'(rnd());
    tag_qidx = 4'(rnd());
    tag_data = 16'(rnd());
    mark_set = '0;
    drive_record(6'(cycle % longint'(NC)));
    drive_release();
    soft_tready = sink_ready();
    desc_tready = chance(60);
    cycle++;
  endtask

  initial begin
    int seed;
    longint reset_at;
    if (!$value$plusargs("test=%s", test_name)) test_name = "soft_free";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    errors = 0;
    cycle = 0;
    first_after_reset = 1'b0;
    draining = 1'b0;
    percent_normal = 100;
    percent_trunc = 0;
    percent_abort = 0;
    percent_abort_pre = 0;
    percent_missed = 0;
    percent_skip = 0;
    sink_mode = 0;
    max_payload = 120;
    min_payload = 1;
    first_stall = 0;
    run_cycles = 200000;
    reset_in_traffic = 1'b0;
    desc_test = 1'b0;
    stall_until = 0;
    free_until = 0;

    case (test_name)
      "soft_free": ;
      "soft_backpressure": begin
        sink_mode = 1;
        percent_trunc = 10;
        percent_abort = 10;
        percent_missed = 10;
        percent_skip = 10;
      end
      "soft_overflow": begin
        sink_mode   = 2;
        max_payload = 300;
        run_cycles  = 400000;
      end
      "flush_mid_payload": begin
        sink_mode = 1;
        percent_normal = 20;
        percent_abort = 60;
        percent_abort_pre = 20;
      end
      "truncated_padding": begin
        sink_mode = 1;
        percent_normal = 20;
        percent_trunc = 60;
        percent_missed = 20;
      end
      "retire_order": begin
        sink_mode = 2;
        percent_normal = 40;
        percent_trunc = 15;
        percent_abort = 15;
        percent_abort_pre = 15;
        percent_missed = 15;
        percent_skip = 15;
        max_payload = 200;
        run_cycles = 400000;
      end
      "empty_windows": begin
        sink_mode = 2;
        percent_normal = 30;
        percent_abort_pre = 15;
        percent_missed = 15;
        percent_skip = 60;
        max_payload = 200;
        run_cycles = 400000;
      end
      "reset_mid_traffic": begin
        sink_mode = 1;
        percent_normal = 40;
        percent_trunc = 20;
        percent_abort = 20;
        percent_missed = 20;
        percent_skip = 10;
        reset_in_traffic = 1'b1;
        desc_test = 1'b1;
      end
      "desc_packing": begin
        desc_test  = 1'b1;
        run_cycles = 50000;
      end
      "position_wrap": begin
        // The ring fills with the start of a full-length burst and the sink stays stalled into the next
        // burst, so that the next burst's first kept symbol lies exactly one burst length past an
        // erasure of the earlier burst that has yet to be sent.
        sink_mode   = 3;
        min_payload = 4096;
        max_payload = 4096;
        first_stall = 200000;
        run_cycles  = 400000;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1);
      end
    endcase

    reset_bench();
    generating = 1'b0;
    rst_n = 1'b0;
    clear_record();
    sym_valid   = 1'b0;
    rel_valid   = 1'b0;
    soft_tready = 1'b0;
    desc_tready = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    generating = 1'b1;

    reset_at = reset_in_traffic ? run_cycles / 2 : -1;
    while (cycle < run_cycles) begin
      if (cycle == reset_at) begin
        // reset with bursts, beats and descriptors in flight
        @(negedge clk);
        rst_n = 1'b0;
        generating = 1'b0;
        repeat (3) step();
        reset_bench();
        generating = 1'b1;
        for (int c = 0; c < NC; c++) gen_wait[c] = 0;
        @(negedge clk);
        rst_n = 1'b1;
        tag_valid = 1'b0;
        mark_set = '0;
        drive_record(6'(cycle % longint'(NC)));
        desc_test = 1'b1;
        drive_release();
        rel_valid   = 1'b1;
        soft_tready = 1'b1;
        desc_tready = 1'b1;
        cycle++;
        first_after_reset = 1'b1;
        if (sym_launch !== 1'b1) fail("bench did not launch in the first cycle after reset");
      end
      step();
    end

    // stop launching, let open bursts end, then drain
    draining = 1'b1;
    sink_mode = 0;
    desc_test = 1'b0;
    percent_normal = 100;
    percent_trunc = 0;
    percent_abort = 0;
    percent_abort_pre = 0;
    percent_missed = 0;
    percent_skip = 0;
    repeat (200000) begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < NC; c++) if (gen_state[c] != GEN_IDLE) busy = 1'b1;
      if (!busy) break;
      step();
    end
    generating = 1'b0;
    repeat (400000) begin
      bit pending;
      pending = 1'b0;
      for (int c = 0; c < NC; c++) if (in_flight[c] != 0) pending = 1'b1;
      if (!pending && desc_expected.size() == 0) break;
      step();
    end
    repeat (100) step();

    for (int c = 0; c < NC; c++) begin
      if (status_queue[c].size() != 0)
        fail($sformatf("carrier %0d: %0d status reports missing", c, status_queue[c].size()));
      if (stream_queue[c].size() != 0)
        fail($sformatf("carrier %0d: %0d streams not closed", c, stream_queue[c].size()));
      if (tlast_queue[c].size() != 0)
        fail($sformatf("carrier %0d: %0d tlast reports missing", c, tlast_queue[c].size()));
      if (partial[c].size() != 0)
        fail($sformatf("carrier %0d: %0d beats after the last tlast", c, partial[c].size()));
    end
    if (desc_expected.size() != 0) fail("descriptors not delivered");
    check_erasure_rule();

    // what each test must have exercised
    if (bursts_checked == 0 && test_name != "desc_packing") fail("no burst checked");
    if (tlast_reports == 0 && test_name != "desc_packing") fail("no tlast report checked");
    if (test_name == "soft_free" && erasure_beats_total != 0) fail("erasures without backpressure");
    if (test_name == "soft_overflow" && overflow_bursts == 0) fail("no burst overflowed");
    if (test_name == "flush_mid_payload" && abort_beats == 0) fail("no abort beat");
    if ((test_name == "empty_windows" || test_name == "retire_order") && markers_checked == 0)
      fail("no marker beat");
    if (test_name == "truncated_padding" && trunc_bursts == 0) fail("no burst truncated");
    if (test_name == "position_wrap" && overflow_bursts == 0) fail("no burst overflowed");
    if (desc_found + desc_missed + desc_aborted == 0 && (test_name == "desc_packing" || test_name == "reset_mid_traffic"))
      fail("no descriptor");
    if (stat_found_count != desc_found || stat_missed_count != desc_missed || stat_aborted_count != desc_aborted ||
        stat_overflow_count != desc_overflow)
      fail("statistics pulses");

    if (errors == 0) begin
      $display(
          "PASS %s (bursts %0d, markers %0d, erasures %0d, overflowed %0d, truncated %0d, abort beats %0d, descriptors %0d)",
          test_name, bursts_checked, markers_checked, erasure_beats_total, overflow_bursts, trunc_bursts,
          abort_beats, desc_found + desc_missed + desc_aborted);
      $finish(0);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
