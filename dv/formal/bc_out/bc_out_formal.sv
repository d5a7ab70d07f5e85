`include "cnr_defs.vh"

// burst control and the output unit as built, with the units between them replaced by free inputs. Records
// pass from the replay tag to the output in the same slot, so the lanes have zero latency. CNR_BC_OUT_ONE
// sends every command to carrier 0 and holds realign low, which keeps a whole window within reach of bounded
// model checking. CNR_BC_OUT_STEADY holds reset high, fills every slot and answers acquisition at once.
// CNR_BC_OUT_FAIR adds a data symbol at every visit of a burst and always ready sinks, so the window bound
// can be checked

module bc_out_formal (
    input logic clk,

    // reset after the first cycles
    input logic reset_in,

    // commands
    input logic cmd_valid_in,
    input logic [1:0] cmd_carrier_in,
    input logic cmd_range_in,
    input logic cmd_bad_in,
    input logic cmd_wide_in,
    input logic [1:0] cmd_length_in,
    input logic [1:0] cmd_lead_in,

    // registers and time base
    input logic [3:0] enable_in,
    input logic [1:0] min_lead_in,
    input logic flush_in,
    input logic flush_all_in,
    input logic [1:0] flush_carrier_in,
    input logic realign_in,
    input logic load_in,
    input logic [2:0] load_value_in,
    input logic sample_valid_in,
    input logic gap_in,

    // acquisition
    input logic acq_take_in,
    input logic [1:0] acq_pick_in,
    input logic acq_found_in,
    input logic [`CNR_CAND_W-1:0] acq_index_in,

    // lanes
    input logic lane_data_in,
    input logic lane_end_in,
    input logic lane_found_in,
    input logic lane_late_in,
    input logic lane_gap_in,

    // sinks
    input logic soft_ready_in,
    input logic desc_ready_in
);

  localparam int N = 4;
  localparam int QD = 2;
  localparam int D = 12;
  localparam int SEARCH_DELAY = 1;

`ifdef CNR_BC_OUT_FAIR
  `define CNR_BC_OUT_STEADY
  localparam bit FAIR = 1'b1;
`else
  localparam bit FAIR = 1'b0;
`endif

`ifdef CNR_BC_OUT_STEADY
  localparam bit STEADY = 1'b1;
`else
  localparam bit STEADY = 1'b0;
`endif

`ifdef CNR_BC_OUT_ONE
  localparam bit ONE = 1'b1;
