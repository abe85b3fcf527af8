Verification
============

Running the tests
-----------------

You run every test suite of the project with ``make test``. It calls ``dv/run_tests.sh``, which runs the suites listed in ``dv/suites.txt`` one after the other and shows their output as they run. Build products go under ``build/`` (set ``BUILD`` to move them).

Each line of ``dv/suites.txt`` is one suite, a shell command that is run from the repository root. Blank lines and lines that start with ``#`` are skipped. A suite must follow these rules:

- It prints one line ``PASS name`` or ``FAIL name`` for every test it runs, with the test name as the second word. Any text may follow the name.
- Test names are unique across all suites.
- It exits with a non-zero status when it could not build or run.
- It finishes within 30 minutes (``TRN_SUITE_TIMEOUT`` in seconds changes the limit).

A suite that exits non-zero, times out or prints no result line counts as one failed test, named ``suite_N`` after its line number among the suites, and its log is kept in ``build/tests/``.

A test that is known to fail is listed in ``dv/known_failures.txt``, one name per line with the reason after a ``#``. Such a test is still run and reported, but its failure does not fail the run. When a listed test passes, the summary says so, and you should remove it from the list.

The run ends with one line of the form ``N passed, M failed``, where ``M`` counts the failures that are not listed as known, and ``make test`` fails when ``M`` is not zero.

Top-level testbench
-------------------

The top-level testbench ``trn_tb_top`` (``dv/tb``) drives one ``trn_rx`` through its ports only and checks everything that leaves it against the reference model of ``dv/model``. It is written in SystemVerilog with plain tasks, processes and a mailbox, and it runs in Verilator with ``--timing --assert``, from random initial state (``+verilator+rand+reset+2`` and a seed taken from the test case). The port checker ``dv/tb/trn_rx_port_checker.sv`` is bound to ``trn_rx``, and every unit checker in ``dv/checkers`` is compiled in as well.

You build and run it with these targets of ``dv/tb/Makefile``:

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make -f dv/tb/Makefile ci``
     - The test cases of set ``ci``, part of ``make test``
   * - ``make -f dv/tb/Makefile measure``
     - The two 200-frame measurements, also part of ``make test``
   * - ``make -f dv/tb/Makefile measure-acq``, ``measure-timing``
     - One measurement each

To run a single case, use ``build/venv/bin/python dv/tb/run_case.py dv/tests/cases/NAME.json``. The case's stimulus, script and log are kept in ``build/tb/cases/NAME``.

Test flow
~~~~~~~~~

A test case is a JSON file in ``dv/tests/cases``. It lists register values, testbench settings, checks and the stimulus segments, one per attempt. ``dv/tb/run_case.py`` generates the segments with ``dv/gen/trn_gen.py``, writes a command script for the testbench, runs the simulation, and judges the log against the generator's truth. It prints one ``PASS`` or ``FAIL`` line per case. By default each segment is played from the first sample of its attempt: the testbench arms the block, and the segment starts on the pins in the cycle ``TRN_ARM_LAT`` cycles after the arm write, so the truth is known relative to the arm time. Cases with their own command list (aborts, resets, RAM errors, automatic re-arm) place segments explicitly.

Stimulus
~~~~~~~~

The generator builds frames as the frame format specification defines them, with the raised-cosine pulse of roll-off 0.5 and one chip period, centred on the chip's own sample (chip ``m`` at sample ``2m``). The STS polarities come from AES-128 in counter mode through the ``cryptography`` package, and the payload is coded with the CRC and the K = 7 code. Codes are binary m-sequences for L = 31, 63 and 127, or seeded random ternary codes.

.. list-table::
   :header-rows: 1

   * - Effect
     - Model
   * - Multipath
     - A first path of unit gain and random phase, and ``count`` later paths at excess delays uniform in 2 to 30 samples, with powers ``first_db`` below the first path decaying as ``exp(-excess/decay)``, and Rayleigh amplitudes. Every path is evaluated at its exact fractional delay
   * - Carrier offset
     - ``ppm`` of 7.9872 GHz, a phase ramp of ``2*pi*8e-6*ppm`` per sample that starts at the frame, so a delayed frame keeps its own phase
   * - Sample-clock drift
     - Chip ``m`` is sent at sample ``2m/(1 + ppm*1e-6)``, the same ``ppm`` as the carrier
   * - Noise
     - Complex white Gaussian noise of ``noise_rms`` ADC steps per complex sample
   * - Level steps
     - The whole input, signal and noise, scaled from a given sample on, which makes the AGC step

