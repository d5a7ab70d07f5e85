Synthesis
=========

The default build (32 carriers, rtl/cnr_rx_32.f) is synthesized for ASAP7 at the slow corner (SS, RVT
cells) against one 600 MHz clock. The flow and the tool settings are kept in ``tools/``, which also lists
the tool versions. Results are written to ``build/synth/``.

Memories
--------

Every RAM goes through ``cnr_ram_sp`` (one port) or ``cnr_ram_1r1w`` (one read and one write port). By
default each wrapper holds a behavioural model, which is what every test runs. Synthesis defines
``CNR_RAM_MACROS``, and then an array of more than 4,096 bits is built from PDK macros. Arrays of 4,096 bits
or less stay flops in both cases. The ports of the wrappers are the same in both forms.

A one-port array is built from ``fakeram7`` macros and a one-read one-write array from ``fakeregfile``
macros. For each array the wrapper picks the macro shape whose bank (rows in depth, columns in width) has the
smallest footprint, counting each macro with its 2 um placement halo. This favours a few large macros over
many small ones. Unused columns are written with zeros. With more than one row, the low address bits go to
every macro, the high bits select the row that is enabled, and the row of the last read is registered to
select the output.

A one-read one-write array can be built with two or more words to a macro line (parameter ``LANES``). The
lowest address bits then pick the word, a write drives every word of the line with the data and masks all
but the addressed one, and the word of the last read is registered to select the output like the row. The
soft ring and end records of the output unit are built this way.

The macros behave as the models assume:

* ``fakeram7``: a write cycle and a cycle without ``ce_in`` leave ``rd_out`` unchanged.
* ``fakeregfile``: both clocks are tied to ``clk``, a bit whose ``wmask_in`` bit is low keeps its value (the
  mask is all ones in an array of one word to a line), a read of the address written in the same cycle
  returns the old word, and ``rdata_out`` holds while ``ren_in`` is low.

These are the rules of the behavioural models, so the mapped wrappers return the same data cycle for cycle.
The simulation models of the macros are in ``rtl/macros/``. They are used only when a simulation is
compiled with ``CNR_RAM_MACROS``.

Constraints
-----------

``syn/cnr_rx.sdc`` holds the constraints for the block and for each unit laid out alone.

================================ ====================================================================
item                             value
================================ ====================================================================
clock ``clk``                    1666.6 ps (600 MHz), times in ps
port clock ``clk_port``          virtual, 1666.6 ps, with an early and a late source latency per unit
input delay, every data port     333.3 ps maximum, 0 minimum, against ``clk_port``
output delay, every port         333.3 ps maximum, 0 minimum, against ``clk_port``
================================ ====================================================================

Every port of a unit faces a register of a neighbouring unit on the same clock tree, which leaves the port a
fifth of the period. That register is clocked by the tree, so the port budgets are taken against a virtual
clock whose source latency is the insertion delay of the tree at the unit's registers. One set of constraints
serves both corners, so the latency is given as a range: early at the fast corner's earliest arrival and late
at the slow corner's latest. Launch and capture then take whichever end is worse for the check, and neither
corner is timed optimistically. The cost is hold margin that the ports must carry at the corner the other end
belongs to (input ports at the slow corner, output ports at the fast corner). Until the clock tree is built,
``clk`` carries the late latency as an ideal latency, so that port paths keep the budgets that they have after
it. A source latency is used on ``clk_port`` because an ideal latency of a virtual clock is dropped when the
clocks are propagated. The whole block (``cnr_rx``) is synthesized with no latency on either clock, because
its far side is outside the design.

The latencies per unit are set from the clock latency report of the routed layout (see Layout). The layout
check fails a unit whose range does not span the insertion delay measured on its own routed tree, and one
whose routed port paths do not carry the latency of the constraints.

Before placement ``syn/cnr_rx_preplace.sdc`` is read instead. It adds a false path from ``rst_n``, because
the reset reaches every register without buffers until placement and would otherwise set the worst path.
``rst_n`` is timed after placement under ``syn/cnr_rx.sdc``. This is the only timing exception. Synthesis
fails on a constraint line that it cannot apply.

