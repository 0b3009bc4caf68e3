Verification
============

Formal proofs
-------------

The control invariants of the FIFO, the context table, the arm queue,
admission's queue of ends, the descriptor fetch and the report writer are
checked with SymbiYosys.
``make formal`` runs every ``.sby`` job under ``dv/formal/`` through
``scripts/run_formal.sh`` and ends with ``N passed, N failed``. A job passes
only when every task of it reports PASS, so an undecided induction, an
unreached cover point, an error or a time-out counts as a failure. The tasks
of a job run in parallel, each in a work folder of its own
(``build/formal/<job>.tasks/<task>.work``) with its own status database.
Tasks that shared the database of their job were seen to fail at random
with a disk I/O error from it while the others started. Logs and traces are
placed in ``build/formal/``.
``BUILD_DIR`` must be an absolute path when it is set, because the jobs run
from their own folders.

Each unit is instantiated in a harness (``dv/formal/<unit>/``) whose inputs
are free apart from the stated assumptions. The harness applies a reset in
the first cycle. The FIFO, context table, arm queue, queue of ends and
descriptor fetch harnesses allow a reset in any later cycle as well. Order is checked by
following one entry of arbitrary position, chosen by a free value held from
the first cycle, from its push to its exit. The full proofs use k-induction
with helper assertions (``hf_*``, ``hw_*``, ``he_*``, ``ho_*``, ``hr_*``,
``hc_*``) on internal pointers and storage. Most tasks use the yices solver.
The descriptor fetch and the report writer tasks other than ``progress`` use
bitwuzla, because the induction steps of the fetch and of the writer's order
proof took several times longer with yices. Traces are written by
simulating the solver's witness (``vcd_sim``), which is much faster than
reading every value back from bitwuzla. The RAM wrappers are replaced by a
model with free read data (``dv/formal/common``), so no proof depends on RAM
contents. The descriptor fetch is the exception described below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 36 14 10 12

   * - Job
     - Task
     - Checked
     - Kind
     - Depth
     - Time
   * - ``fifo``
     - ``depth4``, ``depth2``
     - Count, valid, ready and order of ``ipr_fifo``
     - k-induction
     - 8, 6
     - 1 s
   * - ``ctx_table``
     - 
     - Offer, busy, done, bad, reason and header reads of ``ipr_ctx_table``
     - k-induction
     - 6
     - 209 s
   * - ``arm_queue``
     - 
     - Order, exits, fire time and cancels of ``ipr_tm_arm_queue``
     - k-induction
     - 8
     - 5 s
   * - ``adm_ends``
     - 
     - Queue of ends of ``ipr_admission`` against the arm queue of
       ``ipr_slot_timer``
     - k-induction
     - 4
     - 8 s
   * - ``desc_fetch``
     - ``fixed``
     - Every ``df_*`` property below, ring base and size held
     - k-induction
     - 3
     - 72 s
   * - 
     - ``free``
     - Every ``df_*`` property below but ``df_ar_addr``, ring base and size
       free in every cycle
     - k-induction
     - 3
     - 
   * - 
     - ``reach``
     - Cover points ``cv_two_bursts``, ``cv_error`` (step 6), ``cv_track``,
       ``cv_flush_moving`` and ``cv_flush_offered``
     - cover
     - 70
     - 
   * - ``desc_fetch_spec``
     - ``halt``, ``flush``
     - ``df_halt_no_request`` and ``df_qreset_flush``
     - bounded
     - 20, 60
     - 67 s
   * - ``report_writer``
     - ``order``, ``release``
     - ``rw_record_order``, ``rw_record_known`` and ``rw_release_owned``,
       4-beat records, 4 tokens
     - k-induction
     - 2
     - 856 s
   * - 
     - ``full_order``, ``full_release``
     - The same, 34-beat records, 4 tokens
     - k-induction
     - 2
     - 
   * - 
     - ``full``
     - ``rw_*`` safety properties, 34-beat records, 32 tokens
     - bounded
     - 44
     - 
   * - 
     - ``progress``
     - ``rw_progress``, 4-beat records
     - bounded
     - 20
     - 
   * - 
     - ``control``
     - ``rw_beats``, ``rw_prod``, ``rw_two_open``, 34-beat records
     - k-induction
     - 4
     - 
   * - 
     - ``reach``
     - Cover point ``cv_record`` (step 43), 34-beat records
     - cover
     - 45
     - 

The times are those of one ``make formal`` run on eight cores that were
shared with other work. The whole run took six minutes. The longest task is
``full`` of the report writer, with 209 s. The times of ``ctx_table`` and
``report_writer`` are those of ``scripts/run_formal.sh`` runs of these jobs
alone with two tasks at a time (``JOBS=6``) on the shared machine, in which
``full`` took about ten minutes.

Admission queue of ends
~~~~~~~~~~~~~~~~~~~~~~~

Admission keeps the order end of every occasion in the arm queue in a queue
of its own, moved by the arm queue's push, fire and cancel without a tag
compare. The ``adm_ends`` harness instantiates ``ipr_admission`` and
``ipr_slot_timer``, with its arm queue, as the top level connects them. Both
are complete, including the timing and bound pipelines, and every input is
free: descriptor beats, shadow values, context offers, token ready, the slot
strobe with its frame and slot number, and a reset in any cycle. The proof
therefore needs no assumption on the arm queue or the time base. One accepted
occasion of arbitrary position is followed by the count of pushes, as in the
arm queue harness. The helpers ``he_*`` tie the write and read pointers of
the two queues together, the followed end to its slot and the age of the
followed entry to the age of the arm queue's head.

The proof is unbounded (k-induction, depth 4, 8 s). No cover task is run,
because an occasion is accepted only when its arm time is at least 64 counts
ahead, so its fire lies more than 256 cycles after the admission and about
320 cycles after reset, which is beyond a practical depth. The fires are
reached in simulation instead (``formal_adm_ends``). Two changed copies of
the RTL were run once to show that the proof can fail: with the read pointer
of the queue of ends moved by ``arm_fire`` alone, ``he_read`` and ``he_held``
fail, and with the jump condition removed from the arm queue's fire,
``ae_fire_not_at_jump`` fails.

Descriptor fetch
~~~~~~~~~~~~~~~~

The read slave of the fetch harness takes requests at random and answers the
accepted bursts in order, each with 44 beats at random times and any
``RRESP`` on any beat. A beat is held until it is taken. Enable, soft stop,
queue reset and the ready of admission are free in every cycle. Software is
modelled by three assumptions:

* ``DESC_PROD`` only advances, and ``DESC_PROD - DESC_CONS`` stays at most
  the ring size.
