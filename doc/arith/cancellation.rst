Successive cancellation
-----------------------

An occasion with a descriptor field ``K`` above zero is searched twice. The
first search finds the strongest preambles of every frequency occasion, the
canceller subtracts them from the stored spectra, and the second search runs
on what remains (the residual). The order of the phases and what a record
holds are given in :doc:`interface` (Successive cancellation). This section
fixes the numbers. The symbols are those of the correlation path and the
detection sections, and K below is the descriptor field.

Selection
~~~~~~~~~

Selection takes the decisions of the first search of one frequency occasion
f. For a detected preamble p, P_w is the power of its strongest kept peak
in its profile's units, e_p the exponent of that profile, noise_p the
profile's noise floor (see `Noise floor and threshold`_), b_p and x256 the
peak's bin and refined position (see `Interpolation`_), and P_rep its record
power ``P_w >> (E - e_p)`` with the first search's record exponent E of f.
Preamble p is a candidate when all three hold:

1. The strongest kept peak of p is held by its main window (κ = 0) after
   the assignment to a window, so a preamble seen only through an alias
   window is never cancelled.
2. P_w ≥ T_γ with T_γ = (γ·noise_p) >> 8 (u32 by u24, an unsigned 56-bit
   product shifted to 48 bits), γ being the occasion's copy of ``GAMMA``.
3. p is below ``NPRE``.

The selected preambles are the K candidates with the largest P_rep, ties
going to the lower p. P_rep is the power that the first search's record would
carry, so it is known when the detector passes over the entries of f after
the last profile of f. They fill slots j = 1 to K in decreasing P_rep, and
slots beyond the number of candidates are empty. A slot carries the root slot
r_j of p and its position

    x_j = x256 mod 2^(m + 8)

the refined position in 1/256 of a bin taken modulo the profile
(x256 = 256·b_p + q_c is negative at b_p = 0 when q_c is).

Phase ramp
~~~~~~~~~~

A peak at profile position d = x_j/256 bins is the spectrum
h·X_u[n]·exp(-j·2π·n·d/M), in the index conventions of the correlation path
(element n, inverse transform of size M = 2^m). The ramp of slot j at element
n (0 to L - 1) is taken from an exact phase in 1/2^(m + 8) of a turn,

    φ_j[n] = (n·x_j) mod 2^(m + 8)

    i_j[n] = ((φ_j[n] + 2^(m - 5)) >> (m - 4)) mod 4096

and i_j[n] indexes the quarter-wave table of `Root sequence generation`_
(quadrant i[11:10], offset i[9:0], the lane output by quadrant as given
there), which gives T_I and T_Q. The ramp is the conjugate,

    E_I = T_I,   E_Q = -T_Q

as s16, so that E ≈ (2^15 - 1)·exp(-j·2π·n·x_j/(256·M)). The accumulation
is exact modulo 2^(m + 8), so the ramp has no drift along the sequence. The
table step is 1/4096 of a turn.

Reference of a slot
~~~~~~~~~~~~~~~~~~~

With X the root generator's word of element n for root slot r_j (s16 I and
Q, see `Root sequence generation`_), the slot's reference is

    g_I = sat16( (X_I·E_I - X_Q·E_Q + 2^14) >> 15 )

    g_Q = sat16( (X_I·E_Q + X_Q·E_I + 2^14) >> 15 )

with each product signed 32 bits and each sum signed 33 bits.

Estimate
~~~~~~~~

The spectrum of stream s and frequency occasion f in the store is r^(0)[n],
the kept 18-bit words y_I, y_Q of `Subcarrier extraction`_, in the units of
2^e_F(s). Slots are taken in order j = 1 to K, each on the residual
r^(j-1) that the earlier slots of the same stream left. The correlation
with the reference,

    c_I = Σ_n ( r_I[n]·g_I[n] + r_Q[n]·g_Q[n] )

    c_Q = Σ_n ( r_Q[n]·g_I[n] - r_I[n]·g_Q[n] ),   n = 0 … L - 1

is exact: each product is signed 34 bits, each element's sum signed 35 bits
and the total a signed 46-bit value. The channel estimate, in 1/4 of a store
unit, is

    h_I = sat21( (c_I·R_L + 2^(n_L + 35)) >> (n_L + 36) )

    h_Q = sat21( (c_Q·R_L + 2^(n_L + 35)) >> (n_L + 36) )