Runs
----

============================ ======================================================================
target                       what it builds
============================ ======================================================================
``make synth``               the whole block, with each unit kept as a module in place
``make synth-units``         each unit alone at the parameters that the 32-carrier top gives it
============================ ======================================================================

``make synth`` writes ``build/synth/cnr_rx_32/``: the netlist, cell usage, memory list, the estimate of
the layout behind the reported slack and the worst paths. ``make synth-units`` writes one folder for each
unit. Unit runs time the unit ports against the same port budget as the block, so a path that crosses
units is only seen in the whole-block run.

The slack below is the estimate that synthesis makes of the layout (wire loads, clock tree and the buffers
that the router adds). Synthesis also prints a slack with ideal clocks and wires by fan-out alone, before
any buffering. That figure is dominated by unbuffered high-fan-out nets (down to -2,050 ps at the write data
of the output ring) and is not used here. Hold is not timed before layout.

Results
-------

The whole block, ``make synth`` (units kept in place), 32 carriers. The first run was made on the RTL before
the burst control and arrival changes below, the second on the RTL of commit 71e20bf:

==================== =========================================== ============================================
item                 first run                                   RTL of 71e20bf
==================== =========================================== ============================================
cells                438,649                                     453,905
registers            104,994                                     109,257
area                 149,939 um2 (macros included)               152,757 um2 (macros included)
worst slack          +2 ps (met)                                 +23 ps (met)
worst path           ``u_timing/u_arrival.div_rem_reg[4]`` to    ``u_eq/state_pipe[2][153]`` to
                     ``div_rem_reg[5]``                          ``u_eq/u_ffsum.ff_rr_reg[3][30]`` (a tap
                                                                 product and its sum)
==================== =========================================== ============================================

The worst path of the second run starts at a register of the equalizer's state pipeline, selects a tap
operand (``AO222``), and runs through the carry-save tree and final add of a feed-forward product, 36 cells
in all, arriving at 1,617 ps against 1,640 ps. The RTL before the launch state, realignment and counter load
changes gave 446,738 cells and +26 ps, on the Farrow product mu^3/6 (``u_timing/u_farrow.s1_sixth_reg`` to
``s2_cube_reg``). The RTL before the arrival base and output arbiter changes below gave 445,295 cells and
+18 ps, from ``u_eq/u_lms.eb_re_reg`` to ``gf_rr_reg``.

The first run at high effort kept the same netlist, because its own high-effort build rated 1.4% worse.
The block synthesized flat (``make synth SYNTH_UNIT_MODULES=``) on the first RTL gave 437,186 cells,
104,246 registers and a worst slack of -77 ps, from ``u_ingest.r4_offset_reg`` to
``u_burst_ctrl.u_intake.i2_lead_low_reg``. The unit table below is from the current RTL.

Macros of the 32-carrier build. The whole block has not been synthesized again since the output unit's
arrays were packed two words to a line, so the output unit's counts are those of its own run
(``make synth-units``):

==================== ======= ========================================================================
macro                count   arrays
==================== ======= ========================================================================
fakeram7_2048x39     16      replay ring, 2 banks of 8192 x 49 bits, each 4 rows by 2 columns
fakeregfile_128x64   58      burst control window lists (9 arrays of 512 words, 48 macros), output ring
                             (2048 x 28, two words a line, 8 macros) and end records (512 x 25, two words
                             a line, 2 macros)
fakeregfile_32x46    127     matched-filter delay lines (12), acquisition history (67) and statistics
                             (5), timing contexts (18), equalizer contexts (19), carrier loop context (6)
fakeregfile_64x64    5       acquisition correlation context (64 x 288)
==================== ======= ========================================================================

Each unit alone, ``make synth-units``. The speed column is the slack that synthesis predicts for a build
aimed at speed, from cell delays without wire loads:

