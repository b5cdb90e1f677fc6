DC-bias removal
---------------

The DC-bias unit (``pvl_dc_bias``) measures the mean and variance of every
1024-sample body and subtracts a bias estimate from each sample before the
FFT. Only bin 0 sees the difference between the estimate and the true mean,
and bin 0 is never used.

Centering
~~~~~~~~~

Every input sample x (signed 16) leaves as

``y = sat16(x - b)``

where b depends on the symbol type of the sample's tag:

============  ========================================================
Type          b
============  ========================================================
TRAIN1        ``BIAS`` of the configuration selected by the tag's epoch
FLUSH         no subtraction, y = x
other         ``mv_mean`` of the most recent symbol that produced one
============  ========================================================

The "most recent symbol" is the last non-FLUSH body that ended before this
body started, whatever its frame. After reset or flush it is 0 until a body
ends. ``m_first``, ``m_last`` and ``m_tag`` are the input values delayed with
the sample. The latency from ``s_*`` to ``m_*`` is 4 clocks, and samples may
arrive in every clock with no gap between bodies.

Mean and variance
~~~~~~~~~~~~~~~~~

For every body that is not FLUSH, the unit sums the input samples (before
centering) from the sample with ``s_first`` to the sample with ``s_last``:

``S1 = sum x`` (exact, 26 bits), ``S2 = sum x^2`` (exact, 41 bits unsigned)

and reports

``mv_mean = rnd(S1, 10)``

``mv_var = max(0, rnd(S2, 10) - mv_mean^2)``

with ``mv_tag`` equal to the tag of the body. ``mv_mean`` always fits in 16
bits and ``mv_var`` in 31 bits, so neither saturates. ``mv_valid`` is a
one-clock pulse 9 clocks after the clock of the input sample with
``s_last``. Note that ``mv_var`` uses the rounded mean, so it differs from
the exact window variance by less than ``|mv_mean| + 1``.

The mean divides by 1024 whatever the number of samples between ``s_first``
and ``s_last``, so every body must have exactly 1024 samples. A flush clears the sums, the pipeline and the stored mean.

FFT
---

The FFT (``pvl_fft``) takes the centered body x[0..1023] of each symbol and
emits its DFT divided by 32. It packs the body into the complex sequence
``z[m] = x[2m] + j x[2m+1]`` (m = 0 to 511), runs a 512-point radix-2^2
decimation-in-frequency pipeline on it, stores the result in a reorder RAM,
and separates the real-input bins in a split stage. TRAIN1, TRAIN2, HEADER
and DATA symbols give bins. Symbols of every other type (FLUSH, and
DISCARD, a code of the tag that no unit sends) are consumed and give
none.

The position of a sample within its body is counted from the sample with
``s_first``, so every body must have exactly 1024 samples. ``s_last`` is not
used by the datapath. Samples can arrive with any number of empty clocks
between them.

Twiddle table
~~~~~~~~~~~~~

Every rotation uses one generated quarter-wave table of 257 entries,

``Q[i] = round(16384 cos(pi i / 512))``, i = 0 to 256

(no entry lies within 0.0003 of a rounding tie), written into
``rtl/pvl_fft_cos_table.v`` by ``dv/unit/fft/gen_cos_table.py``. For an
exponent m
(0 to 1023), with ``i = m mod 256``:

=============  ==============  ==============
``m div 256``  C[m]            S[m]
=============  ==============  ==============
0              ``Q[i]``        ``Q[256-i]``
1              ``-Q[256-i]``   ``Q[i]``
2              ``-Q[i]``       ``-Q[256-i]``
3              ``Q[256-i]``    ``-Q[i]``
=============  ==============  ==============

so that ``W^m = exp(-j 2 pi m / 1024) ~ (C[m] - j S[m]) / 2^14``. The
rotation of a complex value a by W^m is

``tr = (ar C[m] >>> 12) + (ai S[m] >>> 12)``

``ti = (ai C[m] >>> 12) - (ar S[m] >>> 12)``

``rot(a, m) = (rnd(tr, 2), rnd(ti, 2))``

where the products are exact and each shift is a floor, so ``rot(a, 0)``
returns a unchanged.

Complex pipeline
~~~~~~~~~~~~~~~~

The pipeline has nine butterfly stages s = 1 to 9 with half-span
``h = 2^(9-s)`` (256 down to 1). Let ``a0[n] = z[n]``. Stage s forms
``a_s`` from ``a_(s-1)`` for every n with bit h of n clear:

