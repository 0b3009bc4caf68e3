Design
======

The block is a time-triggered front end followed by a data-paced back end.
Software's descriptors enter through the descriptor queue and admission, which
allocates one of sixteen occasion contexts and issues an order token to the
report writer. Samples enter through the stream ingest, are mixed to DC and
decimated, stripped of their prefix and summed over repetitions into the input
ring, and transformed by the forward FFT. The correlation path keeps each
frequency occasion's bins, correlates them with every root sequence and sums
the power delay profiles over streams. The detector searches each profile and
hands its decisions to the report writer, which writes one record per
frequency occasion in descriptor order.

::

  s_axis_rx ─► ingest ─► band extract ─► cp window ─► FFT ─► corr path ─► detector ─► report writer ─► m_axi (W)
  slot strobe ─► slot timer ──┘  (arm)      (input ring)      (spectrum store, correlator,   ▲
                    ▲                                           combiner, profile buffer)     │ tokens
  m_axi (R) ─► descriptor fetch ─► admission ─► context table (read by tag) ──────────────────┘
  s_axil ─► CSR (shadow set, counters, interrupts, soft reset)

Every unit takes its per-occasion parameters from the context table by the tag
that travels with the data, so back-to-back occasions with different
descriptors do not disturb each other.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``ipr_csr``
     - AXI4-Lite registers, shadow set, counters, interrupt, soft reset
       sequence.
   * - ``ipr_desc_fetch``
     - Descriptor ring reads over the AXI4 read channels, descriptor queue.
   * - ``ipr_admission``
     - Field, region, timing, order and budget checks, context allocation,
       order tokens, the arm queue.
   * - ``ipr_ctx_table``
     - Sixteen occasion contexts: header registers, root and preamble tables
       in RAM, done and bad state.
   * - ``ipr_slot_timer``
     - Sample counter, strobe checks, arming and cancelling of occasions.
   * - ``ipr_stream_ingest``
     - Eight elastic buffers, time-triggered rounds, gap, overflow and slip
       detection.
   * - ``ipr_band_extract``
     - Oscillator mixing and decimation for each stream, kept-sample
       selection.
   * - ``ipr_cp_window``
     - Repetition combining in the input ring, FFT jobs.
   * - ``ipr_fft``, ``ipr_fft_core``
     - Streaming block-floating-point transform, four points a clock.
   * - ``ipr_corr_path``
     - Subcarrier extraction (``ipr_sc_extract``), spectrum store,
       correlator with the inverse transform (``ipr_correlator``),
       combiner (``ipr_combiner``) and profile buffer.
   * - ``ipr_root_gen``
     - Frequency-domain Zadoff-Chu sequences, four values a clock.
   * - ``ipr_detector``
     - Noise floor, window search, decision, delay interpolation.
   * - ``ipr_report_writer``
     - Report buffer, records over the AXI4 write channels.
   * - ``ipr_ram_sp``, ``ipr_ram_dp``
     - One-port and one-read-one-write RAM wrappers.

Internal interfaces
-------------------

Field positions of the context header, the order token and the shadow set are
defined in ``rtl/ipr_defs.vh``. So are the widths of the quantities that
cross a unit boundary (frequency occasion, root slot, preamble count,
window count, noise levels and sums, delay and the others), which every port
and register that carries one of them takes by name. Literal widths are left
only for quantities local to one module, such as counters, pipeline indices,
lane flags and selects, and in the generated constant tables.

Context read ports
~~~~~~~~~~~~~~~~~~

The context table has five read ports (band extraction, CP window,
subcarrier extraction, correlator, detector), each carrying only the header
fields of its reader (:doc:`units/ctrl`). A tag presented in one cycle
returns those fields in the next, and the detector's port also returns the
arm-time copy of α and β. A read of a context allocated in the same cycle
returns the new header. Reading a free context returns stale data. The ports
carry no valid flag, so the units read only the tags they were handed.

Time base
~~~~~~~~~

``tm_round`` is high in the first cycle of every four-cycle round and
``tm_phase`` counts the cycles of the round. ``tm_count`` is the count of the
samples consumed in the current round. ``tm_sfn``, ``tm_slot``,
``tm_sample`` (0 to 61,439) and ``tm_fsample`` (sample in the frame) belong
to the same count. ``tm_strobe`` is a one-cycle pulse for every accepted slot
strobe, ``tm_jump`` a pulse for a strobe whose SFN and slot were not
expected. ``tm_count`` runs on through a time jump, and only ``tm_sfn``,
``tm_slot``, ``tm_sample`` and ``tm_fsample`` are realigned. The new labels are
valid in the cycle of ``tm_jump``.

Arm queue
~~~~~~~~~

Admission pushes the tag and arm time of every accepted occasion, in order.
The slot timer raises ``arm_fire`` with the tag in the first cycle of the
round whose count equals the arm time. An entry whose arm time has passed
when it reaches the head, and every entry present at a time jump, is
cancelled with ``cancel_valid``, which marks the context done and bad with
the given reason.

Ingest lanes
~~~~~~~~~~~~

In cycle ``p`` of a round (``ing_phase`` = p), lane 0 carries stream 2p and
lane 1 stream 2p + 1, both of the sample count ``ing_time``. I sits in the low
16 bits of a lane and Q in the high 16. ``ing_bad`` flags a sample of a
damaged stream, whose data is zero.

Decimated samples
~~~~~~~~~~~~~~~~~

