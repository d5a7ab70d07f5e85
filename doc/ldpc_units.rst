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

Pack pipeline. The operation carries the beat's soft values, the modulation and its scale, the slot, pool
word and LLR position, and up to two ready queue entries (the handed-over slot first, then a closure). It
passes the demapper (6 stages), reads the carrier's staging word, merges the beat's 1 to 3 LLRs at their
position (a word that starts at position 0 begins from zeros) and writes the staging word back. A full word,
or the partial word of a truncated codeword, is written to the pool in the next cycle, in the same cycle as
the entries leave for the scheduler. An engine therefore never reads a slot before its last word is written.

Demapper. ``cnr_ldpc_demap`` computes 256 I, 256 Q, 181 I and 181 Q, then the eight 8PSK point correlations,
then each label bit's difference of maxima (512 I for BPSK, 362 I and 362 Q for QPSK), then the products of
that difference with the two 6-bit halves of the scale, then their sum, and last the rounding and symmetric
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
                                       command and codeword order with exactly each command's count,
                                       data after status, readies and valids low in reset, stable beats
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

The whole decoder, ``make synth-ldpc SYNTH_THREADS=2`` on the RTL of commit 18d741b (engine of
commit 4307a65):

==================== ==================================================================================
item                 result
==================== ==================================================================================
cells                252,309
registers            54,098
area                 89,295.3 um2, macros included
worst slack          +7 ps (met)
latest path          ``u_intake/u_pack.u_demap.scale3_reg`` to ``high_reg`` (the product of a bit metric
                     with the high half of the scale)
macros               12 ``fakeram7_256x256`` (pool), 22 ``fakeregfile_128x64``, 86 ``fakeregfile_32x46``,
                     28 ``fakeregfile_64x64``
==================== ==================================================================================

Each unit alone, ``make synth-ldpc-units SYNTH_THREADS=2`` on the same commit:

======== ======= ========= ========= ======= ===================================================================
unit     cells   registers area um2  slack   latest path
======== ======= ========= ========= ======= ===================================================================
intake   16,973  4,030     3,982.5   +21 ps  context read bypass through the classify stage's hold to
                                             ``s_axis_soft_tready`` (port)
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
- The demapper's 19 x 13 scale product (-40 ps). It is now two products with the 6-bit halves of the scale,
  added in the next stage.
- The older-entry counts through the oldest-codeword and oldest-closure searches to the run's entry
  registers and to the output unit's FIFO (-30 ps). Picks are now one-hot vectors from a parallel prefix,
  with no index to decode, and the output unit registers each record ahead of its FIFO. Earlier, the counts
  of a removed entry's carrier were already made to drop a cycle after the removal.

``make elab`` on commit 18d741b stops at reads that can pass the end of an array in the engine
(``cnr_ldpc_engine_issue.pending_reg`` and two ``cnr_ram_1r1w`` models of 85 and 24 words), at the first
decoder file list. Every read that it names lies in the engine.
