`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_output_sva #(
    parameter integer NUM_ENGINES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [            2:0] state,
    input logic                   engine_valid,
    input logic [NUM_ENGINES-1:0] res_rd_en,
    input logic [NUM_ENGINES-1:0] res_done,
    input logic                   status_valid,
    input logic                   status_ready
);

  localparam [2:0] OUT_STATUS = 3'd3;
  localparam [2:0] OUT_DATA = 3'd4;

  // results are read only from the engine that holds the next run, and only while it holds one
  wire p_read_held = (res_rd_en == '0) || engine_valid;
  wire p_done_one = (res_done & (res_done - 1'b1)) == '0 && (res_rd_en & (res_rd_en - 1'b1)) == '0;

  // a codeword's data is read only after its status beat has left
  wire p_status_first = (res_rd_en == '0) || state == OUT_DATA;

`ifdef FORMAL
`ifdef CNR_INVARIANTS
  always_comb begin
    if (rst_n) begin
      f_read_held : assert (p_read_held);
      f_done_one : assert (p_done_one);
      f_status_first : assert (p_status_first);
    end
  end
`endif
`else
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_read_held :
  assert property (p_read_held)
  else $error("results read from an engine without a finished run");
  a_done_one :
  assert property (p_done_one)
  else $error("results read or freed at two engines");
  a_status_first :
  assert property (p_status_first)
  else $error("data read before the codeword's status");
  a_status_to_data :
  assert property (state == OUT_STATUS && status_valid && status_ready |=> state == OUT_DATA)
  else $error("status beat not followed by its data packet");
`endif

endmodule

bind cnr_ldpc_output cnr_ldpc_output_sva #(
    .NUM_ENGINES(NUM_ENGINES)
) u_output_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state_reg),
    .engine_valid(engine_valid),
    .res_rd_en   (res_rd_en),
    .res_done    (res_done),
    .status_valid(m_axis_status_tvalid),
    .status_ready(m_axis_status_tready)
);
