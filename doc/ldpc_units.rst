LDPC decoder units
==================

``cnr_ldpc`` is built from an intake, a codeword pool, a scheduler, ``NUM_ENGINES`` engines, an output unit
and a register block. The intake turns soft beats into LLRs and writes whole pool words, the scheduler hands
full slots to the engines in runs, and the output unit returns status beats and data packets in dispatch
order. doc/ldpc_interface.rst gives the ports and stream rules and doc/ldpc_decoder.rst the arithmetic.

========================= ================================ ==========================================
Unit                      Files                            State
========================= ================================ ==========================================
intake                    ``rtl/cnr_ldpc_intake.v``,       command queues, burst context, slot flags,
                          ``rtl/cnr_ldpc_intake_cmd.v``,   staging words
                          ``rtl/cnr_ldpc_intake_pack.v``,
                          ``rtl/cnr_ldpc_demap.v``
codeword pool             ``rtl/cnr_ldpc_pool.v``          two slots per carrier, fill level per slot
scheduler                 ``rtl/cnr_ldpc_sched.v``         ready queue in flip-flops
output                    ``rtl/cnr_ldpc_output.v``        dispatch FIFO, data FIFO
registers                 ``rtl/cnr_ldpc_regs.v``          settings and counters
top level                 ``rtl/cnr_ldpc.v``               slot release decode
========================= ================================ ==========================================

Internal words are defined in ``rtl/cnr_ldpc_bank.vh``: the codeword record (the status word's fields that
the intake knows), the ready queue entry and the dispatch record.

Intake
------

The intake takes one beat per clock. In the cycle a beat is taken, its carrier reads the burst context (a
``cnr_context_ram``) and the command queue. In the next cycle, the classify stage compares the beat's tag with
the open burst's tag and with the head command's tag, applies the rules of doc/ldpc_interface.rst, writes the
context back and passes one operation down the pack pipeline. A beat of the same carrier in the following
cycle reads the written context through the context store's bypass.

Command queues. Every carrier has a queue of ``CMD_DEPTH`` commands in RAM, with head and tail pointers in
flip-flops. Even entries are kept in one ``cnr_ram_1r1w`` and odd entries in another, so that one read gives
the head and the entry after it. When the classify stage closes a command of the same carrier in the read
cycle, the head has moved by one and the second entry is taken, so the read address never waits for the
classify result. An entry holds the tag, modulation, code id, codeword count and a flag for a rejected
command. A command for a carrier out of range takes no queue entry and leaves as a closure through the
closure lane, in a cycle where the pack pipeline leaves that lane free.

