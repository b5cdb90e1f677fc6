Pamplona-VLC interface specification
=====================================

Pamplona-VLC receives DCO-OFDM frames (ACO-OFDM frames in the ACO build) from a
12-bit photodiode ADC and delivers signed 8-bit LLRs on one AXI4-Stream and one
report per frame on a second. This document specifies what is seen at the
ports and registers. The arithmetic inside each unit, to the bit, is in the
datapath specification (``doc/datapath.rst``). Where the two are read
together, this document fixes the stream formats and the datapath document
fixes the values carried in them. Units of the receiver (AFE front, sample
buffer, resampler and the others) are named as in the architecture
document (Units).

Clock, reset and builds
-----------------------

Every port is synchronous to ``clk`` (533.33 MHz, one ADC sample per clock).
``rst_n`` is a synchronous active-low reset of the whole block. The build is
chosen by the top-level parameter ``ACO_BUILD`` (0 for DCO-OFDM, 1 for
ACO-OFDM) and can be read in the ``BUILD`` register. Both builds have the
same ports, registers and ``L_FIX``. They differ in the active subcarriers
and the header copies (Frame format), the reset value of ``XCORR_THRESH``,
the use of the lower rail of ``CLIP_LEVELS`` and the ambient estimate, which
the ACO build gives in AFE units (datapath specification, Guard background
and fine gain).

While ``rst_n`` is low and in the clock whose rising edge first samples it
high, every output is idle (``m_llr_tvalid``, ``m_rpt_tvalid``,
``m_gain_apply`` and ``irq`` low, ``s_apb_pready`` low) and no transfer is
accepted: an ADC sample presented in those clocks is ignored, and an APB
access is held with ``pready`` low. From the next clock on, every port
operates normally. The block has a
single clock domain, so no reset of one domain alone exists.

The soft reset (``CTRL.SOFT_RESET``) and clearing ``CTRL.ENABLE`` flush the
receive datapath. Registers, the LED LUT, the loading tables and the TIA gain
table keep their contents. An open LLR frame and an open report each end with
an abort beat carrying ``tlast``. A beat already presented with ``tvalid`` is
held until it is taken, also through a soft reset. A pending commit is applied
to every unit while the datapath is empty and ``COMMIT_PENDING`` clears. The
flush acts in the clock after the APB write that requests it. The ADC port
keeps accepting samples and the APB port keeps operating throughout.

Ports
-----

===================  =====  ===  ==========================================================
Port                 Width  Dir  Description
===================  =====  ===  ==========================================================
``clk``              1      in   clock, 533.33 MHz
``rst_n``            1      in   synchronous reset, active low
``s_adc_data``       12     in   ADC sample, offset binary (2048 is mid-scale)
``s_adc_valid``      1      in   sample valid; the port cannot stall
``m_gain_code``      6      out  TIA gain code, 0 after reset
``m_gain_apply``     1      out  one-clock strobe when ``m_gain_code`` changes
``timebase``         64     in   chip timebase, sampled in the clock an ADC sample is taken
``s_apb_*``          \-     \-   APB4 slave: ``psel``, ``penable``, ``pwrite``,
                                 ``paddr[15:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``,
                                 ``pprot[2:0]``, ``prdata[31:0]``, ``pready``, ``pslverr``
``m_llr_tdata``      64     out  eight LLRs, LLR *i* in bits 8i+7:8i
``m_llr_tkeep``      8      out  valid LLR bytes
``m_llr_tuser``      16     out  beat markers, see LLR stream
``m_llr_tlast``      1      out  last beat of a frame
``m_llr_tvalid``     1      out  AXI4-Stream valid
``m_llr_tready``     1      in   AXI4-Stream ready
``m_rpt_tdata``      64     out  report beat
``m_rpt_tuser``      1      out  abort marker
``m_rpt_tlast``      1      out  last beat of a report
``m_rpt_tvalid``     1      out  AXI4-Stream valid
``m_rpt_tready``     1      in   AXI4-Stream ready
``irq``              1      out  OR of the enabled sticky status bits, registered
===================  =====  ===  ==========================================================

An instance of the ACO build connects every port by name::

    pvl_top #(
        .ACO_BUILD(1)
    ) u_receiver (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_adc_data   (adc_data),
        .s_adc_valid  (adc_valid),
        .m_gain_code  (tia_gain_code),
        .m_gain_apply (tia_gain_apply),
        .timebase     (timebase),
        .s_apb_psel   (apb_psel),
        .s_apb_penable(apb_penable),
        .s_apb_pwrite (apb_pwrite),
        .s_apb_paddr  (apb_paddr),
        .s_apb_pwdata (apb_pwdata),
        .s_apb_pstrb  (apb_pstrb),
        .s_apb_pprot  (apb_pprot),
        .s_apb_prdata (apb_prdata),
        .s_apb_pready (apb_pready),
        .s_apb_pslverr(apb_pslverr),
        .m_llr_tdata  (llr_tdata),
        .m_llr_tkeep  (llr_tkeep),
        .m_llr_tuser  (llr_tuser),
        .m_llr_tlast  (llr_tlast),
        .m_llr_tvalid (llr_tvalid),
        .m_llr_tready (llr_tready),
        .m_rpt_tdata  (rpt_tdata),
        .m_rpt_tuser  (rpt_tuser),
        .m_rpt_tlast  (rpt_tlast),
        .m_rpt_tvalid (rpt_tvalid),
        .m_rpt_tready (rpt_tready),
        .irq          (irq)
    );

