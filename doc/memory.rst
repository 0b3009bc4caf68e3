Memory organization
===================

The block holds about 7.4 Mbit in RAM wrappers. Two stores carry most of it,
the input ring of the CP window (3.9 Mbit) and the spectrum store (1.9 Mbit).
The profile buffer, the transform delay lines and the detector hold most of
the rest. Every RAM is an ``ipr_ram_sp`` (one port) or ``ipr_ram_dp`` (one
read and one write port) wrapper, and with ``IPR_MACROS`` defined the
wrappers tile every array over 4,096 bits with macros of the ASAP7 platform.
Arrays of 4,096 bits or less are registers.

The organization given here replaces the present tiling. It places 303
macros instead of 1,348, most of them one-port macros with sparse pins.
The counts are taken from the tiling rules of the wrappers. For the units
built so far, ``make synth-units`` places the same numbers of macros. The
profile buffer is built with one-port final profiles (`Profile buffer`_) and
places 16 macros, eight for each array.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Macros
     - Slack (ps)
     - Cells
   * - ``ipr_cp_window``
     - 120
     - 72
     - 37,738
   * - ``ipr_spec_store``
     - 64
     - 813
     - 2,676
   * - ``ipr_prof_buf``
     - 16
     - 270
     - 10,196
   * - ``ipr_fft``
     - 21
     - 26
     - 193,856
   * - ``ipr_corr_path``
     - 92
     - 52
     - 223,737

Macros
------

The platform's macros have all their signal pins on one long edge. The
router faults of the units with ``fakeregfile`` macros sit in front of pins
that are 0.144 um apart (:doc:`units/pnr`). The table gives the closest pin
spacing of every shape, measured on the LEF views. Shapes with pins 0.288 um
apart or more are used. ``ipr_prof_buf``, with 16 ``fakeram_256x128``, is
laid out by ``make pnr`` with no router or rule-check fault. Area is the LEF
outline.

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
     - Input ring, spectrum store
   * - ``fakeram_256x128``
     - 16.72 x 84.00
     - 1,404
     - 0.288
     - Profile buffer, delay lines, tables, detector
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
     - Descriptor buffer, detector end maps
   * - ``fakeregfile_64x64``, ``fakeregfile_32x46``
     - 8.36 x 28.00, 6.08 x 16.80
     - 234, 102
     - 0.096
     - Not used

Every one-port macro has ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``
and ``rd_out`` and no write mask. Only the ``fakeregfile`` macros have a
separate read port and a bit write mask (``wmask_in``). The clock to output
delay of the macros is 218 ps in their Liberty views, so every organization
below keeps a registered read of one clock at the macro.

Present tiling
--------------

``ipr_ram_sp`` tiles arrays of up to 1,024 words with ``fakeram7_256x32`` and
deeper arrays with ``fakeram7_2048x39``. ``ipr_ram_dp`` tiles arrays of up to
64 words with ``fakeregfile_64x64`` and deeper arrays with
``fakeregfile_128x64``. Each wrapper places ceil(depth / macro depth) x
ceil(width / macro width) macros. The table lists every array over 4,096 bits
and the accesses it sees in the worst clock.

