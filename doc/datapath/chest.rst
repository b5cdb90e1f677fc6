Channel estimation
------------------

The channel estimator (``pvl_chest``) stores the bins of both training
symbols, measures the phase slope of each symbol as it streams in, and
builds the channel and noise estimate in a second pass during the header
slot. The second pass removes the leakage that the sampling drift inside
each training body puts on neighbouring bins. For every header and data
symbol it measures the common gain and the
residual timing slope on the pilots, and then forwards k = 1 to 511 with the
received bin Y, the channel estimate H and the noise. It also gives the
initial SCO rate and the fine frame offset.

The configuration of a symbol is chosen by the epoch bit of its tag. The
fields used are ``SMOOTH`` (``CHEST_CTRL`` bits 2:0), ``CAL_EN`` (bit 8,
with the calibration table of the same epoch) and ``BACKOFF``.

Common operations
~~~~~~~~~~~~~~~~~

The following operations are used throughout. Angles are 16-bit values in
units of 2 pi / 2^16 (the ``pvl_sincos`` input and the ``pvl_cordic``
output), and every angle is taken modulo 2^16.

``rot(v, phi)``
    With ``(c, s)`` the ``pvl_sincos`` output for ``phi`` (Q1.14), the
    result is ``sat16(rnd(vr c - vi s, 14))`` and ``sat16(rnd(vr s + vi c,
    14))``.

``bitlen(u)``
    The number of bits of the unsigned value u up to its leading one
    (0 for u = 0).

``ones(v)``
    The one's-complement magnitude of a signed value: v itself when v is
    not negative, otherwise its bitwise complement (-1 - v).

``angle(z)``
    For a complex value z of any width, ``u = max(0, bitlen(ones(zr) |
    ones(zi)) - 15)``, where ``|`` is a bitwise OR. ``pvl_cordic`` takes
    ``x = zr >>> u`` and ``y = zi >>> u`` and its ``m_angle`` is the
    result. When z is zero the result is 0.

``slope(Y, X)``
    The lag-32 correlation ``sum Y[k] conj(Y[k-32]) X[k] X[k-32]`` over
    every k from 33 to 511 where both X[k] and X[k-32] are known, at full
    precision (40 bits per component). A delay of tau samples gives it the
    angle ``-2048 tau``, so one angle unit is 1/2048 sample and the range is
    plus or minus 16 samples.

The training values X[k] come from the training sequence of the interface
specification (bit j on the j-th active subcarrier, bit 0 gives +1). In the
ACO build only odd k are active, and the even bins carry no known value.

Training symbols
~~~~~~~~~~~~~~~~

