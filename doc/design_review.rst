Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. A second reading of the plan added cases
R2-1 to R2-5. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. A row whose test column
says "no test yet" is not covered today.

=====  ==============================================  ==========  ================================================  ==============================
ID     Failing case                                    Severity    Fix                                               Test or run
=====  ==============================================  ==========  ================================================  ==============================
DR-01  Taking the largest peak in a 3 x 1088 window    High        The first pair of marked peaks 1088 +/- 2 apart   TESTS-DR-01
       decided after the first training body had left              is accepted, about t0 + 2400.
       the buffer, so frames whose second peak was
       larger were lost.
DR-02  Without hysteresis, noise re-crossing the       High        Hysteresis on the trigger. Marks survive a        TESTS-DR-02
       threshold at the end of the plateau restarted               restart, and a pair counts if its first peak
       the window and erased the first training peak.              lies in the window of any trigger.
DR-03  A 4-tap cubic interpolator at a half-sample     High        Slips and inserts for the integer part, the bulk  TESTS-DR-03
       offset is in error by -2.3 dB at k = 461.                   fraction as an exact frequency-domain phase, a
                                                                   Farrow of at least 8 taps for the drift only.
DR-04  At 100 ppm the second training symbol lies      High        The second pass rotates Y2 onto Y1's timing       TESTS-DR-04
       0.109 sample after the first, so |Y1 - Y2|^2                before H and the noise are formed.
       overstated the noise by up to 17 dB.
DR-05  The initial SCO rate came too late for the      High        A 2,176-sample header slot, and the loop's phase  TESTS-DR-05
       header and the first data symbol.                           advanced by the rate since the first training
                                                                   body.
DR-06  A fine offset from the mean of the training     High        SNR-weighted slope fit over both training         TESTS-DR-06
       slopes refers to their midpoint, off by 544 x               symbols and the checked header, referred to the
       rate.                                                       first training body, rounded once.
DR-07  The per-symbol window mean contains the         High        Data symbols use the guard background plus the    TESTS-DR-07
       signal's own mean, which made the LUT clamp in              change of their window mean from the header's.
       the ACO build.
DR-08  At 1024-QAM the demapper made more LLRs than    High        The split stage reads four subcarriers in every   TESTS-DR-08
       one beat per clock can take.                                five clocks.
DR-09  The AGC could never act between short           Medium      Minimum guard of 4,352 samples, GAIN_DELAY and    TESTS-DR-09
       back-to-back frames with a 2,176-sample guard.              SETTLE at most 255 each.
DR-10  A commit taken at validation switched the AFE   High        The commit is taken at a sample in a gap and      TESTS-DR-10
       in the middle of the training.                              carried as an epoch tag; candidates whose
                                                                   preamble began before it are rejected.
DR-11  A soft reset between the AFE's switch and the   High        A flush applies the pending commit and clears     TESTS-DR-11
       back end's left COMMIT_PENDING set and a report             COMMIT_PENDING. Open streams end with an abort
       open.                                                       beat, and a presented beat is never withdrawn.
DR-12  A stalled report read a statistics bank that    High        A bank is released only when its report is sent   TESTS-DR-12
       a later frame had refilled.                                 or discarded; a frame without a free bank
                                                                   collects nothing and is counted.
DR-13  The first data bins were read before the pilot  Medium      A 64-clock gap between the pilot reads and the    TESTS-DR-13
       gain and slope were ready.                                  data reads, counted in L_FIX.
DR-14  The equalizer applied the data symbol's         Medium      The pilot gain is measured against H scaled by    TESTS-DR-14
       Bussgang ratio twice.                                       the Bussgang ratio.
R2-1   COMMIT_PENDING never cleared when no frame      High        The pending state clears when the tagged sample   TESTS-R2-1
       followed a commit, and every shadow write was               has left the sample buffer and every older frame
       then refused.                                               has ended, with or without a later frame.
R2-2   A commit that changed one register also         High        Separate shadowed bank-select fields for the LUT  TESTS-R2-2
       swapped the LUT and loading-table banks, to                 and the loading tables; a commit swaps a bank
       stale or unloaded contents.                                 only when its field changes.
R2-3   An AGC change while searching could land in     High        Detection rejects and counts a candidate whose    TESTS-R2-3
       the first training symbol of a frame not yet                preamble or training overlaps a gain change or
       detected.                                                   its settling.
R2-4   The fine offset includes the LED's phase        High        A per-subcarrier channel phase calibration        TESTS-R2-4
       delay, up to 1.27 samples for a corner at                   (CAL_EN) is reserved in the register map.
       fs/8, against a 1/64-sample target.                         Not built yet.
R2-5   At 100 ppm the drift inside each training body  Medium      Leakage subtraction in the second pass from the   TESTS-R2-5
       leaks about -21 dB at k = 511 into the channel              measured rate. Not built yet.
       estimate, identically in both symbols.
=====  ==============================================  ==========  ================================================  ==============================
