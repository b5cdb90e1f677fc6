Equalizer
---------

The equalizer (``pvl_equalizer``) takes each forwarded bin with its Y, H
and noise, applies the symbol's tracked common gain and pilot slope and its
bulk timing fraction to H, and divides Y by the result. It also gives the effective SNR
that scales the LLRs. The transmitter's scale is carried by H, because the
training BPSK has unit energy, so the output lies on the normalized
constellation of the interface specification.

The transmitter clips its drive at both rails (at zero and at the upper
rail in the ACO build), and the clipping noise passes through the channel
while the additive noise does not. A data bin is

``Y = Hc (alpha X + C) + N``

where Hc is the channel from the normalized constellation to the FFT
output, alpha the Bussgang attenuation of the symbol and C its clipping
noise. The channel estimate carries the training symbols' own attenuation,
so the clip unit (``pvl_eq_clip``) computes the ratio
``rho = alpha_data / alpha_train`` of every data symbol and the equalizer
uses ``Heff = rho G H``, which is ``alpha Hc`` for that symbol. rho
scales the rotated gain with 22 fraction bits, so its rounding stays below
that of Heff for any ratio.

With one tap per subcarrier the MMSE weight is the zero-forcing weight
multiplied by a real factor ``snr / (1 + snr)``. The demapper and the EVM
take the output with that bias removed, which is ``Y / Heff`` in both
modes. ``EQ_CTRL.MMSE_EN`` therefore changes the output point only through
rho, and adds the clipping noise, the errors that the sampling-clock rate
causes and the channel-estimation error to the effective SNR:

``snr = 1 / (kq + ki + kt + 16 nt / |Heff|^2)``

with ``kq = kc / alpha^2`` the clipping noise of the symbol relative to
its attenuated signal, ki the rate term of the subcarrier, kt the error
that the tracked gain and slope leave (see Pilot tracking), and nt the noise
n of the bin (``s_noise``, the noise variance of Y divided by 16) with the
estimation error added. For a DATA bin ki is the Farrow interpolation error
at the current rate plus the drift leakage that the channel estimator's
kernel leaves in H. For a HEADER bin, whose body is placed at rate zero, it
is the header body's own drift leakage plus that residual. With
``MMSE_EN`` clear, rho is 1, kq, ki and kt are 0 and nt is n, so the SNR is
``|Heff|^2 / (16 n)``, that of a zero-forcing equalizer.
``MMSE_EN``, ``SCO_EN`` and the clip fields are read from the configuration
of the tag's epoch (``cfg_new`` when the epoch equals ``cfg_epoch``, else
``cfg_old``).

Per-symbol values
~~~~~~~~~~~~~~~~~

``pg_gain`` (G, Q2.14), ``pg_slope``, ``pg_gain_var`` (KG) and
``pg_slope_var`` (KO) are captured at ``pg_valid`` and take effect at the
next bin with ``s_first``. That bin and every later bin of the symbol use
them. In the receiver they come from the pilot tracker below, which turns
the channel estimator's raw values into tracked ones. ``pg_valid`` must
come at least one clock before the bin with ``s_first``.

The clip unit writes rho (unsigned Q2.14) and kq (unsigned, 36 bits,
2^-30 units) of a DATA symbol into one of two slots, chosen by bit 0 of
the symbol number of its tag, and the symbol's first bin writes its squared
rate sr and the rate's sign (see below) into a third slot of the same pair.
Every DATA bin reads the slots of its own symbol number, rho as it arrives,
the sign 28 clocks, sr 29 clocks and kq 33 clocks later, so a slot must not be rewritten while
the bins of its symbol pass. The ratio of symbol n + 2 comes at least 300
clocks after the last bin of symbol n. The HEADER's first bin writes its sr
into a register of its own, which every HEADER bin reads 29 clocks after it
arrives. HEADER bins use rho = 16384 and kq = 0, and every other bin also
uses sr = 0. Reset and ``flush`` set every slot and the header register to
these values and the sign to zero.

Per-bin arithmetic
~~~~~~~~~~~~~~~~~~

``rot``, ``bitlen`` and ``ones`` are as in the channel estimation section.

==============  ===============================================================
Step            Value
==============  ===============================================================
timing          ``tau = pg_slope + bulk`` (17 bits, 2^-14 samples), bulk
                from the bin's tag
angle           ``theta = rnd(-k tau, 8)`` modulo 2^16
rotation        ``W = G (c + j s)`` with ``(c, s)`` from ``pvl_sincos`` of
                theta: ``Wr = sat16(rnd(Gr c - Gi s, 14))``,
                ``Wi = sat16(rnd(Gr s + Gi c, 14))``
ratio           ``Wx = sat24((W rho) >>> 6)`` per component (Q2.22)
channel         ``Heff = sat16(rnd(H Wx, 22))`` per component, from the
                full complex product
scale           ``q = 15 - bitlen(ones(Heffr) | ones(Heffi))``, ``Hn = Heff << q``
                (16 bits)
