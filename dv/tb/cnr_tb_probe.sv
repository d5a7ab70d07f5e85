`include "cnr_defs.vh"

// reserved descriptor bits are not logged
/* verilator lint_off UNUSEDSIGNAL */
module cnr_tb_probe (
    input logic                     clk,
    input logic                     rst_n,
    input longint                   sample_count,
    input logic                     desc_tvalid,
    input logic                     desc_tready,
    input logic   [`CNR_DESC_W-1:0] desc_tdata
);
  /* verilator lint_on UNUSEDSIGNAL */

  int    fd;
  int    model_carrier[$];
  int    model_tag    [$];
  string model_text   [$];

  // model and truth lines of the export, printed under the descriptor of the same window
  initial begin
    string outdir;
    string path;
    string line;
    int    carrier;
    int    tag;
    int    model_fd;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    fd = $fopen({outdir, "/estimators.log"}, "w");
    $fdisplay(fd, "# estimator states against the sample count");
    $fdisplay(fd,
              "# count carrier tag outcome reason arrival frequency gain peak runner threshold %s",
              "timing_lock carrier_lock frozen slips data_count erasures gap overflow truncated");
    $fdisplay(
        fd,
        "# acq count carrier qidx found candidate frac/128 coarse_freq gain peak runner threshold");
    $fdisplay(fd, "# launch count carrier qidx frac/128 coarse_freq gain");
    $fdisplay(fd, "# tm count carrier preamble mu samples_per_symbol ted_error timing_lock");
    $fdisplay(fd, "# eq count carrier error_power frozen taps(re,im)");
    $fdisplay(fd, "# cr count carrier phase frequency detector_error lock_metric locked");
    if ($value$plusargs("model_estimates=%s", path)) begin
      model_fd = $fopen(path, "r");
      if (model_fd == 0) $fatal(1, "probe: cannot open %s", path);
      while ($fgets(
          line, model_fd
      ) > 0) begin
        if ($sscanf(line, "%d %d", carrier, tag) != 2) continue;
        model_carrier.push_back(carrier);
        model_tag.push_back(tag);
        model_text.push_back(line);
      end
      $fclose(model_fd);
    end
  end

  function automatic void log_model(int carrier, int tag);
    for (int k = 0; k < model_text.size(); k++) begin
      if (model_carrier[k] == carrier && model_tag[k] == tag) begin
        $fwrite(fd, "  %s", model_text[k]);
        model_carrier.delete(k);
        model_tag.delete(k);
        model_text.delete(k);
        return;
      end
    end
  endfunction

  // A netlist keeps none of the internal names below, so a run on it defines CNR_TB_PORTS_ONLY
  // and logs the descriptor lines alone.
