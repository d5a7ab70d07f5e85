`include "cnr_ldpc_defs.vh"

module tb_ldpc_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        soft_valid,
    input logic        soft_ready,
    input logic [24:0] soft_user,
    input logic        soft_last,
    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic        status_valid,
    input logic        status_ready,
    input logic [63:0] status,
    input logic        data_valid,
    input logic        data_ready,
    input logic [ 7:0] data_keep,
    input logic        data_last
);

  logic soft_taken;
  logic status_taken;
  logic data_taken;
  assign soft_taken   = rst_n && soft_valid && soft_ready;
  assign status_taken = rst_n && status_valid && status_ready;
  assign data_taken   = rst_n && data_valid && data_ready;

  // outcomes and flags of the status beats
  covergroup status_cg @(posedge clk iff status_taken);
    outcome: coverpoint status[38:36] {bins decoded = {0}; bins failed = {1}; bins not_received = {2};
                                       bins aborted = {3}; bins orphan = {4}; bins rejected = {5};}
    modulation: coverpoint status[35:34] {bins bpsk = {0}; bins qpsk = {1}; bins psk8 = {2};}
    rate: coverpoint status[33:32];
    lifting: coverpoint status[31:30] {bins z24 = {0}; bins z48 = {1}; bins z96 = {2};}
    truncated: coverpoint status[39];
    last: coverpoint status[29];
    erased: coverpoint (status[59:48] != 0);
    full_iterations: coverpoint (status[44:40] == `CNR_LDPC_MAX_ITER_DEFAULT);
    outcome_by_modulation: cross outcome, modulation;
  endgroup

  // kinds of soft beats
  covergroup soft_cg @(posedge clk iff soft_taken);
    kind: coverpoint soft_user[8:6] {bins data = {0}; bins erasure = {1}; bins abort = {2}; bins no_data = {4};}
    last: coverpoint soft_last;
    kind_by_last: cross kind, last;
  endgroup

  covergroup keep_cg @(posedge clk iff data_taken && data_last);
    keep: coverpoint data_keep {bins whole = {8'hFF}; bins partial = {[8'h01 : 8'hFE]};}
  endgroup

  status_cg status_cover = new;
  soft_cg soft_cover = new;
  keep_cg keep_cover = new;

  // back pressure at every port
  soft_held: cover property (@(posedge clk) rst_n && soft_valid && !soft_ready);
  cmd_held: cover property (@(posedge clk) rst_n && cmd_valid && !cmd_ready);
  status_stalled: cover property (@(posedge clk) rst_n && status_valid && !status_ready);
  data_stalled: cover property (@(posedge clk) rst_n && data_valid && !data_ready);
  status_beside_data: cover property (@(posedge clk) status_taken && data_taken);
  // an output port drops its valid in the reset cycle itself, so the cycle before is the one that shows traffic
  reset_in_traffic: cover property (@(posedge clk) $fell(rst_n) && ($past(status_valid) || $past(data_valid)));

endmodule

bind tb_ldpc tb_ldpc_cover cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_valid  (s_axis_soft_tvalid),
    .soft_ready  (s_axis_soft_tready),
    .soft_user   (s_axis_soft_tuser),
    .soft_last   (s_axis_soft_tlast),
    .cmd_valid   (s_axis_cmd_tvalid),
    .cmd_ready   (s_axis_cmd_tready),
    .status_valid(m_axis_status_tvalid),
    .status_ready(m_axis_status_tready),
    .status      (m_axis_status_tdata),
    .data_valid  (m_axis_data_tvalid),
    .data_ready  (m_axis_data_tready),
    .data_keep   (m_axis_data_tkeep),
    .data_last   (m_axis_data_tlast)
);
