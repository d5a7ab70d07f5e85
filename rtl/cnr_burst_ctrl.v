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

    // command tags and windows that deliver no data, for the soft stream
    output wire                                                     tag_valid,
    output wire [(NUM_CARRIERS > 1 ? $clog2(NUM_CARRIERS) : 1)-1:0] tag_carrier,
    output wire [  (QUEUE_DEPTH > 1 ? $clog2(QUEUE_DEPTH) : 1)-1:0] tag_qidx,
    output wire [                                   `CNR_TAG_W-1:0] tag_data,
    output wire [                     NUM_CARRIERS*QUEUE_DEPTH-1:0] mark_set,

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

  wire [NUM_CARRIERS*PTR_W-1:0] intake_ptr_flat;
  wire [NUM_CARRIERS-1:0] queue_full;
  wire [NUM_CARRIERS-1:0] flush_mask;
  wire taken_valid;
  wire [CIDX_W-1:0] taken_carrier;
  wire [QBITS-1:0] taken_qidx;
  wire [`CNR_TAG_W-1:0] taken_tag;

  assign tag_valid = taken_valid;
  assign tag_carrier = taken_carrier;
  assign tag_qidx = taken_qidx;
  assign tag_data = taken_tag;

  // intake and validation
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
      .QBITS       (QBITS)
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
      .taken_valid      (taken_valid),
      .taken_carrier    (taken_carrier),
      .taken_qidx       (taken_qidx),
      .taken_tag        (taken_tag),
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

  wire [ADDR_W-1:0] vrd_addr = {vrd_carrier, vrd_ptr[QBITS-1:0]};

  // heads of the matched-filter record's carrier
  wire [CIDX_W-1:0] mf_cidx = mf_carrier[CIDX_W-1:0];
  wire head_open_has;
  wire [QBITS-1:0] head_open_pos;
  wire head_eval_has;
  wire [QBITS-1:0] head_eval_pos;
  wire head_demod_has;
  wire head_demod_found;
  wire head_demod_done;
  wire [QBITS-1:0] head_demod_qidx;

  // window list words
  wire [QBITS-1:0] open_qidx;
  wire [`CNR_FRAME_W-1:0] open_start;
  wire [QBITS-1:0] eval_qidx;
  wire [`CNR_WIN_W-1:0] eval_window;
  wire [`CNR_SEG_W-1:0] eval_segments;
  wire [`CNR_SNUM_W-1:0] eval_first;
  wire eval_first_late;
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
  wire res_hit;
  wire [ADDR_W-1:0] ret_addr = {ret_carrier[CIDX_W-1:0], ret_qidx[QBITS-1:0]};
  wire ret_status_hit;

  cnr_bc_search #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .SEARCH_DELAY(SEARCH_DELAY),
      .CIDX_W      (CIDX_W),
      .QBITS       (QBITS),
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
      .head_open_has    (head_open_has),
      .head_open_pos    (head_open_pos),
      .head_eval_has    (head_eval_has),
      .head_eval_pos    (head_eval_pos),
      .head_demod_has   (head_demod_has),
      .head_demod_found (head_demod_found),
      .head_demod_done  (head_demod_done),
      .head_demod_qidx  (head_demod_qidx),
      .open_qidx        (open_qidx),
      .open_start       (open_start),
      .eval_qidx        (eval_qidx),
      .eval_window      (eval_window),
      .eval_segments    (eval_segments),
      .eval_first       (eval_first),
      .eval_first_late  (eval_first_late),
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
  wire grant_valid;
  wire [CIDX_W-1:0] grant_carrier;

  cnr_bc_queue #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CIDX_W      (CIDX_W),
      .QBITS       (QBITS)
  ) u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .realign_event      (realign_event),
      .flush_req          (flush_req),
      .flush_all          (flush_all),
      .flush_carrier      (flush_carrier),
      .flush_mask         (flush_mask),
      .queue_full         (queue_full),
      .carrier_busy       (carrier_busy),
      .mark_set           (mark_set),
      .intake_ptr_flat    (intake_ptr_flat),
      .taken_valid        (taken_valid),
      .taken_carrier      (taken_carrier),
      .vrd_valid          (vrd_valid),
      .vrd_carrier        (vrd_carrier),
      .vrd_ptr            (vrd_ptr),
      .vrd_ok             (vrd_ok),
      .vrd_start_int      (vrd_start_int),
      .vrd_window         (vrd_window),
      .vrd_segments       (vrd_segments),
      .ln_valid           (ln_valid),
      .ln_carrier         (ln_carrier),
      .ln_qidx            (ln_qidx),
      .ln_mod             (ln_mod),
      .ln_segments        (ln_segments),
      .ln_payload         (ln_payload),
      .ln_pilot_len       (ln_pilot_len),
      .ln_pilot_space     (ln_pilot_space),
      .ln_span            (ln_span),
      .mf_valid           (mf_valid),
      .mf_cidx            (mf_cidx),
      .head_open_has      (head_open_has),
      .head_open_pos      (head_open_pos),
      .head_eval_has      (head_eval_has),
      .head_eval_pos      (head_eval_pos),
      .head_demod_has     (head_demod_has),
      .head_demod_found   (head_demod_found),
      .head_demod_done    (head_demod_done),
      .head_demod_qidx    (head_demod_qidx),
      .open_qidx          (open_qidx),
      .open_start         (open_start),
      .eval_qidx          (eval_qidx),
      .eval_window        (eval_window),
      .eval_segments      (eval_segments),
      .eval_first         (eval_first),
      .eval_first_late    (eval_first_late),
      .demod_first        (demod_first),
      .demod_mod          (demod_mod),
      .demod_segments     (demod_segments),
      .demod_payload      (demod_payload),
      .demod_pilot_len    (demod_pilot_len),
      .demod_pilot_space  (demod_pilot_space),
      .demod_span         (demod_span),
      .demod_index        (demod_index),
      .demod_frac         (demod_frac),
      .demod_freq         (demod_freq),
      .demod_gain         (demod_gain),
      .upd_carrier        (upd_carrier),
      .open_advance       (open_advance),
      .eval_advance       (eval_advance),
      .demod_advance      (demod_advance),
      .first_write        (first_write),
      .first_pos          (first_pos),
      .first_qidx         (first_qidx),
      .first_sample       (first_sample),
      .open_late          (open_late),
      .open_late_qidx     (open_late_qidx),
      .eval_done          (eval_done),
      .eval_late          (eval_late),
      .eval_done_qidx     (eval_done_qidx),
      .eval_gap           (eval_gap),
      .launch_go          (launch_go),
      .launch_overlap     (launch_overlap),
      .launch_passed      (launch_passed),
      .res_valid          (res_valid),
      .res_addr           (res_addr),
      .res_found          (res_found),
      .res_index          (res_index),
      .res_frac           (res_frac),
      .res_freq           (res_freq),
      .res_gain           (res_gain),
      .res_hit            (res_hit),
      .ret_valid          (ret_valid),
      .ret_tlast          (ret_tlast),
      .ret_addr           (ret_addr),
      .ret_outcome        (ret_outcome),
      .ret_beat           (ret_count != {`CNR_COUNT_W{1'b0}}),
      .ret_status_hit     (ret_status_hit),
      .grant_valid        (grant_valid),
      .grant_carrier      (grant_carrier),
      .head_ready         (head_ready),
      .head_outcome_flat  (head_outcome_flat),
      .head_reason_flat   (head_reason_flat),
      .head_reason_ram    (head_reason_ram),
      .head_status_outcome(head_status_outcome),
      .head_status_ok     (head_status_ok),
      .head_acq_ok        (head_acq_ok),
      .head_gap           (head_gap),
      .report_qidx_flat   (report_qidx_flat)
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
      .vrd_valid          (vrd_valid),
      .vrd_addr           (vrd_addr),
      .vrd_tag            (vrd_tag),
      .vrd_start_cmd      (vrd_start_cmd),
      .vrd_start_lo       (vrd_start_int[`CNR_FRAME_LO_W-1:0]),
      .vrd_reason         (vrd_reason),
      .res_hit            (res_hit),
      .res_addr           (res_addr),
      .res_freq           (res_freq),
      .res_gain           (res_gain),
      .res_peak           (res_peak),
      .res_runner         (res_runner),
      .res_thresh         (res_thresh),
      .ret_status_hit     (ret_status_hit),
      .ret_addr           (ret_addr),
      .ret_outcome        (ret_outcome),
      .ret_reason         (ret_reason),
      .ret_tlock          (ret_tlock),
      .ret_clock          (ret_clock),
      .ret_frozen         (ret_frozen),
      .ret_slips          (ret_slips),
      .ret_fine_freq      (ret_fine_freq),
      .ret_arrival_lo     (ret_arrival_lo),
      .ret_arrival_frac   (ret_arrival_frac),
      .ret_count          (ret_count),
      .ret_overflow       (ret_overflow),
      .ret_erasures       (ret_erasures),
      .ret_gap            (ret_gap),
      .ret_trunc          (ret_trunc),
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