`ifndef CNR_TB_PORTS_ONLY
  // acquisition result and launch
  always @(posedge clk) begin
    if (rst_n && cnr_tb.dut.res_valid) begin
      $fdisplay(fd, "acq %0d %0d %0d %0d %0d %0d %0.5f %0.4f %0d %0d %0d", sample_count,
                cnr_tb.dut.res_carrier, cnr_tb.dut.res_qidx, cnr_tb.dut.res_found,
                cnr_tb.dut.res_index, $signed(cnr_tb.dut.res_frac), $itor
                ($signed(cnr_tb.dut.res_freq)) * 2.0 / 65536.0, $itor(cnr_tb.dut.res_gain)
                / 4096.0, cnr_tb.dut.res_peak, cnr_tb.dut.res_runner, cnr_tb.dut.res_thresh);
    end
    if (rst_n && cnr_tb.dut.rpl_valid && cnr_tb.dut.rpl_launch) begin
      $fdisplay(fd, "launch %0d %0d %0d %0d %0.5f %0.4f", sample_count, cnr_tb.dut.rpl_carrier,
                cnr_tb.dut.rpl_qidx, $signed(cnr_tb.dut.rpl_frac), $itor($signed(
                                                                             cnr_tb.dut.rpl_freq))
                * 2.0 / 65536.0, $itor(cnr_tb.dut.rpl_gain) / 4096.0);
    end
  end

  // timing loop at its context write, stage 13. The detector error leaves stage 11 two
  // cycles earlier, and the step is the interpolant period less one sample in 2^-28 sample.
  logic signed [`CNR_SAMPLE_W-1:0] ted_error_pipe[2];

  always @(posedge clk) begin
    ted_error_pipe[0] <= cnr_tb.dut.u_timing.u_loop.s11_error_reg;
    ted_error_pipe[1] <= ted_error_pipe[0];
    if (rst_n && cnr_tb.dut.u_timing.valid_pipe[13] &&
        cnr_tb.dut.u_timing.flag_pipe[13][cnr_tb.dut.u_timing.F_SYM]) begin
      $fdisplay(fd, "tm %0d %0d %0d %0.5f %0.6f %0d %0d", sample_count,
                cnr_tb.dut.u_timing.carrier_pipe[13],
                cnr_tb.dut.u_timing.flag_pipe[13][cnr_tb.dut.u_timing.F_PRE_SYM],
                $itor(cnr_tb.dut.u_timing.u_estimator.mu_sym_pipe[13]) / 32768.0, 2.0 * (1.0 + $itor
                (cnr_tb.dut.u_timing.u_loop.step_next) / 268435456.0), ted_error_pipe[1],
                cnr_tb.dut.u_timing.u_loop.lock_next);
    end
  end

  // equalizer at its tap write, taps Q2.14 above 8 guard bits
  localparam int TapWidth = 24;
  localparam int TapGuard = 8;
  localparam int DfeTaps = 2;

  always @(posedge clk) begin
    logic [cnr_tb.dut.u_eq.L_W-1:0] state;
    logic signed [`CNR_SAMPLE_W-1:0] tap_re;
    logic signed [`CNR_SAMPLE_W-1:0] tap_im;
    if (rst_n && cnr_tb.dut.u_eq.late_wr_en_reg) begin
      state = cnr_tb.dut.u_eq.late_wr_reg;
      $fwrite(fd, "eq %0d %0d %0d %0d", sample_count, cnr_tb.dut.u_eq.late_wr_ctx_reg,
              state[cnr_tb.dut.u_eq.L_POW+:16], state[cnr_tb.dut.u_eq.L_FRZ]);
      for (int k = 0; k < cnr_tb.dut.FF_TAPS + DfeTaps; k++) begin
        tap_re = state[k*2*TapWidth+TapGuard+:`CNR_SAMPLE_W];
        tap_im = state[k*2*TapWidth+TapWidth+TapGuard+:`CNR_SAMPLE_W];
        $fwrite(fd, " %0d,%0d", tap_re, tap_im);
      end
      $fwrite(fd, "\n");
    end
  end

  // carrier loop at its context write, stage 14, with the detector error of stage 11
  localparam int CarrierFreqWidth = 24;
  logic signed [16:0] carrier_error_pipe[3];

  always @(posedge clk) begin
    carrier_error_pipe[0] <= cnr_tb.dut.u_carrier.err;
    carrier_error_pipe[1] <= carrier_error_pipe[0];
    carrier_error_pipe[2] <= carrier_error_pipe[1];
    if (rst_n && cnr_tb.dut.u_carrier.loop_wr_en_reg) begin
      $fdisplay(fd, "cr %0d %0d %0.6f %0.7f %0d %0d %0d", sample_count,
                cnr_tb.dut.u_carrier.loop_wr_ctx_reg, $itor(cnr_tb.dut.u_carrier.theta_wr_reg)
                / 16777216.0, $itor($signed(cnr_tb.dut.u_carrier.loop_wr_reg[CarrierFreqWidth-1:0]))
                / 16777216.0, carrier_error_pipe[2],
                cnr_tb.dut.u_carrier.loop_wr_reg[cnr_tb.dut.u_carrier.M_LOCKM+:16],
                cnr_tb.dut.u_carrier.loop_wr_reg[cnr_tb.dut.u_carrier.M_LOCKED]);
    end
  end
`endif

  // frequency in fractions of the symbol rate (2 samples per symbol), gain as a multiplier
  always @(posedge clk) begin
    if (rst_n && desc_tvalid && desc_tready) begin
      $fdisplay(
          fd,
          "%0d %0d %0d %0d %0d %0d+%0d/128 %0.5f %0.4f %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
          sample_count, desc_tdata[`CNR_DESC_CARRIER], desc_tdata[`CNR_DESC_TAG],
          desc_tdata[`CNR_DESC_OUTCOME], desc_tdata[`CNR_DESC_REASON],
          desc_tdata[`CNR_DESC_ARRIVAL] >> `CNR_ARRIVAL_FRAC_W,
          desc_tdata[`CNR_DESC_ARRIVAL] & ((1 << `CNR_ARRIVAL_FRAC_W) - 1), $itor
          ($signed(desc_tdata[`CNR_DESC_FREQ])) * 2.0 / 65536.0, $itor(desc_tdata[`CNR_DESC_GAIN])
          / 4096.0, desc_tdata[`CNR_DESC_PEAK], desc_tdata[`CNR_DESC_RUNNER],
          desc_tdata[`CNR_DESC_THRESH], desc_tdata[`CNR_DESC_TLOCK], desc_tdata[`CNR_DESC_CLOCK],
          desc_tdata[`CNR_DESC_FROZEN], desc_tdata[`CNR_DESC_SLIPS], desc_tdata[`CNR_DESC_COUNT],
          desc_tdata[`CNR_DESC_ERASURES], desc_tdata[`CNR_DESC_GAP],
          desc_tdata[`CNR_DESC_OVERFLOW], desc_tdata[`CNR_DESC_TRUNC]);
      log_model(int'(desc_tdata[`CNR_DESC_CARRIER]), int'(desc_tdata[`CNR_DESC_TAG]));
    end
  end

endmodule