`else
  localparam bit ONE = 1'b0;
`endif

  // reset
  logic [1:0] boot = 2'd0;
  always_ff @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;
  wire rst_n = (boot == 2'd3) && (STEADY || !reset_in);

  // one slot per clock, carrier s in slot s. A counter load takes effect at the next frame and moves the
  // counter by -4 to 3 frames, which keeps command starts near the frame index. The offset is held in 8 bits
  // and sign-extended, a range that no bounded task can leave with one load a frame
  localparam int OFFSET_W = 8;
  logic [1:0] slot = 2'd0;
  logic [`CNR_FRAME_W-1:0] frame = '0;
  logic signed [OFFSET_W-1:0] offset_small = '0;
  logic load_pending = 1'b0;
  logic signed [OFFSET_W-1:0] load_value;
  wire [`CNR_FRAME_W-1:0] offset = `CNR_FRAME_W'(offset_small);

  always_ff @(posedge clk) begin
    slot <= slot + 2'd1;
    if (slot == 2'd3) frame <= frame + 1'b1;
    if (!rst_n) begin
      offset_small <= '0;
      load_pending <= 1'b0;
    end else begin
      if (load_in) begin
        load_pending <= 1'b1;
        load_value   <= offset_small + OFFSET_W'(signed'(load_value_in));
      end
      if (slot == 2'd3 && load_pending && !load_in) begin
        offset_small <= load_value;
        load_pending <= 1'b0;
      end
    end
  end

  wire [`CNR_FRAME_W-1:0] frame_index = frame + 2;
  wire mf_sample_valid = STEADY || sample_valid_in;

  // commands start 0 to 3 frames after the sample counter
  wire tready;
  logic cmd_valid;
  logic [`CNR_CMD_W-1:0] cmd_data;

  bc_cmd_source #(
      .NUM_CARRIERS(N),
      .SEQ_W       (3),
      .ONE         (ONE)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_in  (cmd_valid_in),
      .carrier_in(cmd_carrier_in),
      .range_in  (cmd_range_in),
      .bad_in    (cmd_bad_in),
      .wide_in   (cmd_wide_in),
      .length_in (cmd_length_in),
      .start_in  (frame_index + offset + `CNR_FRAME_W'(cmd_lead_in)),
      .tvalid    (cmd_valid),
      .tready    (tready),
      .tdata     (cmd_data)
  );

  // acquisition answers each window's last candidate within three cycles, one result per clock
  logic srch_valid, srch_active, srch_first, srch_last;
  logic [`CNR_CAR_W-1:0] srch_carrier;
  logic [`CNR_QIDX_W-1:0] srch_qidx;
  logic [`CNR_CAND_W-1:0] srch_index;
  logic res_valid;
  logic [1:0] acq_pick;
  logic [`CNR_QIDX_W-1:0] res_qidx;
  logic [`CNR_CAND_W-1:0] res_index;

  bc_acq_model #(
      .NUM_CARRIERS(N),
      .IMMEDIATE   (STEADY)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .srch_last   (srch_last),
      .srch_carrier(srch_carrier),
      .srch_qidx   (srch_qidx),
      .srch_index  (srch_index),
      .take_in     (acq_take_in),
      .pick_in     (acq_pick_in),
      .index_in    (acq_index_in),
      .res_valid   (res_valid),
      .res_pick    (acq_pick),
      .res_qidx    (res_qidx),
      .res_index   (res_index),
      .clash       ()
  );

  // lanes: the launch and abort tags travel in band, each carrier holds at most one burst
  logic rpl_valid, rpl_launch, rpl_abort;
  logic [`CNR_CAR_W-1:0] rpl_carrier;
  logic [`CNR_QIDX_W-1:0] rpl_qidx;
  logic [`CNR_PAY_W-1:0] rpl_payload;
  logic lane_active[N];
  logic lane_known[N];
  logic [`CNR_QIDX_W-1:0] lane_qidx[N];
  // lengths are 1 to 4 symbols, and the launch carries the commanded one (p_launch_length)
  logic [2:0] lane_length[N];
  logic [2:0] lane_sent[N];

  wire [1:0] rc = rpl_carrier[1:0];
  wire active = lane_active[rc];
  wire sym_data = FAIR ? active : lane_data_in;
  wire sym_last = sym_data && active && (lane_sent[rc] + 1'b1 == lane_length[rc]);
  wire end_cut = rpl_launch && active;
  wire end_early = active && lane_end_in;
  wire end_late = !active && lane_known[rc] && lane_late_in;
  wire sym_end = rpl_valid && (end_cut || end_early || sym_last || end_late);
  wire [`CNR_OUT_W-1:0] sym_outcome = (sym_last || lane_found_in) ? `CNR_OUT_FOUND : `CNR_OUT_MISSED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        lane_active[i] <= 1'b0;
        lane_known[i]  <= 1'b0;
      end
    end else if (rpl_valid) begin
      if (sym_data && active) lane_sent[rc] <= lane_sent[rc] + 1'b1;
      if (rpl_abort || sym_end) lane_active[rc] <= 1'b0;
      if (rpl_launch) begin
        lane_active[rc] <= 1'b1;
        lane_known[rc]  <= 1'b1;
        lane_qidx[rc]   <= rpl_qidx;
        lane_length[rc] <= rpl_payload[2:0];
        lane_sent[rc]   <= '0;
      end
    end
  end

  // burst control to the output unit
  logic rel_valid, rel_ready;
  logic [`CNR_OUT_W-1:0] rel_outcome;
  logic [`CNR_RSN_W-1:0] rel_reason;
  logic [`CNR_TAG_W-1:0] rel_tag;
  logic [7:0] rel_carrier;
  logic [`CNR_FRAME_W-1:0] rel_start;
  logic [`CNR_FRAME_LO_W-1:0] rel_start_lo;
  logic [`CNR_PHASE_W-1:0] rel_freq;
  logic [`CNR_GAIN_W-1:0] rel_gain;
  logic [`CNR_METRIC_W-1:0] rel_peak, rel_runner, rel_thresh;
  logic rel_tlock, rel_clock, rel_frozen, rel_overflow, rel_gap, rel_trunc;
  logic [`CNR_SLIP_W-1:0] rel_slips;
  logic [`CNR_PHASE_W-1:0] rel_fine_freq;
  logic [`CNR_FRAME_LO_W-1:0] rel_arrival_lo;
  logic [`CNR_ARRIVAL_FRAC_W-1:0] rel_arrival_frac;
  logic [`CNR_COUNT_W-1:0] rel_count, rel_erasures;

  // output unit to burst control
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

  // command tags and marker requests
  logic tag_valid;
  logic [1:0] tag_carrier;
  logic tag_qidx;
  logic [`CNR_TAG_W-1:0] tag_data;
  logic [N*QD-1:0] mark_set;

  // streams
  logic soft_valid, soft_last, desc_valid;
  logic [`CNR_SOFT_DATA_W-1:0] soft_data;
  logic [`CNR_SOFT_USER_W-1:0] soft_user;
  logic [`CNR_DESC_W-1:0] desc_data;
  wire soft_ready = FAIR || soft_ready_in;
  wire desc_ready = FAIR || desc_ready_in;

  cnr_burst_ctrl #(
      .NUM_CARRIERS(N),
      .MAX_PREAMBLE(32),
      .REPLAY_DEPTH(D),
      .QUEUE_DEPTH (QD),
      .SEARCH_DELAY(SEARCH_DELAY),
      .DEPTH_CHECK (0)
  ) u_bc (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_cmd_tvalid(cmd_valid),
      .s_axis_cmd_tready(tready),
      .s_axis_cmd_tdata(cmd_data),
      .frame_index(frame_index),
      .counter_offset(offset),
      .realign_event(realign_in && !ONE),
      .cfg_enable(enable_in),
      .cfg_min_lead({14'd0, min_lead_in}),
      .flush_req(flush_in),
      .flush_all(flush_all_in),
      .flush_carrier({4'd0, flush_carrier_in}),
      .carrier_busy(),
      .stat_cmd(),
      .tag_valid(tag_valid),
      .tag_carrier(tag_carrier),
      .tag_qidx(tag_qidx),
      .tag_data(tag_data),
      .mark_set(mark_set),
      .mf_valid(1'b1),
      .mf_carrier({4'd0, slot}),
      .mf_sample_valid(mf_sample_valid),
      .mf_gap(gap_in),
      .mf_frame(frame),
      .mf_sample_num(frame[`CNR_SNUM_W-1:0]),
      .srch_valid(srch_valid),
      .srch_carrier(srch_carrier),
      .srch_active(srch_active),
      .srch_first(srch_first),
      .srch_last(srch_last),
      .srch_segments(),
      .srch_qidx(srch_qidx),
      .srch_index(srch_index),
      .res_valid(res_valid),
      .res_carrier({4'd0, acq_pick}),
      .res_qidx(res_qidx),
      .res_found(acq_found_in),
      .res_index(res_index),
      .res_frac('0),
      .res_freq('0),
      .res_gain('0),
      .res_peak('0),
      .res_runner('0),
      .res_thresh('0),
      .rpl_valid(rpl_valid),
      .rpl_carrier(rpl_carrier),
      .rpl_launch(rpl_launch),
      .rpl_abort(rpl_abort),
      .rpl_qidx(rpl_qidx),
      .rpl_mod(),
      .rpl_segments(),
      .rpl_payload(rpl_payload),
      .rpl_pilot_len(),
      .rpl_pilot_space(),
      .rpl_frac(),
      .rpl_freq(),
      .rpl_gain(),
      .ret_valid(ret_valid),
      .ret_carrier(ret_carrier),
      .ret_qidx(ret_qidx),
      .ret_tlast(ret_tlast),
      .ret_outcome(ret_outcome),
      .ret_reason(ret_reason),
      .ret_tlock(ret_tlock),
      .ret_clock(ret_clock),
      .ret_frozen(ret_frozen),
      .ret_slips(ret_slips),
      .ret_fine_freq(ret_fine_freq),
      .ret_arrival_lo(ret_arrival_lo),
      .ret_arrival_frac(ret_arrival_frac),
      .ret_count(ret_count),
      .ret_overflow(ret_overflow),
      .ret_erasures(ret_erasures),
      .ret_gap(ret_gap),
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

  cnr_output #(
      .NUM_CARRIERS(N),
      .QUEUE_DEPTH (QD)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .sym_valid(rpl_valid),
      .sym_carrier(rpl_carrier),
      .sym_strobe(sym_data),
      .sym_kind(sym_data ? `CNR_KIND_DATA : `CNR_KIND_PREAMBLE),
      .sym_i('0),
      .sym_q('0),
      .sym_last(sym_last),
      .sym_launch(rpl_launch),
      .sym_abort(rpl_abort),
      .sym_qidx(rpl_qidx),
      .sym_payload(rpl_payload),
      .sym_gap(lane_gap_in),
      .sym_end(sym_end),
      .sym_end_qidx(lane_qidx[rc]),
      .sym_outcome(sym_outcome),
      .sym_reason('0),
      .sym_tlock(1'b0),
      .sym_clock(1'b0),
      .sym_frozen(1'b0),
      .sym_slips('0),
      .sym_fine_freq('0),
      .sym_arrival_lo('0),
      .sym_arrival_frac('0),
      .tag_valid(tag_valid),
      .tag_carrier(tag_carrier),
      .tag_qidx(tag_qidx),
      .tag_data(tag_data),
      .mark_set(mark_set),
      .m_axis_soft_tvalid(soft_valid),
      .m_axis_soft_tready(soft_ready),
      .m_axis_soft_tdata(soft_data),
      .m_axis_soft_tuser(soft_user),
      .m_axis_soft_tlast(soft_last),
      .ret_valid(ret_valid),
      .ret_carrier(ret_carrier),
      .ret_qidx(ret_qidx),
      .ret_tlast(ret_tlast),
      .ret_outcome(ret_outcome),
      .ret_reason(ret_reason),
      .ret_tlock(ret_tlock),
      .ret_clock(ret_clock),
      .ret_frozen(ret_frozen),
      .ret_slips(ret_slips),
      .ret_fine_freq(ret_fine_freq),
      .ret_arrival_lo(ret_arrival_lo),
      .ret_arrival_frac(ret_arrival_frac),
      .ret_count(ret_count),
      .ret_overflow(ret_overflow),
      .ret_erasures(ret_erasures),
      .ret_gap(ret_gap),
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
      .rel_trunc(rel_trunc),
      .m_axis_desc_tvalid(desc_valid),
      .m_axis_desc_tready(desc_ready),
      .m_axis_desc_tdata(desc_data),
      .stat_found(),
      .stat_missed(),
      .stat_aborted(),
      .stat_overflow()
  );

  cnr_window_sva #(
      .NUM_CARRIERS(N),
      .QUEUE_DEPTH (QD)
  ) u_window_sva (
      .clk               (clk),
      .rst_n             (rst_n),
      .unit_rst_n        (rst_n),
      .s_axis_cmd_tvalid (cmd_valid),
      .s_axis_cmd_tready (tready),
      .s_axis_cmd_tdata  (cmd_data),
      .frame_index       (frame_index),
      .counter_offset    (offset),
      .m_axis_soft_tvalid(soft_valid),
      .m_axis_soft_tready(soft_ready),
      .m_axis_soft_tdata (soft_data),
      .m_axis_soft_tuser (soft_user),
      .m_axis_soft_tlast (soft_last),
      .m_axis_desc_tvalid(desc_valid),
      .m_axis_desc_tready(desc_ready),
      .m_axis_desc_tdata (desc_data),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_outcome       (rel_outcome),
      .rel_tag           (rel_tag),
      .rel_carrier       (rel_carrier),
      .rel_count         (rel_count),
      .rel_erasures      (rel_erasures),
      .intake_ptr_flat   (u_bc.intake_ptr_flat),
      .report_ptr        (u_bc.u_queue.report_ptr_reg),
      .range_queued      (u_bc.u_intake.rng_count),
      .range_entry       (u_bc.u_intake.u_range_fifo.mem),
      .range_head        (u_bc.u_intake.u_range_fifo.rd_ptr_reg),
      .desc_s1_valid     (u_output.u_desc.s1_valid_reg),
      .desc_s1           (u_output.u_desc.s1_desc_reg),
      .desc_s2_valid     (u_output.u_desc.s2_valid_reg),
      .desc_s2           (u_output.u_desc.s2_desc_reg),
      .desc_queued       (u_output.u_desc.fifo_count)
  );

  // reach checks: a found descriptor, and a launch of a carrier's second window
  logic [N-1:0] launch_seen;
  wire desc_found = desc_valid && desc_ready && desc_data[`CNR_DESC_OUTCOME] == `CNR_OUT_FOUND;
  wire [7:0] desc_carrier = desc_data[`CNR_DESC_CARRIER];
  wire [1:0] desc_c = desc_carrier[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) launch_seen <= '0;
    else if (rpl_valid && rpl_launch) launch_seen[rc] <= 1'b1;
  end

  // CNR_BC_OUT_REACH and CNR_BC_OUT_REACH_NEXT state them as assertions, so that bounded model checking finds
  // the shortest trace
  always_comb begin
    if (rst_n) begin
`ifdef CNR_BC_OUT_REACH
      r_found : assert (!desc_found);
`elsif CNR_BC_OUT_REACH_NEXT
      r_next_launch : assert (!(rpl_valid && rpl_launch && launch_seen[rc]));
`else
      c_found : cover (desc_found);
      c_next_launch : cover (rpl_valid && rpl_launch && launch_seen[rc]);
`endif
    end
  end

endmodule