* ``DESC_PROD`` stays within 2^14 of the oldest descriptor that the unit
  holds, so no index is held twice after the 16-bit index wraps.
* Ring base and size are held for the whole run in the ``fixed`` task and
  change in any cycle in the ``free`` task. Bits [9:0] of the base are zero
  and the size is at most 12.

The harness keeps a reference of the consumer index, the halt and the
descriptors received and not yet started at the output, driven by the read
channels and the queue reset. A queue reset flushes every held descriptor,
and the chain of beats between the descriptor RAM and admission skips the
beats that the unit drops after it.

Data is followed by one beat of one ring index, both free, which the slave
returns with a free constant. The descriptor RAM is replaced by a model
(``ipr_ram_dp_track.sv``) that stores the word of one free address only and
returns free data at every other address. When the followed beat is written
at that address, it must leave the unit with the constant, at its index and
place. As the address is free, this covers every placement. The job script
turns the address of the model into a free constant with ``setundef``,
because the front end drops the ``anyconst`` attribute. Four faults put by
hand into a copy of the unit (a wrong index at the RAM read, a looser issue
limit, a shifted RAM read address and a missing halt term) each make the
``fixed`` task fail.

``desc_fetch_spec`` checks two rules of the interface text at the cases
that an earlier version of the unit broke, each in its own task. In the
``halt`` task a read error arrives on the first beat of the first burst in
the cycle in which the next burst is decided, and no request may follow. In
the ``flush`` task the first beat of a complete descriptor leaves the
descriptor RAM and ``QRESET`` is written in the next cycle while admission
has taken none of its beats, and the descriptor must never be started.

Report writer
~~~~~~~~~~~~~

The ``order``, ``release`` and ``progress`` tasks read
``ipr_formal_short_record.vh``, which sets ``IPR_REC_BEATS`` to 4 (two header
and two entry beats). The other tasks use the real record of 34 beats. The
token queue holds 32 tokens in the ``full``, ``progress``, ``control`` and
``reach`` tasks and 4 tokens (``TOK_LOG2`` = 2) in the four induction tasks
of order and release. Tokens carry their push number as ``DINDEX`` and take
``FDM_LOG2`` from a free four-entry table indexed by that number. The write
slave takes addresses and beats at random, answers only a burst whose address
and last beat it has taken, and holds a response until it is taken. Results
and done marks arrive only for owned contexts that are not yet done, with a
frequency occasion inside the token's range. The report buffer is replaced
by a model with free read data.

The record order is proved by k-induction with the helpers ``ho_*`` and
``hw_*``. Every header that has not yet reached the bus is followed, from the
write FIFO and the beat stage back through the generator, the prepared record
and the head token to the token queue. Taken in that order, the headers must
be the records that follow the next expected one, and after the last of them
comes the next record of the head token, or the first record of the token at
the head of the queue. The queue holds the tokens that follow in push order,
and the head token is the one at the read pointer. The burst and beat helpers
``hw_*`` place every beat between the generator and the bus in its record.

The releases are proved with the helpers ``hr_*``. A context is owned exactly
while one of the following holds its release: an accepted token in the queue
that is not marked dropped, the head token once its context is done, the
prepared last record of the token, an open burst of that record, the release
register, or the dropped flag of the tag. Exactly one holds it. A dropped
flag is the only holder of its tag while its token, marked dropped, may still
wait in the queue. Every holder but a queued token or a
dropped flag needs the context done, both now and in the writer's copy of the
done flags, which is one cycle old. A result in the register stage names an
owned context that was not done, so a drop can only mark a token that is
still queued, at the position kept for its tag.

The induction step of the order task with 32 tokens did not finish in ten
minutes with bitwuzla, nor in five minutes with yices, while 4 tokens take
under a minute with bitwuzla. The invariants do not depend on the queue depth, and the ``full``
task checks every safety property with 32 tokens and 34-beat records for 44
cycles, which is the first record from its token to its response. The
``control`` task proves the burst and beat properties for the real record
length and queue.

