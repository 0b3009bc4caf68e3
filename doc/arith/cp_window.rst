CP window
---------

The kept samples of an occasion are summed over the repetitions into the
input ring, one block of N points per stream, and every stream's block is
then sent to the forward transform as one job. N = 2^FFT_LOG2 from the
context header.

Repetition sum
~~~~~~~~~~~~~~

Kept sample ``bx_index`` = i of stream s belongs to repetition r = i >> FFT_LOG2
and position p = i mod N. With x_r[p] the 16-bit I and Q of ``bx_data``,

    R_s[p] = x_0[p] + x_1[p] + ... + x_(NREP-1)[p]

exactly, for each of I and Q. Repetition 0 writes the ring and every later
repetition adds to it. Twelve terms of 16 bits stay within the signed
20 bits of the ring, so the sum never saturates.

Normalisation
~~~~~~~~~~~~~

The shift of stream s is chosen from the 2N final words v of R_s (I and Q of
every position). The one's complement magnitude of a word is ``m(v) = v`` for
v >= 0 and ``m(v) = -v - 1`` for v < 0 (0 to 2^19 - 1). With B the number of
significant bits of the bitwise OR of m(v) over the 2N words (0 when the OR
is zero),

    sh = B - 17   (-17 to 2)

and every word becomes the 18-bit transform input

    y = v·2^(-sh)                        for sh <= 0

    y = sat18( (v + 2^(sh-1)) >> sh )    for sh > 0

where sat18 clips to [-131072, 131071]. Only a positive word that rounds up
to 2^17 is clipped. The job's exponent is ``fin_exp`` = sh, so y·2^fin_exp
approximates R_s[p] in units of the ``bx_data`` LSB.

Jobs
~~~~

After the last kept sample of the occasion has been summed, the window issues
one job for every stream of ``SMASK`` in increasing stream order, back to
back. A job carries the N positions in natural order, four a beat (position
4b + j in lane j of beat b), with ``fin_tag`` the occasion's tag,
``fin_stream`` the stream, ``fin_log2n`` = FFT_LOG2 and ``fin_exp`` = sh of
that stream. Stream order lets the correlator start on the lowest stream as
soon as its spectrum is complete.

Ring layout
~~~~~~~~~~~

Each stream owns three one-port banks (thirds) of 1,024 words. A word holds
four consecutive positions (4w to 4w + 3), I and Q of 20 bits each, 160
bits. An occasion starts at a third B and puts word w of stream s in third
(B + (w >> 10)) mod 3 at address w mod 1024. The next occasion starts at
third (B + 1) mod 3 after an occasion of 2048 or 4096 points and at
(B + 2) mod 3 after one of 8192 points. B is 0 after reset.

Word operations come from the kept samples. Four samples of one stream make a
word, so a stream's word operations are at least four clocks apart. A word of
repetition 0 is written in one cycle. A later repetition reads its word and
writes the sum three cycles later, and the repetition's other words do not
use the bank in between. The two lanes of a cycle carry different streams and so
use different banks. Transform reads take one word a clock from the banks of
the previous occasion.

A transform read and a word operation meet in a bank only if the two
occasions share a third. Three thirds hold an 8192-point block and any block
after it, so consecutive occasions share a third only when both have 8192
points, and then the new occasion reaches the old one's first third only with
kept sample 4096. An occasion two later can reach it when a short occasion
lies between two 8192-point occasions. Every occasion keeps at least 16,384
clocks of samples (the 2048-point modes keep at most one sample per stream
every eight clocks, the larger modes one every four), and occasions are at
least 385 kept samples apart (the filter support and the arm lead). The old
occasion's jobs start within the window's pipeline delay of its last kept
sample and read its first third in the first 1,024 beats of each of at most
eight back-to-back jobs, so the last such read comes 15,360 beats after the
first job starts. That is more than 2,000 clocks before either occasion can
write the third. The guarantee holds only while the transform takes the jobs
without stalls. A bound checker flags any clash in simulation.