``pprot`` is accepted and ignored. ``pstrb`` is honoured on register writes
(byte lanes with a zero strobe keep their value). RAM windows take whole
words, and a window write with ``pstrb`` other than ``4'hF`` gets
``PSLVERR`` and changes nothing.

Frame format
------------

The transmitter sends, in order:

==================  ==================  ==================================================
Part                Raw samples         Content
==================  ==================  ==================================================
Guard               at least 4352       LED at bias (DCO), dark (ACO), no modulation
Short preamble      1088                64-sample CP and two identical 512-sample halves
Long training 1     1088                64-sample CP and a 1024-sample body
Long training 2     1088                the same symbol again
Header              2176                1152-sample cyclic extension, 1024-sample body
Data 0 to N-1       N x 1088            64-sample CP and a 1024-sample body each
==================  ==================  ==================================================

N runs from 1 to 2000. Let B be the raw sample index of the first sample of
the long training 1 body. The short preamble starts at B - 1152, the training
2 body at B + 1088, the header body at B + 3264, and the body of data symbol
*n* at B + 4352 + 1088n. The frame ends after sample B + 4352 + 1088N - 65.
A CP or cyclic extension is a copy of the end of the body that follows it.

Each body is the real inverse DFT of a Hermitian spectrum::

    x[t] = A * sum_{k=0}^{1023} X[k] exp(j 2 pi k t / 1024),   X[1024-k] = conj(X[k])

with X[0] = X[512] = 0. The scale A and the DCO bias are the transmitter's
choice. Only k = 1 to 511 are specified below.

Active subcarriers are k = 1 to 511 in the DCO build and the odd k in the ACO
build. Pilots are the 16 subcarriers k = 17 + 32m (m = 0 to 15), which are odd
and therefore active in both builds. Data subcarriers are the active ones
that are not pilots: 495 in the DCO build and 240 in the ACO build. In the
ACO build the transmitter clips the time signal at zero and adds no bias.

PN generator
~~~~~~~~~~~~

Every fixed BPSK sequence comes from one 9-bit LFSR: state s[8:0], output bit
s[8], next state {s[7:0], s[8] ^ s[4]}. A bit b maps to the BPSK value
1 - 2b. The sequence with seed S is the output bits from the seeded state on.

=================  ======  ===================================================
Sequence           Seed    Use
=================  ======  ===================================================
Short preamble     0x1FF   bit m on k = 4m + 2, m = 0 to 127
Training           0x0B5   bit j on the j-th active subcarrier in ascending k
Pilots             0x155   bit 16s + m on pilot m of symbol s (header s = 0,
                           data symbol n has s = n + 1); the sequence repeats
                           every 511 bits
Header scrambling  0x1A3   bit j on the j-th data subcarrier of the header
                           symbol, j = 0 to 64C - 1
=================  ======  ===================================================

The short preamble uses k = 2 mod 4 in both builds, so its two halves repeat
at lag 512 and each 256-sample quarter is the negation of the one before.
Both training symbols carry the same values.

Header
~~~~~~

The header is 64 bits, h[63] sent first:

=========  =====  ===================================================
Bits       Name   Meaning
=========  =====  ===================================================
63:60      VER    header version, must be 1
59:56      MOD    0 selects a loading table; 1 to 10 load every data
                  subcarrier with that many bits; 11 to 15 are errors
55:54      TABLE  loading table index, used when MOD is 0
53:43      NSYM   number of data symbols N, 1 to 2000
42:27      SEQ    frame sequence number, passed through
26:16      RSVD   reserved, sent as zero, ignored by the receiver
15:0       CRC    CRC-16/CCITT of bits 63:16
=========  =====  ===================================================

The CRC has polynomial 0x1021, initial value 0xFFFF, no reflection and no
final XOR, and is computed over bits 63 down to 16, most significant first.
A header with VER other than 1, MOD above 10 or NSYM outside 1 to 2000 is a
field error even when its CRC passes.

