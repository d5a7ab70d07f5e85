Interface
=========

``cnr_rx`` is a bank of burst PSK demodulators that shares one datapath among ``NUM_CARRIERS`` carriers. It
runs on one clock and one synchronous active-low reset. Samples arrive in a TDM frame with one slot per
carrier. Software commands a search window per expected burst, and the block answers every window with exactly
one descriptor and exactly one ``tlast`` on the soft stream. A burst that is found delivers exactly its
commanded number of soft symbols.

Parameters
----------

============== ======= =========== ====================================================
Name           Default Range       Meaning
============== ======= =========== ====================================================
NUM_CARRIERS   32      16 to 64    slots per frame, even
MAX_PREAMBLE   128     64 to 256   longest preamble in symbols, multiple of 32
FF_TAPS        8       4 to 8      feed-forward equalizer taps at T/2
============== ======= =========== ====================================================

Derived at elaboration: the replay depth D is the next power of two at or above
2 x 64 + 2 x MAX_PREAMBLE + 19 valid samples (512 for the default, 1024 at MAX_PREAMBLE 256), and the
window queue holds D / 32 entries per carrier (16 and 32). Elaboration fails for a parameter set outside the
ranges.

Ports
-----

All ports are synchronous to ``clk``. Streams follow AXI4-Stream rules: a transfer happens on a rising edge with
``tvalid`` and ``tready`` both high, and a source holds ``tvalid`` and its payload until the transfer.

==================== ===== ====== =========================================================================
Port                 Dir   Width  Description
==================== ===== ====== =========================================================================
clk                  in    1      clock, 600 MHz in the reference flow
rst_n                in    1      synchronous reset, active low
s_axis_sample_tvalid in    1      a sample is present in this slot
s_axis_sample_tdata  in    24     {Q[11:0], I[11:0]}, two's complement
s_axis_sample_tuser  in    6      slot index of the beat
s_axis_cmd_tvalid    in    1      command valid
s_axis_cmd_tready    out   1      command accepted
s_axis_cmd_tdata     in    128    command word
m_axis_soft_tvalid   out   1      soft symbol valid
m_axis_soft_tready   in    1      soft sink ready
m_axis_soft_tdata    out   16     {Q[7:0], I[7:0]} soft values
m_axis_soft_tuser    out   25     {tag[15:0], no_data, abort, erasure, carrier[5:0]}
m_axis_soft_tlast    out   1      last beat of a window
m_axis_desc_tvalid   out   1      descriptor valid
m_axis_desc_tready   in    1      descriptor sink ready
m_axis_desc_tdata    out   256    descriptor word
s_axil_*             \-    \-     AXI4-Lite slave, 16-bit address, 32-bit data, no ``prot`` signals
==================== ===== ====== =========================================================================

The sample input has no ``tready`` and never stalls.

Time base
---------

A frame has NUM_CARRIERS slots, and slot s of every frame belongs to carrier s. After reset the block aligns its
slot counter to the first beat with ``tvalid`` high, taking that beat's ``tuser`` as its slot. Frame 0 is the
frame of that beat. From then on an internal 48-bit frame index counts frames and is never loaded.

The sample counter that software sees is the frame index plus an offset. The offset is 0 after reset. Loading
the counter (LOAD_HI, then LOAD_LO, see the register map) changes only the offset, at the next frame
boundary, so that the counter reads the loaded value in that frame. Command start counts are converted to the
internal index with the offset in force when the command is accepted. A load therefore never moves a queued
window.

Samples
-------

A beat with ``tvalid`` high whose ``tuser`` equals the expected slot is the sample of that slot's carrier. A slot
with ``tvalid`` low is idle: its carrier has no sample in that frame, and nothing in the carrier's processing
advances. A carrier slower than the frame rate therefore leaves some of its slots idle. Its matched filter,
search positions, replay delay and loops are all counted in its own valid samples.

