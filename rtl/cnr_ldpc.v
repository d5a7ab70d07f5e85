`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer NUM_ENGINES = 2,
    parameter integer CMD_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // soft symbols
    input  wire                             s_axis_soft_tvalid,
    output wire                             s_axis_soft_tready,
    input  wire [`CNR_LDPC_SOFT_DATA_W-1:0] s_axis_soft_tdata,
    input  wire [`CNR_LDPC_SOFT_USER_W-1:0] s_axis_soft_tuser,
    input  wire                             s_axis_soft_tlast,

    // decode commands
    input  wire                       s_axis_cmd_tvalid,
    output wire                       s_axis_cmd_tready,
    input  wire [`CNR_LDPC_CMD_W-1:0] s_axis_cmd_tdata,

    // status
    output wire                          m_axis_status_tvalid,
    input  wire                          m_axis_status_tready,
    output wire [`CNR_LDPC_STATUS_W-1:0] m_axis_status_tdata,

    // information bits
    output wire                             m_axis_data_tvalid,
    input  wire                             m_axis_data_tready,
    output wire [     `CNR_LDPC_DATA_W-1:0] m_axis_data_tdata,
    output wire [     `CNR_LDPC_KEEP_W-1:0] m_axis_data_tkeep,
    output wire [`CNR_LDPC_DATA_USER_W-1:0] m_axis_data_tuser,
    output wire                             m_axis_data_tlast,

    // registers
    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    input  wire [`CNR_LDPC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    input  wire [`CNR_LDPC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                      3:0] s_axil_wstrb,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    output wire [                      1:0] s_axil_bresp,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    input  wire [`CNR_LDPC_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire [`CNR_LDPC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                      1:0] s_axil_rresp
);

  localparam integer CAR_W = (NUM_CARRIERS > 1) ? $clog2(NUM_CARRIERS) : 1;
  localparam integer SLOTS = 2 * NUM_CARRIERS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer POOL_ADDR_W = $clog2(SLOTS * `CNR_LDPC_POOL_WORDS);
  localparam integer E = NUM_ENGINES;

  generate
    if (NUM_CARRIERS < 4 || NUM_CARRIERS > `CNR_LDPC_MAX_CARRIERS || (1 << CAR_W) != NUM_CARRIERS ||
        NUM_ENGINES < 1 || NUM_ENGINES > 4 || CMD_DEPTH < 4 || CMD_DEPTH > 32 ||
        (1 << $clog2(
            CMD_DEPTH
        )) != CMD_DEPTH) begin : g_bad_params
      cnr_elab_error_ldpc_params u_error ();
    end
  endgenerate

  integer g;
  integer s;

  // settings and counters
  wire [`CNR_LDPC_ITER_W-1:0] max_iter;
  wire [`CNR_LDPC_SCALE_W-1:0] scale_bpsk;
  wire [`CNR_LDPC_SCALE_W-1:0] scale_qpsk;
  wire [`CNR_LDPC_SCALE_W-1:0] scale_8psk;
  wire stat_burst;
  wire stat_codeword;
  wire stat_failure;
  wire stat_orphan;
  wire stat_skipped;
  wire stat_rejected;
  wire [1:0] stat_dropped_bits;
  wire intake_idle;
  wire sched_idle;
  wire output_idle;

  // intake to pool and scheduler
  wire pool_wr_en;
  wire [SLOT_W-1:0] pool_wr_slot;
  wire [`CNR_LDPC_WORD_INDEX_W-1:0] pool_wr_word;
  wire [`CNR_LDPC_POOL_WORD_W-1:0] pool_wr_data;
  wire queue_room;
  wire cw_valid;
  wire [`CNR_LDPC_ENT_W-1:0] cw_entry;
  wire closure_valid;
  wire [`CNR_LDPC_ENT_W-1:0] closure_entry;
  reg [SLOTS-1:0] slot_release;

  // runs
  wire [E-1:0] run_valid;
  wire [E-1:0] run_ready;
  wire [`CNR_LDPC_CODE_W-1:0] run_code;
  wire [2:0] run_count;
  wire [`CNR_LDPC_ITER_W-1:0] run_max_iter;
  wire [4*SLOT_W-1:0] run_slots;
  wire dispatch_valid;
  wire dispatch_ready;
  wire [`CNR_LDPC_DSP_W-1:0] dispatch_record;

  // engine ports
  wire [E-1:0] pool_rd_valid;
  wire [E-1:0] pool_rd_ready;
  wire [E*POOL_ADDR_W-1:0] pool_rd_addr;
  wire [E-1:0] pool_rd_data_valid;
  wire [`CNR_LDPC_POOL_WORD_W-1:0] pool_rd_data;
  wire [E-1:0] load_done;
  wire [E*4*SLOT_W-1:0] load_slots;
  wire [E*3-1:0] load_count;
  wire [E-1:0] res_valid;
  wire [E*3-1:0] res_count;
  wire [E*20-1:0] res_iter;
  wire [E*4-1:0] res_decoded;
  wire [E-1:0] res_rd_en;
  wire [1:0] res_rd_cw;
  wire [4:0] res_rd_beat;
  wire [E*64-1:0] res_rd_data;
  wire [E-1:0] res_done;
  wire res_count_unused;

  cnr_ldpc_regs #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENGINES (NUM_ENGINES),
      .CMD_DEPTH   (CMD_DEPTH)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .stat_burst       (stat_burst),
      .stat_codeword    (stat_codeword),
      .stat_failure     (stat_failure),
      .stat_orphan      (stat_orphan),
      .stat_skipped     (stat_skipped),
      .stat_dropped_bits(stat_dropped_bits),
      .stat_rejected    (stat_rejected),
      .idle             (intake_idle && sched_idle && output_idle),
      .max_iter         (max_iter),
      .scale_bpsk       (scale_bpsk),
      .scale_qpsk       (scale_qpsk),
      .scale_8psk       (scale_8psk)
  );

  cnr_ldpc_intake #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .CMD_DEPTH   (CMD_DEPTH),
      .CAR_W       (CAR_W),
      .SLOT_W      (SLOT_W)
  ) u_intake (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_soft_tvalid(s_axis_soft_tvalid),
      .s_axis_soft_tready(s_axis_soft_tready),
      .s_axis_soft_tdata (s_axis_soft_tdata),
      .s_axis_soft_tuser (s_axis_soft_tuser),
      .s_axis_soft_tlast (s_axis_soft_tlast),
      .s_axis_cmd_tvalid (s_axis_cmd_tvalid),
      .s_axis_cmd_tready (s_axis_cmd_tready),
      .s_axis_cmd_tdata  (s_axis_cmd_tdata),
      .scale_bpsk        (scale_bpsk),
      .scale_qpsk        (scale_qpsk),
      .scale_8psk        (scale_8psk),
      .pool_wr_en        (pool_wr_en),
      .pool_wr_slot      (pool_wr_slot),
      .pool_wr_word      (pool_wr_word),
      .pool_wr_data      (pool_wr_data),
      .queue_room        (queue_room),
      .cw_valid          (cw_valid),
      .cw_entry          (cw_entry),
      .closure_valid     (closure_valid),
      .closure_entry     (closure_entry),
      .slot_release      (slot_release),
      .stat_burst        (stat_burst),
      .stat_orphan       (stat_orphan),
      .stat_skipped      (stat_skipped),
      .stat_rejected     (stat_rejected),
      .stat_dropped_bits (stat_dropped_bits),
      .idle              (intake_idle)
  );

  cnr_ldpc_pool #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENGINES (NUM_ENGINES),
      .SLOT_W      (SLOT_W),
      .POOL_ADDR_W (POOL_ADDR_W)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (pool_wr_en),
      .wr_slot      (pool_wr_slot),
      .wr_word      (pool_wr_word),
      .wr_data      (pool_wr_data),
      .rd_valid     (pool_rd_valid),
      .rd_ready     (pool_rd_ready),
      .rd_addr      (pool_rd_addr),
      .rd_data_valid(pool_rd_data_valid),
      .rd_data      (pool_rd_data)
  );

  cnr_ldpc_sched #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENGINES (NUM_ENGINES),
      .CAR_W       (CAR_W),
      .SLOT_W      (SLOT_W)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cw_valid       (cw_valid),
      .cw_entry       (cw_entry),
      .closure_valid  (closure_valid),
      .closure_entry  (closure_entry),
      .queue_room     (queue_room),
      .max_iter       (max_iter),
      .run_valid      (run_valid),
      .run_ready      (run_ready),
      .run_code       (run_code),
      .run_count      (run_count),
      .run_max_iter   (run_max_iter),
      .run_slots      (run_slots),
      .dispatch_valid (dispatch_valid),
      .dispatch_ready (dispatch_ready),
      .dispatch_record(dispatch_record),
      .idle           (sched_idle)
  );

  // engines
  genvar e;
  generate
    for (e = 0; e < E; e = e + 1) begin : g_engine
      cnr_ldpc_engine #(
          .NUM_CARRIERS(NUM_CARRIERS),
          .POOL_ADDR_W (POOL_ADDR_W)
      ) u_engine (
          .clk               (clk),
          .rst_n             (rst_n),
          .run_valid         (run_valid[e]),
          .run_ready         (run_ready[e]),
          .run_code          (run_code),
          .run_count         (run_count),
          .run_max_iter      (run_max_iter),
          .run_slots         (run_slots),
          .pool_rd_valid     (pool_rd_valid[e]),
          .pool_rd_ready     (pool_rd_ready[e]),
          .pool_rd_addr      (pool_rd_addr[e*POOL_ADDR_W+:POOL_ADDR_W]),
          .pool_rd_data_valid(pool_rd_data_valid[e]),
          .pool_rd_data      (pool_rd_data),
          .load_done         (load_done[e]),
          .load_slots        (load_slots[e*4*SLOT_W+:4*SLOT_W]),
          .load_count        (load_count[e*3+:3]),
          .res_valid         (res_valid[e]),
          .res_count         (res_count[e*3+:3]),
          .res_iter          (res_iter[e*20+:20]),
          .res_decoded       (res_decoded[e*4+:4]),
          .res_rd_en         (res_rd_en[e]),
          .res_rd_cw         (res_rd_cw),
          .res_rd_beat       (res_rd_beat),
          .res_rd_data       (res_rd_data[e*64+:64]),
          .res_done          (res_done[e])
      );
    end
  endgenerate

  // slots of every loaded run return to their carriers
  always @(*) begin
    slot_release = {SLOTS{1'b0}};
    for (g = 0; g < E; g = g + 1) begin
      for (s = 0; s < 4; s = s + 1) begin
        if (load_done[g] && s < load_count[g*3+:3]) begin
          slot_release[load_slots[(g*4+s)*SLOT_W+:SLOT_W]] = 1'b1;
        end
      end
    end
  end

  // the run's codeword count travels with its dispatch record
  assign res_count_unused = ^res_count;

  cnr_ldpc_output #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_output (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dispatch_valid      (dispatch_valid),
      .dispatch_ready      (dispatch_ready),
      .dispatch_record     (dispatch_record),
      .res_valid           (res_valid),
      .res_iter            (res_iter),
      .res_decoded         (res_decoded),
      .res_rd_en           (res_rd_en),
      .res_rd_cw           (res_rd_cw),
      .res_rd_beat         (res_rd_beat),
      .res_rd_data         (res_rd_data),
      .res_done            (res_done),
      .m_axis_status_tvalid(m_axis_status_tvalid),
      .m_axis_status_tready(m_axis_status_tready),
      .m_axis_status_tdata (m_axis_status_tdata),
      .m_axis_data_tvalid  (m_axis_data_tvalid),
      .m_axis_data_tready  (m_axis_data_tready),
      .m_axis_data_tdata   (m_axis_data_tdata),
      .m_axis_data_tkeep   (m_axis_data_tkeep),
      .m_axis_data_tuser   (m_axis_data_tuser),
      .m_axis_data_tlast   (m_axis_data_tlast),
      .stat_codeword       (stat_codeword),
      .stat_failure        (stat_failure),
      .idle                (output_idle)
  );

endmodule
