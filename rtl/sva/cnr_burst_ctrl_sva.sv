`include "cnr_defs.vh"

// a bench that bounds the command lead sets the age bound, zero leaves it unchecked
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
    input logic [ `CNR_CAR_W-1:0] rpl_carrier,
    input logic [`CNR_QIDX_W-1:0] rpl_qidx,
    input logic [ `CNR_PAY_W-1:0] rpl_payload,

    input logic                   ret_valid,
    input logic [ `CNR_CAR_W-1:0] ret_carrier,
    input logic [`CNR_QIDX_W-1:0] ret_qidx,
    input logic                   ret_tlast,
    input logic [ `CNR_OUT_W-1:0] ret_outcome,

    input logic                    rel_valid,
    input logic                    rel_ready,
    input logic [  `CNR_OUT_W-1:0] rel_outcome,
    input logic [  `CNR_RSN_W-1:0] rel_reason,
    input logic [  `CNR_TAG_W-1:0] rel_tag,
    input logic [             7:0] rel_carrier,
    input logic [`CNR_FRAME_W-1:0] rel_start,
    input logic [`CNR_COUNT_W-1:0] rel_count,
    input logic [NUM_CARRIERS-1:0] carrier_busy
);

  localparam integer QBITS = $clog2(QUEUE_DEPTH);
  localparam integer CNT_W = QBITS + 1;
  localparam integer RANGE_DEPTH = 4;

  // shadow of every accepted command, kept per carrier in command order, with room for the
  // descriptor that waits for rel_ready after its entry was freed
  logic [`CNR_TAG_W-1:0] shadow_tag[NUM_CARRIERS][2*QUEUE_DEPTH];
  logic [`CNR_PAY_W-1:0] shadow_payload[NUM_CARRIERS][2*QUEUE_DEPTH];
  logic [31:0] shadow_time[NUM_CARRIERS][2*QUEUE_DEPTH];
  logic [`CNR_PAY_W-1:0] entry_payload[NUM_CARRIERS][QUEUE_DEPTH];
  logic shadow_launched[NUM_CARRIERS][QUEUE_DEPTH];
  logic shadow_tail[NUM_CARRIERS][QUEUE_DEPTH];
  logic [CNT_W-1:0] shadow_wr[NUM_CARRIERS];
  logic [CNT_W-1:0] shadow_rd[NUM_CARRIERS];
  logic [CNT_W-1:0] shadow_count[NUM_CARRIERS];
  logic [`CNR_TAG_W-1:0] range_tag[RANGE_DEPTH];
  logic [1:0] range_wr;
  logic [1:0] range_rd;
  logic [2:0] range_count;
  logic [31:0] cycle;

  wire [7:0] cmd_carrier = s_axis_cmd_tdata[`CNR_CMD_CARRIER];
  wire cmd_fire = s_axis_cmd_tvalid && s_axis_cmd_tready;
  wire cmd_in_range = cmd_carrier < NUM_CARRIERS;
  wire rel_fire = rel_valid && rel_ready;
  wire rel_in_range = rel_carrier < NUM_CARRIERS;
  wire [`CNR_CAR_W-1:0] cmd_c = cmd_carrier[`CNR_CAR_W-1:0];
  wire [`CNR_CAR_W-1:0] rel_c = rel_carrier[`CNR_CAR_W-1:0];
  wire [QBITS-1:0] rpl_q = rpl_qidx[QBITS-1:0];
  wire [QBITS-1:0] ret_q = ret_qidx[QBITS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      range_wr <= 0;
      range_rd <= 0;
      range_count <= 0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        shadow_wr[c] <= 0;
        shadow_rd[c] <= 0;
        shadow_count[c] <= 0;
        for (int q = 0; q < QUEUE_DEPTH; q++) begin
          shadow_launched[c][q] <= 1'b0;
          shadow_tail[c][q] <= 1'b0;
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (cmd_fire && cmd_in_range) begin
        shadow_tag[cmd_c][shadow_wr[cmd_c]] <= s_axis_cmd_tdata[`CNR_CMD_TAG];
        shadow_payload[cmd_c][shadow_wr[cmd_c]] <= s_axis_cmd_tdata[`CNR_CMD_PAYLOAD];
        shadow_time[cmd_c][shadow_wr[cmd_c]] <= cycle;
        entry_payload[cmd_c][shadow_wr[cmd_c][QBITS-1:0]] <= s_axis_cmd_tdata[`CNR_CMD_PAYLOAD];
        shadow_launched[cmd_c][shadow_wr[cmd_c][QBITS-1:0]] <= 1'b0;
        shadow_tail[cmd_c][shadow_wr[cmd_c][QBITS-1:0]] <= 1'b0;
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
        shadow_count[c] <= shadow_count[c] + CNT_W'(cmd_fire && cmd_in_range && cmd_c == c) -
            CNT_W'(rel_fire && rel_in_range && rel_c == c);
      end
      range_count <= range_count + 3'(cmd_fire && !cmd_in_range) - 3'(rel_fire && !rel_in_range);
      if (rpl_launch) begin
        shadow_launched[rpl_carrier][rpl_q] <= 1'b1;
      end
      if (ret_valid && !ret_tlast) begin
        shadow_launched[ret_carrier][ret_q] <= 1'b0;
        shadow_tail[ret_carrier][ret_q] <= (ret_outcome == `CNR_OUT_FOUND);
      end
      if (ret_valid && ret_tlast) begin
        shadow_tail[ret_carrier][ret_q] <= 1'b0;
      end
    end
  end

  // oldest unreported window of each carrier
  logic [NUM_CARRIERS-1:0] too_old;
  logic [NUM_CARRIERS-1:0] busy_ok;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      too_old[c] = (AGE_BOUND > 0) && (shadow_count[c] != 0) &&
          ((cycle - shadow_time[c][shadow_rd[c]]) >= AGE_BOUND);
      // the descriptor held for rel_ready has already left its queue entry
      busy_ok[c] = carrier_busy[c] ? (shadow_count[c] != 0) : (shadow_count[c] < 2);
    end
  end

  // property expressions, proved as immediate assertions and simulated as concurrent ones
  wire p_cmd_hold = !(s_axis_cmd_tvalid && !s_axis_cmd_tready);
  wire p_reset_ready = rst_n || !s_axis_cmd_tready;
  wire held_here = rel_valid && rel_in_range && (rel_c == cmd_c);
  wire p_no_overflow = !(cmd_fire && cmd_in_range &&
                         shadow_count[cmd_c] >= QUEUE_DEPTH + CNT_W'(held_here));
  wire p_no_extra = !rel_fire || (rel_in_range ? (shadow_count[rel_c] != 0) : (range_count != 0));
  wire p_in_order = !rel_fire ||
      (rel_tag == (rel_in_range ? shadow_tag[rel_c][shadow_rd[rel_c]] : range_tag[range_rd]));
  wire p_found_count = !(rel_fire && rel_in_range && rel_outcome == `CNR_OUT_FOUND) ||
      (rel_count == shadow_payload[rel_c][shadow_rd[rel_c]][`CNR_COUNT_W-1:0]);
  wire p_launch_length = !rpl_launch || (rpl_payload == entry_payload[rpl_carrier][rpl_q]);
  wire p_within_bound = (too_old == '0);
  wire p_busy = &busy_ok;
  wire p_tags = !(rpl_launch && rpl_abort) && (srch_active || !(srch_first || srch_last));
  wire p_retire_status = !(ret_valid && !ret_tlast) || shadow_launched[ret_carrier][ret_q];
  wire p_retire_tlast = !(ret_valid && ret_tlast) || shadow_tail[ret_carrier][ret_q];

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (p_no_overflow);
      assert (p_no_extra);
      assert (p_in_order);
      assert (p_found_count);
      assert (p_launch_length);
      assert (p_within_bound);
      assert (p_tags);
    end
  end
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes
  a_cmd_stable :
  assert property (!p_cmd_hold |=> s_axis_cmd_tvalid && $stable(s_axis_cmd_tdata));
  a_rel_stable :
  assert property (rel_valid && !rel_ready |=> rel_valid && $stable(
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
  a_launch_length :
  assert property (p_launch_length);
  a_within_bound :
  assert property (p_within_bound);

  // tags and the retire interface
  a_tags :
  assert property (p_tags);
  a_retire_status :
  assert property (p_retire_status);
  a_retire_tlast :
  assert property (p_retire_tlast);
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
    .ret_outcome      (ret_outcome),
    .rel_valid        (rel_valid),
    .rel_ready        (rel_ready),
    .rel_outcome      (rel_outcome),
    .rel_reason       (rel_reason),
    .rel_tag          (rel_tag),
    .rel_carrier      (rel_carrier),
    .rel_start        (rel_start),
    .rel_count        (rel_count),
    .carrier_busy     (carrier_busy)
);
