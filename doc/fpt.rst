First path and timestamp
========================

The first-path unit ``trn_fpt`` reads the committed preamble CIR after the accumulator declares it final, finds the strongest tap, estimates the noise floor, searches back from the peak for the leading edge, interpolates the first path to 1/64 sample and forms the preamble timestamp. One engine does this twice per attempt, first on the preamble CIR through the accumulator read port and then on the STS CIR through the row read port of the sequence unit, in a few sweeps of eight taps per read. Every decision uses a magnitude that is homogeneous in the tap values, so a CIR scaled by a positive integer gives exactly the same first path.

The engine is parameterised by the taps per read (``TAPS``, 8 for the preamble CIR) and the largest CIR length (``CIR_MAX``, 1,024). The rules below are written for the preamble CIR.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and synchronized active-low reset
   * - ``seq_start``, ``seq_stop``
     - in
     - 1 each
     - Attempt start and end
   * - ``cfg_frame_l``, ``cfg_frame_s16``
     - in
     - 7, 1
     - Code length ``L`` and spreading factor select (``S`` = 16 when set, else 4)
   * - ``cfg_fp_noise_mult``, ``cfg_fp_peak_frac``, ``cfg_fp_back``
     - in
     - 8, 8, 10
     - ``FP_CFG`` fields
   * - ``cfg_fp_noise_offset``, ``cfg_fp_noise_log2``
     - in
     - 10, 4
     - ``FP_NOISE`` fields
   * - ``cfg_ant_delay``
     - in
     - 16
     - ``ANT_DELAY``, signed
   * - ``pac_sfd``, ``pac_sfd_time``
     - in
     - 1, 40
     - SFD event and the time base of tap 0 of the last SFD symbol's pass
   * - ``pac_done``
     - in
     - 1
     - The CIR is final
   * - ``pac_symbols``, ``pac_slip_pending``
     - in
     - 16, 2
     - Committed passes and the signed pending slip, sampled with ``pac_done``
   * - ``pac_drift_ref``, ``pac_drift_sum``
     - in
     - 16, 32
     - Drift fraction of the SFD pass and the sum over the committed passes, signed with 14 fraction bits, sampled with ``pac_done``
   * - ``cfg_fp_pnr_min``
     - in
     - 16
     - ``FP_QUALITY`` field
   * - ``fe_mid_valid``, ``fe_mid_phase``
     - in
     - 1, 16
     - NCO phase at the middle STS pulse
   * - ``pac_rd_valid``, ``pac_rd_data``, ``pac_rd_error``
     - in
     - 1, 448, 1
     - Read data, tap ``t + k`` in bits ``[56k+55:56k]`` with the in-phase part in the low 28 bits, and the uncorrectable-error flag
   * - ``fpt_rd_req``, ``fpt_rd_tap``
     - out
     - 1, 10
     - Read request and its first tap, a multiple of 8
   * - ``fpt_pre_valid``
     - out
     - 1
     - One-cycle pulse, the preamble run ended without an error and its results are valid
   * - ``fpt_done``
     - out
     - 1
     - One-cycle pulse, both runs passed (see STS first path and cross-check)
   * - ``fpt_error``, ``fpt_error_code``
     - out
     - 1, 4
     - One-cycle pulse in place of ``fpt_pre_valid``, the CIR failed its quality test
   * - ``fpt_ts``
     - out
     - 40
     - Preamble timestamp
   * - ``fpt_fp``
     - out
     - 16
     - First path, tap times 64 plus fraction
   * - ``fpt_pnr``
     - out
     - 16
     - Peak-to-noise ratio, 8 fraction bits
   * - ``fpt_tap_i``, ``fpt_tap_q``
     - out
     - 28 each
     - First-path tap, signed
   * - ``fpt_amp``
     - out
     - 16
     - First-path amplitude per committed symbol
   * - ``fpt_drift``
     - out
     - 16
     - Drift correction added to ``fpt_ts``, signed, 1/64 sample
   * - ``fpt_mid_phase``
     - out
     - 16
     - ``fe_mid_phase`` of the attempt

The unit does not use ``seq_arm_index`` or ``pac_peak_tap``. It finds the peak itself, so the two can never disagree about ties.

