Control units
=============

The control path contains the register block (``ipr_csr``), the descriptor
fetch (``ipr_desc_fetch``), the context table (``ipr_ctx_table``) and the
report writer (``ipr_report_writer``). The fetch and the writer share a small
register FIFO (``ipr_fifo``, first word fall-through, power-of-two depth).
The fetch, the context table and the writer are reset by ``core_rst_n``, and
the register block by ``rst_n`` only.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Store
     - Size
     - Implementation
   * - Descriptor FIFO
     - 128 beats of 128 bits
     - ``ipr_ram_dp``
   * - Descriptor output FIFO
     - 4 beats
     - ``ipr_fifo``
   * - Context headers
     - 16 x 213 bits
     - Registers, one read port per reader
   * - Root table
     - 1024 x 16 bits
     - ``ipr_ram_pair``, 512 rows of two entries, read latency 2
   * - Preamble table
     - 1024 x 64 bits
     - ``ipr_ram_pair``, 512 rows of two entries, read latency 3
   * - Token queue
     - 32 tokens
     - registers
   * - Report buffer
     - 16 record slots of 32 beats of 128 bits
     - ``ipr_ram_pair``, 256 rows of two beats
   * - Record output FIFO
     - 4 beats
     - ``ipr_fifo``

Register block
--------------

A write is carried out in the cycle after both its address and its data have
been taken, and its response is raised in the same cycle. Address and data
are each taken at once when no write is open. A read returns the register
values of the cycle after its address was taken. One read and one write are
open at a time and do not wait for each other.

``irq`` follows ``|(INT_STATUS & INT_ENABLE)`` with one cycle of delay.
``CNT_SLIP`` adds the number of streams that slipped in a cycle, one cycle
after the slips, because several streams can slip together. Every other
counter adds one in the cycle after its event.

A commit applies on ``tm_strobe``, which the slot timer asserts in the
first clock of the round that consumes sample 0 of an announced slot, 64
clocks after the strobe is sampled. ``GAMMA`` is staged and applied with
``ALPHA`` and ``BETA``, so a commit copies all three at its first slot start
and the other four staged registers when the block holds no descriptor.

A commit that was pending before a slot start applies there even when
software writes ``COMMIT`` again in the same cycle. The new write keeps the
commit pending for the next slot start, which copies the staged values once
more. ``DESC_SIZE`` and ``RPT_SIZE`` keep the value written, and
values above 12 are not clipped.

The soft reset is entered in the first cycle in which ``SOFT_RESET`` is set
and ``axi_idle`` is high. In that cycle ``core_rst_n`` goes low, ``IDLE`` is
set and ``DESC_PROD`` and ``RPT_CONS`` are cleared. A write that clears
``SOFT_RESET`` in the same cycle wins, and the reset is not entered.

Descriptor fetch
----------------

A burst is requested only when the FIFO can take all 44 of its beats in
addition to the space already reserved, so ``m_axi_rready`` stays high from
the first cycle after reset. Beats are written as they arrive, and a
descriptor becomes visible to admission only when its last beat has arrived
without error. ``DESC_CONS`` advances in the cycle after that beat. The FIFO
holds two whole descriptors plus 40 beats, and its output stage holds four
beats. A third request is therefore issued once four beats of the first
descriptor have moved to the output stage, which can happen before admission
takes any of them. The FIFO then holds three descriptors, one of them partly
read.

A read error discards the beats of the failed descriptor, marks every
outstanding burst for discarding, sets ``DESC_HALT`` and pulses
``ev_desc_err`` once. Beats of marked bursts are accepted and dropped. An
error beat also blocks the request that would otherwise be raised in the
cycle after it, so no request follows a taken error beat until the halt is
cleared.

``cfg_qreset`` marks every outstanding burst for discarding, sets the
consumer index to the producer index and clears the halt. Only the
descriptor that admission has opened is completed, which is the one of which
at least one beat has been taken, counting a beat taken in the cycle of the
reset. Its beats still in the FIFO memory are kept, and everything else in
the memory is freed. Beats of unopened descriptors that are already in the
output stage are counted and removed there without being offered. For this
reason ``desc_valid`` can fall in the cycle after the reset while its beat
was not taken, and admission must not expect an offered first beat to stay
across a queue reset.

``fetch_idle`` is high when the consumer index equals the producer index, no
burst is open and the FIFO and its output stage are empty. ``axi_idle`` is
high when no burst is requested or open.

