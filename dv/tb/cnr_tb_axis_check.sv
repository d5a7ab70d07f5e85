module cnr_tb_axis_check #(
    parameter int    WIDTH = 1,
    parameter string NAME  = "stream"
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

  // low in every cycle of reset and in the first cycle after it
  bit rst_n_last;

  initial rst_n_last = 1'b0;
  always @(posedge clk) rst_n_last <= rst_n;

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n || !rst_n_last |-> !tvalid)
  else begin
    failures++;
    $error("%s: valid in reset or in the first cycle after it", NAME);
  end

endmodule
