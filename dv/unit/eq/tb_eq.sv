`include "cnr_defs.vh"

module tb_eq;

  localparam integer NUM_CARRIERS = 16;
  parameter integer FF_TAPS = 8;
  localparam integer CARRIER = 5;
  localparam [`CNR_CAR_W-1:0] CARRIER_ID = 6'd5;
  localparam integer MAX_ROWS = 4096;
  localparam integer MAX_SYMS = 1024;
  localparam real UNIT = 4096.0;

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
  reg  [      `CNR_SAMPLE_W-1:0] rot_cos;
  reg  [      `CNR_SAMPLE_W-1:0] rot_sin;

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
  ) dut (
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

  // stimulus rows: count i0 q0 i1 q1 sym sel kind known pre_end last state launch abort qidx mod
  // payload freq gap end end_qidx outcome reason tlock
  reg     [          31:0] rows            [0:MAX_ROWS-1] [0:23];
  integer                  row_count;
  integer                  row_next;

  // captured symbols
  integer                  sym_count;
  integer                  got_z_i         [0:MAX_SYMS-1];
  integer                  got_z_q         [0:MAX_SYMS-1];
  integer                  got_pos         [0:MAX_SYMS-1];
  integer                  got_y           [0:MAX_SYMS-1];
  integer                  centre_count;
  integer                  centre_launches;
  integer                  got_x_i         [0:MAX_SYMS-1];
  integer                  got_x_q         [0:MAX_SYMS-1];
  integer                  got_known       [0:MAX_SYMS-1];
  integer                  frozen_count;
  integer                  got_frozen      [0:MAX_SYMS-1];
  integer                  end_count;
  integer                  record_errors;
  integer                  launch_count;
  integer                  pre_end_count;
  integer                  tracking_count;
  integer                  tracking_early;
  reg                      trained_seen;
  reg     [           4:0] own_symbol_pipe;
  reg                      last_seen;
  reg                      end_frozen;
  reg     [`CNR_OUT_W-1:0] end_outcome;
  integer                  y_history       [         0:4];

  // symbol, end and launch records in arrival order
  integer                  event_count;
  reg     [          15:0] event_flags     [0:MAX_SYMS-1];
  integer                  event_z_i       [0:MAX_SYMS-1];
  integer                  event_z_q       [0:MAX_SYMS-1];
  integer                  event_pos       [0:MAX_SYMS-1];

  string                   test;
  string                   dir;
  integer                  failures;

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
      tm_gap          <= rows[r][18][0];
      tm_end          <= rows[r][19][0];
      tm_end_qidx     <= rows[r][20][4:0];
      tm_outcome      <= rows[r][21][1:0];
      tm_reason       <= rows[r][22][3:0];
      tm_tlock        <= rows[r][23][0];
      tm_arrival_lo   <= 16'h1234;
      tm_arrival_frac <= 7'h15;
    end
  endtask

  // drive one record per clock in slot order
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

  // capture, the feed-forward sum of a symbol is in u_ffsum.y_re_reg four cycles before its output
  initial
    forever begin
      @(posedge clk);
      y_history[4] = y_history[3];
      y_history[3] = y_history[2];
      y_history[2] = y_history[1];
      y_history[1] = y_history[0];
      y_history[0] = {{16{dut.u_ffsum.y_re_reg[15]}}, dut.u_ffsum.y_re_reg};
      // the centre sample leaves with the record at stage 2, which names its carrier
      if (eqc_preamble && dut.record_pipe[2][dut.R_CAR+:`CNR_CAR_W] == CARRIER_ID &&
          centre_count < MAX_SYMS) begin
        got_x_i[centre_count] = {{16{eqc_x_i[15]}}, eqc_x_i};
        got_x_q[centre_count] = {{16{eqc_x_q[15]}}, eqc_x_q};
        got_known[centre_count] = {31'd0, eqc_known};
        centre_count = centre_count + 1;
      end
      if (eqc_launch && dut.record_pipe[2][dut.R_CAR+:`CNR_CAR_W] == CARRIER_ID)
        centre_launches = centre_launches + 1;
      if (eqo_valid && eqo_carrier == CARRIER_ID && eqo_sym && sym_count < MAX_SYMS) begin
        got_z_i[sym_count] = {{16{eqo_z_i[15]}}, eqo_z_i};
        got_z_q[sym_count] = {{16{eqo_z_q[15]}}, eqo_z_q};
        got_pos[sym_count] = {29'd0, eqo_decision};
        got_y[sym_count] = y_history[4];
        sym_count = sym_count + 1;
      end
      if (eqo_valid && eqo_carrier == CARRIER_ID && eqo_end) begin
        end_count   = end_count + 1;
        end_frozen  = eqo_frozen;
        end_outcome = eqo_outcome;
        if (eqo_end_qidx != 5'd1 || eqo_reason != `CNR_RSN_NONE || !eqo_tlock ||
            eqo_arrival_lo != 16'h1234 || eqo_arrival_frac != 7'h15) begin
          record_errors = record_errors + 1;
        end
        if (!(eqo_sym && eqo_last) && !last_seen) record_errors = record_errors + 1;
      end
      if (eqo_valid && eqo_carrier == CARRIER_ID && eqo_sym) begin
        last_seen = eqo_last;
        if (eqo_pre_end) pre_end_count = pre_end_count + 1;
        if (eqo_kind == `CNR_KIND_PREAMBLE && eqo_decision != (eqo_known ? 3'd4 : 3'd0)) begin
          record_errors = record_errors + 1;
        end
        if (eqo_state == `CNR_BST_TRACKING) tracking_count = tracking_count + 1;
        if (eqo_state == `CNR_BST_TRACKING && !trained_seen) tracking_early = tracking_early + 1;
      end

      // trained flag of the carrier's symbols, five cycles after their record
      if (own_symbol_pipe[4] && eqo_trained) trained_seen = 1'b1;
      own_symbol_pipe = {own_symbol_pipe[3:0], eqo_valid && eqo_carrier == CARRIER_ID && eqo_sym};
      if (eqo_valid && eqo_carrier == CARRIER_ID && eqo_launch) begin
        launch_count = launch_count + 1;
        if (eqo_qidx != 5'd1 || eqo_payload == 13'd0 || eqo_mod == 2'd3)
          record_errors = record_errors + 1;
      end
      if (eqo_valid && (eqo_abort || eqo_gap)) record_errors = record_errors + 1;
      if (eqo_valid && eqo_carrier == CARRIER_ID && (eqo_sym || eqo_end || eqo_launch) &&
          event_count < MAX_SYMS) begin
        event_flags[event_count] = {
          eqo_qidx, eqo_end_qidx, eqo_outcome, eqo_launch, eqo_end, eqo_last, eqo_sym
        };
        event_z_i[event_count] = {{16{eqo_z_i[15]}}, eqo_z_i};
        event_z_q[event_count] = {{16{eqo_z_q[15]}}, eqo_z_q};
        event_pos[event_count] = {29'd0, eqo_decision};
        event_count = event_count + 1;
      end
      if (dut.control13[dut.C_VALID] && dut.control13[dut.C_DEC] &&
        dut.control13[dut.C_CAR+:4] == CARRIER_ID[3:0] && frozen_count < MAX_SYMS) begin
        got_frozen[frozen_count] = {31'd0, dut.frozen_next};
        frozen_count = frozen_count + 1;
      end
    end

  task automatic run_stream;
    begin
      row_next = 0;
      cycle = 0;
      sym_count = 0;
      centre_count = 0;
      centre_launches = 0;
      frozen_count = 0;
      end_count = 0;
      record_errors = 0;
      launch_count = 0;
      pre_end_count = 0;
      tracking_count = 0;
      tracking_early = 0;
      trained_seen = 1'b0;
      own_symbol_pipe = 5'd0;
      last_seen = 1'b0;
      event_count = 0;
      running = 1'b1;
      while (row_next < row_count) @(posedge clk);
      repeat (64) @(posedge clk);
    end
  endtask

  // burst 2 launched on the record with burst 1's last symbol and end: every symbol of burst 1
  // leaves under its own taps, its end and burst 2's launch follow its last symbol on one record,
  // and burst 2 starts from a fresh context
  task automatic test_back_to_back;
    integer fd;
    integer n;
    integer k;
    integer count;
    integer burst;
    integer worst;
    integer diff;
    integer seen[1:2];
    integer expected[1:2];
    integer launches;
    integer order_errors;
    reg [31:0] e_qidx;
    reg [31:0] e_last;
    reg [31:0] e_i;
    reg [31:0] e_q;
    reg [31:0] e_pos;
    integer exp_qidx[0:MAX_SYMS-1];
    integer exp_last[0:MAX_SYMS-1];
    integer exp_i[0:MAX_SYMS-1];
    integer exp_q[0:MAX_SYMS-1];
    integer exp_pos[0:MAX_SYMS-1];
    reg [15:0] flags;
    begin
      load_rows({dir, "/back_to_back_stim.txt"});
      rot_cos = 16'd4096;
      rot_sin = 16'd0;
      fd = $fopen({dir, "/back_to_back_exp.txt"}, "r");
      count = 0;
      expected[1] = 0;
      expected[2] = 0;
      while (!$feof(
          fd
      )) begin
        n = $fscanf(fd, "%h %h %h %h %h", e_qidx, e_last, e_i, e_q, e_pos);
        if (n == 5) begin
          exp_qidx[count] = e_qidx;
          exp_last[count] = e_last;
          exp_i[count] = $signed(e_i);
          exp_q[count] = $signed(e_q);
          exp_pos[count] = e_pos;
          expected[e_qidx] = expected[e_qidx] + 1;
          count = count + 1;
        end
      end
      $fclose(fd);
      run_stream();

      // walk the records: symbols of burst 1, then its end with burst 2's launch, then burst 2
      burst = 1;
      seen[1] = 0;
      seen[2] = 0;
      launches = 0;
      order_errors = 0;
      worst = 0;
      k = 0;
      for (n = 0; n < event_count; n = n + 1) begin
        flags = event_flags[n];
        if (flags[0]) begin
          if (k < count && exp_qidx[k] == burst) begin
            diff = event_z_i[n] - exp_i[k];
            if (diff < 0) diff = -diff;
            if (diff > worst) worst = diff;
            diff = event_z_q[n] - exp_q[k];
            if (diff < 0) diff = -diff;
            if (diff > worst) worst = diff;
            if (event_pos[n] != exp_pos[k]) order_errors = order_errors + 1;
            if (flags[1] != (exp_last[k] != 0)) order_errors = order_errors + 1;
          end else begin
            order_errors = order_errors + 1;
          end
          seen[burst] = seen[burst] + 1;
          k = k + 1;
        end
        if (flags[2]) begin
          if (flags[10:6] != burst[4:0] || flags[5:4] != `CNR_OUT_FOUND || !(flags[0] && flags[1]))
            order_errors = order_errors + 1;
        end
        if (flags[3]) begin
          launches = launches + 1;
          if (launches == 1 && (flags[15:11] != 5'd1 || flags[0] || flags[2]))
            order_errors = order_errors + 1;
          if (launches == 2 && (flags[15:11] != 5'd2 || burst != 1 || !flags[2]))
            order_errors = order_errors + 1;
        end
        if (flags[2] && burst == 1) burst = 2;
      end
      $display(
          "  back_to_back: burst 1 %0d of %0d symbols, burst 2 %0d of %0d, %0d launches, worst |z - model| %0d LSB",
          seen[1], expected[1], seen[2], expected[2], launches, worst);
      if (seen[1] != expected[1] || seen[2] != expected[2]) fail("symbol counts");
      if (launches != 2) fail($sformatf("%0d launches, expected 2", launches));
      if (order_errors != 0)
        fail($sformatf("%0d records out of order or mislabelled", order_errors));
      if (worst > 41) fail($sformatf("z differs from the model by %0d LSB", worst));
    end
  endtask

  task automatic set_rotation(input string path);
    integer fd;
    integer n;
    reg [15:0] c;
    reg [15:0] s;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("FAIL %s: cannot open %s", test, path);
        $fatal(1);
      end
      n = $fscanf(fd, "%h %h", c, s);
      $fclose(fd);
      if (n != 2) fail("rotation file");
      rot_cos = c;
      rot_sin = s;
    end
  endtask

  // the feedback tap is set to 0.45 once the launch has written the context
  localparam [23:0] DFE_TAP = 24'd1887437;

  task automatic test_postcursor;
    integer fd;
    integer n;
    integer k;
    real y_doc[0:3];
    real a_doc[0:3];
    real y_got;
    real z_got;
    begin
      load_rows({dir, "/postcursor_stim.txt"});
      fd = $fopen({dir, "/postcursor_exp.txt"}, "r");
      for (k = 0; k < 4; k = k + 1) begin
        n = $fscanf(fd, "%f %f", y_doc[k], a_doc[k]);
        if (n != 2) fail("expected values");
      end
      $fclose(fd);
      rot_cos = 16'd4096;
      rot_sin = 16'd0;
      row_next = 0;
      cycle = 0;
      sym_count = 0;
      centre_count = 0;
      centre_launches = 0;
      frozen_count = 0;
      end_count = 0;
      record_errors = 0;
      launch_count = 0;
      pre_end_count = 0;
      tracking_count = 0;
      tracking_early = 0;
      trained_seen = 1'b0;
      own_symbol_pipe = 5'd0;
      last_seen = 1'b0;
      running = 1'b1;
      while (row_next < 6) @(posedge clk);
      dut.u_late_ctx.u_ram.g_model.mem[CARRIER][dut.L_DFE+:24] = DFE_TAP;
      while (row_next < row_count) @(posedge clk);
      repeat (64) @(posedge clk);
      if (sym_count != 4) fail($sformatf("%0d symbols, expected 4", sym_count));
      for (k = 0; k < 4 && k < sym_count; k = k + 1) begin
        y_got = got_y[k] / UNIT;
        z_got = got_z_i[k] / UNIT;
        $display("  k=%0d y=%.4f (table %.2f) z=%.4f (a %.2f) decision %0d", k, y_got, y_doc[k],
                 z_got, a_doc[k], got_pos[k]);
        if (y_got - y_doc[k] > 0.005 || y_doc[k] - y_got > 0.005) fail($sformatf("y[%0d]", k));
        if (z_got - a_doc[k] > 0.005 || a_doc[k] - z_got > 0.005) fail($sformatf("z[%0d]", k));
        if (got_z_q[k] > 20 || got_z_q[k] < -20) fail($sformatf("z[%0d] imaginary", k));
        if (got_pos[k] != (a_doc[k] < 0.0 ? 4 : 0)) fail($sformatf("decision %0d", k));
      end
      if (end_count != 1 || end_outcome != `CNR_OUT_FOUND) fail("end record");
      if (record_errors != 0 || launch_count != 1) fail("record fields");
    end
  endtask

  task automatic test_model(input string name, input integer tolerance, input bit expect_frozen);
    integer fd;
    integer n;
    integer k;
    integer count;
    integer worst;
    integer diff;
    integer flips;
    integer mismatch;
    reg [31:0] e_i;
    reg [31:0] e_q;
    reg [31:0] e_pos;
    reg [31:0] e_truth;
    reg [31:0] e_frozen;
    reg [31:0] e_y;
    reg [31:0] e_kind;
    reg [31:0] e_xi;
    reg [31:0] e_xq;
    integer exp_xi[0:MAX_SYMS-1];
    integer exp_xq[0:MAX_SYMS-1];
    integer centres;
    integer centre_errors;
    integer exp_i[0:MAX_SYMS-1];
    integer exp_q[0:MAX_SYMS-1];
    integer exp_truth[0:MAX_SYMS-1];
    integer exp_frozen[0:MAX_SYMS-1];
    integer exp_kind[0:MAX_SYMS-1];
    integer exp_pos[0:MAX_SYMS-1];
    integer exp_y[0:MAX_SYMS-1];
    integer decisions;
    integer worst_y;
    real err_head;
    real err_tail;
    real dz;
    begin
      load_rows({dir, "/", name, "_stim.txt"});
      set_rotation({dir, "/", name, "_rot.txt"});
      fd = $fopen({dir, "/", name, "_exp.txt"}, "r");
      count = 0;
      while (!$feof(
          fd
      )) begin
        n = $fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h",
            e_i,
            e_q,
            e_pos,
            e_truth,
            e_frozen,
            e_y,
            e_kind,
            e_xi,
            e_xq
        );
        if (n == 9) begin
          exp_i[count] = $signed(e_i);
          exp_q[count] = $signed(e_q);
          exp_truth[count] = e_truth;
          exp_frozen[count] = e_frozen;
          exp_kind[count] = e_kind;
          exp_pos[count] = e_pos;
          exp_y[count] = $signed(e_y);
          exp_xi[count] = $signed(e_xi);
          exp_xq[count] = $signed(e_xq);
          count = count + 1;
        end
      end
      $fclose(fd);
      run_stream();
      if (sym_count != count) fail($sformatf("%0d symbols, expected %0d", sym_count, count));
      worst = 0;
      worst_y = 0;
      centres = 0;
      centre_errors = 0;
      decisions = 0;
      flips = 0;
      mismatch = 0;
      err_head = 0.0;
      err_tail = 0.0;
      for (k = 0; k < count && k < sym_count; k = k + 1) begin
        diff = got_z_i[k] - exp_i[k];
        if (diff < 0) diff = -diff;
        if (diff > worst) worst = diff;
        diff = got_y[k] - exp_y[k];
        if (diff < 0) diff = -diff;
        if (diff > worst_y) worst_y = diff;
        if (got_pos[k] != exp_pos[k]) decisions = decisions + 1;
        if (exp_kind[k] == 0) begin
          if (centres >= centre_count || got_x_i[centres] != exp_xi[k] || got_x_q[centres] != exp_xq[k] ||
              got_known[centres] != (exp_truth[k] == 4 ? 1 : 0)) begin
            centre_errors = centre_errors + 1;
          end
          centres = centres + 1;
        end
        diff = got_z_q[k] - exp_q[k];
        if (diff < 0) diff = -diff;
        if (diff > worst) worst = diff;
        if (exp_kind[k] == 2 && got_pos[k] != exp_truth[k]) flips = flips + 1;
        dz = (got_z_i[k] - 4096.0 * $cos(3.14159265358979 * exp_truth[k] / 4.0)) ** 2 +
            (got_z_q[k] - 4096.0 * $sin(3.14159265358979 * exp_truth[k] / 4.0)) ** 2;
        if (k < 10) err_head = err_head + dz / (UNIT * UNIT) / 10.0;
        if (k >= count - 100) err_tail = err_tail + dz / (UNIT * UNIT) / 100.0;
      end
      for (k = 0; k < count && k < frozen_count; k = k + 1) begin
        if (got_frozen[k] != exp_frozen[k]) mismatch = mismatch + 1;
      end
      $display(
          "  %s: %0d symbols, worst |z - model| %0d LSB (y %0d), error power first 10 %.4f last 100 %.5f, %0d data decisions wrong, %0d freeze flags differ, frozen %0d, %0d preamble centre samples",
          name, sym_count, worst, worst_y, err_head, err_tail, flips, mismatch, end_frozen,
          centre_count);
      if (worst > tolerance) fail($sformatf("z differs from the model by %0d LSB", worst));
      if (worst_y > tolerance)
        fail($sformatf("feed-forward sum differs from the model by %0d LSB", worst_y));
      if (centres != centre_count || centre_errors != 0 || centre_launches != 1)
        fail($sformatf(
             "%0d of %0d preamble centre samples differ from the stream, %0d sent, %0d launches",
             centre_errors,
             centres,
             centre_count,
             centre_launches
             ));
      if (decisions != 0) fail($sformatf("%0d references differ from the model", decisions));
      if (err_tail > 0.01 || err_tail > err_head / 20.0) fail("no convergence");
      if (frozen_count != count) fail("freeze flag count");
      if (mismatch != 0) fail($sformatf("%0d freeze flags differ from the model", mismatch));
      if (end_count != 1 || end_outcome != `CNR_OUT_FOUND) fail("end record");
      if (end_frozen != expect_frozen) fail("frozen flag in the end record");
      if (record_errors != 0 || launch_count != 1) fail("record fields");
      if (tracking_count == 0) fail("training never handed over to tracking");
      if (tracking_early != 0) fail("tracking before the trained flag");
      if (!expect_frozen && flips != 0) fail("wrong decisions");
    end
  endtask

  initial begin
    failures = 0;
    event_count = 0;
    running = 1'b0;
    tm_valid = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "postcursor";
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    case (test)
      "postcursor": test_postcursor();
      "lms": test_model("lms", 41, 1'b0);
      "freeze": test_model("freeze", 41, 1'b1);
      "pilots": test_model("pilots", 41, 1'b0);
      "back_to_back": test_back_to_back();
      default: fail("unknown test");
    endcase
    if (failures == 0) begin
      $display("PASS %s", test);
      $finish;
    end else begin
      $fatal(1);
    end
  end

endmodule
