Pamplona-VLC architecture
=========================

Pamplona-VLC turns the samples of a 12-bit photodiode ADC into signed 8-bit
LLRs for an LDPC decoder outside the block, and into one report per frame for
the transmitter's bit loader. One clock, ``clk`` at 533.33 MHz, runs the
whole block and equals the ADC sample rate. The APB port runs on the same
clock, and ``rst_n`` resets every register synchronously.

The datapath has two halves. The sample domain takes one real sample in every
clock and never stalls, because the ADC cannot be stalled. The frequency
domain handles four subcarriers in every five clocks during about 720 of the
1088 clocks of a symbol. Back-pressure on the LLR stream is absorbed in
exactly one place, the LLR output buffer. On the report stream the report
generator absorbs it, with one report being sent and one waiting, and
discards a newer report beyond these.

Block diagram
-------------

::

   ADC -> afe_front -+-> sample_buffer -> led_lut -> resampler -> dc_bias -> fft -> chest -> equalizer -> demapper -> llr_out -> LLR stream
                     |                                  ^                            |    ^                  |
                     +-> detect ------> seq ------------+----------------------------+--> sco, eq_track     +--> stats_report -> report stream
   TIA gain <- afe_front (AGC)          regs (APB) configures every unit

Units
-----

====================  =======================  ============================================================
Unit                  Module                   Function
====================  =======================  ============================================================
AFE front             ``pvl_afe_front``        offset removal, saturation counts, TIA gain compensation,
                                               AGC and gain-code schedule, guard and per-symbol background,
                                               fine gain, configuration epoch switch
Sample buffer         ``pvl_sample_buffer``    fixed 2048-sample delay in SRAM
LED post-distortion   ``pvl_led_lut``          background removal, fine gain, two-bank piecewise-linear LUT
Detection             ``pvl_detect``           delayed autocorrelation, training cross-correlation, pair
                                               acceptance, timebase capture
Sequencer             ``pvl_seq``              frame state and schedule, header decode, frame records, gap
                                               and commit-drain rules
Gap hold              ``pvl_gap_hold``         keeps the gap shut over the drift of a frame's last body
                                               while ``SCO_EN`` is set
Resampler             ``pvl_resampler``        CP removal, slips and inserts, Farrow drift interpolator
SCO loop              ``pvl_sco``              proportional-integral loop on the pilot timing error
DC-bias removal       ``pvl_dc_bias``          exact per-body mean and variance, mean subtraction
FFT                   ``pvl_fft``              512-point complex SDF pipeline, reorder buffer, real split
Channel estimation    ``pvl_chest``            training stashes, second pass, smoothing, pilots, fine
                                               offset
Equalizer             ``pvl_equalizer``        common gain, slope and bulk fraction, clip unit with the
                                               Bussgang ratio and clipping noise, MMSE effective SNR
Pilot tracking        ``pvl_eq_track``         recursive gain average and line fit of the residual
                                               timing across the data symbols of a frame
Demapper              ``pvl_demapper``         max-log LLRs for 1 to 10 bits, loading tables
LLR output            ``pvl_llr_out``          beat packing, one-symbol buffer, fixed-latency release,
                                               drops
Statistics            ``pvl_stats_report``     error energy banks and the report stream
Register file         ``pvl_regs``             APB4 slave, shadow registers, commit, windows, interrupts
====================  =======================  ============================================================

``pvl_top`` holds the register file and three blocks that only instantiate
and wire the units, grouped so that few signals cross between them.

=====================  ===================  ==================================================
Block                  Module               Units
=====================  ===================  ==================================================
Acquisition front      ``pvl_acquisition``  AFE front, sample buffer, LED post-distortion,
                                            detection, sequencer, gap hold
Symbol path            ``pvl_symbol_path``  resampler, SCO loop, DC-bias removal, FFT, channel
                                            estimation, pilot tracking, equalizer
Outputs                ``pvl_outputs``      demapper, LLR output, statistics
=====================  ===================  ==================================================

The acquisition front hands the linearized samples, the symbol schedule and
the decoded header to the symbol path, and the frame records to the outputs.
The symbol path returns the fine timing to the sequencer and passes the
equalized bins (``eq_valid`` to ``eq_tag``) to the outputs, which return the
header LLRs and the demapped symbols to the sequencer. The register file
reaches every block through the configuration buses, the commit handshake,
the LUT and loading-table windows and the event lines. Each unit keeps its
instance name inside its block (``u_symbol_path.u_fft``).

