`include "cnr_defs.vh"
`include "cnr_eta_table.vh"

module cnr_regs #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer MAX_PREAMBLE = 128,
    parameter integer ETA_ENTRIES = MAX_PREAMBLE / 8 + 1,
    parameter integer QUEUE_DEPTH = 16,
    parameter integer FF_TAPS = 8
) (
    input wire clk,
    input wire rst_n,

    // register bus
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`CNR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`CNR_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`CNR_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`CNR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // status in
    input wire [`CNR_FRAME_W-1:0] sample_count,
    input wire                    aligned,
    input wire [NUM_CARRIERS-1:0] carrier_busy,
    input wire                    stat_drop,
    input wire                    stat_cmd,
    input wire                    stat_found,
    input wire                    stat_missed,
    input wire                    stat_aborted,
    input wire                    stat_overflow,

    // requests
    output wire                    counter_load,
    output wire [`CNR_FRAME_W-1:0] counter_load_value,
    output wire                    realign_req,
    output wire                    flush_req,
    output wire                    flush_all,
    output wire [  `CNR_CAR_W-1:0] flush_carrier,

    // per-carrier configuration
    output wire [                 NUM_CARRIERS-1:0] cfg_enable,
    output wire [               2*NUM_CARRIERS-1:0] cfg_rolloff,
    output wire [`CNR_PILOT_PAT_W*NUM_CARRIERS-1:0] cfg_pilot_pat,
    output wire                                     pre_wr_en,
    output wire [                   `CNR_CAR_W-1:0] pre_wr_carrier,
    output wire [                              2:0] pre_wr_word,
    output wire [                             31:0] pre_wr_data,

    // global configuration
    output wire [`CNR_ETA_W*ETA_ENTRIES-1:0] cfg_eta,
    output wire [          `CNR_SHIFT_W-1:0] cfg_dc_shift,
    output wire [          `CNR_SHIFT_W-1:0] cfg_hist_shift,
    output wire [                      15:0] cfg_min_lead,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_tm_kp_acq,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_tm_ki_acq,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_tm_kp_trk,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_tm_ki_trk,
    output wire [                      15:0] cfg_tm_lock_thr,
    output wire [        `CNR_TIMEOUT_W-1:0] cfg_tm_timeout,
    output wire [          `CNR_SHIFT_W-1:0] cfg_lms_mu_train,
    output wire [          `CNR_SHIFT_W-1:0] cfg_lms_mu_dd,
    output wire [                      15:0] cfg_train_thr,
    output wire [                      15:0] cfg_freeze_hi,
    output wire [                      15:0] cfg_freeze_lo,
    output wire [        `CNR_TIMEOUT_W-1:0] cfg_train_timeout,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_cr_kp_acq,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_cr_ki_acq,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_cr_kp_trk,
    output wire [       `CNR_GAIN_CFG_W-1:0] cfg_cr_ki_trk,
    output wire [                      15:0] cfg_cr_lock_thr,
    output wire [          `CNR_PHASE_W-1:0] cfg_capture_limit
);

  localparam integer PRE_WORDS = MAX_PREAMBLE / 32;
  localparam integer PRE_ENTRIES = NUM_CARRIERS * PRE_WORDS;
  localparam integer PRE_ADDR_W = $clog2(PRE_ENTRIES);
  localparam integer WORD_W = $clog2(PRE_WORDS);
  localparam integer CIDX_W = $clog2(NUM_CARRIERS);
  localparam integer ETA_MAX_ENTRIES = `CNR_ETA_TABLE_ENTRIES;
  localparam [7:0] CFG_LIMIT = NUM_CARRIERS[7:0];
  localparam [6:0] CAR_LIMIT = NUM_CARRIERS[6:0];
  localparam [3:0] WORD_LIMIT = PRE_WORDS[3:0];
  localparam [6:0] ETA_LIMIT = ETA_ENTRIES[6:0];

  localparam [`CNR_ETA_W*ETA_MAX_ENTRIES-1:0] ETA_TABLE = `CNR_ETA_RESET;

  // addresses
  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_PARAMS = 16'h0004;
  localparam [15:0] ADDR_STATUS = 16'h0008;
  localparam [15:0] ADDR_CONTROL = 16'h000C;
  localparam [15:0] ADDR_COUNT_LO = 16'h0010;
  localparam [15:0] ADDR_COUNT_HI = 16'h0014;
  localparam [15:0] ADDR_LOAD_LO = 16'h0018;
  localparam [15:0] ADDR_LOAD_HI = 16'h001C;
  localparam [15:0] ADDR_STAT_DROPS = 16'h0080;
  localparam [15:0] ADDR_STAT_COMMANDS = 16'h0084;
  localparam [15:0] ADDR_STAT_FOUND = 16'h0088;
  localparam [15:0] ADDR_STAT_MISSED = 16'h008C;
  localparam [15:0] ADDR_STAT_ABORTED = 16'h0090;
  localparam [15:0] ADDR_STAT_OVERFLOWS = 16'h0094;
  localparam [15:0] ADDR_ETA_BASE = 16'h0100;
  localparam [15:0] ADDR_CFG_BASE = 16'h1000;
  localparam [15:0] ADDR_PRE_BASE = 16'h2000;
  localparam [31:0] ID_VALUE = 32'h434E_5231;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam integer NUM_STATS = 6;
  localparam integer STAT_DROPS = 0;
  localparam integer STAT_COMMANDS = 1;
  localparam integer STAT_FOUND = 2;
  localparam integer STAT_MISSED = 3;
  localparam integer STAT_ABORTED = 4;
  localparam integer STAT_OVERFLOWS = 5;

  generate
    if (PRE_WORDS < 2 || PRE_WORDS > 8 || ETA_ENTRIES > ETA_MAX_ENTRIES || NUM_CARRIERS > `CNR_MAX_CARRIERS)
    begin : g_bad_params
      cnr_elab_error_regs_params u_error ();
    end
  endgenerate

  integer                                     i;
  integer                                     k;

  // bus stages
  reg                                         wr_pend_reg;
  reg     [                             15:0] wr_addr_reg;
  reg     [                             31:0] wr_data_reg;
  reg                                         wr_full_reg;
  reg                                         bvalid_reg;
  reg     [                              1:0] bresp_reg;
  reg                                         rd_pend_reg;
  reg     [                             15:0] rd_addr_reg;
  reg                                         rvalid_reg;
  reg     [                              1:0] rresp_reg;
  reg     [                             31:0] rdata_reg;
  reg                                         rd_from_pre_reg;
  reg                                         rd_pre_zero_reg;

  // registers
  reg     [                             15:0] count_hi_reg;
  reg     [                             31:0] load_lo_reg;
  reg     [                             15:0] load_hi_reg;
  reg     [       `CNR_ETA_W*ETA_ENTRIES-1:0] eta_reg;
  reg     [                 NUM_CARRIERS-1:0] enable_reg;
  reg     [               2*NUM_CARRIERS-1:0] rolloff_reg;
  reg     [`CNR_PILOT_PAT_W*NUM_CARRIERS-1:0] pilot_pat_reg;
  reg     [                  PRE_ENTRIES-1:0] pre_written_reg;
  reg     [                             31:0] stat_reg           [0:NUM_STATS-1];
  wire                                        loop_wr_hit;
  wire                                        loop_rd_hit;
  wire    [                             31:0] loop_rd_value;

  // request pulses
  reg                                         counter_load_reg;
  reg     [                 `CNR_FRAME_W-1:0] load_value_reg;
  reg                                         realign_reg;
  reg                                         flush_req_reg;
  reg                                         flush_all_reg;
  reg     [                   `CNR_CAR_W-1:0] flush_carrier_reg;
  reg                                         pre_wr_en_reg;
  reg     [                   `CNR_CAR_W-1:0] pre_wr_carrier_reg;
  reg     [                              2:0] pre_wr_word_reg;
  reg     [                             31:0] pre_wr_data_reg;

  wire                                        wr_accept;
  wire                                        rd_accept;
  wire    [                    NUM_STATS-1:0] stat_event;

  // write decode
  reg                                         wr_ok;
  reg                                         wr_is_cfg;
  reg                                         wr_is_pre;
  reg                                         wr_is_eta;
  wire    [                   `CNR_CAR_W-1:0] wr_carrier_wide;
  wire    [                              2:0] wr_word_wide;
  wire    [                       CIDX_W-1:0] wr_carrier;
  wire    [                       WORD_W-1:0] wr_word;
  reg     [                              5:0] wr_eta_index;
  reg     [                    NUM_STATS-1:0] stat_clear;

  // read decode
  reg                                         rd_ok;
  reg     [                             31:0] rd_value;
  reg                                         rd_is_pre;
  wire    [                       CIDX_W-1:0] rd_carrier;
  wire    [                       WORD_W-1:0] rd_word;
  reg     [                              7:0] cfg_read;
  reg     [                   `CNR_ETA_W-1:0] eta_read;

  wire    [                             31:0] pre_rd_data;
  wire    [                   PRE_ADDR_W-1:0] pre_rd_addr;
  wire    [                   PRE_ADDR_W-1:0] pre_wr_addr;
  wire                                        pre_write;

  assign wr_carrier_wide = (wr_addr_reg[15:12] == ADDR_PRE_BASE[15:12]) ? wr_addr_reg[10:5] : wr_addr_reg[9:4];
  assign wr_word_wide = wr_addr_reg[4:2];
  assign wr_carrier = wr_carrier_wide[CIDX_W-1:0];
  assign wr_word = wr_word_wide[WORD_W-1:0];

  assign rd_carrier = (rd_addr_reg[15:12] == ADDR_PRE_BASE[15:12]) ? rd_addr_reg[5+CIDX_W-1:5] : rd_addr_reg[4+CIDX_W-1:4];
  assign rd_word = rd_addr_reg[2+WORD_W-1:2];

  // handshakes, held off during reset
  assign wr_accept = rst_n && !wr_pend_reg && !bvalid_reg && s_axil_awvalid && s_axil_wvalid;
  assign rd_accept = rst_n && !rd_pend_reg && !rvalid_reg && s_axil_arvalid;

  assign s_axil_awready = wr_accept;
  assign s_axil_wready = wr_accept;
  assign s_axil_bvalid = rst_n && bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = rd_accept;
  assign s_axil_rvalid = rst_n && rvalid_reg;
  assign s_axil_rresp = rresp_reg;
  assign s_axil_rdata = rd_from_pre_reg ? (rd_pre_zero_reg ? 32'd0 : pre_rd_data) : rdata_reg;

  // write decode
  always @(*) begin
    wr_ok = 1'b0;
    wr_is_cfg = 1'b0;
    wr_is_pre = 1'b0;
    wr_is_eta = 1'b0;
    wr_eta_index = wr_addr_reg[7:2];
    stat_clear = {NUM_STATS{1'b0}};

    if (wr_addr_reg[15:12] == ADDR_CFG_BASE[15:12]) begin
      wr_is_cfg = (wr_addr_reg[3:0] == 4'd0) && (wr_addr_reg[11:4] < CFG_LIMIT);
      wr_ok = wr_is_cfg && !carrier_busy[wr_carrier];
    end else if (wr_addr_reg[15:12] == ADDR_PRE_BASE[15:12]) begin
      wr_is_pre = (wr_addr_reg[1:0] == 2'd0) && ({1'b0, wr_addr_reg[4:2]} < WORD_LIMIT) &&
          (wr_addr_reg[11:5] < CAR_LIMIT);
      wr_ok = wr_is_pre && !carrier_busy[wr_carrier];
    end else if (wr_addr_reg[15:8] == ADDR_ETA_BASE[15:8]) begin
      wr_is_eta = (wr_addr_reg[1:0] == 2'd0) && ({1'b0, wr_addr_reg[7:2]} < ETA_LIMIT);
      wr_ok = wr_is_eta;
    end else if (wr_addr_reg[15:8] == 8'd0) begin
      case (wr_addr_reg)
        ADDR_CONTROL:
        wr_ok = !(wr_data_reg[1] && !wr_data_reg[2] && ({1'b0, wr_data_reg[13:8]} >= CAR_LIMIT));
        ADDR_LOAD_LO, ADDR_LOAD_HI: wr_ok = 1'b1;
        ADDR_STAT_DROPS: stat_clear[STAT_DROPS] = 1'b1;
        ADDR_STAT_COMMANDS: stat_clear[STAT_COMMANDS] = 1'b1;
        ADDR_STAT_FOUND: stat_clear[STAT_FOUND] = 1'b1;
        ADDR_STAT_MISSED: stat_clear[STAT_MISSED] = 1'b1;
        ADDR_STAT_ABORTED: stat_clear[STAT_ABORTED] = 1'b1;
        ADDR_STAT_OVERFLOWS: stat_clear[STAT_OVERFLOWS] = 1'b1;
        default: wr_ok = 1'b0;
      endcase
      if (stat_clear != {NUM_STATS{1'b0}} || loop_wr_hit) begin
        wr_ok = 1'b1;
      end
    end

    // partial-word writes are refused everywhere
    if (!wr_full_reg) begin
      wr_ok = 1'b0;
    end
    if (!wr_ok) begin
      stat_clear = {NUM_STATS{1'b0}};
    end
  end

  // write stage
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pend_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
      counter_load_reg <= 1'b0;
      realign_reg <= 1'b0;
      flush_req_reg <= 1'b0;
      flush_all_reg <= 1'b0;
      flush_carrier_reg <= {`CNR_CAR_W{1'b0}};
      pre_wr_en_reg <= 1'b0;
      load_lo_reg <= 32'd0;
      load_hi_reg <= 16'd0;
      eta_reg <= ETA_TABLE[`CNR_ETA_W*ETA_ENTRIES-1:0];
      enable_reg <= {NUM_CARRIERS{1'b1}};
      rolloff_reg <= {NUM_CARRIERS{2'd2}};
      pilot_pat_reg <= {(`CNR_PILOT_PAT_W * NUM_CARRIERS) {1'b0}};
      pre_written_reg <= {PRE_ENTRIES{1'b0}};
    end else begin
      counter_load_reg <= 1'b0;
      realign_reg <= 1'b0;
      flush_req_reg <= 1'b0;
      pre_wr_en_reg <= 1'b0;

      if (wr_accept) begin
        wr_pend_reg <= 1'b1;
      end else if (wr_pend_reg) begin
        wr_pend_reg <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= wr_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end

      if (wr_pend_reg && wr_ok) begin
        case (wr_addr_reg)
          ADDR_CONTROL: begin
            realign_reg <= wr_data_reg[0];
            flush_req_reg <= wr_data_reg[1] || wr_data_reg[2];
            flush_all_reg <= wr_data_reg[2];
            flush_carrier_reg <= wr_data_reg[13:8];
          end
          ADDR_LOAD_LO: begin
            load_lo_reg <= wr_data_reg;
            counter_load_reg <= 1'b1;
          end
          ADDR_LOAD_HI: load_hi_reg <= wr_data_reg[15:0];
          default: ;
        endcase

        if (wr_is_eta) begin
          eta_reg[`CNR_ETA_W*wr_eta_index+:`CNR_ETA_W] <= wr_data_reg[15:0];
        end
        if (wr_is_cfg) begin
          enable_reg[wr_carrier] <= wr_data_reg[0];
          rolloff_reg[2*wr_carrier+:2] <= wr_data_reg[2:1];
          pilot_pat_reg[`CNR_PILOT_PAT_W*wr_carrier+:`CNR_PILOT_PAT_W] <= wr_data_reg[7:4];
        end
        if (wr_is_pre) begin
          pre_written_reg[pre_wr_addr] <= 1'b1;
          pre_wr_en_reg <= 1'b1;
        end
      end
    end
  end

  // preamble write forward, held until the next table write
  always @(posedge clk) begin
    if (wr_pend_reg && wr_ok && wr_is_pre) begin
      pre_wr_carrier_reg <= wr_carrier_wide;
      pre_wr_word_reg <= wr_word_wide;
      pre_wr_data_reg <= wr_data_reg;
    end
    if (wr_pend_reg && wr_ok && wr_addr_reg == ADDR_LOAD_LO) begin
      load_value_reg <= {load_hi_reg, wr_data_reg};
    end
  end

  // bus capture
  always @(posedge clk) begin
    if (wr_accept) begin
      wr_addr_reg <= s_axil_awaddr;
      wr_data_reg <= s_axil_wdata;
      wr_full_reg <= (s_axil_wstrb == 4'hF);
    end
    if (rd_accept) begin
      rd_addr_reg <= s_axil_araddr;
    end
  end

  // statistics, a clear in the same cycle as an event leaves a count of one
  assign stat_event[STAT_DROPS] = stat_drop;
  assign stat_event[STAT_COMMANDS] = stat_cmd;
  assign stat_event[STAT_FOUND] = stat_found;
  assign stat_event[STAT_MISSED] = stat_missed;
  assign stat_event[STAT_ABORTED] = stat_aborted;
  assign stat_event[STAT_OVERFLOWS] = stat_overflow;

  always @(posedge clk) begin
    for (i = 0; i < NUM_STATS; i = i + 1) begin
      if (!rst_n) begin
        stat_reg[i] <= 32'd0;
      end else if (wr_pend_reg && stat_clear[i]) begin
        stat_reg[i] <= {31'd0, stat_event[i]};
      end else if (stat_event[i] && stat_reg[i] != 32'hFFFF_FFFF) begin
        stat_reg[i] <= stat_reg[i] + 32'd1;
      end
    end
  end

  // table read back, decoded so that no index runs past a table
  always @(*) begin
    eta_read = {`CNR_ETA_W{1'b0}};
    for (k = 0; k < ETA_ENTRIES; k = k + 1) begin
      if (rd_addr_reg[7:2] == k[5:0]) begin
        eta_read = eta_reg[`CNR_ETA_W*k+:`CNR_ETA_W];
      end
    end
    cfg_read = 8'd0;
    for (k = 0; k < NUM_CARRIERS; k = k + 1) begin
      if (rd_addr_reg[11:4] == k[7:0]) begin
        cfg_read = {
          pilot_pat_reg[`CNR_PILOT_PAT_W*k+:`CNR_PILOT_PAT_W],
          1'b0,
          rolloff_reg[2*k+:2],
          enable_reg[k]
        };
      end
    end
  end

  // read decode
  always @(*) begin
    rd_ok = 1'b1;
    rd_value = 32'd0;
    rd_is_pre = 1'b0;

    if (rd_addr_reg[15:12] == ADDR_CFG_BASE[15:12]) begin
      rd_ok = (rd_addr_reg[3:0] == 4'd0) && (rd_addr_reg[11:4] < CFG_LIMIT);
      rd_value = {24'd0, cfg_read};
    end else if (rd_addr_reg[15:12] == ADDR_PRE_BASE[15:12]) begin
      rd_ok = (rd_addr_reg[1:0] == 2'd0) && ({1'b0, rd_addr_reg[4:2]} < WORD_LIMIT) &&
          (rd_addr_reg[11:5] < CAR_LIMIT);
      rd_is_pre = rd_ok;
    end else if (rd_addr_reg[15:8] == ADDR_ETA_BASE[15:8]) begin
      rd_ok = (rd_addr_reg[1:0] == 2'd0) && ({1'b0, rd_addr_reg[7:2]} < ETA_LIMIT);
      if (rd_ok) begin
        rd_value = {16'd0, eta_read};
      end
    end else if (rd_addr_reg[15:8] == 8'd0) begin
      case (rd_addr_reg)
        ADDR_ID: rd_value = ID_VALUE;
        ADDR_PARAMS: begin
          rd_value[7:0]   = NUM_CARRIERS[7:0];
          rd_value[17:8]  = MAX_PREAMBLE[9:0];
          rd_value[23:18] = QUEUE_DEPTH[5:0];
          rd_value[27:24] = FF_TAPS[3:0];
        end
        ADDR_STATUS: rd_value = {31'd0, aligned};
        ADDR_CONTROL: rd_value = 32'd0;
        ADDR_COUNT_LO: rd_value = sample_count[31:0];
        ADDR_COUNT_HI: rd_value = {16'd0, count_hi_reg};
        ADDR_LOAD_LO: rd_value = load_lo_reg;
        ADDR_LOAD_HI: rd_value = {16'd0, load_hi_reg};
        ADDR_STAT_DROPS: rd_value = stat_reg[STAT_DROPS];
        ADDR_STAT_COMMANDS: rd_value = stat_reg[STAT_COMMANDS];
        ADDR_STAT_FOUND: rd_value = stat_reg[STAT_FOUND];
        ADDR_STAT_MISSED: rd_value = stat_reg[STAT_MISSED];
        ADDR_STAT_ABORTED: rd_value = stat_reg[STAT_ABORTED];
        ADDR_STAT_OVERFLOWS: rd_value = stat_reg[STAT_OVERFLOWS];
        default: rd_ok = 1'b0;
      endcase
      if (loop_rd_hit) begin
        rd_ok = 1'b1;
        rd_value = loop_rd_value;
      end
    end else begin
      rd_ok = 1'b0;
    end

    if (!rd_ok) begin
      rd_value = 32'd0;
    end
  end

  // read stage
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pend_reg <= 1'b0;
      rvalid_reg <= 1'b0;
      rresp_reg <= RESP_OKAY;
      rdata_reg <= 32'd0;
      rd_from_pre_reg <= 1'b0;
      rd_pre_zero_reg <= 1'b0;
      count_hi_reg <= 16'd0;
    end else begin
      if (rd_accept) begin
        rd_pend_reg <= 1'b1;
      end else if (rd_pend_reg) begin
        rd_pend_reg <= 1'b0;
        rvalid_reg <= 1'b1;
        rresp_reg <= rd_ok ? RESP_OKAY : RESP_SLVERR;
        rdata_reg <= rd_value;
        rd_from_pre_reg <= rd_is_pre;
        rd_pre_zero_reg <= !pre_written_reg[pre_rd_addr];
        if (rd_addr_reg == ADDR_COUNT_LO) begin
          count_hi_reg <= sample_count[47:32];
        end
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // loop parameters, thresholds and shifts
  cnr_regs_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (wr_pend_reg && wr_ok),
      .wr_addr          (wr_addr_reg),
      .wr_data          (wr_data_reg[15:0]),
      .rd_addr          (rd_addr_reg),
      .wr_hit           (loop_wr_hit),
      .rd_hit           (loop_rd_hit),
      .rd_value         (loop_rd_value),
      .cfg_dc_shift     (cfg_dc_shift),
      .cfg_hist_shift   (cfg_hist_shift),
      .cfg_min_lead     (cfg_min_lead),
      .cfg_capture_limit(cfg_capture_limit),
      .cfg_tm_kp_acq    (cfg_tm_kp_acq),
      .cfg_tm_ki_acq    (cfg_tm_ki_acq),
      .cfg_tm_kp_trk    (cfg_tm_kp_trk),
      .cfg_tm_ki_trk    (cfg_tm_ki_trk),
      .cfg_tm_lock_thr  (cfg_tm_lock_thr),
      .cfg_tm_timeout   (cfg_tm_timeout),
      .cfg_lms_mu_train (cfg_lms_mu_train),
      .cfg_lms_mu_dd    (cfg_lms_mu_dd),
      .cfg_train_thr    (cfg_train_thr),
      .cfg_freeze_hi    (cfg_freeze_hi),
      .cfg_freeze_lo    (cfg_freeze_lo),
      .cfg_train_timeout(cfg_train_timeout),
      .cfg_cr_kp_acq    (cfg_cr_kp_acq),
      .cfg_cr_ki_acq    (cfg_cr_ki_acq),
      .cfg_cr_kp_trk    (cfg_cr_kp_trk),
      .cfg_cr_ki_trk    (cfg_cr_ki_trk),
      .cfg_cr_lock_thr  (cfg_cr_lock_thr)
  );

  // preamble copy for read back
  assign pre_rd_addr = rd_carrier * PRE_WORDS[PRE_ADDR_W-1:0] + {{(PRE_ADDR_W - WORD_W) {1'b0}}, rd_word};
  assign pre_wr_addr = wr_carrier * PRE_WORDS[PRE_ADDR_W-1:0] + {{(PRE_ADDR_W - WORD_W) {1'b0}}, wr_word};
  assign pre_write = wr_pend_reg && wr_ok && wr_is_pre;

  cnr_ram_1r1w #(
      .WIDTH (32),
      .DEPTH (PRE_ENTRIES),
      .ADDR_W(PRE_ADDR_W)
  ) u_pre_ram (
      .clk    (clk),
      .rd_en  (rd_pend_reg && rd_is_pre),
      .rd_addr(pre_rd_addr),
      .rd_data(pre_rd_data),
      .wr_en  (pre_write),
      .wr_addr(pre_wr_addr),
      .wr_data(wr_data_reg)
  );

  // outputs
  assign counter_load = counter_load_reg;
  assign counter_load_value = load_value_reg;
  assign realign_req = realign_reg;
  assign flush_req = flush_req_reg;
  assign flush_all = flush_all_reg;
  assign flush_carrier = flush_carrier_reg;
  assign pre_wr_en = pre_wr_en_reg;
  assign pre_wr_carrier = pre_wr_carrier_reg;
  assign pre_wr_word = pre_wr_word_reg;
  assign pre_wr_data = pre_wr_data_reg;
  assign cfg_enable = enable_reg;
  assign cfg_rolloff = rolloff_reg;
  assign cfg_pilot_pat = pilot_pat_reg;
  assign cfg_eta = eta_reg;

endmodule
