Memory organization
===================

The block holds about 7.8 Mbit in RAM arrays. Two stores carry most of it,
the input ring of the CP window (3.9 Mbit) and the spectrum store (1.9 Mbit).
The profile buffer, the transform delay lines, the detector and the
canceller hold most of the rest. Every RAM array is held in one of four
wrappers (`Wrappers`_), and with ``IPR_MACROS`` defined the wrappers place
the arrays on macros of the ASAP7 platform. Most arrays are on one-port
macros whose pins are 0.288 um apart or more. The top places 303 macros, and the count
of every unit is given in :doc:`units/synth`, section Results.

Macros
------

The platform's macros have all their signal pins on one long edge. The
router faults of the units with ``fakeregfile`` macros sit in front of pins
that are 0.144 um apart (:doc:`units/pnr`). The table gives the closest pin
spacing of every shape, measured between pin centres on the LEF views, and
the outline area. Shapes with pins 0.288 um apart or more are used, except
for the register files of the detector's end maps, the canceller's buffers
and the descriptor buffer.

.. list-table::
   :header-rows: 1
   :widths: 26 18 14 14 28

   * - Macro
     - Outline (um)
     - Area (um2)
     - Pin spacing (um)
     - Use
   * - ``fakeram7_2048x39``
     - 20.33 x 166.60
     - 3,387
     - 1.776
     - Input ring, spectrum store, detector back maps
   * - ``fakeram_256x128``
     - 16.72 x 84.00
     - 1,404
     - 0.288
     - Profile buffer, delay lines, preamble table, report buffer, detector
   * - ``fakeram_256x64``
     - 16.72 x 42.00
     - 702
     - 0.288
     - Not used
   * - ``fakeram7_256x32``
     - 8.36 x 42.00
     - 351
     - 0.528
     - Root table
   * - ``fakeram7_256x34``
     - 8.93 x 42.00
     - 375
     - 0.528
     - Not used
   * - ``fakeram_512x8``
     - 4.18 x 42.00
     - 176
     - 1.488
     - Detector owner maps
   * - ``fakeram7_256x256``
     - 33.25 x 84.00
     - 2,793
     - 0.144
     - Avoided
   * - ``fakeram7_64x256``
     - 33.25 x 46.80
     - 1,556
     - 0.048
     - Avoided
   * - ``fakeram7_128x64``
     - 16.72 x 21.60
     - 361
     - 0.144
     - Avoided
   * - ``fakeram7_64x21``, ``fakeram_64x20``, ``fakeram_64x22``
     - about 5.5 x 11.2
     - 60 to 66
     - 0.192
     - Not used
   * - ``fakeram7_64x25``, ``fakeram7_64x28``, ``fakeram_32x46``
     - 6.08 x 11.20 to 14.63 x 6.00
     - 68 to 88
     - 0.048 to 0.096
     - Avoided
   * - ``fakeregfile_128x64``
     - 8.36 x 33.60
     - 281
     - 0.144
     - Descriptor buffer, canceller, detector end maps
   * - ``fakeregfile_64x64``, ``fakeregfile_32x46``
     - 8.36 x 28.00, 6.08 x 16.80
     - 234, 102
     - 0.096
     - Not used

Every one-port macro has ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``
and ``rd_out`` and no write mask. Only the ``fakeregfile`` macros have a
separate read port and a bit write mask (``wmask_in``). The clock to output
delay of the macros is 218 ps in their Liberty views, so every array has a
registered read of one clock at the macro. The simulation models of the
shapes that the wrappers place are in ``syn/pnr/macro_models.v``.