.. list-table::
   :header-rows: 1
   :widths: 22 14 10 34 20

   * - Array (unit, instance)
     - Depth x width
     - Bits
     - Accesses a clock
     - Present macros
   * - Input ring (``ipr_cpw_stream``, ``u_bank``), 24 banks
     - 1,024 x 160
     - 3,932,160
     - Word operations (read, add, write three clocks later) at one word per
       4 samples of a stream, transform reads at one word a clock of one
       stream. One access per bank.
     - 480 ``256x32``
   * - Spectrum store (``ipr_spec_store``, ``u_ram``), 64 banks
     - 844 x 36
     - 1,944,576
     - Extraction writes four bins a clock (one per sub-bank), the
       correlator reads four bins a clock. One access per bank.
     - 512 ``256x32``
   * - Running sums (``ipr_prof_buf``, ``u_acc``)
     - 2,048 x 128
     - 262,144
     - Combiner read-modify-write, one read and one write a clock, both
       streaming.
     - 32 ``fakeregfile_128x64``
   * - Final profiles (``ipr_prof_buf``, ``u_final``)
     - 2,048 x 128
     - 262,144
     - Combiner writes one word a clock, detector reads one word a clock,
       both streaming and on different profiles.
     - 32 ``fakeregfile_128x64``
   * - Forward delay lines (``ipr_fft_sdf_stage``, ``u_line``), H = 1,024 to 32
     - H x 152
     - 306,432
     - One read and one write a clock, circular.
     - 45 ``fakeregfile_128x64``, 6 ``fakeregfile_64x64``
   * - Inverse delay lines (``ipr_correlator``), H = 256 to 32
     - H x 152
     - 72,960
     - One read and one write a clock, circular.
     - 9 ``fakeregfile_128x64``, 6 ``fakeregfile_64x64``
   * - Context headers (``ipr_ctx_table``, ``u_hdr``), 5 copies
     - 16 x 371
     - 29,680
     - One write a descriptor, one random read a clock per copy.
     - 30 ``fakeregfile_64x64``
   * - Root table (``ipr_ctx_table``, ``u_root``)
     - 1,024 x 16
     - 16,384
     - Admission writes one entry a clock in slot order, root generation
       reads at most one every second clock at random.
     - 8 ``fakeregfile_128x64``
   * - Preamble table (``ipr_ctx_table``, ``u_pre``)
     - 1,024 x 64
     - 65,536
     - Admission writes one entry a clock in slot order, the detector
       preparation walks one entry a clock.
     - 8 ``fakeregfile_128x64``
   * - Report buffer (``ipr_report_writer``, ``u_buf_even``, ``u_buf_odd``)
     - 2 x 512 x 64
     - 65,536
     - One result a clock in preamble order, one 128-bit beat a clock out.
     - 8 ``fakeregfile_128x64``
   * - Descriptor buffer (``ipr_desc_fetch``, ``u_ram``)
     - 128 x 128
     - 16,384
     - One beat a clock in, one beat a clock out.
     - 2 ``fakeregfile_128x64``
   * - Result store (``ipr_det_emit``, ``u_store``)
     - 128 x 65
     - 8,320
     - One result a clock in, one a clock out, on different frequency
       occasions.
     - 2 ``fakeregfile_128x64``
   * - End maps (``ipr_det_marks``, ``u_end_map``), 3 sets
     - 2,048 x 8
     - 49,152
     - Preparation reads and writes the set it prepares at random bins, the
       window lookups read another set.
     - 48 ``fakeregfile_128x64``
   * - Window list (``ipr_det_marks``, ``u_list``)
     - 1,024 x 99
     - 101,376
     - Preparation writes one set, the window phase reads another.
     - 16 ``fakeregfile_128x64``
   * - Owner maps (``ipr_det_marks``, ``u_map``), 4 quarters
     - 2,048 x 8
     - 65,536
     - Preparation writes one set, the lanes read another, one word per
       quarter a clock.
     - 64 ``fakeregfile_128x64``
   * - Piece banks (``ipr_det_scan``, ``u_pieces``), 4 quarters
     - 512 x 112
     - 229,376
     - The lane writes one parity, the window phase reads the other.
     - 32 ``fakeregfile_128x64``
   * - Peak store (``ipr_det_peak``, ``u_peaks``)
     - 512 x 80
     - 40,960
     - Peaks of one parity in, the mask reads the other parity.
     - 8 ``fakeregfile_128x64``

The sum is 1,348 macros with 446,344 um2 of outline. The netlist of
``make synth`` in :doc:`units/pnr` holds 1,331 macros. The difference is the
17 header tiles whose data no reader uses, which synthesis removes at the
top: five of the CP window's copy, five of the detector's, three of band
extraction's and two each of the copies of extraction and the correlator.
In ``ipr_ctx_table`` synthesized alone every read bit is a port, so all 46
tiles remain.

Wrapper changes
---------------

