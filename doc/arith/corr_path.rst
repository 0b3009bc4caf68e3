Correlation path
----------------

The correlation path turns the forward transform of every (occasion, stream)
into one power delay profile per (frequency occasion, root), summed over the
streams of the occasion's mask. All shifts below are arithmetic. A rounding
right shift by d means ``(x + 2^(d-1)) >> d`` for d > 0 and leaves x as it is
for d = 0. Every intermediate is exact unless a step names a rounding or a
saturation.

Symbols
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Symbol
     - Meaning
   * - N
     - Forward transform size, 2^FFT_LOG2 (2048, 4096 or 8192).
   * - M
     - Inverse transform size, 2^IFFT_LOG2: 256 for L = 139, 1024 for 571
       and 839, 2048 for 1151.
   * - L
     - Sequence length L_RA.
   * - F
     - Number of frequency occasions, 2^FDM_LOG2.
   * - R
     - Number of roots, ``NROOT``.
   * - BIN[f]
     - First subcarrier of frequency occasion f, signed, from the context
       header.
   * - S
     - Streams of ``SMASK`` in increasing order, s_1 < s_2 < ... < s_K.
   * - e_F(s)
     - ``fout_exp`` of the forward job of stream s.

Subcarrier extraction
~~~~~~~~~~~~~~~~~~~~~

Sequence element n (0 to L - 1) of frequency occasion f and stream s is the
forward transform output of bin ``(BIN[f] + n) mod N``, its I and Q as the
18-bit words ``fout_data`` (y_I, y_Q), standing for ``(y_I + j y_Q) 2^e_F(s)``.
The kept words are stored unchanged.

The normalisation shift of (f, s) is chosen from the 2L kept words. For each
word v its one's complement magnitude is ``m(v) = v`` for v >= 0 and
``m(v) = -v - 1`` for v < 0 (0 to 2^17 - 1). With ``B`` the number of
significant bits of the bitwise OR of m(v) over all 2L words (0 when the OR
is zero),

    sh(f, s) = 17 - B   (0 to 17)

so that ``v·2^sh`` is still a signed 18-bit value for every kept word.

The normalised 16-bit element is

    a = sat16( (v·2^sh + 2) >> 2 )

for each of y_I and y_Q, where sat16 clips to [-32768, 32767]. The element
stands for ``(a_I + j a_Q)·2^(e_F(s) - sh + 2)``.

Conjugate multiply
~~~~~~~~~~~~~~~~~~

The root generator gives X_u[n] as 16-bit x_I, x_Q (the phasor times
2^15 - 1), which here stands for
``(x_I + j x_Q)·2^-15``. For n = 0 to L - 1 the products

    p_I = a_I·x_I + a_Q·x_Q

    p_Q = a_Q·x_I - a_I·x_Q

are formed exactly (each product signed 32 bits, the sum signed 33 bits), and
the transform input is

    z_I = sat18( (p_I + 2^13) >> 14 ),   z_Q = sat18( (p_Q + 2^13) >> 14 )

with sat18 clipping to [-131072, 131071]. Points n = L to M - 1 are zero
(zero padding). The job's input exponent is

    in_exp = sat8( e_F(s) - sh(f, s) + 1 )

where sat8 clips to [-128, 127], so that ``z·2^in_exp`` equals
``Y[n]·conj(X_u[n])`` up to the roundings above.

Inverse transform
~~~~~~~~~~~~~~~~~

The M points go through the inverse transform with ``in_inverse`` set. Its
arithmetic is given in the transform section. Its outputs w[k] (k = 0 to
M - 1, 18-bit w_I and w_Q) and the job's exponent e_I stand for
``w[k]·2^e_I``, which approximates
``sum_n z[n] exp(+j 2 pi n k / M)·2^in_exp``. The correlation path takes w
and e_I from the transform as they are.

Power
~~~~~

The power of bin k is exact, unsigned 36 bits:

    p[k] = w_I^2 + w_Q^2

and stands for ``p[k]·2^(2 e_I)``.

Sum over streams
~~~~~~~~~~~~~~~~

The streams of one profile are added in increasing stream order. Each stream
s_i brings its term exponent ``t_i = 2 e_I(s_i) + 6`` and the profile carries
a running exponent E_i and running sum A_i[k] (unsigned 32 bits):

    E_1 = t_1,   A_1[k] = rsh(p_1[k], E_1 - 2 e_I(s_1))

    E_i = max(E_(i-1), t_i)

    A_i[k] = sat32( rsh(A_(i-1)[k], E_i - E_(i-1)) + rsh(p_i[k], E_i - 2 e_I(s_i)) )

where rsh is the rounding right shift defined above and sat32 clips to
2^32 - 1. The shift of p is at least 6, so one term is at most 2^29 and the
sum of eight terms can reach 2^32 only when every term is at its maximum,
which the saturation covers. Shifts of 37 and more give zero for both
operands. The exponents are computed without overflow.

The final profile is P[k] = A_K[k] with exponent E_K. ``pf_exp`` is
sat8(E_K), and ``P[k]·2^pf_exp`` approximates

    sum over s in S of | sum_n Y_s[n]·conj(X_u[n])·exp(+j 2 pi n k / M) |^2

with Y_s[n] the forward transform value of element n, X_u[n] the unit phasor
(root sequence word times 2^-15), and no 1/M scaling.

First-pass sum
~~~~~~~~~~~~~~

``pf_sum`` is the exact sum of P[k] over k = 0 to M - 1, unsigned 48 bits,
in the units of ``pf_exp``.

Profile word layout
~~~~~~~~~~~~~~~~~~~

Word w (0 to M/4 - 1) of a profile holds P[q·M/4 + w] in bits
``[32q+31:32q]`` of ``pb_rd_data`` for q = 0 to 3. The detector reads words
``pf_base`` to ``pf_base + M/4 - 1``.

Profile order
~~~~~~~~~~~~~

Profile j = f·R + r belongs to frequency occasion f and root slot r.
Profiles are announced in increasing j, and ``pf_last`` is set on
j = (f + 1)·R - 1 of every f.
