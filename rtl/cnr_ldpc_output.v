`include "cnr_ldpc_defs.vh"
`include "cnr_ldpc_bank.vh"

module cnr_ldpc_output #(
    parameter integer NUM_ENGINES = 2,
    parameter integer DISPATCH_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // runs and closures in dispatch order
    input  wire                       dispatch_valid,
    output wire                       dispatch_ready,
    input  wire [`CNR_LDPC_DSP_W-1:0] dispatch_record,

    // engine results
    input  wire [    NUM_ENGINES-1:0] res_valid,
    input  wire [4*5*NUM_ENGINES-1:0] res_iter,
    input  wire [  4*NUM_ENGINES-1:0] res_decoded,
    output wire [    NUM_ENGINES-1:0] res_rd_en,
    output wire [                1:0] res_rd_cw,
    output wire [                4:0] res_rd_beat,
    input  wire [ 64*NUM_ENGINES-1:0] res_rd_data,
    output wire [    NUM_ENGINES-1:0] res_done,

    // status
    output wire                          m_axis_status_tvalid,
    input  wire                          m_axis_status_tready,
    output wire [`CNR_LDPC_STATUS_W-1:0] m_axis_status_tdata,

    // data
    output wire                             m_axis_data_tvalid,
    input  wire                             m_axis_data_tready,
    output wire [     `CNR_LDPC_DATA_W-1:0] m_axis_data_tdata,
    output wire [     `CNR_LDPC_KEEP_W-1:0] m_axis_data_tkeep,
    output wire [`CNR_LDPC_DATA_USER_W-1:0] m_axis_data_tuser,
    output wire                             m_axis_data_tlast,

    output wire stat_codeword,
    output wire stat_failure,
    output wire idle
);

  localparam integer DATA_DEPTH = 4;
  localparam integer COUNT_W = $clog2(DATA_DEPTH) + 1;
  localparam [COUNT_W:0] DATA_LIMIT = DATA_DEPTH[COUNT_W:0];
  localparam integer ENGINE_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam integer DISPATCH_W = $clog2(DISPATCH_DEPTH);
  localparam [DISPATCH_W+1:0] DISPATCH_LIMIT = DISPATCH_DEPTH[DISPATCH_W+1:0];
  localparam integer DATA_ENTRY_W = `CNR_LDPC_DATA_W + `CNR_LDPC_KEEP_W + `CNR_LDPC_DATA_USER_W + 1;
  localparam integer REC_W = `CNR_LDPC_REC_W;
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_CLOSE = 3'd1;
  localparam [2:0] OUT_WAIT = 3'd2;
  localparam [2:0] OUT_STATUS = 3'd3;
  localparam [2:0] OUT_DATA = 3'd4;
  localparam [2:0] OUT_FLUSH = 3'd5;
  localparam [2:0] OUT_DONE = 3'd6;

  integer n;

  reg [2:0] state_reg;
  reg [`CNR_LDPC_COUNT_W-1:0] step_reg;
  reg [1:0] cw_reg;
  reg [4:0] beat_reg;
  reg read_pending_reg;
  reg read_last_reg;
  reg [`CNR_LDPC_KEEP_W-1:0] read_keep_reg;
  reg [`CNR_LDPC_DATA_USER_W-1:0] read_user_reg;
  reg [ENGINE_W-1:0] engine_reg;

  reg record_valid_reg;
  reg [`CNR_LDPC_DSP_W-1:0] record_reg;
  wire record_ready_unused;
  wire head_valid;
  wire [`CNR_LDPC_DSP_W-1:0] head;
  wire head_pop;
  wire [$clog2(DISPATCH_DEPTH):0] dispatch_count;
  wire head_closure;
  wire [1:0] head_engine;
  wire [2:0] head_run_count;
  wire [`CNR_LDPC_OUTCOME_W-1:0] head_outcome;
  wire [`CNR_LDPC_COUNT_W-1:0] head_count;
  wire [REC_W-1:0] rec;
  wire [`CNR_LDPC_CODE_W-1:0] rec_code;
  wire [`CNR_LDPC_COUNT_W-1:0] rec_index;

  reg engine_valid;
  reg [19:0] engine_iter;
  reg [3:0] engine_decoded;
  reg [63:0] engine_data;
  wire [`CNR_LDPC_ITER_W-1:0] cw_iter;
  wire cw_decoded;

  reg [`CNR_LDPC_STATUS_W-1:0] status_word;
  reg [10:0] info_bits;
  wire [4:0] last_beat;
  wire [`CNR_LDPC_KEEP_W-1:0] last_keep;
  wire status_valid;
  wire status_take;
  wire read_issue;
  wire [$clog2(DATA_DEPTH):0] data_count;
  wire data_room;
  wire data_ready_unused;
  wire data_valid;
  wire unused_bits;
  wire [DATA_ENTRY_W-1:0] data_entry;
  wire [`CNR_LDPC_COUNT_W-1:0] closure_index;

  // records are registered before the FIFO, so the room counts the one in the register
  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= 1'b0;
    end else begin
      record_valid_reg <= dispatch_valid;
    end
  end

  always @(posedge clk) begin
    record_reg <= dispatch_record;
  end

  assign dispatch_ready = ({1'b0, dispatch_count} + {{(DISPATCH_W + 1) {1'b0}}, record_valid_reg}) < DISPATCH_LIMIT;

  cnr_fifo #(
      .WIDTH(`CNR_LDPC_DSP_W),
      .DEPTH(DISPATCH_DEPTH)
  ) u_dispatch (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(record_valid_reg),
      .s_ready(record_ready_unused),
      .s_data (record_reg),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .count  (dispatch_count)
  );

  assign head_closure = head[`CNR_LDPC_DSP_CLOSURE];
  assign head_engine = head[`CNR_LDPC_DSP_ENGINE];
  assign unused_bits = ^head_engine;
  assign head_run_count = head[`CNR_LDPC_DSP_RUN_COUNT];
  assign head_outcome = head[`CNR_LDPC_DSP_OUTCOME];
  assign head_count = head[`CNR_LDPC_DSP_COUNT];
  assign rec = head[cw_reg*REC_W+:REC_W];
  assign rec_code = rec[`CNR_LDPC_REC_CODE];
  assign rec_index = rec[`CNR_LDPC_REC_INDEX];

  // engine of the run at the head
  always @(*) begin
    engine_valid = 1'b0;
    engine_iter = 20'd0;
    engine_decoded = 4'd0;
    engine_data = 64'd0;
    for (n = 0; n < NUM_ENGINES; n = n + 1) begin
      if (engine_reg == n[ENGINE_W-1:0]) begin
        engine_valid = res_valid[n];
        engine_iter = res_iter[n*20+:20];
        engine_decoded = res_decoded[n*4+:4];
        engine_data = res_rd_data[n*64+:64];
      end
    end
  end
  assign cw_iter = engine_iter[cw_reg*5+:5];
  assign cw_decoded = engine_decoded[cw_reg];

  // information bits K = (24 - mb) Z, one beat per 64 bits
  always @(*) begin
    case (rec_code[`CNR_LDPC_CODE_RATE])
      2'd0: info_bits = 11'd12;
      2'd1: info_bits = 11'd16;
      2'd2: info_bits = 11'd18;
      default: info_bits = 11'd20;
    endcase
    case (rec_code[`CNR_LDPC_CODE_LIFT])
      `CNR_LDPC_LIFT_24: info_bits = info_bits * 11'd24;
      `CNR_LDPC_LIFT_48: info_bits = info_bits * 11'd48;
      default: info_bits = info_bits * 11'd96;
    endcase
  end

  assign last_beat = info_bits[10:6] - ((info_bits[5:0] == 6'd0) ? 5'd1 : 5'd0);
  assign last_keep = (info_bits[5:0] == 6'd0) ? {`CNR_LDPC_KEEP_W{1'b1}} : ((8'd1 << info_bits[5:3]) - 8'd1);

  // status word
  assign closure_index = rec_index + step_reg;

  always @(*) begin
    status_word = {`CNR_LDPC_STATUS_W{1'b0}};
    status_word[`CNR_LDPC_ST_CARRIER] = rec[`CNR_LDPC_REC_CARRIER];
    status_word[`CNR_LDPC_ST_TAG] = rec[`CNR_LDPC_REC_TAG];
    status_word[`CNR_LDPC_ST_CODE] = rec[`CNR_LDPC_REC_CODE];
    status_word[`CNR_LDPC_ST_MOD] = rec[`CNR_LDPC_REC_MOD];
    if (state_reg == OUT_CLOSE) begin
      status_word[`CNR_LDPC_ST_INDEX] = closure_index;
      status_word[`CNR_LDPC_ST_LAST] = (step_reg == head_count - 1'b1);
      status_word[`CNR_LDPC_ST_OUTCOME] = head_outcome;
    end else begin
      status_word[`CNR_LDPC_ST_INDEX] = rec_index;
      status_word[`CNR_LDPC_ST_LAST] = rec[`CNR_LDPC_REC_LAST];
      status_word[`CNR_LDPC_ST_OUTCOME] = cw_decoded ? `CNR_LDPC_DECODED : `CNR_LDPC_FAILED;
      status_word[`CNR_LDPC_ST_TRUNC] = rec[`CNR_LDPC_REC_TRUNC];
      status_word[`CNR_LDPC_ST_ITER] = cw_iter;
      status_word[`CNR_LDPC_ST_ERASURES] = rec[`CNR_LDPC_REC_ERASURES];
    end
  end

  assign status_valid = rst_n && (state_reg == OUT_CLOSE || state_reg == OUT_STATUS);
  assign status_take = status_valid && m_axis_status_tready;

  // a read is issued only with room for its beat
  assign data_room = ({1'b0, data_count} + {{COUNT_W{1'b0}}, read_pending_reg}) < DATA_LIMIT;
  assign read_issue = (state_reg == OUT_DATA) && data_room;
  assign head_pop = (state_reg == OUT_DONE) || (status_take && state_reg == OUT_CLOSE && step_reg == head_count - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= OUT_IDLE;
      step_reg <= {`CNR_LDPC_COUNT_W{1'b0}};
      cw_reg <= 2'd0;
      beat_reg <= 5'd0;
      engine_reg <= {ENGINE_W{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_issue;
      case (state_reg)
        OUT_IDLE: begin
          step_reg <= {`CNR_LDPC_COUNT_W{1'b0}};
          cw_reg <= 2'd0;
          beat_reg <= 5'd0;
          engine_reg <= head_engine[ENGINE_W-1:0];
          if (head_valid) begin
            state_reg <= head_closure ? OUT_CLOSE : OUT_WAIT;
          end
        end
        OUT_CLOSE: begin
          if (status_take) begin
            step_reg <= step_reg + 1'b1;
            if (step_reg == head_count - 1'b1) begin
              state_reg <= OUT_IDLE;
            end
          end
        end
        OUT_WAIT: begin
          if (engine_valid) begin
            state_reg <= OUT_STATUS;
          end
        end
        OUT_STATUS: begin
          if (status_take) begin
            state_reg <= OUT_DATA;
            beat_reg  <= 5'd0;
          end
        end
        OUT_DATA: begin
          if (read_issue) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == last_beat) begin
              if ({1'b0, cw_reg} == head_run_count - 1'b1) begin
                state_reg <= OUT_FLUSH;
              end else begin
                cw_reg <= cw_reg + 1'b1;
                state_reg <= OUT_STATUS;
              end
            end
          end
        end
        OUT_FLUSH: state_reg <= OUT_DONE;
        default:   state_reg <= OUT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    read_last_reg <= (beat_reg == last_beat);
    read_keep_reg <= (beat_reg == last_beat) ? last_keep : {`CNR_LDPC_KEEP_W{1'b1}};
    read_user_reg <= rec[`CNR_LDPC_REC_CARRIER];
  end

  genvar e;
  generate
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin : g_engine
      assign res_rd_en[e] = read_issue && (engine_reg == e);
      assign res_done[e]  = (state_reg == OUT_DONE) && (engine_reg == e);
    end
  endgenerate

  assign res_rd_cw   = cw_reg;
  assign res_rd_beat = beat_reg;

  // data beats
  cnr_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending_reg),
      .s_ready(data_ready_unused),
      .s_data ({read_last_reg, read_user_reg, read_keep_reg, engine_data}),
      .m_valid(data_valid),
      .m_ready(m_axis_data_tready && rst_n),
      .m_data (data_entry),
      .count  (data_count)
  );

  assign {m_axis_data_tlast, m_axis_data_tuser, m_axis_data_tkeep, m_axis_data_tdata} = data_entry;

  assign m_axis_data_tvalid = rst_n && data_valid;
  assign m_axis_status_tvalid = status_valid;
  assign m_axis_status_tdata = status_word;

  assign stat_codeword = status_take && state_reg == OUT_STATUS;
  assign stat_failure = status_take && state_reg == OUT_STATUS && !cw_decoded;
  assign idle = (state_reg == OUT_IDLE) && !head_valid && !record_valid_reg && (data_count == {($clog2(
      DATA_DEPTH
  ) + 1) {1'b0}});

endmodule
