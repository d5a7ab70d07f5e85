`include "cnr_defs.vh"

module cnr_tb_cmd_driver (
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint                  stream_clock,
    input  longint                  count_shift,
    input  logic                    aligned,
    input  logic                    offer_in_reset,
    input  logic                    tready,
    output logic                    tvalid,
    output logic   [`CNR_CMD_W-1:0] tdata,
    output int                      accepted,
    output int                      total,
    output logic                    done,
    output logic                    shift_valid,
    output int                      shift_index,
    output longint                  shift_frames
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

  // the model gives starts in frames of the stream file, and the command carries them on the
  // sample counter, so each start moves by the counter offset less the aligned frame
  function automatic logic [`CNR_CMD_W-1:0] on_counter(logic [`CNR_CMD_W-1:0] word,
                                                       logic [47:0] shift);
    logic [`CNR_CMD_W-1:0] moved;
    moved = word;
    moved[`CNR_CMD_START] = word[`CNR_CMD_START] + shift;
    return moved;
  endfunction

  // valid follows reset combinationally, so a due command is offered in the first cycle after
  // reset. With offer_in_reset it stays offered in a reset cycle, as from a source that enters reset
  // a clock later
  logic pending;
  logic [`CNR_CMD_W-1:0] pending_word;
  longint pending_shift;
  logic pending_aligned;

  initial begin
    pending = 1'b0;
    pending_aligned = 1'b0;
    shift_valid = 1'b0;
    shift_index = 0;
    shift_frames = 0;
  end
  assign tvalid = (rst_n || offer_in_reset) && pending;
  assign tdata  = pending_word;

  always @(posedge clk) begin
    int next;
    next = accepted;
    shift_valid <= 1'b0;
    if (tvalid && tready) begin
      $fdisplay(log_fd, "%0d %0d %h", accepted, stream_clock, tdata);
      if (pending_aligned && count_shift != pending_shift)
        $error("commands: command %0d offered with counter shift %0d, accepted under %0d",
               accepted, pending_shift, count_shift);
      shift_valid <= 1'b1;
      shift_index <= accepted;
      shift_frames <= pending_shift;
      next = accepted + 1;
      accepted <= next;
    end
    if (next < total) begin
      // nothing before the stream starts, because the register writes of the test start must
      // meet carriers without windows
      pending <= stream_clock >= 0 && stream_clock + 1 >= cmd_cycle[next];
      // an offered command holds its word until it is taken
      if (!tvalid || tready) begin
        pending_word  <= on_counter(cmd_word[next], 48'(count_shift));
        pending_shift <= count_shift;
        pending_aligned <= aligned;
      end
    end else begin
      pending <= 1'b0;
    end
    // the time base aligns anew after reset, so the start of a command offered across it is stale
    if (!rst_n) pending_aligned <= 1'b0;
  end

endmodule