Two faults put by hand into a copy of the unit were run as bounded checks of
the order and release tasks to 20 cycles. A head that keeps the frequency
occasion of the previous token makes ``ho_chain_end`` fail at step 8, and a
release flag on every record of a token makes ``hr_hold`` fail at step 7.
A copy of the context table whose detector port reads the old header in the
cycle of an allocation makes ``ctx_header_read`` fail at step 3.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 13 10 12 8 39

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Not covered
   * - ``fifo_count``, ``fifo_valid``, ``fifo_ready``: count equals
       pushes less pops, never above the depth, valid and ready follow it
     - ``ipr_fifo`` (8 bits, depth 2 and 4)
     - smtbmc yices
     - full proof
     - pass
     - Depths above 4.
   * - ``fifo_order``: the n-th word popped is the n-th word pushed
     - ``ipr_fifo``
     - smtbmc yices
     - full proof
     - pass
     - As above.
   * - ``ctx_offer_free``, ``ctx_offer_lowest``: the offered tag is the lowest
       tag not allocated
     - ``ipr_ctx_table``
     - smtbmc yices
     - full proof
     - pass
     - Root and preamble RAMs and the arm-time copy of α and β, which
       ``ctx_lifecycle`` checks.
   * - ``ctx_busy_exact``, ``ctx_all_free``: a context is busy from its
       allocation until its release and at no other time
     - ``ipr_ctx_table``
     - smtbmc yices
     - full proof
     - pass
     - Requests that break the assumption below.
   * - ``ctx_header_read``: every read port returns the fields of its reader
       from the last allocation of the tag, an allocation in the read cycle
       included, for one context chosen by a free tag
     - ``ipr_ctx_table``
     - smtbmc yices
     - full proof
     - pass
     - Reads of a context not allocated since the start. The helper
       ``hc_kept`` ties the header registers of the followed context to the
       reference.
   * - ``ctx_marks_owned``, ``ctx_done_exact``, ``ctx_bad_exact``,
       ``ctx_reason_exact``: done, bad and the first reason are set only on
       allocated contexts, a cancel's reason wins, allocation and release
       clear them
     - ``ipr_ctx_table``
     - smtbmc yices
     - full proof
     - pass
     - Assumes that allocation names a free context and every other request
       names an allocated one.
   * - ``aq_order``, ``aq_no_underflow``, ``aq_capacity``: entries leave in
       push order, exactly once, and 16 are held
     - ``ipr_tm_arm_queue``
     - smtbmc yices
     - full proof
     - pass
     - That every entry leaves in the end.
   * - ``aq_one_exit``, ``aq_fire_time``: an entry is either fired or
       cancelled, and a fire follows a round whose count equals its arm time
     - ``ipr_tm_arm_queue``
     - smtbmc yices
     - full proof
     - pass
     - The time base is free. It is assumed that a jump comes with a
       realigning round while a realignment is pending, and that jumps are
       at least 64 cycles apart.
   * - ``aq_jump_cancel``, ``aq_late_reason``: an entry held or pushed at a
       jump is cancelled with ``TIMEJUMP``, any other cancel has ``LATE``
     - ``ipr_tm_arm_queue``
     - smtbmc yices
     - full proof
     - pass
     - Whether a ``LATE`` cancel is due, which depends on the count
       arithmetic.
   * - ``ae_fill``, ``ae_overflow``, ``ae_underflow``, ``ae_one_exit``: the
       queue of ends holds at most 16 ends, takes a push when full only
       together with an exit, and never exits empty
     - ``ipr_admission`` with ``ipr_slot_timer``
     - smtbmc yices
     - full proof
     - pass
     - The order and range checks of the reference itself
       (``ipr_adm_order_chk``), which stay in the unit test.
   * - ``ae_armed_end``, ``ae_fire_tag``: after a fire the armed end is the
       end pushed with the fired occasion, and the fired tag is its tag
     - ``ipr_admission`` with ``ipr_slot_timer``
     - smtbmc yices
     - full proof
     - pass
     - The value of the end, which comes from the timing pipeline.
   * - ``ae_fire_not_at_jump``, ``ae_fire_age``: no fire comes in the cycle
       of a time jump, and a fire comes at least four cycles after the push
     - ``ipr_admission`` with ``ipr_slot_timer``
     - smtbmc yices
     - full proof
     - pass
     - Cancels of a jump drain, which leave the queue without waiting.
   * - ``df_ar_format``, ``df_ar_4k``, ``df_ar_stable``: every request has
       ``ARLEN`` 43, ``ARSIZE`` 4, ``INCR`` and a 1,024-byte aligned address,
       stays inside one 4 KB page, and is held unchanged until ``ARREADY``
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - ``RID``, which the unit ignores because every burst uses ID 0.
   * - ``df_ar_addr``, ``df_ar_due``: a new request reads the next index at
       ``DESC_BASE + (index mod 2^DESC_SIZE) * 1024``, and only while the
       queue is enabled, out of soft reset and the ring holds that index
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - The address while base or size change (``free`` task).
   * - ``df_two_bursts``, ``df_room``: at most two bursts are requested and
       not answered, and the beats still due from live bursts fit in the
       descriptor RAM beside the beats it holds
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - 
   * - ``df_cons``, ``df_cons_prod``: ``DESC_CONS`` advances by one when the
       last of 44 OKAY beats of a live burst arrives, takes ``DESC_PROD`` at a
       queue reset and never passes ``DESC_PROD``
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - 
   * - ``df_halt``, ``df_error_event``, ``df_error_cons``: an error response
       on a live burst sets ``DESC_HALT`` until the next queue reset, pulses
       ``DESC_ERR`` once and leaves ``DESC_CONS`` at the failed descriptor
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - 
   * - ``df_out_order``, ``df_out_whole``, ``df_out_hold``: descriptors leave
       in ring order and at most once, each as 44 beats of one index with the
       last flag on the last, a queue reset drops only descriptors not yet
       started, and the output holds while admission is not ready
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - Which held descriptor survives a queue reset is taken from the unit.
   * - ``df_out_data``: the followed beat leaves with the value read from
       memory
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - full proof
     - pass
     - 
   * - ``df_halt_no_request``: no request starts after the cycle of an error
       response until the next queue reset
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - bounded, 20 cycles
     - pass
     - 
   * - ``df_qreset_flush``: a descriptor of which admission has taken no beat
       when ``QRESET`` is seen is not delivered
     - ``ipr_desc_fetch``
     - smtbmc bitwuzla
     - bounded, 60 cycles
     - pass
     - 
   * - ``rw_record_order``, ``rw_record_known``: record headers carry the
       token index, the frequency occasion and ``FDM_LOG2`` in token order,
       one record per frequency occasion
     - ``ipr_report_writer`` (4-beat and 34-beat records, 4 tokens)
     - smtbmc bitwuzla
     - full proof
     - pass
     - Queues deeper than 4 tokens beyond 44 cycles, status, reason and
       entry data.
   * - ``rw_beats``, ``rw_prod``, ``rw_two_open``: last beat on the last beat
       of a record, ``st_prod`` counts responses, two bursts open at most
     - ``ipr_report_writer`` (34-beat records)
     - smtbmc bitwuzla
     - full proof
     - pass
     - A slave that responds before it has taken the address and the last
       beat.
   * - ``rw_release_owned``: a release names a context held by an accepted
       token, so no context is released twice
     - ``ipr_report_writer`` (4-beat and 34-beat records, 4 tokens)
     - smtbmc bitwuzla
     - full proof
     - pass
     - That the release follows the last response, and that every accepted
       token is released.
   * - ``rw_progress``: once every earlier record is acknowledged and the
       token no longer waits for its context, its record is acknowledged
       within 12 cycles
     - ``ipr_report_writer`` (4-beat records)
     - smtbmc yices
     - bounded, 20 cycles
     - pass
     - One record per token only, with the slave always ready, responses as
       early as allowed, ``RPT_CONS`` following ``RPT_PROD`` and no soft stop.
       A bound of 9 cycles is violated.

Simulation of the formal properties
-----------------------------------

Every property above is also written as a concurrent assertion in a bound
checker (``dv/checkers/ipr_formal_*.sv``), with a reference queue in place of
the followed entry. The helpers of the report writer proofs are checked there
as well, against the checker's own list of pushed tokens. The tests of ``dv/lists/formal.list`` run them. The
progress bound of the report writer is not checked in simulation, because
the unit tests apply back-pressure. Neither are ``df_halt_no_request`` and
``df_qreset_flush``, which the ``desc_fetch_spec`` job checks to its depth. The fetch checker keeps
all 44 beats of every descriptor and compares every beat at the output.
The ``df_cons_prod`` check is made when a descriptor completes, because the
unit testbench keeps the old ``DESC_PROD`` for one cycle after a reset.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Test
     - Checker
     - Traffic
   * - ``formal_fifo``
     - ``ipr_formal_fifo_chk``
     - Random pushes and pops at changing rates with resets, 12-bit words,
       depth 4, and its own scoreboard.
   * - ``formal_ctx_table``
     - ``ipr_formal_ctx_chk``
     - The ``ctx_lifecycle`` testbench.
   * - ``formal_arm_queue``
     - ``ipr_formal_armq_chk``
     - Random arm times near the count, realignments every 400 cycles on
       average, half of them jumps, and resets. The test requires at least
       100 fires and 10 jump cancels.
   * - ``formal_tm_jump``
     - ``ipr_formal_armq_chk``
     - The ``tm_jump`` testbench of the slot timer.
   * - ``formal_adm_ends``
     - ``ipr_formal_ends_chk``
     - The admission unit testbench, whose arm queue is a reference queue
       in the testbench. The checker requires at least one fire.
       ``ae_fire_tag`` is not checked, because the unit has no fire tag.
   * - ``formal_fire_age``
     - ``ipr_formal_ends_age_chk``
     - The arm queue testbench of ``formal_arm_queue``.
   * - ``formal_rw_flow``, ``formal_rw_drop``
     - ``ipr_formal_writer_chk``
     - The ``rw_flow`` and ``rw_drop`` testbenches.
   * - ``formal_fetch_flow``, ``formal_fetch_err``
     - ``ipr_formal_fetch_chk``
     - The ``fetch_flow`` and ``fetch_err`` testbenches.

