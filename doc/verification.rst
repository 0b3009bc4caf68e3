Verification
============

Formal proofs
-------------

The control invariants of the FIFO, the context table, the arm queue and the
report writer are checked with SymbiYosys at small sizes. ``make formal`` runs
every ``.sby`` job under ``dv/formal/`` through ``scripts/run_formal.sh`` and
ends with ``N passed, N failed``. A job passes only when every task of it
reports PASS, so an undecided induction, an error or a time-out counts as a
failure. Logs and traces are placed in ``build/formal/``. The whole run takes
about two minutes on two cores.

Each unit is instantiated in a harness (``dv/formal/<unit>/``) whose inputs
are free apart from the stated assumptions. The harness applies a reset in
the first cycle. The FIFO, context table and arm queue harnesses allow a
reset in any later cycle as well. Order is checked by following one entry of
arbitrary position, chosen by a free value held from the first cycle, from
its push to its exit. The full proofs use k-induction with the yices solver
and helper assertions on internal pointers and storage. The RAM wrappers are
replaced by a model with free read data (``dv/formal/common``), so no proof
depends on RAM contents.

The report writer is too deep for induction at its real record length. Its
harness reads ``ipr_formal_short_record.vh``, which sets ``IPR_REC_BEATS`` to
4 (two header and two entry beats), and it is checked by bounded model
checking. Tokens carry their push number as ``DINDEX`` and take
``FDM_LOG2`` from a free four-entry table indexed by that number. The write
slave takes addresses and beats at random, answers only a burst whose address
and last beat it has taken, and holds a response until it is taken. Results
and done marks arrive only for owned contexts that are not yet done, with a
frequency occasion inside the token's range.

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
     - ``ipr_ctx_table`` (NRD 1)
     - smtbmc yices
     - full proof
     - pass
     - Header, root and preamble RAMs and the read ports, the arm-time copy
       of α and β.
   * - ``ctx_busy_exact``, ``ctx_all_free``: a context is busy from its
       allocation until its release and at no other time
     - ``ipr_ctx_table``
     - smtbmc yices
     - full proof
     - pass
     - Requests that break the assumption below.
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
   * - ``rw_record_order``, ``rw_record_known``: record headers carry the
       token index, the frequency occasion and ``FDM_LOG2`` in token order,
       one record per frequency occasion
     - ``ipr_report_writer`` (4-beat records)
     - smtbmc yices
     - bounded, 20 cycles
     - pass
     - Anything later than 20 cycles after reset, status, reason and entry
       data, full-length records.
   * - ``rw_beats``, ``rw_prod``, ``rw_two_open``: last beat on the last beat
       of a record, ``st_prod`` counts responses, two bursts open at most
     - ``ipr_report_writer`` (4-beat records)
     - smtbmc yices
     - bounded, 20 cycles
     - pass
     - As above.
   * - ``rw_release_owned``: a release names a context held by an accepted
       token, so no context is released twice
     - ``ipr_report_writer`` (4-beat records)
     - smtbmc yices
     - bounded, 20 cycles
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

The descriptor fetch has no proof yet.

Simulation of the formal properties
-----------------------------------

Every property above is also written as a concurrent assertion in a bound
checker (``dv/checkers/ipr_formal_*.sv``), with a reference queue in place of
the followed entry. The tests of ``dv/lists/formal.list`` run them. The
progress bound of the report writer is not checked in simulation, because
the unit tests apply back-pressure.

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
   * - ``formal_rw_flow``, ``formal_rw_drop``
     - ``ipr_formal_writer_chk``
     - The ``rw_flow`` and ``rw_drop`` testbenches.
