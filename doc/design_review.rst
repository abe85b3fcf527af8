Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was raised later against the plan. The redesign of the search detector (pulse filter, per-pass threshold table, floor clip) got the same review of its specification before its RTL, and its rows start with A. Each row gives the failing case, its severity, the fix, and the test or run that covers it. A test named here is a case file in ``dv/tests/cases/`` run by ``make test`` unless the row says otherwise.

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
     - ``gain_step_up_accum``, ``gain_step_down_accum``, ``gain_step_refill``, ``gain_step_two_close`` and ``gain_step_double``, bit-exact against the model. ``gain_step_single`` drops the input level itself and is a listed known failure.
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
     - ``cir_hold``. The re-arm time after a CIR-held error and a readout during search are not covered yet.
   * - R6
     - The first-path tap phase differed between chains by the NCO phase at detection.
     - High
     - The NCO is loaded with phase zero at a fixed offset from the detected peak, and the report carries the NCO phase at the middle STS pulse.
     - Not covered. The testbench has one instance, and the STS phase field is not built.
   * - R7
     - The quarter-symbol carrier estimate is too coarse for the SFD and the STS, and nothing tracked.
     - High
     - A second-order tracking loop in the front end, fed by the symbol metric (and later the STS block sums and the payload).
     - ``multipath_ppm``, ``ppm_long_preamble`` and ``one_sample_200``. ``sts_ppm_4096`` runs a 4,096-pulse STS at +40 and -40 ppm with the STS block tracking events and compares the STS CIR with the model bit for bit. The payload is not built.
   * - R8
     - Sample-clock drift smeared the impulse responses.
     - Medium
     - A drift rate derived from the frequency word and one-sample slips applied by the accumulator at pass boundaries.
     - ``ppm_long_preamble`` (1,024 symbols at 40 ppm) and the ``make measure-timing`` run. For the STS window, ``sts_ppm_4096`` (slips inside a 4,096-pulse window) and the model tests ``sts_window_ppm_plus40`` and ``sts_window_ppm_minus40`` (peak kept on tap 128).
   * - R9
     - Re-arm waited for room for a full packet while the host held TREADY low.
     - Medium
     - Room is checked only when a report is due, for that packet's own size.
     - ``rearm_fifo_room``.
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
     - The key and counter form a shadow set committed by ``STS_COMMIT``. The sequence unit copies a fresh set at coherent start, uses it once, and fails the STS without one (see :doc:`interface`, STS key and counter).
     - Not built yet. The rule is in the specification and the case in the test plan.
   * - S2
     - Correcting timestamps by whole slips leaves up to half a sample of drift error (about 8.7 cm RMS at 15 ppm over a long STS).
     - Medium
     - Record the drift accumulator fraction at the reference sample and its mean over each accumulation, and add the difference to the timestamp.
     - Still open, listed in the known issues.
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
     - Detection test of ``dv/unit/mf`` (up and down tags, two tags in one range, against the Gain steps rules), ``search_long``, ``arrival_after_arm`` and ``clean_l127_s4_agc`` with the AGC on. A noise-only case with the six-step AGC ramp is not in the test plan yet.
   * - A3
     - At a low input level the magnitudes take only a few small integer values, and their sums do not follow the distribution of the table. With every register at reset, L = 127 and 0.25 rms at the ADC (mean magnitude 0.68), 78% of noise-only windows detect, and the floor limit of 4 only protected passes 2 and 3.
     - Medium
     - The floor is limited to at least 64, so ``T[2]`` is at least 1,052 at the reset settings. The specification asks for a ``MAG_SHIFT`` that keeps the mean noise magnitude above 64.
     - Detection test of ``dv/unit/mf`` (floors at the limit). The low-level noise-only windows are not in the test plan yet.
   * - A4
     - Most detections at the operating point come too late for the frame to be received. With ``CFO_SYMBOLS`` = 8 the coherent start is 11 to 12 symbols after the detection, so a detection after pass 20 of a 32-symbol preamble starts accumulation in the SFD, yet ``make measure-acq`` counted it as a detection.
     - High
     - ``make measure-acq`` also reports the successes and the detections in time for coherent accumulation, and the ideal bound on the 20 usable symbols. The false-alarm probability is the same ``10^-6`` in every pass, which raised the detections by pass 20 from 9.7% to 11.9% of 0 dB searches in the detector calculation. The miss against the target stays in the known issues.
     - ``make measure-acq`` and the detector calculation of ``doc/verification.rst``.

