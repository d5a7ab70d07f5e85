LDPC code family
================

The decoder bank decodes 12 quasi-cyclic LDPC codes of the project's own
design. Each code has a base matrix of mb rows and 24 block columns, lifted by
Z. A block with shift s is the Z x Z identity shifted cyclically, so that
H[r Z + i][c Z + ((i + s) mod Z)] = 1 for i = 0 .. Z - 1. Block columns 0 to
23 - mb carry the information bits in order (bit c Z + i is lane i of block
column c) and the remaining mb block columns carry the parity bits. There is no
puncturing, shortening or interleaving, so N = 24 Z and K = (24 - mb) Z.

The base matrix is designed once per rate and the shifts once per code. The
script ``rtl/gen_ldpc_codes.py`` does both from a fixed seed and writes the
constant table ``rtl/cnr_ldpc_codes.vh`` that the RTL includes and the model
parses. The table and the script are committed together, and the table is
never edited by hand::

   python3 rtl/gen_ldpc_codes.py -o rtl/cnr_ldpc_codes.vh \
     --hazard dv/unit/ldpc_engine/cnr_ldpc_codes_hazard.vh --report build/ldpc/codes_report.txt

The script needs NumPy and SciPy and runs in about 35 s. Its defaults are seed
1 and a read-to-write latency of 10 cycles.

Codes
-----

The code id has 4 bits. Bits 3:2 select the rate and bits 1:0 the lifting size
(0 for Z = 24, 1 for 48, 2 for 96). Lifting value 3 is not a code, so ids 3, 7,
11 and 15 are not used.

.. list-table::
   :header-rows: 1

   * - code id
     - rate
     - mb
     - Z
     - N
     - K
     - blocks
   * - 0, 1, 2
     - 1/2
     - 12
     - 24, 48, 96
     - 576, 1,152, 2,304
     - 288, 576, 1,152
     - 79
   * - 4, 5, 6
     - 2/3
     - 8
     - 24, 48, 96
     - 576, 1,152, 2,304
     - 384, 768, 1,536
     - 79
   * - 8, 9, 10
     - 3/4
     - 6
     - 24, 48, 96
     - 576, 1,152, 2,304
     - 432, 864, 1,728
     - 79
   * - 12, 13, 14
     - 5/6
     - 4
     - 24, 48, 96
     - 576, 1,152, 2,304
     - 480, 960, 1,920
     - 85

Base matrices
-------------

The parity part is dual-diagonal. With kb = 24 - mb, block column kb has
weight 3, with shift 1 in base rows 0 and mb - 1 and shift 0 in base row
mb / 2. Block column kb + j (j = 1 .. mb - 1) has shift 0 in base rows j - 1
and j. Summing all rows of H cancels the two shift-1 blocks and the staircase,
which gives the first parity block from the information bits alone. The
staircase then gives the other parity blocks one after the other, so a
terminal encodes in linear time. Base row numbers in this document are those of
this dual-diagonal order. The table lists the rows in decoding order instead,
and the dual-diagonal order is recovered from the staircase columns.

The information columns follow a degree profile per rate. The script places
them one at a time, highest degree first, each in the rows of lowest degree so
far, with ties broken towards rows that the column's other rows share with few
earlier columns and then at random. Row degrees therefore differ by at most
one. It draws 8 such placements and keeps the one with the lowest
protograph EXIT threshold on BPSK over AWGN.

.. list-table::
   :header-rows: 1

   * - rate
     - information column degrees
     - row degrees
     - blocks
     - EXIT threshold (Eb/N0)
   * - 1/2
     - 6 (6 columns), 3 (6 columns)
     - 6 and 7
     - 79
     - 0.83 dB
   * - 2/3
     - 8, 6 (3 columns), 3 (12 columns)
     - 9 and 10
     - 79
     - 1.54 dB
   * - 3/4
     - 4 (12 columns), 3 (6 columns)
     - 13 and 14
     - 79
     - 2.14 dB
   * - 5/6
     - 4 (16 columns), 3 (4 columns)
     - 21 and 22
     - 85
     - 2.82 dB