Wrappers
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Function
   * - ``ipr_ram_sp``
     - One port. ``SHAPE`` names the macro (``2048x39``, ``256x128``,
       ``256x32`` or ``512x8``) and places it at any size, even for 4,096
       bits or less. With the default ``AUTO``, an array of 4,096 bits or
       less is held in registers, an array of up to 1,024 words is tiled
       with ``fakeram7_256x32`` and a deeper one with ``fakeram7_2048x39``.
   * - ``ipr_ram_dp``
     - One read and one write port. An array of 4,096 bits or less is held
       in registers, an array of up to 64 words is tiled with
       ``fakeregfile_64x64`` and a deeper one with ``fakeregfile_128x64``.
       With ``BYTES`` set, ``wr_en`` has one enable a byte (WIDTH/8 bits),
       mapped onto ``wmask_in``, and a write takes place when any enable is
       asserted. A read of the address written in the same clock returns the
       old word.
   * - ``ipr_ram_pair``
     - The ports of ``ipr_ram_dp`` on a one-port ``ipr_ram_sp`` of DEPTH/2
       rows of 2·WIDTH bits (`Two-word wrapper`_). ``SHAPE`` is passed to
       the row array.
   * - ``ipr_ram_line``
     - A delay-feedback line of 2^LOG2H words on a one-port ``ipr_ram_sp``
       of H/2 rows of two words (`Delay-line wrapper`_). ``SHAPE`` is
       ``256x128`` by default.

A wrapper on macros places ceil(DEPTH / macro depth) x ceil(WIDTH / macro
width) macros. With macros the read data of ``ipr_ram_sp`` is valid in the
clock after the read only, because a macro write also changes its output.
The register model holds it, and users must not rely on the hold. Without
``IPR_MACROS`` the wrappers keep the rows, phase, write buffer and latency of
the macro build, so that simulation of the RTL sees the timing of the
macros.

