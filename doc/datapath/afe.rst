AFE front, sample buffer and LED post-distortion
------------------------------------------------

The AFE front (``pvl_afe_front``) turns each ADC code into a signed 16-bit
sample, counts samples at the rails, runs the gain-code schedule and measures
the background level, the per-symbol window means and the fine gain. The
sample buffer (``pvl_sample_buffer``) delays the stream by 2048 samples, and
the LED post-distortion stage (``pvl_led_lut``) removes the background,
applies the fine gain and looks the result up in the LUT.

In this section a sample is accepted in clock c when ``s_adc_valid`` is high
in clock c and the block is out of reset (interface specification, Clock,
reset and builds).
Every count below is in accepted samples, so gaps in ``s_adc_valid`` delay
events but never change their result. ``cfg(e)`` is ``cfg_new`` when e equals
``cfg_epoch`` and ``cfg_old`` otherwise, read in the clock where the field is
used. Field names are those of the configuration bus.

Latencies
~~~~~~~~~

=====================  =======  ==================================================
Macro                  Clocks   From and to
=====================  =======  ==================================================
``PVL_LAT_AFE``        5        acceptance clock to ``afe_valid``
``PVL_LAT_DET``        7        acceptance clock to ``det_valid``
``PVL_LAT_BUF``        2        input clock to output clock, beyond 2048 samples
``PVL_LAT_LUT``        9        ``s_valid`` to ``m_valid``
=====================  =======  ==================================================

A sample accepted in clock c therefore leaves the LUT in clock
c + 5 + 2 + 9 with index ``afe_index`` and the sample 2048 samples later in
the stream, when samples arrive in every clock.

Index, epoch and cycle counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The raw index is 0 for the first sample accepted after ``rst_n`` and counts
every accepted sample modulo 2^32. ``flush`` does not change it.

``commit_take`` is high in the clock where a sample is accepted while
``commit_req`` and ``gap_open`` are both high. The epoch of a sample is
``cfg_epoch`` in its acceptance clock, inverted when ``commit_take`` is high
in that clock. An epoch change that the register file makes on its own (at
a flush or while the receiver is disabled) therefore reaches the samples
accepted after it. The configuration of a sample is looked up in the clock
after its acceptance, so the sample that takes a commit already uses the new
configuration.

``cycle_count`` is 0 in the first clock after reset and counts every clock
modulo 2^16.

Sample conversion
~~~~~~~~~~~~~~~~~

For ADC code a (0 to 4095) with gain code g in force for the sample::

    c = (a - 2048) - ADC_OFFSET            (ADC_OFFSET signed 12 bits)
    G = tia(e)[16g+15:16g]                 (unsigned Q2.14, tia_new or tia_old as cfg)
    afe_sample = sat16(rnd(c * G, 12))

At unity gain (G = 0x4000) the sample is 4c. These are "AFE units" in the
register descriptions.

Gain code and compensation
~~~~~~~~~~~~~~~~~~~~~~~~~~

``m_gain_code`` is 0 after reset. A new code is driven together with a
one-clock ``m_gain_apply`` strobe, and only in a clock where ``gap_open``
was high in the previous clock, no earlier switch is still waiting and no
strobe was issued in the previous clock. In
the strobe clock, D = ``GAIN_DELAY`` and S = ``SETTLE`` are taken from
``cfg_new``. The samples accepted from the strobe clock on are numbered 0, 1,
2, and so on. Sample D is the switch sample: it and every later sample use
the new code for G, and every earlier one uses the old code.

The switch sample and the S - 1 samples after it are masked (none when S is
0). Masked samples are left out of the saturation counts, the AGC
measurement and the guard blocks below. ``gain_settled_index`` is set to the
switch sample index plus S (modulo 2^32) two clocks after the switch sample
is accepted. It is 0 after reset.

With ``AGC_EN`` 0 in ``cfg_new``, the wanted code is ``MANUAL_CODE`` and a
strobe is issued as soon as it differs from ``m_gain_code`` and the gap rule
allows. With ``AGC_EN`` 1, the wanted code comes from the AGC below, and its
strobe must also meet the slot rule of the AGC. A higher code means more TIA
gain.

AGC
~~~