================ ======== ========== ========= ======== ==========================================================
unit             cells    registers  slack     speed    worst path
================ ======== ========== ========= ======== ==========================================================
regs             20,484   5,493      +21       +874     ``stat_reg[2][0]`` to ``stat_reg[2][10]`` (a statistics
                                                        counter)
ingest           11,111   3,313      +25       +697     ``beat_valid_reg`` to ``r1_count_reg[47]``
mf               12,000   3,052      +17       +732     ``s3_coef_reg`` to ``s4_prod_i_reg`` (tap product)
acq              96,098   24,469     +0        +550     ``u_est.scale_pipe_reg[8]`` to ``u_est.scaled10_reg`` (gain
                                                        scale product)
burst_ctrl       54,957   9,314      +5        +539     ``u_queue.u_eval_ram`` row select to
                                                        ``u_search.p2_end_new_reg``
replay           15,422   3,525      +26       +631     ``u_derotator.y_i_reg`` to ``e8_iq_reg``
timing           102,142  29,787     +42       +554     ``u_farrow.s3_t1_reg`` to ``s4_a_reg`` (coefficient sum)
eq               84,774   15,395     +7        +382     ``u_lms.eb_re_reg`` to ``gf_ri_reg``
carrier          25,666   7,413      +6        +484     ``loop_wr_reg`` to ``u_fit.fit_scaled_reg``
output           22,805   5,793      +9        +777     ``u_arb.has_beat_reg[1]`` to ``u_arb.beat_ring_ne_reg``
                                                        (round-robin pick to the ring pointer compare)
================ ======== ========== ========= ======== ==========================================================

Synthesis trades spare time for area. Once a path meets the clock, its cells are made smaller and its
adders and selects are rebuilt as slower, smaller chains until little slack is left. The slack of a unit
alone therefore shows how far that trade went, not how deep the logic is, and a change that shortens the
logic can leave the printed slack where it was (the output unit below). The worst path of every unit above
holds one 16x16 multiply, one add of up to 32 bits or one select, with two exceptions: the 48-bit frame
count of the ingest unit (an increment) and the fit product of the carrier unit, whose factor is
incremented in the same stage. The speed column changes with the depth of the logic.

Failing paths
-------------

The paths below missed the clock, or came within a few picoseconds of it, in at least one run. None lies on
a per-carrier read-modify-write loop.

Differentiator product in timing
  From ``u_timing/u_diff.s4_weight_reg`` to ``s5_prod_reg``, -19 ps in a whole-block run of the RTL before
  the change below. This is the stage of the arrival estimator's 8-tap differentiator that multiplies a
  sample by its weight. Each weight is now split into a signed high byte and an unsigned low byte, and the
  two partial products are formed in one stage and added in the next. The differentiator therefore delivers
  at stage 12 instead of 11, where the derivative sums are now taken, and the loop still writes its context
  at stage 13. The whole-block run of the current RTL met the clock with +26 ps by the layout estimate, and
  the differentiator (now ``u_timing/u_estimator.u_diff``) is not among its worst paths.

Arrival base product in timing
  From the read bypass of the sequencer context (``u_seq.u_seq_ctx.bypass_reg``) to
  ``u_estimator.s2_length_offset_reg``, +4 ps in the unit run. The arrival estimator multiplied the preamble
  length by the clock offset at stage 1, straight from two context reads that each pass a bypass select.
  Both factors are now registered at stage 2, the product is formed at stage 3, and the base of the arrival
  is completed at stage 4. It is first used at stage 13. The unit run of the changed RTL met the clock with
  +42 ps, and the path is no longer among its worst paths.

Grant in the output arbiter
  From ``u_arb.beat_carrier_reg`` to the read address of the end-record macros, +1 ps in the unit run. The
  grant compared every carrier with the registered carriers of the beat and report stages, encoded the
  round-robin pick as a carrier number and then selected the read pointers by that number. The arbiter now
  keeps one-hot masks of those two stages and of the carriers above the last grant, takes the lowest set
  bit of the eligible mask, and selects the pointers with the one-hot grant. The write position of a soft
  symbol is also selected at stage 1, with the update of a stage 2 record of the same carrier forwarded, and
  the truncation flag compares the delivered count with the burst length instead of testing the padding
  count. Grants, beats and reports are unchanged cycle for cycle. The speed figure of the unit rose from
  +766 ps to +869 ps, but the printed slack is +0 ps, on the grant's read enable of the output ring macros,
  which synthesis built as a chain of two-input gates.