Configuration
-------------

The unit registers its configuration at ``seq_start`` and derives these values from it.

.. list-table::
   :header-rows: 1

   * - Value
     - Rule
   * - ``S``
     - 16 when ``cfg_frame_s16`` is set, else 4
   * - ``P``
     - ``2*L*S``, raised to 8 if smaller and lowered to 1,024 if larger (the frame format allows only 128 to 1,024)
   * - ``B``
     - ``min(BACK, P - 1)``
   * - ``G``
     - ``min(LOG2, 10)``
   * - ``W``
     - ``2^G``, the noise window length
   * - ``NOISE_MULT``
     - Unsigned, 4 fraction bits (0x40 is 4.0)
   * - ``PEAK_FRAC``
     - Unsigned, 8 fraction bits (0x20 is 0.125)
   * - ``OFFSET``
     - Unsigned, taps after the peak where the noise window starts
   * - ``ANT_DELAY``
     - Signed 16 bits, sign-extended to 40 bits
   * - ``PNR_MIN``
     - ``cfg_fp_pnr_min``, unsigned with 8 fraction bits, the units of ``fpt_pnr``

Operation
---------

The unit waits for ``pac_done`` after ``seq_start``. It captures ``pac_sfd_time`` at every ``pac_sfd`` pulse of the attempt (zero if none came), ``fe_mid_phase`` at every ``fe_mid_valid`` pulse of the attempt (zero if none came), and ``pac_symbols``, ``pac_slip_pending``, ``pac_drift_ref`` and ``pac_drift_sum`` with ``pac_done``. It then computes the results below and asserts ``fpt_pre_valid``, or ``fpt_error`` when the quality test fails, for one cycle. All arithmetic is on integers. Floor means rounding toward minus infinity, as an arithmetic shift right does.

In the rules, ``I(t)`` and ``Q(t)`` are the 28-bit signed parts of CIR tap ``t``. A tap number ``t`` outside 0 to ``P - 1`` stands for tap ``t mod P`` (the mathematical modulo, always in 0 to ``P - 1``), because the CIR is periodic.

Magnitude
~~~~~~~~~

The magnitude of tap ``t`` is formed on integers by folding the tap into the first octant and turning it towards the real axis in four vectoring steps:

.. code-block:: text

    X0 = 1024 * max(|I(t)|, |Q(t)|)
    Y0 = 1024 * min(|I(t)|, |Q(t)|)
    for k = 1 .. 4:
        Xk = X(k-1) + (Y(k-1) >> k),  Yk = Y(k-1) - (X(k-1) >> k)    when Y(k-1) >= 0
        Xk = X(k-1) - (Y(k-1) >> k),  Yk = Y(k-1) + (X(k-1) >> k)    when Y(k-1) < 0
    m(t) = X4

``>>`` is an arithmetic shift. No shift drops a nonzero bit, because ``X0`` and ``Y0`` carry ten zero bits below the tap value and the four steps shift by ten bits in all. ``m(t)`` therefore equals ``1024 * 1.16368 * A * cos(r)``, where ``A`` is the amplitude ``sqrt(I(t)^2 + Q(t)^2)`` and ``r`` the angle left after the four steps, at most 3.58 degrees. At any phase of the tap ``m(t)`` lies between 0.99805 and 1 times ``1191.61 * A``, and a tap scaled by a positive integer has its magnitude scaled by the same integer. ``m`` is unsigned and below 2^38 for the 28-bit preamble taps and below 2^30 for the 20-bit STS taps. ``Yk`` is signed.

Peak
~~~~

The peak tap ``pk`` is the smallest ``t`` in 0 to ``P - 1`` whose magnitude equals the largest magnitude of the CIR. ``Mpk = m(pk)``.

Noise
~~~~~

The noise window starts at ``O = (pk + OFFSET) mod P`` and holds ``W`` taps. The noise sum is

``Nsum = sum over i = 0 .. W-1 of m(O + i)``

as an exact 48-bit value. When ``W`` is larger than ``P`` a tap is counted as often as the window passes it. The noise mean is ``Nsum / W``.

Threshold
~~~~~~~~~

Two thresholds are formed from the noise sum and the peak:

