`timescale 1ns / 1ps
`include "cnr_defs.vh"

module tb_mf;

  localparam integer NUM_CARRIERS = 32;

  logic                      clk;
  logic                      rst_n = 1'b0;
  logic [2*NUM_CARRIERS-1:0] cfg_rolloff;
  logic                      in_valid = 1'b0;
  logic [    `CNR_CAR_W-1:0] in_carrier = '0;
  logic                      in_sample_valid = 1'b0;
  logic                      in_gap = 1'b0;
  logic [  `CNR_FRAME_W-1:0] in_frame = '0;
  logic [   `CNR_SNUM_W-1:0] in_sample_num = '0;
  logic [     `CNR_IN_W-1:0] in_i = '0;
  logic [     `CNR_IN_W-1:0] in_q = '0;
  wire                       mf_valid;
  wire  [    `CNR_CAR_W-1:0] mf_carrier;
  wire                       mf_sample_valid;
  wire                       mf_gap;
  wire  [  `CNR_FRAME_W-1:0] mf_frame;
  wire  [   `CNR_SNUM_W-1:0] mf_sample_num;
  wire  [     `CNR_MF_W-1:0] mf_i;
  wire  [     `CNR_MF_W-1:0] mf_q;

  cnr_mf #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_rolloff    (cfg_rolloff),
      .in_valid       (in_valid),
      .in_carrier     (in_carrier),
      .in_sample_valid(in_sample_valid),
      .in_gap         (in_gap),
      .in_frame       (in_frame),
      .in_sample_num  (in_sample_num),
      .in_i           (in_i),
      .in_q           (in_q),
      .mf_valid       (mf_valid),
      .mf_carrier     (mf_carrier),
      .mf_sample_valid(mf_sample_valid),
      .mf_gap         (mf_gap),
      .mf_frame       (mf_frame),
      .mf_sample_num  (mf_sample_num),
      .mf_i           (mf_i),
      .mf_q           (mf_q)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  string dir;
  int errors;
  int records;
  int expect_fd;
  logic [2*`CNR_MF_W-1:0] stream[`CNR_MAX_CARRIERS][$];

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("mismatch at record %0d: %s", records, what);
  endtask

  initial
    forever begin
      @(posedge clk);
      if (rst_n && mf_valid) begin
        logic [`CNR_CAR_W-1:0] e_carrier;
        logic e_sv;
        logic e_gap;
        logic [`CNR_FRAME_W-1:0] e_frame;
        logic [`CNR_SNUM_W-1:0] e_num;
        logic [`CNR_MF_W-1:0] e_i;
        logic [`CNR_MF_W-1:0] e_q;
        if ($fscanf(
                expect_fd,
                "%h %h %h %h %h %h %h\n",
                e_carrier,
                e_sv,
                e_gap,
                e_frame,
                e_num,
                e_i,
                e_q
            ) != 7) begin
          fail("more records than expected");
        end else begin
          if (mf_carrier != e_carrier)
            fail($sformatf("carrier %0d, expected %0d", mf_carrier, e_carrier));
          if (mf_sample_valid != e_sv)
            fail($sformatf("sample_valid %0d, expected %0d", mf_sample_valid, e_sv));
          if (mf_gap != e_gap) fail($sformatf("gap %0d, expected %0d", mf_gap, e_gap));
          if (mf_frame != e_frame) fail($sformatf("frame %h, expected %h", mf_frame, e_frame));
          if (mf_sample_num != e_num)
            fail($sformatf("sample_num %0d, expected %0d", mf_sample_num, e_num));
          if (mf_i != e_i || mf_q != e_q)
            fail($sformatf(
                 "carrier %0d output %0d,%0d, expected %0d,%0d",
                 mf_carrier,
                 $signed(
                     mf_i
                 ),
                 $signed(
                     mf_q
                 ),
                 $signed(
                     e_i
                 ),
                 $signed(
                     e_q
                 )
                 ));
        end
        if (mf_sample_valid) stream[mf_carrier].push_back({mf_q, mf_i});
        records++;
      end
    end

  initial begin
    int stim_fd;
    int rolloff_fd;
    int expect_records;
    int compared;
    logic [`CNR_CAR_W-1:0] c;
    logic v;
    logic g;
    logic [`CNR_FRAME_W-1:0] frame;
    logic [`CNR_SNUM_W-1:0] n;
    logic [`CNR_IN_W-1:0] xi;
    logic [`CNR_IN_W-1:0] xq;

    errors = 0;
    records = 0;
    expect_records = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    stim_fd = $fopen({dir, "/mf_stim.txt"}, "r");
    expect_fd = $fopen({dir, "/mf_expect.txt"}, "r");
    rolloff_fd = $fopen({dir, "/mf_rolloff.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0 || rolloff_fd == 0) begin
      $display("FAIL mf: vector files missing in %s", dir);
      $fatal(1);
    end
    void'($fscanf(rolloff_fd, "%h\n", cfg_rolloff));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while ($fscanf(
        stim_fd, "%h %h %h %h %h %h %h\n", c, v, g, frame, n, xi, xq
    ) == 7) begin
      in_valid        <= 1'b1;
      in_carrier      <= c;
      in_sample_valid <= v;
      in_gap          <= g;
      in_frame        <= frame;
      in_sample_num   <= n;
      in_i            <= xi;
      in_q            <= xq;
      expect_records++;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);

    if (records != expect_records)
      fail($sformatf("%0d records, expected %0d", records, expect_records));

    // a carrier with idle slots gives the stream of its fully loaded twin
    compared = 0;
    for (int pair = 0; pair < NUM_CARRIERS; pair += 2) begin
      if (stream[pair+1].size() < 50) fail($sformatf("carrier %0d has too few outputs", pair + 1));
      for (int k = 0; k < stream[pair+1].size(); k++) begin
        if (stream[pair][k] != stream[pair+1][k]) begin
          fail($sformatf("carriers %0d and %0d differ at output %0d", pair, pair + 1, k));
          break;
        end
        compared++;
      end
    end

    if (errors == 0) begin
      $display("PASS mf: %0d records, %0d outputs of sparse carriers equal to their twins",
               records, compared);
      $finish(0);
    end else begin
      $display("FAIL mf: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule
