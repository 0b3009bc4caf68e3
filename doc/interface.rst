Interface specification
=======================

Interlaken-PRACH receives the time-domain samples of eight antenna streams of
one 100 MHz FR1 carrier, detects the random access preambles of every
occasion that software schedules, and writes one report record for every
frequency occasion into a ring in system memory. This chapter specifies what
is seen at the ports, in the registers and in memory. The arithmetic of the
signal path is specified in :doc:`arithmetic`, and the latency bound in
:doc:`timing`.

Clock and reset
---------------

Everything runs on ``clk`` at 491.52 MHz, four times the sample rate of a
stream (122.88 Msps). ``rst_n`` is synchronous and active low. It is the reset
of the block and of its AXI interfaces in the sense of AMBA ARESETn: while it
is low every ``valid`` and ``ready`` output of the block is low, and any
transaction that was open on an AXI interface is abandoned by both sides. An
interconnect that keeps running while one instance is reset must use the soft
reset instead (see `Soft reset`_).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 491.52 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, for the registers.
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master, 40-bit address, 128-bit data, 4-bit ID. Read channels
       fetch descriptors, write channels store records.
   * - ``s_axis_rx_tdata``
     - in
     - 8 x 32
     - Stream ``s`` in bits ``[32s+31:32s]``: I in ``[15:0]``, Q in
       ``[31:16]``, two's complement.
   * - ``s_axis_rx_tuser``
     - in
     - 8
     - Bit ``s`` marks the first sample of a slot on stream ``s``.
   * - ``s_axis_rx_tvalid``
     - in
     - 8
     - One per stream.
   * - ``s_axis_rx_tready``
     - out
     - 8
     - High whenever the block is out of reset and out of soft reset.
   * - ``slot_strobe``
     - in
     - 1
     - One-cycle strobe that announces the slot whose first samples follow on
       the streams.
   * - ``slot_sfn``
     - in
     - 10
     - System frame number of that slot, valid with ``slot_strobe``.
   * - ``slot_num``
     - in
     - 5
     - Slot number of that slot in the 30 kHz numerology (0 to 19), valid
       with ``slot_strobe``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(INT_STATUS & INT_ENABLE)``, registered.

Sample streams and slot timing
------------------------------

A stream delivers one sample every four clocks on average (122.88 Msps). A
slot lasts 0.5 ms, 61,440 samples or 245,760 clocks. The slot strobe must
arrive every 245,760 clocks. Sample ``n`` of the slot announced by a strobe
has the nominal cycle ``strobe + 4n``. Each stream must present it (``tuser``
set on sample 0) between 32 clocks before and 32 clocks after its nominal
cycle. The block holds each stream in a 32-sample elastic buffer and
consumes sample ``n`` of all eight streams in the round that starts 64 clocks
after its nominal cycle, so the buffer's fill level at a round stays within
8 samples of its aligned level of 16.

The block keeps a sample counter (the *count*) that advances once every
round of four clocks. Time in this chapter is given in samples of this
counter. The count is a free-running 32-bit number that
wraps at 2^32 and runs on through realignments and time jumps. Each strobe
sets the labels of the count (SFN, slot and sample, and the frame position
slot·61,440 + sample), and admission places an occasion on the count through
these labels.

After ``rst_n`` and after the release of a soft reset the counter is not
locked (``STATUS.LOCKED`` clear), no sample is consumed and no stream event
is detected. The first strobe locks the counter, and the slot that it
announces is received in full: each stream's sample 0 of that slot is taken
anywhere within its 32 clocks either side of the nominal cycle, also when
the stream has been running before the strobe.

