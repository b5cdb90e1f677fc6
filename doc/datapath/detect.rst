Detection and timing
--------------------

Detection runs on the 8-bit background-removed stream from the AFE
(``s_sample``). Every accepted sample advances the arithmetic below by one
step, whatever the gaps in ``s_valid``. In this section *n* counts accepted
samples and x[n] is ``s_sample`` read as signed, with -128 replaced by -127.
Samples before the first one accepted after reset or a flush count as zero.

Autocorrelation trigger
~~~~~~~~~~~~~~~~~~~~~~~

The delayed autocorrelation, its companion at half the lag and the energy
of both windows are exact integers::

    P[n] = sum_{i=0}^{511}  x[n-i] * x[n-i-512]     (signed, fits 24 bits)
    Q[n] = sum_{i=0}^{511}  x[n-i] * x[n-i-256]     (signed, fits 24 bits)
    R[n] = sum_{i=0}^{1023} x[n-i]^2                 (unsigned, fits 24 bits)

R is the energy of the newest window plus that of the delayed one, so P is
compared with their mean, and ``|P| <= R / 2`` for every input. A window that is
quieter than the one before it (a frame end into the guard, or a gain step)
therefore cannot raise the ratio. The sums are normalized by one shift and
compared without a divide:

=============  =================================================================
Step           Value
=============  =================================================================
shift          s = max(0, L - 15), where L is the bit length of R[n]
               (L = 0 for R = 0)
normalized     Pn = P >>> s clamped to +/-16383, Rn = R >> s
squares        Aq = (Pn * Pn) >> 12, Bq = (Rn * Rn) >> 14, both 16 bits
gate           G is true when Q < (P >>> 2), compared as signed values
on             G and Bq != 0 and Aq * 2^16 >= DET_THRESH * Bq
off            Bq == 0 or Aq * 2^16 < DET_RELEASE * Bq
=============  =================================================================

Aq / Bq is 4 P^2 / R^2, the squared ratio of P to the mean window energy. It
never exceeds 1 apart from rounding. On a clean short preamble it reaches
SNR^2 / (SNR + 1)^2 (0.94 at 15 dB). On noise, on data, and at a frame end or
gain step it is of the order of 1/512.

The gate G rejects a slowly decaying offset, which the background tracker of
the detection output leaves after reset and at an ACO frame end into the dark
guard. Such an offset is as periodic at lag 512 as a preamble and can reach
Aq / Bq = 0.8 for thousands of samples, but its Q is close to P. The short
preamble negates every 256 samples, so Q is at or below -P in the DCO
build, and near or below zero in the ACO build, where the clipped quarters
hardly overlap. The gate applies only to *on*, so the trigger keeps its
hysteresis.

DET_THRESH and DET_RELEASE are the trigger and release levels of the
``DET_THRESH`` register, both unsigned Q0.16 on Aq / Bq. The trigger
state is set on *on* and cleared on *off*, so it has hysteresis when the
release level is below the trigger level. A rising edge of the trigger
state at sample n opens a validation window, but only while ``rx_enable``
is high. Each sample uses the configuration of its own epoch tag.

Cross-correlation marks
~~~~~~~~~~~~~~~~~~~~~~~

The correlation uses the signs of the first 128 samples of the long
training body, which ``scripts/gen_detect_signs.py`` computes from the
frame format of the interface specification and writes into
``rtl/pvl_detect_signs.vh``. The DCO build takes the signs of the body
built from every active subcarrier. The ACO build takes the body built from
the odd subcarriers after the zero clip, and a clipped sample counts as
negative. With c[t] = +1 for a sign bit of 1 and -1 otherwise::

    C[n] = sum_{t=0}^{127} c[t] * x[n-127+t]
    E[n] = sum_{t=0}^{127} x[n-t]^2

Sample n is marked when C > 0, ``(E >> 5) != 0`` and
``C^2 >= (XCORR_THRESH * (E >> 5)) >> 4``, which is the test
C^2 / (128 E) >= XCORR_THRESH in Q0.16 on a positive correlation only. The
sign matters in the ACO build, where the clipped body 512 samples on is the
complement of the start and correlates negatively. A mark at n means that the training
body may start at raw index ``index(n) - 127``.

Peaks and pairs
~~~~~~~~~~~~~~~