power           ``Pn = min(rnd(Hnr^2 + Hni^2, 7), 2^24 - 1)`` (at least 2^21)
reciprocal      ``pvl_recip`` of Pn gives r and sh
inverse         ``Ir = sat17(rnd(Hnr r, 15))``, ``Ii = sat17(rnd(-Hni r, 15))``
output          ``eq = sat16(rnd(Y I, sh - 5 - q))`` per component (Q4.12),
                where ``Y I`` is the full complex product
==============  ===============================================================

With rho = 16384, Wx is ``W << 8`` and Heff is ``sat16(rnd(H W, 14))``,
the channel of a zero-forcing equalizer. The output shift is always from 1 to
18.

The effective SNR continues from r, sh and q. Its inverse is formed in
2^-30 units and inverted by a second ``pvl_recip``:

==============  ===============================================================
Step            Value
==============  ===============================================================
window          ``i`` = the active index of k (k - 1 in the DCO build,
                (k - 1) / 2 in the ACO build), ``Na`` = 511 (DCO) or 256
                (ACO), W = ``SMOOTH``, ``c = min(i, W) + min(Na - 1 - i, W) + 1``
estimation      ``nt = n + rnd(n R[c], 16)`` with ``MMSE_EN`` set, ``nt = n``
                with it clear; R[c] is the table of the channel estimation
                section (``n R[c] / 2^16`` is ``n / 2c``)
product         ``A = nt r`` (33 bits unsigned)
alignment       ``v = 2q - sh + 12``; ``Ia = min(A << v, 2^36 - 1)`` when
                v >= 0, else ``Ia = A >> -v``
rate term       ``ki = (T sr) >> 16``, with ``T = TI[k] + TR[512 g + k]``
                for a DATA bin, ``T = TH[k]`` for a HEADER bin and T = 0
                for any other (see below)
tracking term   ``kt = KG + ((KO (k - 225)^2) >> 16)`` for a DATA bin
                with ``MMSE_EN`` set, ``kt = 0`` for any other (the
                square exact)
inverse SNR     ``J = min(Ia + kq + ki + kt, 2^36 - 1)``
normalization   ``t = max(0, bitlen(J) - 24)``, ``pvl_recip`` of ``J >> t``
                gives r2 and s2
float           see below
==============  ===============================================================

The rate term uses the rate of the symbol, ``sr = min((|sco_rate|^2)
>> 18, 2^18 - 1)`` and the sign ``g`` (bit 23 of ``sco_rate``, 1 for a
negative rate) from ``sco_rate`` (2^-30 samples per sample) in the
clock of the DATA or HEADER bin with ``s_first``. sr and g are 0 when
``MMSE_EN`` or ``SCO_EN`` of that bin is clear. A DATA symbol keeps them
in its slot and the HEADER in the header register. T is at most
``2^24 - 1``, so ki fits in 26 bits.

``1 / J`` is ``r2 2^(-15 - s2 - t)``, so the SNR is
``r2 2^(15 - s2 - t)``. It leaves as the unsigned float of the shared
definitions (``PVL_SNR_EXP``, ``PVL_SNR_FRAC``: zero when EXP is zero,
otherwise ``(1 + FRAC / 2^11) 2^(EXP - 8)``):

* When r2 is 0x8000, ``EXP = 38 - s2 - t`` and FRAC = 0.
* Otherwise ``f = (r2[13:0] + 4) >> 3``. When f is 2048,
  ``EXP = 38 - s2 - t`` and FRAC = 0, else ``EXP = 37 - s2 - t`` and
  FRAC = f.
* When EXP is above 31, ``eq_snr`` is 0xFFFF.

EXP is never below 2, so the float covers SNRs from 2^-6 to
``(2 - 2^-11) 2^23`` (-18 to 72 dB) without saturation.

Special cases:

* When Heff is zero, eq and eq_snr are zero.
* When J is zero and Heff is not, eq_snr is 0xFFFF.
* In the ACO build every even k is forwarded with eq and eq_snr zero.

Interpolation error
^^^^^^^^^^^^^^^^^^^

TI is the table of ``rtl/pvl_eq_interp_table.vh``, made by
``scripts/gen_eq_interp.py``:

``TI[k] = round(16 M2 |a1(k)|^2)``, ``a1(k) = R1(k) - j w``,
``w = 2 pi k / 1024``, ``M2 = (1024^2 - 1) / 12``

where R1(k) is the response of the quantized Farrow subfilter 1 (with its
``16^-1`` scale undone) at w, so a1 d is the first-order error of the
interpolator at an offset of d samples, and M2 is the mean square of
``j - 511.5`` over a body. ki is then ``|a1|^2 r^2 M2`` in 2^-30 units
for a rate r in samples per sample. The script checks that this first-order
term stays within 3% plus 2e-6 of the exact mean error over a body at 20,
100 and 120 ppm.

Drift leakage
^^^^^^^^^^^^^

TR and TH are the tables of ``rtl/pvl_eq_leak_table.vh``, made by
``scripts/gen_leak_residual.py`` (``leak_residual_dco`` and
``header_drift_dco`` in the DCO build, ``leak_residual_aco`` and
``header_drift_aco`` in the ACO build). TR has 1024 entries, the first 512
for positive rates and the rest for negative ones, and TH has 512. Each
entry is ``floor(16 x + 1/2)`` of a leakage power x relative to
``|H[k]|^2`` and divided by ``r^2``, so ``(T sr) >> 16`` is ``x r^2`` in
2^-30 units, as for TI. Entry 0 and the entries of inactive k (even k in
the ACO build) are zero.

