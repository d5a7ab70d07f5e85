`include "cnr_ldpc_defs.vh"

module tb_ldpc #(
    parameter int NUM_CARRIERS = 32,
    parameter int NUM_ENGINES = 2,
    parameter int CMD_DEPTH = 16
);

  localparam int MaxCarrierField = 256;
  localparam int BeatCarriers = 64;
  localparam int SourceFifoSymbols = 64;
  localparam int SymbolCycles = 64;
  localparam int RegTimeout = 1000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic clk;
  logic rst_n;

  // 600 MHz nominal
  initial clk = 1'b0;
  always #0.833 clk = !clk;

  // dut ports
  logic                                   s_axis_soft_tvalid;
  logic                                   s_axis_soft_tready;
  logic [    `CNR_LDPC_SOFT_DATA_W-1:0]   s_axis_soft_tdata;
  logic [    `CNR_LDPC_SOFT_USER_W-1:0]   s_axis_soft_tuser;
  logic                                   s_axis_soft_tlast;
  logic                                   s_axis_cmd_tvalid;
  logic                                   s_axis_cmd_tready;
  logic [          `CNR_LDPC_CMD_W-1:0]   s_axis_cmd_tdata;
  logic                                   m_axis_status_tvalid;
  logic                                   m_axis_status_tready;
  logic [       `CNR_LDPC_STATUS_W-1:0]   m_axis_status_tdata;
  logic                                   m_axis_data_tvalid;
  logic                                   m_axis_data_tready;
  logic [         `CNR_LDPC_DATA_W-1:0]   m_axis_data_tdata;
  logic [         `CNR_LDPC_KEEP_W-1:0]   m_axis_data_tkeep;
  logic [    `CNR_LDPC_DATA_USER_W-1:0]   m_axis_data_tuser;
  logic                                   m_axis_data_tlast;
  logic                                   s_axil_awvalid = 1'b0;
  logic                                   s_axil_awready;
  logic [    `CNR_LDPC_AXIL_ADDR_W-1:0]   s_axil_awaddr = '0;
  logic                                   s_axil_wvalid = 1'b0;
  logic                                   s_axil_wready;
  logic [    `CNR_LDPC_AXIL_DATA_W-1:0]   s_axil_wdata = '0;
  logic [                        3:0]     s_axil_wstrb = '0;
  logic                                   s_axil_bvalid;
  logic                                   s_axil_bready = 1'b1;
  logic [                        1:0]     s_axil_bresp;
  logic                                   s_axil_arvalid = 1'b0;
  logic                                   s_axil_arready;
  logic [    `CNR_LDPC_AXIL_ADDR_W-1:0]   s_axil_araddr = '0;
  logic                                   s_axil_rvalid;
  logic                                   s_axil_rready = 1'b1;
  logic [    `CNR_LDPC_AXIL_DATA_W-1:0]   s_axil_rdata;
  logic [                        1:0]     s_axil_rresp;

  cnr_ldpc #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_ENGINES (NUM_ENGINES),
      .CMD_DEPTH   (CMD_DEPTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_soft_tvalid  (s_axis_soft_tvalid),
      .s_axis_soft_tready  (s_axis_soft_tready),
      .s_axis_soft_tdata   (s_axis_soft_tdata),
      .s_axis_soft_tuser   (s_axis_soft_tuser),
      .s_axis_soft_tlast   (s_axis_soft_tlast),
      .s_axis_cmd_tvalid   (s_axis_cmd_tvalid),
      .s_axis_cmd_tready   (s_axis_cmd_tready),
      .s_axis_cmd_tdata    (s_axis_cmd_tdata),
      .m_axis_status_tvalid(m_axis_status_tvalid),
      .m_axis_status_tready(m_axis_status_tready),
      .m_axis_status_tdata (m_axis_status_tdata),
      .m_axis_data_tvalid  (m_axis_data_tvalid),
      .m_axis_data_tready  (m_axis_data_tready),
      .m_axis_data_tdata   (m_axis_data_tdata),
      .m_axis_data_tkeep   (m_axis_data_tkeep),
      .m_axis_data_tuser   (m_axis_data_tuser),
      .m_axis_data_tlast   (m_axis_data_tlast),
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

  // settings
  string test_name;
  string stim_file;
  string expect_file;
  string counters_file;
  string outdir;
  int unsigned seed = 1;
  longint max_cycles = 2_000_000;
  int progress_cycles = 50_000;
  int soft_period = 1;
  int soft_valid_pct = 100;
  int cmd_valid_pct = 100;
  int status_ready_pct = 100;
  int data_ready_pct = 100;
  int status_stall_every = 0;
  int status_stall_len = 0;
  int data_stall_every = 0;
  int data_stall_len = 0;
  int data_after_status = 0;
  int throughput = 0;
  int latency_check = 0;
  int reset_cycles = 8;
  int quiet_cycles = 400;

  // random numbers of the bench, independent of the simulator's own generator
  int unsigned rand_state;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic bit chance(int percent);
    return (next_random() % 100) < percent;
  endfunction

  // failures
  int errors = 0;
  int reported = 0;
  int fd_log;

  function automatic void fail(string text);
    errors++;
    if (reported < 40 || text.substr(0, 7) == "watchdo" || text.substr(0, 7) == "no tran") begin
      $display("ERROR %0t: %s", $time, text);
      reported++;
    end
    if (fd_log != 0) $fdisplay(fd_log, "ERROR cycle %0d: %s", cycle, text);
  endfunction

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // stimulus
  typedef struct packed {
    logic [63:0] word;
    int          gate;
    int          segment;
  } command_t;

  typedef struct packed {
    logic [15:0] data;
    logic [24:0] user;
    logic        last;
    int          gate;
    int          segment;
  } beat_t;

  typedef struct packed {
    byte          kind;
    logic [15:0]  address;
    logic [31:0]  value;
    int           accepted;
    int           statuses;
  } barrier_t;

  command_t commands[$];
  beat_t beats[BeatCarriers][$];
  barrier_t barriers[$];
  int seg_commands[$];
  int seg_beats[$];
  int segment = 0;

  // expected outputs, per epoch and carrier
  typedef struct packed {
    logic [63:0] status;
    int          first;
    int          count;
  } expect_t;

  int epoch_cut[$];
  int epoch_first[$];
  int epoch_count[$];
  expect_t expect_list[$];
  logic [71:0] expect_data[$];
  expect_t expected[MaxCarrierField][$];
  int epoch = 0;
  int epoch_left = 0;
  longint total_expected = 0;
  longint counters[7];

  // what has been taken
  int cmd_taken[MaxCarrierField];
  int beat_taken[BeatCarriers];
  int seg_cmd_taken = 0;
  int seg_beat_taken = 0;
  int cmd_next = 0;
  longint statuses_seen = 0;
  longint epoch_statuses = 0;
  longint data_beats_seen = 0;
  longint last_progress = 0;
  bit streams_enabled = 1'b0;

  task automatic read_stimulus();
    int fd;
    string kind;
    logic [63:0] word;
    int carrier;
    int data;
    int user;
    int last;
    int gate;
    int address;
    int value;
    int accepted;
    int statuses;
    int count;
    int dummy;
    fd = $fopen(stim_file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", stim_file));
      return;
    end
    seg_commands.push_back(0);
    seg_beats.push_back(0);
    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "c") begin
        dummy = $fscanf(fd, "%h %d", word, gate);
        commands.push_back('{word: word, gate: gate, segment: segment});
        seg_commands[segment]++;
      end else if (kind == "b") begin
        dummy = $fscanf(fd, "%h %h %h %d", data, user, last, gate);
        carrier = user & 32'h3F;
        beats[carrier].push_back('{data: data[15:0], user: user[24:0], last: last[0], gate: gate,
                                   segment: segment});
        seg_beats[segment]++;
      end else if (kind == "w" || kind == "r" || kind == "i") begin
        address = 0;
        value = 0;
        accepted = 0;
        statuses = 0;
        if (kind == "w") dummy = $fscanf(fd, "%h %h %d", address, value, accepted);
        if (kind == "i") dummy = $fscanf(fd, "%d", statuses);
        barriers.push_back('{kind: kind.getc(0), address: address[15:0], value: value, accepted: accepted,
                             statuses: statuses});
        segment++;
        seg_commands.push_back(0);
        seg_beats.push_back(0);
      end else begin
        fail($sformatf("stimulus file: unknown event %s", kind));
        break;
      end
    end
    $fclose(fd);
    segment = 0;
    count = 0;
    foreach (beats[c]) count += beats[c].size();
    $display("stimulus: %0d commands, %0d beats, %0d barriers", commands.size(), count, barriers.size());
  endtask

  task automatic read_expected();
    int fd;
    string kind;
    int cut;
    int count;
    int carrier;
    logic [63:0] word;
    int ndata;
    logic [63:0] data;
    int keep;
    int dummy;
    fd = $fopen(expect_file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", expect_file));
      return;
    end
    while ($fscanf(fd, "%s", kind) == 1) begin
      if (kind == "e") begin
        dummy = $fscanf(fd, "%d %d", cut, count);
        epoch_cut.push_back(cut);
        epoch_first.push_back(expect_list.size());
        epoch_count.push_back(count);
      end else if (kind == "s") begin
        dummy = $fscanf(fd, "%d %h %d", carrier, word, ndata);
        expect_list.push_back('{status: word, first: expect_data.size(), count: ndata});
      end else if (kind == "d") begin
        dummy = $fscanf(fd, "%h %h", data, keep);
        expect_data.push_back({keep[7:0], data});
      end else begin
        fail($sformatf("expected file: unknown entry %s", kind));
        break;
      end
    end
    $fclose(fd);
    fd = $fopen(counters_file, "r");
    if (fd == 0) fail($sformatf("cannot open %s", counters_file));
    else begin
      for (int k = 0; k < 7; k++) dummy = $fscanf(fd, "%h", counters[k]);
      $fclose(fd);
    end
  endtask

  task automatic load_epoch(int number);
    for (int c = 0; c < MaxCarrierField; c++) expected[c].delete();
    epoch_left = 0;
    if (number >= epoch_cut.size()) return;
    for (int k = epoch_first[number]; k < epoch_first[number] + epoch_count[number]; k++) begin
      expected[int'(expect_list[k].status[7:0])].push_back(expect_list[k]);
      epoch_left++;
    end
    total_expected += epoch_left;
  endtask

  // command driver
  logic [63:0] cmd_word;
  always @(posedge clk) begin
    if (!rst_n || !streams_enabled) begin
      s_axis_cmd_tvalid <= 1'b0;
    end else begin
      if (s_axis_cmd_tvalid && s_axis_cmd_tready) begin
        cmd_taken[int'(s_axis_cmd_tdata[7:0])]++;
        seg_cmd_taken++;
        cmd_next++;
        last_progress = cycle;
        if (fd_log != 0) $fdisplay(fd_log, "%0d cmd %016h", cycle, s_axis_cmd_tdata);
      end
      if (!s_axis_cmd_tvalid || s_axis_cmd_tready) begin
        s_axis_cmd_tvalid <= 1'b0;
        if (cmd_next < commands.size() && commands[cmd_next].segment == segment
            && chance(cmd_valid_pct)) begin
          cmd_word = commands[cmd_next].word;
          if (cmd_word[7:0] >= BeatCarriers || beat_taken[int'(cmd_word[5:0])] >= commands[cmd_next].gate)
          begin
            s_axis_cmd_tvalid <= 1'b1;
            s_axis_cmd_tdata  <= cmd_word;
          end
        end
      end
    end
  end

  // soft source with per-carrier pacing and, for the throughput test, 64-symbol source fifos
  longint next_slot[BeatCarriers];
  int fifo_level[BeatCarriers];
  int fifo_peak = 0;
  int fifo_peak_carrier = 0;
  longint symbol_clock = 0;
  int source_carrier;
  int rr_start = 0;
  longint tlast_cycle[MaxCarrierField];
  bit flat_out;

  function automatic bit beat_ready(int carrier, int count_before);
    if (beats[carrier].size() == 0) return 1'b0;
    if (beats[carrier][0].segment != segment) return 1'b0;
    if (cmd_taken[carrier] < beats[carrier][0].gate) return 1'b0;
    if (throughput != 0) return fifo_level[carrier] > 0;
    return cycle >= next_slot[carrier];
  endfunction

  always @(posedge clk) begin
    int chosen;
    int carrier;
    if (!rst_n || !streams_enabled) begin
      s_axis_soft_tvalid <= 1'b0;
      symbol_clock = 0;
    end else begin
      // source fifos fill in step, one symbol per carrier every 64 cycles
      if (throughput != 0) begin
        if (symbol_clock == 0) begin
          for (int c = 0; c < BeatCarriers; c++) begin
            if (fifo_level[c] < beats[c].size() && beats[c][fifo_level[c]].segment == segment) begin
              fifo_level[c]++;
              if (fifo_level[c] > fifo_peak) begin
                fifo_peak = fifo_level[c];
                fifo_peak_carrier = c;
              end
              if (fifo_level[c] > SourceFifoSymbols)
                fail($sformatf("carrier %0d: source fifo of %0d symbols overflows at cycle %0d",
                               c, SourceFifoSymbols, cycle));
            end
          end
        end
        symbol_clock = (symbol_clock + 1) % SymbolCycles;
      end

      if (s_axis_soft_tvalid && s_axis_soft_tready) begin
        carrier = int'(s_axis_soft_tuser[5:0]);
        void'(beats[carrier].pop_front());
        beat_taken[carrier]++;
        seg_beat_taken++;
        if (throughput != 0) fifo_level[carrier]--;
        next_slot[carrier] = cycle + soft_period;
        if (s_axis_soft_tlast) tlast_cycle[carrier] = cycle;
        if (fd_log != 0) $fdisplay(fd_log, "%0d beat %04h %07h %0d", cycle, s_axis_soft_tdata, s_axis_soft_tuser,
                                   s_axis_soft_tlast);
        last_progress = cycle;
      end
      if (!s_axis_soft_tvalid || s_axis_soft_tready) begin
        s_axis_soft_tvalid <= 1'b0;
        chosen = -1;
        if (throughput != 0 || chance(soft_valid_pct)) begin
          rr_start = (throughput != 0) ? (rr_start + 1) % BeatCarriers : int'(next_random() % BeatCarriers);
          for (int k = 0; k < BeatCarriers; k++) begin
            carrier = (rr_start + k) % BeatCarriers;
            if (chosen < 0 && beat_ready(carrier, 0)) chosen = carrier;
          end
        end
        if (chosen >= 0) begin
          s_axis_soft_tvalid <= 1'b1;
          s_axis_soft_tdata  <= beats[chosen][0].data;
          s_axis_soft_tuser  <= beats[chosen][0].user;
          s_axis_soft_tlast  <= beats[chosen][0].last;
        end
      end
    end
  end

  // sinks
  function automatic bit stalled(int every, int length);
    if (every == 0) return 1'b0;
    return (cycle % every) < length;
  endfunction

  typedef struct packed {
    int          carrier;
    int          first;
    int          count;
    int          taken;
    logic [63:0] status;
  } packet_t;

  packet_t packets[$];
  longint latency_max = 0;
  logic [63:0] latency_status = '0;
  int latency_bound;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_status_tready <= 1'b0;
      m_axis_data_tready   <= 1'b0;
    end else begin
      m_axis_status_tready <= chance(status_ready_pct) && !stalled(status_stall_every, status_stall_len);
      m_axis_data_tready <= chance(data_ready_pct) && !stalled(data_stall_every, data_stall_len)
          && (data_after_status == 0 || packets.size() > 0);
    end
  end

  function automatic string describe(logic [63:0] word);
    return $sformatf("carrier %0d tag %04h index %0d last %0d code %0d mod %0d outcome %0d trunc %0d iter %0d erasures %0d",
                     word[7:0], word[23:8], word[28:24], word[29], word[33:30], word[35:34], word[38:36],
                     word[39], word[44:40], word[59:48]);
  endfunction

  always @(posedge clk) begin
    int carrier;
    expect_t head;
    logic [71:0] want;
    if (rst_n && m_axis_status_tvalid && m_axis_status_tready) begin
      carrier = int'(m_axis_status_tdata[7:0]);
      statuses_seen++;
      epoch_statuses++;
      last_progress = cycle;
      if (fd_log != 0) $fdisplay(fd_log, "%0d status %016h", cycle, m_axis_status_tdata);
      if (expected[carrier].size() == 0) begin
        fail($sformatf("unexpected status beat (%s)", describe(m_axis_status_tdata)));
      end else begin
        head = expected[carrier].pop_front();
        epoch_left--;
        if (head.status !== m_axis_status_tdata)
          fail($sformatf("carrier %0d status mismatch: expected %016h (%s), seen %016h (%s)", carrier,
                         head.status, describe(head.status), m_axis_status_tdata, describe(
                         m_axis_status_tdata)));
        if (head.count > 0)
          packets.push_back('{carrier: carrier, first: head.first, count: head.count, taken: 0,
                              status: head.status});
        // latency from the beat that completed the codeword
        if (m_axis_status_tdata[38:36] <= 3'd1 && m_axis_status_tdata[29]) begin
          if (cycle - tlast_cycle[carrier] > latency_max) begin
            latency_max = cycle - tlast_cycle[carrier];
            latency_status = m_axis_status_tdata;
          end
          if (latency_check != 0 && cycle - tlast_cycle[carrier] > latency_bound)
            fail($sformatf("latency %0d cycles past the bound of %0d (%s)", cycle - tlast_cycle[carrier],
                           latency_bound, describe(m_axis_status_tdata)));
        end
      end
    end

    if (rst_n && m_axis_data_tvalid && m_axis_data_tready) begin
      data_beats_seen++;
      if (fd_log != 0)
        $fdisplay(fd_log, "%0d data %016h %02h %0d %0d", cycle, m_axis_data_tdata, m_axis_data_tkeep,
                  m_axis_data_tuser, m_axis_data_tlast);
      last_progress = cycle;
      if (packets.size() == 0) begin
        fail($sformatf("data beat %016h (carrier %0d) without a status beat before it", m_axis_data_tdata,
                       m_axis_data_tuser));
      end else begin
        want = expect_data[packets[0].first+packets[0].taken];
        if (m_axis_data_tdata !== want[63:0] || m_axis_data_tkeep !== want[71:64])
          fail($sformatf("carrier %0d tag %04h index %0d data beat %0d: expected %016h keep %02h, seen %016h keep %02h",
                         packets[0].carrier, packets[0].status[23:8], packets[0].status[28:24],
                         packets[0].taken, want[63:0], want[71:64], m_axis_data_tdata, m_axis_data_tkeep));
        if (packets[0].taken + 1 < packets[0].count && m_axis_data_tkeep !== 8'hFF)
          fail($sformatf("carrier %0d: tkeep %02h before the last beat", packets[0].carrier,
                         m_axis_data_tkeep));
        if (int'(m_axis_data_tuser) != packets[0].carrier)
          fail($sformatf("data tuser %0d, expected carrier %0d", m_axis_data_tuser, packets[0].carrier));
        if (m_axis_data_tlast !== (packets[0].taken + 1 == packets[0].count))
          fail($sformatf("carrier %0d tag %04h: tlast %0d at data beat %0d of %0d", packets[0].carrier,
                         packets[0].status[23:8], m_axis_data_tlast, packets[0].taken, packets[0].count));
        packets[0].taken++;
        if (packets[0].taken == packets[0].count || m_axis_data_tlast) void'(packets.pop_front());
      end
    end
  end

  // register port trace
  int axil_trace = 0;
  always @(negedge clk) begin
    if (axil_trace != 0 && fd_log != 0 && (s_axil_arvalid || s_axil_rvalid || s_axil_awvalid || s_axil_bvalid
                                            || s_axil_rready || s_axil_bready))
      $fdisplay(fd_log, "%0d axil aw %0d/%0d %04h w %0d/%0d b %0d/%0d ar %0d/%0d %04h r %0d/%0d %08h %0d", cycle,
                s_axil_awvalid, s_axil_awready, s_axil_awaddr, s_axil_wvalid, s_axil_wready, s_axil_bvalid,
                s_axil_bready, s_axil_arvalid, s_axil_arready, s_axil_araddr, s_axil_rvalid, s_axil_rready,
                s_axil_rdata, s_axil_rresp);
  end

  // port rules
  logic [63:0] status_hold;
  logic [80:0] data_hold;
  logic status_stall;
  logic data_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_axis_soft_tready !== 1'b0 || s_axis_cmd_tready !== 1'b0 || m_axis_status_tvalid !== 1'b0
          || m_axis_data_tvalid !== 1'b0 || s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0
          || s_axil_arready !== 1'b0 || s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
        fail("a ready or valid is high while rst_n is low");
      status_stall <= 1'b0;
      data_stall   <= 1'b0;
    end else begin
      if ($isunknown(
              {s_axis_soft_tready, s_axis_cmd_tready, m_axis_status_tvalid, m_axis_data_tvalid}
          ))
        fail("a ready or valid is unknown out of reset");
      if (m_axis_status_tvalid && $isunknown(m_axis_status_tdata)) fail("status word unknown while valid");
      if (m_axis_data_tvalid && $isunknown({m_axis_data_tdata, m_axis_data_tkeep, m_axis_data_tuser,
                                            m_axis_data_tlast}))
        fail("data beat unknown while valid");
      if (status_stall && (!m_axis_status_tvalid || m_axis_status_tdata !== status_hold))
        fail("status beat dropped or changed while stalled");
      if (data_stall && (!m_axis_data_tvalid || {m_axis_data_tdata, m_axis_data_tkeep, m_axis_data_tuser,
                                                  m_axis_data_tlast} !== data_hold))
        fail($sformatf("data beat dropped or changed while stalled: held %016h keep %02h user %0d last %0d, now valid %0d %016h keep %02h user %0d last %0d",
                       data_hold[80:17], data_hold[16:9], data_hold[8:1], data_hold[0], m_axis_data_tvalid,
                       m_axis_data_tdata, m_axis_data_tkeep, m_axis_data_tuser, m_axis_data_tlast));
      status_stall <= m_axis_status_tvalid && !m_axis_status_tready;
      status_hold  <= m_axis_status_tdata;
      data_stall   <= m_axis_data_tvalid && !m_axis_data_tready;
      data_hold    <= {m_axis_data_tdata, m_axis_data_tkeep, m_axis_data_tuser, m_axis_data_tlast};
    end
  end

  // register port, driven after the rising edge and sampled at the falling edge. The response readies stay
  // high, because a ready dropped at the end of one access and raised at the start of the next in the same
  // time step was seen to stay low in Verilator.
  task automatic reg_write(input logic [15:0] address, input logic [31:0] value, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int waited;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= value;
    s_axil_wstrb   <= 4'hF;
    s_axil_bready  <= 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    waited = 0;
    while (!(aw_done && w_done) && waited < RegTimeout) begin
      waited++;
      @(negedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      @(posedge clk);
      if (aw_done) s_axil_awvalid <= 1'b0;
      if (w_done) s_axil_wvalid <= 1'b0;
    end
    if (!(aw_done && w_done)) fail($sformatf("write of %08h to %04h not taken in %0d cycles (awready %0d wready %0d)",
                                             value, address, RegTimeout, s_axil_awready, s_axil_wready));
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!s_axil_bvalid && waited < RegTimeout);
    if (!s_axil_bvalid) fail($sformatf("write to %04h not answered in %0d cycles", address, RegTimeout));
    resp = s_axil_bresp;
    @(posedge clk);
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] value, output logic [1:0] resp);
    int waited;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address;
    s_axil_rready  <= 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!s_axil_arready && waited < RegTimeout);
    if (!s_axil_arready) fail($sformatf("read of %04h not taken in %0d cycles", address, RegTimeout));
    @(posedge clk);
    s_axil_arvalid <= 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!s_axil_rvalid && waited < RegTimeout);
    if (!s_axil_rvalid) fail($sformatf("read of %04h not answered in %0d cycles", address, RegTimeout));
    value = s_axil_rdata;
    resp  = s_axil_rresp;
    @(posedge clk);
  endtask

  // reset, then a write and a read offered in the first cycle after it
  task automatic apply_reset();
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit write_done;
    bit read_done;
    int wait_cycles;
    @(posedge clk);
    rst_n <= 1'b0;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= `CNR_LDPC_REG_MAX_ITER;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= `CNR_LDPC_MAX_ITER_DEFAULT;
    s_axil_wstrb   <= 4'hF;
    s_axil_bready  <= 1'b1;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= `CNR_LDPC_REG_ID;
    s_axil_rready  <= 1'b1;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    ar_done = 1'b0;
    write_done = 1'b0;
    read_done = 1'b0;
    wait_cycles = 0;
    while (!(write_done && read_done) && wait_cycles < 64) begin
      @(negedge clk);
      if (wait_cycles == 0 && !(s_axil_awready && s_axil_wready))
        fail("register write not taken in the first cycle after reset");
      if (wait_cycles == 0 && !s_axil_arready) fail("register read not taken in the first cycle after reset");
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      if (s_axil_arvalid && s_axil_arready) ar_done = 1'b1;
      if (s_axil_bvalid && s_axil_bready && !write_done) begin
        write_done = 1'b1;
        if (s_axil_bresp != RespOkay) fail($sformatf("write after reset answered %0d", s_axil_bresp));
      end
      if (s_axil_rvalid && s_axil_rready && !read_done) begin
        read_done = 1'b1;
        if (s_axil_rdata != `CNR_LDPC_ID || s_axil_rresp != RespOkay)
          fail($sformatf("ID read after reset gave %08h resp %0d", s_axil_rdata, s_axil_rresp));
      end
      @(posedge clk);
      if (aw_done) s_axil_awvalid <= 1'b0;
      if (w_done) s_axil_wvalid <= 1'b0;
      if (ar_done) s_axil_arvalid <= 1'b0;
      wait_cycles++;
    end
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    if (!(write_done && read_done)) fail("register accesses after reset not answered within 64 cycles");
  endtask

  task automatic wait_idle();
    logic [31:0] value;
    logic [1:0] resp;
    int polls;
    polls = 0;
    do begin
      reg_read(`CNR_LDPC_REG_STATUS, value, resp);
      polls++;
    end while (value[0] !== 1'b1 && polls < 20_000);
    if (value[0] !== 1'b1) fail($sformatf("STATUS not idle after %0d reads (%s)", polls, missing()));
  endtask

  task automatic wait_segment_taken();
    while (seg_cmd_taken < seg_commands[segment] || seg_beat_taken < seg_beats[segment]) @(posedge clk);
  endtask

  task automatic next_segment();
    @(posedge clk);
    segment++;
    seg_cmd_taken = 0;
    seg_beat_taken = 0;
  endtask

  task automatic check_counters();
    string names[7] = '{"BURSTS", "CODEWORDS", "FAILURES", "ORPHANS", "SKIPPED", "DROPPED_BITS", "REJECTED"};
    logic [31:0] value;
    logic [1:0] resp;
    for (int k = 0; k < 7; k++) begin
      reg_read(16'h0020 + 16'(4 * k), value, resp);
      if (resp != RespOkay || value != counters[k][31:0])
        fail($sformatf("counter %s: expected %0d, seen %0d (resp %0d)", names[k], counters[k], value, resp));
    end
    reg_read(`CNR_LDPC_REG_PARAMS, value, resp);
    if (value[7:0] != 8'(NUM_CARRIERS) || value[11:8] != 4'(NUM_ENGINES) || value[23:16] != 8'(CMD_DEPTH))
      fail($sformatf("PARAMS reads %08h", value));
    reg_read(`CNR_LDPC_REG_STATUS, value, resp);
    if (value[0] !== 1'b1) fail("STATUS not idle at the end");
  endtask

  function automatic string missing();
    for (int c = 0; c < MaxCarrierField; c++)
      if (expected[c].size() > 0)
        return $sformatf("%0d status beats missing, first on carrier %0d: %s", epoch_left, c,
                         describe(expected[c][0].status));
    if (packets.size() > 0)
      return $sformatf("%0d data packets missing, first after status %s, %0d of %0d beats taken", packets.size(),
                       describe(packets[0].status), packets[0].taken, packets[0].count);
    return "nothing owed";
  endfunction

  function automatic string port_state();
    string text;
    int waiting;
    text = $sformatf("soft valid %0d ready %0d, cmd valid %0d ready %0d, status valid %0d, data valid %0d",
                     s_axis_soft_tvalid, s_axis_soft_tready, s_axis_cmd_tvalid, s_axis_cmd_tready,
                     m_axis_status_tvalid, m_axis_data_tvalid);
    if (s_axis_soft_tvalid)
      text = {text, $sformatf(", offered beat carrier %0d tag %04h", s_axis_soft_tuser[5:0],
                              s_axis_soft_tuser[24:9])};
    if (s_axis_cmd_tvalid)
      text = {text, $sformatf(", offered command %016h", s_axis_cmd_tdata)};
    waiting = 0;
    for (int c = 0; c < BeatCarriers; c++) if (beats[c].size() > 0 && beats[c][0].segment == segment) waiting++;
    text = {text, $sformatf(", %0d carriers with beats left, command %0d of %0d", waiting, cmd_next,
                            commands.size())};
    return text;
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: %0d cycles (%s)", max_cycles, missing()));
      finish_test();
    end
    if (streams_enabled && cycle - last_progress > progress_cycles) begin
      fail($sformatf("no transfer on any stream for %0d cycles (%s; %s)", progress_cycles, missing(),
                     port_state()));
      finish_test();
    end
  end

  function automatic void finish_test();
    if (fd_log != 0) $fclose(fd_log);
    $display("latency: longest %0d cycles (%s)", latency_max, describe(latency_status));
    if (throughput != 0) $display("throughput: source fifo peak %0d symbols on carrier %0d", fifo_peak,
                                  fifo_peak_carrier);
    $display("outputs: %0d status beats, %0d data beats", statuses_seen, data_beats_seen);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endfunction

  initial begin
    logic [1:0] resp;
    logic [31:0] value;
    longint drain_start;
    rst_n = 1'b0;
    s_axis_soft_tvalid = 1'b0;
    s_axis_cmd_tvalid = 1'b0;
    s_axis_soft_tdata = '0;
    s_axis_soft_tuser = '0;
    s_axis_soft_tlast = 1'b0;
    s_axis_cmd_tdata = '0;
    for (int c = 0; c < MaxCarrierField; c++) begin
      cmd_taken[c] = 0;
      tlast_cycle[c] = 0;
    end
    for (int c = 0; c < BeatCarriers; c++) begin
      beat_taken[c] = 0;
      next_slot[c] = 0;
      fifo_level[c] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_ldpc";
    if (!$value$plusargs("stim=%s", stim_file)) stim_file = "stim.txt";
    if (!$value$plusargs("expect=%s", expect_file)) expect_file = "expect.txt";
    if (!$value$plusargs("counters=%s", counters_file)) counters_file = "counters.txt";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("progress_cycles=%d", progress_cycles));
    void'($value$plusargs("soft_period=%d", soft_period));
    void'($value$plusargs("soft_valid=%d", soft_valid_pct));
    void'($value$plusargs("cmd_valid=%d", cmd_valid_pct));
    void'($value$plusargs("status_ready=%d", status_ready_pct));
    void'($value$plusargs("data_ready=%d", data_ready_pct));
    void'($value$plusargs("status_stall_every=%d", status_stall_every));
    void'($value$plusargs("status_stall_len=%d", status_stall_len));
    void'($value$plusargs("data_stall_every=%d", data_stall_every));
    void'($value$plusargs("data_stall_len=%d", data_stall_len));
    void'($value$plusargs("data_after_status=%d", data_after_status));
    void'($value$plusargs("throughput=%d", throughput));
    void'($value$plusargs("latency_check=%d", latency_check));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("axil_trace=%d", axil_trace));
    rand_state = seed * 32'h9E37_79B9 + 32'h1234_5677;
    if (rand_state == 0) rand_state = 1;
    latency_bound = 128 + 186 * `CNR_LDPC_MAX_ITER_DEFAULT;
    fd_log = $fopen({outdir, "/transfers.log"}, "w");

    read_stimulus();
    read_expected();
    load_epoch(0);

    apply_reset();
    reg_read(`CNR_LDPC_REG_STATUS, value, resp);
    if (value[0] !== 1'b1) fail("STATUS not idle after reset");
    streams_enabled = 1'b1;
    last_progress = cycle;

    foreach (barriers[k]) begin
      wait_segment_taken();
      case (barriers[k].kind)
        "w": begin
          wait_idle();
          reg_write(barriers[k].address, barriers[k].value, resp);
          if (resp != (barriers[k].accepted != 0 ? RespOkay : RespSlverr))
            fail($sformatf("write of %08h to %04h answered %0d", barriers[k].value, barriers[k].address, resp));
          if (barriers[k].address == `CNR_LDPC_REG_MAX_ITER && barriers[k].accepted != 0)
            latency_bound = 128 + 186 * barriers[k].value;
        end
        "r": begin
          // reset while an output offers a beat, where the decoder still owes one within a bounded wait
          for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
            if (m_axis_status_tvalid || m_axis_data_tvalid) break;
            @(posedge clk);
          end

          // the outputs owed at a reset are lost, so the cut epoch's seen outputs only need be a prefix
          streams_enabled = 1'b0;
          @(posedge clk);
          packets.delete();
          epoch++;
          load_epoch(epoch);
          epoch_statuses = 0;
          apply_reset();
          latency_bound = 128 + 186 * `CNR_LDPC_MAX_ITER_DEFAULT;
          streams_enabled = 1'b1;
          last_progress = cycle;
        end
        "i": begin
          while (epoch_statuses < barriers[k].statuses || packets.size() > 0) @(posedge clk);
        end
        default: fail("unknown barrier");
      endcase
      next_segment();
    end
    wait_segment_taken();

    // drain, then no further output
    drain_start = cycle;
    while ((epoch_left > 0 || packets.size() > 0) && cycle - last_progress < progress_cycles) @(posedge clk);
    if (epoch_left > 0 || packets.size() > 0)
      fail($sformatf("outputs missing at the end: %s, %0d data packets", missing(), packets.size()));
    status_ready_pct = 100;
    data_ready_pct = 100;
    status_stall_every = 0;
    data_stall_every = 0;
    repeat (quiet_cycles) @(posedge clk);
    check_counters();
    finish_test();
  end

endmodule
