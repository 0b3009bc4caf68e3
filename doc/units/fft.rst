Transform and CP window
=======================

The CP window sums the kept samples of an occasion into the input ring and
feeds one job per stream to the forward transform. The transform core
(``ipr_fft_core``) is a four-lane pipeline that takes four points a clock in
natural order and emits four bins a clock, one from each quarter of the
spectrum. The forward instance (``ipr_fft``) sizes it for 2048 to 8192
points and carries the tag and stream as job metadata. The arithmetic of
both units is fixed in the arithmetic chapter.

Transform core
--------------

Lane j of the input takes the points x[4m + j]. Each lane runs through a
chain of radix-2 single-path delay-feedback stages, one per half span from
1024 down to 1, followed by one radix-4 step across the four lanes. A job of
N points uses the last log2(N) - 2 stages. The earlier stages pass the data
through their pipeline registers without their delay line, which keeps the
stage counters aligned because a skipped delay is a multiple of the job
length.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ipr_fft_core``
     - Input register, stage chain, job queue, output timing and bins.
   * - ``ipr_fft_sdf_stage``
     - Delay line, butterfly with halving, twiddle lookup, four complex
       multipliers.
   * - ``ipr_fft_radix4``
     - Lane twiddles W_N^(jk'), two layers of halving butterflies.
   * - ``ipr_fft_cmul``
     - Complex multiply, four pipeline stages.
   * - ``ipr_fft_twiddle``
     - Octant symmetry around the generated table
       ``ipr_fft_twiddle_octant`` (``scripts/gen_fft_twiddles.py``).
   * - ``ipr_fft_half_add``
     - Rounded half sum or difference, optionally of -j times the second
       operand.

Pipeline
~~~~~~~~

Every stage has a butterfly register and the four multiplier stages. The
multiplier splits the 19-bit data word into a signed 11-bit high part and an
unsigned low byte, so the first stage holds products no wider than 11 by 17
bits. The second stage adds the two partial products, the third forms the
complex sums and the fourth adds the rounding carry. The radix-4 step takes
eight cycles (twiddle index, table, multiplier, two butterfly layers) and the
output register adds one.

Each beat carries a position tag through the pipeline. A stage takes the
group half and the twiddle index from the tag of its input, so the lanes need
no stage counters. The position restarts at zero when a job enters an empty
core. A following job of the same size must start at a multiple of its beat
count, which is always the case for jobs back to back. A job of another size
waits until every earlier job has left the core.

The whole pipeline stops when a job is open and ``in_valid`` is low. Between
jobs it keeps moving so that the last job drains. The output timing comes
from the job queue, which holds the start time, size, direction, metadata and
output exponent of up to four jobs. A job's first bin leaves exactly the
pipeline latency after its first beat entered, counted in cycles in which the
pipeline moved.

Latency
~~~~~~~

With an uninterrupted input, the first output beat follows the cycle that
accepted the first input beat by

    L = 5·(LOG2N_MAX - 2) + 9 + N/4

cycles, and the last output beat follows the last input beat by the same L.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Instance
     - LOG2N_MAX
     - N
     - L (cycles)
   * - Forward
     - 13
     - 2048, 4096, 8192
     - 576, 1088, 2112
   * - Inverse (correlator)
     - 11
     - 256, 1024, 2048
     - 118, 310, 566

Memories
~~~~~~~~

A delay line of H words holds all four lanes, 8 x 19 = 152 bits a word. Lines
of 32 words and more are ``ipr_ram_line`` arrays of H/2 rows of two words on
one-port ``fakeram_256x128`` macros (:doc:`../memory`). An advance at an even
position fetches the row two positions ahead, and an advance at an odd
position writes the row of its own word and the word before, so the port
sees one access a clock. The output keeps its one-clock latency. The core's
reset clears the line's fetch flag, and nothing else in the stage is reset.
Shorter lines are shift registers.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Half span H
     - Storage
     - Bits per stage
   * - 1024, 512, 256, 128, 64, 32
     - ``ipr_ram_line``, H/2 x 304
     - 155,648 to 4,864
   * - 16, 8, 4, 2, 1
     - registers
     - 2,432 to 152

CP window
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ipr_cp_window``
     - Context lookup, lane decoding, occasion end, job queue, reader,
       normalisation, output queue.
   * - ``ipr_cpw_stream``
     - One stream: word gathering, read-add-write, peak, three banks.

The samples are registered together with the context header, which the
context table returns one cycle after ``ctx_rd_tag`` = ``bx_tag``. Each lane
is routed to its stream slice. A slice gathers three samples and issues a
word operation with the fourth. Repetition 0 writes the word. A later
repetition reads it in the next cycle, adds the new word two cycles after
the read and writes the sum in the cycle after the addition. The slice keeps
the OR of the one's complement magnitudes of the final sums and signals the
last word of its block.

Every bank has registers for its address and enable, and the banks of a
slice share one write data register. The slice registers the word read for
an addition and the word read for a job in separate registers, so no path
runs from logic through a bank and on to logic in one clock. The banks are
spread over the whole layout of the unit, and these registers let each
crossing take a clock of its own.

The occasion ends with the last word of the highest stream in the mask. One
cycle later its tag, size, mask, first third and the bit count of every
stream's peak enter a two-entry job queue, and the first third of the next
occasion advances. The reader walks the streams of the head occasion in
increasing order and reads one word a clock while the eight-entry output
queue has room. A credit counter counts the entries that are neither full
nor claimed by a read in flight. A read registers its request in the slice,
reaches the bank a clock later and the slice's read register a clock after
that. The word of the slice is selected into a ring register, normalised in
the next cycle and enters the queue in the cycle after. The queue keeps its
head in its first entry, so every ``fin_*`` port is driven by a register.

The ring is 8 streams x 3 banks of 1,024 x 160-bit one-port RAMs
(``ipr_ram_sp``), each on five ``fakeram7_2048x39`` (:doc:`../memory`). The
bank map and the argument that reads and word operations do not clash are
part of the CP window arithmetic. From the write of an occasion's last word
to its first ``fin_valid`` there are eleven cycles.
