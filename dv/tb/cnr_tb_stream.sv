`include "cnr_defs.vh"

module cnr_tb_stream #(
    parameter int NUM_CARRIERS = 32
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  int                            accepted,
    input  longint                        sample_count,
    input  logic                          soft_tvalid,
    input  logic                          soft_tready,
    input  logic   [`CNR_SOFT_DATA_W-1:0] soft_tdata,
    input  logic   [`CNR_SOFT_USER_W-1:0] soft_tuser,
    input  logic                          soft_tlast,
    input  logic                          desc_tvalid,
    input  logic                          desc_tready,
    // verilator lint_off UNUSEDSIGNAL
    // the checker reads the carrier and tag of a descriptor
    input  logic   [     `CNR_DESC_W-1:0] desc_tdata,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          closing,
    output int                            failures,
    output logic                          idle,
    output logic                          closed
);

  localparam int CarrierSlots = 256;
  localparam int PrintLimit = 20;

  // how a window ends on the soft stream
  localparam int KindNone = 0;
  localparam int KindData = 1;
  localparam int KindAbort = 2;
  localparam int KindMarker = 3;

  // kinds holds one bit per way the window may end
  typedef struct {
    int index;
    int tag;
    int kinds;
  } window_t;

  window_t stream_expect[CarrierSlots][$];
  window_t desc_order[CarrierSlots][$];
  bit closed_window[int];
  int tally[string];
  int failure_count = 0;
  int windows_closed = 0;
  int markers = 0;
  bit idle_now;
  bit closed_now;
  bit was_in_reset;

  assign failures = failure_count;
  assign idle = idle_now;
  assign closed = closed_now;

  function automatic void fail(string what, string stimulus, string expected, string seen);
    failure_count++;
    if (tally.exists(what)) tally[what]++;
    else tally[what] = 1;
    if (tally[what] <= PrintLimit)
      $display("MISMATCH %s | stimulus %s | expected %s | seen %s", what, stimulus, expected, seen);
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      KindData: return "data ending in tlast";
      KindAbort: return "abort beat";
      KindMarker: return "no-data marker";
      default: return "no stream";
    endcase
  endfunction

  function automatic string kinds_name(int kinds);
    string text;
    text = "";
    for (int kind = KindData; kind <= KindMarker; kind++) begin
      if (!kinds[kind]) continue;
      text = text == "" ? kind_name(kind) : {text, " or ", kind_name(kind)};
    end
    return text == "" ? kind_name(KindNone) : text;
  endfunction

  function automatic string window_name(window_t w, int carrier);
    return $sformatf("command %0d carrier %0d tag %0d", w.index, carrier, w.tag);
  endfunction

  // windows in command order, written by the runner from the model export
  initial begin
    string path;
    string line;
    int fd;
    int carrier;
    window_t w;
    idle_now = 1'b0;
    closed_now = 1'b0;
    was_in_reset = 1'b1;
    if (!$value$plusargs("exp_stream=%s", path)) $fatal(1, "stream check: +exp_stream missing");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "stream check: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line, "%d %d %d %d", w.index, carrier, w.tag, w.kinds
          ) != 4 || carrier < 0 || carrier >= CarrierSlots || w.kinds <= 0 ||
          w.kinds >= 1 << (KindMarker + 1))
        $fatal(1, "stream check: unreadable window line %s", line);
      if (w.kinds[KindNone]) continue;
      if (carrier >= NUM_CARRIERS) $fatal(1, "stream check: stream on carrier %0d", carrier);
      stream_expect[carrier].push_back(w);
      desc_order[carrier].push_back(w);
    end
    $fclose(fd);
  end

  task automatic take_beat();
    int carrier;
    int tag;
    bit erasure;
    bit abort;
    bit no_data;
    window_t w;
    carrier = int'(soft_tuser[`CNR_SOFT_CARRIER]);
    tag = int'(soft_tuser[`CNR_SOFT_TAG]);
    erasure = soft_tuser[`CNR_SOFT_ERASURE];
    abort = soft_tuser[`CNR_SOFT_ABORT];
    no_data = soft_tuser[`CNR_SOFT_NO_DATA];
    if (stream_expect[carrier].size() == 0) begin
      fail("soft beat without an open window", $sformatf("carrier %0d", carrier), "no beat",
           $sformatf("tag %0d tuser %h tlast %0d at count %0d", tag, soft_tuser, soft_tlast,
                     sample_count));
      return;
    end
    w = stream_expect[carrier][0];

    if (tag != w.tag)
      fail("soft beat tag", window_name(w, carrier), $sformatf("tag %0d", w.tag), $sformatf(
           "tag %0d (tlast %0d, no-data %0d) at count %0d", tag, soft_tlast, no_data, sample_count));
    if (no_data && (!soft_tlast || erasure || abort || soft_tdata != '0))
      fail("marker beat fields", window_name(w, carrier),
           "tlast, zero soft value, erasure and abort clear", $sformatf(
           "tlast %0d erasure %0d abort %0d data %h", soft_tlast, erasure, abort, soft_tdata));
    if (!soft_tlast) begin
      if (w.kinds == 1 << KindMarker)
        fail("window end", window_name(w, carrier), kinds_name(w.kinds), "a beat without tlast");
      return;
    end

    // exactly one tlast per window, in command order
    if (!w.kinds[no_data ? KindMarker : abort ? KindAbort : KindData])
      fail("window end", window_name(w, carrier), kinds_name(w.kinds), $sformatf(
           "tlast with abort %0d no-data %0d", abort, no_data));
    void'(stream_expect[carrier].pop_front());
    closed_window[w.index] = 1'b1;
    windows_closed++;
    if (no_data) markers++;
  endtask

  // a window's descriptor follows its tlast beat
  task automatic take_desc();
    int carrier;
    int tag;
    window_t w;
    carrier = int'(desc_tdata[`CNR_DESC_CARRIER]);
    tag = int'(desc_tdata[`CNR_DESC_TAG]);
    if (carrier >= NUM_CARRIERS || desc_order[carrier].size() == 0) return;
    w = desc_order[carrier].pop_front();
    if (w.tag != tag) return;
    if (!closed_window.exists(w.index))
      fail("descriptor before the window's tlast", window_name(w, carrier), "tlast first",
           $sformatf("descriptor at count %0d", sample_count));
  endtask

  // reset ends every accepted window without its tlast
  task automatic drop_accepted();
    for (int c = 0; c < CarrierSlots; c++) begin
      while (stream_expect[c].size() != 0 && stream_expect[c][0].index < accepted)
      void'(stream_expect[c].pop_front());
      while (desc_order[c].size() != 0 && desc_order[c][0].index < accepted)
      void'(desc_order[c].pop_front());
    end
  endtask

  task automatic report_leftovers();
    for (int c = 0; c < CarrierSlots; c++) begin
      foreach (stream_expect[c][k])
      fail("window without tlast", window_name(stream_expect[c][k], c), kinds_name(
           stream_expect[c][k].kinds), "none");
    end
    $display("stream check: %0d windows closed, %0d by a marker, %0d failures", windows_closed,
             markers, failure_count);
  endtask

  function automatic bit nothing_owed();
    for (int c = 0; c < CarrierSlots; c++) if (stream_expect[c].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!was_in_reset) drop_accepted();
      was_in_reset <= 1'b1;
    end else begin
      was_in_reset <= 1'b0;
      if (soft_tvalid && soft_tready) take_beat();
      if (desc_tvalid && desc_tready) take_desc();
    end
    if (closing && !closed_now) begin
      report_leftovers();
      closed_now <= 1'b1;
    end
    idle_now <= nothing_owed();
  end

endmodule
