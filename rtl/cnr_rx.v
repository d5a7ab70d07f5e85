`include "cnr_defs.vh"

module cnr_rx #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer FF_TAPS = 8
) (
    input wire clk,
    input wire rst_n,

    // channelizer samples
    input wire                       s_axis_sample_tvalid,
    input wire [2*`CNR_IN_W-1:0]     s_axis_sample_tdata,
    input wire [     `CNR_CAR_W-1:0] s_axis_sample_tuser,

    // burst commands
    input  wire                  s_axis_cmd_tvalid,
    output wire                  s_axis_cmd_tready,
    input  wire [`CNR_CMD_W-1:0] s_axis_cmd_tdata,

    // soft symbols
    output wire                        m_axis_soft_tvalid,
    input  wire                        m_axis_soft_tready,
    output wire [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata,
    output wire [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser,
    output wire                        m_axis_soft_tlast,

    // descriptors
    output wire                   m_axis_desc_tvalid,
    input  wire                   m_axis_desc_tready,
    output wire [`CNR_DESC_W-1:0] m_axis_desc_tdata,

    // registers
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`CNR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`CNR_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`CNR_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`CNR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp
);

  // replay delay and queue depth from the parameters
  localparam integer MAX_WINDOW = `CNR_WIN_MAX;
  localparam integer REPLAY_NEED = 2 * MAX_WINDOW + 2 * MAX_PREAMBLE + `CNR_MF_DELAY + 1 + 10;
  localparam integer REPLAY_DEPTH = 1 << $clog2(REPLAY_NEED);
  localparam integer QUEUE_DEPTH = REPLAY_DEPTH / 32;
  localparam integer CIDX_W = $clog2(NUM_CARRIERS);
  localparam integer QBITS = $clog2(QUEUE_DEPTH);
  localparam integer MARK_W = NUM_CARRIERS * QUEUE_DEPTH;
  localparam integer ETA_ENTRIES = MAX_PREAMBLE / 8 + 1;

  generate
    if (NUM_CARRIERS < 16 || NUM_CARRIERS > `CNR_MAX_CARRIERS || NUM_CARRIERS % 2 != 0) begin : g_bad_carriers
      cnr_elab_error_num_carriers u_error ();
    end
    if (MAX_PREAMBLE < 64 || MAX_PREAMBLE > 256 || MAX_PREAMBLE % 32 != 0) begin : g_bad_preamble
      cnr_elab_error_max_preamble u_error ();
    end
    if (FF_TAPS < 4 || FF_TAPS > 8) begin : g_bad_taps
      cnr_elab_error_ff_taps u_error ();
    end
    if (REPLAY_DEPTH < REPLAY_NEED || QUEUE_DEPTH > (1 << `CNR_QIDX_W)) begin : g_bad_depth
      cnr_elab_error_replay_depth u_error ();
    end
  endgenerate

  // reset registers, one per unit
  // every unit's rst_n port faces a register, as its data ports do, so the units enter and leave reset one
  // cycle after rst_n falls and rises. keep stops synthesis from joining the ten equal registers, so that
  // each unit's reset net starts at a register of its own
  (* keep *) reg regs_rst_n_reg;
  (* keep *) reg ingest_rst_n_reg;
  (* keep *) reg mf_rst_n_reg;
  (* keep *) reg acq_rst_n_reg;
  (* keep *) reg burst_ctrl_rst_n_reg;
  (* keep *) reg replay_rst_n_reg;
  (* keep *) reg timing_rst_n_reg;
  (* keep *) reg eq_rst_n_reg;
  (* keep *) reg carrier_rst_n_reg;
  (* keep *) reg output_rst_n_reg;

  always @(posedge clk) begin
    regs_rst_n_reg <= rst_n;
    ingest_rst_n_reg <= rst_n;
    mf_rst_n_reg <= rst_n;
    acq_rst_n_reg <= rst_n;
    burst_ctrl_rst_n_reg <= rst_n;
    replay_rst_n_reg <= rst_n;
    timing_rst_n_reg <= rst_n;
    eq_rst_n_reg <= rst_n;
    carrier_rst_n_reg <= rst_n;
    output_rst_n_reg <= rst_n;
  end

  // handshakes between the ports and the units
  // rst_n gates both sides, because the units are not yet in reset in the first cycle in which it is low
  wire sample_tvalid = rst_n && s_axis_sample_tvalid;
  wire cmd_tvalid = rst_n && s_axis_cmd_tvalid;
  wire cmd_tready;
  wire soft_tvalid;
  wire soft_tready = rst_n && m_axis_soft_tready;
  wire desc_tvalid;
  wire desc_tready = rst_n && m_axis_desc_tready;
  wire axil_awvalid = rst_n && s_axil_awvalid;
  wire axil_awready;
  wire axil_wvalid = rst_n && s_axil_wvalid;
  wire axil_wready;
  wire axil_bvalid;
  wire axil_bready = rst_n && s_axil_bready;
  wire axil_arvalid = rst_n && s_axil_arvalid;
  wire axil_arready;
  wire axil_rvalid;
  wire axil_rready = rst_n && s_axil_rready;

  assign s_axis_cmd_tready = rst_n && cmd_tready;
  assign m_axis_soft_tvalid = rst_n && soft_tvalid;
  assign m_axis_desc_tvalid = rst_n && desc_tvalid;
  assign s_axil_awready = rst_n && axil_awready;
  assign s_axil_wready = rst_n && axil_wready;
  assign s_axil_bvalid = rst_n && axil_bvalid;
  assign s_axil_arready = rst_n && axil_arready;
  assign s_axil_rvalid = rst_n && axil_rvalid;

  // time base
  wire [   `CNR_FRAME_W-1:0] frame_index;
  wire [   `CNR_FRAME_W-1:0] counter_offset;
  wire [   `CNR_FRAME_W-1:0] sample_count;
  wire                       aligned;
  wire                       realign_event;
  wire                       stat_drop;

  // register outputs
  wire                       counter_load;
  wire [   `CNR_FRAME_W-1:0] counter_load_value;
  wire                       realign_req;
  wire                       flush_req;
  wire                       flush_all;
  wire [     `CNR_CAR_W-1:0] flush_carrier;
  wire [   NUM_CARRIERS-1:0] cfg_enable;
  wire [ 2*NUM_CARRIERS-1:0] cfg_rolloff;
  wire [ `CNR_PILOT_PAT_W*NUM_CARRIERS-1:0] cfg_pilot_pat;
  wire                       pre_wr_en;
  wire [     `CNR_CAR_W-1:0] pre_wr_carrier;
  wire [                2:0] pre_wr_word;
  wire [               31:0] pre_wr_data;
  wire [`CNR_ETA_W*ETA_ENTRIES-1:0] cfg_eta;
  wire [   `CNR_SHIFT_W-1:0] cfg_dc_shift;
  wire [   `CNR_SHIFT_W-1:0] cfg_hist_shift;
  wire [               15:0] cfg_min_lead;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_tm_kp_acq;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_tm_ki_acq;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_tm_kp_trk;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_tm_ki_trk;
  wire [               15:0] cfg_tm_lock_thr;
  wire [ `CNR_TIMEOUT_W-1:0] cfg_tm_timeout;
  wire [   `CNR_SHIFT_W-1:0] cfg_lms_mu_train;
  wire [   `CNR_SHIFT_W-1:0] cfg_lms_mu_dd;
  wire [               15:0] cfg_train_thr;
  wire [               15:0] cfg_freeze_hi;
  wire [               15:0] cfg_freeze_lo;
  wire [ `CNR_TIMEOUT_W-1:0] cfg_train_timeout;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk;
  wire [`CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk;
  wire [               15:0] cfg_cr_lock_thr;
  wire [  `CNR_PHASE_W-1:0] cfg_capture_limit;

  // status into the registers
  wire [   NUM_CARRIERS-1:0] carrier_busy;
  wire                       stat_cmd;

  // command tags and marker requests for the soft stream
  wire                       tag_valid;
  wire [         CIDX_W-1:0] tag_carrier;
  wire [          QBITS-1:0] tag_qidx;
  wire [     `CNR_TAG_W-1:0] tag_data;
  wire [         MARK_W-1:0] mark_set;
  wire                       stat_found;
  wire                       stat_missed;
  wire                       stat_aborted;
  wire                       stat_overflow;

  // ingest record
  wire                       in_valid;
  wire [     `CNR_CAR_W-1:0] in_carrier;
  wire                       in_sample_valid;
  wire                       in_gap;
  wire [   `CNR_FRAME_W-1:0] in_frame;
  wire [    `CNR_SNUM_W-1:0] in_sample_num;
  wire [      `CNR_IN_W-1:0] in_i;
  wire [      `CNR_IN_W-1:0] in_q;

  // matched-filter record
  wire                       mf_valid;
  wire [     `CNR_CAR_W-1:0] mf_carrier;
  wire                       mf_sample_valid;
  wire                       mf_gap;
  wire [   `CNR_FRAME_W-1:0] mf_frame;
  wire [    `CNR_SNUM_W-1:0] mf_sample_num;
  wire [      `CNR_MF_W-1:0] mf_i;
  wire [      `CNR_MF_W-1:0] mf_q;

  // search tag
  wire                       srch_valid;
  wire [     `CNR_CAR_W-1:0] srch_carrier;
  wire                       srch_active;
  wire                       srch_first;
  wire                       srch_last;
  wire [     `CNR_SEG_W-1:0] srch_segments;
  wire [    `CNR_QIDX_W-1:0] srch_qidx;
  wire [    `CNR_CAND_W-1:0] srch_index;

  // acquisition results
  wire                       res_valid;
  wire [     `CNR_CAR_W-1:0] res_carrier;
  wire [    `CNR_QIDX_W-1:0] res_qidx;
  wire                       res_found;
  wire [    `CNR_CAND_W-1:0] res_index;
  wire [     `CNR_FRAC_W-1:0] res_frac;
  wire [    `CNR_PHASE_W-1:0] res_freq;
  wire [     `CNR_GAIN_W-1:0] res_gain;
  wire [   `CNR_METRIC_W-1:0] res_peak;
  wire [   `CNR_METRIC_W-1:0] res_runner;
  wire [   `CNR_METRIC_W-1:0] res_thresh;

  // launch tag
  wire                       rpl_valid;
  wire [     `CNR_CAR_W-1:0] rpl_carrier;
  wire                       rpl_launch;
  wire                       rpl_abort;
  wire [    `CNR_QIDX_W-1:0] rpl_qidx;
  wire [     `CNR_MOD_W-1:0] rpl_mod;
  wire [     `CNR_SEG_W-1:0] rpl_segments;
  wire [     `CNR_PAY_W-1:0] rpl_payload;
  wire [    `CNR_PLEN_W-1:0] rpl_pilot_len;
  wire [  `CNR_PSPACE_W-1:0] rpl_pilot_space;
  wire [     `CNR_FRAC_W-1:0] rpl_frac;
  wire [    `CNR_PHASE_W-1:0] rpl_freq;
  wire [     `CNR_GAIN_W-1:0] rpl_gain;

  // replay record
  wire                       rp_valid;
  wire [     `CNR_CAR_W-1:0] rp_carrier;
  wire                       rp_sample_valid;
  wire                       rp_gap;
  wire [ `CNR_FRAME_LO_W-1:0] rp_frame_lo;
  wire [  `CNR_SAMPLE_W-1:0] rp_i;
  wire [  `CNR_SAMPLE_W-1:0] rp_q;
  wire                       rp_launch;
  wire                       rp_abort;
  wire [    `CNR_QIDX_W-1:0] rp_qidx;
  wire [     `CNR_MOD_W-1:0] rp_mod;
  wire [     `CNR_SEG_W-1:0] rp_segments;
  wire [     `CNR_PAY_W-1:0] rp_payload;
  wire [    `CNR_PLEN_W-1:0] rp_pilot_len;
  wire [  `CNR_PSPACE_W-1:0] rp_pilot_space;
  wire [     `CNR_FRAC_W-1:0] rp_frac;
  wire [    `CNR_PHASE_W-1:0] rp_freq;

  // timing record
  wire                       tm_valid;
  wire [     `CNR_CAR_W-1:0] tm_carrier;
  wire [                1:0] tm_count;
  wire [  `CNR_SAMPLE_W-1:0] tm_i0;
  wire [  `CNR_SAMPLE_W-1:0] tm_q0;
  wire [  `CNR_SAMPLE_W-1:0] tm_i1;
  wire [  `CNR_SAMPLE_W-1:0] tm_q1;
  wire                       tm_sym;
  wire                       tm_sym_sel;
  wire [     `CNR_KIND_W-1:0] tm_kind;
  wire                       tm_known;
  wire                       tm_pre_end;
  wire                       tm_last;
  wire [      `CNR_BST_W-1:0] tm_state;
  wire                       tm_launch;
  wire                       tm_abort;
  wire [    `CNR_QIDX_W-1:0] tm_qidx;
  wire [     `CNR_MOD_W-1:0] tm_mod;
  wire [     `CNR_PAY_W-1:0] tm_payload;
  wire [    `CNR_PHASE_W-1:0] tm_freq;
  wire                       tm_gap;
  wire                       tm_end;
  wire [    `CNR_QIDX_W-1:0] tm_end_qidx;
  wire [     `CNR_OUT_W-1:0] tm_outcome;
  wire [     `CNR_RSN_W-1:0] tm_reason;
  wire                       tm_tlock;
  wire [ `CNR_FRAME_LO_W-1:0] tm_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] tm_arrival_frac;

  // equalizer and carrier
  wire [  `CNR_SAMPLE_W-1:0] rot_cos;
  wire [  `CNR_SAMPLE_W-1:0] rot_sin;
  wire                       eqc_preamble;
  wire                       eqc_known;
  wire                       eqc_launch;
  wire [  `CNR_SAMPLE_W-1:0] eqc_x_i;
  wire [  `CNR_SAMPLE_W-1:0] eqc_x_q;
  wire                       eqo_valid;
  wire [     `CNR_CAR_W-1:0] eqo_carrier;
  wire                       eqo_sym;
  wire [  `CNR_SAMPLE_W-1:0] eqo_z_i;
  wire [  `CNR_SAMPLE_W-1:0] eqo_z_q;
  wire [                2:0] eqo_decision;
  wire [     `CNR_KIND_W-1:0] eqo_kind;
  wire                       eqo_known;
  wire                       eqo_pre_end;
  wire                       eqo_last;
  wire [      `CNR_BST_W-1:0] eqo_state;
  wire                       eqo_launch;
  wire                       eqo_abort;
  wire [    `CNR_QIDX_W-1:0] eqo_qidx;
  wire [     `CNR_MOD_W-1:0] eqo_mod;
  wire [     `CNR_PAY_W-1:0] eqo_payload;
  wire                       eqo_gap;
  wire                       eqo_end;
  wire [    `CNR_QIDX_W-1:0] eqo_end_qidx;
  wire [     `CNR_OUT_W-1:0] eqo_outcome;
  wire [     `CNR_RSN_W-1:0] eqo_reason;
  wire                       eqo_tlock;
  wire                       eqo_frozen;
  wire                       eqo_trained;
  wire [ `CNR_FRAME_LO_W-1:0] eqo_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] eqo_arrival_frac;

  // symbol record into output
  wire                       sym_valid;
  wire [     `CNR_CAR_W-1:0] sym_carrier;
  wire                       sym_strobe;
  wire [     `CNR_KIND_W-1:0] sym_kind;
  wire [  `CNR_SAMPLE_W-1:0] sym_i;
  wire [  `CNR_SAMPLE_W-1:0] sym_q;
  wire                       sym_last;
  wire                       sym_launch;
  wire                       sym_abort;
  wire [    `CNR_QIDX_W-1:0] sym_qidx;
  wire [     `CNR_PAY_W-1:0] sym_payload;
  wire                       sym_gap;
  wire                       sym_end;
  wire [    `CNR_QIDX_W-1:0] sym_end_qidx;
  wire [     `CNR_OUT_W-1:0] sym_outcome;
  wire [     `CNR_RSN_W-1:0] sym_reason;
  wire                       sym_tlock;
  wire                       sym_clock;
  wire                       sym_frozen;
  wire [     `CNR_SLIP_W-1:0] sym_slips;
  wire [    `CNR_PHASE_W-1:0] sym_fine_freq;
  wire [ `CNR_FRAME_LO_W-1:0] sym_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac;

  // retire interface
  wire                       ret_valid;
  wire [     `CNR_CAR_W-1:0] ret_carrier;
  wire [    `CNR_QIDX_W-1:0] ret_qidx;
  wire                       ret_tlast;
  wire [     `CNR_OUT_W-1:0] ret_outcome;
  wire [     `CNR_RSN_W-1:0] ret_reason;
  wire                       ret_tlock;
  wire                       ret_clock;
  wire                       ret_frozen;
  wire [     `CNR_SLIP_W-1:0] ret_slips;
  wire [    `CNR_PHASE_W-1:0] ret_fine_freq;
  wire [ `CNR_FRAME_LO_W-1:0] ret_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] ret_arrival_frac;
  wire [    `CNR_COUNT_W-1:0] ret_count;
  wire                       ret_overflow;
  wire [    `CNR_COUNT_W-1:0] ret_erasures;
  wire                       ret_gap;
  wire                       ret_trunc;

  // descriptor release
  wire                       rel_valid;
  wire                       rel_ready;
  wire [     `CNR_OUT_W-1:0] rel_outcome;
  wire [     `CNR_RSN_W-1:0] rel_reason;
  wire [     `CNR_TAG_W-1:0] rel_tag;
  wire [                7:0] rel_carrier;
  wire [   `CNR_FRAME_W-1:0] rel_start;
  wire [ `CNR_FRAME_LO_W-1:0] rel_start_lo;
  wire [    `CNR_PHASE_W-1:0] rel_freq;
  wire [     `CNR_GAIN_W-1:0] rel_gain;
  wire [   `CNR_METRIC_W-1:0] rel_peak;
  wire [   `CNR_METRIC_W-1:0] rel_runner;
  wire [   `CNR_METRIC_W-1:0] rel_thresh;
  wire                       rel_tlock;
  wire                       rel_clock;
  wire                       rel_frozen;
  wire [     `CNR_SLIP_W-1:0] rel_slips;
  wire [    `CNR_PHASE_W-1:0] rel_fine_freq;
  wire [ `CNR_FRAME_LO_W-1:0] rel_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac;
  wire [    `CNR_COUNT_W-1:0] rel_count;
  wire                       rel_overflow;
  wire [    `CNR_COUNT_W-1:0] rel_erasures;
  wire                       rel_gap;
  wire                       rel_trunc;

  cnr_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .ETA_ENTRIES (ETA_ENTRIES),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .FF_TAPS     (FF_TAPS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (regs_rst_n_reg),
      .s_axil_awvalid    (axil_awvalid),
      .s_axil_awready    (axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (axil_wvalid),
      .s_axil_wready     (axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (axil_bvalid),
      .s_axil_bready     (axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (axil_arvalid),
      .s_axil_arready    (axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (axil_rvalid),
      .s_axil_rready     (axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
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

  cnr_ingest #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_ingest (
      .clk                 (clk),
      .rst_n               (ingest_rst_n_reg),
      .s_axis_sample_tvalid(sample_tvalid),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .cfg_dc_shift        (cfg_dc_shift),
      .counter_load        (counter_load),
      .counter_load_value  (counter_load_value),
      .realign_req         (realign_req),
      .frame_index         (frame_index),
      .counter_offset      (counter_offset),
      .sample_count        (sample_count),
      .aligned             (aligned),
      .realign_event       (realign_event),
      .stat_drop           (stat_drop),
      .in_valid            (in_valid),
      .in_carrier          (in_carrier),
      .in_sample_valid     (in_sample_valid),
      .in_gap              (in_gap),
      .in_frame            (in_frame),
      .in_sample_num       (in_sample_num),
      .in_i                (in_i),
      .in_q                (in_q)
  );

  cnr_mf #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_mf (
      .clk            (clk),
      .rst_n          (mf_rst_n_reg),
      .cfg_rolloff    (cfg_rolloff),
      .in_valid       (in_valid),
      .in_carrier     (in_carrier),
      .in_sample_valid(in_sample_valid),
      .in_gap         (in_gap),
      .in_frame       (in_frame),
      .in_sample_num  (in_sample_num),
      .in_i           (in_i),
      .in_q           (in_q),
      .mf_valid       (mf_valid),
      .mf_carrier     (mf_carrier),
      .mf_sample_valid(mf_sample_valid),
      .mf_gap         (mf_gap),
      .mf_frame       (mf_frame),
      .mf_sample_num  (mf_sample_num),
      .mf_i           (mf_i),
      .mf_q           (mf_q)
  );

  cnr_acq #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .ETA_ENTRIES (ETA_ENTRIES)
  ) u_acq (
      .clk            (clk),
      .rst_n          (acq_rst_n_reg),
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

  cnr_burst_ctrl #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_burst_ctrl (
      .clk              (clk),
      .rst_n            (burst_ctrl_rst_n_reg),
      .s_axis_cmd_tvalid(cmd_tvalid),
      .s_axis_cmd_tready(cmd_tready),
      .s_axis_cmd_tdata (s_axis_cmd_tdata),
      .frame_index      (frame_index),
      .counter_offset   (counter_offset),
      .realign_event    (realign_event),
      .cfg_enable       (cfg_enable),
      .cfg_min_lead     (cfg_min_lead),
      .flush_req        (flush_req),
      .flush_all        (flush_all),
      .flush_carrier    (flush_carrier),
      .carrier_busy     (carrier_busy),
      .stat_cmd         (stat_cmd),
      .tag_valid        (tag_valid),
      .tag_carrier      (tag_carrier),
      .tag_qidx         (tag_qidx),
      .tag_data         (tag_data),
      .mark_set         (mark_set),
      .mf_valid         (mf_valid),
      .mf_carrier       (mf_carrier),
      .mf_sample_valid  (mf_sample_valid),
      .mf_gap           (mf_gap),
      .mf_frame         (mf_frame),
      .mf_sample_num    (mf_sample_num),
      .srch_valid       (srch_valid),
      .srch_carrier     (srch_carrier),
      .srch_active      (srch_active),
      .srch_first       (srch_first),
      .srch_last        (srch_last),
      .srch_segments    (srch_segments),
      .srch_qidx        (srch_qidx),
      .srch_index       (srch_index),
      .res_valid        (res_valid),
      .res_carrier      (res_carrier),
      .res_qidx         (res_qidx),
      .res_found        (res_found),
      .res_index        (res_index),
      .res_frac         (res_frac),
      .res_freq         (res_freq),
      .res_gain         (res_gain),
      .res_peak         (res_peak),
      .res_runner       (res_runner),
      .res_thresh       (res_thresh),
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
      .rpl_gain         (rpl_gain),
      .ret_valid        (ret_valid),
      .ret_carrier      (ret_carrier),
      .ret_qidx         (ret_qidx),
      .ret_tlast        (ret_tlast),
      .ret_outcome      (ret_outcome),
      .ret_reason       (ret_reason),
      .ret_tlock        (ret_tlock),
      .ret_clock        (ret_clock),
      .ret_frozen       (ret_frozen),
      .ret_slips        (ret_slips),
      .ret_fine_freq    (ret_fine_freq),
      .ret_arrival_lo   (ret_arrival_lo),
      .ret_arrival_frac (ret_arrival_frac),
      .ret_count        (ret_count),
      .ret_overflow     (ret_overflow),
      .ret_erasures     (ret_erasures),
      .ret_gap          (ret_gap),
      .ret_trunc        (ret_trunc),
      .rel_valid        (rel_valid),
      .rel_ready        (rel_ready),
      .rel_outcome      (rel_outcome),
      .rel_reason       (rel_reason),
      .rel_tag          (rel_tag),
      .rel_carrier      (rel_carrier),
      .rel_start        (rel_start),
      .rel_start_lo     (rel_start_lo),
      .rel_freq         (rel_freq),
      .rel_gain         (rel_gain),
      .rel_peak         (rel_peak),
      .rel_runner       (rel_runner),
      .rel_thresh       (rel_thresh),
      .rel_tlock        (rel_tlock),
      .rel_clock        (rel_clock),
      .rel_frozen       (rel_frozen),
      .rel_slips        (rel_slips),
      .rel_fine_freq    (rel_fine_freq),
      .rel_arrival_lo   (rel_arrival_lo),
      .rel_arrival_frac (rel_arrival_frac),
      .rel_count        (rel_count),
      .rel_overflow     (rel_overflow),
      .rel_erasures     (rel_erasures),
      .rel_gap          (rel_gap),
      .rel_trunc        (rel_trunc)
  );

  cnr_replay #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .clk            (clk),
      .rst_n          (replay_rst_n_reg),
      .mf_valid       (mf_valid),
      .mf_carrier     (mf_carrier),
      .mf_sample_valid(mf_sample_valid),
      .mf_gap         (mf_gap),
      .mf_frame       (mf_frame),
      .mf_sample_num  (mf_sample_num),
      .mf_i           (mf_i),
      .mf_q           (mf_q),
      .rpl_valid      (rpl_valid),
      .rpl_carrier    (rpl_carrier),
      .rpl_launch     (rpl_launch),
      .rpl_abort      (rpl_abort),
      .rpl_qidx       (rpl_qidx),
      .rpl_mod        (rpl_mod),
      .rpl_segments   (rpl_segments),
      .rpl_payload    (rpl_payload),
      .rpl_pilot_len  (rpl_pilot_len),
      .rpl_pilot_space(rpl_pilot_space),
      .rpl_frac       (rpl_frac),
      .rpl_freq       (rpl_freq),
      .rpl_gain       (rpl_gain),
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
      .rp_freq        (rp_freq)
  );

  cnr_timing #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE)
  ) u_timing (
      .clk            (clk),
      .rst_n          (timing_rst_n_reg),
      .pre_wr_en      (pre_wr_en),
      .pre_wr_carrier (pre_wr_carrier),
      .pre_wr_word    (pre_wr_word),
      .pre_wr_data    (pre_wr_data),
      .cfg_pilot_pat  (cfg_pilot_pat),
      .cfg_tm_kp_acq  (cfg_tm_kp_acq),
      .cfg_tm_ki_acq  (cfg_tm_ki_acq),
      .cfg_tm_kp_trk  (cfg_tm_kp_trk),
      .cfg_tm_ki_trk  (cfg_tm_ki_trk),
      .cfg_tm_lock_thr(cfg_tm_lock_thr),
      .cfg_tm_timeout (cfg_tm_timeout),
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

  cnr_eq #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .FF_TAPS     (FF_TAPS)
  ) u_eq (
      .clk              (clk),
      .rst_n            (eq_rst_n_reg),
      .cfg_lms_mu_train (cfg_lms_mu_train),
      .cfg_lms_mu_dd    (cfg_lms_mu_dd),
      .cfg_train_thr    (cfg_train_thr),
      .cfg_freeze_hi    (cfg_freeze_hi),
      .cfg_freeze_lo    (cfg_freeze_lo),
      .cfg_train_timeout(cfg_train_timeout),
      .tm_valid         (tm_valid),
      .tm_carrier       (tm_carrier),
      .tm_count         (tm_count),
      .tm_i0            (tm_i0),
      .tm_q0            (tm_q0),
      .tm_i1            (tm_i1),
      .tm_q1            (tm_q1),
      .tm_sym           (tm_sym),
      .tm_sym_sel       (tm_sym_sel),
      .tm_kind          (tm_kind),
      .tm_known         (tm_known),
      .tm_pre_end       (tm_pre_end),
      .tm_last          (tm_last),
      .tm_state         (tm_state),
      .tm_launch        (tm_launch),
      .tm_abort         (tm_abort),
      .tm_qidx          (tm_qidx),
      .tm_mod           (tm_mod),
      .tm_payload       (tm_payload),
      .tm_gap           (tm_gap),
      .tm_end           (tm_end),
      .tm_end_qidx      (tm_end_qidx),
      .tm_outcome       (tm_outcome),
      .tm_reason        (tm_reason),
      .tm_tlock         (tm_tlock),
      .tm_arrival_lo    (tm_arrival_lo),
      .tm_arrival_frac  (tm_arrival_frac),
      .rot_cos          (rot_cos),
      .rot_sin          (rot_sin),
      .eqc_preamble     (eqc_preamble),
      .eqc_known        (eqc_known),
      .eqc_launch       (eqc_launch),
      .eqc_x_i          (eqc_x_i),
      .eqc_x_q          (eqc_x_q),
      .eqo_valid        (eqo_valid),
      .eqo_carrier      (eqo_carrier),
      .eqo_sym          (eqo_sym),
      .eqo_z_i          (eqo_z_i),
      .eqo_z_q          (eqo_z_q),
      .eqo_decision     (eqo_decision),
      .eqo_kind         (eqo_kind),
      .eqo_known        (eqo_known),
      .eqo_pre_end      (eqo_pre_end),
      .eqo_last         (eqo_last),
      .eqo_state        (eqo_state),
      .eqo_launch       (eqo_launch),
      .eqo_abort        (eqo_abort),
      .eqo_qidx         (eqo_qidx),
      .eqo_mod          (eqo_mod),
      .eqo_payload      (eqo_payload),
      .eqo_gap          (eqo_gap),
      .eqo_end          (eqo_end),
      .eqo_end_qidx     (eqo_end_qidx),
      .eqo_outcome      (eqo_outcome),
      .eqo_reason       (eqo_reason),
      .eqo_tlock        (eqo_tlock),
      .eqo_frozen       (eqo_frozen),
      .eqo_trained      (eqo_trained),
      .eqo_arrival_lo   (eqo_arrival_lo),
      .eqo_arrival_frac (eqo_arrival_frac)
  );

  cnr_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_carrier (
      .clk              (clk),
      .rst_n            (carrier_rst_n_reg),
      .cfg_cr_kp_acq    (cfg_cr_kp_acq),
      .cfg_cr_ki_acq    (cfg_cr_ki_acq),
      .cfg_cr_kp_trk    (cfg_cr_kp_trk),
      .cfg_cr_ki_trk    (cfg_cr_ki_trk),
      .cfg_cr_lock_thr  (cfg_cr_lock_thr),
      .cfg_capture_limit(cfg_capture_limit),
      .tm_valid         (tm_valid),
      .tm_carrier       (tm_carrier),
      .tm_launch        (tm_launch),
      .tm_freq          (tm_freq),
      .rot_cos          (rot_cos),
      .rot_sin          (rot_sin),
      .eqc_preamble     (eqc_preamble),
      .eqc_known        (eqc_known),
      .eqc_launch       (eqc_launch),
      .eqc_x_i          (eqc_x_i),
      .eqc_x_q          (eqc_x_q),
      .eqo_valid        (eqo_valid),
      .eqo_carrier      (eqo_carrier),
      .eqo_sym          (eqo_sym),
      .eqo_z_i          (eqo_z_i),
      .eqo_z_q          (eqo_z_q),
      .eqo_decision     (eqo_decision),
      .eqo_kind         (eqo_kind),
      .eqo_known        (eqo_known),
      .eqo_pre_end      (eqo_pre_end),
      .eqo_last         (eqo_last),
      .eqo_state        (eqo_state),
      .eqo_launch       (eqo_launch),
      .eqo_abort        (eqo_abort),
      .eqo_qidx         (eqo_qidx),
      .eqo_mod          (eqo_mod),
      .eqo_payload      (eqo_payload),
      .eqo_gap          (eqo_gap),
      .eqo_end          (eqo_end),
      .eqo_end_qidx     (eqo_end_qidx),
      .eqo_outcome      (eqo_outcome),
      .eqo_reason       (eqo_reason),
      .eqo_tlock        (eqo_tlock),
      .eqo_frozen       (eqo_frozen),
      .eqo_trained      (eqo_trained),
      .eqo_arrival_lo   (eqo_arrival_lo),
      .eqo_arrival_frac (eqo_arrival_frac),
      .sym_valid        (sym_valid),
      .sym_carrier      (sym_carrier),
      .sym_strobe       (sym_strobe),
      .sym_kind         (sym_kind),
      .sym_i            (sym_i),
      .sym_q            (sym_q),
      .sym_last         (sym_last),
      .sym_launch       (sym_launch),
      .sym_abort        (sym_abort),
      .sym_qidx         (sym_qidx),
      .sym_payload      (sym_payload),
      .sym_gap          (sym_gap),
      .sym_end          (sym_end),
      .sym_end_qidx     (sym_end_qidx),
      .sym_outcome      (sym_outcome),
      .sym_reason       (sym_reason),
      .sym_tlock        (sym_tlock),
      .sym_clock        (sym_clock),
      .sym_frozen       (sym_frozen),
      .sym_slips        (sym_slips),
      .sym_fine_freq    (sym_fine_freq),
      .sym_arrival_lo   (sym_arrival_lo),
      .sym_arrival_frac (sym_arrival_frac)
  );

  cnr_output #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_output (
      .clk               (clk),
      .rst_n             (output_rst_n_reg),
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
      .m_axis_soft_tdata (m_axis_soft_tdata),
      .m_axis_soft_tuser (m_axis_soft_tuser),
      .m_axis_soft_tlast (m_axis_soft_tlast),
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
      .m_axis_desc_tdata (m_axis_desc_tdata),
      .stat_found        (stat_found),
      .stat_missed       (stat_missed),
      .stat_aborted      (stat_aborted),
      .stat_overflow     (stat_overflow)
  );

endmodule