The following stream and strobe events are errors. Each one marks the
affected occasions bad (see `Errors`_) and never stalls another stream or
occasion.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Detection and outcome
   * - Gap
     - The stream's buffer is empty at the round that needs its sample, or its
       fill level falls below 4. The stream is
       marked damaged until it is realigned at its next first-of-slot sample.
   * - Overflow
     - The stream's buffer is full, or its fill level rises above 28. The stream is damaged until it is realigned.
   * - Slip
     - A first-of-slot sample arrives at a stream that is not damaged at any
       other position than the first round of a slot. An early one reaches
       the head of the buffer at a round before the first round of its
       slot, which is the round of the slip. The stream holds it and is
       realigned at it in the first round of the slot, unless its fill level
       rises above 28 before then, when the sample is dropped. A late one is
       still behind the head at the first round of the slot. The stream
       drops the samples ahead of it and consumes it as sample 0 in that
       round, which is the round of the slip. A stream whose buffer holds
       no first-of-slot sample at the first round of a slot slips there.
       After a dropped or missing first-of-slot sample the stream stays
       damaged until a later first-of-slot sample is at the head at the
       first round of its slot. A damaged stream raises no slip. The
       damaged interval runs from sample 0 of the last slot whose first-of-slot check the
       stream passed (the start of the current slot for an early sample, of
       the previous slot for a late one) to the round of the slip, both
       included. Every occasion whose stream mask includes the stream and
       whose input window meets this interval is marked bad, also when its
       window closed before the slip. The mark reaches the occasion within
       64 clocks of the slip round and changes its records only if the
       report writer has not yet started them. The block counts the slip in
       ``CNT_SLIP``, sets ``INT_STATUS.SLIP`` and writes no record for it.
   * - Strobe off period
     - A strobe that arrives other than 245,760 clocks after the previous one
       realigns the counter, counts in ``CNT_STROBE_ERR`` and is treated as a
       time jump as well, so it also counts in ``CNT_TIMEJUMP`` and sets
       ``INT_STATUS.TIMEJUMP``. Every stream is damaged until its first-of-slot
       sample of the announced slot or of the slot after it. Which of the
       two is not specified.
   * - Time jump
     - A strobe whose SFN and slot are not the successors of the previous
       strobe's. The labels of the count are realigned to the new SFN and
       slot. Every accepted occasion whose arm point has not been reached
       is closed with an error record of reason ``TIMEJUMP``. An arm point
       counts as reached when it is earlier than the count of the realigning
       round. Occasions already armed run on and keep taking samples.
       Admission sets its ``ORDER`` reference to the end of the latest armed
       occasion and keeps its schedule on the count.

Damage marks every occasion whose stream mask includes the damaged stream and
whose input window (arm point to last kept sample plus the filter support)
meets the damaged interval. An occasion that arms while a stream in its mask
is damaged is bad as well.

Registers
---------

