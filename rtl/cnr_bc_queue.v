`include "cnr_defs.vh"

module cnr_bc_queue #(
    parameter integer NUM_CARRIERS = 32,
    parameter integer CIDX_W = 5,
    parameter integer QBITS = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                    realign_event,
    input  wire                    flush_req,
    input  wire                    flush_all,
    input  wire [  `CNR_CAR_W-1:0] flush_carrier,
    output wire [NUM_CARRIERS-1:0] flush_mask,
    output wire [NUM_CARRIERS-1:0] queue_full,
    output wire [NUM_CARRIERS-1:0] carrier_busy,

    // windows owed a no-data marker
    output wire [(NUM_CARRIERS<<QBITS)-1:0] mark_set,

    // intake
    input  wire [NUM_CARRIERS*(QBITS+1)-1:0] intake_ptr_flat,
    input  wire                              taken_valid,
    input  wire [                CIDX_W-1:0] taken_carrier,
    input  wire                              vrd_valid,
    input  wire [                CIDX_W-1:0] vrd_carrier,
    input  wire [                   QBITS:0] vrd_ptr,
    input  wire                              vrd_ok,
    input  wire [          `CNR_FRAME_W-1:0] vrd_start_int,
    input  wire [            `CNR_WIN_W-1:0] vrd_window,
    input  wire [            `CNR_SEG_W-1:0] vrd_segments,

    // burst parameters for the launch
    input wire                     ln_valid,
    input wire [       CIDX_W-1:0] ln_carrier,
    input wire [        QBITS-1:0] ln_qidx,
    input wire [   `CNR_MOD_W-1:0] ln_mod,
    input wire [   `CNR_SEG_W-1:0] ln_segments,
    input wire [   `CNR_PAY_W-1:0] ln_payload,
    input wire [  `CNR_PLEN_W-1:0] ln_pilot_len,
    input wire [`CNR_PSPACE_W-1:0] ln_pilot_space,
    input wire [             15:0] ln_span,

    // heads of the matched-filter record's carrier
    input  wire                mf_valid,
    input  wire [  CIDX_W-1:0] mf_cidx,
    output wire                head_open_has,
    output wire [   QBITS-1:0] head_open_pos,
    output wire                head_eval_has,
    output wire [   QBITS-1:0] head_eval_pos,
    output wire                head_demod_has,
    output wire                head_demod_found,
    output wire                head_demod_done,
    output wire [   QBITS-1:0] head_demod_qidx,

    // head words, one cycle after the record
    output wire [        QBITS-1:0] open_qidx,
    output wire [ `CNR_FRAME_W-1:0] open_start,
    output wire [        QBITS-1:0] eval_qidx,
    output wire [   `CNR_WIN_W-1:0] eval_window,
    output wire [   `CNR_SEG_W-1:0] eval_segments,
    output wire [  `CNR_SNUM_W-1:0] eval_first,
    output wire                     eval_first_late,
    output wire [  `CNR_SNUM_W-1:0] demod_first,
    output wire [   `CNR_MOD_W-1:0] demod_mod,
    output wire [   `CNR_SEG_W-1:0] demod_segments,
    output wire [   `CNR_PAY_W-1:0] demod_payload,
    output wire [  `CNR_PLEN_W-1:0] demod_pilot_len,
    output wire [`CNR_PSPACE_W-1:0] demod_pilot_space,
    output wire [             15:0] demod_span,
    output wire [  `CNR_CAND_W-1:0] demod_index,
    output wire [  `CNR_FRAC_W-1:0] demod_frac,
    output wire [ `CNR_PHASE_W-1:0] demod_freq,
    output wire [  `CNR_GAIN_W-1:0] demod_gain,

    // search updates
    input wire [     CIDX_W-1:0] upd_carrier,
    input wire                   open_advance,
    input wire                   eval_advance,
    input wire                   demod_advance,
    input wire                   first_write,
    input wire [      QBITS-1:0] first_pos,
    input wire [      QBITS-1:0] first_qidx,
    input wire [`CNR_SNUM_W-1:0] first_sample,
    input wire              open_late,
    input wire [ QBITS-1:0] open_late_qidx,
    input wire              eval_done,
    input wire              eval_late,
    input wire [ QBITS-1:0] eval_done_qidx,
    input wire              eval_gap,
    input wire              launch_go,
    input wire              launch_overlap,
    input wire              launch_passed,

    // acquisition results and retire reports
    input  wire                    res_valid,
    input  wire [CIDX_W+QBITS-1:0] res_addr,
    input  wire                    res_found,
    input  wire [ `CNR_CAND_W-1:0] res_index,
    input  wire [ `CNR_FRAC_W-1:0] res_frac,
    input  wire [`CNR_PHASE_W-1:0] res_freq,
    input  wire [ `CNR_GAIN_W-1:0] res_gain,
    output wire                    res_hit,
    input  wire                    ret_valid,
    input  wire                    ret_tlast,
    input  wire [CIDX_W+QBITS-1:0] ret_addr,
    input  wire [  `CNR_OUT_W-1:0] ret_outcome,
    input  wire                    ret_beat,
    output wire                    ret_status_hit,

    // report heads
    input  wire                               grant_valid,
    input  wire [                 CIDX_W-1:0] grant_carrier,
    output wire [           NUM_CARRIERS-1:0] head_ready,
    output wire [NUM_CARRIERS*`CNR_OUT_W-1:0] head_outcome_flat,
    output wire [NUM_CARRIERS*`CNR_RSN_W-1:0] head_reason_flat,
    output wire [           NUM_CARRIERS-1:0] head_reason_ram,
    output wire [           NUM_CARRIERS-1:0] head_status_outcome,
    output wire [           NUM_CARRIERS-1:0] head_status_ok,
    output wire [           NUM_CARRIERS-1:0] head_acq_ok,
    output wire [           NUM_CARRIERS-1:0] head_gap,
    output wire [     NUM_CARRIERS*QBITS-1:0] report_qidx_flat
);

  localparam integer PTR_W = QBITS + 1;
  localparam integer ADDR_W = CIDX_W + QBITS;
  localparam integer ENTRIES = NUM_CARRIERS << QBITS;

  // search side of an entry, from the verdict to the launch check
  localparam [2:0] PRE_QUEUED = 3'd0;
  localparam [2:0] PRE_ACQ = 3'd1;
  localparam [2:0] PRE_FOUND = 3'd2;
  localparam [2:0] PRE_INTAKE = 3'd3;
  localparam [2:0] PRE_LATE = 3'd4;
  localparam [2:0] PRE_NO_PEAK = 3'd5;
  localparam [2:0] PRE_OVERLAP = 3'd6;
  localparam [2:0] PRE_PASSED = 3'd7;

  // replay side, from the launch to the retire reports
  localparam [1:0] POST_NONE = 2'd0;
  localparam [1:0] POST_LAUNCHED = 2'd1;
  localparam [1:0] POST_TAIL = 2'd2;
  localparam [1:0] POST_RETIRED = 2'd3;

  // first-sample word of a list position
  localparam integer F_SAMPLE = 0;
  localparam integer F_LATE = F_SAMPLE + `CNR_SNUM_W;
  localparam integer FIRST_W = F_LATE + 1;

  integer c;
  integer e;
  genvar g;

  // queue pointers, in command order per carrier
  wire [PTR_W-1:0] intake_ptr[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] verdict_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] demod_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] report_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] window_tail_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] open_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] eval_ptr_reg[0:NUM_CARRIERS-1];
  reg [PTR_W-1:0] flush_count_reg[0:NUM_CARRIERS-1];
  reg [NUM_CARRIERS-1:0] flush_realign_reg;

  // entry words are not reset: the verdict writes all three before any read, and an entry
  // between the verdict and the intake pointers reads as pending whatever its words hold
  reg [2:0] pre_reg[0:ENTRIES-1];
  reg [1:0] post_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] gap_reg;

  // a found burst whose tlast beat waits in the soft buffer, and an entry cut by a flush or
  // realign since it was taken, which a burst waiting for its tlast never is
  reg [ENTRIES-1:0] tail_found_reg;
  reg [ENTRIES-1:0] cut_reg;

  // tlast of the window accepted on the soft stream, which every window waits for
  reg [ENTRIES-1:0] closed_reg;
  reg [ENTRIES-1:0] mark_reg;
  reg [ENTRIES-1:0] mark_next;

  generate
    for (g = 0; g < NUM_CARRIERS; g = g + 1) begin : g_carrier
      wire [PTR_W-1:0] used = intake_ptr[g] - report_ptr_reg[g];
      assign intake_ptr[g] = intake_ptr_flat[g*PTR_W+:PTR_W];
      assign queue_full[g] = used[QBITS];
      assign carrier_busy[g] = (used != {PTR_W{1'b0}});
      assign flush_mask[g] = realign_event ||
          (flush_req && (flush_all || (flush_carrier == g[`CNR_CAR_W-1:0])));
    end
  endgenerate

  // a flush or realign request reaches the queue the cycle after it takes effect, so the
  // command taken in that cycle is left out of it
  wire [NUM_CARRIERS-1:0] taken_here;

  generate
    for (g = 0; g < NUM_CARRIERS; g = g + 1) begin : g_taken
      assign taken_here[g] = taken_valid && (taken_carrier == g[CIDX_W-1:0]);
    end
  endgenerate

  // an entry from the verdict pointer up to the intake pointer still waits for its verdict
  function pending;
    input [QBITS-1:0] qidx;
    input [PTR_W-1:0] verdict;
    input [PTR_W-1:0] intake;
    reg [QBITS-1:0] distance;
    reg [PTR_W-1:0] waiting;
    begin
      distance = qidx - verdict[QBITS-1:0];
      waiting  = intake - verdict;
      pending  = ({1'b0, distance} < waiting);
    end
  endfunction

  // a verdict for a flushed entry does not join the window list
  wire [PTR_W-1:0] vrd_offset = vrd_ptr - report_ptr_reg[vrd_carrier];
  wire vrd_flushed = (vrd_offset < flush_count_reg[vrd_carrier]) || flush_mask[vrd_carrier];
  wire [ADDR_W-1:0] vrd_addr = {vrd_carrier, vrd_ptr[QBITS-1:0]};

  wire window_push = vrd_valid && vrd_ok && !vrd_flushed;
  wire [ADDR_W-1:0] push_addr = {vrd_carrier, window_tail_reg[vrd_carrier][QBITS-1:0]};

  // heads of the record's carrier
  wire [PTR_W-1:0] mf_open_ptr = open_ptr_reg[mf_cidx];
  wire [PTR_W-1:0] mf_eval_ptr = eval_ptr_reg[mf_cidx];
  wire [PTR_W-1:0] mf_demod_ptr = demod_ptr_reg[mf_cidx];
  wire mf_demod_pending = pending(
      mf_demod_ptr[QBITS-1:0], verdict_ptr_reg[mf_cidx], intake_ptr[mf_cidx]
  );
  wire [ADDR_W-1:0] mf_open_addr = {mf_cidx, mf_open_ptr[QBITS-1:0]};
  wire [ADDR_W-1:0] mf_eval_addr = {mf_cidx, mf_eval_ptr[QBITS-1:0]};
  wire [ADDR_W-1:0] mf_demod_addr = {mf_cidx, mf_demod_ptr[QBITS-1:0]};
  wire [2:0] mf_demod_pre = pre_reg[mf_demod_addr];
  wire [1:0] mf_demod_post = post_reg[mf_demod_addr];

  assign head_open_has = (mf_open_ptr != window_tail_reg[mf_cidx]);
  assign head_open_pos = mf_open_ptr[QBITS-1:0];
  assign head_eval_has = (mf_eval_ptr != mf_open_ptr);
  assign head_eval_pos = mf_eval_ptr[QBITS-1:0];
  assign head_demod_has = (mf_demod_ptr != intake_ptr[mf_cidx]);
  assign head_demod_found = !mf_demod_pending && (mf_demod_post == POST_NONE) &&
      (mf_demod_pre == PRE_FOUND);
  assign head_demod_done = !mf_demod_pending &&
      ((mf_demod_post == POST_RETIRED) || ((mf_demod_post == POST_NONE) &&
                                           (mf_demod_pre >= PRE_INTAKE)));
  assign head_demod_qidx = mf_demod_ptr[QBITS-1:0];

  // results and retire reports are taken only by an entry that waits for them
  wire [CIDX_W-1:0] res_cidx = res_addr[ADDR_W-1:QBITS];
  wire [CIDX_W-1:0] ret_cidx = ret_addr[ADDR_W-1:QBITS];
  wire res_pending = pending(res_addr[QBITS-1:0], verdict_ptr_reg[res_cidx], intake_ptr[res_cidx]);
  wire ret_pending = pending(ret_addr[QBITS-1:0], verdict_ptr_reg[ret_cidx], intake_ptr[ret_cidx]);
  wire [1:0] ret_post = post_reg[ret_addr];
  wire ret_tail_hit = ret_valid && ret_tlast && !ret_pending && (ret_post == POST_TAIL);

  assign res_hit = res_valid && !res_pending && (pre_reg[res_addr] == PRE_ACQ);
  assign ret_status_hit = ret_valid && !ret_tlast && !ret_pending && (ret_post == POST_LAUNCHED);

  // report heads
  generate
    for (g = 0; g < NUM_CARRIERS; g = g + 1) begin : g_head
      wire [ADDR_W-1:0] addr = {g[CIDX_W-1:0], report_ptr_reg[g][QBITS-1:0]};
      wire waiting = pending(report_ptr_reg[g][QBITS-1:0], verdict_ptr_reg[g], intake_ptr[g]);
      wire [2:0] pre = pre_reg[addr];
      wire [1:0] post = post_reg[addr];
      wire flushed = (flush_count_reg[g] != {PTR_W{1'b0}});
      wire cut = flushed && cut_reg[addr];
      wire searched = !waiting && (post == POST_NONE);
      wire unfinished = searched && (pre <= PRE_FOUND);
      wire done = !waiting && ((post == POST_RETIRED) || (searched && (pre >= PRE_INTAKE)));
      wire no_peak = searched && (pre == PRE_NO_PEAK);
      wire overlap = searched && (pre == PRE_OVERLAP);
      wire retired = !waiting && (post == POST_RETIRED);
      assign report_qidx_flat[g*QBITS+:QBITS] = report_ptr_reg[g][QBITS-1:0];
      assign head_ready[g] = (report_ptr_reg[g] != demod_ptr_reg[g]) && closed_reg[addr] &&
          (done || (cut && unfinished));
      assign head_outcome_flat[g*`CNR_OUT_W+:`CNR_OUT_W] = ((no_peak || overlap) && !cut) ?
          `CNR_OUT_MISSED : `CNR_OUT_ABORTED;
      assign head_reason_flat[g*`CNR_RSN_W+:`CNR_RSN_W] = cut ?
          (flush_realign_reg[g] ? `CNR_RSN_REALIGN : `CNR_RSN_FLUSH) :
          no_peak ? `CNR_RSN_NO_PEAK : overlap ? `CNR_RSN_OVERLAP : `CNR_RSN_LATE;
      assign head_reason_ram[g] = !cut && searched && (pre == PRE_INTAKE);
      assign head_status_outcome[g] = !cut && retired;
      assign head_status_ok[g] = retired;
      assign head_acq_ok[g] = retired || (searched && ((pre == PRE_FOUND) || (pre >= PRE_NO_PEAK)));
      assign head_gap[g] = gap_reg[addr];
    end
  endgenerate

  // pointers and flush
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_realign_reg <= {NUM_CARRIERS{1'b0}};
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        verdict_ptr_reg[c] <= {PTR_W{1'b0}};
        demod_ptr_reg[c] <= {PTR_W{1'b0}};
        report_ptr_reg[c] <= {PTR_W{1'b0}};
        window_tail_reg[c] <= {PTR_W{1'b0}};
        open_ptr_reg[c] <= {PTR_W{1'b0}};
        eval_ptr_reg[c] <= {PTR_W{1'b0}};
        flush_count_reg[c] <= {PTR_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NUM_CARRIERS; c = c + 1) begin
        if (vrd_valid && (vrd_carrier == c[CIDX_W-1:0])) begin
          verdict_ptr_reg[c] <= vrd_ptr + 1'b1;
        end
        if (grant_valid && (grant_carrier == c[CIDX_W-1:0])) begin
          report_ptr_reg[c] <= report_ptr_reg[c] + 1'b1;
        end
        if (flush_mask[c]) begin
          demod_ptr_reg[c] <= intake_ptr[c] - {{(PTR_W - 1) {1'b0}}, taken_here[c]};
          open_ptr_reg[c] <= window_tail_reg[c];
          eval_ptr_reg[c] <= window_tail_reg[c];
          flush_realign_reg[c] <= realign_event;
          flush_count_reg[c] <= intake_ptr[c] - report_ptr_reg[c] -
              {{(PTR_W - 1) {1'b0}}, grant_valid && (grant_carrier == c[CIDX_W-1:0])} -
              {{(PTR_W - 1) {1'b0}}, taken_here[c]};
        end else begin
          if (window_push && (vrd_carrier == c[CIDX_W-1:0])) begin
            window_tail_reg[c] <= window_tail_reg[c] + 1'b1;
          end
          if (upd_carrier == c[CIDX_W-1:0]) begin
            if (open_advance) begin
              open_ptr_reg[c] <= open_ptr_reg[c] + 1'b1;
            end
            if (eval_advance) begin
              eval_ptr_reg[c] <= eval_ptr_reg[c] + 1'b1;
            end
            if (demod_advance) begin
              demod_ptr_reg[c] <= demod_ptr_reg[c] + 1'b1;
            end
          end
          if (grant_valid && (grant_carrier == c[CIDX_W-1:0]) &&
              (flush_count_reg[c] != {PTR_W{1'b0}})) begin
            flush_count_reg[c] <= flush_count_reg[c] - 1'b1;
          end
        end
      end
    end
  end

  // window list, written at the verdict
  cnr_ram_1r1w #(
      .WIDTH (QBITS + `CNR_FRAME_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_open_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_open_addr),
      .rd_data({open_qidx, open_start}),
      .wr_en  (window_push),
      .wr_addr(push_addr),
      .wr_data({vrd_ptr[QBITS-1:0], vrd_start_int})
  );

  cnr_ram_1r1w #(
      .WIDTH (QBITS + `CNR_WIN_W + `CNR_SEG_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_eval_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_eval_addr),
      .rd_data({eval_qidx, eval_window, eval_segments}),
      .wr_en  (window_push),
      .wr_addr(push_addr),
      .wr_data({vrd_ptr[QBITS-1:0], vrd_window, vrd_segments})
  );

  // first sample of each window, by list position and by entry
  // a window that ends late at the open head writes its word with the late mark, because the
  // evaluation head passes every position and must not take a stale word for a start
  wire [FIRST_W-1:0] first_word;
  wire [FIRST_W-1:0] eval_word;

  assign first_word[F_SAMPLE+:`CNR_SNUM_W] = first_sample;
  assign first_word[F_LATE] = open_late;
  assign eval_first = eval_word[F_SAMPLE+:`CNR_SNUM_W];
  assign eval_first_late = eval_word[F_LATE];

  cnr_ram_1r1w #(
      .WIDTH (FIRST_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_first_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_eval_addr),
      .rd_data(eval_word),
      .wr_en  (first_write),
      .wr_addr({upd_carrier, first_pos}),
      .wr_data(first_word)
  );

  cnr_ram_1r1w #(
      .WIDTH (`CNR_SNUM_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_first_entry_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_demod_addr),
      .rd_data(demod_first),
      .wr_en  (first_write),
      .wr_addr({upd_carrier, first_qidx}),
      .wr_data(first_sample)
  );

  // burst parameters for the launch
  cnr_ram_1r1w #(
      .WIDTH (`CNR_MOD_W + `CNR_SEG_W + `CNR_PAY_W + `CNR_PLEN_W + `CNR_PSPACE_W + 16),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_launch_ram (
      .clk(clk),
      .rd_en(mf_valid),
      .rd_addr(mf_demod_addr),
      .rd_data({
        demod_mod, demod_segments, demod_payload, demod_pilot_len, demod_pilot_space, demod_span
      }),
      .wr_en(ln_valid),
      .wr_addr({ln_carrier, ln_qidx}),
      .wr_data({ln_mod, ln_segments, ln_payload, ln_pilot_len, ln_pilot_space, ln_span})
  );

  // acquisition results
  cnr_ram_1r1w #(
      .WIDTH (`CNR_CAND_W + `CNR_FRAC_W + `CNR_PHASE_W + `CNR_GAIN_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_estimate_ram (
      .clk    (clk),
      .rd_en  (mf_valid),
      .rd_addr(mf_demod_addr),
      .rd_data({demod_index, demod_frac, demod_freq, demod_gain}),
      .wr_en  (res_hit),
      .wr_addr(res_addr),
      .wr_data({res_index, res_frac, res_freq, res_gain})
  );

  // entry words, later writers win as an entry moves on
  wire [ADDR_W-1:0] upd_demod_addr = {upd_carrier, demod_ptr_reg[upd_carrier][QBITS-1:0]};

  always @(posedge clk) begin
    if (vrd_valid) begin
      pre_reg[vrd_addr] <= vrd_ok ? PRE_QUEUED : PRE_INTAKE;
    end
    if (open_late) begin
      pre_reg[{upd_carrier, open_late_qidx}] <= PRE_LATE;
    end
    if (eval_done || eval_late) begin
      pre_reg[{upd_carrier, eval_done_qidx}] <= eval_done ? PRE_ACQ : PRE_LATE;
    end
    if (launch_overlap || launch_passed) begin
      pre_reg[upd_demod_addr] <= launch_overlap ? PRE_OVERLAP : PRE_PASSED;
    end
    if (res_hit) begin
      pre_reg[res_addr] <= res_found ? PRE_FOUND : PRE_NO_PEAK;
    end
  end

  always @(posedge clk) begin
    if (vrd_valid) begin
      post_reg[vrd_addr] <= POST_NONE;
    end
    if (launch_go) begin
      post_reg[upd_demod_addr] <= POST_LAUNCHED;
    end
    if (ret_status_hit) begin
      // a burst that sent beats waits for its tlast report, so a late one never meets a reused entry
      post_reg[ret_addr] <= ((ret_outcome == `CNR_OUT_FOUND) || ret_beat) ? POST_TAIL : POST_RETIRED;
    end
    if (ret_tail_hit) begin
      post_reg[ret_addr] <= POST_RETIRED;
    end
  end

  wire [QBITS-1:0] taken_qidx = intake_ptr[taken_carrier][QBITS-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_found_reg <= {ENTRIES{1'b0}};
      cut_reg <= {ENTRIES{1'b0}};
    end else begin
      if (vrd_valid) begin
        tail_found_reg[vrd_addr] <= 1'b0;
      end
      if (ret_status_hit) begin
        tail_found_reg[ret_addr] <= (ret_outcome == `CNR_OUT_FOUND);
      end
      if (ret_tail_hit) begin
        tail_found_reg[ret_addr] <= 1'b0;
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (flush_mask[e>>QBITS] && !tail_found_reg[e]) begin
          cut_reg[e] <= 1'b1;
        end
      end
      if (taken_valid) begin
        cut_reg[{taken_carrier, taken_qidx}] <= 1'b0;
      end
    end
  end

  // windows that close without a data symbol get a marker beat: those passed over at the
  // demodulation head, and those a flush or realign takes before their launch
  wire mark_skip = demod_advance && !launch_go;

  always @(*) begin
    mark_next = {ENTRIES{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (flush_mask[e>>QBITS] && mark_flushed(
              e[QBITS-1:0], demod_ptr_reg[e>>QBITS], intake_ptr[e>>QBITS], taken_here[e>>QBITS]
          )) begin
        mark_next[e] = 1'b1;
      end
    end
    if (mark_skip) begin
      mark_next[upd_demod_addr] = 1'b1;
    end
  end

  function mark_flushed;
    input [QBITS-1:0] qidx;
    input [PTR_W-1:0] demod;
    input [PTR_W-1:0] intake;
    input taken;
    reg [QBITS-1:0] distance;
    reg [PTR_W-1:0] waiting;
    begin
      distance = qidx - demod[QBITS-1:0];
      waiting = intake - demod - {{(PTR_W - 1) {1'b0}}, taken};
      mark_flushed = ({1'b0, distance} < waiting);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg   <= {ENTRIES{1'b0}};
      closed_reg <= {ENTRIES{1'b0}};
    end else begin
      mark_reg <= mark_next;
      if (taken_valid) begin
        closed_reg[{taken_carrier, taken_qidx}] <= 1'b0;
      end
      if (ret_valid && ret_tlast) begin
        closed_reg[ret_addr] <= 1'b1;
      end
    end
  end

  assign mark_set = mark_reg;

  always @(posedge clk) begin
    if (vrd_valid) begin
      gap_reg[vrd_addr] <= 1'b0;
    end
    if (eval_done || eval_late) begin
      gap_reg[{upd_carrier, eval_done_qidx}] <= eval_gap;
    end
  end

endmodule