Bins k = 1 to 511 of TRAIN1 and TRAIN2 are written to two RAMs (Y1 and Y2,
512 words of 32 bits with one read and one write port). Their pilot passes
are ignored. While each symbol streams in, two correlations are formed:
``P1 = slope(Y1, X)`` and ``P2 = slope(Y2, X)``, and the lag-256 forms
``Q1`` and ``Q2``, the same sums with k - 256 in place of k - 32 (k from 257
to 511, the older bin read back from the symbol's own RAM). The angles are
``a1 = angle(P1)``, ``b1 = angle(Q1)`` and ``b2 = angle(Q2)``.

The lag-256 angles wrap, but their difference ``d = wrap16(b2 - b1)`` is
``-16384`` times the delay of TRAIN2 against TRAIN1 in samples, without
ambiguity up to plus or minus 2 samples and eight times finer than the
lag-32 form. The initial SCO rate is pulsed on ``sco_init_valid`` once b2
is known:

``sco_init_rate = sat24(rnd(-964 d, 4))``

in 2^-30 samples per sample (964 / 16 approximates 2^16 / 1088).

Second pass
~~~~~~~~~~~

The second pass starts with ``sco_init_valid`` and reads every bin k = 1 to
511 of both RAMs in ascending k, one per clock, in both builds. Here
``rate`` is ``sco_init_rate``, and ``rot17(v, phi)`` is ``rot(v, phi)`` for
an 18-bit v with each component saturated to 17 bits instead of 16. For
every k:

==============  ===========================================================
Step            Value
==============  ===========================================================
angles          ``phi1 = rnd(-k a1, 5)``, ``phi21 = rnd(-k d, 8)``
align           ``Y2t = rot(Y2[k], phi21)``
sum, diff       ``A = Y1[k] + Y2t``, ``D = Y1[k] - Y2t`` (17 bits, exact)
drift           ``e[k] = sat16(rnd(k rate, 12))`` (2^-18 per sample)
source          ``P[k] = sat15(rnd(A e[k], 17))`` per component
==============  ===========================================================

phi21 moves TRAIN2 onto the timing of TRAIN1, so A is twice the average of
the two symbols and D is their difference, both still carrying the slope of
TRAIN1. P[k] is the drift of bin k over the body times A, in units of half
an LSB of A.

Above k = 511 the sources come from the mirror image of the spectrum. The
signal is real, so bin j above 512 holds ``conj(A[1024 - j])`` at the signed
frequency j - 1024, and its drift is ``(j - 1024) rate``. Its source is
therefore the negated conjugate of the source at 1024 - j:

==================  =======================================================
Bin j               Source P[j]
==================  =======================================================
1 to 511            ``sat15(rnd(A e[j], 17))`` as above
512                 0 (the Nyquist bin carries no signal)
513 to 607          ``(sat15(-Pr[1024 - j]), Pi[1024 - j])``
0 and below         0
==================  =======================================================

The real part saturates only when ``Pr[1024 - j]`` is -16384. Bin 0 has
no drift, and the mirrored sources below it are left out, because they
would be needed before the first source of the pass is formed. They would
lower the expected residual below k = 96 by at most 0.4 dB. Note that the
mirrored source must not be taken at the bin index j, which gives the drift
the wrong sign. That form flips every mirrored term and leaves about -27 dB
at k = 505 to 511, worse than leaving the terms out.

The leakage correction of bin k uses the sources of its 96 neighbours on
either side:

==============  ===========================================================
Step            Value
==============  ===========================================================
pairs           ``E[t] = P[k + t] - P[k - t]`` for t = 1 to 96 (16 bits)
taps            ``F[t] = rnd(c[t] E[t], 12)`` per component (17 bits)
kernel          ``T = sum F[t]`` over t = 1 to 96 (24 bits, exact)
corrected       ``A' = sat18(A + rnd(T, 1))``
slope removed   ``S = rot17(A', phi1)``
==============  ===========================================================

For each active k the pass then forms:

==============  ===========================================================
Step            Value
==============  ===========================================================
LS estimate     ``Hd = sat16(X[k] rnd(S, 1))``
noise           ``Nd = usat16(rnd(Dr^2 + Di^2, 5))``
==============  ===========================================================

so Hd is the slope-free LS estimate with the drift leakage removed, and Nd
is the noise variance of Y divided by 16 (``|D|^2 / 2 / 16``). The leakage
is the same in both symbols, so it cancels in D and needs no correction
there. In the ACO build the inactive bins enter the kernel through P but
give no Hd or Nd.

The coefficients are ``c[t] = floor(4096 (pi / 1024) cot(pi t / 1024) +
1/2)``, unsigned Q0.12, written to the RTL by ``scripts/gen_leak_coeffs.py``:

====  =====  ====  =====  ====  =====  ====  =====  ====  =====  ====  =====
t     c[t]   t     c[t]   t     c[t]   t     c[t]   t     c[t]   t     c[t]
====  =====  ====  =====  ====  =====  ====  =====  ====  =====  ====  =====
1     4096   17    241    33    124    49    83     65    62     81    50
2     2048   18    227    34    120    50    81     66    61     82    49
3     1365   19    215    35    117    51    80     67    60     83    48
4     1024   20    205    36    113    52    78     68    59     84    48
5     819    21    195    37    110    53    77     69    58     85    47
6     683    22    186    38    107    54    75     70    58     86    47
7     585    23    178    39    105    55    74     71    57     87    46
8     512    24    170    40    102    56    72     72    56     88    45
9     455    25    164    41    99     57    71     73    55     89    45
10    409    26    157    42    97     58    70     74    54     90    44
11    372    27    151    43    95     59    69     75    54     91    44
12    341    28    146    44    93     60    67     76    53     92    43
13    315    29    141    45    90     61    66     77    52     93    43
14    292    30    136    46    88     62    65     78    52     94    42
15    273    31    132    47    87     63    64     79    51     95    42
16    256    32    128    48    85     64    63     80    50     96    41
====  =====  ====  =====  ====  =====  ====  =====  ====  =====  ====  =====

Smoothing then runs over the active-subcarrier index i (0 to Na - 1, where
Na is 511 in the DCO build and 256 in the ACO build). With W = ``SMOOTH``
the window is every j with ``|j - i| <= W`` and ``0 <= j < Na``, so it
shrinks and becomes one-sided at the band edges. With c the number of
subcarriers in the window:

``Hs = sat16(rnd(R[c] sum Hd[j], 15))`` per component,
``Ns = usat16(rnd(R[c] sum Nd[j], 15))``

where ``R[c] = floor(32768 / c + 1/2)``:

====  =====  ====  =====  ====  =====  ====  =====  ====  =====
c     R[c]   c     R[c]   c     R[c]   c     R[c]   c     R[c]
====  =====  ====  =====  ====  =====  ====  =====  ====  =====
1     32768  4     8192   7     4681   10    3277   13    2521
2     16384  5     6554   8     4096   11    2979   14    2341
3     10923  6     5461   9     3641   12    2731   15    2185
====  =====  ====  =====  ====  =====  ====  =====  ====  =====

The slope of TRAIN1 is restored, ``H[k] = rot(Hs, -phi1)``, and H[k] and
Ns are written to the channel RAM. In the ACO build the even addresses are
never written and the forwarded H and noise of even bins are zero.

The pass also records the pilot scaling ``sp = max(0, 2 bitlen(M) - 13)``,
where M is the bitwise OR of ``ones(Hr)`` and ``ones(Hi)`` of the written H
over the 16 pilots.

Drift leakage
~~~~~~~~~~~~~

The resampler places the training symbols at rate zero, so within each
training body the delay grows by ``rate`` per sample, about 0.1 sample over
the body at 100 ppm. With W[m] the bin that a drift-free body with the delay
of the body centre would give, bin k receives

``Y[k] = sum_m W[m] K(m - k, m rate)``, with
``K(t, x) = exp(j pi x (N - 1) / N) B(t - x)``

where N = 1024, ``B(y) = (1/N) sum_n exp(j 2 pi y n / N)`` over n = 0 to
N - 1, and the sum runs over the positive and the mirrored negative
frequencies of the real signal. To first order in ``x = m rate`` the
terms with t other than 0 are

``K(t, x) = -x (pi / N) (cot(pi t / N) - j)``

so the leakage that bin k receives is ``(pi / N) (cot(pi t / N) - j)``
applied to ``x W[k + t]`` with the sign reversed. The correction adds back
the real part of that kernel applied to P, which stands for ``x W`` with A
in place of W (c[t] / 4096 approximates ``(pi / N) cot(pi t / N)``).
Without correction the leakage is -23 dB at k = 400 and -21 dB near
k = 511 at 100 ppm. Both symbols carry it identically, so averaging keeps
it. The kernel takes A of every neighbour, odd and even, because A
estimates H times the transmitted value directly. In the ACO build the
zero-clipped training puts about 0.36 of the odd-bin power on the even
bins, and a kernel built from the training values and the LS estimate
would miss that part.

The residual after the correction comes from three parts: the taps beyond
L, which carry ``sum_{|t| > L} 1 / t^2`` of the leakage power (about 2/L
against ``pi^2 / 3`` for all taps), the constant imaginary part of the
kernel, which is left out, and the second-order terms, which set a floor
near -45 dB at k = 400. The expected residual power relative to ``|W|^2``
at 100 ppm, summed exactly over all sources with unit power and the
quantized coefficients, is:

=====  ===============  ===============  ===============
L      k = 256 (DCO)    k = 400 (DCO)    k = 399 (ACO)
=====  ===============  ===============  ===============
0      -26.6 dB         -22.8 dB         -25.7 dB
16     -40.5 dB         -37.0 dB         -38.7 dB
32     -42.9 dB         -39.7 dB         -41.4 dB
48     -44.3 dB         -41.3 dB         -43.0 dB
64     -45.2 dB         -42.4 dB         -44.1 dB
96     -46.3 dB         -44.0 dB         -45.5 dB
=====  ===============  ===============  ===============

The expected value reaches -40 dB at k = 400 with L = 40, but it is not
enough. The missing taps stand for the jump of the drift ramp at the edges
of the body, so the residual is the signal near those edges seen through a
slowly varying kernel. It is strongly correlated across neighbouring bins,
and for a given training sequence, channel and delay a block of bins can
lie well above the expected value. The table gives the worst mean residual
over the 64-bin blocks from k = 1 to 400, for the actual training sequence
at plus or minus 100 ppm, over 33 delays from 4 to 12 samples, on a flat
channel and on the four-tap channel of the unit testbench:

=====  ===============  ===============
L      DCO              ACO
=====  ===============  ===============
48     -37.4 dB         -41.3 dB
64     -38.8 dB         -41.7 dB
80     -40.3 dB         -42.3 dB
96     -40.7 dB         -42.4 dB
128    -41.6 dB
=====  ===============  ===============

L = 80 is the shortest kernel, in steps of 16, whose worst block lies
below -40 dB in both builds, and L = 96 leaves another 0.4 dB for the
quantization, the noise and the error of the initial rate.

Near the band edge the kernel reaches into the mirrored sources. Without
them the residual would rise to about -29 dB at k = 511. With them the
expected residual at +100 ppm stays between -44 and -43 dB from k = 400 to
510 and is -40.4 dB at k = 511. At -100 ppm the second-order terms add to
the first-order residual instead of partly cancelling it, and the expected
residual rises from -44.6 dB at k = 400 to -41.3 dB at k = 505 and
-38.1 dB at k = 511. Over the same 33 delays and plus or minus 100 ppm,
the worst mean over k = 401 to 511 is -39.7 dB on a flat channel and
-37.2 dB on an LED low-pass with its corner at fs/8 (-34.8 dB without the
mirror), and single bins reach about -31 dB.

A second pass of the kernel, with L = 64 and sources taken from the
corrected bins, is not built. In the same model it lowers the expected
residual at k = 511 by 1.6 to 1.9 dB but raises it by up to 1.9 dB from
k = 256 to 500.

The residual is a known function of k and the rate. The equalizer adds its
expected value to the noise of every data bin (see the equalizer section).
An error in ``sco_init_rate`` scales the subtracted leakage, so an error of
r ppm adds a residual of ``-23 + 20 log10(r / 100)`` dB at k = 400.

Pilot estimate
~~~~~~~~~~~~~~

For every HEADER and DATA symbol, pilot m (k = 17 + 32m) has the pilot
value Xp[m] of symbol s (s = 0 for the header, n + 1 for data symbol n).
The pilot sequence position follows the HEADER and DATA symbols of the
frame in order. For each pilot, with H read from the channel RAM:

``Z[m] = Y' conj(H)`` (full precision), where ``Y' = Y`` for Xp[m] = +1
and ``Y' = sat16(-Y)`` for Xp[m] = -1, ``Zn[m] = sat16(Z[m] >>> sp)`` per
component, and ``E = sum |H|^2`` over pilots m = 0 to 13.

Then, with rho the clip ratio of the symbol (below):

==========  ===================================================================
Step        Value
==========  ===================================================================
slope       ``ap = angle(sum_{m=8..13} Zn[m] conj(Zn[m-8]))``
timing      ``tau = -ap`` (2^-14 samples, the delay of Y against H)
pg_slope    ``sat16(tau - bulk)``, where bulk is the tag's bulk fraction
derotate    ``Gs = sum_{m=0..13} rot(Zn[m], rnd(-(17 + 32m) ap, 8))`` (20 bits)
power       ``t = max(0, bitlen(E) - 24)``, ``e = E >> t`` (24 bits)
ratio       ``q = rnd(e rho, 14)`` (26 bits), ``u = max(0, bitlen(q) - 24)``
reciprocal  ``pvl_recip`` of ``q >> u`` gives r and sh
pg_gain     ``sat16(rnd(Gs r, v))`` per component (Q2.14), with
            ``v = max(1, sh + u + t + 1 - sp)``
==========  ===================================================================

Pilots 14 and 15 (k = 465 and 497) are left out of the gain and the
slope. At 100 ppm the resampler's interpolation error of a data symbol
reaches -31 and -21 dB on them (mean over the fractional delay), against
-33.6 dB or better on pilots 0 to 13, and an error of the gain lands on
every subcarrier. With 14 pilots the interpolation error leaves about
-54 dB in the gain, and the six slope pairs keep the noise of the slope
1.2 dB above that of all eight. The pilots eight apart (256 subcarriers) give the slope, so tau is
measured without ambiguity for delays within plus or minus 2 samples of the
first training symbol. The header (placed at rate zero, about 0.33 sample
late at 100 ppm) and the bulk fraction and residual error of a tracked data
symbol stay well inside that range. With rho = 1 the shift v is at least 12
for any channel written by the second pass. When E or q is zero the gain is
zero.

The gain is measured against rho H, where rho is the Bussgang ratio
``alpha_data / alpha_train`` of the symbol, so the equalizer uses
``rho pg_gain H`` as the effective channel and applies rho once. The ratio
arrives on ``clip_valid`` with ``clip_ratio`` (unsigned Q2.14) and
``clip_tag`` (the symbol tag) before the symbol's pilot bins. The last ratio
received is used for the next pilot pass whose tag has the same type and
symbol number as ``clip_tag``, and is then dropped. The first TRAIN1 bin of
a frame, reset and ``flush`` also drop it. Every other pilot pass uses
rho = 16384 (1.0), which gives exactly the gain without the ratio.

In the receiver the header pass starts two symbol periods (2176 clocks)
after the TRAIN2 pass, because the resampler places a FLUSH body in the
header's cyclic extension, and the second pass has then finished. The
header pilots are measured like data pilots when the second pass of the
frame has written its last bin before the header's first pilot bin. The
unit must also accept a header pass one symbol period after the TRAIN2
pass, about 370 clocks after the last TRAIN2 bin, while the second pass is
still writing the channel RAM. Such a header gets predicted pilot values
instead, 6 clocks after its first pilot bin: ``pg_gain`` = 16384 (unity) and

``pg_slope = sat16(rnd(51 sco_init_rate - 1024 bulk, 10))``

which is the delay of 3264 samples at the initial rate, less the bulk
fraction of the header tag, in 2^-14 samples. A header before any second
pass since reset or ``flush`` is also predicted.

The header is placed at rate zero, so its body drifts like a training body
and its pilots carry the leakage of their neighbours, which nothing removes
from them. With the leakage power ``3.29 (k rate)^2`` of pilot k from the
table above, the measured header gain is off by about ``126 |rate|`` RMS
(0.013 at 100 ppm) and the slope by about ``125 |rate|`` samples RMS.
The header's data bins carry the same leakage, about -21 dB at k = 511 at
100 ppm. It is not removed from them either, because the header is
forwarded bin by bin three clocks after it arrives. The equalizer adds it
to the effective SNR of every header bin instead.

``sco_err`` equals ``pg_slope`` and is pulsed on ``sco_err_valid`` in the
same clock as ``pg_valid``, for the header and every data symbol.
``pg_tag`` is the tag of the symbol's first pilot bin. It is set in the
clock after that bin and holds until the next pilot pass, so it is valid
with ``pg_valid``. For every measured HEADER and DATA symbol, ``ps_valid``
pulses with ``ps_slope``, equal to the ``pg_slope`` that follows, at least
16 clocks before ``pg_valid``. A predicted header gives no ``ps_valid``.
These raw values feed the SCO loop. The equalizer applies
tracked values made from them for every DATA symbol (see Pilot tracking in
the equalizer section).
``pg_valid`` comes 60 clocks after the last pilot bin of a measured
symbol, so it is ahead of the first forwarded bin whenever the data pass
starts at least 64 clocks after the pilots.

Forwarding
~~~~~~~~~~

Bins k = 1 to 511 of HEADER and DATA symbols leave three clocks after they
arrive, with ``m_y`` equal to the input bin, H and the noise from the
channel RAM, the input tag and ``m_first`` on k = 1 and ``m_last`` on
k = 511. TRAIN1, TRAIN2, FLUSH and DISCARD symbols are not forwarded.

Until the second pass of the current frame has started (from the first
TRAIN1 bin of a frame, and after reset or ``flush``), H and the noise read
as zero, so the forwarded channel and the pilot gain are zero. The channel
RAM has one write and one read port. The second pass writes H[k] at least
300 clocks before the header pass reads it.

A data pass is accepted only from its k = 1 bin and a pilot pass only from
its first pilot, so the rest of a symbol that was cut by ``flush`` is
ignored. A bin presented in the ``flush`` clock belongs to that rest, so it
is neither forwarded nor written to a RAM. Every bin accepted after the flush
leaves with the latency below. A TRAIN2 correlation counts only after a
TRAIN1 correlation.

Fine offset
~~~~~~~~~~~

The fine offset is the delay of the frame's first sample (the first sample of
the short preamble) against receiver sample B - 1152, in 1/64 sample. It is
found by fitting a delay and a rate to the timing of TRAIN1, TRAIN2 and, when
its CRC passed, the header, together with the SCO loop's rate at the frame's
end, and by carrying the fitted line back to the first sample. Here
``wrap_w(a)`` is a modulo 2^w, taken as a signed w-bit value, ``sat_w`` clamps
to a signed w-bit value, and ``rnd(a, s)`` is ``floor((a + 2^(s-1)) / 2^s)``.

Link calibration
^^^^^^^^^^^^^^^^

While ``CAL_EN`` is set in the configuration of the frame's epoch, every bin
that enters the lag-32 and lag-256 correlations of TRAIN1, TRAIN2 and the
header replay is first rotated by the calibration phase. With C(0) = 0 and
C(p) the calibration entry p - 1 of the frame's epoch (entries at k = 8p,
p = 1 to 64), subcarrier k = 8p + f (f from 0 to 7) has

