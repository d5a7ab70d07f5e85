LDPC decoder bank interface
===========================

``cnr_ldpc`` decodes the LDPC codewords carried by the bursts of ``NUM_CARRIERS`` carriers. It takes soft
symbols in the demodulator's soft-symbol format, turns them into bit LLRs, gathers them into codewords per
carrier and decodes each codeword with a layered min-sum decoder in one of ``NUM_ENGINES`` engines. For every
commanded codeword it returns one status beat and, when the codeword was decoded, a data packet with its
information bits. It runs on one clock and one synchronous active-low reset, and it works with any source that
sends beats in the demodulator's format. doc/ldpc_decoder.rst gives the arithmetic.

Parameters
----------

============== ======= =========== ===============================================
Name           Default Range       Meaning
============== ======= =========== ===============================================
NUM_CARRIERS   32      4 to 64     carriers (tested 16 to 64; proofs at 4)
NUM_ENGINES    2       1 to 4      decoder engines of 96 lanes
CMD_DEPTH      16      4 to 32     decode commands queued per carrier, power of two
============== ======= =========== ===============================================

Elaboration fails for a parameter set outside the ranges.

Ports
-----

All ports are synchronous to ``clk``. Streams follow AXI4-Stream rules: a transfer happens on a rising edge with
``tvalid`` and ``tready`` both high, and a source holds ``tvalid`` and its payload until the transfer.

===================== ===== ===== =========================================================================
Port                  Dir   Width Description
===================== ===== ===== =========================================================================
clk                   in    1     clock, 600 MHz in the reference flow
rst_n                 in    1     synchronous reset, active low
s_axis_soft_tvalid    in    1     soft beat valid
s_axis_soft_tready    out   1     soft beat accepted
s_axis_soft_tdata     in    16    {Q[7:0], I[7:0]} soft values
s_axis_soft_tuser     in    25    {tag[15:0], no_data, abort, erasure, carrier[5:0]}
s_axis_soft_tlast     in    1     last beat of a window
s_axis_cmd_tvalid     in    1     decode command valid
s_axis_cmd_tready     out   1     decode command accepted
s_axis_cmd_tdata      in    64    decode command word
m_axis_status_tvalid  out   1     status beat valid
m_axis_status_tready  in    1     status sink ready
m_axis_status_tdata   out   64    status word
m_axis_data_tvalid    out   1     data beat valid
m_axis_data_tready    in    1     data sink ready
m_axis_data_tdata     out   64    information bits
m_axis_data_tkeep     out   8     valid bytes of the beat
m_axis_data_tuser     out   8     carrier of the codeword
m_axis_data_tlast     out   1     last beat of a codeword
s_axil_*              \-    \-    AXI4-Lite slave, 16-bit address, 32-bit data, no ``prot`` signals
===================== ===== ===== =========================================================================

While ``rst_n`` is low every ``tready`` and ``tvalid`` of the streams, and every ready and valid of the
register port, is low.

Soft beats
----------

========== ============ ==========================================================================
Field      Bits         Meaning
========== ============ ==========================================================================
soft I     tdata[7:0]   I soft value, two's complement, 32 per unit radius
soft Q     tdata[15:8]  Q soft value
carrier    tuser[5:0]   carrier index
erasure    tuser[6]     the symbol was lost, its bits get LLRs of zero
abort      tuser[7]     the beat closes a flushed burst, carries no bits, tlast set
no_data    tuser[8]     no-data marker of a window that delivered no data, carries no bits, tlast set
tag        tuser[24:9]  tag of the window's command
tlast      tlast        last beat of the window
========== ============ ==========================================================================

The beats of one window form a burst: its data and erasure beats in symbol order, ended by the beat with
``tlast``. A window that delivered no data consists of one no-data marker. A beat whose carrier is at or above
NUM_CARRIERS is dropped, and its bits are counted in DROPPED_BITS. A dropped data or erasure beat counts the
bits per symbol of the modulation of the command it belongs to, and one bit where no command gives it a
modulation (an orphan burst, a carrier out of range, or a rejected command with a modulation of 3).

Decode commands
---------------

One command describes the coded payload of one window. Software issues it together with the demodulator's
command, with the same tag.

