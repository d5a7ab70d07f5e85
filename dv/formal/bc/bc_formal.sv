`include "cnr_defs.vh"

module bc_formal (
    input wire clk,
    input wire cmd_valid_in,
    input wire [`CNR_CMD_W-1:0] cmd_data_in,
    input wire [3:0] enable_in,
    input wire flush_in,
    input wire flush_all_in,
    input wire [1:0] flush_carrier_in,
    input wire realign_in,
    input wire gap_in,
    input wire res_fire_in,
    input wire res_found_in,
    input wire [`CNR_CAND_W-1:0] res_index_in,
    input wire [3:0] end_in,
    input wire end_found_in,
    input wire [`CNR_COUNT_W-1:0] step_in,
    input wire tlast_fire_in,
    input wire rel_ready_in
);

  localparam integer N = 4;
  localparam integer QD = 2;
  localparam integer D = 16;

  // reset for the first two cycles
  reg [1:0] boot = 2'd0;
  always @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;
  wire rst_n = (boot == 2'd3);

  // time base: every slot carries a valid sample
  reg [1:0] slot = 2'd0;
  reg [`CNR_FRAME_W-1:0] frame = '0;
  always @(posedge clk) begin
    slot <= slot + 2'd1;
    if (slot == 2'd3) frame <= frame + 1'b1;
  end
  wire [`CNR_FRAME_W-1:0] frame_index = frame + 2;
  (* anyconst *) reg [`CNR_FRAME_W-1:0] counter_offset;
  (* anyconst *) reg [1:0] min_lead;

  // commands: stable while held, distinct tags, short leads and narrow windows
  reg [`CNR_TAG_W-1:0] tag_count = '0;
  wire tready;
  reg held_valid = 1'b0;
  reg [`CNR_CMD_W-1:0] held_data;
  always @(posedge clk) begin
    held_valid <= cmd_valid_in && !tready;
    held_data <= cmd_data_in;
    if (cmd_valid_in && tready) tag_count <= tag_count + 1'b1;
  end
  wire [`CNR_FRAME_W-1:0] lead = cmd_data_in[`CNR_CMD_START] - counter_offset - frame_index;
  always @(*) begin
    if (held_valid) assume (cmd_valid_in && cmd_data_in == held_data);
    if (cmd_valid_in) begin
      assume (cmd_data_in[`CNR_CMD_TAG] == tag_count);
      assume ((lead + 48'd2) <= 48'd5);
      assume (cmd_data_in[`CNR_CMD_WINDOW] <= 8'd2 || cmd_data_in[`CNR_CMD_WINDOW] > 8'd64);
      assume (cmd_data_in[`CNR_CMD_CARRIER] < 8'd4 || cmd_data_in[`CNR_CMD_CARRIER] == 8'd9);
    end
    if (!rst_n) assume (!cmd_valid_in && !flush_in && !realign_in);
  end

  // acquisition answers every last candidate within four cycles
  wire srch_valid, srch_active, srch_first, srch_last;
  wire [`CNR_CAR_W-1:0] srch_carrier;
  wire [`CNR_SEG_W-1:0] srch_segments;
  wire [`CNR_QIDX_W-1:0] srch_qidx;
  wire [`CNR_CAND_W-1:0] srch_index;
  reg [3:0] acq_pending = 4'd0;
  reg [`CNR_QIDX_W-1:0] acq_qidx[0:3];
  reg [`CNR_CAND_W-1:0] acq_last[0:3];
  reg [2:0] acq_age[0:3];
  reg [1:0] acq_pick;
  reg acq_any;
  integer i;
  always @(*) begin
    acq_any = 1'b0;
    acq_pick = 2'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      if (acq_pending[i] && (res_fire_in || acq_age[i] == 3'd3)) begin
        acq_any = 1'b1;
        acq_pick = i[1:0];
      end
    end
  end
  always @(*) if (acq_any) assume (res_index_in <= acq_last[acq_pick]);
  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) if (acq_pending[i]) acq_age[i] <= acq_age[i] + 3'd1;
    if (acq_any) acq_pending[acq_pick] <= 1'b0;
    if (srch_last) begin
      acq_pending[srch_carrier[1:0]] <= 1'b1;
      acq_qidx[srch_carrier[1:0]] <= srch_qidx;
      acq_last[srch_carrier[1:0]] <= srch_index;
      acq_age[srch_carrier[1:0]] <= 3'd0;
    end
    if (!rst_n) acq_pending <= 4'd0;
  end

  // datapath and output: one burst per carrier, counted in soft symbols
  wire rpl_valid, rpl_launch, rpl_abort;
  wire [`CNR_CAR_W-1:0] rpl_carrier;
  wire [`CNR_QIDX_W-1:0] rpl_qidx;
  wire [`CNR_PAY_W-1:0] rpl_payload;
  reg [3:0] active = 4'd0;
  reg [`CNR_QIDX_W-1:0] act_qidx[0:3];
  reg [`CNR_PAY_W-1:0] act_length[0:3];
  reg [`CNR_PAY_W-1:0] act_count[0:3];
  reg [3:0] tail = 4'd0;
  reg [`CNR_QIDX_W-1:0] tail_qidx[0:3];
  reg [2:0] tail_age[0:3];
  wire [1:0] rc = rpl_carrier[1:0];

  // reports leave one per cycle, status before tlast on each carrier
  reg ret_valid;
  reg [`CNR_CAR_W-1:0] ret_carrier;
  reg [`CNR_QIDX_W-1:0] ret_qidx;
  reg ret_tlast;
  reg [`CNR_OUT_W-1:0] ret_outcome;
  reg [`CNR_COUNT_W-1:0] ret_count;
  reg [1:0] pick;
  reg pick_tlast;
  reg pick_any;
  always @(*) begin
    pick_any = 1'b0;
    pick = 2'd0;
    pick_tlast = 1'b0;
    for (i = 3; i >= 0; i = i - 1) begin
      if (tail[i] && (tlast_fire_in || tail_age[i] == 3'd3)) begin
        pick_any = 1'b1;
        pick = i[1:0];
        pick_tlast = 1'b1;
      end
    end
    if (!pick_any) begin
      for (i = 3; i >= 0; i = i - 1) begin
        if (active[i] && !tail[i] && (end_in[i] || (rpl_abort && rc == i[1:0]) ||
                                      (rpl_launch && rc == i[1:0]))) begin
          pick_any = 1'b1;
          pick = i[1:0];
        end
      end
    end
  end
  wire ending_found = pick_any && !pick_tlast && !(rpl_abort && rc == pick) &&
      (end_found_in || (rpl_launch && rc == pick));
  always @(*) begin
    ret_valid = pick_any;
    ret_carrier = {4'd0, pick};
    ret_tlast = pick_tlast;
    ret_qidx = pick_tlast ? tail_qidx[pick] : act_qidx[pick];
    ret_outcome = pick_tlast ? `CNR_OUT_FOUND :
        (ending_found ? `CNR_OUT_FOUND : ((rpl_abort && rc == pick) ? `CNR_OUT_ABORTED :
                                          `CNR_OUT_MISSED));
    ret_count = ending_found ? act_length[pick] : act_count[pick];
  end
  // a launch waits while the previous burst of its carrier still owes a report
  always @(*) if (rpl_launch && (tail[rc] || (active[rc] && !(pick_any && !pick_tlast && pick == rc))))
    assume (0);
  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      if (tail[i]) tail_age[i] <= tail_age[i] + 3'd1;
      if (active[i] && act_count[i] + step_in <= act_length[i])
        act_count[i] <= act_count[i] + step_in;
    end
    if (pick_any && pick_tlast) tail[pick] <= 1'b0;
    if (pick_any && !pick_tlast) begin
      active[pick] <= 1'b0;
      if (ret_outcome == `CNR_OUT_FOUND) begin
        tail[pick] <= 1'b1;
        tail_qidx[pick] <= act_qidx[pick];
        tail_age[pick] <= 3'd0;
      end
    end
    if (rpl_launch) begin
      active[rc] <= 1'b1;
      act_qidx[rc] <= rpl_qidx;
      act_length[rc] <= rpl_payload;
      act_count[rc] <= '0;
    end
    if (!rst_n) begin
      active <= 4'd0;
      tail <= 4'd0;
    end
  end

  // descriptor sink stalls at most two cycles
  reg [1:0] stall = 2'd0;
  wire rel_valid;
  wire rel_ready = rel_ready_in || stall == 2'd2;
  always @(posedge clk) stall <= (rel_valid && !rel_ready) ? stall + 2'd1 : 2'd0;

  cnr_burst_ctrl #(
      .NUM_CARRIERS(N),
      .MAX_PREAMBLE(32),
      .REPLAY_DEPTH(D),
      .QUEUE_DEPTH (QD),
      .SEARCH_DELAY(1),
      .DEPTH_CHECK (0)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_cmd_tvalid(cmd_valid_in),
      .s_axis_cmd_tready(tready),
      .s_axis_cmd_tdata(cmd_data_in),
      .frame_index(frame_index),
      .counter_offset(counter_offset),
      .realign_event(realign_in),
      .cfg_enable(enable_in),
      .cfg_min_lead({14'd0, min_lead}),
      .flush_req(flush_in),
      .flush_all(flush_all_in),
      .flush_carrier({4'd0, flush_carrier_in}),
      .carrier_busy(),
      .stat_cmd(),
      .mf_valid(rst_n),
      .mf_carrier({4'd0, slot}),
      .mf_sample_valid(1'b1),
      .mf_gap(gap_in),
      .mf_frame(frame),
      .mf_sample_num(frame[15:0]),
      .srch_valid(srch_valid),
      .srch_carrier(srch_carrier),
      .srch_active(srch_active),
      .srch_first(srch_first),
      .srch_last(srch_last),
      .srch_segments(srch_segments),
      .srch_qidx(srch_qidx),
      .srch_index(srch_index),
      .res_valid(acq_any),
      .res_carrier({4'd0, acq_pick}),
      .res_qidx(acq_qidx[acq_pick]),
      .res_found(res_found_in),
      .res_index(res_index_in),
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