``theta(k) = wrap16(C(p) + rnd(f wrap16(C(p + 1) - C(p)), 3))``

so the phase is interpolated along the shorter way between the two entries.
The lag-32 correlations use ``Yc[k] = rot(Y[k], -theta(k))`` in place of
Y[k] at both ends of every pair. The lag-256 correlations rotate only the
newer bin, by the difference of the two phases, and take the older bin from
the RAM as stored:

``Q = sum rot(Y[k], -wrap16(theta(k) - theta(k - 256))) conj(Y[k - 256]) X[k] X[k - 256]``

With ``CAL_EN`` clear, theta is zero, the rotation returns its input
unchanged and the correlations are those of the sections above. The
calibrated correlations also give a1, d and the initial rate, so the second
pass removes and restores the calibrated slope. H itself is not calibrated.

Delay of each symbol
^^^^^^^^^^^^^^^^^^^^

For each training symbol (i = 1, 2) with ``a_i = angle(P_i)`` and
``b_i = angle(Q_i)``, and for the header with ``a_3`` the angle of the lag-32
correlation of its replay:

=================  =============================================================
Step               Value
=================  =============================================================
unwrap             ``e_i = wrap16(b_i - 8 a_i)``, i = 1, 2
blend              ``c_i = e_i - (e_i >>> 3)``
training angle     ``y_i = wrap19(8 a_i + c_i)``, i = 1, 2
header angle       ``y_3 = wrap19(8 a_3)``
first delay        ``t_1 = wrap19(-y_1 - 16384 BACKOFF)``
differences        ``d_2 = wrap19(y_1 - y_2)``, and ``d_3 = wrap19(y_1 - y_3)``
                   when the header passed, otherwise ``d_3 = wrap19(3 d_2)``