In the header symbol the j-th data subcarrier (ascending k, j from 0)
carries the bit h[63 - (j mod 64)] XOR p[j] as BPSK (bit 0 sends +1) for j
below 64C, where C is 7 in the DCO build and 3 in the ACO build and p is the
header scrambling sequence of the PN generator. The remaining data
subcarriers are zero. The pilots carry the pilot sequence for s = 0.
Because p does not repeat within 64C bits, every copy of the header carries
its own sign pattern, and the header symbol has a peak-to-average ratio
close to that of a data symbol instead of the large peaks of 7 (or 3)
identical copies. The receiver removes p before it combines the copies.

Header deadline
~~~~~~~~~~~~~~~

The header of every validated frame is decided by raw sample B + D, with
the header deadline D = 9216 samples in both builds. A frame whose header
has not been decided when sample B + D reaches the AFE input ends as a
header error: its report carries HDR_TIMEOUT (with CRC_ERR and FIELD_ERR
zero and header bits zero), ``CNT_HDR_ERR`` counts it and
``IRQ_STATUS.HDR_ERR`` is set. Nothing is sent on the LLR stream for it,
its frame record is freed, the receiver is in a gap (Commit) from then on as after a
failed header, and a pending commit can drain. The deadline counts raw
samples accepted at the ADC port, not clocks.

With a sample accepted in every clock the header body ends at B + 4288 at
the ADC, and the header is decided at these raw samples:

=====  ================  =======================  ==========================
Build  First header LLR  Header decided           Margin to B + D (samples)
=====  ================  =======================  ==========================
DCO    B + 7638          B + 8218                 998
ACO    B + 7638          B + 8152                 1064
=====  ================  =======================  ==========================

Samples accepted in fewer clocks make the decision earlier in raw samples,
because the pipeline behind the sample buffer runs on clocks, and slips and
inserts (a CP taken one sample longer or shorter to follow the
sampling-clock offset) move it by a few samples, so a frame that passed through the
receiver always meets the deadline. The training boundary of a later frame
is at least B + 4288, so its first header LLR comes no earlier than
B + 11926, 2710 samples after the deadline, and the header of one frame is
never taken for another's.

Only a frame that never reached the resampler misses the deadline. The
resampler processes one frame at a time and holds one more. A held frame
whose sample B - 64 has passed the resampler by the time the earlier frame
ends is dropped there, and its header never arrives. This happens to a
candidate that was accepted before the header of the frame ahead of it was
decided, and whose training starts inside that frame: a preamble within the
data of a frame whose header then passes, or a guard much shorter than 4352
samples after a header that then fails. Without the deadline, such a frame
would hold its record until a soft reset, keep the receiver out of a gap,
stall a pending commit and take the next frame's fine offset and header as
its own.

A transmitter that cuts a frame short shows the case at the pins. Frame 1
is sent up to the end of its header body (B1 + 4288) with a header that
passes and announces more data symbols, and the short preamble of frame 2
follows at once, so B2 = B1 + 5440. Detection decides frame 2 near
B2 + 1250 = B1 + 6690, before the header of frame 1 is decided near
B1 + 8218, so frame 2 is accepted against the span limit B1 + 4288. The
resampler is then still in the data of frame 1, and frame 2 misses its
deadline at B2 + 9216: frame 1 ends normally after its announced symbols
and frame 2 reports HDR_TIMEOUT. A third frame cut the same way, at
B3 = B2 + 5440, is decided near B2 + 6690 while frames 1 and 2 both hold
their records, so its candidate is dropped and counted in
``CNT_CAND_DROP``.

When the ADC port stalls, neither the header nor the deadline advances,
because the sample buffer releases a sample only when one is accepted. The
header is decided as usual once samples arrive again, and a stall that never
ends holds the frame until a soft reset or disable.

Data symbols and bit loading
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A data subcarrier with b bits (1 to 10) carries rectangular Gray QAM with
bI = ceil(b/2) bits on I and bQ = floor(b/2) bits on Q. On an axis with
M = 2^m levels, bits u (the axis bits read as an integer, first bit most
significant) select level index i, where u = i ^ (i >> 1), and amplitude
(2i - M + 1) / sqrt(E), with E = ((2^(2bI) - 1) + (2^(2bQ) - 1)) / 3. An
axis with no bits is zero. BPSK (b = 1) is therefore +1 or -1 on I.

