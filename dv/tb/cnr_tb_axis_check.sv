module cnr_tb_axis_check #(
    parameter int    WIDTH        = 1,
    parameter string NAME         = "stream",
    parameter bit    STRICT_RESET = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic [WIDTH-1:0] payload
);

  int failures = 0;
  hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      payload
  ))
  else begin
    failures++;
    $error("%s: tvalid dropped or payload changed while stalled", NAME);
  end

  valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid))
  else begin
    failures++;
    $error("%s: tvalid unknown out of reset", NAME);
  end

  payload_known :
  assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown(payload))
  else begin
    failures++;
    $error("%s: payload unknown while valid", NAME);
  end

  // a strict port is low for every cycle of reset, another from the first reset edge on
  bit reset_seen;

  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n && (STRICT_RESET || reset_seen) |-> !tvalid)
  else begin
    failures++;
    $error("%s: valid while reset is asserted", NAME);
  end

endmodule
