LDPC reference model
====================

The reference model of ``cnr_ldpc`` is the NumPy package ``dv/model/ldpcmodel``. It is written from
doc/ldpc_interface.rst and doc/ldpc_decoder.rst and gives the expected data and status of every decoder
test. It contains the transmit chain that the tests and measurements need (encoder, mapper, AWGN channel and
the demodulator's soft-symbol quantization), the bit-exact demapper and layered decoder, a floating-point
sum-product decoder fed exact LLRs, and a transaction model of the bank.

Modules
-------

============= ===================================================================================
Module        Content
============= ===================================================================================
codes.py      parser of the code table ``rtl/cnr_ldpc_codes.vh``, H of every code
spa.py        floating-point sum-product decoder, vectorised over frames
family.py     code ids, sizes and rates, and the code of an id
encoder.py    systematic encoder, solved from H over GF(2), and the syndrome
mapper.py     bits to symbols with the demodulator's constellations, AWGN, soft quantization
demapper.py   bit-exact demapper, and the exact LLR of an unquantized symbol
layered.py    bit-exact layered normalized min-sum decoder, alone or in engine runs
bank.py       transaction model of the bank: commands and beats in, status and data out
streams.py    random and directed streams of commands and soft beats for the bank
vectors.py    vector files for the testbenches
============= ===================================================================================

The encoder puts the information bits first and solves the parity bits from H by Gauss-Jordan elimination,
so it does not rely on the dual-diagonal structure. ``layered.decode`` decodes a batch of codewords of one
code, each alone, and removes a codeword from the batch when it stops. ``layered.decode_run`` decodes one
engine run with its codewords side by side in lanes, reads through a segmented rotation and freezes a
stopped codeword by masking its lanes. The self-checks compare the two.

Bank model
----------

``bank.Bank`` takes the bank's inputs one transfer at a time in the order the ports accept them: decode
commands, soft beats, register writes and the decoder's reset. ``bank.run`` does the same for an event list.
It keeps every carrier's command queue and open burst, demaps and packs the bits of each burst into its
codewords, and appends to the carrier's output every status beat in the order the specification gives,
with the data packet of each decoded or failed codeword. A codeword is decoded alone, because its result does
not depend on what shares its run. The model also keeps the counters of the register map.

The model needs no timing, so a few rules are placed on the stimulus instead:

- A command is taken into a queue that has room. A command that would be taken into a full queue raises
  ``ModelError``, since the port holds it back.
- A beat offered in the same cycle as the command it belongs to is placed before the command, because the
  command is visible from the next cycle.
- MAX_ITER applies to codewords completed after the write. The bench therefore writes MAX_ITER only while
  STATUS reads idle, and a scale only while no burst of its modulation is open.
- A counter clear applies at its place in the stream and must likewise be written while the bank is idle.

A reset of the decoder ends an epoch. The outputs owed at the reset are lost, so for an epoch that a reset
ended (cut) every carrier's output seen by the bench must be a prefix of the model's sequence, and the data
packet of its last status beat may be missing. Outputs after the reset are compared exactly. A reset of the
demodulator alone is not an event of the model, because the decoder sees only its effect on the stream (a
tag that changes without a tlast, or windows that never close).

Order across carriers is free, so expected outputs are given per carrier. The counters are those of the last
epoch at the end of the stream.

Vector files
------------

The benches get their stimuli and expected results from ``python3 -m ldpcmodel`` with ``dv/model`` on
``PYTHONPATH``. Every file is plain text with one value a token in hexadecimal. Signed values are written in
two's complement at their width (an LLR of -1 is ``1f``), and 64-bit words in 16 digits.

Engine vectors
~~~~~~~~~~~~~~

``python3 -m ldpcmodel engine OUTDIR [--codes all|ID,...] [--runs R] [--max-iter M] [--modulation
bpsk|qpsk|8psk] [--seed S] [--trace]`` writes R runs per code. The first run of each code holds the largest
count of noiseless codewords at full LLR magnitude, the second the largest count of all-zero LLRs, and the
others a random count of codewords sent at random Eb/N0 around the code's waterfall, so that partners of a
run stop at different iterations and some fail.

================= ====================================================================================
File              Tokens
================= ====================================================================================
engine_runs.hex   the number of runs, then per run: code id, codeword count G, MAX_ITER, and G times
                  N channel LLRs (5 bits) in bit order
engine_expect.hex per run and codeword in lane order: iterations, outcome (0 DECODED, 1 FAILED) and
                  ceil(K / 64) data words, bit k at bit k mod 64 of word k / 64
engine_trace.hex  with ``--trace``: the number of runs, then per run the number of iterations T it ran
                  and T arrays of 24 x G Z APP values (8 bits), column by column, lane g Z + i of
                  column c holding bit c Z + i of codeword g
================= ====================================================================================

The last data word of a codeword is zero above bit K mod 64.

Bank vectors
~~~~~~~~~~~~

``python3 -m ldpcmodel bank OUTDIR [--case random|reset|directed] [--bursts B] [--num-carriers C]
[--cmd-depth D] [--seed S]`` writes a stream and its expected outputs. The random case spreads B bursts over
six carriers with every intake rule: normal and noisy bursts (some of which fail), erasures, truncated,
aborted and cut bursts, no-data markers, bits past the last codeword, rejected commands, orphan bursts, a
command for a carrier out of range, and writes of MAX_ITER and the QPSK scale half way. The reset case adds two
decoder resets in mid-traffic and no writes. The directed case is the short stream of the self-checks.

================== ===================================================================================
File               Tokens
================== ===================================================================================
bank_stim.hex      the number of events, then one event a line: ``0`` and the 64-bit command word, ``1``
                   and the soft beat's ``tdata`` (16 bits), ``tuser`` (25 bits) and ``tlast``, ``2`` and
                   a register address and write value, or ``3`` for a reset of the decoder
bank_expect.hex    the number of epochs, then per epoch: the cut flag and the number of status beats, and
                   per status beat, grouped by carrier in carrier order: the 64-bit status word, the
                   number of data beats, and per data beat its ``tdata`` and ``tkeep``
bank_counters.hex  BURSTS, CODEWORDS, FAILURES, ORPHANS, SKIPPED, DROPPED_BITS and REJECTED at the end
================== ===================================================================================

The bench keeps the file order of each carrier's events, and may interleave carriers differently. It holds a
register write until every earlier event has been taken and STATUS reads idle, and asserts the reset after
every earlier event has been taken. Data beats carry the status word's carrier in ``tuser`` and ``tlast`` on
the last beat, and are compared under ``tkeep``.