The block serves bursts whose constellation radius, the output of a unit-energy matched filter at the pulse
centre on the input scale, lies between 64 LSB and the input's full scale of 2,047 LSB, a range of 30 dB, with
the acquisition history shift at its reset value of 5. Over this range the burst reaches the timing loop at
unit radius. Below it the gain word stays at its largest value (16 - 2^-12) and the burst arrives below unit
radius. The false-alarm figure is measured on noise of 24 and 64 LSB rms per rail at the input.

A beat whose ``tuser`` differs from the expected slot is dropped and counted in STAT_DROPS. The carrier of the
expected slot then receives a zero sample, and the gap flag is set in the descriptor of every window of that
carrier whose search or burst uses that sample (see the gap field under Descriptors). The block re-aligns
only when software writes the realign bit of CONTROL. It then takes the first valid beat after the apply cycle
as the new alignment, the frame index keeps counting, and every unreported window of every carrier ends
aborted with reason REALIGN (14). That beat opens a new frame only if its slot is below the
expected slot or the expected slot is 0, so a stream that kept its alignment keeps its frame index. A flush through the registers ends the unreported windows
of its carrier, or of every carrier, aborted with reason FLUSH (13). A flush takes effect in the apply cycle of
its CONTROL write, and a realignment in the cycle after the beat that it aligns to.

Commands
--------

================ =========== ========================================================================
Bits             Field       Meaning
================ =========== ========================================================================
[7:0]            carrier     carrier index
[55:8]           start       window start on the sample counter, in frames
[63:56]          window      width W in symbols, 1 to 64 (2W candidate positions)
[71:64]          segments    preamble length L / 8, 4 to MAX_PREAMBLE / 8 (L = 32 to MAX_PREAMBLE)
[73:72]          modulation  0 BPSK, 1 QPSK, 2 8PSK
[78:76]          pilot_len   pilot block length P, 0 to 4 (0 means no pilots)
[92:80]          payload     data symbols N, 1 to 4096
[104:96]         spacing     data symbols between pilot blocks, 16 to 256 (ignored, and not checked, when
                             P is 0)
[127:112]        tag         software tag, returned in the descriptor
other            reserved    must be zero
================ =========== ========================================================================

A burst consists of L BPSK preamble symbols from the carrier's preamble table, then N data symbols with a block
of P pilot symbols after every ``spacing`` data symbols, but never after the last data symbol. Pilots are BPSK,
and bit j of the carrier's pilot pattern gives pilot j of every block (1 means -1). BPSK symbols lie at +1 and
-1 on the real axis, QPSK symbols at (+-1 +-j)/sqrt(2) with Gray mapping, and 8PSK symbols at exp(j pi k/4) with
Gray mapping.

The window [S, S+W) covers the candidate instants of preamble symbol 0's pulse centre at the matched-filter
input. It opens at the carrier's first valid sample with frame index at or after S and covers that sample and
the next 2W - 1 valid samples of the carrier. The carrier's search reaches a window at the carrier's first
valid sample after the previous window has opened or ended LATE, or after the window was accepted if the
search was already waiting for it. Idle slots take no part in this. On a carrier with idle slots a window can
therefore start at any frame after the previous window's last candidate.

A command is accepted when its carrier's queue has room. While the addressed queue is full, ``tready`` stays
low, which also holds commands for other carriers. An accepted command that fails a check still takes a queue
entry and ends with an aborted descriptor. The checks, in priority order:

================= =============== ===========================================================================
Reason            Code            Condition
================= =============== ===========================================================================
CARRIER_RANGE     11              carrier >= NUM_CARRIERS. No queue entry is used; the descriptor follows
                                  the descriptors already waiting for release
FIELD             8               a field out of range or a reserved bit set
DISABLED          15              the carrier is disabled in CARRIER_CFG
TOO_CLOSE         9               the internal start is earlier than the current frame plus MIN_LEAD
ORDER             10              the window starts before the end of the carrier's latest accepted window.
                                  That end is S + 2W on the frame count, whatever the carrier's rate. On a
                                  slower carrier a later window whose first candidate falls before the
                                  earlier window's last ends LATE
================= =============== ===========================================================================