Context table
-------------

``free_tag`` offers the lowest free context and ``free_valid`` is high from
the first cycle after reset. Admission may allocate any free context, not
only the one offered. A context released in a cycle is offered from the next
cycle, and a context allocated in the same cycle as another is released is
busy from the next cycle. ``all_free`` follows the same timing.

When a cancel and a stream mark name the same context in one cycle, the
cancel's reason is kept. Once a context is bad, later marks keep the first
reason. Allocation and release clear the done, bad and reason state.

The root and preamble tables are addressed by ``{tag, slot}``. Entries are
written in runs from slot 0, and ``rt_flush`` or ``pt_flush`` follows the
last write of an odd count alone. A word must not be written or flushed
while a read of it is in flight. Root reads must be at least two clocks
apart, while preamble reads may come every clock in ascending runs from any
slot.

The table keeps only the header fields that some reader takes, 213 of the
376 bits, in one register array that every allocation writes. Each reader has
a read port of its own that returns its fields one cycle after the tag. A
read of the context that is allocated in the same cycle returns the new
header. α, β and γ are copied from ``shadow_act`` by ``arm_fire`` into
registers (``IPR_AX_*``) and are read through the detector's port only, where
an arm in the cycle of the read returns the old values. ``K``, ``HALF`` and
``DOUBLE`` come from admission with the rest of the header. The field positions of every port are
defined in ``rtl/ipr_defs.vh``, and the top places each port back at the
header positions of its reader, with zero in every other field.

.. list-table::
   :header-rows: 1
   :widths: 18 20 50 12

   * - Port
     - Reader
     - Fields
     - Bits
   * - ``band_rd``
     - ``ipr_band_extract``
     - ``ARM_T``, ``NCO``, ``DEC``, ``FFT_LOG2``, ``NREP``, ``SMASK``
     - 82
   * - ``window_rd``
     - ``ipr_cp_window``
     - ``FFT_LOG2``, ``NREP``, ``SMASK``
     - 16
   * - ``extract_rd``
     - ``ipr_sc_extract``
     - ``BIN0`` to ``BIN7``, ``FDM_LOG2``, ``LCODE``, ``SMASK``, ``HALF``,
       ``DOUBLE``
     - 118
   * - ``corr_rd``
     - ``ipr_correlator``
     - ``BIN0`` to ``BIN7``, ``FDM_LOG2``, ``FFT_LOG2``, ``IFFT_LOG2``,
       ``LCODE``, ``NROOT``, ``SMASK``, ``K``
     - 134
   * - ``det_rd``
     - ``ipr_detector``
     - ``DEC``, ``FFT_LOG2``, ``LCODE``, ``NPRE``, ``NROOT``, ``K``, and α,
       β and γ on ``det_rd_ax``
     - 25 + 56
   * - ``cx_rd``
     - ``ipr_canceller``
     - ``BIN0`` to ``BIN7``, ``FDM_LOG2``, ``LCODE``, ``IFFT_LOG2``,
       ``SMASK``, ``K``, ``HALF``, ``DOUBLE``, ``FFT_LOG2``
     - 129

A stream mark counts only on an armed context. Allocation clears the armed
state and an occasion is armed long after its allocation, so a slip mark
that band extraction raises from a header read in the cycle of an allocation
or later is dropped.

Report writer
-------------

The writer is built from three stages under ``ipr_report_writer``, which
holds no logic of its own beyond the constant fields of the write address.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``ipr_rw_queue``
     - Token queue with its drop marks, head token and record preparation.
   * - ``ipr_rw_store``
     - Registered detector results, occasion state by tag, slot credit and
       free list, the report buffer and the context releases.
   * - ``ipr_rw_issue``
     - Record launch and ring check, burst and response tracking, beat
       generator and write FIFO.

Tokens enter a 32-entry queue (``TOK_LOG2`` = 5, which only the formal
harness changes). The head token is examined in order:

#. A rejected token gives error records with the token's reason.
#. An accepted token whose occasion was dropped gives error records with
   reason ``DROPPED``, without waiting for the context.
#. Any other accepted token waits until the context is done. It then gives
   error records with the context's reason if the context is bad, and valid
   reports from the buffer if not.

Every token gives ``2^FDM_LOG2`` records, whatever its reason, because every
value of the field is usable. Records leave strictly in token order and, for
one token, in frequency occasion order. A dropped occasion that was also
damaged reports ``DROPPED``, because its context may already be free when its
token reaches the head.