Checkers at the top
-------------------

The top-level testbench binds the checker of every unit besides the port
checkers, so each instance of a unit inside ``ipr_top`` is checked in every
top-level test, in the simulator and in the coverage build alike.
``dv/top/ipr_top_tb.f`` reads ``dv/checkers/ipr_top_unit.f``, which lists
every checker file of ``dv/checkers`` but the port checkers and the cover
points. Each checker is bound to its module type, at the end of its own file
or in the bind file of its unit, and the unit testbenches use the same
files. The gate-level file list binds the port checkers only, because the
netlist has no unit modules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Checkers
   * - ``ipr_stream_ingest``, ``ipr_ing_stream``, ``ipr_slot_timer``
     - ``ipr_front_ingest_chk``, ``ipr_front_buffer_chk``,
       ``ipr_front_arm_chk``
   * - ``ipr_band_extract``, ``ipr_bx_slip``
     - ``ipr_front_bx_mark_chk``, ``ipr_front_slip_chk``
   * - ``ipr_cp_window``
     - ``ipr_cpw_checker``
   * - ``ipr_fft_core``
     - ``ipr_fft_core_checker``
   * - ``ipr_corr_path``, ``ipr_sc_extract``, ``ipr_spec_store``,
       ``ipr_correlator``, ``ipr_combiner``, ``ipr_prof_buf``
     - ``ipr_corr_store_chk``, ``ipr_spec_store_chk``, ``ipr_corr_extract_chk``,
       ``ipr_corr_correlator_chk``, ``ipr_corr_combiner_chk``,
       ``ipr_corr_profile_chk``
   * - ``ipr_detector``, ``ipr_det_window``, ``ipr_root_gen``
     - ``ipr_det_chk`` and ``ipr_det_stage_chk``, ``ipr_det_win_chk``,
       ``ipr_det_rg_chk``
   * - ``ipr_det_marks``, ``ipr_det_scan``, ``ipr_det_peak``
     - ``ipr_det_bank_chk``
   * - ``ipr_admission``, ``ipr_adm_bound``
     - ``ipr_adm_chk``, ``ipr_adm_windows_chk`` and ``ipr_adm_order_chk``,
       ``ipr_adm_sched_chk``
   * - ``ipr_csr``
     - ``ipr_ctrl_csr_chk``
   * - ``ipr_ctx_table``
     - ``ipr_ctrl_ctx_chk``, ``ipr_formal_ctx_chk``
   * - ``ipr_desc_fetch``
     - ``ipr_ctrl_fetch_chk``, ``ipr_formal_fetch_chk``
   * - ``ipr_report_writer``
     - ``ipr_ctrl_writer_chk``, ``ipr_formal_writer_chk``
   * - ``ipr_tm_arm_queue``
     - ``ipr_formal_armq_chk``
   * - ``ipr_fifo`` (every instance)
     - ``ipr_ctrl_fifo_chk``, ``ipr_formal_fifo_chk``
   * - ``ipr_ram_sp``, ``ipr_ram_dp``, ``ipr_ram_line``, ``ipr_ram_pair``
       (every instance)
     - ``ipr_ram_sp_chk``, ``ipr_ram_dp_chk``, ``ipr_ram_line_chk``,
       ``ipr_ram_pair_chk``
   * - ``ipr_top``
     - ``ipr_corr_stage_chk``

A failed assertion fails the test in both simulators. The simulator exits
with an error, and the coverage run fails a test whose log holds a
``%Error`` line.

One checker was wrong at the top. ``a_tready_reset`` of
``ipr_front_ingest_chk`` expected ``s_axis_rx_tready`` to follow ``rst_n``
alone and fired in ``top_soft_reset``, while the interface holds the ready low
from the soft reset write until the bit is cleared (:doc:`interface`, Soft reset).
It now takes ``soft_stop`` into account. The ingest unit testbench ties
``soft_stop`` low, so the check there is unchanged.

Two more checkers follow rules that only the whole block shows. The slip
unit marks every occasion whose input window meets the damaged interval,
also one whose records were written and whose context was freed
(:doc:`interface`, Sample streams and slot timing). The context table ignores
a mark on a context that is not armed. ``ipr_ctrl_ctx_chk`` therefore accepts
a stream mark on a free context and requires that it leaves the context's
done, bad and reason fields unchanged (``a_free_mark``). A copy of the table
that marks a context without the armed condition makes ``a_free_mark`` fail
in ``top_slip_freed``.

A queue reset flushes a descriptor that is offered to admission and not yet
started, and the offer is withdrawn in the next cycle (:doc:`interface`,
Simultaneous requests). ``ipr_adm_chk`` holds the offer to its hold rule
(``a_desc_hold``) except in the cycle after a queue reset while admission has
taken no beat of the descriptor, where it requires the withdrawal
(``a_desc_flush``). Admission has no queue reset input, so at the top level
the checker takes ``cfg_qreset`` of ``ipr_top``, selected by the define
``IPR_CHK_TOP`` of ``dv/checkers/ipr_top_unit.f``. The unit testbenches never
withdraw an offer and tie the input low. ``top_slip_freed`` and
``top_qreset_offer`` fail without these two rules.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Run
     - Tests
     - Result
   * - ``make unit`` with the names of ``dv/lists/top.list``, before the
       checker fix
     - 34
     - 33 pass, ``top_soft_reset`` fails on ``a_tready_reset``
   * - The same after the checker fix, with the split correlator, report
       writer and detector and their checkers
     - 34
     - 34 pass
   * - ``make coverage`` with ``JOBS=4``, top-level tests, before the merge,
       run not complete
     - 31 of 34 ended
     - 26 pass, no checker fired, ``top_report_stall``, ``top_layouts`` and
       ``top_random_1`` to ``_3`` ran into their 600 s limit while at low
       priority on the loaded machine