Commands for one carrier must therefore come in time order. A command whose start is at least MIN_LEAD + 1
frames ahead of the sample counter at the handshake is never TOO_CLOSE or LATE. ``s_axis_cmd_tready`` is low
in the reset cycles (see Reset) and for one cycle after a command for the same carrier is accepted. The
carrier's enable bit is sampled at the handshake.

A window ends aborted with reason LATE (12) in three cases: its start has already passed when the carrier's
search reaches it, its first candidate has passed before the carrier's previous window finishes, or its search
result arrives after the replay has reached the burst's launch sample.

A window that ends LATE because its start has passed is never searched. The carrier's candidate evaluation
passes it in one visit after the window before it has finished, and a window whose first candidate falls on
that visit also ends LATE.

Burst processing
----------------

The search of a window evaluates all 2W candidates and ends with the found or missed decision. A candidate
passes when its normalized preamble correlation exceeds the threshold of the table ETA for its preamble
length. A window with no passing candidate ends missed with reason NO_PEAK (1). Otherwise the burst is
demodulated from the replay of the carrier's samples, D valid samples behind the live input, and must pass
each handoff in turn:

========================= ===================================== ================================
State                     Leaves when                           Reason on failure
========================= ===================================== ================================
timing                    timing lock within TM_TIMEOUT symbols TIMING (2)
training                  equalizer error below TRAIN_THR       TRAINING (3)
                          within TRAIN_TIMEOUT symbols
tracking                  at the end of the preamble: carrier   CARRIER (4), FREQUENCY (5),
                          lock, coarse plus fine frequency      AMBIGUITY (6)
                          within CAPTURE - G, ambiguity
                          resolved
payload                   after the last data symbol            none
========================= ===================================== ================================

The frequency test passes when the magnitude of the descriptor's frequency (coarse plus fine) is at most
CAPTURE - G. The guard G narrows the limit where the estimate spreads most, at short preambles and low Es/N0,
so that a burst at 2.5 % of the symbol rate stays outside it. It is taken from the preamble length L and the
Es/N0 class q (0 to 12) that the carrier unit forms from the preamble (doc/units.rst, Fine frequency), in the
descriptor's frequency units:

======= ===== ===== ===== ===== ===== ===== ===== ===== =====
L       q 0-4 5     6     7     8     9     10    11    12
======= ===== ===== ===== ===== ===== ===== ===== ===== =====
32      128   128   112   88    67    50    34    21    9
40      68    67    48    33    19    7     0     0     0
48      33    26    13    2     0     0     0     0     0
56      9     1     0     0     0     0     0     0     0
64 on   0     0     0     0     0     0     0     0     0
======= ===== ===== ===== ===== ===== ===== ===== ===== =====

A CAPTURE below G passes no burst. When the carrier lock first asserted in the second half of the preamble
(fewer than L / 2 preamble symbols from that symbol to the last, both counted), the coarse frequency from
acquisition must also lie within CAPTURE, without the guard.

The descriptor's clock flag is set when the carrier loop is locked at the burst's last symbol and the
preamble's class q is at least Q_HOLD of the burst's modulation and preamble length. Q_HOLD is the lowest class
at which, at the lowest Es/N0 that the class admits, three standard deviations of the preamble's frequency
estimate lie within the residual at which 0.2 % of payloads lose the phase (doc/units.rst). A found burst
with tlock and clock set is expected to keep the carrier phase over its payload, at the reset CR_KP_TRK and
CR_KI_TRK, and so to decode at the error rate that the noise gives. Below Q_HOLD the residual can exceed what the decision-directed loop of the
payload holds, and such a burst can decode as noise while its lock metric stays low, so its clock flag is
cleared whatever the lock. Q_HOLD does not change the outcome, and a burst missed at the end of its preamble
reports its clock flag by the same rule. A burst cut by a flush or realignment reports its clock flag cleared
(Descriptors).

========== ===================================================================================
Modulation Q_HOLD by preamble length L
========== ===================================================================================
BPSK       8 at L = 32, 6 at 40, 0 from 48 on
QPSK       12 at 32, 11 at 40, 10 at 48, 8 at 56 and 64, 7 at 72, 6 at 80 to 112,
           5 at 120 to 136, 4 at 144 to 160, 0 from 168 on
