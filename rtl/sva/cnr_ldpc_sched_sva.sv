`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

// Each entry keeps the count of older entries of its carrier. The checker counts them again over the
// whole queue, so that an entry taken with a count of zero is its carrier's oldest. A removal lowers the
// counts of its carrier one cycle later.
module cnr_ldpc_sched_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer Q = 96,
    parameter integer AHEAD_W = 7,
    parameter integer USED_W = 7,
    parameter integer READY_BOUND = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [ `CNR_LDPC_ENT_W-1:0] entry           [Q],
    input logic [         AHEAD_W-1:0] ahead           [Q],
    input logic [               Q-1:0] valid,
    input logic [          USED_W-1:0] used,
    input logic [               Q-1:0] remove,
    input logic [                 1:0] state,
    input logic                        cw_found,
    input logic                        engine_ready,
    input logic                        dispatch_ready,
    input logic                        start_run,
    input logic                        run_accept,
    input logic [`CNR_LDPC_CODE_W-1:0] run_code,
    input logic [               Q-1:0] picked,
    input logic [    NUM_CARRIERS-1:0] removed_carriers
);

  localparam [1:0] SEL_DISPATCH = 2'd2;

  logic ahead_exact;
  logic removed_oldest;
  logic run_one_code;
  logic [7:0] waited;

  always_comb begin
    ahead_exact = 1'b1;
    removed_oldest = 1'b1;
    run_one_code = 1'b1;
    for (int i = 0; i < Q; i++) begin
      int older;
      older = 0;
      for (int j = 0; j < i; j++) begin
        if (valid[j] && entry[j][`CNR_LDPC_REC_CARRIER] == entry[i][`CNR_LDPC_REC_CARRIER]) begin
          older++;
        end
      end
      if (valid[i] && 32'(entry[i][`CNR_LDPC_REC_CARRIER]) < NUM_CARRIERS &&
          ahead[i] != AHEAD_W'(older) + AHEAD_W'(removed_carriers[$clog2(
              NUM_CARRIERS
          )'(entry[i][`CNR_LDPC_REC_CARRIER])])) begin
        ahead_exact = 1'b0;
      end
      if (remove[i] && (!valid[i] || ahead[i] != '0)) begin
        removed_oldest = 1'b0;
      end
      if (picked[i] && (entry[i][`CNR_LDPC_ENT_CLOSURE] || entry[i][`CNR_LDPC_REC_CODE] != run_code)) begin
        run_one_code = 1'b0;
      end
    end
  end

  // cycles that the oldest ready codeword has waited with an engine and the output free
  always_ff @(posedge clk) begin
    if (!rst_n || run_accept || !(cw_found && engine_ready && dispatch_ready)) begin
      waited <= '0;
    end else if (waited != 8'hFF) begin
      waited <= waited + 1'b1;
    end
  end

  wire p_ahead_exact = ahead_exact;
  wire p_removed_oldest = removed_oldest;
  wire p_run_one_code = (state != SEL_DISPATCH) || run_one_code;
  wire p_used_fits = used <= USED_W'(Q);
  wire p_ready_dispatched = waited < 8'(READY_BOUND);

`ifdef FORMAL
`ifdef CNR_INVARIANTS
  always_comb begin
    if (rst_n) begin
      f_ahead_exact : assert (p_ahead_exact);
      f_removed_oldest : assert (p_removed_oldest);
      f_run_one_code : assert (p_run_one_code);
      f_used_fits : assert (p_used_fits);
      f_ready_dispatched : assert (p_ready_dispatched);
    end
  end
`endif
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a carrier's entries leave in order
  a_ahead_exact :
  assert property (p_ahead_exact)
  else $error("older-entry count of a queue entry is wrong");
  a_removed_oldest :
  assert property (p_removed_oldest)
  else $error("entry dispatched ahead of an older entry of its carrier");

  // runs hold codewords of one code
  a_run_one_code :
  assert property (p_run_one_code)
  else $error("run mixes codes or holds a closure");

  a_used_fits :
  assert property (p_used_fits)
  else $error("ready queue overflow");

  // a ready codeword leaves within the bound while an engine and the output take runs
  a_ready_dispatched :
  assert property (p_ready_dispatched)
  else $error("ready codeword not dispatched within the bound");
  a_start_dispatch :
  assert property (start_run |-> ##[1:5] state == SEL_DISPATCH)
  else $error("run selection longer than its bound");
`endif

endmodule

bind cnr_ldpc_sched cnr_ldpc_sched_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .Q           (Q),
    .AHEAD_W     (AHEAD_W),
    .USED_W      (USED_W)
) u_sched_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry           (entry_reg),
    .ahead           (ahead_reg),
    .valid           (valid_reg),
    .used            (used_reg),
    .remove          (remove),
    .state           (state_reg),
    .cw_found        (cw_found),
    .engine_ready    (engine_ready),
    .dispatch_ready  (dispatch_ready),
    .start_run       (start_run),
    .run_accept      (run_accept),
    .run_code        (run_code_reg),
    .picked          (picked_reg),
    .removed_carriers(carrier_removed_reg)
);
