Soft demapper
-------------

The demapper (``pvl_demapper``) turns each equalized bin into max-log LLRs.
It slices each axis of the Gray QAM grid, finds for every bit the nearest
point with the other bit value, and scales the difference of squared
distances by the bin's effective SNR and by ``LLR_SCALE``. It accepts one
bin in every clock and has no back-pressure.

Configuration and frame values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bin uses ``LLR_SCALE`` and ``TABLE_BANK`` of its own epoch (``cfg_new``
when the tag epoch equals ``cfg_epoch``, else ``cfg_old``). MOD, TABLE and N
are latched from ``hdr_bits`` in a clock with ``hdr_done`` and ``hdr_ok``.
``hdr_done`` without ``hdr_ok``, ``flush`` and ``rst_n`` set N to 0, so the
data symbols of a failed frame produce nothing.

Bin classes
~~~~~~~~~~~

=================  ==========================================================
Class              Rule
=================  ==========================================================
pilot              k mod 32 = 17
active             k >= 1 in the DCO build, odd k in the ACO build
data subcarrier    active and not a pilot
=================  ==========================================================

A HEADER symbol gives header LLRs on data subcarrier j (counted from 0 in
ascending k) for j < 64C, with b = 1. A DATA symbol with symbol number
n < N gives one group for each data subcarrier with b > 0. Bins of any other
type, and DATA symbols with n >= N, give nothing.

For a DATA symbol, b is MOD when MOD is 1 to 10. When MOD is 0, b is entry
k of table TABLE in the bank that ``TABLE_BANK`` selects: word
``{TABLE, k[8:3]}``, bits ``4 k[2:0] + 3`` to ``4 k[2:0]``. An entry above
10 reads as 0, because the RAM is not reset and an unwritten word can hold
any value.

Per-axis constants
~~~~~~~~~~~~~~~~~~

An axis carries m bits with M = 2^m levels (mI = ceil(b/2) on I, mQ =
floor(b/2) on Q). The constants depend on b only. F is the number of
fraction bits of the scaled coordinate y, chosen so that y fits in 16 bits.

====  ===  ==  =====  ==  =====  =======
b     E    F   C      GE  GM     PA
====  ===  ==  =====  ==  =====  =======
1     1    12  32768  27  32768  1048576
2     2    11  23170  27  32768  741455
3     6    10  20066  28  43691  428079
4     10   10  25905  29  52429  331589
5     26   9   20886  29  40330  205643
6     42   9   26545  30  49932  161799
7     106  8   21085  30  39569  101847
8     170  8   26703  31  49345  80422
9     426  7   21135  31  39383  50804
10    682  7   26742  32  49200  40152
====  ===  ==  =====  ==  =====  =======

E is the constellation energy of the interface specification. The others
are ``F = floor(log2(4096 / sqrt(E)))``, ``C = round(sqrt(E) 2^(F+3))``,
``PA = round(2^20 / sqrt(E))``, and GE is the integer for which
``GM = round(2^(GE-F) / E)`` lies in [2^15, 2^16).

Slicing
~~~~~~~

For each axis with m > 0 and coordinate x (``s_re`` or ``s_im``, Q4.12):

==================  ==========================================================
Step                Value
==================  ==========================================================
scaled coordinate   ``y = rnd(x C, 15)`` (16 bits signed, level c at c 2^F)
level index         ``i = clamp((y + 2^(m+F)) >>> (F+1), 0, M-1)``
decided level       ``c = 2i - M + 1``
==================  ==========================================================

Bit l of the axis (l = 0 is the most significant) uses p = m - 1 - l:

==================  ==========================================================
Step                Value
==================  ==========================================================
bit value           ``v = i[p] ^ i[p+1]``, with ``i[m] = 0``
opposite index      ``o = {i[m-1:p+1], 0, 1...1}`` when ``i[p]`` is 1, else
                    ``{i[m-1:p+1], 1, 0...0}`` (p low bits)
difference          ``n = i - o`` (signed, -16 to 16)
midpoint            ``s = (2i - M + 1) + (2o - M + 1)``
distance            ``t = 2y - (s << F)`` (18 bits signed)
signed product      ``D = n t`` when v is 0, ``-(n t)`` when v is 1
==================  ==========================================================

``D 2^(1-F) / E`` is the exact difference of the squared distances to the
nearest point with the bit at 1 and the nearest with the bit at 0, in
normalized units.

Scaling
~~~~~~~

The weight is formed once per bin from ``s_snr`` (the SNR float, EXP and
FRAC) and ``LLR_SCALE`` (Q8.8):