Frequency estimator in acquisition
  From ``u_acq/u_est.u_freq.y_reg[269]`` to ``y_reg[296]``, -9 ps in a unit run of earlier RTL. The stage is
  one 27-bit add or subtract of the vectoring CORDIC, selected by the sign of y. The unit run of the current
  RTL meets the clock with +0 ps on the gain scale product (16x16), and the CORDIC stages have +10 ps. The
  whole-block run meets the clock, and this path is not among its worst paths.

Command lead in burst control intake
  From ``u_ingest.r4_offset_reg`` (the counter offset) to ``u_burst_ctrl.u_intake.i2_lead_low_reg``, -77 ps
  in the flat run. Stage 1 of ``cnr_bc_intake`` computes the low half of the lead as start minus offset
  minus frame index, a three-operand 26-bit subtraction whose offset input comes from the ingest unit.
  The lead check has since been spread over stages 1 to 4 of the intake, one two-operand add per stage,
  with the verdict still at stage 4. A flat whole-block run of the changed burst control met the clock with
  +28 ps by the layout estimate (``make synth SYNTH_UNIT_MODULES=``), and the intake path no longer appears
  among the worst paths.

Arrival divider in timing
  From ``u_timing.u_arrival.div_rem_reg[g]`` to ``div_rem_reg[g+1]``, -91 ps in the unit run and +2 ps in
  the whole-block run. Each step of the restoring divider in ``cnr_timing_arrival`` (generate block
  ``g_div``) is a 33-bit trial subtraction whose sign then selects 32 remainder bits, a fan-out of over 50.
  The divider has since been made non-restoring. Each step adds or subtracts the divisor by the sign of the
  registered remainder, and the quotient is corrected once after the last step. No divider step is among
  the worst paths that the layout estimate reports for the current RTL, alone or in the whole block.

Layout
------

The whole block is over 400,000 cells, so it is laid out unit by unit. ``make pnr`` takes each unit of the
``make synth-units`` list at the parameters that the 32-carrier top gives it, synthesizes it alone, and runs
the stock OpenROAD flow on the netlist from floorplan to GDS. ``pnr/config.mk`` is the one configuration of
every unit (the unit is named by ``PNR_TOP``), and ``syn/cnr_rx.sdc`` is the one set of constraints. Outputs
go to ``build/pnr/``. ``make pnr PNR_UNITS="cnr_regs cnr_mf"`` lays out a subset, and each unit can be run
alone with ``make pnr-unit-<module> pnr-eq-<module>``. ``make pnr`` runs outside CI.

================================ ==========================================================================
item                             setting
================================ ==========================================================================
platform                         ASAP7, RVT cells, the stock platform configuration
corners                          WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), setup and hold at both
floorplan                        50 % core utilization, aspect ratio 1, placement density 0.60
macros                           the ``fakeram7`` and ``fakeregfile`` macros of the RAM wrapper, as in
                                 synthesis, placed by the flow with a 2 um halo
clock                            1666.6 ps, propagated after clock tree synthesis
ports                            minimum and maximum input and output delays on every port but ``clk``
================================ ==========================================================================

After macro placement each macro is moved in x by the smallest step that puts its first signal pin midway
between two M5 tracks and between two M3 tracks, crossing neither (``pnr/macro_offset.tcl``). The
``fakeregfile_128x64`` macros have their pins on M4 at one edge. In a burst control layout whose 48 macros all
had their pins midway between M5 tracks, the 39 whose pins crossed an M3 track kept 76 to 147 router
violations each and the 9 whose pins lay between two M3 tracks kept 0 to 8, and the router stalled near
3,000 violations. With both rules the next layout routed clean.

