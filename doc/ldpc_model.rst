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
vectors.py    vector files for the testbenches
============= ===================================================================================

The encoder puts the information bits first and solves the parity bits from H by Gauss-Jordan elimination,
so it does not rely on the dual-diagonal structure. ``layered.decode`` decodes a batch of codewords of one
code, each alone, and removes a codeword from the batch when it stops. ``layered.decode_run`` decodes one
engine run with its codewords side by side in lanes, reads through a segmented rotation and freezes a
stopped codeword by masking its lanes. The self-checks compare the two.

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