The one-port wrappers take a ``SHAPE`` parameter that names the macro, with
the present rule as its default. A new wrapper, ``ipr_ram_pair``, gives a
one-read-one-write interface on a one-port array of rows of two words. A
second one, ``ipr_ram_line``, holds a delay-feedback line on a one-port array.
``ipr_ram_dp`` gains a byte write enable for the end maps.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Function
   * - ``ipr_ram_sp``
     - ``SHAPE`` selects ``fakeram7_2048x39``, ``fakeram_256x128``,
       ``fakeram7_256x32`` or ``fakeram_512x8``. Tiling is unchanged. An
       array of 4,096 bits or less stays in registers unless ``SHAPE`` is
       given, which places the named macro at any size. Only the owner maps
       of the detector use this (12 arrays of exactly 4,096 bits, where 12
       small macros replace 49,152 flip-flops).
   * - ``ipr_ram_pair``
     - Ports of ``ipr_ram_dp``, plus ``wr_flush``. The array is DEPTH/2 rows
       of 2·WIDTH bits. A clock phase, reset to 0 and toggled every clock,
       gives reads the even clocks and writes the odd clocks. A read fetches
       the row of its word into a row register on the first even clock at or
       after the request, and a read whose row is already held is served
       from the register. A write of an even address waits in a one-row
       write buffer for its odd partner and the full row is written on the
       next odd clock. ``wr_flush`` writes a half row with the other half
       zero. Reads of a word held in the write buffer are forwarded from it,
       and a write into the held row, in the buffer or to the array, updates
       the row register, so a read never returns a word that a later write
       has replaced. ``READ_LAT`` is 2 when read runs start at even
       addresses and 3 for runs that start anywhere.
   * - ``ipr_ram_line``
     - A delay line of H words on H/2 rows of two words, driven by the
       stage's ``advance`` and position. An advance at an even position
       fetches the row two positions ahead. An advance at an odd position
       writes the row of its own word and the word of the previous advance.
       The output keeps the one-clock latency of the present line. A reset
       clears the fetch flag.
   * - ``ipr_ram_dp`` with ``BYTES``
     - ``wr_en`` widens to one enable a byte (WIDTH/8 bits), mapped onto
       ``wmask_in`` of ``fakeregfile_128x64``. A write takes place when any
       enable is asserted. Without ``BYTES`` the port stays one bit wide.

The wrappers without ``IPR_MACROS`` keep the same rows, phase, write buffer
and latency, so that simulation of the RTL sees the timing of the macros.
``fakeram_256x128`` and ``fakeram_512x8`` join the macro list and the memory
models of the layout configuration. With macros the read data of
``ipr_ram_sp`` is valid in the clock after the read only, because a macro
write also changes its output. The flip-flop model holds it, so users must
not rely on the hold.

``ipr_ram_pair`` has the ports of ``ipr_ram_dp`` and two more.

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

A completed row waits in the buffer and is written on the first odd clock
after the clock it completes in. Fetches are queued (two entries) and issued
on even clocks. A read takes its word from the row register in its request
clock when its row is held, and otherwise in the clock after its fetch.
When a row is fetched, the halves that wait in the write buffer or are
written in the fetch clock are taken from the buffer, and only the others
from the array output.

``ipr_ram_pair`` access rules, which the bound checker
(``dv/checkers/ipr_ram_pair_chk.sv``) asserts:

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

A run of reads at one a clock needs one row every second clock, and a run of
writes at one a clock fills one row every second clock. The even clocks serve
the reads and the odd clocks the writes, so the port never sees two accesses
in one clock. A write row that completes on an even clock waits one clock in
the buffer. A second row can complete no earlier than two clocks later, so
one waiting row and one filling row are enough. A reset clears the phase,
the row register and the write buffer. A half-written row and a row
completed in the two clocks before the reset are dropped, which loses only
data that the reset abandons with its occasion or descriptor.

``ipr_ram_line`` has these ports.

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

The rows, the row register and the output register are not reset. The
transform core advances its stages while it is in reset, so an advance during
a reset still reaches the array, but the line returns none of its words. The
bound checker (``ipr_ram_line_chk.sv``) asserts that the position steps by one
or restarts at 0 and that ``fetched_reg`` is low in the clock after a reset.
It compares every word written since the last restart or reset with a shadow
array. The position pipeline of the transform stage is not reset, so the step
check starts after four steps in a row. A jump of the position, which only the
unreset pipeline produces, can leave the word below an odd target position
wrong for one lap.

