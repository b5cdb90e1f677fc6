Equalizer
---------

The equalizer (``pvl_equalizer``) takes each forwarded bin with its Y, H
and noise, applies the symbol's common gain, pilot slope and bulk timing
fraction to H, and divides Y by the result. It also gives the effective SNR
that scales the LLRs. The transmitter's scale is carried by H, because the
training BPSK has unit energy, so the output lies on the normalized
constellation of the interface specification.

This release is zero-forcing. The MMSE weight, the Bussgang attenuation
and the clipping-noise terms (``MMSE_EN``, ``CLIP_LEVELS``, ``BIAS``,
``mv_mean`` and ``mv_var``) are not built yet. The datapath has the places
for them: the weight enters where ``|Heff|^2`` is inverted and the clipping
noise where the noise is inverted.

Per-symbol values
~~~~~~~~~~~~~~~~~

``pg_gain`` (G, Q2.14) and ``pg_slope`` are captured at ``pg_valid`` and
take effect at the next bin with ``s_first``. That bin and every later bin
of the symbol use them.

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
channel         ``Heff = sat16(rnd(H W, 14))`` per component
scale           ``q = 15 - bitlen(ones(Heffr) | ones(Heffi))``, ``Hn = Heff << q``
                (16 bits)
power           ``Pn = min((Hnr^2 + Hni^2) >> 7, 2^24 - 1)`` (at least 2^21)
reciprocal      ``pvl_recip`` of Pn gives r and sh
inverse         ``Ir = sat17(rnd(Hnr r, 15))``, ``Ii = sat17(rnd(-Hni r, 15))``
output          ``eq = sat16(rnd(Y I, sh - 5 - q))`` per component (Q4.12),
                where ``Y I`` is the full complex product
==============  ===============================================================

The output shift is always from 1 to 18. The effective SNR uses the noise
n (``s_noise``, the noise variance of Y divided by 16) and a second
``pvl_recip`` of n, which gives rn and shn:

``T = (Pn >> 8) rn``, ``e = 2q + shn - 2``

``eq_snr = 65535`` when e is negative, otherwise ``usat16(rnd(T, e))``
(``rnd(T, 0)`` is T). This is ``|Heff|^2 / (16 n)`` in unsigned Q10.6.

The output error against a double-precision Y / Heff (Heff from the same
inputs) is below ``1 + |eq| (0.75 / |Heff| + 2^-12)`` LSB per component,
and the SNR error below ``1 + snr (2^-10 + 2.4 / |Heff|)`` LSB, as long as
neither saturates. The unit testbench checks both bounds.

Special cases:

* When Heff is zero, eq and eq_snr are zero.
* When n is zero and Heff is not, eq_snr is 65535.
* In the ACO build every even k is forwarded with eq and eq_snr zero.

Latency
~~~~~~~

Every bin leaves exactly 36 clocks after it arrives, with its k, first,
last and tag unchanged. The equalizer never stalls and does not reorder
bins. A ``flush`` clears the valid pipeline and the captured pilot values.
A bin or a ``pg_valid`` presented in the ``flush`` clock is dropped with
them, and every bin presented after it leaves 36 clocks later.