All registers are 32 bits wide and word aligned. A read of an unmapped
address returns zero with ``SLVERR``. A write to an unmapped or read-only
address is ignored and answered with ``SLVERR``. Byte strobes are honoured.
Bits outside the listed fields are not stored and read as zero.
Write address and write data may arrive in either order. One read and one
write are handled at a time.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x49505211
     - [31:8] ``IPR`` in ASCII (0x495052). [7:4] major version. [3:0] minor
       version. This release is 1.1.
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: fetch and admit descriptors. [1] ``SOFT_RESET``. [2]
       ``COMMIT``, write 1 to commit the staged set, reads 1 while a commit is
       pending. [3] ``QRESET``, write 1 to reset the descriptor queue, reads 0.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] ``IDLE``: soft reset complete. [1] ``DESC_HALT``. [2] ``LOCKED``:
       the counter is aligned to the strobe. [3] ``COMMIT_PENDING``. [4]
       ``RPT_WAIT``: the report ring is full and the writer waits. [5]
       ``COMMIT_HELD``: α, β and γ are applied, the other staged fields wait
       for an empty pipeline.
   * - 0x00C
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] ``RECORD`` a record was written. [1] ``DESC_ERR``. [2]
       ``WRITE_ERR``. [3] ``STREAM_ERR``. [4] ``SLIP``. [5] ``DROP``. [6]
       ``REJECT``. [7] ``TIMEJUMP``.
   * - 0x010
     - ``INT_ENABLE``
     - RW
     - 0
     - Same layout as ``INT_STATUS``.
   * - 0x020
     - ``DESC_BASE_LO``
     - RW
     - 0
     - [31:10] bits 31 to 10 of the descriptor ring base. Bits [9:0] read 0.
   * - 0x024
     - ``DESC_BASE_HI``
     - RW
     - 0
     - [7:0] bits 39 to 32 of the base.
   * - 0x028
     - ``DESC_SIZE``
     - RW
     - 0
     - [3:0] log2 of the number of ring entries (0 to 12).
   * - 0x02C
     - ``DESC_PROD``
     - RW
     - 0
     - [15:0] producer index, written by software.
   * - 0x030
     - ``DESC_CONS``
     - RO
     - 0
     - [15:0] consumer index, advanced by the block.
   * - 0x040
     - ``RPT_BASE_LO``
     - RW
     - 0
     - [31:10] bits 31 to 10 of the report ring base.
   * - 0x044
     - ``RPT_BASE_HI``
     - RW
     - 0
     - [7:0] bits 39 to 32.
   * - 0x048
     - ``RPT_SIZE``
     - RW
     - 0
     - [3:0] log2 of the number of record slots (0 to 12).
   * - 0x04C
     - ``RPT_PROD``
     - RO
     - 0
     - [15:0] producer index, advanced by the block.
   * - 0x050
     - ``RPT_CONS``
     - RW
     - 0
     - [15:0] consumer index, written by software.
   * - 0x060
     - ``ALPHA``
     - RW
     - 0x0300
     - [15:0] staged noise-exclusion factor α, unsigned, 8 fraction bits.
   * - 0x064
     - ``BETA``
     - RW
     - 0x0A00
     - [15:0] staged detection threshold β, unsigned, 8 fraction bits.
   * - 0x068
     - ``LIMIT_SHORT``
     - RW
     - 24576
     - [19:0] staged latency limit in clocks for short formats.
   * - 0x06C
     - ``LIMIT_LONG``
     - RW
     - 73728
     - [19:0] staged latency limit in clocks for long formats.
   * - 0x070
     - ``TIMING_OFFSET``
     - RW
     - 0
     - [17:0] staged timing offset in samples, two's complement.
   * - 0x074
     - ``FABRIC_ALLOW``
     - RW
     - 4096
     - [15:0] staged fabric allowance in clocks.
   * - 0x078
     - ``GAMMA``
     - RW
     - 0x006400
     - [23:0] staged cancellation level γ, unsigned, 8 fraction bits. A
       preamble is cancelled only when its peak is at least γ times the
       noise floor of its own profile, which its own sidelobes raise, so a
       preamble reaches about 33 dB over that floor at L_RA = 139 however
       strong it is. Useful values lie between β and about 30 dB.
   * - 0x080 to 0x098
     - ``ACT_*``
     - RO
     - as staged
     - Active copies of the seven staged registers, same order and layout.
   * - 0x0A0
     - ``CNT_ACCEPT``
     - RO
     - 0
     - Descriptors accepted.
   * - 0x0A4
     - ``CNT_REJECT``
     - RO
     - 0
     - Descriptors rejected.
   * - 0x0A8
     - ``CNT_RECORD``
     - RO
     - 0
     - Records written, error records included.
   * - 0x0AC
     - ``CNT_DROP``
     - RO
     - 0
     - Occasions whose results were dropped.
   * - 0x0B0
     - ``CNT_WRITE_ERR``
     - RO
     - 0
     - Write responses other than OKAY.
   * - 0x0B4
     - ``CNT_SLIP``
     - RO
     - 0
     - Stream slips.
   * - 0x0B8
     - ``CNT_TIMEJUMP``
     - RO
     - 0
     - Time jumps.
   * - 0x0BC
     - ``CNT_STROBE_ERR``
     - RO
     - 0
     - Strobes off their period.
   * - 0x0C0 + 4s
     - ``CNT_STREAM_ERR[s]``
     - RO
     - 0
     - Gaps and overflows of stream ``s`` (s = 0 to 7).

Counters are 32 bits and wrap. ``irq`` is high while any bit of
``INT_STATUS`` is set whose ``INT_ENABLE`` bit is set.

Shadow set and commit
~~~~~~~~~~~~~~~~~~~~~

``ALPHA``, ``BETA``, ``GAMMA``, ``LIMIT_SHORT``, ``LIMIT_LONG``,
``TIMING_OFFSET`` and ``FABRIC_ALLOW`` are staged. Writing 1 to
``CTRL.COMMIT`` sets ``COMMIT_PENDING``. A commit applies at a slot start,
the first clock of the round that consumes sample 0 of the slot that a strobe
announces, 64 clocks after the clock that samples the strobe. At the first
slot start after the write, α, β and γ are copied to their active registers.
The other four are copied at the first slot start at which the block holds no
descriptor: the fetch queue is empty, admission is idle and every context is
free. That may be the same slot start. Until then ``COMMIT_HELD`` is set.
``COMMIT_PENDING`` clears when all seven are applied. A register write is
carried out in the clock after its address and data have both been taken.