The wrappers are tested by the unit tests of ``dv/lists/ram.list`` with
directed and random traffic against array models, with and without the
macro models.
Every ``ipr_ram_line`` test starts from a random register state with the
line advancing in reset. ``ram_line_reset`` also resets the line in
mid-traffic, about once in 500 advances, with an advance in the first clock
after each reset.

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
``ipr_ram_sp`` with the checker above. The flop model of ``ipr_ram_sp`` that
simulation and the elaboration check read holds ``2^AW`` words, so that no
read of it passes the end of the array.

Input ring
----------

The ring keeps 8 streams of 3 thirds of 1,024 words of 160 bits, one
``ipr_ram_sp`` bank a stream and third in ``ipr_cpw_stream``. Every bank has
``SHAPE`` 2048x39, five ``fakeram7_2048x39`` wide at half their depth, so the
24 banks take 120 macros. The bank map, the accesses and the read latency do
not change.

Streams s and s + 2 of a third could share one array of 2,048 x 160 bits,
with bit 1 of the stream as the top address bit, in 60 macros. A word
operation uses its third in the clock after the word's last sample and two
clocks later. Band extraction delivers stream pair p in phase p of a round of
four clocks or more, so the operations of streams s and s + 2 would never
meet. The unit tests of the CP window drive the kept streams of a mask
packed two a clock, with rounds of one clock, which puts streams s and s + 2
in one clock or two clocks apart for many masks. The shared array clashed in
``cp_window_reps`` and ``cp_window_masks``, so each stream keeps its own
banks. Sharing needs the input rule of the CP window narrowed to the
extraction schedule and those tests driven to it.

Spectrum store
--------------

The store keeps its 64 banks of 844 x 36 bits and its bank map
(:doc:`units/corr`). Every bank becomes one ``fakeram7_2048x39`` through
``SHAPE``, which gives 64 macros instead of 512. The banks cannot share
macros. The correlator reads a stream of one half while extraction writes
another stream of the same half or any stream of the other half, so every
pair of banks with the same sub-bank can be accessed in one clock. The depth
of 844 words is set by L = 839 with four frequency occasions (211 words
each).

The 2,048-word macro is 41% full here and the store's macro area grows from
179,773 um2 to 216,767 um2. Four ``fakeram_256x64`` a bank would keep the
present area with 256 macros. The count is preferred.

Profile buffer
--------------

The inverse transform gives the combiner the M/4 quarter columns of a job in
bit-reversed order, one a clock, and every pass of a profile uses the same
order. The detector reads a final profile in natural order.

* Running sums. The array is an ``ipr_ram_pair`` with DEPTH 2,048, WIDTH 128
  and ``READ_LAT`` 2, that is 1,024 rows of 256 bits on eight
  ``fakeram_256x128`` (four deep, two wide). The combiner stores the sum of
  a column at its beat number within the job instead of its column, so
  every pass reads and writes the slot in an ascending run of M/4 words
  from a base that is a multiple of 64. A word is read again on the next
  stream's pass, M/4 clocks or more after its read, and its update is
  written six clocks after its read.
* Final profiles. Four one-port banks of 512 x 128 bits, each on two
  ``fakeram_256x128``, with a write buffer of one word (`Final profiles`_).

The combiner gives the running-sum address from its ``c0`` stage, two
clocks ahead of its use, so the sums keep their timing and ``T_CL`` does not
change. The two arrays take 16 macros instead of 64.

Final profiles
~~~~~~~~~~~~~~

A profile of M points fills 2^l words, with l = log2(M/4), from a base that
is a multiple of 2^l. Word A of the array (A = base + a, where a is the word
within the profile) is placed in bank {A[l - 1], A[0]} at row
{A[10:l], A[l - 2:1]}. Each bank is an ``ipr_ram_sp`` of 512 words with
``SHAPE`` 256x128, so the array takes eight ``fakeram_256x128``. Row bit 8
is A[10] at every size and selects the macro within the bank.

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
  a reader must take the word in that clock. The flip-flop model keeps it
  longer, and no reader may rely on that.