``Tn = min(floor(NOISE_MULT * Nsum / 2^(G+4)), 2^38 - 1)``

``Tp = floor(PEAK_FRAC * Mpk / 2^8)``

A tap is above threshold when ``m(t) > Tn`` and ``m(t) > Tp``. Because ``m`` is an integer, this is exactly the homogeneous test ``m(t) * 2^(G+4) > NOISE_MULT * Nsum`` and ``m(t) * 256 > PEAK_FRAC * Mpk``, that is a magnitude above ``NOISE_MULT`` times the noise mean and above ``PEAK_FRAC`` times the peak. The maximum of the noise window takes no part, so ``NOISE_MULT`` alone sets the false-edge rate.

Leading edge and first path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The search window holds the integers ``t`` from ``pk - B`` to ``pk``. These are unwrapped tap numbers, so ``t`` can be negative. The leading edge ``E`` is the smallest ``t`` in the window that is above threshold. The peak itself always counts as above threshold, so ``E = pk`` when no earlier tap passes.

From the leading edge the unit walks forward to the first local maximum. The first-path tap ``F`` is the smallest integer ``t >= E`` with ``m(t) >= m(t + 1)``. The walk always stops at ``pk`` or earlier, because ``pk`` is the largest magnitude, so ``pk - B <= F <= pk``. ``F`` is a signed value and keeps its sign in the timestamp.

Interpolation
~~~~~~~~~~~~~

A parabola is fitted through ``a = m(F - 1)``, ``b = m(F)`` and ``c = m(F + 1)``. Its vertex lies ``(c - a) / (2 * (2b - a - c))`` samples after ``F``. The fraction ``frac``, in 1/64 sample, is computed from

``D = 2b - a - c``

as follows:

- when ``D <= 0``, ``frac = 0``,
- otherwise ``q = floor((64 * |c - a| + D) / (2 * D))``, and ``frac = min(q, 32)`` when ``c >= a`` or ``frac = -min(q, 32)`` when ``c < a``.

This is the vertex offset times 64 rounded half away from zero and limited to [-32, 32]. It is unchanged when ``a``, ``b`` and ``c`` are multiplied by one positive integer. ``D <= 0`` occurs only when ``a = b = c`` or when ``F = pk - B`` and the tap before the window is larger than ``b``. The limit of 32 is reached only in the second case.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``fpt_fp``
     - ``(64*F + frac) mod 64P``, in 0 to ``64P - 1``
   * - ``fpt_ts``
     - ``(pac_sfd_time + 64*(F + pac_slip_pending) + frac + drift + 128*(S + 512) + ANT_DELAY) mod 2^40``
   * - ``fpt_drift``
     - ``drift`` (see Drift correction)
   * - ``fpt_pnr``
     - ``min(floor(Mpk * 2^(G+8) / Nsum), 65535)``, and 65535 when ``Nsum`` is zero
   * - ``fpt_amp``
     - ``min(floor(b / (1024 * pac_symbols)), 65535)``, and 65535 when ``pac_symbols`` is zero
   * - ``fpt_tap_i``, ``fpt_tap_q``
     - ``I(F)`` and ``Q(F)``, that is tap ``F mod P``
   * - ``fpt_mid_phase``
     - The captured ``fe_mid_phase``

``pac_slip_pending`` is taken as a two's-complement value (-2 to 1). The results stay on the outputs from ``fpt_pre_valid`` until the next ``seq_start``, which clears them to zero. The STS run never changes them, so the payload unit can read ``fpt_fp`` from ``fpt_pre_valid`` on.

Drift correction
~~~~~~~~~~~~~~~~

The slips keep every pass aligned to the signal to within a fraction of a sample, and that fraction moves from pass to pass at the sample clock drift. The committed CIR sits at the mean fraction of its passes, while the timestamp is taken at the SFD pass. The correction adds the difference, in 1/64 sample:

.. code-block:: text

    N = pac_symbols, R = pac_drift_ref, T = pac_drift_sum     (R and T signed)
    v = 64 * (N*R - T)                                        exact, 40-bit signed
    u = N * 2^14
    q = floor((2*|v| + u) / (2*u))                            round half away from zero
    drift = 0                            when N = 0
            min(q, 32767)                when v >= 0
            -min(q, 32767)               when v < 0

