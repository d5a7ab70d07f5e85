`include "cnr_defs.vh"

module cnr_bc_search #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer REPLAY_DEPTH = 512,
    parameter integer SEARCH_DELAY = 255,
    parameter integer CIDX_W = 5,
    parameter integer QBITS = 4,
    parameter integer GAP_HOLD_W = 11
) (
    input wire clk,
    input wire rst_n,

    input wire                    mf_valid,
    input wire [  `CNR_CAR_W-1:0] mf_carrier,
    input wire                    mf_sample_valid,
    input wire                    mf_gap,
    input wire [`CNR_FRAME_W-1:0] mf_frame,
    input wire [ `CNR_SNUM_W-1:0] mf_sample_num,
    input wire [NUM_CARRIERS-1:0] flush_mask,

    // queue heads of the record's carrier
    input wire             head_open_has,
    input wire [QBITS-1:0] head_open_pos,
    input wire             head_eval_has,
    input wire [QBITS-1:0] head_eval_pos,
    input wire             head_demod_has,
    input wire             head_demod_found,
    input wire             head_demod_done,
    input wire [QBITS-1:0] head_demod_qidx,

    // head words, one cycle after the record
    input wire [        QBITS-1:0] open_qidx,
    input wire [ `CNR_FRAME_W-1:0] open_start,
    input wire [        QBITS-1:0] eval_qidx,
    input wire [   `CNR_WIN_W-1:0] eval_window,
    input wire [   `CNR_SEG_W-1:0] eval_segments,
    input wire [  `CNR_SNUM_W-1:0] eval_first,
    input wire                     eval_first_late,
    input wire [  `CNR_SNUM_W-1:0] demod_first,
    input wire [   `CNR_MOD_W-1:0] demod_mod,
    input wire [   `CNR_SEG_W-1:0] demod_segments,
    input wire [   `CNR_PAY_W-1:0] demod_payload,
    input wire [  `CNR_PLEN_W-1:0] demod_pilot_len,
    input wire [`CNR_PSPACE_W-1:0] demod_pilot_space,
    input wire [             15:0] demod_span,
    input wire [  `CNR_CAND_W-1:0] demod_index,
    input wire [  `CNR_FRAC_W-1:0] demod_frac,
    input wire [ `CNR_PHASE_W-1:0] demod_freq,
    input wire [  `CNR_GAIN_W-1:0] demod_gain,

    // a status report ends the burst in flight
    input wire              ret_status_valid,
    input wire [CIDX_W-1:0] ret_carrier,
    input wire [ QBITS-1:0] ret_qidx,

    // queue updates
    output wire [     CIDX_W-1:0] upd_carrier,
    output wire                   open_advance,
    output wire                   eval_advance,
    output wire                   demod_advance,
    output wire                   first_write,
    output wire [      QBITS-1:0] first_pos,
    output wire [      QBITS-1:0] first_qidx,
    output wire [`CNR_SNUM_W-1:0] first_sample,
    output wire                   open_late,
    output wire [      QBITS-1:0] open_late_qidx,
    output wire                   eval_done,
    output wire                   eval_late,
    output wire [      QBITS-1:0] eval_done_qidx,
    output wire                   eval_gap,
    output wire                   launch_go,
    output wire                   launch_overlap,
    output wire                   launch_passed,

    // search tag
    output reg                   srch_valid,
    output reg [ `CNR_CAR_W-1:0] srch_carrier,
    output reg                   srch_active,
    output reg                   srch_first,
    output reg                   srch_last,
    output reg [ `CNR_SEG_W-1:0] srch_segments,
    output reg [`CNR_QIDX_W-1:0] srch_qidx,
    output reg [`CNR_CAND_W-1:0] srch_index,

    // launch and abort tag
    output reg                     rpl_valid,
    output reg [   `CNR_CAR_W-1:0] rpl_carrier,
    output reg                     rpl_launch,
    output reg                     rpl_abort,
    output reg [  `CNR_QIDX_W-1:0] rpl_qidx,
    output reg [   `CNR_MOD_W-1:0] rpl_mod,
    output reg [   `CNR_SEG_W-1:0] rpl_segments,
    output reg [   `CNR_PAY_W-1:0] rpl_payload,
    output reg [  `CNR_PLEN_W-1:0] rpl_pilot_len,
    output reg [`CNR_PSPACE_W-1:0] rpl_pilot_space,
    output reg [  `CNR_FRAC_W-1:0] rpl_frac,
    output reg [ `CNR_PHASE_W-1:0] rpl_freq,
    output reg [  `CNR_GAIN_W-1:0] rpl_gain
);

  localparam integer HALF_W = `CNR_FRAME_W / 2;
  localparam integer SNUM_W = `CNR_SNUM_W;

  localparam integer ADDR_W = CIDX_W + QBITS;
  localparam integer ENTRIES = NUM_CARRIERS << QBITS;

  // search context fields
  localparam integer S_OVL_END = 0;
  localparam integer S_OVL_VALID = S_OVL_END + SNUM_W;
  localparam integer S_CARRY = S_OVL_VALID + 1;
  localparam integer S_CARRY_VALID = S_CARRY + SNUM_W;
  localparam integer S_WAIT_POS = S_CARRY_VALID + 1;
  localparam integer S_WAITING = S_WAIT_POS + QBITS;
  localparam integer S_STARTED = S_WAITING + 1;
  localparam integer S_ARMED = S_STARTED + 1;
  localparam integer CTX_W = S_ARMED + 1;

  localparam [SNUM_W-1:0] DELAY = SEARCH_DELAY[SNUM_W-1:0];
  localparam [SNUM_W-1:0] DEPTH = REPLAY_DEPTH[SNUM_W-1:0];
  localparam [SNUM_W-1:0] LEAD = `CNR_LAUNCH_LEAD;
  localparam integer SLACK = `CNR_LAUNCH_LEAD - 1;
  localparam [SNUM_W-1:0] OVERLAP_SLACK = SLACK[SNUM_W-1:0];
  localparam [QBITS-1:0] QIDX_ZERO = {QBITS{1'b0}};
  localparam [SNUM_W-1:0] SPAN_TRIM = 3;
  localparam [SNUM_W-1:0] CARRY_HOLD = 1 << GAP_HOLD_W;

  integer c;

  // record, stage 1
  wire [CIDX_W-1:0] mf_cidx = mf_carrier[CIDX_W-1:0];
  reg p1_valid_reg;
  reg p1_kill_reg;
  reg [`CNR_CAR_W-1:0] p1_carrier_reg;
  reg p1_sample_valid_reg;
  reg p1_gap_reg;
  reg [`CNR_FRAME_W-1:0] p1_frame_reg;
  reg [SNUM_W-1:0] p1_snum_reg;
  reg p1_open_has_reg;
  reg [QBITS-1:0] p1_open_pos_reg;
  reg p1_eval_has_reg;
  reg [QBITS-1:0] p1_eval_pos_reg;
  reg p1_demod_has_reg;
  reg p1_demod_found_reg;
  reg p1_demod_done_reg;
  reg [QBITS-1:0] p1_demod_qidx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p1_kill_reg  <= 1'b0;
    end else begin
      p1_valid_reg <= mf_valid;
      p1_kill_reg  <= flush_mask[mf_cidx];
    end
  end

  always @(posedge clk) begin
    if (mf_valid) begin
      p1_carrier_reg <= mf_carrier;
      p1_sample_valid_reg <= mf_sample_valid;
      p1_gap_reg <= mf_gap;
      p1_frame_reg <= mf_frame;
      p1_snum_reg <= mf_sample_num;
      p1_open_has_reg <= head_open_has;
      p1_open_pos_reg <= head_open_pos;
      p1_eval_has_reg <= head_eval_has;
      p1_eval_pos_reg <= head_eval_pos;
      p1_demod_has_reg <= head_demod_has;
      p1_demod_found_reg <= head_demod_found;
      p1_demod_done_reg <= head_demod_done;
      p1_demod_qidx_reg <= head_demod_qidx;
    end
  end

  // per-carrier search context, read with the record and written two cycles later
  wire [CTX_W-1:0] ctx_read;
  reg [NUM_CARRIERS-1:0] stale_reg;
  wire p2_go;
  wire [CIDX_W-1:0] p2_cidx;
  wire [CTX_W-1:0] ctx_write;

  cnr_context_ram #(
      .WIDTH(CTX_W),
      .NUM_CARRIERS(NUM_CARRIERS),
      .CAR_W(CIDX_W)
  ) u_context (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (mf_valid),
      .rd_carrier(mf_cidx),
      .rd_data   (ctx_read),
      .wr_en     (p2_go),
      .wr_carrier(p2_cidx),
      .wr_data   (ctx_write)
  );

  // first drop after each window's first candidate
  wire [SNUM_W-1:0] drop_read;
  wire drop_write;
  wire [ADDR_W-1:0] drop_addr;
  reg [ENTRIES-1:0] drop_valid_reg;

  wire [CIDX_W-1:0] p1_cidx = p1_carrier_reg[CIDX_W-1:0];
  wire [CTX_W-1:0] p1_ctx = stale_reg[p1_cidx] ? {CTX_W{1'b0}} : ctx_read;
  wire p1_armed = p1_ctx[S_ARMED];
  wire p1_started = p1_ctx[S_STARTED];
  wire p1_waiting = p1_ctx[S_WAITING];
  wire [QBITS-1:0] p1_wait_pos = p1_ctx[S_WAIT_POS+:QBITS];
  wire p1_carry_valid = p1_ctx[S_CARRY_VALID];
  wire [SNUM_W-1:0] p1_carry = p1_ctx[S_CARRY+:SNUM_W];
  wire p1_ovl_valid = p1_ctx[S_OVL_VALID];
  wire [SNUM_W-1:0] p1_ovl_end = p1_ctx[S_OVL_END+:SNUM_W];

  // drop distances from the first candidate, and the last sample of the last preamble
  wire [SNUM_W-1:0] p1_drop_dist = drop_read - eval_first;
  wire [SNUM_W-1:0] p1_carry_dist = p1_carry - eval_first;
  wire [SNUM_W-1:0] p1_carry_age = p1_snum_reg - p1_carry;
  wire [SNUM_W-1:0] p1_span = {{(SNUM_W - `CNR_WIN_W - 1) {1'b0}}, eval_window, 1'b0} +
      {{(SNUM_W - `CNR_SEG_W - 4) {1'b0}}, eval_segments, 4'd0} - SPAN_TRIM;

  // stage 1 arithmetic
  wire [HALF_W:0] p1_open_low = {1'b0, p1_frame_reg[HALF_W-1:0]} - {1'b0, open_start[HALF_W-1:0]};
  wire [SNUM_W-1:0] p1_index = p1_snum_reg - eval_first - DELAY;
  wire [SNUM_W-1:0] p1_peak = demod_first + {{(SNUM_W - `CNR_CAND_W) {1'b0}}, demod_index};
  wire [SNUM_W-1:0] p1_launch_diff = p1_snum_reg - DEPTH + LEAD - p1_peak;
  wire [SNUM_W-1:0] p1_end_new = p1_peak + demod_span;
  wire [SNUM_W-1:0] p1_overlap = p1_peak - OVERLAP_SLACK - p1_ovl_end;
  wire [SNUM_W-1:0] p1_passed = p1_snum_reg - DEPTH - p1_ovl_end;

  // stage 2
  reg p2_valid_reg;
  reg p2_kill_reg;
  reg [`CNR_CAR_W-1:0] p2_carrier_reg;
  reg p2_sample_valid_reg;
  reg p2_gap_reg;
  reg [SNUM_W-1:0] p2_snum_reg;
  reg p2_open_has_reg;
  reg [QBITS-1:0] p2_open_pos_reg;
  reg p2_eval_has_reg;
  reg [QBITS-1:0] p2_eval_pos_reg;
  reg p2_eval_marked_reg;
  reg p2_demod_has_reg;
  reg p2_demod_found_reg;
  reg p2_demod_done_reg;
  reg [QBITS-1:0] p2_demod_qidx_reg;
  reg p2_armed_reg;
  reg p2_started_reg;
  reg p2_waiting_reg;
  reg [QBITS-1:0] p2_wait_pos_reg;
  reg p2_carry_valid_reg;
  reg [SNUM_W-1:0] p2_carry_reg;
  reg p2_carry_old_reg;
  reg [SNUM_W-1:0] p2_carry_dist_reg;
  reg p2_drop_valid_reg;
  reg [SNUM_W-1:0] p2_drop_reg;
  reg [SNUM_W-1:0] p2_drop_dist_reg;
  reg [SNUM_W-1:0] p2_span_reg;
  reg p2_ovl_valid_reg;
  reg [SNUM_W-1:0] p2_ovl_end_reg;
  reg [HALF_W-1:0] p2_frame_high_reg;
  reg [HALF_W-1:0] p2_start_high_reg;
  reg p2_open_borrow_reg;
  reg p2_open_low_zero_reg;
  reg [QBITS-1:0] p2_open_qidx_reg;
  reg [QBITS-1:0] p2_eval_qidx_reg;
  reg [`CNR_WIN_W-1:0] p2_window_reg;
  reg [`CNR_SEG_W-1:0] p2_segments_reg;
  reg [SNUM_W-1:0] p2_index_reg;
  reg [SNUM_W-1:0] p2_launch_diff_reg;
  reg [SNUM_W-1:0] p2_end_new_reg;
  reg p2_overlap_neg_reg;
  reg p2_passed_neg_reg;
  reg [`CNR_MOD_W-1:0] p2_mod_reg;
  reg [`CNR_SEG_W-1:0] p2_demod_segments_reg;
  reg [`CNR_PAY_W-1:0] p2_payload_reg;
  reg [`CNR_PLEN_W-1:0] p2_pilot_len_reg;
  reg [`CNR_PSPACE_W-1:0] p2_pilot_space_reg;
  reg [`CNR_FRAC_W-1:0] p2_frac_reg;
  reg [`CNR_PHASE_W-1:0] p2_freq_reg;
  reg [`CNR_GAIN_W-1:0] p2_gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
      p2_kill_reg  <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
      p2_kill_reg  <= p1_kill_reg || flush_mask[p1_cidx];
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_carrier_reg <= p1_carrier_reg;
      p2_sample_valid_reg <= p1_sample_valid_reg;
      p2_gap_reg <= p1_gap_reg;
      p2_snum_reg <= p1_snum_reg;
      p2_open_has_reg <= p1_open_has_reg;
      p2_open_pos_reg <= p1_open_pos_reg;
      p2_eval_has_reg <= p1_eval_has_reg;
      p2_eval_pos_reg <= p1_eval_pos_reg;
      p2_eval_marked_reg <= eval_first_late;
      p2_demod_has_reg <= p1_demod_has_reg;
      p2_demod_found_reg <= p1_demod_found_reg;
      p2_demod_done_reg <= p1_demod_done_reg;
      p2_demod_qidx_reg <= p1_demod_qidx_reg;
      p2_armed_reg <= p1_armed;
      p2_started_reg <= p1_started;
      p2_waiting_reg <= p1_waiting;
      p2_wait_pos_reg <= p1_wait_pos;
      p2_carry_valid_reg <= p1_carry_valid;
      p2_carry_reg <= p1_carry;
      p2_carry_old_reg <= (p1_carry_age >= CARRY_HOLD);
      p2_carry_dist_reg <= p1_carry_dist;
      p2_drop_valid_reg <= drop_valid_reg[{p1_cidx, p1_eval_pos_reg}];
      p2_drop_reg <= drop_read;
      p2_drop_dist_reg <= p1_drop_dist;
      p2_span_reg <= p1_span;
      p2_ovl_valid_reg <= p1_ovl_valid;
      p2_ovl_end_reg <= p1_ovl_end;
      p2_frame_high_reg <= p1_frame_reg[`CNR_FRAME_W-1:HALF_W];
      p2_start_high_reg <= open_start[`CNR_FRAME_W-1:HALF_W];
      p2_open_borrow_reg <= p1_open_low[HALF_W];
      p2_open_low_zero_reg <= (p1_open_low[HALF_W-1:0] == {HALF_W{1'b0}});
      p2_open_qidx_reg <= open_qidx;
      p2_eval_qidx_reg <= eval_qidx;
      p2_window_reg <= eval_window;
      p2_segments_reg <= eval_segments;
      p2_index_reg <= p1_index;
      p2_launch_diff_reg <= p1_launch_diff;
      p2_end_new_reg <= p1_end_new;
      p2_overlap_neg_reg <= p1_overlap[SNUM_W-1];
      p2_passed_neg_reg <= p1_passed[SNUM_W-1];
      p2_mod_reg <= demod_mod;
      p2_demod_segments_reg <= demod_segments;
      p2_payload_reg <= demod_payload;
      p2_pilot_len_reg <= demod_pilot_len;
      p2_pilot_space_reg <= demod_pilot_space;
      p2_frac_reg <= demod_frac;
      p2_freq_reg <= demod_freq;
      p2_gain_reg <= demod_gain;
    end
  end

  assign p2_cidx = p2_carrier_reg[CIDX_W-1:0];
  assign p2_go   = p2_valid_reg && !p2_kill_reg && !flush_mask[p2_cidx];

  // a drop is written only to the oldest window opened since the drop before it, so a window
  // without its own word takes the word of the latest position before it (the carry) when that
  // word lies at or after its first candidate
  cnr_ram_1r1w #(
      .WIDTH (SNUM_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_drop_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr({mf_cidx, head_eval_pos}),
      .rd_data(drop_read),
      .wr_en  (drop_write),
      .wr_addr(drop_addr),
      .wr_data(p2_snum_reg)
  );

  // window opening
  // a record without a sample carries the live frame rather than a centre-tap frame, so only
  // records with a sample open a window, end it late or arm the next one
  wire [HALF_W:0] p2_open_high = {1'b0, p2_frame_high_reg} - {1'b0, p2_start_high_reg} -
      {{HALF_W{1'b0}}, p2_open_borrow_reg};
  wire p2_reached = !p2_open_high[HALF_W];
  wire p2_at_start = p2_open_low_zero_reg && (p2_open_high[HALF_W-1:0] == {HALF_W{1'b0}});
  wire p2_may_open = p2_reached && (p2_armed_reg || p2_at_start);
  wire p2_open_turn = p2_go && p2_open_has_reg && p2_sample_valid_reg;
  wire p2_open_now = p2_open_turn && p2_may_open;
  wire p2_open_late = p2_open_turn && p2_reached && !p2_may_open;
  wire p2_armed_next = p2_sample_valid_reg ? (p2_open_has_reg && !p2_open_now && !p2_open_late) :
      p2_armed_reg;

  // candidates
  wire [7:0] p2_last_index = {p2_window_reg, 1'b0} - 1'b1;
  wire p2_index_neg = p2_index_reg[SNUM_W-1];
  wire p2_index_zero = (p2_index_reg == {SNUM_W{1'b0}});
  wire p2_eval_pass = p2_go && p2_eval_has_reg && p2_eval_marked_reg;
  wire p2_on_sample = p2_go && p2_eval_has_reg && !p2_eval_marked_reg && p2_sample_valid_reg &&
      !p2_index_neg;
  wire p2_candidate = p2_on_sample && (p2_started_reg || p2_index_zero);
  wire p2_eval_late = p2_on_sample && !p2_started_reg && !p2_index_zero;
  wire p2_last = p2_candidate && (p2_index_reg[SNUM_W-1:8] == {(SNUM_W - 8) {1'b0}}) &&
      (p2_index_reg[7:0] == p2_last_index);
  wire p2_started_next = p2_candidate ? !p2_last : (p2_started_reg && p2_eval_has_reg);

  // gap: a drop from the first candidate to the end of the last candidate's preamble
  wire p2_eval_step = p2_last || p2_eval_late || p2_eval_pass;
  wire p2_carry_live = p2_carry_valid_reg && !p2_carry_old_reg;
  wire p2_gap_search = p2_drop_valid_reg ? (p2_drop_dist_reg <= p2_span_reg) :
      (p2_carry_live && (p2_carry_dist_reg <= p2_span_reg));
  wire p2_carry_valid_next = p2_eval_step ? (p2_drop_valid_reg || p2_carry_live) : p2_carry_live;
  wire [SNUM_W-1:0] p2_carry_next = (p2_eval_step && p2_drop_valid_reg) ? p2_drop_reg : p2_carry_reg;

  // the evaluation head leaves the waiting window first, then this record opens a window and
  // drops its sample
  wire [QBITS-1:0] p2_eval_after = p2_eval_pos_reg + 1'b1;
  wire p2_wait_done = p2_eval_step && p2_waiting_reg && (p2_wait_pos_reg == p2_eval_pos_reg);
  wire p2_wait_kept = p2_wait_done ? (p2_eval_after != p2_open_pos_reg) : p2_waiting_reg;
  wire [QBITS-1:0] p2_wait_moved = p2_wait_done ? p2_eval_after : p2_wait_pos_reg;
  wire p2_wait_open = p2_wait_kept || p2_open_now;
  wire [QBITS-1:0] p2_wait_target = p2_wait_kept ? p2_wait_moved : p2_open_pos_reg;
  wire p2_drop = p2_go && p2_sample_valid_reg && p2_gap_reg;
  wire p2_waiting_next = p2_wait_open && !p2_drop;

  assign drop_write = p2_drop && p2_wait_open;
  assign drop_addr  = {p2_cidx, p2_wait_target};

  // launch at the replayed sample LAUNCH_LEAD ahead of the peak
  reg [NUM_CARRIERS-1:0] inflight_reg;
  reg [NUM_CARRIERS-1:0] abort_pending_reg;
  reg [QBITS-1:0] inflight_qidx_reg[0:NUM_CARRIERS-1];

  wire p2_abort = p2_go && p2_sample_valid_reg && abort_pending_reg[p2_cidx] &&
      inflight_reg[p2_cidx];
  wire p2_launch_zero = (p2_launch_diff_reg == {SNUM_W{1'b0}});
  wire p2_launch_past = !p2_launch_diff_reg[SNUM_W-1] && !p2_launch_zero;
  wire p2_found_turn = p2_go && p2_demod_has_reg && p2_demod_found_reg && p2_sample_valid_reg &&
      !p2_abort;
  wire p2_due = p2_found_turn && p2_launch_zero;
  wire p2_overlap = p2_due && p2_ovl_valid_reg && p2_overlap_neg_reg;
  wire p2_launch = p2_due && !p2_overlap;
  wire p2_passed = p2_found_turn && p2_launch_past;
  wire p2_skip = p2_go && p2_demod_has_reg && p2_demod_done_reg;
  wire p2_ovl_valid_next = p2_launch || (p2_ovl_valid_reg && !(p2_sample_valid_reg &&
                                                                !p2_passed_neg_reg));
  wire [SNUM_W-1:0] p2_ovl_end_next = p2_launch ? p2_end_new_reg : p2_ovl_end_reg;

  assign ctx_write[S_ARMED] = p2_armed_next;
  assign ctx_write[S_STARTED] = p2_started_next;
  assign ctx_write[S_WAITING] = p2_waiting_next;
  assign ctx_write[S_WAIT_POS+:QBITS] = p2_wait_target;
  assign ctx_write[S_CARRY_VALID] = p2_carry_valid_next;
  assign ctx_write[S_CARRY+:SNUM_W] = p2_carry_next;
  assign ctx_write[S_OVL_VALID] = p2_ovl_valid_next;
  assign ctx_write[S_OVL_END+:SNUM_W] = p2_ovl_end_next;

  assign upd_carrier = p2_cidx;
  assign open_advance = p2_open_now || p2_open_late;
  assign eval_advance = p2_last || p2_eval_late || p2_eval_pass;
  assign demod_advance = p2_launch || p2_overlap || p2_passed || p2_skip;
  assign first_write = p2_open_now || p2_open_late;
  assign first_pos = p2_open_pos_reg;
  assign first_qidx = p2_open_qidx_reg;
  assign first_sample = p2_snum_reg;
  assign open_late = p2_open_late;
  assign open_late_qidx = p2_open_qidx_reg;
  assign eval_done = p2_last;
  assign eval_late = p2_eval_late;
  assign eval_done_qidx = p2_eval_qidx_reg;
  assign eval_gap = p2_gap_search;
  assign launch_go = p2_launch;
  assign launch_overlap = p2_overlap;
  assign launch_passed = p2_passed;

  // burst in flight and pending abort
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg <= {NUM_CARRIERS{1'b0}};
      inflight_reg <= {NUM_CARRIERS{1'b0}};
      abort_pending_reg <= {NUM_CARRIERS{1'b0}};
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        inflight_qidx_reg[c] <= QIDX_ZERO;
      end
    end else begin
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        if (flush_mask[c]) begin
          stale_reg[c] <= 1'b1;
          abort_pending_reg[c] <= inflight_reg[c];
        end else if (p2_go && (p2_cidx == c[CIDX_W-1:0])) begin
          stale_reg[c] <= 1'b0;
          if (p2_sample_valid_reg) begin
            abort_pending_reg[c] <= 1'b0;
          end
        end
        if (p2_launch && (p2_cidx == c[CIDX_W-1:0])) begin
          inflight_reg[c] <= 1'b1;
          inflight_qidx_reg[c] <= p2_demod_qidx_reg;
        end else if (ret_status_valid && (ret_carrier == c[CIDX_W-1:0]) &&
                     (ret_qidx == inflight_qidx_reg[c])) begin
          inflight_reg[c] <= 1'b0;
        end
      end
    end
  end

  // drop words of the list positions
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      if (first_write) begin
        drop_valid_reg[{p2_cidx, p2_open_pos_reg}] <= 1'b0;
      end
      if (drop_write) begin
        drop_valid_reg[drop_addr] <= 1'b1;
      end
    end
  end

  // tags
  always @(posedge clk) begin
    if (!rst_n) begin
      srch_valid <= 1'b0;
      srch_carrier <= {`CNR_CAR_W{1'b0}};
      srch_active <= 1'b0;
      srch_first <= 1'b0;
      srch_last <= 1'b0;
      srch_segments <= {`CNR_SEG_W{1'b0}};
      srch_qidx <= {`CNR_QIDX_W{1'b0}};
      srch_index <= {`CNR_CAND_W{1'b0}};
      rpl_valid <= 1'b0;
      rpl_carrier <= {`CNR_CAR_W{1'b0}};
      rpl_launch <= 1'b0;
      rpl_abort <= 1'b0;
      rpl_qidx <= {`CNR_QIDX_W{1'b0}};
      rpl_mod <= {`CNR_MOD_W{1'b0}};
      rpl_segments <= {`CNR_SEG_W{1'b0}};
      rpl_payload <= {`CNR_PAY_W{1'b0}};
      rpl_pilot_len <= {`CNR_PLEN_W{1'b0}};
      rpl_pilot_space <= {`CNR_PSPACE_W{1'b0}};
      rpl_frac <= {`CNR_FRAC_W{1'b0}};
      rpl_freq <= {`CNR_PHASE_W{1'b0}};
      rpl_gain <= {`CNR_GAIN_W{1'b0}};
    end else begin
      srch_valid <= p2_valid_reg;
      srch_carrier <= p2_carrier_reg;
      srch_active <= p2_candidate;
      srch_first <= p2_candidate && p2_index_zero;
      srch_last <= p2_last;
      srch_segments <= p2_candidate ? p2_segments_reg : {`CNR_SEG_W{1'b0}};
      srch_qidx <= p2_candidate ? {{(`CNR_QIDX_W - QBITS) {1'b0}}, p2_eval_qidx_reg} :
          {`CNR_QIDX_W{1'b0}};
      srch_index <= p2_candidate ? p2_index_reg[`CNR_CAND_W-1:0] : {`CNR_CAND_W{1'b0}};
      rpl_valid <= p2_valid_reg;
      rpl_carrier <= p2_carrier_reg;
      rpl_launch <= p2_launch;
      rpl_abort <= p2_abort;
      if (p2_launch) begin
        rpl_qidx <= {{(`CNR_QIDX_W - QBITS) {1'b0}}, p2_demod_qidx_reg};
      end else if (p2_abort) begin
        rpl_qidx <= {{(`CNR_QIDX_W - QBITS) {1'b0}}, inflight_qidx_reg[p2_cidx]};
      end else begin
        rpl_qidx <= {`CNR_QIDX_W{1'b0}};
      end
      rpl_mod <= p2_launch ? p2_mod_reg : {`CNR_MOD_W{1'b0}};
      rpl_segments <= p2_launch ? p2_demod_segments_reg : {`CNR_SEG_W{1'b0}};
      rpl_payload <= p2_launch ? p2_payload_reg : {`CNR_PAY_W{1'b0}};
      rpl_pilot_len <= p2_launch ? p2_pilot_len_reg : {`CNR_PLEN_W{1'b0}};
      rpl_pilot_space <= p2_launch ? p2_pilot_space_reg : {`CNR_PSPACE_W{1'b0}};
      rpl_frac <= p2_launch ? p2_frac_reg : {`CNR_FRAC_W{1'b0}};
      rpl_freq <= p2_launch ? p2_freq_reg : {`CNR_PHASE_W{1'b0}};
      rpl_gain <= p2_launch ? p2_gain_reg : {`CNR_GAIN_W{1'b0}};
    end
  end

endmodule