With MOD from 1 to 10 every data subcarrier carries MOD bits. With MOD 0,
subcarrier k carries the number of bits in entry k of loading table TABLE
(bank selected by ``TABLE_BANK`` for the frame's epoch, see Commit). An entry of 0 leaves
the subcarrier empty. Entries of pilots and inactive subcarriers are
ignored. The bits of a symbol are taken in ascending k, and for each
subcarrier first the I bits then the Q bits, each axis most significant bit
first.

LLR stream
----------

LLRs are signed 8-bit values from -127 to 127 (the value -128 is never sent),
positive for a bit that is more likely 0. They leave in the order of the
data bits above, eight to a beat, LLR 0 of a beat in bits 7:0. Every symbol
starts a new beat, and ``tkeep`` marks the valid low bytes of its last beat.

================  ===============================================================
``tuser`` bit     Meaning
================  ===============================================================
0 HEADER          header beat
1 SOS             first beat of a data symbol
2 EOS             last beat of a data symbol
3 ABORT           abort beat
14:4 SYMBOL       data symbol number n (0 in header and abort beats)
15                reserved, 0
================  ===============================================================

Each frame whose header passed starts with one header beat: ``tdata`` holds
the 64 header bits as received (h[63] in bit 63), ``tkeep`` is 8'hFF. Then the
data symbols follow in order. ``tlast`` marks the EOS beat of symbol N - 1. A
symbol with no data bits (a loading table of zeros) is sent as one beat with
``tkeep`` 8'h00 and both SOS and EOS set. A frame whose header failed sends
nothing on this stream.

Beats of a symbol leave as soon as they are ready, except its EOS beat. The
EOS beat of every data symbol is presented with ``tvalid`` exactly ``L_FIX``
clocks after the clock in which the ADC port accepted the last raw sample
used by that symbol, when samples arrive in every clock and the stream is not
stalled. ``L_FIX`` is given in the ``BUILD`` register and the README and is
the same for every loading, build and sampling-clock offset. The last raw
sample used by data symbol n has index B + 4352 + 1088n + 1023 - BACKOFF +
D_n + 4, where D_n is the net count of slips minus inserts executed before
that symbol's body, BACKOFF is the field of the ``BACKOFF`` register, and 4
is the interpolator look-ahead.

The buffer behind the stream holds one symbol of the largest loading (640
beats). When a beat has to be written while the buffer is full, the rest of
the frame is discarded, and one abort beat (``tdata`` zero, ``tkeep`` 8'h00,
ABORT and ``tlast`` set) ends it. A slot is always kept for that beat. The
receiver searches for the next preamble at once. The same drop is taken
when a symbol starts while 16 earlier symbols still wait for their release,
which only a long stall with symbols of very few LLRs can cause. A soft reset or disable in
the middle of a frame that has sent its header beat ends it the same way.
A frame dropped before its header beat was written sends its abort beat
alone, and so does a frame whose header beat is still waiting when the next
header arrives. At a soft reset or disable the abort beats that still wait
collapse into one, so at most one abort beat follows the flush.

Abort beats leave in the order of the frames they end, ahead of any later
header or data beat, and up to 255 can wait while the stream is held. A
frame that ends while 255 abort beats wait sends no beat at all. Such a
frame has sent no header beat, because a header beat waits for every
earlier abort beat, so every header beat is still followed by its frame's
``tlast`` beat. Dropped frames are also counted in ``CNT_LLR_DROP``.

Dropped frames
~~~~~~~~~~~~~~

The drop clock t is the clock after the one in which the beat that found the
buffer full would have been written, because the drop is decided in that
write clock and registered before the rest of the receiver acts on it.
``IRQ_STATUS.LLR_DROP`` is set in clock t + 1, so
``irq`` rises in clock t + 2 when no other enabled bit is set. The frame is
stopped at the resampler in clock t + 1, and its report is captured in clock
t + 2 unless the report of an earlier frame is still to be captured.

With a sample accepted in every clock, let a_n be the clock in which the ADC
port accepted raw sample B + 4352 + 1088n - BACKOFF + D_n + 4 of data symbol
n, with D_n as for the EOS timing above. The body of symbol n begins at the
resampler 2064 clocks after a_n. The slip or insert before it is counted, and
the loop's update for it starts, 19 clocks after that, and the updated rate
is out 11 clocks later. The rules below follow from these latencies:

==========================  ==================================================
Item                        Rule
==========================  ==================================================
Processed data symbols      every symbol n with a_n <= t - 2063. The SCO loop
                            and the channel estimator take them, and their
                            LLRs that were not written before the drop are
                            discarded.
Flushed data symbols        the first symbol with a_n > t - 2063 is replaced
                            by a FLUSH symbol, which ends the frame at the
                            resampler. No later symbol of the frame is
                            processed, and the loop makes no further update.
Loop rate (beat 5)          the loop's rate after its update for the last
                            processed symbol m when a_m <= t - 2092, otherwise
                            the rate before that update
Slips and inserts (beat 4)  those made before symbols with a_n <= t - 2081.
                            The slip or insert before the FLUSH, and one
                            before symbol m when a_m > t - 2081, are counted in
                            the next report.
Fine offset and fit rate    the last fit that reached the frame's record in
                            clock t or earlier (below)
SNR and EVM fields          gathered until the report is captured, not
                            specified to the bit
==========================  ==================================================

The channel estimator gives a frame's fine offset twice. The first fit uses
the training symbols and the header only. Its weight W is 0, so its rate is
the fit's own rate (datapath specification, Joint fit). The final fit adds
the loop's rate and needs data symbol N - 1. The report of a dropped frame
is captured two clocks after the drop, so it carries the fit that the frame
had at the drop and the fit rate of that same fit. A dropped frame whose
symbol N - 1 was flushed keeps the first fit. When symbol N - 1 was
processed, its pilot pass begins 3157 clocks after a_N (the slot after it,
at 2064 + 1021 + 19 + 4 + 49 clocks), and the final fit reaches the record
within 64 clocks of that. A drop in an earlier clock than a_N + 3157
therefore reports the first fit, and a drop in clock a_N + 3221 or later
reports the final fit, as an undropped frame would. Within those 64 clocks
the report carries either fit, because the channel estimator gives the
final fit's clock only to within 64 clocks (datapath specification, Fine
offset). For N below 3 the header replay can end after the pass, and the
final fit then comes within 64 clocks of the replay instead. With
``SCO_EN`` clear both fits are the same. The loop rate of beat 5 and the slip
count of beat 4 follow the rules above in every case.