The detector (``ipr_det_scan``) reads a pass at one word a clock without a
pause and takes the data in its ``r2`` stage, two clocks after the request.
The reader stubs of the ``combiner`` and ``corr_path_*`` benches step to the
next word at every read and leave random gaps, so they follow the rules
unchanged. The ``correlator_slow_detector`` bench has no profile buffer and
issues no reads.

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
next in consecutive clocks. This was counted once in each run of the sizes
scenario with the behavioural transform (``corr_path_sizes``,
``corr_path_reset`` and ``corr_path_reset_held``), and never with the real
transform core (``corr_path_core_sizes`` and the top-level tests). The bank
order holds across it, as stated above.

A reset clears the hold register, the registered read and the size table,
and writes are ignored while ``rst_n`` is low. A word held in the clock of
the reset belongs to a profile that the reset abandons, because the
correlator, the combiner and the detector share the reset and the claims are
cleared with it. The first profile after the reset is written from its
first beat, and its writes set the table for its blocks before it is
announced.

Latency and ports
^^^^^^^^^^^^^^^^^

The read latency stays two clocks: the request clock, in which the bank and
row are registered, the macro read, and the bank select on the output in
the data clock. ``T_CL``, ``C`` and ``C_D`` do not change, because the
announcement leaves the combiner in the same clock as before and no read
waits for a write.

``ipr_prof_buf`` has one new input and ``ipr_combiner`` the matching output,
which ``ipr_corr_path`` connects. No other port changes.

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

Checks
^^^^^^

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