A copy of ``ipr_adm_order_chk`` whose ``a_fire_or_cancel`` was replaced by
an assertion that no arm entry ever fires made ``top_main_path`` fail in the
simulator, so a checker bound at the top does fail a test.

Timing checks
-------------

Every record of every top-level test must meet the bound of :doc:`timing`.
Two requirements need checks of their own: record times that do not follow
the samples, and the detector constants that the bound is built from.

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Check
     - Tests
     - Fails on
   * - Record time independent of the samples
     - ``top_data_independence``, ``top_data_independence_wide``,
       ``top_data_independence_long``
     - A record whose B response after the occasion's last sample differs
       between the runs on noise, on strong preambles and on clipped input,
       or an occasion meant to show detections whose detection count is the
       same on noise and on strong preambles (``dv/top/README.rst``, Data
       independence).
   * - Detector stages of fixed length
     - ``det_timing``
     - An accept or result strobe of the detector in another cycle than
       with noise alone.
   * - Detector pass interval and start
     - ``det_margins``
     - A pass that ends later than ``C_D`` after the previous pass or
       ``T_DS`` after its offer, whichever is later, for tables of more
       than M/4 - 24 windows on a root and the largest tables at M = 1,024
       and 2,048 (:doc:`units/det`, Verification).

The run times below were taken with
``JOBS=2`` on a shared machine, in the simulator under ``make unit`` and in
the coverage build, whose time-out is twice the list's.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Test
     - Records or passes
     - Simulator
     - Coverage build
     - List time-out
   * - ``top_data_independence``
     - 28 records a run
     - 83 to 115 s
     - 293 and 299 s
     - 600 s
   * - ``top_data_independence_wide``
     - 16 records a run
     - 123 s
     - 472 s
     - 600 s
   * - ``top_data_independence_long``
     - 5 records a run
     - 236 s
     - 778 s
     - 900 s
   * - ``det_margins``
     - 1,200 passes
     - 2 to 3 s
     - 1 to 2 s
     - 300 s

Coverage
--------

Line and branch coverage of the RTL is measured with Verilator over the
simulation tests of ``dv/lists``. ``make coverage`` runs
``scripts/run_coverage.sh``. Every testbench (a filelist with its top module)
is built once with ``--coverage-line --coverage-user``, its tests run on their
list seeds, and the data of the passing runs is merged with
``verilator_coverage``. The top-level testbench holds every top-level test
and picks one by ``+IPR_TEST``, so it is built once. That build starts first
and compiles on every job, and its tests start as soon as it is done. The C
models are compiled once and linked into each build, and so is Verilator's
run-time library. Every model compiles its start-up code without
optimization and its evaluation code at ``-O1``. The script prints the figures
of every file in ``rtl/`` and the totals, and ends with ``N passed, N
failed``, in which each test and each of the two goals counts. A goal is 90%
of lines and 90% of branches, and the run fails below it. Both goals also
fail on any error of the report: a cover point that no passing run hits, data
without any cover point, an exclusion that matches nothing or a file without
data. The command tests are not run.

The verdict of the report script is checked by the command test
``coverage_report`` (``dv/lists/coverage.list``). It writes small data files
into a temporary folder and runs ``dv/coverage/report.py`` on them. With
every cover point hit the script must exit with zero and print two ``PASS``
lines, and with one cover point missed, or with none at all, it must exit
non-zero and print two ``FAIL`` lines.

Each coverage run is a complete test. It starts from a random state of every
variable, drawn from the test's list seed (``+verilator+rand+reset+2``), and
it passes by the same rule as with the simulator. A ``%Error`` line in its
log (a failed assertion, say) or an empty coverage file fails it as well,
and its time-out is twice the list's. Tests listed in
``dv/known_failing.list`` are shown as known failures and do not count. Tests
that pass in the simulator and fail only in this build are listed in
``dv/coverage/known_failing.list`` (empty at present) and run in the
simulator as well in CI, so that their verdict is still checked. The
simulator randomizes the state of the unit under test alone, and Verilator
that of the testbench as well. The two simulators draw different random
numbers from the same seed, so a random test covers other stimulus in each.

Benches drive the inputs of the unit under test from tasks on the falling
edge, or from ``always`` blocks with one nonblocking write a signal and edge.
Verilator 5.052 commits the nonblocking writes of a task that waits on an
edge in the order of the source statements, not of their execution, so a
``valid <= 0`` at the end of one job overrode the ``valid <= 1`` of the next
job in the same time step, and a loop of writes to the lanes of one bus kept
only the last lane. The unit benches that failed only in the coverage build
had these patterns and were rewritten.

Verilator also copies a task into each of its callers, and gives every
nonblocking write inside a copy an update flag of its own that the model
tests at every clock edge. The register bus master of the top-level
testbench made its writes that way, and a model of every top-level test held
some 19,500 such flags against 618 in a model of one test. The master's tasks
now set next values and trigger one ``always`` block that makes the writes,
which leaves the bus timing as it was.

The script writes the following into ``build/coverage/``: ``summary.txt``
with the figures, ``uncovered.txt`` with every missed line and branch,
``cover_points.txt`` with the hit count of every cover point, ``annotated/``
with the annotated sources, and ``data/`` with the merged data
(``merged.dat``, and ``coverage.info`` for lcov). A second figure that also
counts the failing runs is printed for information and is not held against
the goals.

Counting
~~~~~~~~

A line counts when a coverage point of Verilator contains it, and it is hit
when one of those points was reached. The branches are the two outcomes of
every ``if`` (an ``if`` without ``else`` included), every ``case`` item and
both arms of every ``?:``. Points at one source position are summed over
instances and testbenches, so that a module counts once whatever its
parameters. ``ipr_top``, ``ipr_fft`` and ``ipr_corr_path`` contain only wires
and instances and have no points. Any other file without data fails the
run.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion a line: the file, the kind
(``file``, ``line``, ``branch`` or one point kind such as ``else``), the
source text in quotes and the reason. The source text must match exactly one
line of the file, and an exclusion that matches no line or no point fails the
run, so that the table follows edits of the RTL. A ``file`` exclusion keeps
the file out of the instrumentation altogether.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - ``ipr_bx_sine_rom``, ``ipr_fft_twiddle_octant``, ``ipr_rg_table``,
       ``ipr_det_bias_rom``
     - Generated constant tables, checked against the reference by the tests
       of their units. A case item per address is data, not a decision.
   * - Defaults of ``ipr_bx_coef_d3``, ``ipr_bx_coef_hb`` and
       ``ipr_bx_coef_hbs``
     - The polyphase branch counts down from the filter's last branch (2 or
       1) and never reaches 3.
   * - Default of the head state of ``ipr_report_writer``
     - The state is only assigned its three named codes.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements of
