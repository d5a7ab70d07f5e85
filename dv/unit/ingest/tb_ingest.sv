`timescale 1ns / 1ps
`include "cnr_defs.vh"

module tb_ingest;

  localparam integer NUM_CARRIERS = 32;

  logic                    clk;
  logic                    rst_n = 1'b0;
  logic                    s_axis_sample_tvalid = 1'b0;
  logic [ 2*`CNR_IN_W-1:0] s_axis_sample_tdata = '0;
  logic [  `CNR_CAR_W-1:0] s_axis_sample_tuser = '0;
  logic [`CNR_SHIFT_W-1:0] cfg_dc_shift = '0;
  logic                    counter_load = 1'b0;
  logic [`CNR_FRAME_W-1:0] counter_load_value = '0;
  logic                    realign_req = 1'b0;
  wire  [`CNR_FRAME_W-1:0] frame_index;
  wire  [`CNR_FRAME_W-1:0] counter_offset;
  wire  [`CNR_FRAME_W-1:0] sample_count;
  wire                     aligned;
  wire                     realign_event;
  wire                     stat_drop;
  wire                     in_valid;
  wire  [  `CNR_CAR_W-1:0] in_carrier;
  wire                     in_sample_valid;
  wire                     in_gap;
  wire  [`CNR_FRAME_W-1:0] in_frame;
  wire  [ `CNR_SNUM_W-1:0] in_sample_num;
  wire  [   `CNR_IN_W-1:0] in_i;
  wire  [   `CNR_IN_W-1:0] in_q;

  cnr_ingest #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(s_axis_sample_tvalid),
      .s_axis_sample_tdata (s_axis_sample_tdata),
      .s_axis_sample_tuser (s_axis_sample_tuser),
      .cfg_dc_shift        (cfg_dc_shift),
      .counter_load        (counter_load),
      .counter_load_value  (counter_load_value),
      .realign_req         (realign_req),
      .frame_index         (frame_index),
      .counter_offset      (counter_offset),
      .sample_count        (sample_count),
      .aligned             (aligned),
      .realign_event       (realign_event),
      .stat_drop           (stat_drop),
      .in_valid            (in_valid),
      .in_carrier          (in_carrier),
      .in_sample_valid     (in_sample_valid),
      .in_gap              (in_gap),
      .in_frame            (in_frame),
      .in_sample_num       (in_sample_num),
      .in_i                (in_i),
      .in_q                (in_q)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  string dir;
  int errors;
  int records;
  int drops;
  int events;
  int expect_fd;
  int expect_records;
  int expect_drops;
  int expect_events;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("mismatch at record %0d: %s", records, what);
  endtask

  // expected aligned output
  typedef enum {
    ALIGN_LOW,
    ALIGN_HIGH,
    ALIGN_EITHER,
    ALIGN_UNDECIDED
  } align_expect_t;

  align_expect_t align_expect;
  bit align_after_request;
  int align_cycle;
  int align_quiet_until;
  int out_of_reset_cycles;
  int low_checks_reset;
  int low_checks_request;
  int high_checks;

  // The documents do not give the cycle at which aligned changes, so the two clocks after every
  // request and every aligning beat go unchecked. Inputs are read as sampled at the last edge.
  initial begin
    align_expect = ALIGN_LOW;
    align_after_request = 1'b0;
    align_cycle = 0;
    align_quiet_until = 0;
    out_of_reset_cycles = 0;
    low_checks_reset = 0;
    low_checks_request = 0;
    high_checks = 0;
    forever begin
      @(negedge clk);
      align_cycle++;
      if (!rst_n) begin
        align_expect = ALIGN_LOW;
        align_after_request = 1'b0;
        out_of_reset_cycles = 0;
      end else begin
        out_of_reset_cycles++;
        if (realign_req) begin
          // a beat in the request cycle may be the aligning one or not, the next beat settles it
          if (!s_axis_sample_tvalid) align_expect = ALIGN_LOW;
          else if (int'(s_axis_sample_tuser) < NUM_CARRIERS) align_expect = ALIGN_EITHER;
          else align_expect = ALIGN_UNDECIDED;
          align_after_request = 1'b1;
          align_quiet_until   = align_cycle + 1;
        end else if (align_expect inside {ALIGN_LOW, ALIGN_EITHER} && s_axis_sample_tvalid) begin
          // a first beat outside the slot range or in the first cycle out of reset decides nothing
          if (int'(s_axis_sample_tuser) >= NUM_CARRIERS || out_of_reset_cycles == 1)
            align_expect = ALIGN_UNDECIDED;
          else align_expect = ALIGN_HIGH;
          align_quiet_until = align_cycle + 1;
        end
      end

      if (align_cycle > align_quiet_until) begin
        if (align_expect == ALIGN_LOW) begin
          if (aligned)
            fail($sformatf("aligned high at cycle %0d before the aligning beat", align_cycle));
          if (align_after_request) low_checks_request++;
          else low_checks_reset++;
        end else if (align_expect == ALIGN_HIGH) begin
          if (!aligned)
            fail($sformatf("aligned low at cycle %0d after the aligning beat", align_cycle));
          high_checks++;
        end
      end
    end
  end

  // compare every record with the next expected one
  initial
    forever begin
      @(posedge clk);
      // records after the last stimulus clock are not part of the vectors
      if (rst_n && in_valid && records < expect_records) begin
        logic [`CNR_CAR_W-1:0] e_carrier;
        logic e_sv;
        logic e_gap;
        logic [`CNR_FRAME_W-1:0] e_frame;
        logic [`CNR_SNUM_W-1:0] e_num;
        logic [`CNR_IN_W-1:0] e_i;
        logic [`CNR_IN_W-1:0] e_q;
        logic [`CNR_FRAME_W-1:0] e_count;
        if ($fscanf(
                expect_fd,
                "%h %h %h %h %h %h %h %h\n",
                e_carrier,
                e_sv,
                e_gap,
                e_frame,
                e_num,
                e_i,
                e_q,
                e_count
            ) != 8) begin
          fail("more records than expected");
        end else begin
          if (in_carrier != e_carrier)
            fail($sformatf("carrier %0d, expected %0d", in_carrier, e_carrier));
          if (in_sample_valid != e_sv)
            fail($sformatf("sample_valid %0d, expected %0d", in_sample_valid, e_sv));
          if (in_gap != e_gap) fail($sformatf("gap %0d, expected %0d", in_gap, e_gap));
          if (in_frame != e_frame) fail($sformatf("frame %0d, expected %0d", in_frame, e_frame));
          if (in_sample_num != e_num)
            fail($sformatf("sample_num %0d, expected %0d", in_sample_num, e_num));
          if (in_i != e_i || in_q != e_q)
            fail($sformatf(
                 "sample %0d,%0d, expected %0d,%0d",
                 $signed(
                     in_i
                 ),
                 $signed(
                     in_q
                 ),
                 $signed(
                     e_i
                 ),
                 $signed(
                     e_q
                 )
                 ));
          if (sample_count != e_count)
            fail($sformatf("counter %0d, expected %0d", sample_count, e_count));
          if (frame_index != in_frame) fail("frame_index differs from the record frame");
          if (counter_offset != e_count - e_frame)
            fail("counter_offset is not the counter minus the frame");
        end
        records++;
      end
      if (rst_n && stat_drop) drops++;
      if (rst_n && realign_event) events++;
    end

  initial begin
    int stim_fd;
    int totals_fd;
    logic present;
    logic [`CNR_IN_W-1:0] di;
    logic [`CNR_IN_W-1:0] dq;
    logic [`CNR_CAR_W-1:0] user;
    logic realign;
    logic load;
    logic [`CNR_FRAME_W-1:0] load_value;
    logic [`CNR_SHIFT_W-1:0] shift;
    bit realign_seen;

    errors = 0;
    records = 0;
    drops = 0;
    events = 0;
    expect_records = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    stim_fd   = $fopen({dir, "/ingest_stim.txt"}, "r");
    expect_fd = $fopen({dir, "/ingest_expect.txt"}, "r");
    totals_fd = $fopen({dir, "/ingest_totals.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0 || totals_fd == 0) begin
      $display("FAIL ingest: vector files missing in %s", dir);
      $fatal(1);
    end
    void'($fscanf(totals_fd, "%h %h %h\n", expect_records, expect_drops, expect_events));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    if (aligned) fail("aligned before the first beat");

    realign_seen = 1'b0;
    while ($fscanf(
        stim_fd,
        "%h %h %h %h %h %h %h %h\n",
        present,
        di,
        dq,
        user,
        realign,
        load,
        load_value,
        shift
    ) == 8) begin
      s_axis_sample_tvalid <= present;
      s_axis_sample_tdata  <= {dq, di};
      s_axis_sample_tuser  <= user;
      realign_req          <= realign;
      counter_load         <= load;
      counter_load_value   <= load_value;
      cfg_dc_shift         <= shift;
      if (realign) realign_seen = 1'b1;
      @(posedge clk);
    end
    s_axis_sample_tvalid <= 1'b0;
    realign_req <= 1'b0;
    counter_load <= 1'b0;
    for (int wait_clocks = 0; wait_clocks < 20 && records < expect_records; wait_clocks++) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);

    if (records != expect_records)
      fail($sformatf("%0d records, expected %0d", records, expect_records));
    if (drops != expect_drops)
      fail($sformatf("%0d drops counted, expected %0d", drops, expect_drops));
    if (events != expect_events)
      fail($sformatf("%0d realign events, expected %0d", events, expect_events));
    if (!aligned) fail("not aligned at the end");
    if (!realign_seen) fail("stimulus has no realign request");
    if (low_checks_reset == 0) fail("aligned never checked low after reset");
    if (low_checks_request == 0) fail("aligned never checked low after a realign request");
    if (high_checks == 0) fail("aligned never checked high");

    if (errors == 0) begin
      $display("PASS ingest: %0d records, %0d drops, %0d realignment, aligned low %0d+%0d high %0d",
               records, drops, events, low_checks_reset, low_checks_request, high_checks);
      $finish(0);
    end else begin
      $display("FAIL ingest: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule
