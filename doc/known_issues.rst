Known issues
============

This is the one list of missed targets, failing tests kept in the suite,
features not yet built and weaknesses found. Each entry has a line and a
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Fixed-point delay accuracy (``model_accuracy``)
     - The reference model's accuracy run misses ±2 samples for peaks 6 dB
       above threshold on a few peaks: formats 0 to 2 reach 2.12 samples and
       L = 139 at 15 kHz 2.77, and the double-precision mode misses on the
       same peaks (2.12 and 2.74), so the miss comes from noise at that
       margin, not from the arithmetic. Decisions agree on 100% of 10,240
       cases. The test stays in the suite as a known failure.
   * - Stream loss inside the fill band
     - With jitter of ±8 samples, a loss or insertion of up to about 11
       samples keeps the fill level inside its band and is found only at the
       next first-of-slot check, so occasions whose windows closed before it
       are reported as good.
   * - Transform size change
     - A job of another size waits for the core to drain (up to N/4 + 64
       clocks), which the bound's FFT job time does not include when an
       8,192-point occasion is followed closely by a smaller one.
   * - Input ring sharing
     - Two 8,192-point occasions that share a ring bank stay clear of each
       other only because of the minimum occasion length and spacing. The
       bank-clash assertion checks it in simulation.
   * - Bound after an off-period strobe
     - The bound assumes the count runs on through a time jump. After a
       strobe off its period it is not guaranteed for occasions in flight.
   * - Band extraction area
     - About 38 kbit of filter accumulators are flip-flops, over the 4 kbit
       rule for register arrays.
   * - Context headers
     - The five context read ports are five RAM copies of 16 x 371 bits,
       which map onto mostly empty macro tiles.
