`include "cnr_defs.vh"

module cnr_tb #(
    parameter int NUM_CARRIERS = 32,
    parameter int MAX_PREAMBLE = 128,
    parameter int FF_TAPS = 8
);

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrParams = 16'h0004;
  localparam logic [15:0] AddrStatus = 16'h0008;
  localparam logic [15:0] AddrControl = 16'h000C;
  localparam logic [15:0] AddrCountLo = 16'h0010;
  localparam logic [15:0] AddrCountHi = 16'h0014;
  localparam logic [15:0] AddrLoadLo = 16'h0018;
  localparam logic [15:0] AddrLoadHi = 16'h001C;
  localparam logic [31:0] IdValue = 32'h434E_5231;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [15:0] AddrStatDrops = 16'h0080;

  logic clk;
  logic rst_n;

  // 600 MHz nominal
  initial clk = 1'b0;
  always #0.833 clk = !clk;

  // dut ports
  logic                        s_axis_sample_tvalid;
  logic [     2*`CNR_IN_W-1:0] s_axis_sample_tdata;
  logic [      `CNR_CAR_W-1:0] s_axis_sample_tuser;
  logic                        s_axis_cmd_tvalid;
  logic                        s_axis_cmd_tready;
  logic [      `CNR_CMD_W-1:0] s_axis_cmd_tdata;
  logic                        m_axis_soft_tvalid;
  logic                        m_axis_soft_tready;
  logic [`CNR_SOFT_DATA_W-1:0] m_axis_soft_tdata;
  logic [`CNR_SOFT_USER_W-1:0] m_axis_soft_tuser;
  logic                        m_axis_soft_tlast;
  logic                        m_axis_desc_tvalid;
  logic                        m_axis_desc_tready;
  logic [     `CNR_DESC_W-1:0] m_axis_desc_tdata;
  logic                        s_axil_awvalid = 1'b0;
  logic                        s_axil_awready;
  logic [`CNR_AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                        s_axil_wvalid = 1'b0;
  logic                        s_axil_wready;
  logic [`CNR_AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [                 3:0] s_axil_wstrb = '0;
  logic                        s_axil_bvalid;
  logic                        s_axil_bready = 1'b1;
  logic [                 1:0] s_axil_bresp;
  logic                        s_axil_arvalid = 1'b0;
  logic                        s_axil_arready;
  logic [`CNR_AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic                        s_axil_rvalid;
  logic                        s_axil_rready = 1'b1;
  logic [`CNR_AXIL_DATA_W-1:0] s_axil_rdata;
  logic [                 1:0] s_axil_rresp;

  cnr_rx #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .MAX_PREAMBLE(MAX_PREAMBLE),
      .FF_TAPS     (FF_TAPS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .s_axis_cmd_tvalid   (s_axis_cmd_tvalid),
      .s_axis_cmd_tready   (s_axis_cmd_tready),
      .s_axis_cmd_tdata    (s_axis_cmd_tdata),
      .m_axis_soft_tvalid  (m_axis_soft_tvalid),
      .m_axis_soft_tready  (m_axis_soft_tready),
      .m_axis_soft_tdata   (m_axis_soft_tdata),
      .m_axis_soft_tuser   (m_axis_soft_tuser),
      .m_axis_soft_tlast   (m_axis_soft_tlast),
      .m_axis_desc_tvalid  (m_axis_desc_tvalid),
      .m_axis_desc_tready  (m_axis_desc_tready),
      .m_axis_desc_tdata   (m_axis_desc_tdata),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp)
  );

  // the units take their reset from registers of the top, which hold their power-up value until the
  // first clock edge, so the checkers inside the block start after that edge
  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut);
  end

  // stimulus and sinks
  logic   run = 1'b0;
  longint stream_clock;
  logic   source_done;
  int     commands_accepted;
  int     commands_total;
  logic   commands_done;
  int     soft_ready_percent;
  int     desc_ready_percent;
  longint count_shift;
  logic   shift_valid;
  int     shift_index;
  longint shift_frames;
  logic   cmd_offer_in_reset = 1'b0;

  cnr_tb_source source (
      .clk         (clk),
      .run         (run),
      .tvalid      (s_axis_sample_tvalid),
      .tdata       (s_axis_sample_tdata),
      .tuser       (s_axis_sample_tuser),
      .stream_clock(stream_clock),
      .done        (source_done)
  );

  cnr_tb_cmd_driver commands (
      .clk         (clk),
      .rst_n       (rst_n),
      .stream_clock(stream_clock),
      .count_shift (count_shift),
      .aligned     (align_base >= 0),
      .offer_in_reset(cmd_offer_in_reset),
      .tready      (s_axis_cmd_tready),
      .tvalid      (s_axis_cmd_tvalid),
      .tdata       (s_axis_cmd_tdata),
      .accepted    (commands_accepted),
      .total       (commands_total),
      .done        (commands_done),
      .shift_valid (shift_valid),
      .shift_index (shift_index),
      .shift_frames(shift_frames)
  );

  cnr_tb_sink #(
      .SALT(1)
  ) soft_sink (
      .clk          (clk),
      .ready_percent(soft_ready_percent),
      .tready       (m_axis_soft_tready)
  );

  cnr_tb_sink #(
      .SALT(2)
  ) desc_sink (
      .clk          (clk),
      .ready_percent(desc_ready_percent),
      .tready       (m_axis_desc_tready)
  );

  // the block leaves reset one cycle after rst_n rises, and its ports stay quiet in that cycle too
  logic rst_n_last;
  logic in_reset;

  initial rst_n_last = 1'b0;
  always @(posedge clk) rst_n_last <= rst_n;
  assign in_reset = !rst_n || !rst_n_last;

  // bench time base, frame 0 holds the first valid beat that the block takes after reset
  longint cycle;
  longint align_base;
  longint frame_now;
  longint count_offset;
  longint load_frame;
  longint load_value;
  longint sample_count;

  initial begin
    cycle = 0;
    align_base = -1;
    count_offset = 0;
    load_frame = -1;
    load_value = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_reset) begin
      align_base   <= -1;
      count_offset <= 0;
      load_frame   <= -1;
    end else begin
      if (align_base < 0 && s_axis_sample_tvalid)
        align_base <= stream_clock - longint'(s_axis_sample_tuser);
      if (load_frame >= 0 && frame_now >= load_frame) begin
        count_offset <= load_value - load_frame;
        load_frame   <= -1;
      end
    end
  end

  // what STATUS[0] must read. A clear is a reset cycle or the apply cycle of a realign request
  // with an OKAY response, and the bit is set by the first valid beat after the clear. The request
  // is held open until its response, because SLVERR leaves the alignment alone
  longint align_clear_cycle;
  longint align_beat_cycle;
  logic   align_beat_slot_high;
  longint realign_apply_cycle;
  longint realign_beat_cycle;
  logic   realign_beat_slot_high;

  initial begin
    align_clear_cycle   = 0;
    align_beat_cycle    = -1;
    realign_apply_cycle = -1;
    realign_beat_cycle  = -1;
  end

  always @(posedge clk) begin
    longint beat_cycle;
    logic   beat_slot_high;
    if (in_reset) begin
      align_clear_cycle   <= cycle;
      align_beat_cycle    <= -1;
      realign_apply_cycle <= -1;
      realign_beat_cycle  <= -1;
    end else begin
      if (align_beat_cycle < 0 && s_axis_sample_tvalid) begin
        align_beat_cycle     <= cycle;
        align_beat_slot_high <= longint'(s_axis_sample_tuser) >= longint'(NUM_CARRIERS);
      end

      beat_cycle = realign_beat_cycle;
      beat_slot_high = realign_beat_slot_high;
      if (realign_apply_cycle >= 0 && cycle > realign_apply_cycle && beat_cycle < 0
          && s_axis_sample_tvalid) begin
        beat_cycle = cycle;
        beat_slot_high = longint'(s_axis_sample_tuser) >= longint'(NUM_CARRIERS);
      end
      realign_beat_cycle <= beat_cycle;
      realign_beat_slot_high <= beat_slot_high;

      if (s_axil_bvalid && s_axil_bready && realign_apply_cycle >= 0) begin
        if (s_axil_bresp == RespOkay) begin
          align_clear_cycle    <= realign_apply_cycle;
          align_beat_cycle     <= beat_cycle;
          align_beat_slot_high <= beat_slot_high;
        end
        realign_apply_cycle <= -1;
      end

      if (s_axil_awvalid && s_axil_awready && s_axil_awaddr == AddrControl && s_axil_wdata[0]) begin
        realign_apply_cycle <= cycle + 1;
        realign_beat_cycle  <= -1;
      end
    end
  end

  // first cycle with rst_n low and first cycle with it high again
  longint reset_fall_cycle;
  longint reset_rise_cycle;

  initial begin
    reset_fall_cycle = -1;
    reset_rise_cycle = -1;
  end

  // the ports in the cycle before rst_n falls show where a reset landed
  logic [5:0] handshake_last;

  always @(posedge clk) begin
    handshake_last <= {s_axis_cmd_tvalid, s_axis_cmd_tready, m_axis_soft_tvalid,
                       m_axis_soft_tready, m_axis_desc_tvalid, m_axis_desc_tready};
    if (!rst_n && rst_n_last) begin
      reset_fall_cycle <= cycle;
      $display("rst_n falls in cycle %0d at count %0d, stream clock %0d, %s %b%b %b%b %b%b",
               cycle, sample_count, stream_clock, "command, soft and desc valid and ready before",
               handshake_last[5], handshake_last[4], handshake_last[3], handshake_last[2],
               handshake_last[1], handshake_last[0]);
    end
    if (rst_n && !rst_n_last) reset_rise_cycle <= cycle;
  end

  assign frame_now = align_base < 0 ? 0 : (stream_clock - align_base) / longint'(NUM_CARRIERS);
  assign sample_count = frame_now + count_offset;
  assign count_shift = count_offset - (align_base < 0 ? 0 : align_base / longint'(NUM_CARRIERS));

  // events behind the statistics counters, counted at the ports since the last reset
  int accepted_at_reset;
  int stat_expected[6];

  initial begin
    accepted_at_reset = 0;
    foreach (stat_expected[k]) stat_expected[k] = 0;
  end

  always @(posedge clk) begin
    if (in_reset) begin
      accepted_at_reset <= commands_accepted;
      foreach (stat_expected[k]) stat_expected[k] <= 0;
    end else begin
      if (align_base >= 0 && s_axis_sample_tvalid
          && longint'(s_axis_sample_tuser) != (stream_clock - align_base) % longint'(NUM_CARRIERS))
        stat_expected[0] <= stat_expected[0] + 1;
      stat_expected[1] <= commands_accepted - accepted_at_reset + int'(s_axis_cmd_tvalid
                                                                       && s_axis_cmd_tready);
      if (m_axis_desc_tvalid && m_axis_desc_tready) begin
        case (m_axis_desc_tdata[`CNR_DESC_OUTCOME])
          `CNR_OUT_FOUND: stat_expected[2] <= stat_expected[2] + 1;
          `CNR_OUT_MISSED: stat_expected[3] <= stat_expected[3] + 1;
          `CNR_OUT_ABORTED: stat_expected[4] <= stat_expected[4] + 1;
          default: ;
        endcase
        if (m_axis_desc_tdata[`CNR_DESC_OVERFLOW]) stat_expected[5] <= stat_expected[5] + 1;
      end
    end
  end

  // checks
  logic closing = 1'b0;
  int   scoreboard_failures;
  logic scoreboard_idle;
  logic scoreboard_closed;
  int   bench_failures = 0;
  int   writes_open;
  int   reads_open;

  cnr_tb_scoreboard #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) scoreboard (
      .clk         (clk),
      .rst_n       (rst_n),
      .accepted    (commands_accepted),
      .shift_valid (shift_valid),
      .shift_index (shift_index),
      .shift_frames(shift_frames),
      .sample_count(sample_count),
      .soft_tvalid (m_axis_soft_tvalid),
      .soft_tready (m_axis_soft_tready),
      .soft_tdata  (m_axis_soft_tdata),
      .soft_tuser  (m_axis_soft_tuser),
      .soft_tlast  (m_axis_soft_tlast),
      .desc_tvalid (m_axis_desc_tvalid),
      .desc_tready (m_axis_desc_tready),
      .desc_tdata  (m_axis_desc_tdata),
      .closing     (closing),
      .failures    (scoreboard_failures),
      .idle        (scoreboard_idle),
      .closed      (scoreboard_closed)
  );

  int   stream_failures;
  logic stream_idle;
  logic stream_closed;

  cnr_tb_stream #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) stream_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .accepted    (commands_accepted),
      .sample_count(sample_count),
      .soft_tvalid (m_axis_soft_tvalid),
      .soft_tready (m_axis_soft_tready),
      .soft_tdata  (m_axis_soft_tdata),
      .soft_tuser  (m_axis_soft_tuser),
      .soft_tlast  (m_axis_soft_tlast),
      .desc_tvalid (m_axis_desc_tvalid),
      .desc_tready (m_axis_desc_tready),
      .desc_tdata  (m_axis_desc_tdata),
      .closing     (closing),
      .failures    (stream_failures),
      .idle        (stream_idle),
      .closed      (stream_closed)
  );

  cnr_tb_probe probe (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_count(sample_count),
      .cmd_tvalid  (s_axis_cmd_tvalid),
      .cmd_tready  (s_axis_cmd_tready),
      .cmd_tdata   (s_axis_cmd_tdata),
      .cmd_index   (commands_accepted),
      .desc_tvalid (m_axis_desc_tvalid),
      .desc_tready (m_axis_desc_tready),
      .desc_tdata  (m_axis_desc_tdata)
  );

  cnr_tb_axis_check #(
      .WIDTH(`CNR_SOFT_DATA_W + `CNR_SOFT_USER_W + 1),
      .NAME ("m_axis_soft")
  ) soft_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (m_axis_soft_tvalid),
      .tready (m_axis_soft_tready),
      .payload({m_axis_soft_tdata, m_axis_soft_tuser, m_axis_soft_tlast})
  );

  cnr_tb_axis_check #(
      .WIDTH(`CNR_DESC_W),
      .NAME ("m_axis_desc")
  ) desc_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (m_axis_desc_tvalid),
      .tready (m_axis_desc_tready),
      .payload(m_axis_desc_tdata)
  );

  cnr_tb_axis_check #(
      .WIDTH(2),
      .NAME ("s_axil b")
  ) write_response_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (s_axil_bvalid),
      .tready (s_axil_bready),
      .payload(s_axil_bresp)
  );

  cnr_tb_axis_check #(
      .WIDTH(`CNR_AXIL_DATA_W + 2),
      .NAME ("s_axil r")
  ) read_response_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .tvalid (s_axil_rvalid),
      .tready (s_axil_rready),
      .payload({s_axil_rdata, s_axil_rresp})
  );

  // bready and rready stay high and requests are counted from the handshakes, because a task
  // that cleared a flag and the next task that set it in the same time step were seen to leave
  // the flag cleared in Verilator
  initial begin
    writes_open = 0;
    reads_open  = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(s_axil_awvalid && s_axil_awready)
          - int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready)
          - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // no port takes a transfer while reset is asserted or in the cycle after
  ready_low_in_reset :
  assert property (@(posedge clk) in_reset |-> !s_axis_cmd_tready && !s_axil_awready
                   && !s_axil_wready && !s_axil_arready)
  else begin
    bench_failures++;
    $error("a ready is high in reset or in the first cycle after it");
  end

  response_requested :
  assert property (@(posedge clk) rst_n |-> (!s_axil_bvalid || writes_open > 0)
                   && (!s_axil_rvalid || reads_open > 0))
  else begin
    bench_failures++;
    $error("s_axil response without a request (bvalid %0d rvalid %0d)", s_axil_bvalid,
           s_axil_rvalid);
  end

  function automatic void bench_fail(string what, string stimulus, string expected, string seen);
    bench_failures++;
    $display("MISMATCH %s | stimulus %s | expected %s | seen %s", what, stimulus, expected, seen);
  endfunction

  // register access
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    bit address_pending;
    bit data_pending;
    address_pending = 1'b1;
    data_pending = 1'b1;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= addr;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    while (address_pending || data_pending) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        address_pending = 1'b0;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        data_pending = 1'b0;
        s_axil_wvalid <= 1'b0;
      end
    end
    while (!(s_axil_bvalid && s_axil_bready)) @(posedge clk);
    resp = s_axil_bresp;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
    s_axil_arvalid <= 1'b0;
    while (!(s_axil_rvalid && s_axil_rready)) @(posedge clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
  endtask

  task automatic write_checked(input logic [15:0] addr, input logic [31:0] data,
                               input logic [1:0] want);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != want)
      bench_fail("write response", $sformatf("write %h to %h", data, addr), $sformatf("%0d", want),
                 $sformatf("%0d", resp));
  endtask

  task automatic read_checked(input logic [15:0] addr, input logic [31:0] want,
                              input logic [31:0] mask, input logic [1:0] want_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp != want_resp || ((data ^ want) & mask) != 0)
      bench_fail("read", $sformatf("read %h", addr), $sformatf(
                 "%h mask %h resp %0d", want, mask, want_resp), $sformatf("%h resp %0d", data, resp
                 ));
  endtask

  task automatic check_identity();
    logic [31:0] params;
    params = 32'(NUM_CARRIERS) | (32'(MAX_PREAMBLE) << 8) | (32'(FF_TAPS) << 24);
    read_checked(AddrId, IdValue, 32'hFFFF_FFFF, RespOkay);
    read_checked(AddrParams, params, 32'h0F03_FFFF, RespOkay);
  endtask

  // one frame of slack, because the interface leaves open the clock at which the counter steps
  task automatic check_count();
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] low_resp;
    logic [1:0] high_resp;
    longint earliest;
    longint latest;
    longint count;
    earliest = sample_count;
    axil_read(AddrCountLo, low, low_resp);
    axil_read(AddrCountHi, high, high_resp);
    latest = sample_count;
    count  = longint'({high[15:0], low});
    if (low_resp != RespOkay || high_resp != RespOkay || high[31:16] != 0)
      bench_fail("sample counter read", "read COUNT_LO then COUNT_HI",
                 "responses 0, COUNT_HI[31:16] 0", $sformatf(
                 "responses %0d %0d, COUNT_HI %h", low_resp, high_resp, high));
    $display("count read %0d, bench count %0d..%0d", count, earliest, latest);
    if (count < earliest - 1 || count > latest + 1)
      bench_fail("sample counter", "read COUNT_LO then COUNT_HI", $sformatf(
                 "%0d..%0d", earliest - 1, latest + 1), $sformatf("%0d", count));
  endtask

  // the interface does not fix the cycle at which the bit changes, so a read that comes within
  // StatusMargin clocks of a clear or of the aligning beat cannot be decided and fails. The check
  // waits out the margin after the response to see a beat that follows the read
  localparam longint StatusMargin = 4;

  task automatic check_status(input string when);
    logic [31:0] data;
    logic [1:0] resp;
    longint first;
    longint last;
    logic expected;
    string undecided;
    first = cycle;
    axil_read(AddrStatus, data, resp);
    last = cycle + 1;
    repeat (int'(StatusMargin) + 1) @(posedge clk);
    undecided = "";
    if (realign_apply_cycle >= 0)
      undecided = $sformatf("realign request applied in cycle %0d has no response yet",
                            realign_apply_cycle);
    else if (align_clear_cycle >= first - StatusMargin)
      undecided = $sformatf("clear in cycle %0d", align_clear_cycle);
    else if (align_beat_cycle >= first - StatusMargin && align_beat_cycle <= last + StatusMargin)
      undecided = $sformatf("aligning beat in cycle %0d", align_beat_cycle);
    else if (align_beat_cycle >= 0 && align_beat_cycle < first && align_beat_slot_high)
      undecided = $sformatf("first beat after the clear, in cycle %0d, has a slot of %0d or more",
                            align_beat_cycle, NUM_CARRIERS);
    expected = align_beat_cycle >= 0 && align_beat_cycle < first;
    $display("STATUS read %s: %h, cycles %0d to %0d, clear %0d, aligning beat %0d", when, data,
             first, last, align_clear_cycle, align_beat_cycle);
    if (undecided != "")
      bench_fail("STATUS read undecided", $sformatf("read STATUS %s, cycles %0d to %0d", when,
                 first, last), $sformatf("read more than %0d clocks from a clear or aligning beat",
                 StatusMargin), undecided);
    else if (resp != RespOkay || data != {31'h0, expected})
      bench_fail("STATUS", $sformatf("read STATUS %s, cycles %0d to %0d, clear in cycle %0d",
                 when, first, last, align_clear_cycle), $sformatf("%h, response 0",
                 {31'h0, expected}), $sformatf("%h, response %0d", data, resp));
  endtask

  task automatic write_read(input logic [15:0] addr, input logic [31:0] data,
                            input logic [31:0] mask);
    logic [31:0] first_value;
    logic [31:0] meeting_value;
    logic [31:0] last_value;
    logic [ 1:0] first_resp;
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    logic [ 1:0] last_resp;
    axil_read(addr, first_value, first_resp);
    @(posedge clk);
    fork
      axil_write(addr, data, write_resp);
      axil_read(addr, meeting_value, read_resp);
    join
    if (write_taken_cycle != read_taken_cycle)
      bench_fail("write and read in one cycle", $sformatf("write %h and read of %h", data, addr),
                 "both taken in one cycle", $sformatf(
                 "write at cycle %0d, read at cycle %0d", write_taken_cycle, read_taken_cycle));
    axil_read(addr, last_value, last_resp);
    if (((meeting_value ^ first_value) & mask) != 0 || read_resp != RespOkay
        || write_resp != RespOkay)
      bench_fail("read meeting a write", $sformatf("write %h and read of %h", data, addr),
                 $sformatf("value before the write %h, responses 0 and 0", first_value & mask),
                 $sformatf("%h, responses %0d and %0d", meeting_value & mask, read_resp, write_resp
                 ));
    if (((last_value ^ data) & mask) != 0 || first_resp != RespOkay || last_resp != RespOkay)
      bench_fail("read after a write", $sformatf("write %h to %h", data, addr), $sformatf(
                 "%h", data & mask), $sformatf("%h", last_value & mask));
  endtask

  task automatic load_count(input longint value);
    write_checked(AddrLoadHi, 32'(value >> 32), RespOkay);
    write_checked(AddrLoadLo, value[31:0], RespOkay);
    load_value = value;
    load_frame = frame_now + 1;
  endtask

  // handshake clocks of register requests and of one watched command
  longint      write_taken_cycle;
  longint      write_taken_stream;
  longint      read_taken_cycle;
  int          watched_command = -1;
  longint      watched_command_cycle;
  longint      watched_offer_cycle;
  logic [15:0] load_high_written;

  initial load_high_written = '0;

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_taken_cycle  <= cycle;
      write_taken_stream <= stream_clock;
      if (s_axil_awaddr == AddrLoadHi) load_high_written <= s_axil_wdata[15:0];
    end
    if (s_axil_arvalid && s_axil_arready) read_taken_cycle <= cycle;
    if (s_axis_cmd_tvalid && s_axis_cmd_tready && commands_accepted == watched_command)
      watched_command_cycle <= cycle;
    if (commands.pending && commands_accepted == watched_command && watched_offer_cycle < 0)
      watched_offer_cycle <= cycle;
  end

  // the write is taken so that its apply cycle comes offset clocks after the cycle in which the
  // next command is accepted, which holds only while the command meets tready high
  task automatic write_with_command(input logic [15:0] addr, input logic [31:0] data,
                                    input logic [1:0] want, input int offset);
    longint offer;
    longint apply_frame;
    if (commands_accepted >= commands_total)
      $fatal(1, "bench: write_with_command after the last command");
    watched_command = commands_accepted;
    offer = commands.cmd_cycle[watched_command];
    if (stream_clock > offer - 2 + longint'(offset))
      $fatal(1, "bench: write_with_command at %0d is too late for command %0d offered at %0d",
             stream_clock, watched_command, offer);
    while (stream_clock < offer - 2 + longint'(offset)) @(posedge clk);
    write_checked(addr, data, want);
    apply_frame = (write_taken_stream + 1 - align_base) / longint'(NUM_CARRIERS);
    if (addr == AddrLoadLo && want == RespOkay) begin
      load_value = longint'({load_high_written, data});
      load_frame = apply_frame + 1;
    end
    while (commands_accepted <= watched_command) @(posedge clk);
    if (watched_command_cycle != write_taken_cycle + 1 - longint'(offset))
      bench_fail("write against a command", $sformatf(
                 "write %h to %h, command %0d", data, addr, watched_command), $sformatf(
                 "apply cycle %0d clocks after the command's handshake", offset), $sformatf(
                 "%0d clocks", write_taken_cycle + 1 - watched_command_cycle));
    watched_command = -1;
  endtask

  // the write is offered so that its apply cycle is the cycle in which the source presents line at
  // of the stream, which holds only while awready and wready are high
  task automatic write_apply(input longint at, input logic [15:0] addr, input logic [31:0] data,
                             input logic [1:0] want);
    while (stream_clock < at - 2) @(posedge clk);
    write_checked(addr, data, want);
    if (write_taken_stream + 1 != at)
      bench_fail("write apply cycle", $sformatf("write %h to %h", data, addr), $sformatf(
                 "apply cycle at stream line %0d", at), $sformatf(
                 "stream line %0d", write_taken_stream + 1));
  endtask

  // COUNT_LO is sampled in the apply cycle of LOAD_LO, so it must read the counter before the load
  task automatic load_and_count(input longint value);
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] write_resp;
    logic [1:0] low_resp;
    logic [1:0] high_resp;
    longint frame_before;
    longint count_before;
    longint count;
    longint skew;
    write_checked(AddrLoadHi, 32'(value >> 32), RespOkay);
    frame_before = frame_now;
    count_before = sample_count;
    fork
      axil_write(AddrLoadLo, value[31:0], write_resp);
      axil_read(AddrCountLo, low, low_resp);
    join
    skew = read_taken_cycle - write_taken_cycle;
    axil_read(AddrCountHi, high, high_resp);
    count = longint'({high[15:0], low});
    load_value = value;
    load_frame = frame_before + 1;
    $display("count read with a load %0d, bench count %0d", count, count_before);
    if (frame_now != frame_before || skew != 0)
      bench_fail("counter load with a COUNT_LO read", $sformatf("load %0d", value),
                 "LOAD_LO and COUNT_LO taken in one cycle, all in one frame", $sformatf(
                 "read taken %0d clocks after the write, frames %0d to %0d",
                 skew, frame_before, frame_now));
    if (write_resp != RespOkay || low_resp != RespOkay || high_resp != RespOkay
        || high[31:16] != 0)
      bench_fail("counter load with a COUNT_LO read", $sformatf("load %0d", value),
                 "responses 0, 0 and 0, COUNT_HI[31:16] 0", $sformatf(
                 "responses %0d, %0d and %0d, COUNT_HI %h", write_resp, low_resp, high_resp, high));
    if (count < count_before - 1 || count > count_before + 1)
      bench_fail("counter read in the apply cycle of a load", $sformatf("load %0d", value),
                 $sformatf("%0d..%0d", count_before - 1, count_before + 1), $sformatf(
                 "%0d", count));
  endtask

  // rst_n falls offset clocks after the cycle in which the next command is offered, which is its
  // handshake while tready is high. At offset 0 the command stays offered in the first reset cycle
  // and must be taken in the second cycle after rst_n rises
  task automatic reset_with_command(input int length, input int offset);
    longint offer;
    if (commands_accepted >= commands_total)
      $fatal(1, "bench: reset_with_command after the last command");
    if (length < 1 || offset < 0) $fatal(1, "bench: reset_with_command needs a length and offset");
    watched_command = commands_accepted;
    watched_offer_cycle = -1;
    offer = commands.cmd_cycle[watched_command];
    if (stream_clock > offer - 1 + longint'(offset))
      $fatal(1, "bench: reset_with_command at %0d is too late for command %0d offered at %0d",
             stream_clock, watched_command, offer);
    while (stream_clock < offer - 1 + longint'(offset)) @(posedge clk);
    rst_n <= 1'b0;
    cmd_offer_in_reset <= offset == 0;
    @(posedge clk);
    cmd_offer_in_reset <= 1'b0;
    repeat (length - 1) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (offset == 0) begin
      while (commands_accepted <= watched_command) @(posedge clk);
      if (reset_fall_cycle != watched_offer_cycle
          || watched_command_cycle != reset_rise_cycle + 1)
        bench_fail("reset against a command", $sformatf(
                   "reset of %0d clocks, command %0d", length, watched_command),
                   "reset from the offer cycle, handshake in the second cycle after it", $sformatf(
                   "offer at cycle %0d, reset %0d to %0d, handshake at %0d", watched_offer_cycle,
                   reset_fall_cycle, reset_rise_cycle, watched_command_cycle));
    end else if (commands_accepted <= watched_command
        || watched_command_cycle != watched_offer_cycle
        || reset_fall_cycle != watched_command_cycle + longint'(offset))
      bench_fail("reset against a command", $sformatf(
                 "reset of %0d clocks, command %0d", length, watched_command), $sformatf(
                 "handshake in the offer cycle, reset %0d clocks after it", offset), $sformatf(
                 "offer at cycle %0d, handshake at %0d, reset at %0d", watched_offer_cycle,
                 commands_accepted > watched_command ? watched_command_cycle : -1,
                 reset_fall_cycle));
    watched_command = -1;
  endtask

  // rst_n falls offset clocks after the cycle in which the write is taken, or at offset 0 in the
  // cycle in which it is offered, which must not take it. The write is withdrawn when rst_n falls
  // and gets no response
  task automatic reset_with_write(input int length, input logic [15:0] addr,
                                  input logic [31:0] data, input int offset);
    bit taken;
    if (length < 1 || offset < 0) $fatal(1, "bench: reset_with_write needs a length and offset");
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= addr;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    if (offset == 0) rst_n <= 1'b0;
    @(posedge clk);
    taken = s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    if (offset > 0) begin
      repeat (offset - 1) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
    end
    repeat (length - 1) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (taken != (offset > 0)
        || (offset > 0 && reset_fall_cycle != write_taken_cycle + longint'(offset)))
      bench_fail("reset against a register write", $sformatf(
                 "write %h to %h, reset of %0d clocks", data, addr, length), offset == 0 ?
                 "write not taken in the first reset cycle" : $sformatf(
                 "write taken, reset %0d clocks after it", offset), $sformatf(
                 "taken %0d at cycle %0d, reset at %0d", taken, write_taken_cycle,
                 reset_fall_cycle));
  endtask

  // valids rise together with rst_n, so every port is offered a transfer in the first cycle, and
  // takes it in the second
  task automatic apply_reset(input int length, input bit touch);
    logic [31:0] data;
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    logic [ 3:0] first_readies;
    logic [ 3:0] readies;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    if (touch) begin
      soft_ready_percent = 100;
      desc_ready_percent = 100;
      fork
        axil_read(AddrId, data, read_resp);
        axil_write(AddrLoadHi, 32'h0, write_resp);
        begin
          @(posedge clk);
          first_readies = {s_axis_cmd_tready, s_axil_awready, s_axil_wready, s_axil_arready};
          @(posedge clk);
          readies = {s_axis_cmd_tready, s_axil_awready, s_axil_wready, s_axil_arready};
          if (first_readies != 4'h0 || readies != 4'hF)
            bench_fail("ready in the first two cycles after reset", $sformatf(
                       "reset of %0d cycles", length), "cmd, aw, w, ar ready 0000, then 1111",
                       $sformatf("%b, then %b", first_readies, readies));
        end
      join
      if (data != IdValue || read_resp != RespOkay || write_resp != RespOkay)
        bench_fail("access offered in the first cycle after reset", "read ID, write LOAD_HI", $sformatf(
                   "%h, responses 0 and 0", IdValue), $sformatf(
                   "%h, responses %0d and %0d", data, read_resp, write_resp));
    end
  endtask

  task automatic load_registers(input string path);
    int fd;
    string line;
    logic [31:0] addr;
    logic [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "bench: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h %h", addr, data) != 2 || addr[31:16] != 0)
        $fatal(1, "bench: unreadable register line %s", line);
      write_checked(addr[15:0], data, RespOkay);
    end
    $fclose(fd);
  endtask

  string regs_path;

  // $sscanf in Verilator returns -1 instead of the number of matched items when the line holds
  // fewer items than the format, so optional fields are counted from the words of the line. White
  // space is matched by its codes, because the simulator takes "\r" in a literal as the letter r
  function automatic int word_count(string line);
    int count;
    bit in_word;
    byte code;
    count = 0;
    in_word = 1'b0;
    for (int k = 0; k < line.len(); k++) begin
      code = line[k];
      if (code == 8'h20 || code == 8'h09 || code == 8'h0a || code == 8'h0d) in_word = 1'b0;
      else if (!in_word) begin
        in_word = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  // a stalled command stream holds tvalid high with tready low for this many clocks
  localparam int BlockedClocks = 64;

  task automatic wait_cmd_blocked(input longint timeout);
    longint waited;
    int run_length;
    waited = 0;
    run_length = 0;
    while (run_length < BlockedClocks && waited < timeout) begin
      @(posedge clk);
      waited++;
      run_length = (s_axis_cmd_tvalid && !s_axis_cmd_tready) ? run_length + 1 : 0;
    end
    if (run_length < BlockedClocks)
      bench_fail("command stream stall", $sformatf("wait of %0d clocks", timeout), $sformatf(
                 "tvalid high and tready low for %0d clocks", BlockedClocks), "no stall");
    else $display("command stream stalled at stream clock %0d", stream_clock);
  endtask

  // timed events on the stream clock
  task automatic run_events(input string path);
    int fd;
    string line;
    string word;
    string option;
    longint at;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    longint value;
    int fields;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "bench: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %s", at, word) != 2) $fatal(1, "bench: unreadable event %s", line);
      // a write_apply starts early enough for its apply cycle to fall on line at
      while (stream_clock < (word == "write_apply" ? at - 2 : at)) @(posedge clk);
      case (word)
        "write": begin
          void'($sscanf(line, "%d %s %h %h %h", at, word, a, b, c));
          fields = word_count(line);
          if (fields < 4) $fatal(1, "bench: write needs an address and data: %s", line);
          write_checked(a[15:0], b, fields == 5 ? c[1:0] : RespOkay);
        end
        "write_read": begin
          void'($sscanf(line, "%d %s %h %h %h", at, word, a, b, c));
          fields = word_count(line);
          if (fields < 4) $fatal(1, "bench: write_read needs an address and data: %s", line);
          write_read(a[15:0], b, fields == 5 ? c : 32'hFFFF_FFFF);
        end
        "read": begin
          void'($sscanf(line, "%d %s %h %h %h", at, word, a, b, c));
          fields = word_count(line);
          if (fields < 3) $fatal(1, "bench: read needs an address: %s", line);
          read_checked(a[15:0], b, fields >= 4 ? (fields == 5 ? c : 32'hFFFF_FFFF) : 32'h0,
                       RespOkay);
        end
        "soft_ready": begin
          if ($sscanf(line, "%d %s %d", at, word, soft_ready_percent) != 3)
            $fatal(1, "bench: soft_ready needs a percentage: %s", line);
        end
        "desc_ready": begin
          if ($sscanf(line, "%d %s %d", at, word, desc_ready_percent) != 3)
            $fatal(1, "bench: desc_ready needs a percentage: %s", line);
        end
        "reset": begin
          void'($sscanf(line, "%d %s %d %s", at, word, a, option));
          fields = word_count(line);
          if (fields < 3) $fatal(1, "bench: reset needs a length: %s", line);
          apply_reset(int'(a), fields == 4 && option == "touch");
          // reset clears the preamble tables and carrier settings, so software writes them again
          load_registers(regs_path);
        end
        "reset_with_command": begin
          if ($sscanf(line, "%d %s %d %d", at, word, a, value) != 4)
            $fatal(1, "bench: reset_with_command needs a length and an offset: %s", line);
          reset_with_command(int'(a), int'(value));
          load_registers(regs_path);
        end
        "reset_with_write": begin
          void'($sscanf(line, "%d %s %d %h %h %d", at, word, a, b, c, value));
          if (word_count(line) != 6)
            $fatal(1, "bench: reset_with_write needs a length, address, data and offset: %s",
                   line);
          reset_with_write(int'(a), b[15:0], c, int'(value));
          load_registers(regs_path);
        end
        "wait_cmd_blocked": begin
          if ($sscanf(line, "%d %s %d", at, word, value) != 3)
            $fatal(1, "bench: wait_cmd_blocked needs a limit in clocks: %s", line);
          wait_cmd_blocked(value);
        end
        "count": check_count();
        "status": check_status($sformatf("at stream line %0d", at));
        "load": begin
          if ($sscanf(line, "%d %s %d", at, word, value) != 3)
            $fatal(1, "bench: load needs a value: %s", line);
          load_count(value);
        end
        "write_with_command": begin
          void'($sscanf(line, "%d %s %h %h %h %d", at, word, a, b, c, value));
          if (word_count(line) != 6)
            $fatal(1, "bench: write_with_command needs an address, data, response and offset: %s",
                   line);
          write_with_command(a[15:0], b, c[1:0], int'(value));
        end
        "write_apply": begin
          void'($sscanf(line, "%d %s %h %h %h", at, word, a, b, c));
          fields = word_count(line);
          if (fields < 4) $fatal(1, "bench: write_apply needs an address and data: %s", line);
          write_apply(at, a[15:0], b, fields == 5 ? c[1:0] : RespOkay);
        end
        "load_read": begin
          if ($sscanf(line, "%d %s %d", at, word, value) != 3)
            $fatal(1, "bench: load_read needs a value: %s", line);
          load_and_count(value);
        end
        default: $fatal(1, "bench: unknown event %s", word);
      endcase
    end
    $fclose(fd);
  endtask

  string  test_name;
  longint max_cycles;

  // run once the streams are quiet, so no counter moves during the reads
  task automatic check_statistics();
    string names[6];
    logic [31:0] value;
    logic [1:0] resp;
    names = '{
        "STAT_DROPS",
        "STAT_COMMANDS",
        "STAT_FOUND",
        "STAT_MISSED",
        "STAT_ABORTED",
        "STAT_OVERFLOWS"
    };
    for (int k = 0; k < 6; k++) begin
      axil_read(AddrStatDrops + 16'(4 * k), value, resp);
      if (resp != RespOkay || value != 32'(stat_expected[k]))
        bench_fail("statistics counter", $sformatf("read %s", names[k]), $sformatf(
                   "%0d, response 0", stat_expected[k]), $sformatf("%0d, response %0d", value, resp
                   ));
    end
  endtask

  task automatic finish_test(input string reason);
    int total;
    string diagnosis;
    diagnosis = "";
    closing <= 1'b1;
    while (!scoreboard_closed || !stream_closed) @(posedge clk);
    total = scoreboard_failures + stream_failures + bench_failures + soft_check.failures + desc_check.failures
        + write_response_check.failures + read_response_check.failures;
    // a failing test ends with $finish too, because $fatal stops Verilator before it writes the
    // coverage data. The runner takes the verdict from the result line, never the exit status
    if (scoreboard.explained + scoreboard.unexplained != 0)
      diagnosis = $sformatf(" (%0d against the model in bursts with a differing decision, %0d %s)",
                            scoreboard.explained, scoreboard.unexplained,
                            "that no differing decision explains");
    if (reason != "")
      $display("FAIL %s: %s, %0d mismatches%s", test_name, reason, total, diagnosis);
    else if (total != 0) $display("FAIL %s: %0d mismatches%s", test_name, total, diagnosis);
    else $display("PASS %s", test_name);
    $finish;
  endtask

  initial begin : watchdog
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    wait (cycle >= max_cycles);
    finish_test($sformatf(
                "timeout after %0d cycles (%0d of %0d commands taken, stream clock %0d)",
                max_cycles,
                commands_accepted,
                commands_total,
                stream_clock
                ));
  end

  initial begin : main
    string events_path;
    int reset_cycles;
    int drain_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top";
    if (!$value$plusargs("regs=%s", regs_path)) $fatal(1, "bench: +regs=FILE missing");
    if (!$value$plusargs("events=%s", events_path)) $fatal(1, "bench: +events=FILE missing");
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("drain_cycles=%d", drain_cycles)) drain_cycles = 4000;

    rst_n = 1'b0;
    soft_ready_percent = 100;
    desc_ready_percent = 100;
    apply_reset(reset_cycles, 1'b1);
    if (!$value$plusargs("soft_ready=%d", soft_ready_percent)) soft_ready_percent = 100;
    if (!$value$plusargs("desc_ready=%d", desc_ready_percent)) desc_ready_percent = 100;
    check_identity();
    check_status("before the stream");
    load_registers(regs_path);
    run <= 1'b1;
    run_events(events_path);

    wait (source_done && commands_done && scoreboard_idle && stream_idle);
    repeat (drain_cycles) @(posedge clk);
    check_statistics();
    check_status("after the drain");
    finish_test("");
  end

endmodule