``R`` is the fraction of the SFD pass and ``T`` the sum of the fractions of the committed passes (see the front end and accumulator specifications). The raw fractions can be summed across slips. A late slip starts the next pass one sample later and lowers the fraction by one sample, and the shift that applies an early slip moves every older pass by the same sample that the fraction jumped at the slip. The accumulator drops an early slip taken at the start of the test pass, so the final CIR always lies in the frame of the SFD pass.

``drift`` is zero with ``DRIFT_EN`` clear. At 40 ppm and 20 committed passes of 1,016 samples it reaches about 26, that is 12 cm. On a copy of the C reference model with this correction, the RMS error against the truth over 60 multipath frames at the timing operating point fell from 10.3 cm to 3.3 cm.

Quality test
~~~~~~~~~~~~

An attempt that acquired on noise can still pass the SFD tests, because the accumulator commits the passes whose noise agrees with its reference and so builds a false peak. Its CIR has a low peak-to-noise ratio. When ``fpt_pnr < PNR_MIN``, the unit asserts ``fpt_error`` with ``fpt_error_code = TRN_ERR_PRE_QUALITY`` in the cycle in which it would assert ``fpt_pre_valid``, and asserts neither ``fpt_pre_valid`` nor ``fpt_done`` in this attempt. The results stay on the outputs as for a completed run. ``PNR_MIN = 0`` turns the test off.

The reset value of ``PNR_MIN`` is 6.0. A floating-point simulation of the commit rule of the accumulator on 2,000 noise-only CIRs of 1,016 taps (40 passes each, ``PLUS`` at its reset value) gave ``fpt_pnr`` values with a median of 3.3 and a largest value of 5.84, whatever the number of committed passes. That simulation used the earlier magnitude ``|I| + |Q|``. On noise-only STS windows (below) the change to the present magnitude lowered the 99th percentile of the peak-to-noise ratio by 5%, so 6.0 keeps its margin. Frames at the timing operating point gave a median of 11.4 on the reference model with the earlier magnitude.

Timestamp
~~~~~~~~~

The timestamp is the time base of the ranging marker, the centre of the first-path pulse of STS chip 0 (see the frame format specification). The matched filter output with index ``n`` peaks when a pulse centred on sample ``n`` is at the last code chip of a symbol. Tap ``t`` of the pass that holds the last SFD symbol is matched filter output ``pac_sfd_index + t``, so the first path of that symbol's last code chip is centred on sample ``pac_sfd_index + F + frac/64``. Its time base is ``pac_sfd_time + 64*F + frac``, because the time base advances 64 per sample.

The last code chip is chip ``(L-1)*S`` of the symbol, and the symbol ends at chip ``L*S``. The STS starts 512 chips after the end, so STS chip 0 follows the last code chip by ``S + 512`` chips, that is ``2*S + 1024`` samples or ``128*(S + 512)`` time base units. The pending slip moves the committed CIR against the last SFD pass by ``pac_slip_pending`` samples, the drift correction moves the CIR position from the mean of its passes to the SFD pass, and the antenna delay is added last.

A time base sync during the attempt makes the timestamp invalid. The sequencer tracks that, not this unit.

STS first path and cross-check
------------------------------

After the preamble run the unit finds the first path of the STS CIR with the same rules and checks it against the preamble. The STS CIR is the 256-tap window of the sequence unit, whose tap 128 holds the preamble peak path (see the sequence unit specification).

Sequence
~~~~~~~~

The unit captures ``sts_done``, ``sts_stale``, ``sts_origin``, ``sts_drift_ref``, ``sts_drift_sum`` and ``sts_drift_count`` whenever ``sts_done`` is high during the attempt. When the preamble run has ended with ``fpt_pre_valid`` and ``sts_done`` has come, the engine starts the STS run. It ends with exactly one of ``fpt_done``, or ``fpt_error`` with ``TRN_ERR_STS_QUALITY`` or ``TRN_ERR_PATH_MISMATCH``, so ``fpt_done`` means that both runs passed. A preamble run that ends with an error (quality test or RAM error) has no STS run. The preamble run normally ends long before ``sts_done``, because the bound of the Read port section lies far below the 5,461 cycles of the shortest STS window. The STS run waits for it otherwise.

