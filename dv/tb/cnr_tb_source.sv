`include "cnr_defs.vh"

module cnr_tb_source (
    input  logic                     clk,
    input  logic                     run,
    output logic                     tvalid,
    output logic   [2*`CNR_IN_W-1:0] tdata,
    output logic   [ `CNR_CAR_W-1:0] tuser,
    output longint                   stream_clock,
    output logic                     done
);

  int    fd;
  string path;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tuser = '0;
    stream_clock = -1;
    done = 1'b0;
    if (!$value$plusargs("samples=%s", path)) $fatal(1, "source: +samples=FILE missing");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "source: cannot open %s", path);
  end

  // one line of the channelizer file per clock, idle once it ends
  always @(posedge clk) begin
    string line;
    logic [31:0] v;
    logic [31:0] slot;
    logic [31:0] q;
    logic [31:0] i;
    int fields;
    if (run) begin
      stream_clock <= stream_clock + 1;
      fields = 0;
      while (!done && fields != 4) begin
        if ($fgets(line, fd) <= 0) begin
          done <= 1'b1;
          break;
        end
        fields = $sscanf(line, "%h %h %h %h", v, slot, q, i);
        if (fields == 4 && (v > 1 || slot >= `CNR_MAX_CARRIERS || q >= 4096 || i >= 4096))
          fields = -1;
        if (fields != 4 && line.len() > 1)
          $fatal(1, "source: unreadable line after clock %0d: %s", stream_clock, line);
      end
      if (fields == 4) begin
        tvalid <= v[0];
        tuser  <= slot[`CNR_CAR_W-1:0];
        tdata  <= {q[`CNR_IN_W-1:0], i[`CNR_IN_W-1:0]};
      end else begin
        tvalid <= 1'b0;
        tuser  <= '0;
        tdata  <= '0;
      end
    end
  end

endmodule
