`include "cnr_defs.vh"

module tb_bc;

  localparam int N = 16;
  localparam int MP = 64;
  localparam int D = 512;
  localparam int QD = 16;
  localparam int SD = 2 * MP - 1;
  localparam int LAT = `CNR_BC_LATENCY;
  localparam int LEAD = `CNR_LAUNCH_LEAD;
  localparam int MF_AHEAD = 10;
  localparam int STREAM_LEAD_MIN = 8;
  localparam int STREAM_LEAD_MAX = 480;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic s_axis_cmd_tvalid;
  logic s_axis_cmd_tready;
  logic [`CNR_CMD_W-1:0] s_axis_cmd_tdata;
  logic [`CNR_FRAME_W-1:0] frame_index;
  logic [`CNR_FRAME_W-1:0] counter_offset;
  logic realign_event;
  logic [N-1:0] cfg_enable;
  logic [15:0] cfg_min_lead;
  logic flush_req;
  logic flush_all;
  logic tag_valid;
  logic [3:0] tag_carrier;
  logic [3:0] tag_qidx;
  logic [`CNR_TAG_W-1:0] tag_data;
  logic [N*QD-1:0] mark_set;
  logic [`CNR_CAR_W-1:0] flush_carrier;
  logic [N-1:0] carrier_busy;
  logic stat_cmd;
  logic mf_valid;
  logic [`CNR_CAR_W-1:0] mf_carrier;
  logic mf_sample_valid;
  logic mf_gap;
  logic [`CNR_FRAME_W-1:0] mf_frame;
  logic [`CNR_SNUM_W-1:0] mf_sample_num;
  logic srch_valid;
  logic [`CNR_CAR_W-1:0] srch_carrier;
  logic srch_active;
  logic srch_first;
  logic srch_last;
  logic [`CNR_SEG_W-1:0] srch_segments;
  logic [`CNR_QIDX_W-1:0] srch_qidx;
  logic [`CNR_CAND_W-1:0] srch_index;
  logic res_valid;
  logic [`CNR_CAR_W-1:0] res_carrier;
  logic [`CNR_QIDX_W-1:0] res_qidx;
  logic res_found;
  logic [`CNR_CAND_W-1:0] res_index;
  logic [`CNR_FRAC_W-1:0] res_frac;
  logic [`CNR_PHASE_W-1:0] res_freq;
  logic [`CNR_GAIN_W-1:0] res_gain;
  logic [`CNR_METRIC_W-1:0] res_peak;
  logic [`CNR_METRIC_W-1:0] res_runner;
  logic [`CNR_METRIC_W-1:0] res_thresh;
  logic rpl_valid;
  logic [`CNR_CAR_W-1:0] rpl_carrier;
  logic rpl_launch;
  logic rpl_abort;
  logic [`CNR_QIDX_W-1:0] rpl_qidx;
  logic [`CNR_MOD_W-1:0] rpl_mod;
  logic [`CNR_SEG_W-1:0] rpl_segments;
  logic [`CNR_PAY_W-1:0] rpl_payload;
  logic [`CNR_PLEN_W-1:0] rpl_pilot_len;
  logic [`CNR_PSPACE_W-1:0] rpl_pilot_space;
  logic [`CNR_FRAC_W-1:0] rpl_frac;
  logic [`CNR_PHASE_W-1:0] rpl_freq;
  logic [`CNR_GAIN_W-1:0] rpl_gain;
  logic ret_valid;
  logic [`CNR_CAR_W-1:0] ret_carrier;
  logic [`CNR_QIDX_W-1:0] ret_qidx;
  logic ret_tlast;
  logic [`CNR_OUT_W-1:0] ret_outcome;
  logic [`CNR_RSN_W-1:0] ret_reason;
  logic [`CNR_COUNT_W-1:0] ret_count;
  logic ret_trunc;
  logic rel_valid;
  logic rel_ready;
  logic [`CNR_OUT_W-1:0] rel_outcome;
  logic [`CNR_RSN_W-1:0] rel_reason;
  logic [`CNR_TAG_W-1:0] rel_tag;
  logic [7:0] rel_carrier;
  logic [`CNR_FRAME_W-1:0] rel_start;
  logic [`CNR_FRAME_LO_W-1:0] rel_start_lo;
  logic [`CNR_PHASE_W-1:0] rel_freq;
  logic [`CNR_GAIN_W-1:0] rel_gain;
  logic [`CNR_METRIC_W-1:0] rel_peak;
  logic [`CNR_METRIC_W-1:0] rel_runner;
  logic [`CNR_METRIC_W-1:0] rel_thresh;
  logic rel_tlock;
  logic rel_clock;
  logic rel_frozen;
  logic [`CNR_SLIP_W-1:0] rel_slips;
  logic [`CNR_PHASE_W-1:0] rel_fine_freq;
  logic [`CNR_FRAME_LO_W-1:0] rel_arrival_lo;
  logic [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac;
  logic [`CNR_COUNT_W-1:0] rel_count;
  logic rel_overflow;
  logic [`CNR_COUNT_W-1:0] rel_erasures;
  logic rel_gap;
  logic rel_trunc;

  cnr_burst_ctrl #(
      .NUM_CARRIERS(N),
      .MAX_PREAMBLE(MP),
      .REPLAY_DEPTH(D),
      .QUEUE_DEPTH (QD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_cmd_tvalid(s_axis_cmd_tvalid),
      .s_axis_cmd_tready(s_axis_cmd_tready),
      .s_axis_cmd_tdata(s_axis_cmd_tdata),
      .frame_index(frame_index),
      .counter_offset(counter_offset),
      .realign_event(realign_event),
      .cfg_enable(cfg_enable),
      .cfg_min_lead(cfg_min_lead),
      .flush_req(flush_req),
      .flush_all(flush_all),
      .flush_carrier(flush_carrier),
      .carrier_busy(carrier_busy),
      .stat_cmd(stat_cmd),
      .tag_valid(tag_valid),
      .tag_carrier(tag_carrier),
      .tag_qidx(tag_qidx),
      .tag_data(tag_data),
      .mark_set(mark_set),
      .mf_valid(mf_valid),
      .mf_carrier(mf_carrier),
      .mf_sample_valid(mf_sample_valid),
      .mf_gap(mf_gap),
      .mf_frame(mf_frame),
      .mf_sample_num(mf_sample_num),
      .srch_valid(srch_valid),
      .srch_carrier(srch_carrier),
      .srch_active(srch_active),
      .srch_first(srch_first),
      .srch_last(srch_last),
      .srch_segments(srch_segments),
      .srch_qidx(srch_qidx),
      .srch_index(srch_index),
      .res_valid(res_valid),
      .res_carrier(res_carrier),
      .res_qidx(res_qidx),
      .res_found(res_found),
      .res_index(res_index),
      .res_frac(res_frac),
      .res_freq(res_freq),
      .res_gain(res_gain),
      .res_peak(res_peak),
      .res_runner(res_runner),
      .res_thresh(res_thresh),
      .rpl_valid(rpl_valid),
      .rpl_carrier(rpl_carrier),
      .rpl_launch(rpl_launch),
      .rpl_abort(rpl_abort),
      .rpl_qidx(rpl_qidx),
      .rpl_mod(rpl_mod),
      .rpl_segments(rpl_segments),
      .rpl_payload(rpl_payload),
      .rpl_pilot_len(rpl_pilot_len),
      .rpl_pilot_space(rpl_pilot_space),
      .rpl_frac(rpl_frac),
      .rpl_freq(rpl_freq),
      .rpl_gain(rpl_gain),
      .ret_valid(ret_valid),
      .ret_carrier(ret_carrier),
      .ret_qidx(ret_qidx),
      .ret_tlast(ret_tlast),
      .ret_outcome(ret_outcome),
      .ret_reason(ret_reason),
      .ret_tlock(1'b1),
      .ret_clock(1'b1),
      .ret_frozen(1'b0),
      .ret_slips(4'd0),
      .ret_fine_freq(16'd7),
      .ret_arrival_lo(16'd0),
      .ret_arrival_frac(7'd0),
      .ret_count(ret_count),
      .ret_overflow(1'b0),
      .ret_erasures(13'd0),
      .ret_gap(1'b0),
      .ret_trunc(ret_trunc),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_outcome(rel_outcome),
      .rel_reason(rel_reason),
      .rel_tag(rel_tag),
      .rel_carrier(rel_carrier),
      .rel_start(rel_start),
      .rel_start_lo(rel_start_lo),
      .rel_freq(rel_freq),
      .rel_gain(rel_gain),
      .rel_peak(rel_peak),
      .rel_runner(rel_runner),
      .rel_thresh(rel_thresh),
      .rel_tlock(rel_tlock),
      .rel_clock(rel_clock),
      .rel_frozen(rel_frozen),
      .rel_slips(rel_slips),
      .rel_fine_freq(rel_fine_freq),
      .rel_arrival_lo(rel_arrival_lo),
      .rel_arrival_frac(rel_arrival_frac),
      .rel_count(rel_count),
      .rel_overflow(rel_overflow),
      .rel_erasures(rel_erasures),
      .rel_gap(rel_gap),
      .rel_trunc(rel_trunc)
  );

  // transaction-level model of one window
  typedef struct {
    int tag;
    int c;
    int q;
    longint start_cmd;
    longint s_int;
    int w;
    int k;
    int mod;
    int p;
    int n;
    int sp;
    int exp_outcome;
    int exp_reason;
    bit final_known;
    bit need_tlast;
    bit found_tail;
    bit marked;
    bit status_in;
    bit flushed;
    bit opened;
    bit started;
    bit searched;
    bit found;
    int first;
    int res_cycle;
    bit launched;
    bit gap;
    bit plan_found;
    int plan_idx;
    int plan_res_delay;
    int plan_out;
    int plan_out_reason;
    int plan_burst;
    int plan_tlast;
  } win_t;

  win_t wins[$];
  int unreported[N][$];
  logic [15:0] tag_seen[N][QD][$];
  int wait_open[N][$];
  int opened_list[N][$];
  int demod_list[N][$];
  int range_tags[$];
  int alloc_count[N];
  int slot_id[N][QD];
  longint last_end[N];
  bit armed[N];
  int last_launch[N];
  int errors;
  int checks;
  int descriptors;
  string test_name;
  int tag_next;
  longint cycle;
  longint test_base;
  int max_wait;
  int test_first;

  // time base and matched-filter records
  longint frame;
  int slot;
  int snum[N];
  bit idle[N];
  int rate[N];
  longint centre_frames[N][$];
  bit gap_next[N];
  int rec_c[8];
  int rec_snum[8];
  bit rec_valid[8];
  bit exp_srch_active[8];
  int exp_srch_index[8];
  int exp_srch_q[8];
  bit exp_srch_first[8];
  bit exp_srch_last[8];
  int exp_srch_k[8];
  bit exp_launch[8];
  int exp_launch_id[8];
  bit want_abort[N];
  bit mf_run;
  bit rel_stall;
  bit hold_tlast;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("FAIL %s: %s (cycle %0d)", test_name, msg, cycle);
  endtask

  function automatic int wrap16(input int value);
    int v;
    v = value & 32'hFFFF;
    return (v >= 32768) ? v - 65536 : v;
  endfunction

  function automatic int symbols(input win_t x);
    int blocks;
    blocks = (x.p == 0) ? 0 : (x.n - 1) / x.sp;
    return 8 * x.k + x.n + x.p * blocks;
  endfunction

  function automatic bit fields_ok(input win_t x, input bit reserved);
    if (reserved) return 0;
    if (x.w < 1 || x.w > 64) return 0;
    if (x.k < 4 || x.k > MP / 8) return 0;
    if (x.mod == 3) return 0;
    if (x.p > 4) return 0;
    if (x.n < 1 || x.n > 4096) return 0;
    if (x.p != 0 && (x.sp < 16 || x.sp > 256)) return 0;
    return 1;
  endfunction

  function automatic logic [`CNR_CMD_W-1:0] pack(input win_t x, input bit reserved, input int car);
    logic [`CNR_CMD_W-1:0] t;
    t = '0;
    t[7:0] = car[7:0];
    t[55:8] = x.start_cmd[47:0];
    t[63:56] = x.w[7:0];
    t[71:64] = x.k[7:0];
    t[73:72] = x.mod[1:0];
    t[78:76] = x.p[2:0];
    t[92:80] = x.n[12:0];
    t[104:96] = x.sp[8:0];
    t[127:112] = x.tag[15:0];
    if (reserved) t[79] = 1'b1;
    return t;
  endfunction

  function automatic void finalize(input int id, input int outcome, input int reason);
    if (!wins[id].final_known) begin
      wins[id].exp_outcome = outcome;
      wins[id].exp_reason  = reason;
      wins[id].final_known = 1;
    end
  endfunction

  // command driver, one process owns the stream signals
  logic [`CNR_CMD_W-1:0] cmd_words[$];
  int cmd_pushed;
  int cmd_done;
  logic [`CNR_FRAME_W-1:0] cmd_offset[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axis_cmd_tvalid <= 1'b0;
    end else begin
      if (s_axis_cmd_tvalid && s_axis_cmd_tready) begin
        cmd_offset[cmd_done] = counter_offset;
        cmd_done++;
        void'(cmd_words.pop_front());
      end
      if (cmd_words.size() != 0) begin
        s_axis_cmd_tvalid <= 1'b1;
        s_axis_cmd_tdata  <= cmd_words[0];
      end else begin
        s_axis_cmd_tvalid <= 1'b0;
      end
    end
  end

  task automatic send(input int car, input longint lead, input int w, input int k, input int n,
                      input int p, input int sp, input bit found, input int idx,
                      input int out_kind, input bit reserved, output int id);
    win_t x;
    logic [`CNR_CMD_W-1:0] word;
    int wait_count;
    int ticket;
    x = '{default: 0};
    x.tag = tag_next;
    tag_next++;
    x.c = car;
    x.w = w;
    x.k = k;
    x.n = n;
    x.p = p;
    x.sp = sp;
    x.mod = 1;
    x.start_cmd = (test_base + counter_offset + lead) & 48'hFFFF_FFFF_FFFF;
    x.plan_found = found;
    x.plan_idx = idx;
    x.plan_res_delay = 30;
    x.plan_out = out_kind;
    x.plan_out_reason = (out_kind == `CNR_OUT_MISSED) ? `CNR_RSN_TIMING : `CNR_RSN_NONE;
    x.plan_burst = 40;
    x.plan_tlast = 20;
    x.need_tlast = 1;
    word = pack(x, reserved, car);
    ticket = cmd_pushed;
    cmd_pushed++;
    cmd_words.push_back(word);
    wait_count = 0;
    while (cmd_done <= ticket) begin
      @(posedge clk);
      wait_count++;
    end
    if (wait_count > max_wait) max_wait = wait_count;
    x.start_cmd = word[55:8];
    x.s_int = (x.start_cmd - cmd_offset[ticket]) & 48'hFFFF_FFFF_FFFF;
    cmd_offset.delete(ticket);
    id = wins.size();
    if (car >= N) begin
      range_tags.push_back(x.tag);
      x.final_known = 1;
      x.exp_outcome = `CNR_OUT_ABORTED;
      x.exp_reason = `CNR_RSN_CARRIER_RANGE;
      wins.push_back(x);
      return;
    end
    x.q = alloc_count[car] % QD;
    alloc_count[car]++;
    slot_id[car][x.q] = id;
    wins.push_back(x);
    unreported[car].push_back(id);
    if (!fields_ok(x, reserved)) finalize(id, `CNR_OUT_ABORTED, `CNR_RSN_FIELD);
    else if (!cfg_enable[car]) finalize(id, `CNR_OUT_ABORTED, `CNR_RSN_DISABLED);
    else if (x.s_int - longint'(frame_index) < longint'(cfg_min_lead))
      finalize(id, `CNR_OUT_ABORTED, `CNR_RSN_TOO_CLOSE);
    else if (x.s_int < last_end[car]) finalize(id, `CNR_OUT_ABORTED, `CNR_RSN_ORDER);
    else begin
      last_end[car] = x.s_int + 2 * w;
      wait_open[car].push_back(id);
    end
    demod_list[car].push_back(id);
  endtask

  task automatic send_simple(input int car, input longint lead, input int w, input int n,
                             input bit found, input int idx, output int id);
    send(car, lead, w, 8, n, 0, 16, found, idx, `CNR_OUT_FOUND, 0, id);
  endtask

  // pending acquisition results and retire reports
  typedef struct {
    longint due;
    int id;
  } event_t;
  event_t res_queue[$];
  typedef struct {
    longint due;
    int id;
    bit tlast;
    int outcome;
    int reason;
    int count;
    bit trunc;
  } report_t;
  report_t report_queue[$];
  int active_burst[N];

  task automatic end_burst(input int car, input int outcome, input int reason, input bit trunc,
                           input longint due);
    report_t r;
    int id;
    id = active_burst[car];
    if (id < 0) return;
    active_burst[car] = -1;
    r.due = due;
    r.id = id;
    r.tlast = 0;
    r.outcome = outcome;
    r.reason = reason;
    r.count = (outcome == `CNR_OUT_FOUND) ? wins[id].n : 0;
    r.trunc = trunc;
    report_queue.push_back(r);
    if (outcome == `CNR_OUT_FOUND) begin
      r.tlast = 1;
      r.due = due + wins[id].plan_tlast;
      report_queue.push_back(r);
    end
  endtask

  // matched-filter record generator and the model of search and launch
  // a record with a sample carries the frame of its centre-tap sample, CENTRE samples of its
  // carrier back, and a record without one the live frame, as the matched filter gives them
  always @(posedge clk) begin
    int c;
    int h;
    int j;
    int r;
    bit none;
    longint centre;
    cycle <= cycle + 1;
    if (!mf_run) begin
      mf_valid <= 1'b0;
    end else begin
      c = slot;
      r = int'(cycle % 8);
      none = idle[c] || (frame % rate[c] != 0);
      centre = frame;
      if (!none) begin
        centre = centre_frames[c][0];
        void'(centre_frames[c].pop_front());
        centre_frames[c].push_back(frame);
      end
      mf_valid <= 1'b1;
      mf_carrier <= c[`CNR_CAR_W-1:0];
      mf_frame <= centre[47:0];
      mf_sample_valid <= !none;
      mf_gap <= gap_next[c];
      mf_sample_num <= snum[c][15:0];
      frame_index <= frame[47:0] + MF_AHEAD;
      rec_c[r] = c;
      rec_snum[r] = snum[c];
      rec_valid[r] = !none;
      exp_srch_active[r] = 0;
      exp_srch_first[r] = 0;
      exp_srch_last[r] = 0;
      exp_launch[r] = 0;

      // window opening, on records with a sample only
      if (wait_open[c].size() != 0 && !none) begin
        h = wait_open[c][0];
        if (centre < wins[h].s_int) armed[c] = 1;
        else if (!armed[c] && centre != wins[h].s_int) begin
          finalize(h, `CNR_OUT_ABORTED, `CNR_RSN_LATE);
          void'(wait_open[c].pop_front());
          armed[c] = 0;
        end else begin
          wins[h].opened = 1;
          wins[h].first = snum[c];
          if ($test$plusargs("trace"))
            $display("open c%0d tag %0d frame %0d first %0d cycle %0d", c, wins[h].tag, centre,
                     snum[c], cycle);
          opened_list[c].push_back(h);
          void'(wait_open[c].pop_front());
          armed[c] = 0;
        end
      end

      // a drop counts for a window from its first candidate to the end of its last
      // candidate's preamble
      if (gap_next[c] && !none)
      foreach (opened_list[c][i]) begin
        h = opened_list[c][i];
        if (wrap16(snum[c] - wins[h].first) <= 2 * wins[h].w + 16 * wins[h].k - 3) wins[h].gap = 1;
      end

      // candidates
      if (opened_list[c].size() != 0 && !none) begin
        h = opened_list[c][0];
        j = wrap16(snum[c] - wins[h].first - SD);
        if (j >= 0) begin
          if (!wins[h].started && j != 0) begin
            finalize(h, `CNR_OUT_ABORTED, `CNR_RSN_LATE);
            void'(opened_list[c].pop_front());
          end else begin
            wins[h].started = 1;
            exp_srch_active[r] = 1;
            exp_srch_index[r] = j;
            exp_srch_q[r] = wins[h].q;
            exp_srch_k[r] = wins[h].k;
            exp_srch_first[r] = (j == 0);
            exp_srch_last[r] = (j == 2 * wins[h].w - 1);
            if (j == 2 * wins[h].w - 1) begin
              wins[h].searched = 1;
              res_queue.push_back('{cycle + LAT + wins[h].plan_res_delay, h});
              void'(opened_list[c].pop_front());
            end
          end
        end
      end

      // launch of the oldest found window at its replayed sample
      while (demod_list[c].size() != 0 && wins[demod_list[c][0]].final_known &&
             !wins[demod_list[c][0]].launched)
      void'(demod_list[c].pop_front());
      if (demod_list[c].size() != 0 && !none) begin
        h = demod_list[c][0];
        if (wins[h].found && !wins[h].launched && wins[h].res_cycle <= cycle &&
            wrap16(snum[c] - D - wins[h].first - wins[h].plan_idx + LEAD) == 0) begin
          if (last_launch[c] >= 0 && wrap16((wins[h].first + wins[h].plan_idx - LEAD + 1) -
              (wins[last_launch[c]].first + wins[last_launch[c]].plan_idx +
               2 * (symbols(wins[last_launch[c]]) - 1) + 3)) < 0) begin
            finalize(h, `CNR_OUT_MISSED, `CNR_RSN_OVERLAP);
          end else begin
            exp_launch[r] = 1;
            exp_launch_id[r] = h;
          end
          void'(demod_list[c].pop_front());
        end else if (wins[h].found && !wins[h].launched && wins[h].res_cycle <= cycle &&
                     wrap16(snum[c] - D - wins[h].first - wins[h].plan_idx + LEAD) > 0) begin
          finalize(h, `CNR_OUT_ABORTED, `CNR_RSN_LATE);
          void'(demod_list[c].pop_front());
        end
      end

      if (!none) snum[c] = (snum[c] + 1) & 16'hFFFF;
      gap_next[c] = 0;
      if (slot == N - 1) begin
        slot  = 0;
        frame = frame + 1;
      end else begin
        slot = slot + 1;
      end
    end
  end

  // tag checks against the record three cycles back
  always @(posedge clk) begin
    int r;
    int id;
    if (rst_n && mf_run && cycle > 8) begin
      r = int'((cycle - LAT - 1) % 8);
      if (srch_valid) begin
        checks++;
        if (srch_carrier != rec_c[r][`CNR_CAR_W-1:0]) fail("search tag carrier");
        if (srch_active != exp_srch_active[r]) fail($sformatf(
              "search candidate on carrier %0d expected %0d got %0d", rec_c[r],
              exp_srch_active[r], srch_active));
        else if (srch_active && (srch_index != exp_srch_index[r] || srch_qidx != exp_srch_q[r] ||
                                 srch_first != exp_srch_first[r] || srch_last != exp_srch_last[r] ||
                                 srch_segments != exp_srch_k[r]))
          fail($sformatf("search tag fields index %0d/%0d", srch_index, exp_srch_index[r]));
        if (rpl_launch != exp_launch[r]) fail($sformatf(
              "launch on carrier %0d expected %0d got %0d", rec_c[r], exp_launch[r], rpl_launch));
        else if (rpl_launch) begin
          id = exp_launch_id[r];
          if (rpl_qidx != wins[id].q || rpl_payload != wins[id].n || rpl_segments != wins[id].k ||
              rpl_mod != wins[id].mod || rpl_pilot_len != wins[id].p || rpl_gain != 16'h1234)
            fail("launch fields");
          wins[id].launched = 1;
          if (active_burst[rec_c[r]] >= 0) begin
            end_burst(rec_c[r], `CNR_OUT_FOUND, `CNR_RSN_NONE, 1, cycle + 2);
          end
          active_burst[rec_c[r]] = id;
          last_launch[rec_c[r]] = id;
          report_queue.push_back('{cycle + wins[id].plan_burst, id, 0, -1, 0, 0, 0});
        end
        if ((rpl_launch || rpl_abort) && !rec_valid[r])
          fail($sformatf("launch or abort on carrier %0d without a sample", rec_c[r]));
        if (rpl_abort) begin
          if (!want_abort[rec_c[r]]) fail("unexpected abort tag");
          else if (active_burst[rec_c[r]] >= 0 && rpl_qidx == wins[active_burst[rec_c[r]]].q)
            end_burst(rec_c[r], `CNR_OUT_ABORTED, `CNR_RSN_NONE, 0, cycle + 2);
          want_abort[rec_c[r]] = 0;
        end
      end
    end
  end

  // acquisition results, retire reports and the descriptor sink
  always @(posedge clk) begin
    int id;
    report_t r;
    res_valid <= 1'b0;
    ret_valid <= 1'b0;
    if (rst_n) begin
      if (res_queue.size() != 0 && res_queue[0].due <= cycle) begin
        id = res_queue[0].id;
        void'(res_queue.pop_front());
        res_valid <= 1'b1;
        res_carrier <= wins[id].c[`CNR_CAR_W-1:0];
        res_qidx <= wins[id].q[`CNR_QIDX_W-1:0];
        res_found <= wins[id].plan_found;
        res_index <= wins[id].plan_idx[`CNR_CAND_W-1:0];
        res_frac <= 8'd3;
        res_freq <= 16'h0101;
        res_gain <= 16'h1234;
        res_peak <= 24'd1000 + 24'(wins[id].tag);
        res_runner <= 24'd10;
        res_thresh <= 24'd500;
        wins[id].res_cycle = cycle + 1;
        if (!wins[id].flushed) begin
          if (wins[id].plan_found) wins[id].found = 1;
          else finalize(id, `CNR_OUT_MISSED, `CNR_RSN_NO_PEAK);
        end
      end
      foreach (report_queue[i]) begin
        if (report_queue[i].due <= cycle && report_queue[i].outcome == -1) begin
          id = report_queue[i].id;
          if (active_burst[wins[id].c] == id) begin
            active_burst[wins[id].c] = -1;
            report_queue[i].outcome = wins[id].plan_out;
            report_queue[i].reason = wins[id].plan_out_reason;
            report_queue[i].count = (wins[id].plan_out == `CNR_OUT_FOUND) ? wins[id].n : 0;
            if (wins[id].plan_out == `CNR_OUT_FOUND)
              report_queue.push_back('{cycle + wins[id].plan_tlast, id, 1, 0, 0, 0, 0});
          end else begin
            report_queue[i].due = -2;
          end
        end
      end
      for (int i = 0; i < report_queue.size(); i++) begin
        if (report_queue[i].due == -2) begin
          report_queue.delete(i);
          break;
        end
        if (report_queue[i].due <= cycle && report_queue[i].outcome != -1 &&
            !(report_queue[i].tlast && hold_tlast)) begin
          r = report_queue[i];
          report_queue.delete(i);
          ret_valid <= 1'b1;
          ret_carrier <= wins[r.id].c[`CNR_CAR_W-1:0];
          ret_qidx <= wins[r.id].q[`CNR_QIDX_W-1:0];
          ret_tlast <= r.tlast;
          ret_outcome <= r.outcome[1:0];
          ret_reason <= r.reason[3:0];
          ret_count <= r.count[12:0];
          ret_trunc <= r.trunc;
          if (!r.tlast) begin
            if (wins[r.id].flushed) finalize(r.id, 0, 0);
            else finalize(r.id, r.outcome, r.reason);
            wins[r.id].found_tail = (r.outcome == `CNR_OUT_FOUND);
            wins[r.id].status_in = 1;
            // the output closes a launched burst without a found outcome with its abort beat or a marker
            if (r.outcome != `CNR_OUT_FOUND) begin
              r.due = cycle + 1 + $urandom_range(0, 30);
              r.tlast = 1;
              report_queue.push_back(r);
            end
          end else begin
            if (!wins[r.id].need_tlast) fail($sformatf("second tlast report for tag %0d", wins[r.id].tag));
            wins[r.id].need_tlast = 0;
            wins[r.id].found_tail = 0;
          end
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    int id;
    int car;
    rel_ready <= !rel_stall && ($urandom_range(0, 3) != 0);
    if (rst_n && rel_valid && rel_ready) begin
      descriptors++;
      car = rel_carrier;
      if (car >= N) begin
        if (range_tags.size() == 0) fail("descriptor for no command out of range");
        else begin
          if (rel_tag != range_tags[0][15:0] || rel_outcome != `CNR_OUT_ABORTED ||
              rel_reason != `CNR_RSN_CARRIER_RANGE)
            fail("out-of-range descriptor");
          void'(range_tags.pop_front());
        end
      end else if (unreported[car].size() == 0) begin
        fail($sformatf("descriptor on carrier %0d with no window", car));
      end else begin
        id = unreported[car].pop_front();
        checks++;
        if ($test$plusargs("trace"))
          $display("desc c%0d tag %0d out %0d rsn %0d (exp %0d %0d) cycle %0d", car, rel_tag,
                   rel_outcome, rel_reason, wins[id].exp_outcome, wins[id].exp_reason, cycle);
        if (!wins[id].final_known) fail($sformatf("descriptor tag %0d before its outcome",
                                                  wins[id].tag));
        else if (wins[id].need_tlast) fail($sformatf("descriptor tag %0d before its tlast",
                                                      wins[id].tag));
        // the entry can be taken again between the release and the handshake, so the tags
        // given for each entry are kept in order
        if (tag_seen[car][wins[id].q].size() == 0) fail($sformatf("no tag given for tag %0d", wins[id].tag));
        else if (tag_seen[car][wins[id].q].pop_front() != wins[id].tag[15:0])
          fail($sformatf("tag port gave another tag for tag %0d", wins[id].tag));
        if (rel_tag != wins[id].tag[15:0]) fail($sformatf(
              "carrier %0d order: tag %0d expected %0d", car, rel_tag, wins[id].tag));
        else if (rel_outcome != wins[id].exp_outcome[1:0] ||
                 rel_reason != wins[id].exp_reason[3:0])
          fail($sformatf(
              "tag %0d outcome %0d reason %0d expected %0d %0d", rel_tag, rel_outcome,
              rel_reason, wins[id].exp_outcome, wins[id].exp_reason));
        if (rel_start != wins[id].start_cmd[47:0] ||
            rel_start_lo != wins[id].s_int[15:0])
          fail("descriptor start");
        if (rel_outcome == `CNR_OUT_FOUND && (rel_count != wins[id].n[12:0] ||
                                              rel_freq != 16'h0101 || rel_fine_freq != 16'd7))
          fail("found descriptor fields");
        if (rel_outcome == `CNR_OUT_MISSED && rel_reason == `CNR_RSN_NO_PEAK &&
            rel_peak != 24'd1000 + 24'(wins[id].tag))
          fail("missed descriptor metrics");
        // a window aborted at intake never had acquisition results, so they read as zero
        if (rel_outcome == `CNR_OUT_ABORTED && (rel_reason == `CNR_RSN_FIELD ||
            rel_reason == `CNR_RSN_TOO_CLOSE || rel_reason == `CNR_RSN_ORDER ||
            rel_reason == `CNR_RSN_DISABLED || rel_reason == `CNR_RSN_CARRIER_RANGE) &&
            (rel_peak != '0 || rel_runner != '0 || rel_thresh != '0 || rel_freq != '0 ||
             rel_gain != '0))
          fail($sformatf("tag %0d unmeasured fields not zero", rel_tag));
        if (rel_gap != wins[id].gap) fail($sformatf("tag %0d gap %0d", rel_tag, rel_gap));
      end
    end
  end

  // tags and marker requests towards the output, which answers a marker with a tlast report
  typedef struct {
    longint due;
    int c;
    int q;
  } mark_t;
  mark_t mark_queue[$];

  always @(posedge clk) begin
    int id;
    if (rst_n) begin
      if (tag_valid) tag_seen[tag_carrier][tag_qidx].push_back(tag_data);
      for (int c = 0; c < N; c++) begin
        for (int q = 0; q < QD; q++) begin
          if (mark_set[c*QD+q]) mark_queue.push_back('{cycle + 4, c, q});
        end
      end
      while (mark_queue.size() != 0 && mark_queue[0].due <= cycle) begin
        id = slot_id[mark_queue[0].c][mark_queue[0].q];
        void'(mark_queue.pop_front());
        if (wins[id].launched) fail($sformatf("marker asked for launched tag %0d", wins[id].tag));
        else if (wins[id].marked) fail($sformatf("second marker for tag %0d", wins[id].tag));
        else begin
          wins[id].marked = 1;
          report_queue.push_back('{cycle + 1 + $urandom_range(0, 30), id, 1, 0, 0, 0, 0});
        end
      end
    end
  end

  // controls
  task automatic wait_frames(input int count);
    repeat (count * N) @(posedge clk);
  endtask

  task automatic flush(input bit all, input int car, input bit realign);
    @(posedge clk);
    request(all, car, realign, wins.size());
  endtask

  // flush or realign every window before the given one, in the model and at the ports
  task automatic request(input bit all, input int car, input bit realign, input int newest);
    for (int c = 0; c < N; c++) begin
      if (realign || all || c == car) begin
        foreach (unreported[c][i]) begin
          if (unreported[c][i] < newest) id_flush(unreported[c][i], realign);
        end
        while (wait_open[c].size() != 0 && wait_open[c][0] < newest) void'(wait_open[c].pop_front());
        while (opened_list[c].size() != 0 && opened_list[c][0] < newest)
          void'(opened_list[c].pop_front());
        while (demod_list[c].size() != 0 && demod_list[c][0] < newest)
          void'(demod_list[c].pop_front());
        armed[c] = 0;
        if (active_burst[c] >= 0) want_abort[c] = 1;
      end
    end
    realign_event <= realign;
    flush_req <= !realign;
    flush_all <= all;
    flush_carrier <= car[`CNR_CAR_W-1:0];
    @(posedge clk);
    realign_event <= 1'b0;
    flush_req <= 1'b0;
  endtask

  function automatic void id_flush(input int id, input bit realign);
    // a found burst that waits only for its tlast report is not cut
    if (wins[id].status_in && wins[id].found_tail && !wins[id].flushed) return;
    wins[id].flushed = 1;
    wins[id].final_known = 0;
    finalize(id, `CNR_OUT_ABORTED, realign ? `CNR_RSN_REALIGN : `CNR_RSN_FLUSH);
    wins[id].final_known = 1;
  endfunction

  task automatic drain(input int limit_frames);
    int left;
    left = limit_frames;
    while (left > 0) begin
      bit busy;
      busy = (range_tags.size() != 0);
      for (int c = 0; c < N; c++) if (unreported[c].size() != 0) busy = 1;
      if (!busy) break;
      wait_frames(1);
      left--;
    end
    for (int c = 0; c < N; c++)
    if (unreported[c].size() != 0)
      fail($sformatf(
          "carrier %0d still has %0d windows without a descriptor", c, unreported[c].size()));
    if (range_tags.size() != 0) fail("out-of-range descriptor missing");
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    wins.delete();
    cmd_words.delete();
    cmd_done = cmd_pushed;
    range_tags.delete();
    res_queue.delete();
    report_queue.delete();
    mark_queue.delete();
    for (int c = 0; c < N; c++) begin
      unreported[c].delete();
      for (int q = 0; q < QD; q++) tag_seen[c][q].delete();
      wait_open[c].delete();
      opened_list[c].delete();
      demod_list[c].delete();
      alloc_count[c] = 0;
      last_end[c] = 0;
      armed[c] = 0;
      last_launch[c] = -1;
      active_burst[c] = -1;
      want_abort[c] = 0;
    end
    rst_n <= 1'b1;
  endtask

  // a dropped beat on the carrier's record with the given sample number
  task automatic drop_at(input int car, input int sample);
    do @(negedge clk); while (snum[car] != (sample & 16'hFFFF));
    gap_next[car] = 1;
  endtask

  task automatic wait_opened(input int id);
    while (!wins[id].opened) @(negedge clk);
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    max_wait = 0;
    test_base = longint'(frame_index);
    test_first = wins.size();
  endtask

  task automatic finish_test();
    if (errors == 0) $display("PASS %s", test_name);
  endtask

  int id;
  int total_errors;
  int load_steps[3] = '{3, -4, 1};

  initial begin
    rst_n = 1'b0;
    cmd_pushed = 0;
    cmd_done = 0;
    s_axis_cmd_tdata = '0;
    counter_offset = 48'h0000_1000_0000;
    frame_index = '0;
    realign_event = 1'b0;
    cfg_enable = '1;
    cfg_min_lead = 16'd4;
    flush_req = 1'b0;
    flush_all = 1'b0;
    flush_carrier = '0;
    res_valid = 1'b0;
    ret_valid = 1'b0;
    rel_stall = 1'b0;
    hold_tlast = 1'b0;
    mf_run = 1'b0;
    frame = 48'h0000_7FF0_0000;
    slot = 0;
    cycle = 0;
    tag_next = 1;
    for (int c = 0; c < N; c++) begin
      snum[c] = 16'hFF00 + c;
      idle[c] = 0;
      rate[c] = 1;
      for (int i = 0; i < 8; i++) centre_frames[c].push_back(frame - 8 + i);
      gap_next[c] = 0;
    end
    reset_all();
    mf_run = 1'b1;
    wait_frames(4);

    // every reason code of the intake
    begin_test("reasons");
    send(0, 100, 0, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 65, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 3, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 9, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 0, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 4097, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 10, 5, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 10, 2, 15, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 10, 2, 257, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 10, 0, 16, 0, 0, 0, 1, id);
    send(0, 2, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, -50, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 100, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 104, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(0, 120, 4, 8, 10, 0, 15, 0, 0, 0, 0, id);
    cfg_enable[3] = 1'b0;
    send(3, 100, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    cfg_enable[3] = 1'b1;
    send(40, 100, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    send(16, 100, 4, 8, 10, 0, 16, 0, 0, 0, 0, id);
    drain(2000);
    finish_test();
    total_errors += errors;

    // found bursts with launch at the replayed sample, descriptor after tlast
    begin_test("found");
    send_simple(1, 60, 8, 100, 1, 5, id);
    send_simple(1, 200, 2, 50, 1, 0, id);
    send_simple(2, 60, 64, 20, 1, 127, id);
    send_simple(2, 300, 4, 20, 0, 0, id);
    send(5, 80, 16, 8, 300, 4, 16, 1, 9, `CNR_OUT_MISSED, 0, id);
    drain(2000);
    finish_test();
    total_errors += errors;

    // abutting windows, wide then narrow with another preamble length
    begin_test("abutting");
    send(4, 60, 64, 8, 30, 0, 16, 1, 100, `CNR_OUT_FOUND, 0, id);
    send(4, 60 + 128, 4, 4, 30, 0, 16, 1, 3, `CNR_OUT_FOUND, 0, id);
    send(4, 60 + 128 + 8, 1, 8, 1, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, id);
    drain(2000);
    finish_test();
    total_errors += errors;

    // overlapping footprints, the 4-symbol guard and the closest footprints admitted
    begin_test("overlap");
    send(6, 60, 1, 4, 1, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    send(6, 60 + 2 * (33 + 4), 1, 4, 1, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    send(6, 60 + 4 * (33 + 4) - 6, 1, 4, 1, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    send(6, 60 + 2 * (33 + 4) + 2 * 32 + 9, 1, 4, 1, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    send(6, 60 + 2 * (33 + 4) + 4 * 32 + 17, 1, 4, 1, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    drain(2000);
    finish_test();
    total_errors += errors;

    // late windows behind an idle carrier and a result after the launch sample
    begin_test("late");
    send_simple(7, 40, 2, 10, 1, 0, id);
    send_simple(7, 46, 2, 10, 1, 0, id);
    send_simple(7, 200, 2, 10, 0, 0, id);
    wait_frames(45);
    idle[7] = 1;
    wait_frames(15);
    idle[7] = 0;
    send(8, 40, 1, 8, 10, 0, 16, 1, 1, `CNR_OUT_FOUND, 0, id);
    wins[id].plan_res_delay = (D + 2) * N;
    drain(3000);
    finish_test();
    total_errors += errors;

    // descriptors in command order, a found one held until its tlast report
    begin_test("retire_order");
    hold_tlast = 1'b1;
    send_simple(9, 40, 2, 10, 1, 0, id);
    send_simple(9, 60, 2, 10, 0, 0, id);
    send(9, 80, 2, 8, 10, 0, 16, 0, 0, 0, 1, id);
    wait_frames(700);
    if (unreported[9].size() != 3) fail("descriptor overtook a found burst without tlast");
    hold_tlast = 1'b0;
    drain(2000);
    finish_test();
    total_errors += errors;

    // gap flags of a window
    begin_test("gap");
    send_simple(10, 40, 4, 10, 0, 0, id);
    send_simple(10, 400, 4, 10, 0, 0, id);
    wait_frames(60);
    gap_next[10] = 1;
    drain(2000);
    finish_test();
    total_errors += errors;

    // full queue holds every carrier, flush releases it
    begin_test("queue_full");
    for (int i = 0; i < QD; i++) send_simple(11, 1000 + 10 * i, 2, 10, 0, 0, id);
    fork
      send_simple(11, 1200, 2, 10, 0, 0, id);
    join_none
    wait_frames(3);
    if (s_axis_cmd_tready) fail("tready high with the addressed queue full");
    if (!carrier_busy[11]) fail("carrier_busy low with windows queued");
    flush(0, 11, 0);
    wait fork;
    drain(4000);
    if (carrier_busy != '0) fail("carrier_busy after every descriptor");
    finish_test();
    total_errors += errors;

    // flush and realign with windows queued and a burst in flight
    begin_test("flush");
    send(12, 40, 2, 8, 2000, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    wins[id].plan_burst = 100000;
    send_simple(12, 3000, 2, 10, 1, 0, id);
    send_simple(13, 3000, 2, 10, 1, 0, id);
    wait_frames(40 + D + 20);
    flush(0, 12, 0);
    wait_frames(20);
    send_simple(12, 100, 2, 10, 0, 0, id);
    send_simple(14, 3000, 2, 10, 1, 0, id);
    wait_frames(10);
    flush(0, 0, 1);
    drain(3000);
    finish_test();
    total_errors += errors;

    // flush and realign meeting a missed window that waits for release, a found burst that
    // waits for its tlast report, and a command taken the cycle before the request arrives
    begin_test("flush_meeting");
    rel_stall = 1'b1;
    wait_frames(2);
    send_simple(1, 40, 2, 10, 0, 0, id);
    send_simple(1, 60, 2, 10, 0, 0, id);
    wait_frames(60 + 4 + 2 * MP + 20);
    if (!wins[id].final_known) fail("second missed window has no outcome before the flush");
    flush(0, 1, 0);
    wait_frames(5);
    flush(0, 0, 1);
    wait_frames(5);
    rel_stall = 1'b0;
    hold_tlast = 1'b1;
    test_base = longint'(frame_index);
    send_simple(2, 40, 2, 10, 1, 0, id);
    begin
      int limit;
      limit = 0;
      while (!wins[id].status_in && limit < (40 + D + 200) * N) begin
        @(posedge clk);
        limit++;
      end
      if (!wins[id].status_in) fail("found burst has no status report");
    end
    flush(0, 2, 0);
    wait_frames(5);
    hold_tlast = 1'b0;
    test_base = longint'(frame_index);
    send_simple(3, 200, 2, 10, 1, 0, id);
    begin
      int newest;
      newest = wins.size();
      fork
        send_simple(3, 260, 2, 10, 1, 0, id);
      join_none
      do @(posedge clk); while (!(s_axis_cmd_tvalid && s_axis_cmd_tready));
      request(0, 3, 0, newest);
      wait fork;
    end
    drain(3000);
    finish_test();
    total_errors += errors;

    // counter load with windows queued
    begin_test("counter_load");
    send_simple(15, 80, 2, 10, 1, 1, id);
    send_simple(0, 90, 2, 10, 1, 1, id);
    wait_frames(20);
    counter_offset = counter_offset + 48'd100000;
    send_simple(15, 200, 2, 10, 1, 1, id);
    wait_frames(20);
    counter_offset = counter_offset - 48'd300000;
    drain(3000);
    finish_test();
    total_errors += errors;

    // counter load that takes effect in the cycle after a command's handshake
    begin_test("counter_load_handshake");
    foreach (load_steps[i]) begin
      fork
        send_simple(4 + i, 120 + 40 * i, 2, 10, 1, 0, id);
      join_none
      do @(posedge clk); while (!(s_axis_cmd_tvalid && s_axis_cmd_tready));
      counter_offset <= counter_offset + 48'(load_steps[i]);
      wait fork;
    end
    drain(3000);
    finish_test();
    total_errors += errors;

    // shortest bursts streaming on several carriers at the shortest and longest lead
    for (int pass = 0; pass < 2; pass++) begin
      int stream_lead;
      stream_lead = (pass == 0) ? STREAM_LEAD_MIN : STREAM_LEAD_MAX;
      begin_test(pass == 0 ? "stream_min_lead" : "stream_max_lead");
      for (int i = 0; i < 30; i++) begin
        while (longint'(frame_index) < test_base + 74 * i) @(posedge clk);
        for (int c = 0; c < 4; c++) begin
          send(c, 74 * i + stream_lead, 1, 4, 1, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
        end
      end
      if (max_wait > 3) fail($sformatf("command stalled %0d cycles", max_wait));
      drain(3000);
      for (int i = test_first; i < wins.size(); i++)
      if (wins[i].c < 4 && wins[i].final_known && wins[i].exp_outcome != `CNR_OUT_FOUND)
        fail($sformatf("stream window tag %0d not found (reason %0d)", wins[i].tag,
                       wins[i].exp_reason));
      finish_test();
      total_errors += errors;
      reset_all();
      wait_frames(2);
    end

    // leads at the carries of the split lead subtraction, with an offset that borrows from the
    // high half; windows far ahead are flushed once the others have their descriptors
    begin_test("lead_limits");
    counter_offset = 48'h1234_56FF_FFF0;
    send_simple(0, 4 - 1, 1, 10, 1, 0, id);
    send_simple(1, -1, 1, 10, 1, 0, id);
    send_simple(2, -(test_base / 2), 1, 10, 1, 0, id);
    send_simple(3, 48'h1_0000 + 4 - 1, 1, 10, 1, 0, id);
    send_simple(4, 48'h1_0000 - 1, 1, 10, 1, 0, id);
    send_simple(5, 48'h100_0000 - 1, 1, 10, 1, 0, id);
    send_simple(6, 48'h100_0000 + 4 - 1, 1, 10, 1, 0, id);
    send_simple(7, 48'h7FFF_0000_0003, 1, 10, 1, 0, id);
    wait_frames(20);
    flush(1, 0, 0);
    drain(3000);
    for (int i = test_first; i < wins.size(); i++)
    if (wins[i].c < 3 && !(wins[i].final_known && wins[i].exp_reason == `CNR_RSN_TOO_CLOSE))
      fail($sformatf("window tag %0d on carrier %0d is not expected too close", wins[i].tag,
                     wins[i].c));
    finish_test();
    total_errors += errors;

    // reset in mid-traffic and a command in the first cycle after it
    begin_test("reset");
    send_simple(1, 40, 2, 10, 1, 0, id);
    send_simple(2, 300, 2, 10, 1, 0, id);
    wait_frames(40 + D + 10);
    reset_all();
    @(posedge clk);
    send_simple(3, 40, 2, 10, 1, 2, id);
    drain(2000);
    finish_test();
    total_errors += errors;

    // a window that ends late at the open search head, after a reset that leaves the first-sample
    // words of the list positions from before it; sample numbers restart at 0 after each reset
    // as the ingest's do, so the stale word of position 1 lies ahead of the samples that follow
    begin_test("late_open_head");
    reset_all();
    snum[5] = 0;
    wait_frames(2);
    send_simple(5, 300, 2, 10, 0, 0, id);
    send_simple(5, 400, 2, 10, 0, 0, id);
    drain(2000);
    reset_all();
    snum[5] = 0;
    wait_frames(2);
    test_base = longint'(frame_index);
    send_simple(5, 40, 2, 10, 0, 0, id);
    send_simple(5, 44, 2, 10, 1, 0, id);
    send_simple(5, 100, 2, 10, 1, 1, id);
    while (frame < test_base + 36) @(posedge clk);
    idle[5] = 1;
    while (frame < test_base + 50) @(posedge clk);
    idle[5] = 0;
    drain(3000);
    for (int i = test_first; i < wins.size(); i++)
    if (wins[i].tag == tag_next - 2 && wins[i].exp_reason != `CNR_RSN_LATE)
      fail("window behind the idle span is not late at the open head");
    finish_test();
    total_errors += errors;

    // a narrow window and the next one a few samples after it on carriers with idle slots,
    // where records without a sample carry a later frame than those with one
    begin_test("slow_carrier");
    reset_all();
    wait_frames(2);
    test_base = longint'(frame_index);
    rate[13] = 2;
    rate[14] = 4;
    begin
      longint lead;
      int narrow[2];
      int after[3];
      lead = 64 - ((test_base + 64) % 4);
      send(13, lead, 2, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, narrow[0]);
      send(13, lead + 12, 3, 4, 20, 0, 16, 1, 3, `CNR_OUT_FOUND, 0, after[0]);
      send(13, lead + 24, 1, 4, 1, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, after[1]);
      send(14, lead, 2, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, narrow[1]);
      send(14, lead + 24, 3, 4, 20, 0, 16, 1, 3, `CNR_OUT_FOUND, 0, after[2]);
      drain(4000);
      foreach (after[i])
      if (!wins[after[i]].searched)
        fail($sformatf("window tag %0d was not searched", wins[after[i]].tag));
      if (wins[after[0]].exp_outcome != `CNR_OUT_FOUND || wins[after[2]].exp_outcome != `CNR_OUT_FOUND)
        fail("burst after the narrow window not found");
    end
    rate[13] = 1;
    rate[14] = 1;
    finish_test();
    total_errors += errors;

    // a drop counts only from the first candidate to the end of the last candidate's preamble
    begin_test("gap_span");
    begin
      int border[2];
      int nest[3];
      int split[2];
      send(10, 40, 2, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, border[0]);
      send(10, 300, 2, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, border[1]);
      send(10, 600, 1, 8, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, nest[0]);
      send(10, 602, 1, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, nest[1]);
      send(10, 604, 1, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, nest[2]);
      send(10, 900, 2, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, split[0]);
      send(10, 904, 1, 4, 10, 0, 16, 0, 0, `CNR_OUT_FOUND, 0, split[1]);
      wait_opened(border[0]);
      drop_at(10, wins[border[0]].first + 65);
      wait_opened(border[1]);
      drop_at(10, wins[border[1]].first + 66);
      wait_opened(nest[2]);
      drop_at(10, wins[nest[0]].first + 100);
      wait_opened(split[0]);
      drop_at(10, wins[split[0]].first + 3);
      wait_opened(split[1]);
      drop_at(10, wins[split[0]].first + 90);
      drain(3000);
      if (!wins[border[0]].gap || wins[border[1]].gap || !wins[nest[0]].gap || wins[nest[1]].gap ||
          wins[nest[2]].gap || !wins[split[0]].gap || wins[split[1]].gap)
        fail("gap spans of the model");
    end
    finish_test();
    total_errors += errors;

    // a flush that takes a burst in flight while its carrier has no samples
    begin_test("abort_idle");
    send(15, 40, 2, 8, 2000, 0, 16, 1, 0, `CNR_OUT_FOUND, 0, id);
    wins[id].plan_burst = 100000;
    while (!wins[id].launched) @(negedge clk);
    wait_frames(5);
    idle[15] = 1;
    wait_frames(2);
    flush(0, 15, 0);
    wait_frames(6);
    idle[15] = 0;
    wait_frames(4);
    if (want_abort[15]) fail("no abort tag after the flush");
    drain(3000);
    finish_test();
    total_errors += errors;

    if (total_errors == 0 && checks > 0 && descriptors > 0) begin
      $display("bench done: %0d checks, %0d descriptors", checks, descriptors);
      $finish;
    end else begin
      $display("bench failed: %0d errors", total_errors);
      $fatal(1);
    end
  end

  initial begin
    #20000000;
    $display("FAIL timeout");
    $fatal(1);
  end

endmodule
