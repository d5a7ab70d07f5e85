`include "cnr_defs.vh"

module cnr_burst_ctrl #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer REPLAY_DEPTH = 512,
    parameter integer QUEUE_DEPTH  = 16,
    parameter integer SEARCH_DELAY = 2 * MAX_PREAMBLE - 1,
    parameter integer DEPTH_CHECK  = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire                  s_axis_cmd_tvalid,
    output wire                  s_axis_cmd_tready,
    input  wire [`CNR_CMD_W-1:0] s_axis_cmd_tdata,

    input wire [`CNR_FRAME_W-1:0] frame_index,
    input wire [`CNR_FRAME_W-1:0] counter_offset,
    input wire                    realign_event,
    input wire [NUM_CARRIERS-1:0] cfg_enable,
    input wire [            15:0] cfg_min_lead,
    input wire                    flush_req,
    input wire                    flush_all,
    input wire [  `CNR_CAR_W-1:0] flush_carrier,

    output wire [NUM_CARRIERS-1:0] carrier_busy,
    output wire                    stat_cmd,

    input wire                    mf_valid,
    input wire [  `CNR_CAR_W-1:0] mf_carrier,
    input wire                    mf_sample_valid,
    input wire                    mf_gap,
    input wire [`CNR_FRAME_W-1:0] mf_frame,
    input wire [ `CNR_SNUM_W-1:0] mf_sample_num,

    output wire                   srch_valid,
    output wire [ `CNR_CAR_W-1:0] srch_carrier,
    output wire                   srch_active,
    output wire                   srch_first,
    output wire                   srch_last,
    output wire [ `CNR_SEG_W-1:0] srch_segments,
    output wire [`CNR_QIDX_W-1:0] srch_qidx,
    output wire [`CNR_CAND_W-1:0] srch_index,

    input wire                     res_valid,
    // verilator lint_off UNUSEDSIGNAL
    // carrier and queue index keep the top-level widths, a build uses the low bits it needs
    input wire [   `CNR_CAR_W-1:0] res_carrier,
    input wire [  `CNR_QIDX_W-1:0] res_qidx,
    // verilator lint_on UNUSEDSIGNAL
    input wire                     res_found,
    input wire [  `CNR_CAND_W-1:0] res_index,
    input wire [  `CNR_FRAC_W-1:0] res_frac,
    input wire [ `CNR_PHASE_W-1:0] res_freq,
    input wire [  `CNR_GAIN_W-1:0] res_gain,
    input wire [`CNR_METRIC_W-1:0] res_peak,
    input wire [`CNR_METRIC_W-1:0] res_runner,
    input wire [`CNR_METRIC_W-1:0] res_thresh,

    output wire                     rpl_valid,
    output wire [   `CNR_CAR_W-1:0] rpl_carrier,
    output wire                     rpl_launch,
    output wire                     rpl_abort,
    output wire [  `CNR_QIDX_W-1:0] rpl_qidx,
    output wire [   `CNR_MOD_W-1:0] rpl_mod,
    output wire [   `CNR_SEG_W-1:0] rpl_segments,
    output wire [   `CNR_PAY_W-1:0] rpl_payload,
    output wire [  `CNR_PLEN_W-1:0] rpl_pilot_len,
    output wire [`CNR_PSPACE_W-1:0] rpl_pilot_space,
    output wire [  `CNR_FRAC_W-1:0] rpl_frac,
    output wire [ `CNR_PHASE_W-1:0] rpl_freq,
    output wire [  `CNR_GAIN_W-1:0] rpl_gain,

    input wire                           ret_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [         `CNR_CAR_W-1:0] ret_carrier,
    input wire [        `CNR_QIDX_W-1:0] ret_qidx,
    // verilator lint_on UNUSEDSIGNAL
    input wire                           ret_tlast,
    input wire [         `CNR_OUT_W-1:0] ret_outcome,
    input wire [         `CNR_RSN_W-1:0] ret_reason,
    input wire                           ret_tlock,
    input wire                           ret_clock,
    input wire                           ret_frozen,
    input wire [        `CNR_SLIP_W-1:0] ret_slips,
    input wire [       `CNR_PHASE_W-1:0] ret_fine_freq,
    input wire [    `CNR_FRAME_LO_W-1:0] ret_arrival_lo,
    input wire [`CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac,
    input wire [       `CNR_COUNT_W-1:0] ret_count,
    input wire                           ret_overflow,
    input wire [       `CNR_COUNT_W-1:0] ret_erasures,
    input wire                           ret_gap,
    input wire                           ret_trunc,

    output wire                           rel_valid,
    input  wire                           rel_ready,
    output wire [         `CNR_OUT_W-1:0] rel_outcome,
    output wire [         `CNR_RSN_W-1:0] rel_reason,
    output wire [         `CNR_TAG_W-1:0] rel_tag,
    output wire [                    7:0] rel_carrier,
    output wire [       `CNR_FRAME_W-1:0] rel_start,
    output wire [    `CNR_FRAME_LO_W-1:0] rel_start_lo,
    output wire [       `CNR_PHASE_W-1:0] rel_freq,
    output wire [        `CNR_GAIN_W-1:0] rel_gain,
    output wire [      `CNR_METRIC_W-1:0] rel_peak,
    output wire [      `CNR_METRIC_W-1:0] rel_runner,
    output wire [      `CNR_METRIC_W-1:0] rel_thresh,
    output wire                           rel_tlock,
    output wire                           rel_clock,
    output wire                           rel_frozen,
    output wire [        `CNR_SLIP_W-1:0] rel_slips,
    output wire [       `CNR_PHASE_W-1:0] rel_fine_freq,
    output wire [    `CNR_FRAME_LO_W-1:0] rel_arrival_lo,
    output wire [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac,
    output wire [       `CNR_COUNT_W-1:0] rel_count,
    output wire                           rel_overflow,
    output wire [       `CNR_COUNT_W-1:0] rel_erasures,
    output wire                           rel_gap,
    output wire                           rel_trunc
);

  localparam integer CIDX_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer QBITS = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam integer PTR_W = QBITS + 1;
  localparam integer ADDR_W = CIDX_W + QBITS;
  localparam integer ENTRIES = NUM_CARRIERS * QUEUE_DEPTH;
  localparam integer FOOT_HALF = 5;
  localparam integer GAP_HOLD_W = 11;

  // read at the record, written two cycles later, read again at the next visit
  localparam integer SEARCH_SPAN = 3;

  // shortest burst stream: 32-symbol preamble, one data symbol, 4-symbol guard
  localparam integer SHORT_PERIOD = 2 * (32 + 1 + 4);
  localparam integer STREAM_NEED = REPLAY_DEPTH + SHORT_PERIOD + 2 * MAX_PREAMBLE;
  localparam integer LAUNCH_NEED = 2 * `CNR_WIN_MAX + SEARCH_DELAY + `CNR_LAUNCH_LEAD;

  generate
    if (QUEUE_DEPTH < 2 || (1 << QBITS) != QUEUE_DEPTH || QUEUE_DEPTH > (1 << `CNR_QIDX_W)) begin : g_bad_queue
      cnr_elab_error_queue_depth u_error ();
    end
    if (SEARCH_SPAN > `CNR_LOOP_SPAN || SEARCH_SPAN > NUM_CARRIERS) begin : g_bad_span
      cnr_elab_error_loop_span u_error ();
    end
    if (SEARCH_DELAY < 1 || 2 * `CNR_WIN_MAX + SEARCH_DELAY >= (1 << GAP_HOLD_W)) begin : g_bad_delay
      cnr_elab_error_search_delay u_error ();
    end
    if (DEPTH_CHECK != 0 && ((QUEUE_DEPTH - 1) * SHORT_PERIOD < STREAM_NEED ||
                             REPLAY_DEPTH < LAUNCH_NEED)) begin : g_bad_depth
      cnr_elab_error_queue_for_replay u_error ();
    end
  endgenerate

  localparam [3:0] E_FREE = 4'd0;
  localparam [3:0] E_PENDING = 4'd1;
  localparam [3:0] E_QUEUED = 4'd2;
  localparam [3:0] E_ACQ = 4'd3;
  localparam [3:0] E_FOUND = 4'd4;
  localparam [3:0] E_LAUNCHED = 4'd5;
  localparam [3:0] E_TAIL = 4'd6;
  localparam [3:0] E_INTAKE = 4'd8;
  localparam [3:0] E_LATE = 4'd9;
  localparam [3:0] E_NO_PEAK = 4'd10;
  localparam [3:0] E_OVERLAP = 4'd11;
  localparam [3:0] E_PASSED = 4'd12;
  localparam [3:0] E_RETIRED = 4'd13;

  integer c;
  integer e;
  genvar g;

  // queue pointers, in command order per carrier
  wire [NUM_CARRIERS*PTR_W-1:0] intake_ptr_flat;
  wire [PTR_W-1:0] intake_ptr[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] demod_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] report_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] window_tail_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] open_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] eval_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] flush_count_reg[0:NUM_CARRIERS-1];
  reg [NUM_CARRIERS-1:0] flush_realign_reg;
  reg [3:0] entry_state_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] window_gap_reg;

  wire [NUM_CARRIERS-1:0] queue_full;
  wire [NUM_CARRIERS-1:0] flush_mask;

  generate
    for (g = 0; g < NUM_CARRIERS; g = g + 1) begin : g_carrier
      wire [PTR_W-1:0] used = intake_ptr[g] - report_ptr_reg[g];
      assign intake_ptr[g] = intake_ptr_flat[g*PTR_W+:PTR_W];
      assign queue_full[g] = used[QBITS];
      assign carrier_busy[g] = (used != {PTR_W{1'b0}});
      assign flush_mask[g] = realign_event ||
          (flush_req && (flush_all || (flush_carrier == g[`CNR_CAR_W-1:0])));
    end
  endgenerate

  // intake and validation
  wire alloc_valid;
  wire [CIDX_W-1:0] alloc_carrier;
  wire [QBITS-1:0] alloc_qidx;
  wire vrd_valid;
  wire [CIDX_W-1:0] vrd_carrier;
  wire [PTR_W-1:0] vrd_ptr;
  wire vrd_ok;
  wire [`CNR_RSN_W-1:0] vrd_reason;
  wire [`CNR_FRAME_W-1:0] vrd_start_int;
  wire [`CNR_FRAME_W-1:0] vrd_start_cmd;
  wire [`CNR_TAG_W-1:0] vrd_tag;
  wire [`CNR_WIN_W-1:0] vrd_window;
  wire [`CNR_SEG_W-1:0] vrd_segments;
  wire ln_valid;
  wire [CIDX_W-1:0] ln_carrier;
  wire [QBITS-1:0] ln_qidx;
  wire [`CNR_MOD_W-1:0] ln_mod;
  wire [`CNR_SEG_W-1:0] ln_segments;
  wire [`CNR_PAY_W-1:0] ln_payload;
  wire [`CNR_PLEN_W-1:0] ln_pilot_len;
  wire [`CNR_PSPACE_W-1:0] ln_pilot_space;
  wire [15:0] ln_span;
  wire rng_valid;
  wire rng_ready;
  wire [7:0] rng_carrier;
  wire [`CNR_FRAME_W-1:0] rng_start;
  wire [`CNR_TAG_W-1:0] rng_tag;

  cnr_bc_intake #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .CIDX_W      (CIDX_W),
      .QBITS       (QBITS),
      .FOOT_HALF   (FOOT_HALF)
  ) u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_cmd_tvalid(s_axis_cmd_tvalid),
      .s_axis_cmd_tready(s_axis_cmd_tready),
      .s_axis_cmd_tdata (s_axis_cmd_tdata),
      .frame_index      (frame_index),
      .counter_offset   (counter_offset),
      .cfg_enable       (cfg_enable),
      .cfg_min_lead     (cfg_min_lead),
      .queue_full       (queue_full),
      .stat_cmd         (stat_cmd),
      .intake_ptr_flat  (intake_ptr_flat),
      .alloc_valid      (alloc_valid),
      .alloc_carrier    (alloc_carrier),
      .alloc_qidx       (alloc_qidx),
      .vrd_valid        (vrd_valid),
      .vrd_carrier      (vrd_carrier),
      .vrd_ptr          (vrd_ptr),
      .vrd_ok           (vrd_ok),
      .vrd_reason       (vrd_reason),
      .vrd_start_int    (vrd_start_int),
      .vrd_start_cmd    (vrd_start_cmd),
      .vrd_tag          (vrd_tag),
      .vrd_window       (vrd_window),
      .vrd_segments     (vrd_segments),
      .ln_valid         (ln_valid),
      .ln_carrier       (ln_carrier),
      .ln_qidx          (ln_qidx),
      .ln_mod           (ln_mod),
      .ln_segments      (ln_segments),
      .ln_payload       (ln_payload),
      .ln_pilot_len     (ln_pilot_len),
      .ln_pilot_space   (ln_pilot_space),
      .ln_span          (ln_span),
      .rng_valid        (rng_valid),
      .rng_ready        (rng_ready),
      .rng_carrier      (rng_carrier),
      .rng_start        (rng_start),
      .rng_tag          (rng_tag)
  );

  // a verdict for a flushed entry does not join the window list
  wire [PTR_W-1:0] vrd_offset = vrd_ptr - report_ptr_reg[vrd_carrier];
  wire vrd_flushed = (vrd_offset < flush_count_reg[vrd_carrier]) || flush_mask[vrd_carrier];
  wire window_push = vrd_valid && vrd_ok && !vrd_flushed;
  wire [ADDR_W-1:0] vrd_addr = {vrd_carrier, vrd_ptr[QBITS-1:0]};
  wire [ADDR_W-1:0] push_addr = {vrd_carrier, window_tail_reg[vrd_carrier][QBITS-1:0]};
  wire [ADDR_W-1:0] alloc_addr = {alloc_carrier, alloc_qidx};

  // heads of the matched-filter record's carrier
  wire [CIDX_W-1:0] mf_cidx = mf_carrier[CIDX_W-1:0];
  wire [PTR_W-1:0] mf_open_ptr = open_ptr_reg[mf_cidx];
  wire [PTR_W-1:0] mf_eval_ptr = eval_ptr_reg[mf_cidx];
  wire [PTR_W-1:0] mf_demod_ptr = demod_ptr_reg[mf_cidx];
  wire [ADDR_W-1:0] mf_open_addr = {mf_cidx, mf_open_ptr[QBITS-1:0]};
  wire [ADDR_W-1:0] mf_eval_addr = {mf_cidx, mf_eval_ptr[QBITS-1:0]};
  wire [ADDR_W-1:0] mf_demod_addr = {mf_cidx, mf_demod_ptr[QBITS-1:0]};
  wire [3:0] mf_demod_state = entry_state_reg[mf_demod_addr];

  // window list words
  wire [QBITS-1:0] open_qidx;
  wire [`CNR_FRAME_W-1:0] open_start;
  wire [QBITS-1:0] eval_qidx;
  wire [`CNR_WIN_W-1:0] eval_window;
  wire [`CNR_SEG_W-1:0] eval_segments;
  wire [`CNR_SNUM_W-1:0] eval_first;
  wire [`CNR_SNUM_W-1:0] demod_first;
  wire [`CNR_MOD_W-1:0] demod_mod;
  wire [`CNR_SEG_W-1:0] demod_segments;
  wire [`CNR_PAY_W-1:0] demod_payload;
  wire [`CNR_PLEN_W-1:0] demod_pilot_len;
  wire [`CNR_PSPACE_W-1:0] demod_pilot_space;
  wire [15:0] demod_span;
  wire [`CNR_CAND_W-1:0] demod_index;
  wire [`CNR_FRAC_W-1:0] demod_frac;
  wire [`CNR_PHASE_W-1:0] demod_freq;
  wire [`CNR_GAIN_W-1:0] demod_gain;

  // search updates
  wire [CIDX_W-1:0] upd_carrier;
  wire open_advance;
  wire eval_advance;
  wire demod_advance;
  wire first_write;
  wire [QBITS-1:0] first_pos;
  wire [QBITS-1:0] first_qidx;
  wire [`CNR_SNUM_W-1:0] first_sample;
  wire open_late;
  wire [QBITS-1:0] open_late_qidx;
  wire eval_done;
  wire eval_late;
  wire [QBITS-1:0] eval_done_qidx;
  wire eval_gap;
  wire launch_go;
  wire launch_overlap;
  wire launch_passed;

  // acquisition results and retire
  wire [ADDR_W-1:0] res_addr = {res_carrier[CIDX_W-1:0], res_qidx[QBITS-1:0]};
  wire res_hit = res_valid && (entry_state_reg[res_addr] == E_ACQ);
  wire [ADDR_W-1:0] ret_addr = {ret_carrier[CIDX_W-1:0], ret_qidx[QBITS-1:0]};
  wire [3:0] ret_state = entry_state_reg[ret_addr];
  wire ret_status_hit = ret_valid && !ret_tlast && (ret_state == E_LAUNCHED);
  wire ret_tail_hit = ret_valid && ret_tlast && (ret_state == E_TAIL);

  cnr_bc_search #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .SEARCH_DELAY(SEARCH_DELAY),
      .CIDX_W      (CIDX_W),
      .QBITS       (QBITS),
      .FOOT_HALF   (FOOT_HALF),
      .GAP_HOLD_W  (GAP_HOLD_W)
  ) u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .mf_valid         (mf_valid),
      .mf_carrier       (mf_carrier),
      .mf_sample_valid  (mf_sample_valid),
      .mf_gap           (mf_gap),
      .mf_frame         (mf_frame),
      .mf_sample_num    (mf_sample_num),
      .flush_mask       (flush_mask),
      .head_open_has    (mf_open_ptr != window_tail_reg[mf_cidx]),
      .head_open_pos    (mf_open_ptr[QBITS-1:0]),
      .head_eval_has    (mf_eval_ptr != mf_open_ptr),
      .head_demod_has   (mf_demod_ptr != intake_ptr[mf_cidx]),
      .head_demod_found (mf_demod_state == E_FOUND),
      .head_demod_done  (mf_demod_state[3]),
      .head_demod_qidx  (mf_demod_ptr[QBITS-1:0]),
      .open_qidx        (open_qidx),
      .open_start       (open_start),
      .eval_qidx        (eval_qidx),
      .eval_window      (eval_window),
      .eval_segments    (eval_segments),
      .eval_first       (eval_first),
      .demod_first      (demod_first),
      .demod_mod        (demod_mod),
      .demod_segments   (demod_segments),
      .demod_payload    (demod_payload),
      .demod_pilot_len  (demod_pilot_len),
      .demod_pilot_space(demod_pilot_space),
      .demod_span       (demod_span),
      .demod_index      (demod_index),
      .demod_frac       (demod_frac),
      .demod_freq       (demod_freq),
      .demod_gain       (demod_gain),
      .ret_status_valid (ret_status_hit),
      .ret_carrier      (ret_carrier[CIDX_W-1:0]),
      .ret_qidx         (ret_qidx[QBITS-1:0]),
      .upd_carrier      (upd_carrier),
      .open_advance     (open_advance),
      .eval_advance     (eval_advance),
      .demod_advance    (demod_advance),
      .first_write      (first_write),
      .first_pos        (first_pos),
      .first_qidx       (first_qidx),
      .first_sample     (first_sample),
      .open_late        (open_late),
      .open_late_qidx   (open_late_qidx),
      .eval_done        (eval_done),
      .eval_late        (eval_late),
      .eval_done_qidx   (eval_done_qidx),
      .eval_gap         (eval_gap),
      .launch_go        (launch_go),
      .launch_overlap   (launch_overlap),
      .launch_passed    (launch_passed),
      .srch_valid       (srch_valid),
      .srch_carrier     (srch_carrier),
      .srch_active      (srch_active),
      .srch_first       (srch_first),
      .srch_last        (srch_last),
      .srch_segments    (srch_segments),
      .srch_qidx        (srch_qidx),
      .srch_index       (srch_index),
      .rpl_valid        (rpl_valid),
      .rpl_carrier      (rpl_carrier),
      .rpl_launch       (rpl_launch),
      .rpl_abort        (rpl_abort),
      .rpl_qidx         (rpl_qidx),
      .rpl_mod          (rpl_mod),
      .rpl_segments     (rpl_segments),
      .rpl_payload      (rpl_payload),
      .rpl_pilot_len    (rpl_pilot_len),
      .rpl_pilot_space  (rpl_pilot_space),
      .rpl_frac         (rpl_frac),
      .rpl_freq         (rpl_freq),
      .rpl_gain         (rpl_gain)
  );

  wire [ADDR_W-1:0] upd_demod_addr = {upd_carrier, demod_ptr_reg[upd_carrier][QBITS-1:0]};

  // report heads
  wire [NUM_CARRIERS-1:0] head_ready;
  wire [NUM_CARRIERS*`CNR_OUT_W-1:0] head_outcome_flat;
  wire [NUM_CARRIERS*`CNR_RSN_W-1:0] head_reason_flat;
  wire [NUM_CARRIERS-1:0] head_reason_ram;
  wire [NUM_CARRIERS-1:0] head_status_outcome;
  wire [NUM_CARRIERS-1:0] head_status_ok;
  wire [NUM_CARRIERS-1:0] head_acq_ok;
  wire [NUM_CARRIERS-1:0] head_gap;
  wire [NUM_CARRIERS*QBITS-1:0] report_qidx_flat;

  generate
    for (g = 0; g < NUM_CARRIERS; g = g + 1) begin : g_head
      wire [ADDR_W-1:0] addr = {g[CIDX_W-1:0], report_ptr_reg[g][QBITS-1:0]};
      wire [3:0] state = entry_state_reg[addr];
      wire flushed = (flush_count_reg[g] != {PTR_W{1'b0}});
      wire unfinished = (state == E_QUEUED) || (state == E_ACQ) || (state == E_FOUND);
      wire missed = (state == E_NO_PEAK) || (state == E_OVERLAP);
      assign report_qidx_flat[g*QBITS+:QBITS] = report_ptr_reg[g][QBITS-1:0];
      assign head_ready[g] = (report_ptr_reg[g] != demod_ptr_reg[g]) &&
          (state[3] || (flushed && unfinished));
      assign head_outcome_flat[g*`CNR_OUT_W+:`CNR_OUT_W] = (missed && !flushed) ?
          `CNR_OUT_MISSED : `CNR_OUT_ABORTED;
      assign head_reason_flat[g*`CNR_RSN_W+:`CNR_RSN_W] = flushed ?
          (flush_realign_reg[g] ? `CNR_RSN_REALIGN : `CNR_RSN_FLUSH) :
          (state == E_NO_PEAK) ? `CNR_RSN_NO_PEAK : (state == E_OVERLAP) ? `CNR_RSN_OVERLAP :
          `CNR_RSN_LATE;
      assign head_reason_ram[g] = !flushed && (state == E_INTAKE);
      assign head_status_outcome[g] = !flushed && (state == E_RETIRED);
      assign head_status_ok[g] = (state == E_RETIRED);
      assign head_acq_ok[g] = (state == E_FOUND) || missed || (state == E_PASSED) ||
          (state == E_RETIRED);
      assign head_gap[g] = window_gap_reg[addr];
    end
  endgenerate

  wire grant_valid;
  wire [CIDX_W-1:0] grant_carrier;
  wire report_rd_en;
  wire [ADDR_W-1:0] report_rd_addr;

  // pointers and flush
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_realign_reg <= {NUM_CARRIERS{1'b0}};
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        demod_ptr_reg[c] <= {PTR_W{1'b0}};
        report_ptr_reg[c] <= {PTR_W{1'b0}};
        window_tail_reg[c] <= {PTR_W{1'b0}};
        open_ptr_reg[c] <= {PTR_W{1'b0}};
        eval_ptr_reg[c] <= {PTR_W{1'b0}};
        flush_count_reg[c] <= {PTR_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        if (grant_valid && (grant_carrier == c[CIDX_W-1:0])) begin
          report_ptr_reg[c] <= report_ptr_reg[c] + 1'b1;
        end
        if (flush_mask[c]) begin
          demod_ptr_reg[c] <= intake_ptr[c];
          open_ptr_reg[c] <= window_tail_reg[c];
          eval_ptr_reg[c] <= window_tail_reg[c];
          flush_realign_reg[c] <= realign_event;
          flush_count_reg[c] <= intake_ptr[c] - report_ptr_reg[c] -
              {{(PTR_W - 1) {1'b0}}, grant_valid && (grant_carrier == c[CIDX_W-1:0])};
        end else begin
          if (window_push && (vrd_carrier == c[CIDX_W-1:0])) begin
            window_tail_reg[c] <= window_tail_reg[c] + 1'b1;
          end
          if (upd_carrier == c[CIDX_W-1:0]) begin
            if (open_advance) begin
              open_ptr_reg[c] <= open_ptr_reg[c] + 1'b1;
            end
            if (eval_advance) begin
              eval_ptr_reg[c] <= eval_ptr_reg[c] + 1'b1;
            end
            if (demod_advance) begin
              demod_ptr_reg[c] <= demod_ptr_reg[c] + 1'b1;
            end
          end
          if (grant_valid && (grant_carrier == c[CIDX_W-1:0]) &&
              (flush_count_reg[c] != {PTR_W{1'b0}})) begin
            flush_count_reg[c] <= flush_count_reg[c] - 1'b1;
          end
        end
      end
    end
  end

  // entry states
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_state_reg[e] <= E_FREE;
      end
    end else begin
      if (alloc_valid) begin
        entry_state_reg[alloc_addr] <= E_PENDING;
      end
      if (vrd_valid) begin
        entry_state_reg[vrd_addr] <= vrd_ok ? E_QUEUED : E_INTAKE;
      end
      if (open_late) begin
        entry_state_reg[{upd_carrier, open_late_qidx}] <= E_LATE;
      end
      if (eval_done || eval_late) begin
        entry_state_reg[{upd_carrier, eval_done_qidx}] <= eval_done ? E_ACQ : E_LATE;
      end
      if (launch_go || launch_overlap || launch_passed) begin
        entry_state_reg[upd_demod_addr] <= launch_go ? E_LAUNCHED :
            (launch_overlap ? E_OVERLAP : E_PASSED);
      end
      if (res_hit) begin
        entry_state_reg[res_addr] <= res_found ? E_FOUND : E_NO_PEAK;
      end
      if (ret_status_hit) begin
        entry_state_reg[ret_addr] <= (ret_outcome == `CNR_OUT_FOUND) ? E_TAIL : E_RETIRED;
      end
      if (ret_tail_hit) begin
        entry_state_reg[ret_addr] <= E_RETIRED;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_gap_reg <= {ENTRIES{1'b0}};
    end else begin
      if (alloc_valid) begin
        window_gap_reg[alloc_addr] <= 1'b0;
      end
      if (eval_done || eval_late) begin
        window_gap_reg[{upd_carrier, eval_done_qidx}] <= eval_gap;
      end
    end
  end

  // window list, written at the verdict
  cnr_ram_1r1w #(
      .WIDTH (QBITS + `CNR_FRAME_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_open_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_open_addr),
      .rd_data({open_qidx, open_start}),
      .wr_en  (window_push),
      .wr_addr(push_addr),
      .wr_data({vrd_ptr[QBITS-1:0], vrd_start_int})
  );

  cnr_ram_1r1w #(
      .WIDTH (QBITS + `CNR_WIN_W + `CNR_SEG_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_eval_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_eval_addr),
      .rd_data({eval_qidx, eval_window, eval_segments}),
      .wr_en  (window_push),
      .wr_addr(push_addr),
      .wr_data({vrd_ptr[QBITS-1:0], vrd_window, vrd_segments})
  );

  // first sample of each window, by list position and by entry
  cnr_ram_1r1w #(
      .WIDTH (`CNR_SNUM_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_eval_addr),
      .rd_data(eval_first),
      .wr_en  (first_write),
      .wr_addr({upd_carrier, first_pos}),
      .wr_data(first_sample)
  );

  cnr_ram_1r1w #(
      .WIDTH (`CNR_SNUM_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_first_entry_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_demod_addr),
      .rd_data(demod_first),
      .wr_en  (first_write),
      .wr_addr({upd_carrier, first_qidx}),
      .wr_data(first_sample)
  );

  // burst parameters for the launch
  cnr_ram_1r1w #(
      .WIDTH (`CNR_MOD_W + `CNR_SEG_W + `CNR_PAY_W + `CNR_PLEN_W + `CNR_PSPACE_W + 16),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_launch_ram (
      .clk(clk),
      .rd_en(mf_valid),
      .rd_addr(mf_demod_addr),
      .rd_data({
        demod_mod, demod_segments, demod_payload, demod_pilot_len, demod_pilot_space, demod_span
      }),
      .wr_en(ln_valid),
      .wr_addr({ln_carrier, ln_qidx}),
      .wr_data({ln_mod, ln_segments, ln_payload, ln_pilot_len, ln_pilot_space, ln_span})
  );

  // acquisition results
  cnr_ram_1r1w #(
      .WIDTH (`CNR_CAND_W + `CNR_FRAC_W + `CNR_PHASE_W + `CNR_GAIN_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_estimate_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_demod_addr),
      .rd_data({demod_index, demod_frac, demod_freq, demod_gain}),
      .wr_en  (res_hit),
      .wr_addr(res_addr),
      .wr_data({res_index, res_frac, res_freq, res_gain})
  );

  wire [`CNR_TAG_W-1:0] rpt_tag;
  wire [`CNR_FRAME_W-1:0] rpt_start;
  wire [`CNR_FRAME_LO_W-1:0] rpt_start_lo;
  wire [`CNR_RSN_W-1:0] rpt_reason;
  wire [`CNR_PHASE_W-1:0] acq_freq;
  wire [`CNR_GAIN_W-1:0] acq_gain;
  wire [`CNR_METRIC_W-1:0] acq_peak;
  wire [`CNR_METRIC_W-1:0] acq_runner;
  wire [`CNR_METRIC_W-1:0] acq_thresh;
  wire [`CNR_OUT_W-1:0] st_outcome;
  wire [`CNR_RSN_W-1:0] st_reason;
  wire st_tlock;
  wire st_clock;
  wire st_frozen;
  wire [`CNR_SLIP_W-1:0] st_slips;
  wire [`CNR_PHASE_W-1:0] st_fine_freq;
  wire [`CNR_FRAME_LO_W-1:0] st_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] st_arrival_frac;
  wire [`CNR_COUNT_W-1:0] st_count;
  wire st_overflow;
  wire [`CNR_COUNT_W-1:0] st_erasures;
  wire st_gap;
  wire st_trunc;

  // descriptor words
  cnr_ram_1r1w #(
      .WIDTH (`CNR_TAG_W + `CNR_FRAME_W + `CNR_FRAME_LO_W + `CNR_RSN_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_command_ram (
      .clk    (clk),
      .rd_en  (report_rd_en),
      .rd_addr(report_rd_addr),
      .rd_data({rpt_tag, rpt_start, rpt_start_lo, rpt_reason}),
      .wr_en  (vrd_valid),
      .wr_addr(vrd_addr),
      .wr_data({vrd_tag, vrd_start_cmd, vrd_start_int[`CNR_FRAME_LO_W-1:0], vrd_reason})
  );

  cnr_ram_1r1w #(
      .WIDTH (`CNR_PHASE_W + `CNR_GAIN_W + 3 * `CNR_METRIC_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_result_ram (
      .clk    (clk),
      .rd_en  (report_rd_en),
      .rd_addr(report_rd_addr),
      .rd_data({acq_freq, acq_gain, acq_peak, acq_runner, acq_thresh}),
      .wr_en  (res_hit),
      .wr_addr(res_addr),
      .wr_data({res_freq, res_gain, res_peak, res_runner, res_thresh})
  );

  cnr_ram_1r1w #(
      .WIDTH (`CNR_OUT_W + `CNR_RSN_W + 3 + `CNR_SLIP_W + `CNR_PHASE_W + `CNR_FRAME_LO_W +
              `CNR_ARRIVAL_FRAC_W + 2 * `CNR_COUNT_W + 3),
      .DEPTH(ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_status_ram (
      .clk(clk),
      .rd_en(report_rd_en),
      .rd_addr(report_rd_addr),
      .rd_data({
        st_outcome,
        st_reason,
        st_tlock,
        st_clock,
        st_frozen,
        st_slips,
        st_fine_freq,
        st_arrival_lo,
        st_arrival_frac,
        st_count,
        st_overflow,
        st_erasures,
        st_gap,
        st_trunc
      }),
      .wr_en(ret_status_hit),
      .wr_addr(ret_addr),
      .wr_data({
        ret_outcome,
        ret_reason,
        ret_tlock,
        ret_clock,
        ret_frozen,
        ret_slips,
        ret_fine_freq,
        ret_arrival_lo,
        ret_arrival_frac,
        ret_count,
        ret_overflow,
        ret_erasures,
        ret_gap,
        ret_trunc
      })
  );

  cnr_bc_release #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CIDX_W      (CIDX_W),
      .QBITS       (QBITS)
  ) u_release (
      .clk                (clk),
      .rst_n              (rst_n),
      .head_ready         (head_ready),
      .head_outcome_flat  (head_outcome_flat),
      .head_reason_flat   (head_reason_flat),
      .head_reason_ram    (head_reason_ram),
      .head_status_outcome(head_status_outcome),
      .head_status_ok     (head_status_ok),
      .head_acq_ok        (head_acq_ok),
      .head_gap           (head_gap),
      .report_qidx_flat   (report_qidx_flat),
      .rng_valid          (rng_valid),
      .rng_ready          (rng_ready),
      .rng_carrier        (rng_carrier),
      .rng_start          (rng_start),
      .rng_tag            (rng_tag),
      .grant_valid        (grant_valid),
      .grant_carrier      (grant_carrier),
      .rd_en              (report_rd_en),
      .rd_addr            (report_rd_addr),
      .rpt_tag            (rpt_tag),
      .rpt_start          (rpt_start),
      .rpt_start_lo       (rpt_start_lo),
      .rpt_reason         (rpt_reason),
      .acq_freq           (acq_freq),
      .acq_gain           (acq_gain),
      .acq_peak           (acq_peak),
      .acq_runner         (acq_runner),
      .acq_thresh         (acq_thresh),
      .st_outcome         (st_outcome),
      .st_reason          (st_reason),
      .st_tlock           (st_tlock),
      .st_clock           (st_clock),
      .st_frozen          (st_frozen),
      .st_slips           (st_slips),
      .st_fine_freq       (st_fine_freq),
      .st_arrival_lo      (st_arrival_lo),
      .st_arrival_frac    (st_arrival_frac),
      .st_count           (st_count),
      .st_overflow        (st_overflow),
      .st_erasures        (st_erasures),
      .st_gap             (st_gap),
      .st_trunc           (st_trunc),
      .rel_valid          (rel_valid),
      .rel_ready          (rel_ready),
      .rel_outcome        (rel_outcome),
      .rel_reason         (rel_reason),
      .rel_tag            (rel_tag),
      .rel_carrier        (rel_carrier),
      .rel_start          (rel_start),
      .rel_start_lo       (rel_start_lo),
      .rel_freq           (rel_freq),
      .rel_gain           (rel_gain),
      .rel_peak           (rel_peak),
      .rel_runner         (rel_runner),
      .rel_thresh         (rel_thresh),
      .rel_tlock          (rel_tlock),
      .rel_clock          (rel_clock),
      .rel_frozen         (rel_frozen),
      .rel_slips          (rel_slips),
      .rel_fine_freq      (rel_fine_freq),
      .rel_arrival_lo     (rel_arrival_lo),
      .rel_arrival_frac   (rel_arrival_frac),
      .rel_count          (rel_count),
      .rel_overflow       (rel_overflow),
      .rel_erasures       (rel_erasures),
      .rel_gap            (rel_gap),
      .rel_trunc          (rel_trunc)
  );

endmodule
