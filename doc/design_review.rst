Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan (DR-01 to DR-14). A second reading of the
plan added cases R2-1 to R2-5. DR-15 to DR-18 come from the review of the
additions for the feature-complete build, DR-19 to DR-23 from the review of
the changes for the release and DR-24 to DR-26 from the review of the pilot
tracking. R3-1 is a fault that the top-level tests found in the built
design, and R3-2 and R3-3 are faults of the AGC's gain schedule found later
in the built design. DR-27 to DR-31 come from the review of the schedule
that replaced it, made from the requirements and the plan alone. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. A failing case
describes the design without its fix. A row whose test column
says "no test yet" is not covered.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - Taking the largest peak in a 3 x 1088 window decides after the first training body has left the buffer, so frames whose second peak is larger are lost.
     - High
     - The first pair of marked peaks 1088 +/- 2 apart is accepted, about t0 + 2400.
     - ``detect_frames``, ``detect_aco``
   * - DR-02
     - Without hysteresis, noise re-crossing the threshold at the end of the plateau restarts the window and erases the first training peak.
     - High
     - Hysteresis on the trigger. Marks survive a restart, and a pair counts if its first peak lies in the window of any trigger.
     - ``detect_frames``, ``detect_aco``
   * - DR-03
     - A 4-tap cubic interpolator at a half-sample offset is in error by -2.3 dB at k = 461.
     - High
     - Slips and inserts for the integer part, the bulk fraction as an exact frequency-domain phase, a Farrow of at least 8 taps for the drift only.
     - ``resampler_frames``, ``top_sco_sweep_plus100ppm``, ``top_sco_sweep_minus100ppm``
   * - DR-04
     - At 100 ppm the second training symbol lies 0.109 sample after the first, so the noise from ``|Y1 - Y2|^2`` overstates the noise by up to 17 dB.
     - High
     - The second pass rotates Y2 onto Y1's timing before H and the noise are formed.
     - ``chest_dco``, ``chest_dco_seed2``; the report's SNR at 100 ppm: no test yet
   * - DR-05
     - The initial SCO rate comes too late for the header and the first data symbol.
     - High
     - A 2,176-sample header slot, and the loop's phase advanced by the rate since the first training body.
     - ``sco_loop``, ``resampler_frames``, ``top_sco_qam1024``
   * - DR-06
     - A fine offset from the mean of the training slopes refers to their midpoint, off by 544 x rate.
     - High
     - Delay and rate fitted jointly over both training symbols (lag-256 angles unwrapped with the lag-32 angles) and the descrambled header, with the loop's end-of-frame rate weighted by its variance, carried to the frame's first sample and rounded once.
     - ``chest_dco``, the six single-channel ``top_timestamp_*`` tests (100 one-symbol frames each, 250 on the fs/8 LED channel; five listed as known issues)
   * - DR-07
     - The per-symbol window mean contains the signal's own mean, which makes the LUT clamp in the ACO build.
     - High
     - Data symbols use the guard background plus the change of their window mean from the header's.
     - ``top_lut_curve``, ``top_lut_curve_aco``, ``top_lut_ambient_step``, ``top_lut_ambient_step_aco``
   * - DR-08
     - At 1024-QAM, one subcarrier in every clock gives the demapper more LLRs than one beat per clock can take.
     - High
     - The split stage reads four subcarriers in every five clocks.
     - ``llr_out_directed``, ``top_mod_sweep``, ``top_qam1024``
   * - DR-09
     - The AGC can never act between short back-to-back frames with a 2,176-sample guard.
     - Medium
     - Minimum guard of 4,352 samples, GAIN_DELAY and SETTLE at most 255 each.
     - ``top_gain_change``
   * - DR-10
     - A commit taken at validation switches the AFE in the middle of the training.
     - High
     - The commit is taken at a sample in a gap and carried as an epoch tag; candidates whose preamble began before it are rejected.
     - ``afe_front_random``, ``seq_directed``, ``top_reset``, ``top_commit_preamble``
   * - DR-11
     - A soft reset between the AFE's switch and the back end's leaves COMMIT_PENDING set and a report open.
     - High
     - A flush applies the pending commit and clears COMMIT_PENDING. Open streams end with an abort beat, and a presented beat is never withdrawn.
     - ``top_reset``, ``seq_directed``, ``stats_report_directed``, ``llr_out_directed``
   * - DR-12
     - A stalled report reads a statistics bank that a later frame has refilled.
     - High
     - A bank is released only when its report is sent or discarded; a frame without a free bank collects nothing and is counted.
     - ``stats_report_directed``, ``top_rpt_stall``
   * - DR-13
     - The first data bins are read before the pilot gain and slope are ready.
     - Medium
     - A 64-clock gap between the pilot reads and the data reads, counted in L_FIX.
     - ``chest_dco``, ``chest_aco``, ``fft_random``
   * - DR-14
     - The equalizer can apply the data symbol's Bussgang ratio twice.
     - Medium
     - The pilot gain is measured against H scaled by the Bussgang ratio.
     - ``chest_dco``, ``chest_dco_seed2``, ``chest_aco``; at the top ``top_eq_dr14``, ``top_eq_dr14_aco`` (data driven 25% harder than the training)
   * - R2-1
     - COMMIT_PENDING never clears when no frame follows a commit, and every shadow write is then refused.
     - High
     - The pending state clears when the tagged sample has left the sample buffer and every older frame has ended, with or without a later frame.
     - ``top_reset``, ``seq_directed``
   * - R2-2
     - A commit that changes one register also swaps the LUT and loading-table banks, to stale or unloaded contents.
     - High
     - Separate shadowed bank-select fields for the LUT and the loading tables; a commit swaps a bank only when its field changes.
     - ``top_reset``, ``top_commit_scale``
   * - R2-3
     - An AGC change while searching can land in the first training symbol of a frame not yet detected.
     - High
     - Detection rejects and counts a candidate whose preamble or training overlaps a gain change or its settling.
     - ``detect_frames``, ``afe_front_random``
   * - R2-4
     - The fine offset includes the LED's phase delay, up to 1.27 samples for a corner at fs/8, against a 1/64-sample target.
     - High
     - A per-subcarrier link phase calibration table (CAL_EN, 64 entries at 0x300) rotates every bin that enters the fine-offset correlations.
     - ``chest_dco``, ``chest_aco`` (a calibrated link phase), ``top_time_target``, ``top_time_target_aco``, ``top_timestamp_led_corner_fs8`` (the model's table on LED corners at fs/8 and fs/4)
   * - R2-5
     - At 100 ppm the drift inside each training body leaks about -21 dB at k = 511 into the channel estimate, identically in both symbols.
     - Medium
     - Leakage subtraction in the second pass from the initial rate, with a 96-tap kernel on the averaged bins of every neighbour, odd and even, before smoothing.
     - ``chest_dco``, ``chest_dco_seed2``, ``chest_aco``
   * - DR-15
     - The training slopes give the delay at the centre of the first training window, while the timebase is captured at the boundary sample B. At 100 ppm the two differ by 511.5 x 1e-4 = 0.051 sample, and the frame's first sample 1,152 samples earlier adds more (0.166 sample in all), so every frame at +/-100 ppm misses 1/64 sample.
     - High
     - The specification names the stamped sample once, the frame's first sample, and the estimate is moved from the window centre to that sample with the end-of-frame rate. The model compares at the same sample.
     - ``top_time_target``, ``top_time_target_aco`` (the channels at +100 and -100 ppm; listed as known issues)
   * - DR-16
     - At N = 1 the loop's rate at the end of the frame is the training rate, so referring TRAIN2 with it gives back the first delay, and a fit with equal weights is worse than TRAIN1 alone (about 88% of stamps within 1/64 sample on an fs/8 LED at 15 dB, against 99.8% for TRAIN1 alone).
     - Medium
     - Offset and rate are fitted jointly over both training symbols and the header, and the loop's end-of-frame rate enters only with a weight set by its own variance.
     - ``top_time_target``, ``top_time_target_aco`` (one-symbol frames on the fs/8 LED channel and at +/-100 ppm, with their share printed apart; listed as known issues)
   * - DR-17
     - At +/-100 ppm the training symbols are placed at rate zero, so the drift inside each body leaks into the channel estimate identically in both symbols (second-review case R2-5). Without the correction the top-level check measures -33 dB of equalized error at k = 257 to 400 against -39 dB from the drift-free model at 45 dB. In the ACO build the zero-clipped training also puts 0.36 of the odd-bin power on the even bins, whose leakage a kernel built from the training values and the LS estimate would leave.
     - High
     - The second pass subtracts the leakage with a 96-tap kernel driven by the initial rate on the averaged bins of every neighbour, odd and even, leaving below -40 dB up to k = 400. The equalized error then lies within 1.4 dB of the drift-free model in every block up to k = 400.
     - ``chest_dco``, ``chest_aco`` (every block of 64 subcarriers up to k = 400 below -40 dB at +/-100 ppm), ``top_eq_leak_plus100ppm``, ``top_eq_leak_minus100ppm``, ``top_eq_leak_aco_plus100ppm``, ``top_eq_leak_aco_minus100ppm`` (equalized error per block of 64 subcarriers against the model's receiver plus -40 dB; in the ACO build the model channel's own aliasing at +/-100 ppm hides the leakage)
   * - DR-18
     - A multiply wider than 16 x 16 bits in two stages (the split stage's 19 x 16, the rotations' 19 x 16 and 21 x 16) leaves a sum of 27 to 29 bits in one stage, against about 1.1 ns for a 32-bit add at the slow corner and a 1.875 ns clock.
     - Medium
     - These products take three stages in ``pvl_mult``, which splits both operands, registers four partial products of about 10 x 8 bits and adds them in two registered sums of at most 20 bits. The split stage's extra clock is counted in the FFT latency (49 clocks from x[1021] of the next body to the first pilot, 1,852 clocks to bin 511) and in the ``L_FIX`` budget. The rotations fetch their twiddle a clock ahead and keep their latency. The extra stage changes no value.
     - add-chain audit of the elaborated RTL (``scripts/add_chain_audit.py``), per-unit layout runs (``make pnr-unit UNIT=pvl_fft``), ``fft_cp_latency``, ``fft_numpy``, ``top_lfix``
   * - DR-19
     - A one-symbol frame takes its rate from TRAIN1, TRAIN2 and the header, whose weighted centre lies 2,547.5 - BACKOFF samples after the frame's first sample (2,539.5 at the reset BACKOFF of 8), so the stamp there has 3.1 times the delay variance of one training symbol, and with ``SCO_EN`` set about 20% of stamps miss 1/64 sample on every channel.
     - High
     - The stamp stays at the first sample. The fit lies within 15% of its predicted RMS on every channel. With ``SCO_EN`` clear, on the channels without a clock offset, the rest of the excess is the rounding of the stamp to 1/64 sample (0.29/64 sample RMS). The short preamble body as a fourth symbol of the fit and a training sequence with more energy are not built.
     - ``top_time_target``, ``top_time_target_aco`` and the ``top_timestamp_*`` tests, which print the mean, RMS and worst error per channel beside the RMS that the fit's variance predicts (the target is missed and listed)
   * - DR-20
     - A leakage kernel that takes no neighbour above k = 511 leaves a residual that rises from -44 dB at k = 400 to -29 dB at k = 511 at 100 ppm, and the effective SNR then overstates the upper band (subcarriers k = 434 to 452 up to 2.9 dB past the bound of the model's SNR at +/-100 ppm).
     - Medium
     - Neighbours above k = 511 are taken from the mirror image of the spectrum, each as the negated conjugate of the source at 1024 - j (its signed frequency j - 1024). The expected residual at k = 511 falls to -40.4 dB (-38.1 dB at -100 ppm). Taking the source at the index j instead would flip every mirrored term and leave -27 dB at k = 505 to 511.
     - ``chest_dco``, ``chest_dco_seed2``, ``chest_aco`` (mean over k = 401 to 511 below -36 dB), ``top_eq_invariant_sco_plus100ppm``, ``top_eq_invariant_sco_minus100ppm``
   * - DR-21
     - When the residual that the kernel leaves (-49 to -38 dB at 100 ppm) is not part of the effective SNR, the demapper's LLR scale and the bit loader overrate every data subcarrier at +/-100 ppm where the noise lies near that level.
     - Medium
     - A table of the expected residual per subcarrier and sign of the rate, scaled by the squared rate, is added to the rate term of every data bin beside the Farrow interpolation error.
     - ``equalizer_dco``, ``equalizer_dco_seed3``, ``equalizer_aco`` (the term against its tables), ``top_eq_invariant_sco_plus100ppm``, ``top_eq_invariant_sco_minus100ppm``
   * - DR-22
     - The header body is placed at rate zero, so at 100 ppm it carries the drift leakage of an uncorrected body (-20.8 dB at k = 511), and with an effective SNR that counts only the noise the soft header combining overweights the upper band.
     - Medium
     - The header's effective SNR takes the header body's own leakage plus the kernel's residual from a table per subcarrier, scaled by the squared rate at the header's first bin.
     - ``equalizer_dco``, ``equalizer_dco_seed3``, ``equalizer_aco`` (the header term against its table); at the top ``top_eq_header_plus100ppm``, ``top_eq_header_minus100ppm`` and their ACO runs at 15 dB (every header decided, every subcarrier within its bound), and ``top_eq_header_s30_*`` at 30 dB, where the header's SNR is checked against its measured error (the two ACO runs listed as known issues)
   * - DR-23
     - At +/-100 ppm the two training peaks can lie 1,087 or 1,089 samples apart when the first body's fraction is near one half, so a stamp anchored to the second peak would be a whole sample off.
     - Medium
     - The stamp is anchored to the accepted first peak B and the fit's offset, and the second peak only accepts the pair.
     - ``top_timestamp_fraction_plus100ppm``, ``top_timestamp_fraction_minus100ppm`` (the first training body's fraction swept across one sample in 32 steps, every stamp within its limit)
   * - DR-24
     - At 30 dB on a flat channel with ``SCO_EN`` set, at 0 ppm as at +/-100 ppm, the training leaves the loop about 2 ppm of rate error, so the raw residual slope ramps by about 0.002 sample a symbol and peaks near 0.024 sample around DATA 16. A plain average of the slope with a 1/32 floor lags that ramp and is 2.5 times worse than the raw slope at DATA 34 (-23 dB of phase error at k = 511 against -30 dB of noise), so the error bound fails in the upper band and the effective SNR overstates it.
     - High
     - The equalizer applies tracked values: a recursive average of the gains at the pilots' centre (each turned there with its own raw slope, the average turned back to k = 0 with the tracked offset) and a running line fit of the residual timing (offset and rate) with weights that fall to the floor set by ``TRACK_DEPTH``, and the loop's phase step between two DATA symbols (the change of the bulk fraction modulo one sample) enters the fit as a known input. The tracking term ``kt`` of the effective SNR comes from the trackers' variance at the weights in use and the pilots' own SNR.
     - ``top_track_bound_flat`` (loop on at 0 ppm), ``top_track_bound_plus100ppm``, ``top_track_bound_minus100ppm`` and their ACO runs: every block of 32 subcarriers from k = 384 up, every symbol from DATA 0 to DATA 100, within the bound of the model's effective SNR with the tracked estimate's error (the three ACO runs listed as known issues). ``top_track_rate_flat``, ``top_track_rate_plus100ppm``, ``top_track_rate_aco_flat`` (KI = 0, so the training's rate error stays for the whole frame): the tracked slope's error, measured from the equalized points, never worse than the raw slope's beyond the model's limit.
   * - DR-25
     - A one-symbol 1024-QAM frame at +100 ppm and 45 dB: restarting the average at the header puts half of the header's drift-leakage gain error (0.013 RMS) into DATA 0, 3.5 dB worse than its raw gain, with ``eq_snr`` 3.6 dB overconfident, and the header's 0.0125-sample slope error would add about 6 dB at k = 511.
     - High at +/-100 ppm and high SNR
     - Both trackers start at DATA 0 with weight 1, and the HEADER keeps its own raw gain and slope and leaves the trackers' state alone.
     - ``top_track_qam1024_plus100ppm``, ``top_track_qam1024_minus100ppm``: 1024-QAM frames of one to four symbols at 45 dB, every block of 32 subcarriers of DATA 0 to DATA 3 within the bound of the model's effective SNR, every LLR against the model.
   * - DR-26
     - Pilots 14 and 15 carry Farrow error from random data, which averaging reduces as it reduces noise, so tracking never changes whether they help: at 30 dB and 100 ppm equal weights raise the gain's error variance by 35%, at 45 dB sixteenfold.
     - Low
     - Pilots 14 and 15 stay out of the raw gain and slope, and the trackers average the values of pilots 0 to 13.
     - ``top_track_gain_s15``, ``top_track_gain_s30``, ``top_track_gain_s45`` at +100 ppm: every raw pilot gain and slope equal to the model's bit-exact values, and the tracked gain's error at the pilots' centre, measured from the equalized points over 600 symbols, within the chi-square limits of the model's expected error.
   * - R3-1
     - The channel estimator takes a frame's epoch into its register with the first TRAIN1 bin, so calibrating that bin (k = 1) from the register uses the epoch of the frame before. After a commit that changes ``CAL_EN`` or the table, the first lag-32 pair of TRAIN1 is then formed with the wrong phase, which can move a1 by one unit and the equalized points of the whole frame by a few LSB (four report EVM fields one step off in frame 0 of ``top_cal_commit_aco``, and LLRs one step off in frame 0 of the fs/8 LED channel of ``top_time_target``).
     - Low
     - The first TRAIN1 bin is calibrated with the epoch of its own tag, and every later bin of the frame with the frame's epoch register.
     - ``top_cal_commit``, ``top_cal_commit_aco`` (frame 0 follows the commit of table A), ``top_time_target``, ``top_time_target_aco`` (frame 0 of each channel bit for bit against the model)
   * - R3-2
     - Four frames of three QPSK symbols with guards of exactly 4,352 samples and quiet guards, AGC at the reset timing: the idle window of 4,096 samples starts when the gap opens after frame 1's header (E + 666) and completes about 400 samples into frame 2's short preamble, because the gap stays open until detection triggers. Its step settles inside the preamble and detection rejects frame 2, and frame 4 is lost the same way (2 of 4 frames received).
     - High
     - The AGC measures frame windows only, and a step is issued only inside the slot of the frame measured: the switch and its settling must end before E + 4352 - w, the earliest start of the next frame after a minimum guard, with w the drift margin of the gap hold (datapath specification, AFE, Slot of a frame). A step that no longer fits is dropped.
     - ``top_agc_guard``, ``top_agc_guard_aco``, ``top_agc_settle``, ``top_agc_settle_aco`` (every frame received, no strobe's switch or settling in any short preamble or training, every step inside its slot); ``afe_front_random``, ``afe_front_seed2`` (every strobe and drop to the clock against the unit reference)
   * - R3-3
     - A link idle for 90,000 samples at code 0 with a dark (ACO) or mid-scale (DCO) guard: every idle window reads the unmodulated guard as a weak signal and steps up, to code 21, and after that each guard longer than 4,096 samples steps up once and each frame steps down once, so the frames clip (9,200 samples in the DCO build) and carry hard-decision errors at 40 dB.
     - High
     - The idle window is removed, so guards and idle periods are never measured and the code holds between frames.
     - ``top_agc_idle``, ``top_agc_idle_aco`` (no step over the idle period, every frame inside the AGC's band and received)
   * - DR-27
     - Start-up at code 0, or a drop in level on a working link, with frames too weak to be detected at the current code: with guards no longer measured, no frame window closes and the AGC never steps, so the link stays down.
     - High
     - None in the RTL, because a frame-less acquisition sweep would be a new feature. The interface specification (Gain control) states that the AGC steps only after accepted frames and that software sets a starting code with ``MANUAL_CODE`` when the level is not known (``weakness:agc-acquisition``).
     - no test yet
   * - DR-28
     - A frame whose header fails at ``GAIN_DELAY`` = ``SETTLE`` = 200: its end is taken as B + 4288, so its slot leaves about 400 samples of room after the decision and every step is dropped. Headers fail most when the gain is furthest off, so the AGC freezes.
     - Medium
     - Every legal frame has at least one data symbol, so the slot of a frame whose end lies before B + 5376 takes its end as B + 5376.
     - ``afe_front_random`` (a failed header at D = S = 200 whose step is issued, and a header timeout at the reset timing)
   * - DR-29
     - A dropped step is never issued, so a rule that takes a new measurement only once "the previous wanted code has been issued" would freeze the AGC after the first drop.
     - Medium
     - The specification states that a drop returns the wanted code to ``m_gain_code``, as an issue does, so the next measurement is taken.
     - ``afe_front_random`` (measurements after a dropped step against the unit reference)
   * - DR-30
     - A noise false alarm holds the gap shut until about E + 3757 after a 2000-symbol frame at the minimum guard: the step is still inside the slot, but its settling falls in the next frame's guard blocks, so that frame keeps the previous guard background, which under flicker can be half a flicker period old.
     - Low
     - None. The exposure needs a false alarm in the last 600 samples of the guard and a step due, and is listed (``weakness:agc-late-step``).
     - no test yet
   * - DR-31
     - A ``MANUAL_CODE`` change committed in the last ``GAIN_DELAY`` + ``SETTLE`` samples of a guard settles in the next short preamble, and detection rejects that frame.
     - Low
     - None, because the rejection is specified and counted in ``CNT_REJECT``. The interface specification (Gain control) states that a manual change can cost the frame that follows it.
     - no test yet (``top_commit_preamble`` rejects and counts a candidate for a commit of ``LLR_SCALE`` in its short preamble, not for a gain change)
