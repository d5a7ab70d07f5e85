`timescale 1ns / 1ps
`include "cnr_defs.vh"

module tb_replay;

  localparam integer NUM_CARRIERS = 32;
  localparam integer REPLAY_DEPTH = 512;

  logic                       clk;
  logic                       rst_n = 1'b0;
  logic                       mf_valid = 1'b0;
  logic [     `CNR_CAR_W-1:0] mf_carrier = '0;
  logic                       mf_sample_valid = 1'b0;
  logic                       mf_gap = 1'b0;
  logic [   `CNR_FRAME_W-1:0] mf_frame = '0;
  logic [    `CNR_SNUM_W-1:0] mf_sample_num = '0;
  logic [      `CNR_MF_W-1:0] mf_i = '0;
  logic [      `CNR_MF_W-1:0] mf_q = '0;
  logic                       rpl_valid = 1'b0;
  logic [     `CNR_CAR_W-1:0] rpl_carrier = '0;
  logic                       rpl_launch = 1'b0;
  logic                       rpl_abort = 1'b0;
  logic [    `CNR_QIDX_W-1:0] rpl_qidx = '0;
  logic [     `CNR_MOD_W-1:0] rpl_mod = '0;
  logic [     `CNR_SEG_W-1:0] rpl_segments = '0;
  logic [     `CNR_PAY_W-1:0] rpl_payload = '0;
  logic [    `CNR_PLEN_W-1:0] rpl_pilot_len = '0;
  logic [  `CNR_PSPACE_W-1:0] rpl_pilot_space = '0;
  logic [    `CNR_FRAC_W-1:0] rpl_frac = '0;
  logic [   `CNR_PHASE_W-1:0] rpl_freq = '0;
  logic [    `CNR_GAIN_W-1:0] rpl_gain = '0;
  wire                        rp_valid;
  wire  [     `CNR_CAR_W-1:0] rp_carrier;
  wire                        rp_sample_valid;
  wire                        rp_gap;
  wire  [`CNR_FRAME_LO_W-1:0] rp_frame_lo;
  wire  [  `CNR_SAMPLE_W-1:0] rp_i;
  wire  [  `CNR_SAMPLE_W-1:0] rp_q;
  wire                        rp_launch;
  wire                        rp_abort;
  wire  [    `CNR_QIDX_W-1:0] rp_qidx;
  wire  [     `CNR_MOD_W-1:0] rp_mod;
  wire  [     `CNR_SEG_W-1:0] rp_segments;
  wire  [     `CNR_PAY_W-1:0] rp_payload;
  wire  [    `CNR_PLEN_W-1:0] rp_pilot_len;
  wire  [  `CNR_PSPACE_W-1:0] rp_pilot_space;
  wire  [    `CNR_FRAC_W-1:0] rp_frac;
  wire  [   `CNR_PHASE_W-1:0] rp_freq;

  cnr_replay #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .mf_valid       (mf_valid),
      .mf_carrier     (mf_carrier),
      .mf_sample_valid(mf_sample_valid),
      .mf_gap         (mf_gap),
      .mf_frame       (mf_frame),
      .mf_sample_num  (mf_sample_num),
      .mf_i           (mf_i),
      .mf_q           (mf_q),
      .rpl_valid      (rpl_valid),
      .rpl_carrier    (rpl_carrier),
      .rpl_launch     (rpl_launch),
      .rpl_abort      (rpl_abort),
      .rpl_qidx       (rpl_qidx),
      .rpl_mod        (rpl_mod),
      .rpl_segments   (rpl_segments),
      .rpl_payload    (rpl_payload),
      .rpl_pilot_len  (rpl_pilot_len),
      .rpl_pilot_space(rpl_pilot_space),
      .rpl_frac       (rpl_frac),
      .rpl_freq       (rpl_freq),
      .rpl_gain       (rpl_gain),
      .rp_valid       (rp_valid),
      .rp_carrier     (rp_carrier),
      .rp_sample_valid(rp_sample_valid),
      .rp_gap         (rp_gap),
      .rp_frame_lo    (rp_frame_lo),
      .rp_i           (rp_i),
      .rp_q           (rp_q),
      .rp_launch      (rp_launch),
      .rp_abort       (rp_abort),
      .rp_qidx        (rp_qidx),
      .rp_mod         (rp_mod),
      .rp_segments    (rp_segments),
      .rp_payload     (rp_payload),
      .rp_pilot_len   (rp_pilot_len),
      .rp_pilot_space (rp_pilot_space),
      .rp_frac        (rp_frac),
      .rp_freq        (rp_freq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  string dir;
  int errors;
  int records;
  int replayed;
  int launches;
  int expect_fd;
  real worst_error;
  real worst_ratio;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("mismatch at record %0d: %s", records, what);
  endtask

  initial
    forever begin
      @(posedge clk);
      if (rst_n && rp_valid) begin
        logic [`CNR_CAR_W-1:0] e_carrier;
        logic e_sv;
        logic e_gap;
        logic [`CNR_FRAME_LO_W-1:0] e_lo;
        logic e_launch;
        logic e_abort;
        logic [`CNR_QIDX_W-1:0] e_qidx;
        logic [`CNR_MOD_W-1:0] e_mod;
        logic [`CNR_SEG_W-1:0] e_seg;
        logic [`CNR_PAY_W-1:0] e_pay;
        logic [`CNR_PLEN_W-1:0] e_plen;
        logic [`CNR_PSPACE_W-1:0] e_pspace;
        logic [`CNR_FRAC_W-1:0] e_frac;
        logic [`CNR_PHASE_W-1:0] e_freq;
        int e_i;
        int e_q;
        int e_bound;
        real err_i;
        real err_q;
        if ($fscanf(
                expect_fd,
                "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %d %d %d\n",
                e_carrier,
                e_sv,
                e_gap,
                e_lo,
                e_launch,
                e_abort,
                e_qidx,
                e_mod,
                e_seg,
                e_pay,
                e_plen,
                e_pspace,
                e_frac,
                e_freq,
                e_i,
                e_q,
                e_bound
            ) != 17) begin
          fail("more records than expected");
        end else begin
          if (rp_carrier != e_carrier)
            fail($sformatf("carrier %0d, expected %0d", rp_carrier, e_carrier));
          if (rp_sample_valid != e_sv)
            fail($sformatf(
                 "carrier %0d sample_valid %0d, expected %0d", rp_carrier, rp_sample_valid, e_sv));
          if (rp_gap != e_gap) fail("gap");
          if (rp_sample_valid && rp_frame_lo != e_lo)
            fail($sformatf("frame_lo %h, expected %h", rp_frame_lo, e_lo));
          if (rp_launch != e_launch || rp_abort != e_abort) fail("launch or abort");
          if ({rp_qidx, rp_mod, rp_segments, rp_payload, rp_pilot_len, rp_pilot_space, rp_frac, rp_freq} !=
            {e_qidx, e_mod, e_seg, e_pay, e_plen, e_pspace, e_frac, e_freq})
            fail("in-band burst fields");
          err_i = $itor($signed(rp_i)) * 1000.0 - $itor(e_i);
          err_q = $itor($signed(rp_q)) * 1000.0 - $itor(e_q);
          if (err_i < 0.0) err_i = -err_i;
          if (err_q < 0.0) err_q = -err_q;
          if (err_i > $itor(e_bound) || err_q > $itor(e_bound))
            fail($sformatf(
                 "carrier %0d sample %0d,%0d, expected %.3f,%.3f within %.3f",
                 rp_carrier,
                 $signed(
                     rp_i
                 ),
                 $signed(
                     rp_q
                 ),
                 e_i / 1000.0,
                 e_q / 1000.0,
                 e_bound / 1000.0
                 ));
          if (e_i > -32000000 && e_i < 32000000 && e_q > -32000000 && e_q < 32000000) begin
            if (err_i > worst_error) worst_error = err_i;
            if (err_q > worst_error) worst_error = err_q;
            if (err_i / e_bound > worst_ratio) worst_ratio = err_i / e_bound;
            if (err_q / e_bound > worst_ratio) worst_ratio = err_q / e_bound;
          end
        end
        records++;
        if (rp_sample_valid) replayed++;
        if (rp_launch) launches++;
      end
    end

  initial begin
    int stim_fd;
    logic mv;
    logic [`CNR_CAR_W-1:0] c;
    logic sv;
    logic g;
    logic [`CNR_FRAME_W-1:0] frame;
    logic [`CNR_SNUM_W-1:0] n;
    logic [`CNR_MF_W-1:0] yi;
    logic [`CNR_MF_W-1:0] yq;
    logic rv;
    logic [`CNR_CAR_W-1:0] rc;
    logic launch;
    logic abort;
    logic [`CNR_QIDX_W-1:0] qidx;
    logic [`CNR_MOD_W-1:0] md;
    logic [`CNR_SEG_W-1:0] seg;
    logic [`CNR_PAY_W-1:0] pay;
    logic [`CNR_PLEN_W-1:0] plen;
    logic [`CNR_PSPACE_W-1:0] pspace;
    logic [`CNR_FRAC_W-1:0] frac;
    logic [`CNR_PHASE_W-1:0] freq;
    logic [`CNR_GAIN_W-1:0] gain;
    int expect_records;

    errors = 0;
    records = 0;
    replayed = 0;
    launches = 0;
    worst_error = 0.0;
    worst_ratio = 0.0;
    expect_records = 0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    stim_fd   = $fopen({dir, "/replay_stim.txt"}, "r");
    expect_fd = $fopen({dir, "/replay_expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $display("FAIL replay: vector files missing in %s", dir);
      $fatal(1);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while ($fscanf(
        stim_fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        mv,
        c,
        sv,
        g,
        frame,
        n,
        yi,
        yq,
        rv,
        rc,
        launch,
        abort,
        qidx,
        md,
        seg,
        pay,
        plen,
        pspace,
        frac,
        freq,
        gain
    ) == 21) begin
      mf_valid        <= mv;
      mf_carrier      <= c;
      mf_sample_valid <= sv;
      mf_gap          <= g;
      mf_frame        <= frame;
      mf_sample_num   <= n;
      mf_i            <= yi;
      mf_q            <= yq;
      rpl_valid       <= rv;
      rpl_carrier     <= rc;
      rpl_launch      <= launch;
      rpl_abort       <= abort;
      rpl_qidx        <= qidx;
      rpl_mod         <= md;
      rpl_segments    <= seg;
      rpl_payload     <= pay;
      rpl_pilot_len   <= plen;
      rpl_pilot_space <= pspace;
      rpl_frac        <= frac;
      rpl_freq        <= freq;
      rpl_gain        <= gain;
      if (mv) expect_records++;
      @(posedge clk);
    end
    mf_valid  <= 1'b0;
    rpl_valid <= 1'b0;
    repeat (30) @(posedge clk);

    if (records != expect_records)
      fail($sformatf("%0d records, expected %0d", records, expect_records));
    if (replayed == 0 || launches == 0) fail("no replayed samples or launches");

    if (errors == 0) begin
      $display(
          "PASS replay: %0d records, %0d replayed samples, %0d launches, %s %.3f LSB, %.2f of its bound",
          records, replayed, launches, "largest unsaturated derotation error",
          worst_error / 1000.0, worst_ratio);
      $finish(0);
    end else begin
      $display("FAIL replay: %0d mismatches", errors);
      $fatal(1);
    end
  end

endmodule
