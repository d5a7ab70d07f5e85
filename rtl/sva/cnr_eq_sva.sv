`include "cnr_defs.vh"

module cnr_eq_sva (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   tm_valid,
    input wire [ `CNR_CAR_W-1:0] tm_carrier,
    input wire [            1:0] tm_count,
    input wire                   tm_sym,
    input wire                   tm_sym_sel,
    input wire                   eqo_valid,
    input wire [ `CNR_CAR_W-1:0] eqo_carrier,
    input wire                   eqo_sym,
    input wire                   eqo_end,
    input wire [`CNR_KIND_W-1:0] eqo_kind,
    input wire [            2:0] eqo_decision,
    input wire                   eqo_known
);

  // record contract from the timing unit
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) tm_valid |-> tm_count != 2'd3);
  a_strobe_has_sample :
  assert property (@(posedge clk) disable iff (!rst_n) tm_valid && tm_sym |-> tm_count != 2'd0);
  a_strobe_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      tm_valid && tm_sym && tm_sym_sel |-> tm_count == 2'd2);

  // fixed latency and carrier order. disable iff reads rst_n after the clock edge, so the attempt that
  // starts at the last edge of a one-cycle reset runs on into the cleared pipeline. The antecedent takes
  // the sampled rst_n to drop it
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && tm_valid |-> ##9 eqo_valid);
  a_carrier :
  assert property (@(posedge clk) disable iff (!rst_n) eqo_valid |-> eqo_carrier == $past(
      tm_carrier, 9
  ));
  a_symbol_valid :
  assert property (@(posedge clk) disable iff (!rst_n) eqo_sym || eqo_end |-> eqo_valid);

  // known symbols leave with their own value as the reference
  a_known_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      eqo_valid && eqo_sym && eqo_kind != `CNR_KIND_DATA |-> eqo_decision == (eqo_known ? 3'd4 : 3'd0));

endmodule

bind cnr_eq cnr_eq_sva u_eq_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tm_valid    (tm_valid),
    .tm_carrier  (tm_carrier),
    .tm_count    (tm_count),
    .tm_sym      (tm_sym),
    .tm_sym_sel  (tm_sym_sel),
    .eqo_valid   (eqo_valid),
    .eqo_carrier (eqo_carrier),
    .eqo_sym     (eqo_sym),
    .eqo_end     (eqo_end),
    .eqo_kind    (eqo_kind),
    .eqo_decision(eqo_decision),
    .eqo_known   (eqo_known)
);
