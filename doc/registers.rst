The registers are reached through an AXI4-Lite slave with a 16-bit byte address and 32-bit data. Every
register is one aligned 32-bit word. Bits not listed read as zero and ignore writes. The C header
``sw/cnr_rx_regs.h`` gives every address and field below.

Bus behaviour
~~~~~~~~~~~~~

The write address and write data are taken together, in the first cycle in which both ``awvalid`` and
``wvalid`` are high and no write is in progress. The write takes effect in the following cycle (the apply
cycle), and its response is offered in the cycle after that. A new write is taken only after the response has
been accepted.

A read address is taken when no read is in progress. The register is sampled in the following cycle and the
response is offered in the cycle after that, held until ``rready``. Reads and writes are independent, so one
of each can be in progress at the same time.

A write gets SLVERR and has no effect when:

- its address is not in the map, or not word aligned,
- the register is RO (a write to an RC counter clears it with OKAY),
- ``wstrb`` is not ``4'hF`` (partial writes are refused everywhere),
- it writes CARRIER_CFG[c] or PREAMBLE[c][w] while carrier c has an unreported window,
- it writes CONTROL with flush set, flush all clear, and a flush carrier of NUM_CARRIERS or more.

A read of an address that is not in the map or not word aligned returns zero with SLVERR. Every other access
gets OKAY.

``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low while ``rst_n`` is low and in the
first cycle after it rises (see Reset). A transaction in progress when reset is asserted is dropped without a
response. From the second cycle after ``rst_n`` rises a write and a read can both be taken.

Register map
~~~~~~~~~~~~

Access types are RO (read only), RW, W1P (write one to pulse, reads as zero) and RC (read only, any write clears
it). K is the preamble length L / 8, c a carrier and w a preamble word.

=================== ==================== ====== ============ ==================================================
Address             Name                 Access Reset        Fields
=================== ==================== ====== ============ ==================================================
0x0000              ID                   RO     0x434E5231   identifier ("CNR1")
0x0004              PARAMS               RO     build        [7:0] NUM_CARRIERS, [17:8] MAX_PREAMBLE,
                                                             [23:18] QUEUE_DEPTH, [27:24] FF_TAPS
0x0008              STATUS               RO     0            [0] aligned, zero from a realignment's request
                                                             until the beat that it aligns to
0x000C              CONTROL              W1P    0            [0] realign, [1] flush, [2] flush all carriers,
                                                             [13:8] flush carrier
0x0010              COUNT_LO             RO     counter      sample counter [31:0]
0x0014              COUNT_HI             RO     0            [15:0] sample counter [47:32] latched by the
                                                             last COUNT_LO read
0x0018              LOAD_LO              RW     0            load value [31:0], a write commits the load
0x001C              LOAD_HI              RW     0            [15:0] load value [47:32]
0x0020              SHIFTS               RW     0x0000050C   [3:0] DC blocker shift, [11:8] acquisition
                                                             history shift
0x0024              MIN_LEAD             RW     16           [15:0] minimum command lead in frames
0x0028              CAPTURE              RW     737          [15:0] capture limit, cycles per sample x 2^16
                                                             (less the guard G of doc/interface.rst)
0x0030              TM_KP_ACQ            RW     1311         [15:0] proportional gain per interpolant x 2^16
0x0034              TM_KI_ACQ            RW     1594         [15:0] integral gain per interpolant x 2^24
0x0038              TM_KP_TRK            RW     328          as TM_KP_ACQ, after timing lock
0x003C              TM_KI_TRK            RW     210          as TM_KI_ACQ, after timing lock
0x0040              TM_LOCK              RW     32768        [15:0] timing lock threshold x 2^16
0x0044              TM_TIMEOUT           RW     48           [11:0] timing lock timeout in symbols
0x0048              LMS_MU               RW     0x00000907   [3:0] training step, [11:8] decision-directed
                                                             step, each as the shift n of a step 2^-n
