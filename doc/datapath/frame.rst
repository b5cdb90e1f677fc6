Frame sequencer
---------------

The sequencer (``pvl_seq``) keeps one record per frame in a table of four
entries indexed by ``frame_id``. A record is in use from its ``frame_start``
until its ``fr_valid``, so a record that has ended but still waits to report
behind an older one is in use. At most two records are in use at a time.
Clock numbers below count from the clock in which the named input is
presented (clock t).

Candidates
~~~~~~~~~~

A candidate presented on ``cand_valid`` in clock t is checked against the
span limit that holds in clock t and against the table in clock t + 2. It is
accepted when all of these hold in clock t + 2:

* ``rx_enable`` is high and no ``flush`` came in clocks t to t + 2,
* fewer than two records are in use,
* no span limit is set, or ``cand_boundary - limit`` taken as a signed 32-bit
  value is zero or more.

An accepted candidate gives ``frame_start`` in clock t + 3 with
``frame_boundary = cand_boundary`` and ``frame_id`` one above the previous one
(modulo 4, starting at 0 after reset). A candidate that meets the first and
the third condition but finds two records in use is dropped and counted:
``ev_cand_drop`` pulses in clock t + 3. Any other rejected candidate leaves no
trace. Because records report in the order in which they were opened, the
records in use always carry the newest frame ids, so the record of the next
``frame_id`` is free whenever fewer than two are in use.

The span limit belongs to the newest accepted frame. It is set to B + 4288
(the end of the header body) when the frame is accepted and moved to the
frame's ``frame_end_index`` when its header passes. A failed or timed-out header leaves it
at B + 4288. It is cleared by ``flush`` and by an ``ev_llr_drop`` that ends
the newest frame.

Header decoding
~~~~~~~~~~~~~~~

Header LLRs are taken while a record waits for its header. They belong to
the oldest such record. The LLRs of one header arrive in the order of the
header's data subcarriers, so the j-th LLR taken since the last decision
(j from 0) belongs to data subcarrier j, and ``hdr_llr_index`` is j mod 64.
The decoder first removes the scrambling sequence of the interface
specification (Header): with p[j] the j-th bit of the PN generator from
seed 0x1A3 (``PVL_HDR_SCRAMBLE_SEED``), the descrambled LLR is::

    L[j] = hdr_llr        when p[j] = 0
    L[j] = -hdr_llr       when p[j] = 1

Sixty-four signed sums S[i] start at zero and add L[j] at
``hdr_llr_index`` = i without saturation. They are 11 bits wide in the DCO
build and 10 bits in the ACO build, which holds the C copies of -127 to 127
exactly. After ``hdr_llr_last`` the decided header is h[63 - i] = 1 when
S[i] < 0, else 0, every S[i] returns to zero and the sequence restarts at
p[0] for the next header. ``flush``, reset and a header timeout (below) also
clear the sums and restart the sequence.

The CRC register starts at 0xFFFF. For each bit b of h[63] down to h[16],
f = crc[15] ^ b, crc = (crc << 1) mod 2^16, and crc ^= 0x1021 when f is 1. The
checks are:

===========  ==================================================
Check        Passes when
===========  ==================================================
CRC          crc equals h[15:0]
VER          h[63:60] = 1
MOD          h[59:56] <= 10
NSYM         1 <= h[53:43] <= 2000
===========  ==================================================

``hdr_done`` pulses in clock t + 4, where t is the clock of
``hdr_llr_last``, with ``hdr_bits`` = h and ``hdr_ok`` high when every check
passes. ``ev_frame_ok`` or ``ev_hdr_err`` pulses in the same clock.
``frame_end`` pulses three clocks after ``hdr_done`` with

* ``frame_end_index`` = B + 4352 + 1088 N - 64 (N = h[53:43]) for a good header,
* ``frame_end_index`` = B + 4288 for a failed one,