An occasion takes α, β and γ from the active set at its arm point, so the
occasion's own time selects them and fabric latency does not. It takes the
timing offset, the latency limits and the fabric allowance at admission,
which is safe because those change only while no descriptor is held.

Simultaneous requests
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in one cycle
     - Outcome
   * - A write to a staged register carried out in the clock of the slot
       start that applies a commit
     - The commit copies the value held before the write.
   * - A write of ``CTRL.COMMIT`` carried out in the clock of a slot start
     - A commit pending before it applies there, and the new one at the next
       slot start.
   * - W1C of an ``INT_STATUS`` bit and a new event of that bit
     - The bit stays set.
   * - Software write of ``DESC_PROD`` and a descriptor fetch decision
     - The fetch sees the new index from the next cycle.
   * - Software write of ``RPT_CONS`` and a record completing
     - Independent. The writer compares against the new index from the next
       cycle.
   * - An arm point in the round of a slot start that changes α, β or γ
     - The occasion takes the values active before the change.
   * - ``QRESET`` and a descriptor beat arriving
     - The beat is discarded. Beats of a burst that was already issued are
       accepted and discarded.
   * - ``QRESET`` and a descriptor offered to admission but not taken
     - The descriptor is flushed, and the offer is withdrawn in the next
       cycle. A beat taken in the cycle of ``QRESET`` counts as started, so
       that descriptor is completed.

Descriptor ring
---------------

Software writes occasion descriptors into a ring of ``2^DESC_SIZE`` entries of
1,024 bytes at ``DESC_BASE``, then advances ``DESC_PROD``. Indices are 16-bit
counts that wrap, entry ``i`` sits at ``DESC_BASE + (i mod 2^DESC_SIZE) *
1024``, and the ring holds ``DESC_PROD - DESC_CONS`` descriptors (mod
2^16), which software must keep at most ``2^DESC_SIZE``. While
``CTRL.ENABLE`` is set, ``DESC_HALT`` is clear and the ring is not empty, the
block reads the next descriptor as one burst of 44 beats (``ARLEN`` = 43,
``ARSIZE`` = 4, ``INCR``) and advances ``DESC_CONS`` when its last beat has
arrived. At most two descriptor bursts are outstanding. A read response other
than OKAY discards that descriptor, halts the queue (``DESC_HALT``), sets
``INT_STATUS.DESC_ERR`` and leaves ``DESC_CONS`` pointing at the failed
descriptor. ``CTRL.QRESET`` flushes the descriptors not yet admitted, sets
``DESC_CONS`` to ``DESC_PROD`` and clears ``DESC_HALT``. A descriptor whose
beats admission has already started to take is completed.

Descriptor order must be time order: frequency occasions of one time occasion
share a descriptor, and descriptors follow the time occasions.

Descriptor format
~~~~~~~~~~~~~~~~~

Bytes 0 to 63 are the header, as sixteen little-endian 32-bit words. Bytes 64
to 191 are the root table, 64 entries of 16 bits. Bytes 192 to 703 are the
preamble table, 64 entries of 64 bits. The rest of the entry is not read.
Reserved fields must be zero and are not checked.