=================  =============================================================

-y_i is 16384 times the delay of symbol i against its window, and the lag-256
angle is unwrapped around eight times the lag-32 angle, which is correct
while that delay is within 2 samples. The blend keeps 1/8 of the lag-32
delay, because the noise of the two correlations is only weakly correlated
and the blend is about 4% less noisy than the lag-256 delay alone. t_1 is
the delay of TRAIN1 against the integer boundary in 1/16384 sample, and d_2
and d_3 are the delays of TRAIN2 and of the header against TRAIN1, which the
resampler placed 1088 and 3264 samples after it at rate zero. When the header
failed, d_3 is the value that the training line predicts for it, so the same
fit gives the line through the two training symbols.

The header replay runs the stored header bins through the lag-32 correlator
with X taken as the header's own values: the pilot sequence for s = 0 on the
pilots, ``h[63 - (j mod 64)] XOR p[j]`` (p the header scrambling sequence of
seed 0x1A3) on the j-th data subcarrier for j below 64C, and no known value on
the remaining data subcarriers.

Joint fit
^^^^^^^^^

The fit weights TRAIN1, TRAIN2 and the header 7 : 7 : 2, because the header
is measured at lag 32 only and its delay has about 3.5 times the variance of
a training symbol's. Its centroid lies 884 samples after the TRAIN1 window
centre, and the fit's own rate is ``(3 d_2 + 10 d_3) / 35904`` samples per
sample. The loop's rate at the frame's end is then taken with the weight W
that gives the combined rate the smallest variance.