both modulo 2^32 and both the index of the first raw sample after the part
of the frame that was received. ``frame_end`` is sent only for the newest
record: it does not pulse when a later candidate has been accepted, up to
and including the second clock after ``hdr_done``. The AFE follows only the
frame that it started last, and the end of an older frame would close the
newer frame's window.

Header deadline
~~~~~~~~~~~~~~~

Every record has the header deadline of the interface specification
(Header deadline), raw sample B + D. When the oldest record
that waits for its header sees an ``afe_valid`` sample in clock t whose
``afe_index`` is at or beyond B + D (signed 32-bit difference), its header
times out in clock t + 2, unless ``hdr_done`` for that record comes in
clock t + 2 or earlier. A timeout

* pulses ``ev_hdr_err`` in clock t + 2 and ``frame_end`` three clocks later
  with ``frame_end_index`` = B + 4288, as for a failed header (and, as there,
  only for the newest record),
* finishes the record in clock t + 2 with status HDR_TIMEOUT, so it
  reports in clock t + 36 with ``fr_header`` zero,
* ends the frame at the ADC input (see Gap and commit drain),
* clears the header sums and restarts the scrambling sequence, which
  discards the header LLRs taken for the record so far.

``hdr_done`` does not pulse on a timeout, because the units after the
sequencer never began the frame.

Frame end and record
~~~~~~~~~~~~~~~~~~~~

A record is open from ``frame_start`` until it ends. A frame finishes in
clock t when one of these happens:

* ``dm_valid`` and ``dm_last`` with a DATA tag whose frame is this record
  and whose symbol number is N - 1,
* its header fails (t is the clock of ``hdr_done``),
* its header times out (t is the clock of the timeout).

A finished record stays open for 32 more clocks, so that a late
``ev_llr_drop`` or ``fine_valid`` still reaches it, and then ends. A record
ends at once on

* ``ev_llr_drop`` in clock t, which applies to the oldest open record whose
  header passed. ``rs_stop`` pulses in clock t + 1 whether or not such a
  record exists.
* ``flush`` in clock t, which ends every open record.

A flush also ends a record in its end hold, with ABORTED added.

Ended records give one ``fr_valid`` a clock, in the order in which the
records were opened: an ended record reports only once every older record
has reported. With no older record open, a frame finished in clock t
reports in clock t + 34, a dropped or flushed one in clock t + 2 (t + 3 for
the second of two flushed frames). The record is free again in the clock of
its ``fr_valid``. A record whose header fails or times out can end while an
older frame is still in its data symbols, and the strict order keeps its
report behind that frame's, because the report generator stops collecting
statistics at the next ``fr_valid``.

``fine_valid`` writes ``fine_offset`` and ``fine_rate`` into the record of
``fine_frame`` (the frame id of the fine offset) while that record is open,
its end hold included, and is ignored otherwise. Every pulse replaces the
values before it, so a frame that is dropped keeps the values it had when it
ended. A frame dropped before the pilot pass of DATA N - 1 therefore keeps
the channel estimator's first value, which has W = 0 (Channel estimation,
Fine offset). ``fr_fine`` and ``fr_rate`` are zero when no fine offset came.

=============  =========================================================
Output         Value at ``fr_valid``
=============  =========================================================
fr_status      status bits of the interface specification, bits 15:7
               zero, NO_STATS never set here
fr_timestamp   ``cand_timestamp`` of the accepted candidate
fr_boundary    ``cand_boundary`` (B)
fr_fine        the frame's last fine offset, or zero
fr_rate        the ``fine_rate`` that came with that fine offset, or zero
fr_header      h as decided, or zero when the header was never decoded
=============  =========================================================

==========================================  ============================
Frame end                                   fr_status
==========================================  ============================
last data symbol at the demapper            HDR_OK
CRC failed                                  CRC_ERR
CRC passed, field out of range              FIELD_ERR
``ev_llr_drop``                             HDR_OK, LLR_DROP
header deadline passed                      HDR_TIMEOUT
``flush`` before the header was decoded     ABORTED
``flush`` after a good header               HDR_OK, ABORTED
==========================================  ============================