.. list-table::
   :header-rows: 1
   :widths: 8 12 20 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [1:0]
     - ``SCS``
     - Δf_RA: 0 = 1.25 kHz, 1 = 5 kHz, 2 = 15 kHz, 3 = 30 kHz.
   * - 0
     - [3:2]
     - ``LCODE``
     - L_RA: 0 = 139, 1 = 571, 2 = 839, 3 = 1151.
   * - 0
     - [4]
     - ``WIDE``
     - Select the wide mode of the mode table.
   * - 0
     - [6:5]
     - ``FDM_LOG2``
     - log2 of the number of frequency occasions (1, 2, 4, 8).
   * - 0
     - [11:8]
     - ``NREP``
     - Number of sequence repetitions, 1 to 12.
   * - 0
     - [14:12]
     - ``K``
     - Number of preambles of each frequency occasion to cancel before a
       second search, 0 to 4. Zero turns cancellation off.
   * - 0
     - [23:16]
     - ``SMASK``
     - Streams used, bit ``s`` for stream ``s``. Must not be zero.
   * - 1
     - [6:0]
     - ``NROOT``
     - Number of root table entries used, 1 to 64.
   * - 1
     - [14:8]
     - ``NPRE``
     - Number of preamble table entries used, 1 to 64.
   * - 1
     - [31:16]
     - ``COOKIE``
     - Software's tag, copied into every record of the descriptor.
   * - 2
     - [9:0]
     - ``SFN``
     - System frame number of the occasion.
   * - 2
     - [13:10]
     - ``SUBFRAME``
     - Subframe, 0 to 9.
   * - 2
     - [14]
     - ``NSLOT``
     - n_slot^RA, 0 or 1. Must be 0 unless Δf_RA is 30 kHz.
   * - 2
     - [19:16]
     - ``L0``
     - Starting symbol l0, 0 to 13.
   * - 2
     - [22:20]
     - ``NT``
     - Time occasion index n_t^RA within the slot, 0 to 6.
   * - 2
     - [27:24]
     - ``NDUR``
     - N_dur^RA in symbols.
   * - 3
     - [16:0]
     - ``CP``
     - Cyclic prefix length in samples at 122.88 Msps, before the 16κ
       extension.
   * - 4
     - [16:0]
     - ``NU``
     - Length of one sequence repetition in samples at 122.88 Msps.
   * - 5
     - [16:0]
     - ``GUARD``
     - Guard length in samples, informational.
   * - 6
     - [31:0]
     - ``NCO``
     - Phase increment of the mixing oscillator per input sample, in units of
       2^-32 of a cycle, two's complement. The mixer multiplies the input by
       e^(-j·2π·phase), so a positive word moves a positive frequency to DC.
   * - 7 to 10
     - 16 per occasion
     - ``BIN[f]``
     - First subcarrier of frequency occasion ``f`` (bits ``[16f+15:16f]`` of
       words 7 to 10) as a signed bin offset from DC after mixing, in units of
       Δf_RA.

Root table entry ``r`` (bits [10:0]) holds the physical root u, 1 to L_RA - 1.

Preamble table entry ``p``, 64 bits:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [5:0]
     - ``ROOT``
     - Root table slot of the preamble. Must be less than ``NROOT`` and must
       not decrease with ``p``.
   * - [18:8]
     - ``CV``
     - Cyclic shift C_v, 0 to L_RA - 1.
   * - [30:20]
     - ``NCS``
     - Window length N_cs in sequence samples, 0 to L_RA. Zero means the
       whole profile.
   * - [33:32]
     - ``NALIAS``
     - Number of alias windows, 0 to 2.
   * - [44:34]
     - ``ALIAS0``
     - Offset of the first alias window from C_v, in sequence samples.
   * - [55:45]
     - ``ALIAS1``
     - Offset of the second alias window.

Modes
~~~~~

``SCS``, ``LCODE`` and ``WIDE`` select one row of this table. Any other
combination is invalid. ``NU`` must equal the row's repetition length.

.. list-table::
   :header-rows: 1

   * - SCS
     - L_RA
     - WIDE
     - Rate (Msps)
     - Decimation
     - NU
     - FFT points
     - IFFT points
     - Class
   * - 1.25 kHz
     - 839
     - 0
     - 10.24
     - 12
     - 98,304
     - 8192
     - 1024
     - long
   * - 5 kHz
     - 839
     - 0
     - 10.24
     - 12
     - 24,576
     - 2048
     - 1024
     - long
   * - 5 kHz
     - 839
     - 1
     - 40.96
     - 3
     - 24,576
     - 8192
     - 1024
     - long
   * - 15 kHz
     - 139 or 1151
     - 0
     - 61.44
     - 2
     - 8,192
     - 4096
     - 256 or 2048
     - short
   * - 15 kHz
     - 1151
     - 1
     - 122.88
     - 1
     - 8,192
     - 8192
     - 2048
     - short
   * - 30 kHz
     - 139 or 571
     - 0
     - 61.44
     - 2
     - 4,096
     - 2048
     - 256 or 1024
     - short
   * - 30 kHz
     - 571
     - 1
     - 122.88
     - 1
     - 4,096
     - 4096
     - 1024
     - short