0x004C              TRAIN_THR            RW     16384        [15:0] error power, unit radius squared x 2^14
0x0050              FREEZE_HI            RW     19661
0x0054              FREEZE_LO            RW     16384
0x0058              TRAIN_TIMEOUT        RW     128          [11:0] training timeout in preamble symbols
0x0060              CR_KP_ACQ            RW     417          [15:0] proportional gain, cycles per radian x 2^16
0x0064              CR_KI_ACQ            RW     1335         [15:0] integral gain, cycles per radian x 2^24
0x0068              CR_KP_TRK            RW     313          as CR_KP_ACQ, after carrier lock
0x006C              CR_KI_TRK            RW     801          as CR_KI_ACQ, after carrier lock
0x0070              CR_LOCK              RW     26214        [15:0] smoothed squared phase error, rad^2 x 2^16
0x0080              STAT_DROPS           RC     0            beats dropped for a wrong slot index
0x0084              STAT_COMMANDS        RC     0            commands accepted
0x0088              STAT_FOUND           RC     0            found descriptors sent
0x008C              STAT_MISSED          RC     0            missed descriptors sent
0x0090              STAT_ABORTED         RC     0            aborted descriptors sent
0x0094              STAT_OVERFLOWS       RC     0            descriptors sent with the overflow bit
0x0100 + 4K         ETA[K]               RW     table        [15:0] eta_K, unsigned Q0.16, K = 0 to
                                                             MAX_PREAMBLE / 8
0x1000 + 16c        CARRIER_CFG[c]       RW     0x00000005   [0] enable, [2:1] roll-off, [7:4] pilot pattern
0x2000 + 32c + 4w   PREAMBLE[c][w]       RW     0            preamble symbols 32w to 32w + 31, bit i set
                                                             means symbol 32w + i is -1, w < MAX_PREAMBLE / 32
=================== ==================== ====== ============ ==================================================

The statistics counters are 32 bits wide and stop at 0xFFFFFFFF.

Reset values
~~~~~~~~~~~~

The loop settings reset to the reference model's defaults in the encodings of the map. A gain g resets to
round(g x 2^16), a step mu to the shift round(-log2 mu), and an error power p to round(p x 2^14). The capture
limit of 2.25 % of the symbol rate is 0.01125 cycles per sample, which is 737. The DC blocker shift resets to
12 and the history shift to 5.

ETA[K] resets to the threshold for a per-position false-alarm probability of 3e-7. Under noise alone the
normalized correlation S / (8E) of a preamble of K segments follows a Beta(K, 7K) law, and eta_K is the upper
3e-7 point of that law, rounded up to Q0.16. Entries for K below 4 reset to 0xFFFF and are not used.

CARRIER_CFG[c] resets to enabled with roll-off code 2. The roll-off codes are 0 for 0.20, 1 for 0.25 and 2 for
0.35. Code 3 must not be used.

Side effects
~~~~~~~~~~~~

A read of COUNT_LO returns the low word of the sample counter and copies its high word, from the same cycle,
into COUNT_HI. The value is the counter of the frame that was at the sample port five cycles before the
sampling cycle. A 48-bit counter value is therefore read as COUNT_LO followed by COUNT_HI, and COUNT_HI keeps
its value until the next COUNT_LO read.

A write of LOAD_LO commits a counter load with LOAD_HI as the upper 16 bits. Writing LOAD_HI alone loads
nothing. The time base applies a committed load at the next frame boundary, so the counter reads the loaded
value from that frame on.

A CONTROL write with bit 0 set requests a realignment. Bit 1 flushes the carrier in [13:8], and bit 2 flushes
every carrier (the carrier field is then ignored). Each request is a single pulse, issued in the apply cycle.

A write to a PREAMBLE word is forwarded to the acquisition and timing units in the cycle after the apply cycle.
A CARRIER_CFG write reaches the enable, roll-off and pilot pattern outputs at the same time. Global settings
reach their units in the cycle after the apply cycle. The units take them at their next symbol.

Meeting requests
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - a read and a write of one register taken in the same cycle
     - the read returns the value before the write
   * - two writes to one register
     - applied in bus order, the later value stays
   * - a table write and its carrier turning busy
     - the carrier's busy state in the apply cycle decides. Busy in that cycle gives SLVERR and no effect
   * - a statistics clear and an event of that counter
     - a counter takes a command or a descriptor in the cycle after its transfer, and a dropped beat two
       cycles after it was at the sample port. An event that reaches the counter in the apply cycle or
       later is counted after the clear, so a command transferred in the cycle before the apply cycle is
       counted after it and the counter reads at least 1
   * - two counter loads before one frame boundary
     - the later value is the one loaded
   * - a COUNT_LO read and a counter load
     - the read returns the counter of the frame five cycles before its sampling cycle (see Side effects).
       The load changes it from the next frame boundary
   * - a COUNT_HI read without a COUNT_LO read
     - returns the high word latched by the last COUNT_LO read
