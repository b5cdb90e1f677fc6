Pamplona-VLC datapath specification
===================================

This document gives the arithmetic of every unit to the bit, so that a
fixed-point model can reproduce each unit boundary exactly. Stream formats,
ports and registers are in the interface specification.

Notation
--------

Values are two's complement unless marked unsigned. ``Qm.n`` is a value with
m integer bits (sign included for signed values) and n fraction bits.
``a >>> n`` is an arithmetic shift right (floor). ``rnd(a, n)`` is
``(a + 2^(n-1)) >>> n``, rounding half up. ``sat_w(a)`` clamps a to the
signed w-bit range, and ``usat_w(a)`` to the unsigned w-bit range.

.. include:: datapath/shared.rst
.. include:: datapath/afe.rst
.. include:: datapath/detect.rst
.. include:: datapath/resampler.rst
.. include:: datapath/fft.rst
.. include:: datapath/chest.rst
.. include:: datapath/equalizer.rst
.. include:: datapath/demapper.rst
.. include:: datapath/frame.rst