The script follows the drift of a training body exactly: bin k of a body
whose delay grows by r per sample is ``sum_m W[m] K(m - k, m r)`` over the
positive and the mirrored negative frequencies, with K as in the channel
estimation section. It then applies the estimator's kernel in double
precision with the quantized coefficients c[t] and the signed mirror
sources. x is the expected power of the difference from W[k], taken over
independent sources of random phase with unit power on the active
subcarriers and ``1 - 2/pi`` on the even ones in the ACO build (the
zero clip's share):

* ``TR[k]`` and ``TR[512 + k]`` hold the residual after the kernel at
  r = +100 ppm and r = -100 ppm.
* ``TH[k]`` holds the residual after the kernel plus the leakage of an
  uncorrected body, the larger of its values at +100 and -100 ppm. A header
  bin is divided by the corrected training estimate, while its own body
  keeps all of its leakage.

The residual has first-order and second-order parts, and the second-order
part adds to the first with the sign of the rate, so the table of the data
bins has one half per sign. At plus or minus 100 ppm the term equals the
expected residual. At smaller rates, where the second-order part has
shrunk, it overstates it by up to 4.1 dB (at 50 ppm, where the largest
value is -44 dB), and at 120 ppm it understates it by up to 1.3 dB. In the
DCO build the term reaches -40.4 dB at k = 511 at +100 ppm and -38.1 dB at
-100 ppm (-42.0 and -39.7 dB in the ACO build). Below k = 511 it lies
between -49 and -43 dB at +100 ppm and rises to -40.2 dB near k = 510 at
-100 ppm. TH reaches -20.8 dB (-23.6 dB in the ACO build).
The tables take a flat channel. On an LED low-pass with its corner at fs/8
the expected residual lies up to 0.6 dB above them from k = 400 up and
below them further down.

The expected value is all that the SNR can carry. The residual of a given
frame depends on the training sequence, the channel and the delay, and is
strongly correlated across neighbouring bins, so blocks of bins lie up to
about 4 dB above it on a flat channel and 6 dB on an LED low-pass, and
single bins scatter about it like the power of one complex Gaussian draw.
TH leaves out the error of the header's pilot gain and slope, which the
same leakage causes (about ``126 |rate|`` in gain and ``125 |rate|``
samples in slope, RMS, as in the channel estimation section). At 100 ppm
the slope error adds up to about -28 dB at k = 511, against the -21 dB of
TH there.

Pilot tracking
~~~~~~~~~~~~~~

The pilot tracker (``pvl_eq_track``) sits between the channel estimator's
pilot outputs and the equalizer. For every DATA symbol it replaces the raw
pilot gain by a recursive average of the raw gains of the frame, and the
raw residual slope by a running line fit of the residual timing. The HEADER
keeps its own raw gain and slope, because it is placed at rate zero and its
drift leakage would otherwise pass into the first data symbols. Both
trackers start afresh at DATA 0. The raw slope still feeds the SCO loop
(``sco_err``), whose own filter needs it unsmoothed.

Within a frame the gain hardly moves, so an average whose weight falls as
1/(n + 1) removes most of its noise. The residual slope does move: the
training leaves the loop a rate error of a few ppm, and the residual ramps
until the loop pulls it back. The tracker therefore fits the true delay of
the symbols as a line, with an offset and a rate, and takes the loop's
phase steps as known inputs. The resampler places DATA n at the loop's
phase for it, and the tag's bulk fraction b is that phase less the whole
samples of the body's CP changes. The residual of DATA n is the true delay
less that phase, so from one DATA symbol to the next it moves by the
delay's rate per symbol less the phase step, which is b - bp modulo one
sample (bp the bulk fraction of the previous DATA symbol). The proportional
step, the loop's rate and any change of it are all in that step, and a
slip or insert, which moves b by one whole sample, drops out of the
modulo. The ramp that the loop's rate error makes is then a straight line,
which the fit follows without lag.

The raw gain is referred to k = 0 with its own symbol's raw slope, so its
error holds that slope's error times the pilots' centre, k = 225. With raw
values the two errors cancel at k = 225, and the error of a bin grows with
``|k - 225|``. The tracker therefore averages the gain at the pilots'
centre. Each raw gain is turned back to k = 225 with its own raw slope
before it enters the average, which removes that slope's error from it. The
gain at k = 225 turns from one symbol to the next as the residual moves, so
once the weights reach their floor the kept average is first turned by the
line fit's prediction of that move. The average leaves turned to k = 0 with
the new tracked offset, the slope that the equalizer applies with it. The
error of a bin then pivots at k = 225 on the error of the tracked offset.

Inputs and configuration. With ``pg_valid`` the channel estimator gives
the raw gain zg (``pg_gain_re``, ``pg_gain_im``, Q2.14), the raw slope zs
(``pg_slope``, 2^-14 samples) and ``pg_tag``, the tag of the symbol's
pilot pass. For a measured symbol it also gives the raw slope earlier, on
``ps_valid`` with ``ps_slope`` (equal to ``pg_slope``), at least 16 clocks
before ``pg_valid``, and the tracker updates its line fit there. For a
DATA tag, n is its symbol number, b its bulk fraction (signed, Q2.14) and D
the field ``TRACK_DEPTH`` (``EQ_CTRL`` bits 13:8) of
the configuration of the tag's epoch. The weight index is

* j = 0 when n = 0 or D = 0,
* otherwise ``j = min(n, Dc - 1)`` with ``Dc = min(max(D, 8), 32)``,

so the weights fall with n down to the floor of entry Dc - 1, and D = 0
turns tracking off (every DATA symbol is then handled as DATA 0 and leaves
with its raw values).

State. The gain g (two components), the offset o and the rate r are signed
24-bit registers with 8 bits below the raw values' LSB: g in Q2.22, o in
2^-22 samples (the tracked residual of the current symbol) and r in 2^-22
samples per symbol (the rate of the true delay). The gain is held turned to
k = 0 with the offset of its last update. bp is a 16-bit register. Reset
and ``flush`` set all of them to zero.

Update of a DATA symbol, the line fit first:

================  ===========================================================
Step              Value
================  ===========================================================
start (j = 0)     ``o = 256 zs``, ``r = 0``
phase step        ``s = wrap14(b - bp)`` (2^-14 samples), j > 0
prediction        ``p = sat24(o + r - 256 s)``, j > 0
slope innovation  ``ds = sat24(256 zs - p)``, j > 0
offset            ``o = p + rnd(WO[j] ds, 15)``, j > 0
rate              ``r = sat24(r + rnd(WR[j] ds, 15))``, j > 0
last fraction     ``bp = b``
================  ===========================================================

Then the gain, for every j, with o the new offset and ``WG[0]`` = 32768.
The kept average moves to the reference pm, which is the line fit's
prediction p at the floor (``j = Dc - 1``), the offset before the update
for ``0 < j < Dc - 1`` and ``256 zs`` for j = 0.
The angle of a delay x (2^-22 samples) at the pilots' centre is
``ang(x) = rnd(-225 x, 16)`` modulo 2^16, the angle that the equalizer's
rotation gives k = 225 for the slope ``x / 256``.

================  ===========================================================
Step              Value
================  ===========================================================
angles            ``u = ang(256 zs)``, ``q = ang(pm)``, ``v = ang(o)``
kept turn         ``pvl_sincos`` of ``(q - v)`` modulo 2^16 gives (sk, ck),
                  ``Kr = rnd((32768 - WG[j]) ck, 15)``,
                  ``Ki = rnd((32768 - WG[j]) sk, 15)``
raw turn          ``pvl_sincos`` of ``(u - v)`` modulo 2^16 gives (sn, cs),
                  ``Cr = rnd(WG[j] cs, 15)``, ``Ci = rnd(WG[j] sn, 15)``
kept part         ``Ar = rnd(gr Kr - gi Ki, 14)``,
                  ``Ai = rnd(gr Ki + gi Kr, 14)`` (exact, 25 bits)
sum               ``Fr = 64 Ar + zgr Cr - zgi Ci``,
                  ``Fi = 64 Ai + zgr Ci + zgi Cr`` (exact)
gain              ``g = sat24(rnd(F, 6))`` per component
================  ===========================================================

Here ``wrap14(a)`` is a modulo 2^14, taken as a signed 14-bit value. Every
line weight is at most one, so the new o lies between p and p + ds and
cannot leave its 24 bits. At j = 1 both line weights are one, so DATA 1
sets ``o = 256 zs`` and ``r = 256 zs - p``, the delay step from DATA 0 to
DATA 1, and the rate that DATA 0 left (zero) drops out.

With w the gain weight and angles in units of ``2 pi / 2^16``, F is
``64 ((1 - w) g e^(j (q - v)) + w 256 zg e^(j (u - v)))``. With ol the
offset of the last update, the average at the pilots' centre,
``m = g e^(j ang(ol))``, is therefore the recursive average
``m = (1 - w) m e^(j (q - ang(ol))) + w 256 zg e^(j u)`` of the raw gains
turned to k = 225 with their own slopes, in which the kept average moves
with the predicted change ``pm - ol`` of the residual, the rate less the
loop's phase step. Below the floor the rate is zero (j = 1) or still
noisy, and a move by it would put its error into every kept gain, so there
pm is ol and the average stays where it is. At j = 1, p would move it by
the loop's whole phase step (about 0.1 sample per symbol at 100 ppm). The
new g is the average turned back by the new offset's angle v, and the
angle of ol drops out of F. At j = 0 the kept weight is zero, so K and A
are zero, and ``o = 256 zs`` gives ``u = v`` and
``(sn, cs) = (0, 16384)``, so ``g = 256 zg`` exactly. The HEADER leaves g
as it was.

The offset that turns the gain back is the one of the same update, the
value that leaves rounded as the slope. Both turns go through one
``pvl_sincos``, the kept turn first. Counted from the clock of
``ps_valid``, the reference pm is ready 1 clock later, the new offset 5, K
14, C 15 and the kept part A 19. The sum takes C at ``pg_valid`` and A 3
clocks after it, so the lead of 16 clocks covers both, with no clock to
spare for A.

Outputs. For a DATA symbol the tracker gives ``G = sat16(rnd(F, 14))`` per
component, from the same sum F, and the slope ``sat16(rnd(o, 8))``. At
j = 0 these are the raw values. For a HEADER it gives the raw gain and
slope unchanged and leaves its state as it was. The values leave on the equalizer's ``pg_*`` inputs exactly 6 clocks
after the channel estimator's ``pg_valid``, 2 clocks ahead of the first
bin of the symbol in the receiver.

The weights are the rounded values ``floor(32768 x + 1/2)`` (unsigned
Q1.15) of:

``WG[j] = 1 / (j + 1)``, ``WO[j] = 2 (2j + 1) / ((j + 1)(j + 2))``,
``WR[j] = 6 / ((j + 1)(j + 2))``

for j = 1 to 31. They are the weights of a recursive mean and of a least
squares line through all symbols since DATA 0, so up to the floor the
tracked values equal that mean and that line's value at the current
symbol. Beyond the floor the trackers keep the weights of entry Dc - 1 and
forget old symbols geometrically, which bounds the effect of a gain or rate
that drifts within a long frame.

The step s is correct while the loop's phase step between two DATA
symbols lies within half a sample. With the reset gains of ``SCO_GAINS`` a
step is at most 0.13 sample of rate (at the loop's 120 ppm clamp) plus
0.125 sample of proportional step. A late initial rate that arrives during
DATA 0 (m = 1 in the SCO loop section) moves DATA 1 by ``5440 r0``, which is
more than half a sample above about 92 ppm. The fit is then one sample off
from DATA 1 on.

Tracking error in the SNR
^^^^^^^^^^^^^^^^^^^^^^^^^

The tracked values keep part of the pilots' noise, which lands on every
bin of the symbol. The tracker gives the equalizer that part as two
per-symbol values, KG for the gain and KO for the slope, in 2^-30 units,
and the equalizer adds ``kt = KG + ((KO (k - 225)^2) >> 16)`` to the
inverse SNR of each DATA bin.

The pilots' own inverse SNR comes from the HEADER's bins, because H and the
noise of a frame do not change after its second pass. For every HEADER bin
at a pilot of the gain (k = 17 + 32m, m = 0 to 13):

``SH = sum (Hr^2 + Hi^2)`` (exact), ``SN = sum n`` (exact)

over those 14 bins, where H is ``s_h`` and n is ``s_noise``. Both sums
restart at the HEADER bin with ``s_first``, and reset and ``flush`` clear
them. When a DATA symbol is updated:

==============  =============================================================
Step            Value
==============  =============================================================
normalization   ``tP = max(0, bitlen(SH) - 24)``, ``pvl_recip`` of
                ``SH >> tP`` gives rP and sP
pilot term      ``P = min((SN rP) >> (sP + tP - 19), 2^32 - 1)`` when SH
                is not zero, else ``P = 0``; a shift below zero is a left
                shift by its magnitude
factors         CG and CO from the table below
gain term       ``KG = (P CG) >> 16``
slope term      ``KO = (P CO) >> 16``
==============  =============================================================

P is ``16 SN / SH`` in 2^-30 units, the mean inverse SNR of the 14 pilots
taken with ``rho G`` as one. The raw gain has ``P / 14`` of relative error
variance. The raw slope comes from the angle of six lag-256 pairs, whose
variance is ``P / 6``. The average at the pilots' centre keeps none of the
raw slopes' errors (at the floor its move adds the error of the line fit's
rate, which the term leaves out), and the gain leaves turned back to k = 0
with the same offset that the equalizer applies. A delay error of tau samples in that
offset therefore turns bin k by ``2 pi (k - 225) tau / 1024`` against the
gain's value at k = 225, which is ``((k - 225) / 256)^2 P / 6`` of error at
bin k for the raw slope. Raw values, whose gain is referred to k = 0 with
the slope that is applied, have the same pivot.
The factors CG and CO are those variances of the tracked values relative
to the raw ones, divided by 14 and 6, in unsigned Q0.16:

* ``CG = TG[j]`` and ``CO = TO[j]`` when j = 0 or ``n <= Dc - 1``,
* ``CG = TG[Dc - 1]`` and ``CO = TO[Dc - 1]`` when ``Dc <= n < 2 Dc``,
* ``CG = SG[Dc - 1]`` and ``CO = SO[Dc - 1]`` when ``n >= 2 Dc``.

TG and TO hold the growing fit's own values (the weights WG and WO
themselves), and SG and SO the values that a tracker settles to when it
keeps the weights of entry j for ever. Between Dc and 2 Dc the variance
falls from the first to the second, and the table keeps the first. The
values are ``floor(65536 x + 1/2)``, written with the weights into
``rtl/pvl_eq_track_table.vh`` by ``scripts/gen_eq_track.py``, which runs
the covariance recursion of both trackers in double precision and checks it
against the weights and the closed forms. Entries 1 to 6 of SG and SO are
never used.