The STS run loads the settings of the table below in place of the attempt settings, with no slip and with the STS drift values in place of the accumulator ones. The engine sends its reads to the accumulator port during the preamble run and to the row read port of the sequence unit during the STS run, and it writes the STS results to the ``fpt_sts_*`` outputs only.

Rules of the STS run
~~~~~~~~~~~~~~~~~~~~

The run applies Magnitude, Peak, Noise, Threshold, Leading edge, First path and Interpolation above to the STS CIR with these values. ``I(t)`` and ``Q(t)`` are the 20-bit taps, sign-extended.

.. list-table::
   :header-rows: 1

   * - Value
     - STS run
   * - ``P``
     - 256
   * - ``B``
     - ``min(BACK, 255)``
   * - ``OFFSET``
     - 128, so the noise window lies half the CIR away from the peak
   * - ``G``
     - 6 (``W`` = 64)
   * - ``NOISE_MULT``, ``PEAK_FRAC``
     - As for the preamble

It gives ``F_s``, ``frac_s``, ``pk_s``, ``Mpk_s``, ``Nsum_s`` and ``b_s = m(F_s)``. ``K = 128*B_sts`` is the number of STS pulses of the attempt, with ``B_sts`` the clamped ``STS_BLOCKS`` (8 to 32).

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``fpt_sts_fp``
     - ``(64*F_s + frac_s) mod 16384``
   * - ``fpt_sts_ts``
     - ``(pac_sfd_time + 64*(sts_origin + F_s) + frac_s + drift_s + ANT_DELAY) mod 2^40``
   * - ``fpt_sts_pnr``
     - ``min(floor(Mpk_s * 2^14 / Nsum_s), 65535)``, and 65535 when ``Nsum_s`` is zero
   * - ``fpt_sts_amp``
     - ``min(floor(b_s / (2048*B_sts)), 65535)``, the amplitude per pulse with 6 fraction bits
   * - ``fpt_sts_tap_i``, ``fpt_sts_tap_q``
     - ``I(F_s mod 256)`` and ``Q(F_s mod 256)``, 20 bits each

``sts_origin`` is the number of samples from ``s = pac_sfd_index`` to the sample that tap 0 covers for STS pulse 0, including the drift slips counted up to STS position 0 (see the sequence unit specification). The STS timestamp therefore marks the same point as the preamble timestamp, the first path of STS chip 0. ``drift_s`` moves the STS CIR position from the mean drift fraction of its pulses to that of pulse 0. It follows the rule of Drift correction above with ``N = sts_drift_count``, ``R = sts_drift_ref`` and ``T = sts_drift_sum``, and it is zero when ``sts_drift_count`` is zero or ``DRIFT_EN`` is clear (the front end then sends zero fractions). At 40 ppm the drift over half of a 1,024-pulse STS is 0.33 sample (21 units), and a slip inside the STS can move the mean fraction by up to 0.75 sample.

Ports of the STS run
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``sts_done``, ``sts_stale``, ``sts_origin``
     - in
     - 1, 1, 12
     - End of the STS window, stale key flag and window origin
   * - ``sts_drift_ref``, ``sts_drift_sum``, ``sts_drift_count``
     - in
     - 16, 32, 16
     - Drift fraction at the first counted event, the sum and the number of counted events (see the sequence unit specification)
   * - ``fpt_sts_rd_req``, ``fpt_sts_rd_row``
     - out
     - 1, 4
     - Read of taps ``16*row`` to ``16*row + 15``
   * - ``sts_rd_valid``, ``sts_rd_data``
     - in
     - 1, 640
     - Read data, tap ``16*row + c`` in bits ``[40c+39:40c]``, in-phase in the low 20 bits
   * - ``cfg_frame_sts_blocks``, ``cfg_sts_pnr_min``, ``cfg_sts_amp_min``, ``cfg_path_limit``, ``cfg_path_mult``
     - in
     - 6, 16, 16, 16, 8
     - ``FRAME.STS_BLOCKS``, ``STS_LIMITS`` and ``PATH_LIMIT`` fields
   * - ``cfg_code``
     - in
     - 254
     - The code chips, for ``Z``
   * - ``fpt_error``, ``fpt_error_code``
     - out
     - 1, 4
     - One-cycle pulse in place of ``fpt_done`` with ``TRN_ERR_STS_QUALITY`` or ``TRN_ERR_PATH_MISMATCH``
   * - ``fpt_sts_ts``, ``fpt_sts_fp``, ``fpt_sts_pnr``, ``fpt_sts_amp``
     - out
     - 40, 16, 16, 16
     - STS timestamp, first path, peak-to-noise ratio and amplitude
   * - ``fpt_sts_tap_i``, ``fpt_sts_tap_q``
     - out
     - 20 each
     - STS first-path tap, signed