=================  =============================================================
Step               Value
=================  =============================================================
fit rate           ``u = 3 d_2 + 10 d_3``,
                   ``r_f = sat22(rnd(119622 u, 16))`` in 2^-30 samples per sample
loop rate          ``r_l = sat22(sco_rate)``, sampled as described below,
                   and 0 when ``SCO_EN`` is clear
weight             with ``SCO_EN`` set in the configuration of the frame's
                   epoch, ``W = WEIGHT[min(N, 63)]`` when the header passed
                   and 0 when it failed; with ``SCO_EN`` clear, W = 32768
rate               ``r = r_f + rnd(W (r_l - r_f), 15)``
centroid           ``m = 32 t_1 + 14 d_2 + 4 d_3`` in 2^-19 sample
referral           ``g = floor(r (5095 - 2 BACKOFF) / 2^12)``
result             ``fine_offset = rnd(wrap24(m - g), 13)`` in 1/64 sample
reported rate      ``fine_rate = sat16(rnd(r, 3))`` in 2^-27 samples per sample
=================  =============================================================

N is the header's NSYM. With ``SCO_EN`` clear the receiver runs at rate
zero, which assumes that the transmitter shares its sampling clock, so the
fit takes that rate as exact and W = 32768 gives r = 0. m is 32 times the fitted delay at the centroid, which
lies ``2547.5 - BACKOFF`` samples after the frame's first sample (1152 +
511.5 - BACKOFF to the TRAIN1 window centre, and 884 more), and g is the
delay that the rate r adds over that distance, so ``m - g`` is the delay of
the first sample in 2^-19 sample. The result is rounded only once, at the
end.