Flushed frames therefore get their own reports, which the report generator
builds and sends after the flush like any other.

Gap and commit drain
~~~~~~~~~~~~~~~~~~~~

A frame is in flight at the ADC input from ``frame_start`` until its header
fails or times out, it is dropped or flushed, or an ``afe_valid`` sample carries an
``afe_index`` at or beyond its ``frame_end_index`` (signed 32-bit
difference). ``gap_open`` is high in clock t + 1 when, in clock t,
``rx_enable`` is low, or ``det_busy`` is low, no candidate is being checked
and no frame is in flight at the ADC input. The index comparison is
pipelined, so the sample with ``afe_index`` equal to ``frame_end_index`` in
clock t opens the gap in clock t + 3.

With ``SCO_EN`` set in the committed configuration, the SCO loop can move the
last data body past E by up to the drift of the whole frame, and the
resampler then reads raw samples at and beyond E. A commit or gain change
taken there would reach the end of that body with the new epoch's LUT or
gain. The gap is therefore held shut after ``frame_end`` in clock c until an
``afe_valid`` sample carries an ``afe_index`` at or beyond the widened end::

    E_hold = E + ((E - B) >> 13) + 16    (signed 32-bit difference)

The shift bounds the drift at 122 ppm of the frame's span, above the
120 ppm clamp of the loop's rate, and the 16 samples cover the four Farrow
taps after the body and the rounding of the slip decision. Samples from
clock c + 3 on are compared, and the sample at or beyond E_hold in clock t
releases the hold in clock t + 2. ``flush`` and a low ``rx_enable`` release
it at once. With ``SCO_EN`` clear no body moves and nothing is held.

B and ``SCO_EN`` are the ending frame's own. ``frame_end`` is not sent once a
newer frame has been accepted, so ``frame_boundary`` still holds that frame's
B in its clock. A commit is never taken while the sequencer's gap is shut,
so ``SCO_EN`` is taken from the committed configuration of the last clock in
which the gap was shut. After a failed or timed-out header the gap can open
two clocks after the decision, one clock before ``frame_end``, and a commit
taken there already changes the committed configuration in the clock of
``frame_end``.

A change of ``cfg_epoch`` starts a drain when ``rx_enable`` was high in the
clock before it, which is the clock of the take. The drain completes when, in
one clock, all of these hold:

* a ``lin_valid`` sample with ``lin_epoch`` equal to ``cfg_epoch`` has been
  seen since the change (the change clock included),
* every record in use at the change has reported,
* ``llr_idle`` and ``rpt_idle`` are high.

``commit_drained`` pulses in the next clock. A ``flush`` completes a pending
drain at once (pulse in the next clock), and so does an epoch change in the
clock of a flush or in the clock after it, where the flush itself took the
commit. An epoch change two or more clocks after a flush drains in full,
because the AFE can take a commit written right after a soft reset two clocks
after the flush, and samples of the old epoch are still in the sample buffer.
An epoch change with ``rx_enable`` low in the clock before starts no drain and
gives no pulse, because the register file completes a commit taken while the
receiver is disabled by itself. A drain left open for it would end at a later
flush or at the first sample of the new epoch after the receiver is enabled,
next to the pulse of another commit, and could then complete a later commit
early. ``commit_drained`` is therefore never high in two clocks running, and
it pulses only for a commit that the AFE took, or within two clocks of a
flush. ``seq_busy`` is high while
a record is in use, a candidate is being checked, or ``llr_idle`` or
``rpt_idle`` is low.

Statistics and report
---------------------

The report generator (``pvl_stats_report``) collects per-subcarrier
statistics of each frame in one of two banks, builds one 134-beat report for
every ``fr_valid`` and sends it on the report stream.

Statistics banks
~~~~~~~~~~~~~~~~

