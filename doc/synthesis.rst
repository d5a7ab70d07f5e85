Synthesis
=========

The default build (32 carriers, rtl/cnr_rx_32.f) is synthesized for ASAP7 at the slow corner (SS, RVT
cells) against one 600 MHz clock, with each unit kept as a module in place. The whole block is far past the
40,000 cells up to which a block is laid out whole, so it is laid out unit by unit at the parameters that the
32-carrier top gives each unit (Results gives the block's cell count). Both take the ASAP7 platform of the
OpenROAD flow in ``$FLOW_HOME``. The tool settings and versions are kept in ``tools/``.

Memories
--------

Every RAM goes through ``cnr_ram_sp`` (one port) or ``cnr_ram_1r1w`` (one read and one write port). By
default each wrapper holds a behavioural model, which is what every test runs. Synthesis, and the equivalence
check of each layout, define ``CNR_RAM_MACROS``, and then an array of more than 4,096 bits is built from PDK
macros. Arrays of 4,096 bits or less stay flops in both cases. The ports of the wrappers are the same in both
forms.

A one-port array is built from ``fakeram7`` macros and a one-read one-write array from ``fakeregfile``
macros. For each array the wrapper picks the macro shape whose bank (rows in depth, columns in width) has the
smallest footprint, counting each macro with its 2 um placement halo, so a few large macros win over many
small ones. Unused columns are written with zeros. With more than one row, the low address bits go to every
macro, the high bits select the row that is enabled, and the row of the last read is registered to select
the output.

A one-read one-write array can hold two or more words in a macro line (parameter ``LANES``). The lowest
address bits then pick the word, a write drives every word of the line with the data and masks all but the
addressed one, and the word of the last read is registered to select the output like the row. The output
unit's soft ring and end records (two words a line) and its command tags (four words a line) are built this
way.

The wrappers rely on these rules of the macros, which are also the rules of the behavioural models:

* ``fakeram7``: a write cycle and a cycle without ``ce_in`` leave ``rd_out`` unchanged.
* ``fakeregfile``: both clocks are tied to ``clk``, a bit whose ``wmask_in`` bit is low keeps its value (the
  mask is all ones in an array of one word to a line), a read of the address written in the same cycle
  returns the old word, and ``rdata_out`` holds while ``ren_in`` is low.

The mapped wrappers therefore return the same data as the models cycle for cycle. The simulation models of
the macros are in ``rtl/macros/`` and are compiled only with ``CNR_RAM_MACROS``.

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
fifth of the period. In layout that far register is represented by a register of the unit itself.
``pnr/cnr_rx_layout.sdc`` takes the clock pin of the first flip-flop by name (macros left out, and it stops
with an error if there is none) and reads ``syn/cnr_rx.sdc`` with every port delay given ``-reference_pin``
at that pin. At each corner the timer then launches and captures the port's far end with the propagated clock
at that pin, which is the insertion delay of that corner's own tree. A virtual clock is not used, because one
constraint file serves both corners and a virtual clock could carry only one latency. In synthesis, and in
layout before clock tree synthesis, the clock is ideal and reaches every register at zero latency, so the
plain form of the port delays is the same constraint. Synthesis reads the plain form, because it does not
apply a reference pin. The whole block (``cnr_rx``) has no reference pin, because its far side is outside the
design.

The top registers ``rst_n`` once for each unit (doc/interface.rst, Reset), so every unit's ``rst_n`` port
faces a register of the top as its data ports face a neighbour's. From the pin, ``rst_n`` reaches only these
ten registers and the gates that hold the port handshakes off while it is low, and those paths are timed with
the port budgets like any data input. ``make synth`` reads ``syn/cnr_rx.sdc`` alone, so it times the whole
block with no exception, the paths from ``rst_n`` and from the reset registers included. Synthesis fails on a
constraint line that it cannot apply.

These are the only timing exceptions:

=============================== ================================== ==========================================
exception                       where                              reason
=============================== ================================== ==========================================
false path from ``rst_n``       ``syn/cnr_rx_preplace.sdc``, read  ``rst_n`` reaches every register without
                                by a unit synthesized alone        buffers until placement, and its fan-out
                                (``make synth-units`` and the      would set the worst path. The unit
                                synthesis step of ``make pnr``)    layouts time the port from clock tree
                                and by the decoder bank (``make    synthesis on. The decoder's reset is not
                                synth-ldpc``, ``make               timed from its pin in these runs.
                                synth-ldpc-units``)
false path from ``rst_n``       ``pnr/reset_untimed.tcl`` after    The reset net is unbuffered until repair
                                the netlist is read in layout,     after global placement, and its fan-out
                                removed by ``pnr/reset_timed.tcl`` would steer placement. Repair, routing
                                before clock tree synthesis        and the final reports time ``rst_n`` under
                                                                   the full constraints.
=============================== ================================== ==========================================

Synthesis runs
--------------

============================ ======================================================================
target                       what it builds
============================ ======================================================================
``make synth``               the whole block, with each unit kept as a module in place
``make synth-units``         each unit alone at the parameters that the 32-carrier top gives it
``make synth-unit-<module>`` one of those units
============================ ======================================================================

``make synth`` writes ``build/synth/cnr_rx_32/``: the netlist, the summary of results, cell usage, the
memory list with the macros of each array, the layout estimate behind the reported slack, the 20 worst paths,
the 200 worst endpoints and the five worst paths into each unit. ``make synth-unit-<module>`` writes its
reports and netlist into ``build/synth/<module>/``. A unit alone is timed against the same port budgets as the
block, so a path that crosses units is seen only in the whole-block run. Hold is not timed before layout.

The slack of a synthesis run is the estimate that synthesis makes of the layout (wire loads, clock
tree and the buffers that the router adds). The slack that synthesis prints with ideal clocks and wires by
fan-out alone is not used, because unbuffered high-fan-out nets dominate it.

Synthesis trades spare time for area. Once a path meets the clock, its cells are made smaller and its adders
and selects are rebuilt as slower, smaller chains until little slack is left. The slack of a run therefore
shows how far that trade went rather than how deep the logic is, and it moves with changes anywhere in the
block.

Layout
------

``make pnr`` takes each unit of the ``make synth-units`` list, synthesizes it alone, and runs the stock
OpenROAD flow on the netlist from floorplan to GDS. ``pnr/config.mk`` is the one configuration of every unit
(the unit is named by ``PNR_TOP``), and ``pnr/cnr_rx_layout.sdc`` reads the constraints of
``syn/cnr_rx.sdc`` with the reference pin of each unit (see Constraints). Outputs go to ``build/pnr/``.
``make pnr PNR_UNITS="cnr_regs cnr_mf"`` lays out a subset, and each unit can be run alone with ``make
pnr-unit-<module> pnr-eq-<module>``. ``PNR_CORES`` (3 by default) sets the cores of each run. ``make pnr`` runs
outside CI.

================================ ==========================================================================
item                             setting
================================ ==========================================================================
platform                         ASAP7, RVT cells, the stock platform configuration
corners                          WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), setup and hold at both
floorplan                        50 % core utilization (40 % for ``cnr_output``), aspect ratio 1, core
                                 margin 2 um, placement density 0.60