====  =====  =====  =====  =====  =====  =====  =====
j     WG     WO     WR     TG     TO     SG     SO
====  =====  =====  =====  =====  =====  =====  =====
0     32768  32768  0      4681   10923  4681   10923
1     16384  32768  32768  2341   10923  1560   10923
2     10923  27307  16384  1560   9102   936    8142
3     8192   22938  9830   1170   7646   669    6445
4     6554   19661  6554   936    6554   520    5321
5     5461   17164  4681   780    5721   426    4527
6     4681   15214  3511   669    5071   360    3938
7     4096   13653  2731   585    4551   312    3483
8     3641   12379  2185   520    4126   275    3123
9     3277   11320  1787   468    3773   246    2829
10    2979   10426  1489   426    3475   223    2586
11    2731   9662   1260   390    3221   204    2382
12    2521   9002   1080   360    3001   187    2207
13    2341   8426   936    334    2809   173    2056
14    2185   7919   819    312    2640   161    1925
15    2048   7469   723    293    2490   151    1809
16    1928   7068   643    275    2356   142    1706
17    1820   6707   575    260    2236   134    1615
18    1725   6381   517    246    2127   127    1532
19    1638   6085   468    234    2028   120    1458
20    1560   5816   426    223    1939   114    1390
21    1489   5569   389    213    1856   109    1329
22    1425   5343   356    204    1781   104    1273
23    1365   5134   328    195    1711   100    1221
24    1311   4940   302    187    1647   96     1173
25    1260   4761   280    180    1587   92     1129
26    1214   4594   260    173    1531   88     1088
27    1170   4439   242    167    1480   85     1050
28    1130   4294   226    161    1431   82     1015
29    1092   4158   211    156    1386   79     982
30    1057   4030   198    151    1343   77     951
31    1024   3910   186    146    1303   74     921
====  =====  =====  =====  =====  =====  =====  =====