The AGC measures the ADC-referred level of each frame in its frame window
(below) and changes the gain at most once per frame, in the guard after it.
Guards and idle periods are never measured, because they carry no
modulation and their level tells nothing about the frames' level. The code
is therefore held from one frame to the next.

For every unmasked sample of the frame window the AFE counts the sample (n),
counts it as high when ``|4c| > AGC_TARGET`` with ``AGC_TARGET`` from the
sample's configuration (h), and counts it as saturated when a is 0 or 4095
(s). The measurement completes in clock m, the clock after the window
closes. With code k in ``m_gain_code`` and MIN, MAX and SAT_LIMIT from
``cfg_new``::

    down = (s > SAT_LIMIT) or (2h > n)
    up   = not down and (16h < n)
    want = down ? k - 1 : up ? k + 1 : k,  then clamped to MIN..MAX

The wanted code takes this value in clock m + 3, and only when, in clock
m + 2, ``AGC_EN`` and ``rx_enable`` are high, no switch is waiting, no strobe
is issued and the wanted code equals ``m_gain_code`` (the previous one was
issued or dropped). A ``flush`` or ``frame_start`` in any clock from m - 1
to m + 2 discards the measurement. A measurement that is discarded or finds
these conditions unmet is ignored. While ``AGC_EN`` is 0 the wanted AGC code
follows ``m_gain_code``.

Slot of a frame
~~~~~~~~~~~~~~~

