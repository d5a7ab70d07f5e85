`include "cnr_defs.vh"

// reserved descriptor bits are not logged
/* verilator lint_off UNUSEDSIGNAL */
module cnr_tb_probe (
    input logic                     clk,
    input logic                     rst_n,
    input longint                   sample_count,
    input logic                     cmd_tvalid,
    input logic                     cmd_tready,
    input logic   [ `CNR_CMD_W-1:0] cmd_tdata,
    input int                       cmd_index,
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
    $fdisplay(fd, "# states window timing_lock training_end carrier_lock seed (RTL/model, %s",
              "burst symbols) differing_decisions first_differing");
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

  // decision states per window against the model's, for the diagnosis of mismatches. A state is
  // kept under window * StateCount + state, as a burst symbol or, for the seed, a sector.
  localparam int CarrierBits = 8;
  localparam int CarrierSlots = 1 << CarrierBits;
  localparam int StateCount = 4;
  localparam int SeedState = 3;

  bit    states_probed = 1'b0;
  int    window_carrier   [int];
  int    window_tag       [int];
  bit    model_launched   [int];
  int    model_state      [int];
  string model_decisions  [int];
  bit    rtl_launched     [int];
  int    rtl_state        [int];
  int    differing_count  [int];
  int    differing_symbol [int];
  int    differing_rtl    [int];
  int    differing_model  [int];
  int    rtl_decisions    [int] [$];
  int    window_order     [int];
  int    carrier_commands [CarrierSlots] [$];
  int    launch_cursor    [CarrierSlots];
  int    report_cursor    [CarrierSlots];

  function automatic string state_name(int state);
    case (state)
      0: return "timing lock";
      1: return "training end";
      2: return "carrier lock";
      default: return "seed sector";
    endcase
  endfunction

  function automatic string state_value(int value);
    if (value < 0) return "none";
    return $sformatf("%0d", value);
  endfunction

  function automatic string launch_value(bit launched);
    if (launched) return "launched";
    return "not launched";
  endfunction

  function automatic string joined(string head, string tail);
    if (head == "") return tail;
    return {head, ", ", tail};
  endfunction

  // A differing launch, lock or seed precedes every data symbol, and a differing slicer decision
  // explains only the data symbols after it. Returns 1 with the differing states, 0 when none
  // explains the mismatch and -1 when the states are not compared.
  function automatic int decision_diff(input int index, input int symbol, output string text);
    string found;
    string span;
    found = "";
    span  = "in the burst";
    if (symbol >= 0) span = "so far";
    if (!states_probed) begin
      text = "decision states are not probed in this run";
      return -1;
    end
    if (!model_launched.exists(index)) begin
      text = "the model export has no decision states for this window";
      return -1;
    end
    if (model_launched[index] != rtl_launched.exists(index)) begin
      text = $sformatf("differing decision: launch, RTL %s, model %s",
                       launch_value(rtl_launched.exists(index)),
                       launch_value(model_launched[index]));
      return 1;
    end
    if (!model_launched[index]) begin
      text = "no differing decision explains it (neither launched the burst)";
      return 0;
    end
    for (int k = 0; k < StateCount; k++) begin
      int rtl;
      int model;
      int at;
      rtl   = rtl_state[index*StateCount+k];
      model = model_state[index*StateCount+k];
      if (rtl == model) continue;
      at = (rtl < 0 || (model >= 0 && model < rtl)) ? model : rtl;
      if (k == SeedState) at = 0;
      found = joined(found, $sformatf("%s at symbol %0d, RTL %s, model %s", state_name(k), at,
                                      state_value(rtl), state_value(model)));
    end
    if (differing_count.exists(index) && (symbol < 0 || differing_symbol[index] < symbol))
      found = joined(found, $sformatf(
                     "slicer decision at data symbol %0d, RTL %0d, model %0d (%0d differing %s)",
                     differing_symbol[index], differing_rtl[index], differing_model[index],
                     differing_count[index], span));
    if (found == "") begin
      text = "no differing decision explains it";
      return 0;
    end
    text = {"differing decision: ", found};
    return 1;
  endfunction

  // accepted commands per carrier, in the order their queue entries are taken
  function automatic void take_command(bit reset, bit [CarrierBits-1:0] carrier, int index);
    if (reset) begin
      for (int c = 0; c < CarrierSlots; c++) begin
        carrier_commands[c].delete();
        launch_cursor[c] = 0;
        report_cursor[c] = 0;
      end
    end else begin
      carrier_commands[carrier].push_back(index);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || (cmd_tvalid && cmd_tready))
      take_command(!rst_n, cmd_tdata[`CNR_CMD_CARRIER], cmd_index);
    if (rst_n && cmd_tvalid && cmd_tready)
      window_order[cmd_index] = 2 << int'(cmd_tdata[`CNR_CMD_MOD]);
  end

  // slicer decisions of a window's data symbols as positions k of the angle k pi/4, -1 where
  // none was probed
  function automatic int rtl_decision(int index, int position);
    if (!rtl_decisions.exists(index) || position >= rtl_decisions[index].size()) return -1;
    return rtl_decisions[index][position];
  endfunction

  function automatic int model_decision(int index, int position);
    if (!model_decisions.exists(index) || position >= model_decisions[index].len()) return -1;
    return int'(model_decisions[index].getc(position)) - int'("0");
  endfunction

  function automatic int modulation_order(int index);
    if (!window_order.exists(index)) return 0;
    return window_order[index];
  endfunction

  // one line per descriptor: RTL/model symbol of each state, seed sector, differing decisions
  function automatic void log_states(bit [CarrierBits-1:0] carrier, int tag);
    int    index;
    string text;
    if (!states_probed || report_cursor[carrier] >= carrier_commands[carrier].size()) return;
    index = carrier_commands[carrier][report_cursor[carrier]];
    report_cursor[carrier]++;
    if (!window_tag.exists(index) || window_tag[index] != tag
        || window_carrier[index] != int'(carrier)) begin
      $fwrite(fd, "  states window unknown\n");
      return;
    end
    $fwrite(fd, "  states %0d", index);
    for (int k = 0; k < StateCount; k++)
      $fwrite(fd, " %s/%s",
              rtl_launched.exists(index) ? state_value(rtl_state[index*StateCount+k]) : "-",
              model_launched[index] ? state_value(model_state[index*StateCount+k]) : "-");
    if (differing_count.exists(index))
      $fwrite(fd, " %0d %0d\n", differing_count[index], differing_symbol[index]);
    else $fwrite(fd, " 0 -\n");
    if (decision_diff(index, -1, text) > 0) $fwrite(fd, "  # %s\n", text);
  endfunction

`ifndef CNR_TB_PORTS_ONLY
  // burst in demodulation per carrier, and the window and symbol of its last symbol record
  int current_window[CarrierSlots]  /* verilator public_flat */;
  int symbol_count  [CarrierSlots]  /* verilator public_flat */;
  int data_count    [CarrierSlots]  /* verilator public_flat */;
  int record_window [CarrierSlots]  /* verilator public_flat */;
  int record_symbol [CarrierSlots]  /* verilator public_flat */;

  initial begin
    string path;
    string line;
    string digits;
    int    model_fd;
    int    index;
    int    carrier;
    int    tag;
    int    launched;
    int    count;
    int    value[StateCount];
    for (int c = 0; c < CarrierSlots; c++) begin
      current_window[c] = -1;
      record_window[c]  = -1;
    end
    if (!$value$plusargs("model_states=%s", path)) $fatal(1, "probe: +model_states missing");
    model_fd = $fopen(path, "r");
    if (model_fd == 0) $fatal(1, "probe: cannot open %s", path);
    while ($fgets(line, model_fd) > 0) begin
      if ($sscanf(line, "window %d %d %d %d %d %d %d %d %d", index, carrier, tag, launched,
                  value[0], value[1], value[2], value[3], count) != 9)
        $fatal(1, "probe: expected a window line, read %s", line);
      digits = "";
      while (digits.len() < count) begin
        if ($fgets(line, model_fd) <= 0)
          $fatal(1, "probe: window %0d is short of decisions", index);
        digits = {digits, line.substr(0, line.len() - 2)};
      end
      window_carrier[index] = carrier;
      window_tag[index] = tag;
      model_launched[index] = launched != 0;
      for (int k = 0; k < StateCount; k++) model_state[index*StateCount+k] = value[k];
      model_decisions[index] = digits;
    end
    $fclose(model_fd);
    states_probed = 1'b1;
  end

  // the queue entry of a launch is the carrier's command at that position modulo the depth
  function automatic int launched_window(bit [CarrierBits-1:0] carrier, int qidx);
    for (int k = launch_cursor[carrier]; k < carrier_commands[carrier].size(); k++) begin
      if (k % cnr_tb.dut.QUEUE_DEPTH == qidx) begin
        launch_cursor[carrier] = k + 1;
        return carrier_commands[carrier][k];
      end
    end
    return -1;
  endfunction

  function automatic void clear_bursts();
    for (int c = 0; c < CarrierSlots; c++) begin
      current_window[c] = -1;
      record_window[c]  = -1;
    end
  endfunction

  // burst state and slicer decision of each symbol as the equalizer hands it to the carrier unit.
  // A symbol on a launch record still belongs to the ending burst.
  function automatic void take_symbol(bit [CarrierBits-1:0] carrier, bit launch, bit symbol,
                                      int qidx, int kind, int state, int decision);
    int window;
    int position;
    int model;
    window = current_window[carrier];
    if (symbol) begin
      record_window[carrier] = window;
      record_symbol[carrier] = symbol_count[carrier];
    end
    if (symbol && window >= 0) begin
      if (state >= int'(`CNR_BST_TRAINING) && rtl_state[window*StateCount] < 0)
        rtl_state[window*StateCount] = symbol_count[carrier];
      if (state >= int'(`CNR_BST_TRACKING) && rtl_state[window*StateCount+1] < 0)
        rtl_state[window*StateCount+1] = symbol_count[carrier] - 1;
      if (kind == int'(`CNR_KIND_DATA)) begin
        position = data_count[carrier];
        rtl_decisions[window].push_back(decision);
        if (model_decisions.exists(window) && position < model_decisions[window].len()) begin
          model = int'(model_decisions[window].getc(position)) - int'("0");
          if (model != decision) begin
            if (!differing_count.exists(window)) begin
              differing_count[window]  = 0;
              differing_symbol[window] = position;
              differing_rtl[window]    = decision;
              differing_model[window]  = model;
            end
            differing_count[window]++;
          end
        end
        data_count[carrier]++;
      end
      symbol_count[carrier]++;
    end
    if (launch) begin
      window = launched_window(carrier, qidx);
      current_window[carrier] = window;
      symbol_count[carrier] = 0;
      data_count[carrier] = 0;
      if (window >= 0) begin
        rtl_launched[window] = 1'b1;
        rtl_decisions[window].delete();
        for (int k = 0; k < StateCount; k++) rtl_state[window*StateCount+k] = -1;
      end
    end
  endfunction

  // carrier lock and seed at the loop's stage 13, four cycles after the same record left the
  // equalizer, so the carrier's last symbol record names the window and symbol
  function automatic void take_loop(bit [CarrierBits-1:0] carrier, int kind, bit lock, bit seed,
                                    int sector);
    int window;
    window = record_window[carrier];
    if (window < 0) return;
    if (kind == int'(`CNR_KIND_PREAMBLE) && lock && rtl_state[window*StateCount+2] < 0)
      rtl_state[window*StateCount+2] = record_symbol[carrier];
    if (seed) rtl_state[window*StateCount+SeedState] = sector;
  endfunction

  logic [cnr_tb.dut.u_carrier.R_W-1:0] loop_record;
  assign loop_record = cnr_tb.dut.u_carrier.record_pipe[13];

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_bursts();
    end else begin
      if (cnr_tb.dut.eqo_valid)
        take_symbol(CarrierBits'(cnr_tb.dut.eqo_carrier), cnr_tb.dut.eqo_launch,
                    cnr_tb.dut.eqo_sym, int'(cnr_tb.dut.eqo_qidx), int'(cnr_tb.dut.eqo_kind),
                    int'(cnr_tb.dut.eqo_state), int'(cnr_tb.dut.eqo_decision));
      if (loop_record[cnr_tb.dut.u_carrier.R_VALID] && loop_record[cnr_tb.dut.u_carrier.R_SYM])
        take_loop(CarrierBits'(loop_record[cnr_tb.dut.u_carrier.R_CAR+:`CNR_CAR_W]),
                  int'(loop_record[cnr_tb.dut.u_carrier.R_KIND+:`CNR_KIND_W]),
                  cnr_tb.dut.u_carrier.u_loop.lock_now, cnr_tb.dut.u_carrier.u_loop.seed13_reg,
                  int'(cnr_tb.dut.u_carrier.u_loop.amb_position13_reg));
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
      log_states(desc_tdata[`CNR_DESC_CARRIER], int'(desc_tdata[`CNR_DESC_TAG]));
    end
  end

endmodule
