`include "cnr_defs.vh"

// free inputs stand in for the datapath. without a define the time base is free as well, so a proof
// covers every sequence of frame indices, sample numbers and counter offsets. CNR_BC_TIME counts
// frames with a valid sample in every slot, and CNR_BC_LIVE also makes every abstract unit answer
// within a few cycles, so the age bound can be checked

module bc_formal (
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
    input logic [`CNR_FRAME_W-1:0] cmd_start_in,

    // registers
    input logic [3:0] enable_in,
    input logic [1:0] min_lead_in,
    input logic flush_in,
    input logic flush_all_in,
    input logic [1:0] flush_carrier_in,
    input logic realign_in,

    // time base, used without CNR_BC_LIVE
    input logic [`CNR_FRAME_W-1:0] frame_in,
    input logic [`CNR_FRAME_W-1:0] index_in,
    input logic [`CNR_FRAME_W-1:0] offset_in,
    input logic [`CNR_SNUM_W-1:0] snum_in,
    input logic sample_valid_in,
    input logic gap_in,

    // acquisition
    input logic acq_take_in,
    input logic [1:0] acq_pick_in,
    input logic acq_found_in,
    input logic [`CNR_CAND_W-1:0] acq_index_in,

    // demodulation and output
    input logic [1:0] out_event_in,
    input logic tlast_take_in,
    input logic [1:0] tlast_pick_in,
    input logic rel_ready_in
);

  localparam int N = 4;
  localparam int QD = 2;
  localparam int D = 16;
  localparam int OWED = 4;

`ifdef CNR_BC_LIVE
  `define CNR_BC_TIME
  `define CNR_BC_FAIR
`endif

`ifdef CNR_BC_TIME
  localparam bit TIME = 1'b1;
  localparam int SEARCH_DELAY = 1;
`else
  localparam bit TIME = 1'b0;
  localparam int SEARCH_DELAY = 63;
`endif

`ifdef CNR_BC_FAIR
  localparam bit LIVE = 1'b1;
`else
  localparam bit LIVE = 1'b0;
`endif

  // reset
  logic [1:0] boot = 2'd0;
  always_ff @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;
  wire rst_n = (boot == 2'd3) && (LIVE || !reset_in);

  // one slot per clock, carrier s in slot s
  logic [1:0] slot = 2'd0;
  logic [`CNR_FRAME_W-1:0] frame = '0;
  always_ff @(posedge clk) begin
    slot <= slot + 2'd1;
    if (slot == 2'd3) frame <= frame + 1'b1;
  end

  wire [`CNR_FRAME_W-1:0] mf_frame = TIME ? frame : frame_in;
  wire [`CNR_FRAME_W-1:0] frame_index = TIME ? frame + 2 : index_in;
  wire [`CNR_FRAME_W-1:0] counter_offset = TIME ? '0 : offset_in;
  wire [`CNR_SNUM_W-1:0] mf_sample_num = TIME ? frame[`CNR_SNUM_W-1:0] : snum_in;
  wire mf_sample_valid = TIME || sample_valid_in;
  wire mf_gap = gap_in;

  // commands, tagged with a sequence number per carrier
  wire tready;
  logic cmd_valid;
  logic [`CNR_CMD_W-1:0] cmd_data;
  wire [`CNR_FRAME_W-1:0] new_start = TIME ? frame_index + `CNR_FRAME_W'(cmd_lead_in) : cmd_start_in;

  bc_cmd_source #(
      .NUM_CARRIERS(N),
      .SEQ_W       (2)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_in  (cmd_valid_in),
      .carrier_in(cmd_carrier_in),
      .range_in  (cmd_range_in),
      .bad_in    (cmd_bad_in),
      .wide_in   (cmd_wide_in),
      .length_in (cmd_length_in),
      .start_in  (new_start),
      .tvalid    (cmd_valid),
      .tready    (tready),
      .tdata     (cmd_data)
  );

  // acquisition answers each window's last candidate, forced after three cycles
  logic srch_valid, srch_active, srch_first, srch_last;
  logic [`CNR_CAR_W-1:0] srch_carrier;
  logic [`CNR_SEG_W-1:0] srch_segments;
  logic [`CNR_QIDX_W-1:0] srch_qidx;
  logic [`CNR_CAND_W-1:0] srch_index;
  logic res_valid;
  logic [1:0] acq_pick;
  logic [`CNR_QIDX_W-1:0] res_qidx;
  logic [`CNR_CAND_W-1:0] res_index;
  logic acq_clash;

  bc_acq_model #(
      .NUM_CARRIERS(N)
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
      .clash       (acq_clash)
  );

  // bursts in band per carrier, oldest first: the oldest is at the output, a later launch ends it
  logic rpl_valid, rpl_launch, rpl_abort;
  logic [`CNR_CAR_W-1:0] rpl_carrier;
  logic [`CNR_QIDX_W-1:0] rpl_qidx;
  logic [`CNR_PAY_W-1:0] rpl_payload;
  logic band_valid[N][2];
  logic [`CNR_QIDX_W-1:0] band_qidx[N][2];
  logic [`CNR_PAY_W-1:0] band_length[N][2];
  logic band_abort[N][2];
  logic [`CNR_PAY_W-1:0] delivered[N];
  logic band_overflow;

  // tlast beats waiting for the soft sink, per carrier in symbol order
  logic [`CNR_QIDX_W-1:0] owed_qidx[N][OWED];
  logic [1:0] owed_rd[N];
  logic [2:0] owed_count[N];

  wire [1:0] rc = rpl_carrier[1:0];
  wire head_valid = rpl_valid && band_valid[rc][0];
  wire head_abort = band_abort[rc][0];
  wire [`CNR_PAY_W-1:0] head_length = band_length[rc][0];
  wire [`CNR_PAY_W-1:0] head_done = delivered[rc];
  wire head_full = (head_done == head_length);
  wire head_truncated = band_valid[rc][1];
  wire owed_room = (owed_count[rc] != 3'(OWED));

  // live: the burst runs without pause and may still fail before its payload
  wire want_deliver = LIVE ? !head_abort && !head_full && !(out_event_in == 2'd2 && head_done == 0) :
      (out_event_in == 2'd1);
  wire want_end = LIVE ? !want_deliver : (out_event_in == 2'd2);
  wire deliver = head_valid && want_deliver && !head_abort && !head_full;
  wire end_aborted = head_abort;
  wire end_found = !head_abort && (head_full || head_truncated);
  wire end_missed = !head_abort && !head_full && !head_truncated && (head_done == 0);
  // every launched burst closes its window with one tlast beat: data, abort or marker
  wire end_owes = 1'b1;
  wire end_burst = head_valid && want_end && (end_aborted || end_found || end_missed) &&
      (owed_room || !end_owes);

  // windows owed a marker by burst control, answered by a tlast report like any other window
  logic [N*QD-1:0] mark_set;
  logic [QD-1:0] mark_owed[N];
  logic [QD-1:0] mark_vector;
  logic [`CNR_QIDX_W-1:0] mark_qidx;

  // retire reports: status first, tlast reports in free cycles, markers after the carrier's bursts
  logic [1:0] tlast_rotate;
  wire [1:0] tlast_pick = LIVE ? tlast_rotate : tlast_pick_in;
  wire tlast_ready = !end_burst && (LIVE || tlast_take_in);
  wire tlast_report = tlast_ready && (owed_count[tlast_pick] != 0);
  wire mark_report = tlast_ready && (owed_count[tlast_pick] == 0) && (mark_vector != '0);

  always_comb begin
    mark_vector = mark_owed[tlast_pick];
    mark_qidx = '0;
    for (int q = QD - 1; q >= 0; q--) begin
      if (mark_vector[q]) mark_qidx = `CNR_QIDX_W'(q);
    end
  end

  logic ret_valid;
  logic [`CNR_CAR_W-1:0] ret_carrier;
  logic [`CNR_QIDX_W-1:0] ret_qidx;
  logic ret_tlast;
  logic [`CNR_OUT_W-1:0] ret_outcome;
  logic [`CNR_COUNT_W-1:0] ret_count;

  always_comb begin
    ret_valid = end_burst || tlast_report || mark_report;
    ret_tlast = !end_burst;
    ret_carrier = end_burst ? `CNR_CAR_W'(rc) : `CNR_CAR_W'(tlast_pick);
    ret_qidx = end_burst ? band_qidx[rc][0] :
        (tlast_report ? owed_qidx[tlast_pick][owed_rd[tlast_pick]] : mark_qidx);
    ret_outcome = end_aborted ? `CNR_OUT_ABORTED : (end_found ? `CNR_OUT_FOUND : `CNR_OUT_MISSED);
    ret_count = end_found ? head_length : head_done;
    if (!end_burst) begin
      ret_outcome = `CNR_OUT_FOUND;
      ret_count   = '0;
    end
  end

  always_ff @(posedge clk) begin
    tlast_rotate <= slot + 2'd3;
    if (!rst_n) begin
      band_overflow <= 1'b0;
      for (int i = 0; i < N; i++) begin
        band_valid[i][0] <= 1'b0;
        band_valid[i][1] <= 1'b0;
        delivered[i] <= '0;
        owed_rd[i] <= '0;
        owed_count[i] <= '0;
        mark_owed[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        mark_owed[i] <= mark_owed[i] | mark_set[i*QD+:QD];
        if (mark_report && tlast_pick == 2'(i)) begin
          mark_owed[i] <= (mark_owed[i] | mark_set[i*QD+:QD]) & ~(QD'(1) << mark_qidx);
        end
      end
      if (deliver) delivered[rc] <= delivered[rc] + 1'b1;
      if (end_burst) begin
        band_valid[rc][0] <= band_valid[rc][1];
        band_qidx[rc][0] <= band_qidx[rc][1];
        band_length[rc][0] <= band_length[rc][1];
        band_abort[rc][0] <= band_abort[rc][1];
        band_valid[rc][1] <= 1'b0;
        delivered[rc] <= '0;
      end
      if (rpl_valid && rpl_abort) begin
        if (band_valid[rc][1] && !end_burst && band_qidx[rc][1] == rpl_qidx) begin
          band_abort[rc][1] <= 1'b1;
        end else if (band_valid[rc][1] && end_burst && band_qidx[rc][1] == rpl_qidx) begin
          band_abort[rc][0] <= 1'b1;
        end else if (!band_valid[rc][1] && band_valid[rc][0] && !end_burst &&
                     band_qidx[rc][0] == rpl_qidx) begin
          band_abort[rc][0] <= 1'b1;
        end
      end
      if (rpl_valid && rpl_launch) begin
        if (band_valid[rc][1] && !end_burst) begin
          band_overflow <= 1'b1;
        end else if (band_valid[rc][0] && !end_burst) begin
          band_valid[rc][1]  <= 1'b1;
          band_qidx[rc][1]   <= rpl_qidx;
          band_length[rc][1] <= rpl_payload;
          band_abort[rc][1]  <= 1'b0;
        end else if (band_valid[rc][1]) begin
          band_valid[rc][1]  <= 1'b1;
          band_qidx[rc][1]   <= rpl_qidx;
          band_length[rc][1] <= rpl_payload;
          band_abort[rc][1]  <= 1'b0;
        end else begin
          band_valid[rc][0] <= 1'b1;
          band_qidx[rc][0] <= rpl_qidx;
          band_length[rc][0] <= rpl_payload;
          band_abort[rc][0] <= 1'b0;
          delivered[rc] <= '0;
        end
      end
      if (end_burst && end_owes) begin
        owed_qidx[rc][2'(owed_rd[rc]+owed_count[rc])] <= band_qidx[rc][0];
      end
      if (tlast_report) owed_rd[tlast_pick] <= owed_rd[tlast_pick] + 1'b1;
      for (int i = 0; i < N; i++) begin
        owed_count[i] <= owed_count[i] + 3'(end_burst && end_owes && rc == 2'(i)) -
            3'(tlast_report && tlast_pick == 2'(i));
      end
    end
  end

  // descriptor sink is ready at least every third cycle when live. Burst control issues a descriptor only
  // while the sink is ready, so the bound must not wait for rel_valid
  logic [1:0] stall;
  logic rel_valid;
  wire rel_ready = rel_ready_in || (LIVE && stall == 2'd2);
  always_ff @(posedge clk) stall <= rel_ready ? 2'd0 : stall + 2'd1;

  // the abstract units keep to their own contracts
  always_comb begin
    if (rst_n) begin
      f_band_room : assert (!band_overflow);
      f_acq_single : assert (!acq_clash);
    end
  end

  cnr_burst_ctrl #(
      .NUM_CARRIERS(N),
      .MAX_PREAMBLE(32),
      .REPLAY_DEPTH(D),
      .QUEUE_DEPTH (QD),
      .SEARCH_DELAY(SEARCH_DELAY),
      .DEPTH_CHECK (0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_cmd_tvalid(cmd_valid),
      .s_axis_cmd_tready(tready),
      .s_axis_cmd_tdata(cmd_data),
      .frame_index(frame_index),
      .counter_offset(counter_offset),
      .realign_event(realign_in),
      .cfg_enable(enable_in),
      .cfg_min_lead({14'd0, min_lead_in}),
      .flush_req(flush_in),
      .flush_all(flush_all_in),
      .flush_carrier({4'd0, flush_carrier_in}),
      .carrier_busy(),
      .stat_cmd(),
      .tag_valid(),
      .tag_carrier(),
      .tag_qidx(),
      .tag_data(),
      .mark_set(mark_set),
      .mf_valid(1'b1),
      .mf_carrier({4'd0, slot}),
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
      .ret_reason('0),
      .ret_tlock(1'b0),
      .ret_clock(1'b0),
      .ret_frozen(1'b0),
      .ret_slips('0),
      .ret_fine_freq('0),
      .ret_arrival_lo('0),
      .ret_arrival_frac('0),
      .ret_count(ret_count),
      .ret_overflow(1'b0),
      .ret_erasures('0),
      .ret_gap(1'b0),
      .ret_trunc(1'b0),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_outcome(),
      .rel_reason(),
      .rel_tag(),
      .rel_carrier(),
      .rel_start(),
      .rel_start_lo(),
      .rel_freq(),
      .rel_gain(),
      .rel_peak(),
      .rel_runner(),
      .rel_thresh(),
      .rel_tlock(),
      .rel_clock(),
      .rel_frozen(),
      .rel_slips(),
      .rel_fine_freq(),
      .rel_arrival_lo(),
      .rel_arrival_frac(),
      .rel_count(),
      .rel_overflow(),
      .rel_erasures(),
      .rel_gap(),
      .rel_trunc()
  );

endmodule
