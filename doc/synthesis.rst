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

``syn/cnr_rx.sdc`` holds the clock and the port budgets for the block and for each unit laid out alone.

================================ ====================================================================
item                             value
================================ ====================================================================
clock ``clk``                    1666.6 ps (600 MHz), times in ps
input delay, every data port     333.3 ps maximum, 0 minimum, against ``clk``
output delay, every port         333.3 ps maximum, 0 minimum, against ``clk``
reference pin (layout only)      clock pin of the unit's first flip-flop in sorted name order
================================ ====================================================================

Every port of a unit faces a register of a neighbouring unit on the same clock tree, which leaves the port a
fifth of the period. In layout that far register is represented by a register of the unit itself:
``pnr/cnr_rx_layout.sdc`` takes the clock pin of the first flip-flop by name (macros left out, and it stops
with an error if there is none) and reads ``syn/cnr_rx.sdc`` with every port delay given ``-reference_pin``
at that pin. At each corner the timer then launches and captures the port's far end with the propagated clock
at that pin, which is the insertion delay of that corner's own tree. One constraint file serves both corners,
so a virtual clock could carry only one latency, and a range across the corners made output ports hold their
data at the fast corner until the slow corner's latest arrival. Before clock tree synthesis, and in synthesis,
the clock is ideal and reaches every register at zero latency, so the plain form is the same constraint and no
ideal latency is set on ``clk``. Synthesis reads the plain form, because it does not apply a reference pin.
The whole block (``cnr_rx``) has no reference pin in either case, because its far side is outside the design.

The top registers ``rst_n`` once for each unit (doc/interface.rst, Reset), so every unit's ``rst_n`` port
faces a register of the top as its data ports face a neighbour's. From the pin, ``rst_n`` reaches only these
ten registers and the gates that hold the port handshakes off while it is low, and those short paths are
timed with the port budgets like any data input. ``make synth`` reads ``syn/cnr_rx.sdc`` alone, with no
exception, so it times the whole block from every input, the paths from ``rst_n`` and from the reset
registers into every register of the units included.

A unit synthesized alone (``make synth-units`` and the synthesis step of ``make pnr``) reads
``syn/cnr_rx_preplace.sdc`` instead. It adds a false path from ``rst_n``, because in a unit alone the reset
port reaches every register without buffers until placement and would otherwise set the worst path. The unit
layouts time ``rst_n`` from clock tree synthesis on under the full constraints (see Layout). ``make
synth-ldpc`` and the decoder's unit runs read the same file, so the decoder's reset is not timed from its pin
in those runs. This is the only timing exception. Synthesis fails on a constraint line that it cannot apply.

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

The current result is that of ``make synth SYNTH_THREADS=3`` on the RTL of commit 722c04a, the last row of
the fourth table below. The other tables of whole-block runs (``make synth``, units kept in place, 32
carriers) give earlier runs, each on the RTL that it names.

==================== ============================================
item                 RTL of 71e20bf
==================== ============================================
cells                453,905
registers            109,257
area                 152,757 um2 (macros included)
worst slack          +23 ps (met)
worst path           ``u_eq/state_pipe[2][153]`` to
                     ``u_eq/u_ffsum.ff_rr_reg[3][30]`` (a tap
                     product and its sum)
==================== ============================================

That worst path starts at a register of the equalizer's state pipeline, selects a tap operand (``AO222``),
and runs through the carry-save tree and final add of a feed-forward product, 36 cells in all, arriving at
1,617 ps against 1,640 ps.

Six later runs were made with the false path from ``rst_n`` that the whole-block run took before the reset
was registered at the top (``make synth SYNTH_THREADS=2``):

======= ======= ========= ========== ======= ===================================================================
RTL     cells   registers area um2   slack   worst path
======= ======= ========= ========== ======= ===================================================================
2f57317 457,389 109,382   149,874    +32 ps  ``u_carrier/rot_cos[3]`` (44 pins) through a tap operand select and a
                                             feed-forward product to ``u_eq/u_ffsum.centre_rc_reg[30]``
bf74dbc 455,026 109,320   148,999.6  +4 ps   ``u_eq/u_lms.eb_re_reg[1]`` to ``u_eq/u_lms.gf_rr_reg[0][31]`` (the
                                             LMS error times a sample and its sum), 1,630 ps against 1,635 ps
eddac5e 456,055 109,346   149,156.3  +48 ps  ``u_eq/u_ffsum.ff_rr_reg[5][1]`` to ``u_eq/u_ffsum.tail_re_reg[33]``
                                             (a sum of tap products, 19 full adders), 1,591 ps against 1,638 ps
efe8073 452,934 109,105   148,775.6  +7 ps   ``u_eq/window_pipe[2][33]`` to ``u_eq/u_ffsum.ff_rr_reg[1][30]`` (a
                                             tap operand and its product)
1911ecf 469,152 111,115   150,942.0  +31 ps  ``u_eq/u_lms.err_re_reg[1]`` to ``u_eq/u_lms.eb_rs_reg[30]`` (the
                                             LMS error times a sample)
b9b4439 457,350 109,352   149,202.1  +23 ps  ``u_timing/u_estimator.ev_bit_pipe[12]`` to
                                             ``u_timing/u_estimator.s13_d_q_reg[25]``