Every access that a wrapper is given must have an address below its
``DEPTH``. The arrays of ``DEPTH`` words that are not a power of two (the
spectrum store's 844) would otherwise alias into another tile of the macro
build or return unknown data. The bound checker of every wrapper asserts the
rule on every enabled read and write (``ipr_ram_sp_chk``, ``ipr_ram_dp_chk``,
and ``ipr_ram_pair_chk`` on both ports). ``ipr_ram_sp`` and ``ipr_ram_dp``
have no reset, so their checkers apply the rule from the second clock edge
on, once the reset registers of the unit that drives them have left their
power-up state. The address of ``ipr_ram_line`` is its position, whose
``LOG2H`` bits name exactly its ``2^LOG2H`` words, and its array is an
``ipr_ram_sp`` with the checker above. The register model of ``ipr_ram_sp``
and ``ipr_ram_dp`` that simulation and the elaboration check read holds
``2^AW`` words, so that no read of it passes the end of the array.

The wrappers are tested by the unit tests of ``dv/lists/ram.list`` with
directed and random traffic against array models, with and without the
macro models.

Two-word wrapper
~~~~~~~~~~~~~~~~

``ipr_ram_pair`` gives a one-read-one-write interface on a one-port array. A
clock phase, reset to 0 and toggled every clock, gives the array to reads on
the even clocks and to writes on the odd clocks. A read fetches the row of
its word into a row register on the first even clock at or after the
request, and a read whose row is already held is served from the register.
A write of an even address waits in a one-row write buffer for its odd
partner, and the full row is written on the next odd clock. Reads of a word
held in the write buffer are forwarded from it, and a write into the held
row, in the buffer or to the array, updates the row register, so a read
never returns a word that a later write has replaced.

It has the ports of ``ipr_ram_dp`` (with one write enable) and these.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Port
     - Width
     - Function
   * - ``rst_n``
     - 1
     - Synchronous reset of the phase, the write buffer, the row register
       and the reads in flight.
   * - ``wr_flush``
     - 1
     - Closes a half row. Asserted alone, in a clock without ``wr_en``, after
       the last even write of a run, it writes that word with a zero odd
       half. Without a half row open it has no effect.
   * - ``rd_data``
     - WIDTH
     - Word of the read issued ``READ_LAT`` clocks before, held until the
       next read returns.

``READ_LAT`` is 2 when read runs start at even addresses and 3 for runs that
start anywhere. A completed row waits in the buffer and is written on the
first odd clock after the clock it completes in. Fetches are queued (two
entries) and issued on even clocks. A read takes its word from the row
register in its request clock when its row is held, and otherwise in the
clock after its fetch. When a row is fetched, the halves that wait in the
write buffer or are written in the fetch clock are taken from the buffer,
and only the others from the array output.

A run of reads at one a clock needs one row every second clock, and a run of
writes at one a clock fills one row every second clock, so the port never
sees two accesses in one clock. A write row that completes on an even clock
waits one clock in the buffer. A second row can complete no earlier than two
clocks later, so one waiting row and one filling row are enough. A reset
clears the phase, the row register and the write buffer. A half-written row
and a row completed in the two clocks before the reset are dropped, which
loses only data that the reset abandons with its occasion or descriptor.

The access rules, which the bound checker (``ipr_ram_pair_chk``) asserts:

* At most one read and one write are requested a clock, and ``wr_flush`` is
  never asserted with ``wr_en``.
* Writes come in runs of consecutive addresses that start at an even
  address, with gaps allowed. An even write finds no half row open, so a
  run of odd length ends with ``wr_flush``.
* A read changes row when its row differs from that of the read before it.
  With ``READ_LAT`` 2, reads that change row are never in consecutive
  clocks. Runs of ascending addresses from even addresses at one a clock,
  with gaps, meet this rule, as do runs of even length with no gap between
  them and single reads at most one every second clock.
* With ``READ_LAT`` 3, two reads in consecutive clocks may both change row
  only if a pause of three clocks or more between row changes has come
  since the last such pair. A run from any address at one a clock meets
  this rule when the last row change before it is three clocks or more
  back.
* A word is neither written nor zeroed by a flush from its read request
  until its data returns.

The inverse transform stalls in mid-job and record generation stalls on
write back-pressure, so both users issue runs with gaps. A reader that
counts room for its read data (the record FIFO of the report writer) counts
``READ_LAT`` reads in flight. The checker also asserts that no completed row
waits while the next row completes, that the fetch queue never overflows,
that every read finds its row by its data clock, and that every read returns
the last value written to its address or the zero half of a flush.

Delay-line wrapper
~~~~~~~~~~~~~~~~~~

``ipr_ram_line`` holds a delay line of H = 2^LOG2H words on H/2 rows of two
words. The stage writes position a and reads position a + 1 at every
advance. An advance at an even position fetches the row two positions
ahead, and an advance at an odd position writes the row of its own word and
the word of the previous advance, so the port sees at most one access a
clock whatever the pattern of advances. The row fetched at position e holds
the words e + 2 and e + 3, which are needed at the advances e + 1 and e + 2.
Word e + 3 was last written at position e + 3 of the previous lap, H - 3
advances before the fetch, and this lap writes that row only at position
e + 3, after both uses. The output register is loaded at each advance from
the macro output in the clock after a fetch and from the row register
otherwise, so the line has a latency of one clock.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Port
     - Width
     - Function
   * - ``rst_n``
     - 1
     - Synchronous reset of the fetch flag (``fetched_reg``), which selects
       the array output over the row register in the clock after a fetch.
   * - ``advance``
     - 1
     - Moves the line by one word. An even position fetches and an odd
       position writes.
   * - ``position``
     - LOG2H
     - Position of the written word in the lap of H words.
   * - ``wr_data``
     - WIDTH
     - Word of the advance.
   * - ``rd_data``
     - WIDTH
     - After the advance of position a, word a + 1 as written H advances
       before.

The transform core restarts the position at 0 only with an empty pipeline,
which is also when a job of another size enters and after a reset, so a row
pairs the words of one lap. The rows, the row register and the output
register are not reset. The core advances its stages while it is in reset,
so an advance during a reset still reaches the array, but the line returns
none of its words.

The bound checker (``ipr_ram_line_chk``) asserts that the position steps by
one or restarts at 0 and that ``fetched_reg`` is low in the clock after a
reset. It compares every word written since the last restart or reset with a
shadow array. The position pipeline of the transform stage is not reset, so
the step check starts after four steps in a row. A jump of the position,
which only the unreset pipeline produces, can leave the word below an odd
target position wrong for one lap. Every ``ipr_ram_line`` test starts from a
random register state with the line advancing in reset. ``ram_line_reset``
also resets the line in mid-traffic, about once in 500 advances, with an
advance in the first clock after each reset.

Arrays
------

The table lists every array that is placed on macros. Area is the sum of the
LEF outlines of its macros.

.. list-table::
   :header-rows: 1
   :widths: 24 24 14 18 10 10

   * - Array (instance)
     - Banks x depth x width
     - Wrapper
     - Macro
     - Macros
     - Area (um2)
   * - Input ring (``ipr_cpw_stream``, ``u_bank``)
     - 24 x 1,024 x 160
     - ``ipr_ram_sp``
     - ``fakeram7_2048x39``
     - 120
     - 406,437
   * - Spectrum store (``ipr_spec_store``, ``u_ram``)
     - 64 x 844 x 36
     - ``ipr_ram_sp``
     - ``fakeram7_2048x39``
     - 64
     - 216,767
   * - Running sums (``ipr_prof_buf``, ``u_acc``)
     - 2,048 x 128
     - ``ipr_ram_pair``
     - ``fakeram_256x128``
     - 8
     - 11,236
   * - Final profiles (``ipr_prof_buf``, ``u_final``)
     - 4 x 512 x 128
     - ``ipr_ram_sp``
     - ``fakeram_256x128``
     - 8
     - 11,236
   * - Forward delay lines (``ipr_fft``, ``u_line``)
     - H x 152, H = 1,024 to 32
     - ``ipr_ram_line``
     - ``fakeram_256x128``
     - 21
     - 29,494
   * - Inverse delay lines (``ipr_correlator``, ``u_line``)
     - H x 152, H = 256 to 32
     - ``ipr_ram_line``
     - ``fakeram_256x128``
     - 12
     - 16,854
   * - Root table (``ipr_ctx_table``, ``u_root``)
     - 1,024 x 16
     - ``ipr_ram_pair``
     - ``fakeram7_256x32``
     - 2
     - 702
   * - Preamble table (``ipr_ctx_table``, ``u_pre``)
     - 1,024 x 64
     - ``ipr_ram_pair``
     - ``fakeram_256x128``
     - 2
     - 2,809
   * - Report buffer (``ipr_rw_store``, ``u_buf``)
     - 512 x 128
     - ``ipr_ram_pair``
     - ``fakeram_256x128``
     - 2
     - 2,809
   * - Descriptor buffer (``ipr_desc_fetch``, ``u_ram``)
     - 128 x 128
     - ``ipr_ram_dp``
     - ``fakeregfile_128x64``
     - 2
     - 562
   * - Detector stores (`Detector`_)
     - 658,688 bits
     - ``ipr_ram_sp``, ``ipr_ram_dp``
     - four shapes
     - 35
     - 33,616
   * - Canceller buffers (`Canceller`_)
     - 159,528 bits
     - ``ipr_ram_dp``
     - ``fakeregfile_128x64``
     - 27
     - 7,584
   * - Total
     - 7,762,472 bits
     -
     -
     - 303
     - 740,105

The arrays of the wrappers that are held in registers are the buffers of
stream ingest (8 x 32 x 32) and, in the detector, the best peaks, the peak
places, the result store and its selection fields (:doc:`units/det`, section
Storage). The context headers are a register array with one read port per
reader (:doc:`units/ctrl`). The partial sums of band extraction are
registers as well, because every row is read, shifted and written back in
every clock (:doc:`units/synth`).

Input ring
----------

The ring keeps 8 streams of 3 thirds of 1,024 words of 160 bits, one
``ipr_ram_sp`` bank a stream and third in ``ipr_cpw_stream``
(:doc:`units/fft`, section CP window). Every bank has ``SHAPE`` 2048x39,
five ``fakeram7_2048x39`` wide at half their depth. A bank sees one access
a clock, from the word operations of its stream (read, add, write three
clocks later, one word per four samples) or from the transform reads at one
word a clock.

A word operation uses its bank in the clock after the word's last sample and
two clocks later. The input rule of the CP window lets the kept streams of a
mask arrive two a clock, which can put the operations of streams s and s + 2
in the same clock or two clocks apart, so every stream keeps its own banks.

Spectrum store
--------------

The store has 64 banks of 844 x 36 bits, and its bank map is given in
:doc:`units/corr`, section Spectrum store. Every bank is one
``fakeram7_2048x39`` through ``SHAPE``. The banks cannot share macros. The
correlator reads a stream of one half while extraction writes another stream
of the same half or any stream of the other half, so every pair of banks
with the same sub-bank can be accessed in one clock. The depth of 844 words
is set by L = 839 with four frequency occasions (211 words each), so the
macros are 41% full.

Profile buffer
--------------

The inverse transform gives the combiner the M/4 quarter columns of a job in
bit-reversed order, one a clock, and every pass of a profile uses the same
order. The detector reads a final profile in natural order. The arrays and
their users are described in :doc:`units/corr`, section Profile buffer.

* Running sums. The array is an ``ipr_ram_pair`` with DEPTH 2,048, WIDTH 128
  and ``READ_LAT`` 2, that is 1,024 rows of 256 bits on eight
  ``fakeram_256x128`` (four deep, two wide). The combiner stores the sum of
  a column at its beat number within the job, so every pass reads and
  writes the slot in an ascending run of M/4 words from a base that is a
  multiple of 64. A word is read again on the next stream's pass, M/4
  clocks or more after its read, and its update is written six clocks after
  its read. The combiner gives the address from its ``c0`` stage, two
  clocks ahead of its use.
* Final profiles. Four one-port banks of 512 x 128 bits, each on two
  ``fakeram_256x128``, with a write buffer of one word (`Final profiles`_).

Final profiles
~~~~~~~~~~~~~~

A profile of M points fills 2^l words, with l = log2(M/4), from a base that
is a multiple of 2^l. Word A of the array (A = base + a, where a is the word
within the profile) is placed in bank {A[l - 1], A[0]} at row
{A[10:l], A[l - 2:1]}. Each bank is an ``ipr_ram_sp`` of 512 words with
``SHAPE`` 256x128. Row bit 8 is A[10] at every size and selects the macro
within the bank.

.. list-table::
   :header-rows: 1
   :widths: 12 10 12 12 18 20 16

   * - M
     - ``log2n``
     - Size code
     - Words
     - Bank
     - Row
     - Blocks of 64 words
   * - 256
     - 8
     - 0
     - 64
     - {A[5], A[0]}
     - {A[10:6], A[4:1]}
     - 1
   * - 1,024
     - 10
     - 1
     - 256
     - {A[7], A[0]}
     - {A[10:8], A[6:1]}
     - 4
   * - 2,048
     - 11
     - 2
     - 512
     - {A[8], A[0]}
     - {A[10:9], A[7:1]}
     - 8

The combiner writes word a = br_l(t) at beat t of a job, so bit l - 1 of a is
bit 0 of t and changes at every beat. The detector reads word a in clock a
of its pass, so bit 0 changes at every read. Final writes in consecutive
clocks therefore never go to the same bank, and neither do reads in
consecutive clocks. This also holds from one profile to the next and at a
change of size, because a job starts at beat 0 (bank 0) after a last beat in
bank 3, and a pass starts at word 0 after word 2^l - 1. No single bank bit
can change at every step of both orders, which is why four banks are used
and not two.

Port rules
^^^^^^^^^^

The bank argument holds only while both sides keep to their order, so the
port carries these rules, which the bound checker asserts:

* Reads in consecutive clocks go to the next word of the same profile or,
  after the last word of a profile, to word 0 of a new profile. Gaps
  between reads are allowed, and a read after a gap may go to any word of an
  announced profile. A read is never repeated. A reader that stalls by
  repeating its address reads one bank in two consecutive clocks, and a word
  held for that bank could not be written.
* Final writes come at most one a clock, in transform order, and may pause.
* ``pb_rd_addr`` is 12 bits wide, of which the unit uses the lower 11. Every
  read stays below word 2,048.
* ``pb_rd_data`` is valid in exactly one clock, two clocks after the request.
  With macros the output changes when the bank is next read or written, so
  a reader must take the word in that clock. The register model keeps it
  longer, and no reader may rely on that.

The detector (``ipr_det_scan``) reads a pass at one word a clock without a
pause and takes the data in its ``r2`` stage, two clocks after the request.
The reader stubs of the ``combiner`` and ``corr_path_*`` benches step to the
next word at every read and leave random gaps. The
``correlator_slow_detector`` bench has no profile buffer and issues no reads.

Write buffer
^^^^^^^^^^^^

The read always takes its bank. The read request is registered with its bank
as a one-hot select (``read_sel_reg``) and its row, and issued to the macros
in the next clock. A final write is compared with ``read_sel_reg``, the bank
of the read being issued in the clock of the write, not with the bank of
``pb_rd_addr`` in that clock. A write to any other bank is made in its own
clock. A write to the bank being read is kept with its row and data in a
register of one word (``hold_sel_reg``, one bit a bank, ``hold_row_reg`` and
``hold_data_reg``) and written in the next clock. One select bit a bank
drives each bank's port directly, so no single hold flag fans out to all
four banks. A bank port takes the read first, then the held word, then the
new write.

In the clock after a word is held, the reader is idle or on another bank,
and the next final write, if there is one, goes to a bank other than the
held word's. The register is therefore free again by the end of the clock,
and no write meets a full register. Every word reaches its bank in the clock
of its ``fin_wr_en`` or the next, and no bank sees two accesses in one clock.
A held word is written in the next clock whether or not another write
follows, so the end of a job or an occasion needs no flush.

``python3 scripts/prof_bank_check.py`` works this through and ends with the
number of failed checks, which is 0 for the map above. It checks the bank
order of both sides for every pair of sizes in sequence, searches every
sequence of reads and writes in which neither side repeats a bank, and
simulates the real orders, back to back and with random gaps, for the nine
pairs of writer and reader sizes. The last column gives the largest number
of words that waited one clock in a run of four jobs against four passes.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Case
     - Words held at most
     - Longest wait (clocks)
     - Words held over four jobs
   * - Any sequences without a repeated bank (25 states)
     - 1
     - 1
     -
   * - Writer of 64 words, reader of 64, 256, 512
     - 1
     - 1
     - 116, 64, 64 of 256
   * - Writer of 256 words, reader of 64, 256, 512
     - 1
     - 1
     - 67, 500, 256 of 1,024
   * - Writer of 512 words, reader of 64, 256, 512
     - 1
     - 1
     - 80, 258, 1,012 of 2,048

When the two sides run in step, every second word waits one clock. The same
search with writes that may repeat a bank reaches five held words, where it
stops, so the bound rests on the write order.

``python3 scripts/prof_hold_model.py`` models the unit clock by clock with
claims, resets, announcement delay and a data shadow, for one size, changing
sizes, a slow reader and resets in traffic. It injects a reader that repeats
addresses and a dropped held word, and fails unless both are detected. It
exits 0 when every check passes.

Size table
^^^^^^^^^^

The size of a write comes with it on the input ``fin_wr_log2n``, the job's
``log2n``, which the combiner registers from its ``c5`` stage together with
``fin_wr_addr``. The write's bank and row are computed from it. The read
side keeps the size code of every 64-word block in a table of 32 entries of
two bits (``block_size_reg``), which every final write sets for its own
block. The detector reads only the blocks of announced profiles, and every
word of such a profile has been written with its size, so the table gives
each read the size of its profile. The table is read with ``pb_rd_addr`` in
the clock of the request.

A word never has to be read from the hold register. The detector reads a
profile only after its announcement, which leaves the combiner five clocks
after the last final write of the profile at the earliest (``c6`` to the
output of the announcement queue), so every word is in its bank before the
first read of its profile. While a word is held, the detector can only be
reading another profile, in other claimed blocks. No forwarding path is
built.

Profiles of different sizes can be live together, for example the last
profile of an occasion that the detector still reads and the first profile
of the next occasion that the combiner writes. Their words never share a
location. For the larger size l2, the top 11 - l2 bits of the row are
A[10:l2] for both profiles, and the smaller profile lies outside the aligned
range that the larger one fills. The script checks every pair of live slots.
A size change can put the last beat of one job and the first beat of the
next in consecutive clocks, and the bank order holds across it.

A reset clears the hold register, the registered read and the size table,
and writes are ignored while ``rst_n`` is low. A word held in the clock of
the reset belongs to a profile that the reset abandons, because the
correlator, the combiner and the detector share the reset and the claims are
cleared with it. The first profile after the reset is written from its
first beat, and its writes set the table for its blocks before it is
announced.

Latency and ports
^^^^^^^^^^^^^^^^^

The read latency is two clocks: the request clock, in which the bank and
row are registered, the macro read, and the bank select on the output in
the data clock. No read waits for a write. ``ipr_prof_buf`` takes the size
of every final word from ``ipr_combiner``, connected in ``ipr_corr_path``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 20 50

   * - Port
     - Width
     - Driven by
     - Function
   * - ``fin_wr_log2n``
     - 4
     - ``ipr_combiner``
     - log2 of the transform size of the job whose word is on
       ``fin_wr_data``, valid with ``fin_wr_en``. Only 8, 10 and 11 occur.

Bound checker
^^^^^^^^^^^^^

The bound checker of the profile buffer (``ipr_corr_profile_chk``) computes
the bank and row of every request itself, from ``fin_wr_addr`` and
``fin_wr_log2n`` for a write and from a size kept for every written word
for a read. It asserts:

* The port rules above, including ``fin_wr_log2n`` of 8, 10 or 11 with
  every ``fin_wr_en``, reads below word 2,048 and reads of written words
  only.
* Final writes in consecutive clocks go to different banks.
* The macro write of each final word, at its computed bank, row and data,
  happens in the clock of its ``fin_wr_en`` or the next. Every macro write
  is such a write, and every read is issued to its computed bank and row in
  the clock after its request.
* No bank sees more than one access in a clock, counted from the computed
  reads and the computed banks of the writes made in that clock.
* The bank of a held word is not read in the clock after it was held, at
  most one word is held, and a write to the bank being read finds the hold
  register empty or being written.
* No read addresses the held word or the final write of its own clock.
* Every read returns, in its data clock, the last word written to its
  address, kept in a shadow array of 2,048 words, so a dropped write or a
  wrong entry of the size table fails.

Cover points count held words at each size (M = 256, 1,024 and 2,048), at
the last beat of a job, before a pause of the writes, during a gap of the
reader and at a reset, and the checker prints the counts in ``MEASURE``
lines. ``corr_path_reset_held`` resets in the first clock with a held word
after the first 2,000 clocks of the sizes scenario. The ``combiner``,
``corr_path_*`` and ``correlator_slow_detector`` tests check the words at
the detector port bit-exactly against the model. The ``combiner`` and
``corr_path_*`` tests without the core also run with ``IPR_MACROS`` and the
macro models (names ending in ``_macro``).

Transform delay lines
---------------------

Every delay-feedback line of 32 words or more is an ``ipr_ram_line``
(:doc:`units/fft`, section Memories). Its rows of 304 bits are three
``fakeram_256x128`` wide, one deep for every H up to 512 and two deep for
H = 1,024. The forward core has six lines (H = 1,024 to 32) and takes 21
macros. The inverse core has four (H = 256 to 32) and takes 12.
``ipr_fft_sdf_stage`` passes the core's ``rst_n`` to the line. A stage with
a line in registers leaves the reset unused.

Control tables
--------------

The stores of the control path, their rows and read latencies and the header
ports of the context table are described in :doc:`units/ctrl`, sections
Sizes and Report buffer.

In the root and preamble tables, the flush after an odd count of entries
keeps a half row from waiting in the write buffer for the next context to
overwrite. A context is read only after it is armed, long after its writes. Root generation reads one entry at
random, and ``req_ready`` is low in the two clocks after a request, so its
reads are at least three clocks apart. The preparation walk of the detector
reads one entry a clock from any slot and is built with ``PT_LAT`` of 3. The
walk comes before the pass of its profile, so its read latency counts
against the profile interval (one walk per pass of M/4 + 4 clocks, whose
walk must finish within the pass), not against ``T_DL``.

The descriptor buffer is written and read at one beat a clock on both sides,
on two ``fakeregfile_128x64``. An ``ipr_ram_pair`` would need two
``fakeram_256x128`` at a quarter of their depth, the same count at five
times the area (2,809 against 562 um2).

Detector
--------

The detector's stores are described in :doc:`units/det`, section Storage.
They are banked by set, parity or profile, so that each stage reaches only
its own bank.

.. list-table::
   :header-rows: 1
   :widths: 20 22 38 20

   * - Store
     - Banks
     - Why one access a bank
     - Macros
   * - Owner maps
     - 4 quarters x 3 sets, 512 x 8
     - Preparation writes the set it prepares, the lanes read the set being
       scanned, which is never the same set.
     - 12 ``fakeram_512x8``
   * - Window list
     - 3 sets, 256 x 99
     - Preparation writes its set, the window phase reads its own.
     - 3 ``fakeram_256x128``
   * - Piece banks
     - 4 quarters x 2 parities, 256 x 112
     - The lane writes the parity being scanned, the window phase reads the
       other.
     - 8 ``fakeram_256x128``
   * - Token store
     - 3 banks, 256 x 100
     - Tokens of the profile in the window phase go in, the mask reads the
       bank of an older profile.
     - 3 ``fakeram_256x128``
   * - Back maps
     - 3 sets, 2,048 x 29
     - Preparation writes its set, the window phase reads its own.
     - 3 ``fakeram7_2048x39``
   * - End maps
     - 3 sets, 256 x 64 with byte enables
     - Preparation reads and writes the same set at random bins in one
       clock, so this is a true two-port array, eight bins a word with one
       byte enable a bin.
     - 6 ``fakeregfile_128x64``

The owner maps are exactly 4,096 bits each, which ``AUTO`` would keep in
registers, so ``SHAPE`` places them on macros. The register files of the
end maps have 0.144 um pins, and the layout of the detector is given in
:doc:`units/pnr`. The sets rotate through preparation, scan and
window phase, the parities alternate between scan and window phase, and the
token banks rotate through window phase and mask. A reset returns every set
and parity pointer to its start with the stages idle, and a change of
profile size changes only the addresses inside a set. The set or parity is
the bank select, not the top address bit.

Canceller
---------

The canceller (:doc:`units/canc`) keeps two buffers, both on register files
because each is written and read in the same clock.

.. list-table::
   :header-rows: 1
   :widths: 22 22 36 20

   * - Store
     - Organization
     - Why two ports
     - Macros
   * - Reference buffer
     - 2 arrays of 289 x 128, one for each of two sequences
     - A new sequence is written behind the last reads of the sequence two
       places before it, while every stream's pass reads both sequences of
       its frequency occasion.
     - 12 ``fakeregfile_128x64``
   * - Residual buffer
     - 578 x 148, two sides of 289 words
     - The updated words of one stream are written while the words of the
       stream before are read back for the store, because the store's
       stream banks have one port.
     - 15 ``fakeregfile_128x64``

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker of
     - Assertion
   * - ``ipr_ram_sp`` (``ipr_ram_sp_chk``), ``ipr_ram_dp``
       (``ipr_ram_dp_chk``)
     - Every enabled access has an address below ``DEPTH``.
   * - ``ipr_ram_pair`` (``ipr_ram_pair_chk``)
     - The access rules of the `Two-word wrapper`_, addresses below
       ``DEPTH`` on both ports, no completed row waiting while the next row
       completes, and every read returning the last value written.
   * - ``ipr_ram_line`` (``ipr_ram_line_chk``)
     - The position steps by one at every advance or restarts at 0, the
       fetch flag is low in the clock after a reset, and every word written
       since the last restart or reset returns H advances later.
   * - ``ipr_prof_buf`` (``ipr_corr_profile_chk``)
     - Reads and final writes change bank every clock, a held word is
       written in the next clock, no bank sees two accesses in a clock and
       every read returns the last word written to its address.
   * - ``ipr_detector`` (``ipr_det_bank_chk``)
     - No bank of the owner maps, back maps, window list, piece banks or
       token store is written and read in one clock.

Latency
-------

The read latencies below enter the constants of :doc:`timing`, whose bound
is checked by ``top_latency_short`` and ``top_latency_long``.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Read
     - Clocks
     - Constant
   * - Running sums
     - 2
     - ``T_CL``. The address is given from ``c0``, two clocks ahead of its
       use.
   * - Final profiles (``pb_rd``)
     - 2
     - ``T_CL``, ``C`` and ``C_D``. A write reaches its bank at most one
       clock late, before the profile is announced.
   * - Root table
     - 2
     - ``C``.
   * - Preamble table
     - 3
     - Profile interval, not ``T_DL``.
   * - Report buffer
     - 2
     - ``T_REC``.
   * - Spectrum store
     - 5
     - ``T_CS``. The request and data stages of the store are given in
       :doc:`units/corr`.
