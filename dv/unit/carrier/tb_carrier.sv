`include "cnr_defs.vh"

module tb_carrier;

  localparam integer NUM_CARRIERS = 16;
  localparam integer FF_TAPS = 8;
  localparam integer CARRIER = 9;
  localparam [`CNR_CAR_W-1:0] CARRIER_ID = 6'd9;
  localparam integer MAX_ROWS = 4096;
  localparam integer MAX_SYMS = 2048;

  reg clk;
  reg rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  reg  [       `CNR_SHIFT_W-1:0] cfg_lms_mu_train = 4'd5;
  reg  [       `CNR_SHIFT_W-1:0] cfg_lms_mu_dd = 4'd7;
  reg  [                   15:0] cfg_train_thr = 16'd5734;
  reg  [                   15:0] cfg_freeze_hi = 16'd7373;
  reg  [                   15:0] cfg_freeze_lo = 16'd4915;
  reg  [     `CNR_TIMEOUT_W-1:0] cfg_train_timeout = 12'd200;
  reg  [       `CNR_PHASE_W-1:0] cfg_capture_limit = 16'd737;

  reg                            tm_valid;
  reg  [         `CNR_CAR_W-1:0] tm_carrier;
  reg  [                    1:0] tm_count;
  reg  [      `CNR_SAMPLE_W-1:0] tm_i0;
  reg  [      `CNR_SAMPLE_W-1:0] tm_q0;
  reg  [      `CNR_SAMPLE_W-1:0] tm_i1;
  reg  [      `CNR_SAMPLE_W-1:0] tm_q1;
  reg                            tm_sym;
  reg                            tm_sym_sel;
  reg  [        `CNR_KIND_W-1:0] tm_kind;
  reg                            tm_known;
  reg                            tm_pre_end;
  reg                            tm_last;
  reg  [         `CNR_BST_W-1:0] tm_state;
  reg                            tm_launch;
  reg                            tm_abort;
  reg  [        `CNR_QIDX_W-1:0] tm_qidx;
  reg  [         `CNR_MOD_W-1:0] tm_mod;
  reg  [         `CNR_PAY_W-1:0] tm_payload;
  reg                            tm_gap;
  reg                            tm_end;
  reg  [        `CNR_QIDX_W-1:0] tm_end_qidx;
  reg  [         `CNR_OUT_W-1:0] tm_outcome;
  reg  [         `CNR_RSN_W-1:0] tm_reason;
  reg                            tm_tlock;
  reg  [    `CNR_FRAME_LO_W-1:0] tm_arrival_lo;
  reg  [`CNR_ARRIVAL_FRAC_W-1:0] tm_arrival_frac;

  wire                           eqo_valid;
  wire [         `CNR_CAR_W-1:0] eqo_carrier;
  wire                           eqo_sym;
  wire [      `CNR_SAMPLE_W-1:0] eqo_z_i;
  wire [      `CNR_SAMPLE_W-1:0] eqo_z_q;
  wire                           eqc_preamble;
  wire                           eqc_known;
  wire                           eqc_launch;
  wire [      `CNR_SAMPLE_W-1:0] eqc_x_i;
  wire [      `CNR_SAMPLE_W-1:0] eqc_x_q;
  wire [                    2:0] eqo_decision;
  wire [        `CNR_KIND_W-1:0] eqo_kind;
  wire                           eqo_known;
  wire                           eqo_pre_end;
  wire                           eqo_last;
  wire [         `CNR_BST_W-1:0] eqo_state;
  wire                           eqo_launch;
  wire                           eqo_abort;
  wire [        `CNR_QIDX_W-1:0] eqo_qidx;
  wire [         `CNR_MOD_W-1:0] eqo_mod;
  wire [         `CNR_PAY_W-1:0] eqo_payload;
  wire                           eqo_gap;
  wire                           eqo_end;
  wire [        `CNR_QIDX_W-1:0] eqo_end_qidx;
  wire [         `CNR_OUT_W-1:0] eqo_outcome;
  wire [         `CNR_RSN_W-1:0] eqo_reason;
  wire                           eqo_tlock;
  wire                           eqo_frozen;
  wire                           eqo_trained;
  wire [    `CNR_FRAME_LO_W-1:0] eqo_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] eqo_arrival_frac;

  cnr_eq #(
      .NUM_CARRIERS(NUM_CARRIERS),
      .FF_TAPS     (FF_TAPS)
  ) u_eq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_lms_mu_train (cfg_lms_mu_train),
      .cfg_lms_mu_dd    (cfg_lms_mu_dd),
      .cfg_train_thr    (cfg_train_thr),
      .cfg_freeze_hi    (cfg_freeze_hi),
      .cfg_freeze_lo    (cfg_freeze_lo),
      .cfg_train_timeout(cfg_train_timeout),
      .tm_valid         (tm_valid),
      .tm_carrier       (tm_carrier),
      .tm_count         (tm_count),
      .tm_i0            (tm_i0),
      .tm_q0            (tm_q0),
      .tm_i1            (tm_i1),
      .tm_q1            (tm_q1),
      .tm_sym           (tm_sym),
      .tm_sym_sel       (tm_sym_sel),
      .tm_kind          (tm_kind),
      .tm_known         (tm_known),
      .tm_pre_end       (tm_pre_end),
      .tm_last          (tm_last),
      .tm_state         (tm_state),
      .tm_launch        (tm_launch),
      .tm_abort         (tm_abort),
      .tm_qidx          (tm_qidx),
      .tm_mod           (tm_mod),
      .tm_payload       (tm_payload),
      .tm_gap           (tm_gap),
      .tm_end           (tm_end),
      .tm_end_qidx      (tm_end_qidx),
      .tm_outcome       (tm_outcome),
      .tm_reason        (tm_reason),
      .tm_tlock         (tm_tlock),
      .tm_arrival_lo    (tm_arrival_lo),
      .tm_arrival_frac  (tm_arrival_frac),
      .rot_cos          (rot_cos),
      .rot_sin          (rot_sin),
      .eqc_preamble     (eqc_preamble),
      .eqc_known        (eqc_known),
      .eqc_launch       (eqc_launch),
      .eqc_x_i          (eqc_x_i),
      .eqc_x_q          (eqc_x_q),
      .eqo_valid        (eqo_valid),
      .eqo_carrier      (eqo_carrier),
      .eqo_sym          (eqo_sym),
      .eqo_z_i          (eqo_z_i),
      .eqo_z_q          (eqo_z_q),
      .eqo_decision     (eqo_decision),
      .eqo_kind         (eqo_kind),
      .eqo_known        (eqo_known),
      .eqo_pre_end      (eqo_pre_end),
      .eqo_last         (eqo_last),
      .eqo_state        (eqo_state),
      .eqo_launch       (eqo_launch),
      .eqo_abort        (eqo_abort),
      .eqo_qidx         (eqo_qidx),
      .eqo_mod          (eqo_mod),
      .eqo_payload      (eqo_payload),
      .eqo_gap          (eqo_gap),
      .eqo_end          (eqo_end),
      .eqo_end_qidx     (eqo_end_qidx),
      .eqo_outcome      (eqo_outcome),
      .eqo_reason       (eqo_reason),
      .eqo_tlock        (eqo_tlock),
      .eqo_frozen       (eqo_frozen),
      .eqo_trained      (eqo_trained),
      .eqo_arrival_lo   (eqo_arrival_lo),
      .eqo_arrival_frac (eqo_arrival_frac)
  );

  wire [      `CNR_SAMPLE_W-1:0] rot_cos;
  wire [      `CNR_SAMPLE_W-1:0] rot_sin;
  reg  [       `CNR_PHASE_W-1:0] tm_freq;
  wire                           sym_valid;
  wire [         `CNR_CAR_W-1:0] sym_carrier;
  wire                           sym_strobe;
  wire [        `CNR_KIND_W-1:0] sym_kind;
  wire [      `CNR_SAMPLE_W-1:0] sym_i;
  wire [      `CNR_SAMPLE_W-1:0] sym_q;
  wire                           sym_last;
  wire                           sym_launch;
  wire                           sym_abort;
  wire [        `CNR_QIDX_W-1:0] sym_qidx;
  wire [         `CNR_PAY_W-1:0] sym_payload;
  wire                           sym_gap;
  wire                           sym_end;
  wire [        `CNR_QIDX_W-1:0] sym_end_qidx;
  wire [         `CNR_OUT_W-1:0] sym_outcome;
  wire [         `CNR_RSN_W-1:0] sym_reason;
  wire                           sym_tlock;
  wire                           sym_clock;
  wire                           sym_frozen;
  wire [        `CNR_SLIP_W-1:0] sym_slips;
  wire [       `CNR_PHASE_W-1:0] sym_fine_freq;
  wire [    `CNR_FRAME_LO_W-1:0] sym_arrival_lo;
  wire [`CNR_ARRIVAL_FRAC_W-1:0] sym_arrival_frac;

  // the open-loop cases hold the phase at its seed, nearly stop the equalizer's adaptation and lock at
  // once, so the ambiguity sum keeps the stimulus' residual. Their payload keeps that residual, so the
  // equalizer's freeze flag is not checked there.
  reg        open_loop = 1'b0;
  reg [15:0] cr_kp_acq = 16'd1252;
  reg [15:0] cr_ki_acq = 16'd10681;
  reg [15:0] cr_kp_trk = 16'd469;
  reg [15:0] cr_ki_trk = 16'd1602;
  reg [15:0] cr_lock_thr = 16'd3932;

  cnr_carrier #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_cr_kp_acq    (cr_kp_acq),
      .cfg_cr_ki_acq    (cr_ki_acq),
      .cfg_cr_kp_trk    (cr_kp_trk),
      .cfg_cr_ki_trk    (cr_ki_trk),
      .cfg_cr_lock_thr  (cr_lock_thr),
      .cfg_capture_limit(cfg_capture_limit),
      .tm_valid         (tm_valid),
      .tm_carrier       (tm_carrier),
      .tm_launch        (tm_launch),
      .tm_freq          (tm_freq),
      .rot_cos          (rot_cos),
      .rot_sin          (rot_sin),
      .eqc_preamble     (eqc_preamble),
      .eqc_known        (eqc_known),
      .eqc_launch       (eqc_launch),
      .eqc_x_i          (eqc_x_i),
      .eqc_x_q          (eqc_x_q),
      .eqo_valid        (eqo_valid),
      .eqo_carrier      (eqo_carrier),
      .eqo_sym          (eqo_sym),
      .eqo_z_i          (eqo_z_i),
      .eqo_z_q          (eqo_z_q),
      .eqo_decision     (eqo_decision),
      .eqo_kind         (eqo_kind),
      .eqo_known        (eqo_known),
      .eqo_pre_end      (eqo_pre_end),
      .eqo_last         (eqo_last),
      .eqo_state        (eqo_state),
      .eqo_launch       (eqo_launch),
      .eqo_abort        (eqo_abort),
      .eqo_qidx         (eqo_qidx),
      .eqo_mod          (eqo_mod),
      .eqo_payload      (eqo_payload),
      .eqo_gap          (eqo_gap),
      .eqo_end          (eqo_end),
      .eqo_end_qidx     (eqo_end_qidx),
      .eqo_outcome      (eqo_outcome),
      .eqo_reason       (eqo_reason),
      .eqo_tlock        (eqo_tlock),
      .eqo_frozen       (eqo_frozen),
      .eqo_trained      (eqo_trained),
      .eqo_arrival_lo   (eqo_arrival_lo),
      .eqo_arrival_frac (eqo_arrival_frac),
      .sym_valid        (sym_valid),
      .sym_carrier      (sym_carrier),
      .sym_strobe       (sym_strobe),
      .sym_kind         (sym_kind),
      .sym_i            (sym_i),
      .sym_q            (sym_q),
      .sym_last         (sym_last),
      .sym_launch       (sym_launch),
      .sym_abort        (sym_abort),
      .sym_qidx         (sym_qidx),
      .sym_payload      (sym_payload),
      .sym_gap          (sym_gap),
      .sym_end          (sym_end),
      .sym_end_qidx     (sym_end_qidx),
      .sym_outcome      (sym_outcome),
      .sym_reason       (sym_reason),
      .sym_tlock        (sym_tlock),
      .sym_clock        (sym_clock),
      .sym_frozen       (sym_frozen),
      .sym_slips        (sym_slips),
      .sym_fine_freq    (sym_fine_freq),
      .sym_arrival_lo   (sym_arrival_lo),
      .sym_arrival_frac (sym_arrival_frac)
  );

  reg     [            31:0] rows              [0:MAX_ROWS-1] [0:23];
  integer                    row_count;
  integer                    row_next;
  string                     test;
  string                     dir;
  integer                    failures;

  // captured
  integer                    strobe_count;
  integer                    got_kind          [0:MAX_SYMS-1];
  integer                    got_pos           [0:MAX_SYMS-1];
  integer                    end_count;
  reg     [  `CNR_OUT_W-1:0] end_outcome;
  reg     [  `CNR_RSN_W-1:0] end_reason;
  reg     [ `CNR_SLIP_W-1:0] end_slips;
  reg     [`CNR_PHASE_W-1:0] end_fine;
  reg                        end_clock;
  integer                    strobes_after_end;
  integer                    record_errors;
  integer                    end_qidx_log      [0:3];
  integer                    end_outcome_log   [0:3];
  integer                    end_clock_log     [0:3];
  reg     [`CNR_PHASE_W-1:0] end_fine_log      [0:3];
  integer                    last_count;
  integer                    last_strobe_log   [0:3];
  integer                    stray_lasts;

  task automatic fail(input string reason);
    begin
      if (failures == 0) $display("FAIL %s: %s", test, reason);
      failures = failures + 1;
    end
  endtask

  task automatic load_rows(input string path);
    integer fd;
    integer n;
    integer f;
    reg [31:0] value;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("FAIL %s: cannot open %s", test, path);
        $fatal(1);
      end
      row_count = 0;
      while (!$feof(
          fd
      )) begin
        n = 0;
        for (f = 0; f < 24; f = f + 1) begin
          n = n + $fscanf(fd, "%h", value);
          rows[row_count][f] = value;
        end
        if (n == 24) row_count = row_count + 1;
      end
      $fclose(fd);
    end
  endtask

  task automatic drive_idle(input [`CNR_CAR_W-1:0] slot);
    begin
      tm_valid   <= 1'b1;
      tm_carrier <= slot;
      tm_count   <= 2'd0;
      tm_sym     <= 1'b0;
      tm_launch  <= 1'b0;
      tm_abort   <= 1'b0;
      tm_end     <= 1'b0;
      tm_state   <= `CNR_BST_IDLE;
      tm_gap     <= 1'b0;
    end
  endtask

  task automatic drive_row(input [11:0] r);
    begin
      tm_valid        <= 1'b1;
      tm_carrier      <= CARRIER_ID;
      tm_count        <= rows[r][0][1:0];
      tm_i0           <= rows[r][1][15:0];
      tm_q0           <= rows[r][2][15:0];
      tm_i1           <= rows[r][3][15:0];
      tm_q1           <= rows[r][4][15:0];
      tm_sym          <= rows[r][5][0];
      tm_sym_sel      <= rows[r][6][0];
      tm_kind         <= rows[r][7][1:0];
      tm_known        <= rows[r][8][0];
      tm_pre_end      <= rows[r][9][0];
      tm_last         <= rows[r][10][0];
      tm_state        <= rows[r][11][2:0];
      tm_launch       <= rows[r][12][0];
      tm_abort        <= rows[r][13][0];
      tm_qidx         <= rows[r][14][4:0];
      tm_mod          <= rows[r][15][1:0];
      tm_payload      <= rows[r][16][12:0];
      tm_freq         <= rows[r][17][15:0];
      tm_gap          <= rows[r][18][0];
      tm_end          <= rows[r][19][0];
      tm_end_qidx     <= rows[r][20][4:0];
      tm_outcome      <= rows[r][21][1:0];
      tm_reason       <= rows[r][22][3:0];
      tm_tlock        <= rows[r][23][0];
      tm_arrival_lo   <= 16'h0abc;
      tm_arrival_frac <= 7'h2a;
    end
  endtask

  integer cycle;
  integer slot;
  reg     running;

  initial
    forever begin
      @(posedge clk);
      if (running) begin
        slot = cycle % NUM_CARRIERS;
        if (slot == CARRIER && row_next < row_count) begin
          drive_row(row_next[11:0]);
          row_next = row_next + 1;
        end else begin
          drive_idle(slot[`CNR_CAR_W-1:0]);
        end
        cycle = cycle + 1;
      end else begin
        tm_valid <= 1'b0;
      end
    end

  function automatic integer position(input [15:0] i, input [15:0] q);
    real angle;
    integer p;
    begin
      angle = $atan2($itor($signed(q)), $itor($signed(i)));
      p = $rtoi($floor(angle / (3.14159265358979 / 4.0) + 0.5));
      position = (p + 8) % 8;
    end
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (sym_valid && sym_carrier == CARRIER_ID) begin
        if (sym_strobe) begin
          if (end_count != 0) strobes_after_end = strobes_after_end + 1;
          if (strobe_count < MAX_SYMS) begin
            got_kind[strobe_count] = {30'd0, sym_kind};
            got_pos[strobe_count]  = position(sym_i, sym_q);
          end
          strobe_count = strobe_count + 1;
        end
        // a last flag belongs on its burst's last strobe, which also carries the end
        if (sym_last) begin
          if (last_count < 4) last_strobe_log[last_count] = sym_strobe && sym_end ? strobe_count : -1;
          last_count = last_count + 1;
        end
        if (sym_end) begin
          if (end_count < 4) begin
            end_qidx_log[end_count]    = {27'd0, sym_end_qidx};
            end_outcome_log[end_count] = {30'd0, sym_outcome};
            end_clock_log[end_count]   = {31'd0, sym_clock};
            end_fine_log[end_count]    = sym_fine_freq;
          end
          end_count   = end_count + 1;
          end_outcome = sym_outcome;
          end_reason  = sym_reason;
          end_slips   = sym_slips;
          end_fine    = sym_fine_freq;
          end_clock   = sym_clock;
          if (sym_end_qidx != 5'd3 || !sym_tlock || (sym_frozen && !open_loop)) record_errors = record_errors + 1;
          if (sym_outcome == `CNR_OUT_FOUND && !(sym_strobe && sym_last) && sym_arrival_lo != 16'h0abc) begin
            record_errors = record_errors + 1;
          end
          if (sym_arrival_frac != 7'h2a) record_errors = record_errors + 1;
        end
        if (sym_launch && (sym_qidx != 5'd3 || sym_payload == 13'd0))
          record_errors = record_errors + 1;
        if (sym_abort || sym_gap) record_errors = record_errors + 1;
      end else if (sym_valid && sym_last) begin
        stray_lasts = stray_lasts + 1;
      end
    end

  task automatic run_case(input string name);
    integer fd;
    integer n;
    integer k;
    integer found;
    integer reason;
    integer slips;
    integer nsym;
    integer ndata;
    integer offset;
    integer kind;
    integer truth;
    integer cls;
    integer wrong;
    integer not_slipped;
    integer fine_diff;
    integer clock;
    reg [15:0] fine;
    reg [15:0] model_fine;
    begin
      load_rows({dir, "/", name, "_stim.txt"});
      row_next = 0;
      cycle = 0;
      strobe_count = 0;
      end_count = 0;
      strobes_after_end = 0;
      record_errors = 0;
      last_count = 0;
      stray_lasts = 0;
      running = 1'b1;
      while (row_next < row_count) @(posedge clk);
      repeat (96) @(posedge clk);

      fd = $fopen({dir, "/", name, "_exp.txt"}, "r");
      if (fd == 0) begin
        $display("FAIL %s: cannot open expectations", test);
        $fatal(1);
      end
      n = $fscanf(fd, "%d %d %h %d %d %d %d %h %d", found, reason, fine, slips, nsym, ndata, offset, model_fine, clock);
      if (n != 9) fail("expectation header");
      fine_diff = {{16{end_fine[15]}}, end_fine} - {{16{fine[15]}}, fine};
      wrong = 0;
      not_slipped = 0;
      for (k = 0; k < nsym; k = k + 1) begin
        n = $fscanf(fd, "%d %d %d", kind, truth, cls);
        if (found != 0 && k < strobe_count) begin
          if (got_kind[k] != kind) wrong = wrong + 1;
          if (cls == 0 && got_pos[k] != truth) wrong = wrong + 1;
          if (cls == 1 && got_pos[k] != (truth + offset) % 8) not_slipped = not_slipped + 1;
        end
      end
      $fclose(fd);
      $display(
          "  %s: %0d strobes, %0d ends, outcome %0d reason %0d, fine %0d (residual %0d, model %0d), slips %0d, clock %0d (expected %0d), %0d wrong, %0d uncorrected-region mismatches",
          name, strobe_count, end_count, end_outcome, end_reason, $signed(end_fine),
          $signed(fine), $signed(model_fine), end_slips, end_clock, clock, wrong, not_slipped);
      if (end_count != 1) fail($sformatf("%0d end records", end_count));
      if (strobes_after_end != 0) fail("strobes after the end");
      if (record_errors != 0) fail("record fields");
      if (found != 0) begin
        if (end_outcome != `CNR_OUT_FOUND) fail("not found");
        if (strobe_count != nsym) fail($sformatf("%0d strobes, expected %0d", strobe_count, nsym));
        if (wrong != 0) fail($sformatf("%0d wrong symbols", wrong));
        if (not_slipped != 0) fail("symbols before the snap were corrected or wrong");
        if ({28'd0, end_slips} != slips)
          fail($sformatf("%0d slips, expected %0d", end_slips, slips));
        if (last_count != 1) fail($sformatf("%0d last flags", last_count));
        else if (last_strobe_log[0] != nsym)
          fail($sformatf("last flag on strobe %0d, expected %0d with the end", last_strobe_log[0], nsym));
      end else begin
        if (end_outcome != `CNR_OUT_MISSED || {28'd0, end_reason} != reason)
          fail("not missed with the expected reason");
        if (strobe_count > nsym - ndata) fail("symbols after the preamble");
        if (last_count != 0) fail($sformatf("%0d last flags", last_count));
      end
      if (stray_lasts != 0) fail($sformatf("%0d last flags on other carriers", stray_lasts));
      if ({31'd0, end_clock} != clock) fail($sformatf("clock flag %0d, expected %0d", end_clock, clock));
      if (fine_diff > 16 || fine_diff < -16)
        fail($sformatf("fine frequency off by %0d", fine_diff));
      if (end_fine != model_fine)
        fail($sformatf("fine frequency %0d, the model's %0d", $signed(end_fine), $signed(model_fine)));
    end
  endtask

  // the second burst launches on the end record of the first
  task automatic run_shared_launch(input string name);
    integer fd;
    integer n;
    integer b;
    integer qidx;
    integer found;
    integer clock;
    integer nsym;
    integer strobes;
    reg [15:0] model_fine;
    begin
      load_rows({dir, "/", name, "_stim.txt"});
      row_next = 0;
      cycle = 0;
      strobe_count = 0;
      end_count = 0;
      last_count = 0;
      stray_lasts = 0;
      running = 1'b1;
      while (row_next < row_count) @(posedge clk);
      repeat (96) @(posedge clk);

      fd = $fopen({dir, "/", name, "_exp.txt"}, "r");
      if (fd == 0) begin
        $display("FAIL %s: cannot open expectations", test);
        $fatal(1);
      end
      $display("  %s: %0d strobes, %0d ends", name, strobe_count, end_count);
      if (end_count != 2) fail($sformatf("%0d end records, expected 2", end_count));
      if (last_count != 2) fail($sformatf("%0d last flags, expected 2", last_count));
      if (stray_lasts != 0) fail($sformatf("%0d last flags on other carriers", stray_lasts));
      strobes = 0;
      for (b = 0; b < 2; b = b + 1) begin
        n = $fscanf(fd, "%d %d %d %h %d", qidx, found, clock, model_fine, nsym);
        if (n != 5) fail("expectation line");
        strobes = strobes + nsym;
        if (b < last_count && last_strobe_log[b] != strobes)
          fail($sformatf("burst %0d last flag on strobe %0d, expected %0d with the end", b, last_strobe_log[b],
                         strobes));
        if (b < end_count) begin
          $display("  burst %0d: queue index %0d, outcome %0d, clock %0d (expected %0d), fine %0d (model %0d)", b,
                   end_qidx_log[b], end_outcome_log[b], end_clock_log[b], clock, $signed(end_fine_log[b]),
                   $signed(model_fine));
          if (end_fine_log[b] != model_fine)
            fail($sformatf("burst %0d fine frequency %0d", b, $signed(end_fine_log[b])));
          if (end_qidx_log[b] != qidx) fail($sformatf("end %0d names queue index %0d", b, end_qidx_log[b]));
          if ((end_outcome_log[b] == {30'd0, `CNR_OUT_FOUND}) != (found != 0))
            fail($sformatf("burst %0d outcome %0d", b, end_outcome_log[b]));
          if (end_clock_log[b] != clock) fail($sformatf("burst %0d clock flag %0d", b, end_clock_log[b]));
        end
      end
      $fclose(fd);
    end
  endtask

  function automatic bit reset_registers(input string name);
    case (name)
      "guard32in", "guard32out", "guard40in", "guard40out", "guard48in", "guard48out", "guard56in", "guard56out",
          "guard64out", "guardedgeout", "guardedgein", "guardloud", "guardloudin", "guardloudout", "guardlow",
          "guardbelow", "guardequal", "guard64noisy", "guard128noisy", "clock32below", "clock32at", "clock48below",
          "clock48at", "clockbpsk40", "clockbpsk48", "clock160", "clock168":
      reset_registers = 1'b1;
      default: reset_registers = 1'b0;
    endcase
  endfunction

  initial begin
    failures = 0;
    running  = 1'b0;
    tm_valid = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "plus2";
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    // the training and freeze thresholds at their reset values
    if (test == "lastlock") begin
      cfg_train_thr = 16'd16384;
      cfg_freeze_hi = 16'd19661;
      cfg_freeze_lo = 16'd16384;
    end
    // a CAPTURE below the guard of the preamble's class
    if (test == "guardlow") cfg_capture_limit = 16'd0;
    // one below and equal to the guard of a 32-symbol preamble at class 12
    if (test == "guardbelow") cfg_capture_limit = 16'd8;
    if (test == "guardequal") cfg_capture_limit = 16'd9;
    // these cases run the equalizer and carrier registers at their reset values
    if (reset_registers(test)) begin
      cfg_lms_mu_train  = 4'd7;
      cfg_lms_mu_dd     = 4'd9;
      cfg_train_thr     = 16'd16384;
      cfg_freeze_hi     = 16'd19661;
      cfg_freeze_lo     = 16'd16384;
      cfg_train_timeout = 12'd128;
      cr_kp_acq         = 16'd417;
      cr_ki_acq         = 16'd1335;
      cr_kp_trk         = 16'd313;
      cr_ki_trk         = 16'd801;
      cr_lock_thr       = 16'd26214;
    end
    // error power at the high level stays above the reset TRAIN_THR over the preamble
    if (test == "guardloud" || test == "guardloudin" || test == "guardloudout") cfg_train_thr = 16'hffff;
    if (test == "openq" || test == "open8") begin
      open_loop = 1'b1;
      cfg_lms_mu_train = 4'd15;
      cfg_lms_mu_dd    = 4'd15;
      cr_kp_acq   = 16'd0;
      cr_ki_acq   = 16'd0;
      cr_kp_trk   = 16'd0;
      cr_ki_trk   = 16'd0;
      cr_lock_thr = 16'hffff;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (test.substr(0, 5) == "shared") run_shared_launch(test);
    else run_case(test);
    if (failures == 0) begin
      $display("PASS %s", test);
      $finish;
    end else begin
      $fatal(1);
    end
  end

endmodule