============ ============ ========================================================================
Bits         Field        Meaning
============ ============ ========================================================================
[7:0]        carrier      carrier index
[9:8]        modulation   0 BPSK, 1 QPSK, 2 8PSK
[11:10]      lifting      0 Z = 24, 1 Z = 48, 2 Z = 96
[13:12]      rate         0 1/2, 1 2/3, 2 3/4, 3 5/6
[31:16]      tag          tag of the window, compared with every beat's tag
[36:32]      codewords    codewords in the burst, 1 to 31
other        reserved     must be zero
============ ============ ========================================================================

The code id of a command is {rate, lifting}, which is bits [13:10] of the word. A command is accepted when its carrier's queue has room, and
``s_axis_cmd_tready`` is low while the queue of the offered command's carrier is full, which also holds
commands for other carriers. A command whose carrier is at or above NUM_CARRIERS takes no queue entry and
yields one REJECTED status beat at once. A command with a modulation of 3, a lifting of 3, a codeword count of
0 or a reserved bit set takes its queue entry like any other and closes from the stream like any other, but its
beats are dropped and it yields one REJECTED status beat. A command is visible to the beats from the cycle
after its transfer, so a beat taken in the same cycle does not see it.

Commands and beats
------------------

Each carrier keeps its commands in a queue in command order. The head is the oldest command not yet closed.
Every beat's tag is compared with the head of its carrier's queue.

========================================= =====================================================================
Beat                                      Effect
========================================= =====================================================================
data or erasure, tag equals the head's    opens or continues the head's burst; its bits fill the codewords in
                                          order
tlast, tag equals the head's              closes the head (see below), and the next command becomes the head
no-data marker, tag equals the head's     closes the head as NOT_RECEIVED if its burst has no bits yet
abort beat, tag equals the head's         closes the head as ABORTED
tag differs from the head's, or the       belongs to an orphan burst, which ends at its tlast or at a tag
queue is empty                            change. Its beats are dropped and their bits counted, the queue is
                                          left untouched, and the orphan burst yields one ORPHAN status beat
========================================= =====================================================================

A tag that changes without a tlast closes the open burst before the new beat is taken: the head's burst as if
its tlast had come (truncated when bits are missing), or an orphan burst with its ORPHAN status. This covers a
reset of the demodulator alone in mid-burst. An open burst, the head's or an orphan, is continued by every beat
with its tag, so an orphan burst stays an orphan to its end even if a command with its tag is queued meanwhile.

Closing a command with C codewords of N bits each:

- All C N bits in at the tlast: every codeword is decoded.
- The tlast comes before the C N bits are in: the codeword that holds the last bit is completed with LLRs of
  zero and decoded with the truncated flag, and the codewords after it close as NOT_RECEIVED. A burst that
  ends exactly at a codeword boundary leaves no codeword truncated.
- No bits at all (a no-data marker, or a tlast beat that carries no bits): every codeword closes as
  NOT_RECEIVED.
- Bits beyond the C N bits are dropped and counted in DROPPED_BITS.
- A no-data marker that arrives after bits of its burst closes the burst like a tlast that carries no bits.
- An abort beat: the codeword being filled is discarded, and it and the codewords after it close as ABORTED,
  also when the burst has no bits. Codewords already complete are decoded as usual.
- A command that was rejected (a field out of range) yields one REJECTED status beat when its burst closes,
  and its beats are dropped and counted.

A codeword is full when its N bits are in. Its slot in the codeword pool is then handed to the scheduler and
the carrier continues in its other slot. Closures that produce status without decoding (NOT_RECEIVED,
ABORTED, ORPHAN and REJECTED) are handed to the scheduler in the carrier's order too, so their status beats
take their place behind the carrier's earlier codewords and the intake never waits on the output.

``s_axis_soft_tready`` is high except in these cases:

- during reset,
- while the offered beat is a data or erasure beat and its carrier's filling pool slot still waits for an
  engine or is being loaded,
- for one cycle after a beat whose tag change closes an open burst (the beat is taken in that cycle, after
  the close, and if the close handed over a slot that still waits, the beat waits for it as above),
- while the scheduler's ready queue has fewer than 24 free entries.

At the throughput of doc/ldpc_decoder.rst the second and fourth cases do not occur.

Status beats
------------

Every commanded codeword yields exactly one status beat, an orphan burst one, and a rejected command one.