``dv/checkers/ipr_cov_points.sv``, bound to ``ipr_top`` in the top-level
builds. They look at the ports, the order tokens (``tok_*``), the detector
results (``dr_*``), the ingest lanes (``ing_*``) and the writes of admission
into the context table (``adm_ctx_*`` and ``adm_pt_*``, whose fields are those
of the context header and of the preamble table entry). A record's reason is
read from its first write beat. A register access counts at its response.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``cp_class_short``, ``cp_class_long``
     - An occasion of that class is admitted.
   * - ``cp_mode_<scs>_<L>[_wide]``
     - An occasion of that row of the mode table is admitted (nine rows,
       with 15 kHz and 30 kHz split by length).
   * - ``cp_reject_<reason>``
     - A token with that reason (``INVALID`` to ``BUDGET``).
   * - ``cp_fdm_1`` to ``cp_fdm_8``
     - An occasion with that number of frequency occasions is admitted.
   * - ``cp_mask_1_stream``, ``cp_mask_8_streams``
     - An occasion with one stream, or all eight, is admitted.
   * - ``cp_ncs_zero``
     - An admitted descriptor has a preamble with ``NCS`` = 0.
   * - ``cp_record_dropped``, ``_stream``, ``_timejump``
     - A record with that reason is written.
   * - ``cp_time_jump``
     - A strobe whose SFN and slot do not follow the previous strobe's.
   * - ``cp_stream_gap``, ``cp_stream_overflow``
     - A stream sample is taken while the stream's count of samples since
       its last first-of-slot sample trails, or leads, the nominal count by
       more than 12.
   * - ``cp_stream_slip``
     - A first-of-slot sample after other than 61,440 samples.
   * - ``cp_ingest_damage``
     - A damaged sample on an ingest lane.
   * - ``cp_ring_full_wait``
     - A read of ``STATUS`` returns ``RPT_WAIT``.
   * - ``cp_bresp_error``, ``cp_rresp_error``
     - A write or read response other than OKAY.
   * - ``cp_soft_reset_in_traffic``, ``cp_rst_n_in_traffic``
     - A soft reset is written, or ``rst_n`` is low, while records of pushed
       tokens are still owed.
   * - ``cp_commit_with_queue``
     - The first strobe after a commit write comes while records are owed.
   * - ``cp_commit_held``
     - A read of ``STATUS`` returns ``COMMIT_HELD``.
   * - ``cp_two_detections_one_root``
     - Two preambles of one root are detected in one frequency occasion.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - ``make coverage``
     - Result
   * - Tests run
     - 171, all passing under Verilator from a random start state
   * - Lines
     - 99.4% (5,722 of 5,759)
   * - Branches
     - 99.6% (2,122 of 2,130)
   * - Cover points hit
     - 39 of 39
   * - Run time on 8 jobs
     - 2,629 s, in a CI run beside the test, formal and mutant steps and two
       gate-level simulations

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 54

   * - Module
     - Lines
     - Branches
     - Missed
   * - ``ipr_adm_bound``
     - 100%
     - 98.1%
     - The saturation of the pending sum of a rejected occasion.
   * - ``ipr_corr_cmul``
     - 97.1%
     - 92.9%
     - Saturation of a rounded product at the negative limit.
   * - ``ipr_corr_seq``
     - 98.7%
     - 98.3%
     - The clamp of an input exponent above the field's range.
   * - ``ipr_ing_stream``
     - 94.9%
     - 96.7%
     - A write into a full stream buffer while the stream is still good.
   * - ``ipr_rg_inv``, ``ipr_rg_modmul``, ``ipr_root_gen``
     - 90.6% to 94.1%
     - 98.2% to 100%
     - Constant functions, which run at elaboration only, and the default
       arm of the inverse's state machine.
   * - ``ipr_slot_timer``
     - 94.2%
     - 90.3%
     - The frame and SFN wrap of the free-running time, and the saturation
       of the strobe period.

Every other module with coverage points reaches 100% of its lines and
branches, the canceller's four modules included. The figures are those of
the release 1.1 CI run of the Continuous integration section.

Mutant tests
------------

``det_scan_reset`` runs the noise pass of the detector (``ipr_det_scan``)
alone on a profile of 256 bins, with a testbench profile buffer that answers
two cycles after the address. A first pass must give exactly one ``done``
and the sum and count of the bins below the α level, computed by the
testbench. Each further pass is cut by a reset of one cycle, at every offset
from its start to twelve cycles past its last read, and the next pass must
again be whole. No ``done`` may follow the cut. M27 sets the first noise
stage valid out of reset, so a cut while the last bin is in that stage gives
a ``done`` without a pass. The original passes and the mutant fails from an
unknown start state and from all-zero, all-one and five random start states
of the scan unit in the simulator (``--two-state``), because the first pass
sets every register that the check reads.

M16 left the table when subcarrier extraction took its store half from the
context, because its line no longer exists. M13 stays
waived, because no sequential proof of it could be completed: its argument
follows the timing and bound pipelines and the descriptor state machine, so
they must all stay unmatched, and then every output partition holds both
complete admission units.

Continuous integration
----------------------

