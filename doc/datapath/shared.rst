Shared pieces
-------------

The memories, the FIFO, the reciprocal, the CORDIC and the sine table are
used by several units. Their behaviour at the ports is given here once, to
the bit. Every latency is counted from the clock in which the input is
presented to the clock in which the result is on the outputs.

Memories
~~~~~~~~

Every RAM of the design sits behind ``pvl_ram_1p``, ``pvl_ram_1r1w``,
``pvl_ram_stream`` or ``pvl_ram_banked``.

==================  =====================================================
Wrapper             Behaviour
==================  =====================================================
``pvl_ram_1p``      ``en & we`` writes ``wdata`` at ``addr``. ``en & !we``
                    reads ``addr``, and ``rdata`` shows the word in the next
                    clock and holds it until the next read. A write leaves
                    ``rdata`` unchanged.
``pvl_ram_1r1w``    ``wr_en`` writes ``wr_data`` at ``wr_addr``. ``rd_en``
                    reads ``rd_addr``, and ``rd_data`` shows the word in the
                    next clock and holds it until the next read. A read of the
                    address written in the same clock returns the old word.
``pvl_ram_stream``  The ports and timing of ``pvl_ram_1r1w`` and a
                    ``restart`` input, for a user whose reads step through
                    the addresses one by one (wrapping at ``DEPTH``, which
                    must be even), and whose writes do the same. An odd
                    address must be written right after the even address
                    below it. After reset or a restart each port may start
                    at any address. The checker ``pvl_ram_stream_checker``
                    asserts these rules.
``pvl_ram_banked``  The ports and timing of ``pvl_ram_1r1w``, for a user
                    whose reads never take one bank (the parity of the
                    address) in two clocks in a row, and whose writes do the
                    same. ``DEPTH`` must be even. Reads and writes that each
                    step through the addresses one by one, with any gaps,
                    keep to this rule. Other orders can lose a write. The
                    checker ``pvl_ram_banked_checker`` asserts the rule and
                    that no write is lost.
==================  =====================================================

Contents are not reset, and a word that was never written reads as
unknown. You must register ``rdata`` once more before any arithmetic on it.
That register keeps the clock-to-output time of the macro (218 ps in its
Liberty view) and the output multiplexer out of the arithmetic path.

An array of at most 4,096 bits is built from flip-flops. A larger one is
tiled from the ASAP7 one-port macros ``fakeram7_256x32``,
``fakeram7_256x34``, ``fakeram_512x8``, ``fakeram_256x64``,
``fakeram7_128x64`` and ``fakeram7_64x25``. Each array takes the shape whose
tiling has the least placed area, counting a 2 um halo around every macro.
The tile row comes from the high address bits, and the read row is
registered for the output multiplexer. A one-port macro takes a read or a
write in each clock, never both, so no wrapper depends on what a macro
returns when one address is read and written in the same clock, which
their Liberty views do not state.

``pvl_ram_1r1w`` keeps two full copies and a table of one bit per word that
names the copy holding the latest word. A read goes to that copy and a
write in the same clock to the other copy, whose table bit it then sets.
The table has no reset. A read of a word that was never written takes copy
0, so a simulation from unknown values still writes a defined copy.

``pvl_ram_stream`` stores an even and an odd word in one macro word of
twice the width. A read of an even address fetches the pair, and the odd
word is served from a register. A write of an even address waits in a
register for its odd partner, and the pair is then written. A pair write
that meets a fetch in the same clock waits one clock, which the two-clock
spacing of fetches always allows. A fetch takes the words written earlier
that are not yet in the macro from these registers, and a write to the odd
word of the held pair updates it, so the read data are those of a true
one-read one-write RAM.

A unit that moves its pointers at a flush raises ``restart`` in that clock.
Reads and writes presented while ``restart`` is high are ignored, so the
pending pair is written in that clock and a fetch after it always finds the
pending register free. A read in the clock before a restart still returns
its word in the restart clock. After a restart, a word reads as unknown
until it has been written again. Detection, the FFT and the LLR buffer connect
``flush`` to ``restart``. The LLR buffer moves only its read pointer there,
and its writes continue in order, with an even word from before the restart
still waiting for its partner. The sample buffer and the channel
estimator's delay line never move their pointers and tie ``restart`` low.

``pvl_ram_banked`` keeps the even words in one one-port RAM of half the
depth and the odd words in another. A read takes the RAM of its address. A
write that meets a read of its own RAM waits in a pending register and is
written in the next clock in which that RAM is not read.
A write is lost only when it must wait while an older one still waits.
That needs one RAM to be read in two clocks in a row, or written in two
clocks in a row while it is read, so a user that keeps to the bank rule
above never loses one. Under that rule the waiting write is written in the
next clock, in which its RAM cannot be read, so no read ever asks for a
waiting word and the wrapper has no forwarding path. The pending register
is reset, and the contents are not.