The first profiles (commit ``cf6a8d1``) had three weight-8 columns at rate 1/2
and mostly weight-3 columns at rates 3/4 and 5/6. They had slightly lower
thresholds but, at N = 576, higher frame error rates and undetected errors at
rate 5/6. The profiles above were chosen from a few candidates per rate by short
sum-product runs of 60 frame errors at N = 576, 1.1 dB above the normal
approximation. Those runs were made with a script that is not kept, and the
frame error rates below are the figures that count.

Shifts
------

The parity part's shifts are fixed as above. The information blocks' shifts are
chosen per code from a random stream of the code's own (seed, code id and design
number), one block at a time in random order. A 2k-cycle of the base graph is a
cycle of the lifted graph when the alternating sum of its shifts is zero modulo
Z. Each block takes, among the values that close the fewest 4-cycles, the value
that closes the fewest 6-cycles, with the blocks chosen so far. Passes over all
blocks then repeat this with every other block in place until nothing changes.
Blocks still on a 4-cycle are drawn again and the passes resume. The script
stops with an error if any 4-cycle remains after 40 rounds.

Every code is on its first design (design number 0), because every code met
its frame error rate target. A code that misses gets a second design from
another design number, listed in the script's ``DESIGNS``. The candidates can
be compared with ``make ldpc-code-designs`` (``LDPC_DESIGN_CODES`` lists the
codes), which runs designs 0 to 5 of each code 1.1 dB above the normal
approximation. That target has only been tried at a few frame errors, to check
that it runs.

Girth and cycle counts are taken from the lifted Tanner graph. A closed
non-backtracking walk shorter than twice the girth is a cycle, so the cycles of
length L are the trace of the L-th power of the non-backtracking matrix divided
by 2 L, exact up to length 10 in every code here.

.. list-table::
   :header-rows: 1

   * - code
     - girth
     - 6-cycles
     - 8-cycles
     - 10-cycles
   * - 0
     - 8
     - 0
     - 10,872
     - 123,000
   * - 1
     - 8
     - 0
     - 9,552
     - 121,056
   * - 2
     - 8
     - 0
     - 8,784
     - 122,304
   * - 4
     - 6
     - 1,512
     - 61,044
     - 1,129,752
   * - 5
     - 6
     - 384
     - 61,104
     - 1,136,832
   * - 6
     - 8
     - 0
     - 58,512
     - 1,117,536
   * - 8
     - 6
     - 2,640
     - 115,284
     - 2,436,024
   * - 9
     - 6
     - 864
     - 118,008
     - 2,445,552
   * - 10
     - 6
     - 96
     - 114,288
     - 2,434,848
   * - 12
     - 6
     - 25,488
     - 1,156,572
     - 46,124,328
   * - 13
     - 6
     - 18,576
     - 1,202,568
     - 45,976,032
   * - 14
     - 6
     - 11,040
     - 1,206,864
     - 46,379,232

No code has a 4-cycle.

Code table
----------

``rtl/cnr_ldpc_codes.vh`` is included inside a module. Its first line names the
script, the seed and the latency it was made with. It defines three constant
functions and nothing else, each a case statement with one entry per line and a
default of zero.

