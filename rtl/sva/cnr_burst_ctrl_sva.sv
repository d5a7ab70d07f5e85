`include "cnr_defs.vh"

// a bench that bounds the command lead and the datapath delays sets the age bound, zero leaves it
// unchecked
`ifndef CNR_BC_AGE_BOUND
`define CNR_BC_AGE_BOUND 0
`endif

module cnr_burst_ctrl_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer QUEUE_DEPTH = 16,
    parameter integer AGE_BOUND = `CNR_BC_AGE_BOUND
) (
    input logic clk,
    input logic rst_n,

    input logic                  s_axis_cmd_tvalid,
    input logic                  s_axis_cmd_tready,
    input logic [`CNR_CMD_W-1:0] s_axis_cmd_tdata,

    input logic                  mf_valid,
    input logic [`CNR_CAR_W-1:0] mf_carrier,

    input logic                   srch_active,
    input logic                   srch_first,
    input logic                   srch_last,
    input logic                   rpl_launch,
    input logic                   rpl_abort,
    // verilator lint_off UNUSEDSIGNAL
    // carrier and queue index keep the top-level widths, a build uses the low bits it needs
    input logic [ `CNR_CAR_W-1:0] rpl_carrier,
    input logic [`CNR_QIDX_W-1:0] rpl_qidx,
    input logic [ `CNR_PAY_W-1:0] rpl_payload,

    input logic                    ret_valid,
    input logic [  `CNR_CAR_W-1:0] ret_carrier,
    input logic [ `CNR_QIDX_W-1:0] ret_qidx,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    ret_tlast,

    input logic                    rel_valid,
    input logic                    rel_ready,
    input logic [  `CNR_OUT_W-1:0] rel_outcome,
    input logic [  `CNR_RSN_W-1:0] rel_reason,
    input logic [  `CNR_TAG_W-1:0] rel_tag,
    input logic [             7:0] rel_carrier,
    input logic [`CNR_FRAME_W-1:0] rel_start,
    input logic [`CNR_COUNT_W-1:0] rel_count,
    input logic [NUM_CARRIERS-1:0] carrier_busy,
    input logic [NUM_CARRIERS*QUEUE_DEPTH-1:0] mark_set,

    // queue pointers, range queue and release register
    input logic [NUM_CARRIERS*($clog2(QUEUE_DEPTH)+1)-1:0] intake_ptr_flat,
    input logic [                   $clog2(QUEUE_DEPTH):0] report_ptr     [NUM_CARRIERS],
    input logic [                                     1:0] range_queued,
    input logic [           8+`CNR_FRAME_W+`CNR_TAG_W-1:0] range_entry    [           2],
    input logic                                            range_head,
    input logic                                            rel_range
);

  localparam integer CIDX_W = $clog2(NUM_CARRIERS);
  localparam integer QBITS = $clog2(QUEUE_DEPTH);
  localparam integer SLOTS = 2 * QUEUE_DEPTH;
  localparam integer SBITS = QBITS + 1;
  localparam integer CNT_W = QBITS + 2;
  localparam integer RANGE_DEPTH = 4;
  localparam integer AGE_W = (AGE_BOUND > 0) ? $clog2(AGE_BOUND + 1) : 1;
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(AGE_BOUND);

  // shadow of every accepted command, per carrier in command order, with room for the descriptor
  // that waits for rel_ready after its entry was freed
  logic [`CNR_TAG_W-1:0] shadow_tag[NUM_CARRIERS][SLOTS];
  logic [`CNR_PAY_W-1:0] shadow_payload[NUM_CARRIERS][SLOTS];
  logic [AGE_W-1:0] shadow_age[NUM_CARRIERS][SLOTS];
  logic [SBITS-1:0] shadow_wr[NUM_CARRIERS];
  logic [SBITS-1:0] shadow_rd[NUM_CARRIERS];
  logic [CNT_W-1:0] shadow_count[NUM_CARRIERS];

  // burst progress per queue entry
  logic [`CNR_PAY_W-1:0] entry_payload[NUM_CARRIERS][QUEUE_DEPTH];
  logic entry_launched[NUM_CARRIERS][QUEUE_DEPTH];
  logic entry_was_launched[NUM_CARRIERS][QUEUE_DEPTH];
  logic entry_status[NUM_CARRIERS][QUEUE_DEPTH];
  logic [1:0] entry_owed[NUM_CARRIERS][QUEUE_DEPTH];
  logic entry_marked[NUM_CARRIERS][QUEUE_DEPTH];
  logic entry_closed[NUM_CARRIERS][QUEUE_DEPTH];

  logic [`CNR_TAG_W-1:0] range_tag[RANGE_DEPTH];
  logic [AGE_W-1:0] range_age[RANGE_DEPTH];
  logic [1:0] range_wr;
  logic [1:0] range_rd;
  logic [2:0] range_count;
  logic rel_held;

  wire [7:0] cmd_carrier = s_axis_cmd_tdata[`CNR_CMD_CARRIER];
  wire cmd_fire = s_axis_cmd_tvalid && s_axis_cmd_tready;
  wire cmd_in_range = cmd_carrier < 8'(NUM_CARRIERS);
  wire rel_fire = rel_valid && rel_ready;
  wire rel_first = rel_valid && !rel_held;
  wire rel_in_range = rel_carrier < 8'(NUM_CARRIERS);
  wire [CIDX_W-1:0] cmd_c = cmd_carrier[CIDX_W-1:0];
  wire [CIDX_W-1:0] rel_c = rel_carrier[CIDX_W-1:0];
  wire [CIDX_W-1:0] rpl_c = rpl_carrier[CIDX_W-1:0];
  wire [CIDX_W-1:0] ret_c = ret_carrier[CIDX_W-1:0];
  wire [QBITS-1:0] cmd_q = shadow_wr[cmd_c][QBITS-1:0];
  wire [QBITS-1:0] rel_q = shadow_rd[rel_c][QBITS-1:0];
  wire [QBITS-1:0] rpl_q = rpl_qidx[QBITS-1:0];
  wire [QBITS-1:0] ret_q = ret_qidx[QBITS-1:0];
  wire ret_status = ret_valid && !ret_tlast;
  wire ret_final = ret_valid && ret_tlast;

  // every window closes with one tlast on the soft stream: a launched burst after its status, any
  // other window after its marker request
  logic mark_bad;

  always_comb begin
    mark_bad = 1'b0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (mark_set[c*QUEUE_DEPTH+q] && (entry_was_launched[c][q] || entry_marked[c][q])) begin
          mark_bad = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_held <= 1'b0;
      range_wr <= '0;
      range_rd <= '0;
      range_count <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        shadow_wr[c] <= '0;
        shadow_rd[c] <= '0;
        shadow_count[c] <= '0;
        for (int q = 0; q < QUEUE_DEPTH; q++) begin
          entry_launched[c][q] <= 1'b0;
          entry_was_launched[c][q] <= 1'b0;
          entry_status[c][q] <= 1'b0;
          entry_owed[c][q] <= '0;
          entry_marked[c][q] <= 1'b0;
          entry_closed[c][q] <= 1'b0;
        end
      end
    end else begin
      rel_held <= rel_valid && !rel_ready;

      if (cmd_fire && cmd_in_range) begin
        shadow_tag[cmd_c][shadow_wr[cmd_c]] <= s_axis_cmd_tdata[`CNR_CMD_TAG];
        shadow_payload[cmd_c][shadow_wr[cmd_c]] <= s_axis_cmd_tdata[`CNR_CMD_PAYLOAD];
        entry_payload[cmd_c][cmd_q] <= s_axis_cmd_tdata[`CNR_CMD_PAYLOAD];
        entry_was_launched[cmd_c][cmd_q] <= 1'b0;
        entry_status[cmd_c][cmd_q] <= 1'b0;
        entry_marked[cmd_c][cmd_q] <= 1'b0;
        entry_closed[cmd_c][cmd_q] <= 1'b0;
        shadow_wr[cmd_c] <= shadow_wr[cmd_c] + 1'b1;
      end
      if (cmd_fire && !cmd_in_range) begin
        range_tag[range_wr] <= s_axis_cmd_tdata[`CNR_CMD_TAG];
        range_wr <= range_wr + 1'b1;
      end
      if (rel_fire && rel_in_range) begin
        shadow_rd[rel_c] <= shadow_rd[rel_c] + 1'b1;
      end
      if (rel_fire && !rel_in_range) begin
        range_rd <= range_rd + 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        shadow_count[c] <= shadow_count[c] + CNT_W'(cmd_fire && cmd_in_range && cmd_c == CIDX_W'(c)) -
            CNT_W'(rel_fire && rel_in_range && rel_c == CIDX_W'(c));
      end
      range_count <= range_count + 3'(cmd_fire && !cmd_in_range) - 3'(rel_fire && !rel_in_range);

      if (rpl_launch) begin
        entry_launched[rpl_c][rpl_q] <= 1'b1;
        entry_was_launched[rpl_c][rpl_q] <= 1'b1;
      end
      if (ret_status) begin
        entry_launched[ret_c][ret_q] <= 1'b0;
        entry_status[ret_c][ret_q]   <= 1'b1;
      end
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        for (int q = 0; q < QUEUE_DEPTH; q++) begin
          if ((ret_valid && ret_c == CIDX_W'(c) && ret_q == QBITS'(q)) || mark_set[c*QUEUE_DEPTH+q]) begin
            entry_owed[c][q] <= entry_owed[c][q] + 2'(ret_status && ret_c == CIDX_W'(c) && ret_q == QBITS'(q)) +
                2'(mark_set[c*QUEUE_DEPTH+q]) - 2'(ret_final && ret_c == CIDX_W'(c) && ret_q == QBITS'(q));
          end
          if (mark_set[c*QUEUE_DEPTH+q]) begin
            entry_marked[c][q] <= 1'b1;
          end
          if (ret_final && ret_c == CIDX_W'(c) && ret_q == QBITS'(q)) begin
            entry_closed[c][q] <= 1'b1;
          end
        end
      end
    end
  end

  // ages count from the handshake and saturate at the bound
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (cmd_fire && cmd_in_range && cmd_c == CIDX_W'(c) && shadow_wr[c] == SBITS'(s)) begin
          shadow_age[c][s] <= '0;
        end else if (shadow_age[c][s] != AGE_LIMIT) begin
          shadow_age[c][s] <= shadow_age[c][s] + 1'b1;
        end
      end
    end
    for (int s = 0; s < RANGE_DEPTH; s++) begin
      if (cmd_fire && !cmd_in_range && range_wr == 2'(s)) begin
        range_age[s] <= '0;
      end else if (range_age[s] != AGE_LIMIT) begin
        range_age[s] <= range_age[s] + 1'b1;
      end
    end
  end

  logic [NUM_CARRIERS-1:0] too_old;
  logic [NUM_CARRIERS-1:0] busy_ok;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      too_old[c] = (AGE_BOUND > 0) && (shadow_count[c] != 0) &&
          (shadow_age[c][shadow_rd[c]] == AGE_LIMIT);
      // the descriptor held for rel_ready has already left its queue entry
      busy_ok[c] = carrier_busy[c] ? (shadow_count[c] != 0) : (shadow_count[c] < 2);
    end
  end

  // the shadows agree with their own counts, and an entry owes a tlast report only after its status
  logic shadow_consistent;
  logic entries_consistent;

  always_comb begin
    shadow_consistent = (range_count <= 3'(RANGE_DEPTH)) && (range_count[1:0] == range_wr - range_rd) &&
        (range_count == 3'(range_queued) + 3'(rel_valid && !rel_in_range));
    entries_consistent = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [QBITS:0] used;
      if (shadow_count[c] > CNT_W'(QUEUE_DEPTH + 1) ||
          shadow_count[c][SBITS-1:0] != shadow_wr[c] - shadow_rd[c]) begin
        shadow_consistent = 1'b0;
      end
      // a shadow holds the carrier's queue entries and the descriptor waiting for rel_ready
      used = intake_ptr_flat[c*(QBITS+1)+:QBITS+1] - report_ptr[c];
      if (CNT_W'(used) + CNT_W'(rel_valid && rel_in_range && rel_c == CIDX_W'(c)) !=
          shadow_count[c]) begin
        shadow_consistent = 1'b0;
      end
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (entry_owed[c][q] > 2'd1 ||
            (entry_owed[c][q] != 2'd0 && !entry_status[c][q] && !entry_marked[c][q]) ||
            (entry_marked[c][q] && entry_was_launched[c][q]) ||
            (entry_launched[c][q] && (entry_status[c][q] || !entry_was_launched[c][q]))) begin
          entries_consistent = 1'b0;
        end
      end
    end
  end

  // the range queue and the release register hold out-of-range commands in command order
  logic range_placed;

  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    range_placed = (range_queued <= 2'd2) && (!rel_valid || rel_in_range != rel_range) &&
        !(rel_valid && rel_range && rel_tag != range_tag[range_rd]);
    for (int i = 0; i < 2; i++) begin
      logic [8+`CNR_FRAME_W+`CNR_TAG_W-1:0] entry;
      logic [1:0] slot;
      entry = range_entry[range_head^1'(i)];
      slot  = range_rd + 2'(rel_valid && rel_range) + 2'(i);
      if (2'(i) < range_queued && (entry[8+`CNR_FRAME_W+`CNR_TAG_W-1-:8] < 8'(NUM_CARRIERS) ||
                                   entry[`CNR_TAG_W-1:0] != range_tag[slot])) begin
        range_placed = 1'b0;
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  wire range_too_old = (AGE_BOUND > 0) && (range_count != 0) && (range_age[range_rd] == AGE_LIMIT);

  // property expressions, proved as immediate assertions and simulated as concurrent ones
  wire held_here = rel_valid && rel_in_range && (rel_c == cmd_c);
  wire p_reset_ready = rst_n || !s_axis_cmd_tready;
  wire p_no_overflow = !(cmd_fire && cmd_in_range &&
                         shadow_count[cmd_c] >= CNT_W'(QUEUE_DEPTH) + CNT_W'(held_here));
  wire p_no_extra = !rel_fire || (rel_in_range ? (shadow_count[rel_c] != 0) : (range_count != 0));
  wire p_in_order = !rel_fire ||
      (rel_tag == (rel_in_range ? shadow_tag[rel_c][shadow_rd[rel_c]] : range_tag[range_rd]));
  wire p_found_count = !(rel_fire && rel_in_range && rel_outcome == `CNR_OUT_FOUND) ||
      (rel_count == shadow_payload[rel_c][shadow_rd[rel_c]][`CNR_COUNT_W-1:0]);
  wire p_found_tlast = !(rel_first && rel_in_range && rel_outcome == `CNR_OUT_FOUND) ||
      (entry_status[rel_c][rel_q] && entry_owed[rel_c][rel_q] == 2'd0);
  wire p_closed = !(rel_first && rel_in_range) ||
      (entry_closed[rel_c][rel_q] && entry_owed[rel_c][rel_q] == 2'd0);
  wire p_marker = !mark_bad;
  wire p_after_status = !(rel_first && rel_in_range && entry_was_launched[rel_c][rel_q]) ||
      entry_status[rel_c][rel_q];
  wire p_launch_length = !rpl_launch || (rpl_payload == entry_payload[rpl_c][rpl_q]);
  wire p_launch_once = !rpl_launch || !entry_launched[rpl_c][rpl_q];
  wire p_within_bound = (too_old == '0) && !range_too_old;
  wire p_busy = &busy_ok;
  wire p_tags = !(rpl_launch && rpl_abort) && (srch_active || !(srch_first || srch_last));
  wire p_retire_status = !ret_status || entry_launched[ret_c][ret_q];
  wire p_retire_tlast = !ret_final || (entry_owed[ret_c][ret_q] != 2'd0);
  wire p_shadow_consistent = shadow_consistent;
  wire p_entries_consistent = entries_consistent;
  wire p_range_placed = range_placed;

`ifdef FORMAL
  always_comb begin
    f_reset_ready : assert (p_reset_ready);
    if (rst_n) begin
      f_no_overflow : assert (p_no_overflow);
      f_no_extra : assert (p_no_extra);
      f_in_order : assert (p_in_order);
      f_found_count : assert (p_found_count);
      f_found_tlast : assert (p_found_tlast);
      f_closed : assert (p_closed);
      f_marker : assert (p_marker);
      f_after_status : assert (p_after_status);
      f_launch_length : assert (p_launch_length);
      f_launch_once : assert (p_launch_once);
      f_busy : assert (p_busy);
      f_tags : assert (p_tags);
      f_retire_status : assert (p_retire_status);
      f_retire_tlast : assert (p_retire_tlast);
`ifdef CNR_INVARIANTS
      f_shadow_consistent : assert (p_shadow_consistent);
      f_entries_consistent : assert (p_entries_consistent);
      f_range_placed : assert (p_range_placed);
`endif
`ifdef CNR_BC_LIVE
      f_within_bound : assert (p_within_bound);
`endif
    end
  end
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes
  a_cmd_stable :
  assert property (s_axis_cmd_tvalid && !s_axis_cmd_tready |=> s_axis_cmd_tvalid && $stable(
      s_axis_cmd_tdata
  ));
  // the output unit takes no release in reset, and a one-cycle reset clears the release register without
  // disabling the attempt that starts at its last edge, so the antecedent takes the sampled rst_n
  a_rel_stable :
  assert property (rst_n && rel_valid && !rel_ready |=> rel_valid && $stable(
      {rel_outcome, rel_reason, rel_tag, rel_carrier, rel_start, rel_count}
  ));
  a_reset_ready :
  assert property (@(posedge clk) disable iff (1'b0) p_reset_ready);

  // queues
  a_no_overflow :
  assert property (p_no_overflow);
  a_no_extra :
  assert property (p_no_extra);
  a_busy :
  assert property (p_busy);
  a_mf_spacing :
  assert property (mf_valid && $past(mf_valid) |-> mf_carrier != $past(mf_carrier));
  a_mf_spacing2 :
  assert property (mf_valid && $past(mf_valid, 2) |-> mf_carrier != $past(mf_carrier, 2));

  // one descriptor per window, in command order, within the bound
  a_in_order :
  assert property (p_in_order);
  a_found_count :
  assert property (p_found_count);
  a_found_tlast :
  assert property (p_found_tlast);
  a_closed :
  assert property (p_closed);
  a_marker :
  assert property (p_marker);
  a_after_status :
  assert property (p_after_status);
  a_launch_length :
  assert property (p_launch_length);
  a_launch_once :
  assert property (p_launch_once);
  a_within_bound :
  assert property (p_within_bound);

  // tags and the retire interface
  a_tags :
  assert property (p_tags);
  a_retire_status :
  assert property (p_retire_status);
  a_retire_tlast :
  assert property (p_retire_tlast);

  // invariants of the checker's own state, which strengthen the induction
  a_shadow_consistent :
  assert property (p_shadow_consistent);
  a_entries_consistent :
  assert property (p_entries_consistent);
  a_range_placed :
  assert property (p_range_placed);
`endif

endmodule

bind cnr_burst_ctrl cnr_burst_ctrl_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .QUEUE_DEPTH (QUEUE_DEPTH)
) u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_cmd_tvalid(s_axis_cmd_tvalid),
    .s_axis_cmd_tready(s_axis_cmd_tready),
    .s_axis_cmd_tdata (s_axis_cmd_tdata),
    .mf_valid         (mf_valid),
    .mf_carrier       (mf_carrier),
    .srch_active      (srch_active),
    .srch_first       (srch_first),
    .srch_last        (srch_last),
    .rpl_launch       (rpl_launch),
    .rpl_abort        (rpl_abort),
    .rpl_carrier      (rpl_carrier),
    .rpl_qidx         (rpl_qidx),
    .rpl_payload      (rpl_payload),
    .ret_valid        (ret_valid),
    .ret_carrier      (ret_carrier),
    .ret_qidx         (ret_qidx),
    .ret_tlast        (ret_tlast),
    .rel_valid        (rel_valid),
    .rel_ready        (rel_ready),
    .rel_outcome      (rel_outcome),
    .rel_reason       (rel_reason),
    .rel_tag          (rel_tag),
    .rel_carrier      (rel_carrier),
    .rel_start        (rel_start),
    .rel_count        (rel_count),
    .carrier_busy     (carrier_busy),
    .mark_set         (mark_set),
    .intake_ptr_flat  (intake_ptr_flat),
    .report_ptr       (u_queue.report_ptr_reg),
    .range_queued     (u_intake.rng_count),
    .range_entry      (u_intake.u_range_fifo.mem),
    .range_head       (u_intake.u_range_fifo.rd_ptr_reg),
    .rel_range        (u_release.out_range_reg)
);