The STS run reads each group of 16 taps once for each of its 8-tap reads, with the read latency of the sequence unit (2 cycles).

Cross-check
~~~~~~~~~~~

The STS run ends with the first of these that holds, in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - ``sts_stale`` is set
     - ``fpt_error`` with ``TRN_ERR_STS_QUALITY``
   * - ``PNR_MIN_S != 0`` and ``fpt_sts_pnr < PNR_MIN_S``
     - ``fpt_error`` with ``TRN_ERR_STS_QUALITY``
   * - ``fpt_sts_amp * Z * 4 < AMP_MIN * fpt_amp``
     - ``fpt_error`` with ``TRN_ERR_STS_QUALITY``
   * - ``D < -PATH_LIMIT``, with ``D = fpt_sts_ts - fpt_ts`` as a signed 40-bit difference
     - ``fpt_error`` with ``TRN_ERR_PATH_MISMATCH``
   * - ``D > PATH_LIMIT`` and the path test below fails
     - ``fpt_error`` with ``TRN_ERR_PATH_MISMATCH``
   * - Otherwise
     - ``fpt_done``

``PNR_MIN_S`` and ``AMP_MIN`` are the fields of ``STS_LIMITS``, and ``PATH_LIMIT`` and ``PATH_MULT`` the fields ``LIMIT`` and ``MULT`` of ``PATH_LIMIT`` (see the interface specification). ``Z`` is the number of nonzero chips among code chips 0 to ``L - 1``. The preamble first-path amplitude per symbol holds ``Z`` pulses and the STS amplitude per pulse (6 fraction bits) holds one, so the test compares the amplitude of one pulse in the two CIRs: it fails when that ratio is below ``AMP_MIN``, which has 8 fraction bits. The reset value 0.5 lies halfway between a matching sequence, where the ratio is about 1 at any signal level, and a wrong key or counter, where every STS tap is a sum of ``K`` terms of random sign and the ratio falls to about ``1/sqrt(K)`` of the signal or to the noise. ``AMP_MIN = 0`` turns the test off.

At low and moderate signal levels every STS tap of a wrong key is a sum of ``K`` terms of random sign, and the STS CIR looks like noise. For a window of noise alone, ``fpt_sts_pnr`` depends neither on the level nor on ``K``. A floating-point simulation of the rules above on 200,000 windows of complex Gaussian noise gave a median of 2.77, a 99th percentile of 3.74 and a 99.9th percentile of 4.20. The reset value of ``PNR_MIN_S`` is 3.875, above 99.5% of those windows, so the peak-to-noise test alone flags 99% of the wrong keys whose CIR looks like noise. A clean STS of ``K`` pulses, each with amplitude ``a`` at the path peak against a complex noise rms ``sigma`` per sample, gives about ``1.13 * a * sqrt(K) / sigma``, because the mean magnitude of complex Gaussian noise is ``sqrt(pi)/2`` of its rms. The test therefore needs ``a * sqrt(K) / sigma`` of about 3.4 or more, an STS CIR peak-to-noise ratio of 11 dB, and each doubling of ``K`` adds 3 dB.

At a high signal level the random sums of a wrong key stay in the rows of the path, while the 64-tap noise window spans all rows, so the peak-to-noise ratio of a wrong key grows with the signal. The reference model gave 6.5 to 35 (median 11.0) for 60 wrong-key frames at amplitude 10 and noise 0.5. The amplitude test catches those, with a ratio of one pulse of 32/1024 to 144/1024 for the same frames against about 1 for matching ones. A wrong key whose random peak lies more than ``PATH_LIMIT`` from the preamble first path can also fail the path test, which catches most wrong keys at a low level. At a high level the amplitude test carries the check.

