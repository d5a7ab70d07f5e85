`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_intake_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CAR_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                      beat_valid,
    input logic [         CAR_W-1:0] beat_carrier,
    input logic                      beat_in_range,
    input logic                      next_llrs,
    input logic                      next_hold,
    input logic                      next_handoff,
    input logic [  NUM_CARRIERS-1:0] filling,
    input logic [2*NUM_CARRIERS-1:0] waiting,
    input logic [               1:0] ctx_state,
    input logic [               5:0] ctx_word,
    input logic [               5:0] ctx_pos,
    input logic                      soft_ready,
    input logic                      queue_room,
    input logic                      in_slot_waits
);

  // LLRs go only to the slot that the carrier fills, never to one that waits or is loaded
  wire p_fill_slot_free = !(beat_valid && next_llrs && waiting[{beat_carrier, filling[beat_carrier]}]);

  // a handoff takes a slot that was free
  wire p_handoff_free = !(beat_valid && next_handoff && waiting[{beat_carrier, filling[beat_carrier]}]);

  // the burst context stays inside a codeword
  wire p_context_bounds = !(beat_valid && beat_in_range) ||
      (ctx_state != 2'd3 && ctx_word < 6'd48 && ctx_pos < 6'(`CNR_LDPC_POOL_LLRS));

  // the stream is held only by a held beat, a full ready queue or a slot that still waits
  wire p_ready_reason = !rst_n || soft_ready || (beat_valid && next_hold) || !queue_room || in_slot_waits;

`ifdef FORMAL
`ifdef CNR_INVARIANTS
  always_comb begin
    if (rst_n) begin
      f_fill_slot_free : assert (p_fill_slot_free);
      f_handoff_free : assert (p_handoff_free);
      f_context_bounds : assert (p_context_bounds);
    end
  end
`endif
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_fill_slot_free :
  assert property (p_fill_slot_free)
  else $error("LLRs for a slot that waits or is loaded");
  a_handoff_free :
  assert property (p_handoff_free)
  else $error("handoff of a slot that already waits");
  a_context_bounds :
  assert property (p_context_bounds)
  else $error("burst context out of range");
  a_ready_reason :
  assert property (p_ready_reason)
  else $error("soft stream held without a reason");
`endif

endmodule

bind cnr_ldpc_intake cnr_ldpc_intake_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CAR_W       (CAR_W)
) u_intake_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (beat_valid_reg),
    .beat_carrier (beat_carrier),
    .beat_in_range(beat_in_range),
    .next_llrs    (next_llrs),
    .next_hold    (next_hold),
    .next_handoff (next_handoff),
    .filling      (filling_reg),
    .waiting      (waiting_reg),
    .ctx_state    (ctx_state),
    .ctx_word     (ctx_word),
    .ctx_pos      (ctx_pos),
    .soft_ready   (s_axis_soft_tready),
    .queue_room   (queue_room),
    .in_slot_waits(in_slot_waits)
);