The SNR and EVM fields of a dropped frame count the processed symbols that
reached the demapper before the report was captured, the last of them in
part, so they serve as an indication only.

The next frame starts as after any other frame. Its SCO loop starts from its
own training rate, the dropped frame stops counting as in flight once its
report is captured, and the dropped frame's report holds its statistics bank
until its last beat is taken, like every report with ``HDR_OK`` and without
``ABORTED``. No slip or insert is lost: those left out of the dropped
frame's report are in the next one, and ``SLIPS`` and ``INSERTS`` count them
all.

Report stream
-------------

Every frame that passed training validation produces one report of 134 beats
of 64 bits. ``tlast`` marks beat 133. Fields are little-endian within the
beat.

====  =============  ===========================================================
Beat  Bits           Field
====  =============  ===========================================================
0     15:0           status (table below)
0     31:16          fit rate, signed, 2^-27 samples per sample, with the sign
                     of the SCO rate. It is the rate r of the joint fit that
                     gave the fine offset (datapath specification, Joint fit),
                     rounded to nearest with halves up and clamped to -32768
                     and 32767 (about 244 ppm either way). It is zero when
                     the frame got no fine offset.
0     63:32          frame count since reset, counting every validated frame
1     63:0           timebase captured for raw sample B
2     15:0           fine offset, signed, in 1/64 sample: the frame's first
                     sample (the first sample of the short preamble) arrived
                     at receiver sample B - 1152 + fine / 64
2     47:16          B, raw sample index (ADC samples accepted since reset)
2     53:48          gain code in force for the frame
2     63:54          reserved, 0
3     63:0           header bits as received
4     15:0           ambient estimate (datapath specification, Guard
                     background and fine gain)
4     31:16          saturated samples in the frame
4     47:32          slips executed in the frame
4     63:48          inserts executed in the frame
5     31:0           SCO rate at the end of the frame, signed, 2^-30 samples per
                     sample
5     47:32          mean EVM over data subcarriers, signed, quarter dB
5     63:48          mean SNR over data subcarriers, signed, quarter dB
6+j   16i+7:16i      SNR of subcarrier 4j + i, unsigned, quarter dB
6+j   16i+15:16i+8   EVM of subcarrier 4j + i, as -4 x EVM in dB, unsigned
====  =============  ===========================================================

Subcarrier 0 and inactive subcarriers report zero.

======  ===========  ============================================================
Bit     Name         Meaning
======  ===========  ============================================================
0       HDR_OK       header CRC and fields passed
1       CRC_ERR      header CRC failed
2       FIELD_ERR    header CRC passed and a field is out of range
3       LLR_DROP     the LLR buffer overflowed and the frame was dropped
4       ABORTED      soft reset or disable ended the frame
5       NO_STATS     no statistics bank was free; SNR and EVM fields are zero
6       HDR_TIMEOUT  the header was not decided by its deadline (Header deadline);
                     CRC_ERR and FIELD_ERR are zero
======  ===========  ============================================================

A report that is open when a soft reset or disable arrives ends at once with
an abort beat: ``tdata`` zero, ``tuser`` 1 and ``tlast`` set. A report that
has not presented a beat by then ends without one and is not counted, and a
report waiting behind it is discarded and counted in ``CNT_RPT_DROP``. When a report
is ready and the previous one is still waiting to start, the newer report is
discarded and counted in ``CNT_RPT_DROP``. The LLR stream is never affected
by the report stream.

Registers
---------