At the operating point of ``make measure-sts`` (1,024 pulses, 20 dB over all 32 preamble symbols, so about 16.7 dB in a committed CIR of 15 symbols) a pulse carries 0.157 of the noise rms, and a clean STS gives 5.7 (median) with a 1st percentile of 3.2 in the block. There the clean and wrong-key distributions overlap at the 1% level, so no ``STS_LIMITS`` setting flags at most 1% of clean frames and at least 99% of wrong keys by the quality test alone. An early preamble copy moves the preamble first path but not the STS first path, which the attacker cannot predict, so the two timestamps differ by the lead of the copy (about 640 units for 3 m).

Path test
~~~~~~~~~

Two cases make the STS timestamp later than the preamble timestamp. In a clean frame the STS CIR is weaker than the preamble CIR, and its leading-edge search can stop on a later path when the first path lies below the STS threshold. With an early preamble copy the preamble first path lies ahead of every path of the STS CIR. The path test tells the two apart by the STS CIR at the position of the preamble timestamp, which holds the first path in the first case and only noise in the second.

When ``D > PATH_LIMIT`` the preamble timestamp lies at

``e = 64*F_s + frac_s - D``

in the STS CIR, in 1/64 tap, with ``F_s`` the unwrapped signed first path of the STS run and ``D`` the signed 40-bit difference. The test fails when ``e < 0`` or ``e >= 64*255``, because the STS window is not periodic and the preamble timestamp then lies outside it. Otherwise the path taps are ``j = floor(e / 64)`` and ``j + 1``, both within 0 to 255. The reference sum is taken over the 16 taps of the same two rows (tap number modulo 16) that lie 64 to 176 taps away:

``Rsum = sum over i = 4 .. 11 of m_s((j + 16*i) mod 256) + m_s((j + 1 + 16*i) mod 256)``

The test passes when ``PATH_MULT`` is not zero and

``max(m_s(j), m_s(j + 1)) * 2^8 > PATH_MULT * Rsum``

that is when one of the path taps has a magnitude above ``PATH_MULT`` times the mean of its reference taps. ``m_s`` is the magnitude of the STS run and ``PATH_MULT`` is unsigned with 4 fraction bits. With ``PATH_MULT = 0`` the test fails, so every ``D > PATH_LIMIT`` is a path mismatch (the distance test alone). When the test passes, ``fpt_done`` follows and ``fpt_sts_ts`` marks the later path that the leading-edge search found.

The reference comes from the rows of the path taps because the STS CIR away from the channel is not noise alone at a high signal level. Tap ``t`` holds the cross terms of every pulse with the channel at lags ``t + 16n``, about ``sqrt(K)`` times the channel tap each, so the rows of the channel paths carry more than the others. A reference over all rows would let a copy whose lead puts the path taps in such a row pass at a high level.

The reset ``PATH_MULT`` is 3.0. In a floating-point simulation of the magnitude on 400,000 sets of complex Gaussian noise, the larger of two noise taps exceeded 3.0 times the mean of 16 other taps in 0.54% of the sets, 3.25 times in 0.23% and 3.5 times in 0.09%. The pulse of the testbench frame generator (a raised cosine of roll-off 0.5, see the frame format specification) has side lobes of up to 13.4% of its peak between 2 and 4 samples from its centre, 2.3% between 4 and 6 samples, and under 0.3% beyond 9 samples. A copy that leads the true first path by more than five samples (1.5 m) leaves both path taps on noise and self-noise when the STS CIR peak-to-noise ratio is below about 100, and it then passes the test with a probability of about 0.5% at the reset ``PATH_MULT`` when the STS itself passes its quality test. A copy that leads by ``PATH_LIMIT`` or less (two samples, 0.6 m, at reset) is not flagged. Between the two, and at higher STS peak-to-noise ratios, the main lobe or a side lobe of the first path can reach the path taps.