WEIGHT is the table of unsigned Q1.15 values in ``rtl/pvl_chest_weights.vh``,
written by ``scripts/gen_rate_weight.py``. The script follows the training,
header and pilot noise through a linear model of the loop at the reset gains
(KP = 1024, KI = 64) and takes the weight that minimizes the variance of r.
It assumes a header variance of 3.5 and a pilot-timing variance of 32 times
that of a training symbol. The loop starts from the training rate and applies
the error of DATA n at DATA n + 3, because the error reaches the loop only
after DATA n + 2 has begun (``pg_valid`` of DATA n comes 1,210 clocks after
the symbol's last sample, and DATA n + 2 begins 1,153 clocks after it). Up to
N = 3 the rate at the frame's end is therefore the training rate again and W
is 0. W grows to 1 (32768) at N = 42, and entry 63 holds the value at
N = 2000. With other loop gains the weights are not the
best ones, but the result stays unbiased.

The fine offset is given on ``fine_valid`` with ``fine_frame``, the frame
field of the tags of the frame's TRAIN1, and with ``fine_rate``, taken from
the r of the same fit. r is a 22-bit value, so ``rnd(r, 3)`` lies within
2^18 and ``sat16`` clamps it at about 244 ppm either way. A failed header
gives one value and a passed header two, the second replacing the first:

* When ``hdr_done`` comes with ``hdr_ok`` low, the value with the header
  failed (d_3 from d_2, and W as for a failed header) is given two clocks
  later. It is computed as soon as the training angles are known.
* When the header passed, a first value is given within 64 clocks of the
  header replay's angle a_3, with W as for a failed header and r_l = 0, so
  that a frame which ends early (an LLR drop) still reports a fit with its
  header.
* The final value is given after both of the following have happened: the
  header replay's angle a_3 is known, and the pilot pass of DATA N - 1 (the
  frame's N-th DATA pilot pass, counted from the frame's TRAIN1) has begun.
  sco_rate is sampled in the clock in which the second of these happens,
  and ``fine_valid`` follows within 64 clocks (after the first value when
  both come together). The loop's rate does not change between the start
  of DATA N - 1 and the next frame, so it is the rate that the report gives.
* When the first TRAIN1 bin of the next frame comes before the pilot pass of
  DATA N - 1 (a frame cut short), that bin ends the frame instead, so every
  frame whose header passed still gets its final value before the next
  frame's first. sco_rate is sampled as above and may then already be the
  next frame's.

The replay starts at ``hdr_done``, or, when ``hdr_done`` comes before the
header's last bin (as in the ACO build, where the header is decided before
all its bins are in), in the clock after that bin is stored. A ``hdr_done``
that comes before ``sco_init_valid`` of the frame is ignored.

Spread
^^^^^^

With a well-tracked or known rate (W = 32768) the fit's delay has about
0.44 times the variance of one training symbol's delay. At N = 1 the rate comes from the
frame's own three symbols, and carrying it over 2,540 samples raises the
variance to about 3.1 times that of one training symbol (about 8.7 for
the two training symbols alone). Short frames therefore have the widest
spread.

On a dispersive channel, lag 32 and lag 256 weight the group delay
differently. Without noise and without calibration the result is 7/8 of the
lag-256 delay plus 1/8 of the lag-32 delay of the channel, where the lag-L
delay is ``-1024 / (2 pi L)`` times the angle of the sum of
``H[k] conj(H[k-L])`` over the active pairs. For an LED low-pass with its
corner at fs/8, that is 0.22 sample (14/64) less than the lag-32 delay
alone. A calibration table that holds the phase of the link response
removes this part of the channel delay.

