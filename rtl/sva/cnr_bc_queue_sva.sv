module cnr_bc_queue_sva #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CIDX_W = 5,
    parameter integer QBITS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    window_push,
    input logic [CIDX_W+QBITS-1:0] push_addr,
    input logic                    first_write,
    input logic [CIDX_W+QBITS-1:0] first_addr,
    input logic                    mf_valid,
    input logic                    head_eval_has,
    input logic [CIDX_W+QBITS-1:0] mf_eval_addr
);

  localparam integer ENTRIES = NUM_CARRIERS << QBITS;

  // list positions whose first-sample word belongs to the window that holds them
  logic [ENTRIES-1:0] first_owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_owned <= '0;
    end else begin
      if (first_write) begin
        first_owned[first_addr] <= 1'b1;
      end
      if (window_push) begin
        first_owned[push_addr] <= 1'b0;
      end
    end
  end

  wire p_eval_first_owned = !(mf_valid && head_eval_has) || first_owned[mf_eval_addr];

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the evaluation head reads only a word written for its own window
  a_eval_first_owned :
  assert property (p_eval_first_owned);

endmodule

bind cnr_bc_queue cnr_bc_queue_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CIDX_W      (CIDX_W),
    .QBITS       (QBITS)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .window_push  (window_push),
    .push_addr    (push_addr),
    .first_write  (first_write),
    .first_addr   ({upd_carrier, first_pos}),
    .mf_valid     (mf_valid),
    .head_eval_has(head_eval_has),
    .mf_eval_addr (mf_eval_addr)
);