.. list-table::
   :header-rows: 1

   * - function
     - result
     - entry line
   * - ``cnr_ldpc_code_layers(input [3:0] code)``
     - ``[3:0]`` layer count mb
     - ``4'd5: cnr_ldpc_code_layers = 4'd8;``
   * - ``cnr_ldpc_code_edges(input [3:0] code)``
     - ``[7:0]`` block count E
     - ``4'd5: cnr_ldpc_code_edges = 8'd79;``
   * - ``cnr_ldpc_edge(input [3:0] code, input [7:0] index)``
     - ``[12:0]`` {layer_last[12], column[11:7], shift[6:0]}
     - ``{4'd5, 8'd17}: cnr_ldpc_edge = {1'b0, 5'd3, 7'd41};``

Edges 0 to E - 1 are listed in the decoder's processing order, layer by layer
as the decoder runs them (one base row per layer), and inside a layer in the
order the decoder reads the block columns. layer_last is set on a layer's last
edge. Comment lines (``//``) name each code ahead of its edges.

``dv/unit/ldpc_engine/cnr_ldpc_codes_hazard.vh`` holds the same codes in the
same format, ordered for the engine's testbench as described below. Its first
line carries ``--hazard``.

Decoding order
--------------

The order of the layers and of the block columns inside each layer is chosen
against the engine's read stalls, under this model of its scoreboard.

* Reads issue one block column per cycle in table order, continuing across
  layers and iterations, unless stalled.
* Layer l writes one block column per cycle in its read order. Its first write
  is at the later of its last read plus LAT and the previous layer's last write
  plus 1.
* A read of block column c at cycle t waits until t is at least the cycle of
  the last pending write to c from an earlier layer. A write in the same cycle
  is taken through the bypass.

Cycles per iteration is the steady-state distance between the first reads of
layer 0 in consecutive iterations (the distance between the fifth and sixth
iteration). The order depends only on the base matrix, so the three codes of a
rate share it. The script anneals the layer order and every layer's column
order from its own random stream (20,000 moves a rate) to the lowest cycles per
iteration at the default LAT of 10.

.. list-table::
   :header-rows: 1

   * - codes
     - layer order (base rows)
     - cycles per iteration at LAT 8, 10, 12
     - budget
   * - 0, 1, 2
     - 3 6 2 8 1 0 4 10 5 11 9 7
     - 99, 114, 134
     - 186
   * - 4, 5, 6
     - 7 4 6 0 2 5 3 1
     - 135, 151, 167
     - 186
   * - 8, 9, 10
     - 2 3 0 5 1 4
     - 98, 110, 122
     - 186
   * - 12, 13, 14
     - 3 1 2 0
     - 114, 122, 130
     - 186

Every code is within the budget of 186 cycles an iteration at every latency in
the table. Rate 2/3 has the most stalls because its weight-8 information column
is in every layer.

The hazard table is annealed instead to the most reads of a column whose last
pending write, at the cycle the read would otherwise issue, belongs to the layer
two before the reading layer (so the layer in between does not contain the
column). The script anneals twice, once from a random order and once from a
constructed one, in which each layer reads first the columns that the layer
before it lacks and writes last the columns that the next layer lacks and the
layer after that contains, and keeps the better result. At LAT 10 this gives 25,
9, 4 and 1 such reads an iteration for rates 1/2, 2/3, 3/4 and 5/6. Rate 5/6
has so few because every layer holds 21 or 22 of the 24 columns.

Sum-product decoder
-------------------

``dv/model/ldpcmodel/spa.py`` is the model's floating-point decoder.
``decode(code, llr, max_iterations=50)`` takes channel LLRs of shape (frames,
N), positive for bit 0, and returns the hard decisions, the iterations each
frame ran and a converged flag. The schedule is flooding. Check nodes use the
tanh rule in single precision, with the product of the other edges formed from
prefix and suffix products. Check messages are clipped to a magnitude of 15
because tanh(x / 2) rounds to 1 above about 17 in single precision. A frame
stops after the first iteration whose hard decisions satisfy every check, and
iteration 0 is the channel's own decision. Frames that stop leave the batch.

``dv/model/ldpcmodel/codes.py`` parses either table and gives each code's mb,
Z, N, K, edge list, base matrix (rows in layer order, -1 for an empty block),
sparse H (row l Z + i is check i of layer l) and the dual-diagonal row order,
with the code id helpers. A table line that it cannot place is an error.

Frame error rates
-----------------

Every code is simulated on BPSK over AWGN with the sum-product decoder at 50
iterations. The all-zero codeword is sent, which gives the same frame error rate
as random codewords because the code is linear, the channel is symmetric and
the decoder treats both signs alike. A frame error is any wrong bit, whether or
not the decoder converged.

The reference is the normal approximation for BPSK over AWGN,
K = N C - sqrt(N V) Q^-1(1e-3) + log2(N) / 2, with the capacity C and dispersion
V of the binary-input channel found by numerical integration over the LLR
density. The script searches in steps of 0.2 dB for the Eb/N0 where the frame
error rate crosses 1e-3, then runs points on both sides to at least 100 frame
errors each and interpolates the Eb/N0 at 1e-3 between the two points that
bracket it, with log FER linear in dB. A code passes if that Eb/N0 is within
1.2 dB of the normal approximation.

The table gives the figures of ``make ldpc-code-family`` (outside CI) at commit
``7052318``, whose code tables are the committed ones. The make target runs
``dv/model/ldpc_measure/code_family.py`` on two processes and writes the
results to ``build/ldpc/code_family.txt``. The run took 47 minutes. Every code
passes, the short codes with the least margin. Of the frame errors in the table,
at most 4 at any point were undetected (a wrong codeword that satisfies every
check), and most points had none.

.. list-table::
   :header-rows: 1

   * - code
     - N
     - K
     - normal approximation
     - points (Eb/N0, frame errors / frames)
     - Eb/N0 at FER 1e-3
     - gap
     - result
   * - 0
     - 576
     - 288
     - 1.40 dB
     - 2.41 dB, 101 / 76,384; 2.55 dB, 101 / 122,078
     - 2.49 dB
     - 1.09 dB
     - pass
   * - 1
     - 1,152
     - 576
     - 1.08 dB
     - 2.03 dB, 100 / 94,457; 2.13 dB, 100 / 248,589
     - 2.04 dB
     - 0.96 dB
     - pass
   * - 2
     - 2,304
     - 1,152
     - 0.83 dB
     - 1.63 dB, 100 / 45,050; 1.73 dB, 100 / 130,560
     - 1.70 dB
     - 0.87 dB
     - pass
   * - 4
     - 576
     - 384
     - 2.13 dB
     - 3.10 dB, 100 / 55,924; 3.34 dB, 100 / 183,458
     - 3.22 dB
     - 1.08 dB
     - pass
   * - 5
     - 1,152
     - 768
     - 1.85 dB
     - 2.65 dB, 100 / 48,422; 2.95 dB, 101 / 246,543
     - 2.78 dB
     - 0.93 dB
     - pass
   * - 6
     - 2,304
     - 1,536
     - 1.63 dB
     - 2.34 dB, 100 / 55,760; 2.46 dB, 100 / 224,230
     - 2.39 dB
     - 0.76 dB
     - pass
   * - 8
     - 576
     - 432
     - 2.66 dB
     - 3.62 dB, 100 / 68,882; 3.80 dB, 100 / 201,872
     - 3.68 dB
     - 1.02 dB
     - pass
   * - 9
     - 1,152
     - 864
     - 2.39 dB
     - 3.19 dB, 101 / 51,150; 3.29 dB, 100 / 112,530
     - 3.28 dB
     - 0.89 dB
     - pass
   * - 10
     - 2,304
     - 1,728
     - 2.18 dB
     - 2.91 dB, 100 / 53,550; 3.03 dB, 100 / 323,340
     - 2.95 dB
     - 0.77 dB
     - pass
   * - 12
     - 576
     - 480
     - 3.37 dB
     - 4.31 dB, 103 / 80,476; 4.45 dB, 100 / 213,466
     - 4.34 dB
     - 0.97 dB
     - pass
   * - 13
     - 1,152
     - 960
     - 3.12 dB
     - 3.89 dB, 100 / 58,652; 4.09 dB, 100 / 311,333
     - 3.95 dB
     - 0.84 dB
     - pass
   * - 14
     - 2,304
     - 1,920
     - 2.92 dB
     - 3.58 dB, 101 / 44,030; 3.66 dB, 100 / 115,260
     - 3.65 dB
     - 0.73 dB
     - pass

Checks
------

``make test-ldpc-codes`` runs in CI. It regenerates both tables in
``build/ldpc`` and fails if either differs from the committed one. From the
parsed tables, and without the script's own code, it then checks every code's
layer count, N and K, that every shift is below Z and every column below 24,
that no two checks share two bits (no 4-cycle), the dual-diagonal parity part,
that the parity part of H has full rank over GF(2), and that the hazard table
holds the same codes. A stall model of its own, written from the rules above,
must give every code at most 186 cycles an iteration at LAT 8, 10 and 12, and
every code of the hazard table at least one read of a column pending from two
layers before.
Last, 64 random codewords of each Z = 24 code, their parity
solved over GF(2), must satisfy H and come back from the sum-product decoder
about 3 dB above the code's FER 1e-3 point.