8PSK       13 at 32 to 80 (never set), 12 at 88 and 96, 11 at 104, 10 at 112 to 128,
           9 at 136 to 240, 8 from 248 on
========== ===================================================================================

A burst that fails before its payload ends missed and sends no data symbols, so its window closes with a
no-data marker beat. In the payload a burst always
delivers exactly N data symbols. Loss of lock, a frozen equalizer and phase slips are reported in the
descriptor but do not stop it.

A found burst is launched at its launch sample, the replayed sample 7 samples before its peak candidate. The
footprint of a burst of T symbols (T = L + N + P floor((N - 1) / spacing)) runs from its launch sample to
2(T - 1) + 3 samples after its peak candidate. With symbol 0 on the peak candidate at the nominal symbol
period, that is the sample after the newest interpolation point of the last symbol, at which the last symbol
leaves the equalizer. A later burst on the same carrier whose footprint would start more than one sample
before the end of the last launched burst's footprint is reported missed with reason OVERLAP (7). Otherwise
the later burst's launch always ends the earlier burst, which keeps exactly the symbols whose strobes lie more
than one sample before the later launch sample. If the earlier burst has delivered fewer than N data symbols
at that moment, the missing ones are sent as erasures with its ``tlast``, before any symbol of the later
burst, and its descriptor has the truncated bit set.

A guard of 4 symbols, with the later symbol 0 at least 2(T - 1) + 10 samples after the earlier one, is never
OVERLAP. It leaves the earlier burst all its symbols for any fractional timing of either burst and a clock
offset of the earlier burst within +-100 ppm, up to the longest burst (MAX_PREAMBLE + 4,096 + 1,020 symbols,
5,372 at a MAX_PREAMBLE of 256). Each peak candidate lies within half a sample of its symbol 0, so the later
launch sample lies at least 2(T - 1) + 2.5 samples after the earlier symbol 0, and the earlier burst keeps
every strobe up to 2(T - 1) + 1.5 samples after it. Its last strobe lies at most 2(T - 1)(1 + 10^-4) samples
after it, less than 2(T - 1) + 1.08, which leaves 0.42 sample for the timing loop's error.

Soft symbols
------------

Only data symbols are sent, one per beat, and every beat carries the tag of its command:

========== ============ ===============================================================================
Field      Bits         Meaning
========== ============ ===============================================================================
soft I     tdata[7:0]   floor(32 z_I + 1/2) saturated to -128..127, z the equalized symbol at
                        unit radius
soft Q     tdata[15:8]  floor(32 z_Q + 1/2) saturated to -128..127
carrier    tuser[5:0]   carrier index
erasure    tuser[6]     the symbol was lost to a full buffer or to truncation, soft values are zero
abort      tuser[7]     the beat closes a burst cut by a flush or realignment, soft values zero, erasure
                        clear, tlast set
no_data    tuser[8]     marker of a window without data symbols, soft values zero, erasure and abort
                        clear, tlast set
tag        tuser[24:9]  tag of the window's command (command bits [127:112])
tlast      tlast        last beat of the window: the last data symbol, the abort beat or the marker
========== ============ ===============================================================================

Every window of a carrier in range ends in exactly one ``tlast`` beat, and per carrier these beats leave in
command order. The beat is the last data symbol of a burst that formed all N data symbols, the abort beat of
a burst cut in its payload, or one no-data marker beat for a window that delivered no data symbol. A flush or
realignment that takes effect in a burst's payload before its last data symbol is formed cuts the burst with
an abort beat. One that takes effect after the last data symbol is formed lets the burst deliver all N data
symbols with ``tlast`` on the last, and the descriptor is then aborted with count N unless the burst still
counts as holding its ``tlast`` beat (Meeting requests). That covers a window missed
at the search or before the payload, one that ended LATE or OVERLAP, one rejected at intake and one flushed
or realigned before it delivered a data symbol. A marker carries its window's carrier and tag. Every beat of
a window, whether data, erasure, abort or marker, carries that window's tag, and a window's beats all leave
before any beat of the carrier's next window. A command whose carrier is out of range (CARRIER_RANGE) has no
stream and therefore no marker.