The stimulus file holds the analog complex samples at the ADC input before the RF gain stage, as little-endian 16-bit pairs with 256 counts per ADC step. The truth file gives for every segment the first-path delay, the ranging marker's position in samples from the segment start, and the frame registers to program.

The testbench models the RF stage and the ADC. A code that appears on ``rf_gain`` in cycle ``c`` applies to the samples on the pins from cycle ``c + SETTLE`` on, with amplitude gain ``10^((g-16)/10)``. The product is rounded to the nearest integer (halves up) and limited to -32 and +31. Outside a segment the pins carry zero or, if the case asks for it, white noise.

Time base and host
~~~~~~~~~~~~~~~~~~

At power-up ``rst_n`` falls before the first clock edge. Note that a synchronized reset net that starts low in simulation never falls, so the flops behind it take their reset only at the first rising edge, and no reset check looks at that first edge.

The time base starts at 0xFF_FFF0_0000, so it wraps during every test, and adds 192 per cycle. A case can load it with a sync pulse. The APB host drives its transfers on the falling clock edge and can split every register write into random byte strobes, preceded at random by a write with all strobes clear. The AXI4-Stream sink takes a word with a programmable probability of ``m_axis_tready`` per cycle.

Scoreboard
~~~~~~~~~~

The testbench records the pins of every cycle (samples, ``tb_sync``, ``tb_time`` and ``rf_gain``). When a report packet arrives, it finds the attempt's first-sample cycle from the arm time in words 2 and 3. For an attempt armed by the host, that cycle must be exactly ``TRN_ARM_LAT`` cycles after the access phase of the arm write. It then loads the register image in force at the arm into the model, arms the model with the arm time, and pushes every recorded cycle from the first sample on until the model has decided. The ``rf_gain`` of every pushed cycle must equal the model's, and the 16 report words must equal the model's bit for bit. Only the attempt number is masked, because the model counts its own arms. The testbench checks the attempt number itself against the reports since reset. After a successful attempt the case can read the preamble CIR window over APB, ``P`` taps, and compare every word with the model's committed CIR.

Aborted attempts are not compared with the model, because the model has no abort in its pin interface. Attempts with RAM errors planted through ``inject_flip`` are not compared either, because the model does not see the RAM. Both are checked for their outcome code and state.

The packet checks are: the 0xA5 marker, ``m_axis_tlast`` exactly on the last word of the length given by word 0, and ``m_axis_tkeep``. A cycle watchdog ends a test that runs too long, and the runner fails it.