FIFO
~~~~

``pvl_sync_fifo`` holds up to ``DEPTH`` words (``DEPTH`` at least 2) in a
``pvl_ram_1r1w`` and two output registers. ``m_data`` comes straight from a
register.

* A word is written when ``s_valid & s_ready`` and read when
  ``m_valid & m_ready``. Words leave in the order they arrived.
* ``level`` is the number of words written and not yet read. It changes in
  the clock after a write or a read.
* ``s_ready`` is ``level < DEPTH``. It is low while ``rst_n`` is low and in
  the clock whose rising edge first samples it high.
* A word written into an empty FIFO is on ``m_data`` with ``m_valid`` three
  clocks after the clock in which it was accepted. With ``m_ready`` held
  high, one word leaves every clock.
* ``m_valid`` is never withdrawn while ``m_ready`` is low, and ``m_data``
  holds while ``m_valid & !m_ready``.
* ``flush`` and ``rst_n`` empty the FIFO in the clock they are sampled, and a
  word written in that clock is dropped.

Reciprocal
~~~~~~~~~~

``pvl_recip`` takes an unsigned nonzero ``s_value`` v of 24 bits and returns
``m_shift`` s and ``m_recip`` r with v = xn * 2^s, xn in [1, 2), and r close
to 2^15 / xn (unsigned Q1.15, 0x4000 to 0x8000). It accepts one value
every clock and its latency is ``PVL_RECIP_LAT`` (6) clocks. The result for
v = 0 is undefined. The arithmetic, in the order of the pipeline, is:

1. s = the position of the most significant one of v. mant = (v << (23 -
   s)) mod 2^24, so mant[23] is one.
2. x = mant[23:5] (unsigned Q1.18). y0 = SEED[mant[22:15]] (unsigned Q0.12).
3. p = x * y0 (unsigned Q1.30, 31 bits).
4. e = (~p)[30:12], the bitwise complement of the 31-bit product taken from
   bit 30 down to bit 12 (unsigned Q1.18, equal to 2 - p less 2^-30, then
   truncated).
5. q = y0 * e (unsigned Q1.30, 31 bits).
6. r = min((q + 2^14) >> 15, 0x8000).

The seed table has 256 entries, SEED[i] = floor(2^12 / (1 + (i + 0.5) /
256) + 0.5). It is generated by ``scripts/gen_tables.py`` into
``rtl/pvl_recip_table.vh``. Because the result depends on v only through
mant, a sweep over all 2^23 mantissas covers every input. It gives
r - 2^15 / xn between -0.747 and +0.619 LSB of r, so the error is below
0.75 LSB everywhere. The unit test checks that bound on every value below
2^16, on every fifth mantissa and on random values.

CORDIC
~~~~~~

``pvl_cordic`` takes a signed vector (``s_x``, ``s_y``) of 16 bits each and
returns ``m_angle``, the signed angle of the vector in units of pi / 2^15,
and ``m_magnitude``, the unsigned length with the CORDIC gain removed. It
accepts one vector every clock and its latency is ``PVL_CORDIC_LAT`` (19)
clocks. The arithmetic is:

1. Normalization. n(v) is the number of bits below the sign bit of a 16-bit
   value v that equal the sign bit (0 to 15). s = min(n(x), n(y)),
   x' = x << s and y' = y << s, both still 16-bit signed.
2. Quarter turn, in 17-bit arithmetic. If x' >= 0: X = x', Y = y', Z = 0.
   If x' < 0 and y' >= 0: X = y', Y = -x', Z = 2^19. If x' < 0 and y' < 0:
   X = -y', Y = x', Z = -2^19.
3. Scaling. X = X * 2^5 and Y = Y * 2^5, 23-bit signed. Z is 22-bit signed
   in units of pi / 2^20.
4. Iterations i = 0 to 15. If Y >= 0: X += Y >>> i, Y -= X >>> i,
   Z += A[i]. Otherwise X -= Y >>> i, Y += X >>> i, Z -= A[i]. All three use
   the values from before the iteration. A[i] = floor(atan(2^-i) * 2^20 / pi
   + 0.5): 262144, 154753, 81767, 41506, 20834, 10427, 5215, 2608, 1304, 652,
   326, 163, 81, 41, 20, 10.
5. Angle. ``m_angle`` = ((Z + 16) >>> 5) mod 2^16, with Z after iteration 15.
   An angle of pi reads as -32768.