Beats of one carrier leave in symbol order. Carriers are served round robin, so bursts of different carriers
interleave on the stream. Each carrier has a soft buffer of 64 data symbols. A data symbol that arrives while its
carrier's buffer holds 64 symbols becomes an erasure. Erasures take no buffer space and keep their place in
symbol order, so the burst still delivers exactly N beats and its ``tlast``. Up to four beats that have left
the buffers wait in the output stage, so a stalled sink can still receive up to four more symbols of a
carrier before its first erasure.

Descriptors
-----------

Every window ends in exactly one descriptor. Per carrier, descriptors leave in command order, and the
descriptor of every window leaves after the window's ``tlast`` beat has been taken on ``m_axis_soft``, so a
soft sink that stalls also holds the descriptors of windows without data. Across carriers the order is free.

With both sinks ready, a window's descriptor leaves within a bounded time of the latest of three events: the
end of the window (frame S + 2W of the internal frame index), the transfer of the descriptor of every window
commanded earlier on its carrier, and the handshake of its command. The time is the datapath's answer to the
window plus that of burst control and the output unit. The datapath answers after the search delay of
2 MAX_PREAMBLE - 1 valid samples of the carrier and, for a launched burst, after its replay D valid samples
later and its 2(T - 1) + 5 samples from the peak to the end of its footprint. Burst control and the output
unit add at most 5 QUEUE_DEPTH (NUM_CARRIERS + 1) + 8 NUM_CARRIERS + 64 cycles, with QUEUE_DEPTH = D / 32:

============ =========== ============= ============
NUM_CARRIERS QUEUE_DEPTH MAX_PREAMBLE  Cycles
============ =========== ============= ============
16           16          64 to 128     1,552
32           16          64 to 128     2,960
64           16          64 to 128     5,776
32           32          256           5,600
============ =========== ============= ============

Most of it is descriptor release. Descriptors are released one at a time, at most one every five cycles, in
turn over the carriers and the out-of-range queue, so the longest wait is that of a window behind
QUEUE_DEPTH - 1 windows of its carrier while every other carrier has as many waiting. The remainder covers a
visit of the carrier for each of the open, evaluation and demodulation heads, the turn of the soft stream over
the carriers and the tlast report. These figures are derived from the design. The whole bound from the latest
event is checked, under random stimulus and without a proof, only in the 4-carrier build of the window proof
(QUEUE_DEPTH 2, a replay depth of 12 frames and bursts of up to 4 data symbols), as 96 cycles
(doc/known_issues.rst).

A descriptor is released four cycles before it is offered on ``m_axis_desc``, and no other descriptor is
released until it has been transferred. While the sink stalls, the descriptor offered at the port is therefore
the only one released, and every later window still has its outcome open to a flush or realignment. A flush
or realignment reaches descriptor release one cycle after it takes effect, so a descriptor released in that
cycle keeps its outcome.

============ ========= ==============================================================================
Bits         Field     Meaning
============ ========= ==============================================================================
[1:0]        outcome   0 found, 1 missed, 2 aborted
[7:4]        reason    reason code, 0 for found
[15:8]       carrier   carrier field of the command
[31:16]      tag       software tag of the command
[86:32]      arrival   instant of preamble symbol 0's pulse centre at the matched-filter input, in
                       1/256 symbol (1/128 sample) on the sample counter
[111:96]     frequency coarse plus fine frequency, signed, cycles per sample x 2^16
[127:112]    gain      gain applied to the burst, unsigned Q4.12
[151:128]    peak      correlation metric S of the peak, saturated at 2^24 - 1
[175:152]    runner    largest S more than one symbol from the peak, saturated at 2^24 - 1
[199:176]    threshold eta_K x 8 x E at the peak, the same scale as S, saturated at 2^24 - 1
[200]        tlock     timing loop locked at the end of the burst
[201]        clock     carrier loop locked at the end of the burst, with a preamble class of at least
                       Q_HOLD (Burst processing)
