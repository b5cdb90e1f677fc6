Resampler
---------

The resampler takes one raw sample per accepted input and emits only the
1,024 body samples of each symbol, one output for one raw input. The timing
of a body has three parts. The integer part places the body on the raw
stream, and a slip or insert in the CP before a body moves it by one sample.
The bulk fraction, the timing offset at the centre of the body less the
integer part, travels in the symbol tag and is removed in the frequency
domain. The Farrow interpolator removes only the drift inside the body.

Schedule
~~~~~~~~

For a frame with boundary B (``frame_boundary``), BACKOFF from the
configuration of the epoch of raw sample B - 64, and D the net count of
slips minus inserts executed so far in the frame, body sample j (0 to 1023)
of a symbol sits at raw index p_j = B + O - BACKOFF + D + j:

=========  =============  =============================  ==================
Symbol     O              CP before the body (raw)       Rate and bulk
=========  =============  =============================  ==================
TRAIN1     0              \-                             zero
TRAIN2     1088           64                             zero
EXTENSION  2176           64                             zero
HEADER     3264           64                             zero
DATA n     4352 + 1088n   64, 65 (slip) or 63 (insert)   from the SCO loop
FLUSH      of its slot    as for the symbol it replaces  zero
=========  =============  =============================  ==================

The EXTENSION body lies inside the header's 1152-sample cyclic extension,
which it splits into 64 + 1024 + 64 raw samples. It leaves as a FLUSH symbol
(type FLUSH, zero samples). Its purpose is to push TRAIN2 out of the FFT one
symbol period earlier than the HEADER body would, so the initial SCO rate is
known before DATA 0 begins. Units after the resampler treat it as any other
FLUSH.

A symbol begins in the clock in which raw sample p_0 + 4 of its body is
presented at ``s_*``, and the resampler then decides what the body is. It is
a FLUSH instead of the scheduled symbol when ``rs_stop`` came for the frame in
an earlier clock, when ``hdr_done`` came with
``hdr_ok`` low, or when the symbol is DATA n with n >= N, N being
``hdr_bits[53:43]`` of a ``hdr_done`` with ``hdr_ok`` high. Until
``hdr_done`` arrives, data symbols continue. After such a FLUSH the frame is
over. The EXTENSION ends the frame only when ``rs_stop`` was seen before it
began. Otherwise the HEADER follows it.

``hdr_done`` and ``rs_stop`` apply to the active frame and are ignored while
no frame is active. ``rs_stop`` is taken only once the TRAIN1 body of the
frame has begun, because an earlier one can belong to the frame before. A ``frame_start`` that arrives while a frame is active is
held and becomes active when the earlier frame ends. It must arrive, and become active, before
raw sample B - 64 reaches the input. A frame whose B - 64 has already passed
when it becomes active is dropped and flagged by the bound checker.

Slip and insert
~~~~~~~~~~~~~~~

For DATA symbols the loop supplies ``sco_phase`` (timing offset at the centre
of the next body, 2^-14 samples) and ``sco_rate``. The values latched from
the last ``sco_valid`` at least three clocks before the last body sample of
the previous symbol reaches the input apply. With phi = ``sco_phase``::

    b = phi - D * 2^14
    b >  8192:  slip,   the CP is 65 samples, D = D + 1, b = b - 16384
    b < -8192:  insert, the CP is 63 samples, D = D - 1, b = b + 16384

The tag carries ``sat_16(b)`` as the bulk fraction in Q2.14 samples, and zero
for the other symbol types. A CP changes by one sample at most. ``ev_slip``
or ``ev_insert`` pulses with ``m_first`` of the body that follows the changed
CP, and the loop's ``body_first`` comes with ``m_first`` of every body. D is kept in 10 bits. The latched ``sco_*`` values are cleared when a frame
becomes active, so a frame without loop updates runs at rate zero.

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

For body sample j with rate r (``sco_rate`` in 2^-30 samples per sample, zero
for TRAIN1, TRAIN2 and HEADER), the interpolation point is p_j + d with
d = r (j - 511.5), carried as u = 16 d in Q1.15::

    u = clamp(rnd(r * (2j - 1023), 12), -32767, 32767)

With x[t] the raw sample at p_j + t (t = -4 to 4, so four samples of
look-ahead), the pre-adders and subfilters are::

    a_t = x[t] - x[-t],  s_t = x[t] + x[-t]                 t = 1..4
    V1 = sum_{t=1}^{4} rnd(C1_t * a_t, F1 - 4)
    V2 = rnd(C2_0 * x[0], F2 - 4) + sum_{t=1}^{4} rnd(C2_t * s_t, F2 - 4)
    V3 = sum_{t=1}^{4} rnd(C3_t * a_t, F3 - 4)

C_k_t and F_k are ``FARROW_C<k>_<t>`` and ``FARROW_FRAC<k>`` of
``rtl/pvl_farrow_coeffs.vh``, made by ``scripts/gen_farrow.py``. The script
fits subfilters 1 and 3 (odd) and 2 (even) by least squares over d from
-1/16 to 1/16 and the band up to 0.499 fs. Subfilter 0 is a unit impulse, and subfilter k is
stored as C_k / 16^k with F_k fraction bits, the largest that fits 16 bits.
V1 to V3 are in 1/16 of a sample unit. The output follows Horner's rule::

    h2 = V2 + rnd(u * V3, 15)
    h1 = V1 + rnd(u * h2, 15)
    y  = sat_16(x[0] + rnd(u * h1, 19))