A bank has an error word and an SNR word for each k from 0 to 511. While the
bank collects, every ``err_valid`` with a DATA tag updates the error word of
``err_k`` and every ``eq_valid`` with a DATA tag overwrites the SNR word of
``eq_k`` with ``eq_snr``, so the SNR of the last data symbol remains. The
error word holds a touched flag and the sum of the error energies as a
statistics float::

    touched[k] = 1
    sum[k]     = sum[k] (+) F(err_energy)

A statistics float has 29 bits: an exponent s (bits 28:23) and a mantissa m
(bits 22:0), with the value ``m 2^s`` in the 2^-32 units of ``err_energy``.
The steps are:

==================  ==========================================================
Step                Value
==================  ==========================================================
float of v          ``s = max(bitlen(v) - 23, 0)``, ``m = v >> s``
sum A (+) B         with ``sA >= sB`` (else A and B swap), ``t = mA + (mB >>
                    (sA - sB))``, then ``(sA + 1, t >> 1)`` when ``t >=
                    2^23``, else ``(sA, t)``
==================  ==========================================================

A float with s > 0 has m >= 2^22, and a value below 2^23 is exact. Each
(+) drops less than 2^-21 of its result and each float of an energy less
than 2^-22 of the energy, so a sum of n energies lies below the exact sum by
less than ``(n 2^-21 + 2^-22)`` of it. A frame has at most 2047 data symbols
of at most 2^37 each, so a sum stays below 2^48 (s <= 25) and the total of
the mean below 2^57 (s <= 34), and neither saturates. Two updates of one k in
consecutive clocks are both counted.
The frame's symbol count is one more than the highest symbol number of an
accepted ``err_valid``. A bank is in one of four states:

=========  ==============================================================
State      Meaning
=========  ==============================================================
SCRUB      both words of every k written to zero, one k a clock (512
           clocks); both banks start here after reset
FREE       all zero, can be claimed
COLLECT    takes the statistics of the frame in its data symbols
HELD       belongs to a report that is waiting or being sent
=========  ==============================================================

On ``hdr_done`` with ``hdr_ok`` the lowest FREE bank starts to collect. When
no bank is FREE the frame collects nothing, ``ev_no_stats`` pulses in the
next clock and the frame's report carries NO_STATS. Collection stops at the
next ``fr_valid`` or ``flush``. A report whose status has HDR_OK and not
ABORTED holds the bank that its frame collected in. Other reports hold none,
and a bank that collected for them is scrubbed. A HELD bank is scrubbed when
the last beat of its report is taken or when its report is discarded. A
``flush`` scrubs every bank that is not FREE.

Subcarrier fields
~~~~~~~~~~~~~~~~~

The SNR fields take logarithms in Q.8 log2 units. For a value x > 0 with
its leading one at bit p, m is the six bits below the leading one
(zero-filled when p < 6) and::

    T[m] = round(256 * log2(1 + m / 64))     m = 0 to 63
    L(x) = 256 p + T[m]

The EVM fields take a finer logarithm in Q.14 log2 units. For a statistics
float x > 0 whose value has its leading one at bit p, i is the six bits
below the leading one and j the six bits below those (zero-filled), and::

    G[i] = round(16384 * log2(1 + i / 64))     i = 0 to 64
    LF(x) = 16384 p + G[i] + floor((G[i+1] - G[i]) j / 64)

An integer count is taken as a float with s = 0. LF(x) lies within -7.7 and
+0.5 of ``16384 log2(x)`` (-2.1 and +0.5 for a count below 2048).

A difference D in Q.8 units becomes quarter dB as
``q = clamp((3083 D + 32768) >>> 16, 0, 255)``. For subcarrier k of a report
with a bank, and n the symbol count:

=====  ==================================================  ====================
Field  Value                                               Special cases
=====  ==================================================  ====================
SNR    q with D = 256 (EXP - 8) + T[FRAC >> 5]             0 when EXP is 0
EVM    q with D = (LF(n) - LF(sum[k]) + 524320) >>> 6      255 when sum[k] is 0
=====  ==================================================  ====================