Port checker
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - Reset
     - ``pready``, ``m_axis_tvalid`` and ``irq`` are low while ``rst_n`` is low and for two cycles after it rises, checked at both clock edges from the first rising edge on
   * - AXI4-Stream
     - A word with ``m_axis_tvalid`` high and ``m_axis_tready`` low stays, with ``tdata``, ``tkeep`` and ``tlast`` stable. ``tkeep`` is 0xF on every word that is not the last
   * - APB
     - ``pslverr`` and ``prdata`` are zero while ``pready`` is low, a register access has no wait state, a window read has at most 16, and read data is known
   * - Outputs
     - ``rf_gain``, ``pready``, ``m_axis_tvalid`` and ``irq`` are known out of reset

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Set
     - Checks
   * - ``clean_l31_s4``
     - ci
     - Two clean frames, L = 31, S = 4, register reset values, random strobes and 60% ready, CIR read back, timestamp within 10 cm of the truth
   * - ``clean_l127_s4_agc``
     - ci
     - L = 127, S = 4 with the AGC on, CIR, timestamp
   * - ``clean_l16_s16``
     - ci
     - L = 31 with S = 16, L = 63 with S = 4, a random ternary code of L = 16 with S = 16, 50% ready
   * - ``multipath_ppm``
     - ci
     - Four-path channels at +40 and -40 ppm with the AGC and tracking on, timestamp within 30 cm
   * - ``one_sample_short``, ``one_sample_200``
     - ci
     - Noise-free frames at delays 0 to 5 samples, AGC on, carrier offset in +-40 ppm: the timestamp moves by exactly 64 per sample (2 and 34 groups of 6)
   * - ``arrival_after_arm``
     - ci
     - Frames 0, 20 and 100 us after the arm in noise
   * - ``search_long``
     - ci
     - A frame after 2 ms of search in noise
   * - ``gain_step_single``, ``gain_step_double``
     - ci
     - An AGC down step and an up step in mid-accumulation, and two steps 1.2 P apart, each bit-exact with the model and with the CIR read back
   * - ``sfd_pattern_agc``
     - ci
     - SFD pattern 0,+1,0,-1,+1,0,0,-1 at high SNR with the AGC on
   * - ``first_pass_gain_step``
     - ci
     - An AGC step in the first search pass after reset, RAM from random contents
   * - ``ppm_long_preamble``
     - ci
     - +40 and -40 ppm with a 1,024-symbol preamble
   * - ``sfd_timeout``, ``acq_timeout``, ``false_sfd``
     - ci
     - The three error outcomes with their report state
   * - ``ram_double_error``
     - ci
     - A double-bit error planted in both RAM sets during accumulation ends in the RAM error
   * - ``abort_states``
     - ci
     - Abort in ``SEARCH``, ``CFO``, ``ACCUM`` and ``STS``, idle within 16 cycles (polled on ``STATUS``)
   * - ``rearm_errors``
     - ci
     - Automatic re-arm after an acquisition timeout, an SFD timeout, a false SFD and a RAM error, each within 64 cycles and each followed by a good frame that the re-armed attempt acquires
   * - ``reset_traffic``
     - ci
     - Reset while a report leaves at 10% ready and in mid-attempt, an APB read completing in the first cycle after reset (setup phase in the first cycle, and setup phase in the last reset cycle), then normal attempts
   * - ``sync_pulse``
     - ci
     - A time base sync during an attempt sets the sync flag and clears the timestamp valid flag, and the next attempt's arm time is found after the load
   * - ``registers``
     - ci
     - Read-back with byte strobes, a write with no strobe, ``pslverr`` on unlisted, read-only and window addresses
   * - ``measure_acq``
     - measure
     - Detection over 200 frames and false acquisition over 200 noise windows, below
   * - ``measure_timing``
     - measure
     - First-path error over 200 frames, below

The re-arm time is measured from the first word of the error report on the stream to the re-arm cycle (first sample minus ``TRN_ARM_LAT``), because the outcome cycle itself is not visible at the ports. The abort time is measured from the abort write to the first ``STATUS`` read that shows ``IDLE`` or ``HOLD``, so it has a resolution of two cycles.

Accumulated SNR and the detector
--------------------------------

The accumulated SNR of a frame is the matched-filter SNR of its strongest path for one symbol times the number of preamble symbols. For a path of complex gain ``g``, a code with ``Nnz`` non-zero chips, the pulse energy ``Ep`` on the sample grid (the sum of the squared pulse samples, about 1.9 for this pulse) and complex noise of variance ``sigma^2`` per sample, it is

``SNR_acc = Npre * |g|^2 * Nnz * Ep / sigma^2``

The generator takes ``noise_rms`` and ``acc_snr_db`` and sets the amplitude from this formula. At 15 dB over 32 symbols a symbol carries 0 dB.

The CIR peak-to-noise ratio of the timing measurement is the squared magnitude of the noise-free CIR peak over the noise variance of one CIR tap, both as the ternary matched filter gives them after the ``Npre`` preamble symbols: ``PNR = Npre * Nnz * max|h|^2 / sigma^2``, where ``h`` is the channel response on the sample grid. At 20 dB over 32 symbols of L = 127, a symbol gives 5 dB at the peak tap.

The matched filter of the block correlates with the code only, not with the pulse, so its output at the peak carries ``|g|^2 * Nnz * h0^2 / sigma^2`` per symbol, where ``h0`` is the pulse sample nearest the peak. That is 2.8 dB below the ideal figure when a sample falls on the pulse centre and up to 5 dB below it halfway between. A 0 dB symbol therefore gives about -3 dB at the search magnitude.