=========== =============== ====================================================================
Bits        Field           Meaning
=========== =============== ====================================================================
[7:0]       carrier         carrier of the command or burst
[23:8]      tag             tag of the command or burst
[28:24]     index           codeword index in the command, 0 for ORPHAN and REJECTED
[29]        last            last status beat of its command or burst
[33:30]     code            code id of the command, 0 for ORPHAN
[35:34]     modulation      modulation of the command, 0 for ORPHAN
[38:36]     outcome         0 DECODED, 1 FAILED, 2 NOT_RECEIVED, 3 ABORTED, 4 ORPHAN, 5 REJECTED
[39]        truncated       the codeword was completed with LLRs of zero
[44:40]     iterations      iterations run, 0 when nothing was decoded
[59:48]     erasures        bits of the codeword that came from erasure beats, 0 when nothing was decoded
other       reserved        zero
=========== =============== ====================================================================

A REJECTED command with an out-of-range carrier reports the command's carrier, code and modulation fields as
given.

Data packets
------------

A DECODED or FAILED codeword is followed by one data packet of ceil(K / 64) beats. Bit k of the information
bits is bit k mod 64 of beat floor(k / 64). K is a multiple of 8, and ``tkeep`` marks the valid bytes of the
last beat (all ones on the others). ``tuser`` carries the carrier and ``tlast`` marks the last beat. Other
outcomes have no data packet.

Order
-----

Runs and closures leave in the order in which the scheduler dispatched them, and the codewords of a run in
lane order. Per carrier, status beats therefore leave in command order and, within a command, in codeword
order. Across carriers the order is free.

A codeword's data packet is offered only after its status beat has been transferred. A data sink may wait for
the status beat before it takes data, but a status sink must never wait for data. A later status beat can wait
until an earlier codeword's data packet has been taken.

Resets
------

The decoder's reset clears every queue, slot, run and counter and restores every register. Beats that arrive
after it for commands issued before it belong to orphan bursts. Software issues again the commands of windows
whose bursts it still expects.

A reset of the demodulator alone cuts its open bursts without a tlast and forgets its queued windows. The
decoder closes a cut burst at the next tag change on its carrier, truncated. Commands for windows that the
demodulator forgot are never closed by the stream, so software issues those windows again to the demodulator
with the same tags (each then ends in a burst or a no-data marker), or resets the decoder too.

Registers
---------

The register port follows the demodulator's bus behaviour (doc/registers.rst): one aligned 32-bit word per
register, a write applied in the cycle after it is taken and answered in the cycle after that, SLVERR and no
effect for an address outside the map, a read-only register, a partial ``wstrb`` or a value out of range,
and no transfer taken while ``rst_n`` is low. A write with a bit set above its register's field is out of
range. In the first cycle after ``rst_n`` rises a write and a read can
both be taken. The C header ``sw/cnr_ldpc_regs.h`` gives every address and field.

======= ============= ====== ============ ===========================================================
Address Name          Access Reset        Fields
======= ============= ====== ============ ===========================================================
0x0000  ID            RO     0x434E4C31   identifier ("CNL1")
0x0004  PARAMS        RO     build        [7:0] NUM_CARRIERS, [11:8] NUM_ENGINES, [23:16] CMD_DEPTH
0x0008  STATUS        RO     1            [0] idle: no command queued, no slot full, no run or beat in
                                          flight
0x000C  CONTROL       W1P    0            [0] clear every counter
0x0010  MAX_ITER      RW     12           [4:0] maximum iterations, 1 to 31
0x0014  SCALE_BPSK    RW     32           [11:0] demapper scale of BPSK
0x0018  SCALE_QPSK    RW     64           [11:0] demapper scale of QPSK
0x001C  SCALE_8PSK    RW     200          [11:0] demapper scale of 8PSK
0x0020  BURSTS        RO     0            bursts that closed a command with at least one bit, a
                                          rejected command's burst included
0x0024  CODEWORDS     RO     0            status beats DECODED or FAILED
0x0028  FAILURES      RO     0            status beats FAILED
0x002C  ORPHANS       RO     0            orphan bursts
0x0030  SKIPPED       RO     0            commands closed without bits (NOT_RECEIVED for every codeword)
0x0034  DROPPED_BITS  RO     0            bits dropped: orphan, rejected, out-of-range carrier and beyond
                                          the last codeword
0x0038  REJECTED      RO     0            rejected commands
======= ============= ====== ============ ===========================================================

Counters are 32 bits and wrap. A counter event in the apply cycle of a clear is lost. A new MAX_ITER applies to
runs dispatched after its apply cycle, and a new scale to beats accepted after it, so software changes a scale
only while its modulation's bursts are idle.