The output unit now holds its soft ring and end records in 12 macros instead of 24. At 50 % core utilization
its layout kept six violations, on M4 at two pins of one ring macro, and extraction refused it. At 40 %,
which ``pnr/config.mk`` sets for this unit alone, it routes clean, and so did a layout at 50 % with a
placement density of 0.50. The macro offset step is kept, because the burst control layout needed it. The
end list has since been cut to QUEUE_DEPTH records per carrier, which leaves the unit 10 macros in its own
synthesis run, and the unit has not been laid out with them.

The reset is untimed until placement and timed from clock tree synthesis on. ``pnr/reset_untimed.tcl`` adds
the false path from ``rst_n`` after the netlist is read, the same exception that synthesis takes from
``syn/cnr_rx_preplace.sdc``. The resizer buffers the reset net after global placement, and
``pnr/reset_timed.tcl`` removes the exception before clock tree synthesis, so repair, routing and the final
report time ``rst_n`` under ``syn/cnr_rx.sdc`` alone.

After the final report, ``pnr/signoff_report.tcl`` writes the worst setup and hold paths of each corner, the
worst paths from ``rst_n``, the worst paths from the data inputs and to the outputs, the clock latency at the
registers and macros of each corner, and a count of the signal nets with two or more pins and no wire. The routed
netlist is then proved equal to the unit's RTL with the macros compared at their pins.
``pnr/check_layout.py`` reads these reports, the router's violation report, the port delays and clock
latencies of the final constraints and the equivalence result. It fails a unit on a missing report or section,
a line that it cannot parse, a negative slack at either corner, an unrouted net, a router violation, a port
without both a minimum and a maximum delay, a port path whose port end does not carry the port clock with the
latency of the constraints, a port clock latency range that does not span the measured clock latency at both
corners, or an equivalence that was not proved. ``make pnr`` checks every unit of the block whatever
``PNR_UNITS`` holds, so a unit that was left out or whose layout failed fails on its missing reports
(``make pnr-check`` runs the check alone). It prints one line per unit.

Layout results
--------------

unit         cells    area um2  setup WC hold WC setup BC hold BC DRC   nets     equivalence  time s
============ ======== ========= ======== ======= ======== ======= ===== ======== ============ =======
regs         23,555   3,257     +101.7   +75.3   +674.2   +28.8   0     23,717   equivalent   196+26
ingest       12,687   1,852     +119.9   +54.1   +926.7   +21.7   0     12,879   equivalent   234+15
mf           14,507   3,316     +131.2   +50.3   +786.2   +20.9   0     17,360   equivalent   194+80
acq          124,737  25,668    +13.6    +40.0   +733.3   +8.9    0     139,188  equivalent   511+95
replay       21,149   56,946    +95.2    +52.6   +767.1   +24.9   0     22,371   equivalent   404+67
timing       113,576  18,512    +102.7   +41.1   +779.8   +12.9   0     122,477  equivalent   498+253
eq           96,546   15,187    +27.4    +17.1   +729.1   +12.2   0     108,628  equivalent   915+287
carrier      29,450   4,830     +78.7    +44.4   +767.9   +12.2   0     31,309   equivalent   332+209
burst_ctrl   81,538   22,919    +2.1     -134.7  +589.5   -109.4  0     84,455   equivalent   1342+46
output       28,876   7,283     +301.3   +58.6   +703.4   +19.2   0     30,005   equivalent   963+35
============ ======== ========= ======== ======= ======== ======= ===== ======== ============ =======