Report buffer
~~~~~~~~~~~~~

The buffer is organised as 16 record slots of 32 beats, a beat holding the
entries of an even preamble and the next odd one. It is one ``ipr_ram_pair``
of 512 beats, two beats a row of the one-port array. The entry of an even
preamble waits in a register and the beat is written with the odd entry, so
at most one beat is written every second clock. The count of results, the
count of detections, both noise values and both exponents of a slot are kept
in registers.

An entry takes ``CANCELLED`` (bit 1) from ``dr_cancel`` of its result, and
only when ``dr_detect`` is set, because a cancelled preamble is always a
detection of the first search. ``dr_noise1`` and ``dr_exp1`` are taken with
``dr_fo_valid`` and go to header words 6 and 7. With ``K`` = 0 the detector
drives all three low, so the records are those of ``K`` = 0 in every bit.
Error records carry zero in words 4 to 7.

The end of a frequency occasion (``dr_fo_valid``) writes a waiting even
entry with a zero odd entry. Two clocks later it flushes a row that holds
only its first beat, so the next frequency occasion starts a new row. Record
generation reads the beats of a slot in order. The buffer answers two clocks
after a read and holds the data until the next read returns, so each read is
issued one beat ahead and a record keeps the timing of a buffer with a read
latency of one clock.

The first result of an occasion (frequency occasion 0, preamble 0) reserves
``2^FDM_LOG2`` slots against a credit counter. If the credit is too small the
occasion is dropped, its results are discarded and ``ev_drop`` pulses two
cycles after the result. A slot is taken from a free list at preamble 0 of
each frequency occasion. It is returned, and the credit of a reserved but
unused slot is given back, when the record has been read from the buffer.

The drop mark is kept with the token's queue position, not with the tag. A
dropped occasion's context is released as soon as it is done, and its tag can
then be reused by a newer occasion whose token is queued behind the dropped
one.

The writer expects the results of a frequency occasion in preamble order from
preamble 0, its ``dr_fo_valid`` after its own results and before the first
result of the next, and ``dr_occ_done`` after the last ``dr_fo_valid``.

Record timing
~~~~~~~~~~~~~

A record is prepared while the previous one is sent and launches when the
ring has room (``RPT_PROD`` plus the open records less ``RPT_CONS`` below the
ring size), fewer than two records are open, no soft stop is requested and
the previous record's beats have been generated. Its address and its 34 data
beats then leave independently, with one idle cycle between records.
``RPT_PROD``, ``ev_record`` and ``ev_write_err`` change in the cycle after the
write response. The context is released in the same cycle for the last record
of an accepted token. An early release of a dropped occasion waits one cycle
when it coincides with such a release. The ring check is registered, so
``st_wait`` rises two cycles after a prepared record finds the ring full.

Unit tests
----------

Every test runs from a random register state, applies a reset in the middle
of traffic and makes an access in the first cycle after each reset. The
register tests read ``GAMMA`` in the first cycle after the second reset.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Scenario
   * - ``csr_regs``
     - Random reads and writes with random strobes, unmapped and read-only
       addresses, and events on every counter and interrupt bit.
   * - ``csr_commit``
     - Frequent commits, staged writes and strobes with a random
       ``commit_idle``. It must apply a new γ at least once and see a write
       of ``GAMMA`` in the cycle of an applying strobe, which keeps the old
       value for that strobe.
   * - ``csr_soft_reset``
     - Frequent soft reset entries and exits with a random ``axi_idle``.
   * - ``ctx_lifecycle``
     - Random allocation, release, marks, arming and table traffic against a
       behavioural model, including allocation and release in one cycle.
   * - ``fetch_flow``
     - Random read latency, data and descriptor back-pressure, ring sizes and
       soft stops.
   * - ``fetch_err``
     - Directed cases first: a read error in the cycle in which the next
       request is decided, and a queue reset at each of the first cycles
       after a descriptor has arrived, with admission ready or not. Then
       random read errors, queue resets and a reset in the middle of a burst.
   * - ``rw_flow``
     - Random tokens and results, a slow report ring, write back-pressure,
       write errors, damaged and cancelled occasions and soft stops. Half of
       the occasions carry first-search noise and exponents and cancelled
       entries, and the result inputs carry random values in the cycles
       without their valid.
   * - ``rw_drop``
     - Results faster than the records, so occasions are dropped and their
       tags reused behind the dropped tokens.