Cover points count held words at every size, at the last beat of a job,
before a pause of the writes, during a gap of the reader and at a reset.
Every bench prints the counts in a ``MEASURE`` line. The ``combiner``,
``corr_path_*`` and ``correlator_slow_detector`` tests check the words at
the detector port bit-exactly against the model. The ``combiner`` and
``corr_path_*`` tests without the core also run with ``IPR_MACROS`` and the
macro models (names ending in ``_macro``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Seen in
   * - Held word, M = 256, 1,024 and 2,048
     - ``combiner``, ``corr_path_sizes``, ``corr_path_reset``,
       ``corr_path_core_sizes``, ``top_random_modes_1``
   * - Held word at the last beat of a job
     - Every unit test with a profile buffer, ``top_latency_long``,
       ``top_many_windows``, ``top_data_independence``
   * - Held word before a pause of the writes
     - ``combiner``, ``corr_path_core_sizes``
   * - Held word during a reader gap
     - Every unit test with a profile buffer, ``top_many_windows``,
       ``top_data_independence``
   * - Reset with a word held
     - ``corr_path_reset_held``, which resets in the first clock with a held
       word after the first 2,000 clocks of the sizes scenario

Transform delay lines
---------------------

Every delay-feedback line of 32 words or more becomes an ``ipr_ram_line`` of
H/2 rows of 304 bits, three ``fakeram_256x128`` wide and one deep for every
H up to 512 (two deep for H = 1,024). The stage writes position a and reads
position a + 1 at every advance. In the new line an advance at an even
position reads and an advance at an odd position writes, so the port sees at
most one access a clock whatever the pattern of advances. The row fetched at
position e holds the words e + 2 and e + 3, which are needed at the advances
e + 1 and e + 2. Word e + 3 was last written at position e + 3 of the previous
lap, H - 3 advances before the fetch, and this lap writes that row only at
position e + 3, after both uses. The core restarts the position at 0 only
with an empty pipeline, which is also when a job of another size enters and
after a reset, so a row pairs the words of one lap. The output register is
loaded at each advance from the macro output in the clock after a fetch and
from the row register otherwise, so the line keeps its latency.

The forward core has six lines (H = 1,024 to 32) and takes 21 macros. The
inverse core has four (H = 256 to 32) and takes 12. Lines of 256 words and
less fill half or less of their macros' depth, so the lines take about
28,000 um2 more than on the present register files. ``ipr_fft_sdf_stage`` replaces its ``ipr_ram_dp`` with
``ipr_ram_line`` and takes the core's ``rst_n`` for it. A stage with a line
in registers leaves the reset unused.

Context table
-------------

The header copies hold the whole 371-bit header for each of five readers.
Each reader uses a few fields only.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Reader (port)
     - Fields
     - Bits
   * - ``ipr_band_extract`` (0)
     - ``ARM_T``, ``NCO``, ``DEC``, ``FFT_LOG2``, ``NREP``, ``SMASK``
     - 82
   * - ``ipr_cp_window`` (1)
     - ``FFT_LOG2``, ``NREP``, ``SMASK``
     - 16
   * - ``ipr_sc_extract`` (2)
     - ``BIN0`` to ``BIN7``, ``FDM_LOG2``, ``LCODE``, ``SMASK``
     - 116
   * - ``ipr_correlator`` (3)
     - ``BIN0`` to ``BIN7``, ``FDM_LOG2``, ``FFT_LOG2``, ``IFFT_LOG2``,
       ``LCODE``, ``NROOT``, ``SMASK``
     - 131
   * - ``ipr_detector`` (4)
     - ``DEC``, ``FFT_LOG2``, ``LCODE``, ``NPRE``, ``NROOT``, plus alpha
       and beta from the arm-time registers
     - 22

No reader uses the other fields (``SCS``, ``WIDE``, ``LONG``, ``SFN``,
``SUBFRAME``, ``NSLOT``, ``LSYM``, ``NT``, ``COOKIE``, ``DINDEX``,
``SEQ_T``, ``LAST_T``, ``BOUND``, ``KEPT``). Every reader gets its own read
port that carries only its fields. The union of the fields is 208 bits, and
16 contexts of it are 3,328 bits, so the table keeps one register array of
the union with a registered read multiplexer per port. Copies per reader
would hold 5,872 bits for the same multiplexers. The read keeps its latency
of one clock after ``rd_tag``. A write in the clock of a read of the same
context returns the new header (write first), and a slip mark whose context
is allocated in its read clock or the clock before is dropped. Before, port 0
returned the old header in that clock, so a slip of the old occasion matched
its old window and marked the new occasion of the same tag bad. The 30 header macros go, and the write data fans out
to 16 rows of registers instead of 30 macros.

``rd_hdr`` of ``ipr_ctx_table`` becomes five narrow ports, one per reader,
and each reader takes its fields from its own port. The header format and
the admission side do not change.

The root and preamble tables are each an ``ipr_ram_pair`` addressed by
context tag and slot. Admission writes the entries of a context in slot
order from slot 0. When the count is odd, it asserts ``wr_flush`` in the
clock after the last write, so no half row is left in the write buffer for
the next context to overwrite. A context is read only after it is armed,
long after its writes.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Table
     - Rows
     - Macros
     - ``READ_LAT``
   * - Root
     - 512 rows of 32 bits
     - two ``fakeram7_256x32``
     - 2
   * - Preamble
     - 512 rows of 128 bits
     - two ``fakeram_256x128``
     - 3

Root generation reads one entry at random, and ``req_ready`` is low in the
two clocks after a request, so reads are at least three clocks apart. The
inverse starts in the clock the table data arrives, one clock later than
with the dual-port table. The preparation walk of the detector reads one
entry a clock from any slot and is built with ``PT_LAT`` of 3. The walk
comes before the pass of its profile, so the two added clocks are budgeted
against the profile interval (one walk per pass of M/4 + 4 clocks, whose
walk must finish within the pass), not against ``T_DL``.

Report buffer
-------------

The even and odd banks become one ``ipr_ram_pair`` of 512 beats of 128 bits
(256 rows of 256 bits on two ``fakeram_256x128``). The writer keeps the
result of an even preamble and writes the beat with the odd one, one beat
every second clock at most. For an odd NPRE the writer completes the last
beat with a zero odd entry, and a row left half full is written with
``wr_flush``. Record generation reads the beats of a
slot in order, one a clock, from a slot base that is a multiple of 32.
``READ_LAT`` is 2, one more than now. The writer and the reader work on
different slots. The ports do not change.

Descriptor buffer
-----------------

The 128 x 128 buffer stays on two ``fakeregfile_128x64``. It is a true
one-write-one-read queue at one beat a clock on both sides. The one-port
version needs two ``fakeram_256x128`` at a quarter of their depth, the same
count at five times the area (2,809 against 562 um2). It is the one
exception to the rule of one-port macros made for area alone. It was kept
because the unit had routed clean with these two macros, which the present
netlist no longer does (:doc:`known_issues`), so the buffer is due to move to
``ipr_ram_pair``.

Detector
--------

The detector keeps its stores in RAM already. Its flip-flop arrays hold
about 25 kbit: the boundary bitmaps (12,288 bits), the best peaks
(2 x 3,904 bits in registers by the 4,096-bit rule), the record registers of
``ipr_detector`` (2,040 bits) and small rings and heads. The rest of its
68,211 registers in synthesis (``make synth-units``) are pipeline stages of the scan, window and
divider paths. None of the flip-flop arrays moves to RAM.

* The boundary bitmaps are cleared a set at a time in one clock and read as
  nine 64-bit groups a clock (start and end for four lanes, one lookup).
  Split by quarter, each set and kind is 512 bits, under the register limit.
* The best peaks are two arrays of 3,904 bits.

The detector's RAMs are remapped by set and parity, so that each stage
reaches only its own bank.

.. list-table::
   :header-rows: 1
   :widths: 22 22 36 20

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
   * - Peak store
     - 3 banks, 256 x 80
     - Peaks of the profile in the window phase in, the mask reads the
       bank of an older profile.
     - 3 ``fakeram_256x128``
   * - Result store
     - 2 parities, 64 x 64
     - Results go to the frequency occasion being sent and the next one,
       so a bank can see a write and a read in one clock. The detect flag
       joins the ``written_reg`` bitmaps, so each bank is 4,096 bits and is
       held in registers, which take both.
     - none
   * - End maps
     - 3 sets, 256 x 64 with byte enables
     - Preparation reads and writes the same set at random bins in one
       clock, so this is a true two-port array. Eight bins a word with byte
       enables replace the 64-bit words that hold one 8-bit owner each.
       These macros have 0.144 um pins, so a layout trial of the detector
       decides them. If it does not route clean, the end maps need a
       one-port organization.
     - 6 ``fakeregfile_128x64``
   * - Back maps
     - 3 sets, 2048 x 29
     - Preparation writes its set, the window phase reads its own.
     - 3 ``fakeram7_2048x39``

The sets rotate through preparation, scan and window phase, the parities
alternate between scan and window phase, and the peak store banks rotate
through window phase and mask. A reset returns every set
and parity pointer to its start with the stages idle, and a change of
profile size changes only the addresses inside a set. The bank arrays are
placed in ``ipr_det_marks``, ``ipr_det_scan``, ``ipr_det_peak`` and
``ipr_det_emit`` with the set or parity as the bank select instead of the top
address bit. The unit checkers gain one assertion a bank that no bank sees a
read and a write in one clock. The detector's ports do not change. Its
macros drop from 170 to 35. The back maps (178,176 bits) have no
counterpart in the present tiling and take three of them.

Canceller
---------

The canceller (:doc:`units/canc`) keeps two buffers, both register-file
macros because each is written and read in the same clock.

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
     - 2 sides x 289 x 148
     - The updated words of one stream are written while the words of the
       stream before are read back for the store, because the store's
       stream banks have one port.
     - 15 ``fakeregfile_128x64``

The detector's part of cancellation keeps its selection fields
(2 x 64 x 37 bits) and the peak places (2 x 64 x 31 bits) in banks of at most
4,096 bits, and the kept slots of eight frequency occasions (8 x 4 x 139 bits)
in registers, so its macros do not change.

Band extraction
---------------

The 37,888 bits of filter partial sums (16 rows of NACC x 32 bits in each of
``d3``, ``hbs`` and ``hb``, NACC = 30, 10 and 34) stay in registers. Each
input reads the four rows of its stream pair, adds NACC products to every
accumulator, shifts the row and writes it back in the same clock. A row is
1,088 bits wide and four rows deep per lane and component. A one-port RAM
would need a read and a write of 4,352 bits a clock, and a macro of that
shape would be all pins and almost no depth.

Checks
------

The new organization is checked by assertions in the bound checkers, in the
same way as the present bank maps.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker of
     - Assertion
   * - ``ipr_ram_sp`` (``ipr_ram_sp_chk``), ``ipr_ram_dp``
       (``ipr_ram_dp_chk``)
     - Every enabled access has an address below ``DEPTH``.
   * - ``ipr_ram_pair`` (``ipr_ram_pair_chk``)
     - The access rules above, addresses below ``DEPTH`` on both ports, no
       completed row waiting while the next row completes, and every read
       returning the last value written.
   * - ``ipr_ram_line`` (``ipr_ram_line_chk``)
     - The position steps by one at every advance or restarts at 0, the
       fetch flag is low in the clock after a reset, and every word written
       since the last restart or reset returns H advances later.
   * - ``ipr_prof_buf`` (``ipr_corr_profile_chk``)
     - Reads and final writes change bank every clock, a held word is
       written in the next clock, no bank sees two accesses in a clock and
       every read returns the last word written to its address.
   * - ``ipr_detector``
     - No owner map, back map, list, piece or peak bank sees a read and a
       write in one clock.

Totals
------

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 14 18 16

   * - Array
     - Bits
     - Macros now
     - Macros new
     - New shape
     - New area (um2)
   * - Input ring
     - 3,932,160
     - 480
     - 120
     - ``2048x39``
     - 406,437
   * - Spectrum store
     - 1,944,576
     - 512
     - 64
     - ``2048x39``
     - 216,767
   * - Profile buffer
     - 524,288
     - 64
     - 16
     - ``256x128``
     - 22,472
   * - Forward delay lines
     - 306,432
     - 51
     - 21
     - ``256x128``
     - 29,494
   * - Inverse delay lines
     - 72,960
     - 15
     - 12
     - ``256x128``
     - 16,854
   * - Context headers
     - 29,680 (3,328 new)
     - 30 (13 at the top)
     - 0
     - registers
     - 0
   * - Root table
     - 16,384
     - 8
     - 2
     - ``256x32``
     - 702
   * - Preamble table
     - 65,536
     - 8
     - 2
     - ``256x128``
     - 2,809
   * - Report buffer
     - 65,536
     - 8
     - 2
     - ``256x128``
     - 2,809
   * - Descriptor buffer
     - 16,384
     - 2
     - 2
     - ``fakeregfile_128x64``
     - 562
   * - Detector
     - 646,272
     - 170
     - 35
     - see `Detector`_
     - 32,211
   * - Canceller
     - 159,528
     - 
     - 27
     - ``fakeregfile_128x64``
     - 7,587
   * - Total
     - 7,779,736
     - 1,348 (1,331 at the top)
     - 303
     -
     - 738,703

The macro outline is 446,344 um2 now and 731,116 um2 in the new
organization without the canceller, 64% more. The canceller's buffers add
7,587 um2. The growth comes from macros that are only partly
filled: the ring (237,899 um2 more, half the depth and 160 of 195 bits
used), the spectrum store (36,994 um2 more) and the delay lines (28,370 um2
more). The final profiles fill their macros but take 2,247 um2 more than on
register files. With the shared ring the total would be 527,898 um2. The detector saves
15,541 um2, after 10,161 um2 for the back maps. The result store (8,320 bits) and the context headers (3,328
bits) move into flip-flops.

Latency
-------

The ring, the delay lines and the detector banks keep their read latency.
The changes that add clocks are listed below against the constants of
:doc:`timing`.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Read
     - Added clocks
     - Constant
   * - Running sums
     - 0
     - ``T_CL`` unchanged, the address is given one stage earlier.
   * - Final profiles (``pb_rd``)
     - 0
     - ``T_CL``, ``C`` and ``C_D`` unchanged. A write reaches its bank at
       most one clock late, before the profile is announced.
   * - Root table
     - 1 a root
     - ``C`` unchanged if root generation still runs ahead of the
       correlator, which the correlator and latency tests must confirm.
   * - Preamble table
     - 2 a walk
     - Profile interval: the walk of a profile must still finish within
       the M/4 + 4 clocks of the pass before it. ``T_DL`` is unchanged.
   * - Report buffer
     - 1 a record
     - ``T_REC`` grows from 48 to 49.
   * - Spectrum store
     - 3
     - ``T_CS`` unchanged at 112, measured 102 at worst. The store's
       request and data stages for its layout (:doc:`units/corr`) take the
       read latency from two to five clocks.

The latency bound in :doc:`timing` is checked by ``top_latency_short`` and
``top_latency_long``, which must be rerun on the new RTL.