Occasion timing
~~~~~~~~~~~~~~~

The reference numerology μ is 0 for Δf_RA of 1.25, 5 and 15 kHz and 1 for
30 kHz. With N_u^μ = 8192·2^-μ samples and N_CP^μ = 576·2^-μ samples, symbol
``l`` of a subframe starts at

    t_sym(l) = l·(N_u^μ + N_CP^μ) + 64·e(l)

samples after the subframe start, where e(l) is the number of symbols l' < l
with l' = 0 or l' = 7·2^μ (the 16κ extension at every 0.5 ms boundary). The
occasion's symbol is l = L0 + NT·NDUR + 14·NSLOT, which must be below 14·2^μ
("5G/NR - Initial Access/RACH", the random access configuration rows and
their l derivation). The nominal start in the subframe is t_0 = t_sym(l).

For the short formats (15 and 30 kHz), the prefix is extended by 64·n
samples, where n counts the 0.5 ms instants 0, 61,440 and 122,880 samples
that lie in the closed interval [t_0, t_0 + CP + NREP·NU]. The interval
covers every repetition. The long formats take CP as it is. With the
extended prefix CP', and the frame position of the subframe,

    seq_start = frame_start(SFN) + 122,880·SUBFRAME + t_0 + CP' + TIMING_OFFSET

    last = seq_start + NREP·NU - 1

    arm = seq_start - A

where A, the arm lead, is 256 samples for decimation 1 and 2 and 2,048
samples for decimation 3 and 12. A new occasion's oscillator word,
decimation mode and sample grid take effect at its arm point. The oscillator
phase is zero at ``seq_start``, and the decimated grid has an output sample
at ``seq_start``. The kept samples are the NREP·NU input samples from
``seq_start`` on, which after decimation are NREP blocks of the FFT size.

Admission
~~~~~~~~~

Admission checks each descriptor in order, from the descriptor and the values
taken at admission alone. A rejected descriptor yields one error record for
each frequency occasion (every value of ``FDM_LOG2`` is usable). The first failing check in this order gives the
reason:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reason (code)
     - Condition
   * - ``INVALID`` (1)
     - A mode outside the table, ``NU`` not the row's length, ``NREP`` outside
       1 to 12, an empty ``SMASK``, ``NROOT`` or ``NPRE`` outside 1 to 64,
       ``NSLOT`` set with μ = 0, ``L0`` above 13, l at or beyond 14·2^μ,
       ``SUBFRAME`` above 9, two frequency occasions below
       2^``FDM_LOG2`` that share a bin (occasion f occupies ``BIN[f]`` to
       ``BIN[f]`` + L_RA - 1, ``BIN`` taken as a signed 16-bit value), a root
       u of 0 or at least L_RA, a preamble whose
       root slot is not less than ``NROOT`` or is below the previous
       preamble's, ``CV`` at least L_RA, ``NCS`` above L_RA, ``NALIAS``
       above 2, an alias offset among the first ``NALIAS`` at least L_RA,
       or ``K`` above 4.
   * - ``REGION`` (2)
     - An occupied bin b (``BIN[f]`` to ``BIN[f]`` + L_RA - 1, for every
       frequency occasion) with |b| above the region limit: 870, 1,740 or
       3,481 bins for FFT sizes 2048, 4096 and 8192 (85% of the output
       Nyquist frequency, rounded down).
   * - ``LATE`` (3)
     - The arm point is not at least 64 samples after the current count when
       the descriptor is checked, or it passes while admission waits for a
       free context or for space in the token queue, or the counter is not locked, or the frame difference
       is 512 or more. The frame difference d is ``SFN`` minus the SFN label
       of the count, modulo 1,024. For d below 512, frame_start(SFN) is d
       frames of 1,228,800 samples after the start of the count's current
       frame.
   * - ``ORDER`` (4)
     - The arm point is earlier than the ``ORDER`` reference. The reference
       is the end of the last accepted occasion, which is its last kept
       sample plus its filter support (128 samples for decimation 1 and 2,
       1,024 for decimation 3 and 12) plus one. A time jump replaces it by
       the end of the latest armed occasion (see `Sample streams and slot
       timing`_). A reference that the count has passed rejects nothing,
       however long ago it was set, because it is held at the count from
       then on. With no such occasion since reset the reference is the
       count.
   * - ``BUDGET`` (5)
     - The latency bound of :doc:`timing` exceeds the limit of the
       occasion's class (``LIMIT_SHORT`` or ``LIMIT_LONG``), or a spectrum
       store half that the occasion needs is released too late for its
       first spectrum (:doc:`timing`, Spectrum store halves).