``bash .ci/run`` is the CI command. It runs lint and the elaboration check,
then the four counted steps, and ends with one line ``N passed, N failed``
that adds the summary lines of the counted steps to one count each for the
two lint runs and elab. A step without a summary line counts as a
failure. Every simulation test runs once, in the coverage step,
whose run gives its verdict as well as its coverage (see Coverage). The test
step runs the command tests (those of the reference model and
``coverage_report``) and any test listed in
``dv/coverage/known_failing.list`` (``TEST_KINDS="command
coverage-known"``). ``make test`` runs every simulation test in the
simulator, and the command tests.

The number of jobs is ``JOBS``, or the number of cores. With six jobs or
more the coverage step starts at once and holds half of them, through a
jobs file that it reads before it starts each build or run. The command
tests and formal share the other half, then the mutants take it, and when
they end coverage takes every job. With fewer jobs the steps run one after
the other. Apart from the full-chip build, which compiles on every job
that coverage holds, and the two workers of ``model_accuracy``, no more
processes run than there are jobs. The steps write into folders of their
own under ``build/ci``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ``bash .ci/run``
     - Result
   * - Passed, failed
     - 179 passed, 0 failed (lint 2, elab 1, test 2 with
       ``model_accuracy`` a known failure, formal 7, mutants 30, coverage
       137)
   * - Run time on 8 cores, otherwise idle
     - 1,532 s (25.5 minutes)
   * - Processor time
     - 10,884 s
   * - Steps on 8 cores
     - Lint and elab 9 s. Beside coverage: test 251 s and formal 300 s
       (3 jobs), then mutants 339 s (4 jobs). Coverage 1,522 s, with 83
       builds (2,649 s added up) and 135 runs (5,839 s added up).
   * - Present suite on 8 cores, otherwise idle
     - 1,494 s (24.9 minutes), 10,782 s of processor time, 183 passed,
       0 failed (test 2, formal 7, mutants 30, coverage 141 with 139 runs).
       Lint and elab 5 s. Beside coverage: test 208 s, formal 228 s, then
       mutants 275 s. Coverage 1,488 s, with 73 builds (1,796 s added up)
       and 139 runs (7,063 s added up).
   * - Present suite on 8 cores, beside two gate-level simulations of one
       core each
     - 1,892 s (31.5 minutes), 11,157 s of processor time, 183 passed,
       0 failed.
   * - Release 1.1 on 8 cores, beside two gate-level simulations of one
       core each and their synthesis
     - 2,638 s (44.0 minutes), 15,460 s of processor time, 221 passed,
       0 failed (test 5, formal 7, mutants 33, coverage 173 with 171 runs).
       Beside coverage: test 359 s, formal 385 s, then mutants 457 s.
       Coverage 2,629 s, 99.4% of lines and 99.6% of branches, 39 of 39
       cover points.
   * - Release 1.1 on 8 cores, beside the same gate-level simulations for
       its first 20 minutes only
     - 2,116 s (35.3 minutes), 14,513 s of processor time, 221 passed,
       0 failed. Beside coverage: test 339 s, formal 359 s, then mutants
       430 s. Coverage 2,108 s.
   * - Run time on 2 cores (``taskset -c 0,1``, ``JOBS=2``)
     - 4,771 s (79.5 minutes), 8,974 s of processor time, 179 passed,
       0 failed. Lint and elab 7 s, test 168 s, formal 259 s, mutants
       605 s, coverage 3,732 s with 71 builds.

The first 8-core figures come from a run before the correlation path bench
was built once a file list, which took its builds from 83 to 71. The
present suite adds two top-level tests of data independence, the detector
margin test and the delay line reset test. It was not run on 2 cores. The 2-core
run is of the later scripts. For its first 31 minutes another CI run used
the other six cores of the machine.

Delay accuracy
--------------

``make model-accuracy`` measures the delay error of the reference model
against the injected delay, in samples at 122.88 Msps, in the bit-exact
fixed-point mode and in the double-precision mode. For each of nine modes and
for 1, 4 and 8 streams it runs occasions until at least 70 peaks are scored
in both modes, so every mode has at least 210. An occasion carries 4 to 10
UEs on distinct preambles, each with a correlation signal-to-noise ratio
drawn from 15 to 35 dB, a delay up to 0.6 of its window and a frequency
offset up to 2% of the subcarrier spacing. About one UE in seven has two or
three paths and is not scored. The first root is drawn again when the
descriptor would give one root to two slots, because their preambles would
then detect each other's UEs. A peak is scored when the preamble is
detected with a power of at least four times T_β, that is 6 dB above the
threshold. The run also compares every (occasion, preamble) decision of the
two modes. It takes two worker processes and 8 to 10 minutes (484 s and
565 s in two runs on a shared machine).

.. list-table::
   :header-rows: 1
   :widths: 25 7 9 9 9 9 9 9 14

   * - Mode
     - Peaks
     - Max, fixed
     - Median, fixed
     - Rms, fixed
     - Within ±2, fixed
     - Max, double
     - Within ±2, double
     - Max, double, at 1, 4, 8 streams
   * - Formats 0 to 2, 1.25 kHz, L = 839
     - 215
     - 19.33
     - 1.22
     - 3.37
     - 65.6%
     - 19.26
     - 67.9%
     - 19.26, 4.47, 5.49
   * - Format 3, 5 kHz, L = 839, D = 12
     - 212
     - 4.33
     - 0.29
     - 0.80
     - 96.2%
     - 4.22
     - 96.7%
     - 4.22, 2.20, 1.15
   * - Format 3, 5 kHz, L = 839, D = 3
     - 216
     - 3.66
     - 0.27
     - 0.66
     - 99.1%
     - 3.80
     - 99.1%
     - 3.80, 3.38, 0.96
   * - Short, 15 kHz, L = 139
     - 210
     - 7.84
     - 0.65
     - 1.89
     - 81.4%
     - 7.84
     - 82.4%
     - 7.84, 3.47, 2.45
   * - Short, 15 kHz, L = 1151, D = 2
     - 218
     - 0.62
     - 0.05
     - 0.14
     - 100%
     - 0.62
     - 100%
     - 0.62, 0.46, 0.21
   * - Short, 15 kHz, L = 1151, D = 1
     - 220
     - 0.80
     - 0.06
     - 0.16
     - 100%
     - 0.77
     - 100%
     - 0.77, 0.31, 0.16
   * - Short, 30 kHz, L = 139
     - 213
     - 2.41
     - 0.40
     - 0.77
     - 96.2%
     - 2.43
     - 96.7%
     - 2.43, 2.25, 1.50
   * - Short, 30 kHz, L = 571, D = 2
     - 212
     - 0.98
     - 0.08
     - 0.19
     - 100%
     - 1.00
     - 100%
     - 1.00, 0.47, 0.28
   * - Short, 30 kHz, L = 571, D = 1
     - 217
     - 0.63
     - 0.07
     - 0.16
     - 100%
     - 0.59
     - 100%
     - 0.59, 0.39, 0.21

The two modes agree on 100% of 52,928 decisions. Five modes miss ±2
samples, in both modes alike, so the fixed-point arithmetic is not the cause.
The Cramér-Rao bound at the scoring level and its derivation are given in
:doc:`arith/detector` (Delay precision). With one stream it is 7.31 samples
for formats 0 to 2, 1.83 for format 3, 3.68 for L = 139 at 15 kHz and 1.84
for L = 139 at 30 kHz. The rms error of the double-precision mode is 0.75 to
1.15 times the bound at each peak's own signal-to-noise ratio in every row,
so the misses are set by the bound and shrink with the number of streams as
it does. No mode misses with 8 streams except formats 0 to 2 and L = 139 at
15 kHz, whose bounds at 8 streams are 2.59 and 1.30 samples.

An earlier draw of the run gave one root to two root slots (first root 68
for L = 139, so that slots 2 and 5 both held root 69). A UE on preamble 52
was then also detected on preamble 22, which has the same cyclic shift, with
an error of 311 samples. Such a descriptor is a software error, and the run
now draws the first root again.

Successive cancellation
-----------------------

The reference model runs an occasion with ``K`` above zero in both modes as
the interface and the arithmetic describe it. The first search keeps, for
each detected preamble, the bin, the refined position and the kind of the
window that holds its strongest kept peak, and the selection takes its candidates from these
and from the noise floor of each preamble's own profile. The cancellation
calls the canceller's reference functions, the same ones that the canceller's
unit testbench uses, on the 18-bit store words (fixed point) or on the
double-precision spectra. The residual is normalised again, and the second
search applies the skirt rule before it takes the strongest kept peak of each
preamble. The record is the merge of the two. Admission decodes ``K``,
adds the terms of the second search to the bound and assigns the store
halves with their release rule. With ``K`` = 0 the records of 60 random
occasions in both modes and the decisions and bounds of 600 admissions were
compared with the model before these changes and were identical.

``make model-sic-test`` checks the model against fixed cases:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Check
   * - Field
     - ``K`` = 0 to 4 accepted, 5 to 7 ``INVALID``. With ``K`` = 0, γ has no
       effect and words 6 and 7 and every ``CANCELLED`` bit are zero.
   * - Dominant preamble
     - A preamble 45 dB above the noise is cancelled and the exponent falls
       (36 to 28 in fixed point). Its entry, ``NOISE1`` and ``EXP1`` equal
       the record of ``K`` = 0, so ``POWER`` is read at ``EXP1``.
   * - γ and the own profile
     - L = 139, four roots, one preamble 40 dB above the noise and
       γ = 186.3, above 4L/3. The preamble is selected, although its power
       is below γ times the mean noise floor of the other three roots.
   * - Skirt
     - One path on the last bin of a window, at five offsets from -1/4 to
       1/4 bin (estimate errors of 0.06 to 0.38 bin), and a second path one
       bin later at -6 dB, in the next preamble's window. No entry for the
       next preamble. Without the skirt rule all five offsets fail.
   * - Two on one root
     - Two preambles 20 dB apart on one root with ``K`` = 2. With the
       default γ the weaker one is no candidate, because the skirt of the
       stronger one sets its noise floor (12.4 dB), and it is reported by the
       second search. With γ = 4 both are cancelled.
   * - Bound
     - The bound of an occasion on an empty schedule equals the formula of
       :doc:`timing` and stays within its limit (table below).
   * - Alias window
     - A preamble whose strongest kept peak is held by its alias window is
       not selected and keeps the entry of ``K`` = 0.
   * - Random
     - 40 occasions in five modes with ``K`` = 1 to 4, one or two frequency
       occasions and two to six UEs. Every ``CANCELLED`` entry, ``NOISE1``
       and ``EXP1`` equal the record of ``K`` = 0, at most K entries are
       cancelled, and the two modes agree on ``DET`` and ``CANCELLED`` of
       every entry (3,776 entries, 148 cancelled).
   * - Store halves
     - Halves alternate, L = 839 with FDM 8 takes both, and the third of
       three occasions behind a long correlator queue is rejected with
       ``BUDGET`` by the release rule while the limits are at their maximum.

.. list-table:: Latency bound of one occasion, in clocks
   :header-rows: 1
   :widths: 52 16 16 16

   * - Occasion
     - ``K`` = 0
     - ``K`` = 4
     - Limit
   * - Format 0, FDM 1, 8 streams, 8 roots, 64 preambles
     - 27,116
     - 53,693
     - 73,728
   * - L = 139, 30 kHz, FDM 2, 8 streams, 4 roots of 16 preambles
     - 10,292
     - 18,724
     - 24,576

Both include the default fabric allowance of 4,096 clocks, and both values
with ``K`` = 4 equal the worked numbers of :doc:`timing`.

``make model-cancel`` measures two targets and fails when one is missed. It
takes about 13 seconds. The first is the cancellation depth: a single-path
preamble 30 dB above the noise in its band, on one stream with ``K`` = 1, at
32 fractional delays from 5 to 5 31/32 bins. The power at the first search's
peak bin in the second search, brought to the first search's exponent, must
be at least 20 dB below the first search's peak.

.. list-table:: Cancellation depth in dB over 32 delays
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Mode
     - Min, fixed
     - Median, fixed
     - Min, double
     - Median, double
   * - L = 139, 15 kHz
     - 57.4
     - 70.8
     - 57.3
     - 75.9
   * - L = 139, 30 kHz
     - 54.1
     - 67.7
     - 59.3
     - 75.3
   * - L = 571, 30 kHz
     - 58.5
     - 73.7
     - 65.7
     - 82.2
   * - L = 839, 1.25 kHz
     - 52.0
     - 63.6
     - 59.2
     - 70.4
   * - L = 839, 5 kHz
     - 51.9
     - 67.2
     - 67.6
     - 79.4
   * - L = 1151, 15 kHz
     - 56.7
     - 73.4
     - 68.4
     - 82.1

The depth is bounded by the noise at the peak bin, which lies about 50 dB
below a peak of this level, so every mode meets the target with a wide
margin.

The second target is near-far resolution. With L = 139 at 30 kHz, one stream
and ten preambles on each of two roots, 100 draws place a preamble 40 dB
above the noise on the first root and a weaker one on the second, each on a
random preamble of its root at a random delay up to 0.6 of its window. The
ratio is chosen in the double-precision mode with ``K`` = 0: from -6 dB down
in 1 dB steps, the first ratio at which the single search finds the weak
preamble in at most 10 of the draws. The leakage of the strong preamble
raises the noise floor of the other root, and the single search found the
weak one in 100, 100, 97, 90, 73, 61, 43, 27, 13 and 7 draws from -6 to
-15 dB, so the ratio is -15 dB. With ``K`` = 1 the weak preamble must be
found in at least 90 draws, and the strong one must be reported as cancelled
in every draw.

.. list-table:: Near-far at -15 dB, 100 draws
   :header-rows: 1
   :widths: 20 10 25 25 20

   * - Model
     - ``K``
     - Weak found
     - Strong reported
     - Other entries
   * - Fixed
     - 0
     - 7
     - 100
     - 0
   * - Fixed
     - 1
     - 100
     - 100
     - 0
   * - Double
     - 0
     - 7
     - 100
     - 0
   * - Double
     - 1
     - 100
     - 100
     - 0
