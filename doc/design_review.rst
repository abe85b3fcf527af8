Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was raised later against the plan. The redesign of the search detector (pulse filter, per-pass threshold table, floor clip) got the same review of its specification before its RTL, and its rows start with A. The phase-independent first-path magnitude and the path test of the cross-check got the same review before their RTL, and their rows start with F. The candidate rules of the acquisition unit (a search restart at every candidate, replacement by a far crossing, strong and weak candidates, quarter products in the test), the deferred acquisition timeout and the key spent at the SFD got the same review of their specification after their first RTL, and their rows start with C. Each row gives the failing case, its severity, the fix, and the test or run that covers it. A test named here is a case file in ``dv/tests/cases/`` run by ``make test`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Plain noncoherent search sums never forget. Armed 100 us before a 32-symbol preamble, the noise already summed buries the true peak, and the sums saturate after about 62 ms.
     - High
     - Leaky sums ``E - E/2^k + |y|^2`` and a threshold that follows the mean of the previous pass.
     - ``search_long`` (2 ms of search) and ``arrival_after_arm`` (frames 0, 20 and 100 us after arm) pass since the per-pass threshold table (rows A1 to A4). ``arm_ahead_0us``, ``arm_ahead_20us`` and ``arm_ahead_100us`` repeat the case at 10 frames each.
   * - R2
     - The gain-step ratio was inverted and only the last ratio was applied, so a down-step mid-accumulation made every later pass fail the symbol test.
     - High
     - The tag carries new over old gain, and a pending scale holds the product of every ratio since the last commit until a pass that applied it commits.
     - ``gain_step_up_accum``, ``gain_step_down_accum``, ``gain_step_refill``, ``gain_step_two_close`` and ``gain_step_double``, bit-exact against the model. ``gain_step_single`` drops the channel level itself by 10 dB and passes through the level passes (row P1).
   * - R3
     - AGC steps during the SFD were never compensated, because every pass after the tag is an SFD symbol and is discarded.
     - Medium
     - The AGC freezes at the first coherent pass that fails the +1 test or is erased by a gain step, or at the SFD, and a scale still pending at the SFD is applied by one rescale pass.
     - ``sfd_pattern_agc`` and ``gain_step_two_close``, and the model self-test ``agc_steps_sfd_high_snr``.
   * - R4
     - A discarded first pass made the next pass read a set never written, decoding power-up RAM as double-bit errors.
     - High
     - Search runs in place in one set, and every pass writes without reading until the first commit of the attempt.
     - ``first_pass_gain_step`` and ``gain_step_refill``, from random RAM contents.
   * - R5
     - CIR hold blocked the 64-cycle re-arm, because search shares the RAM.
     - Medium
     - Re-arm still happens, search runs in the other set, and a detection while held ends that attempt with the CIR-held error.
     - ``cir_hold``, and ``hold_readout``: an error frame with ``CIR_HOLD`` and automatic re-arm, a slow readout of the held CIR while the next frame arrives and ends in the CIR-held error at every detection, each re-armed within 61 cycles of word 0 of its report (14 to 19 measured), the held CIR equal to the model, and the frame after ``RELEASE`` received.
   * - R6
     - The first-path tap phase differed between chains by the NCO phase at detection.
     - High
     - The NCO is loaded with phase zero at a fixed offset from the detected peak, and the report carries the NCO phase at the middle STS pulse.
     - ``dual_phase`` (``make -f dv/tb/Makefile dual``, also a suite of ``make test``): two chains fed one signal, the second turned by the channel phase, armed so that their NCO loads lie 5 to 9 symbols apart. Every report equals the model, and the STS first-path tap phases corrected by the NCO phase at the middle STS pulse (word 14) differ by the channel phase within 0.44 degree, against a tolerance of 2 degrees, while the uncorrected phases are up to 167 degrees off. The ``sts_*`` cases compare word 14 with the model bit for bit.
   * - R7
     - The quarter-symbol carrier estimate is too coarse for the SFD and the STS, and nothing tracked.
     - High
     - A second-order tracking loop in the front end, fed by the symbol metric, the STS block sums and the payload combiner.
     - ``multipath_ppm``, ``ppm_long_preamble`` and ``one_sample_200``. ``sts_ppm_4096`` runs a 4,096-pulse STS at +40 and -40 ppm with the STS block tracking events and compares the STS CIR with the model bit for bit. ``pld_ppm_r7`` adds a 127-octet payload at 16 pulses per bit to a 4,096-pulse STS at +40 and -40 ppm, with the payload tracking events, and compares every report and payload word with the model. ``make measure-sts`` runs 200 clean multipath frames with a 4,096-pulse STS at 36 to 40 ppm of either sign (``measure_sts_ppm_4096``), where at most 1% may be flagged, and 200 wrong-key frames with a 4,096-pulse STS at up to 40 ppm (``measure_sts_wrong_key_4096``), where at least 99% must be. Their figures are in the README. ``measure_pld_r7`` (``make measure-pld``) runs 20 such frames through four-path channels at 36 to 40 ppm of either sign.
   * - R8
     - Sample-clock drift smeared the impulse responses.
     - Medium
     - A drift rate derived from the frequency word and one-sample slips applied by the accumulator at pass boundaries.
     - ``ppm_long_preamble`` (1,024 symbols at 40 ppm) and the ``make measure-timing`` run. For the STS window, ``sts_ppm_4096`` (slips inside a 4,096-pulse window), the model tests ``sts_window_ppm_plus40`` and ``sts_window_ppm_minus40`` (peak kept on tap 128), ``measure_sts_ppm_4096`` of ``make measure-sts`` (200 frames at 36 to 40 ppm), and ``sts_drift_timestamp``, which holds the STS timestamp of a 4,096-pulse STS at up to 40 ppm within 3 cm of the truth with the fractional drift correction of the STS timestamp.
   * - R9
     - Re-arm waited for room for a full packet while the host held TREADY low.
     - Medium
     - Room is checked only when a report is due, for that packet's own size.
     - ``rearm_fifo_room`` with report packets only (six fit, each re-armed 18 cycles after its outcome). ``bp_payload_queue`` holds a 48-word payload packet with ``m_axis_tready`` low: the three acquisition timeouts after it re-arm 18 cycles after their outcome and the fourth waits for room. Behind two payload packets (96 words) a timeout waits, and the re-arm comes 17 cycles after room appears. The cases of the ``ci`` set without their own command list run with random ``m_axis_tready`` runs.
   * - R10
     - Decisions on the cycle grid broke the one-sample timestamp property.
     - Medium
     - Every CIR-shaping decision is tied to a sample index, and the first-path interpolation is invariant to integer scaling of the CIR.
     - ``one_sample_200`` (200 noise-free frames, delays 0 to 5 samples, AGC and carrier offset on) and ``one_sample_short``.
   * - R11
     - The acquisition target is at the limit of any detector that fits the RAM.
     - High
     - No fix within budget. The target stands and the measured figure is reported against it.
     - ``make measure-acq``, reported against the target in the README.
   * - S1
     - Automatic re-arm generates the next frame's STS polarities from the previous frame's key and counter, so a good frame can fail and a replayed sequence can pass.
     - High
     - The key and counter form a shadow set committed by ``STS_COMMIT``. The sequence unit copies the set and its fresh flag at arm, spends a fresh set at the SFD, and fails the STS without one (see :doc:`interface`, STS key and counter).
     - ``sts_key_stale`` (a second attempt with no new commit ends in the STS quality error) and ``sts_key_fresh`` (a commit is used up at the SFD, a commit during search outlives its attempt), and ``sts_key_sfd_timeout`` (an attempt that reaches coherent start but no SFD leaves the set fresh).
   * - S2
     - Correcting timestamps by whole slips leaves up to half a sample of drift error (about 8.7 cm RMS at 15 ppm over a long STS).
     - Medium
     - The front end sends the drift fraction at every pass start, the accumulator keeps the fraction of the SFD pass and the sum over the committed passes, and the first-path unit adds the difference from their mean to the preamble timestamp. The STS timestamp gets the same correction from the drift events inside the STS.
     - ``drift_fraction`` (15 and 40 ppm against the truth, worst 2.9 cm), the CIR RAM unit testbench (drift sums at ``pac_done``), ``make measure-timing``, and ``sts_drift_timestamp`` for the STS timestamp.
   * - S3
     - A drift slip applied in a discarded pass was lost from the preamble CIR.
     - High
     - An early slip stays pending and is applied by every pass until one commits, and by the rescale pass after the SFD. A late slip moves the pass start and is never pending.
     - ``ppm_long_preamble`` and ``make measure-timing`` compare every CIR with the model. The slip tests of the CIR RAM unit testbench (``dv/unit/cirram``) check early slips pending over discarded passes.
   * - S4
     - The quarter-symbol carrier estimate often falls outside the tracking loop's pull-in range.
     - High
     - The carrier estimate also sums products of successive symbols at the peak, whose range covers the capture range, and uses the quarter estimate only to resolve its ambiguity.
     - ``multipath_ppm`` and ``ppm_long_preamble``, and the detection test of the matched filter unit testbench.
   * - S5
     - Abort could not both reach idle in 16 cycles and send its report when the output FIFO is full.
     - Medium
     - A report writer owns the finished report, so the state machine goes idle at once. The first outcome stands, packets always complete, and the next arm waits for the writer.
     - ``fifo_wait_abort``: idle 4 cycles after an abort with the FIFO full, and every packet completes.
   * - S6
     - After every arm the growing search sums crossed a threshold set from the previous pass's mean on noise alone.
     - High
     - The threshold is scaled by the known growth ratio of the leaky sums for the pass number, from a generated table, and the pass mean has a floor of 4. The table now also holds the noise-only quantile of each pass (rows A1 to A4).
     - ``acq_timeout`` and the model self-test ``noise_floor_timeout``. ``make measure-acq`` still shows false acquisitions, listed in the known issues.
   * - A1
     - In the pass that holds the partly filled first symbol of a strong preamble, the aperiodic sidelobes cross the threshold away from the peak. A noise-free L = 31, S = 4 frame 3,001 samples after arm fills pass 12 partly, pass 12 crosses at position 165, and with a single crossing the peak index points 104 samples before the true peak at position 17 of pass 13.
     - High
     - ``CONFIRM`` is 1 at reset, so the count restarts at the true peak in pass 13 and the detection is made in pass 14. The false-alarm probability per position is raised to ``10^-6`` in every pass to keep the detection rate at the same false-acquisition rate.
     - Model self-test ``acq_peak_L31_S4``, ``arrival_after_arm`` and ``arm_ahead_0us``, ``arm_ahead_20us``, ``arm_ahead_100us``.
   * - A2
     - An up step of the AGC during search multiplies the new magnitudes while the threshold still comes from the floor of the pass before and a table made for a steady level. With the reset AGC band, noise of 2.0 rms at the ADC and no frame, the AGC steps up six times by 2 dB in the first 12,540 samples after arm, and 67% of noise-only windows of 31 passes detect. One 6 dB step at pass 14 gives 78%.
     - High
     - The detector follows the gain tags of the front end. A pass that holds a magnitude reached by an up step and starts before the first magnitude whose inputs all follow the step takes no decision, and the first pass after that is pass 1 again. Down steps only raise the threshold and are ignored.
     - Detection test of ``dv/unit/mf`` (up and down tags, two tags in one range, against the Gain steps rules), ``search_long``, ``arrival_after_arm`` and ``clean_l127_s4_agc`` with the AGC on. ``acq_agc_steps_noise`` runs 20 noise-only windows with the AGC ramping up from its reset band, and none acquires.
   * - A3
     - At a low input level the magnitudes take only a few small integer values, and their sums do not follow the distribution of the table. With every register at reset, L = 127 and 0.25 rms at the ADC (mean magnitude 0.68), 78% of noise-only windows detect, and the floor limit of 4 only protected passes 2 and 3.
     - Medium
     - The floor is limited to at least 64, so ``T[2]`` is at least 1,052 at the reset settings. The specification asks for a ``MAG_SHIFT`` that keeps the mean noise magnitude above 64.
     - Detection test of ``dv/unit/mf`` (floors at the limit), and ``acq_quiet_noise_l127`` and ``acq_quiet_noise_l31``, 20 low-level noise-only windows each, none of which acquires.
   * - A4
     - Most detections at the operating point come too late for the frame to be received. With ``CFO_SYMBOLS`` = 8 the coherent start is 11 to 12 symbols after the detection, so a detection after pass 20 of a 32-symbol preamble starts accumulation in the SFD, yet ``make measure-acq`` counted it as a detection.
     - High
     - ``make measure-acq`` also reports the successes and the detections in time for coherent accumulation, and the ideal bound on the 20 usable symbols. The false-alarm probability is the same ``10^-6`` in every pass, which raised the detections by pass 20 from 9.7% to 11.9% of 0 dB searches in the detector calculation. The miss against the target stays in the known issues.
     - ``make measure-acq`` and the detector calculation of ``doc/verification.rst``.

   * - T1
     - The carrier loop was stated to pull in plus or minus 30 kHz at 5 dB per symbol from 10 frames per point. A pass-level model with 400 frames per point loses 8% of frames at a zero residual and 25% at 30 kHz, because a first-gear event with ``KI_START`` 12 moves the frequency by about 17 kHz RMS on the angle noise of a one-symbol reference.
     - Medium
     - ``KI_START`` is 13 at reset, and the pull-in range is stated as the residual at which 99% of frames converge: plus or minus 20 kHz at 8 dB per symbol, about twice the RMS error of the carrier estimate there, and short of the three times asked for. The shortfall is a known issue.
     - ``carrier_residual_sweep``, a known failure while it still expects the earlier 30 kHz range at 5 dB per symbol, and ``make measure-timing``, where 197 of 200 frames give a timestamp.
   * - T2
     - The timing operating point assumed that a 32-symbol preamble commits 16 passes, but the chain commits about 19 at 8 dB per symbol, so the CIR is measured near 20.8 dB, not 20 dB.
     - Low
     - The operating point is stated as 8 dB per symbol at the matched filter peak, and ``make measure-timing`` prints the peak-to-noise ratio that the block reports beside the errors of every frame.
     - ``make measure-timing``, which reports a mean of 21.3 dB from the block.
   * - P1
     - The first level rule made the level pass and the pass after it erasures. With both gain steps of ``gain_step_two_close`` inside the SFD (SFD 0,0,+1,-1,+1,-1,-1,+1, tags at about ``s_j0 - 39`` and ``s_j0 + 261``), SFD symbols 0 to 4 were erased and ``C_J = 768`` stayed below ``CORR * Z = 960``, so the attempt ended in an SFD timeout although the level never changed.
     - High
     - Only a gain tag erases a pass. A level candidate that decides +1 commits as before. A level pass enters the SFD history as a full symbol of its sign, and the wait pass enters with its metric divided by the measured level.
     - ``gain_step_two_close``, ``sfd_pattern_agc`` and ``gain_step_single`` bit-exact against the model, and the CIR RAM unit testbench (``make -f dv/unit/cirram/Makefile run``, ``unit_cirram_gain`` with a 10 dB drop and a 10 dB rise behind 6 dB gain steps)
   * - P2
     - A level pass on an empty SFD symbol measured noise, the level ratio fell to its bound of 1/16, and every later metric grew 16 times. With one gain tag two passes before SFD 0,+1,0,-1,+1,0,0,-1, the test pass on the gap then exceeded ``FALSE`` in a third of the frames at 20 dB.
     - Medium
     - A level candidate with ``|r| <= PLUS/4`` is an ordinary pass and leaves the level due for the next pass.
     - ``sfd_pattern_agc``, and the CIR RAM unit testbench case with a gain step and a 10 dB drop two passes before an SFD that starts with an empty symbol (``unit_cirram_gain``)
   * - P3
     - A 10 dB level drop with no gain step in the second-last preamble symbol is never measured, because the SFD symbols break the run of passes in band. Every non-empty symbol gives ``|r|`` near 81, so ``C_J = 486 < 960`` and the attempt ends in an SFD timeout.
     - Medium
     - The band uses ``|r|``, so -1 symbols count, and a faint pass (``|r| <= PLUS/4``) neither adds to the run in band nor ends it. The empty SFD symbols then keep the run, and the drop of this case is measured on the fifth SFD symbol. A drop later than that, or before an SFD with fewer empty symbols, can still lose the SFD, which the specification states. Deciding the SFD relative to the level of its own window would also change its behaviour on noise, and it is not done in this release.
     - ``level_drop_late`` (this case), bit-exact against the model. The CIR RAM unit testbench covers a drop with no gain step in mid-preamble.
   * - P4
     - An early slip inside the SFD pass (``s_J <= X < s_J + P``) was taken at the start of the test pass and applied by the rescale pass, so the final CIR moved one tap against ``pac_drift_ref`` and the timestamp came out 64 units early in about 1% of frames at 40 ppm.
     - High
     - An early slip taken at the start of the first test pass is dropped at the end of the test passes, for the rescale pass, ``pac_slip_pending`` and ``pac_slips``.
     - CIR RAM unit testbench case with an early slip inside the SFD pass (``unit_cirram_slip_rescale``)
   * - P5
     - The design overview gave ``fe_drift_frac`` 16 fraction bits and ``pac_drift_ref`` at the last committed pass, the accumulator specification 14 bits and the SFD pass. They differ by a factor of 4 and by the drift of a pass when the SFD ends in a -1 symbol.
     - Low
     - The design overview now states 14 fraction bits and the SFD pass, and refers to the accumulator specification for the definitions.
     - Document change, no test
   * - P6
     - At the operating point of ``make measure-timing`` the metric of one pass has a noise spread of 53 to 62 against 238 for a symbol. Two of 200 frames ended in a false SFD because the one test pass scored 133 and 129 against ``FALSE`` = 128 (about 1% of good frames), and two in an SFD timeout because the SFD pass correlated to 581 and 624 against ``CORR * Z`` = 640.
     - High
     - The SFD is false when the metrics of the two passes after it, erased passes left out, sum to more than ``FALSE`` per pass. Good frames are then rejected on 0.04% and continuing preambles accepted on 0.23%, against 0.78% and 2.3% for one pass. ``CORR`` is 0.5625 at reset, below which a true SFD falls on 0.10% of frames, against 0.49% at 0.625. It is not 0.5, because in ``gain_step_two_close`` a window with three erasures, three passes before the end of the SFD, correlates to 769 against 768 and the SFD would be declared early.
     - ``false_sfd``, ``sfd_timeout``, ``sfd_last_symbol``, ``sfd_pattern_agc`` and ``gain_step_two_close`` bit-exact against the model, the CIR RAM unit testbench (``unit_cirram_outcomes`` with a second test pass erased and with one preamble symbol after the SFD, ``unit_cirram_gain`` with a step in the second test pass), and ``make measure-timing``
   * - F1
     - At a high signal level the STS CIR away from the channel holds the cross terms of the pulses with the channel, concentrated in the rows (tap modulo 16) of the channel paths. A path test against the mean of the 64-tap noise window passed 65% of early copies leading by 16 samples at a pulse-to-noise ratio of 20, and 6% of 3 m copies in four-path channels.
     - High
     - The reference of the path test is the mean of 16 taps in the rows of the two path taps, 64 to 176 taps away, and the threshold was re-derived for it (0.54% of noise-only sets pass at the reset 3.0).
     - Model self-test cases ``path_reference_row``, ``path_reference_wraps``, ``path_reference_not_near`` and ``path_reference_not_far``. The early-copy sets of ``make measure-sts``, the lead sweep ``sweep_sts_early_copy_lead``, and the strong-signal sweeps of ``make sweep-sts``, where 12 of 100 copies 16 samples ahead on one path still pass, so the fix is partial.
   * - F2
     - ``PATH_MULT = 0`` read three ways: every later STS timestamp a mismatch (first-path specification), every one accepted (the threshold formula), or the test off (register table).
     - Medium
     - Both documents state that the test fails with ``PATH_MULT = 0``, so the distance test stands alone.
     - Model self-test case ``path_mult_zero``
   * - F3
     - The verification document still described the NumPy timing model on ``|I| + |Q|`` with a phase turn, and a reported PNR of 19 to 22 dB at 20 dB.
     - Medium
     - The timing model uses the exact magnitude with no turn, and the PNR paragraph gives 21.05 dB.
     - ``make measure-timing`` (NumPy model comparison)
   * - F4
     - The generator pulse keeps 2.3% of its peak at 4.6 samples and 1.7% at 5 samples, so a copy leading by 5.5 samples passed the path test in 189 of 300 frames at a pulse-to-noise ratio of 20.
     - Low
     - The side lobes are given in the specification, and the lead down to which a copy is caught is qualified by the STS peak-to-noise ratio.
     - Lead sweep ``sweep_sts_early_copy_lead`` at the operating point, and the strong-signal sweeps ``sweep_sts_early_copy_strong_single`` and ``sweep_sts_early_copy_strong_multipath`` (``make sweep-sts``, outside ``make test``), where copies still pass at an STS peak-to-noise ratio above about 90, as the known issues list.
   * - F5
     - The path taps were taken modulo 256, so a preamble timestamp outside the STS window (``BACK`` above 128, or a lead beyond the window) picked a tap 255 lags away.
     - Low
     - The test fails when ``e < 0`` or ``e >= 64*255``, with ``F_s`` unwrapped.
     - Model self-test cases ``path_e_zero``, ``path_e_negative``, ``path_first_negative``, ``path_tap_254``, ``path_e_at_end`` and ``path_distance_far``
   * - F6
     - The specification claimed the path test catches about 98% of wrong keys at any level. At a pulse-to-noise ratio of 20 a float model caught 323 of 400.
     - Low
     - The claim is dropped. The amplitude test carries wrong keys at a high level.
     - Document change, no test
   * - F7
     - The outcome table and the ``LIMIT`` field text did not cover an STS timestamp earlier than the preamble timestamp by more than the limit.
     - Low
     - Both name the earlier and the later case.
     - Model self-test case ``path_below_minus_limit``
   * - F8
     - The upper bound of the magnitude, 1191.6 times the amplitude, is exceeded by up to 0.0005% because the gain is 1191.606.
     - Low
     - The bound is given as 1191.61.
     - Model self-test case ``fpt_magnitude_taps``
   * - C1
     - A timeout that falls due while a candidate is under test ends the attempt in the cycle of a new candidate's ``acq_srch_restart``, whose origin lies after the next ``seq_start``. Read literally, the accumulator's search rule would then start the next attempt's passes at the old origin, 177 positions off with ``P`` = 1016, and pass 1 would read positions that the attempt never wrote.
     - High
     - The accumulator specification states that ``seq_start`` and the end of the search drop a restart whose origin has not been presented, which the RTL already did.
     - ``make -f dv/unit/cirram/Makefile run`` (coherent start before and after a restart origin) and the checker assertion that the acquisition unit sends no restart left over from an earlier attempt (row C2)
   * - C2
     - A far crossing confirmed in the cycle of ``acq_detect`` could be read as replacing the candidate that passed. The sequencer is then in ``CFO`` with no timeout and waits for an ``acq_cfo_done`` that never comes.
     - High
     - The acquisition specification states that a crossing confirmed in the cycle of ``acq_detect`` or later gives no candidate and no restart, which the RTL and the model already did.
     - Bound checker assertion of the acquisition unit (no ``acq_srch_restart`` from ``acq_detect`` to the next ``seq_start``) in every simulation, and a unit testbench test with the crossing in that cycle and one cycle before it
   * - C3
     - With ``S = 4`` the STS puts its energy on every eighth position, so at a level a little above the noise its candidates are weak. They pass untested, get no preamble check and hold the attempt until ``SFD_CFG.TIMEOUT``.
     - Medium
     - The false claim that the STS always gives strong candidates is removed. No fix in this release. Testing weak candidates, even at a ratio of 0.45, or checking weak detections drops weak preambles as well and missed more next frames at this level in a model run. Listed in the README known issues.
     - ``measure_next_frame_1500_low`` (``make measure-recovery``), a known failure
   * - C4
     - The Decision section found a candidate where ``C`` reaches ``CONFIRM + 1``, while Candidates needed ``C >= CONFIRM + 1``. Under the first reading a preamble that kept confirming while a near candidate was tested would never become a candidate after that test failed.
     - Medium
     - Decision now points to Candidates and uses ``C >= CONFIRM + 1``, as the RTL and the model do.
     - Model self-tests ``acq_candidate_near_pos106`` and ``acq_candidate_near_pos74``, and the unit testbench test of a near crossing
   * - C5
     - The sequencer text let a candidate found just before the timeout fell due detect, while the rule ended the attempt when that candidate's restart came in the due cycle.
     - Low
     - The text now names the cycle of ``acq_srch_restart`` against the due cycle.
     - ``acq_timeout_in_test``, ``acq_timeout_test_fails``, the ``trn_seq`` proof of the request rule and the model self-test ``acq_timeout_at_replacement``
   * - C6
     - The description of the matched filter unit testbench in the verification document still gave the old rules (no test with one carrier symbol, a restart only after a failed test, the old latencies).
     - Low
     - The description follows the acquisition specification.
     - Document change, ``make -f dv/unit/mf/Makefile run``
   * - C7
     - A weak noise candidate blocks a preamble whose peak lies within 16 positions of it (33 of 128 positions with ``P`` = 128), because a near crossing never replaces a candidate. The weak candidate passes untested, and its CIR is centred away from the path.
     - Low
     - No fix in this release, because the strength of a new crossing is known only 15 cycles after the replacement decision. Noise candidates come from the search's false-alarm rate, so the case is rare. Listed in the README known issues.
     - Not covered by a test of its own
   * - C8
     - The rule that ended a strong detection holding fewer than ``N_sfd`` commits at pass ``2 * N_sfd - 1`` counted erased passes, so gain steps that erased seven passes of a noise-free frame ended it in the SFD timeout. The rule that ended it at a second miss while ``N = 1`` also ended preambles whose second pass met an empty SFD symbol or a faint symbol.
     - High
     - The preamble check is now a negative rule, which ends a strong detection when a pass of ``d = -1`` has left every SFD position whose value is not +1 without a declaration, and a commit rule that counts only passes that are not erased, level or wait passes. A first form of the negative rule that waited only for the -1 values of the pattern ended frames whose empty SFD symbols scored -1 on noise in ``measure_sts_clean_cir20``, so it waits for the empty values as well.
     - ``gain_steps_erase_passes``, ``sts_detect_preamble_check``, model self-tests ``pac_preamble_negative`` and ``pac_preamble_commits``, the ``unit_cirram_check_*`` tests, and ``make measure-sts`` and ``make measure-recovery``, where the recovery target is still missed (README known issues)
   * - N1
     - The NCO unit testbench found two cases in which the NCO differed from the front end specification. Two tracking updates whose samples fall in one cycle (``e`` and ``e + 1``, ``e`` and ``e + 2``, or lanes 1 and 2) were each to act at their own sample, but the NCO takes one update per cycle and applies the second at lane 0 of the next cycle. An ``acq_nco_load`` taken in the cycle after ``seq_start`` replaced the attempt start, which the NCO holds as its pending load, so the samples from ``seq_arm_index`` up to the load kept the phase and frequency of the previous attempt instead of phase 0 and ``NCO_FREQ``.
     - Low
     - Neither case occurs in the block. The first ``acq_nco_load`` of an attempt comes at least 228 cycles after ``seq_start``, and the tracking updates of one source are more than 100 samples apart and those of two sources more than 500 apart. The front end specification now states what the NCO does (NCO section), and the RTL is unchanged.
     - ``unit_nco_update_pair`` and ``unit_nco_load_before_start`` of the NCO unit testbench (``make -f dv/unit/nco/Makefile run``), the second also with loads in the cycle of the start sample on the pins and one and two cycles later