The search keeps ``E' = E - E/2^k + |y|^2`` per position, with ``k = 3`` at reset, and compares the sum of ``A = 4`` adjacent positions with ``THR = 2`` times ``A`` times the previous pass's mean, scaled by the growth of the sums. Noise alone makes ``|y|^2`` exponential with mean ``mu``, and in steady state ``E`` has mean ``2^k mu`` and variance ``mu^2 / (1 - (1 - 2^-k)^2)``, so the four-position window has a spread of about 13% of its mean. A crossing of twice the mean is then more than seven standard deviations away, and steady-state noise alone almost never crosses. The first few passes are different: with only one or two passes summed, the sums are close to exponential, and a crossing of twice the mean somewhere among about a thousand positions is likely. Three crossings at the same position, one per pass, are needed for a detection.

With signal, the peak position has mean ``2^k mu (1 + gamma)`` for a per-symbol SNR ``gamma`` at that position, so the window reaches twice its mean only when ``gamma`` is about 4 (6 dB) or more. At -3 dB the window mean rises by about 12%, well below the threshold, and a detection needs the noise to help on three passes in a row.

``dv/gen/trn_detect_calc.py`` runs this rule by Monte Carlo with independent positions, 1,016 positions, 31 passes, ``k = 3``, ``A = 4`` and three confirmations, over 200 searches:

.. list-table::
   :header-rows: 1

   * - Per-symbol SNR at the search magnitude
     - Searches that acquire, THR = 2.0
   * - Noise only
     - 5.5%
   * - -3 dB
     - 9.0%
   * - 0 dB
     - 12.5%
   * - 6 dB
     - 95.0%

The calculation predicts that the detector at its reset settings misses both acquisition targets at 15 dB accumulated SNR, and the measurement below agrees. With ``--threshold 1.5`` the same run acquires 90.5% of 0 dB searches but also 84.5% of noise windows, so no threshold of this detector meets both targets. This is the case the design review expected for a noncoherent detector.

Timing model
------------

``dv/gen/trn_timing_model.py`` is the floating-point model of the preamble timing. It takes the analog samples of the frame (before quantization and AGC), removes the true carrier offset, and sums the matched filter outputs of the last ``N`` preamble and +1 SFD symbols, where ``N`` is the symbol count of the block's report. Each symbol is aligned to the nearest whole sample of its drifted position, and the leftover fraction is added back exactly, so the model follows the drift without error. It then applies the rules of the first-path specification in floating point: ``|I| + |Q|`` magnitudes, the noise window, the two thresholds, the leading edge, the walk to the first local maximum and the parabolic fit. Because ``|I| + |Q|`` depends on the carrier phase, the model first turns its CIR until its first-path tap has the phase of the tap in the report. The ranging marker is the first path of the last SFD symbol plus ``2S + 1024`` samples.

Results
-------

These results were taken with the RTL and the model as they stood at the end of the first landing, with every case run once.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``ci`` set, 22 cases
     - 20 pass, in about a minute and a half with four cases in parallel, most of it in ``one_sample_200`` and ``search_long``. The one-sample property held on all 170 delayed frames of ``one_sample_200``. Re-arm after each of the four errors came 14 cycles after the first word of the error report, and every abort showed ``IDLE`` in ``STATUS`` 4 cycles after the abort write. ``gain_step_single`` fails because its second frame, with an AGC up step in mid-accumulation, ends in an SFD timeout. ``arrival_after_arm`` fails because its second attempt acquires on noise 20 us before the frame and ends in an SFD timeout. The model agrees with the RTL on both
   * - ``measure_acq``
     - Detection 12 of 200 frames (6.0%) against the target of 99%, false acquisition 17 of 200 windows (8.5%) against the target of 1%. The RTL equals the model on all 400 attempts
   * - ``measure_timing``
     - 107 of 200 frames give a timestamp (88 SFD timeouts, 3 false SFDs, 2 acquisition timeouts). Over those frames the RMS error is 11.2 cm against the truth (target 5 cm) and 10.5 cm against the floating-point model (target 1 cm). The RTL equals the model on all 200 attempts, but the accumulator's bank-disjointness assertion fails for 20 cycles near the end of attempt 9, which has an early drift slip
   * - ``make -f dv/tb/Makefile measure``
     - Both measurements in parallel, 3.3 minutes