Band extraction emits only the kept samples of the armed occasion. Lane k
(k = 0, 1) carries ``bx_stream[3k+2:3k]``, ``bx_data[32k+31:32k]`` (I low, Q
high, 16 bits each) and ``bx_index[20k+19:20k]``, the kept-sample index at
the output rate (0 to NREP·N_FFT - 1). For every index each stream of the
occasion's mask appears exactly once, streams of one index in increasing
order. The two lanes of one cycle carry different streams. ``bx_tag`` is the occasion's tag.

Transform jobs
~~~~~~~~~~~~~~

``fin_*`` carries one job per (occasion, stream) with a valid/ready handshake,
N/4 beats of four points, point j of a beat in ``fin_data[36j+35:36j]`` (I in
the low 18 bits, Q in the high 18), in natural order, ``fin_first`` on the
first beat and ``fin_last`` on the last. Tag, stream, size and exponent are
held for the whole job. The point stands for its value times 2^fin_exp.

``fout_*`` carries the spectrum with the same layout in the transform's
native order, ``fout_bin[13j+12:13j]`` giving the bin of point j, and no
back-pressure. ``fout_exp`` holds for the whole job.

Root sequences
~~~~~~~~~~~~~~

A request names the tag, the root slot and the length code. The generator
reads the root from the context's root table and answers with ceil(L/4)
beats, point j of beat b being X_u[4b + j] in ``out_data[32j+31:32j]`` (I low,
Q high), zero for 4b + j >= L, and ``out_last`` on the last beat. It may stall
on ``out_ready``.

Profiles
~~~~~~~~

The correlation path announces each finished profile with ``pf_valid``: its
tag, frequency occasion, root slot, base word address in the profile buffer,
size, exponent and first-pass sum, and ``pf_last`` for the occasion's last
profile. Profiles of an occasion are announced with the frequency occasion
outermost and the root inner. The detector reads words ``pf_base`` to
``pf_base + M/4 - 1`` with ``pb_rd_en`` and ``pb_rd_addr``, M being the
inverse transform size. Word w returns the bins w, w + M/4, w + M/2 and
w + 3M/4 (bin q·M/4 + w in bits ``[32q+31:32q]``) two cycles later, which is
the order in which the inverse transform delivers them. ``pb_rd_data`` is
valid in that cycle only. Reads in consecutive cycles go to the next word of
the profile or, after its last word, to word 0 of a new profile. Gaps
between reads are allowed, but a read is never repeated, because the final
profiles are one-port banks that the reads share with the final writes,
which come at most one a cycle in transform order.
``pb_rd_addr`` is 12 bits wide and addresses below 2,048 hold the final
profiles. The
detector pulses ``pf_done`` once per announced profile, in order, when it no
longer reads it, and the storage may be reused after that.

Detector results
~~~~~~~~~~~~~~~~

For every frequency occasion the detector emits ``dr_valid`` once for each
preamble 0 to NPRE - 1 in order, then ``dr_fo_valid`` with the noise floor
and the exponent. After the last frequency occasion it pulses
``dr_occ_done``, which also marks the context done. There is no back-pressure.

Order tokens
~~~~~~~~~~~~

Admission pushes one token per descriptor, accepted or not. Admission raises ``tok_valid`` only in a cycle in which ``tok_ready`` is
high, and ``arm_valid`` with it, so both sinks must drive ready without
waiting for valid. The report writer
takes the head token, waits until its context is done if it was accepted,
writes one record per frequency occasion from the token and the buffered
results, and frees the context when every record is acknowledged.

Memories
--------

Every RAM is an ``ipr_ram_sp`` (one port) or ``ipr_ram_dp`` (one read and one
write port) wrapper. Arrays over 4,096 bits map onto the PDK's fakeram and
fakeregfile macros when the design is built with ``IPR_MACROS`` defined, and
smaller arrays stay in flip-flops. The unit chapters give each store's bank
map and why it is free of conflicts.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Store
     - Organisation
     - Users
   * - Input ring
     - Per stream three one-port banks of 1,024 x 160 bits (eight samples of
       s20 I and Q a word), 12,288 samples a stream.
     - Repetition sums (read-add-write) and transform reads, on different
       banks (:doc:`units/fft`).
   * - Transform delay lines
     - One-read-one-write wrappers inside each delay-feedback stage.
     - Read and written every clock.
   * - Spectrum store
     - 64 one-port banks of 844 x 36 bits, banked by stream with a rotating
       sub-bank, two halves.
     - Extraction writes four bins of four quarters, the correlator reads
       four consecutive elements (:doc:`units/corr`).
   * - Profile buffer
     - Two one-read-one-write arrays of 2,048 words of four u32 bins: one for
       running sums, one for final profiles.
     - Combiner read-modify-write on the first, detector reads on the second,
       so they never share a port.
   * - Context tables
     - Header fields in registers, root table (1,024 x 16) and preamble
       table (1,024 x 64) in one-read-one-write wrappers.
     - Admission writes, a read port for each reader.
   * - Report buffer
     - One row-pair array of 512 beats of 128 bits, an even and an odd
       preamble entry a beat.
     - Detector results in, record beats out (:doc:`units/ctrl`).

The profile buffer differs from a two-halves layout on purpose: profiles are
announced during the last stream, so the detector would read a half that the
combiner is still writing. Keeping the final profiles in their own array
removes that conflict.
