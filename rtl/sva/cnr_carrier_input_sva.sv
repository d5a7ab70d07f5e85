module cnr_carrier_input_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CTX_AW       = 5
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tm_valid,
    input wire [CTX_AW-1:0] tm_ctx,
    input wire              eqc_launch,
    input wire              eqo_sym,
    input wire              eqo_pre_end
);

  // checks start in the second cycle after the first reset cycle, because at power-up the units ahead
  // may enter reset one cycle later than this one
  /* verilator lint_off PROCASSINIT */
  reg reset_seen_reg = 1'b0;
  reg armed_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
    armed_reg <= reset_seen_reg;
  end

  // a carrier's timing records come at least two cycles apart
  a_record_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_reg && tm_valid && $past(tm_valid && rst_n) |-> tm_ctx != $past(tm_ctx));

  // carriers launched since reset, by the launch label two cycles after their timing record
  reg [             2:1] record_valid_pipe;
  reg [      CTX_AW-1:0] record_ctx_pipe  [1:2];
  reg [NUM_CARRIERS-1:0] launched_reg;
  reg [             9:3] ready_pipe;

  always @(posedge clk) begin
    record_ctx_pipe[1] <= tm_ctx;
    record_ctx_pipe[2] <= record_ctx_pipe[1];
    if (!rst_n) begin
      record_valid_pipe <= 2'b00;
      launched_reg      <= {NUM_CARRIERS{1'b0}};
      ready_pipe        <= 7'd0;
    end else begin
      record_valid_pipe <= {record_valid_pipe[1], tm_valid};
      if (record_valid_pipe[2] && eqc_launch) begin
        launched_reg[record_ctx_pipe[2]] <= 1'b1;
      end
      ready_pipe <= {ready_pipe[8:3], record_valid_pipe[2] && launched_reg[record_ctx_pipe[2]]};
    end
  end

  // the end of a preamble comes on a valid record of a carrier launched on an earlier record since
  // reset. Reset cycles are checked too, because the equalizer's record in the first one is still live
  a_pre_end_launched :
  assert property (@(posedge clk) armed_reg && eqo_sym && eqo_pre_end |-> ready_pipe[9]);

endmodule

bind cnr_carrier cnr_carrier_input_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CTX_AW      (CTX_AW)
) u_carrier_input_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .tm_valid   (tm_valid),
    .tm_ctx     (tm_carrier[CTX_AW-1:0]),
    .eqc_launch (eqc_launch),
    .eqo_sym    (eqo_sym),
    .eqo_pre_end(eqo_pre_end)
);