WO[0] and WR[0] are not used, and WG[0] enters only the gain steps at j = 0. The HEADER gives ``KG = KO = 0``, so
its SNR leaves out the error of its raw pilot values. With
tracking off (D = 0) every DATA symbol takes entry 0, which is the error of
its raw values.

The term takes the pilots' noise as white and of equal power, and ``rho G``
as one. On a channel whose pilots differ in power the slope's variance is
higher than ``P / 6``, and a ratio rho below one raises both terms by
``1 / rho^2``, which the term leaves out.

The reset value of ``TRACK_DEPTH`` is 32, the lowest floor. The choice
rests on a probe of the top-level testbench (not a listed test) with the
depth at 0 (off), 8, 16 and 32, on three frames of 100 16-QAM DATA symbols
each with ``MMSE_EN`` and ``SCO_EN`` set. The table gives the EVM at the
equalizer output, the mean of the three frames in dB:

================  ========  ========  ========  ========
Channel, SNR      Off       8         16        32
================  ========  ========  ========  ========
flat, 30 dB       -29.10    -29.30    -29.35    -29.37
+100 ppm, 30 dB   -27.91    -28.10    -28.15    -28.16
fs/8 LED, 15 dB   -12.21    -12.38    -12.44    -12.46
================  ========  ========  ========  ========