An accepted descriptor takes one of sixteen occasion contexts. Admission waits
for a free context and for space in the record order queue, holding the
descriptor in the fetch queue meanwhile.

Report ring
-----------

The block writes records into a ring of ``2^RPT_SIZE`` slots of 1,024 bytes
at ``RPT_BASE``. Slot ``i`` is at ``RPT_BASE + (i mod 2^RPT_SIZE) * 1024``. A
record is written as one burst of 34 beats (``AWLEN`` = 33, ``AWSIZE`` = 4,
``INCR``, all strobes set). The block advances ``RPT_PROD`` by one when every
beat of the record has been acknowledged and then sets
``INT_STATUS.RECORD``. A write response other than OKAY counts in
``CNT_WRITE_ERR`` and sets ``INT_STATUS.WRITE_ERR``, and the record counts as
written. When ``RPT_PROD - RPT_CONS`` equals the ring size the block waits
and sets ``STATUS.RPT_WAIT``. At most two record bursts are outstanding.

Records leave in descriptor order and, within a descriptor, in frequency
occasion order. Every descriptor gives exactly one record per frequency
occasion, whether it was accepted, rejected, damaged or dropped.

Record format
~~~~~~~~~~~~~

Bytes 0 to 31 are the header, eight little-endian words. Bytes 32 to 543 hold
64 preamble entries of 8 bytes. Error records carry zero noise, zero
exponents and zero entries.

.. list-table::
   :header-rows: 1
   :widths: 8 12 18 62

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [3:0]
     - ``STATUS``
     - 0 = valid report, 1 = error record.
   * - 0
     - [7:4]
     - ``REASON``
     - 0 for a valid report, else the reason code: 1 ``INVALID``, 2
       ``REGION``, 3 ``LATE``, 4 ``ORDER``, 5 ``BUDGET``, 6 ``DROPPED``, 7
       ``STREAM``, 8 ``TIMEJUMP``.
   * - 0
     - [10:8]
     - ``FO``
     - Frequency occasion index.
   * - 0
     - [13:12]
     - ``FDM_LOG2``
     - As in the descriptor.
   * - 0
     - [22:16]
     - ``NDET``
     - Number of entries with ``DET`` set.
   * - 1
     - [15:0]
     - ``COOKIE``
     - From the descriptor.
   * - 1
     - [31:16]
     - ``DINDEX``
     - Descriptor ring index.
   * - 2
     - [9:0]
     - ``SFN``
     - From the descriptor.
   * - 2
     - [13:10]
     - ``SUBFRAME``
     - From the descriptor.
   * - 2
     - [14]
     - ``NSLOT``
     - From the descriptor.
   * - 2
     - [20:16]
     - ``LSYM``
     - The occasion's symbol l. Zero if the descriptor was invalid.
   * - 2
     - [26:24]
     - ``NT``
     - From the descriptor.
   * - 3
     - [7:0]
     - ``SMASK``
     - From the descriptor.
   * - 4
     - [31:0]
     - ``NOISE``
     - Noise floor mantissa of the frequency occasion.
   * - 5
     - [7:0]
     - ``EXP``
     - Power exponent e, two's complement: a power field P stands for P·2^e
       in the units of :doc:`arithmetic`.
   * - 6
     - [31:0]
     - ``NOISE1``
     - With ``K`` above zero, the noise floor mantissa of the first search.
       Zero otherwise.
   * - 7
     - [7:0]
     - ``EXP1``
     - With ``K`` above zero, the power exponent of the first search, which
       applies to ``NOISE1`` and to the ``POWER`` of every entry with
       ``CANCELLED`` set. Zero otherwise.

Preamble entry ``p`` (bytes 32 + 8p to 39 + 8p):

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``DET``
     - Preamble detected.
   * - [1]
     - ``CANCELLED``
     - The preamble was cancelled after the first search, and the entry is
       the first search's. Only with ``K`` above zero.
   * - [31:8]
     - ``DELAY``
     - Delay estimate in 1/16 of a sample at 122.88 Msps, zero when not
       detected.
   * - [63:32]
     - ``POWER``
     - Peak power mantissa, zero when not detected.

