Detection
---------

The detector works on one power delay profile at a time. A profile has
M = 2^m bins (m = ``pf_log2n``), bin b holds the u32 power P[b] at the
profile exponent e_p (``pf_exp``, two's complement), and ``pf_sum`` is the
sum of all M bins. The occasion supplies L (``LCODE``), the forward size
N_FFT = 2^f (``FFT_LOG2``), the decimation D (1, 2, 3 or 12 for ``DEC``
codes 0 to 3), and α and β as unsigned 8.8 values from its arm-time copy.
Indices of bins are taken mod M throughout, so bin M - 1 and bin 0 are
neighbours.

Lag convention
~~~~~~~~~~~~~~

A preamble with cyclic shift C_v received d sequence samples late has its
correlation peak at lag (d - C_v) mod L, which is profile position
((d - C_v) mod L)·M/L in bins. The correlation path must produce profiles
with this sign. Bin b covers the lag cell

    λ(b) = (b·L) >> m

which is exact, so bin b lies at or after lag c exactly when λ(b) ≥ c. Every
cell holds one or two bins because L < M < 2L.

Noise floor and threshold
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Value
     - Definition
     - Width
   * - A
     - min(``pf_sum`` >> m, 2^32 - 1)
     - u32
   * - T_α
     - (α·A) >> 8
     - u40
   * - N_s, N_c
     - sum and count of the bins with P[b] < T_α
     - u43, u12
   * - noise_p
     - floor(N_s / N_c), or A if N_c = 0
     - u32
   * - T_β
     - (β·noise_p) >> 8
     - u40

The quotient is the exact floor of the division. It is produced by an
iterative restoring divider, one quotient bit a clock.

Windows
~~~~~~~

Each preamble p whose root slot equals the profile's root slot has a main
window and ``NALIAS`` alias windows (kind κ = 0, 1, 2). Window κ belongs to
the cyclic shift s_κ = (C_v + A_κ) mod L with A_0 = 0, A_1 = ``ALIAS0`` and
A_2 = ``ALIAS1``. C_v and the alias offsets must be below L. Its length is
N = ``NCS``, or N = L when ``NCS`` is 0 or at least L. Its start lag is
c = (L - s_κ) mod L, and bin b belongs to it if and only if

    (λ(b) - c) mod L < N

and no boundary bin other than b_s lies in window order from b_s up to and
including b. The first bin of
the window, b_s, is the lowest bin with λ(b) = c, and the window order runs
from b_s upwards mod M. For N < L the end bin is the lowest bin with
λ(b) = (c + N) mod L. The boundary bins of a profile are the first bins of
all its windows and the end bins of its windows with N < L. A window
therefore stops at the next boundary, which changes nothing for windows that
do not overlap. For N = L and no other window the window is the whole
profile in that order. Windows of one profile are numbered by their ordinal
o = 3·i + κ, where i is the position of the preamble among the profile's
preambles.

A bin that belongs to no window of the profile is uncovered. A window can
take its peak one bin outside its own bins, on an uncovered bin next to its
first bin or at its end bin, because a preamble at either end of its zone
has its highest bin there when the window's edge lies within half a bin of
that bin. For example, L = 139 with four preambles of N_cs = 34 leaves lags
34 to 36 uncovered, and the window of C_v = 102 starts at lag 37, bin 69,
whose fractional position is 68.14 bins.

The fractional position of a lag x in 1/256 of a bin is

    S256(x) = (x·R_L + 2^(h - 1)) >> h,  h = n_L + 15 - m,  0 ≤ x < 2L

with n_L from `Per-length constants`_ and the 24-bit reciprocal
R_L = floor((floor(2^(n_L + 24) / L) + 1) / 2):

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - L
     - 139
     - 571
     - 839
     - 1151
   * - R_L
     - 15449523
     - 15043668
     - 10238301
     - 14926038

R_L is eight bits longer than K_L because the rounding of K_L alone moves
S256 by up to 1/100 of a bin at the end of a long profile, which is about
one sample at 1.25 kHz subcarrier spacing.

Peaks
~~~~~

For every window the maximum of its bins is found, at bin b_w, the first
bin in window order that holds it. The peak bin b_p is

- b_s - 1, if b_w = b_s, bin b_s - 1 is uncovered and P[b_s - 1] ≥ P[b_s],
- otherwise the end bin b_e, if N < L, b_w + 1 = b_e, b_e is uncovered and
  P[b_e] > P[b_w],
- otherwise b_w.

P_w = P[b_p] is the window's maximum. The window gives a peak if both hold:

1. P_w > T_β.
2. P_w > P[b_p - 1] and P_w ≥ P[b_p + 1] (a local maximum, compared with the
   neighbours whether or not they are in the window).

A plateau of equal bins therefore gives a peak only at its first bin, and
two windows that meet at a plateau give one peak between them.

Interpolation
~~~~~~~~~~~~~

With l = P[b_p - 1], c0 = P[b_p] and r = P[b_p + 1]:

    num = r - l  (signed)              den = 2·(2·c0 - l - r) ≥ 2
    s = max(0, bitlen(den) - 16)       n' = |num| >> s,  d' = den >> s
    q = min(128, floor((512·n' + d') / (2·d')))

q is n'/d' in 1/256 of a bin, rounded half up. It is produced by a pipelined
divider with nine restoring stages, one quotient bit each, which gives
q_9 = floor(512·n' / d'), followed by q = (q_9 + 1) >> 1 and the limit.
Both forms are equal, and q_9 ≤ 256 because n' ≤ d'/2. The bias-corrected
offset is

    q_c = sign(num)·B_L[q]     (1/256 bin, -128 to 128, q_c = 0 if num = 0)

The table B_L has 129 entries for each length (M is fixed by L in the mode
table: 256, 1024, 1024 and 2048 for L = 139, 571, 839 and 1151). It is
generated by ``scripts/gen_det_tables.py`` from the ideal power profile of
an undelayed preamble,

    G(x) = (sin(π·x·L/M) / (L·sin(π·x/M)))^2,  G(0) = 1

For a true offset t, the three-point estimate is
e(t) = (G(1 - t) - G(-1 - t)) / (2·(2·G(-t) - G(-1 - t) - G(1 - t))).
B_L[k] = floor(256·t_k + 1/2), where t_k in [0, 1/2] solves e(t_k) = k/256
by 60 steps of bisection, and t_k = 1/2 when e(1/2) < k/256.

The refined position of the peak is x256 = 256·b_p + q_c (1/256 bin).

Delay precision
~~~~~~~~~~~~~~~

The precision of any delay estimate is limited by the Cramér-Rao bound. A
stream s receives the sequence on L subcarriers of spacing Δf with unit
magnitude, a complex gain a_s and white noise of variance σ² per subcarrier.
With the gains unknown and the subcarriers centred, the Fisher information
on the delay τ is

    J = Σ_s (2·|a_s|²/σ²)·Σ_k (2π·Δf·k)²,  k = -(L - 1)/2 … (L - 1)/2

and the bound is var(τ) ≥ 1/J. With the correlation peak-to-noise ratio
ρ_s = L·|a_s|²/σ² of stream s and Σ_k k² = L·(L² - 1)/12,

    σ_τ ≥ 1 / (2π·B_rms·sqrt(2·Σ_s ρ_s)),  B_rms = Δf·sqrt((L² - 1)/12)

A peak is scored for accuracy when its power is at least four times T_β,
that is 4·β/256 = 40 times the noise floor for β = 10. With S streams of
equal power this is ρ_s = 39 in each stream. The bound at that level, in
samples at 122.88 Msps, is computed and printed by ``make model-accuracy``:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Mode
     - 1 stream
     - 4 streams
     - 8 streams
   * - Formats 0 to 2, 1.25 kHz, L = 839
     - 7.31
     - 3.66
     - 2.59
   * - Format 3, 5 kHz, L = 839
     - 1.83
     - 0.91
     - 0.65
   * - Short formats, 15 kHz, L = 139
     - 3.68
     - 1.84
     - 1.30
   * - Short formats, 30 kHz, L = 139
     - 1.84
     - 0.92
     - 0.65
   * - Short formats, 15 kHz, L = 1151
     - 0.44
     - 0.22
     - 0.16
   * - Short formats, 30 kHz, L = 571
     - 0.45
     - 0.22
     - 0.16

The bound ignores two effects that move it by a few decibels at the scoring
level. The noise floor averages only the bins below T_α, about 0.84 of the
mean noise for α = 3, which lowers ρ for a given threshold. A peak between
two bins is seen below its true height, by up to 2.4 dB for L = 839, which
raises ρ for a given bin power.

The three-point estimate with its bias table reaches the bound. Over the
peaks scored by ``make model-accuracy`` in every mode and at 1, 4 and 8
streams, the rms delay error of the double-precision mode divided by the
bound at each peak's own ρ (taken as its power over the noise floor, less
one) lies between 0.75 and 1.15. A better interpolator can therefore not
bring the modes whose bound at the scoring level is near or above 2 samples
within ±2 samples, and none is proposed. Those modes are met only at higher
signal-to-noise ratios or with more streams.

Assignment to a window
~~~~~~~~~~~~~~~~~~~~~~

A peak is first held by the window w that found it. With

    rel = 256·(b_s + j) + q_c - S256(c)
    len = S256(c + N) - S256(c)

where j is the place of b_p counted from b_s, that is -1 for b_p = b_s - 1
and (b_p - b_s) mod M otherwise, and
the edge tolerance

    E256 = floor(2^(m + 9 - f) / D)

which is the largest number of 1/256 bins within two samples at 122.88 Msps
(5 at 1.25 kHz, 21 at 5 kHz, 16 for L = 139 at 15 kHz, 32 for L = 139 at
30 kHz and 128 for L = 571 and 1151), a peak of a window with N < L is
assigned by its interpolated position, with the window boundary taken E256
before the window's end:

- When rel + E256 ≥ len, the peak lies within two samples of the window's
  end and moves forward to the next window: the window of the profile with
  the lowest ordinal whose start lag is (c + N) mod L. Its position in the
  new window is rel - len.
- When rel + E256 < 0, the peak lies more than two samples before the
  window's start and moves back to the previous window: the window of the
  profile with the lowest ordinal and N' < L whose end lag
  (c' + N') mod L is c. Its position in that window is rel + len', where
  len' = S256(c' + N') - S256(c') is that window's length.

If no such window exists, the peak stays. A peak moves at most once.
Because b_s is never before the fractional start, rel is below zero only by
the interpolation offset, the rounding of S256 and the step to b_s - 1, so a
backward move needs a peak at b_s or b_s - 1 whose interpolated position
lies more than E256 before the window's start. From b_s - 1 this happens
only when windows overlap, because otherwise no window ends at lag c.

An uncovered bin can be both the end bin of one window and the bin before
the first bin of another (a gap of one bin), so both can take their peak
there. Each window then keeps the peak only on its own side of the gap's
midpoint, measured with the one-lag widths

    G_e = (S256((c + N + 1) mod L) - S256(c + N)) mod 256·M
    G_s = (S256(c) - S256((c - 1) mod L)) mod 256·M

after its end and before its start. In a gap of one bin, a window whose peak
stepped to its end bin keeps it only if 2·(rel - len) < G_e, and one whose
peak stepped to b_s - 1 keeps it only if 2·rel + G_s ≥ 0. Elsewhere a
stepped peak is kept. The two tests split the gap at the
same point, except that S256(c + N) with c + N ≥ L can differ from the
position of (c + N) mod L plus 256·M by one unit of rounding. A window that
does not keep its peak gives no peak, also for the leakage mask.

The delay in 1/256 bin is t256 = max(0, rel) if the peak stays,
max(0, rel - len) if it moved forward and rel + len' if it moved back. A
peak whose interpolated position lies up to two samples before a window
start is therefore reported in that window with a delay of zero, whichever
window found it, and a peak further inside the previous window is reported
there, so that a preamble delayed to the end of its own zone keeps its
index. A preamble delayed into the last two samples of its zone is
reported as the next preamble with a delay of zero, because within the
delay tolerance it cannot be told apart from that preamble undelayed.

Leakage mask
~~~~~~~~~~~~

A peak o is stronger than a peak c if P_o > P_c, or P_o = P_c and o was found
by a window of lower ordinal. The four strongest peaks of the profile (fewer
if there are fewer) are the masking set. A peak c is removed as leakage when
a stronger peak o of the masking set satisfies

    P_c < (P_o·Λ[x]) >> 16,  x = (dist·L) >> m

where dist is the cyclic distance min(|b_c - b_o|, M - |b_c - b_o|) of their peak bins.
Λ has 32 entries, u16, generated by ``scripts/gen_det_tables.py``:

    Λ[0] = 65535,  Λ[x] = min(65535, floor(65536·4/(π·x)^2)) for x = 1 … 31

and Λ[x] = 0 for x ≥ 32. The mask sits 6 dB above the 1/(π·x)^2 envelope of
the sidelobes of G, so a sidelobe of a strong preamble is never reported,
while a second preamble on the same root more than about seven sequence
samples away is masked only when it is at least 20 dB weaker.

Decision and delay
~~~~~~~~~~~~~~~~~~

Preamble p is detected when at least one remaining peak is held by one of its
windows. The strongest such peak is taken. Its power is P_w, and its delay
in 1/16 of a sample at 122.88 Msps is

    delay = (t256·D·2^(f + 4) + 2^(m + 7)) >> (m + 8)

because one bin is N_FFT·D/M input samples. The delay is counted from the
start of the window that holds the peak, so a peak in an alias window is
reported from the alias window's start. A preamble that is not detected has
zero delay and zero power.

Windows of different preambles of one root should not overlap. When they
do, a window is cut where the next one starts or ends, and windows with the
same first bin share one maximum, so both preambles can be detected.

Frequency occasion exponent and noise
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A record has one exponent, E = the largest e_p of the frequency occasion's
profiles. A power found in a profile of exponent e_p is reported as
P_w >> (E - e_p), which is zero for shifts of 32 or more.

The record's noise floor averages the profile noise floors. Over the
profiles of the frequency occasion in arrival order, a running sum Σ (u38)
and exponent E' start from the first profile's noise_p and e_p and take each
further profile as

    Σ = (Σ >> (e_p - E')) + noise_p,  E' = e_p      if e_p > E'
    Σ = Σ + (noise_p >> (E' - e_p))                  otherwise

with shifts of 38 or more giving zero. Σ cannot overflow 38 bits, because a
frequency occasion has at most 64 profiles (``NROOT`` ≤ 64) and every term is
below 2^32. The reported noise is
floor(Σ / n), n being the number of profiles, computed by the iterative
divider. E' equals E at the end.