macros                           the ``fakeram7`` and ``fakeregfile`` macros of the RAM wrappers, as in
                                 synthesis, placed by the flow with a 2 um halo and then offset in x
clock                            1666.6 ps, propagated after clock tree synthesis
ports                            minimum and maximum input and output delays on every port but ``clk``,
                                 at the clock pin of the unit's reference register
hold repair                      20 ps above zero
================================ ==========================================================================

After macro placement each macro is moved in x by the smallest step that puts its first signal pin midway
between two M5 tracks and between two M3 tracks, crossing neither (``pnr/macro_offset.tcl``). The
``fakeregfile_128x64`` macros have their pins on M4 at one edge, and the router left violations at those
pins when they lay across an M3 track or off the midpoint of two M5 tracks. The macros have no layout view
of their own, so the GDS leaves them empty.

The output unit is laid out at 40 % core utilization, because at 50 % the router left violations at the
pins of one of its register-file macros.

Hold repair aims 20 ps above zero, because the routed parasitics took 5 to 7 ps from the hold slack that
repair had left on output ports at the fast corner.

In a unit layout ``rst_n`` is the port that faces the unit's reset register in the top, and it carries the
input budget of every data port. It is untimed until clock tree synthesis (see Constraints). The reset
registers, the port gates and the wires between them and the units lie in the top, which is not laid out.
``make synth`` times them with the units in place.