The time is that of the flow plus that of the equivalence check. The first eight units were laid out before
``pnr/macro_offset.tcl`` was added, and have not been laid out again since. Burst control was laid out with
it. It routes clean but misses hold at both corners, on paths from its input ports (worst from
``counter_offset[23]`` to ``u_intake.i2_start_low_reg[24]``), where hold repair stopped at its buffer and
setup limits in rows that were already full. The miss is listed in doc/known_issues.rst. The output unit was
laid out on the current RTL with ``make pnr PNR_UNITS=cnr_output PNR_CORES=4``. The same layout made on 2 cores
gave the same figures in 1,765 s.
=======
``make pnr`` on the RTL of commit 71e20bf, at 32 carriers, one unit at a time with 4 cores on the shared
machine. Cells count every placed instance but fill and tap cells, macros included, and the area is theirs.
Slacks are the worst after routing, with extracted parasitics, in ps. Every signal net with two or more pins
carries a wire in every layout below. Times are wall clock, layout plus equivalence check. The hold margin of
``pnr/config.mk`` was added after the regs, ingest, mf, carrier and burst control layouts, which were made
without it.

========== ======= ======== ======== ======= ======== ======= === =========== ========
unit       cells   area um2 setup WC hold WC setup BC hold BC DRC equivalence time s
========== ======= ======== ======== ======= ======== ======= === =========== ========
regs       30,195  3,876    +172.6   +49.9   +494.6   -7.4    0   equivalent  346+84
ingest     13,964  1,983    +126.2   +44.6   +885.8   +5.6    0   equivalent  215+19
mf         14,823  3,337    +132.1   +43.2   +636.8   -6.1    0   equivalent  185+192
acq        129,883 26,964   -15.6    +39.5   +475.7   -13.9   0   equivalent  335+139
burst_ctrl 86,934  23,534   +2.0     +45.6   +376.0   -5.3    0   equivalent  1017+242
timing     116,716 18,997   +115.9   +42.2   +548.0   +7.8    0   equivalent  724+378
eq         94,821  15,072   +32.7    +42.0   +548.3   -4.4    0   equivalent  406+348
carrier    29,871  4,841    +55.1    +45.6   +614.9   +4.6    0   equivalent  280+422
========== ======= ======== ======== ======= ======== ======= === =========== ========