1. ``u = a_(s-1)[n]``, ``v = a_(s-1)[n + h]``.
2. On even stages (2, 4, 6, 8) v is multiplied by -j, ``(vr, vi) <- (vi,
   -vr)``, when bit 2h of n is set.
3. Stages 1 to 4 keep full precision: ``a_s[n] = u + v``, ``a_s[n+h] = u -
   v``. Stages 5 to 9 halve with rounding: ``a_s[n] = rnd(u + v, 1)``,
   ``a_s[n+h] = rnd(u - v, 1)``, each component.
4. After each even stage, every element is rotated:
   ``a_s[n] <- rot(a_s[n], m)`` with ``q = (n mod 4h) div h``,
   ``e = (0, 2, 1, 3)[q]`` and ``m = (256 / h) (n mod h) e``.

The components have the widths below. The bounds of the arithmetic make
every value fit, so none of these steps wraps or saturates.

=======================  ==========
Value                    Bits
=======================  ==========
z                        16
a1                       18
a2 and its rotation      19
a3                       20
a4 to a9                 21
=======================  ==========

The result is the DFT of z divided by 32, in bit-reversed order. It is
saturated to 18 bits per component as it is written to the reorder RAM:

``Zs[bitrev9(n)] = sat18(a9[n])``, n = 0 to 511

where ``bitrev9`` reverses the 9 bits of n.

Split stage
~~~~~~~~~~~

For a bin k (1 to 511), with ``A = Zs[k]`` and ``B = Zs[512 - k]``:

``Sr = Ar + Br``, ``Si = Ai - Bi``, ``Dr = Ar - Br``, ``Di = Ai + Bi`` (19
bits each)

``tr = (Dr C[k] >>> 12) + (Di S[k] >>> 12)``

``ti = (Di C[k] >>> 12) - (Dr S[k] >>> 12)``

``m_re = sat16((4 Sr + ti + 4) >>> 3)``

``m_im = sat16((4 Si - tr + 4) >>> 3)``

This is ``X[k] = (Z[k] + conj(Z[512-k])) / 2 - j/2 W^k (Z[k] -
conj(Z[512-k]))`` on the scaled values, so ``m_re + j m_im`` approximates
``DFT1024(x)[k] / 32``. On random full-band input the output differs from the
exact value by less than 5 LSB per component and by about 0.75 LSB RMS
(0.44 LSB on single tones), so the testbench allows 5 LSB and 1 LSB RMS.

The reorder RAM holds 18 bits, so a bin pair whose Z exceeds that range
(one of the two bins above about four times the output range) is
saturated there, and the other bin of the pair is then wrong too. Such an
input saturates the output anyway.

Output order and timing
~~~~~~~~~~~~~~~~~~~~~~~

A symbol's bins are available once the pipeline has pushed all 512 values
of its z into the reorder RAM. The pipeline advances only on input pairs,
so this happens while the next symbol enters, and the last symbol of a frame
is pushed out by the FLUSH symbol. The first pilot bin of a symbol leaves
exactly 49 clocks after the clock of the input sample x[1021] of the symbol
that follows it, however the input samples are spaced.

Every TRAIN1, TRAIN2, HEADER and DATA symbol then gets one output pass,
counted in clocks from the first pilot bin (t = 0):

================  ==========================================================
t                 Output
================  ==========================================================
0 to 15           pilots k = 17 + 32p, p = t, ``m_pilot`` 1, ``m_first`` on t = 0
16 to 79          nothing
80 to 717         k = 1 to 511, four bins in every five clocks: bin k leaves
                  at ``t = 80 + 5 ((k-1) div 4) + (k-1) mod 4``, ``m_last``
                  on k = 511
================  ==========================================================

``m_tag`` is the tag of the symbol on every bin. A new pass can only
start after the previous one has ended, which the 1024 input samples between
two completions guarantee.

===========================================  ===========  =========
Input spacing                                First pilot  k = 511
===========================================  ===========  =========
every clock, no gap between bodies           1071         1788
every clock, 64 empty clocks between bodies  1135         1852
===========================================  ===========  =========

The latencies are in clocks from the last input sample of the symbol.

A flush ends a pass at once, clears the pipeline's control state and
forgets every symbol that has not completed. The delay lines and the
reorder RAM keep their contents, which no later output uses.
