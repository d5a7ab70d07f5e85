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

``syn/cnr_rx.sdc`` holds the constraints for the block.

============================ ========================================================
item                         value
============================ ========================================================
clock ``clk``                1666.6 ps (600 MHz), times in ps
input delay, every data port 333.3 ps maximum, 0 minimum
output delay, every port     333.3 ps maximum, 0 minimum
============================ ========================================================

The port budget (a fifth of the period) assumes a register next to the block on the far side of every port.
Before placement ``syn/cnr_rx_preplace.sdc`` is read instead. It adds a false path from ``rst_n``, because
the reset reaches every register without buffers until placement and would otherwise set the worst path.
``rst_n`` is timed after placement under ``syn/cnr_rx.sdc``. This is the only timing exception.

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
the burst control and arrival changes below, the second on the current RTL:

==================== =========================================== ============================================
item                 first run                                   current RTL
==================== =========================================== ============================================
cells                438,649                                     446,738
registers            104,994                                     107,528
area                 149,939 um2 (macros included)               151,177 um2 (macros included)
worst slack          +2 ps (met)                                 +26 ps (met)
worst path           ``u_timing/u_arrival.div_rem_reg[4]`` to    ``u_timing/u_farrow.s1_sixth_reg`` to
                     ``div_rem_reg[5]``                          ``s2_cube_reg`` (mu^3/6)
==================== =========================================== ============================================

The RTL before the arrival base and output arbiter changes below gave 445,295 cells and +18 ps, from
``u_eq/u_lms.eb_re_reg`` to ``gf_rr_reg``.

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
fakeregfile_128x64   60      burst control window lists (9 arrays of 512 words, 48 macros), output ring
                             (2048 x 28, two words a line, 8 macros) and end records (1024 x 25, two words
                             a line, 4 macros)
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
replay           14,457   3,437      +13       +632     ``u_derotator.y_i_reg`` to ``e7_ii_reg``
timing           102,142  29,787     +42       +554     ``u_farrow.s3_t1_reg`` to ``s4_a_reg`` (coefficient sum)
eq               84,774   15,395     +7        +382     ``u_lms.eb_re_reg`` to ``gf_ri_reg``
carrier          25,666   7,413      +6        +484     ``loop_wr_reg`` to ``u_fit.fit_scaled_reg``
output           23,207   5,856      +5        +863     ``s1_carrier_reg`` to ``s2_ctx_reg`` (next burst context)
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

After macro placement each macro is moved in x by under half a track (``pnr/macro_offset.tcl``), so that the
centre of its first signal pin lies midway between two M5 tracks. In the first layouts of the output and burst
control units, most of the ``fakeregfile_128x64`` macros that kept hundreds of router violations at their pins
had their pin column within a quarter pitch of an M5 track, and most of those near midway routed clean. The
move cut the violations of the output unit from 1,426 to 412.

The output unit now holds its soft ring and end records in 12 macros instead of 24. At 50 % core utilization
its layout kept six violations, on M4 at two pins of one ring macro, and extraction refused it. At 40 %,
which ``pnr/config.mk`` sets for this unit alone, it routes clean, and so did a layout at 50 % with a
placement density of 0.50. The macro offset step is kept, because the burst control layout needed it.

The reset is untimed until placement and timed from clock tree synthesis on. ``pnr/reset_untimed.tcl`` adds
the false path from ``rst_n`` after the netlist is read, the same exception that synthesis takes from
``syn/cnr_rx_preplace.sdc``. The resizer buffers the reset net after global placement, and
``pnr/reset_timed.tcl`` removes the exception before clock tree synthesis, so repair, routing and the final
report time ``rst_n`` under ``syn/cnr_rx.sdc`` alone.

After the final report, ``pnr/signoff_report.tcl`` writes the worst setup and hold paths of each corner, the
worst paths from ``rst_n`` and a count of the signal nets with two or more pins and no wire. The routed
netlist is then proved equal to the unit's RTL with the macros compared at their pins.
``pnr/check_layout.py`` reads these reports, the router's violation report, the port delays of the final
constraints and the equivalence result. It fails a unit on a missing report or section, a line that it cannot
parse, a negative slack at either corner, an unrouted net, a router violation, a port without both a
minimum and a maximum delay, or an equivalence that was not proved. It prints one line per unit.

Layout results
--------------

``make pnr`` on the current RTL, at 32 carriers. Cells count every placed instance but fill and tap cells,
macros included, and the area is theirs. Slacks are the worst after routing, with extracted parasitics,
in ps. Nets are the signal nets with two or more pins, every one of which must carry a wire. Times are wall
clock on the shared machine with 2 cores (3 for ``cnr_regs``, 4 for ``cnr_output``).

============ ======== ========= ======== ======= ======== ======= ===== ======== ============ =======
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

The worst paths from ``rst_n``, in ps:

============ ======== ======= ======== =======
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

Every equivalence above was proved in mode ``replace`` with free registers, which takes the RTL to power up in
whatever state serves. Where the RTL reads past the end of an array, its x may take any value.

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
                                                        (8.6 minutes)
``make sim-gate-reset-x``     unknown values, four      PASS: every control output known from the last
                              states                    reset cycle to 64 cycles after
``cnr_reset_x_tb`` on the RTL unknown values, four      PASS
                              states
============================= ========================= ==================================================

With ``rst_n`` left unknown, the same bench reports 195 unknown control samples on the netlist, so the check
can fail.

The netlist of these runs came from ``make synth`` on the RTL before the differentiator product of the timing
unit was split: 442,802 cells, 106,645 registers, 150,690 um2, and the clock missed by 19 ps by the layout
estimate on that product. The results above give the run of the current RTL.