A wanted AGC code is issued only inside the slot of the frame that was
measured, so that the switch and its settling end before the next frame's
short preamble can start after a guard of ``PVL_GUARD_MIN`` (4352) samples.
With E = ``frame_end_index`` and B = ``frame_boundary`` of the last
``frame_end`` before the measurement completes::

    E'   = E                 when (E - B) mod 2^24 >= 5376
    E'   = B + 5376          otherwise           (modulo 2^32)
    span = (E' - B) mod 2^24
    w    = (span >> 13) + 16
    L    = E' + 4352 - w                     (modulo 2^32)

B + 5376 is the end of the shortest legal frame, which has one data symbol.
A frame ends earlier only when its header fails or times out (E = B + 4288),
and the transmitter's next short preamble still cannot start before
B + 5376 + 4352. w is the drift margin that the gap hold adds to the frame's
end (Frame sequencer, Gap and commit drain), so the slot also holds when the
next frame comes early by the sampling-clock drift. It is subtracted whatever
``SCO_EN`` is, because the lamp's clock offset is there with the loop off too.

In every clock c in which the wanted AGC code differs from ``m_gain_code``,
let t be the index of the next sample accepted after clock c, which is the
first sample counted for D when the strobe comes in clock c + 1. With D and
S from ``cfg_new`` in clock c, the code fits its slot when t + D + S <= L
(signed 32-bit difference).

* When it fits, the strobe comes in clock c + 1 if the gap rule allows it
  and, in clock c, ``rx_enable`` is high and ``flush``, ``frame_start`` and
  ``commit_take`` are low. ``cfg_new`` cannot change after such a clock, so
  the strobe uses the D and S that were tested.
* When it does not fit, the wanted code is dropped: from clock c + 1 on it
  equals ``m_gain_code``, and the measurement counts as ignored.
* A ``flush`` or ``frame_start`` in clock c also drops it.

A frame with a good header is measured within about 2,900 samples after E,
which leaves room for the largest D + S. With a sample accepted in every
clock, the ``frame_end`` of a failed header comes in the clock that accepts
sample B + 8221 (DCO) or B + 8155 (ACO), and that of a header timeout with
sample B + 9226. For the first slot test t is six samples later, so L - t
is 1485 (DCO) or 1551 (ACO) after a failed header and 480 after a timeout,
and a step whose D + S is larger is dropped.

Frame window
~~~~~~~~~~~~

A sample belongs to the frame window when it leaves the AFE (``afe_valid``)
after the clock of ``frame_start`` and before the window closes. Let B be
``frame_boundary`` and E = ``frame_end_index``, both taken modulo 2^24 as
frame positions (index - B). The window closes as follows, with the
``frame_end`` pulse in clock e:

* when the sample with index E leaves the AFE in clock e or later, the
  window holds the samples before it,
* when that sample left earlier and is the first CP sample of one of the
  last four data symbols (where every frame ends), the window holds the
  samples before it, as recorded when it left,
* otherwise the window holds the samples that left before clock e.

``flush`` and a new ``frame_start`` discard an open window. When the window
closes, n, h and s of the window (n and h saturate at 2^24 - 1, s at 65535)
go to the AGC and s is written to ``sat_frame``.

Saturation total
~~~~~~~~~~~~~~~~

``sat_total`` counts every unmasked accepted sample with code 0 or 4095 since
reset, two clocks after acceptance, and saturates at 2^32 - 1.

Detection output
~~~~~~~~~~~~~~~~

A running background r (signed Q16.6, 22 bits, 0 after reset, not cleared by
``flush``) is kept over the ``afe_sample`` stream x_i::

    d_i = x_i - (r_i >>> 6)
    e_i = (x_i << 6) - r_i
    r_(i+1) = r_i + (e_(i-1) >>> 10)         with e_(-1) = 0
    det_sample_i = sat8(rnd(d_i, 6))

Note that the update uses the error of the previous sample, which keeps the
loop to one adder per clock. ``det_index`` and ``det_epoch`` are those of the
sample.

Block history
~~~~~~~~~~~~~

The ``afe_sample`` stream is summed over aligned blocks of 64 samples
(indices 64b to 64b + 63, block number b). For each block::

    X_b = (sum of x) >>> 4                     (signed, 18 bits)
    Q_b = (sum of ((x * x) >> 13)) >> 4        (unsigned, 20 bits)

A block is good when none of its samples is masked and all of them carry the
same commit count (a 2-bit count of epoch changes in the stream). The last 64
blocks are kept.

Guard background and fine gain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At ``frame_start`` with boundary B, the AFE uses two groups of blocks:

* guard: the 8 blocks that end at the largest multiple of 64 that is at or
  below B - 1216, that is b = floor((B - 1216) / 64) - 8 to
  floor((B - 1216) / 64) - 1, so the window ends at least 64 samples before
  the short preamble,
* preamble: the 16 blocks from b = floor((B - 1088) / 64), which lie inside
  the short preamble and its CP, so their mean square equals that of the
  preamble body.

A group is usable when every block in it is good, carries the commit count of
the last sample that reached the block history before ``frame_start``, and is
still in the history. The last condition uses the block counter C, the
number of blocks complete in the clock of ``frame_start`` (the block whose
last sample is accepted in clock c is complete from clock c + 10), modulo
2^16. C must lie between 8 and 62 blocks past the first guard block, and
between 16 and 62 blocks past the first preamble block. An unusable group
leaves the previous value in place (background 0, fine gain 0x4000 and
ambient 0 after reset).

The guard background is ``bg = (sum of the 8 X_b + 16) >>> 5``, signed 16.

The fine gain uses F = 2 x (sum of the 16 Q_b), which is at most 2^24. The
mean square of the preamble is then 64 F in AFE units squared. With
FINE_REF from ``cfg`` of the frame:

#. If F is 0, the fine gain is 0xFFFF.
#. Otherwise find the even shift s (0 to 24) for which Fn = F << s lies in
   [2^24, 2^26). Let v = Fn[25:10] (Q0.16) and j = Fn[25:20].
#. Seed y = Y[j] (unsigned Q2.14) with Y[j] = round(2^14 / sqrt((j + 0.5) / 64))
   for j = 16 to 63.
#. Apply two Newton steps, each::

       p = (v * y) >> 16
       q = (p * y) >> 14
       w = max(0, 49152 - q)
       y = min(65535, (y * w) >> 15)

#. P = FINE_REF * y, m = 15 - s/2, t = P >> m. If t >= 2^17 the fine gain is
   0xFFFF, otherwise it is ``min(65535, (t + 1) >> 1)``.

This is ``FINE_REF / sqrt(64 F)`` in unsigned Q2.14, rounded.

The status outputs follow every usable computation: ``background`` is bg.
In the DCO build ``ambient = sat16(rnd(bg * fine_gain, 14) - LUT_BIAS)``,
the background in LUT index units (Q10.6) less the bias point, which leaves
the ambient light seen through the LED curve's scale. In the ACO build the
guard is dark and ``ambient = bg``.

Per-symbol background
~~~~~~~~~~~~~~~~~~~~~

During a frame the AFE sums the ``afe_sample`` stream over each body, the
1024 samples at B + 3264 (header) and B + 4352 + 1088n (data symbol n), in
16 runs of 64 samples. With R_k the sum of run k::

    M = (sum over k of (R_k >>> 4) + 32) >>> 6      (signed 16)

Masks are ignored here. The header mean is M_h and data symbol n gives M_n.
A data symbol whose mean comes before the header mean sends no entry.

Every value is sent to the LUT with one ``lutp_valid`` pulse:

=================  ==========================  ===============================
Entry              ``lutp_index``              ``lutp_background``
=================  ==========================  ===============================
training and       B - 64                      bg
header
data symbol n      B + 4288 + 1088n            ``sat16(bg + M_n - M_h)``
=================  ==========================  ===============================

``lutp_fine_gain`` is the frame's fine gain in every entry. The first entry is
sent within 100 clocks of ``frame_start``, and the entry of data symbol n
within 10 clocks after the last sample of its body leaves the AFE. Once
``frame_end`` has been seen, no entry is sent for a data symbol whose CP
start is at or after E (signed 24-bit position difference). Entries also
stop after 2000 data symbols, at ``flush`` and at the next ``frame_start``.
Body sums start only when the sample at B + 3264 leaves the AFE after
``frame_start``, so a frame that starts later than that sends only its first
entry.

Sample buffer
~~~~~~~~~~~~~

The buffer writes every input sample and its epoch into a 2048-entry ring
and reads, in the same clock, the entry that the write replaces. An input
sample in clock c gives an output in clock c + 2 when at least 2048 samples
were written since reset or the last ``flush`` before it. The output carries
the sample and epoch written 2048 inputs earlier and ``m_index = s_index -
2048``. A sample in the ``flush`` clock is the first one written after the
flush. The outputs of the inputs in the ``flush`` clock and in the clock
before it are dropped.

LED post-distortion
~~~~~~~~~~~~~~~~~~~

The LUT keeps a queue of four ``lutp`` entries and an active pair (background
0 and fine gain 0x4000 after reset). An input sample presented in clock k is
compared with the entry at the head of the queue in clock k. When
``lutp_index`` of that entry is at or below the sample index (signed 32-bit
difference), the entry becomes the active pair for that sample and leaves
the queue. An entry is therefore first compared with the sample presented in
the clock after its ``lutp_valid`` pulse, and the sample presented in the
clock after an activation activates nothing. ``flush`` empties the queue,
keeps the active pair, drops an entry pushed in its clock, and no sample
presented in the ``flush`` clock or the clock before it activates an entry.
An entry that arrives with the queue full is dropped.

For an input sample y with epoch e and active pair (bg, fg), with LUT_EN,
LUT_BANK and LUT_BIAS from ``cfg(e)``::

    t = y - bg                              (17 bits)
    p = rnd(t * fg, 14)
    u = p + LUT_BIAS, clamped to 0..65535
    i = u >> 6,  f = u & 63
    {slope, value} = bank LUT_BANK, entry i
    m_sample = sat16(value + rnd(slope * f, 6))

With LUT_EN 0 the output is y. ``m_index`` and ``m_epoch`` are those of the
input.

The APB window reaches the bank that ``LUT_BANK`` of ``cfg_new`` does not
select. A ``lut_wr`` writes ``lut_wdata`` at ``lut_addr`` in that clock. A
``lut_rd`` taken in clock c gives ``lut_rdata`` in clock c + 1. After a
commit that swaps banks, samples of the old epoch still read the bank that
the window addresses until the last of them has passed the LUT, up to about
2,100 clocks with a sample in every clock. The datapath has priority there.
``lut_ready`` is low in every clock in which the datapath reads that
bank, a ``lut_rd`` or ``lut_wr`` is taken only in a clock with
``lut_ready`` high, and the register file repeats the strobe until it is
taken (interface specification, Requests that meet). The register file
refuses window writes while a commit is pending, but a commit taken while
the receiver is disabled or completed by a flush clears that at once, while
samples of the old epoch still pass the LUT.