The probe's tracker turns no raw gain and does not average at the pilots'
centre. A rerun at depth 32 with each raw gain turned by its raw slope less
the new offset moves each frame's EVM by at most 0.04 dB on the flat and
the +100 ppm channel. No probe has been run with the average at the pilots'
centre, so the table shows the trend with the depth and not the EVM of the
tracker above.

On the fs/8 LED channel the probe gives 17,070 hard-decision errors in
594,000 bits with tracking off, and 15,972, 15,465 and 15,179 at depths 8,
16 and 32. The error falls with the depth in every case, because nothing in
the modelled link moves the gain or the true rate within a frame and the
loop's steps are exact known inputs. At the floor of depth 32 the gain keeps
1/63 of the raw variance (SG[31] against TG[0]) and the slope 0.084 (SO[31]
against TO[0]). A smaller depth only helps against drift within a frame,
such as a transmitter clock that wanders, which the model does not contain.

Zero-forcing case
~~~~~~~~~~~~~~~~~

With ``MMSE_EN`` clear, rho is 16384 and the output point is that of a
zero-forcing equalizer with the channel ``sat16(rnd(H W, 14))`` (Per-bin
arithmetic). G and the slope of a DATA symbol are the tracked values, and
``TRACK_DEPTH`` = 0 gives the raw ones. J is ``16 n / |Heff|^2`` in 2^-30
units, so the SNR is ``|Heff|^2 / (16 n)``, carried as a float with 12
significant bits, where a Q10.6 fixed point would saturate at 1023.98
(30.1 dB). A Q10.6 value v equals the float with ``EXP = p + 2``
and FRAC the 11 bits below the leading one of v at bit p, so the
statistics and the demapper give the same result for both forms of one
value (Scaling in the soft demapper section, Subcarrier fields in the
statistics section).

Clip unit
~~~~~~~~~

The clip unit runs once per symbol, with a shared multiplier, one
``pvl_recip`` and a square root that takes one bit per clock. It works in
LUT output units, in which the drive of the transmitter has DC gain one,
with the clip levels L (``CLIP_LEVELS[15:0]``), U (``CLIP_LEVELS[31:16]``)
and the bias b (``BIAS``), all signed. The symbol's window variance V is
``mv_var``. The window variance is referred to the transmitter by removing
the additive noise and dividing by the channel's power gain, both measured
on the HEADER symbol of the frame.