Short preamble as a fourth symbol
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The receiver does not implement this fit. It is specified here, and the
model computes it when its preamble fit is switched on
(``pvl_model_set_preamble_fit``), so that its effect can be projected without
changes to the sample buffer, the resampler and the estimator. With
the switch off, which every testbench leaves it at, the model gives the fit
of the sections above.

The short preamble body (receiver samples B - 1088 - BACKOFF to
B - 65 - BACKOFF) is transformed like TRAIN1, centred on ``BIAS`` and without
passing its mean on, and with the LUT background of the frame when the LED
LUT is on. Its 128 bins k = 4m + 2 (m = 0 to 127) carry ``1 - 2 p[m]`` with
p the PN sequence of seed 0x1FF, in both builds. Because the body has the
same total power as a training symbol on a quarter of the bins, its delay has
about the variance of a training symbol's delay, and the fit weights it as
one. The steps are those of a training symbol with these bins as the known
values, so the calibration, the unwrap and the blend apply unchanged:

=================  =============================================================
Step               Value
=================  =============================================================
preamble angle     ``y_0 = wrap19(8 a_0 + c_0)``, with ``a_0``, ``b_0``,
                   ``e_0`` and ``c_0`` as for i = 1, 2 over the bins above
preamble delay     ``d_0 = wrap19(y_1 - y_0)``
fit rate           ``u = -29 d_0 + 17 d_2 + 18 d_3``,
                   ``r_f = sat22(rnd(39476 u, 16))``
rate               ``r = r_f + rnd(W (r_l - r_f), 15)``, W and r_l as above
centroid           ``m = 32 t_1 + rnd(364722 (7 d_0 + 7 d_2 + 2 d_3), 18)``
referral           ``g = floor(r (997031 - 512 BACKOFF) / 2^20)``
result             ``fine_offset = rnd(wrap24(m - g), 13)``,
                   ``fine_rate = sat16(rnd(r, 3))``
=================  =============================================================

t_1, d_2 and d_3 are those of the three-symbol fit, including
``d_3 = wrap19(3 d_2)`` for a failed header. The fit weights the short
preamble, TRAIN1, TRAIN2 and the header 7 : 7 : 7 : 2 at -1088, 0, 1088 and
3264 samples from the TRAIN1 window centre. Its centroid lies 6528/23 =
283.83 samples after that centre, which is ``1947.33 - BACKOFF`` samples
after the frame's first sample, and its rate is ``u / 108800`` in 2^-14
samples per sample. The constants are these values rounded: 39476 for
2^32 / 108800 (39475.95), 364722 for 2^23 / 23 (364722.09) and 997031 for
512 times 1947.326 (997030.96). Together they move the result by less than
0.01/64 sample. ``|u|`` stays below 2^24 and ``|7 d_0 + 7 d_2 + 2 d_3|``
below 2^22, so both products take ``pvl_mult``.

With a known rate (W = 32768) the delay has about 0.30 times the variance of
one training symbol's (0.44 without the short preamble), and at N = 1 about
1.03 times (3.1 without it), because the short preamble brings the centroid
of the fit to 1,939 samples from the first sample (at BACKOFF = 8) instead of
2,540. In the receiver the resampler would begin a frame with the short
preamble body, 1,088 samples ahead of TRAIN1, so a frame would have to start
before sample B - 1152 (rather than B - 64) leaves the sample buffer. Pairs are
accepted at about B + 1250, so the buffer would need a delay of about 2,400
samples instead of 2,048, and ``L_FIX`` would grow by the same amount.