Burst context. Per carrier: the burst state (idle, the head's burst, an orphan burst), the burst's tag, the
index of the codeword being filled, its pool word and LLR position, its erasure count and whether the burst
has delivered bits. The filling slot of each carrier (ping or pong) and the waiting flag of each slot are
kept in flip-flops, because ``s_axis_soft_tready`` needs them for the offered beat. The waiting flag is set
when a codeword's slot is handed over and cleared by the engine's ``load_done``.

Holds. A beat whose tag differs from an open burst's tag closes that burst in its classify cycle and stays in
the classify stage for one more cycle, in which it reads its contexts again and is classified against the new
head. A held beat that must fill a slot that still waits stays until the slot is loaded. Only these holds,
a waiting slot of the offered data beat's carrier and a nearly full ready queue lower ``s_axis_soft_tready``.
A read for a held beat takes the head pointer again but keeps the tail pointer read in the beat's transfer
cycle. A held beat is therefore judged against the commands that were queued when it was taken, and a
command transferred in the same cycle as the beat, or while it is held, stays queued for the next burst.

Pack pipeline. The operation carries the beat's soft values, the modulation and its scale, the slot, pool
word and LLR position, and up to two ready queue entries (the handed-over slot first, then a closure). It
passes the demapper (6 stages), reads the carrier's staging word, merges the beat's 1 to 3 LLRs at their
position (a word that starts at position 0 begins from zeros) and writes the staging word back. A full word,
or the partial word of a truncated codeword, is written to the pool in the next cycle, in the same cycle as
the entries leave for the scheduler. An engine therefore never reads a slot before its last word is written.

Demapper. ``cnr_ldpc_demap`` computes 256 I, 256 Q, 181 I and 181 Q, then the eight 8PSK point correlations,
then each label bit's difference of maxima (512 I for BPSK, 362 I and 362 Q for QPSK), then the products of
that difference with the three 4-bit parts of the scale, then their sum, and last the rounding and symmetric
saturation of doc/ldpc_decoder.rst. An erasure gives zeros.

Codeword pool
-------------

Slot s holds pool words s x 48 to s x 48 + 47. The pool is three one-port ``cnr_ram_sp`` banks of
2 x ``NUM_CARRIERS`` x 16 words, selected by the top two bits of the word address, so that each bank has a
power-of-two depth. Staging writes always take the port. Otherwise the arbiter grants one engine read a
cycle, in turn from the engine after the one last served. The grant registers the request, the RAM is read in
the next cycle, and the data returns two cycles after the grant with ``pool_rd_data_valid`` of that engine.

The pool keeps the number of words written to each slot since its last word 0. A read of a word at or past
that number returns zeros, which completes a truncated codeword with LLRs of zero without writing its tail.
The slot of a read address is found as ((address / 16) x 683) / 2048, which is exact for every address of a
64-carrier pool.

Scheduler
---------

The ready queue holds 2 x ``NUM_CARRIERS`` + 32 entries in flip-flops, oldest first, each a full slot or a
closure. Up to two entries enter a cycle behind the last used position. An entry removed by a dispatch leaves
a hole, and one hole a cycle is closed by moving every later entry down by one, except while a run is being
chosen. Each entry keeps the number of older entries of its own carrier, set from a per-carrier count when it
enters and lowered when one of them leaves, so that an entry with a count of zero is its carrier's oldest.
The counts of a removed entry's carrier are lowered one cycle after the removal, which keeps the search for
the oldest closure and the count update in separate cycles. Closures of a carrier out of range are outside
any carrier's order.

Selection. Every cycle, the oldest closure whose count is zero is dispatched if the output unit has room and no
run is being offered. The oldest codeword whose count is zero starts a run when an engine is ready. For a
lifting size of 24 or 48 the scheduler compares every entry's code with the run's in the next cycle, then
takes, one a cycle, further codewords of that code whose count is zero, up to 4 or 2 in the run, from
anywhere in the queue. The run is offered to the lowest-numbered ready engine and leaves the queue when that
engine takes it. Runs and closures are numbered in dispatch order, and the number, the engine and the
codeword records go to the output unit in that order. ``MAX_ITER`` is sampled at dispatch.

Dispatch bound. While the queue holds a codeword whose count is zero, an engine is ready and the output unit
has room, a run is dispatched within 6 cycles.

Intake room. The intake lowers ``s_axis_soft_tready`` while fewer than 24 entries are free, which covers the
entries of every operation already in the intake's pipeline.

Decoder engine
--------------

``cnr_ldpc_engine`` decodes one run at a time: 1 to 4 codewords of one code side by side in 96 lanes, codeword g
in lanes g Z to g Z + Z - 1. It holds two runs in its column store. While one run decodes, the loader copies the
next run from the codeword pool into the other half, and the output unit drains the hard decisions of the run
before into the output buffer. The arithmetic is that of doc/ldpc_decoder.rst, bit for bit.

============================== ================================================================================
Module                         Content
============================== ================================================================================
``cnr_ldpc_engine``            run dispatch, the two halves of the column store, check message and layer queue
                               RAMs, the code table
``cnr_ldpc_engine_loader``     pool reads and the column store writes of a run
``cnr_ldpc_engine_issue``      edge sequence from the code table, scoreboard of pending writes, column reads
``cnr_ldpc_engine_minsum``     rotation into check order, Q, the two smallest magnitudes, sign product and
                               parity
``cnr_ldpc_engine_update``     new messages, APP update, rotation back, column writes, early stop
``cnr_ldpc_engine_shifter``    segmented cyclic shifter of two stages, one on the read and one on the write
                               side
``cnr_ldpc_engine_output``     hard decisions of the information columns, output buffer of two halves
``cnr_ldpc_code_rom``          the generated code table (``rtl/cnr_ldpc_codes.vh``) as a module
============================== ================================================================================

Ports
~~~~~

``SLOT_W`` is clog2(2 NUM_CARRIERS) and ``POOL_ADDR_W`` is clog2(96 NUM_CARRIERS). Pool slot s holds words s 48
to s 48 + 47, and word w of a codeword holds its code bits 48 w to 48 w + 47, LLR j of the word in bits
[5 j +: 5] as a 5-bit two's complement value.

===================== ===== ============== ====================================================================
Port                  Dir   Width          Description
===================== ===== ============== ====================================================================
clk                   in    1              clock
rst_n                 in    1              synchronous reset, active low
run_valid             in    1              a run is offered
run_ready             out   1              the run is taken; low while both halves are in use and in reset
run_code              in    4              code id
run_count             in    3              codewords in the run, 1 to G (G = 96 / Z)
run_max_iter          in    5              maximum iterations of the run, 1 to 31, sampled when taken
run_slots             in    4 SLOT_W       pool slot of codeword g at [g SLOT_W +: SLOT_W]
pool_rd_valid         out   1              pool read request, held with its address until taken
pool_rd_ready         in    1              the arbiter takes the request
pool_rd_addr          out   POOL_ADDR_W    word address, slot 48 + word
pool_rd_data_valid    in    1              read data, exactly 2 cycles after the taken request
pool_rd_data          in    240            48 LLRs of the word
load_done             out   1              one-cycle pulse when every word of the run has been read
load_slots            out   4 SLOT_W       slots of that run, in ``run_slots`` form
load_count            out   3              codewords of that run
res_valid             out   1              a finished run waits in the output buffer
res_count             out   3              codewords of the run
res_iter              out   20             iterations of codeword g at [g 5 +: 5]
res_decoded           out   4              bit g: codeword g DECODED, else FAILED
res_rd_en             in    1              read one beat of the run's information bits
res_rd_cw             in    2              codeword of the beat
res_rd_beat           in    5              beat b, information bits 64 b to 64 b + 63, zero past K
res_rd_data           out   64             the beat, the cycle after ``res_rd_en``
res_done              in    1              one-cycle pulse: the run has been read, its half is free
===================== ===== ============== ====================================================================

Runs leave in the order in which they were taken. When both output halves are full, the engine holds the end of
its next run until ``res_done`` frees one. The code id names N, K and Z, which are all the scheduler needs. The
interface allows runs of 1, 2 or 4 codewords, and the engine also takes 3 at Z = 24.

Loader
~~~~~~

The loader reads the words of a run in the order in which they fill the column store: for every word index, the
word of each codeword of the run. A request is held until the arbiter takes it. A word at Z = 96 fills half a
column (two quarters of 24 lanes), a word at Z = 48 one codeword's two quarters, and a word at Z = 24 one
quarter of two columns. The column store has one RAM per quarter, so the quarters of a column are written
independently. At Z = 24 the second column of a word is written a cycle later, and with one codeword in the run
the loader leaves a cycle between requests to avoid two writes to one quarter in a cycle. An LLR is
sign-extended to the APP width.

Decoding pipeline
~~~~~~~~~~~~~~~~~

The issue stage reads one block column a cycle in table order, across layers and iterations, from a prefetch
queue of four edges that the code table fills. A read of column c waits while a write to c from any layer
still in the pipeline is pending. The scoreboard keeps a count of pending writes per column, raised by every
read and lowered by every write. A read may go ahead when the count is zero, or when it is one and that write
is made in the read cycle, in which case the written word replaces the stale RAM word through the bypass. A
read also waits while the layer queue is full, or, for a layer's last edge, while two layers wait for their
update.

================ ==========================================================================================
Cycle            Read side (t is the read)
================ ==========================================================================================
t                scoreboard check, column read from the decoding half, layer queue entry allocated
t + 1            column word, or the bypass of the write made at t
t + 2, t + 3     rotation by the edge's shift within every Z lanes (shift bits 0 to 3, then 4 to 6);
                 old message read at t + 3
t + 4            Q = sat_A(A - R), R zero in the first iteration; hard decision of A
t + 5            minimum tracking (one compare and select a lane), sign product and parity; Q and the hard
                 decision written to the layer queue; at the layer's last edge the result is kept
t + 6, t + 7     parity reduction over the lanes of every codeword
================ ==========================================================================================

A layer's update starts in the cycle its last edge is in the minimum stage (t + 5 of its last read), or in the
cycle after the previous layer's last update, whichever is later, and takes one edge a cycle in read order.

================ ==========================================================================================
Cycle            Update side (u is the update's queue read)
================ ==========================================================================================
u                layer queue read
u + 1            new message: min2 for the edge of the smallest magnitude, min1 otherwise, magnitude
                 sat_R(floor(15 M / 16)), sign S XOR n
u + 2            message written; APP = sat_A(Q + R), changed decision
u + 3, u + 4     rotation back to column order; changed decisions reduced per codeword
u + 5            column write, scoreboard count lowered, early stop
================ ==========================================================================================

The read-to-write latency LAT is therefore 10 cycles: the first write of a layer is made at the later of its
last read plus 10 and the previous layer's last write plus one, which is the stall model of
doc/ldpc_decoder.rst.

Early stop and freeze
~~~~~~~~~~~~~~~~~~~~~

Every layer's result carries a parity flag per codeword, and every write a changed-decision flag per codeword.
The update gathers both over an iteration. At the last write of the iteration a codeword whose checks all held
and whose decisions did not change stops, with that iteration as its count. A stopped codeword's quarters are
no longer written, although reads of the next iteration may already be in the pipeline. The run ends when
every codeword has stopped or the last write of iteration MAX_ITER is made. The pipeline is then flushed,
because the writes still in it belong to stopped codewords only. Codewords that did not stop end FAILED with
MAX_ITER iterations. Lanes of codewords that a run does not hold are stopped from the start.

Output buffer
~~~~~~~~~~~~~

When a run ends, the output unit reads its information columns (12, 16, 18 or 20) from the half it decoded in,
one a cycle, and scatters the sign bits into one half of the output buffer in codeword order. Codeword g of a
run starts at beat g 32 / G, and the half is cleared first, so bits past K read as zero. The column store half
is free when the last column has been read. Each output half also holds the run's count, iterations and
outcomes, which ``res_*`` show for the oldest full half.

Memories
~~~~~~~~

================== =========================================== ============ ==========================
Memory             Organisation                                Bits         Kind
================== =========================================== ============ ==========================
column store       2 halves x 4 quarters, 32 x 192 bits, 1R1W  49,152       RAM, 8 arrays
check messages     one word per edge, 128 x 576 bits, 1R1W     73,728       RAM
layer queue        64 x 876 bits (Q, decision, column, shift)  56,064       RAM
layer results      2 x 96 x 20 bits (min1, min2, index, S)     3,840        flip-flops
output buffer      2 x 2,048 bits                              4,096        flip-flops
================== =========================================== ============ ==========================

The check message RAM is as deep as the largest edge count of the code table (85), rounded up to a power of
two, and a column store array holds 24 columns in 32 words. Both round-ups cost no macro. The layer queue holds
two layers of the widest rows and the pipeline.

Testbench
~~~~~~~~~

``make test-ldpc-engine`` builds the bench (``dv/unit/ldpc_engine/tb_ldpc_engine.sv``) twice, with the code
table and with the hazard-ordered table, and runs the cases below. ``make_vectors.py`` writes each case's runs
and expected results with the bit-exact model (``ldpcmodel``) into the build folder at test time. The bench
writes every run's codewords into free slots of a pool model, offers the run, and frees the slots on
``load_done``. The pool model refuses requests at random and returns data two cycles after a taken request.
For every finished run the bench compares the count, iterations and outcomes with the model, waits a random
number of cycles, reads every beat of every codeword, and then pulses ``res_done``. Every run is checked, and
the bound checker ``rtl/sva/cnr_ldpc_engine_sva.sv`` runs in every case.

The bench also bounds the latency of every run. The oldest run without a result must raise ``res_valid`` within
128 + 186 I cycles, where I is the largest iteration count of its codewords in the model, plus the cycles in
which the pool model refused a read. The count starts when the run is offered or when the result before it is
released with ``res_done`` (or a reset ends), whichever is later, so the bench's own waits on the result port
are not counted. A run past its bound fails the case at once, so a hung engine stops in a few hundred cycles
rather than at the 4,000,000-cycle watchdog. The reset case uses the vectors of the codes case.

======== ======================================================================= ======= ===========
Case     Runs                                                                    Refused Output wait
======== ======================================================================= ======= ===========
codes    every code: the model's six engine runs (clean codewords, LLRs of       20 %    0 to 40
         zero, random groupings in the rate's Eb/N0 range), runs of 1, G / 2
         and G codewords at Eb/N0 0.5, 2 and 4 dB (QPSK), and a full run of
         random LLRs that never stops; MAX_ITER 12
alone    at Z = 24 and 48, a full run of codewords that stop at different        50 %    0 to 200
         iterations (one never does), then each of them alone
limits   every code at MAX_ITER 1 (clean and noisy codewords) and 31 (random     0       0 to 1,500
         LLRs); the short runs fill both output halves, and the case fails
         unless a finished run has waited for a free half
reset    the codes runs with a reset at cycle 3,000, in mid-run; the runs in     10 %    0 to 20
         the engine are lost and every later run is checked, the first
         offered in the first cycle after the reset
hazard   the codes runs on ``dv/unit/ldpc_engine/cnr_ldpc_codes_hazard.vh``,     20 %    0 to 40
         whose order makes reads wait for a write of the layer two before;
         the case fails unless such a wait occurs
======== ======================================================================= ======= ===========

The same codeword decoded alone and packed is compared with the same model result, so the two agree whenever
the case passes.

Bound checker
~~~~~~~~~~~~~

``rtl/sva/cnr_ldpc_engine_sva.sv`` is bound to ``cnr_ldpc_engine`` and counts pending writes per column from the
reads and writes itself.

============================= ===============================================================================
Property                      Rule
============================= ===============================================================================
a_no_stale_read               a column is read with no write pending, or with one write made in the read
                              cycle and taken through the bypass
a_write_pending               every column write follows a read of that column
a_freeze                      no write reaches the quarters of a stopped codeword
a_stopped_stays               a stopped codeword stays stopped until the next run starts
a_load_half                   the loader writes only a half that is loading
a_decode_half                 the decoder reads and writes only the half it owns
a_load_not_decode             the loader and the decoder never work on one half
a_unload_half                 the output unit reads only a half that the decoder has finished
a_reset_quiet                 ``run_ready``, ``pool_rd_valid``, ``res_valid`` and ``load_done`` are low in
                              reset
a_pool_hold                   a refused pool request stays, with its address, until it is taken
a_pool_return                 pool data arrive two cycles after every taken request, and at no other time
a_run_count                   a run holds 1 to G codewords of a valid code
a_res_done, a_res_read        results are read and released only while a run waits in the output buffer
a_load_once                   one ``load_done`` for every run taken
a_queue_bound, a_layer_bound  the layer queue and the layer results never overflow
a_layer_weight                every layer has two edges or more
============================= ===============================================================================

Shifter proof
~~~~~~~~~~~~~

``make formal-ldpc-shifter`` proves with SymbiYosys that the shifter's output equals the rotation of its input
two cycles before: for every lifting size and every shift below it, lane i of a group of Z lanes takes lane
i + s of the group, less Z past its end. The data of all 96 lanes (8 bits each), the shift and the lifting size
are free inputs in every cycle. The check is a bounded run of depth 3 from an unknown state of the shifter.
Its output depends only on the inputs of two cycles before, so the check at the last step already takes every
input, and the bound covers every cycle of any longer run. A k-induction of the same property did not finish
in 10 minutes and is not part of the target. A cover task reaches the largest shift of every lifting size. The same property is asserted by ``rtl/sva/cnr_ldpc_engine_shifter_sva.sv``
on both shifters of the engine in every bench case.

Cycles per iteration
~~~~~~~~~~~~~~~~~~~~

The bench records the read of every run's edge 0 and takes the largest distance between two consecutive
iterations of a run. A code over the budget of 186 cycles fails the codes case. The figures below are from
``make test-ldpc-engine`` (codes case, ``build/unit/ldpc_engine/cycles.txt``) on commit ee389f0. They equal
the generator's figures at a latency of 10 for every code.

==== ===== ==== ==================== ======
Code Rate  Z    Cycles per iteration Budget
==== ===== ==== ==================== ======
0    1/2   24   114                  186
1    1/2   48   114                  186
2    1/2   96   114                  186
4    2/3   24   151                  186
5    2/3   48   151                  186
6    2/3   96   151                  186
8    3/4   24   110                  186
9    3/4   48   110                  186
10   3/4   96   110                  186
12   5/6   24   122                  186
13   5/6   48   122                  186
14   5/6   96   122                  186
==== ===== ==== ==================== ======

Every code is within the budget, so the bank keeps two engines. On the hazard-ordered table the same
measurement gives 133, 156, 145 and 121 cycles for the four rates, which the case reports without a budget.

Synthesis
~~~~~~~~~

``make synth-unit-cnr_ldpc_engine`` synthesizes the engine alone at 32 carriers for ASAP7 at
the slow corner against the 600 MHz clock, with the constraints and rules of doc/synthesis.rst. The run on the
RTL of commit b741460 (``SYNTH_THREADS=1``) gave:

================ ===========================================================================================
Item             Value
================ ===========================================================================================
cells            99,137 (63 of them macros)
registers        19,586
area             22,789 um2, macros included
worst slack      +13 ps (met) by the layout estimate, from ``u_update.w1_layer_reg`` through the layer
                 result select, the normalization and the sign of a new message to ``w2_message_reg[76]``
================ ===========================================================================================

================== ===== ==================================================================================
Macro              Count Arrays
================== ===== ==================================================================================
fakeregfile_32x46  40    column store, 8 arrays of 32 x 192 bits, 5 macros each
fakeregfile_64x64  14    layer queue, 64 x 876 bits
fakeregfile_128x64 9     check messages, 128 x 576 bits
================== ===== ==================================================================================

The output buffer (2 x 2,048 bits) and the layer results (2 x 1,920 bits) stay flip-flops. The layout of the
engine has not been run.

Output
------

The output unit registers each dispatch record and keeps the records in an 8-entry FIFO, whose room counts
the registered one. A closure expands into its status beats, from
its first codeword index, with ``last`` on the final one. For a run it waits for ``res_valid`` of the run's
engine, then for each codeword in lane order offers the status beat and, once it is taken, reads the
codeword's ceil(K / 64) data beats from the engine into a 4-entry data FIFO, one read a cycle while the FIFO
has room. The status of the next codeword follows once the last read of the previous one is issued. After
the run's last read the unit pulses ``res_done`` of that engine. The status beat is driven from the unit's
registers and the engine's result outputs, so it never waits on the data sink, and a data beat is offered
only after its codeword's status beat has been taken.

Registers
---------

``cnr_ldpc_regs`` follows the demodulator's bus stages: a write is taken with both ``awvalid`` and
``wvalid``, applied in the next cycle and answered in the cycle after. ``MAX_ITER`` accepts 1 to 31 and each
scale 0 to 4095, and any other value, a read-only address, an address outside the map or a partial
``wstrb`` gets SLVERR without effect. A clear in ``CONTROL`` zeroes every counter in its apply cycle, and an
event of that cycle is lost. ``STATUS.idle`` is registered from the intake (no command queued, no slot
waiting, no beat in flight), the scheduler (empty queue) and the output unit (no record, no data beat).

Top level and builds
--------------------

``cnr_ldpc`` checks its parameters at elaboration (``NUM_CARRIERS`` a power of two from 4 to 64,
``NUM_ENGINES`` 1 to 4, ``CMD_DEPTH`` a power of two from 4 to 32), connects the engines to the scheduler's
run port, the pool's read ports and the output unit, and turns every engine's ``load_done`` into the slot
release mask of the intake.

================================ ============ =========== =========
File list                        Carriers     Engines     CMD_DEPTH
================================ ============ =========== =========
``rtl/cnr_ldpc_16.f``            16           2           16
``rtl/cnr_ldpc_32.f``            32           2           16
``rtl/cnr_ldpc_64.f``            64           2           16
``rtl/cnr_ldpc_32_e1.f``         32           1           16
``rtl/cnr_ldpc_32_e4.f``         32           4           16
================================ ============ =========== =========

``make lint`` runs Verilator ``-Wall`` and slang on each list and Verilator on ``rtl/cnr_ldpc_32.f`` with
``CMD_DEPTH`` 32. ``make elab`` reads each list with synthesis's structural checks (tools/README.rst).

Checkers
--------

``rtl/sva/cnr_ldpc_sva.f`` lists the bound checkers. Each property is a single-cycle expression
(``p_*``), asserted as a concurrent assertion in simulation and as an immediate assertion under ``FORMAL``
and ``CNR_INVARIANTS``.

====================================== ===================================================================
Checker                                Properties
====================================== ===================================================================
``cnr_ldpc_sva`` (top)                 no pool write to a slot between its handover and its release, no
                                       handover of a held slot, every release of a held slot, every slot
                                       released within ``RETURN_BOUND`` cycles, status beats per carrier in
                                       command and codeword order with exactly each command's count, no
                                       more commands of a carrier awaiting status than the command queue,
                                       ready queue and dispatch records hold, data after status, readies
                                       and valids low in reset, stable beats
``cnr_ldpc_intake_sva``                LLRs and handovers only for slots that do not wait, burst context in
                                       range, soft stream held only for a stated reason
``cnr_ldpc_pool_sva``                  one access a cycle, read data two cycles after the grant, no idle
                                       port while a read waits
``cnr_ldpc_sched_sva``                 every entry's older-entry count equals a recount over the queue,
                                       dispatch only of a carrier's oldest entry, one code per run, the
                                       dispatch bound
``cnr_ldpc_output_sva``                results read only from the engine that holds a finished run, data read
                                       only after the codeword's status
====================================== ===================================================================

Synthesis
---------

The decoder is synthesized for ASAP7 at the slow corner (SS, RVT cells) against the 600 MHz clock and the
port budgets of doc/synthesis.rst, with RAMs of more than 4,096 bits built from macros. ``make synth-ldpc``
synthesizes the whole decoder at 32 carriers and 2 engines (``rtl/cnr_ldpc_32.f``), and
``make synth-ldpc-units`` each unit of this page alone at the parameters that the 32-carrier top gives it.
The slack is the estimate that synthesis makes of the layout, as in doc/synthesis.rst.

The whole decoder, ``make synth-ldpc SYNTH_THREADS=2`` on the RTL of commit e767add (engine of
commit 4307a65):

==================== ==================================================================================
item                 result
==================== ==================================================================================
cells                252,027
registers            54,161
area                 89,329.6 um2, macros included
worst slack          +14 ps (met)
latest path          ``u_intake/u_pack.u_demap.point_reg`` to ``diff_reg`` (the 8PSK maxima of a label bit
                     and their difference)
macros               12 ``fakeram7_256x256`` (pool), 22 ``fakeregfile_128x64``, 86 ``fakeregfile_32x46``,
                     28 ``fakeregfile_64x64``
==================== ==================================================================================

Each unit alone, ``make synth-ldpc-units SYNTH_THREADS=2`` on the same RTL (commit e767add):

======== ======= ========= ========= ======= ===================================================================
unit     cells   registers area um2  slack   latest path
======== ======= ========= ========= ======= ===================================================================
intake   17,199  4,093     4,026.1   +45 ps  command queue's stale-head flag through the classify stage's hold
                                             to ``s_axis_soft_tready`` (port)
pool     3,722   728       33,563.5  +546 ps bank select of the last read to ``rd_data`` (port)
sched    46,283  7,608     6,319.1   +1 ps   older-entry counts through the closure search to
                                             ``dispatch_record`` (port)
output   5,913   2,227     1,121.0   +32 ps  codeword index to ``m_axis_status_tdata`` (port)
regs     1,597   377       221.2     +247 ps a counter's increment
======== ======= ========= ========= ======= ===================================================================

The intake's areas include its command queues (4 ``fakeregfile_128x64``) and staging words
(6 ``fakeregfile_32x46``), and the pool's its 12 ``fakeram7_256x256``. The scheduler's latest path ends at a
port with the budget of a fifth of the period. In the whole decoder that port faces the output unit's record
register.

Failing paths
-------------

These paths missed the clock in a whole-decoder run and were pipelined in the RTL:

- The count of REJECTED commands, from ``s_axis_cmd_tdata`` through the queue room check to the counter's
  32-bit add (-160 ps in the first run). The register block now registers every counter event.
- The scheduler's run gather, from the run's code through a compare with every entry, the oldest match and a
  read of the queue to the run's entry registers (-48 ps). The code compare now runs a cycle ahead of the
  gather, and the picked entries are kept in registers.
- The demapper's 19 x 13 scale product (-40 ps). It became two products with the 6-bit halves of the scale,
  added in the next stage. That run met the clock with 7 ps to spare (commit 18d741b), and a later run on
  commit 35f1691, whose RTL differs only in the command check, missed it by 12 ps on the high half's
  product. The scale now has a copy for each bit's multiply and is split into three 4-bit parts, whose
  products are added in the next stage.
- The older-entry counts through the oldest-codeword and oldest-closure searches to the run's entry
  registers and to the output unit's FIFO (-30 ps). Picks are now one-hot vectors from a parallel prefix,
  with no index to decode, and the output unit registers each record ahead of its FIFO. Earlier, the counts
  of a removed entry's carrier were already made to drop a cycle after the removal.

``make elab`` on commit 18d741b stopped at reads that could pass the end of an array in the engine
(``cnr_ldpc_engine_issue.pending_reg`` and two ``cnr_ram_1r1w`` models of 85 and 24 words). With the
engine's arrays sized to powers of two it passes on every decoder file list (commit c9fbabb).