======= ======= ========= ========== ======= ===================================================================

The RTL changes between the first three of these runs lie outside the equalizer (the output unit's end list,
then the timing unit's lock test), so the spread of the equalizer's slack comes from the trade of slack for area
described below. The later runs were made on branches of the work before they were merged: efe8073 with the
timing unit's NCO and arrival, 1911ecf with the command tags and no-data markers, and b9b4439 with the new
equalizer steps and the training check in the carrier unit. None was made on the merged RTL.

The reset registers came with the RTL of commit 9f5c8ca, and from that commit on ``make synth`` times every
path with the constraints of this page and no exception. It was run on that RTL and on the RTL just before it
(504b069), which still took the false path (``make synth SYNTH_THREADS=2``):

======= ======= ========= ========== ======= ===================================================================
RTL     cells   registers area um2   slack   worst path
======= ======= ========= ========== ======= ===================================================================
504b069 529,584 120,735   164,194.4  -80 ps  ``u_acq/u_est.divisor_reg[1]`` to ``u_acq/u_est.rem_reg[41]``
9f5c8ca 530,894 120,938   164,407.6  -68 ps  ``u_acq/u_est.divisor_reg[1]`` to ``u_acq/u_est.rem_reg[42]``
======= ======= ========= ========== ======= ===================================================================

Both runs miss the clock on the same path, a step of the acquisition estimator's restoring divider, in which
a trial subtraction selects the remainder. It lies inside the acquisition unit and does not involve the reset
(doc/known_issues.rst). The divider has since been made non-restoring (see Failing paths), and the run on the RTL
of commit 715a0d7 (``make synth SYNTH_THREADS=3``) met the clock with +29 ps, at 532,407 cells, 120,931
registers and 164,595.2 um2. In the run on 9f5c8ca the layout estimate gives these paths of the reset:

* from ``rst_n`` to a unit register through a port gate +1,102 ps (``rst_n`` through the gate of
  ``m_axis_soft_tready`` to ``u_output/u_arb.u_out_fifo.count_reg[0]``) and to the reset registers
  +1,281 ps, the two latest paths from an input that the estimate lists,
* from a reset register to an output +136.8 ps (``output_rst_n_reg`` through the output unit's own reset
  term and the top's gate to ``m_axis_soft_tvalid``) and +141.8 ps (``regs_rst_n_reg`` to
  ``s_axil_awready``), the second to fourth latest paths to an output. The latest, +20.4 ps, runs from
  ``u_burst_ctrl/u_queue.report_ptr_reg[19][0]`` through the top's gate to ``s_axis_cmd_tready``,
* from a reset register to a register, none among the four latest paths between registers, which are the
  divisor's (-65.9 to -68.0 ps).

The estimate lists four paths of each kind. A second run on the same RTL, with a copy of the synthesis script
in which synthesis built the buffer trees of wide nets itself instead of leaving them to layout, timed every
path from the reset registers. The latest into a register had +470.7 ps (``output_rst_n_reg`` through the
output unit's release ready into ``u_burst_ctrl/u_queue.flush_count_reg[8][3]``), the latest to an output
+64.3 ps (``regs_rst_n_reg`` to ``s_axil_arready``), and the worst path of that build was the divisor's at
-113 ps.

The RTL of release 1.1 (commit 98a93d7) gave 535,804 cells, 122,271 registers and 166,292.9 um2 in ``make synth
SYNTH_THREADS=6``, and the same netlist with ``SYNTH_THREADS=3``. It misses the clock by 42.6 ps on
``u_acq/u_track.end_after[0]`` to ``u_acq/u_est.diff1_reg[29]``, and by 41.2 ps on ``diff1_reg[28]``. That stage
subtracts the neighbour before the peak from the neighbour after it at the full width of the sums (30 bits), and
synthesis built it as a chain of 23 full adders. Every other path meets the clock, the next being
``diff1_reg[27]`` with +2.1 ps and ``rise1_reg[29]`` with +6.2 ps. The acquisition unit alone met the clock on
the same acquisition RTL (+22 ps, ``make synth-unit-cnr_acq`` on commit 715a0d7), and its layout on the RTL of
commit 98a93d7 (``make pnr-unit-cnr_acq pnr-eq-cnr_acq``) met it with +107.4 ps at WC after routing. The
acquisition RTL is the same as that of the run on 715a0d7 that met the clock with +29 ps, so the change comes
from the trade of slack for area across the whole block, described below. doc/known_issues.rst lists the miss.
The reset paths of this run: the latest path to an output is +60.6 ps
(``u_burst_ctrl/u_queue.report_ptr_reg[7][1]`` through the top's gate to ``s_axis_cmd_tready``), then +142.5 ps
from ``output_rst_n_reg`` to ``m_axis_desc_tvalid``, and no path from a reset register is among the latest paths
between registers.

Five runs followed on the RTL after release 1.1 (``make synth SYNTH_THREADS=3``):

======= ======= ========= ========== ======== ================================================================
RTL     cells   registers area um2   slack    worst path
======= ======= ========= ========== ======== ================================================================
ffaff5f 539,617 122,299   166,609.4  -3.3 ps  ``u_acq/u_corr.mask_tag_reg[15]`` to
                                              ``u_acq/u_corr.u_power_tag.node_reg[459]`` (a first-level add of
                                              the tagged power sum, 23 full adders)
060728b 550,543 126,640   168,132.1  -35.8 ps ``u_carrier/u_fine.slope_pipe[18][46]`` to ``slope_wr_reg[75]``
                                              (the three-operand add of the slope sum), then -9.3 ps from
                                              ``u_acq/u_est.u_freq.u_sum_im.node_reg[94]`` to
                                              ``node_reg[60]`` (the root add of the frequency sum)
8d1c0bf 552,374 126,671   168,358.5  +8.6 ps  ``u_timing/u_loop.s12_ki_term_reg[8]`` to
                                              ``u_timing/u_loop.s13_step_sum_reg[31]``
3e55c9c 563,478 129,323   169,969.8  +0.4 ps  ``u_eq/u_lms.eb_re_reg[1]`` to ``u_eq/u_lms.gf_rr_reg[2][29]``
                                              (the LMS error times a sample)
722c04a 562,922 129,380   169,942.2  +2.1 ps  ``u_eq/u_lms.eb_re_reg[1]`` to ``u_eq/u_lms.gf_rr_reg[2][30]``
                                              (the LMS error times a sample)
======= ======= ========= ========== ======== ================================================================

The first run has the fraction differences split over two stages, the second the fine-frequency estimator
and the flags of the symbol records cleared in reset as well. The third adds the slope and line sums of the
fine-frequency estimator a stage ahead of the increment and forms the upper half of every add of the
acquisition sum trees for both carries (Failing paths), and meets the clock. The acquisition path that
missed on release 1.1 (``diff1_reg``) is not among the worst paths of any of these five runs.

The fourth run is on the RTL of commit 3e55c9c, which differs from the third only in the carrier unit: the
Es/N0 class of the preamble with its context of 32 x 59 bits (in flops) and the capture guard by preamble
length and class. It meets the clock with +0.4 ps on a 16x16 multiply of the equalizer's LMS update (35
cells with the launching register), arriving at 1,635.1 ps against 1,635.5 ps. The next paths are +7.5 ps from
``u_timing/u_farrow.s3_t2_reg[3][1]`` to ``s4_a_reg[3][30]`` and +12.0 and +12.8 ps into
``u_eq/u_lms.gf_rr_reg[5]``, and no path of the carrier unit is among the four latest paths between registers
that the estimate lists. The latest path to an output has +77.1 ps
(``u_burst_ctrl/u_queue.report_ptr_reg[21][0]`` through the top's gate to ``s_axis_cmd_tready``), and the
next +113.7 ps (``regs_rst_n_reg`` to ``s_axil_arready``). ``make sim-gate`` and ``make
sim-gate-reset-x`` passed on this netlist, as they did on that of the third run.

The fifth run is on the RTL of commit 722c04a, which differs from the fourth in the carrier unit (the capture
guard at 4 standard deviations inside 2.5 %, the hold class Q_HOLD and the slope adds of stages 17 and 18) and
in the first partial sum of the Farrow interpolator. The slope adds and the partial sum are formed in halves
(Failing paths). It meets the clock with +2.1 ps
on the same multiply of the LMS update (36 cells with the launching register), arriving at 1,637.0 ps against
1,639.2 ps. The next paths are +7.3 ps from ``u_carrier/u_fine.term_reg[0]`` to ``slope_wr_reg[44]``, the
27-bit line sum of stage 18 (24 full adders), +7.4 ps from ``u_eq/state_pipe[2][130]`` to
``u_eq/u_ffsum.ff_ii_reg[2][31]`` and +8.6 ps from ``u_mf/s4_prod_q_reg[7][0]`` to
``u_mf/s5_sum_q_reg[3][27]``. The latest path to an output has +108.7 ps (``rst_n`` through the top's gate to
``s_axil_wready``), then +108.8 ps (``rst_n`` to ``s_axil_awready``) and +113.9 ps (``regs_rst_n_reg`` to
``s_axil_arready``). ``make sim-gate`` and ``make sim-gate-reset-x`` pass on this netlist (Netlist
simulation).

The timing row of the unit table below comes from the synthesis step of ``make pnr-unit-cnr_timing`` on the
RTL of commit 722c04a, whose Farrow interpolator forms its first partial sum in halves (Failing paths). Its
worst path is a low-byte product of the arrival estimator's differentiator, and the Farrow interpolator's
latest path, +32 ps, is its coefficient product at stage 3 (``u_farrow.s2_sixth_reg`` to ``s3_t1_reg``).
``make synth-unit-cnr_timing`` on the RTL of commit ad429e2, whose NCO keeps a pending phase and whose arrival
has no clock-offset term (doc/units.rst), gave 101,325 cells, 29,572 registers and +9 ps (+554 ps for speed)
from ``u_farrow.s3_t2_reg`` to ``s4_a_reg``, the first partial sum. The NCO's stage 1, two adds of the step to
the context phase followed by a select on the pending flag, is not among the worst paths of either run. With
the Gardner error shift (doc/units.rst), on the RTL of commit 5730c23, the same unit run gave 103,759 cells,
30,050 registers and +29 ps, from ``u_loop.s9_sq_i_reg`` to ``u_loop.u_lock.s1_eb_reg`` (the lock test's
energy sum, which the shift does not change). Of the shift's own stages only the squares of the block sum at
stage 10, a 16x16 multiply like the Gardner products beside it, end one of the 200 worst endpoints. The block
sum is divided at stage 9 from its register, because with the select behind the stage-8 sum the same run
missed the clock by 4 ps (``u_estimator.u_diff.s7_sum_reg`` to ``s8_sum_reg``). The shift's context of 32 x 8
bits stays in flops.

The burst control and output rows come from the synthesis step of ``make pnr-unit-<module>`` on the RTL of
commit 1911ecf, which adds the marker bits, the closed bit of every queue entry and the tag table. The
equalizer row comes from that of ``make pnr-unit-cnr_eq`` on the RTL of commit d19bf91, whose carrier unit
estimates the fine frequency from the equalizer's centre samples (doc/units.rst). The carrier row comes from
that of ``make pnr-unit-cnr_carrier`` on the RTL of commit 722c04a. Its worst path is the signal term of the
Es/N0 class, the 32-bit difference of the segment and sample energies. The same step on the RTL of commit
3e55c9c, which adds the class and the capture guard, gave 50,759 cells, 14,770 registers and +39 ps (+615 ps
for speed) on the same term, and the unit run on d19bf91 gave 40,427 cells, 12,087 registers and +50 ps, from
``u_fine.u_segment_ctx.bypass_reg`` to ``u_fine.segment_wr_reg`` (the segment sum). On the
RTL before d19bf91 (commit 5556028) ``make synth-unit-cnr_eq`` and ``make synth-unit-cnr_carrier`` with
``SYNTH_THREADS=3`` gave 83,112 cells, 15,396 registers and +19 ps (equalizer) and 26,470 cells, 7,522
registers and +6 ps (carrier). The equalizer lost the multipliers of its rotated centre sample. The carrier
gained the arctangent pipeline and two contexts of 32 x 49 and 32 x 76 bits, which stay in flops, and its loop
context shrank from 261 to 168 bits, 4 macros instead of 6.

Macros of the 32-carrier build, from the ``make synth`` run on the RTL of commit 1911ecf:

==================== ======= ========================================================================
macro                count   arrays
==================== ======= ========================================================================
fakeram7_2048x39     16      replay ring, 2 banks of 8192 x 49 bits, each 4 rows by 2 columns
fakeregfile_128x64   59      burst control window lists (9 arrays of 512 words, 48 macros), output ring
                             (2048 x 28, two words a line, 8 macros), end records (512 x 25, two words
                             a line, 2 macros) and command tags (512 x 16, four words a line, 1 macro)
fakeregfile_32x46    133     matched-filter delay lines (12), acquisition history and statistics (78),
                             timing contexts (18), equalizer contexts (19), carrier loop context (6)
fakeregfile_64x64    5       acquisition correlation context (64 x 288)
==================== ======= ========================================================================

Units synthesized alone, at the parameters that the 32-carrier top gives them. The RTL column names the
commit of each run, and the text above gives its make target. The speed column is the slack that synthesis
predicts for a build aimed at speed, from cell delays without wire loads:

================ ======= ======== ========== ========= ======== ==========================================================
unit             RTL     cells    registers  slack     speed    worst path
================ ======= ======== ========== ========= ======== ==========================================================
burst_ctrl       1911ecf 68,787   11,410     +26       +446     ``u_queue.u_eval_ram`` row select to
                                                                ``u_search.p2_launch_diff_reg``
timing           722c04a 104,665  30,050     +28       +539     ``u_estimator.u_diff.s4_weight_reg[3][2]`` to
                                                                ``s5_low_reg[6][23]`` (a sample times a low weight byte)
eq               d19bf91 80,771   15,172     +14       +496     ``u_lms.eb_im_reg`` to ``gf_ir_reg``
carrier          722c04a 50,881   14,827     +60       +612     ``u_fine.energy_reg[0]`` to ``u_fine.signal_reg[29]``
                                                                (Es/N0 class, segment less sample energy)
output           1911ecf 26,498   6,539      +3        +860     ``u_arb.beat_hot_reg[1]`` to ``u_arb.upper_reg[30]``
                                                                (round-robin pick to the next upper mask)
================ ======= ======== ========== ========= ======== ==========================================================

Synthesis trades spare time for area. Once a path meets the clock, its cells are made smaller and its
adders and selects are rebuilt as slower, smaller chains until little slack is left. The slack of a unit
alone therefore shows how far that trade went, not how deep the logic is, and a change that shortens the
logic can leave the printed slack where it was. The worst path of every unit above holds one 16x16
multiply, one add of up to 32 bits or one select. The speed column changes with the depth of the logic.

Acquisition history width
-------------------------

The acquisition history was widened from 6-bit to 10-bit rails so that the gain holds over the input level
range of doc/interface.rst (doc/units.rst). ``make synth-unit-cnr_acq SYNTH_THREADS=2`` gave the figures
below, the 6-bit row on the RTL of commit 32bb622 and the 10-bit row on the RTL of commit 587863f. The
9-bit row is the RTL of 587863f with ``HIST_W`` set to 9 for this run only. The slack is the layout estimate. The
history stores 255 samples of two rails per carrier at 32 carriers, and the macro counts include the
segment-power and statistics contexts, whose words widen with the sums.

===== ======= ========= ========== ============== ================= ======== ====================================
rails cells   registers area um2   history bits   fakeregfile_32x46 slack    worst correlator path, slack
                                                  and _64x64
===== ======= ========= ========== ============== ================= ======== ====================================
6     98,838  25,162    22,701.8   97,920 (67     78 and 5          +0 ps    ``u_corr.u_energy.node_reg[22]`` to
                                   macros)                                   ``u_corr.product_lo_reg[31]``, +0 ps
9     143,764 32,602    32,509.1   146,880 (100   114 and 6         -11 ps   not among the reported paths, which
                                   macros)                                   lie in the fraction divider
10    160,941 35,016    36,121.5   163,200 (111   126 and 7         +14 ps   ``u_corr.mask_tag_reg[4]`` to
                                   macros)                                   ``u_corr.u_power_prior.node_reg``,
                                                                             +20 ps
===== ======= ========= ========== ============== ================= ======== ====================================

The 10-bit rails cost 62,103 cells, 65,280 history bits, 48 more macros of the 32x46 shape and 2 of the 64x64
shape, and the unit's area grows by 59 %. The worst path of the 10-bit run lies in the frequency estimator's sum tree
(``u_est.u_freq.u_sum_im``), and the correlator's worst path, a segment-power sum of the previous sample
behind its length mask, meets the clock with +20 ps. The macro list of the whole block above predates the
change.

Failing paths
-------------

The paths below missed the clock, or came within a few picoseconds of it, in at least one run, and the RTL
has since been changed on each. None lies on a per-carrier read-modify-write loop, and none is among the four
latest paths between registers of the current ``make synth`` run on commit 722c04a (see Results).

Differentiator product in timing
  From ``u_timing/u_diff.s4_weight_reg`` to ``s5_prod_reg`` (now ``u_timing/u_estimator.u_diff``). This is the
  stage of the arrival estimator's 8-tap differentiator that multiplies a sample by its weight. Each weight is
  now split into a signed high byte and an unsigned low byte, and the two partial products are formed in one
  stage and added in the next. The differentiator therefore delivers at stage 12 instead of 11, where the
  derivative sums are now taken, and the loop still writes its context at stage 13.

Grant in the output arbiter
  From ``u_arb.beat_carrier_reg`` to the read address of the end-record macros, in a run of the output unit
  alone. The grant compared every carrier with the registered carriers of the beat and report stages, encoded
  the round-robin pick as a carrier number and then selected the read pointers by that number. The arbiter now
  keeps one-hot masks of those two stages and of the carriers above the last grant, takes the lowest set bit of
  the eligible mask, and selects the pointers with the one-hot grant. The write position of a soft symbol is
  also selected at stage 1, with the update of a stage 2 record of the same carrier forwarded, and the
  truncation flag compares the delivered count with the burst length instead of testing the padding count.
  Grants, beats and reports are unchanged cycle for cycle.

Fraction denominator in acquisition
  From ``u_track.end_before`` to ``u_est.twice1_reg``, in a unit run with 10-bit rails. The stage formed 2 peak
  - before at the full width of the sums (31 bits), and synthesis built it as a ripple chain. It was replaced by
  peak - before and peak - after, added in the next stage, and the unit run on commit 587863f (``make
  synth-unit-cnr_acq SYNTH_THREADS=2``) met the clock with +14 ps. Both differences have since been split as the
  next entry describes.

Fraction difference in acquisition
  From ``u_acq/u_track.end_after[0]`` to ``u_acq/u_est.diff1_reg[29]``, -42.6 ps in the whole-block run on the
  RTL of release 1.1 (commit 98a93d7, see Results), with ``rise1_reg[29]`` at +6.2 ps. Stage 1 of the estimator
  took after - before, peak - before and peak - after at the full width of the sums (30 bits), and synthesis
  built the first as a chain of 23 full adders. Each difference now takes its low half and the borrow at stage 1
  and its high half at stage 2. Stage 3, which held only the divider's operands and its saturation test, now
  also sums the denominator and forms abs(after - before). The saturation test (a denominator that is not
  positive or not above abs(after - before)) is taken in the equal form of a neighbour at or above the peak,
  which needs no add. The fraction keeps its latency of 20 cycles, so every result leaves in the same cycle as
  before. A fourth stage would have raised it to 21, the estimator's latency in the MAX_PREAMBLE = 64 build,
  which leaves no cycle for the fraction's alignment delay. The unit run on the RTL of commit 790992a (``make
  synth-unit-cnr_acq SYNTH_THREADS=3``) met the clock with +9 ps, from ``u_est.u_freq.u_sum_re.node_reg[279]``
  to ``node_reg[152]`` (the frequency estimator's sum tree), and no register of the first three fraction stages
  is among its 200 worst endpoints.

Slope sum in the carrier unit's fine frequency
  From ``u_carrier/u_fine.slope_pipe[18][46]`` to ``slope_wr_reg[75]``, -35.8 ps in the whole-block run on the
  RTL of commit 060728b. Stage 18 added the slope sum, the line sum and the increment's term in one 31-bit
  three-operand add. The slope and line sums are now added at stage 17, beside the term's product, so stage 18
  holds two two-operand adds. The fine word is unchanged (``make test-carrier``, bit-exact against the model),
  and the path is not among the worst of the run on commit 8d1c0bf.

Slope adds of stages 17 and 18 in the carrier unit
  From ``u_carrier/u_fine.slope_pipe[17][18]`` to ``base_reg[30]``, -42.4 ps in the whole-block run (``make
  synth``) on the RTL of commit 5720d34. Synthesis built the 31-bit add of the slope and line sums at stage 17
  as a ripple chain of 31 cells. That add and the slope add of stage 18 now take the low 16 bits with their
  carry and form the upper 15 bits both with and without a carry in, and the carry picks one. Neither add is
  among the four latest paths of the run on commit 722c04a, in which the line sum of stage 18, a 27-bit add
  that is not split, has +7.3 ps (Results).

First partial sum in the Farrow interpolator
  From ``u_timing/u_farrow.s3_t2_reg[3][1]`` to ``s4_a_reg[3][30]``, -2.3 ps in the whole-block run (``make
  synth``) on the RTL of commit 844d539. Stage 4 added the first coefficient product to half the second at the
  34-bit width of the sums, and synthesis built it as a ripple chain. The sum now takes the low 17 bits with
  their carry and forms the upper 17 bits both with and without a carry in, as the slope adds do. The path is
  not among the four latest paths of the run on commit 722c04a, nor of the timing unit's synthesis on that
  RTL.

Sum-tree adds in acquisition
  From ``u_acq/u_est.u_freq.u_sum_im.node_reg[94]`` to ``node_reg[60]``, -9.3 ps in the whole-block run on the
  RTL of commit 060728b, and from ``u_acq/u_corr.mask_tag_reg[15]`` to ``u_power_tag.node_reg[459]``, -3.3 ps in
  the run on commit ffaff5f. Synthesis built the full-width node adds of the acquisition's sum trees
  (``cnr_acq_sum``) as ripple chains, which met the clock in the unit run on commit 790992a (its worst path, +9
  ps, lies in the same tree) and missed it in the whole block. Every node now adds its low half and forms its
  high half for both carries, picked by the low half's carry, so no node carries a full-width chain. ``make
  test-acq`` gives the same results, and neither path is among the worst of the run on commit 8d1c0bf.

Command lead in burst control intake
  From ``u_ingest.r4_offset_reg`` (the counter offset) to ``u_burst_ctrl.u_intake.i2_lead_low_reg``, in a run of
  the block synthesized flat (``make synth SYNTH_UNIT_MODULES=``). Stage 1 of ``cnr_bc_intake`` computes the low
  half of the lead as start minus offset minus frame index, a three-operand 26-bit subtraction whose offset
  input comes from the ingest unit. The lead check has since been spread over stages 1 to 4 of the intake, one
  two-operand add per stage, with the verdict still at stage 4.

Arrival divider in timing
  From ``u_timing.u_arrival.div_rem_reg[g]`` to ``div_rem_reg[g+1]``. Each step of the restoring divider in
  ``cnr_timing_arrival`` (generate block ``g_div``) is a 33-bit trial subtraction whose sign then selects 32
  remainder bits, a fan-out of over 50. The divider has since been made non-restoring. Each step adds or
  subtracts the divisor by the sign of the registered remainder, and the quotient is corrected once after the
  last step.

Fraction divider in acquisition
  From ``u_acq/u_est.divisor_reg[1]`` to ``u_acq/u_est.rem_reg[41]``, -80 ps in the whole-block run on the RTL
  of commit 504b069 and -68 ps (to ``rem_reg[42]``) on 9f5c8ca (``make synth SYNTH_THREADS=2``). Each step of
  the restoring divider that forms the parabola vertex in ``cnr_acq_est`` was a 32-bit trial subtraction whose
  sign then selected the remainder. The divider has since been made non-restoring. Each step adds or subtracts
  the divisor by the sign of the registered remainder, and its quotient bit is the sign of the new remainder.
  That bit equals the restoring one wherever the denominator is positive and larger than the numerator, and
  elsewhere the estimator reports a fraction of zero or half a sample instead of the vertex, so no correction
  step follows and the latency is unchanged. The unit run (``make synth-unit-cnr_acq SYNTH_THREADS=2``) gave +14
  ps on the RTL of commit def3d50, with eleven remainder registers among its 200 worst endpoints (the worst at
  -65 ps before repair, by ideal clocks and fan-out wires), and +22 ps on the RTL of commit 715a0d7, from
  ``u_track.end_peak[0]`` to ``u_est.fall1_reg[29]``, with none. The whole-block run on 715a0d7 (``make synth
  SYNTH_THREADS=3``) met the clock with +29 ps, from ``u_eq/u_ffsum.ff_ir_reg[4][1]`` to
  ``u_eq/u_ffsum.tail_im_reg[34]``, and no remainder register is among its 200 worst endpoints.

Layout
------

The whole block is over 400,000 cells, so it is laid out unit by unit. ``make pnr`` takes each unit of the
``make synth-units`` list at the parameters that the 32-carrier top gives it, synthesizes it alone, and runs
the stock OpenROAD flow on the netlist from floorplan to GDS. ``pnr/config.mk`` is the one configuration of
every unit (the unit is named by ``PNR_TOP``), and ``pnr/cnr_rx_layout.sdc`` reads the constraints of
``syn/cnr_rx.sdc`` with the reference pin of each unit (see Constraints). Outputs go to ``build/pnr/``.
``make pnr PNR_UNITS="cnr_regs cnr_mf"`` lays out a subset, and each unit can be run alone with ``make
pnr-unit-<module> pnr-eq-<module>``. ``make pnr`` runs outside CI.

================================ ==========================================================================
item                             setting
================================ ==========================================================================
platform                         ASAP7, RVT cells, the stock platform configuration
corners                          WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), setup and hold at both
floorplan                        50 % core utilization, aspect ratio 1, placement density 0.60
macros                           the ``fakeram7`` and ``fakeregfile`` macros of the RAM wrapper, as in
                                 synthesis, placed by the flow with a 2 um halo
clock                            1666.6 ps, propagated after clock tree synthesis
ports                            minimum and maximum input and output delays on every port but ``clk``,
                                 at the clock pin of the unit's reference register
hold repair                      20 ps above zero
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
end list has since been cut to QUEUE_DEPTH records per carrier, which leaves the unit 10 macros, and it
routes clean with them at 40 %.

In a unit layout ``rst_n`` is the port that faces the unit's reset register in the top, and it carries the
input budget of every data port. It is untimed until placement and timed from clock tree synthesis on.
``pnr/reset_untimed.tcl`` adds the false path from ``rst_n`` after the netlist is read, the same exception
that a unit's synthesis takes from ``syn/cnr_rx_preplace.sdc``. The resizer buffers the reset net after global
placement, and ``pnr/reset_timed.tcl`` removes the exception before clock tree synthesis, so repair, routing
and the final report time ``rst_n`` under the full constraints. The reset registers, the port gates and the
wires between them and the units lie in the top, which is not laid out. ``make synth`` times them with the
units in place (see Results).

Hold repair aims 20 ps above zero, because the routed parasitics took 5 to 7 ps from the hold slack that
repair had left on output ports at the fast corner in earlier layouts.

After the final report, ``pnr/signoff_report.tcl`` writes the worst setup and hold paths of each corner, the
worst paths from ``rst_n``, the worst paths from the data inputs and to the outputs, the clock latency at the
registers and macros of each corner, the reference pin of the port delays with whether it is a flip-flop clock
pin and its clock arrival at each corner, and a count of the signal nets with two or more pins and no wire. The
routed netlist is then proved equal to the unit's RTL with the macros compared at their pins.
``pnr/check_layout.py`` reads these reports, the router's violation report, the port delays of the final
constraints and the equivalence result. It fails a unit on a missing report or section, a line that it cannot
parse, a negative slack at either corner, an unrouted net, a router violation, a port without both a minimum
and a maximum delay, a port delay on another clock than ``clk``, without the reference pin or off its budget,
a reference pin that differs from the reported one or is not a flip-flop clock pin, a reference arrival
outside the clock latency of the tree at that corner, a port path whose port end does not carry that
arrival, or an equivalence that was not proved. ``make pnr`` checks every unit of the block whatever
``PNR_UNITS`` holds, so a unit that was left out or whose layout failed fails on its missing reports
(``make pnr-check`` runs the check alone). It prints one line per unit.

Layout results
--------------

The carrier and timing units were laid out on the RTL of commit 722c04a with ``make pnr-unit-<module>`` and
``make pnr-eq-<module>`` with ``PNR_CORES=3``, the two units at the same time, and ``python3
pnr/check_layout.py --build build/pnr cnr_carrier cnr_timing`` passed both. ``make pnr-check`` needs the
reports of every unit, and in that tree it fails the other eight on their missing reports. No other unit's RTL
or constraints changed since commit 8d1c0bf. The acq and eq units were laid out on that RTL (in the tree of
commit 45d6b18) with the same targets, acq beside an earlier carrier layout and then eq, and
``pnr/check_layout.py`` passed both. The other six have the RTL of release 1.1 (commit 98a93d7), on which
every unit was laid out with the same targets, two units at a time, and ``make pnr-check`` passed all ten.
Cells count every placed instance but fill and tap cells, macros included, and the area is theirs. Slacks are
the worst after routing, with extracted parasitics, in ps. The reference columns give the clock arrival at the
unit's reference pin and, in parentheses, the clock latency of the tree at the registers and macros, at each
corner, in ps. Times are wall clock, layout plus equivalence check, in s, on a machine shared with other runs.

========== ======= ====== ====== ===== ====== ===== === ======== =========== ======= =================== =================== =====
unit       cells   area   setup  hold  setup  hold  DRC unrouted equivalence time s  reference WC        reference BC        check
                   um2    WC     WC    BC     BC        nets
========== ======= ====== ====== ===== ====== ===== === ======== =========== ======= =================== =================== =====
regs       22,740  3,191  +344.9 +50.3 +771.5 +19.6 0   0        equivalent  52+5    157.4 (135.3-160.6) 95.4 (81.7-100.7)   PASS
ingest     12,034  1,803  +141.1 +50.0 +940.8 +20.7 0   0        equivalent  42+1    132.6 (115.3-135.3) 77.5 (66.9-82.5)    PASS
mf         13,474  3,220  +132.7 +51.1 +910.8 +21.0 0   0        equivalent  43+9    271.0 (95.4-273.1)  154.8 (60.8-158.6)  PASS
acq        179,673 40,163 +119.2 +41.5 +806.8 +19.6 0   0        equivalent  192+54  470.5 (227.6-473.0) 269.8 (141.3-284.0) PASS
burst_ctrl 85,403  25,101 +132.4 +47.9 +664.9 +20.3 0   0        equivalent  166+36  420.5 (176.7-447.4) 225.8 (95.3-256.5)  PASS
replay     17,184  56,604 +189.5 +8.6  +892.2 +6.6  0   0        equivalent  72+13   485.7 (264.7-493.6) 281.0 (149.9-287.6) PASS
timing     112,209 18,698 +122.7 +38.9 +851.1 +14.8 0   0        equivalent  230+83  243.3 (211.1-248.8) 141.5 (120.7-147.2) PASS
eq         87,382  14,261 +77.5  +43.4 +723.1 +20.2 0   0        equivalent  111+76  351.3 (136.3-361.5) 193.6 (83.2-202.5)  PASS
carrier    53,983  8,646  +91.4  +43.1 +724.0 +16.3 0   0        equivalent  71+161  193.3 (165.9-197.1) 117.3 (97.5-122.2)  PASS
output     30,888  7,301  +256.8 +39.9 +737.6 +16.5 0   0        equivalent  95+7    222.5 (55.0-233.3)  131.5 (42.0-140.5)  PASS
========== ======= ====== ====== ===== ====== ===== === ======== =========== ======= =================== =================== =====

Each unit's ``rst_n`` port meets setup and hold at both corners. In the carrier and timing layouts the least
is +31.3 ps of hold at BC in timing. At BC the worst hold path from an input port has +6.6 ps in replay
(``rpl_gain[14]`` to ``u_derotator.e1_gain_reg[14]``) and +16.5 ps or more in the other units, and the worst
hold path to an output port has +27.6 ps (mf) or more.

The carrier unit's worst setup path at WC starts at the input ``cfg_cr_kp_acq[4]`` and ends at
``u_loop.kp_err_reg[32]``, the acquisition gain selected by the gear and multiplied by the phase error. It
arrives at 1,730.0 ps against 1,821.0 ps, counted from the port's 333.3 ps after the clock at the reference
pin. The Es/N0 class, the capture guard and the slope sums are not on that path. Its worst hold path at BC,
+16.3 ps, runs from ``loop_wr_reg[41]`` to the data pin of the loop context macro. The timing unit's worst
setup path at WC is the Farrow interpolator's cube product (``u_farrow.s1_sixth_reg[0][1]`` to
``s2_cube_reg[0][14]``, 1,754.0 ps against 1,876.0 ps), and its worst hold path at BC, +14.8 ps, runs between
two stages of the record pipeline (``rec_pipe[16][42]`` to ``rec_pipe[17][42]``).

``make pnr BUILD=build/full PNR_CORES=8`` on the RTL of commit bf74dbc laid out and proved all ten units one
after another in 33.5 minutes.

The output unit was laid out with its soft ring and end list in 10 macros, as the RTL of commit bf74dbc
builds it. Its layout on the RTL of commit 2f57317, with 12 macros, also passed every check (25,955 cells,
7,000 um2, setup and hold +365.4 and +41.7 ps at WC and +855.7 and +17.1 ps at BC).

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
``arready`` and ``rvalid``. Any unknown value fails the test, and so does a control output that is high in the
last reset cycle or in the first cycle after ``rst_n`` rises (doc/interface.rst, Reset).

============================= ======= ========================= ==================================================
run                           RTL     start                     result
============================= ======= ========================= ==================================================
``make sim-gate``             722c04a unknown values, four      PASS: 1 descriptor and 256 soft beats against the
(``one_qpsk_burst``)                  states                    model, worst soft error 1 LSB, 0 failures
                                                                (2.6 minutes on the shared machine)
``make sim-gate-reset-x``     722c04a unknown values, four      PASS: every control output known from the last
                                      states                    reset cycle to 64 cycles after, and low in the last
                                                                reset cycle and the first after it
``cnr_reset_x_tb`` on the RTL 9f5c8ca unknown values, four      PASS
                                      states
============================= ======= ========================= ==================================================

With ``rst_n`` left unknown, the same bench reported 195 unknown control samples on the netlist of commit
eddac5e, so the check
can fail.

The netlist of the two netlist runs came from ``make synth SYNTH_THREADS=3`` on the RTL of commit 722c04a (see
Results), with the reset registers of the top. The netlists of release 1.1 (commit 98a93d7) and of commits
8d1c0bf and 3e55c9c passed both runs as well, and earlier netlists (commits eddac5e, bf74dbc and b9b4439)
passed both without the check of the quiet cycles. The RTL run was made on commit 9f5c8ca, where the bench
passes, and on the RTL before it (504b069), where it fails because ``s_axis_cmd_tready`` is high in the first
cycle after ``rst_n`` rises.