with R_L the 24-bit reciprocal of `Windows`_ and n_L the bit length of L, so
that h ≈ 4·c/(2^15·L). The shift is arithmetic, which rounds half up. The
product of a 46-bit and a 24-bit value is signed 70 bits. sat21 clips to
[-2^20, 2^20 - 1]. It is never reached, because |h| stays below about
741,000 for any stored words, and it only fixes the width. An empty slot has h = 0.

Subtraction
~~~~~~~~~~~

For every element,

    s_I = h_I·g_I - h_Q·g_Q,   s_Q = h_I·g_Q + h_Q·g_I      (signed 38 bits)

    r^(j)_I[n] = sat18( r^(j-1)_I[n] - ((s_I + 2^16) >> 17) )

    r^(j)_Q[n] = sat18( r^(j-1)_Q[n] - ((s_Q + 2^16) >> 17) )

sat18 clips to [-131072, 131071]. An empty slot leaves every word as it was,
because its h is zero. It still takes the time of a full slot, root sequence
included (root slot 0 of the occasion is requested for it), so that the
phase lasts the same whatever the first search found. The residual r^(K) replaces the stored words of (f, s)
in place. Words of the store that hold no element of f (the bins before
``BIN[f]`` in the first word and after element L - 1 in the last) keep their
values.

Residual normalisation
~~~~~~~~~~~~~~~~~~~~~~

The normalisation shift of (f, s) is formed afresh from the 2L words of
r^(K) by the rule of `Subcarrier extraction`_ (sh' = 17 - B', with B' the
bit length of the OR of the one's complement magnitudes). The second search
uses sh' in place of sh, and the exponent e_F(s) of the stream is unchanged:
its input exponent is ``sat8(e_F(s) - sh'(f, s) + 1)``.

Second search
~~~~~~~~~~~~~

The second search forms profiles, noise floors, thresholds, windows, peaks
and interpolations from the residual exactly as the first search does. One
step is added before the strongest kept peak of each preamble is taken. For
profile (f, r) the cancelled peaks are the selected slots of f with root slot
r. A cancelled peak keeps its first-search bin b_c, power P_c and profile
exponent e_c, and enters the second search at the power

    P'_c = min(2^32 - 1, P_c·2^(e_c - e_2))   if e_c ≥ e_2

    P'_c = P_c >> (e_2 - e_c)                  otherwise (zero for shifts of 32 or more)

with e_2 the exponent of the second-search profile. A second-search peak at
bin b with power P is removed when, for some cancelled peak of its profile,
with dist the cyclic bin distance between b and b_c and x = (dist·L) >> m,

    x = 0,   or   P < (P'_c·Λ[x]) >> 16

Λ is the table of `Leakage mask`_. x = 0 is the main lobe of the cancelled
peak (a distance below M/L bins, which always includes the neighbouring
bins). The rule removes the skirt left by a delay error and the further
paths next to the cancelled path, as far as the mask reaches. It is applied
together with the leakage mask of the second search's own peaks, and a peak
removed by either is no detection. Every slot of the frequency occasion is
tested, empty slots and slots of other roots giving no removal, so the test
takes the same time whatever was selected, and the detector's constants
C_D, T_DS and T_DL hold for the second search as for the first. The masking set of the second search's
own peaks is formed as in the first search, from its own peaks only, and a
peak removed by the skirt rule stays in it, as a peak removed by the mask
does in the first search.

Merge
~~~~~

Entry p of the record of f is the first-search entry of p when p was
selected (``CANCELLED`` set, ``DET`` set, ``DELAY`` and ``POWER`` of the
first search, the power at the first search's exponent E), and the
second-search entry otherwise. ``NOISE`` and ``EXP`` are those of the second
search, word 6 holds the first search's noise and word 7 its exponent E.

Double precision
~~~~~~~~~~~~~~~~

The double-precision mode follows the same steps with exact phasors
exp(+j·2π·r(n)/L) and exp(-j·2π·n·x_j/(256·M)) in place of the table values,
h = c/L with unit-magnitude references, and no rounding or saturation. Its
spectra are kept in double precision, and its selection uses the positions
and powers of its own first search.