Shared pieces are ``pvl_ram_1p``, ``pvl_ram_stream``, ``pvl_ram_banked``
and ``pvl_ram_1r1w`` (RAM wrappers that map arrays over 4,096 bits to the
ASAP7 macros), ``pvl_recip`` (table seed and one Newton step),
``pvl_cordic`` (pipelined vectoring), ``pvl_sincos`` (quarter-wave table)
and ``pvl_mult`` (pipelined multiplier, Timing rules). ``pvl_sync_fifo``, a
FIFO on ``pvl_ram_1r1w``, is in the RTL list with its own unit tests and
proof, but no unit of this release instantiates it, so synthesis drops it.

Streams and tags
----------------

Units exchange valid-qualified streams with sideband tags, and no stream has
a ready signal up to the LLR buffer. Sample-domain links carry the sample,
its raw index (the count of ADC samples accepted since reset) and the
configuration epoch. From the resampler on, every sample or bin carries the
symbol tag of ``rtl/pvl_defs.vh``: epoch, frame identifier, symbol type,
data symbol number, the body's bulk timing fraction and the clock at which
the symbol's last LLR beat is released.

The sequencer schedules every symbol by raw index from the integer boundary
B that detection reports, the index of the first sample of the first
training body. The resampler emits the bodies of the two training symbols,
the header and the data symbols, keeps emitting data symbols until the header
gives their count, and ends each frame with one flush symbol of zeros that
pushes the last symbol through the FFT at the normal rate. The FFT pipeline
advances only on input, so a symbol's bins leave about one body after its
last sample. The resampler therefore also emits a flush symbol inside the
header's 1,152-sample cyclic extension, which brings the second training
symbol out early enough for the initial SCO rate to be in force from the
first data symbol. Data symbols past the header's count are dropped at the
demapper.

Configuration epochs
--------------------

Software writes shadow registers and the inactive banks of the LUT and the
loading tables, and then requests a commit. The commit is taken at an ADC
sample in a gap between frames. The register file then holds two complete
configurations, the new one and the one before it, and toggles a one-bit
epoch. Every sample from the taken one on carries the new epoch, and every
unit uses the configuration of the epoch that its data carry. While the SCO
loop runs, the gap also waits for the drift that can move a frame's last
body past its nominal end. A swap can
therefore never land inside a frame at any unit, and no unit holds a copy of
its own. ``COMMIT_PENDING`` stays set until the tagged sample has left the
sample buffer and every frame that began before it has left both output
streams, so it clears in bounded time also on a dark link. A second commit
is refused while the first is pending, which keeps the older configuration
valid for as long as any data of its epoch are in flight. The LUT and the
loading tables have their own bank-select fields, so a commit swaps a bank
only when software asks for it.

Timing of a frame
-----------------

Detection accepts a candidate about 2,400 raw samples after the short
preamble starts, before the first training symbol leaves the 2048-sample
buffer. The header slot of 2,176 samples gives the channel estimator time for
its second pass and the SCO loop time for its initial rate before the first
data symbol. The header is decoded long before the first data symbol reaches
the demapper. The minimum guard of 4,352 samples lets the AGC change gain
between back-to-back frames once the header has given the first frame's end.
The AGC measures each accepted frame, never a guard, and issues its step only
while the switch and its settling still end before the next frame can start
(datapath specification, AFE, Slot of a frame).

Every data symbol's last LLR beat is presented exactly ``L_FIX`` (4096)
clocks after the ADC accepted the last raw sample that the symbol used. The
release time travels in the symbol tag, so the latency is the same for every
loading, build and sampling-clock offset. The budget is dominated by the
2048-sample buffer and by the FFT, whose last bin of a symbol leaves about
1,852 clocks after the symbol's last sample.

Memories
--------

Arrays of 4,096 bits or less are built from flip-flops. Larger arrays sit on
the ASAP7 one-port macros, which take a read or a write in each clock and
have no write mask. No wrapper uses what a macro returns for a read and a
write of one address in the same clock, because a one-port macro never gets
both, and the RAM checkers (``dv/sva/pvl_ram_checker.sv``) and the FFT
checker (``dv/sva/pvl_fft_checker.sv``) assert it. The wrappers tile each
array with the shape that takes the least placed area, counting the 2 um
halo around each macro.

======================  ==============================================================
Wrapper                 Construction
======================  ==============================================================
``pvl_ram_1p``          one port, tiles of one macro shape
``pvl_ram_stream``      one read and one write per clock for reads and writes that
                        each step through the addresses one by one (delay lines and
                        rings). A macro word holds an even and an odd word. A read of
                        an even address fetches the pair, a write of an odd address
                        stores it, and a pair write that meets a fetch waits one clock.
                        Words not yet in the macro are forwarded to a fetch.