The constant 524320 is 32 octaves (the 2^-32 energy unit) and the half step
that rounds D to Q.8. Against the exact value ``-40 log10(sum / (n 2^32))``
of the summed energies, clamped to 0 to 255, an EVM field lies within its
rounding (0.5) plus 0.09 quarter dB. Of the 0.09, up to 0.017 comes from the
float sums, 0.006 from the logarithms, 0.024 from rounding D to Q.8 and
0.037 (at field 255) from 3083 standing for ``40 log10(2) 2^8``, and the
field can read 0.03 low at most. The field therefore reads 255 only for an
EVM at or below -63.6 dB.

The SNR word is the float of the equalizer (EXP and FRAC), and its field
is ``256 log2(snr)`` rounded down to the table, the value that
``L(v) - 1536`` gives for a Q10.6 word v of the same SNR.

Both fields are zero when the report holds no bank, when k is not touched
(subcarrier 0, pilots, unloaded and inactive subcarriers), and for even k in
the ACO build.

The mean fields of beat 5 are taken over the c subcarriers that this rule
does not force to zero (touched, and odd k in the ACO build). Each SNR word
is first turned into a fixed-point value in 2^-6 units,
``x = (2048 + FRAC) << (EXP - 13)`` for EXP >= 13 and
``(2048 + FRAC) >> (13 - EXP)`` below (0 when EXP is 0), at most 2^30.
With E the (+) sum of their error words in ascending k and S the sum of
these x (39 bits), both signed 16-bit::

    mean EVM = (3083 ((LF(E) - LF(n) - LF(c) - 524256) >>> 6) + 32768) >>> 16
    mean SNR = (3083 (L(S) - L(c) - 1536) + 32768) >>> 16

The mean EVM is 4 times the EVM in dB, so it is negative on a good link.
It lies within its rounding plus 0.1 quarter dB of the exact value from the
summed energies.
Both are zero when c is 0 or the report holds no bank, and a mean whose
total (E or S) is zero is -32768.

Reports
~~~~~~~

A report is captured in the clock of ``fr_valid`` from the fr_* inputs and
from ``ambient``, ``sat_frame`` and ``sco_rate`` in that clock. Its gain code
is ``gain_code`` in the clock of the last ``hdr_done`` up to and including
that clock, which is the code in force for the frame, because the AGC issues
a new code only after the frame's header is decoded. Its frame count is the number of ``fr_valid`` pulses since reset, this
one included. Its slip and insert counts are the ``ev_slip`` and
``ev_insert`` pulses after the previous ``fr_valid`` up to and including this
one's clock (16 bits each, saturating). Its status is ``fr_status`` with
NO_STATS added when its frame found no bank. ``sco_rate`` is sign-extended
to 32 bits. ``fr_rate`` is the fit rate of beat 0.

One report is sent and one can wait. In the clock after ``fr_valid`` the new
report starts when nothing is being sent, waits when nothing waits, and is
otherwise discarded, with ``ev_rpt_discard`` in the clock after that. A
waiting report starts when the last beat of the report before it has been
built. Before beat 5 the generator reads the whole bank once (about 520
clocks), and each subcarrier beat then takes about 12 clocks, so a report
takes about 2200 clocks and its beats are not back to back. ``rpt_idle`` is
high when no report is being captured, waiting or being sent and no beat is
presented.

A ``flush`` in clock t ends the report being sent and discards the waiting
one (``ev_rpt_discard`` in clock t + 1). When the report being sent has
presented a beat that is not its last, the abort beat (``tdata`` zero,
``tuser`` 1, ``tlast``) follows. It is presented after the presented beat
is taken, or in clock t + 1 when no beat is presented. A presented last beat
is held and taken as usual, with no abort beat. A report that has presented
no beat ends silently. A report captured in clock t - 1 survives the flush
and keeps its status, although its frame's LLR stream can still end with an
abort beat. It is sent with zero subcarrier fields, and so is every report of
a frame that the flush ended.