[202]        frozen    the equalizer froze at least once during the burst
[203]        gap       a dropped beat fell on a sample of the window's search, from its first
                       candidate to 2(L - 1) samples after its last candidate, or into the burst's
                       footprint
[204]        overflow  at least one symbol became an erasure for a full buffer
[205]        truncated the burst was ended by the next burst's start and padded with erasures
[211:208]    slips     phase slips detected and undone, saturating
[228:216]    count     data symbols delivered, including erasures
[244:232]    erasures  erasures sent
other        \-        zero
============ ========= ==============================================================================

The arrival time is the command's own start count plus the measured distance from the window's start on the
internal index, so a counter load between command and descriptor never shifts it. The distance is signed, and
a pulse centre before the window's first frame gives an arrival before the start count. For a carrier with idle
slots the fraction is a fraction of the carrier's sample interval after the frame of the sample at or before
the pulse centre. Fields that were never measured are zero: the arrival, frequency and gain of a window with no peak, and
the status fields (tlock, clock, frozen, gap, overflow, truncated, slips, count and erasures) of an aborted
window that was never launched. A window whose burst a flush or realignment cut, in its preamble or its
payload, reports tlock, clock, frozen and slips as zero as well, and in count and erasures the data beats sent
before its abort beat. A window whose burst had already ended when the flush or realignment reached it is
aborted with the status fields of that end.

Registers
---------

.. include:: registers.rst

Reset
-----

``rst_n`` resets the single clock domain, which is the whole block. It is registered at the top before it
reaches the units, so the logic behind the ports enters reset one cycle after ``rst_n`` falls and leaves it one
cycle after ``rst_n`` rises. The ports are quiet in every cycle in which ``rst_n`` is low and in the first cycle
after it rises:

* ``s_axis_cmd_tready``, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low,
* ``m_axis_soft_tvalid``, ``m_axis_desc_tvalid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low,
* the sample input is ignored.

No transfer is taken on any port in these cycles, so none meets logic that is in reset or about to be reset. A
transfer that has not completed when ``rst_n`` falls is dropped. Reset clears every queue, buffer and context,
so no descriptor, soft beat or marker is sent for a window commanded before it, and the registers return to
their reset values. From the second cycle after ``rst_n`` rises every port accepts a transfer, so an access
offered in the first cycle is taken in the second. The first valid sample beat from that cycle on aligns the
time base.

Meeting requests
----------------

=========================================== ==============================================================
Requests that meet                           Outcome
=========================================== ==============================================================
commands for several carriers, one queue     ``tready`` low holds all of them until the full queue has room
full
counter load and a command in one frame      the command is converted with the offset in force in the cycle
                                             it is accepted. The new offset applies from the next frame
counter load and a COUNT_LO read             the read returns the counter of the frame five cycles before
                                             its sampling cycle, before the load
table write and a command for that carrier   a write while the carrier has an unreported window gets SLVERR;
                                             the command is accepted as usual
flush and a command for the same carrier     a command accepted in the cycle of the flush or later is not
in one cycle                                 flushed
realign and a window being searched          the window ends aborted (REALIGN), even if a peak was found
flush or realign and a window with an        every window accepted before the flush cycle and not
outcome                                      released by the cycle after the request takes effect ends
                                             aborted with FLUSH (or REALIGN), and the later
                                             of two such requests gives the reason. The one exception is
                                             the next row. A launched burst still delivers its soft
                                             symbols or abort beat before its descriptor, and a window
                                             without a data symbol its marker
flush or realign and a burst's last symbol   a request before the last data symbol is formed cuts the burst
                                             with an abort beat. After it, and before the tlast beat is in
                                             the soft buffer, the burst sends all N symbols and ends
                                             aborted with count N. A found burst whose tlast beat is in
                                             the soft buffer, or was transferred at most two cycles before,
                                             when the request takes effect is not cut, it ends found. A
                                             later request that finds its tlast sent and its descriptor
                                             not released ends it aborted like any other window
two windows ending in one clock              acquisition estimates are pipelined, each window keeps its own
                                             results
descriptors of several carriers ready        released round robin, order between carriers is free
soft symbols of several carriers ready       round robin, one beat per clock
=========================================== ==============================================================