Frame values. For every bin of the HEADER symbol with active k, in order,
with H the input ``s_h``:

``E_k = Hr^2 + Hi^2`` (exact), ``S_H = sum E_k``, ``S_1`` = the sum of
E_k over the first 8 active k (k = 1 to 8 in the DCO build, k = 1 to 15 odd
in the ACO build), ``S_N = sum n``.

After the HEADER bin with ``s_last``:

==============  ===============================================================
Step            Value
==============  ===============================================================
noise           ``Vn = rnd(S_N, 5)`` (DCO), ``rnd(S_N, 4)`` (ACO)
reciprocal      ``t1 = max(0, bitlen(S_H) - 24)``, ``pvl_recip`` of
                ``S_H >> t1`` gives rH and sH
low band        ``u1 = max(0, bitlen(S_1) - 16)``, ``g = (S_1 >> u1) rH``
gain            ``Gi = usat16(rnd((g >> 4) NA, sH + t1 + 2 - u1))``
                (unsigned Q4.12), NA = 511 (DCO) or 751 (ACO)
==============  ===============================================================

Gi is the inverse power gain ``Na S_1 / (8 S_H)``, which takes the first
subcarriers as the DC gain. In the ACO build NA also holds the factor
``2 pi / (pi - 1)`` (751 / 256), by which the zero clip lowers the variance
of the drive. The frame values are valid when S_H, S_1 and Gi are nonzero.

Training value. ``VT = rnd(V1 + V2, 1)`` from ``mv_var`` of the frame's
TRAIN1 and TRAIN2 symbols.

Symbol arithmetic. For the training (V = VT, configuration of the HEADER's
epoch) and for each DATA symbol (V = its ``mv_var``, configuration of its
own epoch):

==============  ===============================================================
Step            Value
==============  ===============================================================
signal          ``Vd = max(0, V - Vn)``, ``w = max(0, bitlen(Vd) - 16)``,
                ``Vt = (Vd >> w) Gi`` (32 bits), so sigma^2 is
                ``Vt 2^(w - 12)``
square root     ``e = w - 12``; when e is odd ``x = Vt << 1`` and
                ``e2 = e - 1``, else ``x = Vt`` and ``e2 = e``;
                ``sq = floor(sqrt(x))``, so sigma is ``sq 2^(e2/2)``