``pvl_ram_banked``      one read and one write per clock on an even and an odd
                        bank of one port each. A write that meets a read of its own
                        bank waits in a pending register and goes in the next
                        clock that leaves its bank free. The waiting word is
                        not forwarded to a read, because neither port may take
                        one bank in two clocks in a row. Reads and writes that
                        each step through the addresses one by one never lose
                        a write, and the RAM checker asserts that none is lost.
``pvl_ram_1r1w``        one read and one write per clock at any addresses, on two
                        full copies and a table of one bit per word that names the
                        copy holding the latest word. Reset points every word at
                        copy 0. The read goes to that copy and
                        the write to the other, so a read of the word being written
                        returns the old word.
======================  ==============================================================

================  ===================  ==================  ================================  ==========================================
Memory            Size                 Wrapper             Macros                            Use
================  ===================  ==================  ================================  ==========================================
Sample buffer     2048 x 17            ``pvl_ram_stream``  4 x fakeram7_256x34 (100 %)       one write and one read per clock
Detection delay   256 x 32             ``pvl_ram_stream``  1 x fakeram7_128x64 (100 %)       the four delayed autocorrelation taps
Detection time    512 x 16             ``pvl_ram_stream``  1 x fakeram7_256x32 (100 %)       timebase history, read 127 samples back
Detection side    128 x 48             ``pvl_ram_stream``  4 x fakeram7_64x25 (96 %)         sample index and timebase of the window
LED LUT           2 x 1024 x 32        ``pvl_ram_1p``      8 x fakeram7_256x32 (100 %)       datapath reads one bank, APB the other
FFT delay lines   256 x 36, 128 x 38   ``pvl_ram_stream``  10 x fakeram7_64x25 (88 %)        SDF feedback of the first two stages
Reorder buffer    2 x 512 x 36         ``pvl_ram_1p``      4 x fakeram_256x64 (56 %)         one symbol written while one is read
Channel           512 x 32, 512 x 16   ``pvl_ram_1r1w``    4 x fakeram7_256x32, 4 x          H and noise, written in the second pass
                                                           fakeram_512x8, both copies
Training stash    2 x 512 x 32         ``pvl_ram_banked``  4 x fakeram7_256x32 (100 %)       both training symbols and the header
Leakage delay     128 x 77             ``pvl_ram_stream``  7 x fakeram7_64x25 (88 %)         averaged bins held for the leakage kernel
Loading tables    2 x 256 x 32         ``pvl_ram_1p``      2 x fakeram7_256x32 (100 %)       datapath reads one bank, APB the other
LLR buffer        640 x 76             ``pvl_ram_stream``  9 x fakeram7_128x64 (66 %)        one symbol of 1024-QAM with header and abort
Statistics sums   2 x 512 x 30         ``pvl_ram_1r1w``    8 x fakeram7_256x32, both copies  read-modify-write per clock
Statistics SNR    2 x 512 x 16         ``pvl_ram_1p``      4 x fakeram_512x8 (100 %)         written in the collecting bank, read in
                                                                                             the reported one
================  ===================  ==================  ================================  ==========================================

The reorder buffer keeps one bank per symbol and splits each bank into two
macros by the top bit of k. The split stage reads bins k and 512 - k in the
same clock, and these always lie in opposite halves or are the same word
(k = 256), so each half macro takes one read per clock. The FFT writes a
symbol into one bank while the other bank is read, which the FFT checker
asserts.

The training stash is written in bin order and read in bin order by the
lag-256 correlation, the second pass and the header replay, so even and odd
banks serve it. The correlation reads bin k - 256 while bin k is written,
and both lie in one bank, so each write waits one clock and lands while the
next read takes the other bank. The header bins are written in bin order
too, pilots included. A switch between the three readers could put two
reads in a row on one bank. No lost write has been seen in the chest and
top-level tests, where the RAM checker asserts it, but no proof covers
these orders.

The channel and noise memories sit on ``pvl_ram_1r1w``. The pilot
estimate reads bins 17, 49, 81 and so on, all odd, up to every clock while
the second pass writes the channel in bin order, so the odd bank can be
read in clock after clock while two writes wait on it. On even and odd
banks ``chest_dco`` loses such a write and forwards an unknown channel.
With a pending register for each bank and the bank chosen by bits 0 and 5
together, so that the pilot reads alternate banks, ``chest_dco`` still
loses a write in its frame whose header follows the second training symbol
by one symbol period. The statistics sums sit on ``pvl_ram_1r1w`` too. The
error updates may name bins in any order, and one bin again before its last
update is written back, so reads and writes fall on any addresses in one
clock. On even and odd banks ``stats_report_directed`` loses writes in its
back-to-back updates of one word and misses its expected report. The SNR
words of a statistics bank are written only while the bank collects or is
scrubbed and read only while it is reported, so a single port holds them,
which the statistics bank checker asserts.