All registers are 32 bits wide at word addresses. Bits that no field names
read as zero and ignore writes. Register accesses complete
with zero wait states. RAM window accesses complete with one wait state,
except a LUT window access that meets the datapath (Requests that meet).
``PSLVERR`` is returned for an unmapped address, a write to a read-only
register, a write to a shadowed register, the TIA gain or calibration window
or an inactive bank while ``COMMIT_PENDING`` is set, a ``COMMIT`` request
while ``COMMIT_PENDING`` is set, a RAM-window write with a partial strobe, a
loading-table write with an entry above 10, and any address that is not a
multiple of 4. An access that gets ``PSLVERR`` changes nothing, and a read
that gets it returns zero. A refused RAM-window access still takes its wait
state. An unmapped or unaligned address, also one inside a window's range,
completes with no wait state. An access is judged in its first access clock (the clock with
``PENABLE`` high), and a RAM-window access keeps that verdict until it
completes. ``COMMIT_PENDING`` counts as set up to and including the clock of
the commit's completion and as clear from the next clock. ``BACKGROUND``, ``AMBIENT``, ``FINE_OFFSET`` and ``SCO_RATE`` hold
signed values and read back sign-extended to 32 bits.

Access types: RO read-only, RW read-write, W1C write one to clear, W1S write
one to start (reads zero), SH shadowed read-write, RAM memory window with one
wait state.

Control and status
~~~~~~~~~~~~~~~~~~

=======  ================  ====  ==========  ================================================
Offset   Register          Type  Reset       Fields
=======  ================  ====  ==========  ================================================
0x000    ID                RO    0x50564C01  block identifier
0x004    BUILD             RO    \-          [0] ACO_BUILD, [31:16] L_FIX in clocks
0x008    CTRL              RW    0           [0] ENABLE, [1] SOFT_RESET (W1S),
                                             [2] COMMIT (W1S)
0x00C    STATUS            RO    0           [0] COMMIT_PENDING, [1] EPOCH, [2] FRAME_ACTIVE
0x010    IRQ_STATUS        W1C   0           sticky events, below
0x014    IRQ_ENABLE        RW    0           one enable per IRQ_STATUS bit
0x018    VERSION           RO    0x00000100  [7:0] MINOR, [15:8] MAJOR (release 1.0)
0x020    CNT_FRAMES        RO    0           frames whose header passed
0x024    CNT_HDR_ERR       RO    0           frames whose header failed or timed out
0x028    CNT_LLR_DROP      RO    0           frames dropped on LLR overflow
0x02C    CNT_RPT_DROP      RO    0           reports discarded
0x030    CNT_FALSE         RO    0           trigger windows without a training pair
0x034    CNT_REJECT        RO    0           candidates rejected for a configuration or
                                             gain change during their preamble or training
0x038    CNT_NO_STATS      RO    0           frames with no free statistics bank
0x03C    SAT_TOTAL         RO    0           saturated samples since reset
0x040    SAT_FRAME         RO    0           saturated samples in the last frame
0x044    SLIPS             RO    0           slips since reset
0x048    INSERTS           RO    0           inserts since reset
0x04C    GAIN_NOW          RO    0           gain code on ``m_gain_code``
0x050    BACKGROUND        RO    0           last guard background, AFE units
0x054    AMBIENT           RO    0           last ambient estimate
0x058    SCO_RATE          RO    0           loop rate, 2^-30 samples per sample
0x05C    FINE_OFFSET       RO    0           fine offset of the last report, 1/64 sample
0x060    STAMP_LO          RO    0           last frame timestamp, bits 31:0
0x064    STAMP_HI          RO    0           last frame timestamp, bits 63:32
0x068    CNT_CAND_DROP     RO    0           candidates dropped because no frame record
                                             was free (two frames in flight)
=======  ================  ====  ==========  ================================================

Counters are 32 bits, saturate at their maximum and are cleared by ``rst_n``
only. ``FRAME_ACTIVE`` is set while a frame is in flight anywhere in the
datapath.

=====  ============  ====================================================
Bit    Name          Set when
=====  ============  ====================================================
0      FRAME_DONE    a report is produced (or discarded) for a frame
1      HDR_ERR       a header fails or times out
2      LLR_DROP      a frame is dropped on LLR overflow
3      RPT_DROP      a report is discarded
4      FALSE_ALARM   a trigger window closes without a training pair
5      COMMIT_DONE   ``COMMIT_PENDING`` clears
6      REJECT        a candidate is rejected
7      NO_STATS      a frame finds no free statistics bank
8      CAND_DROP     a candidate is dropped because no frame record is free
=====  ============  ====================================================

Shadowed configuration
~~~~~~~~~~~~~~~~~~~~~~