Projection
""""""""""

``make project-preamble`` runs the model's bit-exact chain over the
channel set of the frame-start target at 15 dB, with the frame lengths, the
frame jitter and the link calibration of ``top_time_target`` and with
``SCO_EN`` set on every channel, as that test runs. It builds six streams of
84 frames per channel and build (504 frames each) from its own seeds, and
runs each stream once with the three-symbol fit, which the RTL builds, and
once with the preamble fit. Every stamp is compared with the true first
sample:

=================  ============  ============  ============  ============
Channel            DCO, three    DCO, four     ACO, three    ACO, four
=================  ============  ============  ============  ============
flat               389 (0.79)    469 (0.44)    359 (0.90)    454 (0.54)
led_corner_fs8     376 (0.87)    461 (0.50)    320 (1.04)    435 (0.64)
led_corner_fs4     386 (0.77)    476 (0.44)    329 (0.97)    450 (0.53)
ambient_flicker    381 (0.74)    475 (0.43)    356 (0.90)    445 (0.55)
sco_plus100ppm     396 (0.76)    472 (0.44)    331 (1.00)    435 (0.56)
sco_minus100ppm    394 (0.76)    467 (0.48)    335 (0.98)    447 (0.55)
all, of 3024       2322 (76.8%)  2820 (93.3%)  2030 (67.1%)  2666 (88.2%)
=================  ============  ============  ============  ============

Each entry gives the stamps within 1/64 sample of the 504 and, in
parentheses, the RMS error of the fit before its rounding, in 1/64 sample.
Both fits see the same frames, so the two columns of a build compare the
fits alone. The three-symbol shares are close to those that
``top_time_target`` measures in the receiver on the test's own streams
(74.6% and 67.7%), and every fit's RMS lies within 10% of the model's
predicted RMS. With the loop on, the short preamble brings the predicted
variance at the first sample from 2.93 to 3.02 times one training symbol's
down to 1.02 to 1.03 times in the DCO build, and from 3.10 to 3.20 times
down to 1.05 to 1.06 times in the ACO build, on every channel, as the fit's
weights predict. That is still 0.44 to 0.54/64 sample RMS in the DCO build
and 0.52 to 0.63/64 in the ACO build, and the rounding to 1/64 sample adds
0.29/64 (weakness:timestamp-rounding), so the projection misses the target
of 99% in both builds. Before the rounding, 2932 (97.0%) of the DCO fits
and 2795 (92.4%) of the ACO fits lie within 1/64 sample.

Latency
~~~~~~~

============================================  ============================
Path                                          Clocks
============================================  ============================
bin in to bin out                             3
last pilot bin to ``pg_valid`` (measured)     60
first pilot bin to ``pg_valid`` (predicted)   6
last TRAIN2 bin to ``sco_init_valid``         76
last TRAIN2 bin to channel RAM written        744 (DCO), 751 (ACO)
``hdr_done`` to ``fine_valid``                2 (header failed)
============================================  ============================

In the receiver the header's first pilot bin comes about 1450 clocks after
the last TRAIN2 bin, so the second pass ends some 700 clocks before it. The
leakage kernel and the wide rotation take 117 clocks of the pass, and the
ACO build reads every bin as the DCO build does. A ``flush`` returns the
estimator to idle and abandons any pass in progress. The RAM contents are kept.

Accuracy
~~~~~~~~

The unit testbench compares H and the noise of every active subcarrier
with a double-precision estimate made from the same bins, with the same
leakage correction in double precision. H must lie within
``4 + |H| (1.5e-3 + 6e-6 k)`` FFT units, which covers the quantized slope
angles. At plus or minus 100 ppm and 30 dB SNR the mean noise over k = 256
to 511 must lie within 1 dB of the true noise variance divided by 16. The
initial rate must lie within 8 ppm, the pilot gain and slope within
``0.01 + 1.5 / sqrt(SNR)`` (gain as a complex number, slope in samples), and
on a flat channel the fine offset within 1/64 sample of the applied delay at
the frame's first sample, for delays of up to 3.4 samples either way and
rates of up to 120 ppm either way, and with a link phase of
``pi (k / 512)^2`` and its calibration table loaded. Over 24 flat-channel
frames at 15 dB, a third each at 0, +100 and -100 ppm, each of 63 DATA
symbols with ``SCO_EN`` set and the rate known, the RMS error of the fine
offset must stay under 0.5/64 sample (0.65/64 in the ACO build).

The noise, the pilot gain and slope and the fine offset are estimates from
noisy bins. The unit testbench judges the mean noise of every frame against
its 1 dB limit. On the 15 dB frames (about 1,500 symbols) it judges the
pilot gain and slope by the RMS of each symbol's error divided by its own
limit, which must stay under 1, and the fine offsets of the directed
flat-channel frames by their RMS, which must stay within 1/64 sample. This
is weaker than the per-symbol and per-frame bounds above: on the seeded
streams of the testbench one or two of about 1,500 symbols at 15 dB exceed
the gain bound (by up to 17%), and one directed frame lies beyond 1/64
sample (1.036/64), so the bounds above do not hold for every symbol and
frame.

The training symbols of the testbench drift inside their bodies at the
frame's rate, with the mirrored frequencies included. At plus or minus
100 ppm and 35 dB SNR with ``SMOOTH`` = 0, H is also compared with a
double-precision LS estimate made from drift-free training bins with the
same noise. Over every block of 64 subcarriers from k = 1 to 400, the mean
power of the difference must lie below -40 dB of the mean ``|H|^2`` of the
block, in both builds. Without the correction the block from 337 to 400
shows about -23 dB. Over the active subcarriers from k = 401 to 511 the
mean must lie below -36 dB.

The header pilot gain and slope are measured and checked like those of a
data symbol, with the header's gain of 1 and its delay of 3264 samples at
the frame's rate, and three times the RMS error of its own leakage added
to the limits. A frame whose header comes one symbol period after
TRAIN2 checks the predicted values instead. A data symbol with a clip
ratio of 0.8 (13107) must give a gain of ``g / 0.8`` within the same
limit, where g is the applied gain.

A second testbench drives the fit alone with correlations made for chosen
delays, rates, loop weights and BACKOFF values, and compares each fine
offset with the same fit in double precision. Rounding once allows half a
unit, and the angle unit's error of up to 2 angle units moves the result by
less than 0.1/64, so the fine offset must lie within 0.6/64 sample of the
double-precision value. Every value must also equal, bit for bit, the
integer steps of this section applied to the angles that the angle unit
gave, and so must the ``fine_rate`` given with it. Every eleventh frame is
placed at 290 ppm, beyond the range of ``fine_rate``, so that its clamp is
reached. A failed header must give one value, in the clock
after ``s_fit``. A passed header must give two: the fit with the header
within 64 clocks of its angle, and the final value within 64 clocks of the
later of the header angle and the end pulse. The channel estimator's own
testbench checks ``fine_frame`` and that a frame cut three symbols short gets
its final value at the next frame's first TRAIN1 bin.