The leakage delay steps through its addresses in order, so it sits on
``pvl_ram_stream``, whose 64 pairs of 154 bits take the seven smallest
macros (1,197 against 2,120 units of the placed footprint for the four
macros of two copies). The table gives 74 macros in each build, the number
that the synthesized netlist of each build holds (``make synth``, README,
Measured results).

Timing rules
------------

The design is built for 533.33 MHz (1.875 ns) at the ASAP7 slow corner, with
hold at the fast corner. Every unit that is laid out on its own meets both
(README, Unit layouts), and the full design has not been laid out. At the
slow corner a 16 x 16 multiply takes about 1.5 ns and a 32-bit add about
1.1 ns, so the RTL keeps to these rules:

* Every multiply of 16 x 16 bits or wider goes through ``pvl_mult``, which
  forms partial products in its first stage and sums them in the later
  ones. It splits both operands into a low and a high part, so the first
  stage holds four narrow partial products (about 8 x 8 to 12 x 12 bits).
  A two-stage instance adds the four parts in its second stage in one
  carry chain, which starts at the smaller low width, and the low widths
  are raised until that chain is at most 24 bits. A three-stage instance
  (``STAGES = 3``) adds the parts below the split in its second stage and
  the parts above it, with the carry, in its third, and narrows the low
  part of ``a`` where the second-stage sum would pass 24 bits (the clip
  unit's 28 x 18 splits ``a`` at 13 bits). Where a shape cannot
  keep these sums within 24 bits, or ``SPLIT_BOTH = 0`` is given, only the
  wider operand is split into two parts. Its two-stage form then widens the
  low part so that the second-stage sum is at most 24 bits, and its
  three-stage form splits that sum into registered halves with the carry
  between them. ``A_LOW_W`` fixes the low width of ``a`` (the FFT's twiddle
  products use 10). ``A_SIGNED`` and ``B_SIGNED`` set the sign of each
  operand and default to ``SIGNED``. With ``REGISTER_PRODUCT = 0`` the last
  sum is not registered, so the product comes a clock earlier and that sum
  falls in the stage that takes it. The SCO loop's gain products (ready two
  clocks after the error) and the reciprocal's Newton product (ready one
  clock after the error, rounded in the next stage) are built this way. An
  instance that no form can keep within 24 bits fails to elaborate.
* No adder, accumulator, counter or magnitude comparison has a carry chain
  longer than 24 bits in one stage. Longer sums are taken in registered
  halves. ``scripts/add_chain_audit.py`` lists every longer carry chain by
  source line, and ``make lint`` runs it on every RTL file of both builds
  and fails on any such chain. It also counts the result width of a product
  written with ``*`` as a chain, including each partial product inside
  ``pvl_mult``, and fails on one over 24 bits in any file. Each build is
  elaborated twice for this: flat, as the whole design is synthesized, and
  with the hierarchy kept, as a unit is synthesized on its own, where no
  constant is folded across modules and an output that the design leaves
  unread (the CORDIC's magnitude) is still built. A product written with
  ``*`` is one below 16 x 16 bits, and it is formed at the width that is
  kept, or modulo the width that is read (the pilot derotation's phase
  product is kept modulo 2^24).
* A pipeline stage added for timing never changes a value. Where it adds a
  clock, the clock is counted in the unit's latency and in the ``L_FIX``
  budget, which stays at 4096 clocks.
* Unit layouts take ``syn/pvl_unit.sdc``, which times every port against
  the clock pin of one flip-flop of the unit. A port stands for a register
  of the neighbouring unit on the same clock, except where the connection
  has logic on both sides, and there the two units share the period by the
  budgets of ``syn/pvl_port_splits.sdc``. Inputs and outputs carry both a
  minimum and a maximum delay, a driving cell and a load, and no path is
  false.

Builds
------

The DCO build uses subcarriers 1 to 511. The ACO build, chosen with
``ACO_BUILD = 1``, uses the odd subcarriers only, with the signal clipped at
zero and no bias, and drops the even bins, where the clipping noise falls.
Both builds share every module and differ only through the parameter, which
you set on ``pvl_top`` (0 by default). ``make lint`` and ``make synth`` take
both builds. The top-level testbenches are built for the ACO build with the
define ``ACO_BUILD=1`` and the unit testbenches with their own (verification
plan, Testbenches), and every test of the ACO build has ``aco`` in its name
(``dv/tests.list``).
