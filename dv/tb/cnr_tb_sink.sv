module cnr_tb_sink #(
    parameter int unsigned SALT = 1
) (
    input  logic clk,
    input  int   ready_percent,
    output logic tready
);

  int unsigned state;

  function automatic int unsigned xorshift(int unsigned x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  // the bench keeps its own generator so both simulators draw the same pattern
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = (seed * 32'h9E37_79B9) ^ (SALT * 32'h85EB_CA6B);
    if (state == 0) state = 32'h1234_5678;
    tready = 1'b0;
  end

  always @(posedge clk) begin
    state  <= xorshift(state);
    tready <= (state % 100) < ready_percent;
  end

endmodule