==================  ==========================================================
Step                Value
==================  ==========================================================
product             ``P = (2048 + FRAC) scale`` (28 bits unsigned), P = 0
                    when EXP is 0
normalization       ``z`` = leading zeros of P in 32 bits,
                    ``Pm = (P << z) >> 16``, with Pm = 0 and z = 0 when P is 0
weight              ``K = (Pm GM) >> 16`` (0, or 2^14 to 2^16 - 1)
shift               ``h = z + GE - EXP - 6``
limits              when h > 38, h = 38; when h < 8 and K is not 0,
                    K = 65535 and h = 8
LLR                 ``L = sat(rnd(K D, h))`` with sat to -127 to 127
==================  ==========================================================

P is ``snr scale 2^(19 - EXP)``, so the LLR is ``snr scale 2^-8 D 2^(1-F)
/ E`` within the rounding of K. Below h = 8 every nonzero D saturates
(``|K D| >= 2^14 |D|``), and the limit keeps that result with a shift the
lanes support. For an SNR float that equals a Q10.6 value v exactly
(Zero-forcing case), K and h are those of a weight formed from v, because
``P 2^(EXP - 13)`` is then ``v scale``.

The LLRs of a group are the I bits l = 0 to mI - 1 followed by the Q bits
l = 0 to mQ - 1. LLR i of the group is in ``m_llrs[8i+7:8i]`` and unused
lanes are zero.

Header LLRs use b = 1 whatever MOD is. The header sends bit 0 as +1 while
the data BPSK sends bit 0 as -1, so ``hdr_llr = -L`` to keep a positive
value for a header bit of 0.

Error energy
~~~~~~~~~~~~

For each data subcarrier of a DATA symbol that gives a group, ``err_energy``
is the squared distance to the decided point, exact in 2^-32 units of the
constellation energy. An axis with no bits has p = 0.

==================  ==========================================================
Step                Value
==================  ==========================================================
decided point       ``p = rnd(c PA, 4)`` (Q4.16, 22 bits signed)
error               ``e = 16 x - p`` (Q4.16), ``a = min(|e|, 262144)``
energy              ``err_energy = aI^2 + aQ^2`` (38 bits unsigned, at most
                    2^37)
==================  ==========================================================

The decided point lies within 0.89 x 2^-16 of the ideal point
``c / sqrt(E)`` on each axis (b = 9, c = 31 is the worst case, and b = 1 is
exact). Each error therefore differs from the error against the ideal point
by at most that much, which is the only approximation in ``err_energy``.
When the errors of a subcarrier average to zero, the offset adds at most
``2 (0.89 x 2^-16)^2`` to its mean energy, below 0.02 quarter dB at the
bottom of the EVM field's range (-63.75 dB). When they all lie on the side
of the offset, the mean energy can move by up to ``2.5 x 2^-16`` times the
rms error, which is about 1 quarter dB at -63.75 dB and 0.07 quarter dB at
-40 dB.

The magnitude is split at bit 10 into a high part h (9 bits) and a low part
l (10 bits), so ``a^2 = h^2 2^20 + 2 h l 2^10 + l^2``. The three products of
both axes are summed part by part, and the parts are then joined below and
above bit 20 in two further stages.

Outputs and timing
~~~~~~~~~~~~~~~~~~

Every output follows its bin by exactly 20 clocks.
``m_first`` is set on the first group of a symbol and ``m_last`` on the group
of the bin with ``s_last``. When that bin gives no group (an empty table
entry), an empty group with ``m_count`` 0 and ``m_last`` set takes its place,
and it carries ``m_first`` too if it is the only group. ``m_tag`` and
``err_tag`` are the bin's tag. ``hdr_llr_index`` is j mod 64 and
``hdr_llr_last`` is set for j = 64C - 1, and j restarts at the bin with
``s_first``. A ``flush`` or ``rst_n`` discards every bin in the pipeline.

Loading-table window
~~~~~~~~~~~~~~~~~~~~

Each bank is a 256 x 32 one-port RAM. The APB window (``tbl_wr``,
``tbl_rd``) reaches the bank that ``TABLE_BANK`` of ``cfg_new`` does not
select, and ``tbl_rdata`` is valid in the clock after ``tbl_rd``. The
datapath reads a word only on the first bin of a symbol and when k enters a
new group of eight. When a window access and a datapath read meet on one
bank, the window access goes first and the datapath read is made in the
next clock. The datapath has one clock of slack for this, so window accesses
must be at least two clocks apart, which the one wait state of the window
guarantees.

LLR output
----------

The LLR output (``pvl_llr_out``) packs LLR groups into 64-bit beats, keeps
them in a buffer of 640 beats and sends them on the LLR stream. The beat
formats are those of the interface specification.

