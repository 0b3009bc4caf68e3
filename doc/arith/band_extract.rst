Band extraction
---------------

Band extraction mixes each stream of an occasion to DC and decimates it to
the rate of the occasion's mode. Every step below is exact integer
arithmetic, so a model that follows it reproduces ``bx_data`` bit for bit.

In this section t is the count of an input sample, S is the occasion's
``seq_start`` (``IPR_CX_SEQ_T``), A is the arm lead and D the decimation of
the mode. The arm point is S - A. The input x(t) of a stream is the s16 I and
Q pair delivered by the ingest for count t, which is zero for a damaged
sample.

Oscillator
~~~~~~~~~~

The oscillator phase is a 32-bit unsigned word in units of 2^-32 of a cycle.
For the input sample n samples after the arm point (n = 0 at the arm point)
it is

    φ(n) = (n - A)·NCO mod 2^32

so that the phase is zero at S. The hardware loads ``-(NCO << log2 A)``
modulo 2^32 at the arm point and adds ``NCO`` once per input sample. All
eight streams share the phase of their common count.

Sine table
~~~~~~~~~~

The table holds a quarter wave of 1,024 unsigned 15-bit entries, sampled at
the centres of the phase cells:

    T[k] = floor(32767·sin(2π·(2k + 1) / 8192) + 0.5),  k = 0 … 1023

The values are committed in ``rtl/ipr_bx_sine_rom.v`` and
``dv/unit/band_extract/bx_tables.h``, both written by
``scripts/gen_bx_filters.py``. No entry lies within 10^-6 of a rounding
boundary, so any double-precision evaluation of the formula gives the same
table.

The top 12 bits of the phase address the table. With p = φ[31:20], the
quadrant q = p[11:10] and a = p[9:0], the sine s and cosine c are:

.. list-table::
   :header-rows: 1

   * - q
     - s
     - c
   * - 0
     - T[a]
     - T[1023 - a]
   * - 1
     - T[1023 - a]
     - -T[a]
   * - 2
     - -T[a]
     - -T[1023 - a]
   * - 3
     - -T[1023 - a]
     - T[a]

These are sin and cos of 2π·(p + 0.5) / 4096 scaled by 32767. The phase bits
below bit 20 are not used.

Mixer
~~~~~

The mixer multiplies x = xI + j·xQ by c - j·s:

    yI = sat16((xI·c + xQ·s + 2^14) >> 15)

    yQ = sat16((xQ·c - xI·s + 2^14) >> 15)

Each sum is formed exactly in 32 bits (its magnitude is below 2^31). A
full-scale input can exceed the s16 range after rotation (|x| up to
2^15·√2), and it is then saturated.

Decimation filters
~~~~~~~~~~~~~~~~~~

Three symmetric FIR filters of odd length N = 2L + 1 are used. Their integer
taps h[0] … h[N-1] are committed in ``dv/unit/band_extract/bx_tables.h`` and
in ``rtl/ipr_bx_coef_*.v``, written by ``scripts/gen_bx_filters.py``. Every
filter has a DC gain of exactly 2^15 (the taps sum to 32,768).

.. list-table::
   :header-rows: 1

   * - Filter
     - M
     - N
     - L
     - Sum of abs(h)
     - Use
   * - ``hb``
     - 2
     - 67
     - 33
     - 55,860
     - Half-band, decimation 2, last stage of decimation 12
   * - ``d3``
     - 3
     - 89
     - 44
     - 59,040
     - Decimation 3, first stage of decimation 12
   * - ``hbs``
     - 2
     - 19
     - 9
     - 42,944
     - Half-band, second stage of decimation 12

Taps h[0] to h[L] follow (h[N-1-j] = h[j]):

::

  hb   1 0 -3 0 8 0 -17 0 32 0 -56 0 91 0 -142 0 212 0 -308 0 439 0 -619
       0 873 0 -1257 0 1914 0 -3371 0 10395 16384
  d3   1 2 0 -4 -6 0 11 14 0 -21 -26 0 38 46 0 -64 -75 0 101 116 0 -152
       -173 0 223 253 0 -322 -363 0 461 521 0 -669 -763 0 1014 1188 0
       -1732 -2198 0 4486 9018 10918
  hbs  7 0 -141 0 706 0 -2403 0 10022 16386

A stage with decimation M and input samples u[n] produces

    v[m] = sat16((Σ h[j]·u[m·M + L - j] + 2^14) >> 15),  j = 0 … N - 1

so output m is centred on input m·M. The sum is exact in a signed 32-bit
accumulator because the sum of abs(h) stays below 2^16. The order of
accumulation does not matter.

Chains and grid
~~~~~~~~~~~~~~~

Stage inputs are indexed from S, so that every stage has an output centred
on S. With y(t) the mixer output, the chain of each mode is:

.. list-table::
   :header-rows: 1

   * - Mode
     - Chain
     - Output i
   * - 1
     - none
     - y(S + i)
   * - 2
     - ``hb`` on u[n] = y(S + n)
     - v[i]
   * - 3
     - ``d3`` on u[n] = y(S + n)
     - v[i]
   * - 12
     - ``d3`` on y(S + n), then ``hbs`` on its outputs, then ``hb`` on
       those
     - v[i] of ``hb``

Output i of every mode is centred on input S + D·i. The kept samples are
i = 0 to NREP·2^FFT_LOG2 - 1, which is ``bx_index``.

The input window of output i is S + D·i - G to S + D·i + G, where G is the
group delay in input samples:

.. list-table::
   :header-rows: 1

   * - Decimation
     - G (input samples)
     - A
     - Support limit
   * - 1
     - 0
     - 256
     - 128
   * - 2
     - 33
     - 256
     - 128
   * - 3
     - 44
     - 2,048
     - 1,024
   * - 12
     - 269 (44 + 3·9 + 6·33)
     - 2,048
     - 1,024

G is below both A and the support limit, so every kept output depends only
on inputs from the arm point to the last kept sample plus the support. A
model may take y(t) as zero before the arm point, and the hardware's filter
state from earlier occasions never reaches a kept output.

Response
~~~~~~~~

The passband is flat to 85% of the output Nyquist frequency, and every
input frequency that aliases into it is attenuated by at least 60 dB. The
figures of the designs, computed from the quantised taps, are:

.. list-table::
   :header-rows: 1

   * - Filter
     - Passband edge (of input rate)
     - Ripple
     - Stopband edge (of input rate)
     - Stopband
   * - ``hb``
     - 0.2125
     - +0.0011 / -0.0020 dB
     - 0.2875
     - -72.7 dB
   * - ``d3``
     - 0.1417
     - +0.0009 / -0.0051 dB
     - 0.1917
     - -68.5 dB
   * - ``hbs``
     - 0.1063
     - +0.0028 / -0.0005 dB
     - 0.3938
     - -73.9 dB

In decimation 12, ``d3`` and ``hbs`` only need to reject the bands that
fold onto the final passband (±4.352 MHz), which lie far inside their
stopbands. The oscillator's 12-bit phase limits its spurs to about -72 dBc.
The testbench measures the response of the whole chain with tones and
requires a passband within ±0.1 dB and alias rejection of at least 60 dB.

Damage
~~~~~~

An occasion is marked bad (``bad_set``) when a stream in its mask delivers a
damaged sample at any count from the arm point to the last kept sample plus
the support limit of the table above. A stream that is damaged at the arm
point delivers a damaged sample there, so it is covered by the same rule.