The clock latency at the registers and macros of each routed layout (the fast corner's earliest to the slow
corner's latest), the port clock latency that the layout was made with, whether that range spans the
measured one, the worst paths from ``rst_n`` and the verdict of ``pnr/check_layout.py``, in ps:

========== ============== ============= ===== ======== ======= ======== ======= =====
unit       clock latency  port latency  spans reset    reset   reset    reset   check
                                              setup WC hold WC setup BC hold BC
========== ============== ============= ===== ======== ======= ======== ======= =====
regs       91.5 to 183.8  40.0 to 260.0 yes   +172.6   +100.7  +494.6   +9.1    FAIL
ingest     70.0 to 145.0  40.0 to 240.0 yes   +657.4   +62.6   +885.8   +44.6   PASS
mf         61.1 to 250.7  60.0 to 230.0 no    +448.4   +132.5  +824.4   +76.8   FAIL
acq        101.2 to 416.0 70.0 to 480.0 yes   +155.2   +165.2  +556.8   +93.5   FAIL
burst_ctrl 89.3 to 414.8  65.0 to 330.0 no    +78.2    +142.8  +416.9   +34.0   FAIL
timing     131.4 to 257.7 70.0 to 450.0 yes   +263.9   +157.0  +608.4   +80.6   PASS
eq         66.7 to 325.2  60.0 to 345.0 yes   +428.0   +97.5   +747.3   +53.2   FAIL
carrier    83.5 to 167.7  60.0 to 230.0 yes   +609.0   +124.4  +878.6   +64.7   PASS
========== ============== ============= ===== ======== ======= ======== ======= =====

unit         setup WC hold WC setup BC hold BC
============ ======== ======= ======== =======
regs         +316.2   +129.7  +674.2   +44.4
ingest       +648.7   +98.4   +1027.0  +37.8
mf           +397.6   +175.3  +935.8   +67.7
acq          +257.5   +96.0   +859.1   +19.4
replay       +176.5   +423.2  +830.6   +186.7
timing       +320.0   +159.5  +893.8   +53.9
eq           +699.9   +252.7  +1066.0  +99.0
carrier      +766.0   +155.8  +1083.0  +56.9
burst_ctrl   +272.0   +173.8  +651.6   +56.0
output       +385.7   +138.8  +703.4   +51.1
============ ======== ======= ======== =======
=======
Every hold miss above is on an output port at the fast corner, where the port clock's late latency, the slow
corner's latest arrival, stands for the far register (doc/known_issues.rst). It runs in regs from
``bvalid_reg`` to ``s_axil_wready``, in mf from ``out_frame_reg[32]`` to ``mf_frame[32]``, in eq to
``eqo_decision[1]``, in acquisition from ``u_est.u_side.stage_reg[1792]`` to ``res_freq[15]``, and in burst
control from ``s_axis_cmd_tdata[4]`` to ``s_axis_cmd_tready``, which is combinational from the command. The
acquisition setup miss runs from ``cfg_hist_shift[3]`` through the history shift to ``u_hist.sample_reg[9]``.
The clock latency reached beyond the port latency of the layout in mf and burst control, so those ranges were
too narrow.

Two units were laid out twice. The eq row is the second layout, with the hold margin. The first, without it
and with a port latency of 70 to 450 ps, met every slack (setup WC +14.8, hold BC +1.7) but its tree reached
64.8 ps at BC, below the early latency. The acquisition row is the first layout. The second, with 95 to 425
ps, did worse: setup WC -26.9 ps on the same input, hold BC -15.8 ps to ``res_gain[4]``, and a tree that
reached 436.8 ps. The latencies in ``syn/cnr_rx.sdc`` for regs, mf, acquisition and burst control have since
been set from their routed trees, rounded outward, and those units have not been laid out with them. The
replay unit was not laid out on this RTL.

The output unit, with the soft buffer in 12 macros, was laid out with ``make pnr PNR_UNITS=cnr_output
PNR_CORES=4`` under the earlier port constraints, whose port delays were taken against an ideal clock, and
not with the port clock above. It had 28,876 cells and 7,283 um2, no router violation, setup and hold of
+301.3 and +58.6 ps at WC and +703.4 and +19.2 ps at BC, and its routed netlist was proved equivalent to its
RTL (963 s of layout, 35 s of equivalence). The same layout on 2 cores gave the same figures in 1,765 s.

Netlist simulation
------------------

The ``make synth`` netlist of the whole block is simulated with the ASAP7 RVT cell models and the macro models
of ``rtl/macros/``, without timing. ``dv/gate/cnr_rx_gate_shell.v`` stands in for ``cnr_rx`` with its
parameters and holds the netlist, so the testbench instantiates it unchanged. The netlist is built at the
default parameters, and the shell stops the run on any other set.

``dv/gate/cnr_reset_x_tb.sv`` starts the block with every register and macro word unknown and ``rst_n``
unknown for 4 clocks, holds ``rst_n`` low for 16 clocks with every other input idle and known, and checks the
control outputs in the last reset cycle and the 64 cycles after it: ``s_axis_cmd_tready``,
``m_axis_soft_tvalid``, ``m_axis_desc_tvalid`` and the AXI4-Lite ``awready``, ``wready``, ``bvalid``,
``arready`` and ``rvalid``. Any unknown value fails the test.

============================= ========================= ==================================================
run                           start                     result
============================= ========================= ==================================================
``make sim-gate``             unknown values, four      PASS: 1 descriptor and 256 soft beats against the
(``one_qpsk_burst``)          states                    model, worst soft error 1 LSB, 0 failures
                                                        (14.4 minutes on the shared machine)
``make sim-gate-reset-x``     unknown values, four      PASS: every control output known from the last
                              states                    reset cycle to 64 cycles after
``cnr_reset_x_tb`` on the RTL unknown values, four      PASS
                              states
============================= ========================= ==================================================

With ``rst_n`` left unknown, the same bench reports 195 unknown control samples on the netlist, so the check
can fail.

The netlist of these runs came from ``make synth`` on the RTL of commit 71e20bf (453,905 cells, +23 ps by the
layout estimate, see Results).