Each ``rnd`` is formed as written (no intermediate rounding), so at rate zero
y equals x[0] bit for bit. The script also writes the predicted error of the
quantized design per subcarrier, which the resampler testbench checks the
hardware against. FLUSH bodies carry zeros.

Stream timing
~~~~~~~~~~~~~

Body sample j leaves on ``m_*`` exactly 19 clocks after raw sample p_j + 4 is
presented at ``s_*``. ``m_first`` marks j = 0 and ``m_last`` j = 1023. The tag
fields are constant over the symbol:

=============  ==============================================================
Field          Value
=============  ==============================================================
epoch          ``s_epoch`` of raw sample p_0 + 4
frame          ``frame_id`` of the frame's ``frame_start``
type           TRAIN1, TRAIN2, HEADER, DATA or FLUSH
symbol         n for DATA n, otherwise 0
bulk           b above, Q2.14
release        c + 1023 + PVL_L_FIX - (PVL_LAT_AFE + 2048 + PVL_LAT_BUF +
               PVL_LAT_LUT) modulo 2^16, with c the ``cycle_count`` value in
               the clock in which raw sample p_0 + 4 is presented at ``s_*``
=============  ==============================================================

The release value assumes samples in every clock, so the last raw sample
used by the symbol (p_1023 + 4) arrives 1023 clocks after p_0 + 4.

SCO loop
--------

The loop keeps a rate r in 2^-30 samples per sample and a phase phi in 2^-30
samples (40 bits, signed). It acts only on the events below, in the order
listed when several meet in one clock. The loop is *started* by the
``body_first`` of a HEADER, and m (0 to 2) counts the DATA bodies begun
since then.

==================================  ================================================
Event                               Action
==================================  ================================================
reset, ``flush``, ``frame_start``   r = 0, phi = 0, r0 = 0, no pending error,
                                    S = 1, the loop is not started, outputs zero
``sco_init_valid``                  r0 = clamp(``sco_init_rate``), and once the loop
                                    has started (a *late* initial rate), r = r0,
                                    phi = r * (4352 + 1088 m), the pending error is
                                    dropped, S = 1 + m, output
``sco_err_valid``                   the first S after ``frame_start`` (S = 1 after
                                    reset, ``flush`` and ``frame_start``) belong to
                                    the header and to bodies placed before the
                                    initial rate and are skipped, later ones are
                                    kept as the pending error e (a newer one
                                    replaces it, and one in the clock of a
                                    ``body_first`` waits for the next)
``body_first`` of HEADER            r = r0, phi = r * 4352, m = 0, output (a pending
                                    error is kept)
``body_first`` of DATA n, once a    with a pending error, phi = phi + 4 KP e and
HEADER has started the loop         r = clamp(r + lim(rnd(KI e, 9))), the error is
                                    used up, then phi = phi + r * 1088, m = m + 1
                                    (at most 2), output
==================================  ================================================

``clamp`` limits a rate to +/-128849 (120 ppm) and ``lim`` a rate step to
+/-262143. KP and KI are the unsigned 16-bit fields of ``SCO_GAINS``. With e
in 2^-14 samples, the proportional step is KP / 2^14 of the error and the
integral step is KI / 2^25 of it per sample. The reset values (KP = 1024,
KI = 64) give a proportional gain of 1/16 and a per-symbol integral gain of
about 0.0021, a damping of about 0.7. When SCO_EN is 0 in the
configuration of the tag's epoch, r and phi are set to zero at these events
instead. A late initial rate uses SCO_EN of the HEADER that started the loop.

*Output* means that ``sco_phase`` = sat_24(rnd(phi, 16)) in 2^-14 samples and
``sco_rate`` = r are presented and ``sco_valid`` pulses, 11 clocks after the
clock in which the update starts. The values hold until the next output or
reset. The phase is thus the predicted timing offset at the centre of the next
body, referred to the first training body, and the resampler applies it to that
body. ``sco_err`` is expected to be the residual timing offset of a body
after its bulk fraction has been removed.

An update starts in the clock of its ``body_first`` or ``sco_init_valid``
and takes 11 clocks, and updates never overlap. A late initial rate that
arrives while an update is in progress starts in the clock in which that
update presents its output. A ``body_first`` must not arrive while an update is
in progress. A late initial rate must start before the ``body_first`` of
DATA 1 (m below 2). Otherwise it is dropped, and the unit checker flags it.

In normal operation the late form is used with m = 0. The EXTENSION pushes
TRAIN2 out of the FFT, so the channel estimator gives ``sco_init_valid``
about 1,915 clocks after the last TRAIN2 body sample, which is about 760
clocks into the HEADER body. The update sets phi = 4352 r0 and skips one
error (the header's), so the resampler places DATA 0 at the initial rate and
phase. The HEADER itself stays at rate zero. The form at the HEADER applies only when the initial rate arrives
first, or in the same clock. The late form with m = 1 applies when the
initial rate arrives during DATA 0. DATA 0 is then placed at rate zero, and
DATA 1 is the first body placed by the loop (phi = 5440 r0).
