Transform
---------

The forward transform and the inverse transform of the correlator are the
same core. A job of N = 2^n points (n = 8 to 13) is computed as four
interleaved transforms of M = N/4 points followed by one radix-4 step across
them. Every butterfly halves its result, so the core scales by 1/(2N) in
total and no input can overflow an intermediate or an output. All shifts are
arithmetic. ``rnd1(v) = (v + 1) >> 1`` and ``rnd15(v) = (v + 2^14) >> 15``.
Complex values are pairs of integers that are rounded component by component.

Symbols
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Symbol
     - Meaning
   * - n, N
     - Job size, ``in_log2n`` and 2^n.
   * - l, M
     - n - 2 and N/4, the size of one lane transform.
   * - x[i]
     - Input point i (0 to N - 1), signed 18-bit I and Q.
   * - e_in
     - ``in_exp``.
   * - br_b(t)
     - The b-bit reversal of t (bit i of t moves to bit b - 1 - i).

Twiddle table
~~~~~~~~~~~~~

All twiddle factors come from one table of 8192 points. For r = 0 to 1024 the
first octant holds

    Tc[r] = floor(2^15·cos(2π·r/8192) + 1/2)

    Ts[r] = floor(2^15·sin(2π·r/8192) + 1/2)

evaluated in double precision. These are 17-bit signed values (Tc[0] =
32768). Entry e (0 to 8191) is built by symmetry from q = e >> 11 and r = e
mod 2048. For r <= 1024 the base pair is (c0, s0) = (Tc[r], Ts[r]), and for r
> 1024 it is (c0, s0) = (Ts[2048 - r], Tc[2048 - r]). The quadrant then
gives (C[e], S[e]):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - q
     - C[e]
     - S[e]
   * - 0
     - c0
     - s0
   * - 1
     - -s0
     - c0
   * - 2
     - -c0
     - -s0
   * - 3
     - s0
     - -c0

The twiddle W(e) stands for exp(-j·2π·e/8192) ≈ (C[e] - j·S[e])·2^-15. The
product of a point v = a + j·b with W(e) is

    tw(v, e) = rnd15(a·C[e] + b·S[e]) + j·rnd15(b·C[e] - a·S[e])

with the products and sums exact. Because C[0] = 32768 and S[0] = 0,
tw(v, 0) = v exactly, and so is tw(v, 2048) = -j·v.

Input
~~~~~

Point i is sign-extended to 19 bits. An inverse job swaps I and Q of every
input point (v = Q + j·I) and of every output point, which turns the forward
kernel into the inverse one. Nothing else depends on the direction.

Lane transforms
~~~~~~~~~~~~~~~

Lane j (0 to 3) takes the M points u_j[m] = x[4m + j], m = 0 to M - 1, and
runs l radix-2 decimation-in-frequency stages on them in place. Stage k (k = 0
to l - 1) has the half span h = M/2^(k+1). For every group start g (a multiple
of 2h) and every i from 0 to h - 1, with a = u_j[g + i] and b = u_j[g + i + h],

    u_j[g + i]     = rnd1(a + b)

    u_j[g + i + h] = tw(rnd1(a - b), i·4096/h)

After the last stage (h = 1), u_j[t] holds the lane spectrum at bin br_l(t),
scaled by 2^-l.

Radix-4 step
~~~~~~~~~~~~

Output beat t (0 to M - 1) combines the four lanes at position t. With k' =
br_l(t) and f = br_11(t) (so that f = k'·2^(11-l)),

    z_0 = u_0[t],   z_j = tw(u_j[t], j·f)  for j = 1, 2, 3

    a_0 = rnd1(z_0 + z_2),   a_1 = rnd1(z_0 - z_2)

    a_2 = rnd1(z_1 + z_3),   a_3 = rnd1(z_1 - z_3)

    y_0 = rnd1(a_0 + a_2),   y_2 = rnd1(a_0 - a_2)

    y_1 = rnd1(a_1 + d),     y_3 = rnd1(a_1 - d)

where d = Im(a_3) - j·Re(a_3) is -j·a_3.

Output
~~~~~~

Lane q of beat t carries bin q·M + k' (``out_index``) with the value

    out = rnd1(y_q)

in 18 bits, I and Q swapped for an inverse job. The output exponent is

    out_exp = e_in + n + 1

taken modulo 2^8, so the caller must keep e_in at or below 113. The value
out·2^out_exp approximates sum_i x[i]·exp(∓j·2π·i·k/N)·2^e_in, with the minus
sign for a forward job, and there is no 1/N factor.

Range
~~~~~

No step saturates. An input point has a magnitude of at most 2^17·√2. Each
butterfly output is at most the mean magnitude of its operands plus the
rounding (at most √2/2), and a twiddle multiplies a magnitude by at most
1 + 2^-15 before rounding. After the 13 butterfly layers and 12 twiddle
products of the largest job the magnitude stays below 2^17·√2 + 100, which
fits the 19-bit intermediates, and the final rnd1 brings it below 2^17, so
the 18-bit output never overflows. All-extreme inputs and full-scale tones
give at most half of the output range.
