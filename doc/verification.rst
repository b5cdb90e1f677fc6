Pamplona-VLC verification plan
==============================

Pamplona-VLC is verified by self-checking SystemVerilog testbenches that
were written from the interface and datapath specifications, without
reference to the RTL bodies. Expected values come from a C reference model,
from an independent reference inside the testbench, or from the frame format
itself, and never from the design. Where a test and the RTL disagree, the
specification decides which one is fixed.

Testbenches
-----------

The hardest units have testbenches of their own under ``dv/unit``. The whole
block is tested at the top with two testbenches under ``dv/top``.

==========================  ===============================================================
Testbench                   Reference and scope
==========================  ===============================================================
``dv/unit/*/tb_*.sv``       one unit at its internal ports, against the datapath
                            specification (an in-testbench reference, a small C model
                            such as ``model_seq.c``, the reference model's bit-exact
                            path or vectors made with NumPy)
``dv/top/tb_top.sv``        ``pvl_top`` driven by the C reference model over DPI-C,
                            every LLR beat and report checked against the model
``dv/top/tb_reset.sv``      ``pvl_top`` without a model: resets, soft reset, disable,
                            commit rules and the register map seen through the top
==========================  ===============================================================

Both top-level testbenches build the DCO design by default and the ACO design
with ``+define+ACO_BUILD=1``. Unit testbenches pick the build with their own
define (``TB_ACO``, ``PVL_ACO``) or with ``-GACO_BUILD=1``.

Running the tests
-----------------

You run the whole suite with ``make test``, which calls the runner
``dv/run_tests.py``. To run a subset, give the runner a regular expression
on the test names::

    python3 dv/run_tests.py --filter '^top_reset'

The runner reads ``dv/tests.list``, one test a line: the test name, the
top module, the seed, then the sources. Sources are files, ``-f`` or ``-F``
file lists, defines, parameters (``-G``) and plusargs such as
``+test=top_regs``. Each test runs in ``build/test/NAME`` and leaves its
output in ``build/test/NAME/log``. A test passes only when the simulator
exits with 0 and the log has a line that begins with ``TEST PASSED``. The
simulator exits with 1 on any ``$error`` or failed assertion, so every
mismatch fails the test. Every testbench has a cycle watchdog and prints its
progress as it runs. ``--build-check`` elaborates each test first, which
tells a broken build apart from a failure.

Tests that run from a random initial state carry
``@random-init=MODULE:SEED`` in their line. Every register of the design then starts from a random value,
which shows any control state that is not reset.

A test that fails stays in the list. It is named in
``dv/known_issues.list`` with one or more patterns of its listed failure and
the reason, for example::

    top_timestamp_flat match="^\[\d+\] 2 of 100 frame starts outside 1/64 sample$" frame-start target missed: ...

Each pattern is a Python regular expression, searched for in the message of
an error line. An error line is a ``$error`` (every ``fail()`` of a
testbench) or a failed assertion, other than the testbench's closing
``TEST FAILED`` line. The runner reports a failing listed test as ``KNOWN``,
with the patterns that matched, only when the run ended on its own with
exactly one closing line and every error line matches one of the test's
patterns. Any other run of a listed test fails, and the runner prints the
reasons and the lines that matched no pattern. This includes a run with no
error line and one that ends in a ``$fatal`` (the watchdog among them), a
time-out, a build failure or a fault of the simulator or the C model. Write
the patterns for the statistical verdict and its figures alone, so that a
bit-exact, latency or completion check that fails in a listed test fails the
run. A failing line without a ``match=`` field is an error of the list, and
the runner then fails at once. A listed test that passes again is reported
as passing, and its line should be removed. ``make coverage`` judges a
listed test in the same way on Verilator's log, and a test that fails only
in Verilator is listed as ``coverage:NAME``.

Reference model
---------------

``dv/model/pvl_model.c`` is the transaction-level reference model. It has a
double-precision path and a bit-exact fixed-point path, and it contains the
optical channel (LED low-pass and nonlinearity, clipping at both rails,
ambient light with flicker and steps, shot and thermal noise, and SCO).
``tb_top`` imports its functions over DPI-C. A scenario sets the build,
channel, SNR, SCO and the frames (``pvl_model_set_frame``), builds the sample
stream with ``pvl_model_build`` and then takes one ADC sample per clock from
``pvl_model_next_adc``. The TIA has unity gain at code 8 and 16 codes an
octave, or the step in dB per code that ``pvl_model_set_tia`` sets, which can
also couple the front end by AC so that the idle level lies at mid-scale.
The testbench reports every gain strobe back with
``pvl_model_gain_apply`` and every shadow write with
``pvl_model_set_register``, and reads the expected LLR beats, report fields,
frame starts and latencies back from the model. A frame can carry a header
fault (``pvl_model_set_frame_header_error``): a wrong CRC, a field out of
range, a transmitter that stops after the training, or a frame that the
scenario arranges to miss its header deadline, which the model then expects
to report ``HDR_TIMEOUT``. ``pvl_model_set_frame_header_bits`` replaces
chosen header bits before the CRC is computed, and the build refuses a set
that contradicts the frame's fault (a good header must pass every field check
and announce the frame as it is sent, a field error must fail one).
``pvl_model_set_frame_cut`` sends a frame only up
to its header body, so that the next frame follows at once.
``pvl_model_set_frame_fraction`` places a frame's TRAIN1 body at a chosen
fraction of a receiver sample. ``pvl_model_set_cal_entry``
writes the model's shadow calibration table, and each commit records it with
``CAL_EN`` for the frames of the new epoch. The fixed-point chain gives each frame's LLRs, fine offset
(``pvl_model_fixed_fine``, and before its rounding ``pvl_model_fixed_fine_fit``),
fit rate (``pvl_model_fixed_fine_rate``), loop rate with the slip and insert
counts (``pvl_model_fixed_sco``) and statistics beats, and
``pvl_model_fine_rms`` gives the RMS of the fine offset that the fit's
variance predicts. The model states
for each unit whether its fixed-point path is bit-exact, and ``tb_top``
prints that summary at the end of each test. The Python scripts in ``dv/model``
(``check_fft.py``, ``check_chest.py``, ``check_bussgang.py`` and others)
cross-check the model's FFT, channel estimates and Bussgang figures with
NumPy and SciPy. ``check_leak.py`` drifts bodies of random-phase sources in
the time domain, applies the leakage kernel with the mirrored sources and
compares the mean residual per block with the model's residual at +100 and
-100 ppm in both builds, within 0.5 dB.
``check_preamble_fit.py`` (``make project-preamble``, not part of ``make
test``) runs the bit-exact chain over the frame-start target's channel set
with the three-symbol fit and with the short preamble as a fourth symbol,
and prints the share of stamps within 1/64 sample for each (see Short
preamble as a fourth symbol in the channel estimation section). It first
applies the integer steps of that fit, written out again in Python, to 20,000
sets of angles made for chosen delays, rates, BACKOFF values and loop weights
with added noise, and holds each fine offset within 0.6/64 sample of a
double-precision weighted fit of the same angles. It fails when one is not,
or when a frame gives no detection or no fit.

``tb_reset`` needs no model. It builds its own test frame from the frame
format of the interface specification (PN sequences, scrambled header with
CRC, BPSK data on every data subcarrier) and checks only what follows from the
specification alone: markers, counts, the hard decisions of a near-noiseless
frame, report status, frame count, boundary and timestamp, and the register
behaviour.

Assertions
----------

Handshakes, FIFOs and invariants carry concurrent assertions in bound
checkers under ``dv/sva``. Each checker file holds a ``bind`` to its module,
so a test turns the checker on by listing the file among its sources. The
top-level testbenches also assert the stream rules at the ports: a presented
beat is held until it is taken, ``m_gain_apply`` lasts one clock and the
gain code changes only with it, and every output is idle during reset and in
the first clock after it. ``top_reset`` and ``top_reset_aco`` list every
unit checker among their sources, so the unit invariants are also checked
with the whole datapath running.

A flush acts in the clock after the one in which it is sampled, so the
checkers judge the flush clock like any other, and a property is disabled by
a flush only where the flush cuts the window that it checks (the FFT's pilot
gap and data idle, the channel estimator's header prediction and mirror run,
the pilot tracker's spacing and lead, the SCO loop's held outputs and the
FIFO's held word). Further properties check what a flush must do: the FFT
ends its pass and lets no bin out before a new body (``a_flush_ends_pass``),
the DC bias, detection, equalizer and pilot tracker clear their pipelines and
outcomes (``a_flush_clears``), the demapper and the LLR buffer discard every
beat (``a_flush_discards``), the channel estimator abandons its passes
(``a_flush_abandons``), the SCO loop zeroes its outputs
(``a_restart_zero``), the sample buffer gives no output of a sample from
before the flush and resumes once refilled, and the LLR output owes at most
one abort beat and sends it next (``a_flush_abort_owed``,
``a_flush_one_abort``, ``a_flush_abort_next``), as the report stream does
for an open report (``a_flush_abort``). A whole run of ``dv/tests.list``
with these checkers passed every test but the listed known issues.

The clock of an LLR drop is asserted in every test that lists ``dv/sva.f``.
``a_drop_clock`` and ``a_drop_source`` in ``pvl_llr_out_checker`` place
``ev_llr_drop`` in the clock after the one in which the beat that found no
room would have been written, which is the drop clock of the interface
specification (Dropped frames). ``pvl_regs_checker`` asserts that
``IRQ_STATUS.LLR_DROP`` is set in the clock after ``ev_llr_drop`` and that
``irq`` is the OR of the enabled status bits of the clock before. The unit
tests of the register file do not list this checker.

``pvl_afe_front_checker`` recomputes the slot end of the last ``frame_end``
(datapath specification, AFE, Slot of a frame) and asserts that every strobe
issued with ``AGC_EN`` set ends its switch and settling before it. It also
asserts that the AGC receives a measurement only from an open frame window
whose ``frame_end`` has come, and at most once per ``frame_start``.

The RAM wrappers are checked in ``shared_ram``, which drives every wrapper
shape the units use against a behavioural model that returns the old word
on a read of the word written in the same clock. It drives
``pvl_ram_stream`` with the orders the units use: a delay line that reads
and writes one address in the same clock (the sample buffer), delay lines
whose writes trail their reads by one or two clocks (the FFT and detection),
and FIFO rings with random push and pop (the LLR buffer), each with a
restart every 1,000 to 4,000 clocks that presents random accesses in its
own clock and moves the write pointer to a random even address and the
delay line's read pointer to any address. It drives
``pvl_ram_banked`` with a write stream and a read stream that each step
through the addresses with random gaps, at a lag drawn for each block of
600 clocks (none, one word, half the depth or any, with a read gap where it
changes), after a fill that reads the word written one clock before. The checkers in
``dv/sva/pvl_ram_checker.sv`` assert that no one-port macro is read and
written in the same clock, that the stream wrapper's address rules hold
(each port steps by one address, from any address after reset or a
restart, and no read goes unjudged between restarts) and
that no port of the banked wrapper takes one bank in two clocks in a row and
no waiting write is lost. The channel
estimator's tests bind these checkers too. ``pvl_fft_checker`` asserts that
the reorder bank being read is never written, and the statistics bank
checker that no SNR memory is read and written in the same clock and that
every error sum written back is a normalized float with an exponent of at
most 25. The demapper checker holds every ``err_energy`` at or below 2^37.

The multiplier is checked in ``shared_mult``, which holds one instance of
``pvl_mult`` for every shape the design uses and for each form forced on
other shapes (one operand split, both split, last sum registered or not).
Each product is compared with the exact product after the latency of its
form, first for the 36 pairs of operand corners of each width (zero, one,
all ones, the top bit alone, all but the top bit, a mixed pattern) and then
for 4,000 random pairs. When a unit uses a new shape, you add it to the
table in ``dv/unit/shared/tb_mult.sv``.

Mutants
-------

Mutants are deliberate one-line faults that show whether the tests catch
real bugs. ``dv/mutants/draw_mutants.py`` draws RTL lines with ``shuf`` and
appends one row a line to ``dv/mutants/mutants.tsv`` (unit, kind, file,
line, old text, new text and the test that should catch it). Rows are only
appended, and a row leaves the table only when it does not build or its line
is gone. ``make mutants`` runs ``dv/mutants/run_mutants.py``, which applies
each row to a copy of the RTL under ``build/mutants`` and runs its test. A
mutant is killed when that test fails. Only the units named in
``dv/mutants/enabled_units.list`` are run, because a unit joins when its own
tests first pass.

The table holds 107 rows, 55 of them from control logic. The first draw
took 30 rows from the whole RTL, and each later draw (M37 to M56, M58 to
M77, M78 to M97, M98 and M99, M100 and M101, M102 to M104, M105, M106 to
M109, M110 to M115) took its rows from the RTL lines that had changed since
the draw before. Every draw but that of M106 to M109 was committed before
its first run. Those four rows ran once on their own before they were
committed. Rows M31 to M36 were written by hand for
the header descrambling, the header deadline, the candidate-drop count,
held LUT window reads and the calibration commit. ``dv/mutants/README.rst``
gives each draw's command, the rows that left the table and why, and the
runs of each draw's rows. A row that survives is killed by a new check of
its unit's tests or proved equivalent by ``dv/mutants/prove_equivalent.py``,
with eqy at the module of the changed line (the modules below it read as
black boxes on both sides, their inputs still compared) or, for a fault
that changes only a state never reached from reset, by an induction in
Yosys with the signals it leaves unmatched and a check from reset. Every
proof runs again in each ``make mutants``, and a real fault of the same
module fails each one (M24 for eqy, M81 and M103 for the inductions).

The 107 rows stand at 99 killed, 7 proved equivalent (M17, M41, M51, M54,
M94, M98 and M104) and 1 waived (M16, with its reason in the table).

Formal proofs
-------------

SymbiYosys proves at small sizes the properties that simulation reaches
least easily. ``make formal`` runs every task of every ``.sby`` file under
``formal/`` through ``formal/run_formal.py``, ``$(JOBS)`` at a time, and
prints one line per proof with PASS, FAIL or KNOWN and its time. Each file has one
harness (``formal/*.sv``) that instantiates the unit, drives its inputs
freely within the interface rules (``assume``) and checks the property with
immediate assertions. The sequencer and drain harnesses share the header
decoder cut in ``formal/hdr_cut.sv``. A proof fails the target when it ends with a
counterexample, an error, an undecided result or its time limit (900 s, and
300 s for ``llr_order_write``, ``llr_order_read`` and ``seq_order``). A
failing proof that the known-issues list names (``formal:NAME``, with
patterns as for a test) is printed as KNOWN with its reason and does not
fail the target only when it ended with a counterexample and every assertion
that its counterexamples break (the ``failed assertion`` lines of the log,
the induction trace left out) matches one of its patterns. It is never
counted as a pass. The target
fails at once when ``sby``,
``yosys``, ``yosys-abc``, ``yosys-smtbmc`` or ``yices-smt2`` is missing. The work folder and log of
each proof are ``build/formal/NAME`` and ``build/formal/NAME.log``.

Every proof is unbounded. Most run ``abc pdr``; ``apb_epoch`` (depth 2),
``llr_order_write`` (depth 3), ``seq_bound``, ``seq_gap``, ``seq_order``,
``llr_order_read`` and ``resampler_prove`` (depth 4) run k-induction
with ``smtbmc yices``, with helper assertions that make the property
inductive: for the resampler, the sample count against the body position and
the remaining CP, and each stage of the followed symbol starts against the
unit's own delay line; for the sequencer, the watched frame against the deadline pipeline,
the end hold and the gap unit's record of the frame in flight, and for the
deadline order the records in use, each waiting record's deadline against its
boundary, the newest waiting record against the candidate check's span and the
candidates in the check against their spacing. The LLR order proofs tie the
marks to the unit's state. On the write side, the filled bytes of the packing
ring run from the read slot to the write pointer, end markers sit only on
complete slots, and each mark not yet written sits in one filled, kept byte
of the ring, A ahead of B, while no other kept byte holds a mark. On the read
side, the buffer level and the queue count match their pointers, the stream
RAM's waiting even word and held odd word match the word last written there,
and over the beats held (output register, read queue, RAM read in flight, RAM
words from the read address, oldest first) each mark sits at most once,
exactly once while written and not yet taken, with A ahead of B. The
harnesses use these techniques:

* Small sizes where the unit has a parameter: a 4-word FIFO, an 8-word
  stream RAM, a 4-word two-copy RAM (``FLOP_LIMIT_BITS`` set to 0, so the
  two-copy form of ``pvl_ram_1r1w`` is taken without macros) and a 6-beat
  LLR buffer (``DEPTH``), which, like the 640-beat buffer, is not a power of
  two. The LLR order proofs take a 4-beat buffer, the smallest that the pair
  words of the stream RAM allow (an even depth with at least two pairs).
* Data independence: two marked values A and B enter once each, A first,
  and no other word carries either mark. The proof asserts that each mark
  leaves at most once, never before it entered, A before B, and that both
  have left when the unit is empty. For the RAMs one watched address, chosen
  by an unset register, stands for every address. The LLR order proofs judge
  the two low bits of each LLR only. ``llr_order_write`` ties the other bits
  to zero and gives the symbol numbers one bit, which still gives every
  final-symbol decision.
* Arithmetic cut out where it cannot steer the property: the header decoder
  in the sequencer and drain proofs, the logarithm and the bank RAMs in the
  statistics proofs and the interpolator datapath in the resampler proof are replaced in
  the harness by modules whose outputs are free inputs (the interpolator
  keeps its 16-clock valid pipeline). A free output covers every value the
  real block can give, so the cut can hide no counterexample, but it can
  give false ones, which the harness then excludes by the rule named below.
* Blocks cut out the same way where they only pace the property: the LLR
  release entries in both LLR order proofs, so an entry may fall due and the
  entries may run full at any time, and the packing ring in
  ``llr_order_read``, which then takes any sequence of beats.

=====================  =====================  ===========================================================
Proof                  Module, size           Property and assumptions
=====================  =====================  ===========================================================
``fifo_ram_fifo``      ``pvl_sync_fifo``,     words leave in order, none lost or doubled (two marks), and
                       4 x 2 bits             a presented word is held unchanged until taken. Free push,
                                              pop and flush; marks that a flush discards are not followed,
                                              and a word taken in the flush clock is judged
``fifo_ram_stream``    ``pvl_ram_stream``,    a read returns the word last written at its address since the
                       8 x 2 bits             last reset or restart (the old word on a write in the same
                                              clock) and holds it until the next read, and the macro port
                                              takes one access a clock with the pending pair free when a
                                              pair ends. Free ``restart``; assumes each port steps through
                                              the addresses one by one from any start after reset or a
                                              restart, with no relation between the ports
``fifo_ram_ram_1r1w``  ``pvl_ram_1r1w``,      the same read rule for free addresses, and no copy is read
                       4 x 2 bits, two        and written in one clock
                       copies
``fifo_ram_banked``    ``pvl_ram_banked``,    no waiting write is lost, and the read rule of
                       8 x 2 bits             ``fifo_ram_stream``. Assumes that neither port takes one bank
                                              in two clocks in a row, the rule that the checker asserts at
                                              the channel estimator's two instances; free addresses
                                              otherwise. Without either half of that assumption the
                                              proof fails at step 3
``apb_dco``,           ``pvl_regs``, full     a register access completes in its first access clock, a
``apb_aco``            size, each build       window access by its second, and a LUT read one clock later
                                              for each clock in which ``lut_ready`` held it. Assumes the
                                              APB4 requester rules (setup then access, request held while
                                              waiting, also across a reset); the first clock after reset
                                              is exempt, as the interface specification allows
``apb_epoch``          ``pvl_regs``, DCO      the epoch swaps only in the clock after a commit taken by the
                                              AFE, a flush or a disabled receiver, never a second time
                                              before ``commit_drained`` (or a flush or disable) ends the
                                              first, the old configuration, TIA table and calibration
                                              table after a swap are the new ones before it, and none of
                                              the six changes without a swap
``afe_epoch``          ``pvl_afe_front``,     every accepted sample leaves the AFE output five clocks
                       DCO                    later and the detection output two clocks after that, each
                                              tagged with the configuration epoch of its acceptance
                                              clock, or the new epoch on the sample that takes a commit,
                                              and a commit is taken only on an accepted sample in a gap.
                                              All inputs are free
``seq_own``            ``pvl_seq``, header    a record opens only when free, is released once by the frame
                       decoder cut out        that opened it, and keeps that frame's boundary up to its
                                              report, which carries it. Assumes a decision only for the
                                              record that waits for its header, outside a flush and an
                                              abort, with one result; the AFE index counts the samples;
                                              a candidate boundary lies less than 2^14 samples behind the
                                              current sample and candidates come at least three clocks apart
``seq_bound``          as ``seq_own``         a frame that waits for its header ends (timeout recorded)
                                              within two clocks of the sample at B + 9216 once it is the
                                              oldest frame waiting for a header, and a frame ends within 33
                                              clocks of its last data symbol. Same assumptions
``seq_gap``            as ``seq_own``         the gap stays closed while a candidate is checked and while
                                              the newest frame is in flight at the ADC, up to the sample at
                                              its end index, unless its header fails, it is dropped or
                                              flushed, so no commit (and no epoch swap) is taken inside a
                                              frame. Assumes also that the receiver is disabled only
                                              together with a flush
``seq_order``          as ``seq_own``         of two frames that wait for their headers, the younger
                                              one's deadline sample lies at least 4,288 samples (the end
                                              of the header body) after the older one's, in the signed
                                              modular sense of the deadline comparison, so the oldest
                                              waiting frame reaches its deadline first. Same assumptions
``drain_owed``         ``pvl_regs`` and       a ``commit_drained`` pulse ends an owed drain (a commit
                       ``pvl_seq``, DCO,      taken with the receiver enabled outside a flush, with no
                       header decoder cut     flush, disable or pulse since) or comes within two clocks
                       out                    of a flush. Assumes the APB4 requester rules, the decoder
                                              rules of ``seq_own`` and that the AFE takes a pending
                                              commit only at a sample in the sequencer's gap; every
                                              other input of both units is free
``drain_pending``      as ``drain_owed``      ``COMMIT_PENDING`` clears outside a flush clock only when
                                              no record open in the clock of the epoch swap, or opened
                                              in it, is still open, a ``lin_valid`` sample of the new
                                              epoch has come since the swap, and ``llr_idle`` and
                                              ``rpt_idle`` were high in the clock before the pulse.
                                              Same assumptions
``stats_dco``,         ``pvl_stats_report``,  a bank is claimed only when no frame and no report owns it,
``stats_aco``          log and bank RAMs cut  scrubbed only then, and read for a report only while that
                       out, each build        report owns it; a report gives up its bank only when its last
                                              beat is taken, it is discarded or flushed. A scrub may end at
                                              any time while it is requested; the other inputs are free
``llr_hold``           ``pvl_llr_out``,       a presented beat stays, unchanged, until it is taken
                       6-beat buffer
``llr_drop``           as ``llr_hold``        no data or header beat enters the buffer while an abort beat
                                              is owed, and every abort beat carries ``tlast``
``llr_abort_count``    as ``llr_hold``        a drop, or a new header while a frame is open, leaves an
                                              abort beat owed
``llr_order_write``    ``pvl_llr_out``,       two marked LLRs (A, then B in a later lane or group) reach
                       4-beat buffer,         the buffer's data beats in order, each once and only after
                       release entries cut    it came, B never after a flush, drop or new header that
                       out                    came after A, and both are written once the ring is empty
                                              and the frame closed, unless one of these cut the frame
                                              short. Group sizes and times are free within the symbol
                                              rule
``llr_order_read``     ``pvl_llr_out``,       two marked LLRs in the beats written to the buffer (A, then
                       4-beat buffer,         B in a later lane or beat, with no flush between) leave on
                       release entries and    taken data beats in order, each once and only after it was
                       packing ring cut out   written, and both have left once the buffer is empty,
                                              unless a flush discarded them
``resampler_prove``    ``pvl_resampler``,     a body takes 1,024 input samples, the next symbol of a frame
                       interpolator cut out   starts 1,024 + 64 input samples after the one before, one
                                              more with a commanded slip and one fewer with a commanded
                                              insert, and the first output sample of every symbol, with
                                              its slip or insert event, leaves exactly 18 clocks after the
                                              symbol's first input sample. The AFE index and all frame,
                                              header, SCO and configuration inputs are free
=====================  =====================  ===========================================================

The LLR proofs assume the demapper rules of the datapath specification: at
most ten LLRs a group and 40 in any five clocks, and symbols that start with
``s_first`` and end with ``s_last``. ``llr_hold`` also
assumes that no group arrives within 32 clocks of ``hdr_done``, because the
first data symbol of a frame follows its header symbol by a whole symbol.
``llr_drop``, ``llr_abort_count`` and the two order proofs take the unit's own rule instead, which
takes groups from the clock after ``hdr_done``. The order proofs also drop
the rule of 40 LLRs in five clocks, so a group may come in every clock and a
ring overrun, which drops the frame, is among the cases they cover. The frame-control inputs
(``hdr_done``, ``hdr_ok``, ``flush``, ``cycle_count``, the stream's
``tready``) are otherwise free.

The two LLR order proofs split the unit at the write port of its buffer.
``llr_order_write`` runs the packing ring and the whole unit and judges the
beats as they are written. ``llr_order_read`` takes the written beats from a
free packing ring, so it covers every beat sequence the ring can give, and
judges them on the stream. Together they give the order that the interface
specification asks for: within a frame that no flush or drop cut short, LLRs
leave in order, none lost or doubled. A mark that a flush, a drop or a new
header discards is not followed further, as that specification allows.

What the proofs do not cover: the 1,024 output samples of a symbol, which
``a_output_count`` checks in simulation; the sizes used on the chip (640 LLR
beats, 2,048-word stream RAMs, macros behind the RAM wrappers), whose control
logic is the same at the small size but whose address arithmetic is only
simulated; the datapath values that were cut out; how long the datapath
holds a LUT window read; and the propagation of the epoch tag past the AFE
front through the later units to the streams, which is checked only in simulation by
the top-level tests. The epoch property is proved at its source and at the
outputs of the AFE front: the register file swaps only at a commit taken at
a gap sample, a flush or a disabled receiver, the sequencer keeps the gap
closed for the whole frame, and the AFE front tags each sample with the
epoch of its acceptance clock. The header deadline
bound of ``seq_bound`` holds once a frame is the oldest one waiting for its
header, and ``seq_order`` proves that the deadline of a younger waiting frame
lies at least 4,288 samples after it. The AFE index advances by at most one
sample a clock, so the oldest waiting frame times out long before the index
reaches the next deadline, and the next frame is then the oldest.
The drain proofs take ``lin_valid``, ``lin_epoch``, ``llr_idle`` and
``rpt_idle`` as free inputs. They prove the drain rule of the sequencer and
the register file, but not that the sample buffer, the LED LUT, the LLR
output and the report unit give these signals rightly, which only the
top-level tests check.

The last run of the proofs, ``python3 formal/run_formal.py --jobs 8``
within ``make ci`` (``.ci/run`` in a clean clone of commit a5270a1), passed
all 22 in 121 s: the FIFO and RAM proofs, ``afe_epoch``, ``apb_dco``,
``apb_aco``, ``resampler_prove``, ``seq_own``, ``seq_gap``, ``drain_owed``,
``drain_pending`` and both statistics proofs in under 7 s each,
``llr_abort_count`` and ``llr_hold`` in 14 s and 16 s, ``llr_order_read``,
``llr_order_write``, ``seq_bound`` and ``seq_order`` in 25 s, 43 s, 51 s
and 58 s, ``llr_drop`` in 82 s and ``apb_epoch`` in 121 s.

A run of ``python3 formal/run_formal.py --filter fifo_ram --jobs 2`` on the
stream wrapper with its restart passed all four FIFO and RAM proofs,
``fifo_ram_banked`` included, in 6 s together. With the stream wrapper's
ports not ignored in a restart clock, ``fifo_ram_stream`` fails at
step 2. The LLR proofs, whose unit connects ``flush`` to the restart of
its buffer, passed in a run with ``--filter 'llr_(hold|drop|abort_count)'``,
``llr_drop`` in 130 s. These two runs took only the proofs that their
filters name.

A run of ``python3 formal/run_formal.py --filter '^(seq|drain)' --jobs 4``,
with the header decoder cut in its own file, passed all six proofs in 46 s,
``drain_owed`` in 6 s and ``drain_pending`` in 5 s with ``abc pdr``, so both
are unbounded and cover every frame phase, disable, soft reset and flush
that the inputs can give. That run took no other proof. Two faults planted
in a copy of ``pvl_seq_gap`` outside the repository show that the drain
proofs fail on a broken drain. With a drain started also for a commit taken while the
receiver was disabled, ``drain_owed`` fails at step 7, and ``drain_pending``
fails at step 8: the drain left open ends at a new sample in the clock in
which the AFE takes the next commit, and ``COMMIT_PENDING`` clears with a
frame accepted before that take still open. With an epoch change up to three
clocks after a flush drained at once, ``drain_pending`` fails at step 10 on a
commit written in the APB access right after a soft reset, which clears
before any sample of the new epoch has come. ``drain_owed`` passes on that
fault, because the pulse ends an owed drain. Without the gap rule on the
AFE's take, ``drain_pending`` fails at step 11 with a frame accepted in the
clock of the swap, which the sequencer's drain does not wait for. Copies of
the harness whose assertions forbid an owed pulse away from a flush, or a
clear that waited for an open record and for a new sample, fail at step 9
and step 14, so both events are reachable and neither proof is vacuous.

Each property is also written as a concurrent assertion in the bound
checker of its unit, so the existing tests check it in simulation:
``a_order`` and ``a_scoreboard_level`` in ``pvl_fifo_checker``,
``a_read_order`` in both RAM checkers (the stream checker judges every read
of a word written since the last reset or restart), ``a_no_write_lost``,
``a_write_banks_alternate`` and ``a_read_banks_alternate`` in
``pvl_ram_banked_checker``,
``a_register_no_wait``, ``a_window_one_wait``, ``a_epoch_swap_cause``,
``a_epoch_swap_drained`` and ``a_epoch_config_kept`` in
``pvl_apb_checker``, ``a_open_free``, ``a_release_once``,
``a_deadline_bound``, ``a_deadline_order``, ``a_last_symbol_bound`` and
``a_gap_closed`` and ``a_drained_owed`` in ``pvl_seq_checker``, ``a_read_not_scrubbed`` and ``a_read_not_collecting``
in ``pvl_stats_bank_checker``, ``a_level_count``,
``a_header_outside_frame``, ``a_dropped_frame_aborts``, ``a_ring_order``,
``a_ring_drained``, ``a_beat_order`` and ``a_beats_drained`` in
``pvl_llr_out_checker`` (with ``a_abort_count``, ``a_abort_first`` and
``a_header_first`` for the drop rules), ``a_span_matches_events`` in
``pvl_resampler_checker``, and the epoch of the acceptance clock in
``pvl_afe_front_checker``. The clear rule of ``drain_pending`` spans the
register file and the sequencer and has no concurrent assertion of its own.
In simulation the LLR order is checked for every LLR and every beat, against
a scoreboard of the LLRs in the packing ring and of the beats in the buffer,
rather than for two marks.

Gate-level simulation and equivalence
-------------------------------------

The synthesized netlist of a unit is checked one unit at a time, outside
continuous integration. Run a unit test on the gate netlist with::

    make netlist-sim UNIT=pvl_sco TEST=sco_loop

The target synthesizes the unit as ``make synth-unit`` does and runs the test
of ``dv/tests.list`` with the netlist in place of the RTL files of the test.
The cells run from the untimed ASAP7 models of the flow's platform, every
flip-flop starts unknown, and the RAM macros keep their models in
``dv/ram_models``. The test passes as it does in ``make test``, with the same
testbench, the same bound checkers and its ``TEST PASSED`` line. Prove the
same netlist equal to the RTL of the unit with::

    make equiv UNIT=pvl_sco

The memory macros are compared at their pins. Only a proof passes, and a
time-out or an open result fails. For a parameter of the unit, such as the
ACO build, add ``UNIT_PARAM=ACO_BUILD=1`` to both targets. A testbench that
sets the parameter must get the same value, or the run stops.
``tools/README.rst`` describes both scripts and the logs under
``build/netlist`` and ``build/equiv``.

The bound checkers read registers and nets inside the unit. A register is
rebuilt from its flip-flops in a copy of the netlist, from the low index of
its declaration up (detection's ``check_valid_reg`` is ``[4:1]``). A net
that synthesis would take apart is kept by a second synthesis with those
nets marked. Where synthesis drops a net even so, and the instance that
drives it writes it as plain logic of its own nets, those nets are kept
and the net is rebuilt from them in the copy (the LLR output's ``pack_overflow``, from the two terms of
``m_overflow`` in ``pvl_llr_pack``). A net that the RTL writes as a select
of a port is taken from that port (the sequencer's ``dm_id``). Where a
checker reads a register whole and synthesis has merged some of its bits
into other registers (the sequencer's ``rec_deadline_reg``), the second
synthesis keeps every constant and equal register.

A checker that is bound to a module inside the unit, such as the RAM wrapper
checkers and the statistics bank checker, needs that module in the netlist.
The second synthesis therefore keeps every such module as a module of its
own, with the ports of the RTL, at every place where the unit instantiates
it. The checker is bound to each form of the module that synthesis writes,
with the parameters of its places, and a place that the netlist does not hold
fails the run. The RAM wrapper checkers thus run on the unit netlists of the
sample buffer, detection, FFT, AFE front, LLR output, statistics and channel
estimator. A tap that lies inside such a kept module (the estimator's
``u_pass.u_leak.mirror_count_reg``) is added to the taps of that module, and
one that names a port of it (``u_pass.m_done``) is read through the port.

The banked RAM checker does not read the wrapper's own ``write_lost`` net,
which drives nothing and is therefore removed by synthesis. It rebuilds the
flag from the wrapper's ports and its pending register (``pending_valid_reg``
and ``pending_addr_reg``), which every netlist keeps, with the same
expression as the RTL. A copy of the wrapper whose pending write never drains
under a read of the other bank makes ``a_no_write_lost`` fail in
``shared_ram``.

Each netlist of such a second synthesis is proved equal to the RTL by itself,
with the ``make equiv ... KEEP="..." HIER="..."`` line that ``make
netlist-sim`` prints (with ``KEEP_REGISTERS=1`` where registers were kept), and the netlist of the layout is proved equal to the
same RTL (``make equiv ROUTED=1``). The simulation therefore runs on a
netlist that is equal to the layout's through the RTL, not on the layout's
netlist itself.

A testbench that writes a register inside the unit (``tb_regs`` preloads
the event counters near their carry and saturation) runs from a copy in
which each write feeds the value to the D pins of the register's flip-flops
until the next clock edge has taken it. The write therefore takes effect one
edge later than in the RTL run, which gives the same result because the
counters hold their value on that edge, and the copy fails the run if the
flip-flops do not hold the written value afterwards.

The netlist copy also counts the register bits that are still unknown when
the first reset ends and names their registers in the log (``netlist census``
lines). An output whose name ends in ``valid`` must be known from the first
reset clock on, and the run fails if it is not.

Every proof passed with registers free (synthesis removes and merges
registers, so they are not paired one to one) and with each x of the RTL
free, so the netlist agrees whatever value an x of the RTL would take.

The table gives the results measured with ``make netlist-sim UNIT=UNIT
TEST=TEST JOBS=2``, with ``UNIT_PARAM=ACO_BUILD=0`` or ``1`` where the build
column names one, and the ``make equiv`` line that the simulation printed.
Each row names the RTL commit it ran on. The rows of commit 0bb32fb ran on
the release's RTL. The unit files of the sequencer, LED table, LLR output,
register file and channel estimator rows are the same in their commits as
in the release, and so are those of detection except for
``rtl/pvl_detect.v``. In the rows of commits 2fe60a7 and 724c4fe only
``rtl/pvl_defs.vh`` differs. The release adds the VERSION register macros,
which these units do not read, and against 2fe60a7 it also widens the
configuration bus from 272 to 276 bits for the track depth field. The
configuration ports of the SCO loop, DC bias and resampler are therefore
four bits wider in the release, and these units do not read the new bits.
The detection rows ran on commit 31c7f8a, whose ``rtl/pvl_detect.v`` differs
from the release's only in loading the peak spacing register from the wire
that computes its next value. The rows of commit
2fe60a7 were partly run on commit 48b0a3e, whose files of those units are
the same. The register file rows simulate the netlist of ``make synth-unit``
itself and take the proof of ``make equiv`` without ``ROUTED``, which proves
that netlist equal to the RTL.
The proof column names the proof of the netlist that was simulated: the
``make equiv`` line for a second synthesis, or the proof of the unit layout
(``make equiv ROUTED=1``, which also pairs the layout's registers with those
of the synthesis netlist) where the run took the netlist of ``make
synth-unit`` itself. Run times are wall-clock seconds on the shared machine,
first the simulation and then the proof with its synthesis.

=================  =====  =====================  =======  ==========  ===========  ============
Unit               Build  Test                   RTL      Netlist     Proof        Run time (s)
                                                 commit   simulation
=================  =====  =====================  =======  ==========  ===========  ============
pvl_sco            \-     sco_loop               2fe60a7  passed      proved       4; 11
pvl_dc_bias        \-     dc_bias_random         2fe60a7  passed      layout       2
pvl_dc_bias        \-     dc_bias_gapfree        2fe60a7  passed      layout       1
pvl_dc_bias        \-     dc_bias_random_init    2fe60a7  passed      layout       172
pvl_demapper       0      demapper_dco           0bb32fb  passed      proved       42; 45
pvl_demapper       1      demapper_aco           0bb32fb  passed      proved       43; 42
pvl_resampler      \-     resampler_frames       2fe60a7  passed      proved       108; 50
pvl_resampler      \-     resampler_gaps         2fe60a7  passed      proved       96; 44
pvl_fft            \-     fft_random             2fe60a7  passed      proved       73; 141
pvl_detect         0      detect_frames          31c7f8a  passed      proved       83; 20
pvl_detect         1      detect_aco             31c7f8a  passed      proved       32; 20
pvl_equalizer      0      equalizer_dco          724c4fe  passed      proved       244; 672
pvl_equalizer      1      equalizer_aco          724c4fe  passed      proved       117; 187
pvl_seq            0      seq_directed           11ffb15  passed      proved       4; 19
pvl_seq            1      seq_aco                11ffb15  passed      proved       3; 27
pvl_led_lut        \-     lut_random             7a25a30  passed      proved       2; 4
pvl_stats_report   0      stats_report_directed  0bb32fb  passed      proved       13; 22
pvl_stats_report   1      stats_report_aco       0bb32fb  passed      proved       13; 24
pvl_afe_front      0      afe_front_random       0bb32fb  passed      proved       80; 28
pvl_sample_buffer  \-     sample_buffer_random   2fe60a7  passed      proved       5; 9
pvl_llr_out        \-     llr_out_directed       7a25a30  passed      proved       2; 9
pvl_llr_out        \-     llr_out_seed2          7a25a30  passed      proved       2; 9
pvl_regs           0      regs_dco_seed2         33e994e  passed      proved       5; 34
pvl_regs           1      regs_directed          33e994e  passed      proved       3; 30
pvl_chest          0      chest_dco              07c9375  passed      proved       514; 768
pvl_chest          1      chest_aco              07c9375  passed      proved       427; 620
=================  =====  =====================  =======  ==========  ===========  ============

Every passing run ended with ``TEST PASSED`` and exit 0, with the RAM wrapper
checkers bound at every place of a wrapper in the unit: one in the sample
buffer, LLR output and AFE front, two in the FFT, three in detection, and
two bank RAMs with the statistics bank checker in the statistics unit. The
LLR output's directed test reaches its overflow drop and its release tags
that have passed or wrapped on the netlist, and the register file's tests
reach the counter carry and saturation through the preloads described
above. The channel estimator keeps seven places:
the two banked RAMs of the training symbols (``u_y1_ram``, ``u_y2_ram``), the
channel and noise RAMs of the forward path (``pvl_ram_1r1w``), the stream RAM
of the pass and the pass and leak correction modules, whose own checkers
bind there.

The channel estimator's runs print the same log as their RTL runs, every
frame, gain, slope, fine offset and latency line included, from unknown
flip-flops. The census finds 12,104 of 14,883 register bits unknown after
the reset in each build, in products, rotations, sums and pipelines, and no
register whose name holds valid, count, state, epoch, bank, tag, flag,
pending, busy or done. Two taps needed care. The DCO build ties
``smooth_advance`` to one through a choice on ``ACO_BUILD``, so the copy
declares it with that value. The low bits of ``clip_tag_reg``, which the
testbench reads whole after reset, drive nothing, so a third synthesis keeps
them by their net as well as with ``KEEP_REGISTERS=1``. The proofs of the
two netlists took 768 s (DCO) and 620 s (ACO).

The copy tables (``live_reg``) of the two-copy RAM wrapper ``pvl_ram_1r1w``
are reset, and so is the channel estimator's own start-up state. In the RTL
an unknown table bit selects copy 0, but in the gates it makes the copy
enables unknown, so the tables must be reset for a netlist run from unknown
flip-flops to read known data.
``chest_dco_random_init5``, ``chest_dco_random_init7``,
``chest_dco_random_init8`` and ``chest_aco_random_init9`` start every
register of the estimator from random values (``@random-init=pvl_chest:N``)
and pass on the RTL. The testbench ignores the outputs while reset is
asserted, because they hold their start-up values then.

No ``valid`` output was unknown after the reset in any run. The reset leaves
mostly datapath registers unknown (products, sums, pipelines and data
outputs), but also some whose names suggest control state, which
``dv/known_issues.list`` names. An RTL run of ``lut_random`` shows the same
registers of the LED table unknown after the reset.

The routed netlist of every unit layout of ``make pnr`` is proved with
``make equiv-pnr`` (or ``make equiv UNIT=UNIT ROUTED=1`` for one layout) in
two steps. The first proves it equal to the RTL as above, with free
registers. The second proves it equal to the synthesis netlist that it was
laid out from, with ``registers: paired``, so the layout added buffers and
resized cells but kept every register. The results are in the unit layout
table of the README.

The channel estimator is the exception. The direct proof of its routed
netlist (layout of commit 2fe60a7) was not decided within the 1,800 s budget.
On the DCO layout of commit 07c9375, a 600 s run that lists the open goals
of the proof (the job of ``make equiv`` with ``ROUTED=1``) proved 260,197 of
the 261,391 goals of the last guided step, from the stages to the routed
netlist. It left open the pins of the RAM macros (chip enable, write enable,
address and write data) and the registers of the layout that the step could
not pair with the stages (``channel_ready_reg``, ``data_count_reg``,
``fine_frame`` and ``frame_id_reg`` among them). The stages that guide the
search describe the synthesis netlist, not the buffers and resized cells
that layout adds, and the proof of the synthesis netlist itself is decided
in about 8 minutes. Its layouts are therefore proved with
``make equiv UNIT=pvl_chest ROUTED=1 VIA_SYNTHESIS=1``. This proves the
synthesis netlist that the layout was made from against the RTL with free
registers, after checking that the synthesis with stages writes exactly that
netlist, and then the routed netlist against it register by register. The
two proofs together make the same claim for the routed netlist as the
direct proof. Both layouts of the RTL of commit 07c9375 are proved this way,
in 754 s (DCO) and 799 s (ACO).

The synthesized netlist of ``pvl_top`` runs ``top_clean_mod2`` (DCO) and
``top_clean_mod2_aco`` (ACO) with ``make top-netlist-sim``, from unknown
flip-flops and without the random start of the RTL tests. The checkers on
the ports of ``pvl_top`` and of ``pvl_regs`` run there, together with
``pvl_top_known_checker``, which fails the run when a control output of the
top is unknown on a clock after the first reset. The checkers of the units
and of the RAM wrappers cannot be bound to the netlist of ``make synth``,
which flattens each unit, so in these runs the RAM wrappers are checked only
through the frame comparison against the model. Their checkers run on the
unit netlists above. The
epoch assertion of ``pvl_apb_checker`` judges only known configuration
values, because the configuration holds unknown data until the first
commit loads it. On the RTL of commit 181d14b, which is the release's, both
runs pass with the same frame results as the RTL run and no control output
unknown after the reset, in 122 s (DCO) and 127 s (ACO) of simulation. The full netlist
has not been proved equal to the RTL, no routed netlist has been simulated,
and no simulation with timing has been run.

Start-up state
--------------

The census of ``make netlist-sim`` lists the registers that are still
unknown after the reset. Every register that it named as control state has
a synchronous reset: bank and read selects, epoch pipelines, step and scan
counts, and frame, peak and gate flags. A census run for
``resampler_frames``, ``lut_random``, ``demapper_dco``,
``stats_report_directed``, ``afe_front_random``, ``detect_frames``,
``equalizer_dco`` and ``fft_random`` names none of them. The registers
that are unknown after the reset, and those that carry control-like names,
are listed in ``dv/known_issues.list``.

The registers with control-like names that a second census found unknown
are reset too. These are the FFT's position sidebands, tag queue,
pass tag and read-half selects, the detector's first-peak registers, input
epochs and energy-zero flags, the equalizer's zero-channel pipeline and the
clip unit's job and training registers, the AFE epoch sidebands, the AGC's
decision count and the guard engine's group limits, flags and step
registers, and the statistics bank pipeline and the report's beat
sidebands. A search of the RTL for unreset registers whose names hold
valid, count, state, epoch, bank, tag, flag or pending gave the tag, flag
and epoch sidebands of the channel estimator, smoother, CORDIC, reciprocal,
DC bias, demapper input, LLR packer, stream RAM, resampler and sample
buffer, which are reset as well. Data registers that are loaded before
anything reads them are not reset.

The last census, for ``fft_random``, ``detect_frames``,
``equalizer_dco``, ``afe_front_random``, ``resampler_frames``,
``demapper_dco`` and ``stats_report_directed``, names none of the
registers above. The registers with control-like names that it finds
unknown travel with a sample, bin or table entry and are read only with
it, and ``dv/known_issues.list`` lists them. The reset of the FFT split's
side pipeline and of the equalizer's bin metadata pipeline is not covered
by that census.

The FFT and resampler testbenches check, from the first reset clock edge
on, that their position, tag, half-select and flag sidebands hold zero. ``fft_random_init`` and ``resampler_random_init`` start
every register from a random value, so there the check shows that the reset
reaches those registers. The mutants that reset ``mirror_half_reg`` and
``last_delay_reg`` to one (M50, M38) fail it.

Each unit test below starts every register of its unit from random values
(``@random-init=MODULE:SEED`` in ``dv/tests.list``). The testbenches check
outputs from the first reset clock on, because a synchronous reset cannot
define them earlier. Note that these tests also pass on RTL without
these resets, so the census, not these tests, shows that the reset reaches
the registers.

========================  ================  ======
Test                      Unit              Result
========================  ================  ======
equalizer_random_init     pvl_equalizer     passed
demapper_random_init      pvl_demapper      passed
detect_random_init        pvl_detect        passed
resampler_random_init     pvl_resampler     passed
lut_random_init           pvl_led_lut       passed
afe_front_random_init     pvl_afe_front     passed
stats_report_random_init  pvl_stats_report  passed
========================  ================  ======

Frame-control unit tests
------------------------

``seq_directed``, ``seq_seed2`` and ``seq_aco`` send every header through the
scrambling sequence of ``model_seq.c``, which is written from the PN
generator of the interface specification, so every decoded header also
checks the descrambling. The header deadline is checked to the clock: a
record with no header times out two clocks after the AFE presents sample
B + 9216, with ``ev_hdr_err``, ``frame_end`` at B + 4288 and a report with
HDR_TIMEOUT 34 clocks later. A header decided in the deadline clock
stands, one decided a clock later is discarded, and a header cut off by
the deadline leaves clean sums for the next frame. The deadline does not
move while the ADC stalls for 3,000 clocks, the next record takes its own
header after the oldest times out, and a commit drain completes behind a
timed-out record. A third admissible candidate while two records are in use
gives ``ev_cand_drop`` three clocks later, and a candidate inside the span
or while disabled gives none. A younger frame whose header fails reports
after the older frame that is still in its data symbols, and a header
decided or timed out after a newer record was accepted gives no
``frame_end``. Fine offsets are written by frame id: two open records each
keep their own, a later pulse replaces an earlier one (also in the end
hold), and a pulse for a record that is not open or has been dropped
changes nothing.

``regs_directed`` and ``regs_dco_seed2`` check the ``XCORR_THRESH`` reset of
each build, the calibration window (reads, byte-strobe writes, ``PSLVERR``
while a commit is pending, ``cal_new`` and ``cal_old`` after each commit),
``CNT_CAND_DROP`` with ``IRQ_STATUS.CAND_DROP``, and LUT window reads whose
LUT is busy in 70% of the clocks: every read must complete in the clock
after the LUT took it, never before, and return that word. Reads and writes
of all four windows start their access phase from two clocks before to two
clocks after the ``commit_drained`` pulse that clears ``COMMIT_PENDING``, and
right after a soft reset that clears it, then 400 more at random offsets with
random strobes, table entries and LUT busy clocks. A write must get
``PSLVERR`` exactly when ``COMMIT_PENDING`` is set in its first access clock,
where the word is read or written (interface specification, Requests that
meet), so a LUT or table write whose access phase starts in the pulse clock
is refused although it completes after the clear, and a read-back must find
a refused word unchanged and an accepted one written. ``lut_random``
and ``lut_seed2`` issue a window read in every clock around twelve bank
swaps and check ``lut_ready`` in every clock against the bank that the
testbench's own pipeline model says the datapath reads.

``gap_hold_random`` and ``gap_hold_seed2`` drive the gap hold
(``pvl_gap_hold``) alone, with its checker bound, and compare ``gap_open``
in every clock with a reference in the testbench that is written from the
section Gap and commit drain of the datapath specification. Three directed
frames check the release clock against E_hold worked out by hand: the
longest frame (E_hold = E + 282), a failed header whose E_hold wraps past
2^32, and a frame of 1,000 symbols whose E_hold carries into the upper half
of the index. A ``flush`` and a low ``rx_enable`` must release a hold in the
next clock, and nothing may be held with ``SCO_EN`` clear. The random case
then sends 2,000 frames of legal spans, whose E lies from 400 samples
behind to 300 samples ahead of the sample stream, with gaps in
``afe_valid`` and junk indices in the gaps. In half of them the sequencer's
gap opens a clock before ``frame_end``, as after a failed header, and in
half of those a commit there changes ``SCO_EN`` in the clock of
``frame_end``. Flushes, disables and resets come between frames. A run must
see at least 60,000 clocks in which a hold shuts an open gap and 250
releases at the widened end. In ``make test`` each run checks about 550,000
clocks, about 90,000 of them held, with about 330 releases.

Equalizer unit tests
--------------------

``equalizer_dco``, ``equalizer_aco``, ``equalizer_dco_seed3`` and
``equalizer_random_init`` judge every bin against a double-precision
reference within the bounds of the equalizer section (Accuracy), and the
clip unit against ``model_eq_clip.c``. Those bounds cannot tell one
rounding of the per-bin arithmetic from another, so the last phase of the
testbench compares bins bit for bit with the reference model's bit-exact
equalizer (``pvl_model_fixed_equalize_bulk`` over DPI-C).

After a flush, which sets rho back to 1 and kq to 0, the phase sends six
DATA symbols with ``MMSE_EN`` clear whose effective channel reaches 2048 on
at least one axis, so q lies from 0 to 3 (equalizer section, Per-bin
arithmetic). The first symbol has unity gain, so Heff equals H, and holds
directed bins at the 2^24 - 1 power cap, just below it and on both edges of
q = 3. The second holds k = 379 with Y = (-5261, 3126), H = (5943, 1468),
pilot gain (16380, 22) and slope 7, a point that a floored channel power
moves by one LSB. The other four draw a pilot gain of magnitude at least
one half, a slope and a bulk fraction. Each bin draws the sign and scale of
Heff, a Y at full scale or near the channel, so some points saturate, and a
noise from any octave. The point and ``eq_snr`` of every active bin must
equal the model's. The phase prints the bins compared, those that differ,
the saturated points and the bins by q, and it fails when it compares no
bin or no bin of some q from 0 to 3. A run compares 3,066 bins in the DCO
build (about 100 of them saturated) and 1,536 in the ACO build.

A model that floors the channel power (``(Hnr^2 + Hni^2) >> 7``) instead of
rounding it fails all four rows, at bin 379 and at other bins of each seed.

Pilot tracking unit tests
-------------------------

``eq_track_random`` and ``eq_track_seed2`` drive the pilot tracker
(``pvl_eq_track``) alone and compare every output, 6 clocks after its
``pg_valid``, bit for bit with ``model_eq_track.c``, which is written from
the section Pilot tracking of the datapath specification. Each symbol's
early slope (``ps_valid``) comes 16 clocks before its ``pg_valid``, the
shortest lead that the specification allows, so the line fit and both
turns of the gain average must finish within it. The model forms
the weights and variance factors in closed form, so the tests also check
the tables that ``scripts/gen_eq_track.py`` wrote by recursion. Each frame
sends a HEADER pilot estimate and the HEADER's bins with random channel and
noise, then DATA symbols whose delay ramps while the bulk fraction follows a
phase with random steps and wraps by whole samples (slips and inserts).
The frames run at ``TRACK_DEPTH`` 32, 16, 8, 0 (off), 3 and 63 (clamped
to 8 and 32) and 24, up to DATA 89, so the growing weights, the floor and
the steady variance factors are all reached. Further frames use raw values
with large noise and at both ends of their range, which saturate the
prediction, the innovation and the rate. Two frames ramp the delay fast, so
the kept average turns by a large angle at every update, and one frame is
flushed after DATA 12. The checker ``pvl_eq_track_checker`` holds the latency, the
HEADER and DATA 0 pass-through, the lead of the early slope and the rule
that the values reach the equalizer before the symbol's first bin. Both
tests pass in the simulator and in Verilator with the same checks, on their
own draw of the stimulus in each (see Coverage). The equalizer's own tests tie its
tracking inputs to zero, so the tracking term kt is checked only at the top
level against the model.

FFT and shared block unit tests
-------------------------------

The FFT and the shared arithmetic blocks are compared bit for bit with C
models (``dv/unit/fft/model_fft.c`` and ``dv/unit/shared/model_shared.c``)
and, where an exact value exists, with that value in double precision.
The FFT tests also check the order, markers and tag of every bin, and the
reciprocal and CORDIC tests the latency and tag of every result.

=================  ============================================================
Test               Stimulus and check
=================  ============================================================
fft_random         40 bodies of random type and scale with gaps in ``s_valid``,
                   a flush in the middle of a body and one between the pilots
                   and the data of a pass, and a reset in the middle of a pass.
                   The bins leave in order (the 16 pilots, then k = 1 to 511),
                   and the position, tag and half-select sidebands must hold
                   zero from each reset edge
fft_numpy          the bodies of ``dv/tests/cases/fft_numpy.txt``, against the
                   model and against a double-precision DFT made with NumPy,
                   within 5 LSB in every bin that does not saturate and 1 LSB
                   RMS
fft_tones          tones at k = 1, 17, 255, 256 and 511, once at an amplitude
                   of 1900 against the testbench's own DFT and once clipped at
                   full scale, then full-scale constant, alternating and
                   random bodies, all back to back without gaps
fft_cp_latency     six bodies with 64-clock gaps, as the CP leaves them. The
                   first pilot must leave 1,135 clocks and bin 511 1,852
                   clocks after the body's last sample, the latencies of the
                   datapath specification
shared_fifo,       ``pvl_sync_fifo`` of 4 x 8, 5 x 12 and 300 x 76 bits against
shared_fifo_seed2  a scoreboard with balanced traffic, a slow reader, full rate
                   on both sides (1,000 words in 1,000 clocks), flushes and a
                   reset in mid-traffic. Each FIFO must run full, and
                   ``pvl_fifo_checker`` is bound
shared_recip       ``pvl_recip`` for every value below 2^16, every fifth
                   mantissa at the top exponent, 200,000 random values with
                   idle clocks, the corners and a reset with values in flight.
                   Each result must lie within 0.75 LSB of the exact reciprocal
shared_cordic      ``pvl_cordic`` for every vector with both components within
                   300, the corners, 1,000,000 random vectors with idle clocks
                   and a reset with vectors in flight. Angle and magnitude must
                   lie within 0.95 and 0.75 LSB of the exact values
shared_sincos      ``pvl_sincos`` for every angle in order and 65,536 random
                   angles, within 0.7 LSB of the exact sine and cosine
=================  ============================================================

``fft_random_init`` runs ``fft_random`` from random register values (see
Start-up state). ``afe_front_seed2``, ``equalizer_dco_seed3`` and
``stats_report_seed3`` run the testbenches and cases of
``afe_front_random``, ``equalizer_dco`` and ``stats_report_directed`` with
another seed, as ``shared_fifo_seed2`` does for ``shared_fifo``.

Error energy and report unit tests
----------------------------------

The demapper and report testbenches compare ``err_energy`` and every report
beat bit for bit with ``model_demapper.c`` and ``model_stats_report.c``. Two
cases check the EVM against exact values as well:

=======================  ======================================================
Test                     Stimulus and check
=======================  ======================================================
demapper_dco,            for each MOD from 1 to 10, a DATA symbol whose bins lie
demapper_aco             within 3 LSB of a constellation point, so every error
                         energy lies far below 2^-12. Each ``err_energy`` must
                         lie within ``4 x 0.9 x 2^-16 |e| + 2 (0.9 x
                         2^-16)^2`` of the exact squared distance ``|e|^2`` to
                         the ideal point (datapath specification, Demapper,
                         Error energy), in 2^-32 units
stats_report_directed,   every touched EVM field of every report must lie
stats_report_aco,        within 0.59 quarter dB of ``-40 log10`` of the exact
stats_report_seed3       mean of its energies (clamped to 0 to 255), and the
                         mean EVM within 0.6 quarter dB, from the rounding and
                         the bounds of the datapath specification (Statistics
                         and report, Subcarrier fields). The random energies
                         are zero or fill a random octave from 2^0 to 2^37, so
                         the means cover the whole field range and beyond. A
                         directed frame adds 2^37 to two subcarriers in each of
                         2047 symbols, the largest sums and total
=======================  ======================================================

Model-driven top-level tests
----------------------------

Each ``tb_top`` test is one scenario, chosen with ``+test=NAME``. All of
them check every LLR beat's markers, the LLR values where the model is
bit-exact, the latency of every EOS beat, every report field that the model
predicts, the frame start against the true start, and the counters after the
run. The model's fixed-point chain covers every frame whose header it
decodes, with ``SCO_EN`` set or clear, so such a frame is compared LLR for
LLR, and its report in the fine offset, the fit rate, the SCO rate, the slip
and insert counts and the statistics beats. The hard-decision error rate is
judged against the limit of the model's double-precision receiver only for a
frame whose LLRs were not all compared bit for bit. For the other frames the
test prints it beside that limit.

A scenario states for each frame whether its LLRs arrive whole, end in an
abort beat or do not arrive, whether its report is sent, discarded or never
made, and which status bits it adds. The testbench derives the expected
counters, the frame count of each report and the ``IRQ_STATUS`` bits from
that. A frame that is skipped on either stream against this plan fails the
test.

Every random draw of ``tb_top`` comes from a stream of its own, seeded from
the test's seed (the seed column of ``dv/tests.list``, which the testbench
reads with ``$get_initial_random_seed``), the test name of ``+test=`` and
the stream's name. The generator of ``dv/top/tb_stream.svh`` (splitmix64)
draws the model's seed and the starting timebase, each stream's ``tready``,
``PPROT`` and the register patterns of ``top_regs``. The testbench also
reseeds its main process from the same seed, so that ``$urandom`` in that
process and in the processes it forks (the segments of ``top_random``)
follows it too. The simulator seeds the other processes of a module in their
order, so without this a checker or an ``always`` block added to
``tb_top`` would move the stimulus of every test. Two such processes
added to a scratch copy left the logs of ``top_regs``, ``top_clean_mod2``,
``top_llr_drop``, ``top_commit_scale``, ``top_eq_evm_clip_s25`` and two
segments of ``top_random_s1`` unchanged apart from source line numbers.
The generator is the testbench's own arithmetic, so Verilator, whose
``+verilator+seed`` is the same number, draws the same model seed and
timebase: ``top_eq_evm_clip_s25`` gives the same figures in both
simulators. ``+stream_seed=N`` draws every
stream from another seed, without changing the random start of the design,
and ``+model_seed=N`` sets the model's seed alone.

The statistical top-level tests were run on four streams each, the listed
seed and ``+stream_seed=1001`` to ``1003``. The invariant, leak-band and
header runs at 15 dB, the DCO header runs at 30 dB and the fraction sweeps
pass on all four, and the ACO header runs at 30 dB and
``top_timestamp_led_corner_fs8`` fail on all four. Of the EVM runs,
``top_evm_clip``, ``top_eq_evm_clip_*``, ``top_eq_dr14``,
``top_eq_dr14_aco``, ``top_eq_snr_range`` and ``top_track_gain_s30`` pass
on all four, except ``top_eq_evm_clip_s20`` on stream 1002.
``top_timestamp_flat``, ``top_timestamp_ambient_flicker`` and
``top_eq_evm_clip_s20`` pass on some streams and fail on others. Their
expected figures lie at the limit or spread from frame to frame, as the
timestamp and equalizer results below explain, so more frames would not
settle them.

The seeded random tests were also run on streams of their own:
``top_gaps_random`` and ``top_gaps_random_aco`` on ``+stream_seed=2001`` to
``2006``, the six ``top_stress_*`` rows and the three
``top_frame_extremes*`` rows on ``2001`` to ``2003``, and each of the eight
``top_random`` rows on nine streams, a different seed for every run (2101 to
2179). Every run passes. Stream 2115 of ``top_random_aco_s1`` stands as
``top_random_aco_s1_s2115`` (see "Random top-level regression").

With ``SCO_EN`` set, the model places every DATA body as the resampler
does (the slip or insert before it, the bulk fraction and the Farrow
interpolator) and runs the SCO loop on its own pilot errors. The loop takes
the late initial rate during the HEADER body. The error of DATA n reaches it
after the first sample of DATA n + 2 has left the resampler. The first pilot
bin of DATA n leaves the FFT 1,135 clocks after the last sample of DATA n
and ``pg_valid`` comes 75 clocks after that bin, while DATA n + 2 begins
1,153 clocks after that sample. The model therefore applies the error at
DATA n + 3, as the design does. The resampler keeps placing DATA bodies
until ``hdr_done`` arrives, which comes after DATA 1 has begun (the bin of the
header's last LLR leaves the FFT 1,791 clocks after the header's last
sample in the DCO build and 1,725 in the ACO build, and DATA 1 begins 1,153
clocks after it). A one-symbol frame therefore also runs DATA 1, and its
FLUSH takes the slot of DATA 2. The model places those bodies and counts a
slip or insert before each of them, and before the FLUSH, in the frame's
report.

With SCO on and ``tready`` always high, the testbench reads the net slips of
every data symbol from the clock of its EOS beat, assuming ``L_FIX``. The
net count may change by at most one from symbol to symbol, must lie within
one sample of the true timing, and must equal the slips minus inserts of the
frame's report at the last symbol.

The SCO sweep measures the residual timing error in two places, and fails
when the RMS over the frame reaches 1/32 sample in either. The loop error is
the pilot timing error of every data symbol (``sco_err`` of the SCO loop,
the timing offset of the body after its bulk fraction has been removed),
which a probe bound to ``pvl_sco`` in ``dv/top/tb_sco_probe.sv`` hands to
the testbench. The error after equalization comes from the ports. The test
lowers ``LLR_SCALE`` to 4/256 so that QPSK LLRs do not saturate, forms each
equalized point from its LLR pair and its sent bits, and fits a straight
line to the phase over the data subcarriers. The slope of that line, in
samples, is what the pilot slope left uncorrected.

=========================  ===========================================================
Test                       Scenario
=========================  ===========================================================
top_regs, top_regs_aco     register reset values, masks, strobes, TIA table,
                           ``PSLVERR`` rules, window wait states, commit while
                           disabled, ``IRQ_STATUS`` and ``irq``, soft reset while idle
top_clean_mod2             one frame of four QPSK symbols
top_mod_sweep              ten frames, MOD 1 to 10, two symbols each
top_table                  four frames with loading tables 0 to 3 from bank 1
top_lut_identity           two frames through an identity LED LUT in bank 1
top_gain_change            four one-symbol frames at the minimum guard, gain code
                           changed after each header
top_back_to_back           five frames of one to three symbols at the minimum guard
top_qam1024                three 1024-QAM frames of three symbols, ``tready`` always
                           high, every beat and LLR value against the model
top_llr_drop               three 1024-QAM frames of four symbols. The LLR stream
                           stalls for 4000 clocks from the first beat of symbol 1 of
                           frame 1. The beats before the drop match the model, one
                           abort beat follows, the report has ``HDR_OK`` and
                           ``LLR_DROP``, ``CNT_LLR_DROP`` is 1 and frame 2 is clean
top_hdr_crc                three frames, the header of frame 1 with a wrong CRC: no
                           LLR beat, report with ``CRC_ERR`` and the header as sent,
                           ``CNT_HDR_ERR`` and ``HDR_ERR``, frame 2 clean
top_hdr_field              as top_hdr_crc with MOD 11 and a valid CRC: ``FIELD_ERR``
top_nsym_1                 one 64-QAM frame of one symbol
top_nsym_2000              one QPSK frame of 2000 symbols (2.2 million samples)
top_rpt_stall              report ``tready`` low across three back-to-back frames.
                           Reports 0 and 1 are sent after the stall and checked field
                           by field against their own frames, report 2 finds no bank
                           and is discarded (``CNT_RPT_DROP`` and ``CNT_NO_STATS``
                           1), and frame 3 after the stall is clean
top_commit_preamble        a commit that changes ``LLR_SCALE`` 100 samples into the
                           short preamble of frame 1. The candidate is rejected and
                           counted in ``CNT_REJECT`` with ``REJECT``, frame 1 has no
                           LLR beat and no report, and frame 2 is demapped bit for bit
                           with the new scale
top_commit_window,         three 16-QAM frames of two symbols. A commit of a new
top_commit_window_gain     ``LLR_SCALE`` is written at sample B of frame 1, or
                           (``_gain``) one of ``AGC_CTRL`` with ``MANUAL_CODE`` 12
                           at B + 800. ``COMMIT_PENDING`` must stay set up to the
                           end sample E of frame 1, and every frame must equal the
                           model, which takes the commit after frame 1
top_commit_scale           tables and an identity LUT in bank 1, then two commits in
                           the gaps that change only ``LLR_SCALE``. Every frame keeps
                           the bank-1 loading and LUT and uses the scale of its own
                           epoch, bit for bit
top_commit_lut_sco,        a frame of 800 64-QAM symbols at +100 ppm through the
top_commit_lut_sco_aco     identity LUT, with a commit that clears ``LUT_EN`` 10,000
                           samples before its end, then a frame without the LUT. The
                           loop moves the last body about 87 samples past the frame's
                           nominal end, and every LLR of both frames must equal the
                           model, which gives the whole first frame the LUT
top_false_alarm            a noise burst that repeats at lag 512 ends 300 samples
                           before the preamble of frame 0 and 3000 samples before
                           that of frame 1. Both frames are received and
                           ``CNT_FALSE`` equals the bit-exact detection
top_ambient_step           one frame of six 16-QAM symbols with an ambient step in the
                           middle of data symbol 2 and the LUT in bypass
top_sco_sweep_plus100ppm,  one QPSK frame of 2000 symbols at +100 or -100 ppm and
top_sco_sweep_minus100ppm  30 dB, both residual timing errors and net slips as above
top_sco_qam1024            1024-QAM frames of 1 and 30 symbols at +100 ppm and 45 dB
top_evm_clip               four 16-QAM frames of eight symbols on a channel that clips
                           at both rails, 30 dB. The mean EVM of each report must lie
                           within 0.5 dB of the double-precision model
top_eq_evm_clip_s17,       four 16-QAM frames of eight symbols at 30 dB with the drive
top_eq_evm_clip_s20,       clipped at both rails (DCO drive sigma 0.17, 0.20 and 0.25,
top_eq_evm_clip_s25,       0.3% to 4.6% of samples) or at the upper rail (ACO sigma
top_eq_evm_clip_aco_s40,   0.40 and 0.45), MMSE on for frames 0 and 1 and zero forcing
top_eq_evm_clip_aco_s45    after a commit for frames 2 and 3. Checked as described
                           under the equalizer observation point below
top_eq_dr14,               three such frames whose data are driven 25% harder than the
top_eq_dr14_aco            training (sigma 0.17 against 0.21 in DCO, 0.36 against 0.45
                           in ACO), MMSE on, EVM and error bound as above
top_eq_mmse_sweep,         MOD 1 to 10 and loading table 2 with MMSE on, at 45 dB on a
top_eq_mmse_sweep_aco,     drive that clips, every LLR and report field bit for bit
top_eq_mmse_sweep_snr41    (``_snr41`` at 41 dB with the channel's default drive)
top_eq_mmse_sco            two 64-QAM frames of 20 symbols at +100 ppm and 45 dB with
                           MMSE on, hard decisions within the model's limit
top_eq_leak_plus100ppm,    two QPSK frames of 16 symbols at 45 dB and +100 or -100 ppm,
top_eq_leak_minus100ppm,   in both builds. The equalized error of every block of 64
top_eq_leak_aco_*          subcarriers from k = 1 to 400 must stay below the model's
                           drift-free error plus -40 dB
top_eq_leak_band_*         two QPSK frames of 16 symbols at 45 dB and +100 or -100 ppm
                           on the flat channel and on the LED low-pass with its
                           corner at fs/8 (``_fs8``), in both builds (``_aco``).
                           Every block of 8 subcarriers up to k = 511 is printed
                           and checked as described under the equalizer
                           observation point below
top_eq_invariant_sco_*     two QPSK frames of 16 symbols at 45 dB and +100 or
                           -100 ppm. The mean error of every loaded subcarrier over
                           a frame must stay within the error bound described under
                           the equalizer observation point below
top_eq_header_*            twelve QPSK frames of one symbol at 15 dB (30 dB for
                           ``_s30``) and +100 or -100 ppm with MMSE on, in both
                           builds. Every header must be decided, and the header's
                           error is checked per subcarrier and per block of 64
                           subcarriers as described below. At 15 dB the noise
                           hides the header's drift term, so only the 30 dB runs
                           resolve it in the effective SNR
top_eq_snr_range           two 64-QAM frames of four symbols on a flat 45 dB link with
                           MMSE on. The model's SNR must exceed 40 dB, and the report's
                           mean SNR must exceed 40 dB and lie within 4.75 standard
                           deviations of the model's mean (about 1 dB, the noise
                           estimate being shared by windows of five), 0.32 dB more
                           below it for the report's rounding. The model's mean
                           adds to every subcarrier the model's expected error of
                           the tracked pilot values, averaged over the frame's
                           symbols, which eq_snr carries as the tracking term
top_evm_report_s30,        one QPSK frame of 20 symbols on the flat channel with
top_evm_report_s36,        ``SCO_EN`` and ``MMSE_EN`` clear, at 30, 36, 40 or 42 dB in
top_evm_report_s40,        the DCO build and at 30 or 40 dB in the ACO build. Every
top_evm_report_s42,        EVM field and the mean EVM of the report are checked
top_evm_report_s30_aco,    against the equalized points as described under the
top_evm_report_s40_aco     equalizer observation point below. The ACO rows use drive
                           sigma 0.20, because the upper-rail clipping of the
                           channel's default drive holds the ACO EVM near -34.5 dB
                           at 40 dB
top_eq_full_scale,         one 16-QAM frame of 20 symbols at 40 dB, received at gain
top_eq_full_scale_aco      code 0 with a TIA step of 1.2 dB a code, so that TIA
                           entry 0 is 0xC147, on a channel whose peaks pass the ADC
                           rails (``full_scale_dco``, AC-coupled with ``ADC_OFFSET``
                           0, and ``full_scale_aco``). Most bins then have ``|Heff|``
                           of 2048 or more on an axis, where the equalizer's scale
                           step gives q <= 3 and the rounding of the channel power
                           shows. Every DATA bin is compared with the bit-exact
                           path, and the test fails when one is left out, when no
                           compared bin has q <= 3 or when no sample of the frame
                           reached an ADC rail. The EVM fields are checked as for
                           top_evm_report_*
top_eq_sco_table_*         one frame of one symbol and two of 30 at +100 or -100 ppm
                           and 45 dB, loading table 0 filled from the model's
                           effective SNR with a 9.8 dB gap, so 1024-QAM only where
                           the interpolation error allows it, hard decisions within
                           the model's limit
top_lfix, top_lfix_aco     eleven frames with MOD 0 to 10, ``tready`` always high,
                           every EOS beat exactly ``L_FIX`` after its last sample and
                           ``BUILD`` reading 4096, in the DCO and the ACO build
top_lfix_sco               four frames of 30 symbols, MOD 1 to 4, at +100 ppm with
                           ``tready`` always high, net slips as above
top_lut_curve,             six 64-QAM frames of six symbols at 30 dB on the
top_lut_curve_aco          ``led_curve_strong`` channel (c = 0.35), in the DCO and the
                           ACO build. Frames 0 to 2 pass the inverse LED LUT, then a
                           commit in the gap clears ``LUT_EN`` and frames 3 to 5 pass
                           without it. Every LLR is checked bit for bit in both
                           passes, at most 0.1% of the body samples of a LUT frame
                           may clamp at the LUT input, and the mean EVM of the
                           reports with the LUT must be at least 3 dB below that of
                           the reports without it
top_lut_ambient_step,      as top_lut_curve on ``led_curve_strong_step``, with an
top_lut_ambient_step_aco   ambient step of 0.05 in the middle of data symbol 2 of
                           frame 0. In addition, every symbol of frame 0 after the
                           step must decide with a bit error rate of at most 2e-3
top_hdr_missing,           three 16-QAM frames. Frame 1 stops after its training, so
top_hdr_missing_aco        its header slot holds the guard level. Its report has
                           ``CRC_ERR`` and the header that the bit-exact chain decodes
                           from that slot, it sends no LLR beat, and frame 2 after a
                           full guard is received whole
top_hdr_timeout,           four frames. Frame 1 stops after its training and frame 2
top_hdr_timeout_aco        starts 1500 samples later, so it is accepted while the
                           header of frame 1 is pending and never reaches the
                           resampler. A commit of ``LLR_SCALE`` is written 2000
                           samples after B of frame 2. It must stay pending until
                           the deadline B + 9216 and clear within 2164 samples of it.
                           Frame 2 reports ``HDR_TIMEOUT`` with header and fine
                           offset zero and no LLR beat, ``CNT_HDR_ERR`` counts frames
                           1 and 2, and frame 3 is demapped bit for bit with the new
                           scale
top_cand_drop,             frames 0 to 2 are cut after their header bodies, each
top_cand_drop_aco          followed at once by the next (B spacing 5440). Frame 0
                           announces five QPSK symbols and passes, frame 1 times out,
                           and frame 2 is decided while both records are in use: it
                           gets no report, ``CNT_CAND_DROP`` reads 1, ``IRQ_STATUS``
                           bit 8 is set and ``CNT_REJECT`` stays 0. The LLRs of frame 0,
                           demapped from what followed its header, are checked bit for
                           bit, and frame 3 is clean
top_cand_drop_record,      frame 0 announces 32 QPSK symbols and is cut after its
top_cand_drop_record_aco   header. Frame 1 follows at once and times out while
                           frame 0 is still in its symbols, so its record waits to
                           report and stays in use. Frames 2 to 4, cut a minimum
                           guard apart, must each be dropped (``CNT_CAND_DROP`` one
                           higher by the frame's header body, ``IRQ_STATUS`` bit 8)
                           with no LLR beat or report, and frames 0 and 5 are
                           checked bit for bit
top_hdr_timeout_held,      frames 0 and 1 as in top_cand_drop_record, so frame 1 is
top_hdr_timeout_held_aco   held behind frame 0 and times out long before frame 0
                           ends. Frame 2, sent after frame 0 has ended, must be
                           received whole and bit for bit
top_cal_commit,            six 16-QAM frames at 40 dB with ``CAL_EN`` and table A
top_cal_commit_aco         committed. Table B is written to the shadow window after
                           frame 0 and committed inside frame 2, a commit after
                           frame 3 clears ``CAL_EN`` and one after frame 4 sets it
                           again, so frames 0 to 2 must use A, frames 3 and 5 B and
                           frame 4 none, bit for bit against the model in every LLR,
                           fine offset and report field, with ``STATUS.EPOCH``
                           changing between the last sample of frame 2 and the
                           preamble of frame 3
top_adc_stall,             three 16-QAM frames, ``tready`` always high. ``s_adc_valid``
top_adc_stall_aco          is held low for 20000 clocks from sample B + 3800 of frame
                           1, inside its header body. The deadline counts samples, so
                           the header must be decided as usual: every frame is
                           received bit for bit, every EOS beat after the pause comes
                           exactly ``L_FIX`` after its last sample, and the timestamps
                           of the frames after the pause carry the lost clocks
top_adc_stall_data,        as top_adc_stall with frames of six symbols and a pause
top_adc_stall_data_aco     of 2000 clocks from sample B + 7788 of frame 1. That raw
                           sample reaches the resampler inside the body of DATA 1,
                           so the pause delays that symbol's groups past its
                           release tag. Every frame must be received bit for bit
top_hdr_clip,              four QPSK frames at 30 dB on ``clip_eq_largest``, the
top_hdr_clip_aco           largest clipping of the EVM tests: drive RMS 0.25 around
                           the bias 0.5 in the DCO build (both rails at 2.0 sigma)
                           and 0.45 in the ACO build (upper rail at 2.2 sigma). Every
                           header must reach a rail and pass with the bits as sent.
                           The headers, which load fewer subcarriers than data,
                           clipped 2.7% to 3.5% of their samples in the DCO build
                           and 0.2% to 0.8% in the ACO build, against 4.7% to 5.5%
                           and 0.9% to 1.4% for the data symbols
top_lut_swap,              identity LUT in both banks except entry 1000, which holds a
top_lut_swap_aco           different word in each bank and lies outside the signal
                           range. Three commits swap ``LUT_BANK`` 1500 samples before
                           the end of frames 0 to 2, and back-to-back APB reads of
                           entry 1000 start 0, 1 and 2 clocks after each commit write.
                           Every read must return the word of the bank that the
                           committed select does not use: the old inactive bank
                           before the swap, the other one from then on, never back,
                           never another word. Every read takes one wait state except
                           the first read of the other bank, which may be held for
                           up to 2164
top_detect_rate_*          200 QPSK frames of one symbol at the minimum guard and
                           15 dB with a random fractional start, on ``flat``,
                           ``sco_plus100ppm`` and ``sco_minus100ppm``, in both builds,
                           with ``XCORR_THRESH`` at its reset value. Every frame must
                           be detected exactly when the bit-exact detection of the
                           model detects it, and at most 1% of the frames may be
                           missed, because a missed frame has no start and the
                           frame-start target asks for 99% of frames. The
                           frame-start figures are printed but not judged here
top_drop_edges,            1024-QAM frames (``tready`` always high) that each drop on
top_drop_edges_aco         a chosen beat: the stream stalls after X beats, and the
                           buffer then holds exactly 643 (639 in the RAM, 3 read
                           ahead, 1 presented), so beat X + 643 overflows. The drops
                           fall on the last two beats of a symbol's writes and on
                           the first two of the next, the nearest drop clocks to the
                           2063, 2081 and 2092-clock edges of the interface
                           specification (Dropped frames) that a sample in every
                           clock allows. Every LLR, abort beat, ``tlast`` and report
                           field must equal the model at the drop clock that ``irq``
                           gives, the abort beat must follow after X + 643 beats, and
                           ``irq`` must rise two clocks after the drop clock W + 1,
                           W being the clock in which the overflowing beat is
                           written. W is taken four clocks before the presentation
                           of the same beat in a clean frame, counted from
                           a_(n+1) - 1088 of the symbol n + 1 that follows the
                           beat's symbol, because the FFT times a symbol's bins
                           from the input of the next symbol
top_drop_edges_sco,        as top_drop_edges at +100 ppm with ``SCO_EN`` set, on the
top_drop_edges_aco_sco     last beat but one of symbol s and the first beat of
                           s + 1 for eight values of s, with a_n taken from the
                           model's bit-exact slips. At least one flushed symbol must
                           follow a slip or insert, at least one timed drop must
                           have a slip or insert between its beat's symbol and the
                           next, and the slips carried into the next report must
                           equal the model
top_gap_hold_*             a frame of 2000 QPSK symbols, the longest, with ``SCO_EN``
                           set through the identity LUT, and a commit written at DATA
                           100 that clears ``LUT_EN`` and changes the manual gain code,
                           then a 16-QAM frame, at +100 ppm in both builds, -100 ppm
                           and +119 ppm. The drift of 218 samples at 100 ppm (259 at
                           119 ppm) comes near the hold of 282 samples. The
                           commit must be taken by the sample accepted two clocks
                           after sample E_hold leaves the AFE (E_hold + 7, datapath
                           specification, Gap and commit drain), so the gain strobe
                           must come with sample E_hold + 9; ``STATUS`` 40 samples
                           before E_hold must show the commit pending in the old
                           epoch. Every LLR of both frames must equal the model,
                           which gives the first frame the LUT and the old gain.
                           top_gap_hold_flat has ``SCO_EN`` clear, so nothing is
                           held and the strobe must come with sample E + 10
top_reset_stalled,         a clean 16-QAM frame, then ``rst_n`` for 10 clocks in the
top_reset_stalled_aco      data of a 40-symbol 64-QAM frame while the LLR and report
                           streams each hold a stalled beat. A shadow write has its
                           access phase in the first clock after release and must
                           get ``pready`` low there and complete in the next clock.
                           No beat may follow the reset, the registers must read
                           their reset values but the write, and one clean frame
                           after it must equal the model in every LLR and report
                           field
top_hdr_fields,            twelve frames at the minimum guard in which every header
top_hdr_fields_aco         check meets its limit: ``VER`` 0, 2 and 15, ``MOD`` 11 and
                           15, ``NSYM`` 0, 2001 and 2047, all three at once, and a
                           wrong CRC on a header with ``VER`` 0, which must report
                           ``CRC_ERR`` alone. Between them good frames with every
                           reserved and sequence bit set, ``MOD`` 10, ``TABLE`` bits
                           set under ``MOD`` 10, and loading table 3 (empty
                           symbols). Every failed header must send no LLR beat and
                           report its status with the header as sent, and every good
                           frame must equal the model in its header beat, which holds
                           the reserved bits, and every LLR
top_rpt_banks,             report ``tready`` low from the start: report 0 is held on
top_rpt_banks_aco          its first beat, report 1 waits, the report of frame 2
                           (wrong CRC) is discarded and frame 3 (eight symbols) finds
                           no bank. The stall ends 500 samples after frame 3's header
                           is decided, so report 3 must be sent with ``NO_STATS`` and
                           zero fields. A second stall holds report 4, the report of
                           frame 5 (field error) waits without a bank, and frame 6
                           must find a free bank and report statistics equal to the
                           model. ``CNT_RPT_DROP`` and ``CNT_NO_STATS`` must be 1
top_rpt_banks_drop,        frame 0 (1024-QAM) dropped on a 4000-clock LLR stall with
top_rpt_banks_drop_aco     report ``tready`` low, so its report is held on its first
                           beat and report 1 waits. The dropped frame's report keeps
                           its bank, so frame 2 must report ``NO_STATS``
top_frame_extremes,        one-symbol frames of ``MOD`` 1 and 3 to 10 and of loading
top_frame_extremes_aco,    tables 0 to 3, and a frame of 2000 symbols, all at the
top_frame_extremes_sco     minimum guard, on ``flat`` and (``_sco``) on
                           ``sco_plus100ppm`` with ``SCO_EN`` set. Bursts that repeat
                           at lag 512 end 0 and 64 samples before two preambles,
                           where the frame joins the burst's validation window, and
                           1812 to 1924 samples (16 apart) before eight more, which
                           straddle the end of that window (a burst's random content
                           moves it over about 1780 to 1940 samples).
                           ``CNT_FALSE`` must equal the bit-exact
                           detection, which must count a false alarm for some but not
                           all of the eight, and every frame must equal the model
top_adc_gaps,              ``s_adc_valid`` low at chosen samples: the first CP sample
top_adc_gaps_aco           of a symbol, the first body sample with and without
                           ``BACKOFF``, 16, 200 and 64 clocks 1500, 2000 and 1200
                           samples after a symbol's last raw sample, where they delay
                           the symbol at the sample buffer and the FFT after its
                           release tag was set, and before the preamble, training and
                           header of a later frame; and in a random 10% of the clocks
                           over a 64-QAM frame. ``SCO_EN`` is clear. The testbench
                           records the clock of every accepted sample for the
                           timestamps, and requires every EOS beat from ``L_FIX`` to
                           ``L_FIX`` plus 64 and the clocks without a sample in the
                           4352 samples after the symbol's last raw sample. Every LLR
                           and report field must equal the model
top_adc_pause,             as top_adc_gaps (``+adc_pauses``) with a last 1024-QAM frame
top_adc_pause_aco          paused for 1000 and 40,000 clocks 1500 samples after the
                           last raw sample of DATA 0 and DATA 3 (``+gap_first`` and
                           ``+gap_long`` change the two lengths). With ``tready``
                           always high no frame may be dropped
top_stress_apb,            six frames of random loading through the identity LUT
top_stress_apb_aco         with random ``tready`` on both streams, one of them
                           dropped by a stall past the LLR buffer, and an APB access
                           every one to eight clocks. Every read must give the
                           specified value: ID, BUILD, VERSION, CTRL, IRQ_ENABLE, the
                           shadow copies, the TIA and calibration windows, words
                           written to the inactive LUT and table banks, counters that
                           never go down and stay zero for events not sent, and
                           sign-extended signed registers. Shadow writes read back
                           and are undone before the next commit. Refused accesses
                           (unmapped, misaligned, read-only, partial strobes, table
                           entries above 10, and every shadow and window write,
                           COMMIT or SOFT_RESET with COMMIT while a commit is
                           pending) get ``PSLVERR`` and change nothing. Writes to
                           CTRL and ``IRQ_STATUS`` whose byte 0 has no strobe change
                           no bit of it. Registers and the TIA and calibration
                           windows take no wait state, LUT and table windows one.
                           ``irq`` is compared in every clock while the enabled
                           bits are known, and ``IRQ_STATUS`` after each access to
                           it. Up to two commits a frame change ``LLR_SCALE`` and
                           ``LUT_EN``, and every LLR and report is compared with
                           the model. Once a commit written in a frame is taken,
                           LUT window writes back to back follow the clear that
                           the end of the frame's outputs brings, and the first
                           not refused must land. At the end, 128 commits on an
                           idle link are each followed by back-to-back writes of
                           one kind (LUT window, table window, shadowed register,
                           TIA window, calibration window, COMMIT, and the LUT
                           and table windows at a commit that swaps their bank)
                           at 16 alignments to the clear. The first write not
                           refused must take effect in the bank that the new
                           select leaves inactive, and the bank in use must keep
                           its words
top_stress_commit,         ten frames, ``tready`` random on both streams, a commit
top_stress_commit_aco_sco  of a new ``LLR_SCALE`` (and ``LUT_EN`` in three) in each
                           phase: the TRAIN2 body, the header body, DATA 1, between
                           the last sample and the header decision of a two-symbol
                           frame, after the decision while the outputs drain, 400
                           samples before the next preamble (inside the guard
                           background's blocks), the last data symbol, and DATA 0
                           of a frame whose header fails its CRC. STATUS is
                           read every few clocks: ``EPOCH`` must not change before
                           the gap opens (the later of the frame's last sample,
                           E_hold with ``SCO_EN`` set, and its header decision at
                           B + 8218, B + 8152 in the ACO build, or the decision
                           alone after a failed header),
                           must change within 64 samples of it and never
                           back, and ``COMMIT_PENDING`` must stay set until every
                           frame begun before the take has ended on both streams,
                           and clear no more than 100 clocks after the later of
                           that end and 2100 clocks after the take. The frame after
                           the DATA 1 commit follows at the minimum guard, so that
                           commit clears while a frame of the new epoch is in
                           flight. ``FRAME_ACTIVE`` must read set from B + 1700
                           until the frame's last LLR and report beats are taken
                           (a failed frame up to its header decision only), and
                           clear once every frame begun has ended and had its last
                           sample, away from the next preamble. Every frame is
                           compared with the model at its own epoch
top_stress_flush,          clean frames between six frames of eight 16-QAM symbols,
top_stress_flush_aco_sco   each flushed in one phase (training, header body, data
                           before and after the header decision, outputs draining,
                           and after an LLR drop whose report has left while its
                           abort beat is still owed on the stalled stream) by a
                           soft reset, a disable, SOFT_RESET with COMMIT in one
                           write, or a soft reset with a commit pending, with both
                           streams stalled and, at random, the report of the frame
                           before held open. The access after the request completes
                           with no wait state, and a commit taken by the flush
                           clears with ``EPOCH`` toggled two clocks after the write.
                           The held beats must leave unchanged, then one LLR abort
                           beat if the header beat was written and one report abort
                           beat for an open report, then the flushed frame's report
                           (``ABORTED``, with ``HDR_OK`` after the decision, frame
                           count, B, timestamp and header). After a drop the flush
                           ends no frame: exactly one abort beat follows the held
                           beat, no further report comes, and ``CNT_LLR_DROP``
                           counts the drop. The LLR beats taken
                           before the abort are compared with the model,
                           ``CNT_FRAMES``, ``LLR_SCALE`` and a TIA entry keep their
                           values, and the next frame must equal the model with
                           the scale of its epoch. While disabled, a commit of a
                           new scale must clear with ``EPOCH`` toggled by the next
                           read, before the receiver is enabled again. The beats
                           of an open report
                           before its abort and the statistics beats of a flushed
                           frame's report are not compared. The ``_aco_sco`` rows
                           of these two tests run the ACO build at +100 ppm with
                           ``SCO_EN`` set
top_gaps_random,           twelve frames drawn from the test's seed: random ``MOD``
top_gaps_random_aco        and loading table, 1 to 40 symbols with one frame of 200
                           to 400, guards from the minimum to 12,000 samples above
                           it, random loading tables, ``LUT_EN``, ``MMSE_EN`` and
                           ``LLR_SCALE``, a channel without clock offset (``SCO_EN``
                           clear) and 30 to 45 dB. ``s_adc_valid`` goes low in
                           single clocks at a rate of 0, 0.5, 3 or 15% that changes
                           every 3,000 to 30,000 samples, in runs of 2 to 300
                           clocks every 2,000 to 8,000 samples, and in two to four
                           pauses of 1,000 to 40,000 clocks (a third of them above
                           30,000), one in a header body, one in a data body and
                           the others anywhere, at least 12,000 samples apart so
                           that no symbol is held by two. LLR ``tready`` is high in
                           half the frames and random (70 to 99%) in the others,
                           report ``tready`` random (10 to 100%). One frame of
                           ``MOD`` 4 to 10 is stalled from the SOS beat of DATA 0,
                           1 or 2 until ``irq`` shows its drop, which must come.
                           In the guards, once the gap has opened and at least
                           1,000 samples before the next preamble, the test
                           commits a new ``LLR_SCALE``, or rewrites the tables over
                           random words in the inactive bank and commits a
                           ``TABLE_BANK`` swap, or writes random words into the
                           inactive bank alone. Every LLR and report field must
                           equal the model at its epoch, every frame but the
                           stalled one must arrive whole, every commit must clear
                           with ``EPOCH`` toggled, and every EOS beat must come no
                           earlier than ``L_FIX`` after its last raw sample, and,
                           in a frame whose beats were all taken when presented,
                           no later than top_adc_gaps allows. On two deliberately faulty
                           copies of the LLR release logic, one that waits for a
                           release tag that a paused symbol has already passed
                           and one that takes a tag held far ahead by a long
                           pause as not yet due, the DCO row failed on both and
                           the ACO row on the first only
top_agc_guard,             four QPSK frames of three symbols at 28 dB with guards of
top_agc_guard_aco          exactly 4,352 samples (6,000 before the first), near
                           ``AGC_TARGET`` (``|4c|`` about 2,090 RMS at code 16 in the
                           DCO build and 1,940 in the ACO build) over quiet guards,
                           from code 16 with ``GAIN_DELAY`` 16, ``SETTLE`` 32 and the
                           model's TIA of 16 steps an octave. Checked as described
                           under AGC gap tests below
top_agc_settle,            as top_agc_guard with frames of eight symbols at 30 dB,
top_agc_settle_aco         ``GAIN_DELAY`` and ``SETTLE`` 200 and frames weak enough
                           (``|4c|`` about 630 RMS at code 16 in the DCO build and
                           540 in the ACO build) that the frame rule asks for one
                           code up after every frame
top_agc_idle,              90,000 guard samples from code 0, then three QPSK frames of
top_agc_idle_aco           two symbols with guards of 6,000 at 40 dB, with
                           ``MAX_CODE`` 40 and a TIA of 1 dB per code. The frames lie
                           in the AGC's band at code 0 (``|4c|`` about 1,170 RMS)
=========================  ===========================================================

The LUT scenarios program bank 1 with the inverse of the channel's power-current
curve, which the model computes. Entry i holds the drive for LED power
(i - Z) / 512, relative to the bias drive and 16384 per unit of drive, with
the slope to entry i + 1. Z is 0 in the DCO build, so zero light is index 0
as the ambient estimate assumes, and 64 in the ACO build, which leaves room
for noise below the dark level. ``LUT_BIAS`` is the index of the bias power
(64 x (Z + 512 P(0.5)) in the DCO build and 64 Z in the ACO build).
``FINE_REF`` is 32768 times the RMS optical power of the short preamble of
frame 0, ambient included, so that the fine gain maps the LED power onto 512
entries per unit. The step raises the ambient light for the rest of the run,
so the later frames of top_lut_ambient_step use a slightly wrong scale, as
software that does not recalibrate would. A few samples of the header, whose
peak-to-average ratio makes the transmitter clip it at zero drive, fall below
index 0 in the DCO build, which is why the clamp limit is not zero.

The double-precision receiver of the model estimates the channel by least
squares on the two training symbols and smooths it over the same window of
adjacent active subcarriers as the estimator, with the common slope removed.
It equalizes with the pilot common gain, which carries the Bussgang ratio of
the data against the training, and gives its EVM for the output Y / Heff, the
point that the design hands to the demapper in both modes. top_evm_clip
leaves ``CLIP_LEVELS`` and ``MMSE_EN`` at their reset values. Its resampling
is exact. On a channel with SCO its hard decisions therefore add the Farrow
error that the design leaves near 0.5 fs, as noise at the mean level of
``dv/tests/cases/farrow_response.txt`` for each subcarrier, so that the
hard-decision limit of 1024-QAM frames with SCO allows for it. Its EVM
leaves that error out. It linearizes the LED with the exact inverse curve and
the guard ambient whatever ``LUT_EN`` is, so the LUT scenarios judge hard
decisions only on the frames that pass the LUT, and the frames without it are
checked by their bit-exact LLRs.

AGC gap tests
-------------

The AGC gap tests run the AGC on frames at the minimum guard and on long
idle guards. The model's front end is AC-coupled in the DCO build, so the
guard lies at mid-scale (c = 0) whatever the gain code and ``ADC_OFFSET``
stays 0. In the ACO build the guard is dark, near code 0, and ``ADC_OFFSET``
removes mid-scale. ``pvl_model_set_tia`` gives the model a TIA step in dB
per code and the AC coupling, and the TIA gain table holds the model's
inverse gain of every code. The testbench commits the configuration while
the receiver is disabled and before the first sample, then commits
``MANUAL_CODE`` at the start code and waits for its strobe, and then sets
``AGC_EN`` and enables the receiver, all within the first 1,000 samples.
The model follows every strobe from its switch sample.

The testbench applies the frame rule (datapath specification, AFE, AGC) to
every frame from the ADC codes that it sends, at the code in force at B,
over the samples from B + 1216, where detection takes the training pair, to
E - 1. E is ``frame_end_index``, B + 4352 + 1088 N - 64. A frame whose
saturated count lies from 9 to 32, or whose high count lies within 10%
of n / 2 or n / 16, is at the edge of the band, and the step after it is not
judged. The stimuli keep every frame away from the edges. The tests check
the following:

* every frame is received: its report with the header as sent, every LLR
  and report field equal to the model's bit-exact path, and ``CNT_REJECT``
  0,
* no strobe's switch sample or settling samples (the switch sample and the
  ``SETTLE`` - 1 after it) fall in the short preamble or training of any
  frame, B - 1152 to B + 2111,
* every strobe after ``AGC_EN`` is set comes after the end of a frame and
  meets t + ``GAIN_DELAY`` + ``SETTLE`` <= E + 4352 - w for that frame, with
  t the index of the sample accepted in the strobe clock and
  w = ((E - B) mod 2^24 >> 13) + 16,
* exactly one strobe follows a frame for which the rule asks for a step,
  to the code that the rule gives, and none follows a frame in the band,
* in top_agc_guard and top_agc_idle every frame lies in the band, so the
  code holds through guards of any length,
* a frame received at a code that an AGC strobe chose clips no more than
  ``SAT_LIMIT`` (16) samples from B - 1152 to E - 1.

Every row passes on the current RTL with these results:

=====================  ========  ===========================  ==============
Test                   Received  AGC strobes                  Frame codes
=====================  ========  ===========================  ==============
top_agc_guard,         4 of 4    none                         16, 16, 16, 16
top_agc_guard_aco
top_agc_settle,        4 of 4    one after every frame at     16, 17, 18, 19
top_agc_settle_aco               E + 11, settled at E + 411
                                 against a slot end of
                                 E + 4335
top_agc_idle,          3 of 3    none                         0, 0, 0
top_agc_idle_aco
=====================  ========  ===========================  ==============

Equalizer observation point
---------------------------

The equalizer tests observe the internal stream from the equalizer to the
demapper, which leaves ``pvl_symbol_path`` on its ports ``eq_valid``,
``eq_k``, ``eq_re``, ``eq_im``, ``eq_snr``, ``eq_first``, ``eq_last`` and
``eq_tag``. These names are the observation point and must be kept.
``dv/top/tb_eq_probe.sv`` is bound to ``pvl_symbol_path`` and hands every
bin to ``tb_top``, which numbers the frames by
their HEADER bins and compares each DATA bin with the point that the model
sent. A test that lists the probe and sees no bin fails.

The clipping-aware model gives every data subcarrier an effective SNR,
``alpha^2 |H|^2 sigma_x^2`` over ``|H|^2 sigma_c^2 + sigma_n^2 + sigma_i^2 +
sigma_e^2``. alpha and sigma_c^2 are exact Bussgang integrals of the drive
clipped at 0 and 1. In the DCO build both rails count. In the ACO build the
odd subcarriers see half of the drive clipped symmetrically at the upper
rail, so alpha is one half less the upper tail and only that rail adds
noise. sigma_n^2 is the noise of the channel and the ADC, sigma_i^2 the
Farrow error of ``dv/tests/cases/farrow_response.txt`` scaled from its
mean over a drift of 1/16 sample to the drift of the body, and sigma_e^2 the
error of the smoothed channel estimate. The estimate's error takes the noise
of two training symbols over the window, and the clipping of the training
symbol itself, which has a low crest factor and clips far less than a
Gaussian body. ``dv/model/check_bussgang.py`` checks alpha and the clipping
noise per subcarrier against clipped OFDM bodies made with NumPy, and the
model's own MMSE error against its effective SNR, within 0.5 dB. At a clock
offset the model adds the drift leakage that the channel estimator's kernel
leaves to sigma_i^2. It computes that residual itself, relative to ``|H|^2``
at 100 ppm of each sign, by following the drift of a training body over the
positive and mirrored negative frequencies through the quantized kernel
with the mirrored sources, and scales it by the squared rate as the
equalizer does. For a header subcarrier it adds the header body's own
leakage, the larger value of the two signs.
``pvl_model_clip_levels`` gives ``CLIP_LEVELS`` and ``BIAS`` for the drive
rails in LUT output units with the LUT in bypass (12,000 units per unit of
drive).

The checks are:

* EVM. The EVM of each frame at the observation point, against the sent
  points, must lie within 0.5 dB of the model's, and the mean EVM of its
  report within 0.5 dB of that measured figure.
* Error bound. For each loaded subcarrier the mean error over the N symbols
  of a frame must stay below ``(sigma_c^2 + sigma_n^2 + sigma_f^2) (1 +
  1/16) q + 13.8 (sigma_e^2 + sigma_r^2) P`` in equalized units, where q is
  the 1 - 1e-6 quantile of chi-square with 2N degrees over 2N (Wilson and
  Hilferty), 1/16 is the pilot gain's share, sigma_f^2 is the Farrow part
  of sigma_i^2 and sigma_r^2 the drift-leakage residual that the kernel
  leaves in H, P is the mean power of the points sent on the subcarrier,
  and 13.8 = -ln(1e-6). The estimate's error and the residual sit in H, so
  each is one draw for the frame, and a single bin's residual scatters like
  the power of one complex Gaussian draw (equalizer section, "Drift
  leakage"). The same bound with its chi-square margin over a block of 64
  subcarriers, plus the -40 dB that the estimator may leave of the drift
  leakage, is the limit of the leakage tests.
* Leakage per block of 8. For ``top_eq_leak_band_*`` the mean error of every
  block of 8 subcarriers from k = 1 to 511 must stay below the model's
  drift-free error on the same samples plus the Farrow error, times the
  chi-square margin of the block's symbol count as in the error bound, plus
  13.8 times the expected residual that the leakage kernel leaves (both
  terms as the equalizer section states them). The residual is one draw for
  the frame and strongly correlated across the bins of a block, so it gets
  the quantile of one draw and not the chi-square margin. Each block also
  prints the error that every symbol of the frame shares, the mean of ``e /
  x`` over the symbols less the same mean in the model's receiver, which is
  the channel estimate's error against the drift-free estimate, beside the
  expected residual.
* Header. For ``top_eq_header_*`` the mean error of every header subcarrier
  over the frames must stay below ``(s + d) q' + 13.8 sigma_r^2``, where
  ``s = sigma_c^2 + sigma_n^2 + sigma_e^2 + sigma_p^2`` is what every frame
  draws anew, d is the mean over the frames of each frame's own header drift
  error, sigma_r^2 the kernel's residual in H, and q' the chi-square margin
  at the degrees of freedom of Patnaik's approximation to the noncentral
  chi-square, ``(2n + L)^2 / (2n + 2L)`` with ``L = 2n d / s`` over n
  frames. sigma_p^2 is the noise that the header's pilot gain and slope
  carry: the gain from pilots 0 to 13 keeps 1/14 of their mean noise, and
  the angle of the slope, from six pairs 256 subcarriers apart, 1/6 of it,
  which reaches subcarrier k scaled by ``((k - 225) / 256)^2``. The model
  gives d from the frame's own header (``pvl_model_rx_header_leak_db``): it
  drifts the bins of the header body, with the frame's clipped drive as the
  sources, through the same kernel as the leakage tables, measures the
  pilot gain and slope on the drifted bins as the channel estimation
  section does and removes them, in double precision and for a flat
  channel. The leakage therefore counts with the pilot gain and slope
  errors that it causes, about ``(126 rate)^2`` and ``(2 pi k 125 rate /
  1024)^2`` on average. Over each block of 64 subcarriers the measured
  error divided by the mean of ``1 / eq_snr`` must match the model's ratio,
  these terms over the noise with its estimation error plus the drift term
  that the header's SNR carries, within 4.75 standard deviations of the
  mean over the frames, taken from the spread of the frames' own ratios.
  The expected leakage of a random header (the drift term) would not do
  here, because the header of every frame is nearly the same and its
  leakage one draw for the run, which the spread of the frames does not
  show.
* Report EVM. For ``top_evm_report_*`` the testbench slices every DATA bin
  of data symbols 0 to N - 1 as the demapper does and takes its error to the
  decided point (demapper section, Error energy) in double precision. The
  EVM of a subcarrier is its mean error over the N symbols in dB, the
  constellation's energy being 1 in equalized units. Each EVM field, read as
  -field / 4 dB, must lie within 0.1475 dB of that EVM clamped to 0 to
  -63.75 dB, which is the field's quarter-dB rounding plus the 0.09 quarter
  dB that the statistics section allows its sums and logarithm. A field may
  read 255 only where the EVM lies within that tolerance of -63.75 dB or
  below it. The mean EVM of beat 5 must lie within 0.5 dB of the mean error
  over every data subcarrier and symbol. The test prints the number of
  fields checked, the worst field error, the mean offset of the fields and
  both means. At the listed SNRs no subcarrier's EVM comes near -63.75 dB,
  so these rows do not exercise the rule for 255.
* Bit-exact path. Every DATA bin is compared with the point and the
  ``eq_snr`` word of the model's bit-exact path
  (``pvl_model_fixed_eq``), where the model has the frame. The model runs a
  frame only once the stream has passed its end, so a bin that reaches the
  probe earlier, in a long frame most of them, is not compared. The
  top_eq_full_scale rows keep such bins and compare them once the model has
  run the frame. The test prints how many bins were compared, and how many
  of them had q <= 3 from the model's Heff (``pvl_model_fixed_heff``), and
  any difference fails it.
* SNR calibration. Over a frame, the mean measured error divided by the
  mean of ``1 / eq_snr`` over every symbol must lie within 0.5 dB of the
  same ratio in the model's receiver on the same frame: its own error on the
  same samples over the inverse SNR that the equalizer's formula gives from
  its own noise estimate and pilot gain, with zero forcing the noise alone,
  and with MMSE the estimation error of the window, the Bussgang clipping
  term of each symbol's drive sigma as the clip unit estimates it from the
  window variance (in double precision) and the interpolation error. The
  ratio moves from frame to frame with the clipping that the frame's symbols
  actually suffered, which no SNR predicts, so it is not compared with an
  average over frames. With zero forcing the ratio is the clipping noise
  above the noise estimate, 2 to 11 dB at the levels used. This is where the
  MMSE receiver beats zero forcing: its LLR weights follow the clipping
  noise, while zero forcing makes them overconfident by that margin. The
  equalized point is the same in both modes.

Each EVM and calibration line also prints the model's receiver with the
pilot gain and slope that the specification gives the equalizer (raw values
from the slope of the pilot pairs 256 subcarriers apart and the gain of
pilots 0 to 13, then tracked across the frame's DATA symbols as the Pilot
tracking section states), computed in double precision. The bit-exact path
lies within 0.1 dB of that receiver (``dv/model/check_fixed.py``, with
``TRACK_DEPTH`` at 0 and at 32), so the difference between the two model
figures is the error of the pilot estimate, which the model's reference
receiver (gain from all 16 pilots, no slope) does not have. With
``MMSE_EN`` set, that receiver's inverse SNR carries the tracking term
``kt`` as the equalizer forms it.

Pilot tracking tests
--------------------

The equalizer applies tracked pilot values to every DATA symbol: a
recursive average of the raw gains and a line fit of the residual timing
that takes the loop's phase steps as known inputs (equalizer section,
Pilot tracking). Unless a test sets it, ``tb_top`` programs ``TRACK_DEPTH``
at its reset value of 32 with every write of ``EQ_CTRL``, so every
model-driven top-level test runs the trackers and compares their effect on
every LLR with the model. ``top_random`` writes ``EQ_CTRL`` itself with
``TRACK_DEPTH`` at 0 and runs the raw values.

The model's bit-exact path follows the tracker step by step, with the
weights and variance factors that it computes from their formulas. The
double-precision receiver runs the same trackers on its own raw values, and
the model gives the expected error that the tracked values leave at DATA n
and subcarrier k, relative to the point. That term follows the covariance
of the gain average and of the line fit at the weights in use from the
pilots' own errors: the noise, the clipping noise and the Farrow error,
which change with every symbol and are averaged, and the channel estimate's
error and the leakage kernel's residual at the pilots, which are the same in
every symbol and pass the trackers unchanged. The raw gain is referred to
k = 0 with its own symbol's slope, so it carries that slope's error times
the distance to the pilots' centre (k = 225). The tracker averages the
gains at k = 225, where that error drops out, so in the term the error of a
bin pivots at k = 225 on the tracked offset's error. ``dv/model/check_track.py``
checks the model's weight and variance tables against the table of the
specification entry by entry, and the term against a simulation of the
trackers on pilots with the model's per-pilot errors (20,000 frames, within
0.25 dB at k = 1, 225, 400 and 511 from DATA 0 to DATA 95, at 30 dB on the
flat channel and at 45 dB and +100 ppm). It also runs the model's receiver
with tracked and with raw values on eight seeds of 8-, 32- and 100-symbol
16-QAM frames at 30 dB with drive sigma 0.20, on the flat channel and at
+100 ppm, and requires the tracked values to leave no more EVM against the
data-aided reference receiver than the raw ones on average. The tracked
values gave +0.01, -0.13 and -0.18 dB on the flat channel and +0.02, -0.12
and -0.18 dB at +100 ppm, against +0.19 to +0.32 dB for raw values.

The tests list ``dv/top/tb_eq_probe.sv`` and ``dv/top/tb_pilot_probe.sv``,
which is bound to ``pvl_symbol_path`` and hands every raw pilot gain and slope of
``pg_valid`` to ``tb_top``. Each DATA symbol takes the last raw values
before its first equalized bin, and every one must equal the model's
bit-exact raw values. For each DATA symbol the testbench fits the equalized
errors ``u = e / x`` of its data subcarriers, weighted by the inverse of
the model's error at each subcarrier, to a complex gain error and a phase
slope. The slope, times ``1024 / (2 pi)``, is the applied slope less the
true one in samples, and the fit at k = 225 is the error that the gain and
slope leave at the pilots' centre.

==============================  ===========================================================
Test                            Scenario and check
==============================  ===========================================================
``top_track_bound_*``           Two frames of 104 QPSK symbols at 30 dB with ``SCO_EN`` set,
                                on the flat channel (the loop on at 0 ppm) and at +/-100 ppm,
                                in both builds. Every block of 32 subcarriers from k = 384
                                up, in every symbol from DATA 0 to DATA 100, must stay below
                                ``A q(2c) + E q(2c / 5) + 13.8 T + 2c (2 / 4096)^2``, summed
                                over its c bins, with A the clipping noise, noise and rate
                                term, E the channel estimate's error (one draw per window of
                                five) and T the tracked pilot term, one draw for the whole
                                symbol, each times the power of the point sent.
``top_track_rate_*``            Two frames of 104 QPSK symbols at 20 dB with KI = 0, so the
                                rate error that the training leaves stays for the whole
                                frame and the residual follows the loop's proportional steps.
                                The raw slope's error is the tracked one plus the raw less
                                the tracked slope of the model's bit-exact path. No symbol's
                                tracked error may exceed both the raw one and 4.89 times the
                                RMS that the model gives the tracked slope plus the fit's own
                                error, and the model's tracked RMS must never exceed its raw
                                RMS.
``top_track_qam1024_*``         Eight 1024-QAM frames at 45 dB and +/-100 ppm with
                                ``MMSE_EN`` set, four of one symbol, one of two, one of three
                                and two of four, and the bound above over the whole band of
                                DATA 0 to DATA 3.
``top_track_gain_s15``,         Six frames of 100 QPSK symbols at +100 ppm and 15, 30 and
``_s30``, ``_s45``              45 dB. The mean of the fitted error power at k = 225 over the
                                600 symbols must lie within the 1e-6 chi-square limits of the
                                model's expected value (tracked term, channel estimate and the
                                fit's own error), with the degrees of freedom of the sum by
                                Satterthwaite's rule.
==============================  ===========================================================

Each test prints per frame the blocks checked and the worst against its
bound, the slope errors of DATA 0 to 3 and of every sixteenth symbol with
the model's RMS beside them, and the gain error with its limits.

The figures of this paragraph were measured on RTL older than commit
0827e55, whose gain average is not the one described here. In
``make test`` on the RTL of commit a900e76, every LLR and report of these
tests equalled the model's bit-exact path, and so did every raw pilot value.
The worst block lay 2.20, 1.54 and 2.08 dB below its bound in
``top_track_bound_flat``, ``_plus100ppm`` and ``_minus100ppm``, and 2.21
and 2.62 dB below it in the two ``top_track_qam1024_*`` runs. The ACO runs
of ``top_track_bound_*`` failed and are listed: at +/-100 ppm the model
channel's aliasing of the zero clip lies outside every term of the bound,
and at 0 ppm one symbol that clipped hard in the upper rail exceeded three
blocks by up to 0.29 dB. A clip of one or two samples puts the same error on
every subcarrier of its symbol, while the bound takes the clipping term as
independent draws per subcarrier, so such a symbol can exceed the bound in
every block. With KI = 0 the training left rate errors of -8.1
and +10.2 ppm in ``top_track_rate_flat``, and over the six frames of the
three rate runs the tracked slope's RMS error was 0.0078 to 0.0166 sample
against 0.0219 to 0.0287 sample for the raw slope (the model gives 0.0227
to 0.0274), with no symbol worse than both the raw slope and its limit.

The RTL of commit 0827e55 has the pilot tracker described here, which
averages the gains at the pilots' centre. On it the gain error at k = 225
measured -32.3, -43.7 and -57.6 dB at 15, 30 and 45 dB in
``top_track_gain_*``, against the model's -33.3, -47.7 and -55.7 dB.
At 30 dB the measured error lies 0.43 dB inside the limit. The model's
covariance leaves out the lag that a moving residual leaves in the average
below the floor of the weights (``weakness:track-gain-lever``). In the same
run the worst block of ``top_track_bound_flat``, ``_plus100ppm`` and
``_minus100ppm`` lay 0.69, 1.73 and 1.59 dB below its bound.

On the RTL of commit 0827e55 with the trackers at their reset depth, every
frame of ``top_eq_evm_clip_*``, ``top_eq_dr14`` and ``top_eq_dr14_aco`` lies
within 0.40 dB of the reference receiver's EVM, and every report of
``top_evm_clip`` within 0.18 dB. Their LLRs equal the model's bit-exact
path. These figures come from ``python3 dv/run_tests.py`` runs of these
tests, not from a full ``make test``. Every ``tb_top`` row of
``dv/tests.list`` was run on the RTL of commit a900e76 with the trackers at
their reset depth, and passed or failed as the known issues of that commit
list, with no LLR different from the model's bit-exact path.

Header scrambling
-----------------

The model's transmitter sends the header bit h[63 - (j mod 64)] XOR p[j] on
the j-th data subcarrier, with p from seed 0x1A3, and its bit-exact chain
flips each header LLR where p[j] is 1 before it sums the copies, so the
decided header and the report's header field are compared bit for bit.
``dv/model/check_tx.py`` rebuilds the header symbol with NumPy and measures
the peak-to-average power ratio of the bipolar body, before the LED and the
zero clip, over 100 frames in each build. The plain header is the same frame
sent without scrambling.

=====  ================  =======  ===============  =======
Build  Body              Median   99th percentile  Worst
=====  ================  =======  ===============  =======
DCO    plain header      21.1 dB  24.5 dB          24.5 dB
DCO    scrambled header  10.0 dB  12.0 dB          12.3 dB
DCO    QPSK data         10.5 dB  12.4 dB          12.7 dB
ACO    plain header      17.4 dB  20.8 dB          20.8 dB
ACO    scrambled header  9.7 dB   11.6 dB          11.9 dB
ACO    QPSK data         10.0 dB  12.1 dB          12.5 dB
=====  ================  =======  ===============  =======

Every frame of every model-driven test depends on the scrambling, so these
tests check the model's transmitter, the sequencer's descrambling decoder
and the channel estimator's header replay together.

Detection threshold per build
-----------------------------

The bit-exact detection of the model was run over 200 QPSK frames at 15 dB
with a random fractional start for a range of ``XCORR_THRESH`` values. Each
figure is the number of missed frames, and a dash is a value that was not
run.

=====  ========  ======  ======  ======  ======  ======  ======  ======  ======  ======
Build  Channel   0x0800  0x1000  0x2000  0x2800  0x3000  0x3800  0x4000  0x5000  0x6000
=====  ========  ======  ======  ======  ======  ======  ======  ======  ======  ======
DCO    flat      \-      \-      \-      \-      0       \-      0       0       10
DCO    +100 ppm  \-      \-      \-      \-      0       \-      0       0       26
DCO    -100 ppm  \-      \-      \-      \-      0       \-      0       0       16
ACO    flat      200     0       0       0       7       24      35      \-      \-
ACO    +100 ppm  200     0       0       0       9       37      59      \-      \-
ACO    -100 ppm  200     0       0       0       1       24      50      \-      \-
=====  ========  ======  ======  ======  ======  ======  ======  ======  ======  ======

0x1800 was also run in the ACO build and missed no frame on any of the
three channels. Both reset values lie inside the range without a miss: the
DCO value 0x4000 between 0x3000 and 0x5000 (values below 0x3000 were not
run), the ACO value 0x1800 between 0x1000 and 0x2800. At 0x0800 the ACO
detection pairs noise marks and misses every frame.

The ``top_detect_rate_*`` tests repeat the measurement at the top with the
reset values. Both builds missed none of 200 frames on each of the three
channels, in agreement with the model. With ``XCORR_THRESH`` at the DCO
reset value 0x4000, the ACO build missed 24 (flat), 48 (+100 ppm) and 50
(-100 ppm) frames there. The same runs print the frame
starts outside 1/64 sample without judging them: 3, 48 and 50 of 200 in the
DCO build and 8, 66 and 62 of 200 in the ACO build (flat, +100 ppm,
-100 ppm). ``top_time_target_aco`` received all 504 frames of its channel
set (flat, LED corners at fs/8 and fs/4, flicker, +/-100 ppm) at the ACO
reset value 0x1800.

Timestamp and sampling-clock tests
----------------------------------

The report stamps the frame's first sample (the first sample of the short
preamble) at receiver sample B - 1152 + fine / 64. For every report the
testbench forms that value and compares it with the model's true arrival of
the same sample, which is the transmitted start mapped through the
channel's sampling clock and the frame's own fractional shift. The phase
response of the link is not part of the true start, because the receiver
removes it with the link calibration, and the channel set has no flat delay.

The model computes the calibration table from its own link: the LED
one-pole, which the channel runs at the receiver's sample rate, and a front
end that samples the light directly and adds no phase. Entry p holds the
phase of that response at k = 8(p + 1), rounded to 2^16 per turn as the
window holds it. Every timestamp test writes the 64 entries to the window at
0x300, reads a few back, and sets ``CHEST_CTRL.CAL_EN`` before the commit
that starts the run. A flat link gives a table of zeros, which is the reset
value, so it is not written. After the linear interpolation of the interface
specification, the quantized table leaves at most 3.3e-4 rad of phase error
and 0.005/64 sample of delay on the fs/8 LED channel. The model's bit-exact
fine offset follows the fine-offset arithmetic of the datapath specification,
the calibration, the header replay and the loop's end-of-frame rate with its
weight included, and is compared in every frame. The fit rate of report beat
0 is compared with the model's in the same frames. Every stamp is also
compared with the true start.

Each timestamp test prints, for each channel, the mean, RMS and worst stamp
error, the mean and RMS of the fit's error before the final rounding to 1/64
sample, and the RMS that the fit's own variance predicts. The model forms
that prediction for each frame (``pvl_model_fine_rms``). It takes the noise
of one symbol's delay from the double-precision receiver's channel and noise
estimates, to first order in the noise of each bin, for the blend of the
lag-32 and lag-256 delays of a training symbol and for the lag-32 delay of
the header replay. It gives each DATA pilot error 32 times the variance of a
training symbol, as the rate-weight script does, follows the loop at its
programmed gains, and combines the sources with the fit's weights, the rate
weight W that the fit uses and the distance of 2547.5 - BACKOFF samples from
the first sample to the centroid. The rounding to 1/64 sample, which adds
0.29/64 sample RMS for a start that is uniform over a sample, is not part of
the prediction. A test fails when the fixed-point fit or the prediction is
missing for a stamp.

The slip tests read the net shift D_n of each data symbol from the clock of
its EOS beat, with ``tready`` always high, as every SCO test does. Each
change of D_n from one symbol to the next (and from zero before data symbol
0) is one commanded slip (+1) or insert (-1), and a larger change fails the
test. The slips and inserts counted this way must equal those of the
frame's report exactly, and their sums over the run must equal ``SLIPS``
and ``INSERTS``. D_n must stay within 0.5 + 4/32 sample of the drift since
the first training body, (4352 + 1088 n) times the SCO, which allows four
times the RMS residual timing error of the SCO target. A run without any
slip or insert fails.

============================  ===================================================================
Test                          Scenario
============================  ===================================================================
top_time_target,              the frame-start target in one run per build: 84 QPSK frames at the
top_time_target_aco           minimum guard and 15 dB on each of six channels (``flat``,
                              ``led_corner_fs8``, ``led_corner_fs4``, ``ambient_flicker`` with
                              100 and 120 Hz flicker, ``sco_plus100ppm``, ``sco_minus100ppm``),
                              504 frames in all. ``SCO_EN`` is set on every channel, as a
                              receiver that cannot know the lamp's clock offset must run.
                              The design is reset and the model rebuilt with the next
                              seed between channels. Frame lengths cycle through 1, 3,
                              1, 8, 1 and 20 data symbols, so half the frames of every channel
                              have one data symbol. The test prints the share of stamps within
                              1/64 sample for each channel, for its one-symbol frames and for all
                              frames, and fails when fewer than 99% of all stamps are within
                              1/64 sample or a frame of a channel has no report
top_timestamp_*               100 one-symbol frames (250 on the fs/8 LED channel) on one
                              channel each at 15 dB, with the calibration programmed, judged
                              at 99% of their own frames. ``SCO_EN`` is clear on the channels
                              without a clock offset, except that
                              ``top_timestamp_flat_loop`` runs the flat channel with
                              ``SCO_EN`` set
top_timestamp_fraction_*      the TRAIN1 body swept across one receiver sample in 32 steps
                              at +100 or -100 ppm and 30 dB, once with one and once with eight
                              data symbols (64 QPSK frames). B is the accepted first peak and
                              the second peak, 1,087 to 1,089 samples later, only accepts the
                              pair, so the stamp must follow the fraction through B and the
                              fine offset. Every stamp must lie within 1/128 sample (the
                              rounding) plus four times the RMS that the model predicts for
                              the frame's fit
top_slip_cp_first,            four QPSK frames of 24 data symbols at 30 dB. The SCO is chosen so
top_slip_cp_last,             that the drift since the first training body reaches half a sample
top_insert_cp_first,          exactly at the first sample (+93.006 ppm) or the last sample
top_insert_cp_last,           (+91.929 ppm) of the CP of data symbol 1, with the opposite sign for
top_slip_cp_first_aco,        inserts. The decision for that symbol is then as close to the
top_insert_cp_last_aco        boundary as the loop allows. Slips and inserts are counted as
                              above, in the DCO build and for one case of each kind in the ACO
                              build
top_sco_sweep_*_flicker,      the SCO sweep at +100 and -100 ppm with the flicker of
top_sco_sweep_*_step          ``ambient_flicker``, or with an ambient step of 0.05 in the middle
                              of data symbol 1000
============================  ===================================================================

Results of the last run of ``top_time_target`` and ``top_time_target_aco``,
with ``SCO_EN`` set on every channel and the model's SCO path bit for bit.
Errors are in 1/64 sample. "One-symbol" counts the stamps of the 42
one-symbol frames within 1/64 sample, "fit" is the error of the fit before
its rounding, and "predicted" the RMS that the model gives for the same
frames:

=================  =====  =========  ==========  ======  =====  =====  ========  ==========
Channel            Build  Within     One-symbol  Mean    RMS    Worst  Fit RMS   Predicted
=================  =====  =========  ==========  ======  =====  =====  ========  ==========
flat               DCO    69 of 84   32          +0.07   0.78   2.54   0.73      0.75
LED corner fs/8    DCO    56 of 84   28          -0.10   1.00   2.24   0.91      0.91
LED corner fs/4    DCO    64 of 84   28          +0.02   0.86   2.44   0.80      0.78
flicker            DCO    60 of 84   29          +0.12   0.84   2.48   0.80      0.75
+100 ppm           DCO    60 of 84   34          -0.04   0.81   1.75   0.75      0.75
-100 ppm           DCO    67 of 84   32          -0.06   0.80   2.01   0.72      0.74
all                DCO    376/504    183/252
flat               ACO    58 of 84   29          -0.03   1.01   2.64   0.98      0.90
LED corner fs/8    ACO    56 of 84   29          -0.01   1.07   3.05   1.08      1.08
LED corner fs/4    ACO    58 of 84   30          -0.11   0.89   2.24   0.85      0.92
flicker            ACO    57 of 84   28          +0.05   0.88   2.03   0.85      0.91
+100 ppm           ACO    56 of 84   26          +0.12   1.06   2.73   1.05      0.91
-100 ppm           ACO    56 of 84   26          -0.06   0.95   3.17   0.95      0.92
all                ACO    341/504    168/252
=================  =====  =========  ==========  ======  =====  =====  ========  ==========

Both builds miss the 99% target (74.6% and 67.7%). With the loop on, a
frame of up to 20 data symbols takes most of its fit rate from its own
three symbols on every channel (weakness:fine-short-frames), so the
predicted RMS is about three times the variance of one training symbol
(0.74 to 0.91/64 sample in the DCO build, 0.90 to 1.08/64 in the ACO
build). The fit's own error agrees with it within 10% on every channel
except +100 ppm in the ACO build (1.05 against 0.91/64, 15%), and its mean
lies within 0.15/64 sample. The rounding of the offset to 1/64 sample adds
0.29/64 sample RMS. For a Gaussian fit error, the predicted RMS and the
rounding put 21% to 30% of stamps per channel outside 1/64 sample in the
DCO build and 29% to 37% in the ACO build, so 77% and 69% of the run are
expected within, against 74.6% and 67.7% measured.

The single-channel tests below show the channels without a clock offset
with ``SCO_EN`` clear. There the fit's own error agrees with its predicted
RMS (0.44 times the variance of one training symbol), and the rounding, as
large as the fit, leaves about 0.9% of stamps outside 1/64 sample where the
fit alone would leave 0.05%. The target is not judged with the loop off,
because a receiver cannot know that a lamp has no clock offset.

Every LLR of both runs equals the model bit for bit, and so do the fine
offsets, the fit rates and the loop rates. Frames 0, 53 and 69 of the fs/8
LED channel in the DCO build exceed the hard-decision limit of the
double-precision receiver (worst 3.5e-4 against 1.3e-4 in frame 53). Their
LLRs equal the fixed-point model's, so the design follows its specification
there. The double-precision receiver applies a common pilot gain and no
pilot slope, and at 15 dB the per-symbol slope from six pilot pairs turns
the weak subcarriers above k = 256 of that channel. In a probe of the model
over 40 frames of eight QPSK symbols, the fixed-point chain made 97 errors
against 32 of the double-precision receiver, and 46 with its pilot slope
held at zero.

The fit rate of beat 0 equals the model's in every report of both runs,
and so do the slip counts. In a one-symbol frame the design and the model
run DATA 1 as a data body, as the datapath specification (Resampler) says,
because ``hdr_done`` comes after DATA 1 has begun. A model that ends such a
frame with the FLUSH in the slot of DATA 1 differs in the slip counts of 14
frames of each build at +/-100 ppm.

The single-channel tests of one-symbol frames gave the figures below, and
every fine offset, loop rate and fit rate in them equals the model.
``top_timestamp_flat`` misses the 99% of its frames by one stamp (a known
issue), and ``top_timestamp_ambient_flicker`` and the two fraction sweeps
pass:

===================================  ==============  ======  =====  =====  ========  ==========
Test                                 Within 1/64     Mean    RMS    Worst  Fit RMS   Predicted
===================================  ==============  ======  =====  =====  ========  ==========
top_timestamp_flat                   98 of 100       +0.02   0.42   1.20   0.29      0.29
top_timestamp_led_corner_fs8         242 of 250      +0.05   0.46   1.29   0.35      0.35
top_timestamp_ambient_flicker        99 of 100       -0.05   0.45   1.08   0.29      0.28
top_timestamp_sco_plus100ppm         79 of 100       -0.00   0.85   2.19   0.82      0.75
top_timestamp_sco_minus100ppm        77 of 100       +0.18   0.87   2.34   0.79      0.75
top_timestamp_flat_loop              79 of 100       -0.04   0.86   2.32   0.80      0.75
top_timestamp_fraction_plus100ppm    64 of 64        +0.01   0.48   0.63   0.16      0.13
top_timestamp_fraction_minus100ppm   64 of 64        -0.08   0.46   0.63   0.18      0.13
===================================  ==============  ======  =====  =====  ========  ==========

In the fraction sweeps (30 dB) every stamp lies within its limit, at every
position of the TRAIN1 body across the sample, with one and with eight data
symbols, so the stamp follows the fraction through B and the fine offset as
it should. Their stamp errors take only the values +0.63 and -0.37/64,
because the true starts of the sweep lie on a 1/32-sample grid.

How often a 99% check of its own frames fails follows from the predicted
fit RMS and the rounding, which put 0.93% of stamps outside 1/64 sample on
the flat channel, 0.88% on the flicker channel and 2.3% on the fs/8 LED
channel. Over 100 frames the first two therefore fail on about one stream in
four, and more frames do not settle them, since their expected share lies
within 0.12 point of the 1% limit (a verdict three standard deviations
clear of it would take some 80,000 frames). The fs/8 LED channel failed on
two streams in three at 100 frames, so ``top_timestamp_led_corner_fs8``
runs 250 frames, over which it fails on about 93% of streams. That run took
228 seconds on the shared machine against 50 to 90 seconds for 100 frames,
which is still shorter than a ``top_random_*`` row. The tests of
+/-100 ppm, whose expected share outside is some 20%, fail on every stream.

On a machine shared with other runs, ``top_time_target`` and
``top_time_target_aco`` took 349 and 333 seconds, the six
``top_timestamp_*`` tests of 100 frames 103 to 194 seconds and the two
fraction sweeps 107 and 129 seconds, so on eight cores the timestamp tests
take about as long as the longest of them, some five minutes.

The four slip and insert cases count 12 slips or inserts exactly in the DCO
build, and so do both ACO cases. The SCO sweeps with flicker and with the
ambient step give an RMS residual timing error of 0.0087 to 0.0098 sample
after equalization and 0.0086 to 0.0091 sample at the loop input.

With the model's SCO path, the SCO sweeps (2,000 symbols), the slip and
insert cases, ``top_lfix_sco``, ``top_sco_qam1024``, ``top_eq_mmse_sco``,
``top_eq_leak_*``, ``top_eq_sco_table_*`` and ``top_eq_invariant_sco_*``
equal the model in every LLR, fine offset, loop rate, fit rate and slip
count, and so do ``top_detect_rate_*``. In every test with the equalizer
probe each compared DATA bin equals the bit-exact path in its point and its
``eq_snr`` word.

The error that every symbol of a frame shares can stand 4 to 6 dB above the
expected drift-leakage residual (at k = 433 to 440 of the +100 ppm frames,
-39.3 dB against -43.8 dB). That shared error is the frame's own residual
in H, which the equalizer section describes as one draw per frame, so the
bounds take it as one draw, as they take the estimate's error. With the
chi-square margin of an error that each symbol draws anew,
``top_eq_invariant_sco_plus100ppm`` and two of the eight
``top_eq_leak_band_*`` runs fail there. All ten runs pass. On the streams of the listed seeds the worst bin of
``top_eq_invariant_sco_plus100ppm`` lies 1.9 dB below its bound.

The header of every frame is nearly the same, so its leakage is one draw
for the run, and where it dominates the noise (from k = 257 up at 30 dB)
the expected leakage of a random header lies up to 1.2 dB from the measured
ratio, against a margin of 0.6 to 0.9 dB from the spread of the frames.
The 30 dB header runs therefore compare each block's ratio with the
model's header drift error of each frame. The model's ratio at k = 385 to
448 of ``top_eq_header_s30_minus100ppm`` is then -0.21 dB against -0.25 dB
measured, and 0.79 dB with the leakage of a random header. All four DCO
header runs pass. The two ACO runs at 30 dB fail on single subcarriers and
blocks from k = 129 up, where the measured error exceeds the model's terms
by about -30 dB: the model clips the drifting ACO waveform at the receiver's
sample times, and the zero-clip distortion above fs/2 aliases onto the odd
subcarriers (see the known issues), which neither the header's SNR nor the
model's terms hold. The effective SNR of a header bin follows the
specification there, and the stimulus is at fault.

In ``top_eq_sco_table_*`` (1024-QAM at 45 dB with ``MMSE_EN`` set) the
clipping noise is small and the clip term has no bits to spare, so a step
in kc moves kq by one unit. The model interpolates the clip unit's tables
with truncation and takes ``ones`` of ``M1u - M1l``, as the specification
does. A model that rounds there and takes the magnitude leaves a few LLRs
per frame one step smaller than the design, also on the flat channel with
``SCO_EN`` clear, with every point equal and the SNR word one step lower in
a few percent of the bins of about a third of the symbols. The clip tests
with more clipping do not show the difference.

With ``SCO_EN`` and ``MMSE_EN`` set, a model whose rate term holds only the
interpolation table leaves LLRs a step off in every frame of
``top_eq_mmse_sco`` and ``top_eq_sco_table_*``. The model forms the term
as the equalizer section states: ``TI[k] + TR[512 g + k]`` for a DATA bin
at the loop's rate after the update at DATA n + 2, and ``TH[k]`` for a
HEADER bin at the clamped initial rate, which is in force when the header's
first bin reaches the equalizer. All three tests equal the model in
every compared LLR and pass.

Top-level reset and register tests
----------------------------------

``top_reset`` and ``top_reset_aco`` run ``tb_reset`` in the two builds from a
random initial state. The scenarios run in this order:

#. Power-on reset with samples on the ADC, random ``tready`` on both streams
   and an APB read in its access phase. The read must complete in the second
   clock after release, and of the saturated codes presented up to and
   including that clock only the one in the second clock may be counted in
   ``SAT_TOTAL``.
#. Reset values of every register, TIA table entry and calibration table
   entry (``XCORR_THRESH`` per build), the gain code after
   reset, access types (SH, RW, RO, W1C, W1S), byte strobes, ``PSLVERR`` on
   unmapped and unaligned addresses with a zero read, one wait state on the
   LUT and table windows and none on registers, refused partial-strobe window
   writes and loading-table entries above 10. Calibration entries read back
   what was written, in bits 15:0. The TIA and calibration windows read bits
   31:16 as zero, honour byte strobes and take no wait state.
#. LUT and table windows in the bank that the committed selects do not use,
   across commits that swap the banks and one that keeps them.
#. Commits while disabled (taken at once, even with the ADC stalled) and on
   an idle enabled link. With the ADC stalled the commit stays pending, the
   committed ``MANUAL_CODE`` does not reach ``m_gain_code``, and a second
   ``COMMIT``, shadow writes, TIA and calibration writes and window writes
   get ``PSLVERR`` and change nothing. A calibration write before the commit
   reads back at once from its shadow copy. Once samples flow, ``COMMIT_PENDING`` must clear
   within 2100 clocks and the new gain code appears with one strobe.
#. A soft reset with a commit pending, and ``SOFT_RESET`` with ``COMMIT`` in
   one write.
#. Soft reset and disable on an idle link. Every sample presented around the
   request must be accepted, the first APB access after it must complete, and
   the shadow registers, TIA and calibration entries, window contents and
   ``IRQ_ENABLE`` keep their values.
#. A clean frame, then soft reset, disable, and soft reset with a commit
   pending while a frame is in flight. Each frame flushed before its header
   gets one report with the ``ABORTED`` status and sends no LLR beat.
#. Soft reset and disable while the LLR header beat is presented on a
   stalled stream. The header beat is held, one abort beat with ``tlast``
   follows it, and the report carries ``HDR_OK`` and ``ABORTED``.
#. Soft reset and disable with a report beat presented, after none or some
   of the report has been taken. The presented beat is held and an abort beat
   with ``tlast`` follows it.
#. ``rst_n`` while a frame is in flight, while a report beat waits on a
   stalled stream, and while idle, each with an APB access whose access phase
   meets the first reset clock. A write held through reset must land.
   Registers must read their reset values, no beat may follow, and a clean
   frame after the last reset must be received whole.
#. A soft reset written when the frame's first training body is 24 samples
   into the ADC, so that detection forms that body's peak (111 samples after
   the flush in both builds, seen once with a probe of the peak strobe)
   before its timebase history is refilled. As the detection specification
   requires, the frame gives no LLR beat, no report and no count in
   ``CNT_FRAMES``, and a clean frame after it is received whole.

``top_reset_commit`` and ``top_reset_commit_aco`` run ``tb_reset`` with
``+commit=flush``: after the register and bank scenarios they enable the
receiver without a commit, stall the ADC and write ``COMMIT`` in the same
``CTRL`` write as the clearing of ``ENABLE``, then, with the receiver
disabled, in the same write as ``SOFT_RESET``. Before each write the bank
selects are swapped in the shadow copy. By the interface specification
(Commit, and Requests that meet) the flush acts in the clock after the write
and the disabled receiver takes the commit at once, so two clocks after the
write ``COMMIT_PENDING`` must read clear with ``EPOCH`` toggled,
``COMMIT_DONE`` must be set, ``CTRL`` must read zero and the LUT and table
windows must address the other bank. A clean frame follows.
``top_reset_commit_enable`` (``+commit=enable``, DCO) enables with a commit
on a stalled ADC and ten clocks later writes ``SOFT_RESET``, the clearing of
``ENABLE`` and ``COMMIT`` in one write, with the same checks.
``top_reset_commit_soft`` (``+commit=soft_reset``, DCO) writes ``SOFT_RESET``
with ``ENABLE`` kept on a running link and ``COMMIT`` in the very next APB
access, so the AFE can take the commit two clocks after the flush.
``COMMIT_PENDING`` must read set for the first 2048 clocks after the write,
because the tagged sample must pass the 2048-sample buffer, and then clear
within 2100 clocks with ``COMMIT_DONE`` set.
``top_reset_lut_write`` and ``top_reset_lut_write_aco``
(``+commit=lut_write``) write eight LUT window words right after a swap of
``LUT_BANK`` committed while disabled, and again right after a soft reset
that completes a pending swap taken by the AFE. Samples of the old epoch
still read the window's bank for a while, so each write must wait for the
bank and then land, and every word must read back. Before the second commit
the test lets 2,200 clocks of samples pass, so that no sample two epochs
old is still in the sample buffer (``weakness:epoch-alias`` in the known
issues). In all six tests the sequencer's ``commit_drained`` must pulse at
most once around the flush (``a_drained_pulse``), and in every test with
the sequencer checker bound a pulse must end a drain that the register
file waits for, or come within two clocks of a flush (``a_drained_owed``).
Both follow the datapath specification (Gap and commit drain).
``seq_directed`` checks the full drain of an epoch change three clocks after
a flush.

Random top-level regression
---------------------------

``top_random_s1`` to ``top_random_s4`` (DCO) and ``top_random_aco_s1`` to
``top_random_aco_s4`` (ACO) run ``tb_top`` with ``+test=top_random`` on fixed
simulator seeds. Each run starts every register of ``pvl_top`` from random
values (``@random-init``) and every RAM word, and the read register of every
RAM model, from a seeded random fill (``+ram_random_fill=SEED``). All bound
checkers are on, and the scenario, stream checkers and APB tasks are those of
the other ``tb_top`` tests.

A run is a series of segments (``+segments``, 24 in the listed rows). Each
segment builds a new model stream and draws:

* a channel from flat, LED corner at fs/8 and fs/4, 100/120 Hz flicker and
  the ambient step, and either no clock offset with ``SCO_EN`` clear or an
  offset uniform in -100 to +100 ppm with ``SCO_EN`` set;
* 30 to 45 dB SNR, four random loading tables (a quarter of the entries
  zero), the initial ``LLR_SCALE``, ``LUT_EN`` (identity LUT) and ``MMSE_EN``;
* three to six frames, each with a random ``MOD`` (0 to 10) and table, 1 to 4
  symbols in 70% of frames, 5 to 16 in 22% and 17 to 120 in the rest, and in
  ``+long_frames`` segments of the run (three in the listed rows) one frame of
  600 to 2000 symbols. A third of the guards are the 4352-sample minimum, so
  frames follow back to back, and the others are up to 30,000 samples longer. A
  quarter of the frames are preceded by a burst that repeats at lag 512 (a
  false alarm);
* the ``tready`` rate of each stream (70 to 100% for LLRs, 10 to 100% for
  reports) and, in half of the segments, one stall of the LLR stream that
  outlasts the 640-beat buffer in a frame of ``MOD`` 4 to 10 that has a frame
  behind it. That frame must end in an abort beat with ``LLR_DROP`` in its
  report, and the next frame must arrive whole.

While the frames run, APB traffic reads status, counters and shadow
registers at random samples, and at random points inside data symbols or
in guards clear of the next preamble it writes random words into the
inactive LUT and table banks and reads them back, then changes a random
set of ``LLR_SCALE``, ``LUT_EN``, ``LUT_BANK`` (after reloading the
inactive bank), ``TABLE_BANK`` (likewise) and ``MMSE_EN``, and commits. A
shadow write or a second ``COMMIT`` while the commit is pending must get
``PSLVERR``, and ``STATUS.EPOCH`` must toggle once it clears. The model
records each commit, so every frame is compared under the settings of its
own epoch.

Each segment ends with a tail frame that is not checked. ``rst_n`` is
asserted for 2 to 24 clocks at a random sample of it, mostly while its beats
and report leave, with ADC samples and random ``tready`` throughout. An ID
read is placed with its access phase in the first clock after release (held
by ``pready`` low), with its setup phase there, or one clock later. Control,
status, counters and ``LLR_SCALE`` must then read their reset values, and
the next segment's first frame must be found at the right sample, which
shows that the sample presented in the first clock was not accepted.

Every LLR beat is compared with the model's bit-exact path, and so are the
boundary, fine offset and statistics beats of every report with ``HDR_OK``
alone, the fine offset and fit rate of every report, and the loop rate and
the slip and insert counts of every report with ``SCO_EN`` set. A beat or
field for which the bit-exact path has no value fails the test, also when
the report of a dropped frame leaves before the model has the frame's last
sample, in which case its fine offset, fit rate, loop rate and counts are
compared once it has. While the frames run, ``IRQ_ENABLE`` holds
``LLR_DROP`` alone, and the clock in which ``irq`` rises, less two, is
given to the model as the drop clock of the stalled frame (interface
specification, Dropped frames). The model then follows the rules of that
section: it flushes the first data symbol whose body begins after the stop,
reports the loop's rate at the capture clock and the first fit, and counts
a slip or insert made after the capture in the next frame's report. A run
without the expected ``irq`` fails. The log prints
every segment's settings, each commit, each reset and, for every frame, its
index, length, ``MOD``, table, clock offset, channel and result. The summary
counts the frames with ``SCO_EN`` clear that match, the frames with
``SCO_EN`` set that fail only for want of a model value, and any other
mismatch. The ``+random_*`` plusargs fix one setting each (channel, offset,
SNR, ``MOD``, ``LLR_SCALE``, ``LUT_EN``, ``MMSE_EN``, the ACO ``LUT_BIAS``,
``CLIP_LEVELS``) and turn off stalls or commits, and ``+random_first`` and
``+random_last`` run a range of segments alone, because each segment draws
from its own seed. This is how a failing frame is reduced.

The regression does not cover commits of the other shadowed registers,
because the model applies ``ADC_OFFSET``, the detection thresholds,
``FINE_REF``, ``LUT_BIAS``, ``BACKOFF``, the smoothing and ``BIAS`` when they
are written rather than from the frame's epoch. Nor does it cover the AGC,
gain changes between frames, the link calibration table, header errors and deadlines, the cut frames of the
candidate-drop scenarios, report discards, soft reset and disable, ADC
stalls, LED nonlinearity or clipping channels, or SNR below 30 dB. The
statistics beats of a dropped frame are not compared, because the interface
specification does not fix them to the bit. In the ACO build the identity LUT runs with
``LUT_BIAS`` 0x4000, because with 0 it clamps the samples below the dark
level, which the double-precision receiver behind the hard-decision limit
does not do.

A run simulates 7 to 9 million clocks. The simulator took about 35 seconds
for the 2.2 million clocks of ``top_nsym_2000``, so the eight runs need
about three minutes on eight cores; on the shared machine, at a load of six
jobs a core, each took 3 to 12 minutes.

In the listed runs every frame matches the model in every LLR and in every
compared report field: 496 of 496 with ``SCO_EN`` clear, also with
``MMSE_EN`` set and the clip rails moved, since the model truncates the clip
unit's table interpolation as the equalizer section states, and 375 of 375
with ``SCO_EN`` set. An LLR drop ended 109 frames, 47 of them with ``SCO_EN``
set. The loop rate, fine offset, fit rate and slip counts of each of their
reports, and the slip counts of the report after it, equal the model's. In
all 47, ``rs_stop`` came 185 to 629 clocks after the last processed body
began and 459 to 903 clocks before the FLUSH, so the drop rules are checked
away from their clock-exact edges only (the 2063, 2081 and 2092 clocks of the
interface specification, and ``irq`` two clocks after the drop clock), and no
drop came after DATA N - 1 began. All eight rows pass. No assertion fired, no
abort or report was missed or misplaced, and every reset, every one of the
226 commits, every bank swap and every refused access behaved as the
interface specification states. One of those commits clears ``LUT_EN``
during the data of a frame of 1,962 symbols at +36.6 ppm
(``top_random_s1``, segment 20), whose last body the loop moves 78 samples
past the frame's nominal end. The gap hold of the datapath specification
(Gap and commit drain) keeps that commit until the body has passed. In a run
of the RTL without the hold, the commit was taken 8 samples after the
nominal end, the raw samples of the last body from there on passed the LUT
with ``LUT_EN`` clear, and 2,068 LLRs in the 495 beats of the last symbol
differed from the model. The
checker of the hold was bound in ``top_random_aco_s3``,
``top_random_aco_s4`` and a second run of ``top_random_s1``, and not in the
other five runs. The runs took 288 to 841 seconds each, four at a time on
the shared machine (``python3 dv/run_tests.py
--filter '^top_random' --jobs 4``).

``top_random_aco_s1_s2115`` runs ``top_random_aco_s1`` on the streams of
``+stream_seed=2115``. In its segment 11 a peak is formed in a burst's
window a few samples before that window runs out. The window must take the
peak's extension from the sample that forms it, so no false alarm is counted
and the window stays open until the peak is stored. The test passes.

Cover points
------------

The functional cover points below are reached by directed scenarios, and the
log of each test names the scenario as it starts.

=============================================================  ==============================
Cover point                                                    Tests
=============================================================  ==============================
``rst_n`` while idle, in mid-frame, with a beat presented      top_reset, top_reset_aco
APB access in the first reset clock and held through reset     top_reset, top_reset_aco
APB access in the first clock after reset                      top_reset, top_regs, regs_directed
ADC sample in the first and second clock after release         top_reset, top_reset_aco
Soft reset and disable while idle and in mid-frame             top_reset, top_reset_aco
Soft reset with a commit pending, taken or not taken           top_reset, regs_directed,
                                                               seq_directed
Flush with an LLR beat presented                               top_reset, llr_out_directed
Flush with a report beat presented and in mid-report           top_reset, stats_report_directed
Commit while disabled, on an idle link and inside a frame      top_reset, top_reset_aco
Commit at random clocks of the sample stream                   afe_front_random
Fine gain clamped at 4 or more and at the rounding carry       afe_front_gain_clamp
AGC step issued in the slot of frames ended early and late,    afe_front_random
after a failed header at ``GAIN_DELAY`` and ``SETTLE`` 200
and after a header timeout, dropped after a late
``frame_end`` and while the gap stays shut past the slot,
and no step over quiet and loud guards
Fit rate of a failed header at both 22-bit limits              chest_fine_rate_clamp
``PSLVERR`` for each refusal rule                              top_reset, top_regs, regs_directed
LLR buffer overflow during a 1024-QAM symbol                   llr_out_directed, top_llr_drop
Report stream stalled across three frames                      stats_report_directed,
                                                               top_rpt_stall
Header CRC error and header field error                        top_hdr_crc, top_hdr_field
Header slot without a header                                   top_hdr_missing,
                                                               top_hdr_missing_aco
Header deadline with no header, a partial header, an ADC       seq_directed, seq_seed2,
stall and a pending commit, decision in the deadline clock     seq_aco, top_hdr_timeout,
                                                               top_hdr_timeout_aco,
                                                               top_adc_stall, top_adc_stall_aco
Third candidate while two frame records are in use             seq_directed, regs_directed,
                                                               top_cand_drop, top_cand_drop_aco
Candidates while a record that has ended waits to report       top_cand_drop_record,
                                                               top_cand_drop_record_aco
Held frame that times out before the frame ahead of it ends    top_hdr_timeout_held,
                                                               top_hdr_timeout_held_aco
Calibration table in the shadow only, committed inside a       top_cal_commit,
frame, CAL_EN cleared and set again by later commits           top_cal_commit_aco
LUT window read in every clock around a bank swap              lut_random, lut_seed2,
                                                               regs_directed, top_lut_swap,
                                                               top_lut_swap_aco
Header clipped at both rails                                   top_hdr_clip, top_hdr_clip_aco
Commit inside a short preamble and between frames              top_commit_preamble,
                                                               top_commit_scale
Commit during a long frame whose last body drifts past its     top_commit_lut_sco,
nominal end (+100 ppm)                                         top_commit_lut_sco_aco
Slips and inserts around the half-sample boundary              resampler_frames
Held frame dropped 38,000 samples after its watch sample       resampler_frames,
                                                               resampler_gaps
False alarm just before a real preamble                        detect_frames, detect_aco,
                                                               top_false_alarm
Flush early in the training body, so that its first peak       detect_frames, top_reset,
forms before 127 samples refill the timebase history           top_reset_aco
Candidate table emptied when its entries age out, then a       detect_age
training peak 1,088 samples modulo 2^16 after the aged-out
entry
Peak decided at m + 2 (mark at m) 0, 3 and 7 samples before    detect_window_edge
its window runs out, and one sample after it ran out
Window whose last extension comes from a peak formed five      detect_spacing
samples after the previous one
Gain change between back-to-back frames                        top_gain_change,
                                                               top_agc_guard,
                                                               top_agc_guard_aco,
                                                               top_agc_settle,
                                                               top_agc_settle_aco
``rst_n`` under frame traffic with random ``tready`` and an    top_random_*, top_random_aco_*
APB access across the release
Commits with bank swaps at random points of data and guards    top_random_*, top_random_aco_*
LLR stall past the buffer followed by a clean frame            top_random_*, top_random_aco_*
Random register and RAM contents at the start of a run         top_random_*, top_random_aco_*
Ambient step inside a frame                                    afe_front_random,
                                                               top_ambient_step,
                                                               top_lut_ambient_step,
                                                               top_lut_ambient_step_aco
LLR drop on the first and the last beats of a symbol's writes  top_drop_edges*
Commit held by the gap hold with a drift near its bound        top_gap_hold_*
``rst_n`` with both streams stalled, then a held access        top_reset_stalled,
                                                               top_reset_stalled_aco
=============================================================  ==============================

The covergroups of ``dv/coverage/pvl_cover.sv`` count the cover points of
the plan in ``make coverage``. Each is bound to the unit that owns its
signals, so a unit test and a top-level test of either build both count, and
a new test counts without any change to the covergroups. Every bin must be
hit by at least one test of the list. Each covergroup is sampled by a call
of its ``sample()`` with the values as arguments, from a block clocked on
the rising edge like the design. Verilator evaluates a covergroup's own
clocking event after the nonblocking updates of that edge, so a covergroup
sampled there would see a one-clock pulse or a register cleared in that
clock with its new value, and would miss the dropped candidate and the gain
change between back-to-back frames although their tests reach them. The
loop's phase noise at 30 dB is about 0.01 sample, or about 100 samples of
drift at 93 ppm, so ``cg_slip`` places the crossing only to within tens of
samples; ``top_slip_cp_first`` and ``top_slip_cp_last`` land at 85 to 120
and 23 to 39 samples.

========================  ==============================================  ====================================
Covergroup (unit)         Bins, and when the covergroup samples           Tests meant to hit it
========================  ==============================================  ====================================
``cg_modulation``         ``MOD`` 0 to 10 in each build, at every good    top_mod_sweep, top_table,
(demapper)                header                                          demapper_dco, demapper_aco
``cg_table``              ``TABLE`` 0 to 3 in each build, at every good   top_table, demapper_dco,
(demapper)                header with ``MOD`` 0                           demapper_aco
``cg_slip``               slip and insert, each decided with the half-    top_slip_cp_*, top_insert_cp_*
(resampler)               sample crossing 0 to 63 samples of drift
                          before the next body (``cp_last``) or 64 to
                          127 (``cp_first``), from the excess phase over
                          the loop's rate, at the decision for a HEADER
                          or DATA symbol
``cg_llr_stall``          a stalled beat and a dropped symbol, while the  top_llr_drop, llr_out_directed
(LLR output)              symbol being written carries 10 bits on a
                          subcarrier
``cg_false_alarm``        a candidate within 8,192 samples after a        top_false_alarm, detect_frames,
(detection)               false alarm                                     detect_aco
``cg_gain``               a gain change between two frames less than      top_gain_change
(AFE front)               16,384 samples apart, at the second frame's
                          start
``cg_agc``                an AGC step issued inside its frame's slot and  afe_front_random,
(AFE front)               one dropped because the slot has passed         afe_front_random_init
``cg_ambient``            a data symbol's background (``lutp``) that      top_ambient_step,
(AFE front)               differs by 256 or more from the frame's first   top_lut_ambient_step_*,
                          (training and header) background, at every      afe_front_random
                          entry until the next ``frame_start``
``cg_header``             CRC error, field error and header timeout, at   top_hdr_crc, top_hdr_field,
(sequencer)               every frame record                              top_hdr_timeout, seq_directed
``cg_drop``               a dropped candidate                             top_cand_drop, seq_directed
(sequencer)
``cg_commit``             a ``COMMIT`` request while disabled, on an      top_reset, top_reset_commit*,
(AFE front)               idle link, inside a preamble, inside a frame    top_commit_preamble, top_commit_scale,
                          and in the gap at the end of a frame            top_cal_commit, afe_front_random
``cg_swap``               the datapath's LUT bank changing to bank 0 and  top_lut_swap, lut_random
(LED LUT)                 to bank 1
``cg_report_stall``       a frame record that arrives while the report    top_rpt_stall,
(statistics report)       stream is stalled                               stats_report_directed
========================  ==============================================  ====================================

Coverage
--------

``make coverage`` runs in ``make ci``, after ``elab`` and before ``formal``.
It runs the tests of ``dv/coverage/ci_tests.list`` and
``dv/coverage/ci_extra.list`` in Verilator, with line, branch and covergroup
coverage, and merges the results of both builds.
``make coverage-full`` runs every test of ``dv/tests.list`` in the same way.
Both are held to the same targets, and the report names the list it ran and
how many tests that was. Each build and test is run the same way in both,
so a test that ``make coverage`` runs gives there the database it gives in
``make coverage-full``.

The coverage list is generated by ``dv/coverage/choose_tests.py`` from the
databases and CPU times of a whole pass of ``make coverage-full``, and its
header names the commit of that pass. The script takes the tests one at a
time, each time the test that reaches the most line points, branch points and
bins not yet reached per CPU second, where the CPU time of a testbench build
counts with the first test that needs that build. It stops when the chosen
tests reach every point and bin outside the exclusions that the whole pass
reaches, and then drops every chosen test that the others cover. With
``--max-test-cpu SECONDS`` it chooses no test longer than that, and the list's
header names every point that only the longer tests reach.

``dv/coverage/ci_extra.list`` is kept by hand. It names tests that
``make coverage`` runs beside the generated list, one a line, each with the
point it adds after a ``#``, and the run fails when a line has no reason or
names a test that ``dv/tests.list`` does not hold. You add a test there when
it reaches a point that the generated list leaves out, or when it was added
after the pass that chose the list. When the list is generated again,
``choose_tests.py`` starts its choice from these tests, keeps them whatever
their CPU time and writes them into ``ci_tests.list`` with a note. A test
named in both files runs once.

The committed list was chosen with ``--max-test-cpu 600``. It leaves out the
long statistical runs (``top_time_target*``, ``top_sco_sweep*``,
``top_timestamp*``, ``top_detect_rate*``, ``top_gap_hold*``,
``top_nsym_2000``, ``top_track_gain*`` and ``top_random*``) and every other
test whose points the chosen ones also reach. Of all the points and bins of
the whole pass, it misses one branch: the candidate table of
``pvl_detect.v`` emptied when its entries age out (line 476), which in that
pass only the four ``top_random_aco_*`` rows reach, at 1,300 to 1,600 CPU
seconds each. ``ci_extra.list`` adds ``detect_age`` for that branch, a
detection unit test of about one CPU second. Its stream holds a short
preamble and a single training symbol, whose peak is stored and ages out,
and then a frame whose first training peak lies 1,088 samples modulo 2^16
after the aged-out entry. The test expects what the model of the detection
specification gives: a false alarm for the single symbol, and the frame
accepted with its own boundary. A table that kept the entry would pair the
frame's first peak with it and give the boundary of the single symbol, and
``gen_detect_vectors.py --age`` checks that its model run without the
age-out gives exactly that. A copy of ``pvl_detect.v`` whose age-out keeps
the entries fails ``detect_age`` with that boundary and passes
``detect_frames`` and ``detect_aco``. The age of 1,120 samples itself is
not seen at the ports. A pair finds an entry that is at most about 1,090
samples old, so no test tells that age from any other between about 1,090
samples and the 2^16 wrap, and no assertion checks it.

``ci_extra.list`` also adds ``detect_window_edge``, a detection unit test of
about one CPU second, for a window extended by a peak formed in its last
samples, a case rather than a line or branch point. Its stream holds four short
preambles, each followed by a single training symbol whose peak is decided
(at m + 2 for a mark at m) 0, 3 and 7 samples before the preamble's window
runs out, and in the fourth one sample after the window ran out.
``gen_detect_vectors.py --edge`` places each symbol by running the model of
the detection specification over candidate gaps. The test expects what that
model gives: for each of the first three symbols one false alarm, 1,128
samples after the sample that decides the peak, and for the fourth a false
alarm when the window runs out and another 1,128 samples after the peak is
decided, because the extension opens the window again. A variant of the
model that instead holds the window at 1,120 samples in the sample after
the store counts an extra false alarm at the end of each of the first three
windows, and the generator checks that the two runs differ. A copy of
``pvl_detect.v`` with that rule (no extension at m + 2, the hold of 1,120
samples taken one clock after the store, and that sample counted as open)
fails ``detect_window_edge`` with 8 errors, the first a false alarm seen
after sample clock 10,069 where the model expects the next one at sample
11,192. The copy passes ``detect_frames``, ``detect_aco``, ``detect_age``
and ``detect_random_init``, so none of them tells the two rules apart.

``ci_extra.list`` also adds ``detect_spacing``, a detection unit test of about
one CPU second, for a window whose last extension comes from a peak formed
exactly five samples after the previous one, the least spacing at which a
peak can form. Its stream holds three short preambles, each followed by a
single training symbol with an echo five samples late (gain 0.8 or 1.0), so
that the marks of the symbol and of its echo form two peaks five samples
apart. ``gen_detect_vectors.py --spacing`` places each symbol by running the
model over candidate gaps, so that the first peak forms 200, 600 and 1,000
samples before the end of the window that the preamble alone opens. The test
expects what the model gives: one false alarm for each symbol, 1,128 samples
after the sample that forms the second peak. A variant of the model that
extends the window only for a peak formed six or more samples after the
previous one gives each false alarm five samples earlier, and the generator
checks that the two runs differ. Mutant M105 applies that rule to a copy of
``pvl_detect.v``. The copy fails ``detect_spacing`` with 3 errors, each false
alarm seen five sample clocks before the model's, and passes the other
detection unit tests.

Every test still runs in the simulator in ``make test``. What
``make coverage`` does not show is a point that only a left-out test would
reach after a change of the RTL or the tests, and a test added after the
list was generated, which joins the list only when it is generated again or
is added to ``ci_extra.list``. Generate it again after such a change, from a
whole pass on the new commit::

    python3 dv/coverage/run_coverage.py --jobs 8 --all
    python3 dv/coverage/choose_tests.py --max-test-cpu 600 --commit $(git rev-parse --short HEAD)

``--runs DIR`` reads the test runs of a pass from another copy of the
repository, and ``--builds DIR`` its build logs, whose CPU times the choice
uses. ``--without REGEX`` leaves tests that a pass lacks out of the choice
and names them in the list's header.

The run builds each testbench configuration once (the DCO and ACO builds of
``tb_top`` and ``tb_reset``, and every unit testbench with its own defines
and parameters) and runs each test from that binary with its own seed and
plusargs, as soon as the binary is ready. Each ``tb_top`` build holds all
three probes (``dv/top/tb_eq_probe.sv``, ``tb_pilot_probe.sv`` and
``tb_sco_probe.sv``), and the run passes ``+no_eq_probe``,
``+no_pilot_probe`` or ``+no_sco_probe`` to every test whose sources do not
name that probe. A probe switched off calls nothing in the testbench, so the
test runs as in a build of its own sources. The simulator's runs of
``make test`` build only the probes that a test names and pass none of these
plusargs. The run never has more than ``--jobs`` processes at once (``make coverage``
gives it ``JOBS``, the number of cores that ``nproc`` reports): verilating a
testbench takes one, its C++ compile up to four of those that are free, and
each test one. Work starts longest path first. A build ranks by its own CPU
time plus that of its longest test, and a test by its CPU time, so the
``tb_top`` builds and the long statistical runs start early and the short
unit builds and tests fill the gaps. The times come from
``dv/coverage/run_times.list`` when that file exists, and otherwise from
defaults by name in the script (``top_sco_sweep*``, ``top_time_target*``
and ``top_timestamp*`` first). ``--record-times`` writes the CPU times of a
whole run to ``build/coverage/run_times.list``, to be committed as that
file. No whole run has written it yet. Every build and test reports its
wall and CPU time, and the run closes with the CPU minutes of the builds
and of the tests and the longest tests. ``--build-jobs`` caps the share of
builds, and ``--reuse`` keeps a binary that was built with the same
commands and is newer than every source under ``rtl/`` and ``dv/``. With
``--reuse``, ``--resume`` also keeps every test that passed in an earlier
run of the same binary: its log and database are newer than the binary and
every source, and the log has ``TEST PASSED``, Verilator's own ``$finish``
line and no error. Known-issue and failed tests run again. A run stopped
part of the way can therefore go on where it stopped.

The clocked C++ code is compiled with ``-O1`` and the code that runs once
with ``-O0``. Lowering the clocked code to ``-O0`` was measured on the DCO
``tb_top`` build and rejected. Its largest clocked file (4.4 MB of the
26.6 MB) compiled in 16 instead of 77 CPU seconds, and the whole clocked
part in 97 CPU seconds, but ``top_mod_sweep`` then ran in 79 instead of 25
CPU seconds. The tests of that build would lose more than the build gains.

A few clocked files are the exception. An initial process with timing
controls becomes one C++ coroutine, which ``--output-split-cfuncs`` cannot
split. In ``tb_top`` every test task is inlined into it, so its file holds
208,713 lines (15.9 MB) in the last run, and each ``tb_top`` build has two
more such files. The run compiles every clocked file that holds a function
of more than 20,000 lines with ``-O0`` and without the precompiled header,
which gcc refuses at another optimisation level. The makefile that the run
writes sets ``-O0`` for these files with ``override``, because the
``OPT_FAST=-O1`` of the make command line wins over a plain target-specific
value. At ``-O1`` gcc had not finished the largest of these files after 20
minutes, and at half its present size it took 216 CPU seconds at ``-O1``
against 29 at ``-O0``. The ``tb_top`` tests run 5 to 14% longer for it: in
runs side by side, ``top_mod_sweep`` took 32.4 and 36.7 CPU seconds against
30.6 and 32.2, ``top_hdr_crc`` 13.3 against 12.3 and ``top_eq_snr_range``
11.9 against 10.7. ``-O1 -fno-inline`` compiled that file in 72 to 84 CPU
seconds with tests no faster than at ``-O0``, ``-Og`` took 161 CPU
seconds, and Verilator 5.052 refuses ``no_inline`` for tasks in a control
file. The other large files of the build (20 CPU seconds for the coverage
set-up at ``-O0``, under 3 s for each clocked file at ``-O1``) do not hold
up the build, so the split sizes stay as they are. ``--hierarchical`` was
not tried.
The unit testbenches assign each input at most once a clock. ``tb_recip``,
``tb_sincos`` and ``tb_cordic`` draw their stimulus from a generator of
their own (``dv/unit/shared/tb_random.svh``), seeded with the test's seed,
so they see the same stimulus in Verilator as in the simulator. The other
unit testbenches that draw random stimulus use ``$urandom``, whose sequence
can differ between the two, so their Verilator runs can be another draw of
the same kind of stimulus: ``eq_track_random`` and ``eq_track_seed2`` send
2,305 and 2,155 updates in Verilator against 2,267 and 2,190 in the
simulator, with the same checks. ``tb_eq_track`` copies the front entry of
its queue of expected values and then deletes it, because Verilator splits
the copy of a queue entry that is an unpacked array into one copy per
element and so would pop the queue once for each of the five values. The APB drivers of ``tb_regs``
and ``tb_reset`` also assign each bus signal at most once a clock: an access
leaves the bus as it completed, and the next access, or the next clock the
testbench waits for, returns it to idle in that same clock. The pulses that
``tb_regs`` drives on its event, frame-result and commit inputs follow the
same rule, so two pulses back to back hold the input high through both
clocks in either simulator. Verilator loses the second of two
nonblocking assignments to one variable in the same time step when they come
from a process that was suspended, so a driver that clears ``valid`` after
its clock and sets it again for the next word stalled every other word
there. The ``tb_top`` tests draw their streams with the testbench's own generator
and see the same stimulus in both (see "Model-driven top-level tests"),
except the ``$urandom`` draws of ``top_random``. A test that carries
``@random-init`` starts every register of the model from a random value
(``+verilator+rand+reset+2``, seeded with the test's init seed), which in
Verilator includes the testbench's own variables that have no initial value.
The outputs then hold random values until the first clock edge in reset, so
the testbenches check nothing before that edge. A
test passes as in the simulator, on exit 0 and ``TEST PASSED``, and also
needs no ``%Error`` line, because Verilator keeps running after an
``$error`` and still exits with 0. Tests of the known-issues list count as in
``make test``. Each test leaves its log and coverage database in
``build/coverage-runs/NAME``, and the merged database is
``build/coverage/merged.dat``. A test that runs longer than 3,600 s of wall
clock fails. You can run a subset, which reports its figures without
judging them, and report again without running. ``--compare REGEX`` merges
the databases once more without the tests that match and lists every line
point, branch point and bin that only those tests reach, which is the
measurement needed before any test may be left out of the pass::

    python3 dv/coverage/run_coverage.py --jobs 4 --filter '^top_slip'
    python3 dv/coverage/run_coverage.py --report-only

``--plusargs +cover_debug`` makes the covergroup modules print every sample
they take.

The line and branch figures count the points of ``rtl/`` only, each merged
over its instances and over both builds, so a branch counts as covered when
any instance of either build takes it. The uncovered points are written to
``build/coverage/missed.txt``. The target is 90% of each. The target fails on
a missing tool, a failed build or test, a figure below 90%, a bin that no
test hits, an exclusion that matches no point, or a database that holds no
RTL or covergroup data.

The whole pass that chose the list (``make coverage-full`` on the release
RTL, commit c82519a, run with ``--reuse --resume`` over several runs on the
shared 8-core machine) ran 212 of the 214 tests. The tests of
``tb_afe_front``, ``tb_chest_fine`` and ``tb_eq_track`` and three ``tb_top``
ACO tests were run from a later commit with the same RTL, and
``top_random_s2`` and ``top_random_s4`` had not run. Every test passed or
failed as a listed known issue. Their databases give 97.9% of the line
points (1,715 of 1,751) and 98.9% of the branch points (1,927 of 1,948) of
``rtl/`` and hit all 74 covergroup bins, and no exclusion is stale. The
tests took 24,195 CPU seconds and the 40 builds of that commit, with seven
``tb_top`` configurations, 5,577, about 8.3 CPU hours, so the pass needs at
least an hour on 8 idle cores. These steps took most of it:

========================================  =======================================
Step                                      CPU time
========================================  =======================================
``tb_top`` build (seven configurations,   432 to 442 s each
one for each probe set)
``tb_chest`` build (two)                  317 and 326 s
``tb_reset`` build (two)                  212 and 225 s
``tb_equalizer`` build (two)              183 and 192 s
other unit testbench builds               19 to 68 s
``top_random*`` (eight)                   1,300 to 1,600 s
``top_time_target``, ``_aco``             1,385 and 1,473 s
``top_detect_rate*`` (six)                389 to 412 s
``top_gap_hold*`` (five)                  395 to 437 s
``top_sco_sweep*`` (six)                  374 to 401 s
``top_timestamp*`` (eight)                170 to 488 s
other ``tb_top`` tests                    1 to 174 s, 2,985 s in all
unit tests                                under 25 s each, 192 s in all
========================================  =======================================

``make coverage`` ran within ``make ci`` (``.ci/run`` in a clean clone of
commit a5270a1, with 8 jobs on the 8-core machine, from an empty build
folder). It ran the 35 tests of the list and the three of
``dv/coverage/ci_extra.list`` (``detect_age``, ``detect_window_edge`` and
``detect_spacing``) in 19 testbench configurations, in 884 s of wall clock
and 73 CPU minutes. Every test passed except
``top_track_bound_aco_plus100ppm``, which failed as a listed known issue.
The run gave 97.9% of the line points (1,743 of 1,781) and 98.9% of the
branch points (1,955 of 1,976) of
``rtl/`` and hit all 76 bins. The AGC gap tests and the report EVM tests
came after the list and are not in it. ``--report-only --compare '^detect_age$'``
shows that ``detect_age`` alone reaches the age-out branch of
``pvl_detect.v`` (line 476) among these tests. The RTL has more points than
in the whole pass, which was not run again, so whether the list still
reaches every point that a whole pass would reach is not known.
Every exclusion sits in ``dv/coverage/exclusions.list`` with its reason on
its line. The classes are:

- ROM words of constant tables. A table is written as one case item a word,
  either by its generator (the sine and slope tables, the reciprocal seed,
  the clip tail and moment tables, the interpolation error, the equalizer's
  drift leakage tables and the FFT cosine) or by hand (the leakage kernel and the inverse square root seed of
  the guard engine). Which words a run reads depends only on the data it
  carries. The address logic, the table's default and every use of the word
  are still counted.
- Functions that only compute parameters (the RAM wrapper's macro shape and
  tiling functions). They run during elaboration, so no simulation counts
  them.

A generate branch that a build does not elaborate, and a parameter form that
no instance uses, have no points at all in Verilator, so neither needs an
exclusion, and the merge over both builds counts the branches of each build
once.

The assertions of ``dv/sva`` use none of the sequence operators that
Verilator does not check (``or``, ``within`` and ``[->N]``), so they are
checked there as in the simulator. Toggle and expression coverage are not
measured.

Coverage of the requirements and the design review
--------------------------------------------------

The table maps every target, invariant and corner case of the requirements
and every row of the design-review document to the tests that check it. It
names only checks that the tests make. "Partly" says which part of
the stated check is missing.

======================================  ============================================  ===========================================
Item                                    Tests                                         What is checked
======================================  ============================================  ===========================================
Target: fixed latency                   top_clean_mod2, top_mod_sweep, top_table,     EOS beat presented exactly L_FIX clocks
                                        top_back_to_back, top_gain_change,            after its last sample with SCO off for
                                        top_lut_identity, llr_out_directed,           MOD 0 to 10 in both builds and BUILD
                                        top_lfix, top_lfix_aco, top_lfix_sco,         reading 4096. With SCO on, the net slips
                                        top_sco_sweep_plus100ppm,                     read from the EOS times at L_FIX follow
                                        top_sco_sweep_minus100ppm                     the true timing and match the report.
                                                                                      Partly: SCO in the DCO build only
Target: frame-start timestamp           top_time_target, top_time_target_aco,         stamp of the first sample within 1/64
                                        top_timestamp_*                               sample of the true start in 99% of 504
                                                                                      frames at 15 dB over six channels with
                                                                                      SCO_EN set and the link calibration
                                                                                      programmed, in both builds (both listed as
                                                                                      known issues), with the fit's error
                                                                                      against its predicted RMS, and the TRAIN1
                                                                                      body swept across one sample at +/-100 ppm
Target: SCO tracking                    sco_loop, top_sco_sweep_plus100ppm,           loop outputs against the reference loop,
                                        top_sco_sweep_minus100ppm,                    and at the top the RMS residual timing
                                                                                      error over a 2,000-symbol frame at
                                        top_sco_sweep_*_flicker,                      +/-100 ppm below 1/32 sample, as the
                                        top_sco_sweep_*_step                          pilots measure it at the loop input and
                                                                                      after equalization, also with flicker
                                                                                      and with an ambient step
Target: EVM                             top_evm_clip, top_eq_evm_clip_s17,            EVM at the equalizer output within 0.5 dB
                                        top_eq_evm_clip_s20, top_eq_evm_clip_s25,     of the clipping-aware model at 30 dB with
                                        top_eq_evm_clip_aco_s40,                      clipping at both rails (DCO) or the upper
                                        top_eq_evm_clip_aco_s45                       rail (ACO), and each report within 0.5 dB
                                                                                      of it. Met on every frame: at worst 0.26
                                                                                      dB (DCO) and 0.40 dB (ACO) at the
                                                                                      equalizer output, and the reports of
                                                                                      top_evm_clip from 0.07 to 0.31 dB above
                                                                                      the model
Invariant: no sample lost or            resampler_frames, resampler_gaps,             every output sample against the reference,
duplicated through the resampler        top_slip_cp_first, top_slip_cp_last,          with bound count assertions, and at the
                                        top_insert_cp_first, top_insert_cp_last,      top every change of a body's position
                                        top_slip_cp_first_aco,                        matched by a slip or insert of the report
                                        top_insert_cp_last_aco                        and the counters
Invariant: no swap inside a frame       afe_front_random, lut_random, demapper_dco,   commits at random clocks and bank swaps
                                        top_reset, top_reset_aco                      by epoch at unit level, and a commit
                                                                                      requested inside a frame not taken at
                                                                                      the top
Invariant: equalized error within the   equalizer_dco, equalizer_aco,                 each bin within the bound of a
model's bound                           top_eq_evm_clip_*, top_eq_dr14,               double-precision reference, and at the
                                        top_eq_dr14_aco                               top every subcarrier's error over a frame
                                                                                      within the bound of the model's effective
                                                                                      SNR with a chi-square margin for its
                                                                                      symbol count
Invariant: effective SNR from 0 to 60   equalizer_dco, equalizer_aco, demapper_dco,   SNR sweep from -5 to 70 dB within its
dB without saturation                   demapper_aco, stats_report_directed           bound, LLR weight of the SNR float equal
                                                                                      to the Q10.6 weight of the same value,
                                                                                      report fields from the float. Partly:
                                                                                      not at the top until the model follows
Corner: slip on a CP boundary           resampler_frames, top_slip_cp_first,          slips on and past the half-sample
                                        top_slip_cp_last, top_insert_cp_first,        boundary, sample by sample, and at the
                                        top_insert_cp_last, top_slip_cp_first_aco,    top a drift that reaches half a sample on
                                        top_insert_cp_last_aco                        the first or last sample of a CP, with
                                                                                      slips and inserts counted exactly
Corner: false alarm before a preamble   detect_frames, detect_aco, top_false_alarm    fake preamble 300 samples before a frame,
                                                                                      and at the top bursts that repeat at lag
                                                                                      512 ending 300 and 3000 samples before
                                                                                      the preamble, with CNT_FALSE checked
Corner: gain change between             top_gain_change, top_agc_guard,               one-symbol frames at the minimum guard
back-to-back frames                     top_agc_guard_aco, top_agc_settle,            with alternating gain codes, and AGC
                                        top_agc_settle_aco                            steps after frames at the minimum guard
                                                                                      that settle before the next preamble
Corner: ambient step mid-frame          afe_front_random, top_ambient_step,           frames with flicker and an ambient step,
                                        top_lut_ambient_step,                         and a step inside a frame at the top with
                                        top_lut_ambient_step_aco                      the LUT in bypass and, in both builds,
                                                                                      through the inverse LUT of a strongly
                                                                                      curved LED with LLRs bit for bit, no
                                                                                      clamping beyond 0.1% and the symbols
                                                                                      after the step decided cleanly
Corner: LLR stall in a 1024-QAM symbol  llr_out_directed, llr_out_seed2,              overflow in a 1024-QAM symbol, abort beat,
                                        top_llr_drop                                  then a clean frame, and at the top the
                                                                                      LLR_DROP status, counter and interrupt
DR-01                                   detect_frames, detect_aco                     frames whose second training peak is
                                                                                      larger are detected. Partly: the
                                                                                      decision time is not asserted
DR-02                                   detect_frames, detect_aco                     release after the first peak and a false
                                                                                      alarm before the preamble
DR-03                                   resampler_frames                              response per subcarrier for tones up to
                                                                                      k = 500 at +/-120 ppm. Partly: no SCO
                                                                                      sweep at the top
DR-04                                   chest_dco, chest_dco_seed2, chest_aco         noise estimate at +100 ppm against the
                                                                                      true noise. Partly: report SNR not checked
DR-05                                   top_sco_qam1024                               1024-QAM frames of one and 30 data
                                                                                      symbols at +100 ppm, every LLR bit for
                                                                                      bit against the model's SCO path.
                                                                                      Partly: EVM of data symbol 1 not checked
DR-06                                   chest_dco, chest_dco_seed2, chest_aco,        fine offset against a known delay and the
                                        chest_fine_random, chest_fine_seed2,          joint fit against double precision within
                                        top_time_target, top_time_target_aco          0.6/64 at unit level, and the 504-frame
                                                                                      run at the top (a known issue)
DR-07                                   top_lut_curve, top_lut_curve_aco,             LUT enabled on a channel with LED
                                        top_lut_ambient_step,                         curvature 0.35 at 30 dB in both builds,
                                        top_lut_ambient_step_aco                      LLRs bit for bit against the model's
                                                                                      per-symbol background, at most 0.1% of
                                                                                      body samples clamped, mean EVM at least
                                                                                      3 dB better than with LUT_EN 0, and a
                                                                                      mid-frame ambient step
DR-08                                   llr_out_directed, llr_out_seed2,              full 1024-QAM symbols at four groups in
                                        top_mod_sweep, top_qam1024                    five clocks, one buffer write per clock
                                                                                      asserted, MOD 10 frames beat for beat,
                                                                                      with tready always high in top_qam1024
DR-09                                   top_gain_change                               gain change between one-symbol frames at
                                                                                      the minimum guard
DR-10                                   afe_front_random, seq_directed, top_reset,    commits at random clocks and inside the
                                        top_reset_aco, top_commit_preamble            guard, drain behind a frame, commit not
                                                                                      taken in a frame, a commit in a short
                                                                                      preamble rejects and counts the candidate
                                                                                      and the next frame uses the new setting.
                                                                                      Partly: no epoch-tag assertion at every
                                                                                      unit
DR-11                                   top_reset, top_reset_aco, seq_directed,       soft reset with a commit pending, flush
                                        stats_report_directed, llr_out_directed       in each frame phase, presented beats
                                                                                      held and followed by an abort beat
DR-12                                   stats_report_directed, top_rpt_stall          report ready held low across three
                                                                                      back-to-back frames, no free bank, and at
                                                                                      the top every sent report against its
                                                                                      own frame and the discard counted
DR-13                                   chest_dco, chest_dco_seed2, chest_aco         bound assertion that the first data bin
                                                                                      follows the pilot estimate, common-gain
                                                                                      step
DR-14                                   chest_dco, chest_dco_seed2, chest_aco,        a data symbol with a clip ratio of 0.8
                                        top_eq_dr14, top_eq_dr14_aco                  gives the applied gain over 0.8, and the
                                                                                      ratio is not used by the next frame. At
                                                                                      the top, data driven 25% harder than the
                                                                                      training, EVM within 0.5 dB of the model
                                                                                      and every subcarrier within its bound.
                                                                                      Partly: the clip ratio is not wired to the
                                                                                      estimator (known issues)
DR-17                                   top_eq_leak_plus100ppm,                       equalized error per block of 64
                                        top_eq_leak_minus100ppm,                      subcarriers up to k = 400 at +/-100 ppm
                                        top_eq_leak_aco_plus100ppm,                   against the model's receiver on the same
                                        top_eq_leak_aco_minus100ppm                   samples plus -40 dB, both builds. Partly:
                                                                                      in the ACO build the model channel's
                                                                                      aliasing hides the leakage
R2-1                                    top_reset, top_reset_aco, seq_directed        commit on an idle link clears within
                                                                                      2100 clocks
R2-2                                    top_reset, top_reset_aco, top_commit_scale    windows follow the committed bank
                                                                                      selects, a commit that keeps them leaves
                                                                                      the banks in use, and frames after a
                                                                                      commit of LLR_SCALE alone keep the bank-1
                                                                                      tables and LUT
R2-3                                    detect_frames, afe_front_random               candidate with a gain change in its
                                                                                      preamble rejected, gain switch inside the
                                                                                      short preamble
R2-5                                    chest_dco, chest_dco_seed2, chest_aco         H at +/-100 ppm from drifting training
                                                                                      bodies against a drift-free double-
                                                                                      precision LS estimate, every 64-bin block
                                                                                      from k = 1 to 400 below -40 dB, measured
                                                                                      header pilots with their own leakage
                                                                                      allowed; at the top, top_eq_leak_* (DR-17)
R2-4                                    chest_dco, chest_aco, top_time_target,        a frame with a calibrated link phase at
                                        top_time_target_aco,                          unit level, and at the top the model's
                                        top_timestamp_led_corner_fs8                  table programmed on LED corners at fs/8
                                                                                      and fs/4 and the stamp compared without
                                                                                      the LED's delay (56 and 64 of 84 within
                                                                                      1/64 sample at fs/8 and fs/4 in the DCO
                                                                                      build, 56 and 58 in the ACO build, with
                                                                                      SCO_EN set)
DR-15                                   chest_fine_random, chest_fine_seed2,          the fit carried to the first sample at
                                        top_time_target, top_time_target_aco          unit level, and at the top the stamps at
                                                                                      +100 and -100 ppm compared at the first
                                                                                      sample (known issues: 60 and 67 of 84
                                                                                      within 1/64 sample in the DCO build,
                                                                                      56 and 56 in the ACO build)
DR-16                                   chest_dco, chest_aco, chest_fine_random,      the 15 dB spread over 63-symbol frames
                                        chest_fine_seed2, top_time_target,            with SCO_EN at unit level, and at the top
                                        top_time_target_aco                           one-symbol frames on the fs/8 LED channel
                                                                                      and at +/-100 ppm, with their share
                                                                                      printed apart (known issues)
DR-24                                   top_track_bound_flat,                         every block of 32 subcarriers from k = 384
                                        top_track_bound_plus100ppm,                   up in every symbol from DATA 0 to DATA 100
                                        top_track_bound_minus100ppm,                  within the bound of the model's effective
                                        top_track_bound_aco_*, top_track_rate_flat,   SNR with the tracked pilot term, at 30 dB
                                        top_track_rate_plus100ppm,                    with SCO_EN set at 0 and +/-100 ppm, and
                                        top_track_rate_aco_flat                       with KI = 0 the tracked slope's error never
                                                                                      worse than the raw one beyond the model's
                                                                                      limit. Partly: the ACO bound runs are
                                                                                      listed (aliasing at +/-100 ppm, three
                                                                                      symbols clipped at 0 ppm)
DR-25                                   top_track_qam1024_plus100ppm,                 1024-QAM frames of one to four symbols at
                                        top_track_qam1024_minus100ppm                 45 dB and +/-100 ppm with MMSE_EN set,
                                                                                      every block of DATA 0 to DATA 3 within its
                                                                                      bound, every LLR against the model
DR-26                                   top_track_gain_s15, top_track_gain_s30,       every raw pilot gain and slope equal to the
                                        top_track_gain_s45                            model's bit-exact values (pilots 0 to 13),
                                                                                      and the tracked gain's error at k = 225
                                                                                      within the chi-square limits of the model's
                                                                                      expected error at 15, 30 and 45 dB and
                                                                                      +100 ppm
======================================  ============================================  ===========================================
