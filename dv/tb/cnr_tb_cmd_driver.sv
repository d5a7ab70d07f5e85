`include "cnr_defs.vh"

module cnr_tb_cmd_driver (
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  stream_clock,
    input  logic                    tready,
    output logic                    tvalid,
    output logic   [`CNR_CMD_W-1:0] tdata,
    output int                      accepted,
    output int                      total,
    output logic                    done
);

  longint                  cmd_cycle[$];
  logic   [`CNR_CMD_W-1:0] cmd_word [$];
  int                      log_fd;

  initial begin
    string path;
    string outdir;
    string line;
    longint cycle_value;
    logic [`CNR_CMD_W-1:0] word;
    int fd;
    accepted = 0;
    if (!$value$plusargs("commands=%s", path)) $fatal(1, "commands: +commands=FILE missing");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "commands: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %h", cycle_value, word) != 2)
        $fatal(1, "commands: unreadable line %s", line);
      cmd_cycle.push_back(cycle_value);
      cmd_word.push_back(word);
    end
    $fclose(fd);
    total = cmd_cycle.size();
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    log_fd = $fopen({outdir, "/commands.log"}, "w");
  end

  assign done = accepted == total;

  // valid follows reset combinationally, so a due command is offered in the first cycle after reset
  logic pending;
  logic [`CNR_CMD_W-1:0] pending_word;

  initial pending = 1'b0;
  assign tvalid = rst_n && pending;
  assign tdata  = pending_word;

  always @(posedge clk) begin
    int next;
    next = accepted;
    if (tvalid && tready) begin
      $fdisplay(log_fd, "%0d %0d %h", accepted, stream_clock, tdata);
      next = accepted + 1;
      accepted <= next;
    end
    if (next < total) begin
      pending <= stream_clock + 1 >= cmd_cycle[next];
      pending_word <= cmd_word[next];
    end else begin
      pending <= 1'b0;
    end
  end

endmodule
