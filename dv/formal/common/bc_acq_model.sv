`include "cnr_defs.vh"

// acquisition for the burst control harnesses: one result per clock, for a window whose last candidate
// was tagged, with an index no later than that candidate. A result is forced three cycles after the tag,
// or in the cycle after it with IMMEDIATE

module bc_acq_model #(
    parameter int NUM_CARRIERS = 4,
    parameter bit IMMEDIATE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                   srch_last,
    input logic [ `CNR_CAR_W-1:0] srch_carrier,
    input logic [`CNR_QIDX_W-1:0] srch_qidx,
    input logic [`CNR_CAND_W-1:0] srch_index,

    input logic                   take_in,
    input logic [            1:0] pick_in,
    input logic [`CNR_CAND_W-1:0] index_in,

    output logic                   res_valid,
    output logic [            1:0] res_pick,
    output logic [`CNR_QIDX_W-1:0] res_qidx,
    output logic [`CNR_CAND_W-1:0] res_index,

    // a window ended while the carrier's previous one had no result yet
    output logic clash
);

  logic [NUM_CARRIERS-1:0] pending;
  logic [`CNR_QIDX_W-1:0] qidx[NUM_CARRIERS];
  logic [`CNR_CAND_W-1:0] last[NUM_CARRIERS];
  logic [1:0] wait_count[NUM_CARRIERS];
  logic forced;
  logic [1:0] force_pick;

  always_comb begin
    forced = 1'b0;
    force_pick = 2'd0;
    for (int i = NUM_CARRIERS - 1; i >= 0; i--) begin
      if (pending[i] && (wait_count[i] == 2'd3 || IMMEDIATE)) begin
        forced = 1'b1;
        force_pick = 2'(i);
      end
    end
  end

  wire [1:0] search_c = srch_carrier[1:0];

  assign res_pick = forced ? force_pick : pick_in;
  assign res_valid = pending[res_pick] && (forced || take_in);
  assign res_qidx = qidx[res_pick];
  assign res_index = (index_in > last[res_pick]) ? last[res_pick] : index_in;
  assign clash = srch_last && pending[search_c] && !(res_valid && res_pick == search_c);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int i = 0; i < NUM_CARRIERS; i++) begin
        if (pending[i] && wait_count[i] != 2'd3) wait_count[i] <= wait_count[i] + 2'd1;
      end
      if (res_valid) pending[res_pick] <= 1'b0;
      if (srch_last) begin
        pending[search_c] <= 1'b1;
        qidx[search_c] <= srch_qidx;
        last[search_c] <= srch_index;
        wait_count[search_c] <= 2'd0;
      end
    end
  end

endmodule