Entries ``p`` at or above ``NPRE`` are zero.

Successive cancellation
~~~~~~~~~~~~~~~~~~~~~~~

A strong preamble leaks into every profile of its frequency occasion, into
the other roots at about 1/L of its power a bin, and around its own peak
through its fractional delay and further paths. With ``K`` above zero an
occasion is searched twice, and the K strongest preambles of each frequency
occasion are subtracted from the stored spectra between the two searches.
The occasion runs four phases in this order:

1. First search. Every stream and every profile, as for ``K`` = 0. Its
   decisions are kept, not reported.
2. Selection. For each frequency occasion, the K strongest detections that
   were found in their main window and whose power is at least γ times the
   noise floor of their own profile. Ties go to the lower preamble index.
3. Cancellation. For each frequency occasion and each stream of ``SMASK``,
   the channel of every selected preamble is estimated at its first-search
   delay, in order from the strongest, each on what the earlier ones left,
   and the preamble is subtracted from the stored spectrum. The
   normalisation shift of every (frequency occasion, stream) is formed again
   from the residual.
4. Second search. Every stream and every profile again, on the residual. A
   second-search peak in the main lobe of a cancelled peak, or under its
   leakage mask, is no detection.

The record is built after the second search. Entry p is the first-search
entry with ``CANCELLED`` set if p was selected, and the second-search entry
otherwise, so a first-search detection that was only leakage of a cancelled
preamble is not reported. ``NOISE`` and ``EXP`` are the second search's,
``NOISE1`` and ``EXP1`` the first search's. Every phase takes a number of
clocks that follows from the descriptor alone, whether or not a preamble is
selected, so record times do not depend on the data (:doc:`timing`).
Occasions pass the correlator and the detector in order, with an occasion's
second search before the next occasion's first search. The arithmetic is
given in :doc:`arithmetic`, section Successive cancellation.

A damaged occasion runs all four phases and gets error records. The results
of an occasion arrive at the report buffer after its second search, and the
drop rule of `Errors`_ applies at that point. A dropped occasion, a soft reset
and ``rst_n`` behave as for ``K`` = 0, and ``K`` may
change from one descriptor to the next like any other field. Only the
strongest path of a selected preamble is cancelled. Its other paths, a
frequency offset and its alias peaks stay in the residual, and they are
held off only as far as the main lobe and the leakage mask of the cancelled
peak reach.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Rejected descriptor
     - Error records with the reason of `Admission`_, ``CNT_REJECT`` and
       ``INT_STATUS.REJECT``.
   * - Stream damage during an occasion's window
     - The occasion runs through the pipeline as usual and is reported with
       error records of reason ``STREAM``. Its context is freed only after its
       processing has finished and its records are acknowledged.
   * - Time jump
     - Accepted occasions not yet armed get error records of reason
       ``TIMEJUMP``.
   * - Report buffer full when an occasion's results arrive
     - The results are discarded, ``CNT_DROP`` and ``INT_STATUS.DROP``
       count it, and the occasion later gets one error record per frequency
       occasion with reason ``DROPPED``, even if it was also damaged.
   * - Descriptor read error
     - See `Descriptor ring`_.
   * - Record write error
     - See `Report ring`_.

Soft reset
----------

Writing 1 to ``CTRL.SOFT_RESET`` stops the fetching and admission of
descriptors and the start of new record bursts. Bursts already addressed are
completed and their responses taken. The block then resets everything but the
registers, sets ``STATUS.IDLE`` and holds that state while the bit is 1.
``s_axis_rx_tready`` is low from the write until the bit is cleared. On
entering the reset the block sets ``DESC_PROD``, ``DESC_CONS``, ``RPT_PROD``
and ``RPT_CONS`` to zero and frees every context without writing records.
Writing 0 releases the reset in the next cycle and clears ``STATUS.IDLE``.
Staged and active settings, interrupt enables and counters survive. The
soft reset also unlocks the counter, so ``LOCKED`` stays clear until the
first strobe after the release has realigned it, and it clears
``DESC_HALT``.

``rst_n`` resets everything, registers included. A register access in the
first cycle after either reset ends is served normally.
