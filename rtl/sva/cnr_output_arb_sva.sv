`include "cnr_defs.vh"

// The arbiter keeps the low bits of each position. This checker keeps the full positions beside the RAMs
// and asserts that every beat is a stored symbol, or a burst end, exactly when the full position of the
// ring head, or of the next end, equals the read position.
module cnr_output_arb_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CIDX_W = 5,
    parameter integer POS_W = 19,
    parameter integer RING_W = 6,
    parameter integer END_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire              ring_wr_en,
    input wire [CIDX_W-1:0] ring_wr_carrier,
    input wire [RING_W-1:0] ring_wr_slot,
    input wire [ POS_W-1:0] ring_wr_pos,
    input wire              end_wr_en,
    input wire [CIDX_W-1:0] end_wr_carrier,
    input wire [ END_W-1:0] end_wr_slot,
    input wire [ POS_W-1:0] end_wr_pos,
    input wire              grant,
    input wire [CIDX_W-1:0] grant_index,
    input wire [RING_W-1:0] grant_ring_slot,
    input wire [ END_W-1:0] grant_end_slot,
    input wire              beat_valid,
    input wire [ POS_W-1:0] beat_pos,
    input wire              beat_ring_ne,
    input wire              beat_end_ne,
    input wire              beat_real,
    input wire              beat_last,
    input wire              beat_mark,
    input wire [ END_W-1:0] beat_window,
    input wire [ END_W-1:0] beat_end_qidx,
    input wire              beat_mark_owed
);

  reg [POS_W-1:0] ring_pos[0:(NUM_CARRIERS<<RING_W)-1];
  reg [POS_W-1:0] end_pos[0:(NUM_CARRIERS<<END_W)-1];
  reg [POS_W-1:0] head_pos;
  reg [POS_W-1:0] next_end_pos;

  // full positions, read at the grant like the RAMs
  always @(posedge clk) begin
    if (grant) begin
      head_pos <= ring_pos[{grant_index, grant_ring_slot}];
      next_end_pos <= end_pos[{grant_index, grant_end_slot}];
    end
    if (ring_wr_en) begin
      ring_pos[{ring_wr_carrier, ring_wr_slot}] <= ring_wr_pos;
    end
    if (end_wr_en) begin
      end_pos[{end_wr_carrier, end_wr_slot}] <= end_wr_pos;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_mark |-> beat_real == (beat_ring_ne && head_pos == beat_pos))
  else $error("stored symbol sent at another position than its own");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_mark |-> beat_last == (beat_end_ne && next_end_pos == beat_pos))
  else $error("burst end sent at another position than its own");

  // the symbols at the head belong to the window on the stream, so a marker never overtakes them
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_mark && beat_end_ne |-> beat_end_qidx == beat_window)
  else $error("beat of a later window sent before the window on the stream closed");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_mark |-> beat_mark_owed && !beat_real)
  else $error("marker sent for a window that is not owed one");

endmodule

bind cnr_output_arb cnr_output_arb_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CIDX_W      (CIDX_W),
    .POS_W       (POS_W),
    .RING_W      (RING_W),
    .END_W       (END_W)
) u_output_arb_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ring_wr_en     (ring_wr_en),
    .ring_wr_carrier(ring_wr_carrier),
    .ring_wr_slot   (ring_wr_slot),
    .ring_wr_pos    (ring_wr_data[`CNR_SOFT_DATA_W+:POS_W]),
    .end_wr_en      (end_wr_en),
    .end_wr_carrier (end_wr_carrier),
    .end_wr_slot    (end_wr_slot),
    .end_wr_pos     (end_wr_data[1+`CNR_QIDX_W+:POS_W]),
    .grant          (grant),
    .grant_index    (grant_index),
    .grant_ring_slot(grant_ring_rd[RING_W-1:0]),
    .grant_end_slot (grant_end_rd[END_W-1:0]),
    .beat_valid     (beat_valid_reg),
    .beat_pos       (beat_pos_reg),
    .beat_ring_ne   (beat_ring_ne_reg),
    .beat_end_ne    (beat_end_ne_reg),
    .beat_real      (beat_real),
    .beat_last      (beat_last),
    .beat_mark      (beat_mark_reg),
    .beat_window    (beat_window_reg),
    .beat_end_qidx  (end_rd_data[END_W-1:0]),
    .beat_mark_owed (mark_reg[{beat_index, beat_window_reg}])
);