Packing
~~~~~~~

The LLRs of a symbol are packed in order, LLR 0 of a beat in bits 7:0. Every
symbol starts a new beat. The beat that holds the last LLR of a symbol is its
EOS beat, with ``tkeep`` set for its valid bytes and the other bytes zero.
When the last group is empty and the LLR count is a multiple of eight, the
previous full beat is the EOS beat. A symbol with no LLRs is one beat with
``tkeep`` 0 and both SOS and EOS. ``tlast`` is set on the EOS beat of symbol
N - 1, with N latched at ``hdr_done``. Groups are taken only while a frame is
open, from the clock after ``hdr_done`` with ``hdr_ok`` until its ``tlast``
beat is written.

At most one beat is written into the buffer in a clock. Owed abort beats are
written first, then a pending header beat, then the beats of the ring, so a
frame's header beat always follows the abort beat of the frame before it and
leads the frame's own data beats. Groups enter a packing ring of four beats,
which drains one beat a clock. The ring never overflows while the demapper
gives at most 40 LLRs in any five clocks and its first group of a frame
comes a symbol after ``hdr_done``. A full beat that may still become the EOS
beat is held in the ring until the next group of its symbol arrives.

Release
~~~~~~~

The release tag of a symbol is taken from the tag of its first group. The
buffer keeps the symbol number and the release tag of up to 16 symbols whose
SOS beat has been written and whose EOS beat has not yet been presented.
Beats leave in order as soon as they are in the buffer, except an EOS beat,
which is presented with ``tvalid`` in the clock in which ``cycle_count``
equals its release tag. An EOS beat that reaches the head of the buffer after
that clock, behind a stalled beat, is presented as soon as it can be. The
release tag assumes a sample in every clock, so a pause of the ADC port
inside a symbol can bring its SOS beat after the release tag, and a pause
longer than 65,535 clocks wraps the tag. With a sample in every clock a tag
lies at most ``L_FIX`` + 1023 clocks ahead of its SOS beat, so an entry is
due at once unless its load clock (one clock before the tag) lies 1 to 8,191
clocks ahead of the clock in which its SOS beat is written. A pause whose
length lies a little below a multiple of 65,536 clocks can wrap a passed tag
back into that window, and then holds that symbol's EOS beat for up to 8,191
clocks.
``SYMBOL`` of every data beat is the number of the symbol it belongs to.

A group that arrives in clock T is written into the buffer in clock T + 1
when the ring holds no earlier beat and no abort or header beat is owed, and
a beat written into an empty buffer in clock W is presented in clock W + 4.
The ring can hold two beats ahead of the EOS beat, so the last group of a
symbol must arrive at least 7 clocks before its release tag for ``L_FIX`` to
hold. With a sample in every clock it does.

Drop
~~~~

The buffer is 640 beats of RAM. A read-ahead queue of up to three beats and
the output register sit behind it and are not counted. A data or header beat
is written only when at least two beats of the RAM are free, so one is always
left for the abort beat. An SOS beat also needs a free release entry. When
either is missing, the frame is dropped in the clock in which the beat would
have been written: the ring is emptied (a group taken in that clock
included), ``ev_llr_drop`` is pulsed for one clock in the next clock (the
drop clock of the interface specification), the abort beat is written as
soon as a beat is free, and groups are ignored until the next ``hdr_done``.
A frame can be dropped at its header beat, and a ring beat that waits behind
an owed abort or header beat is dropped as soon as the RAM has no room for
it. A group that finds no room in the ring is dropped the
same way, which can happen only when groups come within a few clocks of
``hdr_done`` while an abort or header beat is owed. A ``hdr_done`` that arrives while a frame is still open
ends that frame with an abort beat before the new header beat, without
``ev_llr_drop``, and discards that frame's header beat if it has not been
written.

The owed abort beats are counted in an 8-bit count, which saturates with
the rule of the interface specification (LLR stream). A header beat is
written only when no abort beat is owed, so of the owed abort beats only the
oldest can end a frame whose header beat was written.

Flush
~~~~~

On ``flush`` the presented beat stays until it is taken and every other beat
is discarded, including beats in the ring, the read-ahead queue and a header
beat not yet written. The owed abort beats collapse into at most one. One
abort beat follows when a frame is open (its header beat has been or is
about to be written and neither its ``tlast`` beat nor an abort beat has
been written), when any abort beat is still owed, or when the stream is
inside a frame after the presented beat. An owed abort beat may belong only
to frames that sent no header beat, and its beat then leaves alone, as it
would have without the flush. The unit is then idle. ``llr_idle`` is high when the
buffer, the ring and the output register are empty, no abort or header beat
is owed and no frame is open.
