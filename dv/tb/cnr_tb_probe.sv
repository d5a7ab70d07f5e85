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
    $fdisplay(fd, "# descriptor estimates against the sample count, no internal state is probed");
    $fdisplay(fd,
              "# count carrier tag outcome reason arrival frequency gain peak runner threshold %s",
              "timing_lock carrier_lock frozen slips data_count erasures gap overflow truncated");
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