The STS results stay on the outputs from the end of the STS run until the next ``seq_start``, which clears them to zero, and they are valid with ``fpt_done`` and with either STS error.

``seq_stop`` ends the STS run in the next cycle, and neither ``fpt_done`` nor ``fpt_error`` follows.

Read port
---------

The unit reads the CIR in groups of eight taps. A request raises ``fpt_rd_req`` with ``fpt_rd_tap``, a multiple of 8 below ``P``, and holds both until the cycle in which ``pac_rd_valid`` is high. That cycle ends the request, and the data of the pulse belongs to it. In the next cycle the unit either presents the next group, with ``fpt_rd_req`` still high, or lowers ``fpt_rd_req``. The accumulator must therefore take a request that is high in the cycle after a valid pulse as a new request. At most one request is outstanding, and a ``pac_rd_valid`` pulse that comes while no request is outstanding is ignored.

The reads go in these sweeps, each in increasing tap order, wrapping from ``P - 8`` to 0:

.. list-table::
   :header-rows: 1

   * - Sweep
     - Unwrapped taps covered
     - Reads
   * - Peak
     - 0 to ``P - 1``
     - ``P/8``
   * - Noise
     - ``O`` to ``O + W - 1``
     - ``floor((O + W - 1)/8) - floor(O/8) + 1``
   * - Leading edge
     - ``pk - B - 1`` to ``pk + 1``
     - ``floor((pk + 1)/8) - floor((pk - B - 1)/8) + 1``
   * - Tap
     - ``F mod P``
     - 1
   * - Path (STS run, only when ``D > PATH_LIMIT``, ``PATH_MULT`` is not zero and ``e`` lies in the window)
     - ``j`` and ``j + 1``, then the 16 reference taps
     - 1 or 2, then 8 or 16

The magnitudes of a group leave the pipeline six cycles after its read data, one cycle for the absolute values, one for the fold and one for each vectoring step. Between the sweeps the unit runs short sequential steps, one operation per cycle: a reduction of ``pk + OFFSET`` modulo ``P`` by repeated subtraction (at most 16 cycles for any ``P`` of 128 or more), two shift-and-add multiplies for the thresholds (9 cycles each), a single-cycle multiply for ``N*R``, and four divisions with a 16-bit quotient (18 cycles each, 2 when the quotient saturates). With a read latency of ``R`` cycles from request to valid pulse, a read takes ``R + 1`` cycles, and ``fpt_pre_valid`` or ``fpt_error`` follows ``pac_done`` after fewer than ``(R + 1) * (P/8 + W/8 + B/8 + 5) + 200`` cycles. The bound checker of the engine asserts both parts of this bound on every preamble run.

The path test reads the two path taps in one sweep and each reference pair in a sweep of its own, ``j + 64`` first and ``j + 176`` last.

Stop, errors and reset
----------------------

``seq_start`` clears the results, ``fpt_drift``, ``fpt_mid_phase`` and the captured values and makes the unit wait for ``pac_done``. A ``pac_done`` pulse while the unit is not waiting is ignored, so the unit runs at most once per attempt.

A ``pac_rd_valid`` pulse with ``pac_rd_error`` high during the preamble run stops the unit. It lowers ``fpt_rd_req`` in the next cycle, discards the partial results and asserts neither ``fpt_pre_valid``, ``fpt_done`` nor ``fpt_error`` in this attempt. The STS run ignores ``pac_rd_valid`` and ``pac_rd_error``. The accumulator reports the RAM error itself.

``seq_stop`` returns the unit to idle in the next cycle. ``fpt_rd_req`` and ``fpt_sts_rd_req`` fall in that cycle, any later ``pac_rd_valid`` or ``sts_rd_valid`` pulse is ignored, and neither ``fpt_pre_valid`` nor ``fpt_done`` is asserted until the next ``seq_start``. The results of a completed run stay on the outputs. A ``seq_stop`` and a ``pac_done`` in the same cycle leave the unit idle, and so do a ``seq_stop`` and a ``seq_start`` in the same cycle.

While ``rst_n`` is low the unit is idle, ``fpt_rd_req``, ``fpt_sts_rd_req``, ``fpt_pre_valid``, ``fpt_done`` and ``fpt_error`` are low and every result is zero.