reciprocal      ``pvl_recip`` of sq gives rS and sS
distances       ``du = max(0, U - b)``, ``dl = max(0, b - L)`` (17 bits),
                ``d = min(rnd(dist rS, 3 + sS + e2/2), 32767)`` for each
                (unsigned Q3.12, the rail's distance in sigma)
tables          ``i = d >> 8``, ``f = d mod 256``,
                ``F(d) = F[i] - (((F[i] - F[i+1]) f) >> 8)`` for F = Q, M1, M2
==============  ===============================================================

When Vt is zero both distances are 32767. A shift below zero in any rnd of
this section is a left shift by its magnitude.

The tables hold, in 2^-32 units and for ``x = i / 16`` (i = 0 to 128), the
tail probability ``Q[i] = round(2^32 Q(x))``, ``M1[i] = round(2^32 (phi(x) - x
Q(x)))`` and ``M2[i] = round(2^32 ((1 + x^2) Q(x) - x phi(x)))``, with phi
the standard normal density and Q its upper tail. M1 and M2 are the first and second
moments of the excess beyond the rail. They are generated by
``scripts/gen_clip_tables.py`` into ``rtl/pvl_eq_clip_table.vh``. Entry 0 of
Q and of M2 is 2^31 and entry 128 of every table is 0.

Attenuation and clipping noise, with Qu, M1u, M2u at du and Ql, M1l, M2l at
dl, and ``sq16(x) = (x >> 16)^2``:

=========  =====================================  ==========================================
Build      alpha (2^-23 units)                    kc (2^-32 units)
=========  =====================================  ==========================================
DCO        ``Aa = rnd(2^32 - Qu - Ql, 9)``        ``min(max(0, M2u + M2l - sq16(Qu + Ql)``
                                                  ``- sq16(ones(M1u - M1l))), 2^32 - 1)``
ACO        ``Aa = rnd(2^31 - Qu, 9)``             ``min(max(0, (M2u >> 1) - sq16(Qu)),
                                                  2^32 - 1)``
=========  =====================================  ==========================================

For a DATA symbol, when the square root was taken, the window variance is
then referred back from the clipped drive to sigma. The first values give
the ratio r of the clipped variance to sigma^2 (2^-32 units, relative to
the zero clip's own factor in the ACO build):

=========  =====================================================================
Build      r
=========  =====================================================================
DCO        ``min((Aa >> 7)^2 + kc, 2^32 - 1)``
ACO        ``x = min(max(0, 2^31 - M2u - ((du (M1u >> 16)) << 5) - sq16(M1[0] - M1u)),
           2^32 - 1)``, ``r = min((((x >> 4) 751) >> 4), 2^32 - 1)``
=========  =====================================================================

where du is the upper distance (Q3.12) and M1[0] the table's first entry
(the density at zero). Both distances become ``d' = (d s) >> 16`` with
``s = 2^15 + (r >> 17)``, which is ``(1 + r) / 2`` in 2^-16 units and
close to ``sqrt(r)``. The table step and the table above are then taken
again from d', and their Aa and kc are the symbol's. The training takes
the first values.

In the DCO build kc is the variance of the clipping noise relative to
sigma^2, which spreads over every subcarrier as the signal does. In the ACO
build the zero clip gives exactly one half on the odd subcarriers and puts
its noise on the even ones, so only the upper rail adds noise, half of its
excess power, and the lower level is not used.

The training value gives ``At = Aa``, and ``pvl_recip`` of At gives rT and
sT. A DATA symbol with Aa and kc then gives:

==============  ===============================================================
Step            Value
==============  ===============================================================
ratio           ``rho = usat16(rnd((Aa >> 7) rT, sT - 6))`` (Q2.14)
reciprocal      ``pvl_recip`` of Aa gives rD and sD, ``rD2 = rnd(rD^2, 15)``
clip term       ``tk = max(0, bitlen(kc) - 16)``,
                ``kq = min(rnd((kc >> tk) rD2, 2 sD - 29 - tk), 2^36 - 1)``
==============  ===============================================================

rho = 16384 and kq = 0 when ``MMSE_EN`` of the DATA symbol is clear, when
the frame values are not valid, or when At is zero. When Aa is zero and
``MMSE_EN`` is set, kq is 2^36 - 1.

Clip interface
~~~~~~~~~~~~~~

The clip unit pulses ``clip_valid`` once for every HEADER and DATA symbol
with ``clip_ratio`` (rho, unsigned Q2.14) and ``clip_tag`` (the symbol's
``mv_tag``). The HEADER always carries 16384. The channel estimator's pilot
unit measures the pilot gain G of a DATA symbol against ``rho H``, so that
``Heff = rho G H``. It takes the ratio from the last ``clip_valid`` before
the symbol's first pilot bin, and 16384 when there was none since reset or
``flush``.

=============================  ================================================
Event                          ``clip_valid`` of the symbol
=============================  ================================================
HEADER ``mv_valid``            2 clocks later
DATA ``mv_valid`` with valid   at most 250 clocks later
frame values
DATA ``mv_valid`` before the   at most 300 clocks after the HEADER's bin with
HEADER's last bin              ``s_last``
=============================  ================================================

A DATA symbol's ``mv_valid`` comes at least 1,061 clocks before its first
pilot bin, and the HEADER's last bin 368 clocks before the first pilot bin
of DATA 0, so every ratio arrives in time. The next symbol's
ratio can arrive after the first pilot bin of the current one. A TRAIN1
``mv_valid`` starts a new frame and abandons a DATA symbol still waiting
for the frame values. Only one DATA symbol waits, and a newer one replaces
it. ``flush`` clears the frame values and abandons any computation.

Accuracy
~~~~~~~~

The output error against a double-precision Y / Heff (Heff from the same
inputs) is below ``1 + |eq| (0.75 / |Heff| + 2^-12)`` LSB per component as
long as it does not saturate. The SNR lies within ``snr (2^-10 + 2.4 /
|Heff|)`` of the double-precision ``1 / (kq 2^-30 + 16 nt / |Heff|^2)``
from the same Heff, nt and kq, from 2^-5 to 2^23. Against the
double-precision Bussgang terms of a Gaussian drive with the same sigma,
alpha is within 5e-4 and kc within ``0.02 kc + 2^-30`` when every rail in
use lies at least one sigma from the bias, and within ``0.02 kc + 1e-3``
for closer rails, where the linear interpolation of M2 dominates. rho is within 1e-3 of the ratio of the two attenuations. The unit testbench checks these bounds.

The clip terms keep two approximations, because neither can be replaced by
an exact step of the same cost:

* The window variance of a DATA symbol is referred back to sigma in one
  first-order step, so a rail near the bias leaves kc low. For both rails
  at d sigma from the bias in the DCO build, with exact tables and no
  noise, kc is low by 15% at d = 1, 12% at 1.5, 4.1% at 2 and 0.7% at 2.5
  (kq by 1.8, 0.73, 0.20 and 0.03 dB), by analysis of the steps above in
  double precision. Repeating the step converges slowly (6% at 1.5 after a
  second step), and an exact inverse would need a table over both
  distances. The training takes no referral step. The ACO build's step
  has not been analysed.
* The HEADER is equalized with rho = 1 and kq = 0, because the frame
  values that refer its variance to the transmitter come from its own
  bins, which have left the equalizer by the time the values are known.
  Its effective SNR therefore leaves out its clipping noise, and its
  points keep the ratio of its attenuation to the training's.


Latency
~~~~~~~

Every bin leaves exactly 48 clocks after it arrives, with its k, first,
last and tag unchanged. The equalizer never stalls and does not reorder
bins. A ``flush`` clears the valid pipeline and the captured pilot values.
A bin or a ``pg_valid`` presented in the ``flush`` clock is dropped with
them, and every bin presented after it leaves 48 clocks later.
