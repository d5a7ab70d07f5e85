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
    input logic [CIDX_W+QBITS-1:0] mf_eval_addr,

    // queue and window list pointers per carrier
    input logic [NUM_CARRIERS*(QBITS+1)-1:0] intake_ptr_flat,
    input logic [                   QBITS:0] verdict_ptr    [NUM_CARRIERS],
    input logic [                   QBITS:0] demod_ptr      [NUM_CARRIERS],
    input logic [                   QBITS:0] report_ptr     [NUM_CARRIERS],
    input logic [                   QBITS:0] flush_count    [NUM_CARRIERS],
    input logic [                   QBITS:0] window_tail    [NUM_CARRIERS],
    input logic [                   QBITS:0] open_ptr       [NUM_CARRIERS],
    input logic [                   QBITS:0] eval_ptr       [NUM_CARRIERS]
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

  // every pointer lies between the report pointer and the intake pointer, and the window list heads
  // between its tail and the oldest window still listed
  localparam integer PTR_W = QBITS + 1;
  logic pointers_ordered;
  logic list_ordered;

  always_comb begin
    pointers_ordered = 1'b1;
    list_ordered = 1'b1;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [PTR_W-1:0] used;
      used = intake_ptr_flat[c*PTR_W+:PTR_W] - report_ptr[c];
      if (used > PTR_W'(1 << QBITS) || PTR_W'(demod_ptr[c] - report_ptr[c]) > used ||
          PTR_W'(verdict_ptr[c] - report_ptr[c]) > used || flush_count[c] > used) begin
        pointers_ordered = 1'b0;
      end
      if (PTR_W'(window_tail[c] - eval_ptr[c]) > PTR_W'(1 << QBITS) ||
          PTR_W'(open_ptr[c] - eval_ptr[c]) > PTR_W'(window_tail[c] - eval_ptr[c])) begin
        list_ordered = 1'b0;
      end
    end
  end

  wire p_pointers_ordered = pointers_ordered;
  wire p_list_ordered = list_ordered;

`ifdef FORMAL
`ifdef CNR_INVARIANTS
  always_comb begin
    if (rst_n) begin
      f_pointers_ordered : assert (p_pointers_ordered);
      f_list_ordered : assert (p_list_ordered);
    end
  end
`endif
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the evaluation head reads only a word written for its own window
  a_eval_first_owned :
  assert property (p_eval_first_owned);

  // pointers keep command order
  a_pointers_ordered :
  assert property (p_pointers_ordered);
  a_list_ordered :
  assert property (p_list_ordered);
`endif

endmodule

bind cnr_bc_queue cnr_bc_queue_sva #(
    .NUM_CARRIERS(NUM_CARRIERS),
    .CIDX_W      (CIDX_W),
    .QBITS       (QBITS)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .window_push    (window_push),
    .push_addr      (push_addr),
    .first_write    (first_write),
    .first_addr     ({upd_carrier, first_pos}),
    .mf_valid       (mf_valid),
    .head_eval_has  (head_eval_has),
    .mf_eval_addr   (mf_eval_addr),
    .intake_ptr_flat(intake_ptr_flat),
    .verdict_ptr    (verdict_ptr_reg),
    .demod_ptr      (demod_ptr_reg),
    .report_ptr     (report_ptr_reg),
    .flush_count    (flush_count_reg),
    .window_tail    (window_tail_reg),
    .open_ptr       (open_ptr_reg),
    .eval_ptr       (eval_ptr_reg)
);