6. Magnitude. X14 is X after iterations 0 to 13 (X is never negative).
   P = X14 * 39797, where 39797 = floor(2^16 / K + 0.5) and K is the product
   of sqrt(1 + 2^-2i) for i = 0 to 13. ``m_magnitude`` = ((P >> (20 + s)) +
   1) >> 1.

For (0, 0) the iterations run on zeros, and the result is angle 18183 and
magnitude 0. For every nonzero input the angle error is below 0.95 LSB and
the magnitude error below 0.75 LSB. The unit test checks both bounds over
every vector with both components within 300 of zero, over 1,000,000 random
vectors and over the corners, where the largest errors seen are 0.89 and
0.69 LSB. Normalization keeps the angle accurate for short vectors.

Sine and cosine
~~~~~~~~~~~~~~~

``pvl_sincos`` returns sin and cos of 2 pi a / 2^16 for an unsigned angle a
of 16 bits, both signed Q1.14, two clocks after the angle is presented. It
takes one angle every clock and has no reset. The arithmetic is:

1. q = a[15:14] (quadrant), c = a[13:5] (0 to 511), f = a[4:0].
2. S = TAB[c] * 2^8 + f * SLOPE[512 - c] + 512 and C = TAB[512 - c] * 2^8 -
   f * SLOPE[c] + 512, exact integers. s = S >> 10 and k = C >> 10 (16 bits).
3. Quadrant 0 gives (sin, cos) = (s, k), quadrant 1 (k, -s), quadrant 2
   (-s, -k) and quadrant 3 (-k, s).

TAB[j] = floor(2^16 sin(j pi / 1024) + 0.5) and SLOPE[j] = floor(2^24 (pi /
32768) sin(j pi / 1024) + 0.5), for j = 0 to 512. Both quarter-wave tables are
generated by ``scripts/gen_tables.py`` into ``rtl/pvl_sincos_table.vh``. The
correction term is the first-order Taylor step from the table point. Over
all 65,536 angles the error against 2^14 sin and 2^14 cos is below 0.67
LSB. Zero maps to (0, 16384) exactly, and a quarter turn to (16384, 0).

Register file
~~~~~~~~~~~~~

``pvl_regs`` implements the registers of the interface specification. This
section gives what the other units and a model see at its internal ports.

========================  ==========================================================
Port                      Behaviour
========================  ==========================================================
``lut_wr``, ``lut_rd``    one-clock strobe in the first access-phase clock of an
                          accepted LED LUT window access, with ``lut_addr`` (word
                          index) and ``lut_wdata`` valid in the same clock.
                          ``lut_rdata`` must be valid in the next clock, which is
                          the clock in which ``pready`` rises. A LUT read or
                          write repeats its strobe in every clock in which
                          ``lut_ready`` is low and is taken in the first
                          clock with it high. A refused access gives no strobe.
``tbl_wr``, ``tbl_rd``    the same for the loading-table window.
``flush``                 one-clock pulse in the clock after the completion of a
                          ``CTRL`` write that sets ``SOFT_RESET`` or clears
                          ``ENABLE`` while it was set.
``rx_enable``             ``CTRL.ENABLE``, changing in the clock after the write.
``commit_req``            high while ``COMMIT_PENDING`` is set and the commit has
                          not been taken.
``cfg_new``,              switch in the clock after the take: ``cfg_old`` gets
``cfg_old``,              ``cfg_new``, ``cfg_new`` gets the shadow registers,
``cfg_epoch``             ``tia_old`` and ``tia_new`` and ``cal_old`` and
                          ``cal_new`` do the same, and ``cfg_epoch`` toggles.
``irq``                   registered OR of ``IRQ_STATUS & IRQ_ENABLE``, one clock
                          after the status bit.
========================  ==========================================================

The commit is taken in one of three ways, and exactly once for each
``COMMIT`` request:

* at a ``commit_take`` pulse while ``commit_req`` is high,
* at the completion of the ``CTRL`` write itself, when ``ENABLE`` was clear
  before the write and the write does not set ``SOFT_RESET``,
* in the ``flush`` clock, if the commit is pending and not yet taken.

``COMMIT_PENDING`` clears, and ``IRQ_STATUS.COMMIT_DONE`` is set, at a
``commit_drained`` pulse after the take, in the ``flush`` clock, or at once
for a commit taken by the write itself. A ``commit_drained`` pulse before the
take is ignored.

These details are not fixed by the interface specification:

* A register read returns the value in the clock before ``pready`` rises.
* An event and a write of one to its ``IRQ_STATUS`` bit in the same clock
  leave the bit set.
* The event counters are split into 16-bit halves with a registered carry
  look-ahead, and they read consistently in every clock.