After the final report, ``pnr/signoff_report.tcl`` writes the worst setup and hold paths of each corner, the
worst paths from ``rst_n``, the worst paths from the data inputs and to the outputs, the clock latency at the
registers and macros of each corner, the reference pin of the port delays with whether it is a flip-flop clock
pin and its clock arrival at each corner, the cells and area without fill and tap cells, and a count of the
nets with two or more pins and no wire. The routed netlist is then proved equal to the unit's RTL by the
equivalence check, with the macros compared at their pins.

``pnr/check_layout.py`` reads these reports, the router's violation report, the port delays of the final
constraints and the equivalence result, and prints one line per unit. It fails a unit on:

* a missing report or section, or a line that it cannot parse,
* a negative setup or hold slack at either corner, on any path or on a path from ``rst_n``,
* an unrouted net or a router violation,
* a port without both a minimum and a maximum delay, or a port delay on another clock than ``clk``, without
  the reference pin or off its budget,
* a reference pin that differs from the reported one or is not a flip-flop clock pin, a reference arrival
  outside the clock latency of the tree at that corner, or a port path whose port end does not carry that
  arrival (to within 1 ps),
* an equivalence that was not proved.

``make pnr`` checks every unit of the block whatever ``PNR_UNITS`` holds, so a unit that was left out or whose
layout failed fails on its missing reports. ``make pnr-check`` runs the check alone.

Netlist simulation
------------------

The ``make synth`` netlist of the whole block is simulated with the ASAP7 RVT cell models and the macro models
of ``rtl/macros/``, without timing, in four states from unknown values. ``make synth`` must have been run
first. ``dv/gate/cnr_rx_gate_shell.v`` stands in for ``cnr_rx`` with its parameters and holds the netlist, so
the testbench instantiates it unchanged. The netlist is built at the default parameters, and the shell stops
the run on any other set.

``make sim-gate`` runs the top-level test ``one_qpsk_burst`` on the netlist and checks its descriptor and soft
symbols against the model, as the test does on the RTL.

``make sim-gate-reset-x`` runs ``dv/gate/cnr_reset_x_tb.sv``. It starts the block with every register and
macro word unknown and ``rst_n`` unknown for 4 clocks, holds ``rst_n`` low for 16 clocks with every other input
idle and known, and checks the control outputs in the last reset cycle and the 64 cycles after it:
``s_axis_cmd_tready``, ``m_axis_soft_tvalid``, ``m_axis_desc_tvalid`` and the AXI4-Lite ``awready``,
``wready``, ``bvalid``, ``arready`` and ``rvalid``. Any unknown value fails the test, and so does a control
output that is high in the last reset cycle or in the first cycle after ``rst_n`` rises (doc/interface.rst,
Reset).

Results
-------

Whole-block synthesis (``make synth SYNTH_THREADS=3``), 32 carriers, with the layout estimate of the slack:

=============== ======== ======== ========= ======== ======== ===================================================
target          RTL      cells    registers area um2 slack ps worst path
=============== ======== ======== ========= ======== ======== ===================================================
``make synth``  a12ce48  566,206  129,380   170,205  +18      ``u_eq/u_ffsum.ff_rr_reg[3][1]`` to ``u_eq/u_ffsum.head_re_reg[34]``
=============== ======== ======== ========= ======== ======== ===================================================