Software writes the shadow copies below and then sets ``CTRL.COMMIT``. A
read returns the shadow copy. The committed configuration changes only at
a commit, and each unit uses the configuration of the epoch that the data
it processes carry.

=======  ============  ==========  ==========================================================
Offset   Register      Reset       Fields
=======  ============  ==========  ==========================================================
0x100    ADC_OFFSET    0           [11:0] signed offset removed after mid-scale
0x104    GAIN_TIMING   0x00002010  [7:0] GAIN_DELAY samples, [15:8] SETTLE samples
0x108    AGC_CTRL      0           [0] AGC_EN, [13:8] MANUAL_CODE
0x10C    AGC_TARGET    0x00000800  [15:0] target RMS in AFE units
0x110    AGC_LIMITS    0x00103F00  [5:0] MIN_CODE, [13:8] MAX_CODE, [31:16] SAT_LIMIT
0x114    DET_THRESH    0x40008000  [15:0] trigger level, [31:16] release level, both
                                   unsigned Q0.16 on the trigger ratio of the
                                   datapath specification (Autocorrelation trigger).
                                   The release level must not exceed the trigger
                                   level.
0x118    XCORR_THRESH  see below   [15:0] peak level, unsigned Q0.16; reset value
                                   0x00004000 in the DCO build and 0x00001800 in
                                   the ACO build
0x11C    LUT_CTRL      0           [0] LUT_EN, [1] LUT_BANK
0x120    LUT_BIAS      0x00008000  [15:0] LUT index of the bias point, unsigned Q10.6
0x124    FINE_REF      0x00000800  [15:0] reference RMS of the short preamble, AFE units
0x128    BACKOFF       0x00000008  [5:0] body start before the nominal CP end, samples
0x12C    SCO_GAINS     0x00400400  [15:0] KP, [31:16] KI (datapath specification,
                                   SCO loop)
0x130    CHEST_CTRL    0x00000002  [2:0] smoothing half-width, [8] CAL_EN
0x134    CLIP_LEVELS   0x7FFF8000  [15:0] lower rail, [31:16] upper rail, signed,
                                   LUT output units; the lower rail is not used
                                   in the ACO build
0x138    BIAS          0           [15:0] bias level, signed, LUT output units
0x13C    LLR_SCALE     0x00000100  [15:0] global LLR scale, unsigned Q8.8
0x140    TABLE_BANK    0           [0] loading-table bank
0x144    EQ_CTRL       0x00002002  [0] MMSE_EN, [1] SCO_EN, [13:8] TRACK_DEPTH
                                   (unsigned), the depth of the pilot trackers,
                                   whose weights fall to a floor of 1 / Dc with
                                   Dc = min(max(TRACK_DEPTH, 8), 32), and 0 turns
                                   tracking off (datapath specification, Pilot
                                   tracking)
=======  ============  ==========  ==========================================================

Windows
~~~~~~~

=============  ==========  ===========================================================
Offset         Type        Content
=============  ==========  ===========================================================
0x200-0x2FC    SH          TIA gain table, entry g at 0x200 + 4g, [15:0] unsigned Q2.14
                           inverse gain for code g; reset value 0x4000 (unity)
0x300-0x3FC    SH          link phase calibration, entry p at 0x300 + 4p, [15:0]
                           signed phase of the link response at subcarrier
                           k = 8(p + 1), 2^16 per turn; reset value 0
0x4000-0x4FFC  RAM         LED LUT entry i at 0x4000 + 4i in the bank that
                           ``LUT_BANK`` of the committed configuration does not select
0x8000-0x83FC  RAM         loading tables, word w at 0x8000 + 4w in the bank that
                           ``TABLE_BANK`` of the committed configuration does not select
=============  ==========  ===========================================================

The TIA gain and calibration windows behave like shadowed registers: zero
wait states, byte strobes honoured, bits 31:16 ignored on write and read as
zero. The calibration table is used only while ``CHEST_CTRL.CAL_EN`` is set. The
phase at active subcarrier k is interpolated linearly between the entries
at the two multiples of 8 around k, along the shorter way around the
circle, with a phase of 0 at k = 0, and is subtracted from the phase of
every received bin before the fine-offset fit.
Like the TIA gain table, it is shadowed and takes effect at a commit.

A LUT entry holds [15:0] the value at index i and [31:16] the slope to the
next entry, both signed. Loading-table word w holds entries 8(w mod 64) to
8(w mod 64) + 7 of table w / 64, entry 8(w mod 64) + e in bits 4e+3:4e. RAM
contents are not reset.

To change banks, software writes the inactive bank, then writes the bank
select register with the other value and commits. A commit that does not
change ``LUT_BANK`` or ``TABLE_BANK`` leaves that memory in use as it was,
and every other setting keeps its value.

Commit
------