A peak is formed at a marked sample m when no peak was formed at m-1 to
m-4. Its best position b is the sample in m-2 to m+2 with the largest
magnitude of C, the earliest one on a tie. The peak is *in a window* when a validation window
is open at sample m (the window of a trigger at m itself counts). Peaks in
a window are stored in a table of eight entries, the oldest one replaced
first, and the table is emptied when 1120 samples pass with no new entry.

When a peak with best position b2 is formed, the table is searched in
parallel for an entry b1 with 1086 <= b2 - b1 <= 1090 (the difference taken
modulo 2^16). The oldest such entry is taken and the pair is accepted with
boundary B = index(b1) - 127. The second peak needs no window of its own.

A validation window lasts 3264 samples from its trigger. A new trigger
restarts it at 3264 and keeps the table. A peak in a window, formed at mark
m, extends the window at sample m + 2, where its neighbours are known, to at
least 1128 samples counted from that sample, which is 1120 samples after the
peak enters the table eight samples later. The extension takes effect at
m + 2, so the window cannot run out while the peak waits for the table, and
a pair whose first peak lies in a window is always decided while the window
is still open. When the window runs out without an
accepted pair, ``ev_false_alarm`` pulses once. A decision, accepted or
rejected, empties the table at once, discards the peaks formed in the next
eight samples and closes the window nine samples after the one at which the
second peak was formed. ``det_busy`` is high while a window is open and
while a decided pair is in the candidate checks below, so it falls in the
clock of ``cand_valid``, ``ev_reject`` or ``ev_false_alarm`` and the
sequencer's gap stays shut from the trigger to the outcome. These sample
offsets assume samples in every clock.

Candidate checks and timestamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With S = B - 1152, the start of the short preamble, the candidate is
rejected (``ev_reject`` pulses and ``cand_valid`` does not) when either
signed 32-bit difference is negative:

* S - (index of the last sample at which ``s_epoch`` changed), once such a
  change has been seen since reset or flush
* S - ``gain_settled_index``, read in the clock of the decision

``gain_settled_index`` is therefore expected to be the raw index of the
first sample after the settling of the latest gain change, issued or
pending. A gain change issued after the decision cannot touch the training,
because the AFE issues none while ``det_busy`` is high or a candidate is in
flight.

Otherwise ``cand_valid`` pulses with ``cand_boundary`` = B and
``cand_timestamp`` equal to ``timebase`` in the clock in which the ADC
accepted sample B. That clock is PVL_LAT_DET (7) clocks before the clock in
which sample B was presented at ``s_*``. The unit keeps the low 16 bits of
the timebase of the last 127 samples and computes::

    cand_timestamp = T - ((T[15:0] - T_B) mod 2^16)

where T is ``timebase`` in the decision clock and T_B the kept low part for
sample B. The result is exact when the timebase advances by less than 2^16
between the two clocks, which holds for any timebase that counts at most 45
per clock.

After reset or a flush, T_B is unknown for a sample with fewer than 127
samples accepted before it, because the history of the samples before the
flush is gone. No candidate takes such a value. Its peak would have its best
position among the first 127 samples, but a peak is stored only in a
validation window, and no window opens before 256 samples have been
accepted: until then Q is zero, so the gate G is false. A frame whose first
training peak forms that early, because the flush came in the first 127
samples of its first training body, therefore gives no candidate, and its
second training peak finds no entry to pair with. The checker asserts that no window is open
at any of the first 129 samples after reset or a flush.

Latency and state
~~~~~~~~~~~~~~~~~

=================================  ================================================
Event                              Clock
=================================  ================================================
``cand_valid``, ``ev_reject``      30 clocks after the sample at which the second
                                   peak is formed (m2 + 2) is presented at ``s_*``
``ev_false_alarm``                 18 clocks after the sample on which the window
                                   ran out is presented
=================================  ================================================

Accepted pairs therefore decide about B + 1217 samples plus 30 clocks, far
ahead of the limit of B + 1984 (the first training CP reaching the
resampler), which a bound assertion checks. ``flush`` clears the sums, the
trigger state, the window, the table and the epoch history, and samples in
the pipeline are dropped. Counting restarts with the first sample presented
after the flush. The delay-line RAMs restart with the flush and keep their
contents. The autocorrelation reads its line as zero until it has been
refilled, and the timebase history is unknown until 127 samples have been
accepted, as given above.