Unit layouts, each made with ``make pnr-unit-<module> pnr-eq-<module>`` on the RTL of the commit in the RTL
column, which is the RTL that the unit has now. The check column is the verdict of ``pnr/check_layout.py`` on
the reports of that layout. The rows do not come from one tree, so ``make pnr-check``, which needs the reports
of every unit, has not been run over this set. Cells count every placed instance but fill and tap cells,
macros included, and the area is theirs. Slacks are the worst after routing, with extracted parasitics, in
ps. The reference columns give the clock arrival at the unit's reference pin and, in parentheses, the clock
latency of the tree at the registers and macros, at each corner, in ps. Times are wall clock, layout plus
equivalence check, in s, on a machine shared with other runs.

========== ======== ======== ======== ======== ======== ======== ======== ======== ======== =========== ======== =================== =================== ========
unit       RTL      cells    area     setup    hold     setup    hold     DRC      unrouted equivalence time s   reference WC        reference BC        check
                             um2      WC       WC       BC       BC                nets
========== ======== ======== ======== ======== ======== ======== ======== ======== ======== =========== ======== =================== =================== ========
regs       98a93d7  22,740   3,191    +344.9   +50.3    +771.5   +19.6    0        0        equivalent  52+5     157.4 (135.3-160.6) 95.4 (81.7-100.7)   PASS
ingest     98a93d7  12,034   1,803    +141.1   +50.0    +940.8   +20.7    0        0        equivalent  42+1     132.6 (115.3-135.3) 77.5 (66.9-82.5)    PASS
mf         98a93d7  13,474   3,220    +132.7   +51.1    +910.8   +21.0    0        0        equivalent  43+9     271.0 (95.4-273.1)  154.8 (60.8-158.6)  PASS
acq        8d1c0bf  179,673  40,163   +119.2   +41.5    +806.8   +19.6    0        0        equivalent  192+54   470.5 (227.6-473.0) 269.8 (141.3-284.0) PASS
burst_ctrl 98a93d7  85,403   25,101   +132.4   +47.9    +664.9   +20.3    0        0        equivalent  166+36   420.5 (176.7-447.4) 225.8 (95.3-256.5)  PASS
replay     98a93d7  17,184   56,604   +189.5   +8.6     +892.2   +6.6     0        0        equivalent  72+13    485.7 (264.7-493.6) 281.0 (149.9-287.6) PASS
timing     722c04a  112,209  18,698   +122.7   +38.9    +851.1   +14.8    0        0        equivalent  230+83   243.3 (211.1-248.8) 141.5 (120.7-147.2) PASS
eq         8d1c0bf  87,382   14,261   +77.5    +43.4    +723.1   +20.2    0        0        equivalent  111+76   351.3 (136.3-361.5) 193.6 (83.2-202.5)  PASS
carrier    a12ce48  55,506   8,657    +48.4    +40.9    +712.7   +12.9    0        0        equivalent  197+114  203.4 (174.6-207.1) 114.7 (100.4-126.9) PASS
output     98a93d7  30,888   7,301    +256.8   +39.9    +737.6   +16.5    0        0        equivalent  95+7     222.5 (55.0-233.3)  131.5 (42.0-140.5)  PASS
========== ======== ======== ======== ======== ======== ======== ======== ======== ======== =========== ======== =================== =================== ========

Netlist simulation, each run on the ``make synth`` netlist of the RTL in the second column:

============================= ======================= ==================================================
run                           netlist of              result
============================= ======================= ==================================================
``make sim-gate``             a12ce48                 PASS: ``one_qpsk_burst``, 1 descriptor and 256 soft beats against the model, worst soft error 1 LSB, 0 failures
``make sim-gate-reset-x``     a12ce48                 PASS: every control output known from the last reset cycle to 64 cycles after, and low in the last reset cycle and the first after it
============================= ======================= ==================================================