``CTRL.COMMIT`` sets ``COMMIT_PENDING``. The commit is taken at the first ADC
sample accepted while the receiver is in a gap: no frame or candidate is in
flight at the AFE input, or the frame in flight has a decoded header and its
last sample has passed the AFE input. With ``SCO_EN`` set, that last sample
lies beyond the nominal end of the frame by the largest drift that the
clock offset can give it (datapath specification, Gap and commit drain), so
no commit reaches a frame's last data symbol. While the receiver is disabled the
commit is taken at once and ``COMMIT_PENDING`` clears in the same clock,
because the datapath is empty. The taken sample and every later sample carry the
new epoch (``STATUS.EPOCH`` toggles). ``COMMIT_PENDING`` clears when the
tagged sample has left the sample buffer and every frame that began before
the commit has ended at both output streams, so a commit on an idle link
clears 2,048 accepted samples after it was taken, about 2,100 clocks with a
sample in every clock. Detection rejects and counts a
candidate whose short preamble began before the tagged sample.

Requests that meet
------------------

=====================================  ===============================================
Case                                   Outcome
=====================================  ===============================================
APB write to a shadowed register in    ``PSLVERR``, nothing changes, because
the clock the commit is taken          ``COMMIT_PENDING`` is set from the ``COMMIT``
                                       write until the commit completes
COMMIT while COMMIT_PENDING            ``PSLVERR``, nothing changes
LUT or table write while a commit is   ``PSLVERR``, also when the commit swaps no bank
pending
Soft reset while a commit is pending   the commit is applied to every unit during the
                                       flush and ``COMMIT_PENDING`` clears
Soft reset and COMMIT in one write     soft reset first, then the commit is taken
                                       at once
Soft reset while a beat is presented   the beat is held until taken, then the abort
                                       beat follows
RAM window read and write              one access at a time on APB, so no conflict
LUT window read or write while the     the access is held with wait states until the
datapath still reads the addressed     datapath has left that bank, then reads or
bank (after a commit that swaps        writes the addressed word of the bank that
banks)                                 ``LUT_BANK`` of the committed configuration
                                       does not select
Third candidate while two frames are   the candidate is dropped, ``CNT_CAND_DROP``
in flight                              counts it and ``IRQ_STATUS.CAND_DROP`` is set
Header decided in the clock of its     the decision stands and the deadline has no
deadline                               effect
Counter increment and read             the read returns the value before the increment
=====================================  ===============================================

A LUT window access that meets the datapath gets one wait state for every
clock in which the datapath reads the addressed bank. The datapath reads a
bank only for samples whose configuration has ``LUT_EN`` set. The word is read or
written in the first clock in which the datapath does not read that bank,
and the access completes in the clock after it. After a commit that swaps
banks, with a sample accepted in every clock, the access therefore waits
until the last sample of the old epoch has passed the LUT, at most about
2,100 clocks. This also holds after a commit taken while the receiver is
disabled or completed by a soft reset, which clear ``COMMIT_PENDING`` at
once while samples of the old epoch still fill the sample buffer. An access
to the other bank, or one while the datapath reads neither, takes its usual
single wait state.

Gain control
------------

A new gain code is driven on ``m_gain_code`` together with a one-clock
``m_gain_apply`` strobe. The AFE switches its compensation to the new table
entry exactly ``GAIN_DELAY`` samples after the strobe: the sample accepted
``GAIN_DELAY`` samples after the strobe clock is the first to use it. The
saturation counts, the AGC and the background measurement ignore ``SETTLE``
samples, starting with that first sample. A code change is issued only in a
gap as defined for the commit. A candidate whose short preamble or training
symbols overlap a gain change or its settling is rejected and counted in
``CNT_REJECT``. With ``AGC_EN`` clear, a new ``MANUAL_CODE`` is issued in the
first clock that the gap rule allows, however close the next frame is, so a
change committed just before a short preamble can cost that frame.

With ``AGC_EN`` set, the AGC measures the level of each received frame and
steps the code by at most one after it. Guards and idle periods are not
measured, so the code holds between frames for as long as the link is idle.
The step is issued only when ``GAIN_DELAY`` and ``SETTLE`` fit between the
strobe and the earliest start of the next frame after a minimum guard
(datapath specification, AFE, Slot of a frame), and is dropped otherwise. A
frame that follows another after a guard of at least 4,352 samples is
therefore never rejected because of an AGC step.

The AGC steps only after frames that detection has accepted, so it cannot
bring up a link whose frames are not detected at the current code. When the
received level is not known, you must first set a starting code with
``MANUAL_CODE`` and ``AGC_EN`` clear, and set ``AGC_EN`` once frames are
received at that code.

Latency
-------

``L_FIX`` is the latency from the ADC acceptance of the last raw sample used
by a data symbol to the presentation of that symbol's EOS beat. It is 4096
clocks in both builds.
